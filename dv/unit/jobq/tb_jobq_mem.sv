// AXI read memory for the job manager testbench: random latency and ready, error and delay ranges.
module tb_jobq_mem
  import ilc_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_arvalid,
  output logic              o_arready,
  input  logic [AXI_AW-1:0] i_araddr,
  input  logic [7:0]        i_arlen,
  output logic              o_rvalid,
  input  logic              i_rready,
  output logic [AXI_DW-1:0] o_rdata,
  output logic [1:0]        o_rresp,
  output logic              o_rlast
);

  typedef struct {
    bit [31:0] addr;
    int        len;
    longint    t_ready;
    bit        slow;
  } burst_t;

  bit [31:0]   mem [int unsigned];
  int unsigned err_lo [$];
  int unsigned err_hi [$];
  int unsigned slow_lo [$];
  int unsigned slow_hi [$];
  int          slow_cycles = 0;
  longint      slow_ar_cyc = -1;                    // first slow read taken, kept until cleared
  longint      slow_end_cyc = -1;                   // last beat of the last slow read
  int          lat_min = 4;
  int          lat_max = 30;
  int          ar_ready_pct = 70;
  int          r_valid_pct = 80;
  longint      cyc = 0;
  int          reads = 0;
  burst_t      bursts [$];
  int          beat;

  // HOST MEMORY ACCESS
  function automatic void write32(bit [31:0] addr, bit [31:0] data);
    mem[addr >> 2] = data;
  endfunction

  function automatic bit [31:0] read32(bit [31:0] addr);
    if (mem.exists(addr >> 2)) return mem[addr >> 2];
    return 32'hDEAD_BEEF;
  endfunction

  function automatic bit in_ranges(bit [31:0] addr, ref int unsigned lo [$], ref int unsigned hi [$]);
    foreach (lo[i]) begin
      if (addr >= lo[i] && addr < hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void add_error(bit [31:0] lo, bit [31:0] hi);
    err_lo.push_back(lo);
    err_hi.push_back(hi);
  endfunction

  function automatic void add_slow(bit [31:0] lo, bit [31:0] hi);
    slow_lo.push_back(lo);
    slow_hi.push_back(hi);
  endfunction

  function automatic void clear_ranges();
    err_lo.delete();
    err_hi.delete();
    slow_lo.delete();
    slow_hi.delete();
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Reads are answered in order, as the block uses one ID.
  always @(posedge i_clk) begin
    cyc <= cyc + 1;
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      o_rresp <= 2'b00;
      bursts.delete();
      beat = 0;
    end else begin
      if (i_arvalid && o_arready) begin
        burst_t b;
        if (int'(i_araddr[11:4]) + int'(i_arlen) > 255) $error("mem: read burst at %h crosses 4 KiB", i_araddr);
        if (i_arlen > 8'd15) $error("mem: read burst longer than 16 beats");
        if (i_araddr[3:0] != 4'd0) $error("mem: read address %h not beat aligned", i_araddr);
        b.addr = i_araddr;
        b.len = int'(i_arlen) + 1;
        b.t_ready = cyc + rand_range(lat_min, lat_max);
        b.slow = in_ranges(i_araddr, slow_lo, slow_hi);
        if (b.slow) begin
          b.t_ready += slow_cycles;
          if (slow_ar_cyc < 0) slow_ar_cyc = cyc;
        end
        if (bursts.size() > 0 && bursts[$].t_ready > b.t_ready) b.t_ready = bursts[$].t_ready;
        bursts.push_back(b);
        reads++;
      end
      o_arready <= (rand_range(0, 99) < ar_ready_pct);

      if (o_rvalid && i_rready) begin
        o_rvalid <= 1'b0;
        beat++;
        if (o_rlast) begin
          if (bursts[0].slow) slow_end_cyc = cyc;
          void'(bursts.pop_front());
          beat = 0;
        end
      end
      if ((!o_rvalid || i_rready) && bursts.size() > 0 && bursts[0].t_ready <= cyc &&
          (rand_range(0, 99) < r_valid_pct)) begin
        bit [31:0] a;
        a = bursts[0].addr + 32'(beat * 16);
        o_rvalid <= 1'b1;
        for (int k = 0; k < 4; k++) o_rdata[32*k+:32] <= read32(a + 32'(4 * k));
        o_rresp <= in_ranges(a, err_lo, err_hi) ? 2'b10 : 2'b00;
        o_rlast <= (beat == bursts[0].len - 1);
      end
    end
  end

endmodule
