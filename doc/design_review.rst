Design review
=============

The plan was reviewed twice by readers who had no part in it and who were
given only the requirements and the plan. Each finding below is a case they
worked through by hand. The fix is in the plan, the specification or the RTL,
as noted, and the last column names the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A die's recovering sectors fill its slot allowance in mid-page. The next sector waits for a slot, the slot waits for a re-read, the re-read waits for the die, and the die hangs.
     - serious
     - A refused reservation parks the job at the sector boundary and frees the die for re-reads. Re-reads go first on their die. A parked job resumes with a row-0 array read from its next sector.
     - ``unit.seq.park`` and ``unit.seq.rr_park`` (parking and resume), ``unit.buf.*`` per-die-and-queue caps, ``top.rcv_cap32`` (32-sector job with four failing sectors and ``DIE_RCV_CAP`` = 1)
   * - 2
     - Two pushes onto one list in adjacent cycles both read the old tail, or a push and a pop meet on a one-entry list, and a slot is lost.
     - serious
     - List heads and tails are written in one stage, next-pointer writes are forwarded, push and pop on a one-entry list are handled explicitly, and events on one slot stall.
     - ``unit.rcv.*`` back-to-back and same-cycle events, with the one-list-per-slot assertion
   * - 3
     - One queue's sectors hold every shared soft slot through slow Chase and a slow mailbox, and another queue's soft reads wait.
     - serious
     - Per-queue caps on shared soft slots, round-robin grants, release at Chase end or on mailbox entry.
     - ``unit.buf.*`` soft-slot allocator, ``top.rcv_soft_share`` (queue A at its ``SOFT_CAP`` while queue B's soft reads proceed), ``top.mbx_isolation`` (queue A holds its mailbox slots with silent firmware while queue B's clean and failing jobs on the same dies keep their rate)
   * - 4
     - Chase candidates written into the syndrome store leave it describing a flipped word, so the mailbox's syndromes disagree with the slot.
     - serious
     - The BM takes syndromes from the store or from Chase's candidate registers. Chase never writes the store.
     - pool background port (``unit.pool.*``), ``unit.chase.*`` (Chase reads the store through its own port and never writes it), ``top.mbx_chase_then_fw`` (Chase fails on every pattern, then firmware positions are accepted)
   * - 5
     - The invariant allows t flips from the raw read, but every Chase result flips more, because Chase runs only after hard decode fails.
     - serious
     - The specification reads it as at most t decoder flips of the word given, at most L test flips at the selected positions, and more only from the mailbox. The README lists it as an open question.
     - flip-count assertions in ``ilc_chien`` and ``ilc_chase``, and the flip count in the top-level scoreboard (``top.dec_*``, ``top.rcv_*``: at most t, or t + L after Chase), and ``top.mbx_accept`` (more than t + L flips, all at firmware positions, counted apart)
   * - 6
     - A channel reset leaves slots in mid-fill with no owner, and an abort waits for an event that a starved Chase sector never gets.
     - serious
     - One owner per slot, discard flags set for all matching slots in one cycle, list heads that pop discarded entries for free, per-job live counts, and ``CHASE_SHARE`` = 0 meaning off.
     - ``top.ctl_abort_*`` and ``top.ctl_chan_reset_*`` (reset during data-out, with writes outstanding, with jobs queued), ``unit.seq.chanrst``, ``unit.rcv.*`` discards in every recovery state, ``unit.seq.rr_chanrst`` and ``unit.seq.rr_abort``, ``unit.jobq.*`` abort and channel reset, ``top.rcv_abort`` and ``top.rcv_chan_reset`` (during retry, soft reads and Chase, with another queue's traffic checked), ``unit.rcv.mbx_abort``, ``unit.mbx.discard``, ``top.mbx_abort`` (waiting for a slot, granted, applying) and ``top.mbx_chan_reset``
   * - 7
     - A mailbox timeout or abort frees a slot while an accepted apply is still correcting it, so the next sector in that slot is corrupted and reported OK.
     - serious
     - An accepted apply moves the slot to APPLYING and stops its timer. A timeout wins a tie. A discard during APPLYING is freed by the correction stage.
     - ``unit.mbx.timeout`` (apply one cycle before, in and after the timeout cycle), ``unit.mbx.discard``, ``top.mbx_tie``, ``top.mbx_timeout``, ``top.mbx_gen`` and ``top.mbx_abort`` (abort during APPLYING)
   * - 8
     - Mode registers read live, so a change in mid-job writes 1 KiB from a 512-byte slot or drops the centre read.
     - serious
     - Modes are latched per job at admission and carried in the slot context.
     - ``top.mode_change``
   * - 9
     - Shared lists put four coincident clean sectors three cycles apart, so the fourth misses the 12-cycle pass decision.
     - serious
     - Clean sectors go into a per-channel pass FIFO read by the writer, off the event pipeline.
     - ``top.lockstep`` with the pass latency target, ``unit.synd.*``
   * - 10
     - At t = 72 the generator has degree 1,001, so a 1,008-bit parity assumption disagrees with the reference library.
     - minor
     - The specification fixes the parity field at 14 t bits with the top 7 zero, and the generator check tests the degree for every t.
     - ``make model-check``
   * - 11
     - A soft word of 128 positions x 3 bits does not fit the ASAP7 macros within 32 KiB.
     - minor
     - Words of 80 positions x 3 bits in two 64x256 macros per soft slot.
     - ``unit.buf.*`` soft store (two 64 x 256 RAMs per soft slot, 16 macros); ``make synth`` macro count
   * - 12
     - The syndrome store cannot take four channels' results directly, because the next sector starts too soon.
     - minor
     - A snapshot register in each syndrome unit, drained round-robin.
     - ``unit.synd.*``, ``unit.buf.*``
   * - 13
     - A Chase share counted in grants lets Chase take about 30% of the Chien time at a 25% setting.
     - minor
     - The share is counted in Chien cycles. The second review removed the dropping of background scans (case 6 below).
     - ``unit.pool.*`` background cap, ``top.rcv_soft_share`` (foreground rate beside Chase), ``top.rcv_storm`` (storm target)
   * - 14
     - With L = 0 the centre read of a soft read was never decoded.
     - minor
     - The centre read goes through the fast path and hard decode before Chase.
     - ``top.rcv_soft`` (soft reads with L = 0, centre read decoded)
   * - 15
     - Two completions in flight on one queue took the same ring entry from the tail.
     - minor
     - Entries are allocated from an issue index, and the visible tail moves on the write response. All writes use one AXI ID.
     - ``unit.jobq.*`` ring wrap, ``top.rings``
   * - 16
     - A descriptor with count 0 or short segments never completes.
     - minor
     - Descriptors are checked at fetch and complete with ``DESC_ERROR``.
     - ``unit.jobq.*``, ``top.desc_err``
   * - 17
     - A 16-byte completion cannot carry scrub counts and bitmaps.
     - minor
     - 32-byte completions.
     - completion checks in every ``top.*`` test, scrub counts in ``top.dec_scrub``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A page that reads as all zeros has zero syndromes and zero metadata checks, because both codes are linear, so it would be delivered as a clean sector carrying the bare scrambler sequence.
     - serious
     - Parity and check bytes are stored inverted and inverted back by the sequencer before the stream fans out. An all-zero read then has non-zero syndromes and failing checks.
     - ``top.zero_page``, ``top.dec_zero_page``, ``unit.seq.*`` inversion
   * - 2
     - After a die timeout the die is given the next job while still busy. It ignores the new read, finishes the old page, and the next job receives that page as good data.
     - serious
     - After a timeout the die reset program runs and the die takes no job until it is ready. A die still busy after that fails its next job with ``NAND_TIMEOUT`` without a read.
     - ``unit.seq.timeout``, ``top.die_timeout``
   * - 3
     - An aborted job's table entry is released while a die FIFO still names it, so a later job of another queue in that entry is dispatched twice.
     - serious
     - The ``ABORTED`` completion is written at once, but the entry stays allocated until it has left the die's list and its segment-list reads have returned. Channel reset does the same.
     - ``unit.jobq.review`` and ``unit.jobq.review_cr``
   * - 4
     - ``SET_OFFSET`` runs only when the die's retry row differs, so two page types at the same row share one set of offsets.
     - serious
     - The sequencer records the offset bytes last sent to each die and runs the set-offset program whenever the row to be used has other bytes. A die reset clears the record to zero.
     - ``unit.seq.ofs``, ``unit.seq.rr_ptype``, ``top.rcv_two_ptypes``
   * - 5
     - One queue's mailbox waits hold its die's recovery allowance and the soft slots, so other queues' reads on that die stall.
     - serious
     - The recovery allowance is counted per die and queue, the soft slot is released before a mailbox wait, and mailbox slots are capped per queue. A sector takes a soft slot again only once it holds a mailbox slot.
     - ``unit.rcv.mbx``, ``unit.mbx.grants``, ``top.mbx_isolation``, ``top.rcv_storm_mbx`` and ``top.mbx_caps``
   * - 6
     - Dropping background scans whenever foreground work arrives can stop a Chase candidate for ever under steady foreground load.
     - serious
     - Background scans are never dropped. The share credit is charged when a scan starts.
     - ``unit.pool.*`` background tests

Mailbox review
--------------

The mailbox changed the recovery controller, the pool and the register
block, so its specification and RTL were read once more by a reviewer who
had not written them. No serious fault was found. The minor ones:

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A discard that reaches a mailbox slot in the last cycle of its fill moves the slot to ``READY`` and raises the ready interrupt for a sector that ends ``ABORTED`` one cycle later.
     - minor
     - The fill's end looks at the live discard flag as well as its registered copy, and an assertion states that a held slot's discard flag never drops.
     - ``unit.mbx.discard``, ``top.mbx_abort``
   * - 2
     - A slot that has returned to ``FREE`` stops counting against ``MBX_CAP`` before the recovery controller has taken the sector's end, so for a few cycles a queue has one sector more in the mailbox than its cap.
     - minor
     - A slot counts against its queue's cap until the recovery controller has taken the sector's end.
     - ``unit.mbx.grants``, ``top.mbx_caps``
   * - 3
     - The mailbox has one locator request line and serves its slots lowest first, so a run of one queue can wait for another queue's run.
     - minor
     - Pending runs are served round-robin over the slots, so a run waits for at most three others. The single request line stays, and the README lists it.
     - not covered
   * - 4
     - The mailbox grant is combinational from the recovery controller's list heads through the mailbox's round-robin and back to the list pops.
     - minor
     - The mailbox picks the queue a cycle before the grant, from caps and free slots registered a cycle before that, and grants only if the queue still asks.
     - ``unit.mbx.grants`` (grant timing against a model), ``make synth`` (the path is not among the worst)

Code review of recovery and mailbox
-----------------------------------

Once retry, soft reads, Chase and the mailbox ran at the top level, the
landed RTL and testbench were read again, together with the weaknesses the
README listed. The findings and the gaps in the tests:

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A Chase apply holds a Chien engine outside ``CHASE_SHARE`` while foreground sectors wait, and a mailbox apply goes ahead of every waiting locator run and of earlier hard decodes, outside the weighted round-robin. The old pool gave 10.6% background cycles against a 6.25% share, and a 143% fairness deviation.
     - serious
     - A Chase apply is background work charged t + L + 1 cycles of credit when it starts. A mailbox apply is a foreground grant of its sector's queue, ordered after the decodes granted before it. The sharing rules of the specification say so.
     - ``unit.pool.bgcap``, ``unit.pool.bgcap_low``, ``unit.pool.bgapply``, ``unit.pool.aplfair``, ``unit.pool.apply2``, ``top.rcv_storm``, ``top.rcv_storm_mbx``
   * - 2
     - Reads of the recovery lists, the per-slot arrays, Chase's position and flip arrays, the mailbox's slot context and the writer's sources can pass their array ends, and no check stands behind them.
     - minor
     - Every index that the synthesis lint flagged has a range assertion, or an existing one covers it. The synthesis lint (``make elab``) now reports no read past an array end.
     - ``unit.rcv.*``, ``unit.chase.*``, ``unit.mbx.*``, ``unit.wr.*`` and every top-level test
   * - 3
     - Nothing checks that the least reliable positions of a soft slot are distinct, and no test puts a channel reset in the last cycles of the selection after a centre read.
     - minor
     - An assertion in the selection, and a reset swept over every cycle of the selection's tail.
     - ``unit.soft.reset_sweep``, ``top.rcv_lrb_reset``
   * - 4
     - The testbench's NAND model returned the same soft pattern on every read set of a page, so the mailbox's repeat of the soft reads always failed as the first set did and the clean fill read was never reached at the top level.
     - test gap
     - The model shifts each read of a soft sector by a read-to-read level noise keyed to the page's read count, and weak metadata cells change between reads.
     - ``top.mbx_clean_fill``, ``top.rcv_random``
   * - 5
     - The random mailbox test kept ``MBX_CAP`` fixed and fenced the firmware model off around aborts and channel resets, so commands in flight during a cut were tested by directed tests only.
     - test gap
     - Firmware runs through cuts, timeouts and slot reuse, and ``MBX_CAP`` is rewritten during the run, including writes that would take the sum past four.
     - ``top.mbx_random`` (seeds 1 to 4)
   * - 6
     - Decoder grant order was checked only by its effect on rates. A passive reference of the weighted round-robin now follows every foreground grant, and under saturating hard decodes it sees a queue with credit left passed over and a requesting queue skipped.
     - minor (fairness within the measured 5% target, no data effect)
     - The specification gives the turn rule (Decoder pool), and the pool's arbiter and the reference follow it cycle by cycle.
     - ``unit.pool.order``, ``unit.pool.orderloc``, ``top.dec_grant`` and ``top.mbx_random`` with ``+grant_check``

Review of parked jobs
---------------------

A job refused a slot used to park inside its sequencer and keep its die, so
one queue at its ``SHARED_CAP`` or ``DIE_RCV_CAP`` held every other queue off
that die. The change that hands a refused job back to the job table, keeps
one job list per die and queue, and holds a slot for a parked job in the
allocator was reviewed from the specification alone before it was merged.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A parked job is given a hold, is offered again and times out in its array read. It ends without a slot request, and the held slot stays taken for good.
     - serious
     - The job table pulses the die and queue of a job that had parked when its final end arrives, and the allocator drops a hold that was not used.
     - ``buf_alloc`` proofs (the drop condition includes the pulse); no test times out a resumed job's array read
   * - 2
     - An abort or a channel reset clears the park-wait bit, and the job table reads that as a wake and offers the parked job to a die of an aborting queue.
     - serious
     - A parked job counts as waiting, so an abort of its queue or a reset of its channel dooms it and it is killed, never offered. A refusal answered while the queue aborts ends the job instead of parking it.
     - ``unit.jobq.parkkill``, ``unit.jobq.parkkill_cr``, ``unit.seq.park_abort``, ``unit.seq.park_chanrst``
   * - 3
     - A job parks twice and is then aborted. Counting its unread sectors from the first resume point lowers the live count too far, and the completion is written before earlier sectors' writes respond.
     - serious
     - The resume point is stored at every park, and a kill counts the sectors from the latest one to the end of the job.
     - ``unit.jobq.parkkill``, ``unit.jobq.parkrand``
   * - 4
     - A grant and a hold in one cycle, or two holds in consecutive cycles, count the same free slot.
     - serious
     - The allocator makes a decision or gives a hold only in a cycle that follows one with neither, and a hold counts as taken from the next cycle for both.
     - ``buf_alloc`` proofs (``a_hold_kept``, ``a_refuse``, ``a_cap``), ``unit.buf.*``
   * - 5
     - A queue starts to abort in the cycle its parked job's request is decided, so the hold is both dropped and used.
     - serious
     - A hold whose request is decided in the cycle it would be dropped is taken.
     - ``buf_alloc`` proofs (``a_hold_taken``)
   * - 6
     - A parked job's queue reaches ``DIE_RCV_CAP`` again between its hold and its request.
     - minor
     - The held request is granted whatever the caps are. The specification says so.
     - ``buf_alloc`` proofs (``a_hold_grant``)
   * - 7
     - A shared hold is used while a reserved slot of the channel has come free, and a job that may use only a reserved slot competes round-robin with jobs that could take a shared one.
     - minor
     - Not fixed. The held request takes a slot of the held kind, and a parked job waits for at most one hold per other parked job of its channel once slots are freed.
     - not covered
   * - 8
     - The job table reads the park-wait bit before the refusal sets it, or a die goes idle before its parked job is linked back, and the next job of the same queue overtakes it.
     - minor
     - The park-wait bit is high from the cycle after the refusal answer, while the park event leaves the sequencer at the earliest four cycles after the last beat. The die's idle bit rises only after the job table has taken the park event.
     - ``unit.seq.park*``, ``unit.jobq.park``, ``top.park_random`` (admission order per queue and die)
   * - 9
     - The Microcode section still said a parked job's array read follows its slot grant.
     - minor
     - Reworded for a job parked beneath a re-read, the only park that keeps its die.
     - ``top.park_shared_cap`` (the resumed job's array read comes before its slot request)
   * - 10
     - Queue 0 holds ``DIE_RCV_CAP`` sectors of die 0.0 in recovery with firmware stopped, and its next job there parks. The parked job keeps the sequencer's one job slot of the die, so a clean queue 1 job on die 0.0 never reads until firmware acts. The same happens to a job parked at its queue's ``SHARED_CAP``.
     - serious
     - A parked job is handed back to the job table with its resume sector and keeps its place in its own queue's list of that die, so the die takes other queues' jobs. It is offered again only after a free or a recovery end that can change its refusal.
     - ``top.rcv_cap8_other``, ``top.park_shared_cap``, ``top.park_random`` (parked jobs meeting other queues' jobs on the same dies, with the park probe), ``unit.jobq.park*``, ``unit.seq.park*``
   * - 11
     - A hold given at the first offer keeps its slot idle while the parked job is dispatched again and does its array read. With eight saturating queues and shared caps adding up to 60 of the 48 shared slots, one queue had a sector waiting only 79% of the time and the grant error reached 16.75%.
     - serious
     - The first two offers after a job's last grant hold no slot. A job refused again after two such offers gets a hold with its next offer, so a parked job is refused at most three times between two grants.
     - ``top.dec_grant8`` (every queue saturated, 0.15% in the simulator), ``top.dec_grant8_over`` (2.10% on seed 1 with one queue at 97.3% against the test's 99% rule, listed as a known failure), ``buf_alloc`` proofs (``a_offer``), ``unit.buf.*``
   * - 12
     - A sector keeps its buffer slot through retry reads, soft reads, Chase, the mailbox and the rebuild wait list, and a request took a free reserved slot of its channel whatever its queue already held. One queue waiting for firmware on two dies of a channel held all twelve reserved slots, so a queue with ``SHARED_CAP`` 0 read nothing there, and with a large ``SHARED_CAP`` the same queue also held the shared pool and stopped every other queue on its channels, until firmware answered or each slot timed out.
     - serious
     - ``RSV_CAP`` (reset 8, at most 11) caps the reserved slots of each channel that one queue holds, in every state of its sectors and with its reserved holds, so every channel keeps reserved slots open to the other queues. A queue at the cap takes a shared slot under ``SHARED_CAP`` or parks, and a write of ``RSV_CAP`` is an event that can make a parked job eligible.
     - ``top.slot_hold_rsv`` and ``top.slot_hold_shared`` (the other queue's jobs delivered and completed within their windows while the first queue waits for firmware, data against the model), ``top.park_rsv_cap``, ``top.park_shared_cap``, ``unit.buf.rsv_hog`` and the unit allocator model, ``buf_alloc`` proofs (``a_rsv_cap``, ``a_hold_cap``)

XOR rebuild review
------------------

The cross-die XOR rebuild was reviewed in the plan before its RTL was
written. The findings and the top-level tests that cover them:

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Members are granted the accumulator in the order they ask, but the plain write was tied to the first member issued. A member stuck behind a long job asks last, writes plainly over the XOR of the others, the recompute still finds a codeword, and another die's sector is delivered as good.
     - serious
     - The first grant of a rebuild writes plainly, whichever member receives it, and the check runs only after exactly G - 1 grants.
     - ``top.xor_order`` (one member die busy with a long job, its data-out last, data against the model)
   * - 2
     - The metadata entry still holds the target's own words, so XORing every member into it gives zero, and a member's double metadata error enters the XOR without a mark.
     - serious
     - The first grant writes the metadata entry plainly as well, and a member's double error sets ``META_DBL`` of the rebuilt sector.
     - ``top.xor_meta`` (rebuilt metadata against the model and the written words, ``META_DBL`` with good data)
   * - 3
     - A member decode fails, a member die times out, a member channel is reset or the target is aborted during a member decode. The slot is freed while other members still wait for it or later XOR into its next owner, and a decoder result dropped for a discarded slot leaves the rebuild waiting.
     - serious
     - Every end goes through one drain: no new member reads, ungranted ones cancelled, granted ones run to their end, the pool always reports a member decode's end, and the slot is released only then. Rebuild numbers refuse late messages, and a member read to a channel in reset ends at once.
     - ``top.xor_end_decode``, ``top.xor_end_timeout``, ``top.xor_end_reset_before``, ``top.xor_end_reset_during``, ``top.xor_end_abort_dout``, ``top.xor_end_abort_decode``, ``top.xor_end_target_reset`` and ``top.xor_end_no_group``, each followed by traffic that reuses the slots. The scoreboard checks that no member data-out ends after the target's completion. Testbench assertions bound to ``ilc_xor``'s ports and the buffer's slot frees check that the result comes only with no member read outstanding and that the target slot is not freed before the result is taken (``dv/top/xor/README.rst``, "Assertions").
   * - 4
     - A credit on bus cycles alone ignores the array read a member read also holds its die for. With a rebuild always in flight during the storm, channels 1 to 3 fall to about 72 % of their storm-free rate.
     - serious
     - Member reads may take ``XOR_SHARE``/16 of a die's time, from array read to the end of data-out, and of a channel's bus while other work waits, and a member asks for the accumulator only when its debt allows.
     - ``top.xor_storm`` (rate of channels 1 to 3 against 90 %, member share of die and bus printed), ``top.xor_share_load`` and ``top.xor_share_load4`` (member share of a die's time and of a bus under load against ``XOR_SHARE``/16)
   * - 5
     - ``XOR_SHARE`` written to zero while a granted member waits for credit holds its die, the slot and the unit for good, and further sectors join a wait list nobody serves.
     - serious
     - Joining needs ``XOR_SHARE`` above zero. Writing zero ends the rebuild in flight through the drain and ends the waiting sectors ``UNCORRECTABLE``. A granted member never waits on a debt.
     - ``top.xor_share_zero`` (zero written in mid-rebuild with traffic on the member dies)
   * - 6
     - At the 4 B/cycle PHY peak, three channels filling shared slots in the accumulator's bank plus the XOR fill's extra read need 1.25 bank accesses a cycle, and the fill FIFOs overflow.
     - minor
     - The first fix kept shared slots of the accumulator's bank from other channels, which the allocator's in-order free list and its holds that must be granted do not allow. The allocator stays bank-blind, and ``ilc_xor`` leases the bank instead: while a rebuild is in flight, another channel's data-out into that bank waits for a lease, and the accumulator and leases are never out at once, first asked first served.
     - ``top.xor_lease_peak`` (4 B/cycle peak, other channels holding shared slots in the accumulator's bank during rebuilds, fill queue depth checked, data against the model), ``top.xor_peak``, the testbench's bank-exclusivity check in every top-level test, ``unit.xor.lease*``, ``unit.seq.lease*``
   * - 7
     - Found while the lease was designed. A job data-out on channel c stops between sectors for a lease that waits for the accumulator, which was granted to a member on channel c, and that member waits for channel c's bus, which the job holds. Channel c and the rebuild hang.
     - serious
     - A member asks for the accumulator only while its channel runs no data-out program, and from its ask to its last beat no other data-out program starts on the channel, so a granted member never waits for its own bus behind a job that waits for a lease.
     - ``top.xor_member_prio`` (member order and the job and lease waits against their bounds), ``unit.seq.lease_xor``, ``unit.seq.lease_rr``
