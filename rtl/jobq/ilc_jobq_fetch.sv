// Descriptor and segment-list reads on the AXI read channels.
module ilc_jobq_fetch
  import ilc_pkg::*;
  import ilc_jobq_pkg::*;
#(
  parameter int TRACK_DEPTH = 8,
  parameter int SEGQ_DEPTH = 4
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,

  // RINGS
  input  logic [NUM_QUEUES-1:0]                 i_fetch_en,
  input  logic [NUM_QUEUES-1:0]                 i_start,
  input  logic [NUM_QUEUES-1:0]                 i_drop,
  input  logic [NUM_QUEUES-1:0][AXI_AW-1:0]     i_sq_base,
  input  logic [NUM_QUEUES-1:0][RSIZE_W-1:0]    i_sq_size,
  input  logic [NUM_QUEUES-1:0][RING_W-1:0]     i_sq_tail,
  output logic [NUM_QUEUES-1:0][RING_W-1:0]     o_sq_head,
  output logic [NUM_QUEUES-1:0]                 o_inflight,
  output logic [NUM_QUEUES-1:0]                 o_fetch_err,

  // STAGED DESCRIPTORS
  output logic [NUM_QUEUES-1:0]                 o_staged,
  output logic [NUM_QUEUES-1:0]                 o_staged_err,
  output desc_t                                 o_desc [NUM_QUEUES],
  output desc_chk_t                             o_chk [NUM_QUEUES],
  output logic [NUM_QUEUES-1:0][COUNT_W-1:0]    o_cost,
  input  logic [NUM_QUEUES-1:0]                 i_take,

  // SEGMENT LISTS
  input  logic                                  i_segq_push,
  input  seg_job_t                              i_segq,
  output logic                                  o_segq_full,
  output logic                                  o_sbeat_valid,
  input  logic                                  i_sbeat_ready,
  output rd_tag_t                               o_sbeat_tag,
  output logic [AXI_DW-1:0]                     o_sbeat_data,
  output logic                                  o_sbeat_err,
  output logic                                  o_sbeat_last,

  // AXI READ
  output logic                                  o_m_arvalid,
  input  logic                                  i_m_arready,
  output logic [AXI_AW-1:0]                     o_m_araddr,
  output logic [7:0]                            o_m_arlen,
  input  logic                                  i_m_rvalid,
  output logic                                  o_m_rready,
  input  logic [AXI_DW-1:0]                     i_m_rdata,
  input  logic [1:0]                            i_m_rresp,
  input  logic                                  i_m_rlast
);

  localparam int BEAT_W = AXI_DW + 2;
  localparam int PAGE_BEATS_W = 9;                       // beats to a 4 KiB boundary, 1 to 256
  localparam int LIST_BEATS_W = 4;                       // a list takes at most 9 beats

  // RING STATE
  logic [NUM_QUEUES-1:0][RING_W-1:0]  head_r;
  logic [NUM_QUEUES-1:0][AXI_AW-1:0]  daddr_r;           // address of the descriptor at head
  logic [NUM_QUEUES-1:0]              block_r;           // daddr_r one cycle behind the head
  logic [NUM_QUEUES-1:0]              inflight_r;
  logic [NUM_QUEUES-1:0]              stale_r;           // fetch in flight belongs to an earlier start
  logic [NUM_QUEUES-1:0][1:0]         stg_valid_r;       // slot 0 holds the oldest staged descriptor
  logic [NUM_QUEUES-1:0][1:0]         stg_err_r;
  desc_t                              stg_r [NUM_QUEUES][2];
  desc_chk_t                          stg_chk_r [NUM_QUEUES][2];
  logic [NUM_QUEUES-1:0][1:0][COUNT_W-1:0] stg_cost_r;   // COUNT, 0 while the slot is empty
  logic [NUM_QUEUES-1:0]              stg_full;
  logic [NUM_QUEUES-1:0]              push_second;       // arrival goes behind a staged descriptor
  logic [NUM_QUEUES-1:0]              stg_rd_r;          // data slot of the oldest descriptor
  logic [NUM_QUEUES-1:0]              stg_wr;            // data slot for an arrival
  desc_t                              asm_r;             // first beat of the descriptor in flight
  desc_t                              arrival;
  desc_chk_t                          arrival_chk;
  logic [NUM_QUEUES-1:0]              push;
  logic [NUM_QUEUES-1:0]              want;
  logic [QUEUE_W-1:0]                 dq_ptr_r;
  logic [QUEUE_W-1:0]                 dq_pick;

  // AR CHANNEL
  logic                               arvalid_r;
  logic [AXI_AW-1:0]                  araddr_r;
  logic [7:0]                         arlen_r;
  logic                               ar_free;
  logic                               ar_desc;
  logic                               ar_seg;
  logic                               ar_desc_turn;      // descriptor wins if the AR is free
  logic                               seg_turn_r;
  rd_tag_t                            ar_tag;

  // TRACKER AND BEATS
  logic                               trk_full;
  logic                               trk_room;
  logic                               trk_push_r;
  rd_tag_t                            trk_tag_r;
  logic [$clog2(TRACK_DEPTH+1)-1:0]   trk_count;
  logic                               trk_empty;
  logic                               trk_pop;
  rd_tag_t                            trk_head;
  logic                               bq_full;
  logic                               bq_empty;
  logic                               bq_pop;
  logic [BEAT_W-1:0]                  bq_out;
  logic [AXI_DW-1:0]                  beat_data;
  logic                               beat_err;
  logic                               beat_last;
  logic                               desc_beat;
  logic                               dbeat_r;
  logic                               derr_r;

  // SEGMENT BURST PLAN
  logic                               sq_empty;
  logic                               sq_pop;
  logic [$clog2(SEGQ_DEPTH+1)-1:0]    sq_count;
  seg_job_t                           sq_head;
  logic                               plan_r;
  seg_job_t                           plan_job_r;
  logic                               plan_second_r;     // first burst issued, second pending
  logic                               plan_split_r;
  logic [AXI_AW-1:0]                  plan_addr1_r;
  logic [AXI_AW-1:0]                  plan_addr2_r;
  logic [LIST_BEATS_W-1:0]            plan_len1_r;
  logic [LIST_BEATS_W-1:0]            plan_len2_r;
  logic [7:0]                         list_bytes;
  logic [LIST_BEATS_W-1:0]            list_beats;
  logic [PAGE_BEATS_W-1:0]            page_beats;
  logic                               list_split;

  // DESCRIPTOR REQUESTS
  // The enable is already low in the cycle of a start request, which keeps
  // the abort decode of the start off the AR pick.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      want[q] = i_fetch_en[q] && !block_r[q] && (head_r[q] != i_sq_tail[q]) &&
                !stg_full[q] && !inflight_r[q];
    end
    dq_pick = rr_pick(want, dq_ptr_r);
  end

  // AR ARBITRATION
  // Descriptors and segment lists take turns when both are waiting.
  // The push on its way to the tracker counts against its room.
  assign trk_room = !trk_full && !(trk_push_r && (32'(trk_count) == TRACK_DEPTH - 1));
  assign ar_free = (!arvalid_r || i_m_arready) && trk_room;
  assign ar_desc_turn = (|want) && (!plan_r || !seg_turn_r);
  assign ar_desc = ar_free && ar_desc_turn;
  assign ar_seg = ar_free && plan_r && !ar_desc_turn;

  always_comb begin
    ar_tag = '0;
    if (ar_desc_turn) begin
      ar_tag.kind = RD_DESC;
      ar_tag.queue = dq_pick;
    end else begin
      ar_tag.kind = RD_SEG;
      ar_tag.job = plan_job_r.job;
      ar_tag.segs = plan_job_r.segs;
      ar_tag.count = plan_job_r.count;
      ar_tag.sect_1k = plan_job_r.sect_1k;
      ar_tag.skip_lo = !plan_second_r && plan_job_r.seg_addr[3];
      ar_tag.first = !plan_second_r;
      ar_tag.last = plan_second_r || !plan_split_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
      araddr_r <= '0;
      arlen_r <= '0;
      seg_turn_r <= 1'b0;
      dq_ptr_r <= '0;
    end else begin
      if (i_m_arready) arvalid_r <= 1'b0;
      if (ar_desc) begin
        arvalid_r <= 1'b1;
        araddr_r <= daddr_r[dq_pick];
        arlen_r <= 8'd1;
        seg_turn_r <= 1'b1;
        dq_ptr_r <= dq_pick + QUEUE_W'(1);
      end else if (ar_seg) begin
        arvalid_r <= 1'b1;
        araddr_r <= plan_second_r ? plan_addr2_r : plan_addr1_r;
        arlen_r <= 8'(plan_second_r ? plan_len2_r : plan_len1_r) - 8'd1;
        seg_turn_r <= 1'b0;
      end
    end
  end

  // Gated by the reset so the port is quiet from the first reset cycle.
  assign o_m_arvalid = arvalid_r && i_rst_n;
  assign o_m_araddr = araddr_r;
  assign o_m_arlen = arlen_r;

  // A burst's tag is pushed into the tracker in the cycle after its AR is
  // loaded, from registers, which keeps the AR handshake off the tracker's
  // storage. That is the first cycle the AR can be accepted, so the tag is
  // written before the first R beat can arrive.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trk_push_r <= 1'b0;
    else trk_push_r <= ar_desc || ar_seg;
  end

  always_ff @(posedge i_clk) begin
    trk_tag_r <= ar_tag;
  end

  ilc_fifo #(
    .WIDTH ($bits(rd_tag_t)),
    .DEPTH (TRACK_DEPTH)
  ) u_track (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (trk_push_r),
    .i_data  (trk_tag_r),
    .o_full  (trk_full),
    .i_pop   (trk_pop),
    .o_data  (trk_head),
    .o_empty (trk_empty),
    .o_count (trk_count)
  );

  // SEGMENT BURST PLAN
  // A list is at most 136 bytes from its aligned start, so it crosses a
  // 4 KiB boundary at most once, and always on a beat boundary. The next
  // list is planned in the cycle after the last burst of the current one,
  // which keeps the AR handshake off the list queue's count.
  assign sq_pop = !sq_empty && !plan_r;
  assign list_bytes = {4'd0, sq_head.seg_addr[3], 3'd0} + {sq_head.segs, 3'd0};
  assign list_beats = LIST_BEATS_W'((list_bytes + 8'd15) >> 4);
  assign page_beats = PAGE_BEATS_W'(256) - PAGE_BEATS_W'(sq_head.seg_addr[11:4]);
  assign list_split = PAGE_BEATS_W'(list_beats) > page_beats;

  ilc_fifo #(
    .WIDTH ($bits(seg_job_t)),
    .DEPTH (SEGQ_DEPTH)
  ) u_segq (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_segq_push),
    .i_data  (i_segq),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_full  (),
    /* verilator lint_on PINCONNECTEMPTY */
    .i_pop   (sq_pop),
    .o_data  (sq_head),
    .o_empty (sq_empty),
    .o_count (sq_count)
  );

  // Admission pushes one cycle after its take, so the push on the way counts.
  assign o_segq_full = (32'(sq_count) + 32'(i_segq_push)) >= SEGQ_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r <= 1'b0;
      plan_second_r <= 1'b0;
    end else begin
      if (ar_seg) begin
        if (plan_split_r && !plan_second_r) begin
          plan_second_r <= 1'b1;
        end else begin
          plan_r <= 1'b0;
          plan_second_r <= 1'b0;
        end
      end
      if (sq_pop) begin
        plan_r <= 1'b1;
        plan_second_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sq_pop) begin
      plan_job_r <= sq_head;
      plan_split_r <= list_split;
      plan_addr1_r <= {sq_head.seg_addr[AXI_AW-1:4], 4'd0};
      plan_addr2_r <= {sq_head.seg_addr[AXI_AW-1:12] + 20'd1, 12'd0};
      plan_len1_r <= list_split ? LIST_BEATS_W'(page_beats) : list_beats;
      plan_len2_r <= list_beats - LIST_BEATS_W'(page_beats);
    end
  end

  // R BEATS
  assign o_m_rready = !bq_full && i_rst_n;

  ilc_fifo #(
    .WIDTH (BEAT_W),
    .DEPTH (2)
  ) u_beats (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_m_rvalid && !bq_full),
    .i_data  ({i_m_rlast, (i_m_rresp == 2'b10) || (i_m_rresp == 2'b11), i_m_rdata}),
    .o_full  (bq_full),
    .i_pop   (bq_pop),
    .o_data  (bq_out),
    .o_empty (bq_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count ()
  );

  assign beat_data = bq_out[AXI_DW-1:0];
  assign beat_err = bq_out[AXI_DW];
  assign beat_last = bq_out[AXI_DW+1];
  assign desc_beat = !bq_empty && !trk_empty && (trk_head.kind == RD_DESC);

  assign o_sbeat_valid = !bq_empty && !trk_empty && (trk_head.kind == RD_SEG);
  assign o_sbeat_tag = trk_head;
  assign o_sbeat_data = beat_data;
  assign o_sbeat_err = beat_err;
  assign o_sbeat_last = beat_last;

  assign bq_pop = desc_beat || (o_sbeat_valid && i_sbeat_ready);
  assign trk_pop = bq_pop && beat_last;

  // DESCRIPTOR ARRIVAL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbeat_r <= 1'b0;
      derr_r <= 1'b0;
    end else if (desc_beat) begin
      dbeat_r <= !beat_last;
      derr_r <= beat_last ? 1'b0 : (derr_r || beat_err);
    end
  end

  // A second staging slot keeps a queue's admission request up after a
  // take, so WDRR can serve it again before the next fetch returns. The
  // valid, error and cost flags of the oldest descriptor are always in slot
  // 0, and a take shifts slot 1 down, so the WDRR cost reads a register and
  // not a slot mux. An arrival goes to the first slot that is free after the
  // take. The descriptor and its checks sit in a two-entry ring instead,
  // read through a pointer that the take flips. The take then reaches a few
  // flags and not every descriptor bit, whose fan-out put the take on the
  // WDRR cost's own loop. The arrival's ring slot is the pointer plus the
  // count before the take, which the take does not change. The checks that
  // need no mode word are made on the arriving descriptor and staged with
  // it, so one copy of them serves every queue.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      push[q] = desc_beat && beat_last && (trk_head.queue == QUEUE_W'(q)) && !stale_r[q] && !i_drop[q] &&
                !i_start[q];
      stg_full[q] = &stg_valid_r[q];
      push_second[q] = i_take[q] ? stg_valid_r[q][1] : stg_valid_r[q][0];
      stg_wr[q] = stg_rd_r[q] ^ stg_valid_r[q][0] ^ stg_valid_r[q][1];
    end
    arrival = asm_r;
    arrival.meta_addr = beat_data[0+:AXI_AW];
    arrival_chk = desc_check(arrival.first, arrival.count, arrival.segs, arrival.seg_addr[2:0], arrival.meta_en,
                             arrival.meta_addr[3:0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      block_r <= '0;
      inflight_r <= '0;
      stale_r <= '0;
      stg_valid_r <= '0;
      stg_err_r <= '0;
      stg_rd_r <= '0;
      o_fetch_err <= '0;
    end else begin
      o_fetch_err <= '0;
      block_r <= i_start | push;
      if (ar_desc) inflight_r[dq_pick] <= 1'b1;
      if (desc_beat && beat_last) begin
        inflight_r[trk_head.queue] <= 1'b0;
        stale_r[trk_head.queue] <= 1'b0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_take[q]) begin
          stg_valid_r[q] <= {1'b0, stg_valid_r[q][1]};
          stg_err_r[q][0] <= stg_err_r[q][1];
          stg_rd_r[q] <= !stg_rd_r[q];
        end
        if (push[q]) begin
          stg_valid_r[q][push_second[q]] <= 1'b1;
          stg_err_r[q][push_second[q]] <= derr_r || beat_err;
          if (derr_r || beat_err) o_fetch_err[q] <= 1'b1;
          else head_r[q] <= ring_next(head_r[q], i_sq_size[q]);
        end
        if (i_start[q]) begin
          head_r[q] <= '0;
          if (inflight_r[q] && !(desc_beat && beat_last && trk_head.queue == QUEUE_W'(q))) begin
            stale_r[q] <= 1'b1;
          end
        end
      end
    end
  end

  // Descriptor fields, dword k at bits [32k+31:32k] of the two beats.
  always_ff @(posedge i_clk) begin
    if (desc_beat && !dbeat_r) begin
      asm_r.sq_index <= head_r[trk_head.queue];
      asm_r.tag <= beat_data[15:0];
      asm_r.chan <= beat_data[17:16];
      asm_r.die <= beat_data[20:18];
      asm_r.ptype <= beat_data[22:21];
      asm_r.row <= beat_data[32+:ROW_W];
      asm_r.first <= beat_data[64+:SECT_W];
      asm_r.count <= beat_data[72+:COUNT_W];
      asm_r.segs <= beat_data[80+:SEGS_W];
      asm_r.meta_en <= beat_data[88];
      asm_r.seg_addr <= beat_data[96+:AXI_AW];
      asm_r.meta_addr <= '0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (push[q]) begin
        stg_r[q][stg_wr[q]] <= arrival;
        stg_chk_r[q][stg_wr[q]] <= arrival_chk;
      end
    end
  end

  // WDRR COST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stg_cost_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_take[q]) stg_cost_r[q] <= {COUNT_W'(0), stg_cost_r[q][1]};
        if (push[q]) stg_cost_r[q][push_second[q]] <= arrival.count;
      end
    end
  end

  // Descriptor address for the next fetch, one cycle behind the head.
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      daddr_r[q] <= {i_sq_base[q][AXI_AW-1:5], 5'd0} + {{(AXI_AW-RING_W-5){1'b0}}, head_r[q], 5'd0};
    end
  end

  assign o_sq_head = head_r;
  assign o_inflight = inflight_r;
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_staged[q] = stg_valid_r[q][0];
      o_staged_err[q] = stg_err_r[q][0];
      o_desc[q] = stg_r[q][stg_rd_r[q]];
      o_chk[q] = stg_chk_r[q][stg_rd_r[q]];
      o_cost[q] = stg_cost_r[q][0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(o_m_araddr) && $stable(o_m_arlen))
    else $error("ilc_jobq_fetch: AR changed before it was taken");
  a_r_tracked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !bq_empty |-> !trk_empty)
    else $error("ilc_jobq_fetch: read data without a burst in flight");
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_chk
    a_stage_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push[q] && !i_take[q] |-> !stg_full[q])
      else $error("ilc_jobq_fetch: descriptor arrived with both staging slots full");
    a_stage_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stg_valid_r[q][0] |-> !stg_valid_r[q][1])
      else $error("ilc_jobq_fetch: descriptor staged behind an empty head slot");
    a_cost: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cost[q] == (o_staged[q] ? o_desc[q].count : '0))
      else $error("ilc_jobq_fetch: WDRR cost differs from the staged descriptor");
  end
  a_desc_two_beats: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    desc_beat |-> (beat_last == dbeat_r))
    else $error("ilc_jobq_fetch: descriptor burst is not two beats");
  a_take_staged: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_take & ~o_staged) == '0)
    else $error("ilc_jobq_fetch: take of an empty staging register");
  a_no_4k_cross: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_seg |-> ((plan_second_r ? plan_addr2_r[11:4] : plan_addr1_r[11:4]) +
                8'(plan_second_r ? plan_len2_r : plan_len1_r) - 8'd1 >=
                (plan_second_r ? plan_addr2_r[11:4] : plan_addr1_r[11:4])))
    else $error("ilc_jobq_fetch: segment-list burst crosses 4 KiB");
`endif

endmodule
