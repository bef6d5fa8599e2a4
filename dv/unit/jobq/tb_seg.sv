// Unit testbench of the segment unit: random admissions, late list beats and writer lookups.
module tb_seg;

  import ilc_pkg::*;
  import ilc_jobq_pkg::*;

  localparam int WATCHDOG = 3_000_000;
  localparam int STALL_LIMIT = 5_000;            // cycles without a result or a beat while work is open
  localparam int FETCH_MIN = 2;                  // first beat at least this many cycles after i_meta_we
  localparam int ERROR_STOP = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT PORTS
  logic                sbeat_valid;
  logic                sbeat_ready;
  rd_tag_t             sbeat_tag;
  logic [AXI_DW-1:0]   sbeat_data;
  logic                sbeat_err;
  logic                sbeat_last;
  logic                done_valid;
  logic [JOB_W-1:0]    done_job;
  seg_res_e            done_res;
  logic                meta_we;
  logic [JOB_W-1:0]    meta_job;
  logic                meta_en;
  logic [AXI_AW-1:4]   meta_addr;
  logic                meta_only;
  logic                skip_full;
  logic                sect_lk_valid;
  logic [JOB_W-1:0]    sect_lk_job;
  logic [SECT_W-1:0]   sect_lk_rel;
  sect_lk_t            sect_lk;
  logic                seg_lk_valid;
  logic [JOB_W-1:0]    seg_lk_job;
  logic [SEG_W-1:0]    seg_lk_idx;
  seg_lk_t             seg_lk;

  ilc_jobq_seg dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_sbeat_valid  (sbeat_valid),
      .o_sbeat_ready  (sbeat_ready),
      .i_sbeat_tag    (sbeat_tag),
      .i_sbeat_data   (sbeat_data),
      .i_sbeat_err    (sbeat_err),
      .i_sbeat_last   (sbeat_last),
      .o_done_valid   (done_valid),
      .o_done_job     (done_job),
      .o_done_res     (done_res),
      .i_meta_we      (meta_we),
      .i_meta_job     (meta_job),
      .i_meta_en      (meta_en),
      .i_meta_addr    (meta_addr),
      .i_meta_only    (meta_only),
      .o_skip_full    (skip_full),
      .i_sect_lk_valid(sect_lk_valid),
      .i_sect_lk_job  (sect_lk_job),
      .i_sect_lk_rel  (sect_lk_rel),
      .o_sect_lk      (sect_lk),
      .i_seg_lk_valid (seg_lk_valid),
      .i_seg_lk_job   (seg_lk_job),
      .i_seg_lk_idx   (seg_lk_idx),
      .o_seg_lk       (seg_lk)
  );

  // TEST SETTINGS
  string  test;
  int     seed;
  int     n_jobs;
  int     p_meta_only;                  // per cent of jobs
  int     gap_max;                      // cycles between admissions
  int     p_gap_long;                   // per cent of admissions after a gap up to 200 cycles
  int     p_delay_long;                 // per cent of lists delayed up to 1,000 cycles
  int     p_delay_mid;                  // per cent delayed up to 200
  int     p_beat_gap;                   // per cent of beat cycles left idle
  int     p_lookup;                     // per cent per cycle and lookup port
  int     hold_max;                     // cycles a finished job stays looked up
  int     p_err;                        // list kinds, per cent of list jobs
  int     p_zero;
  int     p_short;
  int     p_over;
  int     p_wrap;
  int     p_cross;                      // per cent of lists placed across a 4 KiB boundary
  int     errors = 0;
  longint cycle = 0;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic logic [127:0] rand_128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic rd_tag_t rand_tag();
    logic [$bits(rd_tag_t)-1:0] bits;
    bits = $bits(rd_tag_t)'(rand_128());
    return rd_tag_t'(bits);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= ERROR_STOP) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  // JOBS
  localparam int J_FREE = 0;
  localparam int J_WAIT = 1;                    // admitted, result not out
  localparam int J_HELD = 2;                    // result out, lookups allowed

  int           j_state     [NUM_JOBS];
  bit           j_meta_only [NUM_JOBS];
  int           j_count     [NUM_JOBS];
  bit           j_1k        [NUM_JOBS];
  int           j_segs      [NUM_JOBS];
  logic [31:0]  j_list_addr [NUM_JOBS];
  logic [31:0]  j_seg_addr  [NUM_JOBS][MAX_SEGS];
  int           j_seg_len   [NUM_JOBS][MAX_SEGS];
  int           j_sect_seg  [NUM_JOBS][MAX_SECTORS];
  int           j_sect_skip [NUM_JOBS][MAX_SECTORS];
  bit           j_err       [NUM_JOBS];
  bit           j_meta_en   [NUM_JOBS];
  logic [27:0]  j_meta_addr [NUM_JOBS];
  seg_res_e     j_res       [NUM_JOBS];
  string        j_kind      [NUM_JOBS];
  int           j_serial    [NUM_JOBS];
  longint       j_admitted  [NUM_JOBS];
  longint       j_ready     [NUM_JOBS];       // cycle from which its beats may start
  int           j_beats_sent[NUM_JOBS];
  int           j_beats     [NUM_JOBS];
  longint       j_held      [NUM_JOBS];
  longint       j_release   [NUM_JOBS];

  int order_q[$];                               // every admitted job, oldest first
  int list_q[$];                                // list jobs waiting for their beats
  int held_q[$];

  // SCOREBOARD COUNTS
  int     n_admitted = 0;
  int     n_done = 0;
  int     n_res[3] = '{0, 0, 0};
  int     n_meta_only = 0;
  int     n_kind_err = 0, n_kind_zero = 0, n_kind_short = 0, n_kind_over = 0, n_kind_wrap = 0;
  int     n_crossing = 0;
  int     n_trailing = 0;
  int     n_passing_chance = 0;                 // metadata-only jobs admitted behind a list without its beats
  int     n_sect_lk = 0, n_seg_lk = 0;
  int     n_full_cycles = 0;
  int     n_full_refused = 0;
  int     n_beats = 0;
  int     n_beat_waits = 0;                     // cycles a beat waited for o_sbeat_ready
  longint max_wait = 0;
  longint last_progress = 0;

  function automatic string res_name(seg_res_e r);
    case (r)
      SR_OK:   return "OK";
      SR_AXI:  return "AXI_ERROR";
      SR_DESC: return "DESC_ERROR";
      default: return $sformatf("code %0d", r);
    endcase
  endfunction

  function automatic string job_text(int j);
    if (j_meta_only[j]) return $sformatf("job %0d (#%0d, metadata-only)", j, j_serial[j]);
    return $sformatf("job %0d (#%0d, %s list of %0d segments, %0d sectors of %0d, admitted at %0d, %0d of %0d beats sent)",
                     j, j_serial[j], j_kind[j], j_segs[j], j_count[j], j_1k[j] ? 1024 : 512,
                     j_admitted[j], j_beats_sent[j], j_beats[j]);
  endfunction

  // LIST MAKING
  // Lengths that add up to exactly need bytes over segs entries.
  task automatic split_lengths(int j, int segs, int need);
    int left;
    int sect_bytes;
    sect_bytes = j_1k[j] ? 1024 : 512;
    left = need;
    for (int i = 0; i < segs; i++) begin
      int len;
      int most;
      most = left - (segs - 1 - i);
      if (i == segs - 1) begin
        len = left;
      end else if (chance(30)) begin
        len = rand_range(1, most < 40 ? most : 40);
      end else if (chance(40) && most >= sect_bytes) begin
        len = sect_bytes * rand_range(1, most / sect_bytes);
        if (len > most / 2 && chance(50)) len = sect_bytes;
      end else begin
        int hi;
        hi = most / (segs - i) * 2;
        if (hi < 1) hi = 1;
        if (hi > most) hi = most;
        len = rand_range(1, hi);
      end
      j_seg_len[j][i] = len;
      left -= len;
    end
  endtask

  task automatic make_list(int j);
    int need;
    int sum;
    int sect_bytes;
    int pick;
    bit zero;
    sect_bytes = j_1k[j] ? 1024 : 512;
    need = j_count[j] * sect_bytes;
    j_segs[j] = chance(20) ? 1 : rand_range(1, MAX_SEGS);
    for (int i = 0; i < MAX_SEGS; i++) begin
      j_seg_addr[j][i] = $urandom;
      j_seg_len[j][i] = 0;
    end
    split_lengths(j, j_segs[j], need);
    j_err[j] = 1'b0;
    j_kind[j] = "exact";

    // Kind of list
    pick = rand_range(0, 99);
    if (pick < p_err) begin
      j_err[j] = 1'b1;
      j_kind[j] = "read-error";
      n_kind_err++;
      if (chance(30)) j_seg_len[j][rand_range(0, j_segs[j] - 1)] = 0;
    end else if (pick < p_err + p_zero) begin
      j_seg_len[j][rand_range(0, j_segs[j] - 1)] = 0;
      if (chance(30)) j_seg_len[j][j_segs[j] - 1] = 0;
      if (chance(30)) j_seg_len[j][rand_range(0, j_segs[j] - 1)] += 70000;
      j_kind[j] = "zero-length";
      n_kind_zero++;
    end else if (pick < p_err + p_zero + p_short) begin
      int k;
      int cut;
      k = rand_range(0, j_segs[j] - 1);
      while (j_seg_len[j][k] < 2) k = (k + 1) % j_segs[j];
      cut = chance(50) ? 1 : rand_range(1, j_seg_len[j][k] - 1);
      j_seg_len[j][k] -= cut;
      j_kind[j] = "short";
      n_kind_short++;
    end else if (pick < p_err + p_zero + p_short + p_over) begin
      if (j_segs[j] < MAX_SEGS && chance(50)) begin
        int extra;
        extra = rand_range(1, MAX_SEGS - j_segs[j]);
        for (int i = 0; i < extra; i++) j_seg_len[j][j_segs[j] + i] = rand_range(1, 5000);
        j_segs[j] += extra;
        n_trailing++;
      end else begin
        j_seg_len[j][rand_range(0, j_segs[j] - 1)] += chance(50) ? rand_range(1, 64) : rand_range(1, 40000);
      end
      j_kind[j] = "oversize";
      n_kind_over++;
    end else if (pick < p_err + p_zero + p_short + p_over + p_wrap) begin
      // The low 16 bits of the sum end below need, the whole sum above it
      int k;
      k = rand_range(0, j_segs[j] - 1);
      if (chance(50)) begin
        j_seg_len[j][k] += 65536 - (j_seg_len[j][k] > 1 ? 1 : 0);
      end else begin
        j_seg_len[j][k] += 65536 * rand_range(1, 200) + rand_range(0, 3);
      end
      j_kind[j] = "over-64k";
      n_kind_wrap++;
    end

    // Expected result
    sum = 0;
    zero = 1'b0;
    for (int i = 0; i < j_segs[j]; i++) begin
      sum += j_seg_len[j][i];
      if (j_seg_len[j][i] == 0) zero = 1'b1;
      if (j_seg_len[j][i] >= (1 << SEGLEN_W)) $fatal(1, "testbench: segment length %0d too long", j_seg_len[j][i]);
    end
    if (j_err[j]) j_res[j] = SR_AXI;
    else if (zero || sum < need) j_res[j] = SR_DESC;
    else j_res[j] = SR_OK;

    // Sector starts
    for (int rel = 0; rel < j_count[j]; rel++) begin
      int offset;
      int base;
      offset = rel * sect_bytes;
      base = 0;
      j_sect_seg[j][rel] = -1;
      for (int i = 0; i < j_segs[j]; i++) begin
        if (j_sect_seg[j][rel] < 0 && offset >= base && offset < base + j_seg_len[j][i]) begin
          j_sect_seg[j][rel] = i;
          j_sect_skip[j][rel] = offset - base;
        end
        base += j_seg_len[j][i];
      end
    end

    // List place, some across a 4 KiB boundary
    if (chance(p_cross)) begin
      j_list_addr[j] = {$urandom} & 32'hFFFF_F000;
      j_list_addr[j] = j_list_addr[j] + 32'h1000 - 32'(8 * rand_range(1, j_segs[j] > 1 ? j_segs[j] - 1 : 1));
    end else begin
      j_list_addr[j] = {$urandom} & 32'hFFFF_FFF8;
    end
    j_beats[j] = ((j_list_addr[j][3] ? 8 : 0) + 8 * j_segs[j] + 15) / 16;
  endtask

  // ADMISSION
  longint next_admit = 0;
  bit     skip_full_q = 1'b0;                   // o_skip_full in the cycle before the current one

  task automatic admit();
    int free[$];
    int j;
    for (int i = 0; i < NUM_JOBS; i++) if (j_state[i] == J_FREE) free.push_back(i);
    if (free.size() == 0) return;
    j = free[rand_range(0, free.size() - 1)];

    j_state[j] = J_WAIT;
    j_serial[j] = n_admitted;
    j_admitted[j] = cycle;
    j_meta_only[j] = chance(p_meta_only);
    j_1k[j] = chance(40);
    j_count[j] = chance(20) ? 1 : rand_range(1, j_1k[j] ? 16 : 32);
    j_meta_en[j] = j_meta_only[j] ? 1'b1 : chance(60);
    j_meta_addr[j] = chance(10) ? 28'hFFF_FFFF - 28'(rand_range(0, 40)) : 28'($urandom);
    j_beats_sent[j] = 0;
    j_beats[j] = 0;
    if (j_meta_only[j]) begin
      j_segs[j] = 0;
      j_res[j] = SR_OK;
      j_kind[j] = "none";
      j_err[j] = 1'b0;
      n_meta_only++;
      foreach (list_q[i]) begin
        if (j_beats_sent[list_q[i]] == 0) begin
          n_passing_chance++;
          break;
        end
      end
    end else begin
      int delay;
      make_list(j);
      if (chance(p_delay_long)) delay = rand_range(0, 1000);
      else if (chance(p_delay_mid)) delay = rand_range(0, 200);
      else delay = rand_range(0, 12);
      j_ready[j] = cycle + FETCH_MIN + delay;
      list_q.push_back(j);
    end
    order_q.push_back(j);
    n_admitted++;

    meta_we <= 1'b1;
    meta_job <= JOB_W'(j);
    meta_en <= j_meta_en[j];
    meta_addr <= j_meta_addr[j];
    meta_only <= j_meta_only[j];
  endtask

  task automatic drive_admission();
    meta_we <= 1'b0;
    meta_job <= JOB_W'($urandom);
    meta_en <= 1'($urandom);
    meta_addr <= 28'($urandom);
    meta_only <= 1'($urandom);
    if (n_admitted >= n_jobs || cycle < next_admit) return;
    if (skip_full) begin
      n_full_refused++;
      return;
    end
    admit();
    next_admit = cycle + 1 + (chance(p_gap_long) ? rand_range(0, 200) : rand_range(0, gap_max));
  endtask

  // LIST BEATS
  int           cur_job = -1;
  logic [127:0] cur_data[$];
  rd_tag_t      cur_tag[$];
  bit           cur_last[$];
  bit           cur_err[$];

  task automatic build_beats(int j);
    int lead;
    int n;
    int first_burst;
    logic [31:0] beat_addr;
    rd_tag_t tag;
    cur_data.delete();
    cur_tag.delete();
    cur_last.delete();
    cur_err.delete();
    lead = j_list_addr[j][3] ? 8 : 0;
    n = j_beats[j];
    beat_addr = j_list_addr[j] & 32'hFFFF_FFF0;
    first_burst = (4096 - int'(beat_addr[11:0])) / 16;
    if (first_burst >= n) first_burst = n;
    else n_crossing++;
    for (int b = 0; b < n; b++) begin
      logic [127:0] data;
      bit second;
      data = rand_128();
      for (int half = 0; half < 2; half++) begin
        int at;
        at = b * 16 + half * 8 - lead;
        if (at >= 0 && at / 8 < j_segs[j]) data[half*64+:64] = {8'h00, 24'(j_seg_len[j][at/8]), j_seg_addr[j][at/8]};
      end
      second = b >= first_burst;
      tag = rand_tag();
      tag.kind = RD_SEG;
      tag.job = JOB_W'(j);
      tag.segs = SEGS_W'(j_segs[j]);
      tag.count = COUNT_W'(j_count[j]);
      tag.sect_1k = j_1k[j];
      tag.skip_lo = second ? 1'b0 : j_list_addr[j][3];
      tag.first = !second;
      tag.last = second || first_burst == n;
      cur_data.push_back(data);
      cur_tag.push_back(tag);
      cur_last.push_back(b == first_burst - 1 || b == n - 1);
      cur_err.push_back(1'b0);
    end
    if (j_err[j]) begin
      cur_err[rand_range(0, n - 1)] = 1'b1;
      if (chance(30)) cur_err[rand_range(0, n - 1)] = 1'b1;
    end
  endtask

  task automatic drive_beats();
    if (sbeat_valid && !sbeat_ready) begin
      n_beat_waits++;
      return;
    end
    if (sbeat_valid) begin
      j_beats_sent[cur_job]++;
      n_beats++;
      last_progress = cycle;
      if (j_beats_sent[cur_job] == j_beats[cur_job]) cur_job = -1;
    end
    if (cur_job < 0 && list_q.size() != 0 && j_ready[list_q[0]] <= cycle) begin
      cur_job = list_q.pop_front();
      build_beats(cur_job);
    end
    if (cur_job >= 0 && !chance(p_beat_gap)) begin
      int b;
      b = j_beats_sent[cur_job];
      sbeat_valid <= 1'b1;
      sbeat_tag <= cur_tag[b];
      sbeat_data <= cur_data[b];
      sbeat_err <= cur_err[b];
      sbeat_last <= cur_last[b];
    end else begin
      sbeat_valid <= 1'b0;
      sbeat_tag <= rand_tag();
      sbeat_data <= rand_128();
      sbeat_err <= 1'($urandom);
      sbeat_last <= 1'($urandom);
    end
  endtask

  // RESULTS
  task automatic check_result();
    int j;
    int at;
    if ($isunknown(done_valid)) begin
      fail("o_done_valid unknown");
      return;
    end
    if (!done_valid) return;
    j = int'(done_job);
    last_progress = cycle;
    at = -1;
    foreach (order_q[i]) begin
      if (order_q[i] == j) begin
        at = i;
        break;
      end
    end
    if (at < 0) begin
      fail($sformatf("result %s for job %0d, which is not waiting for one", res_name(done_res), j));
      return;
    end
    if (at != 0) begin
      fail($sformatf("result of %s ahead of %s", job_text(j), job_text(order_q[0])));
    end
    order_q.delete(at);
    if (!j_meta_only[j] && j_beats_sent[j] != j_beats[j]) begin
      fail($sformatf("result of %s before its last beat", job_text(j)));
    end
    if (done_res != j_res[j]) begin
      fail($sformatf("%s: result %s, expected %s", job_text(j), res_name(done_res), res_name(j_res[j])));
    end
    n_done++;
    if (int'(done_res) < 3) n_res[int'(done_res)]++;
    if (cycle - j_admitted[j] > max_wait) max_wait = cycle - j_admitted[j];
    j_state[j] = J_HELD;
    j_held[j] = cycle;
    j_release[j] = cycle + (j_res[j] == SR_OK ? rand_range(2, hold_max) : rand_range(0, 4));
    held_q.push_back(j);
  endtask

  // LOOKUPS
  // A sector lookup is answered two cycles after its request, a segment lookup in the next cycle.
  typedef struct {
    bit            valid;
    int            job;
    int            index;
  } lk_t;

  lk_t sect_req[3];
  lk_t seg_req[2];

  function automatic bit in_lookup(int j);
    for (int s = 0; s < 3; s++) if (sect_req[s].valid && sect_req[s].job == j) return 1'b1;
    for (int s = 0; s < 2; s++) if (seg_req[s].valid && seg_req[s].job == j) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_lookups();
    if (sect_req[2].valid) begin
      int j;
      int rel;
      logic [31:0] addr;
      j = sect_req[2].job;
      rel = sect_req[2].index;
      addr = {j_meta_addr[j], 4'h0} + 32'(16 * rel);
      n_sect_lk++;
      if (sect_lk.meta_en !== j_meta_en[j] || (j_meta_en[j] && sect_lk.meta_addr !== addr)) begin
        fail($sformatf("sector lookup of %s sector %0d: metadata %0b %08h, expected %0b %08h",
                       job_text(j), rel, sect_lk.meta_en, sect_lk.meta_addr, j_meta_en[j], addr));
      end
      if (!j_meta_only[j] && (sect_lk.seg !== SEG_W'(j_sect_seg[j][rel]) ||
                              sect_lk.seg_skip !== SEGLEN_W'(j_sect_skip[j][rel]))) begin
        fail($sformatf("sector lookup of %s sector %0d: segment %0d skip %0d, expected %0d skip %0d",
                       job_text(j), rel, sect_lk.seg, sect_lk.seg_skip, j_sect_seg[j][rel], j_sect_skip[j][rel]));
      end
    end
    if (seg_req[1].valid) begin
      int j;
      int idx;
      j = seg_req[1].job;
      idx = seg_req[1].index;
      n_seg_lk++;
      if (seg_lk.addr !== j_seg_addr[j][idx] || seg_lk.len !== SEGLEN_W'(j_seg_len[j][idx]) ||
          seg_lk.last !== (idx == j_segs[j] - 1)) begin
        fail($sformatf("segment lookup of %s entry %0d: %08h length %0d last %0b, expected %08h length %0d last %0b",
                       job_text(j), idx, seg_lk.addr, seg_lk.len, seg_lk.last,
                       j_seg_addr[j][idx], j_seg_len[j][idx], idx == j_segs[j] - 1));
      end
    end
    sect_req[2] = sect_req[1];
    sect_req[1] = sect_req[0];
    seg_req[1] = seg_req[0];
  endtask

  task automatic drive_lookups();
    int ready[$];
    sect_req[0].valid = 1'b0;
    seg_req[0].valid = 1'b0;
    foreach (held_q[i]) begin
      if (j_res[held_q[i]] == SR_OK && j_held[held_q[i]] + 2 <= cycle && cycle < j_release[held_q[i]])
        ready.push_back(held_q[i]);
    end
    if (ready.size() != 0 && chance(p_lookup)) begin
      sect_req[0].valid = 1'b1;
      sect_req[0].job = ready[rand_range(0, ready.size() - 1)];
      sect_req[0].index = rand_range(0, j_count[sect_req[0].job] - 1);
    end
    if (ready.size() != 0 && chance(p_lookup)) begin
      int j;
      j = ready[rand_range(0, ready.size() - 1)];
      if (!j_meta_only[j]) begin
        seg_req[0].valid = 1'b1;
        seg_req[0].job = j;
        seg_req[0].index = rand_range(0, j_segs[j] - 1);
      end
    end
    sect_lk_valid <= sect_req[0].valid;
    sect_lk_job <= sect_req[0].valid ? JOB_W'(sect_req[0].job) : JOB_W'($urandom);
    sect_lk_rel <= sect_req[0].valid ? SECT_W'(sect_req[0].index) : SECT_W'($urandom);
    seg_lk_valid <= seg_req[0].valid;
    seg_lk_job <= seg_req[0].valid ? JOB_W'(seg_req[0].job) : JOB_W'($urandom);
    seg_lk_idx <= seg_req[0].valid ? SEG_W'(seg_req[0].index) : SEG_W'($urandom);
  endtask

  task automatic release_jobs();
    for (int i = held_q.size() - 1; i >= 0; i--) begin
      int j;
      j = held_q[i];
      if (cycle >= j_release[j] && !in_lookup(j)) begin
        j_state[j] = J_FREE;
        held_q.delete(i);
      end
    end
  endtask

  // CYCLE
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if ($isunknown({sbeat_ready, skip_full})) fail("o_sbeat_ready or o_skip_full unknown");
      if (meta_we && skip_full_q) fail($sformatf("job %0d admitted while o_skip_full was up", meta_job));
      if (skip_full) n_full_cycles++;
      skip_full_q <= skip_full;
      check_result();
      check_lookups();
      release_jobs();
      drive_admission();
      drive_beats();
      drive_lookups();
      if (order_q.size() == 0) last_progress = cycle;
      if (cycle - last_progress > STALL_LIMIT)
        $fatal(1, "watchdog: no result or beat for %0d cycles, %0d results outstanding, oldest %s",
               STALL_LIMIT, order_q.size(), job_text(order_q[0]));
      if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
    end
  end

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "order";
    if (!$value$plusargs("jobs=%d", n_jobs)) n_jobs = 3000;
    void'($urandom(seed));

    // Mixed order, late lists and metadata-only jobs
    p_meta_only = 40;
    gap_max = 12;
    p_gap_long = 3;
    p_delay_long = 25;
    p_delay_mid = 30;
    p_beat_gap = 15;
    p_lookup = 40;
    hold_max = 60;
    p_err = 6;
    p_zero = 6;
    p_short = 8;
    p_over = 15;
    p_wrap = 4;
    p_cross = 10;
    case (test)
      "order": ;
      // List rules, short delays and busy lookups
      "lists": begin
        p_meta_only = 10;
        gap_max = 4;
        p_gap_long = 1;
        p_delay_long = 3;
        p_delay_mid = 10;
        p_beat_gap = 30;
        p_lookup = 70;
        hold_max = 150;
        p_err = 12;
        p_zero = 12;
        p_short = 14;
        p_over = 20;
        p_wrap = 10;
        p_cross = 25;
      end
      // Many metadata-only jobs queued behind late lists
      "meta": begin
        p_meta_only = 85;
        gap_max = 3;
        p_gap_long = 0;
        p_delay_long = 70;
        p_delay_mid = 20;
        p_beat_gap = 10;
        p_lookup = 50;
        hold_max = 20;
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    void'($value$plusargs("meta_pct=%d", p_meta_only));

    for (int i = 0; i < NUM_JOBS; i++) j_state[i] = J_FREE;
    sect_req[0] = '{1'b0, 0, 0};
    sect_req[1] = '{1'b0, 0, 0};
    sect_req[2] = '{1'b0, 0, 0};
    seg_req[0] = '{1'b0, 0, 0};
    seg_req[1] = '{1'b0, 0, 0};
    sbeat_valid = 1'b0;
    sbeat_tag = '0;
    sbeat_data = '0;
    sbeat_err = 1'b0;
    sbeat_last = 1'b0;
    meta_we = 1'b0;
    meta_job = '0;
    meta_en = 1'b0;
    meta_addr = '0;
    meta_only = 1'b0;
    sect_lk_valid = 1'b0;
    sect_lk_job = '0;
    sect_lk_rel = '0;
    seg_lk_valid = 1'b0;
    seg_lk_job = '0;
    seg_lk_idx = '0;

    $display("test %s seed %0d jobs %0d", test, seed, n_jobs);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while (n_admitted < n_jobs || order_q.size() != 0 || cur_job >= 0 || list_q.size() != 0 ||
           held_q.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    // Scenarios each test is for
    if (n_done != n_jobs) fail($sformatf("%0d results for %0d jobs", n_done, n_jobs));
    if (test == "order" && n_passing_chance == 0) fail("no metadata-only job behind a list without its beats");
    if (test == "lists" && (n_kind_err == 0 || n_kind_zero == 0 || n_kind_short == 0 || n_kind_over == 0 ||
                            n_kind_wrap == 0 || n_crossing == 0 || n_trailing == 0))
      fail("a list kind never made");
    if (n_res[SR_OK] == 0 || (test != "meta" && (n_res[SR_AXI] == 0 || n_res[SR_DESC] == 0)))
      fail("a result kind never seen");

    $display("%0d jobs in %0d cycles: %0d metadata-only, %0d OK, %0d AXI_ERROR, %0d DESC_ERROR, longest wait %0d",
             n_done, cycle, n_meta_only, n_res[SR_OK], n_res[SR_AXI], n_res[SR_DESC], max_wait);
    $display("lists: %0d read errors, %0d zero-length, %0d short, %0d oversize (%0d with unused entries), %0d over 64 KiB, %0d across 4 KiB, %0d beats, %0d cycles held by o_sbeat_ready",
             n_kind_err, n_kind_zero, n_kind_short, n_kind_over, n_trailing, n_kind_wrap, n_crossing, n_beats, n_beat_waits);
    $display("%0d metadata-only jobs behind a list without its beats, %0d sector and %0d segment lookups, o_skip_full up %0d cycles (%0d admissions held)",
             n_passing_chance, n_sect_lk, n_seg_lk, n_full_cycles, n_full_refused);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
