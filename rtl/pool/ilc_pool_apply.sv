// Apply stage of the decoder pool, shared by the Chase and mailbox apply ports.
module ilc_pool_apply
  import ilc_pkg::*;
  import ilc_pool_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  sect_ctx_t                     i_slot_ctx [NUM_SLOTS],

  // CHASE PORT
  input  logic                          i_apply_valid,
  output logic                          o_apply_ready,
  input  logic [SLOT_W-1:0]             i_apply_slot,
  input  logic                          i_apply_pos_valid,
  output logic                          o_apply_pos_ready,
  input  logic [POS_W-1:0]              i_apply_pos,
  input  logic                          i_apply_pos_last,

  // MAILBOX PORT
  input  logic                          i_apply2_valid,
  input  logic                          i_apply2_take,     // granted by the foreground arbiter
  input  logic                          i_apply2_seen,     // waiting since the cycle before
  input  logic [SLOT_W-1:0]             i_apply2_slot,
  input  logic                          i_apply2_pos_valid,
  output logic                          o_apply2_pos_ready,
  input  logic [POS_W-1:0]              i_apply2_pos,
  input  logic                          i_apply2_pos_last,
  output logic                          o_apply2_ask,
  output logic                          o_apply2_open,

  // ENGINES AND CREDIT
  input  logic                          i_fg_waiting,
  input  logic [4:0]                    i_share,
  input  logic [CREDIT_W-1:0]           i_credit,
  input  logic                          i_credit_busy,     // count still lacks a charge
  input  logic [NUM_BM-1:0]             i_fg_pending,      // hard decodes not yet on a Chien engine
  input  logic [NUM_BM-1:0]             i_eng_to_ch,
  input  logic [NUM_CH-1:0]             i_ch_ready,
  input  logic [NUM_CH-1:0]             i_ch_pos_ready,

  // STAGE
  output logic                          o_start,
  output logic                          o_chase_start,
  output logic                          o_chase_asks,      // Chase apply waits with its credit
  output logic                          o_charge,          // Chase apply starts against the credit
  output logic [CREDIT_W-1:0]           o_chase_cost,
  output logic                          o_ch,
  output logic                          o_ch_r,
  output logic                          o_run,
  output logic                          o_port,
  output logic [SLOT_W-1:0]             o_slot,
  output logic                          o_start_port,
  output logic [SLOT_W-1:0]             o_start_slot,
  output mode_t                         o_start_mode,
  output logic                          o_pos_valid,
  output logic [POS_W-1:0]              o_pos,
  output logic                          o_pos_last
);

  logic                    apl_turn_r;      // port that wins the next tie
  logic                    chase_seen_r;
  logic [SLOT_W-1:0]       chase_slot_r;
  mode_t                   chase_mode_r;
  logic [CREDIT_W-1:0]     chase_cost_r;
  logic                    chase_ok;
  logic                    chase_go;
  logic                    mbx_start;
  logic                    apl_mbx_ok;
  logic [NUM_BM-1:0]       apl_ahead_r;     // decodes granted before the mailbox apply
  logic                    apl_port_r;
  logic                    apl_take2;
  logic [SLOT_W-1:0]       apl_in_slot;
  logic                    apl_pos_valid;
  logic                    apl_pos_last;
  logic                    apl_busy_r;      // accepted, positions not all taken
  logic                    apl_run_r;       // started on a Chien engine
  logic                    apl_ch_r;
  logic [SLOT_W-1:0]       apl_slot_r;
  mode_t                   apl_mode_r;
  mode_t                   mbx_mode;
  mode_t                   chase_mode;
  logic                    apl_take;
  logic                    apl_start;
  logic                    apl_ch;
  logic                    apl_pos_end;

  // Slot numbers stop at NUM_SLOTS - 1, so the lookups decode them in full.
  // Both ports are looked up ahead of the take, to keep the lookup off the
  // mailbox grant.
  always_comb begin
    mbx_mode = '0;
    chase_mode = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_apply2_slot == SLOT_W'(s)) mbx_mode = i_slot_ctx[s].mode;
      if (i_apply_slot == SLOT_W'(s)) chase_mode = i_slot_ctx[s].mode;
    end
  end

  // CHASE INTAKE
  // A Chase apply is background work and waits for credit like a scan. It
  // waits at its port, not in the stage, and is taken only in a cycle in
  // which it starts on a Chien engine, so it never holds the stage against
  // a mailbox apply. Its slot and cost are registered first, so it is taken
  // from its second cycle on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chase_seen_r <= 1'b0;
    else chase_seen_r <= i_apply_valid && !o_apply_ready;
  end

  always_ff @(posedge i_clk) begin
    chase_slot_r <= i_apply_slot;
    chase_mode_r <= chase_mode;
    chase_cost_r <= apply_cost(chase_mode.tsel);
  end

  assign chase_ok = !i_fg_waiting || i_share == '0 || (!i_credit_busy && i_credit >= chase_cost_r);
  assign o_chase_asks = chase_seen_r && chase_ok;
  assign chase_go = o_chase_asks && !apl_busy_r && (|i_ch_ready) && !(apl_turn_r && i_apply2_seen);
  assign o_charge = chase_go && i_fg_waiting && i_share != '0;

  // APPLY INTAKE
  // One apply at a time, taken into a register with its mode and port. It
  // holds its Chien front end from the start to its last position. A
  // mailbox apply is taken on its grant and starts once the decodes granted
  // before it have reached a Chien engine, or ended without one. The two
  // ports alternate when both can go. On the mailbox's turn a Chase apply
  // waits for as long as the mailbox apply does, so the Chase take never
  // depends on the foreground arbiter in the same cycle.
  assign o_apply_ready = chase_go && i_rst_n;
  assign apl_take2 = i_apply2_take;
  assign apl_take = chase_go || apl_take2;
  assign apl_in_slot = apl_take2 ? i_apply2_slot : chase_slot_r;
  assign apl_ch = !i_ch_ready[0];
  assign o_apply2_ask = i_apply2_valid && !apl_take && (!apl_busy_r || apl_pos_end);
  assign o_apply2_open = !apl_busy_r && (!o_chase_asks || apl_turn_r);

  assign apl_mbx_ok = (apl_ahead_r & i_fg_pending) == '0;
  assign mbx_start = apl_busy_r && !apl_run_r && apl_port_r && (|i_ch_ready) && apl_mbx_ok;
  assign apl_start = chase_go || mbx_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) apl_ahead_r <= '0;
    else if (apl_take2) apl_ahead_r <= i_fg_pending;
    else apl_ahead_r <= apl_ahead_r & i_fg_pending & ~i_eng_to_ch;
  end

  assign apl_pos_valid = apl_port_r ? i_apply2_pos_valid : i_apply_pos_valid;
  assign o_pos = apl_port_r ? i_apply2_pos : i_apply_pos;
  assign apl_pos_last = apl_port_r ? i_apply2_pos_last : i_apply_pos_last;
  assign o_apply_pos_ready = apl_run_r && !apl_port_r && i_ch_pos_ready[apl_ch_r];
  assign o_apply2_pos_ready = apl_run_r && apl_port_r && i_ch_pos_ready[apl_ch_r];
  assign apl_pos_end = apl_pos_valid && apl_run_r && i_ch_pos_ready[apl_ch_r] && apl_pos_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apl_busy_r <= 1'b0;
      apl_run_r <= 1'b0;
      apl_turn_r <= 1'b0;
      apl_port_r <= 1'b0;
    end else begin
      if (apl_take) begin
        apl_turn_r <= !apl_take2;
        apl_port_r <= apl_take2;
      end
      if (apl_take) apl_busy_r <= 1'b1;
      else if (apl_pos_end) apl_busy_r <= 1'b0;
      if (apl_start) apl_run_r <= 1'b1;
      else if (apl_pos_end) apl_run_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (apl_take) begin
      apl_slot_r <= apl_in_slot;
      apl_mode_r <= apl_take2 ? mbx_mode : chase_mode_r;
    end
    if (apl_start) apl_ch_r <= apl_ch;
  end

  assign o_start = apl_start;
  assign o_chase_start = chase_go;
  assign o_chase_cost = chase_cost_r;
  assign o_ch = apl_ch;
  assign o_ch_r = apl_ch_r;
  assign o_run = apl_run_r;
  assign o_port = apl_port_r;
  assign o_slot = apl_slot_r;
  assign o_start_port = !chase_go;
  assign o_start_slot = chase_go ? chase_slot_r : apl_slot_r;
  assign o_start_mode = chase_go ? chase_mode_r : apl_mode_r;
  assign o_pos_valid = apl_pos_valid;
  assign o_pos_last = apl_pos_last;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_apply2_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (apl_start && apl_port_r) |-> ((apl_ahead_r & i_fg_pending) == '0))
    else $error("ilc_pool: mailbox apply started ahead of an earlier decode");
  a_apply_one_take: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_apply_valid && o_apply_ready && i_apply2_valid && i_apply2_take))
    else $error("ilc_pool: both apply ports taken in one cycle");
  a_chase_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chase_seen_r |-> (i_apply_valid && i_apply_slot == chase_slot_r))
    else $error("ilc_pool: Chase apply dropped or changed before it was taken");
  a_chase_not_waiting: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (apl_busy_r && !apl_run_r) |-> apl_port_r)
    else $error("ilc_pool: Chase apply waits in the apply stage");
`endif

endmodule
