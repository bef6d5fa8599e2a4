// Rebuilds seen by the XOR rebuild checker and the slots it holds.
package ilc_tb_xor_sva_pkg;

  import ilc_pkg::NUM_SLOTS;

  // One rebuild as seen at ilc_xor's ports
  typedef struct {
    longint unsigned start;      // cycle of the wait-list grant
    longint unsigned ended;      // cycle its result was taken
    int              slot;
    int              chan;
    int              die;
    int              size;       // group size G at the start
    int              k;          // longest answer of a unit around it (the bound's K)
    longint unsigned bound;      // (2G + 2)(K + 8)
    bit              ok;
  } rebuild_t;

  rebuild_t rebuilds[$];
  bit       held[NUM_SLOTS];     // target of a rebuild whose result is not taken yet
  int       frees_held;          // frees of such a slot, each an assertion failure

endpackage
