// Cross-die XOR rebuild of one failed sector at a time.
module ilc_xor
  import ilc_pkg::*;
#(
    parameter int BOUND_K = 1 << 21  // response bound of the units around, for the assertions
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input logic [XSHARE_W-1:0] i_xor_share,
    input logic [NUM_DIES-1:0] i_xor_group [NUM_XOR_GROUPS],
    input logic [NUM_CHAN-1:0] i_chan_reset,

    // Slot table and discard flags
    input sect_ctx_t                 i_slot_ctx[NUM_SLOTS],
    input logic      [NUM_SLOTS-1:0] i_discard,

    // Rebuild wait lists
    input  logic [NUM_QUEUES-1:0] i_xw_req,
    input  logic [    SLOT_W-1:0] i_xw_slot   [NUM_QUEUES],
    output logic                  o_xw_grant,
    output logic [   QUEUE_W-1:0] o_xw_grant_q,

    // Member reads
    output logic      [NUM_CHAN-1:0] o_mr_valid,
    output xor_read_t                o_mr,
    output logic                     o_cancel,
    output logic      [  XNUM_W-1:0] o_cancel_num,

    // Accumulator asks and answers
    input  logic       [NUM_CHAN-1:0] i_ask_valid,
    output logic       [NUM_CHAN-1:0] o_ask_ready,
    input  xor_ask_t                  i_ask        [NUM_CHAN],
    output logic       [NUM_CHAN-1:0] o_grant_valid,
    output xor_grant_t                o_grant,

    // Member ends and syndrome results
    input logic      [NUM_CHAN-1:0] i_mend_valid,
    input xor_mend_t                i_mend       [NUM_CHAN],
    input logic      [NUM_CHAN-1:0] i_msynd_valid,
    input xor_synd_t                i_msynd      [NUM_CHAN],

    // Member decode
    output logic         o_mdec_req,
    output xor_dec_t     o_mdec,
    input  logic         i_mdec_grant,
    input  logic         i_mdec_res_valid,
    output logic         o_mdec_res_ready,
    input  xor_dec_res_t i_mdec_res,

    // Check
    output logic         o_chk_valid,
    input  logic         i_chk_ready,
    output xor_dec_t     o_chk,
    input  logic         i_chk_res_valid,
    output logic         o_chk_res_ready,
    input  xor_dec_res_t i_chk_res,

    // Rebuild end
    output logic     o_xres_valid,
    input  logic     i_xres_ready,
    output xor_res_t o_xres,

    // Bank lease
    output logic                      o_lease_on,
    output logic        [ BANK_W-1:0] o_lease_bank,
    input  logic        [NUM_CHAN-1:0] i_lease_ask,
    output logic        [NUM_CHAN-1:0] o_lease_grant,
    input  logic        [NUM_CHAN-1:0] i_bank_use,
    input  logic        [NUM_CHAN-1:0] i_mlast,

    // Status and counts
    output xor_status_t               o_status,
    output logic                      o_count_valid,
    output logic        [QUEUE_W-1:0] o_count_queue,
    output logic                      o_count_ok
);

  localparam int ASKQ_W = $clog2(NUM_DIES);
  localparam int GCNT_W = XMEMBERS_W + 1;
  localparam int LAG_W = 2;
  localparam logic [LAG_W-1:0] LEASE_LAG = 2'd3;  // cycles from a lease grant to its bank use here

  typedef enum logic [2:0] {
    XS_IDLE  = 3'd0,
    XS_CTX   = 3'd1,  // target slot known, context read
    XS_GROUP = 3'd2,  // member mask found
    XS_COUNT = 3'd3,  // member count, first member read next
    XS_RUN   = 3'd4,  // member reads, grants and ends, or the drain
    XS_CHECK = 3'd5,  // recompute-only pass asked
    XS_CWAIT = 3'd6,  // its result awaited
    XS_END   = 3'd7   // result offered to the recovery controller
  } xstate_e;

  // Granted member, from its grant to its end
  typedef enum logic [1:0] {
    CP_DOUT    = 2'd0,  // data-out, syndrome result awaited
    CP_DEC_REQ = 2'd1,  // decode asked
    CP_DEC_RUN = 2'd2   // decode granted, its end awaited
  } cphase_e;

  xstate_e state_r;
  logic [XNUM_W-1:0] num_r;
  logic [SLOT_W-1:0] slot_r;
  logic [QUEUE_W-1:0] queue_r;
  logic [PTYPE_W-1:0] ptype_r;
  logic [ROW_W-1:0] row_r;
  logic [SECT_W-1:0] sector_r;
  mode_t mode_r;
  logic [GDIE_W-1:0] target_r;
  logic [NUM_DIES-1:0] mask_r;
  logic [GCNT_W-1:0] members_r;
  logic [GCNT_W-1:0] grants_r;
  logic [NUM_DIES-1:0] pend_r;  // member reads still to send
  logic [NUM_DIES-1:0] out_r;  // sent, neither granted nor ended
  logic [NUM_DIES-1:0] asked_r;  // ask taken, waiting for its answer
  logic cur_valid_r;
  logic [GDIE_W-1:0] cur_gdie_r;
  cphase_e cur_phase_r;
  logic drain_r;
  xor_last_e cause_r;
  logic chk_ok_r;
  logic active_r;
  logic mpri_r;  // the head member waits only for leases
  logic lease_busy;

  // INPUT REGISTERS
  logic [XSHARE_W-1:0] share_r;
  logic [NUM_DIES-1:0] group_r[NUM_XOR_GROUPS];
  logic [NUM_DIES-1:0] own_r[NUM_XOR_GROUPS];  // group k without lower groups
  logic [NUM_CHAN-1:0] chan_reset_r;
  logic discard_r;
  logic [NUM_CHAN-1:0] mend_valid_r;
  xor_mend_t mend_r[NUM_CHAN];
  logic [NUM_CHAN-1:0] msynd_valid_r;
  xor_synd_t msynd_r[NUM_CHAN];
  logic mdec_res_valid_r;
  xor_dec_res_t mdec_res_r;
  logic chk_res_valid_r;
  xor_dec_res_t chk_res_r;

  // Decoded in full, because the slot number reaches past the last slot
  logic slot_discard;

  always_comb begin
    slot_discard = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_r == SLOT_W'(s)) slot_discard = i_discard[s];
    end
  end

  // A die's group is the lowest one that has it
  logic [NUM_DIES-1:0] own_nxt[NUM_XOR_GROUPS];

  always_comb begin
    logic [NUM_DIES-1:0] lower;
    lower = '0;
    for (int k = 0; k < NUM_XOR_GROUPS; k++) begin
      own_nxt[k] = group_r[k] & ~lower;
      lower = lower | group_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r          <= '0;
      chan_reset_r     <= '0;
      discard_r        <= 1'b0;
      mend_valid_r     <= '0;
      msynd_valid_r    <= '0;
      mdec_res_valid_r <= 1'b0;
      chk_res_valid_r  <= 1'b0;
      for (int k = 0; k < NUM_XOR_GROUPS; k++) begin
        group_r[k] <= '0;
        own_r[k]   <= '0;
      end
    end else begin
      share_r          <= i_xor_share;
      chan_reset_r     <= i_chan_reset;
      discard_r        <= slot_discard && (state_r != XS_IDLE);
      mend_valid_r     <= i_mend_valid;
      msynd_valid_r    <= i_msynd_valid;
      mdec_res_valid_r <= i_mdec_res_valid;
      chk_res_valid_r  <= i_chk_res_valid;
      for (int k = 0; k < NUM_XOR_GROUPS; k++) begin
        group_r[k] <= i_xor_group[k];
        own_r[k]   <= own_nxt[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mend_r     <= i_mend;
    msynd_r    <= i_msynd;
    mdec_res_r <= i_mdec_res;
    chk_res_r  <= i_chk_res;
  end

  function automatic logic [CHAN_W-1:0] chan_of(logic [GDIE_W-1:0] gdie);
    return CHAN_W'(gdie >> DIE_W);
  endfunction

  // Dies of one channel as a mask
  function automatic logic [NUM_DIES-1:0] chan_dies(int c);
    logic [NUM_DIES-1:0] dies;
    dies = '0;
    for (int d = 0; d < DIES_PER_CHAN; d++) dies[c*DIES_PER_CHAN+d] = 1'b1;
    return dies;
  endfunction

  // REBUILD START
  // The grant follows the requests of the same cycle, as Chase's does, so
  // that a head the recovery controller has just popped is never taken.
  logic                  share_on;
  logic                  take;
  logic [NUM_QUEUES-1:0] take_hot;
  logic [   QUEUE_W-1:0] take_q;
  logic [      RR_W-1:0] take_after_r;

  assign share_on = (share_r != '0);
  assign take_hot = NUM_QUEUES'(rr_onehot(RR_W'(i_xw_req), take_after_r));
  assign take = (i_xw_req != '0) && share_on && (state_r == XS_IDLE) && i_rst_n;

  always_comb begin
    take_q = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (take_hot[q]) take_q = take_q | QUEUE_W'(q);
    end
  end

  assign o_xw_grant   = take;
  assign o_xw_grant_q = take_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) take_after_r <= '0;
    else if (take) take_after_r <= rr_after(RR_W'(take_hot));
  end

  // Context, group and member mask
  logic  [ QUEUE_W-1:0] ctx_queue;
  logic  [ PTYPE_W-1:0] ctx_ptype;
  logic  [   ROW_W-1:0] ctx_row;
  logic  [  SECT_W-1:0] ctx_sector;
  mode_t                ctx_mode;
  logic  [  GDIE_W-1:0] ctx_gdie;
  logic  [NUM_DIES-1:0] group_hit;

  always_comb begin
    ctx_queue  = '0;
    ctx_ptype  = '0;
    ctx_row    = '0;
    ctx_sector = '0;
    ctx_mode   = '0;
    ctx_gdie   = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_r == SLOT_W'(s)) begin
        ctx_queue  = i_slot_ctx[s].queue;
        ctx_ptype  = i_slot_ctx[s].ptype;
        ctx_row    = i_slot_ctx[s].row;
        ctx_sector = i_slot_ctx[s].sector;
        ctx_mode   = i_slot_ctx[s].mode;
        ctx_gdie   = {i_slot_ctx[s].chan, i_slot_ctx[s].die};
      end
    end
  end

  always_comb begin
    group_hit = '0;
    for (int k = NUM_XOR_GROUPS - 1; k >= 0; k--) begin
      if (own_r[k][target_r]) group_hit = own_r[k];
    end
  end

  // Reset so that the status and the request payloads are known from reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r    <= '0;
      queue_r   <= '0;
      ptype_r   <= '0;
      row_r     <= '0;
      sector_r  <= '0;
      mode_r    <= '0;
      target_r  <= '0;
      mask_r    <= '0;
      members_r <= '0;
    end else begin
      if (take) slot_r <= i_xw_slot[take_q];
      if (state_r == XS_CTX) begin
        queue_r  <= ctx_queue;
        ptype_r  <= ctx_ptype;
        row_r    <= ctx_row;
        sector_r <= ctx_sector;
        mode_r   <= ctx_mode;
        target_r <= ctx_gdie;
      end
      if (state_r == XS_GROUP) mask_r <= group_hit & ~(NUM_DIES'(1) << target_r);
      if (state_r == XS_COUNT) members_r <= GCNT_W'($countones(mask_r));
    end
  end

  // MEMBER READS
  // One a cycle, lowest die first.
  logic                     send_any;
  logic      [  GDIE_W-1:0] send_gdie;
  logic                     send_blocked;
  logic                     send;
  logic      [NUM_CHAN-1:0] mr_valid_r;
  xor_read_t                mr_r;

  always_comb begin
    send_any  = 1'b0;
    send_gdie = '0;
    for (int g = NUM_DIES - 1; g >= 0; g--) begin
      if (pend_r[g]) begin
        send_any  = 1'b1;
        send_gdie = GDIE_W'(g);
      end
    end
  end

  assign send_blocked = chan_reset_r[chan_of(send_gdie)];
  assign send = (state_r == XS_RUN) && !drain_r && send_any && !send_blocked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mr_valid_r <= '0;
    else mr_valid_r <= send ? (NUM_CHAN'(1) << chan_of(send_gdie)) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      mr_r.num    <= num_r;
      mr_r.gdie   <= send_gdie;
      mr_r.queue  <= queue_r;
      mr_r.ptype  <= ptype_r;
      mr_r.row    <= row_r;
      mr_r.sector <= sector_r;
      mr_r.mode   <= mode_r;
      mr_r.slot   <= slot_r;
    end
  end

  assign o_mr_valid   = mr_valid_r;
  assign o_mr         = mr_r;
  assign o_cancel     = drain_r && (state_r == XS_RUN);
  assign o_cancel_num = num_r;

  // ASK INTAKE
  // Ready goes round-robin to a channel that asked in the cycle before,
  // never to the one taken in this cycle, so one ask is taken a cycle.
  logic     [NUM_CHAN-1:0] ask_ready_r;
  logic     [NUM_CHAN-1:0] ask_take;
  logic     [NUM_CHAN-1:0] ask_next;
  logic     [    RR_W-1:0] ask_after_r;
  logic                    ask_valid_r;
  logic     [  GDIE_W-1:0] ask_gdie_r;
  logic     [  XNUM_W-1:0] ask_num_r;
  xor_ask_t                ask_in;

  logic     [NUM_CHAN-1:0] ask_wait;

  assign ask_take = i_ask_valid & ask_ready_r;
  assign ask_wait = i_ask_valid & ~ask_take;
  assign ask_next = NUM_CHAN'(rr_onehot(RR_W'(ask_wait), ask_after_r));

  always_comb begin
    ask_in = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (ask_take[c]) ask_in = i_ask[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ask_ready_r <= '0;
      ask_after_r <= '0;
      ask_valid_r <= 1'b0;
    end else begin
      ask_ready_r <= ask_next;
      if (ask_take != '0) ask_after_r <= rr_after(RR_W'(ask_take));
      ask_valid_r <= (ask_take != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (ask_take[c]) ask_gdie_r <= {CHAN_W'(c), ask_in.die};
    end
    if (ask_take != '0) ask_num_r <= ask_in.num;
  end

  assign o_ask_ready = ask_ready_r;

  // An ask of the rebuild in flight waits in the queue. Any other is refused.
  logic ask_current;
  logic ask_stale;

  assign ask_current = ask_valid_r && (state_r == XS_RUN) && (ask_num_r == num_r) &&
      out_r[ask_gdie_r] && !asked_r[ask_gdie_r];
  assign ask_stale = ask_valid_r && !ask_current;

  // Ask queue, in the order taken
  logic [GDIE_W-1:0] askq_r     [NUM_DIES];
  logic [ASKQ_W-1:0] askq_wr_r;
  logic [ASKQ_W-1:0] askq_rd_r;
  logic [  ASKQ_W:0] askq_cnt_r;
  logic              askq_pop;
  logic [GDIE_W-1:0] askq_head;

  assign askq_head = askq_r[askq_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == XS_IDLE) begin
      askq_wr_r  <= '0;
      askq_rd_r  <= '0;
      askq_cnt_r <= '0;
    end else begin
      if (ask_current) askq_wr_r <= askq_wr_r + ASKQ_W'(1);
      if (askq_pop) askq_rd_r <= askq_rd_r + ASKQ_W'(1);
      askq_cnt_r <= askq_cnt_r + (ASKQ_W + 1)'(ask_current) - (ASKQ_W + 1)'(askq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ask_current) askq_r[askq_wr_r] <= ask_gdie_r;
  end

  // ANSWERS
  // A refusal of a stale ask goes first. The queue head is answered once
  // the member granted before has ended, or at once in a drain.
  logic                      head_live;
  logic                      give;
  logic                      refuse_head;
  logic       [NUM_CHAN-1:0] grant_valid_r;
  xor_grant_t                grant_r;

  assign askq_pop = (state_r == XS_RUN) && !ask_stale && (askq_cnt_r != '0) &&
      (drain_r || (!cur_valid_r && mpri_r && !lease_busy));
  assign head_live = out_r[askq_head] && !chan_reset_r[chan_of(askq_head)];
  assign give = askq_pop && head_live && !drain_r;
  assign refuse_head = askq_pop && head_live && drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grant_valid_r <= '0;
    else if (ask_stale) grant_valid_r <= NUM_CHAN'(1) << chan_of(ask_gdie_r);
    else if (give || refuse_head) grant_valid_r <= NUM_CHAN'(1) << chan_of(askq_head);
    else grant_valid_r <= '0;
  end

  always_ff @(posedge i_clk) begin
    if (ask_stale) begin
      grant_r.num   <= ask_num_r;
      grant_r.die   <= ask_gdie_r[DIE_W-1:0];
      grant_r.ok    <= 1'b0;
      grant_r.first <= 1'b0;
    end else if (askq_pop) begin
      grant_r.num   <= num_r;
      grant_r.die   <= askq_head[DIE_W-1:0];
      grant_r.ok    <= give;
      grant_r.first <= give && (grants_r == '0);
    end
  end

  assign o_grant_valid = grant_valid_r;
  assign o_grant       = grant_r;

  // MEMBER ENDS
  // Messages of another rebuild, or for a member not in the state they
  // imply, are dropped.
  logic [NUM_DIES-1:0] mend_cancel;
  logic [NUM_DIES-1:0] mend_timeout;
  logic                cur_timeout;
  logic                cur_synd;
  logic                cur_synd_zero;
  logic [NUM_DIES-1:0] reset_dies;
  logic                cur_reset;
  logic                dec_end;
  logic                dec_fail;

  always_comb begin
    mend_cancel  = '0;
    mend_timeout = '0;
    cur_timeout  = 1'b0;
    reset_dies   = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      logic [GDIE_W-1:0] gdie;
      gdie = {CHAN_W'(c), mend_r[c].die};
      if (mend_valid_r[c] && (state_r == XS_RUN) && (mend_r[c].num == num_r)) begin
        if (out_r[gdie] && !asked_r[gdie]) begin
          if (mend_r[c].kind == MEND_TIMEOUT) mend_timeout[gdie] = 1'b1;
          else mend_cancel[gdie] = 1'b1;
        end
        if (cur_valid_r && (cur_gdie_r == gdie) && (cur_phase_r == CP_DOUT) &&
            (mend_r[c].kind == MEND_TIMEOUT))
          cur_timeout = 1'b1;
      end
      if (chan_reset_r[c]) reset_dies = reset_dies | chan_dies(c);
    end
  end

  always_comb begin
    cur_synd      = 1'b0;
    cur_synd_zero = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (msynd_valid_r[c] && (msynd_r[c].num == num_r) && (state_r == XS_RUN) &&
          cur_valid_r && (cur_phase_r == CP_DOUT) && (chan_of(
              cur_gdie_r
          ) == CHAN_W'(c))) begin
        cur_synd      = 1'b1;
        cur_synd_zero = msynd_r[c].zero;
      end
    end
  end

  assign cur_reset = cur_valid_r && (cur_phase_r == CP_DOUT) && reset_dies[cur_gdie_r];
  assign dec_end = mdec_res_valid_r && (mdec_res_r.num == num_r) && (state_r == XS_RUN) &&
      cur_valid_r && (cur_phase_r == CP_DEC_RUN);
  assign dec_fail = dec_end && !mdec_res_r.ok;

  // BANK LEASE
  // The head member's ask counts from the first cycle in which only leases
  // keep it waiting. Until then every lease ask is granted in the cycle it
  // is seen, so the leases asked before or in that cycle are already out,
  // and the member is granted once they have ended. Later asks wait until
  // the member's last beat.
  logic                      head_wait;
  logic                      acc_out_r;
  logic                      lease_free;
  logic       [NUM_CHAN-1:0] lease_grant_r;
  logic       [NUM_CHAN-1:0] lease_give;
  logic       [NUM_CHAN-1:0] use_r;
  logic       [NUM_CHAN-1:0] mlast_r;
  logic       [   LAG_W-1:0] lag_r         [NUM_CHAN];
  logic       [  BANK_W-1:0] lease_bank_r;
  logic       [NUM_CHAN-1:0] owner_hot;
  logic                      acc_end;

  assign head_wait = (state_r == XS_RUN) && (askq_cnt_r != '0) && !cur_valid_r && !drain_r;
  assign owner_hot = NUM_CHAN'(1) << (lease_bank_r >> 1);

  always_comb begin
    lease_busy = (use_r & ~owner_hot) != '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (lag_r[c] != '0) lease_busy = 1'b1;
    end
  end

  assign lease_free = !mpri_r && !acc_out_r;
  assign lease_give = lease_free ? (i_lease_ask & ~lease_grant_r) : '0;
  assign acc_end = (mlast_r[chan_of(cur_gdie_r)] && cur_phase_r == CP_DOUT) || cur_timeout ||
      cur_reset || cur_synd || !cur_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mpri_r        <= 1'b0;
      acc_out_r     <= 1'b0;
      lease_grant_r <= '0;
      use_r         <= '0;
      mlast_r       <= '0;
      lease_bank_r  <= '0;
      for (int c = 0; c < NUM_CHAN; c++) lag_r[c] <= '0;
    end else begin
      mpri_r        <= head_wait && !askq_pop;
      lease_grant_r <= lease_give;
      use_r         <= i_bank_use;
      mlast_r       <= i_mlast;
      if (take) lease_bank_r <= slot_bank(i_xw_slot[take_q]);
      if (give) acc_out_r <= 1'b1;
      else if (acc_end) acc_out_r <= 1'b0;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (lease_give[c]) lag_r[c] <= LEASE_LAG;
        else if (lag_r[c] != '0) lag_r[c] <= lag_r[c] - LAG_W'(1);
      end
    end
  end

  assign o_lease_on    = active_r;
  assign o_lease_bank  = lease_bank_r;
  assign o_lease_grant = lease_grant_r;

  // DRAIN CAUSES
  // The lowest code wins among causes of one cycle, and the first cycle's
  // cause is kept.
  logic      member_reset;
  logic      any_cause;
  xor_last_e new_cause;

  assign member_reset = ((out_r & reset_dies) != '0) || cur_reset ||
      (send_any && send_blocked && (state_r == XS_RUN) && !drain_r);

  always_comb begin
    new_cause = XL_NONE;
    if (state_r == XS_COUNT && mask_r == '0) new_cause = XL_NO_GROUP;
    if (state_r == XS_RUN || state_r == XS_COUNT) begin
      if (!share_on) new_cause = XL_SHARE_OFF;
      if (discard_r) new_cause = XL_DISCARD;
      if (member_reset) new_cause = XL_MEMBER_RESET;
      if ((mend_timeout != '0) || cur_timeout) new_cause = XL_MEMBER_TIMEOUT;
      if (dec_fail) new_cause = XL_MEMBER_DECODE;
    end
    if ((state_r == XS_CHECK || state_r == XS_CWAIT) && discard_r) new_cause = XL_DISCARD;
  end

  assign any_cause = (new_cause != XL_NONE);

  // REBUILD STATE
  logic [NUM_DIES-1:0] out_nxt;
  logic [NUM_DIES-1:0] asked_nxt;

  always_comb begin
    out_nxt   = out_r;
    asked_nxt = asked_r;
    if (send) out_nxt[send_gdie] = 1'b1;
    if (ask_current) asked_nxt[ask_gdie_r] = 1'b1;
    if (askq_pop) begin
      out_nxt[askq_head]   = 1'b0;
      asked_nxt[askq_head] = 1'b0;
    end
    out_nxt   = out_nxt & ~mend_cancel & ~mend_timeout & ~reset_dies;
    asked_nxt = asked_nxt & ~reset_dies;
    if (state_r == XS_IDLE) begin
      out_nxt   = '0;
      asked_nxt = '0;
    end
  end

  logic run_done;
  logic drain_done;

  assign run_done = !drain_r && (pend_r == '0) && (out_r == '0) && !cur_valid_r &&
      (grants_r == members_r) && !any_cause;
  assign drain_done = drain_r && (out_r == '0) && !cur_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= XS_IDLE;
      num_r       <= '0;
      pend_r      <= '0;
      out_r       <= '0;
      asked_r     <= '0;
      grants_r    <= '0;
      cur_valid_r <= 1'b0;
      cur_gdie_r  <= '0;
      cur_phase_r <= CP_DOUT;
      drain_r     <= 1'b0;
      cause_r     <= XL_NONE;
      chk_ok_r    <= 1'b0;
    end else begin
      // Member masks
      if (state_r == XS_COUNT) pend_r <= mask_r;
      else if (send) pend_r[send_gdie] <= 1'b0;
      else if (drain_r) pend_r <= '0;

      out_r   <= out_nxt;
      asked_r <= asked_nxt;

      // Granted member
      if (give) begin
        cur_valid_r <= 1'b1;
        cur_gdie_r  <= askq_head;
        cur_phase_r <= CP_DOUT;
        grants_r    <= grants_r + GCNT_W'(1);
      end else if (cur_reset || cur_timeout || (cur_synd && cur_synd_zero) || dec_end) begin
        cur_valid_r <= 1'b0;
      end else if (cur_synd) begin
        cur_phase_r <= CP_DEC_REQ;
      end else if (cur_valid_r && cur_phase_r == CP_DEC_REQ && i_mdec_grant) begin
        cur_phase_r <= CP_DEC_RUN;
      end

      // Drain and its cause
      if (any_cause && !drain_r && cause_r == XL_NONE) begin
        drain_r <= (state_r == XS_RUN) || (state_r == XS_COUNT);
        cause_r <= new_cause;
      end

      // Check result
      if (state_r == XS_CWAIT && chk_res_valid_r && chk_res_r.num == num_r) begin
        chk_ok_r <= chk_res_r.ok;
      end

      case (state_r)
        XS_IDLE: begin
          if (take) begin
            state_r  <= XS_CTX;
            num_r    <= num_r + XNUM_W'(1);
            grants_r <= '0;
            drain_r  <= 1'b0;
            cause_r  <= XL_NONE;
            chk_ok_r <= 1'b0;
          end
        end
        XS_CTX:   state_r <= XS_GROUP;
        XS_GROUP: state_r <= XS_COUNT;
        XS_COUNT: state_r <= XS_RUN;
        XS_RUN: begin
          if (run_done) state_r <= XS_CHECK;
          else if (drain_done) state_r <= XS_END;
        end
        XS_CHECK: begin
          if (i_chk_ready) state_r <= XS_CWAIT;
        end
        XS_CWAIT: begin
          if (chk_res_valid_r && chk_res_r.num == num_r) state_r <= XS_END;
        end
        XS_END: begin
          if (i_xres_ready) state_r <= XS_IDLE;
        end
        default:  state_r <= XS_IDLE;
      endcase
    end
  end

  // DECODE, CHECK AND RESULT
  logic      mdec_req_r;
  logic      chk_valid_r;
  logic      xres_valid_r;
  logic      xres_ok;
  xor_last_e last_r;
  xor_last_e end_last;
  logic      count_valid_r;
  logic      count_ok_r;
  logic      status_busy_r;  // from the cycle the target's queue and die are known

  assign xres_ok  = (cause_r == XL_NONE) && chk_ok_r;
  assign end_last = (cause_r != XL_NONE) ? cause_r : (chk_ok_r ? XL_REBUILT : XL_CHECK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mdec_req_r    <= 1'b0;
      chk_valid_r   <= 1'b0;
      xres_valid_r  <= 1'b0;
      active_r      <= 1'b0;
      status_busy_r <= 1'b0;
      last_r        <= XL_NONE;
      count_valid_r <= 1'b0;
      count_ok_r    <= 1'b0;
    end else begin
      if (cur_synd && !cur_synd_zero && !cur_reset && !cur_timeout) mdec_req_r <= 1'b1;
      else if (i_mdec_grant) mdec_req_r <= 1'b0;

      if (state_r == XS_RUN && run_done) chk_valid_r <= 1'b1;
      else if (i_chk_ready) chk_valid_r <= 1'b0;

      if (state_r == XS_END && i_xres_ready) xres_valid_r <= 1'b0;
      else if ((state_r == XS_RUN && drain_done) ||
               (state_r == XS_CWAIT && chk_res_valid_r && chk_res_r.num == num_r))
        xres_valid_r <= 1'b1;

      if (take) active_r <= 1'b1;
      else if (state_r == XS_END && i_xres_ready) active_r <= 1'b0;

      if (state_r == XS_GROUP) status_busy_r <= 1'b1;
      else if (state_r == XS_END && i_xres_ready) status_busy_r <= 1'b0;

      count_valid_r <= (state_r == XS_END) && i_xres_ready;
      if ((state_r == XS_END) && i_xres_ready) begin
        last_r     <= end_last;
        count_ok_r <= xres_ok;
      end
    end
  end

  assign o_mdec_req       = mdec_req_r;
  assign o_mdec.num       = num_r;
  assign o_mdec.queue     = queue_r;
  assign o_mdec.slot      = slot_r;
  assign o_mdec_res_ready = 1'b1;

  assign o_chk_valid      = chk_valid_r;
  assign o_chk.num        = num_r;
  assign o_chk.queue      = queue_r;
  assign o_chk.slot       = slot_r;
  assign o_chk_res_ready  = 1'b1;

  assign o_xres_valid     = xres_valid_r;
  assign o_xres.slot      = slot_r;
  assign o_xres.ok        = xres_ok;

  assign o_status.last    = last_r;
  assign o_status.num     = num_r;
  assign o_status.gdie    = target_r;
  assign o_status.queue   = queue_r;
  assign o_status.busy    = status_busy_r;

  assign o_count_valid    = count_valid_r;
  assign o_count_queue    = queue_r;
  assign o_count_ok       = count_ok_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Cycles since the rebuild's sector was taken, against the bound
  // (2G + 2)(K + 8) with G the group's dies.
  longint age_r;
  longint bound;

  assign bound = (2 * (longint'(members_r) + 1) + 2) * (longint'(BOUND_K) + 8);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take) age_r <= 0;
    else if (active_r) age_r <= age_r + 1;
  end

  logic mend_on_asked;
  logic [NUM_CHAN-1:0] lease_wait_r;

  always_ff @(posedge i_clk) lease_wait_r <= i_lease_ask & ~o_lease_grant & ~i_chan_reset;

  always_comb begin
    mend_on_asked = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (mend_valid_r[c] && (state_r == XS_RUN) && (mend_r[c].num == num_r) &&
          asked_r[{CHAN_W'(c), mend_r[c].die}])
        mend_on_asked = 1'b1;
    end
  end

  a_release_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xres_valid |-> ((pend_r == '0) && (out_r == '0) && !cur_valid_r))
  else $error("ilc_xor: slot %0d handed back with member reads outstanding", slot_r);
  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r >= XS_RUN) |-> (age_r <= bound))
  else $error("ilc_xor: rebuild %0d past its bound of %0d cycles", num_r, bound);
  a_one_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) give |-> !cur_valid_r)
  else $error("ilc_xor: second grant while member %0d holds the accumulator", cur_gdie_r);
  a_first_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((o_grant_valid != '0) && o_grant.ok) |-> (o_grant.first == (grants_r == GCNT_W'(1))))
  else $error("ilc_xor: plain write flag wrong on grant %0d", grants_r);
  a_grant_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r >= XS_RUN) |-> (grants_r <= members_r))
  else $error("ilc_xor: %0d grants for %0d members", grants_r, members_r);
  a_check_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chk_valid |-> ((grants_r == members_r) && (out_r == '0) && !cur_valid_r && !drain_r))
  else $error("ilc_xor: check after %0d grants of %0d", grants_r, members_r);
  a_askq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ask_current |-> (int'(askq_cnt_r) < NUM_DIES))
  else $error("ilc_xor: ask queue overflow");
  a_live_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) give |-> asked_r[askq_head])
  else $error("ilc_xor: grant to die %0d that has not asked", askq_head);
  a_cancel_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mend_cancel != '0) |-> drain_r)
  else $error("ilc_xor: member read cancelled outside a drain");
  a_no_end_after_ask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mend_on_asked)
  else $error("ilc_xor: member end for a member whose ask was taken");
  a_mr_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mr_valid))
  else $error("ilc_xor: member reads to two channels in one cycle");
  a_ready_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ask_ready))
  else $error("ilc_xor: ask ready to two channels");
  a_answer_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant_valid))
  else $error("ilc_xor: two answers in one cycle");
  a_no_send_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> !chan_reset_r[chan_of(
      send_gdie
  )])
  else $error("ilc_xor: member read sent to a channel in reset");
  a_mdec_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mdec_grant |-> o_mdec_req)
  else $error("ilc_xor: member decode granted without a request");
  a_mdec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mdec_req && !i_mdec_grant) |=> (o_mdec_req && $stable(
      o_mdec
  )))
  else $error("ilc_xor: member decode request dropped before its grant");
  a_chk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_chk_valid && !i_chk_ready) |=> (o_chk_valid && $stable(
      o_chk
  )))
  else $error("ilc_xor: check request changed before it was taken");
  a_xres_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_xres_valid && !i_xres_ready) |=> (o_xres_valid && $stable(
      o_xres
  )))
  else $error("ilc_xor: result changed before it was taken");
  a_lease_or_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_out_r |-> (lease_grant_r == '0) && ((use_r & ~owner_hot) == '0))
  else $error("ilc_xor: accumulator and a lease of bank %0d out at once", lease_bank_r);
  a_give_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) give |-> mpri_r && !lease_busy)
  else $error("ilc_xor: member granted while a lease is out");
  a_lease_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lease_grant & ~i_lease_ask & ~chan_reset_r) == '0)
  else $error("ilc_xor: lease grant without its ask");
  a_lease_ask_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lease_wait_r & ~i_lease_ask & ~i_chan_reset & ~chan_reset_r) == '0)
  else $error("ilc_xor: lease ask dropped before its grant");
  a_acc_with_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_out_r |-> cur_valid_r)
  else $error("ilc_xor: accumulator out without a granted member");
  a_grant_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xw_grant |-> !active_r)
  else $error("ilc_xor: second rebuild started while one is in flight");
`endif

endmodule
