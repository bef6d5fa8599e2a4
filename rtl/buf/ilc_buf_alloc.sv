// Slot allocator and slot table of the buffer.
module ilc_buf_alloc
  import ilc_pkg::*;
#(
  parameter int NUM_FREE = 6,
  parameter int SLOTS = NUM_SLOTS,        // slots, in NUM_BANKS banks
  parameter int RSV_BANK = RSV_PER_BANK   // reserved slots at the start of each bank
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
  output sect_ctx_t                         o_slot_ctx [SLOTS],
  output logic [SLOTS-1:0]                  o_slot_busy
);

  localparam int BANK_SLOTS = SLOTS / NUM_BANKS;
  localparam int RSV_CHAN = 2 * RSV_BANK;
  localparam int SHARED = SLOTS - NUM_CHAN * RSV_CHAN;
  localparam int SH_CANDS = NUM_CHAN;
  localparam int SCNT_W = 6;
  localparam int RSV_IDX_W = RSV_BANK > 1 ? $clog2(RSV_BANK) : 1;
  localparam int LIST_DEPTH = 1 << $clog2(SHARED);
  localparam int LIST_W = $clog2(LIST_DEPTH);
  localparam int LCNT_W = $clog2(SHARED + 1);
  localparam int NUM_DQ = NUM_DIES * NUM_QUEUES;
  localparam int DQ_W = $clog2(NUM_DQ);
  localparam int RCNT_W = $clog2(RSV_CHAN + SHARED + 1);  // slots one channel can hold
  localparam int FCNT_W = $clog2(NUM_FREE + 1);

  // Reserved and shared slots, by slot number.
  function automatic logic [SLOTS-1:0] shared_map();
    logic [SLOTS-1:0] m;
    for (int s = 0; s < SLOTS; s++) m[s] = (s % BANK_SLOTS) >= RSV_BANK;
    return m;
  endfunction

  localparam logic [SLOTS-1:0] SHARED_MAP = shared_map();
  localparam logic [(1<<SLOT_W)-1:0] SHARED_LOOKUP = (1 << SLOT_W)'(SHARED_MAP);  // by any slot code

  function automatic logic [SLOT_W-1:0] slot_of(logic [BANK_W-1:0] bank, logic [SLOT_W-1:0] idx);
    return SLOT_W'(bank) * SLOT_W'(BANK_SLOTS) + idx;
  endfunction

  function automatic logic [RSV_IDX_W-1:0] first_set(logic [RSV_BANK-1:0] bits);
    logic [RSV_IDX_W-1:0] idx;
    idx = '0;
    for (int i = RSV_BANK - 1; i >= 0; i--) begin
      if (bits[i]) idx = RSV_IDX_W'(i);
    end
    return idx;
  endfunction

  // The free list starts with the shared slots taken bank by bank.
  function automatic logic [SLOT_W-1:0] list_init(int e);
    if (e >= SHARED) return '0;
    return slot_of(BANK_W'(e % NUM_BANKS), SLOT_W'(RSV_BANK + e / NUM_BANKS));
  endfunction

  function automatic logic [DQ_W-1:0] dq_index(logic [CHAN_W-1:0] chan, logic [DIE_W-1:0] die,
                                               logic [QUEUE_W-1:0] queue);
    return {chan, die, queue};
  endfunction

  // FREE INPUT REGISTER
  // Frees are registered at the input, with the shared-slot lookup, because
  // the free list write behind them does not fit in the cycle together with
  // the wires from the freeing units. A free therefore reaches the slot
  // table one cycle after the port.
  logic [NUM_FREE-1:0]                free_valid_r;
  logic [SLOT_W-1:0]                  free_slot_r [NUM_FREE];
  logic [NUM_FREE-1:0]                free_push_r;
  logic [NUM_FREE-1:0][FCNT_W-1:0]    free_ofs_r;    // pushes on lower ports
  logic [FCNT_W-1:0]                  free_pushes_r;
  logic [NUM_FREE-1:0]                free_push;
  logic [NUM_FREE-1:0][FCNT_W-1:0]    free_ofs;
  logic [FCNT_W-1:0]                  free_pushes;

  always_comb begin
    free_pushes = '0;
    for (int k = 0; k < NUM_FREE; k++) begin
      free_push[k] = i_free_valid[k] && SHARED_LOOKUP[i_free_slot[k]];
      free_ofs[k] = free_pushes;
      if (free_push[k]) free_pushes = free_pushes + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= '0;
      free_push_r <= '0;
      free_ofs_r <= '0;
      free_pushes_r <= '0;
    end else begin
      free_valid_r <= i_free_valid;
      free_push_r <= free_push;
      free_ofs_r <= free_ofs;
      free_pushes_r <= free_pushes;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_FREE; k++) begin
      if (i_free_valid[k]) free_slot_r[k] <= i_free_slot[k];
    end
  end

  // SLOT STATE
  logic [SLOTS-1:0]                   busy_r;
  logic [SLOTS-1:0]                   mark_r;
  sect_ctx_t                          ctx_r [SLOTS];
  logic [NUM_QUEUES-1:0][SCNT_W-1:0]  shared_cnt_r;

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

    logic [RSV_BANK-1:0] free_even;
    logic [RSV_BANK-1:0] free_odd;
    logic                use_odd;

    always_comb begin
      for (int e = 0; e < RSV_BANK; e++) begin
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

  // SHARED FREE LIST
  // Free shared slots wait in a ring in the order they were freed, and the
  // first four entries are copied to the candidates every cycle. A decision
  // pops its candidates from the head, so the grant cycle does no search.
  logic [SLOT_W-1:0]                  list_r [LIST_DEPTH];
  logic [LIST_W-1:0]                  head_r;
  logic [LIST_W-1:0]                  tail_r;
  logic [LCNT_W-1:0]                  list_cnt_r;
  logic [NUM_FREE-1:0]                push;
  logic [NUM_FREE-1:0][LIST_W-1:0]    push_at;
  logic [LIST_W-1:0]                  tail_nxt;
  logic [LCNT_W-1:0]                  push_cnt;
  logic [LCNT_W-1:0]                  pop_cnt;
  logic [SH_CANDS-1:0]                sh_valid_r;
  logic [SLOT_W-1:0]                  sh_slot_r [SH_CANDS];

  always_comb begin
    for (int k = 0; k < NUM_FREE; k++) begin
      push[k] = free_push_r[k];
      push_at[k] = tail_r + LIST_W'(free_ofs_r[k]);
    end
    push_cnt = LCNT_W'(free_pushes_r);
    tail_nxt = tail_r + LIST_W'(free_pushes_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < LIST_DEPTH; e++) list_r[e] <= list_init(e);
      head_r <= '0;
      tail_r <= LIST_W'(SHARED);
      list_cnt_r <= LCNT_W'(SHARED);
      sh_valid_r <= '0;
      for (int r = 0; r < SH_CANDS; r++) sh_slot_r[r] <= '0;
    end else begin
      for (int e = 0; e < LIST_DEPTH; e++) begin
        for (int k = 0; k < NUM_FREE; k++) begin
          if (push[k] && push_at[k] == LIST_W'(e)) list_r[e] <= free_slot_r[k];
        end
      end
      head_r <= head_r + LIST_W'(pop_cnt);
      tail_r <= tail_nxt;
      list_cnt_r <= list_cnt_r + push_cnt - pop_cnt;
      for (int r = 0; r < SH_CANDS; r++) begin
        sh_valid_r[r] <= list_cnt_r > LCNT_W'(r);
        sh_slot_r[r] <= list_r[head_r+LIST_W'(r)];
      end
    end
  end

  // RECOVERY ALLOWANCE
  // Marked slots are counted per die and queue in three steps: the mark or
  // free is looked up and registered, the count moves, and the count is
  // compared with the cap. A mark therefore holds back grants from the third
  // cycle after it.
  logic [NUM_FREE-1:0]                rel_valid_r;
  logic [NUM_FREE-1:0][DQ_W-1:0]      rel_dq_r;
  logic                               add_valid_r;
  logic [DQ_W-1:0]                    add_dq_r;
  logic [NUM_DQ-1:0][RCNT_W-1:0]      rcv_cnt_r;
  logic [NUM_DQ-1:0]                  rcv_full_r;
  logic [NUM_FREE-1:0][DQ_W-1:0]      free_dq;
  logic [NUM_FREE-1:0]                free_marked;
  logic [DQ_W-1:0]                    mark_dq;
  logic                               mark_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= '0;
      rel_dq_r <= '0;
      add_valid_r <= 1'b0;
      add_dq_r <= '0;
      rcv_cnt_r <= '0;
      rcv_full_r <= '0;
    end else begin
      rel_valid_r <= free_marked;
      rel_dq_r <= free_dq;
      add_valid_r <= mark_new;
      add_dq_r <= mark_dq;
      for (int i = 0; i < NUM_DQ; i++) begin
        logic [RCNT_W-1:0] cnt;
        cnt = rcv_cnt_r[i];
        if (add_valid_r && add_dq_r == DQ_W'(i)) cnt = cnt + 1'b1;
        for (int k = 0; k < NUM_FREE; k++) begin
          if (rel_valid_r[k] && rel_dq_r[k] == DQ_W'(i)) cnt = cnt - 1'b1;
        end
        rcv_cnt_r[i] <= cnt;
        rcv_full_r[i] <= (i_die_rcv_cap != '0) && (rcv_cnt_r[i] >= RCNT_W'(i_die_rcv_cap));
      end
    end
  end

  // DECISION
  // Candidates come from the state of the previous cycle, so a decision is
  // made only when the previous cycle made none.
  logic                                decided_r;
  logic                                decide;
  logic [NUM_CHAN-1:0]                 take_rsv;
  logic [NUM_CHAN-1:0]                 take_sh;
  logic [NUM_CHAN-1:0]                 take;
  logic [SLOT_W-1:0]                   take_slot [NUM_CHAN];
  logic [NUM_CHAN-1:0][QUEUE_W-1:0]    req_queue;
  logic [NUM_CHAN-1:0]                 rcv_block;

  assign decide = !decided_r && (i_alloc_req != '0);

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      req_queue[c] = i_alloc_ctx[c].queue;
      rcv_block[c] = rcv_full_r[dq_index(CHAN_W'(c), i_alloc_ctx[c].die, i_alloc_ctx[c].queue)];
    end
  end

  always_comb begin
    logic [$clog2(SH_CANDS)-1:0] next_cand;
    logic [SCNT_W:0]             held;
    logic [NUM_CHAN-1:0]         taken;
    next_cand = '0;
    pop_cnt = '0;
    taken = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      take_rsv[c] = decide && i_alloc_req[c] && !rcv_block[c] && rsv_valid_r[c];
      held = (SCNT_W + 1)'(shared_cnt_r[req_queue[c]]);
      for (int p = 0; p < c; p++) begin
        if (taken[p] && req_queue[p] == req_queue[c]) held = held + 1'b1;
      end
      taken[c] = decide && i_alloc_req[c] && !rcv_block[c] && !rsv_valid_r[c]
                   && (held < (SCNT_W + 1)'(i_shared_cap[req_queue[c]]))
                   && sh_valid_r[next_cand];
      take_slot[c] = taken[c] ? sh_slot_r[next_cand] : rsv_slot_r[c];
      if (taken[c]) begin
        next_cand = next_cand + 1'b1;
        pop_cnt = pop_cnt + 1'b1;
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
      for (int c = 0; c < NUM_CHAN; c++) o_alloc_slot[c] <= '0;
    end else begin
      decided_r <= decide;
      o_alloc_ack <= decide ? i_alloc_req : '0;
      o_alloc_ok <= take;
      for (int c = 0; c < NUM_CHAN; c++) begin
        o_alloc_slot[c] <= take[c] ? take_slot[c] : '0;
        if (take_rsv[c]) rsv_pref_r[c] <= !rsv_odd_r[c];
      end
    end
  end

  // SLOT TABLE
  logic [SLOTS-1:0]                   grant_hit;
  logic [SLOTS-1:0]                   free_hit;
  logic [SLOTS-1:0]                   mark_hit;
  logic [SLOTS-1:0]                   write_hit;
  sect_ctx_t                          write_ctx [SLOTS];

  always_comb begin
    grant_hit = '0;
    free_hit = '0;
    mark_hit = '0;
    write_hit = '0;
    for (int s = 0; s < SLOTS; s++) write_ctx[s] = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (take[c] && take_slot[c] == SLOT_W'(s)) grant_hit[s] = 1'b1;
        if (o_alloc_ok[c] && o_alloc_slot[c] == SLOT_W'(s)) begin
          write_hit[s] = 1'b1;
          write_ctx[s] = write_ctx[s] | i_alloc_ctx[c];
        end
      end
    end
    for (int k = 0; k < NUM_FREE; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (free_valid_r[k] && free_slot_r[k] == SLOT_W'(s)) free_hit[s] = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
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

  // A context is written in the answer cycle, from the request, which is
  // still held then. This keeps the context write off the decision path, and
  // the table shows the context from the cycle after the answer. Contexts are
  // reset because other units scan the table, busy or not.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n) begin
        ctx_r[s] <= '0;
      end else if (write_hit[s]) begin
        ctx_r[s] <= write_ctx[s];
      end
    end
  end

  // SHARED COUNTS AND EVENT LOOKUP
  logic [NUM_FREE-1:0][QUEUE_W-1:0]   free_queue;
  logic [NUM_FREE-1:0]                free_shared;
  logic [NUM_FREE-1:0]                sh_rel_r;
  logic [NUM_FREE-1:0][QUEUE_W-1:0]   sh_rel_queue_r;
  logic [NUM_QUEUES-1:0][FCNT_W-1:0]  sh_dec_r;

  // Slot lookups are written as one-hot selects over the slots.
  always_comb begin
    free_queue = '0;
    free_dq = '0;
    free_shared = '0;
    free_marked = '0;
    mark_dq = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < NUM_FREE; k++) begin
        if (free_valid_r[k] && free_slot_r[k] == SLOT_W'(s)) begin
          free_queue[k] = free_queue[k] | ctx_r[s].queue;
          free_dq[k] = free_dq[k] | dq_index(ctx_r[s].chan, ctx_r[s].die, ctx_r[s].queue);
          free_shared[k] = free_shared[k] | SHARED_MAP[s];
          free_marked[k] = free_marked[k] | mark_r[s];
        end
      end
      if (i_rcvmark_slot == SLOT_W'(s)) begin
        mark_dq = mark_dq | dq_index(ctx_r[s].chan, ctx_r[s].die, ctx_r[s].queue);
      end
    end
    mark_new = mark_hit != '0;
  end

  // A free of a shared slot is looked up and registered, then counted per
  // queue, and only then lowers the count, so the slot lookup stays off the
  // count's adders. A queue's shared count therefore drops from the third
  // cycle after the free, which is the fourth after the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_rel_r <= '0;
      sh_rel_queue_r <= '0;
      sh_dec_r <= '0;
      shared_cnt_r <= '0;
    end else begin
      sh_rel_r <= free_shared;
      sh_rel_queue_r <= free_queue;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [FCNT_W-1:0] dec;
        logic [SCNT_W-1:0] cnt;
        dec = '0;
        for (int k = 0; k < NUM_FREE; k++) begin
          if (sh_rel_r[k] && sh_rel_queue_r[k] == QUEUE_W'(q)) dec = dec + 1'b1;
        end
        sh_dec_r[q] <= dec;
        cnt = shared_cnt_r[q] - SCNT_W'(sh_dec_r[q]);
        for (int c = 0; c < NUM_CHAN; c++) begin
          if (take_sh[c] && req_queue[c] == QUEUE_W'(q)) cnt = cnt + 1'b1;
        end
        shared_cnt_r[q] <= cnt;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic [SLOTS-1:0][CHAN_W-1:0] owner_map();
    logic [SLOTS-1:0][CHAN_W-1:0] m;
    for (int s = 0; s < SLOTS; s++) m[s] = CHAN_W'(s / BANK_SLOTS / 2);
    return m;
  endfunction

  localparam logic [SLOTS-1:0][CHAN_W-1:0] OWNER_MAP = owner_map();

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan_checks
    a_rsv_owner: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take[c] && !SHARED_MAP[take_slot[c]])
      |-> (OWNER_MAP[take_slot[c]] == CHAN_W'(c)))
      else $error("ilc_buf_alloc: reserved slot given to another channel");
    a_grant_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[c] |-> !busy_r[take_slot[c]])
      else $error("ilc_buf_alloc: busy slot granted");
    a_ctx_chan: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_req[c] |-> (i_alloc_ctx[c].chan == CHAN_W'(c)))
      else $error("ilc_buf_alloc: request context names another channel");
    sect_ctx_t req_ctx_last;

    always_ff @(posedge i_clk) req_ctx_last <= i_alloc_ctx[c];

    a_held_to_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_ack[c] |-> (i_alloc_req[c] && i_alloc_ctx[c] == req_ctx_last))
      else $error("ilc_buf_alloc: request dropped or changed before its answer");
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
      free_valid_r[k] |-> busy_r[free_slot_r[k]])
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

  function automatic int dec_total(logic [NUM_QUEUES-1:0][FCNT_W-1:0] dec);
    int sum;
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) sum += int'(dec[q]);
    return sum;
  endfunction

  // Frees still on their way to the counts are counted as held.
  a_shared_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(busy_r & SHARED_MAP) + $countones(sh_rel_r) + dec_total(sh_dec_r)
      == shared_total(shared_cnt_r))
    else $error("ilc_buf_alloc: shared counts disagree with the busy slots");
  a_lookup_after_write: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((free_hit | mark_hit) & write_hit) == '0)
    else $error("ilc_buf_alloc: slot freed or marked before its context was written");
  a_list_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(list_cnt_r) == SHARED - $countones(busy_r & SHARED_MAP))
    else $error("ilc_buf_alloc: free list length disagrees with the busy slots");
  a_list_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_cnt <= list_cnt_r)
    else $error("ilc_buf_alloc: free list popped past its end");

  function automatic int rcv_total(logic [NUM_DQ-1:0][RCNT_W-1:0] cnt);
    int sum;
    sum = 0;
    for (int i = 0; i < NUM_DQ; i++) sum += int'(cnt[i]);
    return sum;
  endfunction

  a_rcv_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rcv_total(rcv_cnt_r) == $past($countones(mark_r)))
    else $error("ilc_buf_alloc: recovery counts disagree with the marked slots");
`endif

endmodule
