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
  input  logic [RSV_CAP_W-1:0]              i_rsv_cap,
  input  logic [NUM_QUEUES-1:0]             i_q_aborting,
  input  logic [NUM_CHAN-1:0]               i_chan_rst,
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
  output logic [SLOTS-1:0]                  o_slot_busy,
  output logic [NUM_DIES-1:0][NUM_QUEUES-1:0] o_park_wait,
  input  logic                              i_park_end,     // a job that had parked ended
  input  logic [GDIE_W+QUEUE_W-1:0]         i_park_end_dq
);

  localparam int BANK_SLOTS = SLOTS / NUM_BANKS;
  localparam int RSV_CHAN = 2 * RSV_BANK;
  localparam int SHARED = SLOTS - NUM_CHAN * RSV_CHAN;
  localparam int SH_CANDS = NUM_CHAN;
  localparam int SCNT_W = 6;
  localparam int LIST_DEPTH = 1 << $clog2(SHARED);
  localparam int LIST_W = $clog2(LIST_DEPTH);
  localparam int LCNT_W = $clog2(SHARED + 1);
  localparam int NUM_DQ = NUM_DIES * NUM_QUEUES;
  localparam int DQ_W = $clog2(NUM_DQ);
  localparam int RCNT_W = $clog2(RSV_CHAN + SHARED + 1);  // slots one channel can hold
  localparam int FCNT_W = $clog2(NUM_FREE + 1);
  localparam int HCNT_W = $clog2(RSV_CHAN + 1);           // reserved slots of one channel
  localparam int RCMP_W = (HCNT_W > RSV_CAP_W) ? HCNT_W : RSV_CAP_W;
  localparam int DQ_CHAN = DIES_PER_CHAN * NUM_QUEUES;     // die and queue pairs of one channel
  localparam int MEMBER_W = DQ_W / 2;                      // pairs of one group in the offer pick
  localparam int MEMBERS = 1 << MEMBER_W;
  localparam int GROUP_W = DQ_W - MEMBER_W;
  localparam int GROUPS = 1 << GROUP_W;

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
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][HCNT_W-1:0] rsv_cnt_r;  // reserved slots and holds

  assign o_slot_busy = busy_r;
  assign o_slot_ctx = ctx_r;

  // RESERVED CANDIDATES
  // Each channel alternates between its two banks.
  logic [NUM_CHAN-1:0]                rsv_pref_r;
  logic [NUM_CHAN-1:0]                rsv_valid_r;
  logic [NUM_CHAN-1:0]                rsv_odd_r;
  logic [SLOT_W-1:0]                  rsv_slot_r [NUM_CHAN];
  logic [NUM_CHAN-1:0][HCNT_W-1:0]    rsv_free;
  logic [NUM_CHAN-1:0][HCNT_W-1:0]    rsv_hold_r;     // reserved slots held for parked jobs
  logic [NUM_CHAN-1:0]                rsv_room;
  logic [NUM_CHAN-1:0]                rsv_room_r;     // a free reserved slot beyond the held ones

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_rsv
    localparam logic [BANK_W-1:0] BANK_EVEN = BANK_W'(2 * c);
    localparam logic [BANK_W-1:0] BANK_ODD = BANK_W'(2 * c + 1);
    localparam int FIRST_EVEN = 2 * c * BANK_SLOTS;
    localparam int FIRST_ODD = (2 * c + 1) * BANK_SLOTS;

    logic [RSV_BANK-1:0] free_even;
    logic [RSV_BANK-1:0] free_odd;
    logic                use_odd;

    always_comb begin
      for (int e = 0; e < RSV_BANK; e++) begin
        free_even[e] = !busy_r[FIRST_EVEN+e];
        free_odd[e] = !busy_r[FIRST_ODD+e];
      end
    end

    assign use_odd = (rsv_pref_r[c] && free_odd != '0) || (free_even == '0);
    assign rsv_free[c] = HCNT_W'($countones({free_even, free_odd}));
    assign rsv_room[c] = rsv_free[c] > rsv_hold_r[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rsv_valid_r[c] <= 1'b0;
        rsv_room_r[c] <= 1'b0;
        rsv_odd_r[c] <= 1'b0;
        rsv_slot_r[c] <= '0;
      end else begin
        rsv_valid_r[c] <= (free_even != '0) || (free_odd != '0);
        rsv_room_r[c] <= rsv_room[c];
        rsv_odd_r[c] <= use_odd;
        rsv_slot_r[c] <= use_odd ? slot_of(BANK_ODD, SLOT_W'(low_index(LOW_BITS'(free_odd))))
                                 : slot_of(BANK_EVEN, SLOT_W'(low_index(LOW_BITS'(free_even))));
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
  logic [NUM_CHAN:0][LIST_W-1:0]      head_step;     // head after k pops
  logic [NUM_CHAN:0][LCNT_W-1:0]      list_step;     // count after the pushes and k pops
  logic [SLOT_W-1:0]                  sh_slot_r [SH_CANDS];
  logic [LCNT_W-1:0]                  sh_hold_r;      // shared slots held for parked jobs
  logic [SH_CANDS-1:0]                sh_room_r;      // free shared slots beyond the held ones

  always_comb begin
    for (int k = 0; k < NUM_FREE; k++) begin
      push[k] = free_push_r[k];
      push_at[k] = tail_r + LIST_W'(free_ofs_r[k]);
    end
    push_cnt = LCNT_W'(free_pushes_r);
    tail_nxt = tail_r + LIST_W'(free_pushes_r);
    for (int k = 0; k <= NUM_CHAN; k++) begin
      head_step[k] = head_r + LIST_W'(k);
      list_step[k] = list_cnt_r + push_cnt - LCNT_W'(k);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < LIST_DEPTH; e++) list_r[e] <= list_init(e);
      head_r <= '0;
      tail_r <= LIST_W'(SHARED);
      list_cnt_r <= LCNT_W'(SHARED);
      sh_room_r <= '0;
      for (int r = 0; r < SH_CANDS; r++) sh_slot_r[r] <= '0;
    end else begin
      for (int e = 0; e < LIST_DEPTH; e++) begin
        for (int k = 0; k < NUM_FREE; k++) begin
          if (push[k] && push_at[k] == LIST_W'(e)) list_r[e] <= free_slot_r[k];
        end
      end
      head_r <= head_step[pop_cnt];
      tail_r <= tail_nxt;
      list_cnt_r <= list_step[pop_cnt];
      for (int r = 0; r < SH_CANDS; r++) begin
        sh_room_r[r] <= (LCNT_W + 1)'(list_cnt_r) > (LCNT_W + 1)'(sh_hold_r) + (LCNT_W + 1)'(r);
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

  // REQUEST REGISTER
  // Requests and contexts are registered where they enter, because the
  // decision does not fit in the cycle together with the wires from the
  // sequencers. A request is held until its answer, so the register still
  // shows it in the cycle after the answer, and that copy is masked. The
  // die and queue are also registered one-hot, which keeps the lookups of
  // the pair's hold and recovery bits off the context's fan-out.
  logic [NUM_CHAN-1:0]                 req_r;
  logic [NUM_CHAN-1:0]                 ack_r;
  logic [NUM_CHAN-1:0]                 alloc_req;
  sect_ctx_t                           alloc_ctx [NUM_CHAN];
  logic [NUM_CHAN-1:0][DQ_CHAN-1:0]    req_pair_r;     // die and queue within the channel
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0] req_queue_r;
  logic [NUM_CHAN-1:0][NUM_DQ-1:0]     req_hot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
      ack_r <= '0;
    end else begin
      req_r <= i_alloc_req;
      ack_r <= o_alloc_ack;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      alloc_ctx[c] <= i_alloc_ctx[c];
      req_pair_r[c] <= DQ_CHAN'(1) << {i_alloc_ctx[c].die, i_alloc_ctx[c].queue};
      req_queue_r[c] <= NUM_QUEUES'(1) << i_alloc_ctx[c].queue;
    end
  end

  assign alloc_req = req_r & ~ack_r;

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) req_hot[c] = NUM_DQ'(req_pair_r[c]) << (c * DQ_CHAN);
  end

  // CAP REGISTER
  // The caps are registered at the edge because they come from the register
  // block. A cap write therefore reaches the decision a cycle later.
  logic [NUM_QUEUES-1:0][5:0]          shared_cap_r;
  logic [RSV_CAP_W-1:0]                rsv_cap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_cap_r <= '0;
      rsv_cap_r <= '0;
    end else begin
      shared_cap_r <= i_shared_cap;
      rsv_cap_r <= i_rsv_cap;
    end
  end

  // DECISION
  // Candidates and rooms come from the state of the previous cycle, so a
  // decision or a hold is made only when the previous cycle made neither.
  // When both wait, they take turns.
  logic                                decided_r;
  logic                                gave_r;
  logic                                gave_last_r;    // the last action was a hold
  logic                                decide;
  logic                                give;
  logic                                want_hold;
  logic [NUM_CHAN-1:0]                 take_rsv;
  logic [NUM_CHAN-1:0]                 take_free_rsv;  // reserved takes without a hold
  logic [NUM_CHAN-1:0]                 take_held_sh;   // shared holds taken
  logic [NUM_CHAN-1:0]                 take_free_sh;   // shared takes without a hold
  logic [NUM_CHAN-1:0]                 take;
  logic [SLOT_W-1:0]                   take_slot [NUM_CHAN];
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0] under_r;        // by lower takes, queues under their cap
  logic [NUM_CHAN-1:0][NUM_CHAN-1:0]   req_under;      // by channel and lower takes of its queue
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0] rsv_under_r;    // queues under RSV_CAP, by channel
  logic [NUM_CHAN-1:0]                 rsv_open;       // reserved room for the request's queue
  logic [NUM_CHAN-1:0]                 rcv_block;
  logic [NUM_CHAN-1:0]                 holder;
  logic [NUM_CHAN-1:0]                 holder_sh;
  logic [NUM_DQ-1:0]                   hold_r;
  logic [NUM_DQ-1:0]                   hold_sh_r;      // kind of each hold, shared when set
  logic [NUM_DQ-1:0]                   elig_r;
  logic                                cand_any_r;
  logic                                offer_turn;     // the cycle is the offers' turn
  logic                                offer_ok;
  logic                                wake;
  logic                                cand_woken;
  logic                                cand_woken_twice;
  logic [CHAN_W-1:0]                   cand_chan;
  logic [QUEUE_W-1:0]                  cand_queue;

  assign want_hold = cand_any_r;
  assign decide = !decided_r && !gave_r && (alloc_req != '0) && (!want_hold || gave_last_r);
  assign offer_turn = !decided_r && !gave_r && want_hold && !decide;
  assign give = offer_turn && offer_ok && cand_woken_twice;
  assign wake = offer_turn && offer_ok && !cand_woken_twice;

  // Each queue's room is compared with its cap for every count of takes by
  // lower channels before the request selects it, so the chain across the
  // channels only selects. The comparisons are registered with the counts.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int j = 0; j < NUM_CHAN; j++) req_under[c][j] = (req_queue_r[c] & under_r[j]) != '0;
      rsv_open[c] = rsv_room_r[c] && (req_queue_r[c] & rsv_under_r[c]) != '0;
      rcv_block[c] = (req_hot[c] & rcv_full_r) != '0;
      holder[c] = alloc_req[c] && (req_hot[c] & hold_r) != '0;
      holder_sh[c] = (req_hot[c] & hold_sh_r) != '0;
    end
  end

  // A request that holds a slot takes it whatever the caps, because the hold
  // was given under them. Other requests see held slots as taken, and a
  // queue at RSV_CAP on the channel goes to the shared slots.
  always_comb begin
    logic [$clog2(SH_CANDS)-1:0] next_cand;
    logic [$clog2(SH_CANDS)-1:0] next_room;
    logic [$clog2(NUM_CHAN)-1:0] lower;         // lower takes of the same queue
    logic [NUM_CHAN-1:0]         taken;
    next_cand = '0;
    next_room = '0;
    pop_cnt = '0;
    taken = '0;
    take_free_sh = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      take_rsv[c] = decide && alloc_req[c]
                    && (holder[c] ? !holder_sh[c] : (!rcv_block[c] && rsv_open[c]));
      lower = '0;
      for (int p = 0; p < c; p++) begin
        if (take_free_sh[p] && (req_queue_r[p] & req_queue_r[c]) != '0) lower = lower + 1'b1;
      end
      take_free_sh[c] = decide && alloc_req[c] && !holder[c] && !rcv_block[c] && !rsv_open[c]
                        && req_under[c][lower] && sh_room_r[next_room];
      taken[c] = take_free_sh[c] || (decide && holder[c] && holder_sh[c]);
      take_slot[c] = taken[c] ? sh_slot_r[next_cand] : rsv_slot_r[c];
      if (taken[c]) begin
        next_cand = next_cand + 1'b1;
        pop_cnt = pop_cnt + 1'b1;
      end
      if (take_free_sh[c]) next_room = next_room + 1'b1;
      take[c] = take_rsv[c] || taken[c];
    end
  end

  // Formed apart from the shared takes, so the hold and reserved counts stay
  // off the shared candidates' chain.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      take_held_sh[c] = decide && holder[c] && holder_sh[c];
      take_free_rsv[c] = decide && alloc_req[c] && !holder[c] && !rcv_block[c] && rsv_open[c];
    end
  end

  // ANSWERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_r <= 1'b0;
      gave_r <= 1'b0;
      gave_last_r <= 1'b0;
      o_alloc_ack <= '0;
      o_alloc_ok <= '0;
      rsv_pref_r <= '0;
      for (int c = 0; c < NUM_CHAN; c++) o_alloc_slot[c] <= '0;
    end else begin
      decided_r <= decide;
      gave_r <= give;
      if (decide || offer_turn) gave_last_r <= offer_turn;
      o_alloc_ack <= decide ? alloc_req : '0;
      o_alloc_ok <= take;
      for (int c = 0; c < NUM_CHAN; c++) begin
        o_alloc_slot[c] <= take[c] ? take_slot[c] : '0;
        if (take_rsv[c]) rsv_pref_r[c] <= !rsv_odd_r[c];
      end
    end
  end

  // PARK WAITS AND OFFERS
  // A refusal sets the wait bit of its die and queue from the answer cycle,
  // while the request and its context are still held, so the bit shows from
  // the cycle after the answer. A waiting pair whose job could now take a
  // slot is offered again. The first two offers after a grant only lower the
  // wait bit, and a pair refused again after both gets a hold with its next
  // offer. A hold keeps its slot idle through the job's array read, which
  // cost more supply than the repeated reads when holds came earlier.
  logic [NUM_DQ-1:0]                   wait_r;
  logic [NUM_DQ-1:0]                   woken_r;        // offered without a hold since its last grant
  logic [NUM_DQ-1:0]                   woken_twice_r;  // and offered so twice
  logic [NUM_DQ-1:0]                   drop;
  logic [NUM_DQ-1:0]                   drop_r;         // holds dropped, still in the counts
  logic [NUM_DQ-1:0]                   refused;
  logic [NUM_DQ-1:0]                   granted;
  logic [NUM_DQ-1:0]                   take_hold;
  logic [NUM_DQ-1:0]                   elig;
  logic [NUM_DQ-1:0]                   pick;
  logic [DQ_W-1:0]                     pick_idx;
  logic [DQ_W-1:0]                     hold_ptr_r;
  logic [NUM_QUEUES-1:0]               queue_room;
  logic [NUM_QUEUES-1:0]               queue_room_r;
  logic [NUM_DQ-1:0]                   pair_rsv;       // reserved room for the pair's queue
  logic [NUM_DQ-1:0]                   pair_rsv_r;
  logic                                sh_room;
  logic [NUM_DQ-1:0]                   cand_r;         // one-hot pick of the eligible pairs
  logic [DQ_W-1:0]                     cand_idx_r;
  logic                                cand_live;
  logic                                cand_drop;
  logic                                cand_rsv;
  logic                                give_sh;
  logic [NUM_CHAN-1:0]                 give_rsv_chan;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0] give_rsv_queue;
  logic [NUM_QUEUES-1:0]               give_sh_queue;
  logic [NUM_CHAN-1:0][HCNT_W-1:0]     drop_rsv_cnt;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][HCNT_W-1:0] drop_rsv_queue;
  logic [NUM_QUEUES-1:0][SCNT_W-1:0]   drop_sh_cnt;
  logic [LCNT_W-1:0]                   drop_sh_total;

  function automatic logic [CHAN_W-1:0] chan_of_dq(int i);
    return CHAN_W'(i / DQ_CHAN);
  endfunction

  function automatic logic [QUEUE_W-1:0] queue_of_dq(int i);
    return QUEUE_W'(i % NUM_QUEUES);
  endfunction

  assign o_park_wait = wait_r;

  always_comb begin
    sh_room = list_cnt_r > sh_hold_r;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_room[q] = shared_cnt_r[q] < shared_cap_r[q];
    end
    refused = '0;
    granted = '0;
    take_hold = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (o_alloc_ack[c] && !o_alloc_ok[c]) refused = refused | req_hot[c];
      if (o_alloc_ack[c] && o_alloc_ok[c]) granted = granted | req_hot[c];
      if (decide && holder[c]) take_hold = take_hold | req_hot[c];
    end
    for (int i = 0; i < NUM_DQ; i++) begin
      drop[i] = i_q_aborting[queue_of_dq(i)] || i_chan_rst[chan_of_dq(i)]
                || (i_park_end && i_park_end_dq == (GDIE_W + QUEUE_W)'(i));
      pair_rsv[i] = rsv_room[chan_of_dq(i)]
                    && RCMP_W'(rsv_cnt_r[chan_of_dq(i)][queue_of_dq(i)]) < RCMP_W'(rsv_cap_r);
      elig[i] = wait_r[i] && !drop[i] && !rcv_full_r[i]
                && (pair_rsv[i] || (sh_room && queue_room[queue_of_dq(i)]));
    end
  end

  // CANDIDATE
  // Round-robin from the pair after the last offer, over the eligible pairs
  // of the cycle before. The pick is registered, and the offer checks its
  // room again against the counts of the cycle before the offer, which no
  // action has changed since. The pairs are searched in groups, so the pick
  // takes two short priority encoders instead of one across every pair.
  function automatic logic [MEMBER_W-1:0] first_member(logic [MEMBERS-1:0] bits);
    return MEMBER_W'(low_index(LOW_BITS'(bits)));
  endfunction

  function automatic logic [GROUP_W-1:0] first_group(logic [GROUPS-1:0] bits);
    return GROUP_W'(low_index(LOW_BITS'(bits)));
  endfunction

  function automatic logic [MEMBERS-1:0] first_member_hot(logic [MEMBERS-1:0] bits);
    return MEMBERS'(low_onehot(LOW_BITS'(bits)));
  endfunction

  function automatic logic [GROUPS-1:0] first_group_hot(logic [GROUPS-1:0] bits);
    return GROUPS'(low_onehot(LOW_BITS'(bits)));
  endfunction

  always_comb begin
    logic [GROUPS-1:0][MEMBERS-1:0]   members;
    logic [GROUPS-1:0][MEMBER_W-1:0]  firsts;
    logic [GROUPS-1:0]                group_any;
    logic [GROUPS-1:0]                group_after;
    logic [MEMBERS-1:0]               own;       // the pointer's group from the pointer on
    logic [GROUP_W-1:0]               ptr_group;
    logic [MEMBER_W-1:0]              ptr_member;
    logic [GROUP_W-1:0]               group;
    logic [GROUPS-1:0][MEMBERS-1:0]   firsts_hot;
    logic [MEMBERS-1:0]               own_hot;
    logic [GROUPS-1:0]                ptr_hot;
    logic [GROUPS-1:0]                group_hot;
    {ptr_group, ptr_member} = hold_ptr_r;
    members = elig_r;
    for (int g = 0; g < GROUPS; g++) begin
      firsts[g] = first_member(members[g]);
      group_any[g] = members[g] != '0;
      group_after[g] = group_any[g] && GROUP_W'(g) > ptr_group;
    end
    for (int m = 0; m < MEMBERS; m++) own[m] = members[ptr_group][m] && MEMBER_W'(m) >= ptr_member;
    group = (group_after != '0) ? first_group(group_after) : first_group(group_any);
    pick_idx = (own != '0) ? {ptr_group, first_member(own)} : {group, firsts[group]};

    // The one-hot pick is formed beside the index and not decoded from it.
    ptr_hot = GROUPS'(1) << ptr_group;
    for (int g = 0; g < GROUPS; g++) firsts_hot[g] = first_member_hot(members[g]);
    own_hot = first_member_hot(own);
    group_hot = (group_after != '0) ? first_group_hot(group_after) : first_group_hot(group_any);
    for (int g = 0; g < GROUPS; g++) begin
      for (int m = 0; m < MEMBERS; m++) begin
        pick[g*MEMBERS+m] = (own != '0) ? (ptr_hot[g] && own_hot[m]) : (group_hot[g] && firsts_hot[g][m]);
      end
    end
  end

  assign cand_chan = cand_idx_r[DQ_W-1-:CHAN_W];
  assign cand_queue = cand_idx_r[QUEUE_W-1:0];
  assign cand_drop = i_q_aborting[cand_queue] || i_chan_rst[cand_chan]
                     || (i_park_end && i_park_end_dq == (GDIE_W + QUEUE_W)'(cand_idx_r));
  assign cand_live = ((cand_r & wait_r & ~rcv_full_r) != '0) && !cand_drop;
  assign cand_woken = (cand_r & woken_r) != '0;
  assign cand_woken_twice = (cand_r & woken_twice_r) != '0;
  assign cand_rsv = (cand_r & pair_rsv_r) != '0;
  assign offer_ok = cand_live && (cand_rsv || (sh_room_r[0] && queue_room_r[cand_queue]));

  always_comb begin
    give_rsv_chan = '0;
    give_rsv_queue = '0;
    give_sh_queue = '0;
    if (give && cand_rsv) give_rsv_chan[cand_chan] = 1'b1;
    if (give && cand_rsv) give_rsv_queue[cand_chan][cand_queue] = 1'b1;
    if (give && !cand_rsv) give_sh_queue[cand_queue] = 1'b1;
    give_sh = give && !cand_rsv;
  end

  // The drops are counted as one population count per queue rather than by
  // a chain of increments, because the counts feed the cap flags.
  always_comb begin
    logic [NUM_QUEUES-1:0][NUM_DIES-1:0] drop_sh_pairs;
    logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][DIES_PER_CHAN-1:0] drop_rsv_pairs;
    drop_rsv_cnt = '0;
    for (int i = 0; i < NUM_DQ; i++) begin
      if (drop_r[i] && !hold_sh_r[i]) begin
        drop_rsv_cnt[chan_of_dq(i)] = drop_rsv_cnt[chan_of_dq(i)] + 1'b1;
      end
      drop_sh_pairs[queue_of_dq(i)][i/NUM_QUEUES] = drop_r[i] && hold_sh_r[i];
      drop_rsv_pairs[chan_of_dq(i)][queue_of_dq(i)][(i/NUM_QUEUES)%DIES_PER_CHAN] =
        drop_r[i] && !hold_sh_r[i];
    end
    for (int q = 0; q < NUM_QUEUES; q++) drop_sh_cnt[q] = SCNT_W'($countones(drop_sh_pairs[q]));
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        drop_rsv_queue[c][q] = HCNT_W'($countones(drop_rsv_pairs[c][q]));
      end
    end
    drop_sh_total = LCNT_W'($countones(drop_r & hold_sh_r));
  end

  // A hold taken in the cycle its queue starts aborting is taken, not dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      woken_r <= '0;
      woken_twice_r <= '0;
      hold_r <= '0;
      hold_sh_r <= '0;
      drop_r <= '0;
      elig_r <= '0;
      cand_r <= '0;
      cand_idx_r <= '0;
      cand_any_r <= 1'b0;
      queue_room_r <= '0;
      pair_rsv_r <= '0;
      hold_ptr_r <= '0;
      rsv_hold_r <= '0;
      sh_hold_r <= '0;
    end else begin
      wait_r <= ((wait_r & ~((give || wake) ? cand_r : '0)) | refused) & ~drop;
      woken_r <= ((woken_r | (wake ? cand_r : '0)) & ~granted) & ~drop;
      woken_twice_r <= ((woken_twice_r | ((wake && cand_woken) ? cand_r : '0)) & ~granted) & ~drop;
      hold_r <= ((hold_r & ~take_hold) | (give ? cand_r : '0)) & ~drop;
      drop_r <= ((hold_r & ~take_hold) | (give ? cand_r : '0)) & drop;
      for (int i = 0; i < NUM_DQ; i++) begin
        if (give && cand_r[i]) hold_sh_r[i] <= !cand_rsv;
      end
      elig_r <= elig;
      cand_r <= pick;
      cand_idx_r <= pick_idx;
      cand_any_r <= elig_r != '0;
      queue_room_r <= queue_room;
      pair_rsv_r <= pair_rsv;
      if (offer_turn) hold_ptr_r <= cand_idx_r + 1'b1;
      for (int c = 0; c < NUM_CHAN; c++) begin
        rsv_hold_r[c] <= rsv_hold_r[c] + HCNT_W'(give_rsv_chan[c])
                         - HCNT_W'(decide && holder[c] && !holder_sh[c]) - drop_rsv_cnt[c];
      end
      sh_hold_r <= sh_hold_r + LCNT_W'(give_sh) - LCNT_W'($countones(take_held_sh))
                   - drop_sh_total;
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
    // The shared takes pop the candidates in order, so the first pop_cnt
    // candidates are the ones granted.
    for (int r = 0; r < SH_CANDS; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (pop_cnt > LCNT_W'(r) && sh_slot_r[r] == SLOT_W'(s)) grant_hit[s] = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (take_rsv[c] && rsv_slot_r[c] == SLOT_W'(s)) grant_hit[s] = 1'b1;
        if (o_alloc_ok[c] && o_alloc_slot[c] == SLOT_W'(s)) begin
          write_hit[s] = 1'b1;
          write_ctx[s] = write_ctx[s] | alloc_ctx[c];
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
  // cycle after the free, which is the fourth after the port. The count
  // also holds the queue's shared holds, so a hold taken leaves it as it is,
  // and a dropped hold leaves it one cycle after the drop. The takes come
  // last in the cycle, so they select among counts already stepped ahead.
  // The cap flags are formed a cycle ahead from the count without this
  // cycle's takes and hold, and from the cap port, which the cap register
  // takes in the same edge. A decision follows a cycle with no decision and
  // no hold, so its flags see exactly its own count and cap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_rel_r <= '0;
      sh_rel_queue_r <= '0;
      sh_dec_r <= '0;
      shared_cnt_r <= '0;
      under_r <= '0;
    end else begin
      sh_rel_r <= free_shared;
      sh_rel_queue_r <= free_queue;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [FCNT_W-1:0]               dec;
        logic [SCNT_W-1:0]               cnt;
        logic [$clog2(NUM_CHAN+1)-1:0]   takes;
        logic [NUM_CHAN:0][SCNT_W-1:0]   cnt_step;
        dec = '0;
        for (int k = 0; k < NUM_FREE; k++) begin
          if (sh_rel_r[k] && sh_rel_queue_r[k] == QUEUE_W'(q)) dec = dec + 1'b1;
        end
        sh_dec_r[q] <= dec;
        cnt = shared_cnt_r[q] - SCNT_W'(sh_dec_r[q]) - drop_sh_cnt[q];
        for (int j = 0; j < NUM_CHAN; j++) begin
          under_r[j][q] <= (SCNT_W + 1)'(cnt) + (SCNT_W + 1)'(j) < (SCNT_W + 1)'(i_shared_cap[q]);
        end
        cnt = cnt + SCNT_W'(give_sh_queue[q]);
        for (int k = 0; k <= NUM_CHAN; k++) cnt_step[k] = cnt + SCNT_W'(k);
        takes = '0;
        for (int c = 0; c < NUM_CHAN; c++) begin
          if (take_free_sh[c] && req_queue_r[c][q]) takes = takes + 1'b1;
        end
        shared_cnt_r[q] <= cnt_step[takes];
      end
    end
  end

  // RESERVED COUNTS
  // Reserved slots and reserved holds are counted per channel and queue with
  // the lags of the shared counts. The channel and queue of a free come from
  // rel_dq_r, which registers the lookup of every free. Each channel has at
  // most one take a decision, so the flags need no steps for lower takes.
  logic [NUM_FREE-1:0]                rsv_rel_r;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][FCNT_W-1:0] rsv_dec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_rel_r <= '0;
      rsv_dec_r <= '0;
      rsv_cnt_r <= '0;
      rsv_under_r <= '0;
    end else begin
      rsv_rel_r <= free_valid_r & ~free_push_r;
      for (int c = 0; c < NUM_CHAN; c++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          logic [FCNT_W-1:0] dec;
          logic [HCNT_W-1:0] cnt;
          dec = '0;
          for (int k = 0; k < NUM_FREE; k++) begin
            if (rsv_rel_r[k] && rel_dq_r[k][DQ_W-1-:CHAN_W] == CHAN_W'(c)
                && rel_dq_r[k][QUEUE_W-1:0] == QUEUE_W'(q))
              dec = dec + 1'b1;
          end
          rsv_dec_r[c][q] <= dec;
          cnt = rsv_cnt_r[c][q] - HCNT_W'(rsv_dec_r[c][q]) - drop_rsv_queue[c][q];
          rsv_under_r[c][q] <= RCMP_W'(cnt) < RCMP_W'(i_rsv_cap);
          cnt = cnt + HCNT_W'(give_rsv_queue[c][q])
                + HCNT_W'(take_free_rsv[c] && req_queue_r[c][q]);
          rsv_cnt_r[c][q] <= cnt;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int CODES = 1 << SLOT_W;

  // Maps by slot code, so a slot number of any value indexes them in range.
  function automatic logic [CODES-1:0][CHAN_W-1:0] owner_map();
    logic [CODES-1:0][CHAN_W-1:0] m;
    for (int s = 0; s < CODES; s++) m[s] = CHAN_W'(s / BANK_SLOTS / 2);
    return m;
  endfunction

  localparam logic [CODES-1:0][CHAN_W-1:0] OWNER_MAP = owner_map();

  logic [CODES-1:0] busy_code;

  assign busy_code = CODES'(busy_r);

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan_checks
    a_rsv_owner: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take[c] && !SHARED_LOOKUP[take_slot[c]])
      |-> (OWNER_MAP[take_slot[c]] == CHAN_W'(c)))
      else $error("ilc_buf_alloc: reserved slot given to another channel");
    a_grant_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[c] |-> !busy_code[take_slot[c]])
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
      (i_alloc_req[c] && !o_alloc_ack[c])[*5] |=> o_alloc_ack[c])
      else $error("ilc_buf_alloc: request not answered within five cycles");
    a_holder_granted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decide && holder[c]) |-> take[c])
      else $error("ilc_buf_alloc: request refused while its die and queue hold a slot");
    a_holder_candidate: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decide && holder[c] && !holder_sh[c]) |-> rsv_valid_r[c])
      else $error("ilc_buf_alloc: held reserved slot missing from the candidates");
    a_hold_room_rsv: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_hold_r[c] <= rsv_free[c])
      else $error("ilc_buf_alloc: more reserved holds than free reserved slots");
    a_hold_count_rsv: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(rsv_hold_r[c]) == $countones((hold_r | drop_r) & ~hold_sh_r
                                        & (NUM_DQ'({DQ_CHAN{1'b1}}) << (c * DQ_CHAN))))
      else $error("ilc_buf_alloc: reserved hold count disagrees with the holds");

    // Frees still on their way to the counts are counted as held, and so are
    // reserved holds and holds dropped in the cycle before.
    logic [SLOTS-1:0] own_rsv;
    int               rsv_total;
    int               rsv_late;

    always_comb begin
      for (int s = 0; s < SLOTS; s++) own_rsv[s] = !SHARED_MAP[s] && OWNER_MAP[s] == CHAN_W'(c);
      rsv_total = 0;
      rsv_late = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        rsv_total += int'(rsv_cnt_r[c][q]);
        rsv_late += int'(rsv_dec_r[c][q]);
      end
      for (int k = 0; k < NUM_FREE; k++) begin
        if (rsv_rel_r[k] && rel_dq_r[k][DQ_W-1-:CHAN_W] == CHAN_W'(c)) rsv_late++;
      end
    end

    a_rsv_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones(busy_r & own_rsv) + rsv_late
        + $countones((hold_r | drop_r) & ~hold_sh_r & (NUM_DQ'({DQ_CHAN{1'b1}}) << (c * DQ_CHAN)))
        == rsv_total)
      else $error("ilc_buf_alloc: reserved counts disagree with the busy slots and holds");
    for (genvar p = 0; p < c; p++) begin : g_pair
      a_distinct: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (take[c] && take[p]) |-> (take_slot[c] != take_slot[p]))
        else $error("ilc_buf_alloc: one slot granted to two channels");
    end
  end

  for (genvar k = 0; k < NUM_FREE; k++) begin : g_free_checks
    a_free_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid_r[k] |-> busy_code[free_slot_r[k]])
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

  // Frees still on their way to the counts are counted as held, and so are
  // shared holds and holds dropped in the cycle before.
  a_shared_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(busy_r & SHARED_MAP) + $countones(sh_rel_r) + dec_total(sh_dec_r)
      + $countones((hold_r | drop_r) & hold_sh_r) == shared_total(shared_cnt_r))
    else $error("ilc_buf_alloc: shared counts disagree with the busy slots and holds");

  // The cap flags hold for decision cycles only.
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0] under_now;

  always_comb begin
    for (int j = 0; j < NUM_CHAN; j++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        under_now[j][q] = (SCNT_W + 1)'(shared_cnt_r[q]) + (SCNT_W + 1)'(j)
                          < (SCNT_W + 1)'(shared_cap_r[q]);
      end
    end
  end

  a_under_ahead: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide |-> (under_r == under_now))
    else $error("ilc_buf_alloc: cap flags formed ahead differ from the decision's counts and caps");

  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0] rsv_under_now;

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        rsv_under_now[c][q] = RCMP_W'(rsv_cnt_r[c][q]) < RCMP_W'(rsv_cap_r);
      end
    end
  end

  a_rsv_under_ahead: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide |-> (rsv_under_r == rsv_under_now))
    else $error("ilc_buf_alloc: reserved cap flags formed ahead differ from the counts and cap");
  a_hold_count_sh: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(sh_hold_r) == $countones((hold_r | drop_r) & hold_sh_r))
    else $error("ilc_buf_alloc: shared hold count disagrees with the holds");
  a_hold_room_sh: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sh_hold_r <= list_cnt_r)
    else $error("ilc_buf_alloc: more shared holds than free shared slots");
  a_wait_or_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wait_r & hold_r) == '0)
    else $error("ilc_buf_alloc: die and queue both wait and hold");
  a_drop_clear: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hold_r & drop_r) == '0)
    else $error("ilc_buf_alloc: dropped hold still held");
  a_one_action: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(decide && give) && !((decide || give) && (decided_r || gave_r)))
    else $error("ilc_buf_alloc: decision or hold on stale state");
  a_hold_waits: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (give || wake) |-> (cand_r & ~wait_r) == '0)
    else $error("ilc_buf_alloc: hold given to a die and queue that does not wait");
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
