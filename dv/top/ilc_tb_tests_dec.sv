package ilc_tb_dec_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_grant_pkg::*;

  // GRANT LOG
  // Filled by ilc_tb_dec_probe, which is bound into ilc_top.
  bit grant_log_on;
  byte unsigned grant_log[$];
  longint unsigned grant_at[$];

  // GALOIS FIELD
  int gf_exp[2 * 16383];
  int gf_log[16384];

  function automatic void gf_init();
    int x;
    x = 1;
    for (int i = 0; i < 16383; i++) begin
      gf_exp[i] = x;
      gf_exp[i + 16383] = x;
      gf_log[x] = i;
      x <<= 1;
      if (x & 'h4000) x ^= 'h4443;
    end
  endfunction

  function automatic int gf_mul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
  endfunction

  function automatic int gf_div(int a, int b);
    if (a == 0) return 0;
    return gf_exp[gf_log[a] + 16383 - gf_log[b]];
  endfunction

  // Model's view of one sector before it is read.
  class sector_plan;
    int sector;
    int nerr;                    // errors placed, -1 for a hand-made or zero image
    int region;
    int bits;                    // model decode: corrections, or -1
    int length;                  // register length of a failed decode, else -1
    int roots;                   // roots within the n positions, -1 when not searched
  endclass

  class tb_tests_dec extends tb_tests;
    tb_job mine[$];
    sector_plan plans[int][$];

    // Counts over the test
    int sectors_planned;
    int planned_fail;
    int planned_miscorrect;
    int class_degree;            // locator longer than t
    int class_roots;             // locator of at most t with fewer roots than its degree
    int class_recheck;           // as many roots as the degree, rejected by the syndrome recheck
    int flip_checked;
    int flip_worst;

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
      gf_init();
    endfunction

    // LOCATOR OF A CODEWORD WITH ERRORS
    // Same register length and Chien search as the specification, to tell why a decode fails.
    function automatic int berlekamp(int t, int synd[72], output int lambda[146]);
      int seq[144];
      int prev[146];
      int temp[146];
      int length;
      int shift;
      int last;
      for (int j = 1; j <= 2 * t; j++)
        seq[j - 1] = (j & 1) ? synd[j >> 1] : gf_mul(seq[j / 2 - 1], seq[j / 2 - 1]);
      lambda = '{default: 0};
      prev = '{default: 0};
      lambda[0] = 1;
      prev[0] = 1;
      length = 0;
      shift = 1;
      last = 1;
      for (int r = 0; r < 2 * t; r++) begin
        int delta;
        int scale;
        delta = seq[r];
        for (int k = 1; k <= length; k++) delta ^= gf_mul(lambda[k], seq[r - k]);
        if (delta == 0) begin
          shift++;
          continue;
        end
        scale = gf_div(delta, last);
        temp = lambda;
        for (int k = shift; k <= 2 * t; k++) lambda[k] ^= gf_mul(scale, prev[k - shift]);
        if (2 * length <= r) begin
          length = r + 1 - length;
          prev = temp;
          last = delta;
          shift = 1;
        end else begin
          shift++;
        end
      end
      return length;
    endfunction

    function automatic int locator(int t, int s, byte unsigned code[MAX_L], output int roots);
      int synd[72];
      int lambda[146];
      int exps[146];
      int steps[146];
      int length;
      int terms;
      int n;
      ilc_m_syndromes(t, s, code, synd);
      length = berlekamp(t, synd, lambda);
      roots = -1;
      if (length > t) return length;

      // Chien search over the n positions
      terms = 0;
      for (int k = 0; k <= length; k++) begin
        if (lambda[k] == 0) continue;
        exps[terms] = gf_log[lambda[k]];
        steps[terms] = k;
        terms++;
      end
      n = 8 * (s + parity_len(t));
      roots = 0;
      for (int i = 0; i < n && roots <= length; i++) begin
        int sum;
        sum = 0;
        for (int m = 0; m < terms; m++) begin
          sum ^= gf_exp[exps[m]];
          exps[m] -= steps[m];
          if (exps[m] < 0) exps[m] += 16383;
        end
        if (sum == 0) roots++;
      end
      return length;
    endfunction

    // A sector of a listed page, at a row from row_base on, whose t+1 to t+8 errors give a
    // register length over t. About one such error pattern in ten thousand exists, so every
    // sector and count of up to 256 rows is tried. Sectors tried and rejected are left clean.
    function automatic bit find_long_locator(int chan, int die, int t, int s, int row_base,
                                             output int row, output int sector, output int nerr);
      byte unsigned stored[MAX_L];
      byte unsigned raw[MAX_L];
      byte unsigned data[1024];
      int p;
      int n;
      data = '{default: 0};
      p = parity_len(t);
      n = 8 * (s + p);
      ilc_m_sector_image(t, s, 0, 0, data, 0, 0, stored);
      for (int k = 0; k < 256; k++) begin
        row = row_base + k;
        ilc_m_nand_set_errors(chan, die, row, 4, 0);
        for (sector = 0; sector < page_sectors(s); sector++) begin
          for (nerr = t + 1; nerr <= t + 8; nerr++) begin
            int synd[72];
            int lambda[146];
            ilc_m_nand_set_sector_errors(chan, die, row, sector, nerr, 0);
            ilc_m_nand_read(chan, die, row, sector, sector_len(t, s), stored, 0, 0, 0, 0, 0, raw);
            synd = '{default: 0};
            for (int b = 0; b < s + p; b++) begin
              byte unsigned diff;
              diff = raw[b] ^ stored[b];
              if (diff == 0) continue;
              for (int m = 0; m < 8; m++) begin
                int i;
                if (!diff[7 - m]) continue;
                i = n - 1 - (8 * b + m);
                for (int j = 0; j < t; j++) synd[j] ^= gf_exp[((2 * j + 1) * i) % 16383];
              end
            end
            if (berlekamp(t, synd, lambda) > t) return 1;
          end
          ilc_m_nand_set_sector_errors(chan, die, row, sector, 0, 0);
        end
      end
      return 0;
    endfunction

    // PLANNING
    // Raw bytes of a sector as the NAND model will return them on the next read.
    function automatic void raw_of(int chan, int die, int row, int sector,
                                   output byte unsigned raw[MAX_L]);
      nand_page pg;
      byte unsigned stored[MAX_L];
      pg = store.find(chan, die, row);
      for (int i = 0; i < pg.len; i++) stored[i] = pg.image[sector][i];
      ilc_m_nand_read(chan, die, row, sector, pg.len, stored, 0, 0, 0, 0, pg.reads, raw);
    endfunction

    // Decode every sector of a job with the model and keep the outcome.
    function automatic void plan_job(tb_job j, int nerr[$], int region[$]);
      int t;
      int s;
      int p;
      t = j.t();
      s = j.s_bytes();
      p = parity_len(t);
      for (int i = 0; i < j.count; i++) begin
        sector_plan sp;
        byte unsigned raw[MAX_L];
        byte unsigned code[MAX_L];
        int positions[72];
        sp = new;
        sp.sector = j.first + i;
        sp.nerr = i < nerr.size() ? nerr[i] : -1;
        sp.region = i < region.size() ? region[i] : 0;
        raw_of(j.chan, j.die, j.row, sp.sector, raw);
        for (int b = 0; b < s + p; b++) code[b] = b < s ? raw[b] : ~raw[b];
        sp.bits = ilc_m_decode(t, s, code, positions);
        sp.length = -1;
        sp.roots = -1;
        sectors_planned++;
        if (sp.bits < 0) begin
          for (int b = 0; b < s + p; b++) code[b] = b < s ? raw[b] : ~raw[b];
          sp.length = locator(t, s, code, sp.roots);
          planned_fail++;
          if (sp.roots < 0) class_degree++;
          else if (sp.roots != sp.length) class_roots++;
          else class_recheck++;
        end
        plans[j.id].push_back(sp);
      end
    endfunction

    // A job is kept for the checks that follow its completion.
    function automatic void track(tb_job j, int nerr[$], int region[$]);
      plan_job(j, nerr, region);
      mine.push_back(j);
    endfunction

    // Within t the model must correct exactly the errors placed, beyond it must fail.
    function automatic void expect_plan(tb_job j, string what);
      foreach (plans[j.id][i]) begin
        sector_plan sp;
        sp = plans[j.id][i];
        if (sp.nerr < 0) continue;
        if (sp.nerr <= j.t() && sp.bits != sp.nerr)
          tb_error($sformatf("%s: model corrects %0d bits of sector %0d with %0d errors (t = %0d)",
                             what, sp.bits, sp.sector, sp.nerr, j.t()));
        if (sp.nerr > j.t() && sp.bits >= 0) begin
          planned_miscorrect++;
          $display("%s: sector %0d with %0d errors (t = %0d) is miscorrected by the model with %0d flips",
                   what, sp.sector, sp.nerr, j.t(), sp.bits);
        end
      end
    endfunction

    // JOBS ON LISTED PAGES
    // Sector first + i gets nerr[i] errors in region[i], and none when region[i] is negative.
    task automatic error_job(int q, int chan, int die, int ptype, int first, int nerr[$],
                             int region[$], output tb_job j, input bit do_ring = 1,
                             input int meta = -1, input int nsegs = 0);
      int row;
      int mode;
      row = new_row();
      mode = fw_mode[q][ptype];
      make_page(chan, die, row, mode, 4, 0);
      foreach (nerr[i])
        if (region[i] >= 0) store.sector_errors(chan, die, row, first + i, nerr[i], region[i]);
      j = make_job(q, chan, die, ptype, row, first, nerr.size(),
                   meta < 0 ? $urandom_range(1) : meta);
      random_segments(j, nsegs == 0 ? 1 + $urandom_range(3) : nsegs);
      track(j, nerr, region);
      submit(j, do_ring);
    endtask

    // Same count of errors in every sector of a job.
    task automatic uniform_job(int q, int chan, int die, int ptype, int first, int count,
                               int nerr, int region, output tb_job j, input bit do_ring = 1);
      int n[$];
      int r[$];
      for (int i = 0; i < count; i++) begin
        n.push_back(nerr);
        r.push_back(region);
      end
      error_job(q, chan, die, ptype, first, n, r, j, do_ring);
    endtask

    function automatic int random_first(int q, int ptype, int count);
      return $urandom_range(page_sectors(mode_s_bytes(fw_mode[q][ptype])) - count);
    endfunction

    // Flash bit b of a sector image, in flash order (bit 7 of byte 0 first).
    function automatic void flip_stored(int chan, int die, int row, int sector, int b);
      nand_page pg;
      pg = store.find(chan, die, row);
      pg.image[sector][b / 8] ^= 8'h80 >> (b % 8);
    endfunction

    // Replace a stored sector by another codeword with `nerr` errors, so that the raw read
    // decodes to data that was never written. The other codeword differs in data bit `bit_d`.
    function automatic void plant_miscorrection(int chan, int die, int row, int sector,
                                                int bit_d, int nerr);
      nand_page pg;
      byte unsigned data[1024];
      byte unsigned parity[126];
      int taken[int];
      int s;
      int p;
      pg = store.find(chan, die, row);
      s = pg.s_bytes;
      p = parity_len(pg.t);
      for (int i = 0; i < s; i++) data[i] = pg.image[sector][i];
      data[bit_d / 8] ^= 8'h80 >> (bit_d % 8);
      ilc_m_bch_parity(pg.t, s, data, parity);
      for (int i = 0; i < s; i++) pg.image[sector][i] = data[i];
      for (int i = 0; i < p; i++) pg.image[sector][s + i] = ~parity[i];
      while (taken.num() < nerr) begin
        int b;
        b = $urandom_range(8 * (s + p) - 1);
        if (b == bit_d || taken.exists(b)) continue;
        taken[b] = 1;
        flip_stored(chan, die, row, sector, b);
      end
    endfunction

    // CHECKS AFTER COMPLETION
    // First whole read of a sector since the job was submitted, as the scoreboard takes it.
    function automatic sector_read data_read_of(tb_job j, int k);
      sector_read found[$];
      int len;
      len = j.s_bytes() + parity_len(j.t());
      store.reads_of(j.chan, j.die, j.row, k, j.submit_cycle, found);
      foreach (found[f]) if (found[f].first == 0 && found[f].last >= len - 1) return found[f];
      return null;
    endfunction

    // Bits that differ between the raw read and the codeword of the delivered data.
    function automatic int delivered_flips(tb_job j, int i, sector_read r);
      byte unsigned data[1024];
      byte unsigned parity[126];
      int s;
      int p;
      int flips;
      s = j.s_bytes();
      p = parity_len(j.t());
      for (int o = 0; o < s; o++) data[o] = mem.read_byte(j.host_addr(i * s + o));
      ilc_m_scramble(j.row, j.first + i, s, data);
      ilc_m_bch_parity(j.t(), s, data, parity);
      flips = 0;
      for (int o = 0; o < s; o++) flips += $countones(data[o] ^ r.raw[o]);
      for (int o = 0; o < p; o++) flips += $countones(parity[o] ^ ~r.raw[s + o]);
      return flips;
    endfunction

    // Every delivered sector is at most t flips from its raw read, and a sector that was not
    // delivered has neither data nor metadata written.
    function automatic void check_delivered(tb_job j);
      int s;
      s = j.s_bytes();
      if (!j.done || j.kind() != 0 || j.desc_error || j.fetch_error || j.seglist_error) return;
      for (int i = 0; i < j.count; i++) begin
        sector_read r;
        bit written;
        if (j.write_error[i]) continue;
        if (j.fail_seen[i]) begin
          written = 0;
          for (int o = 0; o < s; o++) written |= mem.was_written(j.host_addr(i * s + o));
          if (j.meta_en)
            for (int o = 0; o < 16; o++) written |= mem.was_written(j.meta_addr + 16 * i + o);
          if (written)
            tb_error($sformatf("tag %0h sector %0d failed but some of its bytes were written",
                               j.tag, j.first + i));
          continue;
        end
        r = data_read_of(j, j.first + i);
        if (r == null || !mem.was_written(j.host_addr(i * s))) continue;
        begin
          int flips;
          flips = delivered_flips(j, i, r);
          flip_checked++;
          if (flips > flip_worst) flip_worst = flips;
          if (flips > j.t())
            tb_error($sformatf("tag %0h sector %0d delivered %0d bits away from its raw read (t = %0d)",
                               j.tag, j.first + i, flips, j.t()));
        end
      end
    endfunction

    // Status and FAIL bits the test itself predicts, on top of the scoreboard's check.
    function automatic void expect_outcome(tb_job j, string what);
      bit [31:0] fail_want;
      int status_want;
      fail_want = 0;
      foreach (plans[j.id][i]) fail_want[i] = plans[j.id][i].bits < 0;
      status_want = fail_want != 0 ? ST_UNCORRECTABLE : ST_OK;
      if (!j.done) begin
        tb_error($sformatf("%s: tag %0h never completed", what, j.tag));
        return;
      end
      if (j.status_seen != status_want || j.fail_seen != fail_want)
        tb_error($sformatf("%s: tag %0h status %0d FAIL %08h, expected status %0d FAIL %08h",
                           what, j.tag, j.status_seen, j.fail_seen, status_want, fail_want));
    endfunction

    function automatic void report();
      $display("planned sectors %0d, model fails %0d (locator over t %0d, fewer roots than degree %0d, recheck %0d), model miscorrections %0d",
               sectors_planned, planned_fail, class_degree, class_roots, class_recheck,
               planned_miscorrect);
      $display("flip check: %0d delivered sectors, worst %0d flips", flip_checked, flip_worst);
    endfunction

    // MODE TABLE
    // Mode m (0 to 11) is S = m % 2 and TSEL = m / 2 in queue m / 4, page type m % 4.
    task automatic twelve_modes(int kind = 0);
      for (int q = 0; q < 3; q++) queue_setup(q, 32, 32, 1, 8);
      for (int m = 0; m < 12; m++) set_mode(m / 4, m % 4, make_mode(m % 2, m / 2, kind));
    endtask

    function automatic int mode_t(int m);
      return mode_t_value(make_mode(m % 2, m / 2, 0));
    endfunction

    // 1 TO t ERRORS IN EVERY MODE
    task automatic t_dec_modes();
      tb_job j;
      fw_init();
      twelve_modes();
      for (int round = 0; round < 2; round++) begin
        for (int m = 0; m < 12; m++) begin
          int t;
          int n[$];
          int r[$];
          t = mode_t(m);
          n = '{1, t};
          for (int i = 0; i < 6; i++) n.push_back(1 + $urandom_range(t - 1));
          if (round == 1) n.shuffle();
          r = '{8{0}};
          error_job(m / 4, (m + round) % 4, (m / 4 + 3 * round) % 8, m % 4,
                    random_first(m / 4, m % 4, 8), n, r, j);
          expect_plan(j, "modes");
        end
      end
      wait_done();
      foreach (mine[i]) expect_outcome(mine[i], "modes");
    endtask

    // PARITY-ONLY ERRORS AND BOTH ENDS OF THE SHORTENED CODEWORD
    task automatic t_dec_regions();
      tb_job j;
      fw_init();
      twelve_modes();
      for (int m = 0; m < 12; m++) begin
        int t;
        int n[$];
        int r[$];
        t = mode_t(m);
        n = '{1, 1 + $urandom_range(t - 1), t, 1, 2, t, 2 + $urandom_range(t - 2)};
        r = '{1, 1, 1, 2, 2, 2, 2};
        error_job(m / 4, m % 4, 1 + m % 7, m % 4, random_first(m / 4, m % 4, 7), n, r, j);
        expect_plan(j, "regions");
      end

      // Every parity bit that is zero at t = 72, with x^(n-1) and x^0
      for (int m = 10; m < 12; m++) begin
        int hand_bits[3] = '{7, 9, 2};
        int row;
        int s;
        int p;
        int first;
        row = new_row();
        s = mode_s_bytes(fw_mode[m / 4][m % 4]);
        p = parity_len(72);
        first = random_first(m / 4, m % 4, 3);
        make_page(m % 4, 0, row, fw_mode[m / 4][m % 4], 4, 0);
        for (int b = 0; b < 7; b++) flip_stored(m % 4, 0, row, first, 8 * s + b);
        for (int b = 0; b < 7; b++) flip_stored(m % 4, 0, row, first + 1, 8 * s + b);
        flip_stored(m % 4, 0, row, first + 1, 0);
        flip_stored(m % 4, 0, row, first + 1, 8 * (s + p) - 1);
        flip_stored(m % 4, 0, row, first + 2, 8 * s + 3);
        flip_stored(m % 4, 0, row, first + 2, 8 * s + 7);
        j = make_job(m / 4, m % 4, 0, m % 4, row, first, 3, 1);
        random_segments(j, 2);
        track(j, '{-1, -1, -1}, '{0, 0, 0});
        submit(j);
        foreach (plans[j.id][i])
          if (plans[j.id][i].bits != hand_bits[i])
            tb_error($sformatf("regions: model corrects %0d bits in hand-made sector %0d",
                               plans[j.id][i].bits, i));
      end
      wait_done();
      foreach (mine[i]) expect_outcome(mine[i], "regions");
    endtask

    // t+1 TO t+8 ERRORS AND A MISCORRECTION
    task automatic t_dec_beyond();
      tb_job j;
      fw_init();
      twelve_modes();
      for (int m = 0; m < 12; m++) begin
        int t;
        int n[$];
        int r[$];
        t = mode_t(m);
        for (int i = 1; i <= 8; i++) begin
          n.push_back(t + i);
          r.push_back(m < 4 ? 0 : (m < 8 ? i % 3 : 0));
        end
        n.shuffle();
        error_job(m / 4, m % 4, 2 + m % 6, m % 4, random_first(m / 4, m % 4, 8), n, r, j);
        expect_plan(j, "beyond");
      end

      // Locators longer than t, in two modes to keep the search short
      for (int m = 0; m < 8; m += 5) begin
        int row;
        int sector;
        int nerr;
        int first;
        int count;
        int n[$];
        int r[$];
        if (!find_long_locator(m % 4, 5, mode_t(m), mode_s_bytes(fw_mode[m / 4][m % 4]),
                               'hC0_0000 + 'h1000 * m, row, sector, nerr)) begin
          $display("beyond: no locator longer than t found in mode %0d", m);
          continue;
        end
        make_page(m % 4, 5, row, fw_mode[m / 4][m % 4], 4, 0);
        store.sector_errors(m % 4, 5, row, sector, nerr, 0);
        first = sector == 0 ? 0 : sector - 1;
        count = first + 3 > page_sectors(mode_s_bytes(fw_mode[m / 4][m % 4])) ? 2 : 3;
        for (int i = 0; i < count; i++) begin
          n.push_back(first + i == sector ? nerr : 0);
          r.push_back(0);
        end
        j = make_job(m / 4, m % 4, 5, m % 4, row, first, count, 1);
        random_segments(j, 2);
        track(j, n, r);
        submit(j);
        expect_plan(j, "long locator");
      end

      // Good sectors around bad ones in one job
      for (int m = 0; m < 12; m += 5) begin
        int t;
        t = mode_t(m);
        error_job(m / 4, (m + 1) % 4, 7, m % 4, 0, '{t, t + 1, 0, t + 2, 1, t + 3},
                  '{0, 0, -1, 0, 2, 1}, j);
        expect_plan(j, "beyond mixed");
      end

      // Another codeword with t errors in place of the written one
      for (int m = 0; m < 12; m += 3) begin
        int row;
        int t;
        int s;
        t = mode_t(m);
        s = mode_s_bytes(fw_mode[m / 4][m % 4]);
        row = new_row();
        make_page(m % 4, 6, row, fw_mode[m / 4][m % 4], 4, 0);
        plant_miscorrection(m % 4, 6, row, 1, $urandom_range(8 * s - 1), t);
        store.sector_errors(m % 4, 6, row, 2, t, 0);
        j = make_job(m / 4, m % 4, 6, m % 4, row, 0, 3, 1);
        random_segments(j, 1);
        track(j, '{0, -1, t}, '{-1, 0, 0});
        submit(j);
        begin
          nand_page pg;
          byte unsigned raw[MAX_L];
          byte unsigned code[MAX_L];
          int positions[72];
          int bits;
          bit same;
          pg = store.find(m % 4, 6, row);
          raw_of(m % 4, 6, row, 1, raw);
          for (int b = 0; b < s + parity_len(t); b++) code[b] = b < s ? raw[b] : ~raw[b];
          bits = ilc_m_decode(t, s, code, positions);
          ilc_m_scramble(row, 1, s, code);
          same = 1;
          for (int b = 0; b < s; b++) if (code[b] != pg.host[1][b]) same = 0;
          if (bits != t || same)
            tb_error($sformatf("beyond: planted sector decodes with %0d bits to %s data", bits,
                               same ? "the written" : "other"));
          else
            planned_miscorrect++;
        end
      end
      wait_done();
      foreach (mine[i]) expect_outcome(mine[i], "beyond");
      if (class_roots == 0) tb_error("beyond: no locator with fewer roots than its degree");
      if (class_degree == 0) tb_error("beyond: no locator longer than t");
    endtask

    // FAR BEYOND t
    task automatic t_dec_uncorr();
      tb_job j;
      fw_init();
      twelve_modes();
      for (int m = 0; m < 12; m++) begin
        int t;
        int n[$];
        int r[$];
        t = mode_t(m);
        n = '{2 * t, 1 + $urandom_range(t - 1), 3 * t, 0, 100 + $urandom_range(400), t, t + 20};
        r = '{0, 0, 0, -1, 0, 0, 1};
        error_job(m / 4, m % 4, m % 8, m % 4, random_first(m / 4, m % 4, 7), n, r, j);
        expect_plan(j, "uncorrectable");
      end

      // Whole pages with the first and the last sector bad
      for (int m = 0; m < 2; m++) begin
        int n[$];
        int r[$];
        int t;
        t = mode_t(m);
        for (int i = 0; i < page_sectors(mode_s_bytes(fw_mode[0][m])); i++) begin
          n.push_back(i == 0 || i == page_sectors(mode_s_bytes(fw_mode[0][m])) - 1 ? 4 * t :
                      $urandom_range(t));
          r.push_back(0);
        end
        error_job(0, 2 + m, 3, m, 0, n, r, j, 1, 1, 4);
        expect_plan(j, "uncorrectable page");
      end

      // Every sector of a job bad
      uniform_job(1, 1, 6, 3, 0, 5, 200, 0, j);
      wait_done();
      foreach (mine[i]) expect_outcome(mine[i], "uncorrectable");
    endtask

    // SCRUB READS
    task automatic t_dec_scrub();
      tb_job j;
      fw_init();
      twelve_modes(1);
      for (int round = 0; round < 2; round++) begin
        for (int m = 0; m < 12; m++) begin
          int t;
          int n[$];
          int r[$];
          t = mode_t(m);
          n = '{0, 1, t, $urandom_range(t), round ? t + 1 + $urandom_range(7) : $urandom_range(t)};
          r = '{-1, 0, 0, 1 + $urandom_range(2), 0};
          error_job(m / 4, (m + round) % 4, (m + 2 * round) % 8, m % 4,
                    random_first(m / 4, m % 4, 5), n, r, j, 1, round);
          expect_plan(j, "scrub");
        end
      end

      // A page that reads as all zeros
      begin
        int row;
        row = new_row();
        make_page(3, 5, row, fw_mode[1][2], 3, 0);
        j = make_job(1, 3, 5, 2, row, 4, 3, 1);
        random_segments(j, 1);
        track(j, '{-1, -1, -1}, '{0, 0, 0});
        submit(j);
      end
      wait_done();
      foreach (mine[i]) expect_outcome(mine[i], "scrub");
    endtask

    // METADATA DOUBLE ERRORS IN CORRECTED SECTORS
    task automatic t_dec_meta();
      tb_job j;
      fw_init();
      twelve_modes();
      for (int m = 0; m < 12; m++) begin
        int t;
        int n[$];
        int r[$];
        t = mode_t(m);
        n = '{1, t, 1 + $urandom_range(t - 1), 0};
        r = '{3, 3, 3, 3};
        error_job(m / 4, m % 4, (m + 3) % 8, m % 4, random_first(m / 4, m % 4, 4), n, r, j, 1, 1);
        expect_plan(j, "metadata");
      end

      // The same beyond t
      for (int m = 0; m < 12; m += 3) begin
        error_job(m / 4, (m + 1) % 4, (m + 5) % 8, m % 4, random_first(m / 4, m % 4, 2),
                  '{mode_t(m) + 3, 2}, '{3, 3}, j, 1, 1);
        expect_plan(j, "metadata beyond t");
      end

      // Word 1: a double error, a single error, a check-bit error and a triple error
      for (int m = 0; m < 12; m += 4) begin
        int row;
        int s;
        int p;
        int base;
        int t;
        t = mode_t(m);
        s = mode_s_bytes(fw_mode[m / 4][m % 4]);
        p = parity_len(t);
        base = 8 * (s + p);
        row = new_row();
        make_page(m % 4, 4, row, fw_mode[m / 4][m % 4], 4, 0);
        for (int k = 0; k < 4; k++) store.sector_errors(m % 4, 4, row, k, 1 + $urandom_range(t - 1), 0);
        flip_stored(m % 4, 4, row, 0, base + 72 + 5);
        flip_stored(m % 4, 4, row, 0, base + 72 + 40);
        flip_stored(m % 4, 4, row, 1, base + 72 + 17);
        flip_stored(m % 4, 4, row, 2, base + 72 + 66);
        flip_stored(m % 4, 4, row, 3, base + 1);
        flip_stored(m % 4, 4, row, 3, base + 30);
        flip_stored(m % 4, 4, row, 3, base + 63);
        j = make_job(m / 4, m % 4, 4, m % 4, row, 0, 4, 1);
        random_segments(j, 1);
        track(j, '{-1, -1, -1, -1}, '{0, 0, 0, 0});
        submit(j);
      end
      wait_done();
      foreach (mine[i]) expect_outcome(mine[i], "metadata");
    endtask

    // METADATA-ONLY READS IN EVERY MODE
    // Data errors beyond t do not matter to such a read, and a double error in metadata word 0
    // sets META_DBL. The scoreboard checks the words written and the entry.
    task automatic t_dec_meta_only();
      tb_job j;
      fw_init();
      twelve_modes(2);
      for (int m = 0; m < 12; m++) begin
        int t;
        t = mode_t(m);
        error_job(m / 4, m % 4, (m + 1) % 8, m % 4, random_first(m / 4, m % 4, 4),
                  '{1, t + 5, t, 0}, '{3, 0, 0, -1}, j, 1, 1);
      end
      wait_done();
      foreach (mine[i]) begin
        if (!mine[i].done)
          tb_error($sformatf("metadata only: tag %0h never completed", mine[i].tag));
        else if (mine[i].status_seen != ST_OK || mine[i].fail_seen != 0)
          tb_error($sformatf("metadata only: tag %0h status %0d FAIL %08h, expected OK and none",
                             mine[i].tag, mine[i].status_seen, mine[i].fail_seen));
      end
    endtask

    // EVERY BUFFER SLOT HELD
    // Host writes stall while eight queues, two a channel, read whole pages. Every read sector
    // keeps its slot until it is written, so the reads stop once the 12 reserved slots of each
    // channel and the 48 shared ones are full. Two queues are needed on a channel because one
    // queue holds at most RSV_CAP of its reserved slots. The queues' SHARED_CAP adds up to 64.
    task automatic t_dec_slots_full();
      tb_job list[$];
      int held[4];
      int total;
      int last_total;
      int slots;
      longint unsigned still_since;
      slots = 4 * ilc_tb_cover_pkg::DATA_RESERVED + ilc_tb_cover_pkg::DATA_SHARED;
      fw_init();
      for (int q = 0; q < 8; q++) begin
        queue_setup(q, 8, 8, 1, 8);
        reg_write(q_reg(q, Q_SHARED_CAP), 8);
        set_mode(q, 0, make_mode(0, 0, 0));
      end
      axi_knobs.aw_ready_pct = 0;
      axi_knobs.w_ready_pct = 0;
      for (int k = 0; k < 4; k++) begin
        for (int q = 0; q < 8; q++) begin
          tb_job j;
          clean_job(q, q % 4, (q / 4) * 4 + k, 0, j, 32, 1);
          list.push_back(j);
        end
      end

      // Sectors read so far, all of them held, until no new one is read for 8,000 cycles
      last_total = -1;
      still_since = cycle;
      forever begin
        tick(1000);
        held = '{0, 0, 0, 0};
        foreach (list[i])
          for (int k = 0; k < list[i].count; k++)
            if (data_read_of(list[i], list[i].first + k) != null) held[list[i].chan]++;
        total = held.sum();
        if (total != last_total) still_since = cycle;
        last_total = total;
        if (cycle - still_since >= 8000) break;
        if (cycle - still_since > 200_000) $fatal(1, "reads never settle with host writes stalled");
      end
      $display("%0d: host writes stalled, sectors read and held per channel %p, %0d in all", cycle,
               held, total);
      if (total != slots)
        tb_error($sformatf("slots full: %0d sectors read with host writes stalled, expected %0d",
                           total, slots));
      foreach (held[c])
        if (held[c] < ilc_tb_cover_pkg::DATA_RESERVED ||
            held[c] > ilc_tb_cover_pkg::DATA_RESERVED + ilc_tb_cover_pkg::DATA_SHARED)
          tb_error($sformatf("slots full: channel %0d holds %0d slots", c, held[c]));

      axi_knobs.aw_ready_pct = 100;
      axi_knobs.w_ready_pct = 100;
      wait_done();
      foreach (list[i])
        if (list[i].status_seen != ST_OK)
          tb_error($sformatf("slots full: tag %0h status %0d", list[i].tag, list[i].status_seen));
    endtask

    // ALL-ZERO PAGES IN EVERY MODE
    task automatic t_dec_zero_page();
      tb_job j;
      fw_init();
      twelve_modes();
      for (int m = 0; m < 12; m++) begin
        int row;
        int count;
        row = new_row();
        count = 1 + $urandom_range(4);
        make_page(m % 4, 7 - m % 8, row, fw_mode[m / 4][m % 4], 3, 0);
        j = make_job(m / 4, m % 4, 7 - m % 8, m % 4, row, random_first(m / 4, m % 4, count),
                     count, $urandom_range(1));
        random_segments(j, 1 + $urandom_range(2));
        track(j, '{-1}, '{0});
        submit(j);
        foreach (plans[j.id][i])
          if (plans[j.id][i].bits >= 0)
            tb_error($sformatf("zero page: the model decodes an all-zero sector in mode %0d", m));
      end
      wait_done();
      foreach (mine[i]) begin
        expect_outcome(mine[i], "zero page");
        if (mine[i].fail_seen != (64'd1 << mine[i].count) - 1)
          tb_error($sformatf("zero page: tag %0h FAIL %08h", mine[i].tag, mine[i].fail_seen));
      end
    endtask

    // RANDOM MIX
    // With slow_host the memory takes a quarter of the beats and answers late, so corrected
    // sectors wait in the buffer while others are still being decoded.
    task automatic t_dec_random(bit slow_host = 0);
      tb_job j;
      int njobs;
      if (!$value$plusargs("jobs=%d", njobs)) njobs = 48;
      fw_init();
      if (slow_host) axi_knobs.set_backpressure(25, 40);
      else axi_knobs.set_backpressure(50 + $urandom_range(50), 1 + $urandom_range(20));
      for (int q = 0; q < 4; q++) begin
        queue_setup(q, 4 + $urandom_range(12), 3 + $urandom_range(12), 1 + $urandom_range(3),
                    1 + $urandom_range(7));
        for (int p = 0; p < 4; p++)
          set_mode(q, p, make_mode($urandom_range(1), $urandom_range(7),
                                   $urandom_range(7) == 0 ? 1 : 0));
      end
      for (int k = 0; k < njobs; k++) begin
        int q;
        int p;
        int t;
        int count;
        int n[$];
        int r[$];
        q = $urandom_range(3);
        p = $urandom_range(3);
        t = mode_t_value(fw_mode[q][p]);
        count = 1 + $urandom_range(7);
        for (int i = 0; i < count; i++) begin
          int pick;
          pick = $urandom_range(99);
          n.push_back(pick < 20 ? 0 : pick < 80 ? 1 + $urandom_range(t - 1) :
                      pick < 90 ? t + 1 + $urandom_range(7) : t + $urandom_range(3 * t));
          r.push_back(pick < 10 ? -1 : $urandom_range(3));
        end
        error_job(q, $urandom_range(3), $urandom_range(7), p, random_first(q, p, count), n, r, j,
                  $urandom_range(3) == 0, -1, 1 + $urandom_range(4));
      end
      for (int q = 0; q < 4; q++) ring(q);
      wait_done(1_000_000);
      foreach (mine[i]) expect_outcome(mine[i], "random");
    endtask

    // Sectors of the tracked jobs whose first and last host bytes have been written.
    function automatic int sectors_written();
      int n;
      n = 0;
      foreach (mine[i]) begin
        int s;
        s = mine[i].s_bytes();
        for (int k = 0; k < mine[i].count; k++)
          if (mem.was_written(mine[i].host_addr(k * s)) &&
              mem.was_written(mine[i].host_addr(k * s + s - 1))) n++;
      end
      return n;
    endfunction

    // DECODE RATE
    // 1 KiB sectors at t = 40, each with 1 to 40 errors, on four channels.
    task automatic t_dec_rate();
      tb_job j;
      int per_chan;
      int start_sectors;
      int start_completed;
      longint unsigned start_cycle;
      int window;
      real rate;
      bit drained;
      if (!$value$plusargs("jobs=%d", per_chan)) per_chan = 56;
      if (!$value$plusargs("window=%d", window)) window = 50000;
      fw_init();
      for (int c = 0; c < 4; c++) begin
        queue_setup(c, 64, 64, 1, 16);
        set_mode(c, 0, make_mode(1, 3, 0));
      end
      for (int k = 0; k < per_chan; k++) begin
        for (int c = 0; c < 4; c++) begin
          int n[$];
          int r[$];
          for (int i = 0; i < 4; i++) begin
            n.push_back(1 + $urandom_range(39));
            r.push_back(0);
          end
          error_job(c, c, k % 8, 0, 4 * ((k / 8) % 4), n, r, j, 0, 0, 1);
        end
      end
      for (int c = 0; c < 4; c++) ring(c);

      // Steady window from the tenth completion of every channel
      while (sb.completions < 40) tick();
      start_sectors = sectors_written();
      start_completed = sb.checked_sectors;
      start_cycle = cycle;
      for (int c = 0; c < 4; c++) phys[c].start_window();
      tick(window);
      rate = 1000.0 * (sectors_written() - start_sectors) / (cycle - start_cycle);
      drained = 0;
      for (int c = 0; c < 4; c++) begin
        phys[c].stop_window();
        $display("channel %0d bus use %0.1f%%, %0d jobs open", c,
                 100.0 * phys[c].data_cycles / phys[c].window_cycles, sb.open_jobs_of(c));
        if (sb.open_jobs_of(c) == 0) drained = 1;
      end
      if (drained) tb_error("decode rate: a channel ran out of jobs inside the window");
      $display("%0d sectors written and %0d in completions over %0d cycles",
               sectors_written() - start_sectors, sb.checked_sectors - start_completed,
               cycle - start_cycle);
      $display("TARGET dec_sectors_per_kcycle %0.2f 6.5 %s", rate,
               rate >= 6.5 && !drained ? "MET" : "MISSED");
      if (rate < 6.5) tb_error("decode rate target missed");
      wait_done(600_000);
    endtask

    // DECODER GRANTS UNDER WEIGHTS
    // Each queue reads from its own dies of every channel and holds shared buffer slots in
    // proportion to its weight, and queue 0 reads whole pages, so that every queue brings more
    // sectors than its share of the decoder. A queue without dies feeds nothing. Grants come
    // from a probe on u_top.u_pool.o_dec_grant and o_dec_grant_q. The order check reads the
    // pool's request and grant ports through ilc_tb_grant_probe, because no port of the top
    // shows a grant. These are the only internal signals this test reads.
    task automatic grant_feeder(int q, int die_base, int dies, ref bit stop);
      tb_job j;
      int k;
      k = 0;
      if (dies == 0) return;
      while (!stop) begin
        int n[$];
        int r[$];
        for (int i = 0; i < (q == 0 ? 32 : 16); i++) begin
          n.push_back(56 + $urandom_range(16));
          r.push_back(0);
        end
        error_job(q, k % 4, (die_base + (k / 4) % dies) % 8, 0, q == 0 ? 0 : 16 * ((k / 16) % 2),
                  n, r, j, 1, 0, 1);
        k++;
      end
    endtask

    // For every queue, the grants of [from, to) at which it had a sector read at least 64
    // cycles earlier and not yet granted. We take a queue with a sector waiting at 99 % of the
    // grants as saturated.
    function automatic void pending_share(int nq, int from, int to, output int pending[8]);
      longint unsigned reads[8][$];
      int next_read[8];
      int granted[8];
      foreach (mine[i]) begin
        for (int k = 0; k < mine[i].count; k++) begin
          sector_read r;
          r = data_read_of(mine[i], mine[i].first + k);
          if (r != null) reads[mine[i].queue].push_back(r.last_cycle);
        end
      end
      for (int q = 0; q < 8; q++) begin
        reads[q].sort();
        next_read[q] = 0;
        granted[q] = 0;
        pending[q] = 0;
      end
      for (int g = 0; g < to; g++) begin
        for (int q = 0; q < nq; q++) begin
          while (next_read[q] < reads[q].size() && reads[q][next_read[q]] + 64 <= grant_at[g])
            next_read[q]++;
          if (g >= from && next_read[q] > granted[q]) pending[q]++;
        end
        granted[grant_log[g] % 8]++;
      end
    endfunction

    // Four queues with weights 4, 2, 1 and 1 on 4, 2, 1 and 1 dies of each channel, or with
    // +queues=8 eight queues with weights 2, 2 and six of 1 on one die each. +dies, +sq_size,
    // +limit and +shared_slots change the feed of every queue: dies of each channel (taken in
    // turn from the queue's own), submission ring size, OUT_LIMIT per unit of weight and the
    // shared slots dealt out by weight.
    task automatic t_dec_grant();
      int weights[8];
      int die_base[8];
      int dies[8];
      int nq;
      int total;
      int windows;
      int warmup;
      int span;
      int stop_at;
      int sq_size;
      int limit;
      int shared_slots;
      int pending[8];
      bit stop;
      bit saturated;
      real worst;
      string verdict;
      string note;
      longint unsigned start_cycle;
      if (!$value$plusargs("queues=%d", nq)) nq = 4;
      if (nq == 8) begin
        weights = '{2, 2, 1, 1, 1, 1, 1, 1};
        die_base = '{0, 1, 2, 3, 4, 5, 6, 7};
        dies = '{1, 1, 1, 1, 1, 1, 1, 1};
      end else begin
        nq = 4;
        weights = '{4, 2, 1, 1, 1, 1, 1, 1};
        die_base = '{0, 4, 6, 7, 0, 0, 0, 0};
        dies = '{4, 2, 1, 1, 0, 0, 0, 0};
      end
      if ($value$plusargs("dies=%d", dies[0]))
        for (int q = 1; q < nq; q++) dies[q] = dies[0];
      if (!$value$plusargs("sq_size=%d", sq_size)) sq_size = 4;
      if (!$value$plusargs("limit=%d", limit)) limit = 4;
      if (!$value$plusargs("shared_slots=%d", shared_slots)) shared_slots = 48;
      total = 0;
      for (int q = 0; q < nq; q++) total += weights[q];
      if (!$value$plusargs("windows=%d", windows)) windows = 2;
      warmup = 256;
      fw_init();
      for (int q = 0; q < nq; q++) begin
        queue_setup(q, sq_size, 64, weights[q], limit * weights[q]);
        reg_write(q_reg(q, Q_SHARED_CAP), shared_slots * weights[q] / total);
        set_mode(q, 0, make_mode(0, 5, 0));
      end
      grant_log.delete();
      grant_at.delete();
      for (int q = 0; q < 8; q++) order.set_weight(q, q < nq ? weights[q] : 1);
      grant_log_on = 1;
      grant_check_on = $test$plusargs("grant_check");
      start_cycle = cycle;
      stop = 0;
      stop_at = warmup + 4096 * windows + 256;
      if ($value$plusargs("grants=%d", stop_at)) ;
      fork
        grant_feeder(0, die_base[0], dies[0], stop);
        grant_feeder(1, die_base[1], dies[1], stop);
        grant_feeder(2, die_base[2], dies[2], stop);
        grant_feeder(3, die_base[3], dies[3], stop);
        grant_feeder(4, die_base[4], dies[4], stop);
        grant_feeder(5, die_base[5], dies[5], stop);
        grant_feeder(6, die_base[6], dies[6], stop);
        grant_feeder(7, die_base[7], dies[7], stop);
        begin
          while (grant_log.size() < stop_at) begin
            tick(500);
            if ((cycle - start_cycle) % 20000 < 500)
              $display("%0d: %0d grants, %0d completions, %0d jobs open", cycle, grant_log.size(),
                       sb.completions, sb.open_jobs());
            if (cycle - start_cycle > 500_000 * (windows + 1)) break;
          end
          stop = 1;
          span = grant_log.size();
        end
      join
      grant_log_on = 0;
      grant_check_on = 0;
      $display("%0d grants in %0d cycles (%0.2f per 1,000 cycles)", span,
               grant_at[span - 1] - grant_at[0], 1000.0 * span / (grant_at[span - 1] - grant_at[0] + 1));
      for (int b = 0; 512 * (b + 1) <= span; b++) begin
        int got[8];
        string line;
        got = '{8{0}};
        for (int g = 512 * b; g < 512 * (b + 1); g++) got[grant_log[g] % 8]++;
        line = "";
        for (int q = 0; q < nq; q++) line = {line, $sformatf(" %0d", got[q])};
        $display("grants %0d to %0d:%s", 512 * b, 512 * b + 511, line);
      end
      wait_done(1_000_000);

      // Every window of 4,096 grants between the warm-up and the end of the feed, sliding by 64
      pending_share(nq, warmup, span, pending);
      saturated = 1;
      for (int q = 0; q < nq; q++) begin
        $display("queue %0d had a sector waiting at %0.1f%% of the grants after the warm-up", q,
                 100.0 * pending[q] / (span - warmup));
        if (100 * pending[q] < 99 * (span - warmup)) saturated = 0;
      end
      worst = 0.0;
      for (int start = warmup; start + 4096 <= span; start += 64) begin
        int got[8];
        got = '{8{0}};
        for (int g = start; g < start + 4096; g++) begin
          if (grant_log[g] >= nq) tb_error($sformatf("grant to queue %0d", grant_log[g]));
          got[grant_log[g] % 8]++;
        end
        for (int q = 0; q < nq; q++) begin
          real error;
          real share;
          share = 4096.0 * weights[q] / total;
          error = 100.0 * (got[q] - share) / share;
          if (error < 0) error = -error;
          if (error > worst) worst = error;
        end
      end

      // Short windows, where a weighted round-robin stays within a grant or two of the weights
      // and an arbiter that follows arrival order does not
      begin
        real short_worst;
        short_worst = 0;
        for (int start = warmup; start + 64 <= span; start++) begin
          int got[8];
          got = '{8{0}};
          for (int g = start; g < start + 64; g++) got[grant_log[g] % 8]++;
          for (int q = 0; q < nq; q++) begin
            real off;
            off = got[q] - 64.0 * weights[q] / total;
            if (off < 0) off = -off;
            if (off > short_worst) short_worst = off;
          end
        end
        $display("64-grant windows: a queue is at most %0.1f grants from its weighted share",
                 short_worst);
      end
      // Order of every grant against the reference, from the pool's ports
      if ($test$plusargs("grant_check")) begin
        order.report("grant order");
        if (order.wrong != 0)
          tb_error($sformatf("%0d decoder grants out of weighted round-robin order",
                             order.wrong));
        if (order.grants == 0) tb_error("the grant probe saw no grant");
      end
      verdict = (span >= warmup + 4096 * windows && worst <= 5.0 && saturated) ? "MET" : "MISSED";
      note = saturated ? "" : ", not every queue saturated";
      $display("TARGET dec_grant_weight_error_pct %0.2f 5 %s (%0d queues, %0d whole 4,096-grant windows%s)",
               worst, verdict, nq, (span - warmup) / 4096, note);
      if (span < warmup + 4096 * windows)
        tb_error($sformatf("%0d whole windows, %0d needed", (span - warmup) / 4096, windows));
      if (worst > 5.0) tb_error($sformatf("grant error %0.2f%% above 5%%", worst));
      for (int q = 0; q < nq; q++)
        if (100 * pending[q] < 99 * (span - warmup))
          tb_error($sformatf("queue %0d saturated at %0.1f%% of grants, 99%% needed", q,
                             100.0 * pending[q] / (span - warmup)));
    endtask

    task automatic run_test(string name);
      case (name)
        "dec_modes": t_dec_modes();
        "dec_regions": t_dec_regions();
        "dec_beyond": t_dec_beyond();
        "dec_uncorr": t_dec_uncorr();
        "dec_scrub": t_dec_scrub();
        "dec_meta": t_dec_meta();
        "dec_meta_only": t_dec_meta_only();
        "dec_slots_full": t_dec_slots_full();
        "dec_zero_page": t_dec_zero_page();
        "dec_random": t_dec_random();
        "dec_slow_host": t_dec_random(1);
        "dec_rate": t_dec_rate();
        "dec_grant": t_dec_grant();
        default: begin
          super.run_test(name);
          return;
        end
      endcase
      foreach (mine[i]) check_delivered(mine[i]);
      report();
    endtask

  endclass

endpackage

`ifdef ILC_TB_GRANT_PROBE
// Decoder grants of the pool, recorded for the weight target.
module ilc_tb_dec_probe (
  input logic       clk,
  input logic       rst_n,
  input logic       grant,
  input logic [2:0] grant_q
);
  always @(posedge clk) begin
    if (rst_n && ilc_tb_dec_pkg::grant_log_on && grant === 1'b1) begin
      ilc_tb_dec_pkg::grant_log.push_back(8'(grant_q));
      ilc_tb_dec_pkg::grant_at.push_back(ilc_tb_env_pkg::cycle);
    end
  end
endmodule

bind ilc_top ilc_tb_dec_probe u_dec_probe (
  .clk     (i_clk),
  .rst_n   (i_rst_n),
  .grant   (u_pool.o_dec_grant),
  .grant_q (u_pool.o_dec_grant_q)
);
`endif
