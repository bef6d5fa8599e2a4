// Channel sequencer: program scheduling, slot reservation, data-out decisions and re-read intake.
module ilc_seq
  import ilc_pkg::*;
  import ilc_seq_pkg::*;
#(
    parameter int CHAN = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst,

    // CONFIGURATION
    input logic                          i_ucode_we,
    input logic         [   UADDR_W-1:0] i_ucode_addr,
    input logic         [          31:0] i_ucode_wdata,
    input ucode_entry_t                  i_ucode_entry,
    input retry_row_t                    i_retry      [NUM_PTYPES][RETRY_ROWS],
    input logic         [          31:0] i_die_timeout,
    input logic         [NUM_QUEUES-1:0] i_q_aborting,
    input logic         [  XSHARE_W-1:0] i_xor_share,

    // DISPATCH AND JOB END
    input  logic                        i_disp_valid,
    output logic                        o_disp_ready,
    input  disp_t                       i_disp,
    output logic    [DIES_PER_CHAN-1:0] o_die_idle,
    input  logic    [DIES_PER_CHAN-1:0] i_die_wait,
    output logic                        o_jobend_valid,
    input  logic                        i_jobend_ready,
    output jobend_t                     o_jobend,

    // RE-READS
    input  logic    [DIES_PER_CHAN-1:0] i_rr_pend,
    output logic    [DIES_PER_CHAN-1:0] o_rr_open,
    input  logic                        i_rr_valid,
    input  reread_t                     i_rr,
    output logic                        o_rr_take,
    output logic                        o_rr_drop_valid,
    input  logic                        i_rr_drop_ready,
    output logic    [       SLOT_W-1:0] o_rr_drop_slot,
    output status_e                     o_rr_drop_status,

    // MEMBER READS
    input  logic                    i_mr_valid,
    input  xor_read_t               i_mr,
    input  logic                    i_cancel,
    input  logic       [XNUM_W-1:0] i_cancel_num,
    output logic                    o_ask_valid,
    input  logic                    i_ask_ready,
    output xor_ask_t                o_ask,
    input  logic                    i_grant_valid,
    input  xor_grant_t              i_grant,
    output logic                    o_mend_valid,
    output xor_mend_t               o_mend,

    // BANK LEASE
    input  logic              i_lease_on,
    input  logic [BANK_W-1:0] i_lease_bank,
    output logic              o_lease_ask,
    input  logic              i_lease_grant,
    output logic              o_bank_use,
    output logic              o_mlast,

    // SLOTS
    output logic                   o_alloc_req,
    output sect_ctx_t              o_alloc_ctx,
    input  logic                   i_alloc_ack,
    input  logic                   i_alloc_ok,
    input  logic      [SLOT_W-1:0] i_alloc_slot,
    output logic                   o_free_valid,
    output logic      [SLOT_W-1:0] o_free_slot,

    // PHY
    output logic                          o_step_valid,
    input  logic                          i_step_ready,
    output phy_step_t                     o_step,
    input  logic      [DIES_PER_CHAN-1:0] i_rb_n,
    input  logic                          i_rd_valid,
    input  logic      [              2:0] i_rd_nbytes,
    input  logic      [             31:0] i_rd_data,

    // STREAM
    output stream_t   o_strm,
    output sect_ctx_t o_strm_ctx,
    output soft_tag_t o_strm_soft,
    output xor_tag_t  o_strm_xor,

    output logic o_busy,
    output logic o_rst_busy
);

  localparam int NDIE = DIES_PER_CHAN;

  // DIE STATE
  phase_e                    phase         [NDIE];
  prog_e                     prog          [NDIE];
  logic       [ UADDR_W-1:0] pc            [NDIE];
  disp_t                     job           [NDIE];
  logic       [SECLEN_W-1:0] len           [NDIE];
  logic       [ COUNT_W-1:0] next          [NDIE];
  logic       [   COL_W-1:0] col           [NDIE];
  logic       [    NDIE-1:0] rr_act;
  reread_t                   rr            [NDIE];
  logic       [         2:0] rr_idx        [NDIE];
  logic       [   COL_W-1:0] rr_col        [NDIE];
  retry_row_t                tgt_ofs       [NDIE];
  logic       [    NDIE-1:0] need_ofs;
  logic       [    NDIE-1:0] aborting;
  logic       [    NDIE-1:0] rr_abort;
  logic       [    NDIE-1:0] rr_pend;
  logic       [    NDIE-1:0] ready;
  logic       [    NDIE-1:0] meta_job;
  logic       [    NDIE-1:0] hold_valid;
  logic       [  SLOT_W-1:0] hold_slot     [NDIE];
  logic       [    NDIE-1:0] hold_drop;
  logic       [    NDIE-1:0] refused;
  logic       [    NDIE-1:0] die_idle;
  logic       [    NDIE-1:0] open;
  logic       [    NDIE-1:0] end_pend;
  status_e                   end_status    [NDIE];
  logic       [ COUNT_W-1:0] end_from      [NDIE];
  logic       [    NDIE-1:0] end_park;
  logic       [    NDIE-1:0] park_out;
  logic       [    NDIE-1:0] drop_pend;
  status_e                   drop_status   [NDIE];
  logic       [    NDIE-1:0] pass;

  // MEMBER READS
  logic       [    NDIE-1:0] mr_act;
  logic       [    NDIE-1:0] mr_fail;
  logic       [    NDIE-1:0] mr_timeout;
  logic       [    NDIE-1:0] mr_hot;
  reread_t                   mr_enter;
  logic       [    NDIE-1:0] mr_wait;
  logic       [    NDIE-1:0] mr_cancel;
  logic       [    NDIE-1:0] mr_refuse;
  logic       [    NDIE-1:0] mr_granted;
  xor_tag_t                  mr_tag        [NDIE];
  logic                      mdout;
  logic                      dout_prog;
  logic                      mhold;
  logic       [    NDIE-1:0] mgo;
  logic                      col_take;
  logic       [   DIE_W-1:0] col_die;
  logic       [  SECT_W-1:0] col_sector;
  mode_t                     col_mode;

  // NEW WORK
  logic                      disp_take;
  logic       [    NDIE-1:0] disp_hot;
  logic                      rr_take;
  logic       [    NDIE-1:0] rr_hot;
  logic       [    NDIE-1:0] cand_any;
  logic       [  SECT_W-1:0] jfirst;
  logic                      jcol_valid;
  logic       [   DIE_W-1:0] jcol_die;
  logic       [   COL_W-1:0] jcol;
  logic                      rcol_valid;
  logic       [   DIE_W-1:0] rcol_die;
  logic       [   COL_W-1:0] rcol;

  // RUNNING PROGRAM
  logic       [    NDIE-1:0] cand_resume;
  logic       [    NDIE-1:0] cand_reset;
  logic       [    NDIE-1:0] cand_read;
  logic       [    NDIE-1:0] cand_dout;
  logic       [    NDIE-1:0] cand_dout_raw;
  logic                      dout_want;
  logic                      lease_ok;
  logic       [    NDIE-1:0] early_resume;
  logic       [    NDIE-1:0] early_read;
  logic                      start;
  logic       [   DIE_W-1:0] start_die;
  logic       [    NDIE-1:0] start_hot;
  prog_e                     start_prog;
  logic       [ UADDR_W-1:0] start_pc;
  logic       [   DIE_W-1:0] run_die;
  logic       [    NDIE-1:0] run_hot;
  prog_e                     run_prog;
  logic                      run_reread;
  logic                      run_started;
  logic       [   COL_W-1:0] run_col;
  logic       [   ROW_W-1:0] run_row;
  retry_row_t                run_ofs;
  logic       [SECLEN_W-1:0] run_dout_len;
  logic                      run_once;
  logic                      run_issued;
  logic                      run_loop;
  logic                      run_more;
  logic                      run_job;
  logic       [   COL_W-1:0] col_step;
  logic                      eng_run;
  logic                      eng_end;
  logic                      eng_susp;
  logic       [ UADDR_W-1:0] eng_susp_pc;
  logic                      eng_dout_at;
  logic                      eng_dout_free;
  logic                      eng_take;
  logic       [    NDIE-1:0] quiet;
  logic                      dout_issue;
  logic                      dout_skip;
  logic                      stop_abort;
  logic                      stop_park;

  // DATA-OUT STEP WAITING IN THE STEP REGISTER
  logic                      pend_valid_r;
  logic       [  SLOT_W-1:0] pend_slot_r;
  sect_ctx_t                 pend_ctx_r;
  soft_tag_t                 pend_soft_r;
  xor_tag_t                  pend_xor_r;
  logic                      pend_reread;
  logic                      dout_take;

  // STREAM
  logic                      act;
  logic       [   DIE_W-1:0] act_die;
  logic                      act_reread;
  logic       [  SECT_W-1:0] act_rel;
  logic       [  SLOT_W-1:0] act_slot;
  logic                      tail;
  logic       [   DIE_W-1:0] tail_die;
  logic                      tail_reread;
  logic       [  SECT_W-1:0] tail_rel;
  logic       [  SLOT_W-1:0] tail_slot;
  logic       [    NDIE-1:0] strm_job;
  logic       [    NDIE-1:0] strm_rr;
  logic       [  SECT_W-1:0] cut_rel       [NDIE];

  // SLOT RESERVATION
  logic       [    NDIE-1:0] alloc_hot;
  logic                      alloc_ack;

  // ENDS AND FREES
  logic       [    NDIE-1:0] jobend_hot;
  logic       [    NDIE-1:0] drop_hot;
  logic       [    NDIE-1:0] drop_busy_hot;
  logic       [    NDIE-1:0] free_hot;

  // PER-DIE STATE
  ilc_seq_die u_die (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chan_rst     (i_chan_rst),
      .i_retry        (i_retry),
      .i_die_timeout  (i_die_timeout),
      .i_q_aborting   (i_q_aborting),
      .i_rb_n         (i_rb_n),
      .i_rr_pend      (i_rr_pend),
      .i_disp_hot     (disp_hot),
      .i_disp         (i_disp),
      .i_rr_hot       (rr_hot),
      .i_rr           (i_rr),
      .i_jcol_valid   (jcol_valid),
      .i_jcol_die     (jcol_die),
      .i_jcol         (jcol),
      .i_rcol_valid   (rcol_valid),
      .i_rcol_die     (rcol_die),
      .i_rcol         (rcol),
      .i_mr_hot       (mr_hot),
      .i_mr           (mr_enter),
      .i_mr_wait      (mr_wait),
      .i_mr_cancel    (mr_cancel),
      .i_mr_refuse    (mr_refuse),
      .i_start        (start),
      .i_start_die    (start_die),
      .i_start_hot    (start_hot),
      .i_start_prog   (start_prog),
      .i_run_die      (run_die),
      .i_run_hot      (run_hot),
      .i_run_prog     (run_prog),
      .i_run_started  (run_started),
      .i_run_loop     (run_loop),
      .i_run_more     (run_more),
      .i_run_issued   (run_issued),
      .i_col_step     (col_step),
      .i_eng_susp     (eng_susp),
      .i_eng_susp_pc  (eng_susp_pc),
      .i_eng_end      (eng_end),
      .i_quiet        (quiet),
      .i_dout_issue   (dout_issue),
      .i_stop_abort   (stop_abort),
      .i_stop_park    (stop_park),
      .i_alloc_hot    (alloc_hot),
      .i_alloc_ack    (alloc_ack),
      .i_alloc_ok     (i_alloc_ok),
      .i_alloc_slot   (i_alloc_slot),
      .i_free_hot     (free_hot),
      .i_jobend_hot   (jobend_hot),
      .i_park_out     (park_out),
      .i_jobend_ready (i_jobend_ready),
      .i_drop_hot     (drop_hot),
      .i_drop_busy_hot(drop_busy_hot),
      .i_strm_job     (strm_job),
      .i_strm_rr      (strm_rr),
      .i_cut_rel      (cut_rel),
      .o_phase        (phase),
      .o_prog         (prog),
      .o_pc           (pc),
      .o_job          (job),
      .o_len          (len),
      .o_next         (next),
      .o_col          (col),
      .o_rr_act       (rr_act),
      .o_mr_act       (mr_act),
      .o_mr_fail      (mr_fail),
      .o_mr_timeout   (mr_timeout),
      .o_rr           (rr),
      .o_rr_idx       (rr_idx),
      .o_rr_col       (rr_col),
      .o_tgt_ofs      (tgt_ofs),
      .o_need_ofs     (need_ofs),
      .o_aborting     (aborting),
      .o_rr_abort     (rr_abort),
      .o_rr_pend      (rr_pend),
      .o_ready        (ready),
      .o_meta_job     (meta_job),
      .o_hold_valid   (hold_valid),
      .o_hold_slot    (hold_slot),
      .o_hold_drop    (hold_drop),
      .o_refused      (refused),
      .o_die_idle     (die_idle),
      .o_open         (open),
      .o_end_pend     (end_pend),
      .o_end_status   (end_status),
      .o_end_from     (end_from),
      .o_end_park     (end_park),
      .o_drop_pend    (drop_pend),
      .o_drop_status  (drop_status),
      .o_pass         (pass)
  );

  // DISPATCH AND RE-READ TAKE
  // The per-die state takes each one-hot, formed from the die number and the
  // die's own flag, so that no mux of the flags sits before its enables.
  assign o_die_idle = die_idle;
  assign o_disp_ready = i_rst_n && !i_chan_rst && die_idle[i_disp.die];
  assign disp_take = i_disp_valid && o_disp_ready;
  assign o_rr_open = open;
  assign o_rr_take = i_rst_n && !i_chan_rst && i_rr_valid && open[i_rr.ctx.die];
  assign rr_take = o_rr_take;

  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      disp_hot[d] = i_rst_n && !i_chan_rst && i_disp_valid && int'(i_disp.die) == d && die_idle[d];
      rr_hot[d]   = i_rst_n && !i_chan_rst && i_rr_valid && int'(i_rr.ctx.die) == d && open[d];
    end
  end

  // START COLUMNS
  // A job handed back earlier starts at its first sector not yet read.
  assign jfirst = i_disp.first + i_disp.skip;

  ilc_seq_col u_jcol (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (disp_take),
      .i_die   (i_disp.die),
      .i_sector(jfirst),
      .i_mode  (i_disp.mode),
      .o_valid (jcol_valid),
      .o_die   (jcol_die),
      .o_col   (jcol)
  );

  // A member read takes the re-read's column unit, and never in the cycle
  // of a re-read take.
  assign col_take = rr_take || |mr_hot;
  assign col_die = rr_take ? i_rr.ctx.die : mr_enter.ctx.die;
  assign col_sector = rr_take ? i_rr.ctx.sector : mr_enter.ctx.sector;
  assign col_mode = rr_take ? i_rr.ctx.mode : mr_enter.ctx.mode;

  ilc_seq_col u_rcol (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (col_take),
      .i_die   (col_die),
      .i_sector(col_sector),
      .i_mode  (col_mode),
      .o_valid (rcol_valid),
      .o_die   (rcol_die),
      .o_col   (rcol)
  );

  // ENGINE
  ilc_seq_eng u_eng (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_chan_rst),
      .i_ucode_we   (i_ucode_we),
      .i_ucode_addr (i_ucode_addr),
      .i_ucode_wdata(i_ucode_wdata),
      .i_start      (start),
      .i_start_pc   (start_pc),
      .i_die        (run_die),
      .i_col        (run_col),
      .i_row        (run_row),
      .i_ofs        (run_ofs),
      .i_len        (run_dout_len),
      .o_run        (eng_run),
      .o_end        (eng_end),
      .o_susp       (eng_susp),
      .o_susp_pc    (eng_susp_pc),
      .o_dout_at    (eng_dout_at),
      .o_dout_free  (eng_dout_free),
      .i_dout_issue (dout_issue),
      .i_dout_skip  (dout_skip),
      .i_dout_once  (run_once),
      .i_stop       (stop_abort || stop_park),
      .o_step_valid (o_step_valid),
      .i_step_ready (i_step_ready),
      .o_step       (o_step),
      .o_take       (eng_take),
      .o_quiet      (quiet)
  );

  // CANDIDATES
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      cand_resume[d] = phase[d] == PH_SUSP && ready[d];
      cand_reset[d] = phase[d] == PH_RST;
      cand_read[d] = phase[d] == PH_READ
                     && (rr_act[d] ? !rr_abort[d] && !mr_cancel[d] : !aborting[d] && !rr_pend[d]);
      cand_dout_raw[d] = phase[d] == PH_DOUT
                         && (rr_act[d] ? !mr_act[d] || mr_granted[d]
                                       : !aborting[d] && !rr_pend[d] && (!meta_job[d] || hold_valid[d]));
      cand_any[d] = cand_resume[d] || cand_reset[d] || cand_read[d] || cand_dout_raw[d];

      // A member's ask holds back every other data-out program, and its
      // grant every other program.
      if (|mgo) cand_dout[d] = mgo[d];
      else cand_dout[d] = cand_dout_raw[d] && (mr_act[d] || !mhold);

      // A cycle ahead: R/B# before its input register, and the start column
      // that moves a die from PH_LOAD to PH_READ
      early_resume[d] = phase[d] == PH_SUSP && quiet[d] && i_rb_n[d];
      early_read[d] = cand_read[d] || (jcol_valid && int'(jcol_die) == d)
                      || (rcol_valid && int'(rcol_die) == d);
    end
  end

  // SCHEDULER
  ilc_seq_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chan_rst     (i_chan_rst),
      .i_ucode_entry  (i_ucode_entry),
      .i_prog         (prog),
      .i_pc           (pc),
      .i_job          (job),
      .i_len          (len),
      .i_next         (next),
      .i_col          (col),
      .i_rr_act       (rr_act),
      .i_rr           (rr),
      .i_rr_col       (rr_col),
      .i_tgt_ofs      (tgt_ofs),
      .i_need_ofs     (need_ofs),
      .i_aborting     (aborting),
      .i_rr_pend      (rr_pend),
      .i_meta_job     (meta_job),
      .i_hold_valid   (hold_valid),
      .i_refused      (refused),
      .i_cand_resume  (|mgo ? '0 : cand_resume),
      .i_cand_reset   (|mgo ? '0 : cand_reset),
      .i_cand_read    (|mgo ? '0 : cand_read),
      .i_cand_dout    (cand_dout),
      .i_early_resume (|mgo ? '0 : early_resume),
      .i_early_read   (|mgo ? '0 : early_read),
      .i_member       (mr_act),
      .i_eng_run      (eng_run),
      .i_eng_dout_at  (eng_dout_at),
      .i_eng_dout_free(eng_dout_free),
      .i_lease_ok     (lease_ok),
      .o_start        (start),
      .o_start_die    (start_die),
      .o_start_hot    (start_hot),
      .o_start_prog   (start_prog),
      .o_start_pc     (start_pc),
      .o_run_die      (run_die),
      .o_run_hot      (run_hot),
      .o_run_prog     (run_prog),
      .o_run_reread   (run_reread),
      .o_run_started  (run_started),
      .o_run_col      (run_col),
      .o_run_row      (run_row),
      .o_run_ofs      (run_ofs),
      .o_run_dout_len (run_dout_len),
      .o_run_once     (run_once),
      .o_run_issued   (run_issued),
      .o_run_loop     (run_loop),
      .o_run_more     (run_more),
      .o_run_job      (run_job),
      .o_col_step     (col_step),
      .o_dout_want    (dout_want),
      .o_dout_issue   (dout_issue),
      .o_dout_skip    (dout_skip),
      .o_stop_abort   (stop_abort),
      .o_stop_park    (stop_park)
  );

  assign dout_take = eng_take && o_step.op == STEP_DOUT;

  // MEMBER READS
  assign mdout = eng_run && run_prog == PG_DOUT && |(run_hot & mr_act);
  assign dout_prog = (eng_run && run_prog == PG_DOUT) || (start && start_prog == PG_DOUT);

  ilc_seq_xor #(
      .CHAN(CHAN)
  ) u_xor (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chan_rst   (i_chan_rst),
      .i_xor_share  (i_xor_share),
      .i_mr_valid   (i_mr_valid),
      .i_mr         (i_mr),
      .i_cancel     (i_cancel),
      .i_cancel_num (i_cancel_num),
      .o_ask_valid  (o_ask_valid),
      .i_ask_ready  (i_ask_ready),
      .o_ask        (o_ask),
      .i_grant_valid(i_grant_valid),
      .i_grant      (i_grant),
      .o_mend_valid (o_mend_valid),
      .o_mend       (o_mend),
      .i_phase      (phase),
      .i_rr_act     (rr_act),
      .i_rr_pend    (rr_pend),
      .i_hold_valid (hold_valid),
      .i_pass       (pass),
      .i_end_pend   (end_pend | park_out),
      .i_die_wait   (i_die_wait),
      .i_disp_hot   (disp_hot),
      .i_rr_hot     (rr_hot),
      .i_alloc_hot  (alloc_hot),
      .i_cand       (cand_any),
      .i_mr_act     (mr_act),
      .i_mr_fail    (mr_fail),
      .i_mr_timeout (mr_timeout),
      .i_mdout      (mdout),
      .i_dout_prog  (dout_prog),
      .o_enter_hot  (mr_hot),
      .o_enter      (mr_enter),
      .o_wait       (mr_wait),
      .o_cancel     (mr_cancel),
      .o_refuse     (mr_refuse),
      .o_granted    (mr_granted),
      .o_mhold      (mhold),
      .o_mgo        (mgo),
      .o_tag        (mr_tag)
  );

  // SLOT RESERVATION
  ilc_seq_alloc #(
      .CHAN(CHAN)
  ) u_alloc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan_rst  (i_chan_rst),
      .i_phase     (phase),
      .i_job       (job),
      .i_next      (next),
      .i_rr_act    (rr_act),
      .i_aborting  (aborting),
      .i_hold_valid(hold_valid),
      .i_refused   (refused),
      .i_rr_pend   (rr_pend),
      .i_meta_job  (meta_job),
      .i_eng_run   (eng_run),
      .i_run_job   (run_job),
      .i_run_prog  (run_prog),
      .i_run_die   (run_die),
      .i_run_hot   (run_hot),
      .i_run_more  (run_more),
      .o_alloc_req (o_alloc_req),
      .o_alloc_ctx (o_alloc_ctx),
      .i_alloc_ack (i_alloc_ack),
      .o_hot       (alloc_hot),
      .o_ack       (alloc_ack)
  );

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
      if (run_reread) begin
        pend_slot_r <= rr[run_die].slot;
        pend_ctx_r  <= reread_ctx(rr[run_die], rr_idx[run_die]);
        pend_soft_r <= reread_tag(rr[run_die], rr_idx[run_die]);
        pend_xor_r  <= mr_act[run_die] ? mr_tag[run_die] : '0;
      end else begin
        pend_slot_r <= hold_slot[run_die];
        pend_ctx_r  <= make_ctx(job[run_die], CHAN_W'(CHAN), run_die, next[run_die]);
        pend_soft_r <= '0;
        pend_xor_r  <= '0;
      end
    end
  end

  assign pend_reread = pend_ctx_r.rkind != RK_NORMAL;

  // BANK LEASE
  ilc_seq_lease #(
      .CHAN(CHAN)
  ) u_lease (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chan_rst   (i_chan_rst),
      .i_lease_on   (i_lease_on),
      .i_lease_bank (i_lease_bank),
      .o_lease_ask  (o_lease_ask),
      .i_lease_grant(i_lease_grant),
      .o_bank_use   (o_bank_use),
      .o_mlast      (o_mlast),
      .i_want       (dout_want),
      .i_slot       (run_reread ? rr[run_die].slot : hold_slot[run_die]),
      .i_member     (run_reread && mr_act[run_die]),
      .i_issue      (dout_issue),
      .i_pend       (pend_valid_r),
      .i_pend_slot  (pend_slot_r),
      .i_pend_member(pend_xor_r.valid),
      .i_act        (act),
      .i_act_slot   (act_slot),
      .i_act_member (act_reread && mr_act[act_die]),
      .i_tail       (tail),
      .i_tail_slot  (tail_slot),
      .i_tail_member(tail_reread && mr_act[tail_die]),
      .i_member_eof (o_strm.valid && o_strm.eof && o_strm_xor.valid),
      .o_lease_ok   (lease_ok)
  );

  // STREAM
  ilc_seq_strm u_strm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_chan_rst),
      .i_step_take  (eng_take),
      .i_dout_take  (dout_take),
      .i_slot       (pend_slot_r),
      .i_ctx        (pend_ctx_r),
      .i_soft       (pend_soft_r),
      .i_xor        (pend_xor_r),
      .i_rd_valid   (i_rd_valid),
      .i_rd_nbytes  (i_rd_nbytes),
      .i_rd_data    (i_rd_data),
      .o_strm       (o_strm),
      .o_strm_ctx   (o_strm_ctx),
      .o_strm_soft  (o_strm_soft),
      .o_strm_xor   (o_strm_xor),
      .o_active     (act),
      .o_die        (act_die),
      .o_reread     (act_reread),
      .o_rel        (act_rel),
      .o_slot       (act_slot),
      .o_tail       (tail),
      .o_tail_die   (tail_die),
      .o_tail_reread(tail_reread),
      .o_tail_rel   (tail_rel),
      .o_tail_slot  (tail_slot)
  );

  // Sectors issued and not yet past eof, per die, oldest first for the cut.
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      strm_job[d] = (pend_valid_r && !pend_reread && int'(pend_ctx_r.die) == d)
                    || (act && !act_reread && int'(act_die) == d)
                    || (tail && !tail_reread && int'(tail_die) == d);
      strm_rr[d] = (pend_valid_r && pend_reread && int'(pend_ctx_r.die) == d)
                   || (act && act_reread && int'(act_die) == d)
                   || (tail && tail_reread && int'(tail_die) == d);
      if (tail && !tail_reread && int'(tail_die) == d) cut_rel[d] = tail_rel;
      else if (act && !act_reread && int'(act_die) == d) cut_rel[d] = act_rel;
      else cut_rel[d] = pend_ctx_r.rel;
    end
  end

  // ENDS AND FREES
  ilc_seq_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chan_rst     (i_chan_rst),
      .i_job          (job),
      .i_end_pend     (end_pend),
      .i_end_status   (end_status),
      .i_end_from     (end_from),
      .i_end_park     (end_park),
      .i_next         (next),
      .i_rr           (rr),
      .i_drop_pend    (drop_pend),
      .i_drop_status  (drop_status),
      .i_hold_drop    (hold_drop),
      .i_hold_slot    (hold_slot),
      .i_pend_cut     (pend_valid_r && !pend_reread),
      .i_pend_slot    (pend_slot_r),
      .i_act_cut      (act && !act_reread),
      .i_act_slot     (act_slot),
      .i_tail_cut     (tail && !tail_reread),
      .i_tail_slot    (tail_slot),
      .o_jobend_valid (o_jobend_valid),
      .i_jobend_ready (i_jobend_ready),
      .o_jobend       (o_jobend),
      .o_jobend_hot   (jobend_hot),
      .o_park_out     (park_out),
      .o_drop_valid   (o_rr_drop_valid),
      .i_drop_ready   (i_rr_drop_ready),
      .o_drop_slot    (o_rr_drop_slot),
      .o_drop_status  (o_rr_drop_status),
      .o_drop_hot     (drop_hot),
      .o_drop_busy_hot(drop_busy_hot),
      .o_free_valid   (o_free_valid),
      .o_free_slot    (o_free_slot),
      .o_free_hot     (free_hot)
  );

  // STATUS
  always_comb begin
    o_busy = eng_run;
    for (int d = 0; d < NDIE; d++) begin
      if (phase[d] == PH_SUSP) o_busy = 1'b1;
    end
  end

  assign o_rst_busy = |pass;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_JOBS-1:0] open_jobs_r;
  logic [NUM_SLOTS-1:0] job_slot_r;  // job slots reserved and not yet past eof or freed
  logic [NUM_SLOTS-1:0] rr_slot_r;  // re-read slots taken and not yet ended
  logic rr_last_eof;
  logic [SECLEN_W-1:0] pend_len;
  logic [15:0] dout_len_want;
  logic [SECLEN_W-1:0] sof_offset_want;
  logic strm_held;
  logic strm_soft_kind;

  // Job records of the dispatch and job-end checks
  logic jobend_take;
  logic [NUM_JOBS-1:0] parked_r;
  logic [NUM_JOBS-1:0][SECT_W-1:0] skip_r;
  logic [NUM_JOBS-1:0][COUNT_W-1:0] count_r;
  logic [NUM_JOBS-1:0][SECT_W-1:0] resume_r;

  assign jobend_take = o_jobend_valid && i_jobend_ready;
  assign rr_last_eof = o_strm.valid && o_strm.eof && o_strm_ctx.rkind inside {RK_RETRY, RK_CENTRE}
                       && !o_strm_xor.valid;
  assign pend_len = flash_bytes(pend_ctx_r.mode);
  assign dout_len_want = (pend_ctx_r.mode.kind == KIND_META) ? 16'(META_BYTES) : 16'(pend_len);
  assign sof_offset_want = (o_strm_ctx.mode.kind == KIND_META) ? code_bytes(o_strm_ctx.mode) : '0;
  assign strm_held = o_strm_xor.valid || ((o_strm_ctx.rkind == RK_NORMAL) ? job_slot_r[o_strm.slot]
                                                                          : rr_slot_r[o_strm.slot]);
  assign strm_soft_kind = o_strm_ctx.rkind inside {RK_SOFT, RK_CENTRE};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_jobs_r <= '0;
      parked_r    <= '0;
      job_slot_r  <= '0;
      rr_slot_r   <= '0;
    end else begin
      if (jobend_take) begin
        open_jobs_r[o_jobend.job] <= 1'b0;
        parked_r[o_jobend.job] <= o_jobend.park;
        resume_r[o_jobend.job] <= o_jobend.resume;
      end
      if (disp_take) begin
        open_jobs_r[i_disp.job] <= 1'b1;
        parked_r[i_disp.job] <= 1'b0;
        skip_r[i_disp.job] <= i_disp.skip;
        count_r[i_disp.job] <= i_disp.count;
      end
      if (o_strm.valid && o_strm.eof && o_strm_ctx.rkind == RK_NORMAL)
        job_slot_r[o_strm.slot] <= 1'b0;
      if (o_free_valid) job_slot_r[o_free_slot] <= 1'b0;
      if (alloc_ack && i_alloc_ok) job_slot_r[i_alloc_slot] <= 1'b1;
      if (rr_last_eof) rr_slot_r[o_strm.slot] <= 1'b0;
      if (o_rr_drop_valid && i_rr_drop_ready) rr_slot_r[o_rr_drop_slot] <= 1'b0;
      if (o_rr_take) rr_slot_r[i_rr.slot] <= 1'b1;
    end
  end

  a_disp_new_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disp_take |-> !open_jobs_r[i_disp.job])
  else $error("ilc_seq: job dispatched twice");
  a_disp_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      disp_take |-> COUNT_W'(i_disp.skip) < i_disp.count
      && (i_disp.skip == '0 || (parked_r[i_disp.job] && i_disp.skip == resume_r[i_disp.job])))
  else $error("ilc_seq: job dispatched with a skip other than its last resume");
  a_jobend_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jobend_take |-> open_jobs_r[o_jobend.job])
  else $error("ilc_seq: job end for a job that is not open");
  a_park_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jobend_take && o_jobend.park |-> o_jobend.status == ST_OK && o_jobend.unread == '0
      && o_jobend.resume >= skip_r[o_jobend.job] && COUNT_W'(o_jobend.resume) < count_r[o_jobend.job])
  else $error("ilc_seq: park event with a status, unread sectors or a resume outside the job");
  a_unread_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jobend_take && !o_jobend.park |-> (o_jobend.unread & low_mask(
      COUNT_W'(skip_r[o_jobend.job])
  )) == '0)
  else $error("ilc_seq: job end marks a sector below the skip as unread");
  a_dout_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      o_step_valid && o_step.op == STEP_DOUT |-> pend_valid_r)
  else $error("ilc_seq: data-out step without a held slot");
  a_issue_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dout_issue |-> (run_reread || hold_valid[run_die])
      && (!pend_valid_r || dout_take))
  else $error("ilc_seq: data-out issued without a reserved slot");
  a_dout_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      o_step_valid && o_step.op == STEP_DOUT |-> o_step.arg == dout_len_want)
  else $error("ilc_seq: data-out length is not the sector length");
  a_strm_sof_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      o_strm.valid && o_strm.sof |-> o_strm.offset == sof_offset_want)
  else $error("ilc_seq: sof beat not at the sector's first byte");
  a_take_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rr_take |-> o_rr_open[i_rr.ctx.die] && i_rr.ctx.chan == CHAN_W'(CHAN))
  else $error("ilc_seq: re-read taken for a die that is not open or another channel");
  a_take_new_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rr_take |-> !rr_slot_r[i_rr.slot] && !job_slot_r[i_rr.slot])
  else $error("ilc_seq: re-read taken for a slot with a re-read or a job sector open");
  a_drop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rr_drop_valid && i_rr_drop_ready |-> rr_slot_r[o_rr_drop_slot])
  else $error("ilc_seq: re-read dropped twice or never taken");
  a_strm_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst) o_strm.valid |-> strm_held)
  else $error("ilc_seq: stream into a slot that is not held for it");
  a_free_job_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> !rr_slot_r[o_free_slot])
  else $error("ilc_seq: re-read slot freed by the sequencer");
  a_xor_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      o_strm.valid && o_strm_xor.valid |-> o_strm_ctx.rkind == RK_RETRY && o_strm.slot == o_strm_xor.slot)
  else $error("ilc_seq: member stream without its read kind or into another slot");
  a_mr_granted_dout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      dout_issue && mr_act[run_die] |-> mr_granted[run_die])
  else $error("ilc_seq: member data-out issued without the accumulator");
  a_col_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rr_take && |mr_hot))
  else $error("ilc_seq: re-read and member read take the column unit in one cycle");
  a_soft_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      o_strm.valid |-> o_strm_soft.valid == strm_soft_kind)
  else $error("ilc_seq: soft tag does not match the read kind");
`endif

endmodule
