// Mailbox fill reads that decode clean, and channel resets that meet a centre read's end.
package ilc_tb_fill_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;
  import ilc_tb_fw_pkg::*;
  import ilc_tb_mbx_pkg::*;

  class tb_tests_fill extends tb_tests_mbx;
    byte unsigned fill_reads[RCV_MAX_READS * MAX_L];
    int fill_rows[RCV_MAX_READS];
    int fill_apply[MBX_POS_MAX];
    int fill_positions[78];
    int fill_lrb[6];

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // FILL READ PLAN
    // A single-sector job on a fresh page makes one array read per read of the flow, so read k
    // of the flow is read k of the page, and the NAND model's read shift of each is known.
    function automatic int fill_outcome(int chan, int die, int row, int ptype, int mode, int sector,
                                        output int stage, output int bits);
      nand_page pg;
      byte unsigned stored[MAX_L];
      byte unsigned raw[MAX_L];
      byte unsigned host[1024];
      longint unsigned w0;
      longint unsigned w1;
      int rows[$];
      int needed;
      int source;
      int meta_status;
      pg = store.find(chan, die, row);
      rows.push_back(0);
      for (int r = 1; r <= mode_retries(mode); r++) rows.push_back(r);
      for (int pass = 0; pass < 2; pass++)
        for (int i = 0; i < mode_soft_reads(mode); i++)
          rows.push_back((mode_soft_base(mode) + i) % 16);
      for (int b = 0; b < pg.len; b++) stored[b] = pg.image[sector][b];
      foreach (rows[r]) begin
        int unsigned ofs;
        ofs = retry_rows[ptype][rows[r]];
        ilc_m_nand_read(chan, die, row, sector, pg.len, stored, ofs[7:0], ofs[15:8], ofs[23:16],
                        ofs[31:24], pg.reads + r, raw);
        for (int b = 0; b < pg.len; b++) fill_reads[r * pg.len + b] = raw[b];
      end
      return ilc_m_rcv_sector_mbx(mode, chase_share, 1, MBX_TIMEOUT, 0, fill_apply, row, sector,
                                  rows.size(), fill_reads, fill_rows, needed, stage, source, host,
                                  w0, w1, bits, meta_status, fill_positions, fill_lrb);
    endfunction

    // More than t + L weak bits that are right only one step above the centre level, so the
    // centre read is clean exactly when its read shift is +1 or +2. Fresh rows are tried until
    // the first centre read fails and the fill centre read is clean.
    function automatic tb_job clean_fill_job(int q, int chan, int die);
      int mode;
      int centre;
      int nweak;
      mode = fw_mode[q][0];
      centre = soft_level(mode_soft_reads(mode) - 1);
      nweak = mode_t_value(mode) + mode_chase_l(mode) + 1 + $urandom_range(8);
      for (int attempt = 0; attempt < 500; attempt++) begin
        int row;
        int sector;
        int result;
        int stage;
        int bits;
        row = soft_page(chan, die, mode);
        sector = $urandom_range(page_sectors(mode_s_bytes(mode)) - 1);
        soft_sector(chan, die, row, sector, 0, nweak, centre + 1, 127);
        ilc_m_nand_set_sector_meta(chan, die, row, sector, 2);
        result = fill_outcome(chan, die, row, 0, mode, sector, stage, bits);
        if (result == 0 && stage == STAGE_MBX && bits == 0) return rcv_job(q, chan, die, 0, row, sector, 1);
      end
      stimulus_errors++;
      tb_error($sformatf("stimulus: no row of 500 gives queue %0d a clean fill read", q));
      return null;
    endfunction

    // CLEAN FILL READ
    // Each queue sends a clean-fill sector, then a sector firmware must answer, through its one
    // mailbox slot. A clean fill delivers without firmware, so the slot never becomes READY.
    task automatic t_clean_fill();
      tb_job fill[$];
      tb_job answered[$];
      int unsigned v;
      int gens;
      mbx_init(4);
      set_mode(0, 0, mbx_mode(0, 0, 0, 0, 0));
      set_mode(1, 0, mbx_mode(0, 2, 1, 3, 1));
      set_mode(2, 0, mbx_mode(1, 1, 0, 2, 2));
      set_mode(3, 0, mbx_mode(1, 3, 1, 6, 0));
      fw_start();
      for (int q = 0; q < 4; q++) begin
        tb_job j;
        j = clean_fill_job(q, q, 2 * q);
        if (j == null) continue;
        fill.push_back(j);
      end
      if (stimulus_errors != 0) $fatal(1, "clean fill: %0d stimulus errors", stimulus_errors);
      foreach (fill[i]) submit(fill[i]);
      wait_done(2_000_000);
      reg_read(R_IRQ_STATUS, v);
      if (v[19:16] != 0) tb_error($sformatf("clean fill: IRQ_STATUS %08h has a mailbox ready bit", v));
      foreach (fill[i]) begin
        sector_read last;
        int q;
        int want_reads;
        q = fill[i].queue;
        want_reads = 1 + mode_retries(fill[i].mode) + 2 * mode_soft_reads(fill[i].mode);
        expect_status(fill[i], ST_OK, "clean fill");
        expect_recovered(fill[i], 1, "clean fill");
        expect_bits(fill[i], 0, 0, "clean fill");
        expect_count($sformatf("clean fill: queue %0d whole reads", q),
                     whole_reads(fill[i], fill[i].first, last), want_reads);
        if (last != null && last.read_index != want_reads - 1)
          tb_error($sformatf("clean fill: tag %0h fill centre read is read %0d of its page, planned %0d",
                             fill[i].tag, last.read_index, want_reads - 1));
        expect_count($sformatf("clean fill: queue %0d slots seen by firmware", q), fw_seen[q], 0);
      end

      // The same slots then serve sectors that need firmware
      for (int q = 0; q < 4; q++) begin
        tb_job j;
        int row;
        int mode;
        mode = fw_mode[q][0];
        row = soft_page(q, 2 * q + 1, mode);
        mbx_sector(q, 2 * q + 1, row, 3, mode, mode_t_value(mode) + mode_chase_l(mode) + 6, 2);
        j = rcv_job(q, q, 2 * q + 1, 0, row, 2, 3);
        plan_beyond(j, 3);
        submit(j);
        answered.push_back(j);
      end
      wait_done(2_000_000);
      fw_stop();
      foreach (answered[i]) begin
        expect_status(answered[i], ST_OK, "after a clean fill");
        expect_recovered(answered[i], 'b010, "after a clean fill");
        expect_count($sformatf("after a clean fill: queue %0d applies", i), fw_applied[i], 1);
      end

      // Every grant adds one to GEN, the clean fills included
      gens = 0;
      for (int m = 0; m < 4; m++) begin
        reg_read(mb_reg(m, MB_STATUS), v);
        if ((v & 3) != MB_FREE) tb_error($sformatf("clean fill: slot %0d MB_STATUS %08h", m, v));
        gens += (v >> 8) & 'hFF;
      end
      expect_count("clean fill: grants counted in GEN", gens, fill.size() + answered.size());
      report();
    endtask

    // CHANNEL RESET AFTER A CENTRE READ
    // The least reliable positions are chosen while the centre read streams in, and the last of
    // that work falls in the cycles after its last word. Each run takes a fresh Chase sector on
    // channel 1 and writes CHAN_RESET a few cycles later than the run before.
    task automatic t_lrb_reset();
      int c;
      int die;
      int runs;
      int hits[int];
      c = 1;
      die = 2;
      fw_init();
      standard_table();
      queue_setup(0, 32, 32, 1, 8);
      queue_setup(1, 16, 16, 1, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(1, 0, make_rcv_mode(0, 0, 0, 4, 1, SOFT_ROW));
      set_mode(1, 1, make_rcv_mode(1, 3, 1, 6, 0, SOFT_ROW));
      if (!$value$plusargs("runs=%d", runs)) runs = 12;
      for (int run = 0; run < runs; run++) begin
        tb_job victim;
        tb_job j;
        tb_job traffic[$];
        sector_read centre;
        sector_read last_whole;
        longint unsigned written;
        int ptype;
        int mode;
        int row;
        int sector;
        int reads;
        int len;
        int lead;
        ptype = run % 2;
        mode = fw_mode[1][ptype];
        len = sector_len(mode_t_value(mode), mode_s_bytes(mode));
        reads = 1 + mode_retries(mode) + mode_soft_reads(mode);
        row = soft_page(c, die, mode);
        sector = $urandom_range(page_sectors(mode_s_bytes(mode)) - 1);
        planned_sector(c, die, row, sector, mode, STAGE_CHASE, 3);
        victim = rcv_job(1, c, die, ptype, row, sector, 1);
        expect_plan(victim, sector, 0, STAGE_CHASE);
        victim.alt_status.push_back(ST_CHANNEL_RESET);
        submit(victim);
        clean_job(0, (c + 1 + run % 3) % 4, run % 8, 0, j, 1 + $urandom_range(7));
        traffic.push_back(j);

        // Trigger four beats before the centre read's last word, then wait the run's lead
        centre = null;
        while (centre == null) begin
          sector_read now_read;
          tick();
          now_read = dies[c][die].current;
          if (victim.done) break;
          if (now_read == null || now_read.row != row || now_read.sector != sector ||
              now_read.first != 0)
            continue;
          if (whole_reads(victim, sector, last_whole) == reads - 1 && now_read.last >= len - 12)
            centre = now_read;
        end
        if (centre == null) begin
          tb_error($sformatf("lrb reset run %0d: tag %0h ended before its centre read", run,
                             victim.tag));
          continue;
        end
        lead = run;
        tick(lead);
        reg_write(R_CHAN_RESET, 1 << c);
        written = phys[c].now;
        tick(300);
        reg_write(R_CHAN_RESET, 0);
        begin
          int unsigned v;
          longint unsigned start;
          start = cycle;
          do begin
            reg_read(R_CHAN_STATUS, v);
            if (cycle - start > 200_000) $fatal(1, "channel %0d die reset pass never ends", c);
          end while (v[8 + c]);
        end
        wait_done();

        // The sector ends once, with the reset status, after at most its centre read
        expect_status(victim, ST_CHANNEL_RESET, $sformatf("lrb reset run %0d", run));
        if (victim.fail_seen != 1)
          tb_error($sformatf("lrb reset run %0d: tag %0h FAIL %08h", run, victim.tag,
                             victim.fail_seen));
        if (whole_reads(victim, sector, last_whole) > reads)
          tb_error($sformatf("lrb reset run %0d: %0d whole reads after the reset, at most %0d", run,
                             whole_reads(victim, sector, last_whole), reads));
        if (centre != null && centre.last == len - 1) begin
          int offset;
          offset = int'(written) - int'(centre.last_cycle);
          hits[offset] = 1;
          $display("%0d: lrb reset run %0d: CHAN_RESET write answered %0d cycles after the centre read's last word",
                   cycle, run, offset);
        end else begin
          $display("%0d: lrb reset run %0d: CHAN_RESET cut the centre read short", cycle, run);
        end
        foreach (traffic[i]) expect_status(traffic[i], ST_OK, "lrb reset traffic");

        // The channel, the die and the soft slot work again
        row = soft_page(c, die, mode);
        planned_sector(c, die, row, 1, mode, STAGE_CHASE, 2);
        planned_sector(c, die, row, 2, mode, STAGE_SOFT, 1);
        j = rcv_job(1, c, die, ptype, row, 0, 3);
        expect_plan(j, 1, 0, STAGE_CHASE);
        expect_plan(j, 2, 0, STAGE_SOFT);
        submit(j);
        traffic.delete();
        traffic.push_back(j);
        clean_job(0, c, (die + 1 + run) % 8, 0, j, 1 + $urandom_range(7));
        traffic.push_back(j);
        wait_done();
        foreach (traffic[i]) expect_status(traffic[i], ST_OK, $sformatf("lrb reset run %0d, after", run));
        expect_recovered(traffic[0], 'b110, $sformatf("lrb reset run %0d, after", run));
      end
      if (stimulus_errors != 0) $fatal(1, "lrb reset: %0d stimulus errors", stimulus_errors);
      $display("lrb reset: %0d runs, %0d distinct write-to-last-word offsets", runs, hits.num());
      check_offset_sets("lrb reset");
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "mbx_clean_fill": t_clean_fill();
        "rcv_lrb_reset": t_lrb_reset();
        default: super.run_test(name);
      endcase
    endtask

  endclass

endpackage
