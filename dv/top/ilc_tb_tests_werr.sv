// Top-level tests of recovered and rebuilt sectors whose host data write gets an error response.
package ilc_tb_werr_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_test_pkg::*;
  import ilc_tb_rcv_pkg::*;
  import ilc_tb_xor_pkg::*;

  localparam int JOB_SECTORS = 4;
  localparam int HIT_SECTOR = 1;         // its data burst is answered SLVERR
  localparam int TWIN_SECTOR = 3;        // recovered by the same step, written OKAY
  localparam int HIT_OFFSET = 200;       // byte of the hit sector inside the error range
  localparam int WERR_SOFT_BASE = 3;

  class tb_tests_werr extends tb_tests_xor;
    int want_bits;
    int want_max_bits;
    bit [31:0] want_recovered;
    bit [31:0] want_rebuilt;

    function new(virtual ilc_tb_ctl_if vif);
      super.new(vif);
    endfunction

    // SETUP
    // Queue 0, page type 0: 512-byte sectors at t = 8, RETRIES 2, three soft reads from
    // SOFT_BASE 3 and CHASE_L 3. Rows 3 to 5 are moved to the soft levels that
    // planned_sector expects, so the centre read is row 5.
    task automatic werr_setup();
      fw_init();
      standard_table();
      for (int i = 0; i < 3; i++)
        set_retry_row(0, WERR_SOFT_BASE + i,
                      (soft_level(i) & 'hFF) | (1 << 8) | ((WERR_SOFT_BASE + i) << 16));
      queue_setup(0, 16, 16, 1, 8);
      set_mode(0, 0, make_rcv_mode(0, 0, 0, 3, 2, WERR_SOFT_BASE));
    endtask

    // Two 4 KiB-aligned segments of two sectors each, so that no burst carries bytes of the
    // hit sector and of another.
    function automatic tb_job werr_job(int c, int d, int row);
      tb_job j;
      int s;
      j = make_job(0, c, d, 0, row, 0, JOB_SECTORS, 1);
      s = j.s_bytes();
      for (int k = 0; k < 2; k++) begin
        j.seg_base.push_back(alloc(2 * s, 4096));
        j.seg_len.push_back(2 * s);
      end
      j.nsegs = 2;
      j.seg_addr = alloc(16, 8);
      return j;
    endfunction

    // PLAN
    // The sector must end as planned in the recovery model, and its predicted count goes into
    // the expected BITS and MAX_BITS.
    function automatic void plan_sector(tb_job j, int sector, int want_result, int want_stage,
                                        bit recovered);
      expect_plan(j, sector, want_result, want_stage);
      if (want_result != 0) return;
      want_bits += pred_bits;
      if (pred_bits > want_max_bits) want_max_bits = pred_bits;
      if (recovered && sector != HIT_SECTOR) want_recovered[sector] = 1;
    endfunction

    function automatic void plan_clear();
      want_bits = 0;
      want_max_bits = 0;
      want_recovered = 0;
      want_rebuilt = 0;
    endfunction

    // RUN AND CHECKS
    task automatic run_hit(string what, tb_job j);
      int unsigned hit_addr;
      int unsigned lo;
      int unsigned hi;
      int unsigned e[8];
      int status;
      int bits;
      int max_bits;
      hit_addr = j.host_addr(HIT_SECTOR * j.s_bytes() + HIT_OFFSET);
      j.write_error = 1 << HIT_SECTOR;
      sb.error_bursts.delete();
      mem.add_error(hit_addr, hit_addr, 0, 1);
      submit(j);
      wait_done();
      mem.clear_errors();

      // The error hit the hit sector's own data burst and nothing else
      lo = j.host_addr(HIT_SECTOR * j.s_bytes());
      hi = j.host_addr(HIT_SECTOR * j.s_bytes() + j.s_bytes() - 1);
      if (sb.error_bursts.size() != 1) begin
        tb_error($sformatf("%s: %0d write bursts had an error response, expected 1", what,
                           sb.error_bursts.size()));
      end else begin
        int unsigned first;
        int unsigned last;
        first = sb.error_bursts[0].addr;
        last = (first & ~32'hF) + 16 * (sb.error_bursts[0].len + 1) - 1;
        if (hi - lo != j.s_bytes() - 1 || first < lo || last > hi || hit_addr < first ||
            hit_addr > last)
          tb_error($sformatf("%s: error burst %08h to %08h, expected one within sector %0d's data %08h to %08h holding %08h",
                             what, first, last, HIT_SECTOR, lo, hi, hit_addr));
      end

      // Completion fields
      if (!find_entry(j, e)) begin
        tb_error($sformatf("%s: tag %0h entry not found", what, j.tag));
        return;
      end
      status = (e[0] >> 16) & 'hF;
      bits = e[4] & 'hFFFF;
      max_bits = (e[4] >> 16) & 'hFF;
      $display("%s: STATUS %0d FAIL %08h RECOVERED %08h REBUILT %08h BITS %0d MAX_BITS %0d", what,
               status, e[2], e[5], e[6], bits, max_bits);
      if (status != ST_AXI_ERROR)
        tb_error($sformatf("%s: tag %0h STATUS %0d, expected %0d (AXI_ERROR)", what, j.tag, status,
                           ST_AXI_ERROR));
      if (e[2] != 32'(1 << HIT_SECTOR))
        tb_error($sformatf("%s: tag %0h FAIL %08h, expected %08h", what, j.tag, e[2],
                           32'(1 << HIT_SECTOR)));
      if (e[5] != want_recovered)
        tb_error($sformatf("%s: tag %0h RECOVERED %08h, expected %08h", what, j.tag, e[5],
                           want_recovered));
      if (e[6] != want_rebuilt)
        tb_error($sformatf("%s: tag %0h REBUILT %08h, expected %08h", what, j.tag, e[6],
                           want_rebuilt));
      if (bits != want_bits)
        tb_error($sformatf("%s: tag %0h BITS %0d, expected %0d", what, j.tag, bits, want_bits));
      if (max_bits != want_max_bits)
        tb_error($sformatf("%s: tag %0h MAX_BITS %0d, expected %0d", what, j.tag, max_bits,
                           want_max_bits));
    endtask

    // RETRY
    // The hit sector reads 20 errors at row 0 and 6 at row 1 (OFS0 -8), its twin 16 and 4.
    task automatic t_werr_retry();
      tb_job j;
      int row;
      werr_setup();
      row = soft_page(0, 2, fw_mode[0][0]);
      store.sector_errors(0, 2, row, 0, 2, 0);
      soft_sector(0, 2, row, HIT_SECTOR, 6, 14, -13, -3);
      soft_sector(0, 2, row, TWIN_SECTOR, 4, 12, -13, -3);
      j = werr_job(0, 2, row);
      plan_clear();
      plan_sector(j, 0, 0, STAGE_FIRST, 0);
      plan_sector(j, HIT_SECTOR, 0, STAGE_RETRY, 1);
      plan_sector(j, 2, 0, STAGE_FIRST, 0);
      plan_sector(j, TWIN_SECTOR, 0, STAGE_RETRY, 1);
      run_hit("werr_retry", j);
    endtask

    // CENTRE READ
    // Both sectors fail rows 0 to 2 and decode from the centre read, with 6 and 5 errors.
    task automatic t_werr_centre();
      tb_job j;
      int row;
      int centre;
      werr_setup();
      centre = soft_level(2);
      row = soft_page(1, 4, fw_mode[0][0]);
      store.sector_errors(1, 4, row, 0, 2, 0);
      planned_sector(1, 4, row, HIT_SECTOR, fw_mode[0][0], STAGE_SOFT, 4);
      soft_sector(1, 4, row, TWIN_SECTOR, 5, 4, centre - 5, centre + 5);
      j = werr_job(1, 4, row);
      plan_clear();
      plan_sector(j, 0, 0, STAGE_FIRST, 0);
      plan_sector(j, HIT_SECTOR, 0, STAGE_SOFT, 1);
      plan_sector(j, 2, 0, STAGE_FIRST, 0);
      plan_sector(j, TWIN_SECTOR, 0, STAGE_SOFT, 1);
      run_hit("werr_centre", j);
    endtask

    // CHASE
    // The hit sector has 6 stuck errors and 3 weak ones wrong only in the centre read, so
    // Chase flips the three. The twin decodes from the centre read.
    task automatic t_werr_chase();
      tb_job j;
      int row;
      int centre;
      werr_setup();
      centre = soft_level(2);
      row = soft_page(2, 5, fw_mode[0][0]);
      store.sector_errors(2, 5, row, 0, 2, 0);
      planned_sector(2, 5, row, HIT_SECTOR, fw_mode[0][0], STAGE_CHASE, 3);
      soft_sector(2, 5, row, TWIN_SECTOR, 5, 4, centre - 5, centre + 5);
      j = werr_job(2, 5, row);
      plan_clear();
      plan_sector(j, 0, 0, STAGE_FIRST, 0);
      plan_sector(j, HIT_SECTOR, 0, STAGE_CHASE, 1);
      plan_sector(j, 2, 0, STAGE_FIRST, 0);
      plan_sector(j, TWIN_SECTOR, 0, STAGE_SOFT, 1);
      run_hit("werr_chase", j);
    endtask

    // XOR REBUILD
    // Group 0 is die 3 of every channel with parity on 3.3. The hit sector and its twin fail
    // every step on die 0.3 and are rebuilt, which counts zero bits.
    task automatic t_werr_rebuilt();
      tb_job j;
      int unsigned mask;
      int row;
      int mode;
      xor_setup();
      mask = column_mask(3);
      set_group(0, mask, 3, 3);
      mode = fw_mode[0][0];
      row = stripe(mask, mode);
      store.sector_errors(0, 3, row, 0, 3, 0);
      store.sector_errors(0, 3, row, 2, 5, 0);
      planned_sector(0, 3, row, HIT_SECTOR, mode, ANY_STAGE, 2);
      planned_sector(0, 3, row, TWIN_SECTOR, mode, ANY_STAGE, 2);
      j = werr_job(0, 3, row);
      plan_clear();
      plan_sector(j, 0, 0, STAGE_FIRST, 0);
      plan_sector(j, HIT_SECTOR, 1, ANY_STAGE, 0);
      plan_sector(j, 2, 0, STAGE_FIRST, 0);
      plan_sector(j, TWIN_SECTOR, 1, ANY_STAGE, 0);
      want_recovered[TWIN_SECTOR] = 1;
      want_rebuilt[TWIN_SECTOR] = 1;
      run_hit("werr_rebuilt", j);
      sb.xor_final();
    endtask

    virtual task automatic run_test(string name);
      case (name)
        "werr_retry": t_werr_retry();
        "werr_centre": t_werr_centre();
        "werr_chase": t_werr_chase();
        "werr_rebuilt": t_werr_rebuilt();
        default: $fatal(1, "unknown test %s", name);
      endcase
      if (stimulus_errors != 0) tb_error($sformatf("%0d stimulus errors", stimulus_errors));
    endtask

  endclass

endpackage
