// Top-level tests of the dispatch order of one queue's jobs on one die.
package ilc_tb_order_pkg;

  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;

  localparam int ORDER_CHAN = 0;
  localparam int ORDER_DIE = 3;
  localparam int PTYPE_NORMAL = 0;
  localparam int PTYPE_META = 1;
  localparam int LIST_LAT_MIN = 150;     // latency of a held segment list read
  localparam int LIST_LAT_MAX = 900;

  class tb_tests_order extends tb_tests_rcv;

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // SETUP
    // Normal reads at page type 0 and metadata-only reads at page type 1, 512-byte sectors at
    // t = 8, on every queue given.
    task automatic order_setup(int queues[$]);
      fw_init();
      for (int c = 0; c < 4; c++) chan_reset(c);
      foreach (queues[i]) order_queue(queues[i]);
      rd_log.on = 1;
    endtask

    task automatic order_queue(int q);
      set_mode(q, PTYPE_NORMAL, make_mode(0, 0, 0));
      set_mode(q, PTYPE_META, make_mode(0, 0, 2));
      queue_setup(q, 16, 16);
    endtask

    // A job on its own page of the order die, written to the ring but not rung.
    task automatic order_job(int q, int ptype, int row, output tb_job j, input int nsegs = 1);
      int mode;
      int count;
      mode = fw_mode[q][ptype];
      count = 1 + $urandom_range(5);
      make_page(ORDER_CHAN, ORDER_DIE, row, mode);
      j = make_job(q, ORDER_CHAN, ORDER_DIE, ptype, row,
                   $urandom_range(page_sectors(mode_s_bytes(mode)) - count), count,
                   mode_kind(mode) == 2 || $urandom_range(1));
      random_segments(j, nsegs);
      submit(j, 0);
    endtask

    // The segment list of a normal job is answered late, from a latency the seed picks.
    task automatic late_job(int q, int row, output tb_job j, output int latency);
      order_job(q, PTYPE_NORMAL, row, j, 1 + $urandom_range(2));
      latency = LIST_LAT_MIN + $urandom_range(LIST_LAT_MAX - LIST_LAT_MIN);
      axi_knobs.add_slow_read(j.seg_addr, j.seg_addr + 8 * j.nsegs - 1, latency, latency);
    endtask

    // CHECKS
    function automatic longint unsigned first_array_read(tb_job j);
      nand_die d;
      d = dies[j.chan][j.die];
      if (!d.row_reads.exists(j.row) || d.row_reads[j.row].size() == 0) return 0;
      return d.row_reads[j.row][0];
    endfunction

    // Each job's first array read must come after that of every job ahead of it in the ring.
    function automatic void check_order(string name, tb_job ring_order[$]);
      longint unsigned at[$];
      foreach (ring_order[k]) begin
        at.push_back(first_array_read(ring_order[k]));
        if (at[k] == 0)
          tb_error($sformatf("%s: no array read of ROW 0x%05h on die %0d.%0d", name,
                             ring_order[k].row, ring_order[k].chan, ring_order[k].die));
      end
      foreach (ring_order[k]) begin
        if (at[k] == 0) continue;
        for (int i = 0; i < k; i++) begin
          if (at[i] == 0 || at[i] < at[k]) continue;
          tb_error($sformatf("%s: array read of ROW 0x%05h at cycle %0d before ROW 0x%05h at cycle %0d",
                             name, ring_order[k].row, at[k], ring_order[i].row, at[i]));
          break;
        end
      end
      foreach (ring_order[k])
        $display("%s: queue %0d index %0d ROW 0x%05h kind %0d array read at cycle %0d", name,
                 ring_order[k].queue, ring_order[k].sq_index, ring_order[k].row,
                 ring_order[k].kind(), at[k]);
    endfunction

    // The late list must still have been unanswered, for at least one cycle, once the next
    // job's descriptor had arrived. Otherwise the test never held the earlier job back.
    function automatic void check_held(string name, tb_job late, tb_job next);
      int list;
      int desc;
      longint unsigned from;
      list = rd_log.find(late.seg_addr);
      desc = rd_log.find(fw_sq_base[next.queue] + 32 * next.sq_index);
      if (list < 0 || rd_log.reads[list].r_cycle == 0) begin
        tb_error($sformatf("%s: segment list of ROW 0x%05h at %08h was not read and answered",
                           name, late.row, late.seg_addr));
        return;
      end
      if (desc < 0 || rd_log.reads[desc].r_cycle == 0) begin
        tb_error($sformatf("%s: descriptor of ROW 0x%05h at queue %0d index %0d was not read",
                           name, next.row, next.queue, next.sq_index));
        return;
      end
      from = rd_log.reads[list].ar_cycle;
      if (rd_log.reads[desc].r_cycle > from) from = rd_log.reads[desc].r_cycle;
      $display("%s: list of ROW 0x%05h AR at cycle %0d, answered at cycle %0d; descriptor of ROW 0x%05h in at cycle %0d",
               name, late.row, rd_log.reads[list].ar_cycle, rd_log.reads[list].r_cycle, next.row,
               rd_log.reads[desc].r_cycle);
      if (rd_log.reads[list].r_cycle <= from + 1)
        tb_error($sformatf("%s: list not held: segment list of ROW 0x%05h was AR at cycle %0d and answered at cycle %0d, descriptor of ROW 0x%05h arrived at cycle %0d",
                           name, late.row, rd_log.reads[list].ar_cycle,
                           rd_log.reads[list].r_cycle, next.row, rd_log.reads[desc].r_cycle));
    endfunction

    // METADATA-ONLY JOBS BEHIND A LATE LIST
    task automatic t_meta_order();
      tb_job j;
      tb_job q1[$];
      tb_job q2[$];
      int latency;
      order_setup('{1});

      // One normal job with a late list, then two metadata-only jobs, rung together
      late_job(1, 'h30000, j, latency);
      q1.push_back(j);
      order_job(1, PTYPE_META, 'h30001, j);
      q1.push_back(j);
      order_job(1, PTYPE_META, 'h30002, j);
      q1.push_back(j);
      $display("short run: list of ROW 0x30000 answered %0d cycles after its AR", latency);
      ring(1);
      wait_done(200_000, "short run");
      check_held("short run", q1[0], q1[1]);
      check_order("short run", q1);

      // Four metadata-only jobs and a normal one behind the late job, and a second queue on
      // the same die
      axi_knobs.clear_slow_reads();
      rd_log.clear();
      order_queue(2);
      q1.delete();
      late_job(1, 'h30010, j, latency);
      q1.push_back(j);
      for (int k = 1; k <= 4; k++) begin
        order_job(1, PTYPE_META, 'h30010 + k, j);
        q1.push_back(j);
      end
      order_job(1, PTYPE_NORMAL, 'h30015, j, 1 + $urandom_range(2));
      q1.push_back(j);
      for (int k = 0; k < 3; k++) begin
        order_job(2, k == 1 ? PTYPE_META : PTYPE_NORMAL, 'h30020 + k, j, 1 + $urandom_range(2));
        q2.push_back(j);
      end
      $display("long run: list of ROW 0x30010 answered %0d cycles after its AR", latency);
      ring(1);
      ring(2);
      wait_done(400_000, "long run");
      check_held("long run", q1[0], q1[1]);
      check_order("long run queue 1", q1);
      check_order("long run queue 2", q2);
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "meta_order": t_meta_order();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

  endclass

endpackage
