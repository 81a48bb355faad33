  // ---------------------------------------------------------------------------
  // Reset and initialization

  longint reset_end_cycle = 0;
  longint first_ready_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_ready_cycle = -1;
      if (tkt_ready || cpl_ready || axil_awready || axil_wready || axil_arready)
        fail("a port is ready while the block is in reset");
    end else begin
      if (first_ready_cycle < 0 && (tkt_ready || cpl_ready)) first_ready_cycle = cycle;
      if (first_ready_cycle < 0 && (deq_valid || sync_valid)) fail("dequeue or sync request during the sweep");
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Poll STATUS until the sweep ends, checking that no ready came early
  task automatic wait_init();
    logic [31:0] status;
    longint start = cycle;
    do begin
      longint asked = cycle;
      reg_read(REG_STATUS, status);
      if (!status[0] && first_ready_cycle >= 0 && first_ready_cycle + 4 < asked)
        fail($sformatf("ready at cycle %0d while STATUS.INIT_DONE still reads 0", first_ready_cycle));
      if (cycle - start > SWEEP_LIMIT + 2000) begin
        fail("STATUS.INIT_DONE never set");
        return;
      end
    end while (!status[0]);
    if (first_ready_cycle < 0) begin
      wait_cycles(8);
      if (first_ready_cycle < 0) fail("ticket and completion readies stay low after INIT_DONE");
    end
    if (first_ready_cycle - reset_end_cycle > SWEEP_LIMIT)
      fail($sformatf("initialization took %0d cycles", first_ready_cycle - reset_end_cycle));
  endtask

  task automatic start_block();
    rst_n <= 1'b0;
    wait_cycles(4);
    reset_models();
    rst_n <= 1'b1;
    reset_end_cycle = cycle + 1;
    wait_cycles(1);
    wait_init();
    note($sformatf("initialization done after %0d cycles", first_ready_cycle - reset_end_cycle));
  endtask

  // ---------------------------------------------------------------------------
  // Traffic helpers

  task automatic traffic_defaults();
    parser_on = 1'b0;
    parser_percent = 100;
    parser_flows.delete();
    parser_script.delete();
    manual_flow.delete();
    flow_paused.delete();
    latency_max = 900;
    latency_fixed = -1;
    engine_by_flow = 1'b0;
    skip_percent = 0;
    illegal_percent = 0;
    resend_percent = 0;
    out_of_window_percent = 0;
    cpl_idle_percent = 0;
    traffic_queues.delete();
    fixed_len = 0;
    desc_script_queue.delete();
    desc_script_len.delete();
    consume_percent = 100;
    lost_percent = 0;
    answer_lost_percent = 0;
    stall_toggle_permille = 0;
    return_gap = 0;
    for (int port = 0; port < PORTS; port++) port_frozen[port] = 1'b0;
  endtask

  function automatic bit listed(input int value, input int list[$]);
    foreach (list[index]) if (list[index] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Flows below 2048 are kept for directed use
  function automatic int random_flow_not_in(input int used[$]);
    int flow;
    do flow = $urandom_range(FLOWS - 1, 2048); while (listed(flow, used));
    return flow;
  endfunction

  task automatic pick_flows(input int count);
    parser_flows.delete();
    for (int index = 0; index < count; index++) parser_flows.push_back(random_flow_not_in(parser_flows));
  endtask

  task automatic run_tickets(input longint count);
    longint target = tickets_sent + count;
    longint step = count / 4;
    longint next_report = tickets_sent + step;
    parser_on = 1'b1;
    while (tickets_sent < target) begin
      @(posedge clk);
      if (step > 0 && tickets_sent >= next_report) begin
        note($sformatf("%0d tickets, %0d releases, %0d sent", tickets_sent, releases_seen, sends_seen));
        next_report += step;
      end
    end
    parser_on = 1'b0;
  endtask

  // Wait for a condition with a cycle limit
  `define WAIT_FOR(condition, limit, what) \
    begin \
      longint wait_start = cycle; \
      while (!(condition)) begin \
        @(posedge clk); \
        if (cycle - wait_start > (limit)) begin \
          fail($sformatf("timeout waiting for %s", what)); \
          break; \
        end \
      end \
    end

  task automatic wait_completions_done();
    `WAIT_FOR(parser_script.size() == 0 && !tkt_valid && pending_rsp.size() == 0, 20000, "ticket requests")
    `WAIT_FOR(items_waiting == 0 && direct_items.size() == 0 && !cpl_valid, 40000, "completions")
    `WAIT_FOR(pending_release == 0, 40000, $sformatf("releases (%0d missing)", pending_release))
  endtask

  function automatic bit egress_settled();
    for (int port = 0; port < PORTS; port++) begin
      if (egress_consumed[port] != egress_received[port] || block_consumed[port] != egress_received[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int model_settle();
    if (timeout_mode) return timeout_model.settle();
    return order_model.settle();
  endfunction

  task automatic drain(input string where);
    int left;
    note($sformatf("draining (%s)", where));
    parser_on = 1'b0;
    wait_completions_done();
    `WAIT_FOR(buf_model.queued == buf_model.stranded, 200000, $sformatf("queues to empty (%0d queued)",
                                                                       buf_model.queued))
    stall_toggle_permille = 0;
    for (int port = 0; port < PORTS; port++) port_frozen[port] = 1'b0;
    lost_percent = 0;
    answer_lost_percent = 0;
    `WAIT_FOR(egress_settled(), 20000 + 4 * resync_interval, "credit returns to settle")
    left = model_settle();
    if (left != 0) fail($sformatf("%0d flows still hold releasable tickets in the model", left));
    if (buf_model.queued != buf_model.stranded) begin
      foreach (buf_model.length[queue]) begin
        if (buf_model.length[queue] != 0 && !buf_model.quarantined[queue]) begin
          fail($sformatf("queue %0d still holds %0d descriptors, head pointer %0d", queue, buf_model.length[queue],
                         buf_model.fifo[queue][0].ptr));
          break;
        end
      end
    end
    note($sformatf("drained: %0d tickets, %0d releases, %0d sent, %0d syncs", tickets_sent, releases_seen, sends_seen,
                   syncs_seen));
  endtask

  // ---------------------------------------------------------------------------
  // Counter and pool checks

  // Counter checks run in their own process, so the bench compiles them once
  int counter_checks_asked = 0;
  int counter_checks_done = 0;

  initial begin
    forever begin
      wait (counter_checks_asked > counter_checks_done);
      check_counters_now();
      counter_checks_done++;
    end
  end

  task automatic check_counters();
    int number = counter_checks_asked++;
    wait (counter_checks_done > number);
  endtask

  task automatic check_counters_now();
    logic [31:0] duplicates;
    logic [31:0] late;
    logic [15:0] drop_address;
    note("checking counters");
    void'(model_settle());
    reg_expect(16'h0100, order_model.cnt.tickets, "CNT_TICKETS");
    reg_expect(16'h0104, order_model.cnt.completions, "CNT_COMPLETIONS");
    reg_read(16'h0108, duplicates);
    reg_read(16'h010C, late);
    if (duplicates + late != order_model.cnt.duplicates + order_model.cnt.late)
      fail($sformatf("CNT_DUPLICATES %0d + CNT_LATE %0d, expected %0d resent completions", duplicates, late,
                     order_model.cnt.duplicates + order_model.cnt.late));
    reg_expect(16'h0110, order_model.cnt.out_of_window, "CNT_OUT_OF_WINDOW");
    reg_expect(16'h0114, order_model.cnt.skips, "CNT_SKIPS");
    reg_expect(16'h0118, order_model.cnt.released, "CNT_RELEASED");
    reg_expect(16'h011C, order_model.cnt.unordered, "CNT_UNORDERED");
    reg_expect(REG_CNT_TIMEOUTS, timeout_mode ? timeout_model.timeouts : order_model.cnt.timeouts, "CNT_TIMEOUTS");
    reg_expect(16'h0140, buf_model.cnt.accepted, "CNT_ACCEPTED");
    reg_expect(16'h0144, buf_model.cnt.dequeued, "CNT_DEQUEUED");
    for (int reason = 0; reason < DROP_REASONS; reason++) begin
      stm_drop_e drop = stm_drop_e'(reason);
      drop_address = 16'h0148 + 16'(4 * reason);
      reg_expect(drop_address, buf_model.cnt.drops[reason], $sformatf("CNT_DROP_%s", drop.name()));
    end
    reg_expect(16'h0164, 32'(buf_model.free_count()), "FREE_COUNT");
    reg_expect(16'h0168, expect_ecc_single + order_model.cnt.ecc_single, "CNT_ECC_SINGLE");
    reg_expect(16'h016C, expect_ecc_double + order_model.cnt.ecc_double, "CNT_ECC_DOUBLE");
    reg_expect(REG_CNT_ECC_DROPPED, buf_model.cnt.ecc_dropped, "CNT_ECC_DROPPED");
    reg_expect(REG_CNT_FLUSHED, buf_model.flushed, "CNT_FLUSHED");
    reg_expect(REG_AUDIT_STATUS, 32'h0, "AUDIT_STATUS");
    reg_expect(16'h0180, 32'(sends_seen), "CNT_SENT");
    reg_expect(16'h0184, 32'(syncs_seen), "CNT_RESYNCS");
  endtask

  task automatic check_pool();
    logic [31:0] free;
    wait_cycles(16);
    reg_read(REG_FREE_COUNT, free);
    if (!buf_model.balanced(int'(free)))
      fail($sformatf("FREE_COUNT %0d + %0d queued is not %0d", free, buf_model.queued, DESCRIPTORS));
    measure("pool_free_at_quiet_point", real'(free));
  endtask

  task automatic check_queue_tables(input int queue);
    int group = buf_model.group_of[queue];
    table_expect(TBL_QUEUE_STAT, queue, buf_model.table_read(TBL_QUEUE_STAT, queue), '1, "QUEUE_STAT");
    table_expect(TBL_QUEUE_DROP, queue, buf_model.table_read(TBL_QUEUE_DROP, queue), '1, "QUEUE_DROP");
    table_expect(TBL_GROUP_ADM, group, buf_model.table_read(TBL_GROUP_ADM, group), '1, "GROUP_ADM");
  endtask

  // Stop every port and wait until nothing more is sent
  task automatic hold_ports();
    longint last;
    for (int port = 0; port < PORTS; port++) set_port_limit(port, 0);
    last = sends_seen;
    wait_cycles(100);
    `WAIT_FOR(sends_seen == last, 2000, "ports to stop")
  endtask

  task automatic open_ports(input int limit);
    for (int port = 0; port < PORTS; port++) set_port_limit(port, limit);
  endtask

  // Quiet point with the queues held: pool balance and queue tables
  task automatic quiet_point();
    int shown = 0;
    note("quiet point");
    parser_on = 1'b0;
    wait_completions_done();
    hold_ports();
    check_pool();
    foreach (buf_model.length[queue]) begin
      if (buf_model.length[queue] != 0 && shown < 6) begin
        check_queue_tables(queue);
        shown++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_smoke();
    logic [31:0] data;
    start_block();
    reg_expect(REG_ID, ID_VALUE, "ID");
    traffic_defaults();
    pick_flows(8);
    latency_max = 40;
    for (int index = 0; index < 16; index++) traffic_queues.push_back($urandom_range(QUEUES - 1, 0));
    run_tickets(300);
    drain("smoke");
    check_counters();
    check_pool();
  endtask

  // Random traffic with every kind of error and backpressure
  task automatic random_traffic_knobs();
    traffic_defaults();
    skip_percent = 10;
    illegal_percent = 3;
    resend_percent = 3;
    out_of_window_percent = 2;
    cpl_idle_percent = 10;
    parser_percent = 80;
    latency_max = 900;
    consume_percent = 60;
    stall_toggle_permille = 4;
    lost_percent = 5;
  endtask

  task automatic test_random_mixed();
    int unordered[$];
    int disabled[$];
    start_block();
    random_traffic_knobs();
    pick_flows(64);
    for (int index = 0; index < 8; index++) unordered.push_back(parser_flows[index]);
    foreach (unordered[index]) set_flow_mode(unordered[index], MODE_UNORDERED, 1'b1);
    for (int index = 0; index < 256; index++) traffic_queues.push_back($urandom_range(QUEUES - 1, 0));
    for (int index = 0; index < 4; index++) begin
      int queue = traffic_queues[index];
      if (!listed(queue, disabled)) begin
        disabled.push_back(queue);
        set_queue(queue, 1'b0, buf_model.group_of[queue], 65536, 0);
      end
    end
    for (int port = 0; port < PORTS; port++) set_port_limit(port, $urandom_range(32, 4));

    // Move some queues to other groups and vary the scheduling of their groups
    note("random queue maps and scheduling");
    for (int index = 4; index < 20; index++) begin
      int queue = traffic_queues[index];
      int group = $urandom_range(GROUPS - 1, 0);
      set_queue(queue, 1'b1, group, 65536, 0);
      set_group_sched(group, $urandom_range(1, 0), int'(group_port[group]));
    end
    for (int index = 4; index < 36; index++)
      set_queue_sched(traffic_queues[index], $urandom_range(CLASSES - 1, 0), $urandom_range(40000, QUANTUM_MIN));
    note("random traffic, first half");
    run_tickets(2500);
    quiet_point();
    open_ports(16);
    note("random traffic, second half");
    run_tickets(2500);
    drain("random");
    check_counters();
    check_pool();
    foreach (disabled[index]) check_queue_tables(disabled[index]);
  endtask

  // Completions of consecutive tickets at every small spacing, both orders
  task automatic test_cpl_spacing();
    int flow = 5;
    int cases = 0;
    start_block();
    traffic_defaults();
    manual_flow[flow] = 1'b1;
    for (int spacing = 1; spacing <= 4; spacing++) begin
      for (int reverse = 0; reverse <= 1; reverse++) begin
        for (int variant = 0; variant < 4; variant++) begin
          item_t chain[$];
          longint base;
          for (int index = 0; index < 4; index++) parser_script.push_back(flow);
          `WAIT_FOR(held_items.size() == 4, 200, "tickets of the chain")
          while (held_items.size() != 0) chain.push_back(held_items.pop_front());
          if (variant == 1) chain[1].skip = 1'b1;
          if (variant == 2) chain[0].skip = 1'b1;
          if (variant == 3) chain[3].skip = 1'b1;
          foreach (chain[index]) packet[chain[index].desc.ptr].skip = chain[index].skip;
          base = cycle + 2;
          for (int index = 0; index < 4; index++) begin
            int position = reverse ? 3 - index : index;
            complete_at(chain[position], base + index * spacing);
          end
          wait_completions_done();
          cases++;
        end
        note($sformatf("spacing %0d cycles, %s order: done", spacing, reverse ? "reverse" : "forward"));
      end
    end

    // Head completed in the cycle its predecessor is released
    for (int delay = 0; delay < 8; delay++) begin
      item_t chain[$];
      for (int index = 0; index < 2; index++) parser_script.push_back(flow);
      `WAIT_FOR(held_items.size() == 2, 200, "tickets of the pair")
      while (held_items.size() != 0) chain.push_back(held_items.pop_front());
      complete_at(chain[0], cycle + 2);
      complete_at(chain[1], cycle + 2 + delay + 1);
      wait_completions_done();
      cases++;
    end
    measure("cpl_spacing_cases", real'(cases));
    if (!tkt_ready) fail("ticket ready low after the spacing cases");
    drain("spacing");
    check_counters();
  endtask

  // One ordered flow at full rate: one release per cycle
  task automatic test_single_flow_rate();
    int flow = 9;
    longint first_cycle;
    longint last_cycle;
    longint first_stalls;
    longint last_stalls;
    longint window;
    real rate;
    real stalls;
    start_block();
    traffic_defaults();
    parser_flows.push_back(flow);
    latency_fixed = 6;
    engine_by_flow = 1'b1;
    log_enq = 1'b1;
    enq_log_cycle.delete();
    run_tickets(3000);
    wait_completions_done();
    log_enq = 1'b0;
    if (enq_log_cycle.size() < 2500) begin
      fail($sformatf("only %0d releases logged", enq_log_cycle.size()));
    end else begin
      first_cycle = enq_log_cycle[250];
      last_cycle = enq_log_cycle[2250];
      first_stalls = enq_log_stalls[250];
      last_stalls = enq_log_stalls[2250];
      window = last_cycle - first_cycle;
      rate = 2000.0 / real'(window);
      stalls = real'(last_stalls - first_stalls);
      measure("single_flow_releases_per_cycle", rate);
      measure("single_flow_enqueue_stall_cycles", stalls);
      if (rate < 0.99) fail($sformatf("single ordered flow released %0.3f descriptors per cycle", rate));
    end
    drain("single flow");
    check_counters();
  endtask

  // Release gaps of one to eight contending flows
  task automatic contention_round(input int flows, output int worst, output real mean);
    int flow_ids[$];
    item_t heads[$];
    longint last_release[int];
    longint last_stall[int];
    longint gap_sum = 0;
    int gap_count = 0;
    int chain = 32;
    worst = 0;
    for (int index = 0; index < flows; index++) begin
      flow_ids.push_back(1000 + 16 * index + flows);
      manual_flow[flow_ids[index]] = 1'b1;
    end
    for (int ticket = 0; ticket < chain; ticket++) foreach (flow_ids[index]) parser_script.push_back(flow_ids[index]);
    `WAIT_FOR(held_items.size() == chain * flows, 2000, "contention tickets")

    // Complete every ticket but each flow's first, then the heads back to back
    begin
      item_t rest[$];
      foreach (held_items[index]) begin
        if (held_items[index].ticket == order_model.get(held_items[index].flow).serving) heads.push_back(held_items[index]);
        else rest.push_back(held_items[index]);
      end
      held_items.delete();
      rest.shuffle();
      foreach (rest[index]) complete_at(rest[index], cycle + 1);
    end
    `WAIT_FOR(direct_items.size() == 0 && !cpl_valid, 4000, "contention completions")
    enq_log_cycle.delete();
    enq_log_flow.delete();
    enq_log_ticket.delete();
    enq_log_stalls.delete();
    log_enq = 1'b1;
    foreach (heads[index]) complete_at(heads[index], cycle + 1);
    wait_completions_done();
    log_enq = 1'b0;
    foreach (enq_log_cycle[index]) begin
      int flow = enq_log_flow[index];
      if (last_release.exists(flow)) begin
        int gap = int'(enq_log_cycle[index] - last_release[flow] - (enq_log_stalls[index] - last_stall[flow]));
        gap_sum += gap;
        gap_count++;
        if (gap > worst) worst = gap;
      end
      last_release[flow] = enq_log_cycle[index];
      last_stall[flow] = enq_log_stalls[index];
    end
    mean = (gap_count != 0) ? real'(gap_sum) / real'(gap_count) : 0.0;
    foreach (flow_ids[index]) manual_flow.delete(flow_ids[index]);
  endtask

  task automatic test_contention();
    int sizes[6] = '{1, 2, 3, 4, 5, 8};
    start_block();
    traffic_defaults();
    foreach (sizes[index]) begin
      int worst;
      real mean;
      contention_round(sizes[index], worst, mean);
      note($sformatf("%0d contending flows: worst gap %0d, mean gap %0.2f", sizes[index], worst, mean));
      measure($sformatf("release_gap_worst_%0d_flows", sizes[index]), real'(worst));
      measure($sformatf("release_gap_mean_%0d_flows", sizes[index]), mean);
      if (sizes[index] <= 4 && worst > 4)
        fail($sformatf("release gap %0d cycles with %0d contending flows", worst, sizes[index]));
      if (sizes[index] > 4 && worst > sizes[index])
        fail($sformatf("release gap %0d cycles with %0d contending flows", worst, sizes[index]));
    end
    drain("contention");
    check_counters();
  endtask

  // Mode switches with tickets outstanding and completions in flight
  task automatic complete_held_random(input int spread);
    held_items.shuffle();
    foreach (held_items[index]) complete_at(held_items[index], cycle + 1 + $urandom_range(spread, 0));
    held_items.delete();
  endtask

  task automatic take_held(input int count, output item_t taken[$]);
    taken.delete();
    `WAIT_FOR(held_items.size() >= count, 1000, "held tickets")
    repeat (count) taken.push_back(held_items.pop_front());
  endtask

  // Now-serving is defined for ordered flows only
  function automatic logic [63:0] flow_mask(input int flow);
    if (order_model.get(flow).mode == MODE_UNORDERED) return 64'h0FFF_0000_0FFF_0003;
    return 64'h0FFF_0FFF_0FFF_0003;
  endfunction

  // The request for ticket B + 2048 of a flow whose old ordered ticket is stuck waits, and
  // so does the request behind it. Ready stays low, and both are answered in order once the
  // stuck ticket is released.
  task automatic test_ticket_wait();
    int flow = 41;
    int other = 42;
    item_t items[$];
    item_t stuck;
    start_block();
    traffic_defaults();
    reg_write(REG_TIMEOUT, 32'h0);
    manual_flow[flow] = 1'b1;
    manual_flow[other] = 1'b1;
    parser_script.push_back(flow);
    take_held(1, items);
    stuck = items.pop_front();
    set_flow_mode(flow, MODE_UNORDERED, 1'b1);

    note("2,048 unordered tickets after the boundary");
    for (int round = 0; round < 32; round++) begin
      repeat (64) parser_script.push_back(flow);
      take_held(64, items);
      foreach (items[index]) complete_at(items[index], cycle + 1 + index);
      `WAIT_FOR(direct_items.size() == 0 && !cpl_valid, 2000, "unordered completions")
    end

    note("the request for B + 2048, and one of another flow behind it");
    parser_script.push_back(flow);
    parser_script.push_back(other);
    wait_cycles(300);
    if (tkt_ready !== 1'b0) fail("ticket ready high while a request waits");
    if (pending_rsp.size() != 2 || deferred_count != 2)
      fail($sformatf("%0d requests waiting, %0d deferred, expected 2", pending_rsp.size(), deferred_count));

    note("the stuck ticket completes");
    complete_at(stuck, cycle + 1);
    take_held(2, items);
    foreach (items[index]) complete_at(items[index], cycle + 1 + index);
    wait_completions_done();
    if (waited_responses != 2) fail($sformatf("%0d responses came after a wait, expected 2", waited_responses));
    if (order_model.get(flow).boundary_in_force()) fail("the boundary was not retired in the model");
    measure("ticket_wait_responses", real'(waited_responses));
    drain("ticket wait");
    check_counters();
    table_expect(TBL_FLOW, flow, order_model.flow_word(flow), flow_mask(flow), "FLOW after the wait");
    reg_write(REG_TIMEOUT, reg_reset(REG_TIMEOUT, DESCRIPTORS));
  endtask

  // Two requests wait for an old ordered ticket before a boundary when the
  // soft reset is written. Both were taken, so both are answered after the
  // sweep, in request order and with the tickets they would have got at once,
  // and the old ticket's completion is then late.
  task automatic test_soft_ticket_wait();
    int flow = 41;
    int other = 42;
    item_t items[$];
    item_t stuck;
    logic [63:0] word;
    start_block();
    traffic_defaults();
    reg_write(REG_TIMEOUT, 32'h0);
    manual_flow[flow] = 1'b1;
    manual_flow[other] = 1'b1;
    parser_script.push_back(flow);
    take_held(1, items);
    stuck = items.pop_front();
    set_flow_mode(flow, MODE_UNORDERED, 1'b1);

    note("2,048 unordered tickets after the boundary");
    for (int round = 0; round < 32; round++) begin
      repeat (64) parser_script.push_back(flow);
      take_held(64, items);
      foreach (items[index]) complete_at(items[index], cycle + 1 + index);
      `WAIT_FOR(direct_items.size() == 0 && !cpl_valid, 2000, "unordered completions")
    end

    note("the request for B + 2048, and one of another flow behind it");
    parser_script.push_back(flow);
    parser_script.push_back(other);
    wait_cycles(300);
    if (pending_rsp.size() != 2 || deferred_count != 2)
      fail($sformatf("%0d requests waiting, %0d deferred, expected 2", pending_rsp.size(), deferred_count));

    soft_reset_run("two ticket requests waiting");
    `WAIT_FOR(pending_rsp.size() == 0, 200, "the responses of the requests taken before the soft reset")
    if (waited_responses != 2) fail($sformatf("%0d responses came after a wait, expected 2", waited_responses));
    measure("soft_ticket_wait_responses", real'(waited_responses));

    note("the old ordered ticket completes late, the two new ones in time");
    complete_at(stuck, cycle + 1);
    take_held(2, items);
    foreach (items[index]) complete_at(items[index], cycle + 1 + index);
    wait_completions_done();
    drain("soft reset with requests waiting");
    check_counters();
    table_expect(TBL_FLOW, flow, order_model.flow_word(flow), flow_mask(flow), "FLOW after the soft reset");
    table_read(TBL_FLOW, other, word);
    if (word[27:16] !== order_model.get(other).next_ticket)
      fail($sformatf("flow %0d next ticket %0d, expected %0d", other, word[27:16], order_model.get(other).next_ticket));
    reg_write(REG_TIMEOUT, reg_reset(REG_TIMEOUT, DESCRIPTORS));
  endtask

  // Single-bit errors in the reorder buffer's descriptor RAM are corrected on release,
  // counted and raise the interrupt
  task automatic test_rob_ecc();
    int flow = 43;
    int stored = 8;
    item_t items[$];
    item_t head;
    logic [31:0] status;
    start_block();
    traffic_defaults();
    manual_flow[flow] = 1'b1;
    repeat (stored + 1) parser_script.push_back(flow);
    take_held(stored + 1, items);
    head = items.pop_front();
    foreach (items[index]) complete_at(items[index], cycle + 1 + index);
    `WAIT_FOR(direct_items.size() == 0 && !cpl_valid, 2000, "completions behind the head")
    wait_cycles(40);

    note("one bit flipped in every word of the ROB descriptor RAM");
`ifndef STM_RAM_MACROS
    for (int address = 0; address < ROB_ENTRIES; address++) begin
      dut.u_order.u_rob.u_desc_ram.flip_bit(address, $urandom_range(71, 0));
    end
`else
    fail("the RAM macro mapping has no bit flip");
`endif
    order_model.cnt.ecc_single += stored;
    complete_at(head, cycle + 1);
    wait_completions_done();
    drain("ROB ECC");
    check_counters();
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_ECC_SINGLE] || status[IRQ_ECC_DOUBLE])
      fail($sformatf("IRQ_STATUS %h after %0d corrected errors", status, stored));
    measure("rob_ecc_single", real'(order_model.cnt.ecc_single));
  endtask

  task automatic test_mode_switch();
    int flow = 33;
    item_t first[$];
    item_t later[$];
    item_t head;
    start_block();
    random_traffic_knobs();
    resend_percent = 0;
    out_of_window_percent = 0;
    latency_max = 200;
    pick_flows(16);
    manual_flow[flow] = 1'b1;
    parser_percent = 30;
    parser_on = 1'b1;

    // Ordered to unordered with the head missing
    note("ordered to unordered with tickets outstanding");
    repeat (40) parser_script.push_back(flow);
    take_held(40, first);
    head = first.pop_front();
    foreach (first[index]) if (index < 20) complete_at(first[index], cycle + 1 + $urandom_range(30, 0));
    set_flow_mode(flow, MODE_UNORDERED, 1'b1);
    repeat (30) parser_script.push_back(flow);
    take_held(30, later);
    foreach (later[index]) complete_at(later[index], cycle + 1 + $urandom_range(60, 0));
    foreach (first[index]) if (index >= 20) complete_at(first[index], cycle + 1 + $urandom_range(60, 0));
    wait_cycles(20);
    note("second mode write while ordered tickets are pending");
    set_flow_mode(flow, MODE_ORDERED, 1'b1);
    `WAIT_FOR(direct_items.size() == 0 && !cpl_valid, 2000, "completions in flight")
    complete_at(head, cycle + 1);
    wait_cycles(100);
    parser_on = 1'b0;
    wait_completions_done();
    void'(order_model.settle());
    table_expect(TBL_FLOW, flow, order_model.flow_word(flow), flow_mask(flow), "FLOW after release");

    // Unordered to ordered with unordered tickets outstanding
    note("unordered to ordered with unordered tickets outstanding");
    parser_on = 1'b1;
    repeat (20) parser_script.push_back(flow);
    take_held(20, first);
    first.shuffle();
    foreach (first[index]) if (index < 10) complete_at(first[index], cycle + 1 + $urandom_range(20, 0));
    set_flow_mode(flow, MODE_ORDERED, 1'b0);
    repeat (20) parser_script.push_back(flow);
    take_held(20, later);
    later.reverse();
    foreach (later[index]) complete_at(later[index], cycle + 1 + index);
    foreach (first[index]) if (index >= 10) complete_at(first[index], cycle + 1 + $urandom_range(40, 0));

    // Ordered to unordered again while the new ordered tickets are outstanding.
    // Let the unordered completions of the previous era land first, because
    // the boundary rule keeps only the latest boundary.
    `WAIT_FOR(direct_items.size() == 0 && !cpl_valid, 2000, "unordered completions")
    note("ordered to unordered again");
    repeat (20) parser_script.push_back(flow);
    take_held(20, first);
    head = first.pop_front();
    set_flow_mode(flow, MODE_UNORDERED, 1'b0);
    first.shuffle();
    foreach (first[index]) complete_at(first[index], cycle + 1 + $urandom_range(40, 0));
    repeat (10) parser_script.push_back(flow);
    take_held(10, later);
    foreach (later[index]) complete_at(later[index], cycle + 1 + $urandom_range(40, 0));
    complete_at(head, cycle + 60);
    parser_on = 1'b0;
    drain("mode switch");
    table_expect(TBL_FLOW, flow, order_model.flow_word(flow), flow_mask(flow), "FLOW at the end");
    check_counters();
  endtask

  // Credit limits under egress stalls in each port layout
  task automatic layout_phase(input string name, input int ports_used, input int groups_used);
    note($sformatf("layout %s", name));
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) set_calendar(slot, slot % ports_used);
    for (int group = 0; group < groups_used; group++) set_group_sched(group, 1, group % ports_used);
    for (int port = 0; port < ports_used; port++) set_port_limit(port, $urandom_range(6, 1));
    if (ports_used == 1) set_port_limit(0, 1);
    traffic_queues.delete();
    for (int index = 0; index < 128; index++) traffic_queues.push_back($urandom_range(groups_used * 16 - 1, 0));
    begin
      longint start_sends = sends_seen;
      longint start_cycle = cycle;
      run_tickets(1500);
      drain(name);
      measure($sformatf("layout_%s_sent_per_cycle", name), real'(sends_seen - start_sends) / real'(cycle - start_cycle));
    end
  endtask

  task automatic test_credit_layouts();
    start_block();
    random_traffic_knobs();
    resend_percent = 0;
    out_of_window_percent = 0;
    latency_max = 300;
    consume_percent = 30;
    stall_toggle_permille = 20;
    pick_flows(32);
    layout_phase("16x25G", 16, 32);

    // Rewrite the calendar to a mix of 2x100G and 8x25G and back, in traffic
    note("calendar rewrites in traffic");
    fork
      run_tickets(1500);
      repeat (2) begin
        wait_cycles(400);
        for (int slot = 0; slot < CALENDAR_SLOTS; slot++) set_calendar(slot, (slot < 8) ? slot % 2 : slot);
        wait_cycles(400);
        for (int slot = 0; slot < CALENDAR_SLOTS; slot++) set_calendar(slot, slot);
      end
    join
    drain("calendar rewrites");

    random_traffic_knobs();
    resend_percent = 0;
    out_of_window_percent = 0;
    latency_max = 300;
    consume_percent = 30;
    stall_toggle_permille = 20;
    pick_flows(32);
    layout_phase("4x100G", 4, 32);
    random_traffic_knobs();
    resend_percent = 0;
    out_of_window_percent = 0;
    latency_max = 300;
    consume_percent = 30;
    stall_toggle_permille = 20;
    pick_flows(32);
    layout_phase("1x400G", 1, 32);
    check_counters();
  endtask

  // Lost credit returns healed by sync requests
  task automatic test_credit_resync();
    logic [31:0] status;
    longint quiet_syncs;
    start_block();
    random_traffic_knobs();
    resend_percent = 0;
    out_of_window_percent = 0;
    latency_max = 200;
    lost_percent = 30;
    answer_lost_percent = 20;
    consume_percent = 50;
    stall_toggle_permille = 10;
    pick_flows(32);
    reg_write(REG_RESYNC_INTERVAL, 150);
    for (int port = 0; port < PORTS; port++) set_port_limit(port, 4);
    run_tickets(2500);
    drain("resync");
    measure("resync_requests", real'(syncs_seen));
    if (syncs_seen == 0) fail("no sync request seen although returns were lost");
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_RESYNC]) fail("IRQ_STATUS.RESYNC not set after sync requests");

    // Disabled: no sync request however long the returns stay away
    note("RESYNC_INTERVAL 0 with returns held back");
    reg_write(REG_RESYNC_INTERVAL, 0);
    wait_cycles(SYNC_SLACK + 8);
    for (int port = 0; port < PORTS; port++) port_frozen[port] = 1'b1;
    stall_toggle_permille = 0;
    quiet_syncs = syncs_seen;
    run_tickets(300);
    wait_completions_done();
    wait_cycles(3000);
    if (syncs_seen != quiet_syncs) fail("sync requests with RESYNC_INTERVAL 0");
    for (int port = 0; port < PORTS; port++) port_frozen[port] = 1'b0;
    drain("resync disabled");
    check_counters();
  endtask

  // One per cycle less two transfers at each edge of a 2,000-cycle window
  localparam real FULL_RATE_MIN = 0.998;

  // Target (a) at the queue level
  task automatic test_queue_rate();
    int order[$];
    longint start_cycle;
    longint start_releases;
    longint start_sends;
    real enqueue_rate;
    real dequeue_rate;
    start_block();
    traffic_defaults();
    pick_flows(256);
    latency_fixed = 30;
    engine_by_flow = 1'b1;
    hold_ports();
    for (int queue = 0; queue < QUEUES; queue++) order.push_back(queue);
    order.shuffle();
    foreach (order[index]) begin
      desc_script_queue.push_back(order[index]);
      desc_script_queue.push_back(order[index]);
    end
    note("filling every queue");
    run_tickets(2 * QUEUES);
    wait_completions_done();
    check_pool();
    open_ports(32);
    parser_on = 1'b1;
    wait_cycles(500);
    start_cycle = cycle;
    start_releases = releases_seen;
    start_sends = sends_seen;
    wait_cycles(3000);
    enqueue_rate = real'(releases_seen - start_releases) / real'(cycle - start_cycle);
    dequeue_rate = real'(sends_seen - start_sends) / real'(cycle - start_cycle);
    parser_on = 1'b0;
    measure("queue_enqueues_per_cycle", enqueue_rate);
    measure("queue_dequeues_per_cycle", dequeue_rate);
    if (enqueue_rate < FULL_RATE_MIN)
      fail($sformatf("enqueue rate %0.4f per cycle with every queue active", enqueue_rate));
    if (dequeue_rate < FULL_RATE_MIN)
      fail($sformatf("dequeue rate %0.4f per cycle with every queue active", dequeue_rate));
    drain("queue rate");
    check_counters();
  endtask

  // Strict priority, DWRR share and group round robin on one port
  task automatic load_script(input int flow, input int queues[$], input int per_queue, input int len);
    for (int round = 0; round < per_queue; round++) begin
      foreach (queues[index]) begin
        desc_script_queue.push_back(queues[index]);
        desc_script_len.push_back(len);
        parser_script.push_back(flow);
      end
    end
    wait_completions_done();
  endtask

  function automatic string run_lengths(input int values[$], input int turns);
    string text = "";
    int count = 0;
    int shown = 0;
    foreach (values[index]) begin
      count++;
      if (index == values.size() - 1 || values[index+1] != values[index]) begin
        text = {text, $sformatf(" %0dx%0d", values[index], count)};
        count = 0;
        shown++;
        if (shown == turns) break;
      end
    end
    return text;
  endfunction

  localparam int DWRR_ROUNDS = 2400;
  localparam int PICKS_IN_FLIGHT_MAX = 16;
  localparam real LONG_RUN_FRACTION_MAX = 0.015;

  // Check every window of the dequeue log while all queues stay backlogged.
  // A window's error is a difference of two prefix errors, so the largest
  // error over all windows is the spread of the prefix errors. The prefix
  // error is kept scaled by the sum of the quanta to stay in integers.
  task automatic check_dwrr_window(input int queues[$], input int quanta[3]);
    longint quantum_sum = 0;
    longint bytes[3] = '{0, 0, 0};
    int frames[3] = '{0, 0, 0};
    int loaded[3];
    longint total = 0;
    longint lowest[3] = '{0, 0, 0};
    longint highest[3] = '{0, 0, 0};
    int window_end = 0;
    int quantum_list[] = new[3];
    int priority_list[] = new[3];
    bit backlogged[] = new[3];
    real share[];
    foreach (quanta[index]) begin
      quantum_sum += quanta[index];
      loaded[index] = DWRR_ROUNDS * (quanta[index] / QUANTUM_MIN);
      quantum_list[index] = quanta[index];
      priority_list[index] = 0;
      backlogged[index] = 1'b1;
    end
    expected_share(quantum_list, priority_list, backlogged, ARB_DWRR, share);

    // Walk the log up to the dequeue that empties the first queue
    foreach (deq_log_queue[entry]) begin
      int slot = -1;
      bit emptied = 1'b0;
      foreach (queues[index]) if (queues[index] == deq_log_queue[entry]) slot = index;
      if (slot < 0) begin
        fail($sformatf("DWRR: dequeue from queue %0d outside the group", deq_log_queue[entry]));
        return;
      end
      bytes[slot] += deq_log_len[entry];
      frames[slot]++;
      total += deq_log_len[entry];
      foreach (bytes[index]) begin
        longint error = bytes[index] * quantum_sum - total * quanta[index];
        if (error < lowest[index]) lowest[index] = error;
        if (error > highest[index]) highest[index] = error;
      end
      window_end = entry;
      foreach (frames[index]) if (frames[index] == loaded[index]) emptied = 1'b1;
      if (emptied) break;
    end
    note($sformatf("DWRR window of %0d frames, %0d bytes, frames per queue %0d %0d %0d", window_end + 1, total,
                   frames[0], frames[1], frames[2]));

    // Short windows: one quantum plus 9,216 bytes per pick in flight
    foreach (quanta[index]) begin
      longint bound = longint'(quanta[index]) + PICKS_IN_FLIGHT_MAX * LEN_MAX;
      real worst = real'(highest[index] - lowest[index]) / real'(quantum_sum);
      measure($sformatf("dwrr_window_error_bytes_quantum_%0d", quanta[index]), worst);
      if (highest[index] - lowest[index] > bound * quantum_sum)
        fail($sformatf("DWRR: queue %0d is %0.0f bytes off its share over some window, bound %0d", queues[index],
                       worst, bound));
    end

    // Long run: the same bound over the whole window, which must be a small fraction of it
    foreach (quanta[index]) begin
      real seen = real'(bytes[index]) / real'(total);
      real tolerance = real'(longint'(quanta[index]) + PICKS_IN_FLIGHT_MAX * LEN_MAX) / real'(total);
      measure($sformatf("dwrr_share_quantum_%0d", quanta[index]), seen);
      if (tolerance > LONG_RUN_FRACTION_MAX)
        fail($sformatf("DWRR window too short: bound is %0.3f of it", tolerance));
      if (!top_share_close(seen, share[index], tolerance))
        fail($sformatf("DWRR long-run share of queue %0d is %0.4f, expected %0.4f within %0.4f", queues[index], seen,
                       share[index], tolerance));
    end
  endtask

  // Equal group quanta: one quantum plus 9,216 bytes per pick in flight
  localparam int GROUP_SHARE_FRAMES = 300;
  localparam longint GROUP_SHARE_BOUND = 9216 + 24 * 9216;

  task automatic test_sched_share();
    int flow = 200;
    int port = 3;
    int sp_queues[$] = '{50, 49, 48};
    int dwrr_queues[$] = '{48, 49, 50};
    int quanta[3] = '{QUANTUM_MIN, 2 * QUANTUM_MIN, 3 * QUANTUM_MIN};
    int rr_queues[$] = '{48, 304};
    start_block();
    traffic_defaults();
    latency_fixed = 4;
    engine_by_flow = 1'b1;

    // Strict priority
    note("strict priority");
    set_port_limit(port, 0);
    set_group_sched(3, 0, port);
    set_queue_sched(48, 0, 9216);
    set_queue_sched(49, 2, 9216);
    set_queue_sched(50, 5, 9216);
    load_script(flow, sp_queues, 12, 512);
    deq_log_queue.delete();
    log_deq = 1'b1;
    set_port_limit(port, 32);
    `WAIT_FOR(buf_model.queued == 0, 5000, "strict-priority queues to empty")
    log_deq = 1'b0;
    foreach (deq_log_queue[index]) begin
      int expected = 48 + index / 12;
      if (deq_log_queue[index] != expected) begin
        fail($sformatf("strict priority: pick %0d from queue %0d, expected queue %0d", index, deq_log_queue[index],
                       expected));
        break;
      end
    end

    // DWRR share by quantum, loads in proportion to the quanta
    note("DWRR share");
    set_port_limit(port, 0);
    set_group_sched(3, 1, port);
    foreach (dwrr_queues[index]) set_queue_sched(dwrr_queues[index], 0, quanta[index]);
    for (int round = 0; round < DWRR_ROUNDS; round++) begin
      foreach (dwrr_queues[index]) begin
        repeat (quanta[index] / QUANTUM_MIN) begin
          desc_script_queue.push_back(dwrr_queues[index]);
          desc_script_len.push_back(1024);
          parser_script.push_back(flow);
        end
      end
    end
    wait_completions_done();
    deq_log_queue.delete();
    deq_log_len.delete();
    log_deq = 1'b1;
    set_port_limit(port, 32);
    `WAIT_FOR(buf_model.queued == 0, 200000, "DWRR queues to empty")
    log_deq = 1'b0;
    check_dwrr_window(dwrr_queues, quanta);
    note($sformatf("first DWRR turns (queue x frames): %s", run_lengths(deq_log_queue, 12)));

    // Groups of one port share it by DWRR over equal group quanta
    note("group share");
    set_port_limit(port, 0);
    load_script(flow, rr_queues, GROUP_SHARE_FRAMES, 1024);
    deq_log_queue.delete();
    deq_log_len.delete();
    log_deq = 1'b1;
    set_port_limit(port, 32);
    `WAIT_FOR(buf_model.queued == 0, 200000, "group share queues to empty")
    log_deq = 1'b0;
    begin
      longint ahead = 0;
      longint worst = 0;
      int left[int];
      left[48] = GROUP_SHARE_FRAMES;
      left[304] = GROUP_SHARE_FRAMES;
      foreach (deq_log_queue[index]) begin
        int queue = deq_log_queue[index];
        if (left[48] == 0 || left[304] == 0) break;
        ahead += (queue == 48) ? deq_log_len[index] : -deq_log_len[index];
        if ((ahead < 0 ? -ahead : ahead) > worst) worst = (ahead < 0 ? -ahead : ahead);
        left[queue]--;
      end
      measure("group_share_worst_lead_bytes", real'(worst));
      if (worst > GROUP_SHARE_BOUND)
        fail($sformatf("one group led the other by %0d bytes, more than %0d", worst, GROUP_SHARE_BOUND));
    end
    drain("scheduling");
    check_counters();
  endtask

  // Admission thresholds with the queues held still
  task automatic test_admission();
    int flow = 300;
    int checked[$] = '{100, 320, 321, 500, 501, 502, 600, 700};
    int expected_reasons = 0;
    logic [31:0] status;
    start_block();
    traffic_defaults();
    latency_fixed = 4;
    engine_by_flow = 1'b1;
    hold_ports();
    reg_write(REG_SHARED_MAX, 14);
    buf_model.shared_max = 14;
    set_queue(100, 1'b1, buf_model.group_of[100], 5, 0);
    set_group_max(20, 6);
    set_queue(500, 1'b1, buf_model.group_of[500], 65536, 3);
    set_queue(501, 1'b1, buf_model.group_of[501], 65536, 3);
    set_queue(700, 1'b0, buf_model.group_of[700], 65536, 0);
    begin
      int queues[$];
      int lens[$];
      repeat (8) begin queues.push_back(100); lens.push_back(700); end
      repeat (4) begin queues.push_back(320); lens.push_back(800); queues.push_back(321); lens.push_back(900); end
      repeat (6) begin queues.push_back(500); lens.push_back(64); end
      repeat (4) begin queues.push_back(502); lens.push_back(9216); end
      repeat (3) begin queues.push_back(501); lens.push_back(1500); end
      queues.push_back(600); lens.push_back(63);
      queues.push_back(600); lens.push_back(9217);
      queues.push_back(600); lens.push_back(0);
      repeat (2) begin queues.push_back(700); lens.push_back(1000); end
      foreach (queues[index]) begin
        desc_script_queue.push_back(queues[index]);
        desc_script_len.push_back(lens[index]);
        parser_script.push_back(flow);
      end
    end
    wait_completions_done();
    wait_cycles(50);
    for (int reason = 0; reason <= int'(DROP_ERROR); reason++) if (buf_model.cnt.drops[reason] != 0) expected_reasons++;
    if (expected_reasons != 4) fail($sformatf("the script reached %0d drop reasons, not 4", expected_reasons));
    foreach (checked[index]) check_queue_tables(checked[index]);
    check_pool();
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_DROP]) fail("IRQ_STATUS.DROP not set after drops");

    // Drop count write and a refused regroup of a queue that holds descriptors
    void'(buf_model.table_write(TBL_QUEUE_DROP, 100, 64'd7));
    table_write(TBL_QUEUE_DROP, 100, 64'd7, 1'b0, "QUEUE_DROP");
    table_expect(TBL_QUEUE_DROP, 100, 64'd7, '1, "QUEUE_DROP after write");
    set_queue(100, 1'b1, 77, 5, 0);
    check_counters();
    open_ports(32);
    drain("admission");
    check_counters();
  endtask

  // Hard reset in mid-traffic, then every port in the first cycle after it
  bit held_done;

  task automatic test_reset_traffic();
    logic [31:0] data;
    logic [1:0] resp;
    logic [63:0] word;
    logic [31:0] status;
    item_t bogus;
    longint sweep_start;
    start_block();
    random_traffic_knobs();
    pick_flows(32);
    run_tickets(1500);
    parser_on = 1'b1;
    wait_cycles($urandom_range(300, 1));

    note("hard reset in mid-traffic");
    parser_manual = 1'b1;
    cpl_manual = 1'b1;
    egress_manual = 1'b1;
    rst_n <= 1'b0;
    tkt_valid <= 1'b0;
    cpl_valid <= 1'b0;
    crd_valid <= 1'b0;
    wait_cycles(3);
    parser_on = 1'b0;
    reset_models();
    traffic_defaults();

    // First cycle after reset: ticket, completion, credit and both AXI channels
    bogus.kind = ITEM_RAW;
    bogus.flow = 77;
    bogus.ticket = 12'd5;
    bogus.skip = 1'b0;
    bogus.desc = '{queue: 12'd10, len: 14'd100, flags: 6'd0, ptr: 32'hFFFF_FFF0};
    rst_n <= 1'b1;
    reset_end_cycle = cycle + 1;
    sweep_start = cycle;
    tkt_valid <= 1'b1;
    tkt_flow <= 12'd7;
    cpl_valid <= 1'b1;
    cpl_flow <= 12'd77;
    cpl_ticket <= 12'd5;
    cpl_skip <= 1'b0;
    cpl_desc <= bogus.desc;
    crd_valid <= 1'b1;
    crd_port <= 4'd2;
    crd_count <= 16'd0;
    axil_delay_max = 0;
    held_done = 1'b0;
    fork
      begin
        bit ticket_held = 1'b1;
        bit completion_held = 1'b1;
        while (ticket_held || completion_held) begin
          @(posedge clk);
          if (ticket_held && tkt_ready) begin
            ticket_transfer(7);
            tkt_valid <= 1'b0;
            ticket_held = 1'b0;
          end
          if (completion_held && cpl_ready) begin
            completion_transfer(bogus);
            cpl_valid <= 1'b0;
            completion_held = 1'b0;
          end
        end
        held_done = 1'b1;
      end
    join_none
    fork
      begin
        axil_read(REG_ID, data, resp);
        if (data !== ID_VALUE || resp !== RESP_OKAY)
          fail($sformatf("ID read in the first cycle after reset got %h response %0d", data, resp));
      end
      begin
        axil_write(REG_IRQ_ENABLE, 32'h3F, 4'hF, resp);
        if (resp !== RESP_OKAY) fail("IRQ_ENABLE write in the first cycle after reset not OKAY");
      end
      begin
        @(posedge clk);
        crd_valid <= 1'b0;
      end
    join
    axil_delay_max = 2;
    egress_manual = 1'b0;

    // Sweep: readies low, STATUS 0, a table command waits for the end
    reg_expect(REG_STATUS, 32'h0, "STATUS during the sweep");
    reg_expect(REG_IRQ_ENABLE, 32'h3F, "IRQ_ENABLE during the sweep");
    reg_write(REG_TBL_ID, 32'(TBL_PORT));
    reg_write(REG_TBL_INDEX, 32'd2);
    reg_write(REG_TBL_CMD, 32'h1);
    reg_read(REG_TBL_STATUS, status);
    if (first_ready_cycle < 0) begin
      if (!status[0]) fail("table command issued during the sweep is not busy");
      axil_write(REG_TBL_INDEX, 32'd3, 4'hF, resp);
      if (resp !== RESP_SLVERR) fail("TBL_INDEX write while BUSY not refused with SLVERR");
      axil_write(REG_TBL_CMD, 32'h1, 4'hF, resp);
      if (resp !== RESP_SLVERR) fail("TBL_CMD write while BUSY not refused with SLVERR");
    end else begin
      fail("sweep ended before the table command could be checked");
    end
    table_wait(status);
    if (status[1]) fail("table command issued during the sweep ended with ERROR");
    begin
      logic [31:0] low;
      logic [31:0] high;
      reg_read(REG_TBL_DATA0, low);
      reg_read(REG_TBL_DATA1, high);
      word = {high, low};
      if (word !== pack_port(16'd32, 16'd0, 16'd0)) fail($sformatf("PORT 2 after reset reads %h", word));
    end

    // The held ticket and completion go through once the sweep ends
    `WAIT_FOR(held_done, SWEEP_LIMIT + 200, "the held ticket and completion")
    measure("init_sweep_cycles", real'(first_ready_cycle - reset_end_cycle));
    parser_manual = 1'b0;
    cpl_manual = 1'b0;
    reg_expect(REG_STATUS, 32'h1, "STATUS after the sweep");
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_INIT_DONE]) fail("IRQ_STATUS.INIT_DONE not set after the sweep");
    if (!irq) fail("o_irq low with INIT_DONE set and enabled");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    note("traffic after reset");
    random_traffic_knobs();
    pick_flows(16);
    parser_flows.push_back(7);
    run_tickets(800);
    drain("after reset");
    check_counters();
    check_pool();
  endtask

  // Handshake cycles of the AXI4-Lite channels
  longint aw_taken_at = 0;
  longint w_taken_at = 0;
  longint ar_taken_at = 0;

  always @(posedge clk) begin
    if (axil_awvalid && axil_awready) aw_taken_at = cycle;
    if (axil_wvalid && axil_wready) w_taken_at = cycle;
    if (axil_arvalid && axil_arready) ar_taken_at = cycle;
  end

  // A read that meets the write of the same register returns the old value
  task automatic read_meets_write(input int offset);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    longint received;
    reg_read(REG_WATCHDOG_INTERVAL, old_value);
    new_value = old_value ^ 32'h0000_5A5A;
    axil_delay_max = 0;
    fork
      axil_write(REG_WATCHDOG_INTERVAL, new_value, 4'hF, write_resp);
      begin
        repeat (offset) @(posedge clk);
        axil_read(REG_WATCHDOG_INTERVAL, data, read_resp);
      end
    join
    axil_delay_max = 2;
    received = (aw_taken_at > w_taken_at) ? aw_taken_at : w_taken_at;
    note($sformatf("read accepted %0d cycles after the write data, returned %h", ar_taken_at - received, data));
    if (ar_taken_at >= received + 2) begin
      if (data !== new_value) fail($sformatf("read accepted %0d cycles after the write data returned %h, expected the new %h",
                                         ar_taken_at - received, data, new_value));
    end else if (data !== old_value) begin
      fail($sformatf("read accepted %0d cycles after the write data returned %h, expected the old %h",
                     ar_taken_at - received, data, old_value));
    end
  endtask

  localparam logic [31:0] REGISTERS_TIMEOUT = 32'd2048;

  // Register map, reset values, W1C and SLVERR
  task automatic test_registers();
    logic [15:0] mapped[$];
    logic [15:0] write_only[$];
    logic [15:0] writable[$];
    logic [15:0] unmapped[$];
    logic [15:0] far_addresses[$] = '{16'h0200, 16'h0400, 16'h1000, 16'h8000, 16'hFFFC};
    logic [31:0] value[logic [15:0]];
    logic [31:0] data;
    logic [1:0] resp;
    start_block();
    traffic_defaults();

    // Run ordered release through the timeout model so the TIMEOUT event can be checked
    timeout_mode = 1'b1;
    lost_ticket.delete();
    lost_flows.delete();

    // Sort the map
    for (int address = 0; address < 16'h0200; address += 4) begin
      case (reg_kind(16'(address)))
        REG_UNMAPPED: unmapped.push_back(16'(address));
        REG_WO: write_only.push_back(16'(address));
        REG_RW: begin
          mapped.push_back(16'(address));
          writable.push_back(16'(address));
        end
        default: mapped.push_back(16'(address));
      endcase
    end
    foreach (far_addresses[index]) unmapped.push_back(far_addresses[index]);
    note($sformatf("%0d readable, %0d write-only, %0d read-write, %0d unmapped addresses", mapped.size(),
                   write_only.size(), writable.size(), unmapped.size()));
    if (mapped.size() + write_only.size() != REG_COUNT)
      fail($sformatf("the model maps %0d registers, the register table holds %0d", mapped.size() + write_only.size(),
                     REG_COUNT));

    // Reset values
    note("reset values");
    foreach (mapped[index]) begin
      logic [31:0] expected = reg_reset(mapped[index], DESCRIPTORS);
      if (mapped[index] == REG_STATUS) expected = 32'h1;
      if (mapped[index] == REG_IRQ_STATUS) expected = 32'h1;
      reg_expect(mapped[index], expected, "reset value");
      value[mapped[index]] = expected;
    end

    // Write-only registers read 0
    foreach (write_only[index]) reg_expect(write_only[index], 32'h0, "write-only register");

    // Low address bits are ignored
    reg_expect(16'h0001, ID_VALUE, "ID at byte offset 1");
    reg_expect(16'h0023, 32'h4000, "TIMEOUT at byte offset 3");
    reg_expect(16'h0032, 32'h0001_0000, "ENGINE_LIFETIME at byte offset 2");
    reg_expect(16'h0073, 32'h0, "HOLD_DROPPED at byte offset 3");

    // Unmapped addresses
    note("unmapped addresses");
    foreach (unmapped[index]) begin
      reg_expect(unmapped[index], 32'h0, "unmapped read");
      axil_write(unmapped[index], $urandom, 4'($urandom), resp);
      if (resp !== RESP_SLVERR) fail($sformatf("write to unmapped 0x%04h got response %0d", unmapped[index], resp));
    end

    // Read-write registers with byte strobes
    note("read-write registers");
    repeat (3) begin
      foreach (writable[index]) begin
        logic [15:0] address = writable[index];
        logic [31:0] written = $urandom;
        logic [3:0] strobe = 4'($urandom);
        if (address == REG_RESYNC_INTERVAL || address == REG_SHARED_MAX) written = written | 32'h100;

        // Keep the soft reset bit clear here, because it restarts the datapath
        if (address == REG_CTRL) written[0] = 1'b0;
        axil_write(address, written, strobe, resp);
        if (resp !== RESP_OKAY) fail($sformatf("write to 0x%04h got response %0d", address, resp));
        value[address] = reg_apply_write(address, value[address], written, strobe);
        if (address == REG_RESYNC_INTERVAL) begin
          resync_interval = value[address];
          resync_changed_at = cycle;
        end
        reg_expect(address, value[address], "read-write register");
      end
    end

    // Restore the settings that traffic depends on
    foreach (writable[index]) begin
      logic [15:0] address = writable[index];
      value[address] = reg_reset(address, DESCRIPTORS);
      reg_write(address, value[address]);
    end

    // Read-only registers refuse writes
    note("read-only registers");
    foreach (mapped[index]) begin
      if (reg_kind(mapped[index]) == REG_RO) begin
        axil_write(mapped[index], $urandom | 32'h1, 4'($urandom_range(15, 1)), resp);
        if (resp !== RESP_SLVERR)
          fail($sformatf("write to read-only 0x%04h got response %0d", mapped[index], resp));
        if (reg_read_removes(mapped[index])) reg_expect(mapped[index], 32'h0, "empty log after a write");
        else reg_expect(mapped[index], value[mapped[index]], "read-only register after a write");
      end
    end

    // Interrupt status: write one to clear, enables and the output
    note("interrupts");
    reg_write(REG_IRQ_ENABLE, 32'h1);
    wait_cycles(2);
    if (!irq) fail("o_irq low with INIT_DONE set and enabled");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFC0);
    reg_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after writing reserved bits");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing INIT_DONE");
    wait_cycles(2);
    if (irq) fail("o_irq high with IRQ_STATUS clear");

    // Reject and drop events
    begin
      item_t bogus;
      bogus.kind = ITEM_RAW;
      bogus.flow = 12;
      bogus.ticket = 12'd100;
      bogus.skip = 1'b0;
      bogus.desc = '{queue: 12'd3, len: 14'd100, flags: 6'd0, ptr: 32'hFFFF_FFF1};
      bogus.engine = 0;
      complete_at(bogus, cycle + 1);
      manual_flow[13] = 1'b1;
      parser_script.push_back(13);
      `WAIT_FOR(held_items.size() == 1, 100, "ticket of flow 13")
      held_items[0].desc.len = 14'd20;
      packet[held_items[0].desc.ptr].desc.len = 14'd20;
      complete_at(held_items.pop_front(), cycle + 1);
      wait_completions_done();
    end
    reg_write(REG_IRQ_ENABLE, 32'h4);
    wait_cycles(2);
    reg_expect(REG_IRQ_STATUS, 32'h6, "IRQ_STATUS after a reject and a drop");
    if (!irq) fail("o_irq low with DROP set and enabled");
    reg_write(REG_IRQ_STATUS, 32'h4);
    reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after clearing DROP");
    wait_cycles(2);
    if (irq) fail("o_irq high with only REJECT set and DROP enabled");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // Timeout event from a ticket whose completion is lost
    note("timeout event");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing every bit");
    timeout_model.timeout = REGISTERS_TIMEOUT;
    timeout_model.hold_slack = REGISTERS_TIMEOUT / 16 + 16;
    reg_write(REG_TIMEOUT, REGISTERS_TIMEOUT);
    begin
      item_t lost[$];
      manual_flow[14] = 1'b1;
      parser_script.push_back(14);
      take_flow_held(14, 1, lost);
      lose_ticket(14, lost[0].ticket);
      wait_timeouts_applied();
    end
    if (timeout_model.timeouts != 1)
      fail($sformatf("the model times out %0d tickets, the test expects 1", timeout_model.timeouts));
    reg_expect(REG_CNT_TIMEOUTS, timeout_model.timeouts, "CNT_TIMEOUTS after the lost ticket");
    reg_expect(REG_IRQ_STATUS, irq_update(32'h0, 32'h0, 32'(timeout_model.timeouts != 0) << IRQ_TIMEOUT),
               "IRQ_STATUS after the timeout");

    // Check the enable of bit 6 alone and its write-one-to-clear
    reg_write(REG_IRQ_ENABLE, 32'h3F);
    wait_cycles(2);
    if (irq) fail("o_irq high with only TIMEOUT set and its enable off");
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_TIMEOUT));
    wait_cycles(2);
    if (!irq) fail("o_irq low with TIMEOUT set and enabled");
    reg_write(REG_IRQ_STATUS, ~32'(1 << IRQ_TIMEOUT));
    reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_TIMEOUT), "IRQ_STATUS after clearing the other bits");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_TIMEOUT));
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing TIMEOUT");
    wait_cycles(2);
    if (irq) fail("o_irq high with IRQ_STATUS clear");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // Read the logs down to empty
    reg_expect(REG_TIMEOUT_LOG_LOST, timeout_model.timeout_log.lost, "TIMEOUT_LOG_LOST");
    check_log(REG_TIMEOUT_LOG, timeout_model.timeout_log, "TIMEOUT_LOG");
    reg_expect(REG_LATE_LOG_LOST, timeout_model.late_log.lost, "LATE_LOG_LOST");
    check_log(REG_LATE_LOG, timeout_model.late_log, "LATE_LOG");
    timeout_model.timeout = reg_reset(REG_TIMEOUT, DESCRIPTORS);
    reg_write(REG_TIMEOUT, timeout_model.timeout);

    // Reads that meet a write of the same register
    note("reads against writes");
    for (int offset = 0; offset < 5; offset++) read_meets_write(offset);

    // CTRL.SOFT_RESET reads 1 until its sweep has ended
    soft_reset_run("registers");

    // Table reset values
    note("table reset values");
    for (int sample = 0; sample < 4; sample++) begin
      int queue = $urandom_range(QUEUES - 1, 0);
      int group = $urandom_range(GROUPS - 1, 0);
      int port = $urandom_range(PORTS - 1, 0);
      int slot = $urandom_range(CALENDAR_SLOTS - 1, 0);
      int flow = $urandom_range(FLOWS - 1, 0);
      table_expect(TBL_QUEUE, queue, buf_model.table_read(TBL_QUEUE, queue), '1, "QUEUE reset");
      table_expect(TBL_QUEUE_STAT, queue, 64'h0, '1, "QUEUE_STAT reset");
      table_expect(TBL_QUEUE_DROP, queue, 64'h0, '1, "QUEUE_DROP reset");
      table_expect(TBL_GROUP_ADM, group, buf_model.table_read(TBL_GROUP_ADM, group), '1, "GROUP_ADM reset");
      table_expect(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd0, 20'd9216), '1, "QUEUE_SCHED reset");
      table_expect(TBL_GROUP_SCHED, group, pack_group_sched(2'd1, PORT_W'(group % PORTS)), '1, "GROUP_SCHED reset");
      table_expect(TBL_PORT, port, pack_port(16'd32, 16'd0, 16'd0), '1, "PORT reset");
      table_expect(TBL_CALENDAR, slot, pack_calendar(PORT_W'(slot)), '1, "CALENDAR reset");
      if (flow < 12 || flow > 14) table_expect(TBL_FLOW, flow, 64'h0, '1, "FLOW reset");
    end

    // Table writes, read-only fields and refusals
    note("table window errors");
    table_write(TBL_QUEUE_SCHED, 77, pack_queue_sched(3'd3, 20'd10000), 1'b0, "QUEUE_SCHED");
    table_expect(TBL_QUEUE_SCHED, 77, pack_queue_sched(3'd3, 20'd10000), '1, "QUEUE_SCHED after write");
    table_write(TBL_QUEUE_SCHED, 77, pack_queue_sched(3'd3, 20'd9215), 1'b1, "QUEUE_SCHED small quantum");
    table_write(TBL_GROUP_SCHED, 5, pack_group_sched(2'd2, 4'd5), 1'b0, "GROUP_SCHED mode 2");
    table_write(TBL_GROUP_SCHED, 5, pack_group_sched(2'd3, 4'd5), 1'b1, "GROUP_SCHED mode 3");
    table_write(TBL_GROUP_SCHED, 5, pack_group_sched(2'd1, 4'd5), 1'b0, "GROUP_SCHED restore");
    table_write(TBL_PORT, 4, 64'hFFFF_FFFF_FFFF_FFFF, 1'b0, "PORT all ones");
    table_expect(TBL_PORT, 4, pack_port(16'hFFFF, 16'd0, 16'd0), '1, "PORT read-only fields");
    table_write(TBL_PORT, 4, pack_port(16'd32, 16'd0, 16'd0), 1'b0, "PORT restore");
    table_write(TBL_QUEUE_STAT, 9, 64'd5, 1'b1, "QUEUE_STAT write");
    table_write(8'h7F, 0, 64'd0, 1'b1, "unknown table");
    table_write(8'h00, 0, 64'd0, 1'b1, "table 0");
    table_write(TBL_PORT, PORTS, 64'd8, 1'b1, "PORT beyond the table");
    table_write(TBL_CALENDAR, CALENDAR_SLOTS, 64'd0, 1'b1, "CALENDAR beyond the table");
    table_write(TBL_FLOW, FLOWS, 64'd0, 1'b1, "FLOW beyond the table");
    begin
      logic [63:0] unused;
      bit error;
      table_access(TBL_GROUP_ADM, GROUPS, 1'b0, '0, unused, error);
      if (!error) fail("read of GROUP_ADM beyond the table without ERROR");
    end
    axil_write(REG_TBL_CMD, 32'h3, 4'hF, resp);
    if (resp !== RESP_SLVERR) fail("TBL_CMD with both bits not refused with SLVERR");
    drain("registers");
    check_counters();
  endtask

  // Every descriptor of the pool in use, then POOL drops
  task automatic test_pool();
    int extra = 12;
    start_block();
    traffic_defaults();
    pick_flows(256);
    latency_fixed = 20;
    engine_by_flow = 1'b1;
    hold_ports();
    note("filling the pool");
    run_tickets(DESCRIPTORS + extra);
    wait_completions_done();
    if (buf_model.cnt.drops[DROP_POOL] == 0) fail("the model saw no POOL drop");
    reg_expect(REG_FREE_COUNT, 32'(buf_model.free_count()), "FREE_COUNT with the pool full");
    check_counters();
    open_ports(32);
    drain("pool");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Stuck-ticket timeout and its logs

  localparam logic [31:0] TOP_TIMEOUT = 32'd2048;
  localparam logic [31:0] TOP_LIFETIME = 32'd16384;
  localparam logic [31:0] IRQ_TIMEOUT_MASK = 32'(1 << IRQ_TIMEOUT);

  function automatic int held_count(input int flow);
    int count = 0;
    foreach (held_items[index]) if (held_items[index].flow == flow) count++;
    return count;
  endfunction

  // Take the held tickets of one flow, in ticket order
  task automatic take_flow_held(input int flow, input int count, output item_t items[$]);
    int index = 0;
    items.delete();
    `WAIT_FOR(held_count(flow) >= count, 2000, $sformatf("%0d tickets of flow %0d", count, flow))
    while (index < held_items.size()) begin
      if (held_items[index].flow == flow) begin
        items.push_back(held_items[index]);
        held_items.delete(index);
      end else begin
        index++;
      end
    end
  endtask

  task automatic wait_timeouts_applied(input longint limit = 4 * TOP_TIMEOUT);
    `WAIT_FOR(lost_ticket.size() == 0, limit, $sformatf("%0d lost tickets to time out", lost_ticket.size()))

    // Let the counters catch up
    wait_cycles(40);
  endtask

  // Read a log until it is empty; every read removes the oldest entry
  task automatic check_log(input logic [15:0] address, input ref_event_log log, input string what);
    int count = log.entries.size();
    note($sformatf("reading %0d entries of %s", count, what));
    for (int index = 0; index <= count; index++) begin
      logic [31:0] expected = log.read();
      reg_expect(address, expected, $sformatf("%s read %0d of %0d", what, index + 1, count + 1));
    end
  endtask

  // Read a log whose entries may come in any order, because timeouts that waited for a
  // range are taken in an order the specification leaves free
  task automatic check_log_any_order(input logic [15:0] address, input ref_event_log log,
                                     input string what);
    int count = log.entries.size();
    int left[logic [31:0]];
    note($sformatf("reading %0d entries of %s in any order", count, what));
    for (int index = 0; index < count; index++) left[log.read()]++;
    for (int index = 0; index <= count; index++) begin
      logic [31:0] data;
      reg_read(address, data);
      if (index == count) begin
        if (data !== 32'h0) fail($sformatf("%s read %0d of %0d reads %h, expected 0", what, index + 1, count + 1, data));
      end else if (!left.exists(data) || left[data] == 0) begin
        fail($sformatf("%s read %0d of %0d reads %h, which the model does not hold", what, index + 1, count + 1, data));
      end else begin
        left[data]--;
      end
    end
  endtask

  // IRQ_STATUS.TIMEOUT and o_irq, with only the TIMEOUT enable in use
  task automatic check_timeout_irq(input bit set, input bit enabled, input string where);
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    if (status[IRQ_TIMEOUT] != set)
      fail($sformatf("IRQ_STATUS.TIMEOUT reads %0d %s, expected %0d", status[IRQ_TIMEOUT], where, set));
    wait_cycles(2);
    if (irq != (set && enabled))
      fail($sformatf("o_irq is %0d %s, expected %0d", irq, where, set && enabled));
  endtask

  // Background traffic keeps running, so wait for the directed completions only
  task automatic wait_direct_done();
    `WAIT_FOR(direct_items.size() == 0, 2000, "directed completions")
    wait_cycles(40);
  endtask

  // Late completion of a timed-out ticket, which the model must call late too
  function automatic void send_late(input item_t item, input longint at);
    item.kind = ITEM_RAW;
    complete_at(item, at);
  endfunction

  task automatic test_timeout_logs();
    int lossy = 10;
    int dead = 11;
    int lost_tickets[$] = '{2, 3, 9, 25};
    int table_flows[$];
    item_t items[$];
    item_t lossy_items[$];
    longint late_before;
    start_block();
    traffic_defaults();

    // Timeout settings over the bus, mirrored in the model
    note("timeout settings");
    timeout_mode = 1'b1;
    lost_ticket.delete();
    lost_flows.delete();
    timeout_model.timeout = TOP_TIMEOUT;
    timeout_model.engine_lifetime = TOP_LIFETIME;
    timeout_model.hold_slack = TOP_TIMEOUT / 16 + 16;
    reg_write(REG_TIMEOUT, TOP_TIMEOUT);
    reg_write(REG_ENGINE_LIFETIME, TOP_LIFETIME);
    reg_expect(REG_TIMEOUT, TOP_TIMEOUT, "TIMEOUT");
    reg_expect(REG_ENGINE_LIFETIME, TOP_LIFETIME, "ENGINE_LIFETIME");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // Background flows that always complete in time
    random_traffic_knobs();
    resend_percent = 0;
    out_of_window_percent = 0;
    latency_max = 600;
    parser_percent = 25;
    pick_flows(16);
    manual_flow[lossy] = 1'b1;
    manual_flow[dead] = 1'b1;
    for (int flow = 20; flow < 36; flow++) begin
      table_flows.push_back(flow);
      manual_flow[flow] = 1'b1;
    end
    parser_on = 1'b1;

    // Lossy engine: four tickets never come back, the rest in random order
    note("lossy engine");
    repeat (32) parser_script.push_back(lossy);
    take_flow_held(lossy, 32, lossy_items);
    items = lossy_items;
    items.shuffle();
    foreach (items[index]) begin
      if (listed(int'(items[index].ticket), lost_tickets)) lose_ticket(lossy, items[index].ticket);
      else complete_at(items[index], cycle + 1);
    end
    wait_timeouts_applied();
    reg_expect(REG_CNT_TIMEOUTS, timeout_model.timeouts, "CNT_TIMEOUTS after the lossy engine");
    check_timeout_irq(1'b1, 1'b0, "after the lossy engine, enable off");
    reg_write(REG_IRQ_ENABLE, IRQ_TIMEOUT_MASK);
    check_timeout_irq(1'b1, 1'b1, "after the lossy engine, enable on");
    reg_write(REG_IRQ_STATUS, IRQ_TIMEOUT_MASK);
    check_timeout_irq(1'b0, 1'b1, "after clearing");
    check_log(REG_TIMEOUT_LOG, timeout_model.timeout_log, "TIMEOUT_LOG");

    // Late completions of two lost tickets, one of them twice
    note("late completions");
    late_before = order_model.cnt.late;
    send_late(lossy_items[3], cycle + 2);
    send_late(lossy_items[25], cycle + 20);
    send_late(lossy_items[3], cycle + 40);
    wait_direct_done();
    if (order_model.cnt.late != late_before + 3)
      fail($sformatf("the model calls %0d of 3 completions late", order_model.cnt.late - late_before));
    reg_expect(REG_CNT_LATE, order_model.cnt.late, "CNT_LATE");
    check_log(REG_LATE_LOG, timeout_model.late_log, "LATE_LOG");

    // Dead engine: 24 timeouts into a log of 16
    note("dead engine");
    repeat (24) parser_script.push_back(dead);
    take_flow_held(dead, 24, items);
    foreach (items[index]) lose_ticket(dead, items[index].ticket);
    wait_timeouts_applied();
    reg_expect(REG_CNT_TIMEOUTS, timeout_model.timeouts, "CNT_TIMEOUTS after the dead engine");
    check_timeout_irq(1'b1, 1'b1, "after the dead engine");
    reg_expect(REG_TIMEOUT_LOG_LOST, timeout_model.timeout_log.lost, "TIMEOUT_LOG_LOST");
    check_log(REG_TIMEOUT_LOG, timeout_model.timeout_log, "TIMEOUT_LOG after overflow");
    reg_write(REG_IRQ_STATUS, IRQ_TIMEOUT_MASK);
    check_timeout_irq(1'b0, 1'b1, "after clearing the dead engine's timeouts");

    // Twenty late completions of the dead flow into a log of 16
    note("late log overflow");
    for (int index = 0; index < 20; index++) send_late(items[index], cycle + 2 + 3 * index);
    wait_direct_done();
    reg_expect(REG_LATE_LOG_LOST, timeout_model.late_log.lost, "LATE_LOG_LOST");
    check_log(REG_LATE_LOG, timeout_model.late_log, "LATE_LOG after overflow");

    // Sixteen more ranges, 200 cycles apart
    note("hold table");
    foreach (table_flows[index]) begin
      item_t single[$];
      parser_script.push_back(table_flows[index]);
      take_flow_held(table_flows[index], 1, single);
      lose_ticket(table_flows[index], single[0].ticket);
      wait_cycles(200);
    end
    wait_timeouts_applied(4 * TOP_TIMEOUT + 2 * TOP_LIFETIME);
    reg_expect(REG_CNT_TIMEOUTS, timeout_model.timeouts, "CNT_TIMEOUTS after the hold table");
    check_timeout_irq(1'b1, 1'b1, "after the hold table");
    check_log_any_order(REG_TIMEOUT_LOG, timeout_model.timeout_log, "TIMEOUT_LOG of the hold table");
    reg_expect(REG_TIMEOUT_LOG_LOST, timeout_model.timeout_log.lost, "TIMEOUT_LOG_LOST after the hold table");
    measure("timeouts", real'(timeout_model.timeouts));

    // Background flows in order and exactly once
    parser_on = 1'b0;
    drain("timeout");
    check_counters();
    check_pool();
  endtask
