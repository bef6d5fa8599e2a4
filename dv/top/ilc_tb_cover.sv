// Coverage monitor of the register port and the AXI master port.
`timescale 1ns / 1ps

module ilc_tb_cover (
  input logic         clk,
  ilc_tb_ctl_if       ctl,
  input logic         awvalid,
  input logic         awready,
  input logic [3:0]   awid,
  input logic [31:0]  awaddr,
  input logic [7:0]   awlen,
  input logic [2:0]   awsize,
  input logic         wvalid,
  input logic         wready,
  input logic         wlast,
  input logic         bvalid,
  input logic         bready,
  input logic [3:0]   bid,
  input logic [1:0]   bresp,
  input logic         arvalid,
  input logic         arready,
  input logic [3:0]   arid,
  input logic [31:0]  araddr,
  input logic         rvalid,
  input logic         rready,
  input logic [3:0]   rid,
  input logic [1:0]   rresp,
  input logic         rlast
);

  import ilc_tb_dpi_pkg::*;
  import ilc_tb_env_pkg::*;
  import ilc_tb_sb_pkg::*;
  import ilc_tb_cover_pkg::*;

  // Chase and the locator run are not visible at the ports. A cut up to CHASE_WINDOW cycles
  // after a failing centre read counts as Chase (the recovery tests place theirs 800 cycles
  // after), and one up to FILL_WINDOW cycles after a failing fill centre read counts as FILL
  // when firmware has not yet seen the slot READY.
  localparam longint unsigned CHASE_WINDOW = 1000;
  localparam longint unsigned FILL_WINDOW = 2000;
  localparam longint unsigned APPLY_WINDOW = 1000;

  localparam int SLOT_FREE = 0;
  localparam int SLOT_FILL = 1;
  localparam int SLOT_READY = 2;

  localparam int ACCESS_NONE = 0;
  localparam int ACCESS_READ = 1;
  localparam int ACCESS_WRITE = 2;
  localparam int ACCESS_STALE = 3;

  // REGISTER PORT STATE
  logic [15:0] csr_awaddr;
  logic [31:0] csr_wdata;
  logic [3:0]  csr_wstrb;
  bit          csr_aw_seen;
  bit          csr_w_seen;
  logic [15:0] csr_araddr;
  bit [3:0]    chan_reset_held;
  int          mbx_caps[8];
  longint unsigned mbx_timeout;

  // MAILBOX SLOTS AS FIRMWARE SAW THEM
  int          slot_state[4];
  int          slot_gen[4];
  int          slot_select[4];
  longint unsigned slot_ready_cycle[4];
  bit          owner_valid[4];
  int          owner_gen[4];
  int          owner_queue[4];
  int          owner_tag[4];
  int          owner_sector[4];
  int          owner_chan[4];
  int          apply_gen[4];
  longint unsigned apply_cycle[4];
  int          release_gen[4];
  bit          cmd_pending[4];
  logic [31:0] cmd_data[4];
  int          cmd_state[4];
  int          cmd_slot_gen[4];
  int          last_access[4];

  // AXI BURSTS IN FLIGHT
  int          aw_kind[16][$];
  int          ar_kind[16][$];
  bit          ar_error[16];
  int unsigned w_addr[$];
  int unsigned w_bytes[$];
  bit          w_first;

  // MODEL BUFFERS
  byte unsigned model_reads[RCV_MAX_READS * MAX_L];
  int          model_rows[RCV_MAX_READS];
  int          model_positions[78];
  int          model_lrb[6];
  int          model_apply[MBX_POS_MAX];
  byte unsigned model_host[1024];

  function automatic void clear_state();
    csr_aw_seen = 0;
    csr_w_seen = 0;
    chan_reset_held = 0;
    mbx_caps = '{default: 0};
    mbx_timeout = 'h0010_0000;
    for (int m = 0; m < 4; m++) begin
      slot_state[m] = SLOT_FREE;
      slot_gen[m] = 0;
      slot_select[m] = 0;
      owner_valid[m] = 0;
      apply_gen[m] = -1;
      release_gen[m] = -1;
      cmd_pending[m] = 0;
      last_access[m] = ACCESS_NONE;
    end
    for (int i = 0; i < 16; i++) begin
      aw_kind[i].delete();
      ar_kind[i].delete();
      ar_error[i] = 0;
    end
    w_addr.delete();
    w_bytes.delete();
    w_first = 1;
  endfunction

  initial clear_state();

  // SECTOR STATE AT A CUT
  // Found from the whole reads logged for the sector, run through the recovery model, and
  // from the mailbox registers firmware and the tests have read.
  function automatic bit sector_state(tb_job j, int sector, output int state);
    sector_read found[$];
    sector_read whole[$];
    longint unsigned w0;
    longint unsigned w1;
    longint unsigned since;
    int len;
    int nreads;
    int needed;
    int stage;
    int source;
    int bits;
    int meta_status;
    int result;
    int total;
    bit chase_runs;
    state = -1;
    if (j.done || !mode_recovers(j.mode)) return 0;
    store.reads_of(j.chan, j.die, j.row, sector, j.submit_cycle, found);
    len = sector_len(j.t(), j.s_bytes());
    foreach (found[f]) if (found[f].first == 0 && found[f].last == len - 1) whole.push_back(found[f]);
    if (whole.size() == 0) return 0;
    nreads = whole.size() > RCV_MAX_READS ? RCV_MAX_READS : whole.size();
    for (int r = 0; r < nreads; r++)
      for (int b = 0; b < len; b++) model_reads[r * len + b] = whole[r].raw[b];
    result = ilc_m_rcv_sector_mbx(j.mode, chase_share, 1, MBX_TIMEOUT, 0, model_apply, j.row,
                                  sector, nreads, model_reads, model_rows, needed, stage, source,
                                  model_host, w0, w1, bits, meta_status, model_positions,
                                  model_lrb);
    total = 1 + mode_retries(j.mode) + (mode_soft_base(j.mode) != 0 ? mode_soft_reads(j.mode) : 0);
    since = cycle - whole[nreads - 1].last_cycle;
    chase_runs = mode_chase_l(j.mode) > 0 && chase_share > 0;
    if (result == 2) begin
      case (stage)
        1: state = CUT_RETRY;
        2: state = CUT_SOFT;
        STAGE_MBX: begin
          if (nreads > total) state = CUT_FILL;
          else if (chase_runs && since <= CHASE_WINDOW) state = CUT_CHASE;
          else if (sb.mbx_cap[j.queue] != 0) state = CUT_MBX_WAIT;
        end
        default: ;
      endcase
    end else if (stage == 3 && result != 3) begin
      if (since <= CHASE_WINDOW) state = CUT_CHASE;
    end else if (result == 3) begin
      for (int m = 0; m < 4; m++) begin
        if (!owner_valid[m] || owner_gen[m] != slot_gen[m] || slot_state[m] == SLOT_FREE) continue;
        if (owner_queue[m] != j.queue || owner_tag[m] != j.tag || owner_sector[m] != sector ||
            owner_chan[m] != j.chan)
          continue;
        if (apply_gen[m] == slot_gen[m]) begin
          if (cycle - apply_cycle[m] <= APPLY_WINDOW) state = CUT_APPLYING;
        end else if (release_gen[m] != slot_gen[m] && cycle - slot_ready_cycle[m] < mbx_timeout) begin
          state = CUT_READY;
        end
        return state >= 0;
      end
      if (since <= FILL_WINDOW) state = CUT_FILL;
    end
    return state >= 0;
  endfunction

  function automatic void cut_jobs(bit by_reset, int target);
    for (int q = 0; q < 8; q++) begin
      if (!by_reset && q != target) continue;
      foreach (sb.open_q[q][i]) begin
        tb_job j;
        j = sb.open_q[q][i];
        if (by_reset && j.chan != target) continue;
        for (int s = 0; s < j.count; s++) begin
          int state;
          if (sector_state(j, j.first + s, state)) cov.cut(by_reset, state);
        end
      end
    end
  endfunction

  // Queues with a sector waiting for a mailbox slot, when a grant is seen.
  function automatic void count_waiting();
    int queues;
    queues = 0;
    for (int q = 0; q < 8; q++) begin
      bit waiting;
      waiting = 0;
      if (mbx_caps[q] == 0) continue;
      foreach (sb.open_q[q][i]) begin
        tb_job j;
        j = sb.open_q[q][i];
        if (waiting || !((j.mode >> 18) & 1)) continue;
        for (int s = 0; s < j.count && !waiting; s++) begin
          int state;
          if (sector_state(j, j.first + s, state) && state == CUT_MBX_WAIT) waiting = 1;
        end
      end
      if (waiting) queues++;
    end
    if (queues >= 2) cov.mbx_outcome(MBX_QUEUES_WAITING);
  endfunction

  function automatic bit slots_held_by(int q);
    for (int m = 0; m < 4; m++)
      if (slot_state[m] != SLOT_FREE && owner_valid[m] && owner_gen[m] == slot_gen[m] &&
          (q < 0 || owner_queue[m] == q))
        return 1;
    return 0;
  endfunction

  // REGISTER WRITES
  function automatic void csr_write(int unsigned addr, int unsigned data, bit [3:0] strb);
    if (addr == R_CHAN_RESET) begin
      for (int c = 0; c < 4; c++) if (data[c] && !chan_reset_held[c]) cut_jobs(1, c);
      if (strb[0]) chan_reset_held = data[3:0];
    end else if (addr == R_DIE_RCV_CAP) begin
      if (strb[0]) cov.rcv_cap_written(data);
    end else if (addr == R_MBX_TIMEOUT) begin
      if (strb == 4'hF) mbx_timeout = data;
    end else if (addr >= 'h100 && addr < 'h300) begin
      int q;
      int unsigned offset;
      q = (addr - 'h100) / 'h40;
      offset = addr & 'h3F;
      if (offset == Q_CTRL && data[1] && strb[0]) cut_jobs(0, q);
      if (offset == Q_MBX_CAP && strb[0]) begin
        int sum;
        sum = data & 7;
        for (int k = 0; k < 8; k++) if (k != q) sum += mbx_caps[k];
        if (sum > 4) begin
          cov.mbx_outcome(slots_held_by(-1) ? MBX_CAP_IGNORED_HELD : MBX_CAP_IGNORED);
        end else begin
          if ((data & 7) < mbx_caps[q] && slots_held_by(q)) cov.mbx_outcome(MBX_CAP_LOWERED_HELD);
          mbx_caps[q] = data & 7;
        end
      end
    end else if (addr >= 'h8000 && strb == 4'hF) begin
      int m;
      int unsigned offset;
      m = (addr - 'h8000) >> 13;
      offset = addr & 'h1FFF;
      if (offset == 'h004) begin
        slot_select[m] = data & 'hFF;
      end else if (offset == 'h008) begin
        cmd_pending[m] = 1;
        cmd_data[m] = data;
        cmd_state[m] = slot_state[m];
        cmd_slot_gen[m] = slot_gen[m];
        if (data[16] && data[15:8] != 0 && data[7:0] == slot_gen[m]) begin
          apply_gen[m] = data[7:0];
          apply_cycle[m] = cycle;
        end else if ((data[17] || data[16]) && data[7:0] == slot_gen[m]) begin
          release_gen[m] = data[7:0];
        end
      end else if (offset >= 'h400 && offset < 'h600) begin
        last_access[m] = slot_select[m] != slot_gen[m] ? ACCESS_STALE : ACCESS_WRITE;
      end
    end
  endfunction

  // REGISTER READS
  function automatic void csr_read(int unsigned addr, int unsigned data);
    int m;
    int unsigned offset;
    if (addr < 'h8000) return;
    m = (addr - 'h8000) >> 13;
    offset = addr & 'h1FFF;
    case (offset)
      'h000: begin
        int gen;
        int state;
        bit granted;
        gen = (data >> 8) & 'hFF;
        state = data[1:0];
        if (state == SLOT_READY && (slot_state[m] != SLOT_READY || gen != slot_gen[m]))
          slot_ready_cycle[m] = cycle;
        granted = gen != slot_gen[m] && state != SLOT_FREE;
        slot_gen[m] = gen;
        slot_state[m] = state;
        if (granted) count_waiting();
      end
      'h00C: begin
        if (cmd_pending[m]) begin
          int count;
          count = cmd_data[m][15:8];
          if (data[2]) cov.mbx_outcome(count > 128 ? MBX_REJ_COUNT : MBX_REJ_POSITION);
          else if (data[0] && cmd_data[m][7:0] != cmd_slot_gen[m]) cov.mbx_outcome(MBX_REJ_STALE_GEN);
          else if (data[0] && cmd_state[m] != SLOT_READY) cov.mbx_outcome(MBX_REJ_NOT_READY);
          else if (data[0]) cov.mbx_outcome(MBX_REJ_TIMEOUT);
          else if (cmd_data[m][16] && count != 0) cov.mbx_outcome(MBX_APPLY_TAKEN);
          else if (cmd_data[m][17]) cov.mbx_outcome(MBX_RELEASE_TAKEN);
          else if (cmd_data[m][16]) cov.mbx_outcome(MBX_ZERO_COUNT_TAKEN);
          else cov.mbx_outcome(MBX_NO_OP);
          cmd_pending[m] = 0;
        end
        if (data[1] && last_access[m] != ACCESS_NONE)
          cov.mbx_outcome(last_access[m] == ACCESS_STALE ? MBX_STALE_SELECT_REJ :
                          (last_access[m] == ACCESS_READ ? MBX_DATA_READ_REJ : MBX_DATA_WRITE_REJ));
        last_access[m] = ACCESS_NONE;
      end
      default: begin
        bit readable;
        readable = slot_select[m] == slot_gen[m] && slot_state[m] >= SLOT_READY;
        if (offset == 'h010 && readable && data != 0) begin
          owner_valid[m] = 1;
          owner_gen[m] = slot_gen[m];
          owner_queue[m] = (data >> 24) & 7;
          owner_tag[m] = data & 'hFFFF;
        end
        if (offset == 'h014 && readable && owner_valid[m] && owner_gen[m] == slot_gen[m]) begin
          owner_sector[m] = data & 'h1F;
          owner_chan[m] = (data >> 8) & 3;
        end
        if (offset >= 'h010 && offset < 'h020 || offset >= 'h100 && offset < 'h600 ||
            offset >= 'h1000 && offset < 'h1E80)
          last_access[m] = slot_select[m] != slot_gen[m] ? ACCESS_STALE : ACCESS_READ;
      end
    endcase
  endfunction

  // AXI CLASSIFICATION
  function automatic int write_kind(int unsigned addr);
    int id;
    if (sb.cq_queue_of(addr) >= 0) return AXI_CPL_WRITE;
    if (!sb.owner.exists(addr)) return -1;
    id = sb.owner[addr];
    if (sb.jobs.exists(id) && sb.jobs[id].meta_en && addr >= sb.jobs[id].meta_addr &&
        addr < sb.jobs[id].meta_addr + 16 * sb.jobs[id].count)
      return AXI_META_WRITE;
    return AXI_DATA_WRITE;
  endfunction

  function automatic int read_kind(int unsigned addr);
    for (int q = 0; q < 8; q++)
      if (sb.q_live[q] && addr >= sb.sq_base[q] && addr < sb.sq_base[q] + 32 * sb.sq_size[q])
        return AXI_DESC_READ;
    foreach (sb.jobs[id])
      if (addr >= (sb.jobs[id].seg_addr & ~32'hF) && addr < sb.jobs[id].seg_addr + 8 * 16)
        return AXI_SEGLIST_READ;
    return -1;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      clear_state();
    end else begin
      if (ctl.awvalid && ctl.awready) begin
        csr_awaddr = ctl.awaddr;
        csr_aw_seen = 1;
      end
      if (ctl.wvalid && ctl.wready) begin
        csr_wdata = ctl.wdata;
        csr_wstrb = ctl.wstrb;
        csr_w_seen = 1;
      end
      if (ctl.bvalid && ctl.bready && csr_aw_seen && csr_w_seen) begin
        csr_write(csr_awaddr & ~16'h3, csr_wdata, csr_wstrb);
        csr_aw_seen = 0;
        csr_w_seen = 0;
      end
      if (ctl.arvalid && ctl.arready) csr_araddr = ctl.araddr;
      if (ctl.rvalid && ctl.rready) csr_read(csr_araddr & ~16'h3, ctl.rdata);

      if (awvalid && awready) begin
        int unsigned bytes;
        bytes = (int'(awlen) + 1) << awsize;
        aw_kind[awid].push_back(write_kind(awaddr));
        w_addr.push_back(awaddr);
        w_bytes.push_back(bytes - (awaddr & ((1 << awsize) - 1)));
      end
      if (wvalid && wready) begin
        if (w_first && w_addr.size() != 0) cov.write_burst(w_addr.pop_front(), w_bytes.pop_front());
        w_first = wlast;
      end
      if (bvalid && bready && aw_kind[bid].size() != 0) begin
        int kind;
        kind = aw_kind[bid].pop_front();
        if (bresp != 2'b00 && kind >= 0) cov.axi_error(kind);
      end
      if (arvalid && arready) ar_kind[arid].push_back(read_kind(araddr));
      if (rvalid && rready) begin
        if (rresp != 2'b00) ar_error[rid] = 1;
        if (rlast && ar_kind[rid].size() != 0) begin
          int kind;
          kind = ar_kind[rid].pop_front();
          if (ar_error[rid] && kind >= 0) cov.axi_error(kind);
          ar_error[rid] = 0;
        end
      end
    end
  end

endmodule
