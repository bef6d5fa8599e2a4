// Odd syndromes S1 to S143 of a bit stream taken W bits a cycle.
module ilc_synd_core
  import ilc_pkg::*;
#(
  parameter int W = 32,
  parameter bit DATA_REG = 1'b0  // register the word's nibble sums one cycle ahead of the accumulators
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_clear,
  input  logic                 i_valid,
  input  logic [W-1:0]         i_data,
  output logic [SYND_BITS-1:0] o_synd
);

  typedef logic [GF_M-1:0][GF_M-1:0] acc_mat_t;  // [out bit] mask over accumulator bits
  typedef logic [GF_M-1:0][W-1:0]    data_mat_t;  // [out bit] mask over word bits

  logic [SYND_BITS-1:0] synd_r;

  // CONSTANT MATRICES
  // Accumulator times alpha^(jW), one column per accumulator bit.
  function automatic acc_mat_t acc_matrix(int j);
    acc_mat_t        m;
    logic [GF_M-1:0] step;
    logic [GF_M-1:0] col;
    step = gf_pow_alpha(j * W);
    for (int a = 0; a < GF_M; a++) begin
      col = gf_mul(step, gf_pow_alpha(a));
      for (int b = 0; b < GF_M; b++) m[b][a] = col[b];
    end
    return m;
  endfunction

  // Word bit k weighs alpha^(jk).
  function automatic data_mat_t data_matrix(int j);
    data_mat_t       m;
    logic [GF_M-1:0] aj;
    logic [GF_M-1:0] p;
    aj = gf_pow_alpha(j);
    p = GF_M'(1);
    for (int k = 0; k < W; k++) begin
      for (int b = 0; b < GF_M; b++) m[b][k] = p[b];
      p = gf_mul(p, aj);
    end
    return m;
  endfunction

  // Each nibble of the word has a sum for every nonzero pattern of its bits,
  // sum g * 15 + p - 1 for nibble g and pattern p.
  localparam int NIBBLES = (W + 3) / 4;
  localparam int SUMS = NIBBLES * 15;

  typedef logic [GF_M-1:0][SUMS-1:0] sum_mat_t;  // [out bit] mask over nibble sums

  function automatic sum_mat_t sum_matrix(int j);
    sum_mat_t             m;
    data_mat_t            d;
    logic [4*NIBBLES-1:0] row;
    logic [3:0]           pattern;
    d = data_matrix(j);
    m = '0;
    for (int b = 0; b < GF_M; b++) begin
      row = (4 * NIBBLES)'(d[b]);
      for (int g = 0; g < NIBBLES; g++) begin
        pattern = row[4*g+:4];
        if (pattern != '0) m[b][g*15+int'(pattern)-1] = 1'b1;
      end
    end
    return m;
  endfunction

  logic [SYND_BITS-1:0] synd_nxt;
  logic [SYND_BITS-1:0] prod_add;
  logic                 acc_clear;
  logic                 acc_valid;

  // PRODUCT STAGE
  // With DATA_REG the word's fan-out ends in the nibble sums, and the wide
  // XOR trees start at their register.
  if (DATA_REG) begin : g_prod_reg
    logic [4*NIBBLES-1:0] data;
    logic [SUMS-1:0]      sum;
    logic [SUMS-1:0]      sum_r;
    logic                 clear_r;
    logic                 valid_r;

    always_comb begin
      data = (4 * NIBBLES)'(i_data);
      for (int g = 0; g < NIBBLES; g++) begin
        for (int p = 1; p < 16; p++) sum[g*15+p-1] = ^(data[4*g+:4] & 4'(p));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
        clear_r <= 1'b0;
      end else begin
        valid_r <= i_valid;
        if (i_valid) clear_r <= i_clear;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid) sum_r <= sum;
    end

    for (genvar i = 0; i < NUM_SYND; i++) begin : g_sum
      localparam sum_mat_t SUM_M = sum_matrix(2 * i + 1);

      for (genvar b = 0; b < GF_M; b++) begin : g_bit
        assign prod_add[GF_M*i+b] = ^(sum_r & SUM_M[b]);
      end
    end

    assign acc_clear = clear_r;
    assign acc_valid = valid_r;
  end else begin : g_prod_comb
    for (genvar i = 0; i < NUM_SYND; i++) begin : g_word
      localparam data_mat_t DATA_M = data_matrix(2 * i + 1);

      for (genvar b = 0; b < GF_M; b++) begin : g_bit
        assign prod_add[GF_M*i+b] = ^(i_data & DATA_M[b]);
      end
    end

    assign acc_clear = i_clear;
    assign acc_valid = i_valid;
  end

  // ONE SYNDROME PER ODD J
  for (genvar i = 0; i < NUM_SYND; i++) begin : g_synd
    localparam acc_mat_t ACC_M = acc_matrix(2 * i + 1);

    logic [GF_M-1:0] acc;

    assign acc = acc_clear ? '0 : synd_r[GF_M*i+:GF_M];

    for (genvar b = 0; b < GF_M; b++) begin : g_bit
      assign synd_nxt[GF_M*i+b] = (^(acc & ACC_M[b])) ^ prod_add[GF_M*i+b];
    end
  end

  // ACCUMULATORS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synd_r <= '0;
    end else if (acc_valid) begin
      synd_r <= synd_nxt;
    end
  end

  assign o_synd = synd_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_inputs_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !$isunknown({i_clear, i_data}))
    else $error("ilc_synd_core: unknown word while valid");
`endif

endmodule
