Scheduler (queue level)
=======================

``stm_sched`` makes one pick per cycle for the port that the pacer offers. It
chooses the next group of that port round robin, then the head queue of the
group's lowest non-empty class, and sends the queue to the buffer manager.
Every offer is answered on ``o_offer_done`` five cycles after it arrives,
taken or not, so answers come in offer order. The shaper, the wheel
and group-level classes are not built in this release.

Lists
-----

Eligible nodes are kept in striped lists (``stm_sched_list``). Element n of a
list sits in lane n mod 4, each lane is a singly linked list, and a list is
described by its count, the lane to pop next, and a head and a tail per lane.
Because consecutive pops touch different lanes, the link read that finds a
lane's next head has four pops to complete. Two instances are used:

================= ============================ ======
Instance          Lists                        Nodes
================= ============================ ======
``u_queue_lists`` group x class (GROUPS x 8)   queues
``u_port_lists``  one per port                 groups
================= ============================ ======

Each instance takes per cycle one pick operation (pop the head, optionally
push a node at the tail) and one activation push. A pick and an activation
on the same list are merged into one state update. The list state has two
writers and two readers, so it is held in four banks with a live-value table
that records per list which writer wrote last. Links have two banks and a
live bit per node for the same reason. A popped lane's new head arrives from
the link read one cycle after the pop, so each state is written one cycle late
and readers take the two newest writes of each writer from pipeline
registers.

The link read for a pick is issued as soon as the pick reaches stage 4, before
the decision says whether the head leaves. The data is used only when it does.
A push computes its link address from the forwarded list state, which comes
late in the cycle. The link write is therefore registered and reaches the
link RAM one cycle after the push. A link read in that cycle compares its
address with both registered writes and takes the matching word instead of
the RAM data.

Pick pipeline
-------------

======= ==============================================================
Stage   Work
======= ==============================================================
0       Offer arrives. Look up the port's list.
1       Head group of the port. Pop it, and push it back unless it has no
        listed queue. Choose the lowest busy class. Nothing is popped
        while writes are paused (see below).
2       Look up the chosen class list from registered values.
3       Apply the pick and activation of this cycle to the list state and
        take the head queue. Read the counts, deficit and quantum of the
        queue that can be the head whatever stage 4 decides.
4       Decide: stay at the head, rotate, or leave. Update the list,
        counts and deficit. Register the pick and the offer answer.
======= ==============================================================

Stage 2 holds nothing but registers. It keeps the forwarded port list state
and the class choice of stage 1 away from the address of the queue list
RAM.

Two loops close in a single cycle. The decision in stage 4 feeds the list
state of stage 3 when both stages hold the same list, and the port list pick
in stage 1 feeds the forwarded port list state of the next offer. The decision
reaches only registers. The per-queue RAMs of stage 3 are read at an address
that does not depend on it, as the table shows.

=============================== ===================== ======================
Stage 4 on the list of stage 3  RAMs read at          Stage 4 next cycle uses
=============================== ===================== ======================
No, or no pick                  Head of the list      RAM data
Yes, and the head stays, or     Next lane's head of   Values of the previous
rotates alone in its list       stage 4 (not used)    pick, forwarded
Yes, and the head leaves        Next lane's head of   RAM data
                                stage 4
=============================== ===================== ======================

The next lane's head is the second node of the list, which becomes the head
whenever the head leaves a list of two or more nodes.

Backlog and deficit
-------------------

Backlog is kept as a notice count, written only by the notice path, and a
pick count, written only by stage 4. Stage 4 takes the notice count from a
RAM copy and forwards the notice writes of the previous and the current
cycle, so the backlog it sees is exact and a listed queue always has
backlog. The pick count and credit are written to their RAM one cycle after
the decision, so stage 4 forwards the writes of the last two picks. A pick
that leaves the backlog at zero takes the queue off its list.

The DWRR deficit is the sum of a pick-side credit and a result-side refund.
Every pick subtracts 9,216 bytes from the credit. Every result adds back
9,216 less the real length (all 9,216 for an empty result). The estimate that
a pick sees is therefore the real deficit less ``9,216 - length`` for each of
the queue's picks still in flight. A head whose estimate is no longer
positive after its pick is rotated and gains its quantum. Because the quantum
is at least 9,216 bytes, a rotated queue reaches the head again with a
positive estimate, and overshoot carries into the next round. After reset
every credit holds 9,216.

A queue that empties is given one quantum for its next round. A negative
estimate after its last pick is kept. A positive one is dropped by setting the
credit to the quantum less the refund read at that pick. The refunds of picks
still in flight arrive after that and are kept, for the reason given below.

Carried deficit
---------------

A turn ends when the estimate runs out, which is while the refunds of the
queue's last picks are still in flight. Those refunds carry into the next
round along with any overshoot. Once every turn is exactly one quantum long,
the queue carries about ``min(n, L) x (9,216 - length)`` bytes from one turn
to the next, where n is the number of frames per turn, L the number of the
queue's picks in flight and all frames have one length. The table shows the
steady state at the top level with 1,024-byte frames and a result 9 cycles
after the pick (L = 9).

========== ================ ========================
Quantum    Frames per turn  Real deficit at the head
========== ================ ========================
9,216      9                82,944
18,432     18               100,352
27,648     27               109,568
========== ================ ========================

A queue that reaches the head with a different deficit takes longer or
shorter turns until it settles. This happens after reset, when a queue
returns with a different frame length, and when its quantum changes. Byte
shares measured over a window are therefore exact only to within each
queue's change in carry, which is at most about ``L x 9,216`` bytes plus one
quantum per queue, and they converge to the quanta as the window grows. A queue
builds its carry by the part of its quantum that it does not use in a turn,
so a small quantum settles slowly. For example, queues of the table that start
from 9,216 bytes take one frame each in their first turn, and the queue with
quantum 9,216 still takes 8 frames per turn after 20 rounds. Queues that
arrive with 96,256 bytes carried from 512-byte frames take 14 frames in their
first turn, and the queue with quantum 9,216 takes 10 frames per turn until it
settles in the tenth round.

The refunds in flight are kept when a queue empties. Dropping them would make
the queue build its carry again from one quantum, so its first turns of every
new backlog would be short. With them kept, a queue that returns with the
same frames resumes at the turn length it had.

Activations
-----------

A notice reads and increments the notice count, and if the queue is not
listed it marks it listed, counts it in its group and queues an activation
with its class (its priority in SP mode, 0 in DWRR). Activations are pushed
into the class list from a 16-entry FIFO at one per cycle. The first listed
queue of a group also pushes the group onto its port's list.

``o_port_backlog`` has one bit per port whose list holds a group. A port list
update is registered before it sets or clears the bit, so the bit follows the
list two cycles after the update.

Hazards
-------

* A notice and the removal of the same queue in one cycle: the removal sees
  the notice through forwarding, so the queue is not removed, and the notice
  sees the queue as listed.
* A group whose last queue empties is still on its port's list. It is popped
  without a pick when the port next reaches it, which costs that offer. The
  group's count of listed queues drops one cycle after the pick that empties
  it, so an offer in that cycle can still push the group back.
* A pick that finds its class emptied by an earlier pick in flight makes no
  pick. Stage 1 sees a class go empty only in the cycle after the stage 4
  decision that empties it, so a group that is offered in every cycle loses
  up to three offers each time its lowest class empties.
* A pick and an activation on the same list in one cycle are merged.
* A pick that follows the last queue of its list out while an activation
  enters the same list would find the activated queue at the head, whose
  state was not read. It makes no pick and the offer is answered not taken.

Memories
--------

Every memory is a ``stm_sched_ram``, which is a ``stm_ram_1r1w`` with a write
queue and a clear sweep of its own.

=================== ================================= ====== ===========
Memory              Entries x bits                    Copies Write queue
=================== ================================= ====== ===========
List state banks    GROUPS x 8 x 111                  4      8
Queue links         QUEUES x 12                       2      8
Port list state     PORTS x 111                       4      8
Group links         GROUPS x 12                       2      8
Notice count        QUEUES x 17                       2      8
Pick count, credit  QUEUES x 41                       1      8
Refund              QUEUES x 24                       2      16
Priority            QUEUES x 3                        1      8
Priority, quantum   QUEUES x 23                       1      8
=================== ================================= ====== ===========

After reset each RAM that needs it writes its clear value into every entry,
one entry per accepted write. The list state banks of the pick writer and the
per-queue RAMs are swept. Credits and quanta start at 9,216. The sweep takes
QUEUES cycles when no write is refused, and one more cycle for each refused
write. ``o_init_done`` rises one cycle after the last sweep ends.

Refused RAM writes
------------------

A RAM can refuse a write (``o_wr_ready`` low), and the notices and results
that cause most writes have no ready. Each ``stm_sched_ram`` therefore keeps
refused writes in a small write queue and drains one entry into the RAM in
each cycle in which the RAM is ready. A new write goes straight to the RAM
only when the queue is empty. Otherwise it joins the queue, so the queue never
holds two entries for one address. A write to an address that is already
queued replaces the queued word. If that entry drains in the same cycle, the
new word is written instead. A read searches the queue along with the RAM
and returns the queued word on a hit. The wrapper therefore behaves like a RAM
that never refuses, with the same read-first timing, as long as the queue does
not overflow.

A queue shrinks only in a ready cycle without a new write to another address.
At one write per cycle, random refusals would fill any queue, so the unit
pauses the writers that it can pause once a queue holds 4 or more entries:

================================ ===============================================
Queues at 4 or more              Paused
================================ ===============================================
List banks and links, either     New picks (offers answered not taken) and
level                            activation pushes
Pick count and credit, refunds   New picks
Priority, quantum                Config table accesses
Notice counts                    Nothing, because notices cannot be paused
================================ ===============================================

Results follow picks, so pausing picks also relieves the refund queues. Those
queues are 16 deep, because results keep arriving for as long as the buffer
manager holds picks. With 10% of writes refused on every RAM, the testbench
sees between 71% and 78% of offers taken when every offer could make a pick
(rotation over 4,096 queues, or 256 groups under one port). One queue alone keeps one
pick per cycle, because its writes merge in the queues.

Tables
------

``QUEUE_SCHED`` and ``GROUP_SCHED`` are served in a slot of the pick pipeline,
so an access costs one offer, which is answered not taken. You will see
these writes refused:

* a quantum below 9,216,
* a new priority while the queue has backlog,
* mode 2 or 3, or a port beyond ``PORTS``,
* a new mode or port while a queue of the group has backlog,
* a new port while the group is still on its old port's list after its last
  queue emptied. The group leaves that list when the port is next offered.

Assertions
----------

======================== =====================================================
Assertion                Checks
======================== =====================================================
no_empty_pick            No pick of a queue whose backlog is zero
offer_answered           Every offer is answered five cycles later
answer_has_offer         Every answer has an offer
taken_means_pick         A taken answer comes with a pick
read_is_head             The head of stage 3 is the queue whose RAM words it
                         read, or the queue that stage 4 forwards
cfg_slot_has_request     A config slot carries a captured request
activations_fit          No activation is pushed into a full FIFO
activated_once           An activated queue is in no list
picked_from_list         A picked queue is in a list
pop_needs_node           No pop of an empty list
push_has_room            No push into a full list
pick_was_looked          A list pick has its link read issued
links_disjoint           The two link writes of a cycle differ
queue_fits               No write finds its RAM's write queue full
one_entry_per_address    A write matches at most one queued entry
writes_after_sweep       No write reaches a RAM before its sweep ends
======================== =====================================================

Limits
------

Notices cannot be paused. A long run of notices at one per cycle to different
queues, while the notice count RAMs refuse writes, can overflow their queues
and fires ``queue_fits``.
