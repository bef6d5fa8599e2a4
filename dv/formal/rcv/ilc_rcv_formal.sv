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

  // XOR rebuild ports, tied off: no die is grouped and XOR_SHARE is zero
  logic [XSHARE_W-1:0]                     i_xor_share;
  logic [NUM_DIES-1:0]                     i_xor_group [NUM_XOR_GROUPS];
  logic [NUM_QUEUES-1:0]                   o_xw_req;
  logic [SLOT_W-1:0]                       o_xw_slot [NUM_QUEUES];
  logic                                    i_xw_grant;
  logic [QUEUE_W-1:0]                      i_xw_grant_q;
  logic                                    i_xres_valid;
  logic                                    o_xres_ready;
  xor_res_t                                i_xres;

  assign i_xor_share = '0;
  assign i_xor_group = '{default: '0};
  assign i_xw_grant = 1'b0;
  assign i_xw_grant_q = '0;
  assign i_xres_valid = 1'b0;
  assign i_xres = '0;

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

  // Only the bounds need bounded answers.
`ifdef ILC_RCV_PROVE_BOUND
  localparam bit BOUNDED = 1'b1;
`elsif ILC_RCV_PROVE_STEP
  localparam bit BOUNDED = 1'b1;
`elsif ILC_RCV_COVER_STEPS
  localparam bit BOUNDED = 1'b1;
`else
  localparam bit BOUNDED = 1'b0;
`endif

  ilc_rcv_env #(
    .K       (`ILC_RCV_K),
    .BOUNDED (BOUNDED)
  ) u_env (.*);

  ilc_rcv_reach u_reach (.*);

  // The step checker reads the list stage of the controller.
  ilc_rcv_steps #(
    .BOUND (`ILC_RCV_STEP_BOUND)
  ) u_steps (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_track        (i_track),
    .i_slot_ctx     (i_slot_ctx),
    .i_res_valid    (i_res_valid),
    .i_res          (i_res),
    .i_wr_free_valid(i_wr_free_valid),
    .i_wr_free_slot (i_wr_free_slot),
    .o_free_valid   (o_free_valid),
    .o_free_slot    (o_free_slot),
    .p3_valid_r     (u_dut.p3_valid_r),
    .p3_slot_r      (u_dut.p3_slot_r),
    .p3_push_r      (u_dut.p3_push_r),
    .p3_list_r      (u_dut.p3_list_r),
    .p3_end_r       (u_dut.p3_end_r),
    .p3_state_r     (u_dut.p3_state_r),
    .p3_row_we_r    (u_dut.p3_row_we_r),
    .p3_row_r       (u_dut.p3_row_r),
    .p3_soft_set_r  (u_dut.p3_soft_set_r)
  );

  ilc_rcv_ends #(
    .BOUND      (`ILC_RCV_BOUND),
    .SEND_BOUND (`ILC_RCV_SEND_BOUND)
  ) u_ends (.*);

`ifdef ILC_RCV_INV
  // INDUCTION INVARIANTS
  logic [SLOT_W-1:0]    inv_tail [ilc_rcv_pkg::NUM_LISTS];
  logic [2:0]           inv_res_count [NUM_CHAN];
  logic [1:0]           inv_res_wr [NUM_CHAN];
  logic [1:0]           inv_res_rd [NUM_CHAN];
  synd_res_t            inv_res_head [NUM_CHAN];
  logic [NUM_CHAN-1:0]  inv_rr_cand;
  logic [DIE_W-1:0]     inv_rr_cand_die [NUM_CHAN];
  logic [NUM_CHAN-1:0]  inv_rr_offer;
  logic [DIE_W-1:0]     inv_rr_die [NUM_CHAN];
  logic [NUM_SLOTS-1:0] inv_rr_onehot [NUM_CHAN];
  reread_t              inv_rr_data [NUM_CHAN];
  logic [2:0]           inv_own [NUM_SLOTS];

  assign inv_tail = u_dut.u_list.tail_r;
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_inv_chan
    assign inv_res_count[c] = u_dut.u_pick.g_res[c].u_res_fifo.count_r;
    assign inv_res_wr[c] = u_dut.u_pick.g_res[c].u_res_fifo.wr_ptr_r;
    assign inv_res_rd[c] = u_dut.u_pick.g_res[c].u_res_fifo.rd_ptr_r;
    assign inv_res_head[c] = u_dut.u_pick.res_head[c];
    assign inv_rr_cand[c] = u_dut.g_rr[c].u_rr.cand_r;
    assign inv_rr_cand_die[c] = u_dut.g_rr[c].u_rr.cand_die_r;
    assign inv_rr_offer[c] = u_dut.g_rr[c].u_rr.offer_r;
    assign inv_rr_die[c] = u_dut.g_rr[c].u_rr.die_r;
    assign inv_rr_onehot[c] = u_dut.g_rr[c].u_rr.onehot_r;
    assign inv_rr_data[c] = u_dut.g_rr[c].u_rr.rr_r;
  end
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_inv_slot
    assign inv_own[s] = u_env.own_r[s];
  end

  ilc_rcv_inv #(
    .PLACE (`ILC_RCV_PLACE),
    .BOUND (`ILC_RCV_STEP_BOUND)
  ) u_inv (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_started        (started_r),
    .i_track          (track_r),
    .i_slot_ctx       (i_slot_ctx),
    .state_r          (u_dut.state_r),
    .step_r           (u_dut.step_r),
    .row_r            (u_dut.row_r),
    .soft_r           (u_dut.soft_r),
    .mbx_r            (u_dut.mbx_r),
    .discard_r        (u_dut.discard_r),
    .list_nonempty    (u_dut.list_nonempty),
    .list_head        (u_dut.list_head),
    .list_tail        (inv_tail),
    .list_head_onehot (u_dut.list_head_onehot),
    .p2_valid_r       (u_dut.p2_valid_r),
    .p2_slot_r        (u_dut.p2_slot_r),
    .p2_kind_r        (u_dut.p2_kind_r),
    .p2_rkind_r       (u_dut.p2_rkind_r),
    .p2_mdn_r         (u_dut.p2_mdn_r),
    .p3_valid_r       (u_dut.p3_valid_r),
    .p3_slot_r        (u_dut.p3_slot_r),
    .ss_grant_r       (u_dut.ss_grant_r),
    .ss_grant_q_r     (u_dut.ss_grant_q_r),
    .chase_grant_r    (u_dut.chase_grant_r),
    .chase_grant_q_r  (u_dut.chase_grant_q_r),
    .ss_chan_r        (u_dut.ss_chan_r),
    .drop_any         (u_dut.u_pick.drop_any),
    .drop_first       (u_dut.u_pick.drop_first),
    .drop_l           (u_dut.u_pick.drop_l),
    .res_count        (inv_res_count),
    .res_wr           (inv_res_wr),
    .res_rd           (inv_res_rd),
    .res_head         (inv_res_head),
    .mwq_count        (u_dut.u_mw_fifo.count_r),
    .mwq_wr           (u_dut.u_mw_fifo.wr_ptr_r),
    .mwq_rd           (u_dut.u_mw_fifo.rd_ptr_r),
    .mwq_slot         (u_dut.mwq_head.slot),
    .send_count       (u_dut.u_send_fifo.count_r),
    .send_wr          (u_dut.u_send_fifo.wr_ptr_r),
    .send_rd          (u_dut.u_send_fifo.rd_ptr_r),
    .rr_cand          (inv_rr_cand),
    .rr_cand_die      (inv_rr_cand_die),
    .rr_offer         (inv_rr_offer),
    .rr_die           (inv_rr_die),
    .rr_onehot        (inv_rr_onehot),
    .rr_data          (inv_rr_data),
    .own_r            (inv_own),
    .env_soft_read_r  (u_env.soft_read_r),
    .env_mdn_soft_r   (u_env.mdn_soft_r),
    .env_dec_wait_r   (u_env.dec_wait_r),
    .env_dec_res_r    (u_env.dec_res_r),
    .env_chase_wait_r (u_env.chase_wait_r),
    .env_chase_done_r (u_env.chase_done_r),
    .env_mdone_wait_r (u_env.mdone_wait_r),
    .env_mdone_r      (u_env.mdone_r),
    .env_drop_wait_r  (u_env.drop_wait_r),
    .env_drop_slot_r  (u_env.drop_slot_r),
    .rank_r           (u_steps.rank_r),
    .age_r            (u_steps.age_r)
  );
`endif

endmodule
