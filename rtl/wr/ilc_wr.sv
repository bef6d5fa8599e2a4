// AXI write master for host data, metadata and completion entries.
module ilc_wr
  import ilc_pkg::*;
  import ilc_wr_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // AXI WRITE CHANNELS
  output logic                 o_m_awvalid,
  input  logic                 i_m_awready,
  output logic [AXI_AW-1:0]    o_m_awaddr,
  output logic [7:0]           o_m_awlen,
  output logic                 o_m_wvalid,
  input  logic                 i_m_wready,
  output logic [AXI_DW-1:0]    o_m_wdata,
  output logic [AXI_SW-1:0]    o_m_wstrb,
  output logic                 o_m_wlast,
  input  logic                 i_m_bvalid,
  output logic                 o_m_bready,
  input  logic [1:0]           i_m_bresp,

  // SECTOR SOURCES
  input  logic [NUM_CHAN-1:0]  i_pass_valid,
  input  logic [SLOT_W-1:0]    i_pass_slot [NUM_CHAN],
  input  logic                 i_rec_valid,
  output logic                 o_rec_ready,
  input  rec_t                 i_rec,
  input  sect_ctx_t            i_slot_ctx [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0] i_discard,

  // BUFFER
  output logic                 o_rd_valid,
  input  logic                 i_rd_ready,
  output word_req_t            o_rd_req,
  input  logic                 i_rd_rvalid,
  input  logic [AXI_DW-1:0]    i_rd_rdata,
  output logic                 o_mread_valid,
  output logic [SLOT_W-1:0]    o_mread_slot,
  input  logic                 i_mread_rvalid,
  input  meta_t                i_mread_data,

  // JOB TABLE
  output logic                 o_sect_lk_valid,
  output logic [JOB_W-1:0]     o_sect_lk_job,
  output logic [SECT_W-1:0]    o_sect_lk_rel,
  input  sect_lk_t             i_sect_lk,
  output logic                 o_seg_lk_valid,
  output logic [JOB_W-1:0]     o_seg_lk_job,
  output logic [SEG_W-1:0]     o_seg_lk_idx,
  input  seg_lk_t              i_seg_lk,
  output logic                 o_wdone_valid,
  input  logic                 i_wdone_ready,
  output sect_end_t            o_wdone,
  output logic                 o_free_valid,
  output logic [SLOT_W-1:0]    o_free_slot,

  // COMPLETIONS
  input  logic                 i_cpl_valid,
  output logic                 o_cpl_ready,
  input  cpl_req_t             i_cpl,
  output logic                 o_cpl_done_valid,
  output cpl_done_t            o_cpl_done
);

  logic                aw_push;
  aw_ent_t             aw_ent;
  logic                aw_room;
  logic                aw_fire;
  logic                wd_push;
  wdesc_t              wd_ent;
  logic                wd_room;
  logic                meta_push;
  logic [AXI_DW-1:0]   meta_data;
  logic                meta_room;
  logic                cpld_push;
  logic [2*AXI_DW-1:0] cpld_data;
  logic                cpld_room;
  logic                rd_push;
  rd_sect_t            rd_ent;
  logic                rd_room;
  logic                srec_push;
  sect_rec_t           srec_ent;
  logic                srec_room;
  logic                disc_valid;
  logic                disc_ready;
  wdone_ent_t          disc_ent;
  logic [G_W-1:0]      g_ret;
  logic [G_W-1:0]      g_fill;
  logic [AXI_DW-1:0]   ring [RING];

  // PLANNER
  ilc_wr_plan u_plan (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_pass_valid    (i_pass_valid),
    .i_pass_slot     (i_pass_slot),
    .i_rec_valid     (i_rec_valid),
    .o_rec_ready     (o_rec_ready),
    .i_rec           (i_rec),
    .i_cpl_valid     (i_cpl_valid),
    .o_cpl_ready     (o_cpl_ready),
    .i_cpl           (i_cpl),
    .i_slot_ctx      (i_slot_ctx),
    .i_discard       (i_discard),
    .o_sect_lk_valid (o_sect_lk_valid),
    .o_sect_lk_job   (o_sect_lk_job),
    .o_sect_lk_rel   (o_sect_lk_rel),
    .i_sect_lk       (i_sect_lk),
    .o_seg_lk_valid  (o_seg_lk_valid),
    .o_seg_lk_job    (o_seg_lk_job),
    .o_seg_lk_idx    (o_seg_lk_idx),
    .i_seg_lk        (i_seg_lk),
    .o_mread_valid   (o_mread_valid),
    .o_mread_slot    (o_mread_slot),
    .i_mread_rvalid  (i_mread_rvalid),
    .i_mread_data    (i_mread_data),
    .o_aw_push       (aw_push),
    .o_aw_ent        (aw_ent),
    .i_aw_room       (aw_room),
    .o_wd_push       (wd_push),
    .o_wd_ent        (wd_ent),
    .i_wd_room       (wd_room),
    .o_meta_push     (meta_push),
    .o_meta_data     (meta_data),
    .i_meta_room     (meta_room),
    .o_cpld_push     (cpld_push),
    .o_cpld_data     (cpld_data),
    .i_cpld_room     (cpld_room),
    .o_rd_push       (rd_push),
    .o_rd_ent        (rd_ent),
    .i_rd_room       (rd_room),
    .o_srec_push     (srec_push),
    .o_srec_ent      (srec_ent),
    .i_srec_room     (srec_room),
    .o_disc_valid    (disc_valid),
    .i_disc_ready    (disc_ready),
    .o_disc_ent      (disc_ent)
  );

  // SLOT READER
  ilc_wr_rd u_rd (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (rd_push),
    .i_ent       (rd_ent),
    .o_room      (rd_room),
    .o_rd_valid  (o_rd_valid),
    .i_rd_ready  (i_rd_ready),
    .o_rd_req    (o_rd_req),
    .i_rd_rvalid (i_rd_rvalid),
    .i_rd_rdata  (i_rd_rdata),
    .i_g_ret     (g_ret),
    .o_g_fill    (g_fill),
    .o_ring      (ring)
  );

  // W CHANNEL
  ilc_wr_beat u_beat (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wd_push   (wd_push),
    .i_wd_ent    (wd_ent),
    .o_wd_room   (wd_room),
    .i_meta_push (meta_push),
    .i_meta_data (meta_data),
    .o_meta_room (meta_room),
    .i_cpld_push (cpld_push),
    .i_cpld_data (cpld_data),
    .o_cpld_room (cpld_room),
    .i_aw_fire   (aw_fire),
    .i_ring      (ring),
    .i_g_fill    (g_fill),
    .o_g_ret     (g_ret),
    .o_wvalid    (o_m_wvalid),
    .i_wready    (i_m_wready),
    .o_wdata     (o_m_wdata),
    .o_wstrb     (o_m_wstrb),
    .o_wlast     (o_m_wlast)
  );

  // AW AND B CHANNELS
  ilc_wr_resp u_resp (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_aw_push        (aw_push),
    .i_aw_ent         (aw_ent),
    .o_aw_room        (aw_room),
    .i_srec_push      (srec_push),
    .i_srec_ent       (srec_ent),
    .o_srec_room      (srec_room),
    .i_disc_valid     (disc_valid),
    .o_disc_ready     (disc_ready),
    .i_disc_ent       (disc_ent),
    .o_awvalid        (o_m_awvalid),
    .i_awready        (i_m_awready),
    .o_awaddr         (o_m_awaddr),
    .o_awlen          (o_m_awlen),
    .o_aw_fire        (aw_fire),
    .i_bvalid         (i_m_bvalid),
    .o_bready         (o_m_bready),
    .i_bresp          (i_m_bresp),
    .o_wdone_valid    (o_wdone_valid),
    .i_wdone_ready    (i_wdone_ready),
    .o_wdone          (o_wdone),
    .o_free_valid     (o_free_valid),
    .o_free_slot      (o_free_slot),
    .o_cpl_done_valid (o_cpl_done_valid),
    .o_cpl_done       (o_cpl_done)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Bursts issued on AW, and the lanes the planner meant each to write.
  typedef struct {
    logic [AXI_AW-1:0]  addr;
    logic [7:0]         len;
  } chk_aw_t;

  typedef struct {
    logic [LANE_W-1:0]  first_lane;
    logic [LANE_W-1:0]  last_lane;
  } chk_lane_t;

  chk_aw_t     chk_aw_q [$];
  chk_lane_t   chk_lane_q [$];
  int          chk_out;
  int          chk_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_aw_q.delete();
      chk_lane_q.delete();
      chk_out <= 0;
      chk_beat <= 0;
    end else begin
      chk_out <= chk_out + int'(o_m_awvalid && i_m_awready) - int'(i_m_bvalid && o_m_bready);
      if (wd_push) chk_lane_q.push_back('{wd_ent.first_lane, wd_ent.last_lane});
      if (o_m_wvalid && i_m_wready) begin
        chk_aw_t   aw;
        chk_lane_t ln;
        logic [AXI_SW-1:0] allowed;
        if (chk_aw_q.size() == 0 || chk_lane_q.size() == 0) begin
          $error("ilc_wr: W beat with no burst issued before it");
        end else begin
          aw = chk_aw_q[0];
          ln = chk_lane_q[0];
          for (int k = 0; k < AXI_SW; k++) begin
            allowed[k] = !(chk_beat == 0 && k < int'(ln.first_lane))
                         && !(chk_beat == int'(aw.len) && k > int'(ln.last_lane));
          end
          if (chk_beat == 0 && aw.addr[LANE_W-1:0] != ln.first_lane) begin
            $error("ilc_wr: AW address 0x%08h does not start at the burst's first byte", aw.addr);
          end
          if ((o_m_wstrb & ~allowed) != '0) begin
            $error("ilc_wr: WSTRB 0x%04h outside the burst's bytes on beat %0d", o_m_wstrb, chk_beat);
          end
          if (o_m_wlast != (chk_beat == int'(aw.len))) begin
            $error("ilc_wr: WLAST wrong on beat %0d of %0d", chk_beat, int'(aw.len) + 1);
          end
          if (o_m_wlast) begin
            void'(chk_aw_q.pop_front());
            void'(chk_lane_q.pop_front());
            chk_beat <= 0;
          end else begin
            chk_beat <= chk_beat + 1;
          end
        end
      end
      // The AW of this cycle is visible to W beats from the next one.
      if (o_m_awvalid && i_m_awready) chk_aw_q.push_back('{o_m_awaddr, o_m_awlen});
    end
  end

  a_outstanding: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chk_out <= OUTSTANDING)
    else $error("ilc_wr: %0d bursts outstanding", chk_out);
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_m_awvalid && !i_m_awready) |=> (o_m_awvalid && $stable(o_m_awaddr) && $stable(o_m_awlen)))
    else $error("ilc_wr: AW changed before its handshake");
  a_w_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_m_wvalid && !i_m_wready)
    |=> (o_m_wvalid && $stable(o_m_wdata) && $stable(o_m_wstrb) && $stable(o_m_wlast)))
    else $error("ilc_wr: W changed before its handshake");
  a_aw_4k: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid |-> ((9'(o_m_awaddr[11:4]) + 9'(o_m_awlen)) < 9'd256))
    else $error("ilc_wr: burst at 0x%08h of %0d beats crosses 4 KiB", o_m_awaddr, o_m_awlen + 1);
  a_aw_len: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid |-> (o_m_awlen < 8'(MAX_BURST)))
    else $error("ilc_wr: burst longer than %0d beats", MAX_BURST);
  a_strb_nonzero: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid |-> (o_m_wstrb != '0))
    else $error("ilc_wr: W beat with no byte");
`endif

endmodule
