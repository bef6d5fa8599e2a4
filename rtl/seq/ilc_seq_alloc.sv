// Slot reservation of a channel sequencer: which die asks the buffer for its next sector's slot.
module ilc_seq_alloc
  import ilc_pkg::*;
  import ilc_seq_pkg::*;
#(
    parameter int CHAN = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst,

    // DIE STATE
    input phase_e                     i_phase     [DIES_PER_CHAN],
    input disp_t                      i_job       [DIES_PER_CHAN],
    input logic   [      COUNT_W-1:0] i_next      [DIES_PER_CHAN],
    input logic   [DIES_PER_CHAN-1:0] i_rr_act,
    input logic   [DIES_PER_CHAN-1:0] i_aborting,
    input logic   [DIES_PER_CHAN-1:0] i_hold_valid,
    input logic   [DIES_PER_CHAN-1:0] i_refused,
    input logic   [DIES_PER_CHAN-1:0] i_rr_pend,
    input logic   [DIES_PER_CHAN-1:0] i_meta_job,

    // RUNNING PROGRAM
    input logic                      i_eng_run,
    input logic                      i_run_job,
    input prog_e                     i_run_prog,
    input logic  [        DIE_W-1:0] i_run_die,
    input logic  [DIES_PER_CHAN-1:0] i_run_hot,
    input logic                      i_run_more,

    // SLOTS
    output logic                          o_alloc_req,
    output sect_ctx_t                     o_alloc_ctx,
    input  logic                          i_alloc_ack,
    output logic      [DIES_PER_CHAN-1:0] o_hot,        // die of the request, zero while none
    output logic                          o_ack
);

  localparam int NDIE = DIES_PER_CHAN;

  logic                  busy_r;
  logic                  ask_r;
  logic      [DIE_W-1:0] die_r;
  logic      [ NDIE-1:0] hot_r;
  sect_ctx_t             ctx_r;
  logic                  alloc_new;
  logic      [DIE_W-1:0] new_die;
  logic      [ NDIE-1:0] new_hot;
  logic      [ NDIE-1:0] park_req;
  logic      [ NDIE-1:0] dout_req;
  logic      [ NDIE-1:0] wait_req;
  logic                  run_asks;

  // CHOICE OF DIE
  // The running data-out asks for its next sector's slot while the current
  // one streams, and a job parked beneath a re-read asks once the re-read
  // is over. A metadata-only job waiting for its next data-out asks before
  // it runs.
  always_comb begin
    for (int d = 0; d < NDIE; d++) begin
      park_req[d] = i_phase[d] == PH_PARK && !i_rr_act[d] && !i_aborting[d] && !i_hold_valid[d]
                    && !i_refused[d] && !i_rr_pend[d];
      dout_req[d] = i_phase[d] == PH_DOUT && !i_rr_act[d] && i_meta_job[d] && !i_aborting[d]
                    && !i_hold_valid[d] && !i_refused[d] && !i_rr_pend[d];
    end
    wait_req = park_req | dout_req;
    run_asks = 1'b0;
    for (int d = 0; d < NDIE; d++) begin
      if (i_run_hot[d] && i_phase[d] == PH_RUN && !i_hold_valid[d] && !i_refused[d] && !i_aborting[d]
          && !i_rr_pend[d]) begin
        run_asks = 1'b1;
      end
    end
    alloc_new = 1'b0;
    new_hot   = NDIE'(rr_onehot(RR_W'(wait_req), '0));
    new_die   = die_index(new_hot);
    if (!busy_r && !i_chan_rst) begin
      if (i_eng_run && i_run_job && i_run_prog == PG_DOUT && i_run_more && run_asks) begin
        alloc_new = 1'b1;
        new_hot   = i_run_hot;
        new_die   = i_run_die;
      end else if (|wait_req) begin
        alloc_new = 1'b1;
      end
    end
  end

  assign o_ack = ask_r && i_alloc_ack;

  // REQUEST
  // The request goes out a cycle after the choice of die, with the context
  // read from the registered die. The sector and job of that die cannot
  // change meanwhile, because the die holds no slot for its next sector.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      ask_r  <= 1'b0;
      die_r  <= '0;
      hot_r  <= '0;
    end else begin
      ask_r <= (busy_r && !ask_r) || (ask_r && !o_ack);
      if (alloc_new) begin
        busy_r <= 1'b1;
        die_r  <= new_die;
        hot_r  <= new_hot;
      end else if (o_ack) begin
        busy_r <= 1'b0;
        hot_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && !ask_r) ctx_r <= make_ctx(i_job[die_r], CHAN_W'(CHAN), die_r, i_next[die_r]);
  end

  // A request holds until its answer, also across a channel reset; a slot
  // granted to a job that is gone is freed again.
  assign o_alloc_req = ask_r;
  assign o_alloc_ctx = ctx_r;
  assign o_hot = hot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Last cycle's request, for the hold check
  logic      wait_r;
  sect_ctx_t ctx_q;

  always_ff @(posedge i_clk) begin
    wait_r <= i_rst_n && o_alloc_req && !i_alloc_ack;
    ctx_q  <= o_alloc_ctx;
  end

  a_alloc_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hot_r == (busy_r ? NDIE'(1) << die_r : '0))
  else $error("ilc_seq_alloc: one-hot die out of step with the request");
  a_alloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r |-> o_alloc_req && o_alloc_ctx == ctx_q)
  else $error("ilc_seq_alloc: slot request changed before its answer");
`endif

endmodule
