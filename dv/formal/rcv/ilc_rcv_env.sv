// Environment of the recovery controller in its proofs.
module ilc_rcv_env
  import ilc_pkg::*;
  import ilc_rcv_pkg::*;
#(
  parameter int K = 2,                          // cycles within which a responder answers
  parameter bit BOUNDED = 1'b1                  // responders answer within K
) (
  input logic                                    i_clk,
  input logic                                    i_rst_n,

  input logic [NUM_QUEUES-1:0]                   i_q_aborting,
  input logic [NUM_CHAN-1:0]                     i_chan_rst,
  input sect_ctx_t                               i_slot_ctx [NUM_SLOTS],
  input logic [NUM_CHAN-1:0]                     i_res_valid,
  input synd_res_t                               i_res [NUM_CHAN],
  input logic                                    i_wr_free_valid,
  input logic [SLOT_W-1:0]                       i_wr_free_slot,
  input logic [NUM_QUEUES-1:0]                   o_dec_req,
  input logic [SLOT_W-1:0]                       o_dec_slot [NUM_QUEUES],
  input logic                                    i_dec_grant,
  input logic [QUEUE_W-1:0]                      i_dec_grant_q,
  input logic                                    i_dec_res_valid,
  input logic                                    o_dec_res_ready,
  input dec_res_t                                i_dec_res,
  input logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  o_rr_pend,
  input logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  i_rr_open,
  input logic [NUM_CHAN-1:0]                     o_rr_valid,
  input reread_t                                 o_rr [NUM_CHAN],
  input logic [NUM_CHAN-1:0]                     i_rr_take,
  input logic [NUM_CHAN-1:0]                     i_rr_drop_valid,
  input logic [NUM_CHAN-1:0]                     o_rr_drop_ready,
  input logic [SLOT_W-1:0]                       i_rr_drop_slot [NUM_CHAN],
  input status_e                                 i_rr_drop_status [NUM_CHAN],
  input logic [NUM_QUEUES-1:0]                   o_ss_req,
  input logic                                    i_ss_grant,
  input logic [QUEUE_W-1:0]                      i_ss_grant_q,
  input logic [SOFT_W-1:0]                       i_ss_grant_slot,
  input logic                                    o_ss_free_valid,
  input logic [SOFT_W-1:0]                       o_ss_free_slot,
  input logic [NUM_QUEUES-1:0]                   o_chase_req,
  input logic [SLOT_W-1:0]                       o_chase_slot [NUM_QUEUES],
  input logic                                    i_chase_grant,
  input logic [QUEUE_W-1:0]                      i_chase_grant_q,
  input logic                                    i_chase_done_valid,
  input logic                                    o_chase_done_ready,
  input chase_res_t                              i_chase_done,
  input logic [NUM_QUEUES-1:0]                   o_mw_req,
  input logic                                    i_mw_grant,
  input logic [QUEUE_W-1:0]                      i_mw_grant_q,
  input logic                                    o_mev_valid,
  input mbx_ev_t                                 o_mev,
  input logic                                    i_mdone_valid,
  input logic                                    o_mdone_ready,
  input mbx_done_t                               i_mdone,
  input logic                                    o_rec_valid,
  input logic                                    i_rec_ready,
  input rec_t                                    o_rec,
  input logic                                    o_send_valid,
  input logic                                    i_send_ready,
  input logic                                    o_free_valid,
  input logic [SLOT_W-1:0]                       o_free_slot
);

  localparam int AGE_W = $clog2(K + 2);

  // Holder of each slot as seen at the ports.
  typedef enum logic [2:0] {
    OWN_FREE   = 3'd0,
    OWN_RCV    = 3'd1,
    OWN_POOL   = 3'd2,
    OWN_SEQ    = 3'd3,
    OWN_CHASE  = 3'd4,
    OWN_MBX    = 3'd5,
    OWN_WRITER = 3'd6
  } own_e;

  // RESET
  // One cycle of reset at the start and none later.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // PORT COPIES
  sect_ctx_t         ctx [NUM_SLOTS];
  logic [SLOT_W-1:0] dec_slot [NUM_QUEUES];
  logic [SLOT_W-1:0] chase_slot [NUM_QUEUES];

  always_comb begin
    ctx = i_slot_ctx;
    dec_slot = o_dec_slot;
    chase_slot = o_chase_slot;
  end

  // PAST VALUES
  own_e              own_r [NUM_SLOTS];
  own_e              own_nxt [NUM_SLOTS];
  sect_ctx_t         ctx_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] soft_read_r;            // taken re-read is a soft set
  logic [NUM_SLOTS-1:0] mdn_soft_r;             // MDN_SOFT taken
  logic              dec_wait_r;
  dec_res_t          dec_res_r;
  logic              chase_wait_r;
  chase_res_t        chase_done_r;
  logic              mdone_wait_r;
  mbx_done_t         mdone_r;
  logic [NUM_CHAN-1:0] drop_wait_r;
  logic [SLOT_W-1:0] drop_slot_r [NUM_CHAN];
  status_e           drop_status_r [NUM_CHAN];
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] open_r;
  logic [NUM_SOFT_SLOTS-1:0] ss_held_r;
  logic [1:0]        mw_gap_r;                  // cycles since a mailbox grant, saturating

  // SLOT HOLDERS
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      own_nxt[s] = own_r[s];
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (i_res_valid[c] && i_res[c].slot == SLOT_W'(s)) begin
          if (i_res[c].rkind == RK_NORMAL && i_res[c].zero && ctx[s].mode.kind != KIND_SCRUB) begin
            own_nxt[s] = OWN_WRITER;
          end else begin
            own_nxt[s] = OWN_RCV;
          end
        end
        if (i_rr_take[c] && o_rr[c].slot == SLOT_W'(s)) own_nxt[s] = OWN_SEQ;
        if (i_rr_drop_valid[c] && o_rr_drop_ready[c] && i_rr_drop_slot[c] == SLOT_W'(s)) begin
          own_nxt[s] = OWN_RCV;
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_dec_grant && i_dec_grant_q == QUEUE_W'(q) && dec_slot[q] == SLOT_W'(s)) own_nxt[s] = OWN_POOL;
        if (i_chase_grant && i_chase_grant_q == QUEUE_W'(q) && chase_slot[q] == SLOT_W'(s)) own_nxt[s] = OWN_CHASE;
      end
      if (i_dec_res_valid && o_dec_res_ready && i_dec_res.slot == SLOT_W'(s)) own_nxt[s] = OWN_RCV;
      if (i_chase_done_valid && o_chase_done_ready && i_chase_done.slot == SLOT_W'(s)) own_nxt[s] = OWN_RCV;
      if (o_mev_valid && o_mev.kind == MEV_FILL && o_mev.slot == SLOT_W'(s)) own_nxt[s] = OWN_MBX;
      if (i_mdone_valid && o_mdone_ready && i_mdone.kind == MDN_END && i_mdone.slot == SLOT_W'(s)) begin
        own_nxt[s] = OWN_RCV;
      end
      if (o_rec_valid && i_rec_ready && o_rec.slot == SLOT_W'(s)) own_nxt[s] = OWN_WRITER;
      if (o_free_valid && o_free_slot == SLOT_W'(s)) own_nxt[s] = OWN_FREE;
      if (i_wr_free_valid && i_wr_free_slot == SLOT_W'(s)) own_nxt[s] = OWN_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) own_r[s] <= OWN_FREE;
      soft_read_r <= '0;
      mdn_soft_r <= '0;
      ss_held_r <= '0;
      dec_wait_r <= 1'b0;
      chase_wait_r <= 1'b0;
      mdone_wait_r <= 1'b0;
      drop_wait_r <= '0;
      open_r <= '0;
      mw_gap_r <= 2'd2;
    end else begin
      own_r <= own_nxt;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (i_rr_take[c]) soft_read_r[o_rr[c].slot] <= o_rr[c].soft_read;
      end
      if (o_mev_valid && o_mev.kind == MEV_FILL) mdn_soft_r[o_mev.slot] <= 1'b0;
      if (i_mdone_valid && o_mdone_ready && i_mdone.kind == MDN_SOFT) mdn_soft_r[i_mdone.slot] <= 1'b1;
      if (o_ss_free_valid) ss_held_r[o_ss_free_slot] <= 1'b0;
      if (i_ss_grant) ss_held_r[i_ss_grant_slot] <= 1'b1;
      dec_wait_r <= i_dec_res_valid && !o_dec_res_ready;
      chase_wait_r <= i_chase_done_valid && !o_chase_done_ready;
      mdone_wait_r <= i_mdone_valid && !o_mdone_ready;
      drop_wait_r <= i_rr_drop_valid & ~o_rr_drop_ready;
      open_r <= i_rr_open;
      mw_gap_r <= i_mw_grant ? 2'd0 : (mw_gap_r == 2'd2 ? 2'd2 : mw_gap_r + 2'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r <= i_slot_ctx;
    dec_res_r <= i_dec_res;
    chase_done_r <= i_chase_done;
    mdone_r <= i_mdone;
    drop_slot_r <= i_rr_drop_slot;
    drop_status_r <= i_rr_drop_status;
  end

  // Dies holding a re-read, and Chase holding a sector.
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] busy;
  logic              chase_busy;

  always_comb begin
    busy = '0;
    chase_busy = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (own_r[s] == OWN_SEQ) busy[ctx[s].chan][ctx[s].die] = 1'b1;
      if (own_r[s] == OWN_CHASE) chase_busy = 1'b1;
    end
  end

  // INTERFACE RULES
  always_comb begin
    if (i_rst_n && !first_r) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        // The slot table holds a sector's context from its allocation until
        // the slot is freed.
        if (own_r[s] != OWN_FREE) assume (ctx[s] == ctx_r[s]);
        assume (ctx[s].mode.kind != 2'd3 && ctx[s].mode.chase_l != 3'd7);
`ifdef ILC_RCV_RETRIES
        assume (ctx[s].mode.retries <= ROWSEL_W'(`ILC_RCV_RETRIES));
`endif

        // Fields the controller only passes on are held at zero to keep the
        // proof small.
        assume (ctx[s].row == '0 && ctx[s].ptype == '0 && ctx[s].sector == '0
                && ctx[s].rkind == RK_NORMAL && ctx[s].mode.tsel == TSEL_8
                && !ctx[s].mode.sect_1k && !ctx[s].mode.soft5);
      end

      for (int c = 0; c < NUM_CHAN; c++) begin
        // Syndrome results: a first read of a free slot, or the last read of
        // a re-read the sequencer holds. Metadata-only reads are always clean.
        if (i_res_valid[c]) begin
          assume (ctx[i_res[c].slot].chan == CHAN_W'(c));
          if (i_res[c].rkind == RK_NORMAL) begin
            assume (own_r[i_res[c].slot] == OWN_FREE);
            if (ctx[i_res[c].slot].mode.kind == KIND_META) assume (i_res[c].zero);
          end else begin
            assume (own_r[i_res[c].slot] == OWN_SEQ);
            assume (i_res[c].rkind == (soft_read_r[i_res[c].slot] ? RK_CENTRE : RK_RETRY));
            assume (!(i_rr_drop_valid[c] && i_rr_drop_slot[c] == i_res[c].slot));
          end
        end
        for (int d = c + 1; d < NUM_CHAN; d++) begin
          assume (!(i_res_valid[c] && i_res_valid[d] && i_res[c].slot == i_res[d].slot));
        end

        // Re-reads: a take only of an offer, one re-read a die, and an open
        // die stays open until it takes one.
        if (i_rr_take[c]) assume (o_rr_valid[c]);
        for (int d = 0; d < DIES_PER_CHAN; d++) begin
          if (busy[c][d]) assume (!i_rr_open[c][d]);
          else if (open_r[c][d]) assume (i_rr_open[c][d]);
        end

        // Re-read drops end a re-read the sequencer holds and are held until
        // taken.
        if (i_rr_drop_valid[c]) begin
          assume (own_r[i_rr_drop_slot[c]] == OWN_SEQ);
          assume (ctx[i_rr_drop_slot[c]].chan == CHAN_W'(c));
          assume (i_rr_drop_status[c] inside {ST_CHANNEL_RESET, ST_ABORTED, ST_NAND_TIMEOUT});
        end
        if (drop_wait_r[c]) begin
          assume (i_rr_drop_valid[c] && i_rr_drop_slot[c] == drop_slot_r[c]
                  && i_rr_drop_status[c] == drop_status_r[c]);
        end
      end

      // The writer frees only what it holds.
      if (i_wr_free_valid) assume (own_r[i_wr_free_slot] == OWN_WRITER);

      // Decoder pool: grants follow requests, and a result is held until
      // taken and names a slot the pool holds.
      if (i_dec_grant) assume (o_dec_req[i_dec_grant_q]);
      if (i_dec_res_valid) assume (own_r[i_dec_res.slot] == OWN_POOL);
      if (dec_wait_r) assume (i_dec_res_valid && i_dec_res == dec_res_r);

      // Soft slots: a grant follows a request and names a soft slot nobody
      // holds.
      if (i_ss_grant) assume (o_ss_req[i_ss_grant_q] && !ss_held_r[i_ss_grant_slot]);

      // Chase takes one sector at a time.
      if (i_chase_grant) assume (o_chase_req[i_chase_grant_q] && !chase_busy);
      if (i_chase_done_valid) assume (own_r[i_chase_done.slot] == OWN_CHASE);
      if (chase_wait_r) assume (i_chase_done_valid && i_chase_done == chase_done_r);

      // Mailbox: grants follow requests at most once in three cycles, and
      // MDN_SOFT comes before MDN_END for a sector the mailbox holds.
      if (i_mw_grant) assume (o_mw_req[i_mw_grant_q] && mw_gap_r == 2'd2);
      if (i_mdone_valid) begin
        assume (own_r[i_mdone.slot] == OWN_MBX);
        assume ((i_mdone.kind == MDN_END) == mdn_soft_r[i_mdone.slot]);
        if (i_mdone.kind == MDN_END) begin
          assume (i_mdone.status inside {ST_OK, ST_UNCORRECTABLE, ST_MBX_TIMEOUT, ST_ABORTED});
        end
      end
      if (mdone_wait_r) assume (i_mdone_valid && i_mdone == mdone_r);
    end
  end

  // BOUNDED ANSWERS
  // Each wait is counted from its start. Once a wait reaches K, the
  // responder serves one of the waits that reached K in that cycle, unless
  // the controller itself holds the port with an answer it has not taken.
  logic [NUM_QUEUES-1:0][AGE_W-1:0] dec_grant_age_r;
  logic [NUM_QUEUES-1:0][AGE_W-1:0] ss_grant_age_r;
  logic [NUM_QUEUES-1:0][AGE_W-1:0] chase_grant_age_r;
  logic [NUM_QUEUES-1:0][AGE_W-1:0] mw_grant_age_r;
  logic [NUM_SLOTS-1:0][AGE_W-1:0]  answer_age_r;   // pool, sequencer, Chase or mailbox
  logic [NUM_CHAN-1:0][AGE_W-1:0]   take_age_r;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0][AGE_W-1:0] open_age_r;
  logic [AGE_W-1:0]                 rec_age_r;
  logic [AGE_W-1:0]                 send_age_r;

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age, logic wait_on, logic served);
    if (served) return '0;
    if (wait_on && age != AGE_W'(K)) return age + 1'b1;
    return age;
  endfunction

  logic [NUM_SLOTS-1:0] answered;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      answered[s] = (i_dec_res_valid && i_dec_res.slot == SLOT_W'(s))
                    || (i_chase_done_valid && i_chase_done.slot == SLOT_W'(s))
                    || (i_mdone_valid && i_mdone.slot == SLOT_W'(s));
      for (int c = 0; c < NUM_CHAN; c++) begin
        answered[s] = answered[s] || (i_res_valid[c] && i_res[c].slot == SLOT_W'(s))
                      || (i_rr_drop_valid[c] && i_rr_drop_slot[c] == SLOT_W'(s));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_grant_age_r <= '0;
      ss_grant_age_r <= '0;
      chase_grant_age_r <= '0;
      mw_grant_age_r <= '0;
      answer_age_r <= '0;
      take_age_r <= '0;
      open_age_r <= '0;
      rec_age_r <= '0;
      send_age_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        dec_grant_age_r[q] <= older(dec_grant_age_r[q], o_dec_req[q],
                                    i_dec_grant && i_dec_grant_q == QUEUE_W'(q));
        ss_grant_age_r[q] <= older(ss_grant_age_r[q], o_ss_req[q],
                                   i_ss_grant && i_ss_grant_q == QUEUE_W'(q));
        chase_grant_age_r[q] <= older(chase_grant_age_r[q], o_chase_req[q],
                                      i_chase_grant && i_chase_grant_q == QUEUE_W'(q));
        mw_grant_age_r[q] <= older(mw_grant_age_r[q], o_mw_req[q],
                                   i_mw_grant && i_mw_grant_q == QUEUE_W'(q));
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic waits;
        waits = own_r[s] inside {OWN_POOL, OWN_SEQ, OWN_CHASE, OWN_MBX};
        answer_age_r[s] <= older(answer_age_r[s], waits, !waits || answered[s]
                                 || (own_r[s] != own_nxt[s])
                                 || (i_mdone_valid && o_mdone_ready && i_mdone.slot == SLOT_W'(s)));
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        take_age_r[c] <= older(take_age_r[c], o_rr_valid[c], i_rr_take[c]);
        for (int d = 0; d < DIES_PER_CHAN; d++) begin
          open_age_r[c][d] <= older(open_age_r[c][d], o_rr_pend[c][d] && !busy[c][d],
                                    i_rr_open[c][d] || !o_rr_pend[c][d] || busy[c][d]);
        end
      end
      rec_age_r <= older(rec_age_r, o_rec_valid, i_rec_ready);
      send_age_r <= older(send_age_r, o_send_valid, i_send_ready);
    end
  end

  logic [NUM_QUEUES-1:0] dec_due;
  logic [NUM_QUEUES-1:0] ss_due;
  logic [NUM_QUEUES-1:0] chase_due;
  logic [NUM_QUEUES-1:0] mw_due;
  logic [NUM_SLOTS-1:0]  answer_due;
  logic [NUM_CHAN-1:0]   chan_due;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      dec_due[q] = o_dec_req[q] && dec_grant_age_r[q] == AGE_W'(K);
      ss_due[q] = o_ss_req[q] && ss_grant_age_r[q] == AGE_W'(K);
      chase_due[q] = o_chase_req[q] && chase_grant_age_r[q] == AGE_W'(K);
      mw_due[q] = o_mw_req[q] && mw_grant_age_r[q] == AGE_W'(K);
    end
    chan_due = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      answer_due[s] = answer_age_r[s] == AGE_W'(K) && !answered[s];
      if (answer_due[s] && own_r[s] == OWN_SEQ) chan_due[ctx[s].chan] = 1'b1;
    end

    if (BOUNDED && i_rst_n && !first_r) begin
      // Grants
      if (dec_due != '0) assume (i_dec_grant && dec_due[i_dec_grant_q]);
      if (ss_due != '0) assume (i_ss_grant && ss_due[i_ss_grant_q]);
      if (chase_due != '0 && !chase_busy) assume (i_chase_grant && chase_due[i_chase_grant_q]);
      if (mw_due != '0 && mw_gap_r == 2'd2) assume (i_mw_grant && mw_due[i_mw_grant_q]);

      // Answers
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (answer_due[s] && own_r[s] == OWN_POOL && !dec_wait_r) begin
          assume (i_dec_res_valid && answer_age_r[i_dec_res.slot] == AGE_W'(K));
        end
        if (answer_due[s] && own_r[s] == OWN_CHASE) assume (i_chase_done_valid);
        if (answer_due[s] && own_r[s] == OWN_MBX && !mdone_wait_r) begin
          assume (i_mdone_valid && answer_age_r[i_mdone.slot] == AGE_W'(K));
        end
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (chan_due[c]) begin
          assume ((i_res_valid[c] && answer_age_r[i_res[c].slot] == AGE_W'(K))
                  || (i_rr_drop_valid[c] && answer_age_r[i_rr_drop_slot[c]] == AGE_W'(K)));
        end

        // Re-read offers and open dies
        if (take_age_r[c] == AGE_W'(K) && o_rr_valid[c]) assume (i_rr_take[c]);
        for (int d = 0; d < DIES_PER_CHAN; d++) begin
          if (open_age_r[c][d] == AGE_W'(K) && o_rr_pend[c][d] && !busy[c][d]) assume (i_rr_open[c][d]);
        end
      end

      // Writer and sector ends
      if (rec_age_r == AGE_W'(K) && o_rec_valid) assume (i_rec_ready);
      if (send_age_r == AGE_W'(K) && o_send_valid) assume (i_send_ready);
    end
  end

endmodule
