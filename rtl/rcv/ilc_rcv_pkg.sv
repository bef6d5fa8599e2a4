// Types of the recovery controller.
package ilc_rcv_pkg;

  import ilc_pkg::*;

  // LISTS
  // Queue q's decode list is list q. Later lists go after the writer list.
  localparam int LIST_WR = NUM_QUEUES;
  localparam int NUM_LISTS = NUM_QUEUES + 1;
  localparam int LIST_W = $clog2(NUM_LISTS);

  // Owner of a slot as seen by the recovery controller.
  typedef enum logic [2:0] {
    RS_FREE   = 3'd0,
    RS_WAIT   = 3'd1,  // event queued or in the pipeline
    RS_LIST   = 3'd2,
    RS_DECODE = 3'd3,
    RS_WRITER = 3'd4
  } rstate_e;

  typedef enum logic [1:0] {
    EV_RES  = 2'd0,
    EV_DEC  = 2'd1,
    EV_DROP = 2'd2
  } event_e;

endpackage
