// Reference deficit round-robin of the foreground decoder grants, and a probe on the pool's ports.
package ilc_tb_grant_pkg;

  import ilc_tb_env_pkg::*;

  bit grant_check_on;           // misses are counted
  bit grant_model_on;           // the model runs, from the first reset on
  bit grant_trace;              // every grant and flag change is printed

  // Weighted deficit round-robin on the request flags of the cycle before. A turn gives its
  // queue WEIGHT grants (0 acts as 1) and ends when none is left or in a cycle whose
  // registered flag of the queue is down, and the rest is dropped. The turn passes to the
  // first queue flagged after the one that ended, that queue last, in a cycle with no grant:
  // the cycle after the last grant, or the cycle of the lowered flag itself. After reset the
  // turn has just ended at queue 0.
  class drr_ref;
    int weight[8];
    int current;
    int deficit;
    bit in_turn;

    function new();
      restart();
    endfunction

    function automatic void restart();
      current = 0;
      deficit = 0;
      in_turn = 0;
    endfunction

    function automatic int unit_weight(int q);
      return weight[q] == 0 ? 1 : weight[q];
    endfunction

    // The queue that may be granted in a cycle with this view, or -1
    function automatic int decide(bit [7:0] view);
      if (in_turn && !view[current]) begin
        in_turn = 0;
        deficit = 0;
      end
      if (!in_turn) begin
        for (int k = 1; k <= 8; k++) begin
          int q;
          q = (current + k) % 8;
          if (view[q]) begin
            current = q;
            deficit = unit_weight(q);
            in_turn = 1;
            break;
          end
        end
        return -1;
      end
      return current;
    endfunction

    // A grant the reference did not allow starts a turn of its own queue, so that one miss
    // is not counted again at every later grant.
    function automatic void take(int q);
      if (!in_turn || q != current) begin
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

    function automatic string state();
      if (!in_turn) return $sformatf("turn ended at queue %0d", current);
      return $sformatf("turn of queue %0d with %0d grants left", current, deficit);
    endfunction
  endclass

  class grant_order;
    drr_ref model = new;
    bit [7:0] registered;
    bit seen;
    int grants;
    int wrong;
    string first_wrong[$];
    int by_kind[3];                // decodes, locator runs, applies seen

    function automatic void set_weight(int q, int value);
      model.weight[q] = value & 'hFF;
    endfunction

    function automatic void restart();
      model.restart();
      seen = 0;
    endfunction

    // One cycle of the pool: the flags seen now, which the arbiter registers for the next
    // cycle, and the grants made in this cycle.
    function automatic void step(bit [7:0] requests, int granted[$]);
      bit [7:0] view;
      string prior;
      int allowed;
      view = seen ? registered : 8'h00;
      registered = requests;
      seen = 1;
      prior = model.state();
      allowed = model.decide(view);
      if (grant_trace && (granted.size() != 0 || requests != view))
        $display("%0d: grant trace: registered flags %08b, flags now %08b, grants %p, %s", cycle,
                 view, requests, granted, prior);
      foreach (granted[i]) begin
        if (grant_check_on) begin
          grants++;
          if (i > 0 || granted[i] != allowed) begin
            wrong++;
            if (first_wrong.size() < 8) begin
              string note;
              note = $sformatf("%0d: grant to queue %0d, expected %s (registered flags %08b, flags now %08b, %s)",
                               cycle, granted[i],
                               i > 0 ? "one grant a cycle" :
                               (allowed < 0 ? "no grant" : $sformatf("queue %0d", allowed)),
                               view, requests, prior);
              first_wrong.push_back(note);
              $display("grant order: %s", note);
            end
          end
        end
        model.take(granted[i]);
      end
    endfunction

    function automatic void report(string what);
      $display("%s: %0d hard decode grants, %0d locator runs, %0d mailbox applies", what,
               by_kind[0], by_kind[1], by_kind[2]);
      $display("%s: deficit round-robin on registered flags: %0d grants, %0d out of order", what,
               grants, wrong);
      foreach (first_wrong[i]) $display("  %s", first_wrong[i]);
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
  input logic                       apply_pos_valid,
  input logic                       apply_pos_ready,
  input logic                       apply_pos_last,
  input logic                       chase_valid,
  input logic                       chase_ready,
  input logic                       chase_pos_valid,
  input logic                       chase_pos_ready,
  input logic                       chase_pos_last,
  input sect_ctx_t                  slot_ctx [NUM_SLOTS]
);
  import ilc_tb_grant_pkg::*;

  // The apply stage as seen at the two apply ports. It is taken by a Chase
  // apply's handshake or a mailbox apply's grant and is free again after the
  // last position of that apply. A waiting mailbox apply raises its queue's
  // flag only while the stage will be free in the next cycle, so it drops in
  // the cycle of its own grant.
  bit stage_busy;
  bit stage_take;
  bit stage_end;
  bit stage_free_next;

  always_comb begin
    stage_take = (apply_valid === 1'b1 && apply_ready === 1'b1) ||
                 (chase_valid === 1'b1 && chase_ready === 1'b1);
    stage_end = (apply_pos_valid === 1'b1 && apply_pos_ready === 1'b1 && apply_pos_last === 1'b1) ||
                (chase_pos_valid === 1'b1 && chase_pos_ready === 1'b1 && chase_pos_last === 1'b1);
    stage_free_next = !stage_take && (!stage_busy || stage_end);
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) stage_busy <= 1'b0;
    else if (stage_take) stage_busy <= 1'b1;
    else if (stage_end) stage_busy <= 1'b0;
  end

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
      applies = (apply_valid === 1'b1 && stage_free_next) ? 8'(1 << slot_ctx[apply_slot].queue) : 8'h00;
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
      order.step(decodes | locators | applies, {dec_granted, loc_granted, app_granted});
    end
  end
endmodule

bind ilc_pool ilc_tb_grant_probe u_grant_probe (
  .clk             (i_clk),
  .rst_n           (i_rst_n),
  .dec_req         (i_dec_req),
  .dec_grant       (o_dec_grant),
  .dec_grant_q     (o_dec_grant_q),
  .loc_req         (i_loc_req),
  .loc_q           (i_loc_q),
  .loc_grant       (o_loc_grant),
  .apply_valid     (i_apply2_valid),
  .apply_ready     (o_apply2_ready),
  .apply_slot      (i_apply2_slot),
  .apply_pos_valid (i_apply2_pos_valid),
  .apply_pos_ready (o_apply2_pos_ready),
  .apply_pos_last  (i_apply2_pos_last),
  .chase_valid     (i_apply_valid),
  .chase_ready     (o_apply_ready),
  .chase_pos_valid (i_apply_pos_valid),
  .chase_pos_ready (o_apply_pos_ready),
  .chase_pos_last  (i_apply_pos_last),
  .slot_ctx        (i_slot_ctx)
);
