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
  input  logic [NUM_BM-1:0]             i_fg_pending,      // hard decodes not yet on a Chien engine
  input  logic [NUM_BM-1:0]             i_eng_to_ch,
  input  logic [NUM_CH-1:0]             i_ch_ready,
  input  logic [NUM_CH-1:0]             i_ch_pos_ready,

  // STAGE
  output logic                          o_start,
  output logic                          o_charge,          // Chase apply starts against the credit
  output logic                          o_ch,
  output logic                          o_ch_r,
  output logic                          o_run,
  output logic                          o_port,
  output logic [SLOT_W-1:0]             o_slot,
  output mode_t                         o_mode,
  output logic [CREDIT_W-1:0]           o_cost,
  output logic                          o_pos_valid,
  output logic [POS_W-1:0]              o_pos,
  output logic                          o_pos_last
);

  logic                    apl_turn_r;      // port that wins the next tie
  logic                    apl_chase_ok;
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
  logic [CREDIT_W-1:0]     apl_cost_r;
  mode_t                   apl_mode;
  logic                    apl_take;
  logic                    apl_start;
  logic                    apl_ch;
  logic                    apl_pos_end;

  // Slot numbers stop at NUM_SLOTS - 1, so the lookup decodes them in full.
  always_comb begin
    apl_mode = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (apl_in_slot == SLOT_W'(s)) apl_mode = i_slot_ctx[s].mode;
    end
  end

  // APPLY INTAKE
  // One apply at a time, taken into a register with its mode and port. It
  // holds its Chien front end from the start to its last position. A Chase
  // apply is taken whenever the stage is free and the mailbox apply is not
  // granted in that cycle. The two alternate when both can go.
  assign o_apply_ready = !apl_busy_r && !i_apply2_take && i_rst_n;
  assign apl_take2 = i_apply2_take;
  assign apl_take = (i_apply_valid && o_apply_ready) || apl_take2;
  assign apl_in_slot = apl_take2 ? i_apply2_slot : i_apply_slot;
  assign apl_ch = !i_ch_ready[0];
  assign o_apply2_ask = i_apply2_valid && !apl_take && (!apl_busy_r || apl_pos_end);
  assign o_apply2_open = !apl_busy_r && (!i_apply_valid || apl_turn_r);

  // A Chase apply is background work and waits for credit like a scan. A
  // mailbox apply waits for the decodes granted before it to reach a Chien
  // engine, or to end without one.
  assign apl_chase_ok = !i_fg_waiting || i_share == '0 || i_credit >= apl_cost_r;
  assign apl_mbx_ok = (apl_ahead_r & i_fg_pending) == '0;
  assign apl_start = apl_busy_r && !apl_run_r && (|i_ch_ready) && (apl_port_r ? apl_mbx_ok : apl_chase_ok);
  assign o_charge = apl_start && !apl_port_r && i_fg_waiting && i_share != '0;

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
      apl_mode_r <= apl_mode;
      apl_cost_r <= apply_cost(apl_mode.tsel);
    end
    if (apl_start) apl_ch_r <= apl_ch;
  end

  assign o_start = apl_start;
  assign o_ch = apl_ch;
  assign o_ch_r = apl_ch_r;
  assign o_run = apl_run_r;
  assign o_port = apl_port_r;
  assign o_slot = apl_slot_r;
  assign o_mode = apl_mode_r;
  assign o_cost = apl_cost_r;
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
`endif

endmodule
