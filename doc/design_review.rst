Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. The plan was then fixed. A second reading of the plan against the
requirements added rows 13 to 18. The plans of the group and port levels,
shaping, the layout switch and the error monitor were reviewed the same way
before their RTL was merged, which added rows 19 to 39. This table keeps each
failing case, its
severity, the fix and the test or run that covers it. Test names refer to
``dv/tests.list`` (bench and test) and to the targets of the Makefile.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Completions of tickets 5 and 6 of one flow arrive one cycle apart.
       Completion 6 reads now-serving before the release writes it, and the
       release reads entry 6 before it is complete. Entry 6 is never
       released, or with other timing it is released twice. A timeout and a
       late completion of one head race the same way.
     - Critical
     - Head and complete bits per ROB entry in flip-flops, set by
       completions, releases and timeouts at one ordering stage. An entry is
       released when it holds both.
     - ``order row1``, ``top cpl_spacing``, ``order_timeout cpl_timeout``,
       ``order_timeout race``, and the release model of ``make model``
   * - 2
     - One ordered flow carries all traffic. A four-cycle chain step releases
       a quarter of the rate and the ROB fills. A sweep-based timeout skips a
       dead engine's flow far slower than the flow gains entries.
     - Critical
     - Links and state bits in flip-flops, so one flow releases every cycle.
       Per-entry age counts and an encoder find expired heads, and an
       expired successor is skipped in the next cycle.
     - ``order row2``, ``order full_row2``, ``top single_flow_rate``,
       ``order_timeout full_dead_flow``
   * - 3
     - A 400 Gb/s port with an 18 KB burst carries 128-byte frames. Counting
       every pick in flight as 9,216 bytes limits it to 154 to 345 Gb/s.
     - Major
     - A node is pickable while its peak tokens, less 9,216 bytes per pick of
       unknown length, stay above minus its debt allowance, the larger of one
       maximum frame and 8,192 cycles of its peak rate.
     - ``shaper rate_400g`` at the unit level: a 400 Gb/s node with a
       9,216-byte burst and 128-byte frames, charged only while pickable,
       sends its rate within 0.01%. At the top level ``top shape_400g``
   * - 4
     - A queue returns from the wheel with almost no tokens and blocks its
       list head for the round trip. Passing over such a head needs two pops
       and three pushes per cycle.
     - Major
     - Every list change is decided at the pick of the head. A node left
       unpickable is taken off at once and parked or relisted when its
       charges land. One pop and two pushes per list memory per cycle.
     - ``sched list_push`` and ``sched full_list_push`` at the queue level,
       and ``top shape_rates`` with the wheel
   * - 5
     - In 1x400G with one credit left, offers in three consecutive cycles all
       see the credit, and three descriptors overrun the egress.
     - High
     - The credit is reserved at the offer, inside the pacer's one-cycle
       loop, and returned when the offer makes no pick or the pick is empty.
     - ``top credit_layouts`` (16x25G, 4x100G and 1x400G with egress
       stalls and a hard credit-limit check)
   * - 6
     - In 1x400G every pick charges port 0. The bucket update needs three
       dependent adds in one cycle.
     - Major
     - Charges of one node within the pipeline depth are summed in a
       pending-bytes register and folded in together.
     - ``shaper every_cycle`` and ``shaper full_every_cycle`` (one node
       charged every cycle, every landing checked against the model), and
       the shaper's synthesis alone (Synthesis in the shaper's design notes).
       At the top level ``top shape_400g`` and ``top shape_every_cycle``
   * - 7
     - A queue with committed 1 Gb/s and peak 10 Gb/s runs at 10 Gb/s. Both
       buckets are charged, and the committed bucket stays negative for
       20 ms.
     - Major
     - The committed bucket is charged only for frames picked while the
       node is green.
     - ``shaper green`` at the unit level (red picks leave the committed
       bucket alone). At the top level ``top shape_phases``
   * - 8
     - A queue of 20,000 descriptors is flushed under full traffic. With the
       flush in the dequeue slot nothing leaves any port for 44 us.
     - Major
     - The flush walks a second link-memory copy and frees through a second
       free-list push port.
     - ``top flush_rate`` (a queue of 2,000 descriptors flushed under full
       traffic: its end against the length plus 64 cycles and the other
       queues' dequeue rate), ``top flush_race``, ``top flush_cases``
   * - 9
     - A flow switched from unordered to ordered after tickets 0 to 99 waits
       forever for ticket 100, and in-flight unordered completions are lost.
     - Major
     - The mode belongs to each ticket. A mode write records the boundary,
       completions are routed by it, and a further write is refused until
       the ordered tickets before the previous boundary are released. The
       request for ticket ``B + 2048`` waits while ordered tickets before
       ``B`` are outstanding, so every ticket is judged in its own mode.
     - ``order mode``, ``order full_mode``, ``order mode_twice``,
       ``order old_unordered``, ``order boundary_stall``,
       ``top mode_switch``
   * - 10
     - A group in strict priority is switched to DWRR. The priority-7 child
       stays in class list 7 while class 0 has backlog and starves.
     - Major
     - A change of mode, priority or parent walks the parent's class lists
       and re-pushes every listed child.
     - ``sched tables``, and ``top sp_to_dwrr`` (the starved queue's share
       and the starved group's share after the switch)
   * - 11
     - During a 4x100G to 1x400G switch the last credit return of a leaving
       port is lost. The port still has credit, no sync request is sent and
       the switch waits forever.
     - Major
     - A sync request is sent for any port with descriptors outstanding and
       no return for the resync interval, whatever its credit.
     - ``top credit_resync`` (lost returns healed by sync requests),
       ``top layout_busy``, ``top layout_switch`` and ``top layout_drain``
   * - 12
     - Five flows have releasable chains at once. Round robin gives each a
       turn every 5 cycles, beyond the 4 of target (c).
     - Note
     - Target (c) is stated for up to four contending flows. The release
       never idles while an entry is releasable.
     - ``order target_c``, ``order full_target_c``, ``top contention``
   * - 13
     - The engine holding ticket 100 of a flow stalls, the ticket times out
       and the flow issues 4,096 more tickets. The stale completion of the
       old ticket 100 matches the reissued entry and its descriptor is
       released in place of the new one.
     - Major
     - Timed-out ticket numbers are remembered per flow for the engine
       lifetime, and a request that would reissue one waits. The table has
       64 ranges, and a timeout waits for a free range rather than drop one.
     - ``order_timeout hold_expiry``, ``order_timeout hold_late``,
       ``order_timeout late_twice``, ``order_timeout hold_table``,
       ``order_timeout full_hold_table``, ``top timeout_logs``
   * - 14
     - A soft reset restarts the pacer's sent counts and each flow's tickets.
       The egress still reports its old consumed count, so the port never
       has credit again, and old completions match new tickets.
     - Major
     - A soft reset keeps each port's sent and consumed counts and each
       flow's next ticket, and sets now-serving equal to next ticket.
     - ``top soft_traffic``
   * - 15
     - Queue 7 with 100 descriptors is moved from group 3 to group 9. The
       group occupancy counts used by admission are not moved, so group 9
       wraps below zero and drops everything.
     - Major
     - The buffer manager moves the queue's length from the old group's
       count to the new group's at the stage where enqueue and dequeue counts
       meet, in the cycle that switches the map, and sends the scheduler a
       regroup event in order with the notices. The scheduler moves the
       queue between its groups' lists by a walk (``sched regroup``).
     - ``bufmgr regroup``, ``bufmgr regroup_traffic``, ``bufmgr
       regroup_churn`` and their ``full_`` versions
   * - 16
     - A DWRR queue with 9,000-byte frames and quantum 1,500 is never passed
       over at the head and takes six times its share.
     - Major
     - The quantum is at least 9,216 bytes and every pick of unknown length
       counts as 9,216 bytes in the estimated deficit, so a rotated queue
       returns to the head with a positive deficit.
     - ``sched row16``, ``top sched_share``
   * - 17
     - A parked node in deep debt has its rate lowered to 1 Mb/s. The due
       time lands beyond the coarse wheel's horizon and wraps.
     - Major
     - A shaper write also clamps the debt to the new rate's allowance.
     - ``top shape_phases`` rewrites a 100 Gb/s queue in deep debt to
       1 Gb/s and expects its next send within one maximum frame at the new
       rate
   * - 18
     - A 1 Gb/s node at 9,200 bytes of debt is still pickable and takes a
       9,216-byte frame, ending one maximum frame beyond target (b).
     - Major
     - A pick is allowed only if the tokens less 9,216 bytes for every pick
       of unknown length, the candidate included, stay at or above minus the
       allowance.
     - The burst watch of ``top shape_rates`` and ``top shape_phases``, which
       fails any interval with more than burst, allowance and rate, on 1 Gb/s
       queues with 9,216-byte frames
   * - 19
     - A shaped queue in deep debt has its peak rate lowered while it is listed. The
       evaluation gives budget 0, the queue is popped as pending at its head,
       and no charge is in flight to park it, so it is never picked again.
     - Critical
     - A node with budget 0 and nothing in flight is parked at every level, also
       after an evaluation. A listed queue or group that an evaluation leaves
       without grant leaves its list at its next look, and the hold unit
       rechecks it and parks it.
     - ``sched port_unpickable``, ``sched queue_rewrite``,
       ``sched group_rewrite``
   * - 20
     - A flush frees the last descriptor of a queue while a pick of it is in flight,
       and its unpick takes the backlog below zero, so the next descriptor is
       never picked.
     - Critical
     - The flush blocks its queue in the scheduler. The error monitor counts the
       queue's empty results until every pick made before the block has its
       result, sends one unpick for each freed descriptor that no empty result
       took, and releases the queue when the walk and the unpicks are done.
     - ``top flush_race``, ``top flush_rate``, ``top flush_block`` (no pick
       after the start and no empty pick after the flush)
   * - 21
     - A picked descriptor with a double-bit error is dropped, neither sent nor
       reported empty, so its reserved credit is never returned. After 32
       drops the port is dead and a layout switch never drains.
     - Critical
     - A dropped descriptor comes back as an empty pick result, so the pacer returns
       its credit, the shapers charge nothing and the backlog stays lowered. A
       dropped flag tells the error monitor, which does not count it as a
       flushed one.
     - ``top ecc_desc_double`` (40 drops on one port with 32 credits)
   * - 22
     - A shaper write to a parked node sends an unlink, the wheel returns the node
       first and the unlink answers not found. The node is then parked twice
       or pushed into a list twice.
     - Major
     - An unlinking state holds the node until the unlink answers found or its return
       arrives, then the evaluation is applied. Built at every level.
     - ``sched port_unlink_race``, and the rewrites of parked queues in
       ``top shape_phases``
   * - 23
     - A queue's group changes while a long walk runs. The buffer manager holds the
       regroup event, the register unit's 64-cycle time-out ends the command
       with an error although the write is in force, and the late acknowledge
       answers the next command.
     - Major
     - Not fixed. The scheduler reports ``o_walk_busy``, but the buffer manager does
       not yet refuse a group change while a walk runs or a regroup waits
       (known issue).
     - None yet
   * - 24
     - A walk takes the level's pick slot in every cycle, so another group on the
       same port gets no pick for thousands of cycles, or the walk never
       advances.
     - Major
     - The walk takes every second look slot while another parent wants it. The
       specification states the bound of two cycles per child.
     - ``sched full_walk_share``
   * - 25
     - Charges and landings have no ready. A run of refused RAM writes in a shaper,
       or a wheel that cannot take a park, loses a charge or a park.
     - Major
     - Parks wait for the wheel's ready. The shaper keeps charge state in two RAMs
       with a live flag per node, so no macro sees a read and a write in one
       cycle and no shaper write is refused.
     - ``shaper_macros full_bank`` (assertion ``writes_taken``)
   * - 26
     - A group counted as picked and pending at the first stage is abandoned later
       because its class emptied. No result follows and the group stays
       pending.
     - Major
     - A pick counts only when it is taken, so abandoned looks are never counted.
       A group pick counts against the group's grant only when its queue is
       picked. One given back adds to the group's return count, which the
       decision adds to the grant.
     - Assertion of a take without a look, in every scheduler test, and
       ``sched group_rate``, ``sched group_rewrite``
   * - 27
     - A flush walking link copy 1 hits a double-bit error, or a quarantine comes
       during a flush. The outcome is not stated.
     - Major
     - Specified. A failed link during a flush frees the other lanes, keeps the rest
       in the queue's length, and sets both ``FLUSH_DONE`` and ``QUARANTINE``.
     - ``top flush_double``
   * - 28
     - After reset, link words of entries used once hold power-up contents, and a
       scrubber reading them reports false double-bit errors.
     - Major
     - The link scrubber keeps a map of entries whose link has been written, set at
       the first link write and cleared only by reset, and reads only those.
     - ``top scrub``, ``top scrub_link_bad``, ``top scrub_link_fixed``
   * - 29
     - A reorder buffer ECC drop is counted as an ECC drop but was never accepted, so
       the audit's second sum fails for good. A soft reset does the same.
     - Major
     - The audit counts only descriptor-memory drops. A soft reset clears the
       audit bits, and the audit takes the discarded descriptors as an offset.
     - ``top audit_traffic``, ``top_audit audit_plant``
   * - 30
     - A green queue is picked 20 times before its first charge lands, so its
       committed bucket falls far beyond one frame.
     - Minor
     - Not fixed. The specification now states the bound as one frame per pick in
       flight.
     - None
   * - 31
     - With a full pick buffer a pick's length is known about 23 cycles after the
       pick, not 16.
     - Minor
     - The specification states 24 cycles and 24 picks in flight, and the pick
       context FIFO holds 32.
     - ``top sched_share``
   * - 32
     - A 1.03 Gb/s queue with jumbo frames: a window that starts at a late wheel
       return holds one frame more than the tolerance allows.
     - Minor
     - Not fixed (known issue against target b at 1 to 3.3 Gb/s).
     - None
   * - 33
     - The stuck-queue watchdog flags queues under a parked group, queues of ports
       held by a layout switch and queues in a long flush.
     - Minor
     - A flushed queue is no longer flagged. A queue that its own shaper, its
       group's or its port's holds back, or whose port is in a layout switch, is
       not flagged either.
     - ``top flush_cases``, ``top watchdog_parent``
   * - 34
     - After a quarantine, the outcome of picks already in flight for the queue's
       intact lanes is not stated.
     - Minor
     - Specified. Every later pick comes back empty and the length keeps every
       descriptor not sent. The quarantine also blocks the queue in the
       scheduler, so only picks made before it come back empty.
     - ``top ecc_link_double``, ``top quarantine_block``
   * - 35
     - The option of acknowledging a shaper write at once cannot meet the fixed
       landing latency.
     - Minor
     - The write is acknowledged when its reciprocal is ready.
     - ``shaper rewrite``
   * - 36
     - What a soft reset does to a running flush or layout switch is not stated, and
       re-initializing the credits would overrun the egress.
     - Minor
     - A running flush ends at the restart without ``FLUSH_DONE``. A soft reset
       written during a layout switch is refused with SLVERR. The soft reset
       waits until every offered pick has come back, so no credit stays
       reserved, and the sent and consumed counts are kept.
     - ``top soft_traffic``, ``top soft_flush``
   * - 37
     - The pacer notes say that with the resync interval at 0 a lost answer stalls a
       layout switch.
     - Minor
     - A held port repeats its sync request every 1,024 cycles while the interval is
       0.
     - ``top layout_busy``
   * - 38
     - A double-bit error found by the scrubber is counted again when the datapath
       reads it.
     - Note
     - The scrubber logs the address without counting, in the descriptor memory
       and in both link copies.
     - ``top scrub``, ``top scrub_link_bad``
   * - 39
     - The layout switch section and the table list name the shadow tables
       differently.
     - Note
     - One name each, as in the table list.
     - Reading of the specification
