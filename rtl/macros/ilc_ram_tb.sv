// Drives both RAM wrappers in several shapes and writes every read word to a trace.
module ilc_ram_tb;

  localparam int CYCLES = 20000;

  logic  clk;
  int    trace;
  string trace_name;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("trace=%s", trace_name)) trace_name = "ram_trace.txt";
    trace = $fopen(trace_name, "w");
    repeat (CYCLES) @(posedge clk);
    $fclose(trace);
    $display("ilc_ram_tb: %0d cycles written to %s", CYCLES, trace_name);
    $finish;
  end

  // SHAPES OF THE DESIGN
  ilc_ram_1p_check   #(.WIDTH(128), .DEPTH(864))  u_bank      (.i_clk(clk), .i_trace(trace));
  ilc_ram_1p_check   #(.WIDTH(126), .DEPTH(96))   u_synd      (.i_clk(clk), .i_trace(trace));
  ilc_ram_1p_check   #(.WIDTH(32),  .DEPTH(128))  u_shadow    (.i_clk(clk), .i_trace(trace));
  ilc_ram_1r1w_check #(.WIDTH(57),  .DEPTH(1024)) u_seg       (.i_clk(clk), .i_trace(trace));
  ilc_ram_1r1w_check #(.WIDTH(20),  .DEPTH(2048)) u_sect      (.i_clk(clk), .i_trace(trace));
  ilc_ram_1r1w_check #(.WIDTH(68),  .DEPTH(64))   u_tab       (.i_clk(clk), .i_trace(trace));
  ilc_ram_1r1w_check #(.WIDTH(131), .DEPTH(64))   u_acc       (.i_clk(clk), .i_trace(trace));
  ilc_ram_1r1w_check #(.WIDTH(129), .DEPTH(96))   u_meta      (.i_clk(clk), .i_trace(trace));
  ilc_ram_1r1w_check #(.WIDTH(41),  .DEPTH(256))  u_chien     (.i_clk(clk), .i_trace(trace));
  ilc_ram_1r1w_check #(.WIDTH(32),  .DEPTH(128))  u_ucode     (.i_clk(clk), .i_trace(trace));

  // OTHER TILINGS
  ilc_ram_1p_check   #(.WIDTH(256), .DEPTH(64))   u_wide      (.i_clk(clk), .i_trace(trace));
  ilc_ram_1p_check   #(.WIDTH(300), .DEPTH(300))  u_odd_1p    (.i_clk(clk), .i_trace(trace));
  ilc_ram_1r1w_check #(.WIDTH(100), .DEPTH(200))  u_odd_1r1w  (.i_clk(clk), .i_trace(trace));

endmodule

// Random traffic for one single-port wrapper.
module ilc_ram_1p_check #(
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

  ilc_ram_1p #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_dut (
    .i_clk   (i_clk),
    .i_en    (en),
    .i_we    (we),
    .i_addr  (addr),
    .i_wdata (wdata),
    .o_rdata (rdata)
  );

  // Half of the accesses go to one of the last eight words written, so that
  // most reads return data and not the unknown of a fresh word.
  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    foreach (recent[i]) recent[i] = ADDR_W'($urandom_range(DEPTH - 1));
    forever begin
      @(negedge i_clk);
      en = ($urandom_range(3) != 0);
      we = ($urandom_range(1) == 1);
      addr = ($urandom_range(1) == 1) ? recent[$urandom_range(7)] : ADDR_W'($urandom_range(DEPTH - 1));
      foreach (wdata[i]) wdata[i] = ($urandom_range(1) == 1);
      if (en && we) recent[$urandom_range(7)] = addr;
    end
  end

  always @(posedge i_clk) $fdisplay(i_trace, "%m %0t %h", $time, rdata);

endmodule

// Random traffic for one two-port wrapper, with frequent reads of the word being written.
module ilc_ram_1r1w_check #(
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

  ilc_ram_1r1w #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_dut (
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

  always @(posedge i_clk) $fdisplay(i_trace, "%m %0t %h", $time, rdata);

endmodule
