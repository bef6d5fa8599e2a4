// Fill port of one channel: packs code bytes into slot words and queues them for the banks.
module ilc_buf_fill
  import ilc_pkg::*;
#(
  parameter int DEPTH = 4,
  localparam int BANK_ADDR_W = $clog2(SLOTS_PER_BANK * SLOT_WORDS)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  stream_t                i_strm,
  input  xor_tag_t               i_strm_xor,
  output logic                   o_valid,
  input  logic                   i_ready,
  output logic [BANK_W-1:0]      o_bank,
  output logic [BANK_ADDR_W-1:0] o_addr,
  output logic [AXI_DW-1:0]      o_data,
  output logic                   o_xor
);

  localparam int LANES = 4;
  localparam int WORD_BYTES = AXI_DW / 8;
  localparam int BYTE_POS_W = $clog2(WORD_BYTES);
  localparam int PACK_POS = WORD_BYTES + LANES - 1;  // word positions one beat can reach
  localparam int IDX_W = $clog2(SLOTS_PER_BANK);

  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [BANK_ADDR_W-1:0] addr;
    logic [AXI_DW-1:0]      data;
    logic                   xor_in;   // XOR into the slot word, a rebuild member after the first
  } fill_word_t;

  // BEAT DECODE
  logic                        beat;
  logic [LANES-1:0]            code_lane;
  logic [LANES-1:0]            meta_lane;
  logic [LANES-1:0][7:0]       beat_byte;
  logic [BYTE_POS_W-1:0]            pos0;
  logic [WORD_W-1:0]           word0;

  assign beat = i_strm.valid;
  assign beat_byte = i_strm.data;
  assign pos0 = i_strm.offset[BYTE_POS_W-1:0];
  assign word0 = i_strm.offset[BYTE_POS_W+:WORD_W];

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      code_lane[i] = beat && (i < int'(i_strm.nbytes)) && !i_strm.meta_mask[i];
      meta_lane[i] = beat && (i < int'(i_strm.nbytes)) && i_strm.meta_mask[i];
    end
  end

  // PACKER
  // Code bytes come in order, so unwritten positions of the current word are
  // still zero and the last partial word is written with zero lanes.
  logic [WORD_BYTES-1:0][7:0]  cur_r;
  logic [WORD_W-1:0]           cur_word_r;
  logic                        pend_r;
  logic [PACK_POS-1:0]         put;
  logic [PACK_POS-1:0][7:0]    put_byte;
  logic [WORD_BYTES-1:0][7:0]  merged;
  logic [WORD_BYTES-1:0][7:0]  carry;
  logic                        has_code;
  logic                        full;
  logic                        pend_after;
  logic                        flush;
  logic                        emit;
  logic [WORD_W-1:0]           emit_word;

  always_comb begin
    put = '0;
    put_byte = '0;
    for (int i = 0; i < LANES; i++) begin
      for (int p = 0; p < WORD_BYTES; p++) begin
        if (code_lane[i] && pos0 == BYTE_POS_W'(p)) begin
          put[p+i] = 1'b1;
          put_byte[p+i] = beat_byte[i];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < WORD_BYTES; p++) begin
      merged[p] = put[p] ? put_byte[p] : cur_r[p];
      carry[p] = (p < LANES - 1 && put[WORD_BYTES+p]) ? put_byte[WORD_BYTES+p] : 8'h00;
    end
  end

  // The first metadata byte closes the partial last word of the codeword.
  assign has_code = code_lane != '0;
  assign full = put[WORD_BYTES-1];
  assign pend_after = full ? (put[PACK_POS-1:WORD_BYTES] != '0) : (pend_r || has_code);
  assign flush = (meta_lane != '0) && pend_after;
  assign emit = full || flush;
  assign emit_word = has_code ? word0 : cur_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r <= '0;
      cur_word_r <= '0;
      pend_r <= 1'b0;
    end else if (beat) begin
      if (full) begin
        cur_r <= carry;
        cur_word_r <= word0 + 1'b1;
        pend_r <= pend_after;
      end else if (flush) begin
        cur_r <= '0;
        pend_r <= 1'b0;
      end else begin
        cur_r <= merged;
        if (has_code) cur_word_r <= word0;
        pend_r <= pend_after;
      end
    end
  end

  // BANK ADDRESS
  logic [BANK_W-1:0]           bank;
  logic [SLOT_W-1:0]           slot_base;
  logic [IDX_W-1:0]            index;
  fill_word_t                  push_word;

  assign bank = slot_bank(i_strm.slot);
  assign slot_base = SLOT_W'(bank) * SLOT_W'(SLOTS_PER_BANK);
  assign index = IDX_W'(i_strm.slot - slot_base);

  always_comb begin
    push_word.bank = bank;
    push_word.addr = BANK_ADDR_W'(index) * BANK_ADDR_W'(SLOT_WORDS) + BANK_ADDR_W'(emit_word);
    push_word.data = merged;
    push_word.xor_in = i_strm_xor.valid && !i_strm_xor.first;
  end

  // QUEUE
  // The head word sits in flops of its own, so the bank arbitration starts
  // from a register. A word goes straight to the head when the queue behind
  // it is empty, which keeps the latency of a queue without the head stage.
  // The queue behind the head keeps DEPTH entries, a power of two, so that
  // its read pointer covers exactly its entries.
  fill_word_t                  head;
  fill_word_t                  head_r;
  logic                        head_valid_r;
  logic                        head_free;
  logic                        queue_push;
  logic                        queue_pop;
  logic                        queue_full;
  logic                        queue_empty;
  logic [$clog2(DEPTH+1)-1:0]  queue_count;

  assign head_free = !head_valid_r || i_ready;
  assign queue_pop = head_free && !queue_empty;
  assign queue_push = emit && !(head_free && queue_empty);

  ilc_fifo #(
    .WIDTH ($bits(fill_word_t)),
    .DEPTH (DEPTH)
  ) u_queue (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (queue_push),
    .i_data  (push_word),
    .o_full  (queue_full),
    .i_pop   (queue_pop),
    .o_data  (head),
    .o_empty (queue_empty),
    .o_count (queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (head_free) begin
      head_valid_r <= !queue_empty || emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_free) head_r <= queue_empty ? push_word : head;
  end

  assign o_valid = head_valid_r;
  assign o_bank = head_r.bank;
  assign o_addr = head_r.addr;
  assign o_data = head_r.data;
  assign o_xor = head_r.xor_in;

  logic unused;

  assign unused = ^{queue_count, i_strm.sof, i_strm.eof, i_strm_xor.slot, i_strm_xor.num};

  // ASSERTIONS
`ifndef SYNTHESIS
  // At most four bytes a cycle arrive, so a word every four cycles, and the
  // bank serves its fill ports first and round-robin, within four cycles.
  a_fill_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_push |-> !queue_full)
    else $error("ilc_buf_fill: fill queue overflow");
  a_one_word_a_beat: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(full && flush))
    else $error("ilc_buf_fill: beat ends a codeword across a word boundary");
  a_code_lanes_low: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat |-> ((code_lane & (code_lane + 1'b1)) == '0))
    else $error("ilc_buf_fill: code byte above a metadata byte in a beat");
  a_in_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && has_code && pend_r) |-> (word0 == cur_word_r))
    else $error("ilc_buf_fill: code bytes out of order");
  a_word_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> (int'(emit_word) < SLOT_WORDS))
    else $error("ilc_buf_fill: word outside the slot");
  a_ready_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ready |-> o_valid)
    else $error("ilc_buf_fill: pop of an empty queue");
`endif

endmodule
