  // ---------------------------------------------------------------------------
  // Shaping at the queue and group levels, from the specification

  localparam int JUMBO_MIN = 8000;
  localparam int SHAPED_CROWD = 200;
  localparam int SHAPED_CROWD_GROUP = 2;
  localparam int SHAPED_CROWD_FIRST = 2048;
  localparam int SMALL_MEAN = 791;
  localparam int SMALL_MAX = 1518;
  localparam int QUEUES_PER_GROUP = QUEUES / GROUPS;
  localparam longint RETURN_EARLY = 64;
  localparam longint RETURN_LATE = 320;

  function automatic int first_queue_of(input int group);
    return group * QUEUES_PER_GROUP;
  endfunction

  // Bytes of a node in the window beyond its expected rate
  function automatic real rate_error(input int level, input int index, input real expected_rate);
    return window_bytes(level, index) - expected_rate * real'(cycle - window_start);
  endfunction

  // Sends of a queue up to and including a cycle
  function automatic int sends_until(input int queue, input longint last);
    int count = 0;
    foreach (send_times[queue][index]) if (send_times[queue][index] <= last) count++;
    return count;
  endfunction

  // First send of a queue after a cycle, or -1
  function automatic longint send_after(input int queue, input longint start, input int skip);
    int seen = 0;
    foreach (send_times[queue][index]) begin
      if (send_times[queue][index] > start) begin
        if (seen == skip) return send_times[queue][index];
        seen++;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Target (b): jumbo frames at 1 Gb/s, 200 shaped queues under one group, a
  // shaped group beside an unshaped one under a shaped port, and a group above
  // its committed rate whose shaped port is not congested, in one window

  task automatic test_shape_levels();
    int jumbo[4] = '{16, 17, 18, 19};
    real jumbo_gbps[4] = '{1.0, 1.0, 1.2, 1.5};
    int jumbo_burst[4] = '{LEN_MAX, 20000, LEN_MAX, 30000};
    int crowd[$];
    int shaped_group = 4;
    int plain_group = 20;
    int shaped_port = 4;
    int green_group = 6;
    int green_port = 6;
    logic [RATE_W-1:0] rate;
    real worst = 0.0;
    real crowd_tolerance = 0.0;
    real tolerance;
    longint cycles;
    watchdog_cycles = 1800000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();

    note("1 to 1.5 Gb/s queues with jumbo frames under group 1");
    foreach (jumbo[index]) begin
      rate = rate_of_gbps(jumbo_gbps[index]);
      set_shape(LEVEL_QUEUE, jumbo[index], 1'b1, rate, jumbo_burst[index]);
      hier_model.queue_peak[jumbo[index]] = rate_bytes(rate);
      hier_model.backlog(jumbo[index], real'(JUMBO_MIN + LEN_MAX) / 2.0);
      watch(LEVEL_QUEUE, jumbo[index], rate, jumbo_burst[index]);
    end

    note("200 queues at 1 to 2 Gb/s moved under group 2");
    for (int index = 0; index < SHAPED_CROWD; index++) begin
      int queue = SHAPED_CROWD_FIRST + index;
      int burst = $urandom_range(20000, LEN_MAX);
      rate = rate_of_gbps(1.0 + real'($urandom_range(1000, 0)) / 1000.0);
      move_queue(queue, SHAPED_CROWD_GROUP);
      hier_model.queue_group[queue] = SHAPED_CROWD_GROUP;
      set_shape(LEVEL_QUEUE, queue, 1'b1, rate, burst);
      hier_model.queue_peak[queue] = rate_bytes(rate);
      hier_model.backlog(queue, real'(LEN_MIN + LEN_MAX) / 2.0);
      watch(LEVEL_QUEUE, queue, rate, burst);
      crowd.push_back(queue);
    end

    note("group 4 at 20 Gb/s beside unshaped group 20 under port 4 at 50 Gb/s");
    rate = rate_of_gbps(50.0);
    set_shape(LEVEL_PORT, shaped_port, 1'b1, rate, 50000);
    hier_model.port_peak[shaped_port] = rate_bytes(rate);
    watch(LEVEL_PORT, shaped_port, rate, 50000);
    rate = rate_of_gbps(20.0);
    set_shape(LEVEL_GROUP, shaped_group, 1'b1, rate, 30000);
    hier_model.group_peak[shaped_group] = rate_bytes(rate);
    watch(LEVEL_GROUP, shaped_group, rate, 30000);

    note("group 6 committed 20 Gb/s and peak 50 Gb/s alone under port 6 in shaped mode at 60 Gb/s");
    set_port_mode(green_port, ARB_SHAPED);
    hier_model.port_mode[green_port] = ARB_SHAPED;
    rate = rate_of_gbps(60.0);
    set_shape(LEVEL_PORT, green_port, 1'b1, rate, 60000);
    hier_model.port_peak[green_port] = rate_bytes(rate);
    rate = rate_of_gbps(20.0);
    set_shape(LEVEL_GROUP, green_group, 1'b0, rate, 20000);
    hier_model.group_committed[green_group] = rate_bytes(rate);
    rate = rate_of_gbps(50.0);
    set_shape(LEVEL_GROUP, green_group, 1'b1, rate, 30000);
    hier_model.group_peak[green_group] = rate_bytes(rate);
    watch(LEVEL_GROUP, green_group, rate, 30000);

    for (int index = 0; index < 4; index++) begin
      hier_model.backlog(first_queue_of(shaped_group) + index, real'(SMALL_MEAN));
      hier_model.backlog(first_queue_of(plain_group) + index, real'(SMALL_MEAN));
      hier_model.backlog(first_queue_of(green_group) + index, real'(SMALL_MEAN));
    end
    hier_model.compute();

    feed_start();
    foreach (jumbo[index]) feed(jumbo[index], JUMBO_MIN, LEN_MAX, 3);
    foreach (crowd[index]) feed(crowd[index], LEN_MIN, LEN_MAX, 3);
    for (int index = 0; index < 4; index++) begin
      feed(first_queue_of(shaped_group) + index, LEN_MIN, SMALL_MAX, 8);
      feed(first_queue_of(plain_group) + index, LEN_MIN, SMALL_MAX, 8);
      feed(first_queue_of(green_group) + index, LEN_MIN, SMALL_MAX, 8);
    end
    wait_completions_done();
    open_ports(32);

    settle_and_mark(40000);
    run_window(SHAPE_WINDOW);
    cycles = cycle - window_start;

    // Jumbo queues
    foreach (jumbo[index]) begin
      int queue = jumbo[index];
      if (!hier_model.queue_at_peak(queue)) fail($sformatf("the model holds queue %0d below its peak", queue));
      check_rate($sformatf("jumbo_queue_%0d", queue), LEVEL_QUEUE, queue, hier_model.queue_rate[queue],
                 shape_tolerance(hier_model.queue_rate[queue], cycles));
    end

    // The 200 queues, each to its own peak, and their group to the sum
    foreach (crowd[index]) begin
      int queue = crowd[index];
      real error = rate_error(LEVEL_QUEUE, queue, hier_model.queue_rate[queue]);
      real allowed = shape_tolerance(hier_model.queue_rate[queue], cycles);
      real share = ((error < 0.0) ? -error : error) / allowed;
      if (!hier_model.queue_at_peak(queue)) fail($sformatf("the model holds queue %0d below its peak", queue));
      if (share > worst) worst = share;
      crowd_tolerance += allowed;
      if (error > allowed || error < -allowed)
        fail($sformatf("queue %0d of the 200 sent %0.0f bytes in %0d cycles, expected %0.0f within %0.0f", queue,
                       window_bytes(LEVEL_QUEUE, queue), cycles, hier_model.queue_rate[queue] * real'(cycles),
                       allowed));
    end
    measure("crowd200_worst_error_fraction_of_tolerance", worst);
    check_rate("crowd200_group_2", LEVEL_GROUP, SHAPED_CROWD_GROUP, hier_model.group_rate[SHAPED_CROWD_GROUP],
               crowd_tolerance);

    // Shaped group under a shaped port
    if (!hier_model.group_at_peak(shaped_group)) fail("the model holds group 4 below its peak");
    if (!hier_model.port_at_peak(shaped_port)) fail("the model holds port 4 below its peak");
    check_rate("shaped_group_4", LEVEL_GROUP, shaped_group, hier_model.group_rate[shaped_group],
               shape_tolerance(hier_model.group_rate[shaped_group], cycles));
    check_rate("shaped_port_4", LEVEL_PORT, shaped_port, hier_model.port_rate[shaped_port],
               shape_tolerance(hier_model.port_rate[shaped_port], cycles));
    tolerance = shape_tolerance(hier_model.group_rate[shaped_group], cycles) +
        shape_tolerance(hier_model.port_rate[shaped_port], cycles);
    check_rate("plain_group_20_beside_shaped", LEVEL_GROUP, plain_group, hier_model.group_rate[plain_group], tolerance);
    for (int index = 0; index < 4; index++) begin
      int queue = first_queue_of(shaped_group) + index;
      check_rate($sformatf("shaped_group_4_share_queue_%0d", queue), LEVEL_QUEUE, queue,
                 hier_model.queue_rate[queue], share_tolerance(hier_model.queue_rate[queue], cycles, QUANTUM_MIN));
    end

    // Above its committed rate, the parent not congested
    if (!hier_model.group_at_peak(green_group)) fail("the model holds group 6 below its peak");
    check_rate("above_committed_group_6", LEVEL_GROUP, green_group, hier_model.group_rate[green_group],
               shape_tolerance(hier_model.group_rate[green_group], cycles));
    report_watches();
    feed_stop();
    drain("shaped levels");
    check_counters();
    cover_point("many_shaped_queues");
    cover_point("group_under_shaped_port");
  endtask

  // ---------------------------------------------------------------------------
  // A group above its committed rate, then its shaped port congested: green
  // children are served before red ones, so every committed rate is met

  task automatic test_shape_green();
    int port = 6;
    int above = 6;
    int second = 22;
    int plain = 38;
    logic [RATE_W-1:0] port_peak = rate_of_gbps(60.0);
    logic [RATE_W-1:0] above_committed = rate_of_gbps(20.0);
    logic [RATE_W-1:0] above_peak = rate_of_gbps(50.0);
    logic [RATE_W-1:0] second_committed = rate_of_gbps(20.0);
    longint cycles;
    real ceiling;
    real tolerance;
    watchdog_cycles = 1600000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();

    set_port_mode(port, ARB_SHAPED);
    hier_model.port_mode[port] = ARB_SHAPED;
    set_shape(LEVEL_PORT, port, 1'b1, port_peak, 60000);
    hier_model.port_peak[port] = rate_bytes(port_peak);
    watch(LEVEL_PORT, port, port_peak, 60000);
    set_shape(LEVEL_GROUP, above, 1'b0, above_committed, 20000);
    set_shape(LEVEL_GROUP, above, 1'b1, above_peak, 30000);
    hier_model.group_committed[above] = rate_bytes(above_committed);
    hier_model.group_peak[above] = rate_bytes(above_peak);
    watch(LEVEL_GROUP, above, above_peak, 30000);
    set_shape(LEVEL_GROUP, second, 1'b0, second_committed, 20000);
    hier_model.group_committed[second] = rate_bytes(second_committed);

    note("group 6 alone, above its committed rate");
    feed_start();
    for (int index = 0; index < 4; index++) begin
      feed(first_queue_of(above) + index, LEN_MIN, SMALL_MAX, 8);
      hier_model.backlog(first_queue_of(above) + index, real'(SMALL_MEAN));
    end
    hier_model.compute();
    wait_completions_done();
    open_ports(32);
    settle_and_mark(20000);
    wait_cycles(100000);
    cycles = cycle - window_start;
    check_rate("green_phase1_group_6_at_peak", LEVEL_GROUP, above, hier_model.group_rate[above],
               shape_tolerance(hier_model.group_rate[above], cycles));
    check_rate("green_phase1_port_6_uncongested", LEVEL_PORT, port, hier_model.port_rate[port],
               shape_tolerance(hier_model.port_rate[port], cycles));

    note("port 6 congested by groups 22 and 38");
    for (int index = 0; index < 4; index++) begin
      feed(first_queue_of(second) + index, LEN_MIN, SMALL_MAX, 8);
      feed(first_queue_of(plain) + index, LEN_MIN, SMALL_MAX, 8);
      hier_model.backlog(first_queue_of(second) + index, real'(SMALL_MEAN));
      hier_model.backlog(first_queue_of(plain) + index, real'(SMALL_MEAN));
    end
    hier_model.compute();
    settle_and_mark(20000);
    run_window(SHAPE_WINDOW);
    cycles = cycle - window_start;
    if (!hier_model.port_at_peak(port)) fail("the model holds port 6 below its peak");
    check_rate("green_phase2_port_6", LEVEL_PORT, port, hier_model.port_rate[port],
               shape_tolerance(hier_model.port_rate[port], cycles));
    check_floor("green_phase2_group_6_committed", LEVEL_GROUP, above, rate_bytes(above_committed),
                shape_tolerance(rate_bytes(above_committed), cycles));
    check_floor("green_phase2_group_22_committed", LEVEL_GROUP, second, rate_bytes(second_committed),
                shape_tolerance(rate_bytes(second_committed), cycles));

    // The always red group gets at most what the committed rates leave
    ceiling = rate_bytes(port_peak) - rate_bytes(above_committed) - rate_bytes(second_committed);
    tolerance = shape_tolerance(rate_bytes(port_peak), cycles) + shape_tolerance(rate_bytes(above_committed), cycles) +
        shape_tolerance(rate_bytes(second_committed), cycles);
    measure("green_phase2_red_group_38_gbps", window_bytes(LEVEL_GROUP, plain) / real'(cycles) * GBPS_PER_BYTE_RATE);
    measure("green_phase2_red_group_38_ceiling_gbps", ceiling * GBPS_PER_BYTE_RATE);
    if (window_bytes(LEVEL_GROUP, plain) > ceiling * real'(cycles) + tolerance)
      fail($sformatf("red group %0d sent %0.0f bytes in %0d cycles, more than the %0.0f that the committed rates leave",
                     plain, window_bytes(LEVEL_GROUP, plain), cycles, ceiling * real'(cycles)));

    // The model's split of the red share is printed, not checked
    measure("green_phase2_model_group_6_gbps", hier_model.group_rate[above] * GBPS_PER_BYTE_RATE);
    measure("green_phase2_model_group_22_gbps", hier_model.group_rate[second] * GBPS_PER_BYTE_RATE);
    measure("green_phase2_model_group_38_gbps", hier_model.group_rate[plain] * GBPS_PER_BYTE_RATE);
    report_watches();
    feed_stop();
    drain("green before red");
    check_counters();
    cover_point("green_then_congested");
  endtask

  // ---------------------------------------------------------------------------
  // Corner case (b): a peak bucket rewritten while its node is parked, at the
  // queue and at the group level, to a higher rate that still parks, to a
  // higher rate that makes the node pickable at once, and to a lower rate

  localparam int REWRITES = 6;

  task automatic test_shape_rewrite();
    int levels[REWRITES] = '{LEVEL_QUEUE, LEVEL_GROUP, LEVEL_QUEUE, LEVEL_GROUP, LEVEL_QUEUE, LEVEL_GROUP};
    int nodes[REWRITES] = '{128, 9, 160, 11, 192, 13};
    real before_gbps[REWRITES] = '{1.0, 1.0, 10.0, 10.0, 1.0, 1.0};
    real after_gbps[REWRITES] = '{3.0, 3.0, 2.0, 2.0, 10.0, 10.0};
    int queues[REWRITES];
    logic [RATE_W-1:0] old_rate[REWRITES];
    logic [RATE_W-1:0] new_rate[REWRITES];
    longint written_from[REWRITES];
    longint written_to[REWRITES];
    longint due_low[REWRITES];
    longint due_high[REWRITES];
    int sends_before[REWRITES];
    watchdog_cycles = 800000;
    start_block();
    hold_ports();
    foreach (nodes[index]) begin
      queues[index] = (levels[index] == LEVEL_QUEUE) ? nodes[index] : first_queue_of(nodes[index]);
      old_rate[index] = rate_of_gbps(before_gbps[index]);
      new_rate[index] = rate_of_gbps(after_gbps[index]);
      set_shape(levels[index], nodes[index], 1'b1, old_rate[index], LEN_MAX);
      watch(levels[index], nodes[index], old_rate[index], LEN_MAX);
      send_log_queue[queues[index]] = 1'b1;
    end
    feed_start();
    foreach (queues[index]) feed(queues[index], LEN_MAX, LEN_MAX, 3);
    wait_completions_done();
    open_ports(32);

    // Rewrite each node shortly after one of its sends, while it is parked
    foreach (nodes[index]) begin
      int queue = queues[index];
      longint ends[2];
      note($sformatf("%s %0d: %0.1f to %0.1f Gb/s while parked", level_name(levels[index]), nodes[index],
                     before_gbps[index], after_gbps[index]));
      wait_send(queue, 40000);
      wait_cycles(300);
      written_from[index] = cycle;
      set_shape(levels[index], nodes[index], 1'b1, new_rate[index], LEN_MAX);
      written_to[index] = cycle;
      watch(levels[index], nodes[index], new_rate[index], LEN_MAX);
      sends_before[index] = sends_until(queue, written_from[index]);
      if (sends_until(queue, written_to[index]) != sends_before[index] && after_gbps[index] < before_gbps[index])
        fail($sformatf("%s %0d sent while its lower rate was written", level_name(levels[index]), nodes[index]));

      // The write lands between the two cycles, so both bound the new due time
      ends[0] = written_from[index];
      ends[1] = written_to[index];
      foreach (ends[side]) begin
        longint tokens = shape_tokens_backlogged(old_rate[index], BURST_W'(LEN_MAX), send_times[queue][0],
                                                 longint'(sends_until(queue, ends[side])) * LEN_MAX, ends[side]);
        longint due = shape_rewrite_due(tokens, old_rate[index], new_rate[index], BURST_W'(LEN_MAX), ends[side]);
        if (side == 0) due_low[index] = due;
        else due_high[index] = due;
      end
      note($sformatf("due between cycles %0d and %0d", due_low[index], due_high[index]));
    end

    // Wait for two more sends of every node, then check each against its due time
    foreach (queues[index]) begin
      `WAIT_FOR(send_after(queues[index], written_from[index], 1) >= 0, 60000,
                $sformatf("two sends of queue %0d after the rewrite", queues[index]))
    end
    foreach (queues[index]) begin
      int queue = queues[index];
      longint next = send_after(queue, written_from[index], 0);
      longint second = send_after(queue, written_from[index], 1);
      longint old_due = send_times[queue][sends_before[index]-1] +
          longint'(real'(LEN_MAX) / rate_bytes(old_rate[index]));
      string name = $sformatf("rewrite_%s_%0d_%0.0fg_to_%0.0fg", level_name(levels[index]), nodes[index],
                              before_gbps[index], after_gbps[index]);
      measure($sformatf("%s_next_send_after_due", name), real'(next - due_high[index]));
      if (next < 0) continue;
      if (next < due_low[index] - RETURN_EARLY)
        fail($sformatf("%s %0d sent at cycle %0d, before its new due time %0d", level_name(levels[index]),
                       nodes[index], next, due_low[index]));
      if (next > due_high[index] + RETURN_LATE)
        fail($sformatf("%s %0d sent at cycle %0d, later than its new due time %0d allows (old due time %0d)",
                       level_name(levels[index]), nodes[index], next, due_high[index], old_due));

      // A node that still parks at the new rate waits one frame for the next send
      if (new_rate[index] <= rate_of_gbps(4.0)) begin
        longint interval = second - next;
        longint expected = longint'(real'(LEN_MAX) / rate_bytes(new_rate[index]));
        measure($sformatf("%s_second_interval", name), real'(interval));
        if (interval < expected - RETURN_LATE || interval > expected + RETURN_LATE)
          fail($sformatf("%s %0d sent again %0d cycles after its first send at the new rate, expected %0d",
                         level_name(levels[index]), nodes[index], interval, expected));
      end
    end
    send_log_queue.delete();
    report_watches();
    feed_stop();
    drain("rewrites while parked");
    check_counters();
    cover_point("parked_rewrite_levels");
  endtask

  // ---------------------------------------------------------------------------
  // Corner case (c): 256 queues due in one fine slot and 256 due in one coarse
  // slot, spread over every port

  localparam int WHEEL_SIDE = 256;
  localparam longint FINE_LEAD = 30000;
  localparam longint COARSE_LEAD = 120000;
  localparam longint COARSE_SLOT = 65536;

  task automatic test_wheel_crowd();
    logic [RATE_W-1:0] fine_rate = rate_of_gbps(1.0);
    logic [RATE_W-1:0] coarse_rate = rate_of_gbps(0.25);
    real due[2 * WHEEL_SIDE];
    longint target[2];
    int feed_flow = 2048;
    watchdog_cycles = 900000;
    start_block();
    traffic_defaults();
    latency_fixed = 4;
    engine_by_flow = 1'b1;
    hold_ports();

    note("256 queues at 1 Gb/s under groups 0 to 15 and 256 at 0.25 Gb/s under groups 16 to 31");
    for (int queue = 0; queue < 2 * WHEEL_SIDE; queue++) begin
      set_shape(LEVEL_QUEUE, queue, 1'b1, (queue < WHEEL_SIDE) ? fine_rate : coarse_rate, LEN_MAX);
      send_log_queue[queue] = 1'b1;
    end

    note("one frame per queue empties each bucket");
    for (int queue = 0; queue < 2 * WHEEL_SIDE; queue++) begin
      desc_script_queue.push_back(queue);
      desc_script_len.push_back(LEN_MAX);
      parser_script.push_back(feed_flow);
    end
    wait_completions_done();
    open_ports(32);
    `WAIT_FOR(wheel_sends_at_least(1), 20000, "the first frame of every queue")

    // Size each second frame so that every queue of a side is due at one cycle
    target[0] = 0;
    target[1] = 0;
    for (int queue = 0; queue < 2 * WHEEL_SIDE; queue++) begin
      int side = (queue < WHEEL_SIDE) ? 0 : 1;
      if (send_times[queue][0] > target[side]) target[side] = send_times[queue][0];
    end
    target[0] += FINE_LEAD;
    target[1] += COARSE_LEAD;
    note($sformatf("second and third frames, due at cycles %0d and %0d", target[0], target[1]));
    for (int queue = 0; queue < 2 * WHEEL_SIDE; queue++) begin
      int side = (queue < WHEEL_SIDE) ? 0 : 1;
      logic [RATE_W-1:0] rate = side ? coarse_rate : fine_rate;
      int len = shape_len_due_at(rate, send_times[queue][0], target[side]);
      due[queue] = shape_due_after(rate, send_times[queue][0], len);
      desc_script_queue.push_back(queue);
      desc_script_len.push_back(len);
      parser_script.push_back(feed_flow);
      desc_script_queue.push_back(queue);
      desc_script_len.push_back(LEN_MAX);
      parser_script.push_back(feed_flow);
    end
    wait_completions_done();
    `WAIT_FOR(wheel_sends_at_least(2), 20000, "the second frame of every queue")
    for (int side = 0; side < 2; side++) begin
      int densest = 0;
      string name = (side == 0) ? "fine" : "coarse";
      for (int anchor = side * WHEEL_SIDE; anchor < (side + 1) * WHEEL_SIDE; anchor++) begin
        int crowded = 0;
        for (int other = side * WHEEL_SIDE; other < (side + 1) * WHEEL_SIDE; other++)
          if (due[other] >= due[anchor] && due[other] < due[anchor] + 64.0) crowded++;
        if (crowded > densest) densest = crowded;
      end
      measure($sformatf("wheel_%s_nodes_due_in_one_slot_time", name), real'(densest));
      if (densest <= 64) fail($sformatf("at most %0d queues fall due within 64 cycles, no slot is crowded", densest));
    end

    note("returns from the crowded slots");
    `WAIT_FOR(wheel_sends_at_least(3), COARSE_LEAD + COARSE_SLOT + 8 * WHEEL_SIDE,
              "the third frame of every queue")
    for (int side = 0; side < 2; side++) begin
      real earliest = 1.0e18;
      real latest = -1.0e18;
      real late_limit = real'(4 * WHEEL_SIDE + RETURN_LATE) + (side ? real'(COARSE_SLOT) : 0.0);
      string name = (side == 0) ? "fine" : "coarse";
      for (int queue = side * WHEEL_SIDE; queue < (side + 1) * WHEEL_SIDE; queue++) begin
        real lateness;
        if (send_times[queue].size() < 3) continue;
        lateness = real'(send_times[queue][2]) - due[queue];
        if (lateness < earliest) earliest = lateness;
        if (lateness > latest) latest = lateness;
        if (lateness < -real'(RETURN_EARLY))
          fail($sformatf("queue %0d returned %0.0f cycles before its due time", queue, -lateness));
        if (lateness > late_limit)
          fail($sformatf("queue %0d returned %0.0f cycles after its due time", queue, lateness));
      end
      measure($sformatf("wheel_%s_return_earliest_cycles", name), earliest);
      measure($sformatf("wheel_%s_return_latest_cycles", name), latest);
    end

    // Within one group the returns are served in return order, so the third
    // frames leave in park order wherever the later park is due no earlier
    for (int group = 0; group < 2 * WHEEL_SIDE / QUEUES_PER_GROUP; group++) begin
      for (int ahead = first_queue_of(group); ahead < first_queue_of(group + 1); ahead++) begin
        for (int behind = first_queue_of(group); behind < first_queue_of(group + 1); behind++) begin
          if (behind == ahead || send_times[ahead].size() < 3 || send_times[behind].size() < 3) continue;
          if (send_times[behind][1] > send_times[ahead][1] && due[behind] >= due[ahead] &&
              send_times[behind][2] < send_times[ahead][2])
            fail($sformatf("queue %0d returned before queue %0d, parked ahead of it and due no later", behind,
                           ahead));
        end
      end
    end
    send_log_queue.delete();
    drain("crowded wheel slots");
    check_counters();
    cover_point("crowded_fine_coarse");
  endtask

  function automatic bit wheel_sends_at_least(input int frames);
    for (int queue = 0; queue < 2 * WHEEL_SIDE; queue++) begin
      if (!send_times.exists(queue) || send_times[queue].size() < frames) return 1'b0;
    end
    return 1'b1;
  endfunction
