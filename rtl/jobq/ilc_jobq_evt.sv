// Sector ends, job ends and kills counted into the per-job status, and per-queue finished lists.
module ilc_jobq_evt
  import ilc_pkg::*;
  import ilc_jobq_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // SECTOR ENDS
  input  logic                                i_wdone_valid,
  output logic                                o_wdone_ready,
  input  sect_end_t                           i_wdone,
  input  logic                                i_send_valid,
  output logic                                o_send_ready,
  input  sect_end_t                           i_send,

  // JOB ENDS AND KILLS
  input  logic [NUM_CHAN-1:0]                 i_jobend_valid,
  output logic [NUM_CHAN-1:0]                 o_jobend_ready,
  input  jobend_t                             i_jobend [NUM_CHAN],
  input  logic                                i_kill_valid,
  output logic                                o_kill_ready,
  input  logic [JOB_W-1:0]                    i_kill_job,
  input  status_e                             i_kill_status,

  // JOB FIELDS
  input  logic                                i_alloc,
  input  logic [JOB_W-1:0]                    i_alloc_job,
  input  logic [NUM_JOBS-1:0][QUEUE_W-1:0]    i_job_queue,
  input  logic [NUM_JOBS-1:0][COUNT_W-1:0]    i_job_count,
  input  logic [NUM_JOBS-1:0]                 i_job_crhit,
  input  logic [NUM_JOBS-1:0]                 i_job_alloc,
  input  logic [NUM_JOBS-1:0][SECT_W-1:0]     i_job_skip,
  input  logic [NUM_QUEUES-1:0]               i_aborting,

  // PARKED JOBS
  output logic                                o_park,
  output logic [JOB_W-1:0]                    o_park_job,
  output logic [SECT_W-1:0]                   o_park_resume,
  output logic                                o_end,        // final job end taken
  output logic [JOB_W-1:0]                    o_end_job,

  // FINISHED JOBS
  output logic                                o_fin,
  output logic [JOB_W-1:0]                    o_fin_job,
  output logic [NUM_QUEUES-1:0]               o_list_ne,
  output logic [NUM_QUEUES-1:0][JOB_W-1:0]    o_list_head,
  input  logic                                i_pop,
  input  logic [QUEUE_W-1:0]                  i_pop_queue,
  input  logic                                i_acc_re,
  input  logic [JOB_W-1:0]                    i_acc_job,
  output acc_t                                o_acc
);

  localparam int SRC_WDONE = 0;
  localparam int SRC_SEND = 1;
  localparam int SRC_JOBEND = 2;
  localparam int SRC_KILL = SRC_JOBEND + NUM_CHAN;
  localparam int NUM_SRC = SRC_KILL + 1;

  // ARBITRATION
  logic [7:0]                        req;
  logic [7:0]                        hot;
  logic [7:0]                        after_r;           // sources after the last pick
  logic                              grant;
  logic [NUM_CHAN-1:0][COUNT_W-1:0]  unread_cnt;        // per sequencer, ahead of the pick
  job_ev_t                           src_ev [NUM_SRC];
  job_ev_t                           ev;

  // PIPELINE
  logic                              s1_r;
  job_ev_t                           s1_ev_r;
  logic                              s1_fresh_r;
  logic [COUNT_W-1:0]                s1_count_r;
  logic [QUEUE_W-1:0]                s1_queue_r;
  logic                              s1_crhit_r;
  logic [NUM_JOBS-1:0]               fresh_r;           // entry admitted, no event written yet
  logic                              fwd_hit_r;
  acc_t                              fwd_acc_r;
  acc_t                              acc_rdata;
  acc_t                              acc_in;
  status_e                           ev_status;
  acc_t                              acc_out;
  logic [COUNT_W-1:0]                end_cnt;           // sectors a job end or kill leaves unread
  logic [MAX_SECTORS-1:0]            end_unread;
  logic                              finish;
  logic                              fin_r;
  logic [JOB_W-1:0]                  fin_job_r;
  logic [QUEUE_W-1:0]                fin_queue_r;

  // FINISHED LISTS
  logic [NUM_QUEUES-1:0][JOB_W-1:0]  head_r;
  logic [NUM_QUEUES-1:0][JOB_W-1:0]  tail_r;
  logic [NUM_QUEUES-1:0]             ne_r;
  logic [NUM_JOBS-1:0][JOB_W-1:0]    next_r;

  function automatic logic [COUNT_W-1:0] popcount(logic [MAX_SECTORS-1:0] v);
    logic [COUNT_W-1:0] n;
    n = '0;
    for (int i = 0; i < MAX_SECTORS; i++) n = n + COUNT_W'(v[i]);
    return n;
  endfunction

  // SOURCE SELECTION
  // Round-robin over the seven sources, one event a cycle. A completion
  // read of the accumulator RAM takes the cycle instead. The pick is one-hot
  // and steers an AND-OR mux, and its pointer is the mask of the sources
  // after the last pick.
  always_comb begin
    req = '0;
    req[SRC_WDONE] = i_wdone_valid;
    req[SRC_SEND] = i_send_valid;
    for (int c = 0; c < NUM_CHAN; c++) req[SRC_JOBEND+c] = i_jobend_valid[c];
    req[SRC_KILL] = i_kill_valid;
    hot = rr_onehot(req, after_r);
    grant = (|req) && !i_acc_re;
  end

  always_comb begin
    o_wdone_ready = grant && hot[SRC_WDONE];
    o_send_ready = grant && hot[SRC_SEND];
    for (int c = 0; c < NUM_CHAN; c++) o_jobend_ready[c] = grant && hot[SRC_JOBEND+c];
    o_kill_ready = grant && hot[SRC_KILL];
  end

  // The unread counts are formed for every sequencer before the pick, which
  // keeps the population count off the round-robin.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) unread_cnt[c] = popcount(i_jobend[c].unread);
  end

  function automatic job_ev_t sect_ev(sect_end_t se);
    job_ev_t e;
    e = '0;
    e.kind = EV_SECT;
    e.job = se.job;
    e.status = se.status;
    e.rel = se.rel;
    e.meta_dbl = se.meta_dbl;
    e.recovered = se.recovered;
    e.rebuilt = se.rebuilt;
    e.bits = se.bits;
    return e;
  endfunction

  always_comb begin
    src_ev[SRC_WDONE] = sect_ev(i_wdone);
    src_ev[SRC_SEND] = sect_ev(i_send);
    for (int c = 0; c < NUM_CHAN; c++) begin
      src_ev[SRC_JOBEND+c] = '0;
      src_ev[SRC_JOBEND+c].kind = EV_JOBEND;
      src_ev[SRC_JOBEND+c].job = i_jobend[c].job;
      src_ev[SRC_JOBEND+c].status = i_jobend[c].status;
      src_ev[SRC_JOBEND+c].unread = i_jobend[c].unread;
      src_ev[SRC_JOBEND+c].unread_cnt = unread_cnt[c];
      src_ev[SRC_JOBEND+c].park = i_jobend[c].park;
      src_ev[SRC_JOBEND+c].rel = i_jobend[c].resume;
    end
    src_ev[SRC_KILL] = '0;
    src_ev[SRC_KILL].kind = EV_KILL;
    src_ev[SRC_KILL].job = i_kill_job;
    src_ev[SRC_KILL].status = i_kill_status;
    src_ev[SRC_KILL].rel = i_job_skip[i_kill_job];
    ev = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (hot[s]) ev = ev | src_ev[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '1;
      s1_r <= 1'b0;
      fwd_hit_r <= 1'b0;
    end else begin
      if (grant) after_r <= rr_after(hot);
      s1_r <= grant;
      fwd_hit_r <= grant && s1_r && (ev.job == s1_ev_r.job);
    end
  end

  // The job's fields are read with the event, so the update stage starts
  // from registers. A forward replaces a stale fresh bit.
  always_ff @(posedge i_clk) begin
    if (grant) begin
      s1_ev_r <= ev;
      s1_fresh_r <= fresh_r[ev.job];
      s1_count_r <= i_job_count[ev.job];
      s1_queue_r <= i_job_queue[ev.job];
      s1_crhit_r <= i_job_crhit[ev.job];
    end
    fwd_acc_r <= acc_out;
  end

  // ACCUMULATOR RAM
  // The RAM returns the old word when read in the cycle it is written, so a
  // second event of the same job takes the value just computed.
  ilc_ram_1r1w #(
    .WIDTH ($bits(acc_t)),
    .DEPTH (NUM_JOBS)
  ) u_acc_ram (
    .i_clk   (i_clk),
    .i_we    (s1_r),
    .i_waddr (s1_ev_r.job),
    .i_wdata (acc_out),
    .i_re    (grant || i_acc_re),
    .i_raddr (i_acc_re ? i_acc_job : ev.job),
    .o_rdata (acc_rdata)
  );

  assign o_acc = acc_rdata;

  // UPDATE
  always_comb begin
    if (fwd_hit_r) begin
      acc_in = fwd_acc_r;
    end else if (s1_fresh_r) begin
      acc_in = '0;
      acc_in.live = s1_count_r;
    end else begin
      acc_in = acc_rdata;
    end

    // A dropped sector is reported as aborted by the writer and the recovery
    // controller alike. Outside an abort of its queue the drop came from a
    // channel reset.
    ev_status = s1_ev_r.status;
    if (ev_status == ST_ABORTED && !i_aborting[s1_queue_r]) ev_status = ST_CHANNEL_RESET;

    // A killed job that parked earlier had its sectors below skip streamed,
    // and they end on their own, so only the sectors from skip on are
    // unread. Both are formed from the event's registers, off the RAM's path.
    if (s1_ev_r.kind == EV_KILL) begin
      end_cnt = s1_count_r - COUNT_W'(s1_ev_r.rel);
      end_unread = sector_mask(s1_count_r) & ~sector_mask(COUNT_W'(s1_ev_r.rel));
    end else begin
      end_cnt = s1_ev_r.unread_cnt;
      end_unread = s1_ev_r.unread;
    end

    acc_out = acc_in;
    acc_out.status = status_max(acc_in.status, ev_status);
    case (s1_ev_r.kind)
      EV_SECT: begin
        acc_out.live = acc_in.live - LIVE_W'(1);
        if (ev_status != ST_OK) acc_out.fail[s1_ev_r.rel] = 1'b1;
        if (s1_ev_r.meta_dbl) acc_out.meta_dbl[s1_ev_r.rel] = 1'b1;
        if (s1_ev_r.recovered && s1_ev_r.status == ST_OK) acc_out.recovered[s1_ev_r.rel] = 1'b1;
        if (s1_ev_r.rebuilt && s1_ev_r.status == ST_OK) acc_out.rebuilt[s1_ev_r.rel] = 1'b1;
        acc_out.bits = ({1'b0, acc_in.bits} + 17'(s1_ev_r.bits) > 17'hFFFF) ? 16'hFFFF :
                       acc_in.bits + 16'(s1_ev_r.bits);
        if (s1_ev_r.bits > acc_in.max_bits) acc_out.max_bits = s1_ev_r.bits;
      end
      // Job end or kill. A parking job end counts nothing.
      default: begin
        if (!s1_ev_r.park) begin
          acc_out.live = acc_in.live - end_cnt;
          acc_out.ended = 1'b1;
          acc_out.fail = acc_in.fail | end_unread;
        end
      end
    endcase

    // The status freezes here. A later abort leaves a finished job alone.
    finish = s1_r && acc_out.ended && (acc_out.live == '0);
    if (finish) begin
      if (i_aborting[s1_queue_r]) acc_out.status = status_max(acc_out.status, ST_ABORTED);
      if (s1_crhit_r) acc_out.status = status_max(acc_out.status, ST_CHANNEL_RESET);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      fin_r <= 1'b0;
    end else begin
      if (s1_r) fresh_r[s1_ev_r.job] <= 1'b0;
      if (i_alloc) fresh_r[i_alloc_job] <= 1'b1;
      fin_r <= finish;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      fin_job_r <= s1_ev_r.job;
      fin_queue_r <= s1_queue_r;
    end
  end

  assign o_fin = fin_r;
  assign o_fin_job = fin_job_r;

  // A parking job end hands its job back to the table and changes no count.
  assign o_park = s1_r && (s1_ev_r.kind == EV_JOBEND) && s1_ev_r.park;
  assign o_end = s1_r && (s1_ev_r.kind == EV_JOBEND) && !s1_ev_r.park;
  assign o_end_job = s1_ev_r.job;
  assign o_park_job = s1_ev_r.job;
  assign o_park_resume = s1_ev_r.rel;

  // FINISHED LISTS
  // Jobs join their queue's list in the order they finish.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ne_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic pop_here;
        logic app_here;
        pop_here = i_pop && (i_pop_queue == QUEUE_W'(q));
        app_here = fin_r && (fin_queue_r == QUEUE_W'(q));
        if (pop_here && (head_r[q] == tail_r[q]) && !app_here) ne_r[q] <= 1'b0;
        if (app_here) ne_r[q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic pop_here;
      logic app_here;
      logic single;
      pop_here = i_pop && (i_pop_queue == QUEUE_W'(q));
      app_here = fin_r && (fin_queue_r == QUEUE_W'(q));
      single = head_r[q] == tail_r[q];
      if (pop_here) begin
        head_r[q] <= (single && app_here) ? fin_job_r : next_r[head_r[q]];
      end else if (app_here && !ne_r[q]) begin
        head_r[q] <= fin_job_r;
      end
      if (app_here) tail_r[q] <= fin_job_r;
    end
    if (fin_r && ne_r[fin_queue_r] &&
        !(i_pop && (i_pop_queue == fin_queue_r) && (head_r[fin_queue_r] == tail_r[fin_queue_r]))) begin
      next_r[tail_r[fin_queue_r]] <= fin_job_r;
    end
  end

  assign o_list_ne = ne_r;
  assign o_list_head = head_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_event_alloc: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_r |-> i_job_alloc[s1_ev_r.job])
    else $error("ilc_jobq_evt: event for a free job-table entry");
  a_live_sect: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_r && (s1_ev_r.kind == EV_SECT) |-> (acc_in.live != '0))
    else $error("ilc_jobq_evt: live count underflow on a sector end");
  a_live_jobend: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_r && (s1_ev_r.kind != EV_SECT) |-> (acc_in.live >= end_cnt))
    else $error("ilc_jobq_evt: live count underflow on a job end or kill");
  a_park_clean: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_park |-> (s1_ev_r.status == ST_OK) && (s1_ev_r.unread == '0))
    else $error("ilc_jobq_evt: parking job end with unread sectors");
  a_unread_skip: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_r && (s1_ev_r.kind == EV_JOBEND) |-> (s1_ev_r.unread & sector_mask(COUNT_W'(i_job_skip[s1_ev_r.job]))) == '0)
    else $error("ilc_jobq_evt: job end marks a sector below its skip as unread");
  a_kill_skip: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill_valid |-> COUNT_W'(i_job_skip[i_kill_job]) < i_job_count[i_kill_job])
    else $error("ilc_jobq_evt: killed job skips all its sectors");
  a_one_end: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_r && (s1_ev_r.kind != EV_SECT) |-> !acc_in.ended)
    else $error("ilc_jobq_evt: second job end or kill for one job");
  a_after_finish: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_r |-> !(acc_in.ended && (acc_in.live == '0)))
    else $error("ilc_jobq_evt: event for a finished job");
  a_rel_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_r && (s1_ev_r.kind == EV_SECT) |-> (COUNT_W'(s1_ev_r.rel) < i_job_count[s1_ev_r.job]))
    else $error("ilc_jobq_evt: sector end outside the job");
  a_pop_ne: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> ne_r[i_pop_queue])
    else $error("ilc_jobq_evt: pop of an empty finished list");
  a_pick_one: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(hot) && ((|hot) == (|req)) && ((hot & ~req) == '0))
    else $error("ilc_jobq_evt: event pick is not one requesting source");
  a_read_alone: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acc_re |-> !grant)
    else $error("ilc_jobq_evt: accumulator read port used twice");
`endif

endmodule
