// Recovery tests of the top level: retry, soft reads, Chase and their sharing rules.
package ilc_tb_rcv_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;

  localparam int STAGE_FIRST = 0;
  localparam int STAGE_RETRY = 1;
  localparam int STAGE_SOFT = 2;
  localparam int STAGE_CHASE = 3;
  localparam int ANY_STAGE = -1;

  // Soft-read levels (OFS0) of the standard table: rows 4 to 8
  localparam int SOFT_ROW = 4;
  localparam int SOFT_STEP = 10;

  // Largest level shift the NAND model gives one read of a soft sector
  localparam int READ_SHIFT = 2;

  class tb_tests_rcv extends tb_tests;
    byte unsigned pred_reads[21 * MAX_L];
    int pred_rows[21];
    int pred_positions[78];
    int pred_bits;
    int pred_source;
    int stimulus_errors;

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // FIRMWARE SETTINGS
    task automatic set_retry_row(int ptype, int row, int unsigned value);
      reg_write(retry_reg(ptype, row), value);
      retry_rows[ptype][row] = value;
    endtask

    task automatic set_chase_share(int value);
      reg_write(R_CHASE_SHARE, value);
      chase_share = value > 16 ? 16 : value;
    endtask

    // Rows 1 to 3 step OFS0 down by 8, rows 4 to 8 hold the soft levels 10 to 50, and the
    // other offset bytes carry the page type so that the tables differ.
    task automatic standard_table();
      for (int p = 0; p < 4; p++) begin
        for (int r = 1; r < 16; r++) begin
          int level;
          level = r < SOFT_ROW ? -8 * r : (r < SOFT_ROW + 5 ? SOFT_STEP * (r - SOFT_ROW + 1) : 60 + r);
          set_retry_row(p, r, (level & 'hFF) | ((4 * p + 1) << 8) | ((r & 'hFF) << 16));
        end
      end
    endtask

    function automatic int soft_level(int i);
      return SOFT_STEP * (i + 1);
    endfunction

    // PAGES AND JOBS
    // A page that reads clean except for the sectors given a soft pattern.
    function automatic int soft_page(int chan, int die, int mode);
      int row;
      row = new_row();
      make_page(chan, die, row, mode, 4, 0);
      return row;
    endfunction

    // Stuck errors in every read, weak ones right only for OFS0 in [lo, hi).
    function automatic void soft_sector(int chan, int die, int row, int sector, int stuck, int weak_bits,
                                        int lo, int hi, int decoys = 0, int decoy_lo = 0,
                                        int decoy_hi = 0);
      ilc_m_nand_set_sector_soft(chan, die, row, sector, stuck, weak_bits, lo, hi, decoys, decoy_lo,
                                 decoy_hi);
    endfunction

    // Soft pattern by the step it needs in a mode of the standard table (R retries, soft base 4).
    // STAGE_SOFT: the centre read decodes (at least three weak errors, so the first read fails).
    // STAGE_CHASE: weak errors wrong only in the centre read. Otherwise every read fails.
    function automatic void planned_sector(int chan, int die, int row, int sector, int mode,
                                           int stage, int weak_bits);
      int t;
      int n;
      int centre;
      t = mode_t_value(mode);
      n = mode_soft_reads(mode);
      centre = soft_level(n - 1);
      case (stage)
        STAGE_SOFT: soft_sector(chan, die, row, sector, t - 2, weak_bits < 3 ? 3 : weak_bits, centre - 5, centre + 5);
        STAGE_CHASE: soft_sector(chan, die, row, sector, t + 1 - weak_bits, weak_bits, 5, centre - 5);
        default: soft_sector(chan, die, row, sector, 2 * t + 4, weak_bits, 5, centre - 5);
      endcase
    endfunction

    function automatic tb_job rcv_job(int q, int chan, int die, int ptype, int row, int first,
                                      int count, int nsegs = 1);
      tb_job j;
      j = make_job(q, chan, die, ptype, row, first, count, $urandom_range(3) != 0);
      random_segments(j, nsegs);
      return j;
    endfunction

    // PREDICTION
    // Reads the sector through the NAND model at the rows the flow would use and runs the
    // recovery model, as a check of the stimulus before the job goes in.
    function automatic int predict(tb_job j, int sector, output int stage, output int nreads);
      nand_page pg;
      byte unsigned stored[MAX_L];
      byte unsigned raw[MAX_L];
      byte unsigned host[1024];
      longint unsigned w0;
      longint unsigned w1;
      int rows[$];
      int source;
      int bits;
      int meta_status;
      int result;
      pg = store.find(j.chan, j.die, j.row);
      rows.push_back(0);
      for (int r = 1; r <= mode_retries(j.mode); r++) rows.push_back(r);
      if (mode_soft_base(j.mode) != 0)
        for (int i = 0; i < mode_soft_reads(j.mode); i++)
          rows.push_back((mode_soft_base(j.mode) + i) % 16);
      for (int b = 0; b < pg.len; b++) stored[b] = pg.image[sector][b];
      foreach (rows[r]) begin
        int unsigned ofs;
        ofs = retry_rows[j.ptype][rows[r]];
        ilc_m_nand_read(j.chan, j.die, j.row, sector, pg.len, stored, ofs[7:0], ofs[15:8],
                        ofs[23:16], ofs[31:24], 1000 + r, raw);
        for (int b = 0; b < pg.len; b++) pred_reads[r * pg.len + b] = raw[b];
      end
      result = ilc_m_rcv_sector(j.mode, chase_share, j.row, sector, rows.size(), pred_reads,
                                pred_rows, nreads, stage, source, host, w0, w1, bits, meta_status,
                                pred_positions);
      pred_bits = bits;
      pred_source = source;
      return result;
    endfunction

    // The test's own plan for a sector must match the model before the job is submitted.
    function automatic void expect_plan(tb_job j, int sector, int want_result, int want_stage);
      int stage;
      int nreads;
      int result;
      result = predict(j, sector, stage, nreads);
      if (result != want_result || (want_stage != ANY_STAGE && stage != want_stage)) begin
        stimulus_errors++;
        tb_error($sformatf("stimulus: chan %0d die %0d row %06h sector %0d mode %05h gives result %0d stage %0d, planned %0d stage %0d",
                           j.chan, j.die, j.row, sector, j.mode, result, stage, want_result,
                           want_stage));
      end
    endfunction

    // FIELDS OF A FINISHED JOB
    function automatic bit find_entry(tb_job j, output int unsigned e[8]);
      for (int i = 0; i < fw_cq_size[j.queue]; i++) begin
        int unsigned a;
        a = fw_cq_base[j.queue] + 32 * i;
        if (!mem.was_written(a)) continue;
        if ((mem.peek32(a) & 'hFFFF) != j.tag || (mem.peek32(a + 4) & 'h3FF) != j.sq_index) continue;
        for (int w = 0; w < 8; w++) e[w] = mem.peek32(a + 4 * w);
        return 1;
      end
      return 0;
    endfunction

    function automatic void expect_status(tb_job j, int status, string what);
      if (!j.done) tb_error($sformatf("%s: tag %0h never completed", what, j.tag));
      else if (j.status_seen != status)
        tb_error($sformatf("%s: tag %0h status %0d, expected %0d", what, j.tag, j.status_seen,
                           status));
    endfunction

    function automatic void expect_recovered(tb_job j, bit [31:0] mask, string what);
      int unsigned e[8];
      if (!find_entry(j, e)) begin
        tb_error($sformatf("%s: tag %0h entry not found", what, j.tag));
        return;
      end
      if (e[5] != mask)
        tb_error($sformatf("%s: tag %0h RECOVERED %08h, expected %08h", what, j.tag, e[5], mask));
    endfunction

    // Reads of one sector of a job so far, whole ones only.
    function automatic int whole_reads(tb_job j, int sector, output sector_read last);
      sector_read found[$];
      int n;
      n = 0;
      last = null;
      store.reads_of(j.chan, j.die, j.row, sector, j.submit_cycle, found);
      foreach (found[f]) begin
        if (found[f].first == 0 && found[f].last == found[f].raw.size() - 1) begin
          n++;
          last = found[f];
        end
      end
      return n;
    endfunction

    task automatic wait_reads(tb_job j, int sector, int count, int limit = 300_000);
      sector_read last;
      longint unsigned start;
      start = cycle;
      while (whole_reads(j, sector, last) < count) begin
        if (j.done) begin
          tb_error($sformatf("tag %0h ended with status %0d after %0d whole reads of sector %0d, waited for %0d",
                             j.tag, j.status_seen, whole_reads(j, sector, last), sector, count));
          return;
        end
        tick(4);
        if (cycle - start > limit) begin
          tb_error($sformatf("tag %0h sector %0d: %0d whole reads after %0d cycles, waited for %0d",
                             j.tag, sector, whole_reads(j, sector, last), limit, count));
          return;
        end
      end
    endtask

    function automatic int same_offset_sets();
      int n;
      n = 0;
      for (int c = 0; c < 4; c++) for (int d = 0; d < 8; d++) n += dies[c][d].same_offset_sets;
      return n;
    endfunction

    function automatic void check_offset_sets(string what);
      if (same_offset_sets() != 0)
        tb_error($sformatf("%s: %0d set-offset programs sent the offsets the die already had", what,
                           same_offset_sets()));
    endfunction

    // Cycles from now until every listed job has completed.
    task automatic time_jobs(tb_job list[$], output longint unsigned cycles, input int limit = 600_000);
      longint unsigned start;
      bit all_done;
      start = cycle;
      do begin
        tick(8);
        all_done = 1;
        foreach (list[i]) if (!list[i].done) all_done = 0;
        if (cycle - start > limit) $fatal(1, "jobs still open after %0d cycles", limit);
      end while (!all_done);
      cycles = cycle - start;
    endtask

    function automatic int sectors_of(tb_job list[$]);
      int n;
      n = 0;
      foreach (list[i]) n += list[i].count;
      return n;
    endfunction

    // RETRY ROWS
    // Mode 1 pages whose best offsets are row k of their page type, so row k is the first to
    // decode. Page type 0 moves OFS0 alone, page type 1 all four bytes.
    task automatic t_retry();
      tb_job j;
      tb_job list[$];
      int want[$];
      fw_init();
      queue_setup(0, 32, 32, 1, 16);
      queue_setup(1, 16, 16, 1, 8);
      for (int r = 1; r < 16; r++) begin
        set_retry_row(0, r, (-8 * r) & 'hFF);
        set_retry_row(1, r, {4{8'(-6 * r)}});
      end
      set_mode(0, 0, make_rcv_mode(0, 0, 0, 0, 8, 0));
      set_mode(0, 1, make_rcv_mode(1, 2, 0, 0, 8, 0));
      set_mode(1, 0, make_rcv_mode(0, 0, 0, 0, 5, 0));
      for (int p = 0; p < 2; p++) begin
        for (int k = 1; k <= 6; k++) begin
          int row;
          int chan;
          int die;
          int mode;
          mode = fw_mode[0][p];
          chan = (k + p) % 4;
          die = (k / 4) + 2 * p;
          row = new_row();
          make_page(chan, die, row, mode, 1, 8 * mode_t_value(mode));
          ilc_m_nand_set_best_offsets(chan, die, row, retry_rows[p][k]);
          j = rcv_job(0, chan, die, p, row, $urandom_range(4), 2, 2);
          for (int i = 0; i < 2; i++) expect_plan(j, j.first + i, 0, STAGE_RETRY);
          submit(j);
          list.push_back(j);
          want.push_back(k);
        end
      end

      // Five rows are not enough for row 6
      begin
        int row;
        row = new_row();
        make_page(3, 6, row, fw_mode[1][0], 1, 64);
        ilc_m_nand_set_best_offsets(3, 6, row, retry_rows[0][6]);
        j = rcv_job(1, 3, 6, 0, row, 7, 3);
        for (int i = 0; i < 3; i++) expect_plan(j, j.first + i, 1, STAGE_RETRY);
        submit(j);
      end
      wait_done();
      foreach (list[i]) begin
        expect_status(list[i], ST_OK, $sformatf("recovered at row %0d", want[i]));
        expect_recovered(list[i], 'b11, $sformatf("recovered at row %0d", want[i]));
      end
      expect_status(j, ST_UNCORRECTABLE, "table exhausted");
      expect_recovered(j, 0, "table exhausted");

      // Each die goes back to its row-0 offsets for the next normal read
      foreach (list[i]) begin
        tb_job next;
        clean_job(0, list[i].chan, list[i].die, list[i].ptype, next, 3, 1);
      end
      wait_done();
      check_offset_sets("retry");
    endtask

    // Rows 7 to 15 of a 15-row table. Row k holds OFS0 = -8 k and the page's best offsets are
    // row k's, so row k - 1 reads 136 / k errors, above t = 8, and row k reads clean.
    task automatic t_retry_rows();
      tb_job list[$];
      int want[$];
      fw_init();
      queue_setup(0, 32, 32, 1, 16);
      for (int r = 1; r < 16; r++) set_retry_row(0, r, (-8 * r) & 'hFF);
      set_mode(0, 0, make_rcv_mode(0, 0, 0, 0, 15, 0));
      for (int k = 7; k <= 15; k++) begin
        tb_job j;
        int row;
        int chan;
        int die;
        chan = k % 4;
        die = k % 8;
        row = new_row();
        make_page(chan, die, row, fw_mode[0][0], 1, 17 * mode_t_value(fw_mode[0][0]));
        ilc_m_nand_set_best_offsets(chan, die, row, retry_rows[0][k]);
        j = rcv_job(0, chan, die, 0, row, $urandom_range(30), 2, 1);
        for (int i = 0; i < 2; i++) begin
          expect_plan(j, j.first + i, 0, STAGE_RETRY);
          if (pred_source != k) begin
            stimulus_errors++;
            tb_error($sformatf("stimulus: row %06h sector %0d first decodes at retry row %0d, planned %0d",
                               row, j.first + i, pred_source, k));
          end
        end
        submit(j);
        list.push_back(j);
        want.push_back(k);
      end
      wait_done();
      foreach (list[i]) begin
        expect_status(list[i], ST_OK, $sformatf("recovered at row %0d", want[i]));
        expect_recovered(list[i], 'b11, $sformatf("recovered at row %0d", want[i]));
        for (int s = 0; s < 2; s++) begin
          sector_read last;
          int n;
          n = whole_reads(list[i], list[i].first + s, last);
          if (n != want[i] + 1)
            tb_error($sformatf("recovered at row %0d: sector %0d read %0d times, expected %0d",
                               want[i], list[i].first + s, n, want[i] + 1));
        end
      end
      check_offset_sets("retry rows");
    endtask

    // SOFT READS AND CHASE
    // Every CHASE_L with three and five soft reads, one mode word each. Sector 0 of a job needs
    // L weak flips, sector 1 decodes from the centre read, sector 2 has decoys among the least
    // reliable positions and is judged by the model alone.
    task automatic t_soft();
      tb_job j;
      tb_job list[$];
      fw_init();
      standard_table();
      for (int q = 0; q < 4; q++) queue_setup(q, 16, 16, 1, 8);
      for (int m = 0; m < 15; m++) begin
        int soft5;
        int L;
        int tsel;
        soft5 = m < 12 ? m / 6 : m - 12;
        L = m < 12 ? 1 + m % 6 : (m == 14 ? 4 : 0);
        tsel = m == 14 ? 2 : 0;
        if (m == 14) soft5 = 1;
        set_mode(m / 4, m % 4, make_rcv_mode(0, tsel, soft5, L, 2, SOFT_ROW));
      end
      for (int m = 0; m < 15; m++) begin
        int q;
        int p;
        int chan;
        int die;
        int row;
        int mode;
        int L;
        q = m / 4;
        p = m % 4;
        mode = fw_mode[q][p];
        L = mode_chase_l(mode);
        chan = m % 4;
        die = m / 4;
        row = soft_page(chan, die, mode);
        planned_sector(chan, die, row, 0, mode, L > 0 ? STAGE_CHASE : ANY_STAGE, L > 0 ? L : 2);
        planned_sector(chan, die, row, 1, mode, STAGE_SOFT, 1 + $urandom_range(5));
        soft_sector(chan, die, row, 2, mode_t_value(mode) + 1 - (L > 0 ? L : 1), L > 0 ? L : 1, 5,
                    soft_level(mode_soft_reads(mode) - 1) - 5, 2, 5, 15);
        j = rcv_job(q, chan, die, p, row, 0, 3);
        expect_plan(j, 0, L > 0 ? 0 : 1, L > 0 ? STAGE_CHASE : STAGE_SOFT);
        expect_plan(j, 1, 0, STAGE_SOFT);
        submit(j);
        list.push_back(j);
      end
      wait_done(1_500_000);
      foreach (list[i]) begin
        int L;
        L = mode_chase_l(list[i].mode);
        if (!list[i].done) tb_error($sformatf("soft L=%0d: tag %0h never completed", L, list[i].tag));
        else if ((list[i].fail_seen & 'b011) != (L > 0 ? 0 : 'b001))
          tb_error($sformatf("soft L=%0d: tag %0h FAIL %03b", L, list[i].tag, list[i].fail_seen));
      end
      check_offset_sets("soft");
    endtask

    // CHASE THAT CANNOT HELP
    // More weak errors than L, CHASE_L = 0, and CHASE_SHARE = 0 each end UNCORRECTABLE.
    task automatic t_chase_fail();
      tb_job j;
      tb_job list[$];
      int row;
      fw_init();
      standard_table();
      queue_setup(0, 16, 16);
      set_mode(0, 0, make_rcv_mode(0, 0, 0, 3, 2, SOFT_ROW));
      set_mode(0, 1, make_rcv_mode(0, 2, 1, 0, 1, SOFT_ROW));
      set_mode(0, 2, make_rcv_mode(0, 0, 0, 6, 0, SOFT_ROW));

      // Four weak errors against L = 3
      row = soft_page(0, 1, fw_mode[0][0]);
      soft_sector(0, 1, row, 5, mode_t_value(fw_mode[0][0]), 4, 5, soft_level(2) - 5);
      soft_sector(0, 1, row, 6, mode_t_value(fw_mode[0][0]) - 1, 2, 5, soft_level(2) - 5);
      j = rcv_job(0, 0, 1, 0, row, 5, 2);
      expect_plan(j, 5, 1, STAGE_CHASE);
      expect_plan(j, 6, 0, STAGE_CHASE);
      submit(j);
      list.push_back(j);

      // CHASE_L = 0: the centre read alone
      row = soft_page(1, 2, fw_mode[0][1]);
      planned_sector(1, 2, row, 0, fw_mode[0][1], STAGE_CHASE, 1);
      j = rcv_job(0, 1, 2, 1, row, 0, 1);
      expect_plan(j, 0, 1, STAGE_SOFT);
      submit(j);
      list.push_back(j);
      wait_done();
      foreach (list[i]) begin
        expect_status(list[i], ST_UNCORRECTABLE, "chase fail");
        expect_recovered(list[i], i == 0 ? 'b10 : 0, "chase fail");
      end

      // CHASE_SHARE = 0 turns Chase off; no retry rows before the soft reads
      set_chase_share(0);
      row = soft_page(2, 3, fw_mode[0][2]);
      planned_sector(2, 3, row, 1, fw_mode[0][2], STAGE_CHASE, 2);
      planned_sector(2, 3, row, 2, fw_mode[0][2], STAGE_SOFT, 3);
      j = rcv_job(0, 2, 3, 2, row, 1, 2);
      expect_plan(j, 1, 1, STAGE_SOFT);
      expect_plan(j, 2, 0, STAGE_SOFT);
      submit(j);
      wait_done();
      expect_status(j, ST_UNCORRECTABLE, "share 0");
      expect_recovered(j, 'b10, "share 0");
      set_chase_share(4);
      row = soft_page(2, 3, fw_mode[0][2]);
      planned_sector(2, 3, row, 1, fw_mode[0][2], STAGE_CHASE, 2);
      j = rcv_job(0, 2, 3, 2, row, 1, 1);
      expect_plan(j, 1, 0, STAGE_CHASE);
      submit(j);
      wait_done();
      expect_status(j, ST_OK, "share back to 4");
      check_offset_sets("chase fail");
    endtask

    // TWO PAGE TYPES ON ONE DIE
    // Page types 2 and 3 have different row-0 offsets and read sectors of the same page in turn.
    // A second page fails at page type 3's row 0 and decodes at its row 1.
    task automatic t_two_ptypes();
      tb_job j;
      tb_job list[$];
      int row;
      int row2;
      fw_init();
      queue_setup(0, 16, 16, 1, 8);
      queue_setup(1, 16, 16, 1, 8);
      set_retry_row(2, 0, {4{8'(-16)}});
      set_retry_row(3, 0, {4{8'(8)}});
      set_retry_row(2, 1, {4{8'(-32)}});
      set_retry_row(3, 1, {4{8'(-24)}});
      set_retry_row(2, 2, {4{8'(-40)}});
      set_retry_row(3, 2, {4{8'(-48)}});
      for (int q = 0; q < 2; q++) begin
        set_mode(q, 2, make_rcv_mode(0, 0, 0, 0, 2, 0));
        set_mode(q, 3, make_rcv_mode(0, 0, 0, 0, 2, 0));
      end

      // The first page reads best at page type 2's row 0
      row = new_row();
      make_page(2, 3, row, fw_mode[0][2], 1, 4);
      ilc_m_nand_set_best_offsets(2, 3, row, retry_rows[2][0]);
      for (int k = 0; k < 4; k++) begin
        j = rcv_job(k % 2, 2, 3, 2 + k % 2, row, 8 * k, 8, 2);
        for (int i = 0; i < 8; i++) expect_plan(j, 8 * k + i, 0, STAGE_FIRST);
        submit(j);
        list.push_back(j);
      end

      // The second page reads best at page type 3's row 1
      row2 = new_row();
      make_page(2, 3, row2, fw_mode[0][2], 1, 3 * 8);
      ilc_m_nand_set_best_offsets(2, 3, row2, retry_rows[3][1]);
      for (int k = 0; k < 4; k++) begin
        j = rcv_job(0, 2, 3, 2 + k % 2, row2, 8 * k, 8, 1);
        for (int i = 0; i < 8; i++) expect_plan(j, 8 * k + i, 0, k % 2 ? STAGE_RETRY : STAGE_FIRST);
        submit(j);
        list.push_back(j);
      end
      wait_done();
      foreach (list[i]) begin
        expect_status(list[i], ST_OK, "two page types");
        expect_recovered(list[i], i >= 4 && i % 2 ? 'hFF : 0, "two page types");
      end
      check_offset_sets("two page types");
    endtask

    // RETRY TABLE EXHAUSTED NEXT TO A STREAMING DIE
    // Die 1.0 runs all fifteen rows for every sector of its job while die 1.1 streams whole
    // pages for another queue. The neighbour's time is compared with the same traffic alone.
    task automatic neighbour_jobs(int q, int jobs, ref tb_job list[$]);
      tb_job j;
      list.delete();
      for (int k = 0; k < jobs; k++) begin
        clean_job(q, 1, 1, 0, j, 32, 2, 0);
        list.push_back(j);
      end
      ring(q);
    endtask

    task automatic t_neighbour();
      tb_job alone[$];
      tb_job with_retry[$];
      tb_job victim;
      longint unsigned t_alone;
      longint unsigned t_with;
      int row;
      real ratio;
      real bus_alone;
      real bus_with;
      fw_init();
      for (int r = 1; r < 16; r++) set_retry_row(0, r, {4{8'(-4 * r)}});
      queue_setup(0, 8, 8);
      queue_setup(1, 16, 16, 1, 8);
      set_mode(0, 0, make_rcv_mode(0, 0, 0, 0, 15, 0));
      set_mode(1, 0, make_mode(0, 0, 0));

      phys[1].start_window();
      neighbour_jobs(1, 6, alone);
      time_jobs(alone, t_alone);
      phys[1].stop_window();
      bus_alone = 100.0 * phys[1].data_cycles / phys[1].window_cycles;

      // Every row of die 1.0 fails
      row = new_row();
      make_page(1, 0, row, fw_mode[0][0], 1, 200);
      ilc_m_nand_set_best_offsets(1, 0, row, {4{8'(100)}});
      victim = rcv_job(0, 1, 0, 0, row, 10, 3);
      for (int i = 0; i < 3; i++) expect_plan(victim, 10 + i, 1, STAGE_RETRY);
      submit(victim);
      wait_reads(victim, 10, 2);
      phys[1].start_window();
      neighbour_jobs(1, 6, with_retry);
      time_jobs(with_retry, t_with);
      phys[1].stop_window();
      bus_with = 100.0 * phys[1].data_cycles / phys[1].window_cycles;
      if (victim.done) tb_error("neighbour: the retry job ended before the neighbour's traffic");
      wait_done();
      expect_status(victim, ST_UNCORRECTABLE, "neighbour victim");
      foreach (with_retry[i]) expect_status(with_retry[i], ST_OK, "neighbour");
      ratio = 100.0 * t_alone / t_with;
      $display("neighbour: %0d cycles alone, %0d beside the retries (%0.1f%%), channel 1 bus use %0.1f%% and %0.1f%%",
               t_alone, t_with, ratio, bus_alone, bus_with);
      if (ratio < 85.0)
        tb_error($sformatf("neighbour: streaming die kept %0.1f%% of its rate beside the retries, expected 85%%",
                           ratio));
      check_offset_sets("neighbour");
    endtask

    // 32 SECTORS, FOUR IN RECOVERY, DIE_RCV_CAP = 1
    task automatic t_cap32();
      tb_job big;
      tb_job j;
      tb_job others[$];
      int row;
      int mode;
      fw_init();
      standard_table();
      reg_write(R_DIE_RCV_CAP, 1);
      queue_setup(0, 16, 16, 1, 8);
      queue_setup(1, 16, 16, 1, 8);
      set_mode(0, 0, make_rcv_mode(0, 0, 0, 2, 3, SOFT_ROW));
      set_mode(1, 0, make_rcv_mode(0, 0, 0, 2, 3, SOFT_ROW));
      mode = fw_mode[0][0];
      row = soft_page(0, 0, mode);

      // Two sectors decode at retry row 2, two fail every step
      soft_sector(0, 0, row, 3, 4, 8, -20, -12);
      soft_sector(0, 0, row, 10, 2, 9, -20, -12);
      planned_sector(0, 0, row, 17, mode, ANY_STAGE, 3);
      planned_sector(0, 0, row, 30, mode, ANY_STAGE, 1);
      big = rcv_job(0, 0, 0, 0, row, 0, 32, 3);
      expect_plan(big, 3, 0, STAGE_RETRY);
      expect_plan(big, 10, 0, STAGE_RETRY);
      expect_plan(big, 17, 1, STAGE_CHASE);
      expect_plan(big, 30, 1, STAGE_CHASE);
      submit(big);

      // Another queue on the same die, and a later job of the same queue
      for (int k = 0; k < 2; k++) begin
        clean_job(1, 0, 0, 0, j, 8, 1);
        others.push_back(j);
      end
      clean_job(0, 0, 0, 0, j, 4, 1);
      others.push_back(j);
      wait_done(800_000);
      expect_status(big, ST_UNCORRECTABLE, "cap32");
      if (big.fail_seen != ((1 << 17) | (1 << 30)))
        tb_error($sformatf("cap32: FAIL %08h", big.fail_seen));
      expect_recovered(big, (1 << 3) | (1 << 10), "cap32");
      foreach (others[i]) expect_status(others[i], ST_OK, "cap32 others");
      reg_write(R_DIE_RCV_CAP, 8);
      check_offset_sets("cap32");
    endtask

    // ABORT AND CHANNEL RESET IN RECOVERY
    // The victim's sectors fail every step (three retry rows, three soft reads, Chase at L = 4),
    // so that the cut lands in the step named. Queue 0 runs checked traffic meanwhile.
    task automatic abort_and_wait(int q, longint unsigned bound = 200_000, string name = "");
      int unsigned v;
      longint unsigned start;
      reg_write(q_reg(q, Q_CTRL), 3);
      start = cycle;
      do begin
        // Leave the register port to the completion collector between polls.
        tick(16);
        reg_read(q_reg(q, Q_STATE), v);
        if (cycle - start > bound)
          $fatal(1, "%s%squeue %0d stays ABORTING", name, name == "" ? "" : ": ", q);
      end while (v != 0);
    endtask

    task automatic chan_reset(int c);
      int unsigned v;
      longint unsigned start;
      reg_write(R_CHAN_RESET, 1 << c);
      tick(300);
      reg_write(R_CHAN_RESET, 0);
      start = cycle;
      do begin
        reg_read(R_CHAN_STATUS, v);
        if (cycle - start > 200_000) $fatal(1, "channel %0d die reset pass never ends", c);
      end while (v[8 + c]);
    endtask

    task automatic cut_case(int step, bit by_reset);
      tb_job victim;
      tb_job j;
      tb_job traffic[$];
      int row;
      int mode;
      int reads;
      int c;
      c = step % 4;
      mode = fw_mode[1][0];
      row = soft_page(c, 2, mode);
      planned_sector(c, 2, row, 4, mode, ANY_STAGE, 3);
      planned_sector(c, 2, row, 5, mode, ANY_STAGE, 3);
      victim = rcv_job(1, c, 2, 0, row, 4, 2);
      expect_plan(victim, 4, 1, STAGE_CHASE);
      victim.alt_status.push_back(by_reset ? ST_CHANNEL_RESET : ST_ABORTED);
      submit(victim);

      // Checked traffic: queue 0 on the victim's channel (other dies) and on the others
      for (int k = 0; k < 8; k++) begin
        clean_job(0, (c + k / 2) % 4, 3 + k % 4, 0, j, 4 + $urandom_range(12), 2, 1, 1, 3);
        if (by_reset && j.chan == c) j.alt_status.push_back(ST_CHANNEL_RESET);
        if (by_reset && j.chan == c) j.timeout_ok = 1;
        traffic.push_back(j);
      end

      // Cut in the step: after the first retry read, the first soft read, or the centre read
      reads = step == 0 ? 2 : (step == 1 ? 1 + mode_retries(mode) + 1 :
                               1 + mode_retries(mode) + mode_soft_reads(mode));
      // Chase at L = 4 runs 15 scans once the centre read's hard decode has failed, so 800
      // cycles after the centre data-out should fall inside it.
      wait_reads(victim, 4, reads);
      tick(step == 2 ? 800 : 200);
      $display("%0d: %s in %s, victim sector 4 has %0d reads", cycle,
               by_reset ? "channel reset" : "abort",
               step == 0 ? "retry" : (step == 1 ? "soft reads" : "Chase"), reads);
      if (by_reset) chan_reset(c);
      else abort_and_wait(1);
      wait_done();
      if (victim.status_seen != (by_reset ? ST_CHANNEL_RESET : ST_ABORTED))
        $display("victim tag %0h ended with status %0d before the cut", victim.tag,
                 victim.status_seen);
      foreach (traffic[i])
        if (!by_reset || traffic[i].chan != c) expect_status(traffic[i], ST_OK, "traffic");

      // Slots and soft slots are free again: recovery on the same die and channel works
      if (!by_reset) begin
        stop_collector();
        fw_live[1] = 0;
        queue_setup(1, 16, 16);
        collect_on = 1;
      end
      for (int k = 0; k < 2; k++) begin
        row = soft_page(c, 2 + k, mode);
        planned_sector(c, 2 + k, row, 0, mode, STAGE_CHASE, 3);
        planned_sector(c, 2 + k, row, 1, mode, STAGE_SOFT, 1);
        j = rcv_job(1, c, 2 + k, 0, row, 0, 2);
        expect_plan(j, 0, 0, STAGE_CHASE);
        submit(j);
      end
      wait_done();
      expect_status(j, ST_OK, "after the cut");
    endtask

    task automatic cut_setup();
      fw_init();
      standard_table();
      queue_setup(0, 32, 32, 1, 8);
      queue_setup(1, 16, 16, 1, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(1, 0, make_rcv_mode(0, 0, 0, 4, 3, SOFT_ROW));
    endtask

    task automatic t_abort();
      cut_setup();
      for (int step = 0; step < 3; step++) cut_case(step, 0);
    endtask

    task automatic t_chan_reset();
      cut_setup();
      for (int step = 0; step < 3; step++) cut_case(step, 1);
    endtask

    // SOFT SLOTS AND THE BACKGROUND SHARE
    // The soft-read phase of a sector runs from its first soft data-out to its centre data-out.
    // Inside it the sector holds a soft slot, so at no time may a queue have more sectors of one
    // channel in that phase than its reserved slot plus SOFT_CAP shared ones allow.
    function automatic void check_soft_slots(tb_job list[$], int cap[8]);
      longint unsigned starts[$];
      longint unsigned ends[$];
      int queue_of[$];
      int chan_of[$];
      foreach (list[i]) begin
        tb_job j;
        int first_soft;
        int n;
        j = list[i];
        first_soft = 1 + mode_retries(j.mode);
        n = mode_soft_reads(j.mode);
        for (int s = 0; s < j.count; s++) begin
          sector_read found[$];
          sector_read whole[$];
          store.reads_of(j.chan, j.die, j.row, j.first + s, j.submit_cycle, found);
          foreach (found[f]) if (found[f].first == 0 && found[f].last == found[f].raw.size() - 1) whole.push_back(found[f]);
          if (whole.size() < first_soft + n) continue;
          starts.push_back(whole[first_soft].first_cycle);
          ends.push_back(whole[first_soft + n - 1].last_cycle);
          queue_of.push_back(j.queue);
          chan_of.push_back(j.chan);
        end
      end
      foreach (starts[a]) begin
        int in_soft[8][4];
        int shared_q[8];
        int shared;
        in_soft = '{default: 0};
        foreach (starts[b])
          if (starts[b] <= starts[a] && ends[b] >= starts[a]) in_soft[queue_of[b]][chan_of[b]]++;
        for (int q = 0; q < 8; q++) begin
          shared_q[q] = 0;
          for (int c = 0; c < 4; c++) if (in_soft[q][c] > 1) shared_q[q] += in_soft[q][c] - 1;
          if (shared_q[q] > cap[q])
            tb_error($sformatf("soft slots: queue %0d has %0d sectors in soft reads past the reserved slots at cycle %0d, SOFT_CAP %0d",
                               q, shared_q[q], starts[a], cap[q]));
        end
        shared = 0;
        for (int c = 0; c < 4; c++) begin
          int on_chan;
          on_chan = 0;
          for (int q = 0; q < 8; q++) on_chan += in_soft[q][c];
          if (on_chan > 1) shared += on_chan - 1;
        end
        if (shared > 4)
          tb_error($sformatf("soft slots: %0d shared soft slots in use at cycle %0d", shared,
                             starts[a]));
      end
      $display("soft slots: %0d sectors reached their soft reads", starts.size());
    endfunction

    function automatic longint unsigned first_soft_start(tb_job list[$], bit last);
      longint unsigned at;
      at = last ? 0 : 64'hFFFF_FFFF_FFFF_FFFF;
      foreach (list[i]) begin
        tb_job j;
        j = list[i];
        for (int s = 0; s < j.count; s++) begin
          sector_read found[$];
          int n;
          store.reads_of(j.chan, j.die, j.row, j.first + s, j.submit_cycle, found);
          n = 0;
          foreach (found[f]) begin
            if (found[f].first != 0 || found[f].last != found[f].raw.size() - 1) continue;
            if (n == 1 + mode_retries(j.mode)) begin
              if (last && found[f].first_cycle > at) at = found[f].first_cycle;
              if (!last && found[f].first_cycle < at) at = found[f].first_cycle;
            end
            n++;
          end
        end
      end
      return at;
    endfunction

    // Foreground: 1 KiB sectors at t = 40 with 20 to 40 errors on every channel.
    task automatic foreground_jobs(int q, int per_chan, ref tb_job list[$]);
      tb_job j;
      list.delete();
      for (int k = 0; k < per_chan; k++) begin
        for (int c = 0; c < 4; c++) begin
          clean_job(q, c, 4 + k % 4, 0, j, 4, 1, 0, 1, 20 + $urandom_range(20));
          list.push_back(j);
        end
      end
      ring(q);
    endtask

    task automatic t_soft_share();
      tb_job a_jobs[$];
      tb_job b_jobs[$];
      tb_job chase_jobs[$];
      tb_job fg_alone[$];
      tb_job fg_busy[$];
      tb_job j;
      int cap[8];
      int row;
      int mode;
      longint unsigned t_alone;
      longint unsigned t_busy;
      longint unsigned a_last;
      longint unsigned b_first;
      int chase_done;
      int chase_before;
      real ratio;
      real floor_pct;
      fw_init();
      standard_table();
      queue_setup(0, 16, 16, 1, 8);
      queue_setup(1, 16, 16, 1, 8);
      queue_setup(2, 64, 64, 1, 16);
      queue_setup(3, 16, 16, 1, 8);
      reg_write(q_reg(0, Q_SOFT_CAP), 1);
      reg_write(q_reg(1, Q_SOFT_CAP), 2);
      reg_write(q_reg(3, Q_SOFT_CAP), 4);
      cap = '{1, 2, 1, 4, 1, 1, 1, 1};
      for (int q = 0; q < 2; q++) set_mode(q, 0, make_rcv_mode(0, 0, 1, 6, 0, SOFT_ROW));
      set_mode(2, 0, make_mode(1, 3, 0));
      set_mode(3, 0, make_rcv_mode(0, 0, 1, 2, 0, SOFT_ROW));
      mode = fw_mode[0][0];

      // Queue A: two failing sectors on each of dies 0 to 3 of channels 0 and 1
      for (int c = 0; c < 2; c++) begin
        for (int d = 0; d < 4; d++) begin
          row = soft_page(c, d, mode);
          planned_sector(c, d, row, 0, mode, ANY_STAGE, 4);
          planned_sector(c, d, row, 1, mode, STAGE_CHASE, 3);
          j = rcv_job(0, c, d, 0, row, 0, 2);
          expect_plan(j, 1, 0, STAGE_CHASE);
          submit(j, 0);
          a_jobs.push_back(j);
        end
      end
      // Queue B: soft sectors on dies 4 and 5 of channel 0
      for (int d = 4; d < 6; d++) begin
        row = soft_page(0, d, mode);
        planned_sector(0, d, row, 0, mode, STAGE_SOFT, 2);
        j = rcv_job(1, 0, d, 0, row, 0, 1);
        expect_plan(j, 0, 0, STAGE_SOFT);
        submit(j, 0);
        b_jobs.push_back(j);
      end
      ring(0);
      tick(3000);
      ring(1);
      wait_done(1_500_000);
      a_jobs = {a_jobs, b_jobs};
      check_soft_slots(a_jobs, cap);
      a_last = first_soft_start(a_jobs[0:7], 1);
      b_first = first_soft_start(b_jobs, 0);
      $display("soft slots: queue A's last soft read at %0d, queue B's first at %0d", a_last, b_first);
      if (b_first >= a_last)
        tb_error("soft slots: queue B's soft reads waited for every sector of queue A");

      // Foreground rate alone, then beside Chase work on dies 0 to 3 of every channel
      foreground_jobs(2, 12, fg_alone);
      time_jobs(fg_alone, t_alone);
      set_chase_share(4);
      for (int c = 0; c < 4; c++) begin
        for (int d = 0; d < 4; d++) begin
          row = soft_page(c, d, fw_mode[3][0]);
          planned_sector(c, d, row, 0, fw_mode[3][0], STAGE_CHASE, 2);
          j = rcv_job(3, c, d, 0, row, 0, 1);
          expect_plan(j, 0, 0, STAGE_CHASE);
          submit(j, 0);
          chase_jobs.push_back(j);
        end
      end
      ring(3);
      foreach (chase_jobs[i]) wait_reads(chase_jobs[i], 0, 1 + mode_soft_reads(fw_mode[3][0]));
      chase_before = 0;
      foreach (chase_jobs[i]) chase_before += chase_jobs[i].done;
      foreground_jobs(2, 12, fg_busy);
      time_jobs(fg_busy, t_busy);
      chase_done = -chase_before;
      foreach (chase_jobs[i]) chase_done += chase_jobs[i].done;
      wait_done(1_500_000);
      ratio = 100.0 * t_alone / t_busy;
      floor_pct = 100.0 * (16 - chase_share) / 16 - 5.0;
      $display("background share: foreground %0d cycles alone, %0d beside Chase (%0.1f%%, floor %0.1f%%), %0d of %0d Chase jobs done meanwhile",
               t_alone, t_busy, ratio, floor_pct, chase_done, chase_jobs.size());
      if (ratio < floor_pct)
        tb_error($sformatf("background share: foreground kept %0.1f%% of its rate", ratio));
      if (chase_done == 0) tb_error("background share: no Chase job ended while foreground decodes ran");
    endtask

    // STORM
    // Every channel 0 sector fails hard decode (queue 0). Channels 1 to 3 carry 1 to 8 errors a
    // sector (queue 1) and must keep 90 % of the rate of the same traffic without the storm.
    task automatic quiet_jobs(int per_chan, ref tb_job list[$]);
      tb_job j;
      list.delete();
      for (int k = 0; k < per_chan; k++)
        for (int c = 1; c < 4; c++) begin
          clean_job(1, c, k % 8, 0, j, 16, 1, 0, 1, 1 + $urandom_range(7));
          list.push_back(j);
        end
      ring(1);
    endtask

    task automatic t_storm();
      tb_job quiet_free[$];
      tb_job quiet_storm[$];
      tb_job storm[$];
      tb_job j;
      longint unsigned t_free;
      longint unsigned t_storm;
      int per_chan;
      int open_storm;
      real pct;
      if (!$value$plusargs("jobs=%d", per_chan)) per_chan = 8;
      fw_init();
      standard_table();
      queue_setup(0, 32, 32, 1, 16);
      queue_setup(1, 64, 64, 1, 16);
      set_mode(0, 0, make_rcv_mode(0, 1, 0, 4, 1, SOFT_ROW));
      set_mode(1, 0, make_mode(0, 1, 0));

      quiet_jobs(per_chan, quiet_free);
      time_jobs(quiet_free, t_free);

      // Storm: every sector of channel 0 needs the retry row, the centre read or Chase, or fails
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
        expect_plan(j, (4 - d % 4) % 4, 0, STAGE_RETRY);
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
      pct = 100.0 * t_free / t_storm;
      $display("storm: channels 1 to 3 took %0d cycles alone and %0d in the storm (%0d sectors), %0d storm jobs still open at the end",
               t_free, t_storm, sectors_of(quiet_storm), open_storm);
      if (open_storm == 0) tb_error("storm: channel 0 recovery ended before the measured traffic");
      $display("TARGET rcv_storm_rate_pct %0.1f 90 %s", pct, pct >= 90.0 && open_storm > 0 ? "MET" : "MISSED");
      if (pct < 90.0) tb_error($sformatf("storm: channels 1 to 3 kept %0.1f%% of their rate", pct));
    endtask

    // RANDOM RECOVERY TRAFFIC
    // Sector outcomes as the model predicts them, plus sectors of jobs cut by an abort or a
    // channel reset.
    localparam int OUT_CLEAN = 0;
    localparam int OUT_HARD = 1;
    localparam int OUT_RETRY = 2;
    localparam int OUT_CENTRE = 3;
    localparam int OUT_CHASE = 4;
    localparam int OUT_FAIL = 5;
    localparam int OUT_CUT = 6;

    int outcome_of[int];         // job id * 32 + sector index
    int outcome_count[7];
    int fallbacks;
    int same_rows;               // retry rows copied from another row
    int meta_noise_sectors;      // sectors whose metadata changes between reads

    function automatic int row_level(int ptype, int row);
      byte level;
      level = byte'(retry_rows[ptype][row]);
      return int'(level);
    endfunction

    // Rows 1 to 4 step OFS0 down from -8, rows 5 to 15 climb in steps of 7 or 8, so soft bases
    // of 5 and above give soft levels above every retry level, and neighbouring levels lie at
    // least five steps apart. The other bytes are random, with the row number in OFS2 to keep
    // the rows of a page type apart. Page type 0 and about half the others then get one row
    // that copies another row whole, often its neighbour.
    task automatic random_table();
      for (int p = 0; p < 4; p++) begin
        int step;
        int level;
        step = 7 + $urandom_range(1);
        for (int r = 1; r < 16; r++) begin
          if (r < 5) level = -8 * r - $urandom_range(3);
          else level = step * (r - 4) + $urandom_range(2);
          set_retry_row(p, r, (level & 'hFF) | ($urandom_range(255) << 8) | (r << 16) |
                               ($urandom_range(255) << 24));
        end
        if (p == 0 || $urandom_range(1)) begin
          int from;
          int to;
          from = 1 + $urandom_range(13);
          to = $urandom_range(1) ? from + 1 : 1 + $urandom_range(14);
          if (to == from) to = from + 1;
          set_retry_row(p, to, retry_rows[p][from]);
          same_rows++;
        end
      end
    endtask

    function automatic int random_rcv_mode();
      int retries;
      int soft_base;
      int soft5;
      int mode;
      soft5 = $urandom_range(1);
      retries = $urandom_range(4);
      case ($urandom_range(9))
        0: soft_base = 0;
        1, 2: soft_base = 1 + $urandom_range(14);
        default: soft_base = 5 + $urandom_range(soft5 ? 6 : 8);
      endcase
      mode = make_rcv_mode($urandom_range(1), $urandom_range(7), soft5, $urandom_range(7), retries,
                           soft_base);
      // KIND 3 acts as a normal read, and scrub and metadata-only reads ignore the recovery fields
      case ($urandom_range(15))
        0: mode |= 3 << 4;
        1: mode |= 1 << 4;
        2: mode |= 2 << 4;
        default: ;
      endcase
      return mode;
    endfunction

    // OFS0 of every read the flow can make of a sector of this page type and mode.
    function automatic void read_levels(int ptype, int mode, ref int levels[$]);
      levels.delete();
      levels.push_back(row_level(ptype, 0));
      for (int r = 1; r <= mode_retries(mode); r++) levels.push_back(row_level(ptype, r));
      if (mode_soft_base(mode) != 0)
        for (int i = 0; i < mode_soft_reads(mode); i++)
          levels.push_back(row_level(ptype, (mode_soft_base(mode) + i) % 16));
    endfunction

    // A weak-bit window [lo, hi) that holds the levels of reads lo_read to hi_read and none of
    // the levels listed in outside, whatever the read shift of the NAND model (up to two steps
    // either way).
    function automatic bit weak_window(int levels[$], int lo_read, int hi_read, int outside[$],
                                       output int lo, output int hi);
      lo = levels[lo_read];
      hi = levels[lo_read];
      for (int i = lo_read; i <= hi_read; i++) begin
        if (levels[i] < lo) lo = levels[i];
        if (levels[i] > hi) hi = levels[i];
      end
      lo -= READ_SHIFT;
      hi += READ_SHIFT + 1;
      foreach (outside[i])
        if (levels[outside[i]] + READ_SHIFT >= lo && levels[outside[i]] - READ_SHIFT < hi) return 0;
      return 1;
    endfunction

    // Decoys wrong in read d alone, or no decoys when another read comes too close.
    function automatic int decoy_window(int levels[$], int d, output int lo, output int hi);
      int others[$];
      foreach (levels[i]) if (i != d) others.push_back(i);
      if (!weak_window(levels, d, d, others, lo, hi)) return 0;
      return 1 + $urandom_range(2);
    endfunction

    // Error pattern of one sector aimed at an outcome. Returns the outcome aimed at, which
    // falls back when the mode or the table cannot give the one asked for.
    function automatic int aim_sector(tb_job j, int sector, int want);
      int levels[$];
      int outside[$];
      int t;
      int retries;
      int nsoft;
      int centre;
      int L;
      int lo;
      int hi;
      int stuck;
      int nweak;
      int decoys;
      int decoy_lo;
      int decoy_hi;
      t = mode_t_value(j.mode);
      retries = mode_retries(j.mode);
      nsoft = mode_soft_base(j.mode) != 0 ? mode_soft_reads(j.mode) : 0;
      L = mode_chase_l(j.mode);
      read_levels(j.ptype, j.mode, levels);
      centre = levels.size() - 1;
      if (want == OUT_RETRY && retries == 0) want = OUT_HARD;
      if ((want == OUT_CENTRE || want == OUT_CHASE) && nsoft == 0) want = retries > 0 ? OUT_RETRY : OUT_FAIL;
      case (want)
        OUT_CLEAN: ;
        OUT_HARD: store.sector_errors(j.chan, j.die, j.row, sector, 1 + $urandom_range(t - 1),
                                      $urandom_range(3));
        OUT_RETRY: begin
          int k;
          k = 1 + $urandom_range(retries - 1);
          for (int i = 0; i < k; i++) outside.push_back(i);
          void'(weak_window(levels, k, k, outside, lo, hi));
          stuck = $urandom_range(t);
          soft_sector(j.chan, j.die, j.row, sector, stuck, t + 1 - stuck + $urandom_range(3), lo, hi);
        end
        OUT_CENTRE: begin
          for (int i = 0; i <= retries; i++) outside.push_back(i);
          if (!weak_window(levels, centre, centre, outside, lo, hi)) begin
            fallbacks++;
            return aim_sector(j, sector, retries > 0 ? OUT_RETRY : OUT_FAIL);
          end
          stuck = $urandom_range(t);
          nweak = t + 1 - stuck + $urandom_range(3);
          decoys = decoy_window(levels, centre - 1, decoy_lo, decoy_hi);
          soft_sector(j.chan, j.die, j.row, sector, stuck, nweak, lo, hi,
                      $urandom_range(1) ? decoys : 0, decoy_lo, decoy_hi);
        end
        OUT_CHASE, OUT_FAIL: begin
          bit chase_window;
          for (int i = 0; i <= retries; i++) outside.push_back(i);
          outside.push_back(centre);
          chase_window = nsoft > 0 && weak_window(levels, centre - nsoft + 1, centre - 1, outside, lo, hi);
          if (want == OUT_CHASE && !chase_window) begin
            fallbacks++;
            return aim_sector(j, sector, OUT_CENTRE);
          end
          if (want == OUT_CHASE) begin
            // Weak bits wrong in the centre read alone, decoys in one other soft read
            nweak = 1 + $urandom_range((L > 0 ? L : 3) - 1);
            stuck = t + 1 - nweak;
            if ($urandom_range(3) == 0) begin
              decoys = decoy_window(levels, centre - nsoft + 1 + $urandom_range(nsoft - 2), decoy_lo,
                                    decoy_hi);
              soft_sector(j.chan, j.die, j.row, sector, stuck, nweak, lo, hi, decoys, decoy_lo,
                          decoy_hi);
            end else begin
              soft_sector(j.chan, j.die, j.row, sector, stuck, nweak, lo, hi);
            end
          end else if (chase_window && L > 0 && $urandom_range(1)) begin
            // One weak bit more than Chase can flip
            soft_sector(j.chan, j.die, j.row, sector, t, L + 1, lo, hi);
          end else begin
            stuck = t + 1 + $urandom_range(t + 3);
            soft_sector(j.chan, j.die, j.row, sector, stuck, $urandom_range(4), 100, 101);
          end
        end
        default: ;
      endcase
      return want;
    endfunction

    function automatic int outcome_of_model(int result, int stage, int bits);
      if (result != 0) return OUT_FAIL;
      case (stage)
        STAGE_FIRST: return bits == 0 ? OUT_CLEAN : OUT_HARD;
        STAGE_RETRY: return OUT_RETRY;
        STAGE_SOFT: return OUT_CENTRE;
        default: return OUT_CHASE;
      endcase
    endfunction

    function automatic int pick_outcome(bit big);
      int roll;
      roll = $urandom_range(99);
      if (big) return roll < 80 ? OUT_CLEAN : (roll < 90 ? OUT_HARD : OUT_RETRY + $urandom_range(3));
      if (roll < 15) return OUT_CLEAN;
      if (roll < 30) return OUT_HARD;
      if (roll < 47) return OUT_RETRY;
      if (roll < 64) return OUT_CENTRE;
      if (roll < 84) return OUT_CHASE;
      return OUT_FAIL;
    endfunction

    // A job on a fresh page with every sector aimed at an outcome, checked against the model.
    // One job in big_chance is big.
    function automatic tb_job random_rcv_job(int q, int chan, int die, int ptype, int big_chance = 5);
      tb_job j;
      int nsect;
      int count;
      bit big;
      int row;
      nsect = page_sectors(mode_s_bytes(fw_mode[q][ptype]));
      big = $urandom_range(big_chance - 1) == 0;
      count = big ? 4 + $urandom_range(nsect - 4) : 1 + $urandom_range(3);
      row = soft_page(chan, die, fw_mode[q][ptype]);
      j = make_job(q, chan, die, ptype, row, $urandom_range(nsect - count), count,
                   mode_kind(fw_mode[q][ptype]) == 2 || $urandom_range(3) != 0);
      random_segments(j, 1 + $urandom_range(3));
      for (int i = 0; i < count; i++) begin
        int result;
        int stage;
        int nreads;
        int aimed;
        int got;
        aimed = aim_sector(j, j.first + i, pick_outcome(big));
        if ($urandom_range(2) == 0) begin
          ilc_m_nand_set_sector_meta(j.chan, j.die, j.row, j.first + i, 1 + $urandom_range(2));
          meta_noise_sectors++;
        end
        result = predict(j, j.first + i, stage, nreads);
        got = outcome_of_model(result, stage, pred_bits);
        if (result == 2) begin
          stimulus_errors++;
          tb_error($sformatf("stimulus: tag %0h sector %0d needs more reads than the flow allows",
                             j.tag, j.first + i));
        end
        if (got != aimed) fallbacks++;
        outcome_of[32 * j.id + i] = got;
      end
      return j;
    endfunction

    // Poll until a job of the victims has a sector past its first read, then wait a little more.
    task automatic wait_victim_recovery(tb_job victims[$], int limit = 400_000);
      longint unsigned start;
      bit found;
      start = cycle;
      found = 0;
      while (!found && cycle - start < limit) begin
        tick(256);
        foreach (victims[i]) begin
          sector_read last;
          if (victims[i].done || found) continue;
          for (int s = 0; s < victims[i].count && !found; s++)
            if (outcome_of[32 * victims[i].id + s] >= OUT_RETRY &&
                whole_reads(victims[i], victims[i].first + s, last) >= 2)
              found = 1;
        end
      end
      if (!found) $display("%0d: no victim sector in recovery, cutting anyway", cycle);
      tick($urandom_range(3000));
    endtask

    // Abort, then follow Q_STATE to DISABLED. On a hang, list what the queue still has open.
    task automatic abort_victim(int q, tb_job victims[$], int limit = 200_000);
      int unsigned v;
      longint unsigned start;
      reg_write(q_reg(q, Q_CTRL), 3);
      start = cycle;
      do begin
        // Leave the register port to the completion collector between polls.
        tick(16);
        reg_read(q_reg(q, Q_STATE), v);
        if (cycle - start > limit) begin
          int unsigned head;
          int unsigned tail;
          reg_read(q_reg(q, Q_SQ_HEAD), head);
          reg_read(q_reg(q, Q_CQ_TAIL), tail);
          $display("%0d: queue %0d stays in state %0d, SQ_HEAD %0d, CQ_TAIL %0d", cycle, q, v,
                   head, tail);
          foreach (victims[i]) begin
            string reads;
            if (victims[i].done) continue;
            reads = "";
            for (int s = 0; s < victims[i].count; s++) begin
              sector_read found[$];
              reads = {reads, $sformatf(" sector %0d:", victims[i].first + s)};
              store.reads_of(victims[i].chan, victims[i].die, victims[i].row, victims[i].first + s,
                             victims[i].submit_cycle, found);
              foreach (found[f])
                reads = {reads, $sformatf(" [%0d-%0d bytes %0d-%0d ofs %08h]", found[f].first_cycle,
                                          found[f].last_cycle, found[f].first, found[f].last,
                                          pack_offsets(found[f].ofs))};
            end
            $display("open: tag %0h index %0d chan %0d die %0d row %06h mode %05h, whole reads%s",
                     victims[i].tag, victims[i].sq_index, victims[i].chan, victims[i].die,
                     victims[i].row, victims[i].mode, reads);
          end
          for (int c = 0; c < 4; c++) $display("channel %0d: %0d steps", c, phys[c].steps);
          $fatal(1, "queue %0d stays ABORTING", q);
        end
      end while (v != 0);
    endtask

    // Scrub, metadata-only and reads without retry or soft rows read each sector once.
    function automatic void check_single_reads(tb_job j);
      for (int s = 0; s < j.count; s++) begin
        sector_read found[$];
        int whole;
        int meta;
        int len;
        len = sector_len(j.t(), j.s_bytes());
        whole = 0;
        meta = 0;
        store.reads_of(j.chan, j.die, j.row, j.first + s, j.submit_cycle, found);
        foreach (found[f]) begin
          if (found[f].first == 0 && found[f].last == len - 1) whole++;
          if (found[f].first <= len - 18 && found[f].last >= len - 1) meta++;
        end
        if (meta != 1 || whole != (j.kind() == 2 ? 0 : 1))
          tb_error($sformatf("tag %0h mode %05h sector %0d: %0d whole reads and %0d metadata reads",
                             j.tag, j.mode, j.first + s, whole, meta));
      end
    endfunction

    task automatic t_random_rcv();
      tb_job all[$];
      tb_job victims[$];
      tb_job by_queue[8][$];
      int njobs;
      int nq;
      int cut;
      int victim;
      int run_seed;
      int cap[8];
      int unfetched;
      int cut_status;
      string cut_name;
      if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
      if (!$value$plusargs("jobs=%d", njobs)) njobs = 64;
      // Cut by seed: none, queue abort, channel reset
      if (!$value$plusargs("cut=%d", cut)) cut = run_seed % 3;
      fw_init();
      random_table();
      axi_knobs.set_backpressure(40 + $urandom_range(60), 1 + $urandom_range(24));
      set_chase_share(run_seed % 4 == 0 ? 0 : 1 + $urandom_range(19));
      case ($urandom_range(3))
        0: reg_write(R_DIE_RCV_CAP, 0);
        1: reg_write(R_DIE_RCV_CAP, 1 + $urandom_range(2));
        default: reg_write(R_DIE_RCV_CAP, 8);
      endcase
      nq = 3 + $urandom_range(1);
      cap = '{default: 1};
      for (int q = 0; q < nq; q++) begin
        queue_setup(q, njobs + 1, 2 + $urandom_range(14), 1 + $urandom_range(7),
                    2 + $urandom_range(10));
        cap[q] = $urandom_range(4);
        reg_write(q_reg(q, Q_SOFT_CAP), cap[q]);
        for (int p = 0; p < 4; p++) set_mode(q, p, random_rcv_mode());
        $display("queue %0d: SOFT_CAP %0d, modes %05h %05h %05h %05h", q, cap[q], fw_mode[q][0],
                 fw_mode[q][1], fw_mode[q][2], fw_mode[q][3]);
      end
      case (cut)
        0: cut_name = "none";
        1: cut_name = "queue abort";
        default: cut_name = "channel reset";
      endcase
      $display("CHASE_SHARE %0d, cut %s", chase_share, cut_name);

      // Jobs on every channel and dies 0 to 5, rung per queue at the end
      for (int k = 0; k < njobs; k++) begin
        tb_job j;
        int q;
        q = k < nq ? k : $urandom_range(nq - 1);
        j = random_rcv_job(q, k % 4, $urandom_range(5), $urandom_range(3));
        submit(j, 0);
        all.push_back(j);
        by_queue[q].push_back(j);
      end
      if (stimulus_errors != 0) $fatal(1, "random: %0d stimulus errors", stimulus_errors);
      for (int q = 0; q < nq; q++) ring(q);

      // Cut one queue or one channel while the others run
      if (cut == 1) begin
        victim = $urandom_range(nq - 1);
        cut_status = ST_ABORTED;
        victims = by_queue[victim];
      end else if (cut == 2) begin
        victim = $urandom_range(3);
        cut_status = ST_CHANNEL_RESET;
        foreach (all[i]) if (all[i].chan == victim) victims.push_back(all[i]);
      end
      foreach (victims[i]) begin
        victims[i].alt_status.push_back(cut_status);
        victims[i].timeout_ok = 1;
      end
      unfetched = 0;
      if (cut != 0) begin
        wait_victim_recovery(victims);
        $display("%0d: %s, victim %0d", cycle, cut_name, victim);
        if (cut == 1) begin
          int unsigned head;
          abort_victim(victim, victims);
          tick(100);
          reg_read(q_reg(victim, Q_SQ_HEAD), head);
          foreach (victims[i]) begin
            if (victims[i].sq_index < head) begin
              if (!victims[i].done)
                tb_error($sformatf("queue %0d tag %0h fetched but open when DISABLED", victim,
                                   victims[i].tag));
            end else if (!victims[i].done) begin
              sb.release_job(victims[i]);
              unfetched++;
            end
          end
        end else begin
          chan_reset(victim);
        end
      end
      wait_done(1_500_000);

      // Outcome counts, and one read a sector where the mode does not recover
      foreach (all[i]) begin
        bit was_cut;
        was_cut = cut != 0 && (all[i].status_seen == cut_status || !all[i].done);
        for (int s = 0; s < all[i].count; s++)
          outcome_count[was_cut ? OUT_CUT : outcome_of[32 * all[i].id + s]]++;
        if (!was_cut && !mode_recovers(all[i].mode)) check_single_reads(all[i]);
      end
      $display("sectors by step: clean %0d, hard decode %0d, retry %0d, centre read %0d, Chase %0d, uncorrectable %0d, in cut jobs %0d (%0d aimed elsewhere)",
               outcome_count[OUT_CLEAN], outcome_count[OUT_HARD], outcome_count[OUT_RETRY],
               outcome_count[OUT_CENTRE], outcome_count[OUT_CHASE], outcome_count[OUT_FAIL],
               outcome_count[OUT_CUT], fallbacks);
      $display("retry rows copied from another row %0d, sectors with metadata noise %0d", same_rows,
               meta_noise_sectors);
      if (same_rows == 0 || meta_noise_sectors == 0)
        tb_error("random: no copied retry row or no metadata noise in this seed");
      if (cut != 0) begin
        int ended_cut;
        ended_cut = 0;
        foreach (victims[i]) ended_cut += victims[i].done && victims[i].status_seen == cut_status;
        $display("cut: %0d of %0d victim jobs ended with status %0d, %0d never fetched", ended_cut,
                 victims.size(), cut_status, unfetched);
      end
      check_soft_slots(all, cap);
      check_offset_sets("random");
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "rcv_retry": t_retry();
        "rcv_retry_rows": t_retry_rows();
        "rcv_soft": t_soft();
        "rcv_chase_fail": t_chase_fail();
        "rcv_two_ptypes": t_two_ptypes();
        "rcv_neighbour": t_neighbour();
        "rcv_cap32": t_cap32();
        "rcv_abort": t_abort();
        "rcv_chan_reset": t_chan_reset();
        "rcv_soft_share": t_soft_share();
        "rcv_storm": t_storm();
        "rcv_random": t_random_rcv();
        default: $fatal(1, "unknown test %s", name);
      endcase
      $display("recovery stages seen: first %0d, retry %0d, soft %0d, Chase %0d; failed %0d; largest flip count %0d",
               sb.rcv_stage_count[0], sb.rcv_stage_count[1], sb.rcv_stage_count[2],
               sb.rcv_stage_count[3], sb.rcv_failed, sb.rcv_max_flips);
    endtask

  endclass

endpackage
