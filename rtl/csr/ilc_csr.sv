// AXI4-Lite register slave holding the block's configuration and status registers.
module ilc_csr
  import ilc_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // AXI4-LITE SLAVE
  input  logic                  i_awvalid,
  output logic                  o_awready,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [CSR_AW-1:0]     i_awaddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                  i_wvalid,
  output logic                  o_wready,
  input  logic [CSR_DW-1:0]     i_wdata,
  input  logic [CSR_DW/8-1:0]   i_wstrb,
  output logic                  o_bvalid,
  input  logic                  i_bready,
  output logic [1:0]            o_bresp,
  input  logic                  i_arvalid,
  output logic                  o_arready,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [CSR_AW-1:0]     i_araddr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                  o_rvalid,
  input  logic                  i_rready,
  output logic [CSR_DW-1:0]     o_rdata,
  output logic [1:0]            o_rresp,

  // CONFIGURATION OUT
  output queue_cfg_t            o_qcfg [NUM_QUEUES],
  output logic [NUM_QUEUES-1:0] o_q_start,
  output logic [NUM_QUEUES-1:0] o_q_abort,
  output mode_t                 o_mode [NUM_QUEUES][NUM_PTYPES],
  output retry_row_t            o_retry [NUM_PTYPES][RETRY_ROWS],
  output glob_cfg_t             o_gcfg,
  output ucode_entry_t          o_ucode_entry,
  output logic                  o_ucode_we,
  output logic [UADDR_W-1:0]    o_ucode_addr,
  output logic [31:0]           o_ucode_wdata,

  // STATUS IN
  input  queue_stat_t           i_qstat [NUM_QUEUES],
  input  logic [NUM_QUEUES-1:0] i_q_disable,
  input  logic [NUM_QUEUES-1:0] i_cpl_irq,
  input  logic [NUM_QUEUES-1:0] i_fetch_halt,
  input  logic [NUM_QUEUES-1:0] i_cq_halt,
  input  logic [NUM_CHAN-1:0]   i_chan_busy,
  input  logic [NUM_CHAN-1:0]   i_chan_rst_busy,

  // XOR REBUILD
  output logic [XSHARE_W-1:0]   o_xor_share,
  output logic [NUM_DIES-1:0]   o_xor_group [NUM_XOR_GROUPS],
  input  xor_status_t           i_xor_status,
  input  logic                  i_xor_count_valid,
  input  logic [QUEUE_W-1:0]    i_xor_count_queue,
  input  logic                  i_xor_count_ok,

  // MAILBOX WINDOW
  output logic                  o_mbx_reg_valid,
  output mbx_reg_t              o_mbx_reg,
  input  logic                  i_mbx_reg_rvalid,
  input  logic [CSR_DW-1:0]     i_mbx_reg_rdata,
  input  logic [NUM_MBX-1:0]    i_mbx_irq,

  output logic                  o_irq
);

  localparam logic [31:0] ID_VALUE = 32'h494C_4301;
  localparam int IRQ_W = 2 * NUM_QUEUES + NUM_MBX;
  localparam int ERR_W = 2 * NUM_QUEUES + 1;
  localparam int ERR_MBX = 2 * NUM_QUEUES;
  localparam int NUM_GLOB = 16;
  localparam int NUM_QREG = 16;
  localparam int B_DEPTH = 2;                         // write responses owed at most
  localparam int B_CNT_W = $clog2(B_DEPTH + 1);

  // Global register index, address bits [5:2]
  localparam int G_ID = 0;
  localparam int G_IRQ_STATUS = 1;
  localparam int G_IRQ_MASK = 2;
  localparam int G_ERR_STATUS = 3;
  localparam int G_DIE_TIMEOUT = 4;
  localparam int G_DIE_RCV_CAP = 5;
  localparam int G_CHASE_SHARE = 6;
  localparam int G_MBX_TIMEOUT = 7;
  localparam int G_CHAN_RESET = 8;
  localparam int G_UCODE_ENTRY = 9;
  localparam int G_CHAN_STATUS = 10;
  localparam int G_XOR_SHARE = 11;
  localparam int G_XOR_GROUP = 12;                    // four registers

  // XOR_STATUS and RSV_CAP are the registers at 0x0040 and 0x0044. XOR_COUNT is the last queue
  // register and is kept here, beside the status it counts.
  localparam int Q_XOR_COUNT = 15;
  localparam logic [XSHARE_W-1:0] XOR_SHARE_RESET = 5'd1;
  localparam logic [RSV_CAP_W-1:0] RSV_CAP_RESET = RSV_CAP_W'(8);

  typedef enum logic [2:0] {
    REG_NONE,
    REG_GLOB,
    REG_QUEUE,
    REG_TABLE,
    REG_MBX,
    REG_XSTAT,
    REG_RSV
  } region_e;

  typedef struct packed {
    region_e            region;
    logic               ucode;
    logic [3:0]         index;
    logic [QUEUE_W-1:0] qidx;
    logic               mode;
    logic               retry;
    logic [PTYPE_W-1:0] ptype;
    logic [ROWSEL_W-1:0] row;
    logic [UADDR_W-1:0] uaddr;
    logic [MBX_W-1:0]   mslot;
    logic [MBX_REG_W-1:2] mindex;
  } decode_t;

  // WRITE CHANNEL STATE
  logic                  aw_full_r;
  decode_t               wdec_r;
  logic                  w_full_r;
  logic [CSR_DW-1:0]     w_data_r;
  logic [CSR_DW/8-1:0]   w_strb_r;
  logic [B_CNT_W-1:0]    b_count_r;
  logic                  rmw_r;

  // READ CHANNEL STATE
  logic                  ar_full_r;
  decode_t               rdec_r;
  logic                  rd_ram_r;
  logic                  rvalid_r;
  logic [CSR_DW-1:0]     rdata_r;

  // MAILBOX WINDOW STATE
  logic                  mbx_wr;
  logic                  mbx_wr_pend;
  logic                  mbx_rd;
  logic                  mbx_wait_r;  // read forwarded, answer not yet in
  logic                  mbx_done;

  // GLOBAL REGISTERS
  logic [IRQ_W-1:0]      irq_status_r;
  logic [IRQ_W-1:0]      irq_status_nxt;
  logic [IRQ_W-1:0]      irq_mask_r;
  logic [IRQ_W-1:0]      irq_mask_nxt;
  logic [ERR_W-1:0]      err_status_r;
  logic [ERR_W-1:0]      err_status_nxt;
  logic [31:0]           die_timeout_r;
  logic [31:0]           die_timeout_nxt;
  logic [4:0]            die_rcv_cap_r;
  logic [4:0]            die_rcv_cap_nxt;
  logic [4:0]            chase_share_r;
  logic [4:0]            chase_share_nxt;
  logic [31:0]           mbx_timeout_r;
  logic [31:0]           mbx_timeout_nxt;
  logic [NUM_CHAN-1:0]   chan_reset_r;
  logic [NUM_CHAN-1:0]   chan_reset_nxt;
  ucode_entry_t          entry_r;
  ucode_entry_t          entry_nxt;
  logic                  irq_r;
  logic [XSHARE_W-1:0]   xor_share_r;
  logic [XSHARE_W-1:0]   xor_share_nxt;
  logic [RSV_CAP_W-1:0]  rsv_cap_r;
  logic [RSV_CAP_W-1:0]  rsv_cap_nxt;
  logic [NUM_DIES-1:0]   xor_group_r [NUM_XOR_GROUPS];
  logic [NUM_DIES-1:0]   xor_group_nxt [NUM_XOR_GROUPS];

  // XOR STATUS AND COUNTS
  xor_status_t           xor_status_r;
  logic                  xor_count_valid_r;
  logic [QUEUE_W-1:0]    xor_count_queue_r;
  logic                  xor_count_ok_r;
  logic [15:0]           xor_pass_r [NUM_QUEUES];
  logic [15:0]           xor_fail_r [NUM_QUEUES];

  // QUEUE REGISTERS
  logic                  queue_wr;
  logic [CSR_DW-1:0]     queue_rd_value;
  logic                  mbx_reject;

  // TABLES
  logic [MODE_W-1:0]     mode_r [NUM_QUEUES][NUM_PTYPES];
  retry_row_t            retry_r [NUM_PTYPES][RETRY_ROWS];

  // MICROCODE SHADOW
  logic                  ucode_we_r;
  logic [UADDR_W-1:0]    ucode_addr_r;
  logic [31:0]           ucode_wdata_r;
  logic                  ram_en;
  logic                  ram_we;
  logic [UADDR_W-1:0]    ram_addr;
  logic [31:0]           ram_wdata;
  logic [31:0]           ram_rdata;
  logic [UCODE_DEPTH-1:0] written_r;  // shadow word written since reset
  logic                  word_ok_r;
  logic [31:0]           shadow;

  // WRITE DECODE
  logic                  wr_pend;
  logic                  b_free;
  logic                  b_take;
  logic                  wr_do;
  logic                  wr_ucode;
  logic                  rmw_start;
  logic [31:0]           wr_value;
  logic                  r_free;
  logic                  rd_reg;
  logic                  rd_ram_start;
  logic [CSR_DW-1:0]     rd_value;

  function automatic decode_t decode(logic [CSR_AW-1:2] addr);
    decode_t d;
    d = '0;
    d.region = REG_NONE;
    d.index = addr[5:2];
    d.qidx = {addr[9], addr[7:6]};
    d.ptype = addr[3:2];
    d.row = addr[5:2];
    d.uaddr = addr[8:2];
    d.mslot = addr[14:13];
    d.mindex = addr[12:2];
    if (addr[15]) begin
      d.region = REG_MBX;
    end else if (addr[15:6] == '0) begin
      if (int'(addr[5:2]) < NUM_GLOB) d.region = REG_GLOB;
    end else if (addr[15:2] == 14'h0010) begin
      d.region = REG_XSTAT;
    end else if (addr[15:2] == 14'h0011) begin
      d.region = REG_RSV;
    end else if (addr[15:10] == '0 && (addr[9:8] == 2'b01 || addr[9:8] == 2'b10)) begin
      if (int'(addr[5:2]) < NUM_QREG) d.region = REG_QUEUE;
    end else if (addr[15:7] == 9'h008) begin
      // Mode table, 0x0400 + 0x10 q + 4 p
      d.region = REG_TABLE;
      d.mode = 1'b1;
      d.qidx = addr[6:4];
    end else if (addr[15:8] == 8'h06) begin
      // Retry table, 0x0600 + 0x40 p + 4 r
      d.region = REG_TABLE;
      d.retry = 1'b1;
      d.ptype = addr[7:6];
    end else if (addr[15:9] == 7'h04) begin
      d.region = REG_TABLE;
      d.ucode = 1'b1;
    end
    return d;
  endfunction

  function automatic logic [31:0] xor_status_word(xor_status_t status);
    logic [31:0] word;
    word = '0;
    word[0] = status.busy;
    word[3:1] = status.queue;
    word[8:4] = status.gdie;
    word[15:12] = status.num;
    word[19:16] = status.last;
    return word;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) begin
      m[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return m;
  endfunction

  // AXI HANDSHAKES
  // Readies are gated by the reset so that nothing is accepted while it is low.
  assign o_awready = i_rst_n && !aw_full_r;
  assign o_wready = i_rst_n && !w_full_r;
  assign o_arready = i_rst_n && !ar_full_r;
  assign o_bvalid = i_rst_n && (b_count_r != '0);
  assign o_bresp = 2'b00;
  assign o_rvalid = i_rst_n && rvalid_r;
  assign o_rdata = rdata_r;
  assign o_rresp = 2'b00;

  // WRITE SEQUENCING
  // Up to two responses can be owed, so a write never waits for i_bready in
  // its own cycle and the B handshake stays off the register enables. A
  // microcode write with a partial strobe reads the shadow first. It starts
  // only when a response can be owed, so the second cycle always completes.
  assign wr_pend = aw_full_r && w_full_r;
  assign b_free = b_count_r < B_CNT_W'(B_DEPTH);
  assign b_take = (b_count_r != '0) && i_bready;
  assign wr_ucode = wdec_r.region == REG_TABLE && wdec_r.ucode;
  assign rmw_start = wr_pend && wr_ucode && w_strb_r != 4'hF && !rmw_r && b_free && !ucode_we_r;
  assign wr_do = wr_pend && b_free && (!wr_ucode || w_strb_r == 4'hF || rmw_r);

  // The store reads as zero after reset; words not written since then are
  // masked rather than cleared, because the RAM has no reset.
  assign shadow = word_ok_r ? ram_rdata : '0;

  always_comb begin
    wr_value = w_data_r;
    if (rmw_r) wr_value = merge(shadow, w_data_r, w_strb_r);
  end

  // READ SEQUENCING
  assign r_free = !rvalid_r || i_rready;
  assign rd_reg = ar_full_r && r_free && rdec_r.region != REG_MBX
                  && !(rdec_r.region == REG_TABLE && rdec_r.ucode);
  assign rd_ram_start = ar_full_r && r_free && rdec_r.region == REG_TABLE && rdec_r.ucode
                        && !rd_ram_r && !rmw_start && !rmw_r && !ucode_we_r;

  // MAILBOX WINDOW
  // A write goes out in the cycle the csr performs it, because the mailbox
  // timeout rule counts from the handshakes, and a read gives way to it. The
  // read keeps the AR slot until its answer arrives, and R is free for that
  // answer because nothing else can fill it in the meantime.
  // The address mux is steered by flops alone, so a read also gives way to
  // a mailbox write that waits for B or has a partial strobe.
  assign mbx_wr_pend = wr_pend && wdec_r.region == REG_MBX;
  assign mbx_wr = wr_do && mbx_wr_pend && w_strb_r == 4'hF;
  assign mbx_rd = ar_full_r && r_free && rdec_r.region == REG_MBX && !mbx_wait_r && !mbx_wr_pend;
  assign mbx_done = mbx_wait_r && i_mbx_reg_rvalid;

  assign o_mbx_reg_valid = i_rst_n && (mbx_wr || mbx_rd);

  always_comb begin
    o_mbx_reg.we = mbx_wr;
    o_mbx_reg.wdata = w_data_r;
    o_mbx_reg.mslot = mbx_wr_pend ? wdec_r.mslot : rdec_r.mslot;
    o_mbx_reg.index = mbx_wr_pend ? wdec_r.mindex : rdec_r.mindex;
  end

  // SHADOW PORT
  // The shadow is written one cycle after the write, from the registers that
  // also broadcast the word, which keeps the write decision off the 4,096
  // shadow flops. Shadow reads wait for that cycle, so they see the word.
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = rdec_r.uaddr;
    ram_wdata = ucode_wdata_r;
    if (ucode_we_r) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = ucode_addr_r;
    end else if (rmw_start) begin
      ram_en = 1'b1;
      ram_addr = wdec_r.uaddr;
    end else if (rd_ram_start) begin
      ram_en = 1'b1;
    end
  end

  ilc_ram_1p #(
    .WIDTH (32),
    .DEPTH (UCODE_DEPTH)
  ) u_shadow (
    .i_clk   (i_clk),
    .i_en    (ram_en),
    .i_we    (ram_we),
    .i_addr  (ram_addr),
    .i_wdata (ram_wdata),
    .o_rdata (ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (ram_en && ram_we) begin
      written_r[ram_addr] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_en && !ram_we) word_ok_r <= written_r[ram_addr];
  end

  // CHANNEL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r <= 1'b0;
      b_count_r <= '0;
      rmw_r <= 1'b0;
      ar_full_r <= 1'b0;
      rd_ram_r <= 1'b0;
      rvalid_r <= 1'b0;
      mbx_wait_r <= 1'b0;
    end else begin
      if (o_awready && i_awvalid) aw_full_r <= 1'b1;
      else if (wr_do) aw_full_r <= 1'b0;
      if (o_wready && i_wvalid) w_full_r <= 1'b1;
      else if (wr_do) w_full_r <= 1'b0;
      b_count_r <= b_count_r + B_CNT_W'(wr_do) - B_CNT_W'(b_take);
      if (rmw_start) rmw_r <= 1'b1;
      else if (wr_do) rmw_r <= 1'b0;

      if (o_arready && i_arvalid) ar_full_r <= 1'b1;
      else if (rd_reg || rd_ram_r || mbx_done) ar_full_r <= 1'b0;
      rd_ram_r <= rd_ram_start;
      if (mbx_rd) mbx_wait_r <= 1'b1;
      else if (mbx_done) mbx_wait_r <= 1'b0;
      if (rd_reg || rd_ram_r || mbx_done) rvalid_r <= 1'b1;
      else if (i_rready) rvalid_r <= 1'b0;
    end
  end

  // Payload registers need no reset; their valid flags guard them. Addresses
  // are decoded as they are taken, so the register updates start from flops.
  always_ff @(posedge i_clk) begin
    if (o_awready && i_awvalid) wdec_r <= decode(i_awaddr[CSR_AW-1:2]);
    if (o_wready && i_wvalid) begin
      w_data_r <= i_wdata;
      w_strb_r <= i_wstrb;
    end
    if (o_arready && i_arvalid) rdec_r <= decode(i_araddr[CSR_AW-1:2]);
    if (rd_reg) rdata_r <= rd_value;
    else if (rd_ram_r) rdata_r <= shadow;
    else if (mbx_done) rdata_r <= i_mbx_reg_rdata;
  end

  // READ MUX
  always_comb begin
    rd_value = '0;
    case (rdec_r.region)
      REG_GLOB: begin
        case (int'(rdec_r.index))
          G_ID:          rd_value = ID_VALUE;
          G_IRQ_STATUS:  rd_value = 32'(irq_status_r);
          G_IRQ_MASK:    rd_value = 32'(irq_mask_r);
          G_ERR_STATUS:  rd_value = 32'(err_status_r);
          G_DIE_TIMEOUT: rd_value = die_timeout_r;
          G_DIE_RCV_CAP: rd_value = 32'(die_rcv_cap_r);
          G_CHASE_SHARE: rd_value = 32'(chase_share_r);
          G_MBX_TIMEOUT: rd_value = mbx_timeout_r;
          G_CHAN_RESET:  rd_value = 32'(chan_reset_r);
          G_UCODE_ENTRY: rd_value = {1'b0, entry_r.reset, 1'b0, entry_r.set_offset,
                                     1'b0, entry_r.dout, 1'b0, entry_r.read};
          G_CHAN_STATUS: rd_value = {20'd0, i_chan_rst_busy, 4'd0, i_chan_busy};
          G_XOR_SHARE:   rd_value = 32'(xor_share_r);
          default: begin
            if (int'(rdec_r.index) >= G_XOR_GROUP) begin
              rd_value = 32'(xor_group_r[rdec_r.index[1:0]]);
            end
          end
        endcase
      end
      REG_XSTAT: rd_value = xor_status_word(xor_status_r);
      REG_RSV: rd_value = 32'(rsv_cap_r);
      REG_QUEUE: begin
        if (int'(rdec_r.index) == Q_XOR_COUNT) rd_value = {xor_fail_r[rdec_r.qidx], xor_pass_r[rdec_r.qidx]};
        else rd_value = queue_rd_value;
      end
      REG_TABLE: begin
        if (rdec_r.mode) rd_value = 32'(mode_r[rdec_r.qidx][rdec_r.ptype]);
        else if (rdec_r.retry) rd_value = retry_r[rdec_r.ptype][rdec_r.row];
      end
      REG_NONE: rd_value = '0;
      default: rd_value = '0;
    endcase
  end

  // GLOBAL REGISTER UPDATE
  always_comb begin
    logic glob_wr;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] value;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [IRQ_W-1:0] irq_set;
    logic [ERR_W-1:0] err_set;

    glob_wr = wr_do && wdec_r.region == REG_GLOB;
    value = '0;
    irq_status_nxt = irq_status_r;
    irq_mask_nxt = irq_mask_r;
    err_status_nxt = err_status_r;
    die_timeout_nxt = die_timeout_r;
    die_rcv_cap_nxt = die_rcv_cap_r;
    chase_share_nxt = chase_share_r;
    mbx_timeout_nxt = mbx_timeout_r;
    chan_reset_nxt = chan_reset_r;
    entry_nxt = entry_r;
    xor_share_nxt = xor_share_r;
    xor_group_nxt = xor_group_r;
    rsv_cap_nxt = rsv_cap_r;

    if (glob_wr) begin
      case (int'(wdec_r.index))
        G_IRQ_STATUS: irq_status_nxt = irq_status_r & ~IRQ_W'(merge('0, w_data_r, w_strb_r));
        G_IRQ_MASK: begin
          value = merge(32'(irq_mask_r), w_data_r, w_strb_r);
          irq_mask_nxt = value[IRQ_W-1:0];
        end
        G_ERR_STATUS: err_status_nxt = err_status_r & ~ERR_W'(merge('0, w_data_r, w_strb_r));
        G_DIE_TIMEOUT: die_timeout_nxt = merge(die_timeout_r, w_data_r, w_strb_r);
        G_DIE_RCV_CAP: begin
          value = merge(32'(die_rcv_cap_r), w_data_r, w_strb_r);
          die_rcv_cap_nxt = value[4:0];
        end
        G_CHASE_SHARE: begin
          value = merge(32'(chase_share_r), w_data_r, w_strb_r);
          chase_share_nxt = value[4:0];
        end
        G_MBX_TIMEOUT: mbx_timeout_nxt = merge(mbx_timeout_r, w_data_r, w_strb_r);
        G_CHAN_RESET: begin
          value = merge(32'(chan_reset_r), w_data_r, w_strb_r);
          chan_reset_nxt = value[NUM_CHAN-1:0];
        end
        G_UCODE_ENTRY: begin
          value = merge({1'b0, entry_r.reset, 1'b0, entry_r.set_offset,
                         1'b0, entry_r.dout, 1'b0, entry_r.read}, w_data_r, w_strb_r);
          entry_nxt.read = value[6:0];
          entry_nxt.dout = value[14:8];
          entry_nxt.set_offset = value[22:16];
          entry_nxt.reset = value[30:24];
        end
        G_XOR_SHARE: begin
          value = merge(32'(xor_share_r), w_data_r, w_strb_r);
          xor_share_nxt = value[XSHARE_W-1:0];
        end
        default: begin
          if (int'(wdec_r.index) >= G_XOR_GROUP) begin
            xor_group_nxt[wdec_r.index[1:0]] = merge(xor_group_r[wdec_r.index[1:0]], w_data_r, w_strb_r);
          end
        end
      endcase
    end

    // The stored cap always leaves a reserved slot to the other queues
    if (wr_do && wdec_r.region == REG_RSV) begin
      value = merge(32'(rsv_cap_r), w_data_r, w_strb_r);
      if (value[RSV_CAP_W-1:0] == '0) rsv_cap_nxt = RSV_CAP_W'(1);
      else if (value[RSV_CAP_W-1:0] > RSV_CAP_W'(RSV_CAP_MAX)) rsv_cap_nxt = RSV_CAP_W'(RSV_CAP_MAX);
      else rsv_cap_nxt = value[RSV_CAP_W-1:0];
    end

    // Hardware sets win over a clear in the same cycle
    irq_set = {i_mbx_irq, i_fetch_halt | i_cq_halt, i_cpl_irq};
    err_set = ERR_W'({i_cq_halt, i_fetch_halt});
    err_set[ERR_MBX] = mbx_reject;
    irq_status_nxt = irq_status_nxt | irq_set;
    err_status_nxt = err_status_nxt | err_set;
  end

  // QUEUE REGISTERS
  assign queue_wr = wr_do && wdec_r.region == REG_QUEUE;

  ilc_csr_queue u_queue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_wr         (queue_wr),
    .i_wr_queue   (wdec_r.qidx),
    .i_wr_index   (wdec_r.index),
    .i_wdata      (w_data_r),
    .i_wstrb      (w_strb_r),
    .i_rd_queue   (rdec_r.qidx),
    .i_rd_index   (rdec_r.index),
    .o_rd_value   (queue_rd_value),
    .i_qstat      (i_qstat),
    .i_q_disable  (i_q_disable),
    .o_qcfg       (o_qcfg),
    .o_q_start    (o_q_start),
    .o_q_abort    (o_q_abort),
    .o_mbx_reject (mbx_reject)
  );

  // REGISTER FILE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_mask_r <= '0;
      err_status_r <= '0;
      die_timeout_r <= 32'h000F_FFFF;
      die_rcv_cap_r <= 5'd8;
      chase_share_r <= 5'd4;
      mbx_timeout_r <= 32'h0010_0000;
      chan_reset_r <= '0;
      entry_r <= '0;
      irq_r <= 1'b0;
      ucode_we_r <= 1'b0;
      xor_share_r <= XOR_SHARE_RESET;
      rsv_cap_r <= RSV_CAP_RESET;
      for (int k = 0; k < NUM_XOR_GROUPS; k++) xor_group_r[k] <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_mask_r <= irq_mask_nxt;
      err_status_r <= err_status_nxt;
      die_timeout_r <= die_timeout_nxt;
      die_rcv_cap_r <= die_rcv_cap_nxt;
      chase_share_r <= chase_share_nxt;
      mbx_timeout_r <= mbx_timeout_nxt;
      chan_reset_r <= chan_reset_nxt;
      entry_r <= entry_nxt;
      irq_r <= |(irq_status_nxt & irq_mask_nxt);
      ucode_we_r <= wr_do && wr_ucode;
      xor_share_r <= xor_share_nxt;
      rsv_cap_r <= rsv_cap_nxt;
      xor_group_r <= xor_group_nxt;
    end
  end

  // XOR STATUS AND COUNTS
  // The rebuild's status and count pulses are registered where they enter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xor_status_r <= '0;
      xor_count_valid_r <= 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        xor_pass_r[q] <= '0;
        xor_fail_r[q] <= '0;
      end
    end else begin
      xor_status_r <= i_xor_status;
      xor_count_valid_r <= i_xor_count_valid;
      if (xor_count_valid_r) begin
        if (xor_count_ok_r) xor_pass_r[xor_count_queue_r] <= xor_pass_r[xor_count_queue_r] + 16'd1;
        else xor_fail_r[xor_count_queue_r] <= xor_fail_r[xor_count_queue_r] + 16'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    xor_count_queue_r <= i_xor_count_queue;
    xor_count_ok_r <= i_xor_count_ok;
  end

  always_ff @(posedge i_clk) begin
    if (wr_do && wr_ucode) begin
      ucode_addr_r <= wdec_r.uaddr;
      ucode_wdata_r <= wr_value;
    end
  end

  // TABLE STORAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int p = 0; p < NUM_PTYPES; p++) mode_r[q][p] <= '0;
      end
      for (int p = 0; p < NUM_PTYPES; p++) begin
        for (int r = 0; r < RETRY_ROWS; r++) retry_r[p][r] <= '0;
      end
    end else if (wr_do && wdec_r.region == REG_TABLE) begin
      if (wdec_r.mode) begin
        mode_r[wdec_r.qidx][wdec_r.ptype] <=
          MODE_W'(merge(32'(mode_r[wdec_r.qidx][wdec_r.ptype]), w_data_r, w_strb_r));
      end else if (wdec_r.retry) begin
        retry_r[wdec_r.ptype][wdec_r.row] <= merge(retry_r[wdec_r.ptype][wdec_r.row], w_data_r, w_strb_r);
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int p = 0; p < NUM_PTYPES; p++) o_mode[q][p] = mode_t'(mode_r[q][p]);
    end
    for (int p = 0; p < NUM_PTYPES; p++) begin
      for (int r = 0; r < RETRY_ROWS; r++) o_retry[p][r] = retry_r[p][r];
    end
    o_gcfg.die_timeout = die_timeout_r;
    o_gcfg.die_rcv_cap = die_rcv_cap_r;
    o_gcfg.rsv_cap = rsv_cap_r;
    o_gcfg.chase_share = chase_share_r;
    o_gcfg.mbx_timeout = mbx_timeout_r;
    o_gcfg.chan_reset = chan_reset_r;
  end

  assign o_xor_share = xor_share_r;
  assign o_xor_group = xor_group_r;
  assign o_ucode_entry = entry_r;
  assign o_ucode_we = ucode_we_r;
  assign o_ucode_addr = ucode_addr_r;
  assign o_ucode_wdata = ucode_wdata_r;
  assign o_irq = i_rst_n && irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_b_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                               o_bvalid && !i_bready |=> o_bvalid)
    else $error("ilc_csr: B dropped before its handshake");
  a_r_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                               o_rvalid && !i_rready |=> o_rvalid && $stable(o_rdata))
    else $error("ilc_csr: R changed before its handshake");
  a_reset_quiet: assert property (@(posedge i_clk)
                                  !i_rst_n |-> !(o_awready || o_wready || o_arready || o_bvalid
                                                 || o_rvalid || o_irq))
    else $error("ilc_csr: handshake active in reset");
  a_ram_one_use: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                  !(ucode_we_r && (rd_ram_start || rmw_start)) && !(rd_ram_start && rmw_start))
    else $error("ilc_csr: shadow port used twice");
  a_b_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n) b_count_r <= B_CNT_W'(B_DEPTH))
    else $error("ilc_csr: more write responses owed than held");
  a_mbx_one: assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mbx_wr && mbx_rd))
    else $error("ilc_csr: mailbox read and write forwarded in one cycle");
  a_mbx_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                 mbx_rd |-> ##3 i_mbx_reg_rvalid)
    else $error("ilc_csr: mailbox read not answered three cycles later");
  a_mbx_early: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                mbx_done |-> $past(mbx_rd, 3))
    else $error("ilc_csr: mailbox answer before its second cycle");
  a_mbx_wait: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                               mbx_wait_r |-> ar_full_r && rdec_r.region == REG_MBX && !rvalid_r)
    else $error("ilc_csr: mailbox read waits without its request or with R taken");
`endif

endmodule
