  // ---------------------------------------------------------------------------
  // Memory errors, quarantine, audit, watchdog and flush

  localparam logic [31:0] FLUSH_START = 32'h8000_0000;
  localparam int DESC_CODE_W = DESC_W + stm_secded_pkg::check_bits(DESC_W);
  localparam int LINK_CODE_W = DESC_IDX_W + stm_secded_pkg::check_bits(DESC_IDX_W);
  localparam int FLUSH_SLACK = 64;
  localparam int FLUSH_PICK_FLIGHT = 24;

  // Descriptors of the dequeue stream per queue, and flags seen by the watchdog
  longint queue_sends[int];
  longint stuck_seen_at[int];
  int stuck_seen_count[int];
  longint first_release_at[int];

  always @(posedge clk) begin
    if (rst_n && enq_valid && enq_ready && !first_release_at.exists(int'(enq_desc.queue)))
      first_release_at[int'(enq_desc.queue)] = cycle;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_sends.delete();
    end else if (deq_valid) begin
      automatic int queue = int'(deq_desc[DESC_W-1-:QUEUE_W]);
      if (queue_sends.exists(queue)) queue_sends[queue]++;
      else queue_sends[queue] = 1;
    end
  end

  // The flag event is read inside the block only to time it; what was flagged
  // is checked through STUCK_LOG
  always @(posedge clk) begin
    if (rst_n && probe_stuck_valid) begin
      automatic int queue = int'(probe_stuck_queue);
      stuck_seen_at[queue] = cycle;
      if (stuck_seen_count.exists(queue)) stuck_seen_count[queue]++;
      else stuck_seen_count[queue] = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Injection into the RAM models, by hierarchical reference

`ifndef STM_RAM_MACROS
  int unsigned entry_of_pointer[int unsigned];

  // Rebuild the map from buffer pointer to descriptor entry
  task automatic map_entries();
    int position[PTR_W];
    for (int index = 0; index < PTR_W; index++) position[index] = stm_secded_pkg::data_position(index);
    entry_of_pointer.delete();
    for (int entry = 0; entry < DESCRIPTORS; entry++) begin
      logic [DESC_CODE_W-1:0] code = dut.u_bufmgr.u_store.u_desc.peek(entry);
      int unsigned pointer = 0;
      for (int index = 0; index < PTR_W; index++) pointer[index] = code[position[index]];
      entry_of_pointer[pointer] = entry;
    end
  endtask

  function automatic int entry_of(input int unsigned pointer);
    if (!entry_of_pointer.exists(pointer)) begin
      fail($sformatf("pointer %0d is in no descriptor entry", pointer));
      return 0;
    end
    return int'(entry_of_pointer[pointer]);
  endfunction

  // Flip one or two distinct bits of a stored word
  function automatic void flip_desc(input int entry, input int bits);
    int first = $urandom_range(DESC_CODE_W - 1, 0);
    dut.u_bufmgr.u_store.u_desc.flip_bit(entry, first);
    if (bits == 2) dut.u_bufmgr.u_store.u_desc.flip_bit(entry, (first + $urandom_range(DESC_CODE_W - 1, 1)) % DESC_CODE_W);
  endfunction

  function automatic void flip_link(input int copy, input int entry, input int bits);
    int first = $urandom_range(LINK_CODE_W - 1, 0);
    int second = (first + $urandom_range(LINK_CODE_W - 1, 1)) % LINK_CODE_W;
    if (copy == 0) begin
      dut.u_bufmgr.u_store.u_link0.flip_bit(entry, first);
      if (bits == 2) dut.u_bufmgr.u_store.u_link0.flip_bit(entry, second);
    end else begin
      dut.u_bufmgr.u_store.u_link1.flip_bit(entry, first);
      if (bits == 2) dut.u_bufmgr.u_store.u_link1.flip_bit(entry, second);
    end
  endfunction
  `define ERRMON_INJECT 1
`else
  task automatic map_entries();
    fail("errors are injected into the plain RAM model, which this bench does not build");
  endtask

  function automatic int entry_of(input int unsigned pointer);
    return 0;
  endfunction

  function automatic void flip_desc(input int entry, input int bits);
  endfunction

  function automatic void flip_link(input int copy, input int entry, input int bits);
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Helpers

  // Fill the listed queues, each with its count, while every port is held
  task automatic fill_queues(input int queues[$], input int counts[$]);
    int total = 0;
    int left[$] = counts;
    bit more = 1'b1;
    while (more) begin
      more = 1'b0;
      foreach (queues[index]) begin
        if (left[index] > 0) begin
          desc_script_queue.push_back(queues[index]);
          left[index]--;
          total++;
          more = 1'b1;
        end
      end
    end
    run_tickets(total);
    wait_completions_done();

    // Let the last admissions reach the descriptor memory
    wait_cycles(32);
  endtask

  task automatic read_log(input logic [15:0] address, output int entries[$]);
    logic [31:0] data;
    entries.delete();
    forever begin
      reg_read(address, data);
      if (!data[31]) break;
      entries.push_back(int'(data[QUEUE_W-1:0]));
      if (entries.size() > 16) begin
        fail($sformatf("log 0x%04h holds more than 16 entries", address));
        break;
      end
    end
  endtask

  task automatic check_irq_bit(input int bit_index, input bit set, input string what);
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    if (status[bit_index] !== set) fail($sformatf("IRQ_STATUS.%s is %0d, expected %0d", what, status[bit_index], set));
  endtask

  // Per-memory counts where the scrubber may also find a word: a corrected
  // word that a dequeue read is still wrong in its free entry until the
  // scrubber writes it back, and an uncorrectable one may be found by both
  task automatic expect_ecc_found(input int desc_single, input int desc_double, input int link_single,
                                  input int link_double);
    logic [31:0] seen_single;
    logic [31:0] seen_double;
    logic [31:0] seen_link;
    logic [31:0] fixed;
    longint used = (tickets_sent < DESCRIPTORS) ? tickets_sent : DESCRIPTORS;

    // Let the scrubbers finish two passes over every entry handed out, reading
    // in every other cycle and both link copies, so that no stale word is left
    note("waiting for two scrub passes");
    wait_cycles(int'(6 * used) + 100);
    reg_read(REG_CNT_SCRUB_FIXED, fixed);
    reg_read(REG_CNT_ECC_DESC_SINGLE, seen_single);
    reg_read(REG_CNT_ECC_DESC_DOUBLE, seen_double);
    reg_read(REG_CNT_ECC_LINK_SINGLE, seen_link);
    measure("scrub_fixed", real'(fixed));
    if (seen_single < desc_single || seen_link < link_single ||
        longint'(seen_single) + longint'(seen_link) > longint'(desc_single) + longint'(link_single) + longint'(fixed))
      fail($sformatf("CNT_ECC_DESC_SINGLE %0d and CNT_ECC_LINK_SINGLE %0d with %0d write-backs, expected at least %0d and %0d and at most one more count per write-back",
                     seen_single, seen_link, fixed, desc_single, link_single));
    if (seen_double != desc_double)
      fail($sformatf("CNT_ECC_DESC_DOUBLE %0d, expected %0d", seen_double, desc_double));
    expect_ecc(int'(seen_single), int'(seen_double), int'(seen_link), link_double);
  endtask

  task automatic expect_ecc(input int desc_single, input int desc_double, input int link_single,
                            input int link_double);
    reg_expect(REG_CNT_ECC_DESC_SINGLE, desc_single, "CNT_ECC_DESC_SINGLE");
    reg_expect(REG_CNT_ECC_DESC_DOUBLE, desc_double, "CNT_ECC_DESC_DOUBLE");
    reg_expect(REG_CNT_ECC_LINK_SINGLE, link_single, "CNT_ECC_LINK_SINGLE");
    reg_expect(REG_CNT_ECC_LINK_DOUBLE, link_double, "CNT_ECC_LINK_DOUBLE");
    reg_expect(REG_CNT_ECC_ROB_SINGLE, 0, "CNT_ECC_ROB_SINGLE");
    reg_expect(REG_CNT_ECC_ROB_DOUBLE, 0, "CNT_ECC_ROB_DOUBLE");
    expect_ecc_single = desc_single + link_single;
    expect_ecc_double = desc_double + link_double;
  endtask

  // Start a flush and return the cycle of its write response
  task automatic flush_start(input int queue, output longint started);
    logic [1:0] resp;
    axil_write(REG_FLUSH, FLUSH_START | 32'(queue), 4'hF, resp);
    started = cycle;
    if (resp !== RESP_OKAY) fail($sformatf("flush of queue %0d refused", queue));
  endtask

  // Wait for a flush to end, by the interrupt, and return the cycle
  task automatic flush_wait(input int limit, output longint ended);
    `WAIT_FOR(irq, limit, "FLUSH_DONE")
    ended = cycle;
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_FLUSH_DONE));
  endtask

  // Apply a finished flush to the model and check its counts
  task automatic flush_settle(input int queue);
    int freed;
    logic [31:0] status;
    model_flush_queue(-1);
    freed = buf_model.flush(queue);
    reg_read(REG_FLUSH, status);
    if (status[31]) fail("FLUSH still busy after FLUSH_DONE");
    if (int'(status[QUEUE_W-1:0]) != queue) fail($sformatf("FLUSH reads queue %0d, expected %0d", status[11:0], queue));
    reg_expect(REG_FLUSH_COUNT, freed, "FLUSH_COUNT");
    reg_expect(REG_CNT_FLUSHED, buf_model.flushed, "CNT_FLUSHED");
  endtask

  function automatic void model_flush_queue(input int queue);
    buf_model.flush_queue = queue;
  endfunction

  // Descriptors of the dequeue stream outside one queue
  function automatic longint sends_outside(input int queue);
    return sends_seen - (queue_sends.exists(queue) ? queue_sends[queue] : 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  // Target (d), part one: single-bit errors in every descriptor and link word
  // that is read, at full rate
  task automatic test_ecc_single();
    int queues[$];
    int counts[$];
    int flipped_desc = 0;
    int flipped_link = 0;
    longint start_cycle;
    longint start_sends;
    logic [31:0] start_fixed;
    logic [31:0] end_fixed;
    logic [31:0] address;
    real rate;
    start_block();
    traffic_defaults();
    pick_flows(256);
    latency_fixed = 30;
    engine_by_flow = 1'b1;
    hold_ports();
    for (int queue = 0; queue < QUEUES; queue += 4) begin
      queues.push_back(queue);
      counts.push_back(8);
    end
    note("filling 1,024 queues with 8 descriptors each");
    fill_queues(queues, counts);

    note("flipping one bit of every queued descriptor and of every link that a dequeue reads");
    map_entries();
    foreach (queues[index]) begin
      int queue = queues[index];
      foreach (buf_model.fifo[queue][position]) begin
        int entry = entry_of(buf_model.fifo[queue][position].ptr);
        flip_desc(entry, 1);
        flipped_desc++;
        if (position + 4 < buf_model.length[queue]) begin
          flip_link(0, entry, 1);
          flipped_link++;
        end
      end
    end

    traffic_queues = queues;
    open_ports(32);
    parser_on = 1'b1;
    wait_cycles(300);
    reg_read(REG_CNT_ECC_DESC_SINGLE, start_fixed);
    start_cycle = cycle;
    start_sends = sends_seen;
    wait_cycles(3000);
    rate = real'(sends_seen - start_sends) / real'(cycle - start_cycle);
    reg_read(REG_CNT_ECC_DESC_SINGLE, end_fixed);
    parser_on = 1'b0;
    measure("ecc_single_dequeues_per_cycle", rate);
    measure("ecc_single_corrections_per_cycle", real'(end_fixed - start_fixed) / real'(cycle - start_cycle));
    if (end_fixed - start_fixed < 2000) fail($sformatf("only %0d corrections while measuring", end_fixed - start_fixed));
    if (rate < FULL_RATE_MIN)
      fail($sformatf("dequeue rate %0.4f per cycle with a corrected error in every read", rate));

    drain("single-bit errors");
    expect_ecc_found(flipped_desc, 0, flipped_link, 0);
    check_counters();
    check_pool();
    reg_read(REG_ECC_ADDR_DESC, address);
    if (address[31:30] !== 2'b01) fail($sformatf("ECC_ADDR_DESC reads %h, expected a valid single-bit error", address));
    reg_read(REG_ECC_ADDR_LINK0, address);
    if (address[31:30] !== 2'b01) fail($sformatf("ECC_ADDR_LINK0 reads %h, expected a valid single-bit error", address));
    reg_expect(REG_ECC_ADDR_LINK1, 32'h0, "ECC_ADDR_LINK1");
    check_irq_bit(IRQ_ECC_SINGLE, 1'b1, "ECC_SINGLE");
    check_irq_bit(IRQ_ECC_DOUBLE, 1'b0, "ECC_DOUBLE");
  endtask

  // Double-bit errors in descriptor words drop those descriptors
  task automatic test_ecc_desc_double();
    int queues[$];
    int counts[$];
    int entries[int];
    int dropped = 0;
    logic [31:0] address;
    start_block();
    traffic_defaults();
    pick_flows(64);
    latency_max = 60;
    hold_ports();

    // Put every queue on port 3, so that more drops than its 32 credits would
    // stop the port if a drop kept its credit
    while (queues.size() < 64) begin
      int queue = $urandom_range(QUEUES - 1, 0);
      if (int'(group_port[buf_model.group_of[queue]]) == 3 && !listed(queue, queues)) begin
        queues.push_back(queue);
        counts.push_back(6);
      end
    end
    fill_queues(queues, counts);
    map_entries();
    while (dropped < 40) begin
      int queue = queues[$urandom_range(queues.size() - 1, 0)];
      int position = $urandom_range(buf_model.length[queue] - 1, 0);
      int unsigned pointer = buf_model.fifo[queue][position].ptr;
      int entry = entry_of(pointer);
      if (!entries.exists(entry)) begin
        entries[entry] = 1;
        flip_desc(entry, 2);
        if (!buf_model.ecc_drop(queue, pointer)) fail($sformatf("pointer %0d not in the model", pointer));
        dropped++;
      end
    end
    note($sformatf("%0d descriptor words hold double-bit errors", dropped));
    open_ports(32);
    traffic_queues = queues;
    run_tickets(400);
    drain("double-bit descriptor errors");
    expect_ecc_found(0, dropped, 0, 0);
    check_counters();
    check_pool();
    reg_read(REG_ECC_ADDR_DESC, address);
    if (address[31:30] !== 2'b11 || !entries.exists(int'(address[15:0])))
      fail($sformatf("ECC_ADDR_DESC reads %h, expected a double-bit error at a corrupted entry", address));
    check_irq_bit(IRQ_ECC_DOUBLE, 1'b1, "ECC_DOUBLE");
    check_irq_bit(IRQ_QUARANTINE, 1'b0, "QUARANTINE");
  endtask

  // A double-bit error in a next pointer quarantines the queue
  task automatic test_ecc_link_double();
    int queues[$];
    int counts[$];
    int victim = 100;
    int position = 5;
    int sent;
    int entry;
    int logged[$];
    logic [1:0] resp;
    logic [31:0] address;
    logic [63:0] stat;
    start_block();
    traffic_defaults();
    pick_flows(64);
    latency_max = 60;
    hold_ports();
    queues.push_back(victim);
    counts.push_back(20);
    for (int index = 0; index < 32; index++) begin
      queues.push_back($urandom_range(QUEUES - 1, victim + 1));
      counts.push_back(5);
    end
    fill_queues(queues, counts);
    map_entries();
    entry = entry_of(buf_model.fifo[victim][position].ptr);
    flip_link(0, entry, 2);
    note($sformatf("next pointer of element %0d of queue %0d (entry %0d) holds a double-bit error", position, victim,
                   entry));
    open_ports(32);
    wait_cycles(3000);

    // The element and up to three of other lanes leave before the queue stops
    sent = 20 - buf_model.length[victim];
    measure("quarantine_sent_after_error", real'(sent - position - 1));
    if (sent < position + 1 || sent > position + 4)
      fail($sformatf("queue %0d sent %0d descriptors, expected %0d to %0d", victim, sent, position + 1,
                     position + 4));
    buf_model.quarantine(victim);
    read_log(REG_QUARANTINE_LOG, logged);
    if (logged.size() != 1 || logged[0] != victim)
      fail($sformatf("QUARANTINE_LOG holds %p, expected queue %0d", logged, victim));
    check_irq_bit(IRQ_QUARANTINE, 1'b1, "QUARANTINE");
    reg_read(REG_ECC_ADDR_LINK0, address);
    if (address !== (32'hC000_0000 | 32'(entry))) fail($sformatf("ECC_ADDR_LINK0 reads %h", address));
    table_read(TBL_QUEUE_STAT, victim, stat);
    if (stat !== buf_model.table_read(TBL_QUEUE_STAT, victim))
      fail($sformatf("QUEUE_STAT of the quarantined queue reads %h, expected %h", stat,
                     buf_model.table_read(TBL_QUEUE_STAT, victim)));

    // A flush of the quarantined queue is refused, arrivals are dropped
    axil_write(REG_FLUSH, FLUSH_START | 32'(victim), 4'hF, resp);
    if (resp !== RESP_SLVERR) fail("flush of a quarantined queue not refused");
    reg_expect(REG_FLUSH, 32'h0, "FLUSH after a refused start");
    for (int index = 0; index < 10; index++) desc_script_queue.push_back(victim);
    traffic_queues = queues[1:$];
    run_tickets(300);
    drain("quarantine");
    expect_ecc(0, 0, 0, 1);
    check_counters();
    check_pool();
    if (buf_model.cnt.drops[DROP_QUARANTINE] != 10)
      fail($sformatf("model counts %0d quarantine drops, expected 10", buf_model.cnt.drops[DROP_QUARANTINE]));
  endtask

  // Target (d), part two: a flush of a long queue under full traffic
  task automatic test_flush_rate();
    int order[$];
    int victim;
    longint started;
    longint counted;
    longint ended;
    longint start_other;
    longint end_other;
    int freed;
    logic [31:0] count;
    real rate;
    start_block();
    traffic_defaults();
    pick_flows(256);
    latency_fixed = 30;
    engine_by_flow = 1'b1;
    hold_ports();
    victim = $urandom_range(QUEUES - 1, 0);
    for (int queue = 0; queue < QUEUES; queue++) if (queue != victim) order.push_back(queue);
    order.shuffle();
    for (int index = 0; index < 2000; index++) desc_script_queue.push_back(victim);
    foreach (order[index]) repeat (3) desc_script_queue.push_back(order[index]);
    note($sformatf("filling queue %0d with 2,000 descriptors and every other queue with 3", victim));
    run_tickets(2000 + 3 * order.size());
    wait_completions_done();
    traffic_queues = order;
    open_ports(32);
    parser_on = 1'b1;
    wait_cycles(500);

    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FLUSH_DONE));
    flush_start(victim, started);
    model_flush_queue(victim);

    // Count from the time the flushed queue's last picks are out, because each of them may
    // still cost its port a pick, and stop at the interrupt rather than after the bus write
    wait_cycles(FLUSH_PICK_FLIGHT);
    counted = cycle;
    start_other = sends_outside(victim);
    `WAIT_FOR(irq, 4000, "FLUSH_DONE")
    ended = cycle;
    end_other = sends_outside(victim);
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_FLUSH_DONE));
    rate = real'(end_other - start_other) / real'(ended - counted);
    reg_read(REG_FLUSH_COUNT, count);
    parser_on = 1'b0;
    measure("flush_length", real'(count));
    measure("flush_cycles_beyond_length", real'(ended - started) - real'(count));
    measure("flush_other_dequeues_per_cycle", rate);
    if (ended - started > longint'(count) + FLUSH_SLACK)
      fail($sformatf("flush of %0d descriptors took %0d cycles", count, ended - started));
    if (rate < FULL_RATE_MIN) fail($sformatf("other queues dequeued %0.4f per cycle during the flush", rate));
    reg_write(REG_IRQ_ENABLE, 32'h0);
    flush_settle(victim);
    drain("flush under traffic");
    check_counters();
    check_pool();
  endtask

  // Corner case (d): a flush racing the dequeue of the queue's last descriptor
  task automatic test_flush_race();
    int victim = 37;
    int port;
    int sent_count = 0;
    int flushed_count = 0;
    longint started;
    longint ended;
    start_block();
    traffic_defaults();
    pick_flows(8);
    latency_max = 20;
    port = int'(group_port[buf_model.group_of[victim]]);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FLUSH_DONE));
    for (int trial = 0; trial < 48; trial++) begin
      int unsigned pointer;
      int delay = 2 * trial;
      set_port_limit(port, 0);
      wait_cycles(40);
      desc_script_queue.push_back(victim);
      run_tickets(1);
      wait_completions_done();
      pointer = buf_model.fifo[victim][0].ptr;

      // Open the port and start the flush a few cycles apart
      fork
        set_port_limit(port, 32);
        begin
          wait_cycles(delay);
          flush_start(victim, started);
        end
      join
      model_flush_queue(victim);
      flush_wait(200, ended);
      wait_cycles(8);
      if (packet[pointer].sent) sent_count++;
      else flushed_count++;
      flush_settle(victim);
    end
    reg_write(REG_IRQ_ENABLE, 32'h0);
    measure("flush_race_sent", real'(sent_count));
    measure("flush_race_flushed", real'(flushed_count));
    if (sent_count == 0 || flushed_count == 0)
      fail($sformatf("the race never went both ways: %0d sent, %0d flushed", sent_count, flushed_count));
    else cover_point("flush_last_race");
    drain("flush race");
    check_counters();
    check_pool();
  endtask

  // The outcomes of the flush table: empty queue, running flush, arrivals,
  // reuse afterwards
  task automatic test_flush_cases();
    int victim = 300;
    int other = 301;
    int queues[$];
    int counts[$];
    longint started;
    longint ended;
    logic [1:0] resp;
    logic [31:0] status;
    logic [63:0] stat;
    start_block();
    traffic_defaults();
    pick_flows(32);
    latency_max = 40;
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FLUSH_DONE));

    note("flush of an empty queue");
    flush_start(victim, started);
    model_flush_queue(victim);
    flush_wait(FLUSH_SLACK, ended);
    flush_settle(victim);
    check_irq_bit(IRQ_FLUSH_DONE, 1'b0, "FLUSH_DONE after clearing");

    note("flush of a held queue with arrivals while it runs");
    hold_ports();
    queues = '{victim, other};
    counts = '{3000, 50};
    fill_queues(queues, counts);

    // The watchdog flags the held queue that waits, but not the one being
    // flushed, during the flush or after it
    reg_write(REG_WATCHDOG_INTERVAL, 500);
    stuck_seen_count.delete();
    flush_start(victim, started);
    model_flush_queue(victim);
    reg_read(REG_FLUSH, status);
    if (status !== (FLUSH_START | 32'(victim))) fail($sformatf("FLUSH reads %h while running", status));
    axil_write(REG_FLUSH, FLUSH_START | 32'(other), 4'hF, resp);
    if (resp !== RESP_SLVERR) fail("a second flush while one runs not refused");
    table_read(TBL_QUEUE_STAT, victim, stat);
    if (stat[COUNT_W+1] !== 1'b1) fail($sformatf("QUEUE_STAT of the queue being flushed reads %h", stat));
    wait_cycles(100);
    for (int index = 0; index < 40; index++) desc_script_queue.push_back(victim);
    run_tickets(40);
    wait_completions_done();
    flush_wait(3000 + FLUSH_SLACK, ended);
    measure("flush_held_cycles_beyond_length", real'(ended - started - 3000));
    flush_settle(victim);
    if (buf_model.cnt.drops[DROP_FLUSH] != 40)
      fail($sformatf("model counts %0d flush drops, expected 40", buf_model.cnt.drops[DROP_FLUSH]));
    wait_cycles(500 + QUEUES + 100);
    if (stuck_seen_count.exists(victim)) fail("the watchdog flagged the queue being flushed");
    if (!stuck_seen_count.exists(other)) fail("the watchdog did not flag the held queue beside the flush");
    reg_write(REG_WATCHDOG_INTERVAL, 32'h0001_0000);
    begin
      int logged[$];
      read_log(REG_STUCK_LOG, logged);
      if (!listed(other, logged) || listed(victim, logged))
        fail($sformatf("STUCK_LOG holds %p, expected queue %0d and not %0d", logged, other, victim));
    end

    note("the queue takes descriptors again");
    for (int index = 0; index < 20; index++) desc_script_queue.push_back(victim);
    run_tickets(20);
    wait_completions_done();
    check_queue_tables(victim);
    open_ports(32);
    reg_write(REG_IRQ_ENABLE, 32'h0);
    drain("flush cases");
    check_counters();
    check_pool();
    check_queue_tables(victim);
  endtask

  // A double-bit error in a next pointer that the flush reads
  task automatic test_flush_double();
    int victim = 600;
    int position = 10;
    int queues[$];
    int counts[$];
    int entry;
    int logged[$];
    longint started;
    longint ended;
    int stranded = 0;
    logic [31:0] count;
    start_block();
    traffic_defaults();
    pick_flows(16);
    latency_max = 40;
    hold_ports();
    queues = '{victim};
    counts = '{40};
    fill_queues(queues, counts);
    map_entries();
    entry = entry_of(buf_model.fifo[victim][position].ptr);
    flip_link(1, entry, 2);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FLUSH_DONE));
    flush_start(victim, started);
    model_flush_queue(victim);
    flush_wait(40 + FLUSH_SLACK, ended);
    model_flush_queue(-1);

    // The elements behind the failed pointer in its lane stay where they are
    for (int later = position + 4; later < 40; later += 4) stranded++;
    reg_read(REG_FLUSH_COUNT, count);
    if (int'(count) != 40 - stranded) fail($sformatf("flush freed %0d, expected %0d", count, 40 - stranded));
    if (buf_model.flush_behind(victim, position) != 40 - stranded) fail("model and test disagree on the lane");
    buf_model.quarantine(victim);
    read_log(REG_QUARANTINE_LOG, logged);
    if (logged.size() != 1 || logged[0] != victim)
      fail($sformatf("QUARANTINE_LOG holds %p, expected queue %0d", logged, victim));
    reg_expect(REG_FLUSH_COUNT, 40 - stranded, "FLUSH_COUNT");
    reg_expect(REG_CNT_FLUSHED, buf_model.flushed, "CNT_FLUSHED");
    reg_expect(REG_ECC_ADDR_LINK1, 32'hC000_0000 | 32'(entry), "ECC_ADDR_LINK1");
    expect_ecc(0, 0, 0, 1);
    reg_write(REG_IRQ_ENABLE, 32'h0);
    open_ports(32);
    drain("double-bit error during a flush");
    check_counters();
    check_pool();
    check_queue_tables(victim);
  endtask

  // The scrubber corrects a word in place and reports one it cannot correct,
  // which the dequeue then drops
  task automatic test_scrub();
    int queues[$];
    int counts[$];
    int fixed_entry;
    int bad_entry;
    int unsigned bad_pointer;
    logic [31:0] address;
    start_block();
    traffic_defaults();
    pick_flows(16);
    latency_max = 40;
    hold_ports();
    queues = '{800, 801};
    counts = '{10, 10};
    fill_queues(queues, counts);
    map_entries();
    fixed_entry = entry_of(buf_model.fifo[800][3].ptr);
    bad_pointer = buf_model.fifo[801][4].ptr;
    bad_entry = entry_of(bad_pointer);
    flip_desc(fixed_entry, 1);
    flip_desc(bad_entry, 2);
    note($sformatf("entry %0d holds a single-bit error and entry %0d a double-bit error", fixed_entry, bad_entry));
    wait_cycles(1000);
    reg_expect(REG_CNT_SCRUB_FIXED, 1, "CNT_SCRUB_FIXED");
    expect_ecc(1, 0, 0, 0);
    reg_expect(REG_CNT_ECC_DROPPED, 0, "CNT_ECC_DROPPED before any dequeue");

    // Every pass logs the uncorrectable word again, and the corrected one only once
    reg_read(REG_ECC_ADDR_DESC, address);
    if (address !== (32'hC000_0000 | 32'(bad_entry)))
      fail($sformatf("ECC_ADDR_DESC reads %h, expected the uncorrectable entry %0d", address, bad_entry));
    check_irq_bit(IRQ_ECC_SINGLE, 1'b1, "ECC_SINGLE");
    check_irq_bit(IRQ_ECC_DOUBLE, 1'b0, "ECC_DOUBLE before the dequeue");

    // The dequeue reads the written-back word clean and drops the other
    if (!buf_model.ecc_drop(801, bad_pointer)) fail("pointer not in the model");
    open_ports(32);
    drain("scrub");
    expect_ecc(1, 1, 0, 0);
    check_irq_bit(IRQ_ECC_DOUBLE, 1'b1, "ECC_DOUBLE after the dequeue");
    reg_expect(REG_CNT_SCRUB_FIXED, 1, "CNT_SCRUB_FIXED after the drain");
    check_counters();
    check_pool();
  endtask

  // Single-bit errors in the heads of 16 queues, which the dequeue corrects
  // before the scrubber reaches them. Each error is counted exactly once, also
  // after two more scrub passes over the freed entries.
  task automatic test_scrub_once();
    int queues[$];
    int counts[$];
    logic [31:0] found;
    logic [31:0] fixed;
    start_block();
    traffic_defaults();
    pick_flows(16);
    latency_max = 40;
    hold_ports();
    for (int index = 0; index < 64; index++) begin
      queues.push_back(64 * index + 5);
      counts.push_back(16);
    end
    note("filling 64 queues with 16 descriptors each");
    fill_queues(queues, counts);
    map_entries();
    for (int index = 0; index < 16; index++) flip_desc(entry_of(buf_model.fifo[queues[4 * index]][0].ptr), 1);
    note("16 queue heads hold single-bit errors; opening the ports");
    open_ports(32);
    drain("scrub once");

    // Wait for two scrub passes over every entry handed out
    note("waiting for two scrub passes");
    wait_cycles(6 * 1024 + 100);
    reg_read(REG_CNT_ECC_DESC_SINGLE, found);
    reg_read(REG_CNT_SCRUB_FIXED, fixed);
    measure("scrub_once_found", real'(found));
    measure("scrub_once_fixed", real'(fixed));
    if (fixed > 16) fail($sformatf("CNT_SCRUB_FIXED %0d for 16 flipped words", fixed));
    expect_ecc(16, 0, 0, 0);
    check_counters();
    check_pool();
  endtask

  // The audit under full random traffic with flushes and corrected errors
  task automatic test_audit_traffic();
    int victim;
    longint started;
    longint ended;
    start_block();
    random_traffic_knobs();
    pick_flows(64);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FLUSH_DONE));
    for (int round = 0; round < 6; round++) begin
      parser_on = 1'b1;
      wait_cycles($urandom_range(1500, 500));
      victim = $urandom_range(QUEUES - 1, 0);
      traffic_queues.delete();
      for (int index = 0; index < 64; index++) begin
        int queue = $urandom_range(QUEUES - 1, 0);
        if (queue != victim) traffic_queues.push_back(queue);
      end
      wait_cycles(20);
      parser_on = 1'b0;
      wait_completions_done();
      flush_start(victim, started);
      model_flush_queue(victim);
      parser_on = 1'b1;
      flush_wait(70000, ended);
      parser_on = 1'b0;
      wait_completions_done();
      wait_cycles(20);
      flush_settle(victim);
      reg_expect(REG_AUDIT_STATUS, 32'h0, "AUDIT_STATUS during traffic");
    end
    reg_write(REG_IRQ_ENABLE, 32'h0);
    drain("audit traffic");
    check_counters();
    check_pool();
    check_irq_bit(IRQ_AUDIT, 1'b0, "AUDIT");
  endtask

  // The audit on a copy of the design that counts error drops as accepted
  task automatic test_audit_plant();
    logic [31:0] status;
    start_block();
    random_traffic_knobs();
    illegal_percent = 10;
    pick_flows(16);
    run_tickets(400);
    wait_completions_done();
    reg_read(REG_AUDIT_STATUS, status);
    if (status !== 32'h2) fail($sformatf("AUDIT_STATUS reads %h with a planted imbalance, expected 2", status));
    check_irq_bit(IRQ_AUDIT, 1'b1, "AUDIT");
  endtask

  // The watchdog flags queues that wait behind a held port
  task automatic test_watchdog();
    localparam int INTERVAL = 3000;
    int held_port = 5;
    int starved[$];
    int logged[$];
    longint first_arrival;
    start_block();
    traffic_defaults();
    pick_flows(32);
    latency_max = 40;
    parser_percent = 40;
    reg_write(REG_WATCHDOG_INTERVAL, INTERVAL);
    for (int queue = 0; queue < QUEUES && starved.size() < 2; queue++) begin
      if (int'(group_port[buf_model.group_of[queue]]) == held_port && queue > 64) starved.push_back(queue);
    end
    for (int index = 0; index < 128; index++) begin
      int queue = $urandom_range(QUEUES - 1, 0);
      if (int'(group_port[buf_model.group_of[queue]]) != held_port) traffic_queues.push_back(queue);
    end
    set_port_limit(held_port, 0);
    stuck_seen_at.delete();
    stuck_seen_count.delete();
    first_release_at.delete();

    note("two queues behind a held port, others served");
    foreach (starved[index]) repeat (3) desc_script_queue.push_back(starved[index]);
    run_tickets(6);
    parser_on = 1'b1;
    wait_cycles(3 * INTERVAL);
    parser_on = 1'b0;
    foreach (starved[index]) begin
      int queue = starved[index];
      if (!stuck_seen_at.exists(queue) || !first_release_at.exists(queue)) begin
        fail($sformatf("queue %0d never flagged", queue));
      end else begin
        first_arrival = first_release_at[queue];
        measure("watchdog_flag_after_interval", real'(stuck_seen_at[queue] - first_arrival - INTERVAL));
        if (stuck_seen_count[queue] != 1) fail($sformatf("queue %0d flagged %0d times", queue, stuck_seen_count[queue]));
        if (stuck_seen_at[queue] - first_arrival < INTERVAL)
          fail($sformatf("queue %0d flagged %0d cycles after its first arrival", queue, stuck_seen_at[queue] - first_arrival));
        if (stuck_seen_at[queue] - first_arrival > INTERVAL + QUEUES + 16 + 8)
          fail($sformatf("queue %0d flagged %0d cycles after its first arrival", queue, stuck_seen_at[queue] - first_arrival));
      end
    end
    read_log(REG_STUCK_LOG, logged);
    logged.sort();
    if (logged.size() != starved.size() || logged[0] != starved[0] || logged[$] != starved[$])
      fail($sformatf("STUCK_LOG holds %p, expected %p", logged, starved));
    check_irq_bit(IRQ_STUCK, 1'b1, "STUCK");

    note("no flag with the interval at 0");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_STUCK));
    reg_write(REG_WATCHDOG_INTERVAL, 0);
    stuck_seen_count.delete();
    wait_cycles(2 * INTERVAL);
    if (stuck_seen_count.size() != 0) fail("a queue flagged with WATCHDOG_INTERVAL 0");
    check_irq_bit(IRQ_STUCK, 1'b0, "STUCK");
    reg_write(REG_WATCHDOG_INTERVAL, 32'h0001_0000);
    set_port_limit(held_port, 32);
    drain("watchdog");
    check_counters();
    check_pool();
  endtask

  // Queues under a parked group and under a parked port are held back by a
  // shaper above them, so the watchdog flags none of them. A queue behind a
  // port without credits is flagged in the same run.
  task automatic test_watchdog_parent();
    localparam int INTERVAL = 2000;
    int shaped_group = 9;
    int shaped_port;
    int held_port;
    int under_group[$];
    int under_port[$];
    int starved = -1;
    longint sent;
    logic [RATE_W-1:0] rate;
    start_block();
    traffic_defaults();
    pick_flows(32);
    latency_max = 40;
    shaped_port = (int'(group_port[shaped_group]) + 1) % PORTS;
    held_port = (int'(group_port[shaped_group]) + 2) % PORTS;
    for (int queue = 64; queue < QUEUES; queue++) begin
      int group = int'(buf_model.group_of[queue]);
      int port = int'(group_port[group]);
      if (group == shaped_group && under_group.size() < 2) under_group.push_back(queue);
      else if (port == shaped_port && under_port.size() < 2) under_port.push_back(queue);
      else if (port == held_port && starved < 0) starved = queue;
    end

    note($sformatf("group %0d and port %0d shaped to 10 Mb/s, port %0d without credits", shaped_group,
                   shaped_port, held_port));
    rate = rate_of_gbps(0.01);
    set_shape(LEVEL_GROUP, shaped_group, 1'b1, rate, LEN_MAX);
    set_shape(LEVEL_PORT, shaped_port, 1'b1, rate, LEN_MAX);
    set_port_limit(held_port, 0);
    reg_write(REG_WATCHDOG_INTERVAL, INTERVAL);
    stuck_seen_at.delete();
    stuck_seen_count.delete();

    note("four jumbo frames for each queue under them, three for the queue behind the held port");
    foreach (under_group[index]) repeat (4) desc_script_queue.push_back(under_group[index]);
    foreach (under_port[index]) repeat (4) desc_script_queue.push_back(under_port[index]);
    repeat (3) desc_script_queue.push_back(starved);
    repeat (19) desc_script_len.push_back(LEN_MAX);
    run_tickets(19);
    wait_cycles(4 * INTERVAL);

    sent = 0;
    foreach (under_group[index]) if (queue_sends.exists(under_group[index])) sent += queue_sends[under_group[index]];
    measure("watchdog_parent_group_sends", real'(sent));
    if (sent >= 8) fail("every frame under the shaped group was sent, so the group never parked");
    sent = 0;
    foreach (under_port[index]) if (queue_sends.exists(under_port[index])) sent += queue_sends[under_port[index]];
    measure("watchdog_parent_port_sends", real'(sent));
    if (sent >= 8) fail("every frame under the shaped port was sent, so the port never parked");
    foreach (under_group[index])
      if (stuck_seen_count.exists(under_group[index]))
        fail($sformatf("queue %0d under parked group %0d flagged", under_group[index], shaped_group));
    foreach (under_port[index])
      if (stuck_seen_count.exists(under_port[index]))
        fail($sformatf("queue %0d under parked port %0d flagged", under_port[index], shaped_port));
    if (!stuck_seen_count.exists(starved)) fail($sformatf("queue %0d behind the held port not flagged", starved));

    note("shapers off and credits back");
    reg_write(REG_WATCHDOG_INTERVAL, 32'h0001_0000);
    set_shape(LEVEL_GROUP, shaped_group, 1'b1, '0, LEN_MAX);
    set_shape(LEVEL_PORT, shaped_port, 1'b1, '0, LEN_MAX);
    set_port_limit(held_port, 32);
    drain("watchdog under parked parents");
    check_counters();
    check_pool();
  endtask
