// Soft store read port shared by Chase and the mailbox.
module ilc_mbx_share
  import ilc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CHASE
    input  logic                           i_chase_valid,
    output logic                           o_chase_ready,
    input  soft_req_t                      i_chase_req,
    output logic                           o_chase_rvalid,
    output logic      [SOFT_WORD_BITS-1:0] o_chase_rdata,

    // MAILBOX
    input  logic                           i_mbx_valid,
    output logic                           o_mbx_ready,
    input  soft_req_t                      i_mbx_req,
    output logic                           o_mbx_rvalid,
    output logic      [SOFT_WORD_BITS-1:0] o_mbx_rdata,

    // SOFT STORE
    output logic                           o_cr_valid,
    input  logic                           i_cr_ready,
    output soft_req_t                      o_cr_req,
    input  logic                           i_cr_rvalid,
    input  logic      [SOFT_WORD_BITS-1:0] i_cr_rdata
);

  // ARBITER
  // A request offered and not taken keeps the port, so the store sees a
  // stable payload until it takes it.
  logic      turn_r;  // mailbox first when both ask
  logic      hold_r;
  logic      hold_mbx_r;
  logic      pick_mbx;
  logic      take;
  soft_req_t req;

  always_comb begin
    if (hold_r) pick_mbx = hold_mbx_r;
    else if (i_chase_valid && i_mbx_valid) pick_mbx = turn_r;
    else pick_mbx = i_mbx_valid;
  end

  always_comb begin
    req = pick_mbx ? i_mbx_req : i_chase_req;
    req.we = 1'b0;
    req.wdata = '0;
  end

  assign o_cr_valid = (i_chase_valid || i_mbx_valid) && i_rst_n;
  assign o_cr_req = req;
  assign take = o_cr_valid && i_cr_ready;
  assign o_chase_ready = i_cr_ready && !pick_mbx && i_rst_n;
  assign o_mbx_ready = i_cr_ready && pick_mbx && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
      hold_r <= 1'b0;
      hold_mbx_r <= 1'b0;
    end else begin
      hold_r <= o_cr_valid && !i_cr_ready;
      hold_mbx_r <= pick_mbx;
      if (take) turn_r <= !pick_mbx;
    end
  end

  // ANSWER ROUTING
  // The store answers a taken read exactly two cycles later.
  logic [1:0] taken_r;
  logic [1:0] owner_mbx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
      owner_mbx_r <= '0;
    end else begin
      taken_r <= {taken_r[0], take};
      owner_mbx_r <= {owner_mbx_r[0], pick_mbx};
    end
  end

  assign o_chase_rvalid = i_cr_rvalid && !owner_mbx_r[1];
  assign o_mbx_rvalid = i_cr_rvalid && owner_mbx_r[1];
  assign o_chase_rdata = i_cr_rdata;
  assign o_mbx_rdata = i_cr_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_chase_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chase_valid |-> !i_chase_req.we)
  else $error("ilc_mbx_share: Chase asks for a soft store write");
  a_mbx_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mbx_valid |-> !i_mbx_req.we)
  else $error("ilc_mbx_share: mailbox asks for a soft store write");
  a_answer_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cr_rvalid |-> taken_r[1])
  else $error("ilc_mbx_share: soft store answer without a read two cycles before");
  a_answer_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r[1] |-> i_cr_rvalid)
  else $error("ilc_mbx_share: soft store read not answered after two cycles");
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cr_valid && !i_cr_ready) |=> (o_cr_valid && $stable(
      o_cr_req
  )))
  else $error("ilc_mbx_share: offered read changed before it was taken");
`endif

endmodule
