// Queue abort and channel reset tests of the top level.
package ilc_tb_ctl_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;

  class tb_tests_ctl extends tb_tests;
    // Jobs that may end with an abort or channel reset status
    tb_job loose[$];
    int unsigned loose_allowed[int];    // bit per accepted status
    int unsigned cq_at[int];
    int cq_len[int];
    int written_at_abort[int];

    // Tallies
    int ended[16];
    int partial_sectors;
    int bytes_after_abort;
    int unfetched;

    bit [3:0] fw_chan_reset;
    int steps_held[4];

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // LOOSE JOBS
    // Accept the status as well as the model's outcome. timeout_ok keeps the scoreboard from
    // flagging sectors that were never read, and check_loose narrows the status again.
    function automatic void allow(tb_job j, int status);
      if (!loose_allowed.exists(j.id)) begin
        loose.push_back(j);
        loose_allowed[j.id] = 1 << ST_OK;
        cq_at[j.id] = fw_cq_base[j.queue];
        cq_len[j.id] = fw_cq_size[j.queue];
      end
      loose_allowed[j.id] |= 1 << status;
      j.timeout_ok = 1;
      j.alt_status.push_back(status);
    endfunction

    function automatic bit [31:0] sector_mask(int count);
      return count >= 32 ? 32'hFFFF_FFFF : (32'd1 << count) - 1;
    endfunction

    function automatic bit find_entry(tb_job j, output int unsigned e[8]);
      for (int i = 0; i < cq_len[j.id]; i++) begin
        int unsigned a;
        a = cq_at[j.id] + 32 * i;
        if (!mem.was_written(a)) continue;
        if ((mem.peek32(a) & 'hFFFF) != j.tag || (mem.peek32(a + 4) & 'h3FF) != j.sq_index) continue;
        for (int w = 0; w < 8; w++) e[w] = mem.peek32(a + 4 * w);
        return 1;
      end
      return 0;
    endfunction

    function automatic int written_bytes(tb_job j, int sector);
      int n;
      int s;
      n = 0;
      s = j.s_bytes();
      if (j.kind() == 0)
        for (int o = 0; o < s; o++) n += mem.was_written(j.host_addr(sector * s + o));
      if (j.meta_en && j.kind() != 1)
        for (int o = 0; o < 16; o++) n += mem.was_written(j.meta_addr + 16 * sector + o);
      return n;
    endfunction

    function automatic int job_written(tb_job j);
      int n;
      n = 0;
      for (int i = 0; i < j.count; i++) n += written_bytes(j, i);
      return n;
    endfunction

    // Entry fields the scoreboard leaves out on an accepted alternative status, and the rule
    // that a sector without its FAIL bit was delivered in full.
    function automatic void check_loose(tb_job j);
      int unsigned e[8];
      int full;
      if (!j.done) begin
        tb_error($sformatf("queue %0d tag %0h never completed", j.queue, j.tag));
        return;
      end
      ended[j.status_seen]++;
      if (!loose_allowed[j.id][j.status_seen]) begin
        tb_error($sformatf("queue %0d tag %0h chan %0d die %0d: status %0d, allowed mask %b",
                           j.queue, j.tag, j.chan, j.die, j.status_seen, loose_allowed[j.id]));
        return;
      end
      if (j.status_seen == ST_OK) return;
      if (!find_entry(j, e)) begin
        tb_error($sformatf("queue %0d tag %0h: entry not found in the completion ring", j.queue,
                           j.tag));
        return;
      end
      if (((e[1] >> 24) & 'h3F) != j.count)
        tb_error($sformatf("queue %0d tag %0h: COUNT %0d, expected %0d", j.queue, j.tag,
                           (e[1] >> 24) & 'h3F, j.count));
      if ((e[2] & ~sector_mask(j.count)) != 0)
        tb_error($sformatf("queue %0d tag %0h: FAIL %08h past COUNT %0d", j.queue, j.tag, e[2],
                           j.count));
      for (int w = 3; w < 8; w++) begin
        if (e[w] != 0)
          tb_error($sformatf("queue %0d tag %0h status %0d: dword %0d is %08h on a clean page",
                             j.queue, j.tag, j.status_seen, w, e[w]));
      end
      full = j.s_bytes() * (j.kind() == 0) + 16 * (j.meta_en && j.kind() != 1);
      for (int i = 0; i < j.count; i++) begin
        int n;
        n = written_bytes(j, i);
        if (!e[2][i] && n != full)
          tb_error($sformatf("queue %0d tag %0h status %0d: sector %0d has no FAIL bit but %0d of %0d bytes written",
                             j.queue, j.tag, j.status_seen, j.first + i, n, full));
        if (e[2][i] && n != 0) partial_sectors++;
      end
    endfunction

    task automatic check_all_loose();
      foreach (loose[i]) if (loose[i].done) check_loose(loose[i]);
      $display("loose jobs %0d: OK %0d, CHANNEL_RESET %0d, ABORTED %0d, never fetched %0d",
               loose.size(), ended[ST_OK], ended[ST_CHANNEL_RESET], ended[ST_ABORTED], unfetched);
      if (partial_sectors != 0)
        $display("sectors with FAIL set and some bytes written: %0d", partial_sectors);
    endtask

    // QUEUE ABORT
    // Write ABORT, then follow Q_STATE through ABORTING to DISABLED.
    task automatic abort_queue(int q, int unsigned ctrl, bit expect_aborting,
                               output longint unsigned at);
      int unsigned v;
      int reads;
      reg_write(q_reg(q, Q_CTRL), ctrl);
      at = cycle;
      reads = 0;
      forever begin
        reg_read(q_reg(q, Q_STATE), v);
        if (reads == 0 && expect_aborting && v != 2)
          tb_error($sformatf("queue %0d: Q_STATE reads %0d right after the abort, expected 2", q, v));
        reads++;
        if (v == 0) break;
        if (v != 2) begin
          tb_error($sformatf("queue %0d: Q_STATE reads %0d while aborting", q, v));
          break;
        end
        if (cycle - at > 100_000) $fatal(1, "queue %0d stays ABORTING", q);
      end
      $display("%0d: queue %0d DISABLED %0d cycles after the abort, %0d reads", cycle, q,
               cycle - at, reads);
      reg_expect(q_reg(q, Q_CTRL), 0, "Q_CTRL after the abort");
    endtask

    // Fetched jobs must have ended by now. Later descriptors were never fetched and stay so.
    task automatic settle_abort(int q, tb_job list[$]);
      int unsigned head;
      tick(100);
      reg_read(q_reg(q, Q_SQ_HEAD), head);
      foreach (list[i]) begin
        tb_job j;
        j = list[i];
        if (j.sq_index < head) begin
          if (!j.done)
            tb_error($sformatf("queue %0d tag %0h index %0d fetched but still open when DISABLED",
                               q, j.tag, j.sq_index));
        end else if (j.done) begin
          tb_error($sformatf("queue %0d tag %0h index %0d completed but SQ_HEAD is %0d", q, j.tag,
                             j.sq_index, head));
        end else begin
          sb.release_job(j);
          unfetched++;
        end
      end
      tick(1500);
      reg_expect(q_reg(q, Q_SQ_HEAD), head, "no fetch after the abort");
    endtask

    // Enable a queue again on new rings, with the collector kept off the old tail.
    task automatic requeue(int q, int sq_size, int cq_size, int weight = 1, int limit = 8);
      stop_collector();
      fw_live[q] = 0;
      queue_setup(q, sq_size, cq_size, weight, limit);
      collect_on = 1;
    endtask

    function automatic int done_of(tb_job list[$]);
      int n;
      n = 0;
      foreach (list[i]) n += list[i].done;
      return n;
    endfunction

    // CHANNEL RESET
    task automatic chan_reset_set(int c);
      fw_chan_reset[c] = 1;
      reg_write(R_CHAN_RESET, fw_chan_reset);
      show_dout(c);
      tick(2);
      steps_held[c] = phys[c].steps;
    endtask

    function automatic void show_dout(int c);
      for (int d = 0; d < 8; d++) begin
        if (dies[c][d].current == null) continue;
        $display("%0d: channel %0d reset in a data-out of die %0d row %06h sector %0d at byte %0d of %0d",
                 cycle, c, d, dies[c][d].current.row, dies[c][d].current.sector,
                 dies[c][d].current.last, dies[c][d].current.raw.size());
      end
    endfunction

    // A write, and a read presented lag cycles after the write was taken (-1 for the same cycle).
    task automatic write_then_read(int unsigned waddr, int unsigned wdata, int unsigned raddr,
                                   int lag, output int unsigned rdata);
      logic [31:0] value;
      bit was_on;
      was_on = collect_on;
      stop_collector();
      fork
        csr.write(16'(waddr), wdata);
        begin
          if (lag >= 0) begin
            bit aw_done;
            bit w_done;
            aw_done = 0;
            w_done = 0;
            while (!(aw_done && w_done)) begin
              @(posedge vif.clk);
              if (vif.awvalid === 1'b1 && vif.awready === 1'b1) aw_done = 1;
              if (vif.wvalid === 1'b1 && vif.wready === 1'b1) w_done = 1;
            end
            repeat (lag) @(posedge vif.clk);
          end
          csr.read(16'(raddr), value);
        end
      join
      rdata = value;
      collect_on = was_on;
    endtask

    // Clear the bit with a Q_STATE read close behind, then wait out the die reset pass.
    task automatic chan_reset_clear(int c, int lag, int probe_q, int probe_state);
      int resets_before[8];
      int unsigned v;
      bit seen;
      int n;
      longint unsigned start;
      if (phys[c].steps != steps_held[c])
        tb_error($sformatf("channel %0d took %0d steps while held in reset", c,
                           phys[c].steps - steps_held[c]));
      for (int d = 0; d < 8; d++) resets_before[d] = dies[c][d].resets;
      fw_chan_reset[c] = 0;
      write_then_read(R_CHAN_RESET, fw_chan_reset, q_reg(probe_q, Q_STATE), lag, v);
      if (v != probe_state)
        tb_error($sformatf("queue %0d Q_STATE reads %0d %0d cycles after CHAN_RESET cleared, expected %0d",
                           probe_q, v, lag, probe_state));
      start = cycle;
      seen = 0;
      n = 0;
      do begin
        reg_read(R_CHAN_STATUS, v);
        if (v[8 + c]) seen = 1;
        if (++n > 20000) $fatal(1, "CHAN_STATUS bit %0d stays set", 8 + c);
      end while (v[8 + c]);
      if (!seen) tb_error($sformatf("CHAN_STATUS bit %0d never read 1 after the clear", 8 + c));
      for (int d = 0; d < 8; d++) begin
        if (dies[c][d].resets == resets_before[d])
          tb_error($sformatf("die %0d.%0d had no reset command in the pass after the channel reset",
                             c, d));
      end
      $display("%0d: channel %0d die reset pass over in %0d cycles", cycle, c, cycle - start);
    endtask

    function automatic bit chan_in_dout(int c);
      for (int d = 0; d < 8; d++) if (dies[c][d].current != null) return 1;
      return 0;
    endfunction

    // A data-out on channel c some bytes into a sector that is not the first of its job, so
    // the previous sector has just arrived in full.
    function automatic bit chan_past_sector(int c, int min_byte);
      for (int d = 0; d < 8; d++) begin
        sector_read r;
        r = dies[c][d].current;
        if (r == null || r.first != 0 || r.last < min_byte || r.last > min_byte + 24) continue;
        foreach (sb.jobs[id]) begin
          tb_job j;
          j = sb.jobs[id];
          if (j.chan == c && j.die == d && j.row == r.row && r.sector > j.first) return 1;
        end
      end
      return 0;
    endfunction

    function automatic bit chan_writes_open(int c);
      foreach (sb.outstanding[i])
        foreach (sb.outstanding[i].owners[k])
          if (sb.jobs.exists(sb.outstanding[i].owners[k]) &&
              sb.jobs[sb.outstanding[i].owners[k]].chan == c) return 1;
      return 0;
    endfunction

    // ABORT IN TRAFFIC
    // Queue 1 is aborted while queues 0 and 2 stream on the same channels and dies.
    task automatic t_abort_mid();
      tb_job j;
      tb_job victims[$];
      tb_job open_at_abort[$];
      longint unsigned at;
      int need;
      fw_init();
      queue_setup(0, 32, 64, 1, 6);
      queue_setup(1, 32, 64, 1, 8);
      queue_setup(2, 32, 64, 2, 6);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(0, 1, make_mode(1, 3, 0));
      set_mode(1, 0, make_mode(1, 2, 0));
      set_mode(1, 1, make_mode(0, 5, 0));
      set_mode(2, 0, make_mode(0, 1, 0));
      axi_knobs.set_backpressure(70, 12);

      for (int k = 0; k < 24; k++) begin
        clean_job(1, k % 4, (k / 4) % 8, k % 2, j, 0, 1 + $urandom_range(3), 0);
        allow(j, ST_ABORTED);
        victims.push_back(j);
        clean_job(0, (k + 1) % 4, (k / 4) % 8, k % 2, j, 0, 1 + $urandom_range(2), 0);
        clean_job(2, (k + 2) % 4, (k / 4) % 8, 0, j, 0, 1 + $urandom_range(2), 0);
      end
      for (int q = 0; q < 3; q++) ring(q);

      // Abort once a few jobs are done and the next ones are on the dies
      need = 2 + $urandom_range(4);
      while (done_of(victims) < need) begin
        tick();
        if (cycle > 300_000) $fatal(1, "abort: queue 1 completes nothing");
      end
      tick($urandom_range(800));
      foreach (victims[i]) begin
        if (victims[i].done) continue;
        open_at_abort.push_back(victims[i]);
        written_at_abort[victims[i].id] = job_written(victims[i]);
      end
      abort_queue(1, 3, 1, at);
      settle_abort(1, victims);
      foreach (open_at_abort[i]) begin
        tb_job v;
        v = open_at_abort[i];
        if (v.done && v.status_seen == ST_ABORTED)
          bytes_after_abort += job_written(v) - written_at_abort[v.id];
      end
      $display("queue 1: %0d jobs open at the abort, %0d host bytes of ABORTED jobs written after it",
               open_at_abort.size(), bytes_after_abort);
      wait_done(400_000, "queues 0 and 2 after the abort");
      check_all_loose();
      if (ended[ST_ABORTED] == 0) tb_error("abort: no job of queue 1 ended ABORTED");

      // Queue 1 again, next to queue 0
      requeue(1, 16, 16, 1, 8);
      set_mode(1, 0, make_mode(0, 4, 0));
      axi_knobs.set_backpressure(100, 4);
      for (int k = 0; k < 10; k++) begin
        clean_job(1, k % 4, (k + 3) % 8, 0, j, 0, 2, 0);
        clean_job(0, (k + 2) % 4, (k + 3) % 8, 0, j, 0, 1, 0);
      end
      ring(0);
      ring(1);
      wait_done(400_000, "queue 1 enabled again");
    endtask

    // ABORT OF JOBS WAITING FOR A DIE
    // Queue 0 holds die (c, d) with a long array read. Queue 1 queues jobs behind it and is
    // aborted. Queue 2 is rung in the same breath and must get fresh table entries.
    task automatic t_abort_wait();
      tb_job j;
      tb_job holder;
      tb_job holder2;
      tb_job victims[$];
      tb_job late[$];
      longint unsigned at;
      int c;
      int d;
      int d2;
      int unsigned head;
      int n;
      fw_init();
      queue_setup(0, 8, 8, 1, 4);
      queue_setup(1, 32, 64, 1, 16);
      queue_setup(2, 64, 64, 1, 16);
      for (int q = 0; q < 3; q++) begin
        set_mode(q, 0, make_mode(0, 0, 0));
        set_mode(q, 1, make_mode(1, 2, 0));
      end
      c = $urandom_range(3);
      d = $urandom_range(7);
      d2 = (d + 1 + $urandom_range(6)) % 8;
      dies[c][d].t_r = 14000;
      dies[c][d2].t_r = 14000;
      clean_job(0, c, d, 0, holder, 32, 2);
      clean_job(0, c, d2, 1, holder2, 16, 2);
      n = 0;
      while (dies[c][d].array_reads == 0 || dies[c][d2].array_reads == 0) begin
        tick();
        if (++n > 20000) $fatal(1, "abort wait: the long reads never start");
      end

      // Queue 1 behind the two busy dies
      for (int k = 0; k < 8; k++) begin
        clean_job(1, c, k % 2 ? d2 : d, k % 2, j, 1 + $urandom_range(7), 1 + $urandom_range(2), 0);
        allow(j, ST_ABORTED);
        victims.push_back(j);
      end
      ring(1);
      n = 0;
      do begin
        reg_read(q_reg(1, Q_SQ_HEAD), head);
        if (++n > 5000) $fatal(1, "abort wait: queue 1 descriptors never fetched");
      end while (head != 8);
      tick(400);

      // Queue 2 prepared, rung right after the abort
      for (int k = 0; k < 40; k++) begin
        int ch;
        ch = k % 4;
        clean_job(2, ch, ch == c && (k / 4) % 8 == d ? (d + 4) % 8 : (k / 4) % 8, k % 2, j,
                  1 + $urandom_range(6), 1 + $urandom_range(2), 0);
        late.push_back(j);
      end
      reg_write(q_reg(1, Q_CTRL), 2);
      at = cycle;
      ring(2);
      begin
        int unsigned v;
        n = 0;
        do begin
          reg_read(q_reg(1, Q_STATE), v);
          if (v != 0 && v != 2) tb_error($sformatf("queue 1: Q_STATE reads %0d while aborting", v));
          if (++n > 20000) $fatal(1, "queue 1 stays ABORTING");
        end while (v != 0);
      end
      $display("%0d: queue 1 DISABLED %0d cycles after the abort", cycle, cycle - at);
      reg_expect(q_reg(1, Q_CTRL), 0, "Q_CTRL after the abort");
      settle_abort(1, victims);
      foreach (victims[i]) begin
        if (!victims[i].done) continue;
        if (victims[i].status_seen != ST_ABORTED)
          tb_error($sformatf("queue 1 tag %0h waiting for a die: status %0d, expected ABORTED",
                             victims[i].tag, victims[i].status_seen));
        else if (victims[i].fail_seen != sector_mask(victims[i].count))
          tb_error($sformatf("queue 1 tag %0h waiting for a die: FAIL %08h", victims[i].tag,
                             victims[i].fail_seen));
        if (store.page_read_since(c, victims[i].die, victims[i].row, victims[i].submit_cycle))
          tb_error($sformatf("queue 1 tag %0h: page read after the abort", victims[i].tag));
      end
      if (holder.done || holder2.done)
        tb_error("abort wait: a holding job ended before the aborted jobs were settled");
      wait_done(400_000, "holders and queue 2");
      dies[c][d].t_r = 2000;
      dies[c][d2].t_r = 2000;
      check_all_loose();
      foreach (victims[i])
        if (store.page_read_since(c, victims[i].die, victims[i].row, victims[i].submit_cycle))
          tb_error($sformatf("queue 1 tag %0h: page read after the abort", victims[i].tag));

      // Queue 1 again
      requeue(1, 8, 8, 1, 8);
      for (int k = 0; k < 4; k++) clean_job(1, c, k % 2 ? d2 : d, 0, j, 3, 1);
      wait_done(200_000, "queue 1 enabled again");
    endtask

    // CHANNEL RESET
    // Jobs of channel c submitted before the clear may end CHANNEL_RESET. Other channels
    // must not notice.
    task automatic chan_reset_run(string variant);
      tb_job j;
      tb_job on_c[$];
      int c;
      int hold;
      int n;
      int lag;
      int edge_byte;
      bit queued;
      bit axi;
      queued = variant == "queued";
      axi = variant == "axi";
      fw_init();
      queue_setup(0, 64, 64, 1, 10);
      queue_setup(1, 64, 64, 2, 10);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(0, 1, make_mode(1, 3, 0));
      set_mode(1, 0, make_mode(0, 2, 0));
      set_mode(1, 1, make_mode(1, 5, 0));
      c = $urandom_range(3);
      hold = 200 + $urandom_range(400);
      lag = $urandom_range(3) - 1;
      if (axi) axi_knobs.set_backpressure(15, 80);
      else axi_knobs.set_backpressure(80, 8);

      if (queued) begin
        // Two dies of channel c deep in long reads, more jobs queued behind them
        int d1;
        int d2;
        d1 = $urandom_range(7);
        d2 = (d1 + 4) % 8;
        dies[c][d1].t_r = 16000;
        dies[c][d2].t_r = 16000;
        for (int k = 0; k < 6; k++) begin
          clean_job(k % 2, c, k % 2 ? d2 : d1, k % 2, j, 2 + $urandom_range(12), 2, 0);
          allow(j, ST_CHANNEL_RESET);
          on_c.push_back(j);
        end
        for (int k = 0; k < 12; k++) begin
          if (k % 4 == c) continue;
          clean_job(k % 2, k % 4, k % 8, 0, j, 0, 2, 0);
        end
        ring(0);
        ring(1);
        n = 0;
        while (dies[c][d1].array_reads == 0 || dies[c][d2].array_reads == 0) begin
          tick();
          if (++n > 20000) $fatal(1, "channel reset: the long reads never start");
        end
        tick(1500);
        chan_reset_set(c);
        $display("%0d: channel %0d reset, dies %0d and %0d busy", cycle, c, d1, d2);
        dies[c][d1].t_r = 2000;
        dies[c][d2].t_r = 2000;

        // Jobs for channel c while it is held
        for (int k = 0; k < 2; k++) begin
          clean_job(0, c, 2 + k, 0, j, 4, 1);
          allow(j, ST_CHANNEL_RESET);
          on_c.push_back(j);
        end
        tick(hold + 1500);
        foreach (on_c[i]) begin
          if (i >= 6) break;
          if (!on_c[i].done)
            $display("tag %0h queued on channel %0d still open at the clear", on_c[i].tag, c);
        end
      end else begin
        for (int k = 0; k < 36; k++) begin
          int q;
          q = k % 2;
          clean_job(q, k % 4, (k / 4) % 8, (k / 2) % 2, j, 2 + $urandom_range(14),
                    1 + $urandom_range(2), 0);
          if (k % 4 == c) begin
            allow(j, ST_CHANNEL_RESET);
            on_c.push_back(j);
          end
        end
        ring(0);
        ring(1);

        // Reset just after a whole sector arrived, or with writes of channel c outstanding
        n = 0;
        edge_byte = $urandom_range(1) ? $urandom_range(24) : $urandom_range(240);
        while (axi ? !chan_writes_open(c) || !chan_in_dout(c) || done_of(on_c) == 0
                   : !chan_past_sector(c, edge_byte)) begin
          tick();
          if (++n > 200_000) $fatal(1, "channel reset: channel %0d never reaches the point", c);
        end
        chan_reset_set(c);
        $display("%0d: channel %0d reset%s%s", cycle, c, chan_in_dout(c) ? " in a data-out" : "",
                 chan_writes_open(c) ? " with writes outstanding" : "");
        tick(hold);
      end

      chan_reset_clear(c, lag, c % 2, 1);
      if (axi) axi_knobs.set_backpressure(70, 20);

      // Channel c runs clean jobs again, every die of it
      for (int k = 0; k < 16; k++) clean_job(k % 2, c, k % 8, k % 2, j, 0, 1 + $urandom_range(2), 0);
      for (int k = 0; k < 6; k++) clean_job(k % 2, (c + 1 + k % 3) % 4, k, 0, j, 0, 1, 0);
      ring(0);
      ring(1);
      wait_done(600_000, "after the channel reset");
      check_all_loose();
      if (ended[ST_CHANNEL_RESET] == 0) tb_error("channel reset: no job ended CHANNEL_RESET");
      if (queued) begin
        foreach (on_c[i]) begin
          if (i >= 6) break;
          if (on_c[i].status_seen != ST_CHANNEL_RESET)
            tb_error($sformatf("tag %0h queued on channel %0d: status %0d, expected CHANNEL_RESET",
                               on_c[i].tag, c, on_c[i].status_seen));
        end
      end
    endtask

    // Register accesses right after CHAN_RESET is cleared, lag -1 to 3.
    task automatic t_chan_reset_csr();
      tb_job j;
      int unsigned v;
      fw_init();
      queue_setup(0, 16, 16);
      queue_setup(2, 16, 16);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(2, 0, make_mode(1, 1, 0));
      for (int lag = -1; lag <= 3; lag++) begin
        int c;
        int next;
        c = (lag + 1) % 4;
        next = (c + 1) % 4;
        for (int k = 0; k < 4; k++) clean_job(k % 2 ? 2 : 0, k, k + 2, 0, j, 0, 1);
        tick(2500 + $urandom_range(500));
        foreach (sb.jobs[id]) if (sb.jobs[id].chan == c) allow(sb.jobs[id], ST_CHANNEL_RESET);
        chan_reset_set(c);
        tick(100);
        chan_reset_clear(c, lag, lag % 2 ? 2 : 1, lag % 2 ? 1 : 0);

        // Set the next channel with a read of CHAN_RESET close behind
        foreach (sb.jobs[id]) if (sb.jobs[id].chan == next) allow(sb.jobs[id], ST_CHANNEL_RESET);
        fw_chan_reset[next] = 1;
        write_then_read(R_CHAN_RESET, fw_chan_reset, R_CHAN_RESET, lag, v);
        show_dout(next);
        if (lag >= 0 && v != fw_chan_reset)
          tb_error($sformatf("CHAN_RESET reads %08h %0d cycles after its write", v, lag));
        tick(2);
        steps_held[next] = phys[next].steps;
        tick(50);
        chan_reset_clear(next, lag, 0, 1);
        reg_expect(R_CHAN_RESET, 0, "CHAN_RESET after the clear");
        wait_done(200_000, "between channel resets");
      end
      for (int c = 0; c < 4; c++) clean_job(0, c, 7, 0, j, 0, 1);
      wait_done(200_000, "after the channel resets");
      check_all_loose();
    endtask

    task automatic run_test(string name);
      case (name)
        "ctl_abort_mid": t_abort_mid();
        "ctl_abort_wait": t_abort_wait();
        "ctl_chan_reset_dout": chan_reset_run("dout");
        "ctl_chan_reset_axi": chan_reset_run("axi");
        "ctl_chan_reset_queued": chan_reset_run("queued");
        "ctl_chan_reset_csr": t_chan_reset_csr();
        default: super.run_test(name);
      endcase
    endtask

  endclass

endpackage
