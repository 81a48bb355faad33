  // ---------------------------------------------------------------------------
  // Ticket requests for different flows of one bank

  localparam int BANK_RATE_WINDOW = 4000;
  localparam int BANK_RATE_FLOWS_MIN = 8;
  localparam int BANK_RATE_FLOWS_MAX = 32;
  localparam int BANK_RATE_SCRIPT = 8;
  localparam int BANK_RATE_LAG = 4;
  localparam int BANK_RATE_SHOWN = 5;

  // Requests, releases and ready as the watch counts them from the ports. Every flow of
  // the test is ordered and no ticket is skipped, so the requests taken less the
  // releases bound the ROB entries in use and claimed from above. The releases are
  // taken four cycles late, so a ROB entry that is freed a few cycles after its
  // descriptor leaves still counts as in use.
  bit bank_rate_stream = 1'b0;
  bit bank_rate_watch = 1'b0;
  int bank_rate_flows[$];
  int bank_rate_turn = 0;
  longint bank_rate_start = -1;
  longint bank_rate_offered = 0;
  longint bank_rate_transfers = 0;
  longint bank_rate_window_transfers = 0;
  longint bank_rate_idle = 0;
  longint bank_rate_released = 0;
  longint bank_rate_released_at[$];
  longint bank_rate_bound_worst = 0;
  longint bank_rate_ready_low = 0;
  longint bank_rate_unexplained = 0;
  longint bank_rate_low_run = 0;
  longint bank_rate_low_longest = 0;
  longint bank_rate_first_low = -1;
  longint bank_rate_same_flow = 0;
  longint bank_rate_table_allowance = 0;
  longint bank_rate_table_commands = 0;
  longint bank_rate_last_waited = -10;
  int bank_rate_waited_before = 0;
  int bank_rate_last_flow = -1;
  longint bank_rate_compared = 0;
  longint bank_rate_mismatches = 0;

  // Keep the parser's script topped up with the flows in turn
  always @(posedge clk) begin
    if (rst_n && bank_rate_stream) begin
      while (parser_script.size() < BANK_RATE_SCRIPT) begin
        parser_script.push_back(bank_rate_flows[bank_rate_turn]);
        bank_rate_turn = (bank_rate_turn + 1) % bank_rate_flows.size();
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && bank_rate_watch) begin
      longint bound;
      bit explained;

      // Open the window at the first offered request
      if (bank_rate_start < 0 && tkt_valid) bank_rate_start = cycle;

      // Count the table commands, each of which may take ready away for one cycle
      if (axil_awvalid && axil_awready && axil_awaddr == REG_TBL_CMD) begin
        bank_rate_table_commands++;
        bank_rate_table_allowance++;
      end

      // Note the responses that came after a wait
      if (waited_responses != bank_rate_waited_before) begin
        bank_rate_waited_before = waited_responses;
        bank_rate_last_waited = cycle;
      end

      // Count releases, taken a few cycles late
      if (enq_valid && enq_ready) bank_rate_released++;
      bank_rate_released_at.push_back(bank_rate_released);
      if (bank_rate_released_at.size() > BANK_RATE_LAG + 1) void'(bank_rate_released_at.pop_front());
      bound = bank_rate_transfers - bank_rate_released_at[0];
      if (bound > bank_rate_bound_worst) bank_rate_bound_worst = bound;

      // Check ready against the specified reasons
      if (bank_rate_start >= 0 && cycle < bank_rate_start + BANK_RATE_WINDOW) begin
        if (tkt_valid) bank_rate_offered++;
        else bank_rate_idle++;
        if (tkt_ready !== 1'b1) begin
          bank_rate_ready_low++;
          if (bank_rate_first_low < 0) bank_rate_first_low = cycle - bank_rate_start;
          explained = 1'b0;
          if (first_ready_cycle < 0 || cycle <= first_ready_cycle) explained = 1'b1;
          if (longint'(ROB_ENTRIES) - bound < 4) explained = 1'b1;
          if (deferred_count != 0 || cycle <= bank_rate_last_waited + 1) explained = 1'b1;
          if (!explained && bank_rate_table_allowance > 0) begin
            bank_rate_table_allowance--;
            explained = 1'b1;
          end
          if (!explained) begin
            bank_rate_unexplained++;
            bank_rate_low_run++;
            if (bank_rate_low_run > bank_rate_low_longest) bank_rate_low_longest = bank_rate_low_run;
            if (bank_rate_unexplained <= BANK_RATE_SHOWN)
              fail($sformatf("o_tkt_ready low %0d cycles into the window with no request waiting, no table command and at most %0d of %0d ROB entries in use, expected high",
                             cycle - bank_rate_start, bound, ROB_ENTRIES));
          end
        end else begin
          bank_rate_low_run = 0;
        end
      end

      // Count transfers, and check that consecutive requests name different flows
      if (tkt_valid && tkt_ready === 1'b1) begin
        bank_rate_transfers++;
        if (bank_rate_start >= 0 && cycle < bank_rate_start + BANK_RATE_WINDOW) bank_rate_window_transfers++;
        if (int'(tkt_flow) == bank_rate_last_flow) bank_rate_same_flow++;
        bank_rate_last_flow = int'(tkt_flow);
      end
    end
  end

  // Compare the watch's own count of outstanding tickets with the model's, once both
  // have taken the transfers and releases of the rising edge
  always @(negedge clk) begin
    if (rst_n && bank_rate_watch) begin
      automatic longint own = bank_rate_transfers - bank_rate_released;
      bank_rate_compared++;
      if (own != longint'(order_model.total_outstanding())) begin
        bank_rate_mismatches++;
        if (bank_rate_mismatches <= BANK_RATE_SHOWN)
          fail($sformatf("%0d tickets outstanding by the ready watch, %0d in the model", own,
                         order_model.total_outstanding()));
      end
    end
  end

  // Flows whose three nibbles XOR to one value, so they share a bank of the per-flow RAMs
  // on the macro mapping
  function automatic void bank_rate_pick(input int count, output int value);
    int candidates[$];
    value = $urandom_range(15, 0);
    for (int flow = 0; flow < FLOWS; flow++)
      if (((flow >> 8) ^ (flow >> 4) ^ flow) % 16 == value) candidates.push_back(flow);
    candidates.shuffle();
    bank_rate_flows.delete();
    repeat (count) bank_rate_flows.push_back(candidates.pop_front());
  endfunction

  // A request every cycle for 8 to 32 flows of one bank in turn, each ticket completed 4
  // cycles after its response
  task automatic test_ticket_bank_rate();
    int count;
    int value;
    int unsigned first_pointer;
    longint start_releases;
    longint released;
    real rate;
    string listing = "";
    watchdog_cycles = 60000;
    start_block();
    traffic_defaults();

    note("TIMEOUT 0");
    reg_write(REG_TIMEOUT, 32'h0);

    // Complete every ticket 4 cycles after its response, 2 of them in the engines' wheel
    latency_fixed = 2;
    engine_by_flow = 1'b1;

    count = $urandom_range(BANK_RATE_FLOWS_MAX, BANK_RATE_FLOWS_MIN);
    bank_rate_pick(count, value);
    foreach (bank_rate_flows[index]) listing = {listing, $sformatf(" %03h", bank_rate_flows[index])};
    note($sformatf("%0d flows whose nibbles XOR to %0h:%s", count, value, listing));
    if (order_model.total_outstanding() != 0)
      fail($sformatf("%0d tickets outstanding in the model before the requests, expected 0",
                     order_model.total_outstanding()));

    // Run the window from the first offered request
    note($sformatf("%0d cycles of requests", BANK_RATE_WINDOW));
    first_pointer = next_pointer;
    start_releases = releases_seen;
    bank_rate_turn = 0;
    bank_rate_start = -1;
    bank_rate_watch = 1'b1;
    bank_rate_stream = 1'b1;
    `WAIT_FOR(bank_rate_start >= 0, 100, "the first request")
    for (int quarter = 1; quarter <= 4; quarter++) begin
      while (cycle < bank_rate_start + quarter * BANK_RATE_WINDOW / 4) @(posedge clk);
      note($sformatf("window %0d%%: %0d requests, %0d releases, ready low %0d cycles, ROB bound up to %0d",
                     25 * quarter, bank_rate_window_transfers, releases_seen - start_releases, bank_rate_ready_low,
                     bank_rate_bound_worst));
    end
    @(posedge clk);
    bank_rate_stream = 1'b0;

    rate = real'(bank_rate_window_transfers) / real'(BANK_RATE_WINDOW);
    measure("bank_rate_flows", real'(count));
    measure("bank_rate_requests_per_cycle", rate);
    measure("bank_rate_ready_low_cycles", real'(bank_rate_ready_low));
    measure("bank_rate_ready_low_unexplained", real'(bank_rate_unexplained));
    measure("bank_rate_ready_low_longest", real'(bank_rate_low_longest));
    measure("bank_rate_first_low_cycle", real'(bank_rate_first_low));
    measure("bank_rate_rob_bound_worst", real'(bank_rate_bound_worst));
    if (rate < FULL_RATE_MIN)
      fail($sformatf("%0.4f ticket requests per cycle over %0d cycles, expected at least %0.3f", rate,
                     BANK_RATE_WINDOW, FULL_RATE_MIN));

    // The stimulus held: a request offered in every cycle, never the same flow twice in a row
    if (bank_rate_idle != 0 || bank_rate_offered != BANK_RATE_WINDOW)
      fail($sformatf("requests offered in %0d of %0d cycles, expected every cycle", bank_rate_offered,
                     BANK_RATE_WINDOW));
    if (bank_rate_same_flow != 0)
      fail($sformatf("%0d requests named the flow of the request before", bank_rate_same_flow));
    if (bank_rate_table_commands != 0)
      fail($sformatf("%0d table commands during the window, expected none", bank_rate_table_commands));

    // Drain, then account for every ticket
    drain("requests for one bank");
    bank_rate_watch = 1'b0;
    measure("bank_rate_outstanding_compared_cycles", real'(bank_rate_compared));
    if (bank_rate_compared < BANK_RATE_WINDOW)
      fail($sformatf("outstanding tickets compared with the model in %0d cycles, expected at least %0d",
                     bank_rate_compared, BANK_RATE_WINDOW));
    if (bank_rate_released != bank_rate_transfers || releases_seen - start_releases != bank_rate_transfers)
      fail($sformatf("%0d releases by the watch and %0d by the scoreboard for %0d tickets", bank_rate_released,
                     releases_seen - start_releases, bank_rate_transfers));
    if (order_model.total_outstanding() != 0)
      fail($sformatf("%0d tickets outstanding in the model after the drain", order_model.total_outstanding()));

    // Check each descriptor: completed, released once in ticket order (by the scoreboard), sent
    released = 0;
    for (int unsigned pointer = first_pointer; pointer < next_pointer; pointer++) begin
      if (!packet.exists(pointer)) continue;
      if (!packet[pointer].completed || !packet[pointer].released || !packet[pointer].sent) begin
        fail($sformatf("flow %03h ticket %0d (pointer %0d): completed %0b, released %0b, sent %0b, expected all",
                       packet[pointer].flow, packet[pointer].ticket, pointer, packet[pointer].completed,
                       packet[pointer].released, packet[pointer].sent));
        break;
      end
      released++;
    end
    if (released != bank_rate_transfers)
      fail($sformatf("%0d descriptors released and sent for %0d tickets", released, bank_rate_transfers));
    check_counters();
    check_pool();
  endtask
