// Recovery controller: slot ownership, discard flags and the decode and writer lists.
module ilc_rcv
  import ilc_pkg::*;
  import ilc_rcv_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // QUEUE AND CHANNEL STATE
  input  logic [NUM_QUEUES-1:0] i_q_aborting,
  input  logic [NUM_CHAN-1:0]   i_chan_rst,
  input  sect_ctx_t             i_slot_ctx [NUM_SLOTS],

  // SYNDROME RESULTS AND WRITER FREES
  input  logic [NUM_CHAN-1:0]   i_res_valid,
  input  synd_res_t             i_res [NUM_CHAN],
  input  logic                  i_wr_free_valid,
  input  logic [SLOT_W-1:0]     i_wr_free_slot,
  output logic [NUM_SLOTS-1:0]  o_discard,

  // DECODER POOL
  output logic [NUM_QUEUES-1:0] o_dec_req,
  output logic [SLOT_W-1:0]     o_dec_slot [NUM_QUEUES],
  input  logic                  i_dec_grant,
  input  logic [QUEUE_W-1:0]    i_dec_grant_q,
  input  logic                  i_dec_res_valid,
  output logic                  o_dec_res_ready,
  input  dec_res_t              i_dec_res,

  // WRITER LIST
  output logic                  o_rec_valid,
  input  logic                  i_rec_ready,
  output rec_t                  o_rec,

  // SECTOR ENDS AND FREES
  output logic                  o_send_valid,
  input  logic                  i_send_ready,
  output sect_end_t             o_send,
  output logic                  o_free_valid,
  output logic [SLOT_W-1:0]     o_free_slot,
  output logic                  o_rcvmark_valid,
  output logic [SLOT_W-1:0]     o_rcvmark_slot
);

  localparam int RES_DEPTH = 4;
  localparam int SEND_DEPTH = 4;
  localparam int RES_W = $bits(synd_res_t);
  localparam int SEND_W = $bits(sect_end_t);
  localparam int SEND_CNT_W = $clog2(SEND_DEPTH + 1);

  // SLOT STATE
  rstate_e              state_r [NUM_SLOTS];
  rstate_e              state_nxt [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] discard_r;
  logic [NUM_SLOTS-1:0] discard_nxt;
  logic [NUM_SLOTS-1:0] dbl_r;
  logic [7:0]           rec_bits_r [NUM_SLOTS];

  // ARRIVALS
  logic [NUM_CHAN-1:0]  arr_pass;
  logic [NUM_CHAN-1:0]  res_push;
  logic [NUM_CHAN-1:0]  res_empty;
  logic [NUM_CHAN-1:0]  res_pop;
  synd_res_t            res_head [NUM_CHAN];

  // LISTS
  logic [NUM_LISTS-1:0] list_pop;
  logic [NUM_LISTS-1:0] list_nonempty;
  logic [SLOT_W-1:0]    list_head [NUM_LISTS];
  logic [NUM_SLOTS-1:0] list_head_onehot [NUM_LISTS];
  logic [NUM_SLOTS-1:0] grant_onehot;
  logic [NUM_SLOTS-1:0] drop_onehot;
  logic                 rec_pop;

  // PICK STAGE
  logic                 send_room;
  logic                 pick_dec;
  logic [NUM_QUEUES-1:0] drop_ok;
  logic                 pick_drop;
  logic [QUEUE_W-1:0]   drop_q;
  logic [NUM_CHAN-1:0]  res_ok;
  logic                 pick_res;
  logic [CHAN_W-1:0]    res_c;
  logic                 pick;
  event_e               pick_kind;
  logic [SLOT_W-1:0]    pick_slot;

  // DECIDE STAGE
  logic                 p2_valid_r;
  event_e               p2_kind_r;
  logic [SLOT_W-1:0]    p2_slot_r;
  logic                 p2_zero_r;
  logic                 p2_ok_r;
  logic [7:0]           p2_bits_r;
  logic [JOB_W-1:0]     p2_job;
  logic [SECT_W-1:0]    p2_rel;
  logic [QUEUE_W-1:0]   p2_queue;
  logic                 p2_scrub;
  logic                 p2_disc;

  // LIST STAGE
  logic                 p3_valid_r;
  logic [SLOT_W-1:0]    p3_slot_r;
  logic                 p3_push_r;
  logic [LIST_W-1:0]    p3_list_r;
  logic                 p3_end_r;
  sect_end_t            p3_send_r;
  logic [7:0]           p3_bits_r;
  rstate_e              p3_state_r;
  logic                 p3_push_nxt;
  logic [LIST_W-1:0]    p3_list_nxt;
  logic                 p3_end_nxt;
  sect_end_t            p3_send_nxt;
  rstate_e              p3_state_nxt;

  logic [$clog2(RES_DEPTH+1)-1:0] res_count [NUM_CHAN];
  logic                 send_empty;
  logic                 send_full;
  logic [SEND_CNT_W-1:0] send_count;
  logic [SEND_W-1:0]    send_data;

  function automatic logic hazard(logic [SLOT_W-1:0] slot, logic v2, logic [SLOT_W-1:0] s2,
                                  logic v3, logic [SLOT_W-1:0] s3);
    return (v2 && s2 == slot) || (v3 && s3 == slot);
  endfunction

  // ARRIVAL SORTING
  // A clean sector of a normal read already sits in the writer's pass FIFO,
  // so the writer owns it from this cycle and the event skips the pipeline.
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      arr_pass[c] = i_res_valid[c] && i_res[c].zero
                    && (i_slot_ctx[i_res[c].slot].mode.kind != KIND_SCRUB);
      res_push[c] = i_res_valid[c] && !arr_pass[c];
    end
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_res
    ilc_fifo #(
      .WIDTH (RES_W),
      .DEPTH (RES_DEPTH)
    ) u_res_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (res_push[c]),
      .i_data  (i_res[c]),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_full  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop   (res_pop[c]),
      .o_data  (res_head[c]),
      .o_empty (res_empty[c]),
      .o_count (res_count[c])
    );
  end

  // PICK
  // Room in the sector-end FIFO is reserved for every event in flight.
  assign send_room = (32'(send_count) + 32'(p2_valid_r) + 32'(p3_valid_r)) < SEND_DEPTH;

  always_comb begin
    pick_dec = i_dec_res_valid && send_room
               && !hazard(i_dec_res.slot, p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);

    for (int q = 0; q < NUM_QUEUES; q++) begin
      drop_ok[q] = list_nonempty[q] && ((discard_r & list_head_onehot[q]) != '0)
                   && !(i_dec_grant && i_dec_grant_q == QUEUE_W'(q))
                   && !hazard(list_head[q], p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);
    end
    pick_drop = 1'b0;
    drop_q = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (drop_ok[q]) begin
        pick_drop = 1'b1;
        drop_q = QUEUE_W'(q);
      end
    end
    pick_drop = pick_drop && send_room && !pick_dec;

    for (int c = 0; c < NUM_CHAN; c++) begin
      res_ok[c] = !res_empty[c]
                  && !hazard(res_head[c].slot, p2_valid_r, p2_slot_r, p3_valid_r, p3_slot_r);
    end
    pick_res = 1'b0;
    res_c = '0;
    for (int c = NUM_CHAN - 1; c >= 0; c--) begin
      if (res_ok[c]) begin
        pick_res = 1'b1;
        res_c = CHAN_W'(c);
      end
    end
    pick_res = pick_res && send_room && !pick_dec && !pick_drop;

    pick = pick_dec || pick_drop || pick_res;
    if (pick_dec) begin
      pick_kind = EV_DEC;
      pick_slot = i_dec_res.slot;
    end else if (pick_drop) begin
      pick_kind = EV_DROP;
      pick_slot = list_head[LIST_W'(drop_q)];
    end else begin
      pick_kind = EV_RES;
      pick_slot = res_head[res_c].slot;
    end

    res_pop = '0;
    if (pick_res) res_pop[res_c] = 1'b1;
  end

  assign o_dec_res_ready = pick_dec && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      p2_kind_r <= pick_kind;
      p2_slot_r <= pick_slot;
      p2_zero_r <= res_head[res_c].zero;
      p2_ok_r <= i_dec_res.ok;
      p2_bits_r <= i_dec_res.bits;
    end
  end

  // DECIDE
  assign p2_job = i_slot_ctx[p2_slot_r].job;
  assign p2_rel = i_slot_ctx[p2_slot_r].rel;
  assign p2_queue = i_slot_ctx[p2_slot_r].queue;
  assign p2_scrub = (i_slot_ctx[p2_slot_r].mode.kind == KIND_SCRUB);
  assign p2_disc = discard_r[p2_slot_r];

  always_comb begin
    p3_push_nxt = 1'b0;
    p3_list_nxt = LIST_W'(p2_queue);
    p3_end_nxt = 1'b0;
    p3_state_nxt = RS_FREE;
    p3_send_nxt.job = p2_job;
    p3_send_nxt.rel = p2_rel;
    p3_send_nxt.status = ST_OK;
    p3_send_nxt.meta_dbl = dbl_r[p2_slot_r];
    p3_send_nxt.recovered = 1'b0;
    p3_send_nxt.bits = '0;

    case (p2_kind_r)
      EV_RES: begin
        if (p2_disc) begin
          p3_end_nxt = 1'b1;
          p3_send_nxt.status = ST_ABORTED;
        end else if (p2_zero_r) begin
          p3_end_nxt = 1'b1;
        end else begin
          p3_push_nxt = 1'b1;
          p3_state_nxt = RS_LIST;
        end
      end
      EV_DEC: begin
        if (p2_disc) begin
          p3_end_nxt = 1'b1;
          p3_send_nxt.status = ST_ABORTED;
        end else if (!p2_ok_r) begin
          p3_end_nxt = 1'b1;
          p3_send_nxt.status = ST_UNCORRECTABLE;
        end else if (p2_scrub) begin
          p3_end_nxt = 1'b1;
          p3_send_nxt.bits = p2_bits_r;
        end else begin
          p3_push_nxt = 1'b1;
          p3_list_nxt = LIST_W'(LIST_WR);
          p3_state_nxt = RS_LIST;
        end
      end
      default: begin
        p3_end_nxt = 1'b1;
        p3_send_nxt.status = ST_ABORTED;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
      p3_push_r <= 1'b0;
      p3_end_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
      p3_push_r <= p2_valid_r && p3_push_nxt;
      p3_end_r <= p2_valid_r && p3_end_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_slot_r <= p2_slot_r;
      p3_list_r <= p3_list_nxt;
      p3_send_r <= p3_send_nxt;
      p3_bits_r <= p2_bits_r;
      p3_state_r <= p3_state_nxt;
    end
  end

  // LISTS
  assign rec_pop = list_nonempty[LIST_WR] && i_rec_ready;

  always_comb begin
    list_pop = '0;
    if (i_dec_grant) list_pop[LIST_W'(i_dec_grant_q)] = 1'b1;
    if (pick_drop) list_pop[LIST_W'(drop_q)] = 1'b1;
    list_pop[LIST_WR] = rec_pop;
  end

  ilc_rcv_list #(
    .NUM_LISTS (NUM_LISTS)
  ) u_list (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_push_valid  (p3_push_r),
    .i_push_list   (p3_list_r),
    .i_push_slot   (p3_slot_r),
    .i_pop         (list_pop),
    .o_nonempty    (list_nonempty),
    .o_head        (list_head),
    .o_head_onehot (list_head_onehot)
  );

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_dec_req[q] = list_nonempty[q] && i_rst_n;
      o_dec_slot[q] = list_head[q];
    end
  end

  assign o_rec_valid = list_nonempty[LIST_WR] && i_rst_n;
  assign o_rec.slot = list_head[LIST_WR];
  assign o_rec.recovered = 1'b0;
  assign o_rec.bits = rec_bits_r[list_head[LIST_WR]];

  always_ff @(posedge i_clk) begin
    if (p3_push_r && p3_list_r == LIST_W'(LIST_WR)) rec_bits_r[p3_slot_r] <= p3_bits_r;
  end

  // SECTOR ENDS
  ilc_fifo #(
    .WIDTH (SEND_W),
    .DEPTH (SEND_DEPTH)
  ) u_send_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (p3_end_r),
    .i_data  (p3_send_r),
    .o_full  (send_full),
    .i_pop   (o_send_valid && i_send_ready),
    .o_data  (send_data),
    .o_empty (send_empty),
    .o_count (send_count)
  );

  assign o_send_valid = !send_empty && i_rst_n;
  assign o_send = sect_end_t'(send_data);
  assign o_free_valid = p3_end_r && i_rst_n;
  assign o_free_slot = p3_slot_r;

  // Nothing is marked in recovery until retry and soft reads exist.
  assign o_rcvmark_valid = 1'b0;
  assign o_rcvmark_slot = '0;

  // SLOT STATE AND DISCARD FLAGS
  // Heads are matched to slots through their decoded form.
  always_comb begin
    grant_onehot = '0;
    drop_onehot = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_dec_grant && i_dec_grant_q == QUEUE_W'(q)) grant_onehot = grant_onehot | list_head_onehot[q];
      if (pick_drop && drop_q == QUEUE_W'(q)) drop_onehot = drop_onehot | list_head_onehot[q];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic arrive;
      logic cond;
      arrive = 1'b0;
      state_nxt[s] = state_r[s];
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (i_res_valid[c] && i_res[c].slot == SLOT_W'(s)) begin
          arrive = 1'b1;
          state_nxt[s] = arr_pass[c] ? RS_WRITER : RS_WAIT;
        end
      end
      if (grant_onehot[s]) state_nxt[s] = RS_DECODE;
      if (drop_onehot[s]) state_nxt[s] = RS_WAIT;
      if (rec_pop && list_head_onehot[LIST_WR][s]) state_nxt[s] = RS_WRITER;
      if (p3_valid_r && p3_slot_r == SLOT_W'(s)) state_nxt[s] = p3_state_r;
      if (i_wr_free_valid && i_wr_free_slot == SLOT_W'(s)) state_nxt[s] = RS_FREE;

      cond = i_q_aborting[i_slot_ctx[s].queue] || i_chan_rst[i_slot_ctx[s].chan];
      discard_nxt[s] = discard_r[s] || ((state_r[s] != RS_FREE || arrive) && cond);
      if (state_nxt[s] == RS_FREE) discard_nxt[s] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) state_r[s] <= RS_FREE;
    end else begin
      discard_r <= discard_nxt;
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_res_valid[c]) dbl_r[i_res[c].slot] <= i_res[c].meta_dbl;
    end
  end

  assign o_discard = discard_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LIST_W-1:0] chk_list_r [NUM_SLOTS];

  always_ff @(posedge i_clk) begin
    if (p3_push_r) chk_list_r[p3_slot_r] <= p3_list_r;
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chk_res
    a_res_free_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid[c] |-> (state_r[i_res[c].slot] == RS_FREE))
      else $error("ilc_rcv: result for slot %0d that is not free", i_res[c].slot);
    a_res_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_push[c] |-> (32'(res_count[c]) < RES_DEPTH))
      else $error("ilc_rcv: result FIFO of channel %0d overflows", c);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_chk_q
    a_dec_head_listed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_nonempty[q] |-> (state_r[list_head[q]] == RS_LIST && chk_list_r[list_head[q]] == LIST_W'(q)))
      else $error("ilc_rcv: head of decode list %0d is not listed there", q);
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_chk_slot
    a_discard_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_r[s] |-> (state_r[s] != RS_FREE))
      else $error("ilc_rcv: discard flag on free slot %0d", s);
  end

  a_push_unlisted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_push_r |-> (state_r[p3_slot_r] inside {RS_WAIT, RS_DECODE}))
    else $error("ilc_rcv: slot %0d pushed while already owned", p3_slot_r);
  a_grant_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_grant |-> list_nonempty[LIST_W'(i_dec_grant_q)])
    else $error("ilc_rcv: grant of queue %0d with an empty list", i_dec_grant_q);
  a_dec_res_granted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec_res_valid && o_dec_res_ready) |-> (state_r[i_dec_res.slot] == RS_DECODE))
    else $error("ilc_rcv: decoder result for slot %0d that was not granted", i_dec_res.slot);
  a_rec_head_listed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_nonempty[LIST_WR] |-> (state_r[list_head[LIST_WR]] == RS_LIST
                                && chk_list_r[list_head[LIST_WR]] == LIST_W'(LIST_WR)))
    else $error("ilc_rcv: head of the writer list is not listed there");
  a_wr_free_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_free_valid |-> (state_r[i_wr_free_slot] == RS_WRITER))
    else $error("ilc_rcv: writer freed slot %0d that it does not own", i_wr_free_slot);
  a_send_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_end_r |-> !send_full)
    else $error("ilc_rcv: sector-end FIFO overflows");
  a_rec_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rec_valid && !i_rec_ready) |=> (o_rec_valid && $stable(o_rec)))
    else $error("ilc_rcv: writer list head changed while offered");
  a_send_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_send_valid && !i_send_ready) |=> (o_send_valid && $stable(o_send)))
    else $error("ilc_rcv: sector end changed while offered");
`endif

endmodule
