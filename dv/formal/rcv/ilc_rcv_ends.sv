// Sector ends of one slot of the recovery controller.
module ilc_rcv_ends
  import ilc_pkg::*;
#(
  parameter int BOUND = 400,                    // entry to free or writer take, in cycles
  parameter int SEND_BOUND = 64                 // free to the pop of its sector end
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [SLOT_W-1:0]     i_track,

  input  sect_ctx_t             i_slot_ctx [NUM_SLOTS],
  input  logic [NUM_CHAN-1:0]   i_res_valid,
  input  synd_res_t             i_res [NUM_CHAN],
  input  logic                  o_rec_valid,
  input  logic                  i_rec_ready,
  input  rec_t                  o_rec,
  input  logic                  o_send_valid,
  input  logic                  i_send_ready,
  input  sect_end_t             o_send,
  input  logic                  o_free_valid,
  input  logic [SLOT_W-1:0]     o_free_slot
);

  localparam int AGE_W = $clog2(BOUND + SEND_BOUND + 2);
  localparam int CNT_W = 4;

  // EVENTS OF THE TRACKED SLOT
  sect_ctx_t         ctx;
  logic              entry;
  logic              passed;
  logic              freed;
  logic              taken;
  logic              popped;

  always_comb begin
    ctx = i_slot_ctx[i_track];
    entry = 1'b0;
    passed = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_res_valid[c] && i_res[c].slot == i_track && i_res[c].rkind == RK_NORMAL) begin
        entry = 1'b1;
        passed = i_res[c].zero && ctx.mode.kind != KIND_SCRUB;
      end
    end
    freed = o_free_valid && o_free_slot == i_track;
    taken = o_rec_valid && i_rec_ready && o_rec.slot == i_track;
    popped = o_send_valid && i_send_ready;
  end

  // HELD BY THE CONTROLLER
  // A clean first read goes straight to the writer's pass FIFO and never
  // reaches the controller.
  logic              held_r;
  logic [AGE_W-1:0]  age_r;
  logic [JOB_W-1:0]  job_r;
  logic [SECT_W-1:0] rel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      age_r <= '0;
    end else if (entry) begin
      held_r <= !passed;
      age_r <= '0;
      job_r <= ctx.job;
      rel_r <= ctx.rel;
    end else if (freed || taken) begin
      held_r <= 1'b0;
    end else if (held_r && age_r != '1) begin
      age_r <= age_r + 1'b1;
    end
  end

  // SECTOR-END QUEUE
  // Every free by the controller queues one sector end. The tracked end is
  // followed by its place in the queue, and only one is followed at a time.
  logic [CNT_W-1:0]  pend_r;
  logic              sending_r;
  logic [CNT_W-1:0]  ahead_r;
  logic [AGE_W-1:0]  send_age_r;
  logic [JOB_W-1:0]  send_job_r;
  logic [SECT_W-1:0] send_rel_r;
  logic              own_pop;

  assign own_pop = sending_r && popped && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
      sending_r <= 1'b0;
      ahead_r <= '0;
      send_age_r <= '0;
    end else begin
      pend_r <= pend_r + CNT_W'(o_free_valid) - CNT_W'(popped);
      if (sending_r) begin
        if (own_pop) sending_r <= 1'b0;
        else if (popped) ahead_r <= ahead_r - 1'b1;
        if (send_age_r != '1) send_age_r <= send_age_r + 1'b1;
      end else if (freed) begin
        sending_r <= 1'b1;
        ahead_r <= pend_r - CNT_W'(popped);
        send_age_r <= '0;
        send_job_r <= job_r;
        send_rel_r <= rel_r;
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // Each proof task reads one group.
`ifdef ILC_RCV_PROVE_ONCE
  a_end_held: assert property (@(posedge i_clk) !i_rst_n || !(freed || taken) || held_r);
  a_end_single: assert property (@(posedge i_clk) !i_rst_n || !(freed && taken));
  c_freed: cover property (@(posedge i_clk) i_rst_n && held_r && freed);
  c_taken: cover property (@(posedge i_clk) i_rst_n && held_r && taken);
  c_sent: cover property (@(posedge i_clk) i_rst_n && own_pop);
`endif
`ifdef ILC_RCV_PROVE_QUEUE
  a_send_queued: assert property (@(posedge i_clk) !i_rst_n || o_send_valid == (pend_r != '0));
  a_send_match: assert property (@(posedge i_clk)
    !i_rst_n || !own_pop || (o_send.job == send_job_r && o_send.rel == send_rel_r));
`endif
`ifdef ILC_RCV_PROVE_BOUND
  a_end_bound: assert property (@(posedge i_clk) !i_rst_n || !held_r || age_r < AGE_W'(BOUND));
  a_send_bound: assert property (@(posedge i_clk)
    !i_rst_n || !sending_r || send_age_r < AGE_W'(SEND_BOUND));
`endif
`else
  a_end_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (freed || taken) |-> held_r)
    else $error("ilc_rcv_ends: slot %0d ended while the controller did not hold it", i_track);
  a_end_single: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(freed && taken))
    else $error("ilc_rcv_ends: slot %0d freed and taken by the writer in one cycle", i_track);
  a_end_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r |-> (age_r < AGE_W'(BOUND)))
    else $error("ilc_rcv_ends: slot %0d held for %0d cycles", i_track, age_r);
  a_send_queued: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_send_valid == (pend_r != '0))
    else $error("ilc_rcv_ends: %0d sector ends queued, valid %0b", pend_r, o_send_valid);
  a_send_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sending_r |-> (send_age_r < AGE_W'(SEND_BOUND)))
    else $error("ilc_rcv_ends: sector end of slot %0d waits %0d cycles", i_track, send_age_r);
  a_send_match: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    own_pop |-> (o_send.job == send_job_r && o_send.rel == send_rel_r))
    else $error("ilc_rcv_ends: sector end of slot %0d names job %0d sector %0d", i_track,
                o_send.job, o_send.rel);
`endif

endmodule
