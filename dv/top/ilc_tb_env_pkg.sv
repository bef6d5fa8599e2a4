// Shared testbench state: register map, host memory and the NAND page store.
package ilc_tb_env_pkg;

  import ilc_tb_dpi_pkg::*;

  // REGISTER MAP
  localparam int unsigned R_ID          = 'h0000;
  localparam int unsigned R_IRQ_STATUS  = 'h0004;
  localparam int unsigned R_IRQ_MASK    = 'h0008;
  localparam int unsigned R_ERR_STATUS  = 'h000C;
  localparam int unsigned R_DIE_TIMEOUT = 'h0010;
  localparam int unsigned R_DIE_RCV_CAP = 'h0014;
  localparam int unsigned R_CHASE_SHARE = 'h0018;
  localparam int unsigned R_MBX_TIMEOUT = 'h001C;
  localparam int unsigned R_CHAN_RESET  = 'h0020;
  localparam int unsigned R_UCODE_ENTRY = 'h0024;
  localparam int unsigned R_CHAN_STATUS = 'h0028;
  localparam int unsigned R_XOR_SHARE   = 'h002C;
  localparam int unsigned R_XOR_GROUP   = 'h0030;
  localparam int unsigned R_XOR_STATUS  = 'h0040;
  localparam int unsigned R_RSV_CAP     = 'h0044;

  localparam int unsigned Q_SQ_BASE    = 'h00;
  localparam int unsigned Q_SQ_SIZE    = 'h04;
  localparam int unsigned Q_SQ_TAIL    = 'h08;
  localparam int unsigned Q_SQ_HEAD    = 'h0C;
  localparam int unsigned Q_CQ_BASE    = 'h10;
  localparam int unsigned Q_CQ_SIZE    = 'h14;
  localparam int unsigned Q_CQ_HEAD    = 'h18;
  localparam int unsigned Q_CQ_TAIL    = 'h1C;
  localparam int unsigned Q_CTRL       = 'h20;
  localparam int unsigned Q_STATE      = 'h24;
  localparam int unsigned Q_WEIGHT     = 'h28;
  localparam int unsigned Q_OUT_LIMIT  = 'h2C;
  localparam int unsigned Q_SHARED_CAP = 'h30;
  localparam int unsigned Q_SOFT_CAP   = 'h34;
  localparam int unsigned Q_MBX_CAP    = 'h38;
  localparam int unsigned Q_XOR_COUNT  = 'h3C;

  localparam int MODE_XOR_EN = 1 << 19;

  localparam int unsigned ID_VALUE = 32'h494C_4301;

  function automatic int unsigned q_reg(int q, int unsigned offset);
    return 'h0100 + 'h40 * q + offset;
  endfunction

  function automatic int unsigned mode_reg(int q, int ptype);
    return 'h0400 + 'h10 * q + 4 * ptype;
  endfunction

  function automatic int unsigned retry_reg(int ptype, int row);
    return 'h0600 + 'h40 * ptype + 4 * row;
  endfunction

  function automatic int unsigned ucode_reg(int index);
    return 'h0800 + 4 * index;
  endfunction

  // STATUS CODES
  localparam int ST_OK = 0;
  localparam int ST_UNCORRECTABLE = 1;
  localparam int ST_MBX_TIMEOUT = 2;
  localparam int ST_NAND_TIMEOUT = 3;
  localparam int ST_AXI_ERROR = 4;
  localparam int ST_CHANNEL_RESET = 5;
  localparam int ST_ABORTED = 6;
  localparam int ST_FETCH_ERROR = 7;
  localparam int ST_DESC_ERROR = 8;

  // MODES
  localparam int MAX_L = 1024 + 126 + 18;

  function automatic int mode_t_value(int mode);
    case ((mode >> 1) & 7)
      0: return 8;
      1: return 16;
      2: return 24;
      3: return 40;
      4: return 60;
      default: return 72;
    endcase
  endfunction

  function automatic int mode_s_bytes(int mode);
    return (mode & 1) ? 1024 : 512;
  endfunction

  function automatic int mode_kind(int mode);
    return ((mode >> 4) & 3) == 3 ? 0 : (mode >> 4) & 3;
  endfunction

  function automatic int parity_len(int t);
    return 14 * t / 8;
  endfunction

  function automatic int sector_len(int t, int s_bytes);
    return s_bytes + parity_len(t) + 18;
  endfunction

  function automatic int page_sectors(int s_bytes);
    return s_bytes == 1024 ? 16 : 32;
  endfunction

  function automatic int make_mode(int sect_1k, int tsel, int kind);
    return (sect_1k & 1) | ((tsel & 7) << 1) | ((kind & 3) << 4);
  endfunction

  // CYCLE COUNT AND ERRORS
  longint unsigned cycle;
  int errors;

  function automatic void tb_error(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // RECOVERY SETTINGS
  // Copies of the retry table and CHASE_SHARE as firmware last wrote them.
  int unsigned retry_rows[4][16];
  int chase_share = 4;

  function automatic int mode_retries(int mode);
    return (mode >> 10) & 15;
  endfunction

  function automatic int mode_soft_base(int mode);
    return (mode >> 14) & 15;
  endfunction

  function automatic int mode_soft_reads(int mode);
    return (mode >> 6) & 1 ? 5 : 3;
  endfunction

  function automatic int mode_chase_l(int mode);
    return ((mode >> 7) & 7) > 6 ? 6 : (mode >> 7) & 7;
  endfunction

  // A normal read that can go past hard decode.
  function automatic bit mode_recovers(int mode);
    return mode_kind(mode) == 0 && (mode_retries(mode) != 0 || mode_soft_base(mode) != 0);
  endfunction

  function automatic int make_rcv_mode(int sect_1k, int tsel, int soft5, int chase_l, int retries,
                                       int soft_base);
    return make_mode(sect_1k, tsel, 0) | ((soft5 & 1) << 6) | ((chase_l & 7) << 7) |
           ((retries & 15) << 10) | ((soft_base & 15) << 14);
  endfunction

  function automatic int unsigned pack_offsets(byte unsigned ofs[4]);
    return {ofs[3], ofs[2], ofs[1], ofs[0]};
  endfunction

  // XOR GROUPS
  // Members of a die's group in rising 8c + d, the die left out. Returns the group size, or 0.
  function automatic int xor_members_of(int unsigned groups[4], int chan, int die, ref int members[$]);
    int unsigned taken;
    int id;
    members.delete();
    id = 8 * chan + die;
    taken = 0;
    for (int k = 0; k < 4; k++) begin
      int unsigned mask;
      mask = groups[k] & ~taken;
      taken |= groups[k];
      if (!mask[id]) continue;
      for (int b = 0; b < 32; b++) if (mask[b] && b != id) members.push_back(b);
      return members.size() + 1;
    end
    return 0;
  endfunction

  // PASS-LATENCY MEASUREMENT
  bit pass_measure;
  int pass_count[4];
  int pass_late[4];
  int pass_max;

  // MEMORY SLAVE TIMING, percent and cycles
  class axi_timing;
    int aw_ready_pct = 100;
    int w_ready_pct = 100;
    int ar_ready_pct = 100;
    int r_gap_pct = 0;
    int b_lat_min = 1;
    int b_lat_max = 4;
    int r_lat_min = 2;
    int r_lat_max = 8;

    function void set_backpressure(int pct_ready, int lat_max);
      aw_ready_pct = pct_ready;
      w_ready_pct = pct_ready;
      ar_ready_pct = pct_ready;
      r_gap_pct = 100 - pct_ready;
      b_lat_max = lat_max;
      r_lat_max = lat_max < r_lat_min ? r_lat_min : lat_max;
    endfunction

    // SLOW READS
    // A read burst that touches one of these ranges is answered after a latency drawn from the
    // range's own bounds. Later reads still wait behind it, because every read uses ID 0.
    typedef struct {
      int unsigned lo;
      int unsigned hi;
      int          lat_min;
      int          lat_max;
    } slow_range_t;
    slow_range_t slow_reads[$];

    function void add_slow_read(int unsigned lo, int unsigned hi, int lat_min, int lat_max);
      slow_range_t r;
      r.lo = lo;
      r.hi = hi;
      r.lat_min = lat_min;
      r.lat_max = lat_max;
      slow_reads.push_back(r);
    endfunction

    function void clear_slow_reads();
      slow_reads.delete();
    endfunction

    // Index of the first slow range under a burst, or -1.
    function int slow_read(int unsigned addr, int unsigned len);
      foreach (slow_reads[i])
        if (addr <= slow_reads[i].hi && addr + len - 1 >= slow_reads[i].lo) return i;
      return -1;
    endfunction

    function int read_lat_limit();
      int lat;
      lat = r_lat_max;
      foreach (slow_reads[i]) if (slow_reads[i].lat_max > lat) lat = slow_reads[i].lat_max;
      return lat;
    endfunction
  endclass

  axi_timing axi_knobs = new;

  // MEMORY READ LOG
  // Kept only while on is set: the AR and the last R beat of every read burst, in the memory
  // slave's cycle count.
  class axi_read_log;
    typedef struct {
      int unsigned     addr;
      int              beats;
      longint unsigned ar_cycle;
      longint unsigned r_cycle;   // 0 until the last beat
      bit              slow;
    } read_t;
    bit on;
    read_t reads[$];
    int answered;

    function void clear();
      reads.delete();
      answered = 0;
    endfunction

    function void on_ar(int unsigned addr, int beats, longint unsigned now, bit slow);
      read_t r;
      if (!on) return;
      r.addr = addr;
      r.beats = beats;
      r.ar_cycle = now;
      r.r_cycle = 0;
      r.slow = slow;
      reads.push_back(r);
    endfunction

    function void on_rlast(longint unsigned now);
      if (!on || answered >= reads.size()) return;
      reads[answered].r_cycle = now;
      answered++;
    endfunction

    // First logged read that covers addr, or -1.
    function int find(int unsigned addr);
      foreach (reads[i])
        if (addr >= (reads[i].addr & ~32'hF) && addr < (reads[i].addr & ~32'hF) + 16 * reads[i].beats)
          return i;
      return -1;
    endfunction
  endclass

  axi_read_log rd_log = new;

  // HOST MEMORY
  // Bit 8 of a byte marks that the block wrote it since the region was last armed.
  class host_mem;
    bit [8:0] bytes[int unsigned];

    typedef struct {
      int unsigned lo;
      int unsigned hi;
      bit          on_read;
      bit          on_write;
    } err_range_t;
    err_range_t errors[$];

    // Bytes never written read as a fixed function of the address.
    function byte unsigned background(int unsigned addr);
      int unsigned h;
      h = addr * 32'h9E37_79B1;
      return byte'(h >> 24);
    endfunction

    function byte unsigned read_byte(int unsigned addr);
      if (bytes.exists(addr)) return bytes[addr][7:0];
      return background(addr);
    endfunction

    function bit was_written(int unsigned addr);
      return bytes.exists(addr) && bytes[addr][8];
    endfunction

    // Backdoor write by firmware, which clears the written mark.
    function void poke(int unsigned addr, byte unsigned value);
      bytes[addr] = {1'b0, value};
    endfunction

    function void poke32(int unsigned addr, int unsigned value);
      for (int k = 0; k < 4; k++) poke(addr + k, byte'(value >> (8 * k)));
    endfunction

    function int unsigned peek32(int unsigned addr);
      int unsigned v;
      v = 0;
      for (int k = 0; k < 4; k++) v |= int'(read_byte(addr + k)) << (8 * k);
      return v;
    endfunction

    function void bus_write(int unsigned addr, byte unsigned value);
      bytes[addr] = {1'b1, value};
    endfunction

    // Forget the written marks of a range before a job may write it.
    function void arm(int unsigned addr, int unsigned len);
      for (int unsigned k = 0; k < len; k++) begin
        if (bytes.exists(addr + k)) bytes[addr + k][8] = 1'b0;
      end
    endfunction

    function void add_error(int unsigned lo, int unsigned hi, bit on_read, bit on_write);
      err_range_t e;
      e.lo = lo;
      e.hi = hi;
      e.on_read = on_read;
      e.on_write = on_write;
      errors.push_back(e);
    endfunction

    function void clear_errors();
      errors.delete();
    endfunction

    function bit is_error(int unsigned addr, int unsigned len, bit write);
      foreach (errors[i]) begin
        if ((write ? errors[i].on_write : errors[i].on_read) &&
            addr <= errors[i].hi && addr + len - 1 >= errors[i].lo) return 1;
      end
      return 0;
    endfunction
  endclass

  host_mem mem = new;

  // NAND PAGE STORE
  class nand_page;
    int chan;
    int die;
    int row;
    int t;
    int s_bytes;
    int len;
    int nsect;
    int err_mode;
    int reads;
    byte unsigned host[][];
    byte unsigned image[][];
    longint unsigned meta0[];
    longint unsigned meta1[];
  endclass

  // One data-out of part of a sector, logged for the scoreboard.
  class sector_read;
    int chan;
    int die;
    int row;
    int sector;
    int read_index;
    int first;
    int last;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    byte unsigned ofs[4];        // offsets in force at the array read
    byte unsigned raw[];
  endclass

  class nand_store;
    nand_page pages[int unsigned];
    sector_read log[int unsigned][$];
    int log_size;

    function int unsigned key(int chan, int die, int row);
      return {chan[1:0], die[2:0], row[23:0]};
    endfunction

    function nand_page find(int chan, int die, int row);
      int unsigned k;
      k = key(chan, die, row);
      if (pages.exists(k)) return pages[k];
      return null;
    endfunction

    // Store a page of random host data and metadata in mode (t, S). err_mode and
    // param go to the NAND model as they are.
    function nand_page write_page(int chan, int die, int row, int t, int s_bytes,
                                  int err_mode, int param);
      nand_page p;
      byte unsigned data[1024];
      byte unsigned image[MAX_L];
      p = new;
      p.chan = chan;
      p.die = die;
      p.row = row;
      p.t = t;
      p.s_bytes = s_bytes;
      p.len = sector_len(t, s_bytes);
      p.nsect = page_sectors(s_bytes);
      p.err_mode = err_mode;
      p.reads = 0;
      p.host = new[p.nsect];
      p.image = new[p.nsect];
      p.meta0 = new[p.nsect];
      p.meta1 = new[p.nsect];
      for (int k = 0; k < p.nsect; k++) begin
        p.host[k] = new[s_bytes];
        for (int i = 0; i < s_bytes; i++) begin
          data[i] = byte'($urandom);
          p.host[k][i] = data[i];
        end
        p.meta0[k] = {$urandom, $urandom};
        p.meta1[k] = {$urandom, $urandom};
        ilc_m_sector_image(t, s_bytes, row, k, data, p.meta0[k], p.meta1[k], image);
        p.image[k] = new[p.len];
        for (int i = 0; i < p.len; i++) p.image[k][i] = image[i];
      end
      ilc_m_nand_set_errors(chan, die, row, err_mode, param);
      pages[key(chan, die, row)] = p;
      return p;
    endfunction

    function void sector_errors(int chan, int die, int row, int sector, int nerr, int region);
      ilc_m_nand_set_sector_errors(chan, die, row, sector, nerr, region);
    endfunction

    function void add_read(sector_read r);
      log[key(r.chan, r.die, r.row)].push_back(r);
      log_size++;
    endfunction

    // Reads of one sector of a page since a given cycle, oldest first.
    function void reads_of(int chan, int die, int row, int sector, longint unsigned since,
                           ref sector_read found[$]);
      int unsigned k;
      found.delete();
      k = key(chan, die, row);
      if (!log.exists(k)) return;
      for (int i = 0; i < log[k].size(); i++) begin
        if (log[k][i].sector == sector && log[k][i].last_cycle >= since) found.push_back(log[k][i]);
      end
    endfunction

    function bit page_read_since(int chan, int die, int row, longint unsigned since);
      int unsigned k;
      k = key(chan, die, row);
      if (!log.exists(k)) return 0;
      for (int i = 0; i < log[k].size(); i++) if (log[k][i].last_cycle >= since) return 1;
      return 0;
    endfunction
  endclass

  nand_store store = new;

endpackage
