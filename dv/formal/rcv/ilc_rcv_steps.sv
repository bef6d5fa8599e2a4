// Recovery step of one slot of the recovery controller, its order and the time spent in it.
module ilc_rcv_steps
  import ilc_pkg::*;
  import ilc_rcv_pkg::*;
#(
  parameter int BOUND = 162                     // cycles in one step
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [SLOT_W-1:0]     i_track,

  input  sect_ctx_t             i_slot_ctx [NUM_SLOTS],
  input  logic [NUM_CHAN-1:0]   i_res_valid,
  input  synd_res_t             i_res [NUM_CHAN],
  input  logic                  i_wr_free_valid,
  input  logic [SLOT_W-1:0]     i_wr_free_slot,
  input  logic                  o_free_valid,
  input  logic [SLOT_W-1:0]     o_free_slot,

  // LIST STAGE
  input  logic                  p3_valid_r,
  input  logic [SLOT_W-1:0]     p3_slot_r,
  input  logic                  p3_push_r,
  input  logic [LIST_W-1:0]     p3_list_r,
  input  logic                  p3_end_r,
  input  rstate_e               p3_state_r,
  input  logic                  p3_row_we_r,
  input  logic [ROWSEL_W-1:0]   p3_row_r,
  input  logic                  p3_soft_set_r
);

  // Steps in recovery order. Retry row r has rank RANK_RETRY0 + r.
  localparam int RANK_W = 5;
  localparam logic [RANK_W-1:0] RANK_NONE = 5'd0;
  localparam logic [RANK_W-1:0] RANK_FAST = 5'd1;
  localparam logic [RANK_W-1:0] RANK_HARD = 5'd2;
  localparam logic [RANK_W-1:0] RANK_RETRY0 = 5'd2;
  localparam logic [RANK_W-1:0] RANK_SOFT = 5'd18;
  localparam logic [RANK_W-1:0] RANK_MBX = 5'd19;
  localparam logic [RANK_W-1:0] RANK_XOR = 5'd20;
  localparam logic [RANK_W-1:0] RANK_DONE = 5'd21;
  localparam int AGE_W = $clog2(BOUND + 1);

  // EVENTS OF THE TRACKED SLOT
  logic              entry;
  logic              passed;
  logic              left;
  logic              event_in;
  logic              to_dec;
  logic              to_retry;
  logic              to_soft_read;
  logic              to_soft_wait;
  logic              to_chase;
  logic              to_mbx;
  logic              to_xor;
  logic              done;

  always_comb begin
    entry = 1'b0;
    passed = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_res_valid[c] && i_res[c].slot == i_track && i_res[c].rkind == RK_NORMAL) begin
        entry = 1'b1;
        passed = i_res[c].zero && i_slot_ctx[i_track].mode.kind != KIND_SCRUB;
      end
    end
    left = (o_free_valid && o_free_slot == i_track) || (i_wr_free_valid && i_wr_free_slot == i_track);

    event_in = p3_valid_r && p3_slot_r == i_track;
    done = p3_end_r || (p3_push_r && p3_list_r == LIST_W'(LIST_WR));
    to_dec = p3_push_r && p3_list_r < LIST_W'(LIST_WR);
    to_retry = p3_push_r && p3_list_r >= LIST_W'(LIST_RR) && p3_list_r < LIST_W'(LIST_SS) && p3_row_we_r;
    to_soft_read = p3_push_r && p3_soft_set_r;
    to_soft_wait = p3_push_r && p3_list_r >= LIST_W'(LIST_SS) && p3_list_r < LIST_W'(LIST_CH);
    to_chase = p3_push_r && p3_list_r >= LIST_W'(LIST_CH) && p3_list_r < LIST_W'(LIST_MB);
    to_mbx = p3_push_r && p3_list_r >= LIST_W'(LIST_MB) && p3_list_r < LIST_W'(LIST_XW);
    to_xor = p3_push_r && p3_list_r >= LIST_W'(LIST_XW);
  end

  // RANK
  // Moves that start a step name their rank. The others stay in the step
  // and are allowed only in the steps listed.
  logic [RANK_W-1:0] rank_r;
  logic [RANK_W-1:0] target;
  logic              starts;
  logic              in_step_ok;

  always_comb begin
    starts = 1'b1;
    in_step_ok = 1'b1;
    target = rank_r;
    if (done) begin
      target = RANK_DONE;
    end else if (to_retry) begin
      target = RANK_RETRY0 + RANK_W'(p3_row_r);
    end else if (to_xor) begin
      target = RANK_XOR;
    end else if (to_mbx) begin
      target = RANK_MBX;
    end else if (to_dec && rank_r == RANK_FAST) begin
      target = RANK_HARD;
    end else if (to_soft_wait && rank_r != RANK_MBX) begin
      target = RANK_SOFT;
    end else begin
      // Decode of a retry or centre read, the soft read set, Chase, and the
      // mailbox's own soft read, fill and MDN_SOFT.
      starts = 1'b0;
      if (to_dec) in_step_ok = (rank_r > RANK_HARD && rank_r <= RANK_SOFT);
      else if (to_soft_read) in_step_ok = (rank_r == RANK_SOFT || rank_r == RANK_MBX);
      else if (to_chase) in_step_ok = (rank_r == RANK_SOFT);
      else if (to_soft_wait) in_step_ok = (rank_r == RANK_MBX);
      else in_step_ok = (rank_r == RANK_MBX && p3_state_r == RS_MBX);
    end
  end

  logic [AGE_W-1:0] age_r;
  logic             counting;

  assign counting = rank_r != RANK_NONE && rank_r != RANK_DONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_r <= RANK_NONE;
      age_r <= '0;
    end else if (entry) begin
      rank_r <= passed ? RANK_NONE : RANK_FAST;
      age_r <= '0;
    end else if (left) begin
      rank_r <= RANK_NONE;
      age_r <= '0;
    end else if (event_in && target != rank_r) begin
      rank_r <= target;
      age_r <= '0;
    end else if (counting && age_r != AGE_W'(BOUND)) begin
      age_r <= age_r + 1'b1;
    end
  end

  // PROPERTIES
  logic rank_ok;

  assign rank_ok = !event_in || (starts ? target > rank_r : in_step_ok);

`ifdef FORMAL
`ifdef ILC_RCV_PROVE_RANK
  a_rank: assert property (@(posedge i_clk) !i_rst_n || rank_ok);
`endif
`ifdef ILC_RCV_COVER_STEPS
  c_hard: cover property (@(posedge i_clk) i_rst_n && rank_r == RANK_HARD && age_r == '0);
  c_retry: cover property (@(posedge i_clk) i_rst_n && rank_r == RANK_RETRY0 + 1'b1 && age_r == '0);
  c_soft: cover property (@(posedge i_clk) i_rst_n && rank_r == RANK_SOFT && age_r == '0);
  c_done: cover property (@(posedge i_clk) i_rst_n && rank_r == RANK_DONE);
`endif
`ifdef ILC_RCV_PROVE_STEP
  a_step_bound: assert property (@(posedge i_clk) !i_rst_n || age_r < AGE_W'(BOUND));
`endif
`else
  a_rank: assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_ok)
    else $error("ilc_rcv_steps: slot %0d moves from step %0d to %0d, or leaves the recovery order",
                i_track, rank_r, target);
  a_step_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r < AGE_W'(BOUND))
    else $error("ilc_rcv_steps: slot %0d spent %0d cycles in step %0d", i_track, age_r, rank_r);
`endif

endmodule
