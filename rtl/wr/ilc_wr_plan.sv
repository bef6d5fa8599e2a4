// Writer planner: picks sectors and completions and cuts them into bursts.
module ilc_wr_plan
  import ilc_pkg::*;
  import ilc_wr_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // SECTOR SOURCES
  input  logic [NUM_CHAN-1:0]  i_pass_valid,
  input  logic [SLOT_W-1:0]    i_pass_slot [NUM_CHAN],
  input  logic                 i_rec_valid,
  output logic                 o_rec_ready,
  input  rec_t                 i_rec,
  input  logic                 i_cpl_valid,
  output logic                 o_cpl_ready,
  input  cpl_req_t             i_cpl,
  input  sect_ctx_t            i_slot_ctx [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0] i_discard,

  // JOB TABLE AND METADATA STORE
  output logic                 o_sect_lk_valid,
  output logic [JOB_W-1:0]     o_sect_lk_job,
  output logic [SECT_W-1:0]    o_sect_lk_rel,
  input  sect_lk_t             i_sect_lk,
  output logic                 o_seg_lk_valid,
  output logic [JOB_W-1:0]     o_seg_lk_job,
  output logic [SEG_W-1:0]     o_seg_lk_idx,
  input  seg_lk_t              i_seg_lk,
  output logic                 o_mread_valid,
  output logic [SLOT_W-1:0]    o_mread_slot,
  input  logic                 i_mread_rvalid,
  input  meta_t                i_mread_data,

  // PLAN OUTPUTS
  output logic                 o_aw_push,
  output aw_ent_t              o_aw_ent,
  input  logic                 i_aw_room,
  output logic                 o_wd_push,
  output wdesc_t               o_wd_ent,
  input  logic                 i_wd_room,
  output logic                 o_meta_push,
  output logic [AXI_DW-1:0]    o_meta_data,
  input  logic                 i_meta_room,
  output logic                 o_cpld_push,
  output logic [2*AXI_DW-1:0]  o_cpld_data,
  input  logic                 i_cpld_room,
  output logic                 o_rd_push,
  output rd_sect_t             o_rd_ent,
  input  logic                 i_rd_room,
  output logic                 o_srec_push,
  output sect_rec_t            o_srec_ent,
  input  logic                 i_srec_room,
  output logic                 o_disc_valid,
  input  logic                 i_disc_ready,
  output wdone_ent_t           o_disc_ent
);

  localparam int PASS_DEPTH = 64;
  localparam int NUM_SRC = NUM_CHAN + 1;
  localparam int SRC_W = $clog2(NUM_SRC);
  localparam int SRC_SPAN = 1 << SRC_W;
  localparam int SLOT_SPAN = 1 << SLOT_W;
  localparam int SRC_REC = NUM_CHAN;
  localparam int DOFS_W = SECLEN_W + 1;  // sector offset less a lane, signed

  typedef enum logic [3:0] {
    PS_IDLE   = 4'd0,
    PS_CTX    = 4'd1,
    PS_LK     = 4'd2,
    PS_SECT   = 4'd3,
    PS_SEGREQ = 4'd4,
    PS_SEG    = 4'd5,
    PS_LOAD   = 4'd6,
    PS_LIM    = 4'd7,
    PS_CALC   = 4'd8,
    PS_EMIT   = 4'd9,
    PS_META   = 4'd10,
    PS_DISC   = 4'd11,
    PS_MWAIT  = 4'd12,  // metadata-only sector, store answer due
    PS_LKWAIT = 4'd13   // sector lookup answer due
  } pstate_e;

  pstate_e                state_r;
  pstate_e                state_nxt;

  // SOURCES
  logic [NUM_CHAN-1:0]    pass_empty;
  logic [NUM_CHAN-1:0]    pass_full;
  logic [NUM_CHAN-1:0]    pass_pop;
  logic [SLOT_W-1:0]      pass_head [NUM_CHAN];
  logic [SRC_SPAN-1:0]    src_avail;              // spare sources tied off
  logic [SRC_W-1:0]       src_ptr_r;
  logic [SRC_W-1:0]       src_pick;
  logic                   src_found;
  logic                   cpl_turn_r;
  logic                   sect_ok;
  logic                   cpl_ok;
  logic                   take_sect;
  logic                   take_cpl;
  logic                   rec_held_r;
  rec_t                   rec_r;

  // SECTOR
  logic [SLOT_W-1:0]      slot_r;
  sect_ctx_t              slot_ctx_padded [SLOT_SPAN];
  logic [SLOT_SPAN-1:0]   discard_padded;
  /* verilator lint_off UNUSEDSIGNAL */
  sect_ctx_t              slot_ctx;               // queue, chan, die, ptype and rkind unused
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   recovered_r;
  logic                   rebuilt_r;
  logic [7:0]             bits_r;
  logic [JOB_W-1:0]       job_r;
  logic                   meta_only_r;
  logic [SECT_W-1:0]      rel_r;
  logic                   sect_1k_r;
  logic [31:0]            seed_r;
  logic [G_W-1:0]         next_base_r;
  logic [G_W-1:0]         g_base_r;
  logic [G_W-1:0]         g_last_r;
  logic [SEG_W-1:0]       seg_r;
  logic [SEGLEN_W-1:0]    skip_r;
  logic                   meta_en_r;
  logic [AXI_AW-1:0]      meta_addr_r;
  logic [AXI_AW-1:0]      meta_wa_r;
  logic [AXI_AW-1:0]      seg_addr_r;
  logic [SEGLEN_W-1:0]    seg_len_r;
  logic                   seg_last_r;

  // CUTTING
  logic [AXI_AW-1:0]      addr_r;
  logic [SEGLEN_W-1:0]    piece_len_r;
  logic [SECLEN_W-1:0]    remain_r;
  logic [SECLEN_W-1:0]    lim_r;
  logic                   sect_in_piece_r;
  logic [SECLEN_W-1:0]    dofs_r;
  logic [SECLEN_W-1:0]    nb_r;
  logic [BEAT_W-1:0]      len_r;
  logic [LANE_W-1:0]      last_lane_r;
  logic [G_W-1:0]         g_lo_r;
  logic [LANE_W-1:0]      rot_r;
  logic                   piece_done_r;
  logic                   sect_done_r;
  logic [8:0]             cap;
  logic [SECLEN_W-1:0]    nb;
  logic [SECLEN_W-1:0]    lane_end;
  logic [DOFS_W-1:0]      dl;

  // PASS FIFOS
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_pass
    ilc_fifo #(
      .WIDTH (SLOT_W),
      .DEPTH (PASS_DEPTH)
    ) u_pass_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (i_pass_valid[c]),
      .i_data  (i_pass_slot[c]),
      .o_full  (pass_full[c]),
      .i_pop   (pass_pop[c]),
      .o_data  (pass_head[c]),
      .o_empty (pass_empty[c]),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count ()
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // RECOVERED SECTOR REGISTER
  // The head of the recovered list is taken into a register of its own, so
  // the ready to the recovery controller leaves from a flop and the source
  // pick stays inside the writer. The writer takes at most one sector every
  // few cycles, so one entry does not slow it.
  assign o_rec_ready = !rec_held_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_held_r <= 1'b0;
    end else if (i_rec_valid && o_rec_ready) begin
      rec_held_r <= 1'b1;
    end else if (take_sect && src_pick == SRC_W'(SRC_REC)) begin
      rec_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rec_valid && o_rec_ready) rec_r <= i_rec;
  end

  // SOURCE PICK
  // Sectors rotate over the five sources, and a sector and a completion
  // alternate when both wait.
  always_comb begin
    src_avail = SRC_SPAN'({rec_held_r, ~pass_empty});
    src_found = 1'b0;
    src_pick = '0;
    for (int k = 0; k < NUM_SRC; k++) begin
      int idx;
      idx = int'(src_ptr_r) + k;
      if (idx >= NUM_SRC) idx = idx - NUM_SRC;
      if (!src_found && src_avail[idx[SRC_W-1:0]]) begin
        src_found = 1'b1;
        src_pick = SRC_W'(idx);
      end
    end

    sect_ok = src_found && i_srec_room && i_meta_room && i_rd_room;
    cpl_ok = i_cpl_valid && i_aw_room && i_wd_room && i_cpld_room;
    take_cpl = (state_r == PS_IDLE) && cpl_ok && (cpl_turn_r || !sect_ok);
    take_sect = (state_r == PS_IDLE) && sect_ok && !take_cpl;

    pass_pop = '0;
    if (take_sect && src_pick != SRC_W'(SRC_REC)) pass_pop[src_pick[CHAN_W-1:0]] = 1'b1;
  end

  assign o_cpl_ready = take_cpl && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_ptr_r <= '0;
      cpl_turn_r <= 1'b0;
    end else begin
      if (take_sect) begin
        src_ptr_r <= (src_pick == SRC_W'(NUM_SRC - 1)) ? '0 : src_pick + SRC_W'(1);
        cpl_turn_r <= 1'b1;
      end else if (take_cpl) begin
        cpl_turn_r <= 1'b0;
      end
    end
  end

  // BURST CUT
  // The cap is the distance to the next 16-beat or 4 KiB boundary, which
  // is the 4 KiB one only inside the last 256 bytes of a page.
  always_comb begin
    if (addr_r[11:8] == 4'hF) begin
      cap = 9'd256 - 9'(addr_r[7:0]);
    end else begin
      cap = 9'd256 - 9'(addr_r[3:0]);
    end
    nb = (lim_r < SECLEN_W'(cap)) ? lim_r : SECLEN_W'(cap);
    lane_end = SECLEN_W'(addr_r[3:0]) + nb - SECLEN_W'(1);
    dl = DOFS_W'(dofs_r) - DOFS_W'(addr_r[3:0]);
  end

  // SLOT TABLE
  // Slot codes past the table read as zero, never discarded.
  for (genvar s = 0; s < SLOT_SPAN; s++) begin : g_slot
    if (s < NUM_SLOTS) begin : g_used
      assign slot_ctx_padded[s] = i_slot_ctx[s];
    end else begin : g_spare
      assign slot_ctx_padded[s] = '0;
    end
  end

  assign slot_ctx = slot_ctx_padded[slot_r];
  assign discard_padded = SLOT_SPAN'(i_discard);

  // SEQUENCE
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      PS_IDLE: if (take_sect) state_nxt = PS_CTX;
      PS_CTX: state_nxt = discard_padded[slot_r] ? PS_DISC : PS_LK;
      PS_LK: state_nxt = PS_LKWAIT;
      PS_LKWAIT: state_nxt = PS_SECT;
      PS_SECT: state_nxt = meta_only_r ? PS_MWAIT : PS_SEGREQ;
      PS_MWAIT: state_nxt = PS_META;
      PS_SEGREQ: state_nxt = PS_SEG;
      PS_SEG: state_nxt = PS_LOAD;
      PS_LOAD: state_nxt = PS_LIM;
      PS_LIM: state_nxt = PS_CALC;
      PS_CALC: state_nxt = PS_EMIT;
      PS_EMIT: begin
        if (i_aw_room && i_wd_room) begin
          if (sect_done_r) begin
            state_nxt = meta_en_r ? PS_META : PS_IDLE;
          end else if (piece_done_r) begin
            state_nxt = PS_SEGREQ;
          end else begin
            state_nxt = PS_CALC;
          end
        end
      end
      PS_META: if (i_aw_room && i_wd_room) state_nxt = PS_IDLE;
      PS_DISC: if (i_disc_ready) state_nxt = PS_IDLE;
      default: state_nxt = PS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PS_IDLE;
      next_base_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == PS_LK && !meta_only_r) begin
        next_base_r <= next_base_r + (sect_1k_r ? G_W'(64) : G_W'(32));
      end
    end
  end

  // SECTOR REGISTERS
  always_ff @(posedge i_clk) begin
    if (take_sect) begin
      if (src_pick == SRC_W'(SRC_REC)) begin
        slot_r <= rec_r.slot;
        recovered_r <= rec_r.recovered;
        rebuilt_r <= rec_r.rebuilt;
        bits_r <= rec_r.bits;
      end else begin
        slot_r <= pass_head[src_pick[CHAN_W-1:0]];
        recovered_r <= 1'b0;
        rebuilt_r <= 1'b0;
        bits_r <= '0;
      end
    end

    if (state_r == PS_CTX) begin
      job_r <= slot_ctx.job;
      rel_r <= slot_ctx.rel;
      sect_1k_r <= slot_ctx.mode.sect_1k;
      meta_only_r <= slot_ctx.mode.kind == KIND_META;
      seed_r <= scr_seed(slot_ctx.row, slot_ctx.sector);
    end

    if (state_r == PS_LK) begin
      g_base_r <= next_base_r;
      g_last_r <= next_base_r + (sect_1k_r ? G_W'(63) : G_W'(31));
      remain_r <= data_bytes(sect_1k_r);
      dofs_r <= '0;
    end

    if (state_r inside {PS_SEGREQ, PS_MWAIT}) meta_wa_r <= meta_addr_r;

    if (state_r == PS_SECT) begin
      seg_r <= i_sect_lk.seg;
      skip_r <= i_sect_lk.seg_skip;
      meta_en_r <= i_sect_lk.meta_en || meta_only_r;
      meta_addr_r <= i_sect_lk.meta_addr;
    end

    if (state_r == PS_SEG) begin
      seg_addr_r <= i_seg_lk.addr;
      seg_len_r <= i_seg_lk.len;
      seg_last_r <= i_seg_lk.last;
    end

    if (state_r == PS_LOAD) begin
      addr_r <= seg_addr_r + AXI_AW'(skip_r);
      piece_len_r <= seg_len_r - skip_r;
      skip_r <= '0;
    end

    if (state_r == PS_LIM) begin
      lim_r <= (piece_len_r < SEGLEN_W'(remain_r)) ? SECLEN_W'(piece_len_r) : remain_r;
      sect_in_piece_r <= (piece_len_r >= SEGLEN_W'(remain_r));
    end

    if (state_r == PS_CALC) begin
      nb_r <= nb;
      len_r <= BEAT_W'(lane_end >> LANE_W);
      last_lane_r <= lane_end[LANE_W-1:0];
      g_lo_r <= g_base_r + G_W'($signed(dl) >>> LANE_W);
      rot_r <= dl[LANE_W-1:0];
      piece_done_r <= (nb == lim_r);
      sect_done_r <= (nb == lim_r) && sect_in_piece_r;
    end

    if (state_r == PS_EMIT && i_aw_room && i_wd_room) begin
      addr_r <= addr_r + AXI_AW'(nb_r);
      lim_r <= lim_r - nb_r;
      remain_r <= remain_r - nb_r;
      dofs_r <= dofs_r + nb_r;
      if (piece_done_r) seg_r <= seg_r + SEG_W'(1);
    end
  end

  // LOOKUPS
  assign o_sect_lk_valid = (state_r == PS_LK) && i_rst_n;
  assign o_sect_lk_job = job_r;
  assign o_sect_lk_rel = rel_r;
  assign o_mread_valid = (state_r == PS_LKWAIT) && i_rst_n;
  assign o_mread_slot = slot_r;
  assign o_seg_lk_valid = (state_r == PS_SEGREQ) && i_rst_n;
  assign o_seg_lk_job = job_r;
  assign o_seg_lk_idx = seg_r;

  assign o_rd_push = (state_r == PS_LK) && !meta_only_r;
  assign o_rd_ent.slot = slot_r;
  assign o_rd_ent.sect_1k = sect_1k_r;
  assign o_rd_ent.seed = seed_r;

  // METADATA AND SECTOR RECORD
  // The job manager answers the sector lookup two cycles after the request.
  // The store is asked a cycle after the lookup and answers two cycles later,
  // while the planner waits for the segment, so meta_en_r is already known.
  // A metadata-only sector reads no slot word and no segment, and its one
  // burst is the metadata.
  assign o_srec_push = i_mread_rvalid;
  assign o_srec_ent.slot = slot_r;
  assign o_srec_ent.job = job_r;
  assign o_srec_ent.rel = rel_r;
  assign o_srec_ent.meta_dbl = i_mread_data.dbl;
  assign o_srec_ent.recovered = recovered_r;
  assign o_srec_ent.rebuilt = rebuilt_r;
  assign o_srec_ent.bits = bits_r;
  assign o_meta_push = i_mread_rvalid && meta_en_r;
  assign o_meta_data = {i_mread_data.word1, i_mread_data.word0};

  // BURSTS
  always_comb begin
    o_aw_push = 1'b0;
    o_wd_push = 1'b0;
    o_aw_ent = '0;
    o_wd_ent = '0;
    o_cpld_push = 1'b0;
    o_cpld_data = i_cpl.entry;
    if (take_cpl) begin
      o_aw_push = 1'b1;
      o_wd_push = 1'b1;
      o_cpld_push = 1'b1;
      o_aw_ent.addr = i_cpl.addr;
      o_aw_ent.len = BEAT_W'(1);
      o_aw_ent.kind = BK_CPL;
      o_aw_ent.queue = i_cpl.queue;
      o_wd_ent.kind = BK_CPL;
      o_wd_ent.len = BEAT_W'(1);
      o_wd_ent.last_lane = '1;
    end else if (state_r == PS_EMIT && i_aw_room && i_wd_room) begin
      o_aw_push = 1'b1;
      o_wd_push = 1'b1;
      o_aw_ent.addr = addr_r;
      o_aw_ent.len = len_r;
      o_aw_ent.kind = BK_DATA;
      o_aw_ent.last = sect_done_r && !meta_en_r;
      o_wd_ent.kind = BK_DATA;
      o_wd_ent.len = len_r;
      o_wd_ent.g_lo = g_lo_r;
      o_wd_ent.rot = rot_r;
      o_wd_ent.first_lane = addr_r[LANE_W-1:0];
      o_wd_ent.last_lane = last_lane_r;
      o_wd_ent.g_last = g_last_r;
      o_wd_ent.sect_last = sect_done_r;
    end else if (state_r == PS_META && i_aw_room && i_wd_room) begin
      o_aw_push = 1'b1;
      o_wd_push = 1'b1;
      o_aw_ent.addr = meta_wa_r;
      o_aw_ent.kind = BK_META;
      o_aw_ent.last = 1'b1;
      o_wd_ent.kind = BK_META;
      o_wd_ent.last_lane = '1;
    end
  end

  // DISCARDED SECTOR
  assign o_disc_valid = (state_r == PS_DISC) && i_rst_n;
  assign o_disc_ent.slot = slot_r;
  assign o_disc_ent.send.job = job_r;
  assign o_disc_ent.send.rel = rel_r;
  assign o_disc_ent.send.status = ST_ABORTED;
  assign o_disc_ent.send.meta_dbl = 1'b0;
  assign o_disc_ent.send.recovered = recovered_r;
  assign o_disc_ent.send.rebuilt = rebuilt_r;
  assign o_disc_ent.send.bits = bits_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chk_pass
    a_pass_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_valid[c] |-> !pass_full[c])
      else $error("ilc_wr_plan: pass FIFO of channel %0d overflows", c);
  end

  a_mread_timing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mread_rvalid |-> (state_r inside {PS_SEGREQ, PS_MWAIT}))
    else $error("ilc_wr_plan: metadata answer outside its window");
  a_skip_in_seg: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PS_LOAD) |-> (skip_r < seg_len_r))
    else $error("ilc_wr_plan: segment skip %0d not below its length %0d", skip_r, seg_len_r);
  a_segs_cover: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PS_EMIT && piece_done_r && !sect_done_r) |-> !seg_last_r)
    else $error("ilc_wr_plan: segment list ends inside a sector");
  a_burst_nonempty: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PS_EMIT) |-> (nb_r != '0))
    else $error("ilc_wr_plan: empty burst");
  a_meta_only_en: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PS_SECT && meta_only_r) |-> i_sect_lk.meta_en)
    else $error("ilc_wr_plan: metadata-only sector of a job without META_EN");
  a_meta_only_no_data: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {PS_SEGREQ, PS_EMIT}) |-> !meta_only_r)
    else $error("ilc_wr_plan: data planned for a metadata-only sector");
  a_push_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_aw_push || (i_aw_room && i_wd_room)) && (!o_srec_push || i_srec_room)
    && (!o_meta_push || i_meta_room) && (!o_rd_push || i_rd_room))
    else $error("ilc_wr_plan: push without room");
  a_src_ptr_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    src_ptr_r < SRC_W'(NUM_SRC))
    else $error("ilc_wr_plan: source pointer %0d past the last source", src_ptr_r);
  a_slot_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PS_CTX) |-> (slot_r < SLOT_W'(NUM_SLOTS)))
    else $error("ilc_wr_plan: sector slot %0d past the slot table", slot_r);
`endif

endmodule
