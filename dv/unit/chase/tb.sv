// Chase unit with a behavioural pool, syndrome store and soft store, against a reference Chase in C.
`ifdef CHASE_REAL_POOL
module tb_pool;
`else
module tb;
`endif
  import ilc_pkg::*;

  import "DPI-C" function void cr_seed(input int seed);
  import "DPI-C" function int cr_make(input int id, input int t, input int s_bytes, input int len,
                                      input int soft5, input int kind);
  import "DPI-C" function void cr_chase(input int id);
  import "DPI-C" function int cr_n(input int id);
  import "DPI-C" function int cr_synd(input int id, input int i);
  import "DPI-C" function int cr_lrb_pos(input int id, input int b);
  import "DPI-C" function int cr_lrb_rel(input int id, input int b);
  import "DPI-C" function int cr_count(input int id, input int j);
  import "DPI-C" function int cr_cand_synd(input int id, input int k, input int i);
  import "DPI-C" function int cr_dec_ok(input int id, input int k);
  import "DPI-C" function int cr_dec_roots(input int id, input int k);
  import "DPI-C" function int cr_dec_root(input int id, input int k, input int r);
  import "DPI-C" function int cr_win(input int id);
  import "DPI-C" function int cr_win_dist(input int id);
  import "DPI-C" function int cr_nset(input int id);
  import "DPI-C" function int cr_set(input int id, input int k);
  import "DPI-C" function int cr_exp_ok(input int id);
  import "DPI-C" function int cr_tie(input int id);
  import "DPI-C" function int cr_coincide(input int id);
  import "DPI-C" function void cr_image_flip(input int id, input int pos);
  import "DPI-C" function int cr_image_ok(input int id);
  import "DPI-C" function int cr_code_byte(input int id, input int k);
  import "DPI-C" function int cr_expect_byte(input int id, input int k);

  localparam int K_NORMAL = 0;
  localparam int K_NOWIN = 1;
  localparam int K_TIE = 2;
  localparam int K_WEAK = 3;
  localparam int NUM_KINDS = 4;

  // DUT SIGNALS
  logic                        clk;
  logic                        rst_n;
  sect_ctx_t                   slot_ctx [NUM_SLOTS];
  logic [NUM_SLOTS-1:0]        discard;
  logic [NUM_SLOTS-1:0]        drop_mask;
  logic [NUM_QUEUES-1:0]       chase_req;
  logic [SLOT_W-1:0]           chase_slot [NUM_QUEUES];
  logic [SOFT_W-1:0]           chase_soft [NUM_QUEUES];
  logic                        chase_grant;
  logic [QUEUE_W-1:0]          chase_grant_q;
  logic                        done_valid;
  logic                        done_ready;
  chase_res_t                  done;
  lrb_t                        lrb [NUM_SOFT_SLOTS];
  logic                        sread_valid;
  logic                        sread_ready;
  logic [SLOT_W-1:0]           sread_slot;
  logic                        sread_rvalid;
  logic [SYND_BITS-1:0]        sread_data;
  logic                        cr_valid;
  logic                        cr_ready;
  soft_req_t                   cr_req;
  logic                        cr_rvalid;
  logic [SOFT_WORD_BITS-1:0]   cr_rdata;
  logic                        bg_req;
  logic                        bg_grant;
  logic [SYND_BITS-1:0]        bg_synd;
  logic [SLOT_W-1:0]           bg_slot;
  logic [TAG_W-1:0]            bg_tag;
  logic [1:0]                  root_valid;
  logic [POS_W-1:0]            root_pos [2];
  logic [TAG_W-1:0]            root_tag [2];
  logic                        res_valid;
  logic                        res_ok;
  logic [TAG_W-1:0]            res_tag;
  logic                        apply_valid;
  logic                        apply_ready;
  logic [SLOT_W-1:0]           apply_slot;
  logic                        apply_pos_valid;
  logic                        apply_pos_ready;
  logic [POS_W-1:0]            apply_pos;
  logic                        apply_pos_last;
  logic                        apply_res_valid;
  logic                        apply_res_ready;
  dec_res_t                    apply_res;

  ilc_chase u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_slot_ctx         (slot_ctx),
    .i_discard          (discard),
    .i_chase_req        (chase_req),
    .i_chase_slot       (chase_slot),
    .i_chase_soft       (chase_soft),
    .o_chase_grant      (chase_grant),
    .o_chase_grant_q    (chase_grant_q),
    .o_chase_done_valid (done_valid),
    .i_chase_done_ready (done_ready),
    .o_chase_done       (done),
    .i_lrb              (lrb),
    .o_sread_valid      (sread_valid),
    .i_sread_ready      (sread_ready),
    .o_sread_slot       (sread_slot),
    .i_sread_rvalid     (sread_rvalid),
    .i_sread_data       (sread_data),
    .o_cr_valid         (cr_valid),
    .i_cr_ready         (cr_ready),
    .o_cr_req           (cr_req),
    .i_cr_rvalid        (cr_rvalid),
    .i_cr_rdata         (cr_rdata),
    .o_bg_req           (bg_req),
    .i_bg_grant         (bg_grant),
    .o_bg_synd          (bg_synd),
    .o_bg_slot          (bg_slot),
    .o_bg_tag           (bg_tag),
    .i_bg_root_valid    (root_valid),
    .i_bg_root_pos      (root_pos),
    .i_bg_root_tag      (root_tag),
    .i_bg_res_valid     (res_valid),
    .i_bg_res_ok        (res_ok),
    .i_bg_res_tag       (res_tag),
    .o_apply_valid      (apply_valid),
    .i_apply_ready      (apply_ready),
    .o_apply_slot       (apply_slot),
    .o_apply_pos_valid  (apply_pos_valid),
    .i_apply_pos_ready  (apply_pos_ready),
    .o_apply_pos        (apply_pos),
    .o_apply_pos_last   (apply_pos_last),
    .i_apply_res_valid  (apply_res_valid),
    .o_apply_res_ready  (apply_res_ready),
    .i_apply_res        (apply_res)
  );

  assign discard = drop_mask;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SETTINGS
  string       test;
  int unsigned seed;
  int          sectors;
  int          ready_pct;
  int          grant_pct;
  int          lat_max;
  int          discard_pct;
  int          fixed_len;
  int          fixed_t;
  int          cycles;
  int          watchdog;
  int          errors;

  function automatic void fail_msg(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // SECTORS
  // A sector's reference id is its soft slot, so at most eight are open.
  typedef struct {
    bit    open;
    int    slot;
    int    queue;
    int    t;
    int    len;
    int    kind;
    bit    big;
    bit    drop;           // discard raised in mid-Chase
    int    drop_after;     // grants before the discard
    int    grants;
    int    drop_cycle;
    bit    reran;
    bit    applied;
    int    applied_pos [$];
    bit [CHASE_PATTERNS-1:0] seen;
    int    start_cycle;
  } sect_t;

  sect_t       sect [NUM_SOFT_SLOTS];
  int          qlist [NUM_QUEUES][$];   // soft slots, head first
  int          slot_owner [NUM_SLOTS];  // soft slot of a slot, -1 when free
  int          cur;                     // soft slot being chased, -1 when none
  int          made;
  int          finished;
  int          kind_seen [NUM_KINDS];
  int          len_seen [L_MAX + 1];
  int          size_seen [2];
  int          t_seen [8];
  int          ties;
  int          coincides;
  int          nowins;
  int          drops;
  int          oks;
  longint      busy_cycles [L_MAX + 1];
  int          busy_count [L_MAX + 1];

  function automatic int pick_t();
    int all_t [6];
    all_t = '{8, 16, 24, 40, 60, 72};
    if (fixed_t != 0) return fixed_t;
    return all_t[$urandom_range(0, 5)];
  endfunction

  function automatic tsel_e tsel_of(int t);
    case (t)
      8: return TSEL_8;
      16: return TSEL_16;
      24: return TSEL_24;
      40: return TSEL_40;
      60: return TSEL_60;
      default: return TSEL_72;
    endcase
  endfunction

  task automatic make_sector(int id, int q, bit soft5);
    int slot;
    int kind;
    int roll;
    mode_t m;
    sect_ctx_t ctx;
    do slot = int'($urandom_range(0, NUM_SLOTS - 1)); while (slot_owner[slot] >= 0);
    sect[id].open = 1'b1;
    sect[id].slot = slot;
    sect[id].queue = q;
    sect[id].t = pick_t();
    sect[id].len = (fixed_len != 0) ? fixed_len : int'($urandom_range(1, L_MAX));
    sect[id].big = 1'($urandom_range(0, 1));
    roll = int'($urandom_range(0, 99));
    kind = (roll < 50) ? K_NORMAL : (roll < 65) ? K_WEAK : (roll < 82) ? K_NOWIN : K_TIE;
    if (kind == K_TIE && sect[id].t <= sect[id].len + 1) kind = K_NORMAL;
    sect[id].kind = kind;
    sect[id].drop = chance(discard_pct);
    sect[id].drop_after = int'($urandom_range(1, (1 << sect[id].len) - 1));
    sect[id].grants = 0;
    sect[id].drop_cycle = -1;
    sect[id].reran = 1'b0;
    sect[id].applied = 1'b0;
    sect[id].applied_pos.delete();
    sect[id].seen = '0;
    slot_owner[slot] = id;
    void'(cr_make(id, sect[id].t, sect[id].big ? 1024 : 512, sect[id].len, int'(soft5), kind));
    cr_chase(id);
`ifdef CHASE_REAL_POOL
    load_slot(id, slot);
`endif

    m = '0;
    m.sect_1k = sect[id].big;
    m.tsel = tsel_of(sect[id].t);
    m.chase_l = 3'(sect[id].len);
    m.soft5 = soft5;
    ctx = '0;
    ctx.mode = m;
    ctx.queue = QUEUE_W'(q);
    ctx.rkind = RK_CENTRE;
    slot_ctx[slot] = ctx;
    lrb[id].valid = 1'b1;
    for (int b = 0; b < L_MAX; b++) begin
      lrb[id].pos[b] = POS_W'(cr_lrb_pos(id, b));
      lrb[id].rel[b] = 3'(cr_lrb_rel(id, b));
    end
    qlist[q].push_back(id);
    made++;
  endtask

  function automatic bit all_seen(int id);
    for (int k = 1; k < (1 << sect[id].len); k++) if (!sect[id].seen[k]) return 1'b0;
    return 1'b1;
  endfunction

  // PRODUCER AND REQUEST LISTS
  bit produce;

  always @(posedge clk) begin
    if (!rst_n) begin
      chase_req <= '0;
    end else begin
      if (chase_grant) begin
        int q;
        int id;
        q = int'(chase_grant_q);
        if (qlist[q].size() == 0) begin
          fail_msg($sformatf("grant of empty queue %0d", q));
        end else begin
          id = qlist[q].pop_front();
          if (cur >= 0) fail_msg("second sector granted while one is open");
          cur = id;
          sect[id].start_cycle = cycles;
        end
      end
      if (produce && made < sectors) begin
        int id;
        id = -1;
        for (int s = 0; s < NUM_SOFT_SLOTS; s++) if (!sect[s].open && id < 0) id = s;
        if (id >= 0 && chance(30)) make_sector(id, int'($urandom_range(0, 3)), 1'(chance(40)));
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        chase_req[q] <= (qlist[q].size() > 0);
        chase_slot[q] <= (qlist[q].size() > 0) ? SLOT_W'(sect[qlist[q][0]].slot) : '0;
        chase_soft[q] <= (qlist[q].size() > 0) ? SOFT_W'(qlist[q][0]) : '0;
      end
    end
  end

  // SYNDROME STORE
  logic             sr_p1_r;
  logic [SLOT_W-1:0] sr_s1_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      sr_p1_r <= 1'b0;
      sread_rvalid <= 1'b0;
      sread_ready <= 1'b0;
    end else begin
      sr_p1_r <= sread_valid && sread_ready;
      sr_s1_r <= sread_slot;
      sread_rvalid <= sr_p1_r;
      if (sr_p1_r) begin
        int id;
        id = slot_owner[sr_s1_r];
        if (id < 0 || id != cur) fail_msg($sformatf("syndrome read of slot %0d outside the open sector", sr_s1_r));
        sread_data <= '0;
        if (id >= 0) for (int i = 0; i < NUM_SYND; i++) sread_data[GF_M*i+:GF_M] <= GF_M'(cr_synd(id, i));
      end
      sread_ready <= chance(ready_pct);
    end
  end

  // SOFT STORE
  logic              cs_p1_r;
  soft_req_t         cs_r1_r;
  int                soft_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      cs_p1_r <= 1'b0;
      cr_rvalid <= 1'b0;
      cr_ready <= 1'b0;
    end else begin
      cs_p1_r <= cr_valid && cr_ready;
      cs_r1_r <= cr_req;
      cr_rvalid <= cs_p1_r;
      if (cs_p1_r) begin
        int id;
        id = int'(cs_r1_r.soft_slot);
        soft_reads++;
        if (id != cur || cs_r1_r.we) fail_msg($sformatf("soft access to slot %0d, open sector %0d", id, cur));
        if (int'(cs_r1_r.word) >= SOFT_WORDS) fail_msg($sformatf("soft word %0d out of range", cs_r1_r.word));
        for (int lane = 0; lane < SOFT_POS; lane++) begin
          cr_rdata[3*lane+:3] <= 3'(cr_count(id, SOFT_POS * int'(cs_r1_r.word) + lane));
        end
      end else begin
        cr_rdata <= 'x;
      end
      cr_ready <= chance(ready_pct);
    end
  end

  // POOL MONITOR
  // Grants are checked against the reference candidates, the discard is
  // raised at its chosen grant, and open candidates are counted from the
  // grants and the result pulses.
  bit          open_tag [CHASE_PATTERNS];
  int          open_jobs;
  int          max_open;
  int          apl_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_mask <= '0;
      open_jobs = 0;
      apl_open = 0;
    end else begin
      if (bg_grant && !bg_req) fail_msg("grant seen without a request");
      if (bg_grant && bg_req) begin
        if (cur < 0) begin
          fail_msg("background request with no open sector");
        end else begin
          int id;
          int k;
          id = cur;
          k = int'(bg_tag);
          if (int'(bg_slot) != sect[id].slot) fail_msg($sformatf("candidate for slot %0d, open slot %0d", bg_slot, sect[id].slot));
          if (k == 0 || k >= (1 << sect[id].len)) fail_msg($sformatf("tag %0d outside the patterns of L = %0d", k, sect[id].len));
          if (open_tag[k]) fail_msg($sformatf("tag %0d granted while open", k));
          if (sect[id].seen[k]) begin
            if (sect[id].reran || k != cr_win(id) || !all_seen(id)) begin
              fail_msg($sformatf("pattern %0d granted again (winner %0d)", k, cr_win(id)));
            end
            if (open_jobs != 0) fail_msg("winner decoded again while candidates were open");
            sect[id].reran = 1'b1;
          end
          sect[id].seen[k] = 1'b1;
          sect[id].grants++;
          if (sect[id].drop_cycle >= 0 && cycles > sect[id].drop_cycle + 3) begin
            fail_msg($sformatf("pattern %0d granted %0d cycles after the discard", k, cycles - sect[id].drop_cycle));
          end
          for (int i = 0; i < NUM_SYND; i++) begin
            if (int'(bg_synd[GF_M*i+:GF_M]) != cr_cand_synd(id, k, i)) begin
              fail_msg($sformatf("pattern %0d: S%0d %04h, expected %04h", k, 2 * i + 1, bg_synd[GF_M*i+:GF_M],
                                 cr_cand_synd(id, k, i)));
              break;
            end
          end
          open_tag[k] = 1'b1;
          open_jobs++;
          if (open_jobs > max_open) max_open = open_jobs;
          if (sect[id].drop && sect[id].grants == sect[id].drop_after && sect[id].drop_cycle < 0) begin
            drop_mask[sect[id].slot] <= 1'b1;
            sect[id].drop_cycle = cycles;
          end
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (root_valid[s] && !open_tag[int'(root_tag[s])]) fail_msg($sformatf("root for tag %0d that is not open", root_tag[s]));
      end
      if (res_valid) begin
        if (!open_tag[int'(res_tag)]) begin
          fail_msg($sformatf("result for tag %0d that is not open", res_tag));
        end else begin
          open_tag[int'(res_tag)] = 1'b0;
          open_jobs--;
          if (cur >= 0 && res_ok !== 1'(cr_dec_ok(cur, int'(res_tag)))) begin
            fail_msg($sformatf("pool says ok %0b for pattern %0d, reference %0d", res_ok, res_tag,
                               cr_dec_ok(cur, int'(res_tag))));
          end
        end
      end

      // Apply
      if (apply_valid && apply_ready) begin
        if (apl_open != 0 || cur < 0 || int'(apply_slot) != sect[cur].slot) begin
          fail_msg($sformatf("apply to slot %0d outside the open sector", apply_slot));
        end else begin
          apl_open = 1;
          sect[cur].applied = 1'b1;
          if (open_jobs != 0) fail_msg("apply while candidates are open");
          if (sect[cur].drop_cycle >= 0 && cycles > sect[cur].drop_cycle + 3) fail_msg("apply after a discard");
        end
      end
      if (apply_pos_valid && apply_pos_ready) begin
        if (apl_open != 1) begin
          fail_msg("apply position outside an apply");
        end else begin
          sect[cur].applied_pos.push_back(int'(apply_pos));
          if (apply_pos_last) apl_open = 2;
        end
      end
      if (apply_res_valid && apply_res_ready) begin
        if (apl_open != 2) fail_msg("apply result with no apply waiting");
        apl_open = 0;
      end
      if (done_valid && done_ready) drop_mask <= '0;
    end
  end

`ifndef CHASE_REAL_POOL
  // BEHAVIOURAL POOL
  // Every granted candidate is decoded by the reference, waits a random time
  // on one of two streams, pulses its roots one a cycle in random order and
  // then its result. Failed decodes sometimes pulse a few stray roots.
  typedef struct {
    int tag;
    int stream;
    int ready;
    bit ok;
    int roots [$];
  } job_t;

  job_t        jobs [$];
  int          stream_job [2];             // index into jobs, -1 when idle
  bit [1:0]    sent;                       // roots pulsed this cycle

  function automatic int find_job(int stream);
    int pick [$];
    foreach (jobs[j]) if (jobs[j].stream == stream && jobs[j].ready <= cycles && jobs[j].tag >= 0) pick.push_back(j);
    if (pick.size() == 0) return -1;
    pick.shuffle();
    return pick[0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bg_grant <= 1'b0;
      root_valid <= '0;
      res_valid <= 1'b0;
      stream_job = '{-1, -1};
    end else begin
      if (bg_grant && bg_req && cur >= 0) begin
        job_t job;
        int k;
        k = int'(bg_tag);
        job.tag = k;
        job.stream = int'($urandom_range(0, 1));
        job.ready = cycles + int'($urandom_range(2, lat_max));
        job.ok = 1'(cr_dec_ok(cur, k));
        job.roots.delete();
        if (job.ok) begin
          for (int r = 0; r < cr_dec_roots(cur, k); r++) job.roots.push_back(cr_dec_root(cur, k, r));
          job.roots.shuffle();
        end else if (chance(30)) begin
          repeat ($urandom_range(1, 3)) job.roots.push_back(int'($urandom_range(0, cr_n(cur) - 1)));
        end
        jobs.push_back(job);
      end
      bg_grant <= bg_req && !bg_grant && chance(grant_pct);

      // Streams
      root_valid <= '0;
      res_valid <= 1'b0;
      sent = '0;
      for (int s = 0; s < 2; s++) begin
        if (stream_job[s] < 0) stream_job[s] = find_job(s);
        if (stream_job[s] >= 0 && jobs[stream_job[s]].roots.size() > 0 && chance(90)) begin
          sent[s] = 1'b1;
          root_valid[s] <= 1'b1;
          root_pos[s] <= POS_W'(jobs[stream_job[s]].roots.pop_front());
          root_tag[s] <= TAG_W'(jobs[stream_job[s]].tag);
        end
      end
      begin
        int order [2];
        order = $urandom_range(0, 1) ? '{0, 1} : '{1, 0};
        foreach (order[i]) begin
          int s;
          s = order[i];
          if (stream_job[s] >= 0 && jobs[stream_job[s]].roots.size() == 0 && !sent[s]) begin
            int j;
            j = stream_job[s];
            res_valid <= 1'b1;
            res_ok <= jobs[j].ok;
            res_tag <= TAG_W'(jobs[j].tag);
            jobs[j].tag = -1;
            stream_job[s] = -1;
            break;
          end
        end
      end
      while (jobs.size() > 0 && jobs[0].tag < 0 && stream_job[0] != 0 && stream_job[1] != 0) begin
        void'(jobs.pop_front());
        if (stream_job[0] > 0) stream_job[0]--;
        if (stream_job[1] > 0) stream_job[1]--;
      end
    end
  end

  // Apply port on the reference's image of the slot
  int          apl_state;       // 0 idle, 1 positions, 2 result
  int          apl_id;
  int          apl_count;
  int          apl_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      apply_ready <= 1'b0;
      apply_pos_ready <= 1'b0;
      apply_res_valid <= 1'b0;
      apl_state = 0;
    end else begin
      if (apply_valid && apply_ready && apl_state == 0 && cur >= 0) begin
        apl_id = cur;
        apl_count = 0;
        apl_state = 1;
      end
      if (apply_pos_valid && apply_pos_ready && apl_state == 1) begin
        cr_image_flip(apl_id, int'(apply_pos));
        apl_count++;
        if (apply_pos_last) begin
          apl_state = 2;
          apl_wait = int'($urandom_range(3, 40));
        end
      end
      if (apply_res_valid && apply_res_ready) begin
        apply_res_valid <= 1'b0;
        apl_state = 0;
      end else if (apl_state == 2 && !apply_res_valid) begin
        if (apl_wait > 0) begin
          apl_wait--;
        end else begin
          apply_res_valid <= 1'b1;
          apply_res.slot <= SLOT_W'(sect[apl_id].slot);
          apply_res.ok <= 1'(cr_image_ok(apl_id));
          apply_res.bits <= 8'(apl_count);
        end
      end
      apply_ready <= chance(ready_pct);
      apply_pos_ready <= chance(ready_pct);
    end
  end

  function automatic bit slot_matches(int id);
    return 1'b1;
  endfunction
`else
  // DECODER POOL
  // The pool decodes the candidates and applies the winner on a slot buffer
  // that holds the centre read.
  logic [3:0]            wp_valid;
  logic [3:0]            wp_ready;
  word_req_t             wp_req [4];
  logic [3:0]            wp_rvalid;
  logic [AXI_DW-1:0]     wp_rdata [4];
  logic [3:0]            wp_p1_r;
  logic [AXI_DW-1:0]     wp_d1_r [4];
  logic [AXI_DW-1:0]     mem [NUM_SLOTS][SLOT_WORDS];
  logic [SLOT_W-1:0]     no_slot [NUM_QUEUES];
  int                    share;

  /* verilator lint_off PINCONNECTEMPTY */
  ilc_pool u_pool (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_weights         ({NUM_QUEUES{8'd1}}),
    .i_chase_share     (5'(share)),
    .i_slot_ctx        (slot_ctx),
    .i_discard         (discard),
    .i_dec_req         ('0),
    .i_dec_slot        (no_slot),
    .o_dec_grant       (),
    .o_dec_grant_q     (),
    .o_dec_res_valid   (),
    .i_dec_res_ready   (1'b1),
    .o_dec_res         (),
    .i_bg_req          (bg_req),
    .o_bg_grant        (bg_grant),
    .i_bg_synd         (bg_synd),
    .i_bg_slot         (bg_slot),
    .i_bg_tag          (bg_tag),
    .o_bg_root_valid   (root_valid),
    .o_bg_root_pos     (root_pos),
    .o_bg_root_tag     (root_tag),
    .o_bg_res_valid    (res_valid),
    .o_bg_res_ok       (res_ok),
    .o_bg_res_tag      (res_tag),
    .i_apply_valid     (apply_valid),
    .o_apply_ready     (apply_ready),
    .i_apply_slot      (apply_slot),
    .i_apply_pos_valid (apply_pos_valid),
    .o_apply_pos_ready (apply_pos_ready),
    .i_apply_pos       (apply_pos),
    .i_apply_pos_last  (apply_pos_last),
    .o_apply_res_valid (apply_res_valid),
    .i_apply_res_ready (apply_res_ready),
    .o_apply_res       (apply_res),
    .i_loc_req         (1'b0),
    .i_loc_q           ('0),
    .i_loc_slot        ('0),
    .o_loc_grant       (),
    .o_loc_synd_valid  (),
    .o_loc_synd_slot   (),
    .o_loc_synd        (),
    .o_loc_res_valid   (),
    .i_loc_res_ready   (1'b1),
    .o_loc_res         (),
    .i_apply2_valid    (1'b0),
    .o_apply2_ready    (),
    .i_apply2_slot     ('0),
    .i_apply2_pos_valid(1'b0),
    .o_apply2_pos_ready(),
    .i_apply2_pos      ('0),
    .i_apply2_pos_last (1'b0),
    .o_apply2_res_valid(),
    .i_apply2_res_ready(1'b1),
    .o_apply2_res      (),
    .i_mdec_req        (1'b0),
    .i_mdec            ('0),
    .o_mdec_grant      (),
    .o_mdec_res_valid  (),
    .i_mdec_res_ready  (1'b1),
    .o_mdec_res        (),
    .i_chk_valid       (1'b0),
    .o_chk_ready       (),
    .i_chk             ('0),
    .o_chk_res_valid   (),
    .i_chk_res_ready   (1'b1),
    .o_chk_res         (),
    .o_sread_valid     (),
    .i_sread_ready     (1'b1),
    .o_sread_slot      (),
    .i_sread_rvalid    (1'b0),
    .i_sread_data      ('0),
    .o_wp_valid        (wp_valid),
    .i_wp_ready        (wp_ready),
    .o_wp_req          (wp_req),
    .i_wp_rvalid       (wp_rvalid),
    .i_wp_rdata        (wp_rdata)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  initial begin
    if (!$value$plusargs("share=%d", share)) share = 16;
    foreach (no_slot[q]) no_slot[q] = '0;
  end

  // Word ports, reads two cycles after they are taken
  always @(posedge clk) begin
    if (!rst_n) begin
      wp_p1_r <= '0;
      wp_rvalid <= '0;
      wp_ready <= '0;
    end else begin
      for (int p = 0; p < 4; p++) begin
        wp_p1_r[p] <= 1'b0;
        if (wp_valid[p] && wp_ready[p]) begin
          if (wp_req[p].we) begin
            if (p >= 2) fail_msg($sformatf("write on recompute port %0d", p));
            mem[wp_req[p].slot][wp_req[p].word] = wp_req[p].wdata;
          end else begin
            wp_p1_r[p] <= 1'b1;
            wp_d1_r[p] <= mem[wp_req[p].slot][wp_req[p].word];
          end
        end
        wp_rvalid[p] <= wp_p1_r[p];
        wp_rdata[p] <= wp_d1_r[p];
        wp_ready[p] <= chance(ready_pct);
      end
    end
  end

  task automatic load_slot(int id, int slot);
    for (int w = 0; w < SLOT_WORDS; w++) mem[slot][w] = '0;
    for (int k = 0; k < cr_n(id) / 8; k++) mem[slot][k / 16][8*(k%16)+:8] = 8'(cr_code_byte(id, k));
  endtask

  // The slot must hold the centre read with the reference's positions flipped.
  function automatic bit slot_matches(int id);
    for (int k = 0; k < cr_n(id) / 8; k++) begin
      if (mem[sect[id].slot][k / 16][8*(k%16)+:8] != 8'(cr_expect_byte(id, k))) begin
        fail_msg($sformatf("slot %0d byte %0d: %02h, expected %02h", sect[id].slot, k,
                           mem[sect[id].slot][k / 16][8*(k%16)+:8], cr_expect_byte(id, k)));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

  // OUTCOME CHECK
  task automatic check_done(int id);
    int want_set [$];
    int got_set [$];
    int top;
    bit want_ok;
    top = 1 << sect[id].len;
    kind_seen[sect[id].kind]++;
    len_seen[sect[id].len]++;
    size_seen[sect[id].big]++;
    t_seen[int'(tsel_of(sect[id].t))]++;
    if (int'(done.slot) != sect[id].slot) fail_msg($sformatf("done for slot %0d, open slot %0d", done.slot, sect[id].slot));
    if (open_jobs != 0) fail_msg($sformatf("done with %0d candidates open", open_jobs));
    if (sect[id].drop_cycle >= 0) begin
      drops++;
      if (done.ok) fail_msg("discarded sector reported ok");
      if (sect[id].applied) fail_msg("discarded sector was applied");
      return;
    end
    for (int k = 1; k < top; k++) begin
      if (!sect[id].seen[k]) fail_msg($sformatf("pattern %0d never offered (L = %0d)", k, sect[id].len));
    end
    if (cr_win(id) == 0) begin
      nowins++;
      if (done.ok || done.bits != 0 || sect[id].applied || sect[id].reran) begin
        fail_msg($sformatf("no winner expected: ok %0b bits %0d applied %0b rerun %0b", done.ok, done.bits,
                           sect[id].applied, sect[id].reran));
      end
      return;
    end
    if (cr_tie(id)) ties++;
    if (cr_coincide(id)) coincides++;
    for (int k = 0; k < cr_nset(id); k++) want_set.push_back(cr_set(id, k));
    got_set = sect[id].applied_pos;
    want_set.sort();
    got_set.sort();
    want_ok = 1'(cr_exp_ok(id)) && (want_set.size() != 0);
    if (!sect[id].reran) fail_msg($sformatf("winner %0d was not decoded again", cr_win(id)));
    if (int'(u_dut.u_dist.best_tag_r) != cr_win(id) || int'(u_dut.u_dist.best_dist_r) != cr_win_dist(id)) begin
      fail_msg($sformatf("winner %0d at distance %0d, expected %0d at %0d", u_dut.u_dist.best_tag_r,
                         u_dut.u_dist.best_dist_r, cr_win(id), cr_win_dist(id)));
    end
    if (want_set.size() != 0 && got_set != want_set) begin
      fail_msg($sformatf("winner %0d (distance %0d): applied %p, expected %p", cr_win(id), cr_win_dist(id),
                         got_set, want_set));
    end
    if (done.ok !== want_ok || (want_set.size() != 0 && int'(done.bits) != want_set.size())) begin
      fail_msg($sformatf("winner %0d: ok %0b bits %0d, expected ok %0b bits %0d", cr_win(id), done.ok, done.bits,
                         want_ok, want_set.size()));
    end
    if (sect[id].applied) void'(slot_matches(id));
    if (done.ok) oks++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      done_ready <= 1'b0;
      cur = -1;
    end else begin
      if (done_valid && done_ready) begin
        if (cur < 0) begin
          fail_msg("done with no sector open");
        end else begin
          busy_cycles[sect[cur].len] += longint'(cycles - sect[cur].start_cycle);
          busy_count[sect[cur].len]++;
          check_done(cur);
          slot_owner[sect[cur].slot] = -1;
          sect[cur].open = 1'b0;
          cur = -1;
          finished++;
        end
      end
      done_ready <= chance(ready_pct);
    end
  end

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "mix";
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 40;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("grant=%d", grant_pct)) grant_pct = 50;
    if (!$value$plusargs("latency=%d", lat_max)) lat_max = 200;
    if (!$value$plusargs("discard=%d", discard_pct)) discard_pct = 10;
    if (!$value$plusargs("len=%d", fixed_len)) fixed_len = 0;
    if (!$value$plusargs("t=%d", fixed_t)) fixed_t = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 4_000_000;
    void'($urandom(seed));
    cr_seed(int'(seed));
    errors = 0;
    made = 0;
    finished = 0;
    ties = 0;
    coincides = 0;
    nowins = 0;
    drops = 0;
    oks = 0;
    soft_reads = 0;
    max_open = 0;
    produce = 1'b0;
    foreach (kind_seen[k]) kind_seen[k] = 0;
    foreach (len_seen[k]) len_seen[k] = 0;
    foreach (size_seen[k]) size_seen[k] = 0;
    foreach (t_seen[k]) t_seen[k] = 0;
    foreach (busy_cycles[k]) busy_cycles[k] = 0;
    foreach (busy_count[k]) busy_count[k] = 0;
    foreach (open_tag[k]) open_tag[k] = 1'b0;
    foreach (sect[s]) sect[s].open = 1'b0;
    foreach (slot_owner[s]) slot_owner[s] = -1;
    for (int s = 0; s < NUM_SLOTS; s++) slot_ctx[s] = '0;
    for (int s = 0; s < NUM_SOFT_SLOTS; s++) lrb[s] = '0;
    sread_data = '0;
    cr_rdata = '0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    produce = 1'b1;
    while (finished < sectors) @(posedge clk);
    repeat (50) @(posedge clk);
    if (cur >= 0 || open_jobs != 0) fail_msg("activity left after the last sector");

    $display("test %s: %0d sectors in %0d cycles, %0d ok, %0d without a winner, %0d discarded", test, finished,
             cycles, oks, nowins, drops);
    $display("winners tied on distance %0d, winners with a root on a flip %0d, soft reads %0d, most candidates open %0d",
             ties, coincides, soft_reads, max_open);
    $display("kinds %p, L %p, sizes %p, t %p", kind_seen, len_seen, size_seen, t_seen);
    for (int l = 1; l <= L_MAX; l++) begin
      if (busy_count[l] > 0) $display("  L = %0d: %0d cycles a sector on average", l, busy_cycles[l] / busy_count[l]);
    end
    if (test == "mix") begin
      for (int l = 1; l <= L_MAX; l++) if (len_seen[l] == 0) fail_msg($sformatf("no sector with L = %0d", l));
      if (size_seen[0] == 0 || size_seen[1] == 0) fail_msg("one sector size never ran");
      if (drops == 0) fail_msg("no sector was discarded");
      if (nowins == 0) fail_msg("no sector without a winner");
      if (ties == 0) fail_msg("no winner tied on distance");
      if (coincides == 0) fail_msg("no winner with a root on a flipped position");
    end
    if (oks == 0) fail_msg("no sector recovered");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) $fatal(1, "watchdog: no finish after %0d cycles", watchdog);
  end

endmodule
