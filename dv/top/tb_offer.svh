  // ---------------------------------------------------------------------------
  // Offers and ticket requests at one per cycle

  localparam int OFFER_LIMIT = 64;
  localparam int OFFER_LEN = 64;
  localparam int OFFER_FILL_FLOWS = 16;
  localparam logic [RATE_W-1:0] OFFER_COMMITTED = RATE_W'(64'd2147483648);
  localparam int OFFER_BURST = 20000;

  // Arrivals of the light port, one request of its flow every offer_gap cycles
  int offer_gap = 0;
  int offer_flow = 0;

  always @(posedge clk) begin
    if (rst_n && offer_gap > 0 && cycle % offer_gap == 0) parser_script.push_back(offer_flow);
  end

  // Sends per cycle over a window, with progress at each quarter
  task automatic offer_window(input string name, input int cycles, output real rate);
    longint start_cycle = cycle;
    longint start_sends = sends_seen;
    longint start_releases = releases_seen;
    for (int quarter = 1; quarter <= 4; quarter++) begin
      wait_cycles(cycles / 4);
      note($sformatf("%s: window %0d%%, %0d sent", name, 25 * quarter, sends_seen - start_sends));
    end
    rate = real'(sends_seen - start_sends) / real'(cycle - start_cycle);
    measure($sformatf("%s_sends_per_cycle", name), rate);
    measure($sformatf("%s_releases_per_cycle", name), real'(releases_seen - start_releases) / real'(cycle - start_cycle));
    if (rate < FULL_RATE_MIN)
      fail($sformatf("%s: %0.4f sends per cycle over %0d cycles from cycle %0d, expected at least %0.3f", name, rate,
                     cycle - start_cycle, start_cycle, FULL_RATE_MIN));
  endtask

  // Queue descriptors of 64 bytes in one queue while every port is held
  task automatic offer_fill(input int queue, input int count);
    traffic_defaults();
    pick_flows(OFFER_FILL_FLOWS);
    latency_fixed = 4;
    engine_by_flow = 1'b1;
    fixed_len = OFFER_LEN;
    hold_ports();
    note($sformatf("filling queue %0d with %0d descriptors", queue, count));
    traffic_queues.push_back(queue);
    run_tickets(count);
    wait_completions_done();
  endtask

  // A light port in the even calendar slots beside a backlogged port in the odd ones
  task automatic test_offer_light_port();
    int light_port = 0;
    int heavy_port = 1;
    int light_queue = 0;
    int heavy_queue = 16;
    int gaps[$] = '{4, 3, 6, 12};
    watchdog_cycles = 120000;
    start_block();

    note("port 0 in the even slots, port 1 in the odd slots");
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) set_calendar(slot, (slot % 2 == 0) ? light_port : heavy_port);
    offer_flow = 100;

    foreach (gaps[phase]) begin
      real rate;
      longint light_start;
      string name = $sformatf("light_gap%0d", gaps[phase]);
      offer_fill(heavy_queue, 3000);

      // Complete the light port's arrivals 3 cycles after their response, because the
      // engines' wheel adds 2 cycles to the delay
      latency_fixed = 1;
      traffic_queues.delete();
      traffic_queues.push_back(light_queue);
      set_port_limit(heavy_port, OFFER_LIMIT);
      set_port_limit(light_port, OFFER_LIMIT);
      note($sformatf("one arrival on port %0d every %0d cycles", light_port, gaps[phase]));
      offer_gap = gaps[phase];
      wait_cycles(200);
      light_start = port_sends[light_port];
      offer_window(name, 2000, rate);
      measure($sformatf("%s_light_sends_per_cycle", name), real'(port_sends[light_port] - light_start) / 2000.0);
      offer_gap = 0;
      drain(name);
    end
    check_counters();
    check_pool();
  endtask

  // 2x100G and 8x25G, with the 25G ports backlogged and the 100G ports nearly empty
  task automatic test_offer_mixed_layout();
    real rate;
    watchdog_cycles = 120000;
    start_block();
    traffic_defaults();
    hold_ports();

    note("ports 0 and 1 in alternate even slots, ports 2 to 9 in the odd slots");
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) set_calendar(slot, (slot % 2 == 0) ? (slot / 2) % 2 : 2 + slot / 2);
    note("256 groups over ports 0 to 9");
    for (int group = 0; group < GROUPS; group++) set_group(group, ARB_DWRR, group % 10, 0, QUANTUM_MIN);

    pick_flows(256);
    latency_fixed = 30;
    engine_by_flow = 1'b1;
    note("8,000 descriptors of random queues and lengths");
    run_tickets(8000);
    wait_completions_done();

    open_ports(OFFER_LIMIT);
    parser_on = 1'b1;
    wait_cycles(500);
    offer_window("mixed_layout", 10000, rate);
    for (int port = 0; port < 10; port++) measure($sformatf("mixed_layout_port%0d_sends", port), real'(port_sends[port]));
    parser_on = 1'b0;
    drain("mixed layout");
    check_counters();
    check_pool();
  endtask

  // One child of a shaped parent, whose committed bucket of 32 bytes per cycle
  // turns it green and red in turn while it sends 64 bytes per cycle
  task automatic offer_shaped(input bit group_level);
    real rate;
    string name = group_level ? "shaped_group" : "shaped_port";
    watchdog_cycles = 60000;
    start_block();
    if (group_level) begin
      note("group 0 shaped with queue 0 at a committed 32 bytes per cycle");
      set_group(0, ARB_SHAPED, 0, 0, QUANTUM_MIN);
      set_shape(LEVEL_QUEUE, 0, 1'b0, OFFER_COMMITTED, OFFER_BURST);
    end else begin
      note("port 0 shaped with group 0 at a committed 32 bytes per cycle");
      set_port_mode(0, ARB_SHAPED);
      set_shape(LEVEL_GROUP, 0, 1'b0, OFFER_COMMITTED, OFFER_BURST);
    end
    offer_fill(0, 4000);
    set_port_limit(0, OFFER_LIMIT);

    // Start after the burst is used up, about 625 cycles, and end before the queue empties
    wait_cycles(700);
    offer_window(name, 2500, rate);
    drain(name);
    check_counters();
    check_pool();
  endtask

  task automatic test_offer_shaped_port();
    offer_shaped(1'b0);
  endtask

  task automatic test_offer_shaped_group();
    offer_shaped(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Ticket port with flows that time out

  localparam int DEAD_FLOWS = 40;
  localparam int READY_RELEASE_LAG = 4;

  // The ready watch bounds the ROB's occupancy from above by the requests taken, less the
  // live flow's releases and the timeouts that the model is sure of. A skip of the live
  // flow counts as held until a later ticket of the flow is released, and both counts are
  // taken a few cycles late.
  bit ready_watch = 1'b0;
  int live_flow = 0;
  int dead_flows[$];
  longint ready_transfers = 0;
  longint live_released = 0;
  longint released_at[$];
  int live_last_ticket = -1;
  longint ready_low_cycles = 0;
  longint ready_low_unexplained = 0;
  longint ready_low_run = 0;
  longint ready_low_worst = 0;
  longint rob_bound_worst = 0;
  longint last_waited_cycle = -10;
  int waited_before = 0;

  always @(posedge clk) begin
    if (rst_n && ready_watch) begin
      longint bound;
      longint released;

      // Count the live flow's releases in ticket order
      if (enq_valid && enq_ready && packet.exists(enq_desc.ptr) && packet[enq_desc.ptr].flow == live_flow) begin
        automatic int ticket = packet[enq_desc.ptr].ticket;
        if (live_last_ticket < 0) live_released += ticket + 1;
        else live_released += (ticket - live_last_ticket + TICKET_SPACE) % TICKET_SPACE;
        live_last_ticket = ticket;
      end
      released_at.push_back(live_released + longint'(timeout_model.timeouts));
      if (released_at.size() > READY_RELEASE_LAG) void'(released_at.pop_front());
      released = released_at[0];

      if (waited_responses != waited_before) begin
        waited_before = waited_responses;
        last_waited_cycle = cycle;
      end

      bound = ready_transfers - released;
      if (bound > rob_bound_worst) rob_bound_worst = bound;
      if (tkt_ready !== 1'b1) begin
        ready_low_cycles++;
        if (deferred_count == 0 && cycle > last_waited_cycle + 1 && longint'(ROB_ENTRIES) - bound >= 4) begin
          ready_low_unexplained++;
          ready_low_run++;
          if (ready_low_run > ready_low_worst) ready_low_worst = ready_low_run;
          if (ready_low_run == 1)
            fail($sformatf("o_tkt_ready low with no request waiting and at most %0d of %0d ROB entries in use, expected high",
                           bound, ROB_ENTRIES));
        end
      end else begin
        ready_low_run = 0;
      end
      if (tkt_valid && tkt_ready === 1'b1) ready_transfers++;
    end
  end

  // Back-to-back requests, one in eight for 40 flows whose tickets all time out
  task automatic test_ticket_dead_flows();
    int lifetime;
    longint start_cycle;
    longint start_tickets;
    real rate;
    watchdog_cycles = 80000;
    start_block();
    traffic_defaults();

    lifetime = $urandom_range(3000, 300);
    note($sformatf("TIMEOUT 64, ENGINE_LIFETIME %0d", lifetime));
    timeout_mode = 1'b1;
    lost_ticket.delete();
    lost_flows.delete();
    timeout_model.timeout = 64;
    timeout_model.engine_lifetime = lifetime;
    timeout_model.hold_slack = 64 / 16 + 16;
    reg_write(REG_TIMEOUT, 64);
    reg_write(REG_ENGINE_LIFETIME, lifetime);

    // Complete the live flow 4 cycles after each response, 2 of them in the engines' wheel
    latency_fixed = 2;
    engine_by_flow = 1'b1;
    skip_percent = 50;
    fixed_len = OFFER_LEN;

    // Draw the flows at random, so that the seeds cover different places in the flow RAM
    live_flow = $urandom_range(FLOWS - 1, 0);
    dead_flows.delete();
    while (dead_flows.size() < DEAD_FLOWS) begin
      int flow = $urandom_range(FLOWS - 1, 0);
      if (flow != live_flow && !listed(flow, dead_flows)) dead_flows.push_back(flow);
    end
    note($sformatf("live flow %0d, %0d dead flows", live_flow, DEAD_FLOWS));
    repeat (7 * DEAD_FLOWS) parser_flows.push_back(live_flow);
    foreach (dead_flows[index]) begin
      parser_flows.push_back(dead_flows[index]);
      manual_flow[dead_flows[index]] = 1'b1;
    end

    note("6,000 cycles of requests");
    ready_watch = 1'b1;
    start_cycle = cycle;
    start_tickets = tickets_sent;
    parser_on = 1'b1;
    while (cycle - start_cycle < 6000) begin
      @(posedge clk);
      while (held_items.size() != 0) begin
        item_t item = held_items.pop_front();
        lose_ticket(item.flow, item.ticket);
      end
      if ((cycle - start_cycle) % 1500 == 0)
        note($sformatf("%0d tickets, %0d releases, ready low %0d cycles, %0d unexplained", tickets_sent - start_tickets,
                       releases_seen, ready_low_cycles, ready_low_unexplained));
    end
    parser_on = 1'b0;
    rate = real'(tickets_sent - start_tickets) / real'(cycle - start_cycle);
    ready_watch = 1'b0;
    measure("dead_flows_requests_per_cycle", rate);
    measure("dead_flows_ready_low_cycles", real'(ready_low_cycles));
    measure("dead_flows_ready_low_unexplained", real'(ready_low_unexplained));
    measure("dead_flows_ready_low_longest", real'(ready_low_worst));
    measure("dead_flows_rob_bound_worst", real'(rob_bound_worst));
    if (rate < FULL_RATE_MIN) fail($sformatf("%0.4f ticket requests per cycle, expected at least %0.3f", rate, FULL_RATE_MIN));

    `WAIT_FOR(pending_rsp.size() == 0 && !tkt_valid, 2000, "the last responses")
    while (held_items.size() != 0) begin
      item_t item = held_items.pop_front();
      lose_ticket(item.flow, item.ticket);
    end
    wait_timeouts_applied(8 * lifetime + 4000);
    reg_expect(REG_CNT_TIMEOUTS, timeout_model.timeouts, "CNT_TIMEOUTS");
    drain("dead flows");
    check_counters();
    check_pool();
  endtask
