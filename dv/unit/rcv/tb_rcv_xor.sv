// Directed unit testbench of the recovery controller's rebuild wait lists.
module tb_rcv_xor;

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
  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] rr_pend;
  logic [NUM_CHAN-1:0]   rr_valid;
  reread_t               rr [NUM_CHAN];
  logic [NUM_CHAN-1:0]   rr_drop_ready;
  logic [NUM_QUEUES-1:0] ss_req;
  logic [CHAN_W-1:0]     ss_chan [NUM_QUEUES];
  logic                  ss_free_valid;
  logic [SOFT_W-1:0]     ss_free_slot;
  logic [NUM_QUEUES-1:0] chase_req;
  logic [SLOT_W-1:0]     chase_slot [NUM_QUEUES];
  logic [SOFT_W-1:0]     chase_soft [NUM_QUEUES];
  logic                  chase_done_ready;
  logic [NUM_QUEUES-1:0] mw_req;
  logic [SLOT_W-1:0]     mw_slot [NUM_QUEUES];
  logic                  mev_valid;
  mbx_ev_t               mev;
  logic                  mdone_ready;
  logic                  rec_valid;
  rec_t                  rec;
  logic                  send_valid;
  sect_end_t             send;
  logic                  free_valid;
  logic [SLOT_W-1:0]     free_slot;
  logic                  rcvmark_valid;
  logic [SLOT_W-1:0]     rcvmark_slot;
  logic [XSHARE_W-1:0]   xor_share;
  logic [NUM_DIES-1:0]   xor_group [NUM_XOR_GROUPS];
  logic [NUM_QUEUES-1:0] xw_req;
  logic [SLOT_W-1:0]     xw_slot [NUM_QUEUES];
  logic                  xw_grant;
  logic [QUEUE_W-1:0]    xw_grant_q;
  logic                  xres_valid;
  logic                  xres_ready;
  xor_res_t              xres;

  ilc_rcv u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_q_aborting       (q_aborting),
    .i_chan_rst         (chan_rst),
    .i_slot_ctx         (slot_ctx),
    .i_chase_share      (5'd4),
    .i_xor_share        (xor_share),
    .i_xor_group        (xor_group),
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
    .i_rr_open          ('0),
    .o_rr_valid         (rr_valid),
    .o_rr               (rr),
    .i_rr_take          ('0),
    .i_rr_drop_valid    ('0),
    .o_rr_drop_ready    (rr_drop_ready),
    .i_rr_drop_slot     ('{default: '0}),
    .i_rr_drop_status   ('{default: ST_ABORTED}),
    .o_ss_req           (ss_req),
    .o_ss_chan          (ss_chan),
    .i_ss_grant         (1'b0),
    .i_ss_grant_q       ('0),
    .i_ss_grant_slot    ('0),
    .o_ss_free_valid    (ss_free_valid),
    .o_ss_free_slot     (ss_free_slot),
    .o_chase_req        (chase_req),
    .o_chase_slot       (chase_slot),
    .o_chase_soft       (chase_soft),
    .i_chase_grant      (1'b0),
    .i_chase_grant_q    ('0),
    .i_chase_done_valid (1'b0),
    .o_chase_done_ready (chase_done_ready),
    .i_chase_done       ('0),
    .o_mw_req           (mw_req),
    .o_mw_slot          (mw_slot),
    .i_mw_grant         (1'b0),
    .i_mw_grant_q       ('0),
    .i_mw_grant_ok      (1'b0),
    .o_mev_valid        (mev_valid),
    .o_mev              (mev),
    .i_mdone_valid      (1'b0),
    .o_mdone_ready      (mdone_ready),
    .i_mdone            ('0),
    .o_xw_req           (xw_req),
    .o_xw_slot          (xw_slot),
    .i_xw_grant         (xw_grant),
    .i_xw_grant_q       (xw_grant_q),
    .i_xres_valid       (xres_valid),
    .o_xres_ready       (xres_ready),
    .i_xres             (xres),
    .o_rec_valid        (rec_valid),
    .i_rec_ready        (1'b1),
    .o_rec              (rec),
    .o_send_valid       (send_valid),
    .i_send_ready       (1'b1),
    .o_send             (send),
    .o_free_valid       (free_valid),
    .o_free_slot        (free_slot),
    .o_rcvmark_valid    (rcvmark_valid),
    .o_rcvmark_slot     (rcvmark_slot)
  );

  localparam int TSLOTS = 32;  // slots used, so that job and sector name the slot

  string  test;
  int     seed;
  int     errors = 0;
  longint cycle = 0;

  // RECORDS
  int      n_end [TSLOTS];
  status_e end_status [TSLOTS];
  bit      end_rebuilt [TSLOTS];
  bit      end_recovered [TSLOTS];
  int      n_rec [TSLOTS];
  rec_t    rec_seen [TSLOTS];
  int      n_free [TSLOTS];
  int      n_mark [TSLOTS];
  int      n_grant [TSLOTS];
  int      grant_order [$];
  bit      joined [TSLOTS];

  function automatic void fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
  endfunction

  // POOL MODEL
  // Every decode request is granted and fails, one at a time.
  bit                dec_busy;
  logic [SLOT_W-1:0] dec_cur;
  bit                dec_ok [TSLOTS];

  always_comb begin
    dec_grant = 1'b0;
    dec_grant_q = '0;
    if (rst_n && !dec_busy) begin
      for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
        if (dec_req[q]) begin
          dec_grant = 1'b1;
          dec_grant_q = QUEUE_W'(q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_busy <= 1'b0;
      dec_res_valid <= 1'b0;
    end else begin
      if (dec_grant) begin
        dec_busy <= 1'b1;
        dec_cur <= dec_slot[dec_grant_q];
      end
      if (dec_busy && !dec_res_valid) begin
        dec_res_valid <= 1'b1;
        dec_res.slot <= dec_cur;
        dec_res.ok <= dec_ok[dec_cur];
        dec_res.bits <= 8'd3;
      end
      if (dec_res_valid && dec_res_ready) begin
        dec_res_valid <= 1'b0;
        dec_busy <= 1'b0;
      end
    end
  end

  // REBUILD MODEL
  // Grants as ilc_xor does: from a registered copy of XOR_SHARE, one rebuild
  // at a time, round-robin over the queues from the one after the last.
  logic [XSHARE_W-1:0] share_r;
  bit                  xor_en;
  bit                  xor_busy;
  logic [SLOT_W-1:0]   xor_slot;
  int                  rr_q;
  int                  xres_asked = 0;     // results asked for by the test
  bit                  xres_ok_ask;
  int                  xres_given;

  always_comb begin
    xw_grant = 1'b0;
    xw_grant_q = '0;
    if (rst_n && xor_en && !xor_busy && share_r != '0) begin
      for (int k = NUM_QUEUES - 1; k >= 0; k--) begin
        int q;
        q = (rr_q + k) % NUM_QUEUES;
        if (xw_req[q]) begin
          xw_grant = 1'b1;
          xw_grant_q = QUEUE_W'(q);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      share_r <= '0;
      xor_busy <= 1'b0;
      rr_q <= 0;
      xres_valid <= 1'b0;
      xres <= '0;
      xres_given <= 0;
    end else begin
      share_r <= xor_share;
      if (xw_grant) begin
        xor_busy <= 1'b1;
        xor_slot <= xw_slot[xw_grant_q];
        rr_q <= (int'(xw_grant_q) + 1) % NUM_QUEUES;
      end
      if (xor_busy && !xres_valid && xres_asked > xres_given) begin
        xres_valid <= 1'b1;
        xres.slot <= xor_slot;
        xres.ok <= xres_ok_ask;
      end
      if (xres_valid && xres_ready) begin
        xres_valid <= 1'b0;
        xor_busy <= 1'b0;
        xres_given <= xres_given + 1;
      end
    end
  end

  // Ends the rebuild in flight with its result.
  task automatic rebuild_end(input bit ok);
    wait (xor_busy);
    xres_ok_ask = ok;
    xres_asked++;
    wait (xres_given == xres_asked);
  endtask

  // MONITORS
  logic              grant_r;
  logic [QUEUE_W-1:0] grant_q_r;
  logic [SLOT_W-1:0] grant_slot_r;
  logic              grant2_r;
  logic [QUEUE_W-1:0] grant2_q_r;
  logic [SLOT_W-1:0] grant2_slot_r;
  int                share_zero_cycles;
  bit                writer_free_pend;
  logic [SLOT_W-1:0] writer_free_slot;

  always @(posedge clk) begin
    cycle++;
    wr_free_valid <= 1'b0;
    if (rst_n) begin
      if (send_valid) begin
        int s;
        s = int'(send.job);
        n_end[s]++;
        end_status[s] = send.status;
        end_rebuilt[s] = send.rebuilt;
        end_recovered[s] = send.recovered;
      end
      if (free_valid) n_free[free_slot]++;
      if (rcvmark_valid) n_mark[rcvmark_slot]++;
      if (rec_valid) begin
        n_rec[rec.slot]++;
        rec_seen[rec.slot] = rec;
        wr_free_valid <= 1'b1;
        wr_free_slot <= rec.slot;
      end
      if (xw_grant) begin
        int s;
        s = int'(xw_slot[xw_grant_q]);
        n_grant[s]++;
        grant_order.push_back(s);
        if (!joined[s]) fail($sformatf("rebuild grant of slot %0d, which never joined", s));
      end

      // Join handshake: the granted queue's request is low in the next
      // cycle, and the head it offers after that is another slot.
      if (grant_r && xw_req[grant_q_r]) fail($sformatf("queue %0d requests in the cycle after its grant", grant_q_r));
      if (grant2_r && xw_req[grant2_q_r] && xw_slot[grant2_q_r] == grant2_slot_r) begin
        fail($sformatf("slot %0d offered again after its grant", grant2_slot_r));
      end
      grant2_r <= grant_r;
      grant2_q_r <= grant_q_r;
      grant2_slot_r <= grant_slot_r;
      grant_r <= xw_grant;
      grant_q_r <= xw_grant_q;
      grant_slot_r <= xw_slot[xw_grant_q];

      // No request while the registered XOR_SHARE is zero
      if (xor_share == '0) share_zero_cycles++;
      else share_zero_cycles = 0;
      if (share_zero_cycles >= 2 && xw_req != '0) fail("rebuild request while XOR_SHARE is zero");
    end
  end

  // STIMULUS
  // Sector context of slot s: normal read with no retry, soft read, Chase or
  // mailbox, so a failed hard decode is the last step.
  task automatic set_ctx(input int s, input int q, input int gdie, input bit xen,
                         input kind_e kind = KIND_NORMAL);
    sect_ctx_t c;
    c = '0;
    c.job = JOB_W'(s);
    c.rel = SECT_W'(s);
    c.queue = QUEUE_W'(q);
    c.chan = CHAN_W'(gdie / DIES_PER_CHAN);
    c.die = DIE_W'(gdie % DIES_PER_CHAN);
    c.mode.kind = kind;
    c.mode.xor_en = xen;
    c.rkind = RK_NORMAL;
    slot_ctx[s] = c;
  endtask

  // First read of slot s with non-zero syndromes
  task automatic first_read(input int s);
    int c;
    c = int'(slot_ctx[s].chan);
    @(negedge clk);
    res_valid[c] = 1'b1;
    res[c].slot = SLOT_W'(s);
    res[c].rkind = RK_NORMAL;
    res[c].zero = 1'b0;
    res[c].meta_dbl = 1'b0;
    @(negedge clk);
    res_valid[c] = 1'b0;
  endtask

  task automatic settle(input int cycles = 30);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic set_share(input int value);
    @(negedge clk);
    xor_share = XSHARE_W'(value);
    settle(4);
  endtask

  function automatic void expect_end(int s, status_e status);
    if (n_end[s] != 1) fail($sformatf("slot %0d: %0d sector ends, expected one", s, n_end[s]));
    else if (end_status[s] != status || end_rebuilt[s] || end_recovered[s]) begin
      fail($sformatf("slot %0d ended %s rebuilt %0b recovered %0b, expected %s", s,
                     end_status[s].name(), end_rebuilt[s], end_recovered[s], status.name()));
    end
    if (n_free[s] != 1) fail($sformatf("slot %0d freed %0d times", s, n_free[s]));
    if (n_rec[s] != 0) fail($sformatf("slot %0d reached the writer", s));
  endfunction

  function automatic void expect_rebuilt(int s);
    if (n_rec[s] != 1) begin
      fail($sformatf("slot %0d reached the writer %0d times, expected once", s, n_rec[s]));
    end else if (!rec_seen[s].rebuilt || !rec_seen[s].recovered || rec_seen[s].bits != 0) begin
      fail($sformatf("slot %0d delivered rebuilt %0b recovered %0b bits %0d", s, rec_seen[s].rebuilt,
                     rec_seen[s].recovered, rec_seen[s].bits));
    end
    if (n_end[s] != 0 || n_free[s] != 0) fail($sformatf("slot %0d ended by the controller", s));
  endfunction

  // A waiting sector keeps its slot and its recovery mark.
  function automatic void expect_waiting(int s);
    if (n_end[s] != 0 || n_free[s] != 0 || n_rec[s] != 0) fail($sformatf("slot %0d left while waiting", s));
    if (n_mark[s] != 1) fail($sformatf("slot %0d marked %0d times", s, n_mark[s]));
    joined[s] = 1'b1;
  endfunction

  function automatic void expect_queue_head(int q, int s);
    if (!xw_req[q] || int'(xw_slot[q]) != s) begin
      fail($sformatf("queue %0d offers %0b slot %0d, expected slot %0d", q, xw_req[q], xw_slot[q], s));
    end
  endfunction

  // Groups: dies 0, 1 and 8 in group 0, group 1 holds dies 1 and 2 so that
  // die 2 is alone in it, group 3 holds dies 20 and 31.
  task automatic set_groups();
    xor_group[0] = 32'h0000_0103;
    xor_group[1] = 32'h0000_0006;
    xor_group[2] = 32'h0000_0000;
    xor_group[3] = 32'h8010_0000;
  endtask

  // TESTS
  // Who joins: only a failed normal read with XOR_EN on a grouped die.
  // Joined sectors of one queue are granted in their order.
  task automatic test_join();
    set_ctx(0, 0, 0, 1'b1);
    set_ctx(1, 1, 2, 1'b1);                  // alone in its group
    set_ctx(2, 2, 3, 1'b1);                  // in no group
    set_ctx(3, 3, 8, 1'b0);                  // XOR_EN clear
    set_ctx(4, 4, 1, 1'b1, KIND_SCRUB);
    set_ctx(5, 5, 8, 1'b1, KIND_META);
    set_ctx(6, 0, 20, 1'b1);
    set_ctx(7, 0, 31, 1'b1);
    set_ctx(8, 6, 1, 1'b1);
    for (int s = 0; s <= 8; s++) begin
      first_read(s);
      settle(12);
    end
    settle();
    expect_waiting(0);
    expect_waiting(6);
    expect_waiting(7);
    expect_waiting(8);
    for (int s = 1; s <= 5; s++) expect_end(s, ST_UNCORRECTABLE);
    expect_queue_head(0, 0);
    expect_queue_head(6, 8);
    if (xw_req != 8'h41) fail($sformatf("rebuild requests %b", xw_req));

    @(negedge clk);
    xor_en = 1'b1;
    repeat (4) begin
      rebuild_end(1'b1);
      settle(8);
    end
    settle();
    if (grant_order.size() != 4 || grant_order[0] != 0 || grant_order[1] != 8
        || grant_order[2] != 6 || grant_order[3] != 7) begin
      fail($sformatf("grant order %p, expected 0, 8, 6, 7", grant_order));
    end
    foreach (joined[s]) if (joined[s]) expect_rebuilt(s);
    if (xw_req != '0) fail("rebuild requests left");
  endtask

  // The three results: rebuilt, failed, and discarded during the rebuild.
  // A sector discarded while it waits leaves its list as aborted.
  task automatic test_results();
    set_ctx(10, 0, 0, 1'b1);
    set_ctx(11, 1, 1, 1'b1);
    set_ctx(12, 2, 8, 1'b1);
    set_ctx(13, 3, 20, 1'b1);
    set_ctx(14, 4, 8, 1'b1);
    for (int s = 10; s <= 14; s++) begin
      first_read(s);
      settle(12);
    end
    settle();
    for (int s = 10; s <= 14; s++) expect_waiting(s);

    @(negedge clk);
    xor_en = 1'b1;
    rebuild_end(1'b1);
    settle();
    expect_rebuilt(10);
    rebuild_end(1'b0);
    settle();
    expect_end(11, ST_UNCORRECTABLE);

    // Abort queue 2 while its sector is rebuilt, reset channel 2 while
    // slot 13 waits behind it.
    wait (xor_busy);
    @(negedge clk);
    xor_en = 1'b0;
    q_aborting[2] = 1'b1;
    chan_rst[2] = 1'b1;
    settle(6);
    if (!discard[12]) fail("slot 12 not discarded");
    settle();
    expect_end(13, ST_ABORTED);
    if (n_end[12] != 0) fail("slot 12 ended while the rebuild holds it");
    rebuild_end(1'b1);
    settle();
    expect_end(12, ST_ABORTED);
    @(negedge clk);
    q_aborting[2] = 1'b0;
    chan_rst[2] = 1'b0;
    xor_en = 1'b1;
    rebuild_end(1'b0);
    settle();
    expect_end(14, ST_UNCORRECTABLE);
    if (n_grant[13] != 0) fail("a discarded waiting slot was granted");
  endtask

  // XOR_SHARE at zero ends every waiting sector UNCORRECTABLE without a
  // grant, and a sector failing meanwhile ends without joining.
  task automatic test_flush();
    set_ctx(20, 0, 0, 1'b1);
    set_ctx(21, 0, 1, 1'b1);
    set_ctx(22, 0, 8, 1'b1);
    set_ctx(23, 5, 20, 1'b1);
    set_ctx(24, 5, 31, 1'b1);
    set_ctx(25, 1, 0, 1'b1);
    set_ctx(26, 1, 0, 1'b1);
    for (int s = 20; s <= 24; s++) begin
      first_read(s);
      settle(12);
    end
    settle();
    for (int s = 20; s <= 24; s++) expect_waiting(s);
    expect_queue_head(0, 20);
    expect_queue_head(5, 23);

    set_share(0);
    settle();
    for (int s = 20; s <= 24; s++) expect_end(s, ST_UNCORRECTABLE);
    first_read(25);
    settle();
    expect_end(25, ST_UNCORRECTABLE);

    set_share(16);
    first_read(26);
    settle();
    expect_waiting(26);
    @(negedge clk);
    xor_en = 1'b1;
    rebuild_end(1'b1);
    settle();
    expect_rebuilt(26);
    foreach (n_grant[s]) if (s != 26 && n_grant[s] != 0) fail($sformatf("slot %0d granted", s));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "xor_join";
    void'($urandom(seed));
    q_aborting = '0;
    chan_rst = '0;
    res_valid = '0;
    res = '{default: '0};
    xor_share = 5'd1;
    xor_en = 1'b0;
    set_groups();
    for (int s = 0; s < NUM_SLOTS; s++) slot_ctx[s] = '0;
    foreach (n_end[s]) begin
      n_end[s] = 0;
      n_rec[s] = 0;
      n_free[s] = 0;
      n_mark[s] = 0;
      n_grant[s] = 0;
      joined[s] = 1'b0;
      dec_ok[s] = 1'b0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    settle(4);
    case (test)
      "xor_join": test_join();
      "xor_results": test_results();
      "xor_flush": test_flush();
      default: fail($sformatf("unknown test %s", test));
    endcase
    settle();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
