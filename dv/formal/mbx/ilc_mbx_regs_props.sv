// Command acceptance properties of the mailbox register window, bound into ilc_mbx_regs.
module ilc_mbx_regs_props
  import ilc_pkg::*;
  import ilc_mbx_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_reg_valid,
  input mbx_reg_t              i_reg,
  input logic [MBX_W-1:0]      w_mslot,
  input logic [CSR_DW-1:0]     w_data,
  input mb_state_e             i_state [NUM_MBX],
  input logic [MBX_GEN_W-1:0]  i_gen [NUM_MBX],
  input logic [NUM_MBX-1:0]    i_leaving,
  input logic                  o_cmd_apply,
  input logic                  o_cmd_release,
  input logic [2:0]            err_r [NUM_MBX]
);

  logic started_r = 1'b0;
  logic run_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    run_r <= i_rst_n;
  end

  // A command for a slot that leaves READY in its arrival cycle. The
  // command acts in the next cycle and is flagged in the one after.
  logic late;
  logic late_r;
  logic late_rr;
  logic [MBX_W-1:0] late_mslot_r;
  logic [MBX_W-1:0] late_mslot_rr;
  logic accepted;
  logic reject_ok;
  logic flag_ok;
  logic gen_ok;

  assign late = i_reg_valid && i_reg.we && i_reg.index == IX_CMD
                && (i_reg.wdata[CMD_APPLY] || i_reg.wdata[CMD_RELEASE])
                && i_state[i_reg.mslot] == MB_READY && i_leaving[i_reg.mslot];
  assign accepted = o_cmd_apply || o_cmd_release;

  always_ff @(posedge i_clk) begin
    late_r <= late && i_rst_n;
    late_rr <= late_r && i_rst_n;
    late_mslot_r <= i_reg.mslot;
    late_mslot_rr <= late_mslot_r;
  end

  assign reject_ok = !run_r || !late_r || !accepted;
  assign flag_ok = !run_r || !late_rr || err_r[late_mslot_rr][ERR_CMD];
  assign gen_ok = !accepted || (i_state[w_mslot] == MB_READY && w_data[MBX_GEN_W-1:0] == i_gen[w_mslot]);

`ifdef FORMAL
  logic checking;

  assign checking = started_r && i_rst_n;

  always_comb if (checking) a_late_rejected: assert (reject_ok);
  always_comb if (checking) a_late_flagged: assert (flag_ok);
  always_comb if (checking) a_cmd_gen: assert (gen_ok);
`else
  a_late_rejected: assert property (@(posedge i_clk) disable iff (!i_rst_n) late |=> !accepted)
    else $error("ilc_mbx_regs_props: command accepted for a mailbox slot that left READY as it arrived");
  a_late_flagged: assert property (@(posedge i_clk) disable iff (!i_rst_n) late |=> ##1 err_r[late_mslot_rr][ERR_CMD])
    else $error("ilc_mbx_regs_props: late command not flagged in MB_ERR");
  a_cmd_gen: assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted |-> gen_ok)
    else $error("ilc_mbx_regs_props: command accepted for another GEN or outside READY");
`endif

endmodule

bind ilc_mbx_regs ilc_mbx_regs_props u_props (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_reg_valid   (i_reg_valid),
  .i_reg         (i_reg),
  .w_mslot       (w_mslot),
  .w_data        (w_data),
  .i_state       (i_state),
  .i_gen         (i_gen),
  .i_leaving     (i_leaving),
  .o_cmd_apply   (o_cmd_apply),
  .o_cmd_release (o_cmd_release),
  .err_r         (err_r)
);
