// Records, code geometry and field constants of the Chien engine.
package ilc_chien_pkg;
  import ilc_pkg::*;

  // SIZES
  localparam int LANES = 32;  // positions per search cycle
  localparam int LANE_W = $clog2(LANES);
  localparam int MAX_CODE_BITS = 8 * (1024 + 126);
  localparam int BLOCK_W = $clog2((MAX_CODE_BITS + LANES - 1) / LANES);
  localparam int STORE_DEPTH = 256;
  localparam int STORE_W = $clog2(STORE_DEPTH);
  localparam int MAX_APPLY = 128;
  localparam int RCOUNT_W = 8;
  localparam int HALF_W = $clog2(2 * SLOT_WORDS);

  // RECORDS
  // Roots of one block of 32 positions, bit k for position 32 block + k.
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [LANES-1:0]   roots;
  } entry_t;

  typedef struct packed {
    chien_op_e            op;
    logic [SLOT_W-1:0]    slot;
    logic [TAG_W-1:0]     tag;
    mode_t                mode;
    logic [STORE_W-1:0]   entries;
    logic [RCOUNT_W-1:0]  count;
  } fix_job_t;

  typedef struct packed {
    chien_op_e            op;
    logic [SLOT_W-1:0]    slot;
    logic [TAG_W-1:0]     tag;
    mode_t                mode;
    logic [RCOUNT_W-1:0]  count;
  } rc_job_t;

  typedef struct packed {
    chien_op_e            op;
    logic [SLOT_W-1:0]    slot;
    logic [TAG_W-1:0]     tag;
    logic                 ok;
    logic [RCOUNT_W-1:0]  count;
  } chien_res_t;

  // CODE GEOMETRY
  function automatic logic [GF_M-1:0] code_bits(mode_t mode);
    logic [SECLEN_W-1:0] bytes;
    bytes = code_bytes(mode);
    return {bytes[GF_M-4:0], 3'b000};
  endfunction

  function automatic logic [BLOCK_W-1:0] last_block(mode_t mode);
    return BLOCK_W'((code_bits(mode) - GF_M'(1)) >> LANE_W);
  endfunction

  // Lanes of the last block that lie inside the code.
  function automatic logic [LANES-1:0] last_lanes(mode_t mode);
    logic [LANE_W-1:0] tail;
    tail = LANE_W'(code_bits(mode));
    return (tail == '0) ? '1 : ((LANES'(1'b1) << tail) - LANES'(1'b1));
  endfunction

  function automatic logic [6:0] t_value(tsel_e tsel);
    return 7'(t_of(tsel));
  endfunction

  function automatic logic [WORD_W-1:0] last_word(mode_t mode);
    logic [SECLEN_W-1:0] last_byte;
    last_byte = code_bytes(mode) - SECLEN_W'(1);
    return WORD_W'(last_byte >> 4);
  endfunction

  function automatic logic [HALF_W-1:0] last_half(mode_t mode);
    logic [SECLEN_W-1:0] last_byte;
    last_byte = code_bytes(mode) - SECLEN_W'(1);
    return HALF_W'(last_byte >> 3);
  endfunction

  // Zero bytes in front of the codeword that align its end to a 64-bit beat.
  function automatic logic [2:0] front_pad(mode_t mode);
    return 3'd0 - 3'(code_bytes(mode));
  endfunction

  // Syndromes S1..S(2t-1) in the packed syndrome vector.
  function automatic logic [SYND_BITS-1:0] synd_mask(tsel_e tsel);
    logic [SYND_BITS-1:0] mask;
    mask = '0;
    for (int i = 0; i < NUM_SYND; i++) begin
      if (i < t_of(tsel)) mask[GF_M*i+:GF_M] = '1;
    end
    return mask;
  endfunction

  // FIELD CONSTANTS
  // alpha^-1 is p(x) / x because p(0) = 1.
  localparam logic [GF_M-1:0] ALPHA_INV = GF_POLY[GF_M:1];

  function automatic logic [GF_M-1:0] mul_alpha(logic [GF_M-1:0] a);
    return a[GF_M-1] ? ((a << 1) ^ GF_POLY[GF_M-1:0]) : (a << 1);
  endfunction

  // alpha^-e for e >= 0.
  function automatic logic [GF_M-1:0] pow_inv(int e);
    logic [GF_M-1:0] result;
    logic [GF_M-1:0] base;
    result = GF_M'(1);
    base = ALPHA_INV;
    for (int b = 0; b < 31; b++) begin
      if (e[b]) result = gf_mul(result, base);
      base = gf_mul(base, base);
    end
    return result;
  endfunction

  // Constant multiply as rows: output bit m is the parity of the input bits set in row m.
  function automatic logic [GF_M-1:0][GF_M-1:0] mul_rows(logic [GF_M-1:0] c);
    logic [GF_M-1:0][GF_M-1:0] rows;
    logic [GF_M-1:0]           col;
    col = c;
    for (int b = 0; b < GF_M; b++) begin
      for (int m = 0; m < GF_M; m++) rows[m][b] = col[m];
      col = mul_alpha(col);
    end
    return rows;
  endfunction

  // Rows of Lambda(alpha^-k) over the packed coefficient vector.
  function automatic logic [GF_M-1:0][LAMBDA_BITS-1:0] eval_rows(int k);
    logic [GF_M-1:0][LAMBDA_BITS-1:0] rows;
    logic [GF_M-1:0][GF_M-1:0]        term;
    logic [GF_M-1:0]                  step;
    logic [GF_M-1:0]                  c;
    for (int m = 0; m < GF_M; m++) rows[m] = '0;
    step = pow_inv(k);
    c = GF_M'(1);
    for (int j = 0; j <= T_MAX; j++) begin
      term = mul_rows(c);
      for (int m = 0; m < GF_M; m++) rows[m][GF_M*j+:GF_M] = term[m];
      c = gf_mul(c, step);
    end
    return rows;
  endfunction

endpackage
