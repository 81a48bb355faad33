Error monitor
=============

``stm_errmon`` collects the SECDED events of every memory, holds the
quarantine state of every queue, checks the conservation sums, runs the
stuck-queue watchdog and drives the flush of one queue. The memories and both
pipelines stay in ``stm_bufmgr``. The error monitor reaches them through a few
hooks: the quarantine vector that stage M reads, a flush operation in the
dequeue slot, the read port of link copy 1 and the second push port of the
free list. It blocks flushed and quarantined queues in the scheduler.

======================== =========================================================
Module                   Contents
======================== =========================================================
``stm_errmon``           ECC counters and last addresses, the quarantine vector
                         and its log, the audit, the stuck log, the flush
                         start check
``stm_errmon_watchdog``  Backlog flags, time stamps and the sweep
``stm_errmon_flush``     Flush states, the walk of the queue and the held count
``stm_errmon_block``     Blocks, unpicks and releases of queues in the scheduler
======================== =========================================================

Memory errors
-------------

Each decoder reports a registered event (single, double, address) in the cycle
after it corrects or rejects a word. The error monitor registers the events
once more and then counts them, so no adder sits behind a decoder. The
counters and the last address of each memory therefore trail the read by two
cycles. ``CNT_ECC_SINGLE`` and ``CNT_ECC_DOUBLE`` add up to four events per
cycle.

A double-bit error in a descriptor word is found at R1 of the dequeue. The
entry is still pushed onto the free list as usual, but R2 sends the pick
result and the dequeue outputs as empty, so the pacer gives the credit back and
nothing reaches the egress. The descriptor counts in ``CNT_ECC_DROPPED``
instead of ``CNT_DEQUEUED``. The scheduler sees an empty result, which charges
nothing and leaves its backlog as the pick lowered it, and that is right
because the descriptor did leave the queue. The result also carries a dropped
flag (``o_result_dropped``) that only the error monitor reads, so it can tell
such a result from one that a flush emptied.

A double-bit error in a next pointer is found at R1 of the dequeue that chased
it. R2 then does not write the lane head, and R1 reports the queue. The
quarantine bit is set two cycles later. The buffer manager looks the bit up
in the flip-flop vector at stage C for both pipelines and registers it, and
while an operation waits it also takes a quarantine that is being set in that
cycle, so stage M reads a register. A pick of a quarantined queue finds
nothing, and an arrival is dropped as ``QUARANTINE``, after the ``ERROR``
check. The next dequeue of the broken lane is at least four dequeues behind
the one that failed, so it is at C no earlier than the cycle in which the bit
is set and always finds it. Dequeues of the other lanes in those cycles still go out,
so up to three more descriptors of the queue can leave after the failed one.
The queue's remaining elements keep their place in its counts.

The flush's own link reads go through a second decoder in the store, whose
events appear as link copy 1.

Scrubber
~~~~~~~~

``stm_bufmgr_scrub`` sits in the store beside the descriptor memory. It reads
one entry in a cycle in which the dequeue neither reads the descriptor memory
nor holds a stalled word on its read port, and it leaves the next cycle free,
so a pass takes at least two cycles per entry. It reads the entries below the
free list's counter, which are every entry handed out at least once, because
the buffer manager keeps no map of the entries in use. The shared decoder
checks the word a cycle later, when R1 holds no descriptor, and the event goes
out on the descriptor memory's event port.

A corrected word is written back in the first cycle without an admission's
write. The write-back is dropped if an admission writes the entry in the cycle
of the scrub read or any cycle until the write-back.

The dequeue's corrections go the same way. The scrubber keeps up to four
write-backs, each with its entry, its corrected word and whether the scrubber
or the dequeue found it, and writes the lowest waiting one first. Only the
scrubber's own write-backs count in ``CNT_SCRUB_FIXED``. The scrubber reads
nothing while a write-back waits, nor while R1 holds a descriptor, because a
correction reported in that cycle could meet a scrub read of the same word
before its write-back. The decoder's flag comes too late in the cycle to gate
the read enable. A dequeue that corrects a word whose write-back
already waits reports no event, because the scrubber has counted that error.
A write-back of an entry that the dequeue reads in the cycle, or holds in R1
for its report, waits until the report has passed, because the RAM returns the
old word when a read meets a write, and the report must still find the entry
waiting.
A dequeue's correction that finds all four places taken is not written back
and is counted again by a later pass.

An uncorrectable word goes only to ``ECC_ADDR_DESC``, with no count and no
interrupt, because the scrubber finds it again in every pass while it stays,
and the dequeue counts it and drops the descriptor when it reads it.

``stm_bufmgr_scrub_link`` scrubs both link copies. A link word is written only
when its element gets a successor, so an entry handed out can hold a link word
that was never written, and its power-up contents would read as errors. The
link scrubber therefore keeps a map with one bit per entry (4,096 words of
16 bits in ``stm_ram_queued``, cleared by its sweep after reset) that is set
when the entry's link is first written and never cleared. A link write reads
the map word in its own cycle and writes it with the bit a cycle later, and
the map forwards that write to a read of the same word in the next cycle. The
map's hold level and its sweep are part of the store's link ready, so a link
write waits rather than find the map full. The sweep of 4,096 words takes about
as long as the buffer manager's own, and a link write that comes earlier
waits for it.

The scrubber walks the entries below the free list's counter. For each group
of 16 it reads the map word in a cycle without a link write, and for each
entry whose bit is set it reads copy 0 and then copy 1, each in a cycle in
which that copy's datapath reader (the dequeue for copy 0, the flush for copy
1) neither reads nor holds a word on the read port. Entries whose bit is clear
take one cycle each. A bit set after the map word was read is seen on the next
pass. The copy's own decoder checks the word a cycle later. A single-bit error
is reported through the copy's event port (``CNT_ECC_LINK_SINGLE``, last
address and interrupt) and written back to that copy in the first cycle
without a link write or a write-back of the descriptor scrubber. The
write-back is dropped if the datapath writes the entry's link in the cycle of
the read or any cycle until the write-back. A double-bit error goes only to
``ECC_ADDR_LINK0`` or ``ECC_ADDR_LINK1``, as for the descriptor memory.

Conservation audit
------------------

The audit adds its terms from registered counts of the buffer manager and the
flush, and compares in the next cycle:

* free + queued + in flight + held by the flush = ``DESCRIPTORS``
* accepted = dequeued + ECC-dropped + flushed + queued + in flight + held by
  the flush

Every term changes at the same clock edge as its partner. The dequeue and the
ECC drop are counted at R1 together with the free-list push, the queued count
moves at M together with the in-flight entry, and the flush's held count rises
in the cycle its state leaves the queued count (the snapshot's length is added
combinationally until the held register has it). The audit counts admissions
itself from the notices, which leave M at the same edge as the queued count,
and adds the notice of the current cycle, so the sum does not depend on when
``CNT_ACCEPTED`` is updated. A bit of ``AUDIT_STATUS`` sets on the first
mismatch and stays until reset, and its first setting raises
``IRQ_STATUS.AUDIT``.

Stuck-queue watchdog
--------------------

The watchdog keeps a backlog flag per queue in flip-flops. A notice sets it and
a dequeue that takes a queue's last element clears it, and in one cycle the
notice wins, because the buffer manager orders the dequeue first. Two RAMs of
``QUEUES`` words hold the time of the last start of backlog (a notice to a
queue without backlog) and of the last dequeue. Each has exactly one writer.
A write that the RAM refuses waits in a four-entry spill FIFO, and the sweep
reads nothing while a spill FIFO holds an entry, so no read can miss a write.

The sweep reads both stamps and a flag RAM at one queue per cycle. A cycle
later it takes the later stamp as the start of the wait, and in the next cycle
it flags the queue if the queue has backlog, is not quarantined, has waited at
least ``WATCHDOG_INTERVAL`` cycles and was not flagged for this start already.
The flag RAM holds the start of the last flag, so a queue is flagged again only
after a new dequeue or a new backlog start. An event of the visited queue
between the read and the decision cancels the decision, because the words read
do not hold it. Time stamps are ``TIME_W`` = 48 bits, so they never wrap in
practice.

The age test is made a cycle ahead. A register holds the latest start that
has waited the interval in the next cycle, and each stamp read (or the start
held in a stalled second stage) is compared with it into a register, so the
decision reads a flag. The interval therefore takes effect two cycles after
its register changes. The sweep pauses whenever the flag RAM refuses writes,
whether or not the queue at the decision is flagged, so that the age test does
not reach the read enables of the RAMs.

A queue is flagged at the first visit after its wait reaches the interval, so
at most ``QUEUES`` cycles plus the two-cycle pipeline and any pause for a spill
FIFO later. The sweep starts after an initialization pass that writes every
word of the five RAMs (stamps, flags and the map), in parallel with the sweep of the buffer manager.

A flush clears the backlog flag of its queue when it takes the queue's state,
and the queue is not flagged while the flush runs. The decision also skips a
queue that a shaper holds back. The scheduler gives one bit per queue
(``o_queue_held``), per group (``o_group_held``) and per port
(``o_port_held``), each set while that node's own shaper holds it back, and
the port of every group (``o_group_port``). A port also counts while it takes
part in a layout switch, which is while the scheduler's ``o_switch_ports``
marks it and the pacer reports the switch busy.

To find a queue's group, the watchdog keeps its own copy of the scheduler's
queue-to-group map, built the same way. A RAM of ``QUEUES`` words written by
every notice holds the group the notice carries, a second one written by
every group change that the scheduler takes holds the new group, and a
flip-flop per queue tells which of the two is newer. Each RAM has a spill
FIFO like the stamp RAMs. The sweep reads both RAMs with the stamps, takes a
map write of the read's cycle or the next one in place of the word read, and
looks up the group's port a cycle before the decision. The held bits are
sampled in the decision's cycle.

Queue flush
-----------

A write of ``FLUSH`` with bit 31 is checked in the register block against the
running flush, the quarantine vector and ``QUEUES``, and refused with SLVERR if
any applies. Otherwise the flush starts:

1. The flush becomes active. From the next cycle, stage M drops every arrival
   to the queue as ``FLUSH``, after the ``QUARANTINE`` check.
2. A flush operation enters the dequeue slot at stage A, after a pending
   ``QUEUE`` write and before the picks, and reaches M like a pick. At M it
   takes the queue's state as the dequeue would see it (the dequeue count, the
   length and the head entry of each lane), writes the dequeue count equal to
   the enqueue count with every lane unlinked, and takes the length out of the
   queued count, the group occupancy and the shared occupancy. Picks that
   reach M later find the queue empty.
3. The walk frees the elements in order, one per advancing cycle of the
   buffer manager. Element ``k`` comes from the current entry of its lane. If
   element ``k + 4`` exists, its link is read from link copy 1 in the same
   cycle, corrected a cycle later and becomes the lane's current entry. The
   entry is pushed through the free list's second port in that second cycle.
4. When the last element is freed and the scheduler has the queue back (see
   Hooks of the scheduler), ``FLUSH`` reads idle, ``FLUSH_COUNT`` holds the
   count and ``IRQ_STATUS.FLUSH_DONE`` is set.

Dequeues of the queue that passed M before the flush write their lane head at
R2 up to two advancing cycles later. The snapshot takes a head write of its own
cycle, and the walk takes any later head write of the queue, so a lane starts
from the right entry. The first use of such a lane is at element 2 or 3 of the
walk, after the write.

A double-bit error in a link that the walk reads quarantines the queue and
marks the lane broken, and the elements behind it in that lane are not freed.
A quarantine from the dequeue pipeline during the flush marks every lane
broken, because a head taken by the snapshot may be an entry that was never
relinked. After the walk, a restore operation goes through the dequeue slot
and gives the elements that stayed back to the queue's length and group
occupancy, so they stay counted as queued, as for any quarantined queue.

The flush takes one dequeue slot at its start (and one more for a restore), so
other queues keep their rate. The test ``flush_rate`` measured a flush of
1,999 descriptors ending 16 cycles beyond its length, with the other queues at
full rate.

Hooks of the scheduler
~~~~~~~~~~~~~~~~~~~~~~

``stm_errmon_block`` drives the scheduler's block, release and unpick inputs.
The scheduler lowers a queue's backlog at each pick and does not raise it for
an empty result, so the error monitor must send one unpick for every flushed
descriptor that no pick took. It finds that number by counting the queue's
empty results.

1. At the flush start the queue is blocked. The scheduler makes no pick of it
   from the cycle after the block.
2. Three cycles after the block, when no pick of the queue can still leave the
   scheduler, the number of picks still without a result (all queues) is
   taken. Results come back in pick order, so once that many
   results have come, every pick of the queue made before the block has its
   result.
3. Every empty result of the queue from the start to that point took a
   descriptor that the flush freed, unless it carries the dropped flag. With
   ``F`` descriptors freed and ``E`` such empty results, ``F - E`` unpicks are
   sent, at most one per cycle and only while the scheduler takes notices,
   because unpicks share its count queues' hold. While results are still due,
   each of them is counted as a possible empty one, so the unpicks follow the
   walk closely.
4. After the walk and the last unpick, the queue is released. ``FLUSH`` reads
   busy and ``FLUSH_DONE`` waits until the release is sent, so a new flush never
   meets a release still waiting.

A new quarantine blocks its queue for good. A quarantine of the queue being
flushed sends no block of its own, and the flush then ends without a release
and without further unpicks. Quarantines wait for the block port in a FIFO of
16, which the assertion ``quarantine_wait_room`` checks.

The scheduler takes blocks and releases into a queue of four and has no ready
for them. A block or release is therefore sent only while the scheduler's
``o_walk_busy`` is low, and not in the two cycles after another one, before
that level can show it. So the scheduler holds at most one, and a block never
waits behind a release of the same queue. A walk delays a block for as long
as it runs, and the queue is picked until then. Such picks come back empty and
are counted like any other.

The test ``flush_block`` measured no pick of the flushed queue from eight
cycles after the start, a flush of 1,000 descriptors ending 16 cycles beyond
its length, and no empty pick of the queue after the flush.

Assertions
----------

=============================== ============================================================
Assertion                       Checks
=============================== ============================================================
``log_counts_bounded``          Neither log holds more than 16 entries
``audit_sticky``                An audit bit never clears before reset
``quarantine_sticky``           A quarantine never clears before reset
``spill_no_overflow``           An event finds room in its spill FIFO
``flag_after_interval``         A flagged queue has waited at least the interval
``no_flag_before_init``         No flag before the initialization pass ends
``no_quarantined_flag``         A quarantined queue is never flagged
``start_only_when_idle``        A flush starts only when none runs
``state_only_when_waiting``     The buffer manager takes a flush's state once
``restore_only_when_asked``     A restore is taken only when the flush asked for it
``no_walk_past_length``         The walk never issues beyond the length it took
``free_was_held``               Every entry the flush frees was held by it
``walk_before_release``         A flush's walk ends before the queue's release
``no_pick_after_settle``        No pick of a flushed queue once the count of
                                picks without a result is taken
``empties_within_freed``        A flush's empty results never exceed what it freed
``quarantine_wait_room``        A new quarantine finds room among the waiting blocks
``map_never_refuses`` (buffer   The link scrubber's map takes every set
manager)
``conservation`` (buffer        Free, queued, in-flight and flush-held entries add up
manager)                        to ``DESCRIPTORS`` in every cycle
``one_flush_start`` (buffer     A flush start never meets a pending one
manager input)
=============================== ============================================================

Soft reset
----------

The restart input releases every quarantine, clears the audit bits, ends a
running flush without ``FLUSH_DONE`` and gives the entries it held back to
the refilled pool. The scheduler hooks restart as well, because the
scheduler forgets its blocks, so a flush's pending unpicks and release are
dropped with it. The watchdog reruns its sweep. The event counters, the
logs and ``FLUSH_COUNT`` are kept. The audit rests while the sweep runs and
takes the count of discarded descriptors as an offset of its second sum, so
the kept counters still balance.

Not built in this release
-------------------------

The reorder buffer's events enter the error monitor once ordered release
reports them, and its input is tied to 0 in ``stm_top`` until then.
