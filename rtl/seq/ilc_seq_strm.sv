// Tags the PHY read beats of one sector and inverts its parity and check bytes back.
module ilc_seq_strm
  import ilc_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_flush,

  // DATA-OUT STEP TAKEN
  input  logic              i_step_take,
  input  logic              i_dout_take,
  input  logic [SLOT_W-1:0] i_slot,
  input  sect_ctx_t         i_ctx,
  input  soft_tag_t         i_soft,
  input  xor_tag_t          i_xor,

  // PHY READ DATA
  input  logic              i_rd_valid,
  input  logic [2:0]        i_rd_nbytes,
  input  logic [31:0]       i_rd_data,

  // STREAM
  output stream_t           o_strm,
  output sect_ctx_t         o_strm_ctx,
  output soft_tag_t         o_strm_soft,
  output xor_tag_t          o_strm_xor,

  // SECTOR IN FLIGHT AND SECTOR WHOSE EOF IS IN THE OUTPUT REGISTER
  output logic              o_active,
  output logic [DIE_W-1:0]  o_die,
  output logic              o_reread,
  output logic [SECT_W-1:0] o_rel,
  output logic [SLOT_W-1:0] o_slot,
  output logic              o_tail,
  output logic [DIE_W-1:0]  o_tail_die,
  output logic              o_tail_reread,
  output logic [SECT_W-1:0] o_tail_rel,
  output logic [SLOT_W-1:0] o_tail_slot
);

  localparam logic [SECLEN_W-1:0] CHECK0_OFS = 11'd8;
  localparam logic [SECLEN_W-1:0] CHECK1_OFS = 11'd17;
  localparam logic [SECLEN_W-1:0] META_LEN = 11'(META_BYTES);

  // SECTOR STATE
  logic                act_r;
  logic                stale_r;
  logic                first_r;      // next beat is the sector's first
  logic [SLOT_W-1:0]   slot_r;
  sect_ctx_t           ctx_r;
  soft_tag_t           soft_r;
  xor_tag_t            xor_r;
  logic [SECLEN_W-1:0] off_r;
  logic [SECLEN_W-1:0] par_start_r;  // S
  logic [SECLEN_W-1:0] meta_start_r; // S + P
  logic [SECLEN_W-1:0] check0_r;     // S + P + 8
  logic [SECLEN_W-1:0] check1_r;     // S + P + 17
  logic [SECLEN_W-1:0] len_r;        // L

  // BEAT
  logic                beat;
  logic                last;
  logic [SECLEN_W-1:0] off_nxt;
  logic [3:0]          inv;
  logic [3:0]          meta;
  logic [31:0]         data;

  // OUTPUT
  stream_t             strm_r;
  sect_ctx_t           strm_ctx_r;
  soft_tag_t           strm_soft_r;
  xor_tag_t            strm_xor_r;
  logic [DIE_W-1:0]    tail_die_r;
  logic                tail_reread_r;
  logic [SECT_W-1:0]   tail_rel_r;

  // Beats that arrive after a channel reset belong to a step issued before
  // it, so they are dropped until this sequencer's first step is taken.
  assign beat = i_rd_valid && act_r && !stale_r && !i_flush;
  assign off_nxt = off_r + SECLEN_W'(i_rd_nbytes);
  assign last = off_nxt >= len_r;

  // BYTE CLASSES
  always_comb begin
    logic [SECLEN_W-1:0] pos;
    for (int j = 0; j < 4; j++) begin
      pos = off_r + j[SECLEN_W-1:0];
      inv[j] = (j < int'(i_rd_nbytes))
               && ((pos >= par_start_r && pos < meta_start_r) || pos == check0_r || pos == check1_r);
      meta[j] = (j < int'(i_rd_nbytes)) && pos >= meta_start_r;
      data[8*j+:8] = inv[j] ? ~i_rd_data[8*j+:8] : i_rd_data[8*j+:8];
    end
  end

  // SECTOR STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
      stale_r <= 1'b0;
      first_r <= 1'b0;
    end else if (i_flush) begin
      act_r <= 1'b0;
      stale_r <= 1'b1;
      first_r <= 1'b0;
    end else begin
      if (i_dout_take) act_r <= 1'b1;
      else if (beat && last) act_r <= 1'b0;
      if (i_dout_take) first_r <= 1'b1;
      else if (beat) first_r <= 1'b0;
      if (i_step_take) stale_r <= 1'b0;
    end
  end

  // A metadata-only read starts at the first metadata byte.
  always_ff @(posedge i_clk) begin
    logic [SECLEN_W-1:0] meta_start;
    meta_start = data_bytes(i_ctx.mode.sect_1k) + SECLEN_W'(parity_bytes(i_ctx.mode.tsel));
    if (i_dout_take) begin
      slot_r <= i_slot;
      ctx_r <= i_ctx;
      soft_r <= i_soft;
      xor_r <= i_xor;
      off_r <= (i_ctx.mode.kind == KIND_META) ? meta_start : '0;
      par_start_r <= data_bytes(i_ctx.mode.sect_1k);
      meta_start_r <= meta_start;
      check0_r <= meta_start + CHECK0_OFS;
      check1_r <= meta_start + CHECK1_OFS;
      len_r <= meta_start + META_LEN;
    end else if (beat) begin
      off_r <= off_nxt;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      strm_r <= '0;
    end else begin
      strm_r.valid <= beat;
      if (beat) begin
        strm_r.sof <= first_r;
        strm_r.eof <= last;
        strm_r.nbytes <= i_rd_nbytes;
        strm_r.meta_mask <= meta;
        strm_r.offset <= off_r;
        strm_r.data <= data;
        strm_r.slot <= slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat && first_r) strm_ctx_r <= ctx_r;
  end

  always_ff @(posedge i_clk) begin
    if (beat && last) begin
      tail_die_r <= ctx_r.die;
      tail_reread_r <= ctx_r.rkind != RK_NORMAL;
      tail_rel_r <= ctx_r.rel;
    end
  end

  // The soft tag is valid from the sof beat to the eof beat of its read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      strm_soft_r <= '0;
    end else if (beat && first_r) begin
      strm_soft_r <= soft_r;
    end else if (strm_r.valid && strm_r.eof) begin
      strm_soft_r <= '0;
    end
  end

  // The member tag spans its read in the same way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      strm_xor_r <= '0;
    end else if (beat && first_r) begin
      strm_xor_r <= xor_r;
    end else if (strm_r.valid && strm_r.eof) begin
      strm_xor_r <= '0;
    end
  end

  // A beat still in the output register is lost if the channel reset
  // arrives now, so a sector counts as in flight until its eof leaves. The
  // next sector can already be active while that eof waits.
  always_comb begin
    o_strm = strm_r;
    o_strm.valid = strm_r.valid && !i_flush;
  end

  assign o_strm_ctx = strm_ctx_r;
  assign o_strm_soft = strm_soft_r;
  assign o_strm_xor = strm_xor_r;
  assign o_reread = ctx_r.rkind != RK_NORMAL;
  assign o_active = act_r;
  assign o_die = ctx_r.die;
  assign o_rel = ctx_r.rel;
  assign o_slot = slot_r;
  assign o_tail = strm_r.valid && strm_r.eof;
  assign o_tail_die = tail_die_r;
  assign o_tail_reread = tail_reread_r;
  assign o_tail_rel = tail_rel_r;
  assign o_tail_slot = strm_r.slot;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_in_dout: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                                   i_rd_valid && !stale_r |-> act_r)
    else $error("ilc_seq_strm: read beat outside a data-out step");
  a_beat_size: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                                beat |-> i_rd_nbytes >= 3'd1 && i_rd_nbytes <= 3'd4 && off_nxt <= len_r)
    else $error("ilc_seq_strm: read beat overruns the sector");
  a_take_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                                i_dout_take |-> !act_r || (beat && last))
    else $error("ilc_seq_strm: data-out taken while a sector streams");
  a_soft_span: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                                o_strm.valid && !o_strm.sof |-> $stable(o_strm_soft))
    else $error("ilc_seq_strm: soft tag changed inside a read");
  a_xor_span: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                               o_strm.valid && !o_strm.sof |-> $stable(o_strm_xor))
    else $error("ilc_seq_strm: member tag changed inside a read");
`endif

endmodule
