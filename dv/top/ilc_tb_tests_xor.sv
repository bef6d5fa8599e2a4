// Cross-die XOR rebuild tests of the top level.
package ilc_tb_xor_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;
  import ilc_tb_mbx_pkg::*;
  import ilc_tb_fw_pkg::*;
  import ilc_tb_cover_pkg::cov;

  class tb_tests_xor extends tb_tests_mbx;
    int extra_ok[8];             // rebuilds the scoreboard cannot judge, counted by the test
    int extra_fail[8];
    int unsigned group_mask[4];  // as the test last wrote XOR_GROUP

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // SETUP
    // Queue 0 recovers with XOR_EN (retry row 1, three soft reads, Chase at L = 4), queue 1
    // reads plainly for traffic.
    task automatic xor_setup(int tsel = 1, bit xor_en = 1, int die_timeout = 'h000F_FFFF,
                             bit sect_1k = 0);
      fw_init(die_timeout);
      standard_table();
      queue_setup(0, 32, 32, 1, 16);
      queue_setup(1, 64, 64, 1, 16);
      set_mode(0, 0, make_rcv_mode(sect_1k, tsel, 0, 4, 1, SOFT_ROW) | (xor_en ? MODE_XOR_EN : 0));
      set_mode(1, 0, make_mode(0, 1, 0));
      extra_ok = '{default: 0};
      extra_fail = '{default: 0};
    endtask

    function automatic int unsigned die_bit(int c, int d);
      return 32'd1 << (8 * c + d);
    endfunction

    function automatic int unsigned column_mask(int d);
      return die_bit(0, d) | die_bit(1, d) | die_bit(2, d) | die_bit(3, d);
    endfunction

    // The NAND model's stripe and, unless write_reg is clear, the block's register.
    task automatic set_group(int k, int unsigned mask, int parity_chan, int parity_die,
                             bit write_reg = 1);
      xor_group(k, mask, parity_chan, parity_die);
      if (write_reg) begin
        reg_write(R_XOR_GROUP + 4 * k, mask);
        group_mask[k] = mask;
      end
    endtask

    task automatic set_share(int value);
      reg_write(R_XOR_SHARE, value);
    endtask

    // Clean pages of one mode at a fresh row on every die of a mask.
    function automatic int stripe(int unsigned mask, int mode);
      int row;
      row = new_row();
      for (int b = 0; b < 32; b++) if (mask[b]) make_page(b / 8, b % 8, row, mode, 4, 0);
      return row;
    endfunction

    function automatic void member_errors(int c, int d, int row, int sector, int nerr);
      soft_sector(c, d, row, sector, nerr, 0, 100, 101);
    endfunction

    // A job of queue q whose listed sectors fail every step of recovery. The plan is checked
    // against the recovery model before the job goes in.
    task automatic rebuild_job(int q, int c, int d, int row, int first, int count, int failing[$],
                               output tb_job j, input bit do_ring = 1, input bit meta_en = 1);
      int mode;
      mode = fw_mode[q][0];
      foreach (failing[i]) planned_sector(c, d, row, failing[i], mode, ANY_STAGE, 2);
      j = make_job(q, c, d, 0, row, first, count, meta_en);
      random_segments(j, 1 + $urandom_range(2));
      foreach (failing[i]) expect_plan(j, failing[i], 1, ANY_STAGE);
      submit(j, do_ring);
    endtask

    // REGISTER CHECKS
    // XOR_STATUS must be idle with LAST as given (-1: the scoreboard's last modelled end), and
    // XOR_COUNT of every queue must hold the scoreboard's counts plus the test's own.
    task automatic check_xor_regs(string what, int last = -1);
      int unsigned v;
      int unsigned status;
      int want;
      want = last >= 0 ? last : sb.xor_last;
      reg_read(R_XOR_STATUS, v);
      status = v;
      if (v[0]) tb_error($sformatf("%s: XOR_STATUS %08h is BUSY after the jobs ended", what, v));
      if (want >= 0 && v[19:16] != want)
        tb_error($sformatf("%s: XOR_STATUS LAST is %0d, expected %0d", what, v[19:16], want));
      if (v[19:16] != 0) cov.xor_end(v[19:16]);
      for (int q = 0; q < 8; q++) begin
        int unsigned expect_count;
        expect_count = (((sb.xor_failed[q] + extra_fail[q]) & 'hFFFF) << 16) |
                       ((sb.xor_ok[q] + extra_ok[q]) & 'hFFFF);
        reg_read(q_reg(q, Q_XOR_COUNT), v);
        if (v != expect_count)
          tb_error($sformatf("%s: queue %0d XOR_COUNT %08h, expected %08h", what, q, v,
                             expect_count));
      end
      $display("%s: XOR_STATUS %08h (LAST expected %0d), rebuilt %0d, failed %0d, cut %0d", what,
               status, want, sb.xor_rebuilt_sectors, sb.xor_failed_sectors, sb.xor_short_sectors);
    endtask

    // PHY OBSERVATION
    // Array reads of a die at a row since a cycle.
    function automatic int row_reads_since(int c, int d, int row, longint unsigned since,
                                           output longint unsigned first);
      int n;
      n = 0;
      first = 0;
      if (!dies[c][d].row_reads.exists(row)) return 0;
      foreach (dies[c][d].row_reads[row][i]) begin
        if (dies[c][d].row_reads[row][i] < since) continue;
        if (n == 0) first = dies[c][d].row_reads[row][i];
        n++;
      end
      return n;
    endfunction

    function automatic longint unsigned array_read_before(int c, int d, int row,
                                                          longint unsigned at);
      longint unsigned last;
      last = 0;
      if (!dies[c][d].row_reads.exists(row)) return 0;
      foreach (dies[c][d].row_reads[row][i])
        if (dies[c][d].row_reads[row][i] <= at) last = dies[c][d].row_reads[row][i];
      return last;
    endfunction

    // Waits until n member dies of a mask have begun an array read at the row.
    task automatic wait_member_reads(int unsigned members, int row, int n, longint unsigned since,
                                     int limit = 300_000);
      longint unsigned start;
      start = cycle;
      forever begin
        int seen;
        longint unsigned first;
        seen = 0;
        for (int b = 0; b < 32; b++)
          if (members[b]) seen += row_reads_since(b / 8, b % 8, row, since, first) != 0;
        if (seen >= n) return;
        tick(4);
        if (cycle - start > limit) begin
          tb_error($sformatf("%0d of the member dies %08h began an array read at row %06h in %0d cycles, waited for %0d",
                             seen, members, row, limit, n));
          return;
        end
      end
    endtask

    function automatic bit member_in_dout(int unsigned members, int row);
      for (int b = 0; b < 32; b++)
        if (members[b] && dies[b / 8][b % 8].current != null &&
            dies[b / 8][b % 8].current.row == row)
          return 1;
      return 0;
    endfunction

    function automatic int member_douts(int unsigned members, int row, int sector,
                                        longint unsigned since);
      int n;
      n = 0;
      for (int b = 0; b < 32; b++) begin
        sector_read found[$];
        if (!members[b]) continue;
        store.reads_of(b / 8, b % 8, row, sector, since, found);
        foreach (found[f]) n += found[f].first == 0 && found[f].last == found[f].raw.size() - 1;
      end
      return n;
    endfunction

    function automatic longint unsigned completion_of(tb_job j);
      foreach (sb.xor_notes[i]) if (sb.xor_notes[i].job_id == j.id) return sb.xor_notes[i].ended;
      return 0;
    endfunction

    // No die outside the target read the target's row.
    function automatic void expect_no_member_reads(tb_job j, string what);
      for (int c = 0; c < 4; c++)
        for (int d = 0; d < 8; d++) begin
          longint unsigned first;
          if (c == j.chan && d == j.die) continue;
          if (row_reads_since(c, d, j.row, j.submit_cycle, first) != 0)
            tb_error($sformatf("%s: die %0d.%0d read row %06h at %0d, no rebuild may run", what, c,
                               d, j.row, first));
        end
    endfunction

    task automatic restart_queue(int q, int size = 32);
      stop_collector();
      fw_live[q] = 0;
      queue_setup(q, size, size, 1, 16);
      collect_on = 1;
    endtask

    // Clean traffic of queue 1 on the given dies, several sectors each.
    task automatic traffic(int dies_of[$], ref tb_job list[$], input int count = 0);
      tb_job j;
      foreach (dies_of[i]) begin
        clean_job(1, dies_of[i] / 8, dies_of[i] % 8, 0, j, count, 1 + $urandom_range(2), 0, 1,
                  1 + $urandom_range(5));
        list.push_back(j);
      end
      ring(1);
    endtask

    // BASIC REBUILD AND ITS TIME
    // Four dies, one a channel, all idle, 1 KiB sectors at t = 40. The target sector fails every
    // step, the rebuild reads the three members, and its time from the wait-list grant (seen by
    // the rebuild unit's checker) to the job's completion is taken less one array read.
    function automatic int last_rebuild_of(int c, int d);
      int found;
      found = -1;
      foreach (ilc_tb_xor_sva_pkg::rebuilds[i])
        if (ilc_tb_xor_sva_pkg::rebuilds[i].chan == c && ilc_tb_xor_sva_pkg::rebuilds[i].die == d)
          found = i;
      return found;
    endfunction

    task automatic t_basic();
      tb_job j;
      tb_job k;
      int unsigned mask;
      int row;
      int len;
      int rb;
      sector_read found[$];
      longint unsigned join_at;
      longint unsigned first_array;
      longint unsigned last_array;
      longint unsigned done_at;
      longint unsigned start_at;
      longint unsigned result_at;
      longint unsigned after_read;
      xor_setup(3, 1, 'h000F_FFFF, 1);
      mask = column_mask(3);
      set_group(0, mask, 3, 3);
      row = stripe(mask, fw_mode[0][0]);
      rebuild_job(0, 0, 3, row, 2, 4, '{3}, j);
      wait_done();

      // Join, member array reads and completion
      len = sector_len(j.t(), j.s_bytes());
      store.reads_of(0, 3, row, 3, j.submit_cycle, found);
      join_at = 0;
      foreach (found[f]) if (found[f].last == len - 1 && found[f].last_cycle > join_at) join_at = found[f].last_cycle;
      first_array = 0;
      last_array = 0;
      for (int c = 1; c < 4; c++) begin
        longint unsigned at;
        if (row_reads_since(c, 3, row, j.submit_cycle, at) != 1)
          tb_error($sformatf("basic: member die %0d.3 made %0d array reads at the row, expected 1", c,
                             row_reads_since(c, 3, row, j.submit_cycle, at)));
        if (first_array == 0 || at < first_array) first_array = at;
        if (at > last_array) last_array = at;
      end
      done_at = completion_of(j);
      rb = last_rebuild_of(0, 3);
      start_at = rb >= 0 ? ilc_tb_xor_sva_pkg::rebuilds[rb].start : 0;
      result_at = rb >= 0 ? ilc_tb_xor_sva_pkg::rebuilds[rb].ended : 0;
      if (rb < 0 || done_at == 0) tb_error("basic: no rebuild of die 0.3 or no completion was seen");
      after_read = done_at > start_at + dies[1][3].t_r ? done_at - start_at - dies[1][3].t_r : 0;
      $display("basic: target's last read ends at %0d, rebuild starts at %0d, member array reads begin at %0d to %0d, result at %0d, completion at %0d",
               join_at, start_at, first_array, last_array, result_at, done_at);
      $display("basic: %0d cycles from the rebuild's start to the completion, %0d to its result, %0d from the last member array read to the completion (tR %0d)",
               done_at - start_at, result_at - start_at, done_at - last_array, dies[1][3].t_r);
      $display("TARGET xor_rebuild_cycles %0d 3000 %s", after_read,
               after_read <= 3000 && rb >= 0 && done_at != 0 ? "MET" : "MISSED");
      if (after_read > 3000)
        tb_error($sformatf("basic: %0d cycles after the array read, budget 3000", after_read));
      check_xor_regs("basic", XOR_LAST_REBUILT);

      // The parity member as the target
      row = stripe(mask, fw_mode[0][0]);
      rebuild_job(0, 3, 3, row, 0, 3, '{1}, k);
      wait_done();
      check_xor_regs("parity target", XOR_LAST_REBUILT);
      sb.xor_final();
    endtask

    // ORDER OF THE MEMBERS
    // Member die 2.3 runs a long queue 1 job when the rebuild starts, so its member read must
    // wait for that job and its data-out comes after the other members'.
    task automatic t_order();
      tb_job j;
      tb_job busy_job;
      int unsigned mask;
      int row;
      longint unsigned busy_end;
      longint unsigned late_first;
      longint unsigned others_last;
      xor_setup();
      mask = column_mask(3);
      set_group(0, mask, 3, 3);
      row = stripe(mask, fw_mode[0][0]);
      dies[2][3].hang_next = 30_000;
      clean_job(1, 2, 3, 0, busy_job, 8, 1);
      rebuild_job(0, 0, 3, row, 0, 2, '{1}, j);
      wait_done(600_000);

      busy_end = 0;
      for (int s = busy_job.first; s < busy_job.first + busy_job.count; s++) begin
        sector_read found[$];
        store.reads_of(2, 3, busy_job.row, s, busy_job.submit_cycle, found);
        foreach (found[f]) if (found[f].last_cycle > busy_end) busy_end = found[f].last_cycle;
      end
      late_first = 0;
      others_last = 0;
      for (int c = 1; c < 4; c++) begin
        sector_read found[$];
        store.reads_of(c, 3, row, 1, j.submit_cycle, found);
        if (found.size() != 1) begin
          tb_error($sformatf("order: member die %0d.3 gave %0d data-outs of the sector", c, found.size()));
          continue;
        end
        if (c == 2) late_first = found[0].first_cycle;
        else if (found[0].last_cycle > others_last) others_last = found[0].last_cycle;
      end
      $display("order: busy job's last data-out ends at %0d, die 2.3's member data-out starts at %0d, the others end by %0d",
               busy_end, late_first, others_last);
      if (late_first < busy_end) tb_error("order: the member read of die 2.3 cut its running job");
      if (late_first < others_last) tb_error("order: the busy member's data-out came before another member's");
      expect_status(busy_job, ST_OK, "order");
      check_xor_regs("order", XOR_LAST_REBUILT);
      sb.xor_final();
    endtask

    // REBUILT METADATA
    // Sector 1's member on die 1.3 holds a double error in metadata word 0 (the parity member,
    // remade from the stored images, then holds it too), and sector 2's member on die 2.3 a
    // single error. Both sectors are rebuilt, and sector 1 reports META_DBL with good data.
    task automatic t_meta();
      tb_job j;
      int unsigned mask;
      int row;
      int base;
      nand_page pg;
      nand_page target;
      int unsigned e[8];
      xor_setup();
      mask = column_mask(3);
      set_group(0, mask, 3, 3);
      row = stripe(mask, fw_mode[0][0]);
      pg = store.find(1, 3, row);
      base = pg.len - 18;
      pg.image[1][base + 2] ^= 8'h11;
      pg = store.find(2, 3, row);
      pg.image[2][base + 9 + 4] ^= 8'h04;
      rebuild_job(0, 0, 3, row, 0, 4, '{1, 2}, j, 1, 1);
      wait_done();
      if (!find_entry(j, e)) begin
        tb_error("meta: entry not found");
      end else begin
        if (e[6] != 32'h6) tb_error($sformatf("meta: REBUILT %08h, expected 00000006", e[6]));
        if (e[3] != 32'h2) tb_error($sformatf("meta: META_DBL %08h, expected 00000002", e[3]));
      end

      // The rebuilt words are the ones written to the target
      target = store.find(0, 3, row);
      for (int s = 1; s < 3; s++) begin
        longint unsigned w[2];
        for (int h = 0; h < 2; h++) begin
          w[h] = 0;
          for (int b = 7; b >= 0; b--) w[h] = (w[h] << 8) | mem.read_byte(j.meta_addr + 16 * s + 8 * h + b);
        end
        if (w[0] != target.meta0[s] || w[1] != target.meta1[s])
          tb_error($sformatf("meta: sector %0d metadata %016h %016h, the target holds %016h %016h", s,
                             w[0], w[1], target.meta0[s], target.meta1[s]));
      end
      check_xor_regs("meta", XOR_LAST_REBUILT);
      sb.xor_final();
    endtask

    // ENDS
    // One end per run (+end=NAME), then checked traffic that reuses the slots: a rebuild in
    // group 1 (dies 4) and clean jobs on every channel.
    task automatic follow_up(string what);
      tb_job j;
      tb_job list[$];
      int row;
      row = stripe(column_mask(4), fw_mode[0][0]);
      rebuild_job(0, 0, 4, row, 0, 3, '{2}, j);
      traffic('{8 * 0 + 5, 8 * 1 + 6, 8 * 2 + 5, 8 * 3 + 6, 8 * 0 + 7}, list);
      wait_done(600_000);
      foreach (list[i]) expect_status(list[i], ST_OK, what);
      check_xor_regs({what, ", follow-up"}, XOR_LAST_REBUILT);
    endtask

    task automatic t_ends();
      string name;
      tb_job j;
      tb_job k;
      int unsigned mask;
      int unsigned members;
      int row;
      int row2;
      int unsigned count_before;
      int unsigned count_after;
      int want;
      int unsigned v;
      if (!$value$plusargs("end=%s", name)) name = "decode";
      xor_setup(name == "abort_decode" ? 5 : 1, 1, name == "timeout" ? 'h4000 : 'h000F_FFFF);
      mask = column_mask(3);
      members = mask & ~die_bit(0, 3);
      set_group(0, mask, 3, 3);
      set_group(1, column_mask(4), 2, 4);
      row = stripe(mask, fw_mode[0][0]);
      reg_read(q_reg(0, Q_XOR_COUNT), count_before);
      want = -1;
      case (name)
        "decode": begin
          member_errors(2, 3, row, 1, 2 * mode_t_value(fw_mode[0][0]) + 4);
          rebuild_job(0, 0, 3, row, 0, 3, '{1}, j);
          wait_done();
          want = XOR_LAST_MEMBER_DECODE;
          expect_status(j, ST_UNCORRECTABLE, name);
        end
        "timeout": begin
          dies[1][3].hang_next = 'h10000;
          rebuild_job(0, 0, 3, row, 0, 3, '{1}, j);
          j.xor_cut_ok = 1;
          wait_done(600_000);
          want = XOR_LAST_MEMBER_TIMEOUT;
          expect_status(j, ST_UNCORRECTABLE, name);
          while (dies[1][3].busy(cycle)) tick(64);
        end
        "reset_before": begin
          reg_write(R_CHAN_RESET, 1 << 2);
          rebuild_job(0, 0, 3, row, 0, 3, '{1}, j);
          j.xor_cut_ok = 1;
          wait_done();
          reg_write(R_CHAN_RESET, 0);
          do reg_read(R_CHAN_STATUS, v); while (v[10]);
          want = XOR_LAST_MEMBER_RESET;
          expect_status(j, ST_UNCORRECTABLE, name);
        end
        "reset_during": begin
          rebuild_job(0, 0, 3, row, 0, 3, '{1}, j);
          j.xor_cut_ok = 1;
          wait_member_reads(members, row, 3, j.submit_cycle);
          tick(200);
          $display("%0d: member channel 2 reset during the members' array reads", cycle);
          chan_reset(2);
          wait_done();
          want = XOR_LAST_MEMBER_RESET;
          expect_status(j, ST_UNCORRECTABLE, name);
        end
        "abort_dout", "abort_decode": begin
          if (name == "abort_decode") member_errors(1, 3, row, 1, mode_t_value(fw_mode[0][0]) - 1);
          rebuild_job(0, 0, 3, row, 0, 3, '{1}, j);
          j.alt_status.push_back(ST_ABORTED);
          if (name == "abort_dout") begin
            wait_member_reads(members, row, 1, j.submit_cycle);
            while (!member_in_dout(members, row) && !j.done) tick();
          end else begin
            while (member_douts(members, row, 1, j.submit_cycle) < 3 && !j.done) tick();
          end
          $display("%0d: queue 0 abort with %0d member data-outs done%s", cycle,
                   member_douts(members, row, 1, j.submit_cycle),
                   member_in_dout(members, row) ? " and one running" : "");
          abort_and_wait(0);
          wait_done();
          restart_queue(0);
          if (j.status_seen == ST_ABORTED) want = XOR_LAST_DISCARD;
          else if (name == "abort_decode" && j.status_seen == ST_OK) want = XOR_LAST_REBUILT;
          else tb_error($sformatf("%s: target ended with status %0d", name, j.status_seen));
          if (want == XOR_LAST_REBUILT) $display("%s: the rebuild passed its check before the abort", name);
        end
        "target_reset": begin
          rebuild_job(0, 0, 3, row, 0, 3, '{1}, j);
          j.alt_status.push_back(ST_CHANNEL_RESET);
          j.timeout_ok = 1;
          wait_member_reads(members, row, 3, j.submit_cycle);
          tick(200);
          $display("%0d: target channel 0 reset during the members' array reads", cycle);
          chan_reset(0);
          wait_done();
          want = XOR_LAST_DISCARD;
          expect_status(j, ST_CHANNEL_RESET, name);
        end
        "no_group": begin
          // Two rebuilds in queue 0 (targets 0.3 and 1.3). Whichever starts first meets a
          // long array read on die 2.3, and the group is cut to one die while the other waits.
          row2 = stripe(mask, fw_mode[0][0]);
          dies[2][3].hang_next = 20_000;
          rebuild_job(0, 0, 3, row, 0, 3, '{1}, j, 0);
          rebuild_job(0, 1, 3, row2, 0, 3, '{2}, k);
          forever begin
            longint unsigned at;
            if (cycle - j.submit_cycle > 300_000) begin
              tb_error("no_group: no member read on die 2.3 in 300,000 cycles");
              break;
            end
            if (row_reads_since(2, 3, row, j.submit_cycle, at) != 0) begin
              k.xor_cut_ok = 1;
              break;
            end
            if (row_reads_since(2, 3, row2, j.submit_cycle, at) != 0) begin
              j.xor_cut_ok = 1;
              break;
            end
            tick(4);
          end
          tick(3000);
          reg_write(R_XOR_GROUP, die_bit(0, 3));
          wait_done(600_000);
          want = XOR_LAST_NO_GROUP;
          expect_status(j.xor_cut_ok ? j : k, ST_UNCORRECTABLE, name);
          expect_status(j.xor_cut_ok ? k : j, ST_OK, name);
          reg_write(R_XOR_GROUP, mask);
        end
        default: $fatal(1, "unknown end %s", name);
      endcase

      // The queue's count, for the discards the scoreboard leaves to the test
      reg_read(q_reg(0, Q_XOR_COUNT), count_after);
      if (name inside {"abort_dout", "abort_decode", "target_reset"}) begin
        if (want == XOR_LAST_REBUILT) extra_ok[0]++;
        else extra_fail[0]++;
      end
      $display("%s: XOR_COUNT of queue 0 went from %08h to %08h", name, count_before, count_after);
      check_xor_regs(name, want);
      follow_up(name);
      sb.xor_final();
    endtask

    // STORM
    // The recovery storm of queue 0 on channel 0, with XOR_EN. Groups 0 to 3 each hold dies 2k
    // and 2k + 1 of every channel, so the failing storm sectors are rebuilt from members on
    // channels 1 to 3 while queue 1 measures the rate there. The parity members are dies 0.2k+1,
    // because the NAND model remakes a parity die's page at every array read and the queue 1
    // pages on channels 1 to 3 are no stripes.
    task automatic t_storm_xor();
      tb_job quiet_free[$];
      tb_job quiet_storm[$];
      tb_job storm[$];
      tb_job j;
      int rows[8];
      longint unsigned t_free;
      longint unsigned t_storm;
      longint unsigned window_start;
      longint unsigned window_end;
      int per_chan;
      int open_storm;
      real pct;
      real die_share;
      real bus_share;
      longint unsigned held[4][8];
      longint unsigned dout_held[4];
      if (!$value$plusargs("jobs=%d", per_chan)) per_chan = 8;
      fw_init();
      standard_table();
      queue_setup(0, 32, 32, 1, 16);
      queue_setup(1, 64, 64, 1, 16);
      set_mode(0, 0, make_rcv_mode(0, 1, 0, 4, 1, SOFT_ROW) | MODE_XOR_EN);
      set_mode(1, 0, make_mode(0, 1, 0));
      for (int k = 0; k < 4; k++) set_group(k, column_mask(2 * k) | column_mask(2 * k + 1), 0, 2 * k + 1);

      quiet_jobs(per_chan, quiet_free);
      time_jobs(quiet_free, t_free);

      for (int d = 0; d < 8; d++) begin
        int mode;
        mode = fw_mode[0][0];
        rows[d] = stripe(column_mask(d & ~1) | column_mask(d | 1), mode);
        for (int s = 0; s < 8; s++) begin
          case ((d + s) % 4)
            0: soft_sector(0, d, rows[d], s, 4, 16, -12, -4);
            1: planned_sector(0, d, rows[d], s, mode, STAGE_SOFT, 4);
            2: planned_sector(0, d, rows[d], s, mode, STAGE_CHASE, 1 + $urandom_range(3));
            default: planned_sector(0, d, rows[d], s, mode, ANY_STAGE, 2);
          endcase
        end
        j = rcv_job(0, 0, d, 0, rows[d], 0, 8);
        expect_plan(j, (4 - d % 4) % 4, 0, STAGE_RETRY);
        submit(j, 0);
        storm.push_back(j);
      end
      ring(0);
      foreach (storm[i]) wait_reads(storm[i], 0, 2);
      window_start = cycle;
      quiet_jobs(per_chan, quiet_storm);
      time_jobs(quiet_storm, t_storm);
      window_end = cycle;
      open_storm = 0;
      foreach (storm[i]) open_storm += !storm[i].done;
      wait_done(2_500_000);
      pct = 100.0 * t_free / t_storm;
      $display("storm: channels 1 to 3 took %0d cycles alone and %0d in the storm (%0d sectors), %0d storm jobs still open at the end",
               t_free, t_storm, sectors_of(quiet_storm), open_storm);
      if (open_storm == 0) tb_error("storm: channel 0 recovery ended before the measured traffic");
      $display("TARGET xor_storm_rate_pct %0.1f 90 %s", pct, pct >= 90.0 && open_storm > 0 ? "MET" : "MISSED");
      if (pct < 90.0) tb_error($sformatf("storm: channels 1 to 3 kept %0.1f%% of their rate", pct));

      // Member reads inside the measured window: a die is held from its array read to the end
      // of its data-out, a bus for the data-out
      held = '{default: 0};
      dout_held = '{default: 0};
      for (int c = 1; c < 4; c++)
        for (int d = 0; d < 8; d++)
          for (int r = 0; r < 8; r++) begin
            longint unsigned at;
            if (row_reads_since(c, d, rows[r], storm[r].submit_cycle, at) == 0) continue;
            for (int s = 0; s < 8; s++) begin
              sector_read found[$];
              store.reads_of(c, d, rows[r], s, storm[r].submit_cycle, found);
              foreach (found[f]) begin
                longint unsigned a;
                longint unsigned b;
                at = array_read_before(c, d, rows[r], found[f].first_cycle);
                a = at > window_start ? at : window_start;
                b = found[f].last_cycle < window_end ? found[f].last_cycle : window_end;
                if (b > a) held[c][d] += b - a;
                a = found[f].first_cycle > window_start ? found[f].first_cycle : window_start;
                if (b > a) dout_held[c] += b - a;
              end
            end
          end
      die_share = 0;
      bus_share = 0;
      for (int c = 1; c < 4; c++) begin
        for (int d = 0; d < 8; d++)
          if (real'(held[c][d]) / (window_end - window_start) > die_share)
            die_share = real'(held[c][d]) / (window_end - window_start);
        if (real'(dout_held[c]) / (window_end - window_start) > bus_share)
          bus_share = real'(dout_held[c]) / (window_end - window_start);
      end
      $display("storm: member reads held at most %0.2f%% of a die's time and %0.2f%% of a channel's bus on channels 1 to 3 over %0d cycles, XOR_SHARE/16 = 6.25%%",
               100.0 * die_share, 100.0 * bus_share, window_end - window_start);
      $display("storm: the XOR_SHARE bound holds only while other work waits throughout, so these figures are printed, not judged");
      check_xor_regs("storm");
      sb.xor_final();
    endtask

    // XOR_SHARE TO ZERO
    // Queue 1 traffic runs on the member dies, and the target is the parity die so that the
    // traffic pages are no stripes of a parity member. XOR_SHARE goes to zero while the first of two
    // failing sectors is being rebuilt: that rebuild ends with LAST 7 and the other sector ends
    // UNCORRECTABLE without a rebuild. The scoreboard judges both with XOR_SHARE at zero.
    task automatic t_share_zero();
      tb_job j;
      tb_job list[$];
      int unsigned mask;
      int row;
      xor_setup();
      mask = column_mask(3);
      set_group(0, mask, 0, 3);
      set_group(1, column_mask(4), 2, 4);
      row = stripe(mask, fw_mode[0][0]);
      rebuild_job(0, 0, 3, row, 0, 4, '{1, 3}, j);
      traffic('{8 * 1 + 3, 8 * 2 + 3, 8 * 3 + 3, 8 * 1 + 3, 8 * 2 + 3, 8 * 3 + 3}, list, 8);
      wait_member_reads(mask & ~die_bit(0, 3), row, 1, j.submit_cycle, 600_000);
      tick(100);
      $display("%0d: XOR_SHARE written to zero", cycle);
      set_share(0);
      traffic('{8 * 1 + 3, 8 * 2 + 3, 8 * 3 + 3}, list, 8);
      wait_done(600_000);
      extra_fail[0]++;
      expect_status(j, ST_UNCORRECTABLE, "share zero");
      foreach (list[i]) expect_status(list[i], ST_OK, "share zero traffic");
      check_xor_regs("share zero", XOR_LAST_SHARE_OFF);
      set_share(1);
      follow_up("share zero");
      sb.xor_final();
    endtask

    // MEMBER SHARE UNDER LOAD
    // Group 0 is die 3 of every channel with parity on 0.3. Failing sectors of queue 0 on die
    // 0.3 keep a rebuild in flight or waiting, and queue 1 keeps dies 3 to 7 of channels 1 to 3
    // busy with page reads, so work waits for the member dies and every bus is full. The loaded
    // window runs from the first data-out on every loaded die to the last array read of a
    // loaded die, after which a die may have nothing queued. A member read starts only at zero
    // debt while work waits, so between the starts of two member reads of one die inside the
    // window the reads hold the die (array read to the end of data-out) for at most
    // XOR_SHARE/16 of that time. The same holds for the bus between the starts of two member
    // data-outs of one channel, because a member asks at zero bus debt.
    task automatic member_share(int rows[$], longint unsigned window_start,
                                longint unsigned window_end, int c, output real die_pct,
                                output real bus_pct, output int reads);
      longint unsigned starts[$];
      longint unsigned ends[$];
      longint unsigned dout_starts[$];
      longint unsigned dout_ends[$];
      longint unsigned held;
      foreach (rows[r]) begin
        if (!dies[c][3].row_reads.exists(rows[r])) continue;
        foreach (dies[c][3].row_reads[rows[r]][i]) begin
          longint unsigned at;
          longint unsigned dout_first;
          longint unsigned dout_last;
          at = dies[c][3].row_reads[rows[r]][i];
          if (at < window_start || at >= window_end) continue;
          dout_first = 0;
          dout_last = at + dies[c][3].t_r;
          for (int s = 0; s < 8; s++) begin
            sector_read found[$];
            store.reads_of(c, 3, rows[r], s, at, found);
            foreach (found[f])
              if (found[f].first_cycle >= at &&
                  (dout_first == 0 || found[f].first_cycle < dout_first)) begin
                dout_first = found[f].first_cycle;
                dout_last = found[f].last_cycle;
              end
          end
          starts.push_back(at);
          ends.push_back(dout_last);
          if (dout_first != 0) begin
            dout_starts.push_back(dout_first);
            dout_ends.push_back(dout_last);
          end
        end
      end
      reads = starts.size();
      die_pct = 0.0;
      bus_pct = 0.0;
      if (starts.size() >= 2) begin
        longint unsigned first;
        longint unsigned last;
        first = starts[0];
        last = starts[0];
        foreach (starts[i]) begin
          if (starts[i] < first) first = starts[i];
          if (starts[i] > last) last = starts[i];
        end
        held = 0;
        foreach (starts[i])
          if (starts[i] < last) held += (ends[i] < last ? ends[i] : last) - starts[i];
        die_pct = 100.0 * held / (last - first);
        $display("share load: die %0d.3, %0d member reads from %0d to %0d held it %0d of %0d cycles (%0.2f%%)",
                 c, starts.size(), first, last, held, last - first, die_pct);
      end
      if (dout_starts.size() >= 2) begin
        longint unsigned first;
        longint unsigned last;
        first = dout_starts[0];
        last = dout_starts[0];
        foreach (dout_starts[i]) begin
          if (dout_starts[i] < first) first = dout_starts[i];
          if (dout_starts[i] > last) last = dout_starts[i];
        end
        held = 0;
        foreach (dout_starts[i])
          if (dout_starts[i] < last)
            held += (dout_ends[i] < last ? dout_ends[i] : last) - dout_starts[i];
        bus_pct = 100.0 * held / (last - first);
        $display("share load: channel %0d, %0d member data-outs from %0d to %0d held the bus %0d of %0d cycles (%0.2f%%)",
                 c, dout_starts.size(), first, last, held, last - first, bus_pct);
      end
    endtask

    task automatic t_share_load();
      tb_job load[$];
      tb_job j;
      int share;
      int per_die;
      int target_jobs;
      int loaded[$];
      int rows[$];
      int thin;
      longint unsigned window_start;
      longint unsigned window_end;
      real die_max;
      real bus_max;
      real limit_pct;
      if (!$value$plusargs("jobs=%d", per_die)) per_die = 12;
      if (!$value$plusargs("targets=%d", target_jobs)) target_jobs = 2;
      xor_setup();
      // Three or four jobs listed on every loaded die, so that work waits there throughout
      reg_write(q_reg(1, Q_OUT_LIMIT), 56);
      if ($value$plusargs("share=%d", share)) set_share(share);
      else share = 1;
      limit_pct = 100.0 * share / 16;
      set_group(0, column_mask(3), 0, 3);
      for (int c = 1; c < 4; c++)
        for (int d = 3; d < 8; d++) loaded.push_back(8 * c + d);

      // Failing sectors first, so that the wait list fills while the load starts
      for (int t = 0; t < target_jobs; t++) begin
        rows.push_back(stripe(column_mask(3), fw_mode[0][0]));
        rebuild_job(0, 0, 3, rows[t], 0, 8, '{0, 1, 2, 3, 4, 5, 6, 7}, j);
      end
      for (int n = 0; n < per_die; n++)
        foreach (loaded[i]) begin
          clean_job(1, loaded[i] / 8, loaded[i] % 8, 0, j, 16, 1, 0, 1, 1 + $urandom_range(7));
          load.push_back(j);
          if (i == loaded.size() - 1) ring(1);
        end
      wait_done(2_000_000);

      // Loaded window from the loaded dies' own reads
      window_start = 0;
      window_end = 0;
      foreach (loaded[i]) begin
        longint unsigned first_dout;
        longint unsigned last_array;
        first_dout = 0;
        last_array = 0;
        foreach (load[k]) begin
          longint unsigned at;
          if (8 * load[k].chan + load[k].die != loaded[i]) continue;
          at = array_read_before(load[k].chan, load[k].die, load[k].row, cycle);
          if (at > last_array) last_array = at;
          for (int s = load[k].first; s < load[k].first + load[k].count; s++) begin
            sector_read found[$];
            store.reads_of(load[k].chan, load[k].die, load[k].row, s, load[k].submit_cycle, found);
            foreach (found[f])
              if (first_dout == 0 || found[f].first_cycle < first_dout) first_dout = found[f].first_cycle;
          end
        end
        if (first_dout > window_start) window_start = first_dout;
        if (window_end == 0 || last_array < window_end) window_end = last_array;
      end
      $display("share load: XOR_SHARE %0d, loaded window %0d to %0d (%0d cycles), %0d rebuilds ended in all",
               share, window_start, window_end, window_end - window_start,
               ilc_tb_xor_sva_pkg::rebuilds.size());

      // Member reads of channels 1 to 3
      die_max = 0.0;
      bus_max = 0.0;
      thin = 0;
      for (int c = 1; c < 4; c++) begin
        real die_pct;
        real bus_pct;
        int reads;
        member_share(rows, window_start, window_end, c, die_pct, bus_pct, reads);
        if (reads < 2) thin++;
        if (die_pct > die_max) die_max = die_pct;
        if (bus_pct > bus_max) bus_max = bus_pct;
      end
      $display("TARGET xor_member_die_share_pct %0.2f %0.2f %s", die_max, limit_pct,
               die_max <= limit_pct && thin == 0 ? "MET" : "MISSED");
      $display("TARGET xor_member_bus_share_pct %0.2f %0.2f %s", bus_max, limit_pct,
               bus_max <= limit_pct && thin == 0 ? "MET" : "MISSED");
      if (thin != 0)
        tb_error($sformatf("share load: %0d member dies had fewer than two member reads in the loaded window, too few to judge",
                           thin));
      if (die_max > limit_pct)
        tb_error($sformatf("share load: member reads held a die %0.2f%% of the time, XOR_SHARE/16 is %0.2f%%",
                           die_max, limit_pct));
      if (bus_max > limit_pct)
        tb_error($sformatf("share load: member data-outs held a bus %0.2f%% of the time, XOR_SHARE/16 is %0.2f%%",
                           bus_max, limit_pct));
      foreach (load[i]) expect_status(load[i], ST_OK, "share load traffic");
      check_xor_regs("share load");
      sb.xor_final();
    endtask

    // PHY PEAK
    // With +phy_peak every beat carries 4 bytes. A rebuild runs while clean jobs keep every
    // channel's bus busy.
    task automatic t_peak();
      tb_job j;
      tb_job list[$];
      int unsigned mask;
      int row;
      int dies_of[$];
      longint unsigned start;
      xor_setup();
      mask = column_mask(3);
      set_group(0, mask, 3, 3);
      row = stripe(mask, fw_mode[0][0]);
      for (int c = 0; c < 4; c++) phys[c].start_window();
      start = cycle;
      rebuild_job(0, 0, 3, row, 0, 4, '{0, 2}, j);
      for (int r = 0; r < 3; r++)
        for (int c = 0; c < 4; c++)
          for (int d = 4; d < 8; d++) dies_of.push_back(8 * c + d);
      traffic(dies_of, list, 16);
      wait_done(600_000);
      for (int c = 0; c < 4; c++) begin
        phys[c].stop_window();
        $display("peak: channel %0d data-out %0d of %0d cycles (%0.1f%%)", c, phys[c].data_cycles,
                 phys[c].window_cycles, 100.0 * phys[c].data_cycles / phys[c].window_cycles);
      end
      foreach (list[i]) expect_status(list[i], ST_OK, "peak traffic");
      check_xor_regs("peak", XOR_LAST_REBUILT);
      sb.xor_final();
    endtask

    // GROUP SIZES
    // Two dies: group 0 holds 1.5 and 2.5, and group 1 names 1.5 again with 3.5 and 0.5, so
    // its dies are 3.5 and 0.5 alone. Eight dies: 6 and 7 of every channel.
    task automatic t_two();
      tb_job j;
      tb_job k;
      int row;
      xor_setup();
      set_group(0, die_bit(1, 5) | die_bit(2, 5), 2, 5);
      set_group(1, die_bit(1, 5) | die_bit(3, 5) | die_bit(0, 5), 3, 5);
      row = stripe(die_bit(1, 5) | die_bit(2, 5), fw_mode[0][0]);
      rebuild_job(0, 1, 5, row, 0, 2, '{0}, j);
      wait_done();
      check_xor_regs("two, group 0", XOR_LAST_REBUILT);
      row = stripe(die_bit(3, 5) | die_bit(0, 5), fw_mode[0][0]);
      rebuild_job(0, 0, 5, row, 4, 3, '{5}, k);
      wait_done();
      expect_no_member_reads_except(k, die_bit(3, 5), "two, group 1");
      check_xor_regs("two, group 1", XOR_LAST_REBUILT);
      sb.xor_final();
    endtask

    function automatic void expect_no_member_reads_except(tb_job j, int unsigned allowed,
                                                           string what);
      for (int c = 0; c < 4; c++)
        for (int d = 0; d < 8; d++) begin
          longint unsigned first;
          if ((c == j.chan && d == j.die) || allowed[8 * c + d]) continue;
          if (row_reads_since(c, d, j.row, j.submit_cycle, first) != 0)
            tb_error($sformatf("%s: die %0d.%0d read row %06h at %0d, it is no member", what, c, d,
                               j.row, first));
        end
    endfunction

    task automatic t_eight();
      tb_job j;
      tb_job k;
      int unsigned mask;
      int row;
      xor_setup();
      mask = column_mask(6) | column_mask(7);
      set_group(2, mask, 1, 7);
      row = stripe(mask, fw_mode[0][0]);
      rebuild_job(0, 2, 6, row, 0, 3, '{0, 2}, j);
      wait_done();
      check_xor_regs("eight", XOR_LAST_REBUILT);
      row = stripe(mask, fw_mode[0][0]);
      member_errors(0, 7, row, 1, 3);
      member_errors(3, 6, row, 1, 5);
      rebuild_job(0, 1, 7, row, 1, 1, '{1}, k);
      wait_done();
      check_xor_regs("eight, parity target", XOR_LAST_REBUILT);
      sb.xor_final();
    endtask

    // NO REBUILD
    // A die in no group with XOR_EN, and a die in a group without XOR_EN: both sectors end
    // UNCORRECTABLE as count_before, no other die reads their rows, and LAST and the counts stay 0.
    task automatic t_off();
      tb_job j;
      tb_job k;
      int row;
      xor_setup();
      set_mode(2, 0, make_rcv_mode(0, 1, 0, 4, 1, SOFT_ROW));
      queue_setup(2, 16, 16, 1, 8);
      set_group(0, column_mask(3), 3, 3);
      xor_group(1, column_mask(5), 3, 5);
      row = stripe(column_mask(5), fw_mode[0][0]);
      rebuild_job(0, 0, 5, row, 0, 3, '{1}, j);
      row = stripe(column_mask(3), fw_mode[2][0]);
      rebuild_job(2, 0, 3, row, 0, 3, '{2}, k);
      wait_done();
      expect_status(j, ST_UNCORRECTABLE, "off, no group");
      expect_status(k, ST_UNCORRECTABLE, "off, no XOR_EN");
      expect_no_member_reads(j, "off, no group");
      expect_no_member_reads(k, "off, no XOR_EN");
      check_xor_regs("off", 0);
    endtask

    // MEMBER ERRORS
    // Members with errors that hard decode corrects (up to t in one member), or one member
    // beyond t.
    task automatic t_member(bit fail_one);
      tb_job j;
      int unsigned mask;
      int row;
      int t;
      xor_setup(2);
      t = mode_t_value(fw_mode[0][0]);
      mask = column_mask(3) | column_mask(4);
      set_group(0, mask, 2, 4);
      row = stripe(mask, fw_mode[0][0]);
      member_errors(1, 3, row, 2, t);
      member_errors(2, 3, row, 2, 1);
      member_errors(3, 4, row, 2, 1 + $urandom_range(t - 1));
      member_errors(2, 4, row, 2, 1 + $urandom_range(t - 1));
      member_errors(1, 4, row, 5, t - 1);
      if (fail_one) member_errors(3, 3, row, 5, t + 3);
      rebuild_job(0, 0, 3, row, 1, 6, '{2, 5}, j);
      wait_done();
      check_xor_regs(fail_one ? "member fail" : "member hard", fail_one ? -1 : XOR_LAST_REBUILT);
      if (fail_one && sb.xor_last != XOR_LAST_MEMBER_DECODE)
        tb_error($sformatf("member fail: the model ends the last rebuild with LAST %0d, planned %0d",
                           sb.xor_last, XOR_LAST_MEMBER_DECODE));
      if (fail_one) expect_status(j, ST_UNCORRECTABLE, "member fail");
      else expect_status(j, ST_OK, "member hard");
      sb.xor_final();
    endtask

    // RANDOM
    // Queue 0 recovers with XOR_EN, queue 1 adds the mailbox (firmware releases every slot, so
    // such sectors go on to the rebuild), queue 2 reads plainly. Groups of four (dies 3), of
    // four over two channels (dies 4 and 5 of channels 0 and 1) and of eight (dies 6 and 7).
    // Each seed aborts one queue and resets one channel, and jobs a cut can reach are judged
    // loosely.
    int unsigned rnd_groups[3] = '{'h0808_0808, 'h0000_3030, 'hC0C0_C0C0};

    function automatic int group_of(int c, int d);
      foreach (rnd_groups[g]) if (rnd_groups[g][8 * c + d]) return g;
      return -1;
    endfunction

    task automatic t_random_xor();
      tb_job all[$];
      tb_job j;
      int jobs_count;
      int rebuilt_aim;
      bit by_reset;
      int run_seed;
      int loose_jobs;
      int cut_at[2];
      int cut_chan[2];
      int cut_queue[2];
      if (!$value$plusargs("jobs=%d", jobs_count)) jobs_count = 40;
      if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
      // Odd seeds abort queue 2 and later reset channel 1, even seeds reset channel 3 and later
      // abort queue 0, whose sectors are rebuilt
      by_reset = run_seed % 2 == 0;
      cut_at = '{jobs_count / 3, 2 * jobs_count / 3};
      cut_chan = by_reset ? '{3, -1} : '{-1, 1};
      cut_queue = by_reset ? '{-1, 0} : '{2, -1};
      xor_setup();
      queue_setup(2, 32, 32, 2, 8);
      set_mode(1, 0, mbx_mode(0, 1, 0, 2, 1) | MODE_XOR_EN);
      set_mode(2, 0, make_mode(0, 0, 0));
      fw_set_cap(1, 1);
      fw_set_policy(1, FW_RELEASE, 0);
      fw_start();
      set_group(0, rnd_groups[0], 3, 3);
      set_group(1, rnd_groups[1], 1, 5);
      set_group(2, rnd_groups[2], 2, 7);
      rebuilt_aim = 0;
      loose_jobs = 0;
      for (int n = 0; n < jobs_count; n++) begin
        int q;
        int c;
        int d;
        int g;
        int row;
        int mode;
        int count;
        int first;
        int failing[$];
        q = $urandom_range(2);
        c = $urandom_range(3);
        d = $urandom_range(7);
        g = group_of(c, d);
        mode = fw_mode[q][0];
        row = g >= 0 ? stripe(rnd_groups[g], mode) : stripe(die_bit(c, d), mode);
        count = 1 + $urandom_range(5);
        first = $urandom_range(page_sectors(mode_s_bytes(mode)) - count);
        if (q != 2) begin
          for (int s = first; s < first + count; s++) begin
            case ($urandom_range(7))
              0, 1: store.sector_errors(c, d, row, s, 1 + $urandom_range(mode_t_value(mode) - 1), $urandom_range(3));
              2: planned_sector(c, d, row, s, mode, STAGE_SOFT, 3);
              3, 4: if (failing.size() < 2) failing.push_back(s);
              default: ;
            endcase
          end
          // Member errors, now and then one beyond t
          if (g >= 0 && failing.size() != 0)
            for (int b = 0; b < 32; b++)
              if (rnd_groups[g][b] && b != 8 * c + d && $urandom_range(2) == 0)
                member_errors(b / 8, b % 8, row, failing[0],
                              $urandom_range(7) == 0 ? 2 * mode_t_value(mode) + 4 :
                                                       1 + $urandom_range(mode_t_value(mode) - 1));
          foreach (failing[i]) planned_sector(c, d, row, failing[i], mode, ANY_STAGE, 2);
          if (g >= 0) rebuilt_aim += failing.size();
        end else begin
          if ($urandom_range(1)) store.sector_errors(c, d, row, first, 1 + $urandom_range(3), 0);
        end
        j = make_job(q, c, d, 0, row, first, count, $urandom_range(1));
        random_segments(j, 1 + $urandom_range(3));
        // Jobs that a later cut can reach are judged loosely. A channel reset does not wait for
        // the jobs it reaches, so one of them may still be open at a later abort of its queue.
        // An abort waits until its queue is disabled, so no later cut reaches its jobs.
        for (int k = 0; k < 2; k++) begin
          bit reached;
          if (n > cut_at[k]) continue;
          if (cut_chan[k] >= 0)
            reached = c == cut_chan[k] || (g >= 0 && ((rnd_groups[g] >> (8 * cut_chan[k])) & 'hFF) != 0);
          else
            reached = q == cut_queue[k];
          if (!reached) continue;
          if (j.alt_status.size() == 0) begin
            j.alt_status.push_back(ST_UNCORRECTABLE);
            j.alt_status.push_back(ST_OK);
            j.timeout_ok = 1;
            loose_jobs++;
          end
          j.alt_status.push_back(cut_chan[k] >= 0 ? ST_CHANNEL_RESET : ST_ABORTED);
          if (cut_chan[k] < 0) break;
        end
        submit(j);
        all.push_back(j);
        tick($urandom_range(400));
        if (n == cut_at[0] || n == cut_at[1]) begin
          int k;
          k = n == cut_at[0] ? 0 : 1;
          if (cut_chan[k] >= 0) chan_reset(cut_chan[k]);
          else begin
            abort_and_wait(cut_queue[k]);
            restart_queue(cut_queue[k]);
          end
          $display("%0d: %s after %0d jobs", cycle,
                   cut_chan[k] >= 0 ? $sformatf("channel %0d reset", cut_chan[k]) :
                                      $sformatf("queue %0d abort", cut_queue[k]), n + 1);
        end
      end
      wait_done(2_500_000);
      fw_stop();
      $display("random: %0d jobs, %0d sectors aimed at a rebuild, %0d judged loosely; rebuilt %0d, failed %0d, cut %0d; group sizes 2: %0d, 4: %0d, 8: %0d",
               all.size(), rebuilt_aim, loose_jobs, sb.xor_rebuilt_sectors, sb.xor_failed_sectors,
               sb.xor_short_sectors, sb.xor_sizes.exists(2) ? sb.xor_sizes[2] : 0,
               sb.xor_sizes.exists(4) ? sb.xor_sizes[4] : 0, sb.xor_sizes.exists(8) ? sb.xor_sizes[8] : 0);
      if (sb.xor_rebuilt_sectors == 0) tb_error("random: no sector was rebuilt");
      if (loose_jobs == 0) check_xor_regs("random");
      else check_xor_counts_at_least("random");
      sb.xor_final();
    endtask

    // With loosely judged jobs the counts must still cover what the scoreboard judged.
    task automatic check_xor_counts_at_least(string what);
      int unsigned v;
      for (int q = 0; q < 8; q++) begin
        reg_read(q_reg(q, Q_XOR_COUNT), v);
        if (v[15:0] < sb.xor_ok[q] || v[31:16] < sb.xor_failed[q])
          tb_error($sformatf("%s: queue %0d XOR_COUNT %08h, the scoreboard saw %0d passed and %0d failed",
                             what, q, v, sb.xor_ok[q], sb.xor_failed[q]));
      end
      reg_read(R_XOR_STATUS, v);
      if (v[0]) tb_error($sformatf("%s: XOR_STATUS %08h is BUSY after the jobs ended", what, v));
      if (v[19:16] != 0) cov.xor_end(v[19:16]);
    endtask

    // CHECK FAILURE
    // Every member of a group of four decodes clean, and one bit of the accumulator is
    // flipped through the RAM model after the first member has written it plainly, as a soft
    // error would. The check must find non-zero syndromes, so the sector ends UNCORRECTABLE
    // with its FAIL bit and LAST is 2. The word is found by its contents, a 16-byte run
    // from the middle of the first member's data-out.
    static logic [127:0] flip_word;
    static bit flip_armed;
    static string flip_where;
    static int flip_address;

    task automatic t_check_fail();
      tb_job j;
      int unsigned mask;
      int unsigned members;
      int row;
      int len;
      int words;
      sector_read first;
      bit flipped;
      xor_setup();
      mask = column_mask(3);
      members = mask & ~die_bit(0, 3);
      set_group(0, mask, 3, 3);
      set_group(1, column_mask(4), 2, 4);
      row = stripe(mask, fw_mode[0][0]);
      rebuild_job(0, 0, 3, row, 0, 3, '{1}, j);
      j.xor_cut_ok = 1;
      len = sector_len(j.t(), j.s_bytes());

      // First member data-out
      while (member_douts(members, row, 1, j.submit_cycle) == 0 && !j.done && cycle - j.submit_cycle < 400_000)
        tick();
      first = null;
      for (int b = 0; b < 32; b++) begin
        sector_read found[$];
        if (!members[b]) continue;
        store.reads_of(b / 8, b % 8, row, 1, j.submit_cycle, found);
        foreach (found[f])
          if (found[f].first == 0 && found[f].last == len - 1 &&
              (first == null || found[f].last_cycle < first.last_cycle))
            first = found[f];
      end
      if (first == null) begin
        tb_error("check fail: no member data-out was seen");
        wait_done();
        return;
      end
      $display("%0d: check fail: first member data-out of die %0d.%0d ended at %0d", cycle, first.chan,
               first.die, first.last_cycle);

      // Flip one bit of an accumulator word the later members have not reached yet
      words = len / 16;
      flipped = 0;
      for (int step = 0; step < 16 && !flipped; step++) begin
        int w;
        w = words / 2 + (step % 2 == 0 ? step / 2 : -(step / 2 + 1));
        for (int k = 0; k < 16; k++) flip_word[8 * k +: 8] = first.raw[16 * w + k];
        flip_armed = 1;
        tick(2);
        if (!flip_armed) begin
          flipped = 1;
          $display("%0d: check fail: bit 0 of accumulator word %0d flipped at %s address %0d", cycle, w,
                   flip_where, flip_address);
        end
        flip_armed = 0;
      end
      if (!flipped) tb_error("check fail: no RAM word holds the first member's bytes");
      if (member_douts(members, row, 1, j.submit_cycle) == 3)
        tb_error("check fail: every member had ended its data-out before the flip");

      // Check, status and registers
      wait_done();
      if (member_douts(members, row, 1, j.submit_cycle) != 3)
        tb_error($sformatf("check fail: %0d member data-outs, expected 3",
                           member_douts(members, row, 1, j.submit_cycle)));
      expect_status(j, ST_UNCORRECTABLE, "check fail");
      check_xor_regs("check fail", XOR_LAST_CHECK);
      follow_up("check fail");
      sb.xor_final();
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "xor_basic": t_basic();
        "xor_order": t_order();
        "xor_meta": t_meta();
        "xor_ends": t_ends();
        "xor_storm": t_storm_xor();
        "xor_share_zero": t_share_zero();
        "xor_peak": t_peak();
        "xor_share_load": t_share_load();
        "xor_two": t_two();
        "xor_eight": t_eight();
        "xor_off": t_off();
        "xor_member_hard": t_member(0);
        "xor_member_fail": t_member(1);
        "xor_random": t_random_xor();
        "xor_lease_peak": t_lease_peak();
        "xor_member_prio": t_member_prio();
        "xor_check_fail": t_check_fail();
        default: $fatal(1, "unknown test %s", name);
      endcase
      $display("rebuilds: %0d sectors rebuilt, %0d failed by the model, %0d ended by the test",
               sb.xor_rebuilt_sectors, sb.xor_failed_sectors, sb.xor_short_sectors);
    endtask

    // BANK LEASE
    // Group 0 is die 3 of every channel with parity on 3.3, and the failing sectors are on
    // die 0.3. Host writes are slowed so that sectors hold their slots, every channel runs
    // past its reserved slots, and the shared slots of the accumulator's bank go to other
    // channels while a rebuild is in flight. Traffic comes in waves until the target job
    // has completed.
    task automatic lease_load(int channels[$], int dies_lo, int count, ref tb_job list[$],
                              input tb_job target, input int waves, input int low_water);
      for (int w = 0; w < waves; w++) begin
        int dies_of[$];
        foreach (channels[i])
          for (int d = dies_lo; d < 8; d++) dies_of.push_back(8 * channels[i] + d);
        traffic(dies_of, list, count);
        while (sb.open_jobs() > low_water && completion_of(target) == 0) tick(500);
        if (completion_of(target) != 0) break;
      end
    endtask

    function automatic longint unsigned leased_end_by(int acc_slot, longint unsigned by,
                                                      longint unsigned from);
      longint unsigned found;
      found = 0;
      foreach (ilc_tb_lease_pkg::douts[i])
        if (ilc_tb_lease_pkg::leased_into(ilc_tb_lease_pkg::douts[i], acc_slot) &&
            ilc_tb_lease_pkg::douts[i].issue <= by && ilc_tb_lease_pkg::douts[i].last >= from &&
            ilc_tb_lease_pkg::douts[i].last > found)
          found = ilc_tb_lease_pkg::douts[i].last;
      return found;
    endfunction

    // Member order on its channel and its accumulator wait. From its ask to its last beat no
    // other data-out program starts on its channel, its data-out is the next program the
    // channel starts after the grant, and the grant comes within 32 cycles of the later of
    // the ask's count start and the end of every leased data-out asked by then (one whose
    // DOUT step was issued within 32 cycles of it). A job data-out program's wait inside the
    // member's window, from the later of its die's ready and the END of the channel's last
    // data-out program that was not a member's, is bounded by that grant bound plus the
    // member's own data-out and 32.
    function automatic bit member_prog(ilc_tb_lease_pkg::prog_t p);
      foreach (ilc_tb_lease_pkg::members[k])
        if (ilc_tb_lease_pkg::members[k].chan == p.chan && ilc_tb_lease_pkg::members[k].die == p.die &&
            p.start >= ilc_tb_lease_pkg::members[k].grant &&
            (ilc_tb_lease_pkg::members[k].last == 0 || p.start <= ilc_tb_lease_pkg::members[k].last))
          return 1;
      return 0;
    endfunction

    function automatic longint unsigned channel_free(int chan, longint unsigned by);
      longint unsigned found;
      found = 0;
      foreach (ilc_tb_lease_pkg::progs[i])
        if (ilc_tb_lease_pkg::progs[i].chan == chan && ilc_tb_lease_pkg::progs[i].ended != 0 &&
            ilc_tb_lease_pkg::progs[i].ended < by && ilc_tb_lease_pkg::progs[i].ended > found &&
            !member_prog(ilc_tb_lease_pkg::progs[i]))
          found = ilc_tb_lease_pkg::progs[i].ended;
      return found;
    endfunction

    task automatic member_order(string what, int chan_of_interest, output int job_douts,
                                output longint unsigned worst, output longint unsigned worst_bound);
      job_douts = 0;
      worst = 0;
      worst_bound = 0;
      foreach (ilc_tb_lease_pkg::members[k]) begin
        ilc_tb_lease_pkg::member_t m;
        longint unsigned grant_bound;
        longint unsigned lease_end;
        int crossing;
        int first_crossing;
        m = ilc_tb_lease_pkg::members[k];
        if (m.last == 0) continue;
        if (m.bus_busy)
          tb_error($sformatf("%s: member die %0d.%0d asked at %0d while a data-out program ran on its channel",
                             what, m.chan, m.die, m.ask));
        if (m.next_cmd != 'h05 || m.next_die != m.die)
          tb_error($sformatf("%s: member die %0d.%0d granted at %0d, the channel's next program is %02h to die %0d at %0d",
                             what, m.chan, m.die, m.grant, m.next_cmd, m.next_die, m.next_prog));
        lease_end = leased_end_by(m.acc_slot, m.counted + 32, m.counted);
        grant_bound = (lease_end > m.counted ? lease_end : m.counted) + 32;
        if (m.grant > grant_bound)
          tb_error($sformatf("%s: member die %0d.%0d asked at %0d (counted from %0d) and granted at %0d, leased data-outs asked by then end at %0d, bound %0d",
                             what, m.chan, m.die, m.ask, m.counted, m.grant, lease_end, grant_bound));
        crossing = 0;
        first_crossing = -1;
        foreach (ilc_tb_lease_pkg::progs[i]) begin
          ilc_tb_lease_pkg::prog_t p;
          p = ilc_tb_lease_pkg::progs[i];
          if (p.chan != m.chan || p.start < m.ask || p.start > m.last || member_prog(p)) continue;
          if (crossing == 0) first_crossing = i;
          crossing++;
        end
        foreach (ilc_tb_lease_pkg::douts[i]) begin
          ilc_tb_lease_pkg::dout_t d;
          longint unsigned from;
          longint unsigned to;
          longint unsigned bound;
          longint unsigned free;
          d = ilc_tb_lease_pkg::douts[i];
          if (d.chan != m.chan || d.member || d.follow) continue;
          if (d.start < m.ask) continue;
          free = channel_free(d.chan, d.start);
          if (d.die_ready > free) free = d.die_ready;
          from = free > m.ask ? free : m.ask;
          to = d.start < m.last ? d.start : m.last;
          if (to <= from) continue;
          bound = (grant_bound - m.ask) + (m.last - m.grant) + 32;
          if (m.chan == chan_of_interest) job_douts++;
          if (to - from > worst) begin
            worst = to - from;
            worst_bound = bound;
          end
          if (to - from > bound)
            tb_error($sformatf("%s: data-out of die %0d.%0d waited %0d cycles for member die %0d.%0d, bound %0d",
                               what, d.chan, d.die, to - from, m.chan, m.die, bound));
        end
        if (crossing != 0)
          tb_error($sformatf("%s: %0d data-out programs started on channel %0d inside member die %0d.%0d's window %0d to %0d (granted at %0d), the first of die %0d at %0d",
                             what, crossing, m.chan, m.chan, m.die, m.ask, m.last, m.grant,
                             ilc_tb_lease_pkg::progs[first_crossing].die,
                             ilc_tb_lease_pkg::progs[first_crossing].start));
      end
    endtask

    // Lease waits: the bus of a channel other than the bank's own idles with the die ready
    // before a data-out into the accumulator's bank. The bound is the longest leased data-out
    // and the longest member data-out (grant to last beat) seen, plus 32. A wait inside a
    // member window of its own channel belongs to the member and is left out.
    task automatic lease_waits(string what, output int count, output longint unsigned worst,
                               output longint unsigned bound);
      longint unsigned leased_len;
      longint unsigned member_len;
      count = 0;
      worst = 0;
      leased_len = 0;
      member_len = 0;
      foreach (ilc_tb_lease_pkg::members[k])
        if (ilc_tb_lease_pkg::members[k].last > ilc_tb_lease_pkg::members[k].grant &&
            ilc_tb_lease_pkg::members[k].last - ilc_tb_lease_pkg::members[k].grant > member_len)
          member_len = ilc_tb_lease_pkg::members[k].last - ilc_tb_lease_pkg::members[k].grant;
      foreach (ilc_tb_lease_pkg::douts[i]) begin
        ilc_tb_lease_pkg::dout_t d;
        d = ilc_tb_lease_pkg::douts[i];
        if (d.rebuild && ilc_tb_lease_pkg::leased_into(d, d.acc_slot) && d.last - d.prog > leased_len)
          leased_len = d.last - d.prog;
      end
      bound = leased_len + member_len + 32;
      foreach (ilc_tb_lease_pkg::douts[i]) begin
        ilc_tb_lease_pkg::dout_t d;
        bit own_member;
        d = ilc_tb_lease_pkg::douts[i];
        if (!d.rebuild || !ilc_tb_lease_pkg::leased_into(d, d.acc_slot)) continue;
        own_member = 0;
        foreach (ilc_tb_lease_pkg::members[k])
          if (ilc_tb_lease_pkg::members[k].chan == d.chan && ilc_tb_lease_pkg::members[k].ask < d.prog &&
              ilc_tb_lease_pkg::members[k].last > d.ready)
            own_member = 1;
        if (own_member) continue;
        count++;
        if (d.prog > d.ready && d.prog - d.ready > worst) worst = d.prog - d.ready;
        if (d.prog > d.ready && d.prog - d.ready > bound)
          tb_error($sformatf("%s: data-out of die %0d.%0d into slot %0d (accumulator %0d) waited %0d cycles from %0d, bound %0d",
                             what, d.chan, d.die, d.slot, d.acc_slot, d.prog - d.ready, d.ready, bound));
      end
      $display("%s: %0d leased data-outs, longest wait %0d cycles, bound %0d (leased data-out %0d, member data-out %0d, plus 32)",
               what, count, worst, bound, leased_len, member_len);
    endtask

    // Returns the data-outs of other channels into the accumulator's bank whose program
    // started while the rebuild was in flight.
    function automatic int lease_figures(string what);
      int leased;
      int started;
      int members;
      leased = 0;
      started = 0;
      members = 0;
      foreach (ilc_tb_lease_pkg::douts[i]) begin
        if (ilc_tb_lease_pkg::douts[i].member) begin
          members++;
        end else if (ilc_tb_lease_pkg::douts[i].rebuild &&
                     ilc_tb_lease_pkg::leased_into(ilc_tb_lease_pkg::douts[i],
                                                   ilc_tb_lease_pkg::douts[i].acc_slot)) begin
          leased++;
          if (ilc_tb_lease_pkg::douts[i].started_in) started++;
        end
      end
      $display("%s: %0d data-outs, %0d member data-outs, %0d data-outs of other channels into the accumulator's bank during a rebuild, %0d of them started during it",
               what, ilc_tb_lease_pkg::douts.size(), members, leased, started);
      $display("%s: fill words of other channels into the accumulator's bank during rebuilds %0d (%0d beats), member XOR fill words %0d, lease conflicts %0d",
               what, ilc_tb_lease_pkg::lease_bytes / 16, ilc_tb_lease_pkg::lease_beats,
               ilc_tb_lease_pkg::member_bytes / 16, ilc_tb_lease_pkg::conflicts);
      for (int b = 0; b < ilc_tb_lease_pkg::BANKS; b++)
        $display("%s: bank %0d took %0d fill words of channels other than %0d", what, b,
                 ilc_tb_lease_pkg::foreign_bytes[b] / 16, b / 2);
      foreach (ilc_tb_xor_sva_pkg::rebuilds[i])
        $display("%s: rebuild of slot %0d (bank %0d) from %0d to %0d", what,
                 ilc_tb_xor_sva_pkg::rebuilds[i].slot,
                 ilc_tb_lease_pkg::bank_of(ilc_tb_xor_sva_pkg::rebuilds[i].slot),
                 ilc_tb_xor_sva_pkg::rebuilds[i].start, ilc_tb_xor_sva_pkg::rebuilds[i].ended);
      return started;
    endfunction

    task automatic t_lease_peak();
      tb_job j;
      tb_job list[$];
      int unsigned mask;
      int row;
      int count;
      int job_douts;
      int started;
      longint unsigned worst;
      longint unsigned bound;
      xor_setup();
      ilc_tb_lease_pkg::clear();
      mask = column_mask(3);
      set_group(0, mask, 3, 3);
      row = stripe(mask, fw_mode[0][0]);
      axi_knobs.aw_ready_pct = 20;
      axi_knobs.w_ready_pct = 20;
      for (int c = 0; c < 4; c++) phys[c].start_window();
      rebuild_job(0, 0, 3, row, 0, 8, '{0, 2, 4, 6}, j);
      lease_load('{0, 1, 2, 3}, 4, 16, list, j, 12, 32);
      wait_done(1_500_000);
      for (int c = 0; c < 4; c++) begin
        phys[c].stop_window();
        $display("lease peak: channel %0d data-out %0d of %0d cycles (%0.1f%%)", c,
                 phys[c].data_cycles, phys[c].window_cycles,
                 100.0 * phys[c].data_cycles / phys[c].window_cycles);
      end
      started = lease_figures("lease peak");
      if (ilc_tb_lease_pkg::lease_bytes == 0)
        tb_error("lease peak: no fill word of another channel went into the accumulator's bank during a rebuild, the test shows nothing");
      if (started == 0)
        tb_error("lease peak: no data-out of another channel into the accumulator's bank started during a rebuild, no lease was taken");
      member_order("lease peak", -1, job_douts, worst, bound);
      lease_waits("lease peak", count, worst, bound);
      foreach (list[i]) expect_status(list[i], ST_OK, "lease peak traffic");
      check_xor_regs("lease peak", XOR_LAST_REBUILT);
      sb.xor_final();
    endtask

    // MEMBER PRIORITY
    // The same group with 1 KiB sectors everywhere. Channel 1's dies 4 to 7 have long job
    // data-outs queued while member die 1.3 asks for the accumulator, and channels 0, 2 and 3
    // fill shared slots under slowed host writes, so leases meet the member's asks.
    task automatic t_member_prio();
      tb_job j;
      tb_job list[$];
      int unsigned mask;
      int row;
      int count;
      int job_douts;
      longint unsigned worst;
      longint unsigned bound;
      longint unsigned lease_worst;
      longint unsigned lease_bound;
      xor_setup(1, 1, 'h000F_FFFF, 1);
      set_mode(1, 0, make_mode(1, 1, 0));
      ilc_tb_lease_pkg::clear();
      mask = column_mask(3);
      set_group(0, mask, 3, 3);
      row = stripe(mask, fw_mode[0][0]);
      axi_knobs.aw_ready_pct = 35;
      axi_knobs.w_ready_pct = 35;
      rebuild_job(0, 0, 3, row, 0, 6, '{0, 1, 3, 5}, j);
      lease_load('{0, 1, 2, 3}, 4, 8, list, j, 12, 32);
      wait_done(1_500_000);
      void'(lease_figures("member prio"));
      member_order("member prio", 1, job_douts, worst, bound);
      $display("member prio: %0d job data-outs on channel 1 waited inside a member's window, worst wait caused by a member %0d cycles, its bound %0d",
               job_douts, worst, bound);
      if (job_douts == 0)
        tb_error("member prio: no job data-out on channel 1 waited for a member, the test shows nothing");
      lease_waits("member prio", count, lease_worst, lease_bound);
      if (count == 0)
        tb_error("member prio: no data-out of another channel went into the accumulator's bank during a rebuild, the lease bound was not exercised");
      foreach (list[i]) expect_status(list[i], ST_OK, "member prio traffic");
      check_xor_regs("member prio", XOR_LAST_REBUILT);
      sb.xor_final();
    endtask

  endclass

endpackage

// Flips bit 0 of a RAM word found by its contents, for a test that plants a soft error.
module ilc_tb_ram_flip #(
  parameter int WIDTH = 128,
  parameter int DEPTH = 256
) (
  input logic clk
);
  import ilc_tb_xor_pkg::tb_tests_xor;

  if (WIDTH % 128 == 0) begin : g_flip
    always @(posedge clk)
      if (tb_tests_xor::flip_armed)
        for (int word = 0; word < DEPTH; word++)
          for (int lane = 0; lane < WIDTH / 128; lane++)
            if (tb_tests_xor::flip_armed && ilc_ram_1p.g_flops.mem[word][128 * lane +: 128] === tb_tests_xor::flip_word) begin
              ilc_ram_1p.g_flops.mem[word][128 * lane] = ~ilc_ram_1p.g_flops.mem[word][128 * lane];
              tb_tests_xor::flip_armed = 0;
              tb_tests_xor::flip_where = $sformatf("%m");
              tb_tests_xor::flip_address = word;
            end
  end
endmodule

// The wrapper's own storage, which the simulation uses when the macros are left out
`ifndef ILC_MACROS
bind ilc_ram_1p ilc_tb_ram_flip #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_ram_flip (
  .clk (i_clk)
);
`endif
