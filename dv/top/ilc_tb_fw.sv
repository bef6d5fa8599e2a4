// Firmware model of the mailbox, driven by o_irq through the register port.
package ilc_tb_fw_pkg;

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_axil_pkg::*;

  typedef enum {FW_TRUE, FW_WRONG, FW_LATE, FW_NEVER, FW_RELEASE, FW_STALE} fw_policy_e;

  // MAILBOX WINDOW
  localparam int unsigned MB_BASE = 'h8000;
  localparam int unsigned MB_STRIDE = 'h2000;
  localparam int unsigned MB_STATUS = 'h000;
  localparam int unsigned MB_SELECT = 'h004;
  localparam int unsigned MB_CMD = 'h008;
  localparam int unsigned MB_ERR = 'h00C;
  localparam int unsigned MB_TAG = 'h010;
  localparam int unsigned MB_ADDR = 'h014;
  localparam int unsigned MB_ROW = 'h018;
  localparam int unsigned MB_LOC = 'h01C;
  localparam int unsigned MB_SYND = 'h100;
  localparam int unsigned MB_LAMBDA = 'h280;
  localparam int unsigned MB_POS = 'h400;
  localparam int unsigned MB_REL = 'h1000;

  localparam int MB_FREE = 0;
  localparam int MB_FILL = 1;
  localparam int MB_READY = 2;
  localparam int MB_APPLYING = 3;

  localparam int unsigned CMD_APPLY = 1 << 16;
  localparam int unsigned CMD_RELEASE = 1 << 17;

  localparam int unsigned IRQ_MBX_BITS = 'hF_0000;

  function automatic int unsigned mb_reg(int m, int unsigned offset);
    return MB_BASE + MB_STRIDE * m + offset;
  endfunction

  // POLICY AND COUNTERS
  fw_policy_e fw_policy[8];
  int fw_delay[8];
  bit fw_zero_count[8];          // RELEASE is sent as APPLY with COUNT 0
  bit fw_bad_lists[8];           // try a 129-entry list and a position at n before the answer
  int fw_seen[8];
  int fw_applied[8];
  int fw_released[8];
  int fw_rejected[8];
  int fw_timeouts[8];            // answers expected to lose against the timeout
  tb_job fw_withheld[$];         // jobs of the sectors left unanswered under FW_NEVER, in order
  int fw_ambiguous;              // answers too close to the timeout to predict
  int fw_missed;                 // ready slots that were freed before the handler read them

  // Last slot handled per queue and generation seen per slot, for the generation tests.
  int fw_last_slot[8];
  int fw_last_gen[4];
  int fw_last_count[8];

  axil_master fw_csr;
  bit fw_running;
  int unsigned fw_timeout = 'h0010_0000;
  longint unsigned irq_low_last;
  bit [3:0] fw_pending;
  bit [3:0] fw_busy;
  longint unsigned fw_low_at[4];   // bounds of the cycle the ready bit raised o_irq
  longint unsigned fw_high_at[4];
  int fw_handlers;

  // CUTS UNDER THE HANDLERS
  // With fw_race set, aborts and channel resets are not fenced off, so every command and
  // register read of a handler may meet one. A cut is known by the cycles its register write
  // was issued and answered. The specification frees a READY slot at once but gives no cycle
  // count from the write, so a command answered within FW_CUT_SLACK cycles after the cut's
  // response may go either way.
  localparam int FW_CUT_SLACK = 16;

  localparam int FW_NO_COMMAND = 0;
  localparam int FW_TAKEN = 1;
  localparam int FW_REJECTED_BY_CUT = 2;
  localparam int FW_REJECTED_BY_TIMEOUT = 3;
  localparam int FW_CUT_UNCLEAR = 4;
  localparam int FW_ALL_FETCHED = 1 << 16;

  bit fw_race;
  int fw_cut_queue[$];           // -1 for a channel reset
  int fw_cut_chan[$];            // -1 for an abort
  longint unsigned fw_cut_from[$];
  longint unsigned fw_cut_to[$];
  int fw_cut_head0[$][8];        // each queue's SQ_HEAD as a channel reset began and after it ended
  int fw_cut_head1[$][8];
  int fw_cut_rejected[8];
  int fw_cut_unclear;
  int fw_duplicates;             // READY sectors a second handler found already handled
  bit fw_gen_known[4];
  int fw_gen_seen[4];
  int fw_gen_count[4];           // READY sectors handled per slot
  tb_job fw_job_of[4];           // job of the sector each handler works on
  int fw_end_of[longint];        // job id * 64 + sector: FW_TAKEN and so on
  int fw_answer_of[longint];     // job id * 64 + sector: the answer that was sent

  // REGISTER ACCESS
  task automatic fw_read(int unsigned addr, output int unsigned data);
    logic [31:0] value;
    fw_csr.read(16'(addr), value);
    data = value;
  endtask

  task automatic fw_write(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hF);
    fw_csr.write(16'(addr), data, strb);
  endtask

  task automatic fw_expect(int unsigned addr, int unsigned value, string what);
    int unsigned got;
    fw_read(addr, got);
    if (got != value)
      tb_error($sformatf("firmware: %s: register %04h reads %08h, expected %08h", what, addr, got,
                         value));
  endtask

  // Reads MB_ERR, compares it and clears what it found.
  task automatic fw_expect_err(int m, int unsigned value, string what);
    int unsigned got;
    fw_read(mb_reg(m, MB_ERR), got);
    if (got != value)
      tb_error($sformatf("firmware: slot %0d %s: MB_ERR %0h, expected %0h", m, what, got, value));
    if (got != 0) fw_write(mb_reg(m, MB_ERR), got);
  endtask

  // A cut's register write, from its issue to its response.
  function automatic void fw_cut(int q, int c, longint unsigned from, longint unsigned to);
    fw_cut_queue.push_back(q);
    fw_cut_chan.push_back(c);
    fw_cut_from.push_back(from);
    fw_cut_to.push_back(to);
    fw_cut_head0.push_back('{default: FW_ALL_FETCHED});
    fw_cut_head1.push_back('{default: FW_ALL_FETCHED});
  endfunction

  // A channel reset cuts only the jobs in the job table. A job fetched after the reset ended
  // is untouched, and one fetched while it ran may or may not have been cut.
  function automatic void fw_cut_heads(int head0[8], int head1[8]);
    fw_cut_head0[$] = head0;
    fw_cut_head1[$] = head1;
  endfunction

  // 0 when no cut of the job lies before the given cycle, 2 when one may act before it and 1
  // when one surely did.
  function automatic int fw_cut_before(tb_job j, longint unsigned at);
    int verdict;
    verdict = 0;
    foreach (fw_cut_from[k]) begin
      if (fw_cut_to[k] < j.submit_cycle) continue;
      if (fw_cut_queue[k] >= 0 && fw_cut_queue[k] != j.queue) continue;
      if (fw_cut_chan[k] >= 0 && fw_cut_chan[k] != j.chan) continue;
      if (j.sq_index >= fw_cut_head1[k][j.queue]) continue;
      if (j.sq_index >= fw_cut_head0[k][j.queue]) begin
        if (fw_cut_from[k] <= at) verdict = 2;
        continue;
      end
      if (fw_cut_to[k] + FW_CUT_SLACK < at) return 1;
      if (fw_cut_from[k] <= at) verdict = 2;
    end
    return verdict;
  endfunction

  function automatic longint fw_key(tb_job j, int sector);
    return longint'(j.id) * 64 + sector;
  endfunction

  task automatic fw_clear_err(int m);
    int unsigned got;
    fw_read(mb_reg(m, MB_ERR), got);
    if (got != 0) fw_write(mb_reg(m, MB_ERR), got);
  endtask

  // API
  task automatic fw_set_policy(int q, fw_policy_e p, int delay_cycles);
    fw_policy[q] = p;
    fw_delay[q] = delay_cycles;
  endtask

  task automatic fw_set_timeout(int unsigned cycles);
    fw_write(R_MBX_TIMEOUT, cycles);
    fw_timeout = cycles;
    sb.mbx_timeout = cycles;
  endtask

  // MBX_CAP write, kept by the scoreboard under the sum rule.
  task automatic fw_set_cap(int q, int cap);
    int unsigned err;
    bit taken;
    taken = sb.mbx_cap_written(q, cap);
    fw_write(q_reg(q, Q_MBX_CAP), cap);
    fw_read(R_ERR_STATUS, err);
    if (err[16] == taken)
      tb_error($sformatf("firmware: MBX_CAP %0d of queue %0d %s, ERR_STATUS %08h", cap, q,
                         taken ? "taken" : "over the sum", err));
    if (err[16]) fw_write(R_ERR_STATUS, 1 << 16);
    fw_expect(q_reg(q, Q_MBX_CAP), sb.mbx_cap[q], "MBX_CAP");
  endtask

  task automatic fw_start();
    int unsigned mask;
    if (fw_running) return;
    fw_read(R_MBX_TIMEOUT, fw_timeout);
    sb.mbx_timeout = fw_timeout;
    fw_read(R_IRQ_MASK, mask);
    fw_write(R_IRQ_MASK, mask | IRQ_MBX_BITS);
    sb.irq_mbx_mask = 4'hF;
    fw_running = 1;
    fork
      fw_main();
    join_none
  endtask

  task automatic fw_stop();
    int unsigned mask;
    if (!fw_running) return;
    fw_running = 0;
    while (fw_handlers != 0) @(posedge fw_csr.vif.clk);
    fw_read(R_IRQ_MASK, mask);
    fw_write(R_IRQ_MASK, mask & ~IRQ_MBX_BITS);
    sb.irq_mbx_mask = 0;
  endtask

  // MAIN LOOP
  // Every cycle with o_irq low moves irq_low_last, which bounds from below the cycle a later
  // ready bit raised o_irq.
  task automatic fw_main();
    while (fw_running) begin
      int unsigned status;
      longint unsigned low;
      @(posedge fw_csr.vif.clk);
      if (fw_csr.vif.irq !== 1'b1) begin
        irq_low_last = cycle;
        if (fw_pending == 0) continue;
      end else begin
        low = irq_low_last;
        fw_read(R_IRQ_STATUS, status);
        if ((status & IRQ_MBX_BITS) != 0) begin
          for (int m = 0; m < 4; m++) begin
            if (status[16 + m]) begin
              fw_low_at[m] = low;
              fw_high_at[m] = cycle;
            end
          end
          fw_write(R_IRQ_STATUS, status & IRQ_MBX_BITS);
          fw_pending |= 4'(status >> 16);
        end else if (fw_pending == 0) begin
          repeat (16) @(posedge fw_csr.vif.clk);
        end
      end
      for (int m = 0; m < 4; m++) begin
        if (fw_pending[m] && !fw_busy[m]) begin
          fw_pending[m] = 0;
          fw_busy[m] = 1;
          fw_handlers++;
          fork
            automatic int slot = m;
            automatic longint unsigned from = fw_low_at[m];
            automatic longint unsigned to = fw_high_at[m];
            begin
              fw_handle(slot, from, to);
              fw_job_of[slot] = null;
              fw_busy[slot] = 0;
              fw_handlers--;
            end
          join_none
        end
      end
    end
  endtask

  // SLOT CONTENTS
  class slot_view;
    int m;
    int gen;
    tb_job job;
    int sector;
    int t;
    int s_bytes;
    int n;
    int nreads;
    int unsigned loc;
    int synd[72];
    int lambda[73];
    int unsigned rel[115][5];
    sector_read fill[$];
    int errors[$];                 // true error positions, x^i
    int cut;                       // fw_cut_before at the last command
    int end_kind;
  endclass

  function automatic tb_job fw_find_job(int q, int tag);
    foreach (sb.open_q[q][i]) if (sb.open_q[q][i].tag == tag) return sb.open_q[q][i];
    return null;
  endfunction

  // Identity, syndromes, locator and map of a READY slot, checked against the job and the
  // fill reads the NAND model delivered.
  task automatic fw_read_slot(slot_view v, output bit ok);
    int unsigned tag;
    int unsigned addr;
    int unsigned row;
    int unsigned value;
    int q;
    ok = 0;
    fw_read(mb_reg(v.m, MB_TAG), tag);
    fw_read(mb_reg(v.m, MB_ADDR), addr);
    fw_read(mb_reg(v.m, MB_ROW), row);
    fw_read(mb_reg(v.m, MB_LOC), v.loc);
    for (int j = 0; j < 72; j++) fw_read(mb_reg(v.m, MB_SYND + 4 * j), v.synd[j]);
    for (int j = 0; j < 73; j++) fw_read(mb_reg(v.m, MB_LAMBDA + 4 * j), v.lambda[j]);
    for (int k = 0; k < 115; k++)
      for (int j = 0; j < 5; j++) fw_read(mb_reg(v.m, MB_REL + 32 * k + 4 * j), v.rel[k][j]);
    for (int i = 0; i < 128; i += 127) begin
      fw_read(mb_reg(v.m, MB_POS + 4 * i), value);
      if (value != 0) tb_error($sformatf("firmware: slot %0d MB_POS %0d reads %0h before any write", v.m, i, value));
    end

    // An abort or a channel reset may free the slot under the reads, and then they prove nothing
    fw_read(mb_reg(v.m, MB_STATUS), value);
    if (value != (MB_READY | (v.gen << 8))) begin
      fw_missed++;
      fw_read(mb_reg(v.m, MB_ERR), value);
      if (value != 0) fw_write(mb_reg(v.m, MB_ERR), value);
      return;
    end
    fw_expect_err(v.m, 0, "data reads");
    q = (tag >> 24) & 7;
    v.job = fw_find_job(q, tag & 'hFFFF);
    if (v.job == null) begin
      tb_error($sformatf("firmware: slot %0d holds tag %0h of queue %0d, no such open job", v.m,
                         tag & 'hFFFF, q));
      return;
    end
    v.sector = addr & 'h1F;
    if (tag != ((v.job.tag & 'hFFFF) | (v.job.queue << 24)) ||
        addr != (v.sector | (v.job.chan << 8) | (v.job.die << 12) | (v.job.ptype << 16)) ||
        row != (v.job.row & 'hFF_FFFF) || v.sector < v.job.first ||
        v.sector >= v.job.first + v.job.count)
      tb_error($sformatf("firmware: slot %0d identity TAG %08h ADDR %08h ROW %06h, job tag %0h q %0d chan %0d die %0d ptype %0d row %06h sectors %0d+%0d",
                         v.m, tag, addr, row, v.job.tag, v.job.queue, v.job.chan, v.job.die,
                         v.job.ptype, v.job.row, v.job.first, v.job.count));
    v.t = v.job.t();
    v.s_bytes = v.job.s_bytes();
    v.n = 8 * (v.s_bytes + parity_len(v.t));
    v.nreads = mode_soft_reads(v.job.mode);
    ok = fw_check_slot(v);
  endtask

  function automatic bit fw_check_slot(slot_view v);
    sector_read found[$];
    sector_read whole[$];
    nand_page page;
    byte unsigned reads[5 * MAX_L];
    byte unsigned code[MAX_L];
    byte unsigned classes[9200];
    int synd[72];
    int want_reads;
    int len;
    int degree;
    int unsigned want_loc;
    int bad;
    len = sector_len(v.t, v.s_bytes);
    store.reads_of(v.job.chan, v.job.die, v.job.row, v.sector, v.job.submit_cycle, found);
    foreach (found[f]) if (found[f].first == 0 && found[f].last == len - 1) whole.push_back(found[f]);
    want_reads = 1 + mode_retries(v.job.mode) + 2 * v.nreads;
    if (whole.size() != want_reads) begin
      tb_error($sformatf("firmware: slot %0d tag %0h sector %0d READY after %0d whole reads, expected %0d",
                         v.m, v.job.tag, v.sector, whole.size(), want_reads));
      if (whole.size() < v.nreads) return 0;
    end
    for (int r = 0; r < v.nreads; r++) v.fill.push_back(whole[whole.size() - v.nreads + r]);

    // Syndromes of the fill centre read
    for (int b = 0; b < len; b++)
      code[b] = b < v.s_bytes || b >= v.s_bytes + parity_len(v.t) ? v.fill[$].raw[b] : ~v.fill[$].raw[b];
    ilc_m_syndromes(v.t, v.s_bytes, code, synd);
    bad = 0;
    for (int j = 0; j < 72; j++) begin
      int want;
      want = j < v.t ? synd[j] : 0;
      if (v.synd[j] != want && bad++ < 4)
        tb_error($sformatf("firmware: slot %0d MB_SYND %0d reads %04h, expected %04h", v.m, j,
                           v.synd[j], want));
    end

    // Locator degree, then Newton's identities when it is at most t
    degree = ilc_m_locator_degree(v.t, synd);
    want_loc = (degree > 72 ? 127 : degree) | (int'(degree > v.t) << 7) | (v.t << 8) |
               ((v.s_bytes == 1024) << 16) | (v.nreads << 17);
    if (v.loc != want_loc)
      tb_error($sformatf("firmware: slot %0d MB_LOC %05h, expected %05h (degree %0d)", v.m, v.loc,
                         want_loc, degree));
    if (degree <= v.t && !ilc_m_locator_check(v.t, synd, v.lambda, v.loc & 'h7F)) begin
      int model[73];
      string got;
      string want;
      void'(ilc_m_locator(v.t, synd, model));
      got = "";
      want = "";
      for (int j = 0; j <= degree && j < 6; j++) begin
        got = {got, $sformatf(" %04h", v.lambda[j])};
        want = {want, $sformatf(" %04h", model[j])};
      end
      tb_error($sformatf("firmware: slot %0d locator of degree %0d fails Newton's identities, lambda0.. %s, the model's %s, lambda%0d %04h",
                         v.m, v.loc & 'h7F, got, want, degree, v.lambda[degree]));
    end

    // Classes of the fill reads
    for (int r = 0; r < v.nreads; r++)
      for (int b = 0; b < len; b++) reads[r * len + b] = v.fill[r].raw[b];
    ilc_m_mbx_classes(v.t, v.s_bytes, v.nreads, reads, classes);
    bad = 0;
    for (int k = 0; k < 115; k++) begin
      for (int j = 0; j < 5; j++) begin
        int unsigned want;
        want = 0;
        for (int b = 0; b < 16; b++) begin
          int s;
          s = 80 * k + 16 * j + b;
          if (s < v.n) want |= int'(classes[s] & 3) << (2 * b);
        end
        if (v.rel[k][j] != want && bad++ < 4)
          tb_error($sformatf("firmware: slot %0d MB_REL %0d.%0d reads %08h, expected %08h", v.m, k, j,
                             v.rel[k][j], want));
      end
    end

    // True errors: the fill centre read against the stored image
    page = store.find(v.job.chan, v.job.die, v.job.row);
    v.errors.delete();
    for (int b = 0; b < v.s_bytes + parity_len(v.t); b++) begin
      byte unsigned diff;
      diff = v.fill[$].raw[b] ^ page.image[v.sector][b];
      for (int k = 0; k < 8; k++) if (diff[k]) v.errors.push_back(v.n - 1 - 8 * b - (7 - k));
    end
    return 1;
  endfunction

  // The slot still holds the handler's sector, or has surely let it go after a cut.
  task automatic fw_expect_held(slot_view v, string what);
    int unsigned status;
    int cut;
    cut = fw_race ? fw_cut_before(v.job, cycle) : 0;
    fw_read(mb_reg(v.m, MB_STATUS), status);
    if (cut == 0 && status != (MB_READY | (v.gen << 8)))
      tb_error($sformatf("firmware: slot %0d %s: MB_STATUS %08h, expected %08h", v.m, what, status,
                         MB_READY | (v.gen << 8)));
    if (cut == 1 && ((status >> 8) & 'hFF) == v.gen && (status & 3) >= MB_READY)
      tb_error($sformatf("firmware: slot %0d %s: MB_STATUS %08h, the sector of GEN %0d is still held after a cut",
                         v.m, what, status, v.gen));
  endtask

  // ANSWERS
  // Writes the positions and the command, times the command's handshake and checks MB_ERR
  // against what the timeout rule allows. The scoreboard gets the answer before the command,
  // because an apply can complete the job before MB_ERR has been read back.
  task automatic fw_command(slot_view v, int gen, int cmd_bits, int count, int positions[$],
                            longint unsigned low, longint unsigned high, int want_err,
                            output bit taken);
    int unsigned err;
    longint unsigned h_first;
    longint unsigned h_last;
    longint unsigned timeout_first;
    longint unsigned timeout_last;
    int period;
    foreach (positions[i]) if (i < 128) fw_write(mb_reg(v.m, MB_POS + 4 * i), positions[i]);
    h_first = cycle;
    fw_write(mb_reg(v.m, MB_CMD), (gen & 'hFF) | ((count & 'hFF) << 8) | cmd_bits);
    h_last = cycle;
    fw_read(mb_reg(v.m, MB_ERR), err);
    if (err != 0) fw_write(mb_reg(v.m, MB_ERR), err);
    taken = err == 0;

    // The timeout falls in R + T - 2, with R between low + 1 and high.
    period = fw_timeout < 1 ? 1 : fw_timeout;
    timeout_first = low + 1 + period - 2;
    timeout_last = high + period - 2;
    // Bit 1 comes from position writes that reached a slot already out of READY.
    taken = (err & 5) == 0;
    v.cut = fw_race ? fw_cut_before(v.job, h_last + 1) : 0;
    if (v.cut == 1 && fw_cut_before(v.job, h_first) == 1) begin
      if (!err[0])
        tb_error($sformatf("firmware: slot %0d command %08h after a cut of queue %0d channel %0d: MB_ERR %0h, expected bit 0",
                           v.m, (gen & 'hFF) | ((count & 'hFF) << 8) | cmd_bits, v.job.queue,
                           v.job.chan, err));
      taken = 0;
      v.end_kind = FW_REJECTED_BY_CUT;
      return;
    end
    if (v.cut != 0) begin
      fw_cut_unclear++;
      v.end_kind = FW_CUT_UNCLEAR;
      if (!err[0]) taken = want_err == 0;
      else taken = 0;
      return;
    end
    if (want_err != 0) begin
      if (err != want_err && !(err[0] && h_last + 1 >= timeout_first))
        tb_error($sformatf("firmware: slot %0d command %08h: MB_ERR %0h, expected %0h", v.m,
                           (gen & 'hFF) | ((count & 'hFF) << 8) | cmd_bits, err, want_err));
      taken = 0;
    end else if (h_last + 1 < timeout_first) begin
      if (err != 0)
        tb_error($sformatf("firmware: slot %0d command %08h rejected (MB_ERR %0h) %0d cycles before the timeout can fall",
                           v.m, (gen & 'hFF) | ((count & 'hFF) << 8) | cmd_bits, err,
                           timeout_first - h_last - 1));
    end else if (h_first + 1 >= timeout_last) begin
      if ((err & 5) != 1)
        tb_error($sformatf("firmware: slot %0d command after the timeout: MB_ERR %0h, expected bit 0",
                           v.m, err));
    end else begin
      fw_ambiguous++;
      if (err[2])
        tb_error($sformatf("firmware: slot %0d command near the timeout: MB_ERR %0h", v.m, err));
    end
  endtask

  function automatic void fw_wrong_list(slot_view v, ref int positions[$]);
    bit error_at[int];
    foreach (v.errors[i]) error_at[v.errors[i]] = 1;
    positions = v.errors;
    for (int p = 0; p < v.n; p++) begin
      if (!error_at.exists(p)) begin
        positions[positions.size() - 1] = p;
        break;
      end
    end
  endfunction

  task automatic fw_handle(int m, longint unsigned low, longint unsigned high);
    slot_view v;
    int unsigned status;
    int q;
    int positions[$];
    fw_policy_e policy;
    bit ok;
    bit taken;
    int period;
    v = new;
    v.m = m;
    fw_read(mb_reg(m, MB_STATUS), status);
    period = fw_timeout < 1 ? 1 : fw_timeout;
    if ((status & 3) != MB_READY) begin
      fw_missed++;
      if ($test$plusargs("verbose"))
        $display("%0d: firmware slot %0d ready bit set, MB_STATUS %08h", cycle, m, status);
      return;
    end
    v.gen = (status >> 8) & 'hFF;

    // Generations of one slot only move forward, one step per grant
    if (fw_race) begin
      if (fw_gen_known[m] && v.gen == fw_gen_seen[m]) begin
        fw_duplicates++;
        return;
      end
      if (fw_gen_known[m] && ((v.gen - fw_gen_seen[m]) & 'hFF) > 64)
        tb_error($sformatf("firmware: slot %0d READY with GEN %0d after GEN %0d", m, v.gen,
                           fw_gen_seen[m]));
      fw_gen_known[m] = 1;
      fw_gen_seen[m] = v.gen;
      fw_gen_count[m]++;
    end
    fw_write(mb_reg(m, MB_SELECT), v.gen);
    fw_read_slot(v, ok);
    if (v.job == null) return;
    q = v.job.queue;
    fw_job_of[m] = v.job;
    sb.mbx_answer(v.job, v.sector, MBX_TIMEOUT, positions);  // until an answer is sent
    fw_seen[q]++;
    fw_last_slot[q] = m;
    fw_last_gen[m] = v.gen;
    fw_last_count[q] = v.errors.size();
    policy = fw_policy[q];
    if ($test$plusargs("verbose"))
      $display("%0d: firmware slot %0d gen %0d tag %0h sector %0d, %0d errors, policy %s", cycle, m,
               v.gen, v.job.tag, v.sector, v.errors.size(), policy.name());
    if (!ok) return;
    if (v.errors.size() > 128 && (policy == FW_TRUE || policy == FW_LATE || policy == FW_STALE))
      tb_error($sformatf("firmware: tag %0h sector %0d has %0d errors, more than one apply list",
                         v.job.tag, v.sector, v.errors.size()));

    // Rejected lists first
    if (fw_bad_lists[q] && policy != FW_NEVER) begin
      positions = v.errors;
      fw_command(v, v.gen, CMD_APPLY, 129, positions, low, high, 4, taken);
      fw_rejected[q]++;
      fw_expect_held(v, "after a 129-entry list");
      positions[0] = v.n;
      fw_command(v, v.gen, CMD_APPLY, positions.size(), positions, low, high, 4, taken);
      fw_rejected[q]++;
      fw_expect_held(v, "after a position at n");
    end

    // Old generation: a data read and a command, both rejected
    if (policy == FW_STALE) begin
      int unsigned value;
      fw_write(mb_reg(m, MB_SELECT), (v.gen - 1) & 'hFF);
      fw_read(mb_reg(m, MB_TAG), value);
      if (value != 0) tb_error($sformatf("firmware: slot %0d MB_TAG with an old MB_SELECT reads %08h", m, value));
      fw_expect_err(m, 2, "data read with an old MB_SELECT");
      fw_write(mb_reg(m, MB_SELECT), v.gen);
      positions = v.errors;
      fw_command(v, v.gen - 1, CMD_APPLY, positions.size(), positions, low, high, 1, taken);
      fw_rejected[q]++;
      fw_expect_held(v, "after an old GEN");
      if (!fw_race || fw_cut_before(v.job, cycle) == 0)
        fw_expect(mb_reg(m, MB_TAG), (v.job.tag & 'hFFFF) | (q << 24), "MB_TAG after an old GEN");
      else
        fw_clear_err(m);
    end

    case (policy)
      FW_NEVER: begin
        sb.mbx_answer(v.job, v.sector, MBX_TIMEOUT, positions);
        fw_timeouts[q]++;
        fw_withheld.push_back(v.job);
        fw_end_of[fw_key(v.job, v.sector)] = FW_NO_COMMAND;
        return;
      end
      FW_RELEASE: begin
        positions.delete();
        if (cycle + 1 < high + period - 2) sb.mbx_answer(v.job, v.sector, MBX_RELEASE, positions);
        if (fw_zero_count[q]) fw_command(v, v.gen, CMD_APPLY, 0, positions, low, high, 0, taken);
        else fw_command(v, v.gen, CMD_RELEASE, 0, positions, low, high, 0, taken);
        if (taken) fw_released[q]++;
      end
      default: begin
        if (policy == FW_WRONG) fw_wrong_list(v, positions);
        else positions = v.errors;
        if (policy == FW_LATE) begin
          while (cycle < high + fw_delay[q]) @(posedge fw_csr.vif.clk);
        end
        if (positions.size() > 128) positions = positions[0:127];
        if (cycle + 1 < high + period - 2) sb.mbx_answer(v.job, v.sector, MBX_APPLY, positions);
        fw_command(v, v.gen, CMD_APPLY, positions.size(), positions, low, high, 0, taken);
        if (taken) fw_applied[q]++;
      end
    endcase
    if (fw_race) begin
      fw_answer_of[fw_key(v.job, v.sector)] = policy == FW_RELEASE ? MBX_RELEASE : MBX_APPLY;
      if (v.end_kind != 0) fw_end_of[fw_key(v.job, v.sector)] = v.end_kind;
      else fw_end_of[fw_key(v.job, v.sector)] = taken ? FW_TAKEN : FW_REJECTED_BY_TIMEOUT;
    end
    if (v.end_kind == FW_REJECTED_BY_CUT) begin
      fw_cut_rejected[q]++;
      sb.mbx_answer(v.job, v.sector, MBX_TIMEOUT, positions);
    end else if (!taken) begin
      fw_rejected[q]++;
      if (v.end_kind != FW_CUT_UNCLEAR) fw_timeouts[q]++;
      sb.mbx_answer(v.job, v.sector, MBX_TIMEOUT, positions);
    end
  endtask

endpackage
