// Scoreboard: expected host bytes, metadata and completion entries of every job.
package ilc_tb_sb_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_cover_pkg::cov;
  import ilc_tb_nand_pkg::dies;
  import ilc_tb_order_mon_pkg::order;

  // MAILBOX MODEL
  import "DPI-C" function int ilc_m_rcv_sector_mbx(input int mode, input int chase_share,
      input int mbx_cap, input int answer, input int count, input int apply[], input int row,
      input int sector, input int nreads, input byte unsigned reads[], output int rows[],
      output int needed, output int stage, output int source, output byte unsigned host[],
      output longint unsigned meta0, output longint unsigned meta1, output int bits,
      output int meta_status, output int positions[], output int lrb[]);
  import "DPI-C" function void ilc_m_mbx_classes(input int t, input int s_bytes, input int nreads,
      input byte unsigned reads[], output byte unsigned classes[]);
  import "DPI-C" function int ilc_m_locator_degree(input int t, input int synd[]);
  import "DPI-C" function int ilc_m_locator(input int t, input int synd[], output int lambda[]);
  import "DPI-C" function int ilc_m_locator_check(input int t, input int synd[], input int lambda[],
      input int degree);

  localparam int MBX_APPLY = 0;
  localparam int MBX_RELEASE = 1;
  localparam int MBX_TIMEOUT = 2;
  localparam int MBX_POS_MAX = 128;
  localparam int RCV_MAX_READS = 26;
  localparam int STAGE_MBX = 4;
  localparam int STAGE_XOR = 5;

  // XOR_STATUS LAST codes
  localparam int XOR_LAST_REBUILT = 1;
  localparam int XOR_LAST_CHECK = 2;
  localparam int XOR_LAST_MEMBER_DECODE = 3;
  localparam int XOR_LAST_MEMBER_TIMEOUT = 4;
  localparam int XOR_LAST_MEMBER_RESET = 5;
  localparam int XOR_LAST_DISCARD = 6;
  localparam int XOR_LAST_SHARE_OFF = 7;
  localparam int XOR_LAST_NO_GROUP = 8;

  // One sector that reached the rebuild, kept for the member read check at the end.
  class xor_note;
    int job_id;
    int tag;
    int chan;
    int die;
    int row;
    int sector;
    int members[$];              // 8c + d, rising
    longint unsigned since;
    longint unsigned ended;      // the target job's completion
  endclass

  // Firmware's last answer for one sector that held a mailbox slot.
  class mbx_note;
    int answer;
    int positions[$];
    longint unsigned cycle;
  endclass

  class tb_job;
    int id;
    int queue;
    int sq_index;
    int unsigned desc[8];

    // DESCRIPTOR FIELDS
    int tag;
    int chan;
    int die;
    int ptype;
    int row;
    int first;
    int count;
    int nsegs;
    bit meta_en;
    int unsigned seg_addr;
    int unsigned meta_addr;
    int unsigned seg_base[$];
    int unsigned seg_len[$];

    // Mode word in force when the job is admitted.
    int mode;

    // EXPECTATIONS
    bit desc_error;
    bit fetch_error;
    bit seglist_error;
    bit [31:0] write_error;      // sectors whose data or metadata write gets an error response
    bit cpl_error;               // the completion write itself gets an error response
    bit timeout_ok;              // unread sectors may end NAND_TIMEOUT
    bit uncorrectable_ok;        // a sector may fail without the model agreeing (no decoder yet)
    bit xor_cut_ok;              // the test ends the rebuild before its check
    int unsigned xor_groups[4];  // XOR_GROUP as written when the job was submitted
    int alt_status[$];           // other statuses accepted, checked loosely

    longint unsigned submit_cycle;
    bit done;
    int status_seen;
    int fail_seen;

    function int s_bytes();
      return mode_s_bytes(mode);
    endfunction

    function int t();
      return mode_t_value(mode);
    endfunction

    function int kind();
      return mode_kind(mode);
    endfunction

    // Host address of job byte offset, or 0 when the segments are too short.
    function int unsigned host_addr(int unsigned offset);
      int unsigned o;
      o = offset;
      foreach (seg_base[i]) begin
        if (o < seg_len[i]) return seg_base[i] + o;
        o -= seg_len[i];
      end
      return 0;
    endfunction

    function void pack();
      desc = '{default: 0};
      desc[0] = (tag & 'hFFFF) | ((chan & 3) << 16) | ((die & 7) << 18) | ((ptype & 3) << 21);
      desc[1] = row & 'hFF_FFFF;
      desc[2] = (first & 'h1F) | ((count & 'h3F) << 8) | ((nsegs & 'h1F) << 16) |
                (int'(meta_en) << 24);
      desc[3] = seg_addr;
      desc[4] = meta_addr;
    endfunction
  endclass

  // Age of one sector from its first result to the port event that ends it.
  class sector_age;
    int job_id;
    int tag;
    int chan;
    int die;
    int sector;
    longint unsigned start;      // last beat of the first whole data-out
    longint unsigned stop;       // first host data write, or the job's completion
    longint unsigned job_end;
    bit written;
    bit in_rcv;
    longint unsigned base;       // (41 + 9R) P
    longint unsigned place;      // P = 2K + 7
  endclass

  // One write burst from AW to B.
  class wr_burst;
    int unsigned addr;
    int len;
    int serial;
    int owners[$];
    bit error;
  endclass

  class scoreboard;
    tb_job jobs[int];
    tb_job open_q[8][$];
    int next_id = 1;
    int owner[int unsigned];

    // QUEUE STATE
    bit q_live[8];
    int unsigned sq_base[8];
    int sq_size[8];
    int unsigned cq_base[8];
    int cq_size[8];
    int cq_next[8];
    bit cq_phase[8];
    int cq_head[8];
    int cq_tail_count[8];
    longint unsigned tail_change_at[8][$];   // recent changes of the count, for register reads
    int tail_before[8][$];
    bit halt_expected[8];

    // CQ entries being written
    bit [7:0] cpl_bytes[8][int][32];
    bit [31:0] cpl_mask[8][int];

    wr_burst outstanding[$];
    wr_burst error_bursts[$];    // bursts answered with an error, in response order
    int write_serial;

    // MAILBOX STATE
    int mbx_cap[8];
    int unsigned mbx_timeout = 'h0010_0000;  // firmware model's copy of MBX_TIMEOUT
    mbx_note mbx_notes[longint];

    // INTERRUPT MODEL
    bit [3:0] irq_mbx_mask;      // IRQ_MASK bits 19:16, set by the firmware model
    bit [15:0] irq_status;
    bit [15:0] irq_mask;
    bit [15:0] irq_maybe;
    longint unsigned irq_set_cycle[16];
    longint unsigned irq_wrong_since;

    // RESULTS
    int completions;
    int checked_sectors;
    int delivered_sectors;
    int total_errors;
    int entries_by_status[16];
    bit quiet_fail;              // count expected-data failures without $error (debug)

    function void fail(string msg);
      total_errors++;
      tb_error($sformatf("scoreboard: %s", msg));
    endfunction

    // QUEUE CONFIGURATION
    function void queue_enabled(int q, int unsigned sq_b, int sq_s, int unsigned cq_b, int cq_s);
      q_live[q] = 1;
      sq_base[q] = sq_b;
      sq_size[q] = sq_s < 2 ? 2 : (sq_s > 1024 ? 1024 : sq_s);
      cq_base[q] = cq_b;
      cq_size[q] = cq_s < 2 ? 2 : (cq_s > 1024 ? 1024 : cq_s);
      cq_next[q] = 0;
      cq_phase[q] = 1;
      cq_head[q] = 0;
      cq_tail_count[q] = 0;
      tail_change_at[q].delete();
      tail_before[q].delete();
      halt_expected[q] = 0;
      cpl_mask[q].delete();
    endfunction

    function void cq_head_written(int q, int value);
      if (value < cq_size[q]) cq_head[q] = value;
    endfunction

    // JOB REGISTRATION
    function tb_job new_job();
      tb_job j;
      j = new;
      j.id = next_id++;
      return j;
    endfunction

    function void submitted(tb_job j);
      j.submit_cycle = cycle;
      j.xor_groups = xor_groups;
      jobs[j.id] = j;
      open_q[j.queue].push_back(j);
      order.submitted(j.id, j.queue, j.sq_index, j.chan, j.die, j.row, j.kind());
      if (j.desc_error || j.fetch_error || j.seglist_error) return;
      if (j.kind() == 0) begin
        for (int unsigned o = 0; o < j.count * j.s_bytes(); o++) claim(j.host_addr(o), j.id);
      end
      if (j.meta_en && j.kind() != 1) begin
        for (int unsigned o = 0; o < 16 * j.count; o++) claim(j.meta_addr + o, j.id);
      end
    endfunction

    function void claim(int unsigned addr, int id);
      if (owner.exists(addr) && jobs.exists(owner[addr]) && owner[addr] != id)
        fail($sformatf("test overlaps job %0d and job %0d at %08h", owner[addr], id, addr));
      owner[addr] = id;
      mem.arm(addr, 1);
    endfunction

    function void release_job(tb_job j);
      order.ended(j.id);
      if (j.kind() == 0 && !(j.desc_error || j.fetch_error || j.seglist_error)) begin
        for (int unsigned o = 0; o < j.count * j.s_bytes(); o++) begin
          int unsigned a;
          a = j.host_addr(o);
          if (owner.exists(a) && owner[a] == j.id) owner.delete(a);
        end
      end
      if (j.meta_en) begin
        for (int unsigned o = 0; o < 16 * j.count; o++) begin
          if (owner.exists(j.meta_addr + o) && owner[j.meta_addr + o] == j.id)
            owner.delete(j.meta_addr + o);
        end
      end
      foreach (open_q[j.queue][i]) begin
        if (open_q[j.queue][i] == j) begin
          open_q[j.queue].delete(i);
          break;
        end
      end
      jobs.delete(j.id);
    endfunction

    function int open_jobs();
      return jobs.num();
    endfunction

    function int open_jobs_of(int q);
      return open_q[q].size();
    endfunction

    // Reset drops every job without a completion.
    function void block_reset();
      tb_job all[$];
      foreach (jobs[id]) all.push_back(jobs[id]);
      foreach (all[i]) release_job(all[i]);
      order.block_reset();
      owner.delete();
      outstanding.delete();
      error_bursts.delete();
      xor_share = 1;
      xor_groups = '{default: 0};
      for (int q = 0; q < 8; q++) begin
        q_live[q] = 0;
        cpl_mask[q].delete();
      end
      irq_status = 0;
      irq_mask = 0;
      irq_maybe = 0;
      irq_mbx_mask = 0;
      mbx_notes.delete();
      mbx_cap = '{default: 0};
    endfunction

    // READ CHECKS
    function bit read_allowed(int unsigned addr, int beats);
      for (int b = 0; b < beats; b++) begin
        int unsigned lo;
        bit ok;
        lo = (addr & ~32'hF) + 16 * b;
        ok = 0;
        for (int q = 0; q < 8; q++) begin
          if (q_live[q] && lo + 15 >= sq_base[q] && lo < sq_base[q] + 32 * sq_size[q]) ok = 1;
        end
        foreach (jobs[id]) begin
          int n;
          n = jobs[id].nsegs > 16 || jobs[id].desc_error ? 17 : jobs[id].nsegs;
          if (!jobs[id].fetch_error && lo + 15 >= jobs[id].seg_addr &&
              lo < jobs[id].seg_addr + 8 * n) ok = 1;
        end
        if (!ok) return 0;
      end
      return 1;
    endfunction

    // WRITE MONITOR
    function int cq_queue_of(int unsigned addr);
      for (int q = 0; q < 8; q++) begin
        if (q_live[q] && addr >= cq_base[q] && addr < cq_base[q] + 32 * cq_size[q]) return q;
      end
      return -1;
    endfunction

    function wr_burst on_aw(int unsigned addr, int len);
      wr_burst b;
      int q;
      b = new;
      b.addr = addr;
      b.len = len;
      b.serial = write_serial++;
      outstanding.push_back(b);
      q = cq_queue_of(addr);
      if (q >= 0) begin
        int index;
        index = (addr - cq_base[q]) / 32;
        if ((index + 1) % cq_size[q] == cq_head[q])
          fail($sformatf("queue %0d completion at %0d while the ring is full (head %0d)", q, index,
                         cq_head[q]));
      end
      return b;
    endfunction

    function void on_write_byte(wr_burst b, int unsigned addr, byte unsigned value);
      int q;
      q = cq_queue_of(addr);
      if (q >= 0) begin
        int index;
        int k;
        index = (addr - cq_base[q]) / 32;
        k = (addr - cq_base[q]) % 32;
        cpl_bytes[q][index][k] = value;
        if (!cpl_mask[q].exists(index)) cpl_mask[q][index] = 0;
        cpl_mask[q][index][k] = 1'b1;
        mem.bus_write(addr, value);
        if (k == 7) check_order(q, index);
        return;
      end
      if (!owner.exists(addr)) begin
        if (!b.error)
          fail($sformatf("unexpected write of %02h at %08h (burst at %08h, %0d beats)", value, addr,
                         b.addr, b.len + 1));
        b.error = 1;
        return;
      end
      if (b.owners.size() == 0 || b.owners[$] != owner[addr]) b.owners.push_back(owner[addr]);
      mem.bus_write(addr, value);
    endfunction

    // Every data and metadata write of the job must have its response before the entry.
    function void check_order(int q, int index);
      int sq_index;
      tb_job j;
      sq_index = {cpl_bytes[q][index][5], cpl_bytes[q][index][4]} & 'h3FF;
      j = find_job(q, {cpl_bytes[q][index][1], cpl_bytes[q][index][0]}, sq_index,
                   cpl_bytes[q][index][2][3:0]);
      if (j == null)
        foreach (open_q[q][i]) if (open_q[q][i].tag == {cpl_bytes[q][index][1], cpl_bytes[q][index][0]}) j = open_q[q][i];
      if (j == null) return;
      foreach (outstanding[i]) begin
        if (outstanding[i].addr >= cq_base[q] && outstanding[i].addr < cq_base[q] + 32 * cq_size[q])
          continue;
        foreach (outstanding[i].owners[k]) begin
          if (outstanding[i].owners[k] == j.id)
            fail($sformatf("queue %0d completion of tag %0h written before the response of its write at %08h",
                           q, j.tag, outstanding[i].addr));
        end
      end
    endfunction

    function void on_b(wr_burst b, bit error);
      int q;
      foreach (outstanding[i]) begin
        if (outstanding[i] == b) begin
          outstanding.delete(i);
          break;
        end
      end
      if (error) error_bursts.push_back(b);
      q = cq_queue_of(b.addr);
      if (q < 0) return;
      for (int unsigned a = b.addr & ~32'h1F; a < (b.addr & ~32'hF) + 16 * (b.len + 1); a += 32) begin
        int index;
        index = (a - cq_base[q]) / 32;
        if (cpl_mask[q].exists(index) && cpl_mask[q][index] == '1) begin
          completion(q, index, error);
          cpl_mask[q].delete(index);
        end
      end
    endfunction

    // Open job of an entry: by tag and index, or by index for a fetch error.
    function tb_job find_job(int q, int tag, int sq_index, int status);
      foreach (open_q[q][i]) begin
        if (open_q[q][i].sq_index != sq_index) continue;
        if (status == ST_FETCH_ERROR ? open_q[q][i].fetch_error : open_q[q][i].tag == tag)
          return open_q[q][i];
      end
      return null;
    endfunction

    // COMPLETION CHECK
    function void completion(int q, int index, bit error);
      int unsigned got[8];
      int sq_index;
      int status;
      tb_job j;
      for (int w = 0; w < 8; w++)
        got[w] = {cpl_bytes[q][index][4*w+3], cpl_bytes[q][index][4*w+2],
                  cpl_bytes[q][index][4*w+1], cpl_bytes[q][index][4*w]};
      sq_index = got[1] & 'h3FF;
      status = (got[0] >> 16) & 'hF;
      if ($test$plusargs("verbose"))
        $display("%0d: completion q %0d at %0d%s: %08h %08h %08h %08h %08h %08h", cycle, q, index,
                 error ? " (error response)" : "", got[0], got[1], got[2], got[3], got[4], got[5]);
      if (index != cq_next[q])
        fail($sformatf("queue %0d completion at index %0d, expected %0d", q, index, cq_next[q]));
      j = find_job(q, got[0] & 'hFFFF, sq_index, status);
      if (j == null && status != ST_FETCH_ERROR) begin
        foreach (open_q[q][i]) if (open_q[q][i].tag == (got[0] & 'hFFFF)) j = open_q[q][i];
        if (j != null)
          fail($sformatf("queue %0d tag %0h: SQ_INDEX %0d, descriptor was at %0d", q, j.tag,
                         sq_index, j.sq_index));
      end
      if (j == null) begin
        fail($sformatf("queue %0d completion for sq index %0d with no open job (dw0 %08h)", q,
                       sq_index, got[0]));
        return;
      end
      if (error) begin
        if (!j.cpl_error) fail($sformatf("queue %0d completion write error not injected", q));
        halt_expected[q] = 1;
        irq_set(8 + q);
        j.status_seen = status;
        j.done = 1;
        release_job(j);
        return;
      end
      if (j.cpl_error) fail($sformatf("queue %0d completion write got no error", q));
      check_entry(j, got, cq_phase[q]);
      cq_next[q] = (cq_next[q] + 1) % cq_size[q];
      if (cq_next[q] == 0) cq_phase[q] = !cq_phase[q];
      tail_change_at[q].push_back(cycle);
      tail_before[q].push_back(cq_tail_count[q]);
      if (tail_change_at[q].size() > 64) begin
        void'(tail_change_at[q].pop_front());
        void'(tail_before[q].pop_front());
      end
      cq_tail_count[q]++;
      irq_set(q);
      if (status == ST_FETCH_ERROR) begin
        halt_expected[q] = 1;
        irq_set(8 + q);
      end
      completions++;
      foreach (xor_notes[i]) if (xor_notes[i].job_id == j.id) xor_notes[i].ended = cycle;
      entries_by_status[status]++;
      cover_completion(j, status);
      j.done = 1;
      release_job(j);
    endfunction

    function void decode_raw(tb_job j, int sector, sector_read r, output int nbits,
                             output byte unsigned data[]);
      byte unsigned code[MAX_L];
      byte unsigned d[1024];
      int positions[72];
      int s;
      int p;
      s = j.s_bytes();
      p = parity_len(j.t());
      for (int i = 0; i < s + p; i++) code[i] = i < s ? r.raw[i] : ~r.raw[i];
      nbits = ilc_m_decode(j.t(), s, code, positions);
      data = new[s];
      if (nbits < 0) return;
      for (int i = 0; i < s; i++) d[i] = code[i];
      ilc_m_scramble(j.row, sector, s, d);
      for (int i = 0; i < s; i++) data[i] = d[i];
    endfunction

    function void decode_meta(tb_job j, sector_read r, output longint unsigned w0,
                              output longint unsigned w1, output bit dbl);
      int base;
      longint unsigned raw0;
      longint unsigned raw1;
      int r0;
      int r1;
      base = j.s_bytes() + parity_len(j.t());
      raw0 = 0;
      raw1 = 0;
      for (int k = 0; k < 8; k++) begin
        raw0 |= longint'(r.raw[base + k]) << (8 * k);
        raw1 |= longint'(r.raw[base + 9 + k]) << (8 * k);
      end
      r0 = ilc_m_secded_decode(raw0, int'(~r.raw[base + 8]) & 'hFF, w0);
      r1 = ilc_m_secded_decode(raw1, int'(~r.raw[base + 17]) & 'hFF, w1);
      dbl = r0 == 2 || r1 == 2;
    endfunction

    // RECOVERY
    byte unsigned rcv_reads[RCV_MAX_READS * MAX_L];
    int rcv_rows[RCV_MAX_READS];
    int rcv_positions[78];
    int rcv_lrb[6];
    int rcv_apply[MBX_POS_MAX];
    int rcv_stage_count[6];
    int rcv_failed;
    int rcv_max_flips;
    int rcv_max_decoder_flips;
    int rcv_max_chase_flips;     // flips at the least reliable positions
    int rcv_max_mbx_flips;
    int rcv_mbx_timeouts;

    // XOR REBUILD
    // Copies of XOR_SHARE and XOR_GROUP as firmware last wrote them, and the rebuilds the model
    // expects per queue. A rebuild cut short by an end the test caused counts as failed, with
    // its LAST code left to the test (xor_last of -1).
    int xor_share = 1;
    int unsigned xor_groups[4];
    int xor_ok[8];
    int xor_failed[8];
    int xor_last;
    int xor_rebuilt_sectors;
    int xor_failed_sectors;
    int xor_short_sectors;
    int xor_sizes[int];
    bit rcv_rebuilt;             // set by rcv_outcome for a sector delivered by a rebuild
    xor_note xor_notes[$];
    byte unsigned xor_member_reads[31 * MAX_L];

    function void xor_register_write(int unsigned addr, int unsigned data);
      if (addr == R_XOR_SHARE) xor_share = data[4:0] > 16 ? 16 : data[4:0];
      if (addr >= R_XOR_GROUP && addr < R_XOR_GROUP + 16) xor_groups[(addr - R_XOR_GROUP) / 4] = data;
      order.xor_group = xor_groups;
    endfunction

    // First whole read of every member at the target's row and sector since the job began,
    // in group order, members without one left out.
    function int xor_gather(tb_job j, int sector, int members[$], xor_note note);
      int len;
      int n;
      len = sector_len(j.t(), j.s_bytes());
      n = 0;
      foreach (members[m]) begin
        sector_read found[$];
        sector_read first;
        first = null;
        store.reads_of(members[m] / 8, members[m] % 8, j.row, sector, j.submit_cycle, found);
        foreach (found[f])
          if (first == null && found[f].first == 0 && found[f].last == len - 1) first = found[f];
        if (first == null) continue;
        check_offsets(j, sector, first, 0, 0);
        for (int b = 0; b < len; b++) xor_member_reads[n * len + b] = first.raw[b];
        n++;
      end
      return n;
    endfunction

    // No member data-out of a rebuild may end after its target's completion, since the target's
    // slot is the accumulator and is freed only once no member read is outstanding. The slot
    // itself cannot be seen at the ports.
    function void xor_final();
      foreach (xor_notes[i]) begin
        xor_note n;
        n = xor_notes[i];
        if (n.ended == 0) continue;
        foreach (n.members[m]) begin
          sector_read found[$];
          store.reads_of(n.members[m] / 8, n.members[m] % 8, n.row, n.sector, n.since, found);
          foreach (found[f])
            if (found[f].last_cycle >= n.ended)
              fail($sformatf("tag %0h sector %0d: member %0d.%0d data-out ends at %0d, after the target's completion at %0d",
                             n.tag, n.sector, n.members[m] / 8, n.members[m] % 8,
                             found[f].last_cycle, n.ended));
        end
      end
    endfunction

    // SECTOR AGE
    sector_age ages[$];
    longint unsigned age_start;  // set by rcv_outcome for the sector it judged
    bit age_rcv;
    bit age_mbx;

    // MAILBOX
    function longint mbx_key(int id, int sector);
      return longint'(id) * 64 + sector;
    endfunction

    // Firmware's answer for a sector, the last one standing when the sector ends.
    function void mbx_answer(tb_job j, int sector, int answer, int positions[$]);
      mbx_note note;
      note = new;
      note.answer = answer;
      note.positions = positions;
      note.cycle = cycle;
      mbx_notes[mbx_key(j.id, sector)] = note;
    endfunction

    function mbx_note mbx_note_of(tb_job j, int sector);
      if (mbx_notes.exists(mbx_key(j.id, sector))) return mbx_notes[mbx_key(j.id, sector)];
      return null;
    endfunction

    // MBX_CAP write: returns 0 when the sum over the queues would pass four.
    function bit mbx_cap_written(int q, int value);
      int sum;
      sum = value & 7;
      for (int k = 0; k < 8; k++) if (k != q) sum += mbx_cap[k];
      if (sum > 4) return 0;
      mbx_cap[q] = value & 7;
      return 1;
    endfunction

    // A read of a sector must be at the offsets of its retry-table row.
    function void check_offsets(tb_job j, int sector, sector_read r, int index, int row);
      int unsigned want;
      want = retry_rows[j.ptype][row];
      if (pack_offsets(r.ofs) != want)
        fail($sformatf("tag %0h chan %0d die %0d sector %0d: read %0d at offsets %08h, expected row %0d of page type %0d (%08h)",
                       j.tag, j.chan, j.die, sector, index, pack_offsets(r.ofs), row, j.ptype, want));
    endfunction

    // Outcome of a sector in a recovering mode from the whole reads the die returned for it
    // and firmware's mailbox answer. Returns 0 delivered, 1 failed, 2 when the block stopped
    // short of the reads it needs, 3 when its mailbox slot timed out.
    function int rcv_outcome(tb_job j, int sector, sector_read found[$], output int nbits,
                             output bit recovered, output byte unsigned data[],
                             output longint unsigned w0, output longint unsigned w1,
                             output bit dbl);
      sector_read whole[$];
      byte unsigned host[1024];
      byte unsigned raw[MAX_L];
      mbx_note note;
      int answer;
      int apply_count;
      int len;
      int nreads;
      int needed;
      int stage;
      int source;
      int meta_status;
      int result;
      int members[$];
      int group_size;
      int nmembers;
      xor_note xnote;
      bit loose;
      len = sector_len(j.t(), j.s_bytes());
      loose = j.timeout_ok || j.alt_status.size() != 0;
      foreach (found[f]) if (found[f].first == 0 && found[f].last == len - 1) whole.push_back(found[f]);
      nreads = whole.size() > RCV_MAX_READS ? RCV_MAX_READS : whole.size();
      age_start = whole.size() != 0 ? whole[0].last_cycle : 0;
      for (int r = 0; r < nreads; r++)
        for (int b = 0; b < len; b++) rcv_reads[r * len + b] = whole[r].raw[b];
      note = mbx_note_of(j, sector);
      answer = note == null ? MBX_TIMEOUT : note.answer;
      apply_count = 0;
      if (note != null) begin
        foreach (note.positions[k]) if (k < MBX_POS_MAX) rcv_apply[k] = note.positions[k];
        apply_count = note.positions.size();
      end
      group_size = xor_members_of(j.xor_groups, j.chan, j.die, members);
      xnote = new;
      nmembers = (j.mode & MODE_XOR_EN) != 0 && group_size >= 2 ? xor_gather(j, sector, members, xnote) : 0;
      result = ilc_m_rcv_sector_xor(j.mode, chase_share, note != null || mbx_cap[j.queue] != 0,
                                    answer, apply_count, rcv_apply, xor_share, 0, group_size, j.row,
                                    sector, nreads, rcv_reads, nmembers, xor_member_reads,
                                    rcv_rows, needed, stage, source, host, w0, w1, nbits,
                                    meta_status, rcv_positions, rcv_lrb);
      rcv_rebuilt = 0;
      if (stage == STAGE_XOR) begin
        int first_failed;
        // The sector age bound of recovery does not hold for a rebuild
        age_start = 0;
        xnote.job_id = j.id;
        xnote.tag = j.tag;
        xnote.chan = j.chan;
        xnote.die = j.die;
        xnote.row = j.row;
        xnote.sector = sector;
        xnote.members = members;
        xnote.since = j.submit_cycle;
        xor_notes.push_back(xnote);
        cov.xor_group(group_size);
        if (xor_sizes.exists(group_size)) xor_sizes[group_size]++;
        else xor_sizes[group_size] = 1;
        if (j.xor_cut_ok) begin
          // Ended by the test: UNCORRECTABLE, or a discard the job's own status shows
          xor_short_sectors++;
          if (!loose) xor_failed[j.queue]++;
          xor_last = -1;
          result = 1;
        end else if (loose) begin
          if (result == 2) return 2;
          rcv_rebuilt = result == 0;
        end else if (result == 1) begin
          byte unsigned image[MAX_L];
          byte unsigned xhost[1024];
          longint unsigned x0;
          longint unsigned x1;
          int xbits;
          int xmeta;
          void'(ilc_m_xor_rebuild(j.t(), j.s_bytes(), j.row, sector, group_size - 1,
                                  xor_member_reads, image, xhost, x0, x1, xbits, xmeta,
                                  first_failed));
          xor_failed[j.queue]++;
          xor_failed_sectors++;
          xor_last = first_failed >= 0 ? XOR_LAST_MEMBER_DECODE : XOR_LAST_CHECK;
        end else if (result == 0) begin
          xor_ok[j.queue]++;
          xor_rebuilt_sectors++;
          xor_last = XOR_LAST_REBUILT;
          rcv_rebuilt = 1;
        end else if (!loose) begin
          // Members not yet granted are cancelled once a granted member fails its decode, so
          // the members read must hold a failing one
          byte unsigned image[MAX_L];
          byte unsigned xhost[1024];
          longint unsigned x0;
          longint unsigned x1;
          int xbits;
          int xmeta;
          first_failed = -1;
          if (nmembers > 0)
            void'(ilc_m_xor_rebuild(j.t(), j.s_bytes(), j.row, sector, nmembers,
                                    xor_member_reads, image, xhost, x0, x1, xbits, xmeta,
                                    first_failed));
          if (first_failed < 0)
            fail($sformatf("tag %0h chan %0d die %0d sector %0d: rebuild with %0d of %0d member reads and none failing its decode",
                           j.tag, j.chan, j.die, sector, nmembers, group_size - 1));
          else xor_failed_sectors++;
          xor_failed[j.queue]++;
          xor_last = first_failed >= 0 ? XOR_LAST_MEMBER_DECODE : -1;
          result = 1;
        end
      end
      if (result == 3 && note == null && !loose)
        fail($sformatf("tag %0h chan %0d die %0d sector %0d: mailbox sector with no firmware answer",
                       j.tag, j.chan, j.die, sector));
      dbl = (meta_status & 3) != 0;
      recovered = result == 0 && stage != 0;
      age_rcv = stage != 0 || result != 0 || whole.size() > 1;
      age_mbx = stage == STAGE_MBX || note != null;
      data = new[j.s_bytes()];
      for (int b = 0; b < j.s_bytes(); b++) data[b] = host[b];

      // Rows in order, and no read past the one that decided
      for (int r = 0; r < nreads && r < needed; r++) check_offsets(j, sector, whole[r], r, rcv_rows[r]);
      if (whole.size() > needed)
        fail($sformatf("tag %0h chan %0d die %0d sector %0d: %0d reads, the model needs %0d (stage %0d)",
                       j.tag, j.chan, j.die, sector, whole.size(), needed, stage));
      if (result == 2) begin
        if (!loose)
          fail($sformatf("tag %0h chan %0d die %0d sector %0d: stopped after %0d reads, the model needs %0d",
                         j.tag, j.chan, j.die, sector, nreads, needed));
        return 2;
      end
      cover_rcv_sector(j, whole, result, stage, source, nbits, note);
      rcv_stage_count[stage]++;
      if (result == 3) begin
        rcv_mbx_timeouts++;
        return 3;
      end
      if (result != 0) begin
        rcv_failed++;
        return 1;
      end
      if (stage == STAGE_XOR) return 0;
      for (int b = 0; b < len; b++) raw[b] = whole[source].raw[b];
      check_flips(j, sector, stage, source, raw, host, note);
      return 0;
    endfunction

    // Flips of a delivered sector against the read it came from. A decode flips at most t
    // bits, Chase at most L more at its least reliable positions, and only the mailbox may go
    // past t + L, by exactly the positions firmware applied (a position given twice cancels).
    function void check_flips(tb_job j, int sector, int stage, int source, byte unsigned raw[MAX_L],
                              byte unsigned host[1024], mbx_note note);
      int flips;
      int t;
      int chase_l;
      t = j.t();
      chase_l = mode_chase_l(j.mode);
      flips = ilc_m_flip_distance(t, j.s_bytes(), j.row, sector, raw, host);
      if (flips > rcv_max_flips) rcv_max_flips = flips;
      case (stage)
        STAGE_MBX: begin
          int odd[int];
          int n;
          n = 8 * (j.s_bytes() + parity_len(t));
          if (note != null && note.answer == MBX_APPLY) begin
            foreach (note.positions[k]) begin
              if (odd.exists(note.positions[k])) odd.delete(note.positions[k]);
              else odd[note.positions[k]] = 1;
            end
          end
          foreach (odd[p]) raw[(n - 1 - p) / 8] ^= byte'(1 << (p % 8));
          if (flips != odd.num() || ilc_m_flip_distance(t, j.s_bytes(), j.row, sector, raw, host) != 0)
            fail($sformatf("tag %0h sector %0d: mailbox word is %0d bits from read %0d, firmware applied %0d",
                           j.tag, sector, flips, source, odd.num()));
          if (flips > rcv_max_mbx_flips) rcv_max_mbx_flips = flips;
        end
        3: begin
          int at_lrb;
          int others;
          at_lrb = 0;
          others = 0;
          for (int k = 0; k < flips && k < 78; k++) begin
            bit hit;
            hit = 0;
            for (int b = 0; b < chase_l; b++) if (rcv_lrb[b] == rcv_positions[k]) hit = 1;
            if (hit) at_lrb++;
            else others++;
          end
          if (at_lrb > chase_l || others > t)
            fail($sformatf("tag %0h sector %0d: Chase word is %0d bits from read %0d, %0d at the %0d least reliable positions",
                           j.tag, sector, flips, source, at_lrb, chase_l));
          if (others > rcv_max_decoder_flips) rcv_max_decoder_flips = others;
          if (at_lrb > rcv_max_chase_flips) rcv_max_chase_flips = at_lrb;
        end
        default: begin
          if (flips > t)
            fail($sformatf("tag %0h sector %0d: delivered word is %0d bits from read %0d, limit %0d",
                           j.tag, sector, flips, source, t));
          if (flips > rcv_max_decoder_flips) rcv_max_decoder_flips = flips;
        end
      endcase
    endfunction

    function void check_entry(tb_job j, int unsigned got[8], bit phase);
      int status;
      bit [31:0] fail_bits;
      bit [31:0] fail_free;       // bits where either value is accepted
      bit [31:0] dbl_bits;
      bit [31:0] dbl_free;
      bit [31:0] delivered;
      bit [31:0] recovered;
      bit [31:0] rebuilt;
      bit [31:0] no_meta;          // failed sectors of a recovering job: no metadata write
      int bits;
      int max_bits;
      int count_field;
      int got_status;
      int exp_entry[8];
      byte unsigned expect_data[][];
      longint unsigned expect_meta[][2];
      bit [31:0] meta_known;
      int first_age;

      status = ST_OK;
      fail_bits = 0;
      fail_free = 0;
      dbl_bits = 0;
      dbl_free = 0;
      delivered = 0;
      recovered = 0;
      rebuilt = 0;
      no_meta = 0;
      bits = 0;
      max_bits = 0;
      meta_known = 0;
      count_field = (j.desc[2] >> 8) & 'h3F;
      got_status = (got[0] >> 16) & 'hF;
      j.status_seen = got_status;
      j.fail_seen = got[2];
      expect_data = new[32];
      expect_meta = new[32];
      first_age = ages.size();

      if (j.fetch_error) begin
        status = ST_FETCH_ERROR;
        count_field = 0;
      end else if (j.desc_error) begin
        status = ST_DESC_ERROR;
        if (j.count >= 1) fail_free = (64'd1 << (j.count > 32 ? 32 : j.count)) - 1;
      end else if (j.seglist_error) begin
        status = ST_AXI_ERROR;
        fail_bits = (64'd1 << j.count) - 1;
        if (store.page_read_since(j.chan, j.die, j.row, j.submit_cycle))
          fail($sformatf("tag %0h: page read after a segment list error", j.tag));
      end else begin
        for (int i = 0; i < j.count; i++) begin
          sector_read found[$];
          sector_read data_read;
          sector_read meta_read;
          int k;
          int s;
          int p;
          k = j.first + i;
          s = j.s_bytes();
          p = parity_len(j.t());
          store.reads_of(j.chan, j.die, j.row, k, j.submit_cycle, found);
          data_read = null;
          meta_read = null;
          foreach (found[f]) begin
            if (data_read == null && found[f].first == 0 && found[f].last >= s + p - 1)
              data_read = found[f];
            if (meta_read == null && found[f].first <= s + p && found[f].last >= s + p + 17)
              meta_read = found[f];
          end
          checked_sectors++;
          if (!mode_recovers(j.mode)) begin
            if (data_read != null) check_offsets(j, k, data_read, 0, 0);
            else if (meta_read != null) check_offsets(j, k, meta_read, 0, 0);
          end

          // Recovering modes: every read of the sector goes to the model
          if (mode_recovers(j.mode)) begin
            int n;
            int result;
            bit rcv;
            bit dbl;
            result = rcv_outcome(j, k, found, n, rcv, expect_data[i], expect_meta[i][0],
                                 expect_meta[i][1], dbl);
            if (result != 2 && age_start != 0)
              age_note(j, i, age_start, age_rcv, age_mbx, result == 0);
            if (j.write_error[i]) begin
              // Not delivered, but its corrections still count
              fail_bits[i] = 1;
              dbl_free[i] = 1;
              if (status < ST_AXI_ERROR) status = ST_AXI_ERROR;
              if (result == 0) begin
                bits += n;
                if (n > max_bits) max_bits = n;
              end
              continue;
            end
            if (result == 0) begin
              delivered[i] = 1;
              recovered[i] = rcv;
              rebuilt[i] = rcv_rebuilt;
              meta_known[i] = 1;
              dbl_bits[i] = dbl;
              bits += n;
              if (n > max_bits) max_bits = n;
            end else begin
              fail_bits[i] = 1;
              dbl_bits[i] = 0;
              dbl_free[i] = 1;
              no_meta[i] = 1;
              if (result == 2 && status < ST_NAND_TIMEOUT && j.timeout_ok) status = ST_NAND_TIMEOUT;
              else if (result == 3 && status < ST_MBX_TIMEOUT) status = ST_MBX_TIMEOUT;
              else if (status < ST_UNCORRECTABLE) status = ST_UNCORRECTABLE;
            end
            continue;
          end

          // Metadata
          if (meta_read != null) begin
            bit dbl;
            decode_meta(j, meta_read, expect_meta[i][0], expect_meta[i][1], dbl);
            dbl_bits[i] = dbl;
            meta_known[i] = 1;
          end

          if (j.write_error[i]) begin
            fail_bits[i] = 1;
            if (status < ST_AXI_ERROR) status = ST_AXI_ERROR;
            dbl_free[i] = 1;
            if (j.kind() == 0 && data_read != null) begin
              int n;
              byte unsigned ignored[];
              decode_raw(j, k, data_read, n, ignored);
              if (n > 0) begin
                bits += n;
                if (n > max_bits) max_bits = n;
              end
            end
            continue;
          end

          if (j.kind() == 2) begin
            if (meta_read == null) begin
              if (j.timeout_ok) begin
                fail_bits[i] = 1;
                if (status < ST_NAND_TIMEOUT) status = ST_NAND_TIMEOUT;
              end else begin
                fail($sformatf("tag %0h sector %0d: metadata never read", j.tag, k));
              end
            end else begin
              delivered[i] = 1;
            end
            continue;
          end

          if (data_read == null) begin
            if (j.timeout_ok) begin
              fail_bits[i] = 1;
              dbl_bits[i] = 0;
              dbl_free[i] = 1;
              if (status < ST_NAND_TIMEOUT) status = ST_NAND_TIMEOUT;
            end else begin
              fail($sformatf("tag %0h sector %0d: never read", j.tag, k));
            end
            continue;
          end

          begin
            int n;
            decode_raw(j, k, data_read, n, expect_data[i]);
            cover_read(j, i, data_read, n);
            if (data_read.first == 0 && data_read.last == sector_len(j.t(), s) - 1)
              age_note(j, i, data_read.last_cycle, 0, 0, n >= 0);
            if (n < 0) begin
              fail_bits[i] = 1;
              dbl_free[i] = 1;
              if (status < ST_UNCORRECTABLE) status = ST_UNCORRECTABLE;
            end else begin
              nand_page pg;
              delivered[i] = 1;
              bits += n;
              if (n > max_bits) max_bits = n;
              pg = store.find(j.chan, j.die, j.row);
              if (pg != null && pg.err_mode == 2 && (n != 0 || expect_data[i] != pg.host[k]))
                fail($sformatf("model: clean page %0d.%0d.%06h sector %0d decodes to %0d bits",
                               j.chan, j.die, j.row, k, n));
              if (j.uncorrectable_ok && n > 0) fail_free[i] = 1;
            end
          end
        end
      end

      // Cut or broken jobs end by the cut, not by recovery
      if (j.timeout_ok || j.alt_status.size() != 0 || j.write_error != 0 || j.uncorrectable_ok)
        while (ages.size() > first_age) void'(ages.pop_back());
      for (int a = first_age; a < ages.size(); a++) begin
        ages[a].job_end = cycle;
        if (!ages[a].written) ages[a].stop = cycle;
      end

      // Accept the alternatives the test allowed.
      if (got_status != status) begin
        bit alt;
        alt = 0;
        foreach (j.alt_status[i]) if (j.alt_status[i] == got_status) alt = 1;
        if (j.uncorrectable_ok && got_status == ST_UNCORRECTABLE && status == ST_OK) begin
          alt = 1;
          status = ST_UNCORRECTABLE;
        end
        if (alt) begin
          check_memory(j, got[2], delivered & ~got[2], expect_data, expect_meta, meta_known, 1);
          check_no_meta(j, no_meta);
          if ((got[0] & 'hFFFF) != j.tag || (got[1] & 'h3FF) != j.sq_index ||
              ((got[0] >> 20) & 1) != phase)
            fail($sformatf("queue %0d tag %0h: entry %08h %08h, tag, index or phase wrong",
                           j.queue, j.tag, got[0], got[1]));
          return;
        end
      end

      if (((got[2] ^ fail_bits) & ~fail_free) == 0) fail_bits = got[2];
      if (((got[3] ^ dbl_bits) & ~dbl_free) == 0) dbl_bits = got[3];
      if (j.kind() == 1) delivered = 0;
      ilc_m_completion_rebuilt(j.fetch_error ? 0 : j.tag, status, phase, j.sq_index,
                               count_field, fail_bits, dbl_bits, bits, max_bits, recovered,
                               rebuilt, exp_entry);
      for (int w = 0; w < 8; w++) begin
        if (got[w] != exp_entry[w]) begin
          fail($sformatf("queue %0d tag %0h index %0d: entry dword %0d is %08h, expected %08h (status %0d, expected %0d)",
                         j.queue, j.tag, j.sq_index, w, got[w], exp_entry[w], got_status, status));
          break;
        end
      end
      if (status == ST_OK) delivered_sectors += j.count;
      check_memory(j, fail_bits, delivered & ~fail_bits, expect_data, expect_meta, meta_known, 0);
      check_no_meta(j, no_meta);
    endfunction

    // Sectors of a recovering job that were not delivered leave their metadata unwritten.
    function void check_no_meta(tb_job j, bit [31:0] failed);
      if (!j.meta_en || !mode_recovers(j.mode)) return;
      for (int i = 0; i < j.count; i++) begin
        if (!failed[i] || j.write_error[i]) continue;
        for (int o = 0; o < 16; o++) begin
          if (mem.was_written(j.meta_addr + 16 * i + o)) begin
            fail($sformatf("tag %0h sector %0d: metadata written for a sector not delivered",
                           j.tag, j.first + i));
            break;
          end
        end
      end
    endfunction

    // Host bytes of delivered sectors hold the expected data and other bytes are untouched.
    // Segments may overlap, so a later job offset wins at an address.
    function void check_memory(tb_job j, bit [31:0] failed, bit [31:0] delivered,
                               byte unsigned expect_data[][], longint unsigned expect_meta[][2],
                               bit [31:0] meta_known, bit loose);
      int s;
      int errors;
      byte unsigned want[int unsigned];
      bit untouched[int unsigned];
      bit skip[int unsigned];
      if (j.desc_error || j.fetch_error || j.seglist_error) return;
      s = j.s_bytes();
      errors = 0;
      if (j.kind() == 0) begin
        for (int i = 0; i < j.count; i++) begin
          for (int o = 0; o < s; o++) begin
            int unsigned a;
            a = j.host_addr(i * s + o);
            if (j.write_error[i]) skip[a] = 1;
            else if (delivered[i]) want[a] = expect_data[i][o];
            else if (!want.exists(a)) untouched[a] = 1;
          end
        end
        foreach (want[a]) begin
          if (skip.exists(a) || errors >= 4) continue;
          if (!mem.was_written(a)) begin
            if (loose) continue;
            fail($sformatf("tag %0h byte at %08h not written", j.tag, a));
            errors++;
          end else if (mem.read_byte(a) != want[a]) begin
            fail($sformatf("tag %0h byte at %08h is %02h, expected %02h", j.tag, a,
                           mem.read_byte(a), want[a]));
            errors++;
          end
        end
        foreach (untouched[a]) begin
          if (skip.exists(a) || want.exists(a) || errors >= 4) continue;
          if (mem.was_written(a)) begin
            fail($sformatf("tag %0h byte at %08h of a failed sector was written", j.tag, a));
            errors++;
          end
        end
      end
      for (int i = 0; i < j.count; i++) begin
        if (j.write_error[i]) continue;
        if (j.meta_en && j.kind() != 1) begin
          for (int o = 0; o < 16; o++) begin
            int unsigned a;
            byte unsigned e;
            a = j.meta_addr + 16 * i + o;
            e = byte'(expect_meta[i][o / 8] >> (8 * (o % 8)));
            if (delivered[i] && !loose && !mem.was_written(a)) begin
              fail($sformatf("tag %0h sector %0d metadata byte %0d not written", j.tag,
                             j.first + i, o));
              break;
            end
            if (mem.was_written(a) && !meta_known[i]) begin
              fail($sformatf("tag %0h sector %0d metadata written but never read", j.tag,
                             j.first + i));
              break;
            end
            if (mem.was_written(a) && mem.read_byte(a) != e) begin
              fail($sformatf("tag %0h sector %0d metadata byte %0d is %02h, expected %02h",
                             j.tag, j.first + i, o, mem.read_byte(a), e));
              break;
            end
          end
        end
      end
    endfunction

    // SECTOR AGE
    // K is the longest answer of a unit around the recovery controller: a soft read set (or
    // one read) of the sector's mode on its die, memory latency, and MBX_TIMEOUT for a
    // sector that reached the mailbox. A read takes the set-offset and read programs (84 bus
    // cycles), tFEAT, tR and two sector data-outs, one of them another die's on the channel.
    function void age_note(tb_job j, int i, longint unsigned start, bit in_rcv, bit in_mbx,
                           bit delivered);
      sector_age a;
      longint unsigned k;
      longint unsigned read;
      longint unsigned written;
      int t_r;
      int t_feat;
      int beats;
      a = new;
      a.job_id = j.id;
      a.tag = j.tag;
      a.chan = j.chan;
      a.die = j.die;
      a.sector = j.first + i;
      a.start = start;
      a.in_rcv = in_rcv;
      t_r = 2000;
      t_feat = 60;
      if (dies[j.chan][j.die] != null) begin
        t_r = dies[j.chan][j.die].t_r;
        t_feat = dies[j.chan][j.die].t_feat;
      end
      beats = (sector_len(j.t(), j.s_bytes()) + 7) / 8 * 3;
      read = 84 + t_feat + t_r + 2 * beats;
      k = mode_soft_base(j.mode) != 0 ? mode_soft_reads(j.mode) * read : read;
      if (axi_knobs.b_lat_max > k) k = axi_knobs.b_lat_max;
      if (axi_knobs.read_lat_limit() > k) k = axi_knobs.read_lat_limit();
      if (in_mbx && mbx_timeout > k) k = mbx_timeout;
      a.place = 2 * k + 7;
      a.base = (41 + 9 * mode_retries(j.mode)) * a.place;
      written = 0;
      if (delivered && j.kind() == 0) written = cov.first_write(j.host_addr(i * j.s_bytes()), start);
      a.written = written != 0;
      a.stop = written;
      ages.push_back(a);
    endfunction

    // Sectors in recovery that started before a and had not ended, on any channel, because
    // Chase and the mailbox serve every channel.
    function int age_ahead(sector_age a);
      int n;
      n = 0;
      foreach (ages[b])
        if (ages[b] != a && ages[b].in_rcv && ages[b].start < a.start && ages[b].stop > a.start) n++;
      return n;
    endfunction

    // Checked once every job has completed, since a sector still open counts as ahead only
    // when its own end is known.
    function void age_report();
      longint unsigned deadline[$];
      longint unsigned job_deadline[int];
      longint unsigned worst_age;
      longint unsigned worst_bound;
      real worst_ratio;
      real rcv_ratio;
      int worst;
      int rcv_worst;
      int rcv_count;
      worst = -1;
      rcv_worst = -1;
      rcv_count = 0;
      worst_ratio = 0.0;
      rcv_ratio = 0.0;
      foreach (ages[a]) begin
        longint unsigned d;
        d = ages[a].start + (1 + age_ahead(ages[a])) * ages[a].base + ages[a].place;
        deadline.push_back(d);
        if (!job_deadline.exists(ages[a].job_id) || d > job_deadline[ages[a].job_id])
          job_deadline[ages[a].job_id] = d;
      end

      // A sector that was not written ends with its job's completion, which waits for every
      // sector of the job.
      foreach (ages[a]) begin
        longint unsigned age;
        longint unsigned bound;
        real ratio;
        if (!ages[a].written) deadline[a] = job_deadline[ages[a].job_id];
        age = ages[a].stop - ages[a].start;
        bound = deadline[a] - ages[a].start;
        ratio = real'(age) / real'(bound);
        if (ages[a].stop > deadline[a])
          fail($sformatf("tag %0h chan %0d die %0d sector %0d: age %0d cycles, bound %0d (%s)",
                         ages[a].tag, ages[a].chan, ages[a].die, ages[a].sector, age, bound,
                         ages[a].written ? "host write" : "completion"));
        if (worst < 0 || ratio > worst_ratio) begin
          worst = a;
          worst_ratio = ratio;
        end
        if (ages[a].in_rcv) begin
          rcv_count++;
          if (rcv_worst < 0 || ratio > rcv_ratio) begin
            rcv_worst = a;
            rcv_ratio = ratio;
          end
        end
      end
      if (worst < 0) begin
        $display("sector age: no sector checked");
        return;
      end
      $display("sector age: %0d sectors, worst age %0d cycles against a bound of %0d (ratio %0.3f), tag %0h sector %0d",
               ages.size(), ages[worst].stop - ages[worst].start, deadline[worst] - ages[worst].start,
               worst_ratio, ages[worst].tag, ages[worst].sector);
      if (rcv_worst >= 0)
        $display("sector age in recovery: %0d sectors, worst age %0d cycles against a bound of %0d (ratio %0.3f), tag %0h sector %0d",
                 rcv_count, ages[rcv_worst].stop - ages[rcv_worst].start,
                 deadline[rcv_worst] - ages[rcv_worst].start, rcv_ratio, ages[rcv_worst].tag,
                 ages[rcv_worst].sector);
    endfunction

    // INTERRUPT
    function void irq_set(int b);
      irq_status[b] = 1;
      irq_set_cycle[b] = cycle;
    endfunction

    // Firmware cleared the bits in value with a W1C write.
    function void irq_cleared(bit [15:0] value);
      for (int b = 0; b < 16; b++) begin
        if (value[b]) begin
          if (irq_status[b] && cycle - irq_set_cycle[b] < 16) irq_maybe[b] = 1;
          irq_status[b] = 0;
        end
      end
    endfunction

    // A read of IRQ_STATUS: bits set long ago must read 1, bits clear and not maybe must read 0.
    function void irq_read(bit [15:0] value, longint unsigned issued);
      for (int b = 0; b < 16; b++) begin
        if (irq_status[b] && irq_set_cycle[b] + 16 < issued && !value[b])
          fail($sformatf("IRQ_STATUS bit %0d reads 0", b));
        if (!irq_status[b] && !irq_maybe[b] && value[b] && b < 8)
          fail($sformatf("IRQ_STATUS bit %0d reads 1 with no event", b));
        // A bit set again after the clear stays set, because the read may
        // have been sampled before the register caught up with the event.
        if (irq_maybe[b]) begin
          irq_maybe[b] = 0;
          if (!irq_status[b]) begin
            irq_status[b] = value[b];
            irq_set_cycle[b] = issued;
          end
        end
        if (b >= 8 && value[b] && !irq_status[b]) begin
          irq_status[b] = 1;
          irq_set_cycle[b] = issued;
        end
      end
    endfunction

    // Called every cycle with o_irq. Rise and fall may lag the model by 32 cycles.
    function void irq_tick(bit irq);
      bit want;
      if ((irq_maybe & irq_mask) != 0 || irq_mask[15:8] != 0 || irq_mbx_mask != 0) begin
        irq_wrong_since = 0;
        return;
      end
      want = (irq_status & irq_mask) != 0;
      if (irq !== want) begin
        if (irq_wrong_since == 0) irq_wrong_since = cycle;
        else if (cycle - irq_wrong_since > 32) begin
          fail($sformatf("o_irq is %b, expected %b (status %04h mask %04h)", irq, want,
                         irq_status, irq_mask));
          irq_wrong_since = 0;
        end
      end else begin
        irq_wrong_since = 0;
      end
    endfunction

    // CQ_TAIL read: the value must be the count at some point of the access.
    // Every count held from 16 cycles before the read was issued is accepted,
    // because a slow host can return several completion responses during one
    // register access.
    function void cq_tail_read(int q, int value, longint unsigned issued);
      int now_v;
      bit seen;
      now_v = cq_tail_count[q] % cq_size[q];
      seen = value == now_v;
      foreach (tail_change_at[q][i])
        if (tail_change_at[q][i] + 16 >= issued && value == tail_before[q][i] % cq_size[q]) seen = 1;
      if (!seen)
        fail($sformatf("queue %0d CQ_TAIL reads %0d, expected %0d", q, value, now_v));
    endfunction

    // COVERAGE
    function void cover_completion(tb_job j, int status);
      int busy;
      busy = 0;
      for (int q = 0; q < 8; q++) if (open_q[q].size() != 0) busy++;
      cov.queues_busy(busy);
      cov.job_done(j.mode, status, status != ST_FETCH_ERROR && status != ST_DESC_ERROR);
    endfunction

    // A sector judged on its first read alone.
    function void cover_read(tb_job j, int index, sector_read r, int nbits);
      longint unsigned last;
      last = r.last_cycle;
      if (j.kind() == 0) begin
        longint unsigned written;
        written = cov.first_write(j.host_addr(index * j.s_bytes()), r.last_cycle);
        if (nbits >= 0 && written > last) last = written;
        if (nbits >= 0 || (j.status_seen != ST_ABORTED && j.status_seen != ST_CHANNEL_RESET))
          cov.sector_end(nbits < 0 ? ilc_tb_cover_pkg::END_UNCORRECTABLE :
                         (nbits == 0 ? ilc_tb_cover_pkg::END_FAST : ilc_tb_cover_pkg::END_HARD));
      end
      cov.data_held(j.chan, r.first_cycle, last);
    endfunction

    // A sector of a recovering mode, with the model's verdict on all its reads. A sector cut
    // by an abort or a channel reset is left out, since the cut ended it.
    function void cover_rcv_sector(tb_job j, sector_read whole[$], int result, int stage,
                                   int source, int nbits, mbx_note note);
      int step;
      int nsoft;
      int first_soft;
      int total;
      longint unsigned last;
      if (whole.size() == 0) return;
      nsoft = mode_soft_reads(j.mode);
      first_soft = 1 + mode_retries(j.mode);
      total = first_soft + (mode_soft_base(j.mode) != 0 ? nsoft : 0);
      if (mode_soft_base(j.mode) != 0 && whole.size() >= total)
        cov.soft_series(nsoft, 0, j.chan, whole[first_soft].first_cycle, whole[total - 1].last_cycle);
      if (stage == STAGE_MBX && whole.size() >= total + nsoft)
        cov.soft_series(nsoft, 1, j.chan, whole[total].first_cycle,
                        whole[total + nsoft - 1].last_cycle);

      // Slot and recovery count held from the first read to the last event seen
      last = whole[whole.size() - 1].last_cycle;
      if (note != null && note.cycle > last) last = note.cycle;
      if (result == 0) begin
        longint unsigned written;
        written = cov.first_write(j.host_addr((whole[0].sector - j.first) * j.s_bytes()), last);
        if (written > last) last = written;
      end
      cov.data_held(j.chan, whole[0].first_cycle, last);
      if (stage != 0 || result != 0) cov.recovery_held(j.chan, j.die, j.queue, whole[0].last_cycle, last);

      if (result == 2) return;
      if (result != 0 && (j.status_seen == ST_ABORTED || j.status_seen == ST_CHANNEL_RESET)) return;
      case (stage)
        0: step = result != 0 ? ilc_tb_cover_pkg::END_UNCORRECTABLE :
                  (nbits == 0 ? ilc_tb_cover_pkg::END_FAST : ilc_tb_cover_pkg::END_HARD);
        1: step = result != 0 ? ilc_tb_cover_pkg::END_UNCORRECTABLE :
                  ilc_tb_cover_pkg::END_RETRY + source - 1;
        2: step = result != 0 ? ilc_tb_cover_pkg::END_UNCORRECTABLE : ilc_tb_cover_pkg::END_SOFT;
        3: step = result != 0 ? ilc_tb_cover_pkg::END_UNCORRECTABLE :
                  ilc_tb_cover_pkg::END_CHASE + mode_chase_l(j.mode) - 1;
        STAGE_XOR: return;
        default: begin
          if (result == 3) step = ilc_tb_cover_pkg::END_MBX_TIMEOUT;
          else if (result == 0) step = nbits == 0 ? ilc_tb_cover_pkg::END_MBX_CLEAN :
                                                    ilc_tb_cover_pkg::END_MBX_ACCEPT;
          else if (note == null) step = ilc_tb_cover_pkg::END_UNCORRECTABLE;
          else if (note.answer == MBX_APPLY && note.positions.size() != 0)
            step = ilc_tb_cover_pkg::END_MBX_WRONG;
          else step = ilc_tb_cover_pkg::END_MBX_RELEASE;
        end
      endcase
      cov.sector_end(step);
    endfunction
  endclass

  scoreboard sb = new;

endpackage
