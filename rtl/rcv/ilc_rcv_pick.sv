// Pick stage of the recovery controller: result FIFOs, drops of discarded heads and the event pick.
module ilc_rcv_pick
  import ilc_pkg::*;
  import ilc_rcv_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  sect_ctx_t                 i_slot_ctx [NUM_SLOTS],

  // SYNDROME RESULTS
  input  logic [NUM_CHAN-1:0]       i_res_valid,
  input  synd_res_t                 i_res [NUM_CHAN],

  // LIST HEADS
  input  logic [NUM_LISTS-1:0]      i_head_disc,
  input  logic [SLOT_W-1:0]         i_list_head [NUM_LISTS],
  input  logic [NUM_LISTS-1:0]      i_list_pop,
  input  logic [NUM_LISTS-1:0]      i_grant_pop,

  // EVENTS
  input  logic                      i_ss_grant,
  input  logic [QUEUE_W-1:0]        i_ss_grant_q,
  input  logic [SOFT_W-1:0]         i_ss_grant_slot,
  input  logic                      i_dec_res_valid,
  output logic                      o_dec_res_ready,
  input  dec_res_t                  i_dec_res,
  input  logic                      i_chase_done_valid,
  output logic                      o_chase_done_ready,
  input  chase_res_t                i_chase_done,
  input  logic                      i_mwq_valid,
  output logic                      o_mwq_pop,
  input  logic [SLOT_W-1:0]         i_mwq_slot,
  input  logic                      i_mwq_ok,
  input  logic                      i_mdone_valid,
  output logic                      o_mdone_ready,
  input  mbx_done_t                 i_mdone,
  input  logic [NUM_CHAN-1:0]       i_rr_drop_valid,
  output logic [NUM_CHAN-1:0]       o_rr_drop_ready,
  input  logic [SLOT_W-1:0]         i_rr_drop_slot [NUM_CHAN],
  input  status_e                   i_rr_drop_status [NUM_CHAN],
  input  logic                      i_xres_valid,
  output logic                      o_xres_ready,
  input  xor_res_t                  i_xres,

  // LATER STAGES
  input  logic [SEND_CNT_W-1:0]     i_send_count,
  input  logic                      i_p3_valid,
  input  logic [SLOT_W-1:0]         i_p3_slot,

  // DROPS
  output logic                      o_drop_pop,
  output logic [NUM_LISTS-1:0]      o_drop_first,
  output logic                      o_drop_cancel,
  output logic [LIST_W-1:0]         o_drop_l,

  // PICKED EVENT
  output logic                      o_p2_valid,
  output event_e                    o_p2_kind,
  output logic [SLOT_W-1:0]         o_p2_slot,
  output logic                      o_p2_zero,
  output rkind_e                    o_p2_rkind,
  output logic                      o_p2_ok,
  output logic [7:0]                o_p2_bits,
  output status_e                   o_p2_status,
  output logic [SOFT_W-1:0]         o_p2_soft,
  output mdn_e                      o_p2_mdn
);

  localparam int RES_DEPTH = 4;
  localparam int RES_W = $bits(synd_res_t);

  // ARRIVALS
  logic [NUM_CHAN-1:0]  arr_pass;
  logic [NUM_CHAN-1:0]  res_push;
  logic [NUM_CHAN-1:0]  res_empty;
  logic [NUM_CHAN-1:0]  res_pop;
  synd_res_t            res_head [NUM_CHAN];
  logic [$clog2(RES_DEPTH+1)-1:0] res_count [NUM_CHAN];

  // PICK
  logic                 send_room;
  logic                 avail;
  logic                 pick_soft;
  logic                 pick_dec;
  logic                 pick_chase;
  logic                 pick_mgr;
  logic                 pick_mdn;
  logic                 pick_xres;
  logic [NUM_CHAN-1:0]  rrd_ok;
  logic                 pick_rrd;
  logic [CHAN_W-1:0]    rrd_c;
  logic [NUM_LISTS-1:0] drop_ok;
  logic [NUM_LISTS-1:0] drop_next;
  logic                 drop_next_any;
  logic [LIST_W-1:0]    drop_next_l;
  logic [NUM_LISTS-1:0] drop_first;                     // registered candidate
  logic                 drop_any;
  logic                 drop_cancel;
  logic                 drop_pop;
  logic                 pick_drop;
  logic [LIST_W-1:0]    drop_l;
  logic [NUM_CHAN-1:0]  res_ok;
  logic                 pick_res;
  logic [CHAN_W-1:0]    res_c;
  logic                 pick;
  logic [SLOT_W-1:0]    ss_head;
  logic [SLOT_W-1:0]    drop_head;
  event_e               pick_kind;
  logic [SLOT_W-1:0]    pick_slot;
  logic                 pick_ok;
  logic [7:0]           pick_bits;

  // PICKED EVENT
  logic                 p2_valid_r;
  event_e               p2_kind_r;
  logic [SLOT_W-1:0]    p2_slot_r;
  logic                 p2_zero_r;
  rkind_e               p2_rkind_r;
  logic                 p2_ok_r;
  logic [7:0]           p2_bits_r;
  status_e              p2_status_r;
  logic [SOFT_W-1:0]    p2_soft_r;
  mdn_e                 p2_mdn_r;

  // ARRIVAL SORTING
  // A clean first read of a normal sector already sits in the writer's pass
  // FIFO, so the writer owns it from this cycle and the event skips the
  // pipeline.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      arr_pass[c] = 1'b0;
      if (32'(i_res[c].slot) < NUM_SLOTS) begin
        arr_pass[c] = i_res_valid[c] && i_res[c].zero && (i_res[c].rkind == RK_NORMAL)
                      && (i_slot_ctx[i_res[c].slot].mode.kind != KIND_SCRUB);
      end
      res_push[c] = i_res_valid[c] && !arr_pass[c];
    end
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_res
    ilc_fifo #(
      .WIDTH (RES_W),
      .DEPTH (RES_DEPTH)
    ) u_res_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (res_push[c]),
      .i_data  (i_res[c]),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_full  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop   (res_pop[c]),
      .o_data  (res_head[c]),
      .o_empty (res_empty[c]),
      .o_count (res_count[c])
    );
  end


  // PICK
  // A soft grant always enters, because it never ends a sector. Every other
  // event needs room in the sector-end FIFO, reserved for every event in
  // flight.
  assign send_room = (32'(i_send_count) + 32'(p2_valid_r) + 32'(i_p3_valid)) < SEND_DEPTH;

  // Drops of discarded heads come right after soft grants. The candidate is
  // chosen a cycle ahead from flops, and it stands unless its list popped
  // meanwhile, because a listed slot never loses its discard flag. A listed
  // slot has no event in flight, so drops need no hazard check.
  always_comb begin
    drop_ok = i_head_disc;
    drop_ok[LIST_WR] = 1'b0;
    drop_next_any = 1'b0;
    drop_next = '0;
    drop_next_l = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (drop_ok[l] && !drop_next_any) begin
        drop_next_any = 1'b1;
        drop_next[l] = 1'b1;
        drop_next_l = LIST_W'(l);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_any <= 1'b0;
    end else begin
      drop_any <= drop_next_any && ((drop_next & i_list_pop) == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    drop_first <= drop_next;
    drop_l <= drop_next_l;
  end

  always_comb begin
    pick_soft = i_ss_grant;
    avail = !pick_soft && send_room;

    // A grant that pops the drop's head in this cycle cancels the drop event.
    drop_pop = drop_any && avail;
    drop_cancel = (drop_first & i_grant_pop) != '0;
    pick_drop = drop_pop && !drop_cancel;

    pick_dec = avail && !drop_any && i_dec_res_valid
               && !hazard(i_dec_res.slot, p2_valid_r, p2_slot_r, i_p3_valid, i_p3_slot);
    pick_chase = avail && !drop_any && !pick_dec && i_chase_done_valid
                 && !hazard(i_chase_done.slot, p2_valid_r, p2_slot_r, i_p3_valid, i_p3_slot);
    pick_mgr = avail && !drop_any && !pick_dec && !pick_chase && i_mwq_valid
               && !hazard(i_mwq_slot, p2_valid_r, p2_slot_r, i_p3_valid, i_p3_slot);
    pick_mdn = avail && !drop_any && !pick_dec && !pick_chase && !pick_mgr && i_mdone_valid
               && !hazard(i_mdone.slot, p2_valid_r, p2_slot_r, i_p3_valid, i_p3_slot);

    pick_xres = avail && !drop_any && !pick_dec && !pick_chase && !pick_mgr && !pick_mdn
                && i_xres_valid && !hazard(i_xres.slot, p2_valid_r, p2_slot_r, i_p3_valid, i_p3_slot);

    for (int c = 0; c < NUM_CHAN; c++) begin
      rrd_ok[c] = i_rr_drop_valid[c]
                  && !hazard(i_rr_drop_slot[c], p2_valid_r, p2_slot_r, i_p3_valid, i_p3_slot);
    end
    pick_rrd = 1'b0;
    rrd_c = '0;
    for (int c = NUM_CHAN - 1; c >= 0; c--) begin
      if (rrd_ok[c]) begin
        pick_rrd = 1'b1;
        rrd_c = CHAN_W'(c);
      end
    end
    pick_rrd = pick_rrd && avail && !drop_any && !pick_dec && !pick_chase && !pick_mgr && !pick_mdn
               && !pick_xres;

    for (int c = 0; c < NUM_CHAN; c++) begin
      res_ok[c] = !res_empty[c]
                  && !hazard(res_head[c].slot, p2_valid_r, p2_slot_r, i_p3_valid, i_p3_slot);
    end
    pick_res = 1'b0;
    res_c = '0;
    for (int c = NUM_CHAN - 1; c >= 0; c--) begin
      if (res_ok[c]) begin
        pick_res = 1'b1;
        res_c = CHAN_W'(c);
      end
    end
    pick_res = pick_res && avail && !drop_any && !pick_dec && !pick_chase && !pick_mgr && !pick_mdn
               && !pick_xres && !pick_rrd;

    pick = i_rst_n && (pick_soft || pick_drop || pick_dec || pick_chase || pick_mgr || pick_mdn
                       || pick_xres || pick_rrd || pick_res);
    ss_head = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_ss_grant_q == QUEUE_W'(q)) ss_head = i_list_head[LIST_SS+q];
    end
    drop_head = '0;
    if (32'(drop_l) < NUM_LISTS) drop_head = i_list_head[drop_l];
    pick_ok = i_dec_res.ok;
    pick_bits = i_dec_res.bits;
    if (pick_soft) begin
      pick_kind = EV_SOFT;
      pick_slot = ss_head;
    end else if (drop_any) begin
      pick_kind = EV_DROP;
      pick_slot = drop_head;
    end else if (pick_dec) begin
      pick_kind = EV_DEC;
      pick_slot = i_dec_res.slot;
    end else if (pick_chase) begin
      pick_kind = EV_CHASE;
      pick_slot = i_chase_done.slot;
      pick_ok = i_chase_done.ok;
      pick_bits = i_chase_done.bits;
    end else if (pick_mgr) begin
      pick_kind = EV_MGRANT;
      pick_slot = i_mwq_slot;
      pick_ok = i_mwq_ok;
    end else if (pick_mdn) begin
      pick_kind = EV_MDONE;
      pick_slot = i_mdone.slot;
      pick_bits = i_mdone.bits;
    end else if (pick_xres) begin
      pick_kind = EV_XRES;
      pick_slot = i_xres.slot;
      pick_ok = i_xres.ok;
      pick_bits = '0;
    end else if (pick_rrd) begin
      pick_kind = EV_RRDROP;
      pick_slot = i_rr_drop_slot[rrd_c];
    end else begin
      pick_kind = EV_RES;
      pick_slot = res_head[res_c].slot;
    end

    res_pop = '0;
    if (pick_res) res_pop[res_c] = 1'b1;
  end

  assign o_dec_res_ready = pick_dec && i_rst_n;
  assign o_chase_done_ready = pick_chase && i_rst_n;
  assign o_mdone_ready = pick_mdn && i_rst_n;
  assign o_xres_ready = pick_xres && i_rst_n;
  assign o_mwq_pop = pick_mgr;

  always_comb begin
    o_rr_drop_ready = '0;
    if (pick_rrd && i_rst_n) o_rr_drop_ready[rrd_c] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= pick;
    end
  end

  // The event fields load in every cycle and count only under p2_valid_r,
  // which keeps the grants and the drop cancel off their enables.
  always_ff @(posedge i_clk) begin
    p2_kind_r <= pick_kind;
    p2_slot_r <= pick_slot;
    p2_zero_r <= res_head[res_c].zero;
    p2_rkind_r <= res_head[res_c].rkind;
    p2_ok_r <= pick_ok;
    p2_bits_r <= pick_bits;
    p2_status_r <= pick_mdn ? i_mdone.status : i_rr_drop_status[rrd_c];
    p2_soft_r <= i_ss_grant_slot;
    p2_mdn_r <= i_mdone.kind;
  end

  assign o_drop_pop = drop_pop;
  assign o_drop_first = drop_first;
  assign o_drop_cancel = drop_cancel;
  assign o_drop_l = drop_l;
  assign o_p2_valid = p2_valid_r;
  assign o_p2_kind = p2_kind_r;
  assign o_p2_slot = p2_slot_r;
  assign o_p2_zero = p2_zero_r;
  assign o_p2_rkind = p2_rkind_r;
  assign o_p2_ok = p2_ok_r;
  assign o_p2_bits = p2_bits_r;
  assign o_p2_status = p2_status_r;
  assign o_p2_soft = p2_soft_r;
  assign o_p2_mdn = p2_mdn_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chk_res
    // The drop of the previous cycle, kept in flops because some tools
    // mis-sample $stable on an element of an unpacked port.
    logic              drop_wait_r;
    logic [SLOT_W-1:0] drop_slot_r;
    status_e           drop_status_r;

    always_ff @(posedge i_clk) begin
      drop_wait_r <= i_rst_n && i_rr_drop_valid[c] && !o_rr_drop_ready[c];
      drop_slot_r <= i_rr_drop_slot[c];
      drop_status_r <= i_rr_drop_status[c];
    end

    a_res_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_push[c] |-> (32'(res_count[c]) < RES_DEPTH))
      else $error("ilc_rcv_pick: result FIFO of channel %0d overflows", c);
    a_rr_drop_status: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rr_drop_valid[c] |-> (i_rr_drop_status[c] inside {ST_CHANNEL_RESET, ST_ABORTED, ST_NAND_TIMEOUT}))
      else $error("ilc_rcv_pick: re-read drop with status %0d", i_rr_drop_status[c]);
    a_rr_drop_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_wait_r |-> (i_rr_drop_valid[c] && i_rr_drop_slot[c] == drop_slot_r
                       && i_rr_drop_status[c] == drop_status_r))
      else $error("ilc_rcv_pick: re-read drop of channel %0d changed while waiting", c);
    a_res_slot_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid[c] |-> (int'(i_res[c].slot) < NUM_SLOTS))
      else $error("ilc_rcv_pick: syndrome result of channel %0d for slot %0d", c, i_res[c].slot);
  end

  a_mdone_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mdone_valid && !o_mdone_ready) |=> (i_mdone_valid && $stable(i_mdone)))
    else $error("ilc_rcv_pick: mailbox answer changed while waiting");
  a_dec_res_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec_res_valid && !o_dec_res_ready) |=> (i_dec_res_valid && $stable(i_dec_res)))
    else $error("ilc_rcv_pick: decoder result changed while waiting");
  a_chase_done_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_chase_done_valid && !o_chase_done_ready) |=> (i_chase_done_valid && $stable(i_chase_done)))
    else $error("ilc_rcv_pick: Chase result changed while waiting");
  a_ss_grant_free_path: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ss_grant |-> !hazard(pick_slot, p2_valid_r, p2_slot_r, i_p3_valid, i_p3_slot))
    else $error("ilc_rcv_pick: soft grant of slot %0d with an event in flight", pick_slot);
  a_drop_list_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_any |-> (int'(drop_l) < NUM_LISTS))
    else $error("ilc_rcv_pick: drop from list %0d", drop_l);
  a_p2_slot_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_valid_r |-> (int'(p2_slot_r) < NUM_SLOTS))
    else $error("ilc_rcv_pick: event for slot %0d", p2_slot_r);
`endif

endmodule
