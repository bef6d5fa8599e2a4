// Reference deficit round-robin of the foreground decoder grants, and a probe on the pool's ports.
package ilc_tb_grant_pkg;

  import ilc_tb_env_pkg::*;

  // Grant rules the probe can hold the pool to
  localparam int RULE_APPLY = 0;     // hard decodes, locator runs and mailbox applies
  localparam int RULE_LOCATOR = 1;   // hard decodes and locator runs
  localparam int RULE_DECODE = 2;    // hard decodes alone
  localparam int NUM_RULES = 3;

  bit grant_check_on;           // misses are counted
  bit grant_model_on;           // the model runs, from the first reset on
  bit grant_trace;              // every grant and flag change of the apply rule is printed

  // The arbiter sees the request flags of the cycle before. A turn gives the queue WEIGHT
  // grants (0 acts as 1) and ends when they are used or when the queue's flag is down in
  // that registered view, in any cycle of the turn. The rest of the deficit is dropped.
  class drr_ref;
    int weight[8];
    int current = -1;
    int deficit;
    bit in_turn;

    function automatic int unit_weight(int q);
      return weight[q] == 0 ? 1 : weight[q];
    endfunction

    function automatic void new_cycle(bit [7:0] view);
      if (in_turn && !view[current]) begin
        in_turn = 0;
        deficit = 0;
      end
    endfunction

    function automatic int pick(bit [7:0] view);
      if (in_turn && view[current]) return current;
      for (int k = 1; k <= 8; k++) begin
        int q;
        q = ((current < 0 ? 7 : current) + k) % 8;
        if (view[q]) return q;
      end
      return -1;
    endfunction

    function automatic void take(int q);
      if (!(in_turn && q == current)) begin
        current = q;
        deficit = unit_weight(q);
        in_turn = 1;
      end
      deficit--;
      if (deficit <= 0) begin
        in_turn = 0;
        deficit = 0;
      end
    endfunction

    function automatic drr_ref copy();
      drr_ref other;
      other = new;
      other.weight = weight;
      other.current = current;
      other.deficit = deficit;
      other.in_turn = in_turn;
      return other;
    endfunction

    function automatic string state();
      if (!in_turn) return $sformatf("no turn open, last turn queue %0d", current);
      return $sformatf("turn of queue %0d with deficit %0d", current, deficit);
    endfunction
  endclass

  class grant_order;
    drr_ref model[NUM_RULES];
    bit [7:0] registered[NUM_RULES];
    bit seen[NUM_RULES];
    int grants[NUM_RULES];
    int wrong[NUM_RULES];
    string first_wrong[NUM_RULES][$];
    int by_kind[3];                // decodes, locator runs, applies seen

    function new();
      foreach (model[r]) model[r] = new;
    endfunction

    function automatic void set_weight(int q, int value);
      foreach (model[r]) model[r].weight[q] = value & 'hFF;
    endfunction

    // Reset of the block, which closes every turn
    function automatic void restart();
      foreach (model[r]) begin
        model[r].current = -1;
        model[r].deficit = 0;
        model[r].in_turn = 0;
        seen[r] = 0;
      end
    endfunction

    // Grants of one cycle against the flags registered in the cycle before. The model follows
    // every grant from reset, and misses count only while the check is on. Grants of one
    // cycle have no order at the ports, so every order is tried and the one with the fewest
    // misses is kept.
    function automatic void step(int rule, bit [7:0] requests, int granted[$]);
      drr_ref best;
      int best_wrong;
      string best_note;
      int orders[$][$];
      bit [7:0] view;
      view = registered[rule];
      registered[rule] = requests;
      if (!seen[rule]) begin
        seen[rule] = 1;
        if (granted.size() != 0 && grant_check_on) begin
          wrong[rule] += granted.size();
          grants[rule] += granted.size();
          note_wrong(rule, $sformatf("%0d: %0d grants in the first cycle after reset", cycle,
                                     granted.size()));
        end
        return;
      end
      model[rule].new_cycle(view);
      if (grant_trace && rule == RULE_APPLY && (granted.size() != 0 || requests != view))
        $display("%0d: grant trace: registered flags %08b, flags now %08b, grants %p, %s", cycle,
                 view, requests, granted, model[rule].state());
      if (granted.size() == 0) return;
      if (granted.size() == 1) orders.push_back(granted);
      else begin
        int perm[$];
        perm = granted;
        perm.sort();
        do begin
          orders.push_back(perm);
        end while (next_perm(perm));
      end
      best_wrong = 1 << 30;
      foreach (orders[o]) begin
        drr_ref trial;
        int misses;
        string note;
        trial = model[rule].copy();
        misses = 0;
        note = "";
        foreach (orders[o][i]) begin
          int g;
          int want;
          g = orders[o][i];
          want = trial.pick(view);
          if (want != g && misses++ == 0)
            note = $sformatf("%0d: grant to queue %0d, expected queue %0d (registered flags %08b, flags now %08b, %s)",
                             cycle, g, want, view, requests, trial.state());
          trial.take(g);
        end
        if (misses < best_wrong) begin
          best = trial;
          best_wrong = misses;
          best_note = note;
        end
      end
      model[rule] = best;
      if (!grant_check_on) return;
      grants[rule] += granted.size();
      wrong[rule] += best_wrong;
      if (best_wrong != 0) note_wrong(rule, best_note);
    endfunction

    function automatic void note_wrong(int rule, string note);
      if (first_wrong[rule].size() >= 8) return;
      first_wrong[rule].push_back(note);
      $display("grant order, rule %0d: %s", rule, note);
    endfunction

    static function automatic bit next_perm(ref int a[$]);
      int i;
      int j;
      i = a.size() - 2;
      while (i >= 0 && a[i] >= a[i + 1]) i--;
      if (i < 0) return 0;
      j = a.size() - 1;
      while (a[j] <= a[i]) j--;
      begin
        int t;
        t = a[i];
        a[i] = a[j];
        a[j] = t;
      end
      for (int lo = i + 1, hi = a.size() - 1; lo < hi; lo++, hi--) begin
        int t;
        t = a[lo];
        a[lo] = a[hi];
        a[hi] = t;
      end
      return 1;
    endfunction

    function automatic void report(string what);
      string names[NUM_RULES] = '{"decodes, locator runs and mailbox applies",
                                  "decodes and locator runs", "decodes alone"};
      $display("%s: %0d hard decode grants, %0d locator runs, %0d mailbox applies", what,
               by_kind[0], by_kind[1], by_kind[2]);
      for (int r = 0; r < NUM_RULES; r++) begin
        $display("%s: deficit round-robin over %s: %0d grants, %0d out of order", what, names[r],
                 grants[r], wrong[r]);
        foreach (first_wrong[r][i]) $display("  %s", first_wrong[r][i]);
      end
    endfunction
  endclass

  grant_order order = new;

endpackage

// Grants and requests on the pool's ports, bound to every ilc_pool. It reads ports only.
module ilc_tb_grant_probe
  import ilc_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic [NUM_QUEUES-1:0]      dec_req,
  input logic                       dec_grant,
  input logic [QUEUE_W-1:0]         dec_grant_q,
  input logic                       loc_req,
  input logic [QUEUE_W-1:0]         loc_q,
  input logic                       loc_grant,
  input logic                       apply_valid,
  input logic                       apply_ready,
  input logic [SLOT_W-1:0]          apply_slot,
  input sect_ctx_t                  slot_ctx [NUM_SLOTS]
);
  import ilc_tb_grant_pkg::*;

  initial begin
    grant_model_on = $test$plusargs("grant_check");
    grant_trace = $test$plusargs("grant_trace");
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) order.restart();
    if (rst_n === 1'b1 && grant_model_on) begin
      bit [7:0] decodes;
      bit [7:0] locators;
      bit [7:0] applies;
      int dec_granted[$];
      int loc_granted[$];
      int app_granted[$];
      dec_granted.delete();
      loc_granted.delete();
      app_granted.delete();
      decodes = 8'(dec_req);
      locators = loc_req === 1'b1 ? 8'(1 << loc_q) : 8'h00;
      applies = apply_valid === 1'b1 ? 8'(1 << slot_ctx[apply_slot].queue) : 8'h00;
      if (dec_grant !== 1'b0 && ($isunknown(dec_req) || $isunknown(dec_grant) || $isunknown(dec_grant_q)))
        $display("%0d: grant probe: unknown pool port, i_dec_req %b o_dec_grant %b o_dec_grant_q %b",
                 ilc_tb_env_pkg::cycle, dec_req, dec_grant, dec_grant_q);
      if (dec_grant === 1'b1) begin
        dec_granted.push_back(int'(dec_grant_q));
        if (grant_check_on) order.by_kind[0]++;
      end
      if (loc_grant === 1'b1) begin
        loc_granted.push_back(int'(loc_q));
        if (grant_check_on) order.by_kind[1]++;
      end
      if (apply_valid === 1'b1 && apply_ready === 1'b1) begin
        app_granted.push_back(int'(slot_ctx[apply_slot].queue));
        if (grant_check_on) order.by_kind[2]++;
      end
      order.step(RULE_DECODE, decodes, dec_granted);
      order.step(RULE_LOCATOR, decodes | locators, {dec_granted, loc_granted});
      order.step(RULE_APPLY, decodes | locators | applies, {dec_granted, loc_granted, app_granted});
    end
  end
endmodule

bind ilc_pool ilc_tb_grant_probe u_grant_probe (
  .clk         (i_clk),
  .rst_n       (i_rst_n),
  .dec_req     (i_dec_req),
  .dec_grant   (o_dec_grant),
  .dec_grant_q (o_dec_grant_q),
  .loc_req     (i_loc_req),
  .loc_q       (i_loc_q),
  .loc_grant   (o_loc_grant),
  .apply_valid (i_apply2_valid),
  .apply_ready (o_apply2_ready),
  .apply_slot  (i_apply2_slot),
  .slot_ctx    (i_slot_ctx)
);
