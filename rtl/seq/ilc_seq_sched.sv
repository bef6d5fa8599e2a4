// Program scheduler of a channel sequencer: die choice, the running program's registers and its data-out decisions.
module ilc_seq_sched
  import ilc_pkg::*;
  import ilc_seq_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_chan_rst,
    input ucode_entry_t i_ucode_entry,

    // DIE STATE
    input prog_e                          i_prog      [DIES_PER_CHAN],
    input logic       [      UADDR_W-1:0] i_pc        [DIES_PER_CHAN],
    input disp_t                          i_job       [DIES_PER_CHAN],
    input logic       [     SECLEN_W-1:0] i_len       [DIES_PER_CHAN],
    input logic       [      COUNT_W-1:0] i_next      [DIES_PER_CHAN],
    input logic       [        COL_W-1:0] i_col       [DIES_PER_CHAN],
    input logic       [DIES_PER_CHAN-1:0] i_rr_act,
    input reread_t                        i_rr        [DIES_PER_CHAN],
    input logic       [        COL_W-1:0] i_rr_col    [DIES_PER_CHAN],
    input retry_row_t                     i_tgt_ofs   [DIES_PER_CHAN],
    input logic       [DIES_PER_CHAN-1:0] i_need_ofs,
    input logic       [DIES_PER_CHAN-1:0] i_aborting,
    input logic       [DIES_PER_CHAN-1:0] i_rr_pend,
    input logic       [DIES_PER_CHAN-1:0] i_meta_job,
    input logic       [DIES_PER_CHAN-1:0] i_hold_valid,
    input logic       [DIES_PER_CHAN-1:0] i_refused,

    // CANDIDATES
    input logic [DIES_PER_CHAN-1:0] i_cand_resume,
    input logic [DIES_PER_CHAN-1:0] i_cand_reset,
    input logic [DIES_PER_CHAN-1:0] i_cand_read,
    input logic [DIES_PER_CHAN-1:0] i_cand_dout,
    input logic [DIES_PER_CHAN-1:0] i_early_resume,  // R/B# high now, ready next cycle
    input logic [DIES_PER_CHAN-1:0] i_early_read,    // array read next cycle
    input logic [DIES_PER_CHAN-1:0] i_member,        // die holds a member read of the XOR rebuild

    // ENGINE
    input logic i_eng_run,
    input logic i_eng_dout_at,
    input logic i_eng_dout_free,
    input logic i_lease_ok,  // the sector at the data-out step needs no lease or holds one

    // PROGRAM START
    output logic                      o_start,
    output logic  [        DIE_W-1:0] o_start_die,
    output logic  [DIES_PER_CHAN-1:0] o_start_hot,   // as o_start, also in a channel reset
    output prog_e                     o_start_prog,
    output logic  [      UADDR_W-1:0] o_start_pc,

    // RUNNING PROGRAM
    output logic       [        DIE_W-1:0] o_run_die,
    output logic       [DIES_PER_CHAN-1:0] o_run_hot,
    output prog_e                          o_run_prog,
    output logic                           o_run_reread,
    output logic                           o_run_started,   // first cycle after a start
    output logic       [        COL_W-1:0] o_run_col,
    output logic       [        ROW_W-1:0] o_run_row,
    output retry_row_t                     o_run_ofs,
    output logic       [     SECLEN_W-1:0] o_run_dout_len,
    output logic                           o_run_once,
    output logic                           o_run_issued,
    output logic                           o_run_loop,
    output logic                           o_run_more,
    output logic                           o_run_job,

    // DATA-OUT DECISIONS
    output logic [COL_W-1:0] o_col_step,
    output logic             o_dout_want,  // a sector would issue but for its lease
    output logic             o_dout_issue,
    output logic             o_dout_skip,
    output logic             o_stop_abort,
    output logic             o_stop_park
);

  localparam int NDIE = DIES_PER_CHAN;

  // CANDIDATES
  logic       [    NDIE-1:0] cand;
  pick_e                     cand_kind;
  logic       [SECLEN_W-1:0] die_dout_len                                [NDIE];
  logic       [    NDIE-1:0] chosen;
  logic       [    NDIE-1:0] after_r;  // dies after the last one started

  // PICK REGISTER
  logic                      pick_valid_r;
  logic       [   DIE_W-1:0] pick_die_r;
  logic       [    NDIE-1:0] pick_hot_r;
  pick_e                     pick_kind_r;
  logic       [    NDIE-1:0] live;
  logic                      pick_live;
  logic                      load_run;

  // RUNNING PROGRAM
  logic       [   DIE_W-1:0] run_die_r;
  logic       [    NDIE-1:0] run_hot_r;
  prog_e                     run_prog_r;
  logic                      run_reread_r;
  logic                      run_started_r;
  logic       [   COL_W-1:0] run_col_r;
  logic       [   ROW_W-1:0] run_row_r;
  retry_row_t                run_ofs_r;
  logic       [SECLEN_W-1:0] run_len_r;
  logic       [SECLEN_W-1:0] run_dout_len_r;
  logic                      run_once_r;
  logic                      run_issued_r;
  logic       [ COUNT_W-1:0] run_left_r;  // job sectors still to issue
  logic                      run_resumed_r;
  logic                      run_aborting;
  logic                      run_hold;
  logic                      run_refused;
  logic                      run_rr_pend;
  logic                      park_now;
  logic                      issue_ok;

  // EARLY CANDIDATES
  // The pick looks a cycle ahead where the next state is already known: a
  // resumed array read or set offset has only its END left, and a
  // metadata-only job that has sent its sector runs its data-out again.
  logic                      next_read;
  logic                      next_dout;
  logic       [    NDIE-1:0] early_read;
  logic       [    NDIE-1:0] early_dout;

  assign next_read = i_eng_run && run_resumed_r && run_prog_r == PG_SETOFS;
  assign next_dout = i_eng_run && ((run_resumed_r && run_prog_r == PG_READ) || o_run_loop);

  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      early_read[d] = i_early_read[d] || (next_read && run_hot_r[d]);
      early_dout[d] = i_cand_dout[d] || (next_dout && run_hot_r[d]);
    end
  end

  // PRIORITY
  // Resumes and resets first, then array reads, which are short, ahead of
  // data-outs, so more dies have their tR running while the bus streams. A
  // member read that holds the accumulator streams its one sector ahead of
  // job data-outs, because the whole rebuild waits on it.
  always_comb begin
    if (|i_early_resume) begin
      cand = i_early_resume;
      cand_kind = PK_RESUME;
    end else if (|i_cand_reset) begin
      cand = i_cand_reset;
      cand_kind = PK_RESET;
    end else if (|early_read) begin
      cand = early_read;
      cand_kind = PK_READ;
    end else if (|(early_dout & i_member)) begin
      cand = early_dout & i_member;
      cand_kind = PK_DOUT;
    end else begin
      cand = early_dout;
      cand_kind = PK_DOUT;
    end
  end

  assign chosen = NDIE'(rr_onehot(RR_W'(cand), RR_W'(after_r)));

  // The data-out length of each die follows from its own state, ahead of
  // the choice of die.
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      if (i_rr_act[d]) die_dout_len[d] = flash_bytes(i_rr[d].ctx.mode);
      else if (i_meta_job[d]) die_dout_len[d] = SECLEN_W'(META_BYTES);
      else die_dout_len[d] = i_len[d];
    end
  end

  // PICK REGISTER
  // The die and the kind of its program are picked a cycle ahead of the
  // start, so the start and the run registers see only a registered die,
  // both as a number and one-hot. The start checks that the die is a
  // candidate of that kind by then and takes the program from the die's
  // state of that cycle. A pick that went stale or guessed wrong costs one
  // cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_die_r   <= '0;
      pick_hot_r   <= '0;
      pick_kind_r  <= PK_RESET;
    end else begin
      pick_valid_r <= |cand;
      pick_die_r   <= die_index(chosen);
      pick_hot_r   <= chosen;
      pick_kind_r  <= cand_kind;
    end
  end

  // PROGRAM START
  always_comb begin
    case (pick_kind_r)
      PK_RESUME: begin
        live = i_cand_resume;
        o_start_prog = i_prog[pick_die_r];
        o_start_pc = i_pc[pick_die_r];
      end
      PK_RESET: begin
        live = i_cand_reset;
        o_start_prog = PG_RESET;
        o_start_pc = i_ucode_entry.reset;
      end
      PK_READ: begin
        live = i_cand_read;
        o_start_prog = i_need_ofs[pick_die_r] ? PG_SETOFS : PG_READ;
        o_start_pc = i_need_ofs[pick_die_r] ? i_ucode_entry.set_offset : i_ucode_entry.read;
      end
      default: begin
        live = i_cand_dout;
        o_start_prog = PG_DOUT;
        o_start_pc = i_ucode_entry.dout;
      end
    endcase
  end

  assign pick_live = |(live & pick_hot_r);
  assign load_run = !i_eng_run && pick_valid_r && pick_live;
  assign o_start = load_run && !i_chan_rst;
  assign o_start_die = pick_die_r;
  // The die state takes the start without the channel reset, whose own rule
  // overrides it there, to keep the reset input off the start's path.
  assign o_start_hot = load_run ? pick_hot_r : '0;

  // RUNNING PROGRAM
  // The run registers load whenever the engine is free with a live pick, so
  // the channel reset input stays off their enables; a load that starts
  // nothing is harmless because every use waits for the engine to run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '1;
      run_die_r <= '0;
      run_hot_r <= NDIE'(1'b1);
      run_prog_r <= PG_RESET;
      run_reread_r <= 1'b0;
      run_started_r <= 1'b0;
      run_resumed_r <= 1'b0;
    end else begin
      run_started_r <= o_start;
      if (o_start) after_r <= NDIE'(rr_after(RR_W'(pick_hot_r)));
      if (load_run) begin
        run_die_r <= pick_die_r;
        run_hot_r <= pick_hot_r;
        run_prog_r <= o_start_prog;
        run_reread_r <= i_rr_act[pick_die_r];
        run_resumed_r <= pick_kind_r == PK_RESUME;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_run) begin
      run_col_r <= i_rr_act[pick_die_r] ? i_rr_col[pick_die_r] : i_col[pick_die_r];
      run_row_r <= i_rr_act[pick_die_r] ? i_rr[pick_die_r].ctx.row : i_job[pick_die_r].row;
      run_len_r <= i_len[pick_die_r];
      run_dout_len_r <= die_dout_len[pick_die_r];
      run_once_r <= i_rr_act[pick_die_r] || i_meta_job[pick_die_r];
      run_left_r <= i_job[pick_die_r].count - i_next[pick_die_r];
    end else if (o_dout_issue) begin
      run_col_r  <= o_col_step;
      run_left_r <= run_left_r - COUNT_W'(1'b1);
    end
  end

  // The offsets are needed only by the DIN steps, several cycles after the
  // start, so they are taken from the running die's target a cycle late.
  always_ff @(posedge i_clk) begin
    if (run_started_r) run_ofs_r <= i_tgt_ofs[run_die_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_issued_r <= 1'b0;
    end else if (load_run) begin
      run_issued_r <= 1'b0;
    end else if (o_dout_issue) begin
      run_issued_r <= 1'b1;
    end
  end

  // A metadata-only job runs the data-out program once per sector.
  assign o_run_loop = run_once_r && run_issued_r && o_run_more;

  assign o_run_die = run_die_r;
  assign o_run_hot = run_hot_r;
  assign o_run_prog = run_prog_r;
  assign o_run_reread = run_reread_r;
  assign o_run_started = run_started_r;
  assign o_run_col = run_col_r;
  assign o_run_row = run_row_r;
  assign o_run_ofs = run_ofs_r;
  assign o_run_dout_len = run_dout_len_r;
  assign o_run_once = run_once_r;
  assign o_run_issued = run_issued_r;

  // DATA-OUT DECISIONS
  // Each sector of a job is a boundary: abort first, then a refused slot
  // hands the job back or a waiting re-read parks it. A re-read sends its
  // one sector into the slot it already holds.
  assign run_aborting = |(i_aborting & run_hot_r);
  assign run_hold = |(i_hold_valid & run_hot_r);
  assign run_refused = |(i_refused & run_hot_r);
  assign run_rr_pend = |(i_rr_pend & run_hot_r);

  assign o_run_job = !run_reread_r;
  assign o_run_more = run_reread_r ? !run_issued_r : run_left_r != '0;
  assign o_dout_skip = i_eng_dout_at && !o_run_more;
  assign o_stop_abort = i_eng_dout_at && o_run_more && o_run_job && run_aborting;
  assign park_now = (!run_hold && run_refused) || (run_rr_pend && !run_once_r);
  assign o_stop_park = i_eng_dout_at && o_run_more && o_run_job && !run_aborting && park_now;
  assign issue_ok = !run_aborting && run_hold && (!run_rr_pend || run_once_r);
  assign o_dout_want = i_eng_dout_at && o_run_more && (run_reread_r || issue_ok);
  assign o_dout_issue = i_eng_dout_free && o_run_more && (run_reread_r || issue_ok) && i_lease_ok;
  assign o_col_step = run_col_r + COL_W'(run_len_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> !i_eng_run)
  else $error("ilc_seq_sched: start while the engine runs");
  a_run_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eng_run && run_prog_r == PG_DOUT && !run_reread_r
      |-> o_run_more == (i_next[run_die_r] < i_job[run_die_r].count))
  else $error("ilc_seq_sched: sectors left of the running job out of step with the die's count");
  a_run_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_hot_r == NDIE'(1) << run_die_r)
  else $error("ilc_seq_sched: one-hot running die out of step with its number");
  a_dout_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_dout_issue, o_dout_skip, o_stop_abort, o_stop_park}
  ))
  else $error("ilc_seq_sched: conflicting data-out decisions");
`endif

endmodule
