Scheduler
=========

``stm_sched`` makes one pick per cycle for the port that the pacer offers. It
chooses the port's group from the port's class lists, then the group's queue
from the group's class lists, and sends the queue to the buffer manager. Every
offer is answered on ``o_offer_done`` six cycles after it arrives, taken or
not, so answers come in offer order. Every level has a shaper and a calendar
wheel that holds back the nodes whose shaper has run out (see Shaping).

Levels
------

The group level and the queue level are two instances of one level unit
(``stm_sched_level``). A level holds the class lists of its parents, the
backlog and the DWRR deficit of its nodes, and the pick stages that decide
what a pick does to the head of a list.

============= =============================== ====== ======================
Instance      Lists                           Nodes  Parent
============= =============================== ====== ======================
``u_groups``  port x class (PORTS x 8)        groups port
``u_queues``  group x class (GROUPS x 8)      queues group
============= =============================== ====== ======================

A parent serves its lowest class that holds a child. The class of a child is
chosen when it is pushed into a list.

========== ====================================================================
Mode       Class of a child
========== ====================================================================
SP         The child's priority
DWRR       0
Shaped     0 while the child is green, 1 while it is red, after the color of
           the child's last landing or evaluation when it is pushed. A DWRR
           rotation is a push too (see Class moves).
========== ====================================================================

Lists
-----

Eligible nodes are kept in striped lists (``stm_sched_list``). Element n of a
list sits in lane n mod 4, each lane is a singly linked list, and a list is
described by its count, the lane to pop next, and a head and a tail per lane.
Because consecutive pops touch different lanes, the link read that finds a
lane's next head has four pops to complete.

Each list unit takes per cycle one pick operation (pop the head, optionally
push it back at the tail) and one push from the activation port. A pick and
a push on the same list are merged into one state update. The list state has
two writers and three readers (a look, the second list of the same look, and
the activation port), so it is held in six banks with a live-value table that
records per list which writer wrote last. Links have two banks and
a live bit per node for the same reason. A popped lane's new head arrives from
the link read one cycle after the pop, so each state is written one cycle late
and readers take the two newest writes of each writer from pipeline registers.

The activation port is fed through a staging register, so that its list read
starts from a register, from FIFOs in this order: pushes of a walk, relists of
probed queues, releases of the hold unit, the activation FIFO of each arrival
path in turn, and class moves last.

Pick pipeline
-------------

===== ============ ===========================================================
Stage Level        Work
===== ============ ===========================================================
0     --           Register the offer.
1     groups       Take the port's lowest and next busy classes, chosen in
                   the cycle before. Look up both lists.
2     groups       Apply the group decision of this cycle to both list
                   states and take the head group of the first list, or of
                   the second (see below). Read the group's counts, deficit
                   and settings.
3     groups       Decide the group pick. Take the group's two classes in the
                   same way, and look up both queue lists.
4     queues       Apply the queue decision and take the head queue in the
                   same way. Read the queue's counts, deficit and settings. A
                   group pick of stage 3 that left without a pick cancels
                   this look.
5     queues       Decide the queue pick.
6     --           Register the pick and the offer answer.
===== ============ ===========================================================

At a pick the head stays at the head, is rotated (its DWRR estimate is used up,
so it gains its quantum and goes to the tail), or leaves its list (the pick
takes its last descriptor). A head whose backlog is already zero leaves its
list without a pick, which costs that offer. Each level closes one loop in a
single cycle: the decision of stage 3 (or 5) feeds the list state of stage 2
(or 4) when both stages hold the same list. The node RAMs of stages 2 and 4
are read at an address that does not depend on the decision.

=============================== ===================== ======================
Decision on the list being read RAMs read at          Decision next cycle uses
=============================== ===================== ======================
No, or no pick                  Head of the list      RAM data
Yes, and the head stays, or     Next lane's head      Values of the previous
rotates alone in its list or    (not used)            pick, forwarded
shifts (see Class moves)
Yes, and the head leaves        Next lane's head      RAM data
=============================== ===================== ======================

The class choices come from the list flags, which show a pick's list update
three cycles after its decision, so a look can name a class that a pick of
its parent has just emptied, or that the pick decided in the look's head
stage empties. Each look therefore reads two lists of its parent: the lowest
busy class and the next busy class, both chosen from registers in the cycle
before (the same list when only one class is busy). The head stage takes the
second list when the first is empty after the list updates in flight, or when
the decision of the same cycle takes the first list's last node out. The node
RAMs are read at the second list's head whenever the first list is empty or
holds only the node being decided, so their address does not depend on the
decision, which chooses between the two lists only after the reads. The look
addresses depend on no decision of their own cycle.

Every answer tells the pacer what the offer left for later offers of its port.
``o_offer_counted`` is high when the offer reached a group decision, and
``o_offer_left`` then counts the descriptors of every class of the port. Each
group list (port x class) keeps a 4-bit count, saturating at 15:

* A group decision writes its list's count: the group's backlog after its
  pick, if the group stays in its list, plus one for every other group of
  that list.
* Every arrival of a listed or activated group adds its delta to the count of
  the group's list, unless the port is shaped, because a shaped port's
  groups can change color after their push. A move of backlog away from the
  group, for a blocked queue or a queue that changed group, takes its delta
  off.
* A walk clears the counts of its port's lists, because it moves groups
  without decisions.

``o_offer_left`` is the count of the picked list plus the count of every
other busy list of the port, at least one each, saturating at 15. The pacer
uses it to pass over a port whose backlog is all claimed by offers in flight
(see the pacer's design notes).

Backlog
-------

A node's backlog is the sum of its arrival counts less its pick count. Every
arrival path writes a count of its own, and only the decision writes the pick
count. The decision adds the arrivals that its RAM reads missed as their
deltas, so the backlog is one sum. A queue's arrivals are the notices. A
group's arrivals are:

========== =================================================================
Path       Arrival
========== =================================================================
Notice     A notice of one of its queues, four cycles after the notice, so
           that the queue is in its class list before the group counts it.
           A notice of a blocked queue is not counted.
Return     A group pick whose queue pick found no queue, or found its queue
           empty or blocked (+1)
Move       The backlog of a queue that changed group (+k at the new group,
           -k at the old one), or of a queue that was blocked or released
========== =================================================================

A group is taken off its port's list at the pick that takes its last
descriptor, so a port's backlog bit is set exactly while one of its lists
holds a group. The group decision leaves out the returns and moves of its own
cycle to keep its sum short, and a group that such an arrival would have kept
listed is listed again by it. A group pick whose queue level finds no queue is answered not
taken and returned to the group's count, and the group rejoins its class list
at the tail if that pick had taken it off.

DWRR
----

The deficit is the sum of a pick-side credit and a result-side refund. Every
pick subtracts 9,216 bytes from the credit. Every result adds back 9,216 less
the real length (all 9,216 for an empty result). The estimate that a pick sees
is therefore the real deficit less ``9,216 - length`` for each of the node's
picks still in flight. A head whose estimate is no longer positive after its
pick is rotated and gains its quantum. Because the quantum is at least 9,216
bytes, a rotated node reaches the head again with a positive estimate, and
overshoot carries into the next round. After reset every credit holds 9,216.

A node that empties is given one quantum for its next round. A negative
estimate after its last pick is kept. A positive one is dropped by setting the
credit to the quantum less the refund read at that pick. The refunds of picks
still in flight arrive after that and are kept, so a node that returns with the
same frames resumes at the turn length it had.

Groups are charged the same way. The pick-context FIFO (32 entries) keeps the
group of every pick until its result, so a result refunds the group that the
pick was made for, also after the queue changed group.

A turn ends when the estimate runs out, which is while the refunds of the
node's last picks are still in flight. Those refunds carry into the next round
along with any overshoot. The table shows the steady state at the top level
with 1,024-byte frames and a result 9 cycles after the pick.

========== ================ ========================
Quantum    Frames per turn  Real deficit at the head
========== ================ ========================
9,216      9                82,944
18,432     18               100,352
27,648     27               109,568
========== ================ ========================

Byte shares measured over a window are exact only to within each node's change
in carry, which is at most about ``L x 9,216`` bytes plus one quantum, where L
is the node's picks in flight, and they converge to the quanta as the window
grows.

Activations
-----------

An arrival reads and adds to its count, and if the node is not listed it marks
it listed and queues an activation with its list: the parent it names and the
class under the parent's mode. Each arrival path has a 32-entry activation
FIFO, and the activation port pushes from them at one per cycle in the cycles
that the list unit does not hold and that no walk push, relist, release or
earlier FIFO takes.

A FIFO pauses its source once its fill reaches a hold level, which leaves room
for every activation that can still come. The notice and move FIFOs raise
``o_arrive_hold``, which lowers ``o_notice_ready`` two registers later. The
room counts the notices already on their way (two cycles to the queue level's
push and ``NOTICE_DELAY`` = 4 more to the group level's), the three cycles of
the hold and ready registers, the ``NOTICE_SKID`` notices after the ready
falls, and one more for a sender that counts its skid from the ready of the
cycle before. The group level's return FIFO raises the pick hold instead,
because returns follow group picks, and its room is one return per look in
flight.

============ ========== ============ ===========================
FIFO         Level      Hold level   Held
============ ========== ============ ===========================
Notices      queues     19           Notices (13 still to come)
Notices      groups     15           Notices (17 still to come)
Moves        groups     15           Notices
Returns      groups     25           Picks (7 still to come)
============ ========== ============ ===========================

The arrival hold does not pause moves. They come at most one per group change
or block, each after a probe or a walk, so they stay far below the room of
their FIFO. The assertion ``hold_leaves_room`` counts the pushes into each
FIFO since its fill was last below the hold level and checks them against the
room, moves included.

Class moves
-----------

Under a shaped parent a rotated child goes to the tail of the list of its
color at the rotation: class 0 while green, class 1 while red. When that is
the list it came from, the pick pops and pushes it back in one list operation,
as in the other modes. Otherwise the rotation needs a pop of one list and a
push to another in the same cycle. The list unit's second writer belongs to
the activation port, whose list state is read a cycle ahead, so the push
cannot share it with the pick. The pick therefore only pops the child, and
the push goes through a 16-entry move FIFO to the activation port, which
serves moves after every other source.

A child that is alone in its list, whose new list is empty, shifts instead.
Both lists are then known without a read: the new one holds only the child,
with the state that a rotation in place would give, and the old one is empty.
The pick's writer writes the new list and the activation writer writes the
old one, so a shift needs a cycle in which no activation is pushed. The decide
stage takes the head stage's look with it, so the next pick of the child
follows in the next cycle as it does in place. The parent's class choice
still names the old list for the looks issued in the cycle of the shift and
the two after it. While the old list is empty and takes no push, such a look
is served from the new list, whose state the level keeps for that time. The
flags that tell whether the new list is empty are read at the head stage and
take the list updates still on their way, and a push or a pick of that list
in the head stage's cycle counts as busy. A lone child moves through the FIFO
when an activation is pushed in the cycle of its rotation, when it shifted in
the cycle before, or when a look in the head stage reads its new list and may
take it.

The class of a rotation comes from the child's color flag and the parent's
mode flag, both read at registered addresses, so the one-cycle loop gains
only the gate that turns off the rotation's push. A shift chooses the list
and writer of the pick's write only at flop inputs after the decision.
Following a shifted child adds a multiplexer with a registered select
between the list read and both the head state and the node read address. A
moved child stays listed, so its arrivals do not activate it again. At the queue level its
group counts it as a push on its way until its new list is busy, so the group
is not taken for empty. The push is made three or more cycles after the
pick, and new picks pause while four or more moves wait. A walk waits until the
move FIFO is empty and no pick of the walked parent is in the head or decide
stage, because such a pick can make a move with the class of the old mode.

Walks
-----

A write that changes a class or a parent of listed children starts a walk of
the affected parent's class lists:

==================================== ===========================================
Change                               Walk
==================================== ===========================================
Queue priority                       Queue lists of the queue's group
Group mode                           Queue lists of the group
Group priority or port               Group lists of the group's old port
Port mode                            Group lists of the port
Queue group (``i_regroup_*``)        Queue lists of the old group
Layout switch install                Group lists of every port a group left
==================================== ===========================================

A walk starts only if the parent has listed children. For a group mode change
this includes a group that is not listed itself but whose queue lists hold a
queue or have one on its way. This happens while a notice is on its way to
the group level (the queue is listed up to four cycles before its group),
while the group is held by its shaper, and while a released queue waits to be
pushed.

The write takes effect at once. The walk then waits until the level's
activation and release FIFOs are empty, because their classes were chosen
under the old settings. For each class in turn it looks up the list, reads its
count, and pops that many nodes through the pick pipeline. Every popped node is pushed
into its class under its parent of now, which is its new group or port for the
node that moved. The walk takes its level's look slot in every cycle in which
no pick of another parent wants it, and every second slot when one does, so
it takes at most two cycles per child plus two per class, and the other
parents keep at least half of the level's looks. Looks of the walked parent
are answered not taken until the walk ends. Notices are paused while a walk
runs. Only one walk runs at a time, and a write that needs a walk while
another runs is refused. ``o_walk_busy`` tells the error monitor while a
walk, a group change or a block keeps a new block waiting. ``o_walk_running``
tells the buffer manager while a walk, a group change or a layout switch runs,
and the buffer manager then refuses a group change.

Group changes
-------------

``i_regroup_valid`` carries a queue and its new group, in order with the
notices, and is taken while no walk and no config access runs. The scheduler
keeps its own queue-to-group map, written by every notice and by every group
change. If the queue is listed, the walk of its old group moves it to the new
group's lists, and when the walk pops it, its backlog less the notices that
came after the change (which the new group has already counted) moves from the
old group's count to the new one's. Picks made before the change are charged
to the old group.

A queue that its shaper holds is in no list, so no walk moves it. The hold
unit is given its new group instead, and releases it there. The change then
probes the queue's backlog through the queue level's look slot, like a block
does, which costs one offer, and moves the backlog between the group counts as
the walk would. Picks that the new group makes of the queue before the probe
are added back, because the new group has counted them. A release in
the same cycle as the change went out under the old group, and that queue is
walked instead. A listed queue that leaves its list for want of grant before
the walk reaches it is held under its new group, and its backlog is probed
and moved once the walk has ended. Group changes wait until the hold unit has
stored the new group. A held queue learns its new group only from ``i_regroup_valid``, not
from a notice that names another group, so the buffer manager must send a
group change for every change of a queue's group, also for an empty queue.

Blocked queues
--------------

The error monitor blocks a queue with ``i_block_valid`` and ``i_block_set``
high, and releases it with ``i_block_set`` low. A blocked queue is picked no
more from the next cycle on. If it is listed, it leaves its class list when a
pick next reaches it, which costs that offer. Its group stops counting its
notices, and a probe of the queue's backlog through the queue level's look
slot then moves that backlog out of the group's count, less the notices that
came after the block and plus the descriptors that left without a pick
meanwhile. ``i_unpick_valid`` lowers a blocked queue's backlog by one. A
release probes the queue again, gives its backlog back to its group, lists
the queue if it has backlog, and lets it be picked. Blocks and releases are
taken in order from a queue of four, one probe at a time, and group changes
wait while any is queued.

The error monitor must send an unpick only for a blocked queue and only for a
descriptor that no pick took. A pick whose result comes back empty has already
lowered the backlog.

Layout switch
-------------

The scheduler owns the shadow group map (``LAYOUT_GRP``). A ``GROUP_SCHED``
write outside a switch also writes the shadow entry. While ``i_switch_busy``
is high, writes of ``LAYOUT_GRP`` and port changes in ``GROUP_SCHED`` are
refused. ``i_switch_scan`` compares the shadow map with the one in force, and
one cycle later ``o_switch_scan_done`` pulses with ``o_switch_ports`` set for
the old and new port of every group whose port differs. ``i_switch_install``
copies the shadow map into the map in force in one cycle, and the walks of
every port that a group left then move those groups. ``o_switch_done`` pulses
when the last walk has ended.

Hazards
-------

* A notice and the removal of the same node in one cycle: the removal sees the
  notice through forwarding, so the node is not removed, and the notice sees
  the node as listed.
* A group whose count reaches zero while the latest notices of its queues are
  still on their way leaves its port's list and rejoins when they arrive, so a
  lower class of the port can be served in between.
* A group whose backlog moved away with a queue that changed group can stay in
  its port's list with a count of zero. It leaves the list when its port is
  next offered, which costs that offer.
* A pick that follows the last node of its list out while an activation enters
  the same list would find the activated node at the head, whose state was not
  read. It takes the head of the parent's next busy class instead, so a lower
  class is served once ahead of the activated node. When no other class is
  busy it makes no pick and the offer is answered not taken.

Memories
--------

Every memory is a ``stm_ram_queued``, which is a ``stm_ram_1r1w`` with a write
queue and a clear sweep of its own, used without its buffered writes and read
forwarding. N is the level's node count and L its list
count.

======================== ======================== ====== =========== ==========
Memory                   Entries x bits           Copies Write queue Per
======================== ======================== ====== =========== ==========
List state banks         L x 111                  6      16          level
Links                    N x 12                   2      16          level
Arrival count            N x 17                   2      16          path
Priority                 N x 3                    1      8           path
Priority for releases    N x 3                    1      16          level
Pick count, credit       N x 41                   1      8           level
Refund                   N x 24                   2      16          level
Priority, quantum        N x 23                   1      8           level
Queue-to-group map       QUEUES x 8               2      16 and 8    scheduler
Grant                    N x 17                   1      16          level
Landed picks             N x 17                   1      16          hold unit
Last budget and due time N x 38                   1      16          hold unit
List left                N x LIST_W               1      16          hold unit
======================== ======================== ====== =========== ==========

On the RAM macro mapping the group level's list state banks are twin RAMs
(``stm_ram_twin``), which take a read and a write in every cycle and never
refuse a write, so their write queues stay empty. A group can be activated in
nearly every cycle, and banks of single-port macros would then fill their
write queues and pause the picks. A twin RAM reads first like the other
mappings, and a read of the word written in the cycle before returns the new
word. All six banks are swept after reset, because the twin's table of live
copies is set by writes alone. The other memories, the queue level's list
state banks among them, keep the banked macros.

After reset each RAM that needs it writes its clear value into every entry, one
entry per accepted write. Credits and quanta start at 9,216. ``o_init_done``
rises one cycle after the last sweep ends.

Refused RAM writes
------------------

A RAM can refuse a write (``o_wr_ready`` low). Each ``stm_ram_queued`` keeps
refused writes in a small write queue and drains one entry into the RAM in
each cycle in which the RAM is ready, and a read searches the queue along with
the RAM. The unit pauses every writer that it can pause once a queue holds 4
or more entries:

================================ ===============================================
Queues at 4 or more              Paused
================================ ===============================================
List banks and links             New picks (offers answered not taken) and
                                 activation pushes
Pick count and credit, refunds   New picks
Priorities, settings             Config table accesses
Arrival counts, notice map       Notices (``o_notice_ready`` falls)
================================ ===============================================

``o_notice_ready`` is registered. After it falls, up to ``NOTICE_SKID`` = 8
more notices arrive, and the arrival queues hold 16 entries, so 4 queued
entries, one cycle of the ready register and 8 notices fit. Results cannot be
paused. They follow the picks, up to 24 of which are outstanding (16 in the
buffer manager's pick buffer and 8 in its pipeline), and their refund queues
hold 16 entries, so a refund queue overflows only if its RAM refuses more than
12 of the results that follow a pause (``queues_keep_room`` checks this). Group returns and moves follow picks and group
changes, so they stop with the picks. The regroup bank of the map takes one
write per group change, and group changes wait for the end of each walk.

With 10% of writes refused on every RAM, 67% to 73% of offers are taken when
every offer could make a pick (``sched`` tests ``full_rotate`` seed 2,
``full_port_groups`` seed 2, ``full_list_push`` seed 2). One queue alone keeps
one pick per cycle, because its writes merge in the queues.

Tables
------

``QUEUE_SCHED``, ``GROUP_SCHED``, ``PORT_SCHED`` and ``LAYOUT_GRP`` are served
in a slot of the pick pipeline, so an access costs one offer, which is answered
not taken. The mode and port of a group, the mode of a port and the shadow map
are flip-flops. The refusals are those of the specification's table list.
A ``LAYOUT_GRP`` write with a port at or beyond ``PORTS`` is refused as well.

Assertions
----------

======================== =====================================================
Assertion                Checks
======================== =====================================================
no_empty_pick            No pick of a node whose backlog is zero
offer_answered           Every offer is answered six cycles later
answer_has_offer         Every answer has an offer
taken_means_pick         A taken answer comes with a pick
pick_has_offer           A queue pick belongs to an offer
hooks_fit                No block or release finds the queue of four full
unpick_of_blocked        An unpick names a blocked queue
probe_is_head            A probe answers the oldest block or release
probes_apart             A group change and a block never probe in one cycle
move_of_held             The hold unit is given a new group only for a held
                         queue, one at a time
read_is_head             The head of stage 2 or 4 is the node whose RAM words
                         it read, or the node that the decision forwards
look_or_config           A config slot and a look never share a stage
activations_fit          No activation is pushed into a full FIFO
hold_leaves_room         No more activations reach a FIFO after its fill
                         reaches the hold level than its room allows
activated_once           An activated node is in no list
picked_from_list         A picked node is in a list
listed_has_backlog       A pushed node is listed
context_fits             No pick finds the pick-context FIFO full
result_has_pick          Every result has a pick context
pushes_fit               No walk pop finds its push FIFO full
start_when_idle          A walk starts only when none runs
install_after_scan       An install comes during a switch and not during a move
pop_needs_node           No pop of an empty list
push_has_room            No push into a full list
links_disjoint           The two link writes of a cycle differ
writes_never_refused     No RAM write queue refuses a write
queues_keep_room         No RAM write queue fills
no_pick_without_grant    No pick of a node whose grant does not exceed its
                         picks
held_not_listed          No held queue or group is in a list
parked_not_listed        No parked queue or group is in a list
dormant_not_listed       No group taken off for want of queues is in a list
park_of_held             The hold unit parks only held nodes that are not
                         parked
landing_in_order         Landings come in pick order
landing_not_parked       No landing of a parked node
resolve_taken_in_time    No unlink end loses 86 cycles to landings
eval_taken_in_time       No shaper evaluation loses 86 cycles to landings
return_taken_in_time     No wheel return loses 86 cycles to landings
recheck_taken_in_time    No recheck loses 86 cycles to landings
move_taken_in_time       No group change of a held queue loses 22 cycles
                         to holds
picks_stop_at_hold       No pick or hold comes ``PICK_DRAIN`` cycles after
                         the hold unit's pick hold
landing_follows_charge   Every landing comes SHAPER_LATENCY cycles after a
                         charge
return_of_parked         The wheel returns only parked nodes
releases_fit             No release finds its FIFO full
pending_never_below_zero No parent's count of pushes on their way goes below 0
======================== =====================================================

Timing
------

The scheduler alone at full size was synthesized at the slow corner with the
project's constraints (every port has 40% of the 2,222 ps period outside the
unit):

.. code-block:: sh

   printf -- '-f rtl/common.f\n-f rtl/sched.f\n' > build/sched.f
   make synth TOP=stm_sched TOP_LIST=build/sched.f SYNTH_UNITS="u_groups u_queues"

============ ========= =============== ======= =========== =======
Level        Slack     Layout estimate Failing Flip-flops  Macros
============ ========= =============== ======= =========== =======
``u_groups`` -360.1 ps met             3,651   25,776      208
``u_queues`` -293.2 ps met             2,387   28,803      464
============ ========= =============== ======= =========== =======

The worst paths run from the list state that a look reads, through the head
node that it names, to the address of the node RAMs read in the same stage
(stage 2 or 4), and on through the banked RAM wrapper's bank choice. A head
that a pick popped one cycle before comes from the link RAM's read data, so
the path runs from one RAM's read data to another RAM's address. The decision
loops close in the layout estimate, whose worst path over both levels has
+64.9 ps. Runs of other states of this design gave between -109.8 ps and
-601.9 ps for ``u_groups``, so small changes move the worst path by a lot.
The figures predate the shift of lone children, the second list of each look
and the group level's twin list state banks, which hold 96 macros where the
banked ones held 48. In the full ``make synth`` with all of them the
scheduler's worst path runs inside a twin list state RAM of the group level,
from its pending mark to the macro addresses (-826.5 ps), and the queue level's
list unit into its node RAM addresses is at -714.4 ps.

Shaping
-------

The scheduler counts cycles in ``now`` (48 bits, 0 after reset) and holds one
shaper per level (``stm_sched_shape``, with the tables ``QUEUE_SHAPE``,
``GROUP_SHAPE`` and ``PORT_SHAPE``). Every pick result charges the queue and
the group and port that the pick was made for, which the pick-context FIFO
keeps along with the three colors at the pick. An empty result charges 0
bytes. The committed bucket is charged only when the node was green at the
pick, and the color is the one of the node's last landing or evaluation.

A node's shaper permission is kept like its backlog, as two counts with one
writer each. The grant is written by the shaper's answers and the pick count
by the pick stage.

=========================== ==================================================
Event                       Grant
=========================== ==================================================
Landing                     Landed picks (this one included) + budget +
                            gain
Evaluation after a write    Landed picks + budget
Return from the wheel       Landed picks + 1, because the due time covers one
                            frame
``i_rst_n``                 ``BUDGET_MAX`` (63), because every bucket is off
Restart                     ``GRANT_RESTART`` (2), because every bucket that
                            is on is full and passes two frames at least
=========================== ==================================================

The budget of a landing counts the node's tokens after that charge in whole
maximum frames. The node's picks whose results came back after that charge
are still in the shaper, which lands them ``SHAPER_LATENCY`` (10) cycles after
the result, and their lengths are not in those tokens. The gain counts them by
their lengths. It is the number of those picks less their summed length in
maximum frames, rounded up, and it is 0 for a node with no such picks. A
charge FIFO of 16 entries (``stm_sched_charges``) keeps it for every charge
until its landing. Each entry keeps the room left in the last frame of its
node's later charges, and a new charge of the node adds one to the gain when
it fits in that room.

The grant - picks difference is therefore the budget less the frames that the
charged picks fill and less one frame for every pick whose result has not
come back. A node is pickable while it is 1 or more, which is the
specification's rule with the tokens rounded down to whole frames. Results
that come back between two landings of a node are counted as whole frames
until the second landing.

Queues and groups
~~~~~~~~~~~~~~~~~

A queue or group level keeps the grant in a RAM of its own (``u_grant``),
read with the node's counts in stage 2 or 4. The decision takes the grant
writes that the read missed, as it does for the arrivals. A pick that leaves
the difference at 0 takes the node off its list, like a pick that takes the
last descriptor, and a head that finds the difference below 1 leaves without
a pick. Both are reported to the level's hold unit (``stm_sched_hold``),
which marks the node held. An arrival at a held node does not activate it,
and the hold unit notes that the node has backlog.

The hold unit takes one event per cycle, in this order: a landing, the end of
an unlink, an evaluation, a wheel return, and a recheck. The wheel return and
the recheck wait while an event ahead of them is taken. Each event reads
the node's landed count, the budget and due time of its last landing or
evaluation, and the list it left, and writes the grant one cycle later. Picks
in flight are kept in a 64-entry FIFO in pick order, which the landings pop,
so the unit counts the picks of a node still in flight by comparing the FIFO
entries.

A group pick counts as a pick of its group only when its queue is picked. A
group pick whose queue level finds no queue is given back through the
group's return count, which the group decision adds to the grant.

============ ===================================================================
State        Meaning
============ ===================================================================
Idle         No backlog, and not held
Listed       In a class list of its parent
Held         Out of the lists for want of grant, with picks in flight. A landing
             that leaves the difference at 1 or more releases it, and a landing
             with nothing more in flight that leaves it at 0 parks it.
Parked       On the level's wheel with the due time of its last landing or
             evaluation, with or without backlog
Unlinking    Parked, and an evaluation arrived. The node leaves the wheel at a
             found unlink or at its return, whichever comes first, and is then
             released with the evaluation's grant or parked again with its due
             time.
============ ===================================================================

A released node with backlog is pushed through a FIFO of its own that the
activation port serves after relists, or straight to the port's staging
register when that FIFO is empty and no relist or walk push waits. It joins its parent of now in the class
of its settings of now, as an arrival does: a queue under the group that the
queue-to-group map gives, a group under its port, and both in the class that
the parent's mode and the node's priority or color choose. The level reads
the priority from a copy of the priority RAM of its own, and takes the parent
and the mode one cycle after the release, when the node already counts as
listed, so a write of the release's own cycle is seen and a later one walks
the node. A released node without backlog becomes idle with its grant, and
its next notice activates it.

A head that leaves for want of grant with nothing in flight, which happens
after an evaluation lowered its grant, gets no landing. The hold unit then
rechecks it from a 16-entry FIFO and parks it with the due time of its last
landing or evaluation, or releases it.

A group whose queues are all held or parked is no eligible backlog for its
port. The queue level counts, per group, the pushes on their way into the
group's lists, from their FIFO entry until the list's busy flag is set. A
group decision that finds no busy list and no push on its way for the group
takes the group off its port's list without a pick, which costs that offer,
and the group's arrivals then do not list it. Once a queue of the group is
listed or on its way, the group is pushed like a released group, at most one
per cycle and after the hold unit's releases. A port whose groups are all
held or set aside in this way drops out of ``o_port_backlog``.

Every event other than a landing waits for a cycle without one, and under
one pick per cycle such a cycle comes only when picks pause. The hold unit
pauses new picks while 8 or more rechecks or parks are queued. Each waiting
event also counts the cycles that it loses to landings, and a group change of
a held queue counts the cycles that it loses to holds. Once a count reaches
32 (``EVENT_WAIT``), picks stop until that event is taken. At most
``PICK_DRAIN`` (4) picks or holds follow the registered stop, and at most
``FLIGHT`` (64) picks are in flight, so no more than 68 landings follow the
stop. With the cycle that registers the stop, an event loses at most
32 + 1 + 68 = 101 cycles. The limits below are proved in this way and checked
by assertions.
An evaluation counts no cycles while it waits out an unlink, because the end
of that unlink has a count of its own.

============= ================================= =========================
Event         Cycles lost at most               Assertion
============= ================================= =========================
Unlink end    101 to landings                   ``resolve_taken_in_time``
Evaluation    101 to landings                   ``eval_taken_in_time``
Wheel return  101 to landings                   ``return_taken_in_time``
Recheck       101 to landings                   ``recheck_taken_in_time``
Group change  37 to holds                       ``move_taken_in_time``
============= ================================= =========================

``picks_stop_at_hold`` checks ``PICK_DRAIN``. A park leaves its FIFO for the
wheel whenever the wheel takes it and no unlink is being sent, so it never
waits for landings.

A shaper evaluation is taken in the first cycle without a landing, unless an
unlink is in progress, the evaluation before it is in stage 1, or the park
FIFO has fewer than two free entries. Every landing comes exactly
``SHAPER_LATENCY`` cycles after its charge, so the unit keeps a line of the
charges on their way and knows the landings of the next 10 cycles. When an
evaluation or the end of an unlink waits and the line shows no gap, the unit
pauses exactly one pick. The pick's missing result enters the line as a gap,
and the event takes the landing gap that follows unless an event ahead of it
does. If no gap enters the line within 16 cycles of the pause
(``GAP_RETRY``), the unit pauses one more pick. A datapath that keeps picks
of its own can answer the paused pick without a gap, and the stop then brings
the gap.

In the scheduler testbench the landing gap of the paused pick comes 24 cycles
after the evaluation arrives, before the stop of the 32nd lost cycle, so a
shaper write under traffic costs one pick. A queue or group parked on the wheel whose peak bucket is
turned off while a sibling is picked in every cycle is picked again 69 cycles
(a group 71 cycles) after the write (``sched queue_rewrite_busy``,
``sched group_rewrite_busy``). The shaper table starts a write only with room
in its two-entry evaluation FIFO and pushes the evaluation 42 cycles after the
start, so an evaluation taken within 42 cycles never holds up the next write.
The limit of 101 cycles lies above that, so a write that closely follows
another can still wait for room.

Ports
~~~~~

A port is pickable while the grant exceeds its picks plus the looks of its
offers still in the pipeline, and it is not on the wheel. An offer of a port
that is not pickable is answered not taken, and ``o_port_backlog`` leaves the
port out. A look that ends without a pick is never counted, so an abandoned
group pick leaves nothing behind. Port states, grants and due times are
flip-flops in ``stm_sched_shape``.

========== ===================================================================
State      Meaning
========== ===================================================================
Open       Pickable, or waiting for the landings of its picks in flight
Parked     No picks in flight and grant not above the picks. It is parked
           with the due time of its last landing or evaluation, whether or
           not it has backlog.
Unlinking  Parked, and an evaluation arrived. An unlink was sent, and the
           port leaves the wheel at a found unlink or at its return,
           whichever comes first. The return then grants nothing beyond the
           evaluation.
========== ===================================================================

When a port leaves the wheel with its grant still not above its picks, it is
parked again with the evaluation's due time. Only one unlink is outstanding at
a time, and unlinks go before parks.

Results
~~~~~~~

============================ ====================================================
Test                         Result
============================ ====================================================
``sched port_rate``          1,113,850 bytes in 100,000 cycles at a peak rate of
                             40 Gb/s, against 1,111,111 (0.25% above)
``sched queue_rate``         1,114,802 bytes of a 40 Gb/s queue in 100,000
                             cycles, against 1,111,111 (0.33% above)
``sched group_rate``         1,113,850 bytes of a 40 Gb/s group over two
                             queues in 100,000 cycles (0.25% above)
``sched port_rewrite``       A port parked for about 33 million cycles is picked
                             again within 2,000 cycles of a faster rate
``sched queue_rewrite``,     The same for a queue and a group (267,264 bytes in
``sched group_rewrite``      the 2,000 cycles after 100 Gb/s is written), and a
                             rewrite to 1 Gb/s that leaves the node without
                             budget gives its next pick at the due time
                             (33,202 cycles after the write, due after 33,178)
``sched port_unpickable``    A rewrite that leaves an idle port without budget
                             parks it, and its next pick comes at the due time
``sched port_unlink_race``   Rewrites around the return time give found
                             unlinks and returns before, with and after the
                             unlink's answer
``sched shaped_green``       A red queue of a shaped group gets no pick while
                             the green one has committed tokens left
``sched full_queue_crowd``   160 queues at 1 Gb/s due in the same cycle are
                             picked again 58 to 369 cycles after it
``sched shaped_rotate``,     Under a 40 Gb/s port a queue (or group) with a
``sched port_shaped_rotate`` committed 30 Gb/s sends 1,935,360 bytes in
                             200,000 cycles beside a sibling that turns red
                             (committed floor 1,666,667, model 1,916,667),
                             and the red sibling sends 285,696
``sched rejoin_group``,      A queue parked at 10 Gb/s after 3 of 8 frames moves
``sched rejoin_port``        to a group on port 1 (or its group moves to port 1)
                             under an SP parent. It gets no pick while a sibling
                             of a higher class is busy, and its other 5 frames
                             leave on port 1 once the sibling is empty
``sched rejoin_priority``,   A node parked under an SP parent after 3 of 6 frames
``rejoin_group_priority``    is raised from priority 5 to 0, above a busy
                             sibling of priority 3, and is picked again 1,220
                             (group 1,219) cycles after the write. Its other 3
                             frames leave while the sibling stays busy
``sched random_held``        Random traffic, table writes and group changes for
                             30,000 cycles with peak buckets on 16 queues and
                             every group. 2 group changes found their queue
                             held in seed 1, and 9 in seed 2 with 10% of RAM
                             writes refused
``top shape_400g``           A 400 Gb/s port shaper holds the port to its rate
``top shape_every_cycle``    A 216 Gb/s queue of 64-byte frames makes 0.9915
                             frames per cycle over the first 80% of the time to
                             its first park, where 0.99 is wanted
``sched shaped_alone``,      A lone queue (or group) with a committed 32 bytes
``sched port_shaped_alone``  per cycle under a shaped parent changes color 84
                             times and class 11 times in 4,000 frames of 64
                             bytes, and every offer is taken (1.0000 picks per
                             offer, 0.998 wanted)
``sched shaped_lone_green``, A red lone queue (or group) turns green and
``port_shaped_lone_green``   shifts to class 0 at its next rotation. With a
                             green sibling of 9,216-byte frames backlogged, it
                             makes 994 (group 993) of the 1,000 picks of the
                             window, and 0.9998 picks per offer
============================ ====================================================

Limits
------

* The budget of a landing is rounded down to whole maximum frames and the
  lengths of the picks charged after it are rounded up, so a node can be held
  back by up to one maximum frame of tokens earlier than the specification's
  rule holds it. The remainder of the shaper's level in bytes, passed with the
  landing, would remove this.

* A child that moves through the FIFO is in no list until its push lands,
  three or more cycles after the pick. A lone child moves in this way when an
  activation is pushed in the cycle of its rotation, and a look of its parent
  meanwhile finds nothing. When the child is a group, its pick answers with
  nothing left, so the pacer offers the port again before that answer only
  when no other port qualifies. When a move leaves its class empty and no
  other class of the parent holds a child, the looks until the push lands find
  nothing and are not taken.

* A group whose queues are all held or parked leaves its port's lists when a
  pick next reaches it, which costs that offer, and an arrival of a held queue
  can list its group again for one such offer.

* The hold unit takes one event per cycle with landings first, and stops the
  picks of the whole scheduler once an event has lost 32 cycles to landings.
  The stop lasts until the datapath has answered the picks in flight, up to
  the next landing gap. An evaluation's wait beyond its lost cycles includes
  an unlink in progress, whose answer the wheel gives without a bound of its
  own while its RAMs refuse writes.

* An evaluation reaches the scheduler a few cycles after the shaper
  acknowledges the write, so a pick in those cycles still uses the old grant.

* The shapers have no hold, so a charge is lost if a shaper RAM refuses a
  write. The unit bench refuses no writes of the shaping units' RAMs.

* A node's color at a pick is the one of its last landing, so every pick in
  flight of a green node charges the committed bucket. Committed debt can
  therefore reach one frame per pick in flight, not one frame.

* The offer check of stage 0 reads the grant, pick and look counts of the
  offered port in the same cycle. The grant writes of the hold units reach the
  decisions of stages 3 and 5 in the cycle they are made, and the hold unit
  compares a node with its 64 picks in flight in one cycle. These paths have
  not been synthesized.

* ``sched port_unlink_race`` has not produced a return in the very cycle of
  the unlink's answer, although the logic takes it like a return before the
  answer. The queue and group levels have no such test.

* A walk takes every second look slot of its level from the other parents
  (``sched walk_share``: 0.50 picks per cycle for the other group of the
  port), and notices are paused for the whole walk.

Soft reset
----------

The restart input (``i_restart``) clears the datapath state of both levels,
the three shaping units and the two hold units, and keeps the configuration.
The pipeline registers, the pick-context FIFO, the walks, the blocks, the
grants and the parked flags are cleared in the restart cycle. Then the
datapath memories are swept again: the list states, the notice and pick
counts, the DWRR deficits, the refund and landed counts and the three wheels.
The priorities and quanta, the queue-to-group map, the group and port modes
and ports, the layout and its shadow, and the shaper settings keep their
values. ``o_init_done`` is low from the cycle after the restart until every
sweep has ended, which took 4,099 cycles at full size in ``sched
full_restart``.

The shaper sweep rewrites only the state words. It reads the settings of each
node one cycle before it writes the node's state, sets the tokens of a bucket
that is on to its burst and those of a bucket that is off to 0, and stamps the
word with the current time. The cycle counter of the shapers keeps running, so
every settings base is older than the new state word and the wheels start
from the current time.

No offer or notice may arrive during the sweep, as after ``i_rst_n``
(assertion ``offers_after_init``). The pacer makes no offer then, because the
register block holds the datapath ready low until every unit has ended its
sweep, and the buffer manager sends no notice during its own sweep. The top
soft reset tests run with this assertion. The soft reset waits until every
offered pick has come back, so no result arrives during the sweep either.

The grants start at ``GRANT_RESTART`` after a restart, so a node passes no
more than a full bucket of the smallest burst before its first landing, which
then grants the budget of its own bucket. The queue and group levels sweep
their grant RAMs with ``BUDGET_MAX`` after either reset and store every grant
XORed with a key that is set by the first restart, so the swept words read
back as ``GRANT_RESTART``. A node whose bucket is off, or larger than the
smallest, is held for the landing of its second pick once after a restart.

The node colors are kept over a restart. A node keeps the color of its last
landing before the restart until its first landing after it, so a node that
was red because its committed bucket ran out is served as red for one pick
although its bucket is full again.

``sched restart`` checks that no pick is made after a restart until a new
notice, that the DWRR shares and the table contents are kept, and that a
queue whose peak bucket ran out before the restart passes a full burst after
it.
