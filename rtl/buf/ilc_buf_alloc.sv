// Slot allocator and slot table of the buffer.
module ilc_buf_alloc
  import ilc_pkg::*;
#(
  parameter int NUM_FREE = 6
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic [NUM_QUEUES-1:0][5:0]        i_shared_cap,
  input  logic [4:0]                        i_die_rcv_cap,
  input  logic [NUM_CHAN-1:0]               i_alloc_req,
  input  sect_ctx_t                         i_alloc_ctx [NUM_CHAN],
  output logic [NUM_CHAN-1:0]               o_alloc_ack,
  output logic [NUM_CHAN-1:0]               o_alloc_ok,
  output logic [SLOT_W-1:0]                 o_alloc_slot [NUM_CHAN],
  input  logic [NUM_FREE-1:0]               i_free_valid,
  input  logic [SLOT_W-1:0]                 i_free_slot [NUM_FREE],
  input  logic                              i_rcvmark_valid,
  input  logic [SLOT_W-1:0]                 i_rcvmark_slot,
  output sect_ctx_t                         o_slot_ctx [NUM_SLOTS],
  output logic [NUM_SLOTS-1:0]              o_slot_busy
);

  localparam int SH_ENTRIES = SLOTS_PER_BANK - RSV_PER_BANK;
  localparam int SH_CANDS = NUM_CHAN;
  localparam int RANK_W = $clog2(SH_CANDS + 2);
  localparam int ENTRY_W = $clog2(SH_ENTRIES);
  localparam int SCNT_W = 6;
  localparam int DCNT_W = $clog2(NUM_SLOTS + 1);
  localparam int RSV_IDX_W = $clog2(RSV_PER_BANK);

  // Reserved and shared slots, by slot number.
  function automatic logic [NUM_SLOTS-1:0] shared_map();
    logic [NUM_SLOTS-1:0] m;
    for (int s = 0; s < NUM_SLOTS; s++) m[s] = (s % SLOTS_PER_BANK) >= RSV_PER_BANK;
    return m;
  endfunction

  localparam logic [NUM_SLOTS-1:0] SHARED_MAP = shared_map();

  function automatic logic [SLOT_W-1:0] slot_of(logic [BANK_W-1:0] bank, logic [SLOT_W-1:0] idx);
    return SLOT_W'(bank) * SLOT_W'(SLOTS_PER_BANK) + idx;
  endfunction

  function automatic logic [RSV_IDX_W-1:0] first_set(logic [RSV_PER_BANK-1:0] bits);
    logic [RSV_IDX_W-1:0] idx;
    idx = '0;
    for (int i = RSV_PER_BANK - 1; i >= 0; i--) begin
      if (bits[i]) idx = RSV_IDX_W'(i);
    end
    return idx;
  endfunction

  // SLOT STATE
  logic [NUM_SLOTS-1:0]               busy_r;
  logic [NUM_SLOTS-1:0]               mark_r;
  sect_ctx_t                          ctx_r [NUM_SLOTS];
  logic [NUM_QUEUES-1:0][SCNT_W-1:0]  shared_cnt_r;
  logic [NUM_DIES-1:0][DCNT_W-1:0]    die_cnt_r;

  assign o_slot_busy = busy_r;
  assign o_slot_ctx = ctx_r;

  // RESERVED CANDIDATES
  // Each channel alternates between its two banks.
  logic [NUM_CHAN-1:0]                rsv_pref_r;
  logic [NUM_CHAN-1:0]                rsv_valid_r;
  logic [NUM_CHAN-1:0]                rsv_odd_r;
  logic [SLOT_W-1:0]                  rsv_slot_r [NUM_CHAN];

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_rsv
    localparam logic [BANK_W-1:0] BANK_EVEN = BANK_W'(2 * c);
    localparam logic [BANK_W-1:0] BANK_ODD = BANK_W'(2 * c + 1);

    logic [RSV_PER_BANK-1:0] free_even;
    logic [RSV_PER_BANK-1:0] free_odd;
    logic                    use_odd;

    always_comb begin
      for (int e = 0; e < RSV_PER_BANK; e++) begin
        free_even[e] = !busy_r[slot_of(BANK_EVEN, SLOT_W'(e))];
        free_odd[e] = !busy_r[slot_of(BANK_ODD, SLOT_W'(e))];
      end
    end

    assign use_odd = (rsv_pref_r[c] && free_odd != '0) || (free_even == '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rsv_valid_r[c] <= 1'b0;
        rsv_odd_r[c] <= 1'b0;
        rsv_slot_r[c] <= '0;
      end else begin
        rsv_valid_r[c] <= (free_even != '0) || (free_odd != '0);
        rsv_odd_r[c] <= use_odd;
        rsv_slot_r[c] <= use_odd ? slot_of(BANK_ODD, SLOT_W'(first_set(free_odd)))
                                 : slot_of(BANK_EVEN, SLOT_W'(first_set(free_even)));
      end
    end
  end

  // SHARED CANDIDATES
  // Free shared slots are ranked entry by entry, banks rotated to start at
  // sh_ptr_r, and the first four become the candidates of the next cycle.
  // Ranks saturate at four and the slot number is formed after the register,
  // which keeps this cycle to a count and a one-hot select.
  logic [BANK_W-1:0]                          sh_ptr_r;
  logic [SH_ENTRIES-1:0][NUM_BANKS-1:0]       sh_free;
  logic [SH_ENTRIES-1:0][NUM_BANKS-1:0]       sh_row;
  logic [SH_ENTRIES-1:0][NUM_BANKS-1:0][RANK_W-1:0] rank;
  logic [SH_CANDS-1:0]                        cand_valid;
  logic [SH_CANDS-1:0][ENTRY_W-1:0]           cand_entry;
  logic [SH_CANDS-1:0][BANK_W-1:0]            cand_col;
  logic [SH_CANDS-1:0]                        sh_valid_r;
  logic [SH_CANDS-1:0][ENTRY_W-1:0]           sh_entry_r;
  logic [SH_CANDS-1:0][BANK_W-1:0]            sh_bank_r;
  logic [SH_CANDS-1:0][SLOT_W-1:0]            sh_slot;

  function automatic logic [RANK_W-1:0] rank_add(logic [RANK_W-1:0] a, logic bit_in);
    return (a == RANK_W'(SH_CANDS)) ? a : a + RANK_W'(bit_in);
  endfunction

  always_comb begin
    for (int e = 0; e < SH_ENTRIES; e++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        sh_free[e][b] = !busy_r[slot_of(BANK_W'(b), SLOT_W'(RSV_PER_BANK + e))];
      end
      sh_row[e] = NUM_BANKS'({sh_free[e], sh_free[e]} >> sh_ptr_r);
    end
  end

  always_comb begin
    logic [RANK_W-1:0] base;
    logic [RANK_W-1:0] run;
    base = '0;
    for (int e = 0; e < SH_ENTRIES; e++) begin
      run = base;
      for (int k = 0; k < NUM_BANKS; k++) begin
        rank[e][k] = run;
        run = rank_add(run, sh_row[e][k]);
      end
      base = run;
    end
  end

  always_comb begin
    cand_valid = '0;
    cand_entry = '0;
    cand_col = '0;
    for (int e = 0; e < SH_ENTRIES; e++) begin
      for (int k = 0; k < NUM_BANKS; k++) begin
        for (int r = 0; r < SH_CANDS; r++) begin
          logic hit;
          hit = sh_row[e][k] && (rank[e][k] == RANK_W'(r));
          cand_valid[r] = cand_valid[r] | hit;
          cand_entry[r] = cand_entry[r] | ({ENTRY_W{hit}} & ENTRY_W'(e));
          cand_col[r] = cand_col[r] | ({BANK_W{hit}} & BANK_W'(k));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_valid_r <= '0;
      sh_entry_r <= '0;
      sh_bank_r <= '0;
    end else begin
      sh_valid_r <= cand_valid;
      sh_entry_r <= cand_entry;
      for (int r = 0; r < SH_CANDS; r++) sh_bank_r[r] <= cand_col[r] + sh_ptr_r;
    end
  end

  always_comb begin
    for (int r = 0; r < SH_CANDS; r++) begin
      sh_slot[r] = slot_of(sh_bank_r[r], SLOT_W'(RSV_PER_BANK) + SLOT_W'(sh_entry_r[r]));
    end
  end

  // DECISION
  // Candidates come from the slot state of the previous cycle, so a decision
  // is made only when the previous cycle made none.
  logic                                decided_r;
  logic                                decide;
  logic [NUM_CHAN-1:0]                 take_rsv;
  logic [NUM_CHAN-1:0]                 take_sh;
  logic [NUM_CHAN-1:0]                 take;
  logic [SLOT_W-1:0]                   take_slot [NUM_CHAN];
  logic [NUM_CHAN-1:0][QUEUE_W-1:0]    req_queue;
  logic [NUM_CHAN-1:0]                 rcv_block;
  logic                                sh_any;
  logic [BANK_W-1:0]                   sh_last_bank;

  assign decide = !decided_r && (i_alloc_req != '0);

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      logic [GDIE_W-1:0] gdie;
      req_queue[c] = i_alloc_ctx[c].queue;
      gdie = {CHAN_W'(c), i_alloc_ctx[c].die};
      rcv_block[c] = (i_die_rcv_cap != '0) && (die_cnt_r[gdie] >= DCNT_W'(i_die_rcv_cap));
    end
  end

  always_comb begin
    logic [$clog2(SH_CANDS)-1:0] next_cand;
    logic [SCNT_W:0]             held;
    logic [NUM_CHAN-1:0]         taken;
    next_cand = '0;
    taken = '0;
    sh_any = 1'b0;
    sh_last_bank = sh_ptr_r;
    for (int c = 0; c < NUM_CHAN; c++) begin
      take_rsv[c] = decide && i_alloc_req[c] && !rcv_block[c] && rsv_valid_r[c];
      held = (SCNT_W + 1)'(shared_cnt_r[req_queue[c]]);
      for (int p = 0; p < c; p++) begin
        if (taken[p] && req_queue[p] == req_queue[c]) held = held + 1'b1;
      end
      taken[c] = decide && i_alloc_req[c] && !rcv_block[c] && !rsv_valid_r[c]
                 && (held < (SCNT_W + 1)'(i_shared_cap[req_queue[c]]))
                 && sh_valid_r[next_cand];
      take_slot[c] = taken[c] ? sh_slot[next_cand] : rsv_slot_r[c];
      if (taken[c]) begin
        sh_any = 1'b1;
        sh_last_bank = sh_bank_r[next_cand];
        next_cand = next_cand + 1'b1;
      end
      take[c] = take_rsv[c] || taken[c];
    end
    take_sh = taken;
  end

  // ANSWERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_r <= 1'b0;
      o_alloc_ack <= '0;
      o_alloc_ok <= '0;
      rsv_pref_r <= '0;
      sh_ptr_r <= '0;
      for (int c = 0; c < NUM_CHAN; c++) o_alloc_slot[c] <= '0;
    end else begin
      decided_r <= decide;
      o_alloc_ack <= decide ? i_alloc_req : '0;
      o_alloc_ok <= take;
      for (int c = 0; c < NUM_CHAN; c++) begin
        o_alloc_slot[c] <= take[c] ? take_slot[c] : '0;
        if (take_rsv[c]) rsv_pref_r[c] <= !rsv_odd_r[c];
      end
      if (sh_any) sh_ptr_r <= sh_last_bank + 1'b1;
    end
  end

  // SLOT TABLE
  logic [NUM_SLOTS-1:0]               grant_hit;
  logic [NUM_SLOTS-1:0]               free_hit;
  logic [NUM_SLOTS-1:0]               mark_hit;
  sect_ctx_t                          grant_ctx [NUM_SLOTS];

  always_comb begin
    grant_hit = '0;
    free_hit = '0;
    mark_hit = '0;
    for (int s = 0; s < NUM_SLOTS; s++) grant_ctx[s] = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (take[c] && take_slot[c] == SLOT_W'(s)) begin
          grant_hit[s] = 1'b1;
          grant_ctx[s] = i_alloc_ctx[c];
        end
      end
    end
    for (int k = 0; k < NUM_FREE; k++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_free_valid[k] && i_free_slot[k] == SLOT_W'(s)) free_hit[s] = 1'b1;
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      mark_hit[s] = i_rcvmark_valid && i_rcvmark_slot == SLOT_W'(s) && busy_r[s] && !mark_r[s]
                    && !free_hit[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      mark_r <= '0;
    end else begin
      busy_r <= (busy_r & ~free_hit) | grant_hit;
      mark_r <= (mark_r | mark_hit) & ~free_hit;
    end
  end

  // Contexts are reset because other units scan the table, busy or not.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!i_rst_n) begin
        ctx_r[s] <= '0;
      end else if (grant_hit[s]) begin
        ctx_r[s] <= grant_ctx[s];
      end
    end
  end

  // SHARED AND RECOVERY COUNTS
  logic [NUM_FREE-1:0][QUEUE_W-1:0]   free_queue;
  logic [NUM_FREE-1:0][GDIE_W-1:0]    free_die;
  logic [NUM_FREE-1:0]                free_shared;
  logic [NUM_FREE-1:0]                free_marked;
  logic [GDIE_W-1:0]                  mark_die;
  logic                               mark_new;

  // Slot lookups are written as one-hot selects over the 96 slots.
  always_comb begin
    free_queue = '0;
    free_die = '0;
    free_shared = '0;
    free_marked = '0;
    mark_die = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int k = 0; k < NUM_FREE; k++) begin
        if (i_free_valid[k] && i_free_slot[k] == SLOT_W'(s)) begin
          free_queue[k] = free_queue[k] | ctx_r[s].queue;
          free_die[k] = free_die[k] | {ctx_r[s].chan, ctx_r[s].die};
          free_shared[k] = free_shared[k] | SHARED_MAP[s];
          free_marked[k] = free_marked[k] | mark_r[s];
        end
      end
      if (i_rcvmark_slot == SLOT_W'(s)) mark_die = mark_die | {ctx_r[s].chan, ctx_r[s].die};
    end
    mark_new = mark_hit != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_cnt_r <= '0;
      die_cnt_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [SCNT_W-1:0] cnt;
        cnt = shared_cnt_r[q];
        for (int c = 0; c < NUM_CHAN; c++) begin
          if (take_sh[c] && req_queue[c] == QUEUE_W'(q)) cnt = cnt + 1'b1;
        end
        for (int k = 0; k < NUM_FREE; k++) begin
          if (free_shared[k] && free_queue[k] == QUEUE_W'(q)) cnt = cnt - 1'b1;
        end
        shared_cnt_r[q] <= cnt;
      end
      for (int d = 0; d < NUM_DIES; d++) begin
        logic [DCNT_W-1:0] cnt;
        cnt = die_cnt_r[d];
        if (mark_new && mark_die == GDIE_W'(d)) cnt = cnt + 1'b1;
        for (int k = 0; k < NUM_FREE; k++) begin
          if (free_marked[k] && free_die[k] == GDIE_W'(d)) cnt = cnt - 1'b1;
        end
        die_cnt_r[d] <= cnt;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan_checks
    a_rsv_owner: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take[c] && !SHARED_MAP[take_slot[c]])
      |-> (int'(slot_bank(take_slot[c])) / 2 == c))
      else $error("ilc_buf_alloc: reserved slot given to another channel");
    a_grant_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[c] |-> !busy_r[take_slot[c]])
      else $error("ilc_buf_alloc: busy slot granted");
    a_ctx_chan: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_req[c] |-> (i_alloc_ctx[c].chan == CHAN_W'(c)))
      else $error("ilc_buf_alloc: request context names another channel");
    a_answer_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc_req[c] && !o_alloc_ack[c]) ##1 (i_alloc_req[c] && !o_alloc_ack[c])
      |=> o_alloc_ack[c])
      else $error("ilc_buf_alloc: request not answered within two cycles");
    for (genvar p = 0; p < c; p++) begin : g_pair
      a_distinct: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (take[c] && take[p]) |-> (take_slot[c] != take_slot[p]))
        else $error("ilc_buf_alloc: one slot granted to two channels");
    end
  end

  for (genvar k = 0; k < NUM_FREE; k++) begin : g_free_checks
    a_free_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid[k] |-> busy_r[i_free_slot[k]])
      else $error("ilc_buf_alloc: free of a free slot");
    for (genvar p = 0; p < k; p++) begin : g_pair
      a_free_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_free_valid[k] && i_free_valid[p]) |-> (i_free_slot[k] != i_free_slot[p]))
        else $error("ilc_buf_alloc: one slot freed twice in a cycle");
    end
  end

  function automatic int shared_total(logic [NUM_QUEUES-1:0][SCNT_W-1:0] cnt);
    int sum;
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) sum += int'(cnt[q]);
    return sum;
  endfunction

  a_shared_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(busy_r & SHARED_MAP) == shared_total(shared_cnt_r))
    else $error("ilc_buf_alloc: shared counts disagree with the busy slots");
`endif

endmodule
