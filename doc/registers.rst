Registers
=========

You control Stettler-TM through 32-bit registers on its AXI4-Lite slave. Small
settings and all counters are direct registers. Per-flow, per-queue, per-group
and per-port settings are held in tables that you reach through a window of six
registers. The C header ``sw/include/stm_regs.h`` gives every offset, field and
table id below, with the prefix ``STM_``.

Offsets are byte offsets of 32-bit words, and address bits [1:0] are ignored.
Writes honour the byte strobes. An access to an unmapped offset, or a write to
a read-only register, gets SLVERR and changes nothing, and a read with SLVERR
returns 0. The slave takes one write and one read at a time and answers from
the first cycle after reset.

Direct registers
----------------

============ ======================= ==== ============ ================================================
Offset       Name                    Type Reset        Fields
============ ======================= ==== ============ ================================================
0x0000       ``ID``                  RO   0x53544D31   Block identifier
0x0004       ``CTRL``                RW   0            [0] ``SOFT_RESET``, reads 1 until the sweep ends
0x0008       ``STATUS``              RO   0            [0] ``INIT_DONE``, the initialization sweep has ended
0x0010       ``IRQ_STATUS``          W1C  0            [10:0] interrupt events, see below
0x0014       ``IRQ_ENABLE``          RW   0            [10:0] one enable per ``IRQ_STATUS`` bit
0x0020       ``TIMEOUT``             RW   0x00004000   Stuck-ticket timeout in cycles, 0 disables
0x0024       ``RESYNC_INTERVAL``     RW   0x00000400   Credit resync interval in cycles, 0 disables
0x0028       ``WATCHDOG_INTERVAL``   RW   0x00010000   Stuck-queue interval in cycles, 0 disables
0x002C       ``SHARED_MAX``          RW   0x00010000   [16:0] shared-pool maximum in descriptors
0x0030       ``ENGINE_LIFETIME``     RW   0x00010000   Cycles a timed-out ticket number is held back
0x0040       ``TBL_ID``              RW   0            [7:0] table id
0x0044       ``TBL_INDEX``           RW   0            [15:0] entry index
0x0048       ``TBL_DATA0``           RW   0            Entry bits [31:0]
0x004C       ``TBL_DATA1``           RW   0            Entry bits [63:32]
0x0050       ``TBL_CMD``             WO   --           [0] read, [1] write, reads 0
0x0054       ``TBL_STATUS``          RO   0            [0] ``BUSY``, [1] ``ERROR``
0x0060       ``TIMEOUT_LOG``         RO   0            [31] valid, [27:16] flow, [11:0] ticket
0x0064       ``TIMEOUT_LOG_LOST``    RO   0            Timeout reports that found the log full
0x0068       ``LATE_LOG``            RO   0            [31] valid, [27:16] flow, [11:0] ticket
0x006C       ``LATE_LOG_LOST``       RO   0            Late reports that found the log full
0x0080       ``FLUSH``               RW   0            Write [31] start, [11:0] queue. Read [31] busy,
                                                       [11:0] queue of the last flush
0x0084       ``FLUSH_COUNT``         RO   0            Descriptors freed by the last flush
0x0088       ``QUARANTINE_LOG``      RO   0            [31] valid, [11:0] queue
0x008C       ``AUDIT_STATUS``        RO   0            [0] pool sum, [1] accounting sum
0x0090       ``STUCK_LOG``           RO   0            [31] valid, [11:0] queue
0x00A0       ``ECC_ADDR_DESC``       RO   0            [31] double, [30] valid, [15:0] entry
0x00A4       ``ECC_ADDR_LINK0``      RO   0            As ``ECC_ADDR_DESC``, link copy 0
0x00A8       ``ECC_ADDR_LINK1``      RO   0            As ``ECC_ADDR_DESC``, link copy 1
0x00AC       ``ECC_ADDR_ROB``        RO   0            As ``ECC_ADDR_DESC``, reorder buffer
============ ======================= ==== ============ ================================================

Unlisted bits read 0 and are ignored on write.

Timeout and late logs
---------------------

The timeout log holds the flow and ticket of each ticket skipped by the
timeout, and the late log those of each late completion. Each log keeps 16
entries, oldest first. A read of ``TIMEOUT_LOG`` or ``LATE_LOG`` returns the
oldest entry with bit 31 set and removes it, or 0 when the log is empty, so you
drain a log by reading until bit 31 is clear. A report that finds its log
full is dropped and counted in the log's ``_LOST`` register.

``QUARANTINE_LOG`` and ``STUCK_LOG`` work the same way with a queue number in
bits [11:0], and an entry that finds its log full is lost. A write of
``FLUSH`` with bit 31 set starts a flush and gets SLVERR while a flush runs or
when the queue is quarantined or beyond ``QUEUES``. A write without bit 31
does nothing.

Timed-out ticket numbers are held back from reissue in a table of 64 ranges.
No range is dropped early. When the table is nearly full, further timeouts
wait until a range ends, so with more than about 62 flows timing out within
one ``ENGINE_LIFETIME`` you will see timeouts later than ``TIMEOUT``.

Counters
--------

Every counter is read only, 32 bits wide, wraps, and is 0 after reset, except
``FREE_COUNT``.

============ ============================= ==============================================
Offset       Name                          Counts
============ ============================= ==============================================
0x0100       ``CNT_TICKETS``               Tickets issued
0x0104       ``CNT_COMPLETIONS``           Ordered completions accepted
0x0108       ``CNT_DUPLICATES``            Duplicate completions
0x010C       ``CNT_LATE``                  Late completions
0x0110       ``CNT_OUT_OF_WINDOW``         Out-of-window completions
0x0114       ``CNT_SKIPS``                 Skips dropped
0x0118       ``CNT_RELEASED``              Ordered descriptors released
0x011C       ``CNT_UNORDERED``             Unordered descriptors passed on
0x0120       ``CNT_TIMEOUTS``              Tickets skipped by the timeout
0x0140       ``CNT_ACCEPTED``              Descriptors admitted
0x0144       ``CNT_DEQUEUED``              Descriptors dequeued
0x0148       ``CNT_DROP_QUEUE``            Drops for the queue maximum
0x014C       ``CNT_DROP_GROUP``            Drops for the group maximum
0x0150       ``CNT_DROP_SHARED``           Drops for the shared pool
0x0154       ``CNT_DROP_POOL``             Drops for an empty pool
0x0158       ``CNT_DROP_ERROR``            Drops for a bad length or a disabled queue
0x015C       ``CNT_DROP_FLUSH``            Arrivals dropped during a flush of their queue
0x0160       ``CNT_DROP_QUARANTINE``       Arrivals dropped at a quarantined queue
0x0164       ``FREE_COUNT``                [16:0] free descriptors, ``DESCRIPTORS`` after the sweep
0x0168       ``CNT_ECC_SINGLE``            Corrected single-bit errors
0x016C       ``CNT_ECC_DOUBLE``            Detected double-bit errors
0x0170       ``CNT_ECC_DROPPED``           Descriptors dropped for a double-bit error
0x0174       ``CNT_FLUSHED``               Descriptors freed by flushes
0x0178       ``CNT_SCRUB_FIXED``           Scrub write-backs
0x0180       ``CNT_SENT``                  Descriptors sent on the dequeue stream
0x0184       ``CNT_RESYNCS``               Credit sync requests
0x01A0       ``CNT_ECC_DESC_SINGLE``       Single-bit errors, descriptor memory
0x01A4       ``CNT_ECC_DESC_DOUBLE``       Double-bit errors, descriptor memory
0x01A8       ``CNT_ECC_LINK_SINGLE``       Single-bit errors, both link copies
0x01AC       ``CNT_ECC_LINK_DOUBLE``       Double-bit errors, both link copies
0x01B0       ``CNT_ECC_ROB_SINGLE``        Single-bit errors, reorder buffer
0x01B4       ``CNT_ECC_ROB_DOUBLE``        Double-bit errors, reorder buffer
============ ============================= ==============================================

Interrupts
----------

An event sets its ``IRQ_STATUS`` bit, and you clear the bit by writing 1 to it.
If the event happens in the same cycle as your clearing write, the bit stays
set. ``o_irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``.

=== =============== ===============================================
Bit Name            Event
=== =============== ===============================================
0   ``INIT_DONE``   The initialization sweep ended
1   ``REJECT``      A duplicate, late or out-of-window completion
2   ``DROP``        An admission drop of any reason
3   ``RESYNC``      A credit sync request was sent
4   ``ECC_SINGLE``  A corrected single-bit error
5   ``ECC_DOUBLE``  A detected double-bit error
6   ``TIMEOUT``     A ticket was skipped by the timeout
7   ``QUARANTINE``  A queue was quarantined
8   ``AUDIT``       A conservation audit mismatch
9   ``STUCK``       The watchdog flagged a queue
10  ``FLUSH_DONE``  A queue flush ended
=== =============== ===============================================

Table window
------------

To read an entry, write ``TBL_ID`` and ``TBL_INDEX``, write 1 to ``TBL_CMD``,
poll ``TBL_STATUS`` until ``BUSY`` is 0, and read ``TBL_DATA0`` and
``TBL_DATA1``. To write an entry, also write the two data registers and then
write 2 to ``TBL_CMD``. Only a successful read changes the data registers.

A command that you issue during the initialization sweep stays busy until the
sweep has ended. A command ends with ``ERROR`` for an unknown table, an index
beyond the table, a write to a read-only table, a write that the table refuses,
or no answer from the table within 64 cycles. While ``BUSY`` is 1, writes of
``TBL_CMD``, ``TBL_ID``, ``TBL_INDEX``, ``TBL_DATA0`` and ``TBL_DATA1`` get
SLVERR and are ignored, and so does a write of ``TBL_CMD`` with both bits set.
Writing 0 to ``TBL_CMD`` does nothing.

==== ================= ============== ===== ==========================================
ID   Table             Entries        Type  Owner
==== ================= ============== ===== ==========================================
0x01 ``FLOW``          ``FLOWS``      RW    Ordered release
0x02 ``QUEUE``         ``QUEUES``     RW    Buffer manager
0x03 ``QUEUE_STAT``    ``QUEUES``     RO    Buffer manager
0x04 ``QUEUE_DROP``    ``QUEUES``     RW    Buffer manager
0x05 ``GROUP_ADM``     ``GROUPS``     RW    Buffer manager
0x06 ``QUEUE_SCHED``   ``QUEUES``     RW    Scheduler
0x07 ``GROUP_SCHED``   ``GROUPS``     RW    Scheduler
0x08 ``PORT``          ``PORTS``      RW    Port pacer
0x09 ``CALENDAR``      16             RW    Port pacer
0x0A ``PORT_SCHED``    ``PORTS``      RW    Scheduler
0x0B ``QUEUE_SHAPE``   2 ``QUEUES``   RW    Shaper
0x0C ``GROUP_SHAPE``   2 ``GROUPS``   RW    Shaper
0x0D ``PORT_SHAPE``    2 ``PORTS``    RW    Shaper
0x0E ``LAYOUT_CAL``    16             RW    Port pacer
0x0F ``LAYOUT_PORT``   ``PORTS``      RW    Port pacer
0x10 ``LAYOUT_GRP``    ``GROUPS``     RW    Scheduler
0x11 ``LAYOUT``        1              RW    Port pacer
==== ================= ============== ===== ==========================================

A shaping table holds two entries per node. Entry ``2n`` is the committed
bucket of node ``n`` and entry ``2n + 1`` its peak bucket.

A command to a table id that no unit owns ends at once with ``ERROR``.

Table fields
------------

Bits are numbered in the 64-bit word ``{TBL_DATA1, TBL_DATA0}``. Fields marked
RO are returned by a read and ignored on write. Fields not listed read 0.

=============== ========= ============== ==== ===========================================
Table           Bits      Field          Type Reset and meaning
=============== ========= ============== ==== ===========================================
``FLOW``        [0]       mode           RW   0 ordered, 1 unordered (reset 0)
``FLOW``        [1]       pending        RO   1 while the last boundary is in force or
                                              the flow has timed-out tickets remembered
``FLOW``        [27:16]   next ticket    RO   Next ticket to issue
``FLOW``        [43:32]   now serving    RO   Oldest outstanding ordered ticket
``FLOW``        [59:48]   boundary       RO   Next ticket at the last mode write
``QUEUE``       [0]       enable         RW   Reset 1
``QUEUE``       [15:8]    group          RW   Reset ``q / (QUEUES / GROUPS)``
``QUEUE``       [32:16]   maximum        RW   Reset 65,536
``QUEUE``       [56:40]   reserved share RW   Reset 0
``QUEUE_STAT``  [16:0]    length         RO   Descriptors queued
``QUEUE_STAT``  [17]      quarantined    RO   The queue is quarantined
``QUEUE_STAT``  [18]      flushing       RO   A flush of the queue runs
``QUEUE_DROP``  [31:0]    drop count     RW   All reasons, a write sets it
``GROUP_ADM``   [16:0]    maximum        RW   Reset 65,536
``GROUP_ADM``   [48:32]   occupancy      RO   Descriptors queued in the group
``QUEUE_SCHED`` [2:0]     priority       RW   0 highest to 7, reset 0
``QUEUE_SCHED`` [35:16]   quantum        RW   Bytes, 9,216 or more, reset 9,216
``GROUP_SCHED`` [1:0]     mode           RW   0 SP, 1 DWRR, 2 shaped, reset 1
``GROUP_SCHED`` [11:8]    port           RW   Reset ``g mod PORTS``
``GROUP_SCHED`` [18:16]   priority       RW   0 highest to 7, reset 0
``GROUP_SCHED`` [51:32]   quantum        RW   Bytes, 9,216 or more, reset 9,216
``PORT``        [15:0]    limit          RW   Credit limit, reset 32
``PORT``        [31:16]   sent           RO   Descriptors sent, wrapping
``PORT``        [47:32]   consumed       RO   Last count returned by the egress
``CALENDAR``    [3:0]     port           RW   Port of the slot, reset the slot number
``PORT_SCHED``  [1:0]     mode           RW   0 SP, 1 DWRR, 2 shaped, reset 1
``*_SHAPE``     [32:0]    rate           RW   Bytes per cycle with 26 fraction bits,
                                              0 turns the bucket off, reset 0
``*_SHAPE``     [63:40]   burst          RW   Bytes, reset 0
``LAYOUT_CAL``  [3:0]     port           RW   Shadow ``CALENDAR`` slot
``LAYOUT_PORT`` [15:0]    limit          RW   Shadow ``PORT`` limit
``LAYOUT_GRP``  [3:0]     port           RW   Shadow ``GROUP_SCHED`` port
``LAYOUT``      [0]       start / busy   RW   Write 1 to start a switch; reads 1 while
                                              it runs
``LAYOUT``      [63:32]   switches       RO   Switches completed, wrapping
=============== ========= ============== ==== ===========================================

A shaping rate of 400 Gb/s at 450 MHz is 7,456,540,444 and 1 Gb/s is
18,641,351. The lowest rate that is not 0 is 18,641 (1 Mb/s), and a bucket
that is on needs a burst of 9,216 bytes or more.

The owners refuse these writes with ``ERROR`` and change nothing:

* ``QUEUE`` with a group at or beyond ``GROUPS``, or with a new group while a
  walk or a layout switch runs.
* ``QUEUE_SCHED`` with a quantum below 9,216, or with a new priority while a
  walk of another parent runs.
* ``GROUP_SCHED`` with mode 3, with a port at or beyond ``PORTS``, with a
  quantum below 9,216, with a change that needs a walk while another walk
  runs, or with a new port while a layout switch is busy.
* ``PORT_SCHED`` with mode 3, or with a new mode while another walk runs.
* ``QUEUE_SHAPE``, ``GROUP_SHAPE`` and ``PORT_SHAPE`` with a rate that is not
  0 and below 18,641, or with a rate that is not 0 and a burst below 9,216.
* ``FLOW`` with a new mode while ``pending`` is 1.
* ``CALENDAR``, ``PORT`` with a new limit, the layout tables, and ``LAYOUT``
  with bit 0 set, while a layout switch is busy.

A walk moves the listed children of one parent to their new class or parent.
Only one runs at a time, so you retry a refused write. A ``QUEUE`` write may
move a queue that holds descriptors to another group, and its length moves
with it.

A ``PORT`` write changes the limit for new offers. Descriptors already picked
for the port are still sent, so a lowered limit can be exceeded by those picks.
A ``CALENDAR`` write applies to the next offer. A slot that names a port at or
above ``PORTS`` is never offered. A ``CALENDAR``, ``PORT`` or
``GROUP_SCHED.port`` write outside a layout switch also writes the shadow
entry, so you write into ``LAYOUT_CAL``, ``LAYOUT_PORT`` and ``LAYOUT_GRP``
only what the next switch changes.

Cost to the datapath
--------------------

A table command takes one slot of its owner's memory, so the datapath loses
at most one cycle for it. The top-level test ``table_traffic`` runs the same
scripted traffic at one enqueue and one dequeue per cycle twice from reset,
once with back-to-back table commands to every owner and once without, and
counts what the commands cost.

======================================= ============ =====================
Result                                  Target       Measured
======================================= ============ =====================
Enqueues lost per table command         at most 1    0.53
Dequeues lost per table command         at most 1    0.33
======================================= ============ =====================

The figures are from ``top table_traffic`` with seed 1 (116 commands in a
window of 4,000 cycles).
