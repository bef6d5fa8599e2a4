// Sector-end checks of every slot of the recovery controller.
module tb_rcv_ends
  import ilc_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  sect_ctx_t             i_slot_ctx [NUM_SLOTS],
  input  logic [NUM_CHAN-1:0]   i_res_valid,
  input  synd_res_t             i_res [NUM_CHAN],
  input  logic                  o_rec_valid,
  input  logic                  i_rec_ready,
  input  rec_t                  o_rec,
  input  logic                  o_send_valid,
  input  logic                  i_send_ready,
  input  sect_end_t             o_send,
  input  logic                  o_free_valid,
  input  logic [SLOT_W-1:0]     o_free_slot,
  input  logic                  i_wr_free_valid,
  input  logic [SLOT_W-1:0]     i_wr_free_slot,
  input  logic                  p3_valid_r,
  input  logic [SLOT_W-1:0]     p3_slot_r,
  input  logic                  p3_push_r,
  input  logic [ilc_rcv_pkg::LIST_W-1:0] p3_list_r,
  input  logic                  p3_end_r,
  input  ilc_rcv_pkg::rstate_e  p3_state_r,
  input  logic                  p3_row_we_r,
  input  logic [ROWSEL_W-1:0]   p3_row_r,
  input  logic                  p3_soft_set_r
);

  // The bench's responders answer at random with no hard limit, so the
  // bounds here only catch a sector that is never ended. A sector may wait
  // behind every other slot for the slowest answer of the bench (3,000
  // cycles in mbx_slow).
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    ilc_rcv_ends #(
      .BOUND      (300000),
      .SEND_BOUND (2000)
    ) u_ends (
      .i_track (SLOT_W'(s)),
      .*
    );

    // Only the order of the steps is checked against the proof. The step
    // bound here catches a sector that stops, like the bounds above.
    ilc_rcv_steps #(
      .BOUND (300000)
    ) u_steps (
      .i_track (SLOT_W'(s)),
      .*
    );
  end

endmodule

bind ilc_rcv tb_rcv_ends u_tb_ends (.*);
