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
list is not used until the list is closed empty. The memories sit in
``stm_wheel_mem``.

The scheduler instantiates one wheel per level, with ``NODES`` set to 4,096,
256 and 16. All three sizes, and 64, are built and run in the unit bench.

Interface
---------

=================== ========= =================================================
Signal              Direction Meaning
=================== ========= =================================================
``i_now``           in        Free-running 32-bit cycle count
``i_park_valid``    in        Park a node
``i_park_node``     in        The node, which must not be parked
``i_park_due``      in        Its due time, an absolute value of ``i_now``
``o_park_ready``    out       A park is taken when valid and ready are high
``i_unlink_valid``  in        Take a parked node off the wheel
``i_unlink_node``   in        The node, which must be parked
``o_unlink_ready``  out       Equal to ``o_park_ready``
``o_unlink_done``   out       One pulse per accepted unlink, in order
``o_unlink_found``  out       High with ``o_unlink_done`` if the node was removed
``o_return_valid``  out       A node is due
``o_return_node``   out       The node
``i_return_ready``  in        The return is taken when valid and ready are high
``o_init_done``     out       The sweep after reset has ended
=================== ========= =================================================

``i_now`` must step by exactly one every cycle and wraps at 2\ :sup:`32`,
because the wheel derives the time's fine slot from ``i_now`` of earlier
cycles. Due times are compared with it modulo 2\ :sup:`32`. A due time less
than 2\ :sup:`31` cycles behind ``i_now`` is in the past. A due time ahead
must lie less than 2\ :sup:`26` - 2\ :sup:`16` cycles (67,043,328) ahead, and
the drain must stay less than one coarse slot (65,536 cycles) behind the
time. The
longest wait the shaper asks for, 33 million cycles, is well inside this
horizon.

After reset the memories are cleared, and ``o_init_done`` rises
``max(NODES, 2,048) + 2`` cycles after ``i_rst_n`` goes high (4,098 cycles at
4,096 nodes, 2,050 at 256 and 16, measured in every wheel test). Both readies
are low until then.

The rules that the scheduler relies on are these:

* A node is never returned before its due time. A park whose due time is
  still ahead is filed in the first fine slot that starts at or after the due
  time, and the node is returned once the drain has entered that slot.
* A park whose due time has already passed joins the slot being drained and is
  returned behind the nodes already in it. The earliest return is 6 cycles
  after the park, when the wheel holds nothing else that is due.
* Nodes parked ahead of their due time are returned in the order of their
  slots, and in park order within a slot. Nodes parked with a due time already
  passed leave in park order among themselves, however far the drain lags.
  Nothing overtakes.
* When the drain is on time, the first node of a slot is presented at most 4
  cycles after the slot starts. For the bounds under load see Return times.
* Every parked node is either returned once on the return port or reported by
  exactly one unlink with ``o_unlink_found`` high, never both.

Park rate
---------

Parks and unlinks enter a four-entry operation queue, and both readies are
high while it holds at most two entries. The queue issues one entry in every
cycle in which it is not empty, except when a RAM write queue is at its hold
level or the entry at its head is an unlink that has to wait. Parks alone
therefore never hold more than one entry, and the rule is:

   After ``o_init_done`` rises, ``o_park_ready`` is high in every cycle, as
   long as no unlink has been accepted since the operation queue was last
   empty and no RAM write queue has reached its hold level.

A write queue reaches its hold level only when the RAM refuses writes, which
the behavioural RAM never does unless a test asks for it, and which the macro
mapping does during long runs of reads to one bank. An unlink takes one issue
cycle, and it waits at issue for up to two cycles while a park or move of the
same node is in stages B1 or B2, so parks offered behind it can see the
readies low.

The test ``wheel park_rate`` offers a park in every cycle for 10,000 cycles
at 4,096 nodes while ``i_return_ready`` is high for 70% of the cycles, so the
drain falls more than 60 slots behind. ``wheel park_rate_256`` does the same at
256 nodes for 1,500 cycles with the drain up to 3 slots behind. In both, no
park waited, and the return order was checked against the reference model.

Unlinks
-------

An unlink is accepted with the same ready as a park and goes through the same
queue. It is resolved in stage C, at the earliest 4 cycles after it was
accepted, and ``o_unlink_done`` pulses one cycle later. Unlinks complete in
the order they were accepted.

The node is found, and removed, if it is still parked and is not in the
return buffer. An unlink that meets its node in the return buffer, shown on
``o_return_valid`` or waiting behind the shown node, reports not found, and
the node is returned. So a node shown on the return port is always returned.
A node on its way from the cascade to its fine slot is found, and the move is
dropped. The parked bit of a taken return is cleared one cycle after the
return, and the lookups of the bit take that into account.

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
``TIME_W``        32      Width of ``i_now`` and the due times
================= ======= ==============================================

``COARSE_CYCLES`` must equal ``FINE_SLOTS`` times ``FINE_CYCLES``, and the
number of list words (``FINE_SLOTS + COARSE_SLOTS``) must be a power of two.
The elaboration fails otherwise.

Memories
--------

============= ================ =============================================
Array         Entries x bits   Contents
============= ================ =============================================
List words    2 x 2,048 x 132  Head entry and tail node of both lanes, one
                               copy for the operations and one for upkeep
Staging word  132 flip-flops   The staging list's word
Next links    3 x N x 54       Next node with its sequence and fine slot
Previous      N x 12           Previous node
Node info     N x 13           List and lane of the node
Parked bits   N flip-flops     The wheel holds the node
List bits     3 x 2,049 flops  Lane 0 listed, lane 1 listed, lane toggle
============= ================ =============================================

N is ``NODES`` and the widths are given for 4,096 nodes. An entry is the node,
its 32-bit sequence number and the fine slot of its due time. The next links
are kept in three copies with the same writes, one for the operation pipeline
and one for each cursor's chase. The staging word is kept in flip-flops so
that each list RAM has a power-of-two depth and no read can pass its end.

Every RAM sits behind ``stm_ram_queued``, which wraps ``stm_ram_1r1w`` with an
eight-entry write queue. A write that the RAM refuses waits in the queue. The
wheel sets ``READ_FORWARD``, so a read also sees the write of its own cycle
and returns every write made up to and including the cycle it was issued. It
also sets ``WRITE_BUFFERED``, so every write passes through an input register
and the queue, and the RAMs are written from registers only.

When any write queue holds four entries (``o_hold``), no new operation is
issued. At most three operations are then in flight in stages B1 to C, each
writing at most one word per RAM, so a write queue never holds more than seven
entries and no write is ever refused by the wrapper. Assertions check both.

Pipeline
--------

Parks and unlinks are issued from the operation queue first. A node popped by
the cascade cursor waits in the move register and is issued in a cycle that
the queue leaves free.

===== ==================================================================
Stage Work
===== ==================================================================
A     Issue one operation. An unlink reads its node's list and lane.
B1    Choose the target list of a park or move.
B2    Read the target's list word, and the node's next and previous links.
C     Link or unlink, write the RAMs or the open cursor, and report.
===== ==================================================================

A park with due time ``t`` is filed by its slot ``d`` (``t`` divided by 64,
rounded up) against the drain slot ``D``:

* ``t`` already passed when the park was accepted, or ``d`` equal to ``D``:
  the drain. Stage C appends the node to whatever slot the drain is on when
  the park gets there.
* ``d`` in the coarse span of ``D``: fine slot ``d``. While the staging list
  of this span is still being cascaded, a node for the second half of the span
  goes to the staging list instead.
* ``d`` in the next span, once the drain is in the second half of the current
  span and the next span's coarse slot has been cascaded: fine slot ``d`` for
  the first half of that span, the staging list for the second half.
* Later: coarse slot ``(d / 1,024) mod 1,024``.

Cascade
-------

A coarse slot moves into the fine wheel in two halves, so that a moved node
always lands in a fine slot that no earlier span still uses. When the drain
enters the second half of span ``C`` it opens coarse slot ``C + 1`` in the
cascade cursor. Each node is popped and parked again: into its fine slot if
its due time lies in the first half of span ``C + 1``, into the staging list
otherwise. When the drain enters span ``C + 1`` it opens the staging list and
moves every node into its fine slot. While a cascade is open, parks for the
slots it fills go into the open list, so a moved node always reaches its fine
slot ahead of any later park. The drain does not leave the last slot of a half
before that half's cascade has been closed.

A cascade is closed when its cursor is empty, no move is in flight and no
park in stages B1 to C is aimed at it. Moves use the cycles without a park or
unlink, and the cursor pops a node only into an empty move register, so at
most one move issues every two cycles. A half span has 32,768 cycles for at
most ``NODES`` moves, so the cascade ends in time unless parks and unlinks
take more than 1 - ``NODES`` / 32,768 of the cycles of that half (87.5% at
4,096 nodes). Otherwise the drain waits at the end of the half until the
cascade is done, and returns are late by that wait.

The test ``wheel cascade_race`` (256 nodes) aims parks at each cascade list in
the 600 cycles after it opens, over eight half spans, one in eight cycles and
whenever the move of the list's last node issues. It requires that a close
waited for a park on its way at least once. Without that wait, the test fails
on the return order.

Slot upkeep
-----------

Upkeep reads list words from its own copy of the list RAM, so it never takes
a cycle from the operations. In each cycle it can do one of three jobs:

============ =================================================================
Job          When
============ =================================================================
Advance      The drain cursor is empty, the time has reached the last cycle of
             the drain slot or later, and no park made before the drain slot
             ended is still queued or in stages B1 to C
Open         A new half has started and its cascade is not yet open
Close        As described under Cascade
============ =================================================================

An advance reads the next slot's word and loads it into the drain cursor one
cycle later. An operation in stage C in the read cycle writes the closed word,
and the upkeep copy returns that write. No operation may reach stage C in the
load cycle aimed at the list being loaded, so an advance waits while the
operation in stage B2 aims at the next slot or at the drain, and an open waits
while it aims at the list to be opened. The wait is short, because parks for
the next slot stop at the slot boundary and each of its nodes can be unlinked
only once. When the drain is behind, it advances through empty slots at one
slot every two cycles, because it does not advance in a load cycle.

The drain does not leave slot ``D`` while a park made before its due time and
due in ``D`` is queued or in stages B1 to C. Such a park would otherwise be
appended to the next slot behind nodes parked earlier. Each queue entry keeps
a bit that tells whether the park was made before its due time, because a park
that was already due has no slot order to keep. A park made before its due
time and due in ``D`` was made in the first cycle of ``D`` at the latest, so it
holds the drain only if the operation queue does not issue it for most of the
slot, which happens when refused writes hold the write queues at their hold
level (test ``wheel stall_burst``). The slot of such a park is never behind the
drain, so the hold compares the slots for equality.

Return times
------------

Once the drain has entered a slot it returns one node per cycle while
``i_return_ready`` is high. The drain pops into a return buffer of two nodes
whenever its second place is free, so a pop does not wait for the ready of
the same cycle, and the node shown first stays in front. The advance is
requested in the last cycle of the slot before, the list is loaded as the
slot starts, and the first node is presented after up to two cycles of
successor read and one cycle in the return buffer.

================================= =====================================================
Case                              Latest return, counted from the start of the node's
                                  fine slot
================================= =====================================================
Alone in its slot, drain idle     4 cycles
k-th node of one slot (k from 0)  4 + k cycles
Carried-forward slots             4 cycles for each slot the drain enters, plus one
                                  cycle for each node returned ahead of it since
                                  the start of its slot
================================= =====================================================

Add one cycle for every cycle that ``i_return_ready`` is low and for every
unlink that reaches stage C while the node waits, because the drain pauses
then. An advance can also wait for a park that is still on its way to the
drain slot and for an operation in stage B2 aimed at the drain or the next
slot.

The lateness tests (``wheel lateness``, ``full_lateness`` and
``lateness_256``) and both overflow tests check every return of a node parked
ahead of its slot against the carried-forward row, with the cycles of
``i_return_ready`` low added. In ``wheel full_lateness`` the lateness from the
slot start was 2 to 12 cycles in both simulators. A full slot of 4,096 nodes
drained in 4,100 cycles from its first return (``wheel full_overflow``).

Timing
------

The wheel was synthesized alone at 4,096 nodes on the macro mapping of the
RAMs, at the slow corner with the top's constraints:

.. code-block:: sh

   make synth TOP=stm_wheel SYNTH_LISTS="rtl/asap7.f rtl/common.f rtl/wheel.f" \
     SYNTH_UNITS="u_mem u_drain u_cascade" SYNTH_DIR=build/synth_wheel

========================================= ==========================================
Result                                    Value
========================================= ==========================================
Worst setup slack after synthesis         +30.2 ps (target 0 ps or more)
Worst setup slack after the layout        +18.4 ps
estimate
Cells, registers, macros                  117,388, 20,424, 80
========================================= ==========================================

The closest paths end in the cursors' registered comparison of their lane
heads, and after the layout estimate in the read search of the cascade's
next-link RAM. The write queues take every write into a register first, the
cursors keep their pop choice in a register, and the last stage takes its
matches against the open lists from stage B2, so no path runs from a RAM read
through the last stage into the banks of another RAM.

Hazards
-------

* An unlink that follows a park or move of the same node by one or two cycles
  waits at issue, because its node-info read would miss the park's write.
* An unlink of a node on its way from the cascade to its fine slot clears the
  parked bit, and the move is dropped in stage C.
* An unlink in stage C pauses both cursors for that cycle. A successor read in
  flight on the same lane is discarded and read again, because it may name the
  node just removed.
* A pop and a park into the same lane in one cycle are merged in the cursor.
* A park aimed at the drain follows the drain, so a park classified before an
  advance is appended to the new drain slot. Only parks that were already due
  take this path, so the slot order is kept.

Assertions
----------

========================================== =================================================
Assertion                                  Checks
========================================== =================================================
``parked_bit_early``                       The parked bit looked up in stage B2 is the
                                           node's parked bit in stage C
``park_of_free_node``                      A park is accepted only for a node not parked
``unlink_of_parked_node``                  An unlink is accepted only for a parked node
``return_of_parked_node``                  A returned node is parked
``return_held_until_taken``                A return stays valid and stable until taken
``return_buffer_order``                    The second place of the return buffer is used
                                           only behind the first
``lag_flags_match``                        The registered lag flags match the drain and the
                                           time
``ops_fit``                                The operation queue never overflows
``unlink_of_listed_node``                  A listed node being unlinked sits in a valid lane
``append_to_own_tail``                     A park never links a node behind itself
``nothing_aimed_at_loaded_list``           No operation in stage C aims at a list being
                                           loaded
``coarse_within_horizon``                  A coarse park lies 1 to 1,024 spans ahead
``drain_not_ahead``                        The drain slot never passes the time
``move_into_free_slot``                    A move never targets the slot being drained
``ram_writes_taken``, ``ram_queue_bound``  No RAM write is refused by its wrapper, and no
                                           write queue holds more than seven entries
``append_and_unlink_apart``                A cursor never gets a park and an unlink at once
``load_alone``                             A cursor takes no park or unlink while loaded
``load_into_empty``                        A cursor is loaded only when empty
``unlink_from_listed_lane``                A cursor unlinks only from a non-empty lane
``successor_read_when_needed``             A lane without a known successor holds one node
========================================== =================================================
