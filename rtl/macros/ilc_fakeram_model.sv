// Simulation model of a single-port platform RAM macro without write mask.
module ilc_fakeram_model #(
  parameter int WIDTH = 128,
  parameter int DEPTH = 256,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [WIDTH-1:0]  wd_in,
  output logic [WIDTH-1:0]  rd_out
);

  logic [WIDTH-1:0] mem [DEPTH];

  // The Liberty model gives no output for a write or an idle cycle, so the
  // output goes unknown there and a user that relies on it shows up.
  always_ff @(posedge clk) begin
    rd_out <= 'x;
    if (ce_in === 1'b1 && !$isunknown({we_in, addr_in})) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (int word = 0; word < DEPTH; word++) mem[word] <= 'x;
    end
  end

endmodule
