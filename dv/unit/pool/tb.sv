// Decoder pool with rcv-like requesters, a syndrome store, a slot buffer, a background requester and an apply client.
module tb;
  import ilc_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function int ref_add_error(input int pos);
  import "DPI-C" function void ref_set_odd(input int i, input int value);
  import "DPI-C" function int ref_odd(input int i);

  localparam int NUM_WP = 4;
  localparam int BG_SLOT = NUM_SLOTS - 1;
  localparam int FG_SLOTS = NUM_SLOTS - 1;
  localparam int NUM_BG_SETS = 8;
  localparam int WINDOW = 4096;
  localparam int LANES = 32;

  // DUT SIGNALS
  logic                       clk;
  logic                       rst_n;
  logic [NUM_QUEUES-1:0][7:0] weights;
  logic [4:0]                 chase_share;
  sect_ctx_t                  slot_ctx [NUM_SLOTS];
  logic [NUM_SLOTS-1:0]       discard;
  logic [NUM_SLOTS-1:0]       apl_discard;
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
  logic                       apply_valid;
  logic                       apply_ready;
  logic [SLOT_W-1:0]          apply_slot;
  logic                       apply_pos_valid;
  logic                       apply_pos_ready;
  logic [POS_W-1:0]           apply_pos;
  logic                       apply_pos_last;
  logic                       apply_res_valid;
  logic                       apply_res_ready;
  dec_res_t                   apply_res;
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

  ilc_pool u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_weights       (weights),
    .i_chase_share   (chase_share),
    .i_slot_ctx      (slot_ctx),
    .i_discard       (discard | apl_discard),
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
    .i_apply_valid     (apply_valid),
    .o_apply_ready     (apply_ready),
    .i_apply_slot      (apply_slot),
    .i_apply_pos_valid (apply_pos_valid),
    .o_apply_pos_ready (apply_pos_ready),
    .i_apply_pos       (apply_pos),
    .i_apply_pos_last  (apply_pos_last),
    .o_apply_res_valid (apply_res_valid),
    .i_apply_res_ready (apply_res_ready),
    .o_apply_res       (apply_res),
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
  bit          produce;
  bit          bg_on;
  bit [NUM_QUEUES-1:0] active_q;
  bit          rand_modes;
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
      for (int q = 0; q < NUM_QUEUES; q++) begin
        dec_req[q] <= (qlist[q].size() > 0);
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
  int                   bg_results;
  int                   bg_bad_sent;
  int                   bg_bad_seen;
  int                   bg_seen_grant;
  mode_t                bg_mode;
  bit [1:0]             bg_scanning;
  longint               bg_busy_cycles;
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
    if (!rst_n) begin
      bg_req <= 1'b0;
      bg_tag <= '0;
      bg_out = 0;
    end else begin
      if (bg_grant) begin
        int tag;
        tag = int'(bg_tag);
        if (!bg_req) fail_msg("background grant without a request");
        if (chase_share == '0) fail_msg("background grant with the share at zero");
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
    end
  end

  // APPLY CLIENT
  // Takes a free slot out of the foreground pool, fills it with an error
  // pattern and applies the pattern, sometimes with one position missing or
  // one too many. Discards on the slot must not change the answer.
  bit                apply_on;
  int                apl_state;      // 0 idle, 1 request, 2 positions, 3 result
  int                apl_slot;
  int                apl_list [$];
  int                apl_idx;
  int                apl_count;
  int                apl_ok_count;
  int                apl_discarded;
  logic [AXI_DW-1:0] apl_image [SLOT_WORDS];

  task automatic apply_setup();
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
    n = code_bits(m);
    nerr = int'($urandom_range(1, t_of(m.tsel) + 6));
    ctx = '0;
    ctx.mode = m;
    slot_ctx[s] <= ctx;
    fill_slot(s, m, nerr);
    info[s].busy = 1'b1;
    apl_list = slot_pos[s];
    apl_list.shuffle();
    variant = int'($urandom_range(0, 9));
    if (variant == 0 && apl_list.size() > 1) begin
      void'(apl_list.pop_back());
    end else if (variant == 1) begin
      int p;
      do p = int'($urandom_range(0, n - 1)); while (p inside {apl_list});
      apl_list.push_back(p);
      apl_list.shuffle();
    end
    for (int w = 0; w < SLOT_WORDS; w++) apl_image[w] = mem[s][w];
    foreach (apl_list[k]) begin
      int b;
      b = (n - 1 - apl_list[k]) / 8;
      apl_image[b / 16][8 * (b % 16) + (apl_list[k] % 8)] ^= 1'b1;
    end
    apl_slot = s;
    apl_idx = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
      apply_pos_valid <= 1'b0;
      apply_pos_last <= 1'b0;
      apply_res_ready <= 1'b0;
      apl_discard <= '0;
      apl_state = 0;
    end else begin
      apply_res_ready <= chance(ready_pct);
      if (apply_res_valid && apply_res_ready) begin
        if (apl_state != 3) begin
          fail_msg("apply result with no apply waiting");
        end else begin
          bit want_ok;
          want_ok = 1'b1;
          for (int w = 0; w < SLOT_WORDS; w++) begin
            if (apl_image[w] != '0) want_ok = 1'b0;
            if (mem[apl_slot][w] != apl_image[w]) begin
              fail_msg($sformatf("apply slot %0d word %0d: %032h, expected %032h", apl_slot, w,
                                 mem[apl_slot][w], apl_image[w]));
              break;
            end
          end
          if (int'(apply_res.slot) != apl_slot || apply_res.ok !== want_ok ||
              int'(apply_res.bits) != apl_list.size()) begin
            fail_msg($sformatf("apply result slot %0d ok %0b bits %0d, expected slot %0d ok %0b bits %0d",
                               apply_res.slot, apply_res.ok, apply_res.bits, apl_slot, want_ok, apl_list.size()));
          end
          apl_count++;
          if (apply_res.ok) apl_ok_count++;
          if (apl_discard[apl_slot]) apl_discarded++;
          apl_discard[apl_slot] <= 1'b0;
          info[apl_slot].busy = 1'b0;
          free_slots.push_back(apl_slot);
          apl_state = 0;
        end
      end
      case (apl_state)
        0: begin
          if (apply_on && free_slots.size() > 8) begin
            apply_setup();
            apply_valid <= 1'b1;
            apply_slot <= SLOT_W'(apl_slot);
            apl_state = 1;
          end
        end
        1: begin
          if (apply_valid && apply_ready) begin
            apply_valid <= 1'b0;
            apl_state = 2;
            if (chance(25)) apl_discard[apl_slot] <= 1'b1;
          end
        end
        default: ;
      endcase
      if (apl_state == 2) begin
        if (apply_pos_valid && apply_pos_ready) begin
          apl_idx++;
          if (apply_pos_last) apl_state = 3;
        end
        if (apl_state == 2 && !(apply_pos_valid && !apply_pos_ready)) begin
          apply_pos_valid <= chance(ready_pct);
          apply_pos <= POS_W'(apl_list[apl_idx]);
          apply_pos_last <= (apl_idx == apl_list.size() - 1);
        end else if (apl_state == 3) begin
          apply_pos_valid <= 1'b0;
        end
      end
    end
  end

  // SEQUENCES
  task automatic wait_drain(int limit);
    int start;
    start = cycles;
    while ((answered != granted || produced != granted || bg_out != 0 || apl_state != 0) && cycles - start < limit) begin
      @(posedge clk);
    end
    if (answered != granted) fail_msg($sformatf("%0d grants not answered", granted - answered));
    if (produced != granted) fail_msg($sformatf("%0d sectors never granted", produced - granted));
    if (!bg_on && bg_out != 0) fail_msg($sformatf("%0d background requests not answered", bg_out));
    if (!apply_on && apl_state != 0) fail_msg("apply not answered");
  endtask

  // Every window of WINDOW consecutive grants, against the weights.
  task automatic check_fairness();
    int count [NUM_QUEUES];
    int wsum;
    real worst;
    int windows;
    wsum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) if (active_q[q]) wsum += int'(weights[q]);
    worst = 0.0;
    windows = 0;
    if (grant_seq.size() < WINDOW) begin
      fail_msg($sformatf("only %0d grants, need %0d", grant_seq.size(), WINDOW));
      return;
    end
    foreach (count[q]) count[q] = 0;
    for (int i = 0; i < grant_seq.size(); i++) begin
      count[grant_seq[i]]++;
      if (i >= WINDOW) count[grant_seq[i-WINDOW]]--;
      if (i >= WINDOW - 1) begin
        windows++;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (active_q[q]) begin
            real want;
            real dev;
            want = real'(WINDOW) * real'(weights[q]) / real'(wsum);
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
    $display("TARGET pool_fairness_4211 %0.2f%% 5%% %0s", 100.0 * worst, (worst <= 0.05) ? "MET" : "MISSED");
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
    bg_results = 0;
    bg_bad_sent = 0;
    bg_bad_seen = 0;
    bg_next = 0;
    bg_root_count = 0;
    bg_ok_seen = 0;
    foreach (tag_set[k]) tag_set[k] = -1;
    apply_on = 1'b0;
    apl_count = 0;
    apl_ok_count = 0;
    apl_discarded = 0;
    bg_max_out = 4;
    bg_busy_cycles = 0;
    bg_window_cycles = 0;
    bg_scanning = '0;
    measure = 1'b0;
    produce = 1'b0;
    bg_on = 1'b0;
    active_q = '0;
    ready_pct = 80;
    fail_pct = 20;
    discard_pct = 0;
    depth = 4;
    run_sectors = 0;
    rand_modes = 1'b1;
    fixed_mode = '0;
    watchdog = 3_000_000;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      weights[q] = 8'd1;
      grants_per_q[q] = 0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      info[s] = '{default: 0};
      slot_ctx[s] = '0;
      synd_store[s] = '0;
      for (int w = 0; w < SLOT_WORDS; w++) mem[s][w] = '0;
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
        weights[0] = 8'd4;
        weights[1] = 8'd2;
        active_q = 8'b0000_1111;
        fail_pct = 70;
        ready_pct = 90;
        depth = 8;
        rand_modes = 1'b0;
        fixed_mode.tsel = TSEL_8;
        produce = 1'b1;
        while (granted < 3 * WINDOW + WINDOW / 2) @(posedge clk);
        produce = 1'b0;
        wait_drain(200_000);
        check_fairness();
      end
      // Background under foreground load, then alone
      "bgcap": begin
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
        phase = 60_000;
        repeat (2000) @(posedge clk);
        measure = 1'b1;
        repeat (phase) @(posedge clk);
        measure = 1'b0;
        used = real'(bg_busy_cycles) / (2.0 * real'(bg_window_cycles));
        cap = real'(chase_share) / 16.0;
        slack = real'(u_dut.CREDIT_MAX) / 16.0 / (2.0 * real'(bg_window_cycles));
        expected = int'(cap * 2.0 * real'(phase) / real'(scan_len(bg_mode)));
        $display("background under load: %0d busy cycles of %0d, %0.2f%% of the engines, %0d results (%0d at the cap)",
                 bg_busy_cycles, 2 * bg_window_cycles, 100.0 * used, bg_results, expected);
        $display("TARGET pool_bg_share_loaded %0.2f%% %0.2f%% %0s", 100.0 * used, 100.0 * cap,
                 (used <= cap + slack) ? "MET" : "MISSED");
        if (used > cap + slack) fail_msg("background above its share under foreground load");
        if (bg_results < expected / 2) fail_msg("background starved under foreground load");
        if (u_dut.fg_waiting !== 1'b1) fail_msg("foreground load did not keep a request waiting");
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
        chase_share = '0;
        active_q = 8'b1010_0101;
        produce = 1'b1;
        bg_on = 1'b1;
        run_sectors = 200;
        while (produced < run_sectors) @(posedge clk);
        wait_drain(400_000);
        repeat (5000) @(posedge clk);
        if (bg_grants != 0) fail_msg("background granted with the share at zero");
        bg_on = 1'b0;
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
        apply_on = 1'b1;
        target = 60;
        while (apl_count < target) @(posedge clk);
        active_q = 8'b0011_0011;
        produce = 1'b1;
        bg_on = 1'b1;
        run_sectors = 200;
        while (produced < run_sectors || apl_count < 2 * target) @(posedge clk);
        apply_on = 1'b0;
        bg_on = 1'b0;
        wait_drain(400_000);
        $display("apply: %0d applied, %0d recomputed to zero, %0d on discarded slots", apl_count, apl_ok_count,
                 apl_discarded);
        if (apl_ok_count == 0 || apl_ok_count == apl_count || apl_discarded == 0) fail_msg("apply outcomes not covered");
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
        apply_on = 1'b1;
        while (produced < run_sectors) @(posedge clk);
        bg_on = 1'b0;
        apply_on = 1'b0;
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
    if (errors == 0 && answered > 0) $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) $fatal(1, "watchdog: no finish after %0d cycles", watchdog);
  end

endmodule
