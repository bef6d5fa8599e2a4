// Mailbox tests of the top level: cuts, caps and isolation between queues.
package ilc_tb_mbx_iso_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;
  import ilc_tb_fw_pkg::*;

  // MAILBOX WINDOW
  localparam int unsigned MBX_WINDOW = 'h8000;
  localparam int unsigned MBX_STRIDE = 'h2000;
  localparam int unsigned MBO_STATUS = 'h000;
  localparam int unsigned MBO_SELECT = 'h004;
  localparam int unsigned MBO_CMD = 'h008;
  localparam int unsigned MBO_ERR = 'h00C;
  localparam int unsigned MBO_TAG = 'h010;
  localparam int unsigned MBO_ADDR = 'h014;
  localparam int unsigned MBO_POS = 'h400;

  localparam int SLOT_FREE = 0;
  localparam int SLOT_FILL = 1;
  localparam int SLOT_READY = 2;
  localparam int SLOT_APPLYING = 3;

  localparam int MODE_MBX_EN = 1 << 18;
  localparam int ERR_MBX_CAP = 16;

  // Cut points of the abort and channel reset cases
  localparam int CUT_WAIT = 0;
  localparam int CUT_FILL = 1;
  localparam int CUT_READY = 2;
  localparam int CUT_APPLYING = 3;

  class tb_tests_mbx_iso extends tb_tests_rcv;

    // The firmware model shares the register master, which serialises the two.
    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
      if (fw_csr == null) fw_csr = csr;
    endfunction

    // SLOT ACCESS
    function automatic int unsigned mb_reg(int m, int unsigned offset);
      return MBX_WINDOW + MBX_STRIDE * m + offset;
    endfunction

    task automatic slot_state(int m, output int state, output int gen);
      int unsigned v;
      reg_read(mb_reg(m, MBO_STATUS), v);
      state = v & 3;
      gen = (v >> 8) & 'hFF;
    endtask

    // Queue, tag and page sector of the sector in a READY or APPLYING slot. queue is -1 when
    // the slot holds no readable sector or moved on during the probe. The select written is the
    // slot's own GEN, which the firmware model writes as well, so the two never disagree.
    task automatic slot_owner(int m, output int state, output int gen, output int queue,
                              output int tag, output int sector);
      int unsigned v;
      int unsigned a;
      int state2;
      int gen2;
      queue = -1;
      tag = -1;
      sector = -1;
      slot_state(m, state, gen);
      if (state < SLOT_READY) return;
      reg_write(mb_reg(m, MBO_SELECT), gen);
      reg_read(mb_reg(m, MBO_TAG), v);
      reg_read(mb_reg(m, MBO_ADDR), a);
      slot_state(m, state2, gen2);
      if (gen2 != gen || state2 < SLOT_READY) return;
      queue = (v >> 24) & 7;
      tag = v & 'hFFFF;
      sector = a & 'h1F;
    endtask

    task automatic set_mbx_cap(int q, int value);
      void'(sb.mbx_cap_written(q, value));
      reg_write(q_reg(q, Q_MBX_CAP), value);
    endtask

    // The firmware model reads every data register of a READY slot before it answers. The
    // test touches a slot only once that is over, so that the two never meet on MB_ERR or
    // MB_POS.
    task automatic wait_fw_read(int q, int seen_before, int m, bit whole_handler = 1,
                                int limit = 200_000);
      longint unsigned start;
      start = cycle;
      while (fw_seen[q] <= seen_before || (whole_handler && (fw_busy[m] || fw_pending[m]))) begin
        tick(16);
        if (cycle - start > limit) $fatal(1, "firmware never read slot %0d of queue %0d", m, q);
      end
    endtask

    // Release by the test. The scoreboard learns the answer first, as from the firmware model.
    task automatic release_slot(int m, int gen, tb_job j, int sector);
      int none[$];
      sb.mbx_answer(j, sector, MBX_RELEASE, none);
      reg_write(mb_reg(m, MBO_CMD), (gen & 'hFF) | (1 << 17));
    endtask

    function automatic tb_job job_of_tag(tb_job list[$], int tag);
      foreach (list[i]) if (list[i].tag == tag) return list[i];
      return null;
    endfunction

    // Wait until a sector of job j sits READY in a slot.
    task automatic wait_ready(tb_job j, output int slot, output int gen, input int limit = 300_000);
      longint unsigned start;
      start = cycle;
      slot = -1;
      while (slot < 0) begin
        for (int m = 0; m < 4 && slot < 0; m++) begin
          int state;
          int g;
          int q;
          int tag;
          int sector;
          slot_owner(m, state, g, q, tag, sector);
          if (state == SLOT_READY && q == j.queue && tag == j.tag) begin
            slot = m;
            gen = g;
          end
        end
        if (slot >= 0) break;
        if (j.done) $fatal(1, "tag %0h ended with status %0d before reaching a READY slot", j.tag,
                           j.status_seen);
        if (cycle - start > limit) $fatal(1, "tag %0h never READY in a mailbox slot", j.tag);
        tick(200);
      end
    endtask

    // An APPLY for a GEN the slot no longer has must be rejected with MB_ERR bit 0.
    task automatic expect_stale_rejected(int m, int old_gen, string what);
      int unsigned v;
      reg_write(mb_reg(m, MBO_ERR), 'h7);
      reg_read(mb_reg(m, MBO_ERR), v);
      if (v[0]) tb_error($sformatf("%s: slot %0d MB_ERR %0h does not clear", what, m, v));
      reg_write(mb_reg(m, MBO_CMD), (old_gen & 'hFF) | (1 << 8) | (1 << 16));
      reg_read(mb_reg(m, MBO_ERR), v);
      if (!v[0])
        tb_error($sformatf("%s: APPLY for old GEN %0d on slot %0d not rejected (MB_ERR %0h)", what,
                           old_gen, m, v));
      reg_write(mb_reg(m, MBO_ERR), 'h7);
    endtask

    // Codeword positions where a read differs from the stored image.
    function automatic void error_positions(tb_job j, int sector, sector_read r, ref int pos[$]);
      nand_page pg;
      int s;
      int p;
      int n;
      pos.delete();
      pg = store.find(j.chan, j.die, j.row);
      s = j.s_bytes();
      p = parity_len(j.t());
      n = 8 * s + 14 * j.t();
      for (int i = 0; i < s + p; i++) begin
        byte unsigned d;
        d = r.raw[i] ^ pg.image[sector][i];
        for (int b = 7; b >= 0; b--) if (d[b]) pos.push_back(n - 1 - (8 * i + 7 - b));
      end
    endfunction

    function automatic bit sector_written(tb_job j, int index);
      for (int o = 0; o < j.s_bytes(); o++)
        if (mem.was_written(j.host_addr(index * j.s_bytes() + o))) return 1;
      return 0;
    endfunction

    // MODES AND JOBS
    // t = 8, three soft reads from row 4, no retry and no Chase, so a failing sector goes to the
    // mailbox right after its centre read.
    function automatic int mbx_mode();
      return make_rcv_mode(0, 0, 0, 0, 0, SOFT_ROW) | MODE_MBX_EN;
    endfunction

    // A job on a fresh page whose sector fail_at fails every step, the others clean.
    function automatic tb_job mbx_job(int q, int chan, int die, int ptype, int first, int count,
                                      int fail_at);
      tb_job j;
      int row;
      row = soft_page(chan, die, fw_mode[q][ptype]);
      planned_sector(chan, die, row, fail_at, fw_mode[q][ptype], ANY_STAGE, 2);
      j = rcv_job(q, chan, die, ptype, row, first, count);
      return j;
    endfunction

    task automatic wait_jobs(tb_job list[$], int limit = 600_000);
      longint unsigned cycles;
      time_jobs(list, cycles, limit);
    endtask

    // CUTS IN THE MAILBOX
    // Queue 3 sectors hold three mailbox slots (four for the wait case) and are never answered,
    // so the victim of queue 1 and the follower of queue 2 share what is left. Queue 0 runs
    // clean traffic on every channel. The victim is on channel 1, the holders on channel 2 and
    // the follower on channel 3.
    localparam int Q_TRAFFIC = 0;
    localparam int Q_VICTIM = 1;
    localparam int Q_FOLLOW = 2;
    localparam int Q_HOLD = 3;
    localparam int CH_VICTIM = 1;
    localparam int CH_HOLD = 2;
    localparam int CH_FOLLOW = 3;

    tb_job holders[$];
    int hold_slot[$];
    int hold_gen[$];
    int free_slot;

    task automatic hold_setup(int count);
      tb_job j;
      int seen;
      seen = fw_seen[Q_HOLD];
      set_mbx_cap(Q_HOLD, count);
      for (int k = 0; k < count; k++) begin
        j = mbx_job(Q_HOLD, CH_HOLD, 4 + k, 0, 3, 1, 3);
        submit(j);
        holders.push_back(j);
      end
      foreach (holders[k]) begin
        int m;
        int g;
        wait_ready(holders[k], m, g);
        hold_slot.push_back(m);
        hold_gen.push_back(g);
      end
      while (fw_seen[Q_HOLD] < seen + count || fw_busy != 0 || fw_pending != 0) tick(16);
      $display("%0d: %0d holder sectors READY in slots %p", cycle, count, hold_slot);
    endtask

    task automatic free_holders();
      foreach (holders[k]) begin
        int state;
        int gen;
        if (hold_slot[k] < 0) continue;
        slot_state(hold_slot[k], state, gen);
        if (state != SLOT_READY || gen != hold_gen[k])
          tb_error($sformatf("holder tag %0h: slot %0d state %0d GEN %0d, held since GEN %0d",
                             holders[k].tag, hold_slot[k], state, gen, hold_gen[k]));
        release_slot(hold_slot[k], hold_gen[k], holders[k], 3);
      end
      wait_jobs(holders);
      foreach (holders[k]) expect_status(holders[k], ST_UNCORRECTABLE, "holder released");
    endtask

    task automatic traffic(bit by_reset, ref tb_job list[$]);
      tb_job j;
      list.delete();
      for (int k = 0; k < 8; k++) begin
        int c;
        c = k % 4;
        clean_job(Q_TRAFFIC, c, k / 4, 0, j, 4 + $urandom_range(12), 2, 1, 1, 3);
        if (by_reset && c == CH_VICTIM) begin
          j.alt_status.push_back(ST_CHANNEL_RESET);
          j.timeout_ok = 1;
        end
        list.push_back(j);
      end
    endtask

    // Firmware-style apply of the true error positions, padded with pairs of one position to
    // 128 entries so that the correction runs as long as it can.
    task automatic manual_apply(tb_job j, int sector, int m, int gen);
      sector_read last;
      int pos[$];
      int pad;
      void'(whole_reads(j, sector, last));
      error_positions(j, sector, last, pos);
      pad = 0;
      while (pos.size() + 2 <= 128) begin
        pos.push_back(pad);
        pos.push_back(pad);
        pad += 3;
      end
      sb.mbx_answer(j, sector, MBX_APPLY, pos);
      reg_write(mb_reg(m, MBO_SELECT), gen);
      foreach (pos[i]) reg_write(mb_reg(m, MBO_POS + 4 * i), pos[i]);
      reg_write(mb_reg(m, MBO_CMD), gen | (pos.size() << 8) | (1 << 16));
    endtask

    // The state read follows the write that cuts, so APPLYING in it means the cut reached the
    // slot while its correction ran.
    task automatic cut(bit by_reset, int m, output int state_seen);
      int unsigned v;
      longint unsigned start;
      if (by_reset) reg_write(R_CHAN_RESET, 1 << CH_VICTIM);
      else reg_write(q_reg(Q_VICTIM, Q_CTRL), 3);
      reg_read(mb_reg(m < 0 ? 0 : m, MBO_STATUS), v);
      state_seen = v & 3;
      start = cycle;
      if (by_reset) begin
        tick(300);
        reg_write(R_CHAN_RESET, 0);
        do begin
          reg_read(R_CHAN_STATUS, v);
          if (cycle - start > 200_000) $fatal(1, "channel %0d die reset pass never ends", CH_VICTIM);
        end while (v[8 + CH_VICTIM]);
      end else begin
        do begin
          tick(16);
          reg_read(q_reg(Q_VICTIM, Q_STATE), v);
          if (cycle - start > 200_000) $fatal(1, "queue %0d stays ABORTING", Q_VICTIM);
        end while (v != 0);
      end
    endtask

    task automatic wait_job(tb_job j, int limit = 600_000);
      tb_job one[$];
      longint unsigned cycles;
      one.push_back(j);
      time_jobs(one, cycles, limit);
    endtask

    task automatic cut_case(int where, bit by_reset);
      tb_job victim;
      tb_job follower;
      tb_job list[$];
      int m;
      int gen;
      int state;
      int seen;
      int nsoft;
      int want;
      int seen_victim;
      int seen_follow;
      string name;
      string cut_name;
      sector_read last;
      name = where == CUT_WAIT ? "wait" : (where == CUT_FILL ? "FILL" :
                                           (where == CUT_READY ? "READY" : "APPLYING"));
      want = by_reset ? ST_CHANNEL_RESET : ST_ABORTED;
      cut_name = by_reset ? "channel reset" : "abort";
      nsoft = mode_soft_reads(fw_mode[Q_VICTIM][0]);
      if (where != CUT_WAIT) set_mbx_cap(Q_VICTIM, 1);

      // Victim: sector 6 fails and goes to the mailbox, sector 7 is clean
      seen_victim = fw_seen[Q_VICTIM];
      seen_follow = fw_seen[Q_FOLLOW];
      victim = mbx_job(Q_VICTIM, CH_VICTIM, 2, 0, 6, 2, 6);
      victim.alt_status.push_back(want);
      victim.timeout_ok = by_reset;
      submit(victim);
      traffic(by_reset, list);

      // Place the cut
      m = free_slot;
      gen = -1;
      case (where)
        CUT_WAIT: begin
          wait_reads(victim, 6, 1 + nsoft);
          tick(6000);
          if (whole_reads(victim, 6, last) != 1 + nsoft)
            tb_error($sformatf("wait: victim has %0d reads with every slot held",
                               whole_reads(victim, 6, last)));
        end
        CUT_FILL: begin
          wait_reads(victim, 6, 1 + nsoft + 1);
          slot_state(m, state, gen);
          if (state != SLOT_FILL)
            tb_error($sformatf("FILL: slot %0d in state %0d during the victim's fill reads", m,
                               state));
          tick(100);
        end
        default: begin
          int g;
          wait_ready(victim, m, g);
          wait_fw_read(Q_VICTIM, seen_victim, m);
          gen = g;
          if (m != free_slot) tb_error($sformatf("%s: victim in slot %0d, the free one was %0d", name, m, free_slot));
          if (where == CUT_APPLYING) manual_apply(victim, 6, m, gen);
        end
      endcase
      $display("%0d: %s in %s, slot %0d GEN %0d", cycle, cut_name, name, m, gen);
      cut(by_reset, m, seen);
      if (where == CUT_APPLYING && seen != SLOT_APPLYING)
        tb_error($sformatf("APPLYING: slot %0d read state %0d right after the cut", m, seen));

      // The victim ends once with the cut status and its failing sector is never written
      wait_job(victim);
      wait_jobs(list);
      expect_status(victim, want, name);
      if (!victim.fail_seen[0]) tb_error($sformatf("%s: victim sector 6 not marked in FAIL", name));
      if (sector_written(victim, 0)) tb_error($sformatf("%s: victim sector 6 written to the host", name));
      foreach (list[i]) if (!by_reset || list[i].chan != CH_VICTIM) expect_status(list[i], ST_OK, name);
      if (where != CUT_WAIT) begin
        slot_state(m, state, seen);
        if (state != SLOT_FREE || seen != gen)
          tb_error($sformatf("%s: slot %0d state %0d GEN %0d after the cut", name, m, state, seen));
        gen = seen;
        expect_stale_rejected(m, gen, {name, " free slot"});
      end else begin
        // Free one holder's slot for the follower
        release_slot(hold_slot[0], hold_gen[0], holders[0], 3);
        wait_job(holders[0]);
        expect_status(holders[0], ST_UNCORRECTABLE, "holder released");
        free_slot = hold_slot[0];
        hold_slot[0] = -1;
        m = free_slot;
        slot_state(m, state, gen);
      end

      // The freed slot goes to the next sector of another queue
      set_mbx_cap(Q_VICTIM, 0);
      set_mbx_cap(Q_FOLLOW, 1);
      follower = mbx_job(Q_FOLLOW, CH_FOLLOW, 1 + where, 0, 0, 1, 0);
      submit(follower);
      begin
        int g;
        wait_ready(follower, m, g);
        wait_fw_read(Q_FOLLOW, seen_follow, m, 0);
        if (m != free_slot || g != ((gen + 1) & 'hFF))
          tb_error($sformatf("%s: follower in slot %0d GEN %0d, expected slot %0d GEN %0d", name, m,
                             g, free_slot, (gen + 1) & 'hFF));
        if (where != CUT_WAIT) expect_stale_rejected(m, gen, {name, " follower"});
      end
      wait_job(follower);
      expect_status(follower, ST_OK, {name, " follower"});
      expect_recovered(follower, 1, {name, " follower"});
      set_mbx_cap(Q_FOLLOW, 0);

      // Aborted queue back on new rings
      if (!by_reset) begin
        stop_collector();
        fw_live[Q_VICTIM] = 0;
        queue_setup(Q_VICTIM, 16, 16);
        collect_on = 1;
      end
    endtask

    task automatic cut_setup(int nhold);
      fw_init();
      standard_table();
      reg_write(R_MBX_TIMEOUT, 'h0400_0000);
      queue_setup(Q_TRAFFIC, 32, 32, 1, 8);
      for (int q = 1; q < 4; q++) begin
        queue_setup(q, 16, 16, 1, 8);
        set_mode(q, 0, mbx_mode());
      end
      set_mode(Q_TRAFFIC, 0, make_mode(0, 0, 0));
      fw_set_policy(Q_VICTIM, FW_NEVER, 0);
      fw_set_policy(Q_HOLD, FW_NEVER, 0);
      fw_set_policy(Q_FOLLOW, FW_LATE, 30_000);
      fw_start();
      hold_setup(nhold);
      free_slot = -1;
      for (int m = 0; m < 4; m++) begin
        bit held;
        held = 0;
        foreach (hold_slot[k]) if (hold_slot[k] == m) held = 1;
        if (!held) free_slot = m;
      end
    endtask

    task automatic t_mbx_abort();
      cut_setup(4);
      set_mbx_cap(Q_HOLD, 3);
      set_mbx_cap(Q_VICTIM, 1);
      for (int where = CUT_WAIT; where <= CUT_APPLYING; where++) cut_case(where, 0);
      free_holders();
      fw_stop();
      wait_done();
    endtask

    task automatic t_mbx_chan_reset();
      cut_setup(3);
      cut_case(CUT_READY, 1);
      cut_case(CUT_APPLYING, 1);
      free_holders();
      fw_stop();
      wait_done();
    endtask

    // A command with neither APPLY nor RELEASE does nothing. The slot stays READY with its GEN,
    // MB_ERR stays clear, and a later APPLY delivers the sector.
    task automatic noop_case();
      tb_job victim;
      int m;
      int gen;
      int state;
      int seen;
      int unsigned v;
      set_mbx_cap(Q_VICTIM, 1);
      seen = fw_seen[Q_VICTIM];
      victim = mbx_job(Q_VICTIM, CH_VICTIM, 5, 0, 6, 2, 6);
      submit(victim);
      wait_ready(victim, m, gen);
      wait_fw_read(Q_VICTIM, seen, m);
      reg_write(mb_reg(m, MBO_ERR), 'h7);
      reg_write(mb_reg(m, MBO_CMD), gen | (5 << 8));
      reg_read(mb_reg(m, MBO_ERR), v);
      if (v != 0)
        tb_error($sformatf("no-op: slot %0d MB_ERR %0h after a command with neither bit", m, v));
      tick(2000);
      slot_state(m, state, seen);
      if (state != SLOT_READY || seen != gen)
        tb_error($sformatf("no-op: slot %0d state %0d GEN %0d, expected READY GEN %0d", m, state,
                           seen, gen));
      if (victim.done) tb_error($sformatf("no-op: tag %0h ended with status %0d", victim.tag,
                                          victim.status_seen));
      $display("%0d: no-op command on slot %0d GEN %0d, the slot stays READY", cycle, m, gen);
      manual_apply(victim, 6, m, gen);
      wait_job(victim);
      expect_status(victim, ST_OK, "apply after a no-op");
      expect_recovered(victim, 'b01, "apply after a no-op");
      set_mbx_cap(Q_VICTIM, 0);
    endtask

    // Channel reset while the victim's slot is in FILL, then the no-op command
    task automatic t_mbx_fill_reset();
      cut_setup(3);
      cut_case(CUT_FILL, 1);
      noop_case();
      free_holders();
      fw_stop();
      wait_done();
    endtask

    // ISOLATION
    // Queue A (0) fills both of its mailbox slots with sectors firmware never answers and keeps
    // six more waiting, all on dies 0 to 3 of channel 0. Queue B (1) runs clean jobs, centre-read
    // recoveries and its own mailbox sectors on the same dies and must keep 90 % of its rate.
    // DIE_RCV_CAP is 2, so queue A sits at its recovery allowance on every one of those dies.
    localparam int Q_A = 0;
    localparam int Q_B = 1;

    task automatic isolation_batch(ref tb_job list[$]);
      tb_job j;
      int row;
      int mode;
      list.delete();
      mode = fw_mode[Q_B][0];
      for (int d = 0; d < 4; d++) begin
        for (int k = 0; k < 2; k++) begin
          clean_job(Q_B, 0, d, 1, j, 8, 1, 0);
          list.push_back(j);
        end
        row = soft_page(0, d, mode);
        planned_sector(0, d, row, 0, mode, STAGE_SOFT, 2);
        planned_sector(0, d, row, 1, mode, ANY_STAGE, 2);
        j = rcv_job(Q_B, 0, d, 0, row, 0, 2);
        expect_plan(j, 0, 0, STAGE_SOFT);
        submit(j, 0);
        list.push_back(j);
      end
      ring(Q_B);
    endtask

    task automatic t_mbx_isolation();
      tb_job quiet[$];
      tb_job busy[$];
      tb_job a_jobs[$];
      tb_job j;
      longint unsigned t_quiet;
      longint unsigned t_busy;
      int a_slot[$];
      int a_gen[$];
      int a_open;
      real pct;
      string verdict;
      fw_init();
      standard_table();
      reg_write(R_MBX_TIMEOUT, 'h0400_0000);
      reg_write(R_DIE_RCV_CAP, 2);
      queue_setup(Q_A, 16, 16, 1, 8);
      queue_setup(Q_B, 32, 32, 1, 16);
      set_mode(Q_A, 0, mbx_mode());
      set_mode(Q_B, 0, mbx_mode());
      set_mode(Q_B, 1, make_mode(0, 0, 0));
      set_mbx_cap(Q_A, 2);
      set_mbx_cap(Q_B, 2);
      fw_set_policy(Q_A, FW_NEVER, 0);
      fw_set_policy(Q_B, FW_TRUE, 0);
      fw_start();

      isolation_batch(quiet);
      time_jobs(quiet, t_quiet);

      // Queue A: two failing sectors on each of dies 0 to 3
      for (int d = 0; d < 4; d++) begin
        int row;
        int mode;
        mode = fw_mode[Q_A][0];
        row = soft_page(0, d, mode);
        planned_sector(0, d, row, 10, mode, ANY_STAGE, 2);
        planned_sector(0, d, row, 11, mode, ANY_STAGE, 2);
        j = rcv_job(Q_A, 0, d, 0, row, 10, 2);
        submit(j, 0);
        a_jobs.push_back(j);
      end
      ring(Q_A);
      foreach (a_jobs[i]) for (int s = 10; s < 12; s++) wait_reads(a_jobs[i], s, 4);
      a_held(a_slot, a_gen);
      while (a_slot.size() < 2 || fw_seen[Q_A] < 2 || fw_busy != 0 || fw_pending != 0) begin
        tick(500);
        a_held(a_slot, a_gen);
      end
      $display("%0d: queue A holds slots %p at GEN %p, every A sector past its soft reads", cycle,
               a_slot, a_gen);

      isolation_batch(busy);
      time_jobs(busy, t_busy);

      // Queue A held its slots through the whole measurement
      begin
        int gen_now[$];
        int slot_now[$];
        bit same;
        a_held(slot_now, gen_now);
        same = slot_now.size() == a_slot.size();
        foreach (slot_now[i]) if (same && (slot_now[i] != a_slot[i] || gen_now[i] != a_gen[i])) same = 0;
        if (!same)
          tb_error($sformatf("isolation: queue A slots %p GEN %p at the end, %p GEN %p at the start",
                             slot_now, gen_now, a_slot, a_gen));
      end
      a_open = 0;
      foreach (a_jobs[i]) a_open += !a_jobs[i].done;
      foreach (busy[i]) expect_status(busy[i], ST_OK, "isolation queue B");
      pct = 100.0 * t_quiet / t_busy;
      $display("isolation: queue B took %0d cycles with A quiet and %0d with A holding the mailbox, %0d A jobs open",
               t_quiet, t_busy, a_open);
      verdict = pct >= 90.0 && a_open == a_jobs.size() ? "MET" : "MISSED";
      $display("TARGET mbx_isolation_rate_pct %0.1f 90 %s", pct, verdict);
      if (pct < 90.0) tb_error($sformatf("isolation: queue B kept %0.1f%% of its rate", pct));
      if (a_open != a_jobs.size()) tb_error("isolation: queue A jobs ended during the measurement");

      // Let queue A go, two sectors at a time
      while (sb.open_jobs_of(Q_A) != 0) begin
        for (int m = 0; m < 4; m++) begin
          int state;
          int gen;
          int q;
          int tag;
          int sector;
          slot_owner(m, state, gen, q, tag, sector);
          if (state == SLOT_READY && q == Q_A && !fw_busy[m] && !fw_pending[m]) begin
            j = job_of_tag(a_jobs, tag);
            if (j == null) $fatal(1, "isolation: slot %0d holds unknown queue A tag %0h", m, tag);
            release_slot(m, gen, j, sector);
          end
        end
        tick(1000);
      end
      foreach (a_jobs[i]) expect_status(a_jobs[i], ST_UNCORRECTABLE, "queue A released");
      fw_stop();
      wait_done();
    endtask

    // Slots READY with a queue A sector, and their GEN.
    task automatic a_held(ref int slots[$], ref int gens[$]);
      slots.delete();
      gens.delete();
      for (int m = 0; m < 4; m++) begin
        int state;
        int gen;
        int q;
        int tag;
        int sector;
        slot_owner(m, state, gen, q, tag, sector);
        if (state == SLOT_READY && q == Q_A) begin
          slots.push_back(m);
          gens.push_back(gen);
        end
      end
    endtask

    // STORM WITH THE MAILBOX
    // The storm of rcv_storm with MBX_EN on queue 0 and firmware answering after 20,000
    // cycles, so the failing channel 0 sectors sit in the mailbox during the measurement.
    task automatic t_storm_mbx();
      tb_job quiet_free[$];
      tb_job quiet_storm[$];
      tb_job storm[$];
      tb_job j;
      longint unsigned t_free;
      longint unsigned t_storm;
      int per_chan;
      int open_storm;
      real pct;
      string verdict;
      if (!$value$plusargs("jobs=%d", per_chan)) per_chan = 8;
      fw_init();
      standard_table();
      queue_setup(0, 32, 32, 1, 16);
      queue_setup(1, 64, 64, 1, 16);
      set_mode(0, 0, make_rcv_mode(0, 1, 0, 4, 1, SOFT_ROW) | MODE_MBX_EN);
      set_mode(1, 0, make_mode(0, 1, 0));
      set_mbx_cap(0, 4);
      fw_set_policy(0, FW_LATE, 20_000);
      fw_start();

      quiet_jobs(per_chan, quiet_free);
      time_jobs(quiet_free, t_free);

      for (int d = 0; d < 8; d++) begin
        int row;
        int mode;
        mode = fw_mode[0][0];
        row = soft_page(0, d, mode);
        for (int s = 0; s < 8; s++) begin
          case ((d + s) % 4)
            0: soft_sector(0, d, row, s, 4, 16, -12, -4);
            1: planned_sector(0, d, row, s, mode, STAGE_SOFT, 4);
            2: planned_sector(0, d, row, s, mode, STAGE_CHASE, 1 + $urandom_range(3));
            default: planned_sector(0, d, row, s, mode, ANY_STAGE, 2);
          endcase
        end
        j = rcv_job(0, 0, d, 0, row, 0, 8);
        submit(j, 0);
        storm.push_back(j);
      end
      ring(0);
      foreach (storm[i]) wait_reads(storm[i], 0, 2);
      quiet_jobs(per_chan, quiet_storm);
      time_jobs(quiet_storm, t_storm);
      open_storm = 0;
      foreach (storm[i]) open_storm += !storm[i].done;
      wait_done(1_500_000);
      foreach (storm[i]) expect_status(storm[i], ST_OK, "storm with the mailbox");
      pct = 100.0 * t_free / t_storm;
      $display("storm with the mailbox: channels 1 to 3 took %0d cycles alone and %0d in the storm (%0d sectors), %0d storm jobs still open at the end, %0d sectors applied",
               t_free, t_storm, sectors_of(quiet_storm), open_storm, fw_applied[0]);
      if (open_storm == 0) tb_error("storm: channel 0 recovery ended before the measured traffic");
      verdict = pct >= 90.0 && open_storm > 0 ? "MET" : "MISSED";
      $display("TARGET rcv_storm_mbx_rate_pct %0.1f 90 %s", pct, verdict);
      if (pct < 90.0) tb_error($sformatf("storm: channels 1 to 3 kept %0.1f%% of their rate", pct));
      fw_stop();
    endtask

    // CAPS
    task automatic expect_cap_error(bit want, string what);
      int unsigned v;
      reg_read(R_ERR_STATUS, v);
      if (v[ERR_MBX_CAP] != want)
        tb_error($sformatf("%s: ERR_STATUS %08h, bit 16 expected %0d", what, v, want));
      if (v[ERR_MBX_CAP]) begin
        reg_write(R_ERR_STATUS, 1 << ERR_MBX_CAP);
        reg_read(R_ERR_STATUS, v);
        if (v[ERR_MBX_CAP]) tb_error($sformatf("%s: ERR_STATUS bit 16 does not clear", what));
      end
    endtask

    task automatic cap_write(int q, int value, int expect_value, bit expect_error);
      set_mbx_cap(q, value);
      reg_expect(q_reg(q, Q_MBX_CAP), expect_value, $sformatf("MBX_CAP of queue %0d after writing %0d", q, value));
      expect_cap_error(expect_error, $sformatf("MBX_CAP %0d to queue %0d", value, q));
    endtask

    // Slots held per queue, READY or APPLYING, from MB_STATUS and MB_TAG.
    task automatic held_per_queue(ref int held[8], output int busy);
      held = '{default: 0};
      busy = 0;
      for (int m = 0; m < 4; m++) begin
        int state;
        int gen;
        int q;
        int tag;
        int sector;
        slot_owner(m, state, gen, q, tag, sector);
        if (state != SLOT_FREE) busy++;
        if (q >= 0) held[q]++;
      end
    endtask

    task automatic check_caps(int cap[8], ref int most[8], input string what);
      int held[8];
      int busy;
      int sum;
      held_per_queue(held, busy);
      sum = 0;
      for (int q = 0; q < 8; q++) begin
        sum += cap[q];
        if (held[q] > most[q]) most[q] = held[q];
        if (held[q] > cap[q])
          tb_error($sformatf("%s: queue %0d holds %0d mailbox slots, cap %0d", what, q, held[q],
                             cap[q]));
      end
    endtask

    task automatic t_mbx_caps();
      tb_job a_jobs[$];
      tb_job b_jobs[$];
      tb_job z;
      tb_job j;
      tb_job released;
      int cap[8];
      int most[8];
      int held[8];
      int busy;
      sector_read last;
      longint unsigned start;
      fw_init();
      standard_table();
      reg_write(R_MBX_TIMEOUT, 'h0400_0000);

      // Register rule: the sum stays at most four
      for (int q = 0; q < 8; q++) reg_expect(q_reg(q, Q_MBX_CAP), 0, "MBX_CAP reset");
      expect_cap_error(0, "reset");
      cap_write(0, 2, 2, 0);
      cap_write(1, 2, 2, 0);
      cap_write(2, 1, 0, 1);
      cap_write(0, 3, 2, 1);
      cap_write(1, 7, 2, 1);
      cap_write(7, 4, 0, 1);
      cap_write(0, 1, 1, 0);
      cap_write(3, 1, 1, 0);
      cap_write(3, 2, 1, 1);
      cap_write(3, 0, 0, 0);
      cap_write(1, 3, 3, 0);
      cap_write(6, 1, 0, 1);

      // Queue 0 (cap 1) and queue 1 (cap 3) with more failing sectors than slots
      for (int q = 0; q < 3; q++) begin
        queue_setup(q, 16, 16, 1, 8);
        set_mode(q, 0, mbx_mode());
      end
      cap = '{1, 3, 0, 0, 0, 0, 0, 0};
      most = '{default: 0};
      for (int k = 0; k < 3; k++) begin
        j = mbx_job(0, 0, k, 0, 5, 1, 5);
        submit(j);
        a_jobs.push_back(j);
      end
      for (int k = 0; k < 5; k++) begin
        j = mbx_job(1, 1, k, 0, 9, 1, 9);
        submit(j);
        b_jobs.push_back(j);
      end

      // Cap 0: the sector ends UNCORRECTABLE without fill reads
      z = mbx_job(2, 2, 0, 0, 1, 1, 1);
      submit(z);

      start = cycle;
      do begin
        tick(400);
        check_caps(cap, most, "filling");
        if (cycle - start > 400_000) $fatal(1, "caps: slots never all held (%p)", most);
      end while (most[0] < 1 || most[1] < 3);
      held_per_queue(held, busy);
      $display("%0d: queue 0 holds %0d slots, queue 1 holds %0d", cycle, held[0], held[1]);

      // A lower cap leaves held slots alone and holds back later grants
      cap_write(1, 2, 2, 0);
      cap[1] = 2;
      held_per_queue(held, busy);
      if (held[1] != 3) tb_error($sformatf("caps: queue 1 holds %0d slots after its cap went to 2", held[1]));
      begin
        int m;
        int gen;
        int g2;
        int state;
        int q;
        int tag;
        int sector;
        m = -1;
        for (int s = 0; s < 4 && m < 0; s++) begin
          slot_owner(s, state, gen, q, tag, sector);
          if (q == 1) m = s;
        end
        released = job_of_tag(b_jobs, tag);
        if (m < 0 || released == null) $fatal(1, "caps: no queue 1 sector found in a slot");
        release_slot(m, gen, released, sector);
        tick(20_000);
        slot_state(m, state, g2);
        if (state != SLOT_FREE || g2 != gen)
          tb_error($sformatf("caps: slot %0d state %0d GEN %0d with every queue at its cap (GEN was %0d)",
                             m, state, g2, gen));
        cap_write(0, 2, 2, 0);
        cap[0] = 2;
        start = cycle;
        do begin
          tick(400);
          held_per_queue(held, busy);
          if (cycle - start > 200_000) $fatal(1, "caps: queue 0 never took the freed slot");
        end while (held[0] < 2);
        check_caps(cap, most, "after the cap change");
      end

      // Firmware answers, the caps still hold while the slots turn over
      fw_set_policy(0, FW_TRUE, 0);
      fw_set_policy(1, FW_TRUE, 0);
      fw_set_policy(2, FW_TRUE, 0);
      fw_start();
      wait_done();
      fw_stop();
      foreach (a_jobs[i]) expect_status(a_jobs[i], ST_OK, "caps queue 0");
      foreach (b_jobs[i])
        expect_status(b_jobs[i], b_jobs[i] == released ? ST_UNCORRECTABLE : ST_OK, "caps queue 1");
      expect_status(z, ST_UNCORRECTABLE, "cap 0");
      if (whole_reads(z, 1, last) != 4)
        tb_error($sformatf("cap 0: sector read %0d times, expected 4", whole_reads(z, 1, last)));
      if (fw_seen[2] != 0) tb_error($sformatf("cap 0: firmware saw %0d queue 2 sectors", fw_seen[2]));
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "mbx_abort": t_mbx_abort();
        "mbx_chan_reset": t_mbx_chan_reset();
        "mbx_fill_reset": t_mbx_fill_reset();
        "mbx_isolation": t_mbx_isolation();
        "mbx_caps": t_mbx_caps();
        "rcv_storm_mbx": t_storm_mbx();
        default: super.run_test(name);
      endcase
    endtask

  endclass

endpackage
