// Rebuild work of the decoder pool: the check on the second apply port and the member decode's end.
module ilc_pool_xor
  import ilc_pkg::*;
  import ilc_pool_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // CHECK
  input  logic                 i_chk_valid,
  output logic                 o_chk_ready,
  input  xor_dec_t             i_chk,
  output logic                 o_chk_res_valid,
  input  logic                 i_chk_res_ready,
  output xor_dec_res_t         o_chk_res,

  // MAILBOX SIDE OF THE SECOND APPLY PORT
  input  logic                 i_mbx_valid,
  output logic                 o_mbx_ready,
  input  logic [SLOT_W-1:0]    i_mbx_slot,
  input  logic                 i_mbx_pos_valid,
  output logic                 o_mbx_pos_ready,
  input  logic [POS_W-1:0]     i_mbx_pos,
  input  logic                 i_mbx_pos_last,
  output logic                 o_mbx_res_valid,
  input  logic                 i_mbx_res_ready,
  output dec_res_t             o_mbx_res,

  // APPLY STAGE SIDE OF THE SECOND APPLY PORT
  output logic                 o_apl_valid,
  input  logic                 i_apl_take,
  output logic [SLOT_W-1:0]    o_apl_slot,
  output logic                 o_apl_pos_valid,
  input  logic                 i_apl_pos_ready,
  output logic [POS_W-1:0]     o_apl_pos,
  output logic                 o_apl_pos_last,
  input  logic                 i_apl_res_valid,
  output logic                 o_apl_res_ready,
  input  dec_res_t             i_apl_res,

  // MEMBER DECODE
  input  logic                 i_mdec_grant,
  input  logic [XNUM_W-1:0]    i_mdec_num,
  input  logic [NUM_BM-1:0]    i_eng_end,     // member decode failed or discarded in the BM stage
  output logic [NUM_BM-1:0]    o_eng_take,
  input  logic [NUM_CH-1:0]    i_ch_end,      // flip-only result of a Chien engine
  input  logic [NUM_CH-1:0]    i_ch_ok,
  output logic [NUM_CH-1:0]    o_ch_take,
  output logic                 o_mdec_res_valid,
  input  logic                 i_mdec_res_ready,
  output xor_dec_res_t         o_mdec_res
);

  // CHECK PORT TURN
  // The check takes the port only while no mailbox apply is shown or running,
  // so the mailbox path keeps its timing. Its one position lies past every
  // code length, so the apply flips nothing and only recomputes.
  logic              chk_own_r;
  logic              chk_pos_r;
  logic              chk_open_r;
  logic [SLOT_W-1:0] chk_slot_r;
  logic [XNUM_W-1:0] chk_num_r;
  logic              mbx_busy_r;
  logic              chk_take;
  logic              chk_pos_take;
  logic              mbx_take;
  logic              mbx_end;

  assign chk_take = chk_own_r && !chk_pos_r && i_apl_take;
  assign chk_pos_take = chk_own_r && chk_pos_r && i_apl_pos_ready;
  assign mbx_take = !chk_own_r && i_mbx_valid && i_apl_take;
  assign mbx_end = !chk_own_r && i_mbx_pos_valid && i_apl_pos_ready && i_mbx_pos_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_own_r <= 1'b0;
      chk_pos_r <= 1'b0;
      chk_open_r <= 1'b0;
      mbx_busy_r <= 1'b0;
    end else begin
      if (chk_pos_take) begin
        chk_own_r <= 1'b0;
      end else if (!chk_own_r && !chk_open_r && i_chk_valid && !i_mbx_valid && !mbx_busy_r) begin
        chk_own_r <= 1'b1;
      end
      if (chk_take) chk_pos_r <= 1'b1;
      else if (chk_pos_take) chk_pos_r <= 1'b0;
      if (chk_take) chk_open_r <= 1'b1;
      else if (o_chk_res_valid && i_chk_res_ready) chk_open_r <= 1'b0;
      if (mbx_take) mbx_busy_r <= 1'b1;
      else if (mbx_end) mbx_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chk_take) begin
      chk_slot_r <= i_chk.slot;
      chk_num_r <= i_chk.num;
    end
  end

  assign o_apl_valid = chk_own_r ? !chk_pos_r : i_mbx_valid;
  assign o_apl_slot = chk_own_r ? i_chk.slot : i_mbx_slot;
  assign o_apl_pos_valid = chk_own_r ? chk_pos_r : i_mbx_pos_valid;
  assign o_apl_pos = chk_own_r ? '1 : i_mbx_pos;
  assign o_apl_pos_last = chk_own_r ? 1'b1 : i_mbx_pos_last;
  assign o_chk_ready = chk_take;
  assign o_mbx_ready = mbx_take;
  assign o_mbx_pos_ready = !chk_own_r && i_apl_pos_ready;

  // A mailbox sector is never the target of a rebuild, so the slot names the check's result.
  logic chk_res;

  assign chk_res = chk_open_r && (i_apl_res.slot == chk_slot_r);
  assign o_chk_res_valid = i_apl_res_valid && chk_res;
  assign o_chk_res.num = chk_num_r;
  assign o_chk_res.ok = i_apl_res.ok;
  assign o_mbx_res_valid = i_apl_res_valid && !chk_res;
  assign o_mbx_res = i_apl_res;
  assign o_apl_res_ready = chk_res ? i_chk_res_ready : i_mbx_res_ready;

  // MEMBER DECODE END
  // One member decode runs at a time, so one register holds its number and end.
  logic              mres_valid_r;
  logic              mres_ok_r;
  logic [XNUM_W-1:0] mdec_num_r;
  logic              mres_free;
  logic              ch_any;

  assign mres_free = !mres_valid_r;

  always_comb begin
    logic found;
    found = 1'b0;
    o_eng_take = '0;
    o_ch_take = '0;
    for (int e = 0; e < NUM_BM; e++) begin
      if (mres_free && !found && i_eng_end[e]) begin
        o_eng_take[e] = 1'b1;
        found = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (mres_free && !found && i_ch_end[c]) begin
        o_ch_take[c] = 1'b1;
        found = 1'b1;
      end
    end
  end

  assign ch_any = |(o_ch_take & i_ch_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mres_valid_r <= 1'b0;
    end else if (o_eng_take != '0 || o_ch_take != '0) begin
      mres_valid_r <= 1'b1;
    end else if (i_mdec_res_ready) begin
      mres_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mdec_grant) mdec_num_r <= i_mdec_num;
    if (o_eng_take != '0 || o_ch_take != '0) mres_ok_r <= ch_any;
  end

  assign o_mdec_res_valid = mres_valid_r;
  assign o_mdec_res.num = mdec_num_r;
  assign o_mdec_res.ok = mres_ok_r;

  // The apply stage finds the check's queue from the slot context.
  logic unused;

  assign unused = ^i_chk.queue;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_mdec_end: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({i_eng_end, i_ch_end}))
    else $error("ilc_pool_xor: two member decode ends at once");
  a_chk_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (chk_own_r && !chk_pos_r) |-> i_chk_valid)
    else $error("ilc_pool_xor: check dropped before it was taken");
  a_chk_not_mbx: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mbx_valid && chk_open_r) |-> (i_mbx_slot != chk_slot_r))
    else $error("ilc_pool_xor: mailbox apply on the slot being checked");
  a_mres_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mdec_res_valid && !i_mdec_res_ready) |=> (o_mdec_res_valid && $stable(o_mdec_res)))
    else $error("ilc_pool_xor: member decode end changed before it was taken");
`endif

endmodule
