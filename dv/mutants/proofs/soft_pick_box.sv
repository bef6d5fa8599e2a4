// Port shell of the least-reliable-position picker, kept as a black box in soft-lane proofs.
(* blackbox *)
module ilc_soft_pick
  import ilc_pkg::*;
  import ilc_soft_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_valid,
  input  logic [SOFT_WORD_BITS-1:0] i_counts,
  input  pick_tag_t                 i_tag,
  output logic                      o_valid,
  output lrb_wr_t                   o_lrb,
  output logic                      o_busy
);

endmodule
