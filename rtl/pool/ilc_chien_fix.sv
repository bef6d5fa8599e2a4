// Correction stage: turns a job's root list into slot-word read-modify-writes or a root stream.
module ilc_chien_fix
  import ilc_pkg::*;
  import ilc_chien_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,

  input  logic               i_job_valid,
  output logic               o_job_ready,
  input  fix_job_t           i_job,

  output logic               o_store_re,
  output logic [STORE_W-1:0] o_store_raddr,
  input  entry_t             i_store_rdata,
  output logic [STORE_W:0]   o_store_rd_ptr,

  output logic               o_root_valid,
  output logic [GF_M-1:0]    o_root_pos,
  output logic [TAG_W-1:0]   o_root_tag,
  output logic               o_root_last,

  output logic               o_fix_valid,
  input  logic               i_fix_ready,
  output word_req_t          o_fix_req,
  input  logic               i_fix_rvalid,
  input  logic [AXI_DW-1:0]  i_fix_rdata,

  output logic               o_done_valid,
  input  logic               i_done_ready,
  output rc_job_t            o_done
);

  localparam int ENTRY_DEPTH = 2;
  localparam int ENTRY_CNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam int WORD_DEPTH = 2;
  localparam int FLIGHT = 4;
  localparam int FLIGHT_W = $clog2(FLIGHT);
  localparam int KLO_W = SECLEN_W + 2;
  localparam int ITEM_W = WORD_W + AXI_DW;

  typedef enum logic [1:0] {
    FX_IDLE,
    FX_RUN,
    FX_DONE
  } fx_state_e;

  // JOB
  fx_state_e           state_r;
  rc_job_t             job_r;
  logic [KLO_W-1:0]    top_byte_r;  // first byte of block 0
  logic                list_mode;
  logic                list_r;
  logic                job_take;
  logic                job_end;

  assign o_job_ready = (state_r == FX_IDLE);
  assign job_take = i_job_valid && o_job_ready;
  assign list_mode = list_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FX_IDLE;
      list_r <= 1'b0;
    end else begin
      if (job_take) list_r <= (i_job.op == CH_LIST);
      case (state_r)
        FX_IDLE: if (job_take) state_r <= FX_RUN;
        FX_RUN:  if (job_end) state_r <= FX_DONE;
        FX_DONE: if (i_done_ready) state_r <= FX_IDLE;
        default: state_r <= FX_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_r.op <= i_job.op;
      job_r.slot <= i_job.slot;
      job_r.tag <= i_job.tag;
      job_r.mode <= i_job.mode;
      job_r.count <= i_job.count;
      top_byte_r <= KLO_W'(code_bytes(i_job.mode)) - KLO_W'(4);
    end
  end

  assign o_done_valid = (state_r == FX_DONE);
  assign o_done = job_r;

  // ENTRY READ
  logic [STORE_W:0]     rd_ptr_r;
  logic [STORE_W-1:0]   left_r;
  logic                 rd_pend_r;
  logic                 rd_issue;
  entry_t               entry_head;
  logic                 entry_empty;
  logic                 entry_pop;
  logic [ENTRY_CNT_W-1:0] entry_count;

  assign rd_issue = (state_r == FX_RUN) && (left_r != '0) &&
                    (int'(entry_count) + int'(rd_pend_r) < ENTRY_DEPTH);
  assign o_store_re = rd_issue;
  assign o_store_raddr = rd_ptr_r[STORE_W-1:0];
  assign o_store_rd_ptr = rd_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      left_r <= '0;
      rd_pend_r <= 1'b0;
    end else begin
      rd_pend_r <= rd_issue;
      if (job_take) begin
        left_r <= i_job.entries;
      end else if (rd_issue) begin
        left_r <= left_r - STORE_W'(1);
      end
      if (rd_issue) rd_ptr_r <= rd_ptr_r + (STORE_W + 1)'(1);
    end
  end

  ilc_fifo #(
    .WIDTH($bits(entry_t)),
    .DEPTH(ENTRY_DEPTH)
  ) u_entry_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (rd_pend_r),
    .i_data (i_store_rdata),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_full (),
    /* verilator lint_on PINCONNECTEMPTY */
    .i_pop  (entry_pop),
    .o_data (entry_head),
    .o_empty(entry_empty),
    .o_count(entry_count)
  );

  // ENTRY TO WORDS
  // The 32 positions of a block are four consecutive codeword bytes, the
  // lowest position in the last of them, and may straddle two slot words.
  logic                    it_valid_r;
  logic                    it_phase_r;  // 0 upper word, 1 lower word
  logic [WORD_W-1:0]       it_hi_word_r;
  logic [AXI_DW-1:0]       it_hi_mask_r;
  logic                    it_hi_nz_r;
  logic [WORD_W-1:0]       it_lo_word_r;
  logic [AXI_DW-1:0]       it_lo_mask_r;
  logic                    it_lo_nz_r;
  logic [KLO_W-1:0]        low_byte;
  logic [31:0]             chunk;
  logic [2*AXI_DW-1:0]     spread;
  logic [WORD_W-1:0]       low_word;
  logic                    hi_nz;
  logic                    lo_nz;
  logic                    it_load;
  logic                    it_step;
  logic                    it_done;

  // Bytes before the codeword (the last block at some t) carry no roots, so
  // a negative first byte only ever needs its upper word.
  always_comb begin
    low_byte = top_byte_r - (KLO_W'(entry_head.block) << 2);
    chunk = {entry_head.roots[7:0], entry_head.roots[15:8],
             entry_head.roots[23:16], entry_head.roots[31:24]};
    spread = (2 * AXI_DW)'(chunk) << {low_byte[3:0], 3'b000};
    low_word = WORD_W'(low_byte >> 4);
    hi_nz = 1'b0;
    lo_nz = 1'b0;
    for (int q = 0; q < 4; q++) begin
      if (chunk[8*q+:8] != '0) begin
        if (int'(low_byte[3:0]) + q >= AXI_DW / 8) hi_nz = 1'b1;
        else lo_nz = 1'b1;
      end
    end
  end

  // Word being merged
  logic              pend_valid_r;
  logic [WORD_W-1:0] pend_word_r;
  logic [AXI_DW-1:0] pend_mask_r;
  logic [WORD_W-1:0] part_word;
  logic [AXI_DW-1:0] part_mask;
  logic              part_nz;
  logic              merge;
  logic              flush;
  logic              word_push;
  logic [ITEM_W-1:0] word_in;
  logic              word_full;
  logic              word_empty;
  logic              word_pop;
  logic [ITEM_W-1:0] word_head;

  assign part_word = it_phase_r ? it_lo_word_r : it_hi_word_r;
  assign part_mask = it_phase_r ? it_lo_mask_r : it_hi_mask_r;
  assign part_nz = it_phase_r ? it_lo_nz_r : it_hi_nz_r;
  assign merge = pend_valid_r && (pend_word_r == part_word);

  assign it_step = it_valid_r && (!part_nz || merge || !pend_valid_r || !word_full);
  assign it_done = it_step && (it_phase_r || !it_lo_nz_r);
  assign it_load = (state_r == FX_RUN) && !list_mode && !entry_empty && (!it_valid_r || it_done);

  assign flush = (state_r == FX_RUN) && (left_r == '0) && !rd_pend_r && entry_empty &&
                 !it_valid_r && pend_valid_r && !word_full;
  assign word_push = flush || (it_step && part_nz && !merge && pend_valid_r);
  assign word_in = {pend_word_r, pend_mask_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      it_valid_r <= 1'b0;
      it_phase_r <= 1'b0;
    end else if (it_load) begin
      it_valid_r <= 1'b1;
      it_phase_r <= !hi_nz;
    end else if (it_done) begin
      it_valid_r <= 1'b0;
    end else if (it_step) begin
      it_phase_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (it_load) begin
      it_hi_word_r <= low_word + WORD_W'(1);
      it_hi_mask_r <= spread[2*AXI_DW-1:AXI_DW];
      it_hi_nz_r <= hi_nz;
      it_lo_word_r <= low_word;
      it_lo_mask_r <= spread[AXI_DW-1:0];
      it_lo_nz_r <= lo_nz;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (flush) begin
      pend_valid_r <= 1'b0;
    end else if (it_step && part_nz) begin
      pend_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (it_step && part_nz) begin
      pend_word_r <= part_word;
      pend_mask_r <= merge ? (pend_mask_r ^ part_mask) : part_mask;
    end
  end

  ilc_fifo #(
    .WIDTH(ITEM_W),
    .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (word_push),
    .i_data (word_in),
    .o_full (word_full),
    .i_pop  (word_pop),
    .o_data (word_head),
    .o_empty(word_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ROOT STREAM
  logic                ls_valid_r;
  logic                ls_last_r;  // one root left in the mask
  logic [BLOCK_W-1:0]  ls_block_r;
  logic [LANES-1:0]    ls_mask_r;
  logic [RCOUNT_W-1:0] ls_sent_r;
  logic [LANE_W-1:0]   ls_low;
  logic [LANES-1:0]    ls_rest;
  logic                ls_load;
  logic                root_valid_r;
  logic [GF_M-1:0]     root_pos_r;
  logic [TAG_W-1:0]    root_tag_r;
  logic                root_last_r;

  // The last-root flag is kept with the mask, so the next entry is popped
  // without waiting for the mask to be searched.
  // Pairs are merged level by level: a pair has a root if either half has
  // one, and two if both halves have one or either half has two.
  function automatic logic one_or_none(logic [LANES-1:0] mask);
    logic [LANES-1:0] any;
    logic [LANES-1:0] two;
    any = mask;
    two = '0;
    for (int width = LANES / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        two[k] = two[2*k] || two[2*k+1] || (any[2*k] && any[2*k+1]);
        any[k] = any[2*k] || any[2*k+1];
      end
    end
    return !two[0];
  endfunction

  always_comb begin
    ls_low = '0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (ls_mask_r[k]) ls_low = LANE_W'(k);
    end
    ls_rest = ls_mask_r & (ls_mask_r - LANES'(1));
  end

  assign ls_load = (state_r == FX_RUN) && list_mode && !entry_empty &&
                   (!ls_valid_r || ls_last_r);
  assign entry_pop = it_load || ls_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls_valid_r <= 1'b0;
    end else if (ls_load) begin
      ls_valid_r <= 1'b1;
    end else if (ls_valid_r && ls_last_r) begin
      ls_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ls_load) begin
      ls_block_r <= entry_head.block;
      ls_mask_r <= entry_head.roots;
      ls_last_r <= one_or_none(entry_head.roots);
    end else begin
      ls_mask_r <= ls_rest;
      ls_last_r <= one_or_none(ls_rest);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls_sent_r <= '0;
      root_valid_r <= 1'b0;
    end else begin
      root_valid_r <= ls_valid_r;
      if (job_take) begin
        ls_sent_r <= '0;
      end else if (ls_valid_r) begin
        ls_sent_r <= ls_sent_r + RCOUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    root_pos_r <= {ls_block_r, ls_low};
    root_tag_r <= job_r.tag;
    root_last_r <= (ls_sent_r + RCOUNT_W'(1) == job_r.count);
  end

  assign o_root_valid = root_valid_r;
  assign o_root_pos = root_pos_r;
  assign o_root_tag = root_tag_r;
  assign o_root_last = root_last_r;

  // READ-MODIFY-WRITE
  // A word stays in the flight table from its read until its write is
  // loaded; a read of a word still there would miss the earlier flips.
  logic [FLIGHT-1:0]               fl_busy_r;
  logic [FLIGHT-1:0]               fl_data_r;
  logic [FLIGHT-1:0][WORD_W-1:0]   fl_word_r;
  logic [FLIGHT-1:0][AXI_DW-1:0]   fl_val_r;
  logic [FLIGHT_W-1:0]             fl_head_r;
  logic [FLIGHT_W-1:0]             fl_tail_r;
  logic [FLIGHT_W-1:0]             fl_dptr_r;
  logic                            fx_valid_r;
  word_req_t                       fx_req_r;
  logic                            held_r;     // request refused by the buffer, shown again
  word_req_t                       held_req_r;
  logic [WORD_W-1:0]               head_word;
  logic [AXI_DW-1:0]               head_mask;
  logic                            hazard;
  logic                            out_free;
  logic                            wr_cand;
  logic                            rd_cand;
  logic                            load_wr;
  logic                            load_rd;
  logic                            rmw_idle;

  assign {head_word, head_mask} = word_head;

  always_comb begin
    hazard = (fx_valid_r && fx_req_r.we && (fx_req_r.word == head_word))
             || (held_r && held_req_r.we && (held_req_r.word == head_word));
    for (int e = 0; e < FLIGHT; e++) begin
      if (fl_busy_r[e] && (fl_word_r[e] == head_word)) hazard = 1'b1;
    end
  end

  // The request register moves on whenever nothing is held, so the buffer's
  // ready only decides whether the outgoing request is held for the next cycle.
  assign out_free = !fx_valid_r || !held_r;
  assign wr_cand = fl_busy_r[fl_head_r] && fl_data_r[fl_head_r];
  assign rd_cand = !word_empty && !fl_busy_r[fl_tail_r] && !hazard;
  assign load_wr = out_free && wr_cand;
  assign load_rd = out_free && !wr_cand && rd_cand;
  assign word_pop = load_rd;
  assign rmw_idle = word_empty && (fl_busy_r == '0) && !fx_valid_r && !held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_busy_r <= '0;
      fl_data_r <= '0;
      fl_head_r <= '0;
      fl_tail_r <= '0;
      fl_dptr_r <= '0;
    end else begin
      if (load_rd) begin
        fl_busy_r[fl_tail_r] <= 1'b1;
        fl_data_r[fl_tail_r] <= 1'b0;
        fl_tail_r <= fl_tail_r + FLIGHT_W'(1);
      end
      if (load_wr) begin
        fl_busy_r[fl_head_r] <= 1'b0;
        fl_head_r <= fl_head_r + FLIGHT_W'(1);
      end
      if (i_fix_rvalid) begin
        fl_data_r[fl_dptr_r] <= 1'b1;
        fl_dptr_r <= fl_dptr_r + FLIGHT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_rd) begin
      fl_word_r[fl_tail_r] <= head_word;
      fl_val_r[fl_tail_r] <= head_mask;
    end
    if (i_fix_rvalid) begin
      fl_val_r[fl_dptr_r] <= fl_val_r[fl_dptr_r] ^ i_fix_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fx_valid_r <= 1'b0;
    end else if (out_free) begin
      fx_valid_r <= load_wr || load_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_wr) begin
      fx_req_r.slot <= job_r.slot;
      fx_req_r.word <= fl_word_r[fl_head_r];
      fx_req_r.we <= 1'b1;
      fx_req_r.wdata <= fl_val_r[fl_head_r];
    end else if (load_rd) begin
      fx_req_r.slot <= job_r.slot;
      fx_req_r.word <= head_word;
      fx_req_r.we <= 1'b0;
      fx_req_r.wdata <= '0;
    end
  end

  // BUFFER EDGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= 1'b0;
    else held_r <= o_fix_valid && !i_fix_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!held_r) held_req_r <= fx_req_r;
  end

  assign o_fix_valid = held_r || fx_valid_r;
  assign o_fix_req = held_r ? held_req_r : fx_req_r;

  // JOB END
  assign job_end = (left_r == '0) && !rd_pend_r && entry_empty && !it_valid_r &&
                   !pend_valid_r && !ls_valid_r && rmw_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned flips;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_take) begin
      flips <= 0;
    end else if (load_rd) begin
      flips <= flips + $countones(head_mask);
    end
  end

  a_flip_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_done_valid && (job_r.op == CH_CORRECT || job_r.op == CH_FLIP)) |->
      ((flips == int'(job_r.count)) && (job_r.count <= RCOUNT_W'(t_value(job_r.mode.tsel)))))
    else $error("ilc_chien_fix: flipped %0d bits for %0d roots", flips, job_r.count);
  a_fix_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fix_valid && !i_fix_ready) |=> (o_fix_valid && $stable(o_fix_req)))
    else $error("ilc_chien_fix: request changed before it was taken");
  a_fix_word: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fix_valid |-> (o_fix_req.word <= last_word(job_r.mode)))
    else $error("ilc_chien_fix: word outside the codeword");
  a_rvalid_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fix_rvalid |-> (fl_busy_r[fl_dptr_r] && !fl_data_r[fl_dptr_r]))
    else $error("ilc_chien_fix: read data with no read in flight");
  a_root_list_only: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_root_valid |-> list_mode)
    else $error("ilc_chien_fix: root stream outside a list job");
  a_root_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && list_mode |-> (ls_sent_r == job_r.count))
    else $error("ilc_chien_fix: streamed %0d roots of %0d", ls_sent_r, job_r.count);
`endif

endmodule
