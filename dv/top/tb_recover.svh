  // ---------------------------------------------------------------------------
  // Soft reset and flush as seen at the ports, from the specification

  localparam int SOFT_SHAPED_QUEUE = 40;
  localparam int SOFT_HEAVY_QUEUE = 80;
  localparam int SOFT_LIGHT_QUEUE = 81;
  localparam int SOFT_MOVED_QUEUE = 100;
  localparam int SOFT_MOVED_GROUP = 7;
  localparam int SOFT_QUARANTINED_QUEUE = 120;
  localparam int SOFT_HELD_PORT = 3;
  localparam int SOFT_LATE_FLOW = 2049;
  localparam int SOFT_QUIET_CYCLES = 64;
  localparam longint SOFT_SWEEP_LIMIT = 4100;
  localparam int SOFT_PIPELINE_SLACK = 16;

  // Cycles with a send, a sync request or a ready while the soft reset runs
  bit soft_port_watch = 1'b0;
  longint soft_send_cycles[$];
  longint soft_sync_cycles[$];
  longint soft_ready_cycles[$];

  always @(posedge clk) begin
    if (rst_n && soft_port_watch) begin
      if (deq_valid) soft_send_cycles.push_back(cycle);
      if (sync_valid) soft_sync_cycles.push_back(cycle);
      if (tkt_ready || cpl_ready) soft_ready_cycles.push_back(cycle);
    end
  end

  // Engines keep the completions of tickets issued before the soft reset and
  // send them later, when they are late
  function automatic void engines_go_late();
    for (int slot = 0; slot < WHEEL; slot++) begin
      foreach (wheel[slot][index]) wheel[slot][index].kind = ITEM_RAW;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      foreach (engine_fifo[engine][index]) engine_fifo[engine][index].kind = ITEM_RAW;
    end
  endfunction

  function automatic longint sends_of(input int queue);
    return queue_sends.exists(queue) ? queue_sends[queue] : 0;
  endfunction

  function automatic longint first_in(input longint cycles[$], input longint first, input longint last);
    foreach (cycles[index]) if (cycles[index] >= first && cycles[index] <= last) return cycles[index];
    return -1;
  endfunction

  function automatic int count_in(input longint cycles[$], input longint first, input longint last);
    int count = 0;
    foreach (cycles[index]) if (cycles[index] >= first && cycles[index] <= last) count++;
    return count;
  endfunction

  // Bytes of two queues in a window, for a DWRR share
  task automatic check_pair_share(input string name, input int heavy, input int light, input int heavy_quantum,
                                  input longint cycles);
    longint heavy_start = queue_bytes[heavy];
    longint light_start = queue_bytes[light];
    real total;
    real share;
    real expected = real'(heavy_quantum) / real'(heavy_quantum + QUANTUM_MIN);
    real tolerance;
    wait_cycles(int'(cycles));
    total = real'(queue_bytes[heavy] - heavy_start + queue_bytes[light] - light_start);
    if (total == 0.0) begin
      fail($sformatf("%s: queues %0d and %0d sent nothing", name, heavy, light));
      return;
    end
    share = real'(queue_bytes[heavy] - heavy_start) / total;
    tolerance = real'(heavy_quantum + SHARE_PICKS_IN_FLIGHT * LEN_MAX) / total;
    measure($sformatf("%s_share", name), share);
    measure($sformatf("%s_expected_share", name), expected);
    if (share < expected - tolerance || share > expected + tolerance)
      fail($sformatf("%s: queue %0d took %0.4f of the bytes, expected %0.4f within %0.4f", name, heavy, share, expected,
                     tolerance));
  endtask

  // ---------------------------------------------------------------------------
  // Soft reset alone in mid-traffic, with a ticket request, a completion, a
  // credit return and a register write and read in the first cycle after it

  task automatic test_soft_ports();
    logic [RATE_W-1:0] shaped_rate = rate_of_gbps(1.0);
    logic [1:0] resp;
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    logic [31:0] read_data;
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] word;
    int queues[$];
    int counts[$];
    int flows[$];
    int entry;
    int discarded;
    int late_before;
    longint applied;
    longint drain_end;
    int quiet = 0;
    longint ready_cycle = -1;
    longint ticket_taken = -1;
    longint completion_taken = -1;
    logic [CREDIT_W-1:0] returned;
    item_t late_item;
    bit late_from_engine;
    longint moved_before;
    longint released_before;
    watchdog_cycles = 400000;
    start_block();
    traffic_defaults();
    pick_flows(32);
    latency_max = 200;
    reg_write(REG_RESYNC_INTERVAL, 0);

    note("settings that a soft reset keeps");
    set_shape(LEVEL_QUEUE, SOFT_SHAPED_QUEUE, 1'b1, shaped_rate, LEN_MAX);
    set_queue_class(SOFT_HEAVY_QUEUE, 0, 3 * QUANTUM_MIN);
    move_queue(SOFT_MOVED_QUEUE, SOFT_MOVED_GROUP);

    note($sformatf("queue %0d quarantined by a double-bit error in a next pointer", SOFT_QUARANTINED_QUEUE));
    hold_ports();
    queues = '{SOFT_QUARANTINED_QUEUE};
    counts = '{20};
    fill_queues(queues, counts);
    map_entries();
    entry = entry_of(buf_model.fifo[SOFT_QUARANTINED_QUEUE][5].ptr);
    flip_link(0, entry, 2);
    open_ports(32);
    wait_cycles(3000);
    buf_model.quarantine(SOFT_QUARANTINED_QUEUE);
    table_expect(TBL_QUEUE_STAT, SOFT_QUARANTINED_QUEUE, buf_model.table_read(TBL_QUEUE_STAT, SOFT_QUARANTINED_QUEUE),
                 '1, "QUEUE_STAT of the quarantined queue");
    expect_ecc(0, 0, 0, 1);

    note("traffic with ports 8 to 15 held, so queues, the reorder buffer and a shaped queue hold descriptors");
    for (int port = 8; port < PORTS; port++) set_port_limit(port, 0);
    for (int index = 0; index < 3; index++) begin
      desc_script_queue.push_back(SOFT_SHAPED_QUEUE);
      desc_script_len.push_back(LEN_MAX);
    end
    for (int index = 0; index < 96; index++) begin
      int queue = $urandom_range(QUEUES - 1, 0);
      if (queue != SOFT_QUARANTINED_QUEUE) traffic_queues.push_back(queue);
    end
    parser_on = 1'b1;
    wait_cycles(3000);

    // Hold a port's consumed count at the egress, to be returned in the first cycle
    port_frozen[SOFT_HELD_PORT] = 1'b1;
    wait_cycles(1000);
    if (credit_outstanding(egress_received[SOFT_HELD_PORT], egress_consumed[SOFT_HELD_PORT]) == 0)
      fail($sformatf("port %0d holds nothing at the egress before the soft reset", SOFT_HELD_PORT));

    // Stop new tickets, so that no ticket response is in flight at the write
    parser_on = 1'b0;
    wait_cycles(8);
    measure("soft_queued_before", real'(buf_model.queued));
    measure("soft_rob_held_before", real'(pending_release));
    if (buf_model.queued == 0) fail("no descriptor is queued when the soft reset starts");

    note("soft reset");
    soft_send_cycles.delete();
    soft_sync_cycles.delete();
    soft_ready_cycles.delete();
    soft_port_watch = 1'b1;
    late_before = order_model.cnt.late;
    axil_write(REG_CTRL, 32'h1, 4'hF, resp);
    applied = ((aw_taken_at > w_taken_at) ? aw_taken_at : w_taken_at) + 1;
    if (resp !== RESP_OKAY) fail($sformatf("CTRL.SOFT_RESET write got response %0d", resp));

    // Let picks offered and descriptors released before the restart leave in
    // the drain step, which ends once nothing has moved for a while
    while (quiet < SOFT_QUIET_CYCLES && cycle - applied < SOFT_SWEEP_LIMIT) begin
      @(posedge clk);
      if (deq_valid || (enq_valid && enq_ready)) quiet = 0;
      else quiet++;
    end
    drain_end = cycle - quiet;

    // Stop the bench's own drivers and apply the soft reset to the models
    parser_manual = 1'b1;
    cpl_manual = 1'b1;
    egress_manual = 1'b1;
    crd_valid <= 1'b0;
    discarded = buf_model.soft_reset();
    order_model.soft_reset();
    pending_release = 0;
    engines_go_late();
    measure("soft_discarded_queued", real'(discarded));
    port_frozen[SOFT_HELD_PORT] = 1'b0;
    watch(LEVEL_QUEUE, SOFT_SHAPED_QUEUE, shaped_rate, LEN_MAX);

    // Registers and a table command while the sweep runs
    reg_expect(REG_CTRL, 32'h1, "CTRL.SOFT_RESET while the sweep runs");
    reg_expect(REG_STATUS, 32'h0, "STATUS while the sweep runs");
    reg_write(REG_TBL_ID, 32'(TBL_QUEUE_SHAPE));
    reg_write(REG_TBL_INDEX, 32'(2 * SOFT_SHAPED_QUEUE + 1));
    reg_write(REG_TBL_CMD, 32'h1);
    reg_read(REG_TBL_STATUS, status);
    if (!status[0]) fail("table command during the soft reset is not busy");

    // Present a ticket request and a late completion before the sweep ends
    tkt_valid <= 1'b1;
    tkt_flow <= FLOW_W'(SOFT_LATE_FLOW);
    late_from_engine = cpl_valid;
    if (cpl_valid) begin
      late_item = cpl_item;
      late_item.kind = ITEM_RAW;
    end else begin
      late_item.kind = ITEM_RAW;
      late_item.flow = SOFT_LATE_FLOW;
      late_item.ticket = order_model.get(SOFT_LATE_FLOW).next_ticket - 1'b1;
      late_item.skip = 1'b0;
      late_item.desc = '{queue: 12'd10, len: 14'd100, flags: 6'd0, ptr: 32'hFFFF_FFF1};
      late_item.engine = 0;
      late_item.ahead = 0;
      cpl_flow <= FLOW_W'(late_item.flow);
      cpl_ticket <= late_item.ticket;
      cpl_skip <= late_item.skip;
      cpl_desc <= late_item.desc;
      cpl_valid <= 1'b1;
    end

    // Find the first cycle with the readies up and present the rest in it
    do begin
      @(negedge clk);
      if (cycle - applied > SWEEP_LIMIT + 100) begin
        fail("the soft reset does not end");
        break;
      end
    end while (!tkt_ready && !cpl_ready);
    ready_cycle = cycle;
    returned = egress_consumed[SOFT_HELD_PORT];

    // Freeze the port again until its PORT entry has been read, because the
    // egress would otherwise consume and return what it still holds, and the
    // read would show that later return instead of this one
    port_frozen[SOFT_HELD_PORT] = 1'b1;
    crd_valid <= 1'b1;
    crd_port <= PORT_W'(SOFT_HELD_PORT);
    crd_count <= returned;
    present_access(REG_WATCHDOG_INTERVAL, 32'h0002_0000, REG_STATUS);
    fork
      begin
        while (ticket_taken < 0 || completion_taken < 0) begin
          @(posedge clk);
          if (ticket_taken < 0 && tkt_valid && tkt_ready) begin
            ticket_taken = cycle;
            ticket_transfer(SOFT_LATE_FLOW);
            tkt_valid <= 1'b0;
          end
          if (completion_taken < 0 && cpl_valid && cpl_ready) begin
            completion_taken = cycle;
            completion_transfer(late_item);
            cpl_valid <= 1'b0;
          end
          if (cycle - ready_cycle > 200) begin
            fail("the ticket request or the completion was not taken after the soft reset");
            break;
          end
        end
      end
      begin
        @(posedge clk);
        egress_returned[SOFT_HELD_PORT] = returned;
        crd_valid <= 1'b0;
      end
      finish_access(write_resp, read_data, read_resp);
    join
    soft_port_watch = 1'b0;
    parser_manual = 1'b0;
    egress_manual = 1'b0;

    note($sformatf("soft reset ran from cycle %0d to %0d", applied, ready_cycle));
    measure("soft_reset_cycles", real'(ready_cycle - applied));
    measure("soft_drain_cycles", real'(drain_end - applied));
    measure("soft_sends_in_drain", real'(count_in(soft_send_cycles, applied + 1, drain_end)));
    if (ready_cycle - drain_end > SOFT_QUIET_CYCLES + SOFT_SWEEP_LIMIT)
      fail($sformatf("the sweep of the soft reset took %0d cycles after the drain", ready_cycle - drain_end));
    if (count_in(soft_send_cycles, drain_end + 1, ready_cycle) != 0)
      fail($sformatf("%0d descriptors sent from the restart to the end of the sweep",
                     count_in(soft_send_cycles, drain_end + 1, ready_cycle)));
    if (count_in(soft_sync_cycles, applied + 1, ready_cycle) != 0) fail("sync request while the soft reset ran");
    if (count_in(soft_ready_cycles, applied + 1, ready_cycle - 1) != 0)
      fail($sformatf("ticket or completion ready in %0d cycles while the soft reset ran, the first %0d %s",
                     count_in(soft_ready_cycles, applied + 1, ready_cycle - 1),
                     first_in(soft_ready_cycles, applied + 1, ready_cycle - 1) - applied,
                     "cycles after the write was applied"));
    if (ticket_taken != ready_cycle)
      fail($sformatf("ticket request taken %0d cycles after the soft reset ended", ticket_taken - ready_cycle));
    if (completion_taken != ready_cycle)
      fail($sformatf("completion taken %0d cycles after the soft reset ended", completion_taken - ready_cycle));
    if (aw_taken_at != ready_cycle || w_taken_at != ready_cycle || ar_taken_at != ready_cycle)
      fail($sformatf("register accesses taken %0d, %0d and %0d cycles after the soft reset ended",
                     aw_taken_at - ready_cycle, w_taken_at - ready_cycle, ar_taken_at - ready_cycle));
    if (write_resp !== RESP_OKAY) fail("WATCHDOG_INTERVAL write in the first cycle after the soft reset not OKAY");
    if (read_resp !== RESP_OKAY || read_data !== 32'h1)
      fail($sformatf("STATUS reads %h in the first cycle after the soft reset", read_data));
    if (order_model.cnt.late != late_before + 1)
      fail($sformatf("the model counts %0d late completions at the first cycle, expected %0d", order_model.cnt.late,
                     late_before + 1));

    // The table command ends after the sweep with the setting kept
    table_wait(status);
    if (status[1]) fail("table command issued during the soft reset ended with ERROR");
    reg_read(REG_TBL_DATA0, low);
    reg_read(REG_TBL_DATA1, high);
    word = {high, low};
    if (word !== pack_shape(shaped_rate, BURST_W'(LEN_MAX)))
      fail($sformatf("QUEUE_SHAPE of queue %0d reads %h after the soft reset", SOFT_SHAPED_QUEUE, word));

    note("state after the soft reset");

    // A descriptor inside the pipeline between the release and the admission
    // at the write may be counted as released and then discarded, or taken
    // and then discarded before it is admitted. Check those two counters to
    // that slack and count on from them, while the engines still hold back.
    wait_cycles(20);
    reg_read(REG_CNT_RELEASED, low);
    reg_read(REG_CNT_ACCEPTED, high);
    measure("soft_released_beyond_model", real'(int'(low) - int'(order_model.cnt.released)));
    measure("soft_accepted_beyond_model", real'(int'(high) - int'(buf_model.cnt.accepted)));
    if (int'(low) < int'(order_model.cnt.released) || int'(low) > int'(order_model.cnt.released) + SOFT_PIPELINE_SLACK)
      fail($sformatf("CNT_RELEASED reads %0d after the soft reset, %0d released before it", low,
                     order_model.cnt.released));
    if (int'(high) > int'(buf_model.cnt.accepted) || int'(high) < int'(buf_model.cnt.accepted) - SOFT_PIPELINE_SLACK)
      fail($sformatf("CNT_ACCEPTED reads %0d after the soft reset, %0d taken before it", high,
                     buf_model.cnt.accepted));
    order_model.cnt.released = low;
    buf_model.cnt.accepted = high;
    cpl_manual = 1'b0;
    reg_expect(REG_CTRL, 32'h0, "CTRL.SOFT_RESET after the sweep");
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_INIT_DONE]) fail("IRQ_STATUS.INIT_DONE not set after the soft reset");
    reg_expect(REG_WATCHDOG_INTERVAL, 32'h0002_0000, "WATCHDOG_INTERVAL written in the first cycle");
    reg_write(REG_WATCHDOG_INTERVAL, 32'h0001_0000);
    reg_expect(REG_FREE_COUNT, DESCRIPTORS, "FREE_COUNT after the soft reset");
    reg_expect(REG_AUDIT_STATUS, 32'h0, "AUDIT_STATUS after the soft reset");
    table_expect(TBL_QUEUE_STAT, SOFT_QUARANTINED_QUEUE, 64'h0, '1, "QUEUE_STAT of the released queue");
    table_expect(TBL_QUEUE_SCHED, SOFT_HEAVY_QUEUE, pack_queue_sched(3'd0, QUANTUM_W'(3 * QUANTUM_MIN)), '1,
                 "QUEUE_SCHED kept");
    table_expect(TBL_QUEUE, SOFT_MOVED_QUEUE, buf_model.table_read(TBL_QUEUE, SOFT_MOVED_QUEUE), '1, "QUEUE kept");
    flows = parser_flows;
    flows.push_back(SOFT_LATE_FLOW);
    foreach (flows[index]) begin
      if (index < 4 || flows[index] == SOFT_LATE_FLOW)
        table_expect(TBL_FLOW, flows[index], order_model.flow_word(flows[index]), 64'h0000_0FFF_0FFF_0000,
                     $sformatf("next ticket and now serving of flow %0d", flows[index]));
    end
    table_read(TBL_PORT, SOFT_HELD_PORT, word);
    if (word[31:16] !== egress_received[SOFT_HELD_PORT] || word[47:32] !== returned)
      fail($sformatf("PORT %0d reads sent %0d consumed %0d, expected %0d and %0d", SOFT_HELD_PORT, word[31:16],
                     word[47:32], egress_received[SOFT_HELD_PORT], returned));
    port_frozen[SOFT_HELD_PORT] = 1'b0;

    note("traffic after the soft reset, with the old completions arriving late");
    for (int port = 0; port < PORTS; port++) set_port_limit(port, 32);
    traffic_queues.delete();
    feed_start();
    consume_percent = 25;
    feed(SOFT_HEAVY_QUEUE, LEN_MAX, LEN_MAX, 48);
    feed(SOFT_LIGHT_QUEUE, LEN_MAX, LEN_MAX, 48);
    feed(SOFT_MOVED_QUEUE, LEN_MIN, LEN_MAX, 4);
    feed(SOFT_QUARANTINED_QUEUE, LEN_MIN, LEN_MAX, 4);
    send_log_queue[SOFT_SHAPED_QUEUE] = 1'b1;
    send_times.delete(SOFT_SHAPED_QUEUE);
    moved_before = sends_of(SOFT_MOVED_QUEUE);
    released_before = sends_of(SOFT_QUARANTINED_QUEUE);
    for (int index = 0; index < 3; index++) begin
      desc_script_queue.push_back(SOFT_SHAPED_QUEUE);
      desc_script_len.push_back(LEN_MAX);
      parser_script.push_back(SOFT_LATE_FLOW);
    end
    wait_cycles(2000);
    check_pair_share("soft_dwrr_kept", SOFT_HEAVY_QUEUE, SOFT_LIGHT_QUEUE, 3 * QUANTUM_MIN, 20000);
    if (sends_of(SOFT_MOVED_QUEUE) == moved_before) fail("the moved queue sent nothing after the soft reset");
    if (sends_of(SOFT_QUARANTINED_QUEUE) == released_before)
      fail("the released queue sent nothing after the soft reset");

    // The buckets restart full, so the burst watch that was restarted with the
    // datapath holds the three frames to burst, allowance and rate, and all
    // three leave within four frame times
    `WAIT_FOR(send_times.exists(SOFT_SHAPED_QUEUE) && send_times[SOFT_SHAPED_QUEUE].size() >= 3,
              4 * longint'(real'(LEN_MAX) / rate_bytes(shaped_rate)) + 2000, "three frames of the shaped queue")
    if (send_times[SOFT_SHAPED_QUEUE].size() >= 3)
      measure("soft_shaped_third_frame_after_ready", real'(send_times[SOFT_SHAPED_QUEUE][2] - ready_cycle));
    report_watches();
    watches.delete();
    send_log_queue.delete();
    feed_stop();
    drain("after the soft reset");
    measure("soft_late_completions", real'(order_model.cnt.late - late_before));
    if (order_model.cnt.late == late_before) fail("no completion was rejected as late after the soft reset");
    check_counters();
    cover_point("soft_first_access");
    check_pool();
  endtask

  // ---------------------------------------------------------------------------
  // A flush as the scheduler sees it: the flushed queue shares its group and
  // the only open port with a busy queue, so every pick of the flushed queue
  // that comes back empty costs the busy queue a cycle

  task automatic test_flush_sched();
    int victim = 48;
    int busy = 49;
    int port = 3;
    int queues[$];
    int counts[$];
    longint started;
    longint ended;
    longint busy_start;
    longint port_start;
    longint victim_start;
    logic [31:0] count;
    real busy_rate;
    start_block();
    traffic_defaults();
    pick_flows(64);
    latency_max = 40;
    hold_ports();
    queues = '{victim, busy};
    counts = '{2000, 3000};
    fill_queues(queues, counts);

    note($sformatf("queues %0d and %0d share group 3 and port 3, the only open port", victim, busy));
    set_port_limit(port, 32);
    wait_cycles(300);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FLUSH_DONE));
    busy_start = sends_of(busy);
    victim_start = sends_of(victim);
    port_start = port_sends[port];
    flush_start(victim, started);
    model_flush_queue(victim);
    flush_wait(2000 + FLUSH_SLACK + 100, ended);
    busy_rate = real'(sends_of(busy) - busy_start) / real'(ended - started);
    reg_read(REG_FLUSH_COUNT, count);
    measure("flush_sched_length", real'(count));
    measure("flush_sched_cycles_beyond_length", real'(ended - started) - real'(count));
    measure("flush_sched_busy_dequeues_per_cycle", busy_rate);
    measure("flush_sched_victim_sends_after_start", real'(sends_of(victim) - victim_start));
    measure("flush_sched_port_idle_cycles", real'(ended - started) - real'(port_sends[port] - port_start));
    if (ended - started > longint'(count) + FLUSH_SLACK)
      fail($sformatf("flush of %0d descriptors took %0d cycles", count, ended - started));
    if (busy_rate < 0.98)
      fail($sformatf("the queue beside the flushed one dequeued %0.3f per cycle during the flush", busy_rate));
    reg_write(REG_IRQ_ENABLE, 32'h0);
    flush_settle(victim);
    open_ports(32);
    drain("flush beside a busy queue");
    check_counters();
    check_pool();
  endtask

  // ---------------------------------------------------------------------------
  // A flush of a queue parked by its shaper: its descriptors are flushed, and
  // it stays parked until its due time

  task automatic test_flush_parked();
    int victim = 200;
    logic [RATE_W-1:0] rate = rate_of_gbps(1.0);
    int queues[$];
    int counts[$];
    longint started;
    longint ended;
    longint due;
    longint next;
    longint limit;
    logic [31:0] count;
    watchdog_cycles = 200000;
    start_block();
    traffic_defaults();
    pick_flows(16);
    latency_max = 40;
    hold_ports();
    set_shape(LEVEL_QUEUE, victim, 1'b1, rate, LEN_MAX);
    send_log_queue[victim] = 1'b1;
    queues = '{victim};
    counts = '{40};
    for (int index = 0; index < 40; index++) desc_script_len.push_back(LEN_MAX);
    fill_queues(queues, counts);
    open_ports(32);

    // Burst and allowance let two frames out, then the queue is parked for one frame time
    `WAIT_FOR(send_times.exists(victim) && send_times[victim].size() >= 2, 2000, "two frames of the shaped queue")
    due = shape_due(send_times[victim][0], shape_bytes(LEN_MAX) - 2 * SHAPE_FRAME, longint'(rate));
    wait_cycles(2000);
    if (send_times[victim].size() != 2)
      fail($sformatf("shaped queue %0d sent %0d frames before its due time", victim, send_times[victim].size()));

    note($sformatf("flush of parked queue %0d, due at cycle %0d", victim, due));
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FLUSH_DONE));
    flush_start(victim, started);
    model_flush_queue(victim);
    flush_wait(40 + FLUSH_SLACK + 100, ended);
    reg_read(REG_FLUSH_COUNT, count);
    measure("flush_parked_cycles_beyond_length", real'(ended - started) - real'(count));
    if (ended - started > longint'(count) + FLUSH_SLACK)
      fail($sformatf("flush of %0d parked descriptors took %0d cycles", count, ended - started));
    reg_write(REG_IRQ_ENABLE, 32'h0);
    flush_settle(victim);

    // New arrivals wait for the due time
    note("three new frames after the flush");
    for (int index = 0; index < 3; index++) begin
      desc_script_queue.push_back(victim);
      desc_script_len.push_back(LEN_MAX);
    end
    run_tickets(3);
    wait_completions_done();
    limit = due + RETURN_LATE - cycle + 1000;
    `WAIT_FOR(send_after(victim, ended, 0) >= 0, limit, "the first frame after the flush")
    next = send_after(victim, ended, 0);
    measure("flush_parked_first_send_after_due", real'(next - due));
    if (next >= 0 && next < due - RETURN_EARLY)
      fail($sformatf("parked queue %0d sent at cycle %0d after its flush, before its due time %0d", victim, next, due));
    if (next > due + RETURN_LATE)
      fail($sformatf("parked queue %0d sent at cycle %0d after its flush, later than its due time %0d allows", victim,
                     next, due));
    send_log_queue.delete();
    drain("flush of a parked queue");
    check_counters();
    cover_point("flush_of_parked");
    check_pool();
  endtask
