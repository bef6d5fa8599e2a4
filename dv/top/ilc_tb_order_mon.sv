// Dispatch-order monitor: first array read of each job at the die against ring order.
package ilc_tb_order_mon_pkg;

  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;

  // Structs rather than objects, because a new object would take a value from the random
  // generator of the test's thread and change its stimulus.
  typedef struct {
    int id;
    int queue;
    int order;                   // submission count of its queue
    int sq_index;
    int chan;
    int die;
    int row;
    int kind;
    bit read;
    bit skipped;                 // its first read could not be told apart
    longint unsigned read_cycle;
  } order_job_t;

  // A job of the queue read on the die while an earlier one of the queue there was not.
  typedef struct {
    order_job_t later;
    int earlier;
  } order_pass_t;

  class order_monitor;
    bit on = 1;
    order_job_t open[int];           // by scoreboard job id
    int on_die[4][8][$];             // ids of the open jobs of each die in submission order
    order_pass_t passes[$];
    int submissions[8];
    int unsigned xor_group[4];       // the scoreboard's copy of XOR_GROUP
    int seen[4][8];                  // array reads of each die taken so far

    // RESULTS
    int checked;
    int skipped;
    int rereads;
    int unmatched;
    int violations;

    function void submitted(int id, int queue, int sq_index, int chan, int die, int row, int kind);
      order_job_t j;
      j = '{default: 0};
      j.id = id;
      j.queue = queue;
      j.order = submissions[queue]++;
      j.sq_index = sq_index;
      j.chan = chan;
      j.die = die;
      j.row = row;
      j.kind = kind;
      open[id] = j;
      on_die[chan][die].push_back(id);
    endfunction

    // A job that ends unread drops the passes over it, because only jobs that get a read are ordered.
    function void ended(int id);
      int chan;
      int die;
      if (!open.exists(id)) return;
      chan = open[id].chan;
      die = open[id].die;
      open.delete(id);
      for (int i = 0; i < on_die[chan][die].size(); i++) begin
        if (on_die[chan][die][i] == id) begin
          on_die[chan][die].delete(i);
          break;
        end
      end
      drop_passes_over(id);
    endfunction

    function void block_reset();
      open.delete();
      for (int c = 0; c < 4; c++) for (int d = 0; d < 8; d++) on_die[c][d].delete();
      passes.delete();
      xor_group = '{default: 0};
    endfunction

    function void drop_passes_over(int id);
      for (int i = passes.size() - 1; i >= 0; i--) if (passes[i].earlier == id) passes.delete(i);
    endfunction

    // A member read of a rebuild uses the target's row on the other dies of its group.
    function bit member_read_possible(int chan, int die, int row);
      int members[$];
      if (xor_members_of(xor_group, chan, die, members) == 0) return 0;
      foreach (open[id]) begin
        if (open[id].row != row || open[id].kind != 0 || !(open[id].read || open[id].skipped)) continue;
        foreach (members[m]) if (members[m] == 8 * open[id].chan + open[id].die) return 1;
      end
      return 0;
    endfunction

    // ARRAY READS
    // Called every cycle. A die starts at most one array read in a cycle.
    function void poll();
      for (int c = 0; c < 4; c++) begin
        for (int d = 0; d < 8; d++) begin
          nand_die die;
          die = dies[c][d];
          if (die == null || die.array_reads == seen[c][d]) continue;
          seen[c][d] = die.array_reads;
          if (on) array_read(c, d, die.preg_row, die.row_reads[die.preg_row][$]);
        end
      end
    endfunction

    function void array_read(int chan, int die, int row, longint unsigned at);
      int same_row;
      int unread[$];
      int id;
      same_row = 0;
      for (int i = 0; i < on_die[chan][die].size(); i++) begin
        int k;
        k = on_die[chan][die][i];
        if (open[k].row != row) continue;
        same_row++;
        if (!open[k].read && !open[k].skipped) unread.push_back(k);
      end
      if (same_row == 0) begin
        unmatched++;
        return;
      end
      if (unread.size() == 0) begin
        rereads++;
        return;
      end

      // Ambiguous: same ROW twice on the die, or a possible member read
      if (same_row > 1 || member_read_possible(chan, die, row)) begin
        skipped++;
        foreach (unread[i]) begin
          open[unread[i]].skipped = 1;
          drop_passes_over(unread[i]);
        end
        return;
      end

      // First read of the job
      id = unread[0];
      open[id].read = 1;
      open[id].read_cycle = at;
      checked++;
      for (int i = passes.size() - 1; i >= 0; i--) begin
        if (passes[i].earlier != id) continue;
        violations++;
        tb_error($sformatf({"order: queue %0d die %0d.%0d: ring index %0d (row %06h, kind %0d) had its ",
                            "first array read at cycle %0d, ahead of ring index %0d (row %06h, kind %0d), ",
                            "first read at cycle %0d"},
                           open[id].queue, chan, die, passes[i].later.sq_index, passes[i].later.row,
                           passes[i].later.kind, passes[i].later.read_cycle, open[id].sq_index,
                           open[id].row, open[id].kind, at));
        passes.delete(i);
      end
      for (int i = 0; i < on_die[chan][die].size(); i++) begin
        int k;
        k = on_die[chan][die][i];
        if (open[k].queue != open[id].queue || open[k].order >= open[id].order) continue;
        if (open[k].read || open[k].skipped) continue;
        passes.push_back('{later: open[id], earlier: k});
      end
    endfunction

    function void finish();
      if (!on) begin
        $display("order: monitor off");
        return;
      end
      $display("order: %0d first array reads checked, %0d skipped as ambiguous, %0d re-reads, %0d reads of no open job, %0d out of ring order",
               checked, skipped, rereads, unmatched, violations);
    endfunction
  endclass

  order_monitor order = new;

endpackage
