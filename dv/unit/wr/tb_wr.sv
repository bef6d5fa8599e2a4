// Unit testbench of the AXI writer.
module tb_wr;

  import ilc_pkg::*;

  localparam logic [31:0] SCR_TAPS = 32'h0040_0007;
  localparam int KEY_META = 1 << 20;
  localparam int KEY_CPL = 1 << 21;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT PORTS
  logic                 awvalid;
  logic                 awready;
  logic [AXI_AW-1:0]    awaddr;
  logic [7:0]           awlen;
  logic                 wvalid;
  logic                 wready;
  logic [AXI_DW-1:0]    wdata;
  logic [AXI_SW-1:0]    wstrb;
  logic                 wlast;
  logic                 bvalid;
  logic                 bready;
  logic [1:0]           bresp;
  logic [NUM_CHAN-1:0]  pass_valid;
  logic [SLOT_W-1:0]    pass_slot [NUM_CHAN];
  logic                 rec_valid;
  logic                 rec_ready;
  rec_t                 rec;
  sect_ctx_t            slot_ctx [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] discard;
  logic                 rd_valid;
  logic                 rd_ready;
  word_req_t            rd_req;
  logic                 rd_rvalid;
  logic [AXI_DW-1:0]    rd_rdata;
  logic                 mread_valid;
  logic [SLOT_W-1:0]    mread_slot;
  logic                 mread_rvalid;
  meta_t                mread_data;
  logic                 sect_lk_valid;
  logic [JOB_W-1:0]     sect_lk_job;
  logic [SECT_W-1:0]    sect_lk_rel;
  sect_lk_t             sect_lk;
  logic                 seg_lk_valid;
  logic [JOB_W-1:0]     seg_lk_job;
  logic [SEG_W-1:0]     seg_lk_idx;
  seg_lk_t              seg_lk;
  logic                 wdone_valid;
  logic                 wdone_ready;
  sect_end_t            wdone;
  logic                 free_valid;
  logic [SLOT_W-1:0]    free_slot;
  logic                 cpl_valid;
  logic                 cpl_ready;
  cpl_req_t             cpl;
  logic                 cpl_done_valid;
  cpl_done_t            cpl_done;

  ilc_wr u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .o_m_awvalid      (awvalid),
    .i_m_awready      (awready),
    .o_m_awaddr       (awaddr),
    .o_m_awlen        (awlen),
    .o_m_wvalid       (wvalid),
    .i_m_wready       (wready),
    .o_m_wdata        (wdata),
    .o_m_wstrb        (wstrb),
    .o_m_wlast        (wlast),
    .i_m_bvalid       (bvalid),
    .o_m_bready       (bready),
    .i_m_bresp        (bresp),
    .i_pass_valid     (pass_valid),
    .i_pass_slot      (pass_slot),
    .i_rec_valid      (rec_valid),
    .o_rec_ready      (rec_ready),
    .i_rec            (rec),
    .i_slot_ctx       (slot_ctx),
    .i_discard        (discard),
    .o_rd_valid       (rd_valid),
    .i_rd_ready       (rd_ready),
    .o_rd_req         (rd_req),
    .i_rd_rvalid      (rd_rvalid),
    .i_rd_rdata       (rd_rdata),
    .o_mread_valid    (mread_valid),
    .o_mread_slot     (mread_slot),
    .i_mread_rvalid   (mread_rvalid),
    .i_mread_data     (mread_data),
    .o_sect_lk_valid  (sect_lk_valid),
    .o_sect_lk_job    (sect_lk_job),
    .o_sect_lk_rel    (sect_lk_rel),
    .i_sect_lk        (sect_lk),
    .o_seg_lk_valid   (seg_lk_valid),
    .o_seg_lk_job     (seg_lk_job),
    .o_seg_lk_idx     (seg_lk_idx),
    .i_seg_lk         (seg_lk),
    .o_wdone_valid    (wdone_valid),
    .i_wdone_ready    (wdone_ready),
    .o_wdone          (wdone),
    .o_free_valid     (free_valid),
    .o_free_slot      (free_slot),
    .i_cpl_valid      (cpl_valid),
    .o_cpl_ready      (cpl_ready),
    .i_cpl            (cpl),
    .o_cpl_done_valid (cpl_done_valid),
    .o_cpl_done       (cpl_done)
  );

  // KNOBS
  int  seed;
  string test;
  int  p_awready = 80;
  int  p_wready = 80;
  int  p_rdready = 80;
  int  p_wdone_ready = 80;
  int  p_err = 0;
  int  p_meta = 0;  // jobs that are metadata-only
  int  b_lat_min = 1;
  int  b_lat_max = 12;
  int  hold_b = 0;  // hold responses until this many bursts are waiting
  int  errors = 0;
  bit  verbose = 1'b0;
  longint cycle = 0;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // SCRAMBLER REFERENCE, ONE STEP PER DATA BIT
  function automatic logic [31:0] seed_of(logic [23:0] row, logic [4:0] sector);
    logic [31:0] s;
    s = {row, 3'b000, sector} ^ 32'h9E37_79B9;
    return (s == 0) ? 32'd1 : s;
  endfunction

  // JOB TABLE MODEL
  int          job_count [NUM_JOBS];
  bit          job_1k [NUM_JOBS];
  int          job_first [NUM_JOBS];
  logic [23:0] job_row [NUM_JOBS];
  int          job_queue [NUM_JOBS];
  int          job_nseg [NUM_JOBS];
  logic [31:0] job_seg_addr [NUM_JOBS][MAX_SEGS];
  int          job_seg_len [NUM_JOBS][MAX_SEGS];
  bit          job_meta_en [NUM_JOBS];
  logic [31:0] job_meta_addr [NUM_JOBS];
  bit          job_meta_only [NUM_JOBS];
  int          job_live [NUM_JOBS];

  function automatic int sect_bytes(int job);
    return job_1k[job] ? 1024 : 512;
  endfunction

  // The job manager answers a sector lookup two cycles after the request,
  // and the answer is unknown in the cycle between.
  logic              lk_valid_q = 1'b0;
  logic [JOB_W-1:0]  lk_job_q;
  logic [SECT_W-1:0] lk_rel_q;

  always @(posedge clk) begin
    lk_valid_q <= sect_lk_valid && rst_n;
    if (sect_lk_valid) begin
      lk_job_q <= sect_lk_job;
      lk_rel_q <= sect_lk_rel;
      sect_lk <= 'x;
    end
    if (lk_valid_q) begin
      int off;
      int cum;
      int j;
      j = int'(lk_job_q);
      off = int'(lk_rel_q) * sect_bytes(j);
      cum = 0;
      sect_lk.seg <= 'x;
      for (int i = 0; i < job_nseg[j]; i++) begin
        if (off >= cum && off < cum + job_seg_len[j][i]) begin
          sect_lk.seg <= SEG_W'(i);
          sect_lk.seg_skip <= SEGLEN_W'(off - cum);
        end
        cum += job_seg_len[j][i];
      end
      sect_lk.meta_en <= job_meta_en[j];
      sect_lk.meta_addr <= job_meta_addr[j] + 32'(16 * int'(lk_rel_q));
    end
    if (seg_lk_valid && job_meta_only[seg_lk_job]) begin
      $error("segment lookup for metadata-only job %0d", seg_lk_job);
      errors++;
    end
    if (seg_lk_valid) begin
      seg_lk.addr <= job_seg_addr[seg_lk_job][seg_lk_idx];
      seg_lk.len <= SEGLEN_W'(job_seg_len[seg_lk_job][seg_lk_idx]);
      seg_lk.last <= (int'(seg_lk_idx) == job_nseg[seg_lk_job] - 1);
    end
  end

  // BUFFER MODEL
  logic [AXI_DW-1:0] slot_mem [NUM_SLOTS][SLOT_WORDS];
  meta_t             slot_meta [NUM_SLOTS];
  logic              rpipe_v [2];
  logic [AXI_DW-1:0] rpipe_d [2];
  logic              mpipe_v [2];
  meta_t             mpipe_d [2];

  always @(posedge clk) begin
    if (!rst_n) begin
      rpipe_v[0] <= 1'b0;
      rpipe_v[1] <= 1'b0;
      mpipe_v[0] <= 1'b0;
      mpipe_v[1] <= 1'b0;
      rd_ready <= 1'b0;
    end else begin
      rpipe_v[0] <= rd_valid && rd_ready;
      rpipe_d[0] <= slot_mem[rd_req.slot][rd_req.word];
      rpipe_v[1] <= rpipe_v[0];
      rpipe_d[1] <= rpipe_d[0];
      mpipe_v[0] <= mread_valid;
      mpipe_d[0] <= slot_meta[mread_slot];
      mpipe_v[1] <= mpipe_v[0];
      mpipe_d[1] <= mpipe_d[0];
      rd_ready <= chance(p_rdready);
      if (rd_valid && rd_ready && rd_req.we) begin
        $error("writer wrote the buffer");
        errors++;
      end
      if (rd_valid && rd_ready && slot_ctx[rd_req.slot].mode.kind == KIND_META) begin
        $error("slot %0d of a metadata-only sector read", rd_req.slot);
        errors++;
      end
    end
  end

  assign rd_rvalid = rpipe_v[1];
  assign rd_rdata = rpipe_v[1] ? rpipe_d[1] : 'x;
  assign mread_rvalid = mpipe_v[1];
  assign mread_data = mpipe_v[1] ? mpipe_d[1] : 'x;

  // EXPECTED HOST MEMORY
  logic [7:0] host_mem [logic [31:0]];
  int         host_cnt [logic [31:0]];
  logic [7:0] exp_mem [logic [31:0]];
  int         exp_cnt [logic [31:0]];
  int         owner [logic [31:0]];

  // Sectors in flight, by key job * 64 + rel.
  bit          sec_live [int];
  bit          sec_disc [int];
  bit          sec_err [int];
  bit          sec_dbl [int];
  bit          sec_recov [int];
  bit          sec_rebuilt [int];
  int          sec_bits [int];
  bit          sec_freed [int];
  int          slot_key [NUM_SLOTS];
  bit          slot_busy [NUM_SLOTS];
  int          chan_live [NUM_CHAN];
  int          slot_chan [NUM_SLOTS];
  int          sectors_issued = 0;
  int          sectors_done = 0;
  int          ends_by_status [16];
  int          cpl_issued = 0;
  int          cpl_done_n = 0;

  // Completion requests and their expected done pulses.
  cpl_req_t    cpl_q [$];
  bit          cpl_err [int];
  int          cpl_queue_of [int];
  int          cpl_expect [$];

  task automatic expect_byte(logic [31:0] addr, logic [7:0] value, int key);
    exp_mem[addr] = value;
    owner[addr] = key;
    if (exp_cnt.exists(addr)) begin
      exp_cnt[addr] = exp_cnt[addr] + 1;
    end else begin
      exp_cnt[addr] = 1;
    end
  endtask

  // AXI SLAVE
  typedef struct {
    logic [31:0] addr;
    int          len;
  } aw_t;

  typedef struct {
    longint      due;
    logic [1:0]  resp;
    int          key;
  } b_t;

  aw_t  aw_q [$];
  b_t   b_q [$];
  int   wbeat = 0;
  int   burst_key = -1;
  int   outstanding = 0;
  longint last_aw = 0;
  bit   releasing = 1'b0;
  int   max_outstanding = 0;
  longint w_beats = 0;
  longint w_first = 0;
  longint w_last_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      // W first, so an AW in this cycle does not cover a beat of this cycle.
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          $error("W beat before its AW");
          errors++;
        end else begin
          aw_t aw;
          logic [31:0] base;
          aw = aw_q[0];
          base = (aw.addr & ~32'hF) + 32'(16 * wbeat);
          if (w_beats == 0) w_first = cycle;
          w_beats++;
          w_last_cycle = cycle;
          for (int k = 0; k < AXI_SW; k++) begin
            if (wstrb[k]) begin
              logic [31:0] a;
              a = base + 32'(k);
              if (wbeat == 0 && k < int'(aw.addr[3:0])) begin
                $error("strobe below the AW address 0x%08h", aw.addr);
                errors++;
              end
              if (!exp_mem.exists(a)) begin
                $error("write to 0x%08h, which no sector or entry owns", a);
                errors++;
              end else if (burst_key < 0) begin
                burst_key = owner[a];
              end
              host_mem[a] = wdata[8*k+:8];
              host_cnt[a] = host_cnt.exists(a) ? host_cnt[a] + 1 : 1;
            end
          end
          if (wlast != (wbeat == aw.len)) begin
            $error("WLAST %0b on beat %0d of a %0d-beat burst", wlast, wbeat, aw.len + 1);
            errors++;
          end
          if (wbeat == aw.len) begin
            b_t b;
            void'(aw_q.pop_front());
            b.due = cycle + longint'(rand_range(b_lat_min, b_lat_max));
            b.resp = 2'b00;
            if (chance(p_err)) b.resp = chance(50) ? 2'b10 : 2'b11;
            b.key = burst_key;
            b_q.push_back(b);
            wbeat = 0;
            burst_key = -1;
          end else begin
            wbeat++;
          end
        end
      end

      if (awvalid && awready) begin
        aw_t aw;
        aw.addr = awaddr;
        aw.len = int'(awlen);
        aw_q.push_back(aw);
        outstanding++;
        last_aw = cycle;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if ((awaddr & 32'hFFFF_F000) != (((awaddr & ~32'hF) + 32'(16 * awlen) + 32'hF) & 32'hFFFF_F000)) begin
          $error("burst at 0x%08h of %0d beats crosses 4 KiB", awaddr, awlen + 1);
          errors++;
        end
        if (awlen > 15) begin
          $error("burst of %0d beats", awlen + 1);
          errors++;
        end
      end

      // B in order, each after its latency. A held window is released once
      // it is full, or when no AW has come for a while.
      if (hold_b != 0 && (outstanding >= hold_b || cycle - last_aw > 300)) releasing = 1'b1;
      if (bvalid && bready) begin
        b_t b;
        b = b_q.pop_front();
        outstanding--;
        if (b.resp[1]) begin
          if (b.key >= KEY_CPL) begin
            cpl_err[b.key - KEY_CPL] = 1'b1;
          end else if (b.key >= 0) begin
            sec_err[b.key % KEY_META] = 1'b1;
          end
        end
        if (b.key >= KEY_CPL) cpl_expect.push_back(b.key - KEY_CPL);
      end
      if (!bvalid || bready) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && (hold_b == 0 || releasing)) begin
          bvalid <= 1'b1;
          bresp <= b_q[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
      if (b_q.size() == 0 && !(bvalid && !bready)) releasing = 1'b0;

      awready <= chance(p_awready);
      wready <= chance(p_wready);
    end
  end

  always @(posedge clk) begin
    if (outstanding > 16) begin
      $error("%0d bursts outstanding", outstanding);
      errors++;
    end
  end

  // SECTOR ENDS, FREES AND COMPLETIONS
  always @(posedge clk) begin
    if (!rst_n) begin
      wdone_ready <= 1'b0;
    end else begin
      wdone_ready <= chance(p_wdone_ready);
      if (free_valid) begin
        if (!slot_busy[free_slot]) begin
          $error("free of slot %0d, which is not in flight", free_slot);
          errors++;
        end
        slot_busy[free_slot] = 1'b0;
        sec_freed[slot_key[free_slot]] = 1'b1;
        chan_live[slot_chan[free_slot]]--;
        discard[free_slot] = 1'b0;
      end
      if (wdone_valid && wdone_ready) begin
        int key;
        status_e st;
        key = int'(wdone.job) * 64 + int'(wdone.rel);
        if (!sec_live.exists(key) || !sec_live[key]) begin
          $error("sector end for job %0d rel %0d, which is not in flight", wdone.job, wdone.rel);
          errors++;
        end else begin
          st = sec_disc[key] ? ST_ABORTED : (sec_err[key] ? ST_AXI_ERROR : ST_OK);
          if (wdone.status != st) begin
            $error("job %0d rel %0d ended %0d, expected %0d", wdone.job, wdone.rel, wdone.status, st);
            errors++;
          end
          if (!sec_disc[key] && wdone.meta_dbl != sec_dbl[key]) begin
            $error("job %0d rel %0d meta_dbl %0b", wdone.job, wdone.rel, wdone.meta_dbl);
            errors++;
          end
          if (wdone.recovered != sec_recov[key] || wdone.rebuilt != sec_rebuilt[key]
              || int'(wdone.bits) != sec_bits[key]) begin
            $error("job %0d rel %0d recovered %0b rebuilt %0b bits %0d", wdone.job, wdone.rel, wdone.recovered,
                   wdone.rebuilt, wdone.bits);
            errors++;
          end
          if (!sec_freed[key]) begin
            $error("sector end of job %0d rel %0d before its slot was freed", wdone.job, wdone.rel);
            errors++;
          end
          sec_live[key] = 1'b0;
          ends_by_status[int'(wdone.status)]++;
          job_live[wdone.job]--;
          sectors_done++;
        end
      end
      if (cpl_done_valid) begin
        int id;
        if (cpl_expect.size() == 0) begin
          $error("completion done with no completion response");
          errors++;
        end else begin
          id = cpl_expect.pop_front();
          if (int'(cpl_done.queue) != cpl_queue_of[id] || cpl_done.err != cpl_err[id]) begin
            $error("completion %0d done queue %0d err %0b", id, cpl_done.queue, cpl_done.err);
            errors++;
          end
          cpl_done_n++;
        end
      end
    end
  end

  // COMPLETION AND RECOVERED-LIST DRIVERS
  rec_t rec_q [$];

  logic [SLOT_W-1:0] pass_q [NUM_CHAN][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
      rec_valid <= 1'b0;
      pass_valid <= '0;
    end else begin
      if (cpl_valid && cpl_ready) void'(cpl_q.pop_front());
      if (rec_valid && rec_ready) void'(rec_q.pop_front());
      cpl_valid <= (cpl_q.size() > 0);
      if (cpl_q.size() > 0) cpl <= cpl_q[0];
      rec_valid <= (rec_q.size() > 0);
      if (rec_q.size() > 0) rec <= rec_q[0];
      for (int c = 0; c < NUM_CHAN; c++) begin
        pass_valid[c] <= (pass_q[c].size() > 0);
        if (pass_q[c].size() > 0) pass_slot[c] <= pass_q[c].pop_front();
      end
    end
  end

  // STIMULUS HELPERS
  logic [31:0] host_next = 32'h4000_0000;

  function automatic logic [31:0] host_alloc(int bytes, int align);
    logic [31:0] a;
    a = host_next + 32'(rand_range(0, 40));
    if (chance(25)) begin
      a = ((a + 32'h1000) & ~32'hFFF) - 32'(rand_range(1, 300));
      if (a < host_next) a = a + 32'h1000;
    end
    a = (a + 32'(align - 1)) & ~32'(align - 1);
    host_next = a + 32'(bytes) + 32'd64;
    return a;
  endfunction

  task automatic wait_job_free(int job);
    while (job_live[job] != 0) @(posedge clk);
  endtask

  // Random job with a random segment list covering count x S bytes.
  task automatic make_job(int job, int count, bit sect_1k, int nseg, bit aligned);
    int total;
    int left;
    job_count[job] = count;
    job_live[job] = count;
    job_1k[job] = sect_1k;
    job_first[job] = rand_range(0, (sect_1k ? 16 : 32) - count);
    job_row[job] = 24'($urandom);
    job_queue[job] = rand_range(0, NUM_QUEUES - 1);
    total = count * (sect_1k ? 1024 : 512);
    if (nseg > total) nseg = total;
    job_nseg[job] = nseg;
    left = total;
    for (int i = 0; i < nseg; i++) begin
      int len;
      if (i == nseg - 1) begin
        len = left + (chance(50) ? rand_range(0, 100) : 0);
      end else begin
        int hi;
        hi = (left - (nseg - 1 - i)) / (nseg - i) * 2;
        if (hi < 1) hi = 1;
        len = chance(30) ? rand_range(1, 40) : rand_range(1, hi);
        if (len > left - (nseg - 1 - i)) len = left - (nseg - 1 - i);
        if (len < 1) len = 1;
      end
      left -= len;
      if (left < 0) left = 0;
      job_seg_len[job][i] = len;
      job_seg_addr[job][i] = aligned ? host_alloc(len, 16) : host_alloc(len, 1);
    end
    job_meta_en[job] = chance(50);
    job_meta_addr[job] = host_alloc(16 * 32, 16);
    job_meta_only[job] = 1'b0;
    if (verbose) begin
      $display("job %0d: %0d x %0d bytes, meta %0b", job, count, sect_1k ? 1024 : 512, job_meta_en[job]);
      for (int i = 0; i < nseg; i++) begin
        $display("  segment %0d at 0x%08h, %0d bytes", i, job_seg_addr[job][i], job_seg_len[job][i]);
      end
    end
  endtask

  // A metadata-only job has no segment list, and its sectors write only
  // their 16 metadata bytes.
  function automatic void make_meta_only(int job);
    job_meta_only[job] = 1'b1;
    job_meta_en[job] = 1'b1;
    job_nseg[job] = 0;
    if (verbose) $display("job %0d: metadata only", job);
  endfunction

  // Fills a slot with the scrambled sector and records the expected bytes.
  task automatic issue_sector(int job, int rel, bit use_rec, bit disc);
    int slot;
    int chan;
    int s_bytes;
    int key;
    logic [7:0] plain [1024];
    logic [31:0] lfsr;
    sect_ctx_t ctx;
    meta_t meta;

    s_bytes = sect_bytes(job);
    chan = rand_range(0, NUM_CHAN - 1);
    slot = -1;
    while (slot < 0) begin
      int start;
      start = rand_range(0, NUM_SLOTS - 1);
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (slot < 0 && !slot_busy[(start + i) % NUM_SLOTS]) slot = (start + i) % NUM_SLOTS;
      end
      if (chan_live[chan] >= 60) slot = -1;
      if (slot < 0) @(posedge clk);
    end
    slot_busy[slot] = 1'b1;
    slot_chan[slot] = chan;
    chan_live[chan]++;

    ctx = '0;
    ctx.job = JOB_W'(job);
    ctx.queue = QUEUE_W'(job_queue[job]);
    ctx.chan = CHAN_W'(chan);
    ctx.row = job_row[job];
    ctx.sector = SECT_W'(job_first[job] + rel);
    ctx.rel = SECT_W'(rel);
    ctx.mode.sect_1k = job_1k[job];
    if (job_meta_only[job]) ctx.mode.kind = KIND_META;
    slot_ctx[slot] = ctx;

    lfsr = seed_of(job_row[job], 5'(job_first[job] + rel));
    for (int i = 0; i < s_bytes; i++) plain[i] = 8'($urandom);
    for (int j = 0; j < s_bytes * 8; j++) begin
      int byte_i;
      int bit_i;
      byte_i = j / 8;
      bit_i = 7 - (j % 8);
      slot_mem[slot][byte_i / 16][8 * (byte_i % 16) + bit_i] = plain[byte_i][bit_i] ^ lfsr[31];
      lfsr = lfsr[31] ? ((lfsr << 1) ^ SCR_TAPS) : (lfsr << 1);
    end
    meta.word0 = {$urandom, $urandom};
    meta.word1 = {$urandom, $urandom};
    meta.dbl = chance(20);
    slot_meta[slot] = meta;

    key = job * 64 + rel;
    sec_live[key] = 1'b1;
    sec_disc[key] = disc;
    sec_err[key] = 1'b0;
    sec_dbl[key] = meta.dbl;
    sec_recov[key] = use_rec && chance(50);
    sec_rebuilt[key] = sec_recov[key] && chance(40);
    sec_bits[key] = use_rec ? rand_range(0, 255) : 0;
    sec_freed[key] = 1'b0;
    slot_key[slot] = key;
    sectors_issued++;

    if (!disc && !job_meta_only[job]) begin
      int off;
      int cum;
      off = rel * s_bytes;
      cum = 0;
      for (int i = 0; i < job_nseg[job]; i++) begin
        for (int o = 0; o < job_seg_len[job][i]; o++) begin
          if (cum + o >= off && cum + o < off + s_bytes) begin
            expect_byte(job_seg_addr[job][i] + 32'(o), plain[cum + o - off], key);
          end
        end
        cum += job_seg_len[job][i];
      end
    end
    if (!disc) begin
      if (job_meta_en[job]) begin
        for (int k = 0; k < 16; k++) begin
          logic [127:0] m;
          m = {meta.word1, meta.word0};
          expect_byte(job_meta_addr[job] + 32'(16 * rel + k), m[8*k+:8], KEY_META + key);
        end
      end
    end

    discard[slot] = disc;
    if (use_rec) begin
      rec_t r;
      r.slot = SLOT_W'(slot);
      r.recovered = sec_recov[key];
      r.rebuilt = sec_rebuilt[key];
      r.bits = 8'(sec_bits[key]);
      rec_q.push_back(r);
    end else begin
      pass_q[chan].push_back(SLOT_W'(slot));
    end
    @(posedge clk);
  endtask

  task automatic issue_cpl();
    cpl_req_t c;
    logic [31:0] a;
    a = host_alloc(32, 32);
    c.queue = QUEUE_W'(rand_range(0, NUM_QUEUES - 1));
    c.addr = a;
    for (int i = 0; i < 8; i++) c.entry[32*i+:32] = $urandom;
    for (int k = 0; k < 32; k++) expect_byte(a + 32'(k), c.entry[8*k+:8], KEY_CPL + cpl_issued);
    cpl_queue_of[cpl_issued] = int'(c.queue);
    cpl_err[cpl_issued] = 1'b0;
    cpl_q.push_back(c);
    cpl_issued++;
  endtask

  // Sectors of a job in random order and random sources.
  task automatic run_job(int job, int p_rec, int p_disc, bit shuffle);
    int order [32];
    for (int i = 0; i < job_count[job]; i++) order[i] = i;
    if (shuffle) begin
      for (int i = job_count[job] - 1; i > 0; i--) begin
        int j;
        int t;
        j = rand_range(0, i);
        t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
    end
    for (int i = 0; i < job_count[job]; i++) begin
      issue_sector(job, order[i], chance(p_rec), chance(p_disc));
    end
  endtask

  task automatic drain();
    longint start;
    start = cycle;
    while ((sectors_done < sectors_issued || cpl_done_n < cpl_issued) && cycle - start < 200000) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  // Final comparison of every expected byte and of every write count.
  task automatic check_memory();
    int checked;
    checked = 0;
    foreach (exp_mem[a]) begin
      if (!host_mem.exists(a)) begin
        $error("byte 0x%08h never written", a);
        errors++;
      end else begin
        if (host_mem[a] !== exp_mem[a]) begin
          $error("byte 0x%08h is %02h, expected %02h (owner %0d)", a, host_mem[a], exp_mem[a], owner[a]);
          errors++;
        end
        if (host_cnt[a] != exp_cnt[a]) begin
          $error("byte 0x%08h written %0d times, expected %0d", a, host_cnt[a], exp_cnt[a]);
          errors++;
        end
      end
      checked++;
      if (errors > 20) break;
    end
    $display("checked %0d host bytes", checked);
  endtask

  // WORKED EXAMPLE
  // Segments of 9, 5 and 7 bytes at odd, overlapping addresses take the first
  // 21 bytes of sector 0, and a fourth segment the rest of the job.
  task automatic test_example();
    int job;
    job = 3;
    job_count[job] = 2;
    job_live[job] = 2;
    job_1k[job] = 1'b0;
    job_first[job] = 4;
    job_row[job] = 24'h12_3456;
    job_queue[job] = 2;
    job_nseg[job] = 4;
    job_seg_addr[job][0] = 32'h40FF_FE30;
    job_seg_len[job][0] = 9;
    job_seg_addr[job][1] = 32'h40FF_FE32;
    job_seg_len[job][1] = 5;
    job_seg_addr[job][2] = 32'h40FF_FE31;
    job_seg_len[job][2] = 7;
    job_seg_addr[job][3] = 32'h40FF_FF05;
    job_seg_len[job][3] = 1024 - 21;
    job_meta_en[job] = 1'b1;
    job_meta_addr[job] = 32'h5000_0FF0;
    run_job(job, 0, 0, 0);
    drain();
  endtask

  task automatic test_random(int jobs, int p_rec, int p_disc, int p_cpl, bit allow_1k);
    for (int n = 0; n < jobs; n++) begin
      int job;
      job = n % NUM_JOBS;
      wait_job_free(job);
      make_job(job, rand_range(1, 6), allow_1k && chance(40), rand_range(1, 16), chance(20));
      if (chance(p_meta)) make_meta_only(job);
      fork
        begin
          automatic int jj = job;
          run_job(jj, p_rec, p_disc, 1'b1);
        end
      join_none
      if (chance(p_cpl)) issue_cpl();
      repeat (rand_range(0, 60)) @(posedge clk);
    end
    wait fork;
    drain();
  endtask

  // Long aligned segments and ready slaves, to measure the W rate.
  task automatic test_stream();
    for (int n = 0; n < 24; n++) begin
      int job;
      job = n % NUM_JOBS;
      wait_job_free(job);
      make_job(job, 8, 1'b1, 1, 1'b1);
      job_meta_en[job] = 1'b0;
      run_job(job, 0, 0, 1'b0);
    end
    drain();
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle++;
    if (cycle > 2_000_000) $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    pass_valid = '0;
    for (int c = 0; c < NUM_CHAN; c++) pass_slot[c] = '0;
    discard = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_ctx[s] = '0;
      slot_busy[s] = 1'b0;
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      job_live[j] = 0;
      job_nseg[j] = 1;
    end
    for (int c = 0; c < NUM_CHAN; c++) chan_live[c] = 0;
    case (test)
      "example": begin
        p_awready = 60;
        p_wready = 60;
      end
      "errors": p_err = 30;
      "meta": p_meta = 50;
      "meta_errors": begin
        p_meta = 50;
        p_err = 30;
      end
      "outstanding": begin
        hold_b = 16;
        b_lat_min = 1;
        b_lat_max = 4;
      end
      "stream": begin
        p_awready = 100;
        p_wready = 100;
        p_rdready = 100;
        p_wdone_ready = 100;
        b_lat_min = 10;
        b_lat_max = 30;
      end
      default: ;
    endcase

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "example": test_example();
      "errors": test_random(40, 30, 10, 50, 1'b1);
      "meta": test_random(60, 30, 10, 40, 1'b1);
      "meta_errors": test_random(40, 30, 10, 50, 1'b1);
      "outstanding": test_random(30, 0, 0, 30, 1'b0);
      "stream": test_stream();
      default: test_random(60, 30, 10, 40, 1'b1);
    endcase

    check_memory();
    if (sectors_done != sectors_issued) begin
      $error("%0d of %0d sectors ended", sectors_done, sectors_issued);
      errors++;
    end
    if (cpl_done_n != cpl_issued) begin
      $error("%0d of %0d completions done", cpl_done_n, cpl_issued);
      errors++;
    end
    if (test == "outstanding") begin
      string verdict;
      verdict = (max_outstanding == 16) ? "MET" : "MISSED";
      $display("TARGET wr_outstanding %0d 16 %s", max_outstanding, verdict);
      if (max_outstanding != 16) begin
        $error("at most %0d bursts were outstanding", max_outstanding);
        errors++;
      end
    end
    if (test == "stream") begin
      real rate;
      string verdict;
      rate = 16.0 * real'(w_beats) / real'(w_last_cycle - w_first + 1);
      verdict = (rate >= 15.0) ? "MET" : "MISSED";
      $display("TARGET wr_bytes_per_cycle %0.2f 16 %s", rate, verdict);
    end
    $display("%0d sectors (%0d OK, %0d AXI_ERROR, %0d ABORTED), %0d completions, %0d W beats",
             sectors_issued, ends_by_status[ST_OK], ends_by_status[ST_AXI_ERROR],
             ends_by_status[ST_ABORTED], cpl_issued, w_beats);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
