Buffer manager
==============

``stm_bufmgr`` admits descriptors, keeps them in per-queue linked lists and
hands them out again in pick order. It runs two pipelines side by side, one for
enqueues and one for picks. They share a stall and meet at one stage, M, which
is the only place where the counts of a queue are compared and written.

Each queue list is striped over four lanes. Element ``n`` of a queue lives in
lane ``n mod 4``, and each lane is an ordinary singly linked list through the
link memory. The enqueue count ``E`` and dequeue count ``D`` of the queue select
the lane, and ``E - D`` is its length. Because consecutive elements sit in
different lanes, a lane is touched at most once every four dequeues, which
leaves four cycles for the link read, the SECDED correction and the write of
the new lane head. One queue can therefore be dequeued every cycle.

The unit is split into four modules along its stages.

======================= ==========================================================
Module                  Contents
======================= ==========================================================
``stm_bufmgr``          Initialization sweep, stage registers, the queue and group
                        memories, the stall
``stm_bufmgr_input``    Enqueue and pick buffers, the pending table request, the
                        notice flow control and the selection at stage A
``stm_bufmgr_meet``     Stage M: write forwarding, the dequeue decision,
                        admission, table access, the shared occupancy, notices,
                        regroup events and the counters
``stm_bufmgr_store``    Free list, descriptor and link memories with SECDED,
                        stages R1 and R2, the dequeue outputs and ECC events
======================= ==========================================================

Pipeline
--------

Both pipelines advance together. Without a stall an enqueue that transfers in
cycle ``t`` is at M in cycle ``t + 4`` and its notice or drop event appears in
cycle ``t + 5``. A pick in cycle ``t`` gives its result and dequeue outputs in
cycle ``t + 7``. A table request is answered in cycle ``t + 5``.

===== ========================================== ==========================================
Stage Enqueue pipeline                           Dequeue pipeline
===== ========================================== ==========================================
A     Take a table request, else the enqueue     Take the old-group side of a ``QUEUE``
      buffer head. Read the queue configuration. write, else the head of the pick buffer.
                                                 Read the dequeue copy of the queue
                                                 configuration.
B     Read tails, enqueue count and lane starts, Read dequeue count and head sources, the
      dequeue count, drop counter, group words   enqueue count and lane starts, four lane
                                                 heads, group dequeue count
C     Register the words read                    Register the words read
M     Forward recent writes. Admit or drop, pop  Forward recent writes. Select the lane
      a free entry, write descriptor, link,      head, write the dequeue count, read the
      counts and group count, or run the table   descriptor and, if the lane holds another
      access                                     element, its link
R1    (none)                                     Correct both words, push the entry onto the
                                                 free list, report ECC events
R2    (none)                                     Write the new lane head, send the result
                                                 and the dequeue outputs
===== ========================================== ==========================================

An enqueue enters through a two-entry buffer, and ``o_enq_ready`` is high while
that buffer has room and the initialization sweep has ended. Picks enter a
buffer of 16. ``o_pick_ready`` falls when it holds 8, so the 8 picks that the
scheduler may still send after it falls always fit.

Memories
--------

Every memory is an ``stm_ram_1r1w``. A word that both pipelines read is kept in
two copies with the same writer, because each copy has one read port. A
pipeline reads its words only in a cycle in which it advances. A stalled stage
keeps the word it read, because the read data of the wrapper holds until the
next read, and a read repeated in every stalled cycle could keep a buffered
write away from its bank for as long as the stall lasts.

======================== =============================== ===================== ==============
Memory                   Entries x bits                  Read by               Written at
======================== =============================== ===================== ==============
Descriptor               ``DESCRIPTORS`` x 72 (SECDED)   dequeue, M; scrubber  enqueue, M; scrubber
Link, copy 0             ``DESCRIPTORS`` x 22 (SECDED)   dequeue, M            enqueue, M
Link, copy 1             ``DESCRIPTORS`` x 22 (SECDED)   flush                 enqueue, M
Free list, two banks     2 x ``DESCRIPTORS``/2 x 16      prefetch              dequeue, R1
Queue configuration, x2  ``QUEUES`` x 43                 A of each pipeline    table write, M
Lane tails               ``QUEUES`` x 64                 enqueue               enqueue, M
Enqueue count and starts ``QUEUES`` x 81, two copies     B of each pipeline    enqueue, M
Dequeue count and source ``QUEUES`` x 21, two copies     B of each pipeline    dequeue, M
Lane heads               4 x ``QUEUES`` x 16             dequeue               dequeue, R2
Queue drop counters      ``QUEUES`` x 32                 enqueue               enqueue, M
Group maximum and count  ``GROUPS`` x 34                 enqueue               enqueue, M
Group dequeue count      ``GROUPS`` x 17, two copies     B of each pipeline    dequeue, M
======================== =============================== ===================== ==============

Each per-queue and per-group field has exactly one writer. The enqueue side
writes the enqueue count, tails, lane starts and the group's enqueue count. The
dequeue side writes the dequeue count, the head sources, the lane heads and the
group's dequeue count. A group's occupancy is the difference of its two counts,
so an enqueue and a dequeue in the same group never share a read-modify-write.

Lists and the free list
-----------------------

An enqueue of element ``n`` links it behind the tail of its lane when element
``n - 4`` is still queued. Otherwise the lane is empty and the new entry is
written as the lane start, a field of the enqueue side. The dequeue side keeps
one source bit per lane. When element ``n`` is dequeued and element ``n + 4``
is already queued, the link of ``n`` is read, corrected and written to the lane
head, and the source bit is set. Otherwise the bit is cleared, and the next
dequeue of that lane takes the lane start. The lane heads therefore need no
initialization.

The free list is a FIFO of entry numbers in two banks, so it takes two pushes
per cycle. The dequeue uses the first push port and the second is reserved for
the flush. After reset a counter hands out the never-used entries first, so
the list needs no sweep. A four-entry prefetch buffer holds the next recycled
entries, so a pop costs no read latency. ``FREE_COUNT`` counts the entries in
the counter range, the banks and the prefetch buffer. A dequeued entry is
counted again in the cycle after R1.

Admission
---------

An enqueue is checked at M in the order of the admission table of the interface
specification, with the queue length ``E - D`` and the group occupancy of the
previous cycle. A descriptor whose queue id is at or beyond ``QUEUES`` is an
``ERROR`` drop and is counted only in the global counter. The shared occupancy
is a register that tracks the sum over all queues of the length above the
reserved share. It is updated by every admission and dequeue and by a ``QUEUE``
write that changes the reserved share of a queue that holds descriptors.

Two changes of the shared occupancy come at the end of long paths at M, so
they are registered and added one cycle later:

* A dequeue takes one element out of the shared pool when its queue was longer
  than the reserved share. In the next cycle the admission compares
  ``SHARED_MAX`` with the register less this pending element (``>`` in place
  of ``>=``).
* A ``QUEUE`` write moves the occupancy by the change of the queue's length
  above its reserved share. The unit stalls for one cycle after such a write,
  so no admission runs before the change is added.

An admission therefore still sees every dequeue and table write of an earlier
cycle. All of these changes are computed from the queue length before the
dequeue of the same cycle. When the dequeue is of the same queue as the
enqueue, its pending element also takes back what the enqueue counted from the
longer length, so the sum stays exact.

When the pool holds free entries that are still on their way into the prefetch
buffer, an admission waits at M for up to three cycles instead of dropping.

Notice flow control
-------------------

The scheduler drives ``i_notice_ready`` from a register and takes up to
``NOTICE_SKID`` (8) notices after it falls. The unit registers the ready, and
while the registered ready is low, stage A takes no enqueue, so the enqueue
buffer fills and ``o_enq_ready`` falls. Table requests and picks go on. At most
five notices follow a fall of the ready, which is within the skid:

* the notice already on the port in the cycle the ready falls,
* the enqueues in B, C and M in that cycle, and
* the enqueue that A takes in that cycle, before the registered ready falls.

A stall moves none of these, so the count holds with stalls too. The
assertion ``notices_within_skid`` counts the notices sent while the ready is
low.

Group change of a queue
-----------------------

A ``QUEUE`` write may change the group of a queue that holds descriptors. The
queue's length moves from the old group's occupancy to the new group's at M,
in the same cycle as the write of the configuration, so the admission of both
groups stays exact. The move needs a write of each group, and each group
count has one writer per side. The write therefore takes both slots at A. The
enqueue slot reads the words of the new group and adds the length to its
enqueue count. The dequeue slot carries the old group, dequeues nothing and
adds the length to the old group's dequeue count. The length is ``E - D`` at
M, because no dequeue meets the write.

Operations of the same queue that enter A while the write is in B, C or M
would read the old group, so A holds back an enqueue or a pick of that queue
for three advancing cycles after it takes the write. Other queues are not
held. Older operations of the queue reach M first and count in the old group.

The scheduler must move the queue between its groups' lists. The unit sends
``o_regroup_valid`` with the queue and the new group in the cycle after M and
holds it until ``i_regroup_ready``. The whole unit stalls while the event waits,
so every notice of the queue sent before the event names the old group and
every later one the new group. The table write is acknowledged in the cycle
after the event is taken. The scheduler must raise ``i_regroup_ready`` without
waiting for a result, a notice or a table response of this unit, because none
of them moves while the event waits.

The scheduler holds a group change for the whole of a walk, which can outlast
the table access time-out. A write that changes the group while
``i_walk_running`` is high is therefore refused at M with ``ERROR``, and
nothing of it is written. A write that keeps the group is taken as usual.
Because walks and layout switches start only from table commands, which come
one at a time, no walk starts between the check at M and the take of the
event. The assertion ``regroup_taken_in_time`` checks that the event is taken
within 32 cycles.

Hazards
-------

Back-to-back operations on one queue
   The per-queue and per-group words are read two cycles before M, and the
   configuration three. Each memory has a small history of the writes of the
   last two (configuration three) advancing cycles, and M replaces a word read
   from the memory with the newest matching write. The history only moves when
   the pipeline advances, and no memory is written while it is stalled, so a
   stall changes nothing that the history has to cover.

Enqueue and dequeue of one queue in one cycle
   At M the dequeue is ordered first. It sees ``E`` without the new element,
   and the enqueue decides between linking and starting its lane with ``D``
   after the dequeue. The admission thresholds use ``D`` of the previous cycle,
   which the interface specification allows.

Enqueue into an empty lane racing the dequeue of its last element
   The dequeue of element ``n - 4`` finds ``E = n``, so it reads no link and
   clears the source bit. The enqueue of ``n`` sees ``D = n - 3`` and writes
   its entry as the lane start. No link is written to the entry that is being
   freed.

Link chase
   A link read at M is corrected at R1 and written to the lane head at R2.
   The next dequeue of that lane is at least four cycles behind and reads the
   head at B, so the history of the lane-head memory covers the write.

Refused writes
   Every writer of the unit takes a refused write as backpressure, and none
   queues a write of its own. When a memory that M or R2 must write, or the
   free list that R1 pushes to, holds its ready low, the whole unit stalls for
   that cycle and writes nothing. The stall stops stage A, so the enqueue
   buffer fills and ``o_enq_ready`` falls, and the pick buffer fills and
   ``o_pick_ready`` falls with room left for the scheduler's skid. The
   initialization sweep advances only in a cycle in which every memory it
   writes is ready. No write is lost or reordered, because a stalled stage
   keeps its operation and writes it once the memory takes it.

Tables
------

A table request takes the enqueue slot at stage A for one cycle, so an access
costs the enqueue side one cycle. A ``QUEUE`` write also takes the dequeue slot
for one cycle, holds back its own queue for three cycles, stalls both pipelines
for the cycle after it reaches M, and while a changed group's event waits.
The unit owns ``QUEUE``, ``QUEUE_STAT``, ``QUEUE_DROP`` and ``GROUP_ADM`` with
the fields of the interface specification. An index beyond the table ends
with an error. A ``QUEUE`` write whose group is at or beyond ``GROUPS`` is
refused, as is any write to ``QUEUE_STAT``. A ``GROUP_ADM`` write sets only the
maximum. Requests are taken only after the initialization sweep.

After ``i_rst_n`` the sweep writes one queue (and one group, while the index is
below ``GROUPS``) per cycle, ``QUEUES`` cycles in all when no write is refused,
and then raises ``o_init_done``.

Assertions
----------

================================== ========================================================
Assertion                          Checks
================================== ========================================================
``conservation``                   Free, queued and in-flight entries add up to
                                   ``DESCRIPTORS`` in every cycle
``linked_lane_not_empty``          A lane whose head comes from a link holds an element
``counts_agree``                   Both pipelines see the same counts of a queue they meet on
``no_pick_of_new_entry``           A dequeued entry is never the entry handed out in the
                                   same cycle
``enq_group_stable``,              The group used for the group reads is still the queue's
``deq_group_stable``               group at M
``queue_write_paired``             A ``QUEUE`` write meets its own old-group operation and
                                   reads the words of its new group
``regroup_in_order``               No notice is sent while a regroup event waits
``regroup_held_until_taken``       A regroup event stays valid and stable until taken
``regroup_taken_in_time``          A regroup event is taken within 32 cycles
``notices_within_skid``            At most ``NOTICE_SKID`` notices follow a fall of
                                   ``i_notice_ready``
``fence_over_before_next_write``   A ``QUEUE`` write never finds the hold of an earlier one
``enq_held_until_taken``           An enqueue stays valid and stable until it transfers
``pick_within_skid``               No pick arrives while the pick buffer is full
``one_table_request``              No table request arrives while one is pending
``outputs_paired``                 Result and dequeue outputs are sent together
``head_write_ready``               No lane head is written into a refusing memory
``push_ready_when_taken``          A dequeued entry is pushed only when the free list is
                                   ready
``free_count_matches``             The free count equals counter range, banks, prefetch
                                   buffer and reads in flight
``pop_needs_entry``                The free list is never popped without an entry
``reserved_agree``                 Both copies of the configuration give the same reserved
                                   share for a queue that the pipelines meet on
``shared_holds_pending``           A dequeue's shared element that waits to be taken off is
                                   still counted in the shared occupancy
``reserve_change_waits``           Nothing advances in the cycle in which a reserve
                                   write's change is added
================================== ========================================================

ECC counts
----------

The ECC event counters of ``o_cnt`` are updated one cycle after the ECC
outputs, to keep their adders off the decoder's path. For the same reason the
accepted and drop counters are updated one cycle after M. The ECC counters
count the descriptor memory and link copy 0 only, and the register block shows
the error monitor's counts instead. The dequeued and ECC drop counts change in
the cycle that frees their entry, because the audit adds them to the entries
in flight. Each keeps its next value in a second register, so the decoder's
flag only selects it.

The descriptor scrubber fills its free write-back entry with the corrected word
in every cycle and lets only the entry's valid bit wait for the decoder's flag.
The link scrubber sets an entry's bit in its linked map a cycle after the link
write: it reads the map word in the cycle after the write and writes it back a
cycle later, so the admission decision does not reach the map's address.

Errors and flush
----------------

The error monitor (see its own page) adds four things to the unit. Stage M
reads the quarantine vector for both pipelines. R1 drops a descriptor whose
word has a double-bit error and reports a failed next pointer, and R2 then
writes no lane head. The dequeue slot at A takes a flush operation, after a
pending ``QUEUE`` write and before the picks, which at M takes the queue's
state and empties it, and later a restore operation for the entries a flush
could not free. The flush reads link copy 1 and pushes through the free
list's second port. ``CNT_DEQUEUED`` and ``CNT_ECC_DROPPED`` are counted at
R1, with the free-list push.

Soft reset
----------

The restart input clears the stage registers, the input buffers, the read
stages and the occupancy counts, and refills the free list. Then the sweep
runs again without writing the queue configuration or the drop counters. Each
group's word holds its limit and its count together, so the sweep reads the
word and writes it back one step later with the count set to 0. The event
counters keep counting. ``o_quiet`` is high while the input buffer and the
enqueue stages hold no operation, and the restart waits for it, so every
descriptor taken from the order unit has been admitted or dropped.
