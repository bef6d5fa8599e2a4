// Per-die state of a channel sequencer: job and re-read records, phases, offset records and wait timers.
module ilc_seq_die
  import ilc_pkg::*;
  import ilc_seq_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_chan_rst,
    input retry_row_t                     i_retry      [NUM_PTYPES][RETRY_ROWS],
    input logic       [             31:0] i_die_timeout,
    input logic       [   NUM_QUEUES-1:0] i_q_aborting,
    input logic       [DIES_PER_CHAN-1:0] i_rb_n,
    input logic       [DIES_PER_CHAN-1:0] i_rr_pend,

    // NEW WORK
    input logic    [DIES_PER_CHAN-1:0] i_disp_hot,    // die taking a dispatch
    input disp_t                       i_disp,
    input logic    [DIES_PER_CHAN-1:0] i_rr_hot,      // die taking a re-read
    input reread_t                     i_rr,
    input logic                        i_jcol_valid,
    input logic    [        DIE_W-1:0] i_jcol_die,
    input logic    [        COL_W-1:0] i_jcol,
    input logic                        i_rcol_valid,
    input logic    [        DIE_W-1:0] i_rcol_die,
    input logic    [        COL_W-1:0] i_rcol,

    // MEMBER READS
    input logic    [DIES_PER_CHAN-1:0] i_mr_hot,     // die taking a member read
    input reread_t                     i_mr,
    input logic    [DIES_PER_CHAN-1:0] i_mr_wait,    // member read waiting for the die
    input logic    [DIES_PER_CHAN-1:0] i_mr_cancel,
    input logic    [DIES_PER_CHAN-1:0] i_mr_refuse,

    // PROGRAMS
    input logic                      i_start,
    input logic  [        DIE_W-1:0] i_start_die,
    input logic  [DIES_PER_CHAN-1:0] i_start_hot,
    input prog_e                     i_start_prog,
    input logic  [        DIE_W-1:0] i_run_die,
    input logic  [DIES_PER_CHAN-1:0] i_run_hot,
    input prog_e                     i_run_prog,
    input logic                      i_run_started,  // first cycle after a start
    input logic                      i_run_loop,
    input logic                      i_run_more,
    input logic                      i_run_issued,
    input logic  [        COL_W-1:0] i_col_step,
    input logic                      i_eng_susp,
    input logic  [      UADDR_W-1:0] i_eng_susp_pc,
    input logic                      i_eng_end,
    input logic  [DIES_PER_CHAN-1:0] i_quiet,
    input logic                      i_dout_issue,
    input logic                      i_stop_abort,
    input logic                      i_stop_park,

    // SLOTS
    input logic [DIES_PER_CHAN-1:0] i_alloc_hot,   // die with a slot request out
    input logic                     i_alloc_ack,
    input logic                     i_alloc_ok,
    input logic [       SLOT_W-1:0] i_alloc_slot,
    input logic [DIES_PER_CHAN-1:0] i_free_hot,

    // ENDS
    input logic [DIES_PER_CHAN-1:0] i_jobend_hot,
    input logic [DIES_PER_CHAN-1:0] i_park_out,  // park event on the port
    input logic i_jobend_ready,
    input logic [DIES_PER_CHAN-1:0] i_drop_hot,
    input logic [DIES_PER_CHAN-1:0] i_drop_busy_hot,

    // SECTORS IN FLIGHT
    input  logic [DIES_PER_CHAN-1:0] i_strm_job,     // a job sector of the die is issued and not past eof
    input logic [DIES_PER_CHAN-1:0] i_strm_rr,  // the same for a re-read sector
    input logic [SECT_W-1:0] i_cut_rel[DIES_PER_CHAN],

    // DIE STATE
    output phase_e                         o_phase      [DIES_PER_CHAN],
    output prog_e                          o_prog       [DIES_PER_CHAN],
    output logic       [      UADDR_W-1:0] o_pc         [DIES_PER_CHAN],
    output disp_t                          o_job        [DIES_PER_CHAN],
    output logic       [     SECLEN_W-1:0] o_len        [DIES_PER_CHAN],
    output logic       [      COUNT_W-1:0] o_next       [DIES_PER_CHAN],
    output logic       [        COL_W-1:0] o_col        [DIES_PER_CHAN],
    output logic       [DIES_PER_CHAN-1:0] o_rr_act,
    output logic       [DIES_PER_CHAN-1:0] o_mr_act,
    output logic       [DIES_PER_CHAN-1:0] o_mr_fail,
    output logic       [DIES_PER_CHAN-1:0] o_mr_timeout,
    output reread_t                        o_rr         [DIES_PER_CHAN],
    output logic       [              2:0] o_rr_idx     [DIES_PER_CHAN],
    output logic       [        COL_W-1:0] o_rr_col     [DIES_PER_CHAN],
    output retry_row_t                     o_tgt_ofs    [DIES_PER_CHAN],
    output logic       [DIES_PER_CHAN-1:0] o_need_ofs,
    output logic       [DIES_PER_CHAN-1:0] o_aborting,
    output logic       [DIES_PER_CHAN-1:0] o_rr_abort,
    output logic       [DIES_PER_CHAN-1:0] o_rr_pend,
    output logic       [DIES_PER_CHAN-1:0] o_ready,
    output logic       [DIES_PER_CHAN-1:0] o_meta_job,
    output logic       [DIES_PER_CHAN-1:0] o_hold_valid,
    output logic       [       SLOT_W-1:0] o_hold_slot  [DIES_PER_CHAN],
    output logic       [DIES_PER_CHAN-1:0] o_hold_drop,
    output logic       [DIES_PER_CHAN-1:0] o_refused,
    output logic       [DIES_PER_CHAN-1:0] o_die_idle,
    output logic       [DIES_PER_CHAN-1:0] o_open,
    output logic       [DIES_PER_CHAN-1:0] o_end_pend,
    output status_e                        o_end_status [DIES_PER_CHAN],
    output logic       [      COUNT_W-1:0] o_end_from   [DIES_PER_CHAN],
    output logic       [DIES_PER_CHAN-1:0] o_end_park,
    output logic       [DIES_PER_CHAN-1:0] o_drop_pend,
    output status_e                        o_drop_status[DIES_PER_CHAN],
    output logic       [DIES_PER_CHAN-1:0] o_pass
);

  localparam int NDIE = DIES_PER_CHAN;

  // JOB STATE
  phase_e phase_r[NDIE];
  phase_e phase_nxt[NDIE];
  phase_e phase_unstarted[NDIE];  // next phase without the start
  disp_t job_r[NDIE];
  logic [SECLEN_W-1:0] len_r[NDIE];
  logic [COUNT_W-1:0] next_r[NDIE];
  logic [COUNT_W-1:0] next_nxt[NDIE];
  logic [COL_W-1:0] col_r[NDIE];
  logic [COL_W-1:0] col_nxt[NDIE];
  prog_e prog_r[NDIE];
  prog_e prog_nxt[NDIE];
  logic [UADDR_W-1:0] pc_r[NDIE];
  logic [UADDR_W-1:0] pc_nxt[NDIE];
  logic [NDIE-1:0] hold_valid_r;
  logic [NDIE-1:0] hold_valid_nxt;
  logic [SLOT_W-1:0] hold_slot_r[NDIE];
  logic [NDIE-1:0] refused_r;
  logic [NDIE-1:0] refused_nxt;
  logic [NDIE-1:0] end_pend_r;
  logic [NDIE-1:0] end_pend_nxt;
  status_e end_status_r[NDIE];
  status_e end_status_nxt[NDIE];
  logic [COUNT_W-1:0] end_from_r[NDIE];
  logic [COUNT_W-1:0] end_from_nxt[NDIE];
  logic [NDIE-1:0] end_park_r;  // the end hands the job back at next_r
  logic [NDIE-1:0] end_park_nxt;
  logic [NDIE-1:0] rst_after_r;
  logic [NDIE-1:0] rst_after_nxt;
  logic [NDIE-1:0] dead_r;
  logic [NDIE-1:0] dead_nxt;
  logic [NDIE-1:0] pass_r;
  logic [NDIE-1:0] pass_nxt;

  // RE-READ STATE
  logic [NDIE-1:0] rr_act_r;
  logic [NDIE-1:0] rr_act_nxt;
  reread_t rr_r[NDIE];
  logic [2:0] rr_idx_r[NDIE];
  logic [2:0] rr_idx_nxt[NDIE];
  logic [COL_W-1:0] rr_col_r[NDIE];
  logic [NDIE-1:0] rr_fail_r;
  logic [NDIE-1:0] rr_fail_nxt;
  status_e rr_status_r[NDIE];
  status_e rr_status_nxt[NDIE];
  logic [NDIE-1:0] under_r;  // a parked job waits beneath the re-read
  logic [NDIE-1:0] under_nxt;
  logic [NDIE-1:0] unread_r;  // and has not read its page since its dispatch
  logic [NDIE-1:0] unread_nxt;
  logic [NDIE-1:0] drop_pend_r;
  logic [NDIE-1:0] drop_pend_nxt;

  // MEMBER READ STATE
  // A member read runs as a re-read of one sector with row 0 offsets. It
  // never drops to the recovery controller. A refused one ends quietly.
  logic [NDIE-1:0] mr_r;
  logic [NDIE-1:0] mr_nxt;
  logic [NDIE-1:0] quiet_r;
  logic [NDIE-1:0] quiet_nxt;

  // OFFSETS AND TIMERS
  retry_row_t ofs_r[NDIE];
  retry_row_t ofs_nxt[NDIE];
  retry_row_t tgt_ofs_r[NDIE];
  logic [31:0] wait_cnt_r[NDIE];
  logic [NDIE-1:0] expired_r;

  // INPUT REGISTERS
  logic [NDIE-1:0] rb_r;
  logic [NDIE-1:0] rr_pend_r;
  logic [NDIE-1:0] aborting_r;
  logic [NDIE-1:0] rr_abort_r;

  // DIE CONDITIONS
  logic [NDIE-1:0] aborting;
  logic [NDIE-1:0] rr_abort;
  logic [NDIE-1:0] meta_job;
  logic [NDIE-1:0] ready;
  logic [NDIE-1:0] has_job;
  logic [NDIE-1:0] keeps_hold;
  logic [NDIE-1:0] alloc_here;
  logic [NDIE-1:0] rr_done;
  logic [NDIE-1:0] under_end;  // the job beneath ends for its queue's abort
  logic [NDIE-1:0] under_stay;
  phase_e resume_phase[NDIE];  // phase of the job beneath once its re-read is over

  // IDLE AND OPEN FLAGS
  logic [NDIE-1:0] idle_r;
  logic [NDIE-1:0] idle_nxt;
  logic [NDIE-1:0] open_r;
  logic [NDIE-1:0] open_nxt;
  logic [NDIE-1:0] aborting_nxt;
  logic [NDIE-1:0] park_ask;
  logic [NDIE-1:0] steady;
  logic [NDIE-1:0] end_gone;

  // The abort of each die's own queue is registered per die, so no queue
  // lookup sits in front of the scheduler.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_r <= '0;
      rr_pend_r <= '0;
      aborting_r <= '0;
      rr_abort_r <= '0;
    end else begin
      rb_r <= i_rb_n;
      rr_pend_r <= i_rr_pend;
      aborting_r <= aborting_nxt;
      for (int d = 0; d < NDIE; d++) rr_abort_r[d] <= i_q_aborting[rr_r[d].ctx.queue] && !mr_r[d];
    end
  end

  // DIE CONDITIONS
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      aborting[d] = aborting_r[d];
      rr_abort[d] = rr_abort_r[d];
      meta_job[d] = job_r[d].mode.kind == KIND_META;
      ready[d] = i_quiet[d] && rb_r[d];
      alloc_here[d] = i_alloc_hot[d];
      has_job[d] = under_r[d]
                   || (!rr_act_r[d] && (phase_r[d] inside {PH_LOAD, PH_READ, PH_DOUT, PH_PARK, PH_FIN}
                                        || (phase_r[d] inside {PH_RUN, PH_SUSP} && prog_r[d] != PG_RESET)));
      keeps_hold[d] = !rr_act_r[d]
                      && (phase_r[d] inside {PH_READ, PH_DOUT}
                          || (phase_r[d] inside {PH_RUN, PH_SUSP} && prog_r[d] != PG_RESET));
      rr_done[d] = rr_act_r[d] && phase_r[d] == PH_FIN && !i_strm_rr[d];
      under_end[d] = under_r[d] && aborting[d] && !i_strm_job[d];
      under_stay[d] = under_r[d] && !under_end[d];
      resume_phase[d] = (unread_r[d] && !i_rr_pend[d]) ? PH_READ : PH_PARK;
      o_hold_drop[d] = hold_valid_r[d] && !keeps_hold[d];
      o_need_ofs[d] = tgt_ofs_r[d] != ofs_r[d];
    end
  end

  // IDLE AND OPEN FLAGS
  // A die is idle while it holds no job, re-read, job end, slot or slot
  // request and no re-read waits for it. It is open for a re-read while one
  // waits, it runs none, it has no drop waiting or leaving and no slot
  // request, and it is idle or parked beneath the re-read without an abort
  // or a refusal.
  // Both flags leave the unit from flops, so the dispatch and re-read takes
  // of the job table and the recovery lists start at a register. Each flop is
  // loaded with the cases known a cycle ahead: a die that stays idle or open,
  // a final job end or a held slot leaving an idle die, a park event taken
  // from the port, a job or re-read ending, a job parking for a waiting
  // re-read. A flag falls in the same cycle as the die's state. It rises a
  // cycle after the state in the other cases: the end of a die reset
  // program, a slot answer and a drop leaving.
  //
  // A job with a refusal registered goes from DOUT or PARK to FIN to be
  // handed back, so no look-ahead opens it. A refusal answered in the cycle
  // itself needs no term, because the slot request clears steady.
  //
  // A die whose job was handed back stays busy until the job table has taken
  // the park event, so the job is linked back before the next job of its
  // queue on the die can be offered.
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      aborting_nxt[d] = i_q_aborting[job_r[d].queue];
      park_ask[d] = phase_r[d] == PH_PARK && !aborting[d] && !hold_valid_r[d] && !refused_r[d]
                    && !rr_pend_r[d];
      steady[d] = !i_chan_rst && !i_disp_hot[d] && !i_rr_hot[d] && !i_mr_hot[d] && !alloc_here[d];
      end_gone[d] = (!end_pend_r[d] || (i_jobend_hot[d] && !end_park_r[d]))
                    && (!i_park_out[d] || i_jobend_ready);
      idle_nxt[d] = steady[d] && !i_rr_pend[d] && !i_mr_wait[d] && !under_r[d] && end_gone[d]
                    && (!hold_valid_r[d] || i_free_hot[d])
                    && ((phase_r[d] == PH_IDLE && !rr_act_r[d]) || (rr_done[d] && !rst_after_r[d]));
      open_nxt[d] = steady[d] && i_rr_pend[d] && !drop_pend_r[d] && !i_drop_busy_hot[d]
                    && (rr_act_r[d] ? rr_done[d] && !rst_after_r[d] && !rr_fail_r[d]
                                      && (!under_r[d] || (!aborting[d] && !aborting_nxt[d]))
                                    : phase_r[d] == PH_IDLE
                                      || (phase_r[d] == PH_FIN && !i_strm_job[d] && !rst_after_r[d])
                                      || (!aborting[d] && !aborting_nxt[d] && !refused_r[d]
                                          && ((phase_r[d] == PH_PARK && !park_ask[d])
                                              || (phase_r[d] inside {PH_READ, PH_DOUT} && rr_pend_r[d])
                                              || (i_run_hot[d] && i_stop_park))));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
      open_r <= '0;
    end else begin
      idle_r <= idle_nxt;
      open_r <= open_nxt;
    end
  end

  assign o_die_idle = idle_r;
  assign o_open = open_r;

  // NEXT STATE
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
      end_status_nxt[d] = end_status_r[d];
      end_from_nxt[d] = end_from_r[d];
      rr_idx_nxt[d] = rr_idx_r[d];
      rr_status_nxt[d] = rr_status_r[d];
    end
    hold_valid_nxt = hold_valid_r;
    refused_nxt = refused_r;
    end_pend_nxt = end_pend_r;
    end_park_nxt = end_park_r;
    rst_after_nxt = rst_after_r;
    dead_nxt = dead_r;
    pass_nxt = pass_r;
    rr_act_nxt = rr_act_r;
    rr_fail_nxt = rr_fail_r;
    under_nxt = under_r;
    unread_nxt = unread_r;
    drop_pend_nxt = drop_pend_r;
    mr_nxt = mr_r;
    quiet_nxt = quiet_r;

    // Start columns; a die that timed out in its reset and is still busy
    // fails the work without a read
    if (i_jcol_valid && !rr_act_r[i_jcol_die] && phase_r[i_jcol_die] == PH_LOAD) begin
      col_nxt[i_jcol_die] = i_jcol;
      if (dead_r[i_jcol_die] && !rb_r[i_jcol_die]) begin
        phase_nxt[i_jcol_die] = PH_FIN;
        end_status_nxt[i_jcol_die] = ST_NAND_TIMEOUT;
        end_from_nxt[i_jcol_die] = COUNT_W'(job_r[i_jcol_die].skip);
      end else begin
        phase_nxt[i_jcol_die] = PH_READ;
        dead_nxt[i_jcol_die]  = 1'b0;
      end
    end
    if (i_rcol_valid && rr_act_r[i_rcol_die] && phase_r[i_rcol_die] == PH_LOAD) begin
      if (dead_r[i_rcol_die] && !rb_r[i_rcol_die]) begin
        phase_nxt[i_rcol_die] = PH_FIN;
        rr_fail_nxt[i_rcol_die] = 1'b1;
        rr_status_nxt[i_rcol_die] = ST_NAND_TIMEOUT;
      end else begin
        phase_nxt[i_rcol_die] = PH_READ;
        dead_nxt[i_rcol_die]  = 1'b0;
      end
    end

    // Running die. Each die tests its own bit of the one-hot running die,
    // so no field of the running die is looked up through a multiplexer.
    for (int d = 0; d < NDIE; d++) begin
      if (i_run_hot[d]) begin
        if (i_run_started && i_run_prog == PG_SETOFS) ofs_nxt[d] = tgt_ofs_r[d];
        if (i_run_started && i_run_prog == PG_RESET) ofs_nxt[d] = '0;

        // Engine events
        if (i_eng_susp) begin
          phase_nxt[d] = PH_SUSP;
          pc_nxt[d] = i_eng_susp_pc;
        end
        if (i_eng_end) begin
          case (i_run_prog)
            PG_RESET: begin
              phase_nxt[d] = under_stay[d] ? resume_phase[d] : PH_IDLE;
              under_nxt[d] = 1'b0;
              pass_nxt[d]  = 1'b0;
              dead_nxt[d]  = 1'b0;
            end
            PG_SETOFS: phase_nxt[d] = PH_READ;
            PG_READ:   phase_nxt[d] = PH_DOUT;
            PG_DOUT: begin
              if (rr_act_r[d]) begin
                if (!i_run_issued) begin
                  phase_nxt[d] = PH_FIN;
                  rr_fail_nxt[d] = 1'b1;
                  rr_status_nxt[d] = ST_NAND_TIMEOUT;
                end else if (rr_idx_r[d] == reread_count(rr_r[d])) begin
                  phase_nxt[d] = PH_FIN;
                end else begin
                  phase_nxt[d] = PH_READ;
                end
              end else if (i_run_loop) begin
                phase_nxt[d] = PH_DOUT;
              end else begin
                phase_nxt[d] = PH_FIN;
                end_status_nxt[d] = i_run_more ? ST_NAND_TIMEOUT : ST_OK;
                end_from_nxt[d] = next_r[d];
              end
            end
            default:   ;
          endcase
        end

        // Data-out decisions
        if (i_dout_issue) begin
          if (rr_act_r[d]) begin
            rr_idx_nxt[d] = rr_idx_r[d] + 3'd1;
          end else begin
            next_nxt[d] = next_r[d] + COUNT_W'(1'b1);
            col_nxt[d] = i_col_step;
            hold_valid_nxt[d] = 1'b0;
          end
        end
        if (i_stop_abort) begin
          phase_nxt[d] = PH_FIN;
          end_status_nxt[d] = ST_ABORTED;
          end_from_nxt[d] = next_r[d];
        end
        // Hand back or park at the boundary
        if (i_stop_park) begin
          end_park_nxt[d] = refused_r[d];
          refused_nxt[d]  = 1'b0;
        end
      end
    end

    // Slot answers; a parked job whose die has a re-read waiting stays parked
    for (int d = 0; d < NDIE; d++) begin
      if (i_alloc_ack && i_alloc_hot[d]) begin
        if (i_alloc_ok) begin
          hold_valid_nxt[d] = 1'b1;
          if (phase_r[d] == PH_PARK && !rr_pend_r[d]) phase_nxt[d] = PH_READ;
        end else if (phase_r[d] == PH_PARK) begin
          phase_nxt[d] = PH_FIN;
          end_park_nxt[d] = 1'b1;
        end else if (phase_r[d] inside {PH_RUN, PH_DOUT}) begin
          refused_nxt[d] = 1'b1;
        end
      end
      if (i_free_hot[d]) hold_valid_nxt[d] = 1'b0;
    end

    // Waiting dies: skip, abort, refusal, re-read priority, timeout, finish.
    // The skip is taken from the job record while the start column is
    // computed, which keeps the dispatch port off the sector count.
    for (int d = 0; d < NDIE; d++) begin
      if (!rr_act_r[d] && phase_r[d] == PH_LOAD) next_nxt[d] = COUNT_W'(job_r[d].skip);

      if (!rr_act_r[d]) begin
        if (phase_r[d] inside {PH_READ, PH_DOUT, PH_PARK} && aborting[d] && !alloc_here[d]) begin
          phase_nxt[d] = PH_FIN;
          end_status_nxt[d] = ST_ABORTED;
          end_from_nxt[d] = next_r[d];
        end else if (phase_r[d] inside {PH_DOUT, PH_PARK} && refused_r[d]) begin
          phase_nxt[d] = PH_FIN;
          end_park_nxt[d] = 1'b1;
          refused_nxt[d] = 1'b0;
        end else if (phase_r[d] == PH_DOUT && rr_pend_r[d] && !alloc_here[d]) begin
          phase_nxt[d]   = PH_PARK;
          refused_nxt[d] = 1'b0;
          unread_nxt[d]  = 1'b0;
        end else if (phase_r[d] == PH_READ && rr_pend_r[d] && i_rr_pend[d] && !alloc_here[d]) begin
          phase_nxt[d]   = PH_PARK;
          refused_nxt[d] = 1'b0;
          unread_nxt[d]  = 1'b1;
        end else if (phase_r[d] == PH_PARK && unread_r[d] && !under_r[d] && !i_rr_pend[d]) begin
          phase_nxt[d] = PH_READ;
        end
      end else if (phase_r[d] == PH_READ && rr_abort[d]) begin
        phase_nxt[d] = PH_FIN;
        rr_fail_nxt[d] = 1'b1;
        rr_status_nxt[d] = ST_ABORTED;
      end else if (mr_r[d] && (i_mr_cancel[d] || i_mr_refuse[d])) begin
        phase_nxt[d] = PH_FIN;
        rr_fail_nxt[d] = 1'b1;
        rr_status_nxt[d] = ST_ABORTED;
        quiet_nxt[d] = i_mr_refuse[d];
      end

      if (phase_r[d] == PH_SUSP && expired_r[d] && !ready[d]) begin
        if (prog_r[d] == PG_RESET) begin
          phase_nxt[d] = under_stay[d] ? resume_phase[d] : PH_IDLE;
          under_nxt[d] = 1'b0;
          pass_nxt[d]  = 1'b0;
          dead_nxt[d]  = 1'b1;
        end else if (rr_act_r[d]) begin
          phase_nxt[d] = PH_FIN;
          rr_fail_nxt[d] = 1'b1;
          rr_status_nxt[d] = ST_NAND_TIMEOUT;
          rst_after_nxt[d] = 1'b1;
        end else begin
          phase_nxt[d] = PH_FIN;
          end_status_nxt[d] = ST_NAND_TIMEOUT;
          end_from_nxt[d] = next_r[d];
          rst_after_nxt[d] = 1'b1;
        end
      end

      // A parked job of an aborting queue ends beneath a re-read at once.
      if (under_end[d]) begin
        under_nxt[d] = 1'b0;
        end_pend_nxt[d] = 1'b1;
        end_status_nxt[d] = ST_ABORTED;
        end_from_nxt[d] = next_r[d];
      end

      // An end waits until its last sector has left the stream, so a channel
      // reset can still count that sector as unread.
      if (rr_done[d]) begin
        rr_act_nxt[d] = 1'b0;
        mr_nxt[d] = 1'b0;
        quiet_nxt[d] = 1'b0;
        if (rr_fail_r[d] && !mr_r[d]) drop_pend_nxt[d] = 1'b1;
        phase_nxt[d] = rst_after_r[d] ? PH_RST : under_stay[d] ? resume_phase[d] : PH_IDLE;
        if (!rst_after_r[d]) under_nxt[d] = 1'b0;
        rst_after_nxt[d] = 1'b0;
      end else if (!rr_act_r[d] && phase_r[d] == PH_FIN && !i_strm_job[d]) begin
        end_pend_nxt[d] = 1'b1;
        phase_nxt[d] = rst_after_r[d] ? PH_RST : PH_IDLE;
        rst_after_nxt[d] = 1'b0;
        // A job of an aborting queue is not handed back but ends here.
        if (end_park_r[d] && aborting[d]) begin
          end_park_nxt[d]   = 1'b0;
          end_status_nxt[d] = ST_ABORTED;
          end_from_nxt[d]   = next_r[d];
        end
      end
    end

    for (int d = 0; d < NDIE; d++) begin
      if (i_jobend_hot[d]) end_pend_nxt[d] = 1'b0;
      if (i_drop_hot[d]) drop_pend_nxt[d] = 1'b0;
    end

    // Dispatch and re-read take. Both find the die idle or parked, where no
    // rule above applies, so they come last and the port timing stays short.
    for (int d = 0; d < NDIE; d++) begin
      if (i_disp_hot[d]) begin
        phase_nxt[d] = PH_LOAD;
        next_nxt[d] = '0;
        refused_nxt[d] = 1'b0;
        end_park_nxt[d] = 1'b0;
        unread_nxt[d] = 1'b0;
      end
      if (i_rr_hot[d]) begin
        phase_nxt[d]   = PH_LOAD;
        rr_act_nxt[d]  = 1'b1;
        rr_idx_nxt[d]  = '0;
        rr_fail_nxt[d] = 1'b0;
        under_nxt[d]   = phase_r[d] == PH_PARK;
      end
      if (i_mr_hot[d]) begin
        phase_nxt[d]   = PH_LOAD;
        rr_act_nxt[d]  = 1'b1;
        rr_idx_nxt[d]  = '0;
        rr_fail_nxt[d] = 1'b0;
        mr_nxt[d]      = 1'b1;
        quiet_nxt[d]   = 1'b0;
      end
    end

    // Program start and stop; the offset record follows a cycle later. A
    // started die is a candidate in READ, DOUT, SUSP or RST and a stopped one
    // runs its job's data-out, which none of the rules above move, so both
    // come last and their late inputs pass one multiplexer only. The channel
    // reset still overrides them.
    for (int d = 0; d < NDIE; d++) begin
      phase_unstarted[d] = phase_nxt[d];
      if (i_start_hot[d]) begin
        phase_nxt[d] = PH_RUN;
        prog_nxt[d]  = i_start_prog;
        if (!rr_act_r[d] && !under_r[d]) unread_nxt[d] = 1'b0;
      end
      if (i_run_hot[d] && i_stop_park) phase_nxt[d] = refused_r[d] ? PH_FIN : PH_PARK;
    end

    // Channel reset ends every job and every re-read not yet complete; the
    // job sector in flight, if any, is unread. A park event still in the die
    // becomes a final end, so no job of the channel is handed back across
    // the reset.
    for (int d = 0; d < NDIE; d++) begin
      if (i_chan_rst) begin
        if (end_pend_r[d] && end_park_r[d]) begin
          end_status_nxt[d] = ST_CHANNEL_RESET;
          end_from_nxt[d]   = next_r[d];
        end
        end_park_nxt[d] = 1'b0;
        if (has_job[d]) begin
          cut_from = (!rr_act_r[d] && phase_r[d] == PH_FIN && !end_park_r[d]) ? end_from_r[d] : next_r[d];
          if (i_strm_job[d]) cut_from = COUNT_W'(i_cut_rel[d]);
          end_pend_nxt[d] = 1'b1;
          end_from_nxt[d] = cut_from;
          end_status_nxt[d] = (!rr_act_r[d] && phase_r[d] == PH_FIN && !end_park_r[d]
                               && end_status_r[d] == ST_ABORTED) ? ST_ABORTED : ST_CHANNEL_RESET;
        end
        if (rr_act_r[d] && !rr_done[d] && !mr_r[d]) begin
          drop_pend_nxt[d] = 1'b1;
          if (!rr_fail_r[d]) rr_status_nxt[d] = ST_CHANNEL_RESET;
        end
        rr_act_nxt[d] = 1'b0;
        mr_nxt[d] = 1'b0;
        quiet_nxt[d] = 1'b0;
        under_nxt[d] = 1'b0;
        unread_nxt[d] = 1'b0;
        phase_nxt[d] = PH_RST;
        pass_nxt[d] = 1'b1;
        rst_after_nxt[d] = 1'b0;
        refused_nxt[d] = 1'b0;
      end
    end
  end

  // STATE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < NDIE; d++) begin
        phase_r[d] <= PH_RST;
        prog_r[d] <= PG_RESET;
        ofs_r[d] <= '0;
        next_r[d] <= '0;
        end_status_r[d] <= ST_OK;
        end_from_r[d] <= '0;
        rr_idx_r[d] <= '0;
        rr_status_r[d] <= ST_OK;
      end
      hold_valid_r <= '0;
      refused_r <= '0;
      end_pend_r <= '0;
      end_park_r <= '0;
      rst_after_r <= '0;
      dead_r <= '0;
      pass_r <= '1;
      rr_act_r <= '0;
      rr_fail_r <= '0;
      under_r <= '0;
      unread_r <= '0;
      drop_pend_r <= '0;
      mr_r <= '0;
      quiet_r <= '0;
    end else begin
      for (int d = 0; d < NDIE; d++) begin
        phase_r[d] <= phase_nxt[d];
        prog_r[d] <= prog_nxt[d];
        ofs_r[d] <= ofs_nxt[d];
        next_r[d] <= next_nxt[d];
        end_status_r[d] <= end_status_nxt[d];
        end_from_r[d] <= end_from_nxt[d];
        rr_idx_r[d] <= rr_idx_nxt[d];
        rr_status_r[d] <= rr_status_nxt[d];
      end
      hold_valid_r <= hold_valid_nxt;
      refused_r <= refused_nxt;
      end_pend_r <= end_pend_nxt;
      end_park_r <= end_park_nxt;
      rst_after_r <= rst_after_nxt;
      dead_r <= dead_nxt;
      pass_r <= pass_nxt;
      rr_act_r <= rr_act_nxt;
      rr_fail_r <= rr_fail_nxt;
      under_r <= under_nxt;
      unread_r <= unread_nxt;
      drop_pend_r <= drop_pend_nxt;
      mr_r <= mr_nxt;
      quiet_r <= quiet_nxt;
    end
  end

  // Records, columns and saved PCs are written before they are used.
  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NDIE; d++) begin
      col_r[d] <= col_nxt[d];
      pc_r[d]  <= pc_nxt[d];
    end
    for (int d = 0; d < NDIE; d++) begin
      if (i_disp_hot[d]) begin
        job_r[d] <= i_disp;
        len_r[d] <= flash_bytes(i_disp.mode);
      end
      if (i_rr_hot[d]) rr_r[d] <= i_rr;
      if (i_mr_hot[d]) rr_r[d] <= i_mr;
    end
    if (i_rcol_valid) rr_col_r[i_rcol_die] <= i_rcol;
    for (int d = 0; d < NDIE; d++) begin
      if (i_alloc_ack && i_alloc_ok && i_alloc_hot[d]) hold_slot_r[d] <= i_alloc_slot;
    end
  end

  // OFFSET TARGETS
  // The offsets each die needs next are looked up a cycle ahead from its own
  // records, so no retry-table read follows the scheduler's choice of die.
  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NDIE; d++) begin
      if (rr_act_r[d]) tgt_ofs_r[d] <= i_retry[rr_r[d].ctx.ptype][reread_row(rr_r[d], rr_idx_r[d])];
      else tgt_ofs_r[d] <= i_retry[job_r[d].ptype][0];
    end
  end

  // WAIT TIMERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expired_r <= '0;
      for (int d = 0; d < NDIE; d++) wait_cnt_r[d] <= '0;
    end else begin
      for (int d = 0; d < NDIE; d++) begin
        if (phase_r[d] != PH_SUSP) wait_cnt_r[d] <= '0;
        else if (!ready[d]) wait_cnt_r[d] <= wait_cnt_r[d] + 32'd1;
        expired_r[d] <= phase_r[d] == PH_SUSP && wait_cnt_r[d] >= i_die_timeout;
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      o_phase[d] = phase_r[d];
      o_prog[d] = prog_r[d];
      o_pc[d] = pc_r[d];
      o_job[d] = job_r[d];
      o_len[d] = len_r[d];
      o_next[d] = next_r[d];
      o_col[d] = col_r[d];
      o_rr[d] = rr_r[d];
      o_rr_idx[d] = rr_idx_r[d];
      o_rr_col[d] = rr_col_r[d];
      o_tgt_ofs[d] = tgt_ofs_r[d];
      o_hold_slot[d] = hold_slot_r[d];
      o_end_status[d] = end_status_r[d];
      o_end_from[d] = end_from_r[d];
      o_drop_status[d] = rr_status_r[d];
    end
  end

  assign o_rr_act = rr_act_r;
  assign o_mr_act = mr_r;

  // A member read that failed in its die sends a member end, unless it was
  // refused the accumulator; a channel reset sends none.
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      o_mr_fail[d] = rr_done[d] && mr_r[d] && rr_fail_r[d] && !quiet_r[d] && !i_chan_rst;
      o_mr_timeout[d] = rr_status_r[d] == ST_NAND_TIMEOUT;
    end
  end
  assign o_aborting = aborting;
  assign o_rr_abort = rr_abort;
  assign o_rr_pend = rr_pend_r;
  assign o_ready = ready;
  assign o_meta_job = meta_job;
  assign o_hold_valid = hold_valid_r;
  assign o_refused = refused_r;
  assign o_end_pend = end_pend_r;
  assign o_end_park = end_park_r;
  assign o_drop_pend = drop_pend_r;
  assign o_pass = pass_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar d = 0; d < NDIE; d++) begin : g_start_last
    a_start_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_hot[d] |-> (phase_unstarted[d] == phase_r[d]))
    else $error("ilc_seq_die: die %0d started in a cycle where another rule moves it", d);
  end

  logic [NDIE-1:0] idle_state;
  logic [NDIE-1:0] open_state;

  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      idle_state[d] = phase_r[d] == PH_IDLE && !rr_act_r[d] && !rr_pend_r[d] && !end_pend_r[d]
                      && !hold_valid_r[d] && !alloc_here[d] && !i_park_out[d];
      // A re-read taken in PARK with a refusal would leave the job's
      // hand-back pending beneath it.
      open_state[d] = rr_pend_r[d] && !rr_act_r[d] && !drop_pend_r[d] && !alloc_here[d] && !i_drop_busy_hot[d]
                      && (phase_r[d] == PH_IDLE || (phase_r[d] == PH_PARK && !aborting[d] && !refused_r[d]));
    end
  end

  a_idle_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_die_idle & ~idle_state) == '0)
  else $error("ilc_seq_die: idle flag of a die that is not idle");
  a_open_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_open & ~open_state) == '0)
  else $error("ilc_seq_die: open flag of a die that cannot take a re-read");
  a_take_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rr_hot & ~o_open) == '0)
  else $error("ilc_seq_die: re-read taken for a die that is not open");
  a_disp_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_disp_hot & ~o_die_idle) == '0)
  else $error("ilc_seq_die: dispatch into a busy die");
  a_take_disp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rr_hot & i_disp_hot) == '0)
  else $error("ilc_seq_die: dispatch and re-read into one die in one cycle");

  // A job that has not read its page since its dispatch asks for no slot
  for (genvar d = 0; d < NDIE; d++) begin : g_unread
    a_unread_park :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r[d] == PH_PARK && unread_r[d] && !rr_act_r[d]) |-> rr_pend_r[d])
    else $error("ilc_seq_die: die %0d parked before its array read with no re-read waiting", d);
    a_unread_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_here[d] |-> !unread_r[d])
    else $error("ilc_seq_die: die %0d asks for a slot before its array read", d);
  end

  a_mr_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mr_hot & ~{NDIE{!i_chan_rst}}) == '0 && (i_mr_hot & (rr_act_r | i_rr_hot | i_disp_hot)) == '0)
  else $error("ilc_seq_die: member read into a die that is not free");
  for (genvar d = 0; d < NDIE; d++) begin : g_mr_phase
    a_mr_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mr_hot[d] |-> phase_r[d] == PH_IDLE)
    else $error("ilc_seq_die: member read into die %0d with a job", d);
    a_mr_sub :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mr_r[d] |-> rr_act_r[d] && !under_r[d])
    else $error("ilc_seq_die: member read state outside a re-read slot of die %0d", d);
  end

  retry_row_t tgt_want;
  logic [2:0] run_reads;

  always_comb begin
    if (rr_act_r[i_start_die]) begin
      tgt_want = i_retry[rr_r[i_start_die].ctx.ptype][
          reread_row(rr_r[i_start_die], rr_idx_r[i_start_die])];
    end else begin
      tgt_want = i_retry[job_r[i_start_die].ptype][0];
    end
    run_reads = reread_count(rr_r[i_run_die]);
  end

  a_start_ofs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && phase_r[i_start_die] == PH_READ |-> tgt_ofs_r[i_start_die] == tgt_want)
  else $error("ilc_seq_die: offset target not settled at a read start");
  a_rr_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dout_issue && rr_act_r[i_run_die] |-> rr_idx_r[i_run_die] < run_reads)
  else $error("ilc_seq_die: re-read issued past its last read");
`endif

endmodule
