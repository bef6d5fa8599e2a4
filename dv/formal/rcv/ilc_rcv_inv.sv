// Induction invariants of the recovery controller with one sector in it.
module ilc_rcv_inv
  import ilc_pkg::*;
  import ilc_rcv_pkg::*;
#(
  parameter int PLACE = 9,                      // cycles in one place
  parameter int BOUND = 162                     // cycles in one step, as the step checker has it
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_started,
  input logic [SLOT_W-1:0]       i_track,
  input sect_ctx_t               i_slot_ctx [NUM_SLOTS],

  // CONTROLLER
  input rstate_e                 state_r [NUM_SLOTS],
  input step_e                   step_r [NUM_SLOTS],
  input logic [ROWSEL_W-1:0]     row_r [NUM_SLOTS],
  input logic [NUM_SLOTS-1:0]    soft_r,
  input logic [NUM_SLOTS-1:0]    mbx_r,
  input logic [NUM_SLOTS-1:0]    discard_r,
  input logic [NUM_LISTS-1:0]    list_nonempty,
  input logic [SLOT_W-1:0]       list_head [NUM_LISTS],
  input logic [SLOT_W-1:0]       list_tail [NUM_LISTS],
  input logic [NUM_SLOTS-1:0]    list_head_onehot [NUM_LISTS],
  input logic                    p2_valid_r,
  input logic [SLOT_W-1:0]       p2_slot_r,
  input event_e                  p2_kind_r,
  input rkind_e                  p2_rkind_r,
  input mdn_e                    p2_mdn_r,
  input logic                    p3_valid_r,
  input logic [SLOT_W-1:0]       p3_slot_r,
  input logic                    ss_grant_r,
  input logic [QUEUE_W-1:0]      ss_grant_q_r,
  input logic                    chase_grant_r,
  input logic [QUEUE_W-1:0]      chase_grant_q_r,
  input logic [CHAN_W-1:0]       ss_chan_r [NUM_QUEUES],
  input logic                    drop_any,
  input logic [NUM_LISTS-1:0]    drop_first,
  input logic [LIST_W-1:0]       drop_l,
  input logic [2:0]              res_count [NUM_CHAN],
  input logic [1:0]              res_wr [NUM_CHAN],
  input logic [1:0]              res_rd [NUM_CHAN],
  input synd_res_t               res_head [NUM_CHAN],
  input logic [1:0]              mwq_count,
  input logic                    mwq_wr,
  input logic                    mwq_rd,
  input logic [SLOT_W-1:0]       mwq_slot,
  input logic [2:0]              send_count,
  input logic [1:0]              send_wr,
  input logic [1:0]              send_rd,
  input logic [NUM_CHAN-1:0]     rr_cand,
  input logic [DIE_W-1:0]        rr_cand_die [NUM_CHAN],
  input logic [NUM_CHAN-1:0]     rr_offer,
  input logic [DIE_W-1:0]        rr_die [NUM_CHAN],
  input logic [NUM_SLOTS-1:0]    rr_onehot [NUM_CHAN],
  input reread_t                 rr_data [NUM_CHAN],

  // ENVIRONMENT
  input logic [2:0]              own_r [NUM_SLOTS],
  input logic [NUM_SLOTS-1:0]    env_soft_read_r,
  input logic [NUM_SLOTS-1:0]    env_mdn_soft_r,
  input logic                    env_dec_wait_r,
  input dec_res_t                env_dec_res_r,
  input logic                    env_chase_wait_r,
  input chase_res_t              env_chase_done_r,
  input logic                    env_mdone_wait_r,
  input mbx_done_t               env_mdone_r,
  input logic [NUM_CHAN-1:0]     env_drop_wait_r,
  input logic [SLOT_W-1:0]       env_drop_slot_r [NUM_CHAN],

  // STEP CHECKER
  input logic [4:0]              rank_r,
  input logic [$clog2(BOUND+1)-1:0] age_r
);

  // Owners as the environment names them.
  localparam logic [2:0] OWN_FREE = 3'd0;
  localparam logic [2:0] OWN_RCV = 3'd1;
  localparam logic [2:0] OWN_POOL = 3'd2;
  localparam logic [2:0] OWN_SEQ = 3'd3;
  localparam logic [2:0] OWN_CHASE = 3'd4;
  localparam logic [2:0] OWN_MBX = 3'd5;
  localparam logic [2:0] OWN_WRITER = 3'd6;

  localparam logic [4:0] RANK_NONE = 5'd0;
  localparam logic [4:0] RANK_FAST = 5'd1;
  localparam logic [4:0] RANK_HARD = 5'd2;
  localparam logic [4:0] RANK_SOFT = 5'd18;
  localparam logic [4:0] RANK_MBX = 5'd19;
  localparam logic [4:0] RANK_DONE = 5'd21;

  // EVENT AT THE LIST STAGE
  event_e k3_kind_r;
  rkind_e k3_rkind_r;
  mdn_e   k3_mdn_r;

  always_ff @(posedge i_clk) begin
    k3_kind_r <= p2_kind_r;
    k3_rkind_r <= p2_rkind_r;
    k3_mdn_r <= p2_mdn_r;
  end

  // WHERE THE TRACKED SLOT IS
  logic [SLOT_W-1:0]    t;
  sect_ctx_t            ctx;
  rstate_e              st;
  logic [2:0]           own;
  logic [LIST_W-1:0]    l_dec;
  logic [LIST_W-1:0]    l_die;
  logic [LIST_W-1:0]    l_ss;
  logic [LIST_W-1:0]    l_ch;
  logic [LIST_W-1:0]    l_mb;
  logic                 in_dec;
  logic                 in_die;
  logic                 in_ss;
  logic                 in_ch;
  logic                 in_mb;
  logic                 in_wr;
  logic                 res_any;
  logic                 res_retry;
  logic                 res_centre;
  logic                 res_normal;
  logic                 ev;
  logic                 ev2;
  logic                 ev3;
  event_e               kind;
  logic                 is_res;
  rkind_e               rkind;
  logic                 in_flight;

  always_comb begin
    t = i_track;
    ctx = i_slot_ctx[t];
    st = state_r[t];
    own = own_r[t];
    l_dec = LIST_W'(LIST_DEC) + LIST_W'(ctx.queue);
    l_die = die_list(ctx.chan, ctx.die);
    l_ss = LIST_W'(LIST_SS) + LIST_W'(ctx.queue);
    l_ch = LIST_W'(LIST_CH) + LIST_W'(ctx.queue);
    l_mb = LIST_W'(LIST_MB) + LIST_W'(ctx.queue);
    in_dec = list_nonempty[l_dec];
    in_die = list_nonempty[l_die];
    in_ss = list_nonempty[l_ss];
    in_ch = list_nonempty[l_ch];
    in_mb = list_nonempty[l_mb];
    in_wr = list_nonempty[LIST_WR];

    res_any = 1'b0;
    res_retry = 1'b0;
    res_centre = 1'b0;
    res_normal = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (res_count[c] != '0) begin
        res_any = 1'b1;
        res_retry = res_retry || res_head[c].rkind == RK_RETRY;
        res_centre = res_centre || res_head[c].rkind == RK_CENTRE;
        res_normal = res_normal || res_head[c].rkind == RK_NORMAL;
      end
    end

    // One event at a time, in the result FIFO, the mailbox grant queue, or
    // one of the two pipeline stages.
    ev2 = p2_valid_r;
    ev3 = p3_valid_r;
    ev = ev2 || ev3;
    kind = ev2 ? p2_kind_r : k3_kind_r;
    rkind = ev2 ? p2_rkind_r : k3_rkind_r;
    is_res = ev && kind == EV_RES;
    in_flight = ev || res_any || mwq_count != '0;
  end

  // INVARIANTS
  logic              ok_others;
  logic              ok_lists;
  logic              ok_fifos;
  logic              ok_place;
  logic              ok_env;
  logic              ok_rr;
  logic              ok_rank;

  always_comb begin
    // Other slots stay free.
    ok_others = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (SLOT_W'(s) != t && (state_r[s] != RS_FREE || own_r[s] != OWN_FREE || soft_r[s] || mbx_r[s]
                             || discard_r[s] || env_soft_read_r[s])) ok_others = 1'b0;
    end
    if (discard_r[t] && st == RS_FREE) ok_others = 1'b0;
    if ((st inside {RS_FREE, RS_WRITER} || in_wr) && (mbx_r[t] || soft_r[t])) ok_others = 1'b0;

    // Only the tracked slot is listed, in the lists of its own queue and die.
    ok_lists = 1'b1;
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (list_nonempty[l]) begin
        if (list_head[l] != t || list_tail[l] != t || list_head_onehot[l] != (NUM_SLOTS'(1) << t))
          ok_lists = 1'b0;
        if (LIST_W'(l) != l_dec && LIST_W'(l) != l_die && LIST_W'(l) != l_ss && LIST_W'(l) != l_ch
            && LIST_W'(l) != l_mb && l != LIST_WR) ok_lists = 1'b0;
      end
    end
    if ((list_nonempty & (list_nonempty - 1'b1)) != '0) ok_lists = 1'b0;
    if ((list_nonempty != '0) != (st == RS_LIST)) ok_lists = 1'b0;
    if (in_ss && ss_chan_r[ctx.queue] != ctx.chan) ok_lists = 1'b0;
    if (ss_grant_r && !(in_ss && ss_grant_q_r == ctx.queue)) ok_lists = 1'b0;
    if (chase_grant_r && !(in_ch && chase_grant_q_r == ctx.queue)) ok_lists = 1'b0;
    if (drop_any && !(list_nonempty[drop_l] && drop_first == (NUM_LISTS'(1) << drop_l) && discard_r[t]
                      && drop_l != LIST_W'(LIST_WR))) ok_lists = 1'b0;

    // FIFO pointers agree with their counts, and only the tracked slot is queued.
    ok_fifos = 1'b1;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (res_count[c] > 3'd1 || res_wr[c] != res_rd[c] + 2'(res_count[c])) ok_fifos = 1'b0;
      if (res_count[c] != '0 && (res_head[c].slot != t || ctx.chan != CHAN_W'(c))) ok_fifos = 1'b0;
    end
    if (mwq_count > 2'd1 || mwq_wr != (mwq_rd ^ mwq_count[0])) ok_fifos = 1'b0;
    if (mwq_count != '0 && mwq_slot != t) ok_fifos = 1'b0;
    if (send_count > 3'd4 || send_wr != send_rd + 2'(send_count)) ok_fifos = 1'b0;
    if (ev2 && (p2_slot_r != t || ev3)) ok_fifos = 1'b0;
    if (ev3 && p3_slot_r != t) ok_fifos = 1'b0;
    begin
      logic [3:0] where;
      where = {ev, res_count[0] != '0, res_count[1] != '0, mwq_count != '0};
      if ((where & (where - 1'b1)) != '0) ok_fifos = 1'b0;
    end

    // Owner in the controller against the owner at the ports.
    ok_place = 1'b1;
    case (st)
      RS_FREE:   ok_place = !in_flight && own == OWN_FREE;
      RS_WRITER: ok_place = !in_flight && own == OWN_WRITER;
      RS_LIST:   ok_place = !in_flight && own == (chase_grant_r ? OWN_CHASE : OWN_RCV);
      RS_WAIT:   ok_place = in_flight && own == OWN_RCV
                            && (!ev || kind inside {EV_RES, EV_SOFT, EV_DROP, EV_MGRANT});
      RS_DECODE: ok_place = (!in_flight && own == OWN_POOL) || (ev && kind == EV_DEC && own == OWN_RCV);
      RS_SEQ:    ok_place = (!in_flight && own == OWN_SEQ) || (ev && kind == EV_RRDROP && own == OWN_RCV);
      RS_CHASE:  ok_place = (!in_flight && own == OWN_CHASE) || (ev && kind == EV_CHASE && own == OWN_RCV);
      RS_MBX:    ok_place = (!in_flight && own == OWN_MBX)
                            || (ev && kind == EV_MDONE && own == (p2_valid_r ? (p2_mdn_r == MDN_SOFT ? OWN_MBX : OWN_RCV)
                                                                             : (k3_mdn_r == MDN_SOFT ? OWN_MBX : OWN_RCV)));
      default:   ok_place = 1'b0;
    endcase
    if (mwq_count != '0 && st != RS_WAIT) ok_place = 1'b0;
    if (res_any && st != RS_WAIT) ok_place = 1'b0;

    // Answers the environment holds name a slot its responder holds.
    ok_env = 1'b1;
    if (env_dec_wait_r && (env_dec_res_r.slot != t || own != OWN_POOL)) ok_env = 1'b0;
    if (env_chase_wait_r && (env_chase_done_r.slot != t || own != OWN_CHASE)) ok_env = 1'b0;
    if (env_mdone_wait_r && (env_mdone_r.slot != t || own != OWN_MBX
                             || (env_mdone_r.kind == MDN_END) != env_mdn_soft_r[t])) ok_env = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (env_drop_wait_r[c] && (env_drop_slot_r[c] != t || own != OWN_SEQ || ctx.chan != CHAN_W'(c))) ok_env = 1'b0;
    end
    if (own == OWN_SEQ && env_soft_read_r[t] != soft_r[t]) ok_env = 1'b0;
    if (st == RS_MBX && !(ev && kind == EV_MDONE) && env_mdn_soft_r[t] == soft_r[t]) ok_env = 1'b0;
    if (st == RS_MBX && ev && kind == EV_MDONE && (!env_mdn_soft_r[t] || !soft_r[t])
        && (p2_valid_r ? p2_mdn_r : k3_mdn_r) == MDN_SOFT) ok_env = 1'b0;

    // Re-read offers name the tracked slot in its own die list.
    ok_rr = 1'b1;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (rr_cand[c] && !(CHAN_W'(c) == ctx.chan && rr_cand_die[c] == ctx.die && in_die)) ok_rr = 1'b0;
      if (rr_offer[c] && !(CHAN_W'(c) == ctx.chan && rr_die[c] == ctx.die && in_die && rr_data[c].slot == t
                           && rr_onehot[c] == (NUM_SLOTS'(1) << t)
                           && rr_data[c].soft_read == soft_r[t])) ok_rr = 1'b0;
    end

    // Step records against the recovery step.
    ok_rank = !(rank_r inside {RANK_NONE, RANK_DONE}) == !(st inside {RS_FREE, RS_WRITER} || in_wr)
              || (rank_r == RANK_DONE && st == RS_WRITER);
    if ((mwq_count != '0 || in_mb || (ev && kind == EV_MGRANT)) && rank_r != RANK_MBX) ok_rank = 1'b0;
    if ((st == RS_MBX || (ev && kind == EV_MDONE)) && rank_r != RANK_MBX) ok_rank = 1'b0;
    if ((in_ch || st == RS_CHASE || (ev && kind == EV_CHASE)) && rank_r != RANK_SOFT) ok_rank = 1'b0;
    if ((in_ss || (ev && kind == EV_SOFT)) && !(rank_r inside {RANK_SOFT, RANK_MBX})) ok_rank = 1'b0;
    case (rank_r)
      RANK_NONE: begin
        if (!(st inside {RS_FREE, RS_WRITER})) ok_rank = 1'b0;
      end
      RANK_DONE: begin
        if (!(st == RS_WRITER || (st == RS_LIST && in_wr))) ok_rank = 1'b0;
      end
      RANK_FAST: begin
        if (st != RS_WAIT || mbx_r[t] || soft_r[t] || (res_any && !res_normal) || (ev && !(is_res && rkind == RK_NORMAL)))
          ok_rank = 1'b0;
      end
      RANK_HARD: begin
        if (row_r[t] != '0 || step_r[t] != STEP_HARD || mbx_r[t] || soft_r[t] || in_flight && !ev) ok_rank = 1'b0;
        if (st == RS_LIST && !in_dec) ok_rank = 1'b0;
        if (ev && !(kind inside {EV_DEC, EV_DROP})) ok_rank = 1'b0;
        if (!(st inside {RS_LIST, RS_DECODE, RS_WAIT})) ok_rank = 1'b0;
      end
      RANK_SOFT: begin
        if (mbx_r[t] || in_mb || in_wr || mwq_count != '0) ok_rank = 1'b0;
        if (in_ss && (soft_r[t] || step_r[t] == STEP_CENTRE)) ok_rank = 1'b0;
        if ((in_die || st == RS_SEQ || res_any || is_res) && !soft_r[t]) ok_rank = 1'b0;
        if ((res_any && !res_centre) || (is_res && rkind != RK_CENTRE)) ok_rank = 1'b0;
        if ((in_dec || in_ch || st inside {RS_DECODE, RS_CHASE} || (ev && kind inside {EV_DEC, EV_CHASE}))
            && (step_r[t] != STEP_CENTRE || !soft_r[t])) ok_rank = 1'b0;
        if (ev && kind == EV_SOFT && soft_r[t]) ok_rank = 1'b0;
        if (ev && kind inside {EV_MGRANT, EV_MDONE}) ok_rank = 1'b0;
        if (st == RS_MBX) ok_rank = 1'b0;
      end
      RANK_MBX: begin
        if (in_dec || in_ch || in_wr || st inside {RS_DECODE, RS_CHASE}) ok_rank = 1'b0;
        if (ev && kind inside {EV_DEC, EV_CHASE}) ok_rank = 1'b0;
        if ((in_mb || mwq_count != '0 || (ev && kind == EV_MGRANT)) && (mbx_r[t] || soft_r[t])) ok_rank = 1'b0;
        if ((in_ss || (ev && kind == EV_SOFT)) && (!mbx_r[t] || soft_r[t])) ok_rank = 1'b0;
        if ((in_die || st == RS_SEQ || res_any || is_res) && (!mbx_r[t] || !soft_r[t])) ok_rank = 1'b0;
        if ((res_any && !res_centre) || (is_res && rkind != RK_CENTRE)) ok_rank = 1'b0;
        if (st == RS_MBX && mbx_r[t]) ok_rank = 1'b0;
      end
      default: begin
        // Retry rows
        if (rank_r < 5'd3 || rank_r > 5'd17) ok_rank = 1'b0;
        if (5'(row_r[t]) != rank_r - RANK_HARD || row_r[t] > ctx.mode.retries) ok_rank = 1'b0;
        if (mbx_r[t] || soft_r[t] || step_r[t] == STEP_CENTRE) ok_rank = 1'b0;
        if (in_ss || in_ch || in_mb || in_wr || mwq_count != '0 || st inside {RS_CHASE, RS_MBX}) ok_rank = 1'b0;
        if ((res_any && !res_retry) || (is_res && rkind != RK_RETRY)) ok_rank = 1'b0;
        if (ev && kind inside {EV_SOFT, EV_CHASE, EV_MGRANT, EV_MDONE}) ok_rank = 1'b0;
      end
    endcase
  end

  // PLACE IN THE STEP
  // Each place a slot passes within a step has a position, rising along the
  // step. Drops and re-read drops take the last positions, because they can
  // come from any place with a list or a re-read.
  logic [4:0] pos;
  event_e     ev_kind;
  mdn_e       ev_mdn;

  always_comb begin
    ev_kind = ev2 ? p2_kind_r : k3_kind_r;
    ev_mdn = ev2 ? p2_mdn_r : k3_mdn_r;
    pos = '0;
    case (rank_r)
      RANK_FAST: begin
        pos = ev3 ? 5'd2 : ev2 ? 5'd1 : 5'd0;
      end
      RANK_HARD: begin
        if (ev) pos = ev3 ? 5'd3 : 5'd2;
        else if (st == RS_DECODE) pos = 5'd1;
      end
      RANK_SOFT: begin
        if (ev && ev_kind inside {EV_DROP, EV_RRDROP, EV_CHASE}) pos = ev3 ? 5'd15 : 5'd14;
        else if (ev && ev_kind == EV_DEC) pos = ev3 ? 5'd11 : 5'd10;
        else if (ev && ev_kind == EV_RES) pos = ev3 ? 5'd7 : 5'd6;
        else if (ev) pos = ev3 ? 5'd2 : 5'd1;
        else if (st == RS_CHASE) pos = 5'd13;
        else if (in_ch) pos = 5'd12;
        else if (st == RS_DECODE) pos = 5'd9;
        else if (in_dec) pos = 5'd8;
        else if (res_any) pos = 5'd5;
        else if (st == RS_SEQ) pos = 5'd4;
        else if (in_die) pos = 5'd3;
      end
      RANK_MBX: begin
        if (ev && (ev_kind inside {EV_DROP, EV_RRDROP} || (ev_kind == EV_MDONE && ev_mdn == MDN_END)))
          pos = ev3 ? 5'd17 : 5'd16;
        else if (ev && ev_kind == EV_MDONE) pos = ev3 ? 5'd14 : 5'd13;
        else if (ev && ev_kind == EV_RES) pos = ev3 ? 5'd11 : 5'd10;
        else if (ev && ev_kind == EV_SOFT) pos = ev3 ? 5'd6 : 5'd5;
        else if (ev) pos = ev3 ? 5'd3 : 5'd2;
        else if (st == RS_MBX) pos = soft_r[t] ? 5'd12 : 5'd15;
        else if (res_any) pos = 5'd9;
        else if (st == RS_SEQ) pos = 5'd8;
        else if (in_die) pos = 5'd7;
        else if (in_ss) pos = 5'd4;
        else if (mwq_count != '0) pos = 5'd1;
      end
      default: begin
        // Retry rows
        if (ev && ev_kind inside {EV_DEC, EV_DROP, EV_RRDROP}) pos = ev3 ? 5'd8 : 5'd7;
        else if (ev) pos = ev3 ? 5'd4 : 5'd3;
        else if (st == RS_DECODE) pos = 5'd6;
        else if (in_dec) pos = 5'd5;
        else if (res_any) pos = 5'd2;
        else if (st == RS_SEQ) pos = 5'd1;
      end
    endcase
  end

  localparam int PAGE_W = $clog2(PLACE + 1);

  logic [4:0]        pos_prev_r;
  logic [4:0]        rank_prev_r;
  logic [PAGE_W-1:0] page_r;
  logic [PAGE_W-1:0] page;

  assign page = (pos != pos_prev_r || rank_r != rank_prev_r) ? '0 : page_r;

  always_ff @(posedge i_clk) begin
    pos_prev_r <= pos;
    rank_prev_r <= rank_r;
    page_r <= (page == PAGE_W'(PLACE)) ? page : page + 1'b1;
  end

  logic ok_page;
  logic ok_age;

  assign ok_page = rank_r inside {RANK_NONE, RANK_DONE} || page < PAGE_W'(PLACE);
  assign ok_age = rank_r inside {RANK_NONE, RANK_DONE} || 32'(age_r) <= 32'(pos) * PLACE + 32'(page);

  logic checking;

  assign checking = i_rst_n;

  always_comb begin
    if (checking) begin
      a_inv_started: assert (i_started);
      a_inv_others: assert (ok_others);
      a_inv_lists: assert (ok_lists);
      a_inv_fifos: assert (ok_fifos);
      a_inv_place: assert (ok_place);
      a_inv_env: assert (ok_env);
      a_inv_rr: assert (ok_rr);
      a_inv_rank: assert (ok_rank);
`ifdef ILC_RCV_PROVE_STEP
      a_inv_page: assert (ok_page);
      a_inv_age: assert (ok_age);
`endif
    end
  end

endmodule
