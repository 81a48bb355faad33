  // ---------------------------------------------------------------------------
  // Classes of a shaped group and strict priority switched to DWRR

  localparam int SHARE_PERIOD = 2000;
  localparam int SHARE_SAMPLES = 20;
  localparam int TIER_SETTLE = 20000;
  localparam longint GREEN_WINDOW = 250000;

  // Least length of each listed queue while the watch is on
  bit backlog_watch_on = 1'b0;
  int backlog_min[int];

  always @(posedge clk) begin
    if (rst_n && backlog_watch_on) begin
      foreach (backlog_min[queue]) begin
        if (buf_model.length[queue] < backlog_min[queue]) backlog_min[queue] = buf_model.length[queue];
      end
    end
  end

  function automatic void backlog_watch(input int queues[$]);
    backlog_min.delete();
    foreach (queues[index]) backlog_min[queues[index]] = buf_model.length[queues[index]];
    backlog_watch_on = 1'b1;
  endfunction

  // A check that rests on a backlog fails when the queue ran lower
  function automatic void backlog_expect(input string what, input int queue, input int least);
    measure($sformatf("%s_queue_%0d_least_length", what, queue), real'(backlog_min[queue]));
    if (backlog_min[queue] < least)
      fail($sformatf("%s: queue %0d fell to %0d descriptors, the check needs %0d or more", what, queue,
                     backlog_min[queue], least));
  endfunction

  // Wait until the feeder has issued every queue's target and all of it is queued
  task automatic feed_fill();
    `WAIT_FOR(feed_deficit == 0, 20000, "the feeder to issue its targets")
    wait_completions_done();
  endtask

  function automatic longint node_bytes(input int level, input int index);
    case (level)
      LEVEL_QUEUE: return queue_bytes[index];
      LEVEL_GROUP: return group_bytes[index];
      default: return port_bytes[index];
    endcase
  endfunction

  // Byte counts of the listed nodes, sampled at a fixed period
  longint share_at[$];
  longint share_bytes[int][$];

  task automatic sample_shares(input int levels[$], input int nodes[$], input int samples);
    share_at.delete();
    share_bytes.delete();
    for (int sample = 0; sample <= samples; sample++) begin
      if (sample != 0) wait_cycles(SHARE_PERIOD);
      share_at.push_back(cycle);
      foreach (nodes[index]) share_bytes[watch_key(levels[index], nodes[index])].push_back(
            node_bytes(levels[index], nodes[index]));
    end
  endtask

  // Check every window between two samples against the share by quanta, within
  // one quantum plus one maximum frame for each pick in flight
  function automatic void check_share_windows(input string name, input int level, input int nodes[$],
                                              input int quanta[$]);
    real quantum_sum = 0.0;
    real worst = 0.0;
    int failures = 0;
    foreach (quanta[index]) quantum_sum += real'(quanta[index]);
    for (int first = 0; first < share_at.size(); first++) begin
      for (int last = first + 1; last < share_at.size(); last++) begin
        real total = 0.0;
        foreach (nodes[index]) begin
          int key = watch_key(level, nodes[index]);
          total += real'(share_bytes[key][last] - share_bytes[key][first]);
        end
        foreach (nodes[index]) begin
          int key = watch_key(level, nodes[index]);
          real seen = real'(share_bytes[key][last] - share_bytes[key][first]);
          real expected = total * real'(quanta[index]) / quantum_sum;
          real error = (seen > expected) ? seen - expected : expected - seen;
          real bound = dwrr_window_bound(quanta[index]);
          if (error / bound > worst) worst = error / bound;
          if (error > bound) begin
            failures++;
            if (failures <= 4)
              fail($sformatf("%s: %s %0d sent %0.0f bytes in cycles %0d to %0d, expected %0.0f of %0.0f within %0.0f",
                             name, level_name(level), nodes[index], seen, share_at[first], share_at[last], expected,
                             total, bound));
          end
        end
      end
    end
    measure($sformatf("%s_windows", name), real'(share_at.size() * (share_at.size() - 1) / 2));
    measure($sformatf("%s_worst_error_fraction_of_bound", name), worst);
    if (failures != 0) fail($sformatf("%s: %0d windows out of bound", name, failures));
  endfunction

  // Share of a pair of children over the measured window
  function automatic void check_class_pair(input string name, input int level, input int first, input int second,
                                           input int first_quantum, input int second_quantum);
    real first_bytes = window_bytes(level, first);
    real total = first_bytes + window_bytes(level, second);
    real expected = total * real'(first_quantum) / real'(first_quantum + second_quantum);
    real bound = dwrr_window_bound(first_quantum) > dwrr_window_bound(second_quantum) ?
        dwrr_window_bound(first_quantum) : dwrr_window_bound(second_quantum);
    measure($sformatf("%s_share", name), (total > 0.0) ? first_bytes / total : 0.0);
    measure($sformatf("%s_expected_share", name), real'(first_quantum) / real'(first_quantum + second_quantum));
    if (total <= 0.0 || first_bytes > expected + bound || first_bytes < expected - bound)
      fail($sformatf("%s: %s %0d sent %0.0f of %0.0f bytes beside %s %0d, expected %0.0f within %0.0f", name,
                     level_name(level), first, first_bytes, total, level_name(level), second, expected, bound));
  endfunction

  // ---------------------------------------------------------------------------
  // Queues of a shaped group. With the committed rates above what the group
  // carries every child stays green, so the red children get nothing and the
  // green ones share by quanta. With the committed rates below it, a child
  // whose committed rate is above its share of the red rounds moves between
  // the classes while it stays backlogged, and every committed rate is met.

  task automatic test_shape_tiers_group();
    run_shape_tiers_group(1'b1);
  endtask

  // The same with the green queues' committed bursts at 20,000 bytes, so that the group's
  // start can turn them red
  task automatic test_shape_tiers_start();
    run_shape_tiers_group(1'b0);
  endtask

  task automatic run_shape_tiers_group(input bit start_room);
    int group = 44;
    int port = 12;
    int queues[4] = '{704, 705, 706, 707};
    int quanta[4] = '{QUANTUM_MIN, 2 * QUANTUM_MIN, QUANTUM_MIN, 2 * QUANTUM_MIN};
    real green_gbps[4] = '{120.0, 160.0, 0.0, 0.0};
    real split_gbps[4] = '{100.0, 20.0, 0.0, 0.0};
    int mover = 704;
    int above = 705;
    int red = 706;
    int red_pair = 707;
    logic [RATE_W-1:0] parent_rate = rate_of_gbps(200.0);
    logic [RATE_W-1:0] rate;
    int committed_burst = 20000;
    int parent_burst = 60000;
    int green_burst;
    longint cycles;
    real committed[];
    int quantum_list[];
    real round_share[];
    real round_bytes;
    watchdog_cycles = 1700000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();

    // Give the green queues room for the group's burst and debt allowance, which the group
    // can send at the port's rate when the port opens. A green queue that is red at a rotation
    // waits in class 1 until class 0 is empty, so one red moment there lasts the whole phase.
    green_burst = committed_burst;
    if (start_room) green_burst += parent_burst + int'(debt_allowance_bytes(parent_rate));

    note($sformatf("group 44 shaped at 200 Gb/s, queues committed 120 and 160 Gb/s, %0d-byte bursts, two red queues",
                   green_burst));
    set_group(group, ARB_SHAPED, port, 0, QUANTUM_MIN);
    hier_model.group_mode[group] = ARB_SHAPED;
    set_shape(LEVEL_GROUP, group, 1'b1, parent_rate, parent_burst);
    hier_model.group_peak[group] = rate_bytes(parent_rate);
    watch(LEVEL_GROUP, group, parent_rate, parent_burst);
    foreach (queues[index]) begin
      set_queue_class(queues[index], 0, quanta[index]);
      hier_model.queue_quantum[queues[index]] = quanta[index];
      if (green_gbps[index] > 0.0) begin
        rate = rate_of_gbps(green_gbps[index]);
        set_shape(LEVEL_QUEUE, queues[index], 1'b0, rate, green_burst);
        hier_model.queue_committed[queues[index]] = rate_bytes(rate);
      end
      hier_model.backlog(queues[index], real'(SMALL_MEAN));
    end
    hier_model.compute();

    // Read the settings back, so that a slip of the bench cannot pass for the design's
    table_expect(TBL_GROUP_SCHED, group, pack_group_sched(2'(ARB_SHAPED), PORT_W'(port)), '1, "GROUP_SCHED");
    foreach (queues[index]) begin
      table_expect(TBL_QUEUE_SCHED, queues[index], pack_queue_sched('0, QUANTUM_W'(quanta[index])), '1,
                   "QUEUE_SCHED");
      if (green_gbps[index] > 0.0)
        table_expect(TBL_QUEUE_SHAPE, 2 * queues[index],
                     pack_shape(rate_of_gbps(green_gbps[index]), BURST_W'(green_burst)), '1, "QUEUE_SHAPE");
    end

    // Fill every queue before the port opens, so the green class is never empty
    feed_start();
    foreach (queues[index]) feed(queues[index], LEN_MIN, SMALL_MAX, 16);
    feed_fill();
    open_ports(32);

    // The queues can run dry in the group's first burst, so watch the window only
    note("first phase: committed rates above the group's rate");
    settle_and_mark(TIER_SETTLE);
    backlog_watch({mover, above});
    run_window(GREEN_WINDOW);
    cycles = cycle - window_start;
    backlog_expect("green_class", mover, 1);
    backlog_expect("green_class", above, 1);

    // The window is shorter than target (b) asks, so the group's rate is only printed
    measure("tiers_green_group_44_gbps", window_bytes(LEVEL_GROUP, group) / real'(cycles) * GBPS_PER_BYTE_RATE);
    check_class_pair("tiers_green_class", LEVEL_QUEUE, mover, above, quanta[0], quanta[1]);
    foreach (queues[index]) begin
      if (green_gbps[index] > 0.0) continue;
      measure($sformatf("tiers_red_queue_%0d_bytes_while_green_class_full", queues[index]),
              window_bytes(LEVEL_QUEUE, queues[index]));
      if (window_bytes(LEVEL_QUEUE, queues[index]) != 0.0)
        fail($sformatf("red queue %0d sent %0.0f bytes in %0d cycles while the green queues had backlog",
                       queues[index], window_bytes(LEVEL_QUEUE, queues[index]), cycles));
    end

    note("second phase: port 12 at 200 Gb/s, group peak off, committed rates lowered to 100 and 20 Gb/s");
    set_shape(LEVEL_PORT, port, 1'b1, parent_rate, parent_burst);
    hier_model.port_peak[port] = rate_bytes(parent_rate);
    set_shape(LEVEL_GROUP, group, 1'b1, '0, 0);
    hier_model.group_peak[group] = RATE_UNLIMITED;
    watch(LEVEL_GROUP, group, '0, 0);
    watch(LEVEL_PORT, port, parent_rate, parent_burst);
    foreach (queues[index]) begin
      if (split_gbps[index] == 0.0) continue;
      rate = rate_of_gbps(split_gbps[index]);
      set_shape(LEVEL_QUEUE, queues[index], 1'b0, rate, committed_burst);
      hier_model.queue_committed[queues[index]] = rate_bytes(rate);
    end
    hier_model.compute();
    foreach (queues[index]) begin
      if (split_gbps[index] > 0.0)
        table_expect(TBL_QUEUE_SHAPE, 2 * queues[index],
                     pack_shape(rate_of_gbps(split_gbps[index]), BURST_W'(committed_burst)), '1, "QUEUE_SHAPE");
    end
    settle_and_mark(TIER_SETTLE);
    backlog_watch({mover, above, red, red_pair});
    run_window(SHAPE_WINDOW);
    cycles = cycle - window_start;
    foreach (queues[index]) backlog_expect("split_class", queues[index], 1);
    if (!hier_model.port_at_peak(port)) fail("the model holds port 12 below its peak");
    check_rate("tiers_split_port_12", LEVEL_PORT, port, hier_model.port_rate[port],
               shape_tolerance(hier_model.port_rate[port], cycles));
    foreach (queues[index]) begin
      if (split_gbps[index] == 0.0) continue;
      rate = rate_of_gbps(split_gbps[index]);
      check_floor($sformatf("tiers_split_queue_%0d_committed", queues[index]), LEVEL_QUEUE, queues[index],
                  rate_bytes(rate), shape_tolerance(rate_bytes(rate), cycles));
    end

    // The red queues stay in the red class and share it by quanta
    check_class_pair("tiers_red_class", LEVEL_QUEUE, red, red_pair, quanta[2], quanta[3]);

    // A green child also takes its turn in every red round
    for (int index = 0; index < 2; index++) begin
      real rounds = window_bytes(LEVEL_QUEUE, red) / real'(quanta[2]);
      real least = rounds * real'(quanta[index]) - dwrr_window_bound(quanta[index]) -
          dwrr_window_bound(quanta[2]) * real'(quanta[index]) / real'(quanta[2]);
      measure($sformatf("tiers_split_queue_%0d_round_floor_bytes", queues[index]), least);
      if (window_bytes(LEVEL_QUEUE, queues[index]) < least)
        fail($sformatf("queue %0d sent %0.0f bytes, less than its turns in the red rounds (%0.0f)", queues[index],
                       window_bytes(LEVEL_QUEUE, queues[index]), least));
    end

    // Queue 704 met 100 Gb/s only through green turns beyond its red rounds
    round_bytes = window_bytes(LEVEL_QUEUE, red) * real'(quanta[0]) / real'(quanta[2]);
    measure("tiers_mover_bytes_over_red_rounds", window_bytes(LEVEL_QUEUE, mover) / (round_bytes + 1.0));
    if (window_bytes(LEVEL_QUEUE, mover) > 2.0 * round_bytes) cover_point("tier_move_backlogged");

    // Print the two splits that the specification leaves open
    committed = new[4];
    quantum_list = new[4];
    foreach (queues[index]) begin
      committed[index] = hier_model.queue_committed[queues[index]];
      quantum_list[index] = quanta[index];
    end
    shaped_round_share(hier_model.port_rate[port], committed, quantum_list, round_share);
    foreach (queues[index]) begin
      measure($sformatf("tiers_split_queue_%0d_gbps", queues[index]),
              window_bytes(LEVEL_QUEUE, queues[index]) / real'(cycles) * GBPS_PER_BYTE_RATE);
      measure($sformatf("tiers_split_queue_%0d_committed_plus_share_gbps", queues[index]),
              hier_model.queue_rate[queues[index]] * GBPS_PER_BYTE_RATE);
      measure($sformatf("tiers_split_queue_%0d_committed_or_rounds_gbps", queues[index]),
              round_share[index] * GBPS_PER_BYTE_RATE);
    end
    backlog_watch_on = 1'b0;
    report_watches();
    feed_stop();
    drain("shaped classes");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Strict priority switched to DWRR under backlog, first at the port and then
  // at the group. The starved children get nothing before their switch and
  // their share by quanta in every window after it.

  task automatic test_sp_share();
    int port = 13;
    int group = 29;
    int rival = 45;
    int queues[3] = '{464, 465, 466};
    int priorities[3] = '{0, 4, 7};
    int quanta[3] = '{2 * QUANTUM_MIN, QUANTUM_MIN, 3 * QUANTUM_MIN};
    int rival_queues[2] = '{720, 721};
    int rival_quantum = 3 * QUANTUM_MIN;
    int groups_list[$];
    int group_quanta[$];
    int queue_list[$];
    int queue_quanta[$];
    int levels[$];
    int nodes[$];
    longint opened;
    longint port_issued;
    longint group_issued;
    int errors_before;
    watchdog_cycles = 600000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();

    note("port 13 in SP over groups 29 (priority 0) and 45 (priority 6), group 29 in SP");
    set_port_mode(port, ARB_SP);
    hier_model.port_mode[port] = ARB_SP;
    set_group(group, ARB_SP, port, 0, QUANTUM_MIN);
    set_group(rival, ARB_DWRR, port, 6, rival_quantum);
    hier_model.group_mode[group] = ARB_SP;
    hier_model.group_priority[rival] = 6;
    hier_model.group_quantum[rival] = rival_quantum;
    foreach (queues[index]) begin
      set_queue_class(queues[index], priorities[index], quanta[index]);
      hier_model.queue_priority[queues[index]] = priorities[index];
      hier_model.queue_quantum[queues[index]] = quanta[index];
    end

    // Fill every queue with the port held, and keep the egress below the feed
    feed_start();
    foreach (queues[index]) begin
      feed(queues[index], LEN_MIN, LEN_MAX, (index == 0) ? 64 : 48);
      hier_model.backlog(queues[index], real'(LEN_MIN + LEN_MAX) / 2.0);
    end
    foreach (rival_queues[index]) begin
      feed(rival_queues[index], LEN_MIN, LEN_MAX, 48);
      hier_model.backlog(rival_queues[index], real'(LEN_MIN + LEN_MAX) / 2.0);
    end
    feed_fill();
    consume_percent = 50;
    errors_before = errors;
    backlog_watch({queues[0], queues[1], queues[2], rival_queues[0], rival_queues[1]});
    mark_window();
    set_port_limit(port, 32);
    opened = cycle;

    note("strict priority at both levels for 30,000 cycles");
    wait_cycles(30000);
    port_issued = cycle;
    backlog_expect("sp_port", queues[0], DWRR_PICKS_IN_FLIGHT_MAX);
    if (window_bytes(LEVEL_GROUP, group) == 0.0) fail("group 29 sent nothing under strict priority");
    measure("sp_share_rival_bytes_before_port_switch", window_bytes(LEVEL_GROUP, rival));
    if (window_bytes(LEVEL_GROUP, rival) != 0.0)
      fail($sformatf("group %0d of priority 6 sent %0.0f bytes in the %0d cycles before its port left SP", rival,
                     window_bytes(LEVEL_GROUP, rival), port_issued - opened));

    note("port switched to DWRR under backlog");
    backlog_watch({queues[0], rival_queues[0], rival_queues[1]});
    set_port_mode(port, ARB_DWRR);
    hier_model.port_mode[port] = ARB_DWRR;
    hier_model.compute();
    note($sformatf("port write from cycle %0d to %0d", port_issued, cycle));
    groups_list = {group, rival};
    group_quanta = {QUANTUM_MIN, rival_quantum};
    levels = {LEVEL_GROUP, LEVEL_GROUP};
    sample_shares(levels, groups_list, SHARE_SAMPLES);
    check_share_windows("sp_share_port_groups", LEVEL_GROUP, groups_list, group_quanta);

    group_issued = cycle;
    backlog_expect("sp_group", queues[0], DWRR_PICKS_IN_FLIGHT_MAX);
    backlog_expect("sp_group", rival_queues[0], 1);
    backlog_expect("sp_group", rival_queues[1], 1);
    for (int index = 1; index < 3; index++) begin
      measure($sformatf("sp_share_prio%0d_bytes_before_group_switch", priorities[index]),
              window_bytes(LEVEL_QUEUE, queues[index]));
      if (window_bytes(LEVEL_QUEUE, queues[index]) != 0.0)
        fail($sformatf("queue %0d of priority %0d sent %0.0f bytes before its group left SP", queues[index],
                       priorities[index], window_bytes(LEVEL_QUEUE, queues[index])));
    end

    note("group switched to DWRR under backlog");
    backlog_watch({queues[0], queues[1], queues[2], rival_queues[0], rival_queues[1]});
    set_group(group, ARB_DWRR, port, 0, QUANTUM_MIN);
    hier_model.group_mode[group] = ARB_DWRR;
    hier_model.compute();
    note($sformatf("group write from cycle %0d to %0d", group_issued, cycle));
    mark_window();
    queue_list = {queues[0], queues[1], queues[2]};
    queue_quanta = {quanta[0], quanta[1], quanta[2]};
    levels = {LEVEL_QUEUE, LEVEL_QUEUE, LEVEL_QUEUE, LEVEL_GROUP, LEVEL_GROUP};
    nodes = {queues[0], queues[1], queues[2], group, rival};
    sample_shares(levels, nodes, SHARE_SAMPLES);
    check_share_windows("sp_share_group_queues", LEVEL_QUEUE, queue_list, queue_quanta);
    check_share_windows("sp_share_port_groups_after", LEVEL_GROUP, groups_list, group_quanta);
    foreach (queues[index]) backlog_expect("sp_after", queues[index], 1);
    backlog_expect("sp_after", rival_queues[0], 1);
    backlog_expect("sp_after", rival_queues[1], 1);
    foreach (queues[index]) begin
      measure($sformatf("sp_share_after_prio%0d_share", priorities[index]),
              window_bytes(LEVEL_QUEUE, queues[index]) / window_bytes(LEVEL_GROUP, group));
      measure($sformatf("sp_share_after_prio%0d_model_share", priorities[index]),
              hier_model.queue_rate[queues[index]] / hier_model.group_rate[group]);
    end
    measure("sp_share_after_rival_share", window_bytes(LEVEL_GROUP, rival) / window_bytes(LEVEL_PORT, port));
    measure("sp_share_after_rival_model_share", hier_model.group_rate[rival] / hier_model.port_rate[port]);
    if (errors == errors_before) cover_point("sp_starved_share");
    backlog_watch_on = 1'b0;
    consume_percent = 100;
    feed_stop();
    drain("SP shares");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Strict priority over shaped children. A child held back by its own shaper
  // leaves its class, so the lower classes take the rest of the parent's rate.

  task automatic test_sp_shaped();
    int port = 14;
    int group = 30;
    int lower_group = 46;
    int shaped_queue = 480;
    int lower_queue = 481;
    int lower_pair = 482;
    int other_queue = 736;
    int queues[4] = '{480, 481, 482, 736};
    logic [RATE_W-1:0] port_rate = rate_of_gbps(100.0);
    logic [RATE_W-1:0] group_rate = rate_of_gbps(50.0);
    logic [RATE_W-1:0] queue_rate = rate_of_gbps(20.0);
    longint cycles;
    real tolerance;
    int errors_before;
    watchdog_cycles = 1300000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();

    note("port 14 in SP at 100 Gb/s over group 30 (priority 0, 50 Gb/s) and group 46 (priority 2)");
    set_port_mode(port, ARB_SP);
    hier_model.port_mode[port] = ARB_SP;
    set_shape(LEVEL_PORT, port, 1'b1, port_rate, 60000);
    hier_model.port_peak[port] = rate_bytes(port_rate);
    watch(LEVEL_PORT, port, port_rate, 60000);
    set_group(group, ARB_SP, port, 0, QUANTUM_MIN);
    hier_model.group_mode[group] = ARB_SP;
    set_shape(LEVEL_GROUP, group, 1'b1, group_rate, 30000);
    hier_model.group_peak[group] = rate_bytes(group_rate);
    watch(LEVEL_GROUP, group, group_rate, 30000);
    set_group(lower_group, ARB_DWRR, port, 2, QUANTUM_MIN);
    hier_model.group_priority[lower_group] = 2;

    note("queue 480 (priority 0, 20 Gb/s) above queues 481 and 482 (priority 3, quanta 1:2) in group 30");
    set_queue_class(lower_queue, 3, QUANTUM_MIN);
    set_queue_class(lower_pair, 3, 2 * QUANTUM_MIN);
    hier_model.queue_priority[lower_queue] = 3;
    hier_model.queue_priority[lower_pair] = 3;
    hier_model.queue_quantum[lower_pair] = 2 * QUANTUM_MIN;
    set_shape(LEVEL_QUEUE, shaped_queue, 1'b1, queue_rate, LEN_MAX);
    hier_model.queue_peak[shaped_queue] = rate_bytes(queue_rate);
    watch(LEVEL_QUEUE, shaped_queue, queue_rate, LEN_MAX);
    foreach (queues[index]) hier_model.backlog(queues[index], real'(SMALL_MEAN));
    hier_model.compute();

    feed_start();
    foreach (queues[index]) feed(queues[index], LEN_MIN, SMALL_MAX, 16);
    feed_fill();
    open_ports(32);
    settle_and_mark(TIER_SETTLE);
    backlog_watch({shaped_queue, lower_queue, lower_pair, other_queue});
    run_window(SHAPE_WINDOW);
    cycles = cycle - window_start;
    errors_before = errors;
    foreach (queues[index]) backlog_expect("sp_shaped", queues[index], 1);

    // Each shaper at its own peak
    if (!hier_model.queue_at_peak(shaped_queue)) fail("the model holds queue 480 below its peak");
    if (!hier_model.group_at_peak(group)) fail("the model holds group 30 below its peak");
    if (!hier_model.port_at_peak(port)) fail("the model holds port 14 below its peak");
    check_rate("sp_shaped_queue_480", LEVEL_QUEUE, shaped_queue, hier_model.queue_rate[shaped_queue],
               shape_tolerance(hier_model.queue_rate[shaped_queue], cycles));
    check_rate("sp_shaped_group_30", LEVEL_GROUP, group, hier_model.group_rate[group],
               shape_tolerance(hier_model.group_rate[group], cycles));
    check_rate("sp_shaped_port_14", LEVEL_PORT, port, hier_model.port_rate[port],
               shape_tolerance(hier_model.port_rate[port], cycles));

    // The lower classes take what the shaped ones leave
    tolerance = shape_tolerance(hier_model.group_rate[group], cycles) +
        shape_tolerance(hier_model.queue_rate[shaped_queue], cycles);
    check_rate("sp_shaped_lower_queue_481", LEVEL_QUEUE, lower_queue, hier_model.queue_rate[lower_queue], tolerance);
    check_rate("sp_shaped_lower_queue_482", LEVEL_QUEUE, lower_pair, hier_model.queue_rate[lower_pair], tolerance);
    check_class_pair("sp_shaped_lower_class", LEVEL_QUEUE, lower_queue, lower_pair, QUANTUM_MIN, 2 * QUANTUM_MIN);
    tolerance = shape_tolerance(hier_model.port_rate[port], cycles) +
        shape_tolerance(hier_model.group_rate[group], cycles);
    check_rate("sp_shaped_lower_group_46", LEVEL_GROUP, lower_group, hier_model.group_rate[lower_group], tolerance);
    if (errors == errors_before) cover_point("sp_over_shaped_child");
    backlog_watch_on = 1'b0;
    report_watches();
    feed_stop();
    drain("SP over shaped children");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Target (b) at 1 Gb/s for a group and a port with jumbo frames, where one
  // maximum frame is about 3% of the window's bytes

  task automatic test_shape_slow_levels();
    int slow_port = 15;
    int port_group = 47;
    int slow_group = 50;
    int queues[4] = '{752, 753, 800, 801};
    logic [RATE_W-1:0] port_rate = rate_of_gbps(1.0);
    logic [RATE_W-1:0] group_rate = rate_of_gbps(1.0);
    longint cycles;
    watchdog_cycles = 1600000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();

    note("port 15 at 1 Gb/s over unshaped group 47, group 50 at 1 Gb/s under unshaped port 2");
    set_shape(LEVEL_PORT, slow_port, 1'b1, port_rate, LEN_MAX);
    hier_model.port_peak[slow_port] = rate_bytes(port_rate);
    watch(LEVEL_PORT, slow_port, port_rate, LEN_MAX);
    set_shape(LEVEL_GROUP, slow_group, 1'b1, group_rate, LEN_MAX);
    hier_model.group_peak[slow_group] = rate_bytes(group_rate);
    watch(LEVEL_GROUP, slow_group, group_rate, LEN_MAX);
    foreach (queues[index]) hier_model.backlog(queues[index], real'(JUMBO_MIN + LEN_MAX) / 2.0);
    hier_model.compute();

    feed_start();
    foreach (queues[index]) feed(queues[index], JUMBO_MIN, LEN_MAX, 3);
    feed_fill();
    open_ports(32);
    settle_and_mark(TIER_SETTLE);
    run_window(SHAPE_WINDOW);
    cycles = cycle - window_start;
    if (!hier_model.port_at_peak(slow_port)) fail("the model holds port 15 below its peak");
    if (!hier_model.group_at_peak(slow_group)) fail("the model holds group 50 below its peak");
    check_rate("slow_port_15", LEVEL_PORT, slow_port, hier_model.port_rate[slow_port],
               shape_tolerance(hier_model.port_rate[slow_port], cycles));
    check_rate("slow_group_47_under_port", LEVEL_GROUP, port_group, hier_model.group_rate[port_group],
               shape_tolerance(hier_model.port_rate[slow_port], cycles));
    check_rate("slow_group_50", LEVEL_GROUP, slow_group, hier_model.group_rate[slow_group],
               shape_tolerance(hier_model.group_rate[slow_group], cycles));
    report_watches();
    feed_stop();
    drain("slow group and port");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Corner case (e) with shaped nodes: 4x100G to 1x400G while a 1 Gb/s queue is
  // parked. The burst watches run through the switch, and afterwards every
  // shaper keeps its rate under the merged port.

  task automatic test_shape_switch();
    ref_layout_t target;
    int slow_queue = 96;
    int shaped_group = 5;
    int queues[5] = '{64, 80, 81, 96, 112};
    logic [RATE_W-1:0] port_rate = rate_of_gbps(40.0);
    logic [RATE_W-1:0] group_rate = rate_of_gbps(10.0);
    logic [RATE_W-1:0] queue_rate = rate_of_gbps(1.0);
    longint frames_parked;
    longint cycles;
    bit parked_through;
    watchdog_cycles = 1400000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    layout_uniform(4, 32, target);
    run_switch("4x100G", target, -1, 1'b0);

    note("port 0 at 40 Gb/s, group 5 at 10 Gb/s on port 1, queue 96 at 1 Gb/s on port 2");
    set_shape(LEVEL_PORT, 0, 1'b1, port_rate, 60000);
    watch(LEVEL_PORT, 0, port_rate, 60000);
    set_shape(LEVEL_GROUP, shaped_group, 1'b1, group_rate, 30000);
    watch(LEVEL_GROUP, shaped_group, group_rate, 30000);
    set_shape(LEVEL_QUEUE, slow_queue, 1'b1, queue_rate, LEN_MAX);
    watch(LEVEL_QUEUE, slow_queue, queue_rate, LEN_MAX);
    feed_start();
    foreach (queues[index]) begin
      if (queues[index] == slow_queue) feed(slow_queue, JUMBO_MIN, LEN_MAX, 3);
      else feed(queues[index], LEN_MIN, SMALL_MAX, 8);
    end
    wait_cycles(30000);

    // Switch shortly after a send of the slow queue, so it stays parked throughout
    wait_send(slow_queue, 40000);
    wait_cycles(300);
    frames_parked = queue_frames[slow_queue];
    layout_uniform(1, 64, target);
    for (int port = 1; port < PORTS; port++) target.limit[port] = 32;
    run_switch("1x400G", target, -1, 1'b0);
    parked_through = queue_frames[slow_queue] == frames_parked;
    measure("switch_slow_queue_sends_during_switch", real'(queue_frames[slow_queue] - frames_parked));

    // Every group now shares port 0 and its shaper
    hier_model.set_calendar(target.calendar);
    for (int group = 0; group < GROUPS; group++) hier_model.group_port[group] = int'(target.group_port[group]);
    hier_model.port_peak[0] = rate_bytes(port_rate);
    hier_model.group_peak[shaped_group] = rate_bytes(group_rate);
    hier_model.queue_peak[slow_queue] = rate_bytes(queue_rate);
    foreach (queues[index]) begin
      hier_model.backlog(queues[index], (queues[index] == slow_queue) ? real'(JUMBO_MIN + LEN_MAX) / 2.0 :
                                                                         real'(SMALL_MEAN));
    end
    hier_model.compute();
    settle_and_mark(TIER_SETTLE);
    run_window(SHAPE_WINDOW);
    cycles = cycle - window_start;
    if (!hier_model.port_at_peak(0)) fail("the model holds port 0 below its peak");
    if (!hier_model.group_at_peak(shaped_group)) fail("the model holds group 5 below its peak");
    if (!hier_model.queue_at_peak(slow_queue)) fail("the model holds queue 96 below its peak");
    check_rate("switch_port_0", LEVEL_PORT, 0, hier_model.port_rate[0],
               shape_tolerance(hier_model.port_rate[0], cycles));
    check_rate("switch_group_5", LEVEL_GROUP, shaped_group, hier_model.group_rate[shaped_group],
               shape_tolerance(hier_model.group_rate[shaped_group], cycles));
    check_rate("switch_queue_96", LEVEL_QUEUE, slow_queue, hier_model.queue_rate[slow_queue],
               shape_tolerance(hier_model.queue_rate[slow_queue], cycles));
    for (int group = 4; group < 8; group += 3) begin
      real share_bound = dwrr_window_bound(QUANTUM_MIN);
      if (shape_tolerance(hier_model.group_rate[group], cycles) > share_bound)
        share_bound = shape_tolerance(hier_model.group_rate[group], cycles);
      check_rate($sformatf("switch_share_group_%0d", group), LEVEL_GROUP, group, hier_model.group_rate[group],
                 share_bound + shape_tolerance(hier_model.port_rate[0], cycles));
    end
    if (parked_through && errors == 0) cover_point("switch_parked_shaper");
    report_watches();
    feed_stop();
    drain("switch with shapers");
    check_counters();
  endtask
