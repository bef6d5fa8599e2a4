// Decoder pool: grants, two Berlekamp-Massey engines and two Chien engines.
module ilc_pool
  import ilc_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [NUM_QUEUES-1:0][7:0]    i_weights,
  input  logic [4:0]                    i_chase_share,
  input  sect_ctx_t                     i_slot_ctx [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0]          i_discard,

  // FOREGROUND REQUESTS AND RESULTS
  input  logic [NUM_QUEUES-1:0]         i_dec_req,
  input  logic [SLOT_W-1:0]             i_dec_slot [NUM_QUEUES],
  output logic                          o_dec_grant,
  output logic [QUEUE_W-1:0]            o_dec_grant_q,
  output logic                          o_dec_res_valid,
  input  logic                          i_dec_res_ready,
  output dec_res_t                      o_dec_res,

  // BACKGROUND REQUESTS AND RESULTS
  input  logic                          i_bg_req,
  output logic                          o_bg_grant,
  input  logic [SYND_BITS-1:0]          i_bg_synd,
  input  logic [SLOT_W-1:0]             i_bg_slot,
  input  logic [TAG_W-1:0]              i_bg_tag,
  output logic [1:0]                    o_bg_root_valid,
  output logic [POS_W-1:0]              o_bg_root_pos [2],
  output logic [TAG_W-1:0]              o_bg_root_tag [2],
  output logic                          o_bg_res_valid,
  output logic                          o_bg_res_ok,
  output logic [TAG_W-1:0]              o_bg_res_tag,

  // APPLY
  input  logic                          i_apply_valid,
  output logic                          o_apply_ready,
  input  logic [SLOT_W-1:0]             i_apply_slot,
  input  logic                          i_apply_pos_valid,
  output logic                          o_apply_pos_ready,
  input  logic [POS_W-1:0]              i_apply_pos,
  input  logic                          i_apply_pos_last,
  output logic                          o_apply_res_valid,
  input  logic                          i_apply_res_ready,
  output dec_res_t                      o_apply_res,

  // LOCATOR RUNS (mailbox)
  input  logic                          i_loc_req,
  input  logic [QUEUE_W-1:0]            i_loc_q,
  input  logic [SLOT_W-1:0]             i_loc_slot,
  output logic                          o_loc_grant,
  output logic                          o_loc_synd_valid,
  output logic [SLOT_W-1:0]             o_loc_synd_slot,
  output logic [SYND_BITS-1:0]          o_loc_synd,
  output logic                          o_loc_res_valid,
  input  logic                          i_loc_res_ready,
  output loc_res_t                      o_loc_res,

  // SECOND APPLY PORT (mailbox)
  input  logic                          i_apply2_valid,
  output logic                          o_apply2_ready,
  input  logic [SLOT_W-1:0]             i_apply2_slot,
  input  logic                          i_apply2_pos_valid,
  output logic                          o_apply2_pos_ready,
  input  logic [POS_W-1:0]              i_apply2_pos,
  input  logic                          i_apply2_pos_last,
  output logic                          o_apply2_res_valid,
  input  logic                          i_apply2_res_ready,
  output dec_res_t                      o_apply2_res,

  // SYNDROME STORE
  output logic                          o_sread_valid,
  input  logic                          i_sread_ready,
  output logic [SLOT_W-1:0]             o_sread_slot,
  input  logic                          i_sread_rvalid,
  input  logic [SYND_BITS-1:0]          i_sread_data,

  // WORD PORTS: CHIEN 0 FIX, CHIEN 1 FIX, CHIEN 0 RECOMPUTE, CHIEN 1 RECOMPUTE
  output logic [3:0]                    o_wp_valid,
  input  logic [3:0]                    i_wp_ready,
  output word_req_t                     o_wp_req [4],
  input  logic [3:0]                    i_wp_rvalid,
  input  logic [AXI_DW-1:0]             i_wp_rdata [4]
);

  localparam int NUM_BM = 2;
  localparam int NUM_CH = 2;
  localparam int INFLIGHT = 4;            // jobs one Chien engine may hold
  localparam int LANES = 32;
  localparam int SHARE_ONE = 16;
  localparam int SCAN_W = 9;
  localparam int CREDIT_W = 14;
  localparam int RES_SRC = NUM_BM + NUM_CH;

  typedef enum logic [2:0] {
    EN_FREE  = 3'd0,
    EN_FETCH = 3'd1,                      // syndromes being read
    EN_RUN   = 3'd2,
    EN_WAIT  = 3'd3,                      // locator waits for a Chien engine
    EN_RES   = 3'd4,                      // failed or discarded, result pending
    EN_LOC   = 3'd5                       // locator run done, result held for the mailbox
  } eng_state_e;

  typedef logic [1:0][7:0][SCAN_W-1:0] scan_tab_t;

  // SCAN LENGTHS
  // Search cycles of one sector, ceil(n / 32), by sector size and t.
  function automatic scan_tab_t scan_table();
    scan_tab_t tab;
    for (int size = 0; size < 2; size++) begin
      for (int sel = 0; sel < 8; sel++) begin
        int n;
        n = (size != 0 ? 8192 : 4096) + 14 * t_of(tsel_e'(sel));
        tab[size][sel] = SCAN_W'((n + LANES - 1) / LANES);
      end
    end
    return tab;
  endfunction

  localparam scan_tab_t SCAN_CYCLES = scan_table();

  // Longest hold of a Chien front end by a Chase apply, t roots and L flips
  // after the start cycle.
  typedef logic [7:0][SCAN_W-1:0] apply_tab_t;

  function automatic apply_tab_t apply_table();
    apply_tab_t tab;
    for (int sel = 0; sel < 8; sel++) tab[sel] = SCAN_W'(t_of(tsel_e'(sel)) + L_MAX + 1);
    return tab;
  endfunction

  localparam apply_tab_t APPLY_CYCLES = apply_table();
  localparam int MAX_SCAN = (8192 + 14 * T_MAX + LANES - 1) / LANES;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = CREDIT_W'(MAX_SCAN * SHARE_ONE);

  function automatic logic [CREDIT_W-1:0] scan_cost(logic sect_1k, tsel_e tsel);
    return CREDIT_W'(SCAN_CYCLES[sect_1k][tsel]) << $clog2(SHARE_ONE);
  endfunction

  // ENGINE RECORDS
  eng_state_e              eng_state_r [NUM_BM];
  logic [NUM_BM-1:0]       eng_bg_r;
  logic [NUM_BM-1:0]       eng_pass_r;  // background granted while no foreground waited
  logic [NUM_BM-1:0]       eng_loc_r;   // locator run for the mailbox
  logic [SLOT_W-1:0]       eng_slot_r [NUM_BM];
  logic [TAG_W-1:0]        eng_tag_r [NUM_BM];
  mode_t                   eng_mode_r [NUM_BM];
  logic                    wait_first_r;

  logic [NUM_BM-1:0]       eng_free;
  logic [NUM_BM-1:0]       eng_wait_fg;
  logic [NUM_BM-1:0]       eng_discard;
  logic [NUM_BM-1:0]       eng_discard_r;   // a cycle late, to keep the port off the Chien start

  // Berlekamp-Massey engines
  logic [NUM_BM-1:0]       bm_start;
  tsel_e                   bm_tsel [NUM_BM];
  logic [SYND_BITS-1:0]    bm_synd [NUM_BM];
  logic [NUM_BM-1:0]       bm_idle;
  logic [NUM_BM-1:0]       bm_done;
  logic [NUM_BM-1:0]       bm_fail;
  logic [LAMBDA_BITS-1:0]  bm_lambda [NUM_BM];
  logic [6:0]              bm_degree [NUM_BM];

  // Foreground intake
  logic [NUM_QUEUES-1:0]   dec_req_r;
  logic [NUM_QUEUES-1:0]   arb_req_r;
  logic                    loc_req_r;
  logic [QUEUE_W-1:0]      loc_q_r;
  logic [NUM_QUEUES-1:0]   loc_turn_r;      // locator goes next when both ask in one queue
  logic                    dec_live;
  logic                    loc_live;
  logic                    pick_loc;
  logic                    pick_apl;        // grant goes to the mailbox apply
  logic                    bm_live;
  logic                    bm_take;
  logic [NUM_QUEUES-1:0]   apl_qturn_r;     // apply goes next when other kinds ask in its queue
  logic                    fetch_loc_r;
  logic                    arb_valid;
  logic [QUEUE_W-1:0]      arb_idx;
  logic                    fg_take;
  logic                    fg_eng;
  logic                    fetch_req_r;
  logic                    fetch_wait_r;
  logic                    fetch_eng_r;
  logic [SLOT_W-1:0]       fetch_slot_r;
  logic                    fetch_start;
  mode_t                   fetch_mode;
  logic                    fg_waiting;

  // Background intake
  logic [4:0]              share;
  logic [4:0]              share_r;         // a cycle behind the register, for the Chien side
  logic                    bg_seen_r;
  mode_t                   bg_mode;
  mode_t                   bg_mode_r;
  logic [CREDIT_W-1:0]     bg_cost_r;
  logic                    bg_active;
  logic                    bg_ok;
  logic                    bg_take;
  logic                    bg_eng;
  logic [CREDIT_W-1:0]     credit_r;
  logic [CREDIT_W:0]       credit_sum;
  logic                    bg_scan_start;
  logic [CREDIT_W-1:0]     bg_scan_cost;
  logic                    bg_scan_pass;

  // Locator results
  logic [NUM_BM-1:0]       loc_pend;
  logic                    loc_sel_r;
  logic                    loc_sel;

  // Apply intake
  logic                    apl_turn_r;      // port that wins the next tie
  logic [QUEUE_W-1:0]      apl2_q;
  logic [QUEUE_W-1:0]      apl2_q_r;
  logic                    apl2_seen_r;
  logic                    apl2_live;
  logic                    apl2_ask;
  logic [CREDIT_W-1:0]     apl_cost_r;
  logic                    apl_chase_ok;
  logic                    apl_mbx_ok;
  logic                    apl_charge;      // Chase apply starts against the credit
  logic [NUM_BM-1:0]       apl_ahead_r;     // decodes granted before the mailbox apply
  logic [NUM_BM-1:0]       fg_pending;
  logic                    apl_port_r;
  logic                    apl_take2;
  logic [SLOT_W-1:0]       apl_in_slot;
  logic                    apl_pos_valid;
  logic [POS_W-1:0]        apl_pos;
  logic                    apl_pos_last;
  logic                    apl_busy_r;      // accepted, positions not all taken
  logic                    apl_run_r;       // started on a Chien engine
  logic                    apl_ch_r;
  logic [SLOT_W-1:0]       apl_slot_r;
  mode_t                   apl_mode_r;
  mode_t                   apl_mode;
  logic                    apl_take;
  logic                    apl_start;
  logic                    apl_ch;
  logic                    apl_pos_end;

  // Chien engines
  logic [NUM_CH-1:0]       ch_ready_raw;
  logic [NUM_CH-1:0]       ch_ready;
  logic [NUM_CH-1:0]       ch_start;
  logic [NUM_CH-1:0]       ch_apply;
  logic [NUM_CH-1:0]       ch_pos_ready;
  logic                    ch_src [NUM_CH];
  chien_op_e               ch_op [NUM_CH];
  logic [NUM_CH-1:0]       ch_res_valid;
  logic [NUM_CH-1:0]       ch_res_ready;
  logic [SLOT_W-1:0]       ch_res_slot [NUM_CH];
  chien_op_e               ch_res_op [NUM_CH];
  logic [TAG_W-1:0]        ch_res_tag [NUM_CH];
  logic [NUM_CH-1:0]       ch_res_ok;
  logic [7:0]              ch_res_count [NUM_CH];
  logic [NUM_CH-1:0]       ch_res_bg;
  logic [NUM_CH-1:0]       ch_res_apply;
  logic [NUM_CH-1:0]       ch_res_take;
  logic [NUM_BM-1:0]       eng_to_ch;

  // Jobs held by each Chien engine, looked up by slot because its results can overtake each other
  logic [INFLIGHT-1:0]     fl_valid_r [NUM_CH];
  chien_op_e               fl_op_r [NUM_CH][INFLIGHT];
  logic [SLOT_W-1:0]       fl_slot_r [NUM_CH][INFLIGHT];
  logic [INFLIGHT-1:0]     fl_port_r [NUM_CH];    // apply port of an apply job
  logic [NUM_CH-1:0]       ch_res_port;
  logic [NUM_BM-1:0]       eng_in_flight;

  // Results
  logic [RES_SRC-1:0]      fg_res_valid;
  dec_res_t                fg_res [RES_SRC];
  logic [$clog2(RES_SRC)-1:0] fg_ptr_r;
  logic                    fg_pick_valid;
  logic [$clog2(RES_SRC)-1:0] fg_pick;
  logic                    res_full;
  logic                    res_empty;
  logic                    res_push;
  logic [1:0]              res_count;
  logic [NUM_BM-1:0]       eng_res_take;
  logic                    bg_res_valid_r;
  logic                    bg_res_ok_r;
  logic [TAG_W-1:0]        bg_res_tag_r;
  logic [1:0]              apl_res_full;
  logic [1:0]              apl_res_empty;
  logic [1:0]              apl_res_push;
  logic                    apl_res_src;
  dec_res_t                apl_res_in;

  assign share = (i_chase_share > 5'(SHARE_ONE)) ? 5'(SHARE_ONE) : i_chase_share;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) share_r <= '0;
    else share_r <= share;
  end

  // ENGINE STATUS
  always_comb begin
    for (int e = 0; e < NUM_BM; e++) begin
      eng_free[e] = (eng_state_r[e] == EN_FREE);
      eng_wait_fg[e] = (eng_state_r[e] == EN_WAIT) && !eng_bg_r[e];
      eng_discard[e] = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (eng_slot_r[e] == SLOT_W'(s) && i_discard[s] && !eng_bg_r[e]) eng_discard[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) eng_discard_r <= '0;
    else eng_discard_r <= eng_discard;
  end

  // Slot numbers stop at NUM_SLOTS - 1, so lookups decode them in full.
  always_comb begin
    bg_mode = '0;
    fetch_mode = '0;
    apl_mode = '0;
    apl2_q = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_bg_slot == SLOT_W'(s)) bg_mode = i_slot_ctx[s].mode;
      if (fetch_slot_r == SLOT_W'(s)) fetch_mode = i_slot_ctx[s].mode;
      if (apl_in_slot == SLOT_W'(s)) apl_mode = i_slot_ctx[s].mode;
      if (i_apply2_slot == SLOT_W'(s)) apl2_q = i_slot_ctx[s].queue;
    end
  end

  // The registered copy of the requests keeps the ports off the Chien
  // assignment; a request is seen waiting from its second cycle.
  assign fg_waiting = (|dec_req_r) || loc_req_r || (|eng_wait_fg);
  assign bg_active = |(eng_bg_r & ~eng_free);

  // BACKGROUND GRANT
  // The slot's cost is registered first, so a request is granted from its second cycle on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_seen_r <= 1'b0;
    end else begin
      bg_seen_r <= i_bg_req && !o_bg_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    bg_mode_r <= bg_mode;
    bg_cost_r <= scan_cost(bg_mode.sect_1k, bg_mode.tsel);
  end

  assign bg_ok = i_bg_req && bg_seen_r && (share != '0) && !bg_active &&
                 (!fg_waiting || (credit_r >= bg_cost_r));
  assign bg_eng = eng_free[0] ? 1'b0 : 1'b1;
  assign bg_take = bg_ok && (|eng_free);
  assign o_bg_grant = bg_take && i_rst_n;

  // FOREGROUND GRANT
  // A waiting background request with credit has the engines first, so it is not starved.
  // The arbiter sees the requests one cycle late, which keeps its deficit
  // update off the request wires, and a grant also needs the request still
  // up. A list emptied by a grant cannot be granted again before its late
  // copy drops, because the syndrome fetch holds the next grant longer.
  // The locator and mailbox apply requests join their queues' bits before
  // the register, so the arbiter input stays a flop. The apply asks only
  // while the apply stage will be free, because the arbiter would otherwise
  // wait on its queue for as long as a Chase apply holds the stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_req_r <= '0;
      arb_req_r <= '0;
      loc_req_r <= 1'b0;
      loc_q_r <= '0;
    end else begin
      dec_req_r <= i_dec_req;
      loc_req_r <= i_loc_req;
      loc_q_r <= i_loc_q;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        arb_req_r[q] <= i_dec_req[q] || (i_loc_req && i_loc_q == QUEUE_W'(q)) ||
                        (apl2_ask && apl2_q == QUEUE_W'(q));
      end
    end
  end

  ilc_wdrr #(
    .N         (NUM_QUEUES),
    .COST_W    (1),
    .HOLD_IDLE (1'b0)
  ) u_arb (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_req         (arb_req_r),
    .i_cost        ({NUM_QUEUES{1'b1}}),
    .i_weight      (i_weights),
    .o_grant_valid (arb_valid),
    .o_grant_idx   (arb_idx),
    .i_grant_take  (fg_take)
  );

  // Decode list or locator
  // A queue that has both takes them in turn. The locator's queue is compared
  // from its registered copy, which is current whenever a grant can happen,
  // because a grant holds the next one off for the whole syndrome fetch.
  assign dec_live = i_dec_req[arb_idx];
  assign loc_live = loc_req_r && i_loc_req && (loc_q_r == arb_idx);
  assign pick_loc = loc_live && (!dec_live || loc_turn_r[arb_idx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loc_turn_r <= '0;
    else if (bm_take) loc_turn_r[arb_idx] <= !pick_loc;
  end

  always_comb begin
    fg_eng = 1'b0;
    bm_live = 1'b0;
    if ((dec_live || loc_live) && !fetch_req_r && !fetch_wait_r) begin
      for (int e = NUM_BM - 1; e >= 0; e--) begin
        if (eng_free[e] && !(bg_take && bg_eng == 1'(e))) begin
          fg_eng = 1'(e);
          bm_live = 1'b1;
        end
      end
    end
  end

  // Mailbox apply
  // It needs only the free apply stage, not a BM engine. Its queue is taken
  // from the registered lookup, so it may be granted from its second cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apl2_seen_r <= 1'b0;
      apl_qturn_r <= '0;
    end else begin
      apl2_seen_r <= i_apply2_valid && !o_apply2_ready;
      if (fg_take) apl_qturn_r[arb_idx] <= !pick_apl;
    end
  end

  always_ff @(posedge i_clk) begin
    apl2_q_r <= apl2_q;
  end

  assign apl2_live = apl2_seen_r && i_apply2_valid && !apl_busy_r && (apl2_q_r == arb_idx) &&
                     (!i_apply_valid || apl_turn_r);
  assign pick_apl = apl2_live && (!bm_live || apl_qturn_r[arb_idx]);
  assign fg_take = arb_valid && (bm_live || apl2_live) && i_rst_n;
  assign bm_take = fg_take && !pick_apl;

  assign o_dec_grant = bm_take && !pick_loc;
  assign o_dec_grant_q = arb_idx;
  assign o_loc_grant = bm_take && pick_loc;

  // SYNDROME FETCH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_req_r <= 1'b0;
      fetch_wait_r <= 1'b0;
    end else begin
      if (bm_take) fetch_req_r <= 1'b1;
      else if (i_sread_ready) fetch_req_r <= 1'b0;
      if (fetch_req_r && i_sread_ready) fetch_wait_r <= 1'b1;
      else if (i_sread_rvalid) fetch_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bm_take) begin
      fetch_eng_r <= fg_eng;
      fetch_loc_r <= pick_loc;
      fetch_slot_r <= pick_loc ? i_loc_slot : i_dec_slot[arb_idx];
    end
  end

  assign o_sread_valid = fetch_req_r && i_rst_n;
  assign o_sread_slot = fetch_slot_r;
  assign fetch_start = fetch_wait_r && i_sread_rvalid;

  assign o_loc_synd_valid = fetch_start && fetch_loc_r;
  assign o_loc_synd_slot = fetch_slot_r;
  assign o_loc_synd = i_sread_data;

  // BERLEKAMP-MASSEY ENGINES
  for (genvar e = 0; e < NUM_BM; e++) begin : g_bm
    logic from_fetch;
    logic from_bg;

    assign from_fetch = fetch_start && (fetch_eng_r == 1'(e));
    assign from_bg = bg_take && (bg_eng == 1'(e));
    assign bm_start[e] = from_fetch || from_bg;
    assign bm_tsel[e] = from_bg ? bg_mode_r.tsel : fetch_mode.tsel;
    assign bm_synd[e] = from_bg ? i_bg_synd : i_sread_data;

    ilc_bm u_bm (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (bm_start[e]),
      .i_tsel   (bm_tsel[e]),
      .i_synd   (bm_synd[e]),
      .o_idle   (bm_idle[e]),
      .o_done   (bm_done[e]),
      .o_fail   (bm_fail[e]),
      .o_lambda (bm_lambda[e]),
      .o_degree (bm_degree[e])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        eng_state_r[e] <= EN_FREE;
        eng_bg_r[e] <= 1'b0;
        eng_pass_r[e] <= 1'b0;
        eng_loc_r[e] <= 1'b0;
      end else begin
        case (eng_state_r[e])
          EN_FREE: begin
            if (from_bg) begin
              eng_state_r[e] <= EN_RUN;
              eng_bg_r[e] <= 1'b1;
              eng_pass_r[e] <= !fg_waiting;
              eng_loc_r[e] <= 1'b0;
            end else if (bm_take && fg_eng == 1'(e)) begin
              eng_state_r[e] <= EN_FETCH;
              eng_bg_r[e] <= 1'b0;
              eng_pass_r[e] <= 1'b0;
              eng_loc_r[e] <= pick_loc;
            end
          end
          EN_FETCH: begin
            if (from_fetch) eng_state_r[e] <= EN_RUN;
          end
          EN_RUN: begin
            if (bm_done[e]) begin
              if (eng_loc_r[e]) eng_state_r[e] <= EN_LOC;
              else eng_state_r[e] <= (bm_fail[e] || eng_discard_r[e]) ? EN_RES : EN_WAIT;
            end
          end
          EN_WAIT: begin
            if (eng_to_ch[e]) eng_state_r[e] <= EN_FREE;
            else if (eng_discard_r[e]) eng_state_r[e] <= EN_RES;
          end
          EN_RES: begin
            if (eng_res_take[e]) eng_state_r[e] <= EN_FREE;
          end
          EN_LOC: begin
            if (i_loc_res_ready && loc_sel == 1'(e)) eng_state_r[e] <= EN_FREE;
          end
          default: eng_state_r[e] <= EN_FREE;
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (from_bg) begin
        eng_slot_r[e] <= i_bg_slot;
        eng_tag_r[e] <= i_bg_tag;
        eng_mode_r[e] <= bg_mode_r;
      end else if (bm_take && fg_eng == 1'(e)) begin
        eng_slot_r[e] <= pick_loc ? i_loc_slot : i_dec_slot[arb_idx];
      end else if (from_fetch) begin
        eng_mode_r[e] <= fetch_mode;
      end
    end
  end

  // Oldest waiting locator goes first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_first_r <= 1'b0;
    end else begin
      if (eng_state_r[0] == EN_WAIT && eng_state_r[1] != EN_WAIT) wait_first_r <= 1'b0;
      else if (eng_state_r[1] == EN_WAIT && eng_state_r[0] != EN_WAIT) wait_first_r <= 1'b1;
    end
  end

  // LOCATOR RESULTS
  // The engine holds its answer until the mailbox takes it, which works
  // because the BM outputs do not move while it is idle. The engine shown is
  // kept until taken, to hold the port stable when the other one finishes.
  always_comb begin
    for (int e = 0; e < NUM_BM; e++) loc_pend[e] = (eng_state_r[e] == EN_LOC);
  end

  assign loc_sel = loc_pend[loc_sel_r] ? loc_sel_r : !loc_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loc_sel_r <= 1'b0;
    else loc_sel_r <= loc_sel;
  end

  assign o_loc_res_valid = (|loc_pend) && i_rst_n;
  assign o_loc_res.slot = eng_slot_r[loc_sel];
  assign o_loc_res.fail = bm_fail[loc_sel];
  assign o_loc_res.degree = bm_degree[loc_sel];
  assign o_loc_res.lambda = bm_lambda[loc_sel];

  // BACKGROUND CREDIT
  // Counted in sixteenths of a search cycle, refilled by the share of both engines each cycle.
  assign credit_sum = {1'b0, credit_r} + (CREDIT_W + 1)'(NUM_CH * share_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      logic [CREDIT_W:0] left;
      left = credit_sum;
      if (bg_scan_start) begin
        left = (left > (CREDIT_W + 1)'(bg_scan_cost)) ? left - (CREDIT_W + 1)'(bg_scan_cost) : '0;
      end
      if (apl_start && !apl_port_r) begin
        left = (left > (CREDIT_W + 1)'(apl_cost_r)) ? left - (CREDIT_W + 1)'(apl_cost_r) : '0;
      end
      credit_r <= (left > (CREDIT_W + 1)'(CREDIT_MAX)) ? CREDIT_MAX : left[CREDIT_W-1:0];
    end
  end

  // APPLY INTAKE
  // One apply at a time, taken into a register with its mode and port. It
  // holds its Chien front end from the start to its last position. A Chase
  // apply is taken whenever the stage is free and the mailbox apply is not
  // granted in that cycle. The two alternate when both can go.
  assign o_apply2_ready = fg_take && pick_apl;
  assign o_apply_ready = !apl_busy_r && !o_apply2_ready && i_rst_n;
  assign apl_take2 = o_apply2_ready;
  assign apl_take = (i_apply_valid && o_apply_ready) || apl_take2;
  assign apl_in_slot = apl_take2 ? i_apply2_slot : i_apply_slot;
  assign apl_ch = !ch_ready[0];
  assign apl2_ask = i_apply2_valid && !apl_take && (!apl_busy_r || apl_pos_end);

  // A Chase apply is background work and waits for credit like a scan. A
  // mailbox apply waits for the decodes granted before it to reach a Chien
  // engine, or to end without one.
  always_comb begin
    for (int e = 0; e < NUM_BM; e++) begin
      fg_pending[e] = !eng_bg_r[e] && !eng_loc_r[e] &&
                      (eng_state_r[e] == EN_FETCH || eng_state_r[e] == EN_RUN || eng_state_r[e] == EN_WAIT);
    end
  end

  assign apl_chase_ok = !fg_waiting || share_r == '0 || credit_r >= apl_cost_r;
  assign apl_mbx_ok = (apl_ahead_r & fg_pending) == '0;
  assign apl_start = apl_busy_r && !apl_run_r && (|ch_ready) && (apl_port_r ? apl_mbx_ok : apl_chase_ok);
  assign apl_charge = apl_start && !apl_port_r && fg_waiting && share_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) apl_ahead_r <= '0;
    else if (apl_take2) apl_ahead_r <= fg_pending;
    else apl_ahead_r <= apl_ahead_r & fg_pending & ~eng_to_ch;
  end

  assign apl_pos_valid = apl_port_r ? i_apply2_pos_valid : i_apply_pos_valid;
  assign apl_pos = apl_port_r ? i_apply2_pos : i_apply_pos;
  assign apl_pos_last = apl_port_r ? i_apply2_pos_last : i_apply_pos_last;
  assign o_apply_pos_ready = apl_run_r && !apl_port_r && ch_pos_ready[apl_ch_r];
  assign o_apply2_pos_ready = apl_run_r && apl_port_r && ch_pos_ready[apl_ch_r];
  assign apl_pos_end = apl_pos_valid && apl_run_r && ch_pos_ready[apl_ch_r] && apl_pos_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apl_busy_r <= 1'b0;
      apl_run_r <= 1'b0;
      apl_turn_r <= 1'b0;
      apl_port_r <= 1'b0;
    end else begin
      if (apl_take) begin
        apl_turn_r <= !apl_take2;
        apl_port_r <= apl_take2;
      end
      if (apl_take) apl_busy_r <= 1'b1;
      else if (apl_pos_end) apl_busy_r <= 1'b0;
      if (apl_start) apl_run_r <= 1'b1;
      else if (apl_pos_end) apl_run_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (apl_take) begin
      apl_slot_r <= apl_in_slot;
      apl_mode_r <= apl_mode;
      apl_cost_r <= CREDIT_W'(APPLY_CYCLES[apl_mode.tsel]) << $clog2(SHARE_ONE);
    end
    if (apl_start) apl_ch_r <= apl_ch;
  end

  // CHIEN ASSIGNMENT
  // A background locator may take an engine while no foreground request waits,
  // when it came in under that rule, when its credit is there, or once Chase is off.
  // Credit is not given to a scan in the cycle a Chase apply is charged.
  always_comb begin
    logic [NUM_BM-1:0] elig;
    logic              pref;
    for (int e = 0; e < NUM_BM; e++) begin
      elig[e] = (eng_state_r[e] == EN_WAIT) && !eng_in_flight[e] &&
                (eng_bg_r[e] ? (!fg_waiting || eng_pass_r[e] || share_r == '0 ||
                                (!apl_charge && credit_r >= scan_cost(eng_mode_r[e].sect_1k, eng_mode_r[e].tsel))) :
                               !eng_discard_r[e]);
    end
    pref = wait_first_r;
    for (int e = 0; e < NUM_BM; e++) begin
      if (elig[e] && eng_bg_r[e]) pref = 1'(e);
    end
    eng_to_ch = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      ch_apply[c] = apl_start && (apl_ch == 1'(c));
      ch_start[c] = ch_apply[c];
      ch_src[c] = 1'b0;
      for (int k = 0; k < NUM_BM; k++) begin
        logic e;
        e = (k == 0) ? pref : !pref;
        if (ch_ready[c] && !ch_start[c] && elig[e] && !eng_to_ch[e]) begin
          ch_start[c] = 1'b1;
          ch_src[c] = e;
          eng_to_ch[e] = 1'b1;
        end
      end
    end
    bg_scan_start = 1'b0;
    bg_scan_cost = '0;
    bg_scan_pass = 1'b0;
    for (int e = 0; e < NUM_BM; e++) begin
      if (eng_to_ch[e] && eng_bg_r[e]) begin
        bg_scan_start = 1'b1;
        bg_scan_cost = scan_cost(eng_mode_r[e].sect_1k, eng_mode_r[e].tsel);
        bg_scan_pass = eng_pass_r[e] || !fg_waiting || share_r == '0;
      end
    end
  end

  // A slot held by a Chien engine for the other decode class waits. Several
  // background candidates of one slot may run at once.
  always_comb begin
    for (int e = 0; e < NUM_BM; e++) begin
      eng_in_flight[e] = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int k = 0; k < INFLIGHT; k++) begin
          if (fl_valid_r[c][k] && fl_slot_r[c][k] == eng_slot_r[e] && fl_op_r[c][k] != CH_APPLY &&
              (fl_op_r[c][k] == CH_LIST) != eng_bg_r[e]) begin
            eng_in_flight[e] = 1'b1;
          end
        end
      end
    end
  end

  // CHIEN ENGINES
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic [INFLIGHT-1:0] fl_match;
    logic [INFLIGHT-1:0] fl_clear;
    logic [INFLIGHT-1:0] fl_alloc;
    mode_t               mode;

    logic [SLOT_W-1:0]   slot;
    logic [TAG_W-1:0]    tag;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                root_last;
    logic                scan_busy;
    /* verilator lint_on UNUSEDSIGNAL */

    assign ch_ready[c] = ch_ready_raw[c] && !(&fl_valid_r[c]);
    assign mode = ch_apply[c] ? apl_mode_r : eng_mode_r[ch_src[c]];
    assign slot = ch_apply[c] ? apl_slot_r : eng_slot_r[ch_src[c]];
    assign tag = ch_apply[c] ? '0 : eng_tag_r[ch_src[c]];
    assign ch_op[c] = ch_apply[c] ? CH_APPLY :
                      eng_bg_r[ch_src[c]] ? CH_LIST :
                      (mode.kind == KIND_SCRUB) ? CH_COUNT : CH_CORRECT;

    ilc_chien u_chien (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (ch_start[c]),
      .o_ready      (ch_ready_raw[c]),
      .i_op         (ch_op[c]),
      .i_slot       (slot),
      .i_tag        (tag),
      .i_mode       (mode),
      .i_lambda     (bm_lambda[ch_src[c]]),
      .i_degree     (bm_degree[ch_src[c]]),
      .i_pos_valid  (apl_pos_valid && apl_run_r && (apl_ch_r == 1'(c))),
      .o_pos_ready  (ch_pos_ready[c]),
      .i_pos        (apl_pos),
      .i_pos_last   (apl_pos_last),
      .o_root_valid (o_bg_root_valid[c]),
      .o_root_pos   (o_bg_root_pos[c]),
      .o_root_tag   (o_bg_root_tag[c]),
      .o_root_last  (root_last),
      .o_res_valid  (ch_res_valid[c]),
      .i_res_ready  (ch_res_ready[c]),
      .o_res_op     (ch_res_op[c]),
      .o_res_slot   (ch_res_slot[c]),
      .o_res_tag    (ch_res_tag[c]),
      .o_res_ok     (ch_res_ok[c]),
      .o_res_count  (ch_res_count[c]),
      .o_fix_valid  (o_wp_valid[c]),
      .i_fix_ready  (i_wp_ready[c]),
      .o_fix_req    (o_wp_req[c]),
      .i_fix_rvalid (i_wp_rvalid[c]),
      .i_fix_rdata  (i_wp_rdata[c]),
      .o_rc_valid   (o_wp_valid[NUM_CH+c]),
      .i_rc_ready   (i_wp_ready[NUM_CH+c]),
      .o_rc_req     (o_wp_req[NUM_CH+c]),
      .i_rc_rvalid  (i_wp_rvalid[NUM_CH+c]),
      .i_rc_rdata   (i_wp_rdata[NUM_CH+c]),
      .o_scan_busy  (scan_busy)
    );

    // In-flight records
    always_comb begin
      logic found;
      logic hit;
      found = 1'b0;
      hit = 1'b0;
      fl_alloc = '0;
      fl_clear = '0;
      for (int k = 0; k < INFLIGHT; k++) begin
        fl_match[k] = fl_valid_r[c][k] && (fl_slot_r[c][k] == ch_res_slot[c]) &&
                      (fl_op_r[c][k] == ch_res_op[c]);
        if (!hit && fl_match[k]) begin
          fl_clear[k] = 1'b1;
          hit = 1'b1;
        end
        if (!found && !fl_valid_r[c][k]) begin
          fl_alloc[k] = 1'b1;
          found = 1'b1;
        end
      end
    end

    assign ch_res_port[c] = |(fl_clear & fl_port_r[c]);
    assign ch_res_bg[c] = (ch_res_op[c] == CH_LIST);
    assign ch_res_apply[c] = (ch_res_op[c] == CH_APPLY);
    assign ch_res_take[c] = ch_res_valid[c] && ch_res_ready[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fl_valid_r[c] <= '0;
      end else begin
        fl_valid_r[c] <= (fl_valid_r[c] & ~(ch_res_take[c] ? fl_clear : '0)) |
                         (ch_start[c] ? fl_alloc : '0);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < INFLIGHT; k++) begin
        if (ch_start[c] && fl_alloc[k]) begin
          fl_slot_r[c][k] <= slot;
          fl_op_r[c][k] <= ch_op[c];
          fl_port_r[c][k] <= ch_apply[c] && apl_port_r;
        end
      end
    end

`ifndef SYNTHESIS
    a_start_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n) ch_start[c] |-> ch_ready_raw[c])
      else $error("ilc_pool: Chien %0d started while not ready", c);
    a_res_known: assert property (@(posedge i_clk) disable iff (!i_rst_n) ch_res_valid[c] |-> (fl_match != '0))
      else $error("ilc_pool: Chien %0d result for slot %0d not in flight", c, ch_res_slot[c]);
    a_root_class: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_bg_root_valid[c] |-> (fl_valid_r[c] != '0))
      else $error("ilc_pool: Chien %0d streams a root with no job in flight", c);
    a_pos_only_apply: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ch_pos_ready[c] |-> (apl_run_r && apl_ch_r == 1'(c)))
      else $error("ilc_pool: Chien %0d takes positions outside an apply", c);
    a_scan_not_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_busy |-> !ch_ready_raw[c])
      else $error("ilc_pool: Chien %0d ready while its search runs", c);
`endif
  end

  // FOREGROUND RESULTS
  // Sources 0 and 1 are the BM engines' early answers, 2 and 3 the Chien engines.
  always_comb begin
    for (int e = 0; e < NUM_BM; e++) begin
      fg_res_valid[e] = (eng_state_r[e] == EN_RES) && !eng_bg_r[e];
      fg_res[e].slot = eng_slot_r[e];
      fg_res[e].ok = 1'b0;
      fg_res[e].bits = '0;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      fg_res_valid[NUM_BM+c] = ch_res_valid[c] && !ch_res_bg[c] && !ch_res_apply[c];
      fg_res[NUM_BM+c].slot = ch_res_slot[c];
      fg_res[NUM_BM+c].ok = ch_res_ok[c];
      fg_res[NUM_BM+c].bits = ch_res_count[c];
    end
  end

  always_comb begin
    fg_pick_valid = 1'b0;
    fg_pick = fg_ptr_r;
    for (int k = RES_SRC - 1; k >= 0; k--) begin
      logic [$clog2(RES_SRC)-1:0] idx;
      idx = fg_ptr_r + $clog2(RES_SRC)'(k);
      if (fg_res_valid[idx]) begin
        fg_pick_valid = 1'b1;
        fg_pick = idx;
      end
    end
  end

  assign res_push = fg_pick_valid && !res_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fg_ptr_r <= '0;
    end else if (res_push) begin
      fg_ptr_r <= fg_pick + $clog2(RES_SRC)'(1);
    end
  end

  ilc_fifo #(
    .WIDTH ($bits(dec_res_t)),
    .DEPTH (2)
  ) u_res_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (res_push),
    .i_data  (fg_res[fg_pick]),
    .o_full  (res_full),
    .i_pop   (o_dec_res_valid && i_dec_res_ready),
    .o_data  (o_dec_res),
    .o_empty (res_empty),
    .o_count (res_count)
  );

  assign o_dec_res_valid = !res_empty && i_rst_n;

  // BACKGROUND RESULTS
  // One pulse a cycle: the BM engine's early answer first, then Chien 0, then Chien 1.
  always_comb begin
    logic taken;
    taken = 1'b0;
    eng_res_take = '0;
    for (int e = 0; e < NUM_BM; e++) begin
      if (eng_state_r[e] == EN_RES && eng_bg_r[e] && !taken) begin
        eng_res_take[e] = 1'b1;
        taken = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      ch_res_ready[c] = 1'b0;
      if (ch_res_valid[c] && ch_res_bg[c] && !taken) begin
        ch_res_ready[c] = 1'b1;
        taken = 1'b1;
      end
    end
    apl_res_push = '0;
    apl_res_src = 1'b0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (ch_res_valid[c] && ch_res_apply[c] && !apl_res_full[ch_res_port[c]]) begin
        apl_res_push = '0;
        apl_res_push[ch_res_port[c]] = 1'b1;
        apl_res_src = 1'(c);
      end
    end
    if (|apl_res_push) ch_res_ready[apl_res_src] = 1'b1;
    for (int e = 0; e < NUM_BM; e++) begin
      if (res_push && fg_pick == $clog2(RES_SRC)'(e)) eng_res_take[e] = 1'b1;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (res_push && fg_pick == $clog2(RES_SRC)'(NUM_BM + c)) ch_res_ready[c] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_res_valid_r <= 1'b0;
      bg_res_ok_r <= 1'b0;
      bg_res_tag_r <= '0;
    end else begin
      bg_res_valid_r <= 1'b0;
      for (int c = NUM_CH - 1; c >= 0; c--) begin
        if (ch_res_valid[c] && ch_res_bg[c] && ch_res_ready[c]) begin
          bg_res_valid_r <= 1'b1;
          bg_res_ok_r <= ch_res_ok[c];
          bg_res_tag_r <= ch_res_tag[c];
        end
      end
      for (int e = 0; e < NUM_BM; e++) begin
        if (eng_state_r[e] == EN_RES && eng_bg_r[e] && eng_res_take[e]) begin
          bg_res_valid_r <= 1'b1;
          bg_res_ok_r <= 1'b0;
          bg_res_tag_r <= eng_tag_r[e];
        end
      end
    end
  end

  assign o_bg_res_valid = bg_res_valid_r;
  assign o_bg_res_ok = bg_res_ok_r;
  assign o_bg_res_tag = bg_res_tag_r;

  // APPLY RESULTS
  assign apl_res_in.slot = ch_res_slot[apl_res_src];
  assign apl_res_in.ok = ch_res_ok[apl_res_src];
  assign apl_res_in.bits = ch_res_count[apl_res_src];

  // One queue a port, because results of the two Chien engines can overtake each other.
  ilc_fifo #(
    .WIDTH ($bits(dec_res_t)),
    .DEPTH (2)
  ) u_apply_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (apl_res_push[0]),
    .i_data  (apl_res_in),
    .o_full  (apl_res_full[0]),
    .i_pop   (o_apply_res_valid && i_apply_res_ready),
    .o_data  (o_apply_res),
    .o_empty (apl_res_empty[0]),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ilc_fifo #(
    .WIDTH ($bits(dec_res_t)),
    .DEPTH (2)
  ) u_apply2_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (apl_res_push[1]),
    .i_data  (apl_res_in),
    .o_full  (apl_res_full[1]),
    .i_pop   (o_apply2_res_valid && i_apply2_res_ready),
    .o_data  (o_apply2_res),
    .o_empty (apl_res_empty[1]),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_apply_res_valid = !apl_res_empty[0] && i_rst_n;
  assign o_apply2_res_valid = !apl_res_empty[1] && i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned                fg_open;
  logic [NUM_SLOTS-1:0]       slot_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fg_open <= 0;
      slot_open <= '0;
    end else begin
      fg_open <= fg_open + (o_dec_grant ? 1 : 0) - ((o_dec_res_valid && i_dec_res_ready) ? 1 : 0);
      if (o_dec_grant) slot_open[i_dec_slot[o_dec_grant_q]] <= 1'b1;
      if (o_dec_res_valid && i_dec_res_ready) slot_open[o_dec_res.slot] <= 1'b0;
    end
  end

  a_grant_fresh: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_grant |-> !slot_open[i_dec_slot[o_dec_grant_q]])
    else $error("ilc_pool: slot %0d granted while its decode is open", i_dec_slot[o_dec_grant_q]);
  a_result_granted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dec_res_valid && i_dec_res_ready) |-> slot_open[o_dec_res.slot])
    else $error("ilc_pool: result for slot %0d that holds no grant", o_dec_res.slot);
  a_grant_request: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_grant |-> i_dec_req[o_dec_grant_q])
    else $error("ilc_pool: grant of a queue without a request");
  a_results_bounded: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fg_open <= NUM_BM + NUM_CH * INFLIGHT + 2)
    else $error("ilc_pool: %0d decodes open", fg_open);
  a_bm_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|(bm_start & ~bm_idle)) == 1'b0)
    else $error("ilc_pool: BM engine started while busy");
  a_fetch_data: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sread_rvalid |-> fetch_wait_r)
    else $error("ilc_pool: syndrome data without a read");
  a_fetch_engine: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_start |-> (eng_state_r[fetch_eng_r] == EN_FETCH))
    else $error("ilc_pool: syndromes for an engine that is not fetching");
  a_sread_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sread_valid && !i_sread_ready) |=> (o_sread_valid && $stable(o_sread_slot)))
    else $error("ilc_pool: syndrome read dropped before it was taken");
  a_credit_charge: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bg_scan_start && !bg_scan_pass) |-> ({1'b0, bg_scan_cost} <= credit_sum))
    else $error("ilc_pool: background scan would drive the credit negative");
  a_apply_charge: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apl_charge |-> ({1'b0, apl_cost_r} <= credit_sum && !(bg_scan_start && !bg_scan_pass)))
    else $error("ilc_pool: Chase apply would drive the credit negative");
  a_credit_max: assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_MAX)
    else $error("ilc_pool: credit above its cap");
  a_no_bg_when_off: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bg_grant |-> (i_chase_share != '0))
    else $error("ilc_pool: background grant with Chase off");
  a_one_bg_engine: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(eng_bg_r[0] && !eng_free[0] && eng_bg_r[1] && !eng_free[1]))
    else $error("ilc_pool: two background decodes in the BM stage");
  a_res_count: assert property (@(posedge i_clk) disable iff (!i_rst_n) res_count <= 2'd2)
    else $error("ilc_pool: result queue count out of range");
  a_res_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dec_res_valid && !i_dec_res_ready) |=> (o_dec_res_valid && $stable(o_dec_res)))
    else $error("ilc_pool: result changed before it was taken");

  // Locator runs
  logic [NUM_SLOTS-1:0]       loc_open;
  logic [NUM_SLOTS-1:0]       apl_open [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loc_open <= '0;
    end else begin
      if (o_loc_grant) loc_open[i_loc_slot] <= 1'b1;
      if (o_loc_res_valid && i_loc_res_ready) loc_open[o_loc_res.slot] <= 1'b0;
    end
  end

  a_loc_req_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_loc_req && !o_loc_grant) |=> (i_loc_req && $stable(i_loc_q) && $stable(i_loc_slot)))
    else $error("ilc_pool: locator request dropped or changed before its grant");
  a_loc_grant_request: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_grant |-> (i_loc_req && i_loc_q == o_dec_grant_q))
    else $error("ilc_pool: locator grant without a request of that queue");
  a_loc_grant_fresh: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_grant |-> !loc_open[i_loc_slot])
    else $error("ilc_pool: locator run for slot %0d granted while one is open", i_loc_slot);
  a_loc_synd_open: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_synd_valid |-> loc_open[o_loc_synd_slot])
    else $error("ilc_pool: locator syndromes for slot %0d without a grant", o_loc_synd_slot);
  a_loc_one_result: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_loc_res_valid && i_loc_res_ready) |-> loc_open[o_loc_res.slot])
    else $error("ilc_pool: locator result for slot %0d that holds no grant", o_loc_res.slot);
  a_loc_res_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_loc_res_valid && !i_loc_res_ready) |=> (o_loc_res_valid && $stable(o_loc_res)))
    else $error("ilc_pool: locator result changed before it was taken");
  for (genvar e = 0; e < NUM_BM; e++) begin : g_loc_engine
    a_loc_states: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (eng_state_r[e] == EN_WAIT || eng_state_r[e] == EN_RES) |-> !eng_loc_r[e])
      else $error("ilc_pool: locator run of engine %0d left on the decode path", e);
    a_loc_done: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (eng_state_r[e] == EN_LOC) |-> (eng_loc_r[e] && bm_idle[e]))
      else $error("ilc_pool: engine %0d holds a locator result while busy", e);
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_loc_chien
    a_loc_no_chien: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ch_start[c] && !ch_apply[c]) |-> !eng_loc_r[ch_src[c]])
      else $error("ilc_pool: Chien %0d started for a locator run", c);
  end

  // Apply ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apl_open[0] <= '0;
      apl_open[1] <= '0;
    end else begin
      if (i_apply_valid && o_apply_ready) apl_open[0][i_apply_slot] <= 1'b1;
      if (i_apply2_valid && o_apply2_ready) apl_open[1][i_apply2_slot] <= 1'b1;
      if (o_apply_res_valid && i_apply_res_ready) apl_open[0][o_apply_res.slot] <= 1'b0;
      if (o_apply2_res_valid && i_apply2_res_ready) apl_open[1][o_apply2_res.slot] <= 1'b0;
    end
  end

  a_apply2_granted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply2_ready |-> (fg_take && o_dec_grant_q == apl2_q && !o_dec_grant && !o_loc_grant))
    else $error("ilc_pool: mailbox apply taken outside a grant of its queue");
  a_apply2_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (apl_start && apl_port_r) |-> ((apl_ahead_r & fg_pending) == '0))
    else $error("ilc_pool: mailbox apply started ahead of an earlier decode");
  a_apply_one_take: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_apply_valid && o_apply_ready && i_apply2_valid && o_apply2_ready))
    else $error("ilc_pool: both apply ports taken in one cycle");
  a_apply_res_port: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_res_valid && i_apply_res_ready) |-> apl_open[0][o_apply_res.slot])
    else $error("ilc_pool: apply result for slot %0d on the first port, not applied there", o_apply_res.slot);
  a_apply2_res_port: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply2_res_valid && i_apply2_res_ready) |-> apl_open[1][o_apply2_res.slot])
    else $error("ilc_pool: apply result for slot %0d on the second port, not applied there", o_apply2_res.slot);
  a_apply2_res_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply2_res_valid && !i_apply2_res_ready) |=> (o_apply2_res_valid && $stable(o_apply2_res)))
    else $error("ilc_pool: second apply result changed before it was taken");
`endif

endmodule
