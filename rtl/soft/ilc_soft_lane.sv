// Soft-read lane of one channel: packs codeword bytes into words and adds them into the store.
module ilc_soft_lane
  import ilc_pkg::*;
  import ilc_soft_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,        // block or channel reset
  input  stream_t                   i_strm,
  input  sect_ctx_t                 i_strm_ctx,
  input  soft_tag_t                 i_strm_soft,
  output logic                      o_sp_valid,
  output soft_req_t                 o_sp_req,
  input  logic                      i_sp_rvalid,
  input  logic [SOFT_WORD_BITS-1:0] i_sp_rdata,
  output logic                      o_clear_valid,  // read 0 of a set has started
  output logic [SOFT_W-1:0]         o_clear_slot,
  output logic                      o_lrb_valid,
  output lrb_wr_t                   o_lrb,
  output logic                      o_busy,
  output logic [SOFT_W-1:0]         o_busy_slot
);

  localparam int LANES = 4;
  localparam int CARRY_BYTES = LANES - 1;
  localparam int FIFO_DEPTH = 2;
  localparam int FILL_W = $clog2(WORD_BYTES + LANES);

  function automatic logic [7:0] bit_reverse(logic [7:0] b);
    logic [7:0] r;
    for (int i = 0; i < 8; i++) r[i] = b[7-i];
    return r;
  endfunction

  // INPUT STAGE
  // Beats are registered with their count of codeword bytes and the last-byte
  // flag, so the mode decode stays out of the packer's cycle. The codeword
  // length is taken at sof, whose beat is all codeword, to keep the mode
  // decode off the input path of later beats.
  logic [SECLEN_W-1:0]    code_end;
  logic [SECLEN_W-1:0]    code_end_r;
  logic [SECLEN_W:0]      code_left;
  logic [2:0]             code_count;
  logic                   code_last;
  logic                   soft_beat;

  logic                   in_valid_r;
  logic                   in_sof_r;
  logic                   in_eof_r;
  logic [LANES-1:0][7:0]  in_data_r;
  logic [2:0]             in_ncode_r;
  logic                   in_last_r;
  logic [POS_W-1:0]       in_high_r;
  soft_tag_t              in_tag_r;
  logic                   in_soft5_r;

  assign soft_beat = i_strm.valid && i_strm_soft.valid;
  assign code_end = code_bytes(i_strm_ctx.mode);
  assign code_left = {1'b0, code_end_r} - {1'b0, i_strm.offset};

  always_comb begin
    code_count = 3'd0;
    code_last = 1'b0;
    if (i_strm.sof) begin
      code_count = i_strm.nbytes;
    end else if (!code_left[SECLEN_W] && code_left != '0) begin
      if (code_left <= (SECLEN_W + 1)'(i_strm.nbytes)) begin
        code_count = code_left[2:0];
        code_last = 1'b1;
      end else begin
        code_count = i_strm.nbytes;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (soft_beat && i_strm.sof) code_end_r <= code_end;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_sof_r <= 1'b0;
      in_eof_r <= 1'b0;
    end else begin
      in_valid_r <= soft_beat;
      in_sof_r <= i_strm.sof;
      in_eof_r <= i_strm.eof;
    end
  end

  always_ff @(posedge i_clk) begin
    if (soft_beat) begin
      in_data_r <= i_strm.data;
      in_ncode_r <= code_count;
      in_last_r <= code_last;
      in_high_r <= {code_end, 3'b000} - POS_W'(1);
      in_tag_r <= i_strm_soft;
      in_soft5_r <= i_strm_ctx.mode.soft5;
    end
  end

  assign o_clear_valid = in_valid_r && in_sof_r && (in_tag_r.idx == '0);
  assign o_clear_slot = in_tag_r.soft_slot;

  // WORD PACKER
  // A beat that completes a full word and also holds the last codeword byte
  // leaves a short last word behind, which is flushed in the next cycle. Only
  // metadata bytes can follow in that cycle.
  logic [WORD_BYTES-1:0][7:0]  cur_r;
  logic [NB_W-1:0]             fill_r;
  logic [NB_W-1:0]             room_r;    // bytes still missing from the word
  logic [SOFT_ADDR_W-1:0]      word_r;
  logic                        flush_r;

  logic [WORD_BYTES-1:0][7:0]  base_bytes;
  logic [NB_W-1:0]             base_fill;
  logic [SOFT_ADDR_W-1:0]      base_word;
  logic [FILL_W-1:0]           total;
  logic [WORD_BYTES-1:0][7:0]  fill_bytes;
  logic [CARRY_BYTES-1:0][7:0] carry_bytes;
  logic                        beat;
  logic                        word_full;
  logic                        word_end;
  logic                        push;
  soft_word_t                  push_word;

  // The eof beat clears the fill and word count, so a sof finds them at zero
  // and the sof flag stays off the byte steering.
  assign beat = in_valid_r;
  assign base_bytes = cur_r;
  assign base_fill = fill_r;
  assign base_word = word_r;
  assign total = FILL_W'(base_fill) + FILL_W'(in_ncode_r);

  always_comb begin
    fill_bytes = base_bytes;
    carry_bytes = '0;
    for (int k = 0; k < LANES; k++) begin
      for (int b = 0; b < WORD_BYTES; b++) begin
        if (k < int'(in_ncode_r) && int'(base_fill) + k == b) fill_bytes[b] = in_data_r[k];
      end
      for (int b = 0; b < CARRY_BYTES; b++) begin
        if (k < int'(in_ncode_r) && int'(base_fill) + k == b + WORD_BYTES) begin
          carry_bytes[b] = in_data_r[k];
        end
      end
    end
  end

  // The room count keeps the adder off the path to the queue's write enables.
  assign word_full = beat && (NB_W'(in_ncode_r) >= room_r);
  assign word_end = beat && in_last_r && (NB_W'(in_ncode_r) <= room_r);
  assign push = flush_r || word_full || word_end;

  always_comb begin
    push_word.soft_slot = in_tag_r.soft_slot;
    push_word.first = (in_tag_r.idx == '0);
    push_word.centre = in_tag_r.centre;
    push_word.soft5 = in_soft5_r;
    push_word.high_pos = in_high_r;
    if (flush_r) begin
      for (int b = 0; b < WORD_BYTES; b++) push_word.bits[8*b+:8] = bit_reverse(cur_r[b]);
      push_word.nbytes = fill_r;
      push_word.word = word_r;
      push_word.last = 1'b1;
    end else begin
      for (int b = 0; b < WORD_BYTES; b++) push_word.bits[8*b+:8] = bit_reverse(fill_bytes[b]);
      push_word.nbytes = word_full ? NB_W'(WORD_BYTES) : NB_W'(total);
      push_word.word = base_word;
      push_word.last = word_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
      fill_r <= '0;
      room_r <= NB_W'(WORD_BYTES);
      word_r <= '0;
    end else begin
      flush_r <= beat && in_last_r && (NB_W'(in_ncode_r) > room_r);
      if (beat && in_eof_r) begin
        fill_r <= '0;
        room_r <= NB_W'(WORD_BYTES);
        word_r <= '0;
      end else if (beat) begin
        fill_r <= word_full ? NB_W'(total - FILL_W'(WORD_BYTES)) : NB_W'(total);
        room_r <= word_full ? NB_W'(FILL_W'(2 * WORD_BYTES) - total)
                            : NB_W'(FILL_W'(WORD_BYTES) - total);
        word_r <= word_full ? base_word + SOFT_ADDR_W'(1) : base_word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      if (word_full) begin
        cur_r <= '0;
        cur_r[CARRY_BYTES-1:0] <= carry_bytes;
      end else begin
        cur_r <= fill_bytes;
      end
    end
  end

  // WORD QUEUE
  logic                       fifo_full;
  logic                       fifo_empty;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  soft_word_t                 head;
  logic                       issue;

  ilc_fifo #(
    .WIDTH ($bits(soft_word_t)),
    .DEPTH (FIFO_DEPTH)
  ) u_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (push),
    .i_data  (push_word),
    .o_full  (fifo_full),
    .i_pop   (issue),
    .o_data  (head),
    .o_empty (fifo_empty),
    .o_count (fifo_count)
  );

  // READ-MODIFY-WRITE
  // A word is taken on even cycles, read in the next cycle and written three
  // cycles after it is taken, so reads always fall on odd cycles and writes on
  // even ones. Read 0 skips the read but keeps the same slot. At most two
  // words are in flight, and they alternate between two holding registers.
  // No write is forwarded: whole words are added once per read and in order,
  // so a word is read again only a full sector after its write.
  logic                       phase_r;
  logic                       fly_sel_r;
  soft_word_t                 fly_r [2];
  logic [3:1]                 stage_valid_r;
  logic [3:1]                 stage_sel_r;
  soft_word_t                 done_word;
  logic [SOFT_WORD_BITS-1:0]  sum;
  logic                       write;

  logic                       req_valid_r;
  logic                       req_we_r;
  logic [SOFT_W-1:0]          req_slot_r;
  logic [SOFT_ADDR_W-1:0]     req_word_r;
  logic [SOFT_WORD_BITS-1:0]  req_wdata_r;
  logic                       pick_valid_r;
  pick_tag_t                  pick_tag_r;

  assign issue = !phase_r && !fifo_empty;
  assign write = stage_valid_r[3];
  assign done_word = fly_r[stage_sel_r[3]];

  always_comb begin
    for (int k = 0; k < SOFT_POS; k++) begin
      if (done_word.first) begin
        sum[3*k+:3] = {2'b00, done_word.bits[k]};
      end else begin
        sum[3*k+:3] = i_sp_rdata[3*k+:3] + {2'b00, done_word.bits[k]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
      fly_sel_r <= 1'b0;
      stage_valid_r <= '0;
      stage_sel_r <= '0;
      req_valid_r <= 1'b0;
      pick_valid_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
      if (issue) fly_sel_r <= !fly_sel_r;
      stage_valid_r <= {stage_valid_r[2:1], issue};
      stage_sel_r <= {stage_sel_r[2:1], fly_sel_r};
      req_valid_r <= (issue && !head.first) || write;
      pick_valid_r <= write && done_word.centre;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) fly_r[fly_sel_r] <= head;
    if (issue) begin
      req_we_r <= 1'b0;
      req_slot_r <= head.soft_slot;
      req_word_r <= head.word;
    end else if (write) begin
      req_we_r <= 1'b1;
      req_slot_r <= done_word.soft_slot;
      req_word_r <= done_word.word;
      req_wdata_r <= sum;
    end
    if (write && done_word.centre) begin
      pick_tag_r.nbytes <= done_word.nbytes;
      pick_tag_r.soft_slot <= done_word.soft_slot;
      pick_tag_r.soft5 <= done_word.soft5;
      pick_tag_r.first <= (done_word.word == '0);
      pick_tag_r.last <= done_word.last;
      pick_tag_r.top <= done_word.high_pos - POS_W'({done_word.word, 6'b0})
                        - POS_W'({done_word.word, 4'b0});
    end
  end

  assign o_sp_valid = req_valid_r;
  assign o_sp_req.soft_slot = req_slot_r;
  assign o_sp_req.word = req_word_r;
  assign o_sp_req.we = req_we_r;
  assign o_sp_req.wdata = req_wdata_r;

  // SELECTION
  logic pick_busy;

  ilc_soft_pick u_pick (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (pick_valid_r),
    .i_counts (req_wdata_r),
    .i_tag    (pick_tag_r),
    .o_valid  (o_lrb_valid),
    .o_lrb    (o_lrb),
    .o_busy   (pick_busy)
  );

  // ACTIVITY
  logic              in_sector_r;
  logic [SOFT_W-1:0] busy_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_sector_r <= 1'b0;
    end else if (beat) begin
      in_sector_r <= !in_eof_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) busy_slot_r <= in_tag_r.soft_slot;
  end

  assign o_busy = in_sector_r || beat || flush_r || !fifo_empty || (stage_valid_r != '0)
                  || req_valid_r || pick_valid_r || pick_busy;
  assign o_busy_slot = beat ? in_tag_r.soft_slot : busy_slot_r;

  logic unused;

  assign unused = ^{i_strm_ctx, i_strm.meta_mask, i_strm.slot, i_sp_rvalid,
                    fifo_full, fifo_count, in_tag_r.valid};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_nbytes_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    soft_beat |-> (i_strm.nbytes >= 3'd1 && i_strm.nbytes <= 3'(LANES)))
    else $error("ilc_soft_lane: beat size out of range");
  a_sof_at_zero: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (soft_beat && i_strm.sof) |-> (i_strm.offset == '0))
    else $error("ilc_soft_lane: soft read does not start at byte 0");
  a_sof_empty: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && in_sof_r) |-> (fill_r == '0 && word_r == '0 && room_r == NB_W'(WORD_BYTES)))
    else $error("ilc_soft_lane: a read starts with bytes of the previous one");
  a_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    room_r == NB_W'(WORD_BYTES) - fill_r)
    else $error("ilc_soft_lane: room and fill counts disagree");
  a_eof_no_code: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && in_eof_r) |-> (in_ncode_r == '0))
    else $error("ilc_soft_lane: codeword bytes in the last beat of a read");
  a_mode_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_sector_r && soft_beat && !i_strm.sof) |-> (code_end == code_end_r))
    else $error("ilc_soft_lane: sector mode changed inside a read");

  logic [SECLEN_W-1:0] next_offset_r;

  always_ff @(posedge i_clk) begin
    if (soft_beat) next_offset_r <= i_strm.offset + SECLEN_W'(i_strm.nbytes);
  end

  a_offset_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_sector_r && soft_beat && !i_strm.sof)
    |-> (i_strm.offset == next_offset_r))
    else $error("ilc_soft_lane: beats out of order");
  a_tag_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && !in_eof_r) |=> (!soft_beat || (i_strm_soft.soft_slot == in_tag_r.soft_slot
                                            && i_strm_soft.idx == in_tag_r.idx)))
    else $error("ilc_soft_lane: soft tag changed inside a read");
  a_centre_idx: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && in_sof_r) |-> (in_tag_r.centre == (in_tag_r.idx == (in_soft5_r ? 3'd4 : 3'd2))))
    else $error("ilc_soft_lane: centre flag does not match the read index");
  a_flush_alone: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_r |-> !(beat && (in_ncode_r != '0 || in_sof_r)))
    else $error("ilc_soft_lane: codeword bytes arrive while the last word is flushed");
  a_queue_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> !fifo_full)
    else $error("ilc_soft_lane: word queue overflow");
  a_port_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(issue && write))
    else $error("ilc_soft_lane: read and write in one cycle");
  a_read_data: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write && !done_word.first) |-> i_sp_rvalid)
    else $error("ilc_soft_lane: read data not two cycles after the read");
  a_fly_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> !((stage_valid_r[1] && stage_sel_r[1] == fly_sel_r)
                || (stage_valid_r[2] && stage_sel_r[2] == fly_sel_r)))
    else $error("ilc_soft_lane: word issued over a word still in flight");
  for (genvar s = 1; s <= 3; s++) begin : g_rmw_order
    a_rmw_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue && !head.first && stage_valid_r[s])
      |-> (fly_r[stage_sel_r[s]].soft_slot != head.soft_slot
           || fly_r[stage_sel_r[s]].word != head.word))
      else $error("ilc_soft_lane: word %0d read before its earlier write", head.word);
  end
`endif

endmodule
