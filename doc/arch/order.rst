Ordered release
===============

``stm_order`` issues tickets, holds every outstanding ordered ticket in a
reorder buffer (ROB) and releases the completed descriptors of each flow in
ticket order to the buffer manager. Completions of unordered tickets bypass the
ROB and go straight to the enqueue output. The unit is built from three
modules:

================== ==========================================================
Module             Contents
================== ==========================================================
``stm_order``      Initialization sweep, ticket issue pipeline, completion
                   tag stage, per-flow RAMs, FLOW table access, output
                   queues, counters
``stm_order_rob``  Entry flip-flops, tag match, ordering stage, ready list,
                   release, descriptor RAM
``stm_order_wbuf`` Small write queue in front of a RAM write port, with a
                   lookup of the newest queued write to an address
================== ==========================================================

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
I1        Ticket issue          Forward from the write queue, take the next
                                ticket, decide the ticket's mode, pick the
                                lowest free entry, queue the record write
I2        Ticket issue          Allocate the entry and link it behind the
                                flow's previous entry (ordering point)
I3        Ticket issue          Ticket response on ``o_tkt_rsp_*``
C0        Completion            Accept, read the mode RAM and now-serving RAM
C1        Completion            Route by ticket mode, match the tag
                                {flow, ticket} against every entry, encode
                                the descriptor (SECDED)
C2        Completion            Classify and set ``complete`` (ordering
                                point), queue the descriptor write, or push
                                an unordered descriptor to its output queue
R0        Release               Pop the ready list, free the entry, set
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
Mode RAM            ``FLOWS`` x 14               Copy of switched, mode and boundary for
                                                 the completion path
Now-serving RAM     ``FLOWS`` x 12               Ticket after the last one released
Descriptor RAM      ``ROB_ENTRIES`` x 72         Descriptor with SECDED (64 + 8)
Entry flip-flops    ``ROB_ENTRIES`` x 49         valid, complete, head, skip, link valid,
                                                 link (10), flow (12), ticket (12),
                                                 ready-list link (10)
=================== ============================ =========================================

All RAMs are ``stm_ram_1r1w`` instances. The skip bit is kept in a flip-flop
rather than in the descriptor word, so a skip never touches the RAM and the
word stays at 72 bits.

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
An ordered ticket takes the lowest free entry (a priority encoder over the
valid bits, with the entry being allocated in I2 masked out). The record is
written back with the next ticket incremented and, for an ordered ticket, the
new entry as the flow's last entry.

In I2 the new entry is marked valid with tag {flow, ticket}. If the flow's
last entry is still valid and holds {flow, ticket - 1}, the new entry is
linked behind it. Otherwise the predecessor has been released (or was
unordered), and the new entry starts as the flow's head.

``o_tkt_ready`` is low while fewer than four entries are free after the
claims of requests in I1 and I2, while the issue write queue could
overflow, and in the one cycle a FLOW table access takes the I0 slot. It
depends only on internal state.

Completions
~~~~~~~~~~~

In C1 the ticket's mode is computed from the mode RAM copy. An ordered
completion is compared with every entry tag. The match vector is registered,
and in C2 it is masked with the current valid bits. An entry that matched in
C1 cannot change its tag by C2, because a released entry stays free for at
least one cycle, so the masked vector is exact.

========================= ===============================================
C2 result                 Action
========================= ===============================================
Match, not complete       Accepted: set ``complete`` and ``skip``, queue
                          the descriptor write, count ``completions``
Match, complete           Duplicate: dropped, counted
No match, late window     Late: dropped, counted
No match, otherwise       Out of window: dropped, counted
========================= ===============================================

A completion is late when ``(S - t) mod 4096`` is from 1 to 2,048, where
``S`` is the flow's now-serving ticket. ``S`` is read from the now-serving
RAM in C0. A release that writes ``S`` in C0 or C1 is forwarded from a
register that keeps the last write, so ``S`` in C2 is exact. Every rejection
also pulses ``o_reject_evt``.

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
successor of the entry released in that cycle when the successor is
complete (or is completed in that same cycle). Release pops the list head.

Each flow has at most one releasable entry (its head), so first-ready
first-served is round robin over the flows with releasable tickets. A flow
waits at most one release per other flow that was ahead of it, and the
release never idles while the list is non-empty. One flow whose completions
arrive in order releases one ticket per cycle, because its successor joins
the list in the cycle its predecessor leaves. This replaces a 1,024-entry
round-robin pick, so the release step needs only the list head register, a
1,024-to-1 multiplexer for the link and a decoder for ``head``.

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
                                              starts as head.
Duplicate of a ticket being released          The entry is still valid and complete in C2,
                                              so it is a duplicate.
Descriptor write still queued at release      The release reads the write queue in R0 and
                                              takes its newest word over the RAM word.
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
* A change while the flow is unordered and its last ordered entry (ticket
  ``B - 1``) is still in the ROB is refused with ``error``. This is the
  ``pending`` field.
* Any other change is applied. The boundary becomes the flow's next ticket
  at that point of the ticket stream.

The command then takes one C0 slot, in which it writes the mode RAM copy and,
for a flow that becomes ordered, writes ``S = B``. A completion accepted
after that slot sees the new mode, and a ticket issued after the I0 slot has
its response at least three cycles later, so no completion of a new-mode
ticket can see the old mode. A read returns mode, pending, next ticket, the
forwarded now-serving and the boundary. An index at or beyond ``FLOWS`` is
answered at once with ``error``. A command that arrives during the sweep waits
for it.

Note that the boundary rule is applied exactly as the interface
specification states it. A flow that has issued 2,048 or more tickets since
its last mode change sees the rest of the half window routed to its old mode.

Later features
--------------

The stuck-ticket timeout needs an age count per entry and an encoder that
finds an expired head. Its skip is one more event that sets ``complete`` at
the C2 edge, with ``skip`` set, so a completion, a release and a timeout of
one entry meeting in one cycle still have one outcome, and the ready list
takes it like any other completion. Its late completion then misses the tag
match and is dropped. Once the timeout exists, a flow can wrap and reissue
the number of a ticket that was skipped, and a very late completion of the
old ticket then matches the new entry. The completion carries only 12 bits,
so the tag cannot tell the two apart. This needs a rule in the specification
(for example, that the engines never hold a ticket longer than a fixed
bound), and the check belongs in C2 beside the late test.

A soft reset must keep each flow's next ticket and set now-serving to it.
The next ticket lives in the issue RAM and now-serving in its own RAM, so a
sweep can read the one and write the other, one flow per cycle, while the
ROB flip-flops are cleared.

The descriptor decoder flags single and double errors. The unit has no ECC
event output yet, so they are not reported.

Assertions
----------

======================================== ==================================================
Assertion                                Checks
======================================== ==================================================
``release_is_ready``                     A released entry is valid, head and complete.
``bits_need_valid``                      Only a valid entry has complete, head, skip or a
                                         link.
``ready_list_count``                     The ready list holds exactly the valid head and
                                         complete entries.
``free_count_matches``,                  The free count equals the invalid entries and
``free_count_bounds``                    stays within ``ROB_ENTRIES``.
``alloc_free_entry``                     Allocation takes an invalid entry.
``tag_match_unique``                     At most one entry matches a tag.
``successor_not_head``                   The successor of a released entry is valid and not
                                         yet head.
``completion_outcome_onehot``            A completion has at most one outcome.
``tkt_ready_after_init``,                Neither ready is high before the sweep and
``cpl_ready_after_init``                 ``i_datapath_ready``.
``ticket_latency``                       A response follows every transfer three cycles
                                         later.
``enq_valid_held``                       ``o_enq_valid`` and ``o_enq_desc`` are stable
                                         while ``i_enq_ready`` is low.
``output_queues_never_overflow``,        No queue is pushed when full.
``issue_write_queue_room``,
``no_overflow``
``one_config_request``                   A FLOW request arrives only when the unit is idle.
``serving_write_ready``                  A release happens only when its now-serving write
                                         is taken.
======================================== ==================================================
