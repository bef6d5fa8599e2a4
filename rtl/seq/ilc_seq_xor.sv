// Member reads of the XOR rebuild in a channel sequencer: intake, die entry, accumulator asks, cancels, member ends and the sharing debts.
module ilc_seq_xor
  import ilc_pkg::*;
  import ilc_seq_pkg::*;
#(
    parameter int CHAN = 0
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_chan_rst,
    input logic [XSHARE_W-1:0] i_xor_share,

    // ILC_XOR
    input  logic                    i_mr_valid,
    input  xor_read_t               i_mr,
    input  logic                    i_cancel,
    input  logic       [XNUM_W-1:0] i_cancel_num,
    output logic                    o_ask_valid,
    input  logic                    i_ask_ready,
    output xor_ask_t                o_ask,
    input  logic                    i_grant_valid,
    input  xor_grant_t              i_grant,
    output logic                    o_mend_valid,
    output xor_mend_t               o_mend,

    // DIE STATE
    input phase_e i_phase[DIES_PER_CHAN],
    input logic [DIES_PER_CHAN-1:0] i_rr_act,
    input logic [DIES_PER_CHAN-1:0] i_rr_pend,
    input logic [DIES_PER_CHAN-1:0] i_hold_valid,
    input logic [DIES_PER_CHAN-1:0] i_pass,
    input logic [DIES_PER_CHAN-1:0] i_end_pend,  // a job end or park event not yet taken
    input logic [DIES_PER_CHAN-1:0] i_die_wait,  // jobs listed for the die
    input logic [DIES_PER_CHAN-1:0] i_disp_hot,
    input logic [DIES_PER_CHAN-1:0] i_rr_hot,
    input logic [DIES_PER_CHAN-1:0] i_alloc_hot,
    input logic [DIES_PER_CHAN-1:0] i_cand,  // die waits for a program
    input logic [DIES_PER_CHAN-1:0] i_mr_act,
    input logic [DIES_PER_CHAN-1:0] i_mr_fail,  // member read ended without its stream
    input logic [DIES_PER_CHAN-1:0] i_mr_timeout,
    input logic i_mdout,  // a member's data-out program runs
    input logic i_dout_prog,  // a data-out program runs or starts

    // TO THE DIES
    output logic     [DIES_PER_CHAN-1:0] o_enter_hot,
    output reread_t                      o_enter,
    output logic     [DIES_PER_CHAN-1:0] o_wait,
    output logic     [DIES_PER_CHAN-1:0] o_cancel,
    output logic     [DIES_PER_CHAN-1:0] o_refuse,
    output logic     [DIES_PER_CHAN-1:0] o_granted,
    output logic                         o_mhold,  // from a member's ask to its last beat
    output logic     [DIES_PER_CHAN-1:0] o_mgo,  // granted member, its data-out program next
    output xor_tag_t                     o_tag      [DIES_PER_CHAN]
);

  localparam int NDIE = DIES_PER_CHAN;
  localparam int DEBT_W = 24;
  localparam logic [DEBT_W-1:0] DEBT_MAX = '1;

  // MEMBER STATE
  logic       [  NDIE-1:0] pend_r;
  logic       [  NDIE-1:0] pend_nxt;
  xor_read_t               rec_r                                     [NDIE];
  logic       [  NDIE-1:0] asked_r;
  logic       [  NDIE-1:0] granted_r;
  logic       [  NDIE-1:0] first_r;
  logic       [  NDIE-1:0] raised;
  logic       [  NDIE-1:0] cancel_hit;
  logic       [  NDIE-1:0] enter_ok;
  logic       [  NDIE-1:0] grant_hit;

  // REGISTERED INPUTS
  logic                    cancel_r;
  logic       [XNUM_W-1:0] cancel_num_r;
  logic                    grant_valid_r;
  xor_grant_t              grant_r;
  logic       [       4:0] share_r;

  // ASK
  logic                    ask_valid_r;
  logic       [ DIE_W-1:0] ask_die_r;
  logic       [  NDIE-1:0] ask_cand;
  logic                    ask_take;

  // MEMBER ENDS
  logic       [  NDIE-1:0] mend_pend_r;
  logic       [  NDIE-1:0] mend_pend_nxt;
  mend_e                   mend_kind_r                               [NDIE];
  logic       [  NDIE-1:0] mend_pick;
  logic                    mend_valid_r;
  xor_mend_t               mend_r;

  // DEBTS
  logic       [DEBT_W-1:0] die_debt_r                                [NDIE];
  logic       [DEBT_W-1:0] bus_debt_r;
  logic       [  NDIE-1:0] die_busy;  // other work waits for the die
  logic                    bus_wait;
  logic       [       4:0] debt_up;
  logic       [       4:0] debt_down;

  // INPUT REGISTERS
  // Each answer of ilc_xor is registered here first, and an ask or answer
  // that meets the channel reset is dropped with the member state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_chan_rst) begin
      cancel_r <= 1'b0;
      grant_valid_r <= 1'b0;
    end else begin
      cancel_r <= i_cancel;
      grant_valid_r <= i_grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cancel_num_r <= i_cancel_num;
    grant_r <= i_grant;
  end

  // XOR_SHARE above 16 acts as 16.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) share_r <= '0;
    else share_r <= (i_xor_share > XSHARE_W'(16)) ? 5'd16 : 5'(i_xor_share);
  end

  assign debt_up   = 5'd16 - share_r;
  assign debt_down = share_r;

  // DEBTS
  always_comb begin
    bus_wait = |(i_cand & ~i_mr_act);
    for (int d = 0; d < NDIE; d++) die_busy[d] = i_die_wait[d] || i_rr_pend[d];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_debt_r <= '0;
      for (int d = 0; d < NDIE; d++) die_debt_r[d] <= '0;
    end else begin
      for (int d = 0; d < NDIE; d++) begin
        if (i_mr_act[d] && die_busy[d]) begin
          die_debt_r[d] <= (die_debt_r[d] > DEBT_MAX - DEBT_W'(debt_up)) ? DEBT_MAX
                           : die_debt_r[d] + DEBT_W'(debt_up);
        end else if (die_busy[d]) begin
          die_debt_r[d] <= (die_debt_r[d] > DEBT_W'(debt_down)) ? die_debt_r[d] - DEBT_W'(debt_down)
                           : '0;
        end
      end
      if (i_mdout && bus_wait) begin
        bus_debt_r <= (bus_debt_r > DEBT_MAX - DEBT_W'(debt_up)) ? DEBT_MAX
                      : bus_debt_r + DEBT_W'(debt_up);
      end else if (bus_wait && !i_mdout) begin
        bus_debt_r <= (bus_debt_r > DEBT_W'(debt_down)) ? bus_debt_r - DEBT_W'(debt_down) : '0;
      end
    end
  end

  // MEMBER CONDITIONS
  // A member read is cancelled until it has raised its ask. One enters its
  // die only when the die is idle, no re-read waits, and the die's debt is
  // paid or nothing else waits there. It never enters in the cycle of a
  // re-read take on any die, because both start through one column unit.
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      raised[d] = asked_r[d] || granted_r[d] || (ask_valid_r && int'(ask_die_r) == d);
      cancel_hit[d] = cancel_r && cancel_num_r == rec_r[d].num && !raised[d];
      enter_ok[d] = pend_r[d] && !cancel_hit[d] && !i_chan_rst && i_phase[d] == PH_IDLE
                    && !i_rr_act[d] && !i_rr_pend[d] && !i_hold_valid[d] && !i_pass[d] && !i_end_pend[d]
                    && !i_disp_hot[d] && (i_rr_hot == '0) && !i_alloc_hot[d]
                    && (die_debt_r[d] == '0 || !die_busy[d]);
      o_cancel[d] = i_mr_act[d] && cancel_hit[d] && i_phase[d] inside {PH_READ, PH_DOUT};
      grant_hit[d] = grant_valid_r && int'(grant_r.die) == d && asked_r[d] && grant_r.num == rec_r[d].num;
      o_refuse[d] = grant_hit[d] && !grant_r.ok && i_mr_act[d];
      ask_cand[d] = i_mr_act[d] && i_phase[d] == PH_DOUT && !raised[d] && !cancel_hit[d]
                    && !i_dout_prog && (bus_debt_r == '0 || !bus_wait);
    end
  end

  // One die enters a cycle, the lowest, so the column unit takes one start.
  assign o_enter_hot = enter_ok & ~(enter_ok - NDIE'(1));

  // The number and the channel bits of the record stay behind.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    xor_read_t m;
    m = rec_r[0];
    for (int d = 0; d < NDIE; d++) begin
      if (o_enter_hot[d]) m = rec_r[d];
    end
    o_enter = '0;
    o_enter.slot = m.slot;
    o_enter.ctx.queue = m.queue;
    o_enter.ctx.chan = CHAN_W'(CHAN);
    o_enter.ctx.die = m.gdie[DIE_W-1:0];
    o_enter.ctx.ptype = m.ptype;
    o_enter.ctx.row = m.row;
    o_enter.ctx.sector = m.sector;
    o_enter.ctx.mode = m.mode;
    o_enter.ctx.rkind = RK_RETRY;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // MEMBER RECORDS
  always_comb begin
    pend_nxt = pend_r & ~o_enter_hot & ~cancel_hit;
    if (i_mr_valid) pend_nxt[i_mr.gdie[DIE_W-1:0]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_chan_rst) begin
      pend_r <= '0;
      asked_r <= '0;
      granted_r <= '0;
      first_r <= '0;
    end else begin
      pend_r <= pend_nxt;
      for (int d = 0; d < NDIE; d++) begin
        if (ask_take && int'(ask_die_r) == d) asked_r[d] <= 1'b1;
        if (grant_hit[d] && grant_r.ok) begin
          granted_r[d] <= 1'b1;
          first_r[d]   <= grant_r.first;
        end
        if (!i_mr_act[d] && !pend_r[d]) begin
          asked_r[d]   <= 1'b0;
          granted_r[d] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mr_valid) rec_r[i_mr.gdie[DIE_W-1:0]] <= i_mr;
  end

  // ASK
  assign ask_take = ask_valid_r && i_ask_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_chan_rst) begin
      ask_valid_r <= 1'b0;
      ask_die_r   <= '0;
    end else if (ask_take || !ask_valid_r) begin
      ask_valid_r <= |ask_cand;
      ask_die_r   <= die_index(ask_cand & ~(ask_cand - NDIE'(1)));
    end
  end

  // The ask just taken is not raised again in the cycle after it.
  assign o_ask_valid = ask_valid_r;
  assign o_ask.num   = rec_r[ask_die_r].num;
  assign o_ask.die   = ask_die_r;

  // MEMBER ENDS
  // A cancelled read that never entered its die and a read that ended in
  // its die without a stream each send one end, lowest die first.
  always_comb begin
    mend_pend_nxt = mend_pend_r & ~mend_pick;
    for (int d = 0; d < NDIE; d++) begin
      if ((pend_r[d] && cancel_hit[d]) || i_mr_fail[d]) mend_pend_nxt[d] = 1'b1;
    end
  end

  assign mend_pick = mend_pend_r & ~(mend_pend_r - NDIE'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_chan_rst) begin
      mend_pend_r  <= '0;
      mend_valid_r <= 1'b0;
    end else begin
      mend_pend_r  <= mend_pend_nxt;
      mend_valid_r <= |mend_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NDIE; d++) begin
      if (pend_r[d] && cancel_hit[d]) mend_kind_r[d] <= MEND_CANCELLED;
      else if (i_mr_fail[d]) mend_kind_r[d] <= i_mr_timeout[d] ? MEND_TIMEOUT : MEND_CANCELLED;
    end
    mend_r.die  <= die_index(mend_pick);
    mend_r.num  <= rec_r[die_index(mend_pick)].num;
    mend_r.kind <= mend_kind_r[die_index(mend_pick)];
  end

  assign o_mend_valid = mend_valid_r;
  assign o_mend = mend_r;

  // OUTPUTS
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      o_tag[d].valid = 1'b1;
      o_tag[d].first = first_r[d];
      o_tag[d].slot  = rec_r[d].slot;
      o_tag[d].num   = rec_r[d].num;
    end
  end

  assign o_wait = pend_r;
  assign o_granted = granted_r;

  // CHANNEL ORDER
  // No other data-out program starts from a member's ask to its last beat,
  // and a granted member's data-out program starts before any other program.
  // An ask never rises in the cycle a data-out program starts.
  assign o_mhold = ask_valid_r || |((asked_r | granted_r) & i_mr_act);

  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      o_mgo[d] = i_mr_act[d] && i_phase[d] == PH_DOUT && (granted_r[d] || (grant_hit[d] && grant_r.ok));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mr_chan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      i_mr_valid |-> i_mr.gdie[GDIE_W-1:DIE_W] == CHAN_W'(CHAN))
  else $error("ilc_seq_xor: member read for another channel");
  a_mr_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      i_mr_valid |-> !pend_r[i_mr.gdie[DIE_W-1:0]] && !i_mr_act[i_mr.gdie[DIE_W-1:0]]
      && !mend_pend_r[i_mr.gdie[DIE_W-1:0]])
  else $error("ilc_seq_xor: second member read for one die");
  a_ask_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      o_ask_valid && !i_ask_ready |=> o_ask_valid && $stable(
      o_ask
  ))
  else $error("ilc_seq_xor: ask dropped or changed before it was taken");
  a_grant_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      grant_valid_r && grant_r.num == rec_r[grant_r.die].num && i_mr_act[grant_r.die]
      |-> asked_r[grant_r.die] && !granted_r[grant_r.die])
  else $error("ilc_seq_xor: accumulator answer for a member that did not ask");
  a_ask_no_dout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      $rose(o_ask_valid) |-> $past(!i_dout_prog))
  else $error("ilc_seq_xor: accumulator ask raised while a data-out program runs");
  a_enter_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_enter_hot))
  else $error("ilc_seq_xor: two member reads enter in one cycle");
  a_enter_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_enter_hot & (i_disp_hot | i_rr_hot)) == '0)
  else $error("ilc_seq_xor: member read enters a die taking a job or a re-read");
  a_cancel_unasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cancel & (asked_r | granted_r)) == '0)
  else $error("ilc_seq_xor: member read cancelled after its ask");
  a_mend_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      (i_mr_fail & mend_pend_r) == '0)
  else $error("ilc_seq_xor: second member end for one die");
`endif

endmodule
