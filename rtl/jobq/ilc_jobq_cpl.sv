// Completion ring slots, entry build, hand-off to the writer and write responses.
module ilc_jobq_cpl
  import ilc_pkg::*;
  import ilc_jobq_pkg::*;
#(
  parameter int RSP_DEPTH = 8
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // RINGS
  input  logic [NUM_QUEUES-1:0]               i_start,
  input  logic [NUM_QUEUES-1:0][AXI_AW-1:0]   i_cq_base,
  input  logic [NUM_QUEUES-1:0][RSIZE_W-1:0]  i_cq_size,
  input  logic [NUM_QUEUES-1:0][RING_W-1:0]   i_cq_head,
  output logic [NUM_QUEUES-1:0][RING_W-1:0]   o_cq_tail,
  output logic [NUM_QUEUES-1:0]               o_cpl_irq,
  output logic [NUM_QUEUES-1:0]               o_cq_err,

  // COMPLETION FIELDS
  input  logic                                i_info_we,
  input  logic [JOB_W-1:0]                    i_info_job,
  input  cpl_info_t                           i_info,

  // FINISHED JOBS
  input  logic [NUM_QUEUES-1:0]               i_list_ne,
  input  logic [NUM_QUEUES-1:0][JOB_W-1:0]    i_list_head,
  output logic                                o_pop,
  output logic [QUEUE_W-1:0]                  o_pop_queue,
  output logic                                o_acc_re,
  output logic [JOB_W-1:0]                    o_acc_job,
  input  acc_t                                i_acc,

  // STAGED COMPLETIONS
  input  logic [NUM_QUEUES-1:0]               i_spec_req,
  input  spec_cpl_t                           i_spec [NUM_QUEUES],
  output logic [NUM_QUEUES-1:0]               o_spec_take,

  // RESPONSES
  output logic                                o_release,
  output logic [JOB_W-1:0]                    o_release_job,
  output logic [NUM_QUEUES-1:0]               o_job_done,
  output logic [NUM_QUEUES-1:0]               o_spec_done,

  // WRITER
  output logic                                o_cpl_valid,
  input  logic                                i_cpl_ready,
  output cpl_req_t                            o_cpl,
  input  logic                                i_cpl_done_valid,
  input  cpl_done_t                           i_cpl_done
);

  // RING STATE
  logic [NUM_QUEUES-1:0][RING_W-1:0]  issue_r;           // slot of the next entry
  logic [NUM_QUEUES-1:0][RING_W-1:0]  issue_next_r;      // slot after it
  logic [NUM_QUEUES-1:0]              phase_r;
  logic [NUM_QUEUES-1:0][RING_W-1:0]  tail_r;
  logic [NUM_QUEUES-1:0]              frozen_r;          // a write failed, CQ_TAIL stays
  logic [NUM_QUEUES-1:0]              room_r;            // issue_next_r is not CQ_HEAD, as of the last cycle

  // SELECTION
  logic [NUM_QUEUES-1:0]              creq;
  logic [NUM_QUEUES-1:0]              qhot;
  logic [NUM_QUEUES-1:0]              qafter_r;          // queues after the last pick
  logic                               sel;
  logic                               sel_spec;
  logic [QUEUE_W-1:0]                 sel_queue;
  logic [JOB_W-1:0]                   sel_job;
  logic [RING_W-1:0]                  sel_idx;
  logic                               sel_phase;
  spec_cpl_t                          sel_spec_cpl;
  logic [NUM_QUEUES-1:0]              spec_take_r;

  // BUILD AND OFFER
  logic                               a_r;               // reads of the selected job
  logic                               b_r;
  logic [QUEUE_W-1:0]                 b_queue_r;
  logic [JOB_W-1:0]                   b_job_r;
  logic                               b_table_r;
  logic [RING_W-1:0]                  b_idx_r;
  logic                               b_phase_r;
  spec_cpl_t                          b_spec_r;
  cpl_info_t                          info_rdata;
  cq_entry_t                          entry;
  logic                               c_r;
  cpl_pend_t                          c_pend_r;

  // RESPONSES
  logic                               rsp_full;
  logic                               rsp_empty;
  cpl_pend_t                          rsp_head;
  logic                               rsp_take;

  // SLOT SELECTION
  // One completion at a time between selection and hand-off. The room test
  // is registered to keep CQ_HEAD off the selection, and it is current
  // again before the next selection because a completion holds the unit for
  // three cycles at least.
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) room_r[q] <= (issue_next_r[q] != i_cq_head[q]);
  end

  // The pick is one-hot and steers AND-OR muxes, and its pointer is the
  // mask of the queues after the last pick, so no index decode follows it.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) creq[q] = room_r[q] && (i_spec_req[q] || i_list_ne[q]);
    qhot = NUM_QUEUES'(rr_onehot(8'(creq), 8'(qafter_r)));
    sel = !a_r && !b_r && !c_r && !rsp_full && (|creq);
    sel_spec = |(qhot & i_spec_req);
    sel_queue = '0;
    sel_job = '0;
    sel_idx = '0;
    sel_phase = 1'b0;
    sel_spec_cpl = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (qhot[q]) begin
        sel_queue = sel_queue | QUEUE_W'(q);
        sel_job = sel_job | i_list_head[q];
        sel_idx = sel_idx | issue_r[q];
        sel_phase = sel_phase | phase_r[q];
        sel_spec_cpl = sel_spec_cpl | i_spec[q];
      end
    end
  end

  // A staged completion is taken, and a finished job is popped and its
  // status and fields are read, in the cycle after the selection, from
  // registers. The fetch unit's staging slots and the event unit's grant and
  // RAM address do not wait for the selection.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) spec_take_r <= '0;
    else spec_take_r <= sel ? (qhot & i_spec_req) : '0;
  end

  assign o_spec_take = spec_take_r;
  assign o_pop = a_r && b_table_r;
  assign o_pop_queue = b_queue_r;
  assign o_acc_re = o_pop;
  assign o_acc_job = b_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qafter_r <= '1;
      issue_r <= '0;
      issue_next_r <= '0;
      phase_r <= '0;
      a_r <= 1'b0;
      b_r <= 1'b0;
    end else begin
      a_r <= sel;
      b_r <= a_r;
      if (sel) qafter_r <= NUM_QUEUES'(rr_after(8'(qhot)));
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (sel && qhot[q]) begin
          issue_r[q] <= issue_next_r[q];
          issue_next_r[q] <= ring_next(issue_next_r[q], i_cq_size[q]);
          if (issue_next_r[q] == '0) phase_r[q] <= !phase_r[q];
        end
        if (i_start[q]) begin
          issue_r[q] <= '0;
          issue_next_r[q] <= RING_W'(1);
          phase_r[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel) begin
      b_queue_r <= sel_queue;
      b_job_r <= sel_job;
      b_table_r <= !sel_spec;
      b_idx_r <= sel_idx;
      b_phase_r <= sel_phase;
      b_spec_r <= sel_spec_cpl;
    end
  end

  ilc_ram_1r1w #(
    .WIDTH ($bits(cpl_info_t)),
    .DEPTH (NUM_JOBS)
  ) u_info_ram (
    .i_clk   (i_clk),
    .i_we    (i_info_we),
    .i_waddr (i_info_job),
    .i_wdata (i_info),
    .i_re    (o_pop),
    .i_raddr (b_job_r),
    .o_rdata (info_rdata)
  );

  // ENTRY
  always_comb begin
    entry = '0;
    entry.phase = b_phase_r;
    if (b_table_r) begin
      entry.tag = info_rdata.tag;
      entry.sq_index = info_rdata.sq_index;
      entry.count = info_rdata.count;
      entry.status = i_acc.status;
      entry.fail = i_acc.fail;
      entry.meta_dbl = i_acc.meta_dbl;
      entry.bits = i_acc.bits;
      entry.max_bits = i_acc.max_bits;
      entry.recovered = i_acc.recovered;
      entry.rebuilt = i_acc.rebuilt;
    end else begin
      entry.tag = b_spec_r.tag;
      entry.sq_index = b_spec_r.sq_index;
      entry.count = b_spec_r.count;
      entry.status = b_spec_r.status;
      if (b_spec_r.status != ST_FETCH_ERROR) entry.fail = sector_mask(b_spec_r.count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_r <= 1'b0;
    end else begin
      if (i_cpl_ready) c_r <= 1'b0;
      if (b_r) c_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_r) begin
      o_cpl.queue <= b_queue_r;
      o_cpl.addr <= {i_cq_base[b_queue_r][AXI_AW-1:5], 5'd0} +
                    {{(AXI_AW-RING_W-5){1'b0}}, b_idx_r, 5'd0};
      o_cpl.entry <= entry;
      c_pend_r <= '{queue: b_queue_r, job: b_job_r, table_job: b_table_r};
    end
  end

  assign o_cpl_valid = c_r;

  // RESPONSES
  // The writer answers completions in the order it took them.
  ilc_fifo #(
    .WIDTH ($bits(cpl_pend_t)),
    .DEPTH (RSP_DEPTH)
  ) u_rsp (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (c_r && i_cpl_ready),
    .i_data  (c_pend_r),
    .o_full  (rsp_full),
    .i_pop   (rsp_take),
    .o_data  (rsp_head),
    .o_empty (rsp_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
  );

  assign rsp_take = i_cpl_done_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      frozen_r <= '0;
      o_cpl_irq <= '0;
      o_cq_err <= '0;
      o_release <= 1'b0;
      o_release_job <= '0;
      o_job_done <= '0;
      o_spec_done <= '0;
    end else begin
      o_cpl_irq <= '0;
      o_cq_err <= '0;
      o_job_done <= '0;
      o_spec_done <= '0;
      o_release <= rsp_take && rsp_head.table_job;
      o_release_job <= rsp_head.job;
      if (rsp_take) begin
        if (rsp_head.table_job) o_job_done[rsp_head.queue] <= 1'b1;
        else o_spec_done[rsp_head.queue] <= 1'b1;
        if (i_cpl_done.err) begin
          o_cq_err[rsp_head.queue] <= 1'b1;
          frozen_r[rsp_head.queue] <= 1'b1;
        end else if (!frozen_r[rsp_head.queue]) begin
          tail_r[rsp_head.queue] <= ring_next(tail_r[rsp_head.queue], i_cq_size[rsp_head.queue]);
          o_cpl_irq[rsp_head.queue] <= 1'b1;
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_start[q]) begin
          tail_r[q] <= '0;
          frozen_r[q] <= 1'b0;
        end
      end
    end
  end

  assign o_cq_tail = tail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cpl_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(o_cpl))
    else $error("ilc_jobq_cpl: completion changed before it was taken");
  a_done_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_done_valid |-> !rsp_empty && (i_cpl_done.queue == rsp_head.queue))
    else $error("ilc_jobq_cpl: completion response out of order or unexpected");
  a_acc_finished: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_r && b_table_r |-> i_acc.ended && (i_acc.live == '0))
    else $error("ilc_jobq_cpl: completion built for a job with sectors open");
  a_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel |-> (issue_next_r[sel_queue] != i_cq_head[sel_queue]) || $changed(i_cq_head))
    else $error("ilc_jobq_cpl: entry written into a full ring");
  a_pick_one: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(qhot) && ((|qhot) == (|creq)) && ((qhot & ~creq) == '0))
    else $error("ilc_jobq_cpl: completion pick is not one requesting queue");
  a_pop_head: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop |-> i_list_ne[b_queue_r] && (i_list_head[b_queue_r] == b_job_r))
    else $error("ilc_jobq_cpl: finished list head moved before its pop");
`endif

endmodule
