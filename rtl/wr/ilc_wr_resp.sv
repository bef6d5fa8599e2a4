// Writer AW and B channels: issues bursts, matches responses, ends sectors and completions.
module ilc_wr_resp
  import ilc_pkg::*;
  import ilc_wr_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,

  // PLAN
  input  logic               i_aw_push,
  input  aw_ent_t            i_aw_ent,
  output logic               o_aw_room,
  input  logic               i_srec_push,
  input  sect_rec_t          i_srec_ent,
  output logic               o_srec_room,
  input  logic               i_disc_valid,
  output logic               o_disc_ready,
  input  wdone_ent_t         i_disc_ent,

  // AXI AW AND B
  output logic               o_awvalid,
  input  logic               i_awready,
  output logic [AXI_AW-1:0]  o_awaddr,
  output logic [7:0]         o_awlen,
  output logic               o_aw_fire,
  input  logic               i_bvalid,
  output logic               o_bready,
  input  logic [1:0]         i_bresp,

  // SECTOR ENDS AND COMPLETIONS
  output logic               o_wdone_valid,
  input  logic               i_wdone_ready,
  output sect_end_t          o_wdone,
  output logic               o_free_valid,
  output logic [SLOT_W-1:0]  o_free_slot,
  output logic               o_cpl_done_valid,
  output cpl_done_t          o_cpl_done
);

  localparam int AW_DEPTH = 4;
  localparam int SREC_DEPTH = 16;
  localparam int WDONE_DEPTH = 4;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic        aw_full;
  logic        aw_empty;
  aw_ent_t     aw_head;
  logic        trk_full;
  logic        trk_empty;
  logic        trk_push;
  track_t      trk_ent;
  track_t      trk_head;
  logic        srec_full;
  logic        srec_empty;
  logic        srec_pop;
  sect_rec_t   srec_head;
  logic        wdone_full;
  logic        wdone_empty;
  logic        wdone_push;
  sect_end_t   wdone_ent;
  logic [$bits(sect_end_t)-1:0] wdone_data;

  logic        b_fire;
  logic        b_err;
  logic        b_sect_end;
  logic        err_acc_r;
  logic        free_valid_r;
  logic [SLOT_W-1:0] free_slot_r;
  logic        cpl_done_valid_r;
  cpl_done_t   cpl_done_r;

  // AW
  ilc_fifo #(
    .WIDTH ($bits(aw_ent_t)),
    .DEPTH (AW_DEPTH)
  ) u_aw_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_aw_push),
    .i_data  (i_aw_ent),
    .o_full  (aw_full),
    .i_pop   (o_aw_fire),
    .o_data  (aw_head),
    .o_empty (aw_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Every issued burst holds a tracker entry until its response, so a full
  // tracker is the limit of outstanding bursts.
  assign o_aw_room = !aw_full;
  assign o_awvalid = !aw_empty && !trk_full && i_rst_n;
  assign o_awaddr = aw_head.addr;
  assign o_awlen = 8'(aw_head.len);
  assign o_aw_fire = o_awvalid && i_awready;

  assign trk_push = o_aw_fire;
  assign trk_ent.kind = aw_head.kind;
  assign trk_ent.last = aw_head.last;
  assign trk_ent.queue = aw_head.queue;

  ilc_fifo #(
    .WIDTH ($bits(track_t)),
    .DEPTH (OUTSTANDING)
  ) u_trk_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (trk_push),
    .i_data  (trk_ent),
    .o_full  (trk_full),
    .i_pop   (b_fire),
    .o_data  (trk_head),
    .o_empty (trk_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // SECTOR RECORDS
  ilc_fifo #(
    .WIDTH ($bits(sect_rec_t)),
    .DEPTH (SREC_DEPTH)
  ) u_srec_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_srec_push),
    .i_data  (i_srec_ent),
    .o_full  (srec_full),
    .i_pop   (srec_pop),
    .o_data  (srec_head),
    .o_empty (srec_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_srec_room = !srec_full;

  // B
  // Responses return in AW order on the single ID.
  assign o_bready = !wdone_full && i_rst_n;
  assign b_fire = i_bvalid && o_bready;
  assign b_err = (i_bresp == RESP_SLVERR) || (i_bresp == RESP_DECERR);
  assign b_sect_end = b_fire && (trk_head.kind != BK_CPL) && trk_head.last;
  assign srec_pop = b_sect_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_acc_r <= 1'b0;
    end else if (b_fire && trk_head.kind != BK_CPL) begin
      err_acc_r <= trk_head.last ? 1'b0 : (err_acc_r || b_err);
    end
  end

  // SECTOR ENDS
  // A response ending a sector goes first, and a discarded sector waits.
  always_comb begin
    o_disc_ready = !wdone_full && !b_sect_end && i_rst_n;
    wdone_push = b_sect_end || (i_disc_valid && o_disc_ready);
    if (b_sect_end) begin
      wdone_ent.job = srec_head.job;
      wdone_ent.rel = srec_head.rel;
      wdone_ent.status = (err_acc_r || b_err) ? ST_AXI_ERROR : ST_OK;
      wdone_ent.meta_dbl = srec_head.meta_dbl;
      wdone_ent.recovered = srec_head.recovered;
      wdone_ent.rebuilt = srec_head.rebuilt;
      wdone_ent.bits = srec_head.bits;
    end else begin
      wdone_ent = i_disc_ent.send;
    end
  end

  ilc_fifo #(
    .WIDTH ($bits(sect_end_t)),
    .DEPTH (WDONE_DEPTH)
  ) u_wdone_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (wdone_push),
    .i_data  (wdone_ent),
    .o_full  (wdone_full),
    .i_pop   (o_wdone_valid && i_wdone_ready),
    .o_data  (wdone_data),
    .o_empty (wdone_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_wdone_valid = !wdone_empty && i_rst_n;
  assign o_wdone = sect_end_t'(wdone_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      cpl_done_valid_r <= 1'b0;
    end else begin
      free_valid_r <= wdone_push;
      cpl_done_valid_r <= b_fire && (trk_head.kind == BK_CPL);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wdone_push) free_slot_r <= b_sect_end ? srec_head.slot : i_disc_ent.slot;
    if (b_fire) begin
      cpl_done_r.queue <= trk_head.queue;
      cpl_done_r.err <= b_err;
    end
  end

  assign o_free_valid = free_valid_r && i_rst_n;
  assign o_free_slot = free_slot_r;
  assign o_cpl_done_valid = cpl_done_valid_r && i_rst_n;
  assign o_cpl_done = cpl_done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_b_tracked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid |-> !trk_empty)
    else $error("ilc_wr_resp: write response with no burst outstanding");
  a_srec_present: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_sect_end |-> !srec_empty)
    else $error("ilc_wr_resp: sector response without a sector record");
  a_push_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_aw_push || !aw_full) && (!i_srec_push || !srec_full) && (!wdone_push || !wdone_full))
    else $error("ilc_wr_resp: queue overflow");
`endif

endmodule
