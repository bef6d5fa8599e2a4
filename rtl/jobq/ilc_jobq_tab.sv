// Job table entries, per-die job lists, dispatch and cancellation of waiting jobs.
module ilc_jobq_tab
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
  input  disp_t                                   i_alloc_disp,
  input  logic [CHAN_W-1:0]                       i_alloc_chan,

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
  input  logic                                    i_release,
  input  logic [JOB_W-1:0]                        i_release_job,
  output logic [NUM_JOBS-1:0][QUEUE_W-1:0]        o_job_queue,
  output logic [NUM_JOBS-1:0][COUNT_W-1:0]        o_job_count,
  output logic [NUM_JOBS-1:0]                     o_job_crhit,
  output logic [NUM_JOBS-1:0]                     o_job_alloc,

  // DISPATCH
  output logic [NUM_CHAN-1:0]                     o_disp_valid,
  input  logic [NUM_CHAN-1:0]                     i_disp_ready,
  output disp_t                                   o_disp [NUM_CHAN],
  input  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  i_die_idle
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
  logic [NUM_JOBS-1:0]                    doom_now;
  logic [NUM_JOBS-1:0]                    head_bad;
  logic [NUM_JOBS-1:0]                    kill_cand;
  logic [NUM_JOBS-1:0]                    free_now;
  logic [NUM_JOBS-1:0]                    taken_r;        // entry taken in the last cycle, one-hot
  logic [NUM_JOBS-1:0]                    free_cand;
  logic [NUM_JOBS-1:0]                    free_rest;      // candidates without the offered entry
  logic                                   free_second;
  logic [JOB_W-1:0]                       free_job_r;
  logic                                   free_ok_r;
  logic [NUM_JOBS-1:0]                    free_hot;       // offered entry, one-hot
  logic [NUM_JOBS-1:0]                    free_below;     // entries below the offered one
  logic [NUM_JOBS-1:0]                    free_below0;
  logic [1:0][NUM_JOBS-1:0]               free_below1;    // per pick, below the lowest of the rest
  logic                                   free_second_r;
  logic [1:0]                             free_hit;       // per pick, offered entry is the lowest
  logic [1:0]                             free_more;      // per pick, another candidate left
  logic [1:0][NUM_JOBS-1:0]               free_hot_r;     // per pick
  logic [1:0][NUM_JOBS-1:0]               free_below_r;

  // DIE LISTS
  logic [NUM_DIES-1:0][JOB_W-1:0]         head_r;
  logic [NUM_DIES-1:0][JOB_W-1:0]         tail_r;
  logic [NUM_DIES-1:0]                    ne_r;
  logic [NUM_JOBS-1:0][JOB_W-1:0]         next_r;
  logic                                   list_ok_r;      // clean list result of the last cycle
  logic [JOB_W-1:0]                       list_job_r;
  logic [NUM_JOBS-1:0]                    list_onehot_r;
  logic [GDIE_W-1:0]                      list_die_r;
  logic [NUM_DIES-1:0]                    list_die_onehot_r;
  logic                                   push;
  logic [GDIE_W-1:0]                      push_die;
  logic [NUM_CHAN-1:0]                    pop;
  logic [NUM_CHAN-1:0][DIE_W-1:0]         pop_die;
  logic [NUM_CHAN-1:0][JOB_W-1:0]         pop_job;
  logic [NUM_CHAN-1:0][JOB_W-1:0]         pop_next;
  logic [NUM_CHAN-1:0][DIE_W-1:0]         dead_die;       // lowest die with a killed head
  logic [NUM_CHAN-1:0][JOB_W-1:0]         dead_job;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] dead_head;
  logic [NUM_DIES-1:0]                    head_dead_r;    // head killed, as of the last cycle
  logic [NUM_DIES-1:0]                    head_moved_r;   // head written in the last cycle

  // DISPATCH
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] cand;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] die_idle_r;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] die_after_r;    // dies after each channel's last pick
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] die_hot;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] die_after;
  logic [NUM_CHAN-1:0][DIE_W-1:0]         die_pick;
  logic [NUM_CHAN-1:0][JOB_W-1:0]         die_job;        // head of each channel's picked die
  logic [NUM_CHAN-1:0]                    chan_want;
  logic [NUM_CHAN-1:0]                    chan_after_r;   // channels after the last pick
  logic [NUM_CHAN-1:0]                    chan_hot;
  logic [NUM_CHAN-1:0]                    chan_after;
  logic [CHAN_W-1:0]                      chan_pick;
  logic                                   sel;
  logic [JOB_W-1:0]                       sel_job;
  logic                                   sel_r;
  logic [CHAN_W-1:0]                      sel_chan_r;
  logic [DIE_W-1:0]                       sel_die_r;
  logic [JOB_W-1:0]                       sel_job_r;
  disp_t                                  info_rdata;
  logic [NUM_CHAN-1:0]                    pend_r;
  logic [NUM_CHAN-1:0][DIE_W-1:0]         pend_die_r;
  disp_t                                  disp_r [NUM_CHAN];
  logic [NUM_CHAN-1:0]                    disp_bad_r;     // offered job doomed or killed
  logic [NUM_CHAN-1:0]                    disp_take;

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
        kill_job_r <= first_one(kill_cand);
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
  // The entry is taken in one cycle and written in the next, so the entry
  // being written is not free either. Its flag is registered from the take
  // itself, not decoded behind the allocate strobe, which keeps that strobe's
  // fan-out off the picks. Two picks are made from the table, the lowest
  // candidate and the lowest one without the offered entry, and the second
  // is used when the offered entry is taken and is still the lowest. That
  // test reads the offered entry's one-hot and below-mask from registers, so
  // it waits on no encoder or compare, and the take only steers a late mux.
  // Both picks' masks are registered and the previous cycle's choice selects
  // them, which keeps the take off those 256 flops. Everything behind that
  // choice is formed for both picks and selected last.
  always_comb begin
    free_cand = ~alloc_r & ~taken_r;
    free_below0 = below_first(free_cand);
    for (int k = 0; k < 2; k++) begin
      free_hit[k] = (|(free_cand & free_hot_r[k])) && !(|(free_cand & free_below_r[k]));
      free_more[k] = |(free_cand & ~free_hot_r[k]);
      free_below1[k] = below_first(free_cand & ~free_hot_r[k]);
    end
    free_hot = free_hot_r[free_second_r];
    free_below = free_below_r[free_second_r];
    free_rest = free_cand & ~free_hot;
    free_second = i_take && free_hit[free_second_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_job_r <= '0;
      free_ok_r <= 1'b0;
      free_second_r <= 1'b0;
    end else if (free_second) begin
      free_job_r <= first_one(free_rest);
      free_ok_r <= free_more[free_second_r];
      free_second_r <= 1'b1;
    end else begin
      free_job_r <= first_one(free_cand);
      free_ok_r <= |free_cand;
      free_second_r <= 1'b0;
    end
  end

  // The second pick's masks are only used when the offered entry was the
  // lowest candidate, so they are formed as if it were.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_hot_r <= '0;
      free_below_r <= '1;
    end else begin
      free_hot_r[0] <= free_cand & {free_below0[NUM_JOBS-2:0], 1'b1};
      free_below_r[0] <= free_below0;
      free_hot_r[1] <= free_cand & ~free_hot & {free_below1[free_second_r][NUM_JOBS-2:0], 1'b1};
      free_below_r[1] <= free_below1[free_second_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) taken_r <= '0;
    else for (int j = 0; j < NUM_JOBS; j++) taken_r[j] <= i_take && (free_job_r == JOB_W'(j));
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
      for (int j = 0; j < NUM_JOBS; j++) segerr_r[j] <= SR_OK;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (doom_now[j]) doomed_r[j] <= 1'b1;
        if (alloc_r[j] && !fin_r[j] && i_chan_reset[gdie_r[j][GDIE_W-1:DIE_W]]) crhit_r[j] <= 1'b1;
        if (free_now[j]) alloc_r[j] <= 1'b0;
      end
      if (kill_pick) begin
        killed_r[first_one(kill_cand)] <= 1'b1;
        wait_r[first_one(kill_cand)] <= 1'b0;
      end
      if (i_seg_done) begin
        segp_r[i_seg_job] <= 1'b0;
        if (i_seg_res != SR_OK && !killed_r[i_seg_job]) segerr_r[i_seg_job] <= i_seg_res;
      end
      if (push) listed_r[list_job_r] <= 1'b1;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (pop[c]) listed_r[pop_job[c]] <= 1'b0;
        if (disp_take[c]) begin
          wait_r[pop_job[c]] <= 1'b0;
          doomed_r[pop_job[c]] <= 1'b0;
        end
      end
      if (i_fin) fin_r[i_fin_job] <= 1'b1;
      if (i_release) done_r[i_release_job] <= 1'b1;
      if (i_alloc) begin
        alloc_r[i_alloc_disp.job] <= 1'b1;
        wait_r[i_alloc_disp.job] <= 1'b1;
        segp_r[i_alloc_disp.job] <= 1'b1;
        listed_r[i_alloc_disp.job] <= 1'b0;
        doomed_r[i_alloc_disp.job] <= 1'b0;
        killed_r[i_alloc_disp.job] <= 1'b0;
        segerr_r[i_alloc_disp.job] <= SR_OK;
        fin_r[i_alloc_disp.job] <= 1'b0;
        done_r[i_alloc_disp.job] <= 1'b0;
        crhit_r[i_alloc_disp.job] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      queue_r[i_alloc_disp.job] <= i_alloc_disp.queue;
      gdie_r[i_alloc_disp.job] <= {i_alloc_chan, i_alloc_disp.die};
      count_r[i_alloc_disp.job] <= i_alloc_disp.count;
    end
  end

  assign o_job_queue = queue_r;
  assign o_job_count = count_r;
  assign o_job_crhit = crhit_r;
  assign o_job_alloc = alloc_r;

  // DISPATCH INFORMATION
  ilc_ram_1r1w #(
    .WIDTH ($bits(disp_t)),
    .DEPTH (NUM_JOBS)
  ) u_info_ram (
    .i_clk   (i_clk),
    .i_we    (i_alloc),
    .i_waddr (i_alloc_disp.job),
    .i_wdata (i_alloc_disp),
    .i_re    (sel),
    .i_raddr (sel_job),
    .o_rdata (info_rdata)
  );

  // DIE LIST HEADS
  // The killed flag of each head is looked up a cycle ahead, to keep the
  // 64-way flag mux off the pops and the head writes. The flag is ignored in
  // the cycle after the head changes. A listed job is never allocated, so its
  // killed flag is never cleared and an older flag of the same head holds.
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_DIES; g++) head_dead_r[g] <= ne_r[g] && killed_r[head_r[g]];
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int d = 0; d < DIES_PER_CHAN; d++) begin
        dead_head[c][d] = head_dead_r[c*DIES_PER_CHAN+d] && !head_moved_r[c*DIES_PER_CHAN+d];
        cand[c][d] = ne_r[c*DIES_PER_CHAN+d] && die_idle_r[c][d];
      end
    end
  end

  // LIST POPS
  // A channel pops one head a cycle: its dispatched job, else a killed job.
  // Killed heads leave even while the die is busy. Both candidates and their
  // successors are looked up from registers, and the take, which depends on
  // the sequencer's live idle flag, only picks between them. The offered job
  // is the head of its die.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      disp_take[c] = o_disp_valid[c] && i_disp_ready[c];
      pop[c] = disp_take[c] || (|dead_head[c]);
      dead_die[c] = '0;
      for (int d = DIES_PER_CHAN - 1; d >= 0; d--) begin
        if (dead_head[c][d]) dead_die[c] = DIE_W'(d);
      end
      dead_job[c] = head_r[{CHAN_W'(c), dead_die[c]}];
      if (disp_take[c]) begin
        pop_die[c] = pend_die_r[c];
        pop_job[c] = disp_r[c].job;
        pop_next[c] = next_r[disp_r[c].job];
      end else begin
        pop_die[c] = dead_die[c];
        pop_job[c] = dead_job[c];
        pop_next[c] = next_r[dead_job[c]];
      end
    end
  end

  // LIST PUSHES
  // A clean list result is registered with its job's die, decoded, and the
  // job is linked in the next cycle. This keeps the result's job number off
  // the die-list writes. A job doomed or killed by then is not linked.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) list_ok_r <= 1'b0;
    else list_ok_r <= i_seg_done && (i_seg_res == SR_OK);
  end

  always_ff @(posedge i_clk) begin
    if (i_seg_done) begin
      list_job_r <= i_seg_job;
      list_die_r <= gdie_r[i_seg_job];
      for (int j = 0; j < NUM_JOBS; j++) list_onehot_r[j] <= (i_seg_job == JOB_W'(j));
      for (int g = 0; g < NUM_DIES; g++) list_die_onehot_r[g] <= (gdie_r[i_seg_job] == GDIE_W'(g));
    end
  end

  assign push = list_ok_r && ((list_onehot_r & (killed_r | doomed_r)) == '0);
  assign push_die = list_die_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ne_r <= '0;
      head_moved_r <= '0;
    end else begin
      for (int g = 0; g < NUM_DIES; g++) begin
        logic pop_here;
        logic push_here;
        logic single;
        pop_here = pop[g/DIES_PER_CHAN] && (pop_die[g/DIES_PER_CHAN] == DIE_W'(g % DIES_PER_CHAN));
        push_here = push && list_die_onehot_r[g];
        single = head_r[g] == tail_r[g];
        if (pop_here && single && !push_here) ne_r[g] <= 1'b0;
        if (push_here) ne_r[g] <= 1'b1;
        head_moved_r[g] <= pop_here || (push_here && !ne_r[g]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_DIES; g++) begin
      logic pop_here;
      logic push_here;
      logic single;
      pop_here = pop[g/DIES_PER_CHAN] && (pop_die[g/DIES_PER_CHAN] == DIE_W'(g % DIES_PER_CHAN));
      push_here = push && list_die_onehot_r[g];
      single = head_r[g] == tail_r[g];
      if (pop_here) begin
        head_r[g] <= (single && push_here) ? list_job_r : pop_next[g/DIES_PER_CHAN];
      end else if (push_here && !ne_r[g]) begin
        head_r[g] <= list_job_r;
      end
      if (push_here) tail_r[g] <= list_job_r;
    end
    if (push && ne_r[push_die] &&
        !(pop[push_die[GDIE_W-1:DIE_W]] && pop_die[push_die[GDIE_W-1:DIE_W]] == push_die[DIE_W-1:0] &&
          head_r[push_die] == tail_r[push_die])) begin
      next_r[tail_r[push_die]] <= list_job_r;
    end
  end

  // DISPATCH SELECTION
  // One channel a cycle reads the info RAM. The job is offered one cycle
  // later, and only while its die is idle; otherwise it is selected again.
  // The pick sees the idle flags of the last cycle, to keep the sequencers'
  // allocation off the pick, and the offer checks the live flag.
  // The pick does not look up the head's doomed flag, which would put a
  // 64-way mux in front of the round-robin. A doomed head that is picked
  // before its kill pops it is not offered.
  // Both round-robin picks are one-hot and steer AND-OR muxes, and each
  // pointer is kept as the mask of the entries after its last pick, so no
  // index decode sits between the pointers and the info RAM's read address.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      chan_want[c] = (|cand[c]) && !pend_r[c] && !(sel_r && sel_chan_r == CHAN_W'(c));
      die_hot[c] = DIES_PER_CHAN'(rr_onehot(8'(cand[c]), 8'(die_after_r[c])));
      die_pick[c] = '0;
      die_job[c] = '0;
      for (int d = 0; d < DIES_PER_CHAN; d++) begin
        if (die_hot[c][d]) begin
          die_pick[c] = die_pick[c] | DIE_W'(d);
          die_job[c] = die_job[c] | head_r[c*DIES_PER_CHAN+d];
        end
      end
    end
    chan_hot = NUM_CHAN'(rr_onehot(8'(chan_want), 8'(chan_after_r)));
    chan_after = NUM_CHAN'(rr_after(8'(chan_hot)));
    for (int c = 0; c < NUM_CHAN; c++) die_after[c] = DIES_PER_CHAN'(rr_after(8'(die_hot[c])));
    chan_pick = '0;
    sel_job = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (chan_hot[c]) begin
        chan_pick = chan_pick | CHAN_W'(c);
        sel_job = sel_job | die_job[c];
      end
    end
    sel = |chan_want;
  end

  always_ff @(posedge i_clk) begin
    die_idle_r <= i_die_idle;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r <= 1'b0;
      chan_after_r <= '1;
      die_after_r <= '1;
      pend_r <= '0;
    end else begin
      sel_r <= sel;
      if (sel) begin
        chan_after_r <= chan_after;
        for (int c = 0; c < NUM_CHAN; c++) begin
          if (chan_hot[c]) die_after_r[c] <= die_after[c];
        end
      end
      pend_r <= '0;
      if (sel_r) pend_r[sel_chan_r] <= 1'b1;
    end
  end

  // The offered job's doomed and killed flags are registered with the offer,
  // together with a cause that starts in that cycle, so they match the flags
  // of the offer cycle. A selected job is listed, so a kill follows its doom
  // and no allocation clears its flags.
  always_ff @(posedge i_clk) begin
    if (sel) begin
      sel_chan_r <= chan_pick;
      sel_die_r <= die_pick[chan_pick];
      sel_job_r <= sel_job;
    end
    if (sel_r) begin
      pend_die_r[sel_chan_r] <= sel_die_r;
      disp_r[sel_chan_r] <= info_rdata;
      disp_r[sel_chan_r].job <= sel_job_r;
      disp_bad_r[sel_chan_r] <= head_bad[sel_job_r] || doom_now[sel_job_r];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      o_disp_valid[c] = pend_r[c] && i_die_idle[c][pend_die_r[c]] && !disp_bad_r[c];
      o_disp[c] = disp_r[c];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_free_ok && !alloc_r[free_job_r] && !taken_r[free_job_r])
    else $error("ilc_jobq_tab: entry taken twice");
  a_free_hot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_hot == (o_free_ok ? (NUM_JOBS'(1) << free_job_r) : '0))
    else $error("ilc_jobq_tab: offered entry's one-hot differs from the entry");
  a_free_below: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_below == (o_free_ok ? ((NUM_JOBS'(1) << free_job_r) - NUM_JOBS'(1)) : '1))
    else $error("ilc_jobq_tab: offered entry's below-mask differs from the entry");
  a_alloc_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> $past(i_take) && (i_alloc_disp.job == $past(free_job_r)))
    else $error("ilc_jobq_tab: entry written without its take");
  a_alloc_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !alloc_r[i_alloc_disp.job])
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
    push |-> !listed_r[list_job_r])
    else $error("ilc_jobq_tab: job linked into a die list twice");
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chk
    a_disp_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[c] |-> i_disp_ready[c])
      else $error("ilc_jobq_tab: dispatch offered to a die that does not take it");
    a_disp_head: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[c] |-> ne_r[{CHAN_W'(c), pend_die_r[c]}] &&
                          (head_r[{CHAN_W'(c), pend_die_r[c]}] == o_disp[c].job) &&
                          wait_r[o_disp[c].job] && listed_r[o_disp[c].job])
      else $error("ilc_jobq_tab: dispatched job is not the head of its die list");
    a_disp_live: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[c] |-> !head_bad[o_disp[c].job])
      else $error("ilc_jobq_tab: doomed or killed job offered");
    a_disp_die: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[c] |-> (o_disp[c].die == pend_die_r[c]))
      else $error("ilc_jobq_tab: dispatched job names another die");
  end
  for (genvar g = 0; g < NUM_DIES; g++) begin : g_chk_head
    a_dead_head_killed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dead_head[g/DIES_PER_CHAN][g%DIES_PER_CHAN] |-> ne_r[g] && killed_r[head_r[g]])
      else $error("ilc_jobq_tab: live head of die %0d popped as killed", g);
  end
  a_free_unlisted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_now & (listed_r | segp_r | ~fin_r)) == '0)
    else $error("ilc_jobq_tab: entry released while still in use");
`endif

endmodule
