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

  // WALKER STATE
  logic                        act_r;
  logic [JOB_W-1:0]            job_r;
  logic [SEGS_W-1:0]           segs_r;
  logic [COUNT_W-1:0]          count_r;
  logic                        sect_1k_r;
  logic [SEGS_W-1:0]           next_seg_r;           // list entry to load next
  logic [SEG_W-1:0]            cur_seg_r;            // segment being walked
  logic [SEGLEN_W-1:0]         len_r;
  logic [SKIP_W-1:0]           off_r;                // next sector start, from the walked segment's base
  logic [COUNT_W-1:0]          sect_r;               // next sector to place
  logic [TOTAL_W-1:0]          total_r;
  logic                        zero_len_r;
  logic                        read_err_r;
  logic                        all_in_r;
  logic                        half_r;

  logic                        place;
  logic                        start_job;
  logic                        in_beat;
  logic                        real_entry;
  logic                        take_half;
  logic                        load;
  logic                        beat_done;
  logic                        walk_done;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W-1:0]           entry;                // length dword bits [31:24] are ignored
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXI_AW-1:0]           entry_addr;
  logic [SEGLEN_W-1:0]         entry_len;
  logic [SKIP_W-1:0]           sect_bytes;
  logic [TOTAL_W-1:0]          job_bytes;

  // TABLE PORTS
  logic                        seg_we;
  logic [SEG_IDX_W-1:0]        seg_waddr;
  seg_word_t                   seg_wdata;
  seg_word_t                   seg_rdata;
  logic                        sect_we;
  logic [SECT_IDX_W-1:0]       sect_waddr;
  sect_word_t                  sect_wdata;
  sect_word_t                  sect_rdata;
  meta_word_t                  meta_wdata;
  meta_word_t                  meta_rdata;
  logic [SECT_W-1:0]           lk_rel_r;
  logic [SECT_W:0]             meta_low;

  // ENTRY SELECTION
  assign entry = half_r ? i_sbeat_data[AXI_DW-1:HALF_W] : i_sbeat_data[HALF_W-1:0];
  assign entry_addr = entry[AXI_AW-1:0];
  assign entry_len = entry[32+:SEGLEN_W];
  assign sect_bytes = sect_1k_r ? SKIP_W'(1024) : SKIP_W'(512);
  assign job_bytes = sect_1k_r ? TOTAL_W'({count_r, 10'd0}) : TOTAL_W'({count_r, 9'd0});

  // A loaded segment is walked one sector start a cycle. The next entry is
  // loaded only once no further sector starts in the current one.
  assign place = act_r && (sect_r < count_r) && (SEGLEN_W'(off_r) < len_r);
  assign start_job = !act_r && i_sbeat_valid;
  assign in_beat = act_r && !all_in_r && i_sbeat_valid;
  assign real_entry = (next_seg_r < segs_r) && !read_err_r && !i_sbeat_err;
  assign take_half = in_beat && (!real_entry || !place);
  assign load = take_half && real_entry;
  assign beat_done = take_half && (half_r || i_sbeat_err);
  assign walk_done = act_r && all_in_r && (!place || read_err_r);
  assign o_sbeat_ready = beat_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
      all_in_r <= 1'b0;
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= walk_done;
      if (start_job) begin
        act_r <= 1'b1;
        all_in_r <= 1'b0;
      end
      if (beat_done && i_sbeat_last && i_sbeat_tag.last) all_in_r <= 1'b1;
      if (walk_done) act_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_job) begin
      job_r <= i_sbeat_tag.job;
      segs_r <= i_sbeat_tag.segs;
      count_r <= i_sbeat_tag.count;
      sect_1k_r <= i_sbeat_tag.sect_1k;
      next_seg_r <= '0;
      cur_seg_r <= '0;
      len_r <= '0;
      off_r <= '0;
      sect_r <= '0;
      total_r <= '0;
      zero_len_r <= 1'b0;
      read_err_r <= 1'b0;
      half_r <= i_sbeat_tag.skip_lo;
    end else begin
      if (place) begin
        sect_r <= sect_r + COUNT_W'(1);
        off_r <= off_r + sect_bytes;
      end
      if (load) begin
        next_seg_r <= next_seg_r + SEGS_W'(1);
        cur_seg_r <= SEG_W'(next_seg_r);
        len_r <= entry_len;
        total_r <= total_r + TOTAL_W'(entry_len);
        if (entry_len == '0) zero_len_r <= 1'b1;
        // Only read while sectors are left, when off_r >= len_r holds.
        if (sect_r < count_r) off_r <= off_r - len_r[SKIP_W-1:0];
      end
      if (beat_done) begin
        half_r <= 1'b0;
        if (i_sbeat_err) read_err_r <= 1'b1;
      end else if (take_half) begin
        half_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_done) begin
      o_done_job <= job_r;
      if (read_err_r) o_done_res <= SR_AXI;
      else if (zero_len_r || (total_r < job_bytes)) o_done_res <= SR_DESC;
      else o_done_res <= SR_OK;
    end
  end

  // SEGMENT TABLE
  assign seg_we = load;
  assign seg_waddr = {job_r, next_seg_r[SEG_W-1:0]};
  assign seg_wdata = '{addr: entry_addr, len: entry_len, last: (next_seg_r == segs_r - SEGS_W'(1))};

  ilc_ram_1r1w #(
    .WIDTH ($bits(seg_word_t)),
    .DEPTH (NUM_JOBS * MAX_SEGS)
  ) u_seg_ram (
    .i_clk   (i_clk),
    .i_we    (seg_we),
    .i_waddr (seg_waddr),
    .i_wdata (seg_wdata),
    .i_re    (i_seg_lk_valid),
    .i_raddr ({i_seg_lk_job, i_seg_lk_idx}),
    .o_rdata (seg_rdata)
  );

  assign o_seg_lk = '{addr: seg_rdata.addr, len: seg_rdata.len, last: seg_rdata.last};

  // SECTOR TABLE
  assign sect_we = place;
  assign sect_waddr = {job_r, sect_r[SECT_W-1:0]};
  assign sect_wdata = '{seg: cur_seg_r, skip: off_r};

  ilc_ram_1r1w #(
    .WIDTH ($bits(sect_word_t)),
    .DEPTH (NUM_JOBS * MAX_SECTORS)
  ) u_sect_ram (
    .i_clk   (i_clk),
    .i_we    (sect_we),
    .i_waddr (sect_waddr),
    .i_wdata (sect_wdata),
    .i_re    (i_sect_lk_valid),
    .i_raddr ({i_sect_lk_job, i_sect_lk_rel}),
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
    .i_re    (i_sect_lk_valid),
    .i_raddr (i_sect_lk_job),
    .o_rdata (meta_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (i_sect_lk_valid) lk_rel_r <= i_sect_lk_rel;
  end

  // Sector i's metadata goes to META_ADDR + 16 i.
  assign meta_low = {1'b0, meta_rdata.meta_addr[SECT_W-1:0]} + {1'b0, lk_rel_r};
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
    walk_done && !read_err_r && !zero_len_r && (total_r >= job_bytes) |-> (sect_r == count_r))
    else $error("ilc_jobq_seg: list long enough but a sector was not placed");
  a_entries_in: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_done && !read_err_r |-> (next_seg_r == segs_r))
    else $error("ilc_jobq_seg: list ended with entries missing");
`endif

endmodule
