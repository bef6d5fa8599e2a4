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

  localparam int RES_DEPTH = 4;
  localparam int SEND_DEPTH = 4;
  localparam int RES_W = $bits(synd_res_t);
  localparam int SEND_W = $bits(sect_end_t);
  localparam int SEND_CNT_W = $clog2(SEND_DEPTH + 1);
  localparam int MWQ_DEPTH = 2;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              ok;
  } mgrant_t;

  // SLOT STATE
  rstate_e              state_r [NUM_SLOTS];
  rstate_e              state_nxt [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] discard_r;
  logic [NUM_SLOTS-1:0] discard_nxt;
  logic [NUM_SLOTS-1:0] dbl_r;
  logic [7:0]           rec_bits_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] rec_rcv_r;                      // delivered after more than hard decode
  step_e                step_r [NUM_SLOTS];
  logic [ROWSEL_W-1:0]  row_r [NUM_SLOTS];               // retry row of the last read
  logic [NUM_SLOTS-1:0] soft_r;                         // holds a soft slot
  logic [SOFT_W-1:0]    soft_slot_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] mbx_r;                          // holds a mailbox slot, fill not yet handed over

  // ARRIVALS
  logic [NUM_CHAN-1:0]  arr_pass;
  logic [NUM_CHAN-1:0]  res_push;
  logic [NUM_CHAN-1:0]  res_empty;
  logic [NUM_CHAN-1:0]  res_pop;
  synd_res_t            res_head [NUM_CHAN];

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
  logic [NUM_SLOTS-1:0] rr_onehot [NUM_CHAN];

  // POPS BY SLOT
  logic [NUM_SLOTS-1:0] dec_onehot;
  logic [NUM_SLOTS-1:0] ss_onehot;
  logic [NUM_SLOTS-1:0] chase_onehot;
  logic [NUM_SLOTS-1:0] take_onehot;
  logic [NUM_SLOTS-1:0] drop_onehot;
  logic [NUM_SLOTS-1:0] mw_onehot;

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

  // PICK STAGE
  logic                 send_room;
  logic                 avail;
  logic                 pick_soft;
  logic                 pick_dec;
  logic                 pick_chase;
  logic                 pick_mgr;
  logic                 pick_mdn;
  logic [NUM_CHAN-1:0]  rrd_ok;
  logic                 pick_rrd;
  logic [CHAN_W-1:0]    rrd_c;
  logic [NUM_LISTS-1:0] drop_ok;
  logic [NUM_LISTS-1:0] drop_next;
  logic                 drop_next_any;
  logic [LIST_W-1:0]    drop_next_l;
  logic [NUM_LISTS-1:0] drop_first;                     // registered candidate
  logic                 drop_any;
  logic                 drop_cancel;
  logic                 drop_pop;
  logic                 pick_drop;
  logic [LIST_W-1:0]    drop_l;
  logic [NUM_CHAN-1:0]  res_ok;
  logic                 pick_res;
  logic [CHAN_W-1:0]    res_c;
  logic                 pick;
  event_e               pick_kind;
  logic [SLOT_W-1:0]    pick_slot;
  logic                 pick_ok;
  logic [7:0]           pick_bits;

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
  logic [7:0]           p3_bits_nxt;
  logic                 p3_mev_nxt;
  mev_e                 p3_mev_kind_nxt;
  logic                 p3_mbx_we_nxt;
  logic                 p3_mbx_nxt;

  logic [$clog2(RES_DEPTH+1)-1:0] res_count [NUM_CHAN];
  logic                 send_empty;
  logic                 send_full;
  logic [SEND_CNT_W-1:0] send_count;
  logic [SEND_W-1:0]    send_data;

  function automatic logic hazard(logic [SLOT_W-1:0] slot, logic v2, logic [SLOT_W-1:0] s2,
                                  logic v3, logic [SLOT_W-1:0] s3);
    return (v2 && s2 == slot) || (v3 && s3 == slot);
  endfunction

  // ARRIVAL SORTING
  // A clean first read of a normal sector already sits in the writer's pass
  // FIFO, so the writer owns it from this cycle and the event skips the
  // pipeline.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      arr_pass[c] = i_res_valid[c] && i_res[c].zero && (i_res[c].rkind == RK_NORMAL)
                    && (i_slot_ctx[i_res[c].slot].mode.kind != KIND_SCRUB);
      res_push[c] = i_res_valid[c] && !arr_pass[c];
    end
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_res
    ilc_fifo #(
      .WIDTH (RES_W),
      .DEPTH (RES_DEPTH)
    ) u_res_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (res_push[c]),
      .i_data  (i_res[c]),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_full  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop   (res_pop[c]),
      .o_data  (res_head[c]),
      .o_empty (res_empty[c]),
      .o_count (res_count[c])
    );
  end

  // HEAD FLAGS
  always_comb begin
    for (int l = 0; l < NUM_LISTS; l++) begin
      head_disc[l] = list_nonempty[l] && ((discard_r & list_head_onehot[l]) != '0);
    end
  end

  // Lists popped by a grant this cycle. Re-read takes never meet a drop,
  // because only heads that are not discarded are offered.
  always_comb begin
    grant_pop = '0;
    if (i_dec_grant) grant_pop[LIST_W'(LIST_DEC) + LIST_W'(i_dec_grant_q)] = 1'b1;
    if (i_ss_grant) grant_pop[LIST_W'(LIST_SS) + LIST_W'(i_ss_grant_q)] = 1'b1;
    if (i_chase_grant) grant_pop[LIST_W'(LIST_CH) + LIST_W'(i_chase_grant_q)] = 1'b1;
    if (i_mw_grant) grant_pop[LIST_W'(LIST_MB) + LIST_W'(i_mw_grant_q)] = 1'b1;
  end

  // PICK
  // A soft grant always enters, because it never ends a sector. Every other
  // event needs room in the sector-end FIFO, reserved for every event in
  // flight.
  assign send_room = (32'(send_count) + 32'(p2_valid_r) + 32'(p3_valid_r)) < SEND_DEPTH;

  // Drops of discarded heads come right after soft grants. The candidate is
  // chosen a cycle ahead from flops, and it stands unless its list popped
  // meanwhile, because a listed slot never loses its discard flag. A listed
  // slot has no event in flight, so drops need no hazard check.
  always_comb begin
    drop_ok = head_disc;
    drop_ok[LIST_WR] = 1'b0;
    drop_next_any = 1'b0;
    drop_next = '0;
    drop_next_l = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (drop_ok[l] && !drop_next_any) begin
        drop_next_any = 1'b1;
        drop_next[l] = 1'b1;
        drop_next_l = LIST_W'(l);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_any <= 1'b0;
    end else begin
      drop_any <= drop_next_any && ((drop_next & list_pop) == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    drop_first <= drop_next;
    drop_l <= drop_next_l;
  end

  always_comb begin
    pick_soft = i_ss_grant;
    avail = !pick_soft && send_room;

    // A grant that pops the drop's head in this cycle cancels the drop event.
    drop_pop = drop_any && avail;
    drop_cancel = (drop_first & grant_pop) != '0;
    pick_drop = drop_pop && !drop_cancel;

    pick_dec = avail && !drop_any && i_dec_res_valid
               && !hazard(i_dec_res.slot, p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);
    pick_chase = avail && !drop_any && !pick_dec && i_chase_done_valid
                 && !hazard(i_chase_done.slot, p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);
    pick_mgr = avail && !drop_any && !pick_dec && !pick_chase && !mwq_empty
               && !hazard(mwq_head.slot, p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);
    pick_mdn = avail && !drop_any && !pick_dec && !pick_chase && !pick_mgr && i_mdone_valid
               && !hazard(i_mdone.slot, p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);

    for (int c = 0; c < NUM_CHAN; c++) begin
      rrd_ok[c] = i_rr_drop_valid[c]
                  && !hazard(i_rr_drop_slot[c], p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);
    end
    pick_rrd = 1'b0;
    rrd_c = '0;
    for (int c = NUM_CHAN - 1; c >= 0; c--) begin
      if (rrd_ok[c]) begin
        pick_rrd = 1'b1;
        rrd_c = CHAN_W'(c);
      end
    end
    pick_rrd = pick_rrd && avail && !drop_any && !pick_dec && !pick_chase && !pick_mgr && !pick_mdn;

    for (int c = 0; c < NUM_CHAN; c++) begin
      res_ok[c] = !res_empty[c]
                  && !hazard(res_head[c].slot, p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);
    end
    pick_res = 1'b0;
    res_c = '0;
    for (int c = NUM_CHAN - 1; c >= 0; c--) begin
      if (res_ok[c]) begin
        pick_res = 1'b1;
        res_c = CHAN_W'(c);
      end
    end
    pick_res = pick_res && avail && !drop_any && !pick_dec && !pick_chase && !pick_mgr && !pick_mdn
               && !pick_rrd;

    pick = i_rst_n && (pick_soft || pick_drop || pick_dec || pick_chase || pick_mgr || pick_mdn
                       || pick_rrd || pick_res);
    pick_ok = i_dec_res.ok;
    pick_bits = i_dec_res.bits;
    if (pick_soft) begin
      pick_kind = EV_SOFT;
      pick_slot = list_head[LIST_W'(LIST_SS) + LIST_W'(i_ss_grant_q)];
    end else if (drop_any) begin
      pick_kind = EV_DROP;
      pick_slot = list_head[drop_l];
    end else if (pick_dec) begin
      pick_kind = EV_DEC;
      pick_slot = i_dec_res.slot;
    end else if (pick_chase) begin
      pick_kind = EV_CHASE;
      pick_slot = i_chase_done.slot;
      pick_ok = i_chase_done.ok;
      pick_bits = i_chase_done.bits;
    end else if (pick_mgr) begin
      pick_kind = EV_MGRANT;
      pick_slot = mwq_head.slot;
      pick_ok = mwq_head.ok;
    end else if (pick_mdn) begin
      pick_kind = EV_MDONE;
      pick_slot = i_mdone.slot;
      pick_bits = i_mdone.bits;
    end else if (pick_rrd) begin
      pick_kind = EV_RRDROP;
      pick_slot = i_rr_drop_slot[rrd_c];
    end else begin
      pick_kind = EV_RES;
      pick_slot = res_head[res_c].slot;
    end

    res_pop = '0;
    if (pick_res) res_pop[res_c] = 1'b1;
  end

  assign o_dec_res_ready = pick_dec && i_rst_n;
  assign o_chase_done_ready = pick_chase && i_rst_n;
  assign o_mdone_ready = pick_mdn && i_rst_n;
  assign mwq_pop = pick_mgr;

  always_comb begin
    o_rr_drop_ready = '0;
    if (pick_rrd && i_rst_n) o_rr_drop_ready[rrd_c] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      p2_kind_r <= pick_kind;
      p2_slot_r <= pick_slot;
      p2_zero_r <= res_head[res_c].zero;
      p2_rkind_r <= res_head[res_c].rkind;
      p2_ok_r <= pick_ok;
      p2_bits_r <= pick_bits;
      p2_status_r <= pick_mdn ? i_mdone.status : i_rr_drop_status[rrd_c];
      p2_soft_r <= i_ss_grant_slot;
      p2_mdn_r <= i_mdone.kind;
    end
  end

  // DECIDE
  assign p2_ctx = i_slot_ctx[p2_slot_r];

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
    .i_chase_share (i_chase_share),
    .i_mdn         (p2_mdn_r),
    .i_ctx         (p2_ctx),
    .i_disc        (discard_r[p2_slot_r]),
    .i_holds       (soft_r[p2_slot_r]),
    .i_step        (step_r[p2_slot_r]),
    .i_row         (row_r[p2_slot_r]),
    .i_dbl         (dbl_r[p2_slot_r]),
    .i_mbx         (mbx_r[p2_slot_r]),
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
      p3_release_slot_r <= soft_slot_r[p2_slot_r];
      p3_step_r <= p3_step_nxt;
      p3_row_r <= p3_row_nxt;
      p3_soft_slot_r <= p2_soft_r;
      p3_rec_rcv_r <= p3_rec_rcv_nxt;
      p3_bits_r <= p3_bits_nxt;
      p3_chan_r <= p2_ctx.chan;
      p3_mev_kind_r <= p3_mev_kind_nxt;
      p3_mbx_r <= p3_mbx_nxt;
    end
  end

  // SLOT RECORDS
  always_ff @(posedge i_clk) begin
    if (p3_step_we_r) step_r[p3_slot_r] <= p3_step_r;
    if (p3_row_we_r) row_r[p3_slot_r] <= p3_row_r;
    if (p3_soft_set_r) soft_slot_r[p3_slot_r] <= p3_soft_slot_r;
    if (p3_push_r && p3_list_r == LIST_W'(LIST_WR)) begin
      rec_bits_r[p3_slot_r] <= p3_bits_r;
      rec_rcv_r[p3_slot_r] <= p3_rec_rcv_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_r <= '0;
    end else if (p3_soft_set_r) begin
      soft_r[p3_slot_r] <= 1'b1;
    end else if (p3_release_r) begin
      soft_r[p3_slot_r] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mbx_r <= '0;
    end else if (p3_mbx_we_r) begin
      mbx_r[p3_slot_r] <= p3_mbx_r;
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
      o_ss_req[q] = list_nonempty[LIST_SS+q] && !head_disc[LIST_SS+q] && i_rst_n;
      o_ss_chan[q] = ss_chan_r[q];
      o_chase_req[q] = list_nonempty[LIST_CH+q] && !head_disc[LIST_CH+q] && i_rst_n;
      o_chase_slot[q] = list_head[LIST_CH+q];
      o_chase_soft[q] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (list_head_onehot[LIST_CH+q][s]) o_chase_soft[q] = o_chase_soft[q] | soft_slot_r[s];
      end
      o_mw_req[q] = list_nonempty[LIST_MB+q] && !head_disc[LIST_MB+q] && !mwq_full && i_rst_n;
      o_mw_slot[q] = list_head[LIST_MB+q];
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
      .o_onehot      (rr_onehot[c]),
      .i_take        (i_rr_take[c])
    );
  end

  // WRITER LIST
  assign o_rec_valid = list_nonempty[LIST_WR] && i_rst_n;
  assign o_rec.slot = list_head[LIST_WR];
  assign o_rec.recovered = rec_rcv_r[list_head[LIST_WR]];
  assign o_rec.bits = rec_bits_r[list_head[LIST_WR]];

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
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_dec_grant && i_dec_grant_q == QUEUE_W'(q)) begin
        dec_onehot = dec_onehot | list_head_onehot[LIST_DEC+q];
      end
      if (i_ss_grant && i_ss_grant_q == QUEUE_W'(q)) begin
        ss_onehot = ss_onehot | list_head_onehot[LIST_SS+q];
      end
      if (i_chase_grant && i_chase_grant_q == QUEUE_W'(q)) begin
        chase_onehot = chase_onehot | list_head_onehot[LIST_CH+q];
      end
      if (i_mw_grant && i_mw_grant_q == QUEUE_W'(q)) begin
        mw_onehot = mw_onehot | list_head_onehot[LIST_MB+q];
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_rr_take[c]) take_onehot = take_onehot | rr_onehot[c];
    end
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (drop_pop && drop_first[l]) drop_onehot = drop_onehot | list_head_onehot[l];
    end
  end

  // A grant overrides a cancelled drop of the same head. Only ends and
  // writer frees make a slot free, so the discard flags do not wait for the
  // pops. An arrival reads its own slot's mode rather than arr_pass, which
  // keeps the slot-table mux off the state flops.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic arrive;
      logic freed;
      logic cond;
      arrive = 1'b0;
      state_nxt[s] = state_r[s];
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (i_res_valid[c] && i_res[c].slot == SLOT_W'(s)) begin
          arrive = 1'b1;
          state_nxt[s] = (i_res[c].zero && (i_res[c].rkind == RK_NORMAL)
                          && (i_slot_ctx[s].mode.kind != KIND_SCRUB)) ? RS_WRITER : RS_WAIT;
        end
      end
      if (drop_onehot[s] || ss_onehot[s] || mw_onehot[s]) state_nxt[s] = RS_WAIT;
      if (dec_onehot[s]) state_nxt[s] = RS_DECODE;
      if (chase_onehot[s]) state_nxt[s] = RS_CHASE;
      if (take_onehot[s]) state_nxt[s] = RS_SEQ;
      if (rec_pop && list_head_onehot[LIST_WR][s]) state_nxt[s] = RS_WRITER;
      if (p3_valid_r && p3_slot_r == SLOT_W'(s)) state_nxt[s] = p3_state_r;
      if (i_wr_free_valid && i_wr_free_slot == SLOT_W'(s)) state_nxt[s] = RS_FREE;

      freed = (p3_end_r && p3_slot_r == SLOT_W'(s))
              || (i_wr_free_valid && i_wr_free_slot == SLOT_W'(s));
      cond = i_q_aborting[i_slot_ctx[s].queue] || i_chan_rst[i_slot_ctx[s].chan];
      discard_nxt[s] = (discard_r[s] || ((state_r[s] != RS_FREE || arrive) && cond)) && !freed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) state_r[s] <= RS_FREE;
    end else begin
      discard_r <= discard_nxt;
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_res_valid[c]) dbl_r[i_res[c].slot] <= i_res[c].meta_dbl;
    end
  end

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
    chk_popped = dec_onehot | ss_onehot | chase_onehot | take_onehot | drop_onehot | mw_onehot;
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
    // The drop of the previous cycle, kept in flops because some tools
    // mis-sample $stable on an element of an unpacked port.
    logic              drop_wait_r;
    logic [SLOT_W-1:0] drop_slot_r;
    status_e           drop_status_r;

    always_ff @(posedge i_clk) begin
      drop_wait_r <= i_rst_n && i_rr_drop_valid[c] && !o_rr_drop_ready[c];
      drop_slot_r <= i_rr_drop_slot[c];
      drop_status_r <= i_rr_drop_status[c];
    end

    a_res_normal_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_res_valid[c] && i_res[c].rkind == RK_NORMAL) |-> (state_r[i_res[c].slot] == RS_FREE))
      else $error("ilc_rcv: first result for slot %0d that is not free", i_res[c].slot);
    a_res_reread: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_res_valid[c] && i_res[c].rkind != RK_NORMAL)
      |-> (state_r[i_res[c].slot] == RS_SEQ && i_res[c].rkind != RK_SOFT
           && soft_r[i_res[c].slot] == (i_res[c].rkind == RK_CENTRE)))
      else $error("ilc_rcv: re-read result for slot %0d that the sequencer does not hold", i_res[c].slot);
    a_res_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_push[c] |-> (32'(res_count[c]) < RES_DEPTH))
      else $error("ilc_rcv: result FIFO of channel %0d overflows", c);
    a_rr_drop_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rr_drop_valid[c] && o_rr_drop_ready[c]) |-> (state_r[i_rr_drop_slot[c]] == RS_SEQ))
      else $error("ilc_rcv: re-read drop of slot %0d that the sequencer does not hold", i_rr_drop_slot[c]);
    a_rr_drop_status: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rr_drop_valid[c] |-> (i_rr_drop_status[c] inside {ST_CHANNEL_RESET, ST_ABORTED, ST_NAND_TIMEOUT}))
      else $error("ilc_rcv: re-read drop with status %0d", i_rr_drop_status[c]);
    a_rr_drop_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_wait_r |-> (i_rr_drop_valid[c] && i_rr_drop_slot[c] == drop_slot_r
                       && i_rr_drop_status[c] == drop_status_r))
      else $error("ilc_rcv: re-read drop of channel %0d changed while waiting", c);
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
    a_discard_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_r[s] |-> (state_r[s] != RS_FREE))
      else $error("ilc_rcv: discard flag on free slot %0d", s);
    a_one_place: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[s] == RS_LIST) == chk_listed_r[s])
      else $error("ilc_rcv: slot %0d is in state %0d and listed %0b", s, state_r[s], chk_listed_r[s]);
    a_one_move: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({dec_onehot[s], ss_onehot[s], chase_onehot[s], take_onehot[s], mw_onehot[s],
                drop_onehot[s] && !drop_cancel,
                rec_pop && list_head_onehot[LIST_WR][s], p3_valid_r && p3_slot_r == SLOT_W'(s),
                i_wr_free_valid && i_wr_free_slot == SLOT_W'(s)}))
      else $error("ilc_rcv: slot %0d moved twice in one cycle", s);
    a_soft_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[s] == RS_FREE || state_r[s] == RS_WRITER) |-> !soft_r[s])
      else $error("ilc_rcv: slot %0d holds a soft slot after it left recovery", s);
    a_mbx_flag_place: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mbx_r[s] |-> (state_r[s] inside {RS_LIST, RS_WAIT, RS_SEQ}))
      else $error("ilc_rcv: mailbox flag on slot %0d in state %0d", s, state_r[s]);
    a_mbx_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[s] == RS_MBX) |-> (!mbx_r[s] && !chk_listed_r[s] && chk_marked_r[s]))
      else $error("ilc_rcv: slot %0d with the mailbox is also flagged, listed or unmarked", s);
  end

  a_lengths: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chk_len_sum == chk_listed_cnt)
    else $error("ilc_rcv: %0d listed slots but lists hold %0d", chk_listed_cnt, chk_len_sum);
  a_push_unlisted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_push_r |-> ((state_r[p3_slot_r] inside {RS_WAIT, RS_DECODE, RS_CHASE, RS_MBX})
                   && !chk_listed_r[p3_slot_r]))
    else $error("ilc_rcv: slot %0d pushed while already owned", p3_slot_r);
  a_dec_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_grant |-> list_nonempty[LIST_DEC+int'(i_dec_grant_q)])
    else $error("ilc_rcv: decode grant of queue %0d with an empty list", i_dec_grant_q);
  a_ss_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ss_grant |-> list_nonempty[LIST_SS+int'(i_ss_grant_q)])
    else $error("ilc_rcv: soft grant of queue %0d with an empty list", i_ss_grant_q);
  a_chase_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chase_grant |-> list_nonempty[LIST_CH+int'(i_chase_grant_q)])
    else $error("ilc_rcv: Chase grant of queue %0d with an empty list", i_chase_grant_q);
  a_mw_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mw_grant |-> o_mw_req[i_mw_grant_q])
    else $error("ilc_rcv: mailbox grant of queue %0d without a request", i_mw_grant_q);
  a_mdone_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mdone_valid && o_mdone_ready) |-> (state_r[i_mdone.slot] == RS_MBX))
    else $error("ilc_rcv: mailbox answer for slot %0d that the mailbox does not hold", i_mdone.slot);
  a_mdone_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mdone_valid && !o_mdone_ready) |=> (i_mdone_valid && $stable(i_mdone)))
    else $error("ilc_rcv: mailbox answer changed while waiting");
  a_mev_release: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mev_valid && o_mev.kind == MEV_RELEASE)
    |-> (p3_end_r || (p3_push_r && p3_list_r == LIST_W'(LIST_WR))))
    else $error("ilc_rcv: mailbox slot of slot %0d released while the sector goes on", o_mev.slot);
  a_ss_grant_unheld: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ss_grant |-> !chk_ss_held_r[i_ss_grant_slot])
    else $error("ilc_rcv: soft slot %0d granted while held", i_ss_grant_slot);
  a_ss_grant_free_path: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ss_grant |-> !hazard(pick_slot, p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r))
    else $error("ilc_rcv: soft grant of slot %0d with an event in flight", pick_slot);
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
  a_dec_res_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec_res_valid && !o_dec_res_ready) |=> (i_dec_res_valid && $stable(i_dec_res)))
    else $error("ilc_rcv: decoder result changed while waiting");
  a_chase_done_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_chase_done_valid && !o_chase_done_ready) |=> (i_chase_done_valid && $stable(i_chase_done)))
    else $error("ilc_rcv: Chase result changed while waiting");
  a_wr_free_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_free_valid |-> (state_r[i_wr_free_slot] == RS_WRITER))
    else $error("ilc_rcv: writer freed slot %0d that it does not own", i_wr_free_slot);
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
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chk_res_slot
    a_res_slot_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid[c] |-> (int'(i_res[c].slot) < NUM_SLOTS))
      else $error("ilc_rcv: syndrome result of channel %0d for slot %0d", c, i_res[c].slot);
  end
  a_drop_list_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_any |-> (int'(drop_l) < NUM_LISTS))
    else $error("ilc_rcv: drop from list %0d", drop_l);
  a_p2_slot_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_valid_r |-> (int'(p2_slot_r) < NUM_SLOTS))
    else $error("ilc_rcv: event for slot %0d", p2_slot_r);
  a_rec_slot_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_nonempty[LIST_WR] |-> (int'(list_head[LIST_WR]) < NUM_SLOTS))
    else $error("ilc_rcv: writer list head %0d", list_head[LIST_WR]);
`endif

endmodule
