// Firmware mailbox: four slots that hand uncorrectable sectors to firmware and apply its answer.
module ilc_mbx
  import ilc_pkg::*;
  import ilc_mbx_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic      [NUM_QUEUES-1:0][2:0] i_mbx_cap,
    input logic      [          31:0]      i_mbx_timeout,
    input sect_ctx_t                       i_slot_ctx   [NUM_SLOTS],
    input logic      [ NUM_SLOTS-1:0]      i_discard,

    // JOB TAGS
    input logic             i_tag_we,
    input logic [JOB_W-1:0] i_tag_job,
    input logic [     15:0] i_tag,

    // MAILBOX WAIT LISTS
    input  logic [NUM_QUEUES-1:0] i_mw_req,
    input  logic [    SLOT_W-1:0] i_mw_slot    [NUM_QUEUES],
    output logic                  o_mw_grant,
    output logic [   QUEUE_W-1:0] o_mw_grant_q,
    output logic                  o_mw_grant_ok,

    // SECTOR NEWS
    input  logic      i_mev_valid,
    input  mbx_ev_t   i_mev,
    output logic      o_mdone_valid,
    input  logic      i_mdone_ready,
    output mbx_done_t o_mdone,

    // SOFT STORE READS
    output logic                           o_cr_valid,
    input  logic                           i_cr_ready,
    output soft_req_t                      o_cr_req,
    input  logic                           i_cr_rvalid,
    input  logic      [SOFT_WORD_BITS-1:0] i_cr_rdata,

    // LOCATOR RUNS
    output logic                     o_loc_req,
    output logic     [  QUEUE_W-1:0] o_loc_q,
    output logic     [   SLOT_W-1:0] o_loc_slot,
    input  logic                     i_loc_grant,
    input  logic                     i_loc_synd_valid,
    input  logic     [   SLOT_W-1:0] i_loc_synd_slot,
    input  logic     [SYND_BITS-1:0] i_loc_synd,
    input  logic                     i_loc_res_valid,
    output logic                     o_loc_res_ready,
    input  loc_res_t                 i_loc_res,

    // APPLY
    output logic                  o_apply_valid,
    input  logic                  i_apply_ready,
    output logic     [SLOT_W-1:0] o_apply_slot,
    output logic                  o_apply_pos_valid,
    input  logic                  i_apply_pos_ready,
    output logic     [ POS_W-1:0] o_apply_pos,
    output logic                  o_apply_pos_last,
    input  logic                  i_apply_res_valid,
    output logic                  o_apply_res_ready,
    input  dec_res_t              i_apply_res,

    // REGISTERS
    input  logic                   i_reg_valid,
    input  mbx_reg_t               i_reg,
    output logic                   o_reg_rvalid,
    output logic     [ CSR_DW-1:0] o_reg_rdata,
    output logic     [NUM_MBX-1:0] o_ready_irq
);

  localparam int SLOT_SPAN = 1 << SLOT_W;

  // SLOT STATE
  mb_state_e state_r[NUM_MBX];
  logic [MBX_GEN_W-1:0] gen_r[NUM_MBX];
  logic [SLOT_W-1:0] slot_r[NUM_MBX];
  logic [QUEUE_W-1:0] queue_r[NUM_MBX];
  mbx_id_t id[NUM_MBX];
  loc_sum_t loc[NUM_MBX];
  logic [CNT_W-1:0] count_r[NUM_MBX];  // positions of the accepted apply
  logic [31:0] timer_r[NUM_MBX];  // cycles in READY, from 1
  logic [NUM_MBX-1:0] filled_r;  // MEV_FILL seen, the sector is ours
  logic [NUM_MBX-1:0] copied_r;
  logic [NUM_MBX-1:0] located_r;
  logic [NUM_MBX-1:0] discard_r;
  logic [NUM_MBX-1:0] discard_now;
  logic [SLOT_SPAN-1:0] discard_padded;  // slot codes past the table never discarded
  logic [NUM_MBX-1:0] soft_pend_r;
  logic [NUM_MBX-1:0] end_pend_r;
  status_e end_status_r[NUM_MBX];
  logic [7:0] end_bits_r[NUM_MBX];

  // GRANTS
  // A slot stays out of the free pool until its news has been taken.
  logic [NUM_MBX-1:0] md_busy;
  logic [NUM_MBX-1:0] grantable;
  logic [MBX_W-1:0] free_mslot;
  logic [NUM_QUEUES-1:0] eligible;
  logic [RR_W-1:0] pick_after_r;  // queues after the last one granted
  logic grant;
  logic [QUEUE_W-1:0] grant_q;
  logic grant_ok;
  logic [2:0] held[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] allow;
  logic [NUM_QUEUES-1:0] allow_r;  // queue may be granted, from the last cycle's state
  logic [NUM_QUEUES-1:0] no_cap_r;
  logic grant_r;
  logic pick;
  logic [NUM_QUEUES-1:0] pick_hot;
  logic [QUEUE_W-1:0] pick_q;
  logic cand_r;  // queue picked last cycle, granted now if it still asks
  logic [QUEUE_W-1:0] cand_q_r;
  logic cand_ok_r;
  logic [RR_W-1:0] cand_after_r;

  always_comb begin
    free_mslot = '0;
    for (int m = NUM_MBX - 1; m >= 0; m--) begin
      grantable[m] = (state_r[m] == MB_FREE) && !soft_pend_r[m] && !end_pend_r[m] && !md_busy[m];
      if (grantable[m]) free_mslot = MBX_W'(m);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held[q] = '0;
      for (int m = 0; m < NUM_MBX; m++) begin
        if (!grantable[m] && queue_r[m] == QUEUE_W'(q)) held[q] = held[q] + 3'd1;
      end
      allow[q] = (i_mbx_cap[q] == '0) || ((held[q] < i_mbx_cap[q]) && (grantable != '0));
      eligible[q] = i_mw_req[q] && allow_r[q] && !grant_r && !cand_r;
    end
  end

  // The queue is picked a cycle before its grant, and the caps a cycle
  // before the pick, so the recovery controller's pop sees only flops and
  // the live request. A grant blocks the next pick until the copy of the
  // caps and free slots has seen the slot taken, which gives one grant in
  // three cycles at most.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allow_r <= '0;
      grant_r <= 1'b0;
      cand_r  <= 1'b0;
    end else begin
      allow_r <= allow;
      grant_r <= grant;
      cand_r  <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      cand_q_r  <= pick_q;
      cand_ok_r <= !no_cap_r[pick_q];
      cand_after_r <= rr_after(RR_W'(pick_hot));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) no_cap_r[q] <= (i_mbx_cap[q] == '0);
  end

  assign pick_hot = NUM_QUEUES'(rr_onehot(RR_W'(eligible), pick_after_r));
  assign pick = (eligible != '0) && i_rst_n;

  always_comb begin
    pick_q = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (pick_hot[q]) pick_q = pick_q | QUEUE_W'(q);
    end
  end

  assign grant = cand_r && i_mw_req[cand_q_r] && i_rst_n;
  assign grant_q = cand_q_r;
  assign grant_ok = grant && cand_ok_r;

  assign o_mw_grant = grant;
  assign o_mw_grant_q = grant_q;
  assign o_mw_grant_ok = grant_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_after_r <= '0;
    else if (grant) pick_after_r <= cand_after_r;
  end

  // SECTOR IDENTITY
  ilc_mbx_id u_id (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tag_we     (i_tag_we),
      .i_tag_job    (i_tag_job),
      .i_tag        (i_tag),
      .i_grant      (grant_ok),
      .i_grant_mslot(free_mslot),
      .i_grant_slot (i_mw_slot[grant_q]),
      .i_slot_ctx   (i_slot_ctx),
      .o_id         (id)
  );

  // SECTOR NEWS
  logic [NUM_MBX-1:0] mev_hit;
  logic [  MBX_W-1:0] mev_mslot;
  logic               fill;
  logic [NUM_MBX-1:0] release_ev;

  always_comb begin
    mev_mslot = '0;
    for (int m = 0; m < NUM_MBX; m++) begin
      mev_hit[m] = i_mev_valid && i_rst_n && (state_r[m] == MB_FILL) && !filled_r[m] &&
          (slot_r[m] == i_mev.slot);
      if (mev_hit[m]) mev_mslot = MBX_W'(m);
      release_ev[m] = mev_hit[m] && (i_mev.kind == MEV_RELEASE);
    end
  end

  assign fill = (mev_hit != '0) && (i_mev.kind == MEV_FILL);

  // MAP COPY
  logic [ NUM_MBX-1:0] soft5;
  logic                map_we;
  logic [  MAP_AW-1:0] map_waddr;
  logic [MAP_BITS-1:0] map_wdata;
  logic                copy_done;
  logic [   MBX_W-1:0] copy_mslot;

  always_comb begin
    for (int m = 0; m < NUM_MBX; m++) soft5[m] = id[m].soft5;
  end

  ilc_mbx_copy u_copy (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft5     (soft5),
      .i_fill      (fill),
      .i_fill_mslot(mev_mslot),
      .i_fill_soft (i_mev.soft_slot),
      .o_cr_valid  (o_cr_valid),
      .i_cr_ready  (i_cr_ready),
      .o_cr_req    (o_cr_req),
      .i_cr_rvalid (i_cr_rvalid),
      .i_cr_rdata  (i_cr_rdata),
      .o_map_we    (map_we),
      .o_map_waddr (map_waddr),
      .o_map_wdata (map_wdata),
      .o_done      (copy_done),
      .o_done_mslot(copy_mslot)
  );

  // LOCATOR RUNS
  logic [NUM_MBX-1:0] synd_hit;
  logic [NUM_MBX-1:0] res_hit;
  logic [  MBX_W-1:0] synd_mslot;
  logic [  MBX_W-1:0] res_mslot;

  ilc_mbx_loc u_loc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (slot_r),
      .i_queue         (queue_r),
      .i_fill          (fill),
      .i_fill_mslot    (mev_mslot),
      .o_loc_req       (o_loc_req),
      .o_loc_q         (o_loc_q),
      .o_loc_slot      (o_loc_slot),
      .i_loc_grant     (i_loc_grant),
      .i_loc_synd_valid(i_loc_synd_valid),
      .i_loc_synd_slot (i_loc_synd_slot),
      .i_loc_res_valid (i_loc_res_valid),
      .i_loc_res_slot  (i_loc_res.slot),
      .i_loc_res_fail  (i_loc_res.fail),
      .i_loc_res_degree(i_loc_res.degree),
      .o_synd_hit      (synd_hit),
      .o_synd_mslot    (synd_mslot),
      .o_res_hit       (res_hit),
      .o_res_mslot     (res_mslot),
      .o_loc           (loc)
  );

  assign o_loc_res_ready = i_rst_n;

  // COMMANDS AND APPLY
  logic               cmd_release;
  logic               cmd_apply;
  logic [  MBX_W-1:0] cmd_mslot;
  logic [  CNT_W-1:0] cmd_count;
  logic [NUM_MBX-1:0] timeout;
  logic [NUM_MBX-1:0] leaving;
  logic [NUM_MBX-1:0] apply_hit;
  logic [NUM_MBX-1:0] fill_end;

  logic               pos_req;
  logic [ POS_AW-1:0] pos_raddr;
  logic               pos_gnt;
  logic [  POS_W-1:0] pos_rdata;

  ilc_mbx_apply u_apply (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slot           (slot_r),
      .i_start          (cmd_apply),
      .i_start_mslot    (cmd_mslot),
      .i_start_count    (cmd_count),
      .o_pos_req        (pos_req),
      .o_pos_raddr      (pos_raddr),
      .i_pos_gnt        (pos_gnt),
      .i_pos_rdata      (pos_rdata),
      .o_apply_valid    (o_apply_valid),
      .i_apply_ready    (i_apply_ready),
      .o_apply_slot     (o_apply_slot),
      .o_apply_pos_valid(o_apply_pos_valid),
      .i_apply_pos_ready(i_apply_pos_ready),
      .o_apply_pos      (o_apply_pos),
      .o_apply_pos_last (o_apply_pos_last)
  );

  assign o_apply_res_ready = i_rst_n;

  assign discard_padded = SLOT_SPAN'(i_discard);

  always_comb begin
    for (int m = 0; m < NUM_MBX; m++) begin
      timeout[m] = (state_r[m] == MB_READY) && (timer_r[m] >= i_mbx_timeout);
      leaving[m] = (state_r[m] == MB_READY) && (timeout[m] || discard_r[m]);
      apply_hit[m] = i_apply_res_valid && (state_r[m] == MB_APPLYING) &&
          (slot_r[m] == i_apply_res.slot);
      fill_end[m] = (state_r[m] == MB_FILL) && filled_r[m] && copied_r[m] && located_r[m];
      discard_now[m] = discard_padded[slot_r[m]];
    end
  end

  // REGISTER WINDOW
  ilc_mbx_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_valid   (i_reg_valid),
      .i_reg         (i_reg),
      .o_reg_rvalid  (o_reg_rvalid),
      .o_reg_rdata   (o_reg_rdata),
      .i_state       (state_r),
      .i_gen         (gen_r),
      .i_queue       (queue_r),
      .i_id          (id),
      .i_loc         (loc),
      .i_leaving     (leaving),
      .i_grant       (grant_ok),
      .i_grant_mslot (free_mslot),
      .o_cmd_release (cmd_release),
      .o_cmd_apply   (cmd_apply),
      .o_cmd_mslot   (cmd_mslot),
      .o_cmd_count   (cmd_count),
      .i_synd_we     (synd_hit != '0),
      .i_synd_mslot  (synd_mslot),
      .i_synd        (i_loc_synd),
      .i_lambda_we   (res_hit != '0),
      .i_lambda_mslot(res_mslot),
      .i_lambda      (i_loc_res.lambda),
      .i_map_we      (map_we),
      .i_map_waddr   (map_waddr),
      .i_map_wdata   (map_wdata),
      .i_pos_req     (pos_req),
      .i_pos_raddr   (pos_raddr),
      .o_pos_gnt     (pos_gnt),
      .o_pos_rdata   (pos_rdata)
  );

  // SLOT CONTROL
  logic [NUM_MBX-1:0] irq_r;
  logic [NUM_MBX-1:0] md_take_soft;
  logic [NUM_MBX-1:0] md_take_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MBX; m++) begin
        state_r[m] <= MB_FREE;
        gen_r[m] <= '0;
        queue_r[m] <= '0;
        end_status_r[m] <= ST_OK;
        end_bits_r[m] <= '0;
      end
      filled_r <= '0;
      copied_r <= '0;
      located_r <= '0;
      discard_r <= '0;
      soft_pend_r <= '0;
      end_pend_r <= '0;
      irq_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MBX; m++) begin
        logic finish;
        status_e status;
        logic [7:0] bits;
        finish = 1'b0;
        status = ST_UNCORRECTABLE;
        bits   = '0;
        irq_r[m] <= 1'b0;
        discard_r[m] <= discard_padded[slot_r[m]] && (state_r[m] != MB_FREE);

        case (state_r[m])
          MB_FREE: begin
            if (grant_ok && free_mslot == MBX_W'(m)) begin
              state_r[m] <= MB_FILL;
              gen_r[m] <= gen_r[m] + MBX_GEN_W'(1);
              queue_r[m] <= grant_q;
              filled_r[m] <= 1'b0;
              copied_r[m] <= 1'b0;
              located_r[m] <= 1'b0;
            end
          end
          MB_FILL: begin
            if (release_ev[m]) begin
              state_r[m] <= MB_FREE;
            end else if (fill_end[m]) begin
              if (discard_r[m] || discard_now[m]) begin
                finish = 1'b1;
                status = ST_ABORTED;
              end else begin
                state_r[m] <= MB_READY;
                irq_r[m]   <= 1'b1;
              end
            end
            if (mev_hit[m] && i_mev.kind == MEV_FILL) filled_r[m] <= 1'b1;
          end
          // A command acts a cycle after it arrives and was accepted on the
          // state of that cycle, so it goes before a later timeout or discard.
          MB_READY: begin
            if (cmd_release && cmd_mslot == MBX_W'(m)) begin
              finish = 1'b1;
            end else if (cmd_apply && cmd_mslot == MBX_W'(m)) begin
              state_r[m] <= MB_APPLYING;
            end else if (discard_r[m]) begin
              finish = 1'b1;
              status = ST_ABORTED;
            end else if (timeout[m]) begin
              finish = 1'b1;
              status = ST_MBX_TIMEOUT;
            end
          end
          default: begin
            if (apply_hit[m]) begin
              finish = 1'b1;
              if (discard_r[m] || discard_now[m]) begin
                status = ST_ABORTED;
              end else if (i_apply_res.ok) begin
                status = ST_OK;
                bits   = 8'(count_r[m]);
              end
            end
          end
        endcase

        if (finish) begin
          state_r[m] <= MB_FREE;
          end_pend_r[m] <= 1'b1;
          end_status_r[m] <= status;
          end_bits_r[m] <= bits;
        end else if (md_take_end[m]) begin
          end_pend_r[m] <= 1'b0;
        end

        if (copy_done && copy_mslot == MBX_W'(m)) begin
          copied_r[m] <= 1'b1;
          soft_pend_r[m] <= 1'b1;
        end else if (md_take_soft[m]) begin
          soft_pend_r[m] <= 1'b0;
        end
        if (res_hit[m]) located_r[m] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MBX; m++) begin
      if (grant_ok && free_mslot == MBX_W'(m)) slot_r[m] <= i_mw_slot[grant_q];
      if (cmd_apply && cmd_mslot == MBX_W'(m)) count_r[m] <= cmd_count;
      if (state_r[m] == MB_READY) timer_r[m] <= timer_r[m] + 32'd1;
      else timer_r[m] <= 32'd1;
    end
  end

  assign o_ready_irq = irq_r & {NUM_MBX{i_rst_n}};

  // NEWS BACK TO THE RECOVERY CONTROLLER
  // A slot's MDN_SOFT always leaves before its MDN_END.
  logic                  md_valid_r;
  mbx_done_t             md_r;
  logic      [MBX_W-1:0] md_rr_r;
  logic      [MBX_W-1:0] md_mslot_r;
  logic                  md_load;
  logic                  md_any;
  logic      [MBX_W-1:0] md_mslot;
  logic                  md_soft;

  always_comb begin
    md_any   = 1'b0;
    md_mslot = md_rr_r;
    md_soft  = 1'b0;
    for (int k = NUM_MBX - 1; k >= 0; k--) begin
      logic [MBX_W-1:0] m;
      m = md_rr_r + MBX_W'(k);
      if (soft_pend_r[m] || end_pend_r[m]) begin
        md_any   = 1'b1;
        md_mslot = m;
        md_soft  = soft_pend_r[m];
      end
    end
    md_load = (!md_valid_r || i_mdone_ready) && md_any;
    for (int m = 0; m < NUM_MBX; m++) begin
      md_take_soft[m] = md_load && md_soft && (md_mslot == MBX_W'(m));
      md_take_end[m]  = md_load && !md_soft && (md_mslot == MBX_W'(m));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      md_valid_r <= 1'b0;
      md_rr_r <= '0;
    end else begin
      if (md_load) begin
        md_valid_r <= 1'b1;
        md_rr_r <= md_mslot + MBX_W'(1);
      end else if (i_mdone_ready) begin
        md_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (md_load) begin
      md_mslot_r  <= md_mslot;
      md_r.slot   <= slot_r[md_mslot];
      md_r.kind   <= md_soft ? MDN_SOFT : MDN_END;
      md_r.status <= md_soft ? ST_OK : end_status_r[md_mslot];
      md_r.bits   <= md_soft ? 8'd0 : end_bits_r[md_mslot];
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_MBX; m++) md_busy[m] = md_valid_r && (md_mslot_r == MBX_W'(m));
  end

  assign o_mdone_valid = md_valid_r && i_rst_n;
  assign o_mdone = md_r;

  // ASSERTIONS
`ifndef SYNTHESIS

  // A discard flag stays up until the slot is freed, which the ends above rely on.
  for (genvar m = 0; m < NUM_MBX; m++) begin : g_sticky
    a_discard_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r[m] != MB_FREE) && i_discard[slot_r[m]]) |=> ((state_r[m] == MB_FREE) || i_discard[slot_r[m]]))
    else $error("ilc_mbx: discard flag of a held slot dropped");
  end

  logic    [  NUM_MBX-1:0] soft_sent_r;  // MDN_SOFT of the current sector has left
  logic    [  NUM_MBX-1:0] granted_r;
  logic    [  NUM_MBX-1:0] end_pend_prev_r;
  logic    [  NUM_MBX-1:0] take_end_prev_r;
  logic    [MBX_GEN_W-1:0] gen_prev_r                                              [NUM_MBX];
  status_e                 end_status_prev_r                                       [NUM_MBX];

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MBX; m++) begin
      gen_prev_r[m] <= gen_r[m];
      end_status_prev_r[m] <= end_status_r[m];
      granted_r[m] <= grant_ok && free_mslot == MBX_W'(m);
    end
    end_pend_prev_r <= end_pend_r;
    take_end_prev_r <= md_take_end;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_sent_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MBX; m++) begin
        if (grant_ok && free_mslot == MBX_W'(m)) soft_sent_r[m] <= 1'b0;
        else if (md_take_soft[m]) soft_sent_r[m] <= 1'b1;
      end
    end
  end

  for (genvar m = 0; m < NUM_MBX; m++) begin : g_check
    a_gen_at_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (gen_r[m] != gen_prev_r[m]) |-> granted_r[m])
    else $error("ilc_mbx: GEN of slot %0d changed without a grant", m);
    a_end_after_soft :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        md_take_end[m] |-> (soft_sent_r[m] && !soft_pend_r[m]))
    else $error("ilc_mbx: MDN_END of slot %0d before its MDN_SOFT", m);
    a_one_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (end_pend_prev_r[m] && !take_end_prev_r[m]) |->
        (end_pend_r[m] && end_status_r[m] == end_status_prev_r[m]))
    else $error("ilc_mbx: MDN_END of slot %0d lost or changed", m);
    a_end_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (end_pend_r[m] && !end_pend_prev_r[m]) |-> filled_r[m])
    else $error("ilc_mbx: MDN_END of slot %0d without MEV_FILL", m);
    a_soft_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (copy_done && copy_mslot == MBX_W'(m)) |-> (!soft_pend_r[m] && !copied_r[m]))
    else $error("ilc_mbx: second map copy for slot %0d", m);
    a_fill_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[m] == MB_READY || state_r[m] == MB_APPLYING) |-> (filled_r[m] && copied_r[m] && located_r[m]))
    else $error("ilc_mbx: slot %0d READY without its map and locator", m);
    a_apply_bits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        apply_hit[m] |-> (i_apply_res.bits == 8'(count_r[m])))
    else $error("ilc_mbx: apply of slot %0d answers %0d positions", m, i_apply_res.bits);
    a_irq_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        irq_r[m] |-> (state_r[m] == MB_READY && timer_r[m] == 32'd1))
    else $error("ilc_mbx: ready pulse of slot %0d outside the first READY cycle", m);
    a_slot_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[m] != MB_FREE) |-> (slot_r[m] < SLOT_W'(NUM_SLOTS)))
    else $error("ilc_mbx: mailbox slot %0d holds buffer slot %0d past the table", m, slot_r[m]);
    for (genvar o = m + 1; o < NUM_MBX; o++) begin : g_pair
      a_one_owner :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (state_r[m] != MB_FREE && state_r[o] != MB_FREE) |-> (slot_r[m] != slot_r[o]))
      else $error("ilc_mbx: buffer slot %0d held by mailbox slots %0d and %0d", slot_r[m], m, o);
    end
  end

  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> i_mw_req[grant_q])
  else $error("ilc_mbx: grant of queue %0d without a request", grant_q);
  // The cap may have been lowered by a write one cycle ago.
  logic [NUM_QUEUES-1:0][2:0] cap_prev_r;
  always_ff @(posedge i_clk) cap_prev_r <= i_mbx_cap;
  a_pick_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pick && !no_cap_r[pick_q]) |-> (held[pick_q] < cap_prev_r[pick_q] && grantable != '0))
  else $error("ilc_mbx: queue %0d picked past its cap", pick_q);
  a_grant_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_ok |-> grantable[free_mslot])
  else $error("ilc_mbx: grant without a free slot");
  a_mev_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mev_valid |-> $onehot(mev_hit))
  else
    $error(
        "ilc_mbx: sector news for slot %0d matches %0d mailbox slots",
        i_mev.slot,
        $countones(
            mev_hit
        )
    );
  a_apply_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply_res_valid |-> $onehot(apply_hit))
  else $error("ilc_mbx: apply result for slot %0d without an apply", i_apply_res.slot);
  a_mdone_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mdone_valid && !i_mdone_ready) |=> (o_mdone_valid && $stable(
      o_mdone
  )))
  else $error("ilc_mbx: mailbox news changed before it was taken");
`endif

endmodule
