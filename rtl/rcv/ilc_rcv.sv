// Recovery controller: slot ownership, discard flags, the recovery steps and their waiting lists.
module ilc_rcv
  import ilc_pkg::*;
  import ilc_rcv_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,

  // QUEUE AND CHANNEL STATE
  input  logic [NUM_QUEUES-1:0]                   i_q_aborting,
  input  logic [NUM_CHAN-1:0]                     i_chan_rst,
  input  sect_ctx_t                               i_slot_ctx [NUM_SLOTS],
  input  logic [4:0]                              i_chase_share,
  input  logic [XSHARE_W-1:0]                     i_xor_share,
  input  logic [NUM_DIES-1:0]                     i_xor_group [NUM_XOR_GROUPS],

  // SYNDROME RESULTS AND WRITER FREES
  input  logic [NUM_CHAN-1:0]                     i_res_valid,
  input  synd_res_t                               i_res [NUM_CHAN],
  input  logic                                    i_wr_free_valid,
  input  logic [SLOT_W-1:0]                       i_wr_free_slot,
  output logic [NUM_SLOTS-1:0]                    o_discard,

  // DECODER POOL
  output logic [NUM_QUEUES-1:0]                   o_dec_req,
  output logic [SLOT_W-1:0]                       o_dec_slot [NUM_QUEUES],
  input  logic                                    i_dec_grant,
  input  logic [QUEUE_W-1:0]                      i_dec_grant_q,
  input  logic                                    i_dec_res_valid,
  output logic                                    o_dec_res_ready,
  input  dec_res_t                                i_dec_res,

  // RE-READS
  output logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  o_rr_pend,
  input  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  i_rr_open,
  output logic [NUM_CHAN-1:0]                     o_rr_valid,
  output reread_t                                 o_rr [NUM_CHAN],
  input  logic [NUM_CHAN-1:0]                     i_rr_take,
  input  logic [NUM_CHAN-1:0]                     i_rr_drop_valid,
  output logic [NUM_CHAN-1:0]                     o_rr_drop_ready,
  input  logic [SLOT_W-1:0]                       i_rr_drop_slot [NUM_CHAN],
  input  status_e                                 i_rr_drop_status [NUM_CHAN],

  // SOFT SLOTS
  output logic [NUM_QUEUES-1:0]                   o_ss_req,
  output logic [CHAN_W-1:0]                       o_ss_chan [NUM_QUEUES],
  input  logic                                    i_ss_grant,
  input  logic [QUEUE_W-1:0]                      i_ss_grant_q,
  input  logic [SOFT_W-1:0]                       i_ss_grant_slot,
  output logic                                    o_ss_free_valid,
  output logic [SOFT_W-1:0]                       o_ss_free_slot,

  // CHASE
  output logic [NUM_QUEUES-1:0]                   o_chase_req,
  output logic [SLOT_W-1:0]                       o_chase_slot [NUM_QUEUES],
  output logic [SOFT_W-1:0]                       o_chase_soft [NUM_QUEUES],
  input  logic                                    i_chase_grant,
  input  logic [QUEUE_W-1:0]                      i_chase_grant_q,
  input  logic                                    i_chase_done_valid,
  output logic                                    o_chase_done_ready,
  input  chase_res_t                              i_chase_done,

  // MAILBOX
  output logic [NUM_QUEUES-1:0]                   o_mw_req,
  output logic [SLOT_W-1:0]                       o_mw_slot [NUM_QUEUES],
  input  logic                                    i_mw_grant,
  input  logic [QUEUE_W-1:0]                      i_mw_grant_q,
  input  logic                                    i_mw_grant_ok,
  output logic                                    o_mev_valid,
  output mbx_ev_t                                 o_mev,
  input  logic                                    i_mdone_valid,
  output logic                                    o_mdone_ready,
  input  mbx_done_t                               i_mdone,

  // XOR REBUILD
  output logic [NUM_QUEUES-1:0]                   o_xw_req,
  output logic [SLOT_W-1:0]                       o_xw_slot [NUM_QUEUES],
  input  logic                                    i_xw_grant,
  input  logic [QUEUE_W-1:0]                      i_xw_grant_q,
  input  logic                                    i_xres_valid,
  output logic                                    o_xres_ready,
  input  xor_res_t                                i_xres,

  // WRITER LIST
  output logic                                    o_rec_valid,
  input  logic                                    i_rec_ready,
  output rec_t                                    o_rec,

  // SECTOR ENDS AND FREES
  output logic                                    o_send_valid,
  input  logic                                    i_send_ready,
  output sect_end_t                               o_send,
  output logic                                    o_free_valid,
  output logic [SLOT_W-1:0]                       o_free_slot,
  output logic                                    o_rcvmark_valid,
  output logic [SLOT_W-1:0]                       o_rcvmark_slot
);

  localparam int SEND_W = $bits(sect_end_t);
  localparam int MWQ_DEPTH = 2;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              ok;
  } mgrant_t;

  // SLOT TABLE
  rstate_e              state_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] discard_r;
  logic [NUM_SLOTS-1:0] dbl_r;
  logic [7:0]           rec_bits_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] rec_rcv_r;
  logic [NUM_SLOTS-1:0] rec_xor_r;
  step_e                step_r [NUM_SLOTS];
  logic [ROWSEL_W-1:0]  row_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] soft_r;
  logic [SOFT_W-1:0]    soft_slot_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] mbx_r;

  // LISTS
  logic [NUM_LISTS-1:0] list_pop;
  logic [NUM_LISTS-1:0] list_nonempty;
  logic [SLOT_W-1:0]    list_head [NUM_LISTS];
  logic [NUM_SLOTS-1:0] list_head_onehot [NUM_LISTS];
  logic [NUM_SLOTS-1:0] list_next_onehot [NUM_LISTS];
  logic [NUM_LISTS-1:0] list_last;
  logic [NUM_LISTS-1:0] head_disc;
  logic [NUM_LISTS-1:0] grant_pop;
  logic                 rec_pop;

  // RE-READ OFFERS
  logic [DIE_W-1:0]     rr_die [NUM_CHAN];
  logic [NUM_SLOTS-1:0] rr_offer_hot [NUM_CHAN];

  // POPS BY SLOT
  logic [NUM_SLOTS-1:0] dec_onehot;
  logic [NUM_SLOTS-1:0] ss_onehot;
  logic [NUM_SLOTS-1:0] chase_onehot;
  logic [NUM_SLOTS-1:0] take_onehot;
  logic [NUM_SLOTS-1:0] drop_onehot;
  logic [NUM_SLOTS-1:0] mw_onehot;
  logic [NUM_SLOTS-1:0] xor_onehot;

  logic [NUM_SLOTS-1:0] wait_onehot;
  logic [NUM_SLOTS-1:0] rec_onehot;

  // WRITER LIST HEAD
  logic                 rec_recovered;
  logic                 rec_rebuilt;
  logic [7:0]           rec_bits;

  // SOFT REQUEST CHANNELS
  logic [CHAN_W-1:0]    ss_chan_r [NUM_QUEUES];
  logic [CHAN_W-1:0]    ss_chan_nxt [NUM_QUEUES];
  logic [CHAN_W-1:0]    ss_next_chan [NUM_QUEUES];

  // MAILBOX GRANTS
  mgrant_t              mwq_in;
  mgrant_t              mwq_head;
  logic                 mwq_empty;
  logic                 mwq_full;
  logic                 mwq_pop;

  // SOFT AND CHASE GRANTS
  logic                 ss_grant_r;
  logic [QUEUE_W-1:0]   ss_grant_q_r;
  logic [SOFT_W-1:0]    ss_grant_slot_r;
  logic                 chase_grant_r;
  logic [QUEUE_W-1:0]   chase_grant_q_r;
  logic                 xw_grant_r;
  logic [QUEUE_W-1:0]   xw_grant_q_r;

  // REBUILD JOIN
  logic                 xor_on_r;               // XOR_SHARE above zero
  logic                 xor_on_prev_r;
  logic [NUM_DIES-1:0]  group_r [NUM_XOR_GROUPS];
  logic [NUM_DIES-1:0]  grouped_r;              // die of a group of two or more
  logic                 p2_join;

  // PICK STAGE
  logic                 pick_mgr;
  logic [NUM_LISTS-1:0] drop_first;
  logic                 drop_cancel;
  logic                 drop_pop;
  logic [LIST_W-1:0]    drop_l;

  // DECIDE STAGE
  logic                 p2_valid_r;
  event_e               p2_kind_r;
  logic [SLOT_W-1:0]    p2_slot_r;
  logic                 p2_zero_r;
  rkind_e               p2_rkind_r;
  logic                 p2_ok_r;
  logic [7:0]           p2_bits_r;
  status_e              p2_status_r;
  logic [SOFT_W-1:0]    p2_soft_r;
  mdn_e                 p2_mdn_r;
  sect_ctx_t            p2_ctx;
  logic                 p2_disc;
  logic                 p2_holds;
  step_e                p2_step;
  logic [ROWSEL_W-1:0]  p2_row;
  logic                 p2_dbl;
  logic                 p2_mbx;
  logic [SOFT_W-1:0]    p2_soft_slot;
  logic                 chase_on_r;             // CHASE_SHARE above zero

  // LIST STAGE
  logic                 p3_valid_r;
  logic [SLOT_W-1:0]    p3_slot_r;
  logic                 p3_push_r;
  logic [LIST_W-1:0]    p3_list_r;
  logic                 p3_end_r;
  sect_end_t            p3_send_r;
  rstate_e              p3_state_r;
  logic                 p3_mark_r;
  logic                 p3_release_r;
  logic [SOFT_W-1:0]    p3_release_slot_r;
  logic                 p3_step_we_r;
  step_e                p3_step_r;
  logic                 p3_row_we_r;
  logic [ROWSEL_W-1:0]  p3_row_r;
  logic                 p3_soft_set_r;
  logic [SOFT_W-1:0]    p3_soft_slot_r;
  logic                 p3_rec_rcv_r;
  logic                 p3_rec_xor_r;
  logic [7:0]           p3_bits_r;
  logic [CHAN_W-1:0]    p3_chan_r;
  logic                 p3_mev_r;
  mev_e                 p3_mev_kind_r;
  logic                 p3_mbx_we_r;
  logic                 p3_mbx_r;
  logic                 p3_push_nxt;
  logic [LIST_W-1:0]    p3_list_nxt;
  logic                 p3_end_nxt;
  sect_end_t            p3_send_nxt;
  rstate_e              p3_state_nxt;
  logic                 p3_mark_nxt;
  logic                 p3_release_nxt;
  logic                 p3_step_we_nxt;
  step_e                p3_step_nxt;
  logic                 p3_row_we_nxt;
  logic [ROWSEL_W-1:0]  p3_row_nxt;
  logic                 p3_soft_set_nxt;
  logic                 p3_rec_rcv_nxt;
  logic                 p3_rec_xor_nxt;
  logic [7:0]           p3_bits_nxt;
  logic                 p3_mev_nxt;
  mev_e                 p3_mev_kind_nxt;
  logic                 p3_mbx_we_nxt;
  logic                 p3_mbx_nxt;
  logic                 send_empty;
  logic                 send_full;
  logic [SEND_CNT_W-1:0] send_count;
  logic [SEND_W-1:0]    send_data;


  // HEAD FLAGS
  // Rebuild-wait heads are also dropped while XOR_SHARE is zero, and end
  // UNCORRECTABLE there.
  always_comb begin
    for (int l = 0; l < NUM_LISTS; l++) begin
      head_disc[l] = list_nonempty[l] && ((discard_r & list_head_onehot[l]) != '0);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_disc[LIST_XW+q] = list_nonempty[LIST_XW+q]
                             && (((discard_r & list_head_onehot[LIST_XW+q]) != '0) || !xor_on_r);
    end
  end

  // SOFT AND CHASE GRANTS
  // A soft or Chase grant is registered and pops its head in the next cycle,
  // which keeps the soft-slot allocator and Chase's queue pick off the list
  // heads. The queue's request is held low in that cycle, so the same head
  // is never granted twice.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ss_grant_r <= 1'b0;
      chase_grant_r <= 1'b0;
      xw_grant_r <= 1'b0;
    end else begin
      ss_grant_r <= i_ss_grant;
      chase_grant_r <= i_chase_grant;
      xw_grant_r <= i_xw_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    ss_grant_q_r <= i_ss_grant_q;
    ss_grant_slot_r <= i_ss_grant_slot;
    chase_grant_q_r <= i_chase_grant_q;
    xw_grant_q_r <= i_xw_grant_q;
  end

  // Lists popped by a grant this cycle. Re-read takes never meet a drop,
  // because only heads that are not discarded are offered.
  always_comb begin
    grant_pop = '0;
    if (i_dec_grant) grant_pop[LIST_W'(LIST_DEC) + LIST_W'(i_dec_grant_q)] = 1'b1;
    if (ss_grant_r) grant_pop[LIST_W'(LIST_SS) + LIST_W'(ss_grant_q_r)] = 1'b1;
    if (chase_grant_r) grant_pop[LIST_W'(LIST_CH) + LIST_W'(chase_grant_q_r)] = 1'b1;
    if (i_mw_grant) grant_pop[LIST_W'(LIST_MB) + LIST_W'(i_mw_grant_q)] = 1'b1;
    if (xw_grant_r) grant_pop[LIST_W'(LIST_XW) + LIST_W'(xw_grant_q_r)] = 1'b1;
  end

  // PICK
  ilc_rcv_pick u_pick (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_slot_ctx         (i_slot_ctx),
    .i_res_valid        (i_res_valid),
    .i_res              (i_res),
    .i_head_disc        (head_disc),
    .i_list_head        (list_head),
    .i_list_pop         (list_pop),
    .i_grant_pop        (grant_pop),
    .i_ss_grant         (ss_grant_r),
    .i_ss_grant_q       (ss_grant_q_r),
    .i_ss_grant_slot    (ss_grant_slot_r),
    .i_dec_res_valid    (i_dec_res_valid),
    .o_dec_res_ready    (o_dec_res_ready),
    .i_dec_res          (i_dec_res),
    .i_chase_done_valid (i_chase_done_valid),
    .o_chase_done_ready (o_chase_done_ready),
    .i_chase_done       (i_chase_done),
    .i_mwq_valid        (!mwq_empty),
    .o_mwq_pop          (pick_mgr),
    .i_mwq_slot         (mwq_head.slot),
    .i_mwq_ok           (mwq_head.ok),
    .i_mdone_valid      (i_mdone_valid),
    .o_mdone_ready      (o_mdone_ready),
    .i_mdone            (i_mdone),
    .i_rr_drop_valid    (i_rr_drop_valid),
    .o_rr_drop_ready    (o_rr_drop_ready),
    .i_rr_drop_slot     (i_rr_drop_slot),
    .i_rr_drop_status   (i_rr_drop_status),
    .i_xres_valid       (i_xres_valid),
    .o_xres_ready       (o_xres_ready),
    .i_xres             (i_xres),
    .i_send_count       (send_count),
    .i_p3_valid         (p3_valid_r),
    .i_p3_slot          (p3_slot_r),
    .o_drop_pop         (drop_pop),
    .o_drop_first       (drop_first),
    .o_drop_cancel      (drop_cancel),
    .o_drop_l           (drop_l),
    .o_p2_valid         (p2_valid_r),
    .o_p2_kind          (p2_kind_r),
    .o_p2_slot          (p2_slot_r),
    .o_p2_zero          (p2_zero_r),
    .o_p2_rkind         (p2_rkind_r),
    .o_p2_ok            (p2_ok_r),
    .o_p2_bits          (p2_bits_r),
    .o_p2_status        (p2_status_r),
    .o_p2_soft          (p2_soft_r),
    .o_p2_mdn           (p2_mdn_r)
  );

  assign mwq_pop = pick_mgr;


  // DECIDE
  // CHASE_SHARE is registered to keep the register's wires off the decision,
  // so a written value counts from the second cycle in which the register holds it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chase_on_r <= 1'b0;
    else chase_on_r <= i_chase_share != '0;
  end

  // REBUILD JOIN
  // XOR_SHARE is registered as ilc_xor registers it, so both see a zero in
  // the same cycles. The group test takes a copy of XOR_GROUP and then keeps
  // for every die whether its own group, without the dies of lower groups,
  // has two or more dies.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xor_on_r <= 1'b0;
      xor_on_prev_r <= 1'b0;
      grouped_r <= '0;
      for (int k = 0; k < NUM_XOR_GROUPS; k++) group_r[k] <= '0;
    end else begin
      xor_on_r <= i_xor_share != '0;
      xor_on_prev_r <= xor_on_r;
      group_r <= i_xor_group;
      grouped_r <= grouped_dies(group_r);
    end
  end

  assign p2_join = p2_ctx.mode.xor_en && grouped_r[{p2_ctx.chan, p2_ctx.die}] && xor_on_r;

  // A slot number past the slot table reads zeros.
  always_comb begin
    p2_ctx = '0;
    p2_disc = 1'b0;
    p2_holds = 1'b0;
    p2_step = STEP_HARD;
    p2_row = '0;
    p2_dbl = 1'b0;
    p2_mbx = 1'b0;
    p2_soft_slot = '0;
    if (32'(p2_slot_r) < NUM_SLOTS) begin
      p2_ctx = i_slot_ctx[p2_slot_r];
      p2_disc = discard_r[p2_slot_r];
      p2_holds = soft_r[p2_slot_r];
      p2_step = step_r[p2_slot_r];
      p2_row = row_r[p2_slot_r];
      p2_dbl = dbl_r[p2_slot_r];
      p2_mbx = mbx_r[p2_slot_r];
      p2_soft_slot = soft_slot_r[p2_slot_r];
    end
  end

  ilc_rcv_step u_step (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_valid       (p2_valid_r),
    .i_kind        (p2_kind_r),
    .i_zero        (p2_zero_r),
    .i_rkind       (p2_rkind_r),
    .i_ok          (p2_ok_r),
    .i_bits        (p2_bits_r),
    .i_status      (p2_status_r),
    .i_chase_on    (chase_on_r),
    .i_join        (p2_join),
    .i_mdn         (p2_mdn_r),
    .i_ctx         (p2_ctx),
    .i_disc        (p2_disc),
    .i_holds       (p2_holds),
    .i_step        (p2_step),
    .i_row         (p2_row),
    .i_dbl         (p2_dbl),
    .i_mbx         (p2_mbx),
    .o_push        (p3_push_nxt),
    .o_list        (p3_list_nxt),
    .o_end         (p3_end_nxt),
    .o_send        (p3_send_nxt),
    .o_state       (p3_state_nxt),
    .o_mark        (p3_mark_nxt),
    .o_release     (p3_release_nxt),
    .o_step_we     (p3_step_we_nxt),
    .o_step        (p3_step_nxt),
    .o_row_we      (p3_row_we_nxt),
    .o_row         (p3_row_nxt),
    .o_soft_set    (p3_soft_set_nxt),
    .o_rec_rcv     (p3_rec_rcv_nxt),
    .o_rec_xor     (p3_rec_xor_nxt),
    .o_bits        (p3_bits_nxt),
    .o_mev         (p3_mev_nxt),
    .o_mev_kind    (p3_mev_kind_nxt),
    .o_mbx_we      (p3_mbx_we_nxt),
    .o_mbx         (p3_mbx_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
      p3_push_r <= 1'b0;
      p3_end_r <= 1'b0;
      p3_mark_r <= 1'b0;
      p3_release_r <= 1'b0;
      p3_step_we_r <= 1'b0;
      p3_row_we_r <= 1'b0;
      p3_soft_set_r <= 1'b0;
      p3_mev_r <= 1'b0;
      p3_mbx_we_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
      p3_push_r <= p2_valid_r && p3_push_nxt;
      p3_end_r <= p2_valid_r && p3_end_nxt;
      p3_mark_r <= p2_valid_r && p3_mark_nxt;
      p3_release_r <= p2_valid_r && p3_release_nxt;
      p3_step_we_r <= p2_valid_r && p3_step_we_nxt;
      p3_row_we_r <= p2_valid_r && p3_row_we_nxt;
      p3_soft_set_r <= p2_valid_r && p3_soft_set_nxt;
      p3_mev_r <= p2_valid_r && p3_mev_nxt;
      p3_mbx_we_r <= p2_valid_r && p3_mbx_we_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_slot_r <= p2_slot_r;
      p3_list_r <= p3_list_nxt;
      p3_send_r <= p3_send_nxt;
      p3_state_r <= p3_state_nxt;
      p3_release_slot_r <= p2_soft_slot;
      p3_step_r <= p3_step_nxt;
      p3_row_r <= p3_row_nxt;
      p3_soft_slot_r <= p2_soft_r;
      p3_rec_rcv_r <= p3_rec_rcv_nxt;
      p3_rec_xor_r <= p3_rec_xor_nxt;
      p3_bits_r <= p3_bits_nxt;
      p3_chan_r <= p2_ctx.chan;
      p3_mev_kind_r <= p3_mev_kind_nxt;
      p3_mbx_r <= p3_mbx_nxt;
    end
  end

  // LISTS
  assign rec_pop = list_nonempty[LIST_WR] && i_rec_ready;

  always_comb begin
    // A cancelled drop pops the same head as its grant.
    list_pop = grant_pop;
    if (drop_pop) list_pop = list_pop | drop_first;
    list_pop[LIST_WR] = rec_pop;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_rr_take[c]) list_pop[die_list(CHAN_W'(c), rr_die[c])] = 1'b1;
    end
  end

  ilc_rcv_list #(
    .NUM_LISTS (NUM_LISTS)
  ) u_list (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_push_valid  (p3_push_r),
    .i_push_list   (p3_list_r),
    .i_push_slot   (p3_slot_r),
    .i_pop         (list_pop),
    .o_nonempty    (list_nonempty),
    .o_head        (list_head),
    .o_head_onehot (list_head_onehot),
    .o_next_onehot (list_next_onehot),
    .o_last        (list_last)
  );

  // DECODE REQUESTS
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_dec_req[q] = list_nonempty[LIST_DEC+q] && i_rst_n;
      o_dec_slot[q] = list_head[LIST_DEC+q];
    end
  end

  // SOFT-SLOT, CHASE AND MAILBOX REQUESTS
  // A discarded head is not shown, because the pick stage drops it.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_ss_req[q] = list_nonempty[LIST_SS+q] && !head_disc[LIST_SS+q]
                    && !(ss_grant_r && ss_grant_q_r == QUEUE_W'(q)) && i_rst_n;
      o_ss_chan[q] = ss_chan_r[q];
      o_chase_req[q] = list_nonempty[LIST_CH+q] && !head_disc[LIST_CH+q]
                       && !(chase_grant_r && chase_grant_q_r == QUEUE_W'(q)) && i_rst_n;
      o_chase_slot[q] = list_head[LIST_CH+q];
      o_chase_soft[q] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (list_head_onehot[LIST_CH+q][s]) o_chase_soft[q] = o_chase_soft[q] | soft_slot_r[s];
      end
      o_mw_req[q] = list_nonempty[LIST_MB+q] && !head_disc[LIST_MB+q] && !mwq_full && i_rst_n;
      o_mw_slot[q] = list_head[LIST_MB+q];
    end
  end

  // REBUILD REQUESTS
  // A head is offered only when XOR_SHARE was on in the cycle before as well,
  // because a flush chosen in that cycle may still pop it.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_xw_req[q] = list_nonempty[LIST_XW+q] && !head_disc[LIST_XW+q] && xor_on_prev_r
                    && !(xw_grant_r && xw_grant_q_r == QUEUE_W'(q)) && i_rst_n;
      o_xw_slot[q] = list_head[LIST_XW+q];
    end
  end

  // SOFT REQUEST CHANNELS
  // The channel of each soft-wait head is kept in flops, which takes the slot
  // table off the path from the request through the soft-slot grant to the
  // list pops. It is looked up for the entry behind the head before the pop
  // selects it.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic empty_after_pop;
      ss_next_chan[q] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (list_next_onehot[LIST_SS+q][s]) ss_next_chan[q] = ss_next_chan[q] | i_slot_ctx[s].chan;
      end
      empty_after_pop = list_pop[LIST_SS+q] ? list_last[LIST_SS+q] : !list_nonempty[LIST_SS+q];
      ss_chan_nxt[q] = ss_chan_r[q];
      if (p3_push_r && p3_list_r == LIST_W'(LIST_SS + q) && empty_after_pop) begin
        ss_chan_nxt[q] = p3_chan_r;
      end else if (list_pop[LIST_SS+q]) begin
        ss_chan_nxt[q] = ss_next_chan[q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) ss_chan_r[q] <= '0;
    end else begin
      ss_chan_r <= ss_chan_nxt;
    end
  end

  // MAILBOX GRANTS
  // A grant pops its head at once and waits here for the pipeline. The
  // requests are held low while the queue is full, because a grant cannot be
  // refused.
  always_comb begin
    mwq_in.slot = '0;
    mwq_in.ok = i_mw_grant_ok;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_mw_grant_q == QUEUE_W'(q)) mwq_in.slot = list_head[LIST_MB+q];
    end
  end

  ilc_fifo #(
    .WIDTH ($bits(mgrant_t)),
    .DEPTH (MWQ_DEPTH)
  ) u_mw_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_mw_grant),
    .i_data  (mwq_in),
    .o_full  (mwq_full),
    .i_pop   (mwq_pop),
    .o_data  (mwq_head),
    .o_empty (mwq_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_mev_valid = p3_mev_r && i_rst_n;
  assign o_mev.slot = p3_slot_r;
  assign o_mev.kind = p3_mev_kind_r;
  assign o_mev.soft_slot = p3_release_slot_r;

  // RE-READ OFFERS
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_rr
    localparam int BASE = LIST_RR + c * DIES_PER_CHAN;
    logic [SLOT_W-1:0]    head [DIES_PER_CHAN];
    logic [NUM_SLOTS-1:0] head_onehot [DIES_PER_CHAN];

    always_comb begin
      for (int d = 0; d < DIES_PER_CHAN; d++) begin
        head[d] = list_head[BASE+d];
        head_onehot[d] = list_head_onehot[BASE+d];
        o_rr_pend[c][d] = list_nonempty[BASE+d] && i_rst_n;
      end
    end

    ilc_rcv_rr u_rr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pend        (list_nonempty[BASE+:DIES_PER_CHAN]),
      .i_pop         (list_pop[BASE+:DIES_PER_CHAN]),
      .i_discard     (discard_r),
      .i_open        (i_rr_open[c]),
      .i_head        (head),
      .i_head_onehot (head_onehot),
      .i_slot_ctx    (i_slot_ctx),
      .i_soft        (soft_r),
      .i_row         (row_r),
      .i_soft_slot   (soft_slot_r),
      .o_valid       (o_rr_valid[c]),
      .o_rr          (o_rr[c]),
      .o_die         (rr_die[c]),
      .o_onehot      (rr_offer_hot[c]),
      .i_take        (i_rr_take[c])
    );
  end

  // WRITER LIST
  assign o_rec_valid = list_nonempty[LIST_WR] && i_rst_n;
  always_comb begin
    rec_recovered = 1'b0;
    rec_rebuilt = 1'b0;
    rec_bits = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (list_head_onehot[LIST_WR][s]) begin
        rec_recovered = rec_recovered | rec_rcv_r[s];
        rec_rebuilt = rec_rebuilt | rec_xor_r[s];
        rec_bits = rec_bits | rec_bits_r[s];
      end
    end
  end

  assign o_rec.slot = list_head[LIST_WR];
  assign o_rec.recovered = rec_recovered;
  assign o_rec.rebuilt = rec_rebuilt;
  assign o_rec.bits = rec_bits;

  // SECTOR ENDS
  ilc_fifo #(
    .WIDTH (SEND_W),
    .DEPTH (SEND_DEPTH)
  ) u_send_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (p3_end_r),
    .i_data  (p3_send_r),
    .o_full  (send_full),
    .i_pop   (o_send_valid && i_send_ready),
    .o_data  (send_data),
    .o_empty (send_empty),
    .o_count (send_count)
  );

  assign o_send_valid = !send_empty && i_rst_n;
  assign o_send = sect_end_t'(send_data);
  assign o_free_valid = p3_end_r && i_rst_n;
  assign o_free_slot = p3_slot_r;
  assign o_ss_free_valid = p3_release_r && i_rst_n;
  assign o_ss_free_slot = p3_release_slot_r;
  assign o_rcvmark_valid = p3_mark_r && i_rst_n;
  assign o_rcvmark_slot = p3_slot_r;

  // SLOT STATE AND DISCARD FLAGS
  // Heads are matched to slots through their decoded form.
  always_comb begin
    dec_onehot = '0;
    ss_onehot = '0;
    chase_onehot = '0;
    take_onehot = '0;
    drop_onehot = '0;
    mw_onehot = '0;
    xor_onehot = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_dec_grant && i_dec_grant_q == QUEUE_W'(q)) begin
        dec_onehot = dec_onehot | list_head_onehot[LIST_DEC+q];
      end
      if (ss_grant_r && ss_grant_q_r == QUEUE_W'(q)) begin
        ss_onehot = ss_onehot | list_head_onehot[LIST_SS+q];
      end
      if (chase_grant_r && chase_grant_q_r == QUEUE_W'(q)) begin
        chase_onehot = chase_onehot | list_head_onehot[LIST_CH+q];
      end
      if (i_mw_grant && i_mw_grant_q == QUEUE_W'(q)) begin
        mw_onehot = mw_onehot | list_head_onehot[LIST_MB+q];
      end
      if (xw_grant_r && xw_grant_q_r == QUEUE_W'(q)) begin
        xor_onehot = xor_onehot | list_head_onehot[LIST_XW+q];
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_rr_take[c]) take_onehot = take_onehot | rr_offer_hot[c];
    end
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (drop_pop && drop_first[l]) drop_onehot = drop_onehot | list_head_onehot[l];
    end
  end

  assign wait_onehot = drop_onehot | ss_onehot | mw_onehot;
  assign rec_onehot = rec_pop ? list_head_onehot[LIST_WR] : '0;

  ilc_rcv_slot u_slot (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_q_aborting   (i_q_aborting),
    .i_chan_rst     (i_chan_rst),
    .i_slot_ctx     (i_slot_ctx),
    .i_res_valid    (i_res_valid),
    .i_res          (i_res),
    .i_wr_free_valid(i_wr_free_valid),
    .i_wr_free_slot (i_wr_free_slot),
    .i_to_wait      (wait_onehot),
    .i_to_decode    (dec_onehot),
    .i_to_chase     (chase_onehot),
    .i_to_xor       (xor_onehot),
    .i_to_seq       (take_onehot),
    .i_to_writer    (rec_onehot),
    .i_p3_valid     (p3_valid_r),
    .i_p3_slot      (p3_slot_r),
    .i_p3_state     (p3_state_r),
    .i_p3_end       (p3_end_r),
    .i_p3_step_we   (p3_step_we_r),
    .i_p3_step      (p3_step_r),
    .i_p3_row_we    (p3_row_we_r),
    .i_p3_row       (p3_row_r),
    .i_p3_soft_set  (p3_soft_set_r),
    .i_p3_soft_slot (p3_soft_slot_r),
    .i_p3_release   (p3_release_r),
    .i_p3_rec_we    (p3_push_r && p3_list_r == LIST_W'(LIST_WR)),
    .i_p3_bits      (p3_bits_r),
    .i_p3_rec_rcv   (p3_rec_rcv_r),
    .i_p3_rec_xor   (p3_rec_xor_r),
    .i_p3_mbx_we    (p3_mbx_we_r),
    .i_p3_mbx       (p3_mbx_r),
    .o_state        (state_r),
    .o_discard      (discard_r),
    .o_dbl          (dbl_r),
    .o_step         (step_r),
    .o_row          (row_r),
    .o_soft         (soft_r),
    .o_soft_slot    (soft_slot_r),
    .o_mbx          (mbx_r),
    .o_rec_bits     (rec_bits_r),
    .o_rec_rcv      (rec_rcv_r),
    .o_rec_xor      (rec_xor_r)
  );


  assign o_discard = discard_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow of list membership and soft-slot ownership.
  logic [LIST_W-1:0]    chk_list_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] chk_listed_r;
  logic [NUM_SLOTS-1:0] chk_marked_r;
  logic [NUM_SOFT_SLOTS-1:0] chk_ss_held_r;
  logic [SLOT_W-1:0]    chk_ss_owner_r [NUM_SOFT_SLOTS];
  logic [NUM_SLOTS-1:0] chk_popped;
  int                   chk_len_r [NUM_LISTS];
  int                   chk_len_sum;
  int                   chk_listed_cnt;

  always_comb begin
    chk_popped = dec_onehot | ss_onehot | chase_onehot | take_onehot | drop_onehot | mw_onehot
                 | xor_onehot;
    if (rec_pop) chk_popped = chk_popped | list_head_onehot[LIST_WR];
    chk_len_sum = 0;
    for (int l = 0; l < NUM_LISTS; l++) chk_len_sum += chk_len_r[l];
    chk_listed_cnt = $countones(chk_listed_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_listed_r <= '0;
      chk_marked_r <= '0;
      chk_ss_held_r <= '0;
      for (int l = 0; l < NUM_LISTS; l++) chk_len_r[l] <= 0;
    end else begin
      for (int l = 0; l < NUM_LISTS; l++) begin
        chk_len_r[l] <= chk_len_r[l] - int'(list_pop[l])
                        + int'(p3_push_r && p3_list_r == LIST_W'(l));
      end
      chk_listed_r <= chk_listed_r & ~chk_popped;
      if (p3_push_r) begin
        chk_listed_r[p3_slot_r] <= 1'b1;
        chk_list_r[p3_slot_r] <= p3_list_r;
      end
      if (p3_mark_r) chk_marked_r[p3_slot_r] <= 1'b1;
      if (o_free_valid) chk_marked_r[o_free_slot] <= 1'b0;
      if (i_wr_free_valid) chk_marked_r[i_wr_free_slot] <= 1'b0;
      if (p3_release_r) chk_ss_held_r[p3_release_slot_r] <= 1'b0;
      if (p3_soft_set_r) begin
        chk_ss_held_r[p3_soft_slot_r] <= 1'b1;
        chk_ss_owner_r[p3_soft_slot_r] <= p3_slot_r;
      end
    end
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chk_res
    a_rr_drop_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rr_drop_valid[c] && o_rr_drop_ready[c]) |-> (state_r[i_rr_drop_slot[c]] == RS_SEQ))
      else $error("ilc_rcv: re-read drop of slot %0d that the sequencer does not hold", i_rr_drop_slot[c]);
    a_take_not_dropped: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rr_take[c] |-> !(drop_pop && drop_l == die_list(CHAN_W'(c), rr_die[c])))
      else $error("ilc_rcv: re-read take and drop of one head");
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_chk_ss_chan
    a_ss_chan: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_nonempty[LIST_SS+q] |-> (ss_chan_r[q] == i_slot_ctx[list_head[LIST_SS+q]].chan))
      else $error("ilc_rcv: soft request of queue %0d shows a stale channel", q);
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_chk_list
    a_head_listed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_nonempty[l] |-> (state_r[list_head[l]] == RS_LIST && chk_listed_r[list_head[l]]
                            && chk_list_r[list_head[l]] == LIST_W'(l)))
      else $error("ilc_rcv: head of list %0d is not listed there", l);
    a_len_empty: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_nonempty[l] == (chk_len_r[l] != 0))
      else $error("ilc_rcv: list %0d length disagrees", l);
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_chk_slot
    a_one_place: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[s] == RS_LIST) == chk_listed_r[s])
      else $error("ilc_rcv: slot %0d is in state %0d and listed %0b", s, state_r[s], chk_listed_r[s]);
    a_one_move: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({dec_onehot[s], ss_onehot[s], chase_onehot[s], take_onehot[s], mw_onehot[s],
                xor_onehot[s],
                drop_onehot[s] && !drop_cancel,
                rec_pop && list_head_onehot[LIST_WR][s], p3_valid_r && p3_slot_r == SLOT_W'(s),
                i_wr_free_valid && i_wr_free_slot == SLOT_W'(s)}))
      else $error("ilc_rcv: slot %0d moved twice in one cycle", s);
    a_mbx_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[s] == RS_MBX) |-> (!mbx_r[s] && !chk_listed_r[s] && chk_marked_r[s]))
      else $error("ilc_rcv: slot %0d with the mailbox is also flagged, listed or unmarked", s);
  end

  a_lengths: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chk_len_sum == chk_listed_cnt)
    else $error("ilc_rcv: %0d listed slots but lists hold %0d", chk_listed_cnt, chk_len_sum);
  a_push_unlisted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_push_r |-> ((state_r[p3_slot_r] inside {RS_WAIT, RS_DECODE, RS_CHASE, RS_MBX, RS_XOR})
                   && !chk_listed_r[p3_slot_r]))
    else $error("ilc_rcv: slot %0d pushed while already owned", p3_slot_r);
  a_dec_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_grant |-> list_nonempty[LIST_DEC+int'(i_dec_grant_q)])
    else $error("ilc_rcv: decode grant of queue %0d with an empty list", i_dec_grant_q);
  a_ss_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ss_grant |-> list_nonempty[LIST_SS+int'(i_ss_grant_q)])
    else $error("ilc_rcv: soft grant of queue %0d with an empty list", i_ss_grant_q);
  a_ss_grant_asked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ss_grant |-> o_ss_req[i_ss_grant_q])
    else $error("ilc_rcv: soft grant of queue %0d without a request", i_ss_grant_q);
  a_chase_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chase_grant |-> list_nonempty[LIST_CH+int'(i_chase_grant_q)])
    else $error("ilc_rcv: Chase grant of queue %0d with an empty list", i_chase_grant_q);
  a_chase_grant_asked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chase_grant |-> o_chase_req[i_chase_grant_q])
    else $error("ilc_rcv: Chase grant of queue %0d without a request", i_chase_grant_q);
  a_chase_pop_listed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chase_grant_r |-> list_nonempty[LIST_CH+int'(chase_grant_q_r)])
    else $error("ilc_rcv: Chase grant of queue %0d pops an empty list", chase_grant_q_r);
  a_mw_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mw_grant |-> o_mw_req[i_mw_grant_q])
    else $error("ilc_rcv: mailbox grant of queue %0d without a request", i_mw_grant_q);
  a_mdone_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mdone_valid && o_mdone_ready) |-> (state_r[i_mdone.slot] == RS_MBX))
    else $error("ilc_rcv: mailbox answer for slot %0d that the mailbox does not hold", i_mdone.slot);
  a_mev_release: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mev_valid && o_mev.kind == MEV_RELEASE)
    |-> (p3_end_r || (p3_push_r && (p3_list_r == LIST_W'(LIST_WR) || p3_list_r >= LIST_W'(LIST_XW)))))
    else $error("ilc_rcv: mailbox slot of slot %0d released while the sector goes on", o_mev.slot);
  a_ss_grant_unheld: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ss_grant |-> !chk_ss_held_r[i_ss_grant_slot])
    else $error("ilc_rcv: soft slot %0d granted while held", i_ss_grant_slot);
  a_ss_pop_listed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ss_grant_r |-> list_nonempty[LIST_SS+int'(ss_grant_q_r)])
    else $error("ilc_rcv: soft grant of queue %0d pops an empty list", ss_grant_q_r);
  a_ss_release_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_release_r |-> (chk_ss_held_r[p3_release_slot_r]
                      && chk_ss_owner_r[p3_release_slot_r] == p3_slot_r && soft_r[p3_slot_r]))
    else $error("ilc_rcv: soft slot %0d released by slot %0d that does not hold it",
                p3_release_slot_r, p3_slot_r);
  a_end_releases: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p3_end_r && soft_r[p3_slot_r]) |-> p3_release_r)
    else $error("ilc_rcv: slot %0d ended holding its soft slot", p3_slot_r);
  a_mark_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_mark_r |-> !chk_marked_r[p3_slot_r])
    else $error("ilc_rcv: slot %0d marked in recovery twice", p3_slot_r);
  a_dec_res_granted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec_res_valid && o_dec_res_ready) |-> (state_r[i_dec_res.slot] == RS_DECODE))
    else $error("ilc_rcv: decoder result for slot %0d that was not granted", i_dec_res.slot);
  a_chase_done_granted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_chase_done_valid && o_chase_done_ready) |-> (state_r[i_chase_done.slot] == RS_CHASE))
    else $error("ilc_rcv: Chase result for slot %0d that Chase does not hold", i_chase_done.slot);
  a_xw_grant_asked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_xw_grant |-> o_xw_req[i_xw_grant_q])
    else $error("ilc_rcv: rebuild grant of queue %0d without a request", i_xw_grant_q);
  a_xw_pop_listed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    xw_grant_r |-> list_nonempty[LIST_XW+int'(xw_grant_q_r)])
    else $error("ilc_rcv: rebuild grant of queue %0d pops an empty list", xw_grant_q_r);
  a_xres_granted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_xres_valid && o_xres_ready) |-> (state_r[i_xres.slot] == RS_XOR))
    else $error("ilc_rcv: rebuild result for slot %0d that the rebuild does not hold", i_xres.slot);
  a_send_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_end_r |-> !send_full)
    else $error("ilc_rcv: sector-end FIFO overflows");
  a_rec_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rec_valid && !i_rec_ready) |=> (o_rec_valid && $stable(o_rec)))
    else $error("ilc_rcv: writer list head changed while offered");
  a_send_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_send_valid && !i_send_ready) |=> (o_send_valid && $stable(o_send)))
    else $error("ilc_rcv: sector end changed while offered");

  // Indexes of the slot and list arrays
  a_rec_slot_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_nonempty[LIST_WR] |-> (int'(list_head[LIST_WR]) < NUM_SLOTS))
    else $error("ilc_rcv: writer list head %0d", list_head[LIST_WR]);
`endif

endmodule
