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

  ilc_rcv u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_q_aborting    (q_aborting),
    .i_chan_rst      (chan_rst),
    .i_slot_ctx      (slot_ctx),
    .i_res_valid     (res_valid),
    .i_res           (res),
    .i_wr_free_valid (wr_free_valid),
    .i_wr_free_slot  (wr_free_slot),
    .o_discard       (discard),
    .o_dec_req       (dec_req),
    .o_dec_slot      (dec_slot),
    .i_dec_grant     (dec_grant),
    .i_dec_grant_q   (dec_grant_q),
    .i_dec_res_valid (dec_res_valid),
    .o_dec_res_ready (dec_res_ready),
    .i_dec_res       (dec_res),
    .o_rec_valid     (rec_valid),
    .i_rec_ready     (rec_ready),
    .o_rec           (rec),
    .o_send_valid    (send_valid),
    .i_send_ready    (send_ready),
    .o_send          (send),
    .o_free_valid    (free_valid),
    .o_free_slot     (free_slot),
    .o_rcvmark_valid (rcvmark_valid),
    .o_rcvmark_slot  (rcvmark_slot)
  );

  // KNOBS
  int     seed;
  string  test;
  int     p_res = 20;        // per channel and cycle
  int     p_zero = 40;
  int     p_scrub = 25;
  int     p_grant = 30;
  int     p_ok = 70;
  int     p_send_ready = 80;
  int     p_rec_ready = 70;
  int     p_abort = 0;       // per mille and cycle
  int     one_queue = 0;
  int     dec_lat_max = 30;
  int     events = 3000;
  int     res_gap = 12;
  longint last_res [NUM_CHAN] = '{default: -100};
  int     errors = 0;
  longint cycle = 0;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  // SCOREBOARD
  // Each slot's sector must end exactly once: by a sector end and a free from
  // the controller, or by a hand-over to the writer and the writer's free.
  typedef enum int {
    TS_FREE,
    TS_RCV,      // with the controller, not granted
    TS_DEC,      // granted to the pool
    TS_DECODED,  // result taken, outcome pending
    TS_WRITER,
    TS_ENDING    // freed or ended by the controller, the other half pending
  } tstate_e;

  tstate_e ts [NUM_SLOTS];
  bit      t_zero [NUM_SLOTS];
  bit      t_scrub [NUM_SLOTS];
  bit      t_dbl [NUM_SLOTS];
  bit      t_ok [NUM_SLOTS];
  bit      t_decoded [NUM_SLOTS];
  int      t_bits [NUM_SLOTS];
  bit      t_disc_acc [NUM_SLOTS];
  bit      t_cond [NUM_SLOTS];
  bit      t_freed [NUM_SLOTS];
  bit      t_sent [NUM_SLOTS];
  int      t_chan [NUM_SLOTS];
  int      t_seq [NUM_SLOTS];
  int      issued = 0;
  int      ended = 0;
  int      seq_next = 0;
  int      last_grant_seq [NUM_QUEUES][NUM_CHAN];
  int      dec_order [$];
  int      n_pass = 0;
  int      n_rec = 0;
  int      n_sent [16];
  int      n_same_cycle = 0;
  int      n_pushpop = 0;
  int      n_b2b = 0;
  int      n_drop = 0;

  function automatic int slot_queue(int s);
    return int'(slot_ctx[s].queue);
  endfunction

  // RESULT GENERATOR
  int pick_slot;

  function automatic int free_slot_any();
    int start;
    start = rand_range(0, NUM_SLOTS - 1);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (ts[(start + i) % NUM_SLOTS] == TS_FREE) return (start + i) % NUM_SLOTS;
    end
    return -1;
  endfunction

  // POOL MODEL
  typedef struct {
    int     slot;
    longint due;
  } pool_t;

  pool_t  pool_q [$];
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

  // WRITER MODEL
  typedef struct {
    int     slot;
    longint due;
  } wr_t;

  wr_t wr_q [$];

  // MAIN LOOP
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
    end else begin
      cycle++;

      // Discard flags follow the abort and reset conditions.
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (ts[s] != TS_FREE && !t_freed[s] && t_cond[s] && !discard[s]) begin
          fail($sformatf("slot %0d not discarded a cycle after its condition", s));
        end
        if (discard[s] && (ts[s] == TS_FREE || !t_cond[s])) begin
          fail($sformatf("discard flag on slot %0d without cause", s));
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (ts[s] != TS_FREE && !t_freed[s]
            && (q_aborting[slot_queue(s)] || chan_rst[slot_ctx[s].chan])) begin
          t_cond[s] = 1'b1;
        end
      end

      // Writer frees take effect in the cycle the controller sees them.
      if (wr_free_valid) begin
        ts[wr_free_slot] = TS_FREE;
        ended++;
      end

      // Controller frees.
      if (free_valid) begin
        int s;
        s = int'(free_slot);
        if (!(ts[s] inside {TS_RCV, TS_DECODED, TS_ENDING}) || t_freed[s]) begin
          fail($sformatf("controller freed slot %0d in state %0d", s, ts[s]));
        end
        t_freed[s] = 1'b1;
        if (ts[s] == TS_RCV && !t_zero[s]) n_drop++;
        if (t_sent[s]) begin
          ts[s] = TS_FREE;
          ended++;
        end else begin
          ts[s] = TS_ENDING;
        end
      end

      // Sector ends.
      if (send_valid && send_ready) begin
        int s;
        status_e natural;
        s = int'(send.job) + 64 * int'(send.rel);
        if (s >= NUM_SLOTS || t_sent[s] || !(ts[s] inside {TS_RCV, TS_DECODED, TS_ENDING})) begin
          fail($sformatf("sector end for job %0d rel %0d, slot %0d not ending", send.job, send.rel, s));
        end else begin
          if (t_zero[s]) begin
            natural = ST_OK;
          end else if (t_disc_acc[s] || !t_decoded[s]) begin
            natural = ST_ABORTED;
          end else if (!t_ok[s]) begin
            natural = ST_UNCORRECTABLE;
          end else begin
            natural = ST_OK;
          end
          if (send.status != natural && !(send.status == ST_ABORTED && t_cond[s])) begin
            fail($sformatf("slot %0d ended %0d, expected %0d", s, send.status, natural));
          end
          if (send.status == ST_OK
              && int'(send.bits) != (t_zero[s] ? 0 : t_bits[s])) begin
            fail($sformatf("slot %0d ended with %0d bits", s, send.bits));
          end
          if (send.status != ST_OK && send.bits != 0) begin
            fail($sformatf("slot %0d ended %0d with %0d bits", s, send.status, send.bits));
          end
          if (send.meta_dbl != t_dbl[s] || send.recovered) begin
            fail($sformatf("slot %0d meta_dbl %0b recovered %0b", s, send.meta_dbl, send.recovered));
          end
          n_sent[int'(send.status)]++;
          t_sent[s] = 1'b1;
          if (t_freed[s]) begin
            ts[s] = TS_FREE;
            ended++;
          end else begin
            ts[s] = TS_ENDING;
          end
        end
      end

      // Writer list.
      if (rec_valid && rec_ready) begin
        int s;
        s = int'(rec.slot);
        if (ts[s] != TS_DECODED || !t_ok[s] || t_scrub[s]) begin
          fail($sformatf("slot %0d handed to the writer in state %0d", s, ts[s]));
        end
        if (int'(rec.bits) != t_bits[s] || rec.recovered) begin
          fail($sformatf("slot %0d handed over with %0d bits", s, rec.bits));
        end
        if (dec_order.size() == 0) begin
          fail("writer list out of result order");
        end else begin
          while (dec_order.size() > 0 && dec_order[0] != s) void'(dec_order.pop_front());
          if (dec_order.size() == 0) begin
            fail($sformatf("slot %0d left the writer list out of order", s));
          end else begin
            void'(dec_order.pop_front());
          end
        end
        ts[s] = TS_WRITER;
        wr_q.push_back('{s, cycle + longint'(rand_range(1, 20))});
        n_rec++;
      end
      rec_ready <= chance(p_rec_ready);
      send_ready <= chance(p_send_ready);

      // Writer frees, one a cycle.
      wr_free_valid <= 1'b0;
      if (wr_q.size() > 0 && wr_q[0].due <= cycle) begin
        wr_t w;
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
        if (ts[s] != TS_RCV || t_zero[s] || slot_queue(s) != q) begin
          fail($sformatf("grant of queue %0d took slot %0d in state %0d", q, s, ts[s]));
        end
        if (t_seq[s] < last_grant_seq[q][t_chan[s]]) begin
          fail($sformatf("queue %0d granted slot %0d out of its channel's order", q, s));
        end
        last_grant_seq[q][t_chan[s]] = t_seq[s];
        ts[s] = TS_DEC;
        pool_q.push_back('{s, cycle + longint'(rand_range(1, dec_lat_max))});
        if (u_dut.u_list.i_push_valid && u_dut.u_list.i_push_list == 4'(q)
            && u_dut.u_list.head_r[q] == u_dut.u_list.tail_r[q]) begin
          n_pushpop++;
        end
      end
      grant_en <= chance(p_grant);
      grant_start <= rand_range(0, NUM_QUEUES - 1);

      if (dec_res_valid && dec_res_ready) begin
        int s;
        s = int'(dec_res.slot);
        ts[s] = TS_DECODED;
        t_ok[s] = dec_res.ok;
        t_decoded[s] = 1'b1;
        t_bits[s] = int'(dec_res.bits);
        t_disc_acc[s] = discard[s];
        if (dec_res.ok && !t_scrub[s]) dec_order.push_back(s);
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

      // New syndrome results, sometimes on every channel at once.
      res_valid <= '0;
      if (issued < events) begin
        bit all;
        int n;
        all = chance(5);
        n = 0;
        for (int c = 0; c < NUM_CHAN; c++) begin
          // A channel ends a sector at most every few hundred cycles; the
          // gap here is far shorter, to crowd the pipeline.
          if ((all || chance(p_res)) && cycle - last_res[c] >= res_gap) begin
            int s;
            s = free_slot_any();
            if (s >= 0 && issued < events) begin
              sect_ctx_t ctx;
              ctx = '0;
              ctx.job = JOB_W'(s % 64);
              ctx.rel = SECT_W'(s / 64);
              ctx.queue = QUEUE_W'(one_queue ? 0 : rand_range(0, NUM_QUEUES - 1));
              ctx.chan = CHAN_W'(c);
              ctx.mode.kind = chance(p_scrub) ? KIND_SCRUB : KIND_NORMAL;
              slot_ctx[s] = ctx;
              t_zero[s] = chance(p_zero);
              t_scrub[s] = (ctx.mode.kind == KIND_SCRUB);
              t_dbl[s] = chance(20);
              t_ok[s] = 1'b0;
              t_decoded[s] = 1'b0;
              t_bits[s] = 0;
              t_disc_acc[s] = 1'b0;
              t_cond[s] = 1'b0;
              t_freed[s] = 1'b0;
              t_sent[s] = 1'b0;
              t_chan[s] = c;
              t_seq[s] = seq_next++;
              res_valid[c] <= 1'b1;
              res[c].slot <= SLOT_W'(s);
              res[c].zero <= t_zero[s];
              res[c].meta_dbl <= t_dbl[s];
              if (t_zero[s] && !t_scrub[s]) begin
                ts[s] = TS_WRITER;
                wr_q.push_back('{s, cycle + longint'(rand_range(2, 40))});
                n_pass++;
              end else begin
                ts[s] = TS_RCV;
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
    if (cycle > 400_000) $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ts[s] = TS_FREE;
      slot_ctx[s] = '0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int c = 0; c < NUM_CHAN; c++) last_grant_seq[q][c] = -1;
    end
    for (int k = 0; k < 16; k++) n_sent[k] = 0;
    grant_start = 0;
    res = '{default: '0};
    dec_res = '0;
    wr_free_slot = '0;
    case (test)
      "abort": p_abort = 3;
      "pushpop": begin
        one_queue = 1;
        p_grant = 90;
        p_res = 15;
        p_zero = 10;
        dec_lat_max = 4;
      end
      "burst": begin
        p_res = 70;
        p_zero = 5;
        p_grant = 10;
        p_send_ready = 40;
      end
      default: p_abort = 1;
    endcase

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (issued >= events);
    begin
      longint start;
      start = cycle;
      while ((ended < issued) && cycle - start < 100000) @(posedge clk);
    end
    repeat (10) @(posedge clk);

    if (ended != issued) fail($sformatf("%0d of %0d sectors ended", ended, issued));
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (ts[s] != TS_FREE) fail($sformatf("slot %0d left in state %0d", s, ts[s]));
    end
    if (dec_req != '0 || rec_valid || send_valid) fail("lists not empty at the end");
    if (rcvmark_valid) fail("recovery mark raised");
    if (test == "random" && n_same_cycle == 0) fail("no cycle with four results");
    if (test == "pushpop" && n_pushpop == 0) fail("no push and pop on a one-entry list");
    if (test == "burst" && n_b2b == 0) fail("no back-to-back pushes onto one list");
    if (test == "abort" && n_drop == 0) fail("no discarded list head dropped");
    $display("%0d sectors: %0d pass, %0d to the writer list, ends OK %0d UNCORR %0d ABORTED %0d",
             issued, n_pass, n_rec, n_sent[ST_OK], n_sent[ST_UNCORRECTABLE], n_sent[ST_ABORTED]);
    $display("%0d four-result cycles, %0d push-pop on one entry, %0d back-to-back pushes, %0d drops",
             n_same_cycle, n_pushpop, n_b2b, n_drop);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
