// Dispatch-order monitor: first array read of each job at the die against ring order.
package ilc_tb_order_pkg;

  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;

  class order_job;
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
  endclass

  // A job of the queue read on the die while an earlier one of the queue there was not.
  class order_pass;
    order_job later;
    order_job earlier;
  endclass

  class order_monitor;
    bit on = 1;
    order_job open[int];             // by scoreboard job id
    order_job on_die[4][8][$];       // open jobs of each die in submission order
    order_pass passes[$];
    int submissions[8];
    int unsigned xor_group[4];       // XOR_GROUP as last written
    int seen[4][8];                  // array reads of each die taken so far

    // RESULTS
    int checked;
    int skipped;
    int rereads;
    int unmatched;
    int violations;

    function void submitted(int id, int queue, int sq_index, int chan, int die, int row, int kind);
      order_job j;
      j = new;
      j.id = id;
      j.queue = queue;
      j.order = submissions[queue]++;
      j.sq_index = sq_index;
      j.chan = chan;
      j.die = die;
      j.row = row;
      j.kind = kind;
      open[id] = j;
      on_die[chan][die].push_back(j);
    endfunction

    // A job that ends unread drops the passes over it, because only jobs that get a read are ordered.
    function void ended(int id);
      order_job j;
      if (!open.exists(id)) return;
      j = open[id];
      open.delete(id);
      for (int i = 0; i < on_die[j.chan][j.die].size(); i++) begin
        if (on_die[j.chan][j.die][i] == j) begin
          on_die[j.chan][j.die].delete(i);
          break;
        end
      end
      drop_passes_over(j);
    endfunction

    function void block_reset();
      open.delete();
      for (int c = 0; c < 4; c++) for (int d = 0; d < 8; d++) on_die[c][d].delete();
      passes.delete();
      xor_group = '{default: 0};
    endfunction

    function void xor_register_write(int unsigned addr, int unsigned data);
      if (addr >= R_XOR_GROUP && addr < R_XOR_GROUP + 16) xor_group[(addr - R_XOR_GROUP) / 4] = data;
    endfunction

    function void drop_passes_over(order_job j);
      for (int i = passes.size() - 1; i >= 0; i--) if (passes[i].earlier == j) passes.delete(i);
    endfunction

    // XOR GROUPS
    function int group_of(int chan, int die);
      for (int k = 0; k < 4; k++) if (xor_group[k][8 * chan + die]) return k;
      return -1;
    endfunction

    // A member read of a rebuild uses the target's row on the other dies of its group.
    function bit member_read_possible(int chan, int die, int row);
      int group;
      group = group_of(chan, die);
      if (group < 0) return 0;
      foreach (open[id]) begin
        order_job o;
        o = open[id];
        if (o.row != row || o.kind != 0 || !(o.read || o.skipped)) continue;
        if (o.chan == chan && o.die == die) continue;
        if (group_of(o.chan, o.die) == group) return 1;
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
      order_job same_row[$];
      order_job unread[$];
      order_job j;
      for (int i = 0; i < on_die[chan][die].size(); i++) begin
        if (on_die[chan][die][i].row != row) continue;
        same_row.push_back(on_die[chan][die][i]);
        if (!on_die[chan][die][i].read && !on_die[chan][die][i].skipped)
          unread.push_back(on_die[chan][die][i]);
      end
      if (same_row.size() == 0) begin
        unmatched++;
        return;
      end
      if (unread.size() == 0) begin
        rereads++;
        return;
      end

      // Ambiguous: same ROW twice on the die, or a possible member read
      if (same_row.size() > 1 || member_read_possible(chan, die, row)) begin
        skipped++;
        foreach (unread[i]) begin
          unread[i].skipped = 1;
          drop_passes_over(unread[i]);
        end
        return;
      end

      // First read of the job
      j = unread[0];
      j.read = 1;
      j.read_cycle = at;
      checked++;
      for (int i = passes.size() - 1; i >= 0; i--) begin
        if (passes[i].earlier != j) continue;
        violations++;
        tb_error($sformatf({"order: queue %0d die %0d.%0d: ring index %0d (row %06h, kind %0d) had its ",
                            "first array read at cycle %0d, ahead of ring index %0d (row %06h, kind %0d), ",
                            "first read at cycle %0d"},
                           j.queue, chan, die, passes[i].later.sq_index, passes[i].later.row,
                           passes[i].later.kind, passes[i].later.read_cycle, j.sq_index, j.row, j.kind,
                           at));
        passes.delete(i);
      end
      for (int i = 0; i < on_die[chan][die].size(); i++) begin
        order_job e;
        order_pass p;
        e = on_die[chan][die][i];
        if (e.queue != j.queue || e.order >= j.order || e.read || e.skipped) continue;
        p = new;
        p.later = j;
        p.earlier = e;
        passes.push_back(p);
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
