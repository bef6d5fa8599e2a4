// Types shared by the job manager and its sub-units.
package ilc_jobq_pkg;

  import ilc_pkg::*;

  // SIZES
  localparam int SEGS_W = 5;                             // raw SEGS field
  localparam int LIVE_W = COUNT_W;
  localparam int SKIP_W = 16;                            // sector start within a segment
  localparam int SEG_IDX_W = JOB_W + SEG_W;
  localparam int SECT_IDX_W = JOB_W + SECT_W;
  localparam int OPEN_W = JOB_W + 1;

  // DESCRIPTOR
  // Fields as fetched. count and segs keep their raw widths for the checks.
  typedef struct packed {
    logic [RING_W-1:0]   sq_index;
    logic [15:0]         tag;
    logic [CHAN_W-1:0]   chan;
    logic [DIE_W-1:0]    die;
    logic [PTYPE_W-1:0]  ptype;
    logic [ROW_W-1:0]    row;
    logic [SECT_W-1:0]   first;
    logic [COUNT_W-1:0]  count;
    logic [SEGS_W-1:0]   segs;
    logic                meta_en;
    logic [AXI_AW-1:0]   seg_addr;
    logic [AXI_AW-1:0]   meta_addr;
  } desc_t;

  // Descriptor checks made on arrival. The mode decides later which of them count.
  typedef struct packed {
    logic                bad;                            // COUNT, or META_ADDR with META_EN
    logic                seg_bad;                        // SEGS or SEG_ADDR
    logic                over_1k;                        // FIRST + COUNT past a 1 KiB-sector page
    logic                over_512;                       // FIRST + COUNT past a 512-byte-sector page
  } desc_chk_t;

  // Completion made without a job-table entry, from a queue's staged descriptor.
  typedef struct packed {
    logic [15:0]         tag;
    logic [RING_W-1:0]   sq_index;
    logic [COUNT_W-1:0]  count;
    status_e             status;
  } spec_cpl_t;

  // READS
  typedef enum logic {
    RD_DESC = 1'b0,
    RD_SEG  = 1'b1
  } rd_kind_e;

  // One read burst in flight, oldest first.
  typedef struct packed {
    rd_kind_e            kind;
    logic [QUEUE_W-1:0]  queue;
    logic [JOB_W-1:0]    job;
    logic [SEGS_W-1:0]   segs;
    logic [COUNT_W-1:0]  count;
    logic                sect_1k;
    logic                skip_lo;                        // list starts in the upper half of the first beat
    logic                first;                          // first burst of the list
    logic                last;                           // last burst of the list
  } rd_tag_t;

  // Segment list waiting for its reads.
  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [AXI_AW-1:0]   seg_addr;
    logic [SEGS_W-1:0]   segs;
    logic [COUNT_W-1:0]  count;
    logic                sect_1k;
  } seg_job_t;

  typedef enum logic [1:0] {
    SR_OK   = 2'd0,
    SR_AXI  = 2'd1,
    SR_DESC = 2'd2
  } seg_res_e;

  // Table words of the segment and sector RAMs.
  typedef struct packed {
    logic [AXI_AW-1:0]   addr;
    logic [SEGLEN_W-1:0] len;
    logic                last;
  } seg_word_t;

  typedef struct packed {
    logic [SEG_W-1:0]    seg;
    logic [SKIP_W-1:0]   skip;
  } sect_word_t;

  // meta_hi_inc is meta_addr[31:9] + 1, so a sector's address needs no wide add.
  typedef struct packed {
    logic                meta_en;
    logic [AXI_AW-5:0]   meta_addr;
    logic [AXI_AW-10:0]  meta_hi_inc;
  } meta_word_t;

  // JOB EVENTS
  typedef enum logic [1:0] {
    EV_SECT   = 2'd0,
    EV_JOBEND = 2'd1,
    EV_KILL   = 2'd2
  } ev_kind_e;

  typedef struct packed {
    ev_kind_e               kind;
    logic [JOB_W-1:0]       job;
    status_e                status;
    logic [SECT_W-1:0]      rel;
    logic                   meta_dbl;
    logic                   recovered;
    logic                   rebuilt;
    logic [7:0]             bits;
    logic [MAX_SECTORS-1:0] unread;
    logic [COUNT_W-1:0]     unread_cnt;
    logic                   park;                        // job end that parks, rel is its resume point
                                                         // (a kill's rel is its skip)
  } job_ev_t;

  // Per-job status, kept in the accumulator RAM.
  typedef struct packed {
    logic [LIVE_W-1:0]      live;
    logic                   ended;
    status_e                status;
    logic [MAX_SECTORS-1:0] fail;
    logic [MAX_SECTORS-1:0] meta_dbl;
    logic [MAX_SECTORS-1:0] recovered;
    logic [MAX_SECTORS-1:0] rebuilt;
    logic [15:0]            bits;
    logic [7:0]             max_bits;
  } acc_t;

  // Completion fields copied at admission.
  typedef struct packed {
    logic [15:0]         tag;
    logic [RING_W-1:0]   sq_index;
    logic [COUNT_W-1:0]  count;
  } cpl_info_t;

  // Completion entry, dword 0 in the low bits.
  typedef struct packed {
    logic [31:0]            zero;
    logic [MAX_SECTORS-1:0] rebuilt;
    logic [MAX_SECTORS-1:0] recovered;
    logic [7:0]             rsv4;
    logic [7:0]             max_bits;
    logic [15:0]            bits;
    logic [MAX_SECTORS-1:0] meta_dbl;
    logic [MAX_SECTORS-1:0] fail;
    logic [1:0]             rsv1b;
    logic [COUNT_W-1:0]     count;
    logic [13:0]            rsv1a;
    logic [RING_W-1:0]      sq_index;
    logic [10:0]            rsv0;
    logic                   phase;
    status_e                status;
    logic [15:0]            tag;
  } cq_entry_t;

  // Completion handed to the writer, waiting for its response.
  typedef struct packed {
    logic [QUEUE_W-1:0]  queue;
    logic [JOB_W-1:0]    job;
    logic                table_job;
  } cpl_pend_t;

  // FUNCTIONS
  function automatic status_e status_max(status_e a, status_e b);
    return (a > b) ? a : b;
  endfunction

  // Bits 0 to n-1 set, n up to 63.
  function automatic logic [MAX_SECTORS-1:0] sector_mask(logic [COUNT_W-1:0] n);
    logic [MAX_SECTORS-1:0] m;
    for (int i = 0; i < MAX_SECTORS; i++) m[i] = (n > COUNT_W'(i));
    return m;
  endfunction

  // Size register value as used: 2 to 1,024.
  function automatic logic [RSIZE_W-1:0] ring_size(logic [RSIZE_W-1:0] raw);
    if (raw < RSIZE_W'(2)) return RSIZE_W'(2);
    if (raw > RSIZE_W'(1024)) return RSIZE_W'(1024);
    return raw;
  endfunction

  function automatic logic [RING_W-1:0] ring_next(logic [RING_W-1:0] idx, logic [RSIZE_W-1:0] size);
    return ({1'b0, idx} + RSIZE_W'(1) == size) ? '0 : idx + RING_W'(1);
  endfunction

  // First request at or after the pointer, eight requesters at most.
  function automatic logic [2:0] rr_pick(logic [7:0] req, logic [2:0] ptr);
    logic [2:0] idx;
    logic       found;
    idx = ptr;
    found = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (!found && req[3'(ptr + 3'(k))]) begin
        idx = 3'(ptr + 3'(k));
        found = 1'b1;
      end
    end
    return idx;
  endfunction

  // Descriptor checks that need no mode word.
  function automatic desc_chk_t desc_check(logic [SECT_W-1:0] first, logic [COUNT_W-1:0] count,
                                           logic [SEGS_W-1:0] segs, logic [2:0] seg_addr_low,
                                           logic meta_en, logic [3:0] meta_addr_low);
    desc_chk_t        c;
    logic [COUNT_W:0] end_sect;
    end_sect = (COUNT_W + 1)'(first) + (COUNT_W + 1)'(count);
    c.bad = (count == '0) || (count > COUNT_W'(MAX_SECTORS)) || (meta_en && (meta_addr_low != '0));
    c.seg_bad = (segs == '0) || (segs > SEGS_W'(MAX_SEGS)) || (seg_addr_low != '0);
    c.over_1k = end_sect > (COUNT_W + 1)'(sectors_per_page(1'b1));
    c.over_512 = end_sect > (COUNT_W + 1)'(sectors_per_page(1'b0));
    return c;
  endfunction

  // A metadata-only mode skips the list rules and needs META_EN.
  function automatic logic desc_bad(desc_chk_t c, logic meta_en, logic sect_1k, logic meta_only);
    return c.bad || (sect_1k ? c.over_1k : c.over_512) || (meta_only ? !meta_en : c.seg_bad);
  endfunction

endpackage
