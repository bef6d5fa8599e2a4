// Chien search datapath, 32 positions a cycle from position 0 upward.
module ilc_chien_search
  import ilc_pkg::*;
  import ilc_chien_pkg::*;
#(
  parameter int GROUPS = 4,
  parameter int TMAX = ilc_pkg::T_MAX  // largest t the search serves
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_load,    // take the locator; the engine is idle
  input  logic                   i_start,   // and search it
  input  logic [GF_M*(TMAX+1)-1:0] i_lambda,
  input  logic [BLOCK_W-1:0]     i_last_block,
  input  logic [LANES-1:0]       i_last_lanes,
  input  logic                   i_stop,
  output logic                   o_busy,
  output logic                   o_valid,
  output logic [BLOCK_W-1:0]     o_block,
  output logic                   o_last,
  output logic [LANES-1:0]       o_roots,
  output logic [LANE_W:0]        o_count
);

  localparam int COEFS = TMAX + 1;
  localparam int COEF_BITS = GF_M * COEFS;
  localparam int GROUP_COEFS = (COEFS + GROUPS - 1) / GROUPS;

  // ISSUE
  logic                   run_r;
  logic [BLOCK_W-1:0]     block_r;
  logic [BLOCK_W-1:0]     last_block_r;
  logic [LANES-1:0]       last_lanes_r;
  logic [COEF_BITS-1:0]   coef_r;
  logic [COEF_BITS-1:0]   coef_nxt;
  logic                   issue_last;

  assign issue_last = (block_r == last_block_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (i_start) begin
      run_r <= 1'b1;
    end else if (i_stop || (run_r && issue_last)) begin
      run_r <= 1'b0;
    end
  end

  // The locator is loaded on every start of the engine, apply jobs included,
  // so the wide load does not wait for the job type.
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      block_r <= '0;
      last_block_r <= i_last_block;
      last_lanes_r <= i_last_lanes;
      coef_r <= i_lambda;
    end else if (run_r) begin
      block_r <= block_r + BLOCK_W'(1);
      coef_r <= coef_nxt;
    end
  end

  // Coefficient j steps by alpha^(-32 j) every block.
  for (genvar j = 0; j < COEFS; j++) begin : g_step
    localparam logic [GF_M-1:0][GF_M-1:0] STEP = mul_rows(pow_inv(LANES * j));
    for (genvar m = 0; m < GF_M; m++) begin : g_bit
      assign coef_nxt[GF_M*j+m] = ^(coef_r[GF_M*j+:GF_M] & STEP[m]);
    end
  end

  // STAGE 1: PARTIAL SUMS
  logic                                  s1_valid_r;
  logic [BLOCK_W-1:0]                    s1_block_r;
  logic                                  s1_last_r;
  logic [LANES-1:0][GROUPS-1:0][GF_M-1:0] part_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= run_r && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_block_r <= block_r;
    s1_last_r <= issue_last;
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    localparam logic [GF_M-1:0][LAMBDA_BITS-1:0] EVAL = eval_rows(k);
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int LO = GF_M * GROUP_COEFS * g;
      localparam int HI = (GF_M * GROUP_COEFS * (g + 1) > COEF_BITS) ?
                          COEF_BITS - 1 : GF_M * GROUP_COEFS * (g + 1) - 1;
      // A small TMAX can leave the last groups without coefficients.
      if (LO < COEF_BITS) begin : g_sum
        for (genvar m = 0; m < GF_M; m++) begin : g_bit
          always_ff @(posedge i_clk) begin
            part_r[k][g][m] <= ^(coef_r[HI:LO] & EVAL[m][HI:LO]);
          end
        end
      end else begin : g_empty
        always_ff @(posedge i_clk) begin
          part_r[k][g] <= '0;
        end
      end
    end
  end

  // STAGE 2: ROOT FLAGS
  logic               s2_valid_r;
  logic [BLOCK_W-1:0] s2_block_r;
  logic               s2_last_r;
  logic [LANES-1:0]   s2_roots_r;
  logic [LANES-1:0]   roots;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [GF_M-1:0] sum;
      sum = '0;
      for (int g = 0; g < GROUPS; g++) sum = sum ^ part_r[k][g];
      roots[k] = (sum == '0) && (!s1_last_r || last_lanes_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_block_r <= s1_block_r;
    s2_last_r <= s1_last_r;
    s2_roots_r <= roots;
  end

  // STAGE 3: COUNT
  logic               s3_valid_r;
  logic [BLOCK_W-1:0] s3_block_r;
  logic               s3_last_r;
  logic [LANES-1:0]   s3_roots_r;
  logic [LANE_W:0]    s3_count_r;
  logic [LANE_W:0]    count;

  always_comb begin
    count = '0;
    for (int k = 0; k < LANES; k++) count = count + (LANE_W + 1)'(s2_roots_r[k]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_block_r <= s2_block_r;
    s3_last_r <= s2_last_r;
    s3_roots_r <= s2_roots_r;
    s3_count_r <= count;
  end

  // OUTPUTS
  assign o_valid = s3_valid_r;
  assign o_block = s3_block_r;
  assign o_last = s3_last_r;
  assign o_roots = s3_roots_r;
  assign o_count = s3_count_r;
  assign o_busy = run_r || s1_valid_r || s2_valid_r || s3_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_load: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_load)
    else $error("ilc_chien_search: search started without a load");
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
    else $error("ilc_chien_search: start while busy");
  a_load_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !o_busy)
    else $error("ilc_chien_search: locator loaded while busy");
  a_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                            s3_valid_r |-> (int'(s3_count_r) == $countones(s3_roots_r)))
    else $error("ilc_chien_search: root count differs from the flags");
  a_last_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                (s3_valid_r && s3_last_r) |=> !s3_valid_r)
    else $error("ilc_chien_search: block after the last block");
`endif

endmodule
