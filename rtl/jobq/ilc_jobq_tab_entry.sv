// Job table entries: allocation, per-job flags and fields, and kills of waiting jobs.
module ilc_jobq_tab_entry
  import ilc_pkg::*;
  import ilc_jobq_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,

  // ALLOCATION
  output logic                                    o_free_ok,
  output logic [JOB_W-1:0]                        o_free_job,
  input  logic                                    i_take,
  input  logic                                    i_alloc,
  input  logic [JOB_W-1:0]                        i_alloc_job,
  input  logic [QUEUE_W-1:0]                      i_alloc_queue,
  input  logic [CHAN_W-1:0]                       i_alloc_chan,
  input  logic [DIE_W-1:0]                        i_alloc_die,
  input  logic [COUNT_W-1:0]                      i_alloc_count,

  // SEGMENT LISTS
  input  logic                                    i_seg_done,
  input  logic [JOB_W-1:0]                        i_seg_job,
  input  seg_res_e                                i_seg_res,

  // CANCEL CAUSES
  input  logic [NUM_QUEUES-1:0]                   i_aborting,
  input  logic [NUM_CHAN-1:0]                     i_chan_reset,

  // KILL EVENTS
  output logic                                    o_kill_valid,
  input  logic                                    i_kill_ready,
  output logic [JOB_W-1:0]                        o_kill_job,
  output status_e                                 o_kill_status,

  // JOB LIFE
  input  logic                                    i_fin,
  input  logic [JOB_W-1:0]                        i_fin_job,
  input  logic                                    i_end,
  input  logic [JOB_W-1:0]                        i_end_job,
  input  logic                                    i_release,
  input  logic [JOB_W-1:0]                        i_release_job,
  output logic [NUM_JOBS-1:0][QUEUE_W-1:0]        o_job_queue,
  output logic [NUM_JOBS-1:0][COUNT_W-1:0]        o_job_count,
  output logic [NUM_JOBS-1:0]                     o_job_crhit,
  output logic [NUM_JOBS-1:0]                     o_job_alloc,
  output logic [NUM_JOBS-1:0][SECT_W-1:0]         o_job_skip,

  // PARKED JOB ENDS
  output logic                                    o_park_end,
  output logic [GDIE_W+QUEUE_W-1:0]               o_park_end_dq,

  // LIST SIDE
  output logic [NUM_JOBS-1:0][GDIE_W-1:0]         o_job_gdie,
  output logic [NUM_JOBS-1:0]                     o_job_wait,
  output logic [NUM_JOBS-1:0]                     o_job_bad,    // doomed or killed
  output logic [NUM_JOBS-1:0]                     o_job_doom,   // doomed in this cycle
  input  logic                                    i_push,       // job linked at the tail of its list
  input  logic [JOB_W-1:0]                        i_push_job,
  input  logic [NUM_CHAN-1:0]                     i_pop,
  input  logic [NUM_CHAN-1:0][JOB_W-1:0]          i_pop_job,
  input  logic                                    i_requeue,    // parked job linked back
  input  logic [JOB_W-1:0]                        i_requeue_job,
  input  logic [SECT_W-1:0]                       i_requeue_resume,
  input  logic [NUM_CHAN-1:0]                     i_disp_take,
  input  logic [NUM_CHAN-1:0][JOB_W-1:0]          i_disp_job
);

  // JOB ENTRIES
  logic [NUM_JOBS-1:0]                    alloc_r;
  logic [NUM_JOBS-1:0][QUEUE_W-1:0]       queue_r;
  logic [NUM_JOBS-1:0][GDIE_W-1:0]        gdie_r;
  logic [NUM_JOBS-1:0][COUNT_W-1:0]       count_r;
  logic [NUM_JOBS-1:0]                    wait_r;         // admitted, neither dispatched nor killed
  logic [NUM_JOBS-1:0]                    segp_r;         // segment-list reads not all returned
  logic [NUM_JOBS-1:0]                    listed_r;       // named by a die list
  logic [NUM_JOBS-1:0]                    doomed_r;
  logic [NUM_JOBS-1:0]                    killed_r;
  seg_res_e                               segerr_r [NUM_JOBS];
  logic [NUM_JOBS-1:0]                    fin_r;
  logic [NUM_JOBS-1:0]                    done_r;         // completion has its response
  logic [NUM_JOBS-1:0]                    crhit_r;
  logic [NUM_JOBS-1:0]                    parked_r;       // handed back, waiting to resume
  logic [NUM_JOBS-1:0]                    was_parked_r;   // parked at least once
  logic                                   park_end_r;
  logic [GDIE_W+QUEUE_W-1:0]              park_end_dq_r;
  logic [NUM_JOBS-1:0][SECT_W-1:0]        skip_r;         // sectors read before the job parked
  logic [NUM_JOBS-1:0]                    doom_now;
  logic [NUM_JOBS-1:0]                    head_bad;
  logic [NUM_JOBS-1:0]                    kill_cand;
  logic [NUM_JOBS-1:0]                    free_now;
  logic                                   release_any;
  logic [JOB_W-1:0]                       release_job;
  logic [NUM_JOBS-1:0][JOB_W-1:0]         free_fifo_r;    // entry numbers behind the offered one
  logic [JOB_W-1:0]                       free_rd_r;
  logic [JOB_W-1:0]                       free_wr_r;
  logic [JOB_W:0]                         free_count_r;   // entries in the FIFO
  logic                                   free_load;      // offer register takes a new entry
  logic                                   free_pop;
  logic                                   free_push;
  logic [JOB_W-1:0]                       free_job_r;
  logic                                   free_ok_r;

  // KILLS
  logic                                   kill_valid_r;
  logic [JOB_W-1:0]                       kill_job_r;
  logic                                   kill_pick;

  // Entries below the lowest set bit.
  function automatic logic [NUM_JOBS-1:0] below_first(logic [NUM_JOBS-1:0] v);
    logic [NUM_JOBS-1:0] below;
    logic                seen;
    seen = 1'b0;
    for (int i = 0; i < NUM_JOBS; i++) begin
      seen = seen || v[i];
      below[i] = !seen;
    end
    return below;
  endfunction

  // CANCELLATION
  // A job that waits for its list or its die is doomed by an abort of its
  // queue or a reset of its channel, and stays doomed if the cause goes away.
  // Only the doomed flag is read further on, so the list pushes, the kill
  // pick, the dispatch pick and the offer see a new cause one cycle late and
  // the queue state stays off them. A job offered in the cycle the cause
  // starts is dispatched and not doomed, and its sequencer ends it.
  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      doom_now[j] = wait_r[j] && (i_aborting[queue_r[j]] || i_chan_reset[gdie_r[j][GDIE_W-1:DIE_W]]);
      head_bad[j] = killed_r[j] || doomed_r[j];
      kill_cand[j] = alloc_r[j] && !killed_r[j] && (doomed_r[j] || (segerr_r[j] != SR_OK));
      free_now[j] = alloc_r[j] && done_r[j] && !listed_r[j] && !segp_r[j];
    end
  end

  assign kill_pick = (!kill_valid_r || i_kill_ready) && (|kill_cand);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_valid_r <= 1'b0;
      kill_job_r <= '0;
    end else begin
      if (i_kill_ready) kill_valid_r <= 1'b0;
      if (kill_pick) begin
        kill_valid_r <= 1'b1;
        kill_job_r <= JOB_W'(low_index(LOW_BITS'(kill_cand)));
      end
    end
  end

  assign o_kill_valid = kill_valid_r;
  assign o_kill_job = kill_job_r;

  always_comb begin
    case (segerr_r[kill_job_r])
      SR_DESC: o_kill_status = ST_DESC_ERROR;
      SR_AXI:  o_kill_status = ST_AXI_ERROR;
      default: o_kill_status = i_aborting[queue_r[kill_job_r]] ? ST_ABORTED : ST_CHANNEL_RESET;
    endcase
  end

  // ALLOCATION
  // Free entry numbers wait in a FIFO, which reset fills with every entry.
  // The offered entry is a register of its own, and a take loads it from the
  // FIFO's read pointer or, with the FIFO empty, from the entry released in
  // that cycle, so no search lies between a take and the next offer. Entries
  // are released one a cycle, the lowest first, and stay allocated until then.
  always_comb begin
    release_any = |free_now;
    release_job = JOB_W'(low_index(LOW_BITS'(free_now)));
    free_load = !free_ok_r || i_take;
    free_pop = free_load && (free_count_r != '0);
    free_push = release_any && !(free_load && (free_count_r == '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_job_r <= '0;
      free_ok_r <= 1'b1;
      free_rd_r <= JOB_W'(1);
      free_wr_r <= '0;
      free_count_r <= (JOB_W + 1)'(NUM_JOBS - 1);
      for (int j = 0; j < NUM_JOBS; j++) free_fifo_r[j] <= JOB_W'(j);
    end else begin
      if (free_load) begin
        free_ok_r <= free_pop || release_any;
        free_job_r <= free_pop ? free_fifo_r[free_rd_r] : release_job;
      end
      if (free_pop) free_rd_r <= free_rd_r + JOB_W'(1);
      if (free_push) begin
        free_fifo_r[free_wr_r] <= release_job;
        free_wr_r <= free_wr_r + JOB_W'(1);
      end
      free_count_r <= free_count_r + (JOB_W + 1)'(free_push) - (JOB_W + 1)'(free_pop);
    end
  end

  assign o_free_ok = free_ok_r;
  assign o_free_job = free_job_r;

  // ENTRY FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      wait_r <= '0;
      segp_r <= '0;
      listed_r <= '0;
      doomed_r <= '0;
      killed_r <= '0;
      fin_r <= '0;
      done_r <= '0;
      crhit_r <= '0;
      parked_r <= '0;
      was_parked_r <= '0;
      for (int j = 0; j < NUM_JOBS; j++) segerr_r[j] <= SR_OK;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (doom_now[j]) doomed_r[j] <= 1'b1;
        if (alloc_r[j] && !fin_r[j] && i_chan_reset[gdie_r[j][GDIE_W-1:DIE_W]]) crhit_r[j] <= 1'b1;
      end
      if (release_any) alloc_r[release_job] <= 1'b0;
      if (kill_pick) begin
        killed_r[JOB_W'(low_index(LOW_BITS'(kill_cand)))] <= 1'b1;
        wait_r[JOB_W'(low_index(LOW_BITS'(kill_cand)))] <= 1'b0;
      end
      if (i_seg_done) begin
        segp_r[i_seg_job] <= 1'b0;
        if (i_seg_res != SR_OK && !killed_r[i_seg_job]) segerr_r[i_seg_job] <= i_seg_res;
      end
      if (i_push) listed_r[i_push_job] <= 1'b1;
      if (i_requeue) begin
        listed_r[i_requeue_job] <= 1'b1;
        wait_r[i_requeue_job] <= 1'b1;
        parked_r[i_requeue_job] <= 1'b1;
        was_parked_r[i_requeue_job] <= 1'b1;
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (i_pop[c]) listed_r[i_pop_job[c]] <= 1'b0;
        if (i_disp_take[c]) begin
          wait_r[i_disp_job[c]] <= 1'b0;
          doomed_r[i_disp_job[c]] <= 1'b0;
          parked_r[i_disp_job[c]] <= 1'b0;
        end
      end
      if (i_fin) fin_r[i_fin_job] <= 1'b1;
      if (i_release) done_r[i_release_job] <= 1'b1;
      if (i_alloc) begin
        alloc_r[i_alloc_job] <= 1'b1;
        wait_r[i_alloc_job] <= 1'b1;
        segp_r[i_alloc_job] <= 1'b1;
        listed_r[i_alloc_job] <= 1'b0;
        doomed_r[i_alloc_job] <= 1'b0;
        killed_r[i_alloc_job] <= 1'b0;
        segerr_r[i_alloc_job] <= SR_OK;
        fin_r[i_alloc_job] <= 1'b0;
        done_r[i_alloc_job] <= 1'b0;
        crhit_r[i_alloc_job] <= 1'b0;
        parked_r[i_alloc_job] <= 1'b0;
        was_parked_r[i_alloc_job] <= 1'b0;
      end
    end
  end

  // PARKED JOB ENDS
  // The final end of a job that had parked lets the allocator drop a hold
  // that the job never used, for example after a die timeout in its array
  // read. Kills need no such pulse, because an abort or a channel reset
  // drops the holds of its queue or channel. The pulse follows the job end
  // taken from the sequencer, not the job's completion, because the next job
  // of the die and queue may park before the last sector completes, and its
  // wait bit and hold must stay.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) park_end_r <= 1'b0;
    else park_end_r <= i_end && was_parked_r[i_end_job];
  end

  always_ff @(posedge i_clk) begin
    if (i_end) park_end_dq_r <= {gdie_r[i_end_job], queue_r[i_end_job]};
  end

  assign o_park_end = park_end_r;
  assign o_park_end_dq = park_end_dq_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      queue_r[i_alloc_job] <= i_alloc_queue;
      gdie_r[i_alloc_job] <= {i_alloc_chan, i_alloc_die};
      count_r[i_alloc_job] <= i_alloc_count;
    end
    if (i_requeue) skip_r[i_requeue_job] <= i_requeue_resume;
    if (i_alloc) skip_r[i_alloc_job] <= '0;
  end

  assign o_job_queue = queue_r;
  assign o_job_count = count_r;
  assign o_job_crhit = crhit_r;
  assign o_job_alloc = alloc_r;
  assign o_job_skip = skip_r;

  assign o_job_gdie = gdie_r;
  assign o_job_wait = wait_r;
  assign o_job_bad = head_bad;
  assign o_job_doom = doom_now;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_free_ok && !alloc_r[free_job_r])
    else $error("ilc_jobq_tab: entry taken twice");

  // Every entry is allocated, taken for the next cycle's write, offered or
  // in the FIFO, exactly once.
  logic [NUM_JOBS-1:0] free_seen;
  logic [JOB_W:0]      free_held;
  logic                free_twice;

  always_comb begin
    free_seen = alloc_r;
    free_twice = 1'b0;
    free_held = '0;
    for (int k = 0; k <= NUM_JOBS; k++) begin
      logic [JOB_W-1:0] entry;
      logic             held;
      entry = (k == NUM_JOBS) ? free_job_r : free_fifo_r[JOB_W'(free_rd_r + JOB_W'(k))];
      held = (k == NUM_JOBS) ? free_ok_r : (k < int'(free_count_r));
      if (held) begin
        free_twice = free_twice || free_seen[entry];
        free_seen[entry] = 1'b1;
        free_held = free_held + 1'b1;
      end
    end
  end

  a_free_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !free_twice && (int'(free_held) + $countones(alloc_r) + int'($past(i_take)) == NUM_JOBS))
    else $error("ilc_jobq_tab: free entry lost or held twice");
  a_alloc_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> $past(i_take) && (i_alloc_job == $past(free_job_r)))
    else $error("ilc_jobq_tab: entry written without its take");
  a_alloc_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !alloc_r[i_alloc_job])
    else $error("ilc_jobq_tab: entry allocated twice");
  a_seg_done_pending: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_seg_done |-> alloc_r[i_seg_job] && segp_r[i_seg_job])
    else $error("ilc_jobq_tab: segment list done for an entry without reads");
  a_fin_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fin |-> alloc_r[i_fin_job] && !fin_r[i_fin_job])
    else $error("ilc_jobq_tab: job finished twice");
  a_release_fin: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> alloc_r[i_release_job] && fin_r[i_release_job] && !done_r[i_release_job])
    else $error("ilc_jobq_tab: completion response for an open job");
  a_kill_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_kill_valid && !i_kill_ready |=> o_kill_valid && $stable(o_kill_job))
    else $error("ilc_jobq_tab: kill event changed before it was taken");
  a_push_free_entry: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> !listed_r[i_push_job])
    else $error("ilc_jobq_tab: job linked into a list twice");
  a_free_unlisted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_now & (listed_r | segp_r | ~fin_r)) == '0)
    else $error("ilc_jobq_tab: entry released while still in use");
`endif

endmodule
