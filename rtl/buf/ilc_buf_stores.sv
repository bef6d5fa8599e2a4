// Syndrome store and metadata side store of the buffer.
module ilc_buf_stores
  import ilc_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic [NUM_CHAN-1:0]  i_snap_valid,
  output logic [NUM_CHAN-1:0]  o_snap_ready,
  input  logic [SLOT_W-1:0]    i_snap_slot [NUM_CHAN],
  input  logic [SYND_BITS-1:0] i_snap_synd [NUM_CHAN],
  input  logic                 i_sread_valid,
  output logic                 o_sread_ready,
  input  logic [SLOT_W-1:0]    i_sread_slot,
  output logic                 o_sread_rvalid,
  output logic [SYND_BITS-1:0] o_sread_data,
  input  logic                 i_sread2_valid,
  output logic                 o_sread2_ready,
  input  logic [SLOT_W-1:0]    i_sread2_slot,
  output logic                 o_sread2_rvalid,
  output logic [SYND_BITS-1:0] o_sread2_data,
  input  logic [NUM_CHAN-1:0]  i_meta_valid,
  output logic [NUM_CHAN-1:0]  o_meta_ready,
  input  meta_wr_t             i_meta [NUM_CHAN],
  input  logic                 i_mread_valid,
  input  logic [SLOT_W-1:0]    i_mread_slot,
  output logic                 o_mread_rvalid,
  output meta_t                o_mread_data
);

  localparam int SYND_SLICES = 8;
  localparam int SLICE_BITS = SYND_BITS / SYND_SLICES;

  function automatic logic [NUM_CHAN-1:0] rr_pick(logic [NUM_CHAN-1:0] req,
                                                  logic [CHAN_W-1:0] ptr);
    logic [2*NUM_CHAN-1:0] twice;
    logic [NUM_CHAN-1:0]   grant;
    logic                  found;
    twice = {req, req} >> ptr;
    grant = '0;
    found = 1'b0;
    for (int k = 0; k < NUM_CHAN; k++) begin
      if (!found && twice[k]) begin
        grant[CHAN_W'(k) + ptr] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic logic [CHAN_W-1:0] next_ptr(logic [NUM_CHAN-1:0] grant,
                                                 logic [CHAN_W-1:0] ptr);
    logic [CHAN_W-1:0] n;
    n = ptr;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (grant[c]) n = CHAN_W'(c) + 1'b1;
    end
    return n;
  endfunction

  // SYNDROME STORE
  // A read taken in cycle t uses the RAM in t + 1, so snapshots are held off
  // in that cycle. Snapshots otherwise go first, which keeps the wait of a
  // channel's snapshot under five cycles. The two readers alternate when both
  // wait.
  logic [CHAN_W-1:0]    snap_ptr_r;
  logic [NUM_CHAN-1:0]  snap_grant;
  logic                 read2_first_r;
  logic                 sread_take;
  logic                 sread2_take;
  logic                 sread_a_r;
  logic                 sread2_a_r;
  logic                 sread1_b_r;
  logic                 sread2_b_r;
  logic [SLOT_W-1:0]    sread_slot_r;
  logic                 synd_en;
  logic                 synd_we;
  logic [SLOT_W-1:0]    synd_addr;
  logic [SYND_BITS-1:0] synd_wdata;
  logic [SYND_BITS-1:0] synd_rdata;

  assign snap_grant = sread_a_r ? '0 : rr_pick(i_snap_valid, snap_ptr_r);
  assign o_snap_ready = snap_grant;
  assign o_sread_ready = (i_snap_valid == '0) && !(i_sread2_valid && read2_first_r);
  assign o_sread2_ready = (i_snap_valid == '0) && !(i_sread_valid && !read2_first_r);
  assign sread_take = i_sread_valid && o_sread_ready;
  assign sread2_take = i_sread2_valid && o_sread2_ready;

  always_comb begin
    synd_we = snap_grant != '0;
    synd_en = sread_a_r || synd_we;
    synd_addr = sread_a_r ? sread_slot_r : '0;
    synd_wdata = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (snap_grant[c]) begin
        synd_addr = synd_addr | i_snap_slot[c];
        synd_wdata = synd_wdata | i_snap_synd[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_ptr_r <= '0;
      read2_first_r <= 1'b0;
      sread_a_r <= 1'b0;
      sread2_a_r <= 1'b0;
      sread1_b_r <= 1'b0;
      sread2_b_r <= 1'b0;
    end else begin
      snap_ptr_r <= next_ptr(snap_grant, snap_ptr_r);
      if (sread_take) read2_first_r <= 1'b1;
      if (sread2_take) read2_first_r <= 1'b0;
      sread_a_r <= sread_take || sread2_take;
      sread2_a_r <= sread2_take;
      sread1_b_r <= sread_a_r && !sread2_a_r;
      sread2_b_r <= sread2_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sread_take) sread_slot_r <= i_sread_slot;
    if (sread2_take) sread_slot_r <= i_sread2_slot;
  end

  for (genvar k = 0; k < SYND_SLICES; k++) begin : g_synd_slice
    ilc_ram_1p #(
      .WIDTH (SLICE_BITS),
      .DEPTH (NUM_SLOTS)
    ) u_ram (
      .i_clk   (i_clk),
      .i_en    (synd_en),
      .i_we    (synd_we),
      .i_addr  (synd_addr),
      .i_wdata (synd_wdata[SLICE_BITS*k+:SLICE_BITS]),
      .o_rdata (synd_rdata[SLICE_BITS*k+:SLICE_BITS])
    );
  end

  assign o_sread_rvalid = sread1_b_r;
  assign o_sread_data = synd_rdata;
  assign o_sread2_rvalid = sread2_b_r;
  assign o_sread2_data = synd_rdata;

  // METADATA STORE
  logic [CHAN_W-1:0]    meta_ptr_r;
  logic [NUM_CHAN-1:0]  meta_grant;
  logic                 meta_we;
  logic [SLOT_W-1:0]    meta_waddr;
  meta_t                meta_wdata;
  logic                 mread_a_r;
  logic                 mread_b_r;
  logic [SLOT_W-1:0]    mread_slot_r;
  logic                 meta_rebuild;
  logic                 meta_acc;
  meta_t                meta_in;
  logic                 acc_valid_r;
  logic [SLOT_W-1:0]    acc_slot_r;
  meta_t                acc_r;  // last entry written by a rebuild member

  assign meta_grant = rr_pick(i_meta_valid, meta_ptr_r);
  assign o_meta_ready = meta_grant;

  always_comb begin
    meta_we = meta_grant != '0;
    meta_waddr = '0;
    meta_in = '0;
    meta_rebuild = 1'b0;
    meta_acc = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (meta_grant[c]) begin
        meta_waddr = meta_waddr | i_meta[c].slot;
        meta_in = meta_in | i_meta[c].meta;
        meta_rebuild = meta_rebuild | i_meta[c].rebuild;
        meta_acc = meta_acc | i_meta[c].acc;
      end
    end
  end

  // ACCUMULATE
  // One rebuild runs at a time and its members write in turn, so a copy of
  // the entry last written by a member stands in for a read of the RAM.
  always_comb begin
    meta_wdata = meta_in;
    if (meta_acc) begin
      meta_wdata.word0 = acc_r.word0 ^ meta_in.word0;
      meta_wdata.word1 = acc_r.word1 ^ meta_in.word1;
      meta_wdata.dbl = acc_r.dbl || meta_in.dbl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else if (meta_we && meta_rebuild) begin
      acc_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_we && meta_rebuild) begin
      acc_slot_r <= meta_waddr;
      acc_r <= meta_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_ptr_r <= '0;
      mread_a_r <= 1'b0;
      mread_b_r <= 1'b0;
    end else begin
      meta_ptr_r <= next_ptr(meta_grant, meta_ptr_r);
      mread_a_r <= i_mread_valid;
      mread_b_r <= mread_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mread_valid) mread_slot_r <= i_mread_slot;
  end

  ilc_ram_1r1w #(
    .WIDTH ($bits(meta_t)),
    .DEPTH (NUM_SLOTS)
  ) u_meta_ram (
    .i_clk   (i_clk),
    .i_we    (meta_we),
    .i_waddr (meta_waddr),
    .i_wdata (meta_wdata),
    .i_re    (mread_a_r),
    .i_raddr (mread_slot_r),
    .o_rdata (o_mread_data)
  );

  assign o_mread_rvalid = mread_b_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_acc_entry: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (meta_we && meta_acc) |-> (meta_rebuild && acc_valid_r && meta_waddr == acc_slot_r))
    else $error("ilc_buf_stores: accumulate write without the rebuild's first entry");
  initial begin
    if (SLICE_BITS * SYND_SLICES != SYND_BITS) $fatal(1, "ilc_buf_stores: slices do not cover the syndromes");
  end

  a_sread_latency: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sread_take |-> ##2 o_sread_rvalid)
    else $error("ilc_buf_stores: syndrome read not answered two cycles after acceptance");
  a_sread2_latency: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sread2_take |-> ##2 o_sread2_rvalid)
    else $error("ilc_buf_stores: second syndrome read not answered two cycles after acceptance");
  a_one_reader: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(sread_take && sread2_take))
    else $error("ilc_buf_stores: both syndrome readers taken in one cycle");
  a_mread_latency: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mread_valid |-> ##2 o_mread_rvalid)
    else $error("ilc_buf_stores: metadata read not answered two cycles later");
  a_synd_port_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(sread_a_r && synd_we))
    else $error("ilc_buf_stores: syndrome RAM read and written in one cycle");
  a_snap_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    synd_en |-> (int'(synd_addr) < NUM_SLOTS))
    else $error("ilc_buf_stores: syndrome store address out of range");
`endif

endmodule
