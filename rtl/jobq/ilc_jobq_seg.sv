// Segment-list walk into the segment and sector tables, and the writer's lookups.
module ilc_jobq_seg
  import ilc_pkg::*;
  import ilc_jobq_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // LIST BEATS
  input  logic                 i_sbeat_valid,
  output logic                 o_sbeat_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rd_tag_t              i_sbeat_tag,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [AXI_DW-1:0]    i_sbeat_data,
  input  logic                 i_sbeat_err,
  input  logic                 i_sbeat_last,

  // RESULT
  output logic                 o_done_valid,
  output logic [JOB_W-1:0]     o_done_job,
  output seg_res_e             o_done_res,

  // METADATA ADDRESS
  input  logic                 i_meta_we,
  input  logic [JOB_W-1:0]     i_meta_job,
  input  logic                 i_meta_en,
  input  logic [AXI_AW-1:4]    i_meta_addr,
  input  logic                 i_meta_only,
  output logic                 o_skip_full,

  // WRITER LOOKUPS
  input  logic                 i_sect_lk_valid,
  input  logic [JOB_W-1:0]     i_sect_lk_job,
  input  logic [SECT_W-1:0]    i_sect_lk_rel,
  output sect_lk_t             o_sect_lk,
  input  logic                 i_seg_lk_valid,
  input  logic [JOB_W-1:0]     i_seg_lk_job,
  input  logic [SEG_W-1:0]     i_seg_lk_idx,
  output seg_lk_t              o_seg_lk
);

  localparam int HALF_W = AXI_DW / 2;
  localparam int REM_W = SEGLEN_W + 1;
  localparam int PAST_W = 11;                        // offsets below one 1 KiB sector
  localparam int SKIP_DEPTH = 4;                       // as deep as the fetch unit's list queue
  localparam int SKIP_CNT_W = $clog2(SKIP_DEPTH + 1);
  localparam int ORDER_W = JOB_W + 1;                  // list jobs in flight, at most NUM_JOBS
  localparam int SUM_W = COUNT_W + 10;                 // job bytes, below 2^SUM_W

  // LIST STATE
  logic                        act_r;
  logic [JOB_W-1:0]            job_r;
  logic [SEGS_W-1:0]           segs_r;
  logic [COUNT_W-1:0]          count_r;
  logic                        sect_1k_r;
  logic [SEGS_W-1:0]           next_seg_r;           // list entry to take next
  logic [SUM_W-1:0]            total_r;              // length sum, low bits
  logic                        total_big_r;          // length sum at 2^SUM_W or above
  logic                        zero_len_r;
  logic                        read_err_r;
  logic                        all_in_r;
  logic                        half_r;

  // ENTRY BUFFER
  logic                        ent_valid_r;
  logic [SEG_W-1:0]            ent_seg_r;
  logic [SEGLEN_W-1:0]         ent_len_r;

  // WALKER STATE
  logic [SEG_W-1:0]            cur_seg_r;            // segment being walked
  logic [REM_W-1:0]            rem_r;                // segment end minus off_r, signed
  logic [SKIP_W-1:0]           off_r;                // next sector start, from the walked segment's base
  logic [PAST_W-1:0]           past_r;               // -rem_r, modulo the width
  logic [COUNT_W-1:0]          sect_r;               // next sector to place
  logic [COUNT_W-1:0]          left_r;               // sectors still to place
  logic                        more_r;               // left_r is not zero
  logic                        in_seg_r;             // next sector starts in the walked segment

  logic                        place;
  logic                        start_job;
  logic                        in_beat;
  logic                        real_entry;
  logic                        take_half;
  logic                        take;
  logic                        ent_pop;
  logic                        beat_done;
  logic                        walk_done;            // walk result ready
  logic                        walk_out;             // and handed on
  seg_res_e                    walk_res;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W-1:0]           entry;                // length dword bits [31:24] are ignored
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXI_AW-1:0]           entry_addr;
  logic [SEGLEN_W-1:0]         entry_len;
  logic [SKIP_W-1:0]           sect_bytes;
  logic [SUM_W:0]              total_add;
  logic [SUM_W-1:0]            job_bytes;
  logic [REM_W-1:0]            rem_load;

  // METADATA-ONLY JOBS
  logic                        skip_push;
  logic                        skip_pop;
  logic                        skip_empty;
  logic [JOB_W-1:0]            skip_job;
  logic [ORDER_W-1:0]          skip_after;           // list jobs admitted before the head
  logic [SKIP_CNT_W-1:0]       skip_count;
  logic [ORDER_W-1:0]          lists_in_r;           // list jobs admitted
  logic [ORDER_W-1:0]          lists_out_r;          // list results handed on

  // TABLE PORTS
  logic                        seg_we_r;
  logic [SEG_IDX_W-1:0]        seg_waddr_r;
  seg_word_t                   seg_wdata_r;
  seg_word_t                   seg_rdata;
  logic                        sect_we_r;
  logic [SECT_IDX_W-1:0]       sect_waddr_r;
  sect_word_t                  sect_wdata_r;
  sect_word_t                  sect_rdata;
  meta_word_t                  meta_wdata;
  meta_word_t                  meta_rdata;
  logic                        lk_valid_r;
  logic [JOB_W-1:0]            lk_job_r;
  logic [SECT_W-1:0]           lk_rel_r;
  logic [SECT_W-1:0]           read_rel_r;           // sector of the table read in flight
  logic [SECT_W:0]             meta_low;

  // ENTRY SELECTION
  assign entry = half_r ? i_sbeat_data[AXI_DW-1:HALF_W] : i_sbeat_data[HALF_W-1:0];
  assign entry_addr = entry[AXI_AW-1:0];
  assign entry_len = entry[32+:SEGLEN_W];
  assign sect_bytes = sect_1k_r ? SKIP_W'(1024) : SKIP_W'(512);
  assign job_bytes = sect_1k_r ? {count_r, 10'd0} : SUM_W'({count_r, 9'd0});

  // HANDSHAKES
  // Entries go through a one-entry buffer, so the beat handshake and the
  // sector walk depend only on registers. The walker places one sector start
  // a cycle and takes the buffered entry once no further start falls in the
  // walked segment.
  assign place = act_r && more_r && in_seg_r;
  assign start_job = !act_r && i_sbeat_valid;
  assign in_beat = act_r && !all_in_r && i_sbeat_valid;
  assign real_entry = (next_seg_r < segs_r) && !read_err_r && !i_sbeat_err;
  assign ent_pop = ent_valid_r && !place;
  assign take_half = in_beat && (!real_entry || !ent_valid_r || !place);
  assign take = take_half && real_entry;
  assign beat_done = take_half && (half_r || i_sbeat_err);
  assign walk_done = act_r && all_in_r && (read_err_r || (!ent_valid_r && !place));
  assign o_sbeat_ready = beat_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
      all_in_r <= 1'b0;
      ent_valid_r <= 1'b0;
    end else begin
      if (start_job) begin
        act_r <= 1'b1;
        all_in_r <= 1'b0;
        ent_valid_r <= 1'b0;
      end
      if (beat_done && i_sbeat_last && i_sbeat_tag.last) all_in_r <= 1'b1;
      if (ent_pop) ent_valid_r <= 1'b0;
      if (take) ent_valid_r <= 1'b1;
      if (walk_out) begin
        act_r <= 1'b0;
        ent_valid_r <= 1'b0;
      end
    end
  end

  // LIST ENTRIES
  // While the walker is idle, its registers follow the tag of the next list
  // beat, so a start needs no enable and the beat's valid stays off them.
  // The length sum and the zero-length flag take each entry as it leaves
  // the buffer, so the beat handshake stays off the adder. Every entry leaves
  // the buffer before the walk ends, unless a read error ends it. The sum is
  // only compared with the job's bytes, so it keeps SUM_W bits and a sticky
  // flag for anything above, which keeps the adder behind the pop short.
  assign total_add = {1'b0, total_r} + {1'b0, ent_len_r[SUM_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!act_r) begin
      job_r <= i_sbeat_tag.job;
      segs_r <= i_sbeat_tag.segs;
      count_r <= i_sbeat_tag.count;
      sect_1k_r <= i_sbeat_tag.sect_1k;
      next_seg_r <= '0;
      total_r <= '0;
      total_big_r <= 1'b0;
      zero_len_r <= 1'b0;
      read_err_r <= 1'b0;
      half_r <= i_sbeat_tag.skip_lo;
    end else begin
      if (take) begin
        next_seg_r <= next_seg_r + SEGS_W'(1);
        ent_seg_r <= next_seg_r[SEG_W-1:0];
        ent_len_r <= entry_len;
      end
      if (ent_pop) begin
        total_r <= total_add[SUM_W-1:0];
        if (total_add[SUM_W] || (ent_len_r[SEGLEN_W-1:SUM_W] != '0)) total_big_r <= 1'b1;
        if (ent_len_r == '0) zero_len_r <= 1'b1;
      end
      if (beat_done) begin
        half_r <= 1'b0;
        if (i_sbeat_err) read_err_r <= 1'b1;
      end else if (take_half) begin
        half_r <= 1'b1;
      end
    end
  end

  // SECTOR WALK
  // The offset past the walked segment's end is -rem_r, below one sector
  // whenever an entry is taken. past_r follows it in the low bits, so the
  // next segment is tested with a compare against its length instead of
  // the sign and zero test of a sum.
  assign rem_load = rem_r + REM_W'(ent_len_r);

  always_ff @(posedge i_clk) begin
    if (!act_r) begin
      cur_seg_r <= '0;
      rem_r <= '0;
      past_r <= '0;
      off_r <= '0;
      sect_r <= '0;
      left_r <= i_sbeat_tag.count;
      more_r <= (i_sbeat_tag.count != '0);
      in_seg_r <= 1'b0;
    end else if (place) begin
      sect_r <= sect_r + COUNT_W'(1);
      left_r <= left_r - COUNT_W'(1);
      more_r <= (left_r != COUNT_W'(1));
      off_r <= off_r + sect_bytes;
      rem_r <= rem_r - REM_W'(sect_bytes);
      past_r <= past_r + PAST_W'(sect_bytes);
      in_seg_r <= (rem_r > REM_W'(sect_bytes));
    end else if (ent_pop) begin
      cur_seg_r <= ent_seg_r;
      if (more_r) begin
        rem_r <= rem_load;
        past_r <= past_r - PAST_W'(ent_len_r);
        off_r <= SKIP_W'(past_r);
        in_seg_r <= (ent_len_r > SEGLEN_W'(past_r));
      end
    end
  end

  // RESULTS
  // Results leave in admission order. A metadata-only job reads no list and
  // reports a clean one. It is queued with the count of list jobs admitted
  // before it and leaves once as many list results have left, ahead of a walk
  // that ends in that cycle. The walk then holds its end, whose result no
  // longer changes. The counts wrap, and they never differ by more than
  // NUM_JOBS because every list job holds a table entry until its result.
  assign skip_push = i_meta_we && i_meta_only;
  assign skip_pop = !skip_empty && (skip_after == lists_out_r);
  assign walk_out = walk_done && !skip_pop;
  assign o_skip_full = (32'(skip_count) + 32'(skip_push)) >= SKIP_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lists_in_r <= '0;
      lists_out_r <= '0;
    end else begin
      if (i_meta_we && !i_meta_only) lists_in_r <= lists_in_r + ORDER_W'(1);
      if (walk_out) lists_out_r <= lists_out_r + ORDER_W'(1);
    end
  end

  ilc_fifo #(
    .WIDTH (ORDER_W + JOB_W),
    .DEPTH (SKIP_DEPTH)
  ) u_skipq (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (skip_push),
    .i_data  ({lists_in_r, i_meta_job}),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_full  (),
    /* verilator lint_on PINCONNECTEMPTY */
    .i_pop   (skip_pop),
    .o_data  ({skip_after, skip_job}),
    .o_empty (skip_empty),
    .o_count (skip_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_done_valid <= 1'b0;
    else o_done_valid <= walk_out || skip_pop;
  end

  always_comb begin
    if (read_err_r) walk_res = SR_AXI;
    else if (zero_len_r || (!total_big_r && (total_r < job_bytes))) walk_res = SR_DESC;
    else walk_res = SR_OK;
  end

  always_ff @(posedge i_clk) begin
    if (skip_pop) begin
      o_done_job <= skip_job;
      o_done_res <= SR_OK;
    end else if (walk_done) begin
      o_done_job <= job_r;
      o_done_res <= walk_res;
    end
  end

  // TABLE WRITES
  // Both table writes are registered, which keeps the list beats and the
  // walk off the wide RAM data fan-out. Lookups come only after the job's
  // result, two cycles behind its last write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_we_r <= 1'b0;
      sect_we_r <= 1'b0;
    end else begin
      seg_we_r <= take;
      sect_we_r <= place;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      seg_waddr_r <= {job_r, next_seg_r[SEG_W-1:0]};
      seg_wdata_r <= '{addr: entry_addr, len: entry_len, last: (next_seg_r == segs_r - SEGS_W'(1))};
    end
    if (place) begin
      sect_waddr_r <= {job_r, sect_r[SECT_W-1:0]};
      sect_wdata_r <= '{seg: cur_seg_r, skip: off_r};
    end
  end

  // SEGMENT TABLE
  ilc_ram_1r1w #(
    .WIDTH ($bits(seg_word_t)),
    .DEPTH (NUM_JOBS * MAX_SEGS)
  ) u_seg_ram (
    .i_clk   (i_clk),
    .i_we    (seg_we_r),
    .i_waddr (seg_waddr_r),
    .i_wdata (seg_wdata_r),
    .i_re    (i_seg_lk_valid),
    .i_raddr ({i_seg_lk_job, i_seg_lk_idx}),
    .o_rdata (seg_rdata)
  );

  assign o_seg_lk = '{addr: seg_rdata.addr, len: seg_rdata.len, last: seg_rdata.last};

  // SECTOR LOOKUP REQUEST
  // The writer's sector lookup is registered here, beside the tables, and
  // read a cycle later, because the job number's fan-out into the metadata
  // read mux did not fit in the cycle from the writer's register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lk_valid_r <= 1'b0;
    else lk_valid_r <= i_sect_lk_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_sect_lk_valid) begin
      lk_job_r <= i_sect_lk_job;
      lk_rel_r <= i_sect_lk_rel;
    end
    if (lk_valid_r) read_rel_r <= lk_rel_r;
  end

  // SECTOR TABLE
  ilc_ram_1r1w #(
    .WIDTH ($bits(sect_word_t)),
    .DEPTH (NUM_JOBS * MAX_SECTORS)
  ) u_sect_ram (
    .i_clk   (i_clk),
    .i_we    (sect_we_r),
    .i_waddr (sect_waddr_r),
    .i_wdata (sect_wdata_r),
    .i_re    (lk_valid_r),
    .i_raddr ({lk_job_r, lk_rel_r}),
    .o_rdata (sect_rdata)
  );

  // METADATA ADDRESSES
  assign meta_wdata = '{
    meta_en: i_meta_en,
    meta_addr: i_meta_addr,
    meta_hi_inc: i_meta_addr[AXI_AW-1:9] + 23'd1
  };

  ilc_ram_1r1w #(
    .WIDTH ($bits(meta_word_t)),
    .DEPTH (NUM_JOBS)
  ) u_meta_ram (
    .i_clk   (i_clk),
    .i_we    (i_meta_we),
    .i_waddr (i_meta_job),
    .i_wdata (meta_wdata),
    .i_re    (lk_valid_r),
    .i_raddr (lk_job_r),
    .o_rdata (meta_rdata)
  );

  // Sector i's metadata goes to META_ADDR + 16 i.
  assign meta_low = {1'b0, meta_rdata.meta_addr[SECT_W-1:0]} + {1'b0, read_rel_r};
  assign o_sect_lk = '{
    seg: sect_rdata.seg,
    seg_skip: SEGLEN_W'(sect_rdata.skip),
    meta_en: meta_rdata.meta_en,
    meta_addr: {meta_low[SECT_W] ? meta_rdata.meta_hi_inc : meta_rdata.meta_addr[AXI_AW-5:SECT_W],
                meta_low[SECT_W-1:0], 4'd0}
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_beat: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_job |-> i_sbeat_tag.first)
    else $error("ilc_jobq_seg: list beat without a list start");
  a_same_job: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_beat |-> (i_sbeat_tag.job == job_r))
    else $error("ilc_jobq_seg: beats of two lists mixed");
  a_sectors_placed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_done && !read_err_r && !zero_len_r && (total_big_r || (total_r >= job_bytes)) |-> (sect_r == count_r))
    else $error("ilc_jobq_seg: list long enough but a sector was not placed");
  a_place_in_segment: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place |-> !rem_r[REM_W-1] && (rem_r != '0))
    else $error("ilc_jobq_seg: sector placed past the end of its segment");
  a_past_end: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ent_pop && more_r |-> (REM_W'(0) - rem_r) == REM_W'(past_r) && (SKIP_W'(past_r) < sect_bytes))
    else $error("ilc_jobq_seg: offset past the segment end lost");
  a_entries_in: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_done && !read_err_r |-> (next_seg_r == segs_r))
    else $error("ilc_jobq_seg: list ended with entries missing");
  a_walk_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_done && !walk_out |=> walk_done && $stable(job_r) && $stable(walk_res))
    else $error("ilc_jobq_seg: held walk end changed");
  a_lists_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lists_in_r - lists_out_r) <= ORDER_W'(NUM_JOBS))
    else $error("ilc_jobq_seg: more list jobs in flight than table entries");
  a_skip_not_passed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !skip_empty |-> (skip_after - lists_out_r) <= (lists_in_r - lists_out_r))
    else $error("ilc_jobq_seg: list results passed a waiting metadata-only job");

  // Admission order of each job, against which the results are checked.
  int unsigned adm_seq [NUM_JOBS];
  int unsigned adm_next;
  int unsigned done_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_next <= 0;
      done_next <= 0;
    end else begin
      if (i_meta_we) begin
        adm_seq[i_meta_job] <= adm_next;
        adm_next <= adm_next + 1;
      end
      if (o_done_valid) done_next <= done_next + 1;
    end
  end

  a_done_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> (adm_seq[o_done_job] == done_next) && (done_next < adm_next))
    else $error("ilc_jobq_seg: result of job %0d left out of admission order", o_done_job);
`endif

endmodule
