// Testbench assertions on the XOR rebuild unit's ports and the buffer's slot frees.
`ifdef ILC_TB_XOR_SVA

// Member reads are followed from their send to their end as the unit interface
// gives it. A member of a channel in reset counts as ended once the port shows the
// reset, except one whose decode was requested.
module ilc_tb_xor_sva
  import ilc_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic   [NUM_DIES-1:0]   xor_group      [NUM_XOR_GROUPS],
  input logic   [NUM_CHAN-1:0]   chan_reset,
  input sect_ctx_t               slot_ctx       [NUM_SLOTS],
  input logic   [SLOT_W-1:0]     xw_slot        [NUM_QUEUES],
  input logic                    xw_grant,
  input logic   [QUEUE_W-1:0]    xw_grant_q,
  input logic   [NUM_CHAN-1:0]   mr_valid,
  input xor_read_t               mr,
  input logic                    cancel,
  input logic   [NUM_CHAN-1:0]   ask_valid,
  input xor_ask_t                ask            [NUM_CHAN],
  input logic   [NUM_CHAN-1:0]   grant_valid,
  input xor_grant_t              grant,
  input logic   [NUM_CHAN-1:0]   mend_valid,
  input xor_mend_t               mend           [NUM_CHAN],
  input logic   [NUM_CHAN-1:0]   msynd_valid,
  input xor_synd_t               msynd          [NUM_CHAN],
  input logic                    mdec_req,
  input logic                    mdec_res_valid,
  input xor_dec_res_t            mdec_res,
  input logic                    chk_valid,
  input logic                    chk_res_valid,
  input xor_dec_res_t            chk_res,
  input logic                    xres_valid,
  input logic                    xres_ready,
  input xor_res_t                xres
);
  import ilc_tb_xor_sva_pkg::*;

  typedef enum logic [2:0] {
    M_IDLE,
    M_SENT,      // read sent, no ask yet
    M_ASKED,
    M_GRANTED,   // data-out until its syndrome result
    M_DECODE
  } mstate_e;

  // REGISTERED VIEW
  longint unsigned cyc_q;
  bit              active_q;
  int              slot_q;
  int              chan_q;
  int              die_q;
  int              size_q;
  longint unsigned start_q;
  logic [XNUM_W-1:0] num_q;
  bit              num_known_q;
  int              kmax_q;
  mstate_e         mstate_q [NUM_DIES];
  longint unsigned mtime_q  [NUM_DIES];
  bit              mdec_req_q;
  longint unsigned mdec_at_q;
  bit              chk_q;
  longint unsigned chk_at_q;
  bit              xres_q;
  longint unsigned xres_at_q;

  // ENDS OF THIS CYCLE
  logic [NUM_DIES-1:0] busy_now;
  logic [NUM_DIES-1:0] ended_now;
  logic [NUM_DIES-1:0] sent_now;
  logic                outstanding_after;
  longint unsigned     k_now;
  longint unsigned     bound_now;
  longint unsigned     elapsed_now;

  function automatic bit num_ok(logic [XNUM_W-1:0] num);
    return num_known_q && num == num_q;
  endfunction

  always_comb begin
    busy_now = '0;
    ended_now = '0;
    sent_now = '0;
    for (int g = 0; g < NUM_DIES; g++) begin
      int c;
      c = g / DIES_PER_CHAN;
      busy_now[g] = mstate_q[g] != M_IDLE;
      if (mend_valid[c] && int'(mend[c].die) == g % DIES_PER_CHAN && num_ok(mend[c].num))
        ended_now[g] = 1'b1;
      if (grant_valid[c] && !grant.ok && int'(grant.die) == g % DIES_PER_CHAN && num_ok(grant.num))
        ended_now[g] = 1'b1;
      if (msynd_valid[c] && msynd[c].zero && num_ok(msynd[c].num) && mstate_q[g] == M_GRANTED)
        ended_now[g] = 1'b1;
      if (mdec_res_valid && num_ok(mdec_res.num) && mstate_q[g] == M_DECODE) ended_now[g] = 1'b1;
      if (chan_reset[c] && mstate_q[g] != M_DECODE) ended_now[g] = 1'b1;
      if (mr_valid[c] && int'(mr.gdie) == g) sent_now[g] = 1'b1;
    end
    outstanding_after = |((busy_now & ~ended_now) | sent_now);
    k_now = kmax_q;
    if (xres_q && cyc_q - xres_at_q > k_now) k_now = cyc_q - xres_at_q;
    bound_now = longint'(2 * (size_q < 1 ? 1 : size_q) + 2) * (k_now + 8);
    elapsed_now = cyc_q - start_q;
  end

  // FOLLOW THE REBUILD
  function automatic int group_size(int gdie);
    logic [NUM_DIES-1:0] taken;
    taken = '0;
    for (int k = 0; k < NUM_XOR_GROUPS; k++) begin
      logic [NUM_DIES-1:0] mask;
      mask = xor_group[k] & ~taken;
      taken |= xor_group[k];
      if (mask[gdie]) return $countones(mask);
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cyc_q <= cyc_q + 1;
      active_q <= 1'b0;
      num_known_q <= 1'b0;
      mdec_req_q <= 1'b0;
      chk_q <= 1'b0;
      xres_q <= 1'b0;
      for (int g = 0; g < NUM_DIES; g++) mstate_q[g] <= M_IDLE;
      for (int s = 0; s < NUM_SLOTS; s++) held[s] <= 1'b0;
    end else begin
      int kmax;
      int size;
      kmax = kmax_q;
      cyc_q <= cyc_q + 1;

      // Start: the group as the registers stand in the first cycles
      if (xw_grant === 1'b1 && !active_q) begin
        int s;
        s = int'(xw_slot[xw_grant_q]);
        active_q <= 1'b1;
        slot_q <= s;
        chan_q <= int'(slot_ctx[s].chan);
        die_q <= int'(slot_ctx[s].die);
        size_q <= group_size(int'(slot_ctx[s].chan) * DIES_PER_CHAN + int'(slot_ctx[s].die));
        start_q <= cyc_q;
        num_known_q <= 1'b0;
        kmax = 0;
        held[s] <= 1'b1;
      end else if (active_q && cyc_q - start_q < 6) begin
        size = group_size(chan_q * DIES_PER_CHAN + die_q);
        if (size > size_q) size_q <= size;
      end

      // Member reads
      for (int g = 0; g < NUM_DIES; g++) begin
        int c;
        int d;
        c = g / DIES_PER_CHAN;
        d = g % DIES_PER_CHAN;
        if (sent_now[g]) begin
          mstate_q[g] <= M_SENT;
          mtime_q[g] <= cyc_q;
          num_q <= mr.num;
          num_known_q <= 1'b1;
        end else if (ended_now[g] && mstate_q[g] != M_IDLE) begin
          if ((mstate_q[g] == M_SENT || mstate_q[g] == M_GRANTED) && !chan_reset[c])
            kmax = int'(cyc_q - mtime_q[g]) > kmax ? int'(cyc_q - mtime_q[g]) : kmax;
          mstate_q[g] <= M_IDLE;
        end else if (mstate_q[g] == M_SENT && ask_valid[c] && int'(ask[c].die) == d && num_ok(ask[c].num)) begin
          kmax = int'(cyc_q - mtime_q[g]) > kmax ? int'(cyc_q - mtime_q[g]) : kmax;
          mstate_q[g] <= M_ASKED;
        end else if (grant_valid[c] && grant.ok && int'(grant.die) == d && num_ok(grant.num) &&
                     mstate_q[g] != M_IDLE) begin
          mstate_q[g] <= M_GRANTED;
          mtime_q[g] <= cyc_q;
        end else if (mstate_q[g] == M_GRANTED && msynd_valid[c] && num_ok(msynd[c].num)) begin
          kmax = int'(cyc_q - mtime_q[g]) > kmax ? int'(cyc_q - mtime_q[g]) : kmax;
          mstate_q[g] <= M_DECODE;
        end
      end

      // Member decode, check and result
      mdec_req_q <= mdec_req === 1'b1;
      if (mdec_req === 1'b1 && !mdec_req_q) mdec_at_q <= cyc_q;
      if (mdec_res_valid === 1'b1 && num_ok(mdec_res.num))
        kmax = int'(cyc_q - mdec_at_q) > kmax ? int'(cyc_q - mdec_at_q) : kmax;
      chk_q <= chk_valid === 1'b1;
      if (chk_valid === 1'b1 && !chk_q) chk_at_q <= cyc_q;
      if (chk_res_valid === 1'b1 && num_ok(chk_res.num))
        kmax = int'(cyc_q - chk_at_q) > kmax ? int'(cyc_q - chk_at_q) : kmax;
      xres_q <= xres_valid === 1'b1 && !(xres_ready === 1'b1);
      if (xres_valid === 1'b1 && !xres_q) xres_at_q <= cyc_q;
      kmax_q <= kmax;

      // End
      if (xres_valid === 1'b1 && xres_ready === 1'b1 && active_q) begin
        rebuild_t r;
        r.start = start_q;
        r.ended = cyc_q;
        r.slot = slot_q;
        r.chan = chan_q;
        r.die = die_q;
        r.size = size_q;
        r.k = int'(k_now > kmax ? k_now : kmax);
        r.bound = longint'(2 * (size_q < 1 ? 1 : size_q) + 2) * (r.k + 8);
        r.ok = xres.ok;
        rebuilds.push_back(r);
        active_q <= 1'b0;
        num_known_q <= 1'b0;
        held[slot_q] <= 1'b0;
      end
    end
  end

  final begin
    if (active_q)
      $error("XOR rebuild of slot %0d (die %0d.%0d), taken at cycle %0d, had not ended at cycle %0d",
             slot_q, chan_q, die_q, start_q, cyc_q);
    if (rebuilds.size() != 0) begin
      int kmax;
      real worst;
      kmax = 0;
      worst = 0.0;
      foreach (rebuilds[i]) begin
        if (rebuilds[i].k > kmax) kmax = rebuilds[i].k;
        if (real'(rebuilds[i].ended - rebuilds[i].start) / rebuilds[i].bound > worst)
          worst = real'(rebuilds[i].ended - rebuilds[i].start) / rebuilds[i].bound;
      end
      $display("XOR rebuild assertions: %0d rebuilds ended, longest answer K %0d, at most %0.1f%% of the bound (2G + 2)(K + 8), %0d frees of a held slot",
               rebuilds.size(), kmax, 100.0 * worst, frees_held);
    end
  end

  // ASSERTIONS
  // The slot is handed back only when no member read of the rebuild is outstanding.
  a_result_after_members: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    xres_valid |-> active_q && !outstanding_after)
  else $error("XOR rebuild of slot %0d: result shown with a member read outstanding (dies %08h)",
              slot_q, (busy_now & ~ended_now) | sent_now);

  // Every rebuild ends within (2G + 2)(K + 8) cycles of its wait-list grant, K being the
  // longest answer of the units around it in that rebuild.
  a_rebuild_bound: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (xres_valid && xres_ready && active_q) |-> elapsed_now <= bound_now)
  else $error("XOR rebuild of slot %0d (G %0d): %0d cycles from its start, bound %0d with K %0d",
              slot_q, size_q, elapsed_now, bound_now, k_now);

  a_one_rebuild: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    xw_grant |-> !active_q)
  else $error("XOR wait-list grant while the rebuild of slot %0d is in flight", slot_q);

  c_drain: cover property (@(posedge clk) disable iff (rst_n !== 1'b1) cancel && outstanding_after);
  c_rebuilt: cover property (@(posedge clk) disable iff (rst_n !== 1'b1) xres_valid && xres_ready && xres.ok);
endmodule

// No slot that is the target of a rebuild is freed before the rebuild's result is
// taken. The held flags come from the rebuild unit's checker one cycle late, so a free
// in the very cycle of the result counts as a failure too.
module ilc_tb_xor_free_sva
  import ilc_pkg::*;
#(
  parameter int NUM_FREE_PORTS = 2 + NUM_CHAN
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic [NUM_FREE_PORTS-1:0] free_valid,
  input logic [SLOT_W-1:0]         free_slot [NUM_FREE_PORTS]
);
  import ilc_tb_xor_sva_pkg::*;

  logic [NUM_FREE_PORTS-1:0] free_held;

  always_comb
    for (int k = 0; k < NUM_FREE_PORTS; k++)
      free_held[k] = free_valid[k] === 1'b1 && held[int'(free_slot[k])];

  always @(posedge clk) if (rst_n === 1'b1 && free_held != '0) frees_held++;

  a_target_not_freed: assert property (@(posedge clk) disable iff (rst_n !== 1'b1) free_held == '0)
  else $error("slot freed while it is the target of a rebuild in flight (free ports %b)", free_held);
endmodule

bind ilc_xor ilc_tb_xor_sva u_xor_sva (
  .clk            (i_clk),
  .rst_n          (i_rst_n),
  .xor_group      (i_xor_group),
  .chan_reset     (i_chan_reset),
  .slot_ctx       (i_slot_ctx),
  .xw_slot        (i_xw_slot),
  .xw_grant       (o_xw_grant),
  .xw_grant_q     (o_xw_grant_q),
  .mr_valid       (o_mr_valid),
  .mr             (o_mr),
  .cancel         (o_cancel),
  .ask_valid      (i_ask_valid),
  .ask            (i_ask),
  .grant_valid    (o_grant_valid),
  .grant          (o_grant),
  .mend_valid     (i_mend_valid),
  .mend           (i_mend),
  .msynd_valid    (i_msynd_valid),
  .msynd          (i_msynd),
  .mdec_req       (o_mdec_req),
  .mdec_res_valid (i_mdec_res_valid),
  .mdec_res       (i_mdec_res),
  .chk_valid      (o_chk_valid),
  .chk_res_valid  (i_chk_res_valid),
  .chk_res        (i_chk_res),
  .xres_valid     (o_xres_valid),
  .xres_ready     (i_xres_ready),
  .xres           (o_xres)
);

bind ilc_top ilc_tb_xor_free_sva u_xor_free_sva (
  .clk        (i_clk),
  .rst_n      (i_rst_n),
  .free_valid (free_valid),
  .free_slot  (free_slot)
);

`endif
