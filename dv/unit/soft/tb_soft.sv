// Testbench of ilc_soft: random soft-read sets on four lanes checked against a reference.
module tb;
  import ilc_pkg::*;

  localparam int MAX_CODE = 1024 + 126;
  localparam int MAX_L = MAX_CODE + META_BYTES;
  localparam int MAX_READS = 5;
  localparam int RUNNERS = 2;                    // sets in progress per lane
  localparam int NUM_RUNNERS = RUNNERS * NUM_CHAN;
  localparam int LRB_LIMIT = 16;
  localparam int CLEAR_DELAY = 2;                // cycles from a read 0 sof until the valid is low
  localparam int WATCHDOG = 4_000_000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // PLUSARGS
  int seed = 1;
  int sets = 6;          // sets per runner
  int reset_pct = 0;     // sets cut by a channel reset
  int fast_pct = 30;     // reads streamed at four bytes a cycle
  int ready_pct = 50;    // idle cycles with the port ready
  int other_pct = 20;    // plain sectors streamed between soft reads
  int sweep = 0;         // channel reset swept across the selection tail
  int errors = 0;
  bit trace = 1'b0;

  // DUT
  logic [NUM_CHAN-1:0]       chan_rst = '0;
  stream_t                   strm [NUM_CHAN];
  sect_ctx_t                 ctx [NUM_CHAN];
  soft_tag_t                 soft_tag [NUM_CHAN];
  logic [NUM_CHAN-1:0]       sp_valid;
  logic [NUM_CHAN-1:0]       sp_ready;
  soft_req_t                 sp_req [NUM_CHAN];
  logic [NUM_CHAN-1:0]       sp_rvalid;
  logic [SOFT_WORD_BITS-1:0] sp_rdata [NUM_CHAN];
  lrb_t                      lrb [NUM_SOFT_SLOTS];

  ilc_soft u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_chan_rst  (chan_rst),
    .i_strm      (strm),
    .i_strm_ctx  (ctx),
    .i_strm_soft (soft_tag),
    .o_sp_valid  (sp_valid),
    .i_sp_ready  (sp_ready),
    .o_sp_req    (sp_req),
    .i_sp_rvalid (sp_rvalid),
    .i_sp_rdata  (sp_rdata),
    .o_lrb       (lrb)
  );

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // SOFT STORE MODEL
  // A request is registered when taken, reaches the RAM in the next cycle,
  // and its read data shows in the cycle after that. Ready drops at random
  // in cycles without a request, which the design must not depend on.
  logic [SOFT_WORD_BITS-1:0] mem [NUM_SOFT_SLOTS][SOFT_WORDS];
  logic [NUM_CHAN-1:0]       ready_idle = '1;
  logic [NUM_CHAN-1:0]       taken_r = '0;
  soft_req_t                 taken_req_r [NUM_CHAN];

  assign sp_ready = sp_valid | ready_idle;

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      ready_idle[c] <= $urandom_range(99) < ready_pct;
      sp_rvalid[c] <= 1'b0;
      if (taken_r[c]) begin
        if (taken_req_r[c].we) begin
          mem[taken_req_r[c].soft_slot][taken_req_r[c].word] <= taken_req_r[c].wdata;
        end else begin
          sp_rvalid[c] <= 1'b1;
          sp_rdata[c] <= mem[taken_req_r[c].soft_slot][taken_req_r[c].word];
        end
      end
      taken_r[c] <= rst_n && sp_valid[c] && sp_ready[c];
      taken_req_r[c] <= sp_req[c];
      if (rst_n && sp_valid[c] && int'(sp_req[c].word) >= SOFT_WORDS) begin
        fail($sformatf("lane %0d: word %0d outside the soft slot", c, sp_req[c].word));
      end
    end
  end

  // SET PLAN
  typedef struct {
    mode_t mode;
    int    reads;
    int    code;
    int    flash;
    int    noise;      // flip rate per read, in units of 1/1000
    int    win_lo;     // noisy bit window
    int    win_hi;
  } set_t;

  byte unsigned              read_byte [NUM_RUNNERS][MAX_READS][MAX_L];
  logic [SOFT_WORD_BITS-1:0] snapshot [NUM_RUNNERS][SOFT_WORDS];

  function automatic set_t plan_set();
    set_t p;
    int   nbits;
    p.mode = '0;
    p.mode.sect_1k = 1'($urandom_range(1));
    p.mode.tsel = tsel_e'($urandom_range(5));
    p.mode.soft5 = 1'($urandom_range(1));
    p.reads = p.mode.soft5 ? 5 : 3;
    p.code = int'(code_bytes(p.mode));
    p.flash = int'(flash_bytes(p.mode));
    nbits = 8 * p.code;
    case ($urandom_range(9))
      0: p.noise = 0;
      1, 2: p.noise = 1;
      3, 4: p.noise = 10;
      5, 6: p.noise = 100;
      7: p.noise = 500;
      default: p.noise = 3;
    endcase
    p.win_lo = 0;
    p.win_hi = nbits;
    case ($urandom_range(3))
      // Noise only near the end, in the last word or across the last boundaries.
      0: p.win_lo = nbits - int'($urandom_range(400, 1));
      1: begin
        p.win_lo = int'($urandom_range(nbits - 100));
        p.win_hi = p.win_lo + int'($urandom_range(100, 1));
      end
      default: ;
    endcase
    return p;
  endfunction

  function automatic void fill_set(int run, set_t p);
    byte unsigned truth [MAX_CODE];
    for (int b = 0; b < p.code; b++) truth[b] = 8'($urandom_range(255));
    for (int i = 0; i < p.reads; i++) begin
      for (int b = 0; b < p.code; b++) begin
        byte unsigned v;
        v = truth[b];
        for (int k = 0; k < 8; k++) begin
          int j;
          j = 8 * b + 7 - k;
          if (j >= p.win_lo && j < p.win_hi && $urandom_range(999) < p.noise) v[k] = ~v[k];
        end
        read_byte[run][i][b] = v;
      end
      for (int b = p.code; b < p.flash; b++) read_byte[run][i][b] = 8'($urandom_range(255));
    end
  endfunction

  // REFERENCE
  function automatic int count_of(int run, set_t p, int j);
    int n;
    n = 0;
    for (int i = 0; i < p.reads; i++) n += int'(read_byte[run][i][j / 8][7 - j % 8]);
    return n;
  endfunction

  // Six positions of least r, earlier bits first among equal r.
  function automatic lrb_t expected_lrb(int run, set_t p);
    lrb_t e;
    int   got;
    int   nbits;
    e = '0;
    e.valid = 1'b1;
    got = 0;
    nbits = 8 * p.code;
    for (int r = 1; r <= 5 && got < L_MAX; r += 2) begin
      for (int j = 0; j < nbits && got < L_MAX; j++) begin
        int cnt;
        int rel;
        cnt = count_of(run, p, j);
        rel = (2 * cnt > p.reads) ? 2 * cnt - p.reads : p.reads - 2 * cnt;
        if (rel == r) begin
          e.pos[got] = POS_W'(nbits - 1 - j);
          e.rel[got] = 3'(r);
          got++;
        end
      end
    end
    return e;
  endfunction

  // Codeword positions hold their counts. The rest of the last word keeps its
  // old value or is zero, and later words are untouched.
  function automatic void check_counts(int run, int slot, set_t p);
    int nbits;
    int last_word;
    int bad;
    nbits = 8 * p.code;
    last_word = (nbits - 1) / SOFT_POS;
    bad = 0;
    for (int w = 0; w < SOFT_WORDS; w++) begin
      for (int k = 0; k < SOFT_POS; k++) begin
        int         j;
        logic [2:0] got;
        logic [2:0] old;
        j = w * SOFT_POS + k;
        got = mem[slot][w][3*k+:3];
        old = snapshot[run][w][3*k+:3];
        if (j < nbits) begin
          if (int'(got) != count_of(run, p, j) && bad++ < 5) begin
            fail($sformatf("slot %0d: count of bit %0d is %0d, expected %0d", slot, j, got,
                           count_of(run, p, j)));
          end
        end else if (w == last_word) begin
          if (got !== old && got != 3'd0 && bad++ < 5) begin
            fail($sformatf("slot %0d: position %0d past the codeword changed to %0d", slot, k,
                           got));
          end
        end else if (got !== old && bad++ < 5) begin
          fail($sformatf("slot %0d: word %0d past the codeword was written", slot, w));
        end
      end
    end
  endfunction

  // SOFT SLOTS
  // Slot c is reserved for lane c, and slots 4 to 7 are shared. must_low marks
  // slots whose positions must not be valid from low_from on.
  bit     slot_busy [NUM_SOFT_SLOTS];
  bit     must_low [NUM_SOFT_SLOTS];
  longint low_from [NUM_SOFT_SLOTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
        if (must_low[s] && cycle >= low_from[s] && lrb[s].valid) begin
          fail($sformatf("soft slot %0d: positions valid before the set ended (cycle %0d)", s,
                         cycle));
        end
      end
    end
  end

  task automatic take_slot(int c, output int slot, input int only = -1);
    slot = -1;
    while (slot < 0) begin
      if (only >= 0) begin
        if (!slot_busy[only]) slot = only;
      end else if (!slot_busy[c] && $urandom_range(3) != 0) begin
        slot = c;
      end else begin
        int first;
        first = int'($urandom_range(NUM_SOFT_SLOTS - 1, SOFT_RSV));
        for (int k = 0; k < NUM_SOFT_SLOTS - SOFT_RSV && slot < 0; k++) begin
          int s;
          s = SOFT_RSV + (first - SOFT_RSV + k) % (NUM_SOFT_SLOTS - SOFT_RSV);
          if (!slot_busy[s]) slot = s;
        end
      end
      if (slot < 0) @(posedge clk);
    end
    slot_busy[slot] = 1'b1;
  endtask

  // LANE OWNERSHIP
  // One sector streams on a lane at a time. A channel reset ends every set
  // in progress on its lane, which the runners see through the epoch.
  bit lane_taken [NUM_CHAN];
  int lane_epoch [NUM_CHAN];

  task automatic take_lane(int c);
    while (lane_taken[c]) @(posedge clk);
    lane_taken[c] = 1'b1;
  endtask

  function automatic void drop_lane(int c);
    lane_taken[c] = 1'b0;
  endfunction

  // STREAM
  int     sets_done = 0;
  int     sets_cut = 0;
  int     n3_sets = 0;
  int     n5_sets = 0;
  int     sets_1k = 0;
  int     fast_reads = 0;
  int     other_sectors = 0;
  int     rel_seen [6];
  longint lrb_latency_max = 0;

  task automatic idle_beat(int c);
    strm[c] <= '0;
    soft_tag[c] <= '0;
  endtask

  bit code_in [NUM_CHAN];  // last codeword byte of a centre read driven

  // Streams one sector (a soft read when tag.valid is set). A read cut at
  // beat cut_at stops there.
  task automatic stream_sector(int c, int run, set_t p, soft_tag_t tag, int cut_at,
                               output longint eof_cycle, output bit cut);
    int offset;
    bit fast;
    int beats;
    fast = $urandom_range(99) < fast_pct;
    if (fast && tag.valid) fast_reads++;
    offset = 0;
    beats = 0;
    cut = 1'b0;
    eof_cycle = 0;
    while (offset < p.flash) begin
      stream_t b;
      int      n;
      if (cut_at >= 0 && beats == cut_at) begin
        cut = 1'b1;
        @(posedge clk);
        idle_beat(c);
        return;
      end
      if (!fast) begin
        while ($urandom_range(99) < 35) begin
          @(posedge clk);
          idle_beat(c);
        end
      end
      n = fast ? 4 : int'($urandom_range(4, 1));
      if (n > p.flash - offset) n = p.flash - offset;
      b = '0;
      b.valid = 1'b1;
      b.sof = (offset == 0);
      b.eof = (offset + n == p.flash);
      b.nbytes = 3'(n);
      b.offset = SECLEN_W'(offset);
      b.slot = SLOT_W'(c);
      for (int k = 0; k < 4; k++) begin
        if (k < n && tag.valid) begin
          b.data[8*k+:8] = read_byte[run][tag.idx][offset+k];
        end else begin
          b.data[8*k+:8] = 8'($urandom_range(255));
        end
        b.meta_mask[k] = (k < n) && (offset + k >= p.code);
      end
      @(posedge clk);
      strm[c] <= b;
      soft_tag[c] <= tag;
      ctx[c] <= '0;
      ctx[c].mode <= p.mode;
      ctx[c].rkind <= !tag.valid ? RK_NORMAL : tag.centre ? RK_CENTRE : RK_SOFT;
      ctx[c].chan <= CHAN_W'(c);
      if (tag.valid) begin
        if (b.sof && tag.idx == 0) begin
          must_low[tag.soft_slot] = 1'b1;
          low_from[tag.soft_slot] = cycle + 1 + CLEAR_DELAY;
        end
        // The positions may rise once the centre read's last codeword byte is in.
        if (tag.centre && offset < p.code && offset + n >= p.code) begin
          must_low[tag.soft_slot] = 1'b0;
          code_in[c] = 1'b1;
        end
        if (trace && (b.sof || b.eof)) begin
          $display("%0d lane %0d slot %0d read %0d %s", cycle + 2, c, tag.soft_slot, tag.idx,
                   b.sof ? "sof" : "eof");
        end
      end
      eof_cycle = cycle + 2;
      offset += n;
      beats++;
    end
    @(posedge clk);
    idle_beat(c);
  endtask

  task automatic channel_reset(int c);
    repeat ($urandom_range(3)) @(posedge clk);
    lane_epoch[c]++;
    chan_rst[c] <= 1'b1;
    repeat ($urandom_range(8, 1)) @(posedge clk);
    chan_rst[c] <= 1'b0;
  endtask

  // Ends a set that a channel reset cut: its positions stay invalid.
  task automatic abandon_set(int slot);
    repeat ($urandom_range(20)) @(posedge clk);
    sets_cut++;
    slot_busy[slot] = 1'b0;
  endtask

  task automatic run_set(int c, int run, int only_slot = -1);
    set_t      p;
    soft_tag_t tag;
    int        slot;
    int        epoch;
    int        cut_read;
    int        cut_beat;
    longint    eof_cycle;
    bit        cut;
    p = plan_set();
    fill_set(run, p);
    take_slot(c, slot, only_slot);
    for (int w = 0; w < SOFT_WORDS; w++) snapshot[run][w] = mem[slot][w];
    epoch = lane_epoch[c];

    // A cut read is stopped inside its stream, or, with cut_beat at the
    // flash length, just after its end. Centre reads are cut inside only.
    cut_read = -1;
    cut_beat = -1;
    if (int'($urandom_range(99)) < reset_pct) begin
      cut_read = int'($urandom_range(p.reads - 1));
      cut_beat = ($urandom_range(3) == 0 && cut_read < p.reads - 1) ? p.flash
                 : int'($urandom_range(p.flash / 4 - 1, 1));
    end

    tag.valid = 1'b1;
    tag.soft_slot = SOFT_W'(slot);
    for (int i = 0; i < p.reads; i++) begin
      take_lane(c);
      if (lane_epoch[c] != epoch) begin
        drop_lane(c);
        abandon_set(slot);
        return;
      end
      tag.idx = 3'(i);
      tag.centre = (i == p.reads - 1);
      stream_sector(c, run, p, tag, (i == cut_read && cut_beat < p.flash) ? cut_beat : -1,
                    eof_cycle, cut);
      if (i == cut_read) begin
        channel_reset(c);
        drop_lane(c);
        abandon_set(slot);
        return;
      end

      // With resets in the run, the lane is held until the positions rise,
      // so that a reset of another set cannot cut the selection short.
      if (i < p.reads - 1 || reset_pct == 0) drop_lane(c);
      if (i < p.reads - 1) begin
        repeat (($urandom_range(3) == 0) ? 0 : int'($urandom_range(30))) @(posedge clk);
      end
    end

    // The centre read has ended: positions must rise within the limit.
    while (!lrb[slot].valid) begin
      if (cycle - eof_cycle > LRB_LIMIT) begin
        fail($sformatf("slot %0d: positions not valid %0d cycles after the centre eof", slot,
                       LRB_LIMIT));
        break;
      end
      @(posedge clk);
    end
    if (cycle - eof_cycle > lrb_latency_max) lrb_latency_max = cycle - eof_cycle;
    if (reset_pct != 0) drop_lane(c);
    if (lrb[slot].valid) begin
      lrb_t e;
      e = expected_lrb(run, p);
      if (lrb[slot] !== e) begin
        for (int k = 0; k < L_MAX; k++) begin
          $display("  entry %0d: got pos %0d r %0d, expected pos %0d r %0d", k, lrb[slot].pos[k],
                   lrb[slot].rel[k], e.pos[k], e.rel[k]);
        end
        fail($sformatf("lane %0d slot %0d: wrong positions (N %0d, %0d bytes, noise %0d)", c, slot,
                       p.reads, p.code, p.noise));
      end
      for (int k = 0; k < L_MAX; k++) rel_seen[e.rel[k]]++;
    end
    check_counts(run, slot, p);
    sets_done++;
    if (p.reads == 3) n3_sets++;
    else n5_sets++;
    if (p.mode.sect_1k) sets_1k++;
    slot_busy[slot] = 1'b0;
  endtask

  task automatic run_sets(int c, int run);
    repeat ($urandom_range(40)) @(posedge clk);
    for (int k = 0; k < sets; k++) begin
      run_set(c, run);
      repeat ($urandom_range(10)) @(posedge clk);
    end
  endtask

  // Plain sectors of other dies share the lane with the soft reads.
  bit runs_over = 1'b0;

  task automatic run_others(int c);
    while (!runs_over) begin
      repeat ($urandom_range(400, 50)) @(posedge clk);
      if ($urandom_range(99) < other_pct) begin
        set_t      p;
        soft_tag_t tag;
        longint    eof_cycle;
        bit        cut;
        p = plan_set();
        tag = '0;
        take_lane(c);
        stream_sector(c, 0, p, tag, -1, eof_cycle, cut);
        drop_lane(c);
        other_sectors++;
      end
    end
  endtask

  task automatic run_lane(int c);
    fork
      run_sets(c, RUNNERS * c);
      run_sets(c, RUNNERS * c + 1);
    join
  endtask

  // RESET SWEEP
  // A channel reset lands in each cycle from the centre read's last codeword
  // beat to the end of the selection. The positions must be either risen and
  // correct in the cycle the reset takes effect, or never rise. The reset is
  // held until the read's metadata beats are over, and the lane's next set on
  // the same soft slot is then checked in full.
  localparam int SWEEP_SPAN = LRB_LIMIT + 4;

  int sweep_kept [NUM_CHAN];
  int sweep_cut [NUM_CHAN];
  int sweep_first_kept [NUM_CHAN];

  task automatic sweep_set(int c, int run, int delay);
    set_t      p;
    soft_tag_t tag;
    int        slot;
    longint    eof_cycle;
    bit        cut;
    bit        held;
    p = plan_set();
    fill_set(run, p);
    take_slot(c, slot, c);
    take_lane(c);
    tag.valid = 1'b1;
    tag.soft_slot = SOFT_W'(slot);
    code_in[c] = 1'b0;
    held = 1'b0;
    fork
      begin
        for (int i = 0; i < p.reads; i++) begin
          tag.idx = 3'(i);
          tag.centre = (i == p.reads - 1);
          stream_sector(c, run, p, tag, -1, eof_cycle, cut);
        end
      end
      begin
        wait (code_in[c]);
        repeat (delay) @(posedge clk);
        lane_epoch[c]++;
        chan_rst[c] <= 1'b1;
        @(posedge clk);
        held = lrb[slot].valid;
        if (held) begin
          lrb_t e;
          e = expected_lrb(run, p);
          if (lrb[slot] !== e) fail($sformatf("lane %0d delay %0d: positions wrong before the reset", c, delay));
        end
      end
    join
    for (int k = 0; k < 40 || chan_rst[c]; k++) begin
      @(posedge clk);
      if (k >= 2) chan_rst[c] <= 1'b0;
      if (!held && lrb[slot].valid) begin
        fail($sformatf("lane %0d delay %0d: positions rose after the reset cut the selection", c, delay));
        break;
      end
    end
    if (held) begin
      sweep_kept[c]++;
      if (sweep_first_kept[c] < 0) sweep_first_kept[c] = delay;
    end else begin
      sweep_cut[c]++;
    end
    drop_lane(c);
    slot_busy[slot] = 1'b0;
    sets_cut++;
  endtask

  task automatic sweep_lane(int c);
    sweep_first_kept[c] = -1;
    repeat ($urandom_range(40)) @(posedge clk);
    for (int delay = 0; delay <= SWEEP_SPAN; delay++) begin
      sweep_set(c, RUNNERS * c, delay);
      run_set(c, RUNNERS * c, c);
    end
  endtask

  // MAIN
  string verdict;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sets=%d", sets));
    void'($value$plusargs("reset_pct=%d", reset_pct));
    void'($value$plusargs("fast_pct=%d", fast_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("other_pct=%d", other_pct));
    void'($value$plusargs("sweep=%d", sweep));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
      for (int w = 0; w < SOFT_WORDS; w++) begin
        for (int k = 0; k < SOFT_WORD_BITS; k += 32) mem[s][w][k+:32] = $urandom();
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      strm[c] = '0;
      soft_tag[c] = '0;
      ctx[c] = '0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
      if (lrb[s].valid) fail($sformatf("soft slot %0d: positions valid after reset", s));
    end
    if (sweep != 0) begin
      fork
        sweep_lane(0);
        sweep_lane(1);
        sweep_lane(2);
        sweep_lane(3);
      join
      for (int c = 0; c < NUM_CHAN; c++) begin
        $display("lane %0d reset sweep: %0d kept, %0d cut, positions kept from delay %0d", c, sweep_kept[c],
                 sweep_cut[c], sweep_first_kept[c]);
        if (sweep_kept[c] == 0 || sweep_cut[c] == 0) fail($sformatf("lane %0d: sweep missed the selection", c));
      end
    end else begin
      fork
        run_others(0);
        run_others(1);
        run_others(2);
        run_others(3);
        begin
          fork
            run_lane(0);
            run_lane(1);
            run_lane(2);
            run_lane(3);
          join
          runs_over = 1'b1;
        end
      join
    end
    repeat (20) @(posedge clk);
    $display("sets %0d checked (%0d of 3 reads, %0d of 5, %0d of 1 KiB)", sets_done, n3_sets,
             n5_sets, sets_1k);
    $display("sets cut by a channel reset %0d", sets_cut);
    $display("soft reads at four bytes a cycle %0d, plain sectors between them %0d", fast_reads,
             other_sectors);
    $display("entries by r: 1 %0d, 3 %0d, 5 %0d", rel_seen[1], rel_seen[3], rel_seen[5]);
    verdict = (lrb_latency_max <= LRB_LIMIT) ? "MET" : "MISSED";
    $display("TARGET lrb_latency_cycles %0d %0d %s", lrb_latency_max, LRB_LIMIT, verdict);
    if (errors == 0 && sets_done > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    int limit;
    limit = WATCHDOG;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

endmodule
