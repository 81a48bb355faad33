  // ---------------------------------------------------------------------------
  // Blocks of flushed and quarantined queues, and the scrub of the link copies

  // Cycles of the picks and empty results of one watched queue, read inside
  // the block only to time them
  int watch_queue = -1;
  longint watch_picks[$];
  longint watch_empties[$];
  longint quarantined_at[int];

  always @(posedge clk) begin
    if (rst_n && watch_queue >= 0) begin
      if (probe_pick_valid && int'(probe_pick_queue) == watch_queue) watch_picks.push_back(cycle);
      if (probe_result_valid && probe_result_empty && int'(probe_result_queue) == watch_queue)
        watch_empties.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && watch_queue >= 0 && probe_quarantined[watch_queue] && !quarantined_at.exists(watch_queue))
      quarantined_at[watch_queue] = cycle;
  end

  // Start recording the watched queue's picks and empty results
  function automatic void watch_queue_picks(input int queue);
    watch_queue = queue;
    watch_picks.delete();
    watch_empties.delete();
  endfunction

  function automatic int count_since(input longint cycles[$], input longint from);
    int count = 0;
    foreach (cycles[index]) if (cycles[index] >= from) count++;
    return count;
  endfunction

`ifndef STM_RAM_MACROS
  function automatic void flip_link_bit(input int copy, input int entry, input int bit_index);
    if (copy == 0) dut.u_bufmgr.u_store.u_link0.flip_bit(entry, bit_index);
    else dut.u_bufmgr.u_store.u_link1.flip_bit(entry, bit_index);
  endfunction

  function automatic logic [LINK_CODE_W-1:0] peek_link(input int copy, input int entry);
    return (copy == 0) ? dut.u_bufmgr.u_store.u_link0.peek(entry) : dut.u_bufmgr.u_store.u_link1.peek(entry);
  endfunction
`else
  function automatic void flip_link_bit(input int copy, input int entry, input int bit_index);
  endfunction

  function automatic logic [LINK_CODE_W-1:0] peek_link(input int copy, input int entry);
    return '0;
  endfunction
`endif

  // A flushed queue is picked no more from the start of its flush, the other
  // queues keep their rate, and what arrives after the flush leaves in full.
  // The queue has its port to itself, so it is picked often when the flush
  // starts.
  task automatic test_flush_block();
    int order[$];
    int victim;
    int port;
    int picks;
    int empties;
    longint started;
    longint ended;
    longint start_other;
    logic [31:0] count;
    real rate;
    start_block();
    traffic_defaults();
    pick_flows(256);
    latency_fixed = 30;
    engine_by_flow = 1'b1;
    hold_ports();
    victim = $urandom_range(QUEUES - 1, 0);
    port = int'(group_port[buf_model.group_of[victim]]);
    for (int queue = 0; queue < QUEUES; queue++)
      if (queue != victim && int'(group_port[buf_model.group_of[queue]]) != port) order.push_back(queue);
    order.shuffle();
    for (int index = 0; index < 1000; index++) desc_script_queue.push_back(victim);
    foreach (order[index]) repeat (2) desc_script_queue.push_back(order[index]);
    note($sformatf("filling queue %0d with 1,000 descriptors and every queue of the other ports with 2", victim));
    run_tickets(1000 + 2 * order.size());
    wait_completions_done();
    traffic_queues = order;
    watch_queue_picks(victim);
    open_ports(32);
    parser_on = 1'b1;
    wait_cycles(300);

    note("flushing the queue while it is picked");
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FLUSH_DONE));
    start_other = sends_outside(victim);
    flush_start(victim, started);
    model_flush_queue(victim);
    flush_wait(2000, ended);
    rate = real'(sends_outside(victim) - start_other) / real'(ended - started);
    reg_read(REG_FLUSH_COUNT, count);
    parser_on = 1'b0;

    // Picks made before the block can still come back empty, none after it
    picks = count_since(watch_picks, started + 8);
    measure("flush_block_picks_before_start", real'(watch_picks.size() - picks));
    measure("flush_block_picks_after_start", real'(picks));
    measure("flush_block_cycles_beyond_length", real'(ended - started) - real'(count));
    measure("flush_block_other_dequeues_per_cycle", rate);
    if (watch_picks.size() == picks) fail("the queue was not picked before its flush, so the block is not tested");
    if (picks != 0) fail($sformatf("queue %0d picked %0d times during its flush", victim, picks));
    if (ended - started > longint'(count) + FLUSH_SLACK)
      fail($sformatf("flush of %0d descriptors took %0d cycles", count, ended - started));
    if (rate < 0.9) fail($sformatf("other queues dequeued %0.3f per cycle during the flush", rate));
    reg_write(REG_IRQ_ENABLE, 32'h0);
    flush_settle(victim);

    note("the queue takes and sends descriptors again, with no empty pick");
    watch_queue_picks(victim);
    traffic_queues = '{victim};
    run_tickets(300);
    drain("after a blocked flush");
    empties = watch_empties.size();
    measure("flush_block_empty_picks_after", real'(empties));
    if (empties != 0) fail($sformatf("queue %0d had %0d empty picks after its flush", victim, empties));
    watch_queue_picks(-1);
    check_counters();
    check_pool();
    check_queue_tables(victim);
  endtask

  // A quarantined queue is picked no more once its quarantine is set
  task automatic test_quarantine_block();
    int queues[$];
    int counts[$];
    int victim = 140;
    int position = 5;
    int entry;
    int sent;
    int picks;
    start_block();
    traffic_defaults();
    pick_flows(64);
    latency_max = 60;
    hold_ports();
    queues.push_back(victim);
    counts.push_back(60);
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
    quarantined_at.delete();
    watch_queue_picks(victim);
    open_ports(32);
    `WAIT_FOR(quarantined_at.exists(victim), 3000, "the quarantine")
    wait_cycles(3000);

    // Count picks from a few cycles after the quarantine is set
    picks = count_since(watch_picks, quarantined_at[victim] + 4);
    sent = 60 - buf_model.length[victim];
    measure("quarantine_block_picks_before", real'(watch_picks.size() - picks));
    measure("quarantine_block_picks_after", real'(picks));
    if (picks != 0) fail($sformatf("quarantined queue %0d picked %0d times", victim, picks));
    if (sent < position + 1 || sent > position + 4)
      fail($sformatf("queue %0d sent %0d descriptors, expected %0d to %0d", victim, sent, position + 1,
                     position + 4));
    buf_model.quarantine(victim);

    note("arrivals at the quarantined queue are dropped and never picked");
    for (int index = 0; index < 10; index++) desc_script_queue.push_back(victim);
    traffic_queues = queues[1:$];
    run_tickets(300);
    drain("quarantine block");
    picks = count_since(watch_picks, quarantined_at[victim] + 4);
    if (picks != 0) fail($sformatf("quarantined queue %0d picked %0d times", victim, picks));
    watch_queue_picks(-1);
    expect_ecc(0, 0, 0, 1);
    check_counters();
    check_pool();
  endtask

  // Fill one queue with ports held and return the entries of its linked
  // elements, which are those with an element four places behind them
  task automatic linked_entries(input int queue, input int count, output int entries[$]);
    int queues[$];
    int counts[$];
    queues = '{queue};
    counts = '{count};
    fill_queues(queues, counts);
    map_entries();
    entries.delete();
    for (int position = 0; position + stm_bufmgr_pkg::LANES < count; position++)
      entries.push_back(entry_of(buf_model.fifo[queue][position].ptr));
  endtask

  // Double-bit errors in a linked word of each copy, found by the scrubber:
  // logged in the address registers and nothing else
  task automatic test_scrub_link_bad();
    int entries[$];
    int entry0;
    int entry1;
    int bits0[2];
    int bits1[2];
    int logged[$];
    logic [31:0] address;
    start_block();
    traffic_defaults();
    pick_flows(16);
    latency_max = 40;
    hold_ports();
    linked_entries(900, 12, entries);
    entry0 = entries[2];
    entry1 = entries[3];
    bits0[0] = $urandom_range(LINK_CODE_W - 1, 0);
    bits0[1] = (bits0[0] + $urandom_range(LINK_CODE_W - 1, 1)) % LINK_CODE_W;
    bits1[0] = $urandom_range(LINK_CODE_W - 1, 0);
    bits1[1] = (bits1[0] + $urandom_range(LINK_CODE_W - 1, 1)) % LINK_CODE_W;
    foreach (bits0[index]) flip_link_bit(0, entry0, bits0[index]);
    foreach (bits1[index]) flip_link_bit(1, entry1, bits1[index]);
    note($sformatf("link copy 0 of entry %0d and copy 1 of entry %0d hold double-bit errors", entry0, entry1));
    wait_cycles(6 * int'(tickets_sent) + 400);

    reg_read(REG_ECC_ADDR_LINK0, address);
    if (address !== (32'hC000_0000 | 32'(entry0)))
      fail($sformatf("ECC_ADDR_LINK0 reads %h, expected the uncorrectable entry %0d", address, entry0));
    reg_read(REG_ECC_ADDR_LINK1, address);
    if (address !== (32'hC000_0000 | 32'(entry1)))
      fail($sformatf("ECC_ADDR_LINK1 reads %h, expected the uncorrectable entry %0d", address, entry1));
    expect_ecc(0, 0, 0, 0);
    reg_expect(REG_CNT_SCRUB_FIXED, 0, "CNT_SCRUB_FIXED");
    check_irq_bit(IRQ_ECC_SINGLE, 1'b0, "ECC_SINGLE");
    check_irq_bit(IRQ_ECC_DOUBLE, 1'b0, "ECC_DOUBLE");
    check_irq_bit(IRQ_QUARANTINE, 1'b0, "QUARANTINE");
    read_log(REG_QUARANTINE_LOG, logged);
    if (logged.size() != 0) fail($sformatf("QUARANTINE_LOG holds %p after scrub finds", logged));

    // Undo the errors, so the queue leaves in full
    foreach (bits0[index]) flip_link_bit(0, entry0, bits0[index]);
    foreach (bits1[index]) flip_link_bit(1, entry1, bits1[index]);
    open_ports(32);
    drain("link double-bit errors found by the scrubber");
    expect_ecc(0, 0, 0, 0);
    check_counters();
    check_pool();
  endtask

  // Single-bit errors in a linked word of each copy, corrected in place by the
  // scrubber before any dequeue reads them
  task automatic test_scrub_link_fixed();
    int entries[$];
    int entry0;
    int entry1;
    logic [LINK_CODE_W-1:0] word0;
    logic [LINK_CODE_W-1:0] word1;
    logic [31:0] address;
    start_block();
    traffic_defaults();
    pick_flows(16);
    latency_max = 40;
    hold_ports();
    linked_entries(901, 12, entries);
    entry0 = entries[1];
    entry1 = entries[6];
    word0 = peek_link(0, entry0);
    word1 = peek_link(1, entry1);
    flip_link_bit(0, entry0, $urandom_range(LINK_CODE_W - 1, 0));
    flip_link_bit(1, entry1, $urandom_range(LINK_CODE_W - 1, 0));
    note($sformatf("link copy 0 of entry %0d and copy 1 of entry %0d hold single-bit errors", entry0, entry1));
    wait_cycles(6 * int'(tickets_sent) + 400);

    reg_expect(REG_CNT_SCRUB_FIXED, 2, "CNT_SCRUB_FIXED");
    expect_ecc(0, 0, 2, 0);
    reg_read(REG_ECC_ADDR_LINK0, address);
    if (address !== (32'h4000_0000 | 32'(entry0)))
      fail($sformatf("ECC_ADDR_LINK0 reads %h, expected a single-bit error at entry %0d", address, entry0));
    reg_read(REG_ECC_ADDR_LINK1, address);
    if (address !== (32'h4000_0000 | 32'(entry1)))
      fail($sformatf("ECC_ADDR_LINK1 reads %h, expected a single-bit error at entry %0d", address, entry1));
    if (peek_link(0, entry0) !== word0) fail($sformatf("link copy 0 of entry %0d not written back", entry0));
    if (peek_link(1, entry1) !== word1) fail($sformatf("link copy 1 of entry %0d not written back", entry1));
    check_irq_bit(IRQ_ECC_SINGLE, 1'b1, "ECC_SINGLE");

    // The dequeue reads the corrected words clean
    open_ports(32);
    drain("link single-bit errors corrected by the scrubber");
    expect_ecc(0, 0, 2, 0);
    reg_expect(REG_CNT_SCRUB_FIXED, 2, "CNT_SCRUB_FIXED after the drain");
    check_counters();
    check_pool();
  endtask

  // Send 65,536 descriptors through one queue per port with the traffic of the
  // stale scrub tests, so that every entry is used once and admissions then
  // take freed entries in about the order of their numbers
  task automatic use_every_entry(output int queues[$]);
    start_block();
    traffic_defaults();
    pick_flows(256);
    latency_fixed = 30;
    engine_by_flow = 1'b1;
    fixed_len = 64;
    queues.delete();
    for (int port = 0; port < PORTS; port++) begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        if (int'(group_port[buf_model.group_of[queue]]) == port) begin
          queues.push_back(queue);
          break;
        end
      end
    end
    // Fill and drain 4,096 at a time, so that the queues build up and link
    // almost every entry
    note("sending 65,536 descriptors, one queue per port, so that every entry is used and linked once");
    traffic_queues = queues;
    for (int chunk = 0; chunk < DESCRIPTORS / 4096; chunk++) begin
      hold_ports();
      for (int index = 0; index < 4096; index++) desc_script_queue.push_back(queues[index % queues.size()]);
      run_tickets(4096);
      wait_completions_done();
      open_ports(32);
      drain("first use of every entry");
    end
    hold_ports();
  endtask

  // A scrub write-back dropped because an admission wrote the entry after the
  // scrub read. In each round, single-bit errors are placed just ahead of the
  // scrubber in entries that admissions are about to take, until a write-back
  // is dropped. A write-back that is not dropped would overwrite a new
  // descriptor, which the egress check finds.
  task automatic test_scrub_stale();
    int queues[$];
    int scrub_at;
    int pop_at;
    int dropped = 0;
    logic [31:0] found_before;
    logic [31:0] fixed_before;
    logic [31:0] found_after;
    logic [31:0] fixed_after;
    logic [31:0] found_end;
    use_every_entry(queues);
    for (int round = 0; round < 4 && dropped == 0; round++) begin
      reg_read(REG_CNT_ECC_DESC_SINGLE, found_before);
      reg_read(REG_CNT_SCRUB_FIXED, fixed_before);

      // The positions of the scrubber and of the free list are read inside the
      // block only to place the errors
      pop_at = int'(probe_pop_entry);
      note($sformatf("round %0d: waiting for the scrubber to pass entry %0d, the next to be taken", round, pop_at));
      `WAIT_FOR(int'(probe_scrub_addr) >= pop_at + 16 &&
                int'(probe_scrub_addr) < pop_at + 512, 300000, "the scrubber's position")
      scrub_at = int'(probe_scrub_addr);
      for (int entry = scrub_at + 8; entry < scrub_at + 1208 && entry < DESCRIPTORS; entry++) flip_desc(entry, 1);
      note($sformatf("entries %0d to %0d hold single-bit errors", scrub_at + 8, scrub_at + 1207));

      note("admitting 2,000 descriptors into the freed entries with the ports held");
      for (int index = 0; index < 2000; index++) desc_script_queue.push_back(queues[index % queues.size()]);
      run_tickets(2000);
      wait_completions_done();
      wait_cycles(100);
      reg_read(REG_CNT_ECC_DESC_SINGLE, found_after);
      reg_read(REG_CNT_SCRUB_FIXED, fixed_after);
      dropped = int'(found_after - found_before) - int'(fixed_after - fixed_before);
      measure("scrub_stale_found", real'(found_after - found_before));
      measure("scrub_stale_fixed", real'(fixed_after - fixed_before));
      measure("scrub_stale_dropped", real'(dropped));
    end
    if (dropped < 1) fail("no scrub write-back was dropped for a later admission in four rounds");

    open_ports(32);
    drain("scrub write-backs dropped");
    reg_read(REG_CNT_ECC_DESC_SINGLE, found_end);
    expect_ecc(int'(found_end), 0, 0, 0);
    check_counters();
    check_pool();
  endtask

  // The same for link copy 0: the errors sit in links written in the first
  // use, and an admission writes an entry's link again when the next element
  // of its lane arrives. A write-back that is not dropped would break the
  // lane, which the egress check finds.
  task automatic test_scrub_link_stale();
    int queues[$];
    int scrub_at;
    int pop_at;
    int dropped = 0;
    logic [31:0] found_before;
    logic [31:0] fixed_before;
    logic [31:0] found_after;
    logic [31:0] fixed_after;
    logic [31:0] found_end;

    // A pass of the link scrubber over every linked entry takes about 260,000 cycles
    watchdog_cycles = 1500000;
    use_every_entry(queues);
    for (int round = 0; round < 4 && dropped == 0; round++) begin
      reg_read(REG_CNT_ECC_LINK_SINGLE, found_before);
      reg_read(REG_CNT_SCRUB_FIXED, fixed_before);
      pop_at = int'(probe_pop_entry);
      note($sformatf("round %0d: waiting for the link scrubber to pass entry %0d, the next to be taken", round,
                     pop_at));
      `WAIT_FOR(int'(probe_scrub_link_addr) >= pop_at + 16 &&
                int'(probe_scrub_link_addr) < pop_at + 512, 600000,
                "the link scrubber's position")
      scrub_at = int'(probe_scrub_link_addr);
      for (int entry = scrub_at + 8; entry < scrub_at + 1208 && entry < DESCRIPTORS; entry++)
        flip_link_bit(0, entry, $urandom_range(LINK_CODE_W - 1, 0));
      note($sformatf("link copy 0 of entries %0d to %0d holds single-bit errors", scrub_at + 8, scrub_at + 1207));

      note("admitting 2,000 descriptors into the freed entries with the ports held");
      for (int index = 0; index < 2000; index++) desc_script_queue.push_back(queues[index % queues.size()]);
      run_tickets(2000);
      wait_completions_done();
      wait_cycles(100);
      reg_read(REG_CNT_ECC_LINK_SINGLE, found_after);
      reg_read(REG_CNT_SCRUB_FIXED, fixed_after);
      dropped = int'(found_after - found_before) - int'(fixed_after - fixed_before);
      measure("scrub_link_stale_found", real'(found_after - found_before));
      measure("scrub_link_stale_fixed", real'(fixed_after - fixed_before));
      measure("scrub_link_stale_dropped", real'(dropped));
    end
    if (dropped < 1) fail("no link write-back was dropped for a later link write in four rounds");

    open_ports(32);
    drain("link write-backs dropped");
    reg_read(REG_CNT_ECC_LINK_SINGLE, found_end);
    expect_ecc(0, 0, int'(found_end), 0);
    check_counters();
    check_pool();
  endtask
