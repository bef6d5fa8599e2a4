// Types and sizes private to the soft-read lanes.
package ilc_soft_pkg;
  import ilc_pkg::*;

  localparam int WORD_BYTES = SOFT_POS / 8;
  localparam int NB_W = $clog2(WORD_BYTES + 1);
  localparam int NUM_CLASS = 3;  // r = 1, 3 and 5
  localparam int HALF_POS = SOFT_POS / 2;
  localparam int GROUP_POS = 8;
  localparam int HALF_GROUPS = HALF_POS / GROUP_POS;
  localparam int WORD_GROUPS = SOFT_POS / GROUP_POS;
  localparam int IDX_W = $clog2(HALF_POS);
  localparam int RANK_W = $clog2(L_MAX + 1);
  localparam int GCNT_W = $clog2(GROUP_POS + 1);
  localparam int REL_W = 3;

  // One word of a soft read on its way to the soft store, bits in position order.
  typedef struct packed {
    logic [SOFT_POS-1:0]    bits;
    logic [NB_W-1:0]        nbytes;     // codeword bytes in the word
    logic [SOFT_ADDR_W-1:0] word;
    logic [SOFT_W-1:0]      soft_slot;
    logic                   first;      // read 0 of the set
    logic                   centre;
    logic                   soft5;
    logic                   last;       // last codeword word of the read
    logic [POS_W-1:0]       high_pos;   // codeword bit index of the read's first bit, n - 1
  } soft_word_t;

  // A centre-read word handed to the selection with its final counts.
  typedef struct packed {
    logic [NB_W-1:0]   nbytes;
    logic [SOFT_W-1:0] soft_slot;
    logic              soft5;
    logic              first;           // word 0
    logic              last;
    logic [POS_W-1:0]  top;
  } pick_tag_t;

  // Final selection of one lane, written into the soft slot's flops.
  typedef struct packed {
    logic [SOFT_W-1:0]              soft_slot;
    logic [L_MAX-1:0][POS_W-1:0]    pos;
    logic [L_MAX-1:0][REL_W-1:0]    rel;
  } lrb_wr_t;

endpackage
