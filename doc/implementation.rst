Implementation
==============

Stettler-TM is synthesized at full size for the ASAP7 PDK at one clock of
2,222 ps (450 MHz). The logic maps onto the RVT standard cells at the slow
corner (SS). Every RAM over 4,096 bits maps through ``stm_ram_banked`` onto
banks of the PDK's single-port fakeram macros, whose Liberty models are read at
the same time. The smaller RAMs, FIFOs and tables are built from registers.
The synthesis tool and its version are named in ``tools/README.rst``.

Running synthesis
-----------------

You run synthesis and timing with ``make synth``. The target synthesizes
``stm_top`` from ``rtl/asap7.f`` and ``rtl/stm_top.f`` with the define
``STM_RAM_MACROS``, which selects the macro mapping of the RAM wrapper. It
writes the netlist and the reports into ``build/synth``, and then prints a
table with one row per unit and the worst paths of each unit. The run takes six
to eight minutes and 3 GB of memory on eight threads. To synthesize other file
lists with the same constraints, set ``SYNTH_LISTS`` (for example
``make synth SYNTH_LISTS="rtl/asap7.f my.f"``).

The target fails if synthesis stops, if a report is missing, or if the summary
finds a line that it cannot read. A unit that misses the clock does not fail
the target, because the timing at this stage is an estimate before placement.

=================== ======================================================
File                Contents
=================== ======================================================
``stm_top.v``       Netlist
``summary.txt``     The table and worst paths that ``make synth`` prints
``results.rpt``     Cells, registers, area, worst and total negative slack
``units.rpt``       Cells, registers and macros of each unit
``timing.rpt``      The 50 worst paths of the design
``timing_<u>.rpt``  The five worst paths that end in unit ``<u>``
``endpoints.rpt``   One line for each endpoint, worst first
``estimate.rpt``    The worst paths after an estimate of the layout
``cells.rpt``       Cell usage of the flattened design
=================== ======================================================

Constraints
-----------

The constraints are in ``syn/stm_top.sdc`` and contain no timing exception.

================== ===================== ===============================================
Constraint         Value                 Reason
================== ===================== ===============================================
Clock ``i_clk``    2,222 ps, 50 ps of    The target clock of 450 MHz
                   uncertainty
Input delay, max   889 ps (40%)          The block on the far side registers its port,
                                         and its logic and wiring take 40% of the period
Reset input delay  444 ps (20%)          The reset synchronizer of the system drives
                                         the reset from a register with no logic after
                                         it. The rest of the period is left for the
                                         reset's buffer tree in this block
Output delay, max  889 ps (40%)          As for the inputs
Input delay, min   20 ps                 Clock-to-output of a register with no logic
Output delay, min  20 ps                 As for the inputs
Drive              ``BUFx4_ASAP7_75t_R`` A buffer of medium strength at every input
Load               2 fF                  A few gate inputs and a short wire
================== ===================== ===============================================

The synchronous reset ``i_rst_n`` is timed as a data input, because it is
sampled by the registers like any other data. It reaches every register
through a buffer tree, and it gates the AXI4-Lite readies on their way to the
output ports, because the readies must be low in every reset cycle and high in
the first cycle after reset. That path from port to port cannot be cut in the
RTL. Its far side is therefore given half of the usual input delay, which you
must keep when you connect the block: ``i_rst_n`` must come straight from a
register.

Note that a path from an input port to an output port has 444 ps left for the
logic of this block. Such paths must be avoided in the RTL.

Results
-------

The figures below were measured with ``make synth`` at the revision that
applies the buffer manager's shared-occupancy changes one cycle late, registers
the RAM wrapper's drain candidates and gives the reset its own input delay. The
scheduler was synthesized as it was before its queue RAMs were read at an
address that does not wait for the pick decision, and ordered release at its
revision before the refusal of mode writes (see the note after the tables).
Slack is the worst setup slack of the paths that end in the unit, with
estimated wires and an ideal clock before any repair. The failing column counts
the endpoints with negative slack. The registers column counts flip-flops and
leaves out the macros.

========== ============ ========= ========= ========== ========
Unit       Slack (ps)   Failing   Cells     Registers  Macros
========== ============ ========= ========= ========== ========
u_order    -600.1       13,423    358,432   62,741     18
u_bufmgr   42.7         0         54,593    8,290      214
u_sched    -426.7       2,007     240,022   47,236     148
u_pacer    202.5        0         11,754    1,914      0
u_regs     -23.8        1         5,288     1,303      0
Total      -600.1       15,432    673,154   121,484    380
========== ============ ========= ========= ========== ========

The design misses the clock. Each failing path below is to be fixed in the RTL
and not by a timing exception or a slower clock.

============ ================================ ==============================================
Unit         Worst path                       Where it lies in the RTL
============ ================================ ==============================================
u_order      ``u_rob.release_entry_r`` to     The registered release entry reads its link
             ``u_rob.ready_count_r`` and      out of 1,024 entries in ``stm_order_rob``.
             ``u_rob.ready_next_r``           The successor then sets the list counts and
                                              is the write address of ``ready_next_r``, a
                                              second 1,024-entry decode in the same cycle
u_sched      ``u_queue_lists.link_wr_data_r`` The queue list's link write sets the write
             to the write buffer of           address and data of the refund pick's RAM in
             ``u_refund_pick.u_ram``          the same cycle. The wrapper's buffer entries,
                                              its drain candidates (-366.6 ps) and its
                                              macro enables (-295.4 ps) all take them
u_sched      ``u_port_lists.pick_d1_r`` to    The port list's registered pick sets the
             ``port_busy_r`` (-392.9 ps)      busy flags of the ports in the same cycle
u_order      ``i_tkt_flow`` to                The ticket request decides the ready in the
             ``o_tkt_ready`` (-94.6 ps)       cycle in which it arrives, so a path runs
                                              from port to port
u_regs       ``ar_addr_r`` to                 The RTL of the register unit is unchanged,
             ``late_log_lost_r``              and the path passed by 31.7 ps in the run
                                              before. Synthesis varies by this much while
                                              other units miss the clock by far
============ ================================ ==============================================

The buffer manager meets the clock. Its path from ``m_deq_r`` to ``shared_r``
(-172.3 ps in the run before) now has 67.8 ps to spare, and the dequeue's
shared element reaches its register with 411.1 ps. The write buffer of
``u_order.u_rob.u_desc_ram`` no longer fails. Its macro address pins have
304.8 ps to spare (-155.6 ps before), and its drain candidates 42.2 ps or more.

Every failing path can be cut by one more register stage:

* In the scheduler, register the list state and the chosen group before the
  port list's push, and write the link RAM one cycle later from a registered
  write, with a bypass for a read of the same address. Register the queue list
  address before the RAM read in the same way, and register the refund pick's
  write before it enters the RAM wrapper.
* In the reorder buffer, keep the link of the ready head and of the skip head
  in registers that are loaded when a head changes, so that the release reads
  no link array. The write of ``ready_next_r`` then starts from a register.
* Register the ticket request at the port before any RAM access. Drive
  ``o_tkt_ready`` from a register, and let the hold table compare a registered
  request, with ``covers_next`` and ``covers_after`` computed one cycle ahead.

Synthesis also estimates the layout, with the buffers that placement will add
on nets of high fan-out and the clock tree. By that estimate the design misses
the clock by 206.6 ps. The worst paths of the estimate are listed below. The
estimate is not a sign-off figure, and the slacks in the table above are the
ones to close.

================================== ============ ========================================
Path of the layout estimate        Slack (ps)   Where it lies in the RTL
================================== ============ ========================================
``u_order.i1_flow_r`` to           -206.6       ``o_hold`` of ``stm_order_hold``
``o_tkt_ready``                                 compares the request's flow and the
                                                next ticket plus one with the held
                                                ranges, and ``o_tkt_ready`` takes it
``u_sched.stage4_queue_r`` to      71.1         The refund pick's write queue search
``u_refund_pick.rd_hit_data_r``
``u_order.i2_entry_r`` to the      77.2         The write merge of the issue RAM's
write buffer of ``u_issue_wbuf``                write queue
``i_rst_n`` to ``o_axil_wready``   123.7        The reset gates the ready on its way to
                                                the port, behind the reset's buffer
                                                tree (-36.6 ps with the reset timed
                                                like the other inputs)
================================== ============ ========================================

With the present ordered-release RTL, which refuses mode writes while a
boundary or a hold of the flow lasts, the path from ``i2_entry_r`` to the write
buffer of ``u_issue_wbuf`` misses the clock by 8,451 ps. The clock is then out
of reach, and synthesis no longer works on the other paths, so every unit
misses by far more than in the table above (the register unit by 58.4 ps and
the buffer manager by 1,939.7 ps). That path must be shortened before the
figures of the other units can be compared.

Also note that the reorder buffer's tag arrays ``flow_r`` and ``ticket_r``
(1,024 entries each) are registers that are compared in full every cycle and
read at run-time indexes. Synthesis traces close to half of the gates of the
design to reads of these two arrays.

Not run
-------

Place and route, equivalence of the netlist with the RTL and a simulation of
the netlist were not run. Synthesis times setup at the slow corner only, so
hold and the fast corner were not timed. The slack figures above are estimates
before placement, clock tree and repair.
