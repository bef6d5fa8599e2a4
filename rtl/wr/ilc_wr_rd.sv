// Writer slot reader: reads sector words in order, descrambles them into a word ring.
module ilc_wr_rd
  import ilc_pkg::*;
  import ilc_wr_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,

  // SECTORS TO READ
  input  logic              i_push,
  input  rd_sect_t          i_ent,
  output logic              o_room,

  // BUFFER WORD PORT
  output logic              o_rd_valid,
  input  logic              i_rd_ready,
  output word_req_t         o_rd_req,
  input  logic              i_rd_rvalid,
  input  logic [AXI_DW-1:0] i_rd_rdata,

  // WORD RING
  input  logic [G_W-1:0]    i_g_ret,
  output logic [G_W-1:0]    o_g_fill,
  output logic [AXI_DW-1:0] o_ring [RING]
);

  localparam int SECT_DEPTH = 4;
  localparam logic [31:0][31:0] JUMP = scr_jump_matrix();
  localparam logic [AXI_DW-1:0][31:0] KEY = scr_key_matrix();

  logic                  sect_full;
  logic                  sect_empty;
  logic                  sect_pop;
  rd_sect_t              sect_head;

  logic                  act_r;
  logic [SLOT_W-1:0]     slot_r;
  logic [WORD_W-1:0]     word_r;
  logic [WORD_W-1:0]     word_last_r;
  logic [31:0]           lfsr_r;
  logic [G_W-1:0]        g_issue_r;
  logic [G_W-1:0]        g_fill_r;
  logic                  room;
  logic                  issue;
  logic                  out_free;
  logic                  accept;
  logic                  sect_end;
  logic [31:0]           lfsr_jump;

  logic                  rq_valid_r;
  rd_issue_t             rq_r;
  logic                  held_r;  // request refused by the buffer, shown again
  rd_issue_t             held_req_r;
  rd_issue_t             out;

  logic                  p1_valid_r;
  logic [31:0]           p1_lfsr_r;
  logic [RING_IDX_W-1:0] p1_idx_r;
  logic                  p2_valid_r;
  logic [31:0]           p2_lfsr_r;
  logic [RING_IDX_W-1:0] p2_idx_r;
  logic [AXI_DW-1:0]     key;
  logic [AXI_DW-1:0]     ring_r [RING];

  ilc_fifo #(
    .WIDTH ($bits(rd_sect_t)),
    .DEPTH (SECT_DEPTH)
  ) u_sect_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_push),
    .i_data  (i_ent),
    .o_full  (sect_full),
    .i_pop   (sect_pop),
    .o_data  (sect_head),
    .o_empty (sect_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_room = !sect_full;

  // ISSUE
  // A read is issued only when the ring has a place for its word, counting
  // the reads still in flight.
  assign room = (G_W'(g_issue_r - i_g_ret) < G_W'(RING));
  assign out_free = !rq_valid_r || !held_r;
  assign issue = act_r && room && out_free;
  assign sect_end = issue && (word_r == word_last_r);
  assign sect_pop = !sect_empty && (!act_r || sect_end);

  always_comb begin
    for (int b = 0; b < 32; b++) lfsr_jump[b] = ^(JUMP[b] & lfsr_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
      g_issue_r <= '0;
    end else begin
      if (sect_pop) begin
        act_r <= 1'b1;
      end else if (sect_end) begin
        act_r <= 1'b0;
      end
      if (issue) g_issue_r <= g_issue_r + G_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sect_pop) begin
      slot_r <= sect_head.slot;
      word_r <= '0;
      word_last_r <= sect_head.sect_1k ? WORD_W'(63) : WORD_W'(31);
      lfsr_r <= sect_head.seed;
    end else if (issue) begin
      word_r <= word_r + WORD_W'(1);
      lfsr_r <= lfsr_jump;
    end
  end

  // REQUEST REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
    end else if (out_free) begin
      rq_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rq_r.slot <= slot_r;
      rq_r.word <= word_r;
      rq_r.lfsr <= lfsr_r;
      rq_r.idx <= g_issue_r[RING_IDX_W-1:0];
    end
  end

  // BUFFER EDGE
  // The buffer decides its ready in the same cycle, so the ready only sets
  // whether the request on offer is held for the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= 1'b0;
    else held_r <= o_rd_valid && !i_rd_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!held_r) held_req_r <= rq_r;
  end

  assign out = held_r ? held_req_r : rq_r;
  assign accept = o_rd_valid && i_rd_ready;

  assign o_rd_valid = (held_r || rq_valid_r) && i_rst_n;
  assign o_rd_req.slot = out.slot;
  assign o_rd_req.word = out.word;
  assign o_rd_req.we = 1'b0;
  assign o_rd_req.wdata = '0;

  // RETURN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      g_fill_r <= '0;
    end else begin
      p1_valid_r <= accept;
      p2_valid_r <= p1_valid_r;
      if (p2_valid_r) g_fill_r <= g_fill_r + G_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    p1_lfsr_r <= out.lfsr;
    p1_idx_r <= out.idx;
    p2_lfsr_r <= p1_lfsr_r;
    p2_idx_r <= p1_idx_r;
  end

  always_comb begin
    for (int p = 0; p < AXI_DW; p++) key[p] = ^(KEY[p] & p2_lfsr_r);
  end

  // The ring needs no reset: a word is read only after it was written.
  always_ff @(posedge i_clk) begin
    if (p2_valid_r) ring_r[p2_idx_r] <= i_rd_rdata ^ key;
  end

  assign o_g_fill = g_fill_r;
  assign o_ring = ring_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rvalid_timing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rvalid == p2_valid_r)
    else $error("ilc_wr_rd: read data not two cycles after its request");
  a_push_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> !sect_full)
    else $error("ilc_wr_rd: sector FIFO overflows");
  a_ring_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    G_W'(g_issue_r - i_g_ret) <= G_W'(RING))
    else $error("ilc_wr_rd: ring holds more than %0d words", RING);
  a_req_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(o_rd_req)))
    else $error("ilc_wr_rd: read request changed while offered");
`endif

endmodule
