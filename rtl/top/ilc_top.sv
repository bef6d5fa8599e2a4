// Four-channel NAND read-recovery subsystem, top level.
module ilc_top
  import ilc_pkg::*;
(
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,

  // REGISTER SLAVE
  input  logic                                  i_csr_awvalid,
  output logic                                  o_csr_awready,
  input  logic [CSR_AW-1:0]                     i_csr_awaddr,
  input  logic [2:0]                            i_csr_awprot,
  input  logic                                  i_csr_wvalid,
  output logic                                  o_csr_wready,
  input  logic [CSR_DW-1:0]                     i_csr_wdata,
  input  logic [CSR_DW/8-1:0]                   i_csr_wstrb,
  output logic                                  o_csr_bvalid,
  input  logic                                  i_csr_bready,
  output logic [1:0]                            o_csr_bresp,
  input  logic                                  i_csr_arvalid,
  output logic                                  o_csr_arready,
  input  logic [CSR_AW-1:0]                     i_csr_araddr,
  input  logic [2:0]                            i_csr_arprot,
  output logic                                  o_csr_rvalid,
  input  logic                                  i_csr_rready,
  output logic [CSR_DW-1:0]                     o_csr_rdata,
  output logic [1:0]                            o_csr_rresp,

  // MEMORY MASTER
  output logic                                  o_m_awvalid,
  input  logic                                  i_m_awready,
  output logic [AXI_IDW-1:0]                    o_m_awid,
  output logic [AXI_AW-1:0]                     o_m_awaddr,
  output logic [7:0]                            o_m_awlen,
  output logic [2:0]                            o_m_awsize,
  output logic [1:0]                            o_m_awburst,
  output logic                                  o_m_wvalid,
  input  logic                                  i_m_wready,
  output logic [AXI_DW-1:0]                     o_m_wdata,
  output logic [AXI_SW-1:0]                     o_m_wstrb,
  output logic                                  o_m_wlast,
  input  logic                                  i_m_bvalid,
  output logic                                  o_m_bready,
  input  logic [AXI_IDW-1:0]                    i_m_bid,
  input  logic [1:0]                            i_m_bresp,
  output logic                                  o_m_arvalid,
  input  logic                                  i_m_arready,
  output logic [AXI_IDW-1:0]                    o_m_arid,
  output logic [AXI_AW-1:0]                     o_m_araddr,
  output logic [7:0]                            o_m_arlen,
  output logic [2:0]                            o_m_arsize,
  output logic [1:0]                            o_m_arburst,
  input  logic                                  i_m_rvalid,
  output logic                                  o_m_rready,
  input  logic [AXI_IDW-1:0]                    i_m_rid,
  input  logic [AXI_DW-1:0]                     i_m_rdata,
  input  logic [1:0]                            i_m_rresp,
  input  logic                                  i_m_rlast,

  // PHY PORTS
  output logic [NUM_CHAN-1:0]                   o_phy_step_valid,
  input  logic [NUM_CHAN-1:0]                   i_phy_step_ready,
  output logic [NUM_CHAN-1:0][2:0]              o_phy_step_op,
  output logic [NUM_CHAN-1:0][DIE_W-1:0]        o_phy_step_ce,
  output logic [NUM_CHAN-1:0][15:0]             o_phy_step_arg,
  input  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] i_phy_rb_n,
  input  logic [NUM_CHAN-1:0]                   i_phy_rd_valid,
  input  logic [NUM_CHAN-1:0][2:0]              i_phy_rd_nbytes,
  input  logic [NUM_CHAN-1:0][31:0]             i_phy_rd_data,

  output logic                                  o_irq
);

  localparam int FREE_WR = 0;
  localparam int FREE_RCV = 1;
  localparam int FREE_SEQ = 2;
  localparam int NUM_FREE = FREE_SEQ + NUM_CHAN;

  // Word ports: writer, then the two correction stages, then the two recompute readers.
  localparam int WP_WR = 0;
  localparam int WP_FIX = 1;
  localparam int NUM_WP = 5;

  // CONFIGURATION
  queue_cfg_t                         qcfg [NUM_QUEUES];
  queue_stat_t                        qstat [NUM_QUEUES];
  logic [NUM_QUEUES-1:0]              q_start;
  logic [NUM_QUEUES-1:0]              q_abort;
  logic [NUM_QUEUES-1:0]              q_aborting;
  logic [NUM_QUEUES-1:0]              q_disable;
  logic [NUM_QUEUES-1:0]              cpl_irq;
  logic [NUM_QUEUES-1:0]              fetch_halt;
  logic [NUM_QUEUES-1:0]              cq_halt;
  mode_t                              mode_tab [NUM_QUEUES][NUM_PTYPES];
  retry_row_t                         retry_tab [NUM_PTYPES][RETRY_ROWS];
  glob_cfg_t                          gcfg;
  ucode_entry_t                       ucode_entry;
  logic                               ucode_we;
  logic [UADDR_W-1:0]                 ucode_addr;
  logic [31:0]                        ucode_wdata;
  logic [NUM_CHAN-1:0]                chan_busy;
  logic [NUM_CHAN-1:0]                chan_rst_busy;
  logic [NUM_QUEUES-1:0][7:0]         weights;
  logic [NUM_QUEUES-1:0][5:0]         shared_caps;
  logic [NUM_QUEUES-1:0][2:0]         soft_caps;
  logic [NUM_QUEUES-1:0][2:0]         mbx_caps;
  logic [NUM_DIES-1:0][NUM_QUEUES-1:0] park_wait;
  logic                               park_end;
  logic [GDIE_W+QUEUE_W-1:0]          park_end_dq;

  // DISPATCH AND JOB EVENTS
  logic [NUM_CHAN-1:0]                disp_valid;
  logic [NUM_CHAN-1:0]                disp_ready;
  disp_t                              disp [NUM_CHAN];
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] die_idle;
  logic [NUM_CHAN-1:0]                jobend_valid;
  logic [NUM_CHAN-1:0]                jobend_ready;
  jobend_t                            jobend [NUM_CHAN];

  // SLOTS
  logic [NUM_CHAN-1:0]                alloc_req;
  sect_ctx_t                          alloc_ctx [NUM_CHAN];
  logic [NUM_CHAN-1:0]                alloc_ack;
  logic [NUM_CHAN-1:0]                alloc_ok;
  logic [SLOT_W-1:0]                  alloc_slot [NUM_CHAN];
  logic [NUM_FREE-1:0]                free_valid;
  logic [SLOT_W-1:0]                  free_slot [NUM_FREE];
  logic                               rcvmark_valid;
  logic [SLOT_W-1:0]                  rcvmark_slot;
  sect_ctx_t                          slot_ctx [NUM_SLOTS];
  logic [NUM_SLOTS-1:0]               slot_busy;
  logic [NUM_SLOTS-1:0]               discard;

  // STREAMS
  stream_t                            strm [NUM_CHAN];
  sect_ctx_t                          strm_ctx [NUM_CHAN];
  soft_tag_t                          strm_soft [NUM_CHAN];

  // RE-READS
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] rr_pend;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] rr_open;
  logic [NUM_CHAN-1:0]                rr_valid;
  reread_t                            rr [NUM_CHAN];
  logic [NUM_CHAN-1:0]                rr_take;
  logic [NUM_CHAN-1:0]                rr_drop_valid;
  logic [NUM_CHAN-1:0]                rr_drop_ready;
  logic [SLOT_W-1:0]                  rr_drop_slot [NUM_CHAN];
  status_e                            rr_drop_status [NUM_CHAN];

  // SOFT SLOTS AND SOFT STORE
  logic [NUM_QUEUES-1:0]              ss_req;
  logic [CHAN_W-1:0]                  ss_chan [NUM_QUEUES];
  logic                               ss_grant;
  logic [QUEUE_W-1:0]                 ss_grant_q;
  logic [SOFT_W-1:0]                  ss_grant_slot;
  logic                               ss_free_valid;
  logic [SOFT_W-1:0]                  ss_free_slot;
  logic [NUM_CHAN-1:0]                sp_valid;
  logic [NUM_CHAN-1:0]                sp_ready;
  soft_req_t                          sp_req [NUM_CHAN];
  logic [NUM_CHAN-1:0]                sp_rvalid;
  logic [SOFT_WORD_BITS-1:0]          sp_rdata [NUM_CHAN];
  lrb_t                               lrb [NUM_SOFT_SLOTS];

  // MAILBOX
  logic [NUM_QUEUES-1:0]              mw_req;
  logic [SLOT_W-1:0]                  mw_slot [NUM_QUEUES];
  logic                               mw_grant;
  logic [QUEUE_W-1:0]                 mw_grant_q;
  logic                               mw_grant_ok;
  logic                               mev_valid;
  mbx_ev_t                            mev;
  logic                               mdone_valid;
  logic                               mdone_ready;
  mbx_done_t                          mdone;
  logic                               tag_we;
  logic [JOB_W-1:0]                   tag_job;
  logic [15:0]                        tag;
  logic                               mcr_valid;
  logic                               mcr_ready;
  soft_req_t                          mcr_req;
  logic                               mcr_rvalid;
  logic [SOFT_WORD_BITS-1:0]          mcr_rdata;
  logic                               ccr_valid;
  logic                               ccr_ready;
  soft_req_t                          ccr_req;
  logic                               ccr_rvalid;
  logic [SOFT_WORD_BITS-1:0]          ccr_rdata;
  logic                               loc_req;
  logic [QUEUE_W-1:0]                 loc_q;
  logic [SLOT_W-1:0]                  loc_slot;
  logic                               loc_grant;
  logic                               loc_synd_valid;
  logic [SLOT_W-1:0]                  loc_synd_slot;
  logic [SYND_BITS-1:0]               loc_synd;
  logic                               loc_res_valid;
  logic                               loc_res_ready;
  loc_res_t                           loc_res;
  logic                               apply2_valid;
  logic                               apply2_ready;
  logic [SLOT_W-1:0]                  apply2_slot;
  logic                               apply2_pos_valid;
  logic                               apply2_pos_ready;
  logic [POS_W-1:0]                   apply2_pos;
  logic                               apply2_pos_last;
  logic                               apply2_res_valid;
  logic                               apply2_res_ready;
  dec_res_t                           apply2_res;
  logic                               mbx_reg_valid;
  mbx_reg_t                           mbx_reg;
  logic                               mbx_reg_rvalid;
  logic [CSR_DW-1:0]                  mbx_reg_rdata;
  logic [NUM_MBX-1:0]                 mbx_irq;

  // CHASE
  logic [NUM_QUEUES-1:0]              chase_req;
  logic [SLOT_W-1:0]                  chase_slot [NUM_QUEUES];
  logic [SOFT_W-1:0]                  chase_soft [NUM_QUEUES];
  logic                               chase_grant;
  logic [QUEUE_W-1:0]                 chase_grant_q;
  logic                               chase_done_valid;
  logic                               chase_done_ready;
  chase_res_t                         chase_done;
  logic                               cr_valid;
  logic                               cr_ready;
  soft_req_t                          cr_req;
  logic                               cr_rvalid;
  logic [SOFT_WORD_BITS-1:0]          cr_rdata;
  logic                               sread2_valid;
  logic                               sread2_ready;
  logic [SLOT_W-1:0]                  sread2_slot;
  logic                               sread2_rvalid;
  logic [SYND_BITS-1:0]               sread2_data;
  logic                               apply_valid;
  logic                               apply_ready;
  logic [SLOT_W-1:0]                  apply_slot;
  logic                               apply_pos_valid;
  logic                               apply_pos_ready;
  logic [POS_W-1:0]                   apply_pos;
  logic                               apply_pos_last;
  logic                               apply_res_valid;
  logic                               apply_res_ready;
  dec_res_t                           apply_res;

  // SYNDROME UNIT RESULTS
  logic [NUM_CHAN-1:0]                snap_valid;
  logic [NUM_CHAN-1:0]                snap_ready;
  logic [SLOT_W-1:0]                  snap_slot [NUM_CHAN];
  logic [SYND_BITS-1:0]               snap_synd [NUM_CHAN];
  logic [NUM_CHAN-1:0]                meta_valid;
  logic [NUM_CHAN-1:0]                meta_ready;
  meta_wr_t                           meta_wr [NUM_CHAN];
  logic [NUM_CHAN-1:0]                pass_valid;
  logic [SLOT_W-1:0]                  pass_slot [NUM_CHAN];
  logic [NUM_CHAN-1:0]                res_valid;
  synd_res_t                          res [NUM_CHAN];

  // BUFFER PORTS
  logic                               sread_valid;
  logic                               sread_ready;
  logic [SLOT_W-1:0]                  sread_slot;
  logic                               sread_rvalid;
  logic [SYND_BITS-1:0]               sread_data;
  logic                               mread_valid;
  logic [SLOT_W-1:0]                  mread_slot;
  logic                               mread_rvalid;
  meta_t                              mread_data;
  logic [NUM_WP-1:0]                  wp_valid;
  logic [NUM_WP-1:0]                  wp_ready;
  word_req_t                          wp_req [NUM_WP];
  logic [NUM_WP-1:0]                  wp_rvalid;
  logic [AXI_DW-1:0]                  wp_rdata [NUM_WP];

  // RECOVERY AND DECODE
  logic [NUM_QUEUES-1:0]              dec_req;
  logic [SLOT_W-1:0]                  dec_slot [NUM_QUEUES];
  logic                               dec_grant;
  logic [QUEUE_W-1:0]                 dec_grant_q;
  logic                               dec_res_valid;
  logic                               dec_res_ready;
  dec_res_t                           dec_res;
  logic                               rec_valid;
  logic                               rec_ready;
  rec_t                               rec;
  logic                               send_valid;
  logic                               send_ready;
  sect_end_t                          send;

  // WRITER AND JOB TABLE
  logic                               wdone_valid;
  logic                               wdone_ready;
  sect_end_t                          wdone;
  logic                               sect_lk_valid;
  logic [JOB_W-1:0]                   sect_lk_job;
  logic [SECT_W-1:0]                  sect_lk_rel;
  sect_lk_t                           sect_lk;
  logic                               seg_lk_valid;
  logic [JOB_W-1:0]                   seg_lk_job;
  logic [SEG_W-1:0]                   seg_lk_idx;
  seg_lk_t                            seg_lk;
  logic                               cpl_valid;
  logic                               cpl_ready;
  cpl_req_t                           cpl;
  logic                               cpl_done_valid;
  cpl_done_t                          cpl_done;

  // XOR REBUILD
  logic [XSHARE_W-1:0]                xor_share;
  logic [NUM_DIES-1:0]                xor_group [NUM_XOR_GROUPS];
  logic [NUM_QUEUES-1:0]              xw_req;
  logic [SLOT_W-1:0]                  xw_slot [NUM_QUEUES];
  logic                               xw_grant;
  logic [QUEUE_W-1:0]                 xw_grant_q;
  logic                               xres_valid;
  logic                               xres_ready;
  xor_res_t                           xres;
  xor_status_t                        xor_status;
  logic                               xor_count_valid;
  logic [QUEUE_W-1:0]                 xor_count_queue;
  logic                               xor_count_ok;

  // BACKGROUND DECODES
  logic                               bg_req;
  logic                               bg_grant;
  logic [SYND_BITS-1:0]               bg_synd;
  logic [SLOT_W-1:0]                  bg_slot;
  logic [TAG_W-1:0]                   bg_tag;
  logic [1:0]                         bg_root_valid;
  logic [POS_W-1:0]                   bg_root_pos [2];
  logic [TAG_W-1:0]                   bg_root_tag [2];
  logic                               bg_res_valid;
  logic                               bg_res_ok;
  logic [TAG_W-1:0]                   bg_res_tag;

  // XOR REBUILD, MEMBER READS
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] die_wait;
  logic [NUM_CHAN-1:0]                mr_valid;
  xor_read_t                          mr;
  logic                               xor_cancel;
  logic [XNUM_W-1:0]                  xor_cancel_num;
  logic [NUM_CHAN-1:0]                ask_valid;
  logic [NUM_CHAN-1:0]                ask_ready;
  xor_ask_t                           ask [NUM_CHAN];
  logic [NUM_CHAN-1:0]                grant_valid;
  xor_grant_t                         grant;
  logic [NUM_CHAN-1:0]                mend_valid;
  xor_mend_t                          mend [NUM_CHAN];

  // XOR REBUILD, DATA SIDE
  xor_tag_t                           strm_xor [NUM_CHAN];
  logic [NUM_CHAN-1:0]                msynd_valid;
  xor_synd_t                          msynd [NUM_CHAN];
  logic                               lease_on;
  logic [BANK_W-1:0]                  lease_bank;
  logic [NUM_CHAN-1:0]                lease_ask;
  logic [NUM_CHAN-1:0]                lease_grant;
  logic [NUM_CHAN-1:0]                bank_use;
  logic [NUM_CHAN-1:0]                mlast;
  logic                               mdec_req;
  xor_dec_t                           mdec;
  logic                               mdec_grant;
  logic                               mdec_res_valid;
  logic                               mdec_res_ready;
  xor_dec_res_t                       mdec_res;
  logic                               chk_valid;
  logic                               chk_ready;
  xor_dec_t                           chk;
  logic                               chk_res_valid;
  logic                               chk_res_ready;
  xor_dec_res_t                       chk_res;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      weights[q] = qcfg[q].weight;
      shared_caps[q] = qcfg[q].shared_cap;
      soft_caps[q] = qcfg[q].soft_cap;
      mbx_caps[q] = qcfg[q].mbx_cap;
    end
  end

  // REGISTERS
  ilc_csr u_csr (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_awvalid        (i_csr_awvalid),
    .o_awready        (o_csr_awready),
    .i_awaddr         (i_csr_awaddr),
    .i_wvalid         (i_csr_wvalid),
    .o_wready         (o_csr_wready),
    .i_wdata          (i_csr_wdata),
    .i_wstrb          (i_csr_wstrb),
    .o_bvalid         (o_csr_bvalid),
    .i_bready         (i_csr_bready),
    .o_bresp          (o_csr_bresp),
    .i_arvalid        (i_csr_arvalid),
    .o_arready        (o_csr_arready),
    .i_araddr         (i_csr_araddr),
    .o_rvalid         (o_csr_rvalid),
    .i_rready         (i_csr_rready),
    .o_rdata          (o_csr_rdata),
    .o_rresp          (o_csr_rresp),
    .o_qcfg           (qcfg),
    .o_q_start        (q_start),
    .o_q_abort        (q_abort),
    .o_mode           (mode_tab),
    .o_retry          (retry_tab),
    .o_gcfg           (gcfg),
    .o_ucode_entry    (ucode_entry),
    .o_ucode_we       (ucode_we),
    .o_ucode_addr     (ucode_addr),
    .o_ucode_wdata    (ucode_wdata),
    .i_qstat          (qstat),
    .i_q_disable      (q_disable),
    .i_cpl_irq        (cpl_irq),
    .i_fetch_halt     (fetch_halt),
    .i_cq_halt        (cq_halt),
    .i_chan_busy      (chan_busy),
    .i_chan_rst_busy  (chan_rst_busy),
    .o_xor_share      (xor_share),
    .o_xor_group      (xor_group),
    .i_xor_status     (xor_status),
    .i_xor_count_valid(xor_count_valid),
    .i_xor_count_queue(xor_count_queue),
    .i_xor_count_ok   (xor_count_ok),
    .o_mbx_reg_valid  (mbx_reg_valid),
    .o_mbx_reg        (mbx_reg),
    .i_mbx_reg_rvalid (mbx_reg_rvalid),
    .i_mbx_reg_rdata  (mbx_reg_rdata),
    .i_mbx_irq        (mbx_irq),
    .o_irq            (o_irq)
  );

  // JOB QUEUES
  ilc_jobq u_jobq (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_qcfg           (qcfg),
    .i_q_start        (q_start),
    .i_q_abort        (q_abort),
    .i_mode           (mode_tab),
    .i_chan_reset     (gcfg.chan_reset),
    .o_qstat          (qstat),
    .o_q_aborting     (q_aborting),
    .o_q_disable      (q_disable),
    .o_cpl_irq        (cpl_irq),
    .o_fetch_halt     (fetch_halt),
    .o_cq_halt        (cq_halt),
    .o_m_arvalid      (o_m_arvalid),
    .i_m_arready      (i_m_arready),
    .o_m_araddr       (o_m_araddr),
    .o_m_arlen        (o_m_arlen),
    .i_m_rvalid       (i_m_rvalid),
    .o_m_rready       (o_m_rready),
    .i_m_rdata        (i_m_rdata),
    .i_m_rresp        (i_m_rresp),
    .i_m_rlast        (i_m_rlast),
    .o_disp_valid     (disp_valid),
    .i_disp_ready     (disp_ready),
    .o_disp           (disp),
    .i_die_idle       (die_idle),
    .o_die_wait       (die_wait),
    .i_park_wait      (park_wait),
    .o_park_end       (park_end),
    .o_park_end_dq    (park_end_dq),
    .i_jobend_valid   (jobend_valid),
    .o_jobend_ready   (jobend_ready),
    .i_jobend         (jobend),
    .i_wdone_valid    (wdone_valid),
    .o_wdone_ready    (wdone_ready),
    .i_wdone          (wdone),
    .i_send_valid     (send_valid),
    .o_send_ready     (send_ready),
    .i_send           (send),
    .i_sect_lk_valid  (sect_lk_valid),
    .i_sect_lk_job    (sect_lk_job),
    .i_sect_lk_rel    (sect_lk_rel),
    .o_sect_lk        (sect_lk),
    .i_seg_lk_valid   (seg_lk_valid),
    .i_seg_lk_job     (seg_lk_job),
    .i_seg_lk_idx     (seg_lk_idx),
    .o_seg_lk         (seg_lk),
    .o_cpl_valid      (cpl_valid),
    .i_cpl_ready      (cpl_ready),
    .o_cpl            (cpl),
    .i_cpl_done_valid (cpl_done_valid),
    .i_cpl_done       (cpl_done),
    .o_tag_we         (tag_we),
    .o_tag_job        (tag_job),
    .o_tag            (tag)
  );

  assign o_m_arid = '0;
  assign o_m_arsize = 3'd4;
  assign o_m_arburst = 2'b01;

  // CHANNELS
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
    phy_step_t step;

    ilc_seq #(
      .CHAN (c)
    ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chan_rst     (gcfg.chan_reset[c]),
      .i_ucode_we     (ucode_we),
      .i_ucode_addr   (ucode_addr),
      .i_ucode_wdata  (ucode_wdata),
      .i_ucode_entry  (ucode_entry),
      .i_retry        (retry_tab),
      .i_die_timeout  (gcfg.die_timeout),
      .i_q_aborting   (q_aborting),
      .i_xor_share    (xor_share),
      .i_disp_valid   (disp_valid[c]),
      .o_disp_ready   (disp_ready[c]),
      .i_disp         (disp[c]),
      .o_die_idle     (die_idle[c]),
      .i_die_wait     (die_wait[c]),
      .o_jobend_valid (jobend_valid[c]),
      .i_jobend_ready (jobend_ready[c]),
      .o_jobend       (jobend[c]),
      .i_mr_valid     (mr_valid[c]),
      .i_mr           (mr),
      .i_cancel       (xor_cancel),
      .i_cancel_num   (xor_cancel_num),
      .o_ask_valid    (ask_valid[c]),
      .i_ask_ready    (ask_ready[c]),
      .o_ask          (ask[c]),
      .i_grant_valid  (grant_valid[c]),
      .i_grant        (grant),
      .o_mend_valid   (mend_valid[c]),
      .o_mend         (mend[c]),
      .i_lease_on     (lease_on),
      .i_lease_bank   (lease_bank),
      .o_lease_ask    (lease_ask[c]),
      .i_lease_grant  (lease_grant[c]),
      .o_bank_use     (bank_use[c]),
      .o_mlast        (mlast[c]),
      .o_alloc_req    (alloc_req[c]),
      .o_alloc_ctx    (alloc_ctx[c]),
      .i_alloc_ack    (alloc_ack[c]),
      .i_alloc_ok     (alloc_ok[c]),
      .i_alloc_slot   (alloc_slot[c]),
      .o_free_valid   (free_valid[FREE_SEQ+c]),
      .o_free_slot    (free_slot[FREE_SEQ+c]),
      .o_step_valid   (o_phy_step_valid[c]),
      .i_step_ready   (i_phy_step_ready[c]),
      .o_step         (step),
      .i_rb_n         (i_phy_rb_n[c]),
      .i_rd_valid     (i_phy_rd_valid[c]),
      .i_rd_nbytes    (i_phy_rd_nbytes[c]),
      .i_rd_data      (i_phy_rd_data[c]),
      .i_rr_pend      (rr_pend[c]),
      .o_rr_open      (rr_open[c]),
      .i_rr_valid     (rr_valid[c]),
      .i_rr           (rr[c]),
      .o_rr_take      (rr_take[c]),
      .o_rr_drop_valid(rr_drop_valid[c]),
      .i_rr_drop_ready(rr_drop_ready[c]),
      .o_rr_drop_slot (rr_drop_slot[c]),
      .o_rr_drop_status(rr_drop_status[c]),
      .o_strm         (strm[c]),
      .o_strm_ctx     (strm_ctx[c]),
      .o_strm_soft    (strm_soft[c]),
      .o_strm_xor     (strm_xor[c]),
      .o_busy         (chan_busy[c]),
      .o_rst_busy     (chan_rst_busy[c])
    );

    assign o_phy_step_op[c] = step.op;
    assign o_phy_step_ce[c] = step.ce;
    assign o_phy_step_arg[c] = step.arg;

    ilc_synd u_synd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_strm       (strm[c]),
      .i_strm_ctx   (strm_ctx[c]),
      .i_strm_xor   (strm_xor[c]),
      .o_snap_valid (snap_valid[c]),
      .i_snap_ready (snap_ready[c]),
      .o_snap_slot  (snap_slot[c]),
      .o_snap_synd  (snap_synd[c]),
      .o_meta_valid (meta_valid[c]),
      .i_meta_ready (meta_ready[c]),
      .o_meta       (meta_wr[c]),
      .o_pass_valid (pass_valid[c]),
      .o_pass_slot  (pass_slot[c]),
      .o_res_valid  (res_valid[c]),
      .o_res        (res[c]),
      .o_msynd_valid (msynd_valid[c]),
      .o_msynd       (msynd[c])
    );
  end

  // BUFFER
  ilc_buf #(
    .NUM_FREE (NUM_FREE),
    .NUM_WP   (NUM_WP)
  ) u_buf (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_chan_rst     (gcfg.chan_reset),
    .i_q_aborting   (q_aborting),
    .i_shared_cap   (shared_caps),
    .i_die_rcv_cap  (gcfg.die_rcv_cap),
    .i_rsv_cap      (gcfg.rsv_cap),
    .i_alloc_req    (alloc_req),
    .i_alloc_ctx    (alloc_ctx),
    .o_alloc_ack    (alloc_ack),
    .o_alloc_ok     (alloc_ok),
    .o_alloc_slot   (alloc_slot),
    .i_free_valid   (free_valid),
    .i_free_slot    (free_slot),
    .i_rcvmark_valid(rcvmark_valid),
    .i_rcvmark_slot (rcvmark_slot),
    .o_slot_ctx     (slot_ctx),
    .o_slot_busy    (slot_busy),
    .o_park_wait    (park_wait),
    .i_park_end     (park_end),
    .i_park_end_dq  (park_end_dq),
    .i_strm         (strm),
    .i_strm_xor     (strm_xor),
    .i_snap_valid   (snap_valid),
    .o_snap_ready   (snap_ready),
    .i_snap_slot    (snap_slot),
    .i_snap_synd    (snap_synd),
    .i_sread_valid  (sread_valid),
    .o_sread_ready  (sread_ready),
    .i_sread_slot   (sread_slot),
    .o_sread_rvalid (sread_rvalid),
    .o_sread_data   (sread_data),
    .i_meta_valid   (meta_valid),
    .o_meta_ready   (meta_ready),
    .i_meta         (meta_wr),
    .i_mread_valid  (mread_valid),
    .i_mread_slot   (mread_slot),
    .o_mread_rvalid (mread_rvalid),
    .o_mread_data   (mread_data),
    .i_wp_valid     (wp_valid),
    .o_wp_ready     (wp_ready),
    .i_wp_req       (wp_req),
    .o_wp_rvalid    (wp_rvalid),
    .o_wp_rdata     (wp_rdata),
    .i_ss_req       (ss_req),
    .i_ss_chan      (ss_chan),
    .i_soft_cap     (soft_caps),
    .o_ss_grant     (ss_grant),
    .o_ss_grant_q   (ss_grant_q),
    .o_ss_grant_slot(ss_grant_slot),
    .i_ss_free_valid(ss_free_valid),
    .i_ss_free_slot (ss_free_slot),
    .i_sp_valid     (sp_valid),
    .o_sp_ready     (sp_ready),
    .i_sp_req       (sp_req),
    .o_sp_rvalid    (sp_rvalid),
    .o_sp_rdata     (sp_rdata),
    .i_cr_valid     (cr_valid),
    .o_cr_ready     (cr_ready),
    .i_cr_req       (cr_req),
    .o_cr_rvalid    (cr_rvalid),
    .o_cr_rdata     (cr_rdata),
    .i_sread2_valid (sread2_valid),
    .o_sread2_ready (sread2_ready),
    .i_sread2_slot  (sread2_slot),
    .o_sread2_rvalid(sread2_rvalid),
    .o_sread2_data  (sread2_data)
  );

  // SOFT LANES
  ilc_soft u_soft (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_chan_rst  (gcfg.chan_reset),
    .i_strm      (strm),
    .i_strm_ctx  (strm_ctx),
    .i_strm_soft (strm_soft),
    .o_sp_valid  (sp_valid),
    .i_sp_ready  (sp_ready),
    .o_sp_req    (sp_req),
    .i_sp_rvalid (sp_rvalid),
    .i_sp_rdata  (sp_rdata),
    .o_lrb       (lrb)
  );

  // RECOVERY
  ilc_rcv u_rcv (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_q_aborting    (q_aborting),
    .i_chan_rst      (gcfg.chan_reset),
    .i_slot_ctx      (slot_ctx),
    .i_res_valid     (res_valid),
    .i_res           (res),
    .i_wr_free_valid (free_valid[FREE_WR]),
    .i_wr_free_slot  (free_slot[FREE_WR]),
    .o_discard       (discard),
    .o_dec_req       (dec_req),
    .o_dec_slot      (dec_slot),
    .i_dec_grant     (dec_grant),
    .i_dec_grant_q   (dec_grant_q),
    .i_dec_res_valid (dec_res_valid),
    .o_dec_res_ready (dec_res_ready),
    .i_dec_res       (dec_res),
    .o_rec_valid     (rec_valid),
    .i_rec_ready     (rec_ready),
    .o_rec           (rec),
    .o_send_valid    (send_valid),
    .i_send_ready    (send_ready),
    .o_send          (send),
    .o_free_valid    (free_valid[FREE_RCV]),
    .o_free_slot     (free_slot[FREE_RCV]),
    .o_rcvmark_valid (rcvmark_valid),
    .o_rcvmark_slot  (rcvmark_slot),
    .i_chase_share   (gcfg.chase_share),
    .i_xor_share     (xor_share),
    .i_xor_group     (xor_group),
    .o_xw_req        (xw_req),
    .o_xw_slot       (xw_slot),
    .i_xw_grant      (xw_grant),
    .i_xw_grant_q    (xw_grant_q),
    .i_xres_valid    (xres_valid),
    .o_xres_ready    (xres_ready),
    .i_xres          (xres),
    .o_rr_pend       (rr_pend),
    .i_rr_open       (rr_open),
    .o_rr_valid      (rr_valid),
    .o_rr            (rr),
    .i_rr_take       (rr_take),
    .i_rr_drop_valid (rr_drop_valid),
    .o_rr_drop_ready (rr_drop_ready),
    .i_rr_drop_slot  (rr_drop_slot),
    .i_rr_drop_status(rr_drop_status),
    .o_ss_req        (ss_req),
    .o_ss_chan       (ss_chan),
    .i_ss_grant      (ss_grant),
    .i_ss_grant_q    (ss_grant_q),
    .i_ss_grant_slot (ss_grant_slot),
    .o_ss_free_valid (ss_free_valid),
    .o_ss_free_slot  (ss_free_slot),
    .o_chase_req     (chase_req),
    .o_chase_slot    (chase_slot),
    .o_chase_soft    (chase_soft),
    .i_chase_grant   (chase_grant),
    .i_chase_grant_q (chase_grant_q),
    .i_chase_done_valid(chase_done_valid),
    .o_chase_done_ready(chase_done_ready),
    .i_chase_done    (chase_done),
    .o_mw_req        (mw_req),
    .o_mw_slot       (mw_slot),
    .i_mw_grant      (mw_grant),
    .i_mw_grant_q    (mw_grant_q),
    .i_mw_grant_ok   (mw_grant_ok),
    .o_mev_valid     (mev_valid),
    .o_mev           (mev),
    .i_mdone_valid   (mdone_valid),
    .o_mdone_ready   (mdone_ready),
    .i_mdone         (mdone)
  );

  // XOR REBUILD
  ilc_xor u_xor (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_xor_share      (xor_share),
    .i_xor_group      (xor_group),
    .i_chan_reset     (gcfg.chan_reset),
    .i_slot_ctx       (slot_ctx),
    .i_discard        (discard),
    .i_xw_req         (xw_req),
    .i_xw_slot        (xw_slot),
    .o_xw_grant       (xw_grant),
    .o_xw_grant_q     (xw_grant_q),
    .o_mr_valid       (mr_valid),
    .o_mr             (mr),
    .o_cancel         (xor_cancel),
    .o_cancel_num     (xor_cancel_num),
    .i_ask_valid      (ask_valid),
    .o_ask_ready      (ask_ready),
    .i_ask            (ask),
    .o_grant_valid    (grant_valid),
    .o_grant          (grant),
    .i_mend_valid     (mend_valid),
    .i_mend           (mend),
    .i_msynd_valid    (msynd_valid),
    .i_msynd          (msynd),
    .o_mdec_req       (mdec_req),
    .o_mdec           (mdec),
    .i_mdec_grant     (mdec_grant),
    .i_mdec_res_valid (mdec_res_valid),
    .o_mdec_res_ready (mdec_res_ready),
    .i_mdec_res       (mdec_res),
    .o_chk_valid      (chk_valid),
    .i_chk_ready      (chk_ready),
    .o_chk            (chk),
    .i_chk_res_valid  (chk_res_valid),
    .o_chk_res_ready  (chk_res_ready),
    .i_chk_res        (chk_res),
    .o_xres_valid     (xres_valid),
    .i_xres_ready     (xres_ready),
    .o_xres           (xres),
    .o_lease_on       (lease_on),
    .o_lease_bank     (lease_bank),
    .i_lease_ask      (lease_ask),
    .o_lease_grant    (lease_grant),
    .i_bank_use       (bank_use),
    .i_mlast          (mlast),
    .o_status         (xor_status),
    .o_count_valid    (xor_count_valid),
    .o_count_queue    (xor_count_queue),
    .o_count_ok       (xor_count_ok)
  );

  // CHASE
  ilc_chase u_chase (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_slot_ctx         (slot_ctx),
    .i_discard          (discard),
    .i_chase_req        (chase_req),
    .i_chase_slot       (chase_slot),
    .i_chase_soft       (chase_soft),
    .o_chase_grant      (chase_grant),
    .o_chase_grant_q    (chase_grant_q),
    .o_chase_done_valid (chase_done_valid),
    .i_chase_done_ready (chase_done_ready),
    .o_chase_done       (chase_done),
    .i_lrb              (lrb),
    .o_sread_valid      (sread2_valid),
    .i_sread_ready      (sread2_ready),
    .o_sread_slot       (sread2_slot),
    .i_sread_rvalid     (sread2_rvalid),
    .i_sread_data       (sread2_data),
    .o_cr_valid         (ccr_valid),
    .i_cr_ready         (ccr_ready),
    .o_cr_req           (ccr_req),
    .i_cr_rvalid        (ccr_rvalid),
    .i_cr_rdata         (ccr_rdata),
    .o_bg_req           (bg_req),
    .i_bg_grant         (bg_grant),
    .o_bg_synd          (bg_synd),
    .o_bg_slot          (bg_slot),
    .o_bg_tag           (bg_tag),
    .i_bg_root_valid    (bg_root_valid),
    .i_bg_root_pos      (bg_root_pos),
    .i_bg_root_tag      (bg_root_tag),
    .i_bg_res_valid     (bg_res_valid),
    .i_bg_res_ok        (bg_res_ok),
    .i_bg_res_tag       (bg_res_tag),
    .o_apply_valid      (apply_valid),
    .i_apply_ready      (apply_ready),
    .o_apply_slot       (apply_slot),
    .o_apply_pos_valid  (apply_pos_valid),
    .i_apply_pos_ready  (apply_pos_ready),
    .o_apply_pos        (apply_pos),
    .o_apply_pos_last   (apply_pos_last),
    .i_apply_res_valid  (apply_res_valid),
    .o_apply_res_ready  (apply_res_ready),
    .i_apply_res        (apply_res)
  );

  // MAILBOX
  ilc_mbx_share u_mbx_share (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_chase_valid  (ccr_valid),
    .o_chase_ready  (ccr_ready),
    .i_chase_req    (ccr_req),
    .o_chase_rvalid (ccr_rvalid),
    .o_chase_rdata  (ccr_rdata),
    .i_mbx_valid    (mcr_valid),
    .o_mbx_ready    (mcr_ready),
    .i_mbx_req      (mcr_req),
    .o_mbx_rvalid   (mcr_rvalid),
    .o_mbx_rdata    (mcr_rdata),
    .o_cr_valid     (cr_valid),
    .i_cr_ready     (cr_ready),
    .o_cr_req       (cr_req),
    .i_cr_rvalid    (cr_rvalid),
    .i_cr_rdata     (cr_rdata)
  );

  ilc_mbx u_mbx (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_mbx_cap         (mbx_caps),
    .i_mbx_timeout     (gcfg.mbx_timeout),
    .i_slot_ctx        (slot_ctx),
    .i_discard         (discard),
    .i_tag_we          (tag_we),
    .i_tag_job         (tag_job),
    .i_tag             (tag),
    .i_mw_req          (mw_req),
    .i_mw_slot         (mw_slot),
    .o_mw_grant        (mw_grant),
    .o_mw_grant_q      (mw_grant_q),
    .o_mw_grant_ok     (mw_grant_ok),
    .i_mev_valid       (mev_valid),
    .i_mev             (mev),
    .o_mdone_valid     (mdone_valid),
    .i_mdone_ready     (mdone_ready),
    .o_mdone           (mdone),
    .o_cr_valid        (mcr_valid),
    .i_cr_ready        (mcr_ready),
    .o_cr_req          (mcr_req),
    .i_cr_rvalid       (mcr_rvalid),
    .i_cr_rdata        (mcr_rdata),
    .o_loc_req         (loc_req),
    .o_loc_q           (loc_q),
    .o_loc_slot        (loc_slot),
    .i_loc_grant       (loc_grant),
    .i_loc_synd_valid  (loc_synd_valid),
    .i_loc_synd_slot   (loc_synd_slot),
    .i_loc_synd        (loc_synd),
    .i_loc_res_valid   (loc_res_valid),
    .o_loc_res_ready   (loc_res_ready),
    .i_loc_res         (loc_res),
    .o_apply_valid     (apply2_valid),
    .i_apply_ready     (apply2_ready),
    .o_apply_slot      (apply2_slot),
    .o_apply_pos_valid (apply2_pos_valid),
    .i_apply_pos_ready (apply2_pos_ready),
    .o_apply_pos       (apply2_pos),
    .o_apply_pos_last  (apply2_pos_last),
    .i_apply_res_valid (apply2_res_valid),
    .o_apply_res_ready (apply2_res_ready),
    .i_apply_res       (apply2_res),
    .i_reg_valid       (mbx_reg_valid),
    .i_reg             (mbx_reg),
    .o_reg_rvalid      (mbx_reg_rvalid),
    .o_reg_rdata       (mbx_reg_rdata),
    .o_ready_irq       (mbx_irq)
  );

  // DECODER POOL
  ilc_pool u_pool (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_weights       (weights),
    .i_chase_share   (gcfg.chase_share),
    .i_slot_ctx      (slot_ctx),
    .i_discard       (discard),
    .i_dec_req       (dec_req),
    .i_dec_slot      (dec_slot),
    .o_dec_grant     (dec_grant),
    .o_dec_grant_q   (dec_grant_q),
    .o_dec_res_valid (dec_res_valid),
    .i_dec_res_ready (dec_res_ready),
    .o_dec_res       (dec_res),
    .i_bg_req        (bg_req),
    .o_bg_grant      (bg_grant),
    .i_bg_synd       (bg_synd),
    .i_bg_slot       (bg_slot),
    .i_bg_tag        (bg_tag),
    .o_bg_root_valid (bg_root_valid),
    .o_bg_root_pos   (bg_root_pos),
    .o_bg_root_tag   (bg_root_tag),
    .o_bg_res_valid  (bg_res_valid),
    .o_bg_res_ok     (bg_res_ok),
    .o_bg_res_tag    (bg_res_tag),
    .i_apply_valid   (apply_valid),
    .o_apply_ready   (apply_ready),
    .i_apply_slot    (apply_slot),
    .i_apply_pos_valid(apply_pos_valid),
    .o_apply_pos_ready(apply_pos_ready),
    .i_apply_pos     (apply_pos),
    .i_apply_pos_last(apply_pos_last),
    .o_apply_res_valid(apply_res_valid),
    .i_apply_res_ready(apply_res_ready),
    .o_apply_res     (apply_res),
    .i_loc_req       (loc_req),
    .i_loc_q         (loc_q),
    .i_loc_slot      (loc_slot),
    .o_loc_grant     (loc_grant),
    .o_loc_synd_valid(loc_synd_valid),
    .o_loc_synd_slot (loc_synd_slot),
    .o_loc_synd      (loc_synd),
    .o_loc_res_valid (loc_res_valid),
    .i_loc_res_ready (loc_res_ready),
    .o_loc_res       (loc_res),
    .i_apply2_valid  (apply2_valid),
    .o_apply2_ready  (apply2_ready),
    .i_apply2_slot   (apply2_slot),
    .i_apply2_pos_valid(apply2_pos_valid),
    .o_apply2_pos_ready(apply2_pos_ready),
    .i_apply2_pos    (apply2_pos),
    .i_apply2_pos_last(apply2_pos_last),
    .o_apply2_res_valid(apply2_res_valid),
    .i_apply2_res_ready(apply2_res_ready),
    .o_apply2_res    (apply2_res),
    .i_mdec_req      (mdec_req),
    .i_mdec          (mdec),
    .o_mdec_grant    (mdec_grant),
    .o_mdec_res_valid(mdec_res_valid),
    .i_mdec_res_ready(mdec_res_ready),
    .o_mdec_res      (mdec_res),
    .i_chk_valid     (chk_valid),
    .o_chk_ready     (chk_ready),
    .i_chk           (chk),
    .o_chk_res_valid (chk_res_valid),
    .i_chk_res_ready (chk_res_ready),
    .o_chk_res       (chk_res),
    .o_sread_valid   (sread_valid),
    .i_sread_ready   (sread_ready),
    .o_sread_slot    (sread_slot),
    .i_sread_rvalid  (sread_rvalid),
    .i_sread_data    (sread_data),
    .o_wp_valid      (wp_valid[NUM_WP-1:WP_FIX]),
    .i_wp_ready      (wp_ready[NUM_WP-1:WP_FIX]),
    .o_wp_req        (wp_req[WP_FIX:NUM_WP-1]),
    .i_wp_rvalid     (wp_rvalid[NUM_WP-1:WP_FIX]),
    .i_wp_rdata      (wp_rdata[WP_FIX:NUM_WP-1])
  );

  // WRITER
  ilc_wr u_wr (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .o_m_awvalid      (o_m_awvalid),
    .i_m_awready      (i_m_awready),
    .o_m_awaddr       (o_m_awaddr),
    .o_m_awlen        (o_m_awlen),
    .o_m_wvalid       (o_m_wvalid),
    .i_m_wready       (i_m_wready),
    .o_m_wdata        (o_m_wdata),
    .o_m_wstrb        (o_m_wstrb),
    .o_m_wlast        (o_m_wlast),
    .i_m_bvalid       (i_m_bvalid),
    .o_m_bready       (o_m_bready),
    .i_m_bresp        (i_m_bresp),
    .i_pass_valid     (pass_valid),
    .i_pass_slot      (pass_slot),
    .i_rec_valid      (rec_valid),
    .o_rec_ready      (rec_ready),
    .i_rec            (rec),
    .i_slot_ctx       (slot_ctx),
    .i_discard        (discard),
    .o_rd_valid       (wp_valid[WP_WR]),
    .i_rd_ready       (wp_ready[WP_WR]),
    .o_rd_req         (wp_req[WP_WR]),
    .i_rd_rvalid      (wp_rvalid[WP_WR]),
    .i_rd_rdata       (wp_rdata[WP_WR]),
    .o_mread_valid    (mread_valid),
    .o_mread_slot     (mread_slot),
    .i_mread_rvalid   (mread_rvalid),
    .i_mread_data     (mread_data),
    .o_sect_lk_valid  (sect_lk_valid),
    .o_sect_lk_job    (sect_lk_job),
    .o_sect_lk_rel    (sect_lk_rel),
    .i_sect_lk        (sect_lk),
    .o_seg_lk_valid   (seg_lk_valid),
    .o_seg_lk_job     (seg_lk_job),
    .o_seg_lk_idx     (seg_lk_idx),
    .i_seg_lk         (seg_lk),
    .o_wdone_valid    (wdone_valid),
    .i_wdone_ready    (wdone_ready),
    .o_wdone          (wdone),
    .o_free_valid     (free_valid[FREE_WR]),
    .o_free_slot      (free_slot[FREE_WR]),
    .i_cpl_valid      (cpl_valid),
    .o_cpl_ready      (cpl_ready),
    .i_cpl            (cpl),
    .o_cpl_done_valid (cpl_done_valid),
    .o_cpl_done       (cpl_done)
  );

  assign o_m_awid = '0;
  assign o_m_awsize = 3'd4;
  assign o_m_awburst = 2'b01;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_CHAN-1:0] lease_wait_r;
  logic [NUM_CHAN-1:0] lease_own;

  always_ff @(posedge i_clk) lease_wait_r <= lease_ask & ~lease_grant & ~gcfg.chan_reset;

  assign lease_own = NUM_CHAN'(1) << (lease_bank >> 1);

  a_lease_grant_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lease_grant & ~lease_ask & ~gcfg.chan_reset) == '0)
  else $error("ilc_top: lease granted to a channel that did not ask");
  a_lease_ask_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lease_wait_r & ~lease_ask & ~gcfg.chan_reset) == '0)
  else $error("ilc_top: lease ask dropped before its grant");
  a_lease_own_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lease_on && $past(lease_on) && $stable(lease_bank) |-> ((lease_ask & ~$past(lease_ask) & lease_own) == '0))
  else $error("ilc_top: a channel asks for a lease of its own bank %0d", lease_bank);
  a_lease_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lease_on |=> (bank_use == '0))
  else $error("ilc_top: bank use shown with no bank leased");
`endif

endmodule
