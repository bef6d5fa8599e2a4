// Testbench of the RAM wrappers in the shapes the design uses, checked against a word model.
module tb_ram;

  localparam int CYCLES = 20000;

  logic  clk = 1'b0;
  int    trace = 0;
  int    errors = 0;
  int    checked = 0;
  int    seed = 1;
  string trace_name;

  always #1 clk = ~clk;

  // A trace of every read word is written only on request, for comparing
  // the flop and macro mappings word by word.
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if ($value$plusargs("trace=%s", trace_name)) trace = $fopen(trace_name, "w");
    repeat (CYCLES) @(posedge clk);
    @(negedge clk);
    if (trace != 0) $fclose(trace);
`ifdef ILC_MACROS
    $display("RAM wrappers on macros: %0d cycles, %0d reads checked", CYCLES, checked);
`else
    $display("RAM wrappers on flops: %0d cycles, %0d reads checked", CYCLES, checked);
`endif
    if (checked == 0) errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // SHAPES OF THE DESIGN
  tb_ram_1p_check   #(.WIDTH(128), .DEPTH(864))  u_bank     (.i_clk(clk), .i_trace(trace));
  tb_ram_1p_check   #(.WIDTH(126), .DEPTH(96))   u_synd     (.i_clk(clk), .i_trace(trace));
  tb_ram_1p_check   #(.WIDTH(32),  .DEPTH(128))  u_shadow   (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(57),  .DEPTH(1024)) u_seg      (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(20),  .DEPTH(2048)) u_sect     (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(68),  .DEPTH(64))   u_tab      (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(131), .DEPTH(64))   u_acc      (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(129), .DEPTH(96))   u_meta     (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(41),  .DEPTH(256))  u_chien    (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(32),  .DEPTH(128))  u_ucode    (.i_clk(clk), .i_trace(trace));

  // OTHER TILINGS
  tb_ram_1p_check   #(.WIDTH(256), .DEPTH(64))   u_wide     (.i_clk(clk), .i_trace(trace));
  tb_ram_1p_check   #(.WIDTH(300), .DEPTH(300))  u_odd_1p   (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(100), .DEPTH(200))  u_odd_1r1w (.i_clk(clk), .i_trace(trace));

  // ODD DEPTHS, FLOPS ONLY
  tb_ram_1p_check   #(.WIDTH(24),  .DEPTH(45))   u_rows_1p   (.i_clk(clk), .i_trace(trace));
  tb_ram_1r1w_check #(.WIDTH(40),  .DEPTH(75))   u_rows_1r1w (.i_clk(clk), .i_trace(trace));

endmodule

// Random traffic for one single-port wrapper.
module tb_ram_1p_check #(
  parameter int WIDTH = 128,
  parameter int DEPTH = 256,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk,
  input int   i_trace
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0]  wdata;
  logic [WIDTH-1:0]  rdata;
  logic [ADDR_W-1:0] recent [8];

  // WORD MODEL
  // One cycle of read latency, and the output holds between reads.
  logic [WIDTH-1:0]  model [DEPTH];
  bit                written [DEPTH];
  logic [WIDTH-1:0]  expected;
  bit                expect_known = 1'b0;

  ilc_ram_1p #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .i_clk   (i_clk),
    .i_en    (en),
    .i_we    (we),
    .i_addr  (addr),
    .i_wdata (wdata),
    .o_rdata (rdata)
  );

  // Half of the accesses go to one of the last eight words written, so that
  // most reads return a written word.
  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    foreach (recent[i]) recent[i] = ADDR_W'($urandom_range(DEPTH - 1));
    forever begin
      @(negedge i_clk);
      if (expect_known) begin
        tb_ram.checked++;
        if (rdata !== expected) begin
          tb_ram.errors++;
          $error("%m: read %h, expected %h", rdata, expected);
        end
      end
      en = ($urandom_range(3) != 0);
      we = ($urandom_range(1) == 1);
      addr = ($urandom_range(1) == 1) ? recent[$urandom_range(7)] : ADDR_W'($urandom_range(DEPTH - 1));
      foreach (wdata[i]) wdata[i] = ($urandom_range(1) == 1);
      if (en && we) recent[$urandom_range(7)] = addr;
    end
  end

  always @(posedge i_clk) begin
    if (en && !we) begin
      expected <= model[addr];
      expect_known <= written[addr];
    end
    if (en && we) begin
      model[addr] <= wdata;
      written[addr] <= 1'b1;
    end
  end

  always @(posedge i_clk) if (i_trace != 0) $fdisplay(i_trace, "%m %0t %h", $time, rdata);

endmodule

// Random traffic for one two-port wrapper, with frequent reads of the word being written.
module tb_ram_1r1w_check #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk,
  input int   i_trace
);

  logic              we;
  logic              re;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0]  wdata;
  logic [WIDTH-1:0]  rdata;
  logic [ADDR_W-1:0] recent [8];

  // WORD MODEL
  // A read of the word written in the same cycle returns the old word.
  logic [WIDTH-1:0]  model [DEPTH];
  bit                written [DEPTH];
  logic [WIDTH-1:0]  expected;
  bit                expect_known = 1'b0;

  ilc_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .i_clk   (i_clk),
    .i_we    (we),
    .i_waddr (waddr),
    .i_wdata (wdata),
    .i_re    (re),
    .i_raddr (raddr),
    .o_rdata (rdata)
  );

  initial begin
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    foreach (recent[i]) recent[i] = ADDR_W'($urandom_range(DEPTH - 1));
    forever begin
      @(negedge i_clk);
      if (expect_known) begin
        tb_ram.checked++;
        if (rdata !== expected) begin
          tb_ram.errors++;
          $error("%m: read %h, expected %h", rdata, expected);
        end
      end
      we = ($urandom_range(1) == 1);
      re = ($urandom_range(3) != 0);
      waddr = ($urandom_range(1) == 1) ? recent[$urandom_range(7)] : ADDR_W'($urandom_range(DEPTH - 1));
      case ($urandom_range(3))
        0:       raddr = waddr;
        1:       raddr = ADDR_W'($urandom_range(DEPTH - 1));
        default: raddr = recent[$urandom_range(7)];
      endcase
      foreach (wdata[i]) wdata[i] = ($urandom_range(1) == 1);
      if (we) recent[$urandom_range(7)] = waddr;
    end
  end

  always @(posedge i_clk) begin
    if (re) begin
      expected <= model[raddr];
      expect_known <= written[raddr];
    end
    if (we) begin
      model[waddr] <= wdata;
      written[waddr] <= 1'b1;
    end
  end

  always @(posedge i_clk) if (i_trace != 0) $fdisplay(i_trace, "%m %0t %h", $time, rdata);

endmodule
