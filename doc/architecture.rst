Stettler-TM microarchitecture
=============================

Stettler-TM is built from eight units around one clock. Ordered release
(``stm_order``) issues tickets and puts completions back in order. The buffer
manager (``stm_bufmgr``) admits descriptors and keeps them in per-queue linked
lists. The scheduler (``stm_sched``) picks one queue per cycle for the port that
the pacer (``stm_pacer``) offers, and the pacer sends the picked descriptor to
the egress against a credit. The register unit (``stm_regs``) holds the AXI4-Lite
slave and reaches every unit's tables over one config bus. The scheduler holds
one token-bucket shaper (``stm_shaper``) per level and the calendar wheel
(``stm_wheel``) of the port level. The error monitor (``stm_errmon``) collects
ECC events, runs the audit, the watchdog and the flush, and drives the scrubber
in the buffer manager.

::

   parser --tickets--> +-----------+  enqueue   +------------+  notice  +---------------------+
                       | stm_order | ---------> | stm_bufmgr | -------> | stm_sched           |
   engines --cpl-----> +-----------+            |            | <- pick- |  queue, group, port |
                                                |            | -result> |  3 x stm_shaper     |
                                                +------------+          |  stm_wheel (ports)  |
                                      ECC, audit |    ^ flush,          +---------------------+
                                                 v    | scrub    descriptor  ^   | offer done,
                                                +------------+      |        |   v backlog, switch
                                                | stm_errmon |      v        |
                                                +------------+  +-----------+  offer
                       egress <--desc, sync---------------------| stm_pacer |---+
                              --credits-----------------------> +-----------+
                       AXI4-Lite, irq <--> stm_regs --config bus--> every unit

Shared pieces
-------------

``stm_pkg`` holds the identifier widths, the descriptor type, the table
identifiers and the config bus types. Identifier fields keep their full-size
widths at every parameter size.

``stm_ram_1r1w`` is the only place an array over 4,096 bits is declared. It has
one read and one write port. A read returns its word in the cycle after
``i_rd_en``. A read in the same cycle as a write to the same address returns
the old word. The read data holds the last word read until the next read.

For synthesis the define ``STM_RAM_MACROS`` maps every array over 4,096 bits
onto banks of the PDK's single-port fakeram macros (``stm_ram_banked``, file
list ``rtl/asap7.f``). The bank of a word is the XOR of its address's slices of
bank-number width, so that the class lists of many nodes do not share one bank.
A RAM of 256 words or more has at least 16 banks, and fills its macros only in
part where it needs to, so that a write rarely meets a read of its bank. A read
takes its bank in the cycle it is asked for, and registers one select for each
bank and one for a hit in the write buffer, so the multiplexer of the read data
starts from registers that are already decoded. Every write is first held for one
cycle in a stage register, where its bank is computed, so that the late write
enables of the units do not pass through the bank selection. From the stage a
write goes to its macro, or waits in a four-entry write buffer while its bank
is being read or holds one of the two buffered writes that may drain in that
cycle. Reads search the stage and the buffer, so a read still returns the
newest word. A RAM that must take a read and a write in every cycle, whatever
their banks, is a twin RAM (``stm_ram_twin``) instead: the issue, mode and
now-serving RAMs of the ordered release and the list state of the scheduler's
group level. It holds two copies of the banks and a live bit per word in
registers. A write waits one cycle in a stage and then goes to the copy that
the cycle's read leaves alone, and a read takes the live copy of its word, so
a twin RAM never refuses a write. The stage also takes a copy of the live
bits of its bank, with the live bit that is written in that cycle, so that the
copy choice and the macro rows depend only on registers and the read row.
``o_wr_ready`` is a register, and it falls while the stage
holds a write that the full buffer cannot take. Writes still waiting in the
stage or the buffer are lost in a reset, which is harmless because every unit sweeps its
RAMs after reset. The bit-flip and refusal hooks exist only in the simulation
model, so error-injection tests run on the model. The write port has a ready, ``o_wr_ready``, which depends only on
the wrapper's own state. A write is taken in a cycle with ``i_wr_en`` and
``o_wr_ready`` both high. Every user treats a low ready as backpressure. A unit that cannot hold a
write where it is made puts the RAM behind ``stm_ram_queued``, an eight-entry
write queue that reads search. The queue reports its level and raises
``o_hold`` from a set level, so that its user can stall its sources, and it
refuses a write with its own ready while no entry is free. The user either
holds a refused write or shows why its queue never fills. With
``WRITE_BUFFERED`` set, every write passes through the queue, so the RAM is
written from registers only. The
simulation model can refuse writes at random and flip stored bits, both driven
from the testbench.

``stm_secded_enc`` and ``stm_secded_dec`` implement an extended Hamming code:
64 data bits take 72 and a 16-bit pointer takes 22. The decoder corrects one
bit and flags two in the same cycle.

``stm_fifo`` is a flip-flop FIFO with count, full and empty.

Unit interfaces
---------------

All signals between units are active high and registered at the sender unless
noted. A valid without a ready must be taken in the cycle it is high.

Ordered release to buffer manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============= ========== ========================================================
Signal        Direction  Meaning
============= ========== ========================================================
``enq_valid`` order out  Descriptor to admit
``enq_desc``  order out  ``stm_desc_t``
``enq_ready`` bufmgr out Taken when valid and ready; ready never depends on valid
============= ========== ========================================================

Buffer manager to scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~

================= ========== ===================================================
Signal            Direction  Meaning
================= ========== ===================================================
``notice_valid``  bufmgr out One accepted descriptor; no ready, always taken
``notice_queue``  bufmgr out Its queue
``notice_group``  bufmgr out The queue's group at admission
``result_valid``  bufmgr out One pick came through the dequeue pipeline, in pick order
``result_queue``  bufmgr out Its queue
``result_len``    bufmgr out The dequeued frame length, for charging
``result_empty``  bufmgr out The pick found the queue empty; nothing was sent
``notice_ready``  sched out  Level, from a register. The scheduler takes up to
                             ``NOTICE_SKID`` = 8 notices after it falls.
``regroup_valid`` bufmgr out A queue's group changed, in order with the notices
``regroup_queue`` bufmgr out The queue
``regroup_group`` bufmgr out Its new group
``regroup_ready`` sched out  Taken when valid and ready
``walk_running``  sched out  A walk, a group change or a layout switch runs. The
                             buffer manager refuses a ``QUEUE`` group change
                             meanwhile, so a group change is taken within 32
                             cycles
================= ========== ===================================================

Scheduler to buffer manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~

============== ========== ======================================================
Signal         Direction  Meaning
============== ========== ======================================================
``pick_valid`` sched out  Dequeue the head of a queue; no ready, always taken
``pick_queue`` sched out  Queue
``pick_port``  sched out  Port that the descriptor goes to
``pick_ready`` bufmgr out Level. While it is low the pacer makes no offer. The
                          buffer manager takes up to ``PICK_SKID`` = 8 picks
                          after it falls.
============== ========== ======================================================

The scheduler never picks a queue whose backlog, counted from notices less
picks, is zero. A notice makes its queue pickable within 16 cycles. An offer
that is taken is answered in the same cycle as its pick.

Pacer and scheduler
~~~~~~~~~~~~~~~~~~~

===================== ========== ====================================================
Signal                Direction  Meaning
===================== ========== ====================================================
``offer_valid``       pacer out  Offer one port this cycle; a credit is reserved
``offer_port``        pacer out  Port
``offer_done``        sched out  One per offer, in offer order
``offer_taken``       sched out  The offer produced a pick
``offer_port``        sched out  Port of the offer that is done
``offer_counted``     sched out  The answer carries a count in ``offer_left``
``offer_left``        sched out  What the port has left after this pick, at least,
                                 in all of its classes, up to 15. The pacer
                                 prefers ports whose count exceeds their
                                 unanswered offers
``port_backlog``      sched out  One bit per port: it has a queue the scheduler can
                                 pick. It may be stale by a few cycles.
``switch_busy``       pacer out  A layout switch runs
``switch_scan``       pacer out  Pulse: compare the shadow group map with the active
                                 one
``switch_scan_done``  sched out  Pulse, with ``switch_ports``: old and new port of
                                 every group whose port changes
``switch_install``    pacer out  Pulse: the new calendar and limits take effect, and
                                 the scheduler installs its group map
``switch_done``       sched out  Pulse: the groups have moved to their new ports
===================== ========== ====================================================

Error monitor and scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~

================= ========== ===================================================
Signal            Direction  Meaning
================= ========== ===================================================
``block_valid``   errmon out Block or release a queue; no ready, always taken
``block_queue``   errmon out The queue
``block_set``     errmon out 1: pick the queue no more (quarantine or flush),
                             0: release it
``unpick_valid``  errmon out One descriptor of a blocked queue left without a
                             pick (flushed); no ready, always taken
``unpick_queue``  errmon out The queue
================= ========== ===================================================

An unpick names a blocked queue and a descriptor that no pick took. The
scheduler queues up to four blocks and releases. These ports are tied off in
``stm_top`` until the error monitor drives them.

Buffer manager to pacer
~~~~~~~~~~~~~~~~~~~~~~~

============== ========== =====================================================
Signal         Direction  Meaning
============== ========== =====================================================
``deq_valid``  bufmgr out One pick's outcome, in pick order; no ready
``deq_port``   bufmgr out Port of the pick
``deq_desc``   bufmgr out The dequeued descriptor
``deq_empty``  bufmgr out The pick found nothing; the pacer returns the credit
============== ========== =====================================================

Config bus
~~~~~~~~~~

The register unit sends ``stm_cfg_req_t`` as a one-cycle pulse to every unit.
Exactly one unit owns each table. The owner answers with ``stm_cfg_rsp_t``, a
one-cycle ``ack`` with ``error`` and read data, within ``CFG_ACK_TIMEOUT`` = 64
cycles. Non-owners keep their response at zero, and the register unit ORs the
responses. Only one request is outstanding at a time. A unit may take a
request that arrives during its initialization sweep only after the sweep.

=========== ================= ================================================
Table       Owner             Notes
=========== ================= ================================================
FLOW        ``stm_order``
QUEUE       ``stm_bufmgr``    Owns the queue-to-group map
QUEUE_STAT  ``stm_bufmgr``
QUEUE_DROP  ``stm_bufmgr``
GROUP_ADM   ``stm_bufmgr``
QUEUE_SCHED ``stm_sched``
GROUP_SCHED ``stm_sched``     Owns the group-to-port map
PORT        ``stm_pacer``
CALENDAR    ``stm_pacer``
LAYOUT_CAL  ``stm_pacer``     Shadow calendar
LAYOUT_PORT ``stm_pacer``     Shadow credit limits
LAYOUT      ``stm_pacer``     Starts a layout switch
=========== ================= ================================================

Global settings (``stm_gcfg_t``), counters and events are plain signals between
the register unit and the other units. Events are one-cycle pulses.

Ordered release reports each timeout and each late completion to the register
unit, which keeps the two logs.

=================== ========= ==================================================
Signal              Direction Meaning
=================== ========= ==================================================
``timeout_valid``   order out One ticket skipped by the timeout (a pulse)
``timeout_flow``    order out Its flow
``timeout_ticket``  order out Its ticket
``late_valid``      order out One late completion dropped (a pulse)
``late_flow``       order out Its flow
``late_ticket``     order out Its ticket
=================== ========= ==================================================

``stm_order_cnt_t`` gains a ``timeouts`` counter and ``stm_gcfg_t`` an
``engine_lifetime`` field with the timeout.

Initialization
~~~~~~~~~~~~~~

Each unit with RAM-held state raises ``o_init_done`` when its sweep after
reset has ended. The top ANDs them into ``datapath_ready``. Ordered release
holds both of its readies low and the pacer makes no offer until it is high.

Calendar wheel
--------------

``stm_wheel`` parks nodes that are out of tokens and returns them at their due
time. One instance serves each scheduler level, with ``NODES`` set to 4,096,
256 or 16. It is built and tested as a unit in this release and is not yet
instantiated at the top.

The wheel has 1,024 fine slots of 64 cycles and 1,024 coarse slots of 65,536
cycles, so a due time up to 2\ :sup:`26` cycles ahead fits. That covers a
9,216-byte frame at 1 Mb/s (about 33 million cycles at 450 MHz). Time is the
top's free-running 32-bit cycle count ``i_now``, and due times are absolute
values of the same count, compared modulo 2\ :sup:`32`.

=================== ========= ======================================================
Signal              Direction Meaning
=================== ========= ======================================================
``i_now``           in        Free-running cycle count, one step per cycle
``i_park_valid``    in        Park a node
``i_park_node``     in        The node
``i_park_due``      in        Its due time, less than 2\ :sup:`26` cycles ahead
``o_park_ready``    out       Level. A park is taken when valid and ready are high
``i_unlink_valid``  in        Take a parked node off the wheel at once
``i_unlink_node``   in        The node
``o_unlink_ready``  out       Level, as for parks
``o_unlink_done``   out       One pulse per unlink, in order
``o_unlink_found``  out       The node was still parked and is now off the wheel
``o_return_valid``  out       A node whose due time has come
``o_return_node``   out       The node
``i_return_ready``  in        The scheduler takes the return
``o_init_done``     out       The sweep after reset has ended
=================== ========= ======================================================

A node is parked at most once at a time, and only a parked node is unlinked.
At most one park and one unlink are presented per cycle, and one node is
returned per cycle. A node is never returned before its due time. A park whose
due time is ahead is filed in the first fine slot that starts at or after the
due time. A node whose due time has already passed when it is parked joins the
slot being drained, and such nodes leave in park order. Other nodes are
returned in the order of their fine slots, and in the order they were parked
within one slot. A slot that still holds nodes when the next slot
comes due keeps draining first, so nothing is lost and nothing overtakes. The
latest return time in an uncongested wheel, and how coarse slots move into
the fine wheel, are given in the unit's design notes, ``doc/arch/wheel.rst``.

An unlink and the return of the same node can meet. Exactly one of them takes
effect. Either the node is returned and the unlink reports not found, or it is
unlinked and never returned. A node already shown on the return port is always
returned, and an unlink that meets it there reports not found. A park or
unlink that has been presented is held until it is taken. A node parked when already due is returned
within the same bound counted from its park.
``i_now`` may hold any value when reset ends.
