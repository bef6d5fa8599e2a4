// Foreground grants of the decoder pool and the syndrome fetch behind them.
module ilc_pool_grant
  import ilc_pkg::*;
  import ilc_pool_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [NUM_QUEUES-1:0][7:0]    i_weights,
  input  sect_ctx_t                     i_slot_ctx [NUM_SLOTS],

  // REQUESTS
  input  logic [NUM_QUEUES-1:0]         i_dec_req,
  input  logic [SLOT_W-1:0]             i_dec_slot [NUM_QUEUES],
  input  logic                          i_loc_req,
  input  logic [QUEUE_W-1:0]            i_loc_q,
  input  logic [SLOT_W-1:0]             i_loc_slot,
  input  logic                          i_mdec_req,
  input  logic [QUEUE_W-1:0]            i_mdec_q,
  input  logic [SLOT_W-1:0]             i_mdec_slot,
  input  logic                          i_apply2_valid,
  input  logic [SLOT_W-1:0]             i_apply2_slot,
  input  logic                          i_apply2_ask,      // joins its queue's request flag
  input  logic                          i_apply2_open,     // apply stage takes it if granted

  // ENGINES
  input  logic [NUM_BM-1:0]             i_eng_free,
  input  logic                          i_bg_take,
  input  logic                          i_bg_eng,
  output logic                          o_fg_seen,         // registered decode or locator request
  output logic                          o_fg_eng,
  output logic                          o_bm_take,
  output logic                          o_pick_loc,
  output logic                          o_pick_mdec,
  output logic [SLOT_W-1:0]             o_bm_slot,
  output logic                          o_apply2_take,
  output logic                          o_apply2_seen,

  // GRANTS
  output logic                          o_dec_grant,
  output logic [QUEUE_W-1:0]            o_dec_grant_q,
  output logic                          o_loc_grant,
  output logic                          o_mdec_grant,

  // SYNDROME FETCH
  output logic                          o_sread_valid,
  input  logic                          i_sread_ready,
  output logic [SLOT_W-1:0]             o_sread_slot,
  input  logic                          i_sread_rvalid,
  output logic                          o_fetch_start,
  output logic                          o_fetch_eng,
  output logic                          o_fetch_loc,
  output logic [SLOT_W-1:0]             o_fetch_slot
);

  logic [NUM_QUEUES-1:0]   dec_req_r;
  logic [NUM_QUEUES-1:0]   arb_req_r;
  logic                    loc_req_r;
  logic [QUEUE_W-1:0]      loc_q_r;
  logic [NUM_QUEUES-1:0]   loc_turn_r;      // locator goes next when both ask in one queue
  logic                    mdec_req_r;
  logic [QUEUE_W-1:0]      mdec_q_r;
  logic [NUM_QUEUES-1:0]   mdec_turn_r;     // member decode goes next when others ask in its queue
  logic                    dec_live;
  logic                    loc_live;
  logic                    mdec_live;
  logic                    pick_loc;
  logic                    pick_mdec;
  logic                    pick_apl;        // grant goes to the mailbox apply
  logic                    bm_live;
  logic                    bm_take;
  logic [NUM_QUEUES-1:0]   apl_qturn_r;     // apply goes next when other kinds ask in its queue
  logic                    arb_valid;
  logic [QUEUE_W-1:0]      arb_idx;
  logic                    fg_take;
  logic                    fg_eng;
  logic [QUEUE_W-1:0]      apl2_q;
  logic [QUEUE_W-1:0]      apl2_q_r;
  logic                    apl2_seen_r;
  logic                    apl2_live;
  logic                    fetch_req_r;
  logic                    fetch_wait_r;
  logic                    fetch_eng_r;
  logic                    fetch_loc_r;
  logic [SLOT_W-1:0]       fetch_slot_r;

  // Slot numbers stop at NUM_SLOTS - 1, so the lookup decodes them in full.
  always_comb begin
    apl2_q = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_apply2_slot == SLOT_W'(s)) apl2_q = i_slot_ctx[s].queue;
    end
  end

  // FOREGROUND GRANT
  // A waiting background request with credit has the engines first, so it is not starved.
  // The arbiter sees the requests one cycle late, which keeps its deficit
  // update off the request wires, and a grant also needs the request still
  // up. A list emptied by a grant cannot be granted again before its late
  // copy drops, because the syndrome fetch holds the next grant longer.
  // The locator and mailbox apply requests join their queues' bits before
  // the register, so the arbiter input stays a flop. The apply asks only
  // while the apply stage will be free, because the arbiter would otherwise
  // wait on its queue for as long as a Chase apply holds the stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_req_r <= '0;
      arb_req_r <= '0;
      loc_req_r <= 1'b0;
      loc_q_r <= '0;
      mdec_req_r <= 1'b0;
      mdec_q_r <= '0;
    end else begin
      dec_req_r <= i_dec_req;
      loc_req_r <= i_loc_req;
      loc_q_r <= i_loc_q;
      mdec_req_r <= i_mdec_req;
      mdec_q_r <= i_mdec_q;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        arb_req_r[q] <= i_dec_req[q] || (i_loc_req && i_loc_q == QUEUE_W'(q)) ||
                        (i_mdec_req && i_mdec_q == QUEUE_W'(q)) ||
                        (i_apply2_ask && apl2_q == QUEUE_W'(q));
      end
    end
  end

  assign o_fg_seen = (|dec_req_r) || loc_req_r || mdec_req_r;

  ilc_wdrr #(
    .N         (NUM_QUEUES),
    .COST_W    (1),
    .HOLD_IDLE (1'b0)
  ) u_arb (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_req         (arb_req_r),
    .i_cost        ({NUM_QUEUES{1'b1}}),
    .i_weight      (i_weights),
    .o_grant_valid (arb_valid),
    .o_grant_idx   (arb_idx),
    .i_grant_take  (fg_take)
  );

  // Decode list or locator
  // A queue that has both takes them in turn. The locator's queue is compared
  // from its registered copy, which is current whenever a grant can happen,
  // because a grant holds the next one off for the whole syndrome fetch.
  // A rebuild member decode takes turns with the other two in the same way.
  assign dec_live = i_dec_req[arb_idx];
  assign loc_live = loc_req_r && i_loc_req && (loc_q_r == arb_idx);
  assign mdec_live = mdec_req_r && i_mdec_req && (mdec_q_r == arb_idx);
  assign pick_mdec = mdec_live && (!(dec_live || loc_live) || mdec_turn_r[arb_idx]);
  assign pick_loc = !pick_mdec && loc_live && (!dec_live || loc_turn_r[arb_idx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loc_turn_r <= '0;
      mdec_turn_r <= '0;
    end else if (bm_take) begin
      if (!pick_mdec) loc_turn_r[arb_idx] <= !pick_loc;
      mdec_turn_r[arb_idx] <= !pick_mdec;
    end
  end

  always_comb begin
    fg_eng = 1'b0;
    bm_live = 1'b0;
    if ((dec_live || loc_live || mdec_live) && !fetch_req_r && !fetch_wait_r) begin
      for (int e = NUM_BM - 1; e >= 0; e--) begin
        if (i_eng_free[e] && !(i_bg_take && i_bg_eng == 1'(e))) begin
          fg_eng = 1'(e);
          bm_live = 1'b1;
        end
      end
    end
  end

  // Mailbox apply
  // It needs only the free apply stage, not a BM engine. Its queue is taken
  // from the registered lookup, so it may be granted from its second cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apl2_seen_r <= 1'b0;
      apl_qturn_r <= '0;
    end else begin
      apl2_seen_r <= i_apply2_valid && !o_apply2_take;
      if (fg_take) apl_qturn_r[arb_idx] <= !pick_apl;
    end
  end

  always_ff @(posedge i_clk) begin
    apl2_q_r <= apl2_q;
  end

  assign apl2_live = apl2_seen_r && i_apply2_valid && i_apply2_open && (apl2_q_r == arb_idx);
  assign pick_apl = apl2_live && (!bm_live || apl_qturn_r[arb_idx]);
  assign fg_take = arb_valid && (bm_live || apl2_live) && i_rst_n;
  assign bm_take = fg_take && !pick_apl;

  assign o_dec_grant = bm_take && !pick_loc && !pick_mdec;
  assign o_dec_grant_q = arb_idx;
  assign o_loc_grant = bm_take && pick_loc;
  assign o_mdec_grant = bm_take && pick_mdec;
  assign o_apply2_take = fg_take && pick_apl;
  assign o_apply2_seen = apl2_seen_r;
  assign o_fg_eng = fg_eng;
  assign o_bm_take = bm_take;
  assign o_pick_loc = pick_loc;
  assign o_pick_mdec = pick_mdec;
  assign o_bm_slot = pick_mdec ? i_mdec_slot : (pick_loc ? i_loc_slot : i_dec_slot[arb_idx]);

  // SYNDROME FETCH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_req_r <= 1'b0;
      fetch_wait_r <= 1'b0;
    end else begin
      if (bm_take) fetch_req_r <= 1'b1;
      else if (i_sread_ready) fetch_req_r <= 1'b0;
      if (fetch_req_r && i_sread_ready) fetch_wait_r <= 1'b1;
      else if (i_sread_rvalid) fetch_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bm_take) begin
      fetch_eng_r <= fg_eng;
      fetch_loc_r <= pick_loc;
      fetch_slot_r <= o_bm_slot;
    end
  end

  assign o_sread_valid = fetch_req_r && i_rst_n;
  assign o_sread_slot = fetch_slot_r;
  assign o_fetch_start = fetch_wait_r && i_sread_rvalid;
  assign o_fetch_eng = fetch_eng_r;
  assign o_fetch_loc = fetch_loc_r;
  assign o_fetch_slot = fetch_slot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_request: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_grant |-> i_dec_req[o_dec_grant_q])
    else $error("ilc_pool: grant of a queue without a request");
  a_fetch_data: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sread_rvalid |-> fetch_wait_r)
    else $error("ilc_pool: syndrome data without a read");
  a_sread_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sread_valid && !i_sread_ready) |=> (o_sread_valid && $stable(o_sread_slot)))
    else $error("ilc_pool: syndrome read dropped before it was taken");
  a_loc_req_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_loc_req && !o_loc_grant) |=> (i_loc_req && $stable(i_loc_q) && $stable(i_loc_slot)))
    else $error("ilc_pool: locator request dropped or changed before its grant");
  a_loc_grant_request: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_grant |-> (i_loc_req && i_loc_q == o_dec_grant_q))
    else $error("ilc_pool: locator grant without a request of that queue");
  a_mdec_req_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mdec_req && !o_mdec_grant) |=> (i_mdec_req && $stable(i_mdec_q) && $stable(i_mdec_slot)))
    else $error("ilc_pool: member decode request dropped or changed before its grant");
  a_mdec_grant_request: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mdec_grant |-> (i_mdec_req && i_mdec_q == o_dec_grant_q))
    else $error("ilc_pool: member decode grant without a request of that queue");
  a_apply2_granted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply2_take |-> (fg_take && o_dec_grant_q == apl2_q && !o_dec_grant && !o_loc_grant && !o_mdec_grant))
    else $error("ilc_pool: mailbox apply taken outside a grant of its queue");
`endif

endmodule
