// Unit testbench of the sequencer's die state, driven cycle by cycle around a re-read that waits for a refused or parking job.
`timescale 1ns / 1ps
module tb_seq_die;
  import ilc_pkg::*;
  import ilc_seq_pkg::*;

  localparam int NDIE = DIES_PER_CHAN;
  localparam int DIE = 6;
  localparam logic [NDIE-1:0] HOT = NDIE'(1) << DIE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT INPUTS
  logic                  chan_rst;
  retry_row_t            retry [NUM_PTYPES][RETRY_ROWS];
  logic [31:0]           die_timeout;
  logic [NUM_QUEUES-1:0] q_aborting;
  logic [NDIE-1:0]       rb_n;
  logic [NDIE-1:0]       rr_pend;
  logic [NDIE-1:0]       disp_hot;
  disp_t                 disp;
  logic [NDIE-1:0]       rr_hot;
  reread_t               rr;
  logic                  jcol_valid;
  logic [DIE_W-1:0]      jcol_die;
  logic [COL_W-1:0]      jcol;
  logic                  rcol_valid;
  logic [DIE_W-1:0]      rcol_die;
  logic [COL_W-1:0]      rcol;
  logic [NDIE-1:0]       mr_hot;
  reread_t               mr;
  logic [NDIE-1:0]       mr_wait;
  logic [NDIE-1:0]       mr_cancel;
  logic [NDIE-1:0]       mr_refuse;
  logic                  start;
  logic [DIE_W-1:0]      start_die;
  logic [NDIE-1:0]       start_hot;
  prog_e                 start_prog;
  logic [DIE_W-1:0]      run_die;
  logic [NDIE-1:0]       run_hot;
  prog_e                 run_prog;
  logic                  run_started;
  logic                  run_loop;
  logic                  run_more;
  logic                  run_issued;
  logic [COL_W-1:0]      col_step;
  logic                  eng_susp;
  logic [UADDR_W-1:0]    eng_susp_pc;
  logic                  eng_end;
  logic [NDIE-1:0]       quiet;
  logic                  dout_issue;
  logic                  stop_abort;
  logic                  stop_park;
  logic [NDIE-1:0]       alloc_hot;
  logic                  alloc_ack;
  logic                  alloc_ok;
  logic [SLOT_W-1:0]     alloc_slot;
  logic [NDIE-1:0]       free_hot;
  logic [NDIE-1:0]       jobend_hot;
  logic [NDIE-1:0]       park_out;
  logic                  jobend_ready;
  logic [NDIE-1:0]       drop_hot;
  logic [NDIE-1:0]       drop_busy_hot;
  logic [NDIE-1:0]       strm_job;
  logic [NDIE-1:0]       strm_rr;
  logic [SECT_W-1:0]     cut_rel [NDIE];

  // DUT OUTPUTS
  phase_e                o_phase [NDIE];
  prog_e                 o_prog [NDIE];
  logic [UADDR_W-1:0]    o_pc [NDIE];
  disp_t                 o_job [NDIE];
  logic [SECLEN_W-1:0]   o_len [NDIE];
  logic [COUNT_W-1:0]    o_next [NDIE];
  logic [COL_W-1:0]      o_col [NDIE];
  logic [NDIE-1:0]       o_rr_act;
  logic [NDIE-1:0]       o_mr_act;
  logic [NDIE-1:0]       o_mr_fail;
  logic [NDIE-1:0]       o_mr_timeout;
  reread_t               o_rr [NDIE];
  logic [2:0]            o_rr_idx [NDIE];
  logic [COL_W-1:0]      o_rr_col [NDIE];
  retry_row_t            o_tgt_ofs [NDIE];
  logic [NDIE-1:0]       o_need_ofs;
  logic [NDIE-1:0]       o_aborting;
  logic [NDIE-1:0]       o_rr_abort;
  logic [NDIE-1:0]       o_rr_pend;
  logic [NDIE-1:0]       o_ready;
  logic [NDIE-1:0]       o_meta_job;
  logic [NDIE-1:0]       o_hold_valid;
  logic [SLOT_W-1:0]     o_hold_slot [NDIE];
  logic [NDIE-1:0]       o_hold_drop;
  logic [NDIE-1:0]       o_refused;
  logic [NDIE-1:0]       o_die_idle;
  logic [NDIE-1:0]       o_open;
  logic [NDIE-1:0]       o_end_pend;
  status_e               o_end_status [NDIE];
  logic [COUNT_W-1:0]    o_end_from [NDIE];
  logic [NDIE-1:0]       o_end_park;
  logic [NDIE-1:0]       o_drop_pend;
  status_e               o_drop_status [NDIE];
  logic [NDIE-1:0]       o_pass;

  ilc_seq_die u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_chan_rst      (chan_rst),
    .i_retry         (retry),
    .i_die_timeout   (die_timeout),
    .i_q_aborting    (q_aborting),
    .i_rb_n          (rb_n),
    .i_rr_pend       (rr_pend),
    .i_disp_hot      (disp_hot),
    .i_disp          (disp),
    .i_rr_hot        (rr_hot),
    .i_rr            (rr),
    .i_jcol_valid    (jcol_valid),
    .i_jcol_die      (jcol_die),
    .i_jcol          (jcol),
    .i_rcol_valid    (rcol_valid),
    .i_rcol_die      (rcol_die),
    .i_rcol          (rcol),
    .i_mr_hot        (mr_hot),
    .i_mr            (mr),
    .i_mr_wait       (mr_wait),
    .i_mr_cancel     (mr_cancel),
    .i_mr_refuse     (mr_refuse),
    .i_start         (start),
    .i_start_die     (start_die),
    .i_start_hot     (start_hot),
    .i_start_prog    (start_prog),
    .i_run_die       (run_die),
    .i_run_hot       (run_hot),
    .i_run_prog      (run_prog),
    .i_run_started   (run_started),
    .i_run_loop      (run_loop),
    .i_run_more      (run_more),
    .i_run_issued    (run_issued),
    .i_col_step      (col_step),
    .i_eng_susp      (eng_susp),
    .i_eng_susp_pc   (eng_susp_pc),
    .i_eng_end       (eng_end),
    .i_quiet         (quiet),
    .i_dout_issue    (dout_issue),
    .i_stop_abort    (stop_abort),
    .i_stop_park     (stop_park),
    .i_alloc_hot     (alloc_hot),
    .i_alloc_ack     (alloc_ack),
    .i_alloc_ok      (alloc_ok),
    .i_alloc_slot    (alloc_slot),
    .i_free_hot      (free_hot),
    .i_jobend_hot    (jobend_hot),
    .i_park_out      (park_out),
    .i_jobend_ready  (jobend_ready),
    .i_drop_hot      (drop_hot),
    .i_drop_busy_hot (drop_busy_hot),
    .i_strm_job      (strm_job),
    .i_strm_rr       (strm_rr),
    .i_cut_rel       (cut_rel),
    .o_phase         (o_phase),
    .o_prog          (o_prog),
    .o_pc            (o_pc),
    .o_job           (o_job),
    .o_len           (o_len),
    .o_next          (o_next),
    .o_col           (o_col),
    .o_rr_act        (o_rr_act),
    .o_mr_act        (o_mr_act),
    .o_mr_fail       (o_mr_fail),
    .o_mr_timeout    (o_mr_timeout),
    .o_rr            (o_rr),
    .o_rr_idx        (o_rr_idx),
    .o_rr_col        (o_rr_col),
    .o_tgt_ofs       (o_tgt_ofs),
    .o_need_ofs      (o_need_ofs),
    .o_aborting      (o_aborting),
    .o_rr_abort      (o_rr_abort),
    .o_rr_pend       (o_rr_pend),
    .o_ready         (o_ready),
    .o_meta_job      (o_meta_job),
    .o_hold_valid    (o_hold_valid),
    .o_hold_slot     (o_hold_slot),
    .o_hold_drop     (o_hold_drop),
    .o_refused       (o_refused),
    .o_die_idle      (o_die_idle),
    .o_open          (o_open),
    .o_end_pend      (o_end_pend),
    .o_end_status    (o_end_status),
    .o_end_from      (o_end_from),
    .o_end_park      (o_end_park),
    .o_drop_pend     (o_drop_pend),
    .o_drop_status   (o_drop_status),
    .o_pass          (o_pass)
  );

  // The die's own assertions are part of the check.
`ifdef SYNTHESIS
  initial $fatal(1, "SYNTHESIS is defined, so the die unit's assertions are not compiled in");
`endif

  // CHECK STATE
  int     errors;
  int     watchdog;
  longint cycle;
  string  scenario;
  int     open_cycles;    // cycles with the flag high, over every scenario

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s: %s", cycle, scenario, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // OPEN RULE
  // A die may show the flag only where a re-read taken in that cycle is
  // handled: one waits, none runs, no drop or slot request is out, and the
  // die is idle, or parked with no abort and no refusal to hand back.
  function automatic bit can_take(int d);
    return o_rr_pend[d] && !o_rr_act[d] && !o_drop_pend[d] && !alloc_hot[d] && !drop_busy_hot[d]
           && (o_phase[d] == PH_IDLE || (o_phase[d] == PH_PARK && !o_aborting[d] && !o_refused[d]));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NDIE; d++) begin
        if (o_open[d] && !can_take(d)) begin
          fail($sformatf("die %0d open in %s (rr_act %0b, refused %0b, aborting %0b, slot request %0b, drop %0b)",
                         d, o_phase[d].name(), o_rr_act[d], o_refused[d], o_aborting[d], alloc_hot[d],
                         o_drop_pend[d] || drop_busy_hot[d]));
        end
        if (o_open[d]) open_cycles++;
      end
      cycle++;
      if (cycle > longint'(watchdog)) $fatal(1, "watchdog: no end after %0d cycles", watchdog);
    end
  end

  // DRIVE
  // Every input changes at the falling edge. The pulses of a cycle are
  // cleared first, and the levels hold until a step changes them.
  task automatic clear_pulses();
    disp_hot    = '0;
    rr_hot      = '0;
    jcol_valid  = 1'b0;
    rcol_valid  = 1'b0;
    mr_hot      = '0;
    mr_cancel   = '0;
    mr_refuse   = '0;
    start       = 1'b0;
    start_hot   = '0;
    run_started = 1'b0;
    run_loop    = 1'b0;
    eng_susp    = 1'b0;
    eng_end     = 1'b0;
    dout_issue  = 1'b0;
    stop_abort  = 1'b0;
    stop_park   = 1'b0;
    alloc_ack   = 1'b0;
    alloc_ok    = 1'b0;
    free_hot    = '0;
    jobend_hot  = '0;
    drop_hot    = '0;
  endtask

  task automatic tick();
    @(negedge clk);
    clear_pulses();
  endtask

  task automatic expect_phase(string step, phase_e phase);
    if (o_phase[DIE] != phase) fail($sformatf("%s: die in %s, expected %s", step, o_phase[DIE].name(), phase.name()));
  endtask

  task automatic expect_open(string step, bit value);
    if (o_open[DIE] != value) fail($sformatf("%s: open flag %0b, expected %0b", step, o_open[DIE], value));
  endtask

  task automatic expect_refused(string step, bit value);
    if (o_refused[DIE] != value) fail($sformatf("%s: refused %0b, expected %0b", step, o_refused[DIE], value));
  endtask

  task automatic expect_hold(string step, bit value);
    if (o_hold_valid[DIE] != value) fail($sformatf("%s: slot held %0b, expected %0b", step, o_hold_valid[DIE], value));
  endtask

  // Answer a slot request that is out this cycle
  task automatic answer_slot(bit ok, int slot);
    alloc_ack  = 1'b1;
    alloc_ok   = ok;
    alloc_slot = SLOT_W'(slot);
  endtask

  task automatic start_prog_now(prog_e prog);
    start      = 1'b1;
    start_die  = DIE_W'(DIE);
    start_hot  = HOT;
    start_prog = prog;
  endtask

  // Start a program, let it run one cycle and end it
  task automatic run_to_end(prog_e prog);
    start_prog_now(prog);
    run_prog = prog;
    tick();
    expect_phase($sformatf("%s started", prog.name()), PH_RUN);
    run_started = 1'b1;
    tick();
    eng_end = 1'b1;
  endtask

  // BRING-UP
  // Reset, the die reset program, the dispatch of a 14-sector job of
  // queue 0 and its array read, which leaves the die in DOUT.
  task automatic job_to_dout(bit meta);
    disp_t job;

    rst_n = 1'b0;
    clear_pulses();
    rr_pend   = '0;
    alloc_hot = '0;
    strm_job  = '0;
    strm_rr   = '0;
    run_more  = 1'b0;
    run_issued = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    tick();
    expect_phase("after reset", PH_RST);
    run_to_end(PG_RESET);
    tick();
    expect_phase("reset program over", PH_IDLE);

    for (int wait_cycles = 0; !o_die_idle[DIE]; wait_cycles++) begin
      if (wait_cycles > 4) begin
        fail("die not idle after its reset program");
        break;
      end
      tick();
    end

    job = '0;
    job.job   = JOB_W'(5);
    job.queue = '0;
    job.die   = DIE_W'(DIE);
    job.ptype = '0;
    job.row   = ROW_W'(24'h0012_34);
    job.first = '0;
    job.count = COUNT_W'(14);
    job.skip  = '0;
    job.mode.retries   = ROWSEL_W'(2);
    job.mode.soft_base = ROWSEL_W'(3);
    job.mode.chase_l   = 3'd6;
    job.mode.tsel      = TSEL_16;
    job.mode.kind      = meta ? KIND_META : KIND_NORMAL;
    disp_hot = HOT;
    disp = job;
    tick();
    expect_phase("dispatched", PH_LOAD);
    jcol_valid = 1'b1;
    jcol_die   = DIE_W'(DIE);
    jcol       = '0;
    tick();
    expect_phase("start column", PH_READ);
    run_to_end(PG_READ);
    tick();
    expect_phase("array read over", PH_DOUT);
  endtask

  // The data-out program of a normal job, with its first sector sent
  task automatic job_to_run();
    job_to_dout(1'b0);
    start_prog_now(PG_DOUT);
    run_prog = PG_DOUT;
    run_more = 1'b1;
    tick();
    expect_phase("data-out started", PH_RUN);
    run_started = 1'b1;
    alloc_hot = HOT;
    tick();
    answer_slot(1'b1, 2);
    tick();
    alloc_hot = '0;
    expect_hold("first slot", 1'b1);
    dout_issue = 1'b1;
    col_step = COL_W'(flash_bytes(o_job[DIE].mode));
    tick();
    run_issued = 1'b1;
    expect_hold("first sector sent", 1'b0);
  endtask

  // A metadata-only job back in DOUT after its first sector
  task automatic meta_to_dout();
    job_to_dout(1'b1);
    alloc_hot = HOT;
    tick();
    answer_slot(1'b1, 2);
    tick();
    alloc_hot = '0;
    expect_hold("first slot", 1'b1);
    start_prog_now(PG_DOUT);
    run_prog = PG_DOUT;
    run_more = 1'b1;
    tick();
    expect_phase("data-out started", PH_RUN);
    run_started = 1'b1;
    dout_issue  = 1'b1;
    col_step    = COL_W'(META_BYTES);
    tick();
    run_issued = 1'b1;
    eng_end    = 1'b1;
    run_loop   = 1'b1;
    tick();
    run_issued = 1'b0;
    expect_phase("first sector sent", PH_DOUT);
    expect_hold("first sector sent", 1'b0);
  endtask

  // The re-read that waits on the die, a retry read of sector 0
  function automatic reread_t wait_reread();
    reread_t r;
    r = '0;
    r.slot = SLOT_W'(9);
    r.ctx = make_ctx(o_job[DIE], '0, DIE_W'(DIE), '0);
    r.ctx.rkind = RK_RETRY;
    r.rowsel = ROWSEL_W'(1);
    return r;
  endfunction

  // Take the waiting re-read into the open die
  task automatic take_reread(string step);
    expect_open(step, 1'b1);
    rr_hot = HOT;
    rr = wait_reread();
    tick();
    rr_pend[DIE] = 1'b0;
    expect_phase($sformatf("%s: re-read taken", step), PH_LOAD);
    expect_open($sformatf("%s: re-read taken", step), 1'b0);
  endtask

  // Hand the job's end to the job table, then take the re-read
  task automatic end_then_take(string step);
    expect_phase(step, PH_IDLE);
    expect_open(step, 1'b1);
    if (!o_end_pend[DIE] || !o_end_park[DIE]) fail($sformatf("%s: no park event waiting", step));
    jobend_hot = HOT;
    tick();
    take_reread(step);
  endtask

  // SCENARIOS
  // Refusal and stop-park in one cycle: the die parks with the refusal set
  // and hands the job back from PARK a cycle later.
  task automatic refuse_at_stop();
    scenario = "refusal at the stop";
    job_to_run();
    alloc_hot = HOT;
    rr_pend[DIE] = 1'b1;
    tick();
    answer_slot(1'b0, 0);
    stop_park = 1'b1;
    tick();
    alloc_hot = '0;
    expect_phase("parked", PH_PARK);
    expect_refused("parked", 1'b1);
    tick();
    expect_phase("handed back", PH_FIN);
    expect_open("handed back", 1'b0);
    tick();
    end_then_take("idle after the hand-back");
  endtask

  // Refusal a cycle before the stop: the stop hands the job back from RUN
  task automatic refuse_before_stop();
    scenario = "refusal before the stop";
    job_to_run();
    alloc_hot = HOT;
    tick();
    answer_slot(1'b0, 0);
    rr_pend[DIE] = 1'b1;
    tick();
    alloc_hot = '0;
    expect_refused("refused", 1'b1);
    stop_park = 1'b1;
    tick();
    expect_phase("handed back", PH_FIN);
    expect_open("handed back", 1'b0);
    tick();
    end_then_take("idle after the hand-back");
  endtask

  // A metadata-only job in DOUT refused its next slot while a re-read waits
  task automatic refuse_in_dout();
    scenario = "refusal in DOUT";
    meta_to_dout();
    alloc_hot = HOT;
    rr_pend[DIE] = 1'b1;
    tick();
    answer_slot(1'b0, 0);
    tick();
    alloc_hot = '0;
    expect_phase("refused", PH_DOUT);
    expect_refused("refused", 1'b1);
    tick();
    expect_phase("handed back", PH_FIN);
    expect_open("handed back", 1'b0);
    tick();
    end_then_take("idle after the hand-back");
  endtask

  // A slot granted in the stop's cycle: the die parks holding it, opens,
  // takes the re-read and parks again beneath a second one.
  task automatic grant_at_stop();
    scenario = "grant at the stop";
    job_to_run();
    alloc_hot = HOT;
    rr_pend[DIE] = 1'b1;
    tick();
    answer_slot(1'b1, 4);
    stop_park = 1'b1;
    tick();
    alloc_hot = '0;
    expect_phase("parked", PH_PARK);
    expect_refused("parked", 1'b0);
    expect_hold("parked", 1'b1);
    expect_open("parked", 1'b0);
    if (!o_hold_drop[DIE]) fail("parked: held slot not dropped");
    tick();
    free_hot = HOT;
    expect_phase("parked", PH_PARK);
    take_reread("parked holding a slot");

    rcol_valid = 1'b1;
    rcol_die   = DIE_W'(DIE);
    rcol       = '0;
    tick();
    expect_phase("re-read column", PH_READ);
    run_more   = 1'b1;
    run_issued = 1'b0;
    run_to_end(PG_READ);
    tick();
    expect_phase("re-read array read over", PH_DOUT);
    start_prog_now(PG_DOUT);
    run_prog = PG_DOUT;
    tick();
    run_started = 1'b1;
    dout_issue  = 1'b1;
    tick();
    run_issued = 1'b1;
    run_more   = 1'b0;
    eng_end    = 1'b1;
    tick();
    expect_phase("re-read sent", PH_FIN);
    rr_pend[DIE] = 1'b1;
    tick();
    expect_phase("re-read over", PH_PARK);
    expect_open("re-read over", 1'b1);
    if (o_rr_act[DIE]) fail("re-read over: re-read still active");
    tick();
    take_reread("parked beneath a second re-read");
  endtask

  // A metadata-only job in DOUT granted its slot while a re-read waits
  task automatic grant_in_dout();
    scenario = "grant in DOUT";
    meta_to_dout();
    alloc_hot = HOT;
    rr_pend[DIE] = 1'b1;
    tick();
    answer_slot(1'b1, 3);
    tick();
    alloc_hot = '0;
    expect_phase("granted", PH_DOUT);
    expect_hold("granted", 1'b1);
    tick();
    expect_phase("parked", PH_PARK);
    free_hot = HOT;
    take_reread("parked holding a slot");
  endtask

  // Stop-park with no slot request out: the flag rises with the park
  task automatic park_no_request();
    scenario = "park with no request";
    job_to_run();
    rr_pend[DIE] = 1'b1;
    tick();
    stop_park = 1'b1;
    tick();
    expect_phase("parked", PH_PARK);
    take_reread("parked");
  endtask

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2000;
    errors = 0;
    cycle = 0;
    open_cycles = 0;
    scenario = "reset";

    chan_rst      = 1'b0;
    foreach (retry[p, r]) retry[p][r] = '0;
    die_timeout   = 32'd5000;
    q_aborting    = '0;
    rb_n          = '1;
    quiet         = '1;
    rr_pend       = '0;
    disp          = '0;
    rr            = '0;
    jcol_die      = '0;
    jcol          = '0;
    rcol_die      = '0;
    rcol          = '0;
    mr            = '0;
    mr_wait       = '0;
    start_die     = '0;
    start_prog    = PG_RESET;
    run_die       = DIE_W'(DIE);
    run_hot       = HOT;
    run_prog      = PG_RESET;
    run_more      = 1'b0;
    run_issued    = 1'b0;
    col_step      = '0;
    eng_susp_pc   = '0;
    alloc_hot     = '0;
    alloc_slot    = '0;
    park_out      = '0;
    jobend_ready  = 1'b1;
    drop_busy_hot = '0;
    strm_job      = '0;
    strm_rr       = '0;
    foreach (cut_rel[d]) cut_rel[d] = '0;
    clear_pulses();

    refuse_at_stop();
    refuse_before_stop();
    refuse_in_dout();
    grant_at_stop();
    grant_in_dout();
    park_no_request();
    tick();
    tick();

    $display("%0d cycles, open flag high in %0d die cycles", cycle, open_cycles);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
