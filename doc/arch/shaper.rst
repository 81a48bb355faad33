Shaper
======

``stm_shaper`` holds the committed and peak token buckets of every node of one
level. The scheduler has three instances, one each for queues, groups and
ports. Every pick that the scheduler charges arrives on ``i_charge_*``, one per
cycle with no backpressure, and lands on ``o_land_*`` exactly
``SHAPER_LATENCY`` (10) cycles later with the node's budget, color and due
time. A table write changes a bucket's settings and is followed by an
evaluation of the node on ``o_eval_*``.

Ports
-----

================== ====== ==============================================
Port               Dir    Meaning
================== ====== ==============================================
``i_now``          in     Cycle count, must step by exactly one a cycle
``i_charge_valid`` in     A charge in this cycle
``i_charge_node``  in     Node charged
``i_charge_len``   in     Frame length, 0 for a pick that found no frame
``i_charge_green`` in     The node was green at the pick
``o_land_valid``   out    Landing of the charge of 10 cycles ago
``o_land_node``    out    Node of the landing
``o_land_budget``  out    Whole frames the node may still start, 0 to 63
``o_land_green``   out    Committed bucket on and not in debt
``o_land_due``     out    Time at which the budget is 1 again (budget 0)
``o_eval_*``       out    Node and the same three results after a settings
                          write, held until ``i_eval_ready``
``i_cfg_req``      in     Config bus, table ``TABLE_ID`` only
``o_cfg_rsp``      out    Config bus response
``o_init_done``    out    The clear sweep has ended
================== ====== ==============================================

A charge must not arrive before ``o_init_done``. The budget is
min(63, floor((peak tokens + allowance) / 9,216)), 63 while the peak bucket
is off, and 0 when the sum is negative. The allowance is the larger of 9,216
bytes and 8,192 cycles of the peak rate. The due time is meaningful only with
a budget of 0.

Number formats
--------------

============= ====================== ======================================
Quantity      Format                 Notes
============= ====================== ======================================
Rate          33 bits, 26 fraction   Bytes per cycle, as in the table
Tokens        signed 53, 26 fraction Stored no lower than -2^25 bytes
Elapsed time  38 bits                Capped, which fills any bucket from
                                     the floor at the lowest rate
Due debt      40 bits, 14 fraction   Rounded up
Reciprocal    32-bit mantissa and    ceil(2^63 / r'), where r' is the rate
              a 6-bit right shift    shifted up to bit 32
============= ====================== ======================================

Tokens are refilled exactly: the rate times the elapsed cycles is added in
full and capped at the burst, so no fraction is lost between charges. The
floor is far below any debt that the scheduler's pickability rule allows, and
it only bounds the arithmetic.

Memories
--------

============== =============== =====================================================
Array          Entries x bits  Contents
============== =============== =====================================================
State A0, A1   N x 154         Committed and peak tokens after the last charge, and
and B                          its time
Settings A, B  N x 306         Both buckets' rate and burst, the reciprocal, and the
                               tokens and time of the last settings write (the base)
Live flags     N flip-flops    Which of A0 and A1 holds the newest state of the node
============== =============== =====================================================

The charge pipeline reads the A arrays and the table engine the B arrays. The
pipeline writes the state and the table engine the settings, and each writes
every copy of its array except as follows. The state is read and written in
every cycle, and a banked RAM of single-port macros cannot take both in one
bank for long. Copy A is therefore split into A0 and A1: a cycle's state write
goes to the one that its charge does not read, and the node's live flag
records where it went. No RAM of copy A sees a read and a write in one cycle.
The other arrays meet a read and a write in one cycle only for a table
access, which the RAM wrapper's write buffer absorbs. All arrays sit behind
``stm_ram_1r1w``. After reset every word of every copy is cleared, one node per
cycle, so every bucket starts off, and ``o_init_done`` rises after ``NODES``
cycles.

Charge pipeline
---------------

===== =====================================================================
Stage Work
===== =====================================================================
0     The charge arrives and is registered. Its node's live flag is looked
      up.
1     Read the settings and the state (from A0 or A1, by the live flag).
      Match the node against the charges in flight.
2     Register the words as read, taking the settings from the last write
      if it was to this node in one of the two previous cycles. Sum the
      lengths of the matched charges (pending bytes) in an adder tree.
3     Subtract the times in two parts: both elapsed times, and the state
      time less the base time.
4     Take the base (the state, or the settings write if it is newer) and
      cap the elapsed time. Form the tokens for the capped and the uncapped
      outcome in two parts and the debt of both for the due time.
5-7   Join the two parts of the tokens. Multiply rate by elapsed time for
      both buckets, and both debts by the reciprocal. Each multiplier takes
      its operands from stage 4, forms partial products of 8 by 8 bits,
      reduces them with full adders to two words and adds those in three
      segments, then adds the segments' carries.
8     Cap the refill at the burst and choose the tokens, in two parts, and
      the due product. Shift both due products and add the low 20 bits of
      both due times.
9     Join the tokens, floor and write back the state, count the budget, add
      the high bits of the due time.
10    Landing registers.
===== =====================================================================

A charge writes its state back in stage 9, 8 cycles after its read, so the
charges of the same node read in the 8 cycles before it are not in the word
that it reads. Their lengths, with its own, are its pending bytes. It refills
the base to its own time, caps at the burst once, and subtracts the pending
bytes together. A node charged every cycle therefore never waits for the
result of the previous charge, and every landing reflects every charge of its
node up to its own. Because the cap is applied once for the whole group, the
result can be lower than charge-by-charge updates by at most the refill of 8
cycles, and never higher. The committed bucket sums only the lengths of green
charges.

The due time is taken from the base, not from the new tokens, so the
multiplier can start before the refill is known. When the refill is not
capped, the new tokens are the base plus the refill minus the pending bytes,
so the debt at the charge divided by the rate equals the debt at the base
divided by the rate less the elapsed cycles. The due time is therefore the
base time plus (9,216 - allowance - base tokens + pending bytes) / rate. When
the refill is capped, the debt is (9,216 - allowance - burst + pending bytes),
counted from the charge. Both products are formed and stage 7 picks one. The
debt and the reciprocal are rounded up, so a due time is never early. It is
late by at most one cycle while the wait is under 2^28 cycles, which covers a
maximum frame plus its allowance at 1 Mb/s, and by one more cycle for every
further 2^28 cycles of wait in deeper debt.

Settings writes
---------------

A table entry ``2n + b`` holds bucket b of node n (0 committed, 1 peak) with
the rate in bits 32 to 0 and the burst in bits 63 to 40. Writes with a
non-zero rate below 18,641 or a non-zero rate with a burst below 9,216 are
refused, as is an index of ``2 * NODES`` or more. A read returns the rate and
burst written last. One request is served at a time. A request that arrives
while another is served waits, and a write also waits while the evaluation
FIFO (two entries) is full, so the scheduler must take evaluations for the
writes to be acked. The hold units of the scheduler take every evaluation
within 40 cycles, and a write is then never held up.

A write starts the reciprocal divider, a restoring division of one bit per
cycle that takes 34 cycles, and meanwhile reads the B copies (the state read)
21 cycles after its start. It refills the base to the commit time with the old
settings, clamps it, and commits ``COMMIT_STEP`` (13) cycles after the state
read, once the reciprocal is ready. The commit writes the new settings and the
node's new base into both settings copies one cycle later, and the pipeline
forwards them to the two charges read meanwhile. The ack leaves 37 cycles
after the request, and the evaluation of the node 7 cycles after the ack.

The new base is formed as follows:

* The written bucket is clamped to the new burst and to minus the new
  allowance of that bucket's own rate. The other bucket is only refilled.
* Turning a bucket on (old rate 0) starts it full at the burst. Turning it
  off sets its tokens to 0.
* The node's charges read from 8 cycles before the state read up to the cycle
  before the commit are spent from the clamped tokens, because the state read
  did not see them. The table engine matches each charge against the written
  node as it arrives and sums the lengths. A bucket turned on or off
  spends none. The new base is not floored, which keeps the commit to one
  subtraction, and the token width holds the few frames by which it can lie
  below the floor.

The base carries the commit time. The charges read in the cycle of the
commit and in the next take the new settings from a bypass register, and
later charges read them from copy A. A charge uses the settings base instead of its state word while
the state word is older than the base, which is the case for every charge
read before the commit. The charges in flight at the commit are marked
stale, so later charges do not count them as pending twice.

Timing
------

The charge is registered before it reads the RAMs, so no RAM address comes
straight from a port. The live flag of the charged node is looked up as the
charge arrives, with the state write of the same cycle forwarded, so the
enables of copy A come from a register. The words read from the RAMs are
registered before any arithmetic on them, and the node compares of the
pending-bytes sum are made a cycle ahead, so the sum is a tree of nine
lengths alone in its stage. The restart sweep reads settings copy B from a
registered address that runs one node ahead of its writes, and reads the
node again when a write is refused.

Synthesis builds every adder as a ripple-carry chain of about 55 ps per bit at
the slow corner, and it flattens a carry-select adder written in the RTL back
into one chain. A sum of tokens or times is therefore added in two parts: the
low part with its carry, and the high part for both values of that carry, and
the next stage chooses the high part. The multipliers add their partial
products as carry-save words and split the final add over two stages, and the
due time of the landing is added in two parts over stages 8 and 9. The budget
of stage 9 compares a 10-bit value with 63 constants. The table engine shares
one multiplier for its three products. Its refill terms and the evaluation's
level and debt are loaded in every cycle and read only at their step, so the
step decode is not in their adders. The table engine adds its base terms and
refills in two parts like the pipeline, which is why its state read comes two
cycles ahead of what the refill alone would need. The evaluation's due time is
added in two parts, the low part at the shift of the product and the high part
at the push. The commit subtracts the registered sum of matched lengths from
the clamped tokens.

Synthesis
~~~~~~~~~

The unit was synthesized alone at 4,096 nodes with the macros mapped, using
the shipped synthesis script and constraints:

.. code-block:: sh

   make synth TOP=stm_shaper TOP_LIST=rtl/shaper.f \
        SYNTH_LISTS="rtl/asap7.f rtl/common.f rtl/shaper.f" \
        SYNTH_UNITS="u_pipe u_table" SYNTH_DIR=$PWD/build/synth_shaper

Slack is the worst setup slack of the paths that end in the unit, before any
repair, as in the design's own synthesis results.

========== ========== ======== ======= =========
Unit       Slack (ps) Failing  Cells   Registers
========== ========== ======== ======= =========
u_pipe     -68.3      10       27,509  6,367
u_table    -108.1     7        14,241  3,406
Total      -108.1     138      129,386 22,238
========== ========== ======== ======= =========

The five RAMs take 528 macros of 256 x 34 bits in 16 banks each, which are
most of the area. The worst paths end in the top segment of the table
engine's multiplier and in the base terms of the pipeline's stage 4, and most
of the other failing endpoints are macro address and enable pins, which the
read address of a settings copy reaches from a register through the RAM
wrapper with a fan-out of 144 macros. Synthesis leaves nets of high fan-out
unbuffered before placement. Its estimate of the layout, which buffers them,
meets the clock with 43.4 ps to spare. Place and route were not run.

Between runs of nearly the same RTL the worst slack of each unit moved by up
to 100 ps. Before the timing changes described above, the same run gave
-230.8 ps in ``u_pipe`` (the sum of pending bytes), -853.0 ps for the whole
unit (the restart sweep's read address, 1,496 failing endpoints) and a layout
estimate that met the clock with 81.8 ps to spare. In the full design the
same adders are built far slower, because synthesis aims lower once any path
is out of reach (see the implementation chapter).

Assertions
----------

========================== ================================================
Assertion                  Checks
========================== ================================================
``committed_within_burst`` No committed bucket is written above its burst
``peak_within_burst``      No peak bucket is written above its burst
``base_within_burst``      No base is read above its burst
``commit_within_burst``    No settings write leaves tokens above the burst
``time_moves_forward``     A base is never newer than its charge
``time_steps_by_one``      ``i_now`` steps by one every cycle
``charge_after_init``      No charge arrives before the clear sweep ends
``charge_node_in_range``   Every charged node exists
``writes_taken``           The RAMs take every write after the sweep
``one_request_at_a_time``  No request arrives while one waits
``divider_ready_at_clamp`` The reciprocal is ready when a write clamps
``eval_fits``              An evaluation always finds room in the FIFO
``eval_held_until_taken``  An evaluation stays until it is taken
``start_when_idle``        The divider starts only when idle
``divisor_normalized``     The divisor has its top bit set while dividing
========================== ================================================

Limits
------

The settings base makes every write independent of the charge stream, and the
split of copy A keeps the macros from refusing a state write. Together they
cost 1,074 bits per node (4.4 Mbit at 4,096 nodes) and a live flag per node in
flip-flops.

Verification
------------

The unit benches ``shaper`` and ``shaper_macros`` are described with the
other unit benches in the verification chapter (Shaper).
