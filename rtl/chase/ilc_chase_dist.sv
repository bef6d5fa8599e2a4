// Chase distances: root queues, soft-store reads, per-pattern sums and the winner.
module ilc_chase_dist
  import ilc_pkg::*;
  import ilc_chase_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SECTOR
    input logic                         i_clear,
    input logic [ POS_W-1:0]            i_last_pos,   // n - 1
    input logic [SOFT_W-1:0]            i_soft_slot,
    input logic                         i_soft5,
    input logic [ L_MAX-1:0][POS_W-1:0] i_lrb_pos,
    input logic [ L_MAX-1:0][      2:0] i_lrb_rel,

    // CANDIDATES
    input logic              i_init_valid,
    input logic [ TAG_W-1:0] i_init_tag,
    input logic [DIST_W-1:0] i_init_dist,
    input logic [       1:0] i_root_valid,
    input logic [ POS_W-1:0] i_root_pos  [2],
    input logic [ TAG_W-1:0] i_root_tag  [2],
    input logic              i_res_valid,
    input logic              i_res_ok,
    input logic [ TAG_W-1:0] i_res_tag,

    // SOFT STORE READS
    output logic                           o_cr_valid,
    input  logic                           i_cr_ready,
    output soft_req_t                      o_cr_req,
    input  logic                           i_cr_rvalid,
    input  logic      [SOFT_WORD_BITS-1:0] i_cr_rdata,

    // STATUS
    output logic [ROOT_AW:0] o_used      [2],
    output logic [OUT_W-1:0] o_waiting,        // results not yet summed
    output logic             o_idle,
    output logic             o_best_valid,
    output logic [TAG_W-1:0] o_best_tag
);

  // ROOT QUEUES
  // One queue per pool stream because both streams can pulse in one cycle.
  logic  [RPTR_W-1:0] wr_cnt_r    [2];
  logic  [RPTR_W-1:0] rd_cnt_r    [2];
  logic  [RPTR_W-1:0] done_cnt_r  [2];
  logic  [RPTR_W-1:0] wr_cnt_nxt  [2];
  root_t              q_rdata     [2];
  logic  [       1:0] q_empty;
  logic  [       1:0] q_re;
  logic               pick;
  logic               pick_last_r;
  logic               advance;

  for (genvar s = 0; s < 2; s++) begin : g_queue
    root_t wdata;

    assign wdata.tag = i_root_tag[s];
    assign wdata.pos = i_root_pos[s];
    assign wr_cnt_nxt[s] = wr_cnt_r[s] + RPTR_W'(i_root_valid[s]);
    assign q_empty[s] = (wr_cnt_r[s] == rd_cnt_r[s]);
    assign o_used[s] = (ROOT_AW + 1)'(wr_cnt_r[s] - rd_cnt_r[s]);

    ilc_ram_1r1w #(
        .WIDTH($bits(root_t)),
        .DEPTH(ROOT_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_root_valid[s]),
        .i_waddr(wr_cnt_r[s][ROOT_AW-1:0]),
        .i_wdata(wdata),
        .i_re   (q_re[s]),
        .i_raddr(rd_cnt_r[s][ROOT_AW-1:0]),
        .o_rdata(q_rdata[s])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_cnt_r[s] <= '0;
        rd_cnt_r[s] <= '0;
      end else begin
        wr_cnt_r[s] <= wr_cnt_nxt[s];
        if (q_re[s]) rd_cnt_r[s] <= rd_cnt_r[s] + RPTR_W'(1);
      end
    end
  end

  // Alternate between the queues when both hold roots
  always_comb begin
    if (q_empty[0]) pick = 1'b1;
    else if (q_empty[1]) pick = 1'b0;
    else pick = !pick_last_r;
  end

  assign q_re[0] = advance && !q_empty[0] && (pick == 1'b0);
  assign q_re[1] = advance && !q_empty[1] && (pick == 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_last_r <= 1'b0;
    else if (|q_re) pick_last_r <= pick;
  end

  // MATCH STAGE
  // The RAM output holds the popped root until the pipeline moves on.
  logic              m_valid_r;
  logic              m_src_r;
  root_t             m_root;
  logic  [L_MAX-1:0] m_hit;
  logic              m_flip;
  logic  [      2:0] m_rel;

  assign m_root = q_rdata[m_src_r];

  always_comb begin
    logic [L_MAX-1:0] flips;
    flips = gray(m_root.tag);
    m_rel = '0;
    for (int b = 0; b < L_MAX; b++) begin
      m_hit[b] = flips[b] && (i_lrb_pos[b] == m_root.pos);
      if (m_hit[b]) m_rel = i_lrb_rel[b];
    end
    m_flip = |m_hit;
  end

  // Stream index j = n - 1 - pos
  logic                   j_valid_r;
  logic                   j_src_r;
  logic [      TAG_W-1:0] j_tag_r;
  logic                   j_flip_r;
  logic [            2:0] j_rel_r;
  logic [     JPOS_W-1:0] j_index_r;

  // Soft word j / 80 and lane j mod 80, as (j / 16) / 5 with 205 / 1024 for 1 / 5
  logic                   w_valid_r;
  logic                   w_src_r;
  logic [      TAG_W-1:0] w_tag_r;
  logic                   w_flip_r;
  logic [            2:0] w_rel_r;
  logic [SOFT_ADDR_W-1:0] w_word_r;
  logic [            6:0] w_lane_r;
  logic [     JPOS_W-5:0] j_sixteenth;
  logic [     JPOS_W+3:0] j_scaled;
  logic [SOFT_ADDR_W-1:0] j_word;
  logic [     JPOS_W-1:0] j_lane_full;

  assign j_sixteenth = j_index_r[JPOS_W-1:4];
  assign j_scaled = (JPOS_W + 4)'(j_sixteenth) * (JPOS_W + 4)'(205);
  assign j_word = SOFT_ADDR_W'(j_scaled >> 10);
  assign j_lane_full = j_index_r - ((JPOS_W'(j_word) << 6) + (JPOS_W'(j_word) << 4));

  // Soft reads
  logic w_read;
  assign w_read = w_valid_r && !w_flip_r;
  assign advance = !w_valid_r || !w_read || i_cr_ready;

  assign o_cr_valid = w_read && i_rst_n;
  assign o_cr_req.soft_slot = i_soft_slot;
  assign o_cr_req.word = w_word_r;
  assign o_cr_req.we = 1'b0;
  assign o_cr_req.wdata = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
      j_valid_r <= 1'b0;
      w_valid_r <= 1'b0;
    end else if (advance) begin
      m_valid_r <= |q_re;
      j_valid_r <= m_valid_r;
      w_valid_r <= j_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      if (|q_re) m_src_r <= pick;
      j_src_r   <= m_src_r;
      j_tag_r   <= m_root.tag;
      j_flip_r  <= m_flip;
      j_rel_r   <= m_rel;
      j_index_r <= i_last_pos - m_root.pos;
      w_src_r   <= j_src_r;
      w_tag_r   <= j_tag_r;
      w_flip_r  <= j_flip_r;
      w_rel_r   <= j_rel_r;
      w_word_r  <= j_word;
      w_lane_r  <= 7'(j_lane_full);
    end
  end

  // READ DELAY
  // Soft data returns two cycles after the read is taken; roots without a
  // read ride along so the sums stay in queue order.
  logic             d1_valid_r;
  logic             d2_valid_r;
  logic             d1_src_r;
  logic             d2_src_r;
  logic [TAG_W-1:0] d1_tag_r;
  logic [TAG_W-1:0] d2_tag_r;
  logic             d1_flip_r;
  logic             d2_flip_r;
  logic [      2:0] d1_rel_r;
  logic [      2:0] d2_rel_r;
  logic [      6:0] d1_lane_r;
  logic [      6:0] d2_lane_r;
  logic             leave;

  assign leave = w_valid_r && advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= leave;
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_src_r  <= w_src_r;
    d1_tag_r  <= w_tag_r;
    d1_flip_r <= w_flip_r;
    d1_rel_r  <= w_rel_r;
    d1_lane_r <= w_lane_r;
    d2_src_r  <= d1_src_r;
    d2_tag_r  <= d1_tag_r;
    d2_flip_r <= d1_flip_r;
    d2_rel_r  <= d1_rel_r;
    d2_lane_r <= d1_lane_r;
  end

  // RELIABILITY
  // r = |2c - N| for a root off the pattern; a root on a flip takes the flip back.
  logic [               2:0] count;
  logic [               3:0] twice;
  logic [               3:0] reads;
  logic [               2:0] r_root;
  logic                      a_valid_r;
  logic                      a_src_r;
  logic [         TAG_W-1:0] a_tag_r;
  logic                      a_sub_r;
  logic [               2:0] a_val_r;
  logic [CHASE_PATTERNS-1:0] a_sel_r;

  always_comb begin
    count = '0;
    for (int lane = 0; lane < SOFT_POS; lane++) begin
      if (d2_lane_r == 7'(lane)) count = i_cr_rdata[3*lane+:3];
    end
    twice  = {count, 1'b0};
    reads  = i_soft5 ? 4'd5 : 4'd3;
    r_root = 3'((twice >= reads) ? (twice - reads) : (reads - twice));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else a_valid_r <= d2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    a_src_r <= d2_src_r;
    a_tag_r <= d2_tag_r;
    a_sub_r <= d2_flip_r;
    a_val_r <= d2_flip_r ? d2_rel_r : r_root;
    for (int k = 0; k < CHASE_PATTERNS; k++) a_sel_r[k] <= (d2_tag_r == TAG_W'(k));
  end

  // SUMS
  // One adder for all patterns: the one-hot select reads the sum and writes it back.
  logic [DIST_W-1:0] sum_r[CHASE_PATTERNS];
  logic [DIST_W-1:0] sum_old;
  logic [DIST_W-1:0] sum_new;

  always_comb begin
    sum_old = '0;
    for (int k = 0; k < CHASE_PATTERNS; k++) begin
      sum_old = sum_old | (sum_r[k] & {DIST_W{a_sel_r[k]}});
    end
    sum_new = a_sub_r ? sum_old - DIST_W'(a_val_r) : sum_old + DIST_W'(a_val_r);
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < CHASE_PATTERNS; k++) begin
      if (i_init_valid && i_init_tag == TAG_W'(k)) begin
        sum_r[k] <= i_init_dist;
      end else if (a_valid_r && a_sel_r[k]) begin
        sum_r[k] <= sum_new;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_cnt_r[0] <= '0;
      done_cnt_r[1] <= '0;
    end else if (a_valid_r) begin
      done_cnt_r[a_src_r] <= done_cnt_r[a_src_r] + RPTR_W'(1);
    end
  end

  // RESULTS
  // A result is final once every root queued before it has been summed.
  cres_t              res_in;
  cres_t              res_head;
  logic               res_empty;
  logic               res_full;
  logic               res_ready;
  logic               passed0;
  logic               passed1;
  logic  [RPTR_W-1:0] gap0;
  logic  [RPTR_W-1:0] gap1;
  logic               best_valid_r;
  logic  [ TAG_W-1:0] best_tag_r;
  logic  [DIST_W-1:0] best_dist_r;
  logic  [DIST_W-1:0] head_dist;
  logic               fin_valid_r;  // final result, compared next cycle
  logic               fin_ok_r;
  logic  [ TAG_W-1:0] fin_tag_r;
  logic  [DIST_W-1:0] fin_dist_r;
  logic               better;

  assign res_in.tag = i_res_tag;
  assign res_in.ok = i_res_ok;
  assign res_in.mark0 = wr_cnt_nxt[0];
  assign res_in.mark1 = wr_cnt_nxt[1];

  ilc_fifo #(
      .WIDTH($bits(cres_t)),
      .DEPTH(MAX_OUT)
  ) u_res_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_res_valid),
      .i_data (res_in),
      .o_full (res_full),
      .i_pop  (res_ready),
      .o_data (res_head),
      .o_empty(res_empty),
      .o_count(o_waiting)
  );

  assign gap0 = done_cnt_r[0] - res_head.mark0;
  assign gap1 = done_cnt_r[1] - res_head.mark1;
  assign passed0 = !gap0[RPTR_W-1];
  assign passed1 = !gap1[RPTR_W-1];
  assign res_ready = !res_empty && passed0 && passed1;

  always_comb begin
    head_dist = '0;
    for (int k = 0; k < CHASE_PATTERNS; k++) begin
      if (res_head.tag == TAG_W'(k)) head_dist = sum_r[k];
    end
  end

  // WINNER
  // A final result and its distance are registered before the compare,
  // which keeps the result FIFO and the sum select off the winner flops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) fin_valid_r <= 1'b0;
    else fin_valid_r <= res_ready;
  end

  always_ff @(posedge i_clk) begin
    if (res_ready) begin
      fin_ok_r   <= res_head.ok;
      fin_tag_r  <= res_head.tag;
      fin_dist_r <= head_dist;
    end
  end

  assign better = !best_valid_r || (fin_dist_r < best_dist_r) ||
                  ((fin_dist_r == best_dist_r) && (fin_tag_r < best_tag_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      best_valid_r <= 1'b0;
    end else if (fin_valid_r && fin_ok_r && better) begin
      best_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fin_valid_r && fin_ok_r && better) begin
      best_tag_r  <= fin_tag_r;
      best_dist_r <= fin_dist_r;
    end
  end

  assign o_best_valid = best_valid_r;
  assign o_best_tag = best_tag_r;
  assign o_idle = res_empty && !fin_valid_r && (&q_empty) && !m_valid_r &&
                  !j_valid_r && !w_valid_r &&
                  !d1_valid_r && !d2_valid_r && !a_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_root_valid[0] |-> (o_used[0] < (ROOT_AW + 1)'(ROOT_DEPTH)))
  else $error("ilc_chase_dist: root queue 0 overflow");
  a_queue_room1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_root_valid[1] |-> (o_used[1] < (ROOT_AW + 1)'(ROOT_DEPTH)))
  else $error("ilc_chase_dist: root queue 1 overflow");
  a_res_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> !res_full)
  else $error("ilc_chase_dist: more results than candidates");
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r |-> (int'(w_word_r) < SOFT_WORDS && int'(w_lane_r) < SOFT_POS))
  else $error("ilc_chase_dist: soft word %0d lane %0d out of range", w_word_r, w_lane_r);
  a_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      j_valid_r |-> (int'(j_index_r) == int'(j_word) * SOFT_POS + int'(j_lane_full)))
  else $error("ilc_chase_dist: stream index %0d split wrongly", j_index_r);
  a_rdata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d2_valid_r && !d2_flip_r) |-> i_cr_rvalid)
  else $error("ilc_chase_dist: soft data missing two cycles after the read");
  a_rvalid_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cr_rvalid |-> (d2_valid_r && !d2_flip_r))
  else $error("ilc_chase_dist: soft data with no read");
  a_cr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cr_valid && !i_cr_ready) |=> (o_cr_valid && $stable(
      o_cr_req
  )))
  else $error("ilc_chase_dist: soft read changed before it was taken");
  a_sum_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (a_valid_r && a_sub_r) |-> (sum_old >= DIST_W'(a_val_r)))
  else $error("ilc_chase_dist: pattern %0d distance below zero", a_tag_r);
`endif

endmodule
