  // ---------------------------------------------------------------------------
  // Activations in nearly every cycle

  localparam int SPREAD_FLOWS = 16;
  localparam int SPREAD_CYCLES = 12000;
  localparam int SPREAD_WARMUP = 1000;
  localparam int SPREAD_LATENCY_MAX = 50;
  localparam int SPREAD_LEN_MIN = 64;
  localparam int SPREAD_LEN_MAX = 256;
  localparam int RESET_SPREAD_TICKETS = 6000;

  // Every ticket is answered a fixed three cycles after its request and
  // completed at most 50 cycles later, and the block takes one enqueue and
  // makes one pick per cycle (Scheduling), so completions trail requests by at
  // most 53 cycles, and releases and sends trail completions by the pipeline
  // alone. Over the 11,000 cycles of the window these lags cost under 1%.
  localparam real SPREAD_RATE_MIN = 0.99;

  // Completion driver that names the next group in turn
  bit spread_on = 1'b0;
  int spread_group = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (spread_on) cpl_valid <= 1'b0;
    end else if (spread_on) begin
      if (cpl_valid && cpl_ready) completion_transfer(cpl_item);
      if (!cpl_valid || cpl_ready) begin
        item_t item;
        if (next_completion(item)) begin
          // Rename the queue and length, in the trace as well
          item.desc.queue = QUEUE_W'(spread_group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0));
          item.desc.len = LEN_W'($urandom_range(SPREAD_LEN_MAX, SPREAD_LEN_MIN));
          if (packet.exists(item.desc.ptr)) packet[item.desc.ptr].desc = item.desc;
          spread_group = (spread_group + 1) % GROUPS;
          cpl_item <= item;
          cpl_valid <= 1'b1;
          cpl_flow <= FLOW_W'(item.flow);
          cpl_ticket <= item.ticket;
          cpl_skip <= item.skip;
          cpl_desc <= item.desc;
        end else begin
          cpl_valid <= 1'b0;
          cpl_flow <= FLOW_W'($urandom);
          cpl_desc <= {$urandom, $urandom};
        end
      end
    end
  end

  // Check that every released descriptor left exactly once or was dropped
  task automatic check_delivery(input string where);
    longint unsent = 0;
    longint unreleased = 0;
    longint dropped = 0;
    foreach (packet[pointer]) begin
      if (packet[pointer].completed && !packet[pointer].skip && !packet[pointer].released) unreleased++;
      if (packet[pointer].released && !packet[pointer].sent) unsent++;
      if (packet[pointer].sent && !packet[pointer].released)
        fail($sformatf("pointer %0d sent but never released", pointer));
    end
    for (int reason = 0; reason < DROP_REASONS; reason++) dropped += longint'(buf_model.cnt.drops[reason]);
    if (unreleased != 0) fail($sformatf("%s: %0d completed descriptors never released", where, unreleased));
    if (unsent != dropped)
      fail($sformatf("%s: %0d released descriptors never sent, %0d dropped by the model", where, unsent, dropped));
    note($sformatf("%s: %0d descriptors, %0d released, %0d sent, %0d dropped", where, packet.size(), releases_seen,
                   sends_seen, dropped));
  endtask

  // ---------------------------------------------------------------------------
  // Sixteen flows at one request per cycle, completion k naming group g + k

  task automatic test_activate_spread();
    int latency = $urandom_range(SPREAD_LATENCY_MAX, 1);
    longint start_cycle;
    longint start_tickets;
    longint start_completions;
    longint start_releases;
    longint start_stalls;
    longint start_sends;
    real ticket_rate;
    real completion_rate;
    real release_rate;
    real send_rate;
    start_block();
    reg_write(REG_TIMEOUT, 32'h0);
    traffic_defaults();
    pick_flows(SPREAD_FLOWS);
    latency_max = latency - 1;
    spread_group = $urandom_range(GROUPS - 1, 0);
    cpl_manual = 1'b1;
    spread_on = 1'b1;
    note($sformatf("16 flows, completions 1 to %0d cycles after the response, first group %0d", latency,
                   spread_group));

    // Request a ticket in every cycle
    parser_on = 1'b1;
    wait_cycles(SPREAD_WARMUP);
    start_cycle = cycle;
    start_tickets = tickets_sent;
    start_completions = completions_sent;
    start_releases = releases_seen;
    start_stalls = enq_stall_cycles;
    start_sends = sends_seen;
    for (int step = 0; step < 4; step++) begin
      wait_cycles((SPREAD_CYCLES - SPREAD_WARMUP) / 4);
      note($sformatf("%0d tickets, %0d completions, %0d releases, %0d sent", tickets_sent, completions_sent,
                     releases_seen, sends_seen));
    end
    ticket_rate = real'(tickets_sent - start_tickets) / real'(cycle - start_cycle);
    completion_rate = real'(completions_sent - start_completions) / real'(cycle - start_cycle);
    release_rate = real'(releases_seen - start_releases) / real'(cycle - start_cycle);
    send_rate = real'(sends_seen - start_sends) / real'(cycle - start_cycle);
    measure("activate_spread_latency_max", real'(latency));
    measure("activate_spread_tickets_per_cycle", ticket_rate);
    measure("activate_spread_completions_per_cycle", completion_rate);
    measure("activate_spread_releases_per_cycle", release_rate);
    measure("activate_spread_enqueue_stall_cycles", real'(enq_stall_cycles - start_stalls));
    measure("activate_spread_sends_per_cycle", send_rate);
    if (completion_rate < SPREAD_RATE_MIN)
      fail($sformatf("%0.4f completions per cycle, expected at least %0.2f", completion_rate, SPREAD_RATE_MIN));
    if (release_rate < SPREAD_RATE_MIN)
      fail($sformatf("%0.4f releases per cycle, expected at least %0.2f", release_rate, SPREAD_RATE_MIN));
    if (send_rate < SPREAD_RATE_MIN)
      fail($sformatf("%0.4f sends per cycle, expected at least %0.2f", send_rate, SPREAD_RATE_MIN));

    drain("activate_spread");
    spread_on = 1'b0;
    cpl_manual = 1'b0;
    check_delivery("activate_spread");
    check_counters();
    check_pool();
  endtask

  // ---------------------------------------------------------------------------
  // Hard reset under random traffic, then random traffic to every queue

  task automatic test_reset_spread();
    int latency;
    start_block();
    random_traffic_knobs();
    pick_flows(32);
    parser_on = 1'b1;
    wait_cycles($urandom_range(3000, 300));

    // Reset with tickets, completions and sends in flight
    note($sformatf("hard reset under random traffic, %0d tickets, %0d sent", tickets_sent, sends_seen));
    parser_on = 1'b0;
    rst_n <= 1'b0;
    wait_cycles(4);
    reset_models();
    traffic_defaults();
    rst_n <= 1'b1;
    reset_end_cycle = cycle + 1;
    wait_cycles(1);
    wait_init();
    note($sformatf("initialization done after %0d cycles", first_ready_cycle - reset_end_cycle));

    // Full rate to random queues of all 4,096
    latency = $urandom_range(SPREAD_LATENCY_MAX, 1);
    note($sformatf("one request per cycle to random queues, completions within %0d cycles", latency));
    pick_flows(SPREAD_FLOWS);
    latency_max = latency - 1;
    run_tickets(RESET_SPREAD_TICKETS);

    // Random traffic with errors and backpressure to every queue
    note("random traffic to every queue");
    random_traffic_knobs();
    pick_flows(32);
    run_tickets(RESET_SPREAD_TICKETS / 2);
    drain("reset_spread");
    check_delivery("reset_spread");
    check_counters();
    check_pool();
  endtask
