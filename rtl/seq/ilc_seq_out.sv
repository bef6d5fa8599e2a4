// Job ends, re-read drops and slot frees of a channel sequencer.
module ilc_seq_out
  import ilc_pkg::*;
  import ilc_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst,

    // DIE STATE
    input disp_t                       i_job        [DIES_PER_CHAN],
    input logic    [DIES_PER_CHAN-1:0] i_end_pend,
    input status_e                     i_end_status [DIES_PER_CHAN],
    input logic    [      COUNT_W-1:0] i_end_from   [DIES_PER_CHAN],
    input logic    [DIES_PER_CHAN-1:0] i_end_park,
    input logic    [      COUNT_W-1:0] i_next       [DIES_PER_CHAN],
    input reread_t                     i_rr         [DIES_PER_CHAN],
    input logic    [DIES_PER_CHAN-1:0] i_drop_pend,
    input status_e                     i_drop_status[DIES_PER_CHAN],
    input logic    [DIES_PER_CHAN-1:0] i_hold_drop,
    input logic    [       SLOT_W-1:0] i_hold_slot  [DIES_PER_CHAN],

    // JOB SECTORS CUT BY A CHANNEL RESET
    input logic              i_pend_cut,
    input logic [SLOT_W-1:0] i_pend_slot,
    input logic              i_act_cut,
    input logic [SLOT_W-1:0] i_act_slot,
    input logic              i_tail_cut,
    input logic [SLOT_W-1:0] i_tail_slot,

    // JOB END
    output logic                        o_jobend_valid,
    input  logic                        i_jobend_ready,
    output jobend_t                     o_jobend,
    output logic    [DIES_PER_CHAN-1:0] o_jobend_hot,    // die whose end loads the output register
    output logic    [DIES_PER_CHAN-1:0] o_park_out,      // die whose park event is on the port

    // RE-READ DROP
    output logic o_drop_valid,
    input logic i_drop_ready,
    output logic [SLOT_W-1:0] o_drop_slot,
    output status_e o_drop_status,
    output logic [DIES_PER_CHAN-1:0] o_drop_hot,  // die whose drop loads the output register
    output logic    [DIES_PER_CHAN-1:0] o_drop_busy_hot,  // die whose drop waits in the output register

    // FREES
    output logic                     o_free_valid,
    output logic [       SLOT_W-1:0] o_free_slot,
    output logic [DIES_PER_CHAN-1:0] o_free_hot     // die whose held slot is freed
);

  localparam int NDIE = DIES_PER_CHAN;

  // JOB END
  logic                      jobend_valid_r;
  jobend_t                   jobend_r;
  logic    [       NDIE-1:0] jobend_after_r;  // dies after the last end loaded
  logic    [       NDIE-1:0] park_out_r;
  logic                      jobend_load;
  logic    [       NDIE-1:0] jobend_pick;
  jobend_t                   jobend_nxt;
  logic    [MAX_SECTORS-1:0] unread                                            [NDIE];
  status_e                   end_status                                        [NDIE];

  // DROP
  logic                      drop_valid_r;
  logic    [     SLOT_W-1:0] drop_slot_r;
  status_e                   drop_status_r;
  logic    [       NDIE-1:0] drop_after_r;  // dies after the last drop loaded
  logic    [       NDIE-1:0] drop_hot_r;
  logic                      drop_load;
  logic    [       NDIE-1:0] drop_pick;
  logic    [     SLOT_W-1:0] drop_slot_nxt;
  status_e                   drop_status_nxt;

  // FREES
  logic    [            2:0] cut_valid_r;
  logic    [     SLOT_W-1:0] cut_slot_r                                        [   3];
  logic                      free_valid_r;
  logic    [     SLOT_W-1:0] free_slot_r;
  logic    [     SLOT_W-1:0] hold_slot;
  logic    [            2:0] free_cut;
  logic                      free_hold;
  logic    [       NDIE-1:0] free_pick;

  // JOB END
  // The die is picked one-hot and steers AND-OR muxes, with the round-robin
  // pointer kept as the mask of the dies after the last pick.
  assign jobend_load  = (!jobend_valid_r || i_jobend_ready) && |i_end_pend;
  assign jobend_pick  = NDIE'(rr_onehot(RR_W'(i_end_pend), RR_W'(jobend_after_r)));
  assign o_jobend_hot = jobend_load ? jobend_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobend_valid_r <= 1'b0;
      jobend_after_r <= '1;
      park_out_r <= '0;
    end else if (jobend_load) begin
      jobend_valid_r <= 1'b1;
      jobend_after_r <= NDIE'(rr_after(RR_W'(jobend_pick)));
      park_out_r <= jobend_pick & i_end_park;
    end else if (i_jobend_ready) begin
      jobend_valid_r <= 1'b0;
      park_out_r <= '0;
    end
  end

  assign o_park_out = park_out_r;

  // Unread masks are formed for every die ahead of the choice of die. They
  // never reach below the job's skip, also for a channel reset in the first
  // cycle of a dispatch. A park event names the die's next sector and marks
  // nothing unread.
  always_comb begin
    jobend_nxt = '0;
    for (int d = 0; d < NDIE; d++) begin
      unread[d] = i_end_park[d] ? '0 :
          low_mask(i_job[d].count) & ~low_mask(i_end_from[d]) & ~low_mask(COUNT_W'(i_job[d].skip));
      end_status[d] = (unread[d] == '0) ? ST_OK : i_end_status[d];
      if (jobend_pick[d]) begin
        jobend_nxt.job = jobend_nxt.job | i_job[d].job;
        jobend_nxt.unread = jobend_nxt.unread | unread[d];
        jobend_nxt.status = status_e'(jobend_nxt.status | end_status[d]);
        jobend_nxt.park = jobend_nxt.park | i_end_park[d];
        if (i_end_park[d]) jobend_nxt.resume = jobend_nxt.resume | i_next[d][SECT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (jobend_load) jobend_r <= jobend_nxt;
  end

  assign o_jobend_valid = jobend_valid_r;
  assign o_jobend = jobend_r;

  // RE-READ DROP
  assign drop_load = (!drop_valid_r || i_drop_ready) && |i_drop_pend;
  assign drop_pick = NDIE'(rr_onehot(RR_W'(i_drop_pend), RR_W'(drop_after_r)));
  assign o_drop_hot = drop_load ? drop_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= 1'b0;
      drop_after_r <= '1;
      drop_hot_r   <= '0;
    end else if (drop_load) begin
      drop_valid_r <= 1'b1;
      drop_after_r <= NDIE'(rr_after(RR_W'(drop_pick)));
      drop_hot_r   <= drop_pick;
    end else if (i_drop_ready) begin
      drop_valid_r <= 1'b0;
      drop_hot_r   <= '0;
    end
  end

  always_comb begin
    drop_slot_nxt   = '0;
    drop_status_nxt = status_e'('0);
    for (int d = 0; d < NDIE; d++) begin
      if (drop_pick[d]) begin
        drop_slot_nxt   = drop_slot_nxt | i_rr[d].slot;
        drop_status_nxt = status_e'(drop_status_nxt | i_drop_status[d]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (drop_load) begin
      drop_slot_r   <= drop_slot_nxt;
      drop_status_r <= drop_status_nxt;
    end
  end

  assign o_drop_busy_hot = drop_hot_r;
  assign o_drop_valid = drop_valid_r;
  assign o_drop_slot = drop_slot_r;
  assign o_drop_status = drop_status_r;

  // SLOT FREES
  // Job slots cut at a channel reset go first, then slots held by dies whose
  // job is gone. Re-read slots belong to the recovery unit and are never
  // freed here.
  assign free_cut[0] = cut_valid_r[0];
  assign free_cut[1] = !cut_valid_r[0] && cut_valid_r[1];
  assign free_cut[2] = cut_valid_r[2:0] == 3'b100;
  assign free_hold = cut_valid_r == '0 && |i_hold_drop;
  assign free_pick = NDIE'(rr_onehot(RR_W'(i_hold_drop), '0));
  assign o_free_hot = free_hold ? free_pick : '0;

  always_comb begin
    hold_slot = '0;
    for (int d = 0; d < NDIE; d++) begin
      if (free_pick[d]) hold_slot = hold_slot | i_hold_slot[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_valid_r  <= '0;
      free_valid_r <= 1'b0;
    end else begin
      if (i_chan_rst && i_pend_cut) cut_valid_r[0] <= 1'b1;
      else if (free_cut[0]) cut_valid_r[0] <= 1'b0;
      if (i_chan_rst && i_act_cut) cut_valid_r[1] <= 1'b1;
      else if (free_cut[1]) cut_valid_r[1] <= 1'b0;
      if (i_chan_rst && i_tail_cut) cut_valid_r[2] <= 1'b1;
      else if (free_cut[2]) cut_valid_r[2] <= 1'b0;
      free_valid_r <= |free_cut || free_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chan_rst && i_pend_cut) cut_slot_r[0] <= i_pend_slot;
    if (i_chan_rst && i_act_cut) cut_slot_r[1] <= i_act_slot;
    if (i_chan_rst && i_tail_cut) cut_slot_r[2] <= i_tail_slot;
    if (free_cut[0]) free_slot_r <= cut_slot_r[0];
    else if (free_cut[1]) free_slot_r <= cut_slot_r[1];
    else if (free_cut[2]) free_slot_r <= cut_slot_r[2];
    else free_slot_r <= hold_slot;
  end

  assign o_free_valid = free_valid_r;
  assign o_free_slot  = free_slot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Last cycle's outputs, for the hold checks
  logic                                 jobend_wait_r;
  jobend_t                              jobend_q;
  logic                                 drop_wait_r;
  logic    [$bits(status_e)+SLOT_W-1:0] drop_word;
  logic    [$bits(status_e)+SLOT_W-1:0] drop_word_q;

  assign drop_word = {o_drop_slot, o_drop_status};

  always_ff @(posedge i_clk) begin
    jobend_wait_r <= i_rst_n && o_jobend_valid && !i_jobend_ready;
    jobend_q <= o_jobend;
    drop_wait_r <= i_rst_n && o_drop_valid && !i_drop_ready;
    drop_word_q <= drop_word;
  end

  a_jobend_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jobend_wait_r |-> o_jobend_valid && o_jobend == jobend_q)
  else $error("ilc_seq_out: job end changed before its handshake");
  a_drop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_wait_r |-> o_drop_valid && drop_word == drop_word_q)
  else $error("ilc_seq_out: re-read drop changed before its handshake");
  a_drop_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop_valid |-> o_drop_status inside {ST_CHANNEL_RESET, ST_ABORTED, ST_NAND_TIMEOUT})
  else $error("ilc_seq_out: re-read drop with another status");
`endif

endmodule
