// Parked-job tests of the top level: the die handed to another queue, resume and order.
package ilc_tb_park_test_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;
  import ilc_tb_park_pkg::*;

  // Reserved slots of a channel
  localparam int CHAN_RESERVED = 12;

  // A queue's reserved slots of one channel at RSV_CAP's reset value
  localparam int QUEUE_RESERVED = 8;

  class tb_tests_park extends tb_tests_rcv;
    bit stop_threads;
    int stalls;
    int cap_writes;
    int shared_cap[8];
    int rcv_cap;

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // HOST WRITES
    // Every write handshake is refused, so each sector keeps its slot until release.
    function automatic void hold_writes();
      axi_knobs.aw_ready_pct = 0;
      axi_knobs.w_ready_pct = 0;
    endfunction

    function automatic void release_writes(int pct = 100);
      axi_knobs.aw_ready_pct = pct;
      axi_knobs.w_ready_pct = pct;
    endfunction

    task automatic wait_own_reads(tb_job j, int count, int limit);
      longint unsigned start;
      start = cycle;
      while (plog.own_count(j.chan, j.die, j.row) < count && cycle - start < limit) tick(8);
    endtask

    task automatic wait_refusal(tb_job j, int limit);
      longint unsigned start;
      start = cycle;
      while (plog.first_refusal(j.chan, j.die, j.row) == null && cycle - start < limit) tick(8);
    endtask

    function automatic void expect_no_violations(string what);
      plog.report(what);
      if (plog.violations() != 0)
        tb_error($sformatf("%s: %0d parked-job rule violations", what, plog.violations()));
    endfunction

    // SHARED_CAP
    // Queue 0 holds RSV_CAP of channel 2's reserved slots and its SHARED_CAP of shared ones
    // with host writes held, so its 24-sector job on die 2.3 parks. Queue 1's job on the same die must
    // take the die within the bound. Once the writes go on, the parked job resumes at the
    // refused sector.
    task automatic t_shared_cap();
      tb_job parked;
      tb_job other;
      refusal r;
      array_read resume;
      longint gap;
      longint unsigned released;
      string note;
      int cap;
      int len;
      cap = 2;
      fw_init();
      queue_setup(0, 16, 16, 1, 8);
      queue_setup(1, 16, 16, 1, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(1, 0, make_mode(0, 0, 0));
      reg_write(q_reg(0, Q_SHARED_CAP), cap);
      if (!probe_on) tb_error("park_shared_cap: the park probe is not built in");
      len = sector_len(8, 512);

      // The parked job takes the die first, then queue 1's job waits for it
      hold_writes();
      clean_job(0, 2, 3, 0, parked, 24, 1);
      wait_own_reads(parked, 1, 20_000);
      if (plog.own_count(parked.chan, parked.die, parked.row) == 0)
        tb_error("park_shared_cap: queue 0 job has no array read 20,000 cycles after its submission");
      clean_job(1, 2, 3, 0, other, 4, 1);

      // Refused once RSV_CAP and SHARED_CAP are reached
      wait_refusal(parked, 40_000);
      r = plog.first_refusal(parked.chan, parked.die, parked.row);
      if (r == null) begin
        tb_error("park_shared_cap: queue 0 job never refused a slot");
      end else begin
        $display("park_shared_cap: queue 0 job refused at relative sector %0d, cycle %0d", r.rel, r.cycle);
        if (r.rel != QUEUE_RESERVED + cap)
          tb_error($sformatf("park_shared_cap: refused at relative sector %0d, expected %0d (RSV_CAP and SHARED_CAP)",
                             r.rel, QUEUE_RESERVED + cap));
      end

      // Queue 1's array read within the bound of the parked job's last data-out
      wait_own_reads(other, 1, 20_000);
      gap = other_read_gap(parked, other, note);
      case (gap)
        -1: tb_error($sformatf("park_shared_cap: queue 1 job on die 2.3 has no array read %0d cycles after its submission",
                               cycle - other.submit_cycle));
        -2: ;
        -3: tb_error("park_shared_cap: queue 1 job read before queue 0 parked, so the stimulus missed");
        default: begin
          array_read a;
          a = plog.own_read(other.chan, other.die, other.row, 0);
          $display("park_shared_cap: queue 1 array read %0d cycles after the parked job's last step (%s)", gap,
                   note);
          if (a.prior == null || a.prior.op != 4 || a.prior.ce != parked.die)
            tb_error($sformatf("park_shared_cap: the step before queue 1's array read is not a data-out of die 2.3 (%s)",
                               note));
          if (gap > HANDOVER_BOUND)
            tb_error($sformatf("park_shared_cap: queue 1 array read %0d cycles after the parked job's last data-out, bound %0d",
                               gap, HANDOVER_BOUND));
        end
      endcase

      // Nothing frees a slot, so the parked job stays off the die
      tick(10_000);
      if (plog.own_count(parked.chan, parked.die, parked.row) != 1)
        tb_error($sformatf("park_shared_cap: queue 0 job made %0d array reads with host writes held",
                           plog.own_count(parked.chan, parked.die, parked.row)));
      if (parked.done || other.done) tb_error("park_shared_cap: a job completed with host writes held");

      // Writes go on, and the parked job resumes at the refused sector
      released = cycle;
      release_writes();
      wait_done(200_000);
      expect_status(parked, ST_OK, "park_shared_cap parked job");
      expect_status(other, ST_OK, "park_shared_cap other queue");
      resume = plog.own_read(parked.chan, parked.die, parked.row, 1);
      if (resume == null) begin
        tb_error("park_shared_cap: the parked job completed without a second array read");
      end else begin
        if (resume.start < released)
          tb_error("park_shared_cap: the parked job read again before the writes went on");
        else
          $display("park_shared_cap: resume array read %0d cycles after the writes went on",
                   resume.start - released);
        if (r != null && resume.column != (parked.first + r.rel) * len)
          tb_error($sformatf("park_shared_cap: resume read at column %0d, expected sector %0d (column %0d)",
                             resume.column, parked.first + r.rel, (parked.first + r.rel) * len));
      end
      expect_no_violations("park_shared_cap");
    endtask

    // RSV_CAP
    // Queue 0 has SHARED_CAP 0, so with host writes held its 16-sector job on die 1.2 parks
    // at RSV_CAP. Queue 1, also at SHARED_CAP 0, must still get reserved slots of channel 1
    // for a 2-sector job on die 1.5. Raising RSV_CAP to 9 leaves one reserved slot free
    // after queue 0 takes its ninth, so the second refusal comes from the cap and not from a
    // full channel.
    task automatic t_rsv_cap();
      tb_job parked;
      tb_job other;
      refusal first;
      refusal second;
      array_read resume;
      longint unsigned start;
      longint unsigned raised;
      longint unsigned released;
      int frees;
      int raise;
      int len;
      raise = 9;
      fw_init();
      queue_setup(0, 16, 16, 1, 8);
      queue_setup(1, 16, 16, 1, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(1, 0, make_mode(0, 0, 0));
      reg_write(q_reg(0, Q_SHARED_CAP), 0);
      reg_write(q_reg(1, Q_SHARED_CAP), 0);
      reg_expect(R_RSV_CAP, QUEUE_RESERVED, "park_rsv_cap: RSV_CAP reset");
      if (!probe_on) tb_error("park_rsv_cap: the park probe is not built in");
      len = sector_len(8, 512);

      // Queue 0 parks at RSV_CAP
      hold_writes();
      clean_job(0, 1, 2, 0, parked, 16, 1);
      wait_refusal(parked, 40_000);
      first = plog.first_refusal(parked.chan, parked.die, parked.row);
      if (first == null) begin
        tb_error("park_rsv_cap: queue 0 job never refused a slot");
      end else begin
        $display("park_rsv_cap: queue 0 job refused at relative sector %0d, cycle %0d, holding %0d reserved slots",
                 first.rel, first.cycle, plog.rsv_count(0, 1));
        if (first.rel != QUEUE_RESERVED)
          tb_error($sformatf("park_rsv_cap: refused at relative sector %0d, expected %0d (RSV_CAP with SHARED_CAP 0)",
                             first.rel, QUEUE_RESERVED));
      end

      // Queue 1 still gets reserved slots of the channel
      clean_job(1, 1, 5, 0, other, 2, 1);
      start = cycle;
      while (plog.rsv_count(1, 1) < 2 && cycle - start < 20_000) tick(8);
      tick(200);
      $display("park_rsv_cap: queue 1 holds %0d reserved slots of channel 1, queue 0 holds %0d",
               plog.rsv_count(1, 1), plog.rsv_count(0, 1));
      if (plog.rsv_count(1, 1) != 2)
        tb_error($sformatf("park_rsv_cap: queue 1 holds %0d reserved slots of channel 1 while queue 0 is at RSV_CAP, expected 2",
                           plog.rsv_count(1, 1)));
      if (plog.first_refusal(other.chan, other.die, other.row) != null)
        tb_error("park_rsv_cap: queue 1 job refused a slot while reserved slots of its channel were free");

      // Nothing changes, so the parked job stays off the die
      tick(5_000);
      if (plog.own_count(parked.chan, parked.die, parked.row) != 1)
        tb_error($sformatf("park_rsv_cap: queue 0 job made %0d array reads before RSV_CAP was written",
                           plog.own_count(parked.chan, parked.die, parked.row)));

      // The cap write alone lets the parked job go on
      frees = plog.frees;
      raised = cycle;
      reg_write(R_RSV_CAP, raise);
      reg_expect(R_RSV_CAP, raise, "park_rsv_cap: RSV_CAP after the write");
      wait_own_reads(parked, 2, 20_000);
      resume = plog.own_read(parked.chan, parked.die, parked.row, 1);
      if (resume == null) begin
        tb_error($sformatf("park_rsv_cap: queue 0 job made no array read in the 20,000 cycles after RSV_CAP went to %0d",
                           raise));
      end else begin
        $display("park_rsv_cap: resume array read %0d cycles after the RSV_CAP write (%s)", resume.start - raised,
                 first == null ? "no refusal" : first.event_seen);
        if (resume.start < raised) tb_error("park_rsv_cap: the parked job read again before the RSV_CAP write");
        if (first != null && resume.column != (parked.first + first.rel) * len)
          tb_error($sformatf("park_rsv_cap: resume read at column %0d, expected sector %0d (column %0d)",
                             resume.column, parked.first + first.rel, (parked.first + first.rel) * len));
      end

      // Refused again at the raised cap, with a reserved slot still free
      start = cycle;
      second = null;
      while (second == null && cycle - start < 20_000) begin
        tick(8);
        foreach (plog.refusals[i])
          if (plog.refusals[i].row == parked.row && plog.refusals[i].chan == parked.chan &&
              plog.refusals[i].cycle > raised)
            second = plog.refusals[i];
      end
      if (second == null) begin
        tb_error("park_rsv_cap: queue 0 job not refused again after the RSV_CAP write");
      end else begin
        $display("park_rsv_cap: queue 0 job refused again at relative sector %0d, holding %0d reserved slots",
                 second.rel, plog.rsv_count(0, 1));
        if (second.rel != raise)
          tb_error($sformatf("park_rsv_cap: refused again at relative sector %0d, expected %0d (RSV_CAP %0d)",
                             second.rel, raise, raise));
        if (second.channel_full)
          tb_error("park_rsv_cap: every reserved slot of channel 1 held at the second refusal, so the stimulus missed");
      end
      if (plog.frees != frees)
        tb_error($sformatf("park_rsv_cap: %0d slots freed with host writes held", plog.frees - frees));

      // Writes go on, and both jobs complete
      tick(2_000);
      released = cycle;
      release_writes();
      wait_done(200_000);
      expect_status(parked, ST_OK, "park_rsv_cap parked job");
      expect_status(other, ST_OK, "park_rsv_cap other queue");
      resume = plog.own_read(parked.chan, parked.die, parked.row, -1);
      if (resume != null && second != null && resume.start < released)
        tb_error("park_rsv_cap: the parked job's last array read came before the writes went on");
      expect_no_violations("park_rsv_cap");
    endtask

    // RANDOM
    // Host writes stop now and then, so that reserved slots fill and SHARED_CAP refuses.
    task automatic write_stalls();
      while (!stop_threads) begin
        tick(6_000 + $urandom_range(6_000));
        if (stop_threads) break;
        hold_writes();
        stalls++;
        tick(3_000 + $urandom_range(5_000));
        release_writes(50 + $urandom_range(50));
      end
      release_writes();
    endtask

    task automatic cap_changes(int nq);
      while (!stop_threads) begin
        tick(4_000 + $urandom_range(10_000));
        if (stop_threads) break;
        if ($urandom_range(3) == 0) begin
          rcv_cap = 1 + $urandom_range(2);
          reg_write(R_DIE_RCV_CAP, rcv_cap);
        end else begin
          int q;
          q = $urandom_range(nq - 1);
          shared_cap[q] = 1 + $urandom_range(3);
          reg_write(q_reg(q, Q_SHARED_CAP), shared_cap[q]);
        end
        cap_writes++;
      end
    endtask

    // A queue's jobs on a die start their array reads in admission order, and the next one
    // only after every array read of the one before.
    function automatic void check_die_order(tb_job all[$]);
      tb_job list[int][$];
      int pairs;
      foreach (all[i]) list[(all[i].queue * 4 + all[i].chan) * 8 + all[i].die].push_back(all[i]);
      pairs = 0;
      foreach (list[k]) begin
        for (int i = 0; i < list[k].size(); i++) begin
          tb_job j;
          array_read first;
          j = list[k][i];
          first = plog.own_read(j.chan, j.die, j.row, 0);
          if (first == null) begin
            tb_error($sformatf("park_random: queue %0d tag %0h on die %0d.%0d has no array read", j.queue,
                               j.tag, j.chan, j.die));
            continue;
          end
          if (i > 0) begin
            tb_job earlier;
            array_read last;
            earlier = list[k][i - 1];
            last = plog.own_read(earlier.chan, earlier.die, earlier.row, -1);
            pairs++;
            if (last != null && last.start >= first.start)
              tb_error($sformatf("park_random: queue %0d die %0d.%0d: tag %0h read at %0d, before the last array read of tag %0h (index %0d) at %0d",
                                 j.queue, j.chan, j.die, j.tag, first.start, earlier.tag, earlier.sq_index,
                                 last.start));
          end
        end
      end
      $display("park_random: %0d pairs of jobs checked for order on their die", pairs);
    endfunction

    task automatic t_random();
      tb_job all[$];
      int njobs;
      int nq;
      int chans[2];
      int parked_jobs;
      int resumed_jobs;
      if (!$value$plusargs("jobs=%d", njobs)) njobs = 24;
      fw_init();
      set_timing(1000, 60, 300);
      random_table();
      if (!probe_on) tb_error("park_random: the park probe is not built in");
      axi_knobs.set_backpressure(40 + $urandom_range(50), 1 + $urandom_range(16));
      set_chase_share(1 + $urandom_range(15));
      rcv_cap = 1 + $urandom_range(1);
      reg_write(R_DIE_RCV_CAP, rcv_cap);
      nq = 3 + $urandom_range(1);
      for (int q = 0; q < nq; q++) begin
        queue_setup(q, njobs + 1, 2 + $urandom_range(14), 1 + $urandom_range(3), 3 + $urandom_range(5));
        shared_cap[q] = 1 + $urandom_range(1);
        reg_write(q_reg(q, Q_SHARED_CAP), shared_cap[q]);
        reg_write(q_reg(q, Q_SOFT_CAP), 1 + $urandom_range(2));
        for (int p = 0; p < 4; p++) set_mode(q, p, random_rcv_mode());
        $display("queue %0d: SHARED_CAP %0d, modes %05h %05h %05h %05h", q, shared_cap[q], fw_mode[q][0],
                 fw_mode[q][1], fw_mode[q][2], fw_mode[q][3]);
      end
      chans[0] = $urandom_range(3);
      chans[1] = (chans[0] + 1 + $urandom_range(2)) % 4;
      $display("DIE_RCV_CAP %0d, CHASE_SHARE %0d, dies %0d.0, %0d.1 and %0d.0", rcv_cap, chase_share,
               chans[0], chans[0], chans[1]);

      // Every queue on the same three dies, rung per queue at the end
      for (int k = 0; k < njobs; k++) begin
        tb_job j;
        int q;
        int spot;
        q = k < nq ? k : $urandom_range(nq - 1);
        spot = $urandom_range(2);
        j = random_rcv_job(q, chans[spot / 2], spot % 2, $urandom_range(3), 2);
        submit(j, 0);
        all.push_back(j);
      end
      if (stimulus_errors != 0) $fatal(1, "park_random: %0d stimulus errors", stimulus_errors);
      for (int q = 0; q < nq; q++) ring(q);

      stop_threads = 0;
      fork
        write_stalls();
        cap_changes(nq);
      join_none
      wait_done(400_000);
      stop_threads = 1;
      tick(20);
      release_writes();

      // Every parked job completed once (the scoreboard), and resumed with an array read
      parked_jobs = 0;
      resumed_jobs = 0;
      foreach (all[i]) begin
        if (plog.first_refusal(all[i].chan, all[i].die, all[i].row) == null) continue;
        parked_jobs++;
        if (plog.own_count(all[i].chan, all[i].die, all[i].row) > 1) resumed_jobs++;
        if (!all[i].done) tb_error($sformatf("park_random: parked tag %0h never completed", all[i].tag));
      end
      $display("park_random: %0d of %0d jobs refused a slot, %0d of them read again; %0d write stalls, %0d cap writes",
               parked_jobs, all.size(), resumed_jobs, stalls, cap_writes);
      plog.report("park_random");
      if (parked_jobs == 0) tb_error("park_random: no job was refused a slot, so nothing was tested");
      check_die_order(all);
      check_offset_sets("park_random");
      if (plog.violations() != 0)
        tb_error($sformatf("park_random: %0d parked-job rule violations", plog.violations()));
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "park_shared_cap": t_shared_cap();
        "park_rsv_cap": t_rsv_cap();
        "park_random": t_random();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

  endclass

endpackage
