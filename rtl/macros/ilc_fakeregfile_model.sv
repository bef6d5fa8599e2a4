// Simulation model of a platform register-file macro, one read and one write port.
module ilc_fakeregfile_model #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 128,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              rclk,
  input  logic              ren_in,
  input  logic [ADDR_W-1:0] raddr_in,
  output logic [WIDTH-1:0]  rdata_out,
  input  logic              wclk,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [WIDTH-1:0]  wdata_in,
  input  logic [WIDTH-1:0]  wmask_in
);

  logic [WIDTH-1:0] mem [DEPTH];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < DEPTH; word++) mem[word] <= 'x;
    end
  end

  // READ PORT
  // A read in the cycle of a write to the same word returns the old word.
  // The output is unknown after a cycle without a read.
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

endmodule
