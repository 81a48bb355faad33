  // ---------------------------------------------------------------------------
  // Timed-out tickets across a soft reset

  localparam int HOLD_TIMEOUT = 64;
  localparam int HOLD_LIFETIME = 24000;
  localparam int HOLD_FLOW = 300;
  localparam int HOLD_BEFORE = 5;

  // Watch for the answer to the reissue of the held ticket and for its releases
  bit hold_watch = 1'b0;
  logic [TICKET_W-1:0] hold_ticket;
  longint hold_earliest = 0;
  longint hold_answer = -1;
  int unsigned hold_released[$];

  always @(posedge clk) begin
    if (rst_n && hold_watch) begin
      if (tkt_rsp_valid && int'(tkt_rsp_flow) == HOLD_FLOW && tkt_rsp_ticket == hold_ticket && hold_answer < 0) begin
        hold_answer = cycle;
        if (cycle < hold_earliest) begin
          fail($sformatf("flow %0d reissued ticket %0d at cycle %0d, expected no earlier than cycle %0d", HOLD_FLOW,
                         hold_ticket, cycle, hold_earliest));
        end else begin
          // Drop the range from the model at the answer, which shows that the hold has ended.
          // The model would otherwise wait for the latest end, and the new ticket would reach
          // its engine after TIMEOUT and time out.
          automatic int index = timeout_model.find_range(HOLD_FLOW, hold_ticket);
          if (index >= 0) timeout_model.ranges.delete(index);
        end
      end
      if (enq_valid && enq_ready && packet.exists(enq_desc.ptr) && packet[enq_desc.ptr].flow == HOLD_FLOW &&
          TICKET_W'(packet[enq_desc.ptr].ticket) == hold_ticket)
        hold_released.push_back(enq_desc.ptr);
    end
  end

  // A ticket times out, a soft reset follows, and the flow comes round to the same
  // number while the old completion is still within the engine's lifetime
  task automatic test_soft_hold();
    item_t items[$];
    item_t old_item;
    item_t new_item;
    longint issued;
    longint target;
    longint next_report;
    longint request_cycle;
    bit found = 1'b0;
    watchdog_cycles = 100000;
    start_block();
    traffic_defaults();

    note($sformatf("TIMEOUT %0d, ENGINE_LIFETIME %0d", HOLD_TIMEOUT, HOLD_LIFETIME));
    timeout_mode = 1'b1;
    lost_ticket.delete();
    lost_flows.delete();
    timeout_model.timeout = HOLD_TIMEOUT;
    timeout_model.engine_lifetime = HOLD_LIFETIME;
    timeout_model.hold_slack = HOLD_TIMEOUT / 16 + 16;
    reg_write(REG_TIMEOUT, HOLD_TIMEOUT);
    reg_write(REG_ENGINE_LIFETIME, HOLD_LIFETIME);

    // Use no delay of its own, because the engines' wheel alone completes a ticket 2
    // cycles after its response
    latency_fixed = 0;
    engine_by_flow = 1'b1;
    fixed_len = 64;

    // Issue a few tickets, then hold one back until it times out
    repeat (HOLD_BEFORE) parser_script.push_back(HOLD_FLOW);
    wait_completions_done();
    manual_flow[HOLD_FLOW] = 1'b1;
    parser_script.push_back(HOLD_FLOW);
    take_flow_held(HOLD_FLOW, 1, items);
    manual_flow.delete(HOLD_FLOW);
    old_item = items[0];
    hold_ticket = old_item.ticket;
    issued = cycle - timeout_model.age(HOLD_FLOW, hold_ticket, cycle);
    note($sformatf("flow %0d ticket %0d issued at cycle %0d and held back", HOLD_FLOW, hold_ticket, issued));
    lose_ticket(HOLD_FLOW, hold_ticket);
    wait_timeouts_applied();
    reg_expect(REG_CNT_TIMEOUTS, 1, "CNT_TIMEOUTS after the timeout");
    check_log(REG_TIMEOUT_LOG, timeout_model.timeout_log, "TIMEOUT_LOG");

    // The hold starts at the timeout, no earlier than TIMEOUT after the issue
    hold_earliest = issued + HOLD_TIMEOUT + HOLD_LIFETIME;
    soft_reset_run("a timed-out ticket held");

    note("4,095 tickets, each completed 2 cycles after its response");
    hold_watch = 1'b1;
    target = tickets_sent + TICKET_SPACE;
    repeat (TICKET_SPACE) parser_script.push_back(HOLD_FLOW);
    next_report = tickets_sent + 1024;
    while (tickets_sent < target) begin
      @(posedge clk);
      if (tickets_sent >= next_report) begin
        note($sformatf("%0d tickets left", target - tickets_sent));
        next_report += 1024;
      end
    end
    request_cycle = cycle;
    note($sformatf("request for ticket %0d taken, the old completion follows", hold_ticket));

    // The old completion five cycles after the request is late
    send_late(old_item, request_cycle + 5);
    `WAIT_FOR(direct_items.size() == 0 && !cpl_valid, 100, "the old completion")
    wait_cycles(40);
    reg_expect(REG_CNT_LATE, 1, "CNT_LATE after the old completion");
    reg_expect(REG_CNT_COMPLETIONS, order_model.cnt.completions, "CNT_COMPLETIONS after the old completion");
    check_log(REG_LATE_LOG, timeout_model.late_log, "LATE_LOG");
    if (hold_released.size() != 0)
      fail($sformatf("ticket %0d released pointer %0d before its reissue was answered", hold_ticket, hold_released[0]));

    note("waiting for the end of the hold");
    `WAIT_FOR(hold_answer >= 0, 2 * HOLD_LIFETIME, $sformatf("the answer for ticket %0d", hold_ticket))
    measure("soft_hold_wait_cycles", real'(hold_answer - request_cycle));
    `WAIT_FOR(pending_rsp.size() == 0 && model_issue_pending.size() == 0, 4 * HOLD_TIMEOUT + 2 * HOLD_LIFETIME,
              "the model's issue of the reissued ticket")
    wait_completions_done();

    // The new ticket's own descriptor is released, and the old one never
    foreach (packet[pointer]) begin
      if (packet[pointer].flow == HOLD_FLOW && TICKET_W'(packet[pointer].ticket) == hold_ticket &&
          pointer != old_item.desc.ptr) begin
        new_item.desc = packet[pointer].desc;
        found = 1'b1;
      end
    end
    if (!found) fail($sformatf("no descriptor of the reissued ticket %0d", hold_ticket));
    else if (hold_released.size() != 1 || hold_released[0] != new_item.desc.ptr)
      fail($sformatf("ticket %0d released %0d descriptors, first pointer %0d, expected pointer %0d once", hold_ticket,
                     hold_released.size(), (hold_released.size() != 0) ? hold_released[0] : 0, new_item.desc.ptr));
    if (packet[old_item.desc.ptr].released) fail($sformatf("the old descriptor of ticket %0d was released", hold_ticket));
    hold_watch = 1'b0;

    drain("soft hold");
    check_counters();
    check_pool();
  endtask
