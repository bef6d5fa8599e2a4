// Functional coverage of the top-level testbench, sampled from what the testbench sees.
package ilc_tb_cover_pkg;

  import ilc_tb_env_pkg::*;

  // STEP THAT ENDED A SECTOR
  localparam int END_FAST = 0;
  localparam int END_HARD = 1;
  localparam int END_RETRY = 2;              // retry row r is END_RETRY + r - 1
  localparam int END_SOFT = 17;
  localparam int END_CHASE = 18;             // Chase at L is END_CHASE + L - 1
  localparam int END_MBX_ACCEPT = 24;
  localparam int END_MBX_CLEAN = 25;         // clean fill centre read
  localparam int END_MBX_WRONG = 26;
  localparam int END_MBX_RELEASE = 27;
  localparam int END_MBX_TIMEOUT = 28;
  localparam int END_UNCORRECTABLE = 29;

  // RECOVERY STATE AT A CUT
  localparam int CUT_RETRY = 0;
  localparam int CUT_SOFT = 1;
  localparam int CUT_CHASE = 2;
  localparam int CUT_MBX_WAIT = 3;
  localparam int CUT_FILL = 4;
  localparam int CUT_READY = 5;
  localparam int CUT_APPLYING = 6;

  // MAILBOX REGISTER OUTCOMES
  localparam int MBX_APPLY_TAKEN = 0;
  localparam int MBX_RELEASE_TAKEN = 1;
  localparam int MBX_ZERO_COUNT_TAKEN = 2;
  localparam int MBX_NO_OP = 3;
  localparam int MBX_REJ_NOT_READY = 4;
  localparam int MBX_REJ_STALE_GEN = 5;
  localparam int MBX_REJ_TIMEOUT = 6;
  localparam int MBX_REJ_COUNT = 7;
  localparam int MBX_REJ_POSITION = 8;
  localparam int MBX_DATA_READ_REJ = 9;
  localparam int MBX_DATA_WRITE_REJ = 10;
  localparam int MBX_STALE_SELECT_REJ = 11;
  localparam int MBX_CAP_IGNORED = 12;
  localparam int MBX_CAP_IGNORED_HELD = 13;
  localparam int MBX_CAP_LOWERED_HELD = 14;
  localparam int MBX_QUEUES_WAITING = 15;

  // AXI ERROR RESPONSES
  localparam int AXI_DATA_WRITE = 0;
  localparam int AXI_META_WRITE = 1;
  localparam int AXI_CPL_WRITE = 2;
  localparam int AXI_DESC_READ = 3;
  localparam int AXI_SEGLIST_READ = 4;

  // SHARED RESOURCES
  localparam int SLOT_DATA_RESERVED = 0;
  localparam int SLOT_DATA_SHARED = 1;
  localparam int SLOT_SOFT_RESERVED = 2;
  localparam int SLOT_SOFT_SHARED = 3;

  // Buffer figures of the block's type package.
  localparam int DATA_RESERVED = 12;         // per channel
  localparam int DATA_SHARED = 48;
  localparam int SOFT_RESERVED = 1;          // per channel
  localparam int SOFT_SHARED = 4;

  class tb_cover;

    covergroup cg_read with function sample(int kind, int sect_1k, int t);
      cp_kind: coverpoint kind {
        bins normal = {0};
        bins scrub = {1};
        bins meta_only = {2};
      }
      cp_size: coverpoint sect_1k {
        bins s512 = {0};
        bins s1024 = {1};
      }
      cp_t: coverpoint t {
        bins t8 = {8};
        bins t16 = {16};
        bins t24 = {24};
        bins t40 = {40};
        bins t60 = {60};
        bins t72 = {72};
      }
      x_kind_size_t: cross cp_kind, cp_size, cp_t;
    endgroup

    covergroup cg_end with function sample(int step);
      cp_step: coverpoint step {
        bins fast_path = {END_FAST};
        bins hard_decode = {END_HARD};
        bins retry_row1 = {END_RETRY};
        bins retry_row2 = {END_RETRY + 1};
        bins retry_row3 = {END_RETRY + 2};
        bins retry_row4 = {END_RETRY + 3};
        bins retry_row5 = {END_RETRY + 4};
        bins retry_row6 = {END_RETRY + 5};
        bins retry_row7 = {END_RETRY + 6};
        bins retry_row8 = {END_RETRY + 7};
        bins retry_row9 = {END_RETRY + 8};
        bins retry_row10 = {END_RETRY + 9};
        bins retry_row11 = {END_RETRY + 10};
        bins retry_row12 = {END_RETRY + 11};
        bins retry_row13 = {END_RETRY + 12};
        bins retry_row14 = {END_RETRY + 13};
        bins retry_row15 = {END_RETRY + 14};
        bins centre_read = {END_SOFT};
        bins chase_l1 = {END_CHASE};
        bins chase_l2 = {END_CHASE + 1};
        bins chase_l3 = {END_CHASE + 2};
        bins chase_l4 = {END_CHASE + 3};
        bins chase_l5 = {END_CHASE + 4};
        bins chase_l6 = {END_CHASE + 5};
        bins mbx_accept = {END_MBX_ACCEPT};
        bins mbx_clean_fill = {END_MBX_CLEAN};
        bins mbx_wrong_list = {END_MBX_WRONG};
        bins mbx_release = {END_MBX_RELEASE};
        bins mbx_timeout = {END_MBX_TIMEOUT};
        bins uncorrectable = {END_UNCORRECTABLE};
      }
    endgroup

    covergroup cg_soft with function sample(int reads, int fill);
      cp_reads: coverpoint reads {
        bins three = {3};
        bins five = {5};
      }
      cp_use: coverpoint fill {
        bins soft_reads = {0};
        bins fill = {1};
      }
      x_reads_use: cross cp_reads, cp_use;
    endgroup

    covergroup cg_status with function sample(int status);
      cp_status: coverpoint status {
        bins ok = {ST_OK};
        bins uncorrectable = {ST_UNCORRECTABLE};
        bins mbx_timeout = {ST_MBX_TIMEOUT};
        bins nand_timeout = {ST_NAND_TIMEOUT};
        bins axi_error = {ST_AXI_ERROR};
        bins channel_reset = {ST_CHANNEL_RESET};
        bins aborted = {ST_ABORTED};
        bins fetch_error = {ST_FETCH_ERROR};
        bins desc_error = {ST_DESC_ERROR};
      }
    endgroup

    covergroup cg_cut with function sample(int by_reset, int state);
      cp_by: coverpoint by_reset {
        bins abort = {0};
        bins chan_reset = {1};
      }
      cp_state: coverpoint state {
        bins retry = {CUT_RETRY};
        bins soft_reads = {CUT_SOFT};
        bins chase = {CUT_CHASE};
        bins mbx_wait = {CUT_MBX_WAIT};
        bins fill = {CUT_FILL};
        bins ready = {CUT_READY};
        bins applying = {CUT_APPLYING};
      }
      x_by_state: cross cp_by, cp_state;
    endgroup

    covergroup cg_mbx with function sample(int outcome);
      cp_outcome: coverpoint outcome {
        bins apply_taken = {MBX_APPLY_TAKEN};
        bins release_taken = {MBX_RELEASE_TAKEN};
        bins zero_count_taken = {MBX_ZERO_COUNT_TAKEN};
        bins no_op = {MBX_NO_OP};
        bins rejected_not_ready = {MBX_REJ_NOT_READY};
        bins rejected_stale_gen = {MBX_REJ_STALE_GEN};
        bins rejected_timeout = {MBX_REJ_TIMEOUT};
        bins list_rejected_count = {MBX_REJ_COUNT};
        bins list_rejected_position = {MBX_REJ_POSITION};
        bins data_read_rejected = {MBX_DATA_READ_REJ};
        bins data_write_rejected = {MBX_DATA_WRITE_REJ};
        bins stale_select_rejected = {MBX_STALE_SELECT_REJ};
        bins cap_ignored = {MBX_CAP_IGNORED};
        bins cap_ignored_held = {MBX_CAP_IGNORED_HELD};
        bins cap_lowered_held = {MBX_CAP_LOWERED_HELD};
        bins queues_waiting = {MBX_QUEUES_WAITING};
      }
    endgroup

    covergroup cg_axi_err with function sample(int kind);
      cp_kind: coverpoint kind {
        bins data_write = {AXI_DATA_WRITE};
        bins meta_write = {AXI_META_WRITE};
        bins cpl_write = {AXI_CPL_WRITE};
        bins desc_read = {AXI_DESC_READ};
        bins seglist_read = {AXI_SEGLIST_READ};
      }
    endgroup

    covergroup cg_slots with function sample(int which);
      cp_full: coverpoint which {
        bins data_reserved = {SLOT_DATA_RESERVED};
        bins data_shared = {SLOT_DATA_SHARED};
        bins soft_reserved = {SLOT_SOFT_RESERVED};
        bins soft_shared = {SLOT_SOFT_SHARED};
      }
    endgroup

    covergroup cg_rcv_cap with function sample(int cap);
      cp_cap: coverpoint cap {
        bins cap1 = {1};
        bins cap2_7 = {[2:7]};
        bins cap8_up = {[8:31]};
      }
    endgroup

    covergroup cg_wdrr with function sample(int queues);
      cp_queues: coverpoint queues {
        bins one = {1};
        bins two_to_seven = {[2:7]};
        bins eight = {8};
      }
    endgroup

    covergroup cg_xor_end with function sample(int last);
      cp_last: coverpoint last {
        bins rebuilt = {1};
        bins check_failed = {2};
        bins member_decode = {3};
        bins member_timeout = {4};
        bins member_reset = {5};
        bins target_discarded = {6};
        bins share_zero = {7};
        bins no_group = {8};
      }
    endgroup

    covergroup cg_xor_group with function sample(int size);
      cp_size: coverpoint size {
        bins two = {2};
        bins four = {4};
        bins eight = {8};
      }
    endgroup

    // OCCUPANCY INTERVALS
    // Each interval is a stretch in which the testbench knows the slot or the recovery count
    // is held, so the counts below are lower bounds of the block's own.
    longint unsigned data_events[$];
    longint unsigned soft_events[$];
    longint unsigned rcv_events[$];
    longint unsigned rcv_cap_cycle[$];
    int rcv_cap_value[$];

    // Sampled values by group, printed at the end with +cover_list, for a simulator that
    // writes no coverage data
    int listed[string];

    // First W beat of every host write burst, by 4 KiB page.
    longint unsigned write_lo[int unsigned][$];
    longint unsigned write_hi[int unsigned][$];
    longint unsigned write_cycle[int unsigned][$];

    function new();
      cg_read = new;
      cg_end = new;
      cg_soft = new;
      cg_status = new;
      cg_cut = new;
      cg_mbx = new;
      cg_axi_err = new;
      cg_slots = new;
      cg_rcv_cap = new;
      cg_wdrr = new;
      cg_xor_end = new;
      cg_xor_group = new;
      rcv_cap_cycle.push_back(0);
      rcv_cap_value.push_back(8);
    endfunction

    // JOBS AND SECTORS
    function void job_done(int mode, int status, bit ran);
      cg_status.sample(status);
      note($sformatf("cg_status status %0d", status));
      if (ran) begin
        cg_read.sample(mode_kind(mode), mode & 1, mode_t_value(mode));
        note($sformatf("cg_read kind %0d sect_1k %0d t %0d", mode_kind(mode), mode & 1,
                       mode_t_value(mode)));
      end
    endfunction

    function void sector_end(int step);
      cg_end.sample(step);
      note($sformatf("cg_end step %0d", step));
    endfunction

    // XOR_STATUS LAST as read after a rebuild's end, and the group size of a rebuilt target
    function void xor_end(int last);
      cg_xor_end.sample(last);
      note($sformatf("cg_xor_end last %0d", last));
    endfunction

    function void xor_group(int size);
      cg_xor_group.sample(size);
      note($sformatf("cg_xor_group size %0d", size));
    endfunction

    function void note(string key);
      if (listed.exists(key)) listed[key]++;
      else listed[key] = 1;
    endfunction

    function void soft_series(int reads, bit fill, int chan, longint unsigned first,
                              longint unsigned last);
      cg_soft.sample(reads, fill);
      if (last < first) return;
      soft_events.push_back(start_event(chan, first));
      soft_events.push_back(end_event(chan, last));
    endfunction

    function void data_held(int chan, longint unsigned first, longint unsigned last);
      if (last < first) return;
      data_events.push_back(start_event(chan, first));
      data_events.push_back(end_event(chan, last));
    endfunction

    function void recovery_held(int chan, int die, int queue, longint unsigned first,
                                longint unsigned last);
      if (last < first) return;
      rcv_events.push_back(start_event(64 * chan + 8 * die + queue, first));
      rcv_events.push_back(end_event(64 * chan + 8 * die + queue, last));
    endfunction

    function void rcv_cap_written(int value);
      rcv_cap_cycle.push_back(cycle);
      rcv_cap_value.push_back(value & 31);
    endfunction

    // Events sort as cycle, then end before start, then key.
    function longint unsigned start_event(int key, longint unsigned first);
      return (first << 12) | (1 << 8) | key;
    endfunction

    function longint unsigned end_event(int key, longint unsigned last);
      return ((last + 1) << 12) | key;
    endfunction

    // HOST WRITES
    function void write_burst(int unsigned addr, int unsigned bytes);
      int unsigned page;
      page = addr >> 12;
      write_lo[page].push_back(addr);
      write_hi[page].push_back(addr + bytes - 1);
      write_cycle[page].push_back(cycle);
    endfunction

    // Cycle of the first write burst over addr at or after since, or 0 when none.
    function longint unsigned first_write(int unsigned addr, longint unsigned since);
      int unsigned page;
      page = addr >> 12;
      if (!write_cycle.exists(page)) return 0;
      foreach (write_cycle[page][i])
        if (write_cycle[page][i] >= since && addr >= write_lo[page][i] && addr <= write_hi[page][i])
          return write_cycle[page][i];
      return 0;
    endfunction

    // OTHER EVENTS
    function void cut(bit by_reset, int state);
      cg_cut.sample(by_reset, state);
      note($sformatf("cg_cut by_reset %0d state %0d", by_reset, state));
    endfunction

    function void mbx_outcome(int outcome);
      cg_mbx.sample(outcome);
      note($sformatf("cg_mbx outcome %0d", outcome));
    endfunction

    function void axi_error(int kind);
      cg_axi_err.sample(kind);
    endfunction

    function void queues_busy(int queues);
      if (queues > 0) begin
        cg_wdrr.sample(queues);
        note($sformatf("cg_wdrr queues %0d", queues));
      end
    endfunction

    // END OF TEST
    function int rcv_cap_at(longint unsigned when);
      int value;
      value = rcv_cap_value[0];
      foreach (rcv_cap_cycle[i]) if (rcv_cap_cycle[i] <= when) value = rcv_cap_value[i];
      return value;
    endfunction

    // Peak per channel and peak beyond the reserved slots over all channels.
    function void slot_peaks(longint unsigned events[$], int reserved, output int chan_peak,
                             output int shared_peak);
      int occ[4];
      int beyond;
      chan_peak = 0;
      shared_peak = 0;
      events.sort();
      foreach (events[i]) begin
        int c;
        c = int'(events[i] & 'hFF);
        if (events[i] & 'h100) occ[c]++;
        else occ[c]--;
        beyond = 0;
        for (int k = 0; k < 4; k++) begin
          if (occ[k] > chan_peak) chan_peak = occ[k];
          if (occ[k] > reserved) beyond += occ[k] - reserved;
        end
        if (beyond > shared_peak) shared_peak = beyond;
      end
    endfunction

    function void finish();
      int chan_peak;
      int shared_peak;
      int occ[256];
      int cap_hits;
      slot_peaks(data_events, DATA_RESERVED, chan_peak, shared_peak);
      $display("cover: data slots held, at least %0d on one channel, %0d beyond the reserved ones",
               chan_peak, shared_peak);
      if (chan_peak >= DATA_RESERVED) cg_slots.sample(SLOT_DATA_RESERVED);
      if (shared_peak >= DATA_SHARED) begin
        cg_slots.sample(SLOT_DATA_SHARED);
        note("cg_slots which 1");
      end
      slot_peaks(soft_events, SOFT_RESERVED, chan_peak, shared_peak);
      $display("cover: soft slots held, at least %0d on one channel, %0d beyond the reserved ones",
               chan_peak, shared_peak);
      if (chan_peak >= SOFT_RESERVED) cg_slots.sample(SLOT_SOFT_RESERVED);
      if (shared_peak >= SOFT_SHARED) cg_slots.sample(SLOT_SOFT_SHARED);

      rcv_events.sort();
      cap_hits = 0;
      foreach (rcv_events[i]) begin
        int key;
        int cap;
        key = int'(rcv_events[i] & 'hFF);
        if (!(rcv_events[i] & 'h100)) begin
          occ[key]--;
          continue;
        end
        occ[key]++;
        cap = rcv_cap_at(rcv_events[i] >> 12);
        if (cap != 0 && occ[key] >= cap) begin
          cg_rcv_cap.sample(cap);
          cap_hits++;
        end
      end
      $display("cover: DIE_RCV_CAP reached %0d times", cap_hits);
      if ($test$plusargs("cover_list"))
        foreach (listed[key]) $display("cover hit: %s, %0d times", key, listed[key]);
    endfunction

  endclass

  tb_cover cov = new;

endpackage
