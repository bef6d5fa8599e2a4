// Streams a mailbox slot's position list to the pool's apply port.
module ilc_mbx_apply
  import ilc_pkg::*;
  import ilc_mbx_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [SLOT_W-1:0] i_slot [NUM_MBX],

    // ACCEPTED APPLY COMMANDS
    input logic             i_start,
    input logic [MBX_W-1:0] i_start_mslot,
    input logic [CNT_W-1:0] i_start_count,

    // POSITION STORE READS
    output logic              o_pos_req,
    output logic [POS_AW-1:0] o_pos_raddr,
    input  logic              i_pos_gnt,
    input  logic [ POS_W-1:0] i_pos_rdata,

    // POOL APPLY PORT
    output logic              o_apply_valid,
    input  logic              i_apply_ready,
    output logic [SLOT_W-1:0] o_apply_slot,
    output logic              o_apply_pos_valid,
    input  logic              i_apply_pos_ready,
    output logic [ POS_W-1:0] o_apply_pos,
    output logic              o_apply_pos_last
);

  localparam int FIFO_DEPTH = 4;
  localparam int FCNT_W = $clog2(FIFO_DEPTH + 1);

  // PENDING APPLIES
  logic [NUM_MBX-1:0] pend_r;
  logic [  CNT_W-1:0] pend_count_r[NUM_MBX];
  logic               start;
  logic [  MBX_W-1:0] start_mslot;

  always_comb begin
    start_mslot = '0;
    for (int m = NUM_MBX - 1; m >= 0; m--) begin
      if (pend_r[m]) start_mslot = MBX_W'(m);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MBX; m++) begin
        if (i_start && i_start_mslot == MBX_W'(m)) pend_r[m] <= 1'b1;
        else if (start && start_mslot == MBX_W'(m)) pend_r[m] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) pend_count_r[i_start_mslot] <= i_start_count;
  end

  // CURRENT APPLY
  logic              busy_r;
  logic              offered_r;  // apply handshake still to do
  logic [ MBX_W-1:0] mslot_r;
  logic [SLOT_W-1:0] slot_r;
  logic [ CNT_W-1:0] count_r;
  logic [ CNT_W-1:0] read_idx_r;
  logic [ CNT_W-1:0] out_idx_r;
  logic              read_r;  // position read answered this cycle
  logic              pos_take;
  logic              pos_end;

  assign start = !busy_r && (pend_r != '0);
  assign pos_take = o_apply_pos_valid && i_apply_pos_ready;
  assign pos_end = pos_take && o_apply_pos_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      offered_r <= 1'b0;
    end else begin
      if (start) busy_r <= 1'b1;
      else if (pos_end) busy_r <= 1'b0;
      if (start) offered_r <= 1'b1;
      else if (i_apply_ready) offered_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      mslot_r <= start_mslot;
      slot_r  <= i_slot[start_mslot];
      count_r <= pend_count_r[start_mslot];
    end
  end

  // PREFETCH
  // Register reads own the position store, so positions are read ahead into
  // a small FIFO whenever its port is free.
  logic [FCNT_W-1:0] fifo_count;
  logic              fifo_empty;
  logic              fifo_full;
  logic              room;

  assign room = (int'(fifo_count) + int'(read_r)) < FIFO_DEPTH;
  assign o_pos_req = busy_r && (read_idx_r != count_r) && room && i_rst_n;
  assign o_pos_raddr = {mslot_r, PIDX_W'(read_idx_r)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
      read_idx_r <= '0;
      out_idx_r <= '0;
    end else begin
      read_r <= o_pos_req && i_pos_gnt;
      if (start) read_idx_r <= '0;
      else if (o_pos_req && i_pos_gnt) read_idx_r <= read_idx_r + CNT_W'(1);
      if (start) out_idx_r <= '0;
      else if (pos_take) out_idx_r <= out_idx_r + CNT_W'(1);
    end
  end

  ilc_fifo #(
      .WIDTH(POS_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (read_r),
      .i_data (i_pos_rdata),
      .o_full (fifo_full),
      .i_pop  (pos_take),
      .o_data (o_apply_pos),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // POOL PORT
  // The request and its slot come straight from flops. A pending offer
  // implies busy_r, and the slot is held while it is APPLYING.
  assign o_apply_valid = offered_r;
  assign o_apply_slot = slot_r;
  assign o_apply_pos_valid = busy_r && !offered_r && !fifo_empty && i_rst_n;
  assign o_apply_pos_last = (out_idx_r == count_r - CNT_W'(1));

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_start_count != '0 && int'(i_start_count) <= MBX_POS_MAX))
  else $error("ilc_mbx_apply: apply of %0d positions", i_start_count);
  a_start_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !pend_r[i_start_mslot] && !(busy_r && mslot_r == i_start_mslot))
  else $error("ilc_mbx_apply: second apply of mailbox slot %0d", i_start_mslot);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> !fifo_full)
  else $error("ilc_mbx_apply: position FIFO overflow");
  a_apply_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_valid && !i_apply_ready) |=> (o_apply_valid && $stable(
      o_apply_slot
  )))
  else $error("ilc_mbx_apply: apply request changed before it was taken");
  a_apply_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply_valid |-> (busy_r && o_apply_slot == i_slot[mslot_r]))
  else $error("ilc_mbx_apply: apply request holds a stale slot");
  a_pos_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_apply_pos_valid && !i_apply_pos_ready) |=>
      (o_apply_pos_valid && $stable(
      o_apply_pos
  ) && $stable(
      o_apply_pos_last
  )))
  else $error("ilc_mbx_apply: position changed before it was taken");
  a_pos_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_take |-> (out_idx_r < count_r))
  else $error("ilc_mbx_apply: more positions than the count");
`endif

endmodule
