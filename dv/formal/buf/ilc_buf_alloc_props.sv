// Ownership, cap and free-set properties of the buffer slot allocator, bound into ilc_buf_alloc.
module ilc_buf_alloc_props
  import ilc_pkg::*;
#(
  parameter int NUM_FREE = 6,
  parameter int SLOTS = NUM_SLOTS,
  parameter int RSV_BANK = RSV_PER_BANK,
  localparam int SHARED = SLOTS - NUM_CHAN * 2 * RSV_BANK,
  localparam int LIST_DEPTH = 1 << $clog2(SHARED),
  localparam int LIST_W = $clog2(LIST_DEPTH),
  localparam int LCNT_W = $clog2(SHARED + 1),
  localparam int FCNT_W = $clog2(NUM_FREE + 1),
  localparam int HCNT_W = $clog2(2 * RSV_BANK + 1),
  localparam int NUM_DQ = NUM_DIES * NUM_QUEUES,
  localparam int DQ_W = $clog2(NUM_DQ),
  localparam int PAIRS = NUM_DQ / NUM_CHAN
) (
  input logic                              i_clk,
  input logic                              i_rst_n,
  input logic [NUM_QUEUES-1:0][5:0]        i_shared_cap,
  input logic [RSV_CAP_W-1:0]              i_rsv_cap,
  input logic [NUM_QUEUES-1:0]             i_q_aborting,
  input logic [NUM_CHAN-1:0]               i_chan_rst,
  input logic                              i_park_end,
  input logic [GDIE_W+QUEUE_W-1:0]         i_park_end_dq,
  input logic [NUM_CHAN-1:0]               i_alloc_req,
  input sect_ctx_t                         i_alloc_ctx [NUM_CHAN],
  input logic [NUM_CHAN-1:0]               o_alloc_ack,
  input logic [NUM_CHAN-1:0]               o_alloc_ok,
  input logic [SLOT_W-1:0]                 o_alloc_slot [NUM_CHAN],
  input logic [NUM_FREE-1:0]               i_free_valid,
  input logic [SLOT_W-1:0]                 i_free_slot [NUM_FREE],
  input logic                              i_rcvmark_valid,
  input logic [SLOT_W-1:0]                 i_rcvmark_slot,
  input sect_ctx_t                         o_slot_ctx [SLOTS],
  input logic [SLOTS-1:0]                  o_slot_busy,
  input logic [NUM_DQ-1:0]                 o_park_wait,
  input logic [NUM_CHAN-1:0]               rcv_block,

  // ALLOCATOR STATE, FOR THE INDUCTION
  input logic [NUM_QUEUES-1:0][5:0]        rtl_shared_cnt,
  input logic [NUM_FREE-1:0]               rtl_sh_rel,
  input logic [NUM_FREE-1:0][QUEUE_W-1:0]  rtl_sh_rel_queue,
  input logic [NUM_QUEUES-1:0][FCNT_W-1:0] rtl_sh_dec,
  input logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][HCNT_W-1:0] rtl_rsv_cnt,
  input logic [NUM_FREE-1:0]               rtl_rsv_rel,
  input logic [NUM_FREE-1:0][DQ_W-1:0]     rtl_rel_dq,
  input logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][FCNT_W-1:0] rtl_rsv_dec,
  input logic [SLOT_W-1:0]                 rtl_list [LIST_DEPTH],
  input logic [LIST_W-1:0]                 rtl_head,
  input logic [LIST_W-1:0]                 rtl_tail,
  input logic [LCNT_W-1:0]                 rtl_list_cnt,
  input logic [NUM_CHAN-1:0]               rtl_sh_room,
  input logic [SLOT_W-1:0]                 rtl_sh_slot [NUM_CHAN],
  input logic [NUM_CHAN-1:0]               rtl_rsv_valid,
  input logic [SLOT_W-1:0]                 rtl_rsv_slot [NUM_CHAN],
  input logic                              rtl_decided,
  input logic [NUM_DQ-1:0]                 rtl_hold,
  input logic [NUM_DQ-1:0]                 rtl_hold_sh,
  input logic [NUM_DQ-1:0]                 rtl_drop,
  input logic [NUM_CHAN-1:0][HCNT_W-1:0]   rtl_rsv_hold,
  input logic [LCNT_W-1:0]                 rtl_sh_hold,
  input logic [NUM_CHAN-1:0]               rtl_rsv_room,
  input logic [NUM_DQ-1:0]                 rtl_woken,
  input logic [NUM_DQ-1:0]                 rtl_woken_twice,
  input logic [NUM_DQ-1:0]                 rtl_cand,
  input logic [$clog2(NUM_DQ)-1:0]         rtl_cand_idx,
  input logic                              rtl_cand_any,
  input logic [NUM_CHAN-1:0]               rtl_req,
  input logic [NUM_CHAN-1:0]               rtl_ack,
  input sect_ctx_t                         rtl_req_ctx [NUM_CHAN],
  input logic [NUM_CHAN-1:0][PAIRS-1:0]    rtl_req_pair
);

  localparam int CNT_W = 8;
  localparam int CODES = 1 << SLOT_W;
  localparam int BANK_SLOTS = SLOTS / NUM_BANKS;

  // Slot classes by slot code, built at elaboration to keep dividers out of the proof.
  function automatic logic [CODES-1:0] reserved_map();
    logic [CODES-1:0] m;
    for (int s = 0; s < CODES; s++) m[s] = s < SLOTS && (s % BANK_SLOTS) < RSV_BANK;
    return m;
  endfunction

  function automatic logic [CODES-1:0][CHAN_W:0] chan_map();
    logic [CODES-1:0][CHAN_W:0] m;
    for (int s = 0; s < CODES; s++) m[s] = (CHAN_W + 1)'((s / BANK_SLOTS) / 2);
    return m;
  endfunction

  localparam logic [CODES-1:0] RSV_MAP = reserved_map();
  localparam logic [CODES-1:0][CHAN_W:0] CHAN_MAP = chan_map();

  function automatic logic is_reserved(logic [SLOT_W-1:0] slot);
    return RSV_MAP[slot];
  endfunction

  function automatic logic [CHAN_W:0] chan_of(logic [SLOT_W-1:0] slot);
    return CHAN_MAP[slot];
  endfunction

  function automatic int dq_of(sect_ctx_t ctx);
    return (int'(ctx.chan) * DIES_PER_CHAN + int'(ctx.die)) * NUM_QUEUES + int'(ctx.queue);
  endfunction

  function automatic int dq_chan(int i);
    return i / (DIES_PER_CHAN * NUM_QUEUES);
  endfunction

  function automatic int dq_queue(int i);
    return i % NUM_QUEUES;
  endfunction

  // START
  // The formal run holds reset in its first cycle. Flops without reset start
  // from any value.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

`ifdef FORMAL
  always_comb begin
    if (!started_r) m_reset_first: assume (!i_rst_n);
  end
`endif

  // Requests of the cycle before, which the allocator registers
  logic [NUM_CHAN-1:0] req_prev_r;
  logic [NUM_CHAN-1:0] ack_prev_r;
  sect_ctx_t           ctx_prev_r [NUM_CHAN];

  // SECTORS HOLDING SLOTS
  // A slot is held from the cycle after its answer until its free.
  logic [SLOTS-1:0]                    held_r;
  logic [SLOTS-1:0][QUEUE_W-1:0]       held_queue_r;
  logic [SLOTS-1:0]                    answered;
  logic [SLOTS-1:0][QUEUE_W-1:0]       answered_queue;
  logic [SLOTS-1:0]                    freed;
  logic [SLOTS-1:0]                    holds;           // busy as the allocator must see it
  logic [SLOTS-1:0][QUEUE_W-1:0]       holds_queue;

  always_comb begin
    answered = '0;
    answered_queue = '0;
    freed = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (o_alloc_ok[c] && int'(o_alloc_slot[c]) < SLOTS) begin
        answered[o_alloc_slot[c]] = 1'b1;
        answered_queue[o_alloc_slot[c]] = i_alloc_ctx[c].queue;
      end
    end
    for (int k = 0; k < NUM_FREE; k++) begin
      if (i_free_valid[k] && int'(i_free_slot[k]) < SLOTS) freed[i_free_slot[k]] = 1'b1;
    end
    holds = held_r | answered;
    for (int s = 0; s < SLOTS; s++) begin
      holds_queue[s] = answered[s] ? answered_queue[s] : held_queue_r[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r & ~freed) | answered;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (answered[s]) held_queue_r[s] <= answered_queue[s];
    end
  end

  // HOLDS FOR PARKED JOBS
  // Reserved holds per channel and shared holds, in total and per queue. A
  // dropped hold stays in the allocator's counts for one more cycle, which
  // the counts with drops follow.
  logic [NUM_CHAN-1:0][CNT_W-1:0]   rsv_holds;
  logic [NUM_CHAN-1:0][CNT_W-1:0]   rsv_holds_late;   // with drops
  logic [CNT_W-1:0]                 sh_holds;
  logic [CNT_W-1:0]                 sh_holds_late;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] queue_holds;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] queue_holds_late;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] rsv_queue_holds;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] rsv_queue_holds_late;
  logic [NUM_DQ-1:0]                drop_cond;
  logic [NUM_DQ-1:0]                refused;
  logic [NUM_DQ-1:0]                granted;

  always_comb begin
    rsv_holds = '0;
    rsv_holds_late = '0;
    sh_holds = '0;
    sh_holds_late = '0;
    queue_holds = '0;
    queue_holds_late = '0;
    rsv_queue_holds = '0;
    rsv_queue_holds_late = '0;
    for (int i = 0; i < NUM_DQ; i++) begin
      drop_cond[i] = i_q_aborting[dq_queue(i)] || i_chan_rst[dq_chan(i)]
                     || (i_park_end && i_park_end_dq == (GDIE_W + QUEUE_W)'(i));
      if (rtl_hold[i] && !rtl_hold_sh[i]) begin
        rsv_holds[dq_chan(i)] += CNT_W'(1);
        rsv_queue_holds[dq_chan(i)][dq_queue(i)] += CNT_W'(1);
      end
      if ((rtl_hold[i] || rtl_drop[i]) && !rtl_hold_sh[i]) begin
        rsv_holds_late[dq_chan(i)] += CNT_W'(1);
        rsv_queue_holds_late[dq_chan(i)][dq_queue(i)] += CNT_W'(1);
      end
      if (rtl_hold[i] && rtl_hold_sh[i]) begin
        sh_holds += CNT_W'(1);
        queue_holds[dq_queue(i)] += CNT_W'(1);
      end
      if ((rtl_hold[i] || rtl_drop[i]) && rtl_hold_sh[i]) begin
        sh_holds_late += CNT_W'(1);
        queue_holds_late[dq_queue(i)] += CNT_W'(1);
      end
    end
    refused = '0;
    granted = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (o_alloc_ack[c] && !o_alloc_ok[c]) refused[dq_of(i_alloc_ctx[c])] = 1'b1;
      if (o_alloc_ack[c] && o_alloc_ok[c]) granted[dq_of(i_alloc_ctx[c])] = 1'b1;
    end
  end

  // Requests that hold a slot, seen at the decision and checked at the answer.
  logic [NUM_CHAN-1:0] holder_r;
  logic [NUM_CHAN-1:0] holder_sh_r;
  logic [NUM_DQ-1:0]   hold_prev_r;
  logic [NUM_DQ-1:0]   drop_prev_r;
  logic [NUM_DQ-1:0]   wait_prev_r;
  logic [NUM_DQ-1:0]   refused_prev_r;
  logic [NUM_DQ-1:0]   granted_prev_r;
  logic [NUM_DQ-1:0]   woken_prev_r;     // offered without a hold since the last grant
  logic [NUM_DQ-1:0]   woken;
  logic [NUM_DQ-1:0]   woken_twice_prev_r;
  logic [NUM_DQ-1:0]   woken_twice;

  // Cleared by reset, so the first cycle after it checks nothing stale.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      holder_r[c] <= i_rst_n && i_alloc_req[c] && rtl_hold[dq_of(i_alloc_ctx[c])];
      holder_sh_r[c] <= rtl_hold_sh[dq_of(i_alloc_ctx[c])];
    end
    hold_prev_r <= i_rst_n ? rtl_hold : '0;
    drop_prev_r <= drop_cond;
    wait_prev_r <= i_rst_n ? o_park_wait : '0;
    refused_prev_r <= i_rst_n ? refused : '0;
    granted_prev_r <= i_rst_n ? granted : '0;
    woken_prev_r <= i_rst_n ? woken : '0;
    woken_twice_prev_r <= i_rst_n ? woken_twice : '0;
  end

  // SHARED SLOTS PER QUEUE
  logic [NUM_QUEUES-1:0][CNT_W-1:0] held_shared;       // before this cycle's answers
  logic [NUM_QUEUES-1:0][CNT_W-1:0] holds_shared;      // with them
  logic [NUM_QUEUES-1:0][CNT_W-1:0] new_shared;

  always_comb begin
    held_shared = '0;
    holds_shared = '0;
    new_shared = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!is_reserved(SLOT_W'(s))) begin
        if (held_r[s]) held_shared[held_queue_r[s]] += CNT_W'(1);
        if (holds[s]) holds_shared[holds_queue[s]] += CNT_W'(1);
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (o_alloc_ok[c] && !is_reserved(o_alloc_slot[c])) new_shared[i_alloc_ctx[c].queue] += CNT_W'(1);
    end
  end

  // RECENT SHARED FREES
  // A free reaches the allocator's shared count in the third cycle after
  // it, so frees of the two cycles before still count as held.
  logic [NUM_QUEUES-1:0][CNT_W-1:0] freed_shared;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] freed_shared_1_r;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] freed_shared_2_r;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] late_shared;      // holds_shared as the allocator counts it

  always_comb begin
    freed_shared = '0;
    for (int k = 0; k < NUM_FREE; k++) begin
      if (i_free_valid[k] && int'(i_free_slot[k]) < SLOTS && !is_reserved(i_free_slot[k])) begin
        freed_shared[held_queue_r[i_free_slot[k]]] += CNT_W'(1);
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      late_shared[q] = holds_shared[q] + freed_shared_1_r[q] + freed_shared_2_r[q] + queue_holds_late[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_shared_1_r <= '0;
      freed_shared_2_r <= '0;
    end else begin
      freed_shared_1_r <= freed_shared;
      freed_shared_2_r <= freed_shared_1_r;
    end
  end

  // RESERVED SLOTS PER CHANNEL AND QUEUE
  // Counted against RSV_CAP with the same lags as the shared slots.
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] held_rsv;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] holds_rsv;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] freed_rsv;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] freed_rsv_1_r;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] freed_rsv_2_r;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] late_rsv;

  always_comb begin
    held_rsv = '0;
    holds_rsv = '0;
    freed_rsv = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (is_reserved(SLOT_W'(s))) begin
        if (held_r[s]) held_rsv[chan_of(SLOT_W'(s))][held_queue_r[s]] += CNT_W'(1);
        if (holds[s]) holds_rsv[chan_of(SLOT_W'(s))][holds_queue[s]] += CNT_W'(1);
      end
    end
    for (int k = 0; k < NUM_FREE; k++) begin
      if (i_free_valid[k] && int'(i_free_slot[k]) < SLOTS && is_reserved(i_free_slot[k])) begin
        freed_rsv[chan_of(i_free_slot[k])][held_queue_r[i_free_slot[k]]] += CNT_W'(1);
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        late_rsv[c][q] = holds_rsv[c][q] + freed_rsv_1_r[c][q] + freed_rsv_2_r[c][q]
                         + rsv_queue_holds_late[c][q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_rsv_1_r <= '0;
      freed_rsv_2_r <= '0;
    end else begin
      freed_rsv_1_r <= freed_rsv;
      freed_rsv_2_r <= freed_rsv_1_r;
    end
  end

  // DECISION CYCLE
  // Candidates and caps are registered, so a decision sees the slots held
  // and the caps of one cycle before it. The answer arrives in the cycle
  // after the decision.
  logic [SLOTS-1:0]                 holds_prev_r;
  logic [SLOTS-1:0]                 seen_r;            // holds as the decision saw it
  logic [NUM_QUEUES-1:0][CNT_W-1:0] count_r;           // shared holds at the decision
  logic [NUM_QUEUES-1:0][5:0]       cap_prev_r;
  logic [NUM_QUEUES-1:0][5:0]       cap_r;             // caps the decision saw
  logic [NUM_CHAN-1:0]              open_r;            // not held back by the recovery cap
  logic [NUM_CHAN-1:0][CNT_W-1:0]   rsv_holds_prev_r;
  logic [NUM_CHAN-1:0][CNT_W-1:0]   rsv_holds_seen_r;  // reserved holds the decision saw
  logic [CNT_W-1:0]                 sh_holds_prev_r;
  logic [CNT_W-1:0]                 sh_holds_seen_r;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] queue_holds_r;     // true shared holds at the decision
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] rsv_count_r;  // reserved slots and holds at the decision
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] rsv_queue_holds_r;
  logic [RSV_CAP_W-1:0]             rsv_cap_prev_r;
  logic [RSV_CAP_W-1:0]             rsv_cap_r;

  // Candidates are cleared by reset, so the first decision after it sees
  // every slot held.
  always_ff @(posedge i_clk) begin
    holds_prev_r <= i_rst_n ? holds : '1;
    seen_r <= holds_prev_r;
    count_r <= late_shared;
    cap_prev_r <= i_shared_cap;
    cap_r <= cap_prev_r;
    open_r <= ~rcv_block;
    rsv_holds_prev_r <= rsv_holds_late;
    rsv_holds_seen_r <= rsv_holds_prev_r;
    sh_holds_prev_r <= sh_holds_late;
    sh_holds_seen_r <= sh_holds_prev_r;
    queue_holds_r <= queue_holds;
    rsv_count_r <= late_rsv;
    rsv_queue_holds_r <= rsv_queue_holds;
    rsv_cap_prev_r <= i_rsv_cap;
    rsv_cap_r <= rsv_cap_prev_r;
  end

  // ANSWER CHECKS
  logic [NUM_CHAN-1:0] rsv_own;
  logic [NUM_CHAN-1:0] slot_free;
  logic [NUM_CHAN-1:0] distinct;
  logic [NUM_CHAN-1:0] rsv_first;
  logic [NUM_CHAN-1:0] refuse_ok;
  logic [NUM_CHAN-1:0] hold_grant;
  logic [NUM_CHAN-1:0] rsv_cap_ok;
  logic [NUM_QUEUES-1:0] cap_ok;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] new_free_shared;  // shared answers without a hold

  always_comb begin
    new_free_shared = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      logic              any_rsv;
      logic [CNT_W-1:0]  free_rsv;
      logic [CNT_W-1:0]  free_shared;
      logic [CNT_W-1:0]  lower_shared;
      logic [CNT_W-1:0]  lower_queue;
      logic              at_cap;
      logic              rsv_at_cap;
      int                q;
      q = int'(i_alloc_ctx[c].queue);
      rsv_own[c] = !o_alloc_ok[c] || !is_reserved(o_alloc_slot[c]) || chan_of(o_alloc_slot[c]) == (CHAN_W + 1)'(c);
      slot_free[c] = !o_alloc_ok[c] || (int'(o_alloc_slot[c]) < SLOTS && !held_r[o_alloc_slot[c]]);
      distinct[c] = 1'b1;
      lower_shared = '0;
      lower_queue = '0;
      for (int p = 0; p < c; p++) begin
        if (o_alloc_ok[c] && o_alloc_ok[p] && o_alloc_slot[c] == o_alloc_slot[p]) distinct[c] = 1'b0;
        if (o_alloc_ok[p] && !holder_r[p] && !is_reserved(o_alloc_slot[p])) begin
          lower_shared += CNT_W'(1);
          if (i_alloc_ctx[p].queue == i_alloc_ctx[c].queue) lower_queue += CNT_W'(1);
        end
      end
      free_rsv = '0;
      free_shared = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (!seen_r[s] && is_reserved(SLOT_W'(s)) && chan_of(SLOT_W'(s)) == (CHAN_W + 1)'(c)) free_rsv += CNT_W'(1);
        if (!seen_r[s] && !is_reserved(SLOT_W'(s))) free_shared += CNT_W'(1);
      end
      any_rsv = free_rsv > rsv_holds_seen_r[c];
      at_cap = count_r[i_alloc_ctx[c].queue] + lower_queue >= CNT_W'(cap_r[i_alloc_ctx[c].queue]);
      rsv_at_cap = rsv_count_r[c][q] >= CNT_W'(rsv_cap_r);
      rsv_first[c] = !o_alloc_ok[c] || is_reserved(o_alloc_slot[c]) || holder_r[c] || !any_rsv || rsv_at_cap;
      refuse_ok[c] = !(o_alloc_ack[c] && !o_alloc_ok[c] && open_r[c])
                     || ((!any_rsv || rsv_at_cap) && (at_cap || free_shared <= sh_holds_seen_r + lower_shared));
      rsv_cap_ok[c] = !o_alloc_ok[c] || holder_r[c] || !is_reserved(o_alloc_slot[c])
                      || held_rsv[c][q] + rsv_queue_holds_r[c][q] < CNT_W'(rsv_cap_r);
      hold_grant[c] = !(o_alloc_ack[c] && holder_r[c])
                      || (o_alloc_ok[c] && is_reserved(o_alloc_slot[c]) == !holder_sh_r[c]);
      if (o_alloc_ok[c] && !holder_r[c] && !is_reserved(o_alloc_slot[c])) begin
        new_free_shared[i_alloc_ctx[c].queue] += CNT_W'(1);
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cap_ok[q] = (new_free_shared[q] == '0)
                  || (held_shared[q] + queue_holds_r[q] + new_free_shared[q] <= CNT_W'(cap_r[q]));
    end
  end

  // HOLD CHECKS
  // Held slots stay free for their holders: a channel keeps at least as many
  // free reserved slots as it has reserved holds, and the shared pool as many
  // free slots as there are shared holds. A hold ends only by its own
  // grant or a drop. A wait bit rises only after a refusal of its die and
  // queue, and never while the pair holds a slot.
  logic hold_kept;
  logic hold_taken;
  logic hold_cap;
  logic wait_ok;
  logic offer_ok;

  // A reserved hold is given from the counts of the cycle before the offer
  // and RSV_CAP of the cycle before that, and only below that cap.
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] late_rsv_1_r;
  logic [NUM_CHAN-1:0][NUM_QUEUES-1:0][CNT_W-1:0] late_rsv_2_r;
  logic [RSV_CAP_W-1:0]                           rsv_cap_3_r;

  always_ff @(posedge i_clk) begin
    late_rsv_1_r <= late_rsv;
    late_rsv_2_r <= late_rsv_1_r;
    rsv_cap_3_r <= rsv_cap_r;
  end

  always_comb begin
    logic [CNT_W-1:0] free_sh;
    hold_kept = 1'b1;
    free_sh = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!holds[s] && !is_reserved(SLOT_W'(s))) free_sh += CNT_W'(1);
    end
    if (sh_holds > free_sh) hold_kept = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      logic [CNT_W-1:0] free_rsv;
      free_rsv = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (!holds[s] && is_reserved(SLOT_W'(s)) && chan_of(SLOT_W'(s)) == (CHAN_W + 1)'(c)) free_rsv += CNT_W'(1);
      end
      if (rsv_holds[c] > free_rsv) hold_kept = 1'b0;
    end

    hold_cap = 1'b1;
    for (int i = 0; i < NUM_DQ; i++) begin
      if (rtl_hold[i] && !hold_prev_r[i] && !rtl_hold_sh[i]
          && late_rsv_2_r[dq_chan(i)][dq_queue(i)] >= CNT_W'(rsv_cap_3_r))
        hold_cap = 1'b0;
    end

    hold_taken = 1'b1;
    for (int i = 0; i < NUM_DQ; i++) begin
      int c;
      c = dq_chan(i);
      if (hold_prev_r[i] && !rtl_hold[i] && !drop_prev_r[i]
          && !(o_alloc_ack[c] && o_alloc_ok[c] && dq_of(i_alloc_ctx[c]) == i))
        hold_taken = 1'b0;
    end

    // An offer lowers a wait bit. The first two after a grant come without
    // a hold, and the next one with a hold.
    offer_ok = 1'b1;
    for (int i = 0; i < NUM_DQ; i++) begin
      logic fell;
      logic rose;
      fell = wait_prev_r[i] && !o_park_wait[i] && !drop_prev_r[i];
      rose = rtl_hold[i] && !hold_prev_r[i];
      if (rose && !(fell && woken_twice_prev_r[i])) offer_ok = 1'b0;
      if (fell && !rose && woken_twice_prev_r[i]) offer_ok = 1'b0;
      woken[i] = (woken_prev_r[i] || (fell && !rose)) && !granted_prev_r[i] && !drop_prev_r[i];
      woken_twice[i] = (woken_twice_prev_r[i] || (fell && !rose && woken_prev_r[i])) && !granted_prev_r[i]
                       && !drop_prev_r[i];
    end

    wait_ok = (o_park_wait & rtl_hold) == '0
              && (o_park_wait & ~wait_prev_r & ~refused_prev_r) == '0
              && (refused_prev_r & ~drop_prev_r & ~o_park_wait) == '0;
  end

  // INDUCTION INVARIANTS
  // The shared free list holds exactly the free shared slots, each once,
  // and the candidates copy its head and the free reserved slots.
  logic state_ok;
  logic list_ok;
  logic cand_ok;
  logic [SLOT_W-1:0] window [LIST_DEPTH];

  always_comb begin
    logic [LCNT_W:0] free_shared_now;
    logic [LCNT_W:0] free_shared_prev;
    state_ok = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [CNT_W-1:0] rel;
      rel = '0;
      for (int k = 0; k < NUM_FREE; k++) begin
        if (rtl_sh_rel[k] && rtl_sh_rel_queue[k] == QUEUE_W'(q)) rel += CNT_W'(1);
      end
      if (CNT_W'(rtl_shared_cnt[q]) != late_shared[q] || rel != freed_shared_1_r[q]
          || CNT_W'(rtl_sh_dec[q]) != freed_shared_2_r[q])
        state_ok = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (held_r[s] && o_slot_ctx[s].queue != held_queue_r[s]) state_ok = 1'b0;
      if (held_r[s] && is_reserved(SLOT_W'(s)) && (CHAN_W + 1)'(o_slot_ctx[s].chan) != chan_of(SLOT_W'(s)))
        state_ok = 1'b0;
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [CNT_W-1:0] rel;
        rel = '0;
        for (int k = 0; k < NUM_FREE; k++) begin
          if (rtl_rsv_rel[k] && rtl_rel_dq[k][DQ_W-1-:CHAN_W] == CHAN_W'(c)
              && rtl_rel_dq[k][QUEUE_W-1:0] == QUEUE_W'(q))
            rel += CNT_W'(1);
        end
        if (CNT_W'(rtl_rsv_cnt[c][q]) != late_rsv[c][q] || rel != freed_rsv_1_r[c][q]
            || CNT_W'(rtl_rsv_dec[c][q]) != freed_rsv_2_r[c][q])
          state_ok = 1'b0;
      end
    end
    if ((rtl_hold & rtl_drop) != '0 || CNT_W'(rtl_sh_hold) != sh_holds_late) state_ok = 1'b0;
    if (rtl_woken != woken || rtl_woken_twice != woken_twice || (woken_twice & ~woken) != '0) state_ok = 1'b0;
    if (rtl_cand != '0 && rtl_cand != (NUM_DQ'(1) << rtl_cand_idx)) state_ok = 1'b0;
    if (rtl_cand_any != (rtl_cand != '0)) state_ok = 1'b0;
    if (rtl_req != req_prev_r || rtl_ack != ack_prev_r) state_ok = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (rtl_req[c] && rtl_req_ctx[c] != ctx_prev_r[c]) state_ok = 1'b0;
      if (rtl_req[c] && rtl_req_pair[c] != (PAIRS'(1) << (int'(ctx_prev_r[c].die) * NUM_QUEUES + int'(ctx_prev_r[c].queue))))
        state_ok = 1'b0;
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (CNT_W'(rtl_rsv_hold[c]) != rsv_holds_late[c]) state_ok = 1'b0;
    end

    free_shared_now = 0;
    free_shared_prev = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!is_reserved(SLOT_W'(s)) && !holds[s]) free_shared_now++;
      if (!is_reserved(SLOT_W'(s)) && !holds_prev_r[s]) free_shared_prev++;
    end
    list_ok = int'(rtl_list_cnt) == free_shared_now && rtl_tail == rtl_head + LIST_W'(rtl_list_cnt)
              && int'(sh_holds_late) <= free_shared_now;
    for (int i = 0; i < LIST_DEPTH; i++) window[i] = rtl_list[rtl_head + LIST_W'(i)];
    for (int s = 0; s < SLOTS; s++) begin
      logic [LCNT_W-1:0] seen;
      seen = '0;
      for (int i = 0; i < LIST_DEPTH; i++) begin
        if (i < int'(rtl_list_cnt) && window[i] == SLOT_W'(s)) seen += LCNT_W'(1);
      end
      if (seen != LCNT_W'(!is_reserved(SLOT_W'(s)) && !holds[s])) list_ok = 1'b0;
    end

    cand_ok = ((o_alloc_ack == '0) || rtl_decided) && ((o_alloc_ok & ~o_alloc_ack) == '0)
              && (rtl_decided || (holds & ~holds_prev_r) == '0);
    for (int c = 0; c < NUM_CHAN; c++) begin
      logic any_rsv;
      logic [CNT_W-1:0] free_rsv_prev;
      logic [CNT_W-1:0] free_rsv_now;
      any_rsv = 1'b0;
      free_rsv_prev = '0;
      free_rsv_now = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (!holds_prev_r[s] && is_reserved(SLOT_W'(s)) && chan_of(SLOT_W'(s)) == (CHAN_W + 1)'(c)) begin
          any_rsv = 1'b1;
          free_rsv_prev += CNT_W'(1);
        end
        if (!holds[s] && is_reserved(SLOT_W'(s)) && chan_of(SLOT_W'(s)) == (CHAN_W + 1)'(c)) free_rsv_now += CNT_W'(1);
      end
      if (rtl_rsv_valid[c] != any_rsv) cand_ok = 1'b0;
      if (rtl_rsv_room[c] != (free_rsv_prev > rsv_holds_prev_r[c])) cand_ok = 1'b0;
      if (rtl_sh_room[c] != (int'(free_shared_prev) > int'(sh_holds_prev_r) + c)) cand_ok = 1'b0;
      if (rsv_holds_late[c] > free_rsv_now) cand_ok = 1'b0;
      if (rtl_rsv_valid[c] && (!is_reserved(rtl_rsv_slot[c]) || chan_of(rtl_rsv_slot[c]) != (CHAN_W + 1)'(c)
                               || int'(rtl_rsv_slot[c]) >= SLOTS))
        cand_ok = 1'b0;
      if (!rtl_decided && rtl_rsv_valid[c] && holds[rtl_rsv_slot[c]]) cand_ok = 1'b0;
      if (!rtl_decided && int'(free_shared_prev) > c && rtl_sh_slot[c] != rtl_list[rtl_head + LIST_W'(c)]) cand_ok = 1'b0;
    end
  end

  // ENVIRONMENT
  // Sequencer c names channel c and holds its request with its context
  // until the answer. Only a slot's owner frees or marks it, from the cycle
  // after the answer, and never two ports one slot.
  logic [NUM_CHAN-1:0] req_ok;
  logic [NUM_FREE-1:0] free_ok;
  logic                mark_ok;

  always_ff @(posedge i_clk) begin
    req_prev_r <= i_rst_n ? i_alloc_req : '0;
    ack_prev_r <= i_rst_n ? o_alloc_ack : '0;
    ctx_prev_r <= i_alloc_ctx;
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      req_ok[c] = (!i_alloc_req[c] || i_alloc_ctx[c].chan == CHAN_W'(c))
                  && (!req_prev_r[c] || ack_prev_r[c] || (i_alloc_req[c] && i_alloc_ctx[c] == ctx_prev_r[c]));
    end
    for (int k = 0; k < NUM_FREE; k++) begin
      free_ok[k] = !i_free_valid[k] || (int'(i_free_slot[k]) < SLOTS && held_r[i_free_slot[k]]);
      for (int p = 0; p < k; p++) begin
        if (i_free_valid[k] && i_free_valid[p] && i_free_slot[k] == i_free_slot[p]) free_ok[k] = 1'b0;
      end
    end
    mark_ok = !i_rcvmark_valid || (int'(i_rcvmark_slot) < SLOTS && held_r[i_rcvmark_slot]);
  end

`ifdef FORMAL
  logic checking;

  assign checking = started_r && i_rst_n;

  always_comb begin
    if (checking) begin
      m_free: assume (&free_ok);
      m_mark: assume (mark_ok);
      m_req: assume (&req_ok);
    end
  end

  // PROPERTIES
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
    always_comb if (checking) a_rsv_own: assert (rsv_own[c]);
    always_comb if (checking) a_slot_free: assert (slot_free[c]);
    always_comb if (checking) a_distinct: assert (distinct[c]);
    always_comb if (checking) a_rsv_first: assert (rsv_first[c]);
    always_comb if (checking) a_refuse: assert (refuse_ok[c]);
    always_comb if (checking) a_rsv_cap: assert (rsv_cap_ok[c]);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_comb if (checking) a_cap: assert (cap_ok[q]);
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_hold
    always_comb if (checking) a_hold_grant: assert (hold_grant[c]);
  end

  always_comb if (checking) a_hold_kept: assert (hold_kept);
  always_comb if (checking) a_hold_taken: assert (hold_taken);
  always_comb if (checking) a_hold_cap: assert (hold_cap);
  always_comb if (checking) a_wait: assert (wait_ok);
  always_comb if (checking) a_offer: assert (offer_ok);
  always_comb if (checking) a_busy: assert (o_slot_busy == holds);
  always_comb if (checking) a_state: assert (state_ok);
  always_comb if (checking) a_list: assert (list_ok);
  always_comb if (checking) a_cand: assert (cand_ok);
`else
  // SIMULATION
  // The environment rules are checked as assertions on the testbench.
  m_req: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> &req_ok)
    else $error("ilc_buf_alloc_props: request dropped, changed or misnamed before its answer");
  m_free: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid != '0 |-> &free_ok)
    else $error("ilc_buf_alloc_props: free of a slot that no sector holds");
  m_mark: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rcvmark_valid |-> mark_ok)
    else $error("ilc_buf_alloc_props: mark of a slot that no sector holds");

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
    a_rsv_own: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_alloc_ok[c] && is_reserved(o_alloc_slot[c])) |-> chan_of(o_alloc_slot[c]) == (CHAN_W + 1)'(c))
      else $error("ilc_buf_alloc_props: reserved slot %0d given to channel %0d", o_alloc_slot[c], c);
    a_slot_free: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_ok[c] |-> slot_free[c])
      else $error("ilc_buf_alloc_props: slot %0d given while held", o_alloc_slot[c]);
    a_distinct: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_ok[c] |-> distinct[c])
      else $error("ilc_buf_alloc_props: slot %0d given to two channels", o_alloc_slot[c]);
    a_rsv_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_alloc_ok[c] && !is_reserved(o_alloc_slot[c])) |-> rsv_first[c])
      else $error("ilc_buf_alloc_props: shared slot given to channel %0d with a reserved slot free", c);
    a_refuse: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_alloc_ack[c] && !o_alloc_ok[c] && open_r[c]) |-> refuse_ok[c])
      else $error("ilc_buf_alloc_props: channel %0d refused with a slot free", c);
    a_rsv_cap: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_ok[c] |-> rsv_cap_ok[c])
      else $error("ilc_buf_alloc_props: channel %0d gave reserved slot %0d past RSV_CAP", c, o_alloc_slot[c]);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_cap: assert property (@(posedge i_clk) disable iff (!i_rst_n) new_shared[q] != '0 |-> cap_ok[q])
      else $error("ilc_buf_alloc_props: queue %0d given shared slots past its cap", q);
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_hold
    a_hold_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> hold_grant[c])
      else $error("ilc_buf_alloc_props: channel %0d refused or given the wrong kind while holding a slot", c);
  end

  a_hold_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_kept)
    else $error("ilc_buf_alloc_props: a held slot was given to another request");
  a_hold_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> hold_taken)
    else $error("ilc_buf_alloc_props: a hold ended without its own grant or a drop");
  a_hold_cap: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n, 3) |-> hold_cap)
    else $error("ilc_buf_alloc_props: reserved hold given to a queue at RSV_CAP");
  a_wait: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> wait_ok)
    else $error("ilc_buf_alloc_props: park wait bit set or kept against its refusals and holds");
  a_offer: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> offer_ok)
    else $error("ilc_buf_alloc_props: hold given at a first or second offer, or a third offer without a hold");
  a_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_slot_busy == holds)
    else $error("ilc_buf_alloc_props: busy slots differ from the slots held");
  a_state: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> state_ok)
    else $error("ilc_buf_alloc_props: shared counts or slot table differ from the slots held");
  a_list: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> list_ok)
    else $error("ilc_buf_alloc_props: free list differs from the free shared slots");
  a_cand: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> cand_ok)
    else $error("ilc_buf_alloc_props: candidates differ from the free slots");
`endif

endmodule

// The frees are taken behind the allocator's input register, where the slot
// table sees them.
bind ilc_buf_alloc ilc_buf_alloc_props #(
  .NUM_FREE (NUM_FREE),
  .SLOTS    (SLOTS),
  .RSV_BANK (RSV_BANK)
) u_props (
  .i_clk            (i_clk),
  .i_rst_n          (i_rst_n),
  .i_shared_cap     (i_shared_cap),
  .i_rsv_cap        (i_rsv_cap),
  .i_q_aborting     (i_q_aborting),
  .i_chan_rst       (i_chan_rst),
  .i_park_end       (i_park_end),
  .i_park_end_dq    (i_park_end_dq),
  .i_alloc_req      (i_alloc_req),
  .i_alloc_ctx      (i_alloc_ctx),
  .o_alloc_ack      (o_alloc_ack),
  .o_alloc_ok       (o_alloc_ok),
  .o_alloc_slot     (o_alloc_slot),
  .i_free_valid     (free_valid_r),
  .i_free_slot      (free_slot_r),
  .i_rcvmark_valid  (i_rcvmark_valid),
  .i_rcvmark_slot   (i_rcvmark_slot),
  .o_slot_ctx       (o_slot_ctx),
  .o_slot_busy      (o_slot_busy),
  .o_park_wait      (o_park_wait),
  .rcv_block        (rcv_block),
  .rtl_shared_cnt   (shared_cnt_r),
  .rtl_sh_rel       (sh_rel_r),
  .rtl_sh_rel_queue (sh_rel_queue_r),
  .rtl_sh_dec       (sh_dec_r),
  .rtl_rsv_cnt      (rsv_cnt_r),
  .rtl_rsv_rel      (rsv_rel_r),
  .rtl_rel_dq       (rel_dq_r),
  .rtl_rsv_dec      (rsv_dec_r),
  .rtl_list         (list_r),
  .rtl_head         (head_r),
  .rtl_tail         (tail_r),
  .rtl_list_cnt     (list_cnt_r),
  .rtl_sh_room      (sh_room_r),
  .rtl_sh_slot      (sh_slot_r),
  .rtl_rsv_valid    (rsv_valid_r),
  .rtl_rsv_slot     (rsv_slot_r),
  .rtl_decided      (decided_r),
  .rtl_hold         (hold_r),
  .rtl_hold_sh      (hold_sh_r),
  .rtl_drop         (drop_r),
  .rtl_rsv_hold     (rsv_hold_r),
  .rtl_sh_hold      (sh_hold_r),
  .rtl_rsv_room     (rsv_room_r),
  .rtl_woken        (woken_r),
  .rtl_woken_twice  (woken_twice_r),
  .rtl_cand         (cand_r),
  .rtl_cand_idx     (cand_idx_r),
  .rtl_cand_any     (cand_any_r),
  .rtl_req          (req_r),
  .rtl_ack          (ack_r),
  .rtl_req_ctx      (alloc_ctx),
  .rtl_req_pair     (req_pair_r)
);
