Registers and interrupts
========================

``stm_regs`` is the AXI4-Lite slave of the block. It holds the direct
registers, reads the counters of the other units, collects their events into
the interrupt, drives the global settings (``o_gcfg``) and runs the table
window on the config bus. It is built from three files:

====================== ==========================================================
File                   Contents
====================== ==========================================================
``stm_regs_pkg``       Register offsets, reset values, field positions and
                       interrupt bits
``stm_regs``           AXI4-Lite channels, address decode, register file, read
                       multiplexer, interrupt
``stm_regs_table``     Table command sequencer and the config bus request
====================== ==========================================================

Write and read paths
--------------------

The write address and write data are each taken into a holding register as
soon as their handshake completes, in either order or together. In the cycle
after both are held, the write is checked against the access rules and
``o_axil_bvalid`` rises at the next edge. The register file takes the write one
cycle later, from the address and data that are still held because no new write
is accepted while the reply waits. ``o_axil_awready`` and ``o_axil_wready`` stay
low while their holding register is full or a write reply waits, so only one
write is in progress.

A read address is registered when it is accepted. The next cycle decodes the
registered address, captures the value, pops a log that is read, and raises
``o_axil_rvalid`` at its end. ``o_axil_arready`` is low from acceptance until
the reply is taken. Because the register file takes a write one cycle after its
check, a read accepted in the cycle in which the write is applied still
captures the old value. A read accepted one cycle later, with the write reply,
captures the new value.

The three readies are flip-flops that reset high and are set from the next
state of their channel. Each one is still gated by ``i_rst_n`` on its way to
the port, because a registered ready cannot be low in every reset cycle and
also high in the first cycle after reset. This gate is the only logic on the
path from ``i_rst_n`` to the readies.

=============== ===================================== =================
Path            Work                                  Latency
=============== ===================================== =================
Write           Hold AW and W, check access, reply,   Reply 2 cycles
                then merge byte lanes and update      after both are in
Read            Register the address, then decode     Reply 2 cycles
                and capture                           after acceptance
Table command   Wait for the sweep, send the request, ``BUSY`` for at
                wait for ``ack``                      least 3 cycles
=============== ===================================== =================

Access rules
------------

Every offset is classified as read-write, write-one-to-clear, write-only,
read-only or unmapped. A write to a read-only or unmapped offset, a write of
``TBL_CMD`` with both command bits, and a write of ``TBL_CMD``, ``TBL_ID``,
``TBL_INDEX``, ``TBL_DATA0`` or ``TBL_DATA1`` while a command is busy get
SLVERR and change nothing. A read of an unmapped offset gets SLVERR and data 0.
``TBL_CMD`` and ``CTRL`` read 0 with OKAY.

Byte strobes select the lanes that a write changes. For ``IRQ_STATUS`` a lane
without its strobe clears nothing. For ``TBL_CMD`` a command starts only if
lane 0 is written.

Interrupt
---------

Each ``IRQ_STATUS`` bit is set by its event pulse and cleared by a write of 1.
The event pulses pass through one register (``irq_event_r``) first, because the
register file takes a write one cycle after it is applied. The new value is
``(status & ~clear) | event_r``, so an event in the cycle in which the clearing
write is applied meets the clear and keeps the bit set. ``INIT_DONE`` is the
rising edge of ``i_init_done`` seen through a register that resets to 0, so it
is also set when the sweep is already over in the first cycle after reset. ``o_irq`` is
the OR of status AND enable, taken from flip-flops.

Timeout and late logs
---------------------

Each log is a 16-entry ``stm_fifo`` of 24 bits (flow and ticket), pushed by
the report pulses of ordered release (``i_timeout_valid``, ``i_late_valid``).
A read of ``TIMEOUT_LOG`` or ``LATE_LOG`` captures the oldest entry with bit 31
set and pops it at the same edge, one cycle after the read is accepted, or
captures 0 when the log is empty. A report that finds the log full is pushed
only if a read pops the log in the same cycle. Otherwise it is counted in the log's ``_LOST`` register,
which wraps at 32 bits. ``i_timeout_valid`` also sets ``IRQ_STATUS.TIMEOUT``.

Table window
------------

A write of ``TBL_CMD`` with the read or the write bit starts a command, clears
``ERROR`` and sets ``BUSY``. The window registers cannot change while busy, so
the sequencer reads them directly.

============= ===========================================================
State         Action
============= ===========================================================
``IDLE``      Wait for a command.
``WAIT_INIT`` Wait for ``i_init_done``. Then end with ``ERROR`` if the
              table id is unknown, the index is beyond the table's size
              from the parameters, or a write targets ``QUEUE_STAT``.
              Otherwise send the one-cycle request.
``WAIT_ACK``  End at ``ack``, with ``ERROR`` from the response. A
              successful read loads ``TBL_DATA0`` and ``TBL_DATA1``.
              Without ``ack`` within ``CFG_ACK_TIMEOUT`` (64) cycles after
              the request, end with ``ERROR``.
============= ===========================================================

Note that an owner that answers after the timeout would be taken as the answer
to a later command. The assertion ``quiet_bus_when_idle`` catches such an
answer in simulation.

Assertions
----------

============================= ==============================================================
Assertion                     Checks
============================= ==============================================================
``awvalid_held``              The master holds AWVALID and the address until AWREADY.
``wvalid_held``               The master holds WVALID, data and strobes until WREADY.
``arvalid_held``              The master holds ARVALID and the address until ARREADY.
``bvalid_held``               The reply is held stable until BREADY.
``rvalid_held``               Read data and response are held stable until RREADY.
``one_write_outstanding``     No new write address is taken while a write is in progress.
``one_read_outstanding``      No new read is taken while a read is decoded or its reply waits.
``ready_state``               Each ready flip-flop equals the state of its channel.
``update_holds_write``        The register file update finds the write's address and data still
                              held.
``reply_after_apply``         Every applied write gets a reply in the next cycle.
``slverr_reads_zero``         A read with SLVERR returns 0.
``free_count_within_pool``    ``FREE_COUNT`` never exceeds ``DESCRIPTORS``.
``request_only_when_waiting`` A config request is sent only at the start of ``WAIT_ACK``.
``request_needs_init``        No config request is sent before the sweep has ended.
``start_only_when_idle``      A command starts only when the sequencer is idle.
``quiet_bus_when_idle``       No response arrives while no request is outstanding.
``log_count_bounds``          Neither log holds more than 16 entries.
``timeout_log_lost``          A timeout report is dropped only when the log is full and not
                              read in that cycle.
============================= ==============================================================

Soft reset
----------

A write of 1 to ``CTRL.SOFT_RESET`` moves the soft reset sequencer from idle
to drain. The datapath's ready (``o_datapath_ready``) is low from then on. The
drain ends when no table command waits for its answer on the config bus and
the order unit, the buffer manager and the pacer report quiet. Then ``o_restart`` is high for one
cycle, and the sequencer waits until every unit has ended its sweep. A write
while a layout switch runs is refused with SLVERR, and so is a flush asked
during the soft reset.
