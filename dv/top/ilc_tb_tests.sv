// Firmware-like sequences and the tests built on them.
package ilc_tb_test_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_axil_pkg::*;

  class tb_tests;
    virtual ilc_tb_ctl_if vif;
    axil_master csr;

    function new(virtual ilc_tb_ctl_if vif);
      this.vif = vif;
      csr = new(vif);
    endfunction

    task automatic tick(int n = 1);
      repeat (n) @(posedge vif.clk);
    endtask

    // FIRMWARE STATE
    int unsigned fw_sq_base[8];
    int fw_sq_size[8];
    int fw_sq_tail[8];
    int unsigned fw_cq_base[8];
    int fw_cq_size[8];
    int fw_cq_head[8];
    bit fw_live[8];
    bit fw_hold[8];
    int fw_mode[8][4];
    bit collect_on;
    int unsigned heap = 32'h1000_0000;
    int next_row = 'h100;
    int seed;
    string test_name;

    // REGISTER ACCESS
    task automatic reg_write(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hF);
      int unsigned q;
      if (addr == R_IRQ_MASK) sb.irq_mask = data[15:0];
      sb.xor_register_write(addr, data);
      if (addr >= 'h100 && addr < 'h300 && (addr & 'h3F) == Q_CQ_HEAD)
        sb.cq_head_written((addr - 'h100) / 'h40, data);
      csr.write(16'(addr), data, strb);
      if (addr == R_IRQ_STATUS) sb.irq_cleared(data[15:0]);
    endtask

    task automatic reg_read(int unsigned addr, output int unsigned data);
      longint unsigned issued;
      logic [31:0] value;
      issued = cycle;
      csr.read(16'(addr), value);
      data = value;
      if (addr == R_IRQ_STATUS) sb.irq_read(data[15:0], issued);
      if (addr >= 'h100 && addr < 'h300 && (addr & 'h3F) == Q_CQ_TAIL && fw_live[(addr - 'h100) / 'h40])
        sb.cq_tail_read((addr - 'h100) / 'h40, data, issued);
    endtask

    task automatic reg_expect(int unsigned addr, int unsigned value, string what);
      int unsigned got;
      reg_read(addr, got);
      if (got != value) tb_error($sformatf("%s: register %04h reads %08h, expected %08h", what, addr,
                                           got, value));
    endtask

    // MICROCODE
    function automatic int unsigned uinstr(int op, int src, int imm);
      return (op << 28) | (src << 24) | (imm & 'hFFFF);
    endfunction

    task automatic load_ucode();
      int unsigned prog[$];
      int unsigned v;
      // Array read at 0, data-out at 16, set offset at 32, die reset at 48
      prog = '{uinstr(1, 0, 'h00), uinstr(2, 1, 0), uinstr(2, 2, 0), uinstr(2, 3, 0),
               uinstr(2, 4, 0), uinstr(2, 5, 0), uinstr(1, 0, 'h30), uinstr(5, 0, 0), 0};
      for (int i = 0; i < prog.size(); i++) reg_write(ucode_reg(i), prog[i]);
      prog = '{uinstr(1, 0, 'h05), uinstr(2, 1, 0), uinstr(2, 2, 0), uinstr(1, 0, 'hE0),
               uinstr(4, 0, 16), uinstr(6, 0, 0), 0};
      for (int i = 0; i < prog.size(); i++) reg_write(ucode_reg(16 + i), prog[i]);
      prog = '{uinstr(1, 0, 'hEF), uinstr(2, 0, 'h89), uinstr(3, 6, 0), uinstr(3, 7, 0),
               uinstr(3, 8, 0), uinstr(3, 9, 0), uinstr(5, 0, 0), 0};
      for (int i = 0; i < prog.size(); i++) reg_write(ucode_reg(32 + i), prog[i]);
      prog = '{uinstr(1, 0, 'hFF), uinstr(5, 0, 0), 0};
      for (int i = 0; i < prog.size(); i++) reg_write(ucode_reg(48 + i), prog[i]);
      reg_write(R_UCODE_ENTRY, (48 << 24) | (32 << 16) | (16 << 8) | 0);
      reg_read(ucode_reg(6), v);
      if (v != uinstr(1, 0, 'h30)) tb_error($sformatf("microcode word 6 reads %08h", v));
    endtask

    task automatic wait_chan_idle();
      int unsigned v;
      int n;
      n = 0;
      do begin
        reg_read(R_CHAN_STATUS, v);
        if (++n > 2000) $fatal(1, "CHAN_STATUS stays %08h", v);
      end while (v != 0);
    endtask

    task automatic fw_init(int die_timeout = 'h000F_FFFF);
      int unsigned v;
      reg_expect(R_ID, ID_VALUE, "ID");
      wait_chan_idle();
      load_ucode();
      reg_write(R_DIE_TIMEOUT, die_timeout);
      for (int p = 0; p < 4; p++) reg_write(retry_reg(p, 0), 0);
      for (int q = 0; q < 8; q++) begin
        for (int p = 0; p < 4; p++) fw_mode[q][p] = 0;
        fw_live[q] = 0;
        fw_hold[q] = 0;
      end
      reg_write(R_IRQ_MASK, 'h00FF);
    endtask

    task automatic set_mode(int q, int ptype, int mode);
      reg_write(mode_reg(q, ptype), mode);
      fw_mode[q][ptype] = mode;
    endtask

    // MEMORY LAYOUT
    function automatic int unsigned alloc(int unsigned size, int unsigned align, int slack = 64);
      int unsigned a;
      a = (heap + align - 1) / align * align;
      heap = a + size + slack;
      return a;
    endfunction

    function automatic int new_row();
      next_row += 1 + $urandom_range(40);
      return next_row & 'hFF_FFFF;
    endfunction

    task automatic queue_setup(int q, int sq_size, int cq_size, int weight = 1, int limit = 8);
      int unsigned sq_b;
      int unsigned cq_b;
      sq_b = alloc(32 * sq_size, 4096);
      cq_b = alloc(32 * cq_size, 32);
      reg_write(q_reg(q, Q_SQ_BASE), sq_b);
      reg_write(q_reg(q, Q_SQ_SIZE), sq_size);
      reg_write(q_reg(q, Q_CQ_BASE), cq_b);
      reg_write(q_reg(q, Q_CQ_SIZE), cq_size);
      reg_write(q_reg(q, Q_WEIGHT), weight);
      reg_write(q_reg(q, Q_OUT_LIMIT), limit);
      fw_sq_base[q] = sq_b;
      fw_sq_size[q] = sq_size;
      fw_sq_tail[q] = 0;
      fw_cq_base[q] = cq_b;
      fw_cq_size[q] = cq_size;
      fw_cq_head[q] = 0;
      fw_hold[q] = 0;
      for (int i = 0; i < 32 * cq_size; i++) mem.poke(cq_b + i, 0);
      sb.queue_enabled(q, sq_b, sq_size, cq_b, cq_size);
      fw_live[q] = 1;
      reg_write(q_reg(q, Q_CTRL), 1);
      reg_expect(q_reg(q, Q_STATE), 1, "queue enable");
    endtask

    // JOBS
    function automatic tb_job make_job(int q, int chan, int die, int ptype, int row, int first,
                                       int count, bit meta_en);
      tb_job j;
      j = sb.new_job();
      j.queue = q;
      j.tag = j.id & 'hFFFF;
      j.chan = chan;
      j.die = die;
      j.ptype = ptype;
      j.row = row;
      j.first = first;
      j.count = count;
      j.meta_en = meta_en;
      j.mode = fw_mode[q][ptype];
      j.meta_addr = meta_en ? alloc(16 * count, 16) : 0;
      return j;
    endfunction

    // Split the job's data into nsegs segments of random length at random alignment.
    function automatic void random_segments(tb_job j, int nsegs);
      int total;
      int left;
      total = j.count * j.s_bytes();
      if (nsegs > total) nsegs = total;
      left = total;
      j.seg_base.delete();
      j.seg_len.delete();
      for (int i = 0; i < nsegs; i++) begin
        int len;
        int extra;
        len = (i == nsegs - 1) ? left : 1 + $urandom_range(left - (nsegs - i));
        if (len > left - (nsegs - i - 1)) len = left - (nsegs - i - 1);
        extra = (i == nsegs - 1 && $urandom_range(3) == 0) ? $urandom_range(40) : 0;
        j.seg_base.push_back(alloc(len + extra, 1, 16 + $urandom_range(48)) + $urandom_range(15));
        heap += 16;
        j.seg_len.push_back(len + extra);
        left -= len;
      end
      j.nsegs = nsegs;
      j.seg_addr = alloc(8 * nsegs, 8);
    endfunction

    function automatic void write_seglist(tb_job j);
      foreach (j.seg_base[i]) begin
        mem.poke32(j.seg_addr + 8 * i, j.seg_base[i]);
        mem.poke32(j.seg_addr + 8 * i + 4, j.seg_len[i]);
      end
    endfunction

    function automatic void make_page(int chan, int die, int row, int mode, int err_mode = 2,
                                      int param = 0);
      void'(store.write_page(chan, die, row, mode_t_value(mode), mode_s_bytes(mode), err_mode,
                             param));
    endfunction

    // Write the descriptor at the queue's tail and optionally ring the doorbell.
    task automatic submit(tb_job j, bit do_ring = 1);
      int q;
      int unsigned head;
      int n;
      q = j.queue;
      n = 0;
      forever begin
        reg_read(q_reg(q, Q_SQ_HEAD), head);
        if ((fw_sq_tail[q] + 1) % fw_sq_size[q] != head) break;
        ring(q);
        tick(20);
        if (++n > 20000) $fatal(1, "queue %0d submission ring stays full", q);
      end
      j.sq_index = fw_sq_tail[q];
      j.pack();
      for (int w = 0; w < 8; w++)
        mem.poke32(fw_sq_base[q] + 32 * j.sq_index + 4 * w, w < 5 ? j.desc[w] : $urandom);
      if (!j.fetch_error) write_seglist(j);
      if ($test$plusargs("verbose")) begin
        string segs;
        segs = "";
        foreach (j.seg_base[i]) segs = {segs, $sformatf(" %08h+%0d", j.seg_base[i], j.seg_len[i])};
        $display("%0d: job tag %0h q %0d index %0d chan %0d die %0d row %06h first %0d count %0d mode %05h meta %0d@%08h list %08h:%s",
                 cycle, j.tag, q, j.sq_index, j.chan, j.die, j.row, j.first, j.count, j.mode,
                 j.meta_en, j.meta_addr, j.seg_addr, segs);
      end
      sb.submitted(j);
      fw_sq_tail[q] = (fw_sq_tail[q] + 1) % fw_sq_size[q];
      if (do_ring) reg_write(q_reg(q, Q_SQ_TAIL), fw_sq_tail[q]);
    endtask

    task automatic ring(int q);
      reg_write(q_reg(q, Q_SQ_TAIL), fw_sq_tail[q]);
    endtask

    // A clean job of random shape on a fresh page.
    task automatic clean_job(int q, int chan, int die, int ptype, output tb_job j,
                             input int count = 0, input int nsegs = 0, input bit do_ring = 1,
                             input int err_mode = 2, input int param = 0);
      int row;
      int nsect;
      int first;
      int mode;
      row = new_row();
      mode = fw_mode[q][ptype];
      nsect = page_sectors(mode_s_bytes(mode));
      if (count == 0) count = 1 + $urandom_range(nsect - 1);
      first = $urandom_range(nsect - count);
      make_page(chan, die, row, mode, err_mode, param);
      j = make_job(q, chan, die, ptype, row, first, count,
                   mode_kind(mode) == 2 || ($urandom_range(1) && !$test$plusargs("no_meta")));
      random_segments(j, nsegs == 0 ? 1 + $urandom_range(3) : nsegs);
      submit(j, do_ring);
    endtask

    // COMPLETION COLLECTION
    task automatic collector();
      forever begin
        int unsigned v;
        tick(48);
        if (!collect_on) continue;
        for (int q = 0; q < 8; q++) begin
          if (!fw_live[q] || fw_hold[q] || !collect_on) continue;
          reg_read(q_reg(q, Q_CQ_TAIL), v);
          if (v != fw_cq_head[q] && v < fw_cq_size[q]) begin
            fw_cq_head[q] = v;
            reg_write(q_reg(q, Q_CQ_HEAD), v);
          end
        end
        if (!collect_on) continue;
        reg_read(R_IRQ_STATUS, v);
        if (v[7:0] != 0) reg_write(R_IRQ_STATUS, v & 'hFF);
      end
    endtask

    task automatic wait_done(int limit = 400_000, string what = "jobs");
      longint unsigned start;
      start = cycle;
      while (sb.open_jobs() != 0) begin
        tick();
        if (cycle - start > limit) begin
          foreach (sb.jobs[id])
            $display("open job: queue %0d index %0d tag %0h chan %0d die %0d row %06h count %0d",
                     sb.jobs[id].queue, sb.jobs[id].sq_index, sb.jobs[id].tag, sb.jobs[id].chan,
                     sb.jobs[id].die, sb.jobs[id].row, sb.jobs[id].count);
          $fatal(1, "%s: %0d jobs still open after %0d cycles", what, sb.open_jobs(), limit);
        end
      end
    endtask

    task automatic wait_queue_done(int q, int limit = 400_000);
      longint unsigned start;
      start = cycle;
      while (sb.open_jobs_of(q) != 0) begin
        tick();
        if (cycle - start > limit) $fatal(1, "queue %0d: jobs still open", q);
      end
    endtask

    task automatic stop_collector();
      collect_on = 0;
      while (csr.write_busy || csr.read_busy) tick();
    endtask

    task automatic block_reset(int cycles = 16);
      vif.rst_n <= 1'b0;
      tick(cycles);
      sb.block_reset();
      for (int q = 0; q < 8; q++) fw_live[q] = 0;
      vif.rst_n <= 1'b1;
    endtask


    // CLEAN READS
    task automatic t_clean1();
      tb_job j;
      fw_init();
      queue_setup(0, 8, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      clean_job(0, 0, 0, 0, j, 8, 1);
      wait_done(200_000, "first job");
      clean_job(0, 0, 1, 0, j, 32, 3);
      clean_job(0, 0, 0, 0, j, 1, 1);
      wait_done();
    endtask

    // Every (S, t) mode on four channels, then one scrub and one metadata-only job per channel.
    task automatic t_clean4_modes();
      tb_job j;
      fw_init();
      for (int q = 0; q < 4; q++) queue_setup(q, 16, 16, 1, 8);
      for (int m = 0; m < 12; m++) set_mode(m / 4, m % 4, make_mode(m % 2, m / 2, 0));
      set_mode(3, 0, make_mode(0, 1, 1));
      set_mode(3, 1, make_mode(1, 3, 2));
      for (int round = 0; round < 2; round++) begin
        for (int m = 0; m < 12; m++)
          clean_job(m / 4, (m + round) % 4, (m / 4 + 3 * round) % 8, m % 4, j);
      end
      for (int c = 0; c < 4; c++) begin
        clean_job(3, c, 7, 0, j);
        clean_job(3, c, 6, 1, j);
      end
      wait_done();
    endtask

    // HOST SEGMENTS
    task automatic t_segments();
      tb_job j;
      int row;
      int unsigned list[$];
      int lens[$];
      int mode;
      nand_page page;
      byte unsigned want[int unsigned];
      fw_init();
      queue_setup(0, 8, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(0, 1, make_mode(1, 5, 0));
      set_mode(0, 2, make_mode(0, 3, 0));

      // Three overlapping odd segments, then the rest across a 4 KiB boundary
      row = new_row();
      mode = fw_mode[0][0];
      make_page(0, 0, row, mode);
      j = make_job(0, 0, 0, 0, row, 5, 2, 1);
      j.seg_base = '{32'h40FF_FE30, 32'h40FF_FE32, 32'h40FF_FE31, 32'h40FF_F001, 32'h4100_0F80};
      j.seg_len = '{9, 5, 7, 491, 600};
      j.nsegs = 5;
      j.seg_addr = 32'h4200_0FF0;
      j.meta_addr = 32'h4300_0FF0;
      submit(j);
      wait_done();
      page = store.find(0, 0, row);
      for (int o = 0; o < 21; o++) want[j.host_addr(o)] = page.host[5][o];
      foreach (want[a]) begin
        if (mem.read_byte(a) != want[a])
          tb_error($sformatf("odd segments: byte at %08h is %02h, expected %02h", a,
                             mem.read_byte(a), want[a]));
      end
      if (want.num() != 9) tb_error($sformatf("odd segments cover %0d bytes", want.num()));

      // Sixteen segments, each across a 4 KiB boundary
      row = new_row();
      make_page(1, 2, row, fw_mode[0][1]);
      j = make_job(0, 1, 2, 1, row, 3, 3, 1);
      for (int i = 0; i < 16; i++) begin
        j.seg_base.push_back(32'h4400_0000 + 32'h1000 * (i + 1) - 100 + i);
        j.seg_len.push_back(192);
      end
      j.nsegs = 16;
      j.seg_addr = 32'h4500_0F88;
      submit(j);

      // One segment over several 4 KiB pages at an odd address
      row = new_row();
      make_page(2, 1, row, fw_mode[0][2]);
      j = make_job(0, 2, 1, 2, row, 0, 32, 1);
      j.seg_base = '{32'h4600_0FF7};
      j.seg_len = '{32 * 512 + 3};
      j.nsegs = 1;
      j.seg_addr = alloc(8, 8);
      submit(j);

      // Random shapes
      for (int k = 0; k < 6; k++) clean_job(0, k % 4, 3 + k % 4, k % 3, j, 0, 1 + $urandom_range(15));
      wait_done();
    endtask

    // RINGS
    task automatic t_rings();
      tb_job j;
      int unsigned v;
      fw_init();
      queue_setup(0, 4, 4);
      queue_setup(1, 2, 3);
      queue_setup(2, 5, 2);
      queue_setup(3, 8, 8);
      for (int q = 0; q < 4; q++) set_mode(q, 0, make_mode(0, 0, 0));

      // Wrap the SQ and CQ of queues 0 and 1 several times
      for (int k = 0; k < 14; k++) clean_job(0, k % 4, k % 8, 0, j, 1 + $urandom_range(3), 1);
      for (int k = 0; k < 7; k++) clean_job(1, (k + 1) % 4, (k + 3) % 8, 0, j, 1 + $urandom_range(3), 1);
      wait_done();

      // Queue 2 keeps a full CQ while queue 3 completes
      fw_hold[2] = 1;
      for (int k = 0; k < 3; k++) clean_job(2, k, 0, 0, j, 2, 1);
      for (int k = 0; k < 8; k++) clean_job(3, k % 4, 1 + k % 4, 0, j, 4, 1);
      wait_queue_done(3);
      tick(3000);
      if (sb.open_jobs_of(2) != 2)
        tb_error($sformatf("full CQ: queue 2 has %0d open jobs, expected 2", sb.open_jobs_of(2)));
      reg_read(q_reg(2, Q_CQ_TAIL), v);
      if (v != 1) tb_error($sformatf("full CQ: queue 2 CQ_TAIL %0d, expected 1", v));
      fw_hold[2] = 0;
      wait_done();
    endtask

    // DESCRIPTOR CHECKS
    task automatic desc_error_job(int what);
      tb_job j;
      int row;
      int ptype;
      int first;
      int count;
      int s;
      ptype = what == 3 ? 1 : 0;
      s = mode_s_bytes(fw_mode[0][ptype]);
      row = new_row();
      make_page(what % 4, what % 8, row, fw_mode[0][ptype]);
      first = 0;
      count = 2;
      case (what)
        0: count = 0;
        1: count = 33;
        2: begin first = 30; count = 4; end
        3: begin first = 10; count = 8; end
        default: ;
      endcase
      j = make_job(0, what % 4, what % 8, ptype, row, first, count, what == 7);
      j.desc_error = 1;
      j.seg_base = '{alloc(s * 2, 16), alloc(s * 2, 16)};
      j.seg_len = '{s, s};
      j.nsegs = 2;
      j.seg_addr = alloc(16, 8);
      case (what)
        4: j.nsegs = 0;
        5: begin
          j.nsegs = 17;
          j.seg_base.delete();
          j.seg_len.delete();
          for (int i = 0; i < 17; i++) begin
            j.seg_base.push_back(alloc(64, 16));
            j.seg_len.push_back(64);
          end
          j.seg_addr = alloc(8 * 17, 8);
        end
        6: j.seg_addr = alloc(24, 8) + 4;
        7: j.meta_addr = alloc(48, 16) + 8;
        8: j.seg_len = '{0, 2 * s};
        9: j.seg_len = '{s, s - 1};
        default: ;
      endcase
      submit(j);
    endtask

    task automatic t_desc_err();
      tb_job j;
      fw_init();
      queue_setup(0, 16, 16);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(0, 1, make_mode(1, 1, 0));
      for (int what = 0; what < 10; what++) begin
        desc_error_job(what);
        clean_job(0, what % 4, (what + 1) % 8, 0, j, 2, 1);
      end
      wait_done();
    endtask

    // AXI BACKPRESSURE AND ERRORS
    task automatic t_axi_err();
      tb_job j;
      tb_job late;
      int unsigned v;
      int row;
      fw_init();
      for (int q = 0; q < 6; q++) begin
        queue_setup(q, 8, 8);
        set_mode(q, 0, make_mode(0, 0, 0));
        set_mode(q, 1, make_mode(1, 2, 0));
      end

      // Backpressure and slow responses
      axi_knobs.set_backpressure(25, 40);
      for (int k = 0; k < 12; k++) clean_job(0, k % 4, k % 8, k % 2, j, 0, 1 + $urandom_range(5));
      wait_done();
      axi_knobs.set_backpressure(80, 10);

      // Descriptor read error halts queue 1
      row = new_row();
      make_page(0, 0, row, fw_mode[1][0]);
      j = make_job(1, 0, 0, 0, row, 0, 1, 0);
      j.fetch_error = 1;
      random_segments(j, 1);
      mem.add_error(fw_sq_base[1], fw_sq_base[1] + 31, 1, 0);
      submit(j);
      wait_queue_done(1);
      mem.clear_errors();
      reg_expect(q_reg(1, Q_STATE), 3, "fetch error halts the queue");
      reg_read(R_ERR_STATUS, v);
      if (!v[1]) tb_error($sformatf("fetch error: ERR_STATUS %08h", v));
      reg_read(R_IRQ_STATUS, v);
      if (!v[9]) tb_error($sformatf("fetch error: IRQ_STATUS %08h", v));
      reg_read(q_reg(1, Q_SQ_HEAD), v);
      clean_job(1, 1, 1, 0, late);
      tick(2000);
      reg_expect(q_reg(1, Q_SQ_HEAD), v, "halted queue fetches nothing");
      if (late.done) tb_error($sformatf("halted queue completed a later job"));
      reg_write(q_reg(1, Q_CTRL), 0);
      tick(50);
      reg_expect(q_reg(1, Q_STATE), 0, "halted queue disabled");
      sb.release_job(late);
      reg_write(R_ERR_STATUS, 'h2);
      reg_write(R_IRQ_STATUS, 'h200);

      // Segment list read error
      row = new_row();
      make_page(1, 2, row, fw_mode[2][0]);
      j = make_job(2, 1, 2, 0, row, 4, 3, 1);
      j.seglist_error = 1;
      random_segments(j, 2);
      mem.add_error(j.seg_addr, j.seg_addr + 15, 1, 0);
      submit(j);
      wait_done();
      mem.clear_errors();

      // Data write error on sector 1 of four
      row = new_row();
      make_page(2, 3, row, fw_mode[0][0]);
      j = make_job(0, 2, 3, 0, row, 8, 4, 0);
      for (int i = 0; i < 4; i++) begin
        j.seg_base.push_back(alloc(512, 4096));
        j.seg_len.push_back(512);
      end
      j.nsegs = 4;
      j.seg_addr = alloc(32, 8);
      j.write_error = 'b0010;
      mem.add_error(j.seg_base[1], j.seg_base[1] + 511, 0, 1);
      submit(j);
      wait_done();
      mem.clear_errors();

      // Metadata write error on sector 2 of four
      row = new_row();
      make_page(3, 4, row, fw_mode[0][1]);
      j = make_job(0, 3, 4, 1, row, 0, 4, 1);
      random_segments(j, 3);
      j.write_error = 'b0100;
      mem.add_error(j.meta_addr + 32, j.meta_addr + 47, 0, 1);
      submit(j);
      wait_done();
      mem.clear_errors();

      // Completion write error halts queue 3
      row = new_row();
      make_page(0, 5, row, fw_mode[3][0]);
      j = make_job(3, 0, 5, 0, row, 0, 2, 0);
      random_segments(j, 1);
      j.cpl_error = 1;
      mem.add_error(fw_cq_base[3], fw_cq_base[3] + 31, 0, 1);
      submit(j);
      wait_done();
      mem.clear_errors();
      tick(100);
      reg_expect(q_reg(3, Q_STATE), 3, "completion write error halts the queue");
      reg_expect(q_reg(3, Q_CQ_TAIL), 0, "completion write error leaves CQ_TAIL");
      reg_read(R_ERR_STATUS, v);
      if (!v[11]) tb_error($sformatf("completion write error: ERR_STATUS %08h", v));
      reg_read(R_IRQ_STATUS, v);
      if (!v[11]) tb_error($sformatf("completion write error: IRQ_STATUS %08h", v));

      // Other queues still work
      for (int k = 0; k < 4; k++) clean_job(4 + k % 2, k, 6, 0, j, 0, 2);
      wait_done();
    endtask

    // DIE TIMEOUT
    task automatic t_die_timeout();
      tb_job j;
      tb_job hung;
      fw_init(6000);
      queue_setup(0, 8, 8);
      queue_setup(1, 8, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(1, 0, make_mode(0, 0, 0));

      // Die 0.3 stays busy past the time-out and its reset, then finishes its old page
      dies[0][3].hang_next = 15000;
      clean_job(0, 0, 3, 0, hung, 4, 1);
      hung.timeout_ok = 1;
      clean_job(1, 0, 4, 0, j, 8, 1);
      wait_done();
      if (hung.status_seen != ST_NAND_TIMEOUT)
        tb_error($sformatf("hung die: status %0d", hung.status_seen));
      clean_job(0, 0, 3, 0, j, 4, 1);
      j.timeout_ok = 1;
      wait_done();
      while (dies[0][3].busy(phys[0].now)) tick();
      tick(2000);
      for (int k = 0; k < 3; k++) clean_job(0, 0, 3, 0, j, 2 + k, 1);
      wait_done();

      // Die 1.5 never becomes ready again
      dies[1][5].hang_next = 64'd1 << 40;
      clean_job(0, 1, 5, 0, hung, 3, 1);
      hung.timeout_ok = 1;
      clean_job(0, 1, 5, 0, j, 3, 1);
      j.timeout_ok = 1;
      clean_job(1, 1, 6, 0, j, 6, 1);
      wait_done();
      if (hung.status_seen != ST_NAND_TIMEOUT)
        tb_error($sformatf("dead die: status %0d", hung.status_seen));
    endtask

    // RESET IN TRAFFIC
    task automatic t_reset();
      tb_job j;
      int unsigned v;
      logic [31:0] id;
      int rsv_writes[5] = '{0, 5, 11, 12, 15};
      int rsv_stored[5] = '{1, 5, 11, 11, 11};
      fw_init();
      queue_setup(0, 16, 16);
      queue_setup(1, 16, 16);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(1, 0, make_mode(1, 2, 0));
      for (int k = 0; k < 12; k++) clean_job(k % 2, k % 4, k % 8, 0, j, 0, 2);
      tick(2000 + $urandom_range(4000));
      stop_collector();
      block_reset();

      // Register accesses in the first cycle after reset
      fork
        csr.read(R_ID, id);
        csr.write(R_IRQ_MASK, 32'h0000_005A);
      join
      if (id != ID_VALUE) tb_error($sformatf("ID after reset reads %08h", id));
      reg_expect(R_IRQ_MASK, 'h5A, "mask written in the first cycle");
      reg_write(R_IRQ_MASK, 0);
      reg_expect(R_IRQ_STATUS, 0, "IRQ_STATUS reset");
      reg_expect(R_ERR_STATUS, 0, "ERR_STATUS reset");
      reg_expect(R_DIE_TIMEOUT, 'h000F_FFFF, "DIE_TIMEOUT reset");
      reg_expect(R_DIE_RCV_CAP, 8, "DIE_RCV_CAP reset");
      reg_expect(R_CHASE_SHARE, 4, "CHASE_SHARE reset");
      reg_expect(R_RSV_CAP, 8, "RSV_CAP reset");
      reg_expect(R_MBX_TIMEOUT, 'h0010_0000, "MBX_TIMEOUT reset");
      reg_expect(R_CHAN_RESET, 0, "CHAN_RESET reset");
      reg_expect(R_UCODE_ENTRY, 0, "UCODE_ENTRY reset");
      reg_expect(ucode_reg(0), 0, "microcode reset");
      reg_expect(mode_reg(1, 0), 0, "mode word reset");
      for (int q = 0; q < 2; q++) begin
        reg_expect(q_reg(q, Q_SQ_BASE), 0, "SQ_BASE reset");
        reg_expect(q_reg(q, Q_SQ_SIZE), 2, "SQ_SIZE reset");
        reg_expect(q_reg(q, Q_SQ_HEAD), 0, "SQ_HEAD reset");
        reg_expect(q_reg(q, Q_CQ_TAIL), 0, "CQ_TAIL reset");
        reg_expect(q_reg(q, Q_STATE), 0, "Q_STATE reset");
        reg_expect(q_reg(q, Q_WEIGHT), 1, "WEIGHT reset");
        reg_expect(q_reg(q, Q_OUT_LIMIT), 8, "OUT_LIMIT reset");
        reg_expect(q_reg(q, Q_SHARED_CAP), 12, "SHARED_CAP reset");
        reg_expect(q_reg(q, Q_SOFT_CAP), 1, "SOFT_CAP reset");
        reg_expect(q_reg(q, Q_MBX_CAP), 0, "MBX_CAP reset");
      end

      // RSV_CAP stores 1 to 11
      foreach (rsv_writes[i]) begin
        reg_write(R_RSV_CAP, rsv_writes[i]);
        reg_expect(R_RSV_CAP, rsv_stored[i], $sformatf("RSV_CAP after a write of %0d", rsv_writes[i]));
      end
      reg_write(R_RSV_CAP, 8);
      reg_expect(R_RSV_CAP, 8, "RSV_CAP restored");
      tick(1000);

      // Traffic again
      collect_on = 1;
      fw_init();
      queue_setup(0, 16, 16);
      queue_setup(2, 8, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(2, 3, make_mode(1, 4, 0));
      for (int k = 0; k < 10; k++) clean_job(k % 2 ? 2 : 0, k % 4, (k + 5) % 8, k % 2 ? 3 : 0, j, 0, 2);
      wait_done();
    endtask

    // MODE CHANGE WITH JOBS QUEUED
    task automatic t_mode_change();
      tb_job j;
      int unsigned head;
      int n;
      fw_init();
      queue_setup(0, 16, 16, 1, 16);
      set_mode(0, 0, make_mode(0, 0, 0));
      for (int k = 0; k < 4; k++) clean_job(0, 0, 0, 0, j, 32, 1, 0);
      ring(0);
      n = 0;
      do begin
        reg_read(q_reg(0, Q_SQ_HEAD), head);
        if (++n > 5000) $fatal(1, "mode change: descriptors never fetched");
      end while (head != 4);
      tick(300);
      set_mode(0, 0, make_mode(1, 2, 0));
      for (int k = 0; k < 3; k++) clean_job(0, k % 2, 0, 0, j, 0, 1);
      wait_done();
    endtask

    // ZERO PAGE AND METADATA DOUBLE ERRORS
    task automatic t_zero_page();
      tb_job j;
      int row;
      fw_init();
      queue_setup(0, 8, 8);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(0, 1, make_mode(1, 5, 0));
      for (int p = 0; p < 2; p++) begin
        clean_job(0, p, 2, p, j, 4, 1, 1, 3);
        j.uncorrectable_ok = 0;
      end
      wait_done();
      if (j.status_seen == ST_OK) tb_error($sformatf("zero page reported OK"));

      // Metadata word 0 double error in one sector
      row = new_row();
      make_page(2, 2, row, fw_mode[0][0]);
      store.sector_errors(2, 2, row, 3, 0, 3);
      j = make_job(0, 2, 2, 0, row, 2, 4, 1);
      random_segments(j, 1);
      submit(j);
      wait_done();
      if (j.status_seen != ST_OK) tb_error($sformatf("metadata double error: status %0d", j.status_seen));
    endtask

    // LOCK-STEP CHANNELS AND PASS LATENCY
    task automatic t_lockstep();
      tb_job j;
      int total;
      fw_init();
      queue_setup(0, 16, 16, 1, 16);
      set_mode(0, 0, make_mode(0, 0, 0));
      set_mode(0, 1, make_mode(1, 5, 0));
      set_mode(0, 2, make_mode(0, 3, 0));
      pass_measure = 1;
      for (int p = 0; p < 3; p++) begin
        for (int c = 0; c < 4; c++) clean_job(0, c, 0, p, j, p == 1 ? 16 : 32, 1, 0);
        ring(0);
        wait_done();
      end
      pass_measure = 0;
      total = 0;
      for (int c = 0; c < 4; c++) begin
        total += pass_count[c];
        if (phys[c].sector_ends.size() != 0)
          tb_error($sformatf("channel %0d: %0d sectors without a pass decision", c,
                             phys[c].sector_ends.size()));
      end
      $display("TARGET pass_decision_cycles %0d 12 %s", pass_max,
               (total > 0 && pass_max <= 12) ? "MET" : "MISSED");
      if (!(total > 0 && pass_max <= 12)) tb_error("pass decision target missed");
    endtask

    // BUS USE
    // Whole pages by default. +bus=mix feeds jobs of 1, 2, 4, 8 and 16 sectors
    // and +bus=single feeds single-sector jobs, both of 1 KiB sectors spread
    // over the eight dies of every channel.
    task automatic t_bususe();
      string variant;
      if (!$value$plusargs("bus=%s", variant)) variant = "pages";
      case (variant)
        "pages": bususe_pages();
        "mix", "single": bususe_fed(variant);
        default: $fatal(1, "bususe: unknown variant %s", variant);
      endcase
    endtask

    task automatic bususe_pages();
      tb_job j;
      real worst;
      int overruns;
      string verdict;
      fw_init();
      set_timing(20000, 60, 300);
      for (int q = 0; q < 4; q++) begin
        queue_setup(q, 32, 32, 1, 16);
        set_mode(q, 0, make_mode(0, 0, 0));
      end
      for (int page = 0; page < 2; page++)
        for (int d = 0; d < 8; d++)
          for (int c = 0; c < 4; c++) clean_job(c, c, d, 0, j, 32, 1, 0);
      for (int q = 0; q < 4; q++) ring(q);
      tick(24000);
      for (int c = 0; c < 4; c++) phys[c].start_window();
      tick(50000);
      worst = 100.0;
      overruns = 0;
      for (int c = 0; c < 4; c++) begin
        real share;
        phys[c].stop_window();
        share = 100.0 * phys[c].data_cycles / phys[c].window_cycles;
        $display("channel %0d bus use %0.2f%% over %0d cycles", c, share,
                 phys[c].window_cycles);
        if (share < worst) worst = share;
        overruns += phys[c].overruns;
      end
      verdict = (worst >= 95.0 && overruns == 0) ? "MET" : "MISSED";
      $display("TARGET bus_use_pct %0.1f 95 %s", worst, verdict);
      bususe_errors(worst);
      wait_done(600_000);
    endtask

    function automatic void bususe_errors(real worst);
      if (worst < 95.0) tb_error($sformatf("bus use %0.1f%% below 95%%", worst));
      for (int c = 0; c < 4; c++)
        if (phys[c].overruns != 0)
          tb_error($sformatf("PHY overrun on channel %0d: %0d", c, phys[c].overruns));
    endfunction

    // Bus cycles of a DOUT step, in beats of 3, 3 and 2 bytes as the PHY model sends them.
    function automatic int dout_cycles(int nbytes);
      return (nbytes / 8) * 3 + (nbytes % 8 + 2) / 3;
    endfunction

    // Channel c keeps up to 24 jobs of queue c open, dies taken in turn, so
    // the job table holds 16 and the ring the rest. Mix sizes come in random
    // order within every group of five.
    task automatic bus_feeder(int c, bit single, ref bit stop);
      int sizes[$];
      int k;
      tb_job j;
      k = 0;
      while (!stop) begin
        if (sb.open_jobs_of(c) >= 24) begin
          tick(16);
          continue;
        end
        if (sizes.size() == 0) begin
          sizes = single ? '{1} : '{1, 2, 4, 8, 16};
          sizes.shuffle();
        end
        clean_job(c, c, k % 8, 0, j, sizes.pop_front(), 1);
        k++;
      end
    endtask

    // The programs of load_ucode take 60 bus cycles a job besides the data:
    // seven 4-cycle steps to start the array read, and three 4-cycle steps
    // and a 16-cycle WAIT before the DOUT steps. That bounds what any
    // sequencer can reach on these jobs, and the test prints the bound.
    task automatic bususe_fed(string variant);
      int warmup = 10_000;
      int window = 50_000;
      int job_steps = 60;
      bit single;
      bit stop;
      int sector_cycles;
      int data_sum;
      int job_sum;
      real bound;
      real worst;
      int overruns;
      string name;
      string verdict;
      single = variant == "single";
      name = single ? "bus_use_single_pct" : "bus_use_mix_pct";
      fw_init();
      for (int q = 0; q < 4; q++) begin
        queue_setup(q, 32, 32, 1, 16);
        set_mode(q, 0, make_mode(1, 0, 0));
      end
      sector_cycles = dout_cycles(1024 + parity_len(8) + 18);
      data_sum = single ? sector_cycles : 31 * sector_cycles;
      job_sum = data_sum + (single ? 1 : 5) * job_steps;
      bound = 100.0 * data_sum / job_sum;
      stop = 0;
      fork
        bus_feeder(0, single, stop);
        bus_feeder(1, single, stop);
        bus_feeder(2, single, stop);
        bus_feeder(3, single, stop);
        begin
          tick(warmup);
          for (int c = 0; c < 4; c++) phys[c].start_window();
          tick(window);
          for (int c = 0; c < 4; c++) phys[c].stop_window();
          stop = 1;
        end
      join
      worst = 100.0;
      overruns = 0;
      for (int c = 0; c < 4; c++) begin
        real share;
        share = 100.0 * phys[c].data_cycles / phys[c].window_cycles;
        $display("channel %0d bus use %0.2f%% over %0d cycles, %0d jobs open", c, share,
                 phys[c].window_cycles, sb.open_jobs_of(c));
        if (share < worst) worst = share;
        overruns += phys[c].overruns;
      end
      $display("%s jobs of 1 KiB sectors: the programs leave at most %0.1f%% of the bus to data",
               variant, bound);
      verdict = (worst >= 95.0 && overruns == 0) ? "MET" : "MISSED";
      $display("TARGET %s %0.1f 95 %s", name, worst, verdict);
      bususe_errors(worst);
      wait_done(600_000);
    endtask

    // RANDOM
    task automatic t_random();
      tb_job j;
      int njobs;
      bit with_errors;
      with_errors = $test$plusargs("errors");
      if (!$value$plusargs("jobs=%d", njobs)) njobs = 40;
      fw_init();
      axi_knobs.set_backpressure(50 + $urandom_range(50), 1 + $urandom_range(20));
      for (int q = 0; q < 4; q++) begin
        queue_setup(q, 4 + $urandom_range(12), 3 + $urandom_range(12), 1 + $urandom_range(3),
                    1 + $urandom_range(7));
        for (int p = 0; p < 4; p++) begin
          int kind;
          kind = $urandom_range(9) == 0 && !$test$plusargs("normal_only") ? 1 + $urandom_range(1) : 0;
          set_mode(q, p, make_mode($urandom_range(1), $urandom_range(7), kind));
        end
      end
      for (int k = 0; k < njobs; k++) begin
        int q;
        int p;
        int t;
        q = $urandom_range(3);
        p = $urandom_range(3);
        t = mode_t_value(fw_mode[q][p]);
        clean_job(q, $urandom_range(3), $urandom_range(7), p, j, 0, 1 + $urandom_range(5),
                  $urandom_range(3) == 0, with_errors ? 1 : 2, with_errors ? 1 + $urandom_range(t - 1) : 0);
      end
      for (int q = 0; q < 4; q++) ring(q);
      wait_done(1_000_000);
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "clean1": t_clean1();
        "clean4_modes": t_clean4_modes();
        "segments": t_segments();
        "rings": t_rings();
        "desc_err": t_desc_err();
        "axi_err": t_axi_err();
        "die_timeout": t_die_timeout();
        "reset": t_reset();
        "mode_change": t_mode_change();
        "zero_page": t_zero_page();
        "lockstep": t_lockstep();
        "bususe": t_bususe();
        "random": t_random();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

  endclass

endpackage
