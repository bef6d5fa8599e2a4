// Simulation model of the fakeram7_64x256 macro.
module fakeram7_64x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [5:0]   addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  ilc_fakeram_model #(.WIDTH(256), .DEPTH(64)) u_model (.*);

endmodule
