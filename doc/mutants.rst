Mutation testing
================

A mutant is a one-line fault that is placed on purpose into a copy of the RTL
to check that a test notices it. The mutants are test bugs and nothing else.
They are applied only to copies under ``build/mutants``, and the product
contains none of them, neither as code nor as an option or a define.

The table
---------

The table ``dv/mutants/mutants.tsv`` holds one row per mutant with its
identifier, unit, file, line, operator, old text, new text and the test that
catches it. ``dv/mutants/draw.sh SEED COUNT`` draws the lines with ``shuf``
across the units, half of them in control logic, and picks each fault from a
fixed list of operators. ``MUTANT_UNITS`` limits a draw to the units it
names and ``MUTANT_FILES`` to the files that match its pattern, for rows of a
unit or module that lands after the first draw. The table is committed before
the rows run. A later
draw only adds rows, and a row leaves the table only if it does not build or
its line is gone.

Running the mutants
-------------------

You run the mutants of the units in ``dv/mutants/units_in_ci.txt`` with
``make mutants``. You can also run single rows:

.. code-block:: sh

   dv/mutants/run.sh M002 M015

For each row the runner copies ``rtl`` and ``dv`` to ``build/mutants/<id>``,
finds the line, replaces it with the new text, compiles the bench of the
named test and runs the test from a random initial state. The line is followed
through the edits made since the row was drawn, using the diff against the
commit that added the row, so the row still applies after the file has moved.
Lines are compared with their spacing squeezed, so a line that a reformat only
realigned is still found.

A mutant is killed when its test ends with ``TEST FAILED``, which includes a
failed assertion and the bench's own cycle watchdog. A build error or a
wall-clock time-out is no kill and is reported as not run. The run ends with
one line ``N killed, N proved, N survived, N waived, N not run`` and fails if
any row survived or did not run.

Equivalent mutants
------------------

Some faults change no behaviour, so no test can catch them. Such a row names
a proof in its test column (``equiv:M001``). The runner then runs
``dv/mutants/equiv/prove.sh`` for it, which copies the RTL twice under
``build/mutants/equiv/<id>``, mutates the second copy and compares the two with
eqy, using the configuration ``dv/mutants/equiv/<id>.eqy``. The original module
is the gold design and the mutated one the gate design. A row counts as proved
only if every partition of the proof ends proved. A failed, undecided or
timed-out proof counts as a survivor. You can run the proofs alone:

.. code-block:: sh

   dv/mutants/equiv/prove.sh M001 M015

Assertions are left out when the designs are read, because the reader does
not take them. Unpacked arrays are read as flip-flops rather than memories,
because the matching of memory words between the two designs gave false
differences. Submodules that the mutation does not touch can be read as
black boxes on both sides.

==== ==================== =========================== ==============================
ID   Module               Size                        Why it is equivalent
==== ==================== =========================== ==============================
M001 ``stm_order_hold``   default (16 ranges)         The extra loop pass writes
                                                      ``merge_hit[RANGES]``, which
                                                      is beyond the vector, and
                                                      such a write is ignored
M012 ``stm_order_hold``   default (16 ranges)         The extra pass writes only
                                                      the ``_nxt`` entries of a
                                                      range that does not exist
M004 ``stm_order_rob``    16 entries, RAM black box   The extra pass writes group
                                                      entries beyond
                                                      ``group_any_r`` and
                                                      ``group_slot_r``
M005 ``stm_sched``        64 queues, 8 groups,        The extra reset pass writes
                          4 ports, RAM and list unit  a group beyond the table
                          black boxes
M015 ``stm_regs_table``   full                        The ack timer is 7 bits wide
                                                      and starts from 0 at every
                                                      request. Counting down, it
                                                      reaches 64 after 64 cycles
                                                      too, because 128 - 64 = 64
M036 ``stm_pacer_switch`` full, 4-bit table index     A request reaches the switch
                                                      only with an index inside its
                                                      table, and none of its tables
                                                      has more than 16 entries, so
                                                      ``< 16`` and ``<= 16`` agree
==== ==================== =========================== ==============================

The proofs of M004 and M005 run at reduced sizes, because at full size the
reorder buffer was still being read and the scheduler still being partitioned
after seven minutes. The reduced sizes are those of the unit benches, and they
keep the mutated loop and the entry it adds past the end of the array.

The proof of M015 leaves the timer and the state register unmatched, because
the mutated timer holds the negated count, and uses property-directed
reachability to find the invariant that ties the two counts together. The
table window bench ``dv/regs`` (test ``ack_timeout``) covers the same timeout
path in simulation. Its owner model acks after 1 to 64 cycles or never, and the
command must end with ``ERROR`` only when no ack came, and not before 64
cycles have passed. The top level cannot reach this path, because every table
that the register unit accepts has an owner.

The proof of M036 wraps the switch in ``dv/mutants/equiv/M036.sv``, which
drives the table index with 4 bits, because the register unit refuses an
index beyond the table before any owner sees it. The request nets stay
unmatched, so every partition sees the narrow index.

No row is waived.

Results
-------

``make mutants`` was run by ``.ci/run`` on a fresh clone of this release, with
the eight units of ``dv/mutants/units_in_ci.txt`` listed. It took 434 s and
ended with ``36 killed, 6 proved, 0 survived, 0 waived, 0 not run``.

Five rows name a test other than the one first tried. M043 and M057 survived
the shaper's random test and name ``shaper_macros full_bank``, which puts a
read and a write into one bank of the macro RAMs in every cycle. M045 lets the
write address ready through in reset and names ``regs:first_cycle:1``. M050
widens the ``GROUP_SHAPE`` table in the register unit and names
``regs:window:1``, which checks that an index beyond each table never reaches
the config bus. M058 makes every ticket request read the issue RAM and
leaves out the read of a FLOW table access whenever the request port offers a
flow whose record is queued. It survived the unit's random test and names
``order_timeout:flow_reads:1``, where such a FLOW read returns the busy
flow's record.

========= =====
Outcome   Rows
========= =====
Killed    35
Proved    7
Survived  0
Waived    0
Not run   0
========= =====

A test is named by bench, test and seed (``wheel:random:1``). The line numbers
are those of the draw.

.. csv-table::
   :header: ID,Unit,File and line,Old text,New text,Caught by
   :widths: 6,8,22,28,28,8

   M001,order,rtl/order/stm_order_hold.sv:140,"``for (int k = 0; k < RANGES; k++) begin``","``for (int k = 0; k <= RANGES; k++) begin``",proof M001
   M003,wheel,rtl/wheel/stm_wheel.sv:613,"``if (drain_pop) out_node_r <= drain_pop_entry[ENTRY_W-1-:NODE_W];``","``if (drain_pop) out_node_r <= drain_pop_entry[ENTRY_W-2-:NODE_W];``",``wheel:random:1``
   M004,order,rtl/order/stm_order_rob.sv:317,"``for (int g = 0; g < GROUPS; g++) begin``","``for (int g = 0; g <= GROUPS; g++) begin``",proof M004
   M005,sched,rtl/sched/stm_sched.sv:888,"``for (int group = 0; group < GROUPS; group++) begin``","``for (int group = 0; group <= GROUPS; group++) begin``",proof M005
   M007,wheel,rtl/wheel/stm_wheel.sv:359,"``hazard = (ops_head.kind == OP_UNLINK) &&``","``hazard = (ops_head.kind != OP_UNLINK) &&``",``wheel:random:1``
   M008,pacer,rtl/pacer/stm_pacer.sv:271,"``balance_r[port] <= offer_hit[port] ? base - balance_t'(1) : base;``","``balance_r[port] <= offer_hit[port] ? base + balance_t'(1) : base;``",``top:random_mixed:1``
   M011,regs,rtl/regs/stm_regs.sv:217,"``if (update_r && (write_word == REG_IRQ_STATUS)) begin``","``if (update_r || (write_word == REG_IRQ_STATUS)) begin``",``top:registers:1``
   M012,order,rtl/order/stm_order_hold.sv:177,"``for (int k = 0; k < RANGES; k++) begin``","``for (int k = 0; k <= RANGES; k++) begin``",proof M012
   M013,order,rtl/order/stm_order_rob.sv:511,"``skip_push_count    = 2'(pick_timeout) + 2'(successor_timeout);``","``skip_push_count    = 2'(pick_timeout) - 2'(successor_timeout);``",``order_timeout:lost_random:1``
   M015,regs,rtl/regs/stm_regs_table.sv:101,"``timer_nxt = timer_r + 1'b1;``","``timer_nxt = timer_r - 1'b1;``",proof M015
   M017,bufmgr,rtl/bufmgr/stm_bufmgr.sv:962,"``.i_wr_en(sweep_write || (advance && enq_we)),``","``.i_wr_en(sweep_write || (advance || enq_we)),``",``bufmgr:random:1``
   M019,sched,rtl/sched/stm_sched.sv:340,"``.i_wr_addr(notice1_queue_r[QINDEX_W-1:0]),``","``.i_wr_addr(notice1_queue_r[QINDEX_W-1:1]),``",``sched:random:1``
   M020,order,rtl/order/stm_order_rob.sv:346,"``assign pick_timeout = pick_valid_r && valid_r[pick_entry_r]``","``assign pick_timeout = pick_valid_r || valid_r[pick_entry_r]``",``order_timeout:lost_random:1``
   M022,order,rtl/order/stm_order_rob.sv:353,"``&& !(accept && (c2_entry_r == successor));``","``&& (accept && (c2_entry_r == successor));``",``order_timeout:cpl_timeout:1``
   M024,bufmgr,rtl/bufmgr/stm_bufmgr.sv:932,"``.i_wr_en(sweep_write || (advance && enq_we)),``","``.i_wr_en(sweep_write || (advance || enq_we)),``",``bufmgr:random:1``
   M026,order,rtl/order/stm_order.sv:271,"``assign rob_room = (free_count >= rob_claims + (ENTRY_W + 1)'(TICKET_RESERVE));``","``assign rob_room = (free_count > rob_claims + (ENTRY_W + 1)'(TICKET_RESERVE));``",``order:rob_full:1``
   M030,bufmgr,rtl/bufmgr/stm_bufmgr.sv:947,"``.i_wr_en(sweep_write || (advance && enq_we)),``","``.i_wr_en(sweep_write || (advance || enq_we)),``",``bufmgr:random:1``
   M031,regs,rtl/regs/stm_regs.sv:391,"``assign late_log_push = i_late_valid && (!late_log_full || late_log_pop);``","``assign late_log_push = i_late_valid || (!late_log_full || late_log_pop);``",``top:registers:1``
   M032,wheel,rtl/wheel/stm_wheel.sv:528,"``if (!c_open) begin``","``if (c_open) begin``",``wheel:random:1``
   M033,pacer,rtl/pacer/stm_pacer.sv:513,"``balance_matches[port] = (balance_r[port] + pending) ==``","``balance_matches[port] = (balance_r[port]) ==``",``top:random_mixed:1``
   M034,pacer,rtl/pacer/stm_pacer.sv:69,"``if (request[slot]) begin``","``if (!(request[slot])) begin``",``top:random_mixed:1``
   M035,pacer,rtl/pacer/stm_pacer_switch.sv:129,"``port_clear[port] = !stop_r[port] || (!i_port_reserved[port] && !i_port_outstanding[port]);``","``port_clear[port] = !stop_r[port] || (!i_port_reserved[port] || !i_port_outstanding[port]);``",``top:layout_busy:1``
   M036,pacer,rtl/pacer/stm_pacer_switch.sv:78,"``assign cfg_slot_in_range = (int'(i_cfg_req.index) < CALENDAR_SLOTS);``","``assign cfg_slot_in_range = (int'(i_cfg_req.index) <= CALENDAR_SLOTS);``",proof M036
   M038,order,rtl/order/stm_order_rob.sv:295,"``if (i_remembered) begin``","``if (!(i_remembered)) begin``",``order:random:1``
   M039,wheel,rtl/wheel/stm_wheel_cursor.sv:56,"``next_state_e [1:0]             state_r;``","``next_state_e [1:1]             state_r;``",``wheel:random:1``
   M040,shaper,rtl/shaper/stm_shaper_table.sv:455,"``if (at_step(write_step, STEP_SHIFT)) begin``","``if (!(at_step(write_step, STEP_SHIFT))) begin``",``shaper:random:1``
   M041,shaper,rtl/shaper/stm_shaper_table.sv:251,"``if (state_r == STATE_REPLY) begin``","``if (!(state_r == STATE_REPLY)) begin``",``shaper:random:1``
   M043,shaper,rtl/shaper/stm_shaper.sv:119,"``assign write_copy = read_valid && !read_copy;``","``assign write_copy = read_valid && read_copy;``",``shaper_macros:full_bank:1``
   M044,regs,rtl/regs/stm_regs_table.sv:94,"``if (!known_table || !index_in_range || (write_r && read_only_table)) begin``","``if (!known_table || index_in_range || (write_r && read_only_table)) begin``",``regs:ack_timeout:1``
   M045,regs,rtl/regs/stm_regs.sv:191,"``assign o_axil_awready = i_rst_n && aw_ready_r;``","``assign o_axil_awready = i_rst_n || aw_ready_r;``",``regs:first_cycle:1``
   M046,regs,rtl/regs/stm_regs_table.sv:139,"``assign o_busy      = (state_r != STATE_IDLE);``","``assign o_busy      = (state_r == STATE_IDLE);``",``regs:ack_timeout:1``
   M047,order,rtl/order/stm_order_hold.sv:130,"``assign o_lookup_hit = (lookup_hit != '0);``","``assign o_lookup_hit = (lookup_hit == '0);``",``order:random:1``
   M048,wheel,rtl/wheel/stm_wheel_cursor.sv:219,"``assign o_empty = !(|valid_r);``","``assign o_empty = (|valid_r);``",``wheel:random:1``
   M050,regs,rtl/regs/stm_regs_table.sv:68,"``TBL_GROUP_SHAPE:                              table_size = 17'(2 * GROUPS);``","``TBL_GROUP_SHAPE:                              table_size = 17'(3 * GROUPS);``",``regs:window:1``
   M051,sched,rtl/sched/stm_sched.sv:838,"``cfg_write_layout = stage4_cfg_r && cfg_r.write && cfg_layout_table && !cfg_error;``","``cfg_write_layout = stage4_cfg_r || cfg_r.write && cfg_layout_table && !cfg_error;``",``sched:switch:1``
   M052,regs,rtl/regs/stm_regs.sv:193,"``assign aw_take = i_axil_awvalid && o_axil_awready;``","``assign aw_take = i_axil_awvalid || o_axil_awready;``",``regs:ack_timeout:1``
   M053,errmon,rtl/errmon/stm_errmon_watchdog.sv:67,"``if (!init_done_r && init_ready) begin``","``if (init_done_r && init_ready) begin``",``top:random_mixed:1``
   M054,errmon,rtl/errmon/stm_errmon_watchdog.sv:148,"``spill_pop[index] = init_done_r && !spill_empty[index] && stamp_ready[index];``","``spill_pop[index] = init_done_r && spill_empty[index] && stamp_ready[index];``",``top:watchdog:1``
   M055,errmon,rtl/errmon/stm_errmon_flush.sv:90,"``assign walk_over = (state_r == FLUSH_WALK) && (next_r == len_r) && !w1_valid_r;``","``assign walk_over = (state_r == FLUSH_WALK) || (next_r == len_r) && !w1_valid_r;``",``top:flush_cases:1``
   M056,errmon,rtl/errmon/stm_errmon.sv:75,"``return queue[QUEUE_AW-1:0];``","``return queue[QUEUE_AW-1:1];``",``top:ecc_link_double:1``
   M057,shaper,rtl/shaper/stm_shaper.sv:183,"``assign write_copy = read_valid && !read_copy;``","``assign write_copy = read_valid || !read_copy;``",``shaper_macros:full_bank:1``
   M058,order,rtl/order/stm_order.sv:455,"``assign issue_read_skip = !cfg_issue_slot && (wait_count_r == '0)``","``assign issue_read_skip = cfg_issue_slot && (wait_count_r == '0)``",``order_timeout:flow_reads:1``

Rows that left the table
------------------------

Rows left the table only because their lines are gone. Where a replacement
was drawn, it is of the same class, drawn with ``draw.sh SEED 1 CLASS``.

==== ====================================== ========================================= ===========
ID   Line                                   Why it is gone                            Replacement
==== ====================================== ========================================= ===========
M027 ``stm_sched.sv``, ``notice_activate``  The listed flag of the notified queue now M031, other,
                                            comes from a register                     seed 2
M010 ``stm_order_hold.sv``, next ticket     The hold table now compares its ranges a  M032,
     of a range                             cycle ahead                               control,
                                                                                      seed 3
M014 ``stm_bufmgr.sv``, the write branch of The table access moved to                 M037,
     the ``QUEUE`` table access             ``stm_bufmgr_meet.sv`` when the buffer    control,
                                            manager was split                         seed 4
M002 ``stm_wheel.sv``, load of the drain    Slot upkeep no longer has a state machine M038,
     cursor                                 and loads a cursor in the cycle after     control,
                                            the list word is read                     seed 4
M016 ``stm_wheel.sv``, pop ready of the     The drain pops into a two-node return     M039, other,
     drain                                  buffer and no longer waits for the ready  seed 5
M025 ``stm_order_rob.sv``, ``pred_live``    The allocation now takes its link check   M052, other,
                                            from the registered I1 probe              seed 4
M037 ``stm_sched.sv``, read data of the     The response is registered as             None
     config response                        ``level_cfg_rsp`` and ORed with the
                                            shapers' responses
M006 ``stm_sched_ram.sv``, sweep done       The file was replaced by                  M046 to
                                            ``stm_ram_queued.sv``                     M051, one
M009 ``stm_sched.sv``, notice forwarding    The queue level moved into                draw of six
M018 ``stm_sched.sv``, activation look      ``stm_sched_level.sv`` and the list
M023 ``stm_sched.sv``, config write address RAMs were rebuilt on
M028 ``stm_sched.sv``, config write address ``stm_ram_queued``
M029 ``stm_sched.sv``, notice read address
M049 ``stm_order_rob.sv``, timeout pick     The release step moved into               None
                                            ``stm_order_list.sv``
M042 ``stm_shaper_pipe.sv``, floor of the   The committed tokens are now added in two M057,
     committed tokens                       parts and joined in stage 9               other,
                                                                                      seed 6
M021 ``stm_order.sv``, read enable of the   Now-serving is looked up in C1, so a FLOW M058,
     mode and now-serving RAMs              table read no longer reads the mode RAM   other,
                                                                                      seed 7
==== ====================================== ========================================= ===========
