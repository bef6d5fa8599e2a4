// Simulation model of the fakeram_256x128 macro.
module fakeram_256x128 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [7:0]   addr_in,
  input  logic [127:0] wd_in,
  output logic [127:0] rd_out
);

  ilc_fakeram_model #(.WIDTH(128), .DEPTH(256)) u_model (.*);

endmodule
