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
table with one row per unit, the worst paths of each unit and every path from
an input port to an output port. The units are the top-level instances named
in ``SYNTH_UNITS`` of ``syn/synth.mk``, and the row ``other`` counts the cells
outside them, so a unit missing from the list shows there. The run takes six
to eight minutes and 3 GB of memory on eight threads. To synthesize other file
lists with the same constraints, set ``SYNTH_LISTS`` (for example
``make synth SYNTH_LISTS="rtl/asap7.f my.f"``).

You can synthesize one unit alone in under a minute, for example the buffer
manager::

   make synth TOP=stm_bufmgr SYNTH_DIR=build/synth_bufmgr \
     SYNTH_LISTS="rtl/asap7.f rtl/common.f rtl/bufmgr.f" \
     SYNTH_UNITS="u_input u_meet u_store"

The port budgets then apply at the unit's own ports, so its figures differ from
those of the full run, and only the full run counts.

The target fails if synthesis stops, if a report is missing or empty, if the
port report lacks the section of an input port, or if the summary finds a line
that it cannot read. A unit that misses the clock does not fail the target,
because the timing at this stage is an estimate before placement.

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
``port_pairs.rpt``  One section for each input port, with a line for each
                    output port that a path reaches from it
``port_paths.rpt``  The worst path from an input port to each output port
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

The figures below were measured with ``make synth`` on this release. Slack is
the worst setup slack of the paths that end in the unit, with estimated wires
and an ideal clock before any repair. The failing column counts the endpoints
with negative slack. The registers column counts flip-flops and leaves out the
macros.

========== ============ ========= ========= ========== ========
Unit       Slack (ps)   Failing   Cells     Registers  Macros
========== ============ ========= ========= ========== ========
u_order    -293.8       396       374,998   62,932     112
u_bufmgr   -66.2        85        71,703    8,564      528
u_sched    -110.8       496       238,504   47,589     416
u_pacer    182.6        0         11,737    1,963      0
u_regs     267.8        0         5,204     1,303      0
Total      -293.8       977       703,444   122,351    1,056
========== ============ ========= ========= ========== ========

The design misses the clock in three units. The paths of ``u_order`` and
``u_sched`` have had two rounds of RTL changes each. The path of ``u_bufmgr``
came with the banked RAMs of 16 banks, whose write buffers take the admission's
write enable.

============ ================================ ===========================================
Unit         Worst path                       Where it lies in the RTL
============ ================================ ===========================================
u_order      ``u_rob.successor_r`` to         The next release's successor is looked up
             ``u_rob.successor_r``            among 1,024 links in the same cycle
             (-293.8 ps)                      (``stm_order_rob``)
u_bufmgr     ``m_enq_r`` to the write buffer  The admission decides the write enable of
             of ``u_first_d`` (-66.2 ps)      the queue memories at M, and the enable
                                              loads the write buffer of the banked RAM
                                              (``stm_bufmgr_meet``, ``stm_ram_banked``)
u_sched      ``u_port_lists.look_list_r`` to  The port list's one-cycle pick loop
             ``u_port_lists.pick_d1_r``       (``stm_sched_list``)
             (-110.8 ps)
============ ================================ ===========================================

Synthesis also estimates the layout, with the buffers that placement will add
on nets of high fan-out and the clock tree. By that estimate every path from
register to register meets the clock, the worst with 59.4 ps to spare
(``u_rob.c2_entry_r`` to ``u_rob.successor_r``). One path fails: from
``i_tkt_flow`` to ``o_tkt_ready`` (-61.2 ps), because the ticket ready depends
on the request's flow through the hold of timed-out ticket numbers. The
estimate is not a sign-off figure, and the slacks in the table are the ones to
close.

The reorder buffer's tag arrays ``flow_r`` and ``ticket_r`` (1,024 entries
each) are registers that are compared in full every cycle and read at run-time
indexes. They account for a large share of the cells of ``u_order``.

Synthesis results move by tens of picoseconds between runs of nearly the same
RTL, and far more while any path misses by nanoseconds, because synthesis then
stops working on the other paths.

Not run
-------

Place and route, equivalence of the netlist with the RTL and a simulation of
the netlist were not run. Synthesis times setup at the slow corner only, so
hold and the fast corner were not timed. The slack figures above are estimates
before placement, clock tree and repair.
