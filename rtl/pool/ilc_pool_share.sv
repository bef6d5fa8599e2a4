// Background grants of the decoder pool and the Chase share credit.
module ilc_pool_share
  import ilc_pkg::*;
  import ilc_pool_pkg::*;
#(
  parameter logic [CREDIT_W-1:0] CREDIT_MAX = CREDIT_W'(MAX_SCAN * SHARE_ONE)
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [4:0]                    i_chase_share,
  input  sect_ctx_t                     i_slot_ctx [NUM_SLOTS],

  // BACKGROUND REQUESTS
  input  logic                          i_bg_req,
  input  logic [SLOT_W-1:0]             i_bg_slot,
  output logic                          o_bg_grant,
  input  logic                          i_fg_waiting,
  input  logic                          i_bg_active,
  input  logic [NUM_BM-1:0]             i_eng_free,
  output logic                          o_bg_take,
  output logic                          o_bg_eng,
  output mode_t                         o_bg_mode,

  // CHARGES
  input  logic                          i_scan_start,      // background scan starts
  input  logic [CREDIT_W-1:0]           i_scan_cost,
  input  logic                          i_scan_pass,       // that scan needs no credit
  input  logic                          i_apply_start,     // Chase apply starts
  input  logic                          i_apply_charge,    // that apply needs credit
  input  logic [CREDIT_W-1:0]           i_apply_cost,
  output logic [4:0]                    o_share,
  output logic [CREDIT_W-1:0]           o_credit,
  output logic                          o_credit_busy      // a charge is still to be taken
);

  logic [4:0]              share_r;         // a cycle behind the register
  logic                    bg_seen_r;
  mode_t                   bg_mode;
  mode_t                   bg_mode_r;
  logic [CREDIT_W-1:0]     bg_cost_r;
  logic                    bg_ok;
  logic                    bg_take;
  logic [CREDIT_W-1:0]     credit_r;
  logic [CREDIT_W:0]       credit_sum;
  logic                    charged_r;
  logic [CREDIT_W-1:0]     scan_charge_r;
  logic [CREDIT_W-1:0]     apply_charge_r;
  logic [CREDIT_W:0]       charge_sum;

  // The share is registered before any use, to keep the register's wires
  // off the background grant. A write of 0 therefore lets one more grant through.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) share_r <= '0;
    else share_r <= (i_chase_share > 5'(SHARE_ONE)) ? 5'(SHARE_ONE) : i_chase_share;
  end

  // Slot numbers stop at NUM_SLOTS - 1, so the lookup decodes them in full.
  always_comb begin
    bg_mode = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_bg_slot == SLOT_W'(s)) bg_mode = i_slot_ctx[s].mode;
    end
  end

  // BACKGROUND GRANT
  // The slot's cost is registered first, so a request is granted from its second cycle on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_seen_r <= 1'b0;
    end else begin
      bg_seen_r <= i_bg_req && !o_bg_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    bg_mode_r <= bg_mode;
    bg_cost_r <= scan_cost(bg_mode.sect_1k, bg_mode.tsel);
  end

  assign bg_ok = i_bg_req && bg_seen_r && (share_r != '0) && !i_bg_active &&
                 (!i_fg_waiting || (credit_r >= bg_cost_r));
  assign o_bg_eng = i_eng_free[0] ? 1'b0 : 1'b1;
  assign bg_take = bg_ok && (|i_eng_free);
  assign o_bg_take = bg_take;
  assign o_bg_grant = bg_take && i_rst_n;
  assign o_bg_mode = bg_mode_r;

  // BACKGROUND CREDIT
  // Counted in sixteenths of a search cycle, refilled by the share of both engines each cycle.
  // A start's charge is registered and taken from the count a cycle late, to
  // keep the Chien assignment off the count's adders. While a charge is
  // pending the count is one start too high, so no start that needs credit
  // may read it then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_r <= 1'b0;
      scan_charge_r <= '0;
      apply_charge_r <= '0;
    end else begin
      charged_r <= i_scan_start || i_apply_start;
      scan_charge_r <= i_scan_start ? i_scan_cost : '0;
      apply_charge_r <= i_apply_start ? i_apply_cost : '0;
    end
  end

  assign credit_sum = {1'b0, credit_r} + (CREDIT_W + 1)'(NUM_CH * share_r);
  assign charge_sum = {1'b0, scan_charge_r} + {1'b0, apply_charge_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      logic [CREDIT_W:0] left;
      left = (credit_sum > charge_sum) ? credit_sum - charge_sum : '0;
      credit_r <= (left > (CREDIT_W + 1)'(CREDIT_MAX)) ? CREDIT_MAX : left[CREDIT_W-1:0];
    end
  end

  assign o_share = share_r;
  assign o_credit = credit_r;
  assign o_credit_busy = charged_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_credit_charge: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_scan_start && !i_scan_pass) |-> (!charged_r && i_scan_cost <= credit_r))
    else $error("ilc_pool: background scan would drive the credit negative");
  a_apply_charge: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apply_charge |-> (!charged_r && i_apply_cost <= credit_r && !(i_scan_start && !i_scan_pass)))
    else $error("ilc_pool: Chase apply would drive the credit negative");
  a_credit_max: assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_MAX)
    else $error("ilc_pool: credit above its cap");
  a_no_bg_when_off: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bg_grant |-> ($past(i_chase_share) != '0))
    else $error("ilc_pool: background grant with Chase off since the cycle before");
`endif

endmodule
