// Weighted deficit round-robin over N requesters, one grant a cycle at most.
module ilc_wdrr #(
  parameter int N = 8,
  parameter int COST_W = 6,
  parameter int QSHIFT = 0,
  localparam int IDX_W = $clog2(N),
  localparam int DEF_W = 8 + QSHIFT + COST_W + 1
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic [N-1:0]           i_req,
  input  logic [N-1:0][COST_W-1:0] i_cost,
  input  logic [N-1:0][7:0]      i_weight,
  output logic                   o_grant_valid,
  output logic [IDX_W-1:0]       o_grant_idx,
  input  logic                   i_grant_take
);

  logic [IDX_W-1:0]            ptr_r;
  logic [N-1:0][DEF_W-1:0]     deficit_r;
  logic [IDX_W-1:0]            next_idx;
  logic                        next_found;
  logic                        can_serve;

  function automatic logic [DEF_W-1:0] quantum(logic [7:0] weight);
    logic [7:0] w;
    w = (weight == 8'd0) ? 8'd1 : weight;
    return DEF_W'(w) << QSHIFT;
  endfunction

  assign can_serve = i_req[ptr_r] && (deficit_r[ptr_r] >= DEF_W'(i_cost[ptr_r]));
  assign o_grant_valid = can_serve;
  assign o_grant_idx = ptr_r;

  // NEXT REQUESTER AFTER THE POINTER
  always_comb begin
    next_idx = ptr_r;
    next_found = 1'b0;
    for (int k = 1; k <= N; k++) begin
      logic [IDX_W-1:0] idx;
      idx = ptr_r + IDX_W'(k);
      if (!next_found && i_req[idx]) begin
        next_idx = idx;
        next_found = 1'b1;
      end
    end
  end

  // DEFICITS
  // A requester that goes idle loses its deficit, as in plain DRR.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      deficit_r <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!i_req[i] && IDX_W'(i) != ptr_r) deficit_r[i] <= '0;
      end
      if (can_serve) begin
        if (i_grant_take) deficit_r[ptr_r] <= deficit_r[ptr_r] - DEF_W'(i_cost[ptr_r]);
      end else if (next_found) begin
        ptr_r <= next_idx;
        if (!i_req[ptr_r]) deficit_r[ptr_r] <= '0;
        if (next_idx == ptr_r) begin
          deficit_r[ptr_r] <= deficit_r[ptr_r] + quantum(i_weight[ptr_r]);
        end else begin
          deficit_r[next_idx] <= deficit_r[next_idx] + quantum(i_weight[next_idx]);
        end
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
`endif

endmodule
