// Slot ownership, generation and sector-end properties of the mailbox, bound into ilc_mbx.
module ilc_mbx_props
  import ilc_pkg::*;
  import ilc_mbx_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic [NUM_QUEUES-1:0][2:0] i_mbx_cap,
  input logic [NUM_QUEUES-1:0] i_mw_req,
  input logic [SLOT_W-1:0]     i_mw_slot [NUM_QUEUES],
  input logic [QUEUE_W-1:0]    o_mw_grant_q,
  input logic                  i_mev_valid,
  input mbx_ev_t               i_mev,
  input logic                  o_mdone_valid,
  input logic                  i_mdone_ready,
  input mbx_done_t             o_mdone,
  input logic                  i_loc_grant,
  input logic                  o_loc_req,
  input logic                  i_loc_synd_valid,
  input logic                  i_loc_res_valid,
  input logic                  i_apply_res_valid,

  // MAILBOX STATE
  input mb_state_e             state_r [NUM_MBX],
  input logic [MBX_GEN_W-1:0]  gen_r [NUM_MBX],
  input logic [SLOT_W-1:0]     slot_r [NUM_MBX],
  input logic                  grant_ok,
  input logic [MBX_W-1:0]      free_mslot,
  input logic [NUM_MBX-1:0]    timeout,
  input logic [NUM_MBX-1:0]    discard_r,
  input logic                  cmd_apply,
  input logic                  cmd_release,
  input logic [MBX_W-1:0]      cmd_mslot,
  input logic [NUM_MBX-1:0]    mev_hit,
  input logic [NUM_MBX-1:0]    synd_hit,
  input logic [NUM_MBX-1:0]    res_hit,
  input logic [NUM_MBX-1:0]    apply_hit,
  input logic                  copy_done,
  input logic [MBX_W-1:0]      copy_mslot,

  // FOR THE INDUCTION
  input logic [NUM_MBX-1:0]    filled_r,
  input logic [NUM_MBX-1:0]    copied_r,
  input logic [NUM_MBX-1:0]    end_pend_r,
  input status_e               end_status_r [NUM_MBX],
  input logic                  md_valid_r,
  input logic [MBX_W-1:0]      md_mslot_r,
  input mbx_done_t             md_r,
  input logic [NUM_QUEUES-1:0] allow_r,
  input logic [NUM_QUEUES-1:0] no_cap_r,
  input logic                  grant_r,
  input logic                  cand_r,
  input logic                  cand_ok_r,
  input logic [NUM_MBX-1:0]    grantable
);

  function automatic logic one_hot(logic [NUM_MBX-1:0] bits);
    return bits != '0 && (bits & (bits - 1'b1)) == '0;
  endfunction

  // START
  logic started_r = 1'b0;
  logic run_r;                                      // out of reset in the last cycle

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    run_r <= i_rst_n;
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) m_reset_first: assume (!i_rst_n);
  end
`endif

  // SECTORS IN THE MAILBOX
  // A sector holds its mailbox slot from the grant until its MDN_END is
  // taken, or until MEV_RELEASE when it ends before the hand-over.
  logic [NUM_MBX-1:0]              owned_r;
  logic [NUM_MBX-1:0][SLOT_W-1:0]  owned_slot_r;
  logic [NUM_MBX-1:0][QUEUE_W-1:0] owned_q_r;
  logic [NUM_MBX-1:0]              handed_r;        // MEV_FILL taken
  logic [NUM_MBX-1:0]              copying_r;       // map copy asked for, not done
  logic [NUM_MBX-1:0]              timed_out_r;
  logic [NUM_MBX-1:0]              granted;
  logic [NUM_MBX-1:0]              news;
  logic [NUM_MBX-1:0]              released;
  logic [NUM_MBX-1:0]              handed;
  logic [NUM_MBX-1:0]              end_taken;
  logic [NUM_MBX-1:0]              times_out;
  logic                            end_move;

  assign end_move = o_mdone_valid && i_mdone_ready && o_mdone.kind == MDN_END;

  always_comb begin
    for (int m = 0; m < NUM_MBX; m++) begin
      granted[m] = grant_ok && free_mslot == MBX_W'(m);
      news[m] = i_mev_valid && owned_r[m] && !handed_r[m] && owned_slot_r[m] == i_mev.slot;
      released[m] = news[m] && i_mev.kind == MEV_RELEASE;
      handed[m] = news[m] && i_mev.kind == MEV_FILL;
      end_taken[m] = end_move && owned_r[m] && handed_r[m] && owned_slot_r[m] == o_mdone.slot;
      times_out[m] = state_r[m] == MB_READY && timeout[m] && !discard_r[m]
                     && !((cmd_apply || cmd_release) && cmd_mslot == MBX_W'(m));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      handed_r <= '0;
      copying_r <= '0;
      timed_out_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MBX; m++) begin
        if (granted[m]) begin
          owned_r[m] <= 1'b1;
          handed_r[m] <= 1'b0;
          timed_out_r[m] <= 1'b0;
        end else if (released[m] || end_taken[m]) begin
          owned_r[m] <= 1'b0;
        end
        if (handed[m]) handed_r[m] <= 1'b1;
        if (handed[m]) copying_r[m] <= 1'b1;
        else if (copy_done && copy_mslot == MBX_W'(m)) copying_r[m] <= 1'b0;
        if (times_out[m]) timed_out_r[m] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MBX; m++) begin
      if (granted[m]) begin
        owned_slot_r[m] <= i_mw_slot[o_mw_grant_q];
        owned_q_r[m] <= o_mw_grant_q;
      end
    end
  end

  // SLOTS HELD BY EACH QUEUE
  // A grant is decided on the cap of two cycles earlier, so a cap written
  // in the last two cycles applies only to the grants after. A lowered cap
  // leaves held slots held, so a queue's count is checked against the
  // highest cap it was granted under since it last held no slot.
  logic [NUM_QUEUES-1:0][2:0] cap_prev_r;
  logic [NUM_QUEUES-1:0][2:0] cap_used_r;           // cap two cycles ago
  logic [NUM_QUEUES-1:0][2:0] cap_peak_r;
  logic [NUM_QUEUES-1:0][2:0] held_q;
  logic [NUM_QUEUES-1:0]      cap_grant_ok;
  logic [NUM_QUEUES-1:0]      cap_held_ok;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_q[q] = '0;
      for (int m = 0; m < NUM_MBX; m++) begin
        if (owned_r[m] && owned_q_r[m] == QUEUE_W'(q)) held_q[q] = held_q[q] + 3'd1;
      end
      cap_grant_ok[q] = !(grant_ok && o_mw_grant_q == QUEUE_W'(q)) || held_q[q] < cap_used_r[q];
      cap_held_ok[q] = held_q[q] <= cap_peak_r[q];
    end
  end

  always_ff @(posedge i_clk) begin
    cap_prev_r <= i_mbx_cap;
    cap_used_r <= cap_prev_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_peak_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (held_q[q] == '0 || cap_used_r[q] > cap_peak_r[q]) cap_peak_r[q] <= cap_used_r[q];
      end
    end
  end

  // SLOTS WITH AN MDN_END TAKEN
  // For the cover of a second sector in one mailbox slot.
  logic [NUM_MBX-1:0] handed_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) handed_end_r <= '0;
    else handed_end_r <= handed_end_r | end_taken;
  end

  // GENERATIONS AND TIMEOUTS, ONE CYCLE ON
  logic [NUM_MBX-1:0]                 granted_r;
  logic [NUM_MBX-1:0]                 times_out_r;
  logic [NUM_MBX-1:0][MBX_GEN_W-1:0]  gen_prev_r;

  always_ff @(posedge i_clk) begin
    granted_r <= granted;
    times_out_r <= times_out;
    for (int m = 0; m < NUM_MBX; m++) gen_prev_r[m] <= gen_r[m];
  end

  // CHECKS
  logic [NUM_MBX-1:0] one_sector;
  logic [NUM_MBX-1:0] distinct;
  logic [NUM_MBX-1:0] gen_step;
  logic [NUM_MBX-1:0] no_late_apply;
  logic [NUM_MBX-1:0] timeout_ends;
  logic               end_once;
  logic               end_status_ok;

  always_comb begin
    end_status_ok = 1'b1;
    for (int m = 0; m < NUM_MBX; m++) begin
      one_sector[m] = !granted[m] || !owned_r[m];
      distinct[m] = 1'b1;
      for (int o = 0; o < m; o++) begin
        if (owned_r[m] && owned_r[o] && owned_slot_r[m] == owned_slot_r[o]) distinct[m] = 1'b0;
      end
      gen_step[m] = !run_r || gen_r[m] == (granted_r[m] ? gen_prev_r[m] + MBX_GEN_W'(1) : gen_prev_r[m]);
      no_late_apply[m] = !(cmd_apply && cmd_mslot == MBX_W'(m)
                           && ((run_r && times_out_r[m]) || state_r[m] != MB_READY));
      timeout_ends[m] = !run_r || !times_out_r[m]
                        || (state_r[m] == MB_FREE && end_pend_r[m] && end_status_r[m] == ST_MBX_TIMEOUT);
      if (end_taken[m] && timed_out_r[m] && o_mdone.status != ST_MBX_TIMEOUT) end_status_ok = 1'b0;
    end
    end_once = !end_move || one_hot(end_taken);
  end

  // INDUCTION INVARIANTS
  logic state_ok;

  always_comb begin
    state_ok = !(cand_r && cand_ok_r) || grantable != '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (allow_r[q] && !no_cap_r[q] && !grant_r && !cand_r && grantable == '0) state_ok = 1'b0;
    end
    for (int m = 0; m < NUM_MBX; m++) begin
      logic end_out;
      end_out = md_valid_r && md_mslot_r == MBX_W'(m) && md_r.kind == MDN_END;
      if (owned_r[m] != (state_r[m] != MB_FREE || end_pend_r[m] || end_out)) state_ok = 1'b0;
      if (owned_r[m] && owned_slot_r[m] != slot_r[m]) state_ok = 1'b0;
      if (state_r[m] != MB_FREE && handed_r[m] != filled_r[m]) state_ok = 1'b0;
      if (copying_r[m] != (state_r[m] == MB_FILL && filled_r[m] && !copied_r[m])) state_ok = 1'b0;
      if (end_pend_r[m] && (state_r[m] != MB_FREE || !handed_r[m] || end_out)) state_ok = 1'b0;
      if (end_out && (state_r[m] != MB_FREE || !handed_r[m] || md_r.slot != slot_r[m])) state_ok = 1'b0;
      if (owned_r[m] && timed_out_r[m]
          && !(end_pend_r[m] && end_status_r[m] == ST_MBX_TIMEOUT)
          && !(end_out && md_r.status == ST_MBX_TIMEOUT)) state_ok = 1'b0;
      if ((state_r[m] == MB_READY || state_r[m] == MB_APPLYING) && !(filled_r[m] && copied_r[m]))
        state_ok = 1'b0;
    end
  end

  // ENVIRONMENT
  // The recovery controller asks for a mailbox slot with a buffer slot that
  // no queue asks for and no mailbox slot holds. Sector news, locator
  // results and apply results name exactly one mailbox slot that waits for
  // them, and the pool grants only a request.
  logic [NUM_QUEUES-1:0] req_ok;
  logic                  news_ok;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      req_ok[q] = !i_mw_req[q] || int'(i_mw_slot[q]) < NUM_SLOTS;
      for (int m = 0; m < NUM_MBX; m++) begin
        if (i_mw_req[q] && owned_r[m] && owned_slot_r[m] == i_mw_slot[q]) req_ok[q] = 1'b0;
      end
      for (int p = 0; p < q; p++) begin
        if (i_mw_req[q] && i_mw_req[p] && i_mw_slot[q] == i_mw_slot[p]) req_ok[q] = 1'b0;
      end
    end
    news_ok = (!i_mev_valid || one_hot(mev_hit)) && (!i_loc_grant || o_loc_req)
              && (!i_loc_synd_valid || one_hot(synd_hit)) && (!i_loc_res_valid || one_hot(res_hit))
              && (!i_apply_res_valid || one_hot(apply_hit));
  end

`ifdef FORMAL
  logic checking;

  assign checking = started_r && i_rst_n;

  always_comb begin
    if (checking) begin
      m_req: assume (&req_ok);
      m_news: assume (news_ok);
      // The map copy is cut from the proof. It may end in any cycle, but
      // only for a slot whose copy was asked for and has not ended.
      m_copy: assume (!copy_done || copying_r[copy_mslot]);
    end
  end

  // PROPERTIES
  for (genvar m = 0; m < NUM_MBX; m++) begin : g_slot
    always_comb if (checking) a_one_sector: assert (one_sector[m]);
    always_comb if (checking) a_distinct: assert (distinct[m]);
    always_comb if (checking) a_gen_step: assert (gen_step[m]);
    always_comb if (checking) a_no_late_apply: assert (no_late_apply[m]);
    always_comb if (checking) a_timeout_ends: assert (timeout_ends[m]);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_comb if (checking) a_cap_grant: assert (cap_grant_ok[q]);
    always_comb if (checking) a_cap_held: assert (cap_held_ok[q]);
    always_comb if (checking) c_cap_full: cover (cap_used_r[q] >= 3'd2 && held_q[q] == cap_used_r[q] && i_mw_req[q]);
  end

  always_comb if (checking) a_end_once: assert (end_once);
  always_comb if (checking) c_regrant: cover ((granted & handed_end_r) != '0);
  always_comb if (checking) a_end_status: assert (end_status_ok);
  always_comb if (checking) a_state: assert (state_ok);
`else
  // SIMULATION
  m_req: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mw_req != '0 |-> &req_ok)
    else $error("ilc_mbx_props: mailbox request for a buffer slot already asked for or held");
  m_news: assert property (@(posedge i_clk) disable iff (!i_rst_n) news_ok)
    else $error("ilc_mbx_props: sector news or a result names no waiting mailbox slot");

  for (genvar m = 0; m < NUM_MBX; m++) begin : g_slot
    a_one_sector: assert property (@(posedge i_clk) disable iff (!i_rst_n) granted[m] |-> !owned_r[m])
      else $error("ilc_mbx_props: mailbox slot %0d granted while it holds a sector", m);
    a_distinct: assert property (@(posedge i_clk) disable iff (!i_rst_n) distinct[m])
      else $error("ilc_mbx_props: mailbox slot %0d holds the buffer slot of another", m);
    a_gen_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      granted[m] |=> gen_r[m] == gen_prev_r[m] + MBX_GEN_W'(1))
      else $error("ilc_mbx_props: GEN of mailbox slot %0d not stepped at its grant", m);
    a_gen_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !granted[m] |=> gen_r[m] == gen_prev_r[m])
      else $error("ilc_mbx_props: GEN of mailbox slot %0d changed without a grant", m);
    // A command acts one cycle after it reaches the slot.
    a_no_late_apply: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      times_out[m] |=> !(cmd_apply && cmd_mslot == MBX_W'(m)))
      else $error("ilc_mbx_props: apply accepted for mailbox slot %0d as it timed out", m);
    a_timeout_ends: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      times_out[m] |=> (state_r[m] == MB_FREE && end_pend_r[m] && end_status_r[m] == ST_MBX_TIMEOUT))
      else $error("ilc_mbx_props: timeout of mailbox slot %0d did not end its sector", m);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_cap_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (grant_ok && o_mw_grant_q == QUEUE_W'(q)) |-> (held_q[q] < cap_used_r[q]))
      else $error("ilc_mbx_props: queue %0d granted a mailbox slot while holding %0d under cap %0d", q,
                  held_q[q], cap_used_r[q]);
    a_cap_held: assert property (@(posedge i_clk) disable iff (!i_rst_n) held_q[q] <= cap_peak_r[q])
      else $error("ilc_mbx_props: queue %0d holds %0d mailbox slots, above every cap since it held none", q,
                  held_q[q]);
  end

  a_end_once: assert property (@(posedge i_clk) disable iff (!i_rst_n) end_move |-> one_hot(end_taken))
    else $error("ilc_mbx_props: MDN_END for slot %0d belongs to no sector in the mailbox", o_mdone.slot);
  a_end_status: assert property (@(posedge i_clk) disable iff (!i_rst_n) end_move |-> end_status_ok)
    else $error("ilc_mbx_props: a timed-out sector ended with status %0d", o_mdone.status);
`endif

endmodule

bind ilc_mbx ilc_mbx_props u_props (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_mbx_cap         (i_mbx_cap),
  .i_mw_req          (i_mw_req),
  .i_mw_slot         (i_mw_slot),
  .o_mw_grant_q      (o_mw_grant_q),
  .i_mev_valid       (i_mev_valid),
  .i_mev             (i_mev),
  .o_mdone_valid     (o_mdone_valid),
  .i_mdone_ready     (i_mdone_ready),
  .o_mdone           (o_mdone),
  .i_loc_grant       (i_loc_grant),
  .o_loc_req         (o_loc_req),
  .i_loc_synd_valid  (i_loc_synd_valid),
  .i_loc_res_valid   (i_loc_res_valid),
  .i_apply_res_valid (i_apply_res_valid),
  .state_r           (state_r),
  .gen_r             (gen_r),
  .slot_r            (slot_r),
  .grant_ok          (grant_ok),
  .free_mslot        (free_mslot),
  .timeout           (timeout),
  .discard_r         (discard_r),
  .cmd_apply         (cmd_apply),
  .cmd_release       (cmd_release),
  .cmd_mslot         (cmd_mslot),
  .mev_hit           (mev_hit),
  .synd_hit          (synd_hit),
  .res_hit           (res_hit),
  .apply_hit         (apply_hit),
  .copy_done         (copy_done),
  .copy_mslot        (copy_mslot),
  .filled_r          (filled_r),
  .copied_r          (copied_r),
  .end_pend_r        (end_pend_r),
  .end_status_r      (end_status_r),
  .md_valid_r        (md_valid_r),
  .md_mslot_r        (md_mslot_r),
  .md_r              (md_r),
  .allow_r           (allow_r),
  .no_cap_r          (no_cap_r),
  .grant_r           (grant_r),
  .cand_r            (cand_r),
  .cand_ok_r         (cand_ok_r),
  .grantable         (grantable)
);
