  // ---------------------------------------------------------------------------
  // Layout switch

  // Bounds from the agreed scheduler scan time and the pick pipeline
  localparam int LAYOUT_SCAN_LIMIT = GROUPS + 16;
  localparam int LAYOUT_PICK_DRAIN = 64;
  localparam int LAYOUT_NOCHANGE_LIMIT = LAYOUT_SCAN_LIMIT + 16;

  // Layout that the running switch installs
  logic [PORT_W-1:0] layout_calendar[CALENDAR_SLOTS];
  int layout_limit[PORTS];
  logic [PORT_W-1:0] layout_group_port[];
  bit layout_affected[PORTS];
  bit layout_running = 1'b0;
  longint layout_quiet_from = 0;
  longint layout_installed_at = -1;
  int layout_installs = 0;
  longint layout_port_syncs[PORTS];
  bit layout_busy_seen = 1'b0;
  longint layout_busy_rise = 0;
  longint layout_busy_fall = 0;

  // Take the layout in force as the starting point of the next one
  task automatic layout_begin();
    layout_group_port = new[GROUPS];
    foreach (layout_calendar[slot]) layout_calendar[slot] = calendar[slot];
    foreach (layout_limit[port]) layout_limit[port] = port_limit[port];
    foreach (layout_group_port[group]) layout_group_port[group] = group_port[group];
    foreach (layout_port_syncs[port]) layout_port_syncs[port] = 0;
  endtask

  task automatic layout_set_slot(input int slot, input int port);
    table_write(TBL_LAYOUT_CAL, slot, 64'(port), 1'b0, "LAYOUT_CAL");
    layout_calendar[slot] = PORT_W'(port);
  endtask

  task automatic layout_set_limit(input int port, input int limit);
    table_write(TBL_LAYOUT_PORT, port, 64'(limit), 1'b0, "LAYOUT_PORT");
    layout_limit[port] = limit;
  endtask

  task automatic layout_set_group(input int group, input int port);
    table_write(TBL_LAYOUT_GRP, group, 64'(port), 1'b0, "LAYOUT_GRP");
    layout_group_port[group] = PORT_W'(port);
  endtask

  // Mark the ports that the specification names as affected
  function automatic int layout_find_affected();
    int count = 0;
    foreach (layout_affected[port]) layout_affected[port] = 1'b0;
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
      if (layout_calendar[slot] != calendar[slot]) begin
        if (int'(calendar[slot]) < PORTS) layout_affected[calendar[slot]] = 1'b1;
        if (int'(layout_calendar[slot]) < PORTS) layout_affected[layout_calendar[slot]] = 1'b1;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (layout_limit[port] != port_limit[port]) layout_affected[port] = 1'b1;
    end
    foreach (layout_group_port[group]) begin
      if (layout_group_port[group] != group_port[group]) begin
        layout_affected[group_port[group]] = 1'b1;
        layout_affected[layout_group_port[group]] = 1'b1;
      end
    end
    foreach (layout_affected[port]) count += layout_affected[port];
    return count;
  endfunction

  // Start a switch
  // The interval checks of the egress model stay off while it runs, because a
  // switch sends its own sync requests ahead of the interval.
  task automatic layout_start();
    int affected = layout_find_affected();
    note($sformatf("starting a layout switch, %0d ports affected", affected));
    resync_changed_at = cycle + 64'd1_000_000_000;
    layout_quiet_from = cycle + 64'd1_000_000_000;
    layout_running = 1'b1;
    table_write(TBL_LAYOUT, 0, 64'h1, 1'b0, "LAYOUT start");
    layout_quiet_from = cycle + LAYOUT_SCAN_LIMIT + LAYOUT_PICK_DRAIN;
  endtask

  // Poll LAYOUT until the switch has ended
  task automatic layout_wait_done(input longint limit, input int expected_count);
    logic [63:0] word;
    longint start = cycle;
    do begin
      table_read(TBL_LAYOUT, 0, word);
      if (cycle - start > limit) begin
        fail($sformatf("layout switch still busy after %0d cycles", cycle - start));
        break;
      end
    end while (word[0]);
    resync_changed_at = cycle;
    if (layout_running) fail("LAYOUT.busy reads 0 but the new layout was never installed");
    if (int'(word[63:32]) != expected_count)
      fail($sformatf("LAYOUT counts %0d switches, expected %0d", word[63:32], expected_count));
    note($sformatf("layout switch done, busy for %0d cycles", layout_busy_fall - layout_busy_rise));
  endtask

  // Check the active tables against the installed layout
  task automatic layout_check_tables(input string what);
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
      table_expect(TBL_CALENDAR, slot, 64'(calendar[slot]), 64'hF, {"CALENDAR ", what});
      table_expect(TBL_LAYOUT_CAL, slot, 64'(calendar[slot]), 64'hF, {"LAYOUT_CAL ", what});
    end
    for (int port = 0; port < PORTS; port++) begin
      table_expect(TBL_PORT, port, 64'(port_limit[port]), 64'hFFFF, {"PORT ", what});
      table_expect(TBL_LAYOUT_PORT, port, 64'(port_limit[port]), 64'hFFFF, {"LAYOUT_PORT ", what});
    end
  endtask

  // Watch the install, the stopped ports and the sync requests
  always @(posedge clk) begin
    if (!rst_n) begin
      layout_running = 1'b0;
      layout_busy_seen = 1'b0;
    end else begin
      if (probe_switch_busy && !layout_busy_seen) begin
        layout_busy_seen = 1'b1;
        layout_busy_rise = cycle;
      end else if (!probe_switch_busy && layout_busy_seen) begin
        layout_busy_seen = 1'b0;
        layout_busy_fall = cycle;
      end

      if (layout_running && deq_valid && layout_affected[deq_port] && cycle >= layout_quiet_from)
        fail($sformatf("port %0d sent during the layout switch after its picks were out", deq_port));
      if (layout_running && sync_valid) layout_port_syncs[sync_port]++;

      if (probe_switch_install) begin
        if (!layout_running) fail("layout installed with no switch started");
        for (int port = 0; port < PORTS; port++) begin
          automatic int outstanding = credit_outstanding(egress_received[port], block_consumed[port]);
          if (layout_affected[port] && outstanding != 0)
            fail($sformatf("port %0d had %0d descriptors outstanding at the install", port, outstanding));
        end
        foreach (calendar[slot]) calendar[slot] = layout_calendar[slot];
        for (int port = 0; port < PORTS; port++) begin
          port_limit[port] = layout_limit[port];
          if (layout_affected[port]) port_limit_relax_until[port] = 0;
        end
        foreach (group_port[group]) group_port[group] = layout_group_port[group];
        layout_installed_at = cycle;
        layout_installs++;
        layout_running = 1'b0;
      end
    end
  end

  // Egress and traffic knobs of the switch tests
  task automatic layout_knobs();
    random_traffic_knobs();
    resend_percent = 0;
    out_of_window_percent = 0;
    latency_max = 300;
    lost_percent = 0;
    answer_lost_percent = 0;
    consume_percent = 60;
    stall_toggle_permille = 4;
    pick_flows(32);
  endtask

  // Set up 4x100G with groups 0 to 31 spread over its ports
  task automatic layout_setup_4x100g(input int limit);
    note("layout 4x100G");
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) set_calendar(slot, slot % 4);
    for (int group = 0; group < 32; group++) set_group_sched(group, 1, group % 4);
    for (int port = 0; port < 4; port++) set_port_limit(port, limit);
    traffic_queues.delete();
    for (int index = 0; index < 128; index++) traffic_queues.push_back($urandom_range(32 * 16 - 1, 0));
  endtask

  // A switch that changes nothing, and the shadow tables outside a switch
  task automatic test_layout_nochange();
    longint sends_before;
    start_block();
    layout_knobs();
    for (int index = 0; index < 128; index++) traffic_queues.push_back($urandom_range(QUEUES - 1, 0));

    note("shadow tables after reset");
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++)
      table_expect(TBL_LAYOUT_CAL, slot, 64'(slot), 64'hF, "LAYOUT_CAL after reset");
    for (int port = 0; port < PORTS; port++)
      table_expect(TBL_LAYOUT_PORT, port, 64'd32, 64'hFFFF, "LAYOUT_PORT after reset");
    table_expect(TBL_LAYOUT, 0, 64'h0, '1, "LAYOUT after reset");

    note("CALENDAR and PORT writes outside a switch reach the shadow tables");
    set_calendar(5, 3);
    set_port_limit(2, 7);
    table_expect(TBL_LAYOUT_CAL, 5, 64'd3, 64'hF, "LAYOUT_CAL after a CALENDAR write");
    table_expect(TBL_LAYOUT_PORT, 2, 64'd7, 64'hFFFF, "LAYOUT_PORT after a PORT write");
    set_calendar(5, 5);
    table_write(TBL_LAYOUT_CAL, 9, 64'd2, 1'b0, "LAYOUT_CAL");
    table_write(TBL_LAYOUT_CAL, 9, 64'd9, 1'b0, "LAYOUT_CAL back");
    layout_check_tables("before the switch");

    fork
      run_tickets(3000);
      begin
        wait_cycles(2000);
        note("switch with nothing changed");
        layout_begin();
        sends_before = sends_seen;
        layout_start();
        layout_wait_done(2000, 1);
        measure("layout_nochange_busy_cycles", real'(layout_busy_fall - layout_busy_rise));
        if (layout_busy_fall - layout_busy_rise > LAYOUT_NOCHANGE_LIMIT)
          fail($sformatf("switch with nothing changed took %0d cycles", layout_busy_fall - layout_busy_rise));
        if (sends_seen == sends_before) fail("nothing was sent while the switch with nothing changed ran");
        table_write(TBL_LAYOUT, 0, 64'h0, 1'b0, "LAYOUT without start");
        table_expect(TBL_LAYOUT, 0, 64'h1_0000_0000, '1, "LAYOUT after a write without start");
      end
    join
    drain("switch with nothing changed");
    layout_check_tables("after the switch");
    check_counters();
  endtask

  // Refused writes while a switch waits for the credits of a held port
  task automatic test_layout_busy();
    longint sends_port1;
    longint held_since;
    longint repeat_bound;
    longint sends_port3;
    logic [63:0] word;
    start_block();
    layout_knobs();
    stall_toggle_permille = 0;
    reg_write(REG_RESYNC_INTERVAL, 200);
    layout_setup_4x100g(8);

    fork
      run_tickets(4000);
      begin
        wait_cycles(1500);
        note("hold port 2 and start a switch that changes its limit and slot 2");
        reg_write(REG_RESYNC_INTERVAL, 0);
        port_frozen[2] = 1'b1;
        layout_begin();
        layout_set_limit(2, 4);
        layout_set_slot(2, 0);
        wait_cycles(100);
        layout_start();
        held_since = cycle;
        table_expect(TBL_LAYOUT, 0, 64'h1, '1, "LAYOUT while port 2 holds its credits");

        note("writes while busy");
        table_write(TBL_CALENDAR, 7, pack_calendar(1), 1'b1, "CALENDAR while busy");
        table_write(TBL_PORT, 1, pack_port(9, '0, '0), 1'b1, "PORT with a new limit while busy");
        table_write(TBL_PORT, 1, pack_port(8, '0, '0), 1'b0, "PORT with the same limit while busy");
        table_write(TBL_LAYOUT_CAL, 3, 64'd1, 1'b1, "LAYOUT_CAL while busy");
        table_write(TBL_LAYOUT_PORT, 3, 64'd5, 1'b1, "LAYOUT_PORT while busy");
        table_write(TBL_LAYOUT, 0, 64'h1, 1'b1, "second start while busy");
        table_write(TBL_LAYOUT, 0, 64'h0, 1'b0, "LAYOUT without start while busy");
        begin
          logic [1:0] resp;
          axil_write(REG_CTRL, 32'h1, 4'hF, resp);
          if (resp !== RESP_SLVERR) fail("CTRL.SOFT_RESET while busy not refused");
          reg_expect(REG_CTRL, 32'h0, "CTRL after a refused soft reset");
        end
        table_expect(TBL_CALENDAR, 7, 64'd3, 64'hF, "CALENDAR after a refused write");
        table_expect(TBL_PORT, 1, 64'd8, 64'hFFFF, "PORT after a refused write");
        table_expect(TBL_LAYOUT_CAL, 3, 64'd3, 64'hF, "LAYOUT_CAL after a refused write");
        table_expect(TBL_LAYOUT_CAL, 2, 64'd0, 64'hF, "LAYOUT_CAL of the running switch");
        table_expect(TBL_LAYOUT_PORT, 3, 64'd8, 64'hFFFF, "LAYOUT_PORT after a refused write");
        table_expect(TBL_LAYOUT_PORT, 2, 64'd4, 64'hFFFF, "LAYOUT_PORT of the running switch");
        table_expect(TBL_LAYOUT, 0, 64'h1, '1, "LAYOUT after the refused writes");

        note("ports 1 and 3 keep sending");
        sends_port1 = port_sends[1];
        sends_port3 = port_sends[3];
        wait_cycles(600);
        if (port_sends[1] == sends_port1 || port_sends[3] == sends_port3)
          fail("an unaffected port sent nothing while the switch was busy");
        table_read(TBL_LAYOUT, 0, word);
        if (!word[0]) fail("switch ended while port 2 still held its credits");

        // Only the switch asks for syncs while the interval is off, one at once and
        // one more for every 1,024 cycles that a held port waits
        repeat_bound = 1 + (cycle - held_since) / 1024;
        if (layout_port_syncs[2] < 1 || layout_port_syncs[2] > repeat_bound)
          fail($sformatf("held port 2 got %0d sync requests from the switch, expected 1 to %0d",
                         layout_port_syncs[2], repeat_bound));
        if (layout_port_syncs[0] > repeat_bound)
          fail($sformatf("port 0 got %0d sync requests from the switch, expected at most %0d",
                         layout_port_syncs[0], repeat_bound));
        if (layout_port_syncs[1] != 0 || layout_port_syncs[3] != 0)
          fail("an unaffected port got a sync request with the interval off");

        note("release port 2 with every credit return lost");
        reg_write(REG_RESYNC_INTERVAL, 200);
        resync_changed_at = cycle + 64'd1_000_000_000;
        lost_percent = 100;
        answer_lost_percent = 30;
        port_frozen[2] = 1'b0;
        layout_wait_done(20000, 1);
        lost_percent = 0;
        answer_lost_percent = 0;
        measure("layout_busy_port2_syncs", real'(layout_port_syncs[2]));
        if (layout_port_syncs[2] < 2) fail("port 2 got no sync request after its returns were lost");
        layout_check_tables("after the switch");
      end
    join
    drain("switch with a held port");
    check_counters();
  endtask

  // Corner case (e): 4x100G to 1x400G while traffic drains, returns lost
  task automatic test_layout_switch();
    logic [63:0] word;
    longint leaving_syncs = 0;
    start_block();
    layout_knobs();
    lost_percent = 5;
    stall_toggle_permille = 10;
    reg_write(REG_RESYNC_INTERVAL, 200);
    layout_setup_4x100g(6);

    fork
      run_tickets(3000);
      begin
        wait_cycles(1500);
        note("shadow layout 1x400G");
        layout_begin();
        for (int slot = 0; slot < CALENDAR_SLOTS; slot++) if (slot % 4 != 0) layout_set_slot(slot, 0);
        layout_set_limit(0, 24);
        for (int group = 0; group < 32; group++) if (group % 4 != 0) layout_set_group(group, 0);
      end
    join

    note("switch to 1x400G while the queues drain, every credit return lost");
    parser_on = 1'b0;
    lost_percent = 100;
    answer_lost_percent = 30;
    layout_start();
    word = pack_group_sched(1, 5);
    word[51:32] = 20'(QUANTUM_MIN);
    table_write(TBL_GROUP_SCHED, 40, word, 1'b1, "GROUP_SCHED with a new port while busy");
    table_write(TBL_LAYOUT_GRP, 40, 64'd5, 1'b1, "LAYOUT_GRP while busy");
    layout_wait_done(40000, 1);
    lost_percent = 0;
    answer_lost_percent = 0;
    for (int port = 1; port < 4; port++) leaving_syncs += layout_port_syncs[port];
    measure("layout_switch_busy_cycles", real'(layout_busy_fall - layout_busy_rise));
    measure("layout_switch_leaving_port_syncs", real'(leaving_syncs));
    if (leaving_syncs == 0) fail("no leaving port got a sync request although every return was lost");

    layout_check_tables("after the switch to 1x400G");
    for (int group = 0; group < 32; group++) begin
      table_expect(TBL_GROUP_SCHED, group, 64'h0, 64'hF00, "GROUP_SCHED port after the switch");
      table_expect(TBL_LAYOUT_GRP, group, 64'h0, 64'hF, "LAYOUT_GRP after the switch");
    end
    drain("1x400G");
    check_counters();
  endtask

  // Reset while a switch waits for a held port
  task automatic test_layout_reset();
    start_block();
    layout_knobs();
    stall_toggle_permille = 0;
    layout_setup_4x100g(8);

    fork
      run_tickets(1500);
      begin
        wait_cycles(800);
        note("hold port 2 and start a switch");
        port_frozen[2] = 1'b1;
        layout_begin();
        layout_set_limit(2, 4);
        layout_set_slot(2, 0);
        wait_cycles(100);
        layout_start();
      end
    join
    wait_completions_done();
    table_expect(TBL_LAYOUT, 0, 64'h1, '1, "LAYOUT before the reset");

    note("reset while the switch waits for port 2");
    port_frozen[2] = 1'b0;
    start_block();
    resync_changed_at = cycle;
    table_expect(TBL_LAYOUT, 0, 64'h0, '1, "LAYOUT after a reset in mid-switch");
    layout_check_tables("after a reset in mid-switch");

    note("traffic and a switch after the reset");
    layout_knobs();
    for (int index = 0; index < 128; index++) traffic_queues.push_back($urandom_range(QUEUES - 1, 0));
    fork
      run_tickets(1500);
      begin
        wait_cycles(600);
        layout_begin();
        layout_set_limit(5, 12);
        layout_start();
        layout_wait_done(4000, 1);
      end
    join
    drain("after the reset");
    layout_check_tables("after the switch that followed the reset");
    check_counters();
  endtask
