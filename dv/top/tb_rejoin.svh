  // ---------------------------------------------------------------------------
  // Nodes that return from the wheel after their parent, class or mode changed

  localparam int REJOIN_FRAMES = 8;
  localparam int REJOIN_FIRST_SENDS = 3;
  localparam int REJOIN_FLOW = 2048;
  localparam longint REJOIN_WRITE_AFTER = 800;
  localparam int REJOIN_RIVAL_TARGET = 48;
  localparam real REJOIN_GBPS = 10.0;

  // Send cycles and ports of the shaped queue, and send cycles of its rival
  int rejoin_queue = -1;
  int rival_queue = -1;
  longint rejoin_at[$];
  int rejoin_port_of[$];
  longint rival_at[$];

  always @(posedge clk) begin
    if (rst_n && deq_valid) begin
      automatic int queue = int'(stm_desc_t'(deq_desc).queue);
      if (queue == rejoin_queue) begin
        rejoin_at.push_back(cycle);
        rejoin_port_of.push_back(int'(deq_port));
      end
      if (queue == rival_queue) rival_at.push_back(cycle);
    end
  end

  // Due time of frame n (from 1) of a node whose peak bucket was full at its
  // first charge and has stayed below its burst since
  function automatic longint rejoin_due(input logic [RATE_W-1:0] peak, input longint first, input int frame);
    longint tokens = shape_tokens_backlogged(peak, BURST_W'(LEN_MAX), first, longint'(frame - 1) * LEN_MAX, first);
    return shape_due(first, tokens, longint'(peak));
  endfunction

  function automatic int rival_sends_between(input longint from, input longint last);
    int count = 0;
    foreach (rival_at[index]) if (rival_at[index] > from && rival_at[index] < last) count++;
    return count;
  endfunction

  // Shape a node at 10 Gb/s with a one-frame burst and queue jumbo frames behind it
  task automatic rejoin_setup(input int level, input int node, input int queue, input int frames);
    logic [RATE_W-1:0] peak = rate_of_gbps(REJOIN_GBPS);
    set_shape(level, node, 1'b1, peak, LEN_MAX);
    rejoin_queue = queue;
    rejoin_at.delete();
    rejoin_port_of.delete();
    rival_at.delete();
    for (int index = 0; index < frames; index++) begin
      parser_script.push_back(REJOIN_FLOW);
      desc_script_queue.push_back(queue);
      desc_script_len.push_back(LEN_MAX);
    end
    wait_completions_done();
  endtask

  // Let the first frames leave and the node park, then wait until the write is due
  task automatic rejoin_park(input string name, input int port);
    set_port_limit(port, 32);
    `WAIT_FOR(rejoin_at.size() >= REJOIN_FIRST_SENDS, 5000, $sformatf("the first %0d sends of queue %0d",
                                                                      REJOIN_FIRST_SENDS, rejoin_queue))
    note($sformatf("%s: %0d frames sent from cycle %0d, node parked", name, rejoin_at.size(), rejoin_at[0]));
    while (cycle < rejoin_at[REJOIN_FIRST_SENDS-1] + REJOIN_WRITE_AFTER) @(posedge clk);
    if (rejoin_at.size() != REJOIN_FIRST_SENDS)
      fail($sformatf("%s: queue %0d sent %0d frames by cycle %0d, expected %0d before its first park", name,
                     rejoin_queue, rejoin_at.size(), cycle, REJOIN_FIRST_SENDS));
  endtask

  // Check the frames after the park against their due times and, if given, their port
  task automatic rejoin_check_returns(input string name, input int frames, input int port);
    logic [RATE_W-1:0] peak = rate_of_gbps(REJOIN_GBPS);
    longint first = rejoin_at[0];
    longint last_due = rejoin_due(peak, first, frames);
    longint limit = last_due + RETURN_LATE - cycle;
    `WAIT_FOR(rejoin_at.size() >= frames, limit, $sformatf(
              "%s: frame %0d of queue %0d, due at cycle %0d", name, frames, rejoin_queue, last_due))
    for (int frame = REJOIN_FIRST_SENDS + 1; frame <= frames; frame++) begin
      longint due = rejoin_due(peak, first, frame);
      if (frame > rejoin_at.size()) begin
        fail($sformatf("%s: queue %0d frame %0d, due at cycle %0d, not sent by cycle %0d while its rival sent %0d",
                       name, rejoin_queue, frame, due, cycle, rival_sends_between(due + RETURN_LATE, cycle)));
        break;
      end
      measure($sformatf("%s_frame_%0d_after_due", name, frame), real'(rejoin_at[frame-1] - due));
      if (rejoin_at[frame-1] < due - RETURN_EARLY)
        fail($sformatf("%s: queue %0d frame %0d sent at cycle %0d, before its due time %0d", name, rejoin_queue,
                       frame, rejoin_at[frame-1], due));
      if (rejoin_at[frame-1] > due + RETURN_LATE)
        fail($sformatf("%s: queue %0d frame %0d sent at cycle %0d, due at %0d, after its rival sent %0d", name,
                       rejoin_queue, frame, rejoin_at[frame-1], due,
                       rival_sends_between(due + RETURN_LATE, rejoin_at[frame-1])));
      if (port >= 0 && rejoin_port_of[frame-1] != port)
        fail($sformatf("%s: queue %0d frame %0d left on port %0d, expected port %0d", name, rejoin_queue, frame,
                       rejoin_port_of[frame-1], port));
    end
  endtask

  task automatic rejoin_finish(input string name);
    rejoin_queue = -1;
    rival_queue = -1;
    consume_percent = 100;
    feed_stop();
    open_ports(32);
    drain(name);
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // A parked queue moved to a group on another port

  task automatic test_rejoin_group();
    int port = $urandom_range(PORTS - 1, 0);
    int port_next = (port + $urandom_range(PORTS - 1, 1)) % PORTS;
    int group = port + PORTS * $urandom_range(GROUPS / PORTS - 1, 0);
    int group_next = port_next + PORTS * $urandom_range(GROUPS / PORTS - 1, 0);
    int queue = group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    watchdog_cycles = 120000;
    start_block();
    feed_start();
    hold_ports();
    note($sformatf("queue %0d of group %0d on port %0d at 10 Gb/s, to move to group %0d on port %0d", queue, group,
                   port, group_next, port_next));
    rejoin_setup(LEVEL_QUEUE, queue, queue, REJOIN_FRAMES);
    set_port_limit(port_next, 32);
    rejoin_park("rejoin_group", port);

    note($sformatf("queue %0d moved to group %0d while parked", queue, group_next));
    move_queue(queue, group_next);
    table_expect(TBL_QUEUE, queue, buf_model.table_read(TBL_QUEUE, queue), '1, "QUEUE after the move");
    rejoin_check_returns("rejoin_group", REJOIN_FRAMES, port_next);
    rejoin_finish("parked queue moved");
  endtask

  // ---------------------------------------------------------------------------
  // A parked queue raised above a backlogged sibling in an SP group

  task automatic test_rejoin_priority();
    int port = $urandom_range(PORTS - 1, 0);
    int group = port + PORTS * $urandom_range(GROUPS / PORTS - 1, 0);
    int queue = group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS / 2 - 1, 0);
    int rival = queue + QUEUES / GROUPS / 2;
    int frames = 6;
    watchdog_cycles = 120000;
    start_block();
    feed_start();
    hold_ports();
    note($sformatf("group %0d in SP on port %0d, queue %0d at priority 5 and 10 Gb/s, queue %0d at priority 3",
                   group, port, queue, rival));
    set_group(group, ARB_SP, port, 0, QUANTUM_MIN);
    set_queue_class(queue, 5, QUANTUM_MIN);
    set_queue_class(rival, 3, QUANTUM_MIN);
    rejoin_setup(LEVEL_QUEUE, queue, queue, frames);
    rival_queue = rival;

    // Keep the egress below the feed, so that the rival never runs dry
    consume_percent = 50;
    set_port_limit(port, 32);
    `WAIT_FOR(rejoin_at.size() >= REJOIN_FIRST_SENDS, 5000, "the first sends of the shaped queue")
    feed(rival, LEN_MIN, LEN_MIN, REJOIN_RIVAL_TARGET);
    rejoin_park("rejoin_priority", port);
    backlog_watch({rival});

    note($sformatf("queue %0d raised to priority 0 while parked", queue));
    set_queue_class(queue, 0, QUANTUM_MIN);
    rejoin_check_returns("rejoin_priority", frames, port);
    backlog_expect("rejoin_priority", rival, 1);
    backlog_watch_on = 1'b0;
    rejoin_finish("parked queue raised");
  endtask

  // ---------------------------------------------------------------------------
  // A parked group moved from an SP port, where its priority is 5, to
  // another SP port with a backlogged group of priority 3, and raised to
  // priority 0 in the same write. It returns into its new port's class 0.

  task automatic test_rejoin_port();
    int port = $urandom_range(PORTS - 1, 0);
    int port_next = (port + $urandom_range(PORTS - 1, 1)) % PORTS;
    int group = port + PORTS * $urandom_range(GROUPS / PORTS - 1, 0);
    int sibling = port_next + PORTS * $urandom_range(GROUPS / PORTS - 1, 0);
    int queue = group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    int rival = sibling * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    watchdog_cycles = 120000;
    start_block();
    feed_start();
    hold_ports();
    note($sformatf("group %0d at priority 5 and 10 Gb/s with queue %0d on SP port %0d, to move to SP port %0d",
                   group, queue, port, port_next));
    set_port_mode(port, ARB_SP);
    set_port_mode(port_next, ARB_SP);
    set_group(group, ARB_DWRR, port, 5, QUANTUM_MIN);
    set_group(sibling, ARB_DWRR, port_next, 3, QUANTUM_MIN);
    rejoin_setup(LEVEL_GROUP, group, queue, REJOIN_FRAMES);
    rival_queue = rival;

    consume_percent = 50;
    set_port_limit(port, 32);
    set_port_limit(port_next, 32);
    `WAIT_FOR(rejoin_at.size() >= REJOIN_FIRST_SENDS, 5000, "the first sends of the shaped group")
    feed(rival, LEN_MIN, LEN_MIN, REJOIN_RIVAL_TARGET);
    rejoin_park("rejoin_port", port);
    backlog_watch({rival});

    note($sformatf("group %0d moved to port %0d at priority 0 while parked, beside group %0d at priority 3", group,
                   port_next, sibling));
    set_group(group, ARB_DWRR, port_next, 0, QUANTUM_MIN);
    table_expect(TBL_GROUP_SCHED, group, pack_group_sched(ARB_DWRR, PORT_W'(port_next)), '1,
                 "GROUP_SCHED after the move");
    rejoin_check_returns("rejoin_port", REJOIN_FRAMES, port_next);
    backlog_expect("rejoin_port", rival, 1);
    backlog_watch_on = 1'b0;
    rejoin_finish("parked group moved");
  endtask

  // ---------------------------------------------------------------------------
  // A parked group raised above a backlogged sibling on an SP port

  task automatic test_rejoin_group_priority();
    int port = $urandom_range(PORTS - 1, 0);
    int group = port + PORTS * $urandom_range(GROUPS / PORTS / 2 - 1, 0);
    int sibling = group + GROUPS / 2;
    int queue = group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    int rival = sibling * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    int frames = 6;
    watchdog_cycles = 120000;
    start_block();
    feed_start();
    hold_ports();
    note($sformatf("port %0d in SP, group %0d at priority 5 and 10 Gb/s with queue %0d, group %0d at priority 3",
                   port, group, queue, sibling));
    set_port_mode(port, ARB_SP);
    set_group(group, ARB_DWRR, port, 5, QUANTUM_MIN);
    set_group(sibling, ARB_DWRR, port, 3, QUANTUM_MIN);
    rejoin_setup(LEVEL_GROUP, group, queue, frames);
    rival_queue = rival;

    consume_percent = 50;
    set_port_limit(port, 32);
    `WAIT_FOR(rejoin_at.size() >= REJOIN_FIRST_SENDS, 5000, "the first sends of the shaped group")
    feed(rival, LEN_MIN, LEN_MIN, REJOIN_RIVAL_TARGET);
    rejoin_park("rejoin_group_priority", port);
    backlog_watch({rival});

    note($sformatf("group %0d raised to priority 0 while parked", group));
    set_group(group, ARB_DWRR, port, 0, QUANTUM_MIN);
    rejoin_check_returns("rejoin_group_priority", frames, port);
    backlog_expect("rejoin_group_priority", rival, 1);
    backlog_watch_on = 1'b0;
    rejoin_finish("parked group raised");
  endtask

  // ---------------------------------------------------------------------------
  // A DWRR group switched to SP while a queue of lower priority than its
  // backlogged sibling is parked: the parked queue returns into its own class
  // and waits while the sibling has backlog

  task automatic test_rejoin_mode();
    int port = $urandom_range(PORTS - 1, 0);
    int group = port + PORTS * $urandom_range(GROUPS / PORTS - 1, 0);
    int queue = group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS / 2 - 1, 0);
    int rival = queue + QUEUES / GROUPS / 2;
    int frames = 6;
    logic [RATE_W-1:0] peak = rate_of_gbps(REJOIN_GBPS);
    longint quiet_until;
    longint switched;
    watchdog_cycles = 120000;
    start_block();
    feed_start();
    hold_ports();
    note($sformatf("group %0d in DWRR on port %0d, queue %0d at priority 5 and 10 Gb/s, queue %0d at priority 3",
                   group, port, queue, rival));
    set_queue_class(queue, 5, QUANTUM_MIN);
    set_queue_class(rival, 3, QUANTUM_MIN);
    rejoin_setup(LEVEL_QUEUE, queue, queue, frames);
    rival_queue = rival;

    consume_percent = 50;
    set_port_limit(port, 32);
    `WAIT_FOR(rejoin_at.size() >= REJOIN_FIRST_SENDS, 5000, "the first sends of the shaped queue")
    feed(rival, LEN_MIN, LEN_MIN, REJOIN_RIVAL_TARGET);
    rejoin_park("rejoin_mode", port);
    backlog_watch({rival});

    note($sformatf("group %0d switched to SP while queue %0d is parked", group, queue));
    set_group(group, ARB_SP, port, 0, QUANTUM_MIN);
    switched = cycle;

    // Past the due time of every frame the queue would send, it must still wait
    quiet_until = rejoin_due(peak, rejoin_at[0], frames) + RETURN_LATE;
    note($sformatf("queue %0d due at cycle %0d, watched until cycle %0d", queue,
                   rejoin_due(peak, rejoin_at[0], REJOIN_FIRST_SENDS + 1), quiet_until));
    while (cycle < quiet_until) @(posedge clk);
    backlog_expect("rejoin_mode", rival, 1);
    backlog_watch_on = 1'b0;
    measure("rejoin_mode_sends_beside_backlogged_rival", real'(rejoin_at.size() - REJOIN_FIRST_SENDS));
    if (rejoin_at.size() != REJOIN_FIRST_SENDS)
      fail($sformatf("rejoin_mode: queue %0d of priority 5 sent %0d frames from cycle %0d (first at %0d) while queue %0d of priority 3 had backlog",
                     queue, rejoin_at.size() - REJOIN_FIRST_SENDS, switched, rejoin_at[REJOIN_FIRST_SENDS], rival));

    // Once the sibling has run dry the queue sends the rest
    note("sibling stopped");
    feed_stop();
    quiet_until = frames * shape_rewrite_wait(peak);
    `WAIT_FOR(rejoin_at.size() >= frames, quiet_until, $sformatf(
              "the last frames of queue %0d after its sibling ran dry", queue))
    rejoin_finish("group switched to SP");
  endtask
