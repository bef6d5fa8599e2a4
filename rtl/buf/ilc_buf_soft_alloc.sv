// Soft slot allocator: a reserved soft slot per channel and four shared ones under per-queue caps.
module ilc_buf_soft_alloc
  import ilc_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic [NUM_QUEUES-1:0]     i_ss_req,
  input  logic [CHAN_W-1:0]         i_ss_chan [NUM_QUEUES],
  input  logic [NUM_QUEUES-1:0][2:0] i_soft_cap,
  output logic                      o_ss_grant,
  output logic [QUEUE_W-1:0]        o_ss_grant_q,
  output logic [SOFT_W-1:0]         o_ss_grant_slot,
  input  logic                      i_ss_free_valid,
  input  logic [SOFT_W-1:0]         i_ss_free_slot
);

  localparam int SOFT_SHARED = NUM_SOFT_SLOTS - SOFT_RSV;
  localparam int HELD_W = $clog2(SOFT_SHARED + 1);

  // Round-robin search from a pointer
  function automatic logic [QUEUE_W:0] rr_first(logic [NUM_QUEUES-1:0] want, logic [QUEUE_W-1:0] ptr);
    logic [2*NUM_QUEUES-1:0] twice;
    logic [QUEUE_W:0] found;
    twice = {want, want} >> ptr;
    found = '0;
    for (int k = NUM_QUEUES - 1; k >= 0; k--) begin
      if (twice[k]) found = {1'b1, ptr + QUEUE_W'(k)};
    end
    return found;
  endfunction

  // SLOT STATE
  logic [NUM_SOFT_SLOTS-1:0]         busy_r;
  logic [QUEUE_W-1:0]                owner_r [NUM_SOFT_SLOTS];
  logic [NUM_QUEUES-1:0][HELD_W-1:0] held_r;
  logic [QUEUE_W-1:0]                ptr_r;           // shared slots
  logic [QUEUE_W-1:0]                rsv_ptr_r [SOFT_RSV];
  logic                              last_valid_r;
  logic [QUEUE_W-1:0]                last_q_r;

  // ELIGIBLE QUEUES
  // The grant pops the head in its own cycle, and the request may still show
  // the popped head in the next one, so the queue granted last is skipped then.
  logic [SOFT_SHARED-1:0]            sh_free;
  logic [NUM_QUEUES-1:0]             rsv_ok;
  logic [NUM_QUEUES-1:0]             sh_ok;
  logic [NUM_QUEUES-1:0]             eligible;

  assign sh_free = ~busy_r[NUM_SOFT_SLOTS-1:SOFT_RSV];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      rsv_ok[q] = !busy_r[SOFT_W'(i_ss_chan[q])];
      sh_ok[q] = (sh_free != '0) && ({1'b0, held_r[q]} < (HELD_W + 1)'(i_soft_cap[q]));
      eligible[q] = i_ss_req[q] && (rsv_ok[q] || sh_ok[q])
                    && !(last_valid_r && last_q_r == QUEUE_W'(q));
    end
  end

  // ROUND-ROBIN PICK
  // Every reserved slot and the shared pool have their own pointer, moved
  // only by their own grants. A single pointer moved by grants of other slots
  // can pass over a queue that may take only its channel's reserved slot
  // every time that slot comes free. Reserved slots go first, and one not
  // granted in this cycle stays free for the next.
  logic                              pick_valid;
  logic [QUEUE_W-1:0]                pick_q;
  logic                              pick_rsv;
  logic [SOFT_W-1:0]                 pick_slot;
  logic [SOFT_RSV-1:0]               rsv_found;
  logic [QUEUE_W-1:0]                rsv_q [SOFT_RSV];
  logic                              sh_found;
  logic [QUEUE_W-1:0]                sh_q;

  always_comb begin
    logic [NUM_QUEUES-1:0] want;
    for (int c = 0; c < SOFT_RSV; c++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        want[q] = eligible[q] && rsv_ok[q] && (SOFT_W'(i_ss_chan[q]) == SOFT_W'(c));
      end
      {rsv_found[c], rsv_q[c]} = rr_first(want, rsv_ptr_r[c]);
    end
    {sh_found, sh_q} = rr_first(eligible & ~rsv_ok, ptr_r);

    pick_valid = sh_found;
    pick_q = sh_q;
    pick_rsv = 1'b0;
    pick_slot = SOFT_W'(SOFT_RSV) + SOFT_W'(low_index(LOW_BITS'(sh_free)));
    for (int c = SOFT_RSV - 1; c >= 0; c--) begin
      if (rsv_found[c]) begin
        pick_valid = 1'b1;
        pick_q = rsv_q[c];
        pick_rsv = 1'b1;
        pick_slot = SOFT_W'(c);
      end
    end
  end

  // GRANT AND STATE
  logic                              free_sh;
  logic [QUEUE_W-1:0]                free_owner;

  assign free_sh = i_ss_free_valid && (i_ss_free_slot >= SOFT_W'(SOFT_RSV));
  assign free_owner = owner_r[i_ss_free_slot];

  assign o_ss_grant = pick_valid && i_rst_n;
  assign o_ss_grant_q = pick_q;
  assign o_ss_grant_slot = pick_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      last_q_r <= '0;
      busy_r <= '0;
      held_r <= '0;
      ptr_r <= '0;
      for (int c = 0; c < SOFT_RSV; c++) rsv_ptr_r[c] <= '0;
      for (int s = 0; s < NUM_SOFT_SLOTS; s++) owner_r[s] <= '0;
    end else begin
      last_valid_r <= pick_valid;
      last_q_r <= pick_q;
      for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
        if (pick_valid && pick_slot == SOFT_W'(s)) begin
          busy_r[s] <= 1'b1;
          owner_r[s] <= pick_q;
        end else if (i_ss_free_valid && i_ss_free_slot == SOFT_W'(s)) begin
          busy_r[s] <= 1'b0;
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic take;
        logic drop;
        take = pick_valid && !pick_rsv && pick_q == QUEUE_W'(q);
        drop = free_sh && free_owner == QUEUE_W'(q);
        if (take && !drop) held_r[q] <= held_r[q] + 1'b1;
        if (drop && !take) held_r[q] <= held_r[q] - 1'b1;
      end
      if (pick_valid && !pick_rsv) ptr_r <= pick_q + 1'b1;
      for (int c = 0; c < SOFT_RSV; c++) begin
        if (pick_valid && pick_rsv && pick_slot == SOFT_W'(c)) rsv_ptr_r[c] <= pick_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic int held_total(logic [NUM_QUEUES-1:0][HELD_W-1:0] held);
    int sum;
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) sum += int'(held[q]);
    return sum;
  endfunction

  a_grant_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid |-> !busy_r[pick_slot])
    else $error("ilc_buf_soft_alloc: soft slot %0d granted while held", pick_slot);
  a_free_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ss_free_valid |-> busy_r[i_ss_free_slot])
    else $error("ilc_buf_soft_alloc: free of soft slot %0d, which is not held", i_ss_free_slot);
  a_rsv_chan: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pick_valid && pick_slot < SOFT_W'(SOFT_RSV)) |-> (pick_slot == SOFT_W'(i_ss_chan[pick_q])))
    else $error("ilc_buf_soft_alloc: reserved soft slot %0d given to channel %0d", pick_slot,
                i_ss_chan[pick_q]);
  a_cap: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pick_valid && !pick_rsv) |-> (held_r[pick_q] < HELD_W'(i_soft_cap[pick_q])))
    else $error("ilc_buf_soft_alloc: queue %0d over its soft cap", pick_q);
  a_held_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(busy_r[NUM_SOFT_SLOTS-1:SOFT_RSV]) == held_total(held_r))
    else $error("ilc_buf_soft_alloc: shared soft counts disagree with the held slots");

  // A queue that waits for its channel's reserved slot loses it at most once
  // to each other queue before it is served.
  logic [NUM_QUEUES-1:0] lost_to_r [NUM_QUEUES];
  logic [CHAN_W-1:0]     wait_chan_r [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] lose;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      lose[q] = pick_valid && pick_rsv && pick_q != QUEUE_W'(q) && eligible[q] && rsv_ok[q]
                && SOFT_W'(i_ss_chan[q]) == pick_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      wait_chan_r[q] <= i_ss_chan[q];
      if (!i_rst_n || !i_ss_req[q] || i_ss_chan[q] != wait_chan_r[q]
          || (pick_valid && pick_q == QUEUE_W'(q))) begin
        lost_to_r[q] <= '0;
      end else if (lose[q]) begin
        lost_to_r[q][pick_q] <= 1'b1;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_fair
    a_rsv_fair: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lose[q] && i_ss_chan[q] == wait_chan_r[q]) |-> !lost_to_r[q][pick_q])
      else $error("ilc_buf_soft_alloc: queue %0d lost reserved soft slot %0d to queue %0d twice",
                  q, $sampled(pick_slot), $sampled(pick_q));
  end

  a_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid |-> i_ss_req[pick_q])
    else $error("ilc_buf_soft_alloc: grant without a request");
`endif

endmodule
