// Linked slot lists sharing one next-pointer array, one push and any pops a cycle.
module ilc_rcv_list
  import ilc_pkg::*;
#(
  parameter int NUM_LISTS = NUM_QUEUES + 1,
  localparam int LIST_W = $clog2(NUM_LISTS)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // PUSH
  input  logic                  i_push_valid,
  input  logic [LIST_W-1:0]     i_push_list,
  input  logic [SLOT_W-1:0]     i_push_slot,

  // POP
  input  logic [NUM_LISTS-1:0]  i_pop,

  // HEADS
  output logic [NUM_LISTS-1:0]  o_nonempty,
  output logic [SLOT_W-1:0]     o_head [NUM_LISTS],
  output logic [NUM_SLOTS-1:0]  o_head_onehot [NUM_LISTS],
  output logic [NUM_SLOTS-1:0]  o_next_onehot [NUM_LISTS],  // head after a pop, if not last
  output logic [NUM_LISTS-1:0]  o_last
);

  logic [SLOT_W-1:0]    head_r [NUM_LISTS];
  logic [NUM_SLOTS-1:0] head_onehot_r [NUM_LISTS];     // head_r decoded
  logic [SLOT_W-1:0]    tail_r [NUM_LISTS];
  logic [NUM_LISTS-1:0] nonempty_r;
  logic [SLOT_W-1:0]    next_r [NUM_SLOTS];

  logic [SLOT_W-1:0]    head_nxt [NUM_LISTS];
  logic [NUM_SLOTS-1:0] head_onehot_nxt [NUM_LISTS];
  logic [SLOT_W-1:0]    head_next [NUM_LISTS];
  logic [NUM_SLOTS-1:0] head_next_onehot [NUM_LISTS];
  logic [NUM_SLOTS-1:0] push_onehot;
  logic [SLOT_W-1:0]    tail_nxt [NUM_LISTS];
  logic [NUM_LISTS-1:0] nonempty_nxt;
  logic                 link_we;
  logic [SLOT_W-1:0]    link_slot;

  assign o_nonempty = nonempty_r;
  assign o_head = head_r;
  assign o_head_onehot = head_onehot_r;
  assign o_next_onehot = head_next_onehot;

  always_comb begin
    for (int l = 0; l < NUM_LISTS; l++) o_last[l] = (head_r[l] == tail_r[l]);
  end

  // LINK OF EACH HEAD
  // Read through the decoded head, which keeps the seven head bits off a
  // 96-way select per list.
  // Both possible new heads are decoded before the pop decides between them.
  always_comb begin
    for (int l = 0; l < NUM_LISTS; l++) begin
      head_next[l] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        head_next[l] = head_next[l] | ({SLOT_W{head_onehot_r[l][s]}} & next_r[s]);
      end
      for (int s = 0; s < NUM_SLOTS; s++) head_next_onehot[l][s] = (head_next[l] == SLOT_W'(s));
    end
    for (int s = 0; s < NUM_SLOTS; s++) push_onehot[s] = (i_push_slot == SLOT_W'(s));
  end

  // LINK WRITE
  // The link address is the pushed list's tail, picked before the pops are
  // known, which keeps the late pops off the link enables. A push onto a
  // list whose only entry pops in the same cycle therefore writes the link
  // of the popped entry. That link is stale but never read, because a link
  // is read only while its entry has another behind it, and the push of
  // that entry writes it again. a_link_written checks this.
  always_comb begin
    link_slot = '0;
    link_we = 1'b0;
    if (32'(i_push_list) < NUM_LISTS) begin
      link_slot = tail_r[i_push_list];
      link_we = i_push_valid && nonempty_r[i_push_list];
    end
  end

  // HEAD AND TAIL UPDATE
  // The new heads with and without a pop are set up first, and the pop only
  // selects between them. A push onto a list whose only entry pops in the
  // same cycle becomes the new head.
  always_comb begin
    for (int l = 0; l < NUM_LISTS; l++) begin
      logic                 push_here;
      logic                 last;
      logic [SLOT_W-1:0]    hold_head;
      logic [NUM_SLOTS-1:0] hold_onehot;
      logic [SLOT_W-1:0]    pop_head;
      logic [NUM_SLOTS-1:0] pop_onehot;
      push_here = i_push_valid && i_push_list == LIST_W'(l);
      last = (head_r[l] == tail_r[l]);
      if (push_here && !nonempty_r[l]) begin
        hold_head = i_push_slot;
        hold_onehot = push_onehot;
      end else begin
        hold_head = head_r[l];
        hold_onehot = head_onehot_r[l];
      end
      if (!last) begin
        pop_head = head_next[l];
        pop_onehot = head_next_onehot[l];
      end else if (push_here) begin
        pop_head = i_push_slot;
        pop_onehot = push_onehot;
      end else begin
        pop_head = head_r[l];
        pop_onehot = head_onehot_r[l];
      end
      head_nxt[l] = i_pop[l] ? pop_head : hold_head;
      head_onehot_nxt[l] = i_pop[l] ? pop_onehot : hold_onehot;
      tail_nxt[l] = push_here ? i_push_slot : tail_r[l];
      nonempty_nxt[l] = push_here || (nonempty_r[l] && !(i_pop[l] && last));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
      for (int l = 0; l < NUM_LISTS; l++) begin
        head_r[l] <= '0;
        head_onehot_r[l] <= NUM_SLOTS'(1);
        tail_r[l] <= '0;
      end
    end else begin
      nonempty_r <= nonempty_nxt;
      head_r <= head_nxt;
      head_onehot_r <= head_onehot_nxt;
      tail_r <= tail_nxt;
    end
  end

  // NEXT POINTERS
  // A link is read only behind a push that wrote it, so no reset.
  always_ff @(posedge i_clk) begin
    if (link_we) next_r[link_slot] <= i_push_slot;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_chk
    a_pop_nonempty: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop[l] |-> nonempty_r[l])
      else $error("ilc_rcv_list: pop of empty list %0d", l);
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_chk_onehot
    a_head_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_onehot_r[l] == (NUM_SLOTS'(1) << head_r[l]))
      else $error("ilc_rcv_list: decoded head of list %0d disagrees", l);
  end

  a_push_list: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid |-> (int'(i_push_list) < NUM_LISTS))
    else $error("ilc_rcv_list: push onto unknown list");
  a_push_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid |-> (int'(i_push_slot) < NUM_SLOTS))
    else $error("ilc_rcv_list: push of slot %0d", i_push_slot);

  // Links written since their slot was last pushed
  logic [NUM_SLOTS-1:0] chk_linked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_linked_r <= '0;
    end else begin
      if (i_push_valid) chk_linked_r[i_push_slot] <= 1'b0;
      if (link_we) chk_linked_r[link_slot] <= 1'b1;
    end
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_chk_link
    a_link_written: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pop[l] && nonempty_r[l] && !o_last[l]) |-> chk_linked_r[head_r[l]])
      else $error("ilc_rcv_list: list %0d pops to the stale link of slot %0d", l, $sampled(head_r[l]));
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_chk_range
    a_ends_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nonempty_r[l] |-> (int'(head_r[l]) < NUM_SLOTS && int'(tail_r[l]) < NUM_SLOTS))
      else $error("ilc_rcv_list: list %0d holds slot %0d to %0d", l, head_r[l], tail_r[l]);
  end
`endif

endmodule
