// Types and helpers shared by the modules of the channel sequencer.
package ilc_seq_pkg;
  import ilc_pkg::*;

  localparam int COL_W = 16;

  // A die's phase belongs to its re-read while one is active on it, and to
  // its job otherwise.
  typedef enum logic [3:0] {
    PH_IDLE,  // nothing to run
    PH_RST,   // die reset program to run
    PH_LOAD,  // start column being computed
    PH_READ,  // array read to run, set offset first if needed
    PH_DOUT,  // page loaded, data-out program to run
    PH_PARK,  // job parked beneath a re-read
    PH_RUN,   // program on the engine
    PH_SUSP,  // program suspended in WAIT_RDY
    PH_FIN    // over, waiting for the last sector to leave the stream
  } phase_e;

  typedef enum logic [1:0] {
    PG_READ,
    PG_DOUT,
    PG_SETOFS,
    PG_RESET
  } prog_e;

  // Kind of program a die is picked for, in order of priority.
  typedef enum logic [1:0] {
    PK_RESUME,  // suspended program, die ready
    PK_RESET,   // die reset
    PK_READ,    // set offset or array read
    PK_DOUT     // data-out
  } pick_e;

  function automatic logic [DIE_W-1:0] die_index(logic [DIES_PER_CHAN-1:0] hot);
    logic [DIE_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < DIES_PER_CHAN; i++) begin
      if (hot[i]) idx = idx | DIE_W'(i);
    end
    return idx;
  endfunction

  function automatic logic [MAX_SECTORS-1:0] low_mask(logic [COUNT_W-1:0] n);
    logic [MAX_SECTORS-1:0] m;
    for (int i = 0; i < MAX_SECTORS; i++) m[i] = i < int'(n);
    return m;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Reads of a re-read: one retry read, or three or five soft reads.
  function automatic logic [2:0] reread_count(reread_t rr);
    if (!rr.soft_read) return 3'd1;
    return rr.ctx.mode.soft5 ? 3'd5 : 3'd3;
  endfunction

  // Retry row of read idx of a re-read.
  function automatic logic [ROWSEL_W-1:0] reread_row(reread_t rr, logic [2:0] idx);
    if (!rr.soft_read) return rr.rowsel;
    return rr.ctx.mode.soft_base + ROWSEL_W'(idx);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  /* verilator lint_off UNUSEDSIGNAL */
  // Context of sector rel of a job.
  function automatic sect_ctx_t make_ctx(disp_t j, logic [CHAN_W-1:0] chan, logic [DIE_W-1:0] die,
                                         logic [COUNT_W-1:0] rel);
    sect_ctx_t c;
    c.job = j.job;
    c.queue = j.queue;
    c.chan = chan;
    c.die = die;
    c.ptype = j.ptype;
    c.row = j.row;
    c.sector = j.first + rel[SECT_W-1:0];
    c.rel = rel[SECT_W-1:0];
    c.mode = j.mode;
    c.rkind = RK_NORMAL;
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Context and soft tag of read idx of a re-read.
  function automatic sect_ctx_t reread_ctx(reread_t r, logic [2:0] idx);
    sect_ctx_t c;
    c = r.ctx;
    if (!r.soft_read) c.rkind = RK_RETRY;
    else if (idx == reread_count(r) - 3'd1) c.rkind = RK_CENTRE;
    else c.rkind = RK_SOFT;
    return c;
  endfunction

  function automatic soft_tag_t reread_tag(reread_t r, logic [2:0] idx);
    soft_tag_t t;
    t = '0;
    if (r.soft_read) begin
      t.valid = 1'b1;
      t.soft_slot = r.soft_slot;
      t.idx = idx;
      t.centre = idx == reread_count(r) - 3'd1;
    end
    return t;
  endfunction

endpackage
