// Writer W channel: builds each beat from the word ring, metadata or completion entry.
module ilc_wr_beat
  import ilc_pkg::*;
  import ilc_wr_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // PLAN
  input  logic                 i_wd_push,
  input  wdesc_t               i_wd_ent,
  output logic                 o_wd_room,
  input  logic                 i_meta_push,
  input  logic [AXI_DW-1:0]    i_meta_data,
  output logic                 o_meta_room,
  input  logic                 i_cpld_push,
  input  logic [2*AXI_DW-1:0]  i_cpld_data,
  output logic                 o_cpld_room,
  input  logic                 i_aw_fire,

  // WORD RING
  input  logic [AXI_DW-1:0]    i_ring [RING],
  input  logic [G_W-1:0]       i_g_fill,
  output logic [G_W-1:0]       o_g_ret,

  // AXI W
  output logic                 o_wvalid,
  input  logic                 i_wready,
  output logic [AXI_DW-1:0]    o_wdata,
  output logic [AXI_SW-1:0]    o_wstrb,
  output logic                 o_wlast
);

  localparam int WD_DEPTH = 4;
  localparam int META_DEPTH = 4;
  localparam int CPLD_DEPTH = 2;
  localparam int CREDIT_W = $clog2(OUTSTANDING + WD_DEPTH + 2);

  logic                  wd_full;
  logic                  wd_empty;
  logic                  wd_pop;
  wdesc_t                wd_head;
  logic                  meta_full;
  logic                  meta_empty;
  logic                  meta_pop;
  logic [AXI_DW-1:0]     meta_head;
  logic                  cpld_full;
  logic                  cpld_empty;
  logic                  cpld_pop;
  logic [2*AXI_DW-1:0]   cpld_head;

  // CURRENT BURST
  logic                  act_r;
  burst_kind_e           kind_r;
  logic [G_W-1:0]        g_r;
  logic [LANE_W-1:0]     rot_r;
  logic [BEAT_W-1:0]     left_r;
  logic [LANE_W-1:0]     last_lane_r;
  logic [G_W-1:0]        g_last_r;
  logic                  sect_last_r;
  logic [CREDIT_W-1:0]   credit_r;
  logic [G_W-1:0]        g_ret_r;

  // NEXT BEAT
  burst_kind_e           kind;
  logic [G_W-1:0]        g;
  logic [G_W-1:0]        g_hi;
  logic [LANE_W-1:0]     rot;
  logic [BEAT_W-1:0]     left;
  logic [LANE_W-1:0]     lo_lane;
  logic [LANE_W-1:0]     hi_lane;
  logic [G_W-1:0]        g_last;
  logic                  sect_last;
  logic                  have;
  logic                  ready;
  logic                  load;
  logic [2*AXI_DW-1:0]   window;
  logic [AXI_DW-1:0]     beat_data;
  logic [AXI_SW-1:0]     beat_strb;

  logic                  wvalid_r;
  logic [AXI_DW-1:0]     wdata_r;
  logic [AXI_SW-1:0]     wstrb_r;
  logic                  wlast_r;

  // QUEUES
  ilc_fifo #(
    .WIDTH ($bits(wdesc_t)),
    .DEPTH (WD_DEPTH)
  ) u_wd_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_wd_push),
    .i_data  (i_wd_ent),
    .o_full  (wd_full),
    .i_pop   (wd_pop),
    .o_data  (wd_head),
    .o_empty (wd_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ilc_fifo #(
    .WIDTH (AXI_DW),
    .DEPTH (META_DEPTH)
  ) u_meta_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_meta_push),
    .i_data  (i_meta_data),
    .o_full  (meta_full),
    .i_pop   (meta_pop),
    .o_data  (meta_head),
    .o_empty (meta_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ilc_fifo #(
    .WIDTH (2 * AXI_DW),
    .DEPTH (CPLD_DEPTH)
  ) u_cpld_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_cpld_push),
    .i_data  (i_cpld_data),
    .o_full  (cpld_full),
    .i_pop   (cpld_pop),
    .o_data  (cpld_head),
    .o_empty (cpld_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_wd_room = !wd_full;
  assign o_meta_room = !meta_full;
  assign o_cpld_room = !cpld_full;

  // BEAT SOURCE
  // The first beat of a burst comes straight from the queue head, so bursts
  // follow each other without a gap. A burst starts only once its AW is out.
  always_comb begin
    if (act_r) begin
      kind = kind_r;
      g = g_r;
      rot = rot_r;
      left = left_r;
      lo_lane = '0;
      hi_lane = (left_r == '0) ? last_lane_r : '1;
      g_last = g_last_r;
      sect_last = sect_last_r;
    end else begin
      kind = wd_head.kind;
      g = wd_head.g_lo;
      rot = wd_head.rot;
      left = wd_head.len;
      lo_lane = wd_head.first_lane;
      hi_lane = (wd_head.len == '0) ? wd_head.last_lane : '1;
      g_last = wd_head.g_last;
      sect_last = wd_head.sect_last;
    end
    have = act_r || (!wd_empty && credit_r != '0);

    // A data beat waits for its highest word inside the sector.
    g_hi = g + G_W'(1);
    case (kind)
      BK_DATA: ready = g_before(g_last, g_hi) ? g_before(g, i_g_fill) : g_before(g_hi, i_g_fill);
      BK_META: ready = !meta_empty;
      default: ready = !cpld_empty;
    endcase
    load = have && ready && (!wvalid_r || i_wready);
  end

  // BEAT DATA
  always_comb begin
    window = {i_ring[g_hi[RING_IDX_W-1:0]], i_ring[g[RING_IDX_W-1:0]]};
    case (kind)
      BK_DATA: beat_data = AXI_DW'(window >> {rot, 3'b000});
      BK_META: beat_data = meta_head;
      default: beat_data = act_r ? cpld_head[2*AXI_DW-1:AXI_DW] : cpld_head[AXI_DW-1:0];
    endcase
    for (int k = 0; k < AXI_SW; k++) begin
      beat_strb[k] = (LANE_W'(k) >= lo_lane) && (LANE_W'(k) <= hi_lane);
    end
  end

  // STEP
  assign wd_pop = load && !act_r;
  assign meta_pop = load && (kind == BK_META);
  assign cpld_pop = load && (kind == BK_CPL) && (left == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
      wvalid_r <= 1'b0;
      credit_r <= '0;
      g_ret_r <= '0;
    end else begin
      credit_r <= credit_r + CREDIT_W'(i_aw_fire) - CREDIT_W'(wd_pop);
      if (load) begin
        wvalid_r <= 1'b1;
        act_r <= (left != '0);
      end else if (i_wready) begin
        wvalid_r <= 1'b0;
      end

      // Later beats of the sector start at most one word below this one.
      if (load && kind == BK_DATA) begin
        if (left == '0 && sect_last) begin
          g_ret_r <= g_last + G_W'(1);
        end else if (g_before(g_ret_r, g - G_W'(1))) begin
          g_ret_r <= g - G_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      kind_r <= kind;
      g_r <= g_hi;
      rot_r <= rot;
      left_r <= left - BEAT_W'(1);
      g_last_r <= g_last;
      sect_last_r <= sect_last;
      if (!act_r) last_lane_r <= wd_head.last_lane;
      for (int k = 0; k < AXI_SW; k++) begin
        wdata_r[8*k+:8] <= beat_strb[k] ? beat_data[8*k+:8] : 8'h00;
      end
      wstrb_r <= beat_strb;
      wlast_r <= (left == '0);
    end
  end

  assign o_wvalid = wvalid_r && i_rst_n;
  assign o_wdata = wdata_r;
  assign o_wstrb = wstrb_r;
  assign o_wlast = wlast_r;
  assign o_g_ret = g_ret_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_wd_push || !wd_full) && (!i_meta_push || !meta_full) && (!i_cpld_push || !cpld_full))
    else $error("ilc_wr_beat: queue overflow");
  a_credit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wd_pop |-> (credit_r != '0))
    else $error("ilc_wr_beat: W burst before its AW");
  a_ring_live_lo: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load && kind == BK_DATA && (5'(lo_lane) + 5'(rot) < 5'(AXI_SW))) |-> !g_before(g, g_ret_r))
    else $error("ilc_wr_beat: beat reads a retired word");
  a_ring_live_hi: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load && kind == BK_DATA && (5'(hi_lane) + 5'(rot) >= 5'(AXI_SW))) |-> !g_before(g_hi, g_ret_r))
    else $error("ilc_wr_beat: beat reads a retired word");
`endif

endmodule
