// AXI4 memory slave over the sparse host memory, with random timing and error ranges.
module ilc_tb_axi_mem (
  input  logic         clk,
  input  logic         rst_n,

  input  logic         awvalid,
  output logic         awready,
  input  logic [3:0]   awid,
  input  logic [31:0]  awaddr,
  input  logic [7:0]   awlen,
  input  logic [2:0]   awsize,
  input  logic [1:0]   awburst,
  input  logic         wvalid,
  output logic         wready,
  input  logic [127:0] wdata,
  input  logic [15:0]  wstrb,
  input  logic         wlast,
  output logic         bvalid,
  input  logic         bready,
  output logic [3:0]   bid,
  output logic [1:0]   bresp,
  input  logic         arvalid,
  output logic         arready,
  input  logic [3:0]   arid,
  input  logic [31:0]  araddr,
  input  logic [7:0]   arlen,
  input  logic [2:0]   arsize,
  input  logic [1:0]   arburst,
  output logic         rvalid,
  input  logic         rready,
  output logic [3:0]   rid,
  output logic [127:0] rdata,
  output logic [1:0]   rresp,
  output logic         rlast
);

  import ilc_tb_env_pkg::*;
  import ilc_tb_sb_pkg::*;

  typedef struct {
    int unsigned     addr;
    int              len;
    longint unsigned due;
    bit              error;
  } rd_req_t;

  typedef struct {
    wr_burst         burst;
    longint unsigned due;
    bit              error;
  } b_req_t;

  rd_req_t rd_q[$];
  int rd_beat;
  wr_burst w_q[$];
  int w_beat;
  bit w_error;
  b_req_t b_q[$];
  int open_writes;
  int max_open_writes;
  longint unsigned now;
  int reads;
  int writes;

  function automatic bit chance(int pct);
    return pct >= 100 || int'($urandom_range(99)) < pct;
  endfunction

  function automatic void check_burst(string ch, logic [3:0] id, logic [31:0] addr,
                                      logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    if ($isunknown({id, addr, len, size, burst})) tb_error($sformatf("axi %s: unknown fields", ch));
    if (id != 0) tb_error($sformatf("axi %s: id %0d", ch, id));
    if (size != 3'd4) tb_error($sformatf("axi %s: size %0d", ch, size));
    if (burst != 2'd1) tb_error($sformatf("axi %s: burst type %0d", ch, burst));
    if (len > 8'd15) tb_error($sformatf("axi %s: %0d beats", ch, len + 1));
    if (((addr & ~32'hF) + 16 * (len + 1) - 1) >> 12 != addr >> 12)
      tb_error($sformatf("axi %s: burst at %08h of %0d beats crosses 4 KiB", ch, addr, len + 1));
  endfunction

  initial begin
    awready = 0;
    wready = 0;
    bvalid = 0;
    arready = 0;
    rvalid = 0;
    bid = 0;
    bresp = 0;
    rid = 0;
    rdata = 0;
    rresp = 0;
    rlast = 0;
  end

  always @(posedge clk) begin
    now = now + 1;
    if (!rst_n) begin
      rd_q.delete();
      w_q.delete();
      b_q.delete();
      rd_beat = 0;
      w_beat = 0;
      open_writes = 0;
      awready <= 0;
      wready <= 0;
      bvalid <= 0;
      arready <= 0;
      rvalid <= 0;
      rlast <= 0;
    end else begin
      // AR
      if (arvalid === 1'b1 && arready) begin
        rd_req_t r;
        int slow;
        check_burst("AR", arid, araddr, arlen, arsize, arburst);
        if (!sb.read_allowed(araddr, int'(arlen) + 1))
          tb_error($sformatf("axi AR: read of %0d beats at %08h outside every ring and segment list",
                 arlen + 1, araddr));
        r.addr = araddr;
        r.len = arlen;
        slow = axi_knobs.slow_read(araddr & ~32'hF, 16 * (int'(arlen) + 1));
        if (slow >= 0)
          r.due = now + $urandom_range(axi_knobs.slow_reads[slow].lat_max,
                                       axi_knobs.slow_reads[slow].lat_min);
        else
          r.due = now + $urandom_range(axi_knobs.r_lat_max, axi_knobs.r_lat_min);
        rd_log.on_ar(araddr, int'(arlen) + 1, now, slow >= 0);
        r.error = mem.is_error(araddr & ~32'hF, 16 * (int'(arlen) + 1), 0);
        rd_q.push_back(r);
        reads++;
      end

      // R
      if (rvalid && rready === 1'b1) begin
        rd_beat++;
        if (rlast) begin
          rd_log.on_rlast(now);
          void'(rd_q.pop_front());
          rd_beat = 0;
        end
      end
      if (!rvalid || rready === 1'b1) begin
        if (rd_q.size() > 0 && rd_q[0].due <= now && chance(100 - axi_knobs.r_gap_pct)) begin
          logic [127:0] word;
          int unsigned base;
          base = (rd_q[0].addr & ~32'hF) + 16 * rd_beat;
          for (int k = 0; k < 16; k++) word[8*k +: 8] = mem.read_byte(base + k);
          rvalid <= 1;
          rdata <= word;
          rresp <= rd_q[0].error ? 2'b10 : 2'b00;
          rlast <= rd_beat == rd_q[0].len;
          rid <= 0;
        end else begin
          rvalid <= 0;
          rlast <= 0;
        end
      end

      // AW
      if (awvalid === 1'b1 && awready) begin
        wr_burst b;
        check_burst("AW", awid, awaddr, awlen, awsize, awburst);
        b = sb.on_aw(awaddr, awlen);
        w_q.push_back(b);
        open_writes++;
        if (open_writes > max_open_writes) max_open_writes = open_writes;
        if (open_writes > 16) tb_error($sformatf("axi AW: %0d write bursts outstanding", open_writes));
        writes++;
      end

      // W
      if (wvalid === 1'b1 && wready) begin
        wr_burst b;
        int unsigned base;
        b = w_q[0];
        base = (b.addr & ~32'hF) + 16 * w_beat;
        if ($isunknown(wstrb)) tb_error($sformatf("axi W: unknown strobes"));
        if (w_beat == 0 && (wstrb & ((16'd1 << b.addr[3:0]) - 1)) != 0)
          tb_error($sformatf("axi W: strobes %04h below the start address %08h", wstrb, b.addr));
        if (wlast !== (w_beat == b.len))
          tb_error($sformatf("axi W: WLAST %b on beat %0d of %0d", wlast, w_beat, b.len + 1));
        if (mem.is_error(base, 16, 1)) w_error = 1;
        for (int k = 0; k < 16; k++) begin
          if (wstrb[k]) sb.on_write_byte(b, base + k, wdata[8*k +: 8]);
        end
        w_beat++;
        if (w_beat > b.len) begin
          b_req_t r;
          r.burst = b;
          r.due = now + $urandom_range(axi_knobs.b_lat_max, axi_knobs.b_lat_min);
          r.error = w_error;
          b_q.push_back(r);
          void'(w_q.pop_front());
          w_beat = 0;
          w_error = 0;
        end
      end else if (wvalid === 1'b1 && w_q.size() == 0 && !(awvalid === 1'b1 && awready)) begin
        tb_error($sformatf("axi W: data beat before its AW"));
      end

      // B
      if (bvalid && bready === 1'b1) begin
        sb.on_b(b_q[0].burst, b_q[0].error);
        void'(b_q.pop_front());
        open_writes--;
      end
      if (!bvalid || bready === 1'b1) begin
        if (b_q.size() > 0 && b_q[0].due <= now && (bvalid == 0 || b_q.size() > 0)) begin
          bvalid <= 1;
          bresp <= b_q[0].error ? 2'b10 : 2'b00;
          bid <= 0;
        end else begin
          bvalid <= 0;
        end
      end

      awready <= chance(axi_knobs.aw_ready_pct);
      arready <= chance(axi_knobs.ar_ready_pct);
      wready <= chance(axi_knobs.w_ready_pct) && (w_q.size() > 0 || (awvalid === 1'b1 && awready));
    end
  end

endmodule
