// Decoder pool with rcv-like requesters, a syndrome store, a slot buffer, a background requester, a locator client and two apply clients.
module tb;
  import ilc_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function int ref_add_error(input int pos);
  import "DPI-C" function void ref_set_odd(input int i, input int value);
  import "DPI-C" function int ref_odd(input int i);
  import "DPI-C" function int ref_bm(input int t);
  import "DPI-C" function int ref_coef(input int j);
  import "DPI-C" function void ref_set_hw(input int j, input int value);
  import "DPI-C" function int ref_hw_eval(input int pos);
  import "DPI-C" function int ref_mul(input int a, input int b);

  localparam int NUM_WP = 4;
  localparam int BG_SLOT = NUM_SLOTS - 1;
  localparam int FG_SLOTS = NUM_SLOTS - 1;
  localparam int NUM_BG_SETS = 8;
  localparam int WINDOW = 4096;
  localparam int FAIR_ROUNDS = 2000;  // round-robin rounds of the fair test
  localparam int LANES = 32;

  // DUT SIGNALS
  logic                       clk;
  logic                       rst_n;
  logic [NUM_QUEUES-1:0][7:0] weights;
  logic [4:0]                 chase_share;
  sect_ctx_t                  slot_ctx [NUM_SLOTS];
  logic [NUM_SLOTS-1:0]       discard;
  logic [NUM_SLOTS-1:0]       apl_discard [2];
  logic [NUM_SLOTS-1:0]       loc_discard;
  logic [NUM_QUEUES-1:0]      dec_req;
  logic [SLOT_W-1:0]          dec_slot [NUM_QUEUES];
  logic                       dec_grant;
  logic [QUEUE_W-1:0]         dec_grant_q;
  logic                       dec_res_valid;
  logic                       dec_res_ready;
  dec_res_t                   dec_res;
  logic                       bg_req;
  logic                       bg_grant;
  logic [SYND_BITS-1:0]       bg_synd;
  logic [SLOT_W-1:0]          bg_slot;
  logic [TAG_W-1:0]           bg_tag;
  logic [1:0]                 bg_root_valid;
  logic [POS_W-1:0]           bg_root_pos [2];
  logic [TAG_W-1:0]           bg_root_tag [2];
  logic                       bg_res_valid;
  logic                       bg_res_ok;
  logic [TAG_W-1:0]           bg_res_tag;
  logic                       apl_valid [2];
  logic                       apl_ready [2];
  logic [SLOT_W-1:0]          apl_slot_out [2];
  logic                       apl_pos_valid [2];
  logic                       apl_pos_ready [2];
  logic [POS_W-1:0]           apl_pos [2];
  logic                       apl_pos_last [2];
  logic                       apl_res_valid [2];
  logic                       apl_res_ready [2];
  dec_res_t                   apl_res [2];
  logic                       loc_req;
  logic [QUEUE_W-1:0]         loc_q;
  logic [SLOT_W-1:0]          loc_slot;
  logic                       loc_grant;
  logic                       loc_synd_valid;
  logic [SLOT_W-1:0]          loc_synd_slot;
  logic [SYND_BITS-1:0]       loc_synd;
  logic                       loc_res_valid;
  logic                       loc_res_ready;
  loc_res_t                   loc_res;
  logic [QUEUE_W-1:0]         loc_grant_q;
  logic                       sread_valid;
  logic                       sread_ready;
  logic [SLOT_W-1:0]          sread_slot;
  logic                       sread_rvalid;
  logic [SYND_BITS-1:0]       sread_data;
  logic [NUM_WP-1:0]          wp_valid;
  logic [NUM_WP-1:0]          wp_ready;
  word_req_t                  wp_req [NUM_WP];
  logic [NUM_WP-1:0]          wp_rvalid;
  logic [AXI_DW-1:0]          wp_rdata [NUM_WP];
  logic                       mdec_req;
  xor_dec_t                   mdec;
  logic                       mdec_grant;
  logic                       mdec_res_valid;
  logic                       mdec_res_ready;
  xor_dec_res_t               mdec_res;
  logic                       chk_valid;
  logic                       chk_ready;
  xor_dec_t                   chk;
  logic                       chk_res_valid;
  logic                       chk_res_ready;
  xor_dec_res_t               chk_res;
  logic [NUM_SLOTS-1:0]       xor_discard;

  ilc_pool u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_weights       (weights),
    .i_chase_share   (chase_share),
    .i_slot_ctx      (slot_ctx),
    .i_discard       (discard | apl_discard[0] | apl_discard[1] | loc_discard | xor_discard),
    .i_dec_req       (dec_req),
    .i_dec_slot      (dec_slot),
    .o_dec_grant     (dec_grant),
    .o_dec_grant_q   (dec_grant_q),
    .o_dec_res_valid (dec_res_valid),
    .i_dec_res_ready (dec_res_ready),
    .o_dec_res       (dec_res),
    .i_bg_req        (bg_req),
    .o_bg_grant      (bg_grant),
    .i_bg_synd       (bg_synd),
    .i_bg_slot       (bg_slot),
    .i_bg_tag        (bg_tag),
    .o_bg_root_valid (bg_root_valid),
    .o_bg_root_pos   (bg_root_pos),
    .o_bg_root_tag   (bg_root_tag),
    .o_bg_res_valid  (bg_res_valid),
    .o_bg_res_ok     (bg_res_ok),
    .o_bg_res_tag    (bg_res_tag),
    .i_apply_valid     (apl_valid[0]),
    .o_apply_ready     (apl_ready[0]),
    .i_apply_slot      (apl_slot_out[0]),
    .i_apply_pos_valid (apl_pos_valid[0]),
    .o_apply_pos_ready (apl_pos_ready[0]),
    .i_apply_pos       (apl_pos[0]),
    .i_apply_pos_last  (apl_pos_last[0]),
    .o_apply_res_valid (apl_res_valid[0]),
    .i_apply_res_ready (apl_res_ready[0]),
    .o_apply_res       (apl_res[0]),
    .i_loc_req         (loc_req),
    .i_loc_q           (loc_q),
    .i_loc_slot        (loc_slot),
    .o_loc_grant       (loc_grant),
    .o_loc_synd_valid  (loc_synd_valid),
    .o_loc_synd_slot   (loc_synd_slot),
    .o_loc_synd        (loc_synd),
    .o_loc_res_valid   (loc_res_valid),
    .i_loc_res_ready   (loc_res_ready),
    .o_loc_res         (loc_res),
    .i_apply2_valid     (apl_valid[1]),
    .o_apply2_ready     (apl_ready[1]),
    .i_apply2_slot      (apl_slot_out[1]),
    .i_apply2_pos_valid (apl_pos_valid[1]),
    .o_apply2_pos_ready (apl_pos_ready[1]),
    .i_apply2_pos       (apl_pos[1]),
    .i_apply2_pos_last  (apl_pos_last[1]),
    .o_apply2_res_valid (apl_res_valid[1]),
    .i_apply2_res_ready (apl_res_ready[1]),
    .o_apply2_res       (apl_res[1]),
    .i_mdec_req         (mdec_req),
    .i_mdec             (mdec),
    .o_mdec_grant       (mdec_grant),
    .o_mdec_res_valid   (mdec_res_valid),
    .i_mdec_res_ready   (mdec_res_ready),
    .o_mdec_res         (mdec_res),
    .i_chk_valid        (chk_valid),
    .o_chk_ready        (chk_ready),
    .i_chk              (chk),
    .o_chk_res_valid    (chk_res_valid),
    .i_chk_res_ready    (chk_res_ready),
    .o_chk_res          (chk_res),
    .o_sread_valid   (sread_valid),
    .i_sread_ready   (sread_ready),
    .o_sread_slot    (sread_slot),
    .i_sread_rvalid  (sread_rvalid),
    .i_sread_data    (sread_data),
    .o_wp_valid      (wp_valid),
    .i_wp_ready      (wp_ready),
    .o_wp_req        (wp_req),
    .i_wp_rvalid     (wp_rvalid),
    .i_wp_rdata      (wp_rdata)
  );

  // The locator grant names its queue on the decode grant's queue lines
  assign loc_grant_q = dec_grant_q;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST SETTINGS
  string       test;
  int unsigned seed;
  int          cycles;
  int          watchdog;
  int          errors;
  int          ready_pct;
  int          fail_pct;
  int          discard_pct;
  int          depth;
  int          run_sectors;
  int          share_arg;
  int          window;
  bit          produce;
  bit          bg_on;
  bit [NUM_QUEUES-1:0] active_q;
  bit          rand_modes;
  int          gap_pct;        // one-cycle drops of a decode request, and of all of them
  mode_t       fixed_mode;

  function automatic void fail_msg(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // SLOT MODEL
  typedef struct {
    bit    busy;
    bit    granted;
    int    nerr;
    int    t;
    bit    scrub;
    int    queue;
  } slot_info_t;

  slot_info_t          info [NUM_SLOTS];
  logic [AXI_DW-1:0]   mem [NUM_SLOTS][SLOT_WORDS];
  logic [SYND_BITS-1:0] synd_store [NUM_SLOTS];
  int                  free_slots [$];
  int                  qlist [NUM_QUEUES][$];
  bit                  scrub_written [NUM_SLOTS];
  int                  slot_pos [NUM_SLOTS][$];

  function automatic int code_bits(mode_t m);
    return 8 * int'(code_bytes(m));
  endfunction

  function automatic int scan_len(mode_t m);
    return (code_bits(m) + LANES - 1) / LANES;
  endfunction

  function automatic mode_t pick_mode();
    mode_t m;
    tsel_e all_tsel [6];
    if (!rand_modes) return fixed_mode;
    all_tsel = '{TSEL_8, TSEL_16, TSEL_24, TSEL_40, TSEL_60, TSEL_72};
    m = '0;
    m.sect_1k = 1'($urandom_range(0, 1));
    m.tsel = all_tsel[$urandom_range(0, 5)];
    m.kind = ($urandom_range(0, 99) < 20) ? KIND_SCRUB : KIND_NORMAL;
    return m;
  endfunction

  // Fills a free slot with the error pattern of a zero codeword and its syndromes.
  function automatic void fill_slot(int s, mode_t m, int nerr);
    int n;
    int t;
    int placed;
    n = code_bits(m);
    t = t_of(m.tsel);
    for (int w = 0; w < SLOT_WORDS; w++) mem[s][w] = '0;
    ref_clear();
    placed = 0;
    slot_pos[s].delete();
    while (placed < nerr) begin
      int p;
      p = int'($urandom_range(0, n - 1));
      if (ref_add_error(p) != 0) begin
        int b;
        slot_pos[s].push_back(p);
        b = (n - 1 - p) / 8;
        mem[s][b / 16][8 * (b % 16) + (p % 8)] = 1'b1;
        placed++;
      end
    end
    synd_store[s] = '0;
    for (int i = 0; i < t; i++) synd_store[s][i*GF_M+:GF_M] = GF_M'(ref_odd(i));
    info[s].nerr = nerr;
    info[s].t = t;
    info[s].scrub = (m.kind == KIND_SCRUB);
    scrub_written[s] = 1'b0;
  endfunction

  function automatic int pick_errors(int t);
    if ($urandom_range(0, 99) < fail_pct) return t + int'($urandom_range(1, 3));
    if (test == "thru") return int'($urandom_range(1, t));
    return int'($urandom_range(0, t));
  endfunction

  // REQUESTERS, SYNDROME STORE AND BUFFER
  logic                 sread_p1_r;
  logic [SLOT_W-1:0]    sread_s1_r;
  logic                 sread_p2_r;
  logic [SLOT_W-1:0]    sread_s2_r;
  logic [NUM_WP-1:0]    wp_p1_r;
  logic [AXI_DW-1:0]    wp_d1_r [NUM_WP];
  int                   granted;
  int                   answered;
  int                   produced;
  int                   grant_seq [$];
  int                   grants_per_q [NUM_QUEUES];
  bit [NUM_QUEUES-1:0]  gap_mask;

  assign sread_rvalid = sread_p2_r;
  assign sread_data = synd_store[sread_s2_r];

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_req <= '0;
      sread_p1_r <= 1'b0;
      sread_p2_r <= 1'b0;
      wp_p1_r <= '0;
      wp_rvalid <= '0;
      sread_ready <= 1'b0;
      wp_ready <= '0;
      dec_res_ready <= 1'b0;
      discard <= '0;
    end else begin
      // Grants pop the head that was shown
      if (dec_grant) begin
        int q;
        int s;
        q = int'(dec_grant_q);
        if (qlist[q].size() == 0) begin
          fail_msg($sformatf("grant of empty queue %0d", q));
        end else begin
          s = qlist[q].pop_front();
          if (s != int'(dec_slot[q])) fail_msg("grant popped a slot that was not shown");
          if (info[s].granted) fail_msg($sformatf("slot %0d granted twice", s));
          info[s].granted = 1'b1;
          granted++;
          grant_seq.push_back(q);
          grants_per_q[q]++;
        end
      end

      // Results
      if (dec_res_valid && dec_res_ready) begin
        int s;
        s = int'(dec_res.slot);
        if (s >= FG_SLOTS || !info[s].busy || !info[s].granted) begin
          fail_msg($sformatf("result for slot %0d that holds no grant", s));
        end else begin
          check_result(s);
          info[s].busy = 1'b0;
          info[s].granted = 1'b0;
          discard[s] <= 1'b0;
          free_slots.push_back(s);
          answered++;
        end
      end

      // Random discards of granted slots
      if (discard_pct > 0 && chance(discard_pct)) begin
        int s;
        s = int'($urandom_range(0, FG_SLOTS - 1));
        if (info[s].busy && info[s].granted) discard[s] <= 1'b1;
      end

      // New sectors
      if (produce) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (active_q[q] && qlist[q].size() < depth && free_slots.size() > 0 &&
              (run_sectors == 0 || produced < run_sectors)) begin
            int s;
            mode_t m;
            sect_ctx_t ctx;
            free_slots.shuffle();
            s = free_slots.pop_front();
            m = pick_mode();
            ctx = '0;
            ctx.mode = m;
            ctx.queue = QUEUE_W'(q);
            slot_ctx[s] <= ctx;
            fill_slot(s, m, pick_errors(t_of(m.tsel)));
            info[s].busy = 1'b1;
            info[s].queue = q;
            qlist[q].push_back(s);
            produced++;
          end
        end
      end
      gap_mask = '0;
      if (gap_pct > 0) begin
        if (chance(gap_pct)) gap_mask = '1;
        for (int q = 0; q < NUM_QUEUES; q++) if (chance(gap_pct)) gap_mask[q] = 1'b1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        dec_req[q] <= (qlist[q].size() > 0) && !gap_mask[q];
        dec_slot[q] <= (qlist[q].size() > 0) ? SLOT_W'(qlist[q][0]) : '0;
      end

      // Syndrome store, two cycles
      sread_p1_r <= sread_valid && sread_ready;
      sread_s1_r <= sread_slot;
      sread_p2_r <= sread_p1_r;
      sread_s2_r <= sread_s1_r;
      sread_ready <= chance(ready_pct);
      dec_res_ready <= chance(ready_pct);

      // Word ports, two cycles for reads
      for (int p = 0; p < NUM_WP; p++) begin
        wp_p1_r[p] <= 1'b0;
        if (wp_valid[p] && wp_ready[p]) begin
          int s;
          int w;
          s = int'(wp_req[p].slot);
          w = int'(wp_req[p].word);
          if (s >= NUM_SLOTS || w >= SLOT_WORDS) begin
            fail_msg($sformatf("word port %0d out of range: slot %0d word %0d", p, s, w));
          end else if (wp_req[p].we) begin
            if (p >= 2) fail_msg($sformatf("write on recompute port %0d", p));
            if (info[s].scrub) scrub_written[s] = 1'b1;
            mem[s][w] = wp_req[p].wdata;
          end else begin
            wp_p1_r[p] <= 1'b1;
            wp_d1_r[p] <= mem[s][w];
          end
        end
        wp_rvalid[p] <= wp_p1_r[p];
        wp_rdata[p] <= wp_d1_r[p];
        wp_ready[p] <= chance(ready_pct);
      end
    end
  end

  // RESULT CHECK
  // A clean decode of a zero codeword leaves the slot all zero.
  int res_ok_count;
  int res_fail_count;
  int res_discard_count;
  int res_scrub_count;
  int res_bits;

  task automatic check_result(int s);
    bit exp_ok;
    exp_ok = info[s].nerr <= info[s].t;
    if (discard[s]) res_discard_count++;
    else if (dec_res.ok) res_ok_count++;
    else res_fail_count++;
    if (info[s].scrub) res_scrub_count++;
    if (dec_res.ok) res_bits += int'(dec_res.bits);
    if (discard[s]) begin
      if (dec_res.ok && int'(dec_res.bits) != info[s].nerr) begin
        fail_msg($sformatf("slot %0d (discarded): ok with %0d bits, %0d errors", s, dec_res.bits, info[s].nerr));
      end
      return;
    end
    if (dec_res.ok !== exp_ok) begin
      fail_msg($sformatf("slot %0d t=%0d errors %0d: ok=%0b", s, info[s].t, info[s].nerr, dec_res.ok));
      return;
    end
    if (exp_ok && int'(dec_res.bits) != info[s].nerr) begin
      fail_msg($sformatf("slot %0d t=%0d: bits %0d, errors %0d", s, info[s].t, dec_res.bits, info[s].nerr));
    end
    if (info[s].scrub) begin
      if (scrub_written[s]) fail_msg($sformatf("scrub slot %0d was written", s));
    end else if (exp_ok) begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        if (mem[s][w] != '0) begin
          fail_msg($sformatf("slot %0d word %0d not corrected: %032h", s, w, mem[s][w]));
          break;
        end
      end
    end
  endtask

  // BACKGROUND REQUESTER
  logic [SYND_BITS-1:0] bg_sets [NUM_BG_SETS];
  bit                   bg_good [NUM_BG_SETS];
  int                   bg_set_pos [NUM_BG_SETS][$];
  int                   tag_set [CHASE_PATTERNS];      // set of an open tag, -1 when free
  int                   tag_roots [CHASE_PATTERNS][$];
  int                   bg_root_count;
  int                   bg_ok_seen;
  int                   bg_next;
  int                   bg_out;
  int                   bg_max_out;
  int                   bg_grants;
  int                   bg_late_grants;    // in the first cycle of a share of 0
  int                   share_offs;
  logic [4:0]           share_pool;        // the share as the pool registered it
  int                   bg_results;
  int                   bg_bad_sent;
  int                   bg_bad_seen;
  int                   bg_seen_grant;
  mode_t                bg_mode;
  bit [1:0]             bg_scanning;
  longint               bg_busy_cycles;
  longint               bg_apply_cycles;   // Chase-port applies, inside bg_busy_cycles
  longint               bg_window_cycles;
  int                   list_starts [$];   // cycles of background scan starts
  bit                   measure;

  function automatic int free_tag();
    int pick [$];
    for (int k = 0; k < CHASE_PATTERNS; k++) if (tag_set[k] < 0 && k != int'(bg_tag)) pick.push_back(k);
    pick.shuffle();
    return pick[0];
  endfunction

  // Tags are picked at random among the free ones. Roots are collected per
  // tag and compared with the error positions of the set when the result says ok.
  always @(posedge clk) begin
    share_pool <= chase_share;
    if (!rst_n) begin
      bg_req <= 1'b0;
      bg_tag <= '0;
      bg_out = 0;
    end else begin
      if (bg_grant) begin
        int tag;
        tag = int'(bg_tag);
        if (!bg_req) fail_msg("background grant without a request");
        if (share_pool == '0) fail_msg("background grant with the share at zero since the cycle before");
        if (chase_share == '0) bg_late_grants++;
        if (tag_set[tag] >= 0) fail_msg($sformatf("tag %0d granted while open", tag));
        tag_set[tag] = bg_next;
        tag_roots[tag].delete();
        bg_grants++;
        bg_out++;
        if (!bg_good[bg_next]) bg_bad_sent++;
        bg_next = (bg_next + 1) % NUM_BG_SETS;
        bg_tag <= TAG_W'(free_tag());
      end
      for (int c = 0; c < 2; c++) begin
        if (bg_root_valid[c]) begin
          int tag;
          tag = int'(bg_root_tag[c]);
          bg_root_count++;
          if (tag_set[tag] < 0) fail_msg($sformatf("root %0d for tag %0d that is not open", bg_root_pos[c], tag));
          else tag_roots[tag].push_back(int'(bg_root_pos[c]));
        end
      end
      if (bg_res_valid) begin
        int tag;
        tag = int'(bg_res_tag);
        bg_results++;
        bg_out--;
        if (!bg_res_ok) bg_bad_seen++;
        if (bg_out < 0) fail_msg("background result without a grant");
        if (tag_set[tag] < 0) begin
          fail_msg($sformatf("background result for tag %0d that is not open", tag));
        end else begin
          int want [$];
          int got [$];
          if (bg_res_ok) begin
            bg_ok_seen++;
            want = bg_set_pos[tag_set[tag]];
            got = tag_roots[tag];
            want.sort();
            got.sort();
            if (want != got) begin
              fail_msg($sformatf("tag %0d: roots %p, expected %p", tag, got, want));
            end
          end
          tag_set[tag] = -1;
        end
      end
      bg_req <= bg_on && (bg_out < bg_max_out);
      bg_synd <= bg_sets[bg_next];
      bg_slot <= SLOT_W'(BG_SLOT);
    end
  end

  // Background search cycles, taken from the engines' start ports and busy flags
  for (genvar c = 0; c < 2; c++) begin : g_probe
    always @(posedge clk) begin
      if (u_dut.g_ch[c].u_chien.i_start && u_dut.g_ch[c].u_chien.o_ready) begin
        bg_scanning[c] <= (u_dut.g_ch[c].u_chien.i_op == CH_LIST);
        if (u_dut.g_ch[c].u_chien.i_op == CH_LIST) list_starts.push_back(cycles);
      end
    end
  end

  always @(posedge clk) begin
    if (measure) begin
      bg_window_cycles <= bg_window_cycles + 1;
      if (bg_scanning[0] && u_dut.g_ch[0].scan_busy) bg_busy_cycles = bg_busy_cycles + 1;
      if (bg_scanning[1] && u_dut.g_ch[1].scan_busy) bg_busy_cycles = bg_busy_cycles + 1;
      // A Chase-port apply holds its engine from the start cycle to its last position.
      if ((!u_dut.apl_port_r && u_dut.apl_run_r) || u_dut.apl_chase_start) begin
        bg_busy_cycles = bg_busy_cycles + 1;
        bg_apply_cycles = bg_apply_cycles + 1;
      end
    end
  end

  // APPLY CLIENTS
  // Each port takes a free slot out of the foreground pool, fills it with an
  // error pattern and applies the pattern, sometimes with one position
  // missing or one too many. Discards on the slot must not change the answer.
  bit                apl_on [2];
  int                apl_state [2];  // 0 idle, 1 request, 2 positions, 3 result
  int                apl_slot [2];
  int                apl_list [2][$];
  int                apl_idx [2];
  int                apl_count;
  int                apl_ok_count;
  int                apl_discarded;
  int                apl_port_count [2];
  int                apl_ties;
  int                apl_last_port;
  bit                apl_pair;
  bit                apl_chase_like;  // port 0 sends at most t + L positions with no gaps, as Chase does
  bit                apl_heavy;       // port 0 applies at t = 72 on 1 KiB sectors
  int                apl_gate;        // background results before the next Chase-like apply
  int                apl_queue;       // queue of the port 1 (mailbox) applies
  int                apl_take_cycle;  // acceptance of the current port 1 apply
  int                apl_ask_cycle;   // first cycle of the current port 1 request
  int                apl_wait_max;
  int                apl_overtakes;   // mailbox applies taken while a Chase apply waited
  int                apl_grants;
  logic [AXI_DW-1:0] apl_image [2][SLOT_WORDS];

  task automatic apply_setup(int port);
    int s;
    int n;
    int nerr;
    int variant;
    mode_t m;
    sect_ctx_t ctx;
    free_slots.shuffle();
    s = free_slots.pop_front();
    m = pick_mode();
    m.kind = KIND_NORMAL;
    if (port == 0 && apl_heavy) begin
      m.sect_1k = 1'b1;
      m.tsel = TSEL_72;
    end
    n = code_bits(m);
    nerr = int'($urandom_range(1, t_of(m.tsel) + 6));
    ctx = '0;
    ctx.mode = m;
    if (port == 1) ctx.queue = QUEUE_W'(apl_queue);
    slot_ctx[s] <= ctx;
    fill_slot(s, m, nerr);
    info[s].busy = 1'b1;
    apl_list[port] = slot_pos[s];
    apl_list[port].shuffle();
    variant = (port == 0 && apl_chase_like) ? 2 : int'($urandom_range(0, 9));
    if (variant == 0 && apl_list[port].size() > 1) begin
      void'(apl_list[port].pop_back());
    end else if (variant == 1) begin
      int p;
      do p = int'($urandom_range(0, n - 1)); while (p inside {apl_list[port]});
      apl_list[port].push_back(p);
      apl_list[port].shuffle();
    end
    for (int w = 0; w < SLOT_WORDS; w++) apl_image[port][w] = mem[s][w];
    foreach (apl_list[port][k]) begin
      int b;
      b = (n - 1 - apl_list[port][k]) / 8;
      apl_image[port][b / 16][8 * (b % 16) + (apl_list[port][k] % 8)] ^= 1'b1;
    end
    apl_slot[port] = s;
    apl_idx[port] = 0;
  endtask

  task automatic apply_result(int port);
    bit want_ok;
    int s;
    s = apl_slot[port];
    if (apl_state[port] != 3) begin
      fail_msg($sformatf("apply result on port %0d with no apply waiting", port));
      return;
    end
    want_ok = 1'b1;
    for (int w = 0; w < SLOT_WORDS; w++) begin
      if (apl_image[port][w] != '0) want_ok = 1'b0;
      if (mem[s][w] != apl_image[port][w]) begin
        fail_msg($sformatf("apply slot %0d word %0d: %032h, expected %032h", s, w, mem[s][w],
                           apl_image[port][w]));
        break;
      end
    end
    if (int'(apl_res[port].slot) != s || apl_res[port].ok !== want_ok ||
        int'(apl_res[port].bits) != apl_list[port].size()) begin
      fail_msg($sformatf("apply result on port %0d: slot %0d ok %0b bits %0d, expected slot %0d ok %0b bits %0d",
                         port, apl_res[port].slot, apl_res[port].ok, apl_res[port].bits, s, want_ok,
                         apl_list[port].size()));
    end
    apl_count++;
    apl_port_count[port]++;
    if (apl_res[port].ok) apl_ok_count++;
    if (apl_discard[port][s]) apl_discarded++;
    apl_discard[port][s] <= 1'b0;
    info[s].busy = 1'b0;
    free_slots.push_back(s);
    apl_state[port] = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) begin
        apl_valid[p] <= 1'b0;
        apl_pos_valid[p] <= 1'b0;
        apl_pos_last[p] <= 1'b0;
        apl_res_ready[p] <= 1'b0;
        apl_discard[p] <= '0;
        apl_state[p] = 0;
      end
      apl_last_port = 1;
    end else begin
      // Round-robin at acceptance
      if (apl_valid[0] && apl_ready[0] && apl_valid[1] && apl_ready[1]) begin
        fail_msg("both apply ports taken in one cycle");
      end
      for (int p = 0; p < 2; p++) begin
        if (apl_valid[p] && apl_ready[p]) begin
          // The mailbox never goes twice in a row over a Chase apply that
          // has its credit, but it may over one that lacks it.
          if (apl_valid[1-p]) begin
            apl_ties++;
            if (apl_last_port == p && p == 1 && u_dut.apl_chase_asks) begin
              fail_msg("mailbox apply taken twice in a row over a Chase apply with its credit");
            end
            if (p == 1) apl_overtakes++;
          end
          apl_last_port = p;
          if (p == 1) begin
            if (cycles - apl_ask_cycle > apl_wait_max) apl_wait_max = cycles - apl_ask_cycle;
            apl_take_cycle = cycles;
            grant_seq.push_back(apl_queue);
            grants_per_q[apl_queue]++;
            apl_grants++;
          end
        end
      end

      for (int p = 0; p < 2; p++) begin
        apl_res_ready[p] <= chance(ready_pct);
        if (apl_res_valid[p] && apl_res_ready[p]) apply_result(p);
        case (apl_state[p])
          0: begin
            // Paired starts make both ports ask in the same cycle
            // Chase applies once after its candidates, so a Chase-like port
            // waits for four background results between applies.
            if (apl_on[p] && free_slots.size() > 8 && (!apl_pair || apl_state[1-p] < 2) &&
                (p != 0 || !apl_chase_like || apl_heavy || bg_results >= apl_gate)) begin
              apply_setup(p);
              if (p == 0) apl_gate = bg_results + 4;
              if (p == 1) apl_ask_cycle = cycles + 1;
              apl_valid[p] <= 1'b1;
              apl_slot_out[p] <= SLOT_W'(apl_slot[p]);
              apl_state[p] = 1;
            end
          end
          1: begin
            if (apl_valid[p] && apl_ready[p]) begin
              apl_valid[p] <= 1'b0;
              apl_state[p] = 2;
              if (chance(25)) apl_discard[p][apl_slot[p]] <= 1'b1;
            end
          end
          default: ;
        endcase
        if (apl_state[p] == 2) begin
          if (apl_pos_valid[p] && apl_pos_ready[p]) begin
            apl_idx[p]++;
            if (apl_pos_last[p]) apl_state[p] = 3;
          end
          if (apl_state[p] == 2 && !(apl_pos_valid[p] && !apl_pos_ready[p])) begin
            apl_pos_valid[p] <= (p == 0 && apl_chase_like) || chance(ready_pct);
            apl_pos[p] <= POS_W'(apl_list[p][apl_idx[p]]);
            apl_pos_last[p] <= (apl_idx[p] == apl_list[p].size() - 1);
          end else if (apl_state[p] == 3) begin
            apl_pos_valid[p] <= 1'b0;
          end
        end else if (apl_pos_valid[p] && apl_pos_ready[p]) begin
          fail_msg($sformatf("apply port %0d took a position outside an apply", p));
        end
      end
    end
  end

  // LOCATOR CLIENT
  // Asks for locator runs of random queues, one at a time, and may ask again
  // in the cycle of the grant. Results are checked against a textbook BM on
  // the same syndromes, against Newton's identities and, when the errors are
  // at most t, against the error positions.
  bit                loc_on;
  bit [NUM_QUEUES-1:0] loc_queues;
  int                loc_over_pct;
  int                loc_discard_pct;
  int                loc_granted;
  int                loc_answered;
  int                loc_failed;
  int                loc_discarded;
  int                loc_per_q [NUM_QUEUES];
  bit                loc_open [NUM_SLOTS];
  bit                loc_synd_seen [NUM_SLOTS];

  function automatic int gf_synd(int s, int j, int t);
    // S_j with even indexes as squares of S_(j/2)
    if (j % 2 == 1) return (j <= 2 * t - 1) ? int'(synd_store[s][((j-1)/2)*GF_M+:GF_M]) : 0;
    begin
      int h;
      h = gf_synd(s, j / 2, t);
      return ref_mul(h, h);
    end
  endfunction

  task automatic check_locator(loc_res_t r);
    int s;
    int t;
    int len;
    int coef [T_MAX+1];
    s = int'(r.slot);
    t = info[s].t;
    for (int j = 0; j <= T_MAX; j++) coef[j] = int'(r.lambda[j*GF_M+:GF_M]);
    ref_clear();
    for (int i = 0; i < t; i++) ref_set_odd(i, int'(synd_store[s][i*GF_M+:GF_M]));
    len = ref_bm(t);
    if (r.fail !== (len > t) || int'(r.degree) != ((len > T_MAX) ? 127 : len)) begin
      fail_msg($sformatf("locator slot %0d t=%0d errors %0d: fail %0b degree %0d, reference degree %0d",
                         s, t, info[s].nerr, r.fail, r.degree, len));
      return;
    end
    if (r.fail) return;
    if (info[s].nerr <= t && len != info[s].nerr) begin
      fail_msg($sformatf("locator slot %0d: degree %0d for %0d errors", s, len, info[s].nerr));
    end
    if (coef[0] == 0) fail_msg($sformatf("locator slot %0d: Lambda_0 is zero", s));
    for (int j = 0; j <= T_MAX; j++) begin
      int want;
      want = (j <= len) ? ref_mul(coef[0], ref_coef(j)) : 0;
      if (coef[j] != want) begin
        fail_msg($sformatf("locator slot %0d: Lambda_%0d %0h, reference %0h", s, j, coef[j], want));
        break;
      end
    end
    for (int j = len + 1; j <= 2 * t; j++) begin
      int acc;
      acc = 0;
      for (int i = 0; i <= len; i++) acc ^= ref_mul(coef[i], gf_synd(s, j - i, t));
      if (acc != 0) begin
        fail_msg($sformatf("locator slot %0d: Newton identity %0d fails", s, j));
        break;
      end
    end
    if (info[s].nerr <= t) begin
      for (int j = 0; j <= T_MAX; j++) ref_set_hw(j, coef[j]);
      foreach (slot_pos[s][k]) begin
        if (ref_hw_eval(slot_pos[s][k]) != 0) begin
          fail_msg($sformatf("locator slot %0d: error position %0d is not a root", s, slot_pos[s][k]));
          break;
        end
      end
    end
  endtask

  task automatic loc_setup();
    int s;
    int q;
    int pick [$];
    mode_t m;
    sect_ctx_t ctx;
    for (int k = 0; k < NUM_QUEUES; k++) if (loc_queues[k]) pick.push_back(k);
    pick.shuffle();
    q = pick[0];
    free_slots.shuffle();
    s = free_slots.pop_front();
    m = pick_mode();
    m.kind = KIND_NORMAL;
    ctx = '0;
    ctx.mode = m;
    ctx.queue = QUEUE_W'(q);
    slot_ctx[s] <= ctx;
    if (chance(loc_over_pct)) begin
      // Random odd syndromes after a run of zeros. Zeros up to S_(t+1)
      // and beyond give a locator above t, which random values alone almost
      // never do.
      int zeros;
      fill_slot(s, m, 0);
      zeros = int'($urandom_range(0, t_of(m.tsel) - 1));
      for (int i = zeros; i < t_of(m.tsel); i++) begin
        synd_store[s][i*GF_M+:GF_M] = GF_M'($urandom_range(1, 16383));
      end
      info[s].nerr = T_MAX + 1;
    end else if (chance(loc_over_pct)) begin
      fill_slot(s, m, t_of(m.tsel) + int'($urandom_range(1, 4)));
    end else begin
      fill_slot(s, m, int'($urandom_range(1, t_of(m.tsel))));
    end
    info[s].busy = 1'b1;
    info[s].queue = q;
    loc_req <= 1'b1;
    loc_q <= QUEUE_W'(q);
    loc_slot <= SLOT_W'(s);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      loc_req <= 1'b0;
      loc_q <= '0;
      loc_slot <= '0;
      loc_res_ready <= 1'b0;
      loc_discard <= '0;
    end else begin
      if (loc_synd_valid) begin
        int s;
        s = int'(loc_synd_slot);
        if (!loc_open[s] || loc_synd_seen[s]) fail_msg($sformatf("locator syndromes for slot %0d out of turn", s));
        if (loc_synd !== synd_store[s]) fail_msg($sformatf("locator syndromes for slot %0d differ from the store", s));
        loc_synd_seen[s] = 1'b1;
      end

      if (loc_res_valid && loc_res_ready) begin
        int s;
        s = int'(loc_res.slot);
        if (s >= FG_SLOTS || !loc_open[s] || !loc_synd_seen[s]) begin
          fail_msg($sformatf("locator result for slot %0d that holds no grant", s));
        end else begin
          check_locator(loc_res);
          if (loc_discard[s]) loc_discarded++;
          if (loc_res.fail) loc_failed++;
          loc_open[s] = 1'b0;
          loc_discard[s] <= 1'b0;
          info[s].busy = 1'b0;
          free_slots.push_back(s);
          loc_answered++;
        end
      end

      if (loc_grant) begin
        int s;
        s = int'(loc_slot);
        if (!loc_req) fail_msg("locator grant without a request");
        if (loc_grant_q != loc_q) fail_msg("locator grant names another queue");
        loc_open[s] = 1'b1;
        loc_synd_seen[s] = 1'b0;
        loc_granted++;
        loc_per_q[int'(loc_q)]++;
        grant_seq.push_back(int'(loc_q));
        grants_per_q[int'(loc_q)]++;
        loc_req <= 1'b0;
        if (loc_on && free_slots.size() > 8) loc_setup();
      end else if (!loc_req && loc_on && free_slots.size() > 8) begin
        loc_setup();
      end

      // Discards of granted slots still bring their results back
      if (loc_discard_pct > 0 && chance(loc_discard_pct)) begin
        int s;
        s = int'($urandom_range(0, FG_SLOTS - 1));
        if (loc_open[s]) loc_discard[s] <= 1'b1;
      end
      loc_res_ready <= chance(ready_pct);
    end
  end

  // Turns inside a queue: a kind of request that was already waiting at the
  // queue's previous grant must win this one.
  int  wait_since [NUM_QUEUES][2];   // 0 decode list, 1 locator; -1 when idle
  int  last_grant [NUM_QUEUES];
  int  last_kind [NUM_QUEUES];
  int  turn_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        wait_since[q] = '{-1, -1};
        last_grant[q] = -1;
        last_kind[q] = -1;
      end
    end else begin
      if (dec_grant || loc_grant) begin
        int q;
        int kind;
        int other;
        q = loc_grant ? int'(loc_grant_q) : int'(dec_grant_q);
        kind = loc_grant ? 1 : 0;
        other = 1 - kind;
        // The other kind must also ask in the grant cycle, which only a request gap can break.
        if (last_grant[q] >= 0 && wait_since[q][other] >= 0 && wait_since[q][other] < last_grant[q] &&
            ((other == 0) ? dec_req[q] : (loc_req && int'(loc_q) == q))) begin
          turn_checks++;
          if (last_kind[q] == kind) fail_msg($sformatf("queue %0d: second grant in a row for the %0s", q,
                                                       (kind == 1) ? "locator" : "decode list"));
        end
        last_grant[q] = cycles;
        last_kind[q] = kind;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        bit asks [2];
        asks[0] = dec_req[q];
        asks[1] = loc_req && int'(loc_q) == q && !(loc_grant && int'(loc_grant_q) == q);
        for (int k = 0; k < 2; k++) begin
          if (!asks[k]) wait_since[q][k] = -1;
          else if (wait_since[q][k] < 0) wait_since[q][k] = cycles;
        end
      end
    end
  end

  // MAILBOX APPLY ORDER
  // A mailbox apply starts on a Chien engine only after the hard decodes
  // granted before it. While a locator run of another queue waits, the
  // apply's queue gets at most its weight in grants at either end of the wait.
  int  eng_grant_cycle [2];
  int  order_checks;
  int  loc_wait_grants;
  int  loc_wait_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_grant_cycle = '{0, 0};
      loc_wait_grants = 0;
    end else begin
      // A member decode is a hard decode too, and a check is an apply on the second port.
      if (dec_grant || mdec_grant) eng_grant_cycle[int'(u_dut.fg_eng)] = cycles;
      if (chk_valid && chk_ready) apl_take_cycle = cycles;
      for (int c = 0; c < 2; c++) begin
        if (u_dut.ch_start[c] && u_dut.ch_apply[c] && u_dut.apl_port_r) begin
          order_checks++;
          for (int e = 0; e < 2; e++) begin
            if (!u_dut.eng_bg_r[e] && !u_dut.eng_loc_r[e] && u_dut.eng_state_r[e] inside {3'd1, 3'd2, 3'd3} &&
                eng_grant_cycle[e] < apl_take_cycle) begin
              fail_msg($sformatf("second-port apply of slot %0d started ahead of the decode granted at cycle %0d",
                                 u_dut.apl_slot_r, eng_grant_cycle[e]));
            end
          end
        end
      end
      if (loc_req && int'(loc_q) != apl_queue) begin
        if ((dec_grant && int'(dec_grant_q) == apl_queue) || (apl_valid[1] && apl_ready[1])) begin
          loc_wait_grants++;
          if (loc_wait_grants > loc_wait_max) loc_wait_max = loc_wait_grants;
        end
      end
      if (loc_grant || !loc_req) loc_wait_grants = 0;
    end
  end

  // GRANT ORDER REFERENCE
  // Written from the rule, not from the arbiter. Each cycle's grant is
  // decided from the request flags of the cycle before. A turn ends when its
  // queue's flag is down in that view or its grants are used up, and the next
  // turn goes to the first flagged queue after it. The cycle in which the turn
  // passes has no grant. After reset the turn has just ended at queue 0.
  // A waiting mailbox apply flags its queue only while the apply stage will
  // be free in the next cycle, which the ports show: a take on either port
  // holds the stage until that apply's last position.
  bit                  order_on;
  bit [NUM_QUEUES-1:0] order_flags_r;
  int                  order_turn;       // -1 between turns
  int                  order_last;
  int                  order_left;
  int                  order_grants;
  int                  order_turns;
  int                  order_gap_ends;   // turns ended by a flag gap with grants left
  int                  order_idle_ends;  // of those, with no queue flagged
  int                  order_wrong;
  int                  order_applies;
  bit                  order_stage_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_stage_busy = 1'b0;
      order_flags_r = '0;
      order_turn = -1;
      order_last = 0;
      order_left = 0;
    end else begin
      bit [NUM_QUEUES-1:0] flags;
      int granted_q;
      bit stage_take;
      bit stage_end;
      bit stage_free_next;
      granted_q = (dec_grant || loc_grant) ? int'(dec_grant_q) : -1;
      if (apl_valid[1] && apl_ready[1]) begin
        granted_q = apl_queue;
        if (order_on) order_applies++;
      end
      if (order_turn >= 0 && (!order_flags_r[order_turn] || order_left == 0)) begin
        if (order_left > 0) order_gap_ends++;
        if (order_left > 0 && order_flags_r == '0) order_idle_ends++;
        order_last = order_turn;
        order_turn = -1;
      end
      if (order_turn < 0) begin
        bit found;
        found = 1'b0;
        if (order_on && granted_q >= 0) begin
          order_wrong++;
          if (order_wrong <= 8) fail_msg($sformatf("grant order: queue %0d granted in the cycle the turn passes on from queue %0d (flags %08b)",
                                                   granted_q, order_last, order_flags_r));
        end
        for (int k = 1; k <= NUM_QUEUES; k++) begin
          int q;
          q = (order_last + k) % NUM_QUEUES;
          if (!found && order_flags_r[q]) begin
            found = 1'b1;
            order_turn = q;
            order_left = (weights[q] == 0) ? 1 : int'(weights[q]);
            order_turns++;
          end
        end
      end else if (granted_q >= 0) begin
        if (order_on && granted_q != order_turn) begin
          order_wrong++;
          if (order_wrong <= 8) fail_msg($sformatf("grant order: queue %0d granted in the turn of queue %0d with %0d left (flags %08b)",
                                                   granted_q, order_turn, order_left, order_flags_r));
        end
        order_left--;
        order_grants++;
      end
      stage_take = (apl_valid[0] && apl_ready[0]) || (apl_valid[1] && apl_ready[1]);
      stage_end = 1'b0;
      for (int p = 0; p < 2; p++) stage_end |= apl_pos_valid[p] && apl_pos_ready[p] && apl_pos_last[p];
      stage_free_next = !stage_take && (!order_stage_busy || stage_end);
      if (stage_take) order_stage_busy = 1'b1;
      else if (stage_end) order_stage_busy = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        flags[q] = dec_req[q] || (loc_req && int'(loc_q) == q) ||
                   (apl_valid[1] && stage_free_next && apl_queue == q);
      end
      order_flags_r = flags;
    end
  end

  // REBUILD CLIENT
  // One member decode or check at a time, as the rebuild sends them. A member
  // decode flips the roots of its error pattern and reads nothing back for a
  // recompute. A discarded slot is answered and left as it was. A check
  // writes nothing and says ok only for a slot whose syndromes are zero.
  typedef enum int {
    XC_IDLE,
    XC_MDEC_ASK,
    XC_MDEC_RUN,
    XC_CHK_ASK,
    XC_CHK_RUN
  } xor_client_e;

  bit                xor_on;
  xor_client_e       xor_state;
  int                xor_slot;
  logic [XNUM_W-1:0] xor_num;
  logic [AXI_DW-1:0] xor_img [SLOT_WORDS];
  int                xor_rc_reads;
  int                mdec_count;
  int                mdec_ok_count;
  int                mdec_fail_count;
  int                mdec_discard_count;
  int                chk_count;
  int                chk_ok_count;

  task automatic xor_setup();
    int s;
    int q;
    mode_t m;
    sect_ctx_t ctx;
    bit member;
    member = chance(60);
    q = int'($urandom_range(0, NUM_QUEUES - 1));
    free_slots.shuffle();
    s = free_slots.pop_front();
    m = pick_mode();
    m.kind = KIND_NORMAL;
    ctx = '0;
    ctx.mode = m;
    ctx.queue = QUEUE_W'(q);
    slot_ctx[s] <= ctx;
    if (member) fill_slot(s, m, chance(25) ? t_of(m.tsel) + int'($urandom_range(1, 3))
                                           : int'($urandom_range(1, t_of(m.tsel))));
    else fill_slot(s, m, chance(50) ? 0 : int'($urandom_range(1, t_of(m.tsel))));
    info[s].busy = 1'b1;
    info[s].queue = q;
    for (int w = 0; w < SLOT_WORDS; w++) xor_img[w] = mem[s][w];
    xor_slot = s;
    xor_num = XNUM_W'($urandom());
    xor_rc_reads = 0;
    if (member) begin
      xor_discard[s] <= chance(20);
      mdec_req <= 1'b1;
      mdec <= '{num: xor_num, queue: QUEUE_W'(q), slot: SLOT_W'(s)};
      xor_state = XC_MDEC_ASK;
    end else begin
      chk_valid <= 1'b1;
      chk <= '{num: xor_num, queue: QUEUE_W'(q), slot: SLOT_W'(s)};
      xor_state = XC_CHK_ASK;
    end
  endtask

  function automatic bit slot_unchanged(int s);
    for (int w = 0; w < SLOT_WORDS; w++) if (mem[s][w] !== xor_img[w]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit slot_zero(int s);
    for (int w = 0; w < SLOT_WORDS; w++) if (mem[s][w] != '0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic xor_end(int s);
    info[s].busy = 1'b0;
    xor_discard[s] <= 1'b0;
    free_slots.push_back(s);
    xor_state = XC_IDLE;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      mdec_req <= 1'b0;
      mdec <= '0;
      mdec_res_ready <= 1'b0;
      chk_valid <= 1'b0;
      chk <= '0;
      chk_res_ready <= 1'b0;
      xor_discard <= '0;
    end else begin
      for (int p = 2; p < NUM_WP; p++) begin
        if (wp_valid[p] && wp_ready[p] && xor_state == XC_MDEC_RUN && int'(wp_req[p].slot) == xor_slot) begin
          xor_rc_reads++;
        end
      end

      if (mdec_grant) begin
        if (xor_state != XC_MDEC_ASK || !mdec_req) fail_msg("member decode grant without a request");
        if (dec_grant_q != mdec.queue) fail_msg("member decode grant names another queue");
        mdec_req <= 1'b0;
        xor_state = XC_MDEC_RUN;
      end
      if (mdec_res_valid && mdec_res_ready) begin
        int s;
        bit exp_ok;
        s = xor_slot;
        exp_ok = !xor_discard[s] && info[s].nerr <= info[s].t;
        if (xor_state != XC_MDEC_RUN) fail_msg("member decode end without a decode");
        if (mdec_res.num !== xor_num) fail_msg($sformatf("member decode end number %0d, sent %0d", mdec_res.num, xor_num));
        if (mdec_res.ok !== exp_ok) begin
          fail_msg($sformatf("member decode of slot %0d t=%0d errors %0d discarded %0b: ok=%0b", s, info[s].t,
                             info[s].nerr, xor_discard[s], mdec_res.ok));
        end
        if (xor_rc_reads != 0) fail_msg($sformatf("member decode of slot %0d read %0d words for a recompute", s, xor_rc_reads));
        if (mdec_res.ok && !slot_zero(s)) fail_msg($sformatf("member decode of slot %0d left errors", s));
        if (!mdec_res.ok && !slot_unchanged(s)) fail_msg($sformatf("failed or discarded member decode of slot %0d wrote the slot", s));
        mdec_count++;
        if (xor_discard[s]) mdec_discard_count++;
        else if (mdec_res.ok) mdec_ok_count++;
        else mdec_fail_count++;
        xor_end(s);
      end

      if (chk_valid && chk_ready) begin
        if (xor_state != XC_CHK_ASK) fail_msg("check taken without a request");
        chk_valid <= 1'b0;
        xor_state = XC_CHK_RUN;
      end
      if (chk_res_valid && chk_res_ready) begin
        int s;
        s = xor_slot;
        if (xor_state != XC_CHK_RUN) fail_msg("check result without a check");
        if (chk_res.num !== xor_num) fail_msg($sformatf("check result number %0d, sent %0d", chk_res.num, xor_num));
        if (chk_res.ok !== (info[s].nerr == 0)) begin
          fail_msg($sformatf("check of slot %0d with %0d errors: ok=%0b", s, info[s].nerr, chk_res.ok));
        end
        if (!slot_unchanged(s)) fail_msg($sformatf("check wrote slot %0d", s));
        chk_count++;
        if (chk_res.ok) chk_ok_count++;
        xor_end(s);
      end

      if (xor_state == XC_IDLE && xor_on && free_slots.size() > 8) xor_setup();
      mdec_res_ready <= chance(ready_pct);
      chk_res_ready <= chance(ready_pct);
    end
  end

  // SEQUENCES
  // The share is written to 0 while background requests wait, then back.
  // The pool registers it, so one grant may follow each write and no more.
  task automatic share_off_writes(int count);
    int late_before;
    late_before = bg_late_grants;
    for (int k = 0; k < count; k++) begin
      int grants_before;
      while (!bg_req) @(posedge clk);
      repeat ($urandom_range(0, 3)) @(posedge clk);
      chase_share <= '0;
      share_offs++;
      grants_before = bg_grants;
      repeat (300) @(posedge clk);
      if (bg_grants - grants_before > 1) fail_msg($sformatf("%0d background grants after a write of 0", bg_grants - grants_before));
      chase_share <= 5'(share_arg);
      repeat (int'($urandom_range(50, 400))) @(posedge clk);
    end
    $display("share written to 0 %0d times: %0d background grants in the first cycle, none later",
             count, bg_late_grants - late_before);
  endtask

  task automatic wait_drain(int limit);
    int start;
    start = cycles;
    while ((answered != granted || produced != granted || bg_out != 0 || apl_state[0] != 0 || apl_state[1] != 0 ||
            loc_answered != loc_granted || loc_req) && cycles - start < limit) begin
      @(posedge clk);
    end
    if (answered != granted) fail_msg($sformatf("%0d grants not answered", granted - answered));
    if (produced != granted) fail_msg($sformatf("%0d sectors never granted", produced - granted));
    if (!bg_on && bg_out != 0) fail_msg($sformatf("%0d background requests not answered", bg_out));
    for (int p = 0; p < 2; p++) if (!apl_on[p] && apl_state[p] != 0) fail_msg($sformatf("apply on port %0d not answered", p));
    if (loc_answered != loc_granted) fail_msg($sformatf("%0d locator runs not answered", loc_granted - loc_answered));
    if (!loc_on && loc_req) fail_msg("locator request never granted");
  endtask

  // Every window of consecutive grants, against the weights.
  task automatic check_fairness(string target);
    int count [NUM_QUEUES];
    int wsum;
    real worst;
    int windows;
    wsum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) if (active_q[q]) wsum += int'(weights[q]);
    worst = 0.0;
    windows = 0;
    if (grant_seq.size() < window) begin
      fail_msg($sformatf("only %0d grants, need %0d", grant_seq.size(), window));
      return;
    end
    foreach (count[q]) count[q] = 0;
    for (int i = 0; i < grant_seq.size(); i++) begin
      count[grant_seq[i]]++;
      if (i >= window) count[grant_seq[i-window]]--;
      if (i >= window - 1) begin
        windows++;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (active_q[q]) begin
            real want;
            real dev;
            want = real'(window) * real'(weights[q]) / real'(wsum);
            dev = (real'(count[q]) - want) / want;
            if (dev < 0.0) dev = -dev;
            if (dev > worst) worst = dev;
          end else if (count[q] != 0) begin
            fail_msg($sformatf("idle queue %0d was granted", q));
          end
        end
      end
    end
    $display("fairness: %0d grants, %0d windows, worst deviation %0.2f%%", grant_seq.size(), windows,
             100.0 * worst);
    $display("TARGET %0s %0.2f%% 5%% %0s", target, 100.0 * worst, (worst <= 0.05) ? "MET" : "MISSED");
    if (worst > 0.05) fail_msg("grant shares outside 5% of the weights");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "mix";
    if (!$value$plusargs("share=%d", share_arg)) share_arg = 4;
    void'($urandom(seed));
    errors = 0;
    res_ok_count = 0;
    res_fail_count = 0;
    res_discard_count = 0;
    res_scrub_count = 0;
    res_bits = 0;
    granted = 0;
    answered = 0;
    produced = 0;
    bg_grants = 0;
    bg_late_grants = 0;
    share_offs = 0;
    bg_results = 0;
    bg_bad_sent = 0;
    bg_bad_seen = 0;
    bg_next = 0;
    bg_root_count = 0;
    bg_ok_seen = 0;
    foreach (tag_set[k]) tag_set[k] = -1;
    apl_on = '{0, 0};
    apl_port_count = '{0, 0};
    apl_ties = 0;
    apl_pair = 1'b0;
    loc_on = 1'b0;
    loc_queues = '1;
    xor_on = 1'b0;
    xor_state = XC_IDLE;
    xor_slot = 0;
    mdec_count = 0;
    mdec_ok_count = 0;
    mdec_fail_count = 0;
    mdec_discard_count = 0;
    chk_count = 0;
    chk_ok_count = 0;
    loc_over_pct = 15;
    loc_discard_pct = 0;
    loc_granted = 0;
    loc_answered = 0;
    loc_failed = 0;
    loc_discarded = 0;
    turn_checks = 0;
    window = WINDOW;
    apl_count = 0;
    apl_ok_count = 0;
    apl_discarded = 0;
    bg_max_out = 4;
    bg_busy_cycles = 0;
    bg_apply_cycles = 0;
    bg_window_cycles = 0;
    bg_scanning = '0;
    apl_chase_like = 1'b0;
    apl_heavy = 1'b0;
    apl_gate = 0;
    apl_queue = 0;
    apl_take_cycle = 0;
    apl_ask_cycle = 0;
    apl_wait_max = 0;
    apl_overtakes = 0;
    apl_grants = 0;
    order_checks = 0;
    loc_wait_max = 0;
    measure = 1'b0;
    produce = 1'b0;
    bg_on = 1'b0;
    active_q = '0;
    ready_pct = 80;
    fail_pct = 20;
    discard_pct = 0;
    gap_pct = 0;
    order_on = 1'b0;
    order_grants = 0;
    order_turns = 0;
    order_gap_ends = 0;
    order_idle_ends = 0;
    order_wrong = 0;
    order_applies = 0;
    depth = 4;
    run_sectors = 0;
    rand_modes = 1'b1;
    fixed_mode = '0;
    watchdog = 3_000_000;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      weights[q] = 8'd1;
      grants_per_q[q] = 0;
      loc_per_q[q] = 0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      info[s] = '{default: 0};
      slot_ctx[s] = '0;
      synd_store[s] = '0;
      for (int w = 0; w < SLOT_WORDS; w++) mem[s][w] = '0;
      loc_open[s] = 1'b0;
      loc_synd_seen[s] = 1'b0;
      if (s < FG_SLOTS) free_slots.push_back(s);
    end
    chase_share = 5'(share_arg);

    // Background sets: correctable patterns, plus one set of random syndromes
    bg_mode = '0;
    bg_mode.sect_1k = 1'b1;
    bg_mode.tsel = TSEL_8;
    slot_ctx[BG_SLOT].mode = bg_mode;
    for (int k = 0; k < NUM_BG_SETS; k++) begin
      ref_clear();
      bg_good[k] = (k != NUM_BG_SETS - 1);
      if (bg_good[k]) begin
        int placed;
        placed = 0;
        bg_set_pos[k].delete();
        while (placed < 1 + k) begin
          int p;
          p = int'($urandom_range(0, code_bits(bg_mode) - 1));
          if (ref_add_error(p) != 0) begin
            bg_set_pos[k].push_back(p);
            placed++;
          end
        end
      end else begin
        for (int i = 0; i < NUM_SYND; i++) ref_set_odd(i, int'($urandom_range(1, 16383)));
      end
      bg_sets[k] = '0;
      for (int i = 0; i < 8; i++) bg_sets[k][i*GF_M+:GF_M] = GF_M'(ref_odd(i));
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test)
      // Four saturating queues weighted 4:2:1:1
      "fair": begin
        int round_grants;
        int run_grants;
        weights[0] = 8'd4;
        weights[1] = 8'd2;
        active_q = 8'b0000_1111;
        fail_pct = 70;
        ready_pct = 90;
        depth = 8;
        rand_modes = 1'b0;
        fixed_mode.tsel = TSEL_8;

        // The run is counted in rounds, one turn of every queue, so each
        // queue gets the same number of turns whatever the weights.
        round_grants = 0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (active_q[q]) round_grants += (weights[q] == 0) ? 1 : int'(weights[q]);
        end
        run_grants = FAIR_ROUNDS * round_grants;
        $display("fair: %0d rounds of %0d grants", FAIR_ROUNDS, round_grants);

        produce = 1'b1;
        while (granted < run_grants) @(posedge clk);
        produce = 1'b0;
        wait_drain(200_000);
        check_fairness("pool_fairness_4211");
      end
      // Background under foreground load, then alone. Chase-port applies run
      // beside the candidates, and in bgapply they are long enough to fill
      // the share on their own.
      "bgcap", "bgapply": begin
        real used;
        real cap;
        real slack;
        int phase;
        int expected;
        active_q = 8'b0000_1111;
        fail_pct = 0;
        ready_pct = 100;
        depth = 6;
        rand_modes = 1'b0;
        fixed_mode.sect_1k = 1'b0;
        fixed_mode.tsel = TSEL_8;
        produce = 1'b1;
        bg_on = 1'b1;
        apl_on[0] = 1'b1;
        apl_chase_like = 1'b1;
        apl_heavy = (test == "bgapply");
        phase = 60_000;
        repeat (2000) @(posedge clk);
        measure = 1'b1;
        begin
          int apl_start_count;
          apl_start_count = apl_count;
          repeat (phase) @(posedge clk);
          apl_start_count = apl_count - apl_start_count;
          measure = 1'b0;
          used = real'(bg_busy_cycles) / (2.0 * real'(bg_window_cycles));
          cap = real'(chase_share) / 16.0;
          slack = real'(u_dut.CREDIT_MAX) / 16.0 / (2.0 * real'(bg_window_cycles));
          expected = int'(cap * 2.0 * real'(phase) / real'(scan_len(bg_mode)));
          $display("background under load: %0d busy cycles of %0d, %0d of them in %0d Chase applies, %0.2f%% of the engines, %0d results (%0d at the cap)",
                   bg_busy_cycles, 2 * bg_window_cycles, bg_apply_cycles, apl_start_count, 100.0 * used, bg_results,
                   expected);
          $display("TARGET pool_bg_share_loaded %0.2f%% %0.2f%% %0s", 100.0 * used, 100.0 * cap,
                   (used <= cap + slack) ? "MET" : "MISSED");
          if (used > cap + slack) fail_msg("background above its share under foreground load");
          // Applies are cheaper than scans, so in bgapply they take all the
          // credit. Chase itself never has both waiting.
          if (!apl_heavy && bg_results < expected / 2) fail_msg("background starved under foreground load");
          if (apl_heavy && apl_start_count < int'(cap * 2.0 * real'(phase) / real'(T_MAX + L_MAX + 1)) / 2) begin
            fail_msg("Chase applies starved under foreground load");
          end
          if (apl_start_count == 0 || bg_apply_cycles == 0) fail_msg("no Chase apply ran under foreground load");
          if (u_dut.fg_waiting !== 1'b1) fail_msg("foreground load did not keep a request waiting");
        end
        apl_on[0] = 1'b0;
        produce = 1'b0;
        wait_drain(100_000);
        bg_busy_cycles = 0;
        bg_window_cycles = 0;
        measure = 1'b1;
        repeat (20_000) @(posedge clk);
        measure = 1'b0;
        used = real'(bg_busy_cycles) / (2.0 * real'(bg_window_cycles));
        $display("background alone: %0.2f%% of the engines", 100.0 * used);
        if (used < 0.6) fail_msg("background alone did not get the engines");
        share_off_writes(40);
        bg_on = 1'b0;
        wait_drain(20_000);
        if (bg_bad_seen != bg_bad_sent) fail_msg($sformatf("%0d background failures for %0d bad sets", bg_bad_seen, bg_bad_sent));
      end
      // Background alone, then foreground arriving behind a waiting locator
      "handover": begin
        int fg_start;
        int delay;
        active_q = 8'b0000_1111;
        fail_pct = 0;
        ready_pct = 100;
        depth = 6;
        rand_modes = 1'b0;
        fixed_mode.sect_1k = 1'b1;
        fixed_mode.tsel = TSEL_72;
        bg_on = 1'b1;
        repeat (3000) @(posedge clk);
        list_starts.delete();
        produce = 1'b1;
        while (granted == 0) @(posedge clk);
        fg_start = cycles;
        repeat (4 * scan_len(bg_mode)) @(posedge clk);
        delay = (list_starts.size() > 0) ? list_starts[0] - fg_start : -1;
        $display("handover: first background scan %0d cycles after the first foreground grant", delay);

        // The locator waiting at the switch was granted with no foreground
        // waiting, so the share does not apply to it and its scan takes the
        // next free Chien engine, which frees within one scan.
        if (delay < 0 || delay > scan_len(bg_mode) + 16) begin
          fail_msg("background locator granted while idle was held back by the share");
        end
        produce = 1'b0;
        bg_on = 1'b0;
        wait_drain(200_000);
        if (bg_bad_seen != bg_bad_sent) fail_msg($sformatf("%0d background failures for %0d bad sets", bg_bad_seen, bg_bad_sent));
      end
      // Chase off: no background grant, with and without foreground load
      "off": begin
        chase_share <= '0;
        active_q = 8'b1010_0101;
        produce = 1'b1;
        bg_on = 1'b1;
        run_sectors = 200;
        while (produced < run_sectors) @(posedge clk);
        wait_drain(400_000);
        repeat (5000) @(posedge clk);
        if (bg_grants != 0) fail_msg("background granted with the share at zero");
        share_arg = 4;
        chase_share <= 5'(share_arg);
        share_off_writes(40);
        bg_on = 1'b0;
        wait_drain(100_000);
      end
      // Throughput at t = 40, 1 KiB, 1..40 errors
      "thru": begin
        int start_cycle;
        int start_answered;
        real rate;
        active_q = '1;
        fail_pct = 0;
        ready_pct = 100;
        depth = 4;
        rand_modes = 1'b0;
        fixed_mode.sect_1k = 1'b1;
        fixed_mode.tsel = TSEL_40;
        produce = 1'b1;
        repeat (3000) @(posedge clk);
        start_cycle = cycles;
        start_answered = answered;
        repeat (30_000) @(posedge clk);
        rate = 1000.0 * real'(answered - start_answered) / real'(cycles - start_cycle);
        $display("TARGET pool_sectors_per_1000_cycles_t40 %0.2f 6.5 %0s", rate, (rate >= 6.5) ? "MET" : "MISSED");
        produce = 1'b0;
        wait_drain(100_000);
      end
      // Apply alone, then under foreground and background load
      "apply": begin
        int target;
        fail_pct = 30;
        ready_pct = 70;
        apl_on[0] = 1'b1;
        target = 60;
        while (apl_count < target) @(posedge clk);
        active_q = 8'b0011_0011;
        produce = 1'b1;
        bg_on = 1'b1;
        run_sectors = 200;
        while (produced < run_sectors || apl_count < 2 * target) @(posedge clk);
        apl_on[0] = 1'b0;
        bg_on = 1'b0;
        wait_drain(400_000);
        $display("apply: %0d applied, %0d recomputed to zero, %0d on discarded slots", apl_count, apl_ok_count,
                 apl_discarded);
        if (apl_ok_count == 0 || apl_ok_count == apl_count || apl_discarded == 0) fail_msg("apply outcomes not covered");
        if (bg_bad_seen != bg_bad_sent) fail_msg($sformatf("%0d background failures for %0d bad sets", bg_bad_seen, bg_bad_sent));
      end
      // Locator runs among hard decodes, background work and discards
      "loc": begin
        active_q = 8'b0110_1011;
        for (int q = 0; q < NUM_QUEUES; q++) weights[q] = 8'($urandom_range(1, 4));
        discard_pct = 2;
        ready_pct = 60;
        run_sectors = 300;
        loc_discard_pct = 20;
        loc_over_pct = 20;
        produce = 1'b1;
        bg_on = 1'b1;
        loc_on = 1'b1;
        while (produced < run_sectors || loc_answered < 300) @(posedge clk);
        loc_on = 1'b0;
        bg_on = 1'b0;
        wait_drain(600_000);
        if (loc_failed == 0 || loc_discarded == 0 || loc_failed == loc_answered ||
            loc_discarded == loc_answered) fail_msg("locator outcomes not covered");
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (loc_per_q[q] == 0) fail_msg($sformatf("no locator run granted for queue %0d", q));
        end
        if (bg_bad_seen != bg_bad_sent) fail_msg($sformatf("%0d background failures for %0d bad sets", bg_bad_seen, bg_bad_sent));
      end
      // Grant order cycle by cycle against the reference, saturating decode
      // lists weighted 4:2:1:1 with one-cycle request gaps, with and without
      // locator runs
      "order", "orderloc": begin
        weights[0] = 8'd4;
        weights[1] = 8'd2;
        active_q = 8'b0000_1111;
        loc_queues = 8'b0000_1111;
        loc_over_pct = 0;
        fail_pct = 70;
        ready_pct = 90;
        depth = 8;
        rand_modes = 1'b0;
        fixed_mode.tsel = TSEL_8;
        gap_pct = 2;
        order_on = 1'b1;
        produce = 1'b1;
        loc_on = (test == "orderloc");
        while (granted + loc_granted < 3000) @(posedge clk);
        produce = 1'b0;
        loc_on = 1'b0;
        gap_pct = 0;
        wait_drain(200_000);
        order_on = 1'b0;
        $display("grant order: %0d grants in %0d turns, %0d turns ended by a gap with grants left (%0d with no queue flagged), %0d out of order",
                 order_grants, order_turns, order_gap_ends, order_idle_ends, order_wrong);
        if (order_grants < 3000) fail_msg($sformatf("only %0d grants checked for order", order_grants));
        if (order_gap_ends < 50 || (test == "order" && order_idle_ends < 10)) fail_msg("request gaps inside turns not covered");
        if (test == "orderloc" && loc_granted < 200) fail_msg($sformatf("only %0d locator runs", loc_granted));
      end
      // Grant order with mailbox applies of queue 1 (weight 2), which has no
      // decode list, beside Chase applies and three saturating decode lists.
      // Each apply grant drops its queue's flag at once, so the turn passes
      // in the next cycle with a grant left.
      "orderapl": begin
        weights[0] = 8'd4;
        weights[1] = 8'd2;
        active_q = 8'b0000_1101;
        fail_pct = 70;
        ready_pct = 90;
        depth = 8;
        rand_modes = 1'b0;
        fixed_mode.tsel = TSEL_8;
        apl_queue = 1;
        order_on = 1'b1;
        produce = 1'b1;
        apl_on = '{1, 1};
        while (granted + apl_grants < 3000) @(posedge clk);
        produce = 1'b0;
        apl_on = '{0, 0};
        wait_drain(200_000);
        order_on = 1'b0;
        $display("grant order: %0d grants in %0d turns, %0d mailbox applies, %0d turns ended by a gap with grants left, %0d out of order",
                 order_grants, order_turns, order_applies, order_gap_ends, order_wrong);
        if (order_grants < 3000) fail_msg($sformatf("only %0d grants checked for order", order_grants));
        if (order_applies < 100) fail_msg($sformatf("only %0d mailbox applies checked for order", order_applies));
        if (apl_port_count[0] == 0) fail_msg("no Chase apply ran beside the mailbox applies");
      end
      // Locator runs and saturating decode lists weighted 4:2:1:1
      "locfair": begin
        weights[0] = 8'd4;
        weights[1] = 8'd2;
        active_q = 8'b0000_1111;
        loc_queues = 8'b0000_1111;
        loc_over_pct = 0;
        fail_pct = 70;
        ready_pct = 90;
        depth = 8;
        rand_modes = 1'b0;
        fixed_mode.tsel = TSEL_8;
        window = 1024;
        produce = 1'b1;
        loc_on = 1'b1;
        while (granted + loc_granted < 4 * window) @(posedge clk);
        produce = 1'b0;
        loc_on = 1'b0;
        wait_drain(200_000);
        check_fairness("pool_fairness_4211_locator");
        if (loc_granted < window / 4) fail_msg($sformatf("only %0d locator runs", loc_granted));
        if (turn_checks < window / 4) fail_msg($sformatf("only %0d grants met both kinds waiting", turn_checks));
      end
      // Mailbox applies of queue 3 among locator runs and saturating decode lists
      "aplfair": begin
        weights[0] = 8'd2;
        weights[1] = 8'd2;
        weights[2] = 8'd2;
        weights[3] = 8'd1;
        active_q = 8'b0000_1111;
        loc_queues = 8'b0000_0111;
        loc_over_pct = 0;
        fail_pct = 70;
        ready_pct = 90;
        depth = 8;
        rand_modes = 1'b0;
        fixed_mode.tsel = TSEL_8;
        window = 1024;
        apl_queue = 3;
        produce = 1'b1;
        loc_on = 1'b1;
        apl_on[1] = 1'b1;
        while (granted + loc_granted + apl_grants < 4 * window) @(posedge clk);
        produce = 1'b0;
        loc_on = 1'b0;
        apl_on[1] = 1'b0;
        wait_drain(200_000);
        check_fairness("pool_fairness_apply");
        $display("mailbox applies: %0d granted, %0d order checks, at most %0d grants of queue %0d in one locator wait",
                 apl_grants, order_checks, loc_wait_max, apl_queue);
        $display("TARGET pool_apply_grants_per_locator_wait %0d %0d %0s", loc_wait_max, 2 * int'(weights[apl_queue]),
                 (loc_wait_max <= 2 * int'(weights[apl_queue])) ? "MET" : "MISSED");
        if (loc_wait_max > 2 * int'(weights[apl_queue])) fail_msg("mailbox apply queue overtook a waiting locator run");
        if (apl_grants < window / 16) fail_msg($sformatf("only %0d mailbox applies", apl_grants));
        if (order_checks < apl_grants / 2) fail_msg($sformatf("only %0d order checks", order_checks));
      end
      // Mailbox applies while long Chase applies wait for share credit under
      // foreground load. A mailbox apply waits for its queue's turn and for
      // the apply running in the stage, never for a Chase apply's credit.
      "aplwait": begin
        int chase_start;
        int bound;
        active_q = 8'b0000_1111;
        fail_pct = 0;
        ready_pct = 100;
        depth = 6;
        rand_modes = 1'b0;
        fixed_mode.sect_1k = 1'b0;
        fixed_mode.tsel = TSEL_8;
        apl_queue = 1;
        apl_chase_like = 1'b1;
        apl_heavy = 1'b1;
        produce = 1'b1;
        repeat (2000) @(posedge clk);
        chase_start = apl_port_count[0];
        apl_on = '{1, 1};
        while (apl_port_count[1] < 60) @(posedge clk);
        apl_on = '{0, 0};
        produce = 1'b0;
        wait_drain(200_000);
        // Two applies ahead of it, each at most t + L + 1 cycles at t = 72,
        // a Chien search that holds the front end they need, and its
        // queue's turn among four.
        bound = 2 * (T_MAX + L_MAX + 1) + scan_len(fixed_mode) + 100;
        $display("mailbox applies beside waiting Chase applies: %0d mailbox, %0d Chase, %0d taken while a Chase apply waited, longest wait %0d cycles (bound %0d)",
                 apl_port_count[1], apl_port_count[0] - chase_start, apl_overtakes, apl_wait_max, bound);
        if (apl_wait_max > bound) fail_msg("mailbox apply waited behind a Chase apply without credit");
        if (apl_overtakes < 10) fail_msg($sformatf("only %0d mailbox applies met a waiting Chase apply", apl_overtakes));
        if (apl_port_count[0] - chase_start < 5) fail_msg("Chase applies starved");
      end
      // Both apply ports at once, alone and under foreground and background load
      "apply2": begin
        fail_pct = 30;
        ready_pct = 70;
        apl_on = '{1, 1};
        apl_pair = 1'b1;
        while (apl_count < 80) @(posedge clk);
        apl_pair = 1'b0;
        active_q = 8'b1100_0011;
        produce = 1'b1;
        bg_on = 1'b1;
        loc_on = 1'b1;
        run_sectors = 200;
        while (produced < run_sectors || apl_count < 200) @(posedge clk);
        apl_on = '{0, 0};
        bg_on = 1'b0;
        loc_on = 1'b0;
        wait_drain(400_000);
        $display("apply: %0d applied, %0d recomputed to zero, %0d on discarded slots", apl_count, apl_ok_count,
                 apl_discarded);
        if (apl_ok_count == 0 || apl_ok_count == apl_count || apl_discarded == 0) fail_msg("apply outcomes not covered");
        if (apl_port_count[0] < 50 || apl_port_count[1] < 50 || apl_ties < 20) fail_msg("apply ports not both busy");
        if (bg_bad_seen != bg_bad_sent) fail_msg($sformatf("%0d background failures for %0d bad sets", bg_bad_seen, bg_bad_sent));
      end
      // Member decodes and checks among hard decodes, locator runs and mailbox applies
      "xor": begin
        active_q = 8'b1011_0111;
        for (int q = 0; q < NUM_QUEUES; q++) weights[q] = 8'($urandom_range(1, 4));
        discard_pct = 2;
        ready_pct = 60;
        run_sectors = 200;
        produce = 1'b1;
        bg_on = 1'b1;
        loc_on = 1'b1;
        apl_on[1] = 1'b1;
        xor_on = 1'b1;
        while (produced < run_sectors || mdec_count + chk_count < 150) @(posedge clk);
        xor_on = 1'b0;
        loc_on = 1'b0;
        bg_on = 1'b0;
        apl_on[1] = 1'b0;
        while (xor_state != XC_IDLE && cycles < watchdog) @(posedge clk);
        wait_drain(600_000);
        $display("rebuild: %0d member decodes (%0d ok, %0d failed, %0d discarded), %0d checks (%0d ok)",
                 mdec_count, mdec_ok_count, mdec_fail_count, mdec_discard_count, chk_count, chk_ok_count);
        if (mdec_ok_count == 0 || mdec_fail_count == 0 || mdec_discard_count == 0 || chk_ok_count == 0
            || chk_ok_count == chk_count) fail_msg("rebuild outcomes not covered");
        if (apl_port_count[1] == 0) fail_msg("no mailbox apply beside the checks");
        if (bg_bad_seen != bg_bad_sent) fail_msg($sformatf("%0d background failures for %0d bad sets", bg_bad_seen, bg_bad_sent));
      end
      // Background against a waiting locator run and no decode lists
      "bgloc": begin
        real used;
        real cap;
        real slack;
        int phase;
        int expected;
        ready_pct = 100;
        loc_over_pct = 0;
        rand_modes = 1'b0;
        fixed_mode.sect_1k = 1'b0;
        fixed_mode.tsel = TSEL_8;
        loc_on = 1'b1;
        bg_on = 1'b1;
        phase = 60_000;
        repeat (2000) @(posedge clk);
        measure = 1'b1;
        repeat (phase) @(posedge clk);
        measure = 1'b0;
        used = real'(bg_busy_cycles) / (2.0 * real'(bg_window_cycles));
        cap = real'(chase_share) / 16.0;
        slack = real'(u_dut.CREDIT_MAX) / 16.0 / (2.0 * real'(bg_window_cycles));
        expected = int'(cap * 2.0 * real'(phase) / real'(scan_len(bg_mode)));
        $display("background beside locator runs: %0d busy cycles of %0d, %0.2f%% of the engines, %0d results (%0d at the cap), %0d locator runs",
                 bg_busy_cycles, 2 * bg_window_cycles, 100.0 * used, bg_results, expected, loc_answered);
        $display("TARGET pool_bg_share_locator %0.2f%% %0.2f%% %0s", 100.0 * used, 100.0 * cap,
                 (used <= cap + slack) ? "MET" : "MISSED");
        if (used > cap + slack) fail_msg("background above its share while a locator run waits");
        if (bg_results < expected / 2) fail_msg("background starved beside locator runs");
        if (u_dut.fg_waiting !== 1'b1) fail_msg("locator runs did not keep a request waiting");
        loc_on = 1'b0;
        bg_on = 1'b0;
        wait_drain(100_000);
        if (bg_bad_seen != bg_bad_sent) fail_msg($sformatf("%0d background failures for %0d bad sets", bg_bad_seen, bg_bad_sent));
      end
      // Random modes, errors, discards, backpressure and background traffic
      default: begin
        active_q = '1;
        for (int q = 0; q < NUM_QUEUES; q++) weights[q] = 8'($urandom_range(0, 5));
        discard_pct = 2;
        ready_pct = 60;
        run_sectors = 400;
        produce = 1'b1;
        bg_on = 1'b1;
        apl_on[0] = 1'b1;
        while (produced < run_sectors) @(posedge clk);
        bg_on = 1'b0;
        apl_on[0] = 1'b0;
        wait_drain(600_000);
        if (bg_bad_seen != bg_bad_sent) fail_msg($sformatf("%0d background failures for %0d bad sets", bg_bad_seen, bg_bad_sent));
      end
    endcase

    repeat (10) @(posedge clk);
    $display("test %s: %0d granted, %0d answered, background %0d granted, %0d answered, %0d cycles",
             test, granted, answered, bg_grants, bg_results, cycles);
    $display("background: %0d ok results, %0d roots; applies: %0d", bg_ok_seen, bg_root_count, apl_count);
    if (bg_grants > 0 && bg_ok_seen == 0 && chase_share != '0) fail_msg("no background result said ok");
    $display("results: %0d ok (%0d bits), %0d failed, %0d discarded, %0d scrub", res_ok_count, res_bits,
             res_fail_count, res_discard_count, res_scrub_count);
    for (int q = 0; q < NUM_QUEUES; q++) $display("  queue %0d: %0d grants", q, grants_per_q[q]);
    $display("locator runs: %0d granted, %0d answered, %0d failed, %0d discarded, %0d turn checks", loc_granted,
             loc_answered, loc_failed, loc_discarded, turn_checks);
    $display("applies by port: %0d, %0d, %0d ties", apl_port_count[0], apl_port_count[1], apl_ties);
    if (errors == 0 && answered + loc_answered + apl_count > 0) $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) $fatal(1, "watchdog: no finish after %0d cycles", watchdog);
  end

endmodule
