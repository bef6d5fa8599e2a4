// Channel sequencer: per-die job state, program scheduling, slot reservation and job ends.
module ilc_seq
  import ilc_pkg::*;
#(
  parameter int CHAN = 0
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_chan_rst,

  // CONFIGURATION
  input  logic                     i_ucode_we,
  input  logic [UADDR_W-1:0]       i_ucode_addr,
  input  logic [31:0]              i_ucode_wdata,
  input  ucode_entry_t             i_ucode_entry,
  input  retry_row_t               i_retry [NUM_PTYPES][RETRY_ROWS],
  input  logic [31:0]              i_die_timeout,
  input  logic [NUM_QUEUES-1:0]    i_q_aborting,

  // DISPATCH AND JOB END
  input  logic                     i_disp_valid,
  output logic                     o_disp_ready,
  input  disp_t                    i_disp,
  output logic [DIES_PER_CHAN-1:0] o_die_idle,
  output logic                     o_jobend_valid,
  input  logic                     i_jobend_ready,
  output jobend_t                  o_jobend,

  // SLOTS
  output logic                     o_alloc_req,
  output sect_ctx_t                o_alloc_ctx,
  input  logic                     i_alloc_ack,
  input  logic                     i_alloc_ok,
  input  logic [SLOT_W-1:0]        i_alloc_slot,
  output logic                     o_free_valid,
  output logic [SLOT_W-1:0]        o_free_slot,

  // PHY
  output logic                     o_step_valid,
  input  logic                     i_step_ready,
  output phy_step_t                o_step,
  input  logic [DIES_PER_CHAN-1:0] i_rb_n,
  input  logic                     i_rd_valid,
  input  logic [2:0]               i_rd_nbytes,
  input  logic [31:0]              i_rd_data,

  // STREAM
  output stream_t                  o_strm,
  output sect_ctx_t                o_strm_ctx,

  output logic                     o_busy,
  output logic                     o_rst_busy
);

  localparam int NDIE = DIES_PER_CHAN;
  localparam int BACKOFF = 48;
  localparam int BACKOFF_W = $clog2(BACKOFF + 1);
  localparam int COL_W = 16;

  typedef enum logic [3:0] {
    PH_IDLE,  // no job
    PH_RST,   // die reset program to run
    PH_LOAD,  // job taken, start column being computed
    PH_READ,  // array read to run, set offset first if needed
    PH_DOUT,  // page loaded, data-out program to run
    PH_PARK,  // parked at a sector boundary after a refused slot
    PH_RUN,   // program on the engine
    PH_SUSP,  // program suspended in WAIT_RDY
    PH_FIN    // job over, waiting for its last sector to leave the stream
  } phase_e;

  typedef enum logic [1:0] {
    PG_READ,
    PG_DOUT,
    PG_SETOFS,
    PG_RESET
  } prog_e;

  // PER-DIE STATE
  phase_e                 phase_r [NDIE];
  phase_e                 phase_nxt [NDIE];
  disp_t                  job_r [NDIE];
  logic [COUNT_W-1:0]     next_r [NDIE];
  logic [COUNT_W-1:0]     next_nxt [NDIE];
  logic [COL_W-1:0]       col_r [NDIE];
  logic [COL_W-1:0]       col_nxt [NDIE];
  logic [SECLEN_W-1:0]    len_r [NDIE];
  prog_e                  prog_r [NDIE];
  prog_e                  prog_nxt [NDIE];
  logic [UADDR_W-1:0]     pc_r [NDIE];
  logic [UADDR_W-1:0]     pc_nxt [NDIE];
  retry_row_t             ofs_r [NDIE];
  retry_row_t             ofs_nxt [NDIE];
  logic [NDIE-1:0]        need_ofs_r;
  logic [31:0]            wait_cnt_r [NDIE];
  logic [NDIE-1:0]        expired_r;
  logic [BACKOFF_W-1:0]   backoff_r [NDIE];
  logic [BACKOFF_W-1:0]   backoff_nxt [NDIE];
  logic [NDIE-1:0]        hold_valid_r;
  logic [NDIE-1:0]        hold_valid_nxt;
  logic [SLOT_W-1:0]      hold_slot_r [NDIE];
  logic [NDIE-1:0]        refused_r;
  logic [NDIE-1:0]        refused_nxt;
  logic [NDIE-1:0]        end_pend_r;
  logic [NDIE-1:0]        end_pend_nxt;
  status_e                end_status_r [NDIE];
  status_e                end_status_nxt [NDIE];
  logic [COUNT_W-1:0]     end_from_r [NDIE];
  logic [COUNT_W-1:0]     end_from_nxt [NDIE];
  logic [NDIE-1:0]        rst_after_r;
  logic [NDIE-1:0]        rst_after_nxt;
  logic [NDIE-1:0]        dead_r;
  logic [NDIE-1:0]        dead_nxt;
  logic [NDIE-1:0]        pass_r;
  logic [NDIE-1:0]        pass_nxt;

  // INPUT REGISTERS
  logic [NDIE-1:0]        rb_r;
  logic [NUM_QUEUES-1:0]  q_aborting_r;

  // DIE CONDITIONS
  logic [NDIE-1:0]        aborting;
  logic [NDIE-1:0]        ready;
  logic [NDIE-1:0]        streaming;
  logic [NDIE-1:0]        keeps_hold;
  logic [NDIE-1:0]        has_job;
  logic [NDIE-1:0]        die_idle;
  logic [NDIE-1:0]        quiet;
  logic [NDIE-1:0]        meta_job;

  // RUNNING PROGRAM
  logic [DIE_W-1:0]       run_die_r;
  prog_e                  run_prog_r;
  logic [COL_W-1:0]       run_col_r;
  logic [ROW_W-1:0]       run_row_r;
  retry_row_t             run_ofs_r;
  logic [SECLEN_W-1:0]    run_len_r;
  logic [SECLEN_W-1:0]    run_dout_len_r;
  logic                   run_meta_r;
  logic                   run_issued_r;
  logic                   run_loop;
  logic                   eng_run;
  logic                   eng_end;
  logic                   eng_susp;
  logic [UADDR_W-1:0]     eng_susp_pc;
  logic                   eng_dout_at;
  logic                   eng_dout_free;
  logic                   eng_take;
  logic                   run_more;
  logic                   dout_issue;
  logic                   dout_skip;
  logic                   stop_abort;
  logic                   stop_park;
  logic [COL_W-1:0]       col_step;

  // SCHEDULER
  logic [NDIE-1:0]        cand_resume;
  logic [NDIE-1:0]        cand_reset;
  logic [NDIE-1:0]        cand_read;
  logic [NDIE-1:0]        cand_dout;
  logic [NDIE-1:0]        cand;
  logic                   start;
  logic [DIE_W-1:0]       start_die;
  prog_e                  start_prog;
  logic [UADDR_W-1:0]     start_pc;
  retry_row_t             start_ofs;
  logic [DIE_W-1:0]       rr_r;

  // DATA-OUT STEP WAITING IN THE STEP REGISTER
  logic                   pend_valid_r;
  logic [SLOT_W-1:0]      pend_slot_r;
  sect_ctx_t              pend_ctx_r;
  logic                   dout_take;

  // STREAM
  logic                   strm_active;
  logic [DIE_W-1:0]       strm_die;
  logic [SECT_W-1:0]      strm_rel;
  logic [SLOT_W-1:0]      strm_slot;

  // START COLUMN
  logic                   mul0_valid_r;
  logic [DIE_W-1:0]       mul0_die_r;
  logic [SECT_W-1:0]      mul0_first_r;
  logic [SECLEN_W-1:0]    mul0_len_r;
  logic                   mul0_meta_r;
  logic [SECLEN_W-1:0]    mul0_code_r;
  logic                   mul1_valid_r;
  logic [DIE_W-1:0]       mul1_die_r;
  logic [COL_W-1:0]       mul1_part_r [3];
  logic [COL_W-1:0]       mul_col;
  logic                   disp_take;

  // SLOT RESERVATION
  logic                   alloc_busy_r;
  logic [DIE_W-1:0]       alloc_die_r;
  sect_ctx_t              alloc_ctx_r;
  logic                   alloc_ack;
  logic                   alloc_new;
  logic [DIE_W-1:0]       alloc_new_die;
  logic [NDIE-1:0]        park_req;
  logic [NDIE-1:0]        dout_req;
  logic [NDIE-1:0]        wait_req;

  // FREES
  logic [1:0]             cut_valid_r;
  logic [SLOT_W-1:0]      cut_slot_r [2];
  logic [NDIE-1:0]        hold_drop;
  logic                   free_valid_r;
  logic [SLOT_W-1:0]      free_slot_r;
  logic                   free_cut0;
  logic                   free_cut1;
  logic                   free_hold;
  logic [DIE_W-1:0]       free_die;

  // JOB END OUTPUT
  logic                   jobend_valid_r;
  jobend_t                jobend_r;
  logic                   jobend_load;
  logic [DIE_W-1:0]       jobend_die;
  logic [DIE_W-1:0]       jobend_rr_r;

  // Lowest set bit at or after ptr, wrapping.
  function automatic logic [DIE_W-1:0] pick(logic [NDIE-1:0] req, logic [DIE_W-1:0] ptr);
    logic [DIE_W-1:0] idx;
    logic [DIE_W-1:0] at;
    idx = ptr;
    for (int k = NDIE - 1; k >= 0; k--) begin
      at = ptr + k[DIE_W-1:0];
      if (req[at]) idx = at;
    end
    return idx;
  endfunction

  function automatic logic [MAX_SECTORS-1:0] low_mask(logic [COUNT_W-1:0] n);
    logic [MAX_SECTORS-1:0] m;
    for (int i = 0; i < MAX_SECTORS; i++) m[i] = i < int'(n);
    return m;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sect_ctx_t make_ctx(disp_t job, logic [DIE_W-1:0] die, logic [COUNT_W-1:0] rel);
    sect_ctx_t c;
    c.job = job.job;
    c.queue = job.queue;
    c.chan = CHAN_W'(CHAN);
    c.die = die;
    c.ptype = job.ptype;
    c.row = job.row;
    c.sector = job.first + rel[SECT_W-1:0];
    c.rel = rel[SECT_W-1:0];
    c.mode = job.mode;
    c.rkind = RK_NORMAL;
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_r <= '0;
      q_aborting_r <= '0;
    end else begin
      rb_r <= i_rb_n;
      q_aborting_r <= i_q_aborting;
    end
  end

  // DIE CONDITIONS
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      aborting[d] = q_aborting_r[job_r[d].queue];
      meta_job[d] = job_r[d].mode.kind == KIND_META;
      ready[d] = quiet[d] && rb_r[d];
      streaming[d] = (pend_valid_r && int'(pend_ctx_r.die) == d) || (strm_active && int'(strm_die) == d);
      has_job[d] = phase_r[d] inside {PH_LOAD, PH_READ, PH_DOUT, PH_PARK, PH_FIN}
                   || (phase_r[d] inside {PH_RUN, PH_SUSP} && prog_r[d] != PG_RESET);
      keeps_hold[d] = phase_r[d] inside {PH_READ, PH_DOUT}
                      || (phase_r[d] inside {PH_RUN, PH_SUSP} && prog_r[d] != PG_RESET);
      hold_drop[d] = hold_valid_r[d] && !keeps_hold[d];
      die_idle[d] = phase_r[d] == PH_IDLE && !end_pend_r[d] && !hold_valid_r[d]
                    && !(alloc_busy_r && int'(alloc_die_r) == d);
    end
  end

  assign o_die_idle = die_idle;
  assign o_disp_ready = i_rst_n && !i_chan_rst && die_idle[i_disp.die];
  assign disp_take = i_disp_valid && o_disp_ready;

  // ENGINE
  ilc_seq_eng u_eng (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (i_chan_rst),
    .i_ucode_we    (i_ucode_we),
    .i_ucode_addr  (i_ucode_addr),
    .i_ucode_wdata (i_ucode_wdata),
    .i_start       (start),
    .i_start_pc    (start_pc),
    .i_die         (run_die_r),
    .i_col         (run_col_r),
    .i_row         (run_row_r),
    .i_ofs         (run_ofs_r),
    .i_len         (run_dout_len_r),
    .o_run         (eng_run),
    .o_end         (eng_end),
    .o_susp        (eng_susp),
    .o_susp_pc     (eng_susp_pc),
    .o_dout_at     (eng_dout_at),
    .o_dout_free   (eng_dout_free),
    .i_dout_issue  (dout_issue),
    .i_dout_skip   (dout_skip),
    .i_dout_once   (run_meta_r),
    .i_stop        (stop_abort || stop_park),
    .o_step_valid  (o_step_valid),
    .i_step_ready  (i_step_ready),
    .o_step        (o_step),
    .o_take        (eng_take),
    .o_quiet       (quiet)
  );

  // DATA-OUT DECISIONS
  // Each sector is a boundary: abort first, then a refused slot parks the job.
  assign run_more = next_r[run_die_r] < job_r[run_die_r].count;
  assign dout_skip = eng_dout_at && !run_more;
  assign stop_abort = eng_dout_at && run_more && aborting[run_die_r];
  assign stop_park = eng_dout_at && run_more && !aborting[run_die_r] && !hold_valid_r[run_die_r]
                     && refused_r[run_die_r];
  assign dout_issue = eng_dout_free && run_more && !aborting[run_die_r] && hold_valid_r[run_die_r];
  assign col_step = run_col_r + COL_W'(run_len_r);
  assign dout_take = eng_take && o_step.op == STEP_DOUT;

  // SCHEDULER
  // Resumes and resets first, then array reads, which are short, ahead of
  // data-outs, so more dies have their tR running while the bus streams.
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      cand_resume[d] = phase_r[d] == PH_SUSP && ready[d];
      cand_reset[d] = phase_r[d] == PH_RST;
      cand_read[d] = phase_r[d] == PH_READ && !aborting[d];
      cand_dout[d] = phase_r[d] == PH_DOUT && !aborting[d] && (!meta_job[d] || hold_valid_r[d]);
    end
    if (|cand_resume) cand = cand_resume;
    else if (|cand_reset) cand = cand_reset;
    else if (|cand_read) cand = cand_read;
    else cand = cand_dout;
    start = !eng_run && !i_chan_rst && |cand;
    start_die = pick(cand, rr_r);
    start_ofs = ofs_r[start_die];
    if (|cand_resume) begin
      start_prog = prog_r[start_die];
      start_pc = pc_r[start_die];
    end else if (|cand_reset) begin
      start_prog = PG_RESET;
      start_pc = i_ucode_entry.reset;
      start_ofs = '0;
    end else if (|cand_read && need_ofs_r[start_die]) begin
      start_prog = PG_SETOFS;
      start_pc = i_ucode_entry.set_offset;
      start_ofs = i_retry[job_r[start_die].ptype][0];
    end else if (|cand_read) begin
      start_prog = PG_READ;
      start_pc = i_ucode_entry.read;
    end else begin
      start_prog = PG_DOUT;
      start_pc = i_ucode_entry.dout;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
      run_die_r <= '0;
      run_prog_r <= PG_RESET;
    end else if (start) begin
      rr_r <= start_die + DIE_W'(1'b1);
      run_die_r <= start_die;
      run_prog_r <= start_prog;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      run_col_r <= col_r[start_die];
      run_row_r <= job_r[start_die].row;
      run_ofs_r <= start_ofs;
      run_len_r <= len_r[start_die];
      run_dout_len_r <= meta_job[start_die] ? SECLEN_W'(META_BYTES) : len_r[start_die];
      run_meta_r <= meta_job[start_die];
    end else if (dout_issue) begin
      run_col_r <= col_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_issued_r <= 1'b0;
    end else if (start) begin
      run_issued_r <= 1'b0;
    end else if (dout_issue) begin
      run_issued_r <= 1'b1;
    end
  end

  // A metadata-only job runs the data-out program once per sector.
  assign run_loop = run_meta_r && run_issued_r && run_more;

  // START COLUMN
  // k L for the job's first sector, by shifted partial products over two
  // cycles, plus S + P for a metadata-only job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul0_valid_r <= 1'b0;
      mul1_valid_r <= 1'b0;
    end else begin
      mul0_valid_r <= disp_take;
      mul1_valid_r <= mul0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (disp_take) begin
      mul0_die_r <= i_disp.die;
      mul0_first_r <= i_disp.first;
      mul0_len_r <= flash_bytes(i_disp.mode);
      mul0_meta_r <= i_disp.mode.kind == KIND_META;
      mul0_code_r <= code_bytes(i_disp.mode);
    end
    mul1_die_r <= mul0_die_r;
    mul1_part_r[0] <= (mul0_first_r[0] ? COL_W'(mul0_len_r) : '0)
                      + (mul0_first_r[1] ? COL_W'(mul0_len_r) << 1 : '0);
    mul1_part_r[1] <= (mul0_first_r[2] ? COL_W'(mul0_len_r) << 2 : '0)
                      + (mul0_first_r[3] ? COL_W'(mul0_len_r) << 3 : '0);
    mul1_part_r[2] <= (mul0_first_r[4] ? COL_W'(mul0_len_r) << 4 : '0)
                      + (mul0_meta_r ? COL_W'(mul0_code_r) : '0);
  end

  assign mul_col = mul1_part_r[0] + mul1_part_r[1] + mul1_part_r[2];

  // SLOT RESERVATION
  // The running data-out asks for its next sector's slot while the current
  // one streams; parked dies ask again when their back-off runs out. A
  // metadata-only job waiting for its next data-out asks before it runs.
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      park_req[d] = phase_r[d] == PH_PARK && backoff_r[d] == '0 && !aborting[d] && !hold_valid_r[d];
      dout_req[d] = phase_r[d] == PH_DOUT && meta_job[d] && !aborting[d] && !hold_valid_r[d]
                    && !refused_r[d];
    end
    wait_req = park_req | dout_req;
    alloc_new = 1'b0;
    alloc_new_die = pick(wait_req, '0);
    if (!alloc_busy_r && !i_chan_rst) begin
      if (eng_run && run_prog_r == PG_DOUT && phase_r[run_die_r] == PH_RUN && run_more
          && !hold_valid_r[run_die_r] && !refused_r[run_die_r] && !aborting[run_die_r]) begin
        alloc_new = 1'b1;
        alloc_new_die = run_die_r;
      end else if (|wait_req) begin
        alloc_new = 1'b1;
      end
    end
  end

  assign alloc_ack = alloc_busy_r && i_alloc_ack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_busy_r <= 1'b0;
      alloc_die_r <= '0;
    end else if (alloc_new) begin
      alloc_busy_r <= 1'b1;
      alloc_die_r <= alloc_new_die;
    end else if (alloc_ack) begin
      alloc_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_new) alloc_ctx_r <= make_ctx(job_r[alloc_new_die], alloc_new_die, next_r[alloc_new_die]);
  end

  // A request holds until its answer, also across a channel reset; a slot
  // granted to a job that is gone is freed again.
  assign o_alloc_req = alloc_busy_r;
  assign o_alloc_ctx = alloc_ctx_r;

  // DATA-OUT STEP REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_chan_rst) begin
      pend_valid_r <= 1'b0;
    end else if (dout_issue) begin
      pend_valid_r <= 1'b1;
    end else if (dout_take) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dout_issue) begin
      pend_slot_r <= hold_slot_r[run_die_r];
      pend_ctx_r <= make_ctx(job_r[run_die_r], run_die_r, next_r[run_die_r]);
    end
  end

  // STREAM
  ilc_seq_strm u_strm (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_chan_rst),
    .i_step_take (eng_take),
    .i_dout_take (dout_take),
    .i_slot      (pend_slot_r),
    .i_ctx       (pend_ctx_r),
    .i_rd_valid  (i_rd_valid),
    .i_rd_nbytes (i_rd_nbytes),
    .i_rd_data   (i_rd_data),
    .o_strm      (o_strm),
    .o_strm_ctx  (o_strm_ctx),
    .o_active    (strm_active),
    .o_die       (strm_die),
    .o_rel       (strm_rel),
    .o_slot      (strm_slot)
  );

  // DIE STATE
  always_comb begin
    logic [COUNT_W-1:0] cut_from;

    cut_from = '0;

    for (int d = 0; d < NDIE; d++) begin
      phase_nxt[d] = phase_r[d];
      next_nxt[d] = next_r[d];
      col_nxt[d] = col_r[d];
      prog_nxt[d] = prog_r[d];
      pc_nxt[d] = pc_r[d];
      ofs_nxt[d] = ofs_r[d];
      backoff_nxt[d] = backoff_r[d];
      end_status_nxt[d] = end_status_r[d];
      end_from_nxt[d] = end_from_r[d];
    end
    hold_valid_nxt = hold_valid_r;
    refused_nxt = refused_r;
    end_pend_nxt = end_pend_r;
    rst_after_nxt = rst_after_r;
    dead_nxt = dead_r;
    pass_nxt = pass_r;

    // Dispatch
    if (disp_take) begin
      phase_nxt[i_disp.die] = PH_LOAD;
      next_nxt[i_disp.die] = '0;
      refused_nxt[i_disp.die] = 1'b0;
    end

    // Start column ready; a die that timed out in its reset and is still
    // busy fails the job without a read
    if (mul1_valid_r && phase_r[mul1_die_r] == PH_LOAD) begin
      col_nxt[mul1_die_r] = mul_col;
      if (dead_r[mul1_die_r] && !rb_r[mul1_die_r]) begin
        phase_nxt[mul1_die_r] = PH_FIN;
        end_status_nxt[mul1_die_r] = ST_NAND_TIMEOUT;
        end_from_nxt[mul1_die_r] = '0;
      end else begin
        phase_nxt[mul1_die_r] = PH_READ;
        dead_nxt[mul1_die_r] = 1'b0;
      end
    end

    // Program start
    if (start) begin
      phase_nxt[start_die] = PH_RUN;
      prog_nxt[start_die] = start_prog;
      ofs_nxt[start_die] = start_ofs;
    end

    // Engine events of the running die
    if (eng_susp) begin
      phase_nxt[run_die_r] = PH_SUSP;
      pc_nxt[run_die_r] = eng_susp_pc;
    end
    if (eng_end) begin
      case (run_prog_r)
        PG_RESET: begin
          phase_nxt[run_die_r] = PH_IDLE;
          pass_nxt[run_die_r] = 1'b0;
          dead_nxt[run_die_r] = 1'b0;
        end
        PG_SETOFS: phase_nxt[run_die_r] = PH_READ;
        PG_READ:   phase_nxt[run_die_r] = PH_DOUT;
        PG_DOUT: begin
          if (run_loop) begin
            phase_nxt[run_die_r] = PH_DOUT;
          end else begin
            phase_nxt[run_die_r] = PH_FIN;
            end_status_nxt[run_die_r] = run_more ? ST_NAND_TIMEOUT : ST_OK;
            end_from_nxt[run_die_r] = next_r[run_die_r];
          end
        end
        default: ;
      endcase
    end
    if (dout_issue) begin
      next_nxt[run_die_r] = next_r[run_die_r] + COUNT_W'(1'b1);
      col_nxt[run_die_r] = col_step;
      hold_valid_nxt[run_die_r] = 1'b0;
    end
    if (stop_abort) begin
      phase_nxt[run_die_r] = PH_FIN;
      end_status_nxt[run_die_r] = ST_ABORTED;
      end_from_nxt[run_die_r] = next_r[run_die_r];
    end
    if (stop_park) begin
      phase_nxt[run_die_r] = PH_PARK;
      backoff_nxt[run_die_r] = BACKOFF_W'(BACKOFF);
      refused_nxt[run_die_r] = 1'b0;
    end

    // Slot answers
    if (alloc_ack) begin
      if (i_alloc_ok) begin
        hold_valid_nxt[alloc_die_r] = 1'b1;
        // A parked metadata-only job still has its page in the page register.
        if (phase_r[alloc_die_r] == PH_PARK) begin
          phase_nxt[alloc_die_r] = meta_job[alloc_die_r] ? PH_DOUT : PH_READ;
        end
      end else if (phase_r[alloc_die_r] == PH_PARK) begin
        backoff_nxt[alloc_die_r] = BACKOFF_W'(BACKOFF);
      end else if (phase_r[alloc_die_r] inside {PH_RUN, PH_DOUT}) begin
        refused_nxt[alloc_die_r] = 1'b1;
      end
    end
    if (hold_valid_r[free_die] && free_hold) hold_valid_nxt[free_die] = 1'b0;

    // Waiting dies: back-off, abort, timeout, finish
    for (int d = 0; d < NDIE; d++) begin
      if (phase_r[d] == PH_PARK && backoff_r[d] != '0) backoff_nxt[d] = backoff_r[d] - BACKOFF_W'(1'b1);

      if (phase_r[d] == PH_DOUT && meta_job[d] && refused_r[d] && !aborting[d]) begin
        phase_nxt[d] = PH_PARK;
        backoff_nxt[d] = BACKOFF_W'(BACKOFF);
        refused_nxt[d] = 1'b0;
      end

      if (phase_r[d] inside {PH_READ, PH_DOUT, PH_PARK} && aborting[d]
          && !(alloc_busy_r && int'(alloc_die_r) == d)) begin
        phase_nxt[d] = PH_FIN;
        end_status_nxt[d] = ST_ABORTED;
        end_from_nxt[d] = next_r[d];
      end

      if (phase_r[d] == PH_SUSP && expired_r[d] && !ready[d]) begin
        if (prog_r[d] == PG_RESET) begin
          phase_nxt[d] = PH_IDLE;
          pass_nxt[d] = 1'b0;
          dead_nxt[d] = 1'b1;
        end else begin
          phase_nxt[d] = PH_FIN;
          end_status_nxt[d] = ST_NAND_TIMEOUT;
          end_from_nxt[d] = next_r[d];
          rst_after_nxt[d] = 1'b1;
        end
      end

      // The job end waits until its last sector has left the stream, so a
      // channel reset can still count that sector as unread.
      if (phase_r[d] == PH_FIN && !streaming[d]) begin
        end_pend_nxt[d] = 1'b1;
        phase_nxt[d] = rst_after_r[d] ? PH_RST : PH_IDLE;
        rst_after_nxt[d] = 1'b0;
      end
    end

    if (jobend_load) end_pend_nxt[jobend_die] = 1'b0;

    // Channel reset ends every job; the sector in flight, if any, is unread
    for (int d = 0; d < NDIE; d++) begin
      if (i_chan_rst) begin
        if (has_job[d]) begin
          cut_from = phase_r[d] == PH_FIN ? end_from_r[d] : next_r[d];
          if (strm_active && int'(strm_die) == d) cut_from = COUNT_W'(strm_rel);
          else if (pend_valid_r && int'(pend_ctx_r.die) == d) cut_from = COUNT_W'(pend_ctx_r.rel);
          end_pend_nxt[d] = 1'b1;
          end_from_nxt[d] = cut_from;
          end_status_nxt[d] = (phase_r[d] == PH_FIN && end_status_r[d] == ST_ABORTED)
                              ? ST_ABORTED : ST_CHANNEL_RESET;
        end
        phase_nxt[d] = PH_RST;
        pass_nxt[d] = 1'b1;
        rst_after_nxt[d] = 1'b0;
        refused_nxt[d] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < NDIE; d++) begin
        phase_r[d] <= PH_RST;
        prog_r[d] <= PG_RESET;
        ofs_r[d] <= '0;
        backoff_r[d] <= '0;
        next_r[d] <= '0;
        end_status_r[d] <= ST_OK;
        end_from_r[d] <= '0;
      end
      hold_valid_r <= '0;
      refused_r <= '0;
      end_pend_r <= '0;
      rst_after_r <= '0;
      dead_r <= '0;
      pass_r <= '1;
    end else begin
      for (int d = 0; d < NDIE; d++) begin
        phase_r[d] <= phase_nxt[d];
        prog_r[d] <= prog_nxt[d];
        ofs_r[d] <= ofs_nxt[d];
        backoff_r[d] <= backoff_nxt[d];
        next_r[d] <= next_nxt[d];
        end_status_r[d] <= end_status_nxt[d];
        end_from_r[d] <= end_from_nxt[d];
      end
      hold_valid_r <= hold_valid_nxt;
      refused_r <= refused_nxt;
      end_pend_r <= end_pend_nxt;
      rst_after_r <= rst_after_nxt;
      dead_r <= dead_nxt;
      pass_r <= pass_nxt;
    end
  end

  // Job fields, columns and saved PCs are written before they are used.
  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NDIE; d++) begin
      col_r[d] <= col_nxt[d];
      pc_r[d] <= pc_nxt[d];
    end
    if (disp_take) begin
      job_r[i_disp.die] <= i_disp;
      len_r[i_disp.die] <= flash_bytes(i_disp.mode);
    end
    if (alloc_ack && i_alloc_ok) hold_slot_r[alloc_die_r] <= i_alloc_slot;
  end

  // OFFSET COMPARE AND WAIT TIMERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_ofs_r <= '0;
      expired_r <= '0;
      for (int d = 0; d < NDIE; d++) wait_cnt_r[d] <= '0;
    end else begin
      for (int d = 0; d < NDIE; d++) begin
        need_ofs_r[d] <= i_retry[job_r[d].ptype][0] != ofs_r[d];
        if (phase_r[d] != PH_SUSP) wait_cnt_r[d] <= '0;
        else if (!ready[d]) wait_cnt_r[d] <= wait_cnt_r[d] + 32'd1;
        expired_r[d] <= phase_r[d] == PH_SUSP && wait_cnt_r[d] >= i_die_timeout;
      end
    end
  end

  // SLOT FREES
  // Slots cut at a channel reset go first, then slots held by dies whose
  // job is gone.
  assign free_cut0 = cut_valid_r[0];
  assign free_cut1 = !cut_valid_r[0] && cut_valid_r[1];
  assign free_hold = !cut_valid_r[0] && !cut_valid_r[1] && |hold_drop;
  assign free_die = pick(hold_drop, '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_valid_r <= '0;
      free_valid_r <= 1'b0;
    end else begin
      if (i_chan_rst && pend_valid_r) cut_valid_r[0] <= 1'b1;
      else if (free_cut0) cut_valid_r[0] <= 1'b0;
      if (i_chan_rst && strm_active) cut_valid_r[1] <= 1'b1;
      else if (free_cut1) cut_valid_r[1] <= 1'b0;
      free_valid_r <= free_cut0 || free_cut1 || free_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chan_rst && pend_valid_r) cut_slot_r[0] <= pend_slot_r;
    if (i_chan_rst && strm_active) cut_slot_r[1] <= strm_slot;
    if (free_cut0) free_slot_r <= cut_slot_r[0];
    else if (free_cut1) free_slot_r <= cut_slot_r[1];
    else free_slot_r <= hold_slot_r[free_die];
  end

  assign o_free_valid = free_valid_r;
  assign o_free_slot = free_slot_r;

  // JOB END OUTPUT
  assign jobend_load = (!jobend_valid_r || i_jobend_ready) && |end_pend_r;
  assign jobend_die = pick(end_pend_r, jobend_rr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobend_valid_r <= 1'b0;
      jobend_rr_r <= '0;
    end else if (jobend_load) begin
      jobend_valid_r <= 1'b1;
      jobend_rr_r <= jobend_die + DIE_W'(1'b1);
    end else if (i_jobend_ready) begin
      jobend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [MAX_SECTORS-1:0] unread;
    unread = low_mask(job_r[jobend_die].count) & ~low_mask(end_from_r[jobend_die]);
    if (jobend_load) begin
      jobend_r.job <= job_r[jobend_die].job;
      jobend_r.unread <= unread;
      jobend_r.status <= (unread == '0) ? ST_OK : end_status_r[jobend_die];
    end
  end

  assign o_jobend_valid = jobend_valid_r;
  assign o_jobend = jobend_r;

  // STATUS
  always_comb begin
    o_busy = eng_run;
    for (int d = 0; d < NDIE; d++) begin
      if (phase_r[d] == PH_SUSP) o_busy = 1'b1;
    end
  end

  assign o_rst_busy = |pass_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_JOBS-1:0] open_jobs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_jobs_r <= '0;
    end else begin
      if (disp_take) open_jobs_r[i_disp.job] <= 1'b1;
      if (o_jobend_valid && i_jobend_ready) open_jobs_r[o_jobend.job] <= 1'b0;
    end
  end

  a_disp_new_job: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   disp_take |-> !open_jobs_r[i_disp.job])
    else $error("ilc_seq: job dispatched twice");
  a_jobend_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                  o_jobend_valid && i_jobend_ready |-> open_jobs_r[o_jobend.job])
    else $error("ilc_seq: job end for a job that is not open");
  a_jobend_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    o_jobend_valid && !i_jobend_ready |=> o_jobend_valid && $stable(o_jobend))
    else $error("ilc_seq: job end changed before its handshake");
  a_alloc_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   o_alloc_req && !i_alloc_ack |=> o_alloc_req && $stable(o_alloc_ctx))
    else $error("ilc_seq: slot request changed before its answer");
  a_dout_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
                                o_step_valid && o_step.op == STEP_DOUT |-> pend_valid_r)
    else $error("ilc_seq: data-out step without a held slot");
  a_issue_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                 dout_issue |-> hold_valid_r[run_die_r] && (!pend_valid_r || dout_take))
    else $error("ilc_seq: data-out issued without a reserved slot");
  a_dout_len: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
                               o_step_valid && o_step.op == STEP_DOUT
                               |-> o_step.arg == ((pend_ctx_r.mode.kind == KIND_META)
                                                  ? 16'(META_BYTES) : 16'(flash_bytes(pend_ctx_r.mode))))
    else $error("ilc_seq: data-out length is not the sector length");
  a_disp_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                disp_take |-> phase_r[i_disp.die] == PH_IDLE)
    else $error("ilc_seq: dispatch into a busy die");
  a_strm_sof_ctx: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
                                   o_strm.valid && o_strm.sof
                                   |-> o_strm.offset == ((o_strm_ctx.mode.kind == KIND_META)
                                                         ? code_bytes(o_strm_ctx.mode) : '0))
    else $error("ilc_seq: sof beat not at the sector's first byte");
`endif

endmodule
