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

  logic      [        DIE_W-1:0] ptr_r;
  logic      [DIES_PER_CHAN-1:0] open_r;
  logic      [DIES_PER_CHAN-1:0] want;
  logic                          found;
  logic      [        DIE_W-1:0] die;
  logic      [    NUM_SLOTS-1:0] onehot;
  sect_ctx_t                     ctx;
  logic                          is_soft;
  logic      [     ROWSEL_W-1:0] row;
  logic      [       SOFT_W-1:0] soft_slot;
  sect_ctx_t                     offer_ctx;

  logic                          cand_r;
  logic      [        DIE_W-1:0] cand_die_r;
  logic                          offer_r;
  logic      [        DIE_W-1:0] die_r;
  logic      [    NUM_SLOTS-1:0] onehot_r;
  reread_t                       rr_r;

  // DIE PICK
  // The first open die at or after the pointer with a waiting head becomes
  // the candidate. The pick reads the open bits of the last cycle, which
  // keeps the sequencers off the search, and the offer checks them again.
  assign want = i_pend & open_r;

  always_comb begin
    found = 1'b0;
    die   = '0;
    for (int k = 0; k < DIES_PER_CHAN; k++) begin
      logic [DIE_W-1:0] d;
      d = ptr_r + DIE_W'(k);
      if (!found && want[d]) begin
        found = 1'b1;
        die   = d;
      end
    end
  end

  // CANDIDATE HEAD
  // Slot facts are read through the decoded head of the registered
  // candidate.
  assign onehot = i_head_onehot[cand_die_r];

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
      ptr_r   <= '0;
      open_r  <= '0;
    end else begin
      open_r  <= i_open;
      cand_r  <= found && !i_pop[die];
      offer_r <= cand_r && !i_pop[cand_die_r];
      if (i_take) ptr_r <= die_r + DIE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    cand_die_r <= die;
    die_r <= cand_die_r;
    onehot_r <= onehot;
    rr_r <= '{
        i_head[cand_die_r],
        offer_ctx,
        is_soft,
        is_soft ? ctx.mode.soft_base : row,
        is_soft ? soft_slot : '0
    };
  end

  assign o_valid = offer_r && i_open[die_r] && ((i_discard & onehot_r) == '0) && i_rst_n;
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
`endif

endmodule
