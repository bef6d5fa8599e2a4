// Start column of a read, sector times L plus S + P for a metadata-only read, over two cycles.
module ilc_seq_col
  import ilc_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic  [ DIE_W-1:0] i_die,
    input  logic  [SECT_W-1:0] i_sector,
    input  mode_t              i_mode,
    output logic               o_valid,
    output logic  [ DIE_W-1:0] o_die,
    output logic  [      15:0] o_col
);

  localparam int COL_W = 16;

  logic                valid0_r;
  logic [   DIE_W-1:0] die0_r;
  logic [  SECT_W-1:0] sector0_r;
  logic [SECLEN_W-1:0] len0_r;
  logic                meta0_r;
  logic [SECLEN_W-1:0] code0_r;
  logic                valid1_r;
  logic [   DIE_W-1:0] die1_r;
  logic [   COL_W-1:0] part1_r   [3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid0_r <= 1'b0;
      valid1_r <= 1'b0;
    end else begin
      valid0_r <= i_valid;
      valid1_r <= valid0_r;
    end
  end

  // PARTIAL PRODUCTS
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      die0_r <= i_die;
      sector0_r <= i_sector;
      len0_r <= flash_bytes(i_mode);
      meta0_r <= i_mode.kind == KIND_META;
      code0_r <= code_bytes(i_mode);
    end
    die1_r <= die0_r;
    part1_r[0] <= (sector0_r[0] ? COL_W'(len0_r) : '0) + (sector0_r[1] ? COL_W'(len0_r) << 1 : '0);
    part1_r[1] <= (sector0_r[2] ? COL_W'(len0_r) << 2 : '0) + (sector0_r[3] ? COL_W'(len0_r) << 3 : '0);
    part1_r[2] <= (sector0_r[4] ? COL_W'(len0_r) << 4 : '0) + (meta0_r ? COL_W'(code0_r) : '0);
  end

  assign o_valid = valid1_r;
  assign o_die   = die1_r;
  assign o_col   = part1_r[0] + part1_r[1] + part1_r[2];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The last sector of a page starts below the page's 32 x 1,168 bytes.
  a_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> int'(o_col) < 32 * 1168)
  else $error("ilc_seq_col: start column past the page");
`endif

endmodule
