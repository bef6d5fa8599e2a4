// Bank lease of a channel sequencer: lease asks for data-outs into the XOR rebuild's bank, and the bank's use.
module ilc_seq_lease
  import ilc_pkg::*;
#(
    parameter int CHAN = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst,

    // ILC_XOR
    input  logic              i_lease_on,
    input  logic [BANK_W-1:0] i_lease_bank,
    output logic              o_lease_ask,
    input  logic              i_lease_grant,
    output logic              o_bank_use,
    output logic              o_mlast,

    // SECTOR AT THE DATA-OUT STEP
    input logic              i_want,
    input logic [SLOT_W-1:0] i_slot,
    input logic              i_member,
    input logic              i_issue,

    // SECTORS IN FLIGHT
    input logic              i_pend,
    input logic [SLOT_W-1:0] i_pend_slot,
    input logic              i_pend_member,
    input logic              i_act,
    input logic [SLOT_W-1:0] i_act_slot,
    input logic              i_act_member,
    input logic              i_tail,
    input logic [SLOT_W-1:0] i_tail_slot,
    input logic              i_tail_member,
    input logic              i_member_eof,

    output logic o_lease_ok
);

  logic foreign;
  logic need;
  logic in_bank;
  logic ask_r;
  logic have_r;
  logic use_r;
  logic mlast_r;

  // The bank's own channel never needs a lease.
  assign foreign = i_lease_on && (CHAN_W'(i_lease_bank >> 1) != CHAN_W'(CHAN));

  // Sectors into the bank between their issue and their last beat
  assign in_bank = (i_pend && !i_pend_member && slot_bank(i_pend_slot) == i_lease_bank)
      || (i_act && !i_act_member && slot_bank(i_act_slot) == i_lease_bank)
      || (i_tail && !i_tail_member && slot_bank(i_tail_slot) == i_lease_bank);

  assign need = i_want && foreign && !i_member && (slot_bank(i_slot) == i_lease_bank);
  assign o_lease_ok = !need || have_r;

  // ASK AND LEASE
  // One leased sector of the channel is in flight at a time, so the next
  // sector asks once the one before has left the stream. A lease that its
  // sector no longer wants is given back at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_chan_rst) begin
      ask_r  <= 1'b0;
      have_r <= 1'b0;
    end else begin
      if (ask_r && i_lease_grant) ask_r <= 1'b0;
      else if (need && !have_r && !in_bank) ask_r <= 1'b1;

      if (ask_r && i_lease_grant) have_r <= 1'b1;
      else if (i_issue || !need) have_r <= 1'b0;
    end
  end

  // BANK USE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_chan_rst) begin
      use_r   <= 1'b0;
      mlast_r <= 1'b0;
    end else begin
      use_r   <= foreign && (have_r || in_bank);
      mlast_r <= i_member_eof;
    end
  end

  assign o_lease_ask = ask_r;
  assign o_bank_use  = use_r;
  assign o_mlast     = mlast_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ask_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      o_lease_ask && !i_lease_grant |=> o_lease_ask)
  else $error("ilc_seq_lease: lease ask dropped before its grant");
  a_grant_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst) i_lease_grant |-> ask_r)
  else $error("ilc_seq_lease: lease granted without an ask");
  a_issue_leased :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst) i_issue && need |-> have_r)
  else $error("ilc_seq_lease: data-out into the leased bank issued without a lease");
  a_one_leased :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      i_issue && need |-> !in_bank)
  else $error("ilc_seq_lease: second leased sector in flight");
  a_use_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chan_rst)
      foreign && (have_r || in_bank) |=> o_bank_use || !foreign)
  else $error("ilc_seq_lease: bank use dropped before the leased sector's last beat");
`endif

endmodule
