// Sizes, records and field tables of the Chase unit.
package ilc_chase_pkg;
  import ilc_pkg::*;

  // SIZES
  localparam int DIST_W = 10;
  localparam int MAX_OUT = 4;  // candidates granted and not answered
  localparam int OUT_W = $clog2(MAX_OUT + 1);
  localparam int ROOT_DEPTH = 256;  // root queue of one pool stream
  localparam int ROOT_AW = $clog2(ROOT_DEPTH);
  localparam int RPTR_W = 12;  // root counters, wide enough to order them
  localparam int JPOS_W = GF_M;
  localparam int SPLIT = 7;  // alpha^p = alpha^(128 hi) alpha^lo

  typedef logic [GF_M-1:0] gf_t;
  typedef logic [(1 << SPLIT)-1:0][GF_M-1:0] pow_tab_t;

  // RECORDS
  // One root in a stream queue.
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [POS_W-1:0] pos;
  } root_t;

  // One candidate result waiting for its roots to be counted.
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic              ok;
    logic [RPTR_W-1:0] mark0;
    logic [RPTR_W-1:0] mark1;
  } cres_t;

  // FIELD TABLES
  function automatic pow_tab_t pow_table(int stride);
    pow_tab_t tab;
    gf_t      step;
    step   = gf_pow_alpha(stride);
    tab[0] = GF_M'(1);
    for (int i = 1; i < (1 << SPLIT); i++) tab[i] = gf_mul(tab[i-1], step);
    return tab;
  endfunction

  localparam pow_tab_t POW_LO = pow_table(1);
  localparam pow_tab_t POW_HI = pow_table(1 << SPLIT);

  // Flips of pattern k, k XOR (k >> 1).
  function automatic logic [L_MAX-1:0] gray(logic [TAG_W-1:0] k);
    return L_MAX'(k ^ (k >> 1));
  endfunction

endpackage
