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
soon as their handshake completes, in either order or together. The cycle after
both are held, the write is applied and ``o_axil_bvalid`` rises at the next
edge. ``o_axil_awready`` and ``o_axil_wready`` stay low while their holding
register is full or a write reply waits, so only one write is in progress.

A read is decoded from ``i_axil_araddr`` in the cycle it is accepted and the
value is captured at that edge. ``o_axil_arready`` is low while a read reply
waits. Because the capture uses the register values before the edge, a read
accepted in the cycle in which a write to the same register is applied returns
the old value.

The three ready outputs are gated by ``i_rst_n``. This keeps the slave from
accepting anything during reset and lets it answer in the first cycle after
reset ends.

=============== ===================================== =================
Path            Work                                  Latency
=============== ===================================== =================
Write           Hold AW and W, then decode, check     Reply 2 cycles
                access, merge byte lanes, apply       after both are in
Read            Decode and capture                    Reply 1 cycle
                                                      after acceptance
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
The new value is ``(status & ~clear) | event``, so an event in the cycle of the
clearing write keeps the bit set. ``INIT_DONE`` is the rising edge of
``i_init_done`` seen through a register that resets to 0, so it is also set
when the sweep is already over in the first cycle after reset. ``o_irq`` is
the OR of status AND enable, taken from flip-flops.

Timeout and late logs
---------------------

Each log is a 16-entry ``stm_fifo`` of 24 bits (flow and ticket), pushed by
the report pulses of ordered release (``i_timeout_valid``, ``i_late_valid``).
A read accepted at ``TIMEOUT_LOG`` or ``LATE_LOG`` captures the oldest entry
with bit 31 set and pops it in the same edge, or captures 0 when the log is
empty. A report that finds the log full is pushed only if a read pops the log
in the same cycle. Otherwise it is counted in the log's ``_LOST`` register,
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
``one_read_outstanding``      No new read is taken while a read reply waits.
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
