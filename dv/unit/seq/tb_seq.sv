// Unit testbench of one channel sequencer with a PHY, eight NAND dies, an allocator and a job source.
`timescale 1ns / 1ps
module tb_seq;
  import ilc_pkg::*;

  localparam int CHAN = 2;
  localparam int NDIE = DIES_PER_CHAN;
  localparam int T_FEAT = 40;
  localparam int T_RST = 150;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                  chan_rst;
  logic                  ucode_we;
  logic [UADDR_W-1:0]    ucode_addr;
  logic [31:0]           ucode_wdata;
  ucode_entry_t          uentry;
  retry_row_t            retry [NUM_PTYPES][RETRY_ROWS];
  logic [31:0]           die_timeout;
  logic [NUM_QUEUES-1:0] q_aborting;
  logic                  disp_valid;
  logic                  disp_ready;
  disp_t                 disp;
  logic [NDIE-1:0]       die_idle;
  logic                  jobend_valid;
  logic                  jobend_ready;
  jobend_t               jobend;
  logic                  alloc_req;
  sect_ctx_t             alloc_ctx;
  logic                  alloc_ack;
  logic                  alloc_ok;
  logic [SLOT_W-1:0]     alloc_slot;
  logic                  free_valid;
  logic [SLOT_W-1:0]     free_slot;
  logic                  step_valid;
  logic                  step_ready;
  phy_step_t             step;
  logic [NDIE-1:0]       rb_n;
  logic                  rd_valid;
  logic [2:0]            rd_nbytes;
  logic [31:0]           rd_data;
  stream_t               strm;
  sect_ctx_t             strm_ctx;
  soft_tag_t             strm_soft;
  logic [NDIE-1:0]       rr_pend;
  logic [NDIE-1:0]       rr_open;
  logic                  rr_valid;
  reread_t               rr_offer;
  logic                  rr_take;
  logic                  rr_drop_valid;
  logic                  rr_drop_ready;
  logic [SLOT_W-1:0]     rr_drop_slot;
  status_e               rr_drop_status;
  logic                  busy;
  logic                  rst_busy;
  logic [XSHARE_W-1:0]   xor_share;
  logic [NDIE-1:0]       die_wait;
  logic                  mr_valid;
  xor_read_t             mr;
  logic                  xcancel;
  logic [XNUM_W-1:0]     xcancel_num;
  logic                  ask_valid;
  logic                  ask_ready;
  xor_ask_t              ask;
  logic                  grant_valid;
  xor_grant_t            grant;
  logic                  mend_valid;
  xor_mend_t             mend;
  logic                  lease_on;
  logic [BANK_W-1:0]     lease_bank;
  logic                  lease_ask;
  logic                  lease_grant;
  logic                  bank_use;
  logic                  mlast;
  xor_tag_t              strm_xor;

  ilc_seq #(
    .CHAN (CHAN)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_chan_rst     (chan_rst),
    .i_ucode_we     (ucode_we),
    .i_ucode_addr   (ucode_addr),
    .i_ucode_wdata  (ucode_wdata),
    .i_ucode_entry  (uentry),
    .i_retry        (retry),
    .i_die_timeout  (die_timeout),
    .i_q_aborting   (q_aborting),
    .i_xor_share    (xor_share),
    .i_disp_valid   (disp_valid),
    .o_disp_ready   (disp_ready),
    .i_disp         (disp),
    .o_die_idle     (die_idle),
    .i_die_wait     (die_wait),
    .o_jobend_valid (jobend_valid),
    .i_jobend_ready (jobend_ready),
    .o_jobend       (jobend),
    .i_rr_pend         (rr_pend),
    .o_rr_open         (rr_open),
    .i_rr_valid        (rr_valid),
    .i_rr              (rr_offer),
    .o_rr_take         (rr_take),
    .o_rr_drop_valid   (rr_drop_valid),
    .i_rr_drop_ready   (rr_drop_ready),
    .o_rr_drop_slot    (rr_drop_slot),
    .o_rr_drop_status  (rr_drop_status),
    .i_mr_valid     (mr_valid),
    .i_mr           (mr),
    .i_cancel       (xcancel),
    .i_cancel_num   (xcancel_num),
    .o_ask_valid    (ask_valid),
    .i_ask_ready    (ask_ready),
    .o_ask          (ask),
    .i_grant_valid  (grant_valid),
    .i_grant        (grant),
    .o_mend_valid   (mend_valid),
    .o_mend         (mend),
    .i_lease_on     (lease_on),
    .i_lease_bank   (lease_bank),
    .o_lease_ask    (lease_ask),
    .i_lease_grant  (lease_grant),
    .o_bank_use     (bank_use),
    .o_mlast        (mlast),
    .o_alloc_req    (alloc_req),
    .o_alloc_ctx    (alloc_ctx),
    .i_alloc_ack    (alloc_ack),
    .i_alloc_ok     (alloc_ok),
    .i_alloc_slot   (alloc_slot),
    .o_free_valid   (free_valid),
    .o_free_slot    (free_slot),
    .o_step_valid   (step_valid),
    .i_step_ready   (step_ready),
    .o_step         (step),
    .i_rb_n         (rb_n),
    .i_rd_valid     (rd_valid),
    .i_rd_nbytes    (rd_nbytes),
    .i_rd_data      (rd_data),
    .o_strm         (strm),
    .o_strm_ctx     (strm_ctx),
    .o_strm_soft    (strm_soft),
    .o_strm_xor     (strm_xor),
    .o_busy         (busy),
    .o_rst_busy     (rst_busy)
  );

  // KNOBS
  string test_name;
  int    seed;
  int    num_jobs;
  int    count_min;
  int    count_max;
  int    t_read;
  int    refuse_pct;
  int    slot_cap;
  int    release_min;
  int    early_ready;
  int    watchdog;
  int    check_target;
  int    meta_pct;
  int    rr_pct;           // job sectors that get a re-read
  int    soft_pct;         // re-reads that are soft reads
  int    spread;           // dispatch to the dies in turn
  int    rr_slow;          // re-reads whose die never finishes the first array read
  int    rst_gap;          // cycles at least between channel resets
  int    inject;           // mean cycles between re-reads of made-up sectors, 0 for none
  int    hit_park;         // time channel resets and aborts to follow a refusal
  int    xor_cancel_pct;   // rebuilds drained by a cancel
  int    xor_refuse_pct;   // accumulator asks refused
  int    share;            // XOR_SHARE of the debt tests
  int    lease_wait;       // longest wait of a lease grant, 0 for no lease

  // CHECK STATE
  int       errors;
  longint   cycle;
  longint   abort_rise [NUM_QUEUES];
  longint   rst_release;
  longint   phy_taken;
  longint   offer_cycle;     // cycle the offered step first showed
  bit       offer_open;

  bit          chan_rst_prev;

  // MEMBER READ STATE
  localparam int ACC_SLOT = NUM_SLOTS - 1;
  localparam int PG_MEMBER = -100;

  typedef enum int {
    MR_NONE,
    MR_SENT,
    MR_ASKED,
    MR_GRANTED
  } mr_state_e;

  mr_state_e   mr_state [NDIE];
  xor_read_t   mr_rec [NDIE];
  longint      mr_sent [NDIE];
  longint      mr_enter [NDIE];
  longint      mr_answer_at [NDIE];
  bit          mr_first [NDIE];
  int          mr_send_list [$];
  logic [XNUM_W-1:0] xnum;
  bit          xfirst_given;
  bit          strm_is_mr;
  int          strm_mr_die;
  int          mr_streamed;
  int          mr_cancels;
  int          mr_refusals;
  int          mr_entries;
  int          mr_freed_checks;
  int          mr_free_die;
  longint      mr_free_at;
  longint      hold_cycles;
  longint      busy_cycles;
  longint      hold_max;
  longint      hold_cur;
  longint      bus_up;
  longint      bus_wait_cycles;
  bit          debt_measure;
  longint      xcancel_rise;
  longint      ask_up;              // cycle the ask on the port rose
  bit          ask_prev;

  // RE-READ STATE
  typedef struct {
    bit      queued;
    bit      taken;
    reread_t r;
    int      reads;          // reads whose sof was seen
    int      confirms;       // array reads started for it
    bit      chan_seen;
    bit      abort_seen;
    bit      trouble_seen;
    bit      job_read_seen;  // a job array read ran on the die meanwhile
  } rr_rec_t;

  rr_rec_t         rr_slot [NUM_SLOTS];
  int              rr_list [$];        // queued slots, oldest first
  int              rr_later [$];       // slots whose re-read is still being decided
  longint          rr_due [NUM_SLOTS];
  int              rr_die [NDIE];      // slot of the re-read taken on the die, or -1
  longint          rr_since [NDIE];    // cycle since which the die has a queued re-read, or -1
  int              page_owner [NDIE];  // job id, -2 - slot for a re-read, or -1
  int              rr_open_count;
  int              rr_taken_count;
  int              rr_done_count;
  int              rr_drop_count;
  int              rr_kind_count [4];
  int              rr_drop_by [16];
  bit              strm_is_rr;
  soft_tag_t       strm_soft_exp;
  logic [31:0]     strm_rr_ofs;
  int              rr_offer_slot;
  logic [NDIE-1:0] open_before;
  int              ofs_sets;
  int              ofs_skips;          // read selection changed, bytes equal, no set-offset
  int              last_sel [NDIE];
  logic [31:0]     last_ofs [NDIE];
  int              ofs_sets_at_read [NDIE];
  int              job_resumes;        // job array reads after a re-read took the die
  bit              rr_trouble [NDIE];  // a slow re-read read was set up on the die
  bit              rr_rows_seen [NUM_PTYPES][RETRY_ROWS];

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // MICROCODE
  function automatic logic [31:0] instr(uop_e op, usrc_e src, int imm);
    return {op, src, 8'd0, 16'(imm)};
  endfunction

  logic [31:0] program_words [UCODE_DEPTH];

  task automatic load_ucode(input int base_read, input int base_dout, input int base_ofs, input int base_rst);
    int a;
    foreach (program_words[i]) program_words[i] = 32'($urandom) | 32'hF000_0000;
    a = base_read;
    program_words[a++] = instr(UOP_CMD, USRC_IMM, 'h00);
    program_words[a++] = instr(UOP_ADDR, USRC_COL_LO, 0);
    program_words[a++] = instr(UOP_ADDR, USRC_COL_HI, 0);
    program_words[a++] = instr(UOP_ADDR, USRC_ROW0, 0);
    program_words[a++] = instr(UOP_ADDR, USRC_ROW1, 0);
    program_words[a++] = instr(UOP_ADDR, USRC_ROW2, 0);
    program_words[a++] = instr(UOP_CMD, USRC_IMM, 'h30);
    program_words[a++] = instr(UOP_WAIT_RDY, USRC_IMM, 0);
    program_words[a++] = instr(UOP_END, USRC_IMM, 0);
    a = base_dout;
    program_words[a++] = instr(UOP_CMD, USRC_IMM, 'h05);
    program_words[a++] = instr(UOP_ADDR, USRC_COL_LO, 0);
    program_words[a++] = instr(UOP_ADDR, USRC_COL_HI, 0);
    program_words[a++] = instr(UOP_CMD, USRC_IMM, 'hE0);
    program_words[a++] = instr(UOP_WAIT, USRC_IMM, 16);
    program_words[a++] = instr(UOP_DOUT, USRC_IMM, 0);
    program_words[a++] = instr(UOP_END, USRC_IMM, 0);
    a = base_ofs;
    program_words[a++] = instr(UOP_CMD, USRC_IMM, 'hEF);
    program_words[a++] = instr(UOP_ADDR, USRC_IMM, 'h89);
    program_words[a++] = instr(UOP_DIN, USRC_OFS0, 0);
    program_words[a++] = instr(UOP_DIN, USRC_OFS1, 0);
    program_words[a++] = instr(UOP_DIN, USRC_OFS2, 0);
    program_words[a++] = instr(UOP_DIN, USRC_OFS3, 0);
    program_words[a++] = instr(UOP_WAIT_RDY, USRC_IMM, 0);
    program_words[a++] = instr(UOP_END, USRC_IMM, 0);
    a = base_rst;
    program_words[a++] = instr(UOP_CMD, USRC_IMM, 'hFF);
    program_words[a++] = instr(UOP_WAIT_RDY, USRC_IMM, 0);
    program_words[a++] = instr(UOP_END, USRC_IMM, 0);
    for (int i = 0; i < UCODE_DEPTH; i++) begin
      @(negedge clk);
      ucode_we = 1;
      ucode_addr = UADDR_W'(i);
      ucode_wdata = program_words[i];
    end
    @(negedge clk);
    ucode_we = 0;
    uentry.read = UADDR_W'(base_read);
    uentry.dout = UADDR_W'(base_dout);
    uentry.set_offset = UADDR_W'(base_ofs);
    uentry.reset = UADDR_W'(base_rst);
  endtask

  // NAND DIES
  typedef enum int {
    DS_IDLE,
    DS_READ_ADDR,
    DS_READ_CONFIRM,
    DS_COL_ADDR,
    DS_COL_CONFIRM,
    DS_FEAT_ADDR,
    DS_FEAT_DATA
  } dstate_e;

  dstate_e     d_state [NDIE];
  int          d_nbytes [NDIE];
  logic [39:0] d_addr [NDIE];
  longint      d_busy_until [NDIE];
  bit          d_dead [NDIE];        // busy for good, a reset does not help
  bit          d_slow [NDIE];        // its next array read takes very long
  logic [31:0] d_ofs [NDIE];
  logic [31:0] d_feat [NDIE];
  bit          d_page_valid [NDIE];
  int          d_page_row [NDIE];
  logic [31:0] d_page_ofs [NDIE];
  int          d_col [NDIE];
  bit          d_pending_read [NDIE];
  int          d_pending_row [NDIE];
  bit          d_need_ffh [NDIE];
  int          d_ofs_sets [NDIE];
  int          d_reads [NDIE];

  function automatic bit die_busy(int d);
    return d_dead[d] || cycle < d_busy_until[d];
  endfunction

  function automatic logic [7:0] page_byte(int d, int row, logic [31:0] ofs, int col);
    logic [31:0] x;
    x = 32'(d) * 32'h9E37_79B1 ^ 32'(row) * 32'h85EB_CA6B ^ ofs * 32'hC2B2_AE35 ^ 32'(col) * 32'h27D4_EB2F;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x[7:0];
  endfunction

  // A die finishes a pending array read when its busy time ends
  function automatic void die_tick(int d);
    if (d_pending_read[d] && !die_busy(d)) begin
      d_pending_read[d] = 0;
      d_page_valid[d] = 1;
      d_page_row[d] = d_pending_row[d];
      d_page_ofs[d] = d_ofs[d];
      d_reads[d]++;
    end
  endfunction

  function automatic void die_command(int d, logic [7:0] cmd);
    if (cmd == 8'hFF) begin
      d_state[d] = DS_IDLE;
      d_pending_read[d] = 0;
      d_page_valid[d] = 0;
      d_ofs[d] = 0;
      d_busy_until[d] = cycle + T_RST;
      d_need_ffh[d] = 0;
      return;
    end
    if (d_need_ffh[d] && phy_taken >= rst_release) fail($sformatf("die %0d: command %02h before its reset", d, cmd));
    if (die_busy(d)) begin
      fail($sformatf("die %0d: command %02h while busy", d, cmd));
      return;
    end
    case (cmd)
      8'h00: begin
        d_state[d] = DS_READ_ADDR;
        d_nbytes[d] = 0;
      end
      8'h30: begin
        if (d_state[d] != DS_READ_CONFIRM) fail($sformatf("die %0d: 30h out of sequence", d));
        d_state[d] = DS_IDLE;
        d_pending_read[d] = 1;
        d_pending_row[d] = int'(d_addr[d][39:16]);
        d_col[d] = int'(d_addr[d][15:0]);
        d_busy_until[d] = cycle + (d_slow[d] ? 64'd1_000_000_000 : longint'(t_read));
        d_slow[d] = 0;
        d_page_valid[d] = 0;
      end
      8'h05: begin
        d_state[d] = DS_COL_ADDR;
        d_nbytes[d] = 0;
      end
      8'hE0: begin
        if (d_state[d] != DS_COL_CONFIRM) fail($sformatf("die %0d: E0h out of sequence", d));
        d_state[d] = DS_IDLE;
        d_col[d] = int'(d_addr[d][15:0]);
      end
      8'hEF: begin
        d_state[d] = DS_FEAT_ADDR;
        d_nbytes[d] = 0;
      end
      default: fail($sformatf("die %0d: unknown command %02h", d, cmd));
    endcase
  endfunction

  function automatic void die_address(int d, logic [7:0] a);
    if ((d_need_ffh[d] && phy_taken >= rst_release) || die_busy(d)) begin
      fail($sformatf("die %0d: address cycle while busy or before its reset", d));
      return;
    end
    case (d_state[d])
      DS_READ_ADDR: begin
        d_addr[d][8*d_nbytes[d]+:8] = a;
        d_nbytes[d]++;
        if (d_nbytes[d] == 5) d_state[d] = DS_READ_CONFIRM;
      end
      DS_COL_ADDR: begin
        d_addr[d][8*d_nbytes[d]+:8] = a;
        d_nbytes[d]++;
        if (d_nbytes[d] == 2) d_state[d] = DS_COL_CONFIRM;
      end
      DS_FEAT_ADDR: begin
        if (a != 8'h89) fail($sformatf("die %0d: feature address %02h", d, a));
        d_state[d] = DS_FEAT_DATA;
        d_nbytes[d] = 0;
      end
      default: fail($sformatf("die %0d: address cycle out of sequence", d));
    endcase
  endfunction

  function automatic void die_data_in(int d, logic [7:0] b);
    if ((d_need_ffh[d] && phy_taken >= rst_release) || die_busy(d) || d_state[d] != DS_FEAT_DATA) begin
      fail($sformatf("die %0d: data-in out of sequence", d));
      return;
    end
    d_feat[d][8*d_nbytes[d]+:8] = b;
    d_nbytes[d]++;
    if (d_nbytes[d] == 4) begin
      if (d_feat[d] == d_ofs[d]) fail($sformatf("die %0d: set-offset sent the offsets %08h it already had", d, d_ofs[d]));
      ofs_sets++;
      d_ofs[d] = d_feat[d];
      d_ofs_sets[d]++;
      d_state[d] = DS_IDLE;
      d_busy_until[d] = cycle + T_FEAT;
    end
  endfunction

  // PHY
  int          phy_left;
  int          phy_beats;
  int          phy_bytes;
  int          phy_beat_idx;
  phy_step_t   phy_cur;
  longint      bus_data_cycles;
  longint      bus_window;
  longint      bus_cmd_cycles;
  longint      bus_idle_cycles;
  bit          measuring;

  function automatic int dout_beats(int nbytes);
    int n;
    n = 0;
    while (nbytes > 0) begin
      nbytes -= (n % 3 == 2) ? 2 : 3;
      n++;
    end
    return n;
  endfunction

  // Drives the PHY outputs for this cycle from its state
  function automatic void phy_drive();
    for (int d = 0; d < NDIE; d++) begin
      die_tick(d);
      rb_n[d] = !die_busy(d);
    end
    step_ready = phy_left == 0;
    rd_valid = 0;
    rd_nbytes = 3'($urandom);
    rd_data = $urandom;
    if (phy_beats > 0) begin
      int n;
      int d;
      d = phy_cur.ce;
      n = (phy_beat_idx % 3 == 2) ? 2 : 3;
      if (n > phy_bytes) n = phy_bytes;
      for (int k = 0; k < n; k++) begin
        rd_data[8*k+:8] = page_byte(d, d_page_row[d], d_page_ofs[d], d_col[d]);
        d_col[d]++;
      end
      rd_valid = 1;
      rd_nbytes = 3'(n);
      phy_bytes -= n;
      phy_beat_idx++;
      phy_beats--;
      if (measuring) bus_data_cycles++;
    end
    if (measuring) bus_window++;
  endfunction

  function automatic void phy_finish();
    case (phy_cur.op)
      STEP_CMD: die_command(phy_cur.ce, phy_cur.arg[7:0]);
      STEP_ADDR: die_address(phy_cur.ce, phy_cur.arg[7:0]);
      STEP_DIN: die_data_in(phy_cur.ce, phy_cur.arg[7:0]);
      default: ;
    endcase
  endfunction

  // Takes a step offered in this cycle, or runs the current one
  function automatic void phy_sample();
    if (measuring && !rd_valid) begin
      if (!step_ready || step_valid) bus_cmd_cycles++;
      else bus_idle_cycles++;
    end
    if (chan_rst && step_valid) fail("step offered during a channel reset");
    if (step_valid && !offer_open) begin
      offer_open = 1;
      offer_cycle = cycle;
    end
    if (!step_valid || step_ready) offer_open = 0;
    if (step_valid && step_ready) begin
      if ($isunknown(step)) fail("step with unknown fields");
      phy_cur = step;
      phy_taken = cycle;
      phy_beat_idx = 0;
      case (step.op)
        STEP_CMD, STEP_ADDR, STEP_DIN: phy_left = 3;
        STEP_WAIT: phy_left = step.arg == 0 ? 0 : int'(step.arg) - 1;
        STEP_DOUT: begin
          int d;
          d = step.ce;
          if (die_busy(d) || d_need_ffh[d]) fail($sformatf("die %0d: data-out while busy", d));
          if (!d_page_valid[d]) fail($sformatf("die %0d: data-out without a loaded page", d));
          if (step.arg == 0 || step.arg > 16'd1168) fail("data-out length out of range");
          dout_check(d, int'(step.arg));
          phy_bytes = int'(step.arg);
          phy_beats = dout_beats(phy_bytes);
          phy_left = early_ready ? phy_beats - 1 : phy_beats;
        end
        default: begin
          fail($sformatf("step op %0d", step.op));
          phy_left = 0;
        end
      endcase
      if (step.op == STEP_CMD) step_log_cmd(step.ce, step.arg[7:0]);
      if (phy_left == 0) phy_finish();
    end else if (phy_left > 0) begin
      phy_left--;
      if (phy_left == 0) phy_finish();
    end
  endfunction

  // JOBS
  typedef struct {
    bit          open;
    disp_t       d;
    logic [31:0] streamed;
    int          next_rel;
    int          alloc_rel;
    bit          chan_reset_seen;
    bit          abort_seen;
    bit          trouble_seen;
    int          sof_after_abort;
    logic [31:0] ofs;
    int          douts;
    int          array_reads;
    int          col_sets;
    int          preempts;
    bit          parked;         // handed back and not yet offered again
    longint      park_due;
    int          skip;
    int          parks;
    bit          reset_on_die;   // a channel reset came while the job was on its die
    bit          park_at_reset;  // its park event was on the port at a channel reset
  } job_t;

  job_t        jobs [NUM_JOBS];
  int          jobs_made;
  int          jobs_ended;
  int          meta_jobs_ended;
  int          meta_sectors;
  int          status_count [16];
  bit          die_trouble [NDIE];    // slow or dead die: a NAND_TIMEOUT is allowed
  bit          die_dead_seen [NDIE];
  int          dispatch_stop;
  bit          pend_valid;
  bit          pend_resume;
  disp_t       pend;
  int          parks_seen;
  int          resumes;
  int          park_passes;        // dispatches to a die on which another job is parked
  int          park_kills;
  int          park_idle_die;      // die whose park event was taken last cycle, or -1
  int          park_idle_next;
  int          park_idle_checks;
  logic [31:0] expect_ofs [NDIE];     // offsets each die has after its last set-offset

  function automatic int flash_len(mode_t m);
    return int'(flash_bytes(m));
  endfunction

  // Bounded draws go through a variable before they reach a field of a
  // wide struct, because Verilator 5.052 splits an assignment to a field that
  // crosses a 32-bit word and evaluates $urandom once for each part.
  function automatic disp_t make_job(int id, int d);
    disp_t j;
    int spp;
    int cnt;
    int tsel;
    int first;
    j.job = JOB_W'(id);
    j.queue = QUEUE_W'($urandom);
    j.die = DIE_W'(d);
    j.ptype = PTYPE_W'($urandom);
    j.row = ROW_W'($urandom);
    j.mode = '0;
    j.mode.sect_1k = ($urandom % 4) == 0;
    tsel = int'($urandom % 6);
    j.mode.tsel = tsel_e'(tsel);
    if (int'($urandom % 100) < meta_pct) j.mode.kind = KIND_META;
    spp = j.mode.sect_1k ? 16 : 32;
    cnt = count_min + int'($urandom % (count_max - count_min + 1));
    if (cnt > spp) cnt = spp;
    j.count = COUNT_W'(cnt);
    first = int'($urandom % (spp - cnt + 1));
    j.first = SECT_W'(first);
    if (int'(j.first) + cnt > spp)
      fail($sformatf("job %0d made with sectors %0d to %0d of %0d", id, j.first, int'(j.first) + cnt - 1, spp));
    j.skip = '0;
    return j;
  endfunction

  int spread_next;
  int jobs_on_die [NDIE];
  int die_last [NDIE] = '{default: -1};  // job dispatched last to each die

  function automatic int free_job_id();
    int start;
    start = $urandom % NUM_JOBS;
    for (int k = 0; k < NUM_JOBS; k++) begin
      if (!jobs[(start + k) % NUM_JOBS].open) return (start + k) % NUM_JOBS;
    end
    return -1;
  endfunction

  function automatic bit parked_on(int d, int q);
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (jobs[j].open && jobs[j].parked && int'(jobs[j].d.die) == d && int'(jobs[j].d.queue) == q) return 1;
    end
    return 0;
  endfunction

  // Job table stand-in for parked jobs: a parked job of an aborting queue or
  // of a reset channel ends without the sequencer, with its sectors from the
  // resume point unread.
  function automatic void park_kill();
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (!jobs[j].open || !jobs[j].parked || (pend_valid && pend_resume && int'(pend.job) == j)) continue;
      if (jobs[j].chan_reset_seen || q_aborting[jobs[j].d.queue]) begin
        status_count[jobs[j].chan_reset_seen ? ST_CHANNEL_RESET : ST_ABORTED]++;
        jobs[j].open = 0;
        jobs_ended++;
        park_kills++;
      end
    end
  endfunction

  // Dispatcher stand-in: offers a job to an idle die, holds it until taken.
  // A parked job is offered again with skip = resume once its time is up;
  // other queues' jobs may take its die meanwhile.
  function automatic void disp_drive();
    park_kill();
    if (!pend_valid && !chan_rst) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (!pend_valid && jobs[j].open && jobs[j].parked && cycle >= jobs[j].park_due
            && die_idle[jobs[j].d.die] && !q_aborting[jobs[j].d.queue] && !jobs[j].chan_reset_seen) begin
          pend = jobs[j].d;
          pend.skip = SECT_W'(jobs[j].skip);
          pend_valid = 1;
          pend_resume = 1;
        end
      end
    end
    if (!pend_valid && jobs_made < num_jobs && cycle < dispatch_stop && !chan_rst) begin
      int id;
      int d;
      int start;
      id = free_job_id();
      d = -1;
      start = spread ? spread_next : $urandom % NDIE;
      for (int k = 0; k < NDIE; k++) begin
        if (d < 0 && die_idle[(start + k) % NDIE]) d = (start + k) % NDIE;
      end
      if (d >= 0) spread_next = (d + 1) % NDIE;
      if (id >= 0 && d >= 0 && ($urandom % 4) != 0) begin
        pend = make_job(id, d);
        while (q_aborting[pend.queue] || parked_on(d, int'(pend.queue))) pend.queue = QUEUE_W'($urandom);
        pend_valid = 1;
        pend_resume = 0;
      end
    end
    disp_valid = pend_valid;
    if (pend_valid) begin
      disp = pend;
    end else begin
      logic [95:0] junk;
      junk = {$urandom, $urandom, $urandom};
      disp = disp_t'(junk[$bits(disp_t)-1:0]);
    end
  endfunction

  function automatic void disp_sample();
    if (disp_valid && disp_ready) begin
      int id;
      id = pend.job;
      if (!die_idle[pend.die]) fail("dispatch taken by a die that is not idle");
      if (rr_since[pend.die] >= 0 && cycle > rr_since[pend.die] + 2)
        fail($sformatf("die %0d: job dispatched while a re-read waits", pend.die));
      if (mr_state[pend.die] == MR_SENT && mr_enter[pend.die] < 0 && cycle > mr_sent[pend.die] + 2)
        fail($sformatf("die %0d: job dispatched while a member read waits", pend.die));
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (j != id && jobs[j].open && jobs[j].parked && jobs[j].d.die == pend.die) begin
          park_passes++;
          break;
        end
      end
      if (pend_resume) begin
        if (!jobs[id].open || !jobs[id].parked) fail($sformatf("job %0d offered again but not parked", id));
        jobs[id].parked = 0;
        jobs[id].reset_on_die = 0;
        jobs[id].park_at_reset = 0;
        jobs[id].douts = jobs[id].skip;
        jobs[id].ofs = retry[pend.ptype][0];
        if (die_trouble[pend.die]) jobs[id].trouble_seen = 1;
        resumes++;
      end else begin
        if (jobs[id].open) fail($sformatf("job %0d dispatched while open", id));
        jobs[id] = '{open: 1, d: pend, streamed: 0, next_rel: 0, alloc_rel: 0, chan_reset_seen: 0, abort_seen: 0,
                     trouble_seen: die_trouble[pend.die], sof_after_abort: 0, ofs: retry[pend.ptype][0],
                     douts: 0, array_reads: 0, col_sets: 0, preempts: 0, parked: 0, park_due: 0, skip: 0, parks: 0,
                     reset_on_die: 0, park_at_reset: 0};
        jobs_made++;
      end
      pend_valid = 0;
      jobs_on_die[pend.die]++;
      die_last[pend.die] = id;
    end
  endfunction

  function automatic logic [31:0] low_mask(int n);
    return (n >= 32) ? 32'hFFFF_FFFF : (32'd1 << n) - 1;
  endfunction

  function automatic void jobend_sample();
    if (jobend_valid && jobend_ready) begin
      int id;
      logic [31:0] expect_unread;
      id = jobend.job;
      if (!jobs[id].open || jobs[id].parked) begin
        fail($sformatf("job end for job %0d, which is not open or is parked", id));
        return;
      end
      // A park event comes after every sector before the refused one has
      // streamed, and the die is idle from the next cycle.
      if (jobend.park) begin
        if (jobend.status != ST_OK || jobend.unread != 0)
          fail($sformatf("job %0d: park event with status %0d, unread %08h", id, jobend.status, jobend.unread));
        if (int'(jobend.resume) != jobs[id].next_rel || int'(jobend.resume) != jobs[id].alloc_rel
            || int'(jobend.resume) < jobs[id].skip || int'(jobend.resume) >= int'(jobs[id].d.count))
          fail($sformatf("job %0d: parked at sector %0d, streamed %0d, reserved %0d, skip %0d", id, jobend.resume,
                         jobs[id].next_rel, jobs[id].alloc_rel, jobs[id].skip));
        if (jobs[id].reset_on_die && !jobs[id].park_at_reset)
          fail($sformatf("job %0d: handed back across a channel reset", id));
        if (jobs[id].streamed != low_mask(int'(jobend.resume)))
          fail($sformatf("job %0d: parked at sector %0d with sectors %08h streamed", id, jobend.resume,
                         jobs[id].streamed));
        if (!chan_rst && !rr_pend[jobs[id].d.die] && u_dut.phase[jobs[id].d.die] == ilc_seq_pkg::PH_IDLE
            && !u_dut.rr_act[jobs[id].d.die] && !u_dut.hold_valid[jobs[id].d.die])
          park_idle_next = jobs[id].d.die;
        jobs[id].parked = 1;
        jobs[id].skip = int'(jobend.resume);
        jobs[id].park_due = cycle + 50 + longint'($urandom % 400);
        jobs[id].parks++;
        parks_seen++;
        return;
      end
      if ((jobend.unread & low_mask(jobs[id].skip)) != 0)
        fail($sformatf("job %0d: unread %08h below its skip %0d", id, jobend.unread, jobs[id].skip));
      expect_unread = low_mask(jobs[id].d.count) & ~jobs[id].streamed;
      if (jobend.unread !== expect_unread)
        fail($sformatf("job %0d: unread %08h, expected %08h", id, jobend.unread, expect_unread));
      if (expect_unread == 0) begin
        if (jobend.status != ST_OK) fail($sformatf("job %0d: status %0d with nothing unread", id, jobend.status));
      end else begin
        case (jobend.status)
          ST_CHANNEL_RESET: if (!jobs[id].chan_reset_seen) fail($sformatf("job %0d: unexpected CHANNEL_RESET", id));
          ST_ABORTED: if (!jobs[id].abort_seen) fail($sformatf("job %0d: unexpected ABORTED", id));
          ST_NAND_TIMEOUT: if (!jobs[id].trouble_seen) fail($sformatf("job %0d: unexpected NAND_TIMEOUT", id));
          default: fail($sformatf("job %0d: status %0d with unread sectors", id, jobend.status));
        endcase
      end
      // A metadata-only job reads the array once and runs the data-out
      // program once for each sector it streams.
      if (jobs[id].d.mode.kind == KIND_META) begin
        if (jobs[id].array_reads > 1 + jobs[id].preempts + jobs[id].parks)
          fail($sformatf("job %0d: %0d array reads for a metadata-only job", id, jobs[id].array_reads));
        if (!jobs[id].chan_reset_seen && !jobs[id].abort_seen && !jobs[id].trouble_seen
            && jobs[id].col_sets != $countones(jobs[id].streamed))
          fail($sformatf("job %0d: %0d data-out runs for %0d sectors", id, jobs[id].col_sets,
                         $countones(jobs[id].streamed)));
        meta_jobs_ended++;
      end
      status_count[jobend.status]++;
      jobs[id].open = 0;
      jobs_ended++;
    end
  endfunction

  // SLOTS
  typedef enum int {
    SL_FREE,
    SL_ALLOC,
    SL_FILLING,
    SL_FILLED,
    SL_RR         // held by recovery for a re-read
  } slot_state_e;

  slot_state_e slot_state [NUM_SLOTS];
  sect_ctx_t   slot_ctx [NUM_SLOTS];
  longint      slot_release [NUM_SLOTS];
  int          slots_held;
  int          ack_wait;
  int          allocs;
  int          refusals;
  int          refused_queue;      // queue of the last refusal
  int          seq_frees;

  function automatic void alloc_drive();
    // writer stand-in releases filled slots after a while
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_state[s] == SL_FILLED && cycle >= slot_release[s]) begin
        slot_state[s] = SL_FREE;
        slots_held--;
      end
    end
    alloc_ack = 0;
    alloc_ok = $urandom;
    alloc_slot = SLOT_W'($urandom);
    if (alloc_req) begin
      if (ack_wait < 0) ack_wait = $urandom % 4;
      if (ack_wait == 0) begin
        int s;
        alloc_ack = 1;
        s = -1;
        if (slots_held < slot_cap && int'($urandom % 100) >= refuse_pct) begin
          int start;
          start = $urandom % NUM_SLOTS;
          for (int k = 0; k < NUM_SLOTS; k++) begin
            if (s < 0 && slot_state[(start + k) % NUM_SLOTS] == SL_FREE) s = (start + k) % NUM_SLOTS;
          end
        end
        alloc_ok = s >= 0;
        if (s >= 0) alloc_slot = SLOT_W'(s);
      end else begin
        ack_wait--;
      end
    end
  endfunction

  function automatic void alloc_sample();
    if (alloc_req && alloc_ack) begin
      int id;
      ack_wait = -1;
      id = alloc_ctx.job;
      if (!jobs[id].open || jobs[id].parked) fail($sformatf("slot asked for job %0d, which is not open or is parked", id));
      if (alloc_ctx.chan != CHAN_W'(CHAN) || alloc_ctx.die != jobs[id].d.die || alloc_ctx.row != jobs[id].d.row
          || alloc_ctx.queue != jobs[id].d.queue || alloc_ctx.ptype != jobs[id].d.ptype
          || alloc_ctx.mode != jobs[id].d.mode || alloc_ctx.rkind != RK_NORMAL
          || alloc_ctx.sector != jobs[id].d.first + alloc_ctx.rel
          || int'(alloc_ctx.rel) != jobs[id].alloc_rel)
        fail($sformatf("slot context of job %0d sector %0d is wrong", id, alloc_ctx.rel));
      if (alloc_ok) begin
        slot_state[alloc_slot] = SL_ALLOC;
        slot_ctx[alloc_slot] = alloc_ctx;
        slots_held++;
        allocs++;
        jobs[id].alloc_rel++;
      end else begin
        refusals++;
        refused_queue = int'(alloc_ctx.queue);
      end
    end
    if (free_valid) begin
      if (!(slot_state[free_slot] inside {SL_ALLOC, SL_FILLING}))
        fail($sformatf("free of slot %0d in state %0d", free_slot, slot_state[free_slot]));
      else begin
        // a reserved slot given back before its sector streamed is asked for again
        if (slot_state[free_slot] == SL_ALLOC && jobs[slot_ctx[free_slot].job].open
            && !jobs[slot_ctx[free_slot].job].chan_reset_seen
            && int'(slot_ctx[free_slot].rel) == jobs[slot_ctx[free_slot].job].alloc_rel - 1)
          jobs[slot_ctx[free_slot].job].alloc_rel--;
        slot_state[free_slot] = SL_FREE;
        slots_held--;
        seq_frees++;
      end
    end
  endfunction

  // STREAM CHECK
  int          strm_off;
  int          strm_slot_cur;
  int          sectors_streamed;
  int          sof_count;

  function automatic void strm_sample();
    sect_ctx_t c;
    int id;
    int len;
    int s_bytes;
    int p_bytes;
    soft_idle_check();
    if (!strm.valid) return;
    if (strm.sof && strm_xor.valid) begin
      mr_sof();
      return;
    end
    if (strm_is_mr) begin
      mr_beat();
      return;
    end
    if (strm_xor.valid) fail("member tag on another stream");
    if (strm.sof && strm_ctx.rkind != RK_NORMAL) begin
      rr_sof(strm.slot);
      return;
    end
    if (strm_is_rr) begin
      rr_beat();
      return;
    end
    if (strm.sof) begin
      if (strm_slot_cur >= 0) fail("sof inside a sector");
      if (strm_soft.valid) fail("soft tag on a normal read");
      check_prio_sof(int'(strm_ctx.die));
      if (slot_state[strm.slot] != SL_ALLOC) fail($sformatf("sof into slot %0d, which is not reserved", strm.slot));
      if (strm_ctx != slot_ctx[strm.slot]) fail("stream context differs from the slot's context");
      c = slot_ctx[strm.slot];
      id = c.job;
      if (!jobs[id].open || jobs[id].parked)
        fail($sformatf("sector streamed for job %0d, which is not open or is parked", id));
      if (jobs[id].streamed[c.rel]) fail($sformatf("job %0d: sector %0d streamed twice", id, c.rel));
      if (int'(c.rel) != jobs[id].next_rel)
        fail($sformatf("job %0d: sector %0d streamed, expected %0d", id, c.rel, jobs[id].next_rel));
      if (q_aborting[jobs[id].d.queue]) jobs[id].sof_after_abort++;
      else jobs[id].sof_after_abort = 0;
      if (jobs[id].sof_after_abort > 2) fail($sformatf("job %0d: sectors keep streaming after its abort", id));
      slot_state[strm.slot] = SL_FILLING;
      strm_slot_cur = strm.slot;
      strm_off = (c.mode.kind == KIND_META) ? int'(code_bytes(c.mode)) : 0;
      sof_count++;
    end
    if (strm_slot_cur < 0 || strm.slot != SLOT_W'(strm_slot_cur)) begin
      fail("stream beat outside a sector or with another slot");
      return;
    end
    c = slot_ctx[strm_slot_cur];
    id = c.job;
    len = flash_len(c.mode);
    s_bytes = int'(data_bytes(c.mode.sect_1k));
    p_bytes = int'(parity_bytes(c.mode.tsel));
    if (int'(strm.offset) != strm_off) fail($sformatf("beat offset %0d, expected %0d", strm.offset, strm_off));
    for (int k = 0; k < int'(strm.nbytes); k++) begin
      int o;
      logic [7:0] b;
      o = strm_off + k;
      b = page_byte(int'(c.die), int'(c.row), jobs[id].ofs, int'(c.sector) * len + o);
      if ((o >= s_bytes && o < s_bytes + p_bytes) || o == s_bytes + p_bytes + 8 || o == s_bytes + p_bytes + 17)
        b = ~b;
      if (strm.data[8*k+:8] !== b)
        fail($sformatf("job %0d sector %0d byte %0d: %02h, expected %02h", id, c.rel, o, strm.data[8*k+:8], b));
      if (strm.meta_mask[k] !== (o >= s_bytes + p_bytes)) fail($sformatf("meta mask wrong at byte %0d", o));
    end
    for (int k = int'(strm.nbytes); k < 4; k++) begin
      if (strm.meta_mask[k]) fail("meta mask set past the beat");
    end
    strm_off += int'(strm.nbytes);
    if (strm.eof != (strm_off == len)) fail($sformatf("eof %0b at offset %0d of %0d", strm.eof, strm_off, len));
    if (strm_off > len) fail("sector overrun");
    if (strm.eof) begin
      slot_state[strm_slot_cur] = SL_FILLED;
      slot_release[strm_slot_cur] = cycle + release_min + ($urandom % (release_min + 1));
      if (c.mode.kind == KIND_NORMAL && int'($urandom % 100) < rr_pct) rr_queue(strm_slot_cur);
      jobs[id].streamed[c.rel] = 1'b1;
      jobs[id].next_rel++;
      strm_slot_cur = -1;
      sectors_streamed++;
      if (c.mode.kind == KIND_META) meta_sectors++;
    end
  endfunction


  // RE-READS
  // Recovery stand-in: a streamed sector of a normal read may get a re-read
  // of its slot. Rows, offsets, read kinds and soft tags are expected from
  // the retry and soft-read rules.
  function automatic int rr_n(reread_t r);
    if (!r.soft_read) return 1;
    return r.ctx.mode.soft5 ? 5 : 3;
  endfunction

  function automatic int rr_row(reread_t r, int i);
    if (!r.soft_read) return int'(r.rowsel);
    return (int'(r.ctx.mode.soft_base) + i) % RETRY_ROWS;
  endfunction

  function automatic void rr_queue(int s);
    reread_t r;
    sect_ctx_t c;
    int soft_base;
    int rowsel;
    c = slot_ctx[s];
    if (chan_rst || q_aborting[c.queue]) return;
    r.slot = SLOT_W'(s);
    r.ctx = c;
    r.ctx.rkind = rkind_e'($urandom);
    // the sequencer takes the page type from the re-read, never from the die's job
    if ($urandom % 2) r.ctx.ptype = PTYPE_W'($urandom);
    r.ctx.mode.soft5 = 1'($urandom);
    soft_base = 1 + int'($urandom % (RETRY_ROWS - 1));
    r.ctx.mode.soft_base = ROWSEL_W'(soft_base);
    r.soft_read = int'($urandom % 100) < soft_pct;
    rowsel = 1 + int'($urandom % (RETRY_ROWS - 1));
    r.rowsel = ROWSEL_W'(rowsel);
    r.soft_slot = SOFT_W'($urandom);
    slot_state[s] = SL_RR;
    rr_slot[s] = '{queued: 1, taken: 0, r: r, reads: 0, confirms: 0, chan_seen: 0, abort_seen: 0, trouble_seen: 0,
                   job_read_seen: 0};
    rr_due[s] = cycle + longint'($urandom % 4000);
    rr_later.push_back(s);
  endfunction

  // A re-read of a sector of some earlier job, made up, into a free slot; it
  // lands on a die whatever job that die runs now.
  function automatic void rr_inject();
    int s;
    int start;
    int tsel;
    int sector;
    sect_ctx_t c;
    if (inject == 0 || chan_rst || jobs_made >= num_jobs || ($urandom % inject) != 0 || slots_held >= slot_cap) return;
    s = -1;
    start = $urandom % NUM_SLOTS;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (s < 0 && slot_state[(start + k) % NUM_SLOTS] == SL_FREE) s = (start + k) % NUM_SLOTS;
    end
    if (s < 0) return;
    c = '0;
    c.job = JOB_W'($urandom);
    c.queue = QUEUE_W'($urandom);
    c.chan = CHAN_W'(CHAN);
    c.die = DIE_W'($urandom);
    c.ptype = PTYPE_W'($urandom);
    c.row = ROW_W'($urandom);
    c.mode.sect_1k = ($urandom % 4) == 0;
    tsel = int'($urandom % 6);
    c.mode.tsel = tsel_e'(tsel);
    sector = int'($urandom % (c.mode.sect_1k ? 16 : 32));
    c.sector = SECT_W'(sector);
    if (q_aborting[c.queue]) return;
    slot_ctx[s] = c;
    slot_state[s] = SL_RR;
    slots_held++;
    rr_queue(s);
    rr_due[s] = cycle;
  endfunction

  // A re-read is offered once its decode has failed, some time after the
  // sector's first read.
  function automatic void rr_ripen();
    int keep [$];
    foreach (rr_later[i]) begin
      int s;
      s = rr_later[i];
      if (cycle >= rr_due[s]) begin
        rr_list.push_back(s);
        if (rr_since[rr_slot[s].r.ctx.die] < 0) rr_since[rr_slot[s].r.ctx.die] = cycle;
      end else begin
        keep.push_back(s);
      end
    end
    rr_later = keep;
  endfunction

  function automatic void rr_release(int s);
    slot_state[s] = SL_FILLED;
    slot_release[s] = cycle + release_min;
  endfunction

  function automatic void rr_refresh_since();
    longint first [NDIE];
    for (int d = 0; d < NDIE; d++) first[d] = -1;
    foreach (rr_list[i]) begin
      int d;
      d = rr_slot[rr_list[i]].r.ctx.die;
      if (first[d] < 0) first[d] = rr_since[d] >= 0 ? rr_since[d] : cycle;
    end
    for (int d = 0; d < NDIE; d++) rr_since[d] = first[d];
  endfunction

  // Recovery ends queued re-reads itself on a channel reset or an abort.
  function automatic void rr_drive();
    int keep [$];
    rr_inject();
    rr_ripen();
    foreach (rr_list[i]) begin
      int s;
      s = rr_list[i];
      if (chan_rst || q_aborting[rr_slot[s].r.ctx.queue]) begin
        rr_slot[s].queued = 0;
        rr_release(s);
      end else begin
        keep.push_back(s);
      end
    end
    rr_list = keep;
    keep = {};
    foreach (rr_later[i]) begin
      int s;
      s = rr_later[i];
      if (chan_rst || q_aborting[rr_slot[s].r.ctx.queue]) begin
        rr_slot[s].queued = 0;
        rr_release(s);
      end else begin
        keep.push_back(s);
      end
    end
    rr_later = keep;
    rr_refresh_since();
    rr_pend = '0;
    foreach (rr_list[i]) rr_pend[rr_slot[rr_list[i]].r.ctx.die] = 1'b1;
    open_before = rr_open;
    rr_valid = 0;
    rr_offer_slot = -1;
    begin
      logic [$bits(reread_t)+31:0] junk;
      junk = {$urandom, $urandom, $urandom, $urandom};
      rr_offer = reread_t'(junk[$bits(reread_t)-1:0]);
    end
    if (rr_list.size() > 0 && ($urandom % 4) != 0) begin
      int d;
      d = rr_slot[rr_list[$urandom % rr_list.size()]].r.ctx.die;
      if (rr_open[d] || ($urandom % 8) == 0) begin
        foreach (rr_list[i]) begin
          if (rr_offer_slot < 0 && int'(rr_slot[rr_list[i]].r.ctx.die) == d) rr_offer_slot = rr_list[i];
        end
        rr_valid = 1;
        rr_offer = rr_slot[rr_offer_slot].r;
      end
    end
    rr_drop_ready = ($urandom % 3) != 0;
  endfunction

  function automatic void rr_end(int s, bit dropped);
    int d;
    d = rr_slot[s].r.ctx.die;
    rr_slot[s].taken = 0;
    rr_open_count--;
    if (rr_die[d] == s) rr_die[d] = -1;
    if (rr_trouble[d] && !d_slow[d]) rr_trouble[d] = 0;
    if (dropped) rr_drop_count++;
    else rr_done_count++;
    if (!dropped && rr_slot[s].job_read_seen) fail($sformatf("die %0d: a job array read ran inside a re-read", d));
    rr_release(s);
  endfunction

  function automatic void rr_sample();
    if (rr_open !== open_before) fail("re-read open bits changed with the offer");
    if (rr_take) begin
      int s;
      int d;
      int id;
      int keep [$];
      s = rr_offer_slot;
      if (!rr_valid || s < 0) begin
        fail("re-read taken without an offer");
        return;
      end
      d = rr_offer.ctx.die;
      if (!open_before[d]) fail($sformatf("die %0d: re-read taken while not open", d));
      if (rr_die[d] >= 0) fail($sformatf("die %0d: second re-read taken before the first ended", d));
      foreach (rr_list[i]) if (rr_list[i] != s) keep.push_back(rr_list[i]);
      rr_list = keep;
      rr_since[d] = -1;
      rr_refresh_since();
      rr_slot[s].queued = 0;
      rr_slot[s].taken = 1;
      rr_die[d] = s;
      rr_open_count++;
      rr_taken_count++;
      id = die_job(d);
      if (id >= 0) jobs[id].preempts++;
      if (int'($urandom % 100) < rr_slow && !d_slow[d] && !d_dead[d]) begin
        d_slow[d] = 1;
        rr_trouble[d] = 1;
      end
    end
    if (rr_drop_valid && rr_drop_ready) begin
      int s;
      s = rr_drop_slot;
      if (!rr_slot[s].taken) begin
        fail($sformatf("drop of slot %0d, which has no open re-read", s));
      end else begin
        case (rr_drop_status)
          ST_CHANNEL_RESET: if (!rr_slot[s].chan_seen) fail($sformatf("slot %0d: unexpected CHANNEL_RESET drop", s));
          ST_ABORTED: if (!rr_slot[s].abort_seen) fail($sformatf("slot %0d: unexpected ABORTED drop", s));
          ST_NAND_TIMEOUT: if (!rr_slot[s].trouble_seen) fail($sformatf("slot %0d: unexpected NAND_TIMEOUT drop", s));
          default: fail($sformatf("slot %0d: drop status %0d", s, rr_drop_status));
        endcase
        rr_drop_by[rr_drop_status]++;
        rr_end(s, 1);
      end
    end
  endfunction

  function automatic void rr_mark_events();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!rr_slot[s].taken) continue;
      if (chan_rst) rr_slot[s].chan_seen = 1;
      if (q_aborting[rr_slot[s].r.ctx.queue]) rr_slot[s].abort_seen = 1;
      if (die_trouble[rr_slot[s].r.ctx.die] || rr_trouble[rr_slot[s].r.ctx.die]) rr_slot[s].trouble_seen = 1;
    end
  endfunction

  // Read i of a re-read streams its one sector into the re-read's slot with
  // the read kind and soft tag of i.
  function automatic void rr_sof(int s);
    reread_t r;
    sect_ctx_t want;
    int i;
    int n;
    if (strm_slot_cur >= 0) fail("sof inside a sector");
    if (!rr_slot[s].taken || slot_state[s] != SL_RR) begin
      fail($sformatf("re-read sof into slot %0d, which has no open re-read", s));
      return;
    end
    r = rr_slot[s].r;
    i = rr_slot[s].reads;
    n = rr_n(r);
    if (i >= n) fail($sformatf("slot %0d: read %0d of a re-read of %0d reads", s, i, n));
    want = r.ctx;
    want.rkind = !r.soft_read ? RK_RETRY : (i == n - 1) ? RK_CENTRE : RK_SOFT;
    if (strm_ctx !== want) fail($sformatf("slot %0d: re-read %0d context wrong, read kind %0d expected %0d", s, i,
                                          strm_ctx.rkind, want.rkind));
    strm_soft_exp = '0;
    if (r.soft_read) begin
      strm_soft_exp.valid = 1;
      strm_soft_exp.soft_slot = r.soft_slot;
      strm_soft_exp.idx = 3'(i);
      strm_soft_exp.centre = i == n - 1;
    end
    strm_rr_ofs = retry[r.ctx.ptype][rr_row(r, i)];
    rr_kind_count[want.rkind]++;
    strm_is_rr = 1;
    strm_slot_cur = s;
    strm_off = 0;
    rr_beat();
  endfunction

  function automatic void rr_beat();
    sect_ctx_t c;
    int s;
    int len;
    int s_bytes;
    int p_bytes;
    s = strm_slot_cur;
    if (strm.slot != SLOT_W'(s)) begin
      fail("re-read beat with another slot");
      return;
    end
    c = rr_slot[s].r.ctx;
    if (strm_soft.valid !== strm_soft_exp.valid || (strm_soft_exp.valid && strm_soft !== strm_soft_exp)) fail($sformatf("slot %0d: soft tag %p, expected %p", s, strm_soft, strm_soft_exp));
    len = flash_len(c.mode);
    s_bytes = int'(data_bytes(c.mode.sect_1k));
    p_bytes = int'(parity_bytes(c.mode.tsel));
    if (int'(strm.offset) != strm_off) fail($sformatf("re-read beat offset %0d, expected %0d", strm.offset, strm_off));
    for (int k = 0; k < int'(strm.nbytes); k++) begin
      int o;
      logic [7:0] b;
      o = strm_off + k;
      b = page_byte(int'(c.die), int'(c.row), strm_rr_ofs, int'(c.sector) * len + o);
      if ((o >= s_bytes && o < s_bytes + p_bytes) || o == s_bytes + p_bytes + 8 || o == s_bytes + p_bytes + 17)
        b = ~b;
      if (strm.data[8*k+:8] !== b)
        fail($sformatf("slot %0d re-read %0d byte %0d: %02h, expected %02h", s, rr_slot[s].reads, o,
                       strm.data[8*k+:8], b));
    end
    strm_off += int'(strm.nbytes);
    if (strm.eof != (strm_off == len)) fail($sformatf("re-read eof %0b at offset %0d of %0d", strm.eof, strm_off, len));
    if (strm.eof) begin
      strm_slot_cur = -1;
      strm_is_rr = 0;
      rr_slot[s].reads++;
      if (rr_slot[s].reads == rr_n(rr_slot[s].r)) rr_end(s, 0);
    end
  endfunction

  function automatic void rr_dout_check(int d, int nbytes);
    int s;
    int len;
    s = -2 - page_owner[d];
    if (!rr_slot[s].taken) begin
      fail($sformatf("die %0d: re-read data-out for slot %0d, which has no open re-read", d, s));
      return;
    end
    len = flash_len(rr_slot[s].r.ctx.mode);
    if (nbytes != len) fail($sformatf("slot %0d: re-read data-out of %0d bytes, expected %0d", s, nbytes, len));
    if (d_col[d] != int'(rr_slot[s].r.ctx.sector) * len)
      fail($sformatf("slot %0d: re-read data-out at column %0d, expected %0d", s, d_col[d],
                     int'(rr_slot[s].r.ctx.sector) * len));
  endfunction

  function automatic void soft_idle_check();
    if (!chan_rst && !chan_rst_prev && strm_slot_cur < 0 && !strm.valid && strm_soft.valid)
      fail("soft tag valid outside a read");
  endfunction

  // Array read confirm: the page is the re-read's when the row and column
  // match its sector, else the job's next sector. The die must hold the
  // offsets of the read's row by then.
  function automatic void read_confirm(int d, int id);
    int s;
    int row;
    int col;
    int sel;
    logic [31:0] want;
    s = rr_die[d];
    row = int'(d_addr[d][39:16]);
    col = int'(d_addr[d][15:0]);
    if (s >= 0 && row == int'(rr_slot[s].r.ctx.row)
        && col == int'(rr_slot[s].r.ctx.sector) * flash_len(rr_slot[s].r.ctx.mode)
        && rr_slot[s].confirms < rr_n(rr_slot[s].r)) begin
      reread_t r;
      int i;
      r = rr_slot[s].r;
      i = rr_slot[s].confirms;
      want = retry[r.ctx.ptype][rr_row(r, i)];
      sel = int'(r.ctx.ptype) * RETRY_ROWS + rr_row(r, i);
      rr_rows_seen[r.ctx.ptype][rr_row(r, i)] = 1;
      rr_slot[s].confirms++;
      page_owner[d] = -2 - s;
    end else begin
      int want_col;
      if (id < 0) begin
        fail($sformatf("die %0d: array read for neither a job nor a re-read", d));
        page_owner[d] = -1;
        return;
      end
      if (s >= 0) rr_slot[s].job_read_seen = 1;
      if (rr_since[d] >= 0 && cycle > rr_since[d] + 1000)
        fail($sformatf("job %0d: array read while a re-read waits on die %0d", id, d));
      if (jobs[id].array_reads > 0 && jobs[id].preempts > 0) job_resumes++;
      jobs[id].array_reads++;
      want = jobs[id].ofs;
      sel = int'(jobs[id].d.ptype) * RETRY_ROWS;
      page_owner[d] = id;
      want_col = (int'(jobs[id].d.first) + jobs[id].douts) * flash_len(jobs[id].d.mode);
      if (jobs[id].d.mode.kind == KIND_META) want_col += int'(code_bytes(jobs[id].d.mode));
      if (row != int'(jobs[id].d.row) || col != want_col)
        fail($sformatf("job %0d: array read of row %0h column %0d, expected row %0h column %0d", id, row, col,
                       jobs[id].d.row, want_col));
    end
    if (d_ofs[d] !== want) fail($sformatf("die %0d: array read with offsets %08h, expected %08h", d, d_ofs[d], want));
    if (last_sel[d] >= 0 && last_sel[d] != sel && last_ofs[d] == want && ofs_sets_at_read[d] == d_ofs_sets[d]) ofs_skips++;
    last_sel[d] = sel;
    last_ofs[d] = want;
    ofs_sets_at_read[d] = d_ofs_sets[d];
  endfunction

  function automatic void mr_confirm(int d);
    int row;
    int col;
    row = int'(d_addr[d][39:16]);
    col = int'(d_addr[d][15:0]);
    if (row != int'(mr_rec[d].row) || col != int'(mr_rec[d].sector) * flash_len(mr_rec[d].mode))
      fail($sformatf("die %0d: member array read of row %0h column %0d", d, row, col));
    if (d_ofs[d] !== retry[mr_rec[d].ptype][0]) fail($sformatf("die %0d: member array read with offsets %08h", d, d_ofs[d]));
    page_owner[d] = PG_MEMBER;
    last_sel[d] = -1;
  endfunction

  // A job streaming on a die parks at its next sector boundary once a
  // re-read waits there.
  function automatic void check_prio_sof(int d);
    if (rr_since[d] >= 0 && cycle > rr_since[d] + 2000)
      fail($sformatf("die %0d: job sectors keep streaming while a re-read waits", d));
  endfunction

  // MEMBER READS
  // ilc_xor stand-in: member reads of one rebuild at a time into an
  // accumulator slot that the allocator never hands out. Asks are answered
  // after a few cycles, a share of them refused, and a drain cancels the
  // members not yet asked.

  function automatic int mr_open();
    int n;
    n = 0;
    for (int d = 0; d < NDIE; d++) if (mr_state[d] != MR_NONE) n++;
    return n + mr_send_list.size();
  endfunction

  function automatic void xor_drive();
    mr_valid = 0;
    begin
      logic [127:0] junk;
      junk = {$urandom, $urandom, $urandom, $urandom};
      mr = xor_read_t'(junk[$bits(xor_read_t)-1:0]);
    end
    // ilc_xor sends a die its next member read only after the last one has
    // ended there, which takes the syndrome result after eof; here the die's
    // own member state stands in for that.
    if (mr_send_list.size() > 0 && !chan_rst && !u_dut.mr_act[mr_send_list[0]]
        && !u_dut.u_xor.mend_pend_r[mr_send_list[0]]) begin
      int d;
      d = mr_send_list.pop_front();
      mr_valid = 1;
      mr = mr_rec[d];
      mr_state[d] = MR_SENT;
      mr_sent[d] = cycle;
      mr_enter[d] = -1;
    end
    ask_ready = ($urandom % 2) == 0;
    grant_valid = 0;
    grant = '0;
    for (int d = 0; d < NDIE; d++) begin
      if (!grant_valid && mr_state[d] == MR_ASKED && cycle >= mr_answer_at[d] && lease_wait > 0 &&
          lease_out()) begin
        mr_answer_at[d] = cycle + 1;
        member_waits++;
      end
      if (!grant_valid && mr_state[d] == MR_ASKED && cycle >= mr_answer_at[d]) begin
        grant_valid = 1;
        grant.num = mr_rec[d].num;
        grant.die = DIE_W'(d);
        grant.ok = int'($urandom % 100) >= xor_refuse_pct;
        grant.first = grant.ok && !xfirst_given;
        if (grant.ok) begin
          xfirst_given = 1;
          mr_first[d] = grant.first;
          mr_state[d] = MR_GRANTED;
        end else begin
          mr_state[d] = MR_NONE;
          mr_refusals++;
          mr_free_die = d;
          mr_free_at = cycle + 40;
        end
      end
    end
  endfunction

  function automatic void xor_sample();
    for (int d = 0; d < NDIE; d++) begin
      if (u_dut.mr_hot[d]) begin
        mr_entries++;
        mr_enter[d] = cycle;
        if (mr_state[d] != MR_SENT) fail($sformatf("die %0d: member read entered without one sent", d));
        if (rr_since[d] >= 0 && cycle > rr_since[d] + 2)
          fail($sformatf("die %0d: member read entered while a re-read waits", d));
        for (int j = 0; j < NUM_JOBS; j++) begin
          if (jobs[j].open && !jobs[j].parked && int'(jobs[j].d.die) == d
              && jobs[j].next_rel < int'(jobs[j].d.count))
            fail($sformatf("die %0d: member read entered while job %0d runs", d, j));
        end
      end
    end
    if (ask_valid && !ask_prev) ask_up = cycle;
    ask_prev = ask_valid && !ask_ready;
    if (ask_valid && ask_ready) begin
      int d;
      d = int'(ask.die);
      if (mr_state[d] != MR_SENT || ask.num != mr_rec[d].num)
        fail($sformatf("die %0d: ask of number %0d in state %0d", d, ask.num, mr_state[d]));
      if (xcancel && xcancel_num == ask.num && ask_up > xcancel_rise + 3)
        fail($sformatf("die %0d: ask raised during the drain", d));
      mr_state[d] = MR_ASKED;
      mr_answer_at[d] = cycle + 2 + $urandom % 20;
    end
    if (mend_valid) begin
      int d;
      d = int'(mend.die);
      if (mr_state[d] != MR_SENT || mend.num != mr_rec[d].num)
        fail($sformatf("die %0d: member end of number %0d in state %0d", d, mend.num, mr_state[d]));
      if (mend.kind != MEND_CANCELLED || !(xcancel && xcancel_num == mend.num))
        fail($sformatf("die %0d: member end of kind %0d without a cancel", d, mend.kind));
      mr_state[d] = MR_NONE;
      mr_cancels++;
      mr_free_die = d;
      mr_free_at = cycle + 40;
    end
    // a die whose member read ended is free again unless other work took it
    if (mr_free_die >= 0 && cycle == mr_free_at) begin
      if (!die_idle[mr_free_die] && u_dut.mr_act[mr_free_die] && mr_state[mr_free_die] == MR_NONE)
        fail($sformatf("die %0d: still held by an ended member read", mr_free_die));
      mr_freed_checks++;
      mr_free_die = -1;
    end
    // a member read in its array read runs that read to its end first
    if (xcancel && !chan_rst && cycle > xcancel_rise + 2 * t_read + 500) begin
      for (int d = 0; d < NDIE; d++) begin
        if (mr_state[d] == MR_SENT && mr_rec[d].num == xcancel_num && !(ask_valid && int'(ask.die) == d))
          fail($sformatf("die %0d: member read not dropped in the drain", d));
      end
    end
    // sharing debts seen from the die and program state
    if (debt_measure) begin
      bit other;
      other = |(u_dut.cand_any & ~u_dut.mr_act);
      busy_cycles++;
      if (u_dut.mr_act[0]) begin
        hold_cycles++;
        hold_cur++;
        if (hold_cur > hold_max) hold_max = hold_cur;
      end else begin
        hold_cur = 0;
      end
      if (other) bus_wait_cycles++;
      if (other && u_dut.mdout) bus_up++;
    end
  endfunction


  function automatic void mr_dout_check(int d, int nbytes);
    int len;
    len = flash_len(mr_rec[d].mode);
    if (mr_state[d] != MR_GRANTED) fail($sformatf("die %0d: member data-out before its grant", d));
    if (nbytes != len) fail($sformatf("die %0d: member data-out of %0d bytes, expected %0d", d, nbytes, len));
    if (d_col[d] != int'(mr_rec[d].sector) * len)
      fail($sformatf("die %0d: member data-out at column %0d", d, d_col[d]));
  endfunction

  function automatic void mr_sof();
    int d;
    d = int'(strm_ctx.die);
    if (strm_slot_cur >= 0) fail("sof inside a sector");
    if (mr_state[d] != MR_GRANTED) fail($sformatf("die %0d: member stream without a grant", d));
    if (strm_xor.slot != mr_rec[d].slot || strm.slot != mr_rec[d].slot || strm_xor.num != mr_rec[d].num
        || strm_xor.first != mr_first[d] || strm_ctx.rkind != RK_RETRY || strm_ctx.row != mr_rec[d].row
        || strm_ctx.sector != mr_rec[d].sector || strm_ctx.mode != mr_rec[d].mode)
      fail($sformatf("die %0d: member stream tag or context wrong", d));
    strm_is_mr = 1;
    strm_mr_die = d;
    strm_off = 0;
    mr_beat();
  endfunction

  function automatic void mr_beat();
    int d;
    int len;
    int s_bytes;
    int p_bytes;
    d = strm_mr_die;
    if (!strm_xor.valid) fail("member stream lost its tag");
    len = flash_len(mr_rec[d].mode);
    s_bytes = int'(data_bytes(mr_rec[d].mode.sect_1k));
    p_bytes = int'(parity_bytes(mr_rec[d].mode.tsel));
    for (int k = 0; k < int'(strm.nbytes); k++) begin
      int o;
      logic [7:0] b;
      o = strm_off + k;
      b = page_byte(d, int'(mr_rec[d].row), retry[mr_rec[d].ptype][0], int'(mr_rec[d].sector) * len + o);
      if ((o >= s_bytes && o < s_bytes + p_bytes) || o == s_bytes + p_bytes + 8 || o == s_bytes + p_bytes + 17)
        b = ~b;
      if (strm.data[8*k+:8] !== b) fail($sformatf("die %0d member byte %0d: %02h, expected %02h", d, o,
                                                   strm.data[8*k+:8], b));
    end
    strm_off += int'(strm.nbytes);
    if (strm.eof != (strm_off == len)) fail($sformatf("member eof %0b at offset %0d of %0d", strm.eof, strm_off, len));
    if (strm.eof) begin
      strm_is_mr = 0;
      mr_state[d] = MR_NONE;
      mr_streamed++;
    end
  endfunction

  // One rebuild: member reads to G - 1 distinct dies of the channel.
  task automatic rebuild(input int members, input bit drain);
    int dies [$];
    xnum++;
    xfirst_given = 0;
    for (int d = 0; d < NDIE; d++) dies.push_back(d);
    dies.shuffle();
    for (int k = 0; k < members; k++) begin
      int d;
      d = dies[k];
      mr_rec[d] = '0;
      mr_rec[d].num = xnum;
      mr_rec[d].gdie = GDIE_W'(CHAN * DIES_PER_CHAN + d);
      mr_rec[d].queue = QUEUE_W'($urandom);
      mr_rec[d].ptype = PTYPE_W'($urandom);
      mr_rec[d].row = ROW_W'($urandom);
      mr_rec[d].mode = make_job(0, d).mode;
      mr_rec[d].mode.kind = KIND_NORMAL;
      mr_rec[d].sector = SECT_W'($urandom % (int'(sectors_per_page(mr_rec[d].mode.sect_1k))));
      mr_rec[d].slot = SLOT_W'(ACC_SLOT);
      mr_send_list.push_back(d);
    end
    if (drain) begin
      wait_cycles($urandom % 6000);
      xcancel_num = xnum;
      xcancel_rise = cycle;
      xcancel = 1;
    end
    for (int n = 0; n < 400000 && mr_open() > 0; n++) @(negedge clk);
    if (mr_open() > 0) begin
      fail($sformatf("rebuild %0d: %0d member reads never ended", xnum, mr_open()));
      $display("member states %p, lease ask %b, grant at %0d, granted %b, bank use %b, last beat %0d, last grant %0d",
               mr_state, lease_ask, lease_grant_at, lease_granted, bank_use, mlast_at, lease_last_grant);
      $display("phases %p, engine %b, program %0d, die %0d, want %b, lease ok %b, member hold %b, go %b, ask %b",
               u_dut.phase, u_dut.eng_run, u_dut.run_prog, u_dut.run_die, u_dut.dout_want, u_dut.lease_ok,
               u_dut.mhold, u_dut.mgo, ask_valid);
      $display("lease held %b, asked %b, in bank %b, needed %b, on %b, bank %0d", u_dut.u_lease.have_r,
               u_dut.u_lease.ask_r, u_dut.u_lease.in_bank, u_dut.u_lease.need, lease_on, lease_bank);
      $finish;
    end
    xcancel = 0;
  endtask

  task automatic scenario_xor();
    slot_state[ACC_SLOT] = SL_RR;
    fork
      run_jobs(num_jobs_main());
      for (int k = 0; k < 24; k++) begin
        rebuild(1 + $urandom % (NDIE - 1), int'($urandom % 100) < xor_cancel_pct);
        wait_cycles($urandom % 3000);
      end
    join
    wait_drain(400000);
    slot_state[ACC_SLOT] = SL_FREE;
    $display("member reads: %0d entered, %0d streamed, %0d cancelled, %0d refused, %0d free checks",
             mr_entries, mr_streamed, mr_cancels, mr_refusals, mr_freed_checks);
    if (mr_streamed == 0) fail("no member read streamed");
    if (xor_cancel_pct > 0 && mr_cancels == 0) fail("no member read was cancelled");
    if (xor_refuse_pct > 0 && mr_refusals == 0) fail("no ask was refused");
  endtask

  // Sharing: other work always waits on every die (the job lists are
  // forced non-empty) while member reads follow each other on die 0. The
  // member holds die 0 for at most XOR_SHARE/16 of the time plus one member
  // read, and member data-out takes at most that share of the cycles in
  // which another die waits for a program.
  task automatic scenario_xor_share();
    longint win;
    slot_state[ACC_SLOT] = SL_RR;
    xor_share = XSHARE_W'(share);
    die_wait = '1;
    num_jobs = 1 << 30;
    wait_cycles(2000);
    debt_measure = 1;
    for (int k = 0; k < 400 && busy_cycles < 300000; k++) begin
      xnum++;
      xfirst_given = 0;
      mr_rec[0] = '0;
      mr_rec[0].num = xnum;
      mr_rec[0].gdie = GDIE_W'(CHAN * DIES_PER_CHAN);
      mr_rec[0].ptype = PTYPE_W'($urandom);
      mr_rec[0].row = ROW_W'($urandom);
      mr_rec[0].mode = make_job(0, 0).mode;
      mr_rec[0].mode.kind = KIND_NORMAL;
      mr_rec[0].slot = SLOT_W'(ACC_SLOT);
      mr_send_list.push_back(0);
      for (int n = 0; n < 1500000 && mr_open() > 0; n++) @(negedge clk);
      if (mr_open() > 0) fail("member read never ended");
    end
    debt_measure = 0;
    num_jobs = jobs_made;
    die_wait = '0;
    wait_drain(400000);
    slot_state[ACC_SLOT] = SL_FREE;
    win = busy_cycles;
    $display("XOR_SHARE %0d: die 0 held by member reads %0d of %0d cycles (%0.2f%%, limit %0.2f%%), longest %0d",
             share, hold_cycles, win, 100.0 * real'(hold_cycles) / real'(win), 100.0 * real'(share) / 16.0,
             hold_max);
    $display("member data-out %0d of %0d cycles with another die waiting (%0.2f%%)", bus_up, bus_wait_cycles,
             100.0 * real'(bus_up) / real'(bus_wait_cycles));
    if (mr_streamed < 3) fail($sformatf("only %0d member reads streamed", mr_streamed));
    if (16 * hold_cycles > longint'(share) * win + 16 * hold_max)
      fail("member reads held die 0 past the share");
    if (16 * bus_up > longint'(share) * bus_wait_cycles + 16 * 1200)
      fail("member data-out took the bus past the share");
  endtask

  // STEP LOG
  // Set-offset runs only when the job's row-0 offsets differ from what the
  // die last received.
  function automatic int die_job(int d);
    int id;
    id = -1;
    for (int j = 0; j < NUM_JOBS; j++) if (jobs[j].open && !jobs[j].parked && int'(jobs[j].d.die) == d) id = j;
    return id;
  endfunction

  function automatic void step_log_cmd(int d, logic [7:0] cmd);
    int id;
    id = die_job(d);
    if (cmd == 8'h00 && id < 0 && rr_die[d] < 0 && mr_state[d] == MR_NONE)
      fail($sformatf("die %0d: array read without a job", d));
    if (cmd == 8'h30 && mr_enter[d] >= 0 && u_dut.mr_act[d]) mr_confirm(d);
    else if (cmd == 8'h30) read_confirm(d, id);
    if (id >= 0 && cmd == 8'h05 && page_owner[d] == id) jobs[id].col_sets++;
  endfunction

  // Data-out step k of a job reads sector FIRST + k: L bytes from k L, or for
  // a metadata-only job its 18 metadata bytes from k L + S + P.
  function automatic void dout_check(int d, int nbytes);
    int id;
    int len;
    int col;
    int want;
    if (page_owner[d] == PG_MEMBER) begin
      mr_dout_check(d, nbytes);
      return;
    end
    if (page_owner[d] <= -2) begin
      rr_dout_check(d, nbytes);
      return;
    end
    id = die_job(d);
    if (id >= 0 && page_owner[d] != id) fail($sformatf("job %0d: data-out from a page it did not read", id));
    if (id < 0) begin
      fail($sformatf("die %0d: data-out without a job", d));
      return;
    end
    len = flash_len(jobs[id].d.mode);
    col = (int'(jobs[id].d.first) + jobs[id].douts) * len;
    want = len;
    if (jobs[id].d.mode.kind == KIND_META) begin
      col += int'(code_bytes(jobs[id].d.mode));
      want = META_BYTES;
    end
    if (nbytes != want) fail($sformatf("job %0d: data-out of %0d bytes, expected %0d", id, nbytes, want));
    if (d_col[d] != col) fail($sformatf("job %0d: data-out %0d at column %0d, expected %0d", id, jobs[id].douts,
                                        d_col[d], col));
    jobs[id].douts++;
  endfunction

  // ABORT AND RESET EVENTS
  // White-box look at program starts: no array read or set-offset may start
  // for a job whose queue has been aborting for a few cycles. The start
  // belongs to the job dispatched last to the die. An earlier job of the die
  // can still be open here while its job end waits for jobend_ready, because
  // the die is idle again once the end leaves it.
  function automatic void check_abort_start();
    int j;
    if (u_dut.start && !(|u_dut.cand_resume) && (int'(u_dut.start_prog) == 0 || int'(u_dut.start_prog) == 2)) begin
      j = die_last[u_dut.start_die];
      if (j >= 0 && jobs[j].open && jobs[j].d.die == u_dut.start_die && !u_dut.rr_act[u_dut.start_die]
          && q_aborting[jobs[j].d.queue]
          && cycle > abort_rise[jobs[j].d.queue] + 2)
        fail($sformatf("job %0d: array read started after its queue aborted", j));
    end
  endfunction

  function automatic void mark_events();
    if (chan_rst && jobend_valid && jobend.park) jobs[jobend.job].park_at_reset = 1;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (!jobs[j].open) continue;
      if (chan_rst) jobs[j].chan_reset_seen = 1;
      if (chan_rst && !jobs[j].parked) jobs[j].reset_on_die = 1;
      if (q_aborting[jobs[j].d.queue]) jobs[j].abort_seen = 1;
      if (die_trouble[jobs[j].d.die] || rr_trouble[jobs[j].d.die]) jobs[j].trouble_seen = 1;
    end
  endfunction

  // BANK LEASE
  // ilc_xor stand-in for the lease: the leased bank changes between windows,
  // asks are granted after a random wait, and as in ilc_xor no lease is
  // granted from a member's grant to its last beat, and a member waits for
  // the leases out.
  longint      lease_window_end;
  longint      lease_on_at;
  longint      lease_grant_at;      // cycle the pending ask is granted
  longint      lease_last_grant;
  longint      mlast_at;
  bit          lease_granted;       // granted, not yet used by an issue
  bit          ask_prev_lease;
  int          lease_sector_slot;   // leased sector in flight, or -1
  longint      lease_sector_issue;
  int          unleased_slot;       // sector in flight when the window opened, or -1
  int          lease_asks_first;
  int          lease_asks_between;
  int          lease_issues;
  int          unleased_seen;
  int          own_bank_windows;
  bit          member_hold;         // from a member's ask to its last beat
  int          member_hold_die;
  bit          member_go;           // granted, data-out program not yet started
  int          member_go_die;
  bit          dout_prog_prev;
  int          member_waits;        // member answers held back by a lease
  int          job_blocked;         // cycles a job data-out waited behind a member

  function automatic bit lease_need_slot(int slot);
    return lease_on && int'(lease_bank) / 2 != CHAN && slot / SLOTS_PER_BANK == int'(lease_bank);
  endfunction

  function automatic void lease_drive();
    lease_grant = 0;
    if (lease_wait == 0) begin
      lease_on = 0;
      return;
    end
    if (cycle >= lease_window_end) begin
      lease_on = !lease_on;
      lease_sector_slot = -1;
      if (lease_on) begin
        lease_on_at = cycle;
        lease_window_end = cycle + 2000 + $urandom % 20000;
        lease_bank = BANK_W'($urandom % NUM_BANKS);
        if (int'(lease_bank) / 2 == CHAN) own_bank_windows++;
        // a sector already in flight into the bank counts as leased
        unleased_slot = -1;
        if (u_dut.act && !(u_dut.act_reread && u_dut.mr_act[u_dut.act_die]) &&
            int'(u_dut.act_slot) / SLOTS_PER_BANK == int'(lease_bank))
          unleased_slot = int'(u_dut.act_slot);
      end else begin
        lease_window_end = cycle + 500 + $urandom % 5000;
      end
    end
    // no lease from a member's grant to its last beat, as ilc_xor
    if (lease_ask && !lease_granted && lease_grant_at < 0) lease_grant_at = cycle + $urandom % lease_wait;
    if (lease_ask && lease_grant_at >= 0 && cycle >= lease_grant_at && !member_out()) begin
      lease_grant = 1;
      lease_grant_at = -1;
      lease_last_grant = cycle;
    end
  endfunction

  function automatic bit member_out();
    for (int d = 0; d < NDIE; d++) if (mr_state[d] == MR_GRANTED) return 1;
    return mlast_at >= 0 && cycle <= mlast_at + 3;
  endfunction

  // A member answered now waits while a lease is out
  function automatic bit lease_out();
    return bank_use || (lease_last_grant >= 0 && cycle <= lease_last_grant + 4);
  endfunction

  function automatic void lease_sample();
    bit dout_prog;
    bit need;
    int slot;
    // A new ask gives back a lease that its sector did not use
    if (lease_ask && !ask_prev_lease) begin
      lease_granted = 0;
      if (u_dut.run_issued) lease_asks_between++;
      else lease_asks_first++;
    end
    ask_prev_lease = lease_ask && !lease_grant;
    if (lease_grant) begin
      if (!lease_ask) fail("lease granted without an ask");
      lease_granted = 1;
    end
    if (mlast) mlast_at = cycle;

    // Data-out issues into the leased bank
    if (u_dut.dout_issue) begin
      slot = u_dut.run_reread ? int'(u_dut.rr[u_dut.run_die].slot) : int'(u_dut.hold_slot[u_dut.run_die]);
      need = lease_need_slot(slot) && !(u_dut.run_reread && u_dut.mr_act[u_dut.run_die]);
      if (need) begin
        if (!lease_granted && !lease_grant) fail($sformatf("data-out into slot %0d of the leased bank without a lease", slot));
        if (lease_sector_slot >= 0) fail("second leased sector in flight");
        lease_granted = 0;
        lease_sector_slot = slot;
        lease_sector_issue = cycle;
        lease_issues++;
      end
    end
    // A lease and an unleased sector in flight hold the bank's use to their last beat
    if (lease_sector_slot >= 0 && cycle > lease_sector_issue + 1 && !bank_use && !chan_rst)
      fail($sformatf("bank use dropped before the last beat of slot %0d", lease_sector_slot));
    if (unleased_slot >= 0 && lease_on && cycle > lease_on_at + 2 && !bank_use && !chan_rst &&
        int'(lease_bank) / 2 != CHAN && u_dut.act && int'(u_dut.act_slot) == unleased_slot)
      fail($sformatf("unleased sector into slot %0d not shown as bank use", unleased_slot));
    if (strm.valid && strm.eof && !strm_xor.valid) begin
      if (int'(strm.slot) == lease_sector_slot) lease_sector_slot = -1;
      if (int'(strm.slot) == unleased_slot) begin
        unleased_seen++;
        unleased_slot = -1;
      end
    end
    if (chan_rst) begin
      lease_sector_slot = -1;
      unleased_slot = -1;
      lease_granted = 0;
      lease_grant_at = -1;
    end

    // Member order on the channel
    dout_prog = (u_dut.eng_run && u_dut.run_prog == ilc_seq_pkg::PG_DOUT) || (u_dut.start && u_dut.start_prog == ilc_seq_pkg::PG_DOUT);
    if (ask_valid && !member_hold) begin
      if (dout_prog_prev) fail("accumulator ask raised while a data-out program ran");
      member_hold = 1;
      member_hold_die = int'(ask.die);
    end
    if (member_hold && u_dut.start && u_dut.start_prog == ilc_seq_pkg::PG_DOUT && !u_dut.mr_act[u_dut.start_die])
      fail($sformatf("die %0d: data-out program started while die %0d's member read holds the channel",
                     u_dut.start_die, member_hold_die));
    if (member_hold && |(u_dut.cand_dout_raw & ~u_dut.mr_act)) job_blocked++;
    // The stand-in may grant several members of the channel at once, and
    // any of their data-outs may go first.
    if (member_go && u_dut.start) begin
      if (u_dut.start_prog != ilc_seq_pkg::PG_DOUT || !u_dut.mr_granted[u_dut.start_die])
        fail($sformatf("die %0d: program started before the granted member's data-out on die %0d",
                       u_dut.start_die, member_go_die));
      if (int'(u_dut.start_die) == member_go_die) member_go = 0;
    end
    if (grant_valid && grant.ok) begin
      member_go = 1;
      member_go_die = int'(grant.die);
    end
    if (member_hold && mr_state[member_hold_die] == MR_NONE && !ask_valid) member_hold = 0;
    if (chan_rst) begin
      member_hold = 0;
      member_go = 0;
    end
    dout_prog_prev = dout_prog;
  endfunction

  // MAIN LOOP
  // Every input is driven at the falling edge for the next rising edge, then
  // the handshakes of that cycle are evaluated.
  bit          chan_rst_nxt;
  logic [NUM_QUEUES-1:0] abort_nxt;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > watchdog) $fatal(1, "watchdog: no end after %0d cycles", watchdog);
      if (chan_rst && !chan_rst_nxt) begin
        for (int d = 0; d < NDIE; d++) d_need_ffh[d] = 1;
        rst_release = cycle;
      end
      chan_rst_prev = chan_rst;
      // a sector cut by the channel reset is never finished
      if (chan_rst) begin
        strm_slot_cur = -1;
        strm_is_rr = 0;
        strm_is_mr = 0;
      end
      chan_rst = chan_rst_nxt;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (abort_nxt[q] && !q_aborting[q]) abort_rise[q] = cycle;
      end
      q_aborting = abort_nxt;
      phy_drive();
      alloc_drive();
      rr_drive();
      disp_drive();
      xor_drive();
      lease_drive();
      jobend_ready = ($urandom % 3) != 0;
      #1;
      mark_events();
      rr_mark_events();
      phy_sample();
      strm_sample();
      alloc_sample();
      rr_sample();
      disp_sample();
      jobend_sample();
      xor_sample();
      lease_sample();
      check_die_idle();
      check_abort_start();
      check_park_abort();
    end
  end

  // A refused job of a queue that was already aborting ends in the die and
  // is not handed back.
  logic [NDIE-1:0] park_pend_prev;

  function automatic void check_park_abort();
    for (int d = 0; d < NDIE; d++) begin
      bit now;
      int q;
      now = u_dut.u_die.end_pend_r[d] && u_dut.u_die.end_park_r[d];
      q = int'(u_dut.job[d].queue);
      if (now && !park_pend_prev[d] && q_aborting[q] && cycle > abort_rise[q] + 4)
        fail($sformatf("die %0d: job %0d of aborting queue %0d handed back", d, u_dut.job[d].job, q));
      park_pend_prev[d] = now;
    end
  endfunction

  // A die in its reset pass is not idle. A die whose park event waits on
  // the port is not idle, and it is idle in the cycle after the event is
  // taken unless something else keeps it.
  function automatic void check_die_idle();
    for (int d = 0; d < NDIE; d++) begin
      if (die_idle[d] && d_need_ffh[d]) fail($sformatf("die %0d idle before its reset program", d));
    end
    if (park_idle_die >= 0) begin
      park_idle_checks++;
      // a member read that waits for the die goes ahead of the parked job
      if (!die_idle[park_idle_die] && !u_dut.mr_wait[park_idle_die] && !u_dut.mr_act[park_idle_die])
        fail($sformatf("die %0d not idle in the cycle after its park event was taken", park_idle_die));
    end
    park_idle_die = park_idle_next;
    park_idle_next = -1;
    if (jobend_valid && jobend.park && jobs[jobend.job].open && die_idle[jobs[jobend.job].d.die])
      fail($sformatf("die %0d idle while its park event waits", jobs[jobend.job].d.die));
    if (chan_rst && chan_rst_prev && !rst_busy) fail("reset pass not flagged during a channel reset");
  endfunction

  function automatic bit queue_open(int q);
    for (int j = 0; j < NUM_JOBS; j++) if (jobs[j].open && int'(jobs[j].d.queue) == q) return 1;
    return 0;
  endfunction

  // SCENARIO HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_drain(input int limit);
    int n;
    n = 0;
    while ((jobs_ended < jobs_made || pend_valid || busy || rst_busy || slots_held > 0 || rr_list.size() > 0
            || rr_later.size() > 0 || rr_open_count > 0 || mr_open() > 0) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) fail($sformatf("no drain: %0d of %0d jobs ended, %0d slots held, %0d re-reads queued, %0d open",
                                   jobs_ended, jobs_made, slots_held, rr_list.size(), rr_open_count));
  endtask

  task automatic run_jobs(input int n);
    num_jobs = jobs_made + n;
    while (jobs_made < num_jobs) @(negedge clk);
  endtask

  task automatic pulse_chan_rst(input int len);
    @(negedge clk);
    chan_rst_nxt = 1;
    repeat (len) @(negedge clk);
    chan_rst_nxt = 0;
  endtask

  function automatic void randomize_retry(int zero_pct);
    for (int p = 0; p < NUM_PTYPES; p++) begin
      for (int r = 0; r < RETRY_ROWS; r++) begin
        retry[p][r] = (int'($urandom % 100) < zero_pct) ? 32'd0 : $urandom;
      end
    end
  endfunction

  // SCENARIOS
  task automatic scenario_basic();
    // full pages keep the bus streaming; tR is hidden behind other dies
    int total;
    dispatch_stop = 64'h7FFF_FFFF;
    num_jobs = num_jobs_main() + 16;
    while (jobs_ended < 12) @(negedge clk);
    measuring = 1;
    while (jobs_made < num_jobs) @(negedge clk);
    measuring = 0;
    wait_drain(400000);
    total = 0;
    $display("bus data cycles %0d of %0d, step cycles %0d, idle cycles %0d", bus_data_cycles, bus_window,
             bus_cmd_cycles, bus_idle_cycles);
    if (bus_window > 0) begin
      real bus_use;
      bus_use = 100.0 * real'(bus_data_cycles) / real'(bus_window);
      // The command, address and wait steps the programs need bound the use
      // even with no idle cycle at all.
      $display("bus use with every idle cycle removed %0.1f%%",
               100.0 * real'(bus_data_cycles) / real'(bus_data_cycles + bus_cmd_cycles));
      if (check_target > 0) begin
        $display("TARGET seq_bus_use %0.1f%% %0d%% %s", bus_use, check_target,
                 bus_use >= real'(check_target) ? "MET" : "MISSED");
        if (bus_use < real'(check_target))
          fail($sformatf("bus use %0.1f%% below %0d%%", bus_use, check_target));
      end else begin
        $display("bus use %0.1f%%", bus_use);
      end
    end
  endtask

  function automatic int num_jobs_main();
    int n;
    if (!$value$plusargs("jobs=%d", n)) n = 60;
    return n;
  endfunction

  task automatic scenario_park();
    run_jobs(num_jobs_main());
    wait_drain(400000);
    if (refusals == 0) fail("no slot was refused, parking not exercised");
    if (resumes == 0 || park_passes == 0)
      fail($sformatf("%0d parked jobs resumed, %0d jobs passed a parked one", resumes, park_passes));
  endtask

  task automatic scenario_ofs();
    for (int k = 0; k < 6; k++) begin
      run_jobs(10);
      wait_drain(400000);
      randomize_retry(40);
    end
  endtask

  task automatic scenario_timeout();
    // a die whose read never finishes, then one that stays busy through reset
    run_jobs(10);
    wait_drain(400000);
    for (int k = 0; k < 3; k++) begin
      int d;
      d = $urandom % NDIE;
      die_trouble[d] = 1;
      d_slow[d] = 1;
      run_jobs(12);
      wait_drain(400000);
      die_trouble[d] = 0;
      if (d_slow[d]) d_slow[d] = 0;
    end
    begin
      int d;
      int ffh_before;
      d = $urandom % NDIE;
      die_trouble[d] = 1;
      d_slow[d] = 1;
      num_jobs = jobs_made + 200;
      for (int n = 0; n < 200000 && !d_pending_read[d]; n++) @(negedge clk);
      num_jobs = jobs_made;
      if (!d_pending_read[d]) fail("the slow die never started a read");
      d_dead[d] = 1;
      die_dead_seen[d] = 1;
      run_jobs(20);
      wait_drain(400000);
      d_dead[d] = 0;
      d_busy_until[d] = cycle;
      wait_cycles(10);
      die_trouble[d] = 0;
      run_jobs(16);
      wait_drain(400000);
    end
    if (status_count[ST_NAND_TIMEOUT] == 0) fail("no job timed out");
  endtask

  // Re-reads between jobs: retry and soft reads at random rows and page
  // types, preempting jobs that stream on their die.
  task automatic scenario_rr();
    for (int k = 0; k < 4; k++) begin
      run_jobs(num_jobs_main() / 4);
      wait_drain(400000);
      if (test_name == "rr_ptype") shared_retry();
      else randomize_retry(30);
    end
    if (rr_taken_count == 0) fail("no re-read was taken");
    if (soft_pct < 100 && rr_kind_count[RK_RETRY] == 0) fail("no retry read streamed");
    if (soft_pct > 0 && (rr_kind_count[RK_SOFT] == 0 || rr_kind_count[RK_CENTRE] == 0)) fail("no soft read streamed");
    if (test_name == "rr_ptype" && (ofs_skips == 0 || ofs_sets == 0))
      fail($sformatf("page types sharing offsets not exercised: %0d skips, %0d set-offsets", ofs_skips, ofs_sets));
    if (count_min >= 16 && job_resumes == 0) fail("no job resumed after a re-read took its die");
    begin
      int rows;
      int ptypes;
      rows = 0;
      ptypes = 0;
      for (int p = 0; p < NUM_PTYPES; p++) begin
        int n;
        n = 0;
        for (int r = 0; r < RETRY_ROWS; r++) n += int'(rr_rows_seen[p][r]);
        rows += n;
        if (n > 0) ptypes++;
      end
      if (rows < 8 || ptypes < 2) fail($sformatf("re-reads used only %0d rows of %0d page types", rows, ptypes));
    end
  endtask

  // Page types 0 and 2 share every row, 1 and 3 share the even rows with
  // them, and row 0 is common to all four.
  function automatic void shared_retry();
    for (int r = 0; r < RETRY_ROWS; r++) begin
      logic [31:0] base;
      base = $urandom;
      for (int p = 0; p < NUM_PTYPES; p++) retry[p][r] = (r % 2 == 0 || p % 2 == 0) ? base : $urandom;
    end
  endfunction

  task automatic scenario_meta();
    run_jobs(num_jobs_main());
    wait_drain(400000);
    if (meta_jobs_ended == 0 || meta_sectors == 0) fail("no metadata-only job ran");
  endtask

  // With hit_park the reset or abort comes soon after a refusal, while the
  // refused job's last sector streams or its park event waits.
  task automatic wait_refusal();
    int seen;
    seen = refusals;
    for (int n = 0; n < 100000 && refusals == seen; n++) @(negedge clk);
    wait_cycles($urandom % 500);
  endtask

  task automatic scenario_chanrst();
    for (int k = 0; k < 8; k++) begin
      fork
        run_jobs(8);
        begin
          wait_cycles(rst_gap + $urandom % 9000);
          if (hit_park) wait_refusal();
          pulse_chan_rst(1 + $urandom % 40);
        end
      join
    end
    wait_drain(400000);
    if (status_count[ST_CHANNEL_RESET] == 0) fail("no job ended by a channel reset");
  endtask

  task automatic scenario_abort();
    for (int k = 0; k < 8; k++) begin
      fork
        run_jobs(10);
        begin
          int q;
          q = $urandom % NUM_QUEUES;
          wait_cycles(300 + $urandom % 3000);
          if (hit_park) begin
            wait_refusal();
            q = refused_queue;
          end
          abort_nxt[q] = 1;
          wait_cycles(4);
          // the queue stays ABORTING until none of its jobs is open
          for (int n = 0; n < 200000 && queue_open(q); n++) @(negedge clk);
          abort_nxt[q] = 0;
        end
      join
    end
    wait_drain(400000);
    if (status_count[ST_ABORTED] == 0) fail("no job aborted");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("count_min=%d", count_min)) count_min = 8;
    if (!$value$plusargs("count_max=%d", count_max)) count_max = 32;
    if (!$value$plusargs("tr=%d", t_read)) t_read = 3000;
    if (!$value$plusargs("refuse=%d", refuse_pct)) refuse_pct = 0;
    if (!$value$plusargs("cap=%d", slot_cap)) slot_cap = 60;
    if (!$value$plusargs("release=%d", release_min)) release_min = 50;
    if (!$value$plusargs("early=%d", early_ready)) early_ready = $urandom % 2;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3_000_000;
    if (!$value$plusargs("target=%d", check_target)) check_target = (test_name == "basic") ? 95 : 0;
    if (!$value$plusargs("meta_pct=%d", meta_pct)) meta_pct = 0;
    if (!$value$plusargs("rr=%d", rr_pct)) rr_pct = 0;
    if (!$value$plusargs("soft_pct=%d", soft_pct)) soft_pct = 50;
    if (!$value$plusargs("spread=%d", spread)) spread = 0;
    if (!$value$plusargs("rr_slow=%d", rr_slow)) rr_slow = 0;
    if (!$value$plusargs("rst_gap=%d", rst_gap)) rst_gap = 1000;
    if (!$value$plusargs("inject=%d", inject)) inject = 0;
    if (!$value$plusargs("hit_park=%d", hit_park)) hit_park = 0;
    if (!$value$plusargs("xor_cancel=%d", xor_cancel_pct)) xor_cancel_pct = 0;
    if (!$value$plusargs("xor_refuse=%d", xor_refuse_pct)) xor_refuse_pct = 0;
    if (!$value$plusargs("share=%d", share)) share = 1;
    if (!$value$plusargs("lease=%d", lease_wait)) lease_wait = 0;

    chan_rst = 0;
    chan_rst_nxt = 0;
    ucode_we = 0;
    ucode_addr = 0;
    ucode_wdata = 0;
    uentry = '0;
    die_timeout = 20000;
    q_aborting = 0;
    abort_nxt = 0;
    disp_valid = 0;
    disp = '0;
    jobend_ready = 0;
    alloc_ack = 0;
    alloc_ok = 0;
    alloc_slot = 0;
    step_ready = 0;
    rb_n = '1;
    rd_valid = 0;
    rd_nbytes = 0;
    rd_data = 0;
    rr_pend = 0;
    rr_valid = 0;
    rr_offer = '0;
    rr_drop_ready = 0;
    xor_share = 5'd1;
    die_wait = '0;
    mr_valid = 0;
    mr = '0;
    xcancel = 0;
    xcancel_num = '0;
    ask_ready = 0;
    grant_valid = 0;
    grant = '0;
    lease_on = 0;
    lease_bank = '0;
    lease_grant = 0;
    lease_window_end = 0;
    lease_grant_at = -1;
    lease_last_grant = -1;
    mlast_at = -1;
    lease_granted = 0;
    ask_prev_lease = 0;
    lease_sector_slot = -1;
    unleased_slot = -1;
    member_hold = 0;
    member_go = 0;
    dout_prog_prev = 0;
    if (test_name == "rr_ptype") shared_retry();
    else randomize_retry(test_name == "ofs" ? 40 : 70);
    for (int d = 0; d < NDIE; d++) begin
      d_state[d] = DS_IDLE;
      d_busy_until[d] = 0;
      d_ofs[d] = 0;
      d_page_valid[d] = 0;
      rr_die[d] = -1;
      rr_since[d] = -1;
      page_owner[d] = -1;
      last_sel[d] = -1;
      mr_state[d] = MR_NONE;
      mr_enter[d] = -1;
    end
    mr_free_die = -1;
    xnum = '0;
    foreach (slot_state[s]) slot_state[s] = SL_FREE;
    ack_wait = -1;
    strm_slot_cur = -1;
    pend_resume = 0;
    park_pend_prev = '0;
    park_idle_die = -1;
    park_idle_next = -1;
    dispatch_stop = 64'h7FFF_FFFF;
    num_jobs = 0;
    $display("test %s seed %0d early ready %0d", test_name, seed, early_ready);

    repeat (5) @(negedge clk);
    rst_n = 1;

    // after reset the store reads as END, so the reset pass ends at once
    while (rst_busy) @(negedge clk);
    load_ucode(0, 16, 32, 48);

    // a channel reset runs the loaded die reset program on every die
    pulse_chan_rst(3);
    wait_cycles(2);
    if (!rst_busy) fail("no reset pass after the channel reset");
    while (rst_busy) @(negedge clk);
    for (int d = 0; d < NDIE; d++) if (d_need_ffh[d]) fail($sformatf("die %0d missed its reset", d));

    case (test_name)
      "basic":   scenario_basic();
      "park":    scenario_park();
      "ofs":     scenario_ofs();
      "timeout": scenario_timeout();
      "chanrst": scenario_chanrst();
      "abort":   scenario_abort();
      "meta":    scenario_meta();
      "rr", "rr_ptype": scenario_rr();
      "xor":     scenario_xor();
      "xor_share": scenario_xor_share();
      default:   fail($sformatf("unknown test %s", test_name));
    endcase

    wait_drain(400000);
    for (int j = 0; j < NUM_JOBS; j++) if (jobs[j].open) fail($sformatf("job %0d never ended", j));
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_state[s] != SL_FREE) fail($sformatf("slot %0d left in state %0d", s, slot_state[s]));
    end
    $display("jobs %0d, sectors %0d, slots %0d, refusals %0d, sequencer frees %0d", jobs_ended,
             sectors_streamed, allocs, refusals, seq_frees);
    $display("park events %0d, resumes %0d, jobs passing a parked one %0d, parked jobs ended by the job table %0d, idle checks %0d",
             parks_seen, resumes, park_passes, park_kills, park_idle_checks);
    // Without aborts and channel resets every refusal hands its job back.
    if (status_count[ST_ABORTED] == 0 && status_count[ST_CHANNEL_RESET] == 0 && refusals != parks_seen)
      fail($sformatf("%0d refusals but %0d park events", refusals, parks_seen));
    if (meta_pct > 0) $display("metadata-only jobs %0d, sectors %0d", meta_jobs_ended, meta_sectors);
    if (spread) begin
      for (int d = 0; d < NDIE; d++) if (jobs_on_die[d] == 0) fail($sformatf("no job ran on die %0d", d));
    end
    if (rr_pct > 0)
      $display("re-reads %0d: %0d complete, %0d dropped (reset %0d, aborted %0d, timeout %0d); reads retry %0d soft %0d centre %0d; job resumes %0d; set-offsets %0d, skips on equal offsets %0d",
               rr_taken_count, rr_done_count, rr_drop_count, rr_drop_by[ST_CHANNEL_RESET], rr_drop_by[ST_ABORTED],
               rr_drop_by[ST_NAND_TIMEOUT], rr_kind_count[RK_RETRY], rr_kind_count[RK_SOFT],
               rr_kind_count[RK_CENTRE], job_resumes, ofs_sets, ofs_skips);
    if (lease_wait > 0) begin
      $display("leases: %0d asks at a program's first sector, %0d between sectors, %0d leased issues, %0d unleased sectors seen, %0d windows on the own bank, %0d member answers held by a lease, %0d cycles a data-out waited behind a member",
               lease_asks_first, lease_asks_between, lease_issues, unleased_seen, own_bank_windows,
               member_waits, job_blocked);
      if (test_name != "chanrst" && (lease_asks_first == 0 || lease_asks_between == 0))
        fail("no lease wait at a first sector or between sectors");
      // With most rebuilds drained, a member may never meet a lease.
      if (test_name == "xor" && xor_cancel_pct == 0 && (member_waits == 0 || job_blocked == 0))
        fail("no member that waited for a lease, or no data-out that waited for a member");
    end
    $display("status counts: ok %0d timeout %0d reset %0d aborted %0d", status_count[ST_OK],
             status_count[ST_NAND_TIMEOUT], status_count[ST_CHANNEL_RESET], status_count[ST_ABORTED]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
