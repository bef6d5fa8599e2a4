// Queue control tests of the top level: ABORT written with either value of ENABLE.
package ilc_tb_qctl_pkg;

  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_ctl_pkg::*;

  localparam int STATE_DISABLED = 0;
  localparam int STATE_ACTIVE = 1;
  localparam int STATE_ABORTING = 2;
  localparam int STATE_HALTED = 3;
  localparam int JOB_SECTORS = 32;
  localparam int QUIET_CYCLES = 2000;    // wait for a fetch that must not come

  class tb_tests_qctl extends tb_tests_ctl;

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // RING INDICES
    // SQ_HEAD, SQ_TAIL, CQ_HEAD and CQ_TAIL in that order.
    task automatic read_rings(int q, output int unsigned idx[4]);
      reg_read(q_reg(q, Q_SQ_HEAD), idx[0]);
      reg_read(q_reg(q, Q_SQ_TAIL), idx[1]);
      reg_read(q_reg(q, Q_CQ_HEAD), idx[2]);
      reg_read(q_reg(q, Q_CQ_TAIL), idx[3]);
    endtask

    // The entry of an aborted job may land between the reads, so CQ_TAIL may be one further.
    function automatic void expect_rings(string name, int q, int unsigned prior[4],
                                         int unsigned later[4], bit tail_may_move, string when);
      string names[4] = '{"SQ_HEAD", "SQ_TAIL", "CQ_HEAD", "CQ_TAIL"};
      for (int i = 0; i < 4; i++) begin
        bit ok;
        ok = later[i] == prior[i];
        if (i == 3 && tail_may_move) ok = ok || later[i] == (prior[i] + 1) % fw_cq_size[q];
        if (!ok)
          tb_error($sformatf("%s: queue %0d %s reads %0d %s, it read %0d before the write", name, q,
                             names[i], later[i], when, prior[i]));
      end
    endfunction

    // DATA-OUT OF THE JOB
    function automatic bit sector_out(tb_job j);
      sector_read r;
      sector_read found[$];
      int len;
      len = sector_len(j.t(), j.s_bytes());
      r = dies[j.chan][j.die].current;
      if (r != null && r.row == j.row && r.first == 0 && r.last == len - 1) return 1;
      for (int k = j.first; k < j.first + j.count; k++) begin
        store.reads_of(j.chan, j.die, j.row, k, j.submit_cycle, found);
        foreach (found[i]) if (found[i].first == 0 && found[i].last == len - 1) return 1;
      end
      return 0;
    endfunction

    task automatic wait_first_dout(string name, tb_job j);
      longint unsigned start;
      start = cycle;
      while (!sector_out(j)) begin
        tick();
        if (cycle - start > 40_000)
          $fatal(1, "%s: tag %0h on die %0d.%0d sends no whole sector in 40000 cycles", name, j.tag,
                 j.chan, j.die);
      end
      tick(2);
    endtask

    // Sectors whose data-out has not begun.
    function automatic bit [31:0] unread_mask(tb_job j);
      bit [31:0] mask;
      sector_read r;
      sector_read found[$];
      mask = 0;
      r = dies[j.chan][j.die].current;
      for (int i = 0; i < j.count; i++) begin
        store.reads_of(j.chan, j.die, j.row, j.first + i, j.submit_cycle, found);
        if (found.size() == 0 && !(r != null && r.row == j.row && r.sector == j.first + i))
          mask[i] = 1;
      end
      return mask;
    endfunction

    // COMPLETION OF THE CUT JOB
    function automatic int entry_index(tb_job j, output int unsigned e[8]);
      for (int i = 0; i < fw_cq_size[j.queue]; i++) begin
        int unsigned a;
        a = fw_cq_base[j.queue] + 32 * i;
        if (!mem.was_written(a)) continue;
        if ((mem.peek32(a) & 'hFFFF) != j.tag || (mem.peek32(a + 4) & 'h3FF) != j.sq_index) continue;
        for (int w = 0; w < 8; w++) e[w] = mem.peek32(a + 4 * w);
        return i;
      end
      return -1;
    endfunction

    task automatic wait_job(string name, tb_job j, int limit);
      longint unsigned start;
      start = cycle;
      while (!j.done && cycle - start < limit) tick();
    endtask

    // check_loose adds COUNT, FAIL within COUNT, dwords 3 to 7 and the delivered sectors.
    function automatic void check_aborted(string name, tb_job j, bit [31:0] unread, int index);
      int unsigned e[8];
      int found;
      if (!j.done) begin
        tb_error($sformatf("%s: queue %0d tag %0h has no completion once the queue is DISABLED",
                           name, j.queue, j.tag));
        return;
      end
      if (j.status_seen != ST_ABORTED)
        tb_error($sformatf("%s: queue %0d tag %0h completed with STATUS %0d, expected %0d (ABORTED)",
                           name, j.queue, j.tag, j.status_seen, ST_ABORTED));
      found = entry_index(j, e);
      if (found < 0) begin
        tb_error($sformatf("%s: queue %0d tag %0h: no entry with its TAG and SQ_INDEX %0d in the completion ring",
                           name, j.queue, j.tag, j.sq_index));
        return;
      end
      if (found != index)
        tb_error($sformatf("%s: queue %0d tag %0h: entry at completion ring index %0d, expected %0d",
                           name, j.queue, j.tag, found, index));
      if (((e[0] >> 20) & 1) != 1)
        tb_error($sformatf("%s: queue %0d tag %0h: PHASE %0d on the first pass through the ring",
                           name, j.queue, j.tag, (e[0] >> 20) & 1));
      if ((e[0] >> 21) != 0 || (e[1] & ~32'h3F00_03FF) != 0)
        tb_error($sformatf("%s: queue %0d tag %0h: unused bits set in dwords 0 and 1 (%08h %08h)",
                           name, j.queue, j.tag, e[0], e[1]));
      if ((e[2] & unread) != unread)
        tb_error($sformatf("%s: queue %0d tag %0h: FAIL %08h, but sectors %08h had no data-out at the abort",
                           name, j.queue, j.tag, e[2], unread));
      check_loose(j);
    endfunction

    // No fetch, no read of its page and no completion for a descriptor rung after the cut.
    task automatic expect_not_fetched(string name, int q, tb_job late, int unsigned head);
      int unsigned v;
      reg_read(q_reg(q, Q_SQ_HEAD), v);
      if (v != head)
        tb_error($sformatf("%s: queue %0d SQ_HEAD reads %0d %0d cycles after a later doorbell, expected %0d",
                           name, q, v, QUIET_CYCLES, head));
      if (late.done)
        tb_error($sformatf("%s: queue %0d tag %0h rung after the cut completed with STATUS %0d",
                           name, q, late.tag, late.status_seen));
      if (store.page_read_since(late.chan, late.die, late.row, late.submit_cycle))
        tb_error($sformatf("%s: queue %0d tag %0h rung after the cut had its page read on die %0d.%0d",
                           name, q, late.tag, late.chan, late.die));
      if (!late.done) sb.release_job(late);
    endtask

    // QUEUE CUT
    // ENABLE is cleared with the job running, then ctrl is written. The queue must go from
    // ABORTING to DISABLED with the job ABORTED and its indices kept.
    task automatic cut_queue(string name, int q, int unsigned ctrl, int state_before, tb_job j,
                             int index);
      int unsigned prior[4];
      int unsigned later[4];
      int unsigned v;
      bit [31:0] unread;
      longint unsigned at;
      int reads;
      tb_job late;
      string when;
      when = $sformatf("right after the write of Q_CTRL = %0h", ctrl);

      // Clear ENABLE
      stop_collector();
      reg_write(q_reg(q, Q_CTRL), 0);
      reg_read(q_reg(q, Q_STATE), v);
      if (v != state_before)
        tb_error($sformatf("%s: queue %0d Q_STATE reads %0d after ENABLE was cleared with a job open, expected %0d",
                           name, q, v, state_before));
      if (j.done)
        tb_error($sformatf("%s: stimulus: queue %0d tag %0h completed with STATUS %0d before the cut",
                           name, q, j.tag, j.status_seen));
      read_rings(q, prior);

      // Abort
      reg_write(q_reg(q, Q_CTRL), ctrl);
      at = cycle;
      unread = unread_mask(j);
      reg_read(q_reg(q, Q_STATE), v);
      if (v != STATE_ABORTING)
        tb_error($sformatf("%s: queue %0d Q_STATE reads %0d %s, expected %0d (ABORTING)", name, q, v,
                           when, STATE_ABORTING));
      reg_read(q_reg(q, Q_CTRL), v);
      if (v != 0)
        tb_error($sformatf("%s: queue %0d Q_CTRL reads %0h %s, expected 0", name, q, v, when));
      read_rings(q, later);
      expect_rings(name, q, prior, later, 1, when);
      collect_on = 1;
      $display("%0d: %s: queue %0d Q_CTRL = %0h written, sectors %08h of tag %0h not yet read",
               cycle, name, q, ctrl, unread, j.tag);

      // A doorbell while the queue winds down
      clean_job(q, j.chan, j.die, 0, late, 4, 1);

      // ABORTING until DISABLED
      reads = 0;
      forever begin
        tick(16);
        reg_read(q_reg(q, Q_STATE), v);
        reads++;
        if (v == STATE_DISABLED) break;
        if (v != STATE_ABORTING) begin
          tb_error($sformatf("%s: queue %0d Q_STATE reads %0d at cycle %0d, %0d cycles after the write of Q_CTRL = %0h, expected ABORTING or DISABLED",
                             name, q, v, cycle, cycle - at, ctrl));
          break;
        end
        if (cycle - at > 100_000) $fatal(1, "%s: queue %0d stays ABORTING", name, q);
      end
      $display("%0d: %s: queue %0d Q_STATE %0d after %0d reads, %0d cycles after the write", cycle,
               name, q, v, reads, cycle - at);
      reg_read(q_reg(q, Q_CTRL), v);
      if (v != 0)
        tb_error($sformatf("%s: queue %0d Q_CTRL reads %0h once the queue is DISABLED, expected 0",
                           name, q, v));

      // The entry and the indices
      wait_job(name, j, 200);
      check_aborted(name, j, unread, index);
      reg_read(q_reg(q, Q_SQ_HEAD), v);
      if (v != prior[0])
        tb_error($sformatf("%s: queue %0d SQ_HEAD reads %0d once the queue is DISABLED, it read %0d before the write",
                           name, q, v, prior[0]));
      reg_read(q_reg(q, Q_CQ_TAIL), v);
      if (v != (index + 1) % fw_cq_size[q])
        tb_error($sformatf("%s: queue %0d CQ_TAIL reads %0d once the queue is DISABLED, expected %0d",
                           name, q, v, (index + 1) % fw_cq_size[q]));

      // Nothing more runs
      tick(QUIET_CYCLES);
      reg_read(q_reg(q, Q_STATE), v);
      if (v != STATE_DISABLED)
        tb_error($sformatf("%s: queue %0d Q_STATE reads %0d %0d cycles after DISABLED", name, q, v,
                           QUIET_CYCLES));
      reg_read(q_reg(q, Q_CTRL), v);
      if (v != 0)
        tb_error($sformatf("%s: queue %0d Q_CTRL reads %0h %0d cycles after DISABLED", name, q, v,
                           QUIET_CYCLES));
      expect_not_fetched(name, q, late, prior[0]);
    endtask

    // ACTIVE
    // One 32-sector job, ENABLE cleared after its first data-out step, then ctrl.
    task automatic cut_active(string name, int q, int chan, int die, int unsigned ctrl);
      tb_job j;
      queue_setup(q, 8, 8);
      clean_job(q, chan, die, 0, j, JOB_SECTORS, 1);
      allow(j, ST_ABORTED);
      wait_first_dout(name, j);
      cut_queue(name, q, ctrl, STATE_ACTIVE, j, 0);
    endtask

    // HALTED
    // A 32-sector job is fetched, then the next descriptor read gets an error response.
    task automatic cut_halted(string name, int q, int chan, int die, int unsigned ctrl);
      tb_job j;
      tb_job bad;
      int unsigned v;
      int unsigned at;
      longint unsigned start;
      queue_setup(q, 8, 8);
      clean_job(q, chan, die, 0, j, JOB_SECTORS, 1);
      allow(j, ST_ABORTED);
      start = cycle;
      do begin
        reg_read(q_reg(q, Q_SQ_HEAD), v);
        if (cycle - start > 20_000) $fatal(1, "%s: queue %0d never fetches its first descriptor", name, q);
      end while (v != 1);

      // Fetch error
      bad = make_job(q, chan, (die + 1) % 8, 0, new_row(), 0, 1, 0);
      bad.fetch_error = 1;
      random_segments(bad, 1);
      at = fw_sq_base[q] + 32 * fw_sq_tail[q];
      mem.add_error(at, at + 31, 1, 0);
      submit(bad);
      wait_job(name, bad, 20_000);
      mem.clear_errors();
      if (!bad.done) $fatal(1, "%s: queue %0d: no FETCH_ERROR entry 20000 cycles after the doorbell", name, q);
      reg_read(q_reg(q, Q_STATE), v);
      if (v != STATE_HALTED)
        tb_error($sformatf("%s: stimulus: queue %0d Q_STATE reads %0d after a fetch error, expected %0d (HALTED)",
                           name, q, v, STATE_HALTED));
      reg_write(R_ERR_STATUS, 1 << q);
      reg_write(R_IRQ_STATUS, 1 << (8 + q));

      wait_first_dout(name, j);
      cut_queue(name, q, ctrl, STATE_HALTED, j, 1);
    endtask

    // DISABLED
    // The queue has run one job and been disabled. ABORT with ENABLE must leave it so.
    task automatic abort_disabled(string name, int q, int chan, int die);
      tb_job j;
      tb_job late;
      int unsigned prior[4];
      int unsigned later[4];
      int unsigned v;
      string when;
      when = "right after the write of Q_CTRL = 3";
      queue_setup(q, 8, 8);
      clean_job(q, chan, die, 0, j, 4, 1);
      wait_queue_done(q, 100_000);
      reg_write(q_reg(q, Q_CTRL), 0);
      tick(50);
      reg_read(q_reg(q, Q_STATE), v);
      if (v != STATE_DISABLED)
        tb_error($sformatf("%s: stimulus: queue %0d Q_STATE reads %0d after ENABLE was cleared with no job open",
                           name, q, v));

      stop_collector();
      read_rings(q, prior);
      reg_write(q_reg(q, Q_CTRL), 3);
      reg_read(q_reg(q, Q_STATE), v);
      if (v != STATE_DISABLED)
        tb_error($sformatf("%s: queue %0d Q_STATE reads %0d %s to a DISABLED queue, expected 0 (DISABLED)",
                           name, q, v, when));
      reg_read(q_reg(q, Q_CTRL), v);
      if (v != 0)
        tb_error($sformatf("%s: queue %0d Q_CTRL reads %0h %s to a DISABLED queue, expected 0", name,
                           q, v, when));
      read_rings(q, later);
      expect_rings(name, q, prior, later, 0, when);
      collect_on = 1;

      clean_job(q, chan, die, 0, late, 4, 1);
      tick(QUIET_CYCLES);
      reg_read(q_reg(q, Q_STATE), v);
      if (v != STATE_DISABLED)
        tb_error($sformatf("%s: queue %0d Q_STATE reads %0d %0d cycles after the write of Q_CTRL = 3 to a DISABLED queue",
                           name, q, v, QUIET_CYCLES));
      reg_read(q_reg(q, Q_CTRL), v);
      if (v != 0)
        tb_error($sformatf("%s: queue %0d Q_CTRL reads %0h %0d cycles after the write of Q_CTRL = 3 to a DISABLED queue",
                           name, q, v, QUIET_CYCLES));
      expect_not_fetched(name, q, late, prior[0]);
      $display("%0d: %s: queue %0d stays DISABLED after Q_CTRL = 3", cycle, name, q);
    endtask

    // ABORT WITH ENABLE SET
    task automatic t_abort_enable_set();
      fw_init();
      cut_active("active, ABORT with ENABLE", 2, 0, 1, 3);
      cut_active("active, ABORT alone", 4, 2, 3, 2);
      cut_halted("halted, ABORT with ENABLE", 5, 1, 2, 3);
      cut_halted("halted, ABORT alone", 7, 2, 5, 2);
      abort_disabled("disabled, ABORT with ENABLE", 6, 3, 4);
      wait_done(100_000, "after the cuts");
      $display("cut jobs: ABORTED %0d, OK %0d", ended[ST_ABORTED], ended[ST_OK]);
    endtask

    task automatic run_test(string name);
      case (name)
        "abort_enable_set": t_abort_enable_set();
        default: super.run_test(name);
      endcase
    endtask

  endclass

endpackage
