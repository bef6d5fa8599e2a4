// Syndrome unit of one channel: BCH syndromes, zero test, metadata SEC-DED and pass decision.
module ilc_synd
  import ilc_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  stream_t              i_strm,
  input  sect_ctx_t            i_strm_ctx,
  input  xor_tag_t             i_strm_xor,
  output logic                 o_snap_valid,
  input  logic                 i_snap_ready,
  output logic [SLOT_W-1:0]    o_snap_slot,
  output logic [SYND_BITS-1:0] o_snap_synd,
  output logic                 o_meta_valid,
  input  logic                 i_meta_ready,
  output meta_wr_t             o_meta,
  output logic                 o_pass_valid,
  output logic [SLOT_W-1:0]    o_pass_slot,
  output logic                 o_res_valid,
  output synd_res_t            o_res,
  output logic                 o_msynd_valid,
  output xor_synd_t            o_msynd
);

  localparam int LANES = 4;
  localparam int WORD_BITS = 8 * LANES;
  localparam int PACK_POS = 2 * LANES - 1;  // word positions one beat can reach
  localparam int META_IDX_W = 5;
  localparam int META_WORD_BYTES = 8;
  localparam int CHECK0_IDX = META_WORD_BYTES;
  localparam int WORD1_IDX = META_WORD_BYTES + 1;
  localparam int CHECK1_IDX = META_BYTES - 1;
  localparam int TAIL_DEPTH = 2;
  localparam int TAIL_CNT_W = $clog2(TAIL_DEPTH + 1);

  // Sector facts carried from eof to the zero test.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    rkind_e            rkind;
    tsel_e             tsel;
    logic              coded;  // at least one code word went to the core
    logic              pass_ok;
    xor_tag_t          xtag;
  } end_info_t;

  // One finished sector waiting for its outputs to be taken.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    rkind_e            rkind;
    meta_t             meta;
    logic              zero;
    logic              pass;
    logic              snap;
    xor_tag_t          xtag;
  } tail_t;

  typedef logic [6:0][63:0] check_mat_t;
  typedef logic [63:0][6:0] code_tab_t;

  // SEC-DED CONSTANTS
  // Data bit i takes the i-th 7-bit code that is not a power of two, from 3 on.
  function automatic code_tab_t data_codes();
    code_tab_t tab;
    int        n;
    n = 0;
    for (int code = 3; code < 128 && n < 64; code++) begin
      if ((code & (code - 1)) != 0) begin
        tab[n] = 7'(code);
        n++;
      end
    end
    return tab;
  endfunction

  function automatic check_mat_t check_masks();
    check_mat_t m;
    code_tab_t  tab;
    tab = data_codes();
    for (int b = 0; b < 7; b++) begin
      for (int i = 0; i < 64; i++) m[b][i] = tab[i][b];
    end
    return m;
  endfunction

  localparam code_tab_t  DATA_CODE = data_codes();
  localparam check_mat_t CHECK_MASK = check_masks();

  // Leading zero bytes that make S + P a whole number of words.
  function automatic logic [1:0] pad_bytes(tsel_e tsel);
    return 2'(7'd0 - parity_bytes(tsel));
  endfunction

  function automatic logic [NUM_SYND-1:0] synd_enable(tsel_e tsel);
    logic [NUM_SYND-1:0] en;
    for (int i = 0; i < NUM_SYND; i++) en[i] = (i < t_of(tsel));
    return en;
  endfunction

  // Corrects one 72-bit metadata word and returns its double-error flag.
  function automatic logic secded_fix(input logic [63:0] data, input logic [7:0] check,
                                      output logic [63:0] fixed);
    logic [6:0] synd;
    logic       parity;
    for (int b = 0; b < 7; b++) synd[b] = (^(data & CHECK_MASK[b])) ^ check[b];
    parity = (^data) ^ (^check);
    fixed = data;
    for (int i = 0; i < 64; i++) begin
      if (parity && synd == DATA_CODE[i]) fixed[i] = ~data[i];
    end
    // Codes above 71 name no bit, so an odd count there is three or more errors.
    return ((synd != '0) && !parity) || (parity && (synd > 7'd71));
  endfunction

  // INPUT STAGE
  // Beats are registered with what the mode says about them, to keep the mode
  // decode out of the packer's cycle. The word position of every code byte
  // is decoded here as well, so the packer only selects.
  stream_t                         strm_r;
  xor_tag_t                        xtag_r;
  logic [META_IDX_W-1:0]           meta_base_r;
  tsel_e                           tsel_r;
  rkind_e                          rkind_r;
  logic                            pass_ok_r;
  logic [SECLEN_W-1:0]             code_end;
  logic [1:0]                      pos0_in;
  logic [LANES-1:0]                code_in;
  logic [PACK_POS-1:0]             put_in;
  logic [PACK_POS-1:0][LANES-1:0]  take_in;
  logic [PACK_POS-1:0]             put_r;
  logic [PACK_POS-1:0][LANES-1:0]  take_r;  // word position p takes lane i

  assign code_end = code_bytes(i_strm_ctx.mode);
  assign pos0_in = i_strm.offset[1:0] + pad_bytes(i_strm_ctx.mode.tsel);

  always_comb begin
    put_in = '0;
    take_in = '0;
    for (int i = 0; i < LANES; i++) begin
      code_in[i] = i_strm.valid && (i < int'(i_strm.nbytes)) && !i_strm.meta_mask[i];
      for (int p = 0; p < LANES; p++) begin
        if (code_in[i] && pos0_in == 2'(p)) begin
          put_in[p+i] = 1'b1;
          take_in[p+i][i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strm_r <= '0;
      xtag_r <= '0;
      meta_base_r <= '0;
      tsel_r <= TSEL_8;
      rkind_r <= RK_NORMAL;
      pass_ok_r <= 1'b0;
      put_r <= '0;
      take_r <= '0;
    end else begin
      strm_r <= i_strm;
      xtag_r <= i_strm_xor;
      meta_base_r <= i_strm.offset[META_IDX_W-1:0] - code_end[META_IDX_W-1:0];
      tsel_r <= i_strm_ctx.mode.tsel;
      rkind_r <= i_strm_ctx.rkind;
      pass_ok_r <= ((i_strm_ctx.mode.kind == KIND_NORMAL) && (i_strm_ctx.rkind == RK_NORMAL))
                   || (i_strm_ctx.mode.kind == KIND_META);
      put_r <= put_in;
      take_r <= take_in;
    end
  end

  // BEAT DECODE
  logic [LANES-1:0]                beat_lane;
  logic [LANES-1:0]                code_lane;
  logic [LANES-1:0]                meta_lane;
  logic [LANES-1:0][7:0]           beat_byte;
  logic                            beat;

  assign beat = strm_r.valid;
  assign beat_byte = strm_r.data;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      beat_lane[i] = beat && (i < int'(strm_r.nbytes));
      code_lane[i] = beat_lane[i] && !strm_r.meta_mask[i];
      meta_lane[i] = beat_lane[i] && strm_r.meta_mask[i];
    end
  end

  // WORD PACKER
  // Code bytes are the low lanes of a beat, so they fill word positions in order.
  logic [LANES-1:0][7:0]           cur_r;
  logic                            fresh_r;
  logic [PACK_POS-1:0]             put;
  logic [PACK_POS-1:0][7:0]        put_byte;
  logic [LANES-1:0][7:0]           base;
  logic [LANES-1:0][7:0]           fill;
  logic [LANES-1:0][7:0]           carry;
  logic                            emit;
  logic                            first_word;
  logic [WORD_BITS-1:0]            word_r;
  logic                            word_valid_r;
  logic                            word_clear_r;

  assign put = put_r;

  always_comb begin
    put_byte = '0;
    for (int p = 0; p < PACK_POS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        if (take_r[p][i]) put_byte[p] = put_byte[p] | beat_byte[i];
      end
    end
  end

  assign emit = put[LANES-1];
  assign first_word = strm_r.sof || fresh_r;
  assign base = strm_r.sof ? '0 : cur_r;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      fill[p] = put[p] ? put_byte[p] : base[p];
      carry[p] = (p < LANES - 1 && put[p+LANES]) ? put_byte[p+LANES] : 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r <= '0;
      fresh_r <= 1'b1;
      word_valid_r <= 1'b0;
      word_clear_r <= 1'b0;
    end else begin
      word_valid_r <= emit;
      if (beat) begin
        cur_r <= emit ? carry : fill;
        fresh_r <= strm_r.eof || (first_word && !emit);
        word_clear_r <= first_word;
      end
    end
  end

  // Position p of a word is byte p in flash order, bit 7 of position 0 first.
  always_ff @(posedge i_clk) begin
    if (emit) begin
      for (int p = 0; p < LANES; p++) word_r[WORD_BITS-1-8*p-:8] <= fill[p];
    end
  end

  // SYNDROMES
  logic [SYND_BITS-1:0] core_synd;

  ilc_synd_core #(
    .W (WORD_BITS)
  ) u_core (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_clear (word_clear_r),
    .i_valid (word_valid_r),
    .i_data  (word_r),
    .o_synd  (core_synd)
  );

  // METADATA CAPTURE
  logic [META_BYTES-1:0][7:0] meta_raw_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      for (int m = 0; m < META_BYTES; m++) begin
        if (meta_lane[i] && (meta_base_r + META_IDX_W'(i)) == META_IDX_W'(m)) begin
          meta_raw_r[m] <= beat_byte[i];
        end
      end
    end
  end

  // END PIPELINE
  // In stage a the last word is in the core and the metadata is complete. In
  // stage b the syndromes are final and the metadata is corrected.
  logic      end_a_r;
  logic      end_b_r;
  end_info_t info_a_r;
  end_info_t info_b_r;
  meta_t     meta_b_r;
  meta_t     meta_fix;

  always_comb begin
    logic [63:0] word0;
    logic [63:0] word1;
    logic        dbl0;
    logic        dbl1;
    dbl0 = secded_fix(meta_raw_r[CHECK0_IDX-1:0], meta_raw_r[CHECK0_IDX], word0);
    dbl1 = secded_fix(meta_raw_r[CHECK1_IDX-1:WORD1_IDX], meta_raw_r[CHECK1_IDX], word1);
    meta_fix.word0 = word0;
    meta_fix.word1 = word1;
    meta_fix.dbl = dbl0 || dbl1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_a_r <= 1'b0;
      end_b_r <= 1'b0;
    end else begin
      end_a_r <= beat && strm_r.eof;
      end_b_r <= end_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat && strm_r.eof) begin
      info_a_r.slot <= xtag_r.valid ? xtag_r.slot : strm_r.slot;
      info_a_r.xtag <= xtag_r;
      info_a_r.rkind <= rkind_r;
      info_a_r.tsel <= tsel_r;
      info_a_r.coded <= emit || !first_word;
      info_a_r.pass_ok <= pass_ok_r;
    end
    if (end_a_r) begin
      info_b_r <= info_a_r;
      meta_b_r <= meta_fix;
    end
  end

  // ZERO TEST
  logic [NUM_SYND-1:0]  synd_en;
  logic [SYND_BITS-1:0] synd_masked;
  logic                 synd_zero;
  tail_t                tail_in;

  assign synd_en = synd_enable(info_b_r.tsel);

  always_comb begin
    for (int i = 0; i < NUM_SYND; i++) begin
      synd_masked[GF_M*i+:GF_M] = synd_en[i] ? core_synd[GF_M*i+:GF_M] : '0;
    end
  end

  // A sector without code bytes has the empty codeword, so it is clean.
  assign synd_zero = !info_b_r.coded || (synd_masked == '0);

  always_comb begin
    tail_in.slot = info_b_r.slot;
    tail_in.rkind = info_b_r.rkind;
    tail_in.meta = meta_b_r;
    tail_in.zero = synd_zero;
    tail_in.pass = synd_zero && info_b_r.pass_ok && !info_b_r.xtag.valid;
    tail_in.snap = !synd_zero;
    tail_in.xtag = info_b_r.xtag;
  end

  // Reads of a soft set before its centre read only feed the soft lane, so
  // they leave no result, snapshot or metadata. A rebuild member carries the
  // target's context, whose read kind says nothing about the member.
  logic end_keep;

  assign end_keep = end_b_r && (info_b_r.xtag.valid || (info_b_r.rkind != RK_SOFT));

  // SNAPSHOT
  // Syndromes above the sector's t are zeroed.
  logic                 snap_full_r;
  logic [SLOT_W-1:0]    snap_slot_r;
  logic [SYND_BITS-1:0] snap_synd_r;
  logic                 snap_load;
  logic                 snap_take;

  assign snap_load = end_keep && !synd_zero;
  assign snap_take = snap_full_r && i_snap_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_full_r <= 1'b0;
    end else if (snap_load) begin
      snap_full_r <= 1'b1;
    end else if (snap_take) begin
      snap_full_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snap_load) begin
      snap_slot_r <= info_b_r.slot;
      snap_synd_r <= synd_masked;
    end
  end

  assign o_snap_valid = snap_full_r;
  assign o_snap_slot = snap_slot_r;
  assign o_snap_synd = snap_synd_r;

  // RESULT QUEUE
  logic                  tail_empty;
  logic [TAIL_CNT_W-1:0] tail_count;
  logic                  tail_full;
  logic                  tail_pop;
  tail_t                 tail_head;
  logic                  meta_done_r;
  logic                  meta_ok;
  logic                  snap_ok;
  logic                  snap_queued_r;

  ilc_fifo #(
    .WIDTH ($bits(tail_t)),
    .DEPTH (TAIL_DEPTH)
  ) u_tail (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (end_keep),
    .i_data  (tail_in),
    .o_full  (tail_full),
    .i_pop   (tail_pop),
    .o_data  (tail_head),
    .o_empty (tail_empty),
    .o_count (tail_count)
  );

  // At most one queued sector owns the snapshot register, so the head that
  // needs it is done once the register has drained.
  assign o_meta_valid = !tail_empty && !meta_done_r;
  assign o_meta.slot = tail_head.slot;
  assign o_meta.rebuild = tail_head.xtag.valid;
  assign o_meta.acc = tail_head.xtag.valid && !tail_head.xtag.first;
  assign o_meta.meta = tail_head.meta;
  assign meta_ok = meta_done_r || (o_meta_valid && i_meta_ready);
  assign snap_ok = !tail_head.snap || !snap_full_r || i_snap_ready;
  assign tail_pop = !tail_empty && meta_ok && snap_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_done_r <= 1'b0;
      snap_queued_r <= 1'b0;
    end else begin
      meta_done_r <= meta_ok && !tail_pop;
      if (snap_load) begin
        snap_queued_r <= 1'b1;
      end else if (tail_pop && tail_head.snap) begin
        snap_queued_r <= 1'b0;
      end
    end
  end

  // RESULT PULSES
  // A rebuild member answers on msynd alone and never passes to the writer.
  logic              res_valid_r;
  logic              msynd_valid_r;
  logic [XNUM_W-1:0] res_num_r;
  logic              pass_valid_r;
  logic [SLOT_W-1:0] res_slot_r;
  rkind_e            res_rkind_r;
  logic              res_zero_r;
  logic              res_dbl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      msynd_valid_r <= 1'b0;
      pass_valid_r <= 1'b0;
    end else begin
      res_valid_r <= tail_pop && !tail_head.xtag.valid;
      msynd_valid_r <= tail_pop && tail_head.xtag.valid;
      pass_valid_r <= tail_pop && tail_head.pass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_pop) begin
      res_slot_r <= tail_head.slot;
      res_rkind_r <= tail_head.rkind;
      res_zero_r <= tail_head.zero;
      res_dbl_r <= tail_head.meta.dbl;
      res_num_r <= tail_head.xtag.num;
    end
  end

  assign o_res_valid = res_valid_r;
  assign o_res.slot = res_slot_r;
  assign o_res.rkind = res_rkind_r;
  assign o_res.zero = res_zero_r;
  assign o_res.meta_dbl = res_dbl_r;
  assign o_pass_valid = pass_valid_r;
  assign o_pass_slot = res_slot_r;
  assign o_msynd_valid = msynd_valid_r;
  assign o_msynd.num = res_num_r;
  assign o_msynd.zero = res_zero_r;
  assign o_msynd.meta_dbl = res_dbl_r;

  // Only the mode and read kind of the context are read, and the offset is decoded on input.
  logic unused;

  assign unused = ^{i_strm_ctx, code_end[SECLEN_W-1:META_IDX_W], strm_r.offset, tail_count};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Sectors with code bytes are at least 544 bytes, so 136 beats apart, while
  // the syndrome store takes a snapshot within four cycles of waiting.
  a_snap_not_lost: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snap_load |-> !snap_full_r)
    else $error("ilc_synd: snapshot register still full at a sector end");
  a_one_snap_queued: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snap_load |-> !snap_queued_r)
    else $error("ilc_synd: two queued sectors need the snapshot register");
  a_tail_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_b_r |-> !tail_full)
    else $error("ilc_synd: result queue overflow");
  a_code_lanes_low: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat |-> ((code_lane & (code_lane + 1'b1)) == '0))
    else $error("ilc_synd: code byte above a metadata byte in a beat");
  a_code_ends_on_word: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && (code_lane != '0) && (meta_lane != '0)) |-> emit)
    else $error("ilc_synd: code bytes end inside a word");
  a_put_matches: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat |-> ($countones(put) == $countones(code_lane)))
    else $error("ilc_synd: placed code bytes differ from the beat's");
  a_nbytes_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat |-> (strm_r.nbytes >= 3'd1 && strm_r.nbytes <= 3'(LANES)))
    else $error("ilc_synd: beat size out of range");
  a_meta_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_meta_valid && !i_meta_ready) |=> (o_meta_valid && $stable(o_meta)))
    else $error("ilc_synd: metadata request dropped before acceptance");
  a_snap_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_snap_valid && !i_snap_ready) |=> (o_snap_valid && $stable(o_snap_slot)
                                         && $stable(o_snap_synd)))
    else $error("ilc_synd: snapshot dropped before acceptance");
  a_pass_is_res: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pass_valid |-> (o_res_valid && o_res.zero))
    else $error("ilc_synd: pass without a clean result");
  a_msynd_alone: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_msynd_valid |-> (!o_res_valid && !o_pass_valid))
    else $error("ilc_synd: rebuild member with a result or a pass");
  a_tag_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && xtag_r.valid) |-> (xtag_r.slot == strm_r.slot))
    else $error("ilc_synd: rebuild member stream off its target slot");
  a_tag_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && !strm_r.sof) |-> (xtag_r == $past(xtag_r)))
    else $error("ilc_synd: stream tag changed inside a sector");
`endif

endmodule
