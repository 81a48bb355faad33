Stettler-TM interface specification
===================================

Stettler-TM takes finished packet descriptors from packet engines, puts each
ordered flow back into ticket order, queues the descriptors in 4,096 queues and
sends them to 16 egress ports through a port, group and queue scheduler. This
document describes what you see at the ports and registers of ``stm_top``. It
is the reference for the testbench and the reference model. Where two requests
can meet on one address or resource, the outcome is given here, or the order is
stated to be free.

The block has one clock. Every figure below is in cycles of ``i_clk`` unless it
says otherwise.

Parameters
----------

The sizes are parameters of ``stm_top``. The defaults are the full figures.
Unit tests, proofs and layout trials use smaller values of the same parameters.
Identifier widths on the ports stay at their full-size widths at every size.

=============== ======= ====================================================
Parameter       Default Meaning
=============== ======= ====================================================
``FLOWS``       4096    Flows with a ticket counter
``ROB_ENTRIES`` 1024    Reorder-buffer entries (outstanding ordered tickets)
``QUEUES``      4096    Queues
``GROUPS``      256     Groups
``PORTS``       16      Egress ports
``DESCRIPTORS`` 65536   Descriptors in the pool
=============== ======= ====================================================

Ports
-----

==================== === ===== =================================================
Port                 Dir Width Description
==================== === ===== =================================================
``i_clk``            in  1     Clock
``i_rst_n``          in  1     Synchronous reset, active low
``i_tkt_valid``      in  1     Ticket request valid
``i_tkt_flow``       in  12    Ticket request flow id
``o_tkt_ready``      out 1     Ticket request ready
``o_tkt_rsp_valid``  out 1     Ticket response valid
``o_tkt_rsp_flow``   out 12    Flow id of the response
``o_tkt_rsp_ticket`` out 12    Ticket number
``i_cpl_valid``      in  1     Completion valid
``o_cpl_ready``      out 1     Completion ready
``i_cpl_flow``       in  12    Flow id
``i_cpl_ticket``     in  12    Ticket number
``i_cpl_skip``       in  1     The packet was dropped; the descriptor is ignored
``i_cpl_desc``       in  64    Descriptor
``o_deq_valid``      out 1     Dequeue descriptor valid
``o_deq_port``       out 4     Egress port
``o_deq_desc``       out 64    Descriptor, exactly as it was completed
``i_crd_valid``      in  1     Credit return valid
``i_crd_port``       in  4     Port of the credit return
``i_crd_count``      in  16    Running count of descriptors the port consumed
``o_sync_valid``     out 1     Sync request valid
``o_sync_port``      out 4     Port asked for a credit return
``i_axil_*``         in        AXI4-Lite slave inputs (see below)
``o_axil_*``         out       AXI4-Lite slave outputs (see below)
``o_irq``            out 1     Level interrupt
==================== === ===== =================================================

A transfer on a valid/ready pair happens in a cycle in which both are high.
Once valid is high, you must hold it and the data stable until the transfer.
Valid must not wait for ready.

Descriptor format
-----------------

========= ====== ==================================================
Bits      Field  Meaning
========= ====== ==================================================
[63:52]   queue  Queue id, 0 to ``QUEUES`` - 1
[51:38]   len    Frame length in bytes, legal from 64 to 9,216
[37:32]   flags  User flags, passed through unchanged
[31:0]    ptr    Buffer pointer, passed through unchanged
========= ====== ==================================================

Reset and initialization
------------------------

``i_rst_n`` resets the whole block, registers and tables included. The reset is
synchronous, so it must be held low for at least one rising edge. It must come
straight from a register (the system's reset synchronizer) with no logic after
it, because most of the cycle is left for its buffer tree. After it
ends, the block clears its RAM-held state with a sweep of at most 4,096 cycles,
and the readies rise at most 4,100 cycles after reset ends.
In every cycle with ``i_rst_n`` low, ``o_tkt_ready`` and ``o_cpl_ready`` are
low and the AXI4-Lite slave accepts nothing. Until the sweep ends,
``o_tkt_ready`` and ``o_cpl_ready`` are low, no
descriptor is sent and no sync request is made, and ``STATUS.INIT_DONE`` reads
0. ``IRQ_STATUS.INIT_DONE`` is set when the sweep ends.

The AXI4-Lite slave answers from the first cycle after reset ends. Register
reads and writes complete during the sweep. A table command issued during the
sweep stays busy until the sweep has ended and then completes.

After ``i_rst_n`` every flow issues from ticket 0 and every port's sent and
consumed counts are 0, so the parser, the engines and the egress must be reset
with the block: the egress restarts its counts at 0, and no completion of a
ticket issued before the reset arrives after it. To restart the datapath while
they keep their counts, use ``CTRL.SOFT_RESET``, the datapath reset described
under Soft reset.

Ticket requests
---------------

The parser asks for one ticket per packet. A request transfers ``i_tkt_flow``.
``TICKET_LATENCY`` = 3 cycles after the cycle of the transfer,
``o_tkt_rsp_valid`` is high for one cycle with the same flow and its ticket,
unless the request waits (see below). Responses come in request order and
have no backpressure. One request can transfer every cycle.

Each flow has a 12-bit next-ticket counter. It is 0 after ``i_rst_n`` and
increases by one, modulo 4,096, for every request of the flow, whatever the
flow's mode. Requests of one flow in consecutive cycles get consecutive
tickets.

A ticket of an ordered flow reserves a reorder-buffer (ROB) entry when it is
issued. ``o_tkt_ready`` is low during initialization, while fewer than four
ROB entries are free and unclaimed by requests still in the issue pipeline,
while a request waits, and for one cycle of each ``FLOW`` table command. It depends on internal state only, never on
``i_tkt_valid`` or ``i_tkt_flow``. At most ``ROB_ENTRIES`` ordered tickets are
outstanding at any time.

A request waits when its flow would be issued a ticket number that the block
still remembers as timed out (see Timeout) or as outstanding at a soft reset
(see Soft reset), or a ticket 2,048 or more past a boundary that is still in
force (see Release mode and the boundary). The request is transferred as
usual and waits inside the block. The request
transferred in the next cycle, if any, waits behind it. ``o_tkt_ready`` is
low from the second cycle after the transfer of the first waiting request,
and high again in the cycle before the response of the last one, so no
request is transferred meanwhile. The response of a waiting request comes later than
``TICKET_LATENCY``, and the responses stay in request order. A waiting
request is issued once its reason has gone, and the ticket it gets is the
same number it would have got at once.

Completions
-----------

An engine returns each ticket with a completion: flow, ticket, skip bit and
descriptor. A skip means the packet was dropped, and its descriptor bits are
ignored.

``o_cpl_ready`` is low during initialization, in cycles in which the
enqueue path cannot take a descriptor, and for one cycle of each ``FLOW``
table command. It is never low because the ROB lacks
space. It does not depend on the completion's own fields.

Release mode and the boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each flow is ordered or unordered. All flows are ordered after ``i_rst_n``.
You change a flow's mode by writing the ``FLOW`` table. The mode belongs to
each ticket. When a mode write is applied, the flow's next ticket at that
moment becomes its boundary ``B``, which you can read back from the table.
A ticket ``t`` belongs to the new mode if ``(t - B) mod 4096 < 2048`` and to
the old mode otherwise.

The boundary stays in force for 2,048 tickets. When the flow issues ticket
``B + 2048`` while no ordered ticket before ``B`` is outstanding, the boundary
is retired, and from then on every ticket of the flow belongs to the current
mode. While ordered tickets before ``B`` are still outstanding, the request
for ticket ``B + 2048`` waits until they have been released (completed or
skipped by the timeout), and then retires the boundary. No ticket is ever
issued 2,048 or more past a boundary in force, so the mode of every ticket
follows from its number alone.

An engine must return every completion of a ticket ``t``, duplicates
included, before its flow is issued ticket ``t + 2048``. This is the one rule
that keeps an unordered ticket's completion in its own mode: the flow may
switch modes and retire the new boundary within those 2,048 tickets, and a
later completion is then judged in the new mode. An ordered ticket's
completion is in no such danger, because a late one is judged against the
flow's ordered tickets (late or out of window) or against the remembered
timed-out tickets.

A flow that becomes ordered starts serving at ``B``. Tickets issued before the
write and outstanding in the old unordered mode are handled as unordered
completions.

A further mode write to the flow is refused, with ``TBL_STATUS.ERROR`` set and
nothing changed, while the previous boundary is still in force, in either
direction, and while the flow has timed-out tickets remembered (see Timeout).
The table's ``pending`` field shows this. Writing the mode a flow already has
is accepted and changes nothing. Two quick mode writes would otherwise leave
completions of the first mode's tickets to be judged against the second
boundary.

Ordered completions
~~~~~~~~~~~~~~~~~~~

Every flow has a now-serving ticket ``S``. The flow's outstanding ordered
tickets are exactly those from ``S`` up to, not including, its next ticket.
A completion that matches a remembered timed-out ticket (see Timeout) is late,
whatever the mode of its flow, and so is a completion of an ordered ticket
remembered from a soft reset (see Soft reset). Any other completion of an
ordered ticket is classified as follows:

* The ticket is outstanding and not yet completed. It is accepted and counted
  in ``CNT_COMPLETIONS``.
* The ticket is outstanding and already completed. It is a duplicate, counted
  in ``CNT_DUPLICATES`` and dropped. The first completion stands.
* The ticket is not outstanding and ``(S - t) mod 4096`` lies from 1 to 2,048.
  It is late, counted in ``CNT_LATE`` and dropped.
* Otherwise it is out of window, counted in ``CNT_OUT_OF_WINDOW`` and dropped.

Every rejected completion also sets ``IRQ_STATUS.REJECT``.

The ROB keeps each accepted descriptor with SECDED until its release. A
single-bit error found at the release is corrected, counted in
``CNT_ECC_SINGLE`` and sets ``IRQ_STATUS.ECC_SINGLE``. A double-bit error drops
the descriptor, like one in the descriptor memory: it is counted in
``CNT_RELEASED`` and ``CNT_ECC_DOUBLE``, sets ``IRQ_STATUS.ECC_DOUBLE`` and
never reaches admission. ``CNT_RELEASED`` less the ROB's double-bit errors is
therefore the number of ordered descriptors passed on.

Accepted completions are released in ticket order per flow. A released
descriptor goes to admission and is counted in ``CNT_RELEASED``. A released
skip is dropped and counted in ``CNT_SKIPS``. Release takes one ticket per
cycle from the whole block. Flows with releasable tickets are served in the
order in which their tickets became releasable, so each flow waits at most one
release per other releasable flow, and the release never idles while a ticket
is releasable.

A ticket becomes releasable when it is completed and every earlier ticket of
the flow has been released. A completed ticket leaves the ROB within 4 cycles
of the release of its predecessor as long as no more than four flows have
releasable tickets at once. With more, each flow waits at most one release per
other releasable flow. A single flow whose completions arrive in order can
release one descriptor every cycle.

Completions of consecutive tickets may arrive in consecutive cycles and in any
order. A ticket issued in the cycle in which its flow's last outstanding ticket is
released becomes the flow's now-serving ticket at once. A completion that
arrives in the same cycle in which its predecessor is
released is released after it, no earlier than the next cycle. Ticket numbers
wrap from 4,095 to 0 with no special case, and a skip at 4,095 followed by
ticket 0 is an ordinary step.

Unordered completions
~~~~~~~~~~~~~~~~~~~~~

A completion of an unordered ticket goes straight to admission, in the
order in which the completions were taken, counted in
``CNT_UNORDERED``, or is dropped and counted in ``CNT_SKIPS`` if it is a skip.
Unordered tickets are not checked for duplicates or windows.

Timeout
~~~~~~~

An ordered ticket that is not completed in time is skipped, so a lost
completion or a dead engine never holds its flow for long. ``TIMEOUT`` is in
cycles, and 0 disables the timeout. The block counts age in ticks of
``TIMEOUT / 16`` cycles (rounded down, at least one cycle). A ticket has
expired once 17 ticks have passed since its issue, which is the cycle of its
request transfer, or for a request that waited, 3 cycles before its response.
With ``TIMEOUT`` a multiple of 16 it therefore expires between
``TIMEOUT`` and 17/16 of ``TIMEOUT`` cycles after issue. An expired head is
skipped within 8 cycles, and expired heads of different flows are skipped at
a rate of at least one every 4 cycles, as long as the table of remembered
tickets has room (see below).

An expired ticket that is incomplete is skipped once it is the flow's
now-serving ticket. It is released as a skip exactly as an engine skip would
be, counted in ``CNT_TIMEOUTS`` instead of ``CNT_SKIPS``, pushed into the
timeout log with its flow, and it sets ``IRQ_STATUS.TIMEOUT``. A flow whose
engine died therefore loses one ticket per cycle once its first ticket has
expired, and the ROB does not fill with it. If a completion and the timeout of
the same ticket take effect in the same cycle, the completion wins and the
descriptor is released.

The completion of a timed-out ticket arrives late. It is dropped and counted in
``CNT_LATE`` even where the window rule alone would call it out of window,
because the block still remembers the ticket (see below). Every late
completion is also pushed into the late log.

Both logs hold 16 entries. A read of ``TIMEOUT_LOG`` or ``LATE_LOG`` returns
the oldest entry with bit 31 set and removes it, or 0 when the log is empty.
An entry that finds its log full is lost and counted in the log's ``_LOST``
register.

A ticket number is reissued to a flow after 4,096 of its tickets. A late
completion of a timed-out ticket must never be taken for the reissued one.
The block therefore remembers each flow's timed-out tickets for at least
``ENGINE_LIFETIME`` cycles after the timeout and at most 17/16 of it after the
last timeout of the same range (see below). While it remembers ticket ``t`` of
flow ``f``, a request of flow ``f`` that would be issued ``t`` waits (see
Ticket requests). An engine must complete or abandon every ticket within
``ENGINE_LIFETIME`` cycles of its timeout.

The timed-out tickets are remembered in a table of ranges. A range holds
one flow and the tickets from its first to its last timed-out ticket, and every
ticket in it is held, including those between that were completed in time. A
timed-out ticket joins a range of its flow when it lies 1 to 16 tickets past
the range's last ticket and less than 1,024 past its first. Otherwise it takes
a free range. The lifetime is counted in ticks of ``ENGINE_LIFETIME / 16``
cycles (rounded down, at least one cycle), and a range ends 17 ticks after
the last ticket joined it. A late completion of any ticket of a range is
counted late. A late completion does not end the hold, because an engine may
send a duplicate of it, so a range always lasts its full lifetime. With
``ENGINE_LIFETIME`` = 0 nothing is remembered.

No range is ever dropped early. A timeout is taken only while the free
ranges exceed, by two, the timeouts already taken and not yet recorded. Each
of those may need a range of its own. Otherwise the expired head waits until
a range ends, and so does its flow. When more flows time out within one
``ENGINE_LIFETIME`` than the table has ranges, their timeouts are therefore
spread over several lifetimes, and the ROB can fill meanwhile. The size of
the table is given in the unit's design notes and in the register guide.

Admission and queues
--------------------

A released or unordered descriptor is checked and admitted in this order. The
first rule that applies decides, and the descriptor is dropped and counted in
the reason's global counter and in its queue's ``QUEUE_DROP`` counter.

= ===================================================== ==============
# Condition                                             Drop reason
= ===================================================== ==============
1 ``len`` outside 64 to 9,216, or the queue is disabled ``ERROR``
2 The queue is quarantined                              ``QUARANTINE``
3 A flush of the queue runs                             ``FLUSH``
4 The pool has no free descriptor                       ``POOL``
5 The queue holds its maximum or more                   ``QUEUE``
6 The queue's group holds its maximum or more           ``GROUP``
7 The queue holds its reserved share or more, and the   ``SHARED``
  shared occupancy is at ``SHARED_MAX`` or more
= ===================================================== ==============

A descriptor with a queue id at or beyond ``QUEUES``, possible only at a
reduced size, is an ``ERROR`` drop counted only in the global counter.

A queue's length is its accepted descriptors not yet dequeued. A group's
occupancy is the sum of the lengths of its queues. The shared occupancy is the
sum over all queues of the length above the queue's reserved share.

An accepted descriptor is counted in ``CNT_ACCEPTED`` and later leaves exactly
once: it is sent on the dequeue stream, flushed, or dropped for a double-bit
error (see Errors and recovery). Each queue is first in, first out. Admission of a
descriptor and the dequeue of another from the same queue can happen in the
same cycle. Admission decisions use queue and group lengths that include every
dequeue of an earlier cycle. The order between an admission and a dequeue of
one cycle is free, so a test of a threshold must hold the queue still.

A ``QUEUE`` write may give a queue that holds descriptors a new group. The
queue's length then leaves the old group's occupancy and joins the new group's
at one point between the request and the acknowledge. Every descriptor of the
queue admitted or dequeued before that point counts in the old group, and every
one after it in the new group, so both occupancies stay exact. The order of the
queue's descriptors is kept. The scheduler moves a listed queue to its new
group's lists by a walk (see Changes under backlog).

Scheduling
----------

Each queue belongs to one group and each group to one port. After ``i_rst_n``,
queue ``q`` belongs to group ``q / (QUEUES / GROUPS)`` and group ``g`` to port
``g mod PORTS``. The queue-to-group map is the ``group`` field of the
``QUEUE`` table. The group-to-port map is the ``port`` field of the
``GROUP_SCHED`` table.

The scheduler has three levels. A port serves its groups, and a group serves
its queues. Each group and each port has an arbitration mode: strict priority
(SP), DWRR or shaped. Each queue and each group has a priority from 0
(highest) to 7 and a DWRR quantum in bytes, which its parent uses. A parent
sorts its backlogged, eligible children into eight classes and always serves
the lowest-numbered class that holds a child. Within a class, children share
by DWRR.

=========== ==================================================================
Mode        Class of a child
=========== ==================================================================
SP (0)      The child's priority
DWRR (1)    0 for every child
Shaped (2)  0 while the child is green (committed rate not used up), 1 while
            it is red (see Shaping)
=========== ==================================================================

A child's class is decided when it joins its parent's class, which happens
when it becomes backlogged, when it returns from the wheel, and at each DWRR
rotation. A change of color therefore takes effect at the child's next
rotation. Note that a child in class 1 is served, and so rotates, only while
class 0 is empty, so a child that was red at a rotation stays in class 1
after it is green again until class 0 empties.

In DWRR, a backlogged child is served until it has used its quantum plus any
carried-over deficit, and then goes behind the other children of its class.
Over many rounds, children with constant backlog get bytes in proportion to
their quanta. Because a frame's length is known only some cycles after its
pick, each pick is first counted as 9,216 bytes and corrected later. Over any
window, a child's bytes therefore differ from its proportional share by at
most one quantum plus 9,216 bytes for each of its picks in flight, and the
difference does not grow with the window. A pick's length is known at most
24 cycles after the pick, so a child has at most 24 picks in flight. The
quantum is 9,216 bytes or more, so a child at the head of the round always
has a positive deficit.

A pick is made for the port that the pacer offers (see The port calendar). It
chooses the port's group and then that group's queue, and sends the queue's
head descriptor. The scheduler makes one pick per cycle when every offer can
be served, whatever the layout, including one port with one group and one
queue, one group whose queues rotate at every pick, and many groups of one
port that rotate at every pick.

A group or queue with backlog is eligible while it is neither parked by its
shaper nor quarantined. A group is backlogged while one of its queues is
eligible, and a port while one of its groups is eligible. A port that is
parked by its shaper is not offered.

Changes under backlog
~~~~~~~~~~~~~~~~~~~~~

A queue's priority and group, a group's mode, priority and port, and a port's
mode can be written at any time, also while the node or its children have
backlog. When a write moves listed children to another class or parent, the
scheduler walks the affected parent's lists and moves every listed child to
its new class and parent. The walk takes at most two cycles per child of that
parent plus two per class. Picks of the affected parent wait for it, and the
other parents of the same level keep at least every second pick slot while it
runs. Enqueue notices wait while a walk runs, so admission can stall for its
length. Only one walk runs at a time. A write that needs a
walk while another walk runs is refused with ``TBL_STATUS.ERROR`` and changes
nothing, so you retry it.

A queue that changes group keeps its descriptors and their order. Its current
length moves from the old group's occupancy to the new group's in the same
step that switches the map, so admission of both groups stays exact. Picks of
the queue made before the switch are charged to the old group and its port.

The port calendar
-----------------

The pacer walks a calendar of 16 slots, one slot per cycle. Each slot names a
port. The slot's port is offered to the scheduler if it has backlog, a free
credit and room for another pick. Otherwise the next slot in calendar order
whose port qualifies is offered, so no cycle is wasted while any port
qualifies. The pointer steps by one slot every cycle either way.

An offer claims one descriptor of its port until the scheduler answers it. If
every descriptor of the slot's port, in all of its classes, is claimed by
offers not yet answered, the port is passed over, and the next slot in
calendar order whose port qualifies and has an unclaimed descriptor is
offered. If no qualifying port has one, the first qualifying slot is offered
as above. A port with an unclaimed descriptor in any class is never passed
over at its own slot.

============= ==================================================
Layout        Calendar
============= ==================================================
16x25G        slot ``i`` names port ``i`` (the reset value)
4x100G        slot ``i`` names port ``i mod 4``
1x400G        every slot names port 0
Mixes         any assignment, for example 2x100G and 8x25G
============= ==================================================

A calendar write takes effect for the next offer after it is applied.
A port that no slot names is never offered. A slot may name a port at or
beyond ``PORTS``, at a reduced size. It is stored and read back, and that slot
offers nothing of its own. Rewriting the calendar while
traffic runs loses and reorders nothing.

Dequeue stream and credits
--------------------------

A sent descriptor appears on ``o_deq_valid``, ``o_deq_port`` and
``o_deq_desc`` for one cycle. There is no ready. At most one descriptor is sent
per cycle, and every one is sent against a credit.

Each port has a credit limit (``PORT.limit``, 32 after reset) and a 16-bit
count of descriptors sent. The egress returns its own running count of
descriptors consumed from the port on ``i_crd_valid``, ``i_crd_port`` and
``i_crd_count``. The count wraps modulo 65,536. The port's outstanding count
is ``(sent - consumed) mod 65536``, and a descriptor is sent only while it is
below the limit. A credit return may be lost; the next one heals the count.
The egress must return a count that is not ahead of what it received and not
behind an earlier return of the same port.

If a port has descriptors outstanding and has had no credit return for
``RESYNC_INTERVAL`` cycles, the pacer raises ``o_sync_valid`` for one cycle
with the port, counts it in ``CNT_RESYNCS`` and sets ``IRQ_STATUS.RESYNC``.
The egress answers a sync request with an ordinary credit return. The interval
counts only while the port has descriptors outstanding, and it restarts at
every return, every sync request and every send that makes the outstanding
count non-zero. Sync requests of several ports go out one per cycle, ports in
turn, so a request follows its interval by at most ``PORTS`` + 3 cycles.
``RESYNC_INTERVAL`` = 0 disables sync requests. A return that arrives while a
due sync request waits for its turn may or may not cancel the request.

A credit is reserved when the port is offered, a few cycles before the
descriptor is sent. Lowering a limit below the outstanding count is allowed.
Offers made before the new limit was applied are still sent, so the
outstanding count can exceed the new limit by those picks. After them the port
sends nothing until the outstanding count is below the new limit.

Layout switch
-------------

A layout switch changes the calendar, the credit limits and the group-to-port
map together while traffic runs, for example from 4x100G to 1x400G. You write
the new layout into the shadow tables ``LAYOUT_CAL``, ``LAYOUT_PORT`` and
``LAYOUT_GRP`` and then write 1 to bit 0 of entry 0 of the ``LAYOUT`` table.
After ``i_rst_n`` and after every switch, the shadow tables hold the layout in
force. A write of ``CALENDAR``, ``PORT.limit`` or ``GROUP_SCHED.port`` outside
a switch also writes the shadow entry, so you only write into the shadow tables
what changes.

A switch affects every port that a changed calendar slot names before or after
the switch, every port whose credit limit changes, and the old and new port of
every group whose port changes. It proceeds as follows:

1. Offers to the affected ports stop. Picks already made for them are sent.
2. Every affected port that has descriptors outstanding gets a sync request,
   and more at the resync interval (every 1,024 cycles while
   ``RESYNC_INTERVAL`` is 0) until its credits are back.
3. When no affected port has a descriptor outstanding, the new calendar,
   limits and group-to-port map take effect in one cycle, and the groups that
   changed port move to their new port's lists.
4. The affected ports are offered again, and ``LAYOUT.busy`` reads 0.

Enqueue continues throughout, and ports that the switch does not affect are
offered as usual. No descriptor is lost or reordered within a queue. A switch
that changes nothing ends within ``GROUPS`` + 32 cycles.

While a switch is busy, a write of a shadow table, of ``CALENDAR``, of
``PORT.limit``, of ``GROUP_SCHED.port`` or another start is refused with
``TBL_STATUS.ERROR``.

AXI4-Lite slave
---------------

============= ============================================================================
Channel       Ports
============= ============================================================================
Write address ``i_axil_awvalid``, ``o_axil_awready``, ``i_axil_awaddr[15:0]``, ``i_axil_awprot[2:0]``
Write data    ``i_axil_wvalid``, ``o_axil_wready``, ``i_axil_wdata[31:0]``, ``i_axil_wstrb[3:0]``
Write reply   ``o_axil_bvalid``, ``i_axil_bready``, ``o_axil_bresp[1:0]``
Read address  ``i_axil_arvalid``, ``o_axil_arready``, ``i_axil_araddr[15:0]``, ``i_axil_arprot[2:0]``
Read data     ``o_axil_rvalid``, ``i_axil_rready``, ``o_axil_rdata[31:0]``, ``o_axil_rresp[1:0]``
============= ============================================================================

The slave takes one write and one read at a time. Address and data of a write
can come in either order or together. A write is applied in the cycle after
both have been received, and its reply follows. A reply is held until it is
taken. A read that is accepted in the same cycle as a write to the same
register is applied returns the value before the write. The protection bits
are ignored. Addresses are byte addresses of 32-bit registers. Bits [1:0] of
the address are ignored.

A write honours its byte strobes on read-write registers. An access to an
unmapped address, or a write to a read-only register, gets SLVERR and changes
nothing. A read that gets SLVERR returns 0. Every other access gets OKAY.

Registers
---------

====== ======================= ==== ========== =====================================================
Offset Name                    Type Reset      Description
====== ======================= ==== ========== =====================================================
0x0000 ``ID``                  RO   0x53544D31 Block identifier
0x0004 ``CTRL``                RW   0          [0] ``SOFT_RESET``, reads 1 until the sweep ends
0x0008 ``STATUS``              RO   0          [0] ``INIT_DONE``
0x0010 ``IRQ_STATUS``          W1C  0          Interrupt events, bits below
0x0014 ``IRQ_ENABLE``          RW   0          One enable per ``IRQ_STATUS`` bit
0x0020 ``TIMEOUT``             RW   0x00004000 Stuck-ticket timeout, 0 disables
0x0024 ``RESYNC_INTERVAL``     RW   0x00000400 Credit resync interval
0x0028 ``WATCHDOG_INTERVAL``   RW   0x00010000 Stuck-queue interval, 0 disables
0x002C ``SHARED_MAX``          RW   0x00010000 Shared-pool maximum, bits [16:0]
0x0030 ``ENGINE_LIFETIME``     RW   0x00010000 Longest wait for a late completion
0x0060 ``TIMEOUT_LOG``         RO   0          Read removes: [31] valid, [27:16] flow, [11:0] ticket
0x0064 ``TIMEOUT_LOG_LOST``    RO   0          Timeout log entries lost
0x0068 ``LATE_LOG``            RO   0          Read removes: [31] valid, [27:16] flow, [11:0] ticket
0x006C ``LATE_LOG_LOST``       RO   0          Late log entries lost
0x0040 ``TBL_ID``              RW   0          [7:0] table
0x0044 ``TBL_INDEX``           RW   0          [15:0] table index
0x0048 ``TBL_DATA0``           RW   0          Table word bits [31:0]
0x004C ``TBL_DATA1``           RW   0          Table word bits [63:32]
0x0050 ``TBL_CMD``             WO   0          [0] read, [1] write; reads 0
0x0054 ``TBL_STATUS``          RO   0          [0] ``BUSY``, [1] ``ERROR``
0x0080 ``FLUSH``               RW   0          Write: [31] start, [11:0] queue. Read: [31] busy,
                                               [11:0] queue of the last flush
0x0084 ``FLUSH_COUNT``         RO   0          Descriptors freed by the last flush
0x0088 ``QUARANTINE_LOG``      RO   0          Read removes: [31] valid, [11:0] queue
0x008C ``AUDIT_STATUS``        RO   0          [0] pool sum mismatch, [1] accounting mismatch
0x0090 ``STUCK_LOG``           RO   0          Read removes: [31] valid, [11:0] queue
0x00A0 ``ECC_ADDR_DESC``       RO   0          Last error: [31] double, [30] valid, [15:0] address
0x00A4 ``ECC_ADDR_LINK0``      RO   0          As ``ECC_ADDR_DESC``, link copy 0
0x00A8 ``ECC_ADDR_LINK1``      RO   0          As ``ECC_ADDR_DESC``, link copy 1
0x00AC ``ECC_ADDR_ROB``        RO   0          As ``ECC_ADDR_DESC``, reorder buffer, [9:0] entry
                                               (not connected in this release, reads 0)
0x0100 ``CNT_TICKETS``         RO   0          Tickets issued
0x0104 ``CNT_COMPLETIONS``     RO   0          Ordered completions accepted
0x0108 ``CNT_DUPLICATES``      RO   0          Duplicate completions
0x010C ``CNT_LATE``            RO   0          Late completions
0x0110 ``CNT_OUT_OF_WINDOW``   RO   0          Out-of-window completions
0x0114 ``CNT_SKIPS``           RO   0          Skips dropped
0x0118 ``CNT_RELEASED``        RO   0          Ordered descriptors released
0x011C ``CNT_UNORDERED``       RO   0          Unordered descriptors passed on
0x0120 ``CNT_TIMEOUTS``        RO   0          Tickets skipped by the timeout
0x0140 ``CNT_ACCEPTED``        RO   0          Descriptors admitted
0x0144 ``CNT_DEQUEUED``        RO   0          Descriptors dequeued
0x0148 ``CNT_DROP_QUEUE``      RO   0          Drops, reason ``QUEUE``
0x014C ``CNT_DROP_GROUP``      RO   0          Drops, reason ``GROUP``
0x0150 ``CNT_DROP_SHARED``     RO   0          Drops, reason ``SHARED``
0x0154 ``CNT_DROP_POOL``       RO   0          Drops, reason ``POOL``
0x0158 ``CNT_DROP_ERROR``      RO   0          Drops, reason ``ERROR``
0x015C ``CNT_DROP_FLUSH``      RO   0          Drops, reason ``FLUSH``
0x0160 ``CNT_DROP_QUARANTINE`` RO   0          Drops, reason ``QUARANTINE``
0x0164 ``FREE_COUNT``          RO   pool       Free descriptors, bits [16:0]
0x0168 ``CNT_ECC_SINGLE``      RO   0          Corrected single-bit errors, all memories
0x016C ``CNT_ECC_DOUBLE``      RO   0          Detected double-bit errors, all memories
0x0170 ``CNT_ECC_DROPPED``     RO   0          Descriptors dropped for a double-bit error
0x0174 ``CNT_FLUSHED``         RO   0          Descriptors freed by flushes
0x0178 ``CNT_SCRUB_FIXED``     RO   0          Scrub write-backs
0x0180 ``CNT_SENT``            RO   0          Descriptors sent on the dequeue stream
0x0184 ``CNT_RESYNCS``         RO   0          Sync requests
0x01A0 ``CNT_ECC_DESC_SINGLE`` RO   0          Single-bit errors, descriptor memory
0x01A4 ``CNT_ECC_DESC_DOUBLE`` RO   0          Double-bit errors, descriptor memory
0x01A8 ``CNT_ECC_LINK_SINGLE`` RO   0          Single-bit errors, both link copies
0x01AC ``CNT_ECC_LINK_DOUBLE`` RO   0          Double-bit errors, both link copies
0x01B0 ``CNT_ECC_ROB_SINGLE``  RO   0          Single-bit errors, reorder buffer
0x01B4 ``CNT_ECC_ROB_DOUBLE``  RO   0          Double-bit errors, reorder buffer
====== ======================= ==== ========== =====================================================

The interval registers (``TIMEOUT``, ``RESYNC_INTERVAL``,
``WATCHDOG_INTERVAL``, ``ENGINE_LIFETIME``) hold all 32 bits. Bits of ``CTRL``
other than ``SOFT_RESET`` are reserved, read 0 and ignore writes. A read of the
write-only ``TBL_CMD`` gets OKAY and returns 0. A refused write to a log
register removes nothing.

Counters are 32 bits and wrap. A counter, ``FREE_COUNT`` included, may trail
the event it counts by up to 16 cycles. ``FREE_COUNT`` reads ``DESCRIPTORS`` after
reset and after the sweep.

Interrupts
~~~~~~~~~~

Each ``IRQ_STATUS`` bit is set by its event and cleared by writing 1 to it. An
event in the cycle in which the clearing write is applied wins, so the bit
stays set.
``o_irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``.

=== =============== ===============================================
Bit Name            Event
=== =============== ===============================================
0   ``INIT_DONE``   The initialization sweep ended
1   ``REJECT``      A duplicate, late or out-of-window completion
2   ``DROP``        An admission drop of any reason
3   ``RESYNC``      A sync request was sent
4   ``ECC_SINGLE``  A corrected single-bit error
5   ``ECC_DOUBLE``  A detected double-bit error
6   ``TIMEOUT``     A ticket was skipped by the timeout
7   ``QUARANTINE``  A queue was quarantined
8   ``AUDIT``       A conservation audit mismatch
9   ``STUCK``       The watchdog flagged a queue
10  ``FLUSH_DONE``  A queue flush ended
=== =============== ===============================================

Bits 11 to 31 are reserved and read 0.

Table window
~~~~~~~~~~~~

Per-flow, per-queue, per-group and per-port settings sit in tables that you
reach through a window. To read an entry, write ``TBL_ID`` and ``TBL_INDEX``,
write 1 to ``TBL_CMD``, poll ``TBL_STATUS`` until ``BUSY`` is 0, and read
``TBL_DATA0`` and ``TBL_DATA1``. To write an entry, set the two data registers
too and write 2 to ``TBL_CMD``. A command ends with ``ERROR`` set for an
unknown table, an index beyond the table, a write that the table refuses, or
a write to a read-only table. A write of ``TBL_CMD`` while ``BUSY`` is 1, or
with both bits set, gets SLVERR and is ignored. So does a write of ``TBL_ID``,
``TBL_INDEX`` or the data registers while ``BUSY`` is 1. A write of
``TBL_CMD`` with neither bit set, or without byte 0 in its strobes, gets OKAY
and starts nothing.

A table access takes one slot of the owning unit's memory, so the datapath
loses at most one cycle for it. Fields not listed read 0 and are ignored on
write.

==== ================ ======= ===== =====================================================
ID   Table            Index   Type  Fields
==== ================ ======= ===== =====================================================
0x01 ``FLOW``         flow    RW    [0] mode (0 ordered, 1 unordered); read only: [1] pending,
                                    [27:16] next ticket, [43:32] now serving (ordered flows only),
                                    [59:48] boundary
0x02 ``QUEUE``        queue   RW    [0] enable (reset 1), [15:8] group, [32:16] maximum (reset
                                    65,536), [56:40] reserved share (reset 0)
0x03 ``QUEUE_STAT``   queue   RO    [16:0] length, [17] quarantined, [18] flushing
0x04 ``QUEUE_DROP``   queue   RW    [31:0] drop count, all reasons; a write sets it
0x05 ``GROUP_ADM``    group   RW    [16:0] maximum (reset 65,536); read only: [48:32] occupancy
0x06 ``QUEUE_SCHED``  queue   RW    [2:0] priority (reset 0), [35:16] quantum (reset 9,216)
0x07 ``GROUP_SCHED``  group   RW    [1:0] mode (0 SP, 1 DWRR, 2 shaped; reset 1), [11:8] port,
                                    [18:16] priority (reset 0), [51:32] quantum (reset 9,216)
0x08 ``PORT``         port    RW    [15:0] credit limit (reset 32); read only: [31:16] sent,
                                    [47:32] consumed
0x09 ``CALENDAR``     slot    RW    [3:0] port (reset: the slot number)
0x0A ``PORT_SCHED``   port    RW    [1:0] mode (0 SP, 1 DWRR, 2 shaped; reset 1)
0x0B ``QUEUE_SHAPE``  2q + b  RW    Bucket b of queue q (0 committed, 1 peak): [32:0] rate in
                                    bytes per cycle with 26 fraction bits (reset 0, off),
                                    [63:40] burst in bytes (reset 0)
0x0C ``GROUP_SHAPE``  2g + b  RW    As ``QUEUE_SHAPE``, for group g
0x0D ``PORT_SHAPE``   2p + b  RW    As ``QUEUE_SHAPE``, for port p
0x0E ``LAYOUT_CAL``   slot    RW    Shadow calendar: [3:0] port
0x0F ``LAYOUT_PORT``  port    RW    Shadow credit limit: [15:0] limit
0x10 ``LAYOUT_GRP``   group   RW    Shadow group-to-port map: [3:0] port
0x11 ``LAYOUT``       0       RW    [0] write 1 to start a switch; read only: [0] busy,
                                    [63:32] switches completed
==== ================ ======= ===== =====================================================

Table writes that are refused:

* ``QUEUE`` with a group at or beyond ``GROUPS``, or with a new group while a
  walk or a layout switch runs (see Changes under backlog). The whole write is
  refused.
* ``QUEUE_SCHED`` with a quantum below 9,216, or with a new priority while a
  walk of another parent runs (see Changes under backlog).
* ``GROUP_SCHED`` with mode 3, with a port at or beyond ``PORTS``, with a
  quantum below 9,216, with a change that needs a walk while another walk
  runs, or with a new port while a layout switch is busy.
* ``PORT_SCHED`` with mode 3, or with a new mode while another walk runs.
* ``QUEUE_SHAPE``, ``GROUP_SHAPE`` and ``PORT_SHAPE`` with a rate that is not
  0 and below 18,641, or with a rate that is not 0 and a burst below 9,216.
* ``CALENDAR``, ``PORT`` with a new limit, and the layout tables while a
  layout switch is busy, and ``LAYOUT`` with bit 0 set while a switch is busy.
* ``QUEUE_STAT``, which is read only.

Errors and recovery
-------------------

Memory errors
~~~~~~~~~~~~~

The descriptor memory, both copies of the link memory and the reorder
buffer's descriptor memory carry SECDED codes. Every read passes the decoder.
A single-bit error is corrected on the fly and costs no cycle, and a
double-bit error is detected. Each memory counts its single-bit and its
double-bit errors and keeps the address of its last error, in the registers
below. Every error also sets ``IRQ_STATUS.ECC_SINGLE`` or
``IRQ_STATUS.ECC_DOUBLE``.

A scrubber reads the allocated entries of the descriptor memory and both link
copies in read slots that the datapath leaves idle, and writes a corrected
word back when it finds a single-bit error. A write-back is dropped if the
datapath wrote the same entry after the scrub read it. A full pass over 65,536
entries takes at least 65,536 cycles and longer under traffic. The scrubber
counts its write-backs in ``CNT_SCRUB_FIXED``.

The scrubber reads every entry of the descriptor memory that has been handed
out once since reset, free ones included. A single-bit error that a dequeue
corrects on the fly is written back to its entry in the same way, so every
single-bit error of the descriptor memory is counted once, whether the dequeue
or the scrubber finds it. Up to four write-backs can wait for a cycle without
an admission's write. A dequeue's correction that finds all four waiting is
not written back, and the scrubber counts that error again.

In the link copies the scrubber reads only the entries whose link word has been
written once since reset, because a link word is written only when its element
gets a successor, and a word never written holds whatever the memory came up
with. It reads both copies of such an entry, free or not. A single-bit error
that a dequeue corrected on the fly in a link word stays in its entry until the
scrubber finds it, so it is counted once by each.

=============================== =================================================
Double-bit error in             Outcome
=============================== =================================================
A descriptor word (descriptor   The descriptor is dropped instead of being sent,
memory or reorder buffer)       and counted in ``CNT_ECC_DROPPED``. Its entry is
                                freed. The queue goes on.
A next pointer (either link     The queue is quarantined. The pointer is never
copy)                           followed.
A word found by the scrubber    Logged in the memory's address register only,
                                with no count and no interrupt. The scrubber
                                changes nothing, and the datapath counts and
                                acts when it reads the word itself.
=============================== =================================================

A quarantined queue is no longer picked. Its arrivals are dropped and counted
as ``QUARANTINE`` drops, and its remaining descriptors stay counted in its
length, in ``FREE_COUNT`` and in the audit as queued. The queue's number is
pushed into ``QUARANTINE_LOG`` and ``IRQ_STATUS.QUARANTINE`` is set. Only
``i_rst_n`` or a soft reset releases a quarantined queue and reclaims its
entries. ``QUEUE_STAT`` shows the state.

Up to three descriptors of the queue that were already past the point where the
error is seen can still be sent after the one whose next pointer failed. Every
pick of the queue that reaches that point later comes back empty, and the
queue's length keeps every descriptor not yet sent. The scheduler picks a
quarantined queue no more from the cycle after the quarantine is set, so only
the picks already made by then come back empty, each costing one pick of its
port.

Conservation audit
~~~~~~~~~~~~~~~~~~

In every cycle the block checks two sums:

* free plus queued plus in-flight descriptors equal ``DESCRIPTORS``;
* descriptors accepted equal those dequeued, flushed, dropped for an ECC error
  and still queued.

A mismatch sets ``AUDIT_STATUS`` (bit 0 for the first sum, bit 1 for the
second) and ``IRQ_STATUS.AUDIT``. The bits stay set until ``i_rst_n`` or a
soft reset. The audit never raises a false alarm, under any traffic,
flush, quarantine or configuration change.

Stuck-queue watchdog
~~~~~~~~~~~~~~~~~~~~

The watchdog visits one queue per cycle. It flags a queue that has backlog, is
neither parked nor quarantined, and has had backlog for
``WATCHDOG_INTERVAL`` cycles without a dequeue. The queue's number is pushed into ``STUCK_LOG``
and ``IRQ_STATUS.STUCK`` is set. A queue is flagged at most once until it is
picked again. A flagged queue is at most ``WATCHDOG_INTERVAL`` plus ``QUEUES``
plus 16 cycles without a pick. ``WATCHDOG_INTERVAL`` = 0 disables the
watchdog. A queue counts as parked while its own shaper, its group's shaper or
its port's shaper holds it back, on the wheel or waiting for the charges of
picks, and while its port takes part in a running layout switch. A queue
behind a port without egress credits is not parked. A queue that is released
after more than the interval without a pick, from the wheel or from its
group's or port's hold, can be flagged before its next pick.

Queue flush
~~~~~~~~~~~

You flush one queue by writing its number with bit 31 set to ``FLUSH``.
``FLUSH`` reads bit 31 set while the flush runs. The flush frees the queue's
descriptors one per cycle without sending them, counts them in
``CNT_FLUSHED`` and in ``FLUSH_COUNT``, and ends within the queue's length
plus 64 cycles. Then bit 31 clears and ``IRQ_STATUS.FLUSH_DONE`` is set. Other
queues keep their full dequeue rate during a flush.

The scheduler picks the queue no more from the cycle after the start. A pick
made before the start that reaches the queue after the flush has taken it
comes back empty and costs one pick of its port. The flush ends only when the scheduler has the queue back, with its
count of descriptors to pick equal to the queue's length. While the scheduler
walks a parent's lists after a mode or parent change, the queue is picked
until the walk ends, and the flush can end that much later than its length
plus 64 cycles.

================================= ==============================================
Case                              Outcome
================================= ==============================================
Arrivals at the queue during the  Dropped and counted as ``FLUSH`` drops until
flush                             the last descriptor is freed. Arrivals after
                                  that are queued and picked once the flush
                                  ends
A pick of the queue in flight     The descriptor is either sent or flushed,
when the flush starts             never both and never neither
The queue is empty                The flush ends within 64 cycles with count 0
The queue is parked by its        Its descriptors are flushed. It stays parked
shaper                            until its due time and then goes idle
The queue is quarantined          The write is refused with SLVERR and nothing
                                  starts
A flush is running                The write is refused with SLVERR
================================= ==============================================

After the flush, the queue accepts descriptors again with its settings
unchanged.

A double-bit error in a next pointer that the flush reads quarantines the
queue. The descriptors behind the failed pointer in its lane (every fourth
descriptor from it on) stay in the queue's length, and ``FLUSH_COUNT`` counts
the others. A quarantine that a dequeue of the same queue finds while the flush
runs stops the flush: every descriptor not yet freed stays in the length. In
both cases the flush ends, ``FLUSH`` clears, and ``FLUSH_DONE`` and
``QUARANTINE`` are both set.

``CNT_ECC_SINGLE`` and ``CNT_ECC_DOUBLE`` keep counting every error of every
memory. Each of the three logs holds 16 entries, and an entry that finds its
log full is lost. ``QUEUE_STAT`` shows bits [17] quarantined and
[18] flushing.

Soft reset
----------

Writing 1 to ``CTRL.SOFT_RESET`` re-initializes the datapath and keeps the
register block and every configuration table. ``CTRL.SOFT_RESET`` reads 1
and ``STATUS.INIT_DONE`` reads 0 from the write until the datapath's sweep
has ended. Then ``IRQ_STATUS.INIT_DONE`` is set. Writing 0 has no effect.

The soft reset runs in two steps:

1. Drain. ``o_tkt_ready`` and ``o_cpl_ready`` fall in the cycle after the
   write is applied, and no new pick is offered. The block waits until the
   tickets already in the issue pipeline have been answered, the completions
   already taken have reached the reorder buffer, every descriptor that the
   reorder buffer can release has been released and admitted or dropped,
   every pick already offered has come back (sent, empty or refused), and a
   table command already on the internal bus has completed. The drain took
   16 and 21 cycles in ``top soft_midflight`` (``soft_drain_cycles``).
2. Restart and sweep. Every unit clears its datapath state in one cycle and
   sweeps its state memories again, which takes at most 4,100 cycles.

The soft reset does the following:

* Every descriptor held in the block is discarded, in the reorder buffer, the
  queues and the pipelines. The free pool is full again.
* Quarantines are released. The audit bits clear and the audit starts afresh
  from the counts at the end of the sweep.
* Each flow's next-ticket counter and mode are kept. Its now-serving ticket is
  set equal to its next ticket, so completions of tickets issued before the
  soft reset are rejected as late. The timed-out tickets that the block
  remembers are kept for their full lifetime, and a request for a remembered
  number waits as usual. No ordered ticket issued before the soft reset counts
  as outstanding afterwards, so a boundary in force waits for none of them.
* The ordered tickets that are outstanding at the soft reset are remembered,
  for every flow, so that an engine can still return them. A flow's tickets run
  from its now-serving ticket before the soft reset up to its next ticket, or
  up to its boundary when the flow has left the ordered mode and the boundary
  is in force. They are remembered until 17 ticks of ``TIMEOUT`` and then 17
  ticks of ``ENGINE_LIFETIME`` (each counted as under Timeout) have passed
  since the soft reset. That is at least ``TIMEOUT`` plus ``ENGINE_LIFETIME``
  and at most 17/16 of both when they are multiples of 16, so the hold covers
  the latest expiry of such a ticket and ``ENGINE_LIFETIME`` after it. A
  completion of a remembered ticket is late while the flow's mode and
  boundary make the ticket ordered, and a request that would be issued a
  remembered number waits (see Ticket requests). A further soft reset
  within that time starts the count again and keeps the tickets still
  remembered, together with those outstanding at the new soft reset. With
  ``ENGINE_LIFETIME`` = 0 nothing is remembered. These tickets do not take
  ranges of the hold table and do not refuse a mode write.
* Each port's sent and consumed counts and its credit limit are kept, so the
  egress's running count stays valid.
* Every configuration table, the drop counts of the queues and every event
  counter are kept, and the counters keep counting.

While the soft reset runs, ``o_tkt_ready`` and ``o_cpl_ready`` are low and no
sync request is made, except one that was already due in the cycle the write
was applied, which still leaves in the next cycle. Descriptors of picks
offered before the write can still leave during the drain step, and none
leaves from the restart until the sweep has ended. Credit returns on ``i_crd_*`` are applied as usual throughout. The
AXI4-Lite slave keeps working, and a table command issued during the soft
reset waits until the sweep has ended.

=================================== ============================================
Case                                Outcome
=================================== ============================================
A ticket request waiting inside the Kept, because it has been taken. It is
block (see Ticket requests)         issued after the sweep, once its number is
                                    no longer remembered, before any new
                                    request and with the ticket it would have
                                    got at once. ``o_tkt_ready`` stays low
                                    until the cycle before its response
A flush running                     Ends at the restart. ``FLUSH`` bit 31
                                    clears, ``IRQ_STATUS.FLUSH_DONE`` is not
                                    set, and ``FLUSH_COUNT`` keeps the entries
                                    freed so far
A flush asked during the soft reset Refused with SLVERR
A layout switch running             The write of ``CTRL`` is refused with
                                    SLVERR and has no effect. Write it again
                                    once the switch has ended
=================================== ============================================

The scheduler forgets every queue's backlog, so no queue is picked after the
restart until a new descriptor arrives for it. Blocks of flushed and
quarantined queues are released and every node held on a wheel is dropped
from it. When the sweep has ended, every shaper bucket that is on is full (at
its burst) and every DWRR deficit starts afresh. A shaped node can then send
its burst and its debt allowance on top of its rate again, as when its bucket
was turned on, and its accuracy window starts after it is next held back.
The priorities, quanta, modes, the queue-to-group map and the layout are kept
with the other tables.

Shaping
-------

Every queue, group and port has a committed and a peak token bucket. A bucket
has a rate in bytes per cycle and a burst in bytes. Its tokens grow by the
rate in every cycle up to the burst, and every frame that the node sends takes
its length from them. Tokens can go below zero. No bucket ever holds more
than its burst.

=========== ============================================================
Bucket      Use
=========== ============================================================
Peak        Limits the node's rate. A node whose peak bucket is too far in
            debt is parked on the calendar wheel until enough tokens have
            come back.
Committed   Sets the node's color. The node is green while its committed
            tokens are zero or more and red otherwise. A parent in shaped
            mode serves green children before red ones.
=========== ============================================================

You set a bucket through the ``QUEUE_SHAPE``, ``GROUP_SHAPE`` and
``PORT_SHAPE`` tables. Entry ``2n`` is node ``n``'s committed bucket and entry
``2n + 1`` its peak bucket. The rate is in bytes per cycle with 26 fraction
bits. For example 400 Gb/s at 450 MHz is 111.1 bytes per cycle, or
7,456,540,444, and 1 Gb/s is 0.2778 bytes per cycle, or 18,641,351. A rate of
0 turns the bucket off, which is the reset value of every bucket. A node with
its peak bucket off is never parked. A node with its committed bucket off is
red. The lowest rate that is not 0 is 18,641 (1 Mb/s at 450 MHz), and the
burst of a bucket that is on must be 9,216 bytes or more. Other writes are
refused.

When a bucket is turned on, its tokens start full (at the burst). A write to a
bucket that is already on keeps its tokens, clamped to the new burst, and
clamps its debt to the new debt allowance.

Charging
~~~~~~~~

The length of every sent frame is charged to the peak buckets of its queue, of
the group and of the port that the pick was made for. The committed bucket of
each of the three is charged only if that node was green at the pick. The
color at a pick is the one of the node's last applied charge, so a node's
committed debt is at most one frame for each of its picks in flight when it
turned red. A pick that finds its queue empty charges nothing.

Eligibility and the wheel
~~~~~~~~~~~~~~~~~~~~~~~~~

A node is pickable while its peak tokens, less 9,216 bytes for each of its
picks whose length is not yet known and 9,216 bytes for the candidate pick
itself, stay at or above minus its debt allowance. The allowance is the
larger of 9,216 bytes and what the node's peak rate earns in 8,192 cycles.
A slow node therefore goes at most one maximum frame into debt. A fast node
is held back by its picks in flight only once its debt comes within 9,216
bytes for each of them of its allowance, so it still reaches its rate. The
tokens used here are those last refilled when a charge of the node was
applied, so the test can err only on the safe side.

A node that is no longer pickable leaves its parent's lists. Once the charges
of its picks have been applied, it either rejoins its parent at once or, if it
is still not pickable, is parked on the wheel until the time at which it will
be. A parked node rejoins its parent when that time has come, and it is then
allowed at least one pick. A parked queue or group does not count as eligible
backlog for its parent, and a parked port is not offered.

The wheel has 1,024 fine slots of 64 cycles and 1,024 coarse slots of 65,536
cycles, so a node can wait up to about 67 million cycles. The longest wait
that the rates allow, one maximum frame at 1 Mb/s, is about 33 million
cycles. A node returns at or after its due time. When more nodes are due in a
slot than leave in its 64 cycles, the rest leave in the following cycles, in
the order in which they were parked, and none is lost.

A write to the shaper of a parked node takes it off the wheel, applies the new
setting and computes its due time again with the new rate. The node then
rejoins its parent at once or is parked again.

Accuracy
~~~~~~~~

For rates of 1 Gb/s and more, a node whose backlog never runs out and whose
parent and port can carry its rate sends bytes within 1% or one maximum frame
(9,216 bytes), whichever is larger, of its peak rate times the cycles, over
any window of 1,000,000 cycles that starts after the node was first held back
by its shaper (no longer pickable). Before that, a node can send its burst and
its debt allowance on top of its rate. In shaped mode a child's committed rate is met as long as the committed
rates of its parent's children add up to no more than what the parent can
send.
