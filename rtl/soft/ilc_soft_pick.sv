// Least reliable positions of one lane's centre read, six per reliability class merged at the end.
module ilc_soft_pick
  import ilc_pkg::*;
  import ilc_soft_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_valid,   // centre word written, at most every other cycle
  input  logic [SOFT_WORD_BITS-1:0] i_counts,
  input  pick_tag_t                 i_tag,
  output logic                      o_valid,
  output lrb_wr_t                   o_lrb,
  output logic                      o_busy
);

  localparam int SUM_W = $clog2(HALF_POS + 1);

  typedef logic [NUM_CLASS-1:0][SOFT_POS-1:0] word_mask_t;
  typedef logic [NUM_CLASS-1:0][WORD_GROUPS-1:0][GCNT_W-1:0] word_cnt_t;
  typedef logic [NUM_CLASS-1:0][HALF_POS-1:0] half_mask_t;
  typedef logic [NUM_CLASS-1:0][HALF_GROUPS-1:0][GCNT_W-1:0] half_cnt_t;

  // Chunk facts that travel beside the masks.
  typedef struct packed {
    logic [SOFT_W-1:0] soft_slot;
    logic              first;
    logic              last;
    logic [POS_W-1:0]  top;        // codeword bit index of the chunk's position 0
  } chunk_tag_t;

  // One kept position: index within its chunk below the chunk's top index.
  typedef struct packed {
    logic [POS_W-1:0] top;
    logic [IDX_W-1:0] idx;
  } entry_t;

  function automatic logic [RANK_W-1:0] sat_rank(logic [SUM_W-1:0] value);
    return (value > SUM_W'(L_MAX)) ? RANK_W'(L_MAX) : RANK_W'(value);
  endfunction

  // CLASSES
  // Positions outside the codeword (the tail of the last word) join no class.
  word_mask_t class_mask;
  word_cnt_t  class_cnt;

  always_comb begin
    for (int k = 0; k < SOFT_POS; k++) begin
      logic [2:0] c;
      logic       covered;
      c = i_counts[3*k+:3];
      covered = (k / 8) < int'(i_tag.nbytes);
      if (i_tag.soft5) begin
        class_mask[0][k] = covered && (c == 3'd2 || c == 3'd3);
        class_mask[1][k] = covered && (c == 3'd1 || c == 3'd4);
        class_mask[2][k] = covered && (c == 3'd0 || c == 3'd5);
      end else begin
        class_mask[0][k] = covered && (c == 3'd1 || c == 3'd2);
        class_mask[1][k] = covered && (c == 3'd0 || c == 3'd3);
        class_mask[2][k] = 1'b0;
      end
    end
    for (int r = 0; r < NUM_CLASS; r++) begin
      for (int g = 0; g < WORD_GROUPS; g++) begin
        class_cnt[r][g] = GCNT_W'($countones(class_mask[r][GROUP_POS*g+:GROUP_POS]));
      end
    end
  end

  // The upper half waits a cycle and then moves down, so the next stage
  // always reads the same flops.
  logic       c_valid_r;
  logic       c_half_r;    // second half of the word is due
  half_mask_t lo_mask_r;
  half_mask_t hi_mask_r;
  half_cnt_t  lo_cnt_r;
  half_cnt_t  hi_cnt_r;
  chunk_tag_t lo_tag_r;
  chunk_tag_t hi_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_half_r <= 1'b0;
    end else begin
      c_valid_r <= i_valid;
      c_half_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int r = 0; r < NUM_CLASS; r++) begin
        lo_mask_r[r] <= class_mask[r][HALF_POS-1:0];
        hi_mask_r[r] <= class_mask[r][SOFT_POS-1:HALF_POS];
        lo_cnt_r[r] <= class_cnt[r][HALF_GROUPS-1:0];
        hi_cnt_r[r] <= class_cnt[r][WORD_GROUPS-1:HALF_GROUPS];
      end
      lo_tag_r.soft_slot <= i_tag.soft_slot;
      lo_tag_r.first <= i_tag.first;
      lo_tag_r.last <= 1'b0;
      lo_tag_r.top <= i_tag.top;
      hi_tag_r.soft_slot <= i_tag.soft_slot;
      hi_tag_r.first <= 1'b0;
      hi_tag_r.last <= i_tag.last;
      hi_tag_r.top <= i_tag.top - POS_W'(HALF_POS);
    end else if (c_valid_r) begin
      lo_mask_r <= hi_mask_r;
      lo_cnt_r <= hi_cnt_r;
      lo_tag_r <= hi_tag_r;
    end
  end

  // GROUP BASES
  // Each group of eight gets the number of earlier class members in its half.
  logic                                              b_active;
  logic [NUM_CLASS-1:0][HALF_GROUPS-1:0][RANK_W-1:0] half_base;
  logic [NUM_CLASS-1:0][RANK_W-1:0]                  half_total;

  assign b_active = c_valid_r || c_half_r;

  always_comb begin
    for (int r = 0; r < NUM_CLASS; r++) begin
      logic [SUM_W-1:0] run;
      run = '0;
      for (int g = 0; g < HALF_GROUPS; g++) begin
        half_base[r][g] = sat_rank(run);
        run = run + SUM_W'(lo_cnt_r[r][g]);
      end
      half_total[r] = sat_rank(run);
    end
  end

  logic                                              b_valid_r;
  logic [NUM_CLASS-1:0][HALF_POS-1:0]                b_mask_r;
  logic [NUM_CLASS-1:0][HALF_GROUPS-1:0][RANK_W-1:0] b_base_r;
  logic [NUM_CLASS-1:0][RANK_W-1:0]                  b_total_r;
  chunk_tag_t                                        b_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= b_active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_active) begin
      b_mask_r <= lo_mask_r;
      b_base_r <= half_base;
      b_total_r <= half_total;
      b_tag_r <= lo_tag_r;
    end
  end

  // FIRST SIX OF A HALF
  // Rank of a member = its group's base plus the members before it in the
  // group. The member of rank i fills entry i.
  logic [NUM_CLASS-1:0][L_MAX-1:0][IDX_W-1:0] found_idx;

  always_comb begin
    for (int r = 0; r < NUM_CLASS; r++) begin
      found_idx[r] = '0;
      for (int i = 0; i < HALF_POS; i++) begin
        logic [RANK_W:0] rank;
        int              g;
        g = i / GROUP_POS;
        rank = (RANK_W + 1)'(b_base_r[r][g]);
        for (int b = GROUP_POS * g; b < i; b++) rank = rank + (RANK_W + 1)'(b_mask_r[r][b]);
        for (int e = 0; e < L_MAX; e++) begin
          if (b_mask_r[r][i] && rank == (RANK_W + 1)'(e)) found_idx[r][e] |= IDX_W'(i);
        end
      end
    end
  end

  logic                                        f_valid_r;
  logic [NUM_CLASS-1:0][L_MAX-1:0][IDX_W-1:0]  f_idx_r;
  logic [NUM_CLASS-1:0][RANK_W-1:0]            f_total_r;
  chunk_tag_t                                  f_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
    end else begin
      f_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      f_idx_r <= found_idx;
      f_total_r <= b_total_r;
      f_tag_r <= b_tag_r;
    end
  end

  // CLASS LISTS
  // Each class keeps its first six members in stream order. Word 0 of a
  // centre read starts the lists afresh.
  logic [NUM_CLASS-1:0][RANK_W-1:0]           have_r;
  entry_t                                     list_r [NUM_CLASS][L_MAX];
  logic                                       done_r;
  logic [SOFT_W-1:0]                          done_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= f_valid_r && f_tag_r.last;
      if (f_valid_r) begin
        for (int r = 0; r < NUM_CLASS; r++) begin
          logic [RANK_W:0] have;
          have = f_tag_r.first ? '0 : (RANK_W + 1)'(have_r[r]);
          have = have + (RANK_W + 1)'(f_total_r[r]);
          have_r[r] <= (have > (RANK_W + 1)'(L_MAX)) ? RANK_W'(L_MAX) : RANK_W'(have);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (f_valid_r) begin
      done_slot_r <= f_tag_r.soft_slot;
      for (int r = 0; r < NUM_CLASS; r++) begin
        logic [RANK_W-1:0] have;
        have = f_tag_r.first ? '0 : have_r[r];
        for (int e = 0; e < L_MAX; e++) begin
          for (int k = 0; k <= e; k++) begin
            if (have == RANK_W'(e - k) && RANK_W'(k) < f_total_r[r]) begin
              list_r[r][e].top <= f_tag_r.top;
              list_r[r][e].idx <= f_idx_r[r][k];
            end
          end
        end
      end
    end
  end

  // MERGE
  // Class r = 1 comes first, then r = 3, then r = 5.
  logic                               o_valid_r;
  logic [SOFT_W-1:0]                  o_slot_r;
  entry_t [L_MAX-1:0]                 o_entry_r;
  logic [L_MAX-1:0][REL_W-1:0]        o_rel_r;
  entry_t [L_MAX-1:0]                 merge_entry;
  logic [L_MAX-1:0][REL_W-1:0]        merge_rel;

  always_comb begin
    logic [RANK_W:0] end1;
    logic [RANK_W:0] end3;
    end1 = (RANK_W + 1)'(have_r[0]);
    end3 = end1 + (RANK_W + 1)'(have_r[1]);
    for (int e = 0; e < L_MAX; e++) begin
      logic [RANK_W:0] at;
      at = (RANK_W + 1)'(e);
      merge_entry[e] = list_r[0][e];
      merge_rel[e] = REL_W'(1);
      for (int k = 0; k <= e; k++) begin
        if (at >= end1 && at < end3 && at - end1 == (RANK_W + 1)'(k)) begin
          merge_entry[e] = list_r[1][k];
          merge_rel[e] = REL_W'(3);
        end
        if (at >= end3 && at - end3 == (RANK_W + 1)'(k)) begin
          merge_entry[e] = list_r[2][k];
          merge_rel[e] = REL_W'(5);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid_r <= 1'b0;
    end else begin
      o_valid_r <= done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_r) begin
      o_slot_r <= done_slot_r;
      o_entry_r <= merge_entry;
      o_rel_r <= merge_rel;
    end
  end

  always_comb begin
    o_lrb.soft_slot = o_slot_r;
    o_lrb.rel = o_rel_r;
    for (int e = 0; e < L_MAX; e++) begin
      o_lrb.pos[e] = o_entry_r[e].top - POS_W'(o_entry_r[e].idx);
    end
  end

  assign o_valid = o_valid_r;
  assign o_busy = c_valid_r || c_half_r || b_valid_r || f_valid_r || done_r || o_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_word_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !c_valid_r)
    else $error("ilc_soft_pick: centre words less than two cycles apart");
  a_lists_full: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> (RANK_W + 2)'(have_r[0]) + (RANK_W + 2)'(have_r[1]) + (RANK_W + 2)'(have_r[2])
               >= (RANK_W + 2)'(L_MAX))
    else $error("ilc_soft_pick: fewer than six positions at the end of a centre read");
  a_first_then_last: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_tag.first) |-> !(c_valid_r || c_half_r || b_valid_r || f_valid_r))
    else $error("ilc_soft_pick: centre read starts while another is still being merged");

  // Distinct positions
  function automatic logic pos_distinct(logic [L_MAX-1:0][POS_W-1:0] pos);
    for (int i = 0; i < L_MAX; i++) begin
      for (int j = i + 1; j < L_MAX; j++) begin
        if (pos[i] == pos[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_pos_distinct: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> pos_distinct(o_lrb.pos))
    else $error("ilc_soft_pick: soft slot %0d picked one position twice", o_lrb.soft_slot);
`endif

endmodule
