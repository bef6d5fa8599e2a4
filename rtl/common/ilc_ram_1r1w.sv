// Two-port RAM wrapper, one read and one write port, one cycle of read latency.
module ilc_ram_1r1w #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // Behavioural model; a read of the address written in the same cycle
  // returns the old word, as the register-file macros do.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) mem[i_waddr] <= i_wdata;
    if (i_re) o_rdata <= mem[i_raddr];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_range: assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH))
    else $error("ilc_ram_1r1w: write address out of range");
  a_raddr_range: assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH))
    else $error("ilc_ram_1r1w: read address out of range");
`endif

endmodule
