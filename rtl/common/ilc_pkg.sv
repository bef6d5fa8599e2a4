// Sizes, types and interface structs shared by every Ilchester-ECC unit.
package ilc_pkg;

  // SIZES
  // ILC_FORMAL_SMALL shrinks the channel, die, queue and slot counts for the
  // formal proofs. The recovery controller's proof adds ILC_FORMAL_FEW_SLOTS
  // to keep four slots. The block is only built and shipped at the full sizes.
`ifdef ILC_FORMAL_SMALL
  localparam int NUM_CHAN = 2;
  localparam int DIES_PER_CHAN = 2;
  localparam int NUM_QUEUES = 2;
`else
  localparam int NUM_CHAN = 4;
  localparam int DIES_PER_CHAN = 8;
  localparam int NUM_QUEUES = 8;
`endif
  localparam int NUM_DIES = NUM_CHAN * DIES_PER_CHAN;
  localparam int NUM_PTYPES = 4;
  localparam int RETRY_ROWS = 16;
  localparam int NUM_JOBS = 64;
  localparam int MAX_SEGS = 16;
  localparam int MAX_SECTORS = 32;
  localparam int UCODE_DEPTH = 128;

`ifdef ILC_FORMAL_FEW_SLOTS
  // The recovery controller reads the slot count alone.
  localparam int NUM_SLOTS = 4;
  localparam int NUM_BANKS = 8;
  localparam int SLOTS_PER_BANK = 12;
  localparam int RSV_PER_CHAN = 12;
  localparam int RSV_PER_BANK = 6;
`elsif ILC_FORMAL_SMALL
  localparam int NUM_SLOTS = 16;
  localparam int NUM_BANKS = 4;
  localparam int SLOTS_PER_BANK = 4;
  localparam int RSV_PER_CHAN = 4;
  localparam int RSV_PER_BANK = 2;
`else
  localparam int NUM_SLOTS = 96;
  localparam int NUM_BANKS = 8;
  localparam int SLOTS_PER_BANK = 12;
  localparam int RSV_PER_CHAN = 12;
  localparam int RSV_PER_BANK = 6;
`endif
  localparam int SHARED_SLOTS = NUM_SLOTS - NUM_CHAN * RSV_PER_CHAN;
  localparam int RSV_CAP_W = 4;
  localparam int RSV_CAP_MAX = RSV_PER_CHAN - 1;  // one reserved slot always left to other queues
  localparam int SLOT_BYTES = 1152;
  localparam int SLOT_WORDS = 72;
  localparam int NUM_SOFT_SLOTS = 8;
  localparam int SOFT_RSV = NUM_CHAN;            // soft slot c is reserved for channel c
  localparam int SOFT_POS = 80;                  // positions of one soft word
  localparam int SOFT_WORDS = 115;               // words of one soft slot
  localparam int SOFT_WORD_BITS = 3 * SOFT_POS;
  localparam int L_MAX = 6;
  localparam int CHASE_PATTERNS = 1 << L_MAX;

  localparam int GF_M = 14;
  localparam int T_MAX = 72;
  localparam int NUM_SYND = T_MAX;
  localparam int SYND_BITS = NUM_SYND * GF_M;
  localparam logic [GF_M:0] GF_POLY = 15'h4443;
  localparam int META_BYTES = 18;

  localparam int AXI_AW = 32;
  localparam int AXI_DW = 128;
  localparam int AXI_SW = AXI_DW / 8;
  localparam int AXI_IDW = 4;
  localparam int CSR_AW = 16;
  localparam int CSR_DW = 32;

  // WIDTHS
  localparam int CHAN_W = $clog2(NUM_CHAN);
  localparam int DIE_W = $clog2(DIES_PER_CHAN);
  localparam int GDIE_W = $clog2(NUM_DIES);
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int PTYPE_W = $clog2(NUM_PTYPES);
  localparam int ROWSEL_W = $clog2(RETRY_ROWS);
  localparam int JOB_W = $clog2(NUM_JOBS);
  localparam int SEG_W = $clog2(MAX_SEGS);
  localparam int SECT_W = $clog2(MAX_SECTORS);
  localparam int COUNT_W = SECT_W + 1;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int WORD_W = $clog2(SLOT_WORDS);
  localparam int UADDR_W = $clog2(UCODE_DEPTH);
  localparam int ROW_W = 24;
  localparam int RING_W = 10;
  localparam int RSIZE_W = 11;
  localparam int SEGLEN_W = 24;
  localparam int SECLEN_W = 11;
  localparam int SOFT_W = $clog2(NUM_SOFT_SLOTS);
  localparam int SOFT_ADDR_W = $clog2(SOFT_WORDS);
  localparam int POS_W = GF_M;
  localparam int TAG_W = $clog2(CHASE_PATTERNS);
  localparam int RR_W = 8;                       // widest round-robin, eight queues or dies

  // STATUS CODES
  // Higher code wins when a job collects several.
  typedef enum logic [3:0] {
    ST_OK            = 4'd0,
    ST_UNCORRECTABLE = 4'd1,
    ST_MBX_TIMEOUT   = 4'd2,
    ST_NAND_TIMEOUT  = 4'd3,
    ST_AXI_ERROR     = 4'd4,
    ST_CHANNEL_RESET = 4'd5,
    ST_ABORTED       = 4'd6,
    ST_FETCH_ERROR   = 4'd7,
    ST_DESC_ERROR    = 4'd8
  } status_e;

  typedef enum logic [1:0] {
    QS_DISABLED = 2'd0,
    QS_ACTIVE   = 2'd1,
    QS_ABORTING = 2'd2,
    QS_HALTED   = 2'd3
  } qstate_e;

  // MODES
  typedef enum logic [2:0] {
    TSEL_8  = 3'd0,
    TSEL_16 = 3'd1,
    TSEL_24 = 3'd2,
    TSEL_40 = 3'd3,
    TSEL_60 = 3'd4,
    TSEL_72 = 3'd5
  } tsel_e;

  typedef enum logic [1:0] {
    KIND_NORMAL = 2'd0,
    KIND_SCRUB  = 2'd1,
    KIND_META   = 2'd2
  } kind_e;

  // Matches the mode-table register layout, bit 0 first.
  typedef struct packed {
    logic                xor_en;
    logic                mbx_en;
    logic [ROWSEL_W-1:0] soft_base;
    logic [ROWSEL_W-1:0] retries;
    logic [2:0]          chase_l;
    logic                soft5;
    kind_e               kind;
    tsel_e               tsel;
    logic                sect_1k;
  } mode_t;

  localparam int MODE_W = $bits(mode_t);

  // Read kind of one data-out, carried with the stream.
  typedef enum logic [1:0] {
    RK_NORMAL = 2'd0,
    RK_RETRY  = 2'd1,
    RK_SOFT   = 2'd2,
    RK_CENTRE = 2'd3
  } rkind_e;

  // REGISTER FIELDS
  typedef struct packed {
    logic [7:0] ofs3;
    logic [7:0] ofs2;
    logic [7:0] ofs1;
    logic [7:0] ofs0;
  } retry_row_t;

  typedef struct packed {
    logic [UADDR_W-1:0] reset;
    logic [UADDR_W-1:0] set_offset;
    logic [UADDR_W-1:0] dout;
    logic [UADDR_W-1:0] read;
  } ucode_entry_t;

  typedef struct packed {
    logic [AXI_AW-1:0]  sq_base;
    logic [RSIZE_W-1:0] sq_size;
    logic [RING_W-1:0]  sq_tail;
    logic [AXI_AW-1:0]  cq_base;
    logic [RSIZE_W-1:0] cq_size;
    logic [RING_W-1:0]  cq_head;
    logic               enable;
    logic [7:0]         weight;
    logic [6:0]         out_limit;
    logic [5:0]         shared_cap;
    logic [2:0]         soft_cap;
    logic [2:0]         mbx_cap;
  } queue_cfg_t;

  typedef struct packed {
    logic [RING_W-1:0] sq_head;
    logic [RING_W-1:0] cq_tail;
    qstate_e           state;
  } queue_stat_t;

  typedef struct packed {
    logic [31:0]        die_timeout;
    logic [4:0]         die_rcv_cap;
    logic [RSV_CAP_W-1:0] rsv_cap;
    logic [4:0]         chase_share;
    logic [31:0]        mbx_timeout;
    logic [NUM_CHAN-1:0] chan_reset;
  } glob_cfg_t;

  // MICROCODE
  typedef enum logic [3:0] {
    UOP_END      = 4'd0,
    UOP_CMD      = 4'd1,
    UOP_ADDR     = 4'd2,
    UOP_DIN      = 4'd3,
    UOP_WAIT     = 4'd4,
    UOP_WAIT_RDY = 4'd5,
    UOP_DOUT     = 4'd6
  } uop_e;

  typedef enum logic [3:0] {
    USRC_IMM     = 4'd0,
    USRC_COL_LO  = 4'd1,
    USRC_COL_HI  = 4'd2,
    USRC_ROW0    = 4'd3,
    USRC_ROW1    = 4'd4,
    USRC_ROW2    = 4'd5,
    USRC_OFS0    = 4'd6,
    USRC_OFS1    = 4'd7,
    USRC_OFS2    = 4'd8,
    USRC_OFS3    = 4'd9
  } usrc_e;

  typedef struct packed {
    uop_e        op;
    usrc_e       src;
    logic [7:0]  unused;
    logic [15:0] imm;
  } uinstr_t;

  // PHY STEPS
  typedef enum logic [2:0] {
    STEP_CMD  = 3'd0,
    STEP_ADDR = 3'd1,
    STEP_DIN  = 3'd2,
    STEP_WAIT = 3'd3,
    STEP_DOUT = 3'd4
  } step_op_e;

  typedef struct packed {
    step_op_e         op;
    logic [DIE_W-1:0] ce;
    logic [15:0]      arg;
  } phy_step_t;

  // JOBS AND SECTORS
  // One admitted job as handed to a channel sequencer.
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [QUEUE_W-1:0] queue;
    logic [DIE_W-1:0]   die;
    logic [PTYPE_W-1:0] ptype;
    logic [ROW_W-1:0]   row;
    logic [SECT_W-1:0]  first;
    logic [COUNT_W-1:0] count;
    logic [SECT_W-1:0]  skip;     // sectors read before the job parked
    mode_t              mode;
  } disp_t;

  // Context of one sector in a slot, written at slot allocation.
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [QUEUE_W-1:0] queue;
    logic [CHAN_W-1:0]  chan;
    logic [DIE_W-1:0]   die;
    logic [PTYPE_W-1:0] ptype;
    logic [ROW_W-1:0]   row;
    logic [SECT_W-1:0]  sector;
    logic [SECT_W-1:0]  rel;
    mode_t              mode;
    rkind_e             rkind;
  } sect_ctx_t;

  // One PHY beat, tagged by the sequencer. Parity and check bytes are
  // already inverted back. meta_mask marks the metadata bytes of the beat.
  typedef struct packed {
    logic              valid;
    logic              sof;
    logic              eof;
    logic [2:0]        nbytes;
    logic [3:0]        meta_mask;
    logic [SECLEN_W-1:0] offset;
    logic [31:0]       data;
    logic [SLOT_W-1:0] slot;
  } stream_t;

  // Job end reported by a sequencer for the sectors it never read.
  typedef struct packed {
    logic [JOB_W-1:0]       job;
    status_e                status;
    logic [MAX_SECTORS-1:0] unread;
    logic                   park;     // handed back after a refusal
    logic [SECT_W-1:0]      resume;   // refused sector, relative to the first
  } jobend_t;

  // Result of the fast-path check of one sector.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    rkind_e            rkind;
    logic              zero;
    logic              meta_dbl;
  } synd_res_t;

  // Corrected metadata of one slot.
  typedef struct packed {
    logic [63:0] word1;
    logic [63:0] word0;
    logic        dbl;
  } meta_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              rebuild;                 // member of a rebuild, into its accumulator
    logic              acc;                     // XOR into the entry, OR the double-error flag
    meta_t             meta;
  } meta_wr_t;

  // Sector end, one event per sector of a job that the sequencer read.
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [SECT_W-1:0] rel;
    status_e           status;
    logic              meta_dbl;
    logic              recovered;
    logic              rebuilt;
    logic [7:0]        bits;
  } sect_end_t;

  // Writer lookups into the job table, answered one cycle later.
  typedef struct packed {
    logic [SEG_W-1:0]  seg;
    logic [SEGLEN_W-1:0] seg_skip;
    logic              meta_en;
    logic [AXI_AW-1:0] meta_addr;
  } sect_lk_t;

  typedef struct packed {
    logic [AXI_AW-1:0]   addr;
    logic [SEGLEN_W-1:0] len;
    logic                last;
  } seg_lk_t;

  // Completion write request and its response.
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [AXI_AW-1:0]  addr;
    logic [255:0]       entry;
  } cpl_req_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic               err;
  } cpl_done_t;

  // Buffer word port: 128-bit word of one slot, read or written.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
    logic              we;
    logic [AXI_DW-1:0] wdata;
  } word_req_t;

  // Decoder result for one slot.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              ok;
    logic [7:0]        bits;
  } dec_res_t;

  // Recovered sector handed to the writer.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              recovered;
    logic              rebuilt;
    logic [7:0]        bits;
  } rec_t;

  // Chien engine operations.
  typedef enum logic [2:0] {
    CH_CORRECT = 3'd0,  // search, correct in place, recompute
    CH_COUNT   = 3'd1,  // search only, root count
    CH_LIST    = 3'd2,  // search only, root list out
    CH_APPLY   = 3'd3,  // apply a given position list, recompute
    CH_FLIP    = 3'd4   // search, correct in place, no recompute (rebuild member)
  } chien_op_e;

  localparam int LAMBDA_BITS = (T_MAX + 1) * GF_M;

  // RECOVERY
  // Re-read of one sector into its own slot, from ilc_rcv to the sequencer of
  // ctx.chan. A retry read is one read at retry row rowsel. A soft read is
  // N reads at rows soft_base + i, the last one the centre read.
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    sect_ctx_t           ctx;
    logic                soft_read;             // soft set, else one retry read
    logic [ROWSEL_W-1:0] rowsel;
    logic [SOFT_W-1:0]   soft_slot;
  } reread_t;

  // Soft-read tag of the stream, held from sof to eof of a soft or centre read.
  typedef struct packed {
    logic              valid;
    logic [SOFT_W-1:0] soft_slot;
    logic [2:0]        idx;                    // read index, 0 first
    logic              centre;                 // last read of the set
  } soft_tag_t;

  // Soft store word port: one 80-position word of one soft slot.
  typedef struct packed {
    logic [SOFT_W-1:0]         soft_slot;
    logic [SOFT_ADDR_W-1:0]    word;
    logic                      we;
    logic [SOFT_WORD_BITS-1:0] wdata;
  } soft_req_t;

  // Least reliable positions of one soft slot, entry 0 least reliable.
  // Positions are codeword bit indexes (x^pos).
  typedef struct packed {
    logic                         valid;
    logic [L_MAX-1:0][POS_W-1:0]  pos;
    logic [L_MAX-1:0][2:0]        rel;
  } lrb_t;

  // End of Chase for one slot.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              ok;
    logic [7:0]        bits;
  } chase_res_t;

  // MAILBOX
  localparam int NUM_MBX = 4;
  localparam int MBX_W = $clog2(NUM_MBX);
  localparam int MBX_GEN_W = 8;
  localparam int MBX_POS_MAX = 128;
  localparam int MBX_REG_W = 13;                 // byte offset inside one slot's window

  // Sector news from ilc_rcv for a sector that holds a mailbox slot.
  typedef enum logic {
    MEV_FILL    = 1'b0,                         // fill read failed, the mailbox takes the sector
    MEV_RELEASE = 1'b1                          // sector ended or delivered before the hand-over
  } mev_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    mev_e              kind;
    logic [SOFT_W-1:0] soft_slot;
  } mbx_ev_t;

  // Mailbox news back to ilc_rcv.
  typedef enum logic {
    MDN_SOFT = 1'b0,                             // reliability map copied, soft slot may go
    MDN_END  = 1'b1                              // sector leaves the mailbox
  } mdn_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    mdn_e              kind;
    status_e           status;                  // OK, UNCORRECTABLE, MBX_TIMEOUT or ABORTED
    logic [7:0]        bits;
  } mbx_done_t;

  // Locator run for the mailbox, as the Berlekamp-Massey engine leaves it.
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic                   fail;
    logic [6:0]             degree;
    logic [LAMBDA_BITS-1:0] lambda;
  } loc_res_t;

  // Register access forwarded by ilc_csr into the mailbox window.
  typedef struct packed {
    logic [MBX_W-1:0]     mslot;
    logic [MBX_REG_W-1:2] index;
    logic                 we;
    logic [CSR_DW-1:0]    wdata;
  } mbx_reg_t;

  // XOR REBUILD
  localparam int NUM_XOR_GROUPS = 4;
  localparam int XNUM_W = 4;                     // rebuild number
  localparam int XSHARE_W = 5;
  localparam int XMEMBERS_W = $clog2(NUM_DIES);  // members of one rebuild, up to NUM_DIES - 1

  // Member read, from ilc_xor to the sequencer of the member's channel.
  typedef struct packed {
    logic [XNUM_W-1:0]  num;
    logic [GDIE_W-1:0]  gdie;                    // member die, 8 c + d
    logic [QUEUE_W-1:0] queue;                   // target's queue
    logic [PTYPE_W-1:0] ptype;
    logic [ROW_W-1:0]   row;
    logic [SECT_W-1:0]  sector;
    mode_t              mode;
    logic [SLOT_W-1:0]  slot;                    // target slot, the accumulator
  } xor_read_t;

  // Accumulator ask of one member die, and its answer.
  typedef struct packed {
    logic [XNUM_W-1:0] num;
    logic [DIE_W-1:0]  die;
  } xor_ask_t;

  typedef struct packed {
    logic [XNUM_W-1:0] num;
    logic [DIE_W-1:0]  die;
    logic              ok;                       // granted, else refused
    logic              first;                    // write the slot plainly
  } xor_grant_t;

  // Member read ended by its sequencer without a stream.
  typedef enum logic {
    MEND_CANCELLED = 1'b0,
    MEND_TIMEOUT   = 1'b1
  } mend_e;

  typedef struct packed {
    logic [XNUM_W-1:0] num;
    logic [DIE_W-1:0]  die;
    mend_e             kind;
  } xor_mend_t;

  // Stream tag of a granted member, held from sof to eof.
  typedef struct packed {
    logic              valid;
    logic              first;
    logic [SLOT_W-1:0] slot;                     // target slot, the accumulator
    logic [XNUM_W-1:0] num;
  } xor_tag_t;

  // Syndrome result of a member's data-out.
  typedef struct packed {
    logic [XNUM_W-1:0] num;
    logic              zero;
    logic              meta_dbl;
  } xor_synd_t;

  // Member decode or check over the target slot, and its end.
  typedef struct packed {
    logic [XNUM_W-1:0]  num;
    logic [QUEUE_W-1:0] queue;
    logic [SLOT_W-1:0]  slot;
  } xor_dec_t;

  typedef struct packed {
    logic [XNUM_W-1:0] num;
    logic              ok;
  } xor_dec_res_t;

  // Rebuild end, the slot handed back to ilc_rcv.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              ok;
  } xor_res_t;

  // How the last rebuild ended, as XOR_STATUS shows it.
  typedef enum logic [3:0] {
    XL_NONE           = 4'd0,
    XL_REBUILT        = 4'd1,
    XL_CHECK          = 4'd2,
    XL_MEMBER_DECODE  = 4'd3,
    XL_MEMBER_TIMEOUT = 4'd4,
    XL_MEMBER_RESET   = 4'd5,
    XL_DISCARD        = 4'd6,
    XL_SHARE_OFF      = 4'd7,
    XL_NO_GROUP       = 4'd8
  } xor_last_e;

  typedef struct packed {
    xor_last_e          last;
    logic [XNUM_W-1:0]  num;
    logic [GDIE_W-1:0]  gdie;
    logic [QUEUE_W-1:0] queue;
    logic               busy;
  } xor_status_t;

  // FUNCTIONS
  function automatic int t_of(tsel_e tsel);
    case (tsel)
      TSEL_8:  return 8;
      TSEL_16: return 16;
      TSEL_24: return 24;
      TSEL_40: return 40;
      TSEL_60: return 60;
      default: return 72;
    endcase
  endfunction

  // Parity bytes, 14t/8.
  function automatic logic [6:0] parity_bytes(tsel_e tsel);
    case (tsel)
      TSEL_8:  return 7'd14;
      TSEL_16: return 7'd28;
      TSEL_24: return 7'd42;
      TSEL_40: return 7'd70;
      TSEL_60: return 7'd105;
      default: return 7'd126;
    endcase
  endfunction

  function automatic logic [SECLEN_W-1:0] data_bytes(logic sect_1k);
    return sect_1k ? SECLEN_W'(1024) : SECLEN_W'(512);
  endfunction

  // Codeword bytes held in the slot: data and parity.
  function automatic logic [SECLEN_W-1:0] code_bytes(mode_t mode);
    return data_bytes(mode.sect_1k) + SECLEN_W'(parity_bytes(mode.tsel));
  endfunction

  // Bytes of one sector on flash, L = S + P + 18.
  function automatic logic [SECLEN_W-1:0] flash_bytes(mode_t mode);
    return code_bytes(mode) + SECLEN_W'(META_BYTES);
  endfunction

  function automatic logic [COUNT_W-1:0] sectors_per_page(logic sect_1k);
    return sect_1k ? COUNT_W'(16) : COUNT_W'(32);
  endfunction

  // Clamp register encodings that act as another value.
  function automatic mode_t mode_clean(logic [MODE_W-1:0] raw);
    mode_t m;
    m = mode_t'(raw);
    if (m.tsel > TSEL_72) m.tsel = TSEL_72;
    if (m.kind == 2'd3) m.kind = KIND_NORMAL;
    if (m.chase_l == 3'd7) m.chase_l = 3'd6;
    return m;
  endfunction

  // Bank of a slot: slots are numbered bank-major, 12 a bank.
  function automatic logic [BANK_W-1:0] slot_bank(logic [SLOT_W-1:0] slot);
    logic [BANK_W-1:0] b;
    b = '0;
    for (int k = 1; k < NUM_BANKS; k++) begin
      if (slot >= SLOT_W'(k * SLOTS_PER_BANK)) b = BANK_W'(k);
    end
    return b;
  endfunction

  // Reserved slots of channel c are entries 0..5 of banks 2c and 2c+1.
  function automatic logic slot_reserved(logic [SLOT_W-1:0] slot);
    logic [SLOT_W-1:0] idx;
    idx = slot - SLOT_W'(slot_bank(slot)) * SLOT_W'(SLOTS_PER_BANK);
    return idx < SLOT_W'(RSV_PER_BANK);
  endfunction

  // Round-robin pick as a one-hot vector: the lowest request after the last
  // pick, else the lowest request, and none without a request. A narrower
  // requester set is zero-extended and keeps the low bits of the result.
  function automatic logic [RR_W-1:0] rr_onehot(logic [RR_W-1:0] req, logic [RR_W-1:0] after);
    logic [RR_W-1:0] upper;
    logic [RR_W-1:0] hot_upper;
    logic [RR_W-1:0] hot_any;
    logic            seen_upper;
    logic            seen_any;
    upper = req & after;
    seen_upper = 1'b0;
    seen_any = 1'b0;
    for (int i = 0; i < RR_W; i++) begin
      hot_upper[i] = upper[i] && !seen_upper;
      hot_any[i] = req[i] && !seen_any;
      seen_upper = seen_upper || upper[i];
      seen_any = seen_any || req[i];
    end
    return seen_upper ? hot_upper : hot_any;
  endfunction

  // Requesters above a one-hot pick, the next mask for rr_onehot.
  function automatic logic [RR_W-1:0] rr_after(logic [RR_W-1:0] hot);
    logic [RR_W-1:0] after;
    logic            seen;
    seen = 1'b0;
    for (int i = 0; i < RR_W; i++) begin
      after[i] = seen;
      seen = seen || hot[i];
    end
    return after;
  endfunction

  // Lowest set bit of up to 64 requesters, as an index and as a one-hot
  // vector. A narrower set is zero-extended and casts the result back, and
  // an empty set gives index 0 and no bit.
  localparam int LOW_BITS = 64;
  localparam int LOW_W = $clog2(LOW_BITS);

  function automatic logic [LOW_W-1:0] low_index(logic [LOW_BITS-1:0] bits);
    logic [LOW_W-1:0] idx;
    idx = '0;
    for (int i = LOW_BITS - 1; i >= 0; i--) begin
      if (bits[i]) idx = LOW_W'(i);
    end
    return idx;
  endfunction

  function automatic logic [LOW_BITS-1:0] low_onehot(logic [LOW_BITS-1:0] bits);
    logic [LOW_BITS-1:0] hot;
    logic                seen;
    seen = 1'b0;
    for (int i = 0; i < LOW_BITS; i++) begin
      hot[i] = bits[i] && !seen;
      seen = seen || bits[i];
    end
    return hot;
  endfunction

  // GF(2^14) multiply, polynomial basis.
  function automatic logic [GF_M-1:0] gf_mul(logic [GF_M-1:0] a, logic [GF_M-1:0] b);
    logic [GF_M-1:0] p;
    logic [GF_M-1:0] x;
    p = '0;
    x = a;
    for (int i = 0; i < GF_M; i++) begin
      if (b[i]) p = p ^ x;
      x = x[GF_M-1] ? ((x << 1) ^ GF_POLY[GF_M-1:0]) : (x << 1);
    end
    return p;
  endfunction

  // alpha^e for a constant exponent, at elaboration.
  function automatic logic [GF_M-1:0] gf_pow_alpha(int e);
    logic [GF_M-1:0] x;
    int k;
    k = e % ((1 << GF_M) - 1);
    if (k < 0) k = k + (1 << GF_M) - 1;
    x = GF_M'(1);
    for (int i = 0; i < k; i++) begin
      x = x[GF_M-1] ? ((x << 1) ^ GF_POLY[GF_M-1:0]) : (x << 1);
    end
    return x;
  endfunction

  function automatic logic [GF_M-1:0] gf_sq(logic [GF_M-1:0] a);
    return gf_mul(a, a);
  endfunction

endpackage
