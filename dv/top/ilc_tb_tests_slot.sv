// Buffer slot tests of the top level: one queue waits for firmware while another reads.
package ilc_tb_slot_pkg;

  import ilc_pkg::NUM_SLOTS;
  import ilc_pkg::SLOTS_PER_BANK;
  import ilc_pkg::RSV_PER_BANK;
  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;
  import ilc_tb_fw_pkg::*;
  import ilc_tb_mbx_iso_pkg::*;
  import ilc_tb_park_pkg::plog;
  import ilc_tb_park_pkg::probe_on;

  localparam int RSV_CAP_RESET = 8;
  localparam int SHARED_SLOTS = 48;
  localparam int JOB_SECTORS = 8;
  localparam int FAIL_BITS = 25;         // errors in every read of a failing sector
  localparam int SOFT_BASE_ROW = 3;
  localparam int SHORT_TR = 40;

  class tb_tests_slot extends tb_tests_mbx_iso;
    tb_job waiting[$];           // jobs of the queue left waiting for firmware
    int wait_slot;
    int wait_gen;
    longint unsigned done_at[int];   // by job id, as seen in the window

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // SLOTS HELD
    // Granted and not yet freed, as the park probe sees them at the allocator.
    function automatic void slots_held(output int reserved[4], output int shared);
      reserved = '{default: 0};
      shared = 0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (!plog.held[s]) continue;
        if (s % SLOTS_PER_BANK < RSV_PER_BANK) reserved[s / SLOTS_PER_BANK / 2]++;
        else shared++;
      end
    endfunction

    function automatic int refusals_of(int q);
      int n;
      n = 0;
      foreach (plog.refusals[i]) if (plog.refusals[i].queue == q) n++;
      return n;
    endfunction

    function automatic int own_reads_of(tb_job list[$]);
      int n;
      n = 0;
      foreach (list[i]) n += plog.own_count(list[i].chan, list[i].die, list[i].row);
      return n;
    endfunction

    // Sectors whose every data byte has reached host memory
    function automatic int delivered_of(tb_job list[$]);
      int n;
      n = 0;
      foreach (list[i]) begin
        for (int k = 0; k < list[i].count; k++) begin
          bit whole;
          whole = 1;
          for (int o = 0; o < list[i].s_bytes() && whole; o++)
            if (!mem.was_written(list[i].host_addr(k * list[i].s_bytes() + o))) whole = 0;
          if (whole) n++;
        end
      end
      return n;
    endfunction

    // JOBS
    function automatic int waiting_mode();
      return make_rcv_mode(0, 0, 0, 0, 0, SOFT_BASE_ROW) | MODE_MBX_EN;
    endfunction

    // Every sector has 25 errors in every read, so it fails hard decode and the centre read
    // and, with Chase off, goes to the mailbox.
    function automatic tb_job failing_job(int q, int chan, int die);
      tb_job j;
      int row;
      row = soft_page(chan, die, fw_mode[q][0]);
      for (int s = 0; s < JOB_SECTORS; s++) store.sector_errors(chan, die, row, s, FAIL_BITS, 0);
      j = rcv_job(q, chan, die, 0, row, 0, JOB_SECTORS);
      for (int s = 0; s < JOB_SECTORS; s++) expect_plan(j, s, 1, ANY_STAGE);
      j.alt_status.push_back(ST_ABORTED);
      return j;
    endfunction

    task automatic clean_jobs(int q, int chan, int die, ref tb_job list[$]);
      tb_job j;
      for (int k = 0; k < 2; k++) begin
        clean_job(q, chan, die, 0, j, JOB_SECTORS, 1, 0);
        list.push_back(j);
      end
      ring(q);
    endtask

    // SET-UP
    task automatic slot_setup(string name);
      fw_init();
      set_timing(SHORT_TR, 60, 300);
      reg_write(R_MBX_TIMEOUT, 'hFFFF_FFFF);
      reg_expect(R_RSV_CAP, RSV_CAP_RESET, $sformatf("%s: RSV_CAP", name));
      if (!probe_on) $fatal(1, "%s: the park probe is not built in", name);
    endtask

    task automatic waiting_queue(int q, int shared_cap, int limit);
      queue_setup(q, 16, 16, 1, limit);
      set_mode(q, 0, waiting_mode());
      reg_write(q_reg(q, Q_SHARED_CAP), shared_cap);
      fw_set_cap(q, 1);
      fw_set_policy(q, FW_NEVER, 0);
    endtask

    task automatic other_queue(int q, int shared_cap = 12);
      queue_setup(q, 8, 8);
      set_mode(q, 0, make_mode(0, 0, 0));
      if (shared_cap != 12) reg_write(q_reg(q, Q_SHARED_CAP), shared_cap);
    endtask

    // WAITING QUEUE IN PLACE
    function automatic void count_reads(output int read, output int soft_done);
      sector_read last;
      read = 0;
      soft_done = 0;
      foreach (waiting[i]) begin
        for (int s = 0; s < waiting[i].count; s++) begin
          int n;
          n = whole_reads(waiting[i], waiting[i].first + s, last);
          if (n > 0) read++;
          if (n > mode_soft_reads(waiting[i].mode)) soft_done++;
        end
      end
    endfunction

    task automatic find_ready(int q);
      wait_slot = -1;
      for (int m = 0; m < 4 && wait_slot < 0; m++) begin
        int state;
        int gen;
        int owner;
        int tag;
        int sector;
        slot_owner(m, state, gen, owner, tag, sector);
        if (state == SLOT_READY && owner == q) begin
          wait_slot = m;
          wait_gen = gen;
        end
      end
    endtask

    // Every sector with a slot has had its soft reads, one is READY in a mailbox slot and read
    // by the firmware model, and the held slots stay the same over two polls. With want_read
    // at -1 a refusal of the queue is needed as well, because then not every sector has a slot.
    task automatic wait_held(string name, int q, int want_read, int limit);
      longint unsigned start;
      int last_held;
      start = cycle;
      last_held = -1;
      forever begin
        int read;
        int soft_done;
        int reserved[4];
        int shared;
        int held;
        bit settled;
        tick(1000);
        count_reads(read, soft_done);
        slots_held(reserved, shared);
        held = shared + reserved.sum();
        settled = read == held && soft_done == read && fw_seen[q] > 0 && fw_busy == 0 &&
                  fw_pending == 0;
        if (want_read >= 0) settled = settled && read == want_read;
        else settled = settled && refusals_of(q) > 0;
        if (settled && held == last_held) begin
          find_ready(q);
          if (wait_slot >= 0) break;
        end
        last_held = settled ? held : -1;
        if (cycle - start > limit)
          $fatal(1, "%s: queue %0d not in place %0d cycles after its submission: %0d sectors read, %0d past their soft reads, %0d slots held, %0d refusals, %0d sectors seen by firmware",
                 name, q, limit, read, soft_done, held, refusals_of(q), fw_seen[q]);
      end
    endtask

    function automatic void expect_waiting_open(string name, int q);
      foreach (waiting[i])
        if (waiting[i].done)
          tb_error($sformatf("%s: queue %0d tag %0h completed with status %0d while its sectors should wait for firmware",
                             name, q, waiting[i].tag, waiting[i].status_seen));
    endfunction

    task automatic expect_still_waiting(string name, int q);
      int state;
      int gen;
      int owner;
      int tag;
      int sector;
      expect_waiting_open(name, q);
      slot_owner(wait_slot, state, gen, owner, tag, sector);
      if (state != SLOT_READY || gen != wait_gen || owner != q)
        tb_error($sformatf("%s: at cycle %0d mailbox slot %0d has state %0d GEN %0d queue %0d, queue %0d held it READY at GEN %0d",
                           name, cycle, wait_slot, state, gen, owner, q, wait_gen));
    endtask

    // OTHER QUEUES
    task automatic run_window(tb_job list[$], longint unsigned since, int window);
      bit all_done;
      do begin
        tick(cycle - since + 32 > window ? 1 : 32);
        all_done = 1;
        foreach (list[i]) begin
          if (list[i].done && !done_at.exists(list[i].id)) done_at[list[i].id] = cycle;
          if (!list[i].done) all_done = 0;
        end
      end while (!all_done && cycle - since < window);
    endtask

    function automatic void expect_through(string name, int q, tb_job list[$], longint unsigned since,
                                           int holder);
      int delivered;
      int ok;
      longint unsigned last;
      delivered = delivered_of(list);
      ok = 0;
      last = since;
      foreach (list[i]) begin
        if (list[i].done && list[i].status_seen == ST_OK) ok++;
        if (done_at.exists(list[i].id) && done_at[list[i].id] > last) last = done_at[list[i].id];
      end
      if (delivered == sectors_of(list) && ok == list.size())
        $display("%0d: %s: queue %0d had its %0d sectors delivered and %0d jobs completed OK %0d cycles after its submission",
                 cycle, name, q, delivered, ok, last - since);
      else
        tb_error($sformatf("%s: queue %0d had %0d of %0d sectors delivered and %0d of %0d jobs completed OK at cycle %0d, %0d cycles after its submission, while queue %0d waits for firmware (%0d own array reads, %0d refusals)",
                           name, q, delivered, sectors_of(list), ok, list.size(), cycle, cycle - since,
                           holder, own_reads_of(list), refusals_of(q)));
    endfunction

    task automatic abort_waiting(string name, int q);
      abort_and_wait(q, 50_000, name);
      wait_queue_done(q, 20_000);
      foreach (waiting[i]) expect_status(waiting[i], ST_ABORTED, $sformatf("%s: queue %0d", name, q));
      $display("%0d: %s: queue %0d aborted, %0d jobs ended", cycle, name, q, waiting.size());
    endtask

    // RESERVED SLOTS ONLY
    // Queue 0 waits for firmware with sixteen sectors on channel 0. Queue 1 has SHARED_CAP 0,
    // so only the reserved slots that RSV_CAP keeps from queue 0 can serve it.
    task automatic t_hold_rsv();
      string name;
      tb_job other[$];
      int reserved[4];
      int shared;
      longint unsigned since;
      name = "slot_hold_rsv";
      slot_setup(name);
      waiting_queue(0, 12, 8);
      other_queue(1, 0);
      fw_start();

      // Queue 0 on dies 0.0 and 0.1
      for (int d = 0; d < 2; d++) begin
        tb_job j;
        j = failing_job(0, 0, d);
        submit(j, 0);
        waiting.push_back(j);
      end
      if (stimulus_errors != 0) $fatal(1, "%s: %0d stimulus errors", name, stimulus_errors);
      ring(0);
      wait_held(name, 0, 2 * JOB_SECTORS, 60_000);
      slots_held(reserved, shared);
      $display("%0d: %s: queue 0 holds %0d reserved slots of channel 0 (RSV_CAP %0d) and %0d shared slots, mailbox slot %0d READY at GEN %0d",
               cycle, name, reserved[0], RSV_CAP_RESET, shared, wait_slot, wait_gen);
      expect_waiting_open(name, 0);
      if (reserved[0] + shared != 2 * JOB_SECTORS)
        tb_error($sformatf("%s: stimulus: queue 0 holds %0d slots, expected one for each of its %0d sectors",
                           name, reserved[0] + shared, 2 * JOB_SECTORS));

      // Queue 1 on die 0.6
      since = cycle;
      clean_jobs(1, 0, 6, other);
      run_window(other, since, 12_000);
      expect_through(name, 1, other, since, 0);
      expect_still_waiting(name, 0);

      abort_waiting(name, 0);
      wait_done(100_000);
      fw_stop();
    endtask

    // EVERY SHARED SLOT
    // Queue 3 waits for firmware with 96 sectors on dies 0 to 3 of channels 1 to 3 and holds
    // every shared slot. Queue 4 on channel 1 can only take the reserved slots that RSV_CAP
    // keeps from queue 3, while queue 5 on channel 0 meets no slot of queue 3.
    task automatic t_hold_shared();
      string name;
      tb_job fourth[$];
      tb_job fifth[$];
      tb_job both[$];
      int reserved[4];
      int shared;
      longint unsigned since;
      name = "slot_hold_shared";
      slot_setup(name);
      waiting_queue(3, SHARED_SLOTS, 16);
      other_queue(4);
      other_queue(5);
      fw_start();

      for (int c = 1; c < 4; c++) begin
        for (int d = 0; d < 4; d++) begin
          tb_job j;
          j = failing_job(3, c, d);
          submit(j, 0);
          waiting.push_back(j);
        end
      end
      if (stimulus_errors != 0) $fatal(1, "%s: %0d stimulus errors", name, stimulus_errors);
      ring(3);
      wait_held(name, 3, -1, 80_000);
      slots_held(reserved, shared);
      $display("%0d: %s: queue 3 holds %0d, %0d and %0d reserved slots of channels 1 to 3 (RSV_CAP %0d) and %0d shared slots, %0d refusals, mailbox slot %0d READY at GEN %0d",
               cycle, name, reserved[1], reserved[2], reserved[3], RSV_CAP_RESET, shared, refusals_of(3),
               wait_slot, wait_gen);
      expect_waiting_open(name, 3);
      if (shared != SHARED_SLOTS)
        tb_error($sformatf("%s: stimulus: queue 3 holds %0d shared slots, expected all %0d", name,
                           shared, SHARED_SLOTS));

      // Queue 4 on die 1.6 and queue 5 on die 0.6
      since = cycle;
      clean_jobs(4, 1, 6, fourth);
      clean_jobs(5, 0, 6, fifth);
      both = {fourth, fifth};
      run_window(both, since, 20_000);
      expect_through(name, 5, fifth, since, 3);
      expect_through(name, 4, fourth, since, 3);
      expect_still_waiting(name, 3);

      abort_waiting(name, 3);
      wait_done(100_000);
      fw_stop();
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "slot_hold_rsv": t_hold_rsv();
        "slot_hold_shared": t_hold_shared();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

  endclass

endpackage
