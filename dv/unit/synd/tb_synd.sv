// Testbench of ilc_synd: four channels checked against a bit-serial reference model.
module tb_synd;
  import ilc_pkg::*;

  import "DPI-C" function void ref_set_byte(input int ch, input int idx, input int val);
  import "DPI-C" function int ref_get_byte(input int ch, input int idx);
  import "DPI-C" function void ref_encode(input int ch, input int t, input int sbytes);
  import "DPI-C" function void ref_syndromes(input int ch, input int nbytes);
  import "DPI-C" function int ref_synd(input int ch, input int s);
  import "DPI-C" function int ref_check(input int lo, input int hi);

  localparam int MAX_L = 1024 + 126 + META_BYTES;
  localparam int PASS_LIMIT = 12;

  typedef struct {
    int                   slot;
    rkind_e               rkind;
    bit                   zero;
    bit                   pass;
    bit                   snap;
    logic [SYND_BITS-1:0] synd;
    logic [63:0]          word0;
    logic [63:0]          word1;
    bit                   dbl;
    xor_tag_t             xtag;
  } expect_t;

  typedef struct {
    mode_t  mode;
    rkind_e rkind;
  } plan_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // PLUSARGS
  int seed = 1;
  int sectors = 24;
  bit sync_mode = 1'b0;
  bit meta_stall = 1'b0;
  bit meta_only = 1'b0;
  int xor_pct = 0;  // share of sectors sent as rebuild members
  int errors = 0;

  // DUTS
  stream_t                strm [NUM_CHAN];
  sect_ctx_t              ctx [NUM_CHAN];
  logic [NUM_CHAN-1:0]    snap_valid;
  logic [NUM_CHAN-1:0]    snap_ready;
  logic [SLOT_W-1:0]      snap_slot [NUM_CHAN];
  logic [SYND_BITS-1:0]   snap_synd [NUM_CHAN];
  logic [NUM_CHAN-1:0]    meta_valid;
  logic [NUM_CHAN-1:0]    meta_ready;
  meta_wr_t               meta [NUM_CHAN];
  logic [NUM_CHAN-1:0]    pass_valid;
  logic [SLOT_W-1:0]      pass_slot [NUM_CHAN];
  logic [NUM_CHAN-1:0]    res_valid;
  synd_res_t              res [NUM_CHAN];
  xor_tag_t               xtag [NUM_CHAN];
  logic [NUM_CHAN-1:0]    msynd_valid;
  xor_synd_t              msynd [NUM_CHAN];

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_dut
    ilc_synd u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_strm       (strm[c]),
      .i_strm_ctx   (ctx[c]),
      .i_strm_xor   (xtag[c]),
      .o_snap_valid (snap_valid[c]),
      .i_snap_ready (snap_ready[c]),
      .o_snap_slot  (snap_slot[c]),
      .o_snap_synd  (snap_synd[c]),
      .o_meta_valid (meta_valid[c]),
      .i_meta_ready (meta_ready[c]),
      .o_meta       (meta[c]),
      .o_pass_valid (pass_valid[c]),
      .o_pass_slot  (pass_slot[c]),
      .o_res_valid  (res_valid[c]),
      .o_res        (res[c]),
      .o_msynd_valid (msynd_valid[c]),
      .o_msynd       (msynd[c])
    );
  end

  // BUFFER MODELS
  // Metadata is accepted round-robin, one a cycle, as the buffer does.
  logic [CHAN_W-1:0] meta_ptr = '0;
  logic [CHAN_W-1:0] snap_ptr = '0;
  bit                meta_hold = 1'b0;
  bit                snap_hold = 1'b0;

  function automatic logic [NUM_CHAN-1:0] rr(logic [NUM_CHAN-1:0] req, logic [CHAN_W-1:0] ptr);
    logic [NUM_CHAN-1:0] g;
    g = '0;
    for (int k = 0; k < NUM_CHAN; k++) begin
      int idx;
      idx = (int'(ptr) + k) % NUM_CHAN;
      if (g == '0 && req[idx]) g[idx] = 1'b1;
    end
    return g;
  endfunction

  always_comb begin
    meta_ready = meta_hold ? '0 : rr(meta_valid, meta_ptr);
    snap_ready = snap_hold ? '0 : rr(snap_valid, snap_ptr);
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (meta_ready[c]) meta_ptr <= CHAN_W'(c + 1);
      if (snap_ready[c]) snap_ptr <= CHAN_W'(c + 1);
    end
    meta_hold <= meta_stall && ($urandom_range(99) < 30);
    snap_hold <= $urandom_range(99) < 20;
  end

  // EXPECTATIONS
  expect_t meta_q [NUM_CHAN][$];
  expect_t snap_q [NUM_CHAN][$];
  expect_t res_q [NUM_CHAN][$];
  longint  eof_q [NUM_CHAN][$];
  bit      keep_q [NUM_CHAN][$];  // sector leaves outputs, in stream order
  int      meta_taken [NUM_CHAN];
  int      snap_taken [NUM_CHAN];
  int      res_seen [NUM_CHAN];
  int      snap_need [NUM_CHAN];
  int      pass_max = 0;
  int      clean_count = 0;
  int      dirty_count = 0;
  int      dbl_count = 0;
  int      meta_only_count = 0;
  int      soft_count = 0;
  int      member_count = 0;
  int      member_first_count = 0;
  bit      done [NUM_CHAN];

  // Builds one sector in the reference model and returns its flash bytes.
  byte unsigned sector_bytes [NUM_CHAN][MAX_L];

  function automatic void build_sector(int c, plan_t plan, int slot, output expect_t ex);
    int          s_bytes;
    int          t;
    int          p_bytes;
    int          n_err;
    int          nbits;
    logic [63:0] word [2];
    logic [7:0]  check [2];
    logic [71:0] cw;
    int          n_meta_err;

    s_bytes = plan.mode.sect_1k ? 1024 : 512;
    t = t_of(plan.mode.tsel);
    p_bytes = int'(parity_bytes(plan.mode.tsel));
    nbits = 8 * (s_bytes + p_bytes);

    for (int i = 0; i < s_bytes; i++) ref_set_byte(c, i, int'($urandom_range(255)));
    ref_encode(c, t, s_bytes);

    case ($urandom_range(19))
      0, 1, 2, 3, 4, 5, 6, 7: n_err = 0;
      8, 9, 10, 11, 12: n_err = int'($urandom_range(t, 1));
      13, 14, 15: n_err = int'($urandom_range(3, 1));
      default: n_err = t + int'($urandom_range(8, 1));
    endcase
    for (int e = 0; e < n_err; e++) begin
      int bit_pos;
      bit_pos = int'($urandom_range(nbits - 1));
      ref_set_byte(c, bit_pos / 8, ref_get_byte(c, bit_pos / 8) ^ (1 << (7 - bit_pos % 8)));
    end
    for (int i = 0; i < s_bytes + p_bytes; i++) sector_bytes[c][i] = 8'(ref_get_byte(c, i));

    ref_syndromes(c, s_bytes + p_bytes);
    ex.slot = slot;
    ex.rkind = plan.rkind;
    ex.synd = '0;
    ex.zero = 1'b1;
    for (int i = 0; i < NUM_SYND; i++) begin
      if (i < t) begin
        ex.synd[GF_M*i+:GF_M] = GF_M'(ref_synd(c, i));
        if (ref_synd(c, i) != 0) ex.zero = 1'b0;
      end
    end
    if (plan.mode.kind == KIND_META) begin
      ex.zero = 1'b1;
      ex.synd = '0;
    end
    // A metadata-only sector has no codeword, so it always passes to the writer.
    // Re-reads of a normal sector go back to recovery even when clean.
    ex.snap = !ex.zero;
    ex.pass = ex.zero && ((plan.mode.kind == KIND_NORMAL && plan.rkind == RK_NORMAL)
                          || plan.mode.kind == KIND_META);

    // Metadata words with zero, one or two flipped bits.
    ex.dbl = 1'b0;
    for (int w = 0; w < 2; w++) begin
      word[w] = {$urandom(), $urandom()};
      check[w] = 8'(ref_check(int'(word[w][31:0]), int'(word[w][63:32])));
      cw = {check[w], word[w]};
      case ($urandom_range(19))
        0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11: n_meta_err = 0;
        12, 13, 14, 15, 16: n_meta_err = 1;
        default: n_meta_err = 2;
      endcase
      if (n_meta_err > 0) begin
        int a;
        int b;
        a = int'($urandom_range(71));
        cw[a] = ~cw[a];
        if (n_meta_err == 2) begin
          do b = int'($urandom_range(71)); while (b == a);
          cw[b] = ~cw[b];
          ex.dbl = 1'b1;
        end
      end
      if (w == 0) ex.word0 = (n_meta_err == 2) ? cw[63:0] : word[w];
      else ex.word1 = (n_meta_err == 2) ? cw[63:0] : word[w];
      for (int k = 0; k < 9; k++) sector_bytes[c][s_bytes + p_bytes + 9 * w + k] = cw[8*k+:8];
    end
  endfunction

  // STREAM DRIVERS
  plan_t plans [];

  function automatic plan_t random_plan();
    plan_t p;
    p.mode = '0;
    p.mode.sect_1k = 1'($urandom_range(1));
    p.mode.tsel = tsel_e'($urandom_range(5));
    case ($urandom_range(19))
      0, 1, 2: p.mode.kind = KIND_SCRUB;
      3, 4, 5: p.mode.kind = KIND_META;
      default: p.mode.kind = KIND_NORMAL;
    endcase
    if (meta_only) p.mode.kind = KIND_META;
    case ($urandom_range(9))
      0, 1, 2, 3, 4: p.rkind = RK_NORMAL;
      5, 6: p.rkind = RK_RETRY;
      7, 8: p.rkind = RK_SOFT;
      default: p.rkind = RK_CENTRE;
    endcase
    return p;
  endfunction

  task automatic drive_channel(int c);
    expect_t      ex;
    plan_t        plan;
    int           first;
    int           last;
    int           pos;
    int           slot;

    for (int n = 0; n < sectors; n++) begin
      xor_tag_t tag;
      plan = sync_mode ? plans[n] : random_plan();
      slot = int'($urandom_range(NUM_SLOTS - 1));
      // A rebuild member is a normal read in the target's mode, with the
      // target's context, whatever its read kind.
      tag = '0;
      if (int'($urandom_range(99)) < xor_pct) begin
        plan.mode.kind = KIND_NORMAL;
        tag.valid = 1'b1;
        tag.first = 1'($urandom_range(1));
        tag.slot = SLOT_W'(slot);
        tag.num = XNUM_W'($urandom());
      end
      build_sector(c, plan, slot, ex);
      ex.xtag = tag;
      if (tag.valid) begin
        ex.pass = 1'b0;
        member_count++;
        if (tag.first) member_first_count++;
      end
      last = int'(flash_bytes(plan.mode)) - 1;
      first = (plan.mode.kind == KIND_META) ? int'(code_bytes(plan.mode)) : 0;
      // Soft reads before the centre read only feed the soft store, so they
      // must leave no result, snapshot or metadata.
      keep_q[c].push_back(tag.valid || plan.rkind != RK_SOFT);
      if (tag.valid || plan.rkind != RK_SOFT) begin
        meta_q[c].push_back(ex);
        res_q[c].push_back(ex);
        if (ex.snap) snap_q[c].push_back(ex);
      end
      if (plan.rkind == RK_SOFT && !tag.valid) soft_count++;
      else if (plan.mode.kind == KIND_META) meta_only_count++;
      else if (ex.zero) clean_count++;
      else dirty_count++;
      if (ex.dbl && plan.rkind != RK_SOFT) dbl_count++;

      pos = first;
      while (pos <= last) begin
        stream_t beat;
        int      n_bytes;
        if (!sync_mode && $urandom_range(9) == 0) begin
          repeat ($urandom_range(3, 1)) @(posedge clk);
        end
        n_bytes = sync_mode ? 4 : int'($urandom_range(4, 1));
        if (n_bytes > last - pos + 1) n_bytes = last - pos + 1;
        beat = '0;
        beat.valid = 1'b1;
        beat.sof = (pos == first);
        beat.eof = (pos + n_bytes - 1 == last);
        beat.nbytes = 3'(n_bytes);
        beat.offset = SECLEN_W'(pos);
        beat.slot = SLOT_W'(slot);
        for (int k = 0; k < n_bytes; k++) begin
          beat.data[8*k+:8] = sector_bytes[c][pos+k];
          beat.meta_mask[k] = (pos + k) >= int'(code_bytes(plan.mode));
        end
        if (beat.sof) begin
          xtag[c] <= tag;
          ctx[c] <= '{job: JOB_W'($urandom()), queue: QUEUE_W'($urandom()), chan: CHAN_W'(c),
                      die: DIE_W'($urandom()), ptype: PTYPE_W'($urandom()), row: ROW_W'($urandom()),
                      sector: SECT_W'(n), rel: SECT_W'(n), mode: plan.mode, rkind: plan.rkind};
        end
        strm[c] <= beat;
        @(posedge clk);
        strm[c] <= '0;
        pos += n_bytes;
      end
      // The tag is held to eof only, so a stale one must not matter.
      xtag[c] <= '{valid: 1'b0, first: 1'($urandom()), slot: SLOT_W'($urandom()),
                   num: XNUM_W'($urandom())};
      if (!sync_mode && $urandom_range(3) == 0) repeat ($urandom_range(40, 1)) @(posedge clk);
    end
    done[c] = 1'b1;
  endtask

  // MONITORS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (strm[c].valid && strm[c].eof) begin
          if (keep_q[c].size() == 0) begin
            $error("ch%0d: end of a sector that was not driven", c);
            errors++;
          end else if (keep_q[c].pop_front()) begin
            eof_q[c].push_back(cycle);
          end
        end

        // Results come only after their metadata and snapshot were taken.
        if (res_valid[c] && msynd_valid[c]) begin
          $error("ch%0d: result and member syndromes in one cycle", c);
          errors++;
        end
        if (res_valid[c] || msynd_valid[c]) begin
          expect_t ex;
          longint  eof_cycle;
          if (res_q[c].size() == 0) begin
            $error("ch%0d: unexpected result", c);
            errors++;
          end else begin
            ex = res_q[c].pop_front();
            eof_cycle = eof_q[c].pop_front();
            if (msynd_valid[c] != ex.xtag.valid) begin
              $error("ch%0d: %s for a sector %s", c, msynd_valid[c] ? "member syndromes" : "result",
                     ex.xtag.valid ? "of a rebuild member" : "that is no member");
              errors++;
            end else if (msynd_valid[c]) begin
              if (msynd[c].num != ex.xtag.num || msynd[c].zero != ex.zero
                  || msynd[c].meta_dbl != ex.dbl) begin
                $error("ch%0d: member syndromes num %0d zero %0b dbl %0b, expected num %0d zero %0b dbl %0b",
                       c, msynd[c].num, msynd[c].zero, msynd[c].meta_dbl, ex.xtag.num, ex.zero, ex.dbl);
                errors++;
              end
            end else if (int'(res[c].slot) != ex.slot || res[c].zero != ex.zero || res[c].meta_dbl != ex.dbl
                || res[c].rkind != ex.rkind) begin
              $error("ch%0d: result slot %0d zero %0b dbl %0b rkind %s, expected slot %0d zero %0b dbl %0b rkind %s",
                     c, res[c].slot, res[c].zero, res[c].meta_dbl, res[c].rkind.name(), ex.slot, ex.zero,
                     ex.dbl, ex.rkind.name());
              errors++;
            end
            if (pass_valid[c] != ex.pass || (ex.pass && int'(pass_slot[c]) != ex.slot)) begin
              $error("ch%0d: pass %0b slot %0d, expected %0b slot %0d", c, pass_valid[c],
                     pass_slot[c], ex.pass, ex.slot);
              errors++;
            end
            if (meta_taken[c] <= res_seen[c]) begin
              $error("ch%0d: result before its metadata was taken", c);
              errors++;
            end
            if (ex.snap && snap_taken[c] <= snap_need[c]) begin
              $error("ch%0d: result before its snapshot was taken", c);
              errors++;
            end
            if (pass_valid[c]) begin
              if (int'(cycle - eof_cycle) > pass_max) pass_max = int'(cycle - eof_cycle);
              if (!meta_stall && cycle - eof_cycle > PASS_LIMIT) begin
                $error("ch%0d: pass %0d cycles after eof", c, cycle - eof_cycle);
                errors++;
              end
            end
            if (ex.snap) snap_need[c]++;
            res_seen[c]++;
          end
        end else if (pass_valid[c]) begin
          $error("ch%0d: pass without a result", c);
          errors++;
        end

        if (meta_valid[c] && meta_ready[c]) begin
          expect_t ex;
          if (meta_q[c].size() == 0) begin
            $error("ch%0d: unexpected metadata", c);
            errors++;
          end else begin
            ex = meta_q[c].pop_front();
            if (meta[c].rebuild != ex.xtag.valid || meta[c].acc != (ex.xtag.valid && !ex.xtag.first)) begin
              $error("ch%0d: metadata rebuild %0b acc %0b, expected %0b %0b", c, meta[c].rebuild,
                     meta[c].acc, ex.xtag.valid, ex.xtag.valid && !ex.xtag.first);
              errors++;
            end
            if (int'(meta[c].slot) != ex.slot || meta[c].meta.word0 != ex.word0
                || meta[c].meta.word1 != ex.word1 || meta[c].meta.dbl != ex.dbl) begin
              $error("ch%0d: metadata slot %0d %h %h dbl %0b, expected slot %0d %h %h dbl %0b", c,
                     meta[c].slot, meta[c].meta.word0, meta[c].meta.word1, meta[c].meta.dbl,
                     ex.slot, ex.word0, ex.word1, ex.dbl);
              errors++;
            end
          end
          meta_taken[c]++;
        end

        if (snap_valid[c] && snap_ready[c]) begin
          expect_t ex;
          if (snap_q[c].size() == 0) begin
            $error("ch%0d: unexpected snapshot", c);
            errors++;
          end else begin
            ex = snap_q[c].pop_front();
            if (int'(snap_slot[c]) != ex.slot || snap_synd[c] != ex.synd) begin
              $error("ch%0d: snapshot of slot %0d differs from the reference (slot %0d)", c,
                     snap_slot[c], ex.slot);
              for (int i = 0; i < NUM_SYND; i++) begin
                if (snap_synd[c][GF_M*i+:GF_M] != ex.synd[GF_M*i+:GF_M]) begin
                  $display("  S%0d: %h, expected %h", 2 * i + 1, snap_synd[c][GF_M*i+:GF_M],
                           ex.synd[GF_M*i+:GF_M]);
                end
              end
              errors++;
            end
          end
          snap_taken[c]++;
        end
      end
    end
  end

  // WATCHDOG
  initial begin
    int limit;
    void'($value$plusargs("sectors=%d", sectors));
    limit = sectors * 1500 + 5000;
    wait (cycle > limit);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

  // MAIN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sectors=%d", sectors));
    sync_mode = $test$plusargs("sync");
    meta_stall = $test$plusargs("meta_stall");
    meta_only = $test$plusargs("meta_only");
    void'($value$plusargs("xor=%d", xor_pct));
    void'($urandom(seed));
    plans = new[sectors];
    foreach (plans[n]) plans[n] = random_plan();
    for (int c = 0; c < NUM_CHAN; c++) begin
      strm[c] = '0;
      ctx[c] = '0;
      xtag[c] = '0;
      meta_taken[c] = 0;
      snap_taken[c] = 0;
      res_seen[c] = 0;
      snap_need[c] = 0;
      done[c] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int c = 0; c < NUM_CHAN; c++) begin
      automatic int ch = c;
      fork
        drive_channel(ch);
      join_none
    end
    wait (done[0] && done[1] && done[2] && done[3]);
    repeat (60) @(posedge clk);

    for (int c = 0; c < NUM_CHAN; c++) begin
      if (res_q[c].size() != 0 || meta_q[c].size() != 0 || snap_q[c].size() != 0) begin
        $error("ch%0d: %0d results, %0d metadata and %0d snapshots missing", c, res_q[c].size(),
               meta_q[c].size(), snap_q[c].size());
        errors++;
      end
    end
    $display("sectors: %0d clean, %0d with errors, %0d metadata only, %0d soft, %0d double metadata errors",
             clean_count, dirty_count, meta_only_count, soft_count, dbl_count);
    if (xor_pct > 0) begin
      $display("rebuild members: %0d, %0d of them first", member_count, member_first_count);
      if (member_count == 0 || member_first_count == 0 || member_first_count == member_count) begin
        $error("rebuild members not sent in both kinds");
        errors++;
      end
    end
    if (!meta_stall) begin
      string verdict;
      verdict = (pass_max <= PASS_LIMIT) ? "MET" : "MISSED";
      $display("TARGET synd_pass_latency %0d %0d %s", pass_max, PASS_LIMIT, verdict);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
