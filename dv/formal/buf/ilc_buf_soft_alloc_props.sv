// Ownership, cap and free-set properties of the soft slot allocator, bound into ilc_buf_soft_alloc.
module ilc_buf_soft_alloc_props
  import ilc_pkg::*;
#(
  localparam int HELD_W = $clog2(NUM_SOFT_SLOTS - SOFT_RSV + 1)
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic [NUM_QUEUES-1:0]       i_ss_req,
  input logic [CHAN_W-1:0]           i_ss_chan [NUM_QUEUES],
  input logic [NUM_QUEUES-1:0][2:0]  i_soft_cap,
  input logic                        o_ss_grant,
  input logic [QUEUE_W-1:0]          o_ss_grant_q,
  input logic [SOFT_W-1:0]           o_ss_grant_slot,
  input logic                        i_ss_free_valid,
  input logic [SOFT_W-1:0]           i_ss_free_slot,

  // ALLOCATOR STATE, FOR THE INDUCTION
  input logic [NUM_SOFT_SLOTS-1:0]   rtl_busy,
  input logic [QUEUE_W-1:0]          rtl_owner [NUM_SOFT_SLOTS],
  input logic [NUM_QUEUES-1:0][HELD_W-1:0] rtl_held,
  input logic                        rtl_last_valid,
  input logic [QUEUE_W-1:0]          rtl_last_q
);

  localparam int CNT_W = 4;

  // START
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

`ifdef FORMAL
  always_comb begin
    if (!started_r) m_reset_first: assume (!i_rst_n);
  end
`endif

  // SECTORS HOLDING SOFT SLOTS
  logic [NUM_SOFT_SLOTS-1:0]              hold_r;
  logic [NUM_SOFT_SLOTS-1:0][QUEUE_W-1:0] hold_q_r;
  logic [NUM_SOFT_SLOTS-1:0][CHAN_W-1:0]  hold_chan_r;
  logic                                   granted_r;
  logic [QUEUE_W-1:0]                     granted_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      granted_r <= 1'b0;
    end else begin
      if (i_ss_free_valid) hold_r[i_ss_free_slot] <= 1'b0;
      if (o_ss_grant) hold_r[o_ss_grant_slot] <= 1'b1;
      granted_r <= o_ss_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    granted_q_r <= o_ss_grant_q;
    if (o_ss_grant) begin
      hold_q_r[o_ss_grant_slot] <= o_ss_grant_q;
      hold_chan_r[o_ss_grant_slot] <= i_ss_chan[o_ss_grant_q];
    end
  end

  // CHECKS
  logic [NUM_QUEUES-1:0][CNT_W-1:0] shared_held;
  logic                             any_shared_free;
  logic                             rsv_own;
  logic                             slot_free;
  logic                             cap_ok;
  logic                             rsv_held_own;
  logic                             rsv_first;
  logic [NUM_QUEUES-1:0]            refuse_ok;

  always_comb begin
    shared_held = '0;
    any_shared_free = 1'b0;
    for (int s = SOFT_RSV; s < NUM_SOFT_SLOTS; s++) begin
      if (hold_r[s]) shared_held[hold_q_r[s]] += CNT_W'(1);
      else any_shared_free = 1'b1;
    end
    rsv_own = !o_ss_grant || int'(o_ss_grant_slot) >= SOFT_RSV
              || o_ss_grant_slot == SOFT_W'(i_ss_chan[o_ss_grant_q]);
    slot_free = !o_ss_grant || !hold_r[o_ss_grant_slot];
    cap_ok = !o_ss_grant || int'(o_ss_grant_slot) < SOFT_RSV
             || int'(shared_held[o_ss_grant_q]) < int'(i_soft_cap[o_ss_grant_q]);
    rsv_first = !o_ss_grant || int'(o_ss_grant_slot) < SOFT_RSV
                || hold_r[SOFT_W'(i_ss_chan[o_ss_grant_q])];
    rsv_held_own = 1'b1;
    for (int s = 0; s < SOFT_RSV; s++) begin
      if (hold_r[s] && int'(hold_chan_r[s]) != s) rsv_held_own = 1'b0;
    end
    // A queue granted in the last cycle may still show its popped head, so
    // it is left out for one cycle.
    for (int q = 0; q < NUM_QUEUES; q++) begin
      refuse_ok[q] = o_ss_grant || !i_ss_req[q] || (granted_r && granted_q_r == QUEUE_W'(q))
                     || (hold_r[SOFT_W'(i_ss_chan[q])]
                         && (!any_shared_free || int'(shared_held[q]) >= int'(i_soft_cap[q])));
    end
  end

  // INDUCTION INVARIANTS
  logic state_ok;

  always_comb begin
    state_ok = (rtl_busy == hold_r) && (rtl_last_valid == granted_r)
               && (!granted_r || rtl_last_q == granted_q_r);
    for (int s = SOFT_RSV; s < NUM_SOFT_SLOTS; s++) begin
      if (hold_r[s] && rtl_owner[s] != hold_q_r[s]) state_ok = 1'b0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (CNT_W'(rtl_held[q]) != shared_held[q]) state_ok = 1'b0;
    end
  end

  // ENVIRONMENT
  // Only a held soft slot is released, never in its grant cycle.
  logic free_ok;

  assign free_ok = !i_ss_free_valid || hold_r[i_ss_free_slot];

`ifdef FORMAL
  logic checking;

  assign checking = started_r && i_rst_n;

  always_comb begin
    if (checking) m_free: assume (free_ok);
  end

  // PROPERTIES
  always_comb if (checking) a_rsv_own: assert (rsv_own);
  always_comb if (checking) a_rsv_held_own: assert (rsv_held_own);
  always_comb if (checking) a_slot_free: assert (slot_free);
  always_comb if (checking) a_cap: assert (cap_ok);
  always_comb if (checking) a_rsv_first: assert (rsv_first);
  always_comb if (checking) a_refuse: assert (&refuse_ok);
  always_comb if (checking) a_state: assert (state_ok);
`else
  // SIMULATION
  m_free: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ss_free_valid |-> free_ok)
    else $error("ilc_buf_soft_alloc_props: release of soft slot %0d, which no sector holds", i_ss_free_slot);

  a_rsv_own: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ss_grant && int'(o_ss_grant_slot) < SOFT_RSV) |-> rsv_own)
    else $error("ilc_buf_soft_alloc_props: reserved soft slot %0d given to channel %0d",
                o_ss_grant_slot, i_ss_chan[o_ss_grant_q]);
  a_rsv_held_own: assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_held_own)
    else $error("ilc_buf_soft_alloc_props: a reserved soft slot is held by another channel");
  a_slot_free: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ss_grant |-> slot_free)
    else $error("ilc_buf_soft_alloc_props: soft slot %0d given while held", o_ss_grant_slot);
  a_cap: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ss_grant && int'(o_ss_grant_slot) >= SOFT_RSV) |-> cap_ok)
    else $error("ilc_buf_soft_alloc_props: queue %0d given a shared soft slot past its cap", o_ss_grant_q);
  a_rsv_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ss_grant && int'(o_ss_grant_slot) >= SOFT_RSV) |-> rsv_first)
    else $error("ilc_buf_soft_alloc_props: queue %0d given a shared soft slot with its reserved one free",
                o_ss_grant_q);
  a_refuse: assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ss_grant |-> &refuse_ok)
    else $error("ilc_buf_soft_alloc_props: no soft slot granted while one was free to a waiting queue");
  a_state: assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> state_ok)
    else $error("ilc_buf_soft_alloc_props: allocator state differs from the soft slots held");
`endif

endmodule

bind ilc_buf_soft_alloc ilc_buf_soft_alloc_props u_props (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_ss_req        (i_ss_req),
  .i_ss_chan       (i_ss_chan),
  .i_soft_cap      (i_soft_cap),
  .o_ss_grant      (o_ss_grant),
  .o_ss_grant_q    (o_ss_grant_q),
  .o_ss_grant_slot (o_ss_grant_slot),
  .i_ss_free_valid (i_ss_free_valid),
  .i_ss_free_slot  (i_ss_free_slot),
  .rtl_busy        (busy_r),
  .rtl_owner       (owner_r),
  .rtl_held        (held_r),
  .rtl_last_valid  (last_valid_r),
  .rtl_last_q      (last_q_r)
);
