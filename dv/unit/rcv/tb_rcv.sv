// Unit testbench of the recovery controller.
module tb;

  import ilc_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT PORTS
  logic [NUM_QUEUES-1:0] q_aborting;
  logic [NUM_CHAN-1:0]   chan_rst;
  sect_ctx_t             slot_ctx [NUM_SLOTS];
  logic [4:0]            chase_share;
  logic [NUM_CHAN-1:0]   res_valid;
  synd_res_t             res [NUM_CHAN];
  logic                  wr_free_valid;
  logic [SLOT_W-1:0]     wr_free_slot;
  logic [NUM_SLOTS-1:0]  discard;
  logic [NUM_QUEUES-1:0] dec_req;
  logic [SLOT_W-1:0]     dec_slot [NUM_QUEUES];
  logic                  dec_grant;
  logic [QUEUE_W-1:0]    dec_grant_q;
  logic                  dec_res_valid;
  logic                  dec_res_ready;
  dec_res_t              dec_res;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] rr_pend;
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] rr_open;
  logic [NUM_CHAN-1:0]   rr_valid;
  reread_t               rr [NUM_CHAN];
  logic [NUM_CHAN-1:0]   rr_take;
  logic [NUM_CHAN-1:0]   rr_drop_valid;
  logic [NUM_CHAN-1:0]   rr_drop_ready;
  logic [SLOT_W-1:0]     rr_drop_slot [NUM_CHAN];
  status_e               rr_drop_status [NUM_CHAN];
  logic [NUM_QUEUES-1:0] ss_req;
  logic [CHAN_W-1:0]     ss_chan [NUM_QUEUES];
  logic                  ss_grant;
  logic [QUEUE_W-1:0]    ss_grant_q;
  logic [SOFT_W-1:0]     ss_grant_slot;
  logic                  ss_free_valid;
  logic [SOFT_W-1:0]     ss_free_slot;
  logic [NUM_QUEUES-1:0] chase_req;
  logic [SLOT_W-1:0]     chase_slot [NUM_QUEUES];
  logic [SOFT_W-1:0]     chase_soft [NUM_QUEUES];
  logic                  chase_grant;
  logic [QUEUE_W-1:0]    chase_grant_q;
  logic                  chase_done_valid;
  logic                  chase_done_ready;
  chase_res_t            chase_done;
  logic                  rec_valid;
  logic                  rec_ready;
  rec_t                  rec;
  logic                  send_valid;
  logic                  send_ready;
  sect_end_t             send;
  logic                  free_valid;
  logic [SLOT_W-1:0]     free_slot;
  logic                  rcvmark_valid;
  logic [SLOT_W-1:0]     rcvmark_slot;
  logic [NUM_QUEUES-1:0] mw_req;
  logic [SLOT_W-1:0]     mw_slot [NUM_QUEUES];
  logic                  mw_grant;
  logic [QUEUE_W-1:0]    mw_grant_q;
  logic                  mw_grant_ok;
  logic                  mev_valid;
  mbx_ev_t               mev;
  logic                  mdone_valid;
  logic                  mdone_ready;
  mbx_done_t             mdone;

  // No die is grouped, so no sector joins a rebuild here.
  logic [XSHARE_W-1:0]   xor_share = 5'd1;
  logic [NUM_DIES-1:0]   xor_group [NUM_XOR_GROUPS] = '{default: '0};
  logic [NUM_QUEUES-1:0] xw_req;
  logic [SLOT_W-1:0]     xw_slot [NUM_QUEUES];
  logic                  xres_ready;

  ilc_rcv u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_q_aborting       (q_aborting),
    .i_chan_rst         (chan_rst),
    .i_slot_ctx         (slot_ctx),
    .i_chase_share      (chase_share),
    .i_res_valid        (res_valid),
    .i_res              (res),
    .i_wr_free_valid    (wr_free_valid),
    .i_wr_free_slot     (wr_free_slot),
    .o_discard          (discard),
    .o_dec_req          (dec_req),
    .o_dec_slot         (dec_slot),
    .i_dec_grant        (dec_grant),
    .i_dec_grant_q      (dec_grant_q),
    .i_dec_res_valid    (dec_res_valid),
    .o_dec_res_ready    (dec_res_ready),
    .i_dec_res          (dec_res),
    .o_rr_pend          (rr_pend),
    .i_rr_open          (rr_open),
    .o_rr_valid         (rr_valid),
    .o_rr               (rr),
    .i_rr_take          (rr_take),
    .i_rr_drop_valid    (rr_drop_valid),
    .o_rr_drop_ready    (rr_drop_ready),
    .i_rr_drop_slot     (rr_drop_slot),
    .i_rr_drop_status   (rr_drop_status),
    .o_ss_req           (ss_req),
    .o_ss_chan          (ss_chan),
    .i_ss_grant         (ss_grant),
    .i_ss_grant_q       (ss_grant_q),
    .i_ss_grant_slot    (ss_grant_slot),
    .o_ss_free_valid    (ss_free_valid),
    .o_ss_free_slot     (ss_free_slot),
    .o_chase_req        (chase_req),
    .o_chase_slot       (chase_slot),
    .o_chase_soft       (chase_soft),
    .i_chase_grant      (chase_grant),
    .i_chase_grant_q    (chase_grant_q),
    .i_chase_done_valid (chase_done_valid),
    .o_chase_done_ready (chase_done_ready),
    .i_chase_done       (chase_done),
    .o_mw_req           (mw_req),
    .o_mw_slot          (mw_slot),
    .i_mw_grant         (mw_grant),
    .i_mw_grant_q       (mw_grant_q),
    .i_mw_grant_ok      (mw_grant_ok),
    .o_mev_valid        (mev_valid),
    .o_mev              (mev),
    .i_mdone_valid      (mdone_valid),
    .o_mdone_ready      (mdone_ready),
    .i_mdone            (mdone),
    .i_xor_share        (xor_share),
    .i_xor_group        (xor_group),
    .o_xw_req           (xw_req),
    .o_xw_slot          (xw_slot),
    .i_xw_grant         (1'b0),
    .i_xw_grant_q       ('0),
    .i_xres_valid       (1'b0),
    .o_xres_ready       (xres_ready),
    .i_xres             ('0),
    .o_rec_valid        (rec_valid),
    .i_rec_ready        (rec_ready),
    .o_rec              (rec),
    .o_send_valid       (send_valid),
    .i_send_ready       (send_ready),
    .o_send             (send),
    .o_free_valid       (free_valid),
    .o_free_slot        (free_slot),
    .o_rcvmark_valid    (rcvmark_valid),
    .o_rcvmark_slot     (rcvmark_slot)
  );

  // KNOBS
  int     seed;
  string  test;
  int     p_res = 20;          // new sectors, per channel and cycle
  int     p_zero = 40;
  int     p_scrub = 25;
  int     p_grant = 30;
  int     p_ok = 70;
  int     p_send_ready = 80;
  int     p_rec_ready = 70;
  int     p_abort = 0;         // per mille and cycle
  int     one_queue = 0;
  int     dec_lat_max = 30;
  int     events = 3000;
  int     res_gap = 12;
  int     max_retries = 3;
  int     p_soft = 50;         // SOFT_BASE set
  int     p_chase_l = 60;      // CHASE_L set
  int     p_take = 60;
  int     p_open_flip = 10;
  int     rr_lat_max = 40;
  int     p_rr_zero = 30;
  int     p_rr_drop = 5;
  int     p_ss_grant = 40;
  int     p_chase_grant = 50;
  int     chase_lat_min = 1;
  int     chase_lat_max = 60;
  int     p_chase_ok = 50;
  int     p_mbx = 0;           // MBX_EN set
  int     p_mw_grant = 50;
  int     mbx_lat_min = 5;
  int     mbx_lat_max = 80;
  int     p_mdone_ready_stall = 0;
  int     mbx_cap [NUM_QUEUES];
  longint last_res [NUM_CHAN] = '{default: -100};
  int     errors = 0;
  longint cycle = 0;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // A broken controller fails every cycle, so the test stops after enough
  // errors to diagnose.
  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
    if (errors >= 200) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  // SECTOR MODEL
  // Each slot's sector follows the recovery flow. The model decides where
  // the sector must go at every result it hands over, and the controller's
  // pops, offers and ends are checked against that.
  typedef enum int {
    L_FREE,
    L_DECQ,      // decode list
    L_DEC,       // with the pool
    L_RRQ,       // re-read list of its die
    L_SEQ,       // re-read taken by the sequencer
    L_SSQ,       // soft-slot wait
    L_CHQ,       // Chase wait
    L_CHASE,     // with Chase
    L_WRQ,       // writer list
    L_WRITER,
    L_MWQ,       // mailbox wait
    L_MBX,       // handed to the mailbox by a fill
    L_END,       // the controller must end it
    L_ENDING     // freed by the controller, sector end pending
  } loc_e;

  typedef enum int {
    S_HARD,
    S_RETRY,
    S_CENTRE
  } step_e;

  loc_e    loc [NUM_SLOTS];
  step_e   step [NUM_SLOTS];
  int      row [NUM_SLOTS];
  int      held [NUM_SLOTS];        // soft slot held, -1 for none
  bit      scrub [NUM_SLOTS];
  bit      t_dbl [NUM_SLOTS];
  status_e e_status [NUM_SLOTS];
  int      e_bits [NUM_SLOTS];
  bit      e_rcv [NUM_SLOTS];
  bit      e_mark [NUM_SLOTS];
  int      marks [NUM_SLOTS];
  bit      t_cond [NUM_SLOTS];
  loc_e    disc_loc [NUM_SLOTS];
  bit      x_natural [NUM_SLOTS];   // natural status allowed at the sector end
  status_e x_status [NUM_SLOTS];
  int      x_bits [NUM_SLOTS];
  int      t_chan [NUM_SLOTS];
  int      t_seq [NUM_SLOTS];
  int      n_reread [NUM_SLOTS];
  bit      m_flag [NUM_SLOTS];      // holds a mailbox slot before the hand-over
  int      m_expect [NUM_SLOTS];    // mailbox news due: 0 none, 1 fill, 2 release
  bit      m_soft_ok [NUM_SLOTS];   // MDN_SOFT taken, soft slot may go
  longint  m_grant_cycle [NUM_SLOTS];
  bit      m_pend_ss [NUM_SLOTS];      // granted, not yet on the soft-wait list

  int      rr_fifo [NUM_DIES][$];
  int      ss_fifo [NUM_QUEUES][$];
  int      ch_fifo [NUM_QUEUES][$];
  int      mb_fifo [NUM_QUEUES][$];

  int      issued = 0;
  int      ended = 0;
  int      seq_next = 0;
  int      last_grant_seq [NUM_QUEUES][NUM_CHAN];
  int      n_pass = 0;
  int      n_rec = 0;
  int      n_recovered = 0;
  int      n_sent [16];
  int      n_same_cycle = 0;
  int      n_crowded = 0;
  int      n_pushpop = 0;
  int      n_b2b = 0;
  int      n_drop = 0;
  int      n_retry = 0;
  int      n_softread = 0;
  int      n_chase = 0;
  int      n_rr_drop = 0;
  int      n_disc_loc [16];
  int      n_busy_cycle = 0;
  int      n_end_during_chase = 0;
  int      max_chase_hold = 0;
  int      n_mbx_from_chase = 0;
  int      n_mbx_from_dec = 0;
  int      n_mgrant_ok = 0;
  int      n_mgrant_refused = 0;
  int      n_fill_clean = 0;
  int      n_fill_handover = 0;
  int      n_mdn_end [16];
  int      n_mdn_soft = 0;
  int      n_disc_mwq = 0;
  int      n_disc_fill = 0;
  int      n_disc_mbx = 0;
  int      n_fill_rrdrop = 0;
  int      n_mev_release = 0;
  int      n_end_during_mbx = 0;
  int      n_granted_push = 0;

  function automatic int slot_queue(int s);
    return int'(slot_ctx[s].queue);
  endfunction

  function automatic int slot_die(int s);
    return int'(slot_ctx[s].chan) * DIES_PER_CHAN + int'(slot_ctx[s].die);
  endfunction

  function automatic int free_slot_any();
    int start;
    start = rand_range(0, NUM_SLOTS - 1);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (loc[(start + i) % NUM_SLOTS] == L_FREE) return (start + i) % NUM_SLOTS;
    end
    return -1;
  endfunction

  function automatic void fifo_remove(int s);
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int i = rr_fifo[d].size() - 1; i >= 0; i--) if (rr_fifo[d][i] == s) rr_fifo[d].delete(i);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int i = ss_fifo[q].size() - 1; i >= 0; i--) if (ss_fifo[q][i] == s) ss_fifo[q].delete(i);
      for (int i = ch_fifo[q].size() - 1; i >= 0; i--) if (ch_fifo[q][i] == s) ch_fifo[q].delete(i);
      for (int i = mb_fifo[q].size() - 1; i >= 0; i--) if (mb_fifo[q][i] == s) mb_fifo[q].delete(i);
    end
  endfunction

  function automatic bit mbx_ok(int s);
    return slot_ctx[s].mode.mbx_en && slot_ctx[s].mode.soft_base != 0;
  endfunction

  // A failed centre read waits for a mailbox slot after giving back its
  // soft slot.
  function automatic void to_mailbox(int s);
    loc[s] = L_MWQ;
    mb_fifo[slot_queue(s)].push_back(s);
  endfunction

  // Step after a failed decode of a normal read.
  function automatic void after_failure(int s);
    mode_t m;
    m = slot_ctx[s].mode;
    if (step[s] == S_HARD) e_mark[s] = 1'b1;
    if (step[s] != S_CENTRE && row[s] + 1 <= int'(m.retries)) begin
      loc[s] = L_RRQ;
      row[s] = row[s] + 1;
      rr_fifo[slot_die(s)].push_back(s);
    end else if (step[s] != S_CENTRE && m.soft_base != 0) begin
      loc[s] = L_SSQ;
      ss_fifo[slot_queue(s)].push_back(s);
    end else if (step[s] == S_CENTRE && m.chase_l != 0 && chase_share != 0) begin
      loc[s] = L_CHQ;
      ch_fifo[slot_queue(s)].push_back(s);
    end else if (step[s] == S_CENTRE && mbx_ok(s)) begin
      to_mailbox(s);
      n_mbx_from_dec++;
    end else begin
      loc[s] = L_END;
      e_status[s] = ST_UNCORRECTABLE;
      e_bits[s] = 0;
    end
  endfunction

  function automatic void to_writer(int s, bit recovered, int bits);
    loc[s] = L_WRQ;
    e_rcv[s] = recovered;
    e_bits[s] = bits;
  endfunction

  // The first entry of a model list that is not discarded is the one a
  // grant or take pops, and every entry ahead of it must be discarded.
  function automatic bit fifo_pick(int kind, int idx, int s, string what);
    int f[$];
    bit found;
    case (kind)
      0: f = rr_fifo[idx];
      1: f = ss_fifo[idx];
      2: f = ch_fifo[idx];
      default: f = mb_fifo[idx];
    endcase
    found = 1'b0;
    for (int i = 0; i < f.size() && !found; i++) begin
      if (f[i] == s) begin
        f.delete(i);
        found = 1'b1;
      end else if (!discard[f[i]]) begin
        fail($sformatf("%s popped slot %0d ahead of slot %0d", what, s, f[i]));
      end
    end
    if (!found) fail($sformatf("%s popped slot %0d, which is not waiting there", what, s));
    case (kind)
      0: rr_fifo[idx] = f;
      1: ss_fifo[idx] = f;
      2: ch_fifo[idx] = f;
      default: mb_fifo[idx] = f;
    endcase
    return found;
  endfunction

  // POOL MODEL
  typedef struct {
    int     slot;
    longint due;
  } pend_t;

  pend_t  pool_q [$];
  int     grant_start;
  bit     grant_en;

  always_comb begin
    dec_grant = 1'b0;
    dec_grant_q = '0;
    if (grant_en && rst_n) begin
      for (int k = 0; k < NUM_QUEUES; k++) begin
        int q;
        q = (grant_start + k) % NUM_QUEUES;
        if (!dec_grant && dec_req[q]) begin
          dec_grant = 1'b1;
          dec_grant_q = QUEUE_W'(q);
        end
      end
    end
  end

  // SOFT-SLOT GRANTOR
  // A queue's head takes its channel's reserved soft slot, else a shared one.
  logic [NUM_SOFT_SLOTS-1:0] ss_free_r;
  int                        ss_holder [NUM_SOFT_SLOTS];
  bit                        ss_en;
  int                        ss_start;

  always_comb begin
    ss_grant = 1'b0;
    ss_grant_q = '0;
    ss_grant_slot = '0;
    if (ss_en && rst_n) begin
      for (int k = 0; k < NUM_QUEUES; k++) begin
        int q;
        q = (ss_start + k) % NUM_QUEUES;
        if (!ss_grant && ss_req[q]) begin
          if (ss_free_r[ss_chan[q]]) begin
            ss_grant = 1'b1;
            ss_grant_q = QUEUE_W'(q);
            ss_grant_slot = SOFT_W'(ss_chan[q]);
          end else begin
            for (int i = SOFT_RSV; i < NUM_SOFT_SLOTS; i++) begin
              if (!ss_grant && ss_free_r[i]) begin
                ss_grant = 1'b1;
                ss_grant_q = QUEUE_W'(q);
                ss_grant_slot = SOFT_W'(i);
              end
            end
          end
        end
      end
    end
  end

  // CHASE MODEL
  // One sector at a time, for a random and sometimes very long time.
  bit     chase_busy;
  int     chase_cur;
  longint chase_due;
  longint chase_start_cycle;
  bit     chase_en;
  int     chase_start;

  always_comb begin
    chase_grant = 1'b0;
    chase_grant_q = '0;
    if (chase_en && !chase_busy && rst_n) begin
      for (int k = 0; k < NUM_QUEUES; k++) begin
        int q;
        q = (chase_start + k) % NUM_QUEUES;
        if (!chase_grant && chase_req[q]) begin
          chase_grant = 1'b1;
          chase_grant_q = QUEUE_W'(q);
        end
      end
    end
  end

  // MAILBOX MODEL
  // Four mailbox slots granted under per-queue caps. A queue with cap 0 is
  // answered with a refusal. After a fill the model copies for a while,
  // answers MDN_SOFT, holds the sector and ends it with a random status.
  typedef struct {
    int     slot;
    longint due;
    bit     soft_sent;
    status_e status;
    int     bits;
  } mjob_t;

  int     mbx_owner [NUM_MBX];      // buffer slot, -1 for a free mailbox slot
  int     mbx_used [NUM_QUEUES];
  bit     mw_en;
  int     mw_start;
  mjob_t  mjobs [$];
  bit     mdone_busy;

  always_comb begin
    mw_grant = 1'b0;
    mw_grant_q = '0;
    mw_grant_ok = 1'b0;
    if (mw_en && rst_n) begin
      bit free_any;
      free_any = 1'b0;
      for (int m = 0; m < NUM_MBX; m++) if (mbx_owner[m] < 0) free_any = 1'b1;
      for (int k = 0; k < NUM_QUEUES; k++) begin
        int q;
        q = (mw_start + k) % NUM_QUEUES;
        if (!mw_grant && mw_req[q]) begin
          if (mbx_cap[q] == 0) begin
            mw_grant = 1'b1;
            mw_grant_q = QUEUE_W'(q);
          end else if (mbx_used[q] < mbx_cap[q] && free_any) begin
            mw_grant = 1'b1;
            mw_grant_q = QUEUE_W'(q);
            mw_grant_ok = 1'b1;
          end
        end
      end
    end
  end

  function automatic int mbx_of(int s);
    for (int m = 0; m < NUM_MBX; m++) if (mbx_owner[m] == s) return m;
    return -1;
  endfunction

  function automatic void mbx_free(int s);
    int m;
    m = mbx_of(s);
    if (m < 0) begin
      fail($sformatf("mailbox slot of slot %0d freed twice", s));
    end else begin
      mbx_owner[m] = -1;
      mbx_used[slot_queue(s)]--;
    end
  endfunction

  // SEQUENCER MODEL
  // Re-reads are taken in the offer cycle and answer after a delay with a
  // result or a drop.
  typedef struct {
    int     slot;
    int     chan;
    longint due;
  } seq_t;

  seq_t   seq_q [$];
  seq_t   drop_q [$];
  bit     take_en [NUM_CHAN];

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) rr_take[c] = rr_valid[c] && take_en[c] && rst_n;
  end

  // WRITER MODEL
  pend_t wr_q [$];

  // ONE CYCLE
  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= '0;
      wr_free_valid <= 1'b0;
      dec_res_valid <= 1'b0;
      send_ready <= 1'b0;
      rec_ready <= 1'b0;
      grant_en <= 1'b0;
      q_aborting <= '0;
      chan_rst <= '0;
      rr_drop_valid <= '0;
      chase_done_valid <= 1'b0;
      ss_en <= 1'b0;
      chase_en <= 1'b0;
      ss_free_r <= '1;
      rr_open <= '0;
      mw_en <= 1'b0;
      mdone_valid <= 1'b0;
    end else begin
      bit [NUM_CHAN-1:0] port_used;
      cycle++;
      port_used = '0;

      // Discard flags follow the abort and reset conditions.
      for (int s = 0; s < NUM_SLOTS; s++) begin
        bit live;
        live = !(loc[s] inside {L_FREE, L_ENDING});
        if (live && t_cond[s] && !discard[s]) begin
          fail($sformatf("slot %0d not discarded a cycle after its condition", s));
        end
        if (discard[s] && (!live || !t_cond[s])) begin
          fail($sformatf("discard flag on slot %0d without cause", s));
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (!(loc[s] inside {L_FREE, L_ENDING})
            && (q_aborting[slot_queue(s)] || chan_rst[slot_ctx[s].chan])) begin
          if (!t_cond[s]) disc_loc[s] = loc[s];
          t_cond[s] = 1'b1;
        end
      end

      // Writer frees take effect in the cycle the controller sees them.
      if (wr_free_valid) begin
        loc[wr_free_slot] = L_FREE;
        ended++;
      end

      // Recovery marks.
      if (rcvmark_valid) begin
        int s;
        s = int'(rcvmark_slot);
        marks[s]++;
        if (marks[s] > 1 || !e_mark[s]) fail($sformatf("slot %0d marked %0d times", s, marks[s]));
      end

      // Soft-slot releases.
      if (ss_free_valid) begin
        int h;
        h = ss_holder[ss_free_slot];
        if (h < 0) begin
          fail($sformatf("soft slot %0d released while free", ss_free_slot));
        end else if (!(loc[h] inside {L_WRQ, L_MWQ} || (loc[h] == L_MBX && m_soft_ok[h])
                       || (free_valid && int'(free_slot) == h))) begin
          fail($sformatf("soft slot %0d released by slot %0d in place %0d", ss_free_slot, h, loc[h]));
        end else begin
          ss_holder[ss_free_slot] = -1;
          held[h] = -1;
          ss_free_r[ss_free_slot] <= 1'b1;
        end
      end

      // Controller frees.
      if (free_valid) begin
        int s;
        s = int'(free_slot);
        if (held[s] >= 0) begin
          fail($sformatf("slot %0d ended holding soft slot %0d", s, held[s]));
          ss_holder[held[s]] = -1;
          held[s] = -1;
        end
        if (m_flag[s] || m_expect[s] != 0) begin
          if (!(mev_valid && mev.kind == MEV_RELEASE && int'(mev.slot) == s)) begin
            fail($sformatf("slot %0d ended holding a mailbox slot without MEV_RELEASE", s));
          end
          if (t_cond[s] && m_flag[s]) begin
            if (loc[s] == L_MBX) n_disc_fill++;
            else if (loc[s] inside {L_SSQ, L_RRQ}) n_disc_fill++;
          end
        end
        if (loc[s] == L_END) begin
          x_natural[s] = 1'b1;
          x_status[s] = e_status[s];
          x_bits[s] = e_bits[s];
        end else if (t_cond[s] && (loc[s] inside {L_DECQ, L_RRQ, L_SSQ, L_CHQ, L_WRQ, L_MWQ})) begin
          x_natural[s] = 1'b0;
          if (loc[s] inside {L_RRQ, L_SSQ, L_CHQ, L_MWQ}) n_drop++;
          if (loc[s] == L_MWQ) n_disc_mwq++;
        end else if (t_cond[s] && loc[s] == L_MBX && m_expect[s] == 1) begin
          x_natural[s] = 1'b0;
          m_expect[s] = 2;
        end else begin
          fail($sformatf("controller ended slot %0d in place %0d", s, loc[s]));
          x_natural[s] = 1'b0;
        end
        if (e_mark[s] && marks[s] == 0 && !t_cond[s]) begin
          fail($sformatf("slot %0d failed hard decode but was never marked", s));
        end
        fifo_remove(s);
        m_pend_ss[s] = 1'b0;
        loc[s] = L_ENDING;
        if (t_cond[s]) n_disc_loc[int'(disc_loc[s])]++;
        if (chase_busy && slot_queue(s) != slot_queue(chase_cur)) n_end_during_chase++;
        for (int m = 0; m < NUM_MBX; m++) begin
          if (mbx_owner[m] >= 0 && mbx_owner[m] != s && slot_queue(mbx_owner[m]) != slot_queue(s)
              && loc[mbx_owner[m]] == L_MBX) begin
            n_end_during_mbx++;
            break;
          end
        end
      end

      // Mailbox news. A release also ends the model's flag; a fill hands
      // the sector over.
      if (mev_valid) begin
        int s;
        s = int'(mev.slot);
        if (mev.kind == MEV_FILL) begin
          if (m_expect[s] != 1 || !m_flag[s]) begin
            fail($sformatf("MEV_FILL for slot %0d, expected %0d, flag %0b", s, m_expect[s], m_flag[s]));
          end else if (held[s] < 0 || int'(mev.soft_slot) != held[s]) begin
            fail($sformatf("MEV_FILL for slot %0d names soft slot %0d, holds %0d", s, mev.soft_slot, held[s]));
          end else begin
            mjob_t j;
            j.slot = s;
            j.due = cycle + longint'(rand_range(mbx_lat_min, mbx_lat_max));
            j.soft_sent = 1'b0;
            j.status = ST_OK;
            j.bits = 0;
            mjobs.push_back(j);
            n_fill_handover++;
          end
          m_flag[s] = 1'b0;
          m_expect[s] = 0;
        end else begin
          if (!m_flag[s] || !(m_expect[s] == 2 || (free_valid && int'(free_slot) == s))) begin
            fail($sformatf("MEV_RELEASE for slot %0d, expected %0d, flag %0b", s, m_expect[s], m_flag[s]));
          end
          if (m_flag[s]) mbx_free(s);
          m_flag[s] = 1'b0;
          m_expect[s] = 0;
          n_mev_release++;
        end
      end

      // Sector ends.
      if (send_valid && send_ready) begin
        int s;
        s = int'(send.job) + 64 * int'(send.rel);
        if (s >= NUM_SLOTS || loc[s] != L_ENDING) begin
          fail($sformatf("sector end for job %0d rel %0d, slot %0d not ending", send.job, send.rel, s));
        end else begin
          bit good;
          good = (x_natural[s] && send.status == x_status[s])
                 || (t_cond[s] && send.status == ST_ABORTED);
          if (!good) begin
            fail($sformatf("slot %0d ended %0d, expected %0d (natural %0b, discarded %0b)",
                           s, send.status, x_status[s], x_natural[s], t_cond[s]));
          end
          if (int'(send.bits) != ((x_natural[s] && send.status == x_status[s]) ? x_bits[s] : 0)) begin
            fail($sformatf("slot %0d ended %0d with %0d bits", s, send.status, send.bits));
          end
          if (send.meta_dbl != t_dbl[s] || send.recovered) begin
            fail($sformatf("slot %0d meta_dbl %0b recovered %0b", s, send.meta_dbl, send.recovered));
          end
          n_sent[int'(send.status)]++;
          loc[s] = L_FREE;
          ended++;
        end
      end

      // Writer list.
      if (rec_valid && rec_ready) begin
        int s;
        s = int'(rec.slot);
        if (loc[s] != L_WRQ) begin
          fail($sformatf("slot %0d handed to the writer from place %0d", s, loc[s]));
        end else if (int'(rec.bits) != e_bits[s] || rec.recovered != e_rcv[s]) begin
          fail($sformatf("slot %0d handed over with %0d bits recovered %0b, expected %0d %0b",
                         s, rec.bits, rec.recovered, e_bits[s], e_rcv[s]));
        end
        if (held[s] >= 0) fail($sformatf("slot %0d delivered holding a soft slot", s));
        if (m_flag[s] || m_expect[s] != 0) fail($sformatf("slot %0d delivered before its mailbox news", s));
        if (e_mark[s] && marks[s] == 0 && !t_cond[s]) begin
          fail($sformatf("slot %0d failed hard decode but was never marked", s));
        end
        loc[s] = L_WRITER;
        wr_q.push_back('{s, cycle + longint'(rand_range(1, 20))});
        n_rec++;
        if (rec.recovered) n_recovered++;
      end
      rec_ready <= chance(p_rec_ready);
      send_ready <= chance(p_send_ready);

      // Writer frees, one a cycle.
      wr_free_valid <= 1'b0;
      if (wr_q.size() > 0 && wr_q[0].due <= cycle) begin
        pend_t w;
        w = wr_q.pop_front();
        wr_free_valid <= 1'b1;
        wr_free_slot <= SLOT_W'(w.slot);
      end

      // Pool grants and results.
      if (dec_grant) begin
        int s;
        int q;
        q = int'(dec_grant_q);
        s = int'(dec_slot[q]);
        if (loc[s] != L_DECQ || slot_queue(s) != q) begin
          fail($sformatf("grant of queue %0d took slot %0d in place %0d", q, s, loc[s]));
        end
        if (t_seq[s] < last_grant_seq[q][t_chan[s]]) begin
          fail($sformatf("queue %0d granted slot %0d out of its channel's order", q, s));
        end
        last_grant_seq[q][t_chan[s]] = t_seq[s];
        loc[s] = L_DEC;
        pool_q.push_back('{s, cycle + longint'(rand_range(1, dec_lat_max))});
        if (u_dut.u_list.i_push_valid && int'(u_dut.u_list.i_push_list) == q
            && u_dut.u_list.head_r[q] == u_dut.u_list.tail_r[q]) begin
          n_pushpop++;
        end
      end
      grant_en <= chance(p_grant);
      grant_start <= rand_range(0, NUM_QUEUES - 1);

      if (dec_res_valid && dec_res_ready) begin
        int s;
        s = int'(dec_res.slot);
        if (loc[s] != L_DEC) fail($sformatf("decode result for slot %0d in place %0d", s, loc[s]));
        if (scrub[s]) begin
          loc[s] = L_END;
          e_status[s] = dec_res.ok ? ST_OK : ST_UNCORRECTABLE;
          e_bits[s] = dec_res.ok ? int'(dec_res.bits) : 0;
        end else if (dec_res.ok) begin
          to_writer(s, step[s] != S_HARD, int'(dec_res.bits));
        end else begin
          after_failure(s);
        end
        void'(pool_q.pop_front());
      end
      if (!dec_res_valid || dec_res_ready) begin
        if (pool_q.size() > 0 && pool_q[0].due <= cycle) begin
          dec_res_valid <= 1'b1;
          dec_res.slot <= SLOT_W'(pool_q[0].slot);
          dec_res.ok <= chance(p_ok);
          dec_res.bits <= 8'(rand_range(0, 72));
        end else begin
          dec_res_valid <= 1'b0;
        end
      end

      // Soft grants.
      if (ss_grant) begin
        int q;
        int s;
        q = int'(ss_grant_q);
        s = -1;
        for (int i = 0; i < ss_fifo[q].size() && s < 0; i++) begin
          if (!discard[ss_fifo[q][i]]) s = ss_fifo[q][i];
        end
        if (s < 0) begin
          fail($sformatf("soft grant of queue %0d with no sector waiting", q));
        end else begin
          void'(fifo_pick(1, q, s, "soft grant"));
          if (int'(ss_chan[q]) != int'(slot_ctx[s].chan)) fail($sformatf("soft request of queue %0d shows the wrong channel", q));
          if (!ss_free_r[ss_grant_slot] || ss_holder[ss_grant_slot] >= 0) fail("bench granted a held soft slot");
          ss_free_r[ss_grant_slot] <= 1'b0;
          ss_holder[ss_grant_slot] = s;
          held[s] = int'(ss_grant_slot);
          loc[s] = L_RRQ;
          rr_fifo[slot_die(s)].push_back(s);
        end
      end
      ss_en <= chance(p_ss_grant);
      ss_start <= rand_range(0, NUM_QUEUES - 1);

      // Chase grants and results.
      if (chase_grant) begin
        int q;
        int s;
        q = int'(chase_grant_q);
        s = int'(chase_slot[q]);
        if (loc[s] != L_CHQ || slot_queue(s) != q) begin
          fail($sformatf("Chase grant of queue %0d took slot %0d in place %0d", q, s, loc[s]));
        end else begin
          void'(fifo_pick(2, q, s, "Chase grant"));
        end
        if (discard[s]) fail($sformatf("Chase granted discarded slot %0d", s));
        if (held[s] < 0 || int'(chase_soft[q]) != held[s]) begin
          fail($sformatf("Chase request of slot %0d names soft slot %0d, holds %0d", s, chase_soft[q], held[s]));
        end
        loc[s] = L_CHASE;
        chase_busy <= 1'b1;
        chase_cur = s;
        chase_start_cycle = cycle;
        chase_due = cycle + longint'(rand_range(chase_lat_min, chase_lat_max));
        n_chase++;
      end
      chase_en <= chance(p_chase_grant);
      chase_start <= rand_range(0, NUM_QUEUES - 1);

      if (chase_done_valid && chase_done_ready) begin
        int s;
        s = int'(chase_done.slot);
        if (chase_done.ok) to_writer(s, 1'b1, int'(chase_done.bits));
        else if (mbx_ok(s)) begin
          to_mailbox(s);
          n_mbx_from_chase++;
        end else begin
          loc[s] = L_END;
          e_status[s] = ST_UNCORRECTABLE;
          e_bits[s] = 0;
        end
        if (int'(cycle - chase_start_cycle) > max_chase_hold) max_chase_hold = int'(cycle - chase_start_cycle);
        chase_busy <= 1'b0;
        chase_done_valid <= 1'b0;
      end else if (chase_busy && !chase_done_valid && chase_due <= cycle) begin
        chase_done_valid <= 1'b1;
        chase_done.slot <= SLOT_W'(chase_cur);
        chase_done.ok <= chance(p_chase_ok);
        chase_done.bits <= 8'(rand_range(0, 78));
      end
      if (chase_busy) n_busy_cycle++;

      // Mailbox grants.
      if (mw_grant) begin
        int q;
        int s;
        q = int'(mw_grant_q);
        s = int'(mw_slot[q]);
        if (loc[s] != L_MWQ || slot_queue(s) != q) begin
          fail($sformatf("mailbox grant of queue %0d took slot %0d in place %0d", q, s, loc[s]));
        end else begin
          void'(fifo_pick(3, q, s, "mailbox grant"));
          if (discard[s]) fail($sformatf("mailbox grant shown for discarded slot %0d", s));
          if (held[s] >= 0) fail($sformatf("slot %0d waits for a mailbox slot holding soft slot %0d", s, held[s]));
          if (mw_grant_ok) begin
            int m;
            m = mbx_of(-1);
            mbx_owner[m] = s;
            mbx_used[q]++;
            m_flag[s] = 1'b1;
            m_grant_cycle[s] = cycle;
            loc[s] = L_SSQ;
            m_pend_ss[s] = 1'b1;
            n_mgrant_ok++;
          end else begin
            loc[s] = L_END;
            e_status[s] = ST_UNCORRECTABLE;
            e_bits[s] = 0;
            n_mgrant_refused++;
          end
        end
      end
      // A granted sector joins the soft-wait list in the order in which the
      // controller takes the grant into its pipeline, as other entries do
      // when their results are taken, because the grant waits there.
      if (u_dut.pick_mgr && m_pend_ss[u_dut.mwq_head.slot]) begin
        int s;
        s = int'(u_dut.mwq_head.slot);
        if (loc[s] == L_SSQ) ss_fifo[slot_queue(s)].push_back(s);
        m_pend_ss[s] = 1'b0;
        n_granted_push++;
      end
      mw_en <= chance(p_mw_grant);
      mw_start <= rand_range(0, NUM_QUEUES - 1);

      // Mailbox answers: MDN_SOFT after the copy, MDN_END later.
      if (mdone_valid && mdone_ready) begin
        int s;
        s = int'(mdone.slot);
        if (loc[s] != L_MBX) fail($sformatf("mailbox answer for slot %0d in place %0d", s, loc[s]));
        for (int i = 0; i < mjobs.size(); i++) begin
          if (mjobs[i].slot == s) begin
            if (mdone.kind == MDN_SOFT) begin
              mjobs[i].soft_sent = 1'b1;
              mjobs[i].due = cycle + longint'(rand_range(mbx_lat_min, mbx_lat_max));
              m_soft_ok[s] = 1'b1;
              n_mdn_soft++;
            end else begin
              mjobs.delete(i);
              mbx_free(s);
              m_soft_ok[s] = 1'b0;
              n_mdn_end[int'(mdone.status)]++;
              if (t_cond[s]) n_disc_mbx++;
              if (mdone.status == ST_OK) begin
                to_writer(s, 1'b1, int'(mdone.bits));
              end else begin
                loc[s] = L_END;
                e_status[s] = mdone.status;
                e_bits[s] = 0;
              end
            end
            break;
          end
        end
        mdone_valid <= 1'b0;
      end else if (!mdone_valid) begin
        for (int i = 0; i < mjobs.size(); i++) begin
          if (mjobs[i].due <= cycle) begin
            int s;
            s = mjobs[i].slot;
            mdone_valid <= 1'b1;
            mdone.slot <= SLOT_W'(s);
            mdone.bits <= '0;
            mdone.status <= ST_OK;
            if (!mjobs[i].soft_sent) begin
              mdone.kind <= MDN_SOFT;
            end else begin
              mdone.kind <= MDN_END;
              if (discard[s]) begin
                mdone.status <= ST_ABORTED;
              end else begin
                case (rand_range(0, 2))
                  0: begin
                    mdone.status <= ST_OK;
                    mdone.bits <= 8'(rand_range(1, MBX_POS_MAX));
                  end
                  1: mdone.status <= ST_UNCORRECTABLE;
                  default: mdone.status <= ST_MBX_TIMEOUT;
                endcase
              end
            end
            break;
          end
        end
      end

      // Re-read offers and takes.
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (rr_valid[c]) begin
          int s;
          int d;
          sect_ctx_t want;
          reread_t got;
          got = rr[c];
          s = int'(got.slot);
          d = c * DIES_PER_CHAN + int'(got.ctx.die);
          want = slot_ctx[s];
          if (loc[s] != L_RRQ || slot_die(s) != d || int'(slot_ctx[s].chan) != c) begin
            fail($sformatf("channel %0d offers slot %0d in place %0d", c, s, loc[s]));
          end else begin
            want.rkind = (held[s] >= 0) ? RK_SOFT : RK_RETRY;
            if (got.ctx != want) fail($sformatf("offer of slot %0d has the wrong context", s));
            if (!rr_open[c][got.ctx.die]) fail($sformatf("offer of slot %0d to a closed die", s));
            if (!rr_pend[c][got.ctx.die]) fail($sformatf("offer of slot %0d from a die with nothing pending", s));
            if (discard[s]) fail($sformatf("offer of discarded slot %0d", s));
            if (held[s] >= 0) begin
              if (got.ctx.rkind != RK_SOFT || int'(got.soft_slot) != held[s]
                  || got.rowsel != slot_ctx[s].mode.soft_base) begin
                fail($sformatf("soft offer of slot %0d names soft slot %0d, holds %0d", s, got.soft_slot, held[s]));
              end
            end else if (got.ctx.rkind != RK_RETRY || int'(got.rowsel) != row[s]) begin
              fail($sformatf("retry offer of slot %0d at row %0d, expected %0d", s, got.rowsel, row[s]));
            end
            if (rr_take[c]) begin
              void'(fifo_pick(0, d, s, "re-read take"));
              loc[s] = L_SEQ;
              n_reread[s]++;
              if (held[s] >= 0) n_softread++;
              else n_retry++;
              seq_q.push_back('{s, c, cycle + longint'(rand_range(3, rr_lat_max))});
            end
          end
        end
        take_en[c] <= chance(p_take);
        for (int d = 0; d < DIES_PER_CHAN; d++) begin
          if (chance(p_open_flip)) rr_open[c][d] <= !rr_open[c][d];
        end
      end

      // Re-read drops.
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (rr_drop_valid[c] && rr_drop_ready[c]) begin
          int s;
          s = int'(rr_drop_slot[c]);
          loc[s] = L_END;
          e_status[s] = rr_drop_status[c];
          e_bits[s] = 0;
          if (m_flag[s]) n_fill_rrdrop++;
          rr_drop_valid[c] <= 1'b0;
          n_rr_drop++;
        end else if (!rr_drop_valid[c]) begin
          for (int i = 0; i < drop_q.size(); i++) begin
            if (drop_q[i].chan == c) begin
              rr_drop_valid[c] <= 1'b1;
              rr_drop_slot[c] <= SLOT_W'(drop_q[i].slot);
              case (rand_range(0, 2))
                0: rr_drop_status[c] <= ST_CHANNEL_RESET;
                1: rr_drop_status[c] <= ST_ABORTED;
                default: rr_drop_status[c] <= ST_NAND_TIMEOUT;
              endcase
              drop_q.delete(i);
              break;
            end
          end
        end
      end

      // Cycles in which grants, takes and results meet.
      if (int'(dec_grant) + int'(ss_grant) + int'(chase_grant) + int'(rr_take != '0)
          + int'(rec_valid && rec_ready) + int'(res_valid != '0) + int'(dec_res_valid)
          + int'(chase_done_valid) + int'(rr_drop_valid != '0) >= 4) begin
        n_crowded++;
      end

      // Back-to-back pushes onto one list.
      if (u_dut.p3_push_r && u_dut.p2_valid_r && u_dut.p3_push_nxt
          && u_dut.p3_list_nxt == u_dut.p3_list_r) begin
        n_b2b++;
      end

      // Aborts and channel resets come and go.
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (q_aborting[q]) begin
          if (chance(2)) q_aborting[q] <= 1'b0;
        end else if (($urandom % 1000) < p_abort) begin
          q_aborting[q] <= 1'b1;
        end
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (chan_rst[c]) begin
          if (chance(3)) chan_rst[c] <= 1'b0;
        end else if (($urandom % 2000) < p_abort) begin
          chan_rst[c] <= 1'b1;
        end
      end

      // Syndrome results: re-read answers first, then new sectors.
      res_valid <= '0;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (cycle - last_res[c] >= res_gap) begin
          for (int i = 0; i < seq_q.size(); i++) begin
            if (seq_q[i].chan == c && seq_q[i].due <= cycle) begin
              int s;
              s = seq_q[i].slot;
              seq_q.delete(i);
              if (chance(p_rr_drop) || (discard[s] && chance(50))) begin
                drop_q.push_back('{s, c, 0});
              end else begin
                bit zero;
                bit centre;
                zero = chance(p_rr_zero);
                centre = (held[s] >= 0);
                t_dbl[s] = chance(20);
                t_seq[s] = seq_next++;
                res_valid[c] <= 1'b1;
                res[c].slot <= SLOT_W'(s);
                res[c].rkind <= centre ? RK_CENTRE : RK_RETRY;
                res[c].zero <= zero;
                res[c].meta_dbl <= t_dbl[s];
                step[s] = centre ? S_CENTRE : S_RETRY;
                if (m_flag[s] && !centre) fail($sformatf("flagged slot %0d re-read without a soft slot", s));
                if (zero) begin
                  to_writer(s, 1'b1, 0);
                  if (m_flag[s]) begin
                    m_expect[s] = 2;
                    n_fill_clean++;
                  end
                end else if (m_flag[s]) begin
                  loc[s] = L_MBX;
                  m_expect[s] = 1;
                end else begin
                  loc[s] = L_DECQ;
                end
                last_res[c] = cycle;
                port_used[c] = 1'b1;
              end
              break;
            end
          end
        end
      end

      if (issued < events) begin
        bit all;
        int n;
        all = chance(5);
        n = 0;
        for (int c = 0; c < NUM_CHAN; c++) begin
          // A channel ends a sector at most every few hundred cycles; the
          // gap here is far shorter, to crowd the pipeline.
          if ((all || chance(p_res)) && cycle - last_res[c] >= res_gap && !port_used[c]) begin
            int s;
            s = free_slot_any();
            if (s >= 0 && issued < events) begin
              sect_ctx_t ctx;
              bit zero;
              ctx = '0;
              ctx.job = JOB_W'(s % 64);
              ctx.rel = SECT_W'(s / 64);
              ctx.queue = QUEUE_W'(one_queue ? 0 : rand_range(0, NUM_QUEUES - 1));
              ctx.chan = CHAN_W'(c);
              ctx.die = DIE_W'(rand_range(0, DIES_PER_CHAN - 1));
              ctx.row = ROW_W'($urandom);
              ctx.ptype = PTYPE_W'(rand_range(0, NUM_PTYPES - 1));
              ctx.mode.kind = chance(p_scrub) ? KIND_SCRUB : KIND_NORMAL;
              ctx.mode.retries = ROWSEL_W'(rand_range(0, max_retries));
              ctx.mode.soft_base = chance(p_soft) ? ROWSEL_W'(rand_range(1, 15)) : '0;
              ctx.mode.soft5 = chance(50);
              ctx.mode.chase_l = chance(p_chase_l) ? 3'(rand_range(1, 6)) : '0;
              ctx.mode.mbx_en = (p_mbx > 0) ? chance(p_mbx) : 1'b0;
              ctx.rkind = RK_NORMAL;
              slot_ctx[s] = ctx;
              zero = chance(p_zero);
              scrub[s] = (ctx.mode.kind == KIND_SCRUB);
              t_dbl[s] = chance(20);
              step[s] = S_HARD;
              row[s] = 0;
              held[s] = -1;
              e_mark[s] = 1'b0;
              marks[s] = 0;
              t_cond[s] = 1'b0;
              t_chan[s] = c;
              t_seq[s] = seq_next++;
              n_reread[s] = 0;
              m_flag[s] = 1'b0;
              m_expect[s] = 0;
              m_soft_ok[s] = 1'b0;
              m_grant_cycle[s] = -1;
              m_pend_ss[s] = 1'b0;
              res_valid[c] <= 1'b1;
              res[c].slot <= SLOT_W'(s);
              res[c].rkind <= RK_NORMAL;
              res[c].zero <= zero;
              res[c].meta_dbl <= t_dbl[s];
              if (zero && !scrub[s]) begin
                loc[s] = L_WRITER;
                wr_q.push_back('{s, cycle + longint'(rand_range(2, 40))});
                n_pass++;
              end else if (zero) begin
                loc[s] = L_END;
                e_status[s] = ST_OK;
                e_bits[s] = 0;
              end else begin
                loc[s] = L_DECQ;
              end
              issued++;
              last_res[c] = cycle;
              n++;
            end
          end
        end
        if (n == NUM_CHAN) n_same_cycle++;
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > 1_000_000) $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    for (int s = 0; s < NUM_SLOTS; s++) begin
      loc[s] = L_FREE;
      held[s] = -1;
      marks[s] = 0;
      slot_ctx[s] = '0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int c = 0; c < NUM_CHAN; c++) last_grant_seq[q][c] = -1;
    end
    for (int k = 0; k < 16; k++) begin
      n_sent[k] = 0;
      n_disc_loc[k] = 0;
    end
    for (int i = 0; i < NUM_SOFT_SLOTS; i++) ss_holder[i] = -1;
    for (int m = 0; m < NUM_MBX; m++) mbx_owner[m] = -1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      mbx_used[q] = 0;
      mbx_cap[q] = 1 + q % 3;
    end
    mbx_cap[NUM_QUEUES-1] = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      m_flag[s] = 1'b0;
      m_expect[s] = 0;
      m_soft_ok[s] = 1'b0;
      m_grant_cycle[s] = -1;
      m_pend_ss[s] = 1'b0;
    end
    for (int k = 0; k < 16; k++) n_mdn_end[k] = 0;
    mw_start = 0;
    mdone = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      take_en[c] = 1'b0;
      rr_drop_slot[c] = '0;
      rr_drop_status[c] = ST_ABORTED;
    end
    grant_start = 0;
    ss_start = 0;
    chase_start = 0;
    chase_busy = 1'b0;
    chase_cur = 0;
    res = '{default: '0};
    dec_res = '0;
    chase_done = '0;
    wr_free_slot = '0;
    chase_share = 5'd4;
    case (test)
      "abort": begin
        p_abort = 3;
        p_ok = 40;
        p_chase_grant = 5;
        chase_lat_max = 300;
        p_ss_grant = 5;
        p_soft = 80;
        p_chase_l = 90;
        max_retries = 2;
      end
      "pushpop": begin
        one_queue = 1;
        p_grant = 90;
        p_res = 15;
        p_zero = 10;
        dec_lat_max = 4;
        p_ss_grant = 90;
        p_take = 90;
      end
      "burst": begin
        p_res = 70;
        p_zero = 5;
        p_grant = 10;
        p_send_ready = 40;
      end
      "recover": begin
        p_ok = 20;
        p_zero = 10;
        p_scrub = 5;
        max_retries = 5;
        p_soft = 80;
        p_chase_l = 80;
        p_rr_zero = 15;
        p_rr_drop = 3;
        chase_share = (seed % 3 == 0) ? 5'd0 : 5'd16;
      end
      "chase": begin
        p_ok = 30;
        p_zero = 10;
        p_scrub = 0;
        max_retries = 1;
        p_soft = 90;
        p_chase_l = 30;
        p_rr_zero = 5;
        p_rr_drop = 0;
        chase_lat_min = 500;
        chase_lat_max = 3000;
        p_chase_ok = 50;
        events = 600;
      end
      "mbx", "mbx_nochase", "mbx_abort", "mbx_slow": begin
        p_mbx = 85;
        p_ok = 25;
        p_zero = 10;
        p_scrub = 5;
        max_retries = 1;
        p_soft = 90;
        p_chase_l = 50;
        p_rr_zero = 20;
        p_rr_drop = 8;
        chase_lat_max = 40;
        events = 2000;
        if (test == "mbx_nochase") chase_share = 5'd0;
        if (test == "mbx_abort") begin
          p_abort = 3;
          p_mw_grant = 10;
          mbx_lat_max = 400;
        end
        if (test == "mbx_slow") begin
          p_rr_drop = 0;
          mbx_lat_min = 500;
          mbx_lat_max = 3000;
          events = 800;
        end
      end
      default: p_abort = 1;
    endcase
    $display("test %s seed %0d CHASE_SHARE %0d", test, seed, chase_share);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (issued >= events);
    begin
      longint start;
      start = cycle;
      while ((ended < issued) && cycle - start < 400000) @(posedge clk);
    end
    repeat (10) @(posedge clk);

    if (ended != issued) fail($sformatf("%0d of %0d sectors ended", ended, issued));
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (loc[s] != L_FREE) fail($sformatf("slot %0d left in place %0d", s, loc[s]));
    end
    if (dec_req != '0 || rec_valid || send_valid || rr_valid != '0 || rr_pend != '0
        || ss_req != '0 || chase_req != '0 || mw_req != '0 || mdone_valid) begin
      fail("lists not empty at the end");
    end
    if (ss_free_r != '1) fail($sformatf("soft slots %b not released", ~ss_free_r));
    for (int m = 0; m < NUM_MBX; m++) begin
      if (mbx_owner[m] >= 0) fail($sformatf("mailbox slot %0d still held by slot %0d", m, mbx_owner[m]));
    end
    if (test.substr(0, 2) == "mbx") begin
      if (n_mgrant_ok == 0 || n_mgrant_refused == 0) fail("no mailbox grant or no refusal");
      if (n_fill_clean == 0 || n_fill_handover == 0) fail("no clean fill or no hand-over");
      if (n_mdn_soft == 0) fail("no MDN_SOFT");
      if (test inside {"mbx", "mbx_nochase"} && (n_mdn_end[ST_OK] == 0 || n_mdn_end[ST_UNCORRECTABLE] == 0
                                 || n_mdn_end[ST_MBX_TIMEOUT] == 0)) begin
        fail("not every MDN_END status seen");
      end
      if (n_mbx_from_dec == 0) fail("no mailbox entry after a failed centre read");
      if (chase_share != 0 && n_mbx_from_chase == 0) fail("no mailbox entry after Chase");
      if (chase_share == 0 && n_chase != 0) fail("Chase ran with CHASE_SHARE 0");
    end
    if (test inside {"mbx", "mbx_nochase"} && n_fill_rrdrop == 0) fail("no re-read drop during a fill");
    if (test == "mbx_abort") begin
      if (n_disc_mwq == 0) fail("no sector discarded while waiting for a mailbox slot");
      if (n_disc_fill == 0) fail("no sector discarded in its fill");
      if (n_disc_mbx == 0 || n_mdn_end[ST_ABORTED] == 0) fail("no sector discarded with the mailbox");
    end
    if (test == "mbx_slow" && n_end_during_mbx < 100) begin
      fail($sformatf("only %0d sectors of other queues ended while the mailbox held one", n_end_during_mbx));
    end
    if (test == "random" && n_same_cycle == 0) fail("no cycle with four results");
    if (test inside {"random", "pushpop"} && n_crowded == 0) fail("no cycle with four kinds of event");
    if (test == "pushpop" && n_pushpop == 0) fail("no push and pop on a one-entry list");
    if (test == "burst" && n_b2b == 0) fail("no back-to-back pushes onto one list");
    if (test == "abort") begin
      if (n_drop == 0) fail("no discarded list head dropped");
      if (n_disc_loc[L_SSQ] == 0) fail("no sector discarded while waiting for a soft slot");
      if (n_disc_loc[L_RRQ] == 0) fail("no sector discarded in a re-read list");
      if (n_disc_loc[L_SEQ] == 0) fail("no sector discarded during its re-read");
      if (n_disc_loc[L_CHQ] == 0) fail("no sector discarded while waiting for Chase");
      if (n_disc_loc[L_CHASE] == 0) fail("no sector discarded in Chase");
    end
    if (test inside {"random", "recover"}) begin
      if (n_retry == 0 || n_softread == 0) fail("no retry or no soft read");
      if (chase_share != 0 && n_chase == 0) fail("no Chase");
      if (chase_share == 0 && n_chase != 0) fail("Chase ran with CHASE_SHARE 0");
    end
    if (test == "chase" && (n_chase == 0 || n_end_during_chase < 100)) begin
      fail($sformatf("only %0d sectors of other queues ended while Chase held one", n_end_during_chase));
    end
    $display("%0d sectors: %0d pass, %0d to the writer list (%0d recovered), ends OK %0d UNCORR %0d ABORTED %0d CHRST %0d NTO %0d",
             issued, n_pass, n_rec, n_recovered, n_sent[ST_OK], n_sent[ST_UNCORRECTABLE],
             n_sent[ST_ABORTED], n_sent[ST_CHANNEL_RESET], n_sent[ST_NAND_TIMEOUT]);
    $display("%0d retry reads, %0d soft sets, %0d Chase runs (longest %0d cycles, %0d other-queue ends meanwhile), %0d re-read drops",
             n_retry, n_softread, n_chase, max_chase_hold, n_end_during_chase, n_rr_drop);
    $display("%0d four-result cycles, %0d crowded cycles, %0d push-pop on one entry, %0d back-to-back pushes, %0d list drops",
             n_same_cycle, n_crowded, n_pushpop, n_b2b, n_drop);
    $display("discarded in: soft wait %0d, re-read list %0d, re-read %0d, Chase wait %0d, Chase %0d, decode %0d",
             n_disc_loc[L_SSQ], n_disc_loc[L_RRQ], n_disc_loc[L_SEQ], n_disc_loc[L_CHQ],
             n_disc_loc[L_CHASE], n_disc_loc[L_DEC]);
    $display("mailbox: %0d entries after Chase, %0d after a centre read, %0d grants, %0d refusals, %0d clean fills, %0d hand-overs, %0d MDN_SOFT, MDN_END OK %0d UNCORR %0d TIMEOUT %0d ABORTED %0d",
             n_mbx_from_chase, n_mbx_from_dec, n_mgrant_ok, n_mgrant_refused, n_fill_clean,
             n_fill_handover, n_mdn_soft, n_mdn_end[ST_OK], n_mdn_end[ST_UNCORRECTABLE],
             n_mdn_end[ST_MBX_TIMEOUT], n_mdn_end[ST_ABORTED]);
    $display("mailbox: %0d releases, discarded in wait %0d, in fill %0d, with the mailbox %0d, %0d fill re-read drops, %0d other-queue ends meanwhile, %0d granted pushes",
             n_mev_release, n_disc_mwq, n_disc_fill, n_disc_mbx, n_fill_rrdrop, n_end_during_mbx,
             n_granted_push);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
