// Recompute pass: re-reads a corrected codeword and checks its syndromes.
module ilc_chien_rc
  import ilc_pkg::*;
  import ilc_chien_pkg::*;
#(
  parameter int TMAX = ilc_pkg::T_MAX  // largest t the recompute checks
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic              i_job_valid,
  output logic              o_job_ready,
  input  rc_job_t           i_job,

  output logic              o_rc_valid,
  input  logic              i_rc_ready,
  output word_req_t         o_rc_req,
  input  logic              i_rc_rvalid,
  input  logic [AXI_DW-1:0] i_rc_rdata,

  output logic              o_res_valid,
  input  logic              i_res_ready,
  output chien_res_t        o_res
);

  localparam int BEAT_W = AXI_DW / 2;
  localparam int BEAT_BYTES = BEAT_W / 8;
  localparam logic [SYND_BITS-1:0] SIZE_MASK = SYND_BITS'({GF_M * TMAX{1'b1}});

  typedef enum logic [1:0] {
    RC_IDLE,
    RC_RUN,
    RC_RES
  } rc_state_e;

  // JOB
  rc_state_e           state_r;
  chien_op_e           op_r;
  logic [SLOT_W-1:0]   slot_r;
  logic [TAG_W-1:0]    tag_r;
  tsel_e               tsel_r;
  logic [RCOUNT_W-1:0] count_r;
  logic [WORD_W-1:0]   last_word_r;
  logic [HALF_W-1:0]   last_half_r;
  logic [2:0]          pad_r;
  logic                job_take;
  logic                synd_done_r;
  logic                res_ok_r;
  logic                synd_zero;

  assign o_job_ready = (state_r == RC_IDLE);
  assign job_take = i_job_valid && o_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RC_IDLE;
    end else begin
      case (state_r)
        RC_IDLE: if (job_take) state_r <= (i_job.op == CH_LIST || i_job.op == CH_FLIP) ? RC_RES : RC_RUN;
        RC_RUN:  if (synd_done_r) state_r <= RC_RES;
        RC_RES:  if (i_res_ready) state_r <= RC_IDLE;
        default: state_r <= RC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      op_r <= i_job.op;
      slot_r <= i_job.slot;
      tag_r <= i_job.tag;
      tsel_r <= i_job.mode.tsel;
      count_r <= i_job.count;
      last_word_r <= last_word(i_job.mode);
      last_half_r <= last_half(i_job.mode);
      pad_r <= front_pad(i_job.mode);
    end
  end

  // WORD READS
  // One read every other cycle, so words return no faster than the
  // 64-bit syndrome input takes them.
  logic              rq_valid_r;
  logic              rq_more_r;
  logic [WORD_W-1:0] rq_word_r;
  logic              rq_take;

  assign rq_take = rq_valid_r && i_rc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
      rq_more_r <= 1'b0;
      rq_word_r <= '0;
    end else if (job_take) begin
      rq_valid_r <= (i_job.op != CH_LIST) && (i_job.op != CH_FLIP);
      rq_more_r <= 1'b0;
      rq_word_r <= '0;
    end else if (rq_take) begin
      rq_valid_r <= 1'b0;
      rq_more_r <= (rq_word_r != last_word_r);
      rq_word_r <= rq_word_r + WORD_W'(1);
    end else if (rq_more_r) begin
      rq_valid_r <= 1'b1;
      rq_more_r <= 1'b0;
    end
  end

  assign o_rc_valid = rq_valid_r;
  assign o_rc_req.slot = slot_r;
  assign o_rc_req.word = rq_word_r;
  assign o_rc_req.we = 1'b0;
  assign o_rc_req.wdata = '0;

  // BEATS
  logic [BEAT_W-1:0]   hold_r;
  logic                hold_valid_r;
  logic [HALF_W-1:0]   half_r;
  logic [BEAT_W-1:0]   carry_r;
  logic                src_valid;
  logic [BEAT_W-1:0]   src;
  logic [BEAT_W-1:0]   src_order;
  logic                beat_valid_r;
  logic                beat_first_r;
  logic                beat_last_r;
  logic [BEAT_W-1:0]   beat_r;
  logic                synd_last_r;  // last beat in the core's product stage

  assign src_valid = i_rc_rvalid || hold_valid_r;
  assign src = i_rc_rvalid ? i_rc_rdata[BEAT_W-1:0] : hold_r;

  // Byte lane 0 is the earliest codeword byte and goes to the top.
  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      src_order[8*(BEAT_BYTES-1-b)+:8] = src[8*b+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      beat_valid_r <= 1'b0;
      beat_first_r <= 1'b0;
      beat_last_r <= 1'b0;
      synd_last_r <= 1'b0;
      synd_done_r <= 1'b0;
      half_r <= '0;
    end else begin
      hold_valid_r <= i_rc_rvalid && (half_r != last_half_r);
      beat_valid_r <= src_valid;
      synd_last_r <= beat_valid_r && beat_last_r;
      synd_done_r <= synd_last_r;
      if (src_valid) begin
        beat_first_r <= (half_r == '0);
        beat_last_r <= (half_r == last_half_r);
      end
      if (job_take) begin
        half_r <= '0;
      end else if (src_valid) begin
        half_r <= half_r + HALF_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rc_rvalid) hold_r <= i_rc_rdata[AXI_DW-1:BEAT_W];
    if (job_take) begin
      carry_r <= '0;
    end else if (src_valid) begin
      carry_r <= src_order;
    end
    if (src_valid) beat_r <= BEAT_W'({carry_r, src_order} >> {pad_r, 3'b000});
  end

  // SYNDROMES
  // The core registers the beat's nibble sums before it forms the syndromes,
  // which splits the XOR tree and delays the syndromes by one cycle.
  logic [SYND_BITS-1:0] synd;

  ilc_synd_core #(
    .W       (BEAT_W),
    .DATA_REG(1'b1)
  ) u_synd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(beat_valid_r && beat_first_r),
    .i_valid(beat_valid_r),
    .i_data (beat_r),
    .o_synd (synd)
  );

  // Syndromes past TMAX are left out, so synthesis drops their logic.
  assign synd_zero = ((synd & synd_mask(tsel_r) & SIZE_MASK) == '0);

  always_ff @(posedge i_clk) begin
    if (synd_done_r) res_ok_r <= synd_zero;
    else if (job_take) res_ok_r <= 1'b1;
  end

  assign o_res_valid = (state_r == RC_RES);
  assign o_res.op = op_r;
  assign o_res.slot = slot_r;
  assign o_res.tag = tag_r;
  assign o_res.ok = res_ok_r;
  assign o_res.count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rc_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rc_valid && !i_rc_ready) |=> (o_rc_valid && $stable(o_rc_req)))
    else $error("ilc_chien_rc: request changed before it was taken");
  a_rc_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rc_rvalid |-> !hold_valid_r)
    else $error("ilc_chien_rc: read data while the upper half waits");
  a_rc_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rc_rvalid |-> (state_r == RC_RUN))
    else $error("ilc_chien_rc: read data outside a recompute");
  a_rc_word: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rc_valid |-> (o_rc_req.word <= last_word_r))
    else $error("ilc_chien_rc: word outside the codeword");
`endif

endmodule
