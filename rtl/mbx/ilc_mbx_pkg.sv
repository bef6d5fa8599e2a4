// States, register map and field helpers of the firmware mailbox.
package ilc_mbx_pkg;
  import ilc_pkg::*;

  // SIZES
  localparam int MAP_POS = SOFT_POS;  // positions of one map word
  localparam int MAP_BITS = 2 * MAP_POS;
  localparam int MAP_SLOT_WORDS = 128;  // map words reserved for one slot
  localparam int MAP_DEPTH = NUM_MBX * MAP_SLOT_WORDS;
  localparam int MAP_AW = $clog2(MAP_DEPTH);
  localparam int POS_DEPTH = NUM_MBX * MBX_POS_MAX;
  localparam int POS_AW = $clog2(POS_DEPTH);
  localparam int PIDX_W = $clog2(MBX_POS_MAX);
  localparam int CNT_W = $clog2(MBX_POS_MAX + 1);
  localparam int IDX_W = MBX_REG_W - 2;
  localparam int N_W = 14;  // n = 8S + 14t, at most 9,200
  localparam int REL_GROUPS = MAP_POS / 16;  // 32-bit MB_REL words of one map word

  // SLOT STATES
  typedef enum logic [1:0] {
    MB_FREE     = 2'd0,
    MB_FILL     = 2'd1,
    MB_READY    = 2'd2,
    MB_APPLYING = 2'd3
  } mb_state_e;

  // REGISTER INDEXES
  // Word index inside one slot's window, byte offset / 4.
  localparam logic [IDX_W-1:0] IX_STATUS = IDX_W'('h000 >> 2);
  localparam logic [IDX_W-1:0] IX_SELECT = IDX_W'('h004 >> 2);
  localparam logic [IDX_W-1:0] IX_CMD = IDX_W'('h008 >> 2);
  localparam logic [IDX_W-1:0] IX_ERR = IDX_W'('h00C >> 2);
  localparam logic [IDX_W-1:0] IX_TAG = IDX_W'('h010 >> 2);
  localparam logic [IDX_W-1:0] IX_ADDR = IDX_W'('h014 >> 2);
  localparam logic [IDX_W-1:0] IX_ROW = IDX_W'('h018 >> 2);
  localparam logic [IDX_W-1:0] IX_LOC = IDX_W'('h01C >> 2);
  localparam int IX_SYND = 'h100 >> 2;
  localparam int IX_LAMBDA = 'h280 >> 2;
  localparam int IX_POS = 'h400 >> 2;
  localparam int IX_REL = 'h1000 >> 2;

  localparam int SYND_REG_MAX = NUM_SYND;
  localparam int LAMBDA_REG_MAX = T_MAX + 1;

  // MB_CMD and MB_ERR fields
  localparam int CMD_APPLY = 16;
  localparam int CMD_RELEASE = 17;
  localparam int ERR_CMD = 0;
  localparam int ERR_DATA = 1;
  localparam int ERR_LIST = 2;

  // SECTOR IDENTITY
  // Taken from the slot table and the tag table after a grant.
  typedef struct packed {
    logic [15:0]        tag;
    logic [SECT_W-1:0]  sector;
    logic [CHAN_W-1:0]  chan;
    logic [DIE_W-1:0]   die;
    logic [PTYPE_W-1:0] ptype;
    logic [ROW_W-1:0]   row;
    logic               sect_1k;
    logic               soft5;
    logic [6:0]         t;
    logic [N_W-1:0]     n;
  } mbx_id_t;

  // Locator summary kept beside the coefficient store.
  typedef struct packed {
    logic       fail;
    logic [6:0] degree;
  } loc_sum_t;

  // FIELD HELPERS
  // Codeword length n = 8S + 14t.
  function automatic logic [N_W-1:0] code_len(logic sect_1k, tsel_e tsel);
    logic [N_W-1:0] parity;
    case (tsel)
      TSEL_8:  parity = N_W'(112);
      TSEL_16: parity = N_W'(224);
      TSEL_24: parity = N_W'(336);
      TSEL_40: parity = N_W'(560);
      TSEL_60: parity = N_W'(840);
      default: parity = N_W'(1008);
    endcase
    return (sect_1k ? N_W'(8192) : N_W'(4096)) + parity;
  endfunction

  // Reliability class (r - 1) / 2 of a read count c, r = |2c - N|. Counts
  // above N only occur past the codeword and are held at class 2.
  function automatic logic [1:0] rel_class(logic [2:0] count, logic soft5);
    logic [1:0] cls;
    if (soft5) begin
      case (count)
        3'd2, 3'd3: cls = 2'd0;
        3'd1, 3'd4: cls = 2'd1;
        default:    cls = 2'd2;
      endcase
    end else begin
      case (count)
        3'd1, 3'd2: cls = 2'd0;
        3'd0, 3'd3: cls = 2'd1;
        default:    cls = 2'd2;
      endcase
    end
    return cls;
  endfunction

endpackage
