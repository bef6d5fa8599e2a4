// Proof harness of the recovery controller.
module ilc_rcv_formal
  import ilc_pkg::*;
(
  input logic                                    i_clk,
  input logic                                    i_rst_n,
  input logic [SLOT_W-1:0]                       i_track,
  input logic [NUM_QUEUES-1:0]                   i_q_aborting,
  input logic [NUM_CHAN-1:0]                     i_chan_rst,
  input sect_ctx_t [NUM_SLOTS-1:0]               i_slot_ctx_free,
  input logic [4:0]                              i_chase_share,
  input logic [NUM_CHAN-1:0]                     i_res_valid,
  input synd_res_t [NUM_CHAN-1:0]                i_res_free,
  input logic                                    i_wr_free_valid,
  input logic [SLOT_W-1:0]                       i_wr_free_slot,
  input logic                                    i_dec_grant,
  input logic [QUEUE_W-1:0]                      i_dec_grant_q,
  input logic                                    i_dec_res_valid,
  input dec_res_t                                i_dec_res,
  input logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  i_rr_open,
  input logic [NUM_CHAN-1:0]                     i_rr_take,
  input logic [NUM_CHAN-1:0]                     i_rr_drop_valid,
  input logic [NUM_CHAN-1:0][SLOT_W-1:0]         i_rr_drop_slot_free,
  input status_e [NUM_CHAN-1:0]                  i_rr_drop_status_free,
  input logic                                    i_ss_grant,
  input logic [QUEUE_W-1:0]                      i_ss_grant_q,
  input logic [SOFT_W-1:0]                       i_ss_grant_slot,
  input logic                                    i_chase_grant,
  input logic [QUEUE_W-1:0]                      i_chase_grant_q,
  input logic                                    i_chase_done_valid,
  input chase_res_t                              i_chase_done,
  input logic                                    i_mw_grant,
  input logic [QUEUE_W-1:0]                      i_mw_grant_q,
  input logic                                    i_mw_grant_ok,
  input logic                                    i_mdone_valid,
  input mbx_done_t                               i_mdone,
  input logic                                    i_rec_ready,
  input logic                                    i_send_ready
);

  // CONTROLLER PORTS
  sect_ctx_t                               i_slot_ctx [NUM_SLOTS];
  synd_res_t                               i_res [NUM_CHAN];
  logic [NUM_SLOTS-1:0]                    o_discard;
  logic [NUM_QUEUES-1:0]                   o_dec_req;
  logic [SLOT_W-1:0]                       o_dec_slot [NUM_QUEUES];
  logic                                    o_dec_res_ready;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  o_rr_pend;
  logic [NUM_CHAN-1:0]                     o_rr_valid;
  reread_t                                 o_rr [NUM_CHAN];
  logic [NUM_CHAN-1:0]                     o_rr_drop_ready;
  logic [SLOT_W-1:0]                       i_rr_drop_slot [NUM_CHAN];
  status_e                                 i_rr_drop_status [NUM_CHAN];
  logic [NUM_QUEUES-1:0]                   o_ss_req;
  logic [CHAN_W-1:0]                       o_ss_chan [NUM_QUEUES];
  logic                                    o_ss_free_valid;
  logic [SOFT_W-1:0]                       o_ss_free_slot;
  logic [NUM_QUEUES-1:0]                   o_chase_req;
  logic [SLOT_W-1:0]                       o_chase_slot [NUM_QUEUES];
  logic [SOFT_W-1:0]                       o_chase_soft [NUM_QUEUES];
  logic                                    o_chase_done_ready;
  logic [NUM_QUEUES-1:0]                   o_mw_req;
  logic [SLOT_W-1:0]                       o_mw_slot [NUM_QUEUES];
  logic                                    o_mev_valid;
  mbx_ev_t                                 o_mev;
  logic                                    o_mdone_ready;
  logic                                    o_rec_valid;
  rec_t                                    o_rec;
  logic                                    o_send_valid;
  sect_end_t                               o_send;
  logic                                    o_free_valid;
  logic [SLOT_W-1:0]                       o_free_slot;
  logic                                    o_rcvmark_valid;
  logic [SLOT_W-1:0]                       o_rcvmark_slot;

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) i_slot_ctx[k] = i_slot_ctx_free[k];
    for (int k = 0; k < NUM_CHAN; k++) i_res[k] = i_res_free[k];
    for (int k = 0; k < NUM_CHAN; k++) i_rr_drop_slot[k] = i_rr_drop_slot_free[k];
    for (int k = 0; k < NUM_CHAN; k++) i_rr_drop_status[k] = i_rr_drop_status_free[k];
  end

  // TRACKED SLOT
  logic [SLOT_W-1:0] track_r;
  logic              started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    track_r <= i_track;
    started_r <= 1'b1;
  end

  always_comb begin
    if (started_r) assume (i_track == track_r);
  end

`ifdef ILC_RCV_ONE_SECTOR
  // Only the tracked slot takes a sector, which keeps a whole recovery
  // within reach of the bounded run.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (started_r && i_res_valid[c] && i_res_free[c].rkind == RK_NORMAL) assume (i_res_free[c].slot == track_r);
    end
  end
`endif

  ilc_rcv u_dut (.*);

  // Only the bound needs bounded answers.
`ifdef ILC_RCV_PROVE_BOUND
  localparam bit BOUNDED = 1'b1;
`else
  localparam bit BOUNDED = 1'b0;
`endif

  ilc_rcv_env #(
    .K       (`ILC_RCV_K),
    .BOUNDED (BOUNDED)
  ) u_env (.*);

  ilc_rcv_reach u_reach (.*);

  ilc_rcv_ends #(
    .BOUND      (`ILC_RCV_BOUND),
    .SEND_BOUND (`ILC_RCV_SEND_BOUND)
  ) u_ends (.*);

endmodule
