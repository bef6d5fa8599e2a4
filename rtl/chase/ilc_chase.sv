// Chase-II over the least reliable positions of one sector at a time.
module ilc_chase
  import ilc_pkg::*;
  import ilc_chase_pkg::*;
#(
    parameter int TMAX = ilc_pkg::T_MAX,  // largest t, reduced only for layout
    localparam int SYND_W = TMAX * GF_M
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input sect_ctx_t                 i_slot_ctx[NUM_SLOTS],
    input logic      [NUM_SLOTS-1:0] i_discard,

    // SECTORS FROM THE RECOVERY CONTROLLER
    input  logic       [NUM_QUEUES-1:0] i_chase_req,
    input  logic       [    SLOT_W-1:0] i_chase_slot      [NUM_QUEUES],
    input  logic       [    SOFT_W-1:0] i_chase_soft      [NUM_QUEUES],
    output logic                        o_chase_grant,
    output logic       [   QUEUE_W-1:0] o_chase_grant_q,
    output logic                        o_chase_done_valid,
    input  logic                        i_chase_done_ready,
    output chase_res_t                  o_chase_done,

    // LEAST RELIABLE POSITIONS
    input lrb_t i_lrb[NUM_SOFT_SLOTS],

    // SYNDROME STORE
    output logic                 o_sread_valid,
    input  logic                 i_sread_ready,
    output logic [   SLOT_W-1:0] o_sread_slot,
    input  logic                 i_sread_rvalid,
    input  logic [   SYND_W-1:0] i_sread_data,

    // SOFT STORE READS
    output logic                           o_cr_valid,
    input  logic                           i_cr_ready,
    output soft_req_t                      o_cr_req,
    input  logic                           i_cr_rvalid,
    input  logic      [SOFT_WORD_BITS-1:0] i_cr_rdata,

    // POOL BACKGROUND PORT
    output logic                 o_bg_req,
    input  logic                 i_bg_grant,
    output logic [   SYND_W-1:0] o_bg_synd,
    output logic [   SLOT_W-1:0] o_bg_slot,
    output logic [    TAG_W-1:0] o_bg_tag,
    input  logic [          1:0] i_bg_root_valid,
    input  logic [    POS_W-1:0] i_bg_root_pos  [2],
    input  logic [    TAG_W-1:0] i_bg_root_tag  [2],
    input  logic                 i_bg_res_valid,
    input  logic                 i_bg_res_ok,
    input  logic [    TAG_W-1:0] i_bg_res_tag,

    // POOL APPLY PORT
    output logic                  o_apply_valid,
    input  logic                  i_apply_ready,
    output logic     [SLOT_W-1:0] o_apply_slot,
    output logic                  o_apply_pos_valid,
    input  logic                  i_apply_pos_ready,
    output logic     [ POS_W-1:0] o_apply_pos,
    output logic                  o_apply_pos_last,
    input  logic                  i_apply_res_valid,
    output logic                  o_apply_res_ready,
    input  dec_res_t              i_apply_res
);

  localparam int LIST_DEPTH = TMAX + L_MAX;  // roots of one decode and the test flips
  localparam int LIST_W = $clog2(LIST_DEPTH + 1);

  typedef enum logic [3:0] {
    CS_IDLE  = 4'd0,
    CS_LOAD  = 4'd1,   // context, positions, syndrome read
    CS_SYND  = 4'd2,   // waiting for the centre syndromes
    CS_POW   = 4'd3,   // alpha^p and alpha^2p of each position
    CS_RUN   = 4'd4,   // patterns issued
    CS_DRAIN = 4'd5,   // last results and sums
    CS_MOVE  = 4'd6,   // syndromes walked back to the winner
    CS_RERUN = 4'd7,   // winner decoded again for its roots
    CS_FLIPS = 4'd8,   // test flips added to the list
    CS_APPLY = 4'd9,
    CS_POS   = 4'd10,
    CS_ARES  = 4'd11,
    CS_DONE  = 4'd12
  } cs_state_e;

  // SECTOR
  cs_state_e              state_r;
  logic      [SLOT_W-1:0] slot_r;
  logic      [SOFT_W-1:0] soft_r;
  logic                   soft5_r;
  lrb_t                   lrb_r;
  logic      [       6:0] t_r;
  logic      [       2:0] len_r;  // L
  logic      [ POS_W-1:0] last_pos_r;
  logic                   discard_r;
  logic                   dropped_r;  // discard seen during this sector
  logic                   ok_r;
  logic      [       7:0] bits_r;

  // Per-slot lookups, decoded in full
  mode_t                  ctx_mode;
  logic                   slot_discard;
  lrb_t                   soft_lrb;

  always_comb begin
    ctx_mode = '0;
    slot_discard = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_r == SLOT_W'(s)) begin
        ctx_mode = i_slot_ctx[s].mode;
        slot_discard = i_discard[s];
      end
    end
    soft_lrb = '0;
    for (int c = 0; c < NUM_SOFT_SLOTS; c++) begin
      if (soft_r == SOFT_W'(c)) soft_lrb = i_lrb[c];
    end
  end

  // SECTOR INTAKE
  // Round-robin from the queue after the last one served. A new grant waits
  // for the idle state, long after the popped list could have dropped.
  logic [RR_W-1:0]       take_after_r;
  logic                  take;
  logic [NUM_QUEUES-1:0] take_hot;
  logic [QUEUE_W-1:0]    take_q;

  assign take_hot = NUM_QUEUES'(rr_onehot(RR_W'(i_chase_req), take_after_r));
  assign take = (i_chase_req != '0) && (state_r == CS_IDLE) && i_rst_n;

  always_comb begin
    take_q = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (take_hot[q]) take_q = take_q | QUEUE_W'(q);
    end
  end

  assign o_chase_grant   = take;
  assign o_chase_grant_q = take_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_after_r <= '0;
    end else if (take) begin
      take_after_r <= rr_after(RR_W'(take_hot));
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      slot_r <= i_chase_slot[take_q];
      soft_r <= i_chase_soft[take_q];
    end
    if (state_r == CS_LOAD) begin
      soft5_r <= ctx_mode.soft5;
      lrb_r <= soft_lrb;
      t_r <= 7'(t_of(ctx_mode.tsel));
      len_r <= (ctx_mode.chase_l > 3'd6) ? 3'd6 : ctx_mode.chase_l;
      last_pos_r <= POS_W'({code_bytes(ctx_mode), 3'b000} - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= 1'b0;
      dropped_r <= 1'b0;
    end else begin
      discard_r <= slot_discard && (state_r != CS_IDLE);
      if (state_r == CS_IDLE) dropped_r <= 1'b0;
      else if (discard_r) dropped_r <= 1'b1;
    end
  end

  // CENTRE SYNDROMES
  logic sread_pend_r;

  assign o_sread_valid = (state_r == CS_LOAD) && i_rst_n;
  assign o_sread_slot  = slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sread_pend_r <= 1'b0;
    else if (o_sread_valid && i_sread_ready) sread_pend_r <= 1'b1;
    else if (i_sread_rvalid) sread_pend_r <= 1'b0;
  end

  // POWERS OF ALPHA
  // alpha^p from two 128-entry tables and one multiply, then its square.
  gf_t              pw_start_r   [L_MAX];
  gf_t              pw_step_r    [L_MAX];
  logic [      2:0] pw_idx_r;
  logic             pw_a_valid_r;
  logic [      2:0] pw_a_idx_r;
  gf_t              pw_lo_r;
  gf_t              pw_hi_r;
  logic             pw_b_valid_r;
  logic [      2:0] pw_b_idx_r;
  gf_t              pw_b_r;
  logic [POS_W-1:0] pw_pos;
  logic             pw_issue;

  assign pw_issue = (state_r == CS_POW) && (pw_idx_r < len_r);

  always_comb begin
    pw_pos = '0;
    for (int b = 0; b < L_MAX; b++) begin
      if (pw_idx_r == 3'(b)) pw_pos = lrb_r.pos[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw_idx_r <= '0;
      pw_a_valid_r <= 1'b0;
      pw_b_valid_r <= 1'b0;
    end else begin
      if (state_r == CS_LOAD) pw_idx_r <= '0;
      else if (pw_issue) pw_idx_r <= pw_idx_r + 3'd1;
      pw_a_valid_r <= pw_issue;
      pw_b_valid_r <= pw_a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pw_a_idx_r <= pw_idx_r;
    pw_lo_r <= POW_LO[pw_pos[SPLIT-1:0]];
    pw_hi_r <= POW_HI[pw_pos[POS_W-1:SPLIT]];
    pw_b_idx_r <= pw_a_idx_r;
    pw_b_r <= gf_mul(pw_lo_r, pw_hi_r);
    for (int b = 0; b < L_MAX; b++) begin
      if (pw_b_valid_r && pw_b_idx_r == 3'(b)) begin
        pw_start_r[b] <= pw_b_r;
        pw_step_r[b]  <= gf_sq(pw_b_r);
      end
    end
  end

  // COLUMN ADDER
  // Adds h(p_b) to the candidate: element i is alpha^((2i+1)p_b), one
  // multiply a cycle, t cycles.
  logic [   SYND_W-1:0] cand_r;
  logic                 col_busy_r;
  logic [          2:0] col_b_r;
  logic [          6:0] col_i_r;
  gf_t                  col_e_r;
  gf_t                  col_step;
  gf_t                  col_first;
  logic                 col_go;
  logic [          2:0] col_go_b;

  always_comb begin
    col_step  = '0;
    col_first = '0;
    for (int b = 0; b < L_MAX; b++) begin
      if (col_b_r == 3'(b)) col_step = pw_step_r[b];
      if (col_go_b == 3'(b)) col_first = pw_start_r[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_busy_r <= 1'b0;
      col_i_r <= '0;
    end else if (col_go) begin
      col_busy_r <= 1'b1;
      col_i_r <= '0;
    end else if (col_busy_r) begin
      if (col_i_r == t_r - 7'd1) col_busy_r <= 1'b0;
      col_i_r <= col_i_r + 7'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_go) begin
      col_b_r <= col_go_b;
      col_e_r <= col_first;
    end else if (col_busy_r) begin
      col_e_r <= gf_mul(col_e_r, col_step);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CS_SYND && i_sread_rvalid) begin
      cand_r <= i_sread_data;
    end else if (col_busy_r) begin
      for (int i = 0; i < TMAX; i++) begin
        if (col_i_r == 7'(i)) cand_r[GF_M*i+:GF_M] <= cand_r[GF_M*i+:GF_M] ^ col_e_r;
      end
    end
  end

  // PATTERNS
  // Pattern k differs from k - 1 in the flip of its lowest set bit.
  logic [   TAG_W:0] k_r;  // pattern being built or offered
  logic [ L_MAX-1:0] flips_r;  // flips in the candidate syndromes
  logic [DIST_W-1:0] base_r;  // sum of r over those flips
  logic              built_r;  // candidate k is in cand_r
  logic              req_r;
  logic [ OUT_W-1:0] out_r;
  logic [   TAG_W:0] k_end;
  logic [       2:0] k_bit;
  logic [       2:0] k_rel;
  logic              k_flip;  // flip k_bit is in the candidate
  logic              move_flip;
  logic              grant;
  logic              room;
  logic              rerun_r;  // the winner's decode, roots go to the list
  logic [ TAG_W-1:0] win_r;
  logic [ L_MAX-1:0] win_flips;
  logic [ L_MAX-1:0] move_left;
  logic [       2:0] move_bit;

  // Root queue room
  logic [ ROOT_AW:0] used                                                  [2];
  logic [ OUT_W-1:0] waiting;
  logic [       9:0] need;

  assign k_end = (TAG_W + 1)'(1) << len_r;
  assign grant = i_bg_grant && req_r;
  assign win_flips = gray(win_r);
  assign move_left = flips_r ^ win_flips;

  always_comb begin
    k_bit = '0;
    for (int b = L_MAX - 1; b >= 0; b--) begin
      if (k_r[b]) k_bit = 3'(b);
    end
    move_bit = '0;
    for (int b = L_MAX - 1; b >= 0; b--) begin
      if (move_left[b]) move_bit = 3'(b);
    end
    k_rel = '0;
    k_flip = 1'b0;
    move_flip = 1'b0;
    for (int b = 0; b < L_MAX; b++) begin
      if (k_bit == 3'(b)) begin
        k_rel = lrb_r.rel[b];
        k_flip = flips_r[b];
      end
      if (move_bit == 3'(b)) move_flip = flips_r[b];
    end
  end

  // Each open candidate can still send t roots.
  assign need = 10'(t_r) * 10'(out_r + OUT_W'(1));
  assign room = (int'(out_r) + int'(waiting) < MAX_OUT) &&
                (10'(used[0]) + need <= 10'(ROOT_DEPTH)) &&
                (10'(used[1]) + need <= 10'(ROOT_DEPTH));

  always_comb begin
    col_go   = 1'b0;
    col_go_b = k_bit;
    if (!col_busy_r && !built_r) begin
      if (state_r == CS_RUN && k_r != k_end && !dropped_r) col_go = 1'b1;
      if (state_r == CS_MOVE && move_left != '0) begin
        col_go   = 1'b1;
        col_go_b = move_bit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      built_r <= 1'b0;
      req_r   <= 1'b0;
      out_r   <= '0;
    end else begin
      if (state_r == CS_LOAD) built_r <= 1'b0;
      else if (col_busy_r && col_i_r == t_r - 7'd1 && state_r == CS_RUN) built_r <= 1'b1;
      else if (state_r == CS_MOVE && !col_busy_r && !col_go && move_left == '0) built_r <= 1'b1;
      else if (grant) built_r <= 1'b0;

      if (grant || dropped_r) req_r <= 1'b0;
      else if (built_r && room && !req_r && (state_r == CS_RUN || state_r == CS_RERUN))
        req_r <= 1'b1;

      out_r <= out_r + OUT_W'(grant) - OUT_W'(i_bg_res_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_r <= '0;
      flips_r <= '0;
      base_r <= '0;
    end else if (state_r == CS_LOAD) begin
      k_r <= (TAG_W + 1)'(1);
      flips_r <= '0;
      base_r <= '0;
    end else if (col_go && state_r == CS_RUN) begin
      flips_r[k_bit] <= !k_flip;
      base_r <= k_flip ? base_r - DIST_W'(k_rel) : base_r + DIST_W'(k_rel);
    end else if (col_go && state_r == CS_MOVE) begin
      flips_r[move_bit] <= !move_flip;
    end else if (grant && state_r == CS_RUN) begin
      k_r <= k_r + (TAG_W + 1)'(1);
    end
  end

  assign o_bg_req  = req_r && i_rst_n;
  assign o_bg_synd = cand_r;
  assign o_bg_slot = slot_r;
  assign o_bg_tag  = rerun_r ? win_r : TAG_W'(k_r);

  // DISTANCES
  logic             dist_idle;
  logic             best_valid;
  logic [TAG_W-1:0] best_tag;
  logic [      1:0] root_valid_run;

  assign root_valid_run = rerun_r ? 2'b00 : i_bg_root_valid;

  ilc_chase_dist u_dist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (state_r == CS_LOAD),
      .i_last_pos  (last_pos_r),
      .i_soft_slot (soft_r),
      .i_soft5     (soft5_r),
      .i_lrb_pos   (lrb_r.pos),
      .i_lrb_rel   (lrb_r.rel),
      .i_init_valid(grant && !rerun_r),
      .i_init_tag  (TAG_W'(k_r)),
      .i_init_dist (base_r),
      .i_root_valid(root_valid_run),
      .i_root_pos  (i_bg_root_pos),
      .i_root_tag  (i_bg_root_tag),
      .i_res_valid (i_bg_res_valid && !rerun_r),
      .i_res_ok    (i_bg_res_ok),
      .i_res_tag   (i_bg_res_tag),
      .o_cr_valid  (o_cr_valid),
      .i_cr_ready  (i_cr_ready),
      .o_cr_req    (o_cr_req),
      .i_cr_rvalid (i_cr_rvalid),
      .i_cr_rdata  (i_cr_rdata),
      .o_used      (used),
      .o_waiting   (waiting),
      .o_idle      (dist_idle),
      .o_best_valid(best_valid),
      .o_best_tag  (best_tag)
  );

  // WINNER'S POSITIONS
  // The winner is decoded a second time for its roots, so no candidate keeps
  // its own. The list takes those roots, less any on a test flip, then the
  // flips that no root cancelled.
  logic [ POS_W-1:0] list_r                                 [LIST_DEPTH];
  logic [LIST_W-1:0] list_cnt_r;
  logic [LIST_W-1:0] list_idx_r;
  logic [ L_MAX-1:0] undone_r;  // flips cancelled by a root
  logic [       6:0] roots_r;
  logic [       2:0] flip_b_r;
  logic              root_in;
  logic [ POS_W-1:0] root_pos;
  logic [ L_MAX-1:0] root_hit;
  logic              rerun_res;
  logic              flip_add;
  logic              flip_win;
  logic              flip_undone;
  logic [ POS_W-1:0] flip_pos;

  assign root_in   = rerun_r && (|i_bg_root_valid);
  assign root_pos  = i_bg_root_valid[0] ? i_bg_root_pos[0] : i_bg_root_pos[1];
  assign rerun_res = rerun_r && i_bg_res_valid;
  assign flip_add  = (state_r == CS_FLIPS) && flip_win && !flip_undone;

  // flip_b_r runs one past the last flip, so its reads are decoded in full.
  always_comb begin
    flip_win = 1'b0;
    flip_undone = 1'b0;
    flip_pos = '0;
    for (int b = 0; b < L_MAX; b++) begin
      root_hit[b] = win_flips[b] && (lrb_r.pos[b] == root_pos);
      if (flip_b_r == 3'(b)) begin
        flip_win = win_flips[b];
        flip_undone = undone_r[b];
        flip_pos = lrb_r.pos[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_cnt_r <= '0;
      roots_r <= '0;
      undone_r <= '0;
      flip_b_r <= '0;
    end else if (state_r == CS_LOAD) begin
      list_cnt_r <= '0;
      roots_r <= '0;
      undone_r <= '0;
      flip_b_r <= '0;
    end else begin
      if (root_in) begin
        roots_r <= roots_r + 7'd1;
        if (root_hit != '0) undone_r <= undone_r | root_hit;
        else list_cnt_r <= list_cnt_r + LIST_W'(1);
      end else if (flip_add) begin
        list_cnt_r <= list_cnt_r + LIST_W'(1);
      end
      if (state_r == CS_FLIPS) flip_b_r <= flip_b_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < LIST_DEPTH; e++) begin
      if (list_cnt_r == LIST_W'(e)) begin
        if (root_in && root_hit == '0) list_r[e] <= root_pos;
        else if (flip_add) list_r[e] <= flip_pos;
      end
    end
  end

  // APPLY
  // The position on offer and the one after it are kept in flops, so the
  // pool's queue starts from a register and not from the list read. A take
  // moves the next position up and reads the one after it.
  logic             pos_take;
  logic [POS_W-1:0] pos_r;
  logic [POS_W-1:0] pos_next_r;
  logic             pos_last_r;
  logic [POS_W-1:0] pos_ahead;
  logic [ LIST_W:0] idx_ahead;  // two past the index, so one bit wider

  // The read index can pass the list, so the read is decoded in full.
  always_comb begin
    idx_ahead = (LIST_W + 1)'(list_idx_r) + (LIST_W + 1)'(2);
    pos_ahead = '0;
    for (int e = 0; e < LIST_DEPTH; e++) begin
      if (idx_ahead == (LIST_W + 1)'(e)) pos_ahead = list_r[e];
    end
  end

  assign o_apply_valid = (state_r == CS_APPLY) && i_rst_n;
  assign o_apply_slot = slot_r;
  assign o_apply_pos_valid = (state_r == CS_POS) && i_rst_n;
  assign o_apply_pos = pos_r;
  assign o_apply_pos_last = pos_last_r;
  assign o_apply_res_ready = (state_r == CS_ARES);
  assign pos_take = o_apply_pos_valid && i_apply_pos_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_idx_r <= '0;
      pos_last_r <= 1'b0;
    end else if (state_r == CS_APPLY) begin
      list_idx_r <= '0;
      pos_last_r <= (list_cnt_r == LIST_W'(1));
    end else if (pos_take) begin
      list_idx_r <= list_idx_r + LIST_W'(1);
      pos_last_r <= (idx_ahead == (LIST_W + 1)'(list_cnt_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CS_APPLY) begin
      pos_r <= list_r[0];
      pos_next_r <= list_r[1];
    end else if (pos_take) begin
      pos_r <= pos_next_r;
      pos_next_r <= pos_ahead;
    end
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CS_IDLE;
      rerun_r <= 1'b0;
      ok_r <= 1'b0;
      bits_r <= '0;
    end else begin
      case (state_r)
        CS_IDLE: begin
          if (take) state_r <= CS_LOAD;
        end
        CS_LOAD: begin
          ok_r   <= 1'b0;
          bits_r <= '0;
          if (i_sread_ready) state_r <= CS_SYND;
        end
        CS_SYND: begin
          if (i_sread_rvalid) state_r <= (len_r == '0) ? CS_DONE : CS_POW;
        end
        CS_POW: begin
          if (!pw_issue && !pw_a_valid_r && !pw_b_valid_r) state_r <= CS_RUN;
        end
        CS_RUN: begin
          if ((k_r == k_end && !built_r) || dropped_r) state_r <= CS_DRAIN;
        end
        CS_DRAIN: begin
          if (out_r == '0 && !req_r && !col_busy_r && dist_idle) begin
            if (dropped_r || !best_valid) state_r <= CS_DONE;
            else state_r <= CS_MOVE;
          end
        end
        CS_MOVE: begin
          if (built_r) begin
            state_r <= CS_RERUN;
            rerun_r <= 1'b1;
          end
        end
        CS_RERUN: begin
          if (rerun_res) begin
            rerun_r <= 1'b0;
            state_r <= (i_bg_res_ok && !dropped_r) ? CS_FLIPS : CS_DONE;
          end else if (dropped_r && !req_r && out_r == '0) begin
            rerun_r <= 1'b0;
            state_r <= CS_DONE;
          end
        end
        CS_FLIPS: begin
          if (flip_b_r == 3'(L_MAX - 1)) state_r <= CS_APPLY;
        end
        CS_APPLY: begin
          if (list_cnt_r == '0) state_r <= CS_DONE;
          else if (i_apply_ready) state_r <= CS_POS;
        end
        CS_POS: begin
          if (pos_take && o_apply_pos_last) state_r <= CS_ARES;
        end
        CS_ARES: begin
          if (i_apply_res_valid) begin
            ok_r <= i_apply_res.ok && !dropped_r && !discard_r;
            bits_r <= i_apply_res.bits;
            state_r <= CS_DONE;
          end
        end
        CS_DONE: begin
          if (i_chase_done_ready) state_r <= CS_IDLE;
        end
        default: state_r <= CS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CS_DRAIN) win_r <= best_tag;
  end

  assign o_chase_done_valid = (state_r == CS_DONE);
  assign o_chase_done.slot = slot_r;
  assign o_chase_done.ok = ok_r;
  assign o_chase_done.bits = bits_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lrb_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == CS_POW) |-> lrb_r.valid)
  else $error("ilc_chase: least reliable positions of soft slot %0d not valid", soft_r);
  a_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CS_LOAD) |-> (ctx_mode.chase_l != '0))
  else $error("ilc_chase: sector with L = 0");
  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pw_issue |-> (pw_pos <= last_pos_r))
  else $error("ilc_chase: least reliable position %0d outside the codeword", pw_pos);
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bg_grant |-> o_bg_req)
  else $error("ilc_chase: background grant without a request");
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bg_req && !i_bg_grant && !dropped_r) |=> (o_bg_req && $stable(
      o_bg_synd
  ) && $stable(
      o_bg_tag
  )))
  else $error("ilc_chase: background request changed before its grant");
  a_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(out_r) <= MAX_OUT)
  else $error("ilc_chase: %0d candidates open", out_r);
  a_res_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bg_res_valid |-> (out_r != '0))
  else $error("ilc_chase: background result with no candidate open");
  a_col_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_busy_r |-> !req_r)
  else $error("ilc_chase: candidate changed while offered");
  a_rerun_one_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rerun_r |-> (i_bg_root_valid != 2'b11))
  else $error("ilc_chase: two roots in one cycle from one decode");
  a_rerun_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      root_in |-> (i_bg_root_tag[i_bg_root_valid[0] ? 0 : 1] == win_r))
  else $error("ilc_chase: rerun root with a foreign tag");
  a_rerun_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rerun_res && !dropped_r) |-> i_bg_res_ok)
  else $error("ilc_chase: the winner failed its second decode");
  a_lane_flips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CS_APPLY) |-> (roots_r <= t_r))
  else $error("ilc_chase: decode lane flips %0d bits at t = %0d", roots_r, t_r);
  a_chase_flips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == CS_APPLY) |-> ($countones(
      win_flips
  ) <= int'(len_r)))
  else $error("ilc_chase: more than L test flips");
  a_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (root_in || flip_add) |-> (int'(list_cnt_r) < LIST_DEPTH))
  else $error("ilc_chase: position list overflow");
  a_apply_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CS_ARES && i_apply_res_valid) |->
      (i_apply_res.slot == slot_r && int'(i_apply_res.bits) == int'(list_cnt_r)))
  else $error("ilc_chase: apply result does not match the list sent");
  a_sread_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sread_rvalid |-> (state_r == CS_SYND && sread_pend_r))
  else $error("ilc_chase: syndrome data without a read");
  a_apply_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_pos_valid && !i_apply_pos_ready) |=> (o_apply_pos_valid && $stable(
      o_apply_pos
  )))
  else $error("ilc_chase: apply position changed before it was taken");
  a_done_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_chase_done_valid && !i_chase_done_ready) |=> (o_chase_done_valid && $stable(
      o_chase_done
  )))
  else $error("ilc_chase: done changed before it was taken");

  // The pool charges an apply t + L + 1 cycles of share credit, which holds
  // only while the list is at most t + L long and a position is offered in
  // every cycle from the handshake to the last one.
  a_apply_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_valid && i_apply_ready)
      |-> (list_cnt_r != '0 && 32'(list_cnt_r) <= 32'(t_r) + 32'(len_r)))
  else $error("ilc_chase: apply of %0d positions at t = %0d and L = %0d", list_cnt_r, t_r, len_r);
  a_apply_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_valid && i_apply_ready) |=> o_apply_pos_valid)
  else $error("ilc_chase: no position in the cycle after the apply handshake");
  a_apply_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_pos_valid && !(i_apply_pos_ready && o_apply_pos_last)) |=> o_apply_pos_valid)
  else $error("ilc_chase: gap in the apply positions");
  a_apply_one_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_pos_valid && i_apply_pos_ready && o_apply_pos_last) |=> !o_apply_pos_valid)
  else $error("ilc_chase: position offered after the last one");

  a_t_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == CS_POW) |-> (int'(t_r) <= TMAX))
  else $error("ilc_chase: sector with t = %0d in a build for t up to %0d", t_r, TMAX);

  // Indexes of the six-entry arrays and of the position list
  a_k_bit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (col_go && state_r == CS_RUN) |-> (int'(k_bit) < L_MAX))
  else $error("ilc_chase: flip %0d of a run", k_bit);
  a_move_bit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (col_go && state_r == CS_MOVE) |-> (int'(move_bit) < L_MAX))
  else $error("ilc_chase: flip %0d of a move", move_bit);
  a_flip_b_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CS_FLIPS) |-> (int'(flip_b_r) < L_MAX))
  else $error("ilc_chase: winner flip %0d", flip_b_r);
  a_apply_pos_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply_pos_valid |-> (o_apply_pos == list_r[list_idx_r]
                             && o_apply_pos_last == (list_idx_r == list_cnt_r - LIST_W'(1))))
  else $error("ilc_chase: position on offer differs from list entry %0d", list_idx_r);
  a_list_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply_pos_valid |-> (list_idx_r < list_cnt_r && int'(list_cnt_r) <= LIST_DEPTH))
  else $error("ilc_chase: position %0d of a list of %0d", list_idx_r, list_cnt_r);
`endif

endmodule
