// Behavioural NAND die with the ONFI commands of the typical program set.
package ilc_tb_nand_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;

  // XOR STRIPES
  // Dies are named 8c + d in a group mask. The parity member's page at a row
  // is remade from the other members' pages at every array read of that die,
  // so a test may write the members in any order.
  function automatic void xor_group(int group, int unsigned mask, int parity_chan = -1,
                                    int parity_die = -1);
    ilc_m_nand_set_xor_group(group, mask);
    ilc_m_nand_set_xor_parity(group, parity_chan, parity_die);
  endfunction

  function automatic void xor_stripe(int chan, int die, int row);
    static byte unsigned images[31 * MAX_L];
    byte unsigned image[MAX_L];
    byte unsigned data[1024];
    int members[32];
    int count;
    int base;
    nand_page parity;
    nand_page member;

    parity = store.find(chan, die, row);
    if (parity == null || !ilc_m_nand_xor_parity(chan, die)) begin
      tb_error($sformatf("nand %0d.%0d: no XOR parity page at row %0h", chan, die, row));
      return;
    end
    count = ilc_m_nand_xor_members(chan, die, members);
    base = parity.len - 18;
    for (int k = 0; k < parity.nsect; k++) begin
      for (int m = 0; m < count; m++) begin
        member = store.find(members[m] / 8, members[m] % 8, row);
        if (member == null || member.len != parity.len) begin
          tb_error($sformatf("nand %0d.%0d: XOR member %0d.%0d has no page like it at row %0h",
                             chan, die, members[m] / 8, members[m] % 8, row));
          return;
        end
        for (int i = 0; i < parity.len; i++) images[m * parity.len + i] = member.image[k][i];
      end
      ilc_m_xor_stripe(parity.t, parity.s_bytes, count, images, image);
      for (int i = 0; i < parity.len; i++) parity.image[k][i] = image[i];

      // Host view of the parity sector
      for (int i = 0; i < parity.s_bytes; i++) data[i] = image[i];
      ilc_m_scramble(row, k, parity.s_bytes, data);
      for (int i = 0; i < parity.s_bytes; i++) parity.host[k][i] = data[i];
      parity.meta0[k] = 0;
      parity.meta1[k] = 0;
      for (int i = 7; i >= 0; i--) begin
        parity.meta0[k] = (parity.meta0[k] << 8) | image[base + i];
        parity.meta1[k] = (parity.meta1[k] << 8) | image[base + 9 + i];
      end
    end
  endfunction

  class nand_die;
    int chan;
    int die;

    // TIMING IN CYCLES
    int t_r = 2000;
    int t_feat = 60;
    int t_rst = 300;

    // The next array read keeps the die busy this long, deaf even to reset (0: normal tR).
    longint unsigned hang_next;

    longint unsigned busy_until;
    longint unsigned deaf_until;

    typedef enum {S_IDLE, S_READ_ADDR, S_COL_ADDR, S_FEAT_ADDR, S_FEAT_DATA} state_e;
    state_e state;
    byte unsigned addr[5];
    int naddr;
    byte unsigned feat[4];
    int ndin;
    byte unsigned ofs[4];

    // PAGE REGISTER
    bit preg_valid;
    nand_page preg_page;
    int preg_row;
    int preg_index;
    byte unsigned preg_ofs[4];
    byte unsigned raw_cache[int][];
    int column;

    sector_read current;
    int commands;
    int array_reads;
    longint unsigned row_reads[int][$];  // cycle of every array read, by row
    int resets;
    int offset_sets;
    int same_offset_sets;        // set-offset programs that sent the offsets already in force

    function new(int chan, int die);
      this.chan = chan;
      this.die = die;
      state = S_IDLE;
      ofs = '{0, 0, 0, 0};
    endfunction

    function bit busy(longint unsigned now);
      return now < busy_until || now < deaf_until;
    endfunction

    function void do_reset(longint unsigned now);
      resets++;
      busy_until = now + t_rst;
      state = S_IDLE;
      ofs = '{0, 0, 0, 0};
      preg_valid = 0;
      raw_cache.delete();
    endfunction

    function void start_read(longint unsigned now);
      array_reads++;
      column = addr[0] | (int'(addr[1]) << 8);
      preg_row = addr[2] | (int'(addr[3]) << 8) | (int'(addr[4]) << 16);
      preg_page = store.find(chan, die, preg_row);
      row_reads[preg_row].push_back(now);
      if (preg_page != null && ilc_m_nand_xor_parity(chan, die)) xor_stripe(chan, die, preg_row);
      preg_valid = 1;
      preg_ofs = ofs;
      raw_cache.delete();
      if (preg_page != null) begin
        preg_index = preg_page.reads;
        preg_page.reads++;
      end
      if (hang_next != 0) begin
        deaf_until = now + hang_next;
        busy_until = deaf_until;
        hang_next = 0;
      end else begin
        busy_until = now + t_r;
      end
    endfunction

    function void command(byte unsigned value, longint unsigned now);
      commands++;
      if (now < deaf_until) return;
      if (busy(now)) begin
        if (value == 8'hFF) do_reset(now);
        else tb_error($sformatf("nand %0d.%0d: command %02h while busy", chan, die, value));
        return;
      end
      case (value)
        8'h00: begin
          state = S_READ_ADDR;
          naddr = 0;
        end
        8'h30: begin
          if (state == S_READ_ADDR && naddr == 5) start_read(now);
          else tb_error($sformatf("nand %0d.%0d: 30h after %0d address cycles", chan, die, naddr));
          state = S_IDLE;
        end
        8'h05: begin
          state = S_COL_ADDR;
          naddr = 0;
        end
        8'hE0: begin
          if (state == S_COL_ADDR && naddr == 2) column = addr[0] | (int'(addr[1]) << 8);
          else tb_error($sformatf("nand %0d.%0d: E0h after %0d address cycles", chan, die, naddr));
          if (!preg_valid) tb_error($sformatf("nand %0d.%0d: column change with no page loaded", chan, die));
          state = S_IDLE;
        end
        8'hEF: state = S_FEAT_ADDR;
        8'hFF: do_reset(now);
        default: tb_error($sformatf("nand %0d.%0d: unknown command %02h", chan, die, value));
      endcase
    endfunction

    function void address(byte unsigned value, longint unsigned now);
      if (now < deaf_until) return;
      if (busy(now)) begin
        tb_error($sformatf("nand %0d.%0d: address cycle while busy", chan, die));
        return;
      end
      case (state)
        S_READ_ADDR: begin
          if (naddr < 5) addr[naddr] = value;
          else tb_error($sformatf("nand %0d.%0d: sixth read address cycle", chan, die));
          naddr++;
        end
        S_COL_ADDR: begin
          if (naddr < 2) addr[naddr] = value;
          else tb_error($sformatf("nand %0d.%0d: third column address cycle", chan, die));
          naddr++;
        end
        S_FEAT_ADDR: begin
          if (value != 8'h89) tb_error($sformatf("nand %0d.%0d: feature address %02h", chan, die, value));
          state = S_FEAT_DATA;
          ndin = 0;
        end
        default: tb_error($sformatf("nand %0d.%0d: address cycle with no command", chan, die));
      endcase
    endfunction

    function void data_in(byte unsigned value, longint unsigned now);
      if (now < deaf_until) return;
      if (busy(now) || state != S_FEAT_DATA) begin
        tb_error($sformatf("nand %0d.%0d: data-in outside set features", chan, die));
        return;
      end
      feat[ndin] = value;
      ndin++;
      if (ndin == 4) begin
        offset_sets++;
        if (feat == ofs) same_offset_sets++;
        ofs = feat;
        busy_until = now + t_feat;
        state = S_IDLE;
      end
    endfunction

    // DATA OUT
    function bit dout_check(longint unsigned now);
      if (busy(now)) begin
        tb_error($sformatf("nand %0d.%0d: data-out while busy", chan, die));
        return 0;
      end
      if (!preg_valid) begin
        tb_error($sformatf("nand %0d.%0d: data-out with no page loaded", chan, die));
        return 0;
      end
      return 1;
    endfunction

    function void close_read();
      if (current != null) store.add_read(current);
      current = null;
    endfunction

    // Returns one byte and sets sector_done on the last byte of a sector.
    function byte unsigned dout_byte(longint unsigned now, output bit sector_done,
                                     output bit overrun);
      int k;
      int offset;
      byte unsigned raw[MAX_L];
      sector_done = 0;
      overrun = 0;
      if (preg_page == null) begin
        column++;
        return 8'hFF;
      end
      k = column / preg_page.len;
      offset = column % preg_page.len;
      column++;
      if (k >= preg_page.nsect) begin
        overrun = 1;
        return 8'hFF;
      end
      if (!raw_cache.exists(k)) begin
        byte unsigned stored[MAX_L];
        for (int i = 0; i < preg_page.len; i++) stored[i] = preg_page.image[k][i];
        ilc_m_nand_read(chan, die, preg_row, k, preg_page.len, stored, preg_ofs[0], preg_ofs[1],
                        preg_ofs[2], preg_ofs[3], preg_index, raw);
        raw_cache[k] = new[preg_page.len];
        for (int i = 0; i < preg_page.len; i++) raw_cache[k][i] = raw[i];
      end
      if (current == null || current.sector != k || offset != current.last + 1) begin
        close_read();
        current = new;
        current.chan = chan;
        current.die = die;
        current.row = preg_row;
        current.sector = k;
        current.read_index = preg_index;
        current.first = offset;
        current.first_cycle = now;
        current.ofs = preg_ofs;
        current.raw = raw_cache[k];
      end
      current.last = offset;
      current.last_cycle = now;
      sector_done = offset == preg_page.len - 1;
      return raw_cache[k][offset];
    endfunction
  endclass

  // Per-channel PHY figures, kept here so that tests can index them by channel.
  class phy_stats;
    longint unsigned now;
    bit measuring;
    longint unsigned window_cycles;
    longint unsigned data_cycles;
    int overruns;
    int steps;
    longint unsigned sector_ends[$];  // last beat of every whole sector

    function void start_window();
      measuring = 1;
      window_cycles = 0;
      data_cycles = 0;
    endfunction

    function void stop_window();
      measuring = 0;
    endfunction
  endclass

  nand_die dies[4][8];
  phy_stats phys[4];

  function automatic void make_dies();
    for (int c = 0; c < 4; c++) if (phys[c] == null) phys[c] = new;
    for (int c = 0; c < 4; c++)
      for (int d = 0; d < 8; d++)
        if (dies[c][d] == null) dies[c][d] = new(c, d);
  endfunction

  function automatic void set_timing(int t_r, int t_feat, int t_rst);
    for (int c = 0; c < 4; c++)
      for (int d = 0; d < 8; d++) begin
        dies[c][d].t_r = t_r;
        dies[c][d].t_feat = t_feat;
        dies[c][d].t_rst = t_rst;
      end
  endfunction

endpackage
