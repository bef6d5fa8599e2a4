// Weighted deficit round-robin over N requesters, one grant a cycle at most.
module ilc_wdrr #(
  parameter int N = 8,
  parameter int COST_W = 6,
  parameter int QSHIFT = 0,
  parameter bit HOLD_IDLE = 1'b1,            // pointer keeps its deficit while nobody requests
  localparam int IDX_W = $clog2(N),
  localparam int DEF_W = 8 + QSHIFT + COST_W + 1
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic [N-1:0]             i_req,
  input  logic [N-1:0][COST_W-1:0] i_cost,
  input  logic [N-1:0][7:0]        i_weight,
  output logic                     o_grant_valid,
  output logic [IDX_W-1:0]         o_grant_idx,
  input  logic                     i_grant_take
);

  logic [IDX_W-1:0]        ptr_r;
  logic [N-1:0]            ptr_hot_r;  // ptr_r as a one-hot vector
  logic [N-1:0][DEF_W-1:0] deficit_r;
  logic [N-1:0][DEF_W-1:0] deficit_nxt;
  logic [N-1:0][DEF_W-1:0] spent;
  logic [N-1:0][DEF_W-1:0] topped;
  logic [N-1:0]            enough;
  logic [N-1:0]            above;
  logic [N-1:0]            next_hot;
  logic [IDX_W-1:0]        next_idx;
  logic                    next_found;
  logic                    can_serve;

  function automatic logic [DEF_W-1:0] quantum(logic [7:0] weight);
    logic [7:0] w;
    w = (weight == 8'd0) ? 8'd1 : weight;
    return DEF_W'(w) << QSHIFT;
  endfunction

  function automatic logic [N-1:0] lowest(logic [N-1:0] bits);
    logic [N-1:0] hot;
    logic         seen;
    hot = '0;
    seen = 1'b0;
    for (int i = 0; i < N; i++) begin
      hot[i] = bits[i] && !seen;
      seen = seen || bits[i];
    end
    return hot;
  endfunction

  // PER-REQUESTER ARITHMETIC
  // Every requester's charge, top-up and cost test is formed from its own
  // deficit, so the pointer only selects results and no adder sits behind
  // the grant or the request wires.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      spent[i] = deficit_r[i] - DEF_W'(i_cost[i]);
      topped[i] = deficit_r[i] + quantum(i_weight[i]);
      enough[i] = deficit_r[i] >= DEF_W'(i_cost[i]);
    end
  end

  assign can_serve = |(ptr_hot_r & i_req & enough);
  assign o_grant_valid = can_serve;
  assign o_grant_idx = ptr_r;

  // NEXT REQUESTER AFTER THE POINTER
  // The first requester above the pointer, else the lowest one, which is the
  // pointer itself when it is the only requester.
  always_comb begin
    logic past;
    past = 1'b0;
    for (int i = 0; i < N; i++) begin
      above[i] = i_req[i] && past;
      past = past || ptr_hot_r[i];
    end
  end

  assign next_hot = (|above) ? lowest(above) : lowest(i_req);
  assign next_found = |i_req;

  always_comb begin
    next_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (next_hot[i]) next_idx = next_idx | IDX_W'(i);
    end
  end

  // DEFICITS
  // A requester that goes idle loses its deficit, as in plain DRR. With
  // HOLD_IDLE the pointer keeps its deficit while nobody requests. Without
  // it the pointer's turn ends there too, and the next turn goes to the
  // first requester after it.
  // The result is an AND-OR of exclusive selects rather than a priority
  // chain. With the chain, synthesis shared one adder between the charge
  // and the top-up and put the grant in front of it.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic charge;
      logic top;
      logic hold;
      charge = can_serve && i_grant_take && ptr_hot_r[i];
      top = !can_serve && next_hot[i];
      hold = !charge && !top && (i_req[i] || (HOLD_IDLE && ptr_hot_r[i] && !next_found));
      deficit_nxt[i] = ({DEF_W{charge}} & spent[i]) | ({DEF_W{top}} & topped[i]) | ({DEF_W{hold}} & deficit_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      ptr_hot_r <= N'(1);
      deficit_r <= '0;
    end else begin
      deficit_r <= deficit_nxt;
      if (!can_serve && next_found) begin
        ptr_r <= next_idx;
        ptr_hot_r <= next_hot;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (N != (1 << IDX_W)) $fatal(1, "ilc_wdrr: N must be a power of two");
  end

  a_take_needs_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_take |-> o_grant_valid)
    else $error("ilc_wdrr: grant taken without a valid grant");
  a_pointer_hot: assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_hot_r == (N'(1) << ptr_r))
    else $error("ilc_wdrr: one-hot pointer differs from the pointer");
  a_next_one: assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(next_hot) && (next_found == |next_hot))
    else $error("ilc_wdrr: next requester not unique");
`endif

endmodule
