Ordered release
===============

``stm_order`` issues tickets, holds every outstanding ordered ticket in a
reorder buffer (ROB) and releases the completed descriptors of each flow in
ticket order to the buffer manager. Completions of unordered tickets bypass the
ROB and go straight to the enqueue output. An ordered ticket that is not
completed in time is skipped by the stuck-ticket timeout. The unit is built
from these modules:

===================== ==========================================================
Module                Contents
===================== ==========================================================
``stm_order``         Initialization sweep, ticket issue pipeline, completion
                      tag stage, per-flow RAMs, now-serving cache, FLOW table
                      access, output queues, counters
``stm_order_rob``     Entry flip-flops, tag match, ordering stage, ready list,
                      release, descriptor RAM
``stm_order_wbuf``    Small write queue in front of a RAM write port, with a
                      lookup of the newest queued write to an address and, for
                      the issue RAM, the hot record of a busy flow
``stm_order_tick``    Age tick of ``interval / 16`` cycles, at least one cycle
``stm_order_list``    Registered front of the ready list or the skip list: the
                      first three entries, the successors of the first two,
                      the count and its flags, and the list link writes
``stm_order_hold``    Table of timed-out ticket ranges, the request hold and
                      the room check for timeouts
``stm_order_restart`` Ranges of the ordered tickets open at a restart, one per
                      flow, with their lifetime count
===================== ==========================================================

``stm_order_pkg`` holds the per-flow record types and the two window
functions (ticket mode and late test).

Flow ids are taken modulo ``FLOWS``. At the full size this is the identity.
At reduced sizes flows that alias share one set of counters, so a testbench
at reduced size must use flow ids below ``FLOWS``.

Pipelines
---------

The ticket and completion paths each take one transfer per cycle. The
release path takes one ticket per cycle for the whole block. All three meet
on the entry flip-flops at one clock edge, which is the ordering point of
every flow.

========= ===================== ==============================================
Stage     Path                  Work
========= ===================== ==============================================
I0        Ticket issue          Accept the request (or a FLOW table slot),
                                read the issue RAM
I1        Ticket issue          Forward from the write queue, park a request
                                that must wait, take the next
                                ticket, decide the ticket's mode, take the
                                offered free entry, queue the record write
I2        Ticket issue          Allocate the entry and link it behind the
                                flow's previous entry (ordering point)
I3        Ticket issue          Ticket response on ``o_tkt_rsp_*``
C0        Completion            Accept, read the mode RAM and the restart
                                range
C1        Completion            Look up now-serving, the hold table and the
                                restart range, route by ticket mode, match
                                the tag {flow, ticket} against every entry,
                                encode the descriptor (SECDED)
C2        Completion            Classify and set ``complete`` (ordering
                                point), queue the descriptor write, or push
                                an unordered descriptor to its output queue
T0        Timeout               Find the lowest expired incomplete head in
                                each group of 32 entries, leaving out the
                                picks in T1 and T2
T1        Timeout               Pick the lowest group
T2        Timeout               Recheck the pick and mark it timed out
                                (ordering point)
R0        Release               Pop the ready or skip list, free the entry, set
                                ``head`` on the successor, write now-serving,
                                read the descriptor RAM (ordering point)
R1        Release               Take a queued write over the RAM word, decode
R2        Release               Push to the ordered output queue
O         Output                Load ``o_enq_valid``/``o_enq_desc``
========= ===================== ==============================================

The ticket response is registered in I3, three cycles after the transfer
(``TICKET_LATENCY``).

Memories
--------

=================== ============================ =========================================
Array               Entries x bits               Contents
=================== ============================ =========================================
Issue RAM           ``FLOWS`` x 36               Next ticket (12), last entry (10),
                                                 switched (1), mode (1), boundary (12)
Hot issue record    1 x 49                       valid, flow (12), record (36), in
                                                 the issue write queue
Mode RAM            ``FLOWS`` x 14               Copy of switched, mode and boundary for
                                                 the completion path, written through a
                                                 six-entry write queue
Now-serving RAM     ``FLOWS`` x 12               Ticket after the last one released
Now-serving cache   4 x 25                       valid, flow (12), now-serving (12)
Live-value tables   3 x ``FLOWS`` x 1            Live copy of each word of the issue,
                                                 mode and now-serving RAMs, on the
                                                 macro mapping only
Descriptor RAM      ``ROB_ENTRIES`` x 72         Descriptor with SECDED (64 + 8)
Entry flip-flops    ``ROB_ENTRIES`` x 55         valid, complete, head, skip, timed out,
                                                 link valid, link (10), flow (12),
                                                 ticket (12), ready-list link (10), age (5)
Wait buffer         2 x 12                       Flows of the parked requests
Hold table          ``HOLD_RANGES`` x 66         valid, flow (12), first (12), last (12),
                                                 next ticket with and without an issue
                                                 (2 x 12), age (5)
Restart range RAM   ``FLOWS`` x 25               valid, first (12), last (12) of the
                                                 tickets open at the last restarts, read
                                                 by the completion path
Restart start RAM   ``FLOWS`` x 13               valid, first (12), read by the issue
                                                 path
=================== ============================ =========================================

All RAMs are ``stm_ram_1r1w`` instances. The skip bit is kept in a flip-flop
rather than in the descriptor word, so a skip never touches the RAM and the
word stays at 72 bits.

On the macro mapping a bank of single-port macros takes one read or one
write per cycle, and any flows can share a bank. The issue, mode and
now-serving RAMs take a read and a write in the same cycle for any two flows,
so they set the wrapper's ``TWIN`` option. Each of them is then built from two
copies of the banked macros and a live-value table of one flip-flop per flow
that names the copy holding the flow's current word. A read enables its bank
in both copies and takes the live one. A write waits one cycle in a stage
register and then goes to the copy that the read of that cycle leaves alone,
which becomes the live copy of its word. A read of the staged word is served
from the stage. The RAM therefore takes every write at once, whatever banks
the flows fall in, and its reads keep the latency of one cycle. The restart
range and start RAMs stay on one copy of the banked macros, because only the
restart sweep writes them, while neither port takes a transfer.

Two small stores save RAM accesses of a busy flow:

* The issue write queue keeps the record of a flow that is pushed in two
  consecutive cycles in a hot slot. Further pushes of that flow rewrite the
  slot and queue nothing, and the I1 lookup and the I0 read skip find it
  there. The record is queued when another flow pushed back to back takes the
  slot, and written to the RAM once the queue is empty and a cycle has passed
  without a push.
* Now-serving is looked up in C1, where the flow comes from a register. A
  four-entry cache serves the flows of recent lookups without a RAM read, and
  takes every now-serving write to a cached flow, so it never holds a stale
  word. The RAM is still written on every release. A lookup that misses fills
  the oldest entry one cycle later, and a lookup of the flow being filled is
  served from the fill.

The sweep writes zero to every flow of the three per-flow RAMs, one flow per
cycle (``FLOWS`` cycles at most). It then raises ``o_init_done``. The ROB
flip-flops are cleared by ``i_rst_n`` directly. Both readies stay low until
the sweep is done and ``i_datapath_ready`` is high.

Normal operation
----------------

Ticket issue
~~~~~~~~~~~~

A request reads the flow's issue record. The ticket is the record's next
ticket, and its mode follows the boundary rule of the interface specification.
An ordered ticket takes the free entry that the ROB offers in I1. The ROB
chooses it at the edge before, as the lowest entry that is invalid and was not
offered in that cycle or the cycle before, so the choice starts from registers
and the offered entry is never taken twice. The entry offered two cycles back
is the one that I2 allocates, and it is left out whether or not it was taken,
so the allocation does not reach the 1,024 candidates. The search
is a binary tree over the 1,024 candidates. Because the choice is a cycle old,
an entry freed in the last cycle is not offered yet, and the offered entry is
not always the lowest free one. The reserve of four entries in the ready
leaves at least three candidates whenever a request is in I1. The record is
written back with the next ticket incremented and, for an ordered ticket, the
new entry as the flow's last entry.

In I2 the new entry is marked valid with tag {flow, ticket}. If the flow's
last entry is still valid and holds {flow, ticket - 1}, the new entry is
linked behind it. Otherwise the predecessor has been released (or was
unordered), and the new entry starts as the flow's head.

The issue RAM is not read in I0 when I1 will take the record from the write
queue. That is the case when the queue holds a write of the flow, or when the
request follows a ticket of the same flow in I1. That ticket either queues
the flow's record or waits, and then the new request is parked and reads the
RAM again at its retry.

``o_tkt_ready`` is low while fewer than four entries are free after the
claims of requests in I1 and I2, while the issue or mode write queue could
overflow, in the one cycle a FLOW table access takes the I0 slot, and while
the wait buffer holds a request. All of these are registers, so the ready
depends on no input.

Waiting requests
~~~~~~~~~~~~~~~~

A request in I1 must wait when the hold table covers its ticket (see Hold of
timed-out tickets), when its ticket is the first one held from a restart (see
Soft reset), or when its flow's boundary is in force, the ticket is
2,048 or more past it and an old ordered ticket is still outstanding (see
Boundary retirement). The request is then not issued. It is parked in the
two-entry wait buffer, and so is the request taken in I0 in the same cycle,
which is squashed on its way to I1. The buffer keeps request order. While it
is not empty, the port takes no request, and its oldest entry is retried
through I0 whenever no retry is in I1, so a retry takes every other I0 slot.
A retry that must still wait stays in the buffer, and one that passes leaves
it. A FLOW table access takes the I0 slot ahead of a retry.

A ticket that waits is issued with the same number later, so the hold
table's copy of the flow's next ticket and the issue record follow only
issued tickets. The ticket's age starts at its retry, and its response comes
two cycles after it leaves I1.

Boundary retirement
~~~~~~~~~~~~~~~~~~~

A ticket at ``B + 2048``, issued while the flow's ``switched`` bit is set,
retires the boundary unless old ordered tickets are outstanding. That is the
case when the flow is unordered and its last entry is still valid, belongs to
the flow and holds a ticket in the half window before ``B``. Such an entry is
an ordered ticket before the boundary. The request then waits (see Waiting
requests) until that entry has been released, so no ticket is ever issued in
the old mode 2,048 or more past ``B``. The retiring ticket itself already
takes the current mode. The issue record is written back with
``switched`` cleared, and in I2 the cleared record is pushed into the mode
write queue, where the completion path finds it (C1 looks up the queue and the
last write that reached the RAM ahead of the RAM word). A completion of the
retiring ticket reaches C1 at least four cycles after I1, so it always sees
the retirement.

A FLOW table write pushes its record into the same queue in its C0 slot. A
retirement in I2 takes the queue first, and the table write waits a cycle.
The two never concern the same flow, because a write leaves the flow at
distance 0 from its new boundary.

A new ordered entry is linked behind the flow's last entry whenever that entry
is still valid and belongs to the flow. The last entry always holds the flow's
newest ordered ticket.

Completions
~~~~~~~~~~~

In C1 the completion is looked up in the hold table and in its flow's restart
range, and its ticket's mode is computed from the mode RAM copy. A
completion of an ordered ticket, or of a ticket that the hold table
remembers, goes to the ROB whatever the mode says, so a late completion of a timed-out ticket never passes to admission as
unordered. There it is compared with every entry tag. The match vector is registered,
and in C2 it is masked with the current valid bits. An entry that matched in
C1 cannot change its tag by C2, because a released entry stays free for at
least one cycle, so the masked vector is exact.

========================= ===============================================
C2 result                 Action
========================= ===============================================
Held ticket               Late: dropped, counted, reported
Match, not complete       Accepted: set ``complete`` and ``skip``, queue
                          the descriptor write, count ``completions``
Match, timed out          Late: dropped, counted, reported
Match, complete           Duplicate: dropped, counted
No match, late window     Late: dropped, counted, reported
No match, otherwise       Out of window: dropped, counted
========================= ===============================================

The rows are checked from the top, so a held ticket is late before the
entry tags are considered. An ordered ticket of a restart range counts as
held.

A completion is late when ``(S - t) mod 4096`` is from 1 to 2,048, where
``S`` is the flow's now-serving ticket. ``S`` is looked up in C1, in the
now-serving cache or the RAM. A release that writes ``S`` in C1 is forwarded
from a register that keeps the last write, so ``S`` in C2 is exact. A ticket that the
hold table still covers is late whatever its mode and window, because it timed
out and its number has not been issued again. Every rejection also pulses
``o_reject_evt``.

An unordered completion is pushed to the unordered output queue in C2, or
counted as a skip and dropped. ``o_cpl_ready`` is low when the unordered
queue or the descriptor write queue could overflow with the completions
already in C1 and C2, during the sweep, and in the cycle of a FLOW table
access. It never depends on ROB space.

Release
~~~~~~~

An entry is releasable when it is valid, ``head`` and ``complete``. Releasable
entries are kept in a ready list, a linked list threaded through the entries'
ready-list links, in the order in which they became releasable. At most two
entries join per cycle: an accepted completion of a head entry, and the
successor of the entry released in that cycle when the successor is complete
or is completed in that same cycle. Release pops the list head. Timed-out
heads wait in a second list, the skip list (see Timeout).

Each flow has at most one releasable entry (its head), so first-ready
first-served is round robin over the flows with releasable tickets. A flow
waits at most one release per other flow that was ahead of it, and the
release never idles while the list is non-empty. One flow whose completions
arrive in order releases one ticket per cycle, because its successor joins
the list in the cycle its predecessor leaves. This replaces a 1,024-entry
round-robin pick.

Each list keeps its front in registers (``stm_order_list``): the first three
entries, the flow successor of the first two with its valid bit, and the tail.
The release takes the first entry of one list and its successor straight from
these registers. A pop moves the second entry and its successor up, moves the
third entry up and reads its successor from the links, and reads the new third
entry from the list links. Each of these reads is indexed by a register. A
push fills the front when the list is short, and the successor of each entry
that can be pushed (the completion in C2, the timeout pick and the released
entry's successor) is read from the links at its register index before the
push choice selects among them. A link written by the allocation in the same
cycle is taken over the stored one, entry by entry, before the fill. Nothing
that the release step chooses in a cycle indexes a 1,024-entry array in that
cycle.

The list links are written one cycle after the push, from registers, so the
push decision drives no write enable of the 1,024 links directly. The read of
the third entry's link takes a pending write over the stored link. The list
flags (one to four entries) are selected by the push count from compares of
the present count, so no adder lies between the push and the flags.

A release frees the entry, writes ``S = t + 1`` to the now-serving RAM and
reads the descriptor RAM. A skip is counted and reads nothing. A released
descriptor reaches the ordered output queue two cycles later. Release
stalls when the now-serving write port refuses a write, when a FLOW table
write holds that port, and when the ordered output queue could overflow.

The enqueue output is a register loaded from the ordered and unordered output
queues. When both hold a descriptor they alternate. ``o_enq_valid`` and
``o_enq_desc`` are held while ``i_enq_ready`` is low.

Hazards
-------

============================================= ===============================================
Case                                          Resolution
============================================= ===============================================
Requests of one flow in consecutive cycles    The issue record is taken from the write queue
                                              (and the write that reached the RAM in the
                                              previous cycle) ahead of the RAM word.
Completions of consecutive tickets in         ``complete`` and ``head`` are flip-flops set at
consecutive cycles, in any order              one edge, and the ready list takes whichever
                                              event makes the entry releasable.
Completion of an entry in the cycle its       The successor joins the ready list in that
predecessor is released                       cycle and is released in the next one.
New ticket while its predecessor is released  The link is not written, and the new entry
                                              starts as head. Now-serving is written with
                                              its ticket in the same cycle.
Link written while its entry is the next      The successor register takes the allocated
release                                       entry over the stored link.
Duplicate of a ticket being released          The entry is still valid and complete in C2,
                                              so it is a duplicate.
Descriptor write still queued at release      The release reads the write queue in R0 and
                                              takes its newest word over the RAM word.
Completion and timeout of one entry in one    The completion is accepted and the mark is
cycle                                         dropped, in both the picker and the
                                              successor path.
Completion after the mark, before the         The timed-out bit turns the match into a late
release                                       completion.
Timeout pick that is two cycles old           T2 rechecks valid, head, complete and expired
                                              on the present bits.
Retirement and mode write in one cycle        The retirement is queued first and the table
                                              write waits one cycle.
Completion of a held ticket of an unordered   The hold lookup in C1 sends it to the ROB,
flow                                          where it is late.
Mode write while a timeout of its flow is     The hold table counts the range being
recorded                                      recorded, and the write is refused.
Request of the same flow behind a waiting     It is parked behind the waiting one and
request                                       retried after it, so both keep their order.
RAM write refused                             Issue and descriptor writes wait in small
                                              queues that gate the readies. Now-serving and
                                              mode writes are made only when the port is
                                              ready.
Skip at ticket 4,095 followed by ticket 0     Tickets are compared as 12-bit tags, and the
                                              link is followed whatever the value.
============================================= ===============================================

FLOW table access
-----------------

A FLOW table command is carried through both pipelines so that it is ordered
with the traffic. It takes one I0 slot, where it reads the issue record with
the same forwarding as a ticket. In I1 the mode write is decided:

* A write of the mode the flow already has is accepted and changes nothing.
* A change is refused with ``error`` while the flow's previous boundary is
  still in force (its ``switched`` bit is set), whichever way that write
  switched the mode, and while the hold table has a range of the flow or is
  recording one in that cycle. This is the ``pending`` field.
* Any other change is applied. The boundary becomes the flow's next ticket
  at that point of the ticket stream.

Refusing only while ordered tickets before the boundary are outstanding is
not enough. After a switch to ordered and straight back, an unordered
completion from before the first boundary would be judged against the second
one and dropped as late. A range that spanned a mode write would likewise
hold tickets of both modes.

The command then takes one C0 slot, in which it writes the mode RAM copy and,
for a flow that becomes ordered, writes ``S = B``. A completion accepted
after that slot sees the new mode, and a ticket issued after the I0 slot has
its response at least three cycles later, so no completion of a new-mode
ticket can see the old mode. A read returns mode, pending, next ticket,
now-serving and the boundary. Because ``o_cpl_ready`` is low in the C0 slot,
C1 is empty in the next cycle, and the read looks up now-serving there. The
lookup sees every write up to the C0 slot, and the reply follows one cycle
later. An index at or beyond ``FLOWS`` is
answered at once with ``error``. A command that arrives during the sweep waits
for it.


Timeout
-------

``stm_order_tick`` divides ``TIMEOUT`` by 16 (at least one cycle) and ticks
once per period. Each entry has a 5-bit age that is loaded at allocation with
the ticks seen in I1 and I2, steps at every tick while the entry is incomplete
and stops at 17. An entry counts as expired from the cycle of its 17th tick.
``TIMEOUT`` = 0 clears the expired bits, so nothing is skipped.

The picker finds the lowest valid, ``head``, incomplete and expired entry in
two registered steps: the lowest candidate of each group of 32 entries (T0),
then the lowest group (T1). An entry stays incomplete until T2 marks it, so T0
leaves out the entry that T1 is choosing and the one in T2, and the picker can
mark a different head every cycle. In T2, at the ordering stage, the pick is
checked against the present bits. It is marked unless it has become complete,
and a completion accepted for it in the same cycle wins. A marked entry gets
``complete``, ``skip`` and ``timed out`` and joins the skip list at once,
because it is a head. It is released as a skip from the next cycle on.

A release whose successor is already expired and not completing marks the
successor in the same edge that makes it head, and the successor joins the
skip list there. A flow whose engine died therefore loses a ticket every
other cycle or faster once the first has expired, without the picker.

The skip list is threaded through the same links as the ready list, because an
entry is on one list at most. A pick and a successor mark can join it in the
same cycle, so the links take four writes per cycle (two per list). While both
lists hold entries, the release alternates between them. The entry to release
is chosen at the edge before, from the next heads of both lists, together
with its successor, so the release step starts from registers as it would
with one list. A timed-out head therefore waits for at most one
ordinary release per skip ahead of it, however long the ready list is, and a
dead flow still leaves every other release to the live flows. The picker marks
an expired head two cycles after its 17th tick, and the timeout report follows
two cycles later when nothing else is waiting. Heads that expire together are
marked one per cycle, lowest entry first, and are skipped at least every
other cycle.

A completion that matches a timed-out entry before its release is late, not
a duplicate. The release of a timed-out entry counts ``timeouts`` instead of
``skips`` and drives ``o_timeout_valid``, ``o_timeout_flow`` and
``o_timeout_ticket`` in the next cycle. Every late completion drives
``o_late_valid``, ``o_late_flow`` and ``o_late_ticket`` the cycle after C2.

Hold of timed-out tickets
~~~~~~~~~~~~~~~~~~~~~~~~~

``stm_order_hold`` keeps ``HOLD_RANGES`` ranges in flip-flops (64, and 16 in
the reduced instance of the unit benches). A range holds a flow, the
first and last ticket of a run of timed-out tickets, a copy of the flow's next
ticket and a 5-bit age in ticks of ``ENGINE_LIFETIME / 16`` cycles. Each
reported timeout is recorded as follows:

* It extends a range of its flow when it is 1 to 16 tickets past the range's
  last ticket and less than 1,024 past its first. The age restarts.
* Otherwise it takes the lowest free range.
* With ``ENGINE_LIFETIME`` = 0 it is not recorded.

A timeout is recorded in two steps. In the cycle after its report the range is
chosen, and in the next cycle the chosen range is written. The choice compares
the ticket with every range that is not being written, and on its own with the
record in its second step, which it joins in that record's range. The range
being written is not free. A range chosen for a join that ends in between is
started afresh. A mode write in I1 counts
both records in flight as ranges of their flows.

A free range is always there, because the ROB marks a timeout only while the
table allows it. The table counts the marks that are not yet reported
(``pending``), up by the marks of each cycle (two at most, the picker's and the
successor's) and down by each report. It allows marks while the free ranges,
less one for each record in flight, are at least ``pending + 2``, registered at
every edge. Every mark therefore finds a range when it is recorded, even if
none of them merges. A mark that is not allowed leaves the head incomplete, and the
picker finds it again once a range has ended. A dead flow whose timeouts all
merge into one range is throttled the same way while the table is nearly
full, because a mark does not know yet whether it will merge.

A range ends at its 17th tick after the last ticket joined it. A late
completion leaves the range as it is, because an engine may still send a
second copy of it. The completion path looks up {flow, ticket} in every range
in C1 and registers the result for C2. A mode write in I1 compares its flow
with every range, and with the timeout being recorded in that cycle, to find
whether the flow is held.

The next-ticket copy follows every ticket issued from I1. A request in I1 must
wait when a range of its flow covers the copy, which is then its own ticket.
The range compare is made a cycle ahead, from the state each range will have
after the edge. That state depends on whether a timeout is recorded into the
range, and the record choice comes too late to select before the edge. The
compare is therefore made for the range kept, extended and started, the three
results are registered with the choice, and the choice selects among them
after the edge. The flow of the request is compared with every range in I0,
against the flow each range will have after the edge, so the request in I1
needs a registered select, an AND and an OR. A new range starts with the copy one
past its ticket. The copy can then lag the real next ticket, but both lie
outside the range, and the next ticket of the flow issued from I1 makes it
exact.

The issue from I1 is decided late, after the write queue lookup and the
boundary checks. The table therefore registers the next-ticket copy and the
three range compares both as if a ticket were issued and as if none were, and
a registered issue flag selects between them after the edge. The issue ends
at that one flag instead of at every copy. For the same reason the issue
write queue loads the record into its push slot in every cycle, and the push
only moves its count. The wait buffer likewise loads the request in I1 and the
one behind it in every cycle while it is empty, and a retry that issues steps
a head index instead of shifting the buffer. The ticket number cannot come round again before the range is
recorded, because the entry stays in the ROB until it is released and at most
1,024 ordered and 2,047 unordered tickets can follow it there.

Timing
------

The ROB is the largest and slowest part of the unit, so its timing is checked
with ``make synth-order``, which synthesizes ``stm_order`` alone at full size
with the constraints of the whole design. Slack is taken from the synthesis
report after mapping, per submodule (``u_rob``, ``u_hold``).

=============================================== ========= ========= =======================================
Release step                                    u_rob     u_hold    Worst path
                                                (ps)      (ps)
=============================================== ========= ========= =======================================
Successor read at the release choice, hold      -367.5    -261.6    ``i_gcfg`` timeout through the expiry
table with the waiting timeouts                                     and the release choice to the
                                                                    successor register
Registered list fronts                          -726.9    -55.5     ``i_gcfg`` timeout to the skip list
Enable and tick period registered               -30.1     -59.6     ``c2_entry_r`` through the push choice
                                                                    and the link bypass to the second
                                                                    successor
Per-entry link bypass, hold record in two       -64.0     -0.3      ``i2_pred_r`` through the link check
steps, list links written a cycle late                              of the allocation
Link check of the allocation from the I1        -117.8    +19.0     ``take_skip_r`` through the skip
probe                                                               pushes and the count adder to the
                                                                    list flags
List flags selected by the push count           +73.2     +21.8     ``take_skip_r`` to the ready list
                                                                    count
64 ranges instead of 16                         -16.0     -140.6    The range choice, behind the
                                                                    forwarding of the record in its
                                                                    second step
Record in its second step compared on its own   +103.1    +30.0     ``i1_flow_r`` through the hold to the
                                                                    wait buffer count (-20.7 ps, outside
                                                                    both)
Request flow compared with the ranges in I0     +83.0     +40.9     ``take_skip_r`` to the skip list count
Issue in I1 selecting the next-ticket copies    +93.9     +18.0     Range choice of the hold table
at the end
Issue registered, both next-ticket copies kept  +111.6    +180.1    ``take_skip_r`` to the skip list
                                                                    count
Push slot of the write queue and the wait       +58.4     +77.3     ``i_cpl_flow`` (port budget) to the
buffer loaded in every cycle                                        now-serving RAM enables (-43.1 ps,
                                                                    outside both)
Issue RAM read left out when I1 forwards,       -12.2     -118.3    Issue RAM read register through the
rotating drain of the per-flow RAMs                                 next ticket to the range compares
Now-serving looked up in C1 through its cache,  +51.3     +56.0     ``take_skip_r`` to the descriptor
hot issue record                                                    RAM's macro addresses
Ranges of open tickets at a soft reset          -153.9    -171.4    ``take_skip_r`` to the skip list count
                                                                    and the hold's ``mark_allow_r``
Twin issue, mode and now-serving RAMs           -108.3    -95.9     ``take_skip_r`` to the ready list count
                                                                    and the hold's ``mark_allow_r``
=============================================== ========= ========= =======================================

The figures move by tens of picoseconds between runs of nearly the same RTL,
and ``u_hold`` by more. Synthesized again with the same tools, the RTL of
the row before gave -152.5 ps for ``u_rob`` and +103.3 ps for ``u_hold``. The
row with the cache and the hot record met the clock after mapping (+13.9 ps).
With the ranges of open tickets the unit misses by 171.4 ps, with 323 failing
endpoints.

With the twin RAMs the unit misses by 348.4 ps, with 791 failing endpoints.
Three earlier forms of the twin wrapper gave -310.3, -364.7 and -428.6 ps. Its worst path runs from ``hist0_serving_r`` through the late check
of C2 to ``reject_r``, where synthesis left an inverter of fan-out 35
unbuffered (1.1 ns). The same endpoint had +326.7 ps to spare before. The
twin RAMs' own paths start at the input ports, which have the port budget of
889 ps. The read address picks one live bit of the stage's bank, which
chooses the copy for the write enables and rows, and looks up the live bit of
the read word for the registered read select. In the last run these miss by
up to 191.9 ps from ``i_tkt_flow`` (issue RAM write enables) and 233.5 ps from
``i_cpl_flow`` (mode RAM read select). Now-serving is looked up from a
register and has 327.9 ps to spare. At the top level ``i_datapath_ready`` is
an AND of three registered init flags. In the layout estimate the worst path
misses by 159.4 ps (``c2_entry_r`` to ``o_quiet``).

The twin RAMs hold 64 more macros than one copy of the banks, so the unit has
208 fakeram macros of 256 x 34 instead of 144 (76,021 instead of 52,630 µm²),
and 11,899 more flip-flops, nearly all in the three live-value tables of
4,096 bits.

The issue path and the request hold are checked with ``make synth`` on the
whole chip. The free entry was first found in I1 by a priority search over the
valid bits, with the entry allocated in I2 masked out. Synthesis built that
search as a chain through all 1,024 entries, from ``i2_entry_r`` to the record
written into the issue write queue. The range compares of the hold table were
made from the present range state in the cycle of the request, so the path
from ``i1_flow_r`` to ``o_tkt_ready`` held a 12-bit add, a subtraction and a
compare. The table gives the slack of each path before and after the changes
described under Ticket issue and Hold of timed-out tickets.

=============================================== ============ ============
Path                                            Before (ps)  After (ps)
=============================================== ============ ============
Into the issue write queue (``data_r``)         -7,537       -175
Into the free entry register                    n/a          +215
``i1_flow_r`` to ``o_tkt_ready``                -492         n/a
``i_tkt_flow`` to ``o_tkt_ready``               n/a          -5
``i_tkt_flow`` to ``o_tkt_ready`` (estimate)    n/a          -96
Range compares of the hold table                n/a          -155
Worst path of ``u_order``                       -7,537       -237
=============================================== ============ ============

A path marked n/a was not the worst path into its endpoint in that run.
Before the change the free entry path took the worst slack of the unit, and
synthesis did not work on the other paths of the unit, so their figures before
are not comparable. After it, the worst path into the issue write queue
starts at ``i1_flow_r`` and runs through the write queue lookup, the
mode decision and the probe of the last entry, and misses by 175 ps. The range
compares miss by 155 ps on the next ticket taken in I1, and the worst path of
the unit lies in the bank choice of the descriptor RAM. The port path from
``i_tkt_flow`` to ``o_tkt_ready`` is one flow compare per range, a select and
an OR, and it misses by 96 ps in the layout estimate because the request port
also drives the issue RAM address.

Soft reset
----------

The restart input (``i_restart``) clears the issue and completion
pipelines, the ROB and the output queues in one cycle. The hold table takes
only ``i_rst_n``. Its ranges, their next-ticket copies and the lifetime tick
carry on through the restart, so every range lasts its full lifetime and a
late completion that arrives after the soft reset is still found. The count
of marks not yet reported is cleared at the restart, because those marks
leave with the ROB entries. The buffer of waiting requests is kept as well,
because those requests have been taken and each must be answered. Their
retries start once the sweep has ended, ahead of new requests. By then the
ROB holds no ordered ticket of the flow, so a retry that waited for a
boundary retires it, and a retry whose number is still remembered waits
until its range ends. The sweep after the restart reads each flow's next
ticket from the issue RAM and its old now-serving ticket, and one step
later writes the next ticket into the now-serving RAM, one flow per cycle.
The issue and mode RAMs are not written, so the next tickets and the modes are
kept. ``o_quiet`` tells the register block that no ticket is left in the
issue pipeline or its write queues, no entry of the ROB can be released and
no completion or released descriptor is left on its way to the buffer
manager. The restart waits for it, because a write still queued would be
lost and the next ticket would go back, and because a release cut off
halfway would leave the counts of releases, skips and admissions apart.

The ROB entries that the restart clears may still be completed by their
engines, so ``stm_order_restart`` keeps the ordered tickets that were open,
one range per flow. In the same sweep step it writes the flow's range, from
the old now-serving ticket to the ticket before the next ticket (or before
the boundary, for an unordered flow whose boundary is in force), into two
RAMs, the range RAM for the completion path and the start RAM for the issue
path. A flow with no open ticket gets an invalid range. The step waits until
the now-serving RAM and both restart RAMs take their writes, and a RAM that
took its write while another refused is written again with the same word.
The sweep reads the old range through the completion read port of the mode
RAM, and the old now-serving ticket through the now-serving read port, past
the cache. Neither port takes a completion or a FLOW table read until the
sweep has ended. The cache is emptied at the restart and stays empty until
then, so it holds no entry from before the restart.

All ranges of a restart start together, so they share one lifetime count.
It runs 17 timeout ticks from the restart, which covers the expiry of every
ticket issued before it, and then 17 lifetime ticks. A restart while the
count runs starts it again, and each flow's range is then joined with the old
one, from the old first ticket to the end of the new open tickets. With
``ENGINE_LIFETIME`` = 0 the count does not start, and after ``i_rst_n`` it
does not run, so the initialization sweep leaves both RAMs alone. The ranges
take no room in the hold table, so a restart never waits for ranges and
loses none.

A flow's tickets after the restart start at the ticket past its range and
run towards it, so the first ticket of the range is the first one they can
reach. I1 therefore compares only that ticket with the next ticket, for both
sources of the record (the RAM word and the write queue) before the
forwarding select, and a match makes the request wait. The completion path
reads the range RAM in C0 beside the mode RAM, and in C1 a ticket within the
range that the mode copy calls ordered is remembered and is late in the ROB,
like a ticket of the hold table. A ticket that a retired boundary has made
unordered is admitted instead. The interface specification has the engine
return such a ticket before its flow is issued 2,048 further tickets, which
is before the boundary can retire.

The descriptor decoder flags single and double errors in R1. Both flags are
registered with the entry number in R2 and leave on ``o_ecc_rob`` (an
``stm_ecc_evt_t``) and in the ``ecc_single`` and ``ecc_double`` fields of
``o_cnt``. A double-bit error clears the push into the ordered output queue,
so the descriptor is dropped after its release has been counted. The top
level ORs the events into the ECC interrupt bits, and the register block adds
the counts to the buffer manager's.

Assertions
----------

======================================== ==================================================
Assertion                                Checks
======================================== ==================================================
``release_is_ready``                     A released entry is valid, head and complete.
``bits_need_valid``                      Only a valid entry has complete, head, skip or a
                                         link.
``ready_list_count``                     The ready and skip lists together hold exactly
                                         the valid head and complete entries.
``skip_list_count``,                     Only timed-out entries are on the skip list.
``skip_list_timed_out``
``release_select``                       The registered choice of the skip list has an
                                         entry to release.
``ready_successors``,                    The registered successors of the first two
``skip_successors``                      entries of each list equal their links.
``list_fronts_linked``                   The second entry of each list is the list link
                                         of the first (with no link write pending).
``pred_live_exact``                      The link check of the allocation from the
                                         registered I1 probe equals the check on the
                                         entry bits.
``flags_follow_count``,                  The flags of each list follow its count, a pop
``pop_needs_entry``,                     finds an entry, the count stays within the ROB
``count_in_range``,                      and the front entries are distinct.
``front_distinct``
``record_applied``                       A record in its second step takes one range.
``request_compare``                      The flow compare made in I0 matches the range
                                         in I1.
``free_count_matches``,                  The free count equals the invalid entries and
``free_count_bounds``                    stays within ``ROB_ENTRIES``.
``alloc_free_entry``                     Allocation takes an invalid entry.
``tag_match_unique``                     At most one entry matches a tag.
``successor_not_head``                   The successor of a released entry is valid and not
                                         yet head.
``completion_outcome_onehot``            A completion has at most one outcome.
``tkt_ready_after_init``,                Neither ready is high before the sweep and
``cpl_ready_after_init``                 ``i_datapath_ready``.
``ticket_latency``,                      A response follows every ticket issued from I1
``response_follows_issue``               two cycles later, and only such a ticket.
``request_reaches_i1``                   A request that is not parked reaches I1 in the
                                         next cycle.
``enq_valid_held``                       ``o_enq_valid`` and ``o_enq_desc`` are stable
                                         while ``i_enq_ready`` is low.
``output_queues_never_overflow``,        No queue is pushed when full.
``issue_write_queue_room``,
``no_overflow``
``skipped_read_forwarded``               A record whose issue RAM read was left out is
                                         taken from the write queue in I1.
``hot_one_record``                       A push that rewrites the hot record neither
                                         promotes nor flushes it.
``config_lookup_alone``                  The now-serving lookup of a FLOW table read
                                         finds C1 empty.
``sweep_lookup_alone``                   The restart sweep finds no other now-serving
                                         lookup.
``cache_entries_distinct``               At most one cache entry holds a flow.
``one_config_request``                   A FLOW request arrives only when the unit is idle.
``serving_write_ready``                  A release happens only when its now-serving write
                                         is taken.
``timed_out_is_skip``                    A timed-out entry is complete and a skip.
``timeout_needs_expired_head``           Only an expired, incomplete head is marked.
``timeouts_distinct``                    The picker and the successor path never mark one
                                         entry together.
``completion_beats_timeout``             An accepted completion is never also marked.
``age_in_range``                         An entry starts with fewer than 17 ticks.
``retire_after_window``                  Only a switched flow with no old ordered ticket
                                         outstanding retires.
``mode_queue_room``                      The mode write queue never overflows.
``mode_write_waits``                     No mode change is applied while the flow's
                                         boundary is in force or it has a range.
``held_ticket_is_late``                  A completion of a held ticket is late and never
                                         accepted.
``waiting_blocks_requests``              No request is taken while one waits.
``wait_buffer_room``                     The wait buffer never holds more than two
                                         requests.
``replay_parked``                        A retry in I1 is the oldest parked request.
``old_mode_window``                      No ticket is issued 2,048 or more past a
                                         boundary in force.
``record_one_slot``,                     A record takes exactly one range, and there is
``record_finds_room``                    always one.
``marks_within_room``,                   Marks are made only while the table allows them,
``pending_within_free``                  and the marks not yet recorded never exceed the
                                         free ranges.
``range_span``                           No range spans 1,024 tickets or more.
``covers_current``                       The range compare made a cycle ahead equals the
                                         compare of the present range with the
                                         next-ticket copy.
``count_settles``                        The tick counter restarts after a tick.
======================================== ==================================================
