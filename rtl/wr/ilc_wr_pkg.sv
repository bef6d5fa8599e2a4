// Types and descrambler matrices of the AXI writer.
package ilc_wr_pkg;

  import ilc_pkg::*;

  // SIZES
  localparam int MAX_BURST = 16;
  localparam int OUTSTANDING = 16;
  localparam int RING = 8;
  localparam int RING_IDX_W = $clog2(RING);
  localparam int G_W = 8;  // word sequence number, modulo 256
  localparam int BEAT_W = $clog2(MAX_BURST);
  localparam int LANE_W = $clog2(AXI_SW);

  localparam logic [31:0] SCR_TAPS = 32'h0040_0007;
  localparam logic [31:0] SCR_MIX = 32'h9E37_79B9;

  typedef enum logic [1:0] {
    BK_DATA = 2'd0,
    BK_META = 2'd1,
    BK_CPL  = 2'd2
  } burst_kind_e;

  // One write burst as queued for the AW channel.
  typedef struct packed {
    logic [AXI_AW-1:0]  addr;
    logic [BEAT_W-1:0]  len;
    burst_kind_e        kind;
    logic               last;  // last burst of its sector
    logic [QUEUE_W-1:0] queue;
  } aw_ent_t;

  // Burst kept until its write response.
  typedef struct packed {
    burst_kind_e        kind;
    logic               last;
    logic [QUEUE_W-1:0] queue;
  } track_t;

  // W-side plan of one burst. Beat j of a data burst takes bytes rot to
  // rot + 15 of the word pair starting at word sequence g_lo + j.
  typedef struct packed {
    burst_kind_e       kind;
    logic [BEAT_W-1:0] len;
    logic [G_W-1:0]    g_lo;
    logic [LANE_W-1:0] rot;
    logic [LANE_W-1:0] first_lane;
    logic [LANE_W-1:0] last_lane;
    logic [G_W-1:0]    g_last;  // last word of the sector
    logic              sect_last;
  } wdesc_t;

  // Sector waiting for the responses of its bursts.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [JOB_W-1:0]  job;
    logic [SECT_W-1:0] rel;
    logic              meta_dbl;
    logic              recovered;
    logic              rebuilt;
    logic [7:0]        bits;
  } sect_rec_t;

  // Sector for the slot reader.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              sect_1k;
    logic [31:0]       seed;
  } rd_sect_t;

  // Word read on offer to the buffer, with its descrambler state and ring place.
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [WORD_W-1:0]     word;
    logic [31:0]           lfsr;
    logic [RING_IDX_W-1:0] idx;
  } rd_issue_t;

  typedef struct packed {
    sect_end_t         send;
    logic [SLOT_W-1:0] slot;
  } wdone_ent_t;

  // SCRAMBLER
  function automatic logic [31:0] scr_step(logic [31:0] s);
    return s[31] ? ((s << 1) ^ SCR_TAPS) : (s << 1);
  endfunction

  function automatic logic [31:0] scr_seed(logic [ROW_W-1:0] row, logic [SECT_W-1:0] sector);
    logic [31:0] seed;
    seed = {row, 3'b000, sector} ^ SCR_MIX;
    return (seed == '0) ? 32'd1 : seed;
  endfunction

  // Row b holds the state bits whose sum is bit b after AXI_DW steps.
  function automatic logic [31:0][31:0] scr_jump_matrix();
    logic [31:0][31:0] m;
    logic [31:0] s;
    m = '0;
    for (int i = 0; i < 32; i++) begin
      s = 32'd1 << i;
      for (int j = 0; j < AXI_DW; j++) s = scr_step(s);
      for (int b = 0; b < 32; b++) m[b][i] = s[b];
    end
    return m;
  endfunction

  // Row p holds the state bits whose sum masks bit p of the word. Step j
  // feeds bit 7 - j % 8 of byte j / 8.
  function automatic logic [AXI_DW-1:0][31:0] scr_key_matrix();
    logic [AXI_DW-1:0][31:0] m;
    logic [31:0] s;
    m = '0;
    for (int i = 0; i < 32; i++) begin
      s = 32'd1 << i;
      for (int j = 0; j < AXI_DW; j++) begin
        m[((j >> 3) << 3) + 7 - (j & 7)][i] = s[31];
        s = scr_step(s);
      end
    end
    return m;
  endfunction

  // Sequence a is older than sequence b.
  function automatic logic g_before(logic [G_W-1:0] a, logic [G_W-1:0] b);
    logic [G_W-1:0] d;
    d = a - b;
    return d[G_W-1];
  endfunction

endpackage
