// Single-port RAM wrapper with one cycle of read latency and no write mask.
module ilc_ram_1p #(
  parameter int WIDTH = 128,
  parameter int DEPTH = 256,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // Behavioural model; synthesis maps it onto the platform's macros.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range: assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
    else $error("ilc_ram_1p: address out of range");
`endif

endmodule
