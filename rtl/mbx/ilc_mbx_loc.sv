// Locator runs of the mailbox slots: requests to the decoder pool and the matching of its answers.
module ilc_mbx_loc
  import ilc_pkg::*;
  import ilc_mbx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SLOTS
    input logic [ SLOT_W-1:0] i_slot      [NUM_MBX],
    input logic [QUEUE_W-1:0] i_queue     [NUM_MBX],
    input logic               i_fill,
    input logic [  MBX_W-1:0] i_fill_mslot,

    // LOCATOR RUNS
    output logic               o_loc_req,
    output logic [QUEUE_W-1:0] o_loc_q,
    output logic [ SLOT_W-1:0] o_loc_slot,
    input  logic               i_loc_grant,
    input  logic               i_loc_synd_valid,
    input  logic [ SLOT_W-1:0] i_loc_synd_slot,
    input  logic               i_loc_res_valid,
    input  logic [ SLOT_W-1:0] i_loc_res_slot,
    input  logic               i_loc_res_fail,
    input  logic [        6:0] i_loc_res_degree,

    // ANSWERS
    output logic     [NUM_MBX-1:0] o_synd_hit,
    output logic     [  MBX_W-1:0] o_synd_mslot,
    output logic     [NUM_MBX-1:0] o_res_hit,
    output logic     [  MBX_W-1:0] o_res_mslot,
    output loc_sum_t               o_loc       [NUM_MBX]
);

  logic     [NUM_MBX-1:0] pend_r;  // run still to ask for
  logic     [NUM_MBX-1:0] run_r;  // granted, result not back
  logic                   req_r;
  logic     [  MBX_W-1:0] mslot_r;
  logic     [QUEUE_W-1:0] loc_q_r;
  logic     [ SLOT_W-1:0] loc_slot_r;
  logic                   load;
  logic     [  MBX_W-1:0] next;
  logic     [  MBX_W-1:0] rr_r;
  loc_sum_t               loc_r                              [NUM_MBX];

  // Pending runs round-robin
  always_comb begin
    next = rr_r;
    for (int k = NUM_MBX - 1; k >= 0; k--) begin
      logic [MBX_W-1:0] m;
      m = rr_r + MBX_W'(k);
      if (pend_r[m]) next = m;
    end
  end

  assign load = !req_r && (pend_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
      run_r  <= '0;
      req_r  <= 1'b0;
      rr_r   <= '0;
    end else begin
      if (load) begin
        req_r <= 1'b1;
        rr_r  <= next + MBX_W'(1);
      end else if (i_loc_grant) begin
        req_r <= 1'b0;
      end
      for (int m = 0; m < NUM_MBX; m++) begin
        if (i_fill && i_fill_mslot == MBX_W'(m)) pend_r[m] <= 1'b1;
        else if (load && next == MBX_W'(m)) pend_r[m] <= 1'b0;
        if (req_r && i_loc_grant && mslot_r == MBX_W'(m)) run_r[m] <= 1'b1;
        else if (o_res_hit[m]) run_r[m] <= 1'b0;
      end
    end
  end

  // The queue and buffer slot are copied when the request is loaded, so the
  // pool sees only flops. Both hold while the slot waits in FILL.
  always_ff @(posedge i_clk) begin
    if (load) begin
      mslot_r    <= next;
      loc_q_r    <= i_queue[next];
      loc_slot_r <= i_slot[next];
    end
  end

  assign o_loc_req = req_r;
  assign o_loc_q = loc_q_r;
  assign o_loc_slot = loc_slot_r;

  // ANSWERS
  always_comb begin
    o_synd_mslot = '0;
    o_res_mslot  = '0;
    for (int m = 0; m < NUM_MBX; m++) begin
      o_synd_hit[m] = i_loc_synd_valid && run_r[m] && (i_slot[m] == i_loc_synd_slot);
      o_res_hit[m]  = i_loc_res_valid && run_r[m] && (i_slot[m] == i_loc_res_slot);
      if (o_synd_hit[m]) o_synd_mslot = MBX_W'(m);
      if (o_res_hit[m]) o_res_mslot = MBX_W'(m);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MBX; m++) begin
      if (o_res_hit[m]) begin
        loc_r[m].fail   <= i_loc_res_fail;
        loc_r[m].degree <= i_loc_res_degree;
      end
    end
  end

  assign o_loc = loc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_synd_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loc_synd_valid |-> $onehot(o_synd_hit))
  else $error("ilc_mbx_loc: locator syndromes for slot %0d without a run", i_loc_synd_slot);
  a_res_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loc_res_valid |-> $onehot(o_res_hit))
  else $error("ilc_mbx_loc: locator result for slot %0d without a run", i_loc_res_slot);
  a_loc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_loc_req && !i_loc_grant) |=> (o_loc_req && $stable(
      o_loc_q
  ) && $stable(
      o_loc_slot
  )))
  else $error("ilc_mbx_loc: locator request changed before its grant");
  a_loc_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_req |-> (o_loc_q == i_queue[mslot_r] && o_loc_slot == i_slot[mslot_r]))
  else $error("ilc_mbx_loc: locator request holds a stale slot");
  a_loc_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loc_grant |-> o_loc_req)
  else $error("ilc_mbx_loc: locator grant without a request");
`endif

endmodule
