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

  output logic                  o_irq
);

  localparam logic [31:0] ID_VALUE = 32'h494C_4301;
  localparam int IRQ_W = 2 * NUM_QUEUES;
  localparam int ERR_W = 2 * NUM_QUEUES + 1;
  localparam int ERR_MBX = 2 * NUM_QUEUES;
  localparam int MBX_SUM_W = 6;
  localparam logic [MBX_SUM_W-1:0] MBX_SUM_MAX = 6'd4;
  localparam logic [31:0] SIZE_MIN = 32'd2;
  localparam logic [31:0] SIZE_MAX = 32'd1024;
  localparam int NUM_GLOB = 11;
  localparam int NUM_QREG = 15;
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

  // Queue register index, offset bits [5:2]
  localparam int R_SQ_BASE = 0;
  localparam int R_SQ_SIZE = 1;
  localparam int R_SQ_TAIL = 2;
  localparam int R_SQ_HEAD = 3;
  localparam int R_CQ_BASE = 4;
  localparam int R_CQ_SIZE = 5;
  localparam int R_CQ_HEAD = 6;
  localparam int R_CQ_TAIL = 7;
  localparam int R_Q_CTRL = 8;
  localparam int R_Q_STATE = 9;
  localparam int R_WEIGHT = 10;
  localparam int R_OUT_LIMIT = 11;
  localparam int R_SHARED_CAP = 12;
  localparam int R_SOFT_CAP = 13;
  localparam int R_MBX_CAP = 14;

  typedef enum logic [1:0] {
    REG_NONE,
    REG_GLOB,
    REG_QUEUE,
    REG_TABLE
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

  // QUEUE REGISTERS
  queue_cfg_t            qcfg_r [NUM_QUEUES];
  queue_cfg_t            qcfg_nxt [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] q_start_r;
  logic [NUM_QUEUES-1:0] q_start_nxt;
  logic [NUM_QUEUES-1:0] q_abort_r;
  logic [NUM_QUEUES-1:0] q_abort_nxt;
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
    if (addr[15:6] == '0) begin
      if (int'(addr[5:2]) < NUM_GLOB) d.region = REG_GLOB;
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

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) begin
      m[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return m;
  endfunction

  function automatic logic [RSIZE_W-1:0] clamp_size(logic [31:0] value);
    if (value < SIZE_MIN) return RSIZE_W'(SIZE_MIN);
    if (value > SIZE_MAX) return RSIZE_W'(SIZE_MAX);
    return value[RSIZE_W-1:0];
  endfunction

  // Current value of a queue register as software reads it
  function automatic logic [31:0] queue_value(queue_cfg_t cfg, queue_stat_t stat, int index);
    case (index)
      R_SQ_BASE:    return {cfg.sq_base[31:5], 5'd0};
      R_SQ_SIZE:    return 32'(cfg.sq_size);
      R_SQ_TAIL:    return 32'(cfg.sq_tail);
      R_SQ_HEAD:    return 32'(stat.sq_head);
      R_CQ_BASE:    return {cfg.cq_base[31:5], 5'd0};
      R_CQ_SIZE:    return 32'(cfg.cq_size);
      R_CQ_HEAD:    return 32'(cfg.cq_head);
      R_CQ_TAIL:    return 32'(stat.cq_tail);
      R_Q_CTRL:     return 32'(cfg.enable);
      R_Q_STATE:    return 32'(stat.state);
      R_WEIGHT:     return 32'(cfg.weight);
      R_OUT_LIMIT:  return 32'(cfg.out_limit);
      R_SHARED_CAP: return 32'(cfg.shared_cap);
      R_SOFT_CAP:   return 32'(cfg.soft_cap);
      R_MBX_CAP:    return 32'(cfg.mbx_cap);
      default:      return '0;
    endcase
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
  assign rd_reg = ar_full_r && r_free && !(rdec_r.region == REG_TABLE && rdec_r.ucode);
  assign rd_ram_start = ar_full_r && r_free && rdec_r.region == REG_TABLE && rdec_r.ucode
                        && !rd_ram_r && !rmw_start && !rmw_r && !ucode_we_r;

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
    end else begin
      if (o_awready && i_awvalid) aw_full_r <= 1'b1;
      else if (wr_do) aw_full_r <= 1'b0;
      if (o_wready && i_wvalid) w_full_r <= 1'b1;
      else if (wr_do) w_full_r <= 1'b0;
      b_count_r <= b_count_r + B_CNT_W'(wr_do) - B_CNT_W'(b_take);
      if (rmw_start) rmw_r <= 1'b1;
      else if (wr_do) rmw_r <= 1'b0;

      if (o_arready && i_arvalid) ar_full_r <= 1'b1;
      else if (rd_reg || rd_ram_r) ar_full_r <= 1'b0;
      rd_ram_r <= rd_ram_start;
      if (rd_reg || rd_ram_r) rvalid_r <= 1'b1;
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
          default:       rd_value = '0;
        endcase
      end
      REG_QUEUE: rd_value = queue_value(qcfg_r[rdec_r.qidx], i_qstat[rdec_r.qidx], int'(rdec_r.index));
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
        default: ;
      endcase
    end

    // Hardware sets win over a clear in the same cycle
    irq_set = {i_fetch_halt | i_cq_halt, i_cpl_irq};
    err_set = ERR_W'({i_cq_halt, i_fetch_halt});
    err_set[ERR_MBX] = mbx_reject;
    irq_status_nxt = irq_status_nxt | irq_set;
    err_status_nxt = err_status_nxt | err_set;
  end

  // QUEUE REGISTER UPDATE
  always_comb begin
    logic [MBX_SUM_W-1:0] others;
    logic [31:0] value;
    logic [31:0] old;
    logic [2:0] mbx_value;
    logic base_ok;
    logic start;

    mbx_reject = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qcfg_nxt[q] = qcfg_r[q];
      q_start_nxt[q] = 1'b0;
      q_abort_nxt[q] = 1'b0;
      start = 1'b0;
      old = queue_value(qcfg_r[q], i_qstat[q], int'(wdec_r.index));
      value = merge(old, w_data_r, w_strb_r);
      mbx_value = w_strb_r[0] ? w_data_r[2:0] : qcfg_r[q].mbx_cap;
      base_ok = i_qstat[q].state == QS_DISABLED && !qcfg_r[q].enable;

      others = '0;
      for (int k = 0; k < NUM_QUEUES; k++) begin
        if (k != q) others = others + MBX_SUM_W'(qcfg_r[k].mbx_cap);
      end

      if (wr_do && wdec_r.region == REG_QUEUE && int'(wdec_r.qidx) == q) begin
        case (int'(wdec_r.index))
          R_SQ_BASE: if (base_ok) qcfg_nxt[q].sq_base = {value[31:5], 5'd0};
          R_SQ_SIZE: if (base_ok) qcfg_nxt[q].sq_size = clamp_size(value);
          R_CQ_BASE: if (base_ok) qcfg_nxt[q].cq_base = {value[31:5], 5'd0};
          R_CQ_SIZE: if (base_ok) qcfg_nxt[q].cq_size = clamp_size(value);
          R_SQ_TAIL: if (value < 32'(qcfg_r[q].sq_size)) qcfg_nxt[q].sq_tail = value[RING_W-1:0];
          R_CQ_HEAD: if (value < 32'(qcfg_r[q].cq_size)) qcfg_nxt[q].cq_head = value[RING_W-1:0];
          R_Q_CTRL: begin
            if (w_strb_r[0]) begin
              start = !qcfg_r[q].enable && w_data_r[0];
              qcfg_nxt[q].enable = w_data_r[0];
              q_abort_nxt[q] = w_data_r[1]
                               && (i_qstat[q].state == QS_ACTIVE || i_qstat[q].state == QS_HALTED);
            end
          end
          R_WEIGHT:     qcfg_nxt[q].weight = value[7:0];
          R_OUT_LIMIT:  qcfg_nxt[q].out_limit = value[6:0];
          R_SHARED_CAP: qcfg_nxt[q].shared_cap = value[5:0];
          R_SOFT_CAP:   qcfg_nxt[q].soft_cap = value[2:0];
          R_MBX_CAP: begin
            if (others + MBX_SUM_W'(mbx_value) > MBX_SUM_MAX) mbx_reject = 1'b1;
            else qcfg_nxt[q].mbx_cap = mbx_value;
          end
          default: ;
        endcase
      end

      // A start clears the doorbells; a disable from the job queue loses to it
      if (start) begin
        q_start_nxt[q] = 1'b1;
        qcfg_nxt[q].sq_tail = '0;
        qcfg_nxt[q].cq_head = '0;
      end else if (i_q_disable[q]) begin
        qcfg_nxt[q].enable = 1'b0;
      end
    end
  end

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
      q_start_r <= '0;
      q_abort_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        qcfg_r[q] <= '0;
        qcfg_r[q].sq_size <= RSIZE_W'(SIZE_MIN);
        qcfg_r[q].cq_size <= RSIZE_W'(SIZE_MIN);
        qcfg_r[q].weight <= 8'd1;
        qcfg_r[q].out_limit <= 7'd8;
        qcfg_r[q].shared_cap <= 6'd12;
        qcfg_r[q].soft_cap <= 3'd1;
      end
      ucode_we_r <= 1'b0;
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
      q_start_r <= q_start_nxt;
      q_abort_r <= q_abort_nxt;
      for (int q = 0; q < NUM_QUEUES; q++) qcfg_r[q] <= qcfg_nxt[q];
      ucode_we_r <= wr_do && wr_ucode;
    end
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
      o_qcfg[q] = qcfg_r[q];
      for (int p = 0; p < NUM_PTYPES; p++) o_mode[q][p] = mode_t'(mode_r[q][p]);
    end
    for (int p = 0; p < NUM_PTYPES; p++) begin
      for (int r = 0; r < RETRY_ROWS; r++) o_retry[p][r] = retry_r[p][r];
    end
    o_gcfg.die_timeout = die_timeout_r;
    o_gcfg.die_rcv_cap = die_rcv_cap_r;
    o_gcfg.chase_share = chase_share_r;
    o_gcfg.mbx_timeout = mbx_timeout_r;
    o_gcfg.chan_reset = chan_reset_r;
  end

  assign o_q_start = q_start_r;
  assign o_q_abort = q_abort_r;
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
  a_mbx_sum: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                              (32'(qcfg_r[0].mbx_cap) + 32'(qcfg_r[1].mbx_cap) + 32'(qcfg_r[2].mbx_cap)
                               + 32'(qcfg_r[3].mbx_cap) + 32'(qcfg_r[4].mbx_cap) + 32'(qcfg_r[5].mbx_cap)
                               + 32'(qcfg_r[6].mbx_cap) + 32'(qcfg_r[7].mbx_cap)) <= 32'(MBX_SUM_MAX))
    else $error("ilc_csr: mailbox caps add up past the limit");
  a_ram_one_use: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                  !(ucode_we_r && (rd_ram_start || rmw_start)) && !(rd_ram_start && rmw_start))
    else $error("ilc_csr: shadow port used twice");
  a_b_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n) b_count_r <= B_CNT_W'(B_DEPTH))
    else $error("ilc_csr: more write responses owed than held");
`endif

endmodule
