// Data-out windows of every channel, the rebuild's accumulator bank and the bank lease check.
`ifdef ILC_TB_XOR_SVA

// Watches the PHY steps, the streams into the buffer and the rebuild unit's asks and
// grants. A step counts as issued in the first cycle it is shown on the step port. The
// check holds a leased fill and a member's XOR fill apart by sector windows, from the
// issue of each DOUT step to its last beat. A data-out program runs from the issue of its
// first step to the cycle its END is taken, which only the engine's run flag shows.
module ilc_tb_lease_mon
  import ilc_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic [3:0]            step_valid,
  input logic [3:0]            step_ready,
  input logic [3:0][2:0]       step_op,
  input logic [3:0][2:0]       step_ce,
  input logic [3:0][15:0]      step_arg,
  input logic [3:0][7:0]       rb_n,
  input logic [3:0]            prog_run,
  input stream_t               strm          [NUM_CHAN],
  input xor_tag_t              strm_xor      [NUM_CHAN],
  input soft_tag_t             strm_soft     [NUM_CHAN],
  input logic                  xw_grant,
  input logic [QUEUE_W-1:0]    xw_grant_q,
  input logic [SLOT_W-1:0]     xw_slot       [NUM_QUEUES],
  input logic                  xres_valid,
  input logic                  xres_ready,
  input logic [NUM_CHAN-1:0]   ask_valid,
  input logic [NUM_CHAN-1:0]   ask_ready,
  input xor_ask_t              ask           [NUM_CHAN],
  input logic [NUM_CHAN-1:0]   grant_valid,
  input xor_grant_t            grant,
  input logic [NUM_CHAN-1:0]   msynd_valid,
  input xor_synd_t             msynd         [NUM_CHAN],
  input logic                  mdec_res_valid,
  input logic [NUM_CHAN-1:0]   mend_valid
);
  import ilc_tb_lease_pkg::*;

  localparam int OP_CMD = 0;
  localparam int OP_DOUT = 4;

  // CHANNEL STATE
  longint unsigned now;
  longint unsigned ready_since [4];
  bit              ready_prev  [4];
  longint unsigned die_ready   [4][8];
  logic [7:0]      rb_prev     [4];
  bit              open        [4];
  bit              pend        [4];   // 05h taken, its DOUT step not yet
  int              pend_die    [4];
  longint unsigned pend_prog   [4];
  longint unsigned pend_ready  [4];
  bit              pend_in     [4];
  bit              busy_at_ask [4];
  dout_t           win         [4];
  bit              sof_seen    [4];
  dout_t           next_win    [4];   // DOUT step issued and not yet taken
  bit              step_shown  [4];   // step port showed a step not yet taken
  bit              run_prev    [4];
  bit              first_due   [4];   // program running, its first step not yet issued
  bit              dprog_on    [4];   // data-out program running
  int              dprog_die   [4];
  longint unsigned dprog_start [4];
  int              dprog_index [4];
  int              dprog_sect  [4];
  longint unsigned dprog_rdy   [4];
  int              after_grant [4];   // member waiting for the channel's next program, else -1
  bit              ask_open    [4];
  longint unsigned ask_at      [4];
  longint unsigned asked       [4][8];
  bit              busy_asked  [4][8];

  // REBUILD STATE
  bit              rebuild_q;
  int              acc_slot_q;
  longint unsigned member_end_q;      // last end of a granted member
  longint unsigned last_member_q [BANKS];
  longint unsigned last_leased_q [BANKS];
  bit              member_seen_q [BANKS];
  bit              leased_seen_q [BANKS];
  bit              conflict_q;
  string           conflict_msg;

  function automatic bit program_start(int cmd);
    return cmd == 'h00 || cmd == 'h05 || cmd == 'hEF || cmd == 'hFF;
  endfunction

  always @(posedge clk) begin
    now = now + 1;
    conflict_q <= 1'b0;
    if (rst_n !== 1'b1) begin
      for (int c = 0; c < 4; c++) begin
        open[c] = 0;
        pend[c] = 0;
        ask_open[c] = 0;
        after_grant[c] = -1;
        step_shown[c] = 0;
        run_prev[c] = 0;
        first_due[c] = 0;
        dprog_on[c] = 0;
      end
      rebuild_q = 0;
      member_seen_q = '{default: 0};
      leased_seen_q = '{default: 0};
    end else begin
      bit classified [4];
      bit issued;

      for (int c = 0; c < 4; c++) classified[c] = 0;

      // Rebuild in flight, from its wait-list grant to its result
      if (xw_grant === 1'b1 && !rebuild_q) begin
        rebuild_q = 1;
        acc_slot_q = int'(xw_slot[xw_grant_q]);
      end

      // Stream beats into the buffer
      for (int c = 0; c < 4; c++) begin
        if (strm[c].valid !== 1'b1) continue;
        if (strm[c].sof && open[c] && !sof_seen[c]) begin
          sof_seen[c] = 1;
          classified[c] = 1;
          win[c].slot = int'(strm[c].slot);
          win[c].bank = bank_of(win[c].slot);
          win[c].member = strm_xor[c].valid === 1'b1;
          win[c].soft_read = strm_soft[c].valid === 1'b1 && !strm_soft[c].centre;
          win[c].first = now;
          win[c].rebuild = rebuild_q;
          win[c].started_in = win[c].started_in && rebuild_q;
          win[c].acc_slot = rebuild_q ? acc_slot_q : -1;
        end
        if (!strm_xor[c].valid && !(strm_soft[c].valid === 1'b1 && !strm_soft[c].centre)) begin
          int b;
          b = bank_of(int'(strm[c].slot));
          if (c != b / 2) foreign_bytes[b] += strm[c].nbytes;
          if (rebuild_q && b == bank_of(acc_slot_q) && c != b / 2) begin
            lease_bytes += strm[c].nbytes;
            lease_beats++;
          end
        end else if (strm_xor[c].valid === 1'b1) begin
          member_bytes += strm[c].nbytes;
        end
      end

      // Windows that meet: a member's against leased fills of its bank
      for (int c = 0; c < 4; c++) begin
        if (!classified[c]) continue;
        if (win[c].member) begin
          int b;
          b = win[c].bank;
          for (int o = 0; o < 4; o++)
            if (o != c && open[o] && sof_seen[o] && leased_into(win[o], win[c].slot)) begin
              conflict_q <= 1'b1;
              conflict_msg = $sformatf("member data-out of die %0d.%0d (program at %0d) meets channel %0d's fill of slot %0d (program at %0d) in bank %0d",
                                       c, win[c].die, win[c].prog, o, win[o].slot, win[o].prog, b);
            end
          if (leased_seen_q[b] && last_leased_q[b] >= win[c].issue) begin
            conflict_q <= 1'b1;
            conflict_msg = $sformatf("member data-out of die %0d.%0d (DOUT step at %0d) starts before a fill of another channel into bank %0d ends at %0d",
                                     c, win[c].die, win[c].issue, b, last_leased_q[b]);
          end
        end else if (!win[c].soft_read && c != win[c].bank / 2) begin
          int b;
          b = win[c].bank;
          for (int o = 0; o < 4; o++)
            if (o != c && open[o] && sof_seen[o] && win[o].member && win[o].bank == b) begin
              conflict_q <= 1'b1;
              conflict_msg = $sformatf("fill of slot %0d on channel %0d (program at %0d) meets the member data-out of die %0d.%0d (program at %0d) in bank %0d",
                                       win[c].slot, c, win[c].prog, o, win[o].die, win[o].prog, b);
            end
          if (member_seen_q[b] && last_member_q[b] >= win[c].issue) begin
            conflict_q <= 1'b1;
            conflict_msg = $sformatf("fill of slot %0d on channel %0d (DOUT step at %0d) starts before a member data-out into bank %0d ends at %0d",
                                     win[c].slot, c, win[c].issue, b, last_member_q[b]);
          end
        end
      end

      // Window ends
      for (int c = 0; c < 4; c++) begin
        if (strm[c].valid !== 1'b1 || !strm[c].eof || !open[c] || !sof_seen[c]) continue;
        win[c].last = now;
        open[c] = 0;
        if (win[c].member) begin
          last_member_q[win[c].bank] = now;
          member_seen_q[win[c].bank] = 1;
          for (int i = members.size() - 1; i >= 0; i--)
            if (members[i].chan == c && members[i].die == win[c].die && members[i].last == 0) begin
              members[i].last = now;
              break;
            end
        end else if (!win[c].soft_read && c != win[c].bank / 2) begin
          last_leased_q[win[c].bank] = now;
          leased_seen_q[win[c].bank] = 1;
        end
        die_ready[c][win[c].die] = now;
        douts.push_back(win[c]);
      end

      // Steps and ready times
      for (int c = 0; c < 4; c++) begin
        if (step_ready[c] === 1'b1 && !ready_prev[c]) ready_since[c] = now;
        ready_prev[c] = step_ready[c] === 1'b1;
        for (int d = 0; d < 8; d++)
          if (rb_n[c][d] === 1'b1 && rb_prev[c][d] === 1'b0 && now > die_ready[c][d])
            die_ready[c][d] = now;
        rb_prev[c] = rb_n[c];

        // Data-out programs, from the first step issued to the END taken, which is the
        // last cycle of the engine's run
        if (prog_run[c] !== 1'b1 && run_prev[c]) begin
          if (dprog_on[c]) progs[dprog_index[c]].ended = now - 1;
          dprog_on[c] = 0;
          first_due[c] = 0;
        end
        if (prog_run[c] === 1'b1 && !run_prev[c]) first_due[c] = 1;
        run_prev[c] = prog_run[c] === 1'b1;
        issued = step_valid[c] === 1'b1 && !step_shown[c];
        step_shown[c] = step_valid[c] === 1'b1 && step_ready[c] !== 1'b1;
        if (issued && first_due[c]) begin
          first_due[c] = 0;
          if (step_op[c] == 3'(OP_CMD) && step_arg[c][7:0] == 8'h05) begin
            prog_t p;
            p.chan = c;
            p.die = int'(step_ce[c]);
            p.start = now;
            p.ended = 0;
            progs.push_back(p);
            dprog_on[c] = 1;
            dprog_die[c] = p.die;
            dprog_start[c] = now;
            dprog_rdy[c] = die_ready[c][p.die];
            dprog_index[c] = progs.size() - 1;
            dprog_sect[c] = 0;
          end
        end
        if (issued && step_op[c] == 3'(OP_DOUT)) begin
          next_win[c].die = int'(step_ce[c]);
          next_win[c].issue = now;
          if (dprog_on[c] && dprog_die[c] == int'(step_ce[c])) begin
            next_win[c].start = dprog_start[c];
            next_win[c].die_ready = dprog_rdy[c];
            next_win[c].follow = dprog_sect[c] != 0;
            dprog_sect[c]++;
          end else begin
            next_win[c].start = now;
            next_win[c].die_ready = die_ready[c][int'(step_ce[c])];
            next_win[c].follow = 0;
          end
        end

        if (step_valid[c] === 1'b1 && step_ready[c] === 1'b1 && step_op[c] == 3'(OP_CMD) &&
            program_start(int'(step_arg[c][7:0]))) begin
          // A program started in the two cycles after the grant was decided before the
          // sequencer saw it, so it is not taken as the channel's next program.
          if (after_grant[c] >= 0 && now > members[after_grant[c]].grant + 2) begin
            members[after_grant[c]].next_prog = now;
            members[after_grant[c]].next_cmd = int'(step_arg[c][7:0]);
            members[after_grant[c]].next_die = int'(step_ce[c]);
            after_grant[c] = -1;
          end
          if (step_arg[c][7:0] == 8'h05) begin
            pend[c] = 1;
            pend_die[c] = int'(step_ce[c]);
            pend_prog[c] = now;
            pend_in[c] = rebuild_q;
            pend_ready[c] = ready_since[c] > die_ready[c][pend_die[c]] ?
                            ready_since[c] : die_ready[c][pend_die[c]];
          end
        end
        if (step_valid[c] === 1'b1 && step_ready[c] === 1'b1 && step_op[c] == 3'(OP_DOUT)) begin
          dout_t w;
          w = next_win[c];
          w.chan = c;
          w.die = int'(step_ce[c]);
          w.slot = -1;
          w.bank = -1;
          w.member = 0;
          w.soft_read = 0;
          if (pend[c] && pend_die[c] == w.die) begin
            w.prog = pend_prog[c];
            w.ready = pend_ready[c];
            w.started_in = pend_in[c];
          end else begin
            w.prog = now;
            w.ready = ready_since[c] > die_ready[c][w.die] ? ready_since[c] : die_ready[c][w.die];
            w.started_in = rebuild_q;
          end
          pend[c] = 0;
          w.first = 0;
          w.last = 0;
          w.rebuild = 0;
          w.acc_slot = -1;
          win[c] = w;
          open[c] = 1;
          sof_seen[c] = 0;
        end
      end

      // Asks, grants and member ends
      for (int c = 0; c < 4; c++) begin
        if (ask_valid[c] === 1'b1 && !ask_open[c]) begin
          ask_open[c] = 1;
          ask_at[c] = now;
          busy_at_ask[c] = dprog_on[c];
        end
        if (ask_valid[c] === 1'b1 && ask_ready[c] === 1'b1) begin
          asked[c][int'(ask[c].die)] = ask_at[c];
          busy_asked[c][int'(ask[c].die)] = busy_at_ask[c];
          ask_open[c] = 0;
        end
        if (grant_valid[c] === 1'b1 && grant.ok) begin
          member_t m;
          m.chan = c;
          m.die = int'(grant.die);
          m.acc_slot = rebuild_q ? acc_slot_q : -1;
          m.ask = asked[c][m.die];
          m.counted = member_end_q > m.ask ? member_end_q : m.ask;
          m.grant = now;
          m.next_prog = 0;
          m.next_cmd = -1;
          m.next_die = -1;
          m.bus_busy = busy_asked[c][m.die];
          m.last = 0;
          members.push_back(m);
          after_grant[c] = members.size() - 1;
        end
        if ((msynd_valid[c] === 1'b1 && msynd[c].zero) || mend_valid[c] === 1'b1) member_end_q = now;
      end
      if (mdec_res_valid === 1'b1) member_end_q = now;

      if (xres_valid === 1'b1 && xres_ready === 1'b1) rebuild_q = 0;
    end
  end

  always @(posedge clk) if (conflict_q) conflicts++;

  // ASSERTIONS
  // A member's XOR fill and a fill of another channel than the bank's own never share the
  // accumulator's bank within one data-out window.
  a_lease_exclusive: assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !conflict_q)
  else ilc_tb_env_pkg::tb_error($sformatf("bank lease: %s", conflict_msg));

endmodule

// Words into a channel's fill queue against the words the bank takes from it. Metadata
// bytes stay out of the slot, so a word is counted when the codeword bytes of a sector
// reach a multiple of 16 or the sector ends. The queue holds DEPTH words, and one more
// may sit in its input register, so a larger count is an overflow.
module ilc_tb_fill_chk
  import ilc_pkg::*;
#(
  parameter int DEPTH = 4
) (
  input logic    clk,
  input logic    rst_n,
  input stream_t strm,
  input logic    valid,
  input logic    ready
);
  int occupancy;
  int most;
  int pushes;
  int pops;
  int codeword;
  bit enabled = $test$plusargs("fill_check");

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      occupancy = 0;
      codeword = 0;
    end else begin
      int in_words;
      in_words = 0;
      if (strm.valid === 1'b1) begin
        int data;
        int so_far;
        data = 0;
        for (int k = 0; k < 4; k++) if (k < int'(strm.nbytes) && !strm.meta_mask[k]) data++;
        if (strm.sof) codeword = 0;
        so_far = codeword;
        codeword += data;
        in_words = codeword / 16 - so_far / 16;
        if (strm.eof && codeword % 16 != 0) in_words++;
      end
      pushes += in_words;
      occupancy += in_words;
      if (valid === 1'b1 && ready === 1'b1) begin
        occupancy--;
        pops++;
      end
      if (occupancy < 0) occupancy = 0;
      if (occupancy > most) most = occupancy;
      if (enabled && occupancy > DEPTH + 1)
        ilc_tb_env_pkg::tb_error($sformatf("%m: %0d words wait for the bank, the fill queue holds %0d",
                                           occupancy, DEPTH));
    end
  end

  final if (enabled) $display("%m: %0d words in, %0d taken, at most %0d waiting", pushes, pops, most);
endmodule

bind ilc_buf_fill ilc_tb_fill_chk #(
  .DEPTH (DEPTH)
) u_fill_chk (
  .clk   (i_clk),
  .rst_n (i_rst_n),
  .strm  (i_strm),
  .valid (o_valid),
  .ready (i_ready)
);

`endif
