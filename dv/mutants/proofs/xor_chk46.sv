// Gold and mutant rebuild units from one reset, with outputs and state compared.
module miter
  import ilc_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic         [XSHARE_W-1:0]   xor_share,
  input logic         [NUM_DIES-1:0]   xor_group    [NUM_XOR_GROUPS],
  input logic         [NUM_CHAN-1:0]   chan_reset,
  input sect_ctx_t                     slot_ctx     [NUM_SLOTS],
  input logic         [NUM_SLOTS-1:0]  discard,
  input logic         [NUM_QUEUES-1:0] xw_req,
  input logic         [SLOT_W-1:0]     xw_slot      [NUM_QUEUES],
  input logic         [NUM_CHAN-1:0]   ask_valid,
  input xor_ask_t                      ask          [NUM_CHAN],
  input logic         [NUM_CHAN-1:0]   mend_valid,
  input xor_mend_t                     mend         [NUM_CHAN],
  input logic         [NUM_CHAN-1:0]   msynd_valid,
  input xor_synd_t                     msynd        [NUM_CHAN],
  input logic                          mdec_grant,
  input logic                          mdec_res_valid,
  input xor_dec_res_t                  mdec_res,
  input logic                          chk_ready,
  input logic                          chk_res_valid,
  input xor_dec_res_t                  chk_res,
  input logic                          xres_ready,
  input logic         [NUM_CHAN-1:0]   lease_ask,
  input logic         [NUM_CHAN-1:0]   bank_use,
  input logic         [NUM_CHAN-1:0]   mlast
);

  // UNITS
  logic                g_xw_grant, m_xw_grant;
  logic [QUEUE_W-1:0]  g_xw_grant_q, m_xw_grant_q;
  logic [NUM_CHAN-1:0] g_mr_valid, m_mr_valid;
  xor_read_t           g_mr, m_mr;
  logic                g_cancel, m_cancel;
  logic [XNUM_W-1:0]   g_cancel_num, m_cancel_num;
  logic [NUM_CHAN-1:0] g_ask_ready, m_ask_ready;
  logic [NUM_CHAN-1:0] g_grant_valid, m_grant_valid;
  xor_grant_t          g_grant, m_grant;
  logic                g_mdec_req, m_mdec_req;
  xor_dec_t            g_mdec, m_mdec;
  logic                g_mdec_res_ready, m_mdec_res_ready;
  logic                g_chk_valid, m_chk_valid;
  xor_dec_t            g_chk, m_chk;
  logic                g_chk_res_ready, m_chk_res_ready;
  logic                g_xres_valid, m_xres_valid;
  xor_res_t            g_xres, m_xres;
  logic                g_lease_on, m_lease_on;
  logic [BANK_W-1:0]   g_lease_bank, m_lease_bank;
  logic [NUM_CHAN-1:0] g_lease_grant, m_lease_grant;
  xor_status_t         g_status, m_status;
  logic                g_count_valid, m_count_valid;
  logic [QUEUE_W-1:0]  g_count_queue, m_count_queue;
  logic                g_count_ok, m_count_ok;

  ilc_xor gold (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_xor_share     (xor_share),
    .i_xor_group     (xor_group),
    .i_chan_reset    (chan_reset),
    .i_slot_ctx      (slot_ctx),
    .i_discard       (discard),
    .i_xw_req        (xw_req),
    .i_xw_slot       (xw_slot),
    .o_xw_grant      (g_xw_grant),
    .o_xw_grant_q    (g_xw_grant_q),
    .o_mr_valid      (g_mr_valid),
    .o_mr            (g_mr),
    .o_cancel        (g_cancel),
    .o_cancel_num    (g_cancel_num),
    .i_ask_valid     (ask_valid),
    .o_ask_ready     (g_ask_ready),
    .i_ask           (ask),
    .o_grant_valid   (g_grant_valid),
    .o_grant         (g_grant),
    .i_mend_valid    (mend_valid),
    .i_mend          (mend),
    .i_msynd_valid   (msynd_valid),
    .i_msynd         (msynd),
    .o_mdec_req      (g_mdec_req),
    .o_mdec          (g_mdec),
    .i_mdec_grant    (mdec_grant),
    .i_mdec_res_valid(mdec_res_valid),
    .o_mdec_res_ready(g_mdec_res_ready),
    .i_mdec_res      (mdec_res),
    .o_chk_valid     (g_chk_valid),
    .i_chk_ready     (chk_ready),
    .o_chk           (g_chk),
    .i_chk_res_valid (chk_res_valid),
    .o_chk_res_ready (g_chk_res_ready),
    .i_chk_res       (chk_res),
    .o_xres_valid    (g_xres_valid),
    .i_xres_ready    (xres_ready),
    .o_xres          (g_xres),
    .o_lease_on      (g_lease_on),
    .o_lease_bank    (g_lease_bank),
    .i_lease_ask     (lease_ask),
    .o_lease_grant   (g_lease_grant),
    .i_bank_use      (bank_use),
    .i_mlast         (mlast),
    .o_status        (g_status),
    .o_count_valid   (g_count_valid),
    .o_count_queue   (g_count_queue),
    .o_count_ok      (g_count_ok)
  );

  ilc_xor_mut gate (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_xor_share     (xor_share),
    .i_xor_group     (xor_group),
    .i_chan_reset    (chan_reset),
    .i_slot_ctx      (slot_ctx),
    .i_discard       (discard),
    .i_xw_req        (xw_req),
    .i_xw_slot       (xw_slot),
    .o_xw_grant      (m_xw_grant),
    .o_xw_grant_q    (m_xw_grant_q),
    .o_mr_valid      (m_mr_valid),
    .o_mr            (m_mr),
    .o_cancel        (m_cancel),
    .o_cancel_num    (m_cancel_num),
    .i_ask_valid     (ask_valid),
    .o_ask_ready     (m_ask_ready),
    .i_ask           (ask),
    .o_grant_valid   (m_grant_valid),
    .o_grant         (m_grant),
    .i_mend_valid    (mend_valid),
    .i_mend          (mend),
    .i_msynd_valid   (msynd_valid),
    .i_msynd         (msynd),
    .o_mdec_req      (m_mdec_req),
    .o_mdec          (m_mdec),
    .i_mdec_grant    (mdec_grant),
    .i_mdec_res_valid(mdec_res_valid),
    .o_mdec_res_ready(m_mdec_res_ready),
    .i_mdec_res      (mdec_res),
    .o_chk_valid     (m_chk_valid),
    .i_chk_ready     (chk_ready),
    .o_chk           (m_chk),
    .i_chk_res_valid (chk_res_valid),
    .o_chk_res_ready (m_chk_res_ready),
    .i_chk_res       (chk_res),
    .o_xres_valid    (m_xres_valid),
    .i_xres_ready    (xres_ready),
    .o_xres          (m_xres),
    .o_lease_on      (m_lease_on),
    .o_lease_bank    (m_lease_bank),
    .i_lease_ask     (lease_ask),
    .o_lease_grant   (m_lease_grant),
    .i_bank_use      (bank_use),
    .i_mlast         (mlast),
    .o_status        (m_status),
    .o_count_valid   (m_count_valid),
    .o_count_queue   (m_count_queue),
    .o_count_ok      (m_count_ok)
  );

  // MATCHING OUTPUTS
  logic same_outputs;
  logic same_result;

  assign same_outputs = (g_xw_grant == m_xw_grant) && (g_xw_grant_q == m_xw_grant_q)
                        && (g_mr_valid == m_mr_valid) && (g_mr == m_mr)
                        && (g_cancel == m_cancel) && (g_cancel_num == m_cancel_num)
                        && (g_ask_ready == m_ask_ready) && (g_grant_valid == m_grant_valid)
                        && (g_grant == m_grant) && (g_mdec_req == m_mdec_req)
                        && (g_mdec == m_mdec) && (g_mdec_res_ready == m_mdec_res_ready)
                        && (g_chk_valid == m_chk_valid) && (g_chk == m_chk)
                        && (g_chk_res_ready == m_chk_res_ready)
                        && (g_xres_valid == m_xres_valid) && (g_xres.slot == m_xres.slot)
                        && (g_lease_on == m_lease_on) && (g_lease_bank == m_lease_bank)
                        && (g_lease_grant == m_lease_grant)
                        && (g_status == m_status) && (g_count_valid == m_count_valid)
                        && (g_count_queue == m_count_queue) && (g_count_ok == m_count_ok);

  // The result flag is compared while the result is offered.
  assign same_result = !g_xres_valid || (g_xres.ok == m_xres.ok);

  // MATCHING STATE
  logic same_regs;
  logic same_arrays;
  logic [NUM_XOR_GROUPS-1:0] same_group;
  logic [NUM_CHAN-1:0] same_chan;
  logic [NUM_DIES-1:0] same_askq;

  for (genvar k = 0; k < NUM_XOR_GROUPS; k++) begin : g_group
    assign same_group[k] = (gold.group_r[k] == gate.group_r[k]) && (gold.own_r[k] == gate.own_r[k]);
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
    assign same_chan[c] = (gold.mend_r[c] == gate.mend_r[c]) && (gold.msynd_r[c] == gate.msynd_r[c]);
  end

  for (genvar g = 0; g < NUM_DIES; g++) begin : g_askq
    assign same_askq[g] = (gold.askq_r[g] == gate.askq_r[g]);
  end

  assign same_arrays = (same_group == '1) && (same_chan == '1) && (same_askq == '1);

  assign same_regs = (gold.state_r == gate.state_r) && (gold.num_r == gate.num_r)
                     && (gold.slot_r == gate.slot_r) && (gold.queue_r == gate.queue_r)
                     && (gold.ptype_r == gate.ptype_r) && (gold.row_r == gate.row_r)
                     && (gold.sector_r == gate.sector_r) && (gold.mode_r == gate.mode_r)
                     && (gold.target_r == gate.target_r) && (gold.mask_r == gate.mask_r)
                     && (gold.members_r == gate.members_r) && (gold.grants_r == gate.grants_r)
                     && (gold.pend_r == gate.pend_r) && (gold.out_r == gate.out_r)
                     && (gold.asked_r == gate.asked_r) && (gold.cur_valid_r == gate.cur_valid_r)
                     && (gold.cur_gdie_r == gate.cur_gdie_r)
                     && (gold.cur_phase_r == gate.cur_phase_r) && (gold.drain_r == gate.drain_r)
                     && (gold.cause_r == gate.cause_r) && (gold.active_r == gate.active_r)
                     && (gold.share_r == gate.share_r) && (gold.chan_reset_r == gate.chan_reset_r)
                     && (gold.discard_r == gate.discard_r)
                     && (gold.mend_valid_r == gate.mend_valid_r)
                     && (gold.msynd_valid_r == gate.msynd_valid_r)
                     && (gold.mdec_res_valid_r == gate.mdec_res_valid_r)
                     && (gold.mdec_res_r == gate.mdec_res_r)
                     && (gold.chk_res_valid_r == gate.chk_res_valid_r)
                     && (gold.chk_res_r == gate.chk_res_r)
                     && (gold.take_after_r == gate.take_after_r)
                     && (gold.mr_valid_r == gate.mr_valid_r) && (gold.mr_r == gate.mr_r)
                     && (gold.ask_ready_r == gate.ask_ready_r)
                     && (gold.ask_after_r == gate.ask_after_r)
                     && (gold.ask_valid_r == gate.ask_valid_r)
                     && (gold.ask_gdie_r == gate.ask_gdie_r) && (gold.ask_num_r == gate.ask_num_r)
                     && (gold.askq_wr_r == gate.askq_wr_r) && (gold.askq_rd_r == gate.askq_rd_r)
                     && (gold.askq_cnt_r == gate.askq_cnt_r)
                     && (gold.grant_valid_r == gate.grant_valid_r)
                     && (gold.grant_r == gate.grant_r) && (gold.mdec_req_r == gate.mdec_req_r)
                     && (gold.chk_valid_r == gate.chk_valid_r)
                     && (gold.xres_valid_r == gate.xres_valid_r) && (gold.last_r == gate.last_r)
                     && (gold.count_valid_r == gate.count_valid_r)
                     && (gold.count_ok_r == gate.count_ok_r)
                     && (gold.status_busy_r == gate.status_busy_r)
                     && (gold.mpri_r == gate.mpri_r) && (gold.acc_out_r == gate.acc_out_r)
                     && (gold.lease_grant_r == gate.lease_grant_r) && (gold.use_r == gate.use_r)
                     && (gold.mlast_r == gate.mlast_r) && (gold.lease_bank_r == gate.lease_bank_r)
                     && (gold.lag_r == gate.lag_r) && same_arrays;

  // LEMMA
  // The mutant sets chk_ok_r at reset. Until the first take both copies stay idle with no
  // result offered, and the take clears the flag in both.
  localparam logic [2:0] XS_IDLE = 3'd0;  // state code of ilc_xor
  logic chk_ok;

  assign chk_ok = (gold.chk_ok_r == gate.chk_ok_r)
                  || ((gold.state_r == XS_IDLE) && !gold.xres_valid_r);

  // PROPERTIES
  // Both units power up in one state, which includes the flops without reset.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (same_regs && (gold.chk_ok_r == gate.chk_ok_r));
    end else begin
      a_outputs: assert (same_outputs);
      a_result: assert (same_result);
      a_regs: assert (same_regs);
      a_chk_ok: assert (chk_ok);
    end
  end

endmodule
