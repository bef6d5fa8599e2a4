// Types of the recovery controller.
package ilc_rcv_pkg;

  import ilc_pkg::*;

  // LISTS
  // Decode lists come first, one a queue, then the writer list, the re-read
  // lists of the 32 dies (channel-major), and the soft-wait, Chase-wait,
  // mailbox-wait and rebuild-wait lists of the queues.
  localparam int LIST_DEC = 0;
  localparam int LIST_WR = NUM_QUEUES;
  localparam int LIST_RR = LIST_WR + 1;
  localparam int LIST_SS = LIST_RR + NUM_DIES;
  localparam int LIST_CH = LIST_SS + NUM_QUEUES;
  localparam int LIST_MB = LIST_CH + NUM_QUEUES;
  localparam int LIST_XW = LIST_MB + NUM_QUEUES;
  localparam int NUM_LISTS = LIST_XW + NUM_QUEUES;
  localparam int LIST_W = $clog2(NUM_LISTS);

  // SECTOR-END FIFO
  localparam int SEND_DEPTH = 4;
  localparam int SEND_CNT_W = $clog2(SEND_DEPTH + 1);

  // Owner of a slot as seen by the recovery controller.
  typedef enum logic [3:0] {
    RS_FREE   = 4'd0,
    RS_WAIT   = 4'd1,  // event queued or in the pipeline
    RS_LIST   = 4'd2,
    RS_DECODE = 4'd3,
    RS_WRITER = 4'd4,
    RS_SEQ    = 4'd5,  // re-read taken by the sequencer
    RS_CHASE  = 4'd6,
    RS_MBX    = 4'd7,  // handed to the mailbox by MEV_FILL
    RS_XOR    = 4'd8   // target of the rebuild in flight
  } rstate_e;

  typedef enum logic [3:0] {
    EV_RES    = 4'd0,
    EV_DEC    = 4'd1,
    EV_DROP   = 4'd2,
    EV_SOFT   = 4'd3,
    EV_CHASE  = 4'd4,
    EV_RRDROP = 4'd5,
    EV_MGRANT = 4'd6,
    EV_MDONE  = 4'd7,
    EV_XRES   = 4'd8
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

  // Dies whose own XOR group, the bits no lower group has, holds two or more
  function automatic logic [NUM_DIES-1:0] grouped_dies(logic [NUM_DIES-1:0] group [NUM_XOR_GROUPS]);
    logic [NUM_DIES-1:0] lower;
    logic [NUM_DIES-1:0] own;
    logic [NUM_DIES-1:0] dies;
    lower = '0;
    dies = '0;
    for (int k = 0; k < NUM_XOR_GROUPS; k++) begin
      own = group[k] & ~lower;
      if ($countones(own) >= 2) dies = dies | own;
      lower = lower | group[k];
    end
    return dies;
  endfunction

  // Event in flight for a slot in the decide or list stage.
  function automatic logic hazard(logic [SLOT_W-1:0] slot, logic v2, logic [SLOT_W-1:0] s2,
                                  logic v3, logic [SLOT_W-1:0] s3);
    return (v2 && s2 == slot) || (v3 && s3 == slot);
  endfunction

endpackage
