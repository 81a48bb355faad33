  // ---------------------------------------------------------------------------
  // One port offered in every slot, strict priority at the port or the group

  localparam int DENSE_FILL = 4000;
  localparam int DENSE_SETTLE = 200;
  localparam int DENSE_CYCLES = 2500;
  localparam int DENSE_FLOW = 100;
  localparam int DENSE_GAP_MIN = 3;
  localparam int DENSE_GAP_MAX = 8;

  // An arrival of the first class may be passed by the picks of the second
  // class made before the scheduler can pick it, and by none after. A notice
  // makes its queue pickable within 16 cycles, at one pick per cycle, and a
  // pick's length is known at most 24 cycles after the pick, so at most 24
  // picks are in flight ahead of it. The passes are counted from admission,
  // ahead of the notice, which only tightens the bound.
  localparam int NOTICE_PICKABLE_MAX = 16;
  localparam int PRIORITY_PASS_MAX = NOTICE_PICKABLE_MAX + DWRR_PICKS_IN_FLIGHT_MAX;

  // Sends of the backlogged queue that pass each arrival of the priority queue
  int priority_queue = -1;
  int backlog_queue = -1;
  longint backlog_sends = 0;
  longint arrival_mark[$];
  longint arrival_cycle[$];
  int priority_passed_worst = 0;
  longint priority_passed_sum = 0;
  longint priority_sent = 0;
  longint priority_wait_worst = 0;
  int priority_violations = 0;

  always @(posedge clk) begin
    if (rst_n && priority_queue >= 0) begin
      if (deq_valid) begin
        automatic stm_desc_t desc = stm_desc_t'(deq_desc);
        if (int'(desc.queue) == backlog_queue) backlog_sends++;
        if (int'(desc.queue) == priority_queue) begin
          if (arrival_mark.size() == 0) begin
            fail($sformatf("queue %0d sent pointer %0d before any admission was seen", priority_queue, desc.ptr));
          end else begin
            automatic longint passed = backlog_sends - arrival_mark.pop_front();
            automatic longint waited = cycle - arrival_cycle.pop_front();
            priority_passed_sum += passed;
            priority_sent++;
            if (passed > priority_passed_worst) priority_passed_worst = int'(passed);
            if (waited > priority_wait_worst) priority_wait_worst = waited;
            if (passed > PRIORITY_PASS_MAX) begin
              priority_violations++;
              if (priority_violations <= 4)
                fail($sformatf("queue %0d pointer %0d waited %0d cycles while queue %0d sent %0d, expected at most %0d",
                               priority_queue, desc.ptr, waited, backlog_queue, passed, PRIORITY_PASS_MAX));
            end
          end
        end
      end

      // Mark admissions after the sends of the same cycle, which were picked earlier
      if (enq_valid && enq_ready && int'(enq_desc.queue) == priority_queue) begin
        arrival_mark.push_back(backlog_sends);
        arrival_cycle.push_back(cycle);
      end
    end
  end

  function automatic void priority_watch(input int sparse, input int backlogged);
    priority_queue = sparse;
    backlog_queue = backlogged;
    backlog_sends = 0;
    arrival_mark.delete();
    arrival_cycle.delete();
    priority_passed_worst = 0;
    priority_passed_sum = 0;
    priority_sent = 0;
    priority_wait_worst = 0;
    priority_violations = 0;
  endfunction

  // Fill the backlogged queue with every port held, then open port A and feed the sparse queue
  task automatic dense_run(input string name, input int port, input int sparse, input int backlogged);
    longint start_cycle;
    longint start_sends;
    longint start_sparse;
    real rate;

    priority_watch(sparse, backlogged);
    offer_fill(backlogged, DENSE_FILL);
    note($sformatf("port %0d limit %0d", port, OFFER_LIMIT));
    set_port_limit(port, OFFER_LIMIT);

    // Complete the sparse arrivals 3 cycles after their response, 2 of them in the engines' wheel
    latency_fixed = 1;
    traffic_queues.delete();
    traffic_queues.push_back(sparse);
    note($sformatf("one arrival for queue %0d every %0d to %0d cycles", sparse, DENSE_GAP_MIN, DENSE_GAP_MAX));
    sparse_flow = DENSE_FLOW;
    sparse_next = cycle;
    sparse_gap_min = DENSE_GAP_MIN;
    sparse_gap_max = DENSE_GAP_MAX;
    wait_cycles(DENSE_SETTLE);

    // Measure the port's sends with the backlogged queue never empty
    backlog_watch({backlogged});
    start_cycle = cycle;
    start_sends = port_sends[port];
    start_sparse = queue_frames[sparse];
    for (int quarter = 1; quarter <= 4; quarter++) begin
      wait_cycles(DENSE_CYCLES / 4);
      note($sformatf("%s: window %0d%%, port %0d sent %0d, queue %0d sent %0d", name, 25 * quarter, port,
                     port_sends[port] - start_sends, sparse, queue_frames[sparse] - start_sparse));
    end
    rate = real'(port_sends[port] - start_sends) / real'(cycle - start_cycle);
    measure($sformatf("%s_sends_per_cycle", name), rate);
    measure($sformatf("%s_sparse_sends_per_cycle", name), real'(queue_frames[sparse] - start_sparse) /
            real'(cycle - start_cycle));
    if (rate < FULL_RATE_MIN)
      fail($sformatf("%s: port %0d sent %0.4f per cycle over %0d cycles from cycle %0d, expected at least %0.3f",
                     name, port, rate, cycle - start_cycle, start_cycle, FULL_RATE_MIN));
    backlog_expect(name, backlogged, 1);
    backlog_watch_on = 1'b0;

    // Drain, then check that every arrival of the sparse queue was sent
    sparse_gap_max = 0;
    drain(name);
    measure($sformatf("%s_priority_passes_worst", name), real'(priority_passed_worst));
    measure($sformatf("%s_priority_passes_mean", name), (priority_sent == 0) ? 0.0 :
            real'(priority_passed_sum) / real'(priority_sent));
    measure($sformatf("%s_priority_wait_worst", name), real'(priority_wait_worst));
    if (priority_sent == 0 || queue_frames[sparse] == start_sparse)
      fail($sformatf("%s: queue %0d sent nothing", name, sparse));
    if (arrival_mark.size() != 0)
      fail($sformatf("%s: %0d admissions of queue %0d were never sent", name, arrival_mark.size(), sparse));
    if (priority_violations != 0)
      fail($sformatf("%s: %0d sends of queue %0d passed by more than %0d sends of queue %0d", name,
                     priority_violations, sparse, PRIORITY_PASS_MAX, backlogged));
    priority_queue = -1;
    check_counters();
    check_pool();
  endtask

  // Port A in SP over group g0 (priority 0), sparse, and group g1 (priority 1), backlogged
  task automatic test_sp_port_dense();
    int port = $urandom_range(PORTS - 1, 0);
    int group_sparse = port;
    int group_backlogged = port + PORTS;
    int queue_sparse = group_sparse * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    int queue_backlogged = group_backlogged * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    watchdog_cycles = 120000;
    start_block();

    note($sformatf("port %0d in SP, group %0d at priority 0, group %0d at priority 1, calendar at reset", port,
                   group_sparse, group_backlogged));
    set_port_mode(port, ARB_SP);
    set_group(group_sparse, ARB_DWRR, port, 0, QUANTUM_MIN);
    set_group(group_backlogged, ARB_DWRR, port, 1, QUANTUM_MIN);
    dense_run("sp_port_dense", port, queue_sparse, queue_backlogged);
  endtask

  // Port A in DWRR, its group in SP over queue q0 (priority 0), sparse, and q1 (priority 1), backlogged
  task automatic test_sp_group_dense();
    int port = $urandom_range(PORTS - 1, 0);
    int group = port;
    int queue_sparse = group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    int queue_backlogged;
    watchdog_cycles = 120000;
    do queue_backlogged = group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    while (queue_backlogged == queue_sparse);
    start_block();

    note($sformatf("port %0d in DWRR, group %0d in SP, queue %0d at priority 0, queue %0d at priority 1", port,
                   group, queue_sparse, queue_backlogged));
    set_group(group, ARB_SP, port, 0, QUANTUM_MIN);
    set_queue_class(queue_sparse, 0, QUANTUM_MIN);
    set_queue_class(queue_backlogged, 1, QUANTUM_MIN);
    dense_run("sp_group_dense", port, queue_sparse, queue_backlogged);
  endtask
