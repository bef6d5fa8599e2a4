// Mailbox tests of the top level: apply, release, timeout, generations and reset.
package ilc_tb_mbx_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;
  import ilc_tb_fw_pkg::*;
  import ilc_tb_park_pkg::*;

  localparam int MBX_EN = 1 << 18;

  class tb_tests_mbx extends tb_tests_rcv;
    byte unsigned plan_reads[RCV_MAX_READS * MAX_L];
    int plan_rows[RCV_MAX_READS];
    int plan_apply[MBX_POS_MAX];
    int plan_positions[78];
    int plan_lrb[6];
    int write_latency = -1;      // cycles from valid to the later handshake, idle port

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
      if (fw_csr == null) fw_csr = csr;
    endfunction

    // SETUP
    function automatic int mbx_mode(int sect_1k, int tsel, int soft5, int chase_l, int retries);
      return make_rcv_mode(sect_1k, tsel, soft5, chase_l, retries, SOFT_ROW) | MBX_EN;
    endfunction

    task automatic mbx_init(int queues, int cap = 1);
      fw_init();
      standard_table();
      for (int q = 0; q < queues; q++) begin
        queue_setup(q, 16, 16, 1, 8);
        fw_set_cap(q, cap);
        fw_set_policy(q, FW_TRUE, 0);
      end
    endtask

    // nerr errors in the centre read and its fill, weak_bits of them right in the other soft
    // reads.
    function automatic void mbx_sector(int chan, int die, int row, int sector, int mode, int nerr,
                                       int weak_bits);
      soft_sector(chan, die, row, sector, nerr - weak_bits, weak_bits, 5,
                  soft_level(mode_soft_reads(mode) - 1) - 5);
    endfunction

    // PLAN
    // Reads of a sector through the NAND model at every row the flow uses, fill included.
    function automatic int plan_reads_of(tb_job j, int sector);
      nand_page pg;
      byte unsigned stored[MAX_L];
      byte unsigned raw[MAX_L];
      int rows[$];
      pg = store.find(j.chan, j.die, j.row);
      rows.push_back(0);
      for (int r = 1; r <= mode_retries(j.mode); r++) rows.push_back(r);
      for (int pass = 0; pass < 2; pass++)
        for (int i = 0; i < mode_soft_reads(j.mode); i++)
          rows.push_back((mode_soft_base(j.mode) + i) % 16);
      for (int b = 0; b < pg.len; b++) stored[b] = pg.image[sector][b];
      foreach (rows[r]) begin
        int unsigned ofs;
        ofs = retry_rows[j.ptype][rows[r]];
        ilc_m_nand_read(j.chan, j.die, j.row, sector, pg.len, stored, ofs[7:0], ofs[15:8],
                        ofs[23:16], ofs[31:24], 2000 + r, raw);
        for (int b = 0; b < pg.len; b++) plan_reads[r * pg.len + b] = raw[b];
      end
      return rows.size();
    endfunction

    // Error positions of the planned fill centre read.
    function automatic void plan_errors(tb_job j, int sector, ref int errors[$]);
      nand_page pg;
      int nreads;
      int n;
      int base;
      pg = store.find(j.chan, j.die, j.row);
      nreads = plan_reads_of(j, sector);
      n = 8 * (j.s_bytes() + parity_len(j.t()));
      base = (nreads - 1) * pg.len;
      errors.delete();
      for (int b = 0; b < j.s_bytes() + parity_len(j.t()); b++) begin
        byte unsigned diff;
        diff = plan_reads[base + b] ^ pg.image[sector][b];
        for (int k = 0; k < 8; k++) if (diff[k]) errors.push_back(n - 1 - 8 * b - (7 - k));
      end
    endfunction

    // The model's outcome for a planned sector and answer must be the one the test wants.
    function automatic void expect_mbx_plan(tb_job j, int sector, int answer, int positions[$],
                                            int want_result, int want_stage, int mbx_cap = 1);
      byte unsigned host[1024];
      longint unsigned w0;
      longint unsigned w1;
      int nreads;
      int needed;
      int stage;
      int source;
      int bits;
      int meta_status;
      int result;
      nreads = plan_reads_of(j, sector);
      foreach (positions[k]) if (k < MBX_POS_MAX) plan_apply[k] = positions[k];
      result = ilc_m_rcv_sector_mbx(j.mode, chase_share, mbx_cap, answer, positions.size(),
                                    plan_apply, j.row, sector, nreads, plan_reads, plan_rows, needed,
                                    stage, source, host, w0, w1, bits, meta_status, plan_positions,
                                    plan_lrb);
      if (result != want_result || stage != want_stage) begin
        stimulus_errors++;
        tb_error($sformatf("stimulus: chan %0d die %0d row %06h sector %0d mode %05h answer %0d gives result %0d stage %0d, planned %0d stage %0d",
                           j.chan, j.die, j.row, sector, j.mode, answer, result, stage,
                           want_result, want_stage));
      end
    endfunction

    // A sector whose true errors, more than t + L, the firmware must supply.
    function automatic void plan_beyond(tb_job j, int sector);
      int errors[$];
      plan_errors(j, sector, errors);
      if (errors.size() <= j.t() + mode_chase_l(j.mode) || errors.size() > MBX_POS_MAX) begin
        stimulus_errors++;
        tb_error($sformatf("stimulus: tag %0h sector %0d has %0d errors, wanted %0d to 128",
                           j.tag, sector, errors.size(), j.t() + mode_chase_l(j.mode) + 1));
      end
      expect_mbx_plan(j, sector, MBX_RELEASE, errors, 1, STAGE_MBX);
      expect_mbx_plan(j, sector, MBX_APPLY, errors, 0, STAGE_MBX);
    endfunction

    function automatic void expect_bits(tb_job j, int bits, int max_bits, string what);
      int unsigned e[8];
      if (!find_entry(j, e)) return;
      if ((e[4] & 'hFFFF) != bits || ((e[4] >> 16) & 'hFF) != max_bits)
        tb_error($sformatf("%s: tag %0h BITS %0d MAX_BITS %0d, expected %0d and %0d", what, j.tag,
                           e[4] & 'hFFFF, (e[4] >> 16) & 'hFF, bits, max_bits));
    endfunction

    function automatic void expect_count(string what, int got, int want);
      if (got != want) tb_error($sformatf("%s: %0d, expected %0d", what, got, want));
    endfunction

    task automatic expect_slots_free(string what);
      for (int m = 0; m < 4; m++) begin
        int unsigned v;
        reg_read(mb_reg(m, MB_STATUS), v);
        if ((v & 3) != MB_FREE) tb_error($sformatf("%s: slot %0d MB_STATUS %08h", what, m, v));
      end
    endtask

    function automatic void report();
      $display("mailbox: seen %p applied %p released %p rejected %p; near the timeout %0d",
               fw_seen, fw_applied, fw_released, fw_rejected, fw_ambiguous);
      $display("flips: decoder at most %0d, Chase at most %0d, mailbox at most %0d; timeouts %0d",
               sb.rcv_max_decoder_flips, sb.rcv_max_chase_flips, sb.rcv_max_mbx_flips,
               sb.rcv_mbx_timeouts);
    endfunction

    // ACCEPT
    // Four modes, each with two sectors past t + L errors in a job of four. Caps of one make
    // the second sector of a job wait for the slot of the first.
    task automatic t_accept();
      tb_job list[$];
      int sectors[4][2] = '{'{1, 2}, '{0, 3}, '{2, 3}, '{0, 1}};
      mbx_init(4);
      set_mode(0, 0, mbx_mode(0, 0, 0, 2, 1));
      set_mode(1, 0, mbx_mode(1, 2, 1, 0, 0));
      set_mode(2, 0, mbx_mode(0, 3, 0, 6, 2));
      set_mode(3, 0, mbx_mode(1, 5, 1, 3, 0));
      fw_start();
      for (int q = 0; q < 4; q++) begin
        tb_job j;
        int mode;
        int row;
        int limit;
        mode = fw_mode[q][0];
        limit = mode_t_value(mode) + mode_chase_l(mode);
        row = soft_page(q, q, mode);
        mbx_sector(q, q, row, sectors[q][0], mode, limit + 1, 2);
        mbx_sector(q, q, row, sectors[q][1], mode, limit + 30 > 120 ? 120 : limit + 30, 0);
        j = rcv_job(q, q, q, 0, row, 0, 4, 2);
        for (int i = 0; i < 2; i++) plan_beyond(j, sectors[q][i]);
        submit(j);
        list.push_back(j);
      end
      wait_done(3_000_000);
      fw_stop();
      foreach (list[i]) begin
        expect_status(list[i], ST_OK, "accept");
        expect_recovered(list[i], (1 << sectors[i][0]) | (1 << sectors[i][1]), "accept");
        expect_count($sformatf("accept: queue %0d applies", i), fw_applied[i], 2);
      end
      expect_slots_free("accept");
      report();
    endtask

    // WRONG ANSWERS
    // Queue 0 sends positions that are not all errors, queue 1 a release, queue 2 an apply of
    // COUNT 0, queue 3 two lists that must be refused before its true list. Queue 4 has cap 0
    // and queue 5 a mode without MBX_EN, so neither reaches firmware.
    task automatic t_wrong();
      tb_job list[$];
      mbx_init(4);
      queue_setup(4, 16, 16, 1, 8);
      queue_setup(5, 16, 16, 1, 8);
      for (int q = 0; q < 5; q++) set_mode(q, 0, mbx_mode(0, 1, 0, 1, 0));
      set_mode(5, 0, make_rcv_mode(0, 1, 0, 1, 0, SOFT_ROW));
      fw_set_policy(0, FW_WRONG, 0);
      fw_set_policy(1, FW_RELEASE, 0);
      fw_set_policy(2, FW_RELEASE, 0);
      fw_zero_count[2] = 1;
      fw_bad_lists[3] = 1;
      fw_start();
      for (int q = 0; q < 6; q++) begin
        tb_job j;
        int row;
        int errors[$];
        row = soft_page(q % 4, 4 + q / 4, fw_mode[q][0]);
        mbx_sector(q % 4, 4 + q / 4, row, 1, fw_mode[q][0], 30, 1);
        j = rcv_job(q, q % 4, 4 + q / 4, 0, row, 0, 3);
        plan_errors(j, 1, errors);
        if (q < 4) plan_beyond(j, 1);
        else expect_mbx_plan(j, 1, MBX_APPLY, errors, 1, q == 4 ? STAGE_MBX : STAGE_CHASE, 0);
        submit(j);
        list.push_back(j);
      end
      wait_done(3_000_000);
      fw_stop();
      foreach (list[i]) begin
        expect_status(list[i], i == 3 ? ST_OK : ST_UNCORRECTABLE, $sformatf("wrong, queue %0d", i));
        expect_recovered(list[i], i == 3 ? 'b010 : 0, $sformatf("wrong, queue %0d", i));
      end
      expect_count("wrong positions applied", fw_applied[0], 1);
      expect_count("released", fw_released[1], 1);
      expect_count("COUNT 0 taken", fw_released[2], 1);
      expect_count("refused lists", fw_rejected[3], 2);
      expect_count("true list after refusals", fw_applied[3], 1);
      expect_count("cap 0 seen by firmware", fw_seen[4], 0);
      expect_count("no MBX_EN seen by firmware", fw_seen[5], 0);
      expect_slots_free("wrong");
      report();
    endtask

    // TIMEOUT
    // Queue 0 never answers, queue 1 answers after 10,000 cycles and queue 2 after 60,000,
    // against an MBX_TIMEOUT of 40,000. The jobs end before queue 2's last answer, so the
    // counts are read after fw_stop has waited for it.
    task automatic t_timeout();
      tb_job list[$];
      mbx_init(3);
      fw_set_timeout(40_000);
      for (int q = 0; q < 3; q++) set_mode(q, 0, mbx_mode(1, 0, 0, 0, 1));
      fw_set_policy(0, FW_NEVER, 0);
      fw_set_policy(1, FW_LATE, 10_000);
      fw_set_policy(2, FW_LATE, 60_000);
      fw_start();
      for (int q = 0; q < 3; q++) begin
        tb_job j;
        int row;
        row = soft_page(q, 2, fw_mode[q][0]);
        mbx_sector(q, 2, row, 3, fw_mode[q][0], 20, 2);
        mbx_sector(q, 2, row, 5, fw_mode[q][0], 12, 0);
        j = rcv_job(q, q, 2, 0, row, 3, 3);
        plan_beyond(j, 3);
        plan_beyond(j, 5);
        submit(j);
        list.push_back(j);
      end
      wait_done(3_000_000);
      fw_stop();
      expect_status(list[0], ST_MBX_TIMEOUT, "never");
      expect_recovered(list[0], 0, "never");
      expect_status(list[1], ST_OK, "late");
      expect_recovered(list[1], 'b101, "late");
      expect_status(list[2], ST_MBX_TIMEOUT, "too late");
      expect_count("never: timeouts", fw_timeouts[0], 2);
      expect_count("late: applies", fw_applied[1], 2);
      expect_count("too late: refused", fw_rejected[2], 2);
      expect_slots_free("timeout");
      report();
    endtask

    // TIE WITH THE TIMEOUT
    // The register port is held while a write is placed on an exact cycle. The first write
    // measures the cycles from valid to the later handshake.
    task automatic timed_write(int unsigned addr, int unsigned data, longint unsigned target,
                               output longint unsigned handshake, input bit calibrate = 0);
      longint unsigned start;
      bit aw_done;
      bit w_done;
      while (csr.write_busy) tick();
      csr.write_busy = 1;
      while (csr.read_busy) tick();
      csr.read_busy = 1;
      tick(4);
      if (!calibrate) begin
        if (write_latency < 0) $fatal(1, "timed write before calibration");
        if (cycle + write_latency > target) $fatal(1, "timed write: cycle %0d already passed", target);
        while (cycle + write_latency < target) tick();
      end
      start = cycle;
      vif.awvalid <= 1;
      vif.awaddr <= 16'(addr);
      vif.wvalid <= 1;
      vif.wdata <= data;
      vif.wstrb <= 4'hF;
      vif.bready <= 1;
      aw_done = 0;
      w_done = 0;
      do begin
        @(posedge vif.clk);
        if (!aw_done && vif.awready === 1'b1) begin
          aw_done = 1;
          vif.awvalid <= 0;
          handshake = cycle;
        end
        if (!w_done && vif.wready === 1'b1) begin
          w_done = 1;
          vif.wvalid <= 0;
          handshake = cycle;
        end
        if (cycle - start > 1000) $fatal(1, "timed write to %04h never accepted", addr);
      end while (!(aw_done && w_done));
      while (vif.bvalid !== 1'b1) begin
        @(posedge vif.clk);
        if (cycle - start > 1000) $fatal(1, "timed write to %04h never answered", addr);
      end
      vif.bready <= 0;
      if (calibrate) write_latency = int'(handshake - start);
      csr.read_busy = 0;
      csr.write_busy = 0;
    endtask

    // One sector per case, the APPLY placed so that it reaches the slot one cycle before the
    // timeout, in it, and one cycle after.
    task automatic t_tie();
      int period;
      mbx_init(1);
      period = 20_000;
      fw_set_timeout(period);
      set_mode(0, 0, mbx_mode(0, 0, 0, 0, 0));
      reg_write(R_IRQ_MASK, IRQ_MBX_BITS);
      sb.irq_mbx_mask = 4'hF;
      for (int offset = -1; offset <= 1; offset++) begin
        tb_job j;
        slot_view v;
        int row;
        int unsigned status;
        longint unsigned ready;
        longint unsigned target;
        longint unsigned handshake;
        bit ok;
        int errors[$];
        string what;
        what = $sformatf("tie %0d", offset);
        row = soft_page(1, 6, fw_mode[0][0]);
        mbx_sector(1, 6, row, 0, fw_mode[0][0], 15, 0);
        j = rcv_job(0, 1, 6, 0, row, 0, 1);
        plan_beyond(j, 0);
        submit(j);

        // R: first cycle of o_irq high, every other bit masked
        do begin
          @(posedge vif.clk);
          if (j.done) $fatal(1, "%s: job ended before its slot was ready", what);
        end while (vif.irq !== 1'b1);
        ready = cycle;
        reg_read(R_IRQ_STATUS, status);
        v = new;
        v.m = -1;
        for (int m = 0; m < 4; m++) if (status[16 + m]) v.m = m;
        if (v.m < 0) $fatal(1, "%s: o_irq high with IRQ_STATUS %08h", what, status);
        reg_read(mb_reg(v.m, MB_STATUS), status);
        v.gen = (status >> 8) & 'hFF;
        reg_write(mb_reg(v.m, MB_SELECT), v.gen);
        fw_read_slot(v, ok);
        if (!ok) $fatal(1, "%s: slot contents could not be checked", what);
        for (int i = 0; i < v.errors.size(); i++) reg_write(mb_reg(v.m, MB_POS + 4 * i), v.errors[i]);
        if (offset == -1) timed_write(mb_reg(v.m, MB_SELECT), v.gen, 0, handshake, 1);

        // The command reaches the slot in handshake + 1, the timeout falls in R + T - 2
        target = longint'(ready) + period - 3 + offset;
        errors = v.errors;
        sb.mbx_answer(j, 0, offset < 0 ? MBX_APPLY : MBX_TIMEOUT, errors);
        timed_write(mb_reg(v.m, MB_CMD), v.gen | (v.errors.size() << 8) | CMD_APPLY, target,
                    handshake);
        if (handshake != target)
          tb_error($sformatf("%s: command handshake in cycle %0d, placed for %0d (R %0d)", what,
                             handshake, target, ready));
        begin
          int unsigned err;
          reg_read(mb_reg(v.m, MB_ERR), err);
          if (err != (offset < 0 ? 0 : 1))
            tb_error($sformatf("%s: MB_ERR %0h after an APPLY reaching the slot %0d cycles from the timeout",
                               what, err, offset));
          if (err != 0) reg_write(mb_reg(v.m, MB_ERR), err);
        end
        wait_done(400_000, what);
        expect_status(j, offset < 0 ? ST_OK : ST_MBX_TIMEOUT, what);
        reg_read(R_IRQ_STATUS, status);
        if (!status[16 + v.m])
          tb_error($sformatf("%s: ready bit cleared without firmware (IRQ_STATUS %08h)", what, status));
        reg_write(R_IRQ_STATUS, 1 << (16 + v.m));
        expect_slots_free(what);
      end
      reg_write(R_IRQ_MASK, 'h00FF);
      sb.irq_mbx_mask = 0;
      report();
    endtask

    // GENERATIONS
    // Two sectors of queue 0 in turn take slot 0. The second firmware pass first reads with the
    // first sector's GEN and applies with it, and both must be refused.
    task automatic t_gen();
      tb_job j;
      int row;
      int slot;
      int gen;
      int unsigned v;
      mbx_init(1);
      set_mode(0, 0, mbx_mode(0, 2, 1, 2, 1));
      fw_start();
      for (int pass = 0; pass < 2; pass++) begin
        fw_set_policy(0, pass == 0 ? FW_TRUE : FW_STALE, 0);
        row = soft_page(2, 1, fw_mode[0][0]);
        mbx_sector(2, 1, row, 7, fw_mode[0][0], 40, 3);
        j = rcv_job(0, 2, 1, 0, row, 6, 2);
        plan_beyond(j, 7);
        submit(j);
        wait_done(1_500_000);
        expect_status(j, ST_OK, $sformatf("generation pass %0d", pass));
        expect_recovered(j, 'b10, $sformatf("generation pass %0d", pass));
        if (pass == 0) begin
          slot = fw_last_slot[0];
          gen = fw_last_gen[slot];
          if (slot != 0) tb_error($sformatf("generation: first sector in slot %0d", slot));
        end else begin
          if (fw_last_slot[0] != slot || fw_last_gen[slot] != ((gen + 1) & 'hFF))
            tb_error($sformatf("generation: second sector in slot %0d GEN %0d, expected slot %0d GEN %0d",
                               fw_last_slot[0], fw_last_gen[fw_last_slot[0]], slot, gen + 1));
        end
      end
      fw_stop();
      expect_count("generation: stale commands refused", fw_rejected[0], 1);
      expect_count("generation: applies", fw_applied[0], 2);

      // The slot is FREE, so its own last GEN is refused as well
      gen = fw_last_gen[slot];
      reg_write(mb_reg(slot, MB_CMD), gen | (1 << 8) | CMD_APPLY);
      reg_expect(mb_reg(slot, MB_ERR), 1, "APPLY to a FREE slot");
      reg_write(mb_reg(slot, MB_ERR), 1);
      reg_write(mb_reg(slot, MB_SELECT), gen);
      reg_expect(mb_reg(slot, MB_TAG), 0, "MB_TAG of a FREE slot");
      reg_expect(mb_reg(slot, MB_ERR), 2, "data read of a FREE slot");
      reg_write(mb_reg(slot, MB_ERR), 2);
      reg_read(mb_reg(slot, MB_STATUS), v);
      if (v != (gen << 8)) tb_error($sformatf("generation: MB_STATUS %08h at the end", v));
      report();
    endtask

    // REGISTERS IN THE FIRST CYCLE AFTER RESET
    task automatic t_regs_reset();
      tb_job j;
      int row;
      int unsigned value;
      logic [31:0] data;
      logic [31:0] other;
      mbx_init(2);
      set_mode(1, 0, mbx_mode(0, 0, 0, 0, 0));
      fw_set_policy(1, FW_NEVER, 0);
      fw_start();
      row = soft_page(3, 3, fw_mode[1][0]);
      mbx_sector(3, 3, row, 2, fw_mode[1][0], 12, 0);
      j = rcv_job(1, 3, 3, 0, row, 2, 1);
      plan_beyond(j, 2);
      submit(j);
      while (fw_seen[1] == 0) tick(16);
      fw_stop();
      reg_read(mb_reg(fw_last_slot[1], MB_STATUS), value);
      if ((value & 3) != MB_READY) tb_error($sformatf("reset: slot MB_STATUS %08h before reset", value));

      // A READY slot and a mailbox mask bit, then a read and a write in the first cycle
      reg_write(R_IRQ_MASK, 'h4_00FF);
      stop_collector();
      block_reset();
      fork
        csr.read(16'(mb_reg(fw_last_slot[1], MB_STATUS)), data);
        csr.write(R_IRQ_MASK, 32'hFFFF_FFFF);
      join
      if (data != 0) tb_error($sformatf("reset: MB_STATUS reads %08h in the first cycle", data));
      reg_expect(R_IRQ_MASK, 'hF_FFFF, "IRQ_MASK written in the first cycle");
      reg_write(R_IRQ_MASK, 0);
      reg_expect(R_IRQ_STATUS, 0, "IRQ_STATUS after reset");
      reg_expect(R_MBX_TIMEOUT, 'h0010_0000, "MBX_TIMEOUT reset");
      reg_expect(R_ERR_STATUS, 0, "ERR_STATUS reset");
      for (int q = 0; q < 8; q++) reg_expect(q_reg(q, Q_MBX_CAP), 0, "MBX_CAP reset");
      for (int m = 0; m < 4; m++) begin
        reg_expect(mb_reg(m, MB_STATUS), 0, "MB_STATUS reset");
        reg_expect(mb_reg(m, MB_SELECT), 0, "MB_SELECT reset");
        reg_expect(mb_reg(m, MB_ERR), 0, "MB_ERR reset");
      end

      // Mailbox write and IRQ_STATUS read in the first cycle
      block_reset();
      fork
        csr.write(16'(mb_reg(3, MB_SELECT)), 32'h0000_00A5);
        csr.read(R_IRQ_STATUS, data);
      join
      if (data != 0) tb_error($sformatf("reset: IRQ_STATUS reads %08h in the first cycle", data));
      reg_expect(mb_reg(3, MB_SELECT), 'hA5, "MB_SELECT written in the first cycle");
      reg_write(mb_reg(3, MB_SELECT), 'h5A, 4'h7);
      reg_expect(mb_reg(3, MB_SELECT), 'hA5, "MB_SELECT after a partial write");
      reg_expect(mb_reg(2, MB_SELECT), 0, "MB_SELECT of another slot");

      // A data read and a command to FREE slots in the first cycle, both flagged
      block_reset();
      fork
        csr.read(16'(mb_reg(1, MB_SYND)), data);
        csr.write(16'(mb_reg(2, MB_CMD)), 32'h0001_0100);
      join
      csr.read(16'(mb_reg(0, MB_LOC)), other);
      if (data != 0 || other != 0)
        tb_error($sformatf("reset: data reads of FREE slots give %08h and %08h", data, other));
      reg_expect(mb_reg(1, MB_ERR), 2, "data read of a FREE slot in the first cycle");
      reg_expect(mb_reg(2, MB_ERR), 1, "command to a FREE slot in the first cycle");
      reg_expect(mb_reg(0, MB_ERR), 2, "data read of a FREE slot");
      reg_write(mb_reg(1, MB_ERR), 'h7);
      reg_expect(mb_reg(1, MB_ERR), 0, "MB_ERR after W1C");

      // Caps start from zero again and keep the sum rule
      fw_set_cap(0, 2);
      fw_set_cap(1, 2);
      fw_set_cap(2, 1);
      fw_set_cap(1, 1);
      fw_set_cap(2, 1);
      report();
    endtask

    // CHASE FIRST
    // Four weak errors are the least reliable positions, but t + 3 stuck ones remain, so every
    // Chase pattern fails before firmware supplies all of them.
    task automatic t_chase_then_fw();
      tb_job j;
      int row;
      int errors[$];
      int t;
      mbx_init(1);
      set_mode(0, 0, mbx_mode(0, 1, 1, 4, 1));
      set_mode(0, 1, make_rcv_mode(0, 1, 1, 4, 1, SOFT_ROW));
      t = mode_t_value(fw_mode[0][0]);
      fw_start();
      row = soft_page(0, 7, fw_mode[0][0]);
      mbx_sector(0, 7, row, 4, fw_mode[0][0], t + 7, 4);
      j = rcv_job(0, 0, 7, 1, row, 4, 1);
      plan_errors(j, 4, errors);
      expect_mbx_plan(j, 4, MBX_APPLY, errors, 1, STAGE_CHASE);
      j = rcv_job(0, 0, 7, 0, row, 4, 1);
      plan_beyond(j, 4);
      submit(j);
      wait_done(1_500_000);
      fw_stop();
      expect_status(j, ST_OK, "Chase then firmware");
      expect_recovered(j, 1, "Chase then firmware");
      expect_bits(j, t + 7, t + 7, "Chase then firmware");
      expect_count("Chase then firmware: applies", fw_applied[0], 1);
      report();
    endtask

    // Cycle of a job's first data-out since it was submitted, or 0 when it has none
    function automatic longint unsigned first_data_out(tb_job j);
      sector_read found[$];
      longint unsigned first;
      first = 0;
      for (int s = j.first; s < j.first + j.count; s++) begin
        store.reads_of(j.chan, j.die, j.row, s, j.submit_cycle, found);
        foreach (found[i])
          if (first == 0 || found[i].first_cycle < first) first = found[i].first_cycle;
      end
      return first;
    endfunction

    // EIGHT SECTORS OF ONE DIE IN RECOVERY
    // With firmware stopped, eight failing sectors of queue 0 on die 0.0 fill the four mailbox
    // slots and wait for them, so queue 0 holds DIE_RCV_CAP = 8 sectors in recovery there. A
    // later queue 0 job on that die must get no data-out until firmware answers. With
    // +other_queue a queue 1 job on the same die must go ahead meanwhile.
    task automatic t_rcv_cap8();
      tb_job held;
      tb_job next;
      tb_job other;
      bit with_other;
      sector_read last;
      longint unsigned start;
      longint unsigned released;
      int mode;
      int row;
      int nsoft;
      int ready;
      int reads;
      with_other = $test$plusargs("other_queue");
      mbx_init(1, 4);
      queue_setup(1, 16, 16, 1, 8);
      reg_write(R_DIE_RCV_CAP, 8);
      set_mode(0, 0, mbx_mode(0, 0, 0, 0, 0));
      set_mode(1, 0, make_mode(0, 0, 0));
      mode = fw_mode[0][0];
      nsoft = mode_soft_reads(mode);

      // Eight sectors past t, two of their errors right in the soft reads before the centre
      row = soft_page(0, 0, mode);
      for (int s = 0; s < 8; s++) mbx_sector(0, 0, row, s, mode, 12 + 3 * s, 2);
      held = rcv_job(0, 0, 0, 0, row, 0, 8, 2);
      for (int s = 0; s < 8; s++) plan_beyond(held, s);
      submit(held);

      // Four sectors READY and four waiting for a slot, and no read after that
      for (int s = 0; s < 8; s++) wait_reads(held, s, 1 + nsoft, 400_000);
      start = cycle;
      do begin
        ready = 0;
        for (int m = 0; m < 4; m++) begin
          int unsigned v;
          reg_read(mb_reg(m, MB_STATUS), v);
          if ((v & 3) == MB_READY) ready++;
        end
        if (ready < 4) tick(500);
        if (cycle - start > 200_000) begin
          tb_error($sformatf("rcv_cap8: %0d mailbox slots READY after 200,000 cycles", ready));
          break;
        end
      end while (ready < 4);
      tick(5_000);
      reads = 0;
      for (int s = 0; s < 8; s++) reads += whole_reads(held, s, last);
      expect_count("rcv_cap8: whole reads of the eight sectors", reads, 8 * (1 + nsoft) + 4 * nsoft);

      // Queue 0's next job on the die parks, and queue 1's goes ahead within the bound
      clean_job(0, 0, 0, 0, next, 2, 1);
      if (with_other) begin
        longint gap;
        string note;
        clean_job(1, 0, 0, 0, other, 2, 1);
        if (!probe_on) tb_error("rcv_cap8: the park probe is not built in, so the bound is not checked");
        start = cycle;
        while (plog.own_count(0, 0, other.row) == 0 && cycle - start < 20_000) tick(16);
        gap = other_read_gap(next, other, note);
        case (gap)
          -1: tb_error($sformatf("rcv_cap8: queue 1 job on die 0.0 has no array read %0d cycles after its submission, queue 0 job parked at %0d",
                                 cycle - other.submit_cycle,
                                 plog.first_refusal(0, 0, next.row).cycle));
          -2: tb_error("rcv_cap8: the queue 0 job on die 0.0 was never refused a slot");
          -3: $display("rcv_cap8: queue 1 job read before the queue 0 job parked");
          default: begin
            $display("rcv_cap8: queue 1 array read %0d cycles after the parked job's last step (%s)", gap,
                     note);
            if (gap > HANDOVER_BOUND)
              tb_error($sformatf("rcv_cap8: queue 1 array read %0d cycles after the parked job's last step, bound %0d (%s)",
                                 gap, HANDOVER_BOUND, note));
          end
        endcase
        while (!other.done && cycle - start < 200_000) tick(100);
        if (!other.done)
          tb_error($sformatf("rcv_cap8: queue 1 job on the capped die open %0d cycles after its submission",
                             cycle - other.submit_cycle));
      end
      tick(20_000);
      if (first_data_out(next) != 0)
        tb_error($sformatf("rcv_cap8: queue 0 job read %0d cycles after its submission, with eight sectors of the die in recovery",
                           first_data_out(next) - next.submit_cycle));
      if (held.done) tb_error("rcv_cap8: the held job completed before firmware ran");
      for (int m = 0; m < 4; m++) begin
        int unsigned v;
        reg_read(mb_reg(m, MB_STATUS), v);
        if ((v & 3) != MB_READY) tb_error($sformatf("rcv_cap8: slot %0d MB_STATUS %08h while held", m, v));
      end

      // Firmware frees the slots, and the parked job follows
      released = cycle;
      fw_start();
      while ((first_data_out(next) == 0 || (with_other && first_data_out(other) == 0)) &&
             cycle - released < 400_000)
        tick(50);
      $display("rcv_cap8: first data-out of the queue 0 job %0d cycles after firmware started",
               longint'(first_data_out(next)) - longint'(released));
      if (with_other)
        $display("rcv_cap8: first data-out of the queue 1 job %0d cycles after firmware started",
                 longint'(first_data_out(other)) - longint'(released));
      wait_done(600_000);
      fw_stop();
      expect_status(held, ST_OK, "rcv_cap8");
      expect_recovered(held, 'hFF, "rcv_cap8");
      expect_status(next, ST_OK, "rcv_cap8 parked job");
      if (with_other) begin
        expect_status(other, ST_OK, "rcv_cap8 other queue");
        plog.report("rcv_cap8");
        if (plog.violations() != 0)
          tb_error($sformatf("rcv_cap8: %0d parked-job rule violations", plog.violations()));
      end
      expect_count("rcv_cap8: applies", fw_applied[0], 8);
      expect_slots_free("rcv_cap8");
      report();
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "mbx_accept": t_accept();
        "mbx_wrong": t_wrong();
        "mbx_timeout": t_timeout();
        "mbx_tie": t_tie();
        "mbx_gen": t_gen();
        "mbx_regs_reset": t_regs_reset();
        "mbx_chase_then_fw": t_chase_then_fw();
        "rcv_cap8": t_rcv_cap8();
        default: $fatal(1, "unknown test %s", name);
      endcase
      if (stimulus_errors != 0) tb_error($sformatf("%0d stimulus errors", stimulus_errors));
    endtask

  endclass

endpackage
