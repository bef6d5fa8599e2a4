// Data-out windows, members and programs logged by the bank lease monitor.
package ilc_tb_lease_pkg;

  localparam int SLOTS_A_BANK = 12;
  localparam int BANKS = 8;

  // One sector's data-out, from the issue of its DOUT step to its last stream beat
  typedef struct {
    int              chan;
    int              die;
    int              slot;
    int              bank;
    bit              member;     // stream tagged for the accumulator
    bit              soft_read;  // soft read that does not fill its slot
    longint unsigned prog;       // 05h step taken, or the DOUT step taken of a sector that follows on
    longint unsigned ready;      // bus idle and die ready, whichever came later
    longint unsigned start;      // first step of its data-out program issued
    bit              follow;     // not the first sector of its program
    longint unsigned die_ready;  // die ready at its program start
    longint unsigned issue;      // its DOUT step issued
    longint unsigned first;      // first stream beat
    longint unsigned last;       // last stream beat
    bit              rebuild;    // a rebuild was in flight at its first beat
    bit              started_in; // and already when its program started
    int              acc_slot;   // the rebuild's target slot then
  } dout_t;

  // One member of a rebuild on its channel
  typedef struct {
    int              chan;
    int              die;
    int              acc_slot;
    longint unsigned ask;        // first cycle of its accumulator ask
    longint unsigned counted;    // ask, or the end of the member granted before it if later
    longint unsigned grant;
    longint unsigned next_prog;  // first program the channel starts after the grant
    int              next_cmd;
    int              next_die;
    bit              bus_busy;   // a data-out program ran on the channel at the ask
    longint unsigned last;       // last beat of its data-out, 0 until seen
  } member_t;

  // One data-out program, from its first step issued to its END taken
  typedef struct {
    int              chan;
    int              die;
    longint unsigned start;
    longint unsigned ended;      // 0 while it runs
  } prog_t;

  dout_t           douts[$];
  member_t         members[$];
  prog_t           progs[$];
  int              conflicts;
  longint unsigned lease_bytes;          // other channels' fill bytes into the accumulator's bank
  longint unsigned lease_beats;
  longint unsigned member_bytes;
  longint unsigned foreign_bytes[BANKS]; // fill bytes of channels other than the bank's own

  function automatic int bank_of(int slot);
    return slot / SLOTS_A_BANK;
  endfunction

  // A fill that needs a lease while the given slot is the accumulator
  function automatic bit leased_into(dout_t d, int acc_slot);
    return !d.member && !d.soft_read && d.bank == bank_of(acc_slot) && d.chan != d.bank / 2;
  endfunction

  function automatic void clear();
    douts.delete();
    members.delete();
    progs.delete();
    conflicts = 0;
    lease_bytes = 0;
    lease_beats = 0;
    member_bytes = 0;
    foreign_bytes = '{default: 0};
  endfunction

endpackage
