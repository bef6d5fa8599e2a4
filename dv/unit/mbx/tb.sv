// Mailbox unit with models of the recovery controller, pool, soft store and firmware.
module tb;
  import ilc_pkg::*;

  localparam int IX_STATUS = 'h000 / 4;
  localparam int IX_SELECT = 'h004 / 4;
  localparam int IX_CMD = 'h008 / 4;
  localparam int IX_ERR = 'h00C / 4;
  localparam int IX_TAG = 'h010 / 4;
  localparam int IX_ADDR = 'h014 / 4;
  localparam int IX_ROW = 'h018 / 4;
  localparam int IX_LOC = 'h01C / 4;
  localparam int IX_SYND = 'h100 / 4;
  localparam int IX_LAMBDA = 'h280 / 4;
  localparam int IX_POS = 'h400 / 4;
  localparam int IX_REL = 'h1000 / 4;
  localparam int SYND_READABLE = 72;
  localparam int S_FREE = 0;
  localparam int S_FILL = 1;
  localparam int S_READY = 2;
  localparam int S_APPLYING = 3;
  localparam int MAX_SECT = 400;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #5 clk = ~clk;

  // DUT
  logic      [NUM_QUEUES-1:0][2:0] mbx_cap;
  logic      [31:0]                mbx_timeout;
  sect_ctx_t                       slot_ctx        [NUM_SLOTS];
  logic      [NUM_SLOTS-1:0]       discard;
  logic                            tag_we;
  logic      [JOB_W-1:0]           tag_job;
  logic      [15:0]                tag;
  logic      [NUM_QUEUES-1:0]      mw_req;
  logic      [SLOT_W-1:0]          mw_slot         [NUM_QUEUES];
  logic                            mw_grant;
  logic      [QUEUE_W-1:0]         mw_grant_q;
  logic                            mw_grant_ok;
  logic                            mev_valid;
  mbx_ev_t                         mev;
  logic                            mdone_valid;
  logic                            mdone_ready;
  mbx_done_t                       mdone;
  logic                            cr_valid;
  logic                            cr_ready;
  soft_req_t                       cr_req;
  logic                            cr_rvalid;
  logic      [SOFT_WORD_BITS-1:0]  cr_rdata;
  logic                            loc_req;
  logic      [QUEUE_W-1:0]         loc_q;
  logic      [SLOT_W-1:0]          loc_slot;
  logic                            loc_grant;
  logic                            loc_synd_valid;
  logic      [SLOT_W-1:0]          loc_synd_slot;
  logic      [SYND_BITS-1:0]       loc_synd;
  logic                            loc_res_valid;
  logic                            loc_res_ready;
  loc_res_t                        loc_res;
  logic                            apply_valid;
  logic                            apply_ready;
  logic      [SLOT_W-1:0]          apply_slot;
  logic                            apply_pos_valid;
  logic                            apply_pos_ready;
  logic      [POS_W-1:0]           apply_pos;
  logic                            apply_pos_last;
  logic                            apply_res_valid;
  logic                            apply_res_ready;
  dec_res_t                        apply_res;
  logic                            reg_valid;
  mbx_reg_t                        reg_in;
  logic                            reg_rvalid;
  logic      [CSR_DW-1:0]          reg_rdata;
  logic      [NUM_MBX-1:0]         ready_irq;

  // Chase side of the shared soft store port stays quiet.
  logic                            cs_valid;
  logic                            cs_ready;
  logic                            cs_rvalid;
  logic      [SOFT_WORD_BITS-1:0]  cs_rdata;
  logic                            mb_cr_valid;
  logic                            mb_cr_ready;
  soft_req_t                       mb_cr_req;
  logic                            mb_cr_rvalid;
  logic      [SOFT_WORD_BITS-1:0]  mb_cr_rdata;

  ilc_mbx u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_mbx_cap        (mbx_cap),
      .i_mbx_timeout    (mbx_timeout),
      .i_slot_ctx       (slot_ctx),
      .i_discard        (discard),
      .i_tag_we         (tag_we),
      .i_tag_job        (tag_job),
      .i_tag            (tag),
      .i_mw_req         (mw_req),
      .i_mw_slot        (mw_slot),
      .o_mw_grant       (mw_grant),
      .o_mw_grant_q     (mw_grant_q),
      .o_mw_grant_ok    (mw_grant_ok),
      .i_mev_valid      (mev_valid),
      .i_mev            (mev),
      .o_mdone_valid    (mdone_valid),
      .i_mdone_ready    (mdone_ready),
      .o_mdone          (mdone),
      .o_cr_valid       (mb_cr_valid),
      .i_cr_ready       (mb_cr_ready),
      .o_cr_req         (mb_cr_req),
      .i_cr_rvalid      (mb_cr_rvalid),
      .i_cr_rdata       (mb_cr_rdata),
      .o_loc_req        (loc_req),
      .o_loc_q          (loc_q),
      .o_loc_slot       (loc_slot),
      .i_loc_grant      (loc_grant),
      .i_loc_synd_valid (loc_synd_valid),
      .i_loc_synd_slot  (loc_synd_slot),
      .i_loc_synd       (loc_synd),
      .i_loc_res_valid  (loc_res_valid),
      .o_loc_res_ready  (loc_res_ready),
      .i_loc_res        (loc_res),
      .o_apply_valid    (apply_valid),
      .i_apply_ready    (apply_ready),
      .o_apply_slot     (apply_slot),
      .o_apply_pos_valid(apply_pos_valid),
      .i_apply_pos_ready(apply_pos_ready),
      .o_apply_pos      (apply_pos),
      .o_apply_pos_last (apply_pos_last),
      .i_apply_res_valid(apply_res_valid),
      .o_apply_res_ready(apply_res_ready),
      .i_apply_res      (apply_res),
      .i_reg_valid      (reg_valid),
      .i_reg            (reg_in),
      .o_reg_rvalid     (reg_rvalid),
      .o_reg_rdata      (reg_rdata),
      .o_ready_irq      (ready_irq)
  );

  ilc_mbx_share u_share (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_chase_valid (cs_valid),
      .o_chase_ready (cs_ready),
      .i_chase_req   ('0),
      .o_chase_rvalid(cs_rvalid),
      .o_chase_rdata (cs_rdata),
      .i_mbx_valid   (mb_cr_valid),
      .o_mbx_ready   (mb_cr_ready),
      .i_mbx_req     (mb_cr_req),
      .o_mbx_rvalid  (mb_cr_rvalid),
      .o_mbx_rdata   (mb_cr_rdata),
      .o_cr_valid    (cr_valid),
      .i_cr_ready    (cr_ready),
      .o_cr_req      (cr_req),
      .i_cr_rvalid   (cr_rvalid),
      .i_cr_rdata    (cr_rdata)
  );

  // SETTINGS
  string test;
  int    seed;
  int    ready_pct;
  int    mdone_pct;
  int    lat_max;
  int    sectors;
  int    watchdog;
  int    errors = 0;

  function automatic void fail_msg(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
    if (errors > 50) $fatal(1, "too many errors");
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // SECTORS
  typedef struct {
    int q;
    int slot;
    int job;
    int tagv;
    int row;
    int sector;
    int chan;
    int die;
    int ptype;
    bit big;
    int tsel;
    bit soft5;
    int t;
    int n;
    int soft_slot;
    int salt;
    int synd[NUM_SYND];
    int lambda[T_MAX + 1];
    int degree;
    bit lfail;
    int mslot;      // learned at the grant from the free slot model or the tag
    int phase;      // 0 waiting, 1 granted, 2 filled, 3 ended
    bit soft_seen;
    bit end_seen;
    int end_status;
    int end_bits;
    int expect_status;  // -1 any of several, see allowed
    bit discarded;
    bit apply_ok;
    bit released;     // MEV_RELEASE taken
    bit rel_queued;
    int end_cycle;
  } sect_t;

  sect_t sect[MAX_SECT];
  int fw_action[MAX_SECT];  // 0 apply ok, 1 apply fails, 2 release, 3 let it time out
  int fw_count[MAX_SECT];
  int    nsect = 0;
  int    slot_owner[NUM_SLOTS];
  int    job_owner[NUM_JOBS];
  int    mw_list[NUM_QUEUES][$];
  int    soft_salt[NUM_SOFT_SLOTS];
  int    soft_sid[NUM_SOFT_SLOTS];
  int    soft_owner[NUM_SOFT_SLOTS];

  function automatic int t_of_sel(int tsel);
    int tt[6] = '{8, 16, 24, 40, 60, 72};
    return tt[tsel];
  endfunction

  function automatic int mix(int a, int b);
    bit [31:0] h;
    h = 32'(a) * 32'h9E3779B1 ^ (32'(b) * 32'h85EBCA6B + 32'h1234567);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    h = h ^ (h >> 12);
    return int'(h & 32'h7fffffff);
  endfunction

  // Read count of stream bit s of a sector's soft slot, past n anything
  function automatic int soft_count(int sid, int s);
    int nn;
    nn = sect[sid].soft5 ? 5 : 3;
    if (s < sect[sid].n) return mix(sect[sid].salt, s) % (nn + 1);
    return mix(sect[sid].salt, s) % 8;
  endfunction

  function automatic int exp_class(int sid, int s);
    int nn;
    int r;
    int c;
    if (s >= sect[sid].n) return 0;
    nn = sect[sid].soft5 ? 5 : 3;
    c = soft_count(sid, s);
    r = (2 * c > nn) ? 2 * c - nn : nn - 2 * c;
    return (r - 1) / 2;
  endfunction

  function automatic int new_sector(int q, int tsel, bit big, bit soft5);
    int id;
    int s;
    id = nsect++;
    if (nsect > MAX_SECT) $fatal(1, "too many sectors");
    do s = int'($urandom_range(0, NUM_SLOTS - 1)); while (slot_owner[s] >= 0);
    slot_owner[s] = id;
    sect[id].q = q;
    sect[id].slot = s;
    // A job of its own, so the tag names the sector
    do sect[id].job = int'($urandom_range(0, NUM_JOBS - 1)); while (job_owner[sect[id].job] >= 0);
    job_owner[sect[id].job] = id;
    sect[id].tagv = (id * 7919 + 13) & 16'hffff;
    sect[id].row = int'($urandom_range(0, (1 << 24) - 1));
    sect[id].sector = int'($urandom_range(0, 31));
    sect[id].chan = int'($urandom_range(0, 3));
    sect[id].die = int'($urandom_range(0, 7));
    sect[id].ptype = int'($urandom_range(0, 3));
    sect[id].big = big;
    sect[id].tsel = tsel;
    sect[id].soft5 = soft5;
    sect[id].t = t_of_sel(tsel);
    sect[id].n = (big ? 8192 : 4096) + 14 * sect[id].t;
    sect[id].soft_slot = -1;
    sect[id].salt = int'($urandom());
    for (int j = 0; j < NUM_SYND; j++) sect[id].synd[j] = int'($urandom_range(1, (1 << GF_M) - 1));
    for (int j = 0; j <= T_MAX; j++) sect[id].lambda[j] = int'($urandom_range(0, (1 << GF_M) - 1));
    sect[id].degree = int'($urandom_range(0, 127));
    sect[id].lfail = 1'($urandom_range(0, 1));
    sect[id].mslot = -1;
    sect[id].phase = 0;
    sect[id].soft_seen = 0;
    sect[id].end_seen = 0;
    sect[id].end_status = -1;
    sect[id].expect_status = -1;
    sect[id].discarded = 0;
    sect[id].apply_ok = 1;
    sect[id].released = 0;
    sect[id].rel_queued = 0;
    begin
      sect_ctx_t c;
      c = '0;
      c.job = JOB_W'(sect[id].job);
      c.queue = QUEUE_W'(q);
      c.chan = CHAN_W'(sect[id].chan);
      c.die = DIE_W'(sect[id].die);
      c.ptype = PTYPE_W'(sect[id].ptype);
      c.row = ROW_W'(sect[id].row);
      c.sector = SECT_W'(sect[id].sector);
      c.mode.sect_1k = big;
      c.mode.tsel = tsel_e'(tsel);
      c.mode.soft5 = soft5;
      c.mode.mbx_en = 1'b1;
      c.mode.soft_base = 4'd3;
      c.rkind = RK_CENTRE;
      slot_ctx[s] = c;
    end
    return id;
  endfunction

  // JOB TAGS
  // Written ahead of the sector's grant, as admission does.
  task automatic write_tag(int id);
    @(posedge clk);
    tag_we <= 1'b1;
    tag_job <= JOB_W'(sect[id].job);
    tag <= 16'(sect[id].tagv);
    @(posedge clk);
    tag_we <= 1'b0;
  endtask

  // RECOVERY CONTROLLER MODEL
  // Wait lists, grants, sector news and the mdone port.
  int  free_model[NUM_MBX];      // 1 while the model thinks the slot is grantable
  int  gen_model[NUM_MBX];
  int  mev_q[$];                 // sector ids, with the kind in mev_kind_q
  bit  mev_kind_q[$];
  int  mev_cur_id;
  bit  mev_cur_kind;
  bit  loc_hold = 0;              // locator grants held back
  bit  apply_hold = 0;            // apply results held back
  int  epoch = 0;                 // bumped at a reset, ends old sector threads
  bit  stop_traffic = 0;
  int  irq_count[NUM_MBX];
  int  grants_ok = 0;
  int  grants_nok = 0;
  int  q_grants[NUM_QUEUES];
  int  held_model[NUM_QUEUES];
  int  rr_model = 0;
  bit  exact_grants = 0;          // check every grant against the arbiter model
  bit  allow_model[NUM_QUEUES];   // caps and free slots as seen one cycle late
  int  cap_prev[NUM_QUEUES];
  bit  grant_prev = 0;
  bit  cand_valid = 0;            // queue picked last cycle
  int  cand_q = 0;
  bit  cand_ok = 0;
  int  ended = 0;
  int  fills = 0;
  int  status_seen[16];

  always @(posedge clk) foreach (cap_prev[q]) cap_prev[q] <= int'(mbx_cap[q]);

  function automatic int lowest_free();
    for (int m = 0; m < NUM_MBX; m++) if (free_model[m] != 0) return m;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mw_req <= '0;
      mev_valid <= 1'b0;
      rr_model = 0;
      grant_prev = 0;
      cand_valid = 0;
      foreach (allow_model[q]) allow_model[q] = 0;
    end else begin
      // Arbiter reference for the directed grant test
      if (exact_grants) begin
        int want_q;
        bit want;
        bit picked;
        want = cand_valid && mw_req[cand_q];
        want_q = cand_q;
        if (mw_grant !== want || (want && int'(mw_grant_q) != want_q)) begin
          fail_msg($sformatf("grant %0b queue %0d, arbiter model %0b queue %0d", mw_grant, mw_grant_q, want, want_q));
        end
        if (want && mw_grant_ok !== cand_ok) fail_msg($sformatf("grant ok %0b, model %0b", mw_grant_ok, cand_ok));
        if (want) rr_model = (want_q + 1) % NUM_QUEUES;
        // The next queue is picked a cycle ahead of its grant
        picked = 0;
        for (int k = 0; k < NUM_QUEUES && !picked && !cand_valid && !grant_prev; k++) begin
          int q;
          q = (rr_model + k) % NUM_QUEUES;
          if (mw_req[q] && allow_model[q]) begin
            picked = 1;
            cand_q = q;
            cand_ok = (cap_prev[q] != 0);
          end
        end
        cand_valid = picked;
      end
      // Caps and free slots are seen a cycle late
      foreach (allow_model[q]) begin
        allow_model[q] = (mbx_cap[q] == 0 || (held_model[q] < int'(mbx_cap[q]) && lowest_free() >= 0));
      end
      grant_prev = mw_grant;
      if (mw_grant) begin
        int q;
        int id;
        q = int'(mw_grant_q);
        if (!mw_req[q] || mw_list[q].size() == 0) begin
          fail_msg($sformatf("grant of queue %0d without a request", q));
        end else begin
          id = mw_list[q].pop_front();
          if (mw_grant_ok) begin
            int m;
            m = lowest_free();
            sect[id].phase = 1;
            sect[id].mslot = m;
            if (m < 0) begin
              fail_msg("grant with no free mailbox slot in the model");
            end else begin
              free_model[m] = 0;
              gen_model[m] = (gen_model[m] + 1) % 256;
            end
            held_model[q]++;
            grants_ok++;
            q_grants[q]++;
          end else begin
            sect[id].phase = 3;
            begin
            slot_owner[sect[id].slot] = -1;
            job_owner[sect[id].job] = -1;
          end
            grants_nok++;
          end
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        mw_req[q] <= (mw_list[q].size() > 0);
        mw_slot[q] <= (mw_list[q].size() > 0) ? SLOT_W'(sect[mw_list[q][0]].slot) : '0;
      end

      // Sector news, one a cycle, entered in the models as the mailbox takes it
      if (mev_valid) begin
        int id;
        bit kind;
        id = mev_cur_id;
        kind = mev_cur_kind;
        if (kind) begin
          sect[id].released = 1;
          sect[id].phase = 3;
          held_model[sect[id].q]--;
          if (sect[id].mslot >= 0) free_model[sect[id].mslot] = 1;
          begin
            slot_owner[sect[id].slot] = -1;
            job_owner[sect[id].job] = -1;
          end
          ended++;
        end else begin
          sect[id].phase = 2;
          fills++;
        end
      end
      mev_valid <= 1'b0;
      if (mev_q.size() > 0) begin
        mev_cur_id = mev_q.pop_front();
        mev_cur_kind = mev_kind_q.pop_front();
        mev_valid <= 1'b1;
        mev.slot <= SLOT_W'(sect[mev_cur_id].slot);
        mev.kind <= mev_cur_kind ? MEV_RELEASE : MEV_FILL;
        mev.soft_slot <= SOFT_W'(sect[mev_cur_id].soft_slot);
      end
    end
  end

  // Hand a granted sector to the mailbox, or take it back before that.
  task automatic send_fill(int id);
    int ss;
    do ss = int'($urandom_range(0, NUM_SOFT_SLOTS - 1)); while (soft_owner[ss] >= 0);
    soft_owner[ss] = id;
    sect[id].soft_slot = ss;
    mev_q.push_back(id);
    mev_kind_q.push_back(1'b0);
  endtask

  task automatic send_release(int id);
    sect[id].rel_queued = 1;
    mev_q.push_back(id);
    mev_kind_q.push_back(1'b1);
  endtask

  // mdone port
  always @(posedge clk) begin
    if (!rst_n) begin
      mdone_ready <= 1'b0;
    end else begin
      if (mdone_valid && mdone_ready) begin
        int id;
        id = slot_owner[int'(mdone.slot)];
        if (id < 0 || sect[id].phase != 2) begin
          fail_msg($sformatf("news for slot %0d, which has no filled sector", mdone.slot));
        end else if (mdone.kind == MDN_SOFT) begin
          if (sect[id].soft_seen) fail_msg($sformatf("second MDN_SOFT for sector %0d", id));
          sect[id].soft_seen = 1;
          soft_owner[sect[id].soft_slot] = -1;
        end else begin
          if (!sect[id].soft_seen) fail_msg($sformatf("MDN_END before MDN_SOFT for sector %0d", id));
          sect[id].end_seen = 1;
          sect[id].end_cycle = cyc;
          sect[id].end_status = int'(mdone.status);
          sect[id].end_bits = int'(mdone.bits);
          sect[id].phase = 3;
          status_seen[int'(mdone.status)]++;
          held_model[sect[id].q]--;
          if (sect[id].mslot >= 0) free_model[sect[id].mslot] = 1;
          begin
            slot_owner[sect[id].slot] = -1;
            job_owner[sect[id].job] = -1;
          end
          ended++;
        end
      end
      mdone_ready <= chance(mdone_pct);
    end
  end

  // SOFT STORE
  logic              ss_p1;
  soft_req_t         ss_r1;
  int                soft_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ss_p1 <= 1'b0;
      cr_rvalid <= 1'b0;
      cr_ready <= 1'b0;
    end else begin
      ss_p1 <= cr_valid && cr_ready;
      ss_r1 <= cr_req;
      cr_rvalid <= ss_p1;
      if (ss_p1) begin
        int id;
        id = soft_owner[int'(ss_r1.soft_slot)];
        soft_reads++;
        if (id < 0 || ss_r1.we) fail_msg($sformatf("soft read of unowned soft slot %0d", ss_r1.soft_slot));
        for (int k = 0; k < SOFT_POS; k++) begin
          cr_rdata[3*k+:3] <= (id < 0) ? 3'd0 : 3'(soft_count(id, SOFT_POS * int'(ss_r1.word) + k));
        end
      end else begin
        cr_rdata <= {SOFT_WORD_BITS{1'b1}};
      end
      cr_ready <= chance(ready_pct);
    end
  end

  // LOCATOR MODEL
  typedef struct {
    int id;
    int synd_at;
    int res_at;
    bit synd_done;
  } run_t;

  run_t runs[$];
  int   loc_runs = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      loc_grant <= 1'b0;
      loc_synd_valid <= 1'b0;
      loc_res_valid <= 1'b0;
      runs.delete();
    end else begin
      loc_grant <= 1'b0;
      loc_synd_valid <= 1'b0;
      if (loc_req && loc_grant) begin
        int id;
        run_t r;
        id = slot_owner[int'(loc_slot)];
        if (id < 0 || sect[id].phase != 2 || int'(loc_q) != sect[id].q) begin
          fail_msg($sformatf("locator run for slot %0d queue %0d, no such filled sector", loc_slot, loc_q));
        end else begin
          r.id = id;
          r.synd_at = cyc + int'($urandom_range(2, 1 + lat_max / 4));
          r.res_at = r.synd_at + int'($urandom_range(1, lat_max));
          r.synd_done = 0;
          runs.push_back(r);
          loc_runs++;
        end
      end
      if (loc_req && !loc_grant && !loc_hold && chance(ready_pct)) loc_grant <= 1'b1;
      foreach (runs[i]) begin
        if (!runs[i].synd_done && runs[i].synd_at <= cyc) begin
          runs[i].synd_done = 1;
          loc_synd_valid <= 1'b1;
          loc_synd_slot <= SLOT_W'(sect[runs[i].id].slot);
          for (int j = 0; j < NUM_SYND; j++) loc_synd[GF_M*j+:GF_M] <= GF_M'(sect[runs[i].id].synd[j]);
          break;
        end
      end
      if (loc_res_valid && loc_res_ready) loc_res_valid <= 1'b0;
      if (!(loc_res_valid && !loc_res_ready)) begin
        foreach (runs[i]) begin
          if (runs[i].synd_done && runs[i].res_at <= cyc && !(loc_res_valid && !loc_res_ready)) begin
            int id;
            id = runs[i].id;
            loc_res_valid <= 1'b1;
            loc_res.slot <= SLOT_W'(sect[id].slot);
            loc_res.fail <= sect[id].lfail;
            loc_res.degree <= 7'(sect[id].degree);
            for (int j = 0; j <= T_MAX; j++) loc_res.lambda[GF_M*j+:GF_M] <= GF_M'(sect[id].lambda[j]);
            runs.delete(i);
            break;
          end
        end
      end
    end
  end

  // APPLY MODEL
  int apl_state;   // 0 idle, 1 positions
  int apl_id;
  int apl_got[$];
  int applied[MAX_SECT][$];
  typedef struct {
    int id;
    int at;
    int count;
  } ares_t;
  ares_t ares_q[$];
  int applies = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      apply_ready <= 1'b0;
      apply_pos_ready <= 1'b0;
      apply_res_valid <= 1'b0;
      apl_state = 0;
      ares_q.delete();
    end else begin
      if (apply_valid && apply_ready) begin
        apl_id = slot_owner[int'(apply_slot)];
        if (apl_state != 0 || apl_id < 0) fail_msg($sformatf("apply of slot %0d out of turn", apply_slot));
        apl_state = 1;
        apl_got.delete();
      end else if (apply_pos_valid && apply_pos_ready) begin
        if (apl_state != 1) begin
          fail_msg("apply position outside an apply");
        end else begin
          apl_got.push_back(int'(apply_pos));
          if (apply_pos_last) begin
            ares_t a;
            a.id = apl_id;
            a.at = cyc + int'($urandom_range(2, 30));
            a.count = apl_got.size();
            applied[apl_id] = apl_got;
            ares_q.push_back(a);
            apl_state = 0;
            applies++;
          end
        end
      end
      if (apply_res_valid && apply_res_ready) apply_res_valid <= 1'b0;
      if (!(apply_res_valid && !apply_res_ready) && ares_q.size() > 0 && ares_q[0].at <= cyc && !apply_hold) begin
        ares_t a;
        a = ares_q.pop_front();
        apply_res_valid <= 1'b1;
        apply_res.slot <= SLOT_W'(sect[a.id].slot);
        apply_res.ok <= sect[a.id].apply_ok;
        apply_res.bits <= 8'(a.count);
      end
      apply_ready <= (apl_state == 0) && chance(ready_pct);
      apply_pos_ready <= chance(ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < NUM_MBX; m++) if (ready_irq[m]) irq_count[m]++;
    end else if (ready_irq != '0) begin
      fail_msg("ready pulse during reset");
    end
  end

  // REGISTER PORT
  // Every read must be answered exactly two cycles after it was presented.
  logic [2:0]  rd_hist;
  logic [31:0] rd_data_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_hist <= '0;
      if (reg_rvalid) fail_msg("register answer during reset");
    end else begin
      rd_hist <= {rd_hist[1:0], reg_valid && !reg_in.we};
      if (reg_rvalid !== rd_hist[2]) fail_msg($sformatf("register answer %0b, read three cycles ago %0b", reg_rvalid, rd_hist[2]));
      if (reg_rvalid) rd_data_q.push_back(reg_rdata);
    end
  end

  task automatic reg_write(int m, int idx, logic [31:0] data);
    @(posedge clk);
    reg_valid <= 1'b1;
    reg_in.mslot <= MBX_W'(m);
    reg_in.index <= 11'(idx);
    reg_in.we <= 1'b1;
    reg_in.wdata <= data;
    @(posedge clk);
    reg_valid <= 1'b0;
  endtask

  task automatic reg_read(int m, int idx, output logic [31:0] data);
    @(posedge clk);
    reg_valid <= 1'b1;
    reg_in.mslot <= MBX_W'(m);
    reg_in.index <= 11'(idx);
    reg_in.we <= 1'b0;
    reg_in.wdata <= 32'(int'($urandom()));
    @(posedge clk);
    reg_valid <= 1'b0;
    while (rd_data_q.size() == 0) @(posedge clk);
    data = rd_data_q.pop_front();
  endtask

  task automatic expect_reg(int m, int idx, logic [31:0] want, string what);
    logic [31:0] got;
    reg_read(m, idx, got);
    if (got !== want) fail_msg($sformatf("slot %0d %s (index %0h): %08h, expected %08h", m, what, idx, got, want));
  endtask

  task automatic expect_err(int m, int want, string what);
    expect_reg(m, IX_ERR, 32'(want), {"MB_ERR after ", what});
    reg_write(m, IX_ERR, 32'h7);
  endtask

  function automatic logic [31:0] cmd_word(int gen, int count, bit apply, bit rel);
    return {14'd0, rel, apply, 8'(count), 8'(gen)};
  endfunction

  // FIRMWARE CHECKS
  // Every data register of a READY slot against the sector it holds.
  task automatic check_data(int m, int id, bit full);
    logic [31:0] want;
    int stride;
    expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_READY)}, "MB_STATUS");
    expect_reg(m, IX_TAG, {5'd0, 3'(sect[id].q), 8'd0, 16'(sect[id].tagv)}, "MB_TAG");
    want = '0;
    want[4:0] = 5'(sect[id].sector);
    want[9:8] = 2'(sect[id].chan);
    want[14:12] = 3'(sect[id].die);
    want[17:16] = 2'(sect[id].ptype);
    expect_reg(m, IX_ADDR, want, "MB_ADDR");
    expect_reg(m, IX_ROW, 32'(sect[id].row), "MB_ROW");
    want = '0;
    want[6:0] = 7'(sect[id].degree);
    want[7] = sect[id].lfail;
    want[14:8] = 7'(sect[id].t);
    want[16] = sect[id].big;
    want[19:17] = sect[id].soft5 ? 3'd5 : 3'd3;
    expect_reg(m, IX_LOC, want, "MB_LOC");
    stride = full ? 1 : 7;
    for (int j = 0; j < SYND_READABLE; j += (full ? 1 : 5)) begin
      expect_reg(m, IX_SYND + j, (j < sect[id].t) ? 32'(sect[id].synd[j]) : 32'd0, $sformatf("MB_SYND %0d", j));
    end
    for (int j = 0; j <= T_MAX; j += (full ? 1 : 6)) begin
      expect_reg(m, IX_LAMBDA + j, 32'(sect[id].lambda[j]), $sformatf("MB_LAMBDA %0d", j));
    end
    expect_reg(m, IX_LAMBDA + T_MAX + 1, 32'd0, "MB_LAMBDA past 72");
    for (int k = 0; k < SOFT_WORDS + 1; k += (full ? 1 : stride)) begin
      for (int j = 0; j < 8; j++) begin
        want = '0;
        if (k < SOFT_WORDS && j < 5) begin
          for (int b = 0; b < 16; b++) want[2*b+:2] = 2'(exp_class(id, 80 * k + 16 * j + b));
        end
        expect_reg(m, IX_REL + 8 * k + j, want, $sformatf("MB_REL word %0d group %0d", k, j));
      end
    end
    // The last word holds stream bits n - 1 and n
    begin
      int k;
      k = (sect[id].n - 1) / 80;
      for (int j = 0; j < 5; j++) begin
        want = '0;
        for (int b = 0; b < 16; b++) want[2*b+:2] = 2'(exp_class(id, 80 * k + 16 * j + b));
        expect_reg(m, IX_REL + 8 * k + j, want, $sformatf("MB_REL word %0d group %0d at n", k, j));
      end
    end
    expect_err(m, 0, "data reads");
  endtask

  // Wait for a sector's ready pulse and check its slot.
  task automatic wait_ready(int id, output int m);
    int start;
    start = cyc;
    m = sect[id].mslot;
    while (!(ready_irq[m] === 1'b1)) begin
      @(posedge clk);
      if (cyc - start > 20000) begin
        fail_msg($sformatf("sector %0d never READY", id));
        return;
      end
    end
  endtask

  task automatic wait_end(int id);
    int start;
    start = cyc;
    while (!sect[id].end_seen) begin
      @(posedge clk);
      if (cyc - start > 20000) begin
        fail_msg($sformatf("sector %0d never ended", id));
        return;
      end
    end
  endtask

  task automatic check_end(int id, int status, int bits);
    wait_end(id);
    if (sect[id].end_status != status || sect[id].end_bits != bits) begin
      fail_msg($sformatf("sector %0d ended with status %0d bits %0d, expected %0d bits %0d", id, sect[id].end_status,
                         sect[id].end_bits, status, bits));
    end
  endtask

  task automatic queue_sector(int id);
    write_tag(id);
    mw_list[sect[id].q].push_back(id);
  endtask

  task automatic wait_granted(int id);
    int start;
    start = cyc;
    while (sect[id].phase == 0) begin
      @(posedge clk);
      if (cyc - start > 5000) begin
        fail_msg($sformatf("sector %0d never granted", id));
        return;
      end
    end
  endtask

  // Sector into READY: queue, grant, fill, map and locator.
  task automatic to_ready(int id, output int m);
    queue_sector(id);
    wait_granted(id);
    repeat ($urandom_range(1, 20)) @(posedge clk);
    send_fill(id);
    wait_ready(id, m);
  endtask

  task automatic write_positions(int m, int count, int id, output int list[$]);
    list.delete();
    for (int i = 0; i < count; i++) begin
      int p;
      p = int'($urandom_range(0, sect[id].n - 1));
      list.push_back(p);
      reg_write(m, IX_POS + i, 32'(p) | 32'(int'($urandom_range(0, 3)) << 14));
    end
  endtask

  task automatic select(int m);
    reg_write(m, IX_SELECT, 32'(gen_model[m]));
  endtask

  // TESTS
  task automatic test_basic();
    int tsels[6] = '{0, 1, 2, 3, 4, 5};
    for (int i = 0; i < 6; i++) begin
      int id;
      int m;
      int list[$];
      int count;
      logic [31:0] got;
      id = new_sector(int'($urandom_range(0, 7)), tsels[i], 1'(i % 2), 1'(i / 3));
      mbx_cap[sect[id].q] = 3'd2;
      to_ready(id, m);
      select(m);
      check_data(m, id, i < 2);

      // Positions: unwritten entries read zero, written ones read back
      count = (i == 5) ? 128 : int'($urandom_range(1, 30));
      expect_reg(m, IX_POS + 3, 32'd0, "MB_POS not written");
      write_positions(m, count, id, list);
      for (int k = 0; k < count; k += 3) expect_reg(m, IX_POS + k, 32'(list[k]), $sformatf("MB_POS %0d", k));
      if (count < 128) expect_reg(m, IX_POS + count, 32'd0, "MB_POS past the list");
      sect[id].apply_ok = (i != 2);
      apply_hold = 1;
      reg_write(m, IX_CMD, cmd_word(gen_model[m], count, 1, 0));
      expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_APPLYING)}, "MB_STATUS applying");
      reg_read(m, IX_SYND, got);
      if (got !== 32'(sect[id].synd[0])) fail_msg("MB_SYND not readable while APPLYING");
      reg_write(m, IX_POS, 32'd5);
      expect_reg(m, IX_POS, 32'(list[0]), "MB_POS after a write while APPLYING");
      expect_err(m, 2, "a position write while APPLYING");
      apply_hold = 0;
      check_end(id, (i != 2) ? int'(ST_OK) : int'(ST_UNCORRECTABLE), (i != 2) ? count : 0);
      if (applied[id] != list) fail_msg($sformatf("sector %0d applied %p, expected %p", id, applied[id], list));
      expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_FREE)}, "MB_STATUS after the end");
      mbx_cap[sect[id].q] = 3'd0;
    end

    // A position list with holes sends zero for the holes
    begin
      int id;
      int m;
      int want[$];
      id = new_sector(1, 0, 0, 0);
      mbx_cap[1] = 3'd1;
      to_ready(id, m);
      select(m);
      reg_write(m, IX_POS + 0, 32'd17);
      reg_write(m, IX_POS + 2, 32'd99);
      reg_write(m, IX_CMD, cmd_word(gen_model[m], 3, 1, 0));
      want = '{17, 0, 99};
      check_end(id, int'(ST_OK), 3);
      if (applied[id] != want) fail_msg($sformatf("list with a hole applied as %p", applied[id]));
      // The next sector in the same slot starts with an empty list
      id = new_sector(1, 1, 0, 0);
      to_ready(id, m);
      select(m);
      expect_reg(m, IX_POS, 32'd0, "MB_POS of the next sector");
      reg_write(m, IX_CMD, cmd_word(gen_model[m], 2, 1, 0));
      want = '{0, 0};
      check_end(id, int'(ST_OK), 2);
      if (applied[id] != want) fail_msg($sformatf("stale list applied as %p", applied[id]));
    end
  endtask

  task automatic test_cmds();
    int id;
    int m;
    int list[$];
    logic [31:0] got;
    foreach (mbx_cap[q]) mbx_cap[q] = 3'd1;
    id = new_sector(2, 2, 1, 1);
    to_ready(id, m);

    // Selection and generation
    expect_reg(m, IX_SELECT, 32'd0, "MB_SELECT at reset");
    reg_write(m, IX_SELECT, 32'(gen_model[m] + 1));
    expect_reg(m, IX_TAG, 32'd0, "MB_TAG with a wrong selection");
    expect_err(m, 2, "a read with a wrong selection");
    reg_write(m, IX_POS, 32'd1);
    expect_err(m, 2, "a write with a wrong selection");
    select(m);
    expect_reg(m, IX_POS, 32'd0, "MB_POS after an ignored write");
    expect_reg(m, 'h20 / 4, 32'd0, "undefined register");
    expect_reg(m, IX_LAMBDA + 100, 32'd0, "MB_LAMBDA past its range");
    expect_reg(m, IX_REL + 8 * 115, 32'd0, "MB_REL word 115");
    expect_reg(m, IX_REL + 5, 32'd0, "MB_REL group 5");
    expect_err(m, 0, "reads outside the ranges");
    reg_write(m, IX_CMD, cmd_word(gen_model[m] - 1, 1, 1, 0));
    expect_err(m, 1, "a stale GEN");
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 1, 0, 0));
    expect_err(m, 0, "a command with neither bit");
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 129, 1, 0));
    expect_err(m, 4, "COUNT 129");
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 255, 1, 0));
    expect_err(m, 4, "COUNT 255");

    // MB_ERR is write-one-to-clear per bit
    reg_write(m, IX_CMD, cmd_word(gen_model[m] + 3, 1, 1, 0));
    reg_write(m, IX_SELECT, 32'(gen_model[m] + 1));
    reg_write(m, IX_ROW, 32'd0);
    select(m);
    expect_reg(m, IX_ERR, 32'd3, "MB_ERR with two bits");
    reg_write(m, IX_ERR, 32'd2);
    expect_reg(m, IX_ERR, 32'd1, "MB_ERR after clearing bit 1");
    reg_write(m, IX_ERR, 32'd1);

    // Positions at or above n
    write_positions(m, 10, id, list);
    reg_write(m, IX_POS + 6, 32'(sect[id].n));
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 7, 1, 0));
    expect_err(m, 4, "a position at n");
    expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_READY)}, "MB_STATUS after a rejected list");
    reg_write(m, IX_POS + 6, 32'h3fff);
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 10, 1, 0));
    expect_err(m, 4, "a position of 16383");
    // Only the first COUNT entries count
    reg_write(m, IX_POS + 6, 32'(sect[id].n - 1));
    reg_write(m, IX_POS + 9, 32'(sect[id].n + 5));
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 9, 1, 0));
    list[6] = sect[id].n - 1;
    while (list.size() > 9) void'(list.pop_back());
    check_end(id, int'(ST_OK), 9);
    if (applied[id] != list) fail_msg($sformatf("applied %p, expected %p", applied[id], list));
    expect_err(m, 0, "an accepted apply");

    // Commands and data to a slot that is not READY
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 0, 0, 1));
    expect_err(m, 1, "a release to a free slot");
    expect_reg(m, IX_LOC, 32'd0, "MB_LOC of a free slot");
    expect_err(m, 2, "a data read of a free slot");
    expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_FREE)}, "MB_STATUS of a free slot");
    expect_err(m, 0, "MB_STATUS of a free slot");

    // RELEASE, APPLY with COUNT 0, and both bits
    id = new_sector(3, 0, 0, 0);
    to_ready(id, m);
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 5, 0, 1));
    check_end(id, int'(ST_UNCORRECTABLE), 0);
    expect_err(m, 0, "RELEASE");
    id = new_sector(3, 5, 1, 0);
    to_ready(id, m);
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 0, 1, 0));
    check_end(id, int'(ST_UNCORRECTABLE), 0);
    expect_err(m, 0, "APPLY with COUNT 0");
    if (applied[id].size() != 0) fail_msg("APPLY with COUNT 0 reached the pool");
    id = new_sector(4, 3, 0, 1);
    to_ready(id, m);
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 3, 1, 1));
    check_end(id, int'(ST_UNCORRECTABLE), 0);
    // A second command after the end is rejected
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 3, 1, 0));
    expect_err(m, 1, "a command after the end");
    if (applied[id].size() != 0) fail_msg("APPLY with RELEASE reached the pool");

    // Command while FILL
    id = new_sector(4, 3, 0, 1);
    queue_sector(id);
    wait_granted(id);
    m = sect[id].mslot;
    repeat (4) @(posedge clk);
    expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_FILL)}, "MB_STATUS in FILL");
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 3, 1, 0));
    expect_err(m, 1, "a command in FILL");
    select(m);
    reg_read(m, IX_TAG, got);
    expect_err(m, 2, "a data read in FILL");
    send_fill(id);
    wait_ready(id, m);
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 3, 0, 1));
    check_end(id, int'(ST_UNCORRECTABLE), 0);
  endtask

  // Ready pulse in cycle R, timeout in cycle R + T - 1.
  task automatic test_timeout();
    int tvals[5] = '{0, 1, 2, 40, 300};
    foreach (mbx_cap[q]) mbx_cap[q] = 3'd1;
    foreach (tvals[v]) begin
      for (int mode = 0; mode < 3; mode++) begin
        int id;
        int m;
        int r;
        int at;
        int list[$];
        mbx_timeout = 32'(tvals[v]);
        id = new_sector(v, 0, 0, 0);
        queue_sector(id);
        wait_granted(id);
        m = sect[id].mslot;
        select(m);
        send_fill(id);
        wait_ready(id, m);
        // The ready pulse was in cycle r - 1 and the timeout falls in cycle
        // r + T - 2. A write started from edge k arrives in cycle k + 1.
        r = cyc;
        at = r + ((tvals[v] > 1) ? tvals[v] : 1) - 2;
        if (mode == 1) at = at - 1;
        if (mode == 2) at = at + 1;
        if (at < r + 1) begin
          check_end(id, int'(ST_MBX_TIMEOUT), 0);
          expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_FREE)}, "MB_STATUS after an early timeout");
          continue;
        end
        while (cyc < at - 1) @(posedge clk);
        reg_write(m, IX_CMD, cmd_word(gen_model[m], 1, 1, 0));
        if (mode == 1) begin
          check_end(id, int'(ST_OK), 1);
          expect_err(m, 0, "an apply the cycle before the timeout");
        end else begin
          check_end(id, int'(ST_MBX_TIMEOUT), 0);
          expect_err(m, 1, "an apply in the timeout cycle or after");
        end
      end
    end
    // A status read in the last READY cycle and the first cycle after
    begin
      int id;
      int m;
      int r;
      mbx_timeout = 32'd30;
      id = new_sector(5, 0, 0, 0);
      to_ready(id, m);
      r = cyc;
      // A read is decoded in the cycle after it arrives
      while (cyc < r + 26) @(posedge clk);
      expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_READY)}, "MB_STATUS in the timeout cycle");
      expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_FREE)}, "MB_STATUS after the timeout");
      check_end(id, int'(ST_MBX_TIMEOUT), 0);
    end
    mbx_timeout = 32'd1_000_000;
  endtask

  task automatic raise_discard(int id);
    @(posedge clk);
    discard[sect[id].slot] <= 1'b1;
    sect[id].discarded = 1;
  endtask

  task automatic drop_discard(int id);
    @(posedge clk);
    discard[sect[id].slot] <= 1'b0;
  endtask

  task automatic test_discard();
    int id;
    int m;
    int list[$];
    foreach (mbx_cap[q]) mbx_cap[q] = 3'd2;
    mbx_timeout = 32'd1_000_000;

    // READY
    id = new_sector(0, 1, 0, 0);
    to_ready(id, m);
    raise_discard(id);
    check_end(id, int'(ST_ABORTED), 0);
    drop_discard(id);
    select(m);
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 0, 0, 1));
    expect_err(m, 1, "a command after a discard");

    // FILL after MEV_FILL: early in the copy, and with the map copied and the locator out
    for (int late = 0; late < 2; late++) begin
      int irqs;
      id = new_sector(1, 2, 1, 1);
      queue_sector(id);
      wait_granted(id);
      m = sect[id].mslot;
      irqs = irq_count[m];
      loc_hold = late;
      send_fill(id);
      if (late) begin
        while (!sect[id].soft_seen) @(posedge clk);
        raise_discard(id);
        repeat (100) @(posedge clk);
        if (sect[id].end_seen) fail_msg("discarded fill ended before its locator came back");
        loc_hold = 0;
      end else begin
        repeat (3) @(posedge clk);
        raise_discard(id);
      end
      check_end(id, int'(ST_ABORTED), 0);
      drop_discard(id);
      if (irq_count[m] != irqs) fail_msg("discarded fill went READY");
    end

    // APPLYING, with a result that would pass
    id = new_sector(2, 0, 0, 0);
    to_ready(id, m);
    select(m);
    write_positions(m, 40, id, list);
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 40, 1, 0));
    raise_discard(id);
    check_end(id, int'(ST_ABORTED), 0);
    drop_discard(id);
    if (applied[id].size() != 40) fail_msg("discarded apply did not finish its list");

    // FILL before MEV_FILL: the controller takes the sector back
    id = new_sector(3, 0, 0, 0);
    queue_sector(id);
    wait_granted(id);
    m = sect[id].mslot;
    raise_discard(id);
    repeat (5) @(posedge clk);
    send_release(id);
    drop_discard(id);
    repeat (5) @(posedge clk);
    expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_FREE)}, "MB_STATUS after MEV_RELEASE");

    // MEV_RELEASE of a clean fill read
    id = new_sector(3, 0, 0, 0);
    queue_sector(id);
    wait_granted(id);
    m = sect[id].mslot;
    repeat (10) @(posedge clk);
    send_release(id);
    repeat (5) @(posedge clk);
    expect_reg(m, IX_STATUS, {16'd0, 8'(gen_model[m]), 6'd0, 2'(S_FREE)}, "MB_STATUS after a clean fill");
  endtask

  // Grants against the arbiter model: caps, round-robin, cap 0.
  task automatic test_grants();
    int ids[$];
    exact_grants = 1;
    mbx_cap = '0;
    mbx_cap[1] = 3'd1;
    mbx_cap[3] = 3'd2;
    mbx_cap[6] = 3'd1;
    for (int k = 0; k < 5; k++) begin
      foreach (mbx_cap[q]) begin
        if (q == 0 || q == 1 || q == 3 || q == 6) begin
          int id;
          id = new_sector(q, 0, 0, 0);
          ids.push_back(id);
          queue_sector(id);
        end
      end
    end
    repeat (50) @(posedge clk);
    if (grants_ok != 4 || grants_nok != 5) fail_msg($sformatf("%0d ok and %0d cap-0 grants, expected 4 and 5", grants_ok, grants_nok));
    // Free slots one at a time in random order; the model follows
    for (int k = 0; k < 40; k++) begin
      int pick [$];
      foreach (ids[i]) if (sect[ids[i]].phase == 1 && !sect[ids[i]].rel_queued) pick.push_back(ids[i]);
      // A grant follows a release by two cycles or more
      if (pick.size() == 0) begin
        repeat (4) @(posedge clk);
        continue;
      end
      pick.shuffle();
      send_release(pick[0]);
      repeat ($urandom_range(1, 6)) @(posedge clk);
      if (k == 10) begin
        mbx_cap[6] <= 3'd2;
        mbx_cap[1] <= 3'd0;
      end
      if (k == 20) begin
        mbx_cap[6] <= 3'd1;
        mbx_cap[1] <= 3'd1;
      end
    end
    repeat (20) @(posedge clk);
    for (int m = 0; m < NUM_MBX; m++) begin
      logic [31:0] got;
      reg_read(m, IX_STATUS, got);
      if (int'(got[15:8]) != gen_model[m]) fail_msg($sformatf("slot %0d GEN %0d, model %0d", m, got[15:8], gen_model[m]));
    end
    $display("grants: %0d ok, %0d without a slot, per queue %p", grants_ok, grants_nok, q_grants);
    exact_grants = 0;
    foreach (ids[i]) begin
      if (sect[ids[i]].phase == 1 && !sect[ids[i]].rel_queued) send_release(ids[i]);
      if (sect[ids[i]].phase == 0) fail_msg($sformatf("sector %0d never granted", ids[i]));
    end
    repeat (10) @(posedge clk);
  endtask


  // Controller side of one sector in the random test.
  task automatic sector_thread(int sid, int my_epoch);
    while (sect[sid].phase == 0 && epoch == my_epoch) @(posedge clk);
    if (sect[sid].phase != 1 || epoch != my_epoch) return;
    repeat ($urandom_range(1, 60)) @(posedge clk);
    if (epoch != my_epoch) return;
    if (chance(12)) begin
      send_release(sid);
      return;
    end
    while (epoch == my_epoch) begin
      int soft_free;
      soft_free = 0;
      foreach (soft_owner[s]) if (soft_owner[s] < 0) soft_free++;
      if (soft_free != 0) break;
      @(posedge clk);
    end
    if (epoch != my_epoch) return;
    send_fill(sid);
    if (chance(10)) begin
      repeat ($urandom_range(1, 400)) @(posedge clk);
      if (sect[sid].phase == 2 && epoch == my_epoch) begin
        raise_discard(sid);
        while (sect[sid].phase == 2 && epoch == my_epoch) @(posedge clk);
        if (epoch == my_epoch) drop_discard(sid);
      end
    end
  endtask

  // One pass of firmware over the four slots.
  task automatic firmware_pass();
    for (int m = 0; m < NUM_MBX; m++) begin
      logic [31:0] st;
      logic [31:0] tg;
      int id;
      reg_read(m, IX_STATUS, st);
      if (st[1:0] != 2'(S_READY)) continue;
      reg_write(m, IX_SELECT, {24'd0, st[15:8]});
      reg_read(m, IX_TAG, tg);
      id = -1;
      for (int i = 0; i < nsect; i++) if (sect[i].tagv == int'(tg[15:0]) && sect[i].phase == 2) id = i;
      if (tg == 32'd0 && id < 0) continue;  // left READY meanwhile
      if (id < 0) begin
        // A read served in the slot's last READY cycle can come back after its end
        for (int i = 0; i < nsect; i++) begin
          if (sect[i].tagv == int'(tg[15:0]) && sect[i].end_seen && cyc - sect[i].end_cycle < 8) id = -2;
        end
        if (id == -2) continue;
      end
      if (id < 0) begin
        fail_msg($sformatf("READY slot %0d shows tag %04h of no filled sector", m, tg[15:0]));
        continue;
      end
      if (fw_count[id] != 0) continue;
      if (int'(tg[26:24]) != sect[id].q) fail_msg($sformatf("MB_TAG queue %0d, expected %0d", tg[26:24], sect[id].q));
      begin
        logic [31:0] got;
        logic [31:0] want;
        int j;
        j = int'($urandom_range(0, ((sect[id].t < SYND_READABLE) ? sect[id].t : SYND_READABLE) - 1));
        reg_read(m, IX_SYND + j, got);
        if (got !== 32'(sect[id].synd[j]) && got !== 32'd0) fail_msg($sformatf("MB_SYND %0d of sector %0d", j, id));
        j = int'($urandom_range(0, 114));
        reg_read(m, IX_REL + 8 * j + 2, got);
        for (int b = 0; b < 16; b++) want[2*b+:2] = 2'(exp_class(id, 80 * j + 32 + b));
        if (got !== 32'd0 && got !== want) begin
          fail_msg($sformatf("MB_REL word %0d of sector %0d: %08h, expected %08h", j, id, got, want));
        end
      end
      fw_count[id] = int'($urandom_range(1, 12));
      case (fw_action[id])
        0, 1: begin
          int list[$];
          write_positions(m, fw_count[id], id, list);
          reg_write(m, IX_CMD, cmd_word(int'(st[15:8]), fw_count[id], 1, 0));
          sect[id].expect_status = (fw_action[id] == 0) ? int'(ST_OK) : int'(ST_UNCORRECTABLE);
        end
        2: begin
          reg_write(m, IX_CMD, cmd_word(int'(st[15:8]), 0, 0, 1));
          sect[id].expect_status = int'(ST_UNCORRECTABLE);
        end
        default: sect[id].expect_status = int'(ST_MBX_TIMEOUT);
      endcase
    end
  endtask

  // RANDOM TRAFFIC
  // Firmware answers READY slots in random ways while sectors keep coming.
  task automatic random_traffic(int count, int reset_at);
    int made;
    int done_at;
    bit made_all;
    made = 0;
    made_all = 0;
    stop_traffic = 0;
    mbx_timeout = 32'd2500;
    mbx_cap = '0;
    mbx_cap[0] = 3'd2;
    mbx_cap[1] = 3'd1;
    mbx_cap[2] = 3'd1;
    fork
      begin
        while (made < count && !stop_traffic) begin
          int free_jobs;
          free_jobs = 0;
          foreach (job_owner[j]) if (job_owner[j] < 0) free_jobs++;
          if (nsect < MAX_SECT && free_jobs > 2 && chance(3)) begin
            int id;
            int act;
            id = new_sector(int'($urandom_range(0, 3)), int'($urandom_range(0, 5)), 1'($urandom_range(0, 1)),
                            1'($urandom_range(0, 1)));
            act = int'($urandom_range(0, 9));
            fw_action[id] = (act < 5) ? 0 : (act < 7) ? 1 : (act < 9) ? 2 : 3;
            sect[id].apply_ok = (fw_action[id] == 0);
            made++;
            queue_sector(id);
            fork
              sector_thread(id, epoch);
            join_none
          end
          @(posedge clk);
        end
        made_all = 1;
      end
      begin
        while (!stop_traffic && !(made_all && ended + grants_nok >= made)) firmware_pass();
      end
      begin
        if (reset_at > 0) begin
          repeat (reset_at) @(posedge clk);
          stop_traffic = 1;
        end
      end
    join
    if (reset_at > 0) return;
    done_at = cyc;
    if (ended + grants_nok < made) fail_msg($sformatf("%0d of %0d sectors ended", ended + grants_nok, made));
    for (int i = 0; i < nsect; i++) begin
      if (sect[i].released || !sect[i].end_seen) continue;
      if (sect[i].discarded) begin
        if (sect[i].end_status != int'(ST_ABORTED) && sect[i].end_status != sect[i].expect_status) begin
          fail_msg($sformatf("discarded sector %0d ended %0d", i, sect[i].end_status));
        end
      end else if (sect[i].expect_status < 0) begin
        fail_msg($sformatf("sector %0d ended %0d before firmware acted", i, sect[i].end_status));
      end else if (sect[i].end_status != sect[i].expect_status) begin
        fail_msg($sformatf("sector %0d ended %0d, expected %0d", i, sect[i].end_status, sect[i].expect_status));
      end else if (sect[i].end_status == int'(ST_OK) && sect[i].end_bits != fw_count[i]) begin
        fail_msg($sformatf("sector %0d ended OK with %0d bits, expected %0d", i, sect[i].end_bits, fw_count[i]));
      end
    end
    $display("random: %0d sectors, %0d fills, %0d cap-0 grants, statuses %p", made, fills, grants_nok, status_seen);
    if (status_seen[ST_OK] == 0 || status_seen[ST_UNCORRECTABLE] == 0 || (made >= 100 && status_seen[ST_MBX_TIMEOUT] == 0)) begin
      fail_msg("random traffic missed a status");
    end
  endtask

  task automatic clear_models();
    foreach (slot_owner[s]) slot_owner[s] = -1;
    foreach (job_owner[j]) job_owner[j] = -1;
    foreach (soft_owner[s]) soft_owner[s] = -1;
    foreach (free_model[m]) free_model[m] = 1;
    foreach (gen_model[m]) gen_model[m] = 0;
    foreach (held_model[q]) held_model[q] = 0;
    foreach (mw_list[q]) mw_list[q].delete();
    mev_q.delete();
    mev_kind_q.delete();
    rd_data_q.delete();
    for (int i = 0; i < nsect; i++) if (sect[i].phase != 3) sect[i].phase = 3;
    epoch++;
    loc_hold = 0;
    apply_hold = 0;
    discard = '0;
    ended = 0;
    grants_nok = 0;
  endtask

  // A reset in mid-traffic, then a register access in the first cycle after it.
  task automatic test_reset();
    logic [31:0] got;
    random_traffic(1000, 3000 + int'($urandom_range(0, 3000)));
    @(posedge clk);
    rst_n <= 1'b0;
    reg_valid <= 1'b0;
    repeat (3) @(posedge clk);
    clear_models();
    // Read presented in the first cycle after reset
    rst_n <= 1'b1;
    reg_valid <= 1'b1;
    reg_in.mslot <= 2'd1;
    reg_in.index <= 11'(IX_STATUS);
    reg_in.we <= 1'b0;
    @(posedge clk);
    reg_valid <= 1'b0;
    while (rd_data_q.size() == 0) @(posedge clk);
    got = rd_data_q.pop_front();
    if (got !== 32'd0) fail_msg($sformatf("MB_STATUS after reset %08h", got));
    // Write in the first cycle after a second reset
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    reg_valid <= 1'b1;
    reg_in.mslot <= 2'd2;
    reg_in.index <= 11'(IX_SELECT);
    reg_in.we <= 1'b1;
    reg_in.wdata <= 32'h5a;
    @(posedge clk);
    reg_valid <= 1'b0;
    expect_reg(2, IX_SELECT, 32'h5a, "MB_SELECT written in the first cycle after reset");
    for (int m = 0; m < NUM_MBX; m++) expect_reg(m, IX_ERR, 32'd0, "MB_ERR after reset");
    // Normal work afterwards
    test_basic_short();
  endtask

  task automatic test_basic_short();
    int id;
    int m;
    int list[$];
    foreach (mbx_cap[q]) mbx_cap[q] = 3'd1;
    mbx_timeout = 32'd1_000_000;
    id = new_sector(0, 4, 1, 1);
    to_ready(id, m);
    select(m);
    check_data(m, id, 0);
    write_positions(m, 5, id, list);
    reg_write(m, IX_CMD, cmd_word(gen_model[m], 5, 1, 0));
    check_end(id, int'(ST_OK), 5);
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("mdone=%d", mdone_pct)) mdone_pct = 70;
    if (!$value$plusargs("latency=%d", lat_max)) lat_max = 60;
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 150;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3_000_000;
    void'($urandom(seed));
    mbx_cap = '0;
    mbx_timeout = 32'd1_000_000;
    discard = '0;
    tag_we = 1'b0;
    tag_job = '0;
    tag = '0;
    reg_valid = 1'b0;
    reg_in = '0;
    cs_valid = 1'b0;
    mev = '0;
    loc_synd_slot = '0;
    loc_synd = '0;
    loc_res = '0;
    apply_res = '0;
    cr_rdata = '0;
    foreach (mw_slot[q]) mw_slot[q] = '0;
    foreach (slot_ctx[s]) slot_ctx[s] = '0;
    foreach (fw_count[i]) fw_count[i] = 0;
    foreach (status_seen[i]) status_seen[i] = 0;
    foreach (q_grants[q]) q_grants[q] = 0;
    clear_models();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    case (test)
      "basic": test_basic();
      "cmds": test_cmds();
      "timeout": test_timeout();
      "discard": test_discard();
      "grants": test_grants();
      "random": random_traffic(sectors, 0);
      "reset": test_reset();
      default: fail_msg({"unknown test ", test});
    endcase
    repeat (50) @(posedge clk);
    if (mdone_valid) fail_msg("mailbox news left at the end");
    $display("test %s: %0d cycles, %0d soft reads, %0d locator runs, %0d applies", test, cyc, soft_reads, loc_runs,
             applies);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > watchdog) $fatal(1, "watchdog: no finish after %0d cycles", watchdog);
  end

endmodule
