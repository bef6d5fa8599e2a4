// Register port, reset and interrupt of the block as the test classes see them.
interface ilc_tb_ctl_if (
  input logic clk
);
  logic        rst_n;
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  logic        irq;
endinterface
