// Simulation model of the fakeregfile_64x64 macro.
module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [5:0]  raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [5:0]  waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  ilc_fakeregfile_model #(.WIDTH(64), .DEPTH(64)) u_model (.*);

endmodule
