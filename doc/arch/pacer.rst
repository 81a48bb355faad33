Port pacer
==========

``stm_pacer`` decides which port the scheduler may pick for in each cycle,
keeps the egress credits of every port, and forwards the dequeued descriptors
to the egress. Its submodule ``stm_pacer_switch`` holds the shadow layout and
runs the layout switch. Neither has a RAM, because all their state is per port
or per calendar slot and fits in flip-flops.

Every cycle the calendar pointer steps by one slot. The pacer looks at the port
that the current slot names and offers it if the port qualifies. If not, it
offers the port of the next qualifying slot in calendar order, so a cycle is
lost only when no port qualifies at all. A port qualifies when it has backlog
(``i_port_backlog``), its credit balance is above zero, no layout switch holds
it, ``i_pick_ready`` is high and the datapath has finished its initialization
sweep.

The backlog flag shows a pick only several cycles after its offer, so a
qualifying port may have nothing left that its unanswered offers have not
already claimed. The search therefore looks for unclaimed ports first, and
takes the first qualifying slot only when no slot names an unclaimed port. A
qualifying port is unclaimed when it has no unanswered offer, or when the
descriptors that its last answer left (``i_offer_left``) outnumber its
unanswered offers.

Pipeline
--------

The offer loop closes in one cycle, through the offer register. Everything
else is registered once on the way in or out.

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Path
     - Work
     - Latency
   * - Offer
     - Qualify ports, search the calendar from the pointer for an unclaimed
       port and for any qualifying port, reserve a credit, register the offer
     - 1 cycle to ``o_offer_valid``
   * - Answer
     - Count the answer off the port's unanswered offers, and keep
       ``i_offer_left`` when ``i_offer_counted`` is high
     - Seen by the next offer
   * - Release
     - Add one credit per refused offer (``i_offer_done`` with
       ``!i_offer_taken``) and per empty pick (``i_deq_empty``)
     - Seen by the next offer
   * - Send
     - Register ``i_deq_*`` onto ``o_deq_*``, count it in the port's sent count
       and in the ``sent`` counter
     - 1 cycle
   * - Credit return
     - Register the return, take the step from the old consumed count and
       store the new one, then add the step to the balance
     - Offers see it 3 cycles after ``i_crd_valid``
   * - Limit write
     - Take the difference to the old limit, then write the limit and add the
       difference to the balance
     - Applied 2 cycles after the request
   * - Sync request
     - Copy the interval into the pacer, compare each port's idle time with
       it and register the result, then grant one due port in turn
     - 2 cycles from the compare to ``o_sync_valid``
   * - Table access
     - Decode the request, read or write, answer
     - ``ack`` 1 cycle after the request
   * - Switch start
     - Compare the shadow calendar and limits with the active ones and stop
       the ports that change, pulse ``o_switch_scan``
     - Offers stop 1 cycle after the ``LAYOUT`` write
   * - Switch install
     - Take the limit differences, then write calendar, limits and balances
     - 2 cycles after the last affected port is clear

Storage
-------

================ ============== ==========================================================
State            Entries x bits Use
================ ============== ==========================================================
Calendar         16 x 4         Port of each slot (table ``CALENDAR``), reset slot ``i`` to port ``i``
Limit            PORTS x 16     Credit limit (table ``PORT``), reset 32
Sent             PORTS x 16     Descriptors sent, wrapping
Consumed         PORTS x 16     Last count returned by the egress
Reserved         PORTS x 16     Offers made whose pick has not been sent, refused or found empty
Balance          PORTS x 18     Signed credits left for new offers
Unanswered       PORTS x 4      Offers not yet answered on ``i_offer_done``
Left             PORTS x 4      Descriptors left after the last counted answer, at least,
                                cleared while the port has no backlog
Idle time        PORTS x 32     Cycles since the last return or sync, saturating
Expired          PORTS x 1      Idle time has reached the interval
Interval         1 x 33         Copy of ``RESYNC_INTERVAL`` and whether it is non-zero
Limit step       PORTS x 18     Difference to the old limit, one per port for the install
Shadow calendar  16 x 4         Table ``LAYOUT_CAL``, reset as the calendar
Shadow limit     PORTS x 16     Table ``LAYOUT_PORT``, reset 32
Stopped          PORTS x 1      Port affected by the running switch
Synced           PORTS x 1      Port has had its switch sync request
Switches         1 x 32         Switches completed, read in ``LAYOUT``
================ ============== ==========================================================

Credits
-------

The balance of a port always equals its limit, less its outstanding count
``(sent - consumed) mod 65536``, less its reserved offers. It is kept as its own
register so that the offer loop only has to test its sign. The registered
offer is charged one cycle later to the balance, the reserved count and the
unanswered count, so the offer search ends in the offer register and no adder
follows it. While the offer register holds a port, that port qualifies only
with a balance above one, its reservation counts one more, and the quiet flag
stays low. The unclaimed test of each port is registered twice, for the next
cycle with and without an offer of the port, and the offer register selects
one of them.

A send leaves the balance unchanged, because one reserved credit turns into one
outstanding descriptor. A refused offer and an empty pick each give one credit
back, and both can hit the same port in one cycle. A credit return adds the
step between the new and the old consumed count, modulo 65,536, so a lost
return is healed by the next one. A lowered limit can make the balance
negative. The port then makes no offer until returns bring it above zero.

Note that picks already in flight when a limit is lowered are still sent,
because the buffer manager has already taken them from their queue.

Unclaimed backlog
-----------------

The scheduler answers every offer six cycles after it, in offer order, and
the answer carries a count of what the offer left behind.

======================= ========= ==================================================
Signal                  Direction Meaning
======================= ========= ==================================================
``i_offer_counted``     in        With ``i_offer_done``: the offer reached a group
                                  decision, and ``i_offer_left`` holds its count
``i_offer_left``        in        Descriptors of the port that later offers can still
                                  pick, at least, saturating at 15
======================= ========= ==================================================

The count covers every class of the port (see the scheduler's design notes),
so an SP port whose first class empties at a pick stays unclaimed while a
later class holds backlog. An answer without a count leaves the kept value as
it is, because such an offer claimed nothing. Between two answers a port gains descriptors and loses only
those that its offers pick, unless a walk or a block takes some away, so the
kept value stays a lower bound. It is cleared while the port has no backlog,
which also removes a value made too high by such a removal.

A light port is therefore offered once and then passed over until its answer
comes back, while a port with deeper backlog takes its slots. When every
qualifying port has unclaimed descriptors, or none has, the search follows the
calendar order alone.

Resynchronization
-----------------

A port's idle time counts while the port has descriptors outstanding. It is
held at zero while nothing is outstanding and cleared by every credit return
and every sync request of the port. The pacer keeps its own registered copy
of ``RESYNC_INTERVAL`` (``i_gcfg.resync_interval``, 0 disables), so a new
value takes effect one cycle after the register changes. When the idle time
reaches the interval, the port's expired flag is set in the next cycle and the
port is due. One due port is granted per cycle, in turn from the port after the
last one granted, and the grant raises ``o_sync_valid``, ``o_resync_evt`` and
the ``resyncs`` counter. A restart of the idle time also clears the expired
flag, so a granted port is not due again before its next interval ends.

``o_sync_valid`` appears ``RESYNC_INTERVAL + 4`` cycles after the last
``i_crd_valid`` of the port, or ``RESYNC_INTERVAL + 2`` cycles after its
previous sync request or after the send that made its outstanding count
non-zero. A port that waits for its turn keeps its request pending. With all
16 ports due at once, the last request comes 15 cycles later, which is within
the ``PORTS`` + 3 cycles that the interface allows.

The compare is registered because the interval comes from the register block
and the 32-bit compare of 16 ports would otherwise sit in front of the grant
search and the idle counters' clear in the same cycle.

Hazards
-------

============================================ ============================================================
Case                                         Resolution
============================================ ============================================================
Offers in consecutive cycles for one port    The offer register still holds the first offer, so the port
with one credit left                         needs a balance above one and the second offer is not made.
Offer for a port whose last descriptors are  The port counts as claimed and is passed over while another
claimed by unanswered offers                 qualifying port is unclaimed. The test allows for the offer
                                             in the offer register, like the balance.
Credit return and offer for one port in a    The return adds its step and the offer subtracts one in the
cycle                                        same update.
Two credit returns of one port back to back  The consumed count is written in the stage that computes
                                             the step, so the second step is taken from the first count.
Limit write and credit return in one cycle   Both differences are added in the same update.
Calendar write while traffic runs            The slot is written at once and the next search uses it.
                                             Credits belong to ports, not slots, so nothing is lost.
Several ports due for a sync at once         One grant per cycle, ports in turn.
============================================ ============================================================

Assertions
----------

=============================== ============================================================
Assertion                       Checks
=============================== ============================================================
``balance_consistent``          For every port, the balance plus a return step not yet added
                                equals limit less outstanding less reserved.
``send_within_limit``           Every send leaves the outstanding count below the limit, except
                                for picks in flight when the limit was lowered.
``release_has_reservation``     A release or send never takes a credit that was not reserved.
``answer_has_offer``            Every answer finds an unanswered offer of its port.
``one_offer_per_cycle``         At most one port is offered in a cycle.
``offer_qualified``             An offer goes only to a port with backlog and a positive
                                balance that no switch stops, while ``i_pick_ready`` and the
                                datapath are ready.
``offer_port_exists``           The offered port is below ``PORTS``.
``sync_only_when_outstanding``  A sync request names a port with descriptors outstanding.
``one_sync_per_cycle``          At most one sync request per cycle.
=============================== ============================================================

With ``PORTS`` below 16, calendar slots that name a missing port are never
offered, and credit returns for such a port are ignored.

Layout switch
-------------

``stm_pacer_switch`` owns the tables ``LAYOUT_CAL``, ``LAYOUT_PORT`` and
``LAYOUT``. The scheduler owns ``LAYOUT_GRP`` and the group-to-port map. A
``CALENDAR`` or ``PORT`` write that the pacer takes outside a switch also
writes the shadow entry. A write of 1 to bit 0 of ``LAYOUT`` starts a switch,
which then runs through the states below.

========= ============================================================================
State     Work
========= ============================================================================
Idle      Shadow tables take writes. A start compares every slot and limit with its
          shadow, stops each port that a changed slot names before or after the
          switch and each port whose limit changes, and pulses ``o_switch_scan``.
Scan      Waits for ``i_switch_scan_done`` and stops the ports in
          ``i_switch_ports`` too.
Drain     Offers to stopped ports stay off. A stopped port whose reserved count is
          zero and that has descriptors outstanding gets one sync request. Leaves
          when every stopped port has neither reservations nor outstanding
          descriptors.
Prepare   Registers the difference between each shadow limit and its active limit.
Install   Copies the shadow calendar, writes every limit, adds the differences to
          the balances and pulses ``o_switch_install``, all in this one cycle.
Finish    Waits for ``i_switch_done``, then releases the stopped ports and counts
          the switch.
========= ============================================================================

``LAYOUT.busy`` and ``o_switch_busy`` are high in every state but Idle. A
switch that changes nothing spends one cycle in each state after the
scheduler's scan, so it ends 6 cycles after the start when the scan takes one
cycle. Ports that are not stopped are offered throughout.

======================== ========= ==============================================
Signal                   Direction Meaning
======================== ========= ==============================================
``o_switch_busy``        out       A switch runs
``o_switch_scan``        out       Pulse: compare the shadow group map with the
                                   active one
``i_switch_scan_done``   in        Pulse: the scan has ended
``i_switch_ports``       in        With the scan's end: old and new port of
                                   every group whose port changes
``o_switch_install``     out       Pulse: the new layout takes effect in this
                                   cycle
``i_switch_done``        in        Pulse: the groups have moved to their new
                                   ports
======================== ========= ==============================================

The switch's sync request goes through the ordinary grant, one port per cycle,
and counts in ``CNT_RESYNCS`` like any other. It restarts the port's idle time,
so while returns stay lost the port gets another request at every resync
interval until its credits are back. With ``RESYNC_INTERVAL`` at 0 the ports
that the switch holds use an interval of 1,024 cycles instead, so a lost answer
cannot stall the switch.

The limits are installed as differences rather than by writing the balance,
because a credit return of a stopped port may still be between its consumed
count and its balance update when the install comes. The difference keeps the
balance equal to the limit less outstanding and reserved credits either way.

============================================ ============================================================
Case                                         Resolution
============================================ ============================================================
Offer to a port in the cycle of the start    The offer reserves its credit before the stop takes effect,
                                             so the drain waits for its pick.
Port added by the scan with an offer in the  Its reservation is counted before the drain looks at it.
scan's last cycle
Sync request of a port already granted by    The registered request is dropped in the cycle of the grant,
the interval in the same cycle               so the port gets one request, not two.
Lost return or lost sync answer of a stopped The resync interval repeats the request, or every 1,024
port                                         cycles while the interval is 0, so the switch does not hang.
Write of ``CALENDAR``, a new ``PORT`` limit  Refused while busy, so the shadow and active layout hold
or a shadow table during a switch            still. A ``PORT`` write with the limit in force is taken.
Start while busy                             Refused. A ``LAYOUT`` write without bit 0 is taken and does
                                             nothing.
============================================ ============================================================

=============================== ============================================================
Assertion                       Checks
=============================== ============================================================
``install_needs_clear_ports``   The install starts only when no stopped port has a
                                reservation or a descriptor outstanding.
``active_stable_while_busy``    Calendar and limits do not change during a switch before the
                                install.
``no_shadow_write_while_busy``  The shadow tables do not change during a switch.
``stop_only_while_busy``        No port is stopped outside a switch.
``sync_only_for_stopped_ports`` A switch sync request names a stopped port.
``scan_done_while_scanning``    ``i_switch_scan_done`` comes only in the scan.
``done_after_install``          ``i_switch_done`` comes only after the install.
``install_one_cycle``           The install lasts one cycle.
=============================== ============================================================

The top-level tests ``layout_nochange``, ``layout_busy`` and ``layout_switch``
run switches under traffic. Until the scheduler takes its side of the switch,
``stm_top`` answers the scan with no ports one cycle later and the install with
done one cycle later, so a switch moves no group.

Soft reset
----------

The pacer has no restart input. ``o_quiet`` is high while no port has a
reserved credit, that is while every offered pick has come back, and the
register block waits for it before the restart. Because of this, no
reservation is lost, and the limits, the sent and consumed counts and the
calendar are kept.
