// Types of the recovery controller.
package ilc_rcv_pkg;

  import ilc_pkg::*;

  // LISTS
  // Decode lists come first, one a queue, then the writer list, the re-read
  // lists of the 32 dies (channel-major), and the soft-wait, Chase-wait and
  // mailbox-wait lists of the queues.
  localparam int LIST_DEC = 0;
  localparam int LIST_WR = NUM_QUEUES;
  localparam int LIST_RR = LIST_WR + 1;
  localparam int LIST_SS = LIST_RR + NUM_DIES;
  localparam int LIST_CH = LIST_SS + NUM_QUEUES;
  localparam int LIST_MB = LIST_CH + NUM_QUEUES;
  localparam int NUM_LISTS = LIST_MB + NUM_QUEUES;
  localparam int LIST_W = $clog2(NUM_LISTS);

  // SECTOR-END FIFO
  localparam int SEND_DEPTH = 4;
  localparam int SEND_CNT_W = $clog2(SEND_DEPTH + 1);

  // Owner of a slot as seen by the recovery controller.
  typedef enum logic [2:0] {
    RS_FREE   = 3'd0,
    RS_WAIT   = 3'd1,  // event queued or in the pipeline
    RS_LIST   = 3'd2,
    RS_DECODE = 3'd3,
    RS_WRITER = 3'd4,
    RS_SEQ    = 3'd5,  // re-read taken by the sequencer
    RS_CHASE  = 3'd6,
    RS_MBX    = 3'd7   // handed to the mailbox by MEV_FILL
  } rstate_e;

  typedef enum logic [2:0] {
    EV_RES    = 3'd0,
    EV_DEC    = 3'd1,
    EV_DROP   = 3'd2,
    EV_SOFT   = 3'd3,
    EV_CHASE  = 3'd4,
    EV_RRDROP = 3'd5,
    EV_MGRANT = 3'd6,
    EV_MDONE  = 3'd7
  } event_e;

  // Read whose decode a slot waits for.
  typedef enum logic [1:0] {
    STEP_HARD   = 2'd0,
    STEP_RETRY  = 2'd1,
    STEP_CENTRE = 2'd2
  } step_e;

  // Re-read list of a die.
  function automatic logic [LIST_W-1:0] die_list(logic [CHAN_W-1:0] chan, logic [DIE_W-1:0] die);
    return LIST_W'(LIST_RR) + LIST_W'({chan, die});
  endfunction

  // Event in flight for a slot in the decide or list stage.
  function automatic logic hazard(logic [SLOT_W-1:0] slot, logic v2, logic [SLOT_W-1:0] s2,
                                  logic v3, logic [SLOT_W-1:0] s3);
    return (v2 && s2 == slot) || (v3 && s3 == slot);
  endfunction

endpackage
