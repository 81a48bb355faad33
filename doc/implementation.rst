Implementation
==============

Stettler-TM is synthesized at full size for the ASAP7 PDK at one clock of
2,222 ps (450 MHz). The logic maps onto the RVT standard cells at the slow
corner (SS). Every RAM over 4,096 bits maps onto banks of the PDK's
single-port fakeram macros, whose Liberty models are read at the same time.
Most go through ``stm_ram_banked``, which queues a write whose bank is being
read. The issue, mode and now-serving RAMs of the ordered release must take a
read and a write in every cycle for any two flows, so they go through
``stm_ram_twin``, which holds two copies of the banks and a live-value table
of one flip-flop per word, and never refuses a write. The group level's list
state banks in the scheduler are twin RAMs as well, because a group can be
activated in nearly every cycle. The smaller RAMs, FIFOs and tables are built from registers.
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
to eight minutes and 5 GB of memory on eight threads, and about 25 minutes on
four threads of a busy machine (``SYNTH_THREADS`` sets the thread count). To
synthesize other file lists with the same constraints, set ``SYNTH_LISTS``
(for example ``make synth SYNTH_LISTS="rtl/asap7.f my.f"``).

You can synthesize one unit alone in a minute or two, for example the buffer
manager::

   make synth TOP=stm_bufmgr SYNTH_DIR=build/synth_bufmgr \
     SYNTH_LISTS="rtl/asap7.f rtl/common.f rtl/bufmgr.f" \
     SYNTH_UNITS="u_input u_meet u_store"

The port budgets then apply at the unit's own ports, so its figures differ from
those of the full run, and only the full run counts. The ordered release unit
has a target of its own, ``make synth-order``. It reads ``rtl/asap7.f``,
``rtl/common.f`` and ``rtl/order.f`` with the same define and constraints,
writes into ``build/synth_order`` and reports ``u_rob`` and ``u_hold``. It
takes about three minutes.

The targets fail if synthesis stops, if a report is missing or empty, if the
list of port-to-port paths does not end with its closing count, or if the
summary finds a line that it cannot read. They also fail when any setup slack
is negative, in a unit or outside the units, after printing the whole summary.
The timing at this stage is taken with ideal clocks and wires estimated from
fan-out, and ``make pnr`` times the layouts.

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
``port_paths.rpt``  One line for each pair of an input port and an output
                    port with a path between them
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
Output delay, min  -30 ps                A register right at the port captures
                                         the output. Its hold check needs the
                                         shortest wire delay (taken as zero)
                                         less its hold time, at most 28.6 ps
                                         in the PDK's smallest flip-flop at
                                         slews up to 40 ps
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

Note that a path from an input port to an output port has 394 ps left for the
logic of this block, after both port delays and the 50 ps of clock
uncertainty. Such paths must be avoided in the RTL.

Results
-------

The last ``make synth`` of this release ran on commit 8c71071. It still
misses the clock, so synthesis reports the clock out of reach and aims at what
it can reach, and every unit misses:

========== ============ ========= =========== ========== ========
Unit       Slack (ps)   Failing   Cells       Registers  Macros
========== ============ ========= =========== ========== ========
u_order    -663.4       1,654     491,962     79,514     208
u_bufmgr   -324.7       716       91,397      11,039     544
u_errmon   -373.4       1,649     93,260      16,364     128
u_sched    -826.5       45,897    1,483,541   244,955    2,844
u_pacer    -551.1       349       17,940      3,063      0
u_regs     -143.9       3         5,811       1,336      0
Other                             29,712      0          0
Total      -826.5       50,268    2,213,623   356,271    3,724
========== ============ ========= =========== ========== ========

The layout estimate's worst path is -630.2 ps, from the group level's decision
into the value that it writes back to its node state.

============ ================================== ==========================================
Unit         Worst path                         Where it lies in the RTL
============ ================================== ==========================================
u_sched      ``mark_bank_r`` of a twin list     The group level's twin list state RAM
             state RAM to its macro addresses   chooses each macro's row between the
             (-826.5 ps)                        staged write and the read
u_order      ``u_issue_wbuf.hot_moved_r`` to    The hot issue record into the count of the
             the write queue's count            issue write queue
             (-663.4 ps)
u_pacer      ``u_regs.w_data_r`` to             A register write into the pacer's
             ``balance_r`` (-551.1 ps)          balances
u_errmon     ``u_watchdog.now_r`` to the        The watchdog's time stamp addresses its
             address of a map RAM macro         RAMs
             (-373.4 ps)
u_bufmgr     ``m_enq_r`` to the ready flag of   The admission into the link scrubber's
             the scrubber's map (-324.7 ps)     written map
u_regs       ``ar_addr_r`` to                   A read address into the timeout log's
             ``timeout_log_lost_r``             count of lost entries
             (-143.9 ps)
============ ================================== ==========================================

The run on commit 321da62, after the timing changes of the shapers described
below and before the class choice's second list, the activation FIFO holds and
the twin RAMs, missed by 1,138.4 ps:

========== ============ ========= =========== ========== ========
Unit       Slack (ps)   Failing   Cells       Registers  Macros
========== ============ ========= =========== ========== ========
u_order    -646.9       1,140     414,774     66,938     112
u_bufmgr   -576.5       901       89,611      10,793     544
u_errmon   -1,138.4     1,772     65,055      11,775     96
u_sched    -835.4       43,717    1,388,409   230,841    2,636
u_pacer    -682.9       553       16,930      2,935      0
u_regs     -3.5         1         5,754       1,336      0
Other                             25,829      0          0
Total      -1,138.4     48,084    2,006,362   324,618    3,388
========== ============ ========= =========== ========== ========

Its worst paths were the watchdog's time stamp into the address of a stamp RAM
(-1,138.4 ps), stage 1 of the queue level's hold unit into ``pending_r`` of
the queue level (-835.4 ps), the queue level's list state into the group
level's release FIFO (-829.1 ps), a register write into the pacer's reserved
counts (-682.9 ps), the release step's skip into the ready list's count
(-646.9 ps) and the admission into the link scrubber's written map
(-576.5 ps). In that run the failing endpoints of ``u_sched`` were led by
paths that start in the queue level's hold unit (17,732 endpoints), the queue level's lists (5,516), the
group level (4,315), the queue level (3,913) and the group level's hold unit
(3,234). The paths that end in the three shapers fail at 2,209 endpoints, the
worst by -781.6 ps (stage 8 of the queue level's shaper, the cap compare of
the refill), then the table engine's evaluation debt (-730.3 ps) and the due
multiplier's operand of stage 4 (-687.7 ps). Paths that end in the hold units
and their wheels fail at 18,836 endpoints.

The run before the table engine's sums were split (commit a90fa4b) missed by
1,025.8 ps, with 57,603 failing endpoints and the worst path in the table
engine of the port level's shaper (the refill, -1,025.8 ps, and -861.9 ps in
the layout estimate for its elapsed time). The run before any of the shaper's
timing changes missed by 1,192.9 ps, with 65,855 failing endpoints:

========== ============ ========= =========== ========== ========
Unit       Slack (ps)   Failing   Cells       Registers  Macros
========== ============ ========= =========== ========== ========
u_order    -805.4       4,420     420,300     66,938     112
u_bufmgr   -972.3       1,171     91,154      10,793     544
u_errmon   -1,115.1     1,519     62,986      11,775     96
u_sched    -1,192.9     58,647    1,333,081   223,487    2,636
u_pacer    -368.2       95        16,384      2,935      0
u_regs     -119.0       3         8,075       1,336      0
Other                             22,706      0          0
Total      -1,192.9     65,855    1,954,686   317,264    3,388
========== ============ ========= =========== ========== ========

Its worst path ran through the due-time multiplier of the group level's
shaper (``u_pipe.u_due_spent``), and the worst paths of its layout estimate
(-917.3 ps) from the read of a shaper's state RAM into its pipeline. In the
full design, synthesis builds every adder as a plain ripple-carry chain once
the clock is out of reach, so a 48-bit subtraction that met the clock when the
shaper was synthesized alone took 2.6 ns there. The figures of the units that
no change touched moved by up to 400 ps between these runs for the same
reason.

In every table of this chapter the units are those named in
``syn/synth.mk``, and the shapers, hold units and wheels are part of
``u_sched``. Slack is the worst setup slack of the paths that end in the unit,
with estimated wires and an ideal clock before any repair. The failing column
counts the endpoints with negative slack. The registers column counts
flip-flops and leaves out the macros.

The table and the paths that follow come from the run before the queue and
group holds and the soft reset were merged.

========== ============ ========= =========== ========== ========
Unit       Slack (ps)   Failing   Cells       Registers  Macros
========== ============ ========= =========== ========== ========
u_order    -147.5       133       428,330     66,902     112
u_bufmgr   +103.9       0         87,268      10,137     528
u_errmon   +37.6        0         61,103      11,335     96
u_sched    -658.8       2,806     817,635     145,300    2,012
u_pacer    +206.5       0         17,076      2,935      0
u_regs     +86.6        0         7,840       1,333      0
Other                             5,730       0          0
Total      -658.8       2,939     1,424,982   237,942    2,748
========== ============ ========= =========== ========== ========

The failing endpoints of ``u_sched`` lie in its queue level (1,255), its group
level (1,098) and the shapers of the queue, group and port levels (258, 99 and
89). The design misses the clock in two units. The worst paths are these:

============ ================================ ===========================================
Unit         Worst paths                      Where they lie in the RTL
============ ================================ ===========================================
u_sched      ``u_groups.u_lists.act_d1_r``    The list state, forwarded from the last
             to the read hit register of      cycle's activation, names the head node,
             ``u_groups.u_qcfg``              which addresses the node RAMs in the same
             (-658.8 ps)                      cycle. The address then passes the write
                                              queue search of the RAM wrapper
                                              (``stm_sched_level``)
u_order      The input ``i_cpl_flow`` to the  The completion's flow addresses the RAMs
             addresses of the now-serving     in C0 straight from the port, with the
             and mode RAMs (-147.5 ps,        port budget of 889 ps
             129 endpoints)
u_order      ``u_issue_ram`` read to the      The I1 decision after the issue RAM read
             issue write queue and the wait   (``stm_order``)
             buffer count (-21.4 ps, 4
             endpoints)
============ ================================ ===========================================

The scheduler path can only be closed in the level's pipeline. The head node
of the looked-up list must reach the node RAMs from a register, for example by
keeping each list's next head in a register written with the list state, or by
reading the node RAMs one stage later with a bypass for a list picked in two
consecutive cycles.

The run before the last changes to ``stm_order`` and ``stm_bufmgr_meet`` gave
-607.3 ps (``u_sched``), -89.7 ps (``u_order``, ``i1_flow_r`` to the wait
buffer), -54.2 ps (``u_bufmgr``, ``m_enq_r`` to ``u_meet.queued_r``) and
-43.3 ps (``u_errmon``). The changes in the three paths named in the earlier
release are shown below.

=========================================== ============ ============ ============
Path                                        Earlier (ps) Middle (ps)  Last (ps)
=========================================== ============ ============ ============
Group decision to the queue lists' RAM      -720.3       met          met
write data
I1 decision to ``u_hold.next_r``            -271.9       met          met
I1 decision to the wait buffer              n/a          -89.7        met
``m_enq_r`` to ``u_meet.queued_r``          -64.9        -54.2        met
=========================================== ============ ============ ============

Synthesis also estimates the layout, with the buffers that placement will add
on nets of high fan-out and the clock tree. By that estimate four paths fail,
all in ``u_sched``: from ``u_queues.act_stage_r`` to the read address of the
queue lists' RAM banks, the worst by 10.6 ps. Most of the negative slack in the table lies in nets of high fan-out
that synthesis leaves unbuffered. The estimate is not a sign-off figure, and
the slacks in the table are the ones to close.

The summary lists five paths from an input port to an output port. Each is the
gate of a ready by the reset, which must act in the same cycle:

==================== ==================== ============
Input                Output               Slack (ps)
==================== ==================== ============
``i_rst_n``          ``o_tkt_ready``      +479.4
``i_rst_n``          ``o_axil_awready``   +512.9
``i_rst_n``          ``o_cpl_ready``      +520.0
``i_rst_n``          ``o_axil_wready``    +587.7
``i_rst_n``          ``o_axil_arready``   +591.4
==================== ==================== ============

Between runs of the whole design with nearly the same RTL, the slack of one
unit moved by up to 170 ps during this work, and far more while another path
misses by hundreds of picoseconds, because synthesis then spreads its effort
over the whole design. A margin of tens of picoseconds is therefore not a safe
one. Before the scheduler's group and port levels, the shapers and the error
monitor were added, the same RTL of the buffer manager and the RAM wrapper met
the clock with 72.4 ps to spare.

Buffer manager and RAM wrapper
------------------------------

The buffer manager's worst path used to run from the admission's write enable
(``m_enq_r``) through the bank selection of the banked RAM into the write
buffer of ``u_first_d``. These changes removed it and the paths like it:

* Every write of ``stm_ram_banked`` waits one cycle in a stage register, which
  also holds the bank of its address. A write enable now ends at that register,
  and ``o_wr_ready`` is a register of its own. Reads search the stage as well
  as the write buffer, so a read still returns the newest word.
* The write buffer's next state and drain candidates are worked out from
  registers for both outcomes of the read's bank compare (the first candidate
  blocked or not, and the read on the stage's bank or not). The read address
  only selects among them.
* A direct write never goes to the bank of either drain candidate, and takes
  an entry of the write buffer instead. Each macro's write data and write row
  then come from registers alone, and the read address only enables the
  macros and selects the read row. Before this change the read bank selected
  the write data of every macro, which was the worst path of ``u_sched``.
* The free count of the buffer manager adds its pushes to precomputed sums,
  and the late pop only selects one of them (``stm_bufmgr_free``).
* The queued count (``stm_bufmgr_meet``) is kept without the accept of the
  last cycle, which is held in a register and added back at the output. The
  admission's decision then ends at that one register. Selecting between two precomputed
  sums by the accept was not enough, because the accept itself is ready only
  about 300 ps before the edge.

Note also that the queue's group, read from the queue configuration RAM,
addresses the group RAMs in the same cycle (stage B of ``stm_bufmgr``). That
path meets the clock in the full run, but it is the worst one when the buffer
manager is synthesized alone.

Shapers, hold units and wheels
------------------------------

Synthesis builds every adder as a ripple-carry chain of about 55 ps per bit at
the slow corner, and it flattened a carry-select adder written in the RTL back
into one chain. Only a register reliably ends a carry chain. The shaper was
changed as follows (``doc/arch/shaper.rst`` gives the stages):

* The state and settings words are registered as read, before any arithmetic,
  and the settings bypass of a commit is applied on the way into that
  register. The landing therefore comes 10 cycles after the charge
  (``SHAPER_LATENCY``), and a charge's pending bytes cover the 8 charges of
  its node read before it.
* The live flag of the charged node is looked up as the charge arrives, with
  the state write of the same cycle forwarded, so the enables of the state
  macros come from a register.
* The node compares of the pending-bytes sum are made a cycle ahead, and the
  sum is a tree of nine lengths alone in its stage.
* Token and time sums are added in two parts, the high part for both values of
  the low part's carry, and joined by a multiplexer in the next stage. The
  terms that depend on the choice between the state and the settings base are
  formed for both and chosen in the next stage, because the choice itself
  fans out to several hundred multiplexers.
* The multipliers form partial products of 8 by 8 bits, reduce them with full
  adders to two words, add those in three segments and resolve the segments'
  carries in the next stage. Their latency is unchanged.
* The restart sweep reads settings copy B from a registered address.
* The table engine loads its refill terms and the evaluation's level and debt
  in every cycle, so the step decode is not in their adders. Its base terms
  and refills are added in two parts over two cycles, so its state read moved
  from 23 to 21 cycles after the start of a write and ``COMMIT_STEP`` from 11
  to 13. The ack and the evaluation keep their timing. The evaluation's due
  time is added in two parts, at the shift of the product and at the push.

The result latency budget of the scheduler (a pick's result at most 24 cycles
after the pick) is not affected. The hold units count a pick from the pick to
its landing, which is now at most 24 + 10 cycles plus the registers between,
and their pick FIFO holds 64.

The hold unit (``stm_sched_hold``) with its wheel was synthesized alone at
4,096 nodes with ``make synth TOP=stm_sched_hold`` and a file list of
``rtl/common.f``, ``rtl/wheel.f``, ``stm_sched_pkg.sv`` and
``stm_sched_hold.sv``. Its worst paths are these:

================================== =========== ================================
Path                               Slack (ps)  Where it lies
================================== =========== ================================
Stage 1 to ``o_release_valid``     -576.3      The count of the node's picks in
(layout estimate)                              flight compares all 64 entries of
                                               the pick FIFO and this cycle's
                                               pick, and the release, grant and
                                               park decisions that follow leave
                                               the unit unregistered
``i_take_node`` to                 -371.0      The same count, from the pick
``o_release_valid``                            port of this cycle
``i_land_valid`` to the read hit   -249.5      The event choice of stage 0
registers of ``u_landed``,                     addresses the three node RAMs
``u_last`` and ``u_list``                      and their write-queue search
Stage 1 to ``parked_r``            -229.1      The park decision writes one of
                                               4,096 flags
Wheel: ``u_lists`` read to the     -282.1      A list word read addresses the
read hit of ``u_prev`` (layout                 previous-node RAM through the
estimate)                                      operation pipeline in one cycle
Wheel: drain cursor to the         -203.9      The drain cursor's read request
enables of ``u_next_drain``                    passes the queued RAM's bank
                                               arbitration to the macro enables
================================== =========== ================================

The hold unit was being changed for function while this was measured, so it
was not changed for timing. The plan for it is to register its outputs
(grant, release and held flags) and let the level take a grant one cycle later
with its forwarding of missed grant writes extended by that cycle, and to
keep the count of each node's picks in flight in a counter per node that the
pick increments and the landing decrements, instead of comparing the 64
entries of the pick FIFO in stage 1. The wheel's two paths were not changed.

Arrays of the ordered release unit
----------------------------------

Only an array that a one-cycle loop or the associative tag match reads needs
flip-flops. The table lists every array of ``u_order`` at full size.

======================== ============== ======== ====================================================
Array                    Bits           Storage  Reader
======================== ============== ======== ====================================================
Issue record             4,096 x 36     RAM      I0 read, one request per cycle, no loop
Mode copy                4,096 x 14     RAM      C0 read, no loop
Now-serving              4,096 x 12     RAM      C0 read, no loop
ROB descriptors          1,024 x 72     RAM      R0 read of the released entry, no loop
``valid_r``,             6 x 1,024      Flops    Release step, ordering stage and timeout pick, one
``complete_r``,                                  cycle each, and the free entry tree over all
``head_r``, ``skip_r``,                          entries
``link_valid_r``,
``timed_out_r``
``flow_r``               1,024 x 12     Flops    Associative tag match over all entries
``ticket_r``             1,024 x 12     Flops    Associative tag match over all entries
``link_r``               1,024 x 10     Flops    Release step: the successor read in one cycle
                                                 becomes the next release, whose successor is read
                                                 in the next cycle
``ready_next_r``         1,024 x 10     Flops    Release step: the pop reads the link of the third
                                                 entry, which becomes the next third entry
``age_r``                1,024 x 5      Flops    Every entry steps its own age and is compared for
                                                 expiry in every cycle
``c2_match_r``           1,024          Flops    Tag match result, masked in C2
Hold table               64 x 66        Flops    Associative lookup of the completion and request
Write queues, wait       under 500      Flops    FIFOs of four to eight entries
buffer, output queues    each
======================== ============== ======== ====================================================

Every array that no one-cycle loop reads is already a RAM behind
``stm_ram_1r1w``, so no array was moved. ``link_r`` and ``ready_next_r`` form
the chains that the release step follows one entry per cycle, the link read in
one cycle giving the index of the next read, which a RAM read cannot do in
one cycle.

Ordered release alone
---------------------

``make synth-order`` gave the following figures before the now-serving cache,
the hot issue record and the soft reset's ranges of open tickets. With the cache
and the hot record the unit met the clock after mapping (+13.9 ps). With the
ranges it misses by 171.4 ps, and with the twin issue, mode and now-serving
RAMs by 348.4 ps, with 208 macros instead of 144 (see the ordered release's
design notes).

========== ============ ========= ========= ==========
Unit       Slack (ps)   Failing   Cells     Registers
========== ============ ========= ========= ==========
u_rob      +58.4        0         303,095   58,984
u_hold     +77.3        0         32,661    4,771
Total      -43.1        20        433,562   66,986
========== ============ ========= ========= ==========

The release step and the hold table meet the clock. The 20 failing endpoints
start at input ports with the port budget of 889 ps: ``i_cpl_flow`` to the
enables of the now-serving RAM's macros (16, the worst by 43.1 ps) and
``i_datapath_ready``, which the top level drives from three registered init
flags (4). The flip-flop
count stays near 63,000, because every array of the ROB is read by a one-cycle
loop or the tag match (see the table of arrays).

The summary lists every path from an input port to an output port
(``port_paths.rpt``). For ``stm_order`` four remain, and each is the gate of a
ready by reset or initialization, which must act in the same cycle:

==================== =============== ============ ===========================================
Input                Output          Slack (ps)   Reason
==================== =============== ============ ===========================================
``i_datapath_ready`` ``o_tkt_ready`` +332.0       No request is taken before every unit has
                                                  swept its RAMs
``i_datapath_ready`` ``o_cpl_ready`` +308.2       As for ``o_tkt_ready``
``i_rst_n``          ``o_tkt_ready`` +637.4       No port takes a transfer in reset
``i_rst_n``          ``o_cpl_ready`` +500.1       As for ``o_tkt_ready``
==================== =============== ============ ===========================================

``o_tkt_ready`` no longer depends on ``i_tkt_flow``, because a request that
must wait is parked inside the unit.

Layout
------

``make pnr`` lays out every unit of ``stm_top`` with the router under the
stock OpenROAD-flow-scripts on ASAP7, checks each layout, proves each routed
netlist equal to its RTL and runs the synthesized netlist of the whole design
in the simulator. It runs every part even after one fails and fails at the end
if any did. Every unit but the pacer and the register block is past 40,000
cells at full size (the whole design is 2.2 million), so the units are laid
out one by one, each from the same settings (``syn/layout/config.mk``) and the
same constraints (``syn/stm_top.sdc``) as synthesis. ``syn/layout/units.tsv``
gives each unit's top module, file lists, sizes and parts.

========== ================== ======================= ==============================
Unit       Top module         Size                    Laid out as
========== ================== ======================= ==============================
order      ``stm_order``      1,024 flows, 256        one layout
                              reorder buffer entries
bufmgr     ``stm_bufmgr``     full                    one layout
errmon     ``stm_errmon``     full                    one layout
sched      ``stm_sched``      full                    seven parts and the rest
pacer      ``stm_pacer``      full                    one layout
regs       ``stm_regs``       full                    one layout
========== ================== ======================= ==============================

The ordered release is laid out at a quarter of its flows and reorder buffer,
223,883 cells and 112 macros against 491,962 and 208 at full size. Its per-flow
tables are still twin RAMs on macros, and its failing paths of the full-size
run (the issue write queue, the now-serving history, the twin RAMs' selects)
are all present. The scheduler cannot be made smaller to good effect, because
its RAMs below 4,096 bits turn into flip-flops: at 512 queues and 64 groups it
is still 1,045,815 cells. It is therefore laid out at full size in parts. Its
two levels, two hold units and three shaper instances are kept whole in
synthesis, each part is laid out alone, and the rest of ``stm_sched`` is laid
out with the parts' pins as its ports. Each piece sees the port budgets of
the constraints at its own ports. The top module itself holds no logic but a
four-input AND and an OR of the units' configuration answers.

Each layout is checked by ``syn/layout_report.py``, which fails the unit on a
flow that stops, on any unrouted signal net, on any router DRC violation, on
negative setup or hold slack at the slow (WC) or the fast (BC) corner, on port
paths whose minimum and maximum external delays are equal, and on a report
that is missing or has a line that it cannot read.

The port delays count from the source of the core clock, while the
registers of a unit see the latency of its built clock tree (364 to 674 ps in
the error monitor's layout). A large unit's inputs therefore need that much
delay for hold, and its outputs lose it for setup.

Results
~~~~~~~

The layouts below were run on the RTL of commit 4b7ed77 (commit 4a70bb2,
with the port delays on a virtual clock that the router held at zero latency,
so they were timed as on the core clock's source). The timing changes of this
release were merged after them. Since then only the register block, the pacer
and the ordered release were laid out again. The register block passed (setup
+219.5 ps at WC, hold +4.2 ps at BC), and so did the pacer (+53.0 ps and
+4.8 ps). The ordered release, 221,750 cells,
routed with no DRC violation and met hold (+7.3 ps at BC) but missed setup
by 105.3 ps at WC, from the output ``o_quiet`` (70 failing endpoints, the
others in the tick counters' ``last_r``).

========== ========= ======= ========== ========= ========= ========= ===== ========
Unit       Cells     Macros  Core um2   Setup WC  Hold BC   Hold WC   DRC   Unrouted
========== ========= ======= ========== ========= ========= ========= ===== ========
order      223,883   112     101,592    -152.9    +0.9      +46.3     0     0
errmon     179,055   128     123,466    -1,025.2  -296.1    -474.2    0     0
pacer      25,194    0       9,627      +52.0     +4.1      +65.7     0     0
regs       10,786    0       3,227      +51.9     +4.5      +68.7     0     0
========== ========= ======= ========== ========= ========= ========= ===== ========

The slacks are in ps, from ``make pnr``. The error monitor's worst hold
paths start at its inputs, which reach registers behind a clock tree of about
400 ps at the fast corner, and hold repair left them short. A try that gave
the port delays a virtual clock following the tree's latency made the
register block miss hold by 80.4 ps inside the unit, so it was not kept.

The buffer manager's layout was stopped in detailed routing after about 110 minutes, with the scheduler's synthesis
beside it. An earlier run of the buffer manager on the same RTL routed with no DRC
violation and missed setup by 1,544.4 ps and hold
by 609.6 ps. The scheduler was not laid out: its full-size synthesis for the
layout (with the parts kept whole) ran out of memory at 11.8 GB while two
layouts ran beside it.

Equivalence of the layouts
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-equiv`` proves each unit's routed netlist equal to its RTL, one
unit at a time, and with ``EQUIV_NETLIST=synth`` it proves the synthesized
netlists instead. The scheduler is laid out in parts and is too large for one
proof, so it is proved piece by piece. Each part is proved against the RTL of
its module with the parameter values of its instance, which are read from a
reference of ``stm_sched`` written with the parts' modules as boxes. The rest
is proved against that reference, with the boxes compared at their pins. The
unit counts as proved only when every piece is, and the summary lists the
pieces below the unit's row. You can prove one piece as soon as its layout
is done, for example with ``make pnr-equiv-sched.u_queues``.

The routed netlists of a first set of layouts of commit 4b7ed77 were proved equal to their RTL: regs in 4 s, pacer
in 11 s, bufmgr in 59 s (544 macros compared at their pins) and order in 88 s
(112 macros). The error monitor's proof did not run, and no proof was run on
the layouts of the table above. The scheduler's pieces were proved only on
synthesized netlists: at 64 queues the rest, ``u_queue_shape``, ``u_queues``
and ``u_groups`` (20 to 830 s, up to 2.8 GB), and at 2,048 queues
``u_port_shape`` and ``u_group_shape``. At 2,048 queues the rest gave no
answer after 516 s, and the hold units gave none within 18 and 33 minutes.

Gate-level runs
~~~~~~~~~~~~~~~

``make pnr-gate`` runs the synthesized netlist of the whole design
(``build/synth/stm_top.v``, with the PDK's cell models and the project's macro
models) in the simulator. The top-level test ``header_unowned`` must pass, and
a reset check starts the netlist from unknown values, applies reset and fails
unless every control output (``o_tkt_ready``, ``o_tkt_rsp_valid``,
``o_cpl_ready``, ``o_deq_valid``, ``o_sync_valid``, the AXI4-Lite readies and
response valids, and ``o_irq``) is known in every cycle after reset ends. On
the netlist of commit 4b7ed77 the test passed in 4,858 cycles (83 s) and the
reset check passed over 4,500 cycles (71 s). Neither was run on the netlist of
this release.

Not run
-------

Place and route, equivalence of the netlist with the RTL and a simulation of
the netlist were not run. Synthesis times setup at the slow corner only, so
hold and the fast corner were not timed. The slack figures above are estimates
before placement, clock tree and repair.
