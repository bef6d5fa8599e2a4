// Result queues of the decoder pool: foreground, background and the two apply ports.
module ilc_pool_res
  import ilc_pkg::*;
  import ilc_pool_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // ENGINE ANSWERS
  input  logic [NUM_BM-1:0]             i_eng_res,         // BM engine holds an early answer
  input  logic [NUM_BM-1:0]             i_eng_bg,
  input  logic [SLOT_W-1:0]             i_eng_slot [NUM_BM],
  input  logic [TAG_W-1:0]              i_eng_tag [NUM_BM],
  output logic [NUM_BM-1:0]             o_eng_take,
  input  logic [NUM_CH-1:0]             i_ch_valid,
  output logic [NUM_CH-1:0]             o_ch_ready,
  input  logic [NUM_CH-1:0]             i_ch_bg,
  input  logic [NUM_CH-1:0]             i_ch_apply,
  input  logic [NUM_CH-1:0]             i_ch_port,         // apply port of an apply result
  input  logic [SLOT_W-1:0]             i_ch_slot [NUM_CH],
  input  logic [TAG_W-1:0]              i_ch_tag [NUM_CH],
  input  logic [NUM_CH-1:0]             i_ch_ok,
  input  logic [7:0]                    i_ch_count [NUM_CH],

  // RESULT PORTS
  output logic                          o_dec_res_valid,
  input  logic                          i_dec_res_ready,
  output dec_res_t                      o_dec_res,
  output logic                          o_bg_res_valid,
  output logic                          o_bg_res_ok,
  output logic [TAG_W-1:0]              o_bg_res_tag,
  output logic                          o_apply_res_valid,
  input  logic                          i_apply_res_ready,
  output dec_res_t                      o_apply_res,
  output logic                          o_apply2_res_valid,
  input  logic                          i_apply2_res_ready,
  output dec_res_t                      o_apply2_res
);

  localparam int RES_SRC = NUM_BM + NUM_CH;

  logic [RES_SRC-1:0]      fg_res_valid;
  dec_res_t                fg_res [RES_SRC];
  logic [$clog2(RES_SRC)-1:0] fg_ptr_r;
  logic                    fg_pick_valid;
  logic [$clog2(RES_SRC)-1:0] fg_pick;
  logic                    res_full;
  logic                    res_empty;
  logic                    res_push;
  logic [1:0]              res_count;
  logic                    bg_res_valid_r;
  logic                    bg_res_ok_r;
  logic [TAG_W-1:0]        bg_res_tag_r;
  logic [1:0]              apl_res_full;
  logic [1:0]              apl_res_empty;
  logic [1:0]              apl_res_push;
  logic                    apl_res_src;
  dec_res_t                apl_res_in;

  // FOREGROUND RESULTS
  // Sources 0 and 1 are the BM engines' early answers, 2 and 3 the Chien engines.
  always_comb begin
    for (int e = 0; e < NUM_BM; e++) begin
      fg_res_valid[e] = (i_eng_res[e]) && !i_eng_bg[e];
      fg_res[e].slot = i_eng_slot[e];
      fg_res[e].ok = 1'b0;
      fg_res[e].bits = '0;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      fg_res_valid[NUM_BM+c] = i_ch_valid[c] && !i_ch_bg[c] && !i_ch_apply[c];
      fg_res[NUM_BM+c].slot = i_ch_slot[c];
      fg_res[NUM_BM+c].ok = i_ch_ok[c];
      fg_res[NUM_BM+c].bits = i_ch_count[c];
    end
  end

  always_comb begin
    fg_pick_valid = 1'b0;
    fg_pick = fg_ptr_r;
    for (int k = RES_SRC - 1; k >= 0; k--) begin
      logic [$clog2(RES_SRC)-1:0] idx;
      idx = fg_ptr_r + $clog2(RES_SRC)'(k);
      if (fg_res_valid[idx]) begin
        fg_pick_valid = 1'b1;
        fg_pick = idx;
      end
    end
  end

  assign res_push = fg_pick_valid && !res_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fg_ptr_r <= '0;
    end else if (res_push) begin
      fg_ptr_r <= fg_pick + $clog2(RES_SRC)'(1);
    end
  end

  ilc_fifo #(
    .WIDTH ($bits(dec_res_t)),
    .DEPTH (2)
  ) u_res_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (res_push),
    .i_data  (fg_res[fg_pick]),
    .o_full  (res_full),
    .i_pop   (o_dec_res_valid && i_dec_res_ready),
    .o_data  (o_dec_res),
    .o_empty (res_empty),
    .o_count (res_count)
  );

  assign o_dec_res_valid = !res_empty && i_rst_n;

  // BACKGROUND RESULTS
  // One pulse a cycle: the BM engine's early answer first, then Chien 0, then Chien 1.
  always_comb begin
    logic taken;
    taken = 1'b0;
    o_eng_take = '0;
    for (int e = 0; e < NUM_BM; e++) begin
      if (i_eng_res[e] && i_eng_bg[e] && !taken) begin
        o_eng_take[e] = 1'b1;
        taken = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      o_ch_ready[c] = 1'b0;
      if (i_ch_valid[c] && i_ch_bg[c] && !taken) begin
        o_ch_ready[c] = 1'b1;
        taken = 1'b1;
      end
    end
    apl_res_push = '0;
    apl_res_src = 1'b0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (i_ch_valid[c] && i_ch_apply[c] && !apl_res_full[i_ch_port[c]]) begin
        apl_res_push = '0;
        apl_res_push[i_ch_port[c]] = 1'b1;
        apl_res_src = 1'(c);
      end
    end
    if (|apl_res_push) o_ch_ready[apl_res_src] = 1'b1;
    for (int e = 0; e < NUM_BM; e++) begin
      if (res_push && fg_pick == $clog2(RES_SRC)'(e)) o_eng_take[e] = 1'b1;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (res_push && fg_pick == $clog2(RES_SRC)'(NUM_BM + c)) o_ch_ready[c] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_res_valid_r <= 1'b0;
      bg_res_ok_r <= 1'b0;
      bg_res_tag_r <= '0;
    end else begin
      bg_res_valid_r <= 1'b0;
      for (int c = NUM_CH - 1; c >= 0; c--) begin
        if (i_ch_valid[c] && i_ch_bg[c] && o_ch_ready[c]) begin
          bg_res_valid_r <= 1'b1;
          bg_res_ok_r <= i_ch_ok[c];
          bg_res_tag_r <= i_ch_tag[c];
        end
      end
      for (int e = 0; e < NUM_BM; e++) begin
        if (i_eng_res[e] && i_eng_bg[e] && o_eng_take[e]) begin
          bg_res_valid_r <= 1'b1;
          bg_res_ok_r <= 1'b0;
          bg_res_tag_r <= i_eng_tag[e];
        end
      end
    end
  end

  assign o_bg_res_valid = bg_res_valid_r;
  assign o_bg_res_ok = bg_res_ok_r;
  assign o_bg_res_tag = bg_res_tag_r;

  // APPLY RESULTS
  assign apl_res_in.slot = i_ch_slot[apl_res_src];
  assign apl_res_in.ok = i_ch_ok[apl_res_src];
  assign apl_res_in.bits = i_ch_count[apl_res_src];

  // One queue a port, because results of the two Chien engines can overtake each other.
  ilc_fifo #(
    .WIDTH ($bits(dec_res_t)),
    .DEPTH (2)
  ) u_apply_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (apl_res_push[0]),
    .i_data  (apl_res_in),
    .o_full  (apl_res_full[0]),
    .i_pop   (o_apply_res_valid && i_apply_res_ready),
    .o_data  (o_apply_res),
    .o_empty (apl_res_empty[0]),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ilc_fifo #(
    .WIDTH ($bits(dec_res_t)),
    .DEPTH (2)
  ) u_apply2_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (apl_res_push[1]),
    .i_data  (apl_res_in),
    .o_full  (apl_res_full[1]),
    .i_pop   (o_apply2_res_valid && i_apply2_res_ready),
    .o_data  (o_apply2_res),
    .o_empty (apl_res_empty[1]),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_apply_res_valid = !apl_res_empty[0] && i_rst_n;
  assign o_apply2_res_valid = !apl_res_empty[1] && i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_res_count: assert property (@(posedge i_clk) disable iff (!i_rst_n) res_count <= 2'd2)
    else $error("ilc_pool: result queue count out of range");
  a_res_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dec_res_valid && !i_dec_res_ready) |=> (o_dec_res_valid && $stable(o_dec_res)))
    else $error("ilc_pool: result changed before it was taken");
  a_apply2_res_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply2_res_valid && !i_apply2_res_ready) |=> (o_apply2_res_valid && $stable(o_apply2_res)))
    else $error("ilc_pool: second apply result changed before it was taken");
`endif

endmodule
