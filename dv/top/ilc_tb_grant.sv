// Reference weighted round-robin of the foreground decoder grants, and a probe on the pool's ports.
package ilc_tb_grant_pkg;

  import ilc_tb_env_pkg::*;

  // Grant rules the probe can hold the pool to
  localparam int RULE_APPLY = 0;     // hard decodes, locator runs and mailbox applies
  localparam int RULE_LOCATOR = 1;   // hard decodes and locator runs
  localparam int RULE_DECODE = 2;    // hard decodes alone
  localparam int NUM_RULES = 3;

  // A grant is taken as in order when the reference picks it from the requests of its own
  // cycle or of up to LOOK_BACK cycles before, because the arbiter may decide from registered
  // requests.
  localparam int LOOK_BACK = 2;

  // One visit per queue in queue order, up to WEIGHT grants a visit (0 acts as 1). A visit
  // ends when the queue runs out of grants or has no request at a grant, and its unused
  // grants are dropped.
  class wrr_ref;
    int weight[8];
    int current = -1;
    int credit;

    function automatic int unit_weight(int q);
      return weight[q] == 0 ? 1 : weight[q];
    endfunction

    function automatic int pick(bit [7:0] requests);
      if (requests == 0) return -1;
      if (current >= 0 && requests[current] && credit > 0) return current;
      for (int k = 1; k <= 8; k++) begin
        int q;
        q = ((current < 0 ? 7 : current) + k) % 8;
        if (requests[q]) return q;
      end
      return -1;
    endfunction

    function automatic void take(int q);
      if (q == current && credit > 0) begin
        credit--;
      end else begin
        current = q;
        credit = unit_weight(q) - 1;
      end
    endfunction

    function automatic wrr_ref copy();
      wrr_ref other;
      other = new;
      other.weight = weight;
      other.current = current;
      other.credit = credit;
      return other;
    endfunction
  endclass

  class grant_order;
    wrr_ref model[NUM_RULES];
    bit [7:0] history[NUM_RULES][$];
    int grants[NUM_RULES];
    int late[NUM_RULES];           // matched only with an earlier cycle's requests
    int wrong[NUM_RULES];
    string first_wrong[NUM_RULES][$];
    int by_kind[3];                // decodes, locator runs, applies seen

    function new();
      foreach (model[r]) model[r] = new;
    endfunction

    function automatic void set_weight(int q, int value);
      foreach (model[r]) model[r].weight[q] = value & 'hFF;
    endfunction

    // Grants of one cycle, in every order, against the requests of that cycle and the ones
    // before. The order with the fewest misses is kept.
    function automatic void step(int rule, bit [7:0] requests, int granted[$]);
      wrr_ref best;
      int best_wrong;
      int best_late;
      string best_note;
      int orders[$][$];
      history[rule].push_front(requests);
      if (history[rule].size() > LOOK_BACK + 1) void'(history[rule].pop_back());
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
        wrr_ref trial;
        int misses;
        int lates;
        string note;
        trial = model[rule].copy();
        misses = 0;
        lates = 0;
        note = "";
        foreach (orders[o][i]) begin
          int g;
          int want;
          g = orders[o][i];
          want = trial.pick(history[rule][0]);
          if (want != g) begin
            bit found;
            found = 0;
            for (int k = 1; k < history[rule].size(); k++) if (trial.pick(history[rule][k]) == g) found = 1;
            if (found) lates++;
            else begin
              misses++;
              note = $sformatf("%0d: grant to queue %0d, the reference picks %0d (requests %08b, visiting %0d with %0d left)",
                               cycle, g, want, history[rule][0], trial.current, trial.credit);
            end
          end
          trial.take(g);
        end
        if (misses < best_wrong) begin
          best = trial;
          best_wrong = misses;
          best_late = lates;
          best_note = note;
        end
      end
      model[rule] = best;
      grants[rule] += granted.size();
      late[rule] += best_late;
      wrong[rule] += best_wrong;
      if (best_wrong != 0 && first_wrong[rule].size() < 8) begin
        first_wrong[rule].push_back(best_note);
        $display("grant order, rule %0d: %s", rule, best_note);
      end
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
        $display("%s: weighted round-robin over %s: %0d grants, %0d out of order, %0d matched on an earlier cycle's requests",
                 what, names[r], grants[r], wrong[r], late[r]);
        foreach (first_wrong[r][i]) $display("  %s", first_wrong[r][i]);
      end
    endfunction
  endclass

  bit grant_check_on;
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

  always @(posedge clk) begin
    if (rst_n === 1'b1 && grant_check_on) begin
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
        order.by_kind[0]++;
      end
      if (loc_grant === 1'b1) begin
        loc_granted.push_back(int'(loc_q));
        order.by_kind[1]++;
      end
      if (apply_valid === 1'b1 && apply_ready === 1'b1) begin
        app_granted.push_back(int'(slot_ctx[apply_slot].queue));
        order.by_kind[2]++;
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
