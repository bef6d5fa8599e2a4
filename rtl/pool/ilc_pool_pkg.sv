// Engine states, share credit units and scan lengths of the decoder pool.
package ilc_pool_pkg;
  import ilc_pkg::*;

  // SIZES
  localparam int NUM_BM = 2;
  localparam int NUM_CH = 2;
  localparam int LANES = 32;
  localparam int SHARE_ONE = 16;            // credit units in one search cycle
  localparam int SCAN_W = 9;
  localparam int CREDIT_W = 14;

  typedef enum logic [2:0] {
    EN_FREE  = 3'd0,
    EN_FETCH = 3'd1,                        // syndromes being read
    EN_RUN   = 3'd2,
    EN_WAIT  = 3'd3,                        // locator waits for a Chien engine
    EN_RES   = 3'd4,                        // failed or discarded, result pending
    EN_LOC   = 3'd5                         // locator run done, result held for the mailbox
  } eng_state_e;

  typedef logic [1:0][7:0][SCAN_W-1:0] scan_tab_t;
  typedef logic [7:0][SCAN_W-1:0]      apply_tab_t;

  // SCAN LENGTHS
  // Search cycles of one sector, ceil(n / 32), by sector size and t.
  function automatic scan_tab_t scan_table();
    scan_tab_t tab;
    for (int size = 0; size < 2; size++) begin
      for (int sel = 0; sel < 8; sel++) begin
        int n;
        n = (size != 0 ? 8192 : 4096) + 14 * t_of(tsel_e'(sel));
        tab[size][sel] = SCAN_W'((n + LANES - 1) / LANES);
      end
    end
    return tab;
  endfunction

  localparam scan_tab_t SCAN_CYCLES = scan_table();

  // Longest hold of a Chien front end by a Chase apply, t roots and L flips
  // after the start cycle.
  function automatic apply_tab_t apply_table();
    apply_tab_t tab;
    for (int sel = 0; sel < 8; sel++) tab[sel] = SCAN_W'(t_of(tsel_e'(sel)) + L_MAX + 1);
    return tab;
  endfunction

  localparam apply_tab_t APPLY_CYCLES = apply_table();
  localparam int MAX_SCAN = (8192 + 14 * T_MAX + LANES - 1) / LANES;

  // COSTS
  function automatic logic [CREDIT_W-1:0] scan_cost(logic sect_1k, tsel_e tsel);
    return CREDIT_W'(SCAN_CYCLES[sect_1k][tsel]) << $clog2(SHARE_ONE);
  endfunction

  function automatic logic [CREDIT_W-1:0] apply_cost(tsel_e tsel);
    return CREDIT_W'(APPLY_CYCLES[tsel]) << $clog2(SHARE_ONE);
  endfunction

endpackage
