Verification plan
=================

Stettler-TM is verified by module-based SystemVerilog testbenches that drive
the units and the top level through bus-functional tasks. Expected values come
from one transaction-level reference model, the package ``stm_ref_pkg`` in
``dv/model``. The model is written from the interface specification alone and
does not follow the RTL. Where the two disagree, the specification decides
which of them is fixed.

Running the tests
-----------------

You run every listed test with ``make test``. Each test runs in the simulator
and in the Verilator build of its bench, and the run ends with a line
``N passed, N failed``. To run one test by hand, give the bench's file list,
the top ``tb``, the test and the seed:

.. code-block:: sh

   verilator --binary --timing --top-module tb -f dv/order/files.f --Mdir build/order -o Vtb
   build/order/Vtb +TEST=random +SEED=2

A test prints its progress and ends with ``TEST PASSED`` or
``TEST FAILED: <reason>``. A test name with the prefix ``full_`` runs the same
test on the full-size instance of the unit (for example ``full_random``).
Tests listed in ``dv/known_failures.list`` are reported but do not fail the
run.

``make test`` calls ``dv/run_tests.sh``, which builds each bench once in
Verilator and runs every test of every bench as one job in a single pool of
slots. Tests start in order of their expected time, longest first, as given
by ``dv/test_times.tsv``. A test that the table lacks is expected to take as
long as the longest test of its bench. A Verilator build takes two slots,
because it compiles with two jobs, and is placed in the order just ahead of
the longest test of its bench, whose tests start when it ends. A bench that
fails to build fails each of its tests. The simulator runs of a bench share
one cache folder, so the first test of a bench in the simulator runs alone
and the others start once it has ended. After a full run you can rewrite the
table from its results with ``dv/update_test_times.sh``. The runner reads
these variables:

================== ================================== ===========================
Variable           Effect                             Default
================== ================================== ===========================
``JOBS``           Slots in the pool                  Number of cores
``BENCH``          Run the tests of one bench only    Every bench
``SIMULATORS``     ``sim``, ``verilator`` or both     ``sim verilator``
``TEST_TIMEOUT``   Wall-clock limit of one test       1,800 s
``TEST_LIST``      Test list                          ``dv/tests.list``
``KNOWN_FAILURES`` Known failures                     ``dv/known_failures.list``
``TEST_TIMES``     Expected test times                ``dv/test_times.tsv``
================== ================================== ===========================

For example, ``BENCH=sched JOBS=2 SIMULATORS=sim make test`` runs the
scheduler bench in the simulator alone on two cores.

Coverage
--------

``make coverage`` builds every bench in Verilator with ``--coverage-line``,
runs every test of ``dv/tests.list`` in it and merges the counts by source
position over all benches and instances. A line counts as covered when any
block that contains it ran. The branches are both arms of every ``if`` and
``?:`` and every ``case`` item. Only files under ``rtl/`` are counted, and
Verilator places its points in procedural blocks only, so continuous
assignments and instances (all of ``stm_top``) carry none. The
target prints a table per file, keeps it in ``build/coverage/report.txt`` and
lists every point that no test reached in ``build/coverage/uncovered.txt``. It
fails when a test fails or when line or branch coverage is below 90 %. The
target does not run in CI.

The target also checks the cover points of the test plan, which are named in
the table under Cover points below. A test prints ``COVER`` and the name when
it has reached a point, and a point counts as hit only when a test that passed
printed it. The report gives each point with the tests that hit it, or marks it
as missed and names the failing tests that reached it. The target fails when a
listed point is missed, when a test prints a name that the table does not list,
or when an excluded point is hit.

You list an exclusion in ``dv/coverage/exclusions.txt`` as a file, a line or
line range (``*`` for the whole file) and the reason, or as ``cover``, the name
of a cover point and the reason. An exclusion that no longer matches a point
fails the target. The macro simulation models and the testbench hooks of
``stm_ram_1r1w`` are excluded, because neither is part of the synthesized
design.

========== ============== =============== ============================
Measure    Target         Result          Run
========== ============== =============== ============================
Lines      90 %           99.4 % (2,692   ``make coverage``, 124 tests
                          of 2,707)
Branches   90 %           98.6 % (958 of  ``make coverage``, 124 tests
                          972)
========== ============== =============== ============================

The 15 points that no test reaches are listed in
``build/coverage/uncovered.txt``. They lie in the buffer manager, ordered
release, the pacer, the register unit and the wheel.

Reference model
---------------

The package holds small classes that you create once per testbench and update
as transfers happen. Every function takes the transfer as the design sees it,
so a scoreboard calls the model at the cycle of the handshake.

================== ==============================================================
Class or function  What it predicts
================== ==============================================================
``ref_order``      Tickets per flow, the mode of each ticket, completion outcomes,
                   in-order release with skips, the timeout skip, mode writes and
                   the ``FLOW`` entry, the counters of ordered release, and the
                   soft reset (held tickets discarded, now-serving set to the
                   next ticket)
``classify``       Accepted, duplicate, late or out of window, from now-serving
                   and next ticket
``ref_bufmgr``     Admission in rule order, per-queue FIFO contents, queue, group
                   and shared occupancy, free count, per-reason and per-queue drops,
                   the admission tables and their refusals, a descriptor dropped
                   for a double-bit error, a quarantined queue and its entries,
                   the arrivals a flush drops, what a flush frees and what stays
                   behind a failed pointer, and the soft reset (every held
                   descriptor discarded, quarantines ended, settings and counters
                   kept)
``expected_share`` Long-run byte share of the queues of one group under SP or DWRR
``calendar_offer`` The port offered from a calendar slot
``ref_port``       Credit outstanding count, may-send and the resync request
``ref_sched``      Backlog per queue and group from notices less picks, the
                   ``QUEUE_SCHED`` and ``GROUP_SCHED`` entries and their refusals,
                   the port of each group, byte shares of a group's queues
``ref_wheel``      Parked nodes of the calendar wheel, the earliest return of each
                   (its park if already due, else the start of the first fine slot
                   at or after its due time), the return order by fine slot and
                   park order, the park order of nodes parked when already due,
                   the outcome of an unlink that meets a return
``wheel_*``        Fine slot of a due time, fine or coarse placement
``shape_*``        Refill capped at the burst, a charge, the budget, the color, the
                   due time, the allowance, the clamp and turn-on of a rewritten
                   bucket, and the refusal of a shaping write
``reg_*``          Register kind, reset value, writable bits, W1C update and
                   ``o_irq``
``pack_*``         Field packing of each table
``ref_hier``       Long-run byte rate of every queue, group and port from the
                   shapers, modes, quanta, priorities, calendar and offered load
``arbitrate``      Share of a parent's rate among its children in SP, DWRR or
                   shaped mode
``shape_*``        Fixed-point rate of a bit rate, refused shaper writes, the debt
                   allowance, the most bytes of any interval, the tolerance of
                   target (b), the first park and the wait after a rewrite, the
                   tokens of a node backlogged since its first charge, the due
                   time after a rewrite, and the frame length that makes a node
                   due at a given cycle
``dwrr_window_*``  Largest difference over any window between a child's bytes
                   and its share of its class, with 24 picks in flight
``shaped_round_*`` Long-run split of a shaped parent when green picks in either
                   class use the committed tokens (printed beside ``arbitrate``)
``switch_*``       Ports that a layout switch affects, writes refused while busy
================== ==============================================================

The order bench matches every timeout report against the model when it
arrives. The report may follow the expiry by up to 8 cycles of pipeline, so a
report from ``TIMEOUT`` to 17/16 of ``TIMEOUT`` plus 8 cycles after the issue
passes.

``ref_order_timeout`` wraps ``ref_order`` with the timeout, the two logs and
the hold table of timed-out ranges. The table is modelled with the unit's
ranges (64, and 16 in the reduced instance of the unit benches) and the join
rule. A timeout recorded while the model holds all ranges shows that
the oldest one has ended in the unit, and the test fails if that range is
still surely held. A range counts as held until ``ENGINE_LIFETIME`` after its last join and as
ended 17 ticks after it, each with 8 cycles of slack, and a reissue of a held
number ends it in the model. A late completion leaves its range as it is. While
a range of a flow may be ending, the bench takes the ``pending`` bit and the
outcome of a mode write from the unit.

A request that the model may hold, and every request behind it, is issued in
the model only at its response, and the test fails if the model surely holds
the ticket two cycles before that response. The benches record the cycles in
which ``o_tkt_ready`` is high and fail if it was high between a waiting
request's normal response time and two cycles before its response.

The timeout bench checks the skip latency every cycle. A head that has been
expired for more than 8 cycles, plus one cycle for its report, must see a
timeout report at least every 4 cycles until it is skipped. While the model's
ranges and the expired heads together could leave fewer than two free ranges
in the unit, the deadline moves with the cycle, because the unit may hold its
timeouts back. Ready low while no request waits fails the test when at least
four ROB entries are free beyond the departures of the last 16 cycles.

The order scoreboard knows now-serving only as far as the released
descriptors show it. A stray completion is therefore sent only where its
outcome does not depend on release timing: a duplicate behind an incomplete
ticket, a late ticket behind the last seen release, or an out-of-window ticket
at least 200 tickets ahead of the next ticket.

Formal proofs
-------------

You run the proofs with ``make formal``. It runs every task of every
``.sby`` file in ``dv/formal`` with SymbiYosys, two at a time
(``FORMAL_JOBS``), and prints a line per job with its result, its time and
its depth. A job passes only
when SymbiYosys reports PASS. A failed property, an error, an undecided proof
or a job stopped by the time limit (``FORMAL_TIMEOUT``, 600 s per job) fails
the target. The whole target took 163 s on a loaded 8-core machine.

The harness ``stm_order_fv`` holds ``stm_order`` with ``FLOWS`` = 4,
``ROB_ENTRIES`` = 8 and ``HOLD_RANGES`` = 4, ``TIMEOUT`` = 16 (one tick per
cycle) and ``ENGINE_LIFETIME`` = 32. It watches the release, allocation and
completion signals inside the unit by hierarchical reference and turns each
property into a signal. Because Yosys takes no SVA implications, the unit is
read with ``read_slang --ignore-assertions``, and the small top
``stm_order_fv_top.v``, read with ``read_verilog -formal``, assumes the legal
inputs and asserts the property signals. The solver picks one flow and one
ticket (``anyconst``) for the checks that follow a single ticket. The RAMs
are the behavioral model of ``stm_ram_1r1w``, read with ``SYNTHESIS``
defined, so no write is refused.

The inputs follow the interface specification. A request or completion is held
with its data until it is taken, and flow ids are below ``FLOWS``. Completions
may be skips, duplicates or late, but only of tickets that the flow has been
issued. The enqueue port may stall. No table request is made, so every flow
stays ordered. The descriptor is constant except for bit 0, which marks the
chosen ticket's descriptor.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit and size
     - Engine
     - Bounded or unbounded
     - Result
     - Make target
   * - Ticket order: every release is the flow's next ticket, and a ticket already issued
     - ``stm_order``, 4 flows, 8 entries
     - smtbmc bitwuzla
     - bounded, depth 19
     - pass
     - ``formal``, job ``stm_order_order``
   * - Conservation: free plus held ROB entries equal 8. The chosen ticket is accepted, released and sent at most once, released as a descriptor only if accepted and as a skip only if not, and sent only after its release and within 12 ready cycles of it
     - same
     - smtbmc bitwuzla
     - bounded, depth 19
     - pass
     - ``formal``, job ``stm_order_conservation``
   * - Timeout progress: an expired head leaves within 8 cycles, plus 4 for each other head skipped meanwhile
     - same, no completions, ``ENGINE_LIFETIME`` = 0
     - smtbmc yices
     - bounded, depth 35
     - pass
     - ``formal``, job ``stm_order_progress``
   * - Reach a release and the chosen descriptor at the output
     - same
     - smtbmc yices
     - cover, depth 20
     - pass
     - ``formal``, job ``stm_order_cover_release``
   * - Reach a timeout, and the chosen ticket as an expired head
     - same, no completions, ``ENGINE_LIFETIME`` = 0
     - smtbmc yices
     - cover, depth 30
     - pass
     - ``formal``, job ``stm_order_cover_timeout``
   * - Conservation: the unit's counts of free, queued and in-flight entries add up to 8 in every cycle. A pick of a queue with backlog returns a descriptor of that queue. The marked descriptor is dequeued at most once, and only after it was taken
     - ``stm_bufmgr``, 4 queues, 2 groups, 8 descriptors
     - smtbmc bitwuzla
     - bounded, depth 22
     - pass
     - ``formal``, job ``stm_bufmgr_conservation``
   * - Reach a dequeue, and the marked descriptor at the output
     - same
     - smtbmc yices
     - cover, depth 24
     - pass
     - ``formal``, job ``stm_bufmgr_cover``

The depth counts cycles from reset, which takes one cycle, and the
initialization sweep takes four more. The cover jobs show that the first
release can come in cycle 13, the chosen descriptor can reach the output in
cycle 17, a head can first be expired in cycle 23 and the first timeout can
come in cycle 26. The order and conservation proofs therefore cover the first
few releases only, and the progress proof covers the first 12 cycles of
waiting of the heads that expire first. Cycles in which the release has no
room in its output queue, or the hold table has no room for a mark, do not
count toward the progress bound. Deeper runs were stopped after 2 to 10
minutes without an answer, and attempts at unbounded proofs with abc pdr had
not converged after 2 minutes. With completions allowed, no job got past cycle
19 within minutes, well short of the first timeout, so the progress job runs
without completions.

The harness ``stm_bufmgr_fv`` holds ``stm_bufmgr`` with ``QUEUES`` = 4,
``GROUPS`` = 2 and ``DESCRIPTORS`` = 8. Enqueues of 64-byte descriptors to
any queue are held until taken, the notice and regroup ports never stall,
and a pick is made only while ``o_pick_ready`` is high and only of a queue
whose notices outnumber its picks, as the scheduler does. The error monitor
inputs are idle and no table request is made. The solver may mark one
enqueued descriptor in its pointer. The first dequeue can come in cycle 19,
so the proof covers the first three dequeues only.

The proofs leave out mode writes and table requests, completions of tickets
not yet issued or out of window, ECC faults in the ROB, the hold table of a
full engine lifetime in the progress job, ticket order and conservation once
timeouts begin, and in the buffer manager flushes, quarantine, ECC faults,
stalled notices and the pick skid. The soft reset's restart input is held low
in both units.

At these depths the order job did not catch two planted faults tried on a
copy of the unit (a new entry linked behind itself instead of its
predecessor, and now-serving written one ticket short), so the bounded
proofs are a check of the first releases after reset, not of the unit.

The same properties run as concurrent assertions in the simulator.
``dv/order/stm_order_sva.sv`` is bound into every ``stm_order`` instance of
the ``order`` and ``order_timeout`` benches and checks every flow and ticket,
with mode writes, and ``dv/bufmgr/stm_bufmgr_sva.sv`` is bound into every
``stm_bufmgr`` instance of the ``bufmgr`` bench, so a failing property fails
the test that runs. The pool of the buffer manager is checked by the unit's
own ``conservation`` assertion.

=========================== ===========================================================
Assertion                   Checks
=========================== ===========================================================
``ticket_order``            A release is the flow's next ticket, counted from reset, from
                            each restart and from the boundary of each mode write,
                            which the checker takes from its own count of issued
                            tickets
``released_was_issued``     A released ticket lies within the last 2,048 plus
                            ``ROB_ENTRIES`` tickets issued to its flow
``rob_pool``                Free entries plus allocated and unreleased tickets equal
                            ``ROB_ENTRIES``, and a restart frees every entry
``accepted_once``           A descriptor is not accepted twice for one flow and ticket
``release_has_descriptor``  A release that is not a skip has an accepted descriptor
``skip_loses_nothing``      A skip release drops no accepted descriptor
``descriptor_intact``       Each descriptor read from the ROB is the one accepted for the
                            released ticket, in release order
``dropped_was_released``    A double-bit ECC drop belongs to a released ticket
``timeout_progress``        A timed-out head waited at most 8 cycles since it was head
                            and surely expired, plus 4 for each other timeout meanwhile
``dequeued_once``           A queue never gives more descriptors than its notices
                            announced
``pick_finds_descriptor``   A pick of a queue with backlog returns a descriptor of that
                            queue, unless it was dropped for a double-bit error or the
                            queue's chain was broken by a link error
``results_follow_picks``    Every result belongs to a pick
=========================== ===========================================================

Unit testbenches
----------------

Each unit bench contains a reduced instance and a full-size instance of the
unit. Only the instance that the test selects gets a clock. The selection,
the seed and the verdict come from ``dv/common/tb_common.svh``, which every
sized bench includes. A bench reads ``+TEST``, ``+SEED`` and ``+WATCHDOG``
(a cycle limit) through it, and ``+FULL`` or the ``full_`` prefix selects the
full-size instance. The register benches share the AXI4-Lite nets and master
in ``dv/common/tb_axil_master.svh``, and every bench that reaches a cover point
of the test plan prints it through ``dv/common/tb_cover.svh``.

================= ======================================================== ==========================
Bench             Reduced size                                             Full size
================= ======================================================== ==========================
``order``         ``FLOWS`` = 16, ``ROB_ENTRIES`` = 16                     4,096 flows, 1,024 entries
``bufmgr``        ``QUEUES`` = 64, ``GROUPS`` = 8, ``DESCRIPTORS`` = 1,024 Default parameters
``order_timeout`` ``FLOWS`` = 16, ``ROB_ENTRIES`` = 16, with the register   4,096 flows, 1,024 entries
                  block for the logs
``sched``         ``QUEUES`` = 64, ``GROUPS`` = 8, ``PORTS`` = 4             Default parameters
``wheel``         ``NODES`` = 64                                           4,096 nodes
``shaper``        ``NODES`` = 16 and 256                                   4,096 nodes
================= ======================================================== ==========================

Ordered release
~~~~~~~~~~~~~~~

The bench issues tickets through a parser model, completes them through an
engine model that returns tickets in random order with skips, and takes
``o_enq_*`` with random backpressure. Each descriptor carries its flow and
ticket in the pointer field, so the scoreboard checks per-flow ticket order,
exactly-once release and the unchanged descriptor. Counters and reject events
are compared at quiet points.

================== =================================================== ===================================
Test               What it checks                                      Specification rule
================== =================================================== ===================================
smoke              Four flows released in order, ``FLOW`` entries      Ticket requests, Ordered completions
random             Random traffic on hot flows with skips, strays,     Ordered completions, Unordered
                   two unordered flows and backpressure; every         completions
                   counter and every ``FLOW`` entry at the end
reject             Duplicates, late and out-of-window completions at   Ordered completions
                   the window edges (distance 2,048 and 2,049)
mode               Boundary, pending, refusal of a further write while Release mode and the boundary
                   the boundary is in force, its retirement after
                   2,048 tickets, unordered tickets passing held
                   ordered ones, a write of the current mode, a write
                   beyond the table
rob_full           Ready falls when fewer than four entries are free,  Ticket requests, Completions
                   completion ready stays high, one request goes in
                   per release
wrap               4,160 tickets of one flow with a skip at 4,095      Ordered completions (wrap)
row1               Consecutive tickets completed 0 to 8 cycles apart,  Design review row 1
                   forward and reverse, and around the predecessor's
                   release
row2               One flow completed in order releases one            Design review row 2, Ordered
                   descriptor per cycle, also when streaming (full)    completions
target_c           Release gap after the predecessor with one to four  Ordered completions (target c),
                   contending flows (at most 4), and beyond four (at   design review row 12
                   most one per other flow, distribution printed)
reset              Reset in traffic, readies low, then a new start     Reset and initialization
timeout            A stuck ticket skipped within its window after      Timeout
                   issue and reported, its completion late and
                   reported, a dead flow drained
race               ``order_timeout``: one completion per ticket swept  Timeout, design review row 1
                   from 6 to 28 cycles after the request with
                   ``TIMEOUT`` = 16, alone and behind a lost ticket.
                   Exactly one outcome each, one switch point, the
                   completion winning up to it, and the switch from
                   ``TIMEOUT`` to 8 cycles past 17/16 of it
measure            ``order_timeout``: timeout age of lost tickets for  Timeout
                   ``TIMEOUT`` from 1 to 4,000, from ``TIMEOUT`` to 8
                   cycles past 17/16 of it, one more spacing of 4
                   cycles per other lost ticket of the batch
                   (printed), no timeout at 0
late               ``order_timeout``: late completions of timed-out    Timeout, Ordered completions
                   and released tickets dropped, counted and reported
                   on ``o_late_*``, timeouts on ``o_timeout_*``,
                   bursts of both, duplicates and out-of-window ones
                   not reported late
rob_timeout        ``order_timeout``: a lost flow fills the reorder    Timeout, Ticket requests
                   buffer, the timeouts free it and the waiting
                   requests go in
wrap_skip          ``order_timeout``: an engine skip at ticket 4,095   Timeout, Ordered completions (wrap)
                   on one flow and timeouts of 4,095 and 0 on another
hold_expiry        ``order_timeout``: a flow issues 4,096 tickets      Timeout (hold of timed-out tickets)
                   after a lost one, other flows pass, the reissue is
                   held for at least ``ENGINE_LIFETIME`` after the
                   timeout and at most 17/16 of it
hold_late          ``order_timeout``: late completions at once, 2,000  Timeout (hold of timed-out tickets)
                   tickets on and a duplicate 1,000 tickets on are
                   counted late and the reissue stays held for at
                   least ``ENGINE_LIFETIME`` after the timeout
logs               ``order_timeout``: ``TIMEOUT_LOG`` and ``LATE_LOG`` Timeout, Registers, Interrupts
                   with 20 events each, 16 entries in order, the
                   ``_LOST`` counts, ``IRQ_STATUS.TIMEOUT``, and a
                   timeout that waits for a range after one range more
                   than the table holds
engines            ``order_timeout``: engines that lose completions,   Timeout
                   deliver some after their timeout and one that dies
lost_random        ``order_timeout``: random traffic with lost, late   Timeout, Ordered completions
                   and stray completions, unordered flows and
                   backpressure, ``TIMEOUT`` chosen by the seed
dead_flow          ``order_timeout`` at full size: a dead engine's     Timeout, design review row 2
                   flow takes three requests in four, ticket ready
                   stays high and the flow loses one entry per request
hold_table         ``order_timeout``, 16 flows at reduced size and     Timeout (hold of timed-out
                   64 at full size lose ticket 0 within one lifetime.  tickets), Ticket requests
                   The timeouts wait for ranges, each flow runs to
                   the wrap and asks for ticket 0 again, its late
                   completion three quarters of a lifetime after its
                   timeout is late, and every reissued ticket
                   releases its own descriptor
boundary_stall     A flow switched to unordered with ordered tickets   Release mode and the boundary,
                   0 and 3 stuck issues up to ``B + 2047``, the next   Ticket requests
                   request and one of another flow wait with ready
                   low, the stuck completions are released in
                   order, and the waiting requests then issue
rob_ecc            One and then two bits flipped in every word of the  Ordered completions (ECC)
                   ROB descriptor RAM while seven descriptors wait:
                   seven corrections, then seven drops, with their
                   events, entries and counts (both sizes)
mode_twice         Counterexample 1: further writes refused while the  Release mode and the boundary
                   first boundary is in force, in both directions, and
                   four held completions of the first mode admitted as
                   unordered with ``CNT_LATE`` at 0
late_mode          ``order_timeout``, counterexample 2: a timed-out    Ordered completions, Release mode and
                   ticket 0, 2,052 tickets, a refused switch to        the boundary, Timeout
                   unordered and its late completion, then a switch
                   before the timeout and the completion after the
                   boundary retires, late both times
late_twice         ``order_timeout``, counterexample 3: two copies of  Timeout (hold of timed-out tickets)
                   a late completion, the reissue 4,096 tickets on
                   held to the lifetime, its own descriptor released
old_unordered      Counterexample 4: an unordered completion within    Release mode and the boundary
                   2,047 tickets is admitted, and one held past 2,048
                   tickets and a switch to ordered is rejected
issue_release      Counterexample 5: the next ticket requested from    Ordered completions
                   4 cycles before to 10 cycles after the completion
                   of the flow's last ticket, released within 4 cycles
                   of its predecessor or the lone-ticket latency
cpl_timeout        ``order_timeout``, counterexample 6: a completion   Timeout
                   swept from 6 cycles before the expiry to 14 after
                   with ``TIMEOUT`` = 8, alone and behind a lost
                   ticket, exactly one outcome each, and both logs
                   matching the model
reuse              ``order_timeout``, counterexample 7: the late       Timeout, Ordered completions
                   completion of a skipped ticket and the next request
                   swept from 4 cycles before to 4 after the skip's
                   release, counted late, the next ticket released
                   with its own descriptor
two_timeouts       ``order_timeout``, counterexample 8: two            Timeout, Release mode and the boundary
                   consecutive timed-out tickets with a switch to
                   unordered after them (refused) and before them, all
                   four late completions counted late
range_mode         ``order_timeout``, counterexample 9: a switch       Release mode and the boundary, Timeout
                   refused while a timed-out ticket is remembered, and
                   after the range ends a switch taken, the switch
                   back refused and the held completion admitted as
                   unordered
boundary_duplicate Counterexample 10: both copies of ordered ticket 0  Release mode and the boundary,
                   held over a switch to unordered, the first copy     Ordered completions
                   released and the second sent after 2,047 further
                   tickets, counted late with ``CNT_UNORDERED``
                   unchanged
soft_hold          ``order_timeout``: a ticket times out, then a soft  Timeout, Soft reset
                   reset. ``pending`` stays 1 and a mode write is
                   refused, the flow wraps, the request for the
                   remembered number waits through a second soft reset
                   until its range ends, the old completion 5 cycles
                   after the reissue is late, and the new ticket
                   releases its own descriptor (both sizes)
soft_open          ``order_timeout``: ``TIMEOUT`` = 4,096 and          Soft reset, Timeout,
                   ``ENGINE_LIFETIME`` = 24,000, one ticket left open  Ticket requests
                   at a soft reset, the flow run round to its number,
                   the request for it waits, the old completion 5
                   cycles after the request is late, and the number is
                   reissued once the hold of the soft reset has ended
                   and releases its own descriptor (both sizes and
                   ``order_timeout_macros``)
dead_flows         ``order_timeout`` and ``order_timeout_macros`` at   Ticket requests, Timeout
                   full size: back-to-back requests for 6,000 cycles,
                   one in eight for one of 40 dead flows, the rest for
                   a live flow completed 4 cycles after its response.
                   Ticket ready stays high and at least 0.998 requests
                   per cycle
dead_flows_bank    As dead_flows on the macro mapping with every dead  Ticket requests, Timeout
                   flow in the live flow's bank of the per-flow RAMs
bank_flows         Both benches at full size: 8 to 32 flows of one     Ticket requests, Completions
                   bank of the per-flow RAMs requested in turn in
                   every cycle for 4,000 cycles with ``TIMEOUT`` = 0,
                   each completed 4 cycles after its response. Neither
                   ready falls, no request waits and at least 0.998
                   requests per cycle
flow_reads         Both sizes: 40 FLOW table reads of an idle flow     FLOW table, Ticket requests
                   while another flow is requested in every cycle.
                   Each read returns the idle flow's own entry
================== =================================================== ===================================

Buffer manager
~~~~~~~~~~~~~~

The bench enqueues with random gaps, picks only queues whose backlog from
notices less picks is above zero, and keeps picking after ``o_pick_ready``
falls for at most ``PICK_SKID`` picks. Pick results and dequeued descriptors
are matched in pick order against the model's FIFO of each queue. A probe bound
into every ``stm_ram_1r1w`` follows the bench's write-refusal rate and flips one
bit in every word of the RAM with the requested width and depth, so the bench
needs no path into the unit.

The bench stands in for the scheduler on the notice and regroup ports. It
takes every regroup event, in some tests only after a random delay, and checks
that the event names the group of the ``QUEUE`` write. Every notice must name
the queue's group as the regroup events seen so far give it. In some tests
the bench drops ``i_notice_ready`` for runs of up to 40 cycles and fails when
more than ``NOTICE_SKID`` notices follow a fall.

================ =================================================== ===================================
Test             What it checks                                      Specification rule
================ =================================================== ===================================
smoke            Forty descriptors in four queues, in and out        Admission and queues
random           Random traffic with error drops (bad length,        Admission and queues
                 disabled queues), FIFO order and exactly-once,
                 notices with the group, pool balance
stall            As random, with 20 % of RAM writes refused          Shared pieces (RAM ready)
admission        Queue, group, shared and pool thresholds with no    Admission and queues, Table window
                 dequeue, per-reason and per-queue drops,
                 ``QUEUE_STAT``, ``GROUP_ADM``, the ``QUEUE_DROP``
                 write and a group change of a queue that holds
                 descriptors
rate             One queue dequeued every cycle                      Admission and queues
same_queue       Enqueue and dequeue of one queue in the same        Admission and queues
                 cycles, including an empty lane racing its last
                 element
ecc_desc         One flipped bit in every descriptor word, corrected Interrupts (``ECC_SINGLE``)
                 with no loss, exactly one count per descriptor
ecc_link         One flipped bit in every link word, corrected with  Interrupts (``ECC_SINGLE``)
                 no loss and counted
reset            Reset in traffic, then a new start                  Reset and initialization
regroup          A ``QUEUE`` write with a new group and new limits   Admission and queues, design review
                 on a queue holding descriptors lands whole and      row 15
                 moves the length to the new group's ``GROUP_ADM``
                 occupancy. Later admissions, queue and group drops
                 count in the new group, and after a move back with
                 the queue full the dequeues count in the old group
regroup_traffic  Queue 7 with 100 descriptors moves from group 3 to  Admission and queues
                 an empty group (9, or 5 at the reduced size) while
                 other queues are enqueued and dequeued and the
                 regroup event is taken late. Both groups'
                 occupancy, admission against a maximum at each
                 group's occupancy, counters and pool balance
regroup_churn    Queue 9 moves between two groups 40 times (20 at    Admission and queues
                 full size) while it is enqueued and dequeued every
                 cycle, with FIFO order, notice groups, both
                 groups' occupancy and pool balance
notice           As random, with ``i_notice_ready`` low in random    Notice flow control of the buffer
                 runs: no more than ``NOTICE_SKID`` notices after a  manager's design notes
                 fall, and no descriptor lost
regroup_walk     A ``QUEUE`` write with a new group while the        Table window (refused writes)
                 scheduler reports a walk ends with ``ERROR`` and
                 changes neither the map, the occupancies nor the
                 notices, and the same write is taken after the walk
================ =================================================== ===================================

Scheduler
~~~~~~~~~

The bench acts as the pacer and the buffer manager around ``stm_sched``. It
makes offers, takes exactly one answer per offer in offer order, and expects a
pick in the cycle of every taken answer, for the offered port and for a queue
whose group belongs to that port. It sends notices with the queue's group and
a frame length, and returns one result per pick in pick order, with the length
of the element picked. A pick of a queue whose backlog from notices less picks
is zero fails the test. The config bus writes and reads ``QUEUE_SCHED`` and
``GROUP_SCHED``, and every outcome is compared with ``ref_sched``. A write
whose queue or group gained or lost backlog around the request may go either
way, and the model then follows the unit.

Two checks hold in every test:

* In an SP group, no queue is picked while a queue of a higher priority holds
  an element noticed 40 or more cycles earlier. The 40 cycles cover the
  activation of a queue.
* Where every pick rotates its queue or group (quantum and frame length both
  9,216 bytes), no queue or group is served twice between two turns of another
  that stayed listed.

``o_port_backlog`` is compared with the model at quiet points, after the bench
has offered every port whose bit is still set, because an emptied group leaves
its port list only at an offer. A test with ``+STALL=10`` refuses 10 % of RAM
writes through a probe bound into every ``stm_ram_1r1w`` and sends notices at a
quarter of the rate, because notices cannot be paused. Such a test prints the
picks per offer without a bound.

================== =================================================== ===================================
Test               What it checks                                      Specification rule
================== =================================================== ===================================
smoke              Three notices in each of 16 queues, drained over    Scheduling
                   every port, ``o_port_backlog``, table reset values
one_queue          One port, group and queue: a pick for every offer   Scheduling
                   and no gap between picks
rotate             Every queue in group 0, each pick rotating: every   Scheduling (DWRR), design review
                   round serves every queue once in the order of the   row 4
                   first, picks per offer (4,096 queues at full size)
port_groups        Every group under port 0: every turn serves every   Scheduling (groups of one port)
                   group once in the same order, picks per offer
list_push          16 busy queues rotate while a new queue is          Design review row 4 (queue level)
                   activated in every cycle, so the class list takes
                   a pop, a rotation push and an activation push per
                   cycle. Fairness and picks per offer
dwrr_share         Four queues of a DWRR group with quanta 1:2:3:5,     Scheduling (DWRR)
                   different priorities and random lengths keep their
                   byte shares within 2 %
dwrr_fixed         As dwrr_share with 1,024-byte frames                Scheduling (DWRR)
priority           Strict order of eight priorities, a priority-0      Scheduling (SP)
                   queue taking over from a priority-7 queue, three
                   priority-1 queues sharing by quantum within 2 %
                   while a priority-5 queue gets nothing
sp_sparse          An SP group offered in every second cycle, whose    Scheduling (one pick per cycle)
                   priority-0 queue gets one 64-byte frame every 3 to
                   8 cycles over a backlogged priority-1 queue: at
                   least 0.998 picks per offer
port_sp_sparse     As sp_sparse for two groups of an SP port           Scheduling (one pick per cycle)
sp_dense           As sp_sparse with an offer in every cycle           Scheduling (one pick per cycle),
                                                                       The port calendar
port_sp_dense      As port_sp_sparse with an offer in every cycle      Scheduling (one pick per cycle),
                                                                       The port calendar
shaped_dense       As sp_dense under a shaped group, with a green      Scheduling (one pick per cycle),
                   queue of sparse frames and a red backlogged queue   Shaping
port_shaped_dense  As shaped_dense for two groups of a shaped port     Scheduling (one pick per cycle),
                                                                       Shaping
row16              Equal quanta of 9,216 bytes, 9,000-byte frames      Design review row 16
                   against 100-byte frames: equal byte shares within
                   4 % over 150 rounds
tables             Reset values, quanta below 9,216, indices beyond    Table window (refused writes)
                   the tables, modes 2 and 3, a port beyond
                   ``PORTS``, priority, mode and port changes of
                   backlogged queues and groups, a port change while
                   the emptied group is still listed, no answer for
                   tables of other units, and that an accepted port,
                   priority and mode change takes effect
restart            A restart with backlog on every queue from the      Soft reset
                   third group up, a blocked queue, a DWRR group in
                   mid-round and a spent shaped queue. No pick before
                   a new notice, the sweep within 4,100 cycles (4,099
                   at full size), tables and DWRR shares kept, and
                   the spent peak bucket full again: 7 picks before
                   its first hold. After a second restart, offered
                   in every cycle, the queue's bucket, a port's and
                   a group's each pass exactly 7 picks before their
                   first hold
random             Random notices, offers to random ports, result      Scheduling, Table window
                   latencies from 2 to 24 cycles, table writes of
                   random values and queues moved between groups
                   while idle
shaped_rotate      Under a 40 Gb/s port, a queue with a committed      Scheduling (class at every push),
                   30 Gb/s beside one that turns red while it rotates: Shaping
                   the port at its peak within 1% or one maximum
                   frame, the green queue at least at its committed
                   rate less its burst and within its share in
                   ``ref_hier``, the red one at most what the
                   committed rate leaves
port_shaped_rotate As shaped_rotate for two groups of a shaped port    Scheduling (class at every push),
                                                                       Shaping
random_shaped      As random, with every group and port shaped and     Scheduling (class at every push),
                   committed buckets of 5 to 200 Gb/s on every group   Walks
                   and on the 16 busy queues, so that colors change
                   while nodes rotate. At least one rotation must
                   change class
shaped_alone       One queue alone under a shaped group, with a        Scheduling (one pick per cycle,
                   committed bucket that turns it green and red while  class at every push)
                   it is offered in every cycle: one pick per offer,
                   and at least one rotation must change class
port_shaped_alone  As shaped_alone for one group alone under a shaped  Scheduling (one pick per cycle)
                   port
queue_rewrite_busy A queue parked at 1 Mb/s in a DWRR group whose peak  Eligibility and the wheel, Shaping
                   bucket is turned off while a sibling with frames of
                   9,216 bytes is picked in every cycle: the queue is
                   picked within 100 cycles of the acknowledge
group_rewrite_busy As queue_rewrite_busy for a parked group beside a   Eligibility and the wheel, Shaping
                   sibling group of the same DWRR port
shaped_lone_green  A red queue alone under a shaped group turns green  Scheduling (class at every push,
                   and must change class at a rotation. A green        one pick per cycle)
                   sibling of 9,216-byte frames then joins, and the
                   lone queue must make at least one pick for each of
                   the sibling's and most picks of 1,000 cycles, with
                   0.998 picks per offer. ``port_shaped_lone_green``
                   runs it for two groups of a shaped port
dense_activations  A notice in nearly every cycle, each to a random    Scheduling (eligibility, one pick
                   queue of the next group, with result latencies of   per cycle)
                   2 to 16 cycles, notices sent into the whole skid
                   and 40 % of the list units' RAM writes refused, so
                   that both levels activate a node in nearly every
                   cycle while the list units hold. Every notice is
                   picked once, no assertion fires, and the list units
                   must have held. Prints the peak fill of both
                   notice activation FIFOs
================== =================================================== ===================================

Calendar wheel
~~~~~~~~~~~~~~

The bench holds wheels of 16, 64, 256 and 4,096 nodes and clocks only the one
a test selects. It drives ``i_now`` from its own free-running count, which a test
starts at any value, for example just before a coarse slot boundary or 2\ :sup:`32`.
It parks nodes with due times before the park, inside the fine horizon, in
the coarse wheel and up to 2\ :sup:`26` cycles ahead, unlinks random parked
nodes, holds ``i_return_ready`` low at random and refuses RAM writes through a
probe bound into every ``stm_ram_1r1w``. An unlink can also be sent in the
cycle that meets a node shown on the return port.

Every node shown on ``o_return_valid`` must be parked and must have reached its
due time, and a node parked before its due time must have reached the start of
the first fine slot at or after it. Each park ends in exactly one return
or one unlink reported found, and an unlink that reports not found must be
matched by a return. Nodes with a due time still ahead at their park return in
the order of their fine slots, and in park order within a slot. Nodes already
due at their park are placed in the slot being drained, so they are checked in
park order among themselves only. At the end of every test a node still
parked more than ``4 * NODES + 4,000`` cycles after its earliest return fails
the test, each node still parked is unlinked and the wheel must stay quiet for
300 cycles.

Where a test checks the return bound, a node parked before its slot starts
must return within 4 cycles of the slot start for each slot the drain enters,
plus one cycle for each node returned since its slot started and one for each
cycle of ready low. The lateness figures (cycles from the slot start, or from
the park if that is later) are printed as ``MEASURE`` lines.

============= =================================================== ===================================
Test          What it checks                                      Specification rule
============= =================================================== ===================================
smoke         Eighteen nodes in the fine wheel in reverse slot    Calendar wheel
              order and one already due
random        Random parks over every horizon, unlinks, unlinks   Calendar wheel
              meeting returns and backpressure
stall         As random, with 40 % of RAM writes refused          Calendar wheel, Shared pieces
coarse        Coarse parks whose slot comes due in the run, fine  Calendar wheel (coarse slots)
              parks into the same slots later, parks near the
              horizon that must not return
wrap          As coarse, across the wrap of ``i_now``             Calendar wheel
overflow      Corner case (c): 40 nodes in one slot and 24 in the Calendar wheel (full slot), corner
              next with ready at 35 %, carried forward in order   case (c)
              within the return bound, then a whole wheel in one
              slot drained at one node per cycle
race          Unlinks swept from 6 cycles before to 12 after the  Calendar wheel (unlink and return)
              slot start, one switch point, then unlinks meeting
              the shown node with ready high in 30 % of cycles
current_slot  A park due at the end of the draining slot, made at Calendar wheel (order)
              every cycle of it, returns ahead of an earlier park
              due later
lateness      Sparse parks with ready high, every return within   Calendar wheel (return times)
              the bound
reset         Reset with nodes parked, a park from the first      Reset and initialization
              cycle after it, no stale return
random_16,    As random at 16 and 256 nodes, the sizes of the     Calendar wheel
random_256    port and group levels
lateness_256  As lateness at 256 nodes                            Calendar wheel (return times)
park_rate     A park offered in every cycle for 10,000 cycles     Calendar wheel (park rate, order)
              (1,500 at 256 nodes) with ready high for 70 %
              (97 %) of cycles, so the drain falls two or more
              slots behind. No park may wait, and the order of
              returns is checked
stall_burst   Forty rounds of a park due in the cycle it is made, Calendar wheel (order)
              behind five parks that fill the write queues to
              their hold level while every RAM write is refused
              for 110 cycles, with nodes of the next slot parked
              before. The drain must wait for the held park
cascade_race  Parks aimed at each cascade list in the 600 cycles  Calendar wheel (coarse slots)
              after it opens, over eight half spans at 256
              nodes, also whenever the move of its last node
              issues. A cascade close must wait for such a park
              at least once
============= =================================================== ===================================

Shaper
~~~~~~

The bench ``dv/shaper`` runs the three sizes (16, 256 and 4,096 nodes)
against the shaping functions of the reference model, which it applies with
the folding and write rules of the shaper's design notes. It checks every
landing and evaluation, every table response, and the due time of every
result with a budget of 0, within one cycle as those notes allow. The bench
``dv/shaper_macros`` runs the same testbench on the banked macro RAMs, where
the assertion ``writes_taken`` checks that no RAM write is refused.

================== ==========================================================
Test               Case
================== ==========================================================
``smoke``          A few writes, reads and charges
``refusals``       The refused writes and reads, and reads that show nothing
                   changed
``boundary``       Budget at 0 tokens, at exactly 9,216 less the allowance,
                   one byte under it, deep debt down to the floor, refill
                   capped at the burst
``green``          Red picks leave the committed bucket alone
``rewrite``        Rewrites of a node in debt to lower and higher rates, and
                   buckets turned off and on
``rates``          Due times at 1 Mb/s, 1 Gb/s, 100 Gb/s and 400 Gb/s
``every_cycle``    One node charged every cycle while it is rewritten
``random``         Random charges, writes, reads and evaluation backpressure
``reset``          Reset under traffic and a read in the first cycle after
``eval_hold``      A third write waits until an evaluation is taken
``full_bank``      Charges in every cycle to nodes that share one bank of the
                   macro RAMs
``rate_*``         Charges only while the node is pickable, and counts the
                   bytes of the 10^6 cycles after the node is first held back
                   (parked, or limited by its picks in flight), which must be
                   within 1% or one frame of the setting
================== ==========================================================

Register unit
~~~~~~~~~~~~~

The bench ``dv/regs`` drives ``stm_regs`` alone through the shared AXI4-Lite
master and its own channel drivers. A monitor pairs every write address with
its data, and every read with its reply, and checks each reply against a
shadow of the register map kept with the model's ``reg_*`` functions. A write
whose halves are both in by cycle R must reply in R + 2, and a read accepted
from R + 2 on must return the written value, a read accepted earlier the old
one. Replies must hold stable while their ready is low, and no ready may be
high in reset. An owner model answers the table commands after a set delay or
never, and the event inputs are driven by the bench. The header bench
``dv/regs_header`` compares every entry of ``sw/include/stm_regs.h`` with the
RTL packages and runs the ``PORT``, ``CALENDAR`` and layout tables against the
pacer.

============= =================================================== ===================================
Test          What it checks                                      Specification rule
============= =================================================== ===================================
ack_timeout   Table commands whose owner acks after 1 to 64       Table window
              cycles, never, or with an error
access        Reset value of every offset, every strobe lane of   AXI4-Lite slave, Registers
              every writable register, refused writes, then
              streams of 40 back-to-back writes and 60 writes
              interleaved with reads, with address and data
              together, address first, data first and mixed, and
              the write and read readies held low 1 to 5 cycles
first_cycle   Six resets with a write and a read presented in     Reset and initialization
              reset, taken in the first cycle after it, with
              replies pending into the reset and the sweep still
              running in two rounds
interrupts    Every ``IRQ_STATUS`` bit raised while masked,       Interrupts
              enabled, cleared with and without its byte lane,
              and an event 0 to 5 cycles into a clearing write
window        Window writes and a second command refused while    Table window
              busy, commands that start nothing, a refused read
              that keeps the data registers, unknown tables, the
              last entry and one beyond it of every table, the
              read-only table, and a command held until the sweep
              ends, each with the requests on the config bus
              counted
soft_reset    The restart held until the datapath is quiet and    Soft reset
              until a table command on the config bus has its
              ack, one restart cycle, ``CTRL`` and ``STATUS``
              through the sweep, a write of 0, and the refusal of
              a flush during the soft reset and of a soft reset
              during a layout switch
============= =================================================== ===================================

Top-level tests
---------------

The top-level bench ``dv/top`` drives ``stm_top`` at full size through its own
ports only. All configuration goes over AXI4-Lite, with the table window for
the tables, so no test reaches into the design to set it up. The one
hierarchical probe is a monitor on the documented interface from ordered
release to the buffer manager (``u_order.o_enq_valid``), which checks release
order and measures release rates. Two register tests also reach in without
setting anything up. ``irq_ecc`` and ``irq_errmon`` flip code bits in the
descriptor and link memories through the RAM wrapper's simulation hook, and ``soft_access`` watches the
datapath's ready to find the first cycle after a soft reset. The error tests
below reach into the RAM models in the same way.

The bench is built from these models, each an ``always`` block or a set of
tasks in ``dv/top``:

================ ==============================================================
Model            What it does
================ ==============================================================
Parser           Requests tickets on random or scripted flows and checks every
                 response exactly ``TICKET_LATENCY`` cycles after its request
Engines          32 engines complete each ticket after up to 900 cycles, with
                 random skips, illegal lengths, resent and out-of-window
                 completions. Every descriptor carries a unique pointer, so it
                 can be traced from completion to egress
Egress           Consumes with random stalls, returns running counts one port
                 per cycle, loses returns at random and answers sync requests
AXI4-Lite master Register reads and writes with random channel order and
                 delays, and the table window commands
Scoreboards      Release order per flow, admission and FIFO order per queue,
                 exactly-once delivery, the port of each descriptor, the credit
                 limit of each port, sync request timing and every counter
================ ==============================================================

A descriptor that reaches the egress while its port holds its credit limit or
more outstanding, counted against the last return the block has seen, fails
the test at once. Counters are compared with the model at quiet points, after
every request, completion and credit return has settled. ``CNT_DUPLICATES`` and
``CNT_LATE`` are checked as a sum, because whether a resent completion is
a duplicate or late depends on release timing that the top level does not
see. ``FREE_COUNT`` plus the model's queued descriptors must equal
``DESCRIPTORS`` at every quiet point.

The throughput checks of ``queue_rate``, ``rate_layouts``, ``ecc_single``,
``flush_rate`` and the rate and readiness tests count transfers over a window
that starts after the measured queues are full and ends before they empty.
They require at least 0.998 per cycle, which is one per cycle less two
transfers at each edge of a window of 2,000 cycles.

You run one test by hand as for the unit benches, for example:

.. code-block:: sh

   build/top/Vtb +TEST=mode_switch +SEED=2

The bench is split over these files in ``dv/top``:

================= ==============================================================
File              Contents
================= ==============================================================
``tb.sv``         The block, the shared state and traffic knobs, the model
                  reset, test selection, the watchdog and the test list
``tb_bfm.svh``    Parser, engines, egress and the scoreboards
``tb_axil.svh``   AXI4-Lite master, register and table window tasks, the
                  configuration tasks that mirror each write in the model
``tb_tests.svh``  Start-up, traffic and counter helpers and the tests
``tb_layout.svh`` The layout switch tests of the pacer
``tb_hier.svh``   The hierarchy tests with their feeder, byte counters, burst
                  watches and switch monitor, included after the test list so
                  that their processes come last
``tb_tiers.svh``  The tests of shaped classes and strict priority, with the
                  backlog watch and the share windows, included after the
                  hierarchy tests
``tb_offer.svh``  The rate and readiness tests, with the light port's
                  arrivals and the ticket ready watch
``tb_hold.svh``   The soft reset test of timed-out tickets, included last
================= ==============================================================

A test is a task ``test_<name>`` in ``tb_tests.svh`` with a line
```TOP_TEST(<name>)`` in the test list at the end of ``tb.sv``. The macro
gives every test an ``initial`` process of its own, which runs only when
``+TEST=<name>`` names it, and a name that no process claims fails the run.

To add a test, you write the task, add its ```TOP_TEST`` line at the end of
the list and list the test in ``dv/tests.list``. Keep new processes after all
others, because the simulator draws the seed of each process in declaration
order, and a process inserted earlier changes the random stimulus of every
test. Verilator inlines every task call into the process that makes it, so a
test must stay of moderate size. A long sequence that many tests repeat
belongs in a process of its own that tests call through a request and a wait,
as ``check_counters`` and the bus tasks do.

================ ================================================ ===================================
Test             What it checks                                   Specification rule
================ ================================================ ===================================
smoke            300 tickets on eight flows, in and out           Ticket requests, Completions
registers        Reset value of every register, SLVERR and read   Registers, Interrupts, Table window
                 data 0 on unmapped addresses, byte strobes,
                 refused writes to read-only registers, W1C and
                 ``o_irq``, reads that meet a write of the same
                 register, table reset values, read-only fields
                 and every refused table write
random_mixed     5,000 tickets on 64 flows, eight unordered,      Completions, Admission and queues,
                 with skips, illegal lengths, resent and          Dequeue stream and credits
                 out-of-window completions, disabled queues,
                 egress stalls and lost returns. A quiet point
                 with every port stopped checks the pool and the
                 queue tables
cpl_spacing      Chains of four tickets completed 1 to 4 cycles   Ordered completions (design review
                 apart in both orders, with skips, and pairs      row 1)
                 whose second ticket meets the release of the
                 first
single_flow_rate One ordered flow requested every cycle with      Ordered completions (row 2)
                 completions in order, at least 0.99 releases
                 per cycle
contention       1 to 4 flows released together keep every gap    Ordered completions (row 12)
                 at 4 cycles or less, 5 and 8 flows at most one
                 release per other flow
mode_switch      Ordered to unordered and back with tickets       Release mode and the boundary
                 outstanding and completions in flight, the       (row 9)
                 refused write while tickets are pending, the
                 boundary read back
credit_layouts   16x25G, 4x100G and 1x400G calendars with limits  The port calendar, Dequeue stream
                 of 1 to 6 and heavy egress stalls                and credits (row 5)
credit_resync    Lost returns healed by sync requests at          Dequeue stream and credits
                 ``RESYNC_INTERVAL`` = 150, then no sync request
                 at all with the interval at 0
queue_rate       Every queue holds two descriptors, then at       Admission and queues (target a)
                 least 0.998 enqueues and 0.998 dequeues per
                 cycle over 3,000 cycles
sched_share      Strict priority order, DWRR share of three       Scheduling
                 queues with quanta 1:2:3 and 1,024-byte frames
                 over 14,400 frames, and groups of one port in
                 turn (see below)
admission        Queue, group, shared and error drops with the    Admission and queues
                 ports stopped, per-queue drops, ``QUEUE_STAT``,
                 ``GROUP_ADM``, ``IRQ_STATUS.DROP`` and a
                 refused regroup
pool             Every one of the 65,536 descriptors queued with  Admission and queues
                 the ports stopped, then ``POOL`` drops,
                 ``FREE_COUNT`` 0 and a full drain
reset_traffic    ``i_rst_n`` in mid-traffic, then a ticket,       Reset and initialization
                 a completion, a credit return and both AXI
                 channels in the first cycle after it, a table
                 command during the sweep, and traffic after it
timeout_logs     ``TIMEOUT`` = 2,048 and ``ENGINE_LIFETIME`` =    Timeout, Registers, Interrupts
                 16,384 written over the bus. A lossy engine
                 drops 4 of 32 tickets, a dead engine all 24 of
                 its own, and 16 flows lose one ticket each,
                 200 cycles apart. ``CNT_TIMEOUTS``, both logs
                 in order and emptied by reads, 8 timeout and 4
                 late entries lost, the last 16 timeouts logged
                 in any order,
                 ``IRQ_STATUS.TIMEOUT`` with and without its
                 enable, ``o_irq``, and 16 background flows
                 delivered in order and exactly once
layout_nochange  Shadow tables after reset and after ``CALENDAR`` Layout switch
                 and ``PORT`` writes, then a switch that changes
                 nothing under 16x25G traffic ends within
                 ``GROUPS`` + 32 cycles and counts once
layout_busy      A switch of port 2's limit and slot 2 under      Layout switch
                 4x100G traffic, held by a frozen port 2. While
                 busy every refused write is checked, ports 1 and
                 3 keep sending, and with the interval at 0 only
                 the switch asks for syncs. Port 2 is then
                 released with every return lost
layout_switch    4x100G to 1x400G while the queues drain, every   Layout switch (corner case e,
                 return and 30 % of sync answers lost, refused    row 11)
                 ``GROUP_SCHED`` and ``LAYOUT_GRP`` writes while
                 busy, tables and group ports read back after it
layout_reset     ``i_rst_n`` while a switch waits for a held      Layout switch, Reset and
                 port, then the reset tables, traffic and a new   initialization
                 switch
table_traffic    The same scripted traffic at one enqueue and one Table window (cost to the datapath)
                 dequeue per cycle, twice from reset, without and
                 with back-to-back table commands to every owner.
                 The lost enqueues and dequeues per command are
                 printed as ``MEASURE`` lines and must be at most
                 one each
first_access     Three hard resets in mid-traffic, each with a    Reset and initialization
                 write and a read presented in reset and taken in
                 the first cycle after it
soft_access      A table command waiting through a soft reset,    Soft reset
                 and a write and a read in the first cycle after
                 the sweep
soft_traffic     A soft reset with backlog on half of the ports:  Soft reset
                 a ticket, a completion, a credit return and a
                 read taken in the first cycle after the sweep,
                 the configuration read back unchanged, each
                 flow's next ticket kept and now-serving equal to
                 it, the pool full, and the reference model's
                 counts and order after more traffic
soft_quarantine  A quarantined queue released by a soft reset     Soft reset
                 takes arrivals again, and the audit stays clear
soft_flush       A soft reset during a flush ends it without      Soft reset
                 ``FLUSH_DONE``, refuses a flush asked while it
                 runs, and keeps the flush counts
soft_midflight   A soft reset at a random point of traffic with   Soft reset
                 completions and releases in flight: completions
                 of older tickets are rejected as late, and the
                 reference model's counts and order hold after
                 more traffic
irq_resync       ``RESYNC`` from a lost credit return, raised,    Interrupts, Dequeue stream and
                 masked and cleared                               credits
irq_ecc          ``ECC_SINGLE`` and ``ECC_DOUBLE`` from bit flips Interrupts, Memory errors
                 in the descriptor memory's check bits
irq_errmon       ``FLUSH_DONE`` from a flush of an empty queue,   Interrupts, Queue flush, Stuck-queue
                 ``STUCK`` from a queue behind a held port, and   watchdog, Memory errors
                 ``QUARANTINE`` from check-bit flips in its next
                 pointers. ``AUDIT`` is not raised, because it
                 needs a fault in the design's own counts
header_fields    Every field of the landed tables written and     Table window, register header
                 read at the positions of ``stm_regs.h``, with
                 the read-only fields compared with the model
header_unowned   The same for ``PORT_SCHED``, the shaping         Table window, Shaping
                 tables, ``LAYOUT_GRP`` and the group priority
                 and quantum, with the refused shaping writes
ticket_wait      The request for ``B + 2048`` of a flow with an   Ticket requests, Release mode and
                 old ordered ticket stuck and one request behind  the boundary
                 it wait, ready stays low, and both are answered
                 in order once the stuck ticket is released
soft_ticket_wait As ``ticket_wait`` with a soft reset written     Soft reset, Ticket requests
                 while both wait: both answered in order after
                 the sweep with the tickets they would have got
                 at once, and the stuck ticket's completion late
rob_ecc          One bit flipped in every word of the ROB         Ordered completions (ECC),
                 descriptor RAM while eight descriptors wait: all Interrupts
                 delivered intact, ``CNT_ECC_SINGLE`` = 8 and
                 ``IRQ_STATUS.ECC_SINGLE`` set
ecc_single       One flipped bit in every descriptor of 1,024     Memory errors (target d)
                 queues of 8 and in every link a dequeue reads,
                 then at least 0.998 dequeues per cycle with a
                 correction in nearly every one; every
                 descriptor intact, counts and last addresses
ecc_desc_double  Two flipped bits in 40 descriptors queued on     Memory errors (review rows 3, 20)
                 port 3, more than its 32 credits: each dropped,
                 never sent, counted once in ``CNT_ECC_DROPPED``,
                 its entry freed and its credit given back
ecc_link_double  Two flipped bits in the next pointer of element  Memory errors, quarantine
                 5 of a queue of 20: 6 to 9 descriptors sent,
                 the rest kept in the queue and the pool,
                 ``QUARANTINE_LOG``, ``QUEUE_STAT``, arrivals
                 dropped as ``QUARANTINE``, a refused flush
flush_rate       A queue of 2,000 flushed while every other       Queue flush (target d, row 8)
                 queue is served: the end within the length
                 plus 64 cycles after the write and at least
                 0.998 dequeues per cycle of the other queues,
                 counted from 24 cycles after the write, when
                 the flushed queue's picks are out, to the
                 interrupt
flush_race       48 flushes of a queue holding one descriptor,    Queue flush (corner case d)
                 started 0 to 94 cycles after its port opens:
                 the descriptor either sent or counted in
                 ``FLUSH_COUNT``, both outcomes seen
flush_cases      An empty queue, a second flush refused while one Queue flush
                 runs, ``FLUSH`` and ``QUEUE_STAT`` while it
                 runs, 40 arrivals dropped as ``FLUSH``, the
                 queue used again afterwards
flush_double     Two flipped bits in link copy 1 at element 10 of Queue flush, quarantine
                 a queue of 40 being flushed: 33 freed, 7 kept in
                 the length, the queue quarantined
scrub            With the ports held, a single-bit error written  Memory errors (scrubber)
                 back and counted, and a double-bit error only
                 logged by the scrubber, then the clean read, and
                 the drop, its count and its interrupt at the
                 dequeue
scrub_once       Single-bit errors in 16 queue heads that the     Memory errors (scrubber)
                 dequeue corrects: ``CNT_ECC_DESC_SINGLE`` = 16
                 after two more scrub passes
flush_block      A queue of 1,000 alone on its port flushed while Queue flush (row 20)
                 the other ports are served: no pick of it from 8
                 cycles after the start, the end within the
                 length plus 64 cycles, then 300 arrivals all
                 sent with no empty pick
quarantine_block Two flipped bits in the next pointer of element  Memory errors, quarantine
                 5 of a queue of 60: no pick of the queue from 4
                 cycles after its quarantine is set, also for
                 later arrivals
scrub_link_bad   Two flipped bits in link copy 0 of one linked    Memory errors (scrubber, row 28)
                 entry and copy 1 of another, ports held: only
                 ``ECC_ADDR_LINK0`` and ``ECC_ADDR_LINK1`` log
                 them, with no count, interrupt or quarantine
scrub_link_fixed One flipped bit in link copy 0 of one linked     Memory errors (scrubber)
                 entry and copy 1 of another, ports held: both
                 written back, ``CNT_SCRUB_FIXED`` = 2 and
                 ``CNT_ECC_LINK_SINGLE`` = 2, clean reads later
scrub_stale      Every entry used once, then single-bit errors    Memory errors (scrubber)
                 just ahead of the scrubber in entries that 2,000
                 admissions take with the ports held: at least
                 one write-back dropped, every descriptor sent
                 intact
scrub_link_stale As ``scrub_stale`` for link copy 0, with entries   Memory errors (scrubber)
                 linked in their first use and linked again by
                 the admissions: at least one write-back dropped,
                 every lane intact
audit_traffic    Six flushes under random traffic with every      Conservation audit
                 kind of error and backpressure; ``AUDIT_STATUS``
                 stays 0
watchdog         Two queues behind a held port flagged once each, Stuck-queue watchdog
                 between the interval and the interval plus
                 ``QUEUES`` plus 16 cycles after their first
                 descriptor; no flag with the interval at 0
watchdog_parent  Two queues under a group and two under a port    Stuck-queue watchdog
                 shaped to 10 Mb/s with jumbo frames: none
                 flagged in four intervals while they are held
                 back; a queue behind a port without credits is
                 flagged
audit_plant      Bench ``top_audit``: the audit reads bit 1 and   Conservation audit
                 raises ``IRQ_STATUS.AUDIT`` on a copy of the
                 design that sends a notice for every drop
soft_ports       ``CTRL.SOFT_RESET`` alone in mid-traffic, with   Soft reset, Reset and
                 descriptors queued, tickets held in the reorder  initialization
                 buffer, a shaped queue in debt, a quarantined
                 queue and a port's consumed count held at the
                 egress. No ready from the cycle after the write
                 is applied, no sync request, no send after the
                 drain step (taken to end once nothing has been
                 released or sent for 64 cycles), and readies
                 back within 4,164 cycles of the drain's end. In
                 the first cycle with the readies up a ticket
                 request, a late completion, a credit return and
                 a register write and read are all taken. Then
                 ``CTRL``, ``STATUS``,
                 ``IRQ_STATUS.INIT_DONE``, ``FREE_COUNT``, a
                 table command that waited, the shaper, quantum
                 and group map kept, the quarantine released,
                 next ticket and now-serving equal, the port's
                 sent count and the consumed count returned in
                 the first cycle (the egress holds the port until
                 the read), the DWRR share 3:1, the shaped
                 queue's bucket full again but no frame beyond
                 its burst, allowance and rate, every old
                 completion counted late and no old descriptor
                 sent or released. ``CNT_RELEASED`` may exceed
                 and ``CNT_ACCEPTED`` may trail the model by up
                 to 16 descriptors that were inside the pipeline
                 at the write, and both count on exactly
flush_sched      A queue of 2,000 flushed beside a queue of 3,000 Queue flush, Scheduling
                 in the same group on the only open port: the
                 busy queue keeps at least 0.98 dequeues per
                 cycle during the flush, and the port's idle
                 cycles are printed
flush_parked     A 1 Gb/s queue of 40 jumbo frames flushed while  Queue flush (parked queue)
                 parked: the flush ends within its length plus 64
                 cycles, and three new frames wait until the
                 queue's due time, from 64 cycles before to 320
                 after it
================ ================================================ ===================================

Every counter check also reads ``AUDIT_STATUS``, so every top-level test
checks that the audit raises no false alarm.

The error tests inject faults by flipping bits in the simulation model of
``stm_ram_1r1w`` through hierarchical references to its ``flip_bit`` and
``peek`` functions, which exist only in the plain model, so they run on
``dv/top`` and not on ``dv/top_macros``. They find the entry of a descriptor
by reading every word of the descriptor memory. The watchdog test times each
flag from the watchdog's flag output inside the block and checks what was
flagged through ``STUCK_LOG``. Its lower bound is taken from the descriptor's
release into the buffer manager, a few cycles before the notice that starts
the wait, so it is looser than the specification by those cycles.

The link scrubber also reads link words that a dequeue corrected on the fly
and finds them wrong again in their entries. Tests with many flipped words
therefore wait for two scrub passes and check the link copies' counts between
the number flipped and that number plus ``CNT_SCRUB_FIXED``. A descriptor word
is counted once.

The bench ``dv/top_audit`` builds from a copy of the RTL under
``build/top_audit`` that its ``prepare.sh`` writes before each run, with the
line that sends the notices changed to send one for every drop too, so the
audit's count of admissions runs ahead of the queued descriptors. The test runner calls
the ``prepare.sh`` of every bench that has one, and a bench that cannot be
prepared fails to build.

The layout tests take the cycle of the install from the pacer's
``o_switch_install``. In that cycle the bench checks that no affected port has
a descriptor outstanding in its own egress model, and switches its calendar,
limits and group map to the new layout, so every later send is checked
against the new one. From ``GROUPS`` + 80 cycles after the start until the
install, an affected port must send nothing. The egress model's
sync interval checks are off while a switch runs, because a switch asks for
syncs ahead of the interval.

In ``sched_share`` the dequeue log is checked over every window in which the
three queues stay backlogged. A queue's bytes in a window must lie within one
quantum plus 9,216 bytes for each of 16 picks in flight of its proportional
share. The bench cannot see how many picks are in flight, so it uses the
largest number the specification allows. The whole window is long enough for
that bound to be at most 1.5 % of its bytes, and the long-run share must lie
within it.

Every engine of the other tests completes within 900 cycles, so only
``timeout_logs`` exercises the stuck-ticket timeout. The top level does not
see a timeout when it happens. The model therefore skips a lost ticket either
when a later ticket of its flow is released, which fails the test if the
ticket cannot have expired yet, or once 17 ticks and 8 cycles have passed since
its issue. The losses of different flows lie more than one tick plus 8 cycles
apart, so both give the order in which the block logs them. The hold table is
modelled with 144 cycles of slack around each join for the same reason. A
lost head is not skipped in the model while the model's ranges and expired
lost heads could leave fewer than two free ranges in the block, and the
timeouts that waited for a range are logged in an order that the
specification leaves free, so that log is compared as a set.

Rate and readiness tests
~~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``tb_offer.svh`` check that no cycle is lost where the
specification promises one transfer per cycle. They cover a backlogged port
beside a light one, a mixed layout, a lone child of a shaped parent that
changes class, and the ticket port while flows time out. ``soft_hold`` in
``tb_hold.svh`` checks that a timed-out ticket stays held through a soft
reset.

``ticket_dead_flows`` runs on ``top_macros`` with seeds 1 to 5 and 11. The
simulator and Verilator draw different flows and lifetimes from one seed. It
bounds the ROB's occupancy from above by the requests taken, less the live
flow's releases and the timeouts that the model is sure of. A skip of the live
flow counts as held until a later ticket of the flow is released, and both
counts are taken four cycles late. A low ``o_tkt_ready`` with no request
waiting and at least four entries free by that bound fails the test.

``soft_hold`` also runs on ``top_macros``. Once the reissued ticket is
answered, the bench drops its range from the model, because the answer shows
that the hold has ended. The model would otherwise wait for the latest end
that the specification allows, and the new ticket would time out in the
engine.

``tb_tickets.svh`` holds two more tests of this kind. In ``soft_outstanding``
the model holds the numbers that were outstanding at the soft reset as a range
that joined at their latest expiry, because their completions are late and an
engine may send them until ``ENGINE_LIFETIME`` after that expiry. The test
accepts either outcome that the specification leaves open: the old number is
issued again at once and its old completion is still rejected, or the request
waits and is answered no earlier than ``TIMEOUT`` plus ``ENGINE_LIFETIME``
after the old issue.

``ticket_dead_bank`` picks the 40 dead flows among the ids that differ from the
live flow by one value in two of its three nibbles, so they share its bank of
the per-flow RAMs on the macro mapping. The top level shows no timeout as it
happens, so the test reads ``CNT_TIMEOUTS`` throughout the window. Each read
may count no dead ticket requested less than ``TIMEOUT`` before the read, and
must count every one whose skip was due 16 cycles before it. A skip is due
17/16 ``TIMEOUT`` plus 8 cycles after the request, and at least 4 cycles after
the previous one. With these times the ROB holds little more than the requests
of the last hundred cycles, so ``o_tkt_ready`` must stay high unless a request
waits, and the ROB bound of ``ticket_dead_flows`` must stay below 256.

``ticket_bank_rate`` in ``tb_bank.svh`` draws 8 to 32 flows whose three
nibbles XOR to one value, so they share a bank of the per-flow RAMs on the
macro mapping, and requests them in turn in every cycle. Every flow is ordered
and no ticket is skipped, so the requests taken less the releases, the latter
counted four cycles late, bound the ROB entries in use from above. The test
compares this count with the model's outstanding tickets in every cycle. A
low ``o_tkt_ready`` that no request wait, table command or shortage of ROB
entries explains fails the test.

================== ================================================ ===================================
Test               What it checks                                   Specification rule
================== ================================================ ===================================
offer_light_port   Port 0 in the even calendar slots and port 1 in  The port calendar (target a)
                   the odd ones, both with limits of 64. Port 1's
                   queue holds 3,000 descriptors of 64 bytes, and
                   port 0's queue gets one every 4, 3, 6 or 12
                   cycles from an ordered flow completed 3 cycles
                   after its response. Each spacing keeps at least
                   0.998 sends per cycle over 2,000 cycles
offer_mixed_layout 2x100G and 8x25G, with ports 0 and 1 in          The port calendar, Scheduling
                   alternate even slots, ports 2 to 9 in the odd    (target a)
                   slots, the 256 groups spread over the ten ports
                   and limits of 64. 8,000 descriptors of random
                   queues and lengths are queued, then one arrives
                   per cycle. At least 0.998 sends per cycle over
                   10,000 cycles
offer_shaped_port  Port 0 in shaped mode with one busy group, whose Scheduling, Shaping (target a)
                   committed bucket is 32 bytes per cycle (rate
                   2,147,483,648, burst 20,000), and 4,000
                   descriptors of 64 bytes with a limit of 64. From
                   700 cycles after the port opens, when the group
                   turns red and green in turn, at least 0.998
                   sends per cycle over 2,500 cycles
offer_shaped_group As ``offer_shaped_port``, with group 0 in shaped Scheduling, Shaping (target a)
                   mode and the committed bucket on its one busy
                   queue
ticket_dead_flows  ``TIMEOUT`` = 64 and ``ENGINE_LIFETIME`` drawn   Ticket requests, Timeout
                   from 300 to 3,000. Requests come every cycle for
                   6,000 cycles, one in eight for one of 40 dead
                   flows whose tickets all time out, and the rest
                   for one live flow completed 4 cycles after its
                   response, half as skips. The flows are drawn at
                   random. ``o_tkt_ready`` may be low only while a
                   request waits or while fewer than four ROB
                   entries can be free, and at least 0.998 requests
                   per cycle are taken
soft_hold          ``TIMEOUT`` = 64 and ``ENGINE_LIFETIME`` =       Timeout, Soft reset
                   24,000. Ticket 5 of flow 300 times out, a soft
                   reset follows, and 4,095 tickets of the flow are
                   completed 2 cycles after their responses. The
                   next request, for ticket 5 again, is not
                   answered until 24,064 cycles after the old
                   ticket's issue. The old completion, sent 5
                   cycles after that request, is counted in
                   ``CNT_LATE``, logged and dropped, and ticket 5
                   releases the new descriptor only, in ticket
                   order
soft_outstanding   ``TIMEOUT`` = 4,096 and ``ENGINE_LIFETIME`` =    Timeout, Soft reset, Ticket
                   24,000. A ticket of a flow is held back and a    requests
                   soft reset follows within 300 cycles. The flow
                   is issued 4,095 tickets, each completed 2 cycles
                   after its response, and then requests the old
                   number again. The old completion, sent 5 cycles
                   after that request, adds 1 to ``CNT_LATE`` and
                   nothing to ``CNT_COMPLETIONS``, and the number
                   releases the new descriptor only, which reaches
                   the egress
soft_three_flows   As ``soft_outstanding`` with three flows, each   Timeout, Soft reset, Ticket
                   holding one to three tickets at the soft reset,  requests
                   brought round to their old numbers in turn
ticket_dead_bank   As ``ticket_dead_flows`` with every descriptor   Ticket requests, Timeout
                   in one queue and the 40 dead flows in the live
                   flow's bank. Every dead ticket is counted in
                   ``CNT_TIMEOUTS`` within its window, and
                   ``o_tkt_ready`` stays high
ticket_bank_rate   ``TIMEOUT`` = 0. Requests come every cycle for   Ticket requests
                   4,000 cycles, for 8 to 32 flows of one bank in
                   turn, each ticket completed 4 cycles after its
                   response for a random queue. ``o_tkt_ready``
                   stays high, at least 0.998 requests per cycle
                   are taken, and every descriptor is released once
                   in ticket order and sent
================== ================================================ ===================================

SP offers, lone children and hold unit events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``tb_events.svh`` check an SP port beside a backlogged port, a
child alone under a shaped parent that turns green, a parked node whose peak
bucket is turned off while its sibling is picked in every cycle, and table
commands under one completion and one send per cycle. The table commands go
through the window with no bus delay, and each is timed from the reply to its
``TBL_CMD`` write to the status read that finds it done. A status read that
still finds it busy 64 cycles or more after that reply, or an ``ERROR`` for a
legal command, fails the test, and so does any assertion of the design.

The share bound of ``shape_lone_green`` comes from DWRR with equal quanta of
9,216 bytes: each child's bytes lie within one quantum plus 24 maximum frames
(230,400 bytes) of half the window's bytes. The send bound of the parked
rewrite tests is one turn of the sibling, which is one quantum of 64-byte
frames (144 picks), plus 24 picks in flight and 32 cycles of the pick and
send pipeline, 200 cycles in all.

===================== ============================================= ===================================
Test                  What it checks                                Specification rule
===================== ============================================= ===================================
offer_sp_port         Port 0 in the even slots and in SP mode, with The port calendar, Scheduling
                      group 0 at priority 0 and group 16 at         (target a)
                      priority 1, and port 1 in the odd slots, both
                      with limits of 64. Group 16 and port 1 each
                      hold 3,000 descriptors of 64 bytes, and group
                      0 gets one every 3 to 8 cycles from an
                      ordered flow. Each port sends at least 0.49
                      and both together at least 0.998 per cycle
                      over 2,000 cycles
sp_port_dense         A random port in SP mode, alone with traffic  The port calendar, Scheduling
                      under the reset calendar, so it is offered    (target a)
                      in every cycle, with a priority-0 group fed
                      one 64-byte descriptor every 3 to 8 cycles
                      from an ordered flow and a priority-1 group
                      holding 4,000. The port sends at least 0.998
                      per cycle over 2,500 cycles, every sparse
                      descriptor is sent, and each is passed by at
                      most 40 sends of the backlogged group
sp_group_dense        As ``sp_port_dense`` one level down, with the The port calendar, Scheduling
                      port in DWRR mode and its group in SP mode    (target a)
                      over a sparse and a backlogged queue
shape_lone_green      Group 0 in shaped mode on port 0 with queue 0 Scheduling, Shaping
                      unshaped and 4,000 descriptors of 64 bytes.
                      200 cycles after the port opens, queue 0's
                      committed bucket is set to 400 Gb/s with a
                      burst of 20,000. 400 cycles later queue 1,
                      green at 400 Gb/s with the largest burst,
                      gets one 9,216-byte frame per cycle. Over
                      1,000 cycles both keep backlog, each sends
                      within 230,400 bytes of half of both, and
                      queue 0 sends more than half the frames
shape_lone_green_port As ``shape_lone_green`` one level up, with    Scheduling, Shaping
                      port 0 in shaped mode and groups 0 and 16
parked_rewrite_queue  Queue y with a peak bucket of 1 Mb/s and a    Eligibility and the wheel, Shaping
                      burst of 9,216 and 80 jumbo frames, its
                      unshaped sibling with 3,920 frames of 64
                      bytes, limit 64. y sends at most two frames
                      and is parked. Its peak bucket is then turned
                      off, and y sends within 200 cycles of the
                      end of that command
parked_rewrite_group  As ``parked_rewrite_queue`` with the peak     Eligibility and the wheel, Shaping
                      bucket on a group and the sibling in another
                      group of the same port
eval_traffic_group    24 queues on 24 groups over every port, 12    Table window, Shaping
                      ordered flows of 64-byte frames completed 4
                      cycles after the response, 10,000
                      descriptors queued first. 200 writes of the
                      groups' peak buckets, one every 5 to 150
                      cycles, with rates spread evenly over the
                      decades from 1 Mb/s to 400 Gb/s and 10% off,
                      each read back
eval_traffic_random   The traffic of ``eval_traffic_group`` with    Table window, Shaping
                      240 random commands 0 to 20 cycles apart:
                      shaper writes at every level and bucket,
                      shaper, scheduling, calendar, credit limit
                      and ``QUEUE`` entries written back with their
                      own values, and reads of any table. Also on
                      ``top_macros``
===================== ============================================= ===================================

Activations in nearly every cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``tb_activate.svh`` make nearly every descriptor find its queue
and its group empty, so both scheduler levels activate a node in nearly every
cycle. Every descriptor must leave exactly once, and any assertion of the
design fails the test. They run on ``top`` and ``top_macros``.

=============== ================================================== ===================================
Test            What it checks                                     Specification rule
=============== ================================================== ===================================
activate_spread ``TIMEOUT`` = 0 and 16 ordered flows requested in  Scheduling (target a)
                every cycle. Completion k comes 1 to N cycles
                after its response (N drawn from 1 to 50) with 64
                to 256 bytes for a random queue of group (g + k)
                mod 256. From 1,000 to 12,000 cycles after the
                readies rise, tickets, completions, releases and
                sends each reach at least 0.99 per cycle
reset_spread    A hard reset under random traffic, then one        Reset and initialization,
                request per cycle to random queues of all 4,096    Scheduling
                and random traffic with errors and backpressure
=============== ================================================== ===================================

Hierarchy tests
~~~~~~~~~~~~~~~

The hierarchy tests set shapers, arbitration modes, quanta, priorities and the
layout through the table window only, keep the measured queues backlogged, and
compare what each node sends on the dequeue stream with ``ref_hier``. They run
at full size (4,096 queues, 256 groups and 16 ports), and every checked shaped rate is
measured over a window of exactly 1,000,000 cycles.

The bench counts the bytes of every queue, of every group through its
queue-to-group map, and of every port, from ``o_deq_*``. A feeder keeps each
measured queue at a fixed number of descriptors between the ticket request
and the dequeue. It issues them on 16 ordered flows whose engines complete in
order after 4 cycles, so a queue never runs dry and the pool never fills. A
window starts after a settling time that is at least the time at which the
slowest node of the test is first held back by its shaper. The model gives that
time from the node's burst, its debt allowance and the rate it could otherwise
send.

``ref_hier`` computes every node's long-run rate from its settings and the
offered load. The ports share one descriptor per cycle by calendar slots among
the ports that want them, each port's rate is shared among its groups by the
port's mode, and each group's rate among its queues by the group's mode. Each
share is a weighted max-min fill, by priority class in SP, by quanta within a
class, and in shaped mode committed rates first. The tests check the following
bounds:

* A node whose own peak decides its rate must send within 1% or 9,216 bytes
  of its peak rate times the window.
* A node whose rate comes from sharing must send within one quantum plus
  9,216 bytes for each of 16 picks in flight of its share, or 1%, whichever
  is larger.
* A committed rate is a floor, with the same 1% or 9,216 bytes.

Every shaped node is also watched over every interval of every test. The bytes
it sends in an interval must not exceed its burst, plus its debt allowance,
plus its rate times the interval and 512 cycles for the spread between pick and
send. This is the rule that no bucket exceeds its burst as seen at the ports,
and it fails a pick beyond the allowance (design review row 18). The
``MEASURE`` lines give each rate in Gb/s, the expected rate and the error in
bytes.

The tests of ``tb_tiers.svh`` take the bound of a DWRR share from the
specification as it stands, one quantum plus 9,216 bytes for each of 24 picks
in flight, and apply it to every window between samples taken 2,000 cycles
apart, not only to the whole run. Such a check holds only while the children
stay backlogged, so these tests also record the least length of every queue
that a check rests on and fail when it ran lower than the check needs.

In shaped mode the specification fixes the committed floors and the order of
the classes, but not how the excess is split when a child moves between the
classes. ``arbitrate`` adds the excess by quanta on top of the committed
rates, while ``shaped_round_share`` gives each child the larger of its
committed rate and its turns in the red rounds, which follows when every green
pick uses the committed tokens whatever the child's class. ``shape_tiers_group``
prints both and checks only what either split implies.

``layout_drain`` starts its switches through the install monitor of the layout
switch tests, which mirrors the new layout in the cycle of the install. On top
of that monitor it checks that no affected port sends, once its picks are out,
until every affected port has drained, and it lets a group's descriptors leave
on its old or its new port until ``LAYOUT.busy`` reads 0.

================= ================================================ ===================================
Test              What it checks                                   Specification rule
================= ================================================ ===================================
rate_layouts      Every one of the 4,096 queues holds two          Target (a), The port calendar
                  descriptors of random length, then random
                  traffic runs over all queues and groups in
                  16x25G, 4x100G and 1x400G, set through
                  ``CALENDAR`` and ``GROUP_SCHED``. Each layout
                  keeps at least 0.998 enqueues and 0.998
                  dequeues per cycle over 4,000 cycles, and every
                  port in use sends
shape_400g        1x400G with port 0 shaped at 400 Gb/s and an     Target (b), Shaping, design review
                  18,432-byte burst, 32 queues in 8 groups         rows 3 and 6
                  carrying 128-byte frames. The port sends at
                  least 0.99 frames per cycle, and so is charged
                  in every cycle, until its first park. Its rate
                  over 1,000,000 cycles then lies within 1% of 400
                  Gb/s, and each queue's share of it within the
                  sharing bound
shape_every_cycle One queue at 216 Gb/s under a group at 300 Gb/s  Shaping, design review row 6
                  and port 0 at 400 Gb/s, with 64-byte frames. The
                  three nodes are charged in every cycle until the
                  queue is first parked (at least 0.99 frames per
                  cycle over about 100,000 cycles), and the burst
                  watches hold all three for 100,000 cycles after
                  the park. The rate after the park is printed
shape_rates       Target (b) at every level and corner case (c),   Target (b), Shaping, Eligibility
                  in 16x25G. 200 queues at 1 Gb/s with 9,216-byte  and the wheel, design review row 4
                  frames under group 0 send two frames each in
                  round order, the second shorter by what 0.9
                  cycles earn for each queue ahead of it, so more
                  than 64 fall due within 64 cycles. Every one
                  returns from 64 cycles before to 456 cycles
                  after its due time, in park order where the
                  later park is not due earlier. Beside them run
                  eight queues at 1 to 1.5 Gb/s, group 18 at 20
                  Gb/s over four unshaped queues, port 3 at 40
                  Gb/s over two groups, a 100 Gb/s queue, and a 25
                  Gb/s queue under a 10 Gb/s group. Every shaped
                  node lies within 1% or 9,216 bytes over
                  1,000,000 cycles, as do group 0's sum and the
                  shares under group 18
shape_phases      Two windows of 1,000,000 cycles. Group 22 is in  Target (b), Shaping (rewrite of a
                  shaped mode at 60 Gb/s, and queue 352 (committed parked node, committed rate),
                  20 Gb/s, peak 50 Gb/s) runs alone at its peak in design review rows 7 and 17
                  the first. Then queue 353 (committed 20 Gb/s)
                  and an unshaped queue join, and in the second
                  window the group stays at 60 Gb/s and both
                  committed rates are met. Corner case (b) runs
                  beside it: queues at 100 Gb/s (in deep debt), 1
                  Gb/s and 10 Gb/s, all with 9,216-byte frames,
                  are measured in the first window and rewritten
                  to 1, 10 and 2 Gb/s, each shortly after a send
                  so that it is parked with no pick in flight. The
                  deep-debt queue sends again within 33,178 cycles
                  (one maximum frame at 1 Gb/s) plus 2,000, and
                  every new rate holds in the second window
sp_to_dwrr        Group 26 in SP with queues of priority 0, 3 and  Changes under backlog, Scheduling,
                  7 (quanta 1:2:3), under port 10 in SP beside     design review row 10
                  group 42 of priority 5. The lower priorities
                  send nothing for 20,000 cycles. The group
                  switched to DWRR under backlog then shares by
                  quanta, with the starved queue's share printed,
                  and the port switched to DWRR shares between its
                  groups by quanta, each within one quantum plus
                  16 maximum frames
layout_drain      Corner case (e) with traffic on 64 queues and    Layout switch, Dequeue stream and
                  egress stalls: 16x25G to 4x100G, then to 1x400G  credits, design review row 11
                  with port 2 held at the egress and every credit
                  return lost around the start, then to a mix of
                  2x100G and 8x25G, then to 200G and 8x25G with
                  port 1 held. Writes refused while busy, no send
                  on an affected port after the stop until every
                  affected port has drained, unaffected ports
                  sending while the switch is held, a sync request
                  when returns were lost, the switch count, the
                  tables after each switch, and a switch that
                  changes nothing ending at once
shape_levels      Target (b) at the queue and group levels in one  Target (b), Shaping, Accuracy
                  window of 1,000,000 cycles after 40,000 cycles
                  of settling. Queues at 1, 1.2 and 1.5 Gb/s with
                  frames of 8,000 to 9,216 bytes, 200 queues at 1
                  to 2 Gb/s with random frames moved under group
                  2, group 4 at 20 Gb/s beside unshaped group 20
                  under port 4 at 50 Gb/s, and group 6 (committed
                  20 Gb/s, peak 50 Gb/s) alone under port 6 in
                  shaped mode at 60 Gb/s. Each node at its own
                  peak lies within 1% or 9,216 bytes, group 2
                  within the sum of its queues' bounds, group 20
                  within the bounds of port 4 and group 4
shape_green       Group 6 runs above its committed rate under      Target (b), Shaping (committed
                  port 6 in shaped mode at 60 Gb/s for 100,000     rate), Scheduling
                  cycles, at its 50 Gb/s peak. Then groups 22
                  (committed 20 Gb/s) and 38 (always red) congest
                  the port, and over 1,000,000 cycles the port
                  stays at 60 Gb/s, both committed rates are met,
                  and group 38 gets no more than the 20 Gb/s that
                  the committed rates leave
shape_rewrite     Corner case (b) at the queue and the group level Shaping, Eligibility and the wheel
                  with 9,216-byte frames: 1 to 3 Gb/s (still
                  parked), 10 to 2 Gb/s (debt clamped) and 1 to 10
                  Gb/s (pickable at once), each written 300 cycles
                  after a send. The next send comes from 64 cycles
                  before to 320 cycles after the due time that
                  ``shape_rewrite_due`` computes from the tokens
                  at either end of the write, and a node that
                  still parks sends again one frame time later
wheel_crowd       Corner case (c) at both wheel levels: 256        Eligibility and the wheel
                  queues at 1 Gb/s under groups 0 to 15 and 256 at
                  0.25 Gb/s under groups 16 to 31 send one
                  9,216-byte frame, then a second frame sized so
                  that every queue of a side falls due at one
                  cycle (about 30,000 and 120,000 cycles ahead,
                  so in a fine and in a coarse slot), and a third.
                  Every third frame leaves, none more than 64
                  cycles before its due time, none more than
                  1,344 cycles after it (plus 65,536 for the
                  coarse side), and within each group in park
                  order where the later park is due no earlier
shape_tiers_group Group 44 in shaped mode with four queues of      Scheduling (shaped mode), Shaping
                  quanta 1:2:1:2. First the group is held to 200   (committed rate), target (b)
                  Gb/s by its own shaper while queues 704 and 705
                  are committed 120 and 160 Gb/s, with bursts
                  that hold the group's burst and debt allowance,
                  so both stay green. Over 250,000 cycles the red
                  queues 706 and 707 send nothing and the green
                  ones share by quanta. Then the
                  group's peak is turned off, port 12 is held to
                  200 Gb/s, and the committed rates are lowered to
                  100 and 20 Gb/s under backlog: both floors are
                  met within 1% over 1,000,000 cycles, the red
                  queues share by quanta, each green queue gets at
                  least its turns in the red rounds, and queue 704
                  meets its floor only by moving between the
                  classes
shape_tiers_start As shape_tiers_group with committed bursts of    Scheduling (shaped mode), Shaping
                  20,000 bytes, which the group's start at its     (committed rate)
                  burst and debt allowance can use up. The same
                  checks. A known failure, because the specified
                  class rule keeps a child that was red at a
                  rotation in class 1 until class 0 is empty
sp_share          Port 13 in SP over group 29 (priority 0) and     Changes under backlog, Scheduling
                  group 45 (priority 6), group 29 in SP over
                  queues of priority 0, 4 and 7 (quanta 2:1:3),
                  every queue filled before the port opens. The
                  starved group and queues send nothing before
                  their write is issued. The port is switched to
                  DWRR first and the group after it, and in every
                  window of 20 samples 2,000 cycles apart from
                  each write the groups and then the queues share
                  by quanta within the DWRR bound
sp_shaped         Port 14 in SP at 100 Gb/s over group 30          Scheduling (SP), target (b)
                  (priority 0, 50 Gb/s) and group 46 (priority
                  2), group 30 in SP over queue 480 (priority 0,
                  20 Gb/s) and queues 481 and 482 (priority 3,
                  quanta 1:2). Every shaper at its own peak
                  within 1%, the lower queues and group take what
                  the shaped classes leave, within the sum of
                  those bounds, and queues 481 and 482 share it
                  by quanta
shape_slow_levels Target (b) at 1 Gb/s with frames of 8,000 to      Target (b), Shaping, Accuracy
                  9,216 bytes for port 15 over an unshaped group
                  and for group 50 over unshaped queues, each
                  within 9,216 bytes over 1,000,000 cycles
shape_switch      Corner case (e) with shapers: 16x25G to 4x100G,  Layout switch, target (b)
                  then port 0 at 40 Gb/s, group 5 at 10 Gb/s and
                  queue 96 at 1 Gb/s with jumbo frames on ports 0
                  to 2, and unshaped groups 4 and 7. The switch
                  to 1x400G starts 300 cycles after a send of
                  queue 96, which stays parked through it, with
                  the burst watches on. Then over 1,000,000
                  cycles every shaper holds its rate under the
                  merged port within 1% or 9,216 bytes, and
                  groups 4 and 7 share the rest within the DWRR
                  bound plus the port's tolerance
================= ================================================ ===================================

Configuration under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests write the tables while the datapath is busy or while a node is
parked on the wheel, and are found in ``tb_cfgwrite.svh`` and
``tb_rejoin.svh``. A command may end with ``ERROR`` after the register
block's 64-cycle time-out, and the tests then require that it changed
nothing. Every entry they check has a known value that no other command's
answer can carry by chance.

The rejoin tests shape one node at 10 Gb/s with a 9,216-byte burst and give
its queue 9,216-byte frames, so it sends three frames and is parked about
1,760 cycles. The change is written 800 cycles after the third send. The due
time of frame n is the cycle at which ``shape_due`` finds the node pickable
with its burst, its rate since the first send and n - 1 frames charged, and a
frame is on time from 64 cycles before to 320 cycles after it. The sibling
that competes with the node is kept backlogged with 64-byte frames while the
egress consumes at half rate, which the backlog watch confirms.

===================== ============================================ ===================================
Test                  What it checks                               Specification rule
===================== ============================================ ===================================
shape_write_traffic   Both buckets of 24 queues, their 24 groups   Table window, Shaping
                      and every port set to 400 Gb/s or more, the
                      queues backed up, then 64-byte frames on 12
                      ordered flows completed after 4 cycles, so
                      one completion and about one dequeue per
                      cycle, while 200 random legal shaper writes
                      at every level and bucket come 5 to 150
                      cycles apart. A write that ends without
                      ``ERROR`` reads back as written and one that
                      ends with ``ERROR`` reads back unchanged, at
                      once or 100 to 300 cycles later, and every
                      entry reads back so at the end
regroup_walk          Port p holds 64 backlogged groups of         Admission and queues, Changes under
                      priorities 1 to 7 with its credit limit at   backlog, Table window
                      0. In each of four rounds a ``PORT_SCHED``
                      write switches it between SP and DWRR, and
                      the next command, a ``QUEUE`` write, moves a
                      backlogged queue of another port between
                      groups on two further ports. A write that
                      ends without ``ERROR`` is in force and one
                      that ends with ``ERROR`` changed nothing, as
                      the following read of the queue's entry,
                      both groups' occupancies and the port that
                      the queue's six frames then leave on show
rejoin_group          A parked queue moved by a ``QUEUE`` write to Scheduling, Changes under backlog,
                      a group on another port. Its five later      Eligibility and the wheel
                      frames leave on the new port, each on time
rejoin_priority       A parked queue of priority 5 in an SP group  Scheduling (SP), Changes under
                      raised to priority 0 while a sibling of      backlog, Eligibility and the wheel
                      priority 3 is backlogged. Its three later
                      frames leave on time, ahead of the sibling
rejoin_port           A parked group of priority 5 on an SP port   Scheduling (SP), Changes under
                      moved by one ``GROUP_SCHED`` write to        backlog, Eligibility and the wheel
                      another SP port, where a group of priority 3
                      is backlogged, and raised to priority 0. Its
                      five later frames leave on the new port,
                      each on time
rejoin_group_priority As rejoin_priority one level up, with a      Scheduling (SP), Changes under
                      parked group of priority 5 and a backlogged  backlog, Eligibility and the wheel
                      group of priority 3 on an SP port
rejoin_mode           A parked queue of priority 5 in a DWRR group Scheduling, Changes under backlog,
                      whose sibling of priority 3 is backlogged.   Eligibility and the wheel
                      The group is switched to SP, and the queue
                      sends nothing until 320 cycles after the due
                      time of its last frame. Once the sibling has
                      run dry it sends the rest
===================== ============================================ ===================================

Cover points
~~~~~~~~~~~~

The tests reach the following cover points. The Check column says how a test
shows that it reached each one, and a test fails where that check fails. Once a
test has made its check, it prints ``COVER`` and the name of the point, which
``make coverage`` checks against this table (see Coverage).

=========================== ============================ ========================== ======================================
Name                        Cover point                  Test                       Check
=========================== ============================ ========================== ======================================
``port_400g_every_cycle``   A shaped port charged in     shape_400g                 At least 0.99 frames per cycle before
                            every cycle, then parked on                             the first park, then the port's rate
                            the wheel while it carries
                            128-byte frames at 400 Gb/s
``every_level_every_cycle`` One queue, its group and its shape_every_cycle          At least 0.99 frames per cycle before
                            port charged in every cycle                             the first park
``debt_extremes``           A node far in debt and a     shape_rates, shape_phases  By construction (100 Gb/s queues, 1
                            node at one maximum frame of                            Gb/s queues with 9,216-byte frames),
                            debt                                                    with the burst watch on both
``crowded_slot``            More nodes due in one slot   shape_rates                More than 64 due times within 64
                            than the slot time drains                               cycles, every return on time
``parked_rewrite``          A parked node's rate raised  shape_phases               The rewrite ends 500 or 2,000 cycles
                            and lowered                                             after a send of a queue that waits
                                                                                    3,318 or 33,178 cycles between frames,
                                                                                    with no send in between
``deep_debt_rewrite``       A node in deep debt          shape_phases               The first send after the rewrite within
                            rewritten to a low rate                                 the clamped wait
``committed_floor``         A child above its committed  shape_phases               The committed floors in the window
                            rate when its parent                                    after the congestion starts
                            congests
``mode_change_backlog``     A mode change under backlog  sp_to_dwrr                 Both writes accepted with every queue
                            at a group and at a port                                backlogged
``switch_lost_return``      A layout switch that waits   layout_drain               Busy read while held, and a sync
                            for a lost credit return                                request during the switch
``switch_unaffected_ports`` Unaffected ports running     layout_drain               Sends on ports 8 to 15 while port 1
                            through a switch                                        holds the switch
``ticket_wrap_skip``        Corner case (a), a skip at   ``order_timeout``          Timeouts of tickets 4,095 and 0
                            the wrap point               wrap_skip                  reported, and release in ticket order
``flush_last_race``         Corner case (d), a flush     flush_race                 The queue's last descriptor both sent
                            racing the dequeue of the                               and flushed over the 48 trials
                            queue's last descriptor
``many_shaped_queues``      200 shaped queues of         shape_levels               All 200 queues checked in one window
                            different rates under one
                            group
``group_under_shaped_port`` A group shaped under a       shape_levels               Group 4 and port 4 both at their peaks
                            shaped port
``green_then_congested``    A group above its committed  shape_green                Its peak rate in the first window, the
                            rate, then its shaped port                              committed floors in the second
                            congested
``parked_rewrite_levels``   A parked node rewritten to a shape_rewrite              The new due time from
                            higher rate that still                                  ``shape_rewrite_due``, after the write,
                            parks, to a lower rate, and                             at the write or past the old due time
                            to a rate that makes it
                            pickable at once, at the
                            queue and the group level
``crowded_fine_coarse``     More nodes due in one fine   wheel_crowd                More than 64 due times within 64
                            and in one coarse slot than                             cycles on each side
                            the slot time drains
``soft_first_access``       Every port access in the     soft_ports                 Each transfer's cycle equals the first
                            first cycle after a soft                                cycle with the readies high
                            reset
``flush_of_parked``         A flush of a parked queue    flush_parked               Two frames sent and none more before
                                                                                    the flush starts
``tier_move_backlogged``    A queue that moves between   shape_tiers_group          Queue 704 sends more than twice its
                            the green and red classes                               turns in the red rounds
                            while it stays backlogged
``sp_starved_share``        A child starved under SP     sp_share                   Every check of the test passed
                            that gets its share from
                            the first window after the
                            switch
``sp_over_shaped_child``    A lower SP class served      sp_shaped                  Every rate check of the window passed
                            while a higher one is held
                            by its shaper
``switch_parked_shaper``    A layout switch while a      shape_switch               No send of queue 96 during the switch,
                            shaped queue is parked                                  and every check of the test passed
=========================== ============================ ========================== ======================================

On the RAM macro mapping
~~~~~~~~~~~~~~~~~~~~~~~~

The benches ``top_macros``, ``bufmgr_macros`` and ``order_timeout_macros``
build the sources of ``dv/top``, ``dv/bufmgr`` and ``dv/order_timeout`` with
``STM_RAM_MACROS``, so every RAM over 4,096 bits runs on
the banked wrapper and the simulation models of the macros, as in synthesis.
The wrapper then refuses writes on bank conflicts of its own, and the bit-flip
and refusal hooks of the plain model are absent, so only tests that need
neither are listed. ``top_macros queue_rate`` measures target (a) on this
mapping with the same thresholds as ``top queue_rate``.

======================== ===========================================================
Bench                    Tests
======================== ===========================================================
``top_macros``           ``queue_rate``, ``random_mixed``, ``shape_write_traffic``,
                         ``regroup_walk``, ``ticket_dead_flows``, ``soft_hold``,
                         ``soft_outstanding``, ``ticket_dead_bank``,
                         ``ticket_bank_rate``, ``eval_traffic_random``,
                         ``sp_port_dense``, ``sp_group_dense``,
                         ``activate_spread``, ``reset_spread``
``bufmgr_macros``        ``random``, ``same_queue``, ``full_rate``, ``notice``,
                         ``regroup_churn``, ``full_regroup_traffic``
``order_timeout_macros`` ``full_soft_hold``, ``full_soft_open``,
                         ``full_dead_flows``, ``full_dead_flows_bank``,
                         ``full_bank_flows``, ``full_flow_reads``
======================== ===========================================================

Planned tests
~~~~~~~~~~~~~

These tests wait for parts that are not built in this release. They are not
written and not listed in ``dv/tests.list``. Where a top-level test already
checks the rule, the status names it.

================= ================================================ =================== ======================
Test              What it checks                                   Specification rule  Status
================= ================================================ =================== ======================
shaper_rate_drop  A node parked in deep debt gets a shaper write   Shaping             top level:
                  that lowers its rate. Its debt is clamped to the                     ``shape_phases``
                  new allowance and its due time, recomputed with
                  the new rate, lies within the coarse wheel's
                  horizon
shaper_debt_edge  A 1 Gb/s node at 9,200 bytes of debt is offered  Shaping             top level: burst
                  a 9,216-byte frame. A pick is allowed only while                     watch of
                  its tokens less 9,216 bytes for every pick of                        ``shape_rates``
                  unknown length, the candidate included, stay at
                  or above minus the allowance. At 1 Gb/s the
                  allowance is 9,216 bytes, because 8,192 cycles
                  earn only about 2,300 bytes at 450 MHz, so with
                  no other pick in flight the node is not picked
                  until its tokens are back at 0
================= ================================================ =================== ======================
