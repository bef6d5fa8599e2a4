// Testbench of ilc_mbx_share with random Chase and mailbox readers and a soft store model.
module tb_share;
  import ilc_pkg::*;

  localparam int CHASE = 0;
  localparam int MAILBOX = 1;
  localparam int NUM_PORTS = 2;
  localparam int STORE_LATENCY = 2;
  localparam int ANSWER_LIMIT = 16;  // cycles from take to answer before it counts as lost
  localparam int HASH_WORDS = (SOFT_WORD_BITS + 31) / 32;

  typedef struct {
    int     port;
    int     soft_slot;
    int     word;
    longint cycle;
  } read_t;

  // CLOCK AND RESET
  // The sequence plans reset one cycle ahead, so the readers can raise
  // valid in the very first cycle after reset.
  logic   clk = 1'b0;
  logic   rst_plan_n = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) rst_n <= rst_plan_n;

  // SETTINGS
  int                               seed;
  int                               reads;
  int                               ready_pct;
  int                               resets;
  int                               watchdog;
  int unsigned                      salt;
  int                               errors = 0;

  // DUT
  logic        [     NUM_PORTS-1:0] valid = '0;
  logic        [     NUM_PORTS-1:0] ready;
  soft_req_t                        request         [NUM_PORTS];
  logic        [     NUM_PORTS-1:0] answer_valid;
  logic        [SOFT_WORD_BITS-1:0] answer_data     [NUM_PORTS];
  logic                             cr_valid;
  logic                             cr_ready = 1'b0;
  soft_req_t                        cr_req;
  logic                             cr_rvalid;
  logic        [SOFT_WORD_BITS-1:0] cr_rdata;

  ilc_mbx_share dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_chase_valid (valid[CHASE]),
      .o_chase_ready (ready[CHASE]),
      .i_chase_req   (request[CHASE]),
      .o_chase_rvalid(answer_valid[CHASE]),
      .o_chase_rdata (answer_data[CHASE]),
      .i_mbx_valid   (valid[MAILBOX]),
      .o_mbx_ready   (ready[MAILBOX]),
      .i_mbx_req     (request[MAILBOX]),
      .o_mbx_rvalid  (answer_valid[MAILBOX]),
      .o_mbx_rdata   (answer_data[MAILBOX]),
      .o_cr_valid    (cr_valid),
      .i_cr_ready    (cr_ready),
      .o_cr_req      (cr_req),
      .i_cr_rvalid   (cr_rvalid),
      .i_cr_rdata    (cr_rdata)
  );

  // HELPERS
  function automatic void fail_msg(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 50) $fatal(1, "too many errors");
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  function automatic logic [SOFT_WORD_BITS-1:0] word_hash(int soft_slot, int word);
    logic [HASH_WORDS*32-1:0] data;
    int unsigned x;
    x = salt ^ (soft_slot * 32'h9E37_79B1) ^ (word * 32'h85EB_CA77);
    for (int i = 0; i < HASH_WORDS; i++) begin
      x = x + 32'h6A09_E667 + i;
      x = x ^ (x >> 16);
      x = x * 32'h7FEB_352D;
      x = x ^ (x >> 15);
      x = x * 32'h846C_A68B;
      x = x ^ (x >> 16);
      data[i*32+:32] = x;
    end
    return data[SOFT_WORD_BITS-1:0];
  endfunction

  string port_names[NUM_PORTS] = '{"Chase", "mailbox"};

  // TRAFFIC KNOBS
  int ask_pct[NUM_PORTS] = '{50, 50};
  int store_pct = 70;

  // READERS
  // A reader keeps its request until it is taken. Reset drops it.
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!rst_plan_n) begin
        valid[p] <= 1'b0;
      end else if (!valid[p] || ready[p]) begin
        if (!rst_n || chance(ask_pct[p])) begin
          valid[p] <= 1'b1;
          request[p].soft_slot <= SOFT_W'($urandom_range(0, NUM_SOFT_SLOTS - 1));
          request[p].word <= SOFT_ADDR_W'($urandom_range(0, SOFT_WORDS - 1));
          request[p].we <= 1'b0;
          request[p].wdata <= '0;
        end else begin
          valid[p] <= 1'b0;
        end
      end
    end
  end

  // SOFT STORE MODEL
  logic      [ STORE_LATENCY-1:0] pipe_valid = '0;
  soft_req_t                      pipe_req        [STORE_LATENCY];
  logic      [SOFT_WORD_BITS-1:0] junk;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid  <= {pipe_valid[STORE_LATENCY-2:0], cr_valid && cr_ready};
      pipe_req[0] <= cr_req;
      for (int i = 1; i < STORE_LATENCY; i++) pipe_req[i] <= pipe_req[i-1];
    end
    cr_ready <= (rst_plan_n && !rst_n) || chance(store_pct);
    junk <= word_hash($urandom_range(0, 255), $urandom_range(0, 1023));
  end

  // Read data outside an answer is random, so a router that forwards it is seen.
  assign cr_rvalid = pipe_valid[STORE_LATENCY-1];
  assign cr_rdata = cr_rvalid ? word_hash(
      int'(pipe_req[STORE_LATENCY-1].soft_slot), int'(pipe_req[STORE_LATENCY-1].word)
  ) : junk;

  // CHECKER
  read_t     pending               [        $];
  int        passed_over           [NUM_PORTS] = '{0, 0};
  int        answered              [NUM_PORTS] = '{0, 0};
  int        contested = 0;
  int        resets_seen = 0;
  int        resets_in_flight = 0;
  int        first_cycle_takes = 0;
  int        longest_wait          [NUM_PORTS] = '{0, 0};
  logic      was_in_reset = 1'b1;
  logic      offered = 1'b0;
  soft_req_t offered_req;

  always @(posedge clk) begin
    logic [NUM_PORTS-1:0] taken;
    read_t read;
    int answers;

    cycle <= cycle + 1;
    taken = valid & ready;

    if (!rst_n) begin
      // Answers in reset are not checked, because the store can still
      // return a read taken in the cycle before reset.
      if (taken != '0) fail_msg("request taken in reset");
      if (!was_in_reset) resets_seen++;
      if (!was_in_reset && pending.size() > 0) resets_in_flight++;
      pending.delete();
      passed_over = '{0, 0};
      offered = 1'b0;
      was_in_reset = 1'b1;
    end else begin

      // Store handshake
      if (offered && !(cr_valid && cr_req == offered_req))
        fail_msg("store read withdrawn or changed before it was taken");

      // Takes
      if (taken == '1) fail_msg("both requests taken in one cycle");
      if ((taken != '0) != (cr_valid && cr_ready))
        fail_msg($sformatf("requester takes %b but store take %0d", taken, cr_valid && cr_ready));
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!taken[p]) continue;
        if (cr_req.we) fail_msg("store request is a write");
        if (cr_req.soft_slot != request[p].soft_slot || cr_req.word != request[p].word)
          fail_msg($sformatf(
                   "%s read slot %0d word %0d reached the store as slot %0d word %0d",
                   port_names[p],
                   request[p].soft_slot,
                   request[p].word,
                   cr_req.soft_slot,
                   cr_req.word
                   ));
        read.port = p;
        read.soft_slot = int'(request[p].soft_slot);
        read.word = int'(request[p].word);
        read.cycle = cycle;
        pending.push_back(read);
        if (was_in_reset) first_cycle_takes++;
      end

      // Round-robin bound
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!valid[p] || taken[p]) begin
          passed_over[p] = 0;
        end else if (taken[1-p]) begin
          passed_over[p]++;
          contested++;
          if (passed_over[p] > longest_wait[p]) longest_wait[p] = passed_over[p];
          if (passed_over[p] > 1)
            fail_msg($sformatf("%s passed over %0d times in a row", port_names[p], passed_over[p]));
        end
      end

      // Answers
      answers = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!answer_valid[p]) continue;
        answers++;
        if (pending.size() == 0) begin
          fail_msg($sformatf("%s answer without a read", port_names[p]));
        end else if (pending[0].port != p) begin
          fail_msg($sformatf(
                   "%s got the answer to a %s read of slot %0d word %0d",
                   port_names[p],
                   port_names[pending[0].port],
                   pending[0].soft_slot,
                   pending[0].word
                   ));
          void'(pending.pop_front());
        end else begin
          read = pending.pop_front();
          if (answer_data[p] !== word_hash(read.soft_slot, read.word))
            fail_msg($sformatf(
                     "%s read slot %0d word %0d returned wrong data",
                     port_names[p],
                     read.soft_slot,
                     read.word
                     ));
          answered[p]++;
        end
      end
      if (answers > 1) fail_msg("two answers in one cycle");

      // Lost answers
      while (pending.size() > 0 && cycle - pending[0].cycle > ANSWER_LIMIT) begin
        read = pending.pop_front();
        fail_msg($sformatf(
                 "%s read slot %0d word %0d taken at %0d never answered",
                 port_names[read.port],
                 read.soft_slot,
                 read.word,
                 read.cycle
                 ));
      end
      offered = cr_valid && !cr_ready;
      offered_req = cr_req;
      was_in_reset = 1'b0;
    end
  end

  // SEQUENCE
  function automatic int pick_pct();
    int choice = $urandom_range(0, 4);
    case (choice)
      0: return 100;
      1: return 95;
      2: return 60;
      3: return 25;
      default: return 5;
    endcase
  endfunction

  task automatic reset_for(int cycles);
    rst_plan_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_plan_n <= 1'b1;
  endtask

  task automatic run_phase(bit with_reset);
    int length = $urandom_range(40, 300);
    int reset_at = with_reset ? $urandom_range(5, length - 5) : -1;
    int store_choice = $urandom_range(0, 3);

    // Half of the phases are bursts with both readers asking.
    if (chance(50)) begin
      ask_pct = '{100, 100};
    end else begin
      ask_pct[CHASE]   = pick_pct();
      ask_pct[MAILBOX] = pick_pct();
    end
    case (store_choice)
      0: store_pct = 100;
      1: store_pct = 20;
      default: store_pct = ready_pct;
    endcase

    for (int i = 0; i < length; i++) begin
      if (i == reset_at) reset_for($urandom_range(1, 4));
      @(posedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reads=%d", reads)) reads = 20000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("resets=%d", resets)) resets = 8;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    void'($urandom(seed));
    salt = $urandom();
    foreach (request[p]) request[p] = '0;
    foreach (pipe_req[i]) pipe_req[i] = '0;
    junk = '0;

    repeat ($urandom_range(1, 4)) @(posedge clk);
    rst_plan_n <= 1'b1;

    // Traffic
    while (answered[CHASE] + answered[MAILBOX] < reads || resets_seen < resets) begin
      run_phase(resets_seen < resets && chance(40));
    end

    // Drain
    ask_pct   = '{0, 0};
    store_pct = 100;
    repeat (ANSWER_LIMIT + 4) @(posedge clk);
    if (valid != '0 || pending.size() != 0) fail_msg("traffic left after the drain");

    // Coverage
    if (contested < 100) fail_msg($sformatf("only %0d contested takes", contested));
    if (resets_in_flight == 0) fail_msg("no reset with reads in flight");
    if (first_cycle_takes < resets_seen + 1)
      fail_msg($sformatf("only %0d takes in the first cycle after reset", first_cycle_takes));
    if (answered[CHASE] == 0 || answered[MAILBOX] == 0) fail_msg("one reader never answered");

    $display(
        "%0d cycles, answers Chase %0d mailbox %0d, %0d contested, longest wait %0d/%0d, %0d resets (%0d with reads in flight)",
        cycle, answered[CHASE], answered[MAILBOX], contested, longest_wait[CHASE],
        longest_wait[MAILBOX], resets_seen, resets_in_flight);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog) $fatal(1, "watchdog: no finish after %0d cycles", watchdog);
  end

endmodule
