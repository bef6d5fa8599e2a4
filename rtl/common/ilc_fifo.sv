// Synchronous FIFO in flops, with first-word fall-through.
module ilc_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  localparam int CNT_W = $clog2(DEPTH + 1),
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_full,
  input  logic             i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic             o_empty,
  output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic             push;
  logic             pop;

  assign push = i_push && !o_full;
  assign pop = i_pop && !o_empty;
  assign o_full = (count_r == CNT_W'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_count = count_r;
  assign o_data = mem_r[rd_ptr_r];

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
    end else begin
      if (push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // STORAGE
  // Entries are read only after a push has written them, so no reset.
  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_ptr_r] <= i_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
    else $error("ilc_fifo: push while full");
  a_no_underflow: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
    else $error("ilc_fifo: pop while empty");
`endif

endmodule
