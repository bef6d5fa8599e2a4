// Two-port RAM wrapper, one read and one write port, one cycle of read latency.
module ilc_ram_1r1w #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

`ifdef ILC_MACROS
  // MACRO CHOICE
  // Candidates: 0 fakeregfile_128x64, 1 fakeregfile_64x64, 2 fakeregfile_32x46.
  // Areas are those of the Liberty files in thousandths of a square micron.
  function automatic int macro_depth(int kind);
    case (kind)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    return (kind == 2) ? 46 : 64;
  endfunction

  function automatic longint macro_area(int kind);
    case (kind)
      0:       return 275188;
      1:       return 229324;
      default: return 82413;
    endcase
  endfunction

  function automatic longint tiled_area(int kind, int width, int depth);
    int tiles = ((depth + macro_depth(kind) - 1) / macro_depth(kind))
              * ((width + macro_width(kind) - 1) / macro_width(kind));
    return macro_area(kind) * longint'(tiles);
  endfunction

  function automatic int best_kind(int width, int depth);
    int best = 0;
    for (int kind = 1; kind < 3; kind++) begin
      if (tiled_area(kind, width, depth) < tiled_area(best, width, depth)) best = kind;
    end
    return best;
  endfunction

  localparam bit USE_MACROS = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops
    // A read of the address written in the same cycle returns the old word,
    // as the register-file macros do.
    logic [WIDTH-1:0] mem [DEPTH];
    logic [WIDTH-1:0] rdata;

    ilc_ram_rdmux #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH)
    ) u_rdmux (
      .i_mem   (mem),
      .i_addr  (i_raddr),
      .o_rdata (rdata)
    );

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
      if (i_re) o_rdata <= rdata;
    end
  end
`ifdef ILC_MACROS
  else begin : g_macros
    localparam int KIND    = best_kind(WIDTH, DEPTH);
    localparam int M_DEPTH = macro_depth(KIND);
    localparam int M_WIDTH = macro_width(KIND);
    localparam int M_AW    = $clog2(M_DEPTH);
    localparam int ROWS    = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS    = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int ROW_W   = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [M_AW+ROW_W-1:0]   waddr_full;
    logic [M_AW+ROW_W-1:0]   raddr_full;
    logic [COLS*M_WIDTH-1:0] wdata_full;
    logic [COLS*M_WIDTH-1:0] row_rdata [ROWS];
    logic [ROWS-1:0]         row_we;
    logic [ROWS-1:0]         row_re;
    logic [ROWS-1:0]         read_row_q;       // one-hot, row of the last read
    logic                    read_q;
    logic [WIDTH-1:0]        read_data;
    logic [WIDTH-1:0]        hold_q;

    // ADDRESS SPLIT
    always_comb begin
      waddr_full = '0;
      waddr_full[ADDR_W-1:0] = i_waddr;
      raddr_full = '0;
      raddr_full[ADDR_W-1:0] = i_raddr;
      wdata_full = '0;
      wdata_full[WIDTH-1:0] = i_wdata;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_we[r] = i_we && (int'(waddr_full[M_AW +: ROW_W]) == r);
      assign row_re[r] = i_re && (int'(raddr_full[M_AW +: ROW_W]) == r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [M_WIDTH-1:0] rdata_out;

        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk      (i_clk),
            .ren_in    (row_re[r]),
            .raddr_in  (raddr_full[M_AW-1:0]),
            .rdata_out (rdata_out),
            .wclk      (i_clk),
            .wen_in    (row_we[r]),
            .waddr_in  (waddr_full[M_AW-1:0]),
            .wdata_in  (wdata_full[c*M_WIDTH +: M_WIDTH]),
            .wmask_in  ({M_WIDTH{1'b1}})
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk      (i_clk),
            .ren_in    (row_re[r]),
            .raddr_in  (raddr_full[M_AW-1:0]),
            .rdata_out (rdata_out),
            .wclk      (i_clk),
            .wen_in    (row_we[r]),
            .waddr_in  (waddr_full[M_AW-1:0]),
            .wdata_in  (wdata_full[c*M_WIDTH +: M_WIDTH]),
            .wmask_in  ({M_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk      (i_clk),
            .ren_in    (row_re[r]),
            .raddr_in  (raddr_full[M_AW-1:0]),
            .rdata_out (rdata_out),
            .wclk      (i_clk),
            .wen_in    (row_we[r]),
            .waddr_in  (waddr_full[M_AW-1:0]),
            .wdata_in  (wdata_full[c*M_WIDTH +: M_WIDTH]),
            .wmask_in  ({M_WIDTH{1'b1}})
          );
        end

        assign row_rdata[r][c*M_WIDTH +: M_WIDTH] = rdata_out;
      end
    end

    // OUTPUT MUX
    always_ff @(posedge i_clk) begin
      read_q <= i_re;
      if (i_re) read_row_q <= row_re;
    end

    always_comb begin
      read_data = '0;
      for (int r = 0; r < ROWS; r++) begin
        read_data |= row_rdata[r][WIDTH-1:0] & {WIDTH{read_row_q[r]}};
      end
    end

    // The macro output is not specified after a cycle without a read, so the
    // last word read is held here to keep the behaviour of the flops.
    always_ff @(posedge i_clk) begin
      if (read_q) hold_q <= read_data;
    end

    assign o_rdata = read_q ? read_data : hold_q;
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  // The wrapper has no reset, so the first edge, which still sees the
  // enables' power-up state, is not checked: each check looks one edge ahead.
  a_waddr_range: assert property (@(posedge i_clk) 1'b1 |=> (i_we |-> (int'(i_waddr) < DEPTH)))
    else $error("ilc_ram_1r1w: write address out of range");
  a_raddr_range: assert property (@(posedge i_clk) 1'b1 |=> (i_re |-> (int'(i_raddr) < DEPTH)))
    else $error("ilc_ram_1r1w: read address out of range");
`endif

endmodule
