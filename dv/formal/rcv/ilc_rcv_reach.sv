// Recovery steps taken by the sector in one slot of the recovery controller, for the reach runs.
module ilc_rcv_reach
  import ilc_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [SLOT_W-1:0]     i_track,
  input  sect_ctx_t             i_slot_ctx [NUM_SLOTS],
  input  logic [NUM_CHAN-1:0]   i_res_valid,
  input  synd_res_t             i_res [NUM_CHAN],
  input  logic                  i_chase_grant,
  input  logic [QUEUE_W-1:0]    i_chase_grant_q,
  input  logic [SLOT_W-1:0]     o_chase_slot [NUM_QUEUES],
  input  logic                  i_mw_grant,
  input  logic [QUEUE_W-1:0]    i_mw_grant_q,
  input  logic                  i_mw_grant_ok,
  input  logic [SLOT_W-1:0]     o_mw_slot [NUM_QUEUES],
  input  logic                  o_free_valid,
  input  logic [SLOT_W-1:0]     o_free_slot,
  input  logic                  o_rec_valid,
  input  logic                  i_rec_ready,
  input  rec_t                  o_rec
);

  // STEPS SINCE THE FIRST RESULT
  // Bits: retry result, centre read result, Chase grant, mailbox grant.
  logic       entry;
  logic       freed;
  logic       taken;
  logic [3:0] step_in;
  logic [3:0] steps_r;
  logic       held_r;

  always_comb begin
    entry = 1'b0;
    step_in = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_res_valid[c] && i_res[c].slot == i_track) begin
        if (i_res[c].rkind == RK_NORMAL) entry = 1'b1;
        if (i_res[c].rkind == RK_RETRY) step_in[0] = 1'b1;
        if (i_res[c].rkind == RK_CENTRE) step_in[1] = 1'b1;
      end
    end
    step_in[2] = i_chase_grant && o_chase_slot[i_chase_grant_q] == i_track;
    step_in[3] = i_mw_grant && i_mw_grant_ok && o_mw_slot[i_mw_grant_q] == i_track;
    freed = o_free_valid && o_free_slot == i_track;
    taken = o_rec_valid && i_rec_ready && o_rec.slot == i_track;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      steps_r <= '0;
    end else if (entry) begin
      held_r <= 1'b1;
      steps_r <= '0;
    end else begin
      if (freed || taken) held_r <= 1'b0;
      steps_r <= steps_r | step_in;
    end
  end

`ifdef ILC_RCV_REACH_STEPS
  // Fails once the sector has taken every step of ILC_RCV_REACH_STEPS and
  // is freed, so the trace's length is the depth of that path.
  a_reach: assert property (@(posedge i_clk)
    !i_rst_n || !(held_r && freed && (steps_r & 4'(`ILC_RCV_REACH_STEPS)) == 4'(`ILC_RCV_REACH_STEPS)));
`endif

endmodule
