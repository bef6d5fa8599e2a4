// Single-port RAM wrapper with one cycle of read latency and no write mask.
module ilc_ram_1p #(
  parameter int WIDTH = 128,
  parameter int DEPTH = 256,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

`ifdef ILC_MACROS
  // MACRO CHOICE
  // Candidates: 0 fakeram_256x128, 1 fakeram7_64x256, 2 fakeram7_256x256.
  // Areas are those of the Liberty files in thousandths of a square micron.
  function automatic int macro_depth(int kind);
    return (kind == 1) ? 64 : 256;
  endfunction

  function automatic int macro_width(int kind);
    return (kind == 0) ? 128 : 256;
  endfunction

  function automatic longint macro_area(int kind);
    case (kind)
      0:       return 1375941;
      1:       return 1517411;
      default: return 2751883;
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
    logic [WIDTH-1:0] mem [DEPTH];
    logic [WIDTH-1:0] rdata;

    ilc_ram_rdmux #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH)
    ) u_rdmux (
      .i_mem   (mem),
      .i_addr  (i_addr),
      .o_rdata (rdata)
    );

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= rdata;
        end
      end
    end
  end
`ifdef ILC_MACROS
  else begin : g_macros
    localparam int KIND   = best_kind(WIDTH, DEPTH);
    localparam int M_DEPTH = macro_depth(KIND);
    localparam int M_WIDTH = macro_width(KIND);
    localparam int M_AW   = $clog2(M_DEPTH);
    localparam int ROWS   = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS   = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int ROW_W  = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [M_AW+ROW_W-1:0]     addr_full;
    logic [M_AW-1:0]           macro_addr;
    logic [ROW_W-1:0]          row;
    logic [COLS*M_WIDTH-1:0]   wdata_full;
    logic [COLS*M_WIDTH-1:0]   row_rdata [ROWS];
    logic [ROWS-1:0]           row_ce;
    logic [ROWS-1:0]           read_row_q;       // one-hot, row of the last read
    logic                      read_q;
    logic [WIDTH-1:0]          read_data;
    logic [WIDTH-1:0]          hold_q;

    // ADDRESS SPLIT
    always_comb begin
      addr_full = '0;
      addr_full[ADDR_W-1:0] = i_addr;
      wdata_full = '0;
      wdata_full[WIDTH-1:0] = i_wdata;
    end

    assign macro_addr = addr_full[M_AW-1:0];
    assign row        = addr_full[M_AW +: ROW_W];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_ce[r] = i_en && (int'(row) == r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [M_WIDTH-1:0] rd_out;

        if (KIND == 0) begin : g_256x128
          fakeram_256x128 u_macro (
            .clk     (i_clk),
            .ce_in   (row_ce[r]),
            .we_in   (i_we),
            .addr_in (macro_addr),
            .wd_in   (wdata_full[c*M_WIDTH +: M_WIDTH]),
            .rd_out  (rd_out)
          );
        end else if (KIND == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk     (i_clk),
            .ce_in   (row_ce[r]),
            .we_in   (i_we),
            .addr_in (macro_addr),
            .wd_in   (wdata_full[c*M_WIDTH +: M_WIDTH]),
            .rd_out  (rd_out)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk     (i_clk),
            .ce_in   (row_ce[r]),
            .we_in   (i_we),
            .addr_in (macro_addr),
            .wd_in   (wdata_full[c*M_WIDTH +: M_WIDTH]),
            .rd_out  (rd_out)
          );
        end

        assign row_rdata[r][c*M_WIDTH +: M_WIDTH] = rd_out;
      end
    end

    // OUTPUT MUX
    always_ff @(posedge i_clk) begin
      read_q <= i_en && !i_we;
      if (i_en && !i_we) read_row_q <= row_ce;
    end

    always_comb begin
      read_data = '0;
      for (int r = 0; r < ROWS; r++) begin
        read_data |= row_rdata[r][WIDTH-1:0] & {WIDTH{read_row_q[r]}};
      end
    end

    // The macro output is not specified after a write or an idle cycle, so
    // the last word read is held here to keep the behaviour of the flops.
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
  a_addr_range: assert property (@(posedge i_clk) 1'b1 |=> (i_en |-> (int'(i_addr) < DEPTH)))
    else $error("ilc_ram_1p: address out of range");
`endif

endmodule
