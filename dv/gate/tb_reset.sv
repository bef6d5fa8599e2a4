// Reset from unknown state: every control output of ilc_top is known once reset is released.
`timescale 1ns / 1ps

module tb_reset;

  import ilc_pkg::*;

  localparam int RESET_CYCLES = 32;
  localparam int CHECK_CYCLES = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // OUTPUTS
  logic                                   csr_awready, csr_wready, csr_bvalid;
  logic                                   csr_arready, csr_rvalid;
  logic [1:0]                             csr_bresp, csr_rresp;
  logic [CSR_DW-1:0]                      csr_rdata;
  logic                                   m_awvalid, m_wvalid, m_wlast, m_bready;
  logic                                   m_arvalid, m_rready;
  logic [AXI_IDW-1:0]                     m_awid, m_arid;
  logic [AXI_AW-1:0]                      m_awaddr, m_araddr;
  logic [7:0]                             m_awlen, m_arlen;
  logic [2:0]                             m_awsize, m_arsize;
  logic [1:0]                             m_awburst, m_arburst;
  logic [AXI_DW-1:0]                      m_wdata;
  logic [AXI_SW-1:0]                      m_wstrb;
  logic [NUM_CHAN-1:0]                    phy_step_valid;
  logic [NUM_CHAN-1:0][2:0]               phy_step_op;
  logic [NUM_CHAN-1:0][DIE_W-1:0]         phy_step_ce;
  logic [NUM_CHAN-1:0][15:0]              phy_step_arg;
  logic                                   irq;

  // Inputs are idle, and every die reports ready.
  ilc_top u_top (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_csr_awvalid    (1'b0),
    .o_csr_awready    (csr_awready),
    .i_csr_awaddr     ('0),
    .i_csr_awprot     ('0),
    .i_csr_wvalid     (1'b0),
    .o_csr_wready     (csr_wready),
    .i_csr_wdata      ('0),
    .i_csr_wstrb      ('0),
    .o_csr_bvalid     (csr_bvalid),
    .i_csr_bready     (1'b1),
    .o_csr_bresp      (csr_bresp),
    .i_csr_arvalid    (1'b0),
    .o_csr_arready    (csr_arready),
    .i_csr_araddr     ('0),
    .i_csr_arprot     ('0),
    .o_csr_rvalid     (csr_rvalid),
    .i_csr_rready     (1'b1),
    .o_csr_rdata      (csr_rdata),
    .o_csr_rresp      (csr_rresp),
    .o_m_awvalid      (m_awvalid),
    .i_m_awready      (1'b0),
    .o_m_awid         (m_awid),
    .o_m_awaddr       (m_awaddr),
    .o_m_awlen        (m_awlen),
    .o_m_awsize       (m_awsize),
    .o_m_awburst      (m_awburst),
    .o_m_wvalid       (m_wvalid),
    .i_m_wready       (1'b0),
    .o_m_wdata        (m_wdata),
    .o_m_wstrb        (m_wstrb),
    .o_m_wlast        (m_wlast),
    .i_m_bvalid       (1'b0),
    .o_m_bready       (m_bready),
    .i_m_bid          ('0),
    .i_m_bresp        ('0),
    .o_m_arvalid      (m_arvalid),
    .i_m_arready      (1'b0),
    .o_m_arid         (m_arid),
    .o_m_araddr       (m_araddr),
    .o_m_arlen        (m_arlen),
    .o_m_arsize       (m_arsize),
    .o_m_arburst      (m_arburst),
    .i_m_rvalid       (1'b0),
    .o_m_rready       (m_rready),
    .i_m_rid          ('0),
    .i_m_rdata        ('0),
    .i_m_rresp        ('0),
    .i_m_rlast        (1'b0),
    .o_phy_step_valid (phy_step_valid),
    .i_phy_step_ready ('1),
    .o_phy_step_op    (phy_step_op),
    .o_phy_step_ce    (phy_step_ce),
    .o_phy_step_arg   (phy_step_arg),
    .i_phy_rb_n       ('1),
    .i_phy_rd_valid   ('0),
    .i_phy_rd_nbytes  ('0),
    .i_phy_rd_data    ('0),
    .o_irq            (irq)
  );

  // CONTROL OUTPUTS
  int errors = 0;

  task automatic check(string name, logic value);
    if ($isunknown(value)) begin
      if (errors < 20) $display("%0t: %s is unknown after reset", $time, name);
      errors++;
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check("o_csr_awready", csr_awready);
      check("o_csr_wready", csr_wready);
      check("o_csr_bvalid", csr_bvalid);
      check("o_csr_arready", csr_arready);
      check("o_csr_rvalid", csr_rvalid);
      check("o_m_awvalid", m_awvalid);
      check("o_m_wvalid", m_wvalid);
      check("o_m_bready", m_bready);
      check("o_m_arvalid", m_arvalid);
      check("o_m_rready", m_rready);
      for (int chan = 0; chan < NUM_CHAN; chan++) begin
        check($sformatf("o_phy_step_valid[%0d]", chan), phy_step_valid[chan]);
      end
      check("o_irq", irq);
    end

    if (errors != 0) begin
      $error("%0d unknown control outputs after reset", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
