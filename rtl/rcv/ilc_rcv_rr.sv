// Re-read offer of one channel: picks an open die with a waiting head, round-robin.
module ilc_rcv_rr
  import ilc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DIE LISTS
    input logic [DIES_PER_CHAN-1:0] i_pend,
    input logic [DIES_PER_CHAN-1:0] i_pop,
    input logic [    NUM_SLOTS-1:0] i_discard,
    input logic [DIES_PER_CHAN-1:0] i_open,
    input logic [       SLOT_W-1:0] i_head       [DIES_PER_CHAN],
    input logic [    NUM_SLOTS-1:0] i_head_onehot[DIES_PER_CHAN],

    // SLOT FACTS
    input sect_ctx_t                 i_slot_ctx [NUM_SLOTS],
    input logic      [NUM_SLOTS-1:0] i_soft,
    input logic      [ ROWSEL_W-1:0] i_row      [NUM_SLOTS],
    input logic      [   SOFT_W-1:0] i_soft_slot[NUM_SLOTS],

    // OFFER
    output logic                    o_valid,
    output reread_t                 o_rr,
    output logic    [    DIE_W-1:0] o_die,
    output logic    [NUM_SLOTS-1:0] o_onehot,
    input  logic                    i_take
);

  logic      [DIES_PER_CHAN-1:0] after_r;  // dies after the last take
  logic      [DIES_PER_CHAN-1:0] open_r;
  logic      [DIES_PER_CHAN-1:0] want;
  logic      [DIES_PER_CHAN-1:0] hot;
  logic      [        DIE_W-1:0] die;
  logic      [DIES_PER_CHAN-1:0] hot_after;
  logic      [    NUM_SLOTS-1:0] onehot;
  logic      [       SLOT_W-1:0] head;
  sect_ctx_t                     ctx;
  logic                          is_soft;
  logic      [     ROWSEL_W-1:0] row;
  logic      [       SOFT_W-1:0] soft_slot;
  sect_ctx_t                     offer_ctx;

  logic                          cand_r;
  logic      [        DIE_W-1:0] cand_die_r;
  logic      [DIES_PER_CHAN-1:0] cand_hot_r;
  logic      [DIES_PER_CHAN-1:0] cand_after_r;
  logic                          offer_r;
  logic      [        DIE_W-1:0] die_r;
  logic      [DIES_PER_CHAN-1:0] die_hot_r;
  logic      [DIES_PER_CHAN-1:0] die_after_r;
  logic      [    NUM_SLOTS-1:0] onehot_r;
  reread_t                       rr_r;

  // DIE PICK
  // The first open die after the last take with a waiting head becomes the
  // candidate, else the first such die at all. The pick reads the open bits
  // of the last cycle, which keeps the sequencers off the search, and the
  // offer checks them again. The pointer is kept as the mask of the dies
  // after the last take and the pick is one-hot, so no adder or index decode
  // sits between the pointer and the candidate.
  assign want = i_pend & open_r;

  assign hot = DIES_PER_CHAN'(rr_onehot(RR_W'(want), RR_W'(after_r)));
  assign hot_after = DIES_PER_CHAN'(rr_after(RR_W'(hot)));

  always_comb begin
    die = '0;
    for (int d = 0; d < DIES_PER_CHAN; d++) begin
      if (hot[d]) die = die | DIE_W'(d);
    end
  end

  // CANDIDATE HEAD
  // Slot facts are read through the decoded head of the registered
  // candidate.
  always_comb begin
    onehot = '0;
    head   = '0;
    for (int d = 0; d < DIES_PER_CHAN; d++) begin
      if (cand_hot_r[d]) begin
        onehot = onehot | i_head_onehot[d];
        head   = head | i_head[d];
      end
    end
  end

  always_comb begin
    ctx = '0;
    is_soft = 1'b0;
    row = '0;
    soft_slot = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (onehot[s]) begin
        ctx = ctx | i_slot_ctx[s];
        is_soft = is_soft | i_soft[s];
        row = row | i_row[s];
        soft_slot = soft_slot | i_soft_slot[s];
      end
    end
    offer_ctx = ctx;
    offer_ctx.rkind = is_soft ? RK_SOFT : RK_RETRY;
  end

  // OFFER
  // The pick and the offer are registered, which keeps the open bits, the
  // discard flags and the slot facts off the take path. A head stays put
  // until its list pops, so a candidate whose list pops is dropped, and an
  // offer is withdrawn while its slot is discarded or its die closed. The
  // soft flag is set by position, because its field name is a keyword that
  // some tools refuse in a member select.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r  <= 1'b0;
      offer_r <= 1'b0;
      after_r <= '1;
      open_r  <= '0;
    end else begin
      open_r  <= i_open;
      cand_r  <= (hot & ~i_pop) != '0;
      offer_r <= cand_r && ((cand_hot_r & i_pop) == '0);
      if (i_take) after_r <= die_after_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_die_r <= die;
    cand_hot_r <= hot;
    cand_after_r <= hot_after;
    die_r <= cand_die_r;
    die_hot_r <= cand_hot_r;
    die_after_r <= cand_after_r;
    onehot_r <= onehot;
    rr_r <= '{
        head,
        offer_ctx,
        is_soft,
        is_soft ? ctx.mode.soft_base : row,
        is_soft ? soft_slot : '0
    };
  end

  assign o_valid = offer_r && ((die_hot_r & i_open) != '0) && ((i_discard & onehot_r) == '0) && i_rst_n;
  assign o_rr = rr_r;
  assign o_die = die_r;
  assign o_onehot = onehot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("ilc_rcv_rr: take without an offer");
  a_offer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (i_open[o_die] && i_pend[o_die] && i_head[o_die] == o_rr.slot))
  else $error("ilc_rcv_rr: offer of a die that cannot take it");
  a_offer_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_onehot))
  else $error("ilc_rcv_rr: offered head is not one slot");
  a_die_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offer_r |-> (die_hot_r == (DIES_PER_CHAN'(1) << die_r)))
  else $error("ilc_rcv_rr: decoded offer die disagrees");
`endif

endmodule
