// Testbench of ilc_buf: allocation rules, fill content, word ports, the stores and the soft slots.
module tb_buf;
  import ilc_pkg::*;

  localparam int NUM_FREE = 6;
  localparam int NUM_WP = 5;
  localparam int HIST = 4;
  localparam int WORD_BYTES = AXI_DW / 8;
  localparam int PORT_WAIT_LIMIT = 400;
  localparam int NUM_DQ = NUM_DIES * NUM_QUEUES;
  localparam int SOFT_SHARED = NUM_SOFT_SLOTS - SOFT_RSV;
  localparam int CR_WAIT_LIMIT = 40;

  typedef enum int {
    SL_FREE,
    SL_ALLOC,
    SL_FILLING,
    SL_READY
  } slot_state_e;

  typedef struct {
    longint            cycle;
    logic [AXI_DW-1:0] data;
    int                slot;
  } read_exp_t;

  typedef struct {
    longint               cycle;
    logic [SYND_BITS-1:0] data;
  } sread_exp_t;

  typedef struct {
    longint cycle;
    meta_t  data;
  } mread_exp_t;

  typedef struct {
    longint                    cycle;
    logic [SOFT_WORD_BITS-1:0] data;
    int                        soft_slot;
    int                        word;
  } soft_exp_t;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // PLUSARGS
  int seed = 1;
  int run_cycles = 20000;
  bit fill_stress = 1'b0;
  bit tight_caps = 1'b0;
  bit xor_fill = 1'b0;
  bit rsv_hog = 1'b0;
  int errors = 0;

  // DUT
  logic [NUM_CHAN-1:0]                chan_rst;
  logic [NUM_QUEUES-1:0]              q_aborting;
  logic [NUM_DIES-1:0][NUM_QUEUES-1:0] park_wait;
  logic [NUM_QUEUES-1:0][5:0]         shared_cap;
  logic [4:0]                         die_rcv_cap;
  logic [RSV_CAP_W-1:0]               rsv_cap;
  logic [NUM_CHAN-1:0]                alloc_req;
  sect_ctx_t                          alloc_ctx [NUM_CHAN];
  logic [NUM_CHAN-1:0]                alloc_ack;
  logic [NUM_CHAN-1:0]                alloc_ok;
  logic [SLOT_W-1:0]                  alloc_slot [NUM_CHAN];
  logic [NUM_FREE-1:0]                free_valid;
  logic [SLOT_W-1:0]                  free_slot [NUM_FREE];
  logic                               rcvmark_valid;
  logic [SLOT_W-1:0]                  rcvmark_slot;
  sect_ctx_t                          slot_ctx [NUM_SLOTS];
  logic [NUM_SLOTS-1:0]               slot_busy;
  stream_t                            strm [NUM_CHAN];
  xor_tag_t                           strm_xor [NUM_CHAN];
  logic [NUM_CHAN-1:0]                snap_valid;
  logic [NUM_CHAN-1:0]                snap_ready;
  logic [SLOT_W-1:0]                  snap_slot [NUM_CHAN];
  logic [SYND_BITS-1:0]               snap_synd [NUM_CHAN];
  logic                               sread_valid;
  logic                               sread_ready;
  logic [SLOT_W-1:0]                  sread_slot;
  logic                               sread_rvalid;
  logic [SYND_BITS-1:0]               sread_data;
  logic                               sread2_valid;
  logic                               sread2_ready;
  logic [SLOT_W-1:0]                  sread2_slot;
  logic                               sread2_rvalid;
  logic [SYND_BITS-1:0]               sread2_data;
  logic [NUM_CHAN-1:0]                meta_valid;
  logic [NUM_CHAN-1:0]                meta_ready;
  meta_wr_t                           meta_wr [NUM_CHAN];
  logic                               mread_valid;
  logic [SLOT_W-1:0]                  mread_slot;
  logic                               mread_rvalid;
  meta_t                              mread_data;
  logic [NUM_WP-1:0]                  wp_valid;
  logic [NUM_WP-1:0]                  wp_ready;
  word_req_t                          wp_req [NUM_WP];
  logic [NUM_WP-1:0]                  wp_rvalid;
  logic [AXI_DW-1:0]                  wp_rdata [NUM_WP];
  logic [NUM_QUEUES-1:0]              ss_req;
  logic [CHAN_W-1:0]                  ss_chan [NUM_QUEUES];
  logic [NUM_QUEUES-1:0][2:0]         soft_cap;
  logic                               ss_grant;
  logic [QUEUE_W-1:0]                 ss_grant_q;
  logic [SOFT_W-1:0]                  ss_grant_slot;
  logic                               ss_free_valid;
  logic [SOFT_W-1:0]                  ss_free_slot;
  logic [NUM_CHAN-1:0]                sp_valid;
  logic [NUM_CHAN-1:0]                sp_ready;
  soft_req_t                          sp_req [NUM_CHAN];
  logic [NUM_CHAN-1:0]                sp_rvalid;
  logic [SOFT_WORD_BITS-1:0]          sp_rdata [NUM_CHAN];
  logic                               cr_valid;
  logic                               cr_ready;
  soft_req_t                          cr_req;
  logic                               cr_rvalid;
  logic [SOFT_WORD_BITS-1:0]          cr_rdata;

  ilc_buf #(
    .NUM_FREE (NUM_FREE),
    .NUM_WP   (NUM_WP)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_chan_rst     (chan_rst),
    .i_q_aborting   (q_aborting),
    .i_shared_cap   (shared_cap),
    .i_die_rcv_cap  (die_rcv_cap),
    .i_rsv_cap      (rsv_cap),
    .i_alloc_req    (alloc_req),
    .i_alloc_ctx    (alloc_ctx),
    .o_alloc_ack    (alloc_ack),
    .o_alloc_ok     (alloc_ok),
    .o_alloc_slot   (alloc_slot),
    .i_free_valid   (free_valid),
    .i_free_slot    (free_slot),
    .i_rcvmark_valid(rcvmark_valid),
    .i_rcvmark_slot (rcvmark_slot),
    .o_slot_ctx     (slot_ctx),
    .o_slot_busy    (slot_busy),
    .o_park_wait    (park_wait),
    .i_park_end     (1'b0),
    .i_park_end_dq  ('0),
    .i_strm         (strm),
    .i_strm_xor     (strm_xor),
    .i_snap_valid   (snap_valid),
    .o_snap_ready   (snap_ready),
    .i_snap_slot    (snap_slot),
    .i_snap_synd    (snap_synd),
    .i_sread_valid  (sread_valid),
    .o_sread_ready  (sread_ready),
    .i_sread_slot   (sread_slot),
    .o_sread_rvalid (sread_rvalid),
    .o_sread_data   (sread_data),
    .i_sread2_valid (sread2_valid),
    .o_sread2_ready (sread2_ready),
    .i_sread2_slot  (sread2_slot),
    .o_sread2_rvalid(sread2_rvalid),
    .o_sread2_data  (sread2_data),
    .i_meta_valid   (meta_valid),
    .o_meta_ready   (meta_ready),
    .i_meta         (meta_wr),
    .i_mread_valid  (mread_valid),
    .i_mread_slot   (mread_slot),
    .o_mread_rvalid (mread_rvalid),
    .o_mread_data   (mread_data),
    .i_wp_valid     (wp_valid),
    .o_wp_ready     (wp_ready),
    .i_wp_req       (wp_req),
    .o_wp_rvalid    (wp_rvalid),
    .o_wp_rdata     (wp_rdata),
    .i_ss_req       (ss_req),
    .i_ss_chan      (ss_chan),
    .i_soft_cap     (soft_cap),
    .o_ss_grant     (ss_grant),
    .o_ss_grant_q   (ss_grant_q),
    .o_ss_grant_slot(ss_grant_slot),
    .i_ss_free_valid(ss_free_valid),
    .i_ss_free_slot (ss_free_slot),
    .i_sp_valid     (sp_valid),
    .o_sp_ready     (sp_ready),
    .i_sp_req       (sp_req),
    .o_sp_rvalid    (sp_rvalid),
    .o_sp_rdata     (sp_rdata),
    .i_cr_valid     (cr_valid),
    .o_cr_ready     (cr_ready),
    .i_cr_req       (cr_req),
    .o_cr_rvalid    (cr_rvalid),
    .o_cr_rdata     (cr_rdata)
  );

  // SLOT GEOMETRY
  function automatic int bank_of(int slot);
    return slot / SLOTS_PER_BANK;
  endfunction

  function automatic bit is_reserved(int slot);
    return (slot % SLOTS_PER_BANK) < RSV_PER_BANK;
  endfunction

  function automatic int owner_of(int slot);
    return bank_of(slot) / 2;
  endfunction

  // Recovery counts are kept per die and queue.
  function automatic int dq_of(sect_ctx_t ctx);
    return (int'(ctx.chan) * DIES_PER_CHAN + int'(ctx.die)) * NUM_QUEUES + int'(ctx.queue);
  endfunction

  // MODEL STATE
  slot_state_e       state [NUM_SLOTS];
  int                users [NUM_SLOTS];
  int                nwords [NUM_SLOTS];
  mode_t             slot_mode [NUM_SLOTS];
  logic [AXI_DW-1:0] words [NUM_SLOTS][SLOT_WORDS];
  sect_ctx_t         ctx_model [NUM_SLOTS];
  bit                busy_m [NUM_SLOTS];
  bit                mark_m [NUM_SLOTS];
  int                qcnt_m [NUM_QUEUES];
  int                qfree_m [NUM_QUEUES];           // shared frees at this edge
  int                rcnt_m [NUM_CHAN][NUM_QUEUES];  // reserved slots by channel and queue
  int                rfree_m [NUM_CHAN][NUM_QUEUES]; // reserved frees at this edge
  int                dq_m [NUM_DQ];
  logic [NUM_FREE-1:0] free_valid_d = '0;             // frees in the allocator's input register
  logic [SLOT_W-1:0] free_slot_d [NUM_FREE];

  // History by edge, newest first: busy, counts and caps after each edge.
  bit                busy_h [HIST][NUM_SLOTS];
  int                qcnt_h [HIST][NUM_QUEUES];
  int                qfree_h [HIST][NUM_QUEUES];
  int                rcnt_h [HIST][NUM_CHAN][NUM_QUEUES];
  int                rfree_h [HIST][NUM_CHAN][NUM_QUEUES];
  int                dq_h [HIST][NUM_DQ];
  logic [NUM_QUEUES-1:0][5:0] cap_h [HIST];
  logic [4:0]        rcap_h [HIST];
  logic [RSV_CAP_W-1:0] rsv_cap_h [HIST];

  // Slot table entries to check on the next edge, when the context shows.
  typedef struct {
    int        slot;
    sect_ctx_t ctx;
  } ctx_check_t;

  ctx_check_t        ctx_check_q[$];

  // Stream jobs handed from the allocation checker to the channel streamers.
  int                fill_q [NUM_CHAN][$];

  // Rebuild members handed from the rebuild driver to the channel streamers.
  typedef struct {
    int          slot;
    bit          first;
    meta_t       meta;
  } member_t;

  member_t           member_q [NUM_CHAN][$];
  meta_wr_t          xmeta_q [NUM_CHAN][$];
  bit                member_done;
  int                rebuild_slot = -1;
  bit                rebuilt [NUM_SLOTS];
  bit                meta_rebuilt [NUM_SLOTS];
  int                rebuilds_done = 0;
  int                members_done = 0;
  int                xor_reads_checked = 0;
  int                xor_mreads_checked = 0;
  int                xor_mwrites = 0;

  // Statistics
  int                grants_rsv = 0;
  int                grants_sh = 0;
  int                refusals = 0;
  int                refusals_die = 0;
  int                reads_checked = 0;
  int                fills_done = 0;
  int                sreads_checked = 0;
  int                mreads_checked = 0;
  int                bank_grants [NUM_BANKS];
  int                max_wait [NUM_WP];

  // Word port requesters
  int                wait_cycles [NUM_WP];
  read_exp_t         rd_q [NUM_WP][$];
  sread_exp_t        sread_q[$];
  mread_exp_t        mread_q[$];
  logic [SYND_BITS-1:0] synd_model [NUM_SLOTS];
  meta_t             meta_model [NUM_SLOTS];
  bit                synd_known [NUM_SLOTS];
  bit                meta_known [NUM_SLOTS];
  logic [1:0]        class_last [NUM_BANKS][2];  // last winner in the correction and recompute classes

  // Second syndrome reader
  sread_exp_t        sread2_q[$];
  int                sreads2_checked = 0;
  int                reader_passed [2];               // other reader's takes while this one waits
  int                reader_wait [2];
  int                max_reader_wait = 0;

  // Park waits and holds, read from the allocator by edge, newest first.
  // The late counts keep a dropped hold for one more cycle, as the
  // allocator's counts do.
  logic [NUM_DQ-1:0] hold_h [HIST];
  logic [NUM_DQ-1:0] hold_sh_h [HIST];
  logic [NUM_DQ-1:0] wait_h [HIST];
  logic [NUM_DQ-1:0] refused_h [HIST];
  logic [NUM_QUEUES-1:0] abort_h [HIST];
  int                rsv_hold_late_h [HIST][NUM_CHAN];
  int                sh_hold_late_h [HIST];
  int                q_hold_h [HIST][NUM_QUEUES];
  int                q_hold_late_h [HIST][NUM_QUEUES];
  int                rq_hold_h [HIST][NUM_CHAN][NUM_QUEUES];  // reserved holds
  int                rq_hold_late_h [HIST][NUM_CHAN][NUM_QUEUES];
  logic [NUM_DQ-1:0] refused_now;
  int                woken_m [NUM_DQ];                // offers without a hold since the last grant
  int                waits_set = 0;
  int                wakes = 0;
  int                holds_given = 0;
  int                holds_taken = 0;
  int                holds_dropped = 0;
  int                abort_left = 0;
  int                abort_queue = 0;

  // Recovery allowance coverage
  int                grants_beside_cap = 0;           // grants beside a queue at its cap

  // Reserved cap coverage
  int                rsv_cap_answers = 0;             // answers at RSV_CAP with a reserved slot free
  int                rsv_cap_refusals = 0;
  int                rsv_beside_cap = 0;              // reserved grants beside a queue at RSV_CAP
  int                rsv_cap_writes = 0;

  // Soft slot allocator model
  int                ss_list [NUM_QUEUES][$];         // channels of each queue's waiting heads
  bit                ss_busy_m [NUM_SOFT_SLOTS];
  int                ss_owner_m [NUM_SOFT_SLOTS];
  int                ss_held_m [NUM_QUEUES];
  int                ss_ptr_m = 0;                    // shared slots
  int                ss_rsv_ptr_m [SOFT_RSV];         // reserved slot of each channel
  bit                ss_exp_valid = 1'b0;
  int                ss_exp_q;
  bit                ss_exp_rsv;
  bit                ss_exp_shfree [NUM_SOFT_SLOTS];
  logic [NUM_QUEUES-1:0][2:0] ss_exp_cap;            // caps in the decision cycle
  int                ss_exp_chan;
  int                ss_mine[$];                      // soft slots held by the requesters
  int                ss_grants_rsv = 0;
  int                ss_grants_sh = 0;
  bit                ss_prev_valid = 1'b0;            // grant of the cycle before
  // The grant is combinational on this bench's inputs, so it is sampled in
  // mid-cycle, after the inputs of the cycle have settled.
  logic              ss_grant_s;
  logic [QUEUE_W-1:0] ss_grant_q_s;
  logic [SOFT_W-1:0] ss_grant_slot_s;

  always @(negedge clk) begin
    ss_grant_s = ss_grant;
    ss_grant_q_s = ss_grant_q;
    ss_grant_slot_s = ss_grant_slot;
  end
  int                ss_prev_q = 0;
  int                ss_frees = 0;
  int                ss_cap_waits = 0;

  // Soft store model
  logic [SOFT_WORD_BITS-1:0] soft_m [NUM_SOFT_SLOTS][SOFT_WORDS];
  bit                soft_known [NUM_SOFT_SLOTS][SOFT_WORDS];
  soft_exp_t         sp_q [NUM_CHAN][$];
  soft_exp_t         cr_q[$];
  int                soft_writes = 0;
  int                soft_reads_checked = 0;
  int                cr_reads_checked = 0;
  int                cr_waits = 0;
  int                cr_wait = 0;

  function automatic int pick_ready_slot();
    int tries;
    int s;
    for (tries = 0; tries < 20; tries++) begin
      s = int'($urandom_range(NUM_SLOTS - 1));
      if (state[s] == SL_READY && nwords[s] > 0) return s;
    end
    return -1;
  endfunction

  function automatic logic [SYND_BITS-1:0] random_synd();
    logic [SYND_BITS-1:0] v;
    for (int k = 0; k < SYND_BITS / 32 + 1; k++) v = {v, $urandom()};
    return v;
  endfunction

  // ALLOCATION CHECK
  // Ack seen at this edge: decision made two cycles ago with the counts of
  // that cycle, and candidates from the slot state one cycle before. The
  // recovery allowance of that decision counts marks and frees up to three
  // cycles before it. Both caps are those of the cycle before the decision. A
  // shared slot freed in the two cycles before the decision may still count
  // against its queue's cap, so a refusal is checked against that count and
  // a grant against the true one. Reserved slots are counted against
  // RSV_CAP per channel and queue in the same way, and a queue at that cap
  // goes on to the shared slots. Slots held for parked jobs count as taken
  // for every request but the holder's, which must be granted a slot of the
  // held kind.
  task automatic check_acks();
    int sh_taken;
    int q_taken [NUM_QUEUES];
    sh_taken = 0;
    refused_now = '0;
    foreach (q_taken[q]) q_taken[q] = 0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (alloc_ack[c]) begin
        sect_ctx_t ctx;
        int        dq;
        int        q;
        bit        blocked;
        bit        holder;
        bit        holder_sh;
        int        rsv_free_cnt;
        bit        rsv_free;
        int        sh_free;
        bit        room;
        bit        room_late;
        bit        rsv_room;
        bit        rsv_room_late;
        int        slot;
        ctx = alloc_ctx[c];
        dq = dq_of(ctx);
        q = int'(ctx.queue);
        blocked = rcap_h[1] != 0 && dq_h[3][dq] >= int'(rcap_h[1]);
        holder = hold_h[0][dq];
        holder_sh = hold_sh_h[0][dq];
        rsv_free_cnt = 0;
        sh_free = -sh_taken;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (!busy_h[2][s] && !busy_h[1][s]) begin
            if (is_reserved(s) && owner_of(s) == c) rsv_free_cnt++;
            if (!is_reserved(s)) sh_free++;
          end
        end
        rsv_free = rsv_free_cnt > rsv_hold_late_h[1][c];
        room = qcnt_h[1][q] + q_hold_h[0][q] + q_taken[q] < int'(cap_h[1][q]);
        room_late = qcnt_h[1][q] + q_hold_late_h[0][q] + qfree_h[1][q] + qfree_h[2][q] + q_taken[q]
                    < int'(cap_h[1][q]);
        rsv_room = rcnt_h[1][c][q] + rq_hold_h[0][c][q] < int'(rsv_cap_h[1]);
        rsv_room_late = rcnt_h[1][c][q] + rq_hold_late_h[0][c][q] + rfree_h[1][c][q] + rfree_h[2][c][q]
                        < int'(rsv_cap_h[1]);
        if (!holder && !blocked && rsv_free && !rsv_room_late) rsv_cap_answers++;
        slot = int'(alloc_slot[c]);
        if (!alloc_req[c]) begin
          $error("alloc ch%0d: ack without a request", c);
          errors++;
        end
        if (alloc_ok[c]) begin
          if (busy_m[slot] || busy_h[1][slot] || busy_h[2][slot]) begin
            $error("alloc ch%0d: slot %0d granted while busy", c, slot);
            errors++;
          end
          if (holder) begin
            if (is_reserved(slot) == holder_sh) begin
              $error("alloc ch%0d: die %0d queue %0d held a %s slot and got slot %0d", c,
                     dq / NUM_QUEUES, q, holder_sh ? "shared" : "reserved", slot);
              errors++;
            end
            holds_taken++;
          end else if (blocked) begin
            $error("alloc ch%0d: granted although die %0d queue %0d is at its recovery cap", c,
                   dq / NUM_QUEUES, q);
            errors++;
          end
          if (is_reserved(slot)) begin
            if (owner_of(slot) != c) begin
              $error("alloc ch%0d: reserved slot %0d of channel %0d granted", c, slot, owner_of(slot));
              errors++;
            end
            if (!holder && !rsv_room) begin
              $error("alloc ch%0d: queue %0d given a reserved slot past its reserved cap %0d", c, q,
                     rsv_cap_h[1]);
              errors++;
            end
            for (int o = 0; o < NUM_QUEUES; o++) begin
              if (o != q && rcnt_h[1][c][o] >= int'(rsv_cap_h[1])) begin
                rsv_beside_cap++;
                break;
              end
            end
            rcnt_m[c][q]++;
            grants_rsv++;
          end else begin
            if (!holder) begin
              if (rsv_free && rsv_room_late) begin
                $error("alloc ch%0d: shared slot %0d granted while a reserved slot was free", c, slot);
                errors++;
              end
              if (!room) begin
                $error("alloc ch%0d: queue %0d over its shared cap %0d", c, q, cap_h[1][q]);
                errors++;
              end
              sh_taken++;
              q_taken[q]++;
            end
            qcnt_m[q]++;
            grants_sh++;
          end
          for (int o = 0; o < NUM_QUEUES; o++) begin
            int dq_other;
            dq_other = dq - q + o;
            if (o != q && rcap_h[1] != 0 && dq_h[3][dq_other] >= int'(rcap_h[1])) begin
              grants_beside_cap++;
              break;
            end
          end
          busy_m[slot] = 1'b1;
          ctx_model[slot] = ctx;
          state[slot] = SL_ALLOC;
          nwords[slot] = 0;
          if (fill_q[c].size() == 0 && $urandom_range(9) < 8) fill_q[c].push_back(slot);
          else state[slot] = SL_READY;
          if (!slot_busy[slot]) begin
            $error("alloc ch%0d: slot %0d not busy in the answer cycle", c, slot);
            errors++;
          end
          ctx_check_q.push_back('{slot: slot, ctx: ctx});
        end else begin
          refusals++;
          if (blocked) refusals_die++;
          refused_now[dq] = 1'b1;
          if (holder) begin
            $error("alloc ch%0d: refused while die %0d queue %0d holds a slot", c, dq / NUM_QUEUES, q);
            errors++;
          end
          if (!holder && !blocked && rsv_free && !rsv_room_late) rsv_cap_refusals++;
          if (!holder && !blocked && ((rsv_free && rsv_room_late) || (sh_free > sh_hold_late_h[1] && room_late)))
          begin
            $error("alloc ch%0d: refused with reserved free %0b, reserved room %0b, shared free %0d, room %0b",
                   c, rsv_free, rsv_room_late, sh_free, room_late);
            errors++;
          end
        end
      end
    end
  endtask

  // PARK WAITS AND HOLDS
  // A hold given in one cycle shows in the next with its wait bit cleared.
  // A hold ends by the grant of its own die and queue, answered in the cycle
  // after the decision that took it, or by a drop in the cycle before. This
  // bench keeps every channel out of reset, so only aborts drop.
  task automatic check_holds();
    logic [NUM_DQ-1:0] hold;
    logic [NUM_DQ-1:0] hold_sh;
    logic [NUM_DQ-1:0] waits;
    logic [NUM_DQ-1:0] dropped;
    int                rises;
    int                free_sh;
    int                held_sh;
    hold = u_dut.u_alloc.hold_r;
    hold_sh = u_dut.u_alloc.hold_sh_r;
    waits = park_wait;
    rises = 0;
    for (int i = 0; i < NUM_DQ; i++) begin
      int  c;
      bit  taken;
      c = i / (DIES_PER_CHAN * NUM_QUEUES);
      dropped[i] = abort_h[0][i%NUM_QUEUES];
      taken = alloc_ack[c] && alloc_ok[c] && dq_of(alloc_ctx[c]) == i;
      if (hold[i] && !hold_h[0][i]) begin
        rises++;
        holds_given++;
        if (!wait_h[0][i]) begin
          $error("hold given to die %0d queue %0d, which did not wait", i / NUM_QUEUES, i % NUM_QUEUES);
          errors++;
        end
        // The offer saw counts of the cycle before it, which hold at least
        // the slots busy then or in the offer cycle.
        if (!hold_sh[i]) begin
          int q;
          int held;
          q = i % NUM_QUEUES;
          held = (rcnt_h[1][c][q] > rcnt_h[2][c][q]) ? rcnt_h[1][c][q] : rcnt_h[2][c][q];
          if (held + rq_hold_h[1][c][q] >= int'(rsv_cap_h[2])) begin
            $error("reserved hold given to die %0d queue %0d with %0d reserved slots and holds, cap %0d",
                   i / NUM_QUEUES, q, held + rq_hold_h[1][c][q], rsv_cap_h[2]);
            errors++;
          end
        end
      end
      if (!hold[i] && hold_h[0][i] && !taken) begin
        if (dropped[i]) begin
          holds_dropped++;
        end else begin
          $error("hold of die %0d queue %0d ended without its grant", i / NUM_QUEUES, i % NUM_QUEUES);
          errors++;
        end
      end
      if (waits[i] && !wait_h[0][i]) begin
        waits_set++;
        if (!refused_h[0][i]) begin
          $error("wait bit of die %0d queue %0d set without a refusal", i / NUM_QUEUES, i % NUM_QUEUES);
          errors++;
        end
      end
      // The first two offers after a grant lower the wait bit alone, and
      // the next one brings a hold.
      if (!waits[i] && wait_h[0][i] && !dropped[i]) begin
        if (hold[i] && !hold_h[0][i] && woken_m[i] < 2) begin
          $error("hold given to die %0d queue %0d at offer %0d", i / NUM_QUEUES, i % NUM_QUEUES,
                 woken_m[i] + 1);
          errors++;
        end
        if (!(hold[i] && !hold_h[0][i]) && woken_m[i] >= 2) begin
          $error("die %0d queue %0d offered a third time without a hold", i / NUM_QUEUES, i % NUM_QUEUES);
          errors++;
        end
        if (!hold[i]) begin
          wakes++;
          woken_m[i]++;
        end
      end
      if (taken || dropped[i]) woken_m[i] = 0;
      if (refused_h[0][i] && !dropped[i] && !waits[i]) begin
        $error("refusal of die %0d queue %0d left its wait bit low", i / NUM_QUEUES, i % NUM_QUEUES);
        errors++;
      end
      if (waits[i] && hold[i]) begin
        $error("die %0d queue %0d both waits and holds", i / NUM_QUEUES, i % NUM_QUEUES);
        errors++;
      end
    end
    if (rises > 1) begin
      $error("%0d holds given in one cycle", rises);
      errors++;
    end
    if (rises > 0 && alloc_ack != '0) begin
      $error("hold given in the cycle of a decision");
      errors++;
    end

    // Held slots stay free for their holders.
    free_sh = 0;
    held_sh = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!slot_busy[s] && !is_reserved(s)) free_sh++;
    end
    for (int i = 0; i < NUM_DQ; i++) begin
      if (hold[i] && hold_sh[i]) held_sh++;
    end
    if (held_sh > free_sh) begin
      $error("%0d shared holds with %0d shared slots free", held_sh, free_sh);
      errors++;
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      int free_rsv;
      int held_rsv;
      free_rsv = 0;
      held_rsv = 0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (!slot_busy[s] && is_reserved(s) && owner_of(s) == c) free_rsv++;
      end
      for (int i = c * DIES_PER_CHAN * NUM_QUEUES; i < (c + 1) * DIES_PER_CHAN * NUM_QUEUES; i++) begin
        if (hold[i] && !hold_sh[i]) held_rsv++;
      end
      if (held_rsv > free_rsv) begin
        $error("channel %0d: %0d reserved holds with %0d reserved slots free", c, held_rsv, free_rsv);
        errors++;
      end
    end
  endtask

  task automatic record_holds();
    logic [NUM_DQ-1:0] hold;
    logic [NUM_DQ-1:0] late;
    logic [NUM_DQ-1:0] kind;
    for (int h = HIST - 1; h > 0; h--) begin
      hold_h[h] = hold_h[h-1];
      hold_sh_h[h] = hold_sh_h[h-1];
      wait_h[h] = wait_h[h-1];
      refused_h[h] = refused_h[h-1];
      abort_h[h] = abort_h[h-1];
      rsv_hold_late_h[h] = rsv_hold_late_h[h-1];
      sh_hold_late_h[h] = sh_hold_late_h[h-1];
      q_hold_h[h] = q_hold_h[h-1];
      q_hold_late_h[h] = q_hold_late_h[h-1];
      rq_hold_h[h] = rq_hold_h[h-1];
      rq_hold_late_h[h] = rq_hold_late_h[h-1];
    end
    hold = u_dut.u_alloc.hold_r;
    kind = u_dut.u_alloc.hold_sh_r;
    late = hold | u_dut.u_alloc.drop_r;
    hold_h[0] = hold;
    hold_sh_h[0] = kind;
    wait_h[0] = park_wait;
    refused_h[0] = refused_now;
    abort_h[0] = q_aborting;
    foreach (rsv_hold_late_h[0][c]) rsv_hold_late_h[0][c] = 0;
    foreach (q_hold_h[0][q]) begin
      q_hold_h[0][q] = 0;
      q_hold_late_h[0][q] = 0;
    end
    sh_hold_late_h[0] = 0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        rq_hold_h[0][c][q] = 0;
        rq_hold_late_h[0][c][q] = 0;
      end
    end
    for (int i = 0; i < NUM_DQ; i++) begin
      int c;
      c = i / (DIES_PER_CHAN * NUM_QUEUES);
      if (late[i] && !kind[i]) rsv_hold_late_h[0][c]++;
      if (late[i] && !kind[i]) rq_hold_late_h[0][c][i%NUM_QUEUES]++;
      if (hold[i] && !kind[i]) rq_hold_h[0][c][i%NUM_QUEUES]++;
      if (late[i] && kind[i]) begin
        sh_hold_late_h[0]++;
        q_hold_late_h[0][i%NUM_QUEUES]++;
      end
      if (hold[i] && kind[i]) q_hold_h[0][i%NUM_QUEUES]++;
    end
  endtask

  // STREAMERS
  task automatic stream_sector(int c, int slot, mode_t mode, bit dense);
    int code_len;
    int len;
    int pos;
    byte unsigned data [];
    code_len = int'(code_bytes(mode));
    len = int'(flash_bytes(mode));
    data = new[len];
    foreach (data[i]) data[i] = 8'($urandom_range(255));
    state[slot] = SL_FILLING;
    pos = 0;
    while (pos < len) begin
      stream_t beat;
      int      n;
      if (!dense && $urandom_range(4) == 0) repeat ($urandom_range(2, 1)) @(posedge clk);
      n = dense ? 4 : int'($urandom_range(4, 1));
      if (n > len - pos) n = len - pos;
      beat = '0;
      beat.valid = 1'b1;
      beat.sof = pos == 0;
      beat.eof = pos + n == len;
      beat.nbytes = 3'(n);
      beat.offset = SECLEN_W'(pos);
      beat.slot = SLOT_W'(slot);
      for (int k = 0; k < n; k++) begin
        beat.data[8*k+:8] = data[pos+k];
        beat.meta_mask[k] = pos + k >= code_len;
      end
      strm[c] <= beat;
      @(posedge clk);
      strm[c] <= '0;
      pos += n;
    end
    nwords[slot] = (code_len + WORD_BYTES - 1) / WORD_BYTES;
    slot_mode[slot] = mode;
    rebuilt[slot] = 1'b0;
    for (int w = 0; w < SLOT_WORDS; w++) words[slot][w] = '0;
    for (int k = 0; k < code_len; k++) words[slot][k/WORD_BYTES][8*(k%WORD_BYTES)+:8] = data[k];
    repeat (12) @(posedge clk);
    state[slot] = SL_READY;
    fills_done++;
  endtask

  // A rebuild member at full rate, four bytes every cycle. The expected slot
  // words are the first member's code bytes XOR those of every later one.
  task automatic stream_member(int c, member_t mb);
    int         code_len;
    int         len;
    int         pos;
    mode_t      mode;
    xor_tag_t   tag;
    meta_wr_t   m;
    byte unsigned data [];
    mode = slot_mode[mb.slot];
    code_len = int'(code_bytes(mode));
    len = int'(flash_bytes(mode));
    data = new[len];
    foreach (data[i]) data[i] = 8'($urandom_range(255));
    tag.valid = 1'b1;
    tag.first = mb.first;
    tag.slot = SLOT_W'(mb.slot);
    tag.num = XNUM_W'($urandom());
    pos = 0;
    while (pos < len) begin
      stream_t beat;
      int      n;
      n = (len - pos < 4) ? len - pos : 4;
      beat = '0;
      beat.valid = 1'b1;
      beat.sof = pos == 0;
      beat.eof = pos + n == len;
      beat.nbytes = 3'(n);
      beat.offset = SECLEN_W'(pos);
      beat.slot = SLOT_W'(mb.slot);
      for (int k = 0; k < n; k++) begin
        beat.data[8*k+:8] = data[pos+k];
        beat.meta_mask[k] = pos + k >= code_len;
      end
      strm[c] <= beat;
      strm_xor[c] <= tag;
      @(posedge clk);
      strm[c] <= '0;
      pos += n;
    end
    strm_xor[c] <= '0;
    for (int k = 0; k < code_len; k++) begin
      if (mb.first) begin
        if (k % WORD_BYTES == 0) words[mb.slot][k/WORD_BYTES] = '0;
        words[mb.slot][k/WORD_BYTES][8*(k%WORD_BYTES)+:8] = data[k];
      end else begin
        words[mb.slot][k/WORD_BYTES][8*(k%WORD_BYTES)+:8] ^= data[k];
      end
    end
    m.slot = SLOT_W'(mb.slot);
    m.rebuild = 1'b1;
    m.acc = !mb.first;
    m.meta = mb.meta;
    xmeta_q[c].push_back(m);
    wait (xmeta_q[c].size() == 0);
    // The last word's write-back lands a few cycles after eof.
    repeat (8) @(posedge clk);
    members_done++;
    member_done = 1'b1;
  endtask

  // One rebuild at a time over a filled slot that no port uses, each member
  // from a random channel and the next one only once the last has ended.
  task automatic rebuild_driver();
    forever begin
      int slot;
      int count;
      repeat ($urandom_range(200, 20)) @(posedge clk);
      @(negedge clk);
      slot = pick_ready_slot();
      if (slot < 0 || users[slot] != 0) continue;
      begin
        bit freeing_now;
        freeing_now = 1'b0;
        for (int k = 0; k < NUM_FREE; k++) begin
          if (free_valid[k] && int'(free_slot[k]) == slot) freeing_now = 1'b1;
        end
        if (freeing_now) continue;
      end
      state[slot] = SL_FILLING;
      rebuild_slot = slot;
      count = int'($urandom_range(4, 2));
      for (int g = 0; g < count; g++) begin
        member_t mb;
        mb.slot = slot;
        mb.first = g == 0;
        mb.meta = {$urandom(), $urandom(), $urandom(), $urandom(), 1'($urandom_range(3) == 0)};
        member_done = 1'b0;
        member_q[$urandom_range(NUM_CHAN - 1)].push_back(mb);
        wait (member_done);
      end
      rebuild_slot = -1;
      rebuilt[slot] = 1'b1;
      meta_rebuilt[slot] = 1'b1;
      rebuilds_done++;
      @(negedge clk);
      state[slot] = SL_READY;
    end
  endtask

  function automatic mode_t random_mode();
    mode_t m;
    m = '0;
    m.sect_1k = 1'($urandom_range(1));
    m.tsel = tsel_e'($urandom_range(5));
    return m;
  endfunction

  task automatic streamer(int c);
    forever begin
      if (member_q[c].size() != 0) begin
        stream_member(c, member_q[c][0]);
        void'(member_q[c].pop_front());
      end else if (fill_stress) begin
        // Four channels at full rate into slots of one bank.
        int slot;
        slot = SLOTS_PER_BANK * ((int'(cycle) / 3000) % NUM_BANKS) + c + NUM_CHAN * ($urandom_range(1));
        if (state[slot] == SL_READY && users[slot] == 0) begin
          stream_sector(c, slot, random_mode(), 1'b1);
        end else begin
          @(posedge clk);
        end
      end else if (fill_q[c].size() != 0) begin
        stream_sector(c, fill_q[c][0], random_mode(), $urandom_range(3) == 0);
        void'(fill_q[c].pop_front());
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // SOFT SLOT ALLOCATOR CHECK
  // A decision shows at the outputs in its own cycle, in which the requester
  // pops its head. The model predicts it from the state of that cycle and
  // checks it on the edge that ends the cycle.
  function automatic int random_soft_word();
    return int'($urandom_range(SOFT_WORDS - 1));
  endfunction

  function automatic logic [SOFT_WORD_BITS-1:0] random_soft_data();
    logic [SOFT_WORD_BITS-1:0] v;
    for (int k = 0; k < SOFT_WORD_BITS / 32 + 1; k++) v = {v, $urandom()};
    return v;
  endfunction

  task automatic check_soft_grant();
    int slot;
    int q;
    ss_prev_valid = ss_grant_s;
    ss_prev_q = int'(ss_grant_q_s);
    if (ss_grant_s != ss_exp_valid) begin
      $error("soft grant %0b, model expects %0b", ss_grant_s, ss_exp_valid);
      errors++;
    end
    if (!ss_grant_s) return;
    q = int'(ss_grant_q_s);
    slot = int'(ss_grant_slot_s);
    if (ss_exp_valid && q != ss_exp_q) begin
      $error("soft grant to queue %0d, round-robin model expects queue %0d", q, ss_exp_q);
      errors++;
    end
    if (ss_busy_m[slot]) begin
      $error("soft slot %0d granted while held", slot);
      errors++;
    end
    if (slot < SOFT_RSV) begin
      if (!ss_exp_rsv || slot != ss_exp_chan) begin
        $error("soft slot %0d granted to queue %0d whose head is on channel %0d", slot, q,
               ss_exp_chan);
        errors++;
      end
      ss_grants_rsv++;
    end else begin
      if (!ss_exp_shfree[slot]) begin
        $error("shared soft slot %0d granted although it was held in the decision cycle", slot);
        errors++;
      end
      if (ss_exp_rsv) begin
        $error("shared soft slot %0d granted while channel %0d's own was free", slot, ss_exp_chan);
        errors++;
      end
      if (ss_held_m[q] >= int'(ss_exp_cap[q])) begin
        $error("shared soft slot %0d granted to queue %0d at its cap %0d", slot, q, ss_exp_cap[q]);
        errors++;
      end
      ss_held_m[q]++;
      ss_grants_sh++;
    end
    ss_busy_m[slot] = 1'b1;
    ss_owner_m[slot] = q;
    ss_mine.push_back(slot);
    if (ss_list[q].size() == 0) begin
      $error("soft grant to queue %0d with no waiting head", q);
      errors++;
    end else begin
      void'(ss_list[q].pop_front());
    end
  endtask

  // Decision of the cycle now ending, from the model state of that cycle.
  task automatic predict_soft_grant();
    bit sh_any;
    bit found;
    sh_any = 1'b0;
    for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
      ss_exp_shfree[s] = s >= SOFT_RSV && !ss_busy_m[s];
      sh_any |= ss_exp_shfree[s];
    end
    found = 1'b0;
    ss_exp_valid = 1'b0;
    ss_exp_cap = soft_cap;

    // Reserved slots first, lowest channel first, each from its own pointer
    for (int c = 0; c < SOFT_RSV; c++) begin
      for (int k = 0; k < NUM_QUEUES; k++) begin
        int q;
        q = (ss_rsv_ptr_m[c] + k) % NUM_QUEUES;
        if (!found && !ss_busy_m[c] && ss_req[q] && int'(ss_chan[q]) == c
            && !(ss_prev_valid && ss_prev_q == q)) begin
          found = 1'b1;
          ss_exp_valid = 1'b1;
          ss_exp_q = q;
          ss_exp_rsv = 1'b1;
          ss_exp_chan = c;
          ss_rsv_ptr_m[c] = (q + 1) % NUM_QUEUES;
        end
      end
    end

    // Shared slots under the caps
    for (int k = 0; k < NUM_QUEUES; k++) begin
      int  q;
      int  c;
      bit  rsv_ok;
      bit  sh_ok;
      q = (ss_ptr_m + k) % NUM_QUEUES;
      c = int'(ss_chan[q]);
      rsv_ok = !ss_busy_m[c];
      sh_ok = sh_any && ss_held_m[q] < int'(soft_cap[q]);
      if (ss_req[q] && !rsv_ok && sh_any && !sh_ok) ss_cap_waits++;
      if (!found && ss_req[q] && !rsv_ok && sh_ok && !(ss_prev_valid && ss_prev_q == q)) begin
        found = 1'b1;
        ss_exp_valid = 1'b1;
        ss_exp_q = q;
        ss_exp_rsv = 1'b0;
        ss_exp_chan = c;
        ss_ptr_m = (q + 1) % NUM_QUEUES;
      end
    end
  endtask

  task automatic apply_soft_free();
    int slot;
    if (!ss_free_valid) return;
    slot = int'(ss_free_slot);
    ss_frees++;
    if (slot >= SOFT_RSV) ss_held_m[ss_owner_m[slot]]--;
    ss_busy_m[slot] = 1'b0;
  endtask

  task automatic drive_soft_slots();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (ss_list[q].size() < 4 && $urandom_range(99) < (tight_caps ? 8 : 4)) begin
        ss_list[q].push_back(int'($urandom_range(NUM_CHAN - 1)));
      end
      ss_req[q] <= ss_list[q].size() != 0;
      if (ss_list[q].size() != 0) ss_chan[q] <= CHAN_W'(ss_list[q][0]);
      else ss_chan[q] <= CHAN_W'($urandom_range(NUM_CHAN - 1));
    end
    ss_free_valid <= 1'b0;
    if (ss_mine.size() != 0 && $urandom_range(99) < (tight_caps ? 8 : 15)) begin
      int k;
      k = int'($urandom_range(ss_mine.size() - 1));
      ss_free_valid <= 1'b1;
      ss_free_slot <= SOFT_W'(ss_mine[k]);
      ss_mine.delete(k);
    end
    if ($urandom_range(299) == 0) begin
      for (int q = 0; q < NUM_QUEUES; q++) soft_cap[q] <= 3'($urandom_range(tight_caps ? 2 : 4));
    end
  endtask

  // SOFT STORE CHECK
  task automatic check_soft_store();
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (sp_valid[c] && !sp_ready[c]) begin
        $error("soft lane %0d refused", c);
        errors++;
      end
      if (sp_valid[c] && sp_ready[c]) begin
        int ss;
        int w;
        ss = int'(sp_req[c].soft_slot);
        w = int'(sp_req[c].word);
        if (sp_req[c].we) begin
          soft_m[ss][w] = sp_req[c].wdata;
          soft_known[ss][w] = 1'b1;
          soft_writes++;
        end else begin
          sp_q[c].push_back('{cycle: cycle, data: soft_m[ss][w], soft_slot: ss, word: w});
        end
      end
    end
    if (cr_valid) begin
      bit clash;
      clash = 1'b0;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (sp_valid[c] && sp_req[c].soft_slot == cr_req.soft_slot) clash = 1'b1;
      end
      if (cr_ready) begin
        int ss;
        int w;
        ss = int'(cr_req.soft_slot);
        w = int'(cr_req.word);
        if (clash) begin
          $error("Chase read of soft slot %0d taken while a lane uses it", ss);
          errors++;
        end
        cr_q.push_back('{cycle: cycle, data: soft_m[ss][w], soft_slot: ss, word: w});
        cr_wait = 0;
      end else begin
        if (!clash) begin
          $error("Chase read of soft slot %0d refused without a lane on it", cr_req.soft_slot);
          errors++;
        end
        cr_waits++;
        cr_wait++;
        if (cr_wait > CR_WAIT_LIMIT) begin
          $error("Chase read waited %0d cycles", cr_wait);
          errors++;
          cr_wait = 0;
        end
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (sp_rvalid[c]) begin
        soft_exp_t ex;
        if (sp_q[c].size() == 0) begin
          $error("soft lane %0d: read data without a request", c);
          errors++;
        end else begin
          ex = sp_q[c].pop_front();
          soft_reads_checked++;
          if (cycle != ex.cycle + 2 || sp_rdata[c] !== ex.data) begin
            $error("soft lane %0d: slot %0d word %0d after %0d cycles, data %s", c, ex.soft_slot,
                   ex.word, cycle - ex.cycle, sp_rdata[c] === ex.data ? "ok" : "wrong");
            errors++;
          end
        end
      end
    end
    if (cr_rvalid) begin
      soft_exp_t ex;
      if (cr_q.size() == 0) begin
        $error("Chase port: read data without a request");
        errors++;
      end else begin
        ex = cr_q.pop_front();
        cr_reads_checked++;
        if (cycle != ex.cycle + 2 || cr_rdata !== ex.data) begin
          $error("Chase port: slot %0d word %0d after %0d cycles, data %s", ex.soft_slot, ex.word,
                 cycle - ex.cycle, cr_rdata === ex.data ? "ok" : "wrong");
          errors++;
        end
      end
    end
  endtask

  // Lanes take distinct soft slots from a fresh shuffle each cycle.
  task automatic drive_soft_store();
    int order [NUM_SOFT_SLOTS];
    for (int k = 0; k < NUM_SOFT_SLOTS; k++) order[k] = k;
    for (int k = NUM_SOFT_SLOTS - 1; k > 0; k--) begin
      int j;
      int t;
      j = int'($urandom_range(k));
      t = order[k];
      order[k] = order[j];
      order[j] = t;
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      soft_req_t r;
      r.soft_slot = SOFT_W'(order[c]);
      r.word = SOFT_ADDR_W'(random_soft_word());
      r.we = !soft_known[order[c]][r.word] || $urandom_range(1) == 0;
      r.wdata = random_soft_data();
      sp_valid[c] <= $urandom_range(9) < 6;
      sp_req[c] <= r;
    end
    if (!cr_valid || cr_ready) begin
      soft_req_t r;
      r = '0;
      r.soft_slot = SOFT_W'($urandom_range(NUM_SOFT_SLOTS - 1));
      r.word = SOFT_ADDR_W'(random_soft_word());
      cr_valid <= soft_known[r.soft_slot][r.word] && $urandom_range(1) == 0;
      cr_req <= r;
    end
  endtask

  // SECOND SYNDROME READER CHECK
  task automatic check_sread2();
    bit take [2];
    bit want [2];
    take[0] = sread_valid && sread_ready;
    take[1] = sread2_valid && sread2_ready;
    want[0] = sread_valid;
    want[1] = sread2_valid;
    if (take[0] && take[1]) begin
      $error("both syndrome readers taken in one cycle");
      errors++;
    end
    for (int r = 0; r < 2; r++) begin
      if (take[r]) begin
        reader_passed[r] = 0;
        reader_wait[r] = 0;
      end else if (want[r]) begin
        if (take[1-r]) reader_passed[r]++;
        if (reader_passed[r] > 1) begin
          $error("syndrome reader %0d passed over twice", r + 1);
          errors++;
          reader_passed[r] = 0;
        end
        reader_wait[r]++;
        if (reader_wait[r] > max_reader_wait) max_reader_wait = reader_wait[r];
      end
    end
    if (take[1]) begin
      if (snap_valid != '0) begin
        $error("second syndrome read taken while a snapshot waits");
        errors++;
      end
      sread2_q.push_back('{cycle: cycle, data: synd_model[sread2_slot]});
    end
    if (sread2_rvalid) begin
      sread_exp_t ex;
      if (sread2_q.size() == 0) begin
        $error("second syndrome read: data without a request");
        errors++;
      end else begin
        ex = sread2_q.pop_front();
        sreads2_checked++;
        if (cycle != ex.cycle + 2 || sread2_data !== ex.data) begin
          $error("second syndrome read: %0d cycles, data %s", cycle - ex.cycle,
                 sread2_data === ex.data ? "ok" : "wrong");
          errors++;
        end
      end
    end
  endtask

  // PER-EDGE MODEL AND STIMULUS
  always @(posedge clk) begin
    if (rst_n) begin
      while (ctx_check_q.size() != 0) begin
        ctx_check_t chk;
        chk = ctx_check_q.pop_front();
        if (slot_ctx[chk.slot] != chk.ctx) begin
          $error("slot table not written for slot %0d", chk.slot);
          errors++;
        end
      end
      check_acks();
      check_holds();

      // Slot table against the model, before this edge's frees.
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_busy[s] != busy_m[s]) begin
          $error("slot %0d busy %0b, model %0b", s, slot_busy[s], busy_m[s]);
          errors++;
        end
      end

      // Frees and recovery marks of the cycle just ended. The allocator
      // registers its free inputs, so the slot table takes the frees of the
      // cycle before.
      for (int k = 0; k < NUM_FREE; k++) begin
        if (free_valid_d[k]) begin
          int s;
          s = int'(free_slot_d[k]);
          if (!is_reserved(s)) begin
            qcnt_m[ctx_model[s].queue]--;
            qfree_m[ctx_model[s].queue]++;
          end else begin
            rcnt_m[owner_of(s)][ctx_model[s].queue]--;
            rfree_m[owner_of(s)][ctx_model[s].queue]++;
          end
          if (mark_m[s]) dq_m[dq_of(ctx_model[s])]--;
          busy_m[s] = 1'b0;
          mark_m[s] = 1'b0;
        end
        if (free_valid[k]) state[int'(free_slot[k])] = SL_FREE;
      end
      free_valid_d = free_valid;
      free_slot_d = free_slot;
      if (rcvmark_valid) begin
        int s;
        s = int'(rcvmark_slot);
        if (busy_m[s] && !mark_m[s]) begin
          mark_m[s] = 1'b1;
          dq_m[dq_of(ctx_model[s])]++;
        end
      end

      // Word ports: priority, fairness, data and latency.
      for (int p = 0; p < NUM_WP; p++) begin
        if (wp_valid[p] && wp_ready[p]) begin
          int  s;
          int  w;
          int  b;
          s = int'(wp_req[p].slot);
          w = int'(wp_req[p].word);
          b = bank_of(s);
          bank_grants[b]++;
          for (int c = 0; c < NUM_CHAN; c++) begin
            if (u_dut.fill_valid[c] && int'(u_dut.fill_bank[c]) == b) begin
              $error("port %0d served at bank %0d while channel %0d fill waits", p, b, c);
              errors++;
            end
          end
          for (int o = 0; o < NUM_WP; o++) begin
            int cls_p;
            int cls_o;
            cls_p = (p == 0) ? 2 : (p <= 2 ? 0 : 1);
            cls_o = (o == 0) ? 2 : (o <= 2 ? 0 : 1);
            if (o != p && wp_valid[o] && bank_of(int'(wp_req[o].slot)) == b) begin
              if (cls_o < cls_p) begin
                $error("port %0d served at bank %0d before port %0d of a higher class", p, b, o);
                errors++;
              end
              if (cls_o == cls_p && cls_p < 2) begin
                if (int'(class_last[b][cls_p]) == p) begin
                  $error("port %0d served twice at bank %0d while port %0d waits", p, b, o);
                  errors++;
                end
              end
            end
          end
          if (p != 0) class_last[b][(p <= 2) ? 0 : 1] = 2'(p);
          if (wp_req[p].we) begin
            words[s][w] = wp_req[p].wdata;
            users[s]--;
          end else begin
            rd_q[p].push_back('{cycle: cycle, data: words[s][w], slot: s});
          end
          if (wait_cycles[p] > max_wait[p]) max_wait[p] = wait_cycles[p];
          wait_cycles[p] = 0;
        end else if (wp_valid[p]) begin
          wait_cycles[p]++;
          // Four channels at full rate into one bank may hold a port off for a whole sector.
          if (!fill_stress && wait_cycles[p] > PORT_WAIT_LIMIT) begin
            $error("port %0d waited %0d cycles", p, wait_cycles[p]);
            errors++;
            wait_cycles[p] = 0;
          end
        end
        if (wp_rvalid[p]) begin
          read_exp_t ex;
          if (rd_q[p].size() == 0) begin
            $error("port %0d: read data without a request", p);
            errors++;
          end else begin
            ex = rd_q[p].pop_front();
            users[ex.slot]--;
            reads_checked++;
            if (rebuilt[ex.slot]) xor_reads_checked++;
            if (cycle != ex.cycle + 2) begin
              $error("port %0d: read answered after %0d cycles", p, cycle - ex.cycle);
              errors++;
            end
            if (wp_rdata[p] !== ex.data) begin
              $error("port %0d: slot %0d read %h, expected %h", p, ex.slot, wp_rdata[p], ex.data);
              errors++;
            end
          end
        end
      end

      // Syndrome store.
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (snap_valid[c] && snap_ready[c]) begin
          synd_model[snap_slot[c]] = snap_synd[c];
          synd_known[snap_slot[c]] = 1'b1;
        end
      end
      if (sread_valid && sread_ready) begin
        if (snap_valid != '0) begin
          $error("syndrome read taken while a snapshot waits");
          errors++;
        end
        sread_q.push_back('{cycle: cycle, data: synd_model[sread_slot]});
      end
      if (sread_rvalid) begin
        sread_exp_t ex;
        ex = sread_q.pop_front();
        sreads_checked++;
        if (cycle != ex.cycle + 2 || sread_data !== ex.data) begin
          $error("syndrome read: %0d cycles, data %s", cycle - ex.cycle,
                 sread_data === ex.data ? "ok" : "wrong");
          errors++;
        end
      end

      // Metadata store.
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (meta_valid[c] && meta_ready[c]) begin
          if (meta_wr[c].acc) begin
            meta_model[meta_wr[c].slot].word0 ^= meta_wr[c].meta.word0;
            meta_model[meta_wr[c].slot].word1 ^= meta_wr[c].meta.word1;
            meta_model[meta_wr[c].slot].dbl |= meta_wr[c].meta.dbl;
          end else begin
            meta_model[meta_wr[c].slot] = meta_wr[c].meta;
          end
          meta_known[meta_wr[c].slot] = 1'b1;
          if (meta_wr[c].rebuild) begin
            xor_mwrites++;
            void'(xmeta_q[c].pop_front());
          end else begin
            meta_rebuilt[meta_wr[c].slot] = 1'b0;
          end
        end
      end
      if ($countones(meta_ready) > 1) begin
        $error("metadata store took two writes in a cycle");
        errors++;
      end
      if (mread_valid) begin
        mread_q.push_back('{cycle: cycle, data: meta_model[mread_slot]});
        if (meta_rebuilt[mread_slot]) xor_mreads_checked++;
      end
      if (mread_rvalid) begin
        mread_exp_t ex;
        ex = mread_q.pop_front();
        mreads_checked++;
        if (cycle != ex.cycle + 2 || mread_data !== ex.data) begin
          $error("metadata read: %0d cycles, data %s", cycle - ex.cycle,
                 mread_data === ex.data ? "ok" : "wrong");
          errors++;
        end
      end

      check_sread2();

      // Soft slots and soft store.
      predict_soft_grant();
      check_soft_grant();
      apply_soft_free();
      check_soft_store();

      // History after this edge.
      for (int h = HIST - 1; h > 0; h--) begin
        busy_h[h] = busy_h[h-1];
        qcnt_h[h] = qcnt_h[h-1];
        qfree_h[h] = qfree_h[h-1];
        rcnt_h[h] = rcnt_h[h-1];
        rfree_h[h] = rfree_h[h-1];
        dq_h[h] = dq_h[h-1];
        cap_h[h] = cap_h[h-1];
        rcap_h[h] = rcap_h[h-1];
        rsv_cap_h[h] = rsv_cap_h[h-1];
      end
      busy_h[0] = busy_m;
      qcnt_h[0] = qcnt_m;
      qfree_h[0] = qfree_m;
      foreach (qfree_m[q]) qfree_m[q] = 0;
      rcnt_h[0] = rcnt_m;
      rfree_h[0] = rfree_m;
      foreach (rfree_m[c, q]) rfree_m[c][q] = 0;
      dq_h[0] = dq_m;
      cap_h[0] = shared_cap;
      rcap_h[0] = die_rcv_cap;
      rsv_cap_h[0] = rsv_cap;
      record_holds();

      drive_next();
    end
  end

  // Next cycle's requests. Blocking updates of the model happen before the
  // nonblocking drives, so the model is never behind what is driven.
  task automatic drive_next();
    logic [NUM_SLOTS-1:0] freeing;

    // Allocation requests hold until acknowledged.
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (!fill_stress && (!alloc_req[c] || alloc_ack[c])) begin
        if ($urandom_range(9) < 3 && !(alloc_req[c] && alloc_ack[c] && $urandom_range(1) == 0)) begin
          sect_ctx_t ctx;
          int        held [$];
          ctx = '0;
          ctx.job = JOB_W'($urandom());
          ctx.queue = QUEUE_W'(tight_caps ? $urandom_range(1) : $urandom_range(NUM_QUEUES - 1));
          ctx.chan = CHAN_W'(c);
          ctx.die = DIE_W'(tight_caps ? $urandom_range(1) : $urandom_range(DIES_PER_CHAN - 1));
          ctx.row = ROW_W'($urandom());
          ctx.mode = random_mode();

          // Parked jobs come back once they are offered, with or without a
          // hold. Like the job manager, the bench leaves a waiting die and
          // queue alone, because a request of a waiting pair would hide an
          // offer from the wait bit.
          for (int i = c * DIES_PER_CHAN * NUM_QUEUES; i < (c + 1) * DIES_PER_CHAN * NUM_QUEUES; i++) begin
            if (u_dut.u_alloc.hold_r[i] || (woken_m[i] != 0 && !park_wait[i/NUM_QUEUES][i%NUM_QUEUES])) begin
              held.push_back(i);
            end
          end
          if (held.size() != 0 && $urandom_range(1) == 0) begin
            int i;
            i = held[$urandom_range(held.size() - 1)];
            ctx.die = DIE_W'((i / NUM_QUEUES) % DIES_PER_CHAN);
            ctx.queue = QUEUE_W'(i % NUM_QUEUES);
          end
          if (park_wait[dq_of(ctx)/NUM_QUEUES][ctx.queue]) begin
            alloc_req[c] <= 1'b0;
          end else begin
            alloc_req[c] <= 1'b1;
            alloc_ctx[c] <= ctx;
          end
        end else begin
          alloc_req[c] <= 1'b0;
        end
      end
    end

    // Frees of idle slots on random ports. With rsv_hog, queue 0's sectors
    // keep their slots for long, as sectors waiting for firmware do.
    freeing = '0;
    for (int k = 0; k < NUM_FREE; k++) begin
      free_valid[k] <= 1'b0;
      if (!fill_stress && $urandom_range(99) < (tight_caps ? 6 : 12)) begin
        int s;
        s = int'($urandom_range(NUM_SLOTS - 1));
        if (rsv_hog && busy_m[s] && ctx_model[s].queue == '0 && $urandom_range(15) != 0) continue;
        if (state[s] == SL_READY && users[s] == 0 && !freeing[s]) begin
          freeing[s] = 1'b1;
          free_valid[k] <= 1'b1;
          free_slot[k] <= SLOT_W'(s);
        end
      end
    end

    // Queue aborts now and then, which drop the queue's waits and holds.
    if (abort_left > 0) begin
      abort_left--;
    end else if (!fill_stress && $urandom_range(599) == 0) begin
      abort_queue = int'($urandom_range(tight_caps ? 1 : NUM_QUEUES - 1));
      abort_left = int'($urandom_range(20, 1));
    end
    q_aborting <= (abort_left > 0) ? NUM_QUEUES'(1) << abort_queue : '0;

    // Recovery marks of busy slots.
    rcvmark_valid <= 1'b0;
    if (!fill_stress && $urandom_range(9) < 2) begin
      int s;
      s = int'($urandom_range(NUM_SLOTS - 1));
      if (busy_m[s] && !mark_m[s] && !freeing[s]) begin
        rcvmark_valid <= 1'b1;
        rcvmark_slot <= SLOT_W'(s);
      end
    end

    // Caps move now and then.
    if ($urandom_range(499) == 0) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        shared_cap[q] <= 6'(tight_caps ? $urandom_range(4) : $urandom_range(16));
      end
      die_rcv_cap <= 5'(tight_caps ? $urandom_range(3) : $urandom_range(8));
    end

    // RSV_CAP as the register block stores it, 1 to RSV_CAP_MAX, with the
    // ends often.
    if ($urandom_range(299) == 0) begin
      case ($urandom_range(3))
        0: rsv_cap <= RSV_CAP_W'(1);
        1: rsv_cap <= RSV_CAP_W'(RSV_CAP_MAX);
        default: rsv_cap <= RSV_CAP_W'(tight_caps ? $urandom_range(3, 1) : $urandom_range(RSV_CAP_MAX, 1));
      endcase
      rsv_cap_writes++;
    end

    // Word ports.
    for (int p = 0; p < NUM_WP; p++) begin
      if (!wp_valid[p] || wp_ready[p]) begin
        wp_valid[p] <= 1'b0;
        if ($urandom_range(9) < 6) begin
          int s;
          s = pick_ready_slot();
          if (s >= 0 && !freeing[s]) begin
            word_req_t r;
            r.slot = SLOT_W'(s);
            r.word = WORD_W'($urandom_range(nwords[s] - 1));
            r.we = (p == 1 || p == 2) && $urandom_range(3) == 0;
            r.wdata = {$urandom(), $urandom(), $urandom(), $urandom()};
            users[s]++;
            wp_valid[p] <= 1'b1;
            wp_req[p] <= r;
          end
        end
      end
    end

    // Snapshot writers and the syndrome reader.
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (!snap_valid[c] || snap_ready[c]) begin
        snap_valid[c] <= $urandom_range(19) == 0;
        snap_slot[c] <= SLOT_W'($urandom_range(NUM_SLOTS - 1));
        snap_synd[c] <= random_synd();
      end
    end
    if (!sread_valid || sread_ready) begin
      int s;
      s = int'($urandom_range(NUM_SLOTS - 1));
      sread_valid <= synd_known[s] && $urandom_range(2) == 0;
      sread_slot <= SLOT_W'(s);
    end
    if (!sread2_valid || sread2_ready) begin
      int s;
      s = int'($urandom_range(NUM_SLOTS - 1));
      sread2_valid <= synd_known[s] && $urandom_range(2) == 0;
      sread2_slot <= SLOT_W'(s);
    end

    // Metadata writers and reader.
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (!meta_valid[c] || meta_ready[c]) begin
        meta_wr_t m;
        m = '0;
        do m.slot = SLOT_W'($urandom_range(NUM_SLOTS - 1)); while (int'(m.slot) == rebuild_slot);
        m.meta = {$urandom(), $urandom(), $urandom(), $urandom(), 1'($urandom())};
        meta_valid[c] <= $urandom_range(3) == 0;
        // A member's metadata goes first, and leaves its queue when accepted.
        if (xmeta_q[c].size() != 0) begin
          m = xmeta_q[c][0];
          meta_valid[c] <= 1'b1;
        end
        meta_wr[c] <= m;
      end
    end
    begin
      int s;
      s = int'($urandom_range(NUM_SLOTS - 1));
      mread_valid <= meta_known[s] && $urandom_range(1) == 0;
      mread_slot <= SLOT_W'(s);
    end

    drive_soft_slots();
    drive_soft_store();
  endtask

  // WATCHDOG
  initial begin
    void'($value$plusargs("cycles=%d", run_cycles));
    wait (cycle > longint'(run_cycles) + 2000);
    $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // MAIN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    fill_stress = $test$plusargs("fill_stress");
    tight_caps = $test$plusargs("tight_caps");
    xor_fill = $test$plusargs("xor_fill");
    rsv_hog = $test$plusargs("rsv_hog");
    void'($urandom(seed));

    chan_rst = '0;
    q_aborting = '0;
    refused_now = '0;
    for (int q = 0; q < NUM_QUEUES; q++) shared_cap[q] = tight_caps ? 6'd2 : 6'd12;
    die_rcv_cap = tight_caps ? 5'd1 : 5'd8;
    rsv_cap = tight_caps ? RSV_CAP_W'(2) : RSV_CAP_W'(8);
    alloc_req = '0;
    free_valid = '0;
    rcvmark_valid = 1'b0;
    rcvmark_slot = '0;
    wp_valid = '0;
    snap_valid = '0;
    sread_valid = 1'b0;
    sread_slot = '0;
    sread2_valid = 1'b0;
    sread2_slot = '0;
    reader_passed = '{0, 0};
    reader_wait = '{0, 0};
    ss_req = '0;
    ss_free_valid = 1'b0;
    ss_free_slot = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ss_chan[q] = '0;
      soft_cap[q] = tight_caps ? 3'd1 : 3'd2;
      ss_held_m[q] = 0;
    end
    for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
      ss_busy_m[s] = 1'b0;
      ss_owner_m[s] = 0;
      for (int w = 0; w < SOFT_WORDS; w++) soft_known[s][w] = 1'b0;
    end
    sp_valid = '0;
    cr_valid = 1'b0;
    cr_req = '0;
    for (int c = 0; c < NUM_CHAN; c++) sp_req[c] = '0;
    meta_valid = '0;
    mread_valid = 1'b0;
    mread_slot = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      strm[c] = '0;
      strm_xor[c] = '0;
      alloc_ctx[c] = '0;
      snap_slot[c] = '0;
      snap_synd[c] = '0;
      meta_wr[c] = '0;
    end
    for (int k = 0; k < NUM_FREE; k++) free_slot[k] = '0;
    for (int p = 0; p < NUM_WP; p++) begin
      wp_req[p] = '0;
      wait_cycles[p] = 0;
      max_wait[p] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_grants[b] = 0;
      class_last[b][0] = 2'd0;
      class_last[b][1] = 2'd0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      state[s] = fill_stress ? SL_READY : SL_FREE;
      users[s] = 0;
      nwords[s] = 0;
      busy_m[s] = 1'b0;
      mark_m[s] = 1'b0;
      synd_known[s] = 1'b0;
      meta_known[s] = 1'b0;
      ctx_model[s] = '0;
      rebuilt[s] = 1'b0;
      meta_rebuilt[s] = 1'b0;
      slot_mode[s] = '0;
    end
    foreach (qcnt_m[q]) qcnt_m[q] = 0;
    foreach (qfree_m[q]) qfree_m[q] = 0;
    foreach (rcnt_m[c, q]) begin
      rcnt_m[c][q] = 0;
      rfree_m[c][q] = 0;
    end
    foreach (dq_m[d]) dq_m[d] = 0;
    for (int h = 0; h < HIST; h++) begin
      hold_h[h] = '0;
      hold_sh_h[h] = '0;
      wait_h[h] = '0;
      refused_h[h] = '0;
      abort_h[h] = '0;
      sh_hold_late_h[h] = 0;
      foreach (rsv_hold_late_h[h][c]) rsv_hold_late_h[h][c] = 0;
      foreach (q_hold_h[h][q]) begin
        q_hold_h[h][q] = 0;
        q_hold_late_h[h][q] = 0;
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          rq_hold_h[h][c][q] = 0;
          rq_hold_late_h[h][c][q] = 0;
        end
      end
      busy_h[h] = busy_m;
      qcnt_h[h] = qcnt_m;
      qfree_h[h] = qfree_m;
      dq_h[h] = dq_m;
      cap_h[h] = shared_cap;
      rcap_h[h] = die_rcv_cap;
      rsv_cap_h[h] = rsv_cap;
      rcnt_h[h] = rcnt_m;
      rfree_h[h] = rfree_m;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < NUM_CHAN; c++) begin
      automatic int ch = c;
      fork
        streamer(ch);
      join_none
    end
    if (xor_fill) begin
      fork
        rebuild_driver();
      join_none
    end

    wait (cycle >= longint'(run_cycles));
    $display("allocation: %0d reserved, %0d shared, %0d refused (%0d at the recovery cap)",
             grants_rsv, grants_sh, refusals, refusals_die);
    $display("grants on a die where another queue is at its recovery cap: %0d", grants_beside_cap);
    $display("reserved cap: %0d writes, %0d answers at the cap with a reserved slot free, %0d of them refused, %0d reserved grants beside a queue at the cap",
             rsv_cap_writes, rsv_cap_answers, rsv_cap_refusals, rsv_beside_cap);
    $display("park waits set %0d, offers without a hold %0d, holds given %0d, taken %0d, dropped %0d",
             waits_set, wakes, holds_given,
             holds_taken, holds_dropped);
    $display("soft slots: %0d reserved, %0d shared, %0d freed, %0d cycles of a queue at its cap",
             ss_grants_rsv, ss_grants_sh, ss_frees, ss_cap_waits);
    $display("soft store: %0d writes, %0d lane reads, %0d Chase reads, %0d Chase waits",
             soft_writes, soft_reads_checked, cr_reads_checked, cr_waits);
    $display("second syndrome reads %0d, longest syndrome reader wait %0d", sreads2_checked,
             max_reader_wait);
    $display("fills %0d, word reads %0d, syndrome reads %0d, metadata reads %0d", fills_done,
             reads_checked, sreads_checked, mreads_checked);
    $display("word port grants by bank: %p", bank_grants);
    $display("longest word port wait: %p", max_wait);
    if (xor_fill) begin
      $display("rebuilds %0d, members %0d, metadata writes %0d, reads of rebuilt words %0d and entries %0d",
               rebuilds_done, members_done, xor_mwrites, xor_reads_checked, xor_mreads_checked);
      if (rebuilds_done == 0 || xor_reads_checked == 0 || xor_mreads_checked == 0) begin
        $error("the XOR fill was not exercised");
        errors++;
      end
    end
    if (fills_done == 0 || reads_checked == 0 || sreads_checked == 0 || mreads_checked == 0) begin
      $error("a part of the buffer was not exercised");
      errors++;
    end
    if (!fill_stress && grants_sh == 0) begin
      $error("no shared slot was granted");
      errors++;
    end
    if (!fill_stress && (refusals_die == 0 || grants_beside_cap == 0)) begin
      $error("the recovery allowance was not exercised");
      errors++;
    end
    if (!fill_stress && (rsv_cap_writes == 0 || rsv_cap_answers == 0 || rsv_beside_cap == 0)) begin
      $error("the reserved cap was not exercised");
      errors++;
    end
    if (!fill_stress && (waits_set == 0 || wakes == 0 || holds_given == 0 || holds_taken == 0)) begin
      $error("park waits and holds were not exercised");
      errors++;
    end
    if (sreads2_checked == 0 || ss_grants_rsv == 0 || ss_grants_sh == 0 || ss_cap_waits == 0
        || soft_reads_checked == 0 || cr_reads_checked == 0 || cr_waits == 0) begin
      $error("a part of the soft slots or the second syndrome reader was not exercised");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
