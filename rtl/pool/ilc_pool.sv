// Decoder pool: grants, two Berlekamp-Massey engines and two Chien engines.
module ilc_pool
  import ilc_pkg::*;
  import ilc_pool_pkg::*;
#(
  parameter int TMAX = ilc_pkg::T_MAX           // largest t the pool serves
) (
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

  // REBUILD MEMBER DECODE AND CHECK
  input  logic                          i_mdec_req,
  input  xor_dec_t                      i_mdec,
  output logic                          o_mdec_grant,
  output logic                          o_mdec_res_valid,
  input  logic                          i_mdec_res_ready,
  output xor_dec_res_t                  o_mdec_res,
  input  logic                          i_chk_valid,
  output logic                          o_chk_ready,
  input  xor_dec_t                      i_chk,
  output logic                          o_chk_res_valid,
  input  logic                          i_chk_res_ready,
  output xor_dec_res_t                  o_chk_res,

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

  localparam int INFLIGHT = 4;            // jobs one Chien engine may hold
  // The credit cap is the scan of the longest sector at TMAX.
  localparam int TMAX_SCAN = (8192 + 14 * TMAX + LANES - 1) / LANES;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = CREDIT_W'(TMAX_SCAN * SHARE_ONE);

  // ENGINE RECORDS
  eng_state_e              eng_state_r [NUM_BM];
  logic [NUM_BM-1:0]       eng_bg_r;
  logic [NUM_BM-1:0]       eng_pass_r;  // background granted while no foreground waited
  logic [NUM_BM-1:0]       eng_loc_r;   // locator run for the mailbox
  logic [NUM_BM-1:0]       eng_mdec_r;  // rebuild member decode, flip-only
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
  logic                    fg_seen;
  logic                    fg_eng;
  logic                    bm_take;
  logic                    pick_loc;
  logic                    pick_mdec;
  logic [SLOT_W-1:0]       bm_slot;
  logic                    fetch_start;
  logic                    fetch_eng;
  logic                    fetch_loc;
  logic [SLOT_W-1:0]       fetch_slot;
  mode_t                   fetch_mode;
  logic                    fg_waiting;

  // Background intake
  logic [4:0]              share_r;
  mode_t                   bg_mode_r;
  logic                    bg_active;
  logic                    bg_take;
  logic                    bg_eng;
  logic [CREDIT_W-1:0]     credit_r;
  logic                    credit_busy;
  logic                    bg_scan_start;
  logic [CREDIT_W-1:0]     bg_scan_cost;
  logic                    bg_scan_pass;

  // Locator results
  logic [NUM_BM-1:0]       loc_pend;
  logic                    loc_sel_r;
  logic                    loc_sel;

  // Apply stage
  logic                    apl2_ask;
  logic                    apl2_open;
  logic                    apl2_seen;
  logic [CREDIT_W-1:0]     apl_chase_cost;
  logic                    apl_chase_start;
  logic                    apl_charge;      // Chase apply starts against the credit
  logic [NUM_BM-1:0]       fg_pending;
  logic                    apl_pos_valid;
  logic [POS_W-1:0]        apl_pos;
  logic                    apl_pos_last;
  logic                    apl_run_r;       // started on a Chien engine
  logic                    apl_ch_r;
  logic                    apl_start_port;
  logic [SLOT_W-1:0]       apl_start_slot;
  mode_t                   apl_start_mode;
  logic                    apl_start;
  logic                    apl_ch;

  // Stage state read only by the unit testbench's probes
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    apl_chase_asks;
  logic                    apl_port_r;
  logic [SLOT_W-1:0]       apl_slot_r;
  /* verilator lint_on UNUSEDSIGNAL */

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
  logic [NUM_BM-1:0]       eng_res;
  logic [NUM_BM-1:0]       eng_res_take;
  logic [NUM_BM-1:0]       eng_res_dec;
  logic [NUM_BM-1:0]       eng_dec_take;
  logic [NUM_BM-1:0]       eng_mdec_end;
  logic [NUM_BM-1:0]       eng_mdec_take;
  logic [NUM_CH-1:0]       ch_flip;
  logic [NUM_CH-1:0]       ch_flip_take;
  logic [NUM_CH-1:0]       ch_dec_valid;
  logic [NUM_CH-1:0]       ch_dec_ready;

  // Second apply port behind the check's turn
  logic                    a2_valid;
  logic                    a2_take;
  logic [SLOT_W-1:0]       a2_slot;
  logic                    a2_pos_valid;
  logic                    a2_pos_ready;
  logic [POS_W-1:0]        a2_pos;
  logic                    a2_pos_last;
  logic                    a2_res_valid;
  logic                    a2_res_ready;
  dec_res_t                a2_res;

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

  // Slot numbers stop at NUM_SLOTS - 1, so the lookup decodes them in full.
  always_comb begin
    fetch_mode = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (fetch_slot == SLOT_W'(s)) fetch_mode = i_slot_ctx[s].mode;
    end
  end

  // The registered copy of the requests keeps the ports off the Chien
  // assignment; a request is seen waiting from its second cycle.
  assign fg_waiting = fg_seen || (|eng_wait_fg);
  assign bg_active = |(eng_bg_r & ~eng_free);

  // BACKGROUND GRANT AND CREDIT
  ilc_pool_share #(
    .CREDIT_MAX (CREDIT_MAX)
  ) u_share (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_chase_share  (i_chase_share),
    .i_slot_ctx     (i_slot_ctx),
    .i_bg_req       (i_bg_req),
    .i_bg_slot      (i_bg_slot),
    .o_bg_grant     (o_bg_grant),
    .i_fg_waiting   (fg_waiting),
    .i_bg_active    (bg_active),
    .i_eng_free     (eng_free),
    .o_bg_take      (bg_take),
    .o_bg_eng       (bg_eng),
    .o_bg_mode      (bg_mode_r),
    .i_scan_start   (bg_scan_start),
    .i_scan_cost    (bg_scan_cost),
    .i_scan_pass    (bg_scan_pass),
    .i_apply_start  (apl_chase_start),
    .i_apply_charge (apl_charge),
    .i_apply_cost   (apl_chase_cost),
    .o_share        (share_r),
    .o_credit       (credit_r),
    .o_credit_busy  (credit_busy)
  );

  // FOREGROUND GRANT AND SYNDROME FETCH
  ilc_pool_grant u_grant (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_weights      (i_weights),
    .i_slot_ctx     (i_slot_ctx),
    .i_dec_req      (i_dec_req),
    .i_dec_slot     (i_dec_slot),
    .i_loc_req      (i_loc_req),
    .i_loc_q        (i_loc_q),
    .i_loc_slot     (i_loc_slot),
    .i_mdec_req     (i_mdec_req),
    .i_mdec_q       (i_mdec.queue),
    .i_mdec_slot    (i_mdec.slot),
    .i_apply2_valid (a2_valid),
    .i_apply2_slot  (a2_slot),
    .i_apply2_ask   (apl2_ask),
    .i_apply2_open  (apl2_open),
    .i_eng_free     (eng_free),
    .i_bg_take      (bg_take),
    .i_bg_eng       (bg_eng),
    .o_fg_seen      (fg_seen),
    .o_fg_eng       (fg_eng),
    .o_bm_take      (bm_take),
    .o_pick_loc     (pick_loc),
    .o_pick_mdec    (pick_mdec),
    .o_bm_slot      (bm_slot),
    .o_apply2_take  (a2_take),
    .o_apply2_seen  (apl2_seen),
    .o_dec_grant    (o_dec_grant),
    .o_dec_grant_q  (o_dec_grant_q),
    .o_loc_grant    (o_loc_grant),
    .o_mdec_grant   (o_mdec_grant),
    .o_sread_valid  (o_sread_valid),
    .i_sread_ready  (i_sread_ready),
    .o_sread_slot   (o_sread_slot),
    .i_sread_rvalid (i_sread_rvalid),
    .o_fetch_start  (fetch_start),
    .o_fetch_eng    (fetch_eng),
    .o_fetch_loc    (fetch_loc),
    .o_fetch_slot   (fetch_slot)
  );

  assign o_loc_synd_valid = fetch_start && fetch_loc;
  assign o_loc_synd_slot = fetch_slot;
  assign o_loc_synd = i_sread_data;

  // BERLEKAMP-MASSEY ENGINES
  for (genvar e = 0; e < NUM_BM; e++) begin : g_bm
    logic from_fetch;
    logic from_bg;

    assign from_fetch = fetch_start && (fetch_eng == 1'(e));
    assign from_bg = bg_take && (bg_eng == 1'(e));
    assign bm_start[e] = from_fetch || from_bg;
    assign bm_tsel[e] = from_bg ? bg_mode_r.tsel : fetch_mode.tsel;
    assign bm_synd[e] = from_bg ? i_bg_synd : i_sread_data;

    ilc_bm #(
      .TMAX(TMAX)
    ) u_bm (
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
        eng_mdec_r[e] <= 1'b0;
      end else begin
        case (eng_state_r[e])
          EN_FREE: begin
            if (from_bg) begin
              eng_state_r[e] <= EN_RUN;
              eng_bg_r[e] <= 1'b1;
              eng_pass_r[e] <= !fg_waiting;
              eng_loc_r[e] <= 1'b0;
              eng_mdec_r[e] <= 1'b0;
            end else if (bm_take && fg_eng == 1'(e)) begin
              eng_state_r[e] <= EN_FETCH;
              eng_bg_r[e] <= 1'b0;
              eng_pass_r[e] <= 1'b0;
              eng_loc_r[e] <= pick_loc;
              eng_mdec_r[e] <= pick_mdec;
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
        eng_slot_r[e] <= bm_slot;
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

  // APPLY STAGE
  // A mailbox apply waits for the hard decodes granted before it that have
  // not reached a Chien engine.
  always_comb begin
    for (int e = 0; e < NUM_BM; e++) begin
      fg_pending[e] = !eng_bg_r[e] && !eng_loc_r[e] &&
                      (eng_state_r[e] == EN_FETCH || eng_state_r[e] == EN_RUN || eng_state_r[e] == EN_WAIT);
    end
  end

  ilc_pool_apply u_apply (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_slot_ctx         (i_slot_ctx),
    .i_apply_valid      (i_apply_valid),
    .o_apply_ready      (o_apply_ready),
    .i_apply_slot       (i_apply_slot),
    .i_apply_pos_valid  (i_apply_pos_valid),
    .o_apply_pos_ready  (o_apply_pos_ready),
    .i_apply_pos        (i_apply_pos),
    .i_apply_pos_last   (i_apply_pos_last),
    .i_apply2_valid     (a2_valid),
    .i_apply2_take      (a2_take),
    .i_apply2_seen      (apl2_seen),
    .i_apply2_slot      (a2_slot),
    .i_apply2_pos_valid (a2_pos_valid),
    .o_apply2_pos_ready (a2_pos_ready),
    .i_apply2_pos       (a2_pos),
    .i_apply2_pos_last  (a2_pos_last),
    .o_apply2_ask       (apl2_ask),
    .o_apply2_open      (apl2_open),
    .i_fg_waiting       (fg_waiting),
    .i_share            (share_r),
    .i_credit           (credit_r),
    .i_credit_busy      (credit_busy),
    .i_fg_pending       (fg_pending),
    .i_eng_to_ch        (eng_to_ch),
    .i_ch_ready         (ch_ready),
    .i_ch_pos_ready     (ch_pos_ready),
    .o_start            (apl_start),
    .o_chase_start      (apl_chase_start),
    .o_chase_asks       (apl_chase_asks),
    .o_charge           (apl_charge),
    .o_chase_cost       (apl_chase_cost),
    .o_ch               (apl_ch),
    .o_ch_r             (apl_ch_r),
    .o_run              (apl_run_r),
    .o_port             (apl_port_r),
    .o_slot             (apl_slot_r),
    .o_start_port       (apl_start_port),
    .o_start_slot       (apl_start_slot),
    .o_start_mode       (apl_start_mode),
    .o_pos_valid        (apl_pos_valid),
    .o_pos              (apl_pos),
    .o_pos_last         (apl_pos_last)
  );

  // CHIEN ASSIGNMENT
  // A background locator may take an engine while no foreground request waits,
  // when it came in under that rule, when its credit is there, or once Chase is off.
  // Credit is not given to a scan in the cycle a Chase apply is charged, nor
  // in the cycle after any background start, whose charge is still on its way.
  always_comb begin
    logic [NUM_BM-1:0] elig;
    logic              pref;
    for (int e = 0; e < NUM_BM; e++) begin
      elig[e] = (eng_state_r[e] == EN_WAIT) && !eng_in_flight[e] &&
                (eng_bg_r[e] ? (!fg_waiting || eng_pass_r[e] || share_r == '0 ||
                                (!apl_charge && !credit_busy &&
                                 credit_r >= scan_cost(eng_mode_r[e].sect_1k, eng_mode_r[e].tsel))) :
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
    assign mode = ch_apply[c] ? apl_start_mode : eng_mode_r[ch_src[c]];
    assign slot = ch_apply[c] ? apl_start_slot : eng_slot_r[ch_src[c]];
    assign tag = ch_apply[c] ? '0 : eng_tag_r[ch_src[c]];
    assign ch_op[c] = ch_apply[c] ? CH_APPLY :
                      eng_bg_r[ch_src[c]] ? CH_LIST :
                      eng_mdec_r[ch_src[c]] ? CH_FLIP :
                      (mode.kind == KIND_SCRUB) ? CH_COUNT : CH_CORRECT;

    ilc_chien #(
      .TMAX(TMAX)
    ) u_chien (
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

    // A flip-only result ends a member decode and skips the result arbiter.
    assign ch_flip[c] = ch_res_valid[c] && (ch_res_op[c] == CH_FLIP);
    assign ch_dec_valid[c] = ch_res_valid[c] && !ch_flip[c];
    assign ch_res_ready[c] = ch_flip[c] ? ch_flip_take[c] : ch_dec_ready[c];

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
          fl_port_r[c][k] <= ch_apply[c] && apl_start_port;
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

  // RESULTS
  always_comb begin
    for (int e = 0; e < NUM_BM; e++) begin
      eng_res[e] = (eng_state_r[e] == EN_RES);
      eng_res_dec[e] = eng_res[e] && !eng_mdec_r[e];
      eng_mdec_end[e] = eng_res[e] && eng_mdec_r[e];
    end
  end

  assign eng_res_take = eng_dec_take | eng_mdec_take;

  ilc_pool_res u_res (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_eng_res          (eng_res_dec),
    .i_eng_bg           (eng_bg_r),
    .i_eng_slot         (eng_slot_r),
    .i_eng_tag          (eng_tag_r),
    .o_eng_take         (eng_dec_take),
    .i_ch_valid         (ch_dec_valid),
    .o_ch_ready         (ch_dec_ready),
    .i_ch_bg            (ch_res_bg),
    .i_ch_apply         (ch_res_apply),
    .i_ch_port          (ch_res_port),
    .i_ch_slot          (ch_res_slot),
    .i_ch_tag           (ch_res_tag),
    .i_ch_ok            (ch_res_ok),
    .i_ch_count         (ch_res_count),
    .o_dec_res_valid    (o_dec_res_valid),
    .i_dec_res_ready    (i_dec_res_ready),
    .o_dec_res          (o_dec_res),
    .o_bg_res_valid     (o_bg_res_valid),
    .o_bg_res_ok        (o_bg_res_ok),
    .o_bg_res_tag       (o_bg_res_tag),
    .o_apply_res_valid  (o_apply_res_valid),
    .i_apply_res_ready  (i_apply_res_ready),
    .o_apply_res        (o_apply_res),
    .o_apply2_res_valid (a2_res_valid),
    .i_apply2_res_ready (a2_res_ready),
    .o_apply2_res       (a2_res)
  );

  // REBUILD WORK
  ilc_pool_xor u_xor (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_chk_valid      (i_chk_valid),
    .o_chk_ready      (o_chk_ready),
    .i_chk            (i_chk),
    .o_chk_res_valid  (o_chk_res_valid),
    .i_chk_res_ready  (i_chk_res_ready),
    .o_chk_res        (o_chk_res),
    .i_mbx_valid      (i_apply2_valid),
    .o_mbx_ready      (o_apply2_ready),
    .i_mbx_slot       (i_apply2_slot),
    .i_mbx_pos_valid  (i_apply2_pos_valid),
    .o_mbx_pos_ready  (o_apply2_pos_ready),
    .i_mbx_pos        (i_apply2_pos),
    .i_mbx_pos_last   (i_apply2_pos_last),
    .o_mbx_res_valid  (o_apply2_res_valid),
    .i_mbx_res_ready  (i_apply2_res_ready),
    .o_mbx_res        (o_apply2_res),
    .o_apl_valid      (a2_valid),
    .i_apl_take       (a2_take),
    .o_apl_slot       (a2_slot),
    .o_apl_pos_valid  (a2_pos_valid),
    .i_apl_pos_ready  (a2_pos_ready),
    .o_apl_pos        (a2_pos),
    .o_apl_pos_last   (a2_pos_last),
    .i_apl_res_valid  (a2_res_valid),
    .o_apl_res_ready  (a2_res_ready),
    .i_apl_res        (a2_res),
    .i_mdec_grant     (o_mdec_grant),
    .i_mdec_num       (i_mdec.num),
    .i_eng_end        (eng_mdec_end),
    .o_eng_take       (eng_mdec_take),
    .i_ch_end         (ch_flip),
    .i_ch_ok          (ch_res_ok),
    .o_ch_take        (ch_flip_take),
    .o_mdec_res_valid (o_mdec_res_valid),
    .i_mdec_res_ready (i_mdec_res_ready),
    .o_mdec_res       (o_mdec_res)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (TMAX < 1 || TMAX > T_MAX) $fatal(1, "ilc_pool: TMAX must be 1 to %0d", T_MAX);
  end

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
  a_results_bounded: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fg_open <= NUM_BM + NUM_CH * INFLIGHT + 2)
    else $error("ilc_pool: %0d decodes open", fg_open);
  a_bm_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|(bm_start & ~bm_idle)) == 1'b0)
    else $error("ilc_pool: BM engine started while busy");
  a_fetch_engine: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_start |-> (eng_state_r[fetch_eng] == EN_FETCH))
    else $error("ilc_pool: syndromes for an engine that is not fetching");
  a_one_bg_engine: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(eng_bg_r[0] && !eng_free[0] && eng_bg_r[1] && !eng_free[1]))
    else $error("ilc_pool: two background decodes in the BM stage");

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

  a_apply_res_port: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_res_valid && i_apply_res_ready) |-> apl_open[0][o_apply_res.slot])
    else $error("ilc_pool: apply result for slot %0d on the first port, not applied there", o_apply_res.slot);
  a_apply2_res_port: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply2_res_valid && i_apply2_res_ready) |-> apl_open[1][o_apply2_res.slot])
    else $error("ilc_pool: apply result for slot %0d on the second port, not applied there", o_apply2_res.slot);
`endif

endmodule
