  // ---------------------------------------------------------------------------
  // Hierarchy tests

  localparam int FEED_FLOW_COUNT = 16;
  localparam int FEED_SCRIPT_DEPTH = 4;
  localparam longint WATCH_SLACK_CYCLES = 512;
  localparam real GBPS_PER_BYTE_RATE = 8.0 * CLOCK_HZ / 1.0e9;

  ref_hier hier_model;

  // Bytes and frames sent per node since reset
  longint queue_bytes[QUEUES];
  longint queue_frames[QUEUES];
  longint group_bytes[GROUPS];
  longint port_bytes[PORTS];
  longint port_frames[PORTS];
  longint queue_mark[QUEUES];
  longint group_mark[GROUPS];
  longint port_mark[PORTS];
  longint port_frame_mark[PORTS];
  longint window_start = 0;

  // Send times per queue, kept only for the queues a test lists
  bit send_log_queue[int];
  longint send_times[int][$];

  // Feeder that keeps the listed queues backlogged through the parser script
  bit feed_on = 1'b0;
  int feed_queues[$];
  int feed_target[int];
  int feed_len_min[int];
  int feed_len_max[int];
  int feed_level[QUEUES];
  int feed_flows[$];
  int feed_deficit = 0;
  int feed_turn = 0;
  int feed_flow_turn = 0;

  // Burst watches, so that no interval carries more than burst, allowance and rate
  typedef struct {
    int level;
    int index;
    logic [RATE_W-1:0] peak;
    logic [BURST_W-1:0] burst;
    real low;
    bit started;
    real worst;
  } watch_t;

  localparam int LEVEL_QUEUE = 0;
  localparam int LEVEL_GROUP = 1;
  localparam int LEVEL_PORT = 2;

  watch_t watches[int];

  function automatic string level_name(input int level);
    case (level)
      LEVEL_QUEUE: return "queue";
      LEVEL_GROUP: return "group";
      default: return "port";
    endcase
  endfunction

  function automatic int watch_key(input int level, input int index);
    return level * QUEUES_MAX + index;
  endfunction

  function automatic void watch_send(input int level, input int index, input longint bytes_before,
                                     input int len);
    int slot = watch_key(level, index);
    if (watches.exists(slot)) begin
      real rate = rate_bytes(watches[slot].peak);
      real start_offset = real'(bytes_before) - rate * real'(cycle);
      real excess;
      real bound = shape_interval_max(watches[slot].peak, watches[slot].burst, WATCH_SLACK_CYCLES);
      if (!watches[slot].started || start_offset < watches[slot].low) watches[slot].low = start_offset;
      watches[slot].started = 1'b1;
      excess = real'(bytes_before + len) - rate * real'(cycle) - watches[slot].low;
      if (excess > watches[slot].worst) watches[slot].worst = excess;
      if (excess > bound)
        fail($sformatf("%s %0d sent %0.0f bytes beyond its rate in one interval, burst %0d, allowance %0.0f",
                       level_name(level), index, excess, watches[slot].burst,
                       debt_allowance_bytes(watches[slot].peak)));
    end
  endfunction

  // Start or restart the watch of a node, for example after a rewrite
  function automatic void watch(input int level, input int index, input logic [RATE_W-1:0] peak,
                                input int burst);
    watch_t item;
    watches.delete(watch_key(level, index));
    if (peak == '0) return;
    item.level = level;
    item.index = index;
    item.peak = peak;
    item.burst = BURST_W'(burst);
    item.low = 0.0;
    item.started = 1'b0;
    item.worst = 0.0;
    watches[watch_key(level, index)] = item;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (queue_bytes[queue]) begin
        queue_bytes[queue] = 0;
        queue_frames[queue] = 0;
        feed_level[queue] = 0;
      end
      feed_deficit = 0;
      foreach (group_bytes[group]) group_bytes[group] = 0;
      foreach (port_bytes[port]) begin
        port_bytes[port] = 0;
        port_frames[port] = 0;
      end
      send_times.delete();
    end else if (deq_valid) begin
      automatic stm_desc_t desc = stm_desc_t'(deq_desc);
      automatic int queue = int'(desc.queue);
      automatic int group = buf_model.group_of[queue];
      automatic int port = int'(deq_port);
      automatic int len = int'(desc.len);
      if (watches.size() != 0) begin
        watch_send(LEVEL_QUEUE, queue, queue_bytes[queue], len);
        watch_send(LEVEL_GROUP, group, group_bytes[group], len);
        watch_send(LEVEL_PORT, port, port_bytes[port], len);
      end
      queue_bytes[queue] += len;
      queue_frames[queue]++;
      group_bytes[group] += len;
      port_bytes[port] += len;
      port_frames[port]++;
      if (feed_level[queue] > 0) begin
        feed_level[queue]--;
        if (feed_target.exists(queue) && feed_level[queue] < feed_target[queue]) feed_deficit++;
      end
      if (send_log_queue.exists(queue)) send_times[queue].push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && feed_on && feed_deficit > 0 && parser_script.size() < FEED_SCRIPT_DEPTH) begin
      for (int step = 0; step < feed_queues.size(); step++) begin
        automatic int index = (feed_turn + step) % feed_queues.size();
        automatic int queue = feed_queues[index];
        if (feed_level[queue] < feed_target[queue]) begin
          parser_script.push_back(feed_flows[feed_flow_turn]);
          feed_flow_turn = (feed_flow_turn + 1) % feed_flows.size();
          desc_script_queue.push_back(queue);
          desc_script_len.push_back($urandom_range(feed_len_max[queue], feed_len_min[queue]));
          feed_level[queue]++;
          feed_deficit--;
          feed_turn = (index + 1) % feed_queues.size();
          break;
        end
      end
    end
  end

  // Keep a queue backlogged with frames of the given lengths
  task automatic feed(input int queue, input int len_min, input int len_max, input int target);
    if (!feed_target.exists(queue)) feed_queues.push_back(queue);
    feed_target[queue] = target;
    feed_len_min[queue] = len_min;
    feed_len_max[queue] = len_max;
    feed_recount();
  endtask

  function automatic void feed_recount();
    feed_deficit = 0;
    foreach (feed_target[queue]) begin
      if (feed_level[queue] < feed_target[queue]) feed_deficit += feed_target[queue] - feed_level[queue];
    end
  endfunction

  task automatic feed_start();
    traffic_defaults();
    latency_fixed = 4;
    engine_by_flow = 1'b1;
    feed_flows.delete();
    for (int index = 0; index < FEED_FLOW_COUNT; index++) feed_flows.push_back(2048 + 37 * index);
    feed_on = 1'b1;
  endtask

  task automatic feed_stop();
    feed_on = 1'b0;
    feed_queues.delete();
    feed_target.delete();
    feed_len_min.delete();
    feed_len_max.delete();
    feed_deficit = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Windows and rate checks

  task automatic mark_window();
    foreach (queue_mark[queue]) queue_mark[queue] = queue_bytes[queue];
    foreach (group_mark[group]) group_mark[group] = group_bytes[group];
    foreach (port_mark[port]) begin
      port_mark[port] = port_bytes[port];
      port_frame_mark[port] = port_frames[port];
    end
    window_start = cycle;
  endtask

  function automatic real window_bytes(input int level, input int index);
    case (level)
      LEVEL_QUEUE: return real'(queue_bytes[index] - queue_mark[index]);
      LEVEL_GROUP: return real'(group_bytes[index] - group_mark[index]);
      default: return real'(port_bytes[index] - port_mark[index]);
    endcase
  endfunction

  // Compare a node's bytes in the window with an expected rate
  function automatic void check_rate(input string name, input int level, input int index,
                                     input real expected_rate, input real tolerance);
    longint cycles = cycle - window_start;
    real seen = window_bytes(level, index);
    real expected = expected_rate * real'(cycles);
    measure($sformatf("%s_gbps", name), seen / real'(cycles) * GBPS_PER_BYTE_RATE);
    measure($sformatf("%s_expected_gbps", name), expected_rate * GBPS_PER_BYTE_RATE);
    measure($sformatf("%s_error_bytes", name), seen - expected);
    if (seen > expected + tolerance || seen < expected - tolerance)
      fail($sformatf("%s %s %0d sent %0.0f bytes in %0d cycles, expected %0.0f within %0.0f", name,
                     level_name(level), index, seen, cycles, expected, tolerance));
  endfunction

  // A committed rate is a floor
  function automatic void check_floor(input string name, input int level, input int index,
                                      input real floor_rate, input real tolerance);
    longint cycles = cycle - window_start;
    real seen = window_bytes(level, index);
    measure($sformatf("%s_gbps", name), seen / real'(cycles) * GBPS_PER_BYTE_RATE);
    measure($sformatf("%s_floor_gbps", name), floor_rate * GBPS_PER_BYTE_RATE);
    if (seen < floor_rate * real'(cycles) - tolerance)
      fail($sformatf("%s %s %0d sent %0.0f bytes in %0d cycles, below its committed %0.0f by more than %0.0f",
                     name, level_name(level), index, seen, cycles, floor_rate * real'(cycles), tolerance));
  endfunction

  function automatic void report_watches();
    real worst = 0.0;
    foreach (watches[slot]) begin
      real share = watches[slot].worst /
          shape_interval_max(watches[slot].peak, watches[slot].burst, WATCH_SLACK_CYCLES);
      if (share > worst) worst = share;
    end
    measure("burst_bound_worst_fraction", worst);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration through the table window

  task automatic set_shape(input int level, input int node, input bit peak,
                           input logic [RATE_W-1:0] rate, input int burst);
    stm_table_e table_id = (level == LEVEL_QUEUE) ? TBL_QUEUE_SHAPE :
        (level == LEVEL_GROUP) ? TBL_GROUP_SHAPE : TBL_PORT_SHAPE;
    string bucket = "committed";
    if (peak) bucket = "peak";
    table_write(table_id, 2 * node + int'(peak), pack_shape(rate, BURST_W'(burst)),
                shape_write_refused(rate, BURST_W'(burst)),
                $sformatf("%s %0d %s bucket", level_name(level), node, bucket));
  endtask

  // Writes that may need a walk are refused while another walk runs, so retry
  task automatic write_walk(input stm_table_e table_id, input int index, input logic [63:0] data,
                            input string what);
    logic [63:0] unused;
    bit error;
    int attempts = 0;
    do begin
      if (attempts != 0) wait_cycles(64);
      table_access(table_id, index, 1'b1, data, unused, error);
      attempts++;
    end while (error && attempts < 40);
    if (error) fail($sformatf("%s: table 0x%02h index %0d refused %0d times", what, table_id, index, attempts));
  endtask

  task automatic set_group(input int group, input stm_arb_e mode, input int port, input int priority_level,
                           input int quantum);
    write_walk(TBL_GROUP_SCHED, group,
               pack_group_sched(mode, PORT_W'(port), PRIO_W'(priority_level), QUANTUM_W'(quantum)),
               "GROUP_SCHED");
    group_port[group] = PORT_W'(port);
  endtask

  task automatic set_queue_class(input int queue, input int priority_level, input int quantum);
    write_walk(TBL_QUEUE_SCHED, queue, pack_queue_sched(PRIO_W'(priority_level), QUANTUM_W'(quantum)),
               "QUEUE_SCHED");
  endtask

  task automatic set_port_mode(input int port, input stm_arb_e mode);
    write_walk(TBL_PORT_SCHED, port, pack_port_sched(mode), "PORT_SCHED");
  endtask

  task automatic move_queue(input int queue, input int group);
    set_queue(queue, 1'b1, group, 65536, 0);
  endtask

  // Map the calendar and the groups in use to a uniform layout, outside a switch
  task automatic uniform_layout(input int ports_used, input int groups_used);
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) set_calendar(slot, slot % ports_used);
    for (int group = 0; group < groups_used; group++) set_group(group, ARB_DWRR, group % ports_used, 0, QUANTUM_MIN);
  endtask

  // ---------------------------------------------------------------------------
  // Target (a) in three layouts with every queue, group and port in use

  task automatic test_rate_layouts();
    string names[3] = '{"16x25G", "4x100G", "1x400G"};
    int widths[3] = '{16, 4, 1};
    start_block();
    foreach (names[layout]) begin
      int order[$];
      longint start_cycle;
      longint start_releases;
      longint start_sends;
      longint port_start[PORTS];
      real enqueue_rate;
      real dequeue_rate;
      note($sformatf("layout %s", names[layout]));
      traffic_defaults();
      pick_flows(256);
      latency_fixed = 30;
      engine_by_flow = 1'b1;
      hold_ports();
      uniform_layout(widths[layout], GROUPS);
      for (int queue = 0; queue < QUEUES; queue++) order.push_back(queue);
      order.shuffle();
      foreach (order[index]) begin
        desc_script_queue.push_back(order[index]);
        desc_script_queue.push_back(order[index]);
      end
      note("filling every queue");
      run_tickets(2 * QUEUES);
      wait_completions_done();
      open_ports(32);
      parser_on = 1'b1;
      wait_cycles(500);
      start_cycle = cycle;
      start_releases = releases_seen;
      start_sends = sends_seen;
      foreach (port_start[port]) port_start[port] = port_frames[port];
      wait_cycles(4000);
      enqueue_rate = real'(releases_seen - start_releases) / real'(cycle - start_cycle);
      dequeue_rate = real'(sends_seen - start_sends) / real'(cycle - start_cycle);
      parser_on = 1'b0;
      measure($sformatf("layout_%s_enqueues_per_cycle", names[layout]), enqueue_rate);
      measure($sformatf("layout_%s_dequeues_per_cycle", names[layout]), dequeue_rate);
      if (enqueue_rate < FULL_RATE_MIN)
        fail($sformatf("%s: enqueue rate %0.4f per cycle with every queue active", names[layout], enqueue_rate));
      if (dequeue_rate < FULL_RATE_MIN)
        fail($sformatf("%s: dequeue rate %0.4f per cycle with every queue active", names[layout], dequeue_rate));
      for (int port = 0; port < widths[layout]; port++) begin
        if (port_frames[port] == port_start[port])
          fail($sformatf("%s: port %0d sent nothing in the window", names[layout], port));
      end
      drain(names[layout]);
    end
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Target (b)

  localparam int CROWD = 200;

  // Wait until the slowest node has been held back once, then measure a window
  task automatic settle_and_mark(input longint settle);
    note($sformatf("settling for %0d cycles", settle));
    wait_cycles(int'(settle));
    mark_window();
  endtask

  task automatic run_window(input longint cycles);
    longint step = cycles / 4;
    for (int quarter = 1; quarter <= 4; quarter++) begin
      wait_cycles(int'(step));
      note($sformatf("window %0d%%: %0d sent", 25 * quarter, sends_seen));
    end
  endtask

  function automatic real port_frames_per_cycle(input int port);
    return real'(port_frames[port] - port_frame_mark[port]) / real'(cycle - window_start);
  endfunction

  // Measure frames per cycle until shortly before the first park
  task automatic check_every_cycle(input string name, input int port, input longint first_park,
                                   input string cover_name);
    real busy;
    wait_cycles(200);
    mark_window();
    wait_cycles(int'(first_park * 8 / 10));
    busy = port_frames_per_cycle(port);
    measure($sformatf("%s_frames_per_cycle_before_park", name), busy);
    if (busy < 0.99) fail($sformatf("%s: %0.4f frames per cycle before the first park", name, busy));
    else cover_point(cover_name);
  endtask

  // A 400 Gb/s port with an 18,432-byte burst carrying 128-byte frames. Until
  // its first park it sends, and is charged, in every cycle.
  task automatic test_shape_400g();
    logic [RATE_W-1:0] rate = rate_of_gbps(400.0);
    int burst = 18432;
    longint first_park;
    watchdog_cycles = 2000000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    uniform_layout(1, GROUPS);
    set_port_limit(0, 0);
    calendar_to_model();
    set_shape(LEVEL_PORT, 0, 1'b1, rate, burst);
    hier_model.port_peak[0] = rate_bytes(rate);
    watch(LEVEL_PORT, 0, rate, burst);
    feed_start();
    for (int group = 0; group < GROUPS; group++) hier_model.group_port[group] = 0;
    for (int group = 0; group < 8; group++) begin
      for (int index = 0; index < 4; index++) begin
        int queue = group * (QUEUES / GROUPS) + index;
        feed(queue, 128, 128, 48);
        hier_model.backlog(queue, 128.0);
      end
    end
    hier_model.compute();
    first_park = shape_first_park(rate, BURST_W'(burst), 128.0);
    wait_completions_done();
    set_port_limit(0, 32);
    check_every_cycle("port_400g", 0, first_park, "port_400g_every_cycle");
    settle_and_mark(first_park * 2 / 10 + 5000);
    run_window(SHAPE_WINDOW);
    measure("port_400g_frames_per_cycle", port_frames_per_cycle(0));
    check_rate("port_400g", LEVEL_PORT, 0, hier_model.port_rate[0],
               shape_tolerance(hier_model.port_rate[0], cycle - window_start));
    for (int group = 0; group < 8; group++) begin
      for (int index = 0; index < 4; index++) begin
        int queue = group * (QUEUES / GROUPS) + index;
        check_rate($sformatf("port_400g_share_queue_%0d", queue), LEVEL_QUEUE, queue, hier_model.queue_rate[queue],
                   share_tolerance(hier_model.queue_rate[queue], cycle - window_start, QUANTUM_MIN));
      end
    end
    report_watches();
    feed_stop();
    drain("400 Gb/s port");
    check_counters();
  endtask

  // One queue, its group and its port charged in every cycle until the queue
  // is first parked. The burst watches then hold it to its rate.
  task automatic test_shape_every_cycle();
    logic [RATE_W-1:0] queue_rate = rate_of_gbps(216.0);
    logic [RATE_W-1:0] group_rate = rate_of_gbps(300.0);
    logic [RATE_W-1:0] port_rate = rate_of_gbps(400.0);
    int queue = 5;
    longint first_park;
    watchdog_cycles = 1000000;
    start_block();
    hold_ports();
    uniform_layout(1, 1);
    set_port_limit(0, 0);
    set_shape(LEVEL_QUEUE, queue, 1'b1, queue_rate, LEN_MAX);
    set_shape(LEVEL_GROUP, 0, 1'b1, group_rate, LEN_MAX);
    set_shape(LEVEL_PORT, 0, 1'b1, port_rate, LEN_MAX);
    watch(LEVEL_QUEUE, queue, queue_rate, LEN_MAX);
    watch(LEVEL_GROUP, 0, group_rate, LEN_MAX);
    watch(LEVEL_PORT, 0, port_rate, LEN_MAX);
    feed_start();
    feed(queue, 64, 64, 64);
    first_park = shape_first_park(queue_rate, BURST_W'(LEN_MAX), 64.0);
    note($sformatf("queue %0d runs one frame per cycle for about %0d cycles", queue, first_park));
    wait_completions_done();
    set_port_limit(0, 32);
    check_every_cycle("every_cycle", 0, first_park, "every_level_every_cycle");

    // After the park the queue runs at its rate, below one frame per cycle
    settle_and_mark(first_park * 2 / 10 + 20000);
    wait_cycles(100000);
    measure("every_cycle_frames_per_cycle_parked", port_frames_per_cycle(0));
    measure("every_cycle_queue_gbps_100000_cycles", window_bytes(LEVEL_QUEUE, queue) / real'(cycle - window_start) *
                                                    GBPS_PER_BYTE_RATE);
    report_watches();
    feed_stop();
    drain("every cycle");
    check_counters();
  endtask

  function automatic bit crowd_frames_at_least(input int frames);
    for (int queue = 0; queue < CROWD; queue++) if (queue_frames[queue] < frames) return 1'b0;
    return 1'b1;
  endfunction

  // Target (b) at every level in the reset layout, with corner case (c): 200
  // queues at 1 Gb/s with 9,216-byte frames under group 0 fall due in one
  // wheel slot. Also random 1 to 1.5 Gb/s queues, a shaped group over
  // unshaped queues, a shaped port over two groups, a 100 Gb/s queue, and a
  // queue held below its peak by its group.
  task automatic test_shape_rates();
    logic [RATE_W-1:0] crowd_rate = rate_of_gbps(1.0);
    real crowd_bytes = rate_bytes(crowd_rate);
    int second_len[CROWD];
    real due[CROWD];
    int park_order[$];
    int densest = 0;
    int checked_queues[$];
    int checked_groups[$];
    logic [RATE_W-1:0] rate;
    longint others_open;
    watchdog_cycles = 2000000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();

    note("200 queues at 1 Gb/s under group 0");
    for (int queue = 0; queue < CROWD; queue++) begin
      if (queue >= QUEUES / GROUPS) begin
        move_queue(queue, 0);
        hier_model.queue_group[queue] = 0;
      end
      set_shape(LEVEL_QUEUE, queue, 1'b1, crowd_rate, LEN_MAX);
      hier_model.queue_peak[queue] = crowd_bytes;
      hier_model.backlog(queue, real'(LEN_MAX));
      watch(LEVEL_QUEUE, queue, crowd_rate, LEN_MAX);
      send_log_queue[queue] = 1'b1;
      checked_queues.push_back(queue);
    end

    note("random 1 to 1.5 Gb/s queues under group 17");
    for (int queue = 272; queue < 280; queue++) begin
      int burst = $urandom_range(20000, LEN_MAX);
      rate = rate_of_gbps(1.0 + real'($urandom_range(500, 0)) / 1000.0);
      set_shape(LEVEL_QUEUE, queue, 1'b1, rate, burst);
      hier_model.queue_peak[queue] = rate_bytes(rate);
      hier_model.backlog(queue, 791.0);
      watch(LEVEL_QUEUE, queue, rate, burst);
      checked_queues.push_back(queue);
    end

    note("group 18 at 20 Gb/s over four unshaped queues");
    rate = rate_of_gbps(20.0);
    set_shape(LEVEL_GROUP, 18, 1'b1, rate, 30000);
    hier_model.group_peak[18] = rate_bytes(rate);
    watch(LEVEL_GROUP, 18, rate, 30000);
    checked_groups.push_back(18);
    for (int queue = 288; queue < 292; queue++) hier_model.backlog(queue, 4640.0);

    note("port 3 at 40 Gb/s over groups 19 and 35");
    rate = rate_of_gbps(40.0);
    set_shape(LEVEL_PORT, 3, 1'b1, rate, 50000);
    hier_model.port_peak[3] = rate_bytes(rate);
    watch(LEVEL_PORT, 3, rate, 50000);
    hier_model.backlog(304, 4640.0);
    hier_model.backlog(305, 4640.0);
    hier_model.backlog(560, 4640.0);
    hier_model.backlog(561, 4640.0);

    note("queue 320 at 100 Gb/s");
    rate = rate_of_gbps(100.0);
    set_shape(LEVEL_QUEUE, 320, 1'b1, rate, 100000);
    hier_model.queue_peak[320] = rate_bytes(rate);
    hier_model.backlog(320, 4640.0);
    watch(LEVEL_QUEUE, 320, rate, 100000);
    checked_queues.push_back(320);

    note("queue 336 at 25 Gb/s under group 21 at 10 Gb/s");
    rate = rate_of_gbps(25.0);
    set_shape(LEVEL_QUEUE, 336, 1'b1, rate, 30000);
    hier_model.queue_peak[336] = rate_bytes(rate);
    rate = rate_of_gbps(10.0);
    set_shape(LEVEL_GROUP, 21, 1'b1, rate, 30000);
    hier_model.group_peak[21] = rate_bytes(rate);
    hier_model.backlog(336, 791.0);
    watch(LEVEL_GROUP, 21, rate, 30000);
    checked_groups.push_back(21);
    hier_model.compute();

    // The second frame of each crowd queue is shorter by what 0.9 cycles earn
    // per queue ahead of it in the round, so the due times pile into one slot
    note("two frames per crowd queue, in round order");
    feed_start();
    for (int queue = 0; queue < CROWD; queue++) begin
      desc_script_queue.push_back(queue);
      desc_script_len.push_back(LEN_MAX);
      parser_script.push_back(feed_flows[0]);
    end
    for (int queue = 0; queue < CROWD; queue++) begin
      second_len[queue] = LEN_MAX - int'(0.9 * real'(queue) * crowd_bytes);
      desc_script_queue.push_back(queue);
      desc_script_len.push_back(second_len[queue]);
      parser_script.push_back(feed_flows[0]);
    end
    for (int queue = 272; queue < 280; queue++) feed(queue, 64, 1518, 3);
    for (int queue = 288; queue < 292; queue++) feed(queue, 64, LEN_MAX, 4);
    feed(304, 64, LEN_MAX, 4);
    feed(305, 64, LEN_MAX, 4);
    feed(560, 64, LEN_MAX, 4);
    feed(561, 64, LEN_MAX, 4);
    feed(320, 64, LEN_MAX, 8);
    feed(336, 64, 1518, 6);
    wait_completions_done();
    for (int queue = 0; queue < CROWD; queue++) begin
      feed_level[queue] = 2;
      feed(queue, LEN_MAX, LEN_MAX, 3);
    end

    // Port 0 alone first, so the crowd's two rounds take one pick per cycle
    set_port_limit(0, 32);
    `WAIT_FOR(crowd_frames_at_least(2), 4000, "two frames of every crowd queue")
    open_ports(32);
    others_open = cycle;

    // Due time of each queue from its first send, because its bucket refills from the first charge
    for (int queue = 0; queue < CROWD; queue++) begin
      due[queue] = real'(send_times[queue][0]) + real'(second_len[queue]) / crowd_bytes;
    end
    begin
      longint order_key[int];
      for (int queue = 0; queue < CROWD; queue++) begin
        order_key[queue] = send_times[queue][1];
        park_order.push_back(queue);
      end
      park_order.sort() with (order_key[item]);
    end
    foreach (due[anchor]) begin
      int crowded = 0;
      foreach (due[other]) if (due[other] >= due[anchor] && due[other] < due[anchor] + 64.0) crowded++;
      if (crowded > densest) densest = crowded;
    end
    measure("crowd_nodes_due_in_one_slot_time", real'(densest));
    if (densest <= 64) fail($sformatf("at most %0d queues fall due within 64 cycles, no slot is crowded", densest));

    note("returns from the crowded slot");
    `WAIT_FOR(crowd_frames_at_least(3), 60000, "every queue of the crowd to return")
    begin
      real earliest = 1.0e18;
      real latest = -1.0e18;
      longint return_key[int];
      for (int queue = 0; queue < CROWD; queue++) begin
        real lateness = real'(send_times[queue][2]) - due[queue];
        if (lateness < earliest) earliest = lateness;
        if (lateness > latest) latest = lateness;
        if (lateness < -64.0) fail($sformatf("queue %0d returned %0.0f cycles before its due time", queue, -lateness));
        if (lateness > real'(CROWD + 256))
          fail($sformatf("queue %0d returned %0.0f cycles after its due time", queue, lateness));
        return_key[queue] = send_times[queue][2];
      end
      measure("crowd_return_earliest_cycles", earliest);
      measure("crowd_return_latest_cycles", latest);

      // Park order holds where the later park is not due earlier
      for (int index = 1; index < park_order.size(); index++) begin
        int ahead = park_order[index-1];
        int behind = park_order[index];
        if (due[behind] >= due[ahead] && return_key[behind] < return_key[ahead])
          fail($sformatf("queue %0d returned before queue %0d, parked ahead of it and due no later", behind, ahead));
      end
    end
    if (densest > 64) cover_point("crowded_slot");
    send_log_queue.delete();

    note("rates");
    if (cycle < others_open + 40000) wait_cycles(int'(others_open + 40000 - cycle));
    mark_window();
    run_window(SHAPE_WINDOW);
    foreach (checked_queues[index]) begin
      int queue = checked_queues[index];
      string name = (queue < CROWD) ? $sformatf("crowd_queue_%0d", queue) : $sformatf("queue_%0d", queue);
      if (!hier_model.queue_at_peak(queue)) fail($sformatf("the model holds queue %0d below its peak", queue));
      check_rate(name, LEVEL_QUEUE, queue, hier_model.queue_rate[queue],
                 shape_tolerance(hier_model.queue_rate[queue], cycle - window_start));
    end
    foreach (checked_groups[index]) begin
      int group = checked_groups[index];
      if (!hier_model.group_at_peak(group)) fail($sformatf("the model holds group %0d below its peak", group));
      check_rate($sformatf("group_%0d", group), LEVEL_GROUP, group, hier_model.group_rate[group],
                 shape_tolerance(hier_model.group_rate[group], cycle - window_start));
    end
    begin
      real tolerance = 0.0;
      for (int queue = 0; queue < CROWD; queue++)
        tolerance += shape_tolerance(hier_model.queue_rate[queue], cycle - window_start);
      check_rate("group_0_of_200_queues", LEVEL_GROUP, 0, hier_model.group_rate[0], tolerance);
    end
    if (!hier_model.port_at_peak(3)) fail("the model holds port 3 below its peak");
    check_rate("port_3", LEVEL_PORT, 3, hier_model.port_rate[3],
               shape_tolerance(hier_model.port_rate[3], cycle - window_start));
    for (int queue = 288; queue < 292; queue++)
      check_rate($sformatf("group_18_share_queue_%0d", queue), LEVEL_QUEUE, queue, hier_model.queue_rate[queue],
                 share_tolerance(hier_model.queue_rate[queue], cycle - window_start, QUANTUM_MIN));
    check_rate("group_limited_queue_336", LEVEL_QUEUE, 336, hier_model.queue_rate[336],
               shape_tolerance(hier_model.queue_rate[336], cycle - window_start));
    if (window_bytes(LEVEL_QUEUE, 320) > 0.0 && window_bytes(LEVEL_QUEUE, 0) > 0.0) cover_point("debt_extremes");
    report_watches();
    feed_stop();
    drain("shaped rates");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Rates before and after a change: corner case (b), shapers rewritten while
  // their nodes are parked, and a group in shaped mode that becomes congested

  task automatic wait_send(input int queue, input longint limit);
    longint frames = queue_frames[queue];
    `WAIT_FOR(queue_frames[queue] != frames, limit, $sformatf("a send of queue %0d", queue))
  endtask

  task automatic test_shape_phases();
    int group = 22;
    int port = 6;
    int above = 352;
    int second = 353;
    int plain = 354;
    int deep = 368;
    int raised = 384;
    int lowered = 400;
    logic [RATE_W-1:0] group_peak = rate_of_gbps(60.0);
    logic [RATE_W-1:0] above_committed = rate_of_gbps(20.0);
    logic [RATE_W-1:0] above_peak = rate_of_gbps(50.0);
    logic [RATE_W-1:0] second_committed = rate_of_gbps(20.0);
    logic [RATE_W-1:0] deep_before = rate_of_gbps(100.0);
    logic [RATE_W-1:0] deep_after = rate_of_gbps(1.0);
    logic [RATE_W-1:0] raised_before = rate_of_gbps(1.0);
    logic [RATE_W-1:0] raised_after = rate_of_gbps(10.0);
    logic [RATE_W-1:0] lowered_before = rate_of_gbps(10.0);
    logic [RATE_W-1:0] lowered_after = rate_of_gbps(2.0);
    longint rewrite_at;
    longint frames_at_send;
    bit lowered_parked;
    bit raised_parked;
    watchdog_cycles = 3000000;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();

    // Group 22 in shaped mode, with one queue above its committed rate
    set_group(group, ARB_SHAPED, port, 0, QUANTUM_MIN);
    hier_model.group_mode[group] = ARB_SHAPED;
    set_shape(LEVEL_GROUP, group, 1'b1, group_peak, 60000);
    set_shape(LEVEL_QUEUE, above, 1'b0, above_committed, 20000);
    set_shape(LEVEL_QUEUE, above, 1'b1, above_peak, 30000);
    set_shape(LEVEL_QUEUE, second, 1'b0, second_committed, 20000);
    hier_model.group_peak[group] = rate_bytes(group_peak);
    hier_model.queue_committed[above] = rate_bytes(above_committed);
    hier_model.queue_peak[above] = rate_bytes(above_peak);
    hier_model.queue_committed[second] = rate_bytes(second_committed);
    watch(LEVEL_GROUP, group, group_peak, 60000);
    watch(LEVEL_QUEUE, above, above_peak, 30000);

    // Queues on ports 7, 8 and 9 to be rewritten, all with 9,216-byte frames
    set_shape(LEVEL_QUEUE, deep, 1'b1, deep_before, 100000);
    set_shape(LEVEL_QUEUE, raised, 1'b1, raised_before, LEN_MAX);
    set_shape(LEVEL_QUEUE, lowered, 1'b1, lowered_before, LEN_MAX);
    watch(LEVEL_QUEUE, deep, deep_before, 100000);
    watch(LEVEL_QUEUE, raised, raised_before, LEN_MAX);
    watch(LEVEL_QUEUE, lowered, lowered_before, LEN_MAX);

    feed_start();
    feed(above, 64, 1518, 6);
    feed(deep, LEN_MAX, LEN_MAX, 3);
    feed(raised, LEN_MAX, LEN_MAX, 3);
    feed(lowered, LEN_MAX, LEN_MAX, 3);
    hier_model.backlog(above, 791.0);
    hier_model.compute();
    open_ports(32);

    note("first phase: one queue of the shaped group alone, and the rates before the rewrites");
    settle_and_mark(40000);
    run_window(SHAPE_WINDOW);
    check_rate("committed_phase1_queue_at_peak", LEVEL_QUEUE, above, hier_model.queue_rate[above],
               shape_tolerance(hier_model.queue_rate[above], cycle - window_start));
    check_rate("rewrite_before_deep_100g", LEVEL_QUEUE, deep, rate_bytes(deep_before),
               shape_tolerance(rate_bytes(deep_before), cycle - window_start));
    check_rate("rewrite_before_raised_1g", LEVEL_QUEUE, raised, rate_bytes(raised_before),
               shape_tolerance(rate_bytes(raised_before), cycle - window_start));
    check_rate("rewrite_before_lowered_10g", LEVEL_QUEUE, lowered, rate_bytes(lowered_before),
               shape_tolerance(rate_bytes(lowered_before), cycle - window_start));
    if (window_bytes(LEVEL_QUEUE, deep) > 0.0 && window_bytes(LEVEL_QUEUE, raised) > 0.0) cover_point("debt_extremes");

    note("group 22 congested by two more queues");
    feed(second, 64, 1518, 6);
    feed(plain, 64, 1518, 6);
    hier_model.backlog(second, 791.0);
    hier_model.backlog(plain, 791.0);
    hier_model.compute();

    // Rewrite each queue shortly after a send, while it is surely parked
    note("rewrites while parked");
    wait_send(lowered, 20000);
    frames_at_send = queue_frames[lowered];
    wait_cycles(500);
    set_shape(LEVEL_QUEUE, lowered, 1'b1, lowered_after, LEN_MAX);
    lowered_parked = queue_frames[lowered] == frames_at_send;
    watch(LEVEL_QUEUE, lowered, lowered_after, LEN_MAX);
    wait_send(raised, 80000);
    frames_at_send = queue_frames[raised];
    wait_cycles(2000);
    set_shape(LEVEL_QUEUE, raised, 1'b1, raised_after, LEN_MAX);
    raised_parked = queue_frames[raised] == frames_at_send;
    watch(LEVEL_QUEUE, raised, raised_after, LEN_MAX);

    // The deep debt is clamped to the new allowance, so the wait is bounded.
    // Rewrite the queue after its charge has landed and before it refills,
    // so that no pick of it is in flight.
    wait_send(deep, 20000);
    wait_cycles(100);
    set_shape(LEVEL_QUEUE, deep, 1'b1, deep_after, LEN_MAX);
    watch(LEVEL_QUEUE, deep, deep_after, LEN_MAX);
    rewrite_at = cycle;
    wait_send(deep, shape_rewrite_wait(deep_after) + 2000);
    measure("rewrite_deep_debt_first_send_cycles", real'(cycle - rewrite_at));
    if (cycle - rewrite_at <= shape_rewrite_wait(deep_after) + 2000) cover_point("deep_debt_rewrite");

    note("second phase: the congested group and the rates after the rewrites");
    settle_and_mark(40000);
    run_window(SHAPE_WINDOW);
    check_rate("committed_phase2_group", LEVEL_GROUP, group, hier_model.group_rate[group],
               shape_tolerance(hier_model.group_rate[group], cycle - window_start));
    check_floor("committed_phase2_queue_above", LEVEL_QUEUE, above, rate_bytes(above_committed),
                shape_tolerance(rate_bytes(above_committed), cycle - window_start));
    check_floor("committed_phase2_queue_second", LEVEL_QUEUE, second, rate_bytes(second_committed),
                shape_tolerance(rate_bytes(second_committed), cycle - window_start));
    cover_point("committed_floor");
    check_rate("rewrite_after_deep_1g", LEVEL_QUEUE, deep, rate_bytes(deep_after),
               shape_tolerance(rate_bytes(deep_after), cycle - window_start));
    check_rate("rewrite_after_raised_10g", LEVEL_QUEUE, raised, rate_bytes(raised_after),
               shape_tolerance(rate_bytes(raised_after), cycle - window_start));
    check_rate("rewrite_after_lowered_2g", LEVEL_QUEUE, lowered, rate_bytes(lowered_after),
               shape_tolerance(rate_bytes(lowered_after), cycle - window_start));
    if (lowered_parked && raised_parked) cover_point("parked_rewrite");

    // The model's split of the red share is printed, not checked
    measure("committed_phase2_model_above_gbps", hier_model.queue_rate[above] * GBPS_PER_BYTE_RATE);
    measure("committed_phase2_model_second_gbps", hier_model.queue_rate[second] * GBPS_PER_BYTE_RATE);
    measure("committed_phase2_model_plain_gbps", hier_model.queue_rate[plain] * GBPS_PER_BYTE_RATE);
    measure("committed_phase2_plain_gbps", window_bytes(LEVEL_QUEUE, plain) / real'(cycle - window_start) *
                                             GBPS_PER_BYTE_RATE);
    report_watches();
    feed_stop();
    drain("phases");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Strict priority switched to DWRR under backlog, at the group and the port

  function automatic bit all_fed(input int queues[3]);
    foreach (queues[index]) if (feed_level[queues[index]] == 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_sp_to_dwrr();
    int port = 10;
    int group = 26;
    int rival = 42;
    int queues[3] = '{416, 417, 418};
    int priorities[3] = '{0, 3, 7};
    int quanta[3] = '{QUANTUM_MIN, 2 * QUANTUM_MIN, 3 * QUANTUM_MIN};
    int rival_queue = 672;
    real group_share[3];
    real total;
    bit group_backlogged;
    bit port_backlogged;
    start_block();
    hier_model = new(QUEUES, GROUPS, PORTS);
    hold_ports();
    calendar_to_model();
    set_port_mode(port, ARB_SP);
    hier_model.port_mode[port] = ARB_SP;
    set_group(group, ARB_SP, port, 0, QUANTUM_MIN);
    set_group(rival, ARB_DWRR, port, 5, 2 * QUANTUM_MIN);
    hier_model.group_mode[group] = ARB_SP;
    hier_model.group_priority[rival] = 5;
    hier_model.group_quantum[rival] = 2 * QUANTUM_MIN;
    foreach (queues[index]) begin
      set_queue_class(queues[index], priorities[index], quanta[index]);
      hier_model.queue_priority[queues[index]] = priorities[index];
      hier_model.queue_quantum[queues[index]] = quanta[index];
    end
    feed_start();
    foreach (queues[index]) begin
      feed(queues[index], 64, LEN_MAX, 48);
      hier_model.backlog(queues[index], 4640.0);
    end
    feed(rival_queue, 64, LEN_MAX, 48);
    hier_model.backlog(rival_queue, 4640.0);

    // Slow the egress below the feed, so the priority-0 queue never runs dry
    consume_percent = 50;
    set_port_limit(port, 32);

    note("strict priority at both levels");
    settle_and_mark(3000);
    wait_cycles(20000);
    for (int index = 1; index < 3; index++) begin
      measure($sformatf("sp_queue_prio%0d_bytes", priorities[index]), window_bytes(LEVEL_QUEUE, queues[index]));
      if (window_bytes(LEVEL_QUEUE, queues[index]) != 0.0)
        fail($sformatf("queue %0d of priority %0d sent while priority 0 had backlog", queues[index],
                       priorities[index]));
    end
    if (window_bytes(LEVEL_GROUP, rival) != 0.0)
      fail($sformatf("group %0d of priority 5 sent while priority 0 had backlog", rival));

    note("group switched to DWRR under backlog");
    group_backlogged = all_fed(queues) && feed_level[rival_queue] > 0;
    set_group(group, ARB_DWRR, port, 0, QUANTUM_MIN);
    hier_model.group_mode[group] = ARB_DWRR;
    hier_model.compute();
    settle_and_mark(2000);
    wait_cycles(40000);
    total = window_bytes(LEVEL_GROUP, group);
    foreach (queues[index]) begin
      real expected = hier_model.queue_rate[queues[index]] / hier_model.group_rate[group];
      real seen = window_bytes(LEVEL_QUEUE, queues[index]) / total;
      real tolerance = real'(quanta[index] + SHARE_PICKS_IN_FLIGHT * LEN_MAX) / total;
      group_share[index] = seen;
      measure($sformatf("dwrr_after_sp_share_prio%0d", priorities[index]), seen);
      if (seen < expected - tolerance || seen > expected + tolerance)
        fail($sformatf("queue %0d took %0.4f of its group after the switch, expected %0.4f within %0.4f",
                       queues[index], seen, expected, tolerance));
    end
    measure("dwrr_after_sp_starved_share", group_share[2]);
    if (window_bytes(LEVEL_GROUP, rival) != 0.0)
      fail($sformatf("group %0d of priority 5 sent while its port is still in SP", rival));

    note("port switched to DWRR under backlog");
    port_backlogged = all_fed(queues) && feed_level[rival_queue] > 0;
    set_port_mode(port, ARB_DWRR);
    hier_model.port_mode[port] = ARB_DWRR;
    hier_model.compute();
    settle_and_mark(2000);
    wait_cycles(40000);
    begin
      real seen = window_bytes(LEVEL_GROUP, rival) / window_bytes(LEVEL_PORT, port);
      real expected = hier_model.group_rate[rival] / hier_model.port_rate[port];
      real tolerance = real'(2 * QUANTUM_MIN + SHARE_PICKS_IN_FLIGHT * LEN_MAX) / window_bytes(LEVEL_PORT, port);
      measure("dwrr_after_sp_starved_group_share", seen);
      if (seen < expected - tolerance || seen > expected + tolerance)
        fail($sformatf("group %0d took %0.4f of its port after the switch, expected %0.4f within %0.4f", rival,
                       seen, expected, tolerance));
    end
    if (group_backlogged && port_backlogged) cover_point("mode_change_backlog");
    feed_stop();
    drain("SP to DWRR");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Corner case (e): layout switches while traffic drains

  ref_layout_t layout_now;

  task automatic calendar_to_model();
    if (hier_model != null) hier_model.set_calendar(calendar);
  endtask

  function automatic void layout_from_mirror(output ref_layout_t layout);
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) layout.calendar[slot] = calendar[slot];
    for (int port = 0; port < PORTS_MAX; port++) layout.limit[port] = (port < PORTS) ? port_limit[port] : 0;
    for (int group = 0; group < GROUPS_MAX; group++)
      layout.group_port[group] = (group < GROUPS) ? group_port[group] : '0;
  endfunction

  // Write the shadow entries that differ from the layout in force
  task automatic write_shadow(input ref_layout_t target);
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
      if (target.calendar[slot] != layout_now.calendar[slot])
        table_write(TBL_LAYOUT_CAL, slot, 64'(target.calendar[slot]), 1'b0, "LAYOUT_CAL");
    end
    for (int port = 0; port < PORTS; port++) begin
      if (target.limit[port] != layout_now.limit[port])
        table_write(TBL_LAYOUT_PORT, port, 64'(target.limit[port]), 1'b0, "LAYOUT_PORT");
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (target.group_port[group] != layout_now.group_port[group])
        table_write(TBL_LAYOUT_GRP, group, 64'(target.group_port[group]), 1'b0, "LAYOUT_GRP");
    end
  endtask

  task automatic read_layout(output bit busy, output int count);
    logic [63:0] word;
    table_read(TBL_LAYOUT, 0, word);
    busy = switch_busy_of(word);
    count = switch_count_of(word);
  endtask

  function automatic bit affected_drained(input bit affected[PORTS_MAX]);
    for (int port = 0; port < PORTS; port++) begin
      if (affected[port] && credit_outstanding(egress_received[port], block_consumed[port]) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Sends seen per port while a switch is busy, and sends on affected ports
  // after the stop and before every affected port has drained
  bit switch_watch = 1'b0;
  bit switch_affected[PORTS_MAX];
  longint switch_stop_at = 0;
  bit switch_drained = 1'b0;
  longint switch_port_sends[PORTS];

  always @(posedge clk) begin
    if (rst_n && switch_watch) begin
      if (!switch_drained && cycle > switch_stop_at && affected_drained(switch_affected)) switch_drained = 1'b1;
      if (deq_valid) begin
        switch_port_sends[deq_port]++;
        if (switch_affected[deq_port] && cycle > switch_stop_at + 32 && !switch_drained)
          fail($sformatf("port %0d sent during a layout switch before the affected ports drained", deq_port));
      end
    end
  end

  // Run one switch to the target layout with traffic running, holding one
  // affected port at the egress for a while if asked, and return once
  // LAYOUT.busy reads 0
  task automatic run_switch(input string name, input ref_layout_t target, input int hold_port,
                            input bit lose_returns);
    bit busy;
    int count_before;
    int count_after;
    longint started;
    longint syncs_before;
    int installs_before;
    bit affected[PORTS_MAX];
    bit moving = 1'b0;
    bit held_busy = 1'b0;
    bit unaffected_sent = 1'b0;
    int stall_permille = stall_toggle_permille;
    note($sformatf("layout switch to %s", name));

    // Hold an affected port's descriptors at the egress, so the switch stays busy
    if (hold_port >= 0) begin
      stall_toggle_permille = 0;
      for (int port = 0; port < PORTS; port++) port_frozen[port] = (port == hold_port);
    end
    layout_from_mirror(layout_now);
    switch_affected_ports(layout_now, target, GROUPS, affected);
    write_shadow(target);
    read_layout(busy, count_before);
    if (busy) fail("LAYOUT busy before the start");

    // Let old and new values pass the checks until the switch has ended
    for (int group = 0; group < GROUPS; group++) begin
      group_port_next[group] = target.group_port[group];
      if (target.group_port[group] != group_port[group]) moving = 1'b1;
    end
    layout_moving = moving;
    calendar_relax_until = cycle + 1000000000;
    for (int port = 0; port < PORTS; port++) begin
      port_limit_relaxed[port] = (target.limit[port] > port_limit[port]) ? target.limit[port] : port_limit[port];
      port_limit_relax_until[port] = cycle + 1000000000;
    end
    resync_changed_at = cycle + 1000000000;
    if (lose_returns) begin
      lost_percent = 100;
      wait_cycles(50);
    end
    foreach (switch_port_sends[port]) switch_port_sends[port] = 0;
    switch_affected = affected;
    switch_drained = 1'b0;

    // Start through the pacer tests' install monitor, which mirrors the new
    // layout at the install and checks the affected ports against it
    installs_before = layout_installs;
    layout_begin();
    foreach (layout_calendar[slot]) layout_calendar[slot] = target.calendar[slot];
    foreach (layout_limit[port]) layout_limit[port] = target.limit[port];
    foreach (layout_group_port[group]) layout_group_port[group] = target.group_port[group];
    layout_start();
    started = cycle;
    syncs_before = syncs_seen;
    switch_stop_at = cycle;
    switch_watch = 1'b1;

    // Writes refused while busy
    if (hold_port >= 0) begin
      read_layout(busy, count_after);
      held_busy = busy;
      if (!busy) fail("LAYOUT not busy while an affected port holds descriptors");
      busy_write(TBL_LAYOUT_CAL, 0, 64'(target.calendar[0]), 1'b0, "LAYOUT_CAL");
      busy_write(TBL_LAYOUT_PORT, 0, 64'(target.limit[0]), 1'b0, "LAYOUT_PORT");
      busy_write(TBL_LAYOUT_GRP, 0, 64'(target.group_port[0]), 1'b0, "LAYOUT_GRP");
      busy_write(TBL_CALENDAR, 0, 64'(target.calendar[0]), 1'b0, "CALENDAR");
      busy_write(TBL_PORT, 0, 64'(layout_now.limit[0] + 1), 1'b1, "PORT with a new limit");
      busy_write(TBL_GROUP_SCHED, 0,
                 pack_group_sched(ARB_DWRR, group_port[0] + 4'd1), 1'b1,
                 "GROUP_SCHED with a new port");
      busy_write(TBL_LAYOUT, 0, 64'h1, 1'b0, "LAYOUT start");
      busy_write(TBL_QUEUE_SCHED, 7, pack_queue_sched(3'd0, QUANTUM_W'(QUANTUM_MIN)), 1'b0, "QUEUE_SCHED");
      wait_cycles(2000);
      for (int port = 0; port < PORTS; port++) begin
        measure($sformatf("switch_%s_port%0d_sends_while_held", name, port), real'(switch_port_sends[port]));
        if (!affected[port] && switch_port_sends[port] != 0) unaffected_sent = 1'b1;
        if (!affected[port] && port_named(port) && feed_queues.size() != 0 && switch_port_sends[port] == 0 &&
            port_has_feed(port))
          fail($sformatf("unaffected port %0d sent nothing while the switch was held", port));
      end
      port_frozen[hold_port] = 1'b0;
      stall_toggle_permille = stall_permille;
    end
    wait_cycles(300);
    lost_percent = 0;

    // Poll until the switch ends
    do begin
      read_layout(busy, count_after);
      if (cycle - started > 40000 + 4 * resync_interval) begin
        fail($sformatf("layout switch to %s still busy after %0d cycles", name, cycle - started));
        break;
      end
    end while (busy);
    measure($sformatf("switch_%s_cycles", name), real'(cycle - started));
    measure($sformatf("switch_%s_sync_requests", name), real'(syncs_seen - syncs_before));
    if (lose_returns && syncs_seen == syncs_before)
      fail($sformatf("the switch to %s ended with no sync request although every return was lost", name));
    if (lose_returns && held_busy && syncs_seen != syncs_before) cover_point("switch_lost_return");
    if (unaffected_sent) cover_point("switch_unaffected_ports");
    if (count_after != count_before + 1)
      fail($sformatf("LAYOUT counts %0d switches after the switch to %s, expected %0d", count_after, name,
                     count_before + 1));
    if (layout_installs != installs_before + 1)
      fail($sformatf("the switch to %s ended after %0d installs", name, layout_installs - installs_before));
    switch_watch = 1'b0;

    // Mirror the new layout and restore the checks
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) calendar[slot] = target.calendar[slot];
    for (int group = 0; group < GROUPS; group++) group_port[group] = target.group_port[group];
    for (int port = 0; port < PORTS; port++) begin
      port_limit[port] = target.limit[port];
      port_limit_relax_until[port] = cycle + 64;
    end
    layout_moving = 1'b0;
    calendar_relax_until = cycle + 64;
    resync_changed_at = cycle;
    table_expect(TBL_CALENDAR, 3, 64'(target.calendar[3]), 64'hF, "CALENDAR after the switch");
    table_expect(TBL_LAYOUT_CAL, 3, 64'(target.calendar[3]), 64'hF, "LAYOUT_CAL after the switch");
    table_expect(TBL_PORT, 0, 64'(target.limit[0]), 64'hFFFF, "PORT limit after the switch");
    table_expect(TBL_GROUP_SCHED, 5, 64'(target.group_port[5]) << 8, 64'hF00, "GROUP_SCHED port after the switch");
  endtask

  // A table write while a switch is busy, with the outcome from the model
  task automatic busy_write(input stm_table_e table_id, input int index, input logic [63:0] data,
                            input bit changes_value, input string what);
    table_write(table_id, index, data, switch_write_refused(table_id, 1'b1, changes_value, data),
                {what, " while a switch is busy"});
  endtask

  function automatic bit port_has_feed(input int port);
    foreach (feed_queues[index]) begin
      if (int'(group_port[buf_model.group_of[feed_queues[index]]]) == port) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void layout_uniform(input int ports_used, input int limit, output ref_layout_t layout);
    uniform_calendar(ports_used, layout.calendar);
    for (int port = 0; port < PORTS_MAX; port++) layout.limit[port] = (port < ports_used) ? limit : 32;
    for (int group = 0; group < GROUPS_MAX; group++) layout.group_port[group] = PORT_W'(group % ports_used);
  endfunction

  task automatic test_layout_drain();
    ref_layout_t target;
    ref_layout_t mix;
    bit busy;
    int count;
    watchdog_cycles = 1000000;
    start_block();
    feed_start();
    for (int index = 0; index < 64; index++) begin
      int queue = index * (QUEUES / 64) + $urandom_range(QUEUES / 64 - 1, 0);
      feed(queue, 64, LEN_MAX, 6);
    end
    consume_percent = 60;
    stall_toggle_permille = 4;
    reg_write(REG_RESYNC_INTERVAL, 256);
    wait_cycles(3000);

    // 16x25G to 4x100G, then a lost return on a leaving port into 1x400G
    layout_uniform(4, 32, target);
    run_switch("4x100G", target, -1, 1'b0);
    wait_cycles(20000);
    layout_uniform(1, 64, target);
    for (int port = 1; port < PORTS; port++) target.limit[port] = 32;
    run_switch("1x400G", target, 2, 1'b1);
    wait_cycles(20000);

    // A mix of 2x100G and 8x25G, then ports 0 and 1 merged while 8 to 15 run
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) mix.calendar[slot] = PORT_W'((slot < 8) ? slot % 2 : slot);
    for (int port = 0; port < PORTS_MAX; port++) mix.limit[port] = 32;
    for (int group = 0; group < GROUPS_MAX; group++) begin
      int place = group % 10;
      mix.group_port[group] = PORT_W'((place < 2) ? place : place + 6);
    end
    run_switch("2x100G_8x25G", mix, -1, 1'b0);
    wait_cycles(20000);
    target = mix;
    for (int slot = 0; slot < 8; slot++) target.calendar[slot] = 4'd0;
    for (int group = 0; group < GROUPS_MAX; group++) if (target.group_port[group] == 4'd1) target.group_port[group] = 4'd0;
    run_switch("200G_8x25G", target, 1, 1'b0);
    wait_cycles(5000);

    // A switch that changes nothing ends at once
    note("switch that changes nothing");
    layout_begin();
    layout_start();
    read_layout(busy, count);
    if (busy) fail("a switch that changes nothing is still busy at the first read");
    measure("switches_completed", real'(count));
    feed_stop();
    drain("layout drain");
    check_counters();
  endtask
