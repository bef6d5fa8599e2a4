// AXI4-Lite register master with one write and one read in flight at a time.
package ilc_tb_axil_pkg;

  import ilc_tb_env_pkg::*;

  class axil_master;
    virtual ilc_tb_ctl_if vif;
    bit write_busy;
    bit read_busy;
    int timeout = 20000;
    int writes;
    int reads;

    function new(virtual ilc_tb_ctl_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.awvalid = 0;
      vif.awaddr = 0;
      vif.awprot = 0;
      vif.wvalid = 0;
      vif.wdata = 0;
      vif.wstrb = 0;
      vif.bready = 0;
      vif.arvalid = 0;
      vif.araddr = 0;
      vif.arprot = 0;
      vif.rready = 0;
    endfunction

    // Call right after a clock edge. The access is presented in the cycle that follows.
    task automatic write(input logic [15:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
      bit aw_done;
      bit w_done;
      int waited;
      while (write_busy) @(posedge vif.clk);
      write_busy = 1;
      vif.awvalid <= 1;
      vif.awaddr <= addr;
      vif.awprot <= 3'($urandom);
      vif.wvalid <= 1;
      vif.wdata <= data;
      vif.wstrb <= strb;
      vif.bready <= 1;
      aw_done = 0;
      w_done = 0;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (!aw_done && vif.awready === 1'b1) begin
          aw_done = 1;
          vif.awvalid <= 0;
        end
        if (!w_done && vif.wready === 1'b1) begin
          w_done = 1;
          vif.wvalid <= 0;
        end
        if (++waited > timeout) $fatal(1, "axil: write to %04h never accepted", addr);
      end while (!(aw_done && w_done));
      while (vif.bvalid !== 1'b1) begin
        @(posedge vif.clk);
        if (++waited > timeout) $fatal(1, "axil: no response to the write of %04h", addr);
      end
      if (vif.bresp !== 2'b00) tb_error($sformatf("axil: write of %04h answered %b", addr, vif.bresp));
      vif.bready <= 0;
      writes++;
      write_busy = 0;
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data);
      int waited;
      while (read_busy) @(posedge vif.clk);
      read_busy = 1;
      vif.arvalid <= 1;
      vif.araddr <= addr;
      vif.arprot <= 3'($urandom);
      vif.rready <= 1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > timeout) $fatal(1, "axil: read of %04h never accepted", addr);
      end while (vif.arready !== 1'b1);
      vif.arvalid <= 0;
      while (vif.rvalid !== 1'b1) begin
        @(posedge vif.clk);
        if (++waited > timeout) $fatal(1, "axil: no data for the read of %04h", addr);
      end
      data = vif.rdata;
      if (vif.rresp !== 2'b00) tb_error($sformatf("axil: read of %04h answered %b", addr, vif.rresp));
      vif.rready <= 0;
      reads++;
      read_busy = 0;
    endtask
  endclass

endpackage
