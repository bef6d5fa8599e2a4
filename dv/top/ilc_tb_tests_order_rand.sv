// Random top-level test of dispatch order on shared dies with slow segment list reads.
package ilc_tb_order_rand_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_order_mon_pkg::order;

  localparam int PTYPE_NORMAL = 0;
  localparam int PTYPE_META = 1;
  localparam int PTYPE_SCRUB = 2;

  class tb_tests_order_rand extends tb_tests;

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // Page types 0 and 3 are normal reads, 1 metadata-only and 2 scrub.
    task automatic t_order_random();
      int njobs;
      int nqueues;
      int chans[$];
      int dies_of[$];
      int behind;
      int kinds[3];
      int last_kind[8][4][8];
      tb_job j;
      if (!$value$plusargs("jobs=%d", njobs)) njobs = 48;
      fw_init();

      // Host reads answered in order after 2 to several hundred cycles
      axi_knobs.r_lat_min = 2;
      axi_knobs.r_lat_max = 300 + $urandom_range(500);
      set_timing(300 + $urandom_range(1200), 60, 300);

      // Queues and modes
      nqueues = 2 + $urandom_range(2);
      for (int q = 0; q < nqueues; q++) begin
        queue_setup(q, 6 + $urandom_range(10), 8 + $urandom_range(8), 1 + $urandom_range(2),
                    2 + $urandom_range(6));
        set_mode(q, PTYPE_NORMAL, make_mode($urandom_range(1), $urandom_range(7), 0));
        set_mode(q, PTYPE_META, make_mode($urandom_range(1), $urandom_range(7), 2));
        set_mode(q, PTYPE_SCRUB, make_mode($urandom_range(1), $urandom_range(7), 1));
        set_mode(q, 3, make_mode($urandom_range(1), $urandom_range(7), 0));
      end

      // One or two channels, two or three dies on each
      chans.push_back($urandom_range(3));
      if ($urandom_range(1)) chans.push_back((chans[0] + 1 + $urandom_range(2)) % 4);
      foreach (chans[i]) dies_of.push_back(2 + $urandom_range(1));
      $display("order_random: %0d queues, channels %p with %p dies, r_lat_max %0d, tR %0d",
               nqueues, chans, dies_of, axi_knobs.r_lat_max, dies[0][0].t_r);

      // Jobs in bursts, each ring rung after its burst
      for (int q = 0; q < 8; q++) last_kind[q] = '{default: -1};
      behind = 0;
      for (int k = 0; k < njobs; k++) begin
        int q;
        int ci;
        int chan;
        int die;
        int ptype;
        int pick;
        q = $urandom_range(nqueues - 1);
        ci = $urandom_range(chans.size() - 1);
        chan = chans[ci];
        die = $urandom_range(dies_of[ci] - 1);
        pick = $urandom_range(19);
        ptype = pick < 9 ? (pick < 7 ? PTYPE_NORMAL : 3) : (pick < 17 ? PTYPE_META : PTYPE_SCRUB);
        clean_job(q, chan, die, ptype, j, 1 + $urandom_range(7), 1 + $urandom_range(3), 0);
        kinds[j.kind()]++;
        if (j.kind() == 2 && last_kind[q][chan][die] == 0) behind++;
        last_kind[q][chan][die] = j.kind();
        if ($urandom_range(3) == 0) begin
          for (int r = 0; r < nqueues; r++) ring(r);
          tick($urandom_range(1500));
        end
      end
      for (int q = 0; q < nqueues; q++) ring(q);
      $display("order_random: %0d normal, %0d scrub and %0d metadata-only jobs, %0d metadata-only jobs right behind a normal one of their queue and die",
               kinds[0], kinds[1], kinds[2], behind);
      wait_done(1_500_000);

      // Unique rows and no XOR group, so every first read is judged
      if (order.on && order.skipped != 0)
        tb_error($sformatf("order_random: %0d array reads skipped as ambiguous", order.skipped));
      if (order.on && order.checked != njobs)
        tb_error($sformatf("order_random: %0d first array reads judged for %0d jobs", order.checked,
                           njobs));
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "order_random": t_order_random();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

  endclass

endpackage
