// Slot refusals, frees, cap writes and array reads of parked jobs, and a probe on ilc_top's nets.
package ilc_tb_park_pkg;

  import ilc_pkg::NUM_CHAN;
  import ilc_pkg::NUM_QUEUES;
  import ilc_pkg::MAX_SECTORS;
  import ilc_pkg::SLOTS_PER_BANK;
  import ilc_pkg::RSV_PER_BANK;
  import ilc_pkg::RSV_PER_CHAN;
  import ilc_pkg::NUM_SLOTS;
  import ilc_pkg::RSV_CAP_MAX;
  import ilc_pkg::sect_ctx_t;
  import ilc_pkg::jobend_t;
  import ilc_tb_env_pkg::*;
  import ilc_tb_sb_pkg::*;

  // The allocator sees a free up to four cycles late and a cap write a few cycles after its
  // handshake, so an event this many cycles before a refusal still counts as after it.
  localparam int EVENT_SLACK = 8;

  // The specification's bound from a parked job's last data-out step to the array read of
  // another queue's job on the idle die
  localparam int HANDOVER_BOUND = 64;

  localparam int RSV_CAP_RESET = 8;

  localparam int V_NO_EVENT = 0;       // array read with no free or cap write since the refusal
  localparam int V_REFUSED_AGAIN = 1;  // parked job refused after its offer with a hold
  localparam int V_NO_READ = 2;        // granted again without an array read
  localparam int V_NO_PARK_END = 3;    // no park job-end after a refusal
  localparam int V_BAD_PARK_END = 4;   // park job-end with the wrong fields
  localparam int V_PARK_END_LATE = 5;  // refused while its die and queue's parked job has not ended
  localparam int V_RSV_CAP = 6;        // reserved slot granted to a queue already at RSV_CAP
  localparam int V_KINDS = 7;

  bit probe_on;                  // set by the bound probe
  bit trace;

  // One step on a channel's PHY port, stopped in the cycle its ready returns
  class phy_step;
    int op;
    int ce;
    int arg;
    longint unsigned take;
    longint unsigned stop;
  endclass

  // An array read (00h, five address cycles, 30h) as sent on the PHY port
  class array_read;
    int chan;
    int die;
    int row;
    int column;
    bit own;                     // the job's own read, not a re-read of a streamed sector
    bit member;                  // a member read of the XOR rebuild
    longint unsigned start;      // 00h taken
    phy_step prior;             // the channel's step before the 00h
  endclass

  // A refused slot request and what followed it
  class refusal;
    int chan;
    int die;
    int queue;
    int job;
    int row;
    int sector;
    int rel;
    longint unsigned cycle;
    bit handed_back;             // park job-end seen
    bit read_again;              // own array read seen since
    int repeats;                 // refusals of the same request since
    bit channel_full;            // every reserved slot of the channel held
    bit at_rsv_cap;              // queue at RSV_CAP on the channel with a reserved slot free
    int rsv_cap_max;             // highest RSV_CAP since the refusal
    longint unsigned resume_read;
    string event_seen;
  endclass

  class park_log;
    array_read reads[$];
    array_read own_reads[int unsigned][$];   // by page
    refusal refusals[$];
    refusal open[int unsigned];              // by page, until the job's next grant
    int refusals_of[int unsigned];
    int grants;
    bit held[NUM_SLOTS];
    int owner[NUM_SLOTS];        // queue of each held slot
    int rsv_held[NUM_QUEUES][NUM_CHAN];
    int frees;
    int regrants;                // grants of a slot still held, by the probe's count
    int full_refusals;           // refused with the channel's reserved slots all held
    int cap_refusals;            // refused at RSV_CAP with a reserved slot of the channel free
    int repeat_refusals;         // parked jobs refused again after an offer without a hold

    // Latest events that can let a parked job take a slot
    longint unsigned rsv_free[NUM_CHAN];
    longint unsigned shared_free;
    longint unsigned shared_cap_write[NUM_QUEUES];
    longint unsigned rcv_cap_write;
    longint unsigned rsv_cap_write;

    // RSV_CAP as stored, and the one before it while a grant may still be judged against it
    int rsv_cap = RSV_CAP_RESET;
    int rsv_cap_old = RSV_CAP_RESET;

    // Member reads of the XOR rebuild, by page: sectors sent and not yet read, and array
    // reads made per sector
    int member_pending[int unsigned][$];
    int member_reads[int unsigned][int];
    int member_total;

    // Violations by kind, each counted and the first few printed
    int count[V_KINDS];
    string notes[$];

    function automatic int unsigned key(int chan, int die, int row);
      return {chan[1:0], die[2:0], row[23:0]};
    endfunction

    function automatic void violation(int kind, string msg);
      count[kind]++;
      if (notes.size() >= 24) begin
        errors++;
        return;
      end
      notes.push_back($sformatf("%0d: %s", cycle, msg));
      tb_error($sformatf("%0d: park: %s", cycle, msg));
    endfunction

    function automatic string page_name(int chan, int die, int row);
      return $sformatf("page %0d.%0d.%06h", chan, die, row);
    endfunction

    // SLOT ANSWERS
    function automatic bit reserved(int slot);
      return slot % SLOTS_PER_BANK < RSV_PER_BANK;
    endfunction

    function automatic int slot_chan(int slot);
      return slot / SLOTS_PER_BANK / 2;
    endfunction

    function automatic bit channel_full(int chan);
      int n;
      n = 0;
      foreach (rsv_held[q]) n += rsv_held[q][chan];
      return n == RSV_PER_CHAN;
    endfunction

    function automatic int rsv_count(int queue, int chan);
      return rsv_held[queue][chan];
    endfunction

    // A grant answered within EVENT_SLACK cycles of a cap write may still be judged against
    // the value before it. A held slot may be granted above a cap lowered after the refusal.
    function automatic int rsv_cap_allowed(int unsigned k);
      int allowed;
      allowed = rsv_cap;
      if (cycle - rsv_cap_write <= EVENT_SLACK && rsv_cap_old > allowed) allowed = rsv_cap_old;
      if (open.exists(k) && open[k].repeats >= 2 && open[k].rsv_cap_max > allowed) allowed = open[k].rsv_cap_max;
      return allowed;
    endfunction

    function automatic void take(int slot, int queue);
      if (held[slot]) begin
        regrants++;
        drop(slot);
      end
      held[slot] = 1;
      owner[slot] = queue;
      if (reserved(slot)) rsv_held[queue][slot_chan(slot)]++;
    endfunction

    function automatic void drop(int slot);
      if (!held[slot]) return;
      held[slot] = 0;
      if (reserved(slot)) rsv_held[owner[slot]][slot_chan(slot)]--;
    endfunction

    function automatic void answer(sect_ctx_t ctx, bit ok, int slot);
      int unsigned k;
      k = key(ctx.chan, ctx.die, ctx.row);
      if (ok) begin
        grants++;
        if (reserved(slot)) begin
          int holding;
          int allowed;
          holding = rsv_held[ctx.queue][slot_chan(slot)];
          if (held[slot] && owner[slot] == int'(ctx.queue)) holding--;
          allowed = rsv_cap_allowed(k);
          if (holding >= allowed)
            violation(V_RSV_CAP,
                      $sformatf("%s queue %0d sector %0d granted reserved slot %0d while it holds %0d of channel %0d's, RSV_CAP %0d",
                                page_name(ctx.chan, ctx.die, ctx.row), ctx.queue, ctx.sector, slot, holding,
                                slot_chan(slot), allowed));
        end
        take(slot, ctx.queue);
        if (open.exists(k)) begin
          if (!open[k].read_again)
            violation(V_NO_READ,
                      $sformatf("%s queue %0d sector %0d granted after its refusal at %0d without an array read",
                                page_name(ctx.chan, ctx.die, ctx.row), ctx.queue, ctx.sector, open[k].cycle));
          if (!open[k].handed_back)
            violation(V_NO_PARK_END,
                      $sformatf("%s queue %0d refused at %0d and granted again without a park job-end",
                                page_name(ctx.chan, ctx.die, ctx.row), ctx.queue, open[k].cycle));
          open.delete(k);
        end
        return;
      end
      // The first two offers after a refusal hold no slot, so the job may be
      // refused twice more. Its next offer holds a slot for it.
      if (open.exists(k)) begin
        open[k].repeats++;
        if (open[k].repeats <= 2) repeat_refusals++;
        if (open[k].repeats == 3)
          violation(V_REFUSED_AGAIN,
                    $sformatf("%s queue %0d sector %0d refused a fourth time, first at %0d (%s)",
                              page_name(ctx.chan, ctx.die, ctx.row), ctx.queue, ctx.sector,
                              open[k].cycle, open[k].read_again ? "after its array read" : "no array read between"));
        return;
      end
      begin
        refusal r;
        r = new;
        r.chan = ctx.chan;
        r.die = ctx.die;
        r.queue = ctx.queue;
        r.job = ctx.job;
        r.row = ctx.row;
        r.sector = ctx.sector;
        r.rel = ctx.rel;
        r.cycle = cycle;
        r.channel_full = channel_full(r.chan);
        r.at_rsv_cap = !r.channel_full && rsv_held[r.queue][r.chan] >= rsv_cap;
        r.rsv_cap_max = rsv_cap;
        full_refusals += r.channel_full;
        cap_refusals += r.at_rsv_cap;
        refusals.push_back(r);
        open[k] = r;
        refusals_of[k]++;
        if (trace)
          $display("%0d: park trace: %s queue %0d job %0d refused at sector %0d (relative %0d)", cycle,
                   page_name(r.chan, r.die, r.row), r.queue, r.job, r.sector, r.rel);
      end
    endfunction

    // JOB ENDS
    function automatic void job_end(int chan, jobend_t e);
      int unsigned ended[$];
      foreach (open[k]) begin
        refusal r;
        r = open[k];
        if (r.chan != chan || r.job != int'(e.job) || r.handed_back) continue;
        // A refusal met by an abort or a channel reset ends the job instead of parking it
        if (e.park !== 1'b1 && e.status inside {ilc_pkg::ST_ABORTED, ilc_pkg::ST_CHANNEL_RESET} &&
            r.rel < MAX_SECTORS && e.unread[r.rel] === 1'b1) begin
          r.handed_back = 1;
          ended.push_back(k);
          continue;
        end
        if (e.park !== 1'b1) begin
          violation(V_NO_PARK_END,
                    $sformatf("%s queue %0d refused at %0d, job-end of job %0d with park %b status %0d",
                              page_name(r.chan, r.die, r.row), r.queue, r.cycle, r.job, e.park, e.status));
        end else if (int'(e.resume) != r.rel || e.status != ilc_pkg::ST_OK || e.unread != '0) begin
          violation(V_BAD_PARK_END,
                    $sformatf("%s queue %0d park job-end resume %0d status %0d unread %h, refused at relative sector %0d",
                              page_name(r.chan, r.die, r.row), r.queue, e.resume, e.status, e.unread, r.rel));
        end
        r.handed_back = 1;
      end
      foreach (ended[i]) open.delete(ended[i]);
    endfunction

    // FREES AND CAP WRITES
    function automatic void slot_free(int slot);
      drop(slot);
      frees++;
      if (reserved(slot)) rsv_free[slot_chan(slot)] = cycle;
      else shared_free = cycle;
    endfunction

    // The probe sees no write strobes, so a write of RSV_CAP is taken as a whole word.
    function automatic void reg_write(int unsigned addr, int unsigned data);
      if (addr == R_DIE_RCV_CAP) rcv_cap_write = cycle;
      if (addr == R_RSV_CAP) begin
        int value;
        value = data[3:0];
        if (value == 0) value = 1;
        if (value > RSV_CAP_MAX) value = RSV_CAP_MAX;
        if (cycle - rsv_cap_write > EVENT_SLACK || rsv_cap > rsv_cap_old) rsv_cap_old = rsv_cap;
        rsv_cap = value;
        rsv_cap_write = cycle;
        foreach (open[k]) if (value > open[k].rsv_cap_max) open[k].rsv_cap_max = value;
      end
      if (addr >= 'h100 && addr < 'h100 + 'h40 * NUM_QUEUES && (addr & 'h3F) == Q_SHARED_CAP)
        shared_cap_write[(addr - 'h100) / 'h40] = cycle;
    endfunction

    // A block reset frees every slot and sets RSV_CAP back
    function automatic void block_reset();
      foreach (held[s]) held[s] = 0;
      foreach (rsv_held[q, c]) rsv_held[q][c] = 0;
      rsv_cap = RSV_CAP_RESET;
      rsv_cap_old = RSV_CAP_RESET;
    endfunction

    // MEMBER READS
    // A member read is no job. Its array read is matched to its send by die, row and
    // sector, and neither it nor its data-out makes a later read of the page a re-read.
    function automatic void member_sent(int chan, int die, int row, int sector);
      member_pending[key(chan, die, row)].push_back(sector);
    endfunction

    function automatic int member_count(int unsigned k, int sector);
      if (!member_reads.exists(k) || !member_reads[k].exists(sector)) return 0;
      return member_reads[k][sector];
    endfunction

    function automatic bit member_match(int unsigned k, int sector);
      if (!member_pending.exists(k)) return 0;
      foreach (member_pending[k][i])
        if (member_pending[k][i] == sector) begin
          member_pending[k].delete(i);
          if (member_pending[k].size() == 0) member_pending.delete(k);
          return 1;
        end
      return 0;
    endfunction

    // Member reads of a channel in reset that never read are forgotten
    function automatic void chan_reset(int chan);
      int unsigned gone[$];
      foreach (member_pending[k]) if (int'(k >> 27) == chan) gone.push_back(k);
      foreach (gone[i]) member_pending.delete(gone[i]);
    endfunction

    // ARRAY READS
    // A read is the job's own when no data-out of its sector has been seen, because a re-read
    // is always of a sector that was streamed. Tests give every job a fresh page.
    function automatic void read_seen(array_read a, int sector_bytes);
      int unsigned k;
      int sector;
      sector_read found[$];
      k = key(a.chan, a.die, a.row);
      sector = sector_bytes > 0 ? a.column / sector_bytes : -1;
      if (sector >= 0 && member_match(k, sector)) begin
        a.member = 1;
        member_reads[k][sector]++;
        member_total++;
        reads.push_back(a);
        if (trace)
          $display("%0d: park trace: member array read of %s sector %0d", cycle,
                   page_name(a.chan, a.die, a.row), sector);
        return;
      end
      if (sector >= 0) store.reads_of(a.chan, a.die, a.row, sector, 0, found);
      a.own = sector >= 0 && sector < MAX_SECTORS && found.size() <= member_count(k, sector);
      reads.push_back(a);
      if (!a.own) return;
      own_reads[k].push_back(a);
      if (trace)
        $display("%0d: park trace: array read of %s sector %0d", cycle, page_name(a.chan, a.die, a.row),
                 sector);
      if (open.exists(k) && !open[k].read_again) begin
        refusal r;
        longint unsigned since;
        r = open[k];
        r.read_again = 1;
        r.resume_read = a.start;
        since = r.cycle > EVENT_SLACK ? r.cycle - EVENT_SLACK : 0;
        if (rsv_free[r.chan] >= since) r.event_seen = $sformatf("reserved free at %0d", rsv_free[r.chan]);
        else if (shared_free >= since) r.event_seen = $sformatf("shared free at %0d", shared_free);
        else if (shared_cap_write[r.queue] >= since)
          r.event_seen = $sformatf("SHARED_CAP write at %0d", shared_cap_write[r.queue]);
        else if (rsv_cap_write >= since) r.event_seen = $sformatf("RSV_CAP write at %0d", rsv_cap_write);
        else if (rcv_cap_write >= since) r.event_seen = $sformatf("DIE_RCV_CAP write at %0d", rcv_cap_write);
        else
          violation(V_NO_EVENT,
                    $sformatf("%s queue %0d refused at %0d, array read at %0d with no free or cap write between",
                              page_name(r.chan, r.die, r.row), r.queue, r.cycle, a.start));
      end
    endfunction

    // Own array reads of a page, oldest first
    function automatic int own_count(int chan, int die, int row);
      int unsigned k;
      k = key(chan, die, row);
      return own_reads.exists(k) ? own_reads[k].size() : 0;
    endfunction

    function automatic array_read own_read(int chan, int die, int row, int index);
      int unsigned k;
      k = key(chan, die, row);
      if (!own_reads.exists(k) || index >= own_reads[k].size()) return null;
      if (index < 0) return own_reads[k][own_reads[k].size() - 1];
      return own_reads[k][index];
    endfunction

    function automatic refusal first_refusal(int chan, int die, int row);
      foreach (refusals[i])
        if (refusals[i].chan == chan && refusals[i].die == die && refusals[i].row == row) return refusals[i];
      return null;
    endfunction

    function automatic int violations();
      int n;
      n = 0;
      foreach (count[i]) n += count[i];
      return n;
    endfunction

    function automatic void report(string what);
      int read_again;
      read_again = 0;
      foreach (refusals[i]) read_again += refusals[i].read_again;
      $display("%s: %0d refusals on %0d pages (%0d with the channel's reserved slots all held, %0d at RSV_CAP with a reserved slot free), %0d followed by an own array read, %0d grants, %0d frees, %0d grants of a slot the probe saw held, %0d array reads (%0d own, %0d member reads)",
               what, refusals.size(), refusals_of.num(), full_refusals, cap_refusals, read_again, grants, frees,
               regrants, reads.size(), own_total(), member_total);
      $display("%s: refused again after an offer without a hold %0d, no event before the read %0d, refused a fourth time %0d, granted without a read %0d, no park job-end %0d, wrong park job-end %0d, refused before the parked job's final end %0d, reserved grant above RSV_CAP %0d",
               what, repeat_refusals, count[V_NO_EVENT], count[V_REFUSED_AGAIN], count[V_NO_READ], count[V_NO_PARK_END],
               count[V_BAD_PARK_END], count[V_PARK_END_LATE], count[V_RSV_CAP]);
      foreach (notes[i]) $display("  %s", notes[i]);
    endfunction

    // END OF THE RUN
    // Every refused job is answered by a job-end, so a refusal still waiting for one is a
    // violation once the run is over.
    function automatic void finish();
      foreach (open[k])
        if (!open[k].handed_back)
          violation(V_NO_PARK_END,
                    $sformatf("%s queue %0d refused at %0d and no job-end by the end of the run",
                              page_name(open[k].chan, open[k].die, open[k].row), open[k].queue, open[k].cycle));
      if (refusals.size() != 0 || violations() != 0) report("park probe");
    endfunction

    function automatic int own_total();
      int n;
      n = 0;
      foreach (own_reads[k]) n += own_reads[k].size();
      return n;
    endfunction
  endclass

  park_log plog = new;

  // BOUND ON THE DIE'S NEXT JOB
  // Cycles from the end of the channel's last step before the other job's first array read,
  // or from the parked job's refusal when that is later, to the 00h of that read. The step
  // before is the parked job's last data-out step while nothing else runs on the channel.
  // Returns -1 when the other job has no array read after the refusal, -2 when the parked
  // job was never refused and -3 when the other job's read came first.
  function automatic longint other_read_gap(tb_job parked, tb_job other, output string note);
    refusal r;
    array_read a;
    longint unsigned from;
    note = "";
    r = plog.first_refusal(parked.chan, parked.die, parked.row);
    a = plog.own_read(other.chan, other.die, other.row, 0);
    if (r == null) return -2;
    if (a == null) return -1;
    if (a.start < r.cycle) return -3;
    from = r.cycle;
    if (a.prior != null && a.prior.stop > from) from = a.prior.stop;
    note = $sformatf("refusal at %0d, step before the read op %0d die %0d ended at %0d, 00h at %0d",
                     r.cycle, a.prior == null ? -1 : a.prior.op, a.prior == null ? -1 : a.prior.ce,
                     a.prior == null ? 0 : a.prior.stop, a.start);
    return longint'(a.start - from);
  endfunction

  // Bytes of a sector on flash for the page, or 0 when the testbench holds no such page
  function automatic int page_sector_len(int chan, int die, int row);
    nand_page p;
    p = store.find(chan, die, row);
    return p == null ? 0 : p.len;
  endfunction

endpackage

`ifdef ILC_TB_PARK_PROBE
// Allocator answers, frees, job ends, register writes and PHY steps, read from ilc_top's nets.
module ilc_tb_park_probe
  import ilc_pkg::*;
#(
  parameter int NUM_FREE_PORTS = 2 + NUM_CHAN
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [NUM_CHAN-1:0]                   step_valid,
  input logic [NUM_CHAN-1:0]                   step_ready,
  input logic [NUM_CHAN-1:0][2:0]              step_op,
  input logic [NUM_CHAN-1:0][DIE_W-1:0]        step_ce,
  input logic [NUM_CHAN-1:0][15:0]             step_arg,
  input logic [NUM_CHAN-1:0]                   alloc_req,
  input sect_ctx_t                             alloc_ctx [NUM_CHAN],
  input logic [NUM_CHAN-1:0]                   alloc_ack,
  input logic [NUM_CHAN-1:0]                   alloc_ok,
  input logic [SLOT_W-1:0]                     alloc_slot [NUM_CHAN],
  input logic [NUM_FREE_PORTS-1:0]             free_valid,
  input logic [SLOT_W-1:0]                     free_slot [NUM_FREE_PORTS],
  input logic [NUM_CHAN-1:0]                   jobend_valid,
  input logic [NUM_CHAN-1:0]                   jobend_ready,
  input jobend_t                               jobend [NUM_CHAN],
  input logic                                  awvalid,
  input logic                                  awready,
  input logic [CSR_AW-1:0]                     awaddr,
  input logic                                  wvalid,
  input logic                                  wready,
  input logic [CSR_DW-1:0]                     wdata
);
  import ilc_tb_env_pkg::*;
  import ilc_tb_park_pkg::*;

  localparam int OP_CMD = 0;
  localparam int OP_ADDR = 1;
  localparam int OP_DOUT = 4;

  phy_step last_step [NUM_CHAN];
  phy_step open_step [NUM_CHAN];
  array_read building [NUM_CHAN];
  int naddr [NUM_CHAN];
  byte unsigned addr [NUM_CHAN][5];
  bit aw_seen;
  bit w_seen;
  logic [CSR_AW-1:0] write_addr;
  logic [CSR_DW-1:0] write_data;

  // PARKED JOBS BY DIE AND QUEUE
  // A job is parked from its park job-end until its final job-end, or until an abort of
  // its queue or a reset of its channel kills it in the job table without one.
  localparam int NUM_PAIRS = NUM_DIES * NUM_QUEUES;

  logic [NUM_PAIRS-1:0] parked_r;
  logic [JOB_W-1:0]     parked_job_r [NUM_PAIRS];
  logic [DIE_W-1:0]     refused_die_r [NUM_JOBS];
  logic [QUEUE_W-1:0]   refused_queue_r [NUM_JOBS];
  longint unsigned      refused_at_r [NUM_JOBS];
  longint unsigned      abort_at_r [NUM_QUEUES];
  longint unsigned      reset_at_r [NUM_CHAN];
  logic [NUM_CHAN-1:0]  refused_behind;
  string                behind_note [NUM_CHAN];

  function automatic int pair_of(int chan, int die, int queue);
    return (chan * DIES_PER_CHAN + die) * NUM_QUEUES + queue;
  endfunction

  always_comb
    for (int c = 0; c < NUM_CHAN; c++) begin
      int p;
      p = pair_of(c, int'(alloc_ctx[c].die), int'(alloc_ctx[c].queue));
      refused_behind[c] = alloc_req[c] === 1'b1 && alloc_ack[c] === 1'b1 && alloc_ok[c] === 1'b0 &&
                          parked_r[p] && parked_job_r[p] != alloc_ctx[c].job;
    end

  initial begin
    probe_on = 1;
    trace = $test$plusargs("park_trace");
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      aw_seen = 0;
      w_seen = 0;
      parked_r <= '0;
      plog.block_reset();
      for (int c = 0; c < NUM_CHAN; c++) begin
        open_step[c] = null;
        building[c] = null;
      end
    end else begin
      // PHY STEPS
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (open_step[c] != null && step_ready[c] === 1'b1) begin
          open_step[c].stop = cycle;
          open_step[c] = null;
        end
        if (step_valid[c] === 1'b1 && step_ready[c] === 1'b1) begin
          phy_step s;
          s = new;
          s.op = step_op[c];
          s.ce = step_ce[c];
          s.arg = step_arg[c];
          s.take = cycle;
          if (s.op == OP_CMD && s.arg[7:0] == 8'h00) begin
            building[c] = new;
            building[c].chan = c;
            building[c].die = s.ce;
            building[c].start = cycle;
            building[c].prior = last_step[c];
            naddr[c] = 0;
          end else if (s.op == OP_ADDR && building[c] != null) begin
            if (naddr[c] < 5) addr[c][naddr[c]] = s.arg[7:0];
            naddr[c]++;
          end else if (s.op == OP_CMD && s.arg[7:0] == 8'h30 && building[c] != null) begin
            if (naddr[c] == 5) begin
              building[c].column = addr[c][0] | (int'(addr[c][1]) << 8);
              building[c].row = addr[c][2] | (int'(addr[c][3]) << 8) | (int'(addr[c][4]) << 16);
              plog.read_seen(building[c], page_sector_len(c, building[c].die, building[c].row));
            end
            building[c] = null;
          end else if (s.op != OP_ADDR) begin
            building[c] = null;
          end
          open_step[c] = s;
          last_step[c] = s;
        end
      end

      // FREES, SLOT ANSWERS AND JOB ENDS
      for (int k = 0; k < NUM_FREE_PORTS; k++)
        if (free_valid[k] === 1'b1) plog.slot_free(int'(free_slot[k]));
      for (int c = 0; c < NUM_CHAN; c++)
        if (alloc_req[c] === 1'b1 && alloc_ack[c] === 1'b1) plog.answer(alloc_ctx[c], alloc_ok[c] === 1'b1, int'(alloc_slot[c]));
      for (int c = 0; c < NUM_CHAN; c++)
        if (jobend_valid[c] === 1'b1 && jobend_ready[c] === 1'b1) plog.job_end(c, jobend[c]);

      // PARKED JOBS
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (refused_behind[c] === 1'b1)
          behind_note[c] = $sformatf("job %0d on die %0d.%0d queue %0d refused while job %0d, parked there, has no final job-end",
                                     alloc_ctx[c].job, c, alloc_ctx[c].die, alloc_ctx[c].queue,
                                     parked_job_r[pair_of(c, int'(alloc_ctx[c].die), int'(alloc_ctx[c].queue))]);
        if (alloc_req[c] === 1'b1 && alloc_ack[c] === 1'b1 && alloc_ok[c] === 1'b0) begin
          refused_die_r[alloc_ctx[c].job] <= alloc_ctx[c].die;
          refused_queue_r[alloc_ctx[c].job] <= alloc_ctx[c].queue;
          refused_at_r[alloc_ctx[c].job] <= cycle;
        end
        if (jobend_valid[c] === 1'b1 && jobend_ready[c] === 1'b1) begin
          int j;
          int p;
          j = int'(jobend[c].job);
          p = pair_of(c, int'(refused_die_r[j]), int'(refused_queue_r[j]));
          if (jobend[c].park === 1'b1) begin
            if (abort_at_r[refused_queue_r[j]] < refused_at_r[j] && reset_at_r[c] < refused_at_r[j]) begin
              parked_r[p] <= 1'b1;
              parked_job_r[p] <= jobend[c].job;
            end
          end else begin
            for (int q = 0; q < NUM_PAIRS; q++)
              if (q / NUM_QUEUES / DIES_PER_CHAN == c && parked_r[q] && parked_job_r[q] == jobend[c].job)
                parked_r[q] <= 1'b0;
          end
        end
      end

      // REGISTER WRITES
      if (awvalid === 1'b1 && awready === 1'b1) begin
        write_addr = awaddr;
        aw_seen = 1;
      end
      if (wvalid === 1'b1 && wready === 1'b1) begin
        write_data = wdata;
        w_seen = 1;
      end
      if (aw_seen && w_seen) begin
        int unsigned a;
        a = int'(write_addr) & ~3;
        plog.reg_write(a, write_data);

        // Kills of parked jobs
        if (a == R_CHAN_RESET)
          for (int c = 0; c < NUM_CHAN; c++)
            if (write_data[c]) begin
              reset_at_r[c] <= cycle;
              plog.chan_reset(c);
              for (int p = 0; p < NUM_PAIRS; p++) if (p / NUM_QUEUES / DIES_PER_CHAN == c) parked_r[p] <= 1'b0;
            end
        if (a >= 'h100 && a < 'h100 + 'h40 * NUM_QUEUES && (a & 'h3F) == Q_CTRL && write_data[1]) begin
          abort_at_r[(a - 'h100) / 'h40] <= cycle;
          for (int p = 0; p < NUM_PAIRS; p++) if (p % NUM_QUEUES == (a - 'h100) / 'h40) parked_r[p] <= 1'b0;
        end
        aw_seen = 0;
        w_seen = 0;
      end
    end
  end

  // ASSERTIONS
  // The job table takes a parked job's final end before the next job of its die and queue
  // is refused, because the allocator drops the parked job's hold on that end.
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_assert
    a_park_end_first: assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !refused_behind[c])
    else plog.violation(V_PARK_END_LATE, behind_note[c]);
  end
endmodule

// Member reads of the XOR rebuild as ilc_xor sends them, so the park probe can tell them
// from jobs' array reads.
module ilc_tb_park_member_probe
  import ilc_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic [NUM_CHAN-1:0] mr_valid,
  input xor_read_t           mr
);
  import ilc_tb_park_pkg::*;

  always @(posedge clk)
    if (rst_n === 1'b1)
      for (int c = 0; c < NUM_CHAN; c++)
        if (mr_valid[c] === 1'b1)
          plog.member_sent(int'(mr.gdie) / DIES_PER_CHAN, int'(mr.gdie) % DIES_PER_CHAN, int'(mr.row), int'(mr.sector));
endmodule

bind ilc_xor ilc_tb_park_member_probe u_park_member_probe (
  .clk      (i_clk),
  .rst_n    (i_rst_n),
  .mr_valid (o_mr_valid),
  .mr       (o_mr)
);

bind ilc_top ilc_tb_park_probe u_park_probe (
  .clk          (i_clk),
  .rst_n        (i_rst_n),
  .step_valid   (o_phy_step_valid),
  .step_ready   (i_phy_step_ready),
  .step_op      (o_phy_step_op),
  .step_ce      (o_phy_step_ce),
  .step_arg     (o_phy_step_arg),
  .alloc_req    (alloc_req),
  .alloc_ctx    (alloc_ctx),
  .alloc_ack    (alloc_ack),
  .alloc_ok     (alloc_ok),
  .alloc_slot   (alloc_slot),
  .free_valid   (free_valid),
  .free_slot    (free_slot),
  .jobend_valid (jobend_valid),
  .jobend_ready (jobend_ready),
  .jobend       (jobend),
  .awvalid      (i_csr_awvalid),
  .awready      (o_csr_awready),
  .awaddr       (i_csr_awaddr),
  .wvalid       (i_csr_wvalid),
  .wready       (o_csr_wready),
  .wdata        (i_csr_wdata)
);
`endif
