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
served ticket's entry is head, and the release never idles while an entry is
releasable. With the timeout able to skip any incomplete head, these imply
that every entry leaves.

Running the models
------------------

Run ``make model`` from the top of the repository. It installs rumur with
apt-get if it is missing, generates each verifier, compiles it with
``cc -O2 -mcx16`` and runs it with a limit of 300 s. Any error, invariant or
assertion failure, deadlock or time-out fails the target. You can also run
one model with ``make -C dv/murphi ticket`` or ``make -C dv/murphi release``.
The logs and counterexample traces are written to ``build/murphi/``.

============ ===== ====== ======= ======== ================ ======== ========
Model        Flows Ticket ROB     Engines  Completions in   States   Time
                   bits   entries          flight
============ ===== ====== ======= ======== ================ ======== ========
``ticket``   1     3      2       2        2                over 11 M     over 300 s
``release``  2     2      2       2        1                1,608,233     28 s
============ ===== ====== ======= ======== ================ ======== ========

The times were measured on a shared 8-core machine under load. The ticket
model does not finish within the limit since the hold was made a range of
tickets, so ``make model`` fails on it. It must be cut down further, for
example to one engine or to a hold of a single ticket with mode writes
disabled, before its result counts. Its earlier versions, which found
counterexamples 1 to 4 and 8, ran in under a minute.

Ticket model
------------

``dv/murphi/ticket.m`` holds the flow's next-ticket and now-serving counters,
its mode, boundary and timed-out ticket hold, and one ROB slot per ticket
number. Each engine holds one ticket and can complete it, skip it, send it
twice or die. Completions arrive in any order. The timeout may skip any
incomplete head at any time, because the model has no clock. A mode write can
happen at any time.

Every completion is classified by the block's rules and compared with what
the engines actually sent: a completion of an outstanding ordered ticket must
be accepted, an accepted completion must belong to the current issue of its
ticket number, an ordered completion must never pass as unordered, and an
unordered completion must never be dropped. With 3-bit tickets the flow wraps
after eight tickets, so stale completions meet reissued tickets.

Engines are assumed to answer within their lifetime. The model removes a
duplicate or an unordered completion once its flow has issued half the ticket
space past it (2,048 tickets at full size), and removes the late completions
of timed-out tickets when the lifetime of the flow's hold ends.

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
* the round-robin pointer of the release engine.

Within a cycle, completions, the timeout and the release act on the entry bits
at one stage. A release frees its entry, writes now serving and sets head on
the successor, and an expired successor is skipped in the same cycle. A new
entry is linked behind the flow's last entry unless that entry is gone or is
released in the same cycle, in which case it becomes head. The free entry is
the lowest one that is free at the clock edge.

What the models leave out
-------------------------

* The ticket model has one flow, because flows share only the ROB capacity,
  and the release model covers two flows on one ROB.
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
* Release order between flows is checked only for progress. The round-robin
  pointer is modelled, but no fairness bound is checked.

Rules the specification must state
----------------------------------

The models needed these rules to pass. Each should be stated in the interface
specification, under Ticket requests and Completions.

#. A mode write is refused while the flow's previous boundary is still in
   force, whichever way the previous write switched the mode. Refusing only
   while ordered tickets before the boundary are outstanding is not enough
   (counterexample 1).
#. The boundary is retired only once no completion from before it can still
   arrive. Either an engine must return every unordered completion before its
   flow has issued 2,048 further tickets, or the boundary is kept for
   ``ENGINE_LIFETIME`` cycles after the write and a request that would take
   ticket ``B + 2048`` waits until then (counterexample 4).
#. A completion of a remembered timed-out ticket is late, whatever the mode
   and the boundary say. The hold lookup comes before the mode test
   (counterexample 2).
#. A late completion does not end the hold of its ticket. The hold lasts until
   ``ENGINE_LIFETIME`` has passed since the last timeout of the flow, because
   an engine may send a second copy (counterexample 3).
#. A completion and the timeout of the same entry in one cycle: the
   completion wins, the descriptor is released and no timeout is logged
   (counterexample 6).
#. A ticket issued in the cycle in which its flow's last entry is released
   becomes head itself and is not linked behind the released entry
   (counterexample 5).
#. An entry released in a cycle is handed out again no earlier than the next
   cycle's allocation choice. A completion that matched the entry in the
   tag-match stage then misses at the ordering stage. If the tag stage is
   made deeper, the ordering stage must compare the tag again
   (counterexample 7).
#. The hold covers every ticket from the first to the last timed-out ticket
   of its range, and a range never spans a mode write. The model refuses a
   mode write while a hold is active. The specification may instead start
   a new range at each boundary, but must state one of them
   (counterexample 9).
#. Engines must not send a duplicate completion, or the completion of an
   unordered ticket, after their flow has issued 2,048 further tickets.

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
   dropped. Test: as described, with the completion of ticket 0 sent last.
   Expected: per rule 2, the descriptor reaches admission as unordered, or
   the specification states that such a completion is dropped and counted.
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
   the second mode write is refused while the hold lasts, or the completion
   of ticket 1 reaches admission as unordered.

Findings in the RTL
-------------------

The release model follows ``stm_order_rob`` in its stages, its allocation
from the valid bits at the clock edge, its link rule and its completion-wins
rule. These differences from the specification were found:

* The release engine takes entries from a ready list in the order in which
  they became releasable, not round robin over flows as the specification
  states. The bound of one release per other releasable flow still holds,
  but the specification should state which order is meant.
* The boundary is retired when the flow issues ticket ``B + 2048``, with no
  lifetime condition (rule 2).
* A late completion of the first or last ticket of a hold range removes that
  ticket from the range (rule 4).
* A second mode write after a switch to ordered is accepted at once (rule 1).
