// Unit testbench of the register slave against a register model written from the register map.
`timescale 1ns / 1ps
module tb_csr;
  import ilc_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int RSV_CAP_LIMIT = 11;  // largest stored RSV_CAP

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                  awvalid;
  logic                  awready;
  logic [15:0]           awaddr;
  logic                  wvalid;
  logic                  wready;
  logic [31:0]           wdata;
  logic [3:0]            wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [15:0]           araddr;
  logic                  rvalid;
  logic                  rready;
  logic [31:0]           rdata;
  logic [1:0]            rresp;
  queue_cfg_t            qcfg [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] q_start;
  logic [NUM_QUEUES-1:0] q_abort;
  mode_t                 mode_tab [NUM_QUEUES][NUM_PTYPES];
  retry_row_t            retry_tab [NUM_PTYPES][RETRY_ROWS];
  glob_cfg_t             gcfg;
  ucode_entry_t          uentry;
  logic                  ucode_we;
  logic [UADDR_W-1:0]    ucode_addr;
  logic [31:0]           ucode_wdata;
  queue_stat_t           qstat [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] q_disable;
  logic [NUM_QUEUES-1:0] cpl_irq;
  logic [NUM_QUEUES-1:0] fetch_halt;
  logic [NUM_QUEUES-1:0] cq_halt;
  logic [NUM_CHAN-1:0]   chan_busy;
  logic [NUM_CHAN-1:0]   chan_rst_busy;
  logic                  mbx_reg_valid;
  mbx_reg_t              mbx_reg;
  logic                  mbx_reg_rvalid;
  logic [31:0]           mbx_reg_rdata;
  logic [NUM_MBX-1:0]    mbx_irq;
  logic                  irq;
  logic [XSHARE_W-1:0]   xor_share;
  logic [NUM_DIES-1:0]   xor_group [NUM_XOR_GROUPS];
  xor_status_t           xor_status;
  logic                  xor_count_valid;
  logic [QUEUE_W-1:0]    xor_count_queue;
  logic                  xor_count_ok;

  ilc_csr u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_awvalid       (awvalid),
    .o_awready       (awready),
    .i_awaddr        (awaddr),
    .i_wvalid        (wvalid),
    .o_wready        (wready),
    .i_wdata         (wdata),
    .i_wstrb         (wstrb),
    .o_bvalid        (bvalid),
    .i_bready        (bready),
    .o_bresp         (bresp),
    .i_arvalid       (arvalid),
    .o_arready       (arready),
    .i_araddr        (araddr),
    .o_rvalid        (rvalid),
    .i_rready        (rready),
    .o_rdata         (rdata),
    .o_rresp         (rresp),
    .o_qcfg          (qcfg),
    .o_q_start       (q_start),
    .o_q_abort       (q_abort),
    .o_mode          (mode_tab),
    .o_retry         (retry_tab),
    .o_gcfg          (gcfg),
    .o_ucode_entry   (uentry),
    .o_ucode_we      (ucode_we),
    .o_ucode_addr    (ucode_addr),
    .o_ucode_wdata   (ucode_wdata),
    .i_qstat         (qstat),
    .i_q_disable     (q_disable),
    .i_cpl_irq       (cpl_irq),
    .i_fetch_halt    (fetch_halt),
    .i_cq_halt       (cq_halt),
    .i_chan_busy     (chan_busy),
    .i_chan_rst_busy (chan_rst_busy),
    .o_xor_share     (xor_share),
    .o_xor_group     (xor_group),
    .i_xor_status    (xor_status),
    .i_xor_count_valid(xor_count_valid),
    .i_xor_count_queue(xor_count_queue),
    .i_xor_count_ok  (xor_count_ok),
    .o_mbx_reg_valid (mbx_reg_valid),
    .o_mbx_reg       (mbx_reg),
    .i_mbx_reg_rvalid(mbx_reg_rvalid),
    .i_mbx_reg_rdata (mbx_reg_rdata),
    .i_mbx_irq       (mbx_irq),
    .o_irq           (irq)
  );

  // REGISTER MODEL
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_mask;
  logic [31:0] m_err_status;
  logic [31:0] m_glob [16];
  logic [31:0] m_rsv_cap;
  logic [31:0] m_q [NUM_QUEUES][16];
  logic [31:0] m_mode [NUM_QUEUES][NUM_PTYPES];
  logic [31:0] m_retry [NUM_PTYPES][RETRY_ROWS];
  logic [31:0] m_ucode [UCODE_DEPTH];
  int          m_starts [NUM_QUEUES];
  int          m_aborts [NUM_QUEUES];
  logic [31:0] m_mbx [int];        // mailbox words written, by byte offset above 0x8000
  int          m_mbx_writes;
  logic [15:0] m_xor_pass [NUM_QUEUES];
  logic [15:0] m_xor_fail [NUM_QUEUES];

  // MONITORS
  int          seen_starts [NUM_QUEUES];
  int          seen_aborts [NUM_QUEUES];
  logic [31:0] seen_ucode [UCODE_DEPTH];
  // MAILBOX SIDE
  // Holds what the csr forwards and answers each read three cycles later, as
  // the mailbox does. Words never written read as a pattern of their address.
  logic [31:0] side_mem [int];
  int          side_writes;
  int          side_reads;
  int          side_last_write;     // cycle of the last forwarded write
  logic [31:0] side_pipe_data [3];
  logic        side_pipe_valid [3];

  int          errors;
  int          seed;
  int          cycle;
  logic [15:0] check_holes [12] = '{16'h0048, 16'h004C, 16'h0080, 16'h00FC, 16'h0300, 16'h0480,
                                    16'h0500, 16'h0700, 16'h0A00, 16'h1000, 16'h7FFC, 16'h0300};

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  function automatic int now_cycle();
    return int'($time / 10);
  endfunction

  function automatic logic [31:0] mbx_pattern(int offset);
    return 32'hC0DE_0000 ^ (32'(offset) * 32'h9E37_79B1);
  endfunction

  function automatic int mbx_offset(mbx_reg_t r);
    return int'({r.mslot, r.index, 2'b00});
  endfunction

  function automatic void model_reset();
    m_mbx.delete();
    m_mbx_writes = 0;
    m_irq_status = 0;
    m_irq_mask = 0;
    m_err_status = 0;
    foreach (m_glob[i]) m_glob[i] = 0;
    m_glob[4] = 32'h000F_FFFF;
    m_glob[5] = 8;
    m_glob[6] = 4;
    m_glob[7] = 32'h0010_0000;
    m_glob[11] = 1;
    m_rsv_cap = 8;
    foreach (m_xor_pass[q]) begin
      m_xor_pass[q] = 0;
      m_xor_fail[q] = 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int i = 0; i < 16; i++) m_q[q][i] = 0;
      m_q[q][1] = 2;
      m_q[q][5] = 2;
      m_q[q][10] = 1;
      m_q[q][11] = 8;
      m_q[q][12] = 12;
      m_q[q][13] = 1;
      for (int p = 0; p < NUM_PTYPES; p++) m_mode[q][p] = 0;
    end
    for (int p = 0; p < NUM_PTYPES; p++) for (int r = 0; r < RETRY_ROWS; r++) m_retry[p][r] = 0;
    foreach (m_ucode[i]) m_ucode[i] = 0;
  endfunction

  function automatic logic [31:0] clamp(logic [31:0] v);
    if (v < 2) return 2;
    if (v > 1024) return 1024;
    return v;
  endfunction

  function automatic bit q_disabled(int q);
    return qstat[q].state == QS_DISABLED && m_q[q][8][0] == 1'b0;
  endfunction

  // XOR_STATUS fields: BUSY [0], queue [3:1], target die [8:4], number [15:12], LAST [19:16]
  function automatic logic [31:0] xor_status_word();
    return (32'(xor_status.busy)) | (32'(xor_status.queue) << 1) | (32'(xor_status.gdie) << 4)
           | (32'(xor_status.num) << 12) | (32'(xor_status.last) << 16);
  endfunction

  // Value software reads at an address, from the model
  function automatic logic [31:0] model_read(logic [15:0] a);
    int q;
    int k;
    if (a == 16'h0040) return xor_status_word();
    if (a == 16'h0044) return m_rsv_cap;
    if (a < 16'h0040) begin
      case (a[5:2])
        0: return 32'h494C_4301;
        1: return m_irq_status;
        2: return m_irq_mask;
        3: return m_err_status;
        10: return {20'd0, chan_rst_busy, 4'd0, chan_busy};
        4, 5, 6, 7, 8, 9, 11, 12, 13, 14, 15: return m_glob[a[5:2]];
        default: return 0;
      endcase
    end
    if (a >= 16'h0100 && a < 16'h0300) begin
      q = (int'(a) - 'h100) / 'h40;
      k = a[5:2];
      case (k)
        3: return 32'(qstat[q].sq_head);
        7: return 32'(qstat[q].cq_tail);
        9: return 32'(qstat[q].state);
        15: return {m_xor_fail[q], m_xor_pass[q]};
        default: return m_q[q][k];
      endcase
    end
    if (a >= 16'h0400 && a < 16'h0480) return m_mode[a[6:4]][a[3:2]];
    if (a >= 16'h0600 && a < 16'h0700) return m_retry[a[7:6]][a[5:2]];
    if (a >= 16'h0800 && a < 16'h0A00) return m_ucode[a[8:2]];
    if (a[15]) return m_mbx.exists(int'(a[14:0])) ? m_mbx[int'(a[14:0])] : mbx_pattern(int'(a[14:0]));
    return 0;
  endfunction

  function automatic void model_write(logic [15:0] a, logic [31:0] d, logic [3:0] s);
    logic [31:0] mask;
    logic [31:0] v;
    int q;
    int k;
    int sum;
    mask = strobe_mask(s);
    if (a < 16'h0040) begin
      k = a[5:2];
      case (k)
        1: m_irq_status &= ~(d & mask & 32'hF_FFFF);
        2: m_irq_mask = ((m_irq_mask & ~mask) | (d & mask)) & 32'hF_FFFF;
        3: m_err_status &= ~(d & mask & 32'h1_FFFF);
        4, 7: m_glob[k] = (m_glob[k] & ~mask) | (d & mask);
        5, 6, 11: m_glob[k] = ((m_glob[k] & ~mask) | (d & mask)) & 32'h1F;
        12, 13, 14, 15: m_glob[k] = (m_glob[k] & ~mask) | (d & mask);
        8: m_glob[k] = ((m_glob[k] & ~mask) | (d & mask)) & 32'hF;
        9: m_glob[k] = ((m_glob[k] & ~mask) | (d & mask)) & 32'h7F7F_7F7F;
        default: ;
      endcase
    end else if (a == 16'h0044) begin
      v = ((m_rsv_cap & ~mask) | (d & mask)) & 32'hF;
      if (v == 0) m_rsv_cap = 1;
      else if (v > RSV_CAP_LIMIT) m_rsv_cap = RSV_CAP_LIMIT;
      else m_rsv_cap = v;
    end else if (a >= 16'h0100 && a < 16'h0300) begin
      q = (int'(a) - 'h100) / 'h40;
      k = a[5:2];
      v = (m_q[q][k] & ~mask) | (d & mask);
      case (k)
        0, 4: if (q_disabled(q)) m_q[q][k] = v & 32'hFFFF_FFE0;
        1, 5: if (q_disabled(q)) m_q[q][k] = clamp(v);
        2: if (v < m_q[q][1]) m_q[q][k] = v;
        6: if (v < m_q[q][5]) m_q[q][k] = v;
        8: begin
          if (s[0]) begin
            if (d[0] && !d[1] && !m_q[q][8][0]) begin
              m_starts[q]++;
              m_q[q][2] = 0;
              m_q[q][6] = 0;
            end
            m_q[q][8] = d[0] && !d[1];
            if (d[1] && (qstat[q].state == QS_ACTIVE || qstat[q].state == QS_HALTED)) m_aborts[q]++;
          end
        end
        10: m_q[q][k] = v & 32'hFF;
        11: m_q[q][k] = v & 32'h7F;
        12: m_q[q][k] = v & 32'h3F;
        13: m_q[q][k] = v & 32'h7;
        14: begin
          sum = 0;
          for (int o = 0; o < NUM_QUEUES; o++) if (o != q) sum += m_q[o][14];
          if (sum + (v & 7) > 4) m_err_status |= 32'h1_0000;
          else m_q[q][k] = v & 32'h7;
        end
        default: ;
      endcase
    end else if (a >= 16'h0400 && a < 16'h0480) begin
      m_mode[a[6:4]][a[3:2]] = ((m_mode[a[6:4]][a[3:2]] & ~mask) | (d & mask)) & 32'hF_FFFF;
    end else if (a >= 16'h0600 && a < 16'h0700) begin
      m_retry[a[7:6]][a[5:2]] = (m_retry[a[7:6]][a[5:2]] & ~mask) | (d & mask);
    end else if (a >= 16'h0800 && a < 16'h0A00) begin
      m_ucode[a[8:2]] = (m_ucode[a[8:2]] & ~mask) | (d & mask);
    end else if (a[15] && s == 4'hF) begin
      m_mbx[int'({a[14:2], 2'b00})] = d;
      m_mbx_writes++;
    end
  endfunction

  // Hardware events, applied to the model in the cycle the DUT sees them
  function automatic void model_events();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (cpl_irq[q]) m_irq_status[q] = 1'b1;
      if (fetch_halt[q] || cq_halt[q]) m_irq_status[8+q] = 1'b1;
      if (fetch_halt[q]) m_err_status[q] = 1'b1;
      if (cq_halt[q]) m_err_status[8+q] = 1'b1;
      if (q_disable[q]) m_q[q][8] = 0;
    end
    for (int m = 0; m < NUM_MBX; m++) if (mbx_irq[m]) m_irq_status[16+m] = 1'b1;
  endfunction

  // AXI DRIVERS
  // Inputs change at the falling edge. Readies and valids of the DUT come
  // from its registers, so they are sampled there too.
  task automatic axi_write(input logic [15:0] a, input logic [31:0] d, input logic [3:0] s,
                           input int aw_delay, input int w_delay);
    bit aw_done;
    bit w_done;
    bit b_done;
    int n;
    aw_done = 0;
    w_done = 0;
    b_done = 0;
    n = 0;
    while (!b_done) begin
      @(negedge clk);
      awvalid = !aw_done && n >= aw_delay;
      awaddr = awvalid ? a : 16'($urandom);
      wvalid = !w_done && n >= w_delay;
      wdata = wvalid ? d : $urandom;
      wstrb = s;
      bready = ($urandom % 4) != 0;
      #1;
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      if (bvalid && bready) begin
        b_done = 1;
        if (bresp != 2'b00) fail("write response not OKAY");
        if (!(aw_done && w_done)) fail("write response before address and data");
      end
      n++;
    end
    @(negedge clk);
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    model_write(a, d, s);
  endtask

  task automatic axi_read(input logic [15:0] a, output logic [31:0] d);
    bit ar_done;
    bit r_done;
    int delay;
    int n;
    ar_done = 0;
    r_done = 0;
    delay = $urandom % 3;
    n = 0;
    while (!r_done) begin
      @(negedge clk);
      arvalid = !ar_done && n >= delay;
      araddr = arvalid ? a : 16'($urandom);
      rready = ($urandom % 4) != 0;
      #1;
      if (arvalid && arready) ar_done = 1;
      if (rvalid && rready) begin
        r_done = 1;
        d = rdata;
        if (rresp != 2'b00) fail("read response not OKAY");
      end
      n++;
    end
    @(negedge clk);
    arvalid = 0;
    rready = 0;
  endtask

  task automatic wr(input logic [15:0] a, input logic [31:0] d, input logic [3:0] s = 4'hF);
    axi_write(a, d, s, $urandom % 3, $urandom % 3);
  endtask

  task automatic check_reg(input logic [15:0] a);
    logic [31:0] got;
    axi_read(a, got);
    if (got !== model_read(a))
      fail($sformatf("read 0x%04h: got 0x%08h, expected 0x%08h", a, got, model_read(a)));
  endtask

  task automatic check_all();
    for (int a = 0; a < 'h40; a += 4) check_reg(16'(a));
    for (int a = 'h100; a < 'h300; a += 4) check_reg(16'(a));
    for (int a = 'h400; a < 'h480; a += 4) check_reg(16'(a));
    for (int a = 'h600; a < 'h700; a += 4) check_reg(16'(a));
    for (int a = 'h800; a < 'hA00; a += 4) check_reg(16'(a));
    foreach (check_holes[i]) check_reg(check_holes[i]);
    check_reg(16'h0040);
    check_reg(16'h0044);
    check_outputs();
  endtask

  function automatic void check_outputs();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (qcfg[q].sq_base !== m_q[q][0] || 32'(qcfg[q].sq_size) !== m_q[q][1]
          || 32'(qcfg[q].sq_tail) !== m_q[q][2] || qcfg[q].cq_base !== m_q[q][4]
          || 32'(qcfg[q].cq_size) !== m_q[q][5] || 32'(qcfg[q].cq_head) !== m_q[q][6]
          || 32'(qcfg[q].enable) !== m_q[q][8] || 32'(qcfg[q].weight) !== m_q[q][10]
          || 32'(qcfg[q].out_limit) !== m_q[q][11] || 32'(qcfg[q].shared_cap) !== m_q[q][12]
          || 32'(qcfg[q].soft_cap) !== m_q[q][13] || 32'(qcfg[q].mbx_cap) !== m_q[q][14])
        fail($sformatf("queue %0d configuration output differs from the model", q));
      if (seen_starts[q] != m_starts[q])
        fail($sformatf("queue %0d: %0d start pulses, expected %0d", q, seen_starts[q], m_starts[q]));
      if (seen_aborts[q] != m_aborts[q])
        fail($sformatf("queue %0d: %0d abort pulses, expected %0d", q, seen_aborts[q], m_aborts[q]));
      for (int p = 0; p < NUM_PTYPES; p++) begin
        if (32'(mode_tab[q][p]) !== m_mode[q][p]) fail($sformatf("mode output %0d/%0d differs", q, p));
      end
    end
    for (int p = 0; p < NUM_PTYPES; p++) begin
      for (int r = 0; r < RETRY_ROWS; r++) begin
        if (retry_tab[p][r] !== m_retry[p][r]) fail($sformatf("retry output %0d/%0d differs", p, r));
      end
    end
    if (gcfg.die_timeout !== m_glob[4] || 32'(gcfg.die_rcv_cap) !== m_glob[5]
        || 32'(gcfg.chase_share) !== m_glob[6] || gcfg.mbx_timeout !== m_glob[7]
        || 32'(gcfg.chan_reset) !== m_glob[8])
      fail("global configuration output differs from the model");
    if (32'(gcfg.rsv_cap) !== m_rsv_cap)
      fail($sformatf("RSV_CAP output %0d, expected %0d", gcfg.rsv_cap, m_rsv_cap));
    if (32'(uentry.read) !== 32'(m_glob[9][6:0]) || 32'(uentry.dout) !== 32'(m_glob[9][14:8])
        || 32'(uentry.set_offset) !== 32'(m_glob[9][22:16]) || 32'(uentry.reset) !== 32'(m_glob[9][30:24]))
      fail("microcode entry output differs from the model");
    for (int i = 0; i < UCODE_DEPTH; i++) begin
      if (seen_ucode[i] !== m_ucode[i]) fail($sformatf("microcode broadcast of word %0d differs", i));
    end
    if (32'(xor_share) !== m_glob[11]) fail("XOR_SHARE output differs from the model");
    for (int k = 0; k < NUM_XOR_GROUPS; k++) begin
      if (32'(xor_group[k]) !== m_glob[12+k]) fail($sformatf("XOR_GROUP[%0d] output differs from the model", k));
    end
    if (irq !== |(m_irq_status & m_irq_mask)) fail("irq differs from status AND mask");
    if (side_writes != m_mbx_writes)
      fail($sformatf("%0d mailbox writes forwarded, expected %0d", side_writes, m_mbx_writes));
  endfunction

  // MONITORS AND EVENTS
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    if (rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (q_start[q]) seen_starts[q]++;
        if (q_abort[q]) seen_aborts[q]++;
        if (q_start[q] && q_abort[q])
          fail($sformatf("queue %0d: start and abort pulses high in the same cycle, expected at most one", q));
      end
      if (ucode_we) seen_ucode[ucode_addr] = ucode_wdata;
    end
  end

  // MAILBOX SIDE MODEL
  always @(posedge clk) begin
    side_pipe_valid[2] <= side_pipe_valid[1];
    side_pipe_data[2] <= side_pipe_data[1];
    side_pipe_valid[1] <= side_pipe_valid[0];
    side_pipe_data[1] <= side_pipe_data[0];
    side_pipe_valid[0] <= 1'b0;
    if (mbx_reg_valid && !rst_n) fail("mailbox access forwarded in reset");
    if (mbx_reg_valid && rst_n) begin
      if (mbx_reg.we) begin
        side_mem[mbx_offset(mbx_reg)] = mbx_reg.wdata;
        side_writes++;
        side_last_write = now_cycle();
      end else begin
        if (side_pipe_valid[0] || side_pipe_valid[1] || side_pipe_valid[2]) fail("mailbox read forwarded before the last one was answered");
        side_reads++;
        side_pipe_valid[0] <= 1'b1;
        side_pipe_data[0] <= side_mem.exists(mbx_offset(mbx_reg)) ? side_mem[mbx_offset(mbx_reg)]
                                                                   : mbx_pattern(mbx_offset(mbx_reg));
      end
    end
  end

  assign mbx_reg_rvalid = side_pipe_valid[2];
  assign mbx_reg_rdata = side_pipe_valid[2] ? side_pipe_data[2] : 32'($urandom);

  // Reset quietness is checked in the cycle reset is first seen low too
  always @(negedge clk) begin
    if (!rst_n && (awready || wready || arready || bvalid || rvalid || irq))
      fail("an AXI ready or valid, or the interrupt, is high in reset");
  end

  task automatic pulse_events(input logic [NUM_QUEUES-1:0] cpl, input logic [NUM_QUEUES-1:0] fh,
                              input logic [NUM_QUEUES-1:0] ch, input logic [NUM_QUEUES-1:0] dis,
                              input logic [NUM_MBX-1:0] mbx = '0);
    @(negedge clk);
    cpl_irq = cpl;
    fetch_halt = fh;
    cq_halt = ch;
    q_disable = dis;
    mbx_irq = mbx;
    model_events();
    @(negedge clk);
    cpl_irq = 0;
    fetch_halt = 0;
    cq_halt = 0;
    q_disable = 0;
    mbx_irq = 0;
  endtask

  // One rebuild end per call, counted by the model as it is driven
  task automatic pulse_xor_count(input int q, input bit ok);
    @(negedge clk);
    xor_count_valid = 1'b1;
    xor_count_queue = QUEUE_W'(q);
    xor_count_ok = ok;
    if (ok) m_xor_pass[q]++;
    else m_xor_fail[q]++;
    @(negedge clk);
    xor_count_valid = 1'b0;
    xor_count_queue = QUEUE_W'($urandom);
    xor_count_ok = 1'($urandom);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 0;
    #1;
    if (awready || wready || arready || bvalid || rvalid || irq) fail("outputs not quiet in the first reset cycle");
    repeat (cycles) @(negedge clk);
    model_reset();
    foreach (seen_starts[q]) begin
      seen_starts[q] = 0;
      seen_aborts[q] = 0;
      m_starts[q] = 0;
      m_aborts[q] = 0;
    end
    foreach (seen_ucode[i]) seen_ucode[i] = 0;
    side_mem.delete();
    side_writes = 0;
    side_reads = 0;
  endtask

  // TESTS
  task automatic test_reset_values();
    check_all();
  endtask

  task automatic test_read_write();
    logic [15:0] a;
    // every global RW register, with random strobes
    for (int k = 4; k <= 9; k++) begin
      repeat (3) wr(16'(4 * k), $urandom, 4'($urandom));
      check_reg(16'(4 * k));
    end
    wr(16'h0008, 32'hFFFF_FFFF);
    check_reg(16'h0008);
    wr(16'h0000, 32'h1234_5678);
    wr(16'h0028, 32'hFFFF_FFFF);
    check_reg(16'h0000);
    check_reg(16'h0028);
    // queue registers while disabled
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int k = 0; k < 15; k++) begin
        if (k == 8) continue;
        a = 16'('h100 + 'h40 * q + 4 * k);
        wr(a, $urandom, 4'($urandom));
        wr(a, $urandom % 1100, 4'hF);
      end
    end
    // tables
    for (int i = 0; i < 60; i++) wr(16'('h400 + 4 * ($urandom % 32)), $urandom, 4'($urandom));
    for (int i = 0; i < 60; i++) wr(16'('h600 + 4 * ($urandom % 64)), $urandom, 4'($urandom));
    for (int i = 0; i < 60; i++) wr(16'('h800 + 4 * ($urandom % 128)), $urandom, 4'($urandom));
    // undefined addresses
    foreach (check_holes[i]) wr(check_holes[i], $urandom);
    check_all();
  endtask

  task automatic test_queue_rules();
    logic [15:0] b;
    b = 16'h0100 + 16'h0040 * 16'd3;
    // sizes clamp, doorbells at or above the size are ignored
    wr(b + 4, 0);
    check_reg(b + 4);
    wr(b + 4, 5000);
    check_reg(b + 4);
    wr(b + 4, 16);
    wr(b + 8, 16);
    wr(b + 8, 15);
    check_reg(b + 8);
    wr(b + 8, 16);
    check_reg(b + 8);
    wr(b + 'h14, 1);
    wr(b + 'h18, 1);
    wr(b + 'h18, 2);
    check_reg(b + 'h18);
    // base and size are frozen outside DISABLED
    qstat[3].state = QS_ACTIVE;
    wr(b, 32'hABCD_EF00);
    wr(b + 4, 100);
    wr(b + 'h10, 32'h1111_1100);
    wr(b + 'h14, 100);
    check_all();
    qstat[3].state = QS_DISABLED;
    wr(b, 32'hABCD_EF1F);
    check_reg(b);
    // enable clears the doorbells and pulses start once
    wr(b + 8, 7);
    wr(b + 'h18, 1);
    wr(b + 'h20, 1);
    check_all();
    qstat[3].state = QS_ACTIVE;
    wr(b + 'h20, 1);
    wr(b + 4, 50);
    check_all();
    // abort only in ACTIVE or HALTED
    wr(b + 'h20, 3);
    qstat[3].state = QS_HALTED;
    wr(b + 'h20, 3);
    qstat[3].state = QS_ABORTING;
    wr(b + 'h20, 3);
    qstat[3].state = QS_DISABLED;
    wr(b + 'h20, 2);
    check_all();
    // the job queue clears ENABLE when the queue is done
    wr(b + 'h20, 1);
    pulse_events(0, 0, 0, 8'h08);
    check_all();
    // mailbox caps add up to four at most
    wr(16'h0100 + 'h38, 3);
    wr(16'h0140 + 'h38, 2);
    check_all();
    wr(16'h0140 + 'h38, 1);
    wr(16'h0180 + 'h38, 1);
    check_all();
    wr(16'h000C, 32'h0001_0000);
    check_all();
  endtask

  // ABORT WRITES
  // Sets queue q's state and ENABLE as software would, writes Q_CTRL once and
  // checks the pulses and the ENABLE that follow.
  task automatic ctrl_abort_case(input int q, input qstate_e state, input bit enable,
                                 input logic [31:0] d, input logic [3:0] s);
    logic [15:0] a;
    logic [31:0] got;
    int starts;
    int aborts;
    int exp_aborts;
    bit exp_enable;
    string what;
    a = 16'h0100 + 16'h0040 * 16'(q) + 16'h0020;
    qstat[q].state = QS_DISABLED;
    wr(a, 0);
    wr(a, 1);
    qstat[q].state = state;
    if (!enable) wr(a, 0);
    starts = seen_starts[q];
    aborts = seen_aborts[q];
    wr(a, d, s);
    repeat (3) @(negedge clk);

    what = $sformatf("queue %0d, Q_CTRL write 0x%0h with strobes %4b in %s with ENABLE %0d", q, d, s,
                     state.name(), enable);
    exp_aborts = (s[0] && d[1] && (state == QS_ACTIVE || state == QS_HALTED)) ? 1 : 0;
    exp_enable = s[0] ? (d[0] && !d[1]) : enable;
    if (seen_starts[q] - starts != 0)
      fail($sformatf("%s: %0d start pulses, expected 0", what, seen_starts[q] - starts));
    if (seen_aborts[q] - aborts != exp_aborts)
      fail($sformatf("%s: %0d abort pulses, expected %0d", what, seen_aborts[q] - aborts, exp_aborts));
    if (qcfg[q].enable !== exp_enable)
      fail($sformatf("%s: ENABLE output %b, expected %b", what, qcfg[q].enable, exp_enable));
    axi_read(a, got);
    if (got !== 32'(exp_enable))
      fail($sformatf("%s: Q_CTRL reads 0x%08h, expected 0x%08h", what, got, 32'(exp_enable)));
  endtask

  // A queue that is ACTIVE or HALTED with ENABLE 0 still has jobs to finish,
  // and a write of ABORT with ENABLE = 1 must not restart it.
  task automatic test_ctrl_abort();
    int q;
    q = 5;
    ctrl_abort_case(q, QS_ACTIVE, 0, 32'h3, 4'hF);
    ctrl_abort_case(q, QS_ACTIVE, 0, 32'h3, 4'h1);
    ctrl_abort_case(q, QS_ACTIVE, 0, 32'h2, 4'hF);
    ctrl_abort_case(q, QS_ACTIVE, 1, 32'h3, 4'hF);
    ctrl_abort_case(q, QS_ACTIVE, 1, 32'h3, 4'h1);
    ctrl_abort_case(q, QS_ACTIVE, 1, 32'h2, 4'hF);
    ctrl_abort_case(q, QS_HALTED, 0, 32'h3, 4'hF);
    ctrl_abort_case(q, QS_HALTED, 0, 32'h3, 4'h1);
    ctrl_abort_case(q, QS_HALTED, 0, 32'h2, 4'hF);
    ctrl_abort_case(q, QS_HALTED, 1, 32'h3, 4'hF);
    ctrl_abort_case(q, QS_HALTED, 1, 32'h3, 4'h1);
    ctrl_abort_case(q, QS_HALTED, 1, 32'h2, 4'hF);
    ctrl_abort_case(q, QS_DISABLED, 0, 32'h3, 4'hF);
    ctrl_abort_case(q, QS_DISABLED, 0, 32'h3, 4'h1);
    ctrl_abort_case(q, QS_ABORTING, 0, 32'h3, 4'hF);
    // ABORT outside the strobed bytes writes nothing
    ctrl_abort_case(q, QS_ACTIVE, 0, 32'h3, 4'hE);
    ctrl_abort_case(q, QS_ACTIVE, 1, 32'h3, 4'hE);
    qstat[q].state = QS_DISABLED;
    wr(16'h0100 + 16'h0040 * 16'(q) + 16'h0020, 0);
    check_all();
  endtask

  task automatic test_irq();
    wr(16'h0008, 32'h0000_00FF);
    pulse_events(8'h05, 8'h10, 8'h02, 0);
    check_all();
    wr(16'h0008, 32'h0000_FF00);
    check_all();
    wr(16'h0004, 32'h0000_1001, 4'h1);
    check_all();
    wr(16'h0004, 32'h0000_FFFF);
    wr(16'h000C, 32'hFFFF_FFFF, 4'h3);
    check_all();
    wr(16'h000C, 32'hFFFF_FFFF);
    check_all();
    wr(16'h0008, 0);
    check_all();
  endtask

  // A hardware set in the same cycle as a W1C of the bit leaves it set. The
  // write takes effect in the cycle before B first shows, which is found by
  // watching B; a set before that cycle is cleared, at or after it stays.
  task automatic test_w1c_race(input int bit_index = 0);
    int write_cycle;
    int set_cycle;
    bit b_seen;
    logic [31:0] got;
    logic [31:0] one_hot;
    one_hot = 32'h1 << bit_index;
    for (int offset = 0; offset < 5; offset++) begin
      pulse_events(8'(one_hot), 0, 0, 0, 4'(one_hot >> 16));
      @(negedge clk);
      awvalid = 1;
      awaddr = 16'h0004;
      wvalid = 1;
      wdata = one_hot;
      wstrb = 4'hF;
      bready = 0;
      write_cycle = -1;
      b_seen = 0;
      for (int n = 0; n < 8; n++) begin
        if (n == offset) begin
          cpl_irq = 8'(one_hot);
          mbx_irq = 4'(one_hot >> 16);
          set_cycle = n;
        end else begin
          cpl_irq = 0;
          mbx_irq = 0;
        end
        @(negedge clk);
        if (n == 0) begin
          awvalid = 0;
          wvalid = 0;
        end
        if (bvalid && !b_seen) begin
          b_seen = 1;
          write_cycle = n;
        end
      end
      cpl_irq = 0;
      mbx_irq = 0;
      bready = 1;
      @(negedge clk);
      bready = 0;
      if (!b_seen) fail("no write response");
      axi_read(16'h0004, got);
      m_irq_status[bit_index] = set_cycle >= write_cycle;
      if (got[bit_index] !== m_irq_status[bit_index])
        fail($sformatf("W1C race on bit %0d, set in cycle %0d, write in cycle %0d: bit is %0b",
                       bit_index, set_cycle, write_cycle, got[bit_index]));
    end
    wr(16'h0004, 32'hF_FFFF);
  endtask

  // A read and a write in flight at once, to the same and to other addresses
  task automatic test_concurrent();
    logic [31:0] got;
    for (int i = 0; i < 40; i++) begin
      logic [15:0] wa;
      logic [15:0] ra;
      logic [31:0] expect_old;
      logic [31:0] wd;
      wa = (i % 2) ? 16'h0010 : 16'h0800 + 16'(4 * (i % 8));
      ra = (i % 3 == 0) ? wa : 16'h0600 + 16'(4 * (i % 16));
      wd = $urandom;
      expect_old = model_read(ra);
      fork
        axi_write(wa, wd, 4'hF, $urandom % 2, $urandom % 2);
        axi_read(ra, got);
      join
      // order is free when both hit one address
      if (ra == wa) begin
        if (got !== expect_old && got !== model_read(ra)) fail("concurrent read returned neither value");
      end else if (got !== model_read(ra)) begin
        fail($sformatf("concurrent read 0x%04h: got 0x%08h", ra, got));
      end
    end
    check_all();
  endtask

  // BACK-TO-BACK WRITES
  // Addresses and data are offered every cycle while B is held back, so
  // responses are owed, and partial microcode writes follow full ones to the
  // same word, so each read-modify-write must see the word written just
  // before it.
  task automatic test_stream();
    logic [15:0] addr_q [$];
    logic [31:0] data_q [$];
    logic [3:0]  strb_q [$];
    int          n_writes;
    int          aw_sent;
    int          w_sent;
    int          b_got;
    int          cycles;
    for (int round = 0; round < 6; round++) begin
      addr_q.delete();
      data_q.delete();
      strb_q.delete();
      n_writes = 24 + $urandom % 24;
      for (int i = 0; i < n_writes; i++) begin
        case ($urandom % 4)
          0: addr_q.push_back(16'h0010 + 16'(4 * ($urandom % 5)));
          1: addr_q.push_back(16'h0400 + 16'(4 * ($urandom % 4)));
          default: addr_q.push_back(16'h0800 + 16'(4 * ($urandom % 4)));
        endcase
        data_q.push_back($urandom);
        strb_q.push_back(($urandom % 2) ? 4'hF : 4'($urandom));
      end
      aw_sent = 0;
      w_sent = 0;
      b_got = 0;
      cycles = 0;
      while (b_got < n_writes) begin
        @(negedge clk);
        awvalid = aw_sent < n_writes;
        awaddr = awvalid ? addr_q[aw_sent] : 16'($urandom);
        wvalid = w_sent < n_writes && (round % 2 == 0 || $urandom % 3 != 0);
        wdata = wvalid ? data_q[w_sent] : $urandom;
        wstrb = wvalid ? strb_q[w_sent] : 4'($urandom);
        bready = cycles >= 8 && ($urandom % 3 != 0);
        #1;
        if (bvalid && bready) begin
          if (bresp != 2'b00) fail("write response not OKAY");
          b_got++;
          if (b_got > aw_sent || b_got > w_sent) fail("write response before its address and data");
        end
        if (awvalid && awready) aw_sent++;
        if (wvalid && wready) w_sent++;
        if (++cycles > 40 * n_writes) begin
          fail($sformatf("stream of %0d writes: %0d responses after %0d cycles", n_writes, b_got,
                         cycles));
          break;
        end
      end
      @(negedge clk);
      awvalid = 0;
      wvalid = 0;
      bready = 0;
      #1;
      if (bvalid) fail("more write responses than writes");
      foreach (addr_q[i]) model_write(addr_q[i], data_q[i], strb_q[i]);
      for (int k = 0; k < 4; k++) check_reg(16'h0800 + 16'(4 * k));
      check_all();
    end
  endtask

  // Reset in the middle of accesses; an access offered in the first cycle
  // after reset must be taken in that cycle
  task automatic test_mid_reset();
    bit got_r;
    bit got_b;
    for (int k = 0; k < 4; k++) begin
      wr(16'h0010, 32'h5555_0000 + k);
      wr(16'h0840, 32'hDEAD_0000 + k);
      @(negedge clk);
      awvalid = (k != 1);
      awaddr = 16'h0010;
      wvalid = (k != 2);
      wdata = 32'hFFFF_FFFF;
      wstrb = 4'hF;
      arvalid = 1;
      araddr = (k % 2) ? 16'h0840 : 16'h0010;
      bready = 0;
      rready = 0;
      repeat (k) @(negedge clk);
      do_reset(3);
      // first cycle after reset: both a read and a write are presented
      rst_n = 1;
      arvalid = 1;
      araddr = 16'h0010;
      awvalid = 1;
      awaddr = 16'h0018;
      wvalid = 1;
      wdata = 32'h13;
      wstrb = 4'hF;
      #1;
      if (!arready || !awready || !wready) fail("access in the first cycle after reset not accepted");
      @(negedge clk);
      arvalid = 0;
      awvalid = 0;
      wvalid = 0;
      rready = 1;
      bready = 1;
      got_r = 0;
      got_b = 0;
      for (int n = 0; n < 20 && !(got_r && got_b); n++) begin
        #1;
        if (rvalid) begin
          got_r = 1;
          if (rdata !== 32'h000F_FFFF) fail($sformatf("read after reset: 0x%08h", rdata));
        end
        if (bvalid) got_b = 1;
        @(negedge clk);
      end
      if (!(got_r && got_b)) fail("no response to the accesses after reset");
      rready = 0;
      bready = 0;
      model_write(16'h0018, 32'h13, 4'hF);
      check_all();
    end
  endtask

  // MAILBOX TESTS
  function automatic logic [15:0] mbx_addr(int mslot, int offset);
    return 16'h8000 | 16'(mslot << 13) | 16'(offset & 'h1FFC);
  endfunction

  // Full and partial strobes to every slot, with reads of written and
  // untouched words
  task automatic test_mbx_access();
    logic [15:0] a;
    int offsets [8] = '{'h000, 'h004, 'h008, 'h00C, 'h104, 'h3FC, 'h400, 'h1E50};
    for (int m = 0; m < NUM_MBX; m++) begin
      foreach (offsets[i]) begin
        a = mbx_addr(m, offsets[i]);
        check_reg(a);
        wr(a, $urandom, 4'hF);
        check_reg(a);
        wr(a, $urandom, 4'($urandom % 15));
        check_reg(a);
      end
    end
    for (int i = 0; i < 80; i++) begin
      a = mbx_addr($urandom % NUM_MBX, $urandom);
      if ($urandom % 2) wr(a, $urandom, ($urandom % 2) ? 4'hF : 4'($urandom));
      else check_reg(a);
    end
    check_all();
  endtask

  // A write is forwarded in the cycle after the later of its AW and W
  // handshakes while responses can still be owed, and in the cycle after a
  // B handshake frees room when two are owed already.
  task automatic mbx_write_timed(input logic [15:0] a, input logic [31:0] d, input int aw_delay,
                                 input int w_delay);
    int aw_cycle;
    int w_cycle;
    int writes_before;
    bit b_done;
    aw_cycle = -1;
    w_cycle = -1;
    b_done = 0;
    writes_before = side_writes;
    bready = 1;
    for (int n = 0; !b_done && n < 30; n++) begin
      @(negedge clk);
      awvalid = aw_cycle < 0 && n >= aw_delay;
      awaddr = a;
      wvalid = w_cycle < 0 && n >= w_delay;
      wdata = d;
      wstrb = 4'hF;
      #1;
      if (awvalid && awready) aw_cycle = now_cycle();
      if (wvalid && wready) w_cycle = now_cycle();
      if (bvalid) b_done = 1;
    end
    @(negedge clk);
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    model_write(a, d, 4'hF);
    if (side_writes != writes_before + 1) fail("mailbox write not forwarded once");
    else if (side_last_write != (aw_cycle > w_cycle ? aw_cycle : w_cycle) + 1)
      fail($sformatf("mailbox write forwarded in cycle %0d, handshakes in %0d and %0d",
                     side_last_write, aw_cycle, w_cycle));
  endtask

  task automatic test_mbx_write_timing();
    int owed;
    int release_cycle;
    int writes_before;
    for (int aw_delay = 0; aw_delay < 4; aw_delay++) begin
      for (int w_delay = 0; w_delay < 4; w_delay++) begin
        mbx_write_timed(mbx_addr(aw_delay, 'h008), $urandom, aw_delay, w_delay);
      end
    end

    // two responses held back, then a mailbox write waits for room
    for (int hold = 0; hold < 4; hold++) begin
      owed = 0;
      bready = 0;
      for (int k = 0; k < 2; k++) begin
        @(negedge clk);
        awvalid = 1;
        awaddr = 16'h0010;
        wvalid = 1;
        wdata = 32'h0100_0000 + hold * 2 + k;
        wstrb = 4'hF;
        #1;
        while (!(awready && wready)) begin
          @(negedge clk);
          #1;
        end
        model_write(16'h0010, wdata, 4'hF);
      end
      writes_before = side_writes;
      @(negedge clk);
      awaddr = mbx_addr(hold, 'h400);
      wdata = $urandom;
      #1;
      while (!(awready && wready)) begin
        @(negedge clk);
        #1;
      end
      model_write(awaddr, wdata, 4'hF);
      @(negedge clk);
      awvalid = 0;
      wvalid = 0;
      repeat (hold) @(negedge clk);
      if (side_writes != writes_before) fail("mailbox write forwarded while two responses were owed");
      bready = 1;
      release_cycle = now_cycle();
      for (int n = 0; n < 6; n++) begin
        #1;
        if (bvalid) owed++;
        @(negedge clk);
      end
      bready = 0;
      if (owed != 3) fail($sformatf("%0d write responses, expected 3", owed));
      if (side_writes != writes_before + 1) fail("held mailbox write not forwarded");
      else if (side_last_write != release_cycle + 1)
        fail($sformatf("held mailbox write forwarded in cycle %0d, B taken in %0d", side_last_write,
                       release_cycle));
    end
    check_all();
  endtask

  // Back-to-back reads over the mailbox and other registers, with mailbox
  // writes to another slot going on
  task automatic test_mbx_mixed();
    logic [15:0] addr_q [$];
    logic [31:0] got_q [$];
    int sent;
    for (int round = 0; round < 6; round++) begin
      addr_q.delete();
      got_q.delete();
      for (int i = 0; i < 40; i++) begin
        case ($urandom % 5)
          0: addr_q.push_back(16'(4 * ($urandom % 11)));
          1: addr_q.push_back(16'h0600 + 16'(4 * ($urandom % 64)));
          2: addr_q.push_back(16'h0800 + 16'(4 * ($urandom % 128)));
          default: addr_q.push_back(mbx_addr($urandom % 3, $urandom));
        endcase
      end
      sent = 0;
      fork
        begin
          while (got_q.size() < addr_q.size()) begin
            @(negedge clk);
            arvalid = sent < addr_q.size();
            araddr = arvalid ? addr_q[sent] : 16'($urandom);
            rready = (round % 2 == 0) || ($urandom % 4 != 0);
            #1;
            if (arvalid && arready) sent++;
            if (rvalid && rready) got_q.push_back(rdata);
          end
          @(negedge clk);
          arvalid = 0;
          rready = 0;
        end
        begin
          for (int i = 0; i < 12; i++) axi_write(mbx_addr(3, $urandom), $urandom,
                                                 ($urandom % 3) ? 4'hF : 4'($urandom), 0, 0);
        end
      join
      foreach (addr_q[i]) begin
        if (got_q[i] !== model_read(addr_q[i]))
          fail($sformatf("back-to-back read %0d of 0x%04h: got 0x%08h, expected 0x%08h", i,
                         addr_q[i], got_q[i], model_read(addr_q[i])));
      end
    end
    check_all();
  endtask

  // IRQ bits 16 to 19: set, mask, clear, and the interrupt the cycle after
  // the event
  task automatic test_mbx_irq();
    logic [NUM_MBX-1:0] pattern;
    wr(16'h0008, 32'h000F_0000);
    for (int m = 0; m < NUM_MBX; m++) begin
      @(negedge clk);
      mbx_irq = 4'(1 << m);
      model_events();
      #1;
      if (irq) fail("interrupt high in the cycle of the event");
      @(negedge clk);
      mbx_irq = 0;
      #1;
      if (!irq) fail($sformatf("interrupt low in the cycle after mailbox event %0d", m));
      check_all();
      wr(16'h0004, 32'(1) << (16 + m));
      check_all();
    end
    for (int i = 0; i < 12; i++) begin
      pattern = 4'($urandom);
      pulse_events(8'($urandom), 0, 0, 0, pattern);
      if ($urandom % 2) wr(16'h0008, $urandom, 4'($urandom));
      if ($urandom % 2) wr(16'h0004, $urandom, 4'($urandom));
      check_all();
    end
    wr(16'h0004, 32'hFFFF_FFFF);
    wr(16'h0008, 0);
    check_all();
    for (int m = 0; m < NUM_MBX; m++) test_w1c_race(16 + m);
    check_all();
  endtask

  // Mailbox and interrupt accesses in the first cycle after reset. Reset
  // lands while a mailbox read is in flight, and its answer, which the
  // mailbox model still gives, must not be taken for the new read.
  task automatic test_mbx_reset();
    bit got_r;
    bit got_b;
    logic [31:0] want;
    for (int k = 0; k < 6; k++) begin
      wr(mbx_addr(k % 4, 'h10), 32'hAAAA_0000 + k);
      @(negedge clk);
      arvalid = 1;
      araddr = mbx_addr(k % 4, 'h10);
      rready = 0;
      repeat (k % 3) @(negedge clk);
      arvalid = 0;
      do_reset(1 + k / 3);
      rst_n = 1;
      arvalid = 1;
      araddr = (k % 2) ? 16'h0010 : mbx_addr((k + 1) % 4, 'h20);
      awvalid = 1;
      awaddr = (k % 2) ? 16'h0008 : mbx_addr(k % 4, 'h24);
      wvalid = 1;
      wdata = (k % 2) ? 32'h000A_5A5A : 32'h1234_0000 + k;
      wstrb = 4'hF;
      mbx_irq = 4'(k + 5);
      bready = 0;
      want = (k % 2) ? 32'h000F_FFFF : mbx_pattern(int'(araddr[14:0]));
      model_events();
      #1;
      if (!arready || !awready || !wready) fail("access in the first cycle after reset not accepted");
      @(negedge clk);
      arvalid = 0;
      awvalid = 0;
      wvalid = 0;
      mbx_irq = 0;
      rready = 1;
      bready = 1;
      got_r = 0;
      got_b = 0;
      for (int n = 0; n < 20 && !(got_r && got_b); n++) begin
        #1;
        if (rvalid && !got_r) begin
          got_r = 1;
          if (rdata !== want) fail($sformatf("read after reset: 0x%08h, expected 0x%08h", rdata, want));
        end
        if (bvalid) got_b = 1;
        @(negedge clk);
      end
      if (!(got_r && got_b)) fail("no response to the accesses after reset");
      rready = 0;
      bready = 0;
      model_write(awaddr, wdata, 4'hF);
      check_all();
      if (!(k % 2)) check_reg(awaddr);
    end
  endtask

  // Random register traffic against the model
  // XOR_SHARE and XOR_GROUP read and write, XOR_STATUS from the rebuild's
  // status, XOR_COUNT from its count pulses and their wrap at 65,536
  task automatic test_xor();
    check_reg(16'h002C);
    for (int k = 11; k <= 15; k++) begin
      repeat (3) wr(16'(4 * k), $urandom, 4'($urandom));
      check_reg(16'(4 * k));
    end
    wr(16'h002C, 0);
    check_reg(16'h002C);
    wr(16'h002C, 32'h0000_00FF);
    check_reg(16'h002C);
    wr(16'h0040, 32'hFFFF_FFFF);
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      xor_status = xor_status_t'($urandom);
      check_reg(16'h0040);
    end
    for (int i = 0; i < 200; i++) begin
      pulse_xor_count($urandom % NUM_QUEUES, 1'($urandom));
      if ($urandom % 8 == 0) check_reg(16'('h13C + 'h40 * ($urandom % NUM_QUEUES)));
    end
    // back-to-back pulses on one queue
    @(negedge clk);
    xor_count_valid = 1'b1;
    xor_count_queue = 3'd5;
    xor_count_ok = 1'b1;
    repeat (7) begin
      m_xor_pass[5]++;
      @(negedge clk);
    end
    xor_count_valid = 1'b0;
    wr(16'h017C, 32'hFFFF_FFFF);
    for (int q = 0; q < NUM_QUEUES; q++) check_reg(16'('h13C + 'h40 * q));
    @(negedge clk);
    xor_count_valid = 1'b1;
    xor_count_queue = 3'd2;
    xor_count_ok = 1'b0;
    repeat (65536 - int'(m_xor_fail[2]) + 3) begin
      m_xor_fail[2]++;
      @(negedge clk);
    end
    xor_count_valid = 1'b0;
    check_reg(16'h01BC);
    check_all();
  endtask

  // RSV_CAP: every field value with and without upper bits, partial
  // strobes, reset, and the reserved gap above it
  task automatic test_rsv_cap();
    logic [31:0] got;
    check_reg(16'h0044);
    for (int v = 0; v < 16; v++) begin
      wr(16'h0044, 32'(v));
      check_reg(16'h0044);
      check_outputs();
      wr(16'h0044, 32'hFFFF_FFF0 | 32'(v));
      check_reg(16'h0044);
      check_outputs();
    end

    // a byte 0 strobe of zero leaves the cap as it was
    wr(16'h0044, 32'h5);
    wr(16'h0044, 32'h0, 4'hE);
    check_reg(16'h0044);
    wr(16'h0044, 32'hFFFF_FFFF, 4'hE);
    check_reg(16'h0044);
    wr(16'h0044, 32'h0, 4'h0);
    check_reg(16'h0044);
    check_outputs();
    wr(16'h0044, 32'hFFFF_FF03, 4'h1);
    check_reg(16'h0044);
    wr(16'h0044, 32'h0000_0000, 4'h1);
    check_reg(16'h0044);
    wr(16'h0044, 32'h0000_000C, 4'h1);
    check_reg(16'h0044);
    check_outputs();
    for (int i = 0; i < 40; i++) begin
      wr(16'h0044, $urandom, 4'($urandom));
      check_reg(16'h0044);
      check_outputs();
    end

    // the gap up to the queue registers reads zero and keeps no write
    for (int a = 'h48; a < 'h100; a += 4) wr(16'(a), $urandom, 4'($urandom));
    for (int a = 'h48; a < 'h100; a += 4) begin
      axi_read(16'(a), got);
      if (got !== 32'h0) fail($sformatf("read 0x%04h in the reserved gap: got 0x%08h", a, got));
    end
    check_reg(16'h0044);

    wr(16'h0044, 32'h3);
    do_reset(2);
    rst_n = 1;
    check_all();
  endtask

  task automatic test_random();
    logic [15:0] a;
    for (int i = 0; i < 600; i++) begin
      case ($urandom % 7)
        0: a = 16'(4 * ($urandom % 19));
        1: a = 16'('h100 + 4 * ($urandom % 128));
        2: a = 16'('h400 + 4 * ($urandom % 32));
        3: a = 16'('h600 + 4 * ($urandom % 64));
        4: a = 16'('h800 + 4 * ($urandom % 128));
        5: a = mbx_addr($urandom % NUM_MBX, $urandom % 'h40);
        default: a = 16'($urandom & 16'hFFFC);
      endcase
      if ($urandom % 5 == 0) begin
        int q;
        q = $urandom % NUM_QUEUES;
        qstat[q].state = qstate_e'($urandom);
        qstat[q].sq_head = 10'($urandom);
        qstat[q].cq_tail = 10'($urandom);
      end
      if ($urandom % 7 == 0) pulse_events(8'($urandom), 8'($urandom & $urandom), 8'($urandom & $urandom),
                                          8'($urandom & $urandom), 4'($urandom));
      chan_busy = 4'($urandom);
      chan_rst_busy = 4'($urandom);
      xor_status = xor_status_t'($urandom);
      if ($urandom % 6 == 0) pulse_xor_count($urandom % NUM_QUEUES, 1'($urandom));
      if ($urandom % 20 == 0) a = 16'h0040;
      if ($urandom % 2) axi_write(a, $urandom, 4'($urandom), $urandom % 4, $urandom % 4);
      else check_reg(a);
    end
    check_all();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    awaddr = 0;
    araddr = 0;
    wdata = 0;
    wstrb = 0;
    q_disable = 0;
    cpl_irq = 0;
    fetch_halt = 0;
    cq_halt = 0;
    mbx_irq = 0;
    xor_status = '0;
    xor_count_valid = 0;
    xor_count_queue = 0;
    xor_count_ok = 0;
    side_pipe_valid = '{1'b0, 1'b0, 1'b0};
    side_last_write = -1;
    chan_busy = 4'h5;
    chan_rst_busy = 4'hA;
    for (int q = 0; q < NUM_QUEUES; q++) qstat[q] = '{sq_head: 10'(3 * q + 1), cq_tail: 10'(q), state: QS_DISABLED};
    do_reset(4);
    rst_n = 1;

    $display("%0t test_reset_values", $time);
    test_reset_values();
    $display("%0t test_read_write", $time);
    test_read_write();
    $display("%0t test_queue_rules", $time);
    test_queue_rules();
    $display("%0t test_ctrl_abort", $time);
    test_ctrl_abort();
    $display("%0t test_irq", $time);
    test_irq();
    $display("%0t test_w1c_race", $time);
    test_w1c_race();
    $display("%0t test_concurrent", $time);
    test_concurrent();
    $display("%0t test_stream", $time);
    test_stream();
    $display("%0t test_mid_reset", $time);
    test_mid_reset();
    $display("%0t test_mbx_access", $time);
    test_mbx_access();
    $display("%0t test_mbx_write_timing", $time);
    test_mbx_write_timing();
    $display("%0t test_mbx_mixed", $time);
    test_mbx_mixed();
    $display("%0t test_mbx_irq", $time);
    test_mbx_irq();
    $display("%0t test_mbx_reset", $time);
    test_mbx_reset();
    $display("%0t test_xor", $time);
    test_xor();
    $display("%0t test_rsv_cap", $time);
    test_rsv_cap();
    $display("%0t test_random", $time);
    test_random();

    repeat (5) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
