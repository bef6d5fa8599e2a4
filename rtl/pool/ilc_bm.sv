// Inversionless Berlekamp-Massey engine for the binary BCH codes, one iteration per two cycles.
module ilc_bm
  import ilc_pkg::*;
#(
  parameter int TMAX = ilc_pkg::T_MAX  // largest t the engine serves
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_start,
  input  tsel_e                  i_tsel,
  input  logic [SYND_BITS-1:0]   i_synd,
  output logic                   o_idle,
  output logic                   o_done,
  output logic                   o_fail,
  output logic [LAMBDA_BITS-1:0] o_lambda,
  output logic [6:0]             o_degree
);

  localparam int NCOEF = TMAX + 1;
  localparam int NSYND = TMAX;
  localparam int SYND_IDX_W = (NSYND > 1) ? $clog2(NSYND) : 1;
  localparam int PROD_W = 2 * GF_M - 1;
  localparam int ITER_W = 7;
  localparam int LEN_W = 8;
  localparam int POW_STEPS = 8;
  localparam int DELTA_SPAN = 8;                                 // coefficients per copy of delta
  localparam int DELTA_COPIES = (NCOEF + DELTA_SPAN - 1) / DELTA_SPAN;

  typedef logic [GF_M-1:0] gf_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [POW_STEPS-1:0][GF_M-1:0][GF_M-1:0] frob_tab_t;
  typedef logic [PROD_W-1:GF_M][GF_M-1:0] fold_tab_t;

  typedef enum logic [1:0] {
    BM_IDLE = 2'd0,
    BM_DISC = 2'd1,
    BM_UPD  = 2'd2
  } bm_state_e;

  // FIELD HELPERS
  // Column k of FROB[p] is alpha^(k 2^p), so a^(2^p) is a sum of columns.
  function automatic frob_tab_t frob_table();
    frob_tab_t tab;
    for (int p = 0; p < POW_STEPS; p++) begin
      for (int k = 0; k < GF_M; k++) begin
        tab[p][k] = gf_pow_alpha(k * (1 << p));
      end
    end
    return tab;
  endfunction

  function automatic fold_tab_t fold_table();
    fold_tab_t tab;
    for (int k = GF_M; k < PROD_W; k++) begin
      tab[k] = gf_pow_alpha(k);
    end
    return tab;
  endfunction

  localparam frob_tab_t FROB = frob_table();
  localparam fold_tab_t FOLD = fold_table();

  function automatic prod_t clmul(gf_t a, gf_t b);
    prod_t p;
    p = '0;
    for (int i = 0; i < GF_M; i++) begin
      if (b[i]) p = p ^ (prod_t'(a) << i);
    end
    return p;
  endfunction

  function automatic gf_t reduce(prod_t p);
    gf_t r;
    r = p[GF_M-1:0];
    for (int k = GF_M; k < PROD_W; k++) begin
      if (p[k]) r = r ^ FOLD[k];
    end
    return r;
  endfunction

  function automatic gf_t frob(gf_t a, int p);
    gf_t r;
    r = '0;
    for (int k = 0; k < GF_M; k++) begin
      if (a[k]) r = r ^ FROB[p][k];
    end
    return r;
  endfunction

  // STATE
  bm_state_e                state_r;
  logic [ITER_W-1:0]        iter_r;
  logic [ITER_W-1:0]        last_iter_r;
  logic [ITER_W-1:0]        tval_r;
  logic [LEN_W-1:0]         len_r;
  logic                     done_r;
  logic                     fail_r;

  gf_t                      synd_r [NSYND];         // odd syndromes, S(2i+1) at i
  gf_t                      window_r [NCOEF];      // S(2r+1-j) at j
  gf_t                      mul_b_r [NCOEF];       // Lambda bank operand: window in BM_DISC, gamma in BM_UPD
  gf_t                      lambda_r [NCOEF];
  gf_t                      bpoly_r [NCOEF];
  gf_t                      gamma_r;
  gf_t                      delta_r;
  gf_t                      delta_copy_r [DELTA_COPIES];  // delta for the locator update
  gf_t                      next_odd_r;            // S(2r+3)
  gf_t                      next_even_r;           // S(2r+2)

  prod_t                    prod [NCOEF];
  prod_t                    prod_sum;
  gf_t                      lambda_nxt [NCOEF];
  logic                     grow;
  logic [LEN_W-1:0]         len_nxt;
  logic                     last;

  logic [NSYND-1:0]         half_sel_r;            // S(r+1) before squaring, one-hot
  logic [POW_STEPS-1:0]     pow_sel_r;             // its power of two, one-hot
  logic [NSYND-1:0]         odd_sel_r;             // S(2r+3), one-hot
  logic [NSYND-1:0]         half_sel_nxt;
  logic [POW_STEPS-1:0]     pow_sel_nxt;
  logic [NSYND-1:0]         odd_sel_nxt;
  gf_t                      half_synd;
  gf_t                      even_synd;
  gf_t                      odd_synd;

  // SHARED MULTIPLIERS
  // The Lambda bank serves the discrepancy in BM_DISC and gamma*Lambda in BM_UPD.
  // Its operand is chosen a cycle ahead into mul_b_r, so the discrepancy
  // starts from registers and not from a state decode and a gamma net that
  // fan out to every multiplier.
  always_comb begin
    prod_sum = '0;
    for (int j = 0; j < NCOEF; j++) begin
      prod[j] = clmul(lambda_r[j], mul_b_r[j]);
      prod_sum = prod_sum ^ prod[j];
    end
  end

  // LOCATOR UPDATE
  // Every coefficient takes delta, so each group of DELTA_SPAN reads its own
  // copy of the register. One register would drive some 1,000 gates a bit,
  // and its buffer tree made this the engine's worst path in the full design.
  always_comb begin
    lambda_nxt[0] = reduce(prod[0]);
    for (int j = 1; j < NCOEF; j++) begin
      lambda_nxt[j] = reduce(prod[j] ^ clmul(delta_copy_r[j/DELTA_SPAN], bpoly_r[j-1]));
    end
  end

  assign grow = (delta_r != '0) && (len_r <= LEN_W'(iter_r));
  assign len_nxt = {iter_r, 1'b1} - len_r;
  assign last = (iter_r == last_iter_r);

  // NEXT SYNDROME PAIR
  // S(2r+2) is S(r+1) squared, and S(r+1) = S(o)^(2^b) with r+1 = o 2^b, o odd.
  // The selects for iteration r are worked out from r in the cycle before
  // BM_DISC and registered one-hot, because the index arithmetic in front of
  // the 72-way syndrome select did not fit in one cycle.
  always_comb begin
    logic [ITER_W-1:0]     v;
    logic [2:0]            zeros;
    logic                  found;
    logic [2:0]            half_pow;
    logic [SYND_IDX_W-1:0] half_idx;
    v = (state_r == BM_IDLE) ? ITER_W'(1) : iter_r + ITER_W'(2);
    zeros = '0;
    found = 1'b0;
    for (int b = 0; b < ITER_W; b++) begin
      if (!found && v[b]) begin
        zeros = 3'(b);
        found = 1'b1;
      end
    end
    half_pow = zeros + 3'd1;
    half_idx = SYND_IDX_W'(v >> half_pow);
    for (int i = 0; i < NSYND; i++) begin
      half_sel_nxt[i] = half_idx == SYND_IDX_W'(i);
      odd_sel_nxt[i] = (i > 0) && (v == ITER_W'(i));
    end
    for (int p = 0; p < POW_STEPS; p++) begin
      pow_sel_nxt[p] = (p > 0) && (half_pow == 3'(p));
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == BM_IDLE && i_start) || (state_r == BM_UPD && !last)) begin
      half_sel_r <= half_sel_nxt;
      pow_sel_r <= pow_sel_nxt;
      odd_sel_r <= odd_sel_nxt;
    end
  end

  always_comb begin
    half_synd = '0;
    odd_synd = '0;
    for (int i = 0; i < NSYND; i++) begin
      if (half_sel_r[i]) half_synd = half_synd | synd_r[i];
      if (odd_sel_r[i]) odd_synd = odd_synd | synd_r[i];
    end
    even_synd = '0;
    for (int p = 1; p < POW_STEPS; p++) begin
      if (pow_sel_r[p]) even_synd = even_synd | frob(half_synd, p);
    end
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BM_IDLE;
      iter_r <= '0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        BM_IDLE: begin
          if (i_start) begin
            state_r <= BM_DISC;
            iter_r <= '0;
          end
        end
        BM_DISC: begin
          state_r <= BM_UPD;
        end
        default: begin
          if (last) begin
            state_r <= BM_IDLE;
            done_r <= 1'b1;
            fail_r <= (grow ? len_nxt : len_r) > LEN_W'(tval_r);
          end else begin
            state_r <= BM_DISC;
            iter_r <= iter_r + ITER_W'(1);
          end
        end
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge i_clk) begin
    if (state_r == BM_IDLE && i_start) begin
      for (int i = 0; i < NSYND; i++) begin
        synd_r[i] <= i_synd[i*GF_M+:GF_M];
      end
      for (int j = 0; j < NCOEF; j++) begin
        window_r[j] <= (j == 0) ? i_synd[GF_M-1:0] : '0;
        mul_b_r[j] <= (j == 0) ? i_synd[GF_M-1:0] : '0;
        lambda_r[j] <= (j == 0) ? gf_t'(1) : '0;
        bpoly_r[j] <= (j == 0) ? gf_t'(1) : '0;
      end
      gamma_r <= gf_t'(1);
      len_r <= '0;
      tval_r <= ITER_W'(t_of(i_tsel));
      last_iter_r <= ITER_W'(t_of(i_tsel) - 1);
    end

    if (state_r == BM_DISC) begin
      delta_r <= reduce(prod_sum);
      for (int i = 0; i < DELTA_COPIES; i++) delta_copy_r[i] <= reduce(prod_sum);
      next_odd_r <= odd_synd;
      next_even_r <= even_synd;
      for (int j = 0; j < NCOEF; j++) mul_b_r[j] <= gamma_r;
    end

    if (state_r == BM_UPD) begin
      lambda_r <= lambda_nxt;
      window_r[0] <= next_odd_r;
      window_r[1] <= next_even_r;
      mul_b_r[0] <= next_odd_r;
      mul_b_r[1] <= next_even_r;
      for (int j = 2; j < NCOEF; j++) begin
        window_r[j] <= window_r[j-2];
        mul_b_r[j] <= window_r[j-2];
      end
      if (grow) begin
        bpoly_r[0] <= '0;
        for (int j = 1; j < NCOEF; j++) begin
          bpoly_r[j] <= lambda_r[j-1];
        end
        gamma_r <= delta_r;
        len_r <= len_nxt;
      end else begin
        bpoly_r[0] <= '0;
        bpoly_r[1] <= '0;
        for (int j = 2; j < NCOEF; j++) begin
          bpoly_r[j] <= bpoly_r[j-2];
        end
      end
    end
  end

  // OUTPUTS
  assign o_idle = (state_r == BM_IDLE);
  assign o_done = done_r;
  assign o_fail = fail_r;
  assign o_degree = (len_r > LEN_W'(TMAX)) ? 7'h7f : len_r[6:0];

  always_comb begin
    o_lambda = '0;
    for (int j = 0; j < NCOEF; j++) begin
      o_lambda[j*GF_M+:GF_M] = lambda_r[j];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (TMAX < 1 || TMAX > T_MAX) $fatal(1, "ilc_bm: TMAX must be 1 to %0d", T_MAX);
  end

  a_tsel_size: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (t_of(i_tsel) <= TMAX))
    else $error("ilc_bm: t above the engine's TMAX");
  a_start_when_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle)
    else $error("ilc_bm: start while busy");
  a_done_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_idle)
    else $error("ilc_bm: done outside idle");
  a_lambda0_nonzero: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (lambda_r[0] != '0))
    else $error("ilc_bm: Lambda_0 is zero");
  a_iter_range: assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != BM_IDLE) |-> (iter_r < ITER_W'(TMAX)))
    else $error("ilc_bm: iteration count out of range");
`endif

endmodule
