  // ---------------------------------------------------------------------------
  // Tickets outstanding at a soft reset

  localparam int OUTSTANDING_TIMEOUT = 4096;
  localparam int OUTSTANDING_LIFETIME = 24000;
  localparam int OUTSTANDING_RESET_WITHIN = 300;
  localparam int OUTSTANDING_CPL_DELAY = 5;

  // Flows with tickets outstanding at the soft reset, with the first and the count of
  // their old numbers
  int outstanding_flows[$];
  logic [TICKET_W-1:0] outstanding_first[$];
  int outstanding_count[$];
  longint outstanding_issued[$];
  longint outstanding_answer[$];
  bit outstanding_watch = 1'b0;
  bit outstanding_reissue = 1'b0;
  bit outstanding_old_done = 1'b0;
  longint outstanding_request = -1;
  int unsigned outstanding_released[$];

  function automatic int outstanding_index(input int flow);
    foreach (outstanding_flows[index]) if (outstanding_flows[index] == flow) return index;
    return -1;
  endfunction

  function automatic bit outstanding_number(input int flow, input logic [TICKET_W-1:0] ticket);
    int index = outstanding_index(flow);
    if (index < 0) return 1'b0;
    return ticket_distance(outstanding_first[index], ticket) < outstanding_count[index];
  endfunction

  always @(posedge clk) begin
    if (rst_n && outstanding_watch) begin
      // Note the first reissue request and each flow's first reissue answer
      if (outstanding_reissue && outstanding_request < 0 && tkt_valid && tkt_ready === 1'b1 &&
          outstanding_index(int'(tkt_flow)) >= 0)
        outstanding_request = cycle;
      if (outstanding_reissue && tkt_rsp_valid) begin
        automatic int index = outstanding_index(int'(tkt_rsp_flow));
        if (index >= 0 && tkt_rsp_ticket == outstanding_first[index] && outstanding_answer[index] < 0)
          outstanding_answer[index] = cycle;
      end

      // Drop a flow's old numbers from the model once the flow is answered and every old
      // completion has been judged against them
      if (outstanding_old_done) begin
        foreach (outstanding_flows[index]) begin
          if (outstanding_answer[index] >= 0) begin
            automatic int found = timeout_model.find_range(outstanding_flows[index], outstanding_first[index]);
            if (found >= 0) timeout_model.ranges.delete(found);
          end
        end
      end

      // Collect the releases of the old numbers
      if (enq_valid && enq_ready && packet.exists(enq_desc.ptr) &&
          outstanding_number(packet[enq_desc.ptr].flow, TICKET_W'(packet[enq_desc.ptr].ticket)))
        outstanding_released.push_back(enq_desc.ptr);
    end
  end

  // Flows hold tickets that are outstanding, not expired, at a soft reset. Each flow then
  // comes round to its old numbers, and the old completions follow the first reissue
  // request while the engine may still send them.
  task automatic soft_outstanding_run(input string name, input int flow_count, input int most_per_flow);
    item_t old_items[$];
    longint old_issued[$];
    item_t new_items[$];
    item_t items[$];
    longint first_issue = -1;
    longint reset_at;
    longint target;
    longint next_report;
    longint phase_tickets = 0;
    int old_total = 0;
    logic [31:0] late_start;
    logic [31:0] completions_start;
    logic [31:0] duplicates_start;
    logic [31:0] window_start;
    logic [31:0] value;
    bit waited;
    watchdog_cycles = 200000;
    start_block();
    traffic_defaults();

    note($sformatf("TIMEOUT %0d, ENGINE_LIFETIME %0d", OUTSTANDING_TIMEOUT, OUTSTANDING_LIFETIME));
    timeout_mode = 1'b1;
    lost_ticket.delete();
    lost_flows.delete();
    timeout_model.timeout = OUTSTANDING_TIMEOUT;
    timeout_model.engine_lifetime = OUTSTANDING_LIFETIME;
    timeout_model.hold_slack = OUTSTANDING_TIMEOUT / 16 + 16;
    reg_write(REG_TIMEOUT, OUTSTANDING_TIMEOUT);
    reg_write(REG_ENGINE_LIFETIME, OUTSTANDING_LIFETIME);

    // Complete every other ticket 2 cycles after its response, in the engines' wheel
    latency_fixed = 0;
    engine_by_flow = 1'b1;
    fixed_len = 64;

    // Draw the flows and start each at a few tickets past 0
    outstanding_flows.delete();
    outstanding_first.delete();
    outstanding_count.delete();
    outstanding_issued.delete();
    outstanding_answer.delete();
    outstanding_released.delete();
    while (outstanding_flows.size() < flow_count) begin
      outstanding_flows.push_back(random_flow_not_in(outstanding_flows));
      outstanding_count.push_back($urandom_range(most_per_flow, 1));
      outstanding_answer.push_back(-1);
    end
    foreach (outstanding_flows[index]) repeat ($urandom_range(20, 1)) parser_script.push_back(outstanding_flows[index]);
    wait_completions_done();

    // Hold the old tickets back
    foreach (outstanding_flows[index]) begin
      manual_flow[outstanding_flows[index]] = 1'b1;
      repeat (outstanding_count[index]) parser_script.push_back(outstanding_flows[index]);
    end
    foreach (outstanding_flows[index]) begin
      automatic int flow = outstanding_flows[index];
      automatic longint issued;
      take_flow_held(flow, outstanding_count[index], items);
      outstanding_first.push_back(items[0].ticket);
      issued = cycle - timeout_model.age(flow, items[0].ticket, cycle);
      outstanding_issued.push_back(issued);
      if (first_issue < 0 || issued < first_issue) first_issue = issued;
      note($sformatf("flow %0d tickets %0d to %0d issued from cycle %0d and held back", flow, items[0].ticket,
                     ticket_add(items[0].ticket, outstanding_count[index] - 1), issued));
      foreach (items[position]) begin
        old_items.push_back(items[position]);
        old_issued.push_back(cycle - timeout_model.age(flow, items[position].ticket, cycle));
      end
      old_total += outstanding_count[index];
    end

    // Soft reset before any old ticket can expire
    wait_cycles($urandom_range(150, 0));
    reset_at = cycle;
    measure($sformatf("%s_reset_after_issue", name), real'(reset_at - first_issue));
    if (reset_at - first_issue > OUTSTANDING_RESET_WITHIN - 40)
      fail($sformatf("soft reset written %0d cycles after the first old issue, expected under %0d", reset_at - first_issue,
                     OUTSTANDING_RESET_WITHIN - 40));
    soft_reset_run($sformatf("%0d tickets outstanding", old_total));
    reg_expect(REG_CNT_TIMEOUTS, 0, "CNT_TIMEOUTS after the soft reset");

    // The specification rejects completions of tickets issued before the soft reset as late,
    // and an engine may send them until ENGINE_LIFETIME after their expiry. The model
    // therefore holds each flow's old numbers as a range that joined at the latest expiry.
    foreach (outstanding_flows[index]) begin
      automatic longint latest_issue = -1;
      automatic ref_hold_range range;
      foreach (old_items[position])
        if (old_items[position].flow == outstanding_flows[index] && old_issued[position] > latest_issue)
          latest_issue = old_issued[position];
      range = new(outstanding_flows[index], outstanding_first[index], latest_issue + OUTSTANDING_TIMEOUT * 17 / 16);
      range.last = ticket_add(outstanding_first[index], outstanding_count[index] - 1);
      timeout_model.ranges.push_back(range);
    end

    // Bring every flow round to its old numbers, the flows in turn
    foreach (outstanding_flows[index]) manual_flow.delete(outstanding_flows[index]);
    outstanding_watch = 1'b1;
    for (int step = 0; step < TICKET_SPACE; step++) begin
      foreach (outstanding_flows[index]) begin
        if (step < TICKET_SPACE - outstanding_count[index]) begin
          parser_script.push_back(outstanding_flows[index]);
          phase_tickets++;
        end
      end
    end
    note($sformatf("%0d tickets, each completed 2 cycles after its response", phase_tickets));
    target = tickets_sent + phase_tickets;
    next_report = tickets_sent + 2048;
    while (tickets_sent < target) begin
      @(posedge clk);
      if (tickets_sent >= next_report) begin
        note($sformatf("%0d tickets left", target - tickets_sent));
        next_report += 2048;
      end
    end
    wait_completions_done();
    foreach (outstanding_flows[index]) begin
      automatic ref_flow state = timeout_model.order.get(outstanding_flows[index]);
      if (state.next_ticket != outstanding_first[index])
        fail($sformatf("flow %0d is at ticket %0d in the model, expected %0d", outstanding_flows[index],
                       state.next_ticket, outstanding_first[index]));
      manual_flow[outstanding_flows[index]] = 1'b1;
    end
    wait_cycles(40);
    reg_read(REG_CNT_LATE, late_start);
    reg_read(REG_CNT_COMPLETIONS, completions_start);
    reg_read(REG_CNT_DUPLICATES, duplicates_start);
    reg_read(REG_CNT_OUT_OF_WINDOW, window_start);
    reg_expect(REG_CNT_COMPLETIONS, order_model.cnt.completions, "CNT_COMPLETIONS before the reissue");

    // Request the old numbers again, and send the old completions 5 cycles after the first
    note("requests for the old numbers, the old completions follow");
    outstanding_request = -1;
    outstanding_reissue = 1'b1;
    foreach (outstanding_flows[index]) repeat (outstanding_count[index]) parser_script.push_back(outstanding_flows[index]);
    `WAIT_FOR(outstanding_request >= 0, 200, "the first request for an old number")
    measure($sformatf("%s_reissue_after_issue", name), real'(outstanding_request - first_issue));
    foreach (old_items[position]) send_late(old_items[position], outstanding_request + OUTSTANDING_CPL_DELAY + position);
    `WAIT_FOR(direct_items.size() == 0 && !cpl_valid, 200 + old_total, "the old completions")
    outstanding_old_done = 1'b1;
    wait_cycles(40);

    // The old completions are late, and none is accepted
    reg_read(REG_CNT_LATE, value);
    measure($sformatf("%s_late_added", name), real'(value - late_start));
    if (value - late_start != 32'(old_total))
      fail($sformatf("CNT_LATE rose by %0d for the %0d old completions, expected %0d", value - late_start, old_total,
                     old_total));
    reg_read(REG_CNT_COMPLETIONS, value);
    measure($sformatf("%s_completions_added", name), real'(value - completions_start));
    if (value != completions_start)
      fail($sformatf("CNT_COMPLETIONS rose by %0d for the old completions, expected 0", value - completions_start));
    reg_expect(REG_CNT_DUPLICATES, duplicates_start, "CNT_DUPLICATES after the old completions");
    reg_expect(REG_CNT_OUT_OF_WINDOW, window_start, "CNT_OUT_OF_WINDOW after the old completions");
    reg_expect(REG_CNT_LATE, order_model.cnt.late, "CNT_LATE against the model");
    check_log(REG_LATE_LOG, timeout_model.late_log, "LATE_LOG");
    if (outstanding_released.size() != 0)
      fail($sformatf("pointer %0d released for an old number before its new completion", outstanding_released[0]));

    // Either the old numbers were issued at once, or they waited until the old completions
    // could no longer come
    `WAIT_FOR(pending_rsp.size() == 0 && model_issue_pending.size() == 0,
              4 * OUTSTANDING_TIMEOUT + 2 * OUTSTANDING_LIFETIME, "the answers for the old numbers")
    waited = 1'b0;
    foreach (outstanding_flows[index])
      if (outstanding_answer[index] > outstanding_request + TICKET_LATENCY + old_total) waited = 1'b1;
    foreach (outstanding_flows[index]) begin
      automatic longint earliest = outstanding_issued[index] + OUTSTANDING_TIMEOUT + OUTSTANDING_LIFETIME;
      if (outstanding_answer[index] < 0) begin
        fail($sformatf("flow %0d was never answered ticket %0d", outstanding_flows[index], outstanding_first[index]));
        continue;
      end
      measure($sformatf("%s_flow%0d_answer_after_issue", name, index),
              real'(outstanding_answer[index] - outstanding_issued[index]));
      if (waited && outstanding_answer[index] < earliest)
        fail($sformatf("flow %0d ticket %0d answered at cycle %0d after a wait, while its old completion may come until cycle %0d",
                       outstanding_flows[index], outstanding_first[index], outstanding_answer[index], earliest));
    end
    note(waited ? "the requests for the old numbers waited" : "the old numbers were issued at once");
    measure($sformatf("%s_reissue_waited", name), real'(waited));

    // Complete the new tickets
    foreach (outstanding_flows[index]) begin
      take_flow_held(outstanding_flows[index], outstanding_count[index], items);
      foreach (items[position]) new_items.push_back(items[position]);
      manual_flow.delete(outstanding_flows[index]);
    end
    foreach (new_items[position]) complete_at(new_items[position], cycle + 1 + position);
    wait_completions_done();

    // Each new ticket releases its own descriptor once, and no old descriptor leaves
    foreach (new_items[position]) begin
      automatic int copies = 0;
      foreach (outstanding_released[released]) if (outstanding_released[released] == new_items[position].desc.ptr) copies++;
      if (copies != 1)
        fail($sformatf("flow %0d ticket %0d released its new pointer %0d %0d times, expected once", new_items[position].flow,
                       new_items[position].ticket, new_items[position].desc.ptr, copies));
    end
    if (outstanding_released.size() != new_items.size())
      fail($sformatf("%0d releases for the old numbers, expected %0d", outstanding_released.size(), new_items.size()));
    outstanding_watch = 1'b0;
    outstanding_reissue = 1'b0;

    drain(name);
    foreach (old_items[position]) begin
      if (packet[old_items[position].desc.ptr].released || packet[old_items[position].desc.ptr].sent)
        fail($sformatf("the old descriptor of flow %0d ticket %0d (pointer %0d) was released", old_items[position].flow,
                       old_items[position].ticket, old_items[position].desc.ptr));
    end
    foreach (new_items[position]) begin
      if (!packet[new_items[position].desc.ptr].sent)
        fail($sformatf("the new descriptor of flow %0d ticket %0d (pointer %0d) never reached the egress",
                       new_items[position].flow, new_items[position].ticket, new_items[position].desc.ptr));
    end
    check_counters();
    check_pool();
  endtask

  task automatic test_soft_outstanding();
    soft_outstanding_run("soft_outstanding", 1, 1);
  endtask

  task automatic test_soft_outstanding_flows();
    soft_outstanding_run("soft_outstanding_flows", 3, 3);
  endtask

  // ---------------------------------------------------------------------------
  // Ticket port with dead flows in the live flow's bank

  localparam int BANK_TIMEOUT = 64;
  localparam int BANK_WINDOW = 6000;
  localparam int BANK_SKIP_WITHIN = 8;
  localparam int BANK_SKIP_SPACING = 4;
  localparam int BANK_COUNTER_TRAIL = 16;

  // Every dead ticket is skipped within 17/16 TIMEOUT + 8 cycles of its request, later
  // ones 4 cycles apart at worst, and the live flow's tickets release within a few cycles
  // of their completion at one per cycle. The ROB therefore holds little more than the
  // requests of the last 100 cycles, and the bench's bound must stay below this limit.
  localparam int BANK_ROB_LIMIT = 256;

  bit bank_watch = 1'b0;
  longint bank_issued[$];
  longint bank_skip_due[$];
  longint bank_ready_low = 0;
  longint bank_ready_low_unexplained = 0;
  int bank_counter_reads = 0;
  int bank_margin_late = 1 << 30;
  int bank_margin_early = 1 << 30;

  always @(posedge clk) begin
    if (rst_n && bank_watch) begin
      // Lose every dead ticket at its response
      while (held_items.size() != 0) begin
        automatic item_t item = held_items.pop_front();
        lose_ticket(item.flow, item.ticket);
      end

      // Note the request of each dead ticket and the latest cycle of its skip
      if (tkt_valid && tkt_ready === 1'b1 && listed(int'(tkt_flow), dead_flows)) begin
        automatic longint due = cycle + BANK_TIMEOUT * 17 / 16 + BANK_SKIP_WITHIN;
        if (bank_skip_due.size() != 0 && due < bank_skip_due[$] + BANK_SKIP_SPACING)
          due = bank_skip_due[$] + BANK_SKIP_SPACING;
        bank_issued.push_back(cycle);
        bank_skip_due.push_back(due);
      end

      // Ready may be low only while a request waits, since no FLOW command is issued
      if (tkt_ready !== 1'b1) begin
        bank_ready_low++;
        if (deferred_count == 0 && cycle > last_waited_cycle + 1) begin
          bank_ready_low_unexplained++;
          if (bank_ready_low_unexplained <= 3)
            fail($sformatf("o_tkt_ready low with no request waiting and no FLOW command, expected high"));
        end
      end
    end
  end

  // Dead tickets requested by the cycle, counted from the start
  function automatic int bank_count_until(input longint list[$], input longint last);
    int count = 0;
    foreach (list[index]) if (list[index] <= last) count++;
    return count;
  endfunction

  // Compare CNT_TIMEOUTS with the dead tickets that must and may have timed out by the read
  task automatic bank_check_timeouts(input logic [31:0] start_timeouts);
    longint asked = cycle;
    longint answered;
    logic [31:0] value;
    int most;
    int least;
    reg_read(REG_CNT_TIMEOUTS, value);
    answered = cycle;
    value -= start_timeouts;
    most = bank_count_until(bank_issued, answered - BANK_TIMEOUT);
    least = bank_count_until(bank_skip_due, asked - BANK_COUNTER_TRAIL - 1);
    bank_counter_reads++;

    // Keep the closest approach in cycles to either limit
    if (int'(value) < bank_skip_due.size() && bank_skip_due[value] - (asked - BANK_COUNTER_TRAIL - 1) < bank_margin_late)
      bank_margin_late = int'(bank_skip_due[value] - (asked - BANK_COUNTER_TRAIL - 1));
    if (value > 0 && int'(value) <= bank_issued.size() &&
        answered - BANK_TIMEOUT - bank_issued[value - 1] < bank_margin_early)
      bank_margin_early = int'(answered - BANK_TIMEOUT - bank_issued[value - 1]);
    if (int'(value) > most)
      fail($sformatf("CNT_TIMEOUTS counts %0d dead tickets by cycle %0d, but only %0d were requested %0d cycles before",
                     value, answered, most, BANK_TIMEOUT));
    if (int'(value) < least)
      fail($sformatf("CNT_TIMEOUTS counts %0d dead tickets at cycle %0d, expected at least %0d skipped by then", value,
                     asked, least));
  endtask

  // Back-to-back requests, one in eight for 40 dead flows that share two nibbles' worth
  // of the live flow's id, so they fall in its bank of the per-flow RAMs
  task automatic test_ticket_dead_bank();
    int lifetime;
    int candidates[$];
    int masks[3] = '{12'h011, 12'h101, 12'h110};
    longint start_cycle;
    longint start_tickets;
    logic [31:0] start_timeouts;
    real rate;
    watchdog_cycles = 80000;
    start_block();
    traffic_defaults();

    lifetime = $urandom_range(3000, 300);
    note($sformatf("TIMEOUT %0d, ENGINE_LIFETIME %0d", BANK_TIMEOUT, lifetime));
    timeout_mode = 1'b1;
    lost_ticket.delete();
    lost_flows.delete();
    timeout_model.timeout = BANK_TIMEOUT;
    timeout_model.engine_lifetime = lifetime;
    timeout_model.hold_slack = BANK_TIMEOUT / 16 + 16;
    reg_write(REG_TIMEOUT, BANK_TIMEOUT);
    reg_write(REG_ENGINE_LIFETIME, lifetime);

    // Complete the live flow 4 cycles after each response, 2 of them in the engines' wheel
    latency_fixed = 2;
    engine_by_flow = 1'b1;
    skip_percent = 50;
    fixed_len = OFFER_LEN;
    traffic_queues.push_back($urandom_range(QUEUES - 1, 0));

    // Dead flows that differ from the live flow by one value in two of its nibbles
    live_flow = $urandom_range(FLOWS - 1, 0);
    foreach (masks[mask]) for (int step = 1; step < 16; step++) candidates.push_back(live_flow ^ (step * masks[mask]));
    candidates.shuffle();
    dead_flows.delete();
    repeat (DEAD_FLOWS) dead_flows.push_back(candidates.pop_front());
    note($sformatf("live flow 0x%03h, %0d dead flows from 0x%03h, queue %0d", live_flow, DEAD_FLOWS, dead_flows[0],
                   traffic_queues[0]));
    repeat (7 * DEAD_FLOWS) parser_flows.push_back(live_flow);
    foreach (dead_flows[index]) begin
      parser_flows.push_back(dead_flows[index]);
      manual_flow[dead_flows[index]] = 1'b1;
    end

    note("6,000 cycles of requests");
    reg_read(REG_CNT_TIMEOUTS, start_timeouts);
    ready_watch = 1'b1;
    bank_watch = 1'b1;
    start_cycle = cycle;
    start_tickets = tickets_sent;
    parser_on = 1'b1;
    while (cycle - start_cycle < BANK_WINDOW) begin
      longint previous = cycle;
      bank_check_timeouts(start_timeouts);
      if ((cycle - start_cycle) / 1500 != (previous - start_cycle) / 1500)
        note($sformatf("%0d tickets, %0d releases, %0d timeouts, ready low %0d cycles", tickets_sent - start_tickets,
                       releases_seen, timeout_model.timeouts, bank_ready_low));
    end
    parser_on = 1'b0;
    rate = real'(tickets_sent - start_tickets) / real'(cycle - start_cycle);
    ready_watch = 1'b0;
    measure("dead_bank_requests_per_cycle", rate);
    measure("dead_bank_ready_low_cycles", real'(bank_ready_low));
    measure("dead_bank_ready_low_unexplained", real'(bank_ready_low_unexplained));
    measure("dead_bank_rob_bound_worst", real'(rob_bound_worst));
    measure("dead_bank_dead_tickets", real'(bank_issued.size()));
    if (rate < FULL_RATE_MIN) fail($sformatf("%0.4f ticket requests per cycle, expected at least %0.3f", rate, FULL_RATE_MIN));
    if (rob_bound_worst > BANK_ROB_LIMIT)
      fail($sformatf("up to %0d ROB entries in use by the bench's bound, expected under %0d from the specified times",
                     rob_bound_worst, BANK_ROB_LIMIT));

    // Every dead ticket times out in its window
    `WAIT_FOR(pending_rsp.size() == 0 && !tkt_valid, 2000, "the last responses")
    repeat (8) bank_check_timeouts(start_timeouts);
    wait_cycles(BANK_TIMEOUT * 17 / 16 + BANK_SKIP_WITHIN + BANK_COUNTER_TRAIL + 4 * DEAD_FLOWS);
    bank_check_timeouts(start_timeouts);
    measure("dead_bank_counter_reads", real'(bank_counter_reads));
    measure("dead_bank_skip_deadline_margin_cycles", real'(bank_margin_late));
    measure("dead_bank_timeout_earliest_margin_cycles", real'(bank_margin_early));
    bank_watch = 1'b0;
    while (held_items.size() != 0) begin
      item_t item = held_items.pop_front();
      lose_ticket(item.flow, item.ticket);
    end
    wait_timeouts_applied(8 * lifetime + 4000);
    reg_expect(REG_CNT_TIMEOUTS, timeout_model.timeouts, "CNT_TIMEOUTS");
    if (timeout_model.timeouts != 32'(bank_issued.size()))
      fail($sformatf("the model timed out %0d of %0d dead tickets", timeout_model.timeouts, bank_issued.size()));
    drain("dead flows in one bank");
    check_counters();
    check_pool();
  endtask
