Model checking of ordered release
=================================

Ordered release (``stm_order``) keeps two pieces of state that many requests
touch at once: the per-flow ticket counters and the reorder buffer (ROB). Two
Murphi models check them with the explicit-state checker rumur. The ticket
model treats the protocol as messages between the parser, the engines and the
block. The release model steps the ROB pipeline one clock cycle at a time.
Both check four properties:

=========== ==============================================================
Property    Check
=========== ==============================================================
Ownership   An entry holds one flow and ticket, and a completion is only
            accepted on the entry of its own ticket.
Data        A released descriptor is the one completed for that ticket, and
            an accepted completion is never released as a skip.
Order       Each flow releases its ordered tickets in ticket order, each
            exactly once.
Deadlock    From every reachable state all ROB entries can drain, with the
            timeout skipping the tickets of dead engines.
=========== ==============================================================

In the ticket model, deadlock is a rumur ``liveness`` property (from every
state, a state with an empty ROB is reachable) together with the checker's own
stuttering-deadlock test. The release model checks progress through
invariants instead, because its liveness pass did not finish within the
limit: every entry that is not head is linked from a valid predecessor, the
served ticket's entry is head, and the ready list holds exactly the
releasable entries, each once. The release takes the front of the ready list
in every cycle in which it is not empty. With the timeout able to skip any
incomplete head, these imply that every entry leaves.

Running the models
------------------

Run ``make model`` from the top of the repository. It installs rumur with
apt-get if it is missing, generates each verifier, compiles it with
``cc -O2 -mcx16`` and runs it with a limit of 300 s. The ticket model is run
in two configurations. ``ticket`` has every rule with one engine, and
``ticket_modes`` has two engines and mode writes but no timeout. The
Makefile derives ``ticket_modes`` from ``ticket.m`` by setting its constants
``ENGINES``, ``CHANNEL`` and ``TIMEOUTS``. Any error, invariant or
assertion failure, deadlock or time-out fails the target. You can also run
one model with ``make -C dv/murphi ticket``, ``ticket_modes`` or ``release``.
The logs and counterexample traces are written to ``build/murphi/``.

================ ===== ====== ======= ======= =========== ========== ======
Model            Flows Ticket ROB     Engines Completions States     Time
                       bits   entries         in flight
================ ===== ====== ======= ======= =========== ========== ======
``ticket``       1     3      2       1       1           493,152    26 s  
``ticket_modes`` 1     3      2       2       2           356,240    17 s  
``release``      2     2      2       2       1           941,312    60 s  
================ ===== ====== ======= ======= =========== ========== ======

The times were measured by ``make model`` on a shared 8-core machine under
load, with the verifier's default thread count. ``ticket_modes`` has no
timeout, so its engines never die, because nothing would skip their tickets.

Ticket model
------------

``dv/murphi/ticket.m`` holds the flow's next-ticket and now-serving counters,
its mode, boundary and timed-out ticket hold, and one ROB slot per ticket
number. Each engine holds one ticket and can complete it, skip it, send it
twice or die. Completions arrive in any order. The timeout may skip any
incomplete head at any time, because the model has no clock. A mode write can
happen at any time. It is refused while the boundary is in force or the hold
is valid.

Every completion is classified by the block's rules and compared with what
the engines actually sent: a completion of an outstanding ordered ticket must
be accepted, an accepted completion must belong to the current issue of its
ticket number, an ordered completion must never pass as unordered, and an
unordered completion must never be dropped. With 3-bit tickets the flow wraps
after eight tickets, so stale completions meet reissued tickets.

Engines return every completion of a ticket, duplicates included, before their
flow has issued half the ticket space past it (2,048 tickets at full size).
The model therefore holds a request until nothing of the ticket half the space
behind it is left with an engine or in flight. The boundary is retired by the
issue of ticket ``B + 4``. The late completions of timed-out tickets are
removed when the hold's lifetime ends, which can happen at any time and never
because of a late completion.

Release model
-------------

``dv/murphi/release.m`` steps the pipeline that ``stm_order`` builds. Each
rule firing is one clock cycle, with the ticket request, the completion taken
from the engines, the head offered by the timeout encoder and the expiry of a
new head as free inputs. The state contains:

* the ROB entries with valid, complete, head and skip bits, tag, link and
  descriptor,
* the flow table with next ticket, now serving and last entry,
* issue stage 2 (allocation and link), the completion tag-match stage and the
  ordering stage,
* the ready list, in the order in which its entries became releasable.

Within a cycle, completions, the timeout and the release act on the entry bits
at one stage. A release takes the front of the ready list, frees its entry,
writes now serving and sets head on the successor, and an expired successor is
skipped in the same cycle. A head completed or timed out in the cycle is
appended to the ready list, then a successor that is already complete. A new
entry is linked behind the flow's last entry unless that entry is gone or is
released in the same cycle, in which case it becomes head. The free entry is
the lowest one that is free at the clock edge.

What the models leave out
-------------------------

* The ticket model has one flow, because flows share only the ROB capacity,
  and the release model covers two flows on one ROB.
* ``ticket`` has one engine and one completion in flight. Two engines with two
  completions in flight and every rule did not finish within 300 s (over 1.6
  million states). Duplicates still meet other completions in ``ticket``,
  because the engine can send its duplicate, have it delivered and then send
  the completion after a reissue.
* ``ticket_modes`` has two engines and two completions in flight but no
  timeout and no engine death. It covers mode writes against completions in
  any order. A mode write against a timed-out ticket and its hold is covered
  only by ``ticket`` with one engine.
* The hold is one range per flow, which every timed-out ticket joins. The
  rules for joining a range, the table size and the wait of a timeout for a
  free range are left out.
* In the ticket model a request of ticket ``B + 4`` waits while ordered
  tickets before the boundary are outstanding (decision 3). With 3-bit
  tickets the flow would otherwise come round to its own outstanding tickets.
* The release model uses 2-bit tickets and 2 entries. Wrap-around and the
  window rules are covered by the ticket model. Only one completion is in
  flight between the engines and the block, but the engines still return
  their tickets in any order.
* The release model has no mode boundary and no hold. It assumes that a
  ticket's completions are gone when the ticket number is issued again.
* In the release model engines only complete or die. Engine skips and
  duplicates are covered by the ticket model, and skips reach the pipeline
  through the timeout, which takes the same path.
* Neither model counts cycles for the timeout or the engine lifetime. The
  timeout may fire on any incomplete head, which covers every setting of
  ``TIMEOUT``.
* The ticket-request gate of four free entries is not modelled. A request is
  taken when one entry is free and not claimed by stage 2.
* The descriptor RAM, its write queue, the output FIFOs and enqueue
  backpressure are left out.
* The bound of one release per other releasable flow is not checked. The
  model checks only that the ready list holds the releasable entries and
  that the release takes its front in every cycle.

Rules the specification must state
----------------------------------

The models needed these rules to pass. The interface specification states
each of them in the section named, except decision 3.

#. A mode write is refused while the flow's previous boundary is in force,
   whichever way the previous write switched the mode, and while the flow has
   timed-out tickets remembered (Release mode and the boundary,
   counterexamples 1 and 9).
#. Engines return every completion, duplicates included, before their flow
   has issued 2,048 further tickets, and the boundary is retired by the issue
   of ticket ``B + 2048`` once no ordered ticket before ``B`` is outstanding
   (Release mode and the boundary, counterexamples 4 and 10).
#. While ordered tickets before ``B`` are outstanding, the specification
   handles tickets from ``B + 2048`` on in the old mode. An unordered
   completion of such a ticket is then dropped. The model holds the request
   for ticket ``B + 2048`` instead, until the timeout has skipped the old
   tickets. The specification should state one of the two, and the hold
   would be a second case in which ``o_tkt_ready`` depends on
   ``i_tkt_flow``.
#. A completion of a remembered timed-out ticket is late, whatever the mode
   and the boundary say (Ordered completions, counterexample 2).
#. A late completion does not end the hold, and a range lasts its full
   lifetime (Timeout, counterexample 3).
#. A completion and the timeout of the same entry in one cycle: the
   completion wins and the descriptor is released (Timeout,
   counterexample 6).
#. A ticket issued in the cycle in which its flow's last outstanding ticket is
   released becomes now serving at once (Ordered completions,
   counterexample 5).
#. An entry released in a cycle is handed out again no earlier than the next
   cycle's allocation choice. A completion that matched the entry in the
   tag-match stage then misses at the ordering stage. If the tag stage is
   made deeper, the ordering stage must compare the tag again
   (counterexample 7). This is a rule of the unit's design, not of the
   interface.
#. The hold covers every ticket from the first to the last timed-out ticket
   of its range (Timeout, counterexample 8).
#. Release serves releasable tickets in the order in which they became
   releasable (Ordered completions).

Counterexamples and the directed tests they become
--------------------------------------------------

1. **Second mode write drops unordered completions.** An unordered flow is
   issued ticket 0, which is still with its engine. The flow is switched to
   ordered (boundary 1) and at once back to unordered, which the old rule
   accepts because no ordered ticket is outstanding. The completion of ticket
   0 now lies before the new boundary, is taken as ordered, and is dropped as
   late. Test: set flow 5 unordered, request 4 tickets, hold their
   completions, write ordered, then write unordered, then send the four
   completions. Expected: the second write is refused with
   ``TBL_STATUS.ERROR``, and all four descriptors reach admission as
   unordered. ``CNT_LATE`` stays 0.
2. **Late completion passes as unordered after a mode write.** Ordered
   ticket 0 times out and is released as a skip while its completion is still
   in flight. The flow issues more tickets and is switched to unordered.
   Counted from the boundary, ticket 0 falls in the new mode's window and its
   descriptor would be admitted. Test: with a short ``TIMEOUT``, let ticket 0
   of a flow expire, issue tickets up to 2,052, write unordered, then send
   the completion of ticket 0. Expected: the completion is counted late and
   dropped, and ``CNT_UNORDERED`` does not change.
3. **A second copy of a late completion after the hold ends.** Ticket 0 is
   timed out while its engine has sent it twice. The first copy arrives late
   and would end the hold. The second copy is then accepted for the reissued
   ticket 0, or passes as unordered after a mode write. Test: time out ticket
   0, send its completion twice with different descriptors, then issue 4,096
   more tickets to the flow within ``ENGINE_LIFETIME``. Expected: the
   request for the reissued ticket 0 is held until the lifetime ends, both
   copies are counted late, and the reissued ticket releases its own
   descriptor.
4. **Old unordered completion taken as ordered.** An engine holds unordered
   ticket 0 while the flow issues tickets 1 to 2,048 unordered. The flow is
   then switched to ordered and the completion of ticket 0 arrives. Its
   distance from the boundary puts it in the new, ordered mode, and it is
   dropped. The engine rule of decision 2 forbids this order. Test: issue
   unordered tickets 0 to 2,046 to a flow, switch it to ordered, and send the
   completion of ticket 0 before ticket 2,048 is requested. Expected: the
   descriptor reaches admission as unordered and ``CNT_UNORDERED`` counts it.
5. **Issue meets the release of the flow's last entry.** Ticket 0 of a flow is
   released in the cycle in which ticket 1 reaches the allocation stage. If
   ticket 1 is linked behind the entry of ticket 0, it never becomes head and
   the flow hangs. Test: request ticket 1 of a flow at every offset from 0 to
   4 cycles relative to the cycle in which ticket 0 is completed, then
   complete ticket 1. Expected: ticket 1 is released within 4 cycles of its
   completion at every offset.
6. **Completion meets its timeout.** The completion of the head reaches the
   ordering stage in the cycle in which the timeout skips it. Without the
   rule the completion is counted accepted and the ticket is released as a
   skip. Test: set ``TIMEOUT`` so that ticket 0 expires at a known cycle and
   send its completion at every offset from 4 cycles before to 4 cycles after
   it. Expected: each run either releases the descriptor with no timeout
   logged, or releases a skip, logs the timeout and counts the completion
   late. Never both, and never an accepted completion released as a skip.
7. **Freed entry reused under a completion in the tag stage.** Ticket 0 in
   entry 0 times out. Its late completion matches entry 0 in the tag stage in
   the cycle in which entry 0 is released. If the entry is handed out in the
   same cycle to ticket 1 of the same flow, the completion reaches the
   ordering stage when entry 0 holds ticket 1 and is accepted for it. Test:
   with one flow and a short ``TIMEOUT``, send the late completion of ticket 0
   at every offset from 2 cycles before to 2 cycles after the release of its
   skip, with the request for ticket 1 in the same cycles. Expected: the
   completion is counted late and ticket 1 releases its own descriptor.

8. **Second timed-out ticket not held.** With a hold of a single ticket,
   tickets 0 and 1 of a flow both time out and only ticket 0 is held. The
   late completion of ticket 1 arrives after a mode write to unordered and
   passes as unordered. Test: time out two consecutive tickets of a flow,
   write unordered, then send both late completions. Expected: both are
   counted late and neither reaches admission.
9. **Hold range spans a mode write.** Ordered ticket 0 times out, the flow
   is switched to unordered and issued ticket 1, then switched back to
   ordered, and ticket 2 times out. A range from 0 to 2 holds unordered
   ticket 1, whose completion is then dropped as late. Test: as described,
   with the completion of ticket 1 sent after the second timeout. Expected:
   the second mode write is refused with ``TBL_STATUS.ERROR`` while the hold
   lasts, and the completion of ticket 1 reaches admission as unordered.
10. **Duplicate of an old ordered ticket after the boundary retires.** Ordered
    ticket 0 is with its engine, which sends it twice. The flow is switched to
    unordered and issues tickets up to ``B + 2048``, so the boundary retires,
    and only then does the second copy arrive. It now belongs to the
    unordered mode and passes to admission. The model found this when it
    kept a duplicate of an outstanding ticket past the 2,048 tickets. Test:
    hold both copies of ordered ticket 0, write unordered, release ticket 0
    with the first copy, then send the second copy while the flow has issued
    2,047 tickets past ticket 0. Expected: the copy is counted late, dropped,
    and ``CNT_UNORDERED`` does not change.

Findings in the RTL
-------------------

The release model follows ``stm_order_rob`` in its stages, its allocation
from the valid bits at the clock edge, its link rule, its completion-wins rule
and its ready list. The RTL once let a late completion trim a hold range and
accepted a second mode write at once after a switch to ordered. Both follow
decisions 5 and 1 now, and the tests ``order_timeout hold_late`` and
``order mode_twice`` cover them. One difference remains:

* The request for ticket ``B + 2048`` is not held while old ordered tickets
  are outstanding, which matches the specification but not the model
  (decision 3).
