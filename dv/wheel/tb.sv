// Calendar wheel testbench

module tb;
  import stm_pkg::*;
  import stm_ref_pkg::*;

  localparam int SMALL_NODES = 64;
  localparam int FULL_NODES = 4096;
  localparam int NODE_BITS = $clog2(FULL_NODES);
  localparam int SIZES = 4;
  localparam int SIZE_NODES[SIZES] = '{16, 64, 256, 4096};
  localparam int RESET_CYCLES = 8;
  localparam int INIT_LIMIT = 20000;
  localparam int QUIET_CYCLES = 300;

  // Clock, reset and size select
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int size_index = 1;
  logic [SIZES-1:0] size_clk;
  longint cycle = 0;

  always #1 clk = ~clk;

  always_comb begin
    for (int index = 0; index < SIZES; index++) size_clk[index] = clk & (size_index == index);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Free-running cycle count, started anywhere by the test
  longint time_now = 0;
  logic [31:0] now;

  always @(posedge clk) time_now <= time_now + 1;
  assign now = time_now[31:0];

  // RAM write refusals
  int unsigned ram_stall_percent = 0;

  bind stm_ram_1r1w stm_wheel_stall_probe u_stall_probe (.i_clk(i_clk));

  // Driven inputs
  logic park_valid = 1'b0;
  logic [NODE_BITS-1:0] park_node = '0;
  logic [31:0] park_due = '0;
  logic unlink_valid = 1'b0;
  logic [NODE_BITS-1:0] unlink_node = '0;
  logic return_ready = 1'b0;

  // Outputs of every size
  typedef struct packed {
    logic                 init_done;
    logic                 park_ready;
    logic                 unlink_ready;
    logic                 unlink_done;
    logic                 unlink_found;
    logic                 return_valid;
    logic [NODE_BITS-1:0] return_node;
  } dut_out_t;

  dut_out_t size_out[SIZES];
  dut_out_t dut;

  assign dut = size_out[size_index];

  // One wheel per size, clocked only while selected
  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int NODES = SIZE_NODES[size];
    localparam int BITS = $clog2(NODES);
    logic [BITS-1:0] return_node;

    assign size_out[size].return_node = NODE_BITS'(return_node);

    stm_wheel #(
        .NODES(NODES)
    ) u_wheel (
        .i_clk(size_clk[size]),
        .i_rst_n(rst_n),
        .i_now(now),
        .i_park_valid(park_valid),
        .i_park_node(park_node[BITS-1:0]),
        .i_park_due(park_due),
        .o_park_ready(size_out[size].park_ready),
        .i_unlink_valid(unlink_valid),
        .i_unlink_node(unlink_node[BITS-1:0]),
        .o_unlink_ready(size_out[size].unlink_ready),
        .o_unlink_done(size_out[size].unlink_done),
        .o_unlink_found(size_out[size].unlink_found),
        .o_return_valid(size_out[size].return_valid),
        .o_return_node(return_node),
        .i_return_ready(return_ready),
        .o_init_done(size_out[size].init_done)
    );
  end

  // Scripted requests, each presented from its time on
  typedef struct {
    int     node;
    longint due;
    longint at;
  } park_request_t;

  typedef struct {
    int     node;
    longint at;
  } unlink_request_t;

  // Outcome of the last park of a node
  typedef enum int {
    OUTCOME_NONE,
    OUTCOME_RETURNED,
    OUTCOME_FOUND
  } outcome_e;

  ref_wheel model;
  string test_name;
  int seed = 1;
  int nodes = SMALL_NODES;
  int errors = 0;
  string first_error = "";
  longint watchdog_limit = 400000;
  longint test_start = 0;
  int trace_node = -1;

  // Random stimulus settings
  int park_percent = 0;
  int unlink_percent = 0;
  int race_percent = 0;
  int ready_percent = 100;
  int ready_force = -1;
  int weight_past = 0;
  int weight_near = 1;
  int weight_fine = 0;
  int weight_coarse = 0;
  int weight_far = 0;
  int weight_window = 0;
  longint window_start = 0;
  longint window_span = 1;
  longint near_span = 1500;

  // Bench state
  park_request_t park_script[$];
  unlink_request_t unlink_script[$];
  int unlink_fifo[$];
  bit reserved[];
  outcome_e outcome[];
  longint returned_at[];
  bit race_ready_set = 1'b0;
  bit race_ready_value = 1'b0;
  longint unlinks_sent = 0;
  longint unlinks_skipped = 0;
  longint race_meets = 0;
  longint shown_not_taken = 0;

  // Lateness records
  bit lateness_check = 1'b0;
  bit lateness_record = 1'b1;
  longint time_base = 0;
  longint ready_low_count[$];
  longint return_log_time[$];
  longint return_log_slot[$];
  longint lateness_fine[$];
  longint lateness_coarse[$];
  longint lateness_past[$];
  longint last_return_time = 0;
  longint first_return_time = -1;
  longint returns_taken = 0;

  // Record a mismatch
  function automatic void note(input string message);
    if (message == "") return;
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (errors <= 20) $display("ERROR cycle %0d now %0d: %s", cycle, time_now, message);
  endfunction

  function automatic bit unlinkable(input int node);
    return model.is_parked(node) && !model.is_unlinking(node) && !model.is_owed(node);
  endfunction

  // Pick a node that is neither parked nor promised to a request
  function automatic int pick_idle();
    int start;
    for (int attempt = 0; attempt < 16; attempt++) begin
      int node = $urandom_range(nodes - 1, 0);
      if (!reserved[node] && !model.is_parked(node)) return node;
    end
    start = $urandom_range(nodes - 1, 0);
    for (int step = 0; step < nodes; step++) begin
      int node = (start + step) % nodes;
      if (!reserved[node] && !model.is_parked(node)) return node;
    end
    return -1;
  endfunction

  function automatic int pick_parked();
    for (int attempt = 0; attempt < 16; attempt++) begin
      int node = $urandom_range(nodes - 1, 0);
      if (unlinkable(node)) return node;
    end
    return -1;
  endfunction

  function automatic longint random_span(input longint low, input longint high);
    return low + longint'($urandom_range(32'(high - low), 0));
  endfunction

  // Due time of a random park, by the weights of the test
  function automatic longint random_due(input longint base);
    int total = weight_past + weight_near + weight_fine + weight_coarse + weight_far + weight_window;
    int draw = $urandom_range(total - 1, 0);
    if (draw < weight_past) return base - random_span(1, 5000);
    draw -= weight_past;
    if (draw < weight_near) return base + random_span(0, near_span);
    draw -= weight_near;
    if (draw < weight_fine) return base + random_span(0, WHEEL_FINE_SPAN - 1);
    draw -= weight_fine;
    if (draw < weight_coarse) return base + random_span(WHEEL_FINE_SPAN, 4 * WHEEL_FINE_SPAN);
    draw -= weight_coarse;
    if (draw < weight_far) return base + WHEEL_HORIZON - random_span(1, 3 * WHEEL_COARSE_CYCLES);
    return window_start + random_span(0, window_span - 1);
  endfunction

  function automatic void record_lateness(input longint lateness, input bit past, input bit coarse);
    if (past) lateness_past.push_back(lateness);
    else if (coarse) lateness_coarse.push_back(lateness);
    else lateness_fine.push_back(lateness);
  endfunction

  // Latest return of a node parked ahead of its slot: 4 cycles for each slot the
  // drain enters, one for each node returned ahead of it since its slot started,
  // and one for each cycle of ready low meanwhile
  function automatic longint return_bound(input longint slot_start, input longint now);
    longint ahead = 0;
    longint slots = 1;
    longint previous_slot = -1;
    longint stalled = 0;
    for (int index = return_log_time.size() - 1; index >= 0; index--) begin
      if (return_log_time[index] < slot_start) break;
      ahead++;
      if (return_log_slot[index] != previous_slot) slots++;
      previous_slot = return_log_slot[index];
    end
    if (slot_start >= time_base && now - time_base < ready_low_count.size())
      stalled = ready_low_count[now-time_base] - ready_low_count[slot_start-time_base];
    return 4 * slots + ahead + stalled;
  endfunction

  // Count the cycles of ready low
  always @(posedge clk) begin
    if (rst_n && model != null) begin
      if (ready_low_count.size() == 0) time_base = time_now;
      ready_low_count.push_back(
          ((ready_low_count.size() == 0) ? 0 : ready_low_count[$]) + (return_ready ? 0 : 1));
    end
  end

  // Check that no park waits, and how far the oldest parked slot lags the time
  bit park_rate_check = 1'b0;
  longint park_offers = 0;
  longint park_waits = 0;
  longint worst_lag = 0;

  always @(posedge clk) begin
    longint oldest;
    if (rst_n && park_rate_check && dut.init_done) begin
      if (park_valid) park_offers++;
      if (park_valid && !dut.park_ready) begin
        park_waits++;
        note($sformatf("park of node %0d waits with no unlink in flight", park_node));
      end
      if (model.slot_order.first(oldest) && wheel_fine_number(time_now) - oldest > worst_lag)
        worst_lag = wheel_fine_number(time_now) - oldest;
    end
  end

  // Aim parks at a cascade list in the cycles after it opens, and count the
  // cycles in which a close waits only for such a park
  bit cascade_race = 1'b0;
  int race_window = 160;
  longint close_holds = 0;
  longint race_parks = 0;

  always @(posedge clk) begin
    longint span;
    longint due;
    int node;
    bit trigger;
    if (rst_n && cascade_race && size_index == 2 && dut.init_done) begin
      if (g_size[2].u_wheel.cascade_load_r) race_window = 600;
      if (g_size[2].u_wheel.cascade_open_r && !g_size[2].u_wheel.cascade_load_r &&
          g_size[2].u_wheel.cascade_empty && !g_size[2].u_wheel.moves_in_flight &&
          g_size[2].u_wheel.cascade_bound)
        close_holds++;
      if (race_window > 0) begin
        race_window--;
        span = time_now / WHEEL_COARSE_CYCLES;
        if (g_size[2].u_wheel.cascade_list_r[11])
          due = span * WHEEL_COARSE_CYCLES + WHEEL_COARSE_CYCLES / 2 + random_span(
            0, WHEEL_COARSE_CYCLES / 2 - 1
          );
        else due = (span + 1) * WHEEL_COARSE_CYCLES + random_span(0, WHEEL_COARSE_CYCLES - 65);
        // Park more often while the last node of the open list is being moved
        trigger = g_size[2].u_wheel.cascade_empty && g_size[2].u_wheel.issue_move;
        node = pick_idle();
        if (node >= 0 && (trigger || $urandom_range(7, 0) == 0)) begin
          script_park(node, due, time_now);
          race_parks++;
        end
      end
    end
  end

  // Monitor and drive, once per cycle
  always @(posedge clk) begin
    bit park_taken;
    bit unlink_taken;
    bit return_taken;
    bit unlink_dropped;
    bit ready_next;
    int node;
    longint lateness;
    bit past;
    bit coarse;
    longint slot_start;
    park_request_t park_item;
    unlink_request_t unlink_item;

    if (!rst_n) begin
      park_valid   <= 1'b0;
      unlink_valid <= 1'b0;
      return_ready <= 1'b0;
    end else begin
      park_taken   = park_valid && dut.park_ready;
      unlink_taken = unlink_valid && dut.unlink_ready;
      return_taken = dut.return_valid && return_ready;

      // Take a park
      if (park_taken) begin
        note(model.park(int'(park_node), park_due, time_now));
        if (int'(park_node) == trace_node)
          $display(
              "trace: node %0d parked at %0d due %0d, %0d parked nodes due",
              trace_node,
              time_now,
              model.due_of(
                  trace_node
              ),
              model.due_by(
                  time_now
              )
          );
        reserved[park_node] = 1'b0;
        outcome[park_node]  = OUTCOME_NONE;
      end

      // Start an unlink
      if (unlink_taken) begin
        note(model.unlink_start(int'(unlink_node)));
        unlink_fifo.push_back(int'(unlink_node));
        unlinks_sent++;
        if (return_taken && dut.return_node == unlink_node) race_meets++;
      end

      // Check the shown node and take it when ready
      if (dut.return_valid) begin
        node = int'(dut.return_node);
        if (return_taken) begin
          if (node == trace_node) $display("trace: node %0d returned at %0d", node, time_now);
          past   = 1'b0;
          coarse = 1'b0;
          if (model.is_parked(node)) begin
            past   = model.entry[node].past_due;
            coarse = wheel_is_coarse(model.entry[node].due, model.entry[node].parked_at);
          end
          if (lateness_check && model.is_parked(
                  node
              ) && model.entry[node].parked_at < wheel_earliest(
                  model.entry[node].due
              )) begin
            slot_start = wheel_earliest(model.entry[node].due);
            if (time_now - slot_start > return_bound(slot_start, time_now))
              note($sformatf(
                   "node %0d returned %0d cycles after its slot start, bound %0d",
                   node,
                   time_now - slot_start,
                   return_bound(
                       slot_start, time_now
                   )
                   ));
          end
          if (model.is_parked(node)) begin
            return_log_time.push_back(time_now);
            return_log_slot.push_back(wheel_due_slot(model.entry[node].due));
          end
          note(model.return_node(node, time_now, lateness));
          if (lateness > 100 && trace_node == -2)
            $display(
                "trace: node %0d returned %0d cycles late at %0d, %0d parked nodes due",
                node,
                lateness,
                time_now,
                model.due_by(
                    time_now
                )
            );
          if (lateness_record) record_lateness(lateness, past, coarse);
          outcome[node] = OUTCOME_RETURNED;
          returned_at[node] = time_now;
          if (first_return_time < 0) first_return_time = time_now;
          last_return_time = time_now;
          returns_taken++;
        end else begin
          note(model.check_shown(node, time_now));
          shown_not_taken++;
        end
      end

      // Close unlinks in order
      if (dut.unlink_done) begin
        if (unlink_fifo.size() == 0) begin
          note("unlink done with no unlink in flight");
        end else begin
          node = unlink_fifo.pop_front();
          note(model.unlink_done(node, dut.unlink_found));
          if (dut.unlink_found) outcome[node] = OUTCOME_FOUND;
        end
      end

      // Present the next park, holding a park until it is taken
      if (!park_valid || park_taken) begin
        park_valid <= 1'b0;
        if (park_script.size() != 0) begin
          if (park_script[0].at <= time_now + 1) begin
            park_item = park_script.pop_front();
            park_valid <= 1'b1;
            park_node  <= NODE_BITS'(park_item.node);
            park_due   <= park_item.due[31:0];
          end
        end else if (park_percent != 0 && $urandom_range(99, 0) < park_percent) begin
          node = pick_idle();
          if (node >= 0) begin
            reserved[node] = 1'b1;
            park_valid <= 1'b1;
            park_node  <= NODE_BITS'(node);
            park_due   <= random_due(time_now + 1);
          end
        end
      end

      // Withdraw an unlink whose node has left the wheel meanwhile
      unlink_dropped = unlink_valid && !unlink_taken && !unlinkable(int'(unlink_node));
      race_ready_set = 1'b0;

      // Present the next unlink
      if (!unlink_valid || unlink_taken || unlink_dropped) begin
        unlink_valid <= 1'b0;
        if (unlink_script.size() != 0 && unlink_script[0].at <= time_now + 1) begin
          unlink_item = unlink_script.pop_front();
          if (unlinkable(unlink_item.node)) begin
            unlink_valid <= 1'b1;
            unlink_node  <= NODE_BITS'(unlink_item.node);
          end else begin
            unlinks_skipped++;
          end
        end else if (race_percent != 0 && dut.return_valid && !return_taken && unlinkable(
                int'(dut.return_node)
            ) && $urandom_range(
                99, 0
            ) < race_percent) begin
          unlink_valid <= 1'b1;
          unlink_node  <= dut.return_node;
          race_ready_set   = 1'b1;
          race_ready_value = $urandom_range(1, 0);
        end else if (unlink_percent != 0 && $urandom_range(99, 0) < unlink_percent) begin
          node = pick_parked();
          if (node >= 0) begin
            unlink_valid <= 1'b1;
            unlink_node  <= NODE_BITS'(node);
          end
        end
      end

      // Drive the return ready
      if (ready_force >= 0) ready_next = ready_force[0];
      else if (race_ready_set) ready_next = race_ready_value;
      else ready_next = $urandom_range(99, 0) < ready_percent;
      return_ready <= ready_next;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle - test_start > watchdog_limit) begin
      $display("watchdog: %0d cycles, %0d nodes still parked", watchdog_limit,
               model.parked_count());
      $display("TEST FAILED: watchdog after %0d cycles", watchdog_limit);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps

  task automatic wait_cycles(input longint count);
    repeat (count) @(negedge clk);
  endtask

  // Reset the selected instance and wait for its sweep
  task automatic reset_wheel();
    longint start;
    rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    rst_n = 1'b1;
    start = cycle;
    while (!dut.init_done) begin
      @(negedge clk);
      if (cycle - start > INIT_LIMIT) begin
        $display("TEST FAILED: no init done within %0d cycles", INIT_LIMIT);
        $finish;
      end
    end
    $display("sweep after reset took %0d cycles", cycle - start);
  endtask

  task automatic start_size(input int size_nodes, input longint start_time);
    size_index = -1;
    foreach (SIZE_NODES[index]) if (SIZE_NODES[index] == size_nodes) size_index = index;
    if (size_index < 0) begin
      $display("TEST FAILED: no wheel of %0d nodes in the bench", size_nodes);
      $finish;
    end
    nodes = size_nodes;
    model = new(nodes);
    reserved = new[nodes];
    outcome = new[nodes];
    returned_at = new[nodes];
    time_now = start_time;
    $display("%s: %0d nodes, seed %0d, cycle count starts at 0x%08h", test_name, nodes, seed,
             32'(start_time));
    reset_wheel();
  endtask

  task automatic start(input bit use_full, input longint start_time);
    start_size(use_full ? FULL_NODES : SMALL_NODES, start_time);
  endtask

  // Wait until a condition on the model holds, with a limit
  task automatic wait_parked_at_most(input int count, input longint limit);
    longint start = cycle;
    while (model.parked_count() > count || park_script.size() != 0 || park_valid) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        note($sformatf("%0d nodes still parked after %0d cycles", model.parked_count(), limit));
        return;
      end
    end
  endtask

  task automatic wait_scripts_done();
    while (park_script.size() != 0 || park_valid || unlink_script.size() != 0 || unlink_valid)
      @(negedge clk);
  endtask

  // Stop the random traffic, unlink what is left and check that the wheel falls quiet
  task automatic drain_and_check();
    longint start;
    park_percent = 0;
    unlink_percent = 0;
    race_percent = 0;
    ready_force = 1;
    wait_scripts_done();

    // Leave the unlink burst out of the lateness figures
    lateness_record = 1'b0;
    wait_cycles(64);

    // Look for nodes left behind the drain before unlinking the rest
    foreach (model.entry[node]) begin
      if (!model.entry[node].unlinking && !model.entry[node].owed && time_now - model.earliest_of(
              node
          ) > 4 * nodes + 4000)
        note($sformatf(
             "node %0d is %0d cycles past its earliest return and still parked",
             node,
             time_now - model.earliest_of(
                 node
             )
             ));
    end
    foreach (model.entry[node]) begin
      if (unlinkable(node)) unlink_script.push_back('{node: node, at: 0});
    end
    $display("draining: unlinking %0d parked nodes", unlink_script.size());
    start = cycle;
    while (model.parked_count() != 0 || unlink_fifo.size() != 0 || unlink_script.size() != 0 ||
           unlink_valid) begin
      @(negedge clk);
      if (cycle - start > 20000) break;
    end
    foreach (model.entry[node]) begin
      if (model.entry[node].owed)
        note($sformatf("node %0d: unlink not found, never returned", node));
      else note($sformatf("node %0d still parked after the drain", node));
    end
    if (unlink_fifo.size() != 0) note($sformatf("%0d unlinks never done", unlink_fifo.size()));
    wait_cycles(QUIET_CYCLES);
  endtask

  // Print one lateness distribution
  function automatic void measure(input string name, input longint values[$]);
    longint sorted[$];
    longint sum = 0;
    int buckets[6];
    if (values.size() == 0) begin
      $display("MEASURE lateness_%s count 0", name);
      return;
    end
    sorted = values;
    sorted.sort();
    foreach (sorted[index]) sum += sorted[index];
    foreach (buckets[index]) buckets[index] = 0;
    foreach (sorted[index]) begin
      if (sorted[index] < 0) buckets[0]++;
      else if (sorted[index] < 64) buckets[1]++;
      else if (sorted[index] < 128) buckets[2]++;
      else if (sorted[index] < 256) buckets[3]++;
      else if (sorted[index] < 1024) buckets[4]++;
      else buckets[5]++;
    end
    $display("MEASURE lateness_%s count %0d min %0d mean %0.1f median %0d p99 %0d max %0d", name,
             sorted.size(), sorted[0], real'(sum) / sorted.size(), sorted[sorted.size()/2],
             sorted[(sorted.size()*99)/100], sorted[sorted.size()-1]);
    $display(
        "MEASURE lateness_%s histogram <0:%0d 0-63:%0d 64-127:%0d 128-255:%0d 256-1023:%0d >=1024:%0d",
        name, buckets[0], buckets[1], buckets[2], buckets[3], buckets[4], buckets[5]);
  endfunction

  task automatic finish_test();
    measure("fine", lateness_fine);
    measure("coarse", lateness_coarse);
    measure("past_due", lateness_past);
    $display(
        "parks %0d (coarse %0d, due at park %0d), returns %0d, unlinks %0d found %0d missed %0d",
        model.parks, model.coarse_parks, model.past_parks, model.returns, unlinks_sent,
        model.unlinks_found, model.unlinks_missed);
    $display("unlinks meeting their return %0d, returns shown but not taken %0d", race_meets,
             shown_not_taken);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first at %s", errors, first_error);
    $finish;
  endtask

  // Report progress while a phase runs
  task automatic run_for(input longint count);
    longint step = (count >= 40000) ? 20000 : count;
    for (longint done = 0; done < count; done += step) begin
      wait_cycles((count - done < step) ? count - done : step);
      $display("cycle %0d: %0d parks, %0d returns, %0d unlinks found, %0d parked", cycle,
               model.parks, model.returns, model.unlinks_found, model.parked_count());
    end
  endtask

  function automatic void script_park(input int node, input longint due, input longint at = 0);
    reserved[node] = 1'b1;
    park_script.push_back('{node: node, due: due, at: at});
  endfunction

  function automatic longint slot_start_after(input longint time_value, input int slots);
    return wheel_fine_number(time_value) * WHEEL_FINE_CYCLES + longint'(slots) * WHEEL_FINE_CYCLES;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  // A few nodes in the fine wheel, returned in slot order
  task automatic test_smoke();
    longint base;
    start(1'b0, 64'h1000);
    base = time_now;
    for (int index = 0; index < 16; index++) begin
      script_park(index, base + 200 + 37 * (15 - index));
    end
    script_park(16, base - 10);
    script_park(17, base + 200 + 37 * 15);
    wait_parked_at_most(0, 4000);
    drain_and_check();
  endtask

  // Random parks over all horizons with unlinks and backpressure
  task automatic test_random(input int size_nodes, input longint cycles, input int stall);
    start_size(size_nodes, {$urandom(), $urandom()} & 64'h0000_0000_FFFF_FFFF);
    ram_stall_percent = stall;
    void'($value$plusargs("STALL=%d", ram_stall_percent));
    weight_past = 10;
    weight_near = 40;
    weight_fine = 30;
    weight_coarse = 8;
    weight_far = 6;
    park_percent = (size_nodes >= FULL_NODES) ? 60 : 35;
    unlink_percent = 4;
    race_percent = 20;
    ready_percent = 70;
    run_for(cycles);
    ready_percent = 100;
    park_percent  = 0;
    wait_cycles(2000);
    drain_and_check();
  endtask

  // Coarse parks whose slots come due within the run, and fine parks into the same slots later
  task automatic test_coarse(input longint start_time);
    longint fine_from;
    start(1'b0, start_time);
    window_start = time_now + WHEEL_FINE_SPAN + 6000;
    window_span = 30000;
    fine_from = window_start - WHEEL_FINE_SPAN + 2000;
    ram_stall_percent = 10;

    // Park the coarse set and a few nodes near the horizon
    for (int index = 0; index < 24; index++)
      script_park(index, window_start + random_span(0, window_span - 1));
    for (int index = 24; index < 28; index++)
      script_park(index, time_now + WHEEL_HORIZON - random_span(100, 3 * WHEEL_COARSE_CYCLES));
    $display("window of due times from %0d for %0d cycles, fine parks into it from %0d",
             window_start, window_span, fine_from);

    // Run short traffic on the other nodes, then join the window through the fine wheel
    weight_past   = 10;
    weight_near   = 90;
    park_percent  = 10;
    race_percent  = 10;
    ready_percent = 85;
    run_for(fine_from - time_now);
    weight_window = 4;
    run_for(window_start + window_span - time_now + 2000);
    park_percent  = 0;
    ready_percent = 100;
    wait_cycles(3000);
    if (model.coarse_parks < 24)
      note($sformatf("only %0d parks went to the coarse wheel", model.coarse_parks));
    if (lateness_coarse.size() == 0) note("no coarse park was returned");
    drain_and_check();
  endtask

  // Corner case: more nodes in a slot than one slot time drains
  task automatic test_overflow(input bit use_full);
    longint slot;
    int first_count;
    int second_count;
    longint carried = 0;
    longint burst_start;
    longint burst_returns;
    start(use_full, 64'h0000_7000);
    lateness_check = 1'b1;
    first_count = use_full ? 3000 : 40;
    second_count = use_full ? 1000 : 24;
    slot = slot_start_after(time_now, use_full ? 80 : 5);
    ready_percent = use_full ? 90 : 35;

    // Fill one slot and the next
    for (int index = 0; index < first_count; index++)
      script_park(index, slot + $urandom_range(63, 0));
    for (int index = 0; index < second_count; index++)
      script_park(first_count + index, slot + 64 + $urandom_range(63, 0));
    $display("parking %0d nodes in the slot at %0d and %0d in the next", first_count, slot,
             second_count);
    wait_parked_at_most(0, 40000);
    for (int index = 0; index < first_count; index++)
      if (returned_at[index] >= slot + 64) carried++;
    $display(
        "MEASURE overflow carried %0d of %0d nodes past their slot, last return %0d cycles after the slot start",
        carried, first_count, last_return_time - slot);
    if (carried == 0) note("the first slot drained within its own time, so nothing was carried");

    // Fill one slot with ready held high and measure the drain rate
    ready_force = 1;
    slot = slot_start_after(time_now, use_full ? 80 : 5);
    first_return_time = -1;
    burst_start = returns_taken;
    for (int index = 0; index < nodes; index++) script_park(index, slot + $urandom_range(7, 0));
    wait_parked_at_most(0, 40000);
    burst_returns = returns_taken - burst_start;
    $display("MEASURE overflow drain %0d nodes in %0d cycles from the first return", burst_returns,
             last_return_time - first_return_time + 1);
    drain_and_check();
  endtask

  // Unlinks swept across the cycle the node comes due, then unlinks that meet the shown node
  task automatic test_race();
    int switch_offset = 99;
    int node = 5;
    longint due;
    ready_force = 1;
    start(1'b0, 64'h00A0_0000);
    for (int offset = -6; offset <= 12; offset++) begin
      due = slot_start_after(time_now, 3) + 9;
      script_park(node, due);
      unlink_script.push_back('{node: node, at: wheel_earliest(due) + offset});
      wait_scripts_done();
      while (model.is_parked(node)) @(negedge clk);
      $display(
          "unlink at slot start %0d: %s", offset,
          (outcome[node] == OUTCOME_FOUND) ? "found" : (outcome[node] == OUTCOME_RETURNED) ? "returned" : "none");
      if (outcome[node] == OUTCOME_NONE) note($sformatf("unlink at %0d left no outcome", offset));
      if (outcome[node] == OUTCOME_RETURNED && switch_offset == 99) switch_offset = offset;
      if (outcome[node] == OUTCOME_FOUND && switch_offset != 99)
        note($sformatf(
             "unlink at %0d found the node after one at %0d lost it", offset, switch_offset));
    end
    $display("MEASURE race first unlink offset that loses to the return %0d", switch_offset);

    // Hold ready mostly low and meet the shown node with an unlink
    ready_force   = -1;
    ready_percent = 30;
    race_percent  = 100;
    weight_near   = 1;
    park_percent  = 20;
    run_for(6000);
    if (race_meets == 0) note("no unlink met a return in one cycle");
    drain_and_check();
  endtask

  // A park in every cycle across many slot advances while the drain falls behind
  task automatic test_park_rate(input int size_nodes, input longint cycles, input int ready,
                                input longint span);
    longint offers_before;
    longint start_cycle;
    start_size(size_nodes, {$urandom(), $urandom()} & 64'h0000_0000_FFFF_FFFF);
    weight_past = 30;
    weight_near = 70;
    near_span = span;
    park_percent = 100;
    ready_percent = ready;
    park_rate_check = 1'b1;
    start_cycle = cycle;
    run_for(cycles);
    offers_before = park_offers;
    park_percent  = 0;
    wait_scripts_done();
    park_rate_check = 1'b0;
    $display(
        "MEASURE park_rate %0d parks offered in %0d cycles, %0d waited, oldest parked slot up to %0d slots behind",
        offers_before, cycle - start_cycle, park_waits, worst_lag);
    if (offers_before < cycles - 8)
      note($sformatf("parks offered in only %0d of %0d cycles", offers_before, cycles));
    if (worst_lag < 2) note("the drain never fell two slots behind");
    ready_percent = 100;
    wait_cycles(2000);
    drain_and_check();
  endtask

  // Parks aimed at each cascade list just after it opens, across eight half spans
  task automatic test_cascade_race();
    start_size(256, 64'h0005_0000 + WHEEL_COARSE_CYCLES / 2 - 3000);
    weight_past   = 1;
    weight_near   = 12;
    weight_coarse = 1;
    park_percent  = 2;
    ready_percent = 90;
    cascade_race  = 1'b1;
    run_for(8 * WHEEL_COARSE_CYCLES / 2);
    cascade_race = 1'b0;
    $display(
        "MEASURE cascade_race %0d parks aimed at open cascade lists, %0d cycles of a close waiting for one",
        race_parks, close_holds);
    if (close_holds == 0) note("no cascade close waited for a park on its way");
    ready_percent = 100;
    park_percent  = 0;
    wait_cycles(2000);
    drain_and_check();
  endtask

  // Parks due at the start of a slot and made in that cycle, held in the
  // operation queue past the end of their slot by runs of refused writes
  task automatic test_stall_burst();
    longint slot;
    int node;
    start(1'b0, 64'h0030_0000);
    ready_force = 1;
    for (int round = 0; round < 40; round++) begin
      slot = slot_start_after(time_now, 2);
      for (int index = 0; index < 4; index++) begin
        node = pick_idle();
        if (node >= 0) script_park(node, slot + 64 + $urandom_range(63, 0), slot - 40);
      end
      while (time_now < slot - 10) @(negedge clk);
      ram_stall_percent = 100;

      // Fill the write queues to their hold level, then park due now
      for (int index = 0; index < 5; index++) begin
        node = pick_idle();
        if (node >= 0) script_park(node, slot + 128 + $urandom_range(63, 0), slot - 8 + index);
      end
      node = pick_idle();
      if (node >= 0) script_park(node, slot, slot);
      while (time_now < slot + 100) @(negedge clk);
      ram_stall_percent = 0;
      wait_parked_at_most(0, 2000);
    end
    drain_and_check();
  endtask

  // Parks into the slot that is draining, at every cycle of the slot, behind a node of the next slot
  task automatic test_current_slot();
    longint slot;
    longint worst = 0;
    start(1'b0, 64'h0040_0000);
    ready_force = 1;
    for (int offset = 0; offset < WHEEL_FINE_CYCLES; offset++) begin
      slot = slot_start_after(time_now, 2);
      script_park(1, slot + WHEEL_FINE_CYCLES + 3);
      wait_scripts_done();
      while (time_now < slot + offset - 1) @(negedge clk);
      script_park(2, slot + 63);
      script_park(3, slot - 200);
      wait_parked_at_most(0, 1000);
      if (returned_at[2] - (slot + offset) > worst) worst = returned_at[2] - (slot + offset);
      if (returned_at[2] >= slot + WHEEL_FINE_CYCLES)
        $display(
            "park at slot offset %0d: returned %0d cycles after the slot ends",
            offset,
            returned_at[2] - slot - WHEEL_FINE_CYCLES
        );
    end
    $display("MEASURE current_slot worst return %0d cycles after the park", worst);
    drain_and_check();
  endtask

  // Lateness in an uncongested wheel against the documented bound
  task automatic test_lateness(input int size_nodes);
    start_size(size_nodes, 64'h0123_4000);
    lateness_check = 1'b1;
    ready_force = 1;
    weight_past = 10;
    weight_near = 60;
    weight_fine = 30;
    park_percent = 4;
    run_for((size_nodes >= FULL_NODES) ? 80000 : 40000);
    park_percent = 0;
    wait_cycles(2000);
    lateness_check = 1'b0;
    drain_and_check();
  endtask

  // Reset in mid-traffic, a park in the first cycle after it, then traffic again
  task automatic test_reset();
    longint due;
    start(1'b0, 64'h0000_3F00);
    weight_past = 10;
    weight_near = 80;
    weight_fine = 10;
    park_percent = 40;
    ready_percent = 60;
    unlink_percent = 3;
    run_for(3000);
    park_percent = 0;
    unlink_percent = 0;
    rst_n = 1'b0;
    $display("reset with %0d nodes parked", model.parked_count());
    wait_cycles(RESET_CYCLES);
    model.clear();
    park_script.delete();
    unlink_script.delete();
    unlink_fifo.delete();
    foreach (reserved[node]) reserved[node] = 1'b0;
    due = time_now + 300;
    script_park(3, due);
    rst_n = 1'b1;
    while (!dut.init_done) @(negedge clk);
    $display("sweep done at cycle %0d", cycle);
    wait_parked_at_most(0, 5000);
    park_percent = 40;
    run_for(4000);
    drain_and_check();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TRACE_NODE=%d", trace_node));
    void'($urandom(seed));
    model = new(SMALL_NODES);

    case (test_name)
      "smoke": test_smoke();
      "random": test_random(SMALL_NODES, 30000, 0);
      "stall": test_random(SMALL_NODES, 30000, 40);
      "random_16": test_random(16, 30000, 0);
      "random_256": test_random(256, 30000, 10);
      "lateness_256": test_lateness(256);
      "park_rate": test_park_rate(FULL_NODES, 10000, 70, 1500);
      "park_rate_256": test_park_rate(256, 1500, 97, 64);
      "stall_burst": test_stall_burst();
      "cascade_race": test_cascade_race();
      "coarse": test_coarse(64'h0004_0000 - 3000);
      "wrap": test_coarse(64'h1_0000_0000 - WHEEL_FINE_SPAN - 4000);
      "overflow": test_overflow(1'b0);
      "race": test_race();
      "lateness": test_lateness(SMALL_NODES);
      "current_slot": test_current_slot();
      "reset": test_reset();
      "full_random": test_random(FULL_NODES, 20000, 10);
      "full_overflow": test_overflow(1'b1);
      "full_lateness": test_lateness(FULL_NODES);
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    finish_test();
  end

endmodule
