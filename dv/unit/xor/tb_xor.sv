// Unit testbench of the XOR rebuild unit.
module tb;

  import ilc_pkg::*;

  // Every model below answers well within this many cycles
  localparam int TB_K = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT PORTS
  logic         [XSHARE_W-1:0] xor_share;
  logic         [NUM_DIES-1:0] xor_group      [NUM_XOR_GROUPS];
  logic         [NUM_CHAN-1:0] chan_reset;
  sect_ctx_t                   slot_ctx       [NUM_SLOTS];
  logic        [NUM_SLOTS-1:0] discard;
  logic       [NUM_QUEUES-1:0] xw_req;
  logic           [SLOT_W-1:0] xw_slot        [NUM_QUEUES];
  logic                        xw_grant;
  logic          [QUEUE_W-1:0] xw_grant_q;
  logic         [NUM_CHAN-1:0] mr_valid;
  xor_read_t                   mr;
  logic                        cancel;
  logic           [XNUM_W-1:0] cancel_num;
  logic         [NUM_CHAN-1:0] ask_valid;
  logic         [NUM_CHAN-1:0] ask_ready;
  xor_ask_t                    ask            [NUM_CHAN];
  logic         [NUM_CHAN-1:0] grant_valid;
  xor_grant_t                  grant;
  logic         [NUM_CHAN-1:0] mend_valid;
  xor_mend_t                   mend           [NUM_CHAN];
  logic         [NUM_CHAN-1:0] msynd_valid;
  xor_synd_t                   msynd          [NUM_CHAN];
  logic                        mdec_req;
  xor_dec_t                    mdec;
  logic                        mdec_grant;
  logic                        mdec_res_valid;
  logic                        mdec_res_ready;
  xor_dec_res_t                mdec_res;
  logic                        chk_valid;
  logic                        chk_ready;
  xor_dec_t                    chk;
  logic                        chk_res_valid;
  logic                        chk_res_ready;
  xor_dec_res_t                chk_res;
  logic                        xres_valid;
  logic                        xres_ready;
  xor_res_t                    xres;
  logic                        lease_on;
  logic           [BANK_W-1:0] lease_bank;
  logic         [NUM_CHAN-1:0] lease_ask;
  logic         [NUM_CHAN-1:0] lease_grant;
  logic         [NUM_CHAN-1:0] bank_use;
  logic         [NUM_CHAN-1:0] mlast;
  xor_status_t                 status;
  logic                        count_valid;
  logic          [QUEUE_W-1:0] count_queue;
  logic                        count_ok;

  ilc_xor #(
      .BOUND_K(TB_K)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_xor_share     (xor_share),
      .i_xor_group     (xor_group),
      .i_chan_reset    (chan_reset),
      .i_slot_ctx      (slot_ctx),
      .i_discard       (discard),
      .i_xw_req        (xw_req),
      .i_xw_slot       (xw_slot),
      .o_xw_grant      (xw_grant),
      .o_xw_grant_q    (xw_grant_q),
      .o_mr_valid      (mr_valid),
      .o_mr            (mr),
      .o_cancel        (cancel),
      .o_cancel_num    (cancel_num),
      .i_ask_valid     (ask_valid),
      .o_ask_ready     (ask_ready),
      .i_ask           (ask),
      .o_grant_valid   (grant_valid),
      .o_grant         (grant),
      .i_mend_valid    (mend_valid),
      .i_mend          (mend),
      .i_msynd_valid   (msynd_valid),
      .i_msynd         (msynd),
      .o_mdec_req      (mdec_req),
      .o_mdec          (mdec),
      .i_mdec_grant    (mdec_grant),
      .i_mdec_res_valid(mdec_res_valid),
      .o_mdec_res_ready(mdec_res_ready),
      .i_mdec_res      (mdec_res),
      .o_chk_valid     (chk_valid),
      .i_chk_ready     (chk_ready),
      .o_chk           (chk),
      .i_chk_res_valid (chk_res_valid),
      .o_chk_res_ready (chk_res_ready),
      .i_chk_res       (chk_res),
      .o_xres_valid    (xres_valid),
      .i_xres_ready    (xres_ready),
      .o_xres          (xres),
      .o_lease_on      (lease_on),
      .o_lease_bank    (lease_bank),
      .i_lease_ask     (lease_ask),
      .o_lease_grant   (lease_grant),
      .i_bank_use      (bank_use),
      .i_mlast         (mlast),
      .o_status        (status),
      .o_count_valid   (count_valid),
      .o_count_queue   (count_queue),
      .o_count_ok      (count_ok)
  );

  // TEST SETTINGS
  string  test;
  int     seed;
  int     n_target;                 // rebuilds to finish
  int     p_stale;                  // per cent per cycle and channel, stale messages
  int     p_fault;                  // per cent of rebuilds with a fault
  int     read_max;                 // array read cycles
  int     dout_max;
  int     pool_max;
  int     p_lease;                  // per cent per cycle and idle channel, lease asks
  int     p_unleased;               // per cent of rebuilds taken while a data-out runs unleased
  int     errors = 0;
  longint cycle = 0;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= 50) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  // CODEWORDS
  // A 64-bit word is a codeword when its top byte is the XOR of the seven
  // bytes below, a linear code, so the XOR of codewords is one too.
  function automatic logic [7:0] fold(logic [63:0] v);
    logic [7:0] f;
    f = '0;
    for (int b = 0; b < 7; b++) f = f ^ v[8*b+:8];
    return f;
  endfunction

  function automatic bit is_cw(logic [63:0] v);
    return v[63:56] == fold(v);
  endfunction

  function automatic logic [63:0] make_cw();
    logic [63:0] v;
    v = {$urandom, $urandom};
    v[63:56] = fold(v);
    return v;
  endfunction

  // FAULT PLANS
  typedef enum int {
    F_NONE,
    F_DEC_FAIL,      // a member's decode fails
    F_TO_READ,       // a member die times out in its array read
    F_TO_DOUT,       // a granted member times out before its data-out step
    F_RST_READ,      // a member's channel is reset during its array read
    F_RST_DOUT,      // the granted member's channel is reset in its data-out
    F_RST_DEC,       // the granted member's channel is reset during its decode
    F_DISC_READ,     // target discarded while members read
    F_DISC_DEC,      // target discarded while a member decodes
    F_DISC_CHECK,    // target discarded during the check
    F_SHARE_OFF,     // XOR_SHARE at zero while members read
    F_CHECK,         // a member decode miscorrects, so the check fails
    F_NO_GROUP,      // the target's group has no second die
    F_COUNT
  } fault_e;

  // Member data kinds
  typedef enum int {
    K_CLEAN,
    K_FIX,           // one error, decoded
    K_FAIL,          // decode fails
    K_MIS            // decode flips the wrong bit and reports success
  } kind_e;

  // TARGETS, BY SLOT
  bit          tg_valid   [NUM_SLOTS];
  int          tg_queue   [NUM_SLOTS];
  int          tg_gdie    [NUM_SLOTS];
  int          tg_row     [NUM_SLOTS];
  int          tg_sector  [NUM_SLOTS];
  int          tg_ptype   [NUM_SLOTS];
  mode_t       tg_mode    [NUM_SLOTS];
  fault_e      tg_fault   [NUM_SLOTS];
  int          tg_fault_die[NUM_SLOTS];
  logic [63:0] tg_true    [NUM_SLOTS][NUM_DIES];
  logic [63:0] tg_err     [NUM_SLOTS][NUM_DIES];
  kind_e       tg_kind    [NUM_SLOTS][NUM_DIES];
  logic [63:0] acc        [NUM_SLOTS];

  // Group masks as the test programs them, and the dies of each group
  logic [NUM_DIES-1:0] groups[NUM_XOR_GROUPS];

  function automatic logic [NUM_DIES-1:0] own_group(int gdie);
    logic [NUM_DIES-1:0] lower;
    lower = '0;
    for (int k = 0; k < NUM_XOR_GROUPS; k++) begin
      if (groups[k][gdie] && !lower[gdie]) return groups[k] & ~lower;
      lower = lower | groups[k];
    end
    return '0;
  endfunction

  // RECOVERY CONTROLLER MODEL
  int slot_q[NUM_QUEUES][$];
  bit pop_pend[NUM_QUEUES];
  int last_q = NUM_QUEUES - 1;       // queue served last
  logic [XSHARE_W-1:0] share_drv[2];  // XOR_SHARE as driven one and two cycles ago
  int n_issued = 0;
  int n_share_ended = 0;

  // SEQUENCER MODELS, PER DIE
  typedef enum int {
    M_IDLE,
    M_READ,      // array read
    M_ASKQ,      // waits for its channel's ask port
    M_ASK,       // ask raised
    M_WAIT,      // ask taken, answer awaited
    M_DOUT,      // granted, data-out
    M_END        // syndrome result or end sent; decode, if any, with the pool
  } mstate_e;

  mstate_e mstate [NUM_DIES];
  int      mtimer [NUM_DIES];
  bit      mcancel[NUM_DIES];
  bit      mfirst [NUM_DIES];
  int      mslot  [NUM_DIES];
  logic [XNUM_W-1:0] mnum[NUM_DIES];

  // Ask ports
  int  port_die  [NUM_CHAN];           // -1 when free
  bit  port_stale[NUM_CHAN];
  xor_ask_t port_ask[NUM_CHAN];
  int  askq[NUM_CHAN][$];

  // Stale asks taken and not yet answered
  typedef struct {
    int                chan;
    int                die;
    logic [XNUM_W-1:0] num;
  } stale_t;
  stale_t stale_open[$];

  // Member ends waiting for their port, with the cycle they may go
  typedef struct {
    longint            at;
    int                die;
    logic [XNUM_W-1:0] num;
    mend_e             kind;
    bit                stale;
  } mend_rec_t;
  mend_rec_t mendq[NUM_CHAN][$];

  // Channel resets
  int rst_left[NUM_CHAN];

  // POOL MODEL
  int          dec_state = 0;          // 0 idle, 1 request seen, 2 granted
  longint      dec_at;
  int          dec_die = -1;
  int          dec_slot;
  logic [XNUM_W-1:0] dec_num;
  int          chk_state = 0;          // 0 idle, 1 request seen, 3 ready driven, 2 taken
  longint      chk_at;
  logic [XNUM_W-1:0] chk_num;
  int          chk_slot;
  int          xres_wait = 0;

  // REBUILD IN FLIGHT
  bit                rb_active = 0;
  int                rb_slot;
  logic [XNUM_W-1:0] rb_num = '0;
  logic [NUM_DIES-1:0] rb_members;
  logic [NUM_DIES-1:0] rb_sent;
  int                rb_last_sent;
  int                rb_grants;
  int                rb_taken[$];       // dies whose asks were taken, in order
  int                rb_send_order[$];
  longint            rb_start;
  bit [15:0]         rb_def;            // causes that certainly happened
  bit [15:0]         rb_pos;            // causes that may have happened
  bit                rb_chk_seen;
  longint            rb_disc_at;
  bit                rb_fault_done;
  bit                rb_ended_seen;
  bit                rb_expect_ok;
  int                rb_first_die;
  xor_res_t          rb_res;
  bit                rb_count_due;
  int                rb_queue;
  int                cnt_queue;         // queue of the rebuild whose count pulse is due
  bit [15:0]         cnt_allowed;

  // LEASE MODELS, PER CHANNEL
  typedef enum int {
    L_IDLE,
    L_ASK,       // lease asked
    L_HELD,      // granted, bank used after l_delay cycles for l_timer cycles
    L_UNLEASED   // data-out into the bank that began before the rebuild
  } lstate_e;

  lstate_e l_state   [NUM_CHAN];
  longint  l_ask_at  [NUM_CHAN];
  bit      l_ask_acc [NUM_CHAN];  // asked while a member held the accumulator
  int      l_delay   [NUM_CHAN];
  int      l_timer   [NUM_CHAN];
  longint  l_used_at [NUM_CHAN];  // last cycle the bank use was driven high
  bit      acc_hold = 0;          // a member holds the accumulator
  longint  acc_free_at = -1;      // cycle its last beat or end was driven
  longint  m_taken_at[NUM_DIES];
  longint  cur_end_at = -100;     // cycle the end of the last granted member was driven
  int      lease_owner;
  int      use_max;               // longest bank use of a lease or an unleased data-out
  longint  max_lease_wait = 0;
  int      n_lease = 0;
  int      n_lease_after_member = 0;
  int      n_member_after_lease = 0;
  int      n_lease_tie = 0;
  int      n_many_leases = 0;
  int      n_unleased = 0;

  // Coverage of the scenarios
  int n_done = 0;
  int n_ok = 0;
  int n_first_not_lowest = 0;
  int n_stale_asks = 0;
  int n_stale_other = 0;
  int n_cause[16];
  int n_multi_chan = 0;
  int n_big_group = 0;
  longint max_age = 0;

  // STARTING A TARGET
  task automatic new_target();
    int s;
    int q;
    int gdie;
    int tries;
    logic [NUM_DIES-1:0] own;
    logic [NUM_DIES-1:0] others;
    int parity_die;
    int pick;
    fault_e f;

    s = -1;
    tries = 0;
    while (s < 0 && tries < 200) begin
      int cand;
      cand = rand_range(0, NUM_SLOTS - 1);
      if (!tg_valid[cand]) s = cand;
      tries++;
    end
    if (s < 0) return;

    // Fault plan
    f = F_NONE;
    if (test == "drain") f = fault_e'(1 + (n_issued % (int'(F_COUNT) - 1)));
    else if (test == "count" && (n_issued % 5 == 4)) f = F_NO_GROUP;
    else if (chance(p_fault)) f = fault_e'(rand_range(1, int'(F_COUNT) - 1));

    // Target die: one of a group, or a lone die for the no-group plan
    gdie = rand_range(0, NUM_DIES - 1);
    tries = 0;
    while (tries < 500) begin
      own = own_group(gdie);
      if ((f == F_NO_GROUP) == ($countones(own) < 2)) break;
      gdie = rand_range(0, NUM_DIES - 1);
      tries++;
    end
    if (tries >= 500) f = F_NONE;
    own = own_group(gdie);
    if ($countones(own) < 2) f = F_NO_GROUP;

    q = rand_range(0, NUM_QUEUES - 1);
    tg_valid[s]  = 1'b1;
    tg_queue[s]  = q;
    tg_gdie[s]   = gdie;
    tg_row[s]    = int'($urandom & 24'hFFFFFF);
    tg_sector[s] = rand_range(0, MAX_SECTORS - 1);
    tg_ptype[s]  = rand_range(0, NUM_PTYPES - 1);
    tg_mode[s]   = mode_t'($urandom);
    tg_fault[s]  = f;

    // Stripe: every die of the group holds a codeword, one of them the XOR
    // of the others.
    others = own & ~(NUM_DIES'(1) << gdie);
    parity_die = -1;
    for (int g = 0; g < NUM_DIES; g++) begin
      tg_true[s][g] = '0;
      tg_err[s][g]  = '0;
      tg_kind[s][g] = K_CLEAN;
    end
    if ($countones(own) >= 2) begin
      logic [63:0] sum;
      pick = rand_range(0, $countones(own) - 1);
      for (int g = 0; g < NUM_DIES; g++) begin
        if (own[g]) begin
          if (pick == 0) parity_die = g;
          pick--;
        end
      end
      sum = '0;
      for (int g = 0; g < NUM_DIES; g++) begin
        if (own[g] && g != parity_die) begin
          tg_true[s][g] = make_cw();
          sum = sum ^ tg_true[s][g];
        end
      end
      tg_true[s][parity_die] = sum;
    end

    // Member errors
    for (int g = 0; g < NUM_DIES; g++) begin
      if (others[g] && chance(50)) begin
        tg_kind[s][g] = K_FIX;
        tg_err[s][g]  = 64'd1 << rand_range(0, 55);
      end
    end

    // The member a fault falls on
    tg_fault_die[s] = -1;
    if (others != '0) begin
      pick = rand_range(0, $countones(others) - 1);
      for (int g = 0; g < NUM_DIES; g++) begin
        if (others[g]) begin
          if (pick == 0) tg_fault_die[s] = g;
          pick--;
        end
      end
    end
    if (f inside {F_DEC_FAIL, F_CHECK, F_DISC_DEC, F_RST_DEC}) begin
      int g;
      g = tg_fault_die[s];
      tg_kind[s][g] = (f == F_DEC_FAIL) ? K_FAIL : (f == F_CHECK) ? K_MIS : K_FIX;
      if (tg_err[s][g] == '0) tg_err[s][g] = 64'd1 << rand_range(0, 55);
    end

    // The slot holds the target's failed read until the first grant
    acc[s] = tg_true[s][gdie] ^ {$urandom, $urandom} ^ 64'd1;

    slot_ctx[s].queue  = QUEUE_W'(q);
    slot_ctx[s].chan   = CHAN_W'(gdie / DIES_PER_CHAN);
    slot_ctx[s].die    = DIE_W'(gdie % DIES_PER_CHAN);
    slot_ctx[s].row    = ROW_W'(tg_row[s]);
    slot_ctx[s].sector = SECT_W'(tg_sector[s]);
    slot_ctx[s].ptype  = PTYPE_W'(tg_ptype[s]);
    slot_ctx[s].mode   = tg_mode[s];
    slot_ctx[s].job    = JOB_W'($urandom);
    slot_ctx[s].rel    = SECT_W'($urandom);
    slot_ctx[s].rkind  = RK_CENTRE;

    slot_q[q].push_back(s);
    n_issued++;
  endtask

  // SETUP OF GROUPS
  task automatic setup_groups();
    for (int k = 0; k < NUM_XOR_GROUPS; k++) groups[k] = '0;
    case (test)
      "order": begin
        // One die a channel, and a group with several dies on one channel
        groups[0] = 32'h0101_0101;
        groups[1] = 32'h0000_0E0E;
        groups[2] = 32'h3030_3030;
        groups[3] = 32'h0101_0101 | 32'h4000_0040;  // overlaps group 0
      end
      "count": begin
        groups[0] = 32'h0000_0003;                   // two dies
        groups[1] = 32'h0004_0404;                   // three dies
        groups[2] = 32'hFFFF_FF00 & ~32'h8000_0000;  // a large group
        groups[3] = 32'h8000_0000 | 32'h0000_0001;   // a die left alone
      end
      default: begin
        groups[0] = 32'h0101_0101;
        groups[1] = 32'h0606_0606;
        groups[2] = 32'h3838_0000;
        groups[3] = 32'h0000_38F8;
        if (chance(30)) groups[3] = 32'h8000_0000;  // a lone die
      end
    endcase
    for (int k = 0; k < NUM_XOR_GROUPS; k++) xor_group[k] = groups[k];
  endtask

  // CAUSE BOOKKEEPING
  function automatic void cause_def(xor_last_e c);
    if (rb_active) rb_def[c] = 1'b1;
  endfunction

  function automatic void cause_pos(xor_last_e c);
    if (rb_active) rb_pos[c] = 1'b1;
  endfunction

  // Member dies of the rebuild in flight that are still with a sequencer
  function automatic bit member_busy(int g);
    return rb_active && rb_members[g] && (mnum[g] == rb_num) &&
        (mstate[g] inside {M_READ, M_ASKQ, M_ASK, M_WAIT, M_DOUT});
  endfunction

  // LEASE CHECKS
  function automatic int cur_gdie();
    for (int g = 0; g < NUM_DIES; g++) if (mstate[g] == M_DOUT) return g;
    return -1;
  endfunction

  function automatic void acc_end_now();
    if (acc_hold && acc_free_at < 0) acc_free_at = cycle;
    cur_end_at = cycle;
  endfunction

  // A member granted here was given two cycles before. No lease of another
  // channel may be out then, and every lease asked before or in the first
  // cycle in which the member could be granted but for leases must have
  // been granted first. That cycle is at the earliest the one after its ask
  // was taken and the second after the end of the member before.
  function automatic void lease_check(int g);
    longint m_from;
    bit     waited;
    m_from = m_taken_at[g] + 1;
    if (cur_end_at + 2 > m_from) m_from = cur_end_at + 2;
    waited = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (c != lease_owner) begin
        if (l_state[c] == L_HELD || l_state[c] == L_UNLEASED || l_used_at[c] > cycle - 4)
          fail($sformatf("die %0d granted while channel %0d uses the leased bank", g, c));
        if (l_state[c] == L_ASK && l_ask_at[c] <= m_from)
          fail($sformatf("die %0d granted ahead of channel %0d's lease asked %0d cycles earlier",
                         g, c, m_from - l_ask_at[c]));
        if (l_used_at[c] >= m_from) waited = 1'b1;
        if (l_ask_at[c] == m_from) n_lease_tie++;
      end
    end
    if (waited) n_member_after_lease++;
    acc_hold = 1'b1;
    acc_free_at = -1;
  endfunction

  // MAIN MODEL
  // Runs on every rising edge. It reads the DUT's outputs as they were in
  // the cycle that ends there and drives its inputs for the next cycle.
  int  queue_count;
  bit  share_off_now;
  int  share_off_left = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) model_step();
  end

  task automatic model_step();
    logic [NUM_CHAN-1:0] ask_taken;
    logic [NUM_CHAN-1:0] msynd_drive;
    logic [NUM_CHAN-1:0] mend_drive;
    logic [NUM_CHAN-1:0] mlast_drive;
    bit                  grant_seen;

    // JOIN GRANT
    if (xw_grant) begin
      int q;
      int expect_q;
      q = int'(xw_grant_q);
      expect_q = -1;
      for (int k = 1; k <= NUM_QUEUES; k++) begin
        int cand;
        cand = (last_q + k) % NUM_QUEUES;
        if (expect_q < 0 && xw_req[cand]) expect_q = cand;
      end
      if (q != expect_q) fail($sformatf("rebuild taken from queue %0d, round-robin gives %0d", q, expect_q));
      if (!xw_req[q]) fail($sformatf("grant for queue %0d without a request", q));
      if (share_drv[1] == '0) fail("rebuild started while XOR_SHARE was zero");
      if (rb_active) fail("rebuild started while one is in flight");
      last_q = q;
      rb_active = 1'b1;
      rb_slot = slot_q[q][0];
      rb_queue = q;
      rb_num = rb_num + XNUM_W'(1);
      rb_members = own_group(tg_gdie[rb_slot]) & ~(NUM_DIES'(1) << tg_gdie[rb_slot]);
      rb_sent = '0;
      rb_last_sent = -1;
      rb_grants = 0;
      rb_taken.delete();
      rb_send_order.delete();
      rb_start = cycle;
      rb_def = '0;
      rb_pos = '0;
      rb_chk_seen = 1'b0;
      rb_disc_at = -1;
      rb_fault_done = 1'b0;
      rb_ended_seen = 1'b0;
      rb_first_die = -1;
      if (tg_fault[rb_slot] == F_NO_GROUP) cause_def(XL_NO_GROUP);
      if ($countones(rb_members) >= 16) n_big_group++;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if ($countones(rb_members & (32'hFF << (8 * c))) >= 2) begin
          n_multi_chan++;
          break;
        end
      end
      pop_pend[q] = 1'b1;
      xw_req[q] <= 1'b0;
      lease_owner = rb_slot / SLOTS_PER_BANK / 2;
      if (chance(p_unleased)) begin
        int c;
        c = (lease_owner + rand_range(1, NUM_CHAN - 1)) % NUM_CHAN;
        if (l_state[c] == L_IDLE && rst_left[c] == 0 && !chan_reset[c]) begin
          l_state[c] = L_UNLEASED;
          l_timer[c] = rand_range(read_max, 3 * read_max);
          n_unleased++;
        end
      end
    end

    // POPS, ONE CYCLE AFTER THE GRANT, AND ENDS WHILE XOR_SHARE IS ZERO
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (pop_pend[q] && !(xw_grant && int'(xw_grant_q) == q)) begin
        void'(slot_q[q].pop_front());
        pop_pend[q] = 1'b0;
      end else if (!pop_pend[q] && share_drv[1] == '0 && slot_q[q].size() > 0 &&
                   !(xw_grant && int'(xw_grant_q) == q)) begin
        int s;
        s = slot_q[q].pop_front();
        tg_valid[s] = 1'b0;
        n_share_ended++;
      end
    end

    // MEMBER READS
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (mr_valid[c]) begin
        int g;
        g = int'(mr.gdie);
        if (!rb_active) fail("member read with no rebuild in flight");
        else begin
          if (g / DIES_PER_CHAN != c) fail($sformatf("member read for die %0d sent to channel %0d", g, c));
          if (!rb_members[g]) fail($sformatf("member read for die %0d, not a member", g));
          if (rb_sent[g]) fail($sformatf("second member read for die %0d", g));
          if (g <= rb_last_sent) fail($sformatf("member read for die %0d after die %0d", g, rb_last_sent));
          if (mr.num != rb_num) fail($sformatf("member read number %0d, expected %0d", mr.num, rb_num));
          if (int'(mr.slot) != rb_slot || int'(mr.row) != tg_row[rb_slot] ||
              int'(mr.sector) != tg_sector[rb_slot] || int'(mr.ptype) != tg_ptype[rb_slot] ||
              mr.mode != tg_mode[rb_slot] || int'(mr.queue) != tg_queue[rb_slot])
            fail($sformatf("member read for die %0d carries the wrong target", g));
          rb_sent[g] = 1'b1;
          rb_last_sent = g;
          rb_send_order.push_back(g);
          if (chan_reset[c]) begin
            // Lost in the channel reset
            cause_def(XL_MEMBER_RESET);
          end else begin
            mstate[g]  = M_READ;
            mnum[g]    = mr.num;
            mslot[g]   = int'(mr.slot);
            mcancel[g] = 1'b0;
            mtimer[g]  = rand_range(1, read_max);
            // A late array read lets another member ask first
            if (test == "order" && chance(30)) mtimer[g] = rand_range(read_max, 2 * read_max);
          end
        end
      end
    end
    if ($countones(mr_valid) > 1) fail("member reads to two channels in one cycle");

    // ASK HANDSHAKES
    ask_taken = ask_valid & ask_ready;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (ask_taken[c]) begin
        if (port_stale[c]) begin
          stale_open.push_back('{chan: c, die: int'(port_ask[c].die), num: port_ask[c].num});
          n_stale_asks++;
        end else begin
          int g;
          g = port_die[c];
          mstate[g] = M_WAIT;
          m_taken_at[g] = cycle;
          if (rb_active && mnum[g] == rb_num) rb_taken.push_back(g);
        end
        port_die[c]   = -1;
        port_stale[c] = 1'b0;
      end
    end
    if ($countones(ask_ready) > 1) fail("ask ready to two channels");

    // LEASE GRANTS
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (lease_grant[c]) begin
        if (l_state[c] != L_ASK) fail($sformatf("lease granted to channel %0d, which did not ask", c));
        else begin
          longint wait_len;
          if (acc_hold && (acc_free_at < 0 || cycle <= acc_free_at + 3))
            fail($sformatf("lease granted to channel %0d while die %0d holds the accumulator", c, cur_gdie()));
          wait_len = cycle - l_ask_at[c];
          if (wait_len > max_lease_wait) max_lease_wait = wait_len;
          // One data-out of the bank before it, one member's data-out, and 32
          if (wait_len > use_max + 1 + (dout_max + 2) + 32)
            fail($sformatf("lease of channel %0d waited %0d cycles", c, wait_len));
          if (l_ask_acc[c]) n_lease_after_member++;
          n_lease++;
          l_state[c] = L_HELD;
          l_delay[c] = rand_range(0, 1);
          l_timer[c] = rand_range(1, dout_max);
        end
      end
    end
    if ($countones(lease_grant) >= 2) n_many_leases++;

    // ANSWERS
    grant_seen = 1'b0;
    if ($countones(grant_valid) > 1) fail("two answers in one cycle");
    for (int c = 0; c < NUM_CHAN; c++) begin
      // A sequencer in reset takes nothing
      if (grant_valid[c] && !chan_reset[c]) begin
        int g;
        int si;
        g = c * DIES_PER_CHAN + int'(grant.die);
        si = -1;
        foreach (stale_open[i]) begin
          if (si < 0 && stale_open[i].chan == c && stale_open[i].die == int'(grant.die) &&
              stale_open[i].num == grant.num)
            si = i;
        end
        if (si >= 0) begin
          if (grant.ok) fail($sformatf("stale ask of die %0d granted", g));
          stale_open.delete(si);
        end else if (!rb_active || grant.num != rb_num) begin
          fail($sformatf("answer for die %0d number %0d with no such ask", g, grant.num));
        end else begin
          if (rb_taken.size() == 0) fail($sformatf("answer for die %0d with no ask taken", g));
          else begin
            int want;
            want = rb_taken.pop_front();
            if (want != g) fail($sformatf("answer for die %0d, but die %0d asked first", g, want));
          end
          if (mstate[g] != M_WAIT) fail($sformatf("answer for die %0d in state %0d", g, mstate[g]));
          if (grant.ok) begin
            grant_seen = 1'b1;
            if (grant.first != (rb_grants == 0)) fail($sformatf("grant %0d has first = %0d", rb_grants, grant.first));
            for (int h = 0; h < NUM_DIES; h++) begin
              if (mstate[h] == M_DOUT || (dec_state != 0 && dec_die == h))
                fail($sformatf("grant to die %0d while die %0d holds the accumulator", g, h));
            end
            if (rb_grants == 0) begin
              rb_first_die = g;
              if (g != rb_send_order[0]) n_first_not_lowest++;
            end
            lease_check(g);
            rb_grants++;
            mstate[g] = M_DOUT;
            mfirst[g] = grant.first;
            mtimer[g] = rand_range(3, dout_max + 2);
          end else begin
            mstate[g] = M_IDLE;
          end
        end
      end
    end

    // CANCEL
    if (cancel) begin
      if (!rb_active || cancel_num != rb_num) fail("cancel for no rebuild in flight");
      for (int g = 0; g < NUM_DIES; g++) begin
        if (mnum[g] == cancel_num && chan_reset[g/DIES_PER_CHAN] == 1'b0) begin
          if (mstate[g] == M_READ) mcancel[g] = 1'b1;
          if (mstate[g] == M_ASKQ) begin
            int c;
            c = g / DIES_PER_CHAN;
            foreach (askq[c][i]) begin
              if (askq[c][i] == g) begin
                askq[c].delete(i);
                break;
              end
            end
            mstate[g] = M_END;
            mendq[c].push_back('{at: cycle + rand_range(1, 20), die: g, num: mnum[g],
                                 kind: MEND_CANCELLED, stale: 1'b0});
          end
        end
      end
    end

    // SEQUENCER TIMERS
    mlast_drive = '0;
    for (int g = 0; g < NUM_DIES; g++) begin
      int c;
      int s;
      c = g / DIES_PER_CHAN;
      s = mslot[g];
      if (mstate[g] == M_READ) begin
        if (mtimer[g] > 0) mtimer[g]--;
        if (mtimer[g] == 0) begin
          bit timeout;
          timeout = rb_active && mnum[g] == rb_num && tg_fault[s] == F_TO_READ &&
              tg_fault_die[s] == g && !rb_fault_done;
          if (timeout) begin
            rb_fault_done = 1'b1;
            mstate[g] = M_END;
            mendq[c].push_back('{at: cycle, die: g, num: mnum[g], kind: MEND_TIMEOUT, stale: 1'b0});
            if (!mcancel[g]) cause_def(XL_MEMBER_TIMEOUT);
            else cause_pos(XL_MEMBER_TIMEOUT);
          end else if (mcancel[g]) begin
            mstate[g] = M_END;
            mendq[c].push_back('{at: cycle, die: g, num: mnum[g], kind: MEND_CANCELLED, stale: 1'b0});
          end else begin
            mstate[g] = M_ASKQ;
            askq[c].push_back(g);
          end
        end
      end
      if (mstate[g] == M_DOUT) begin
        if (mtimer[g] > 0) mtimer[g]--;
        if (mtimer[g] == 2 && !(tg_fault_die[s] == g && !rb_fault_done &&
                                tg_fault[s] inside {F_TO_DOUT, F_RST_DOUT})) begin
          mlast_drive[c] = 1'b1;
          if (acc_hold && acc_free_at < 0) acc_free_at = cycle;
        end
      end
    end

    // DATA-OUT ENDS
    msynd_drive = '0;
    for (int g = 0; g < NUM_DIES; g++) begin
      int c;
      int s;
      c = g / DIES_PER_CHAN;
      s = mslot[g];
      if (mstate[g] == M_DOUT && mtimer[g] == 0) begin
        if (tg_fault[s] == F_TO_DOUT && tg_fault_die[s] == g && !rb_fault_done) begin
          rb_fault_done = 1'b1;
          mstate[g] = M_END;
          mendq[c].push_back('{at: cycle, die: g, num: mnum[g], kind: MEND_TIMEOUT, stale: 1'b0});
          cause_def(XL_MEMBER_TIMEOUT);
          acc_end_now();
        end else if (tg_fault[s] == F_RST_DOUT && tg_fault_die[s] == g && !rb_fault_done) begin
          rb_fault_done = 1'b1;
          rst_left[c] = 20;
          acc_end_now();
        end else begin
          logic [63:0] raw;
          raw = tg_true[s][g] ^ tg_err[s][g];
          acc[s] = mfirst[g] ? raw : (acc[s] ^ raw);
          mstate[g] = M_END;
          msynd_drive[c] = 1'b1;
          msynd[c].num <= mnum[g];
          msynd[c].zero <= (tg_err[s][g] == '0);
          if (acc_hold && acc_free_at < 0) acc_free_at = cycle;
          if (tg_err[s][g] == '0) cur_end_at = cycle;
          msynd[c].meta_dbl <= chance(10);
          if (tg_err[s][g] != '0) begin
            dec_die  = g;
            dec_slot = s;
          end
        end
      end
    end

    // ASK PORTS
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (port_die[c] < 0 && !port_stale[c] && rst_left[c] == 0) begin
        if (askq[c].size() > 0 && !chance(20)) begin
          int g;
          g = askq[c].pop_front();
          port_die[c] = g;
          port_ask[c].num = mnum[g];
          port_ask[c].die = DIE_W'(g % DIES_PER_CHAN);
          mstate[g] = M_ASK;
        end else if (rb_active && chance(p_stale)) begin
          // Stale ask: another rebuild's number, or a die with no member read
          int d;
          d = rand_range(0, DIES_PER_CHAN - 1);
          port_stale[c] = 1'b1;
          port_ask[c].die = DIE_W'(d);
          if (chance(50) || rb_members[c*DIES_PER_CHAN+d]) port_ask[c].num = rb_num - XNUM_W'(rand_range(1, 8));
          else port_ask[c].num = rb_num;
        end
      end
      ask_valid[c] <= (port_die[c] >= 0 || port_stale[c]) && rst_left[c] == 0;
      ask[c] <= port_ask[c];
    end

    // MEMBER ENDS AND STALE RESULTS
    mend_drive = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (rb_active && chance(p_stale) && rst_left[c] == 0) begin
        // Stale end: another rebuild's number, or a die that is no member
        int d;
        d = rand_range(0, DIES_PER_CHAN - 1);
        if (chance(50) || rb_members[c*DIES_PER_CHAN+d])
          mendq[c].push_front('{at: cycle, die: c * DIES_PER_CHAN + d, num: rb_num - XNUM_W'(rand_range(1, 8)),
                                kind: mend_e'($urandom % 2), stale: 1'b1});
        else
          mendq[c].push_front('{at: cycle, die: c * DIES_PER_CHAN + d, num: rb_num,
                                kind: mend_e'($urandom % 2), stale: 1'b1});
      end
      if (mendq[c].size() > 0 && mendq[c][0].at <= cycle && rst_left[c] == 0) begin
        mend_rec_t m;
        m = mendq[c].pop_front();
        mend_drive[c] = 1'b1;
        mend[c].num  <= m.num;
        mend[c].die  <= DIE_W'(m.die % DIES_PER_CHAN);
        mend[c].kind <= m.kind;
        if (m.stale) n_stale_other++;
      end
      if (!msynd_drive[c] && rb_active && chance(p_stale) && rst_left[c] == 0) begin
        msynd_drive[c] = 1'b1;
        msynd[c].num <= rb_num - XNUM_W'(rand_range(1, 8));
        msynd[c].zero <= 1'b1;
        msynd[c].meta_dbl <= 1'b0;
        n_stale_other++;
      end
    end
    mend_valid  <= mend_drive;
    msynd_valid <= msynd_drive;
    mlast       <= mlast_drive;
    if (acc_hold && acc_free_at >= 0 && cycle > acc_free_at + 3) acc_hold = 1'b0;

    // LEASE ASKS AND BANK USE
    for (int c = 0; c < NUM_CHAN; c++) begin
      case (l_state[c])
        L_IDLE: begin
          if (rb_active && c != lease_owner && rst_left[c] == 0 && chance(p_lease)) begin
            l_state[c] = L_ASK;
            l_ask_at[c] = cycle;
            l_ask_acc[c] = acc_hold;
          end
        end
        L_HELD: begin
          if (l_delay[c] > 0) l_delay[c]--;
          else if (l_timer[c] > 0) l_timer[c]--;
          else l_state[c] = L_IDLE;
        end
        L_UNLEASED: begin
          if (l_timer[c] > 0) l_timer[c]--;
          else l_state[c] = L_IDLE;
        end
        default: ;
      endcase
      // A sequencer in reset forgets its lease
      if (rst_left[c] > 0 || chan_reset[c]) l_state[c] = L_IDLE;
      lease_ask[c] <= (l_state[c] == L_ASK);
      bank_use[c] <= (l_state[c] == L_HELD && l_delay[c] == 0) || l_state[c] == L_UNLEASED;
      if ((l_state[c] == L_HELD && l_delay[c] == 0) || l_state[c] == L_UNLEASED) l_used_at[c] = cycle;
    end

    // POOL: MEMBER DECODE
    mdec_grant <= 1'b0;
    mdec_res_valid <= 1'b0;
    if (mdec_res_valid && !mdec_res_ready) fail("member decode result not taken");
    if (dec_state == 0 && mdec_req) begin
      dec_state = 1;
      dec_at = cycle + rand_range(0, pool_max / 4);
      dec_num = mdec.num;
      if (int'(mdec.slot) != rb_slot || mdec.num != rb_num || int'(mdec.queue) != tg_queue[rb_slot])
        fail("member decode request for the wrong rebuild");
      if (dec_die < 0 || mstate[dec_die] != M_END) fail("member decode with no member whose syndromes are non-zero");
    end else if (dec_state == 1 && mdec_grant) begin
      dec_state = 2;
      dec_at = cycle + rand_range(2, pool_max);
    end else if (dec_state == 1 && cycle >= dec_at) begin
      mdec_grant <= 1'b1;
    end else if (dec_state == 2 && cycle >= dec_at) begin
      kind_e k;
      int s;
      s = dec_slot;
      k = tg_kind[s][dec_die];
      mdec_res_valid <= 1'b1;
      mdec_res.num <= dec_num;
      mdec_res.ok <= (k != K_FAIL);
      cur_end_at = cycle;
      if (!discard[s]) begin
        if (k == K_FIX || k == K_CLEAN) acc[s] = acc[s] ^ tg_err[s][dec_die];
        if (k == K_MIS) begin
          int bit_at;
          bit_at = 0;
          for (int b = 0; b < 56; b++) if (tg_err[s][dec_die][b]) bit_at = b;
          acc[s] = acc[s] ^ (64'd1 << ((bit_at + 1) % 56));
        end
      end
      if (k == K_FAIL) cause_def(XL_MEMBER_DECODE);
      dec_state = 0;
      dec_die = -1;
    end else if (dec_state == 0 && rb_active && chance(p_stale)) begin
      mdec_res_valid <= 1'b1;
      mdec_res.num <= rb_num - XNUM_W'(rand_range(1, 8));
      mdec_res.ok <= chance(50);
      n_stale_other++;
    end

    // POOL: CHECK
    chk_ready <= 1'b0;
    chk_res_valid <= 1'b0;
    if (chk_state == 0 && chk_valid) begin
      if (rb_chk_seen) fail("second check in one rebuild");
      rb_chk_seen = 1'b1;
      if (rb_grants != $countones(rb_members))
        fail($sformatf("check after %0d grants of %0d members", rb_grants, $countones(rb_members)));
      for (int g = 0; g < NUM_DIES; g++) begin
        if (member_busy(g)) fail($sformatf("check while member %0d is still reading", g));
      end
      if (dec_state != 0) fail("check while a member decodes");
      if (rb_def != '0) fail("check after a cause that ends the rebuild");
      if (int'(chk.slot) != rb_slot || chk.num != rb_num || int'(chk.queue) != tg_queue[rb_slot])
        fail("check for the wrong rebuild");
      chk_state = 1;
      chk_at = cycle + rand_range(0, 8);
      chk_num = chk.num;
      chk_slot = int'(chk.slot);
    end else if (chk_state == 1 && cycle >= chk_at) begin
      chk_ready <= 1'b1;
      chk_state = 3;
    end else if (chk_state == 3) begin
      if (!chk_valid) fail("check request dropped before it was taken");
      chk_state = 2;
      chk_at = cycle + rand_range(2, pool_max / 2);
    end else if (chk_state == 2 && cycle >= chk_at) begin
      chk_res_valid <= 1'b1;
      chk_res.num <= chk_num;
      chk_res.ok <= is_cw(acc[chk_slot]);
      if (!is_cw(acc[chk_slot])) cause_def(XL_CHECK);
      chk_state = 0;
    end else if (chk_state == 0 && rb_active && chance(p_stale)) begin
      chk_res_valid <= 1'b1;
      chk_res.num <= rb_num - XNUM_W'(rand_range(1, 8));
      chk_res.ok <= 1'b1;
      n_stale_other++;
    end

    // FAULT INJECTION
    if (rb_active && !rb_fault_done) begin
      fault_e f;
      int     fg;
      f  = tg_fault[rb_slot];
      fg = tg_fault_die[rb_slot];
      case (f)
        F_RST_READ: begin
          if (fg >= 0 && mstate[fg] == M_READ && mnum[fg] == rb_num) begin
            rb_fault_done = 1'b1;
            rst_left[fg/DIES_PER_CHAN] = 20;
          end
        end
        F_RST_DEC: begin
          if (dec_state == 2 && dec_die == fg) begin
            rb_fault_done = 1'b1;
            rst_left[fg/DIES_PER_CHAN] = 20;
          end
        end
        F_DISC_READ: begin
          if (fg >= 0 && mstate[fg] == M_READ && mnum[fg] == rb_num) begin
            rb_fault_done = 1'b1;
            discard[rb_slot] <= 1'b1;
            rb_disc_at = cycle;
          end
        end
        F_DISC_DEC: begin
          if (dec_state == 2 && dec_die == fg) begin
            rb_fault_done = 1'b1;
            discard[rb_slot] <= 1'b1;
            rb_disc_at = cycle;
          end
        end
        F_DISC_CHECK: begin
          if (chk_state == 2) begin
            rb_fault_done = 1'b1;
            discard[rb_slot] <= 1'b1;
            rb_disc_at = cycle;
          end
        end
        F_SHARE_OFF: begin
          if (fg >= 0 && mstate[fg] == M_READ && mnum[fg] == rb_num) begin
            rb_fault_done = 1'b1;
            share_off_left = 30;
            cause_def(XL_SHARE_OFF);
          end
        end
        default: ;
      endcase
    end

    // CHANNEL RESETS
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (rst_left[c] > 0 && !chan_reset[c]) begin
        // First cycle of the reset: the channel's sequencer forgets everything
        for (int d = 0; d < DIES_PER_CHAN; d++) begin
          int g;
          g = c * DIES_PER_CHAN + d;
          if (member_busy(g)) cause_def(XL_MEMBER_RESET);
          if (mstate[g] != M_END) mstate[g] = M_IDLE;
          foreach (rb_taken[i]) begin
            if (rb_taken[i] == g) begin
              rb_taken.delete(i);
              break;
            end
          end
          if (rb_active && rb_members[g] && !rb_sent[g]) cause_pos(XL_MEMBER_RESET);
        end
        askq[c].delete();
        mendq[c].delete();
        port_die[c] = -1;
        port_stale[c] = 1'b0;
        for (int i = stale_open.size() - 1; i >= 0; i--) begin
          if (stale_open[i].chan == c) stale_open.delete(i);
        end
      end
      if (rst_left[c] > 0) begin
        rst_left[c]--;
        chan_reset[c] <= (rst_left[c] > 0);
        ask_valid[c]  <= 1'b0;
        mend_valid[c] <= 1'b0;
        msynd_valid[c] <= 1'b0;
      end else begin
        chan_reset[c] <= 1'b0;
      end
      // A reset while a member read is pending for the channel may block it
      if (chan_reset[c] && rb_active) begin
        for (int d = 0; d < DIES_PER_CHAN; d++) begin
          if (rb_members[c*DIES_PER_CHAN+d] && !rb_sent[c*DIES_PER_CHAN+d]) cause_pos(XL_MEMBER_RESET);
        end
      end
    end

    // XOR_SHARE
    share_off_now = (share_off_left > 0);
    if (share_off_left > 0) share_off_left--;
    else if (test == "random" && chance(1) && chance(5)) share_off_left = 12;
    if (share_off_now && rb_active) cause_pos(XL_SHARE_OFF);
    share_drv[1] = share_drv[0];
    share_drv[0] = share_off_now ? '0 : 5'd1;
    xor_share <= share_drv[0];

    // RESULT
    xres_ready <= 1'b0;
    if (xres_valid) begin
      if (!rb_active) fail("result with no rebuild in flight");
      else if (!rb_ended_seen) begin
        rb_ended_seen = 1'b1;
        xres_wait = rand_range(0, 6);
        if (rb_disc_at >= 0) begin
          if (cycle - rb_disc_at >= 3) cause_def(XL_DISCARD);
          else cause_pos(XL_DISCARD);
        end
        // Nothing of the rebuild may be outstanding when its slot is handed back
        for (int g = 0; g < NUM_DIES; g++) begin
          if (member_busy(g)) fail($sformatf("slot handed back while member %0d still reads", g));
        end
        if (dec_state != 0) fail("slot handed back while a member decodes");
        if (chk_state != 0) fail("slot handed back during the check");
        if (int'(xres.slot) != rb_slot) fail($sformatf("result for slot %0d, rebuild of slot %0d", xres.slot, rb_slot));
        rb_res = xres;
      end
      if (xres_wait == 0) xres_ready <= 1'b1;
      else xres_wait--;
    end
    if (xres_valid && xres_ready) begin
      bit [15:0] allowed;
      longint    age;
      age = cycle - rb_start;
      if (age > max_age) max_age = age;
      if (xres != rb_res) fail("result changed while it waited");
      allowed = rb_def | rb_pos;
      if (rb_def != '0 && xres.ok) fail($sformatf("rebuild ok after causes %b", rb_def));
      if (rb_def == '0 && rb_pos == '0 && !xres.ok) fail("rebuild failed without a cause");
      if (xres.ok && acc[rb_slot] != tg_true[rb_slot][tg_gdie[rb_slot]])
        fail($sformatf("rebuilt data %h, expected %h", acc[rb_slot], tg_true[rb_slot][tg_gdie[rb_slot]]));
      if (xres.ok && !rb_chk_seen) fail("delivered without a check");
      rb_count_due = 1'b1;
      rb_expect_ok = xres.ok;
      cnt_queue = rb_queue;
      cnt_allowed = allowed;
      if (!xres.ok && allowed == '0) fail("failed rebuild with no cause");
      n_done++;
      if (xres.ok) n_ok++;
      tg_valid[rb_slot] = 1'b0;
      discard[rb_slot] <= 1'b0;
      rb_active = 1'b0;
    end else if (rb_count_due) begin
      rb_count_due = 1'b0;
      if (!count_valid) fail("no count pulse after a rebuild");
      else begin
        if (count_ok != rb_expect_ok) fail("count pulse disagrees with the result");
        if (int'(count_queue) != cnt_queue) fail("count pulse for the wrong queue");
        if (rb_expect_ok && status.last != XL_REBUILT) fail($sformatf("LAST %0d after a rebuilt sector", status.last));
        if (!rb_expect_ok && !cnt_allowed[status.last])
          fail($sformatf("LAST %0d, causes %b", status.last, cnt_allowed));
        n_cause[status.last]++;
      end
    end else if (count_valid) begin
      fail("count pulse without a rebuild end");
    end

    // STATUS AND LEASED BANK
    if (rb_active && cycle - rb_start > 1 && !rb_ended_seen &&
        (!lease_on || int'(lease_bank) != rb_slot / SLOTS_PER_BANK))
      fail("accumulator's bank not leased during the rebuild");
    if (rb_active && cycle - rb_start > 4 && !rb_ended_seen) begin
      if (!status.busy || int'(status.queue) != tg_queue[rb_slot] || int'(status.gdie) != tg_gdie[rb_slot])
        fail("XOR_STATUS does not show the rebuild in flight");
    end
    if (!rb_active && !xres_valid && lease_on) fail("bank leased with no rebuild");

    // RECOVERY CONTROLLER REQUESTS
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!pop_pend[q] || (xw_grant && int'(xw_grant_q) == q)) begin
        // A grant this cycle holds the request low in the next
        if (xw_grant && int'(xw_grant_q) == q) xw_req[q] <= 1'b0;
        else xw_req[q] <= (slot_q[q].size() > 0);
      end
      if (slot_q[q].size() > (pop_pend[q] ? 1 : 0)) xw_slot[q] <= SLOT_W'(slot_q[q][pop_pend[q] ? 1 : 0]);
    end

    // NEW TARGETS
    queue_count = 0;
    for (int q = 0; q < NUM_QUEUES; q++) queue_count += slot_q[q].size();
    if (n_done + queue_count + int'(rb_active) < n_target && queue_count < 6 && chance(10)) new_target();
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("rebuilds=%d", n_target)) n_target = 40;
    void'($urandom(seed));
    p_stale  = 0;
    p_fault  = 0;
    read_max = 60;
    dout_max = 40;
    pool_max = 40;
    p_lease  = 0;
    p_unleased = 0;
    case (test)
      "order": read_max = 100;
      "late": p_stale = 8;
      "random": begin
        p_stale = 2;
        p_fault = 40;
        read_max = rand_range(5, 120);
        dout_max = rand_range(2, 60);
        pool_max = rand_range(4, 80);
      end
      "lease": begin
        p_lease = 3;
        p_unleased = 30;
      end
      "lease_many": begin
        p_lease = 30;
        dout_max = 20;
      end
      "lease_unleased": begin
        p_lease = 2;
        p_unleased = 100;
        read_max = 30;
      end
      "lease_random": begin
        p_stale = 2;
        p_fault = 40;
        p_lease = rand_range(1, 20);
        p_unleased = 50;
        read_max = rand_range(5, 120);
        dout_max = rand_range(2, 60);
        pool_max = rand_range(4, 80);
      end
      default: ;
    endcase
    setup_groups();
    use_max = (p_unleased > 0 && 3 * read_max > dout_max) ? 3 * read_max : dout_max;

    xor_share = 5'd1;
    share_drv[0] = 5'd1;
    share_drv[1] = 5'd1;
    chan_reset = '0;
    discard = '0;
    xw_req = '0;
    for (int q = 0; q < NUM_QUEUES; q++) xw_slot[q] = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_ctx[s] = '0;
      tg_valid[s] = 1'b0;
    end
    ask_valid = '0;
    mend_valid = '0;
    msynd_valid = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      ask[c] = '0;
      mend[c] = '0;
      msynd[c] = '0;
      port_die[c] = -1;
      port_stale[c] = 1'b0;
      port_ask[c] = '0;
      rst_left[c] = 0;
      l_state[c] = L_IDLE;
      l_used_at[c] = -100;
      l_ask_at[c] = 0;
      l_ask_acc[c] = 1'b0;
      l_delay[c] = 0;
      l_timer[c] = 0;
    end
    lease_ask = '0;
    bank_use = '0;
    mlast = '0;
    lease_owner = 0;
    for (int g = 0; g < NUM_DIES; g++) begin
      mstate[g] = M_IDLE;
      mnum[g] = '0;
      mslot[g] = 0;
      mcancel[g] = 1'b0;
      mfirst[g] = 1'b0;
      mtimer[g] = 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) pop_pend[q] = 1'b0;
    for (int i = 0; i < 16; i++) n_cause[i] = 0;
    mdec_grant = 1'b0;
    mdec_res_valid = 1'b0;
    mdec_res = '0;
    chk_ready = 1'b0;
    chk_res_valid = 1'b0;
    chk_res = '0;
    xres_ready = 1'b0;
    rb_count_due = 1'b0;

    $display("test %s seed %0d rebuilds %0d", test, seed, n_target);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (n_done < n_target || rb_active) begin
      @(posedge clk);
      if (cycle > 2_000_000) $fatal(1, "watchdog: test did not finish");
    end
    repeat (20) @(posedge clk);
    if (stale_open.size() != 0) fail($sformatf("%0d stale asks never answered", stale_open.size()));

    // The scenarios each test is for
    if (n_done == 0) fail("no rebuild ended");
    if (test inside {"order", "late", "count"} && n_ok != n_done - n_cause[XL_NO_GROUP])
      fail($sformatf("%0d of %0d rebuilds delivered", n_ok, n_done));
    if (test == "order" && (n_first_not_lowest == 0 || n_multi_chan == 0))
      fail("no rebuild whose first grant went to a later member, or none with two dies on a channel");
    if (test == "count" && (n_big_group == 0 || n_cause[XL_NO_GROUP] == 0))
      fail("no large group or no lone die");
    if (test == "late" && (n_stale_asks == 0 || n_stale_other == 0)) fail("no stale message");
    if (test == "drain") begin
      for (int c = int'(XL_CHECK); c <= int'(XL_NO_GROUP); c++) begin
        if (n_cause[c] == 0) fail($sformatf("no rebuild ended with LAST %0d", c));
      end
    end
    if (test == "random" && (n_ok == 0 || n_ok == n_done)) fail("random run without both outcomes");
    if (test inside {"lease", "lease_many"} &&
        (n_lease_after_member == 0 || n_member_after_lease == 0))
      fail("no lease that waited for a member, or no member that waited for a lease");
    if (test == "lease_many" && (n_many_leases == 0 || n_lease_tie == 0))
      fail("never two leases granted in one cycle, or no lease asked in the member's first cycle");
    if (test == "lease_unleased" && n_unleased == 0) fail("no rebuild taken during an unleased data-out");
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (l_state[c] == L_ASK) fail($sformatf("lease ask of channel %0d never granted", c));
    end

    $display("%0d rebuilds (%0d delivered), %0d ended by XOR_SHARE 0 in the lists, longest %0d cycles",
             n_done, n_ok, n_share_ended, max_age);
    $display("LAST: check %0d, decode %0d, timeout %0d, reset %0d, discard %0d, share %0d, no group %0d",
             n_cause[XL_CHECK], n_cause[XL_MEMBER_DECODE], n_cause[XL_MEMBER_TIMEOUT],
             n_cause[XL_MEMBER_RESET], n_cause[XL_DISCARD], n_cause[XL_SHARE_OFF],
             n_cause[XL_NO_GROUP]);
    $display("%0d first grants not to the lowest member, %0d rebuilds with two dies on a channel, %0d of 16 dies or more, %0d stale asks, %0d other stale messages",
             n_first_not_lowest, n_multi_chan, n_big_group, n_stale_asks, n_stale_other);
    $display("%0d leases, %0d after a member, %0d members after a lease, %0d ties, %0d cycles with several grants, %0d unleased data-outs, longest lease wait %0d",
             n_lease, n_lease_after_member, n_member_after_lease, n_lease_tie, n_many_leases,
             n_unleased, max_lease_wait);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
