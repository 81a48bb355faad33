Calendar wheel
==============

``stm_wheel`` keeps every parked node in exactly one list. The lists are the
1,024 fine slots, the 1,024 coarse slots and one staging list, 2,049 in all.
Each list is split into two lanes, and a park goes to the lane named by the
list's lane bit, which flips on every park. Every entry carries the park time
(``i_now`` when the park was accepted) as a sequence number. The drain takes
the older of the two lane heads, so nodes leave a slot in park order, and
because each lane is chased on its own, a slot drains at one node per cycle
although a link read takes a cycle.

The slot being drained and the list being cascaded are held open in two
cursors (``stm_wheel_cursor``). A cursor keeps the head, the prefetched
successor of the head and the tail of each lane in flip-flops. When both lanes
need a successor read, the lane that pops next is read first. Parks into an
open list and unlinks from it update the cursor, and the RAM word of an open
list is not used until the list is closed empty.

Parameters
----------

================= ======= ==============================================
Parameter         Default Meaning
================= ======= ==============================================
``NODES``         4,096   Nodes served (256 and 16 at the other levels)
``FINE_SLOTS``    1,024   Fine slots, a power of two
``COARSE_SLOTS``  1,024   Coarse slots, a power of two
``FINE_CYCLES``   64      Cycles per fine slot, a power of two
``COARSE_CYCLES`` 65,536  Cycles per coarse slot
================= ======= ==============================================

``COARSE_CYCLES`` must equal ``FINE_SLOTS`` times ``FINE_CYCLES``. The
elaboration fails otherwise.

Memories
--------

All arrays sit behind ``stm_ram_queued``, which wraps ``stm_ram_1r1w`` with an
eight-entry write queue. A write that the RAM refuses waits in the queue. The
wheel sets ``READ_FORWARD``, so a read also searches the write of its own
cycle and returns every write made up to and including the cycle it was
issued. When any queue holds four entries (``o_hold``), no new operation is
issued. At most three operations are then in flight in stages B1 to C, each
writing one word per RAM, so a queue never holds more than seven entries and
a write is never refused by the wrapper. Assertions check both bounds.

============= ================ =============================================
Array         Entries x bits   Contents
============= ================ =============================================
List words    2,049 x 132      Head entry and tail node of both lanes
Next links    3 x N x 54       Next node with its sequence and fine slot
Previous      N x 12           Previous node
Node info     N x 13           List and lane of the node
Parked bits   N flip-flops     The wheel holds the node
List bits     3 x 4,096 flops  Lane 0 listed, lane 1 listed, lane toggle
============= ================ =============================================

N is ``NODES`` and the widths are given for 4,096 nodes. An entry is the node,
its 32-bit sequence number and the fine slot of its due time. The next links
are kept in three copies with the same writes, one for the operation pipeline
and one for each cursor's chase. After reset each wrapper clears its RAM, one
word per cycle, and ``o_init_done`` rises one cycle after the longest sweep
ends (``NODES`` or 2,049 cycles, whichever is larger). Both readies are low
until then.

Pipeline
--------

Parks and unlinks enter a four-entry operation queue, and both readies are
high while it has room for two. Moves from the cascade cursor take priority
over the queue at issue, except while the queue holds a park due at or before
the drain slot. Such a park goes to the drain slot, which a move never
targets, so the order within a slot is kept.

===== ==================================================================
Stage Work
===== ==================================================================
A     Issue one operation. An unlink reads its node's list and lane.
B1    Choose the target list of a park or move.
B2    Read the target's list word, and the node's next and previous links.
C     Link or unlink, write the RAMs or the open cursor, and report.
===== ==================================================================

A park is filed by its due slot ``d`` (the due time divided by 64) against
the drain slot ``D``:

* ``d`` at or before ``D``: the open drain slot, so the node is returned as
  soon as the drain reaches it.
* ``d`` in the coarse span of ``D``: fine slot ``d``. While the staging list
  of this span is still being cascaded, a node for the second half of the span
  goes to the staging list instead.
* ``d`` in the next span, once the drain is in the second half of the current
  span and the next span's coarse slot has been cascaded: fine slot ``d`` for
  the first half of that span, the staging list for the second half.
* Later: coarse slot ``(d / 1,024) mod 1,024``.

An unlink is resolved in stage C. It finds the node if its parked bit is
still set and the node is not being taken at the return port in that cycle.
A found node is then removed from its cursor, its closed list, the return
register or the move register, wherever it is.

Cascade
-------

A coarse slot moves into the fine wheel in two halves, so that a moved node
always lands in a fine slot that no earlier span still uses. When the drain
enters the second half of span ``C`` it opens coarse slot ``C + 1`` in the
cascade cursor. Each node is popped and parked again: into its fine slot if
its due time lies in the first half of span ``C + 1``, into the staging list
otherwise. When the drain enters span ``C + 1`` it opens the staging list and
moves every node into its fine slot. Each half has 32,768 cycles for at most
``NODES`` moves, which take about one cycle each. The drain does not leave the
last slot of a half before that half's cascade has finished. The moved nodes
reach their slots before any later park does, so the park order within a slot
holds for moved nodes too.

Slot upkeep
-----------

The drain slot advances when it is empty and the time has reached the next
slot. The advance is requested in the last cycle of the drain slot, so that
stages B1 to C empty while the next slot starts. Upkeep stops the issue of new
operations until those stages are empty, then reads the list word of the next
slot and loads it into the drain cursor one cycle later. Issue resumes in the
cycle the list word is read, so an advance costs at most three cycles of park
and unlink throughput. Opening and closing the cascade cursor works in the
same way, and an advance that is due when upkeep acts goes first. If a slot
still holds nodes when the next slot comes due, the drain stays on it, and
later slots wait their turn. When the drain is more than one slot behind,
issue stays stopped between advances.

A park whose due slot had not ended when it was accepted must be filed while
the drain is still on that slot. The drain therefore does not leave slot ``D``
while such a park due in ``D`` waits in the operation queue or is being
accepted. Otherwise the park would be filed into the next slot behind nodes
parked earlier and leave after them. Each queue entry keeps a bit that tells
whether its due slot had ended at the park, because a park that was already
due has no slot order to keep and must not hold the drain. Opening and closing
the cascade also wait while a park due at or before the drain slot is
queued.

Return times
------------

A node is never returned before the start of the fine slot of its due time.
Once the drain has entered a slot it returns one node per cycle while
``i_return_ready`` is high. The first node of a slot waits for the advance
request (one cycle), the pipeline to empty (up to three cycles), the list word
read and the load (two cycles), the successor read of its lane (up to two
cycles) and the return register (one cycle), which gives the 8 cycles below.

================================= =====================================================
Case                              Latest return, counted from the start of the node's
                                  fine slot
================================= =====================================================
Alone in its slot, drain idle     8 cycles
k-th node of one slot (k from 0)  8 + k cycles
Carried-forward slots             8 cycles for each slot the drain enters, plus one
                                  cycle for each node returned ahead of it since
                                  the start of its slot
================================= =====================================================

Add one cycle for every cycle that ``i_return_ready`` is low and for every
unlink that reaches stage C while the node waits, because the drain pauses
then. A node parked in a coarse slot has the same bounds, since the cascade
finishes before its slot starts. A full slot of 4,096 nodes is therefore
drained within 4,103 cycles of its start. The coarse horizon holds a due time
up to 2\ :sup:`26` cycles ahead provided the drain is less than 512 slots
behind the time.

A node parked at or after the start of its own fine slot, or already due, has
the bounds of the table counted from its park instead of its slot start, with
the same additions. Alone, it takes 6 cycles from the park when no upkeep is
under way (the queue, stages B1 to C, the cursor and the return register). An
upkeep job that has stopped issue adds at most two cycles, because the node is
issued in the cycle the job is taken. This bound assumes that the operation
queue and stages B1 to C hold no other operation when the park is accepted and
that every RAM write is taken at once. Each cycle that the park waits at issue
behind another operation, a move or a refused write adds one cycle.

Hazards
-------

* An unlink that follows a park or move of the same node by one or two cycles
  waits at issue, because its node-info read would miss the park's write.
* An unlink and a return of the same node in one cycle: the return is taken
  and the unlink reports not found. A found unlink withdraws a node that is
  waiting in the return register, so it is never returned.
* An unlink of a node on its way from the cascade to its fine slot clears the
  parked bit, and the move is dropped in stage C.
* An unlink in stage C pauses both cursors for that cycle. A successor read in
  flight on the same lane is discarded and read again, because it may name the
  node just removed.
* A pop and a park into the same lane in one cycle are merged in the cursor.
* A park made before its slot ended that is still queued when the slot ends
  holds the drain on that slot until it is filed, as described under Slot
  upkeep.

Assertions
----------

========================================== =================================================
Assertion                                  Checks
========================================== =================================================
``park_of_free_node``                      A park is accepted only for a node not parked
``unlink_of_parked_node``                  An unlink is accepted only for a parked node
``return_of_parked_node``                  A returned node is parked
``return_held_until_taken``                A return stays valid and stable until taken,
                                           unless a found unlink withdraws it
``ops_fit``                                The operation queue never overflows
``unlink_of_listed_node``                  A listed node being unlinked sits in a valid lane
``append_to_own_tail``                     A park never links a node behind itself
``coarse_within_horizon``                  A coarse park lies 1 to 1,024 spans ahead
``drain_not_ahead``                        The drain slot never passes the time
``move_into_free_slot``                    A move never targets the slot being drained
``append_and_unlink_apart``                A cursor never gets a park and an unlink at once
``unlink_from_listed_lane``                A cursor unlinks only from a non-empty lane
``successor_read_when_needed``             A lane without a known successor holds one node
``queue_fits``, ``one_entry_per_address``, ``writes_after_sweep``
                                           The write queues never overflow, keep one entry
                                           per address, and take writes only after the sweep
========================================== =================================================
