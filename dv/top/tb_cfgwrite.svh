  // ---------------------------------------------------------------------------
  // Table commands under traffic

  localparam int CFG_WRITES = 240;
  localparam int CFG_FLOWS = 12;
  localparam int CFG_QUEUES = 24;
  localparam int CFG_PREFILL = 14000;
  localparam int CFG_GAP_MIN = 5;
  localparam int CFG_GAP_MAX = 150;
  localparam int CFG_BURST_MAX = 16777215;
  localparam longint CFG_RATE_TOP = (longint'(1) << RATE_W) - 1;
  localparam int CFG_ZERO_RATE_PERCENT = 10;
  localparam int CFG_ENTRIES = 2 * QUEUES_MAX;
  localparam int CFG_LATE_MIN = 100;
  localparam int CFG_LATE_MAX = 300;

  // Write a shaper entry and check it: the new value when taken, the old one
  // when it ends with ERROR
  task automatic cfg_shape_write(input int level, input int index, input logic [63:0] word,
                                 input logic [63:0] previous, input string what, output bit error,
                                 output logic [63:0] seen);
    logic [63:0] unused;
    table_access(cfg_table(level), index, 1'b1, word, unused, error);
    cfg_expect_entry(cfg_table(level), index, error ? previous : word,
                     $sformatf("%s, %s", what, error ? "ended with ERROR" : "taken"), seen);
  endtask

  // Retry a write that ends with ERROR, as a refused write may be
  task automatic cfg_shape_settle(input int level, input int index, input logic [63:0] word, inout logic [63:0] held,
                                  input string what);
    bit error;
    int attempts = 0;
    do begin
      logic [63:0] seen;
      if (attempts != 0) wait_cycles(200);
      cfg_shape_write(level, index, word, held, what, error, seen);
      held = seen;
      attempts++;
    end while (error && attempts < 40);
    if (error) fail($sformatf("%s: ended with ERROR %0d times", what, attempts));
  endtask

  // Read a table entry and compare it with the value it must hold
  task automatic cfg_expect_entry(input stm_table_e table_id, input int index, input logic [63:0] expected,
                                  input string what, output logic [63:0] seen);
    table_read(table_id, index, seen);
    if (seen !== expected)
      fail($sformatf("%s: table 0x%02h index %0d reads %h, expected %h", what, table_id, index, seen, expected));
  endtask

  function automatic stm_table_e cfg_table(input int level);
    case (level)
      LEVEL_QUEUE: return TBL_QUEUE_SHAPE;
      LEVEL_GROUP: return TBL_GROUP_SHAPE;
      default: return TBL_PORT_SHAPE;
    endcase
  endfunction

  function automatic logic [RATE_W-1:0] cfg_random_rate();
    longint span = CFG_RATE_TOP - longint'(RATE_MIN) + 1;
    longint draw = longint'({$urandom, $urandom} & 64'h7FFF_FFFF_FFFF_FFFF);
    if ($urandom_range(99, 0) < CFG_ZERO_RATE_PERCENT) return '0;
    return RATE_W'(longint'(RATE_MIN) + draw % span);
  endfunction

  // ---------------------------------------------------------------------------
  // Shaper writes at every level and bucket while the completion port takes
  // one completion and the dequeue stream sends one descriptor per cycle

  task automatic test_shape_write_traffic();
    int queues[$];
    int groups[$];
    logic [63:0] written[int];
    int refused = 0;
    int mismatches = 0;
    longint longest = 0;
    longint total_cycles = 0;
    longint start_sends;
    longint start_releases;
    longint start_cycle;
    watchdog_cycles = 400000;
    start_block();

    note("24 queues on 24 groups over every port, 64-byte frames on 12 ordered flows completed after 4 cycles");
    traffic_defaults();
    pick_flows(CFG_FLOWS);
    latency_fixed = 4;
    engine_by_flow = 1'b1;
    fixed_len = LEN_MIN;
    for (int index = 0; index < CFG_QUEUES; index++) begin
      int group = index + GROUPS / 2 * $urandom_range(1, 0);
      groups.push_back(group);
      queues.push_back(group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0));
    end
    traffic_queues = queues;

    // Give every bucket in use a setting of its own, so that a read that takes
    // another command's answer cannot match by chance. The rates stay above
    // what 64-byte frames need for one send per cycle.
    note("every bucket in use set to 400 Gb/s or more");
    for (int level = LEVEL_QUEUE; level <= LEVEL_PORT; level++) begin
      int count = (level == LEVEL_PORT) ? PORTS : CFG_QUEUES;
      for (int item = 0; item < count; item++) begin
        int node = (level == LEVEL_QUEUE) ? queues[item] : (level == LEVEL_GROUP) ? groups[item] : item;
        for (int bucket = 0; bucket < 2; bucket++) begin
          int index = 2 * node + bucket;
          logic [RATE_W-1:0] rate = rate_of_gbps(400.0 + real'($urandom_range(60, 0)));
          logic [63:0] word = pack_shape(rate, BURST_W'($urandom_range(CFG_BURST_MAX, LEN_MAX)));
          logic [63:0] held = '0;
          cfg_shape_settle(level, index, word, held, $sformatf("%s %0d bucket %0d", level_name(level), node,
                                                               bucket));
          written[level * CFG_ENTRIES + index] = held;
        end
      end
    end

    // Back the queues up first, so that the dequeue stream can send in every cycle
    hold_ports();
    run_tickets(CFG_PREFILL);
    wait_completions_done();
    open_ports(32);
    parser_on = 1'b1;
    wait_cycles(500);
    start_sends = sends_seen;
    start_releases = releases_seen;
    start_cycle = cycle;

    for (int number = 0; number < CFG_WRITES; number++) begin
      int level = $urandom_range(2, 0);
      int bucket = $urandom_range(1, 0);
      int node;
      int index;
      stm_table_e table_id;
      logic [RATE_W-1:0] rate = cfg_random_rate();
      int burst = $urandom_range(CFG_BURST_MAX, LEN_MAX);
      logic [63:0] word = pack_shape(rate, BURST_W'(burst));
      logic [63:0] previous;
      logic [63:0] expected;
      logic [63:0] seen;
      logic [63:0] unused;
      bit error;
      longint issued;
      longint took;
      string what;

      // Pick a node that carries traffic
      case (level)
        LEVEL_QUEUE: node = queues[$urandom_range(CFG_QUEUES - 1, 0)];
        LEVEL_GROUP: node = groups[$urandom_range(CFG_QUEUES - 1, 0)];
        default: node = $urandom_range(PORTS - 1, 0);
      endcase
      table_id = cfg_table(level);
      index = 2 * node + bucket;
      previous = written[level * CFG_ENTRIES + index];
      what = $sformatf("write %0d, %s %0d %s bucket rate %0d burst %0d", number, level_name(level), node,
                       bucket ? "peak" : "committed", rate, burst);

      wait_cycles($urandom_range(CFG_GAP_MAX, CFG_GAP_MIN));
      issued = cycle;
      table_access(table_id, index, 1'b1, word, unused, error);
      took = cycle - issued;
      total_cycles += took;
      if (took > longest) longest = took;

      // Check the entry at once or a little later, because a refused write
      // that is applied late shows only after its owner has caught up
      expected = error ? previous : word;
      if (error) refused++;
      if ($urandom_range(1, 0) == 1) wait_cycles($urandom_range(CFG_LATE_MAX, CFG_LATE_MIN));
      cfg_expect_entry(table_id, index, expected, $sformatf("%s, %s", what, error ? "ended with ERROR" : "taken"),
                       seen);
      if (seen !== expected) mismatches++;
      written[level * CFG_ENTRIES + index] = seen;
      if (number % 40 == 39)
        note($sformatf("%0d shaper writes, %0d ended with ERROR, longest %0d cycles, %0d sent", number + 1, refused,
                       longest, sends_seen));
    end

    measure("shape_write_traffic_enqueues_per_cycle", real'(releases_seen - start_releases) / real'(cycle - start_cycle));
    measure("shape_write_traffic_dequeues_per_cycle", real'(sends_seen - start_sends) / real'(cycle - start_cycle));
    measure("shape_write_traffic_mean_write_cycles", real'(total_cycles) / real'(CFG_WRITES));
    measure("shape_write_traffic_longest_write_cycles", real'(longest));
    measure("shape_write_traffic_refused_writes", real'(refused));
    measure("shape_write_traffic_read_mismatches", real'(mismatches));
    parser_on = 1'b0;

    // Read every written bucket once more
    note($sformatf("reading back %0d written entries", written.size()));
    foreach (written[key]) begin
      int level = key / CFG_ENTRIES;
      int index = key % CFG_ENTRIES;
      stm_table_e table_id = cfg_table(level);
      logic [63:0] seen;
      cfg_expect_entry(table_id, index, written[key], $sformatf("%s shaper entry %0d after the writes",
                                                                level_name(level), index), seen);
    end

    // Turn every written bucket off, so that no node stays parked for the drain
    note("turning the written buckets off");
    foreach (written[key]) begin
      int level = key / CFG_ENTRIES;
      int index = key % CFG_ENTRIES;
      stm_table_e table_id = cfg_table(level);
      logic [63:0] held = written[key];
      cfg_shape_settle(level, index, '0, held, $sformatf("%s shaper entry %0d off", level_name(level), index));
    end
    drain("shaper writes under traffic");
    check_counters();
    check_pool();
  endtask

  // ---------------------------------------------------------------------------
  // A QUEUE group change while a PORT_SCHED walk of 64 backlogged groups runs

  localparam int WALK_GROUPS = 64;
  localparam int WALK_ROUNDS = 4;
  localparam int WALK_FRAMES = 6;
  localparam int WALK_FLOW = 2048;

  int walk_queue = -1;
  int walk_sends_on[PORTS];

  always @(posedge clk) begin
    if (rst_n && deq_valid && int'(stm_desc_t'(deq_desc).queue) == walk_queue) walk_sends_on[int'(deq_port)]++;
  end

  task automatic walk_fill(input int queue, input int frames);
    for (int index = 0; index < frames; index++) begin
      parser_script.push_back(WALK_FLOW);
      desc_script_queue.push_back(queue);
      desc_script_len.push_back($urandom_range(LEN_MAX, LEN_MIN));
    end
  endtask

  task automatic test_regroup_walk();
    int port = $urandom_range(PORTS - 1, 0);
    int sides[2];
    int groups[2];
    int listed_groups[$];
    int queue;
    int current;
    stm_arb_e mode = ARB_DWRR;
    watchdog_cycles = 200000;
    start_block();
    traffic_defaults();
    latency_fixed = 4;
    engine_by_flow = 1'b1;

    // Two other ports for the moving queue, each with a group of its own
    sides[0] = (port + $urandom_range(7, 1)) % PORTS;
    sides[1] = (sides[0] + $urandom_range(7, 1)) % PORTS;
    if (sides[1] == port) sides[1] = (sides[1] + 1) % PORTS;
    foreach (sides[side]) groups[side] = sides[side] + PORTS * $urandom_range(GROUPS / PORTS - 1, 0);
    queue = groups[0] * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    current = 0;

    note($sformatf("64 groups on port %0d, queue %0d between groups %0d (port %0d) and %0d (port %0d)", port, queue,
                   groups[0], sides[0], groups[1], sides[1]));
    for (int group = 0; group < GROUPS && listed_groups.size() < WALK_GROUPS; group++) begin
      int home = group % PORTS;
      if (home != sides[0] && home != sides[1]) listed_groups.push_back(group);
    end

    // Spread the priorities, so that every switch moves the groups between classes
    foreach (listed_groups[index]) set_group(listed_groups[index], ARB_DWRR, port, 1 + index % 7, QUANTUM_MIN);

    // Back up every group of the port with its credit limit at 0, so all stay listed
    hold_ports();
    foreach (listed_groups[index]) walk_fill(listed_groups[index] * (QUEUES / GROUPS), 2);
    walk_fill(queue, WALK_FRAMES);
    wait_completions_done();
    walk_queue = queue;

    for (int round = 0; round < WALK_ROUNDS; round++) begin
      int target = 1 - current;
      logic [63:0] word = pack_queue(1'b1, GROUP_W'(groups[target]), COUNT_W'(65536), '0);
      logic [63:0] unused;
      logic [63:0] seen;
      logic [63:0] expected;
      bit error;
      longint issued;
      int expected_port;
      foreach (walk_sends_on[side]) walk_sends_on[side] = 0;

      // Switch the port's mode, then move the queue while the walk runs
      mode = (mode == ARB_DWRR) ? ARB_SP : ARB_DWRR;
      note($sformatf("round %0d: port %0d to %s, queue %0d to group %0d", round, port, mode.name(), queue,
                     groups[target]));
      table_write(TBL_PORT_SCHED, port, pack_port_sched(mode), 1'b0, "PORT_SCHED mode switch");
      issued = cycle;
      table_access(TBL_QUEUE, queue, 1'b1, word, unused, error);
      note($sformatf("QUEUE write %s after %0d cycles", error ? "ended with ERROR" : "taken", cycle - issued));
      if (!error) begin
        void'(buf_model.table_write(TBL_QUEUE, queue, word));
        current = target;
      end

      // The next command reads the queue's own entry
      expected = buf_model.table_read(TBL_QUEUE, queue);
      table_read(TBL_QUEUE, queue, seen);
      if (seen !== expected)
        fail($sformatf("round %0d: QUEUE %0d reads %h after a write that %s, expected %h (group %0d)", round, queue,
                       seen, error ? "ended with ERROR" : "was taken", expected, groups[current]));
      table_expect(TBL_GROUP_ADM, groups[0], buf_model.table_read(TBL_GROUP_ADM, groups[0]), '1,
                   $sformatf("round %0d GROUP_ADM of group %0d", round, groups[0]));
      table_expect(TBL_GROUP_ADM, groups[1], buf_model.table_read(TBL_GROUP_ADM, groups[1]), '1,
                   $sformatf("round %0d GROUP_ADM of group %0d", round, groups[1]));

      // Drain the queue through both of its ports and see where it went
      expected_port = sides[current];
      set_port_limit(sides[0], 32);
      set_port_limit(sides[1], 32);
      `WAIT_FOR(buf_model.length[queue] == 0, 20000, $sformatf("queue %0d to drain", queue))
      wait_cycles(100);
      note($sformatf("round %0d: queue %0d sent %0d on port %0d and %0d on port %0d", round, queue,
                     walk_sends_on[sides[0]], sides[0], walk_sends_on[sides[1]], sides[1]));
      if (walk_sends_on[expected_port] != WALK_FRAMES || walk_sends_on[sides[1-current]] != 0)
        fail($sformatf("round %0d: queue %0d of group %0d sent %0d of %0d frames on port %0d and %0d on port %0d",
                       round, queue, groups[current], walk_sends_on[expected_port], WALK_FRAMES, expected_port,
                       walk_sends_on[sides[1-current]], sides[1-current]));
      set_port_limit(sides[0], 0);
      set_port_limit(sides[1], 0);
      wait_cycles(200);

      // Refill the queue for the next round
      walk_fill(queue, WALK_FRAMES);
      wait_completions_done();
    end

    walk_queue = -1;
    open_ports(32);
    drain("group changes during walks");
    check_counters();
    check_pool();
  endtask
