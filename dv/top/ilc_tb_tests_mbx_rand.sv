// Random mailbox traffic on every channel, with firmware answers racing aborts, channel resets and cap changes.
package ilc_tb_mbx_rand_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;
  import ilc_tb_fw_pkg::*;
  import ilc_tb_mbx_pkg::*;
  import ilc_tb_grant_pkg::*;

  // MAILBOX OUTCOMES OF A SECTOR
  localparam int MO_DELIVERED = 0;
  localparam int MO_UNCORRECTABLE = 1;
  localparam int MO_TIMEOUT = 2;
  localparam int MO_ABORTED = 3;
  localparam int MO_CHAN_RESET = 4;
  localparam int MO_COUNT = 5;

  // Queue roles
  localparam int ROLE_MBX = 0;     // MBX_EN and a cap
  localparam int ROLE_CAP0 = 1;    // MBX_EN and cap 0
  localparam int ROLE_PLAIN = 2;   // no MBX_EN

  // Where a cut is aimed for a mailbox sector of the victim
  localparam int AT_WAIT = 0;
  localparam int AT_FILL = 1;
  localparam int AT_READY = 2;

  class tb_tests_mbx_rand extends tb_tests_mbx;
    int nq = 4;
    int role[8];
    int cap[8];
    int soft_cap[8];
    int period;

    tb_job all[$];
    bit to_mbx[int];             // job id * 32 + sector index: the model sends it to the mailbox
    int cut_status_of[int];      // job id: status of the cut that made it a victim
    int planned[8];              // clean, hard, retry, centre, Chase, failed, mailbox, single read
    int mbx_count[MO_COUNT];
    int unfetched;

    bit feed_stop;
    bit feeding;
    bit cut_active;
    int sched_left;
    int cuts_made[2];
    int cuts_planned;
    int gen_start[4];
    int cap_writes;
    int cap_refused;
    int cap_lowered;             // a cap lowered below the slots its queue held at the write

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // MODES
    function automatic int random_mbx_mode(bit mbx_en, bit force_mbx);
      int soft5;
      int soft_base;
      int mode;
      soft5 = $urandom_range(1);
      case ($urandom_range(9))
        0: soft_base = force_mbx ? 5 : 0;
        1: soft_base = 1 + $urandom_range(14);
        default: soft_base = 5 + $urandom_range(soft5 ? 6 : 8);
      endcase
      mode = make_rcv_mode($urandom_range(1), $urandom_range(7), soft5, $urandom_range(7),
                           $urandom_range(3), soft_base);
      if (mbx_en) mode |= MBX_EN;
      if (!force_mbx) begin
        // KIND 3 reads as normal, scrub ignores the recovery fields
        case ($urandom_range(19))
          0: mode |= 3 << 4;
          1: mode |= 1 << 4;
          default: ;
        endcase
      end
      return mode;
    endfunction

    // STIMULUS
    // Errors past t + L in every read, so hard decode and Chase fail and the mailbox sees
    // between t + L + 1 and 128 errors in the fill centre read. Decoys in one non-centre soft
    // read give the reliability map some texture.
    function automatic void beyond_sector(tb_job j, int sector);
      int levels[$];
      int t;
      int L;
      int spare;
      int stuck;
      int weak_bits;
      int nsoft;
      t = j.t();
      L = mode_chase_l(j.mode);
      spare = 128 - (t + L + 1) - 3;
      if (spare > 40) spare = 40;
      stuck = t + L + 1 + $urandom_range(spare);
      weak_bits = $urandom_range(3);
      nsoft = mode_soft_base(j.mode) != 0 ? mode_soft_reads(j.mode) : 0;
      read_levels(j.ptype, j.mode, levels);
      if (nsoft > 0 && $urandom_range(2) == 0) begin
        int d;
        d = levels.size() - nsoft + $urandom_range(nsoft - 2);
        soft_sector(j.chan, j.die, j.row, sector, stuck, weak_bits, 120, 121, 1 + $urandom_range(3),
                    levels[d], levels[d] + 1);
      end else begin
        soft_sector(j.chan, j.die, j.row, sector, stuck, weak_bits, 120, 121);
      end
    endfunction

    // Outcome of a planned sector by the model, with firmware's true list as the answer.
    function automatic int plan_stage(tb_job j, int sector, output int result, output int nerr,
                                      output int bits);
      byte unsigned host[1024];
      longint unsigned w0;
      longint unsigned w1;
      int errors[$];
      int nreads;
      int needed;
      int stage;
      int source;
      int meta_status;
      plan_errors(j, sector, errors);
      nerr = errors.size();
      foreach (errors[k]) if (k < MBX_POS_MAX) plan_apply[k] = errors[k];
      nreads = plan_reads_of(j, sector);
      result = ilc_m_rcv_sector_mbx(j.mode, chase_share, cap[j.queue] != 0, MBX_APPLY,
                                    nerr > MBX_POS_MAX ? MBX_POS_MAX : nerr, plan_apply, j.row,
                                    sector, nreads, plan_reads, plan_rows, needed, stage, source,
                                    host, w0, w1, bits, meta_status, plan_positions, plan_lrb);
      return stage;
    endfunction

    function automatic void aim(tb_job j, int index);
      int sector;
      int want;
      int result;
      int stage;
      int nerr;
      int bits;
      sector = j.first + index;
      want = pick_outcome(0);
      if ((j.mode & MBX_EN) != 0 && ($urandom_range(99) < 40 || want == OUT_FAIL))
        beyond_sector(j, sector);
      else void'(aim_sector(j, sector, want));
      if (!mode_recovers(j.mode)) begin
        planned[7]++;
        return;
      end
      stage = plan_stage(j, sector, result, nerr, bits);
      if (stage == STAGE_MBX) begin
        to_mbx[32 * j.id + index] = 1;
        planned[6]++;
        if (nerr > MBX_POS_MAX) begin
          stimulus_errors++;
          tb_error($sformatf("stimulus: tag %0h sector %0d has %0d errors in its fill centre read",
                             j.tag, sector, nerr));
        end
      end else begin
        planned[result != 0 ? 5 : (stage == 0 ? (bits == 0 ? 0 : 1) : 1 + stage)]++;
      end
    endfunction

    function automatic tb_job random_mbx_job(int q, int chan);
      tb_job j;
      int ptype;
      int nsect;
      int count;
      int row;
      int die;
      ptype = $urandom_range(3);
      die = $urandom_range(7);
      nsect = page_sectors(mode_s_bytes(fw_mode[q][ptype]));
      count = $urandom_range(5) == 0 ? 4 + $urandom_range(4) : 1 + $urandom_range(2);
      row = soft_page(chan, die, fw_mode[q][ptype]);
      j = make_job(q, chan, die, ptype, row, $urandom_range(nsect - count), count,
                   $urandom_range(3) != 0);
      random_segments(j, 1 + $urandom_range(3));
      for (int i = 0; i < count; i++) aim(j, i);
      return j;
    endfunction

    // FEEDER
    task automatic feeder(int open_limit[8]);
      int k;
      k = 0;
      while (!feed_stop) begin
        tb_job j;
        int q;
        if (cut_active) begin
          tick(64);
          continue;
        end
        q = $urandom_range(nq - 1);
        if (sb.open_jobs_of(q) >= open_limit[q]) begin
          tick(64 + $urandom_range(200));
          continue;
        end
        feeding = 1;
        j = random_mbx_job(q, k % 4);
        submit(j);
        all.push_back(j);
        feeding = 0;
        k++;
        tick(100 + $urandom_range(1500));
      end
    endtask

    // FIRMWARE POLICIES
    // Each step holds until firmware has handled one sector under it.
    task automatic policy_steps(int q, fw_policy_e steps[$]);
      int step;
      step = 0;
      while (!feed_stop) begin
        fw_policy_e p;
        int seen;
        bit last;
        last = step >= steps.size();
        p = last ? fw_policy_e'($urandom_range(5)) : steps[step];
        fw_zero_count[q] = $urandom_range(3) == 0;
        fw_bad_lists[q] = $urandom_range(4) == 0;
        fw_set_policy(q, p, p == FW_LATE ? period / 2 + $urandom_range(period) : 0);
        $display("%0d: queue %0d policy %s%s, delay %0d", cycle, q, p.name(),
                 last ? "" : $sformatf(" (step %0d of %0d)", step + 1, steps.size()), fw_delay[q]);
        seen = fw_seen[q];
        if (last) begin
          tick(10_000 + $urandom_range(30_000));
          continue;
        end
        while (fw_seen[q] == seen && !feed_stop) tick(64);
        step++;
        if (step == steps.size()) sched_left--;
        tick($urandom_range(4000));
      end
    endtask

    // The covered policies are dealt over the mailbox queues, each of which starts with FW_TRUE.
    task automatic start_policies();
      fw_policy_e deck[$];
      fw_policy_e steps[8][$];
      int mbx_queues[$];
      // FW_NEVER goes first, because cap changes can slow a queue so much that its later steps
      // are never reached, and it alone makes sure of an MBX_TIMEOUT.
      deck = '{FW_WRONG, FW_LATE, FW_LATE, FW_RELEASE, FW_STALE};
      deck.shuffle();
      deck.push_front(FW_NEVER);
      for (int q = 0; q < nq; q++) if (role[q] == ROLE_MBX) mbx_queues.push_back(q);
      foreach (mbx_queues[i]) steps[mbx_queues[i]].push_back(FW_TRUE);
      foreach (deck[i]) steps[mbx_queues[i % mbx_queues.size()]].push_back(deck[i]);
      sched_left = mbx_queues.size();
      for (int q = 0; q < nq; q++) begin
        if (role[q] == ROLE_MBX) begin
          $display("queue %0d policy steps %p", q, steps[q]);
          fork
            automatic int queue = q;
            automatic fw_policy_e list[$] = steps[q];
            policy_steps(queue, list);
          join_none
        end else begin
          fw_set_policy(q, FW_TRUE, 0);
        end
      end
    endtask

    // CUTS
    // Sector state from the reads logged so far: 0 to 2 for waiting, FILL and past the fill,
    // -1 before the mailbox.
    function automatic int mbx_state(tb_job j, int index);
      sector_read last;
      int n;
      int first_set;
      first_set = 1 + mode_retries(j.mode) + mode_soft_reads(j.mode);
      n = whole_reads(j, j.first + index, last);
      if (n < first_set) return -1;
      if (n == first_set) return AT_WAIT;
      return n < first_set + mode_soft_reads(j.mode) ? AT_FILL : AT_READY;
    endfunction

    function automatic bit is_victim(tb_job j, int q, int c);
      return sb.jobs.exists(j.id) && (q < 0 || j.queue == q) && (c < 0 || j.chan == c);
    endfunction

    // The first sector that firmware leaves unanswered and no cut has taken must reach its
    // timeout, so a cut that would take its job waits until the job has ended.
    function automatic tb_job withheld_job();
      foreach (fw_withheld[i])
        if (!cut_status_of.exists(fw_withheld[i].id)) return fw_withheld[i];
      return null;
    endfunction

    task automatic spare_withheld(int q, int c);
      tb_job j;
      longint unsigned start;
      j = withheld_job();
      if (j == null || !is_victim(j, q, c)) return;
      $display("%0d: cut waits for tag %0h, whose sector firmware leaves to time out", cycle, j.tag);
      start = cycle;
      while (is_victim(j, q, c) && cycle - start < 4 * period + 60_000) tick(128);
    endtask

    // Wait until a mailbox sector of the victim is at the aimed point, or at any point once
    // half the time is gone. The fourth aim is a handler at work on a victim's sector.
    task automatic wait_victim_sector(int q, int c, output int found_chan,
                                      input int limit = 150_000);
      longint unsigned start;
      int target;
      bit found;
      target = $urandom_range(3);
      start = cycle;
      found = 0;
      found_chan = -1;
      while (!found && cycle - start < limit) begin
        tick(128);
        for (int m = 0; m < 4; m++)
          if (!found && target == 3 && fw_busy[m] && fw_job_of[m] != null &&
              is_victim(fw_job_of[m], q, c)) begin
            found = 1;
            found_chan = fw_job_of[m].chan;
          end
        foreach (all[i]) begin
          if (found || !is_victim(all[i], q, c)) continue;
          for (int s = 0; s < all[i].count && !found; s++) begin
            int state;
            if (!to_mbx.exists(32 * all[i].id + s) || cap[all[i].queue] == 0) continue;
            state = mbx_state(all[i], s);
            if (state == target || (state >= 0 && cycle - start > limit / 2)) begin
              found = 1;
              found_chan = all[i].chan;
            end
          end
        end
      end
      if (!found) $display("%0d: no mailbox sector of the victim in sight, cutting anyway", cycle);
    endtask

    task automatic mark_victims(int q, int c, int status);
      int n;
      n = 0;
      foreach (all[i]) begin
        if (!is_victim(all[i], q, c)) continue;
        all[i].alt_status.push_back(status);
        all[i].timeout_ok = 1;
        cut_status_of[all[i].id] = status;
        n++;
      end
      $display("%0d: %0d victim jobs", cycle, n);
    endtask

    // Abort, follow Q_STATE to DISABLED with room left for the completion collector, drop the
    // descriptors never fetched and enable the queue again on fresh rings.
    task automatic abort_queue(int q);
      int unsigned v;
      int unsigned head;
      longint unsigned start;
      start = cycle;
      reg_write(q_reg(q, Q_CTRL), 3);
      fw_cut(q, -1, start, cycle);
      do begin
        tick(16);
        reg_read(q_reg(q, Q_STATE), v);
        if (cycle - start > 300_000) begin
          foreach (all[i])
            if (is_victim(all[i], q, -1))
              $display("open: tag %0h index %0d chan %0d die %0d row %06h mode %05h", all[i].tag,
                       all[i].sq_index, all[i].chan, all[i].die, all[i].row, all[i].mode);
          $fatal(1, "queue %0d stays in state %0d after the abort", q, v);
        end
      end while (v != 0);
      tick(100);
      reg_read(q_reg(q, Q_SQ_HEAD), head);
      foreach (all[i]) begin
        if (!is_victim(all[i], q, -1)) continue;
        if (all[i].sq_index < head) begin
          tb_error($sformatf("queue %0d tag %0h fetched but open when DISABLED", q, all[i].tag));
        end else begin
          sb.release_job(all[i]);
          unfetched++;
        end
      end
      stop_collector();
      fw_live[q] = 0;
      setup_queue(q);
      collect_on = 1;
    endtask

    task automatic setup_queue(int q);
      int cq_size;
      int weight;
      int limit;
      cq_size = 3 + $urandom_range(13);
      weight = 1 + $urandom_range(3);
      limit = 2 + $urandom_range(6);
      queue_setup(q, 256, cq_size, weight, limit);
      order.set_weight(q, weight);
    endtask

    task automatic reset_channel(int c);
      int unsigned v;
      longint unsigned start;
      int head0[8];
      int head1[8];
      start = cycle;
      reg_write(R_CHAN_RESET, 1 << c);
      fw_cut(-1, c, start, cycle);
      sq_heads(head0);
      tick(200 + $urandom_range(400));
      reg_write(R_CHAN_RESET, 0);
      start = cycle;
      do begin
        tick(16);
        reg_read(R_CHAN_STATUS, v);
        if (cycle - start > 200_000) $fatal(1, "channel %0d die reset pass never ends", c);
      end while (v[8 + c]);
      sq_heads(head1);
      fw_cut_heads(head0, head1);
    endtask

    // Descriptors fetched so far, a queue not in use counting as none
    task automatic sq_heads(output int heads[8]);
      int unsigned head;
      heads = '{default: 0};
      for (int q = 0; q < nq; q++) begin
        reg_read(q_reg(q, Q_SQ_HEAD), head);
        heads[q] = int'(head);
      end
    endtask

    // Firmware keeps its policies through a cut, so its reads, position writes and commands
    // meet the cut wherever they happen to be.
    task automatic cut(bit by_reset);
      int q;
      int c;
      int found_chan;
      int mbx_queues[$];
      for (int k = 0; k < nq; k++) if (role[k] == ROLE_MBX) mbx_queues.push_back(k);
      q = by_reset ? -1 : mbx_queues[$urandom_range(mbx_queues.size() - 1)];
      c = by_reset ? $urandom_range(3) : -1;
      wait_victim_sector(q, c, found_chan);

      // A channel reset with no mailbox sector in sight on its channel goes to the channel of
      // one found on another, so that every run resets a channel under a mailbox sector.
      if (by_reset && found_chan < 0) begin
        wait_victim_sector(q, -1, found_chan);
        if (found_chan >= 0) c = found_chan;
      end
      spare_withheld(q, c);
      cut_active = 1;
      while (feeding) tick();
      tick($urandom_range(1500));
      spare_withheld(q, c);
      $display("%0d: %s %0d", cycle, by_reset ? "channel reset" : "abort of queue",
               by_reset ? c : q);
      mark_victims(q, c, by_reset ? ST_CHANNEL_RESET : ST_ABORTED);
      if (by_reset) reset_channel(c);
      else abort_queue(q);
      $display("%0d: cut over", cycle);
      cuts_made[by_reset]++;
      cut_active = 0;
    endtask

    task automatic cutter();
      bit first;
      first = $urandom_range(1);
      tick(40_000 + $urandom_range(60_000));
      cut(first);
      tick(20_000 + $urandom_range(60_000));
      cut(!first);
      if (cuts_planned > 2) begin
        tick(20_000 + $urandom_range(40_000));
        cut($urandom_range(1));
      end
    endtask

    // CAP CHANGES
    // Mailbox queues move between caps 1 and 4 while their slots are held. A write that would
    // take the sum past four must be ignored and flagged. The other queues get only writes of
    // that kind, so their caps stay 0.
    function automatic int slots_held_by(int q);
      int n;
      n = 0;
      foreach (all[i]) begin
        if (all[i].queue != q || !sb.jobs.exists(all[i].id)) continue;
        for (int s = 0; s < all[i].count; s++) begin
          int state;
          if (!to_mbx.exists(32 * all[i].id + s)) continue;
          state = mbx_state(all[i], s);
          if (state == AT_FILL || state == AT_READY) n++;
        end
      end
      return n;
    endfunction

    task automatic cap_changer();
      while (!feed_stop) begin
        int q;
        int value;
        int others;
        int held;
        tick(8_000 + $urandom_range(30_000));
        if (feed_stop) break;
        q = $urandom_range(nq - 1);
        others = 0;
        for (int k = 0; k < 8; k++) if (k != q) others += sb.mbx_cap[k];
        if (role[q] == ROLE_MBX) begin
          value = 1 + $urandom_range(3);
        end else begin
          value = 5 - others + $urandom_range(2);
          if (value < 1) continue;
        end
        held = slots_held_by(q);
        fw_set_cap(q, value);
        cap_writes++;
        if (sb.mbx_cap[q] != value) cap_refused++;
        else if (value < held) cap_lowered++;
        cap[q] = sb.mbx_cap[q];
        $display("%0d: MBX_CAP of queue %0d written %0d, now %0d, about %0d slots held", cycle, q,
                 value, cap[q], held);
      end
    endtask

    // PROGRESS WATCHDOG
    // Open jobs with their reads, the slot states and the queue states, then a fatal error, when
    // no completion has arrived for the given number of cycles.
    task automatic dump_open(string why);
      int unsigned v;
      $display("%0d: %s", cycle, why);
      foreach (all[i]) begin
        string reads;
        if (!sb.jobs.exists(all[i].id)) continue;
        reads = "";
        for (int s = 0; s < all[i].count; s++) begin
          sector_read last;
          int n;
          n = whole_reads(all[i], all[i].first + s, last);
          reads = {reads, $sformatf(" %0d:%0d%s", all[i].first + s, n,
                                    to_mbx.exists(32 * all[i].id + s) ? "m" : "")};
          if (last != null) reads = {reads, $sformatf("@%0d", last.last_cycle)};
        end
        $display("open: q %0d tag %0h index %0d chan %0d die %0d row %06h mode %05h reads%s",
                 all[i].queue, all[i].tag, all[i].sq_index, all[i].chan, all[i].die, all[i].row,
                 all[i].mode, reads);
      end
      for (int m = 0; m < 4; m++) begin
        reg_read(mb_reg(m, MB_STATUS), v);
        $display("slot %0d MB_STATUS %08h, handler busy %0d pending %0d", m, v, fw_busy[m],
                 fw_pending[m]);
      end
      for (int q = 0; q < nq; q++) begin
        int unsigned state;
        int unsigned head;
        reg_read(q_reg(q, Q_STATE), state);
        reg_read(q_reg(q, Q_SQ_HEAD), head);
        $display("queue %0d state %0d SQ_HEAD %0d, %0d open", q, state, head, sb.open_jobs_of(q));
      end
      reg_read(R_CHAN_STATUS, v);
      $display("CHAN_STATUS %08h", v);

      // Soft-read sets per channel: reads 1 + R onwards, N at a time
      for (int c = 0; c < 4; c++) begin
        foreach (all[i]) begin
          tb_job j;
          j = all[i];
          if (j.chan != c || !mode_recovers(j.mode) || mode_soft_base(j.mode) == 0) continue;
          for (int s = 0; s < j.count; s++) begin
            sector_read found[$];
            sector_read whole[$];
            int first_soft;
            int n;
            store.reads_of(j.chan, j.die, j.row, j.first + s, j.submit_cycle, found);
            foreach (found[f]) if (found[f].first == 0 && found[f].last == found[f].raw.size() - 1) whole.push_back(found[f]);
            first_soft = 1 + mode_retries(j.mode);
            n = mode_soft_reads(j.mode);
            for (int k = first_soft; k < whole.size(); k += n)
              $display("soft set: chan %0d q %0d tag %0h sector %0d reads %0d-%0d cycles %0d-%0d%s", c,
                       j.queue, j.tag, j.first + s, k, k + n - 1, whole[k].first_cycle,
                       whole[k + n - 1 < whole.size() ? k + n - 1 : whole.size() - 1].last_cycle,
                       k + n - 1 < whole.size() ? "" : " (open)");
          end
        end
      end
    endtask

    // A queue with open jobs must complete one or read a sector of one within the limit. A
    // job with several mailbox sectors at cap 1 can go far longer than that without a
    // completion, so reads count as progress.
    function automatic longint unsigned last_read_of(int q);
      longint unsigned at;
      at = 0;
      foreach (all[i]) begin
        if (all[i].queue != q || !sb.jobs.exists(all[i].id)) continue;
        for (int s = 0; s < all[i].count; s++) begin
          sector_read found[$];
          store.reads_of(all[i].chan, all[i].die, all[i].row, all[i].first + s,
                         all[i].submit_cycle, found);
          foreach (found[f]) if (found[f].last_cycle > at) at = found[f].last_cycle;
        end
      end
      return at;
    endfunction

    task automatic progress_watchdog(int limit);
      int last_count[8];
      longint unsigned since[8];
      for (int q = 0; q < nq; q++) since[q] = cycle;
      forever begin
        tick(1000);
        for (int q = 0; q < nq; q++) begin
          longint unsigned read_at;
          read_at = last_read_of(q);
          if (read_at > since[q]) since[q] = read_at;
          if (sb.cq_tail_count[q] != last_count[q] || sb.open_jobs_of(q) == 0 || cut_active) begin
            last_count[q] = sb.cq_tail_count[q];
            since[q] = cycle;
          end else if (cycle - since[q] > limit) begin
            dump_open($sformatf("queue %0d: no completion and no read for %0d cycles", q,
                                cycle - since[q]));
            $fatal(1, "mailbox random: queue %0d makes no progress", q);
          end
        end
      end
    endtask

    // OUTCOMES
    function automatic void count_outcomes();
      foreach (all[i]) begin
        tb_job j;
        mbx_note note;
        j = all[i];
        if (!j.done) continue;
        for (int s = 0; s < j.count; s++) begin
          int o;
          if (!to_mbx.exists(32 * j.id + s)) continue;
          note = sb.mbx_note_of(j, j.first + s);
          if (cut_status_of.exists(j.id) && j.status_seen == cut_status_of[j.id] && j.fail_seen[s])
            o = cut_status_of[j.id] == ST_ABORTED ? MO_ABORTED : MO_CHAN_RESET;
          else if (!j.fail_seen[s]) o = MO_DELIVERED;
          else if (note != null && note.answer == MBX_TIMEOUT) o = MO_TIMEOUT;
          else o = MO_UNCORRECTABLE;
          mbx_count[o]++;
        end
      end
    endfunction

    // GENERATIONS
    // Every grant adds one to its slot's GEN, and a granted sector repeats its soft reads.
    // Sectors with more whole reads than the first soft set were granted. A victim that stopped
    // at the first set may have been granted in its last cycles, before a read began.
    task automatic check_generations();
      int grants;
      int least;
      int most;
      int handled;
      for (int m = 0; m < 4; m++) begin
        int unsigned v;
        reg_read(mb_reg(m, MB_STATUS), v);
        grants += (((v >> 8) & 'hFF) - gen_start[m]) & 'hFF;
        handled += fw_gen_count[m];
      end
      least = 0;
      most = 0;
      foreach (all[i]) begin
        tb_job j;
        int first_set;
        j = all[i];
        if (!mode_recovers(j.mode) || (j.mode & MBX_EN) == 0 || mode_soft_base(j.mode) == 0) continue;
        first_set = 1 + mode_retries(j.mode) + mode_soft_reads(j.mode);
        for (int s = 0; s < j.count; s++) begin
          sector_read last;
          int n;
          n = whole_reads(j, j.first + s, last);
          if (n > first_set) least++;
          else if (n == first_set && cut_status_of.exists(j.id) && to_mbx.exists(32 * j.id + s))
            most++;
        end
      end
      most += least;
      $display("generations: %0d grants by GEN, %0d to %0d by the reads, %0d READY sectors handled",
               grants, least, most, handled);
      if (grants < least || grants > most)
        tb_error($sformatf("mailbox slots counted %0d grants in GEN, the reads show %0d to %0d",
                           grants, least, most));
      if (handled > grants)
        tb_error($sformatf("firmware handled %0d READY sectors, more than the %0d grants", handled,
                           grants));
    endtask

    // A victim's mailbox sector is delivered only through an apply that reached its slot.
    function automatic void check_cut_sectors();
      foreach (all[i]) begin
        tb_job j;
        j = all[i];
        if (!j.done || !cut_status_of.exists(j.id)) continue;
        for (int s = 0; s < j.count; s++) begin
          longint key;
          int kind;
          key = fw_key(j, j.first + s);
          if (!fw_end_of.exists(key) || j.fail_seen[s]) continue;
          kind = fw_end_of[key];
          if (kind == FW_REJECTED_BY_CUT || kind == FW_NO_COMMAND ||
              kind == FW_REJECTED_BY_TIMEOUT || fw_answer_of[key] == MBX_RELEASE)
            tb_error($sformatf("tag %0h sector %0d delivered, but firmware's answer ended %0d (answer %0d)",
                               j.tag, j.first + s, kind,
                               fw_answer_of.exists(key) ? fw_answer_of[key] : -1));
        end
      end
    endfunction

    // TEST
    task automatic t_mbx_random();
      int open_limit[8];
      int run_seed;
      int max_feed;
      int min_jobs;
      int nmbx;
      int sum;
      int roles[$];
      int stall;
      int rcv_cap;
      longint unsigned start;
      string names[MO_COUNT] = '{"delivered", "UNCORRECTABLE", "MBX_TIMEOUT", "aborted",
                                 "channel reset"};
      if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
      if (!$value$plusargs("jobs=%d", min_jobs)) min_jobs = 40;
      if (!$value$plusargs("feed_cycles=%d", max_feed)) max_feed = 450_000;

      // SETUP
      fw_init();
      random_table();
      axi_knobs.set_backpressure(40 + $urandom_range(60), 1 + $urandom_range(24));
      set_chase_share($urandom_range(4) == 0 ? 0 : 1 + $urandom_range(19));
      case ($urandom_range(3))
        0: rcv_cap = 0;
        1: rcv_cap = 2 + $urandom_range(2);
        default: rcv_cap = 8;
      endcase
      reg_write(R_DIE_RCV_CAP, rcv_cap);
      period = 24_000 + $urandom_range(24_000);
      fw_set_timeout(period);

      // Roles: two or three mailbox queues, one with MBX_EN at cap 0, maybe one without MBX_EN
      nmbx = 2 + $urandom_range(1);
      for (int q = 0; q < nq; q++) roles.push_back(q < nmbx ? ROLE_MBX : (q == nmbx ? ROLE_CAP0 : ROLE_PLAIN));
      roles.shuffle();
      cap = '{default: 0};
      foreach (roles[q]) begin
        role[q] = roles[q];
        if (role[q] == ROLE_MBX) cap[q] = 1;
      end
      sum = nmbx;
      while (sum < 4 && $urandom_range(2) != 0) begin
        int q;
        q = $urandom_range(nq - 1);
        if (role[q] == ROLE_CAP0) continue;
        cap[q]++;
        sum++;
      end
      for (int q = 0; q < nq; q++) begin
        setup_queue(q);
        soft_cap[q] = $urandom_range(4);
        reg_write(q_reg(q, Q_SOFT_CAP), soft_cap[q]);
        open_limit[q] = 3 + $urandom_range(3);
        for (int p = 0; p < 4; p++) begin
          bit mbx_en;
          mbx_en = role[q] != ROLE_PLAIN && (p == 0 || $urandom_range(4) != 0);
          set_mode(q, p, random_mbx_mode(mbx_en, role[q] != ROLE_PLAIN && p == 0));
        end
        fw_set_cap(q, cap[q]);
        $display("queue %0d: %s, MBX_CAP %0d, SOFT_CAP %0d, modes %05h %05h %05h %05h", q,
                 role[q] == ROLE_MBX ? "mailbox" : (role[q] == ROLE_CAP0 ? "MBX_EN at cap 0" : "no MBX_EN"),
                 cap[q], soft_cap[q], fw_mode[q][0], fw_mode[q][1], fw_mode[q][2], fw_mode[q][3]);
      end

      // A cap write past the sum of four is refused
      for (int q = 0; q < nq; q++) begin
        if (role[q] == ROLE_CAP0 && sum == 4) fw_set_cap(q, 1);
      end
      $display("MBX_TIMEOUT %0d, CHASE_SHARE %0d, DIE_RCV_CAP %0d", period, chase_share, rcv_cap);

      // TRAFFIC
      // The grant order is checked from here on, with mailbox applies as foreground grants
      grant_check_on = $test$plusargs("grant_check");
      for (int m = 0; m < 4; m++) begin
        int unsigned v;
        reg_read(mb_reg(m, MB_STATUS), v);
        gen_start[m] = (v >> 8) & 'hFF;
      end
      cuts_planned = 2 + $urandom_range(1);
      fw_race = 1;
      fw_start();
      start_policies();
      start = cycle;
      if (!$value$plusargs("stall_cycles=%d", stall)) stall = 4 * period + 60_000;
      fork
        feeder(open_limit);
        cutter();
        cap_changer();
        progress_watchdog(stall);
      join_none
      while (!(sched_left == 0 && cuts_made[0] + cuts_made[1] == cuts_planned &&
               all.size() >= min_jobs)) begin
        tick(1000);
        if (cycle - start > max_feed) begin
          $display("%0d: feeding stops with %0d policy lists unfinished and %0d of %0d cuts", cycle,
                   sched_left, cuts_made[0] + cuts_made[1], cuts_planned);
          break;
        end
      end
      while (cut_active) tick(64);
      feed_stop = 1;
      while (feeding) tick();
      $display("%0d: %0d jobs submitted", cycle, all.size());
      wait_done(1_500_000);
      fw_stop();

      // CHECKS
      count_outcomes();
      $display("sectors planned: clean %0d, hard decode %0d, retry %0d, centre read %0d, Chase %0d, uncorrectable before the mailbox %0d, mailbox %0d, single read %0d",
               planned[0], planned[1], planned[2], planned[3], planned[4], planned[5], planned[6],
               planned[7]);
      $display("mailbox outcomes: delivered %0d, UNCORRECTABLE %0d, MBX_TIMEOUT %0d, aborted %0d, channel reset %0d; %0d descriptors never fetched, %0d slots freed under the handler",
               mbx_count[MO_DELIVERED], mbx_count[MO_UNCORRECTABLE], mbx_count[MO_TIMEOUT],
               mbx_count[MO_ABORTED], mbx_count[MO_CHAN_RESET], unfetched, fw_missed);
      for (int o = 0; o < MO_COUNT; o++) begin
        bit wanted;
        wanted = o < MO_ABORTED || cuts_made[o == MO_CHAN_RESET] != 0;
        if (wanted && mbx_count[o] == 0)
          tb_error($sformatf("no mailbox sector ended %s", names[o]));
      end
      if (sched_left != 0) $display("%0d policy lists not finished when feeding stopped", sched_left);
      for (int q = 0; q < nq; q++)
        if (role[q] != ROLE_MBX && fw_seen[q] != 0)
          tb_error($sformatf("queue %0d (MBX_CAP %0d) reached firmware %0d times", q, cap[q],
                             fw_seen[q]));
      expect_slots_free("random");
      if (grant_check_on) begin
        grant_check_on = 0;
        order.report("grant order");
        if (order.wrong != 0)
          tb_error($sformatf("%0d foreground grants out of weighted round-robin order",
                             order.wrong));
        if (order.grants == 0) tb_error("the grant probe saw no grant");
      end
      check_generations();
      check_cut_sectors();
      $display("cuts %0d: %0d commands refused after a cut, %0d too close to call, %0d duplicate READY sightings",
               cuts_made[0] + cuts_made[1], fw_cut_rejected.sum(), fw_cut_unclear, fw_duplicates);
      $display("MBX_CAP writes %0d: %0d refused over the sum, %0d below the slots held", cap_writes,
               cap_refused, cap_lowered);
      check_soft_slots(all, soft_cap);
      check_offset_sets("mailbox random");
      report();
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "mbx_random": t_mbx_random();
        default: $fatal(1, "unknown test %s", name);
      endcase
      if (stimulus_errors != 0) tb_error($sformatf("%0d stimulus errors", stimulus_errors));
    endtask

  endclass

endpackage
