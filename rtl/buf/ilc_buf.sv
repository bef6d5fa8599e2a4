// Sector buffer: slot banks, allocators, slot table, syndrome, metadata and soft stores.
module ilc_buf
  import ilc_pkg::*;
#(
  parameter int NUM_FREE = 6,
  parameter int NUM_WP = 5
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic [NUM_CHAN-1:0]               i_chan_rst,
  input  logic [NUM_QUEUES-1:0]             i_q_aborting,
  input  logic [NUM_QUEUES-1:0][5:0]        i_shared_cap,
  input  logic [4:0]                        i_die_rcv_cap,
  input  logic [RSV_CAP_W-1:0]              i_rsv_cap,
  input  logic [NUM_CHAN-1:0]               i_alloc_req,
  input  sect_ctx_t                         i_alloc_ctx [NUM_CHAN],
  output logic [NUM_CHAN-1:0]               o_alloc_ack,
  output logic [NUM_CHAN-1:0]               o_alloc_ok,
  output logic [SLOT_W-1:0]                 o_alloc_slot [NUM_CHAN],
  input  logic [NUM_FREE-1:0]               i_free_valid,
  input  logic [SLOT_W-1:0]                 i_free_slot [NUM_FREE],
  input  logic                              i_rcvmark_valid,
  input  logic [SLOT_W-1:0]                 i_rcvmark_slot,
  output sect_ctx_t                         o_slot_ctx [NUM_SLOTS],
  output logic [NUM_SLOTS-1:0]              o_slot_busy,
  output logic [NUM_DIES-1:0][NUM_QUEUES-1:0] o_park_wait,
  input  logic                              i_park_end,
  input  logic [GDIE_W+QUEUE_W-1:0]         i_park_end_dq,
  input  stream_t                           i_strm [NUM_CHAN],
  input  xor_tag_t                          i_strm_xor [NUM_CHAN],
  input  logic [NUM_CHAN-1:0]               i_snap_valid,
  output logic [NUM_CHAN-1:0]               o_snap_ready,
  input  logic [SLOT_W-1:0]                 i_snap_slot [NUM_CHAN],
  input  logic [SYND_BITS-1:0]              i_snap_synd [NUM_CHAN],
  input  logic                              i_sread_valid,
  output logic                              o_sread_ready,
  input  logic [SLOT_W-1:0]                 i_sread_slot,
  output logic                              o_sread_rvalid,
  output logic [SYND_BITS-1:0]              o_sread_data,
  input  logic                              i_sread2_valid,
  output logic                              o_sread2_ready,
  input  logic [SLOT_W-1:0]                 i_sread2_slot,
  output logic                              o_sread2_rvalid,
  output logic [SYND_BITS-1:0]              o_sread2_data,
  input  logic [NUM_CHAN-1:0]               i_meta_valid,
  output logic [NUM_CHAN-1:0]               o_meta_ready,
  input  meta_wr_t                          i_meta [NUM_CHAN],
  input  logic                              i_mread_valid,
  input  logic [SLOT_W-1:0]                 i_mread_slot,
  output logic                              o_mread_rvalid,
  output meta_t                             o_mread_data,
  input  logic [NUM_WP-1:0]                 i_wp_valid,
  output logic [NUM_WP-1:0]                 o_wp_ready,
  input  word_req_t                         i_wp_req [NUM_WP],
  output logic [NUM_WP-1:0]                 o_wp_rvalid,
  output logic [AXI_DW-1:0]                 o_wp_rdata [NUM_WP],
  input  logic [NUM_QUEUES-1:0]             i_ss_req,
  input  logic [CHAN_W-1:0]                 i_ss_chan [NUM_QUEUES],
  input  logic [NUM_QUEUES-1:0][2:0]        i_soft_cap,
  output logic                              o_ss_grant,
  output logic [QUEUE_W-1:0]                o_ss_grant_q,
  output logic [SOFT_W-1:0]                 o_ss_grant_slot,
  input  logic                              i_ss_free_valid,
  input  logic [SOFT_W-1:0]                 i_ss_free_slot,
  input  logic [NUM_CHAN-1:0]               i_sp_valid,
  output logic [NUM_CHAN-1:0]               o_sp_ready,
  input  soft_req_t                         i_sp_req [NUM_CHAN],
  output logic [NUM_CHAN-1:0]               o_sp_rvalid,
  output logic [SOFT_WORD_BITS-1:0]         o_sp_rdata [NUM_CHAN],
  input  logic                              i_cr_valid,
  output logic                              o_cr_ready,
  input  soft_req_t                         i_cr_req,
  output logic                              o_cr_rvalid,
  output logic [SOFT_WORD_BITS-1:0]         o_cr_rdata
);

  localparam int BANK_ADDR_W = $clog2(SLOTS_PER_BANK * SLOT_WORDS);
  localparam int FILL_DEPTH = 4;

  // ALLOCATOR AND SLOT TABLE
  ilc_buf_alloc #(
    .NUM_FREE (NUM_FREE)
  ) u_alloc (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_shared_cap    (i_shared_cap),
    .i_die_rcv_cap   (i_die_rcv_cap),
    .i_rsv_cap       (i_rsv_cap),
    .i_q_aborting    (i_q_aborting),
    .i_chan_rst      (i_chan_rst),
    .i_alloc_req     (i_alloc_req),
    .i_alloc_ctx     (i_alloc_ctx),
    .o_alloc_ack     (o_alloc_ack),
    .o_alloc_ok      (o_alloc_ok),
    .o_alloc_slot    (o_alloc_slot),
    .i_free_valid    (i_free_valid),
    .i_free_slot     (i_free_slot),
    .i_rcvmark_valid (i_rcvmark_valid),
    .i_rcvmark_slot  (i_rcvmark_slot),
    .o_slot_ctx      (o_slot_ctx),
    .o_slot_busy     (o_slot_busy),
    .o_park_wait     (o_park_wait),
    .i_park_end      (i_park_end),
    .i_park_end_dq   (i_park_end_dq)
  );

  // FILL PORTS
  // A channel reset drops the channel's partial word and queued words.
  logic [NUM_CHAN-1:0]    fill_valid;
  logic [NUM_CHAN-1:0]    fill_ready;
  logic [BANK_W-1:0]      fill_bank [NUM_CHAN];
  logic [BANK_ADDR_W-1:0] fill_addr [NUM_CHAN];
  logic [AXI_DW-1:0]      fill_data [NUM_CHAN];
  logic [NUM_CHAN-1:0]    fill_xor;

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_fill
    logic fill_rst_n;

    assign fill_rst_n = i_rst_n && !i_chan_rst[c];

    ilc_buf_fill #(
      .DEPTH (FILL_DEPTH)
    ) u_fill (
      .i_clk   (i_clk),
      .i_rst_n (fill_rst_n),
      .i_strm     (i_strm[c]),
      .i_strm_xor (i_strm_xor[c]),
      .o_valid (fill_valid[c]),
      .i_ready (fill_ready[c]),
      .o_bank  (fill_bank[c]),
      .o_addr  (fill_addr[c]),
      .o_data  (fill_data[c]),
      .o_xor   (fill_xor[c])
    );
  end

  // SLOT BANKS
  ilc_buf_banks #(
    .NUM_WP (NUM_WP)
  ) u_banks (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_fill_valid (fill_valid),
    .o_fill_ready (fill_ready),
    .i_fill_bank  (fill_bank),
    .i_fill_addr  (fill_addr),
    .i_fill_data  (fill_data),
    .i_fill_xor   (fill_xor),
    .i_wp_valid   (i_wp_valid),
    .o_wp_ready   (o_wp_ready),
    .i_wp_req     (i_wp_req),
    .o_wp_rvalid  (o_wp_rvalid),
    .o_wp_rdata   (o_wp_rdata)
  );

  // SYNDROME AND METADATA STORES
  ilc_buf_stores u_stores (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_snap_valid   (i_snap_valid),
    .o_snap_ready   (o_snap_ready),
    .i_snap_slot    (i_snap_slot),
    .i_snap_synd    (i_snap_synd),
    .i_sread_valid  (i_sread_valid),
    .o_sread_ready  (o_sread_ready),
    .i_sread_slot   (i_sread_slot),
    .o_sread_rvalid (o_sread_rvalid),
    .o_sread_data   (o_sread_data),
    .i_sread2_valid  (i_sread2_valid),
    .o_sread2_ready  (o_sread2_ready),
    .i_sread2_slot   (i_sread2_slot),
    .o_sread2_rvalid (o_sread2_rvalid),
    .o_sread2_data   (o_sread2_data),
    .i_meta_valid   (i_meta_valid),
    .o_meta_ready   (o_meta_ready),
    .i_meta         (i_meta),
    .i_mread_valid  (i_mread_valid),
    .i_mread_slot   (i_mread_slot),
    .o_mread_rvalid (o_mread_rvalid),
    .o_mread_data   (o_mread_data)
  );

  // SOFT SLOTS
  ilc_buf_soft_alloc u_soft_alloc (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_ss_req        (i_ss_req),
    .i_ss_chan       (i_ss_chan),
    .i_soft_cap      (i_soft_cap),
    .o_ss_grant      (o_ss_grant),
    .o_ss_grant_q    (o_ss_grant_q),
    .o_ss_grant_slot (o_ss_grant_slot),
    .i_ss_free_valid (i_ss_free_valid),
    .i_ss_free_slot  (i_ss_free_slot)
  );

  // SOFT STORE
  ilc_buf_soft u_soft (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_sp_valid  (i_sp_valid),
    .o_sp_ready  (o_sp_ready),
    .i_sp_req    (i_sp_req),
    .o_sp_rvalid (o_sp_rvalid),
    .o_sp_rdata  (o_sp_rdata),
    .i_cr_valid  (i_cr_valid),
    .o_cr_ready  (o_cr_ready),
    .i_cr_req    (i_cr_req),
    .o_cr_rvalid (o_cr_rvalid),
    .o_cr_rdata  (o_cr_rdata)
  );

endmodule
