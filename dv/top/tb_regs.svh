  // ---------------------------------------------------------------------------
  // Register tests at the top level

  // Error monitor registers and interrupt bits, from the interface specification
  localparam logic [15:0] ADDR_FLUSH = 16'h0080;
  localparam logic [15:0] ADDR_FLUSH_COUNT = 16'h0084;
  localparam logic [15:0] ADDR_QUARANTINE_LOG = 16'h0088;
  localparam logic [15:0] ADDR_STUCK_LOG = 16'h0090;
  localparam int IRQ_BIT_QUARANTINE = 7;
  localparam int IRQ_BIT_STUCK = 9;
  localparam int IRQ_BIT_FLUSH_DONE = 10;
  localparam int IRQ_BITS_ALL = 11;

  // Traffic of the table access measurement
  localparam int TRAFFIC_FLOWS = 256;
  localparam int TRAFFIC_FILL_END = 16000;
  localparam int TRAFFIC_LEAD = 500;
  localparam int TRAFFIC_WINDOW = 4000;

  // ---------------------------------------------------------------------------
  // Table accesses under full traffic

  int traffic_flow_list[$];
  int traffic_fill_queues[$];
  int traffic_queues_after[$];
  int traffic_lengths[$];

  // Draw the traffic once, so both runs replay exactly the same script
  task automatic draw_traffic();
    traffic_flow_list.delete();
    traffic_fill_queues.delete();
    traffic_queues_after.delete();
    traffic_lengths.delete();
    for (int index = 0; index < TRAFFIC_FLOWS; index++) begin
      traffic_flow_list.push_back(random_flow_not_in(traffic_flow_list));
    end
    for (int queue = 0; queue < QUEUES; queue++) begin
      traffic_fill_queues.push_back(queue);
      traffic_fill_queues.push_back(queue);
    end
    traffic_fill_queues.shuffle();
    repeat (TRAFFIC_LEAD + TRAFFIC_WINDOW + 2000) begin
      traffic_queues_after.push_back($urandom_range(QUEUES - 1, 0));
    end
    repeat (traffic_fill_queues.size() + traffic_queues_after.size()) begin
      traffic_lengths.push_back($urandom_range(LEN_MAX, LEN_MIN));
    end
  endtask

  // Queue tickets for the scripted flows, one per cycle, with scripted descriptors
  task automatic script_tickets(input int queues[$], input int first);
    foreach (queues[index]) begin
      parser_script.push_back(traffic_flow_list[(first + index) % TRAFFIC_FLOWS]);
      desc_script_queue.push_back(queues[index]);
      desc_script_len.push_back(traffic_lengths[first + index]);
    end
  endtask

  // One table access that changes nothing, mirrored in the model, chosen in turn
  task automatic neutral_access(input int turn);
    int queue = $urandom_range(QUEUES - 1, 0);
    int group = $urandom_range(GROUPS - 1, 0);
    int port = $urandom_range(PORTS - 1, 0);
    int flow = traffic_flow_list[$urandom_range(TRAFFIC_FLOWS - 1, 0)];
    logic [63:0] data;
    bit error;
    case (turn % 12)
      0: table_read(TBL_FLOW, flow, data);
      1: table_read(TBL_QUEUE, queue, data);
      2: begin
        logic [63:0] word = buf_model.table_read(TBL_QUEUE, queue);
        if (!buf_model.table_write(TBL_QUEUE, queue, word)) fail("the model refuses a QUEUE rewrite");
        table_write(TBL_QUEUE, queue, word, 1'b0, "QUEUE rewrite under traffic");
      end
      3: table_read(TBL_QUEUE_STAT, queue, data);
      4: table_read(TBL_QUEUE_DROP, queue, data);
      5: table_read(TBL_GROUP_ADM, group, data);
      6: table_read(TBL_QUEUE_SCHED, queue, data);
      7: begin
        table_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd0, QUANTUM_W'(QUANTUM_MIN)), 1'b0,
                    "QUEUE_SCHED rewrite under traffic");
      end
      8: table_read(TBL_GROUP_SCHED, group, data);
      9: begin
        table_write(TBL_GROUP_SCHED, group, pack_group_sched(2'(ARB_DWRR), group_port[group]), 1'b0,
                    "GROUP_SCHED rewrite under traffic");
      end
      10: table_write(TBL_PORT, port, pack_port(16'd32, '0, '0), 1'b0, "PORT rewrite under traffic");
      default: table_read(TBL_CALENDAR, port, data);
    endcase
  endtask

  // Run the scripted traffic from reset and count enqueues and dequeues in the window
  task automatic traffic_run(input bit with_accesses, output longint enqueues, output longint dequeues,
                             output int accesses);
    longint window_start;
    longint window_end;
    longint start_releases;
    longint start_sends;
    start_block();
    traffic_defaults();
    axil_delay_max = 0;
    engine_turn = 0;
    return_turn = 0;
    latency_fixed = 30;
    engine_by_flow = 1'b1;
    accesses = 0;

    // Fill every queue with the ports held, then open them at a fixed cycle
    hold_ports();
    script_tickets(traffic_fill_queues, 0);
    wait_completions_done();
    if (cycle > reset_end_cycle + TRAFFIC_FILL_END) begin
      fail($sformatf("fill ended %0d cycles after reset, later than planned", cycle - reset_end_cycle));
    end
    while (cycle < reset_end_cycle + TRAFFIC_FILL_END) @(posedge clk);
    open_ports(32);
    script_tickets(traffic_queues_after, traffic_fill_queues.size());
    window_start = cycle + TRAFFIC_LEAD;
    window_end = window_start + TRAFFIC_WINDOW;
    while (cycle < window_start) @(posedge clk);
    start_releases = releases_seen;
    start_sends = sends_seen;

    // Access tables back to back through the window, leaving room for the last one
    if (with_accesses) begin
      axil_delay_max = 2;
      while (cycle < window_end - 80) begin
        neutral_access(accesses);
        accesses++;
      end
      axil_delay_max = 0;
    end
    while (cycle < window_end) @(posedge clk);
    enqueues = releases_seen - start_releases;
    dequeues = sends_seen - start_sends;
    if (with_accesses) note($sformatf("with accesses: %0d enqueues and %0d dequeues in %0d cycles, %0d table accesses",
                                      enqueues, dequeues, TRAFFIC_WINDOW, accesses));
    else note($sformatf("without accesses: %0d enqueues and %0d dequeues in %0d cycles", enqueues, dequeues,
                        TRAFFIC_WINDOW));
    parser_script.delete();
    desc_script_queue.delete();
    desc_script_len.delete();
  endtask

  // A table access costs the datapath at most one cycle
  task automatic test_table_traffic();
    longint base_enqueues;
    longint base_dequeues;
    longint enqueues;
    longint dequeues;
    int unused;
    int accesses;
    real lost_enqueues;
    real lost_dequeues;
    draw_traffic();

    note("scripted traffic without table accesses");
    traffic_run(1'b0, base_enqueues, base_dequeues, unused);
    if (real'(base_enqueues) < 0.95 * TRAFFIC_WINDOW || real'(base_dequeues) < 0.95 * TRAFFIC_WINDOW) begin
      fail($sformatf("the traffic is not full: %0d enqueues and %0d dequeues in %0d cycles", base_enqueues,
                     base_dequeues, TRAFFIC_WINDOW));
    end
    drain("traffic without accesses");

    note("the same traffic with table accesses");
    traffic_run(1'b1, enqueues, dequeues, accesses);
    if (accesses < 50) fail($sformatf("only %0d table accesses in the window", accesses));
    lost_enqueues = real'(base_enqueues - enqueues) / real'(accesses);
    lost_dequeues = real'(base_dequeues - dequeues) / real'(accesses);
    measure("table_access_enqueues_lost_per_access", lost_enqueues);
    measure("table_access_dequeues_lost_per_access", lost_dequeues);
    if (base_enqueues - enqueues > accesses) begin
      fail($sformatf("%0d table accesses cost %0d enqueues", accesses, base_enqueues - enqueues));
    end
    if (base_dequeues - dequeues > accesses) begin
      fail($sformatf("%0d table accesses cost %0d dequeues", accesses, base_dequeues - dequeues));
    end
    drain("traffic with accesses");
    check_counters();
    check_pool();
  endtask

  // ---------------------------------------------------------------------------
  // Access in the first cycle after a reset

  // Present a write and a read with the valids already high, and give the cycle they are taken
  task automatic present_access(input logic [15:0] write_address, input logic [31:0] data,
                                input logic [15:0] read_address);
    axil_awvalid <= 1'b1;
    axil_awaddr  <= write_address;
    axil_wvalid  <= 1'b1;
    axil_wdata   <= data;
    axil_wstrb   <= 4'hF;
    axil_arvalid <= 1'b1;
    axil_araddr  <= read_address;
    axil_bready  <= 1'b1;
    axil_rready  <= 1'b1;
  endtask

  // Drop each valid once it is taken, and wait for both replies
  task automatic finish_access(output logic [1:0] write_resp, output logic [31:0] read_data,
                               output logic [1:0] read_resp);
    bit write_done = 1'b0;
    bit read_done = 1'b0;
    longint start = cycle;
    while (!write_done || !read_done) begin
      @(posedge clk);
      if (axil_awvalid && axil_awready) axil_awvalid <= 1'b0;
      if (axil_wvalid && axil_wready) axil_wvalid <= 1'b0;
      if (axil_arvalid && axil_arready) axil_arvalid <= 1'b0;
      if (axil_bvalid && axil_bready) begin
        write_resp = axil_bresp;
        write_done = 1'b1;
        axil_bready <= 1'b0;
      end
      if (axil_rvalid && axil_rready) begin
        read_data = axil_rdata;
        read_resp = axil_rresp;
        read_done = 1'b1;
        axil_rready <= 1'b0;
      end
      if (cycle - start > 100) begin
        fail("no reply to the access after reset");
        return;
      end
    end
  endtask

  task automatic test_first_access();
    logic [1:0] write_resp;
    logic [31:0] read_data;
    logic [1:0] read_resp;
    logic [31:0] status;
    start_block();
    traffic_defaults();
    pick_flows(16);
    run_tickets(600);
    parser_on = 1'b1;

    for (int round = 0; round < 3; round++) begin
      logic [31:0] timeout_value = 32'h100 << round;
      logic [15:0] read_address = (round == 0) ? REG_ID : (round == 1) ? REG_STATUS : REG_TIMEOUT;
      logic [31:0] expected = (round == 0) ? ID_VALUE : (round == 1) ? 32'h0 : reg_reset(REG_TIMEOUT, DESCRIPTORS);
      note($sformatf("hard reset in mid-traffic, round %0d", round));
      rst_n <= 1'b0;
      wait_cycles(3);
      parser_on = 1'b0;
      reset_models();

      // Raise the valids in reset, and expect the transfers in the first cycle after it
      present_access(REG_TIMEOUT, timeout_value, read_address);
      wait_cycles(2);
      rst_n <= 1'b1;
      reset_end_cycle = cycle + 1;
      finish_access(write_resp, read_data, read_resp);
      if (aw_taken_at != reset_end_cycle || w_taken_at != reset_end_cycle || ar_taken_at != reset_end_cycle) begin
        fail($sformatf("accesses taken %0d, %0d and %0d cycles after reset ended, expected 0",
                       aw_taken_at - reset_end_cycle, w_taken_at - reset_end_cycle,
                       ar_taken_at - reset_end_cycle));
      end
      if (write_resp !== RESP_OKAY) fail($sformatf("TIMEOUT write after reset got response %0d", write_resp));
      if (read_resp !== RESP_OKAY || read_data !== expected) begin
        fail($sformatf("read of 0x%04h in the first cycle after reset got %h response %0d, expected %h",
                       read_address, read_data, read_resp, expected));
      end
      reg_expect(REG_TIMEOUT, timeout_value, "TIMEOUT written in the first cycle after reset");
      reg_write(REG_TIMEOUT, reg_reset(REG_TIMEOUT, DESCRIPTORS));
      wait_init();
      reg_read(REG_IRQ_STATUS, status);
      if (!status[IRQ_INIT_DONE]) fail("IRQ_STATUS.INIT_DONE not set after the sweep");
      run_tickets(400);
      parser_on = 1'b1;
    end
    parser_on = 1'b0;
    drain("after the resets");
    check_counters();
  endtask

  // Access in the first cycle after a soft reset ends, with a table command waiting for it
  task automatic test_soft_access();
    logic [1:0] write_resp;
    logic [31:0] read_data;
    logic [1:0] read_resp;
    logic [31:0] status;
    logic [31:0] data;
    longint ready_cycle;
    start_block();
    traffic_defaults();
    pick_flows(16);
    run_tickets(600);
    drain("before the soft reset");

    note("soft reset");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_write(REG_CTRL, 32'h1);
    reg_expect(REG_CTRL, 32'h1, "CTRL.SOFT_RESET while the sweep runs");
    reg_expect(REG_STATUS, 32'h0, "STATUS while the sweep runs");
    if (probe_datapath_ready) fail("the datapath is ready right after a soft reset");

    // A table command waits until the sweep has ended
    reg_write(REG_TBL_ID, 32'(TBL_PORT));
    reg_write(REG_TBL_INDEX, 32'd1);
    reg_write(REG_TBL_CMD, 32'h1);
    reg_read(REG_TBL_STATUS, status);
    if (!status[0]) fail("table command during the soft reset is not busy");

    // Present a write and a read in the first cycle with the datapath ready again
    ready_cycle = cycle;
    do begin
      @(negedge clk);
      if (cycle - ready_cycle > SWEEP_LIMIT + 100) begin
        fail("the soft reset sweep does not end");
        break;
      end
    end while (!probe_datapath_ready);
    present_access(REG_TIMEOUT, 32'h0000_0900, REG_STATUS);
    ready_cycle = cycle;
    finish_access(write_resp, read_data, read_resp);
    if (aw_taken_at != ready_cycle || ar_taken_at != ready_cycle) begin
      fail($sformatf("accesses taken %0d and %0d cycles after the soft reset ended", aw_taken_at - ready_cycle,
                     ar_taken_at - ready_cycle));
    end
    if (read_data !== 32'h1) fail($sformatf("STATUS reads %h in the first cycle after the soft reset", read_data));
    reg_expect(REG_TIMEOUT, 32'h0000_0900, "TIMEOUT written in the first cycle after the soft reset");
    reg_expect(REG_CTRL, 32'h0, "CTRL.SOFT_RESET after the sweep");
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_INIT_DONE]) fail("IRQ_STATUS.INIT_DONE not set after the soft reset");
    table_wait(status);
    if (status[1]) fail("table command issued during the soft reset ended with ERROR");
    reg_read(REG_TBL_DATA0, data);
    if (data[15:0] !== 16'd32) fail($sformatf("PORT 1 limit reads %0d after the soft reset", data[15:0]));
    reg_write(REG_TIMEOUT, reg_reset(REG_TIMEOUT, DESCRIPTORS));
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt sources at the top level

  // Raise, mask, unmask and clear one bit, with the others cleared
  task automatic irq_cycle(input int source, input string name);
    logic [31:0] status;
    logic [31:0] bit_mask = 32'(1) << source;
    reg_read(REG_IRQ_STATUS, status);
    if (!status[source]) begin
      fail($sformatf("IRQ_STATUS.%s not set by its event", name));
      return;
    end
    reg_write(REG_IRQ_STATUS, ~bit_mask);
    reg_write(REG_IRQ_ENABLE, ~bit_mask);
    wait_cycles(2);
    if (irq) fail($sformatf("o_irq high with only %s set and masked", name));
    reg_write(REG_IRQ_ENABLE, bit_mask);
    wait_cycles(2);
    if (!irq) fail($sformatf("o_irq low with %s set and enabled", name));
    reg_write(REG_IRQ_STATUS, bit_mask);
    reg_read(REG_IRQ_STATUS, status);
    if (status[source]) fail($sformatf("IRQ_STATUS.%s not cleared by a write of 1", name));
    wait_cycles(2);
    if (irq) fail($sformatf("o_irq high after %s was cleared", name));
    reg_write(REG_IRQ_ENABLE, 32'h0);
    note($sformatf("%s raised, masked and cleared", name));
  endtask

  // A lost credit return leads to a sync request and sets RESYNC
  task automatic test_irq_resync();
    logic [31:0] status;
    start_block();
    traffic_defaults();
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing every bit");
    resync_interval = 32'd200;
    resync_changed_at = cycle;
    reg_write(REG_RESYNC_INTERVAL, resync_interval);
    pick_flows(8);
    traffic_queues.push_back(5);
    lost_percent = 100;
    run_tickets(40);
    `WAIT_FOR(syncs_seen != 0, 5000, "a sync request")
    lost_percent = 0;
    `WAIT_FOR(egress_settled(), 5000, "credit returns to settle")
    wait_cycles(8);
    irq_cycle(IRQ_RESYNC, "RESYNC");
    reg_expect(REG_CNT_RESYNCS, 32'(syncs_seen), "CNT_RESYNCS");
    drain("resync");
    check_counters();
  endtask

  // The error monitor's sources: flush done, stuck queue and quarantine. The audit
  // never fires without a fault in the design itself, so it is not raised here.
  task automatic test_irq_errmon();
    logic [31:0] status;
    logic [31:0] data;
    logic [1:0] resp;
    start_block();
    traffic_defaults();
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    note("FLUSH_DONE from a flush of an empty queue");
    axil_write(ADDR_FLUSH, 32'h8000_0000 | 32'd17, 4'hF, resp);
    if (resp !== RESP_OKAY) fail($sformatf("FLUSH write got response %0d", resp));
    wait_cycles(80);
    reg_read(ADDR_FLUSH, data);
    if (data !== 32'd17) fail($sformatf("FLUSH reads %h after the flush of an empty queue", data));
    reg_read(ADDR_FLUSH_COUNT, data);
    if (data !== 32'd0) fail($sformatf("FLUSH_COUNT reads %0d after the flush of an empty queue", data));
    irq_cycle(IRQ_BIT_FLUSH_DONE, "FLUSH_DONE");

    note("STUCK from a backlogged queue behind a held port");
    hold_ports();
    pick_flows(4);
    traffic_queues.push_back(33);
    run_tickets(4);
    wait_completions_done();
    reg_write(REG_WATCHDOG_INTERVAL, 32'd256);
    wait_cycles(256 + QUEUES + 64);
    irq_cycle(IRQ_BIT_STUCK, "STUCK");
    reg_read(ADDR_STUCK_LOG, data);
    if (data !== (32'h8000_0000 | 32'd33)) fail($sformatf("STUCK_LOG reads %h, expected queue 33", data));
    reg_write(REG_WATCHDOG_INTERVAL, reg_reset(REG_WATCHDOG_INTERVAL, DESCRIPTORS));

    note("reserved bits above the error monitor's stay 0");
    reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_ENABLE, 32'((1 << IRQ_BITS_ALL) - 1), "IRQ_ENABLE with every bit written");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // Code bits 1 and 2 of a link word are check bits, so the pointer itself stays intact.
    // The quarantined queue keeps its descriptors, so the test ends without a drain.
    note("QUARANTINE from a double-bit error in the next pointers of queue 33");
    flip_link_bits('{1, 2});
    open_ports(32);
    wait_cycles(200);
    irq_cycle(IRQ_BIT_QUARANTINE, "QUARANTINE");
    reg_read(ADDR_QUARANTINE_LOG, data);
    if (data !== (32'h8000_0000 | 32'd33)) fail($sformatf("QUARANTINE_LOG reads %h, expected queue 33", data));
  endtask

  // Flip the given code bits in every word of link copy 0
  task automatic flip_link_bits(input int bits[$]);
`ifndef STM_RAM_MACROS
    for (int address = 0; address < DESCRIPTORS; address++) begin
      foreach (bits[index]) dut.u_bufmgr.u_store.u_link0.flip_bit(address, bits[index]);
    end
`else
    fail("the RAM macro mapping has no bit flip");
`endif
  endtask

  // Flip the given code bits in every word of the descriptor memory
  task automatic flip_descriptor_bits(input int bits[$]);
`ifndef STM_RAM_MACROS
    for (int address = 0; address < DESCRIPTORS; address++) begin
      foreach (bits[index]) dut.u_bufmgr.u_store.u_desc.flip_bit(address, bits[index]);
    end
`else
    fail("the RAM macro mapping has no bit flip");
`endif
  endtask

  // Queue a few descriptors behind held ports, corrupt them, then let them go
  task automatic send_corrupted(input int count, input int bits[$]);
    longint sent_before = sends_seen;
    int dropped = 0;
    hold_ports();
    run_tickets(count);
    wait_completions_done();

    // A double-bit error drops every queued descriptor instead of sending it,
    // so let the last admission reach the descriptor memory first
    if (bits.size() == 2) wait_cycles(32);
    flip_descriptor_bits(bits);
    if (bits.size() == 2) begin
      foreach (buf_model.fifo[queue]) begin
        while (buf_model.fifo[queue].size() != 0) begin
          void'(buf_model.ecc_drop(queue, buf_model.fifo[queue][0].ptr));
          dropped++;
        end
      end
    end
    open_ports(32);
    `WAIT_FOR(sends_seen >= sent_before + count - dropped || buf_model.queued == 0, 5000,
              "the corrupted descriptors")
    wait_cycles(20);
    if (dropped != 0) begin
      logic [31:0] seen;
      for (int poll = 0; poll < 100; poll++) begin
        reg_read(REG_CNT_ECC_DROPPED, seen);
        if (seen >= dropped) break;
      end
      if (seen != dropped) fail($sformatf("CNT_ECC_DROPPED reads %0d, expected %0d", seen, dropped));
    end
  endtask

  // ECC_SINGLE and ECC_DOUBLE from bit flips in the descriptor memory
  task automatic test_irq_ecc();
    logic [31:0] count;
    start_block();
    traffic_defaults();
    pick_flows(4);
    traffic_queues.push_back(5);
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // Code bit 0 is the overall parity, so flipping it alone is a single-bit error
    note("single-bit errors in eight queued descriptors");
    send_corrupted(8, '{0});
    irq_cycle(IRQ_ECC_SINGLE, "ECC_SINGLE");
    reg_read(REG_CNT_ECC_SINGLE, count);
    // A head descriptor read before the flip is not read again, so fewer than eight may count
    if (count < 1 || count > 8) fail($sformatf("CNT_ECC_SINGLE reads %0d after up to eight corrected reads", count));
    note($sformatf("CNT_ECC_SINGLE reads %0d", count));
    reg_expect(REG_CNT_ECC_DOUBLE, 32'h0, "CNT_ECC_DOUBLE after single-bit errors");
    drain("single-bit errors");

    // Code bits 1 and 2 are check bits, so the data bits stay intact
    note("a double-bit error in one queued descriptor");
    send_corrupted(1, '{1, 2});
    irq_cycle(IRQ_ECC_DOUBLE, "ECC_DOUBLE");
    reg_read(REG_CNT_ECC_DOUBLE, count);
    if (count < 1) fail("CNT_ECC_DOUBLE reads 0 after a double-bit error");
  endtask

  // ---------------------------------------------------------------------------
  // Table fields through the register header

  import "DPI-C" function int hdr_count();
  import "DPI-C" function string hdr_name(input int index);
  import "DPI-C" function longint hdr_value(input int index);

  longint header_entry[string];

  function automatic longint hdr(input string name);
    if (header_entry.num() == 0) begin
      for (int index = 0; index < hdr_count(); index++) header_entry[hdr_name(index)] = hdr_value(index);
    end
    if (!header_entry.exists(name)) begin
      fail($sformatf("the register header lacks %s", name));
      return 0;
    end
    return header_entry[name];
  endfunction

  // Place a value into a field of a table word, at the header's position
  function automatic logic [63:0] field_put(input string field, input longint value);
    return (64'(value) & 64'(hdr({field, "_MASK"}))) << hdr({field, "_SHIFT"});
  endfunction

  function automatic longint field_get(input logic [63:0] word, input string field);
    return longint'((word >> hdr({field, "_SHIFT"})) & 64'(hdr({field, "_MASK"})));
  endfunction

  function automatic logic [7:0] table_of(input string name);
    return 8'(hdr({"STM_TBL_", name}));
  endfunction

  // Read one entry and compare the named fields with their expected values
  task automatic fields_expect(input string table_name, input int index, input string fields[$],
                               input longint expected[$]);
    logic [63:0] word;
    table_read(table_of(table_name), index, word);
    foreach (fields[position]) begin
      if (field_get(word, fields[position]) != expected[position])
        fail($sformatf("%s entry %0d: %s reads %0d, expected %0d (word %h)", table_name, index, fields[position],
                       field_get(word, fields[position]), expected[position], word));
    end
  endtask

  // Every field of the landed tables, placed and read at the header's positions
  task automatic test_header_fields();
    logic [63:0] word;
    ref_flow state;
    int flow = 100;
    int queue = 200;
    int group = 13;
    start_block();
    traffic_defaults();

    note("FLOW after five tickets and a mode write");
    repeat (5) parser_script.push_back(flow);
    wait_completions_done();
    void'(model_settle());
    state = order_model.get(flow);
    fields_expect("FLOW", flow, '{"STM_FLOW_MODE", "STM_FLOW_PENDING", "STM_FLOW_NEXT_TICKET", "STM_FLOW_NOW_SERVING"},
                  '{0, 0, longint'(state.next_ticket), longint'(state.serving)});
    if (!order_model.write_mode(flow, MODE_UNORDERED)) fail("the model refuses the mode write");
    table_write(table_of("FLOW"), flow, field_put("STM_FLOW_MODE", 1), 1'b0, "FLOW mode");
    state = order_model.get(flow);
    fields_expect("FLOW", flow, '{"STM_FLOW_MODE", "STM_FLOW_NEXT_TICKET", "STM_FLOW_BOUNDARY"},
                  '{1, longint'(state.next_ticket), longint'(state.boundary)});

    note("QUEUE, QUEUE_STAT, GROUP_ADM and QUEUE_DROP");
    word = field_put("STM_QUEUE_ENABLE", 1) | field_put("STM_QUEUE_GROUP", group) |
        field_put("STM_QUEUE_MAXIMUM", 1000) | field_put("STM_QUEUE_RESERVED", 7);
    if (!buf_model.table_write(TBL_QUEUE, queue, word)) fail("the model refuses the QUEUE write");
    table_write(table_of("QUEUE"), queue, word, 1'b0, "QUEUE");
    fields_expect("QUEUE", queue, '{"STM_QUEUE_ENABLE", "STM_QUEUE_GROUP", "STM_QUEUE_MAXIMUM", "STM_QUEUE_RESERVED"},
                  '{1, group, 1000, 7});
    hold_ports();
    pick_flows(2);
    traffic_queues.push_back(queue);
    run_tickets(3);
    wait_completions_done();
    fields_expect("QUEUE_STAT", queue, '{"STM_QUEUE_STAT_LENGTH"}, '{longint'(buf_model.length[queue])});
    word = field_put("STM_GROUP_ADM_MAXIMUM", 5000);
    if (!buf_model.table_write(TBL_GROUP_ADM, group, word)) fail("the model refuses the GROUP_ADM write");
    table_write(table_of("GROUP_ADM"), group, word, 1'b0, "GROUP_ADM");
    fields_expect("GROUP_ADM", group, '{"STM_GROUP_ADM_MAXIMUM", "STM_GROUP_ADM_OCCUPANCY"},
                  '{5000, longint'(buf_model.occupancy[group])});
    word = field_put("STM_QUEUE_DROP_COUNT", 32'hDEAD_0123);
    if (!buf_model.table_write(TBL_QUEUE_DROP, queue + 1, word)) fail("the model refuses the QUEUE_DROP write");
    table_write(table_of("QUEUE_DROP"), queue + 1, word, 1'b0, "QUEUE_DROP");
    fields_expect("QUEUE_DROP", queue + 1, '{"STM_QUEUE_DROP_COUNT"}, '{32'hDEAD_0123});

    note("QUEUE_SCHED and GROUP_SCHED");
    table_write(table_of("QUEUE_SCHED"), 300, field_put("STM_QUEUE_SCHED_PRIORITY", 5) |
                field_put("STM_QUEUE_SCHED_QUANTUM", 10000), 1'b0, "QUEUE_SCHED");
    fields_expect("QUEUE_SCHED", 300, '{"STM_QUEUE_SCHED_PRIORITY", "STM_QUEUE_SCHED_QUANTUM"}, '{5, 10000});
    table_write(table_of("QUEUE_SCHED"), 300, field_put("STM_QUEUE_SCHED_QUANTUM", hdr("STM_QUANTUM_MIN") - 1), 1'b1,
                "QUEUE_SCHED below the least quantum");
    table_write(table_of("GROUP_SCHED"), 40, field_put("STM_GROUP_SCHED_MODE", hdr("STM_GROUP_MODE_SP")) |
                field_put("STM_GROUP_SCHED_PORT", 7) |
                field_put("STM_GROUP_SCHED_QUANTUM", hdr("STM_QUANTUM_MIN")), 1'b0, "GROUP_SCHED");
    group_port[40] = PORT_W'(7);
    fields_expect("GROUP_SCHED", 40, '{"STM_GROUP_SCHED_MODE", "STM_GROUP_SCHED_PORT"}, '{hdr("STM_GROUP_MODE_SP"), 7});

    note("PORT, CALENDAR and the layout tables");
    set_port_limit(6, 20);
    fields_expect("PORT", 6, '{"STM_PORT_LIMIT", "STM_PORT_SENT", "STM_PORT_CONSUMED"},
                  '{20, longint'(egress_received[6]), longint'(block_consumed[6])});
    fields_expect("LAYOUT_PORT", 6, '{"STM_LAYOUT_PORT_LIMIT"}, '{20});
    calendar_relax_until = cycle + 100000;
    table_write(table_of("CALENDAR"), 4, field_put("STM_CALENDAR_PORT", 9), 1'b0, "CALENDAR");
    calendar[4] = PORT_W'(9);
    calendar_relax_until = cycle + 64;
    fields_expect("CALENDAR", 4, '{"STM_CALENDAR_PORT"}, '{9});
    fields_expect("LAYOUT_CAL", 4, '{"STM_LAYOUT_CAL_PORT"}, '{9});
    table_read(table_of("LAYOUT"), 0, word);
    if ((word & 64'(hdr("STM_LAYOUT_BUSY"))) != 0) fail("LAYOUT busy without a switch");
    fields_expect("LAYOUT", 0, '{"STM_LAYOUT_SWITCHES"}, '{0});

    open_ports(32);
    drain("header fields");
    check_counters();
  endtask

  // Fields of the tables whose owners come with the scheduler and shaper work
  task automatic test_header_unowned();
    int node_field[3] = '{QUEUES, GROUPS, PORTS};
    string shape_table[3] = '{"QUEUE_SHAPE", "GROUP_SHAPE", "PORT_SHAPE"};
    start_block();
    traffic_defaults();

    note("PORT_SCHED");
    table_write(table_of("PORT_SCHED"), 3, field_put("STM_PORT_SCHED_MODE", hdr("STM_GROUP_MODE_SP")), 1'b0,
                "PORT_SCHED");
    fields_expect("PORT_SCHED", 3, '{"STM_PORT_SCHED_MODE"}, '{hdr("STM_GROUP_MODE_SP")});
    table_write(table_of("PORT_SCHED"), 3, field_put("STM_PORT_SCHED_MODE", 3), 1'b1, "PORT_SCHED mode 3");
    fields_expect("PORT_SCHED", 5, '{"STM_PORT_SCHED_MODE"}, '{hdr("STM_GROUP_MODE_DWRR")});

    note("GROUP_SCHED priority and quantum, and LAYOUT_GRP");
    table_write(table_of("GROUP_SCHED"), 41, field_put("STM_GROUP_SCHED_MODE", hdr("STM_GROUP_MODE_DWRR")) |
                field_put("STM_GROUP_SCHED_PORT", 41 % PORTS) | field_put("STM_GROUP_SCHED_PRIORITY", 3) |
                field_put("STM_GROUP_SCHED_QUANTUM", 12000), 1'b0, "GROUP_SCHED");
    fields_expect("GROUP_SCHED", 41, '{"STM_GROUP_SCHED_PRIORITY", "STM_GROUP_SCHED_QUANTUM"}, '{3, 12000});
    fields_expect("LAYOUT_GRP", 41, '{"STM_LAYOUT_GRP_PORT"}, '{41 % PORTS});

    for (int level = 0; level < 3; level++) begin
      int entry = 2 * (node_field[level] - 1) + int'(hdr("STM_SHAPE_PEAK"));
      note(shape_table[level]);
      fields_expect(shape_table[level], entry, '{"STM_SHAPE_RATE", "STM_SHAPE_BURST"}, '{0, 0});
      table_write(table_of(shape_table[level]), entry, field_put("STM_SHAPE_RATE", 18641351) |
                  field_put("STM_SHAPE_BURST", 20000), 1'b0, shape_table[level]);
      fields_expect(shape_table[level], entry, '{"STM_SHAPE_RATE", "STM_SHAPE_BURST"}, '{18641351, 20000});
      table_write(table_of(shape_table[level]), entry, field_put("STM_SHAPE_RATE", hdr("STM_SHAPE_RATE_MIN") - 1) |
                  field_put("STM_SHAPE_BURST", 20000), 1'b1, {shape_table[level], " below the least rate"});
      table_write(table_of(shape_table[level]), entry, field_put("STM_SHAPE_RATE", hdr("STM_SHAPE_RATE_MIN")) |
                  field_put("STM_SHAPE_BURST", hdr("STM_SHAPE_BURST_MIN") - 1), 1'b1,
                  {shape_table[level], " below the least burst"});
      table_write(table_of(shape_table[level]), entry, '0, 1'b0, {shape_table[level], " off"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Soft reset in mid-traffic

  longint restart_seen_cycle = -1;
  longint drain_start_cycle = -1;
  bit soft_watch = 1'b0;
  bit soft_sent_late = 1'b0;

  // Note the restart and any descriptor or sync request that the soft reset
  // forbids. The sync timing checks rest while the soft reset holds the
  // requests back.
  bit ready_before = 1'b0;

  always @(posedge clk) begin
    if (soft_watch) begin
      if (probe_restart) restart_seen_cycle = cycle;
      if (!probe_datapath_ready && drain_start_cycle < 0) drain_start_cycle = cycle;
      if (!probe_datapath_ready) resync_changed_at = cycle;
      if (!probe_datapath_ready && !ready_before && sync_valid) soft_sent_late = 1'b1;
      if (restart_seen_cycle >= 0 && cycle > restart_seen_cycle && !probe_datapath_ready && deq_valid)
        soft_sent_late = 1'b1;
      ready_before = probe_datapath_ready;
      if (restart_seen_cycle >= 0 && cycle > restart_seen_cycle && !probe_datapath_ready && (tkt_valid && tkt_ready
          || cpl_valid && cpl_ready)) fail("a ticket or completion is taken while the soft reset runs");
    end
  end

  // Count picks that come back empty after the restart. The scheduler forgets
  // the discarded descriptors, so none is expected without a flush.
  longint empty_after_restart = 0;

  always @(posedge clk) begin
    if (rst_n && restart_seen_cycle >= 0 && cycle > restart_seen_cycle &&
        probe_result_valid && probe_result_empty)
      empty_after_restart++;
  end

  // The reference model's soft reset: every queued descriptor is gone and
  // every flow serves its next ticket
  function automatic void model_soft_reset();
    // The drain released every completed skip at the head of a flow
    void'(model_settle());
    foreach (buf_model.fifo[queue]) begin
      while (buf_model.length[queue] != 0) begin
        void'(buf_model.fifo[queue].pop_front());
        buf_model.take_out(queue);
      end
      buf_model.quarantined[queue] = 1'b0;
    end
    buf_model.stranded = 0;
    buf_model.recount_shared();
    foreach (order_model.flow_state[flow]) begin
      order_model.flow_state[flow].serving = order_model.flow_state[flow].next_ticket;
      order_model.flow_state[flow].held.delete();
      order_model.flow_state[flow].held_skip.delete();
      order_model.flow_state[flow].held_desc.delete();
    end
    order_model.ordered_outstanding = 0;
  endfunction

  // Completions of tickets issued before a soft reset are late. Mark the ones
  // still waiting in the engines, and forget the releases that the restart
  // discarded.
  function automatic void engines_soft_reset();
    for (int slot = 0; slot < WHEEL; slot++) begin
      foreach (wheel[slot][index]) if (wheel[slot][index].kind == ITEM_NORMAL) wheel[slot][index].kind = ITEM_RESEND;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      foreach (engine_fifo[engine][index]) begin
        if (engine_fifo[engine][index].kind == ITEM_NORMAL) engine_fifo[engine][index].kind = ITEM_RESEND;
      end
    end
    if (cpl_item.kind == ITEM_NORMAL) cpl_item.kind = ITEM_RESEND;
    pending_release = 0;
  endfunction

  task automatic test_soft_traffic();
    logic [63:0] before_group;
    logic [63:0] before_sched;
    logic [63:0] before_port;
    logic [63:0] before_queue;
    logic [63:0] before_shape;
    logic [63:0] word;
    logic [31:0] data;
    logic [31:0] status;
    logic [1:0] resp;
    int flow;
    int queue;
    int held_queued;
    item_t bogus;
    longint ready_cycle;
    longint ticket_cycle = -1;
    longint completion_cycle = -1;
    start_block();
    traffic_defaults();

    note("configuration to keep");
    queue = $urandom_range(QUEUES - 1, 0);
    set_group_max(3, 700);
    set_queue(queue, 1'b1, buf_model.group_of[queue], 900, 0);
    set_queue_sched(queue, 1, 3 * QUANTUM_MIN);
    set_port_limit(1, 20);
    set_shape(LEVEL_PORT, 1, 1'b1, rate_of_gbps(100.0), LEN_MAX);
    table_read(TBL_PORT_SHAPE, 3, before_shape);
    table_read(TBL_GROUP_ADM, 3, before_group);
    table_read(TBL_QUEUE_SCHED, queue, before_sched);
    table_read(TBL_PORT, 1, before_port);
    table_read(TBL_QUEUE, queue, before_queue);

    note("traffic with half of the ports held");
    pick_flows(24);
    for (int port = 0; port < PORTS; port += 2) port_frozen[port] = 1'b1;
    run_tickets(1200);
    wait_completions_done();
    held_queued = buf_model.queued;
    note($sformatf("%0d descriptors queued at the soft reset", held_queued));
    if (held_queued == 0) fail("no backlog left for the soft reset to discard");

    // Hold a ticket request and a completion through the soft reset
    flow = parser_flows[0];
    bogus.kind = ITEM_RAW;
    bogus.flow = 77;
    bogus.ticket = 12'd5;
    bogus.skip = 1'b0;
    bogus.desc = '{queue: 12'd10, len: 14'd100, flags: 6'd0, ptr: 32'hFFFF_FFF0};
    parser_manual = 1'b1;
    cpl_manual = 1'b1;

    note("soft reset");
    soft_watch = 1'b1;
    restart_seen_cycle = -1;
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_write(REG_CTRL, 32'h1);
    tkt_valid <= 1'b1;
    tkt_flow <= 12'(flow);
    cpl_valid <= 1'b1;
    cpl_flow <= 12'd77;
    cpl_ticket <= 12'd5;
    cpl_skip <= 1'b0;
    cpl_desc <= bogus.desc;
    `WAIT_FOR(restart_seen_cycle >= 0, 2000, "the restart")
    @(posedge clk);
    @(posedge clk);
    model_soft_reset();
    reg_expect(REG_CTRL, 32'h1, "CTRL.SOFT_RESET while the sweep runs");
    reg_expect(REG_STATUS, 32'h0, "STATUS while the sweep runs");

    // First cycle with the datapath ready: every port at once
    `WAIT_FOR(probe_datapath_ready, SWEEP_LIMIT + 200, "the end of the soft reset sweep")
    ready_cycle = cycle;
    measure("soft_reset_cycles", real'(ready_cycle - restart_seen_cycle));
    if (ready_cycle - restart_seen_cycle > SWEEP_LIMIT)
      fail($sformatf("the soft reset sweep took %0d cycles", ready_cycle - restart_seen_cycle));
    crd_valid <= 1'b1;
    crd_port <= 4'd1;
    crd_count <= egress_consumed[1][CREDIT_W-1:0];
    fork
      begin
        bit ticket_held = 1'b1;
        bit completion_held = 1'b1;
        while (ticket_held || completion_held) begin
          if (ticket_held && tkt_ready) begin
            ticket_cycle = cycle;
            ticket_transfer(flow);
            tkt_valid <= 1'b0;
            ticket_held = 1'b0;
          end
          if (completion_held && cpl_ready) begin
            completion_cycle = cycle;
            completion_transfer(bogus);
            cpl_valid <= 1'b0;
            completion_held = 1'b0;
          end
          @(posedge clk);
        end
      end
      begin
        axil_read(REG_STATUS, data, resp);
        if (data !== 32'h1 || resp !== RESP_OKAY)
          fail($sformatf("STATUS read in the first cycle after the soft reset got %h response %0d", data, resp));
      end
      begin
        @(posedge clk);
        crd_valid <= 1'b0;
      end
    join
    if (ticket_cycle != ready_cycle || completion_cycle != ready_cycle)
      fail($sformatf("ticket taken %0d and completion %0d cycles after the soft reset ended",
                     ticket_cycle - ready_cycle, completion_cycle - ready_cycle));
    if (soft_sent_late) fail("a descriptor or sync request left while the soft reset ran");
    soft_watch = 1'b0;
    parser_manual = 1'b0;
    cpl_manual = 1'b0;
    reg_expect(REG_CTRL, 32'h0, "CTRL.SOFT_RESET after the sweep");
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_INIT_DONE]) fail("IRQ_STATUS.INIT_DONE not set after the soft reset");
    reg_expect(REG_FREE_COUNT, 32'(DESCRIPTORS), "FREE_COUNT after the soft reset");

    note("configuration and tickets after the soft reset");
    table_read(TBL_GROUP_ADM, 3, word);
    if (word[COUNT_W-1:0] !== before_group[COUNT_W-1:0]) fail($sformatf("GROUP_ADM 3 reads %h, was %h", word, before_group));
    table_read(TBL_QUEUE_SCHED, queue, word);
    if (word !== before_sched) fail($sformatf("QUEUE_SCHED %0d reads %h, was %h", queue, word, before_sched));
    table_read(TBL_QUEUE, queue, word);
    if (word !== before_queue) fail($sformatf("QUEUE %0d reads %h, was %h", queue, word, before_queue));
    table_read(TBL_PORT_SHAPE, 3, word);
    if (word !== before_shape) fail($sformatf("PORT_SHAPE 3 reads %h, was %h", word, before_shape));
    table_read(TBL_PORT, 1, word);
    if (word[15:0] !== before_port[15:0]) fail($sformatf("PORT 1 limit reads %0d, was %0d", word[15:0], before_port[15:0]));
    foreach (parser_flows[index]) begin
      ref_flow state = order_model.get(parser_flows[index]);
      table_read(TBL_FLOW, parser_flows[index], word);
      if (word[27:16] !== state.next_ticket || word[43:32] !== state.serving)
        fail($sformatf("flow %0d next %0d serving %0d, expected next %0d serving %0d", parser_flows[index],
                       word[27:16], word[43:32], state.next_ticket, state.serving));
    end

    note("traffic after the soft reset");
    for (int port = 0; port < PORTS; port++) port_frozen[port] = 1'b0;
    pick_flows(16);
    parser_flows.push_back(flow);
    run_tickets(800);
    drain("after the soft reset");
    measure("soft_empty_picks", real'(empty_after_restart));
    if (empty_after_restart != 0)
      fail($sformatf("%0d picks came back empty after the soft reset", empty_after_restart));
    check_counters();
    check_pool();
  endtask

  // Soft reset at a quiet point, with the model following at the restart.
  // A flush asked while it runs must be refused.
  task automatic soft_reset_run(input string where, input int flush_queue = -1);
    logic [1:0] resp;
    note($sformatf("soft reset (%s)", where));
    soft_watch = 1'b1;
    soft_sent_late = 1'b0;
    restart_seen_cycle = -1;
    reg_write(REG_CTRL, 32'h1);
    reg_expect(REG_CTRL, 32'h1, "CTRL.SOFT_RESET while the soft reset runs");
    if (flush_queue >= 0) begin
      axil_write(REG_FLUSH, FLUSH_START | 32'(flush_queue), 4'hF, resp);
      if (resp !== RESP_SLVERR) fail("flush asked during the soft reset not refused");
    end
    `WAIT_FOR(restart_seen_cycle >= 0, 2000, "the restart")
    @(posedge clk);
    @(posedge clk);
    model_soft_reset();
    `WAIT_FOR(probe_datapath_ready, SWEEP_LIMIT + 200, "the end of the soft reset sweep")
    if (soft_sent_late) fail("a descriptor or sync request left while the soft reset ran");
    soft_watch = 1'b0;
    reg_expect(REG_CTRL, 32'h0, "CTRL.SOFT_RESET after the sweep");
  endtask

  // A quarantined queue is released by a soft reset and takes arrivals again
  task automatic test_soft_quarantine();
    int queues[$];
    int counts[$];
    int victim = 100;
    int position = 5;
    int entry;
    int logged[$];
    logic [31:0] audit;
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
    buf_model.quarantine(victim);
    read_log(REG_QUARANTINE_LOG, logged);
    if (logged.size() != 1 || logged[0] != victim)
      fail($sformatf("QUARANTINE_LOG holds %p, expected queue %0d", logged, victim));
    if (buf_model.length[victim] == 0) fail("the quarantined queue holds nothing for the soft reset to reclaim");

    // Arrivals at the quarantined queue are dropped until the soft reset
    for (int index = 0; index < 4; index++) desc_script_queue.push_back(victim);
    traffic_queues = queues[1:$];
    run_tickets(100);
    wait_completions_done();
    if (buf_model.cnt.drops[DROP_QUARANTINE] != 4)
      fail($sformatf("model counts %0d quarantine drops before the soft reset, expected 4",
                     buf_model.cnt.drops[DROP_QUARANTINE]));

    soft_reset_run("quarantined queue");
    table_read(TBL_QUEUE_STAT, victim, stat);
    if (stat !== buf_model.table_read(TBL_QUEUE_STAT, victim))
      fail($sformatf("QUEUE_STAT of the released queue reads %h, expected %h", stat,
                     buf_model.table_read(TBL_QUEUE_STAT, victim)));
    reg_read(REG_AUDIT_STATUS, audit);
    if (audit != 0) fail($sformatf("AUDIT_STATUS reads %h after the soft reset", audit));

    note("arrivals at the released queue");
    for (int index = 0; index < 10; index++) desc_script_queue.push_back(victim);
    run_tickets(300);
    drain("after the soft reset");
    if (buf_model.cnt.drops[DROP_QUARANTINE] != 4)
      fail($sformatf("model counts %0d quarantine drops, expected 4", buf_model.cnt.drops[DROP_QUARANTINE]));
    expect_ecc(0, 0, 0, 1);
    check_counters();
    check_pool();
  endtask

  // A soft reset ends a running flush
  task automatic test_soft_flush();
    int victim;
    int length = 1500;
    longint started;
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] flushed;
    start_block();
    traffic_defaults();
    pick_flows(64);
    latency_fixed = 30;
    engine_by_flow = 1'b1;
    hold_ports();
    victim = $urandom_range(QUEUES - 1, 0);
    for (int index = 0; index < length; index++) desc_script_queue.push_back(victim);
    note($sformatf("filling queue %0d with %0d descriptors", victim, length));
    run_tickets(length);
    wait_completions_done();

    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    flush_start(victim, started);
    model_flush_queue(victim);
    reg_read(REG_FLUSH, status);
    if (!status[31]) fail("the flush is not running when the soft reset is written");
    soft_reset_run("running flush", victim);
    model_flush_queue(-1);

    reg_read(REG_FLUSH, status);
    if (status[31]) fail("FLUSH still busy after the soft reset");
    reg_read(REG_IRQ_STATUS, status);
    if (status[IRQ_FLUSH_DONE]) fail("IRQ_STATUS.FLUSH_DONE set by a flush that the soft reset ended");
    reg_read(REG_FLUSH_COUNT, count);
    reg_read(REG_CNT_FLUSHED, flushed);
    measure("soft_flush_freed", real'(count));
    if (count == 0 || count >= length)
      fail($sformatf("FLUSH_COUNT reads %0d, expected a part of %0d", count, length));
    if (flushed != count) fail($sformatf("CNT_FLUSHED %0d and FLUSH_COUNT %0d differ", flushed, count));

    // The flush stops at a point set by timing, so the model takes the count
    // checked above, and the later checks show that the counter is kept
    buf_model.flushed = int'(count);
    reg_expect(REG_FREE_COUNT, 32'(DESCRIPTORS), "FREE_COUNT after the soft reset");
    reg_expect(REG_AUDIT_STATUS, 32'h0, "AUDIT_STATUS after the soft reset");

    note("traffic after the soft reset");
    open_ports(32);
    for (int index = 0; index < 20; index++) desc_script_queue.push_back(victim);
    run_tickets(400);
    drain("after the soft reset");
    check_counters();
    check_pool();
  endtask

  // A soft reset with tickets, completions and descriptors in flight
  task automatic test_soft_midflight();
    logic [31:0] late;
    logic [63:0] word;
    start_block();
    traffic_defaults();
    skip_percent = 5;
    pick_flows(32);
    for (int port = 0; port < PORTS; port += 3) port_frozen[port] = 1'b1;
    fork
      run_tickets(3000);
      begin
        wait_cycles($urandom_range(1500, 600));
        note($sformatf("soft reset with %0d completions waiting and %0d releases due", items_waiting,
                       pending_release));
        soft_watch = 1'b1;
        soft_sent_late = 1'b0;
        restart_seen_cycle = -1;
        drain_start_cycle = -1;
        reg_write(REG_CTRL, 32'h1);
        `WAIT_FOR(restart_seen_cycle >= 0, 2000, "the restart")
        measure("soft_drain_cycles", real'(restart_seen_cycle - drain_start_cycle));
        @(posedge clk);
        @(posedge clk);
        model_soft_reset();
        engines_soft_reset();
        `WAIT_FOR(probe_datapath_ready, SWEEP_LIMIT + 200, "the end of the soft reset sweep")
        if (soft_sent_late) fail("a descriptor or sync request left while the soft reset ran");
        soft_watch = 1'b0;
        for (int port = 0; port < PORTS; port++) port_frozen[port] = 1'b0;
      end
    join
    drain("after the soft reset");
    reg_read(REG_CNT_LATE, late);
    note($sformatf("%0d completions rejected as late", late));
    if (late == 0) fail("no completion of a ticket issued before the soft reset came late");
    foreach (parser_flows[index]) begin
      ref_flow state = order_model.get(parser_flows[index]);
      table_read(TBL_FLOW, parser_flows[index], word);
      if (word[27:16] !== state.next_ticket || word[43:32] !== state.serving)
        fail($sformatf("flow %0d next %0d serving %0d, expected next %0d serving %0d", parser_flows[index],
                       word[27:16], word[43:32], state.next_ticket, state.serving));
    end
    check_counters();
    check_pool();
  endtask
