// Chien engine against brute-force root lists and the team's encoder, with a two-port buffer model.
module tb;
  import ilc_pkg::*;

  import "DPI-C" function void cr_seed(input int seed);
  import "DPI-C" function int cr_rand(input int below);
  import "DPI-C" function int cr_make(input int id, input int t, input int s_bytes, input int op,
                                      input int kind, input int nerr);
  import "DPI-C" function int cr_code_bytes(input int id);
  import "DPI-C" function int cr_slot_byte(input int id, input int k);
  import "DPI-C" function int cr_expect_byte(input int id, input int k);
  import "DPI-C" function int cr_lambda(input int id, input int k);
  import "DPI-C" function int cr_search_ok(input int id);
  import "DPI-C" function int cr_roots(input int id);
  import "DPI-C" function int cr_root(input int id, input int k);
  import "DPI-C" function int cr_apply_len(input int id);
  import "DPI-C" function int cr_apply_pos(input int id, input int k);
  import "DPI-C" function int cr_expect_ok(input int id);
  import "DPI-C" function int cr_expect_count(input int id);
  import "DPI-C" function int cr_expect_write(input int id);

  localparam int REF_JOBS = 128;
  localparam int NUM_KINDS = 8;
  localparam int K_RANDOM = 0;
  localparam int K_PARITY = 1;
  localparam int K_EDGES = 2;
  localparam int K_CLUSTER = 3;
  localparam int K_BADPOLY = 4;
  localparam int K_SHORT = 5;
  localparam int K_OVER = 6;
  localparam int K_APPLYMIX = 7;

  // DUT
  logic                   clk;
  logic                   rst_n;
  logic                   start;
  logic                   ready;
  chien_op_e              op;
  logic [SLOT_W-1:0]      slot;
  mode_t                  mode;
  logic [LAMBDA_BITS-1:0] lambda;
  logic [6:0]             degree;
  logic                   pos_valid;
  logic                   pos_ready;
  logic [GF_M-1:0]        pos;
  logic                   pos_last;
  logic                   root_valid;
  logic [GF_M-1:0]        root_pos;
  logic                   root_last;
  logic                   res_valid;
  logic                   res_ready;
  logic [SLOT_W-1:0]      res_slot;
  chien_op_e              res_op;
  logic [TAG_W-1:0]       res_tag;
  logic [TAG_W-1:0]       root_tag;
  logic                   res_ok;
  logic [7:0]             res_count;
  logic                   fix_valid;
  logic                   fix_ready;
  word_req_t              fix_req;
  logic                   fix_rvalid;
  logic [AXI_DW-1:0]      fix_rdata;
  logic                   rc_valid;
  logic                   rc_ready;
  word_req_t              rc_req;
  logic                   rc_rvalid;
  logic [AXI_DW-1:0]      rc_rdata;
  logic                   scan_busy;

  ilc_chien u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_start     (start),
    .o_ready     (ready),
    .i_op        (op),
    .i_slot      (slot),
    .i_tag       (TAG_W'(slot)),
    .i_mode      (mode),
    .i_lambda    (lambda),
    .i_degree    (degree),
    .i_pos_valid (pos_valid),
    .o_pos_ready (pos_ready),
    .i_pos       (pos),
    .i_pos_last  (pos_last),
    .o_root_valid(root_valid),
    .o_root_pos  (root_pos),
    .o_root_tag  (root_tag),
    .o_root_last (root_last),
    .o_res_valid (res_valid),
    .i_res_ready (res_ready),
    .o_res_op    (res_op),
    .o_res_slot  (res_slot),
    .o_res_tag   (res_tag),
    .o_res_ok    (res_ok),
    .o_res_count (res_count),
    .o_fix_valid (fix_valid),
    .i_fix_ready (fix_ready),
    .o_fix_req   (fix_req),
    .i_fix_rvalid(fix_rvalid),
    .i_fix_rdata (fix_rdata),
    .o_rc_valid  (rc_valid),
    .i_rc_ready  (rc_ready),
    .o_rc_req    (rc_req),
    .i_rc_rvalid (rc_rvalid),
    .i_rc_rdata  (rc_rdata),
    .o_scan_busy (scan_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SETTINGS
  int unsigned seed;
  string       test_name;
  int          num_jobs;
  int          ready_pct;
  int          watchdog;
  int          flip_pct;     // share of mix jobs sent as flip-only
  int          cycle;
  int          errors;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mix";
    if (!$value$plusargs("jobs=%d", num_jobs)) num_jobs = 60;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400_000;
    if (!$value$plusargs("flip=%d", flip_pct)) flip_pct = 0;
    void'($urandom(seed));
    cr_seed(int'(seed));
  end

  // BUFFER MODEL
  // Reads return two cycles after they are taken, writes land when taken.
  logic [AXI_DW-1:0] mem [NUM_SLOTS][SLOT_WORDS];
  int                writes [NUM_SLOTS];
  logic              fix_pipe_valid;
  logic [AXI_DW-1:0] fix_pipe_data;
  logic              rc_pipe_valid;
  logic [AXI_DW-1:0] rc_pipe_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_ready <= 1'b0;
      rc_ready <= 1'b0;
      res_ready <= 1'b0;
      fix_pipe_valid <= 1'b0;
      fix_rvalid <= 1'b0;
      rc_pipe_valid <= 1'b0;
      rc_rvalid <= 1'b0;
    end else begin
      fix_ready <= ($urandom_range(99) < ready_pct);
      rc_ready <= ($urandom_range(99) < ready_pct);
      res_ready <= ($urandom_range(99) < ready_pct);
      fix_pipe_valid <= fix_valid && fix_ready && !fix_req.we;
      fix_rvalid <= fix_pipe_valid;
      fix_rdata <= fix_pipe_data;
      rc_pipe_valid <= rc_valid && rc_ready;
      rc_rvalid <= rc_pipe_valid;
      rc_rdata <= rc_pipe_data;
      if (fix_valid && fix_ready) begin
        if (int'(fix_req.word) >= SLOT_WORDS) begin
          $error("fix port word %0d out of the slot", fix_req.word);
          errors++;
        end else if (fix_req.we) begin
          mem[fix_req.slot][fix_req.word] <= fix_req.wdata;
          writes[fix_req.slot] <= writes[fix_req.slot] + 1;
        end else begin
          fix_pipe_data <= mem[fix_req.slot][fix_req.word];
        end
      end
      if (rc_valid && rc_ready) begin
        if (rc_req.we || int'(rc_req.word) >= SLOT_WORDS) begin
          $error("recompute port: write or word %0d out of the slot", rc_req.word);
          errors++;
        end else begin
          rc_pipe_data <= mem[rc_req.slot][rc_req.word];
          rc_reads[rc_req.slot] <= rc_reads[rc_req.slot] + 1;
        end
      end
    end
  end

  // JOB RECORDS
  int           slot_job [NUM_SLOTS];
  int           slot_op [NUM_SLOTS];
  bit           slot_busy [NUM_SLOTS];
  logic [AXI_DW-1:0] start_img [NUM_SLOTS][SLOT_WORDS];
  int           list_q [$];
  int           list_idx;
  int           issued;
  int           finished;
  int           roots_seen;
  int           in_flight;
  int           kind_seen [NUM_KINDS];
  int           op_seen [5];
  int           rc_reads [NUM_SLOTS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("issued %0d finished %0d, front %0d fix %0d recompute %0d, ready %0d",
               issued, finished, u_dut.state_r, u_dut.u_fix.state_r, u_dut.u_rc.state_r, ready);
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic mode_t make_mode(int t, bit sect_1k);
    mode_t m;
    m = mode_t'($urandom());
    m.sect_1k = sect_1k;
    case (t)
      8:       m.tsel = TSEL_8;
      16:      m.tsel = TSEL_16;
      24:      m.tsel = TSEL_24;
      40:      m.tsel = TSEL_40;
      60:      m.tsel = TSEL_60;
      default: m.tsel = TSEL_72;
    endcase
    return m;
  endfunction

  function automatic logic [LAMBDA_BITS-1:0] locator(int id);
    logic [LAMBDA_BITS-1:0] coefs;
    for (int j = 0; j <= T_MAX; j++) coefs[GF_M*j+:GF_M] = GF_M'(cr_lambda(id, j));
    return coefs;
  endfunction

  // Loads the slot with the corrupted codeword and junk behind it.
  task automatic load_slot(int id, int s);
    int nbytes;
    nbytes = cr_code_bytes(id);
    for (int w = 0; w < SLOT_WORDS; w++) begin
      logic [AXI_DW-1:0] word;
      for (int b = 0; b < AXI_DW / 8; b++) begin
        int k;
        k = 16 * w + b;
        word[8*b+:8] = (k < nbytes) ? 8'(cr_slot_byte(id, k)) : 8'($urandom());
      end
      mem[s][w] = word;
      start_img[s][w] = word;
    end
    writes[s] = 0;
    rc_reads[s] = 0;
  endtask

  task automatic issue(int id, int t, bit sect_1k, chien_op_e job_op, int kind, int nerr);
    int s;
    int deg;
    s = id % NUM_SLOTS;
    while (slot_busy[s]) @(posedge clk);
    deg = cr_make(id % REF_JOBS, t, sect_1k ? 1024 : 512, int'(job_op), kind, nerr);
    load_slot(id % REF_JOBS, s);
    slot_job[s] = id % REF_JOBS;
    slot_op[s] = int'(job_op);
    slot_busy[s] = 1'b1;
    kind_seen[kind]++;
    op_seen[int'(job_op)]++;

    // Start
    // Inputs change at the falling edge, where a ready seen means the next
    // rising edge takes them.
    @(negedge clk);
    start = 1'b1;
    op = job_op;
    slot = SLOT_W'(s);
    mode = make_mode(t, sect_1k);
    degree = 7'(deg);
    lambda = locator(id % REF_JOBS);
    while (!ready) @(negedge clk);
    @(negedge clk);
    start = 1'b0;
    lambda = 'x;
    if (job_op == CH_LIST && cr_search_ok(id % REF_JOBS) != 0) list_q.push_back(id % REF_JOBS);
    issued++;
    in_flight++;

    // Positions of an apply job
    if (job_op == CH_APPLY) begin
      int len;
      len = cr_apply_len(id % REF_JOBS);
      if (len == 0) begin
        // An empty list still needs its last flag: send one position out of range.
        pos_valid = 1'b1;
        pos = GF_M'(16383);
        pos_last = 1'b1;
        while (!pos_ready) @(negedge clk);
        @(negedge clk);
      end
      for (int k = 0; k < len; k++) begin
        while ($urandom_range(99) >= ready_pct) begin
          pos_valid = 1'b0;
          @(negedge clk);
        end
        pos_valid = 1'b1;
        pos = GF_M'(cr_apply_pos(id % REF_JOBS, k));
        pos_last = (k == len - 1);
        while (!pos_ready) @(negedge clk);
        @(negedge clk);
      end
      pos_valid = 1'b0;
      pos_last = 1'b0;
    end
  endtask

  // RESULT CHECK
  task automatic check_slot(int s, int id);
    int nbytes;
    nbytes = cr_code_bytes(id);
    for (int w = 0; w < SLOT_WORDS; w++) begin
      logic [AXI_DW-1:0] want;
      want = start_img[s][w];
      for (int b = 0; b < AXI_DW / 8; b++) begin
        int k;
        k = 16 * w + b;
        if (k < nbytes) want[8*b+:8] = 8'(cr_expect_byte(id, k));
      end
      if (mem[s][w] !== want) begin
        $error("slot %0d word %0d: %h, expected %h", s, w, mem[s][w], want);
        errors++;
        return;
      end
    end
    if (cr_expect_write(id) == 0 && writes[s] != 0) begin
      $error("slot %0d: %0d writes where none were expected", s, writes[s]);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      int s;
      int id;
      s = int'(res_slot);
      id = slot_job[s];
      if (!slot_busy[s]) begin
        $error("result for idle slot %0d", s);
        errors++;
      end else begin
        if (res_ok !== 1'(cr_expect_ok(id)) || res_count !== 8'(cr_expect_count(id))) begin
          $error("slot %0d op %0d: ok %0d count %0d, expected ok %0d count %0d", s, slot_op[s],
                 res_ok, res_count, cr_expect_ok(id), cr_expect_count(id));
          errors++;
        end
        if (res_tag !== TAG_W'(s) || int'(res_op) != slot_op[s]) begin
          $error("slot %0d: tag %0d op %0d, expected tag %0d op %0d", s, res_tag, res_op, TAG_W'(s), slot_op[s]);
          errors++;
        end
        check_slot(s, id);
        if (slot_op[s] == int'(CH_FLIP) && rc_reads[s] != 0) begin
          $error("slot %0d: flip-only job made %0d recompute reads", s, rc_reads[s]);
          errors++;
        end
        if (slot_op[s] == int'(CH_LIST)) begin
          foreach (list_q[k]) begin
            if (list_q[k] == id) begin
              $error("slot %0d: list result before its last root", s);
              errors++;
            end
          end
        end
        slot_busy[s] = 1'b0;
        finished++;
        in_flight--;
      end
    end
  end

  // Root stream of list jobs, in start order
  always @(posedge clk) begin
    if (rst_n && root_valid) begin
      if (list_q.size() == 0) begin
        $error("root %0d with no list job", root_pos);
        errors++;
      end else begin
        int id;
        id = list_q[0];
        if (int'(root_pos) != cr_root(id, list_idx) || root_last != (list_idx == cr_roots(id) - 1)) begin
          $error("root %0d last %0d, expected %0d last %0d", root_pos, root_last,
                 cr_root(id, list_idx), list_idx == cr_roots(id) - 1);
          errors++;
        end
        roots_seen++;
        list_idx++;
        if (root_last) begin
          void'(list_q.pop_front());
          list_idx = 0;
        end
      end
    end
    // Roots of a list job with no roots never come.
    if (list_q.size() != 0 && cr_roots(list_q[0]) == 0) begin
      void'(list_q.pop_front());
      list_idx = 0;
    end
  end

  // SCAN CHECK
  // The busy flag must cover the search and nothing else.
  int scan_cycles;
  always @(posedge clk) if (rst_n && scan_busy) scan_cycles <= scan_cycles + 1;

  // SCENARIOS
  int t_list [6] = '{8, 16, 24, 40, 60, 72};

  task automatic drain();
    while (in_flight != 0) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  task automatic run_mix();
    for (int id = 0; id < num_jobs; id++) begin
      int t;
      int kind;
      int nerr;
      chien_op_e job_op;
      t = t_list[$urandom_range(5)];
      job_op = chien_op_e'($urandom_range(3));
      if (flip_pct > 0 && $urandom_range(99) < flip_pct) job_op = CH_FLIP;
      kind = $urandom_range(NUM_KINDS - 1);
      case ($urandom_range(3))
        0:       nerr = $urandom_range(t);
        1:       nerr = t - $urandom_range(2);
        2:       nerr = t + 1 + $urandom_range(2);
        default: nerr = $urandom_range(4);
      endcase
      if (kind == K_PARITY && nerr > 14 * t) nerr = t;
      if (kind == K_BADPOLY || kind == K_SHORT) nerr = 1 + $urandom_range(t - 1);
      if (kind == K_OVER) nerr = 2;
      if (kind == K_EDGES && nerr < 2) nerr = 2;
      issue(id, t, 1'($urandom_range(1)), job_op, kind, nerr);
      if ($urandom_range(9) == 0) repeat ($urandom_range(300)) @(posedge clk);
    end
  endtask

  // Long apply lists between corrections, to fill the root store.
  task automatic run_apply();
    for (int id = 0; id < num_jobs; id++) begin
      int t;
      t = t_list[$urandom_range(5)];
      if ($urandom_range(2) == 0) issue(id, t, 1'($urandom_range(1)), CH_CORRECT, K_RANDOM, t);
      else issue(id, t, 1'($urandom_range(1)), CH_APPLY, K_RANDOM, 100 + $urandom_range(28));
    end
  endtask

  // Every mode with errors at the code's first and last bits and in parity only.
  task automatic run_edges();
    int id;
    id = 0;
    for (int m = 0; m < 12; m++) begin
      int t;
      bit s1k;
      t = t_list[m % 6];
      s1k = 1'(m / 6);
      issue(id++, t, s1k, CH_CORRECT, K_EDGES, 2);
      issue(id++, t, s1k, CH_CORRECT, K_EDGES, t);
      issue(id++, t, s1k, CH_CORRECT, K_PARITY, t);
      issue(id++, t, s1k, CH_LIST, K_EDGES, t);
      issue(id++, t, s1k, CH_COUNT, K_PARITY, t);
      issue(id++, t, s1k, CH_APPLY, K_EDGES, t);
      issue(id++, t, s1k, CH_CORRECT, K_RANDOM, 0);
      issue(id++, t, s1k, CH_CORRECT, K_RANDOM, t + 1);
      issue(id++, t, s1k, CH_CORRECT, K_BADPOLY, 1 + $urandom_range(t - 1));
      issue(id++, t, s1k, CH_CORRECT, K_OVER, 2);
      issue(id++, t, s1k, CH_CORRECT, K_SHORT, t);
      issue(id++, t, s1k, CH_APPLY, K_APPLYMIX, t);
    end
  endtask

  // Single jobs at full speed, timed from the start to the end of the scan and to the result.
  int start_cycle;
  int scan_end_cycle;
  int result_cycle;
  logic scan_busy_q;

  always @(posedge clk) begin
    scan_busy_q <= scan_busy;
    if (start && ready) start_cycle <= cycle;
    if (scan_busy_q && !scan_busy) scan_end_cycle <= cycle;
    if (res_valid && res_ready) result_cycle <= cycle;
  end

  task automatic run_perf();
    int id;
    int n;
    id = 0;
    ready_pct = 100;
    foreach (t_list[m]) begin
      for (int s1k = 0; s1k < 2; s1k++) begin
        issue(id, t_list[m], 1'(s1k), CH_CORRECT, K_EDGES, t_list[m]);
        drain();
        n = 8 * cr_code_bytes(id % REF_JOBS);
        $display("PERF t=%0d S=%0d n=%0d: search %0d cycles for %0d blocks, then %0d cycles to the result with %0d errors",
                 t_list[m], s1k ? 1024 : 512, n, scan_end_cycle - start_cycle, (n + 31) / 32,
                 result_cycle - scan_end_cycle, t_list[m]);
        id++;
      end
    end
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    pos_valid = 1'b0;
    pos_last = 1'b0;
    pos = '0;
    op = CH_CORRECT;
    slot = '0;
    mode = '0;
    lambda = '0;
    degree = '0;
    cycle = 0;
    errors = 0;
    issued = 0;
    finished = 0;
    in_flight = 0;
    roots_seen = 0;
    list_idx = 0;
    scan_cycles = 0;
    foreach (slot_busy[s]) slot_busy[s] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "edges": run_edges();
      "perf":  run_perf();
      "apply": run_apply();
      default: run_mix();
    endcase
    drain();

    if (list_q.size() != 0) begin
      $error("%0d list jobs still wait for roots", list_q.size());
      errors++;
    end
    $display("jobs %0d issued %0d finished, %0d roots streamed, %0d search cycles",
             issued, finished, roots_seen, scan_cycles);
    $display("kinds %p ops %p", kind_seen, op_seen);
    if (errors == 0 && finished == issued) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
