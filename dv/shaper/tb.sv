// Shaper testbench

module tb;
  import stm_pkg::*;
  import stm_ref_pkg::*;

  localparam int PORT_NODES = PORTS_MAX;
  localparam int GROUP_NODES = GROUPS_MAX;
  localparam int QUEUE_NODES = QUEUES_MAX;
  localparam int NODE_BITS = $clog2(QUEUE_NODES);
  localparam int INIT_LIMIT = 20000;
  localparam int RESET_CYCLES = 6;

  // Timing of the unit as its design notes give it
  localparam int WRITE_BACK = 9;
  localparam int FOLD_SPAN = WRITE_BACK - 1;
  localparam int COMMIT_AFTER_READ = 13;
  localparam int COMMIT_TO_ACK = 2;

  // Sizes under test
  typedef enum int {
    SIZE_PORT,
    SIZE_GROUP,
    SIZE_QUEUE
  } size_e;

  // Clock, reset and size select
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  size_e size = SIZE_PORT;
  logic clk_port;
  logic clk_group;
  logic clk_queue;
  longint cycle = 0;
  longint now_base = 0;
  logic [TIME_W-1:0] now;

  always #1 clk = ~clk;
  assign clk_port  = clk & (size == SIZE_PORT);
  assign clk_group = clk & (size == SIZE_GROUP);
  assign clk_queue = clk & (size == SIZE_QUEUE);

  always @(posedge clk) cycle <= cycle + 1;
  assign now = TIME_W'(now_base + cycle);

  // Driven inputs
  logic charge_valid = 1'b0;
  logic [NODE_BITS-1:0] charge_node = '0;
  logic [LEN_W-1:0] charge_len = '0;
  logic charge_green = 1'b0;
  logic eval_ready = 1'b0;
  stm_cfg_req_t cfg_req = '0;

  // Outputs of every size
  typedef struct packed {
    logic                 init_done;
    logic                 land_valid;
    logic [NODE_BITS-1:0] land_node;
    logic [BUDGET_W-1:0]  land_budget;
    logic                 land_green;
    logic [TIME_W-1:0]    land_due;
    logic                 eval_valid;
    logic [NODE_BITS-1:0] eval_node;
    logic [BUDGET_W-1:0]  eval_budget;
    logic                 eval_green;
    logic [TIME_W-1:0]    eval_due;
    stm_cfg_rsp_t         cfg_rsp;
  } dut_out_t;

  dut_out_t port_out;
  dut_out_t group_out;
  dut_out_t queue_out;
  dut_out_t dut;
  logic [3:0] port_land_node;
  logic [3:0] port_eval_node;
  logic [7:0] group_land_node;
  logic [7:0] group_eval_node;

  assign port_out.land_node = NODE_BITS'(port_land_node);
  assign port_out.eval_node = NODE_BITS'(port_eval_node);
  assign group_out.land_node = NODE_BITS'(group_land_node);
  assign group_out.eval_node = NODE_BITS'(group_eval_node);
  assign dut = (size == SIZE_PORT) ? port_out : (size == SIZE_GROUP) ? group_out : queue_out;

  stm_shaper #(
      .NODES   (PORT_NODES),
      .TABLE_ID(TBL_PORT_SHAPE)
  ) u_port (
      .i_clk         (clk_port),
      .i_rst_n       (rst_n),
      .i_restart     (1'b0),
      .o_init_done   (port_out.init_done),
      .i_now         (now),
      .i_charge_valid(charge_valid),
      .i_charge_node (charge_node[3:0]),
      .i_charge_len  (charge_len),
      .i_charge_green(charge_green),
      .o_land_valid  (port_out.land_valid),
      .o_land_node   (port_land_node),
      .o_land_budget (port_out.land_budget),
      .o_land_green  (port_out.land_green),
      .o_land_due    (port_out.land_due),
      .o_eval_valid  (port_out.eval_valid),
      .o_eval_node   (port_eval_node),
      .o_eval_budget (port_out.eval_budget),
      .o_eval_green  (port_out.eval_green),
      .o_eval_due    (port_out.eval_due),
      .i_eval_ready  (eval_ready),
      .i_cfg_req     (cfg_req),
      .o_cfg_rsp     (port_out.cfg_rsp)
  );

  stm_shaper #(
      .NODES   (GROUP_NODES),
      .TABLE_ID(TBL_GROUP_SHAPE)
  ) u_group (
      .i_clk         (clk_group),
      .i_rst_n       (rst_n),
      .i_restart     (1'b0),
      .o_init_done   (group_out.init_done),
      .i_now         (now),
      .i_charge_valid(charge_valid),
      .i_charge_node (charge_node[7:0]),
      .i_charge_len  (charge_len),
      .i_charge_green(charge_green),
      .o_land_valid  (group_out.land_valid),
      .o_land_node   (group_land_node),
      .o_land_budget (group_out.land_budget),
      .o_land_green  (group_out.land_green),
      .o_land_due    (group_out.land_due),
      .o_eval_valid  (group_out.eval_valid),
      .o_eval_node   (group_eval_node),
      .o_eval_budget (group_out.eval_budget),
      .o_eval_green  (group_out.eval_green),
      .o_eval_due    (group_out.eval_due),
      .i_eval_ready  (eval_ready),
      .i_cfg_req     (cfg_req),
      .o_cfg_rsp     (group_out.cfg_rsp)
  );

  stm_shaper #(
      .NODES   (QUEUE_NODES),
      .TABLE_ID(TBL_QUEUE_SHAPE)
  ) u_queue (
      .i_clk         (clk_queue),
      .i_rst_n       (rst_n),
      .i_restart     (1'b0),
      .o_init_done   (queue_out.init_done),
      .i_now         (now),
      .i_charge_valid(charge_valid),
      .i_charge_node (charge_node),
      .i_charge_len  (charge_len),
      .i_charge_green(charge_green),
      .o_land_valid  (queue_out.land_valid),
      .o_land_node   (queue_out.land_node),
      .o_land_budget (queue_out.land_budget),
      .o_land_green  (queue_out.land_green),
      .o_land_due    (queue_out.land_due),
      .o_eval_valid  (queue_out.eval_valid),
      .o_eval_node   (queue_out.eval_node),
      .o_eval_budget (queue_out.eval_budget),
      .o_eval_green  (queue_out.eval_green),
      .o_eval_due    (queue_out.eval_due),
      .i_eval_ready  (eval_ready),
      .i_cfg_req     (cfg_req),
      .o_cfg_rsp     (queue_out.cfg_rsp)
  );

  // ---------------------------------------------------------------------------
  // Node model

  // Settings in force from a cycle on, with the tokens they start from
  class shape_commit;
    longint cycle;
    longint time_value;
    longint base_committed;
    longint base_peak;
    longint committed_rate;
    longint committed_burst;
    longint peak_rate;
    longint peak_burst;
  endclass

  // One charge and what it should land with
  class shape_op;
    int node;
    longint cycle;
    longint time_value;
    int len;
    bit green_in;
    bit done;
    longint committed;
    longint peak;
    int budget;
    bit green;
    longint due;
    longint due_from;
  endclass

  class shape_node;
    shape_op ops[$];
    shape_commit commits[$];

    function new();
      shape_commit first = new();
      first.cycle = -1000000;
      first.time_value = 0;
      first.base_committed = 0;
      first.base_peak = 0;
      first.committed_rate = 0;
      first.committed_burst = 0;
      first.peak_rate = 0;
      first.peak_burst = 0;
      commits.push_back(first);
    endfunction

    function automatic shape_commit commit_at(input longint at_cycle);
      for (int i = commits.size() - 1; i >= 0; i--) begin
        if (commits[i].cycle <= at_cycle) return commits[i];
      end
      return commits[0];
    endfunction

    // Last charge written back before a read in the given cycle
    function automatic shape_op written_before(input longint at_cycle);
      for (int i = ops.size() - 1; i >= 0; i--) begin
        if (ops[i].cycle <= at_cycle - WRITE_BACK) return ops[i];
      end
      return null;
    endfunction

    // Drop charges that no read can reach any more
    function automatic void prune(input longint at_cycle);
      while (ops.size() > 2 && ops[1].done && ops[1].cycle < at_cycle - 64) void'(ops.pop_front());
      while (commits.size() > 2 && commits[1].cycle < at_cycle - 64) void'(commits.pop_front());
    endfunction
  endclass

  shape_node nodes[int];
  shape_op flight[$];
  shape_op expected_evals[$];
  int eval_budget[int];
  int node_count = PORT_NODES;

  // Bench state
  string test_name;
  int seed = 1;
  bit trace = 1'b0;
  int errors = 0;
  string first_error = "";
  longint watchdog_limit = 2000000;
  longint landings = 0;
  longint evals_seen = 0;
  longint due_checks = 0;
  longint writes_done = 0;
  longint refusals_seen = 0;
  longint max_due_error = 0;

  // Random stimulus
  int charge_percent = 0;
  int hot_nodes = 0;
  int hot_percent = 0;
  int green_percent = 50;
  int len_low = LEN_MIN;
  int len_high = LEN_MAX;
  int ready_percent = 100;
  int empty_percent = 5;
  int node_list[$];

  // Rate test state
  bit rate_mode = 1'b0;
  int rate_node = 0;
  int rate_len_min = LEN_MIN;
  int rate_len_max = LEN_MAX;
  shape_op rate_ops[$];
  int rate_budget = BUDGET_MAX;
  bit rate_green = 1'b1;
  longint rate_due = 0;
  bit rate_parked = 1'b0;
  longint rate_window_start = -1;
  longint rate_window = 1000000;
  longint rate_bytes = 0;
  longint rate_parks = 0;

  // Config requests, one at a time
  typedef struct {
    bit     write;
    int     index;
    longint rate;
    longint burst;
  } cfg_item_t;

  cfg_item_t cfg_queue[$];
  cfg_item_t cfg_active;
  bit cfg_busy = 1'b0;
  longint cfg_sent_at = 0;
  longint last_ack_at = 0;

  function automatic void note(input string message);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic shape_node node_of(input int node);
    if (!nodes.exists(node)) nodes[node] = new();
    return nodes[node];
  endfunction

  function automatic longint time_of(input longint at_cycle);
    return now_base + at_cycle;
  endfunction

  // Base of a read: the last write-back, or the last settings write if it is newer
  function automatic void base_of(input shape_node state, input longint at_cycle,
                                  output longint committed, output longint peak,
                                  output longint from_time);
    shape_commit settings = state.commit_at(at_cycle);
    shape_op last = state.written_before(at_cycle);
    longint last_time = 0;
    longint last_committed = 0;
    longint last_peak = 0;
    if (last != null) begin
      if (!last.done)
        note($sformatf("node %0d: base charge of cycle %0d not yet known", last.node, last.cycle));
      last_time = last.time_value;
      last_committed = last.committed;
      last_peak = last.peak;
    end
    if (last_time < settings.time_value) begin
      committed = settings.base_committed;
      peak = settings.base_peak;
      from_time = settings.time_value;
    end else begin
      committed = last_committed;
      peak = last_peak;
      from_time = last_time;
    end
  endfunction

  // Lengths of the charges read from first to last that no write-back holds yet
  function automatic void pend_of(input shape_node state, input longint first, input longint last,
                                  output longint committed, output longint peak);
    shape_commit settings = state.commit_at(last);
    committed = 0;
    peak = 0;
    foreach (state.ops[i]) begin
      if (state.ops[i].cycle >= first && state.ops[i].cycle <= last &&
          state.ops[i].cycle >= settings.cycle) begin
        peak += state.ops[i].len;
        if (state.ops[i].green_in) committed += state.ops[i].len;
      end
    end
  endfunction

  // Expected landing of one charge
  function automatic void resolve(input shape_op op);
    shape_node state = node_of(op.node);
    shape_commit settings = state.commit_at(op.cycle);
    longint base_committed;
    longint base_peak;
    longint base_time;
    longint pend_committed;
    longint pend_peak;
    longint raw_committed = 0;
    longint raw_peak = 0;
    base_of(state, op.cycle, base_committed, base_peak, base_time);
    pend_of(state, op.cycle - FOLD_SPAN, op.cycle, pend_committed, pend_peak);
    if (settings.committed_rate != 0) begin
      raw_committed = shape_charge(
          shape_refill(
              base_committed,
              settings.committed_rate,
              settings.committed_burst,
              op.time_value - base_time
          ),
          pend_committed
      );
    end
    if (settings.peak_rate != 0) begin
      raw_peak = shape_charge(
          shape_refill(
              base_peak, settings.peak_rate, settings.peak_burst, op.time_value - base_time
          ),
          pend_peak
      );
    end
    op.committed = shape_store(raw_committed);
    op.peak = shape_store(raw_peak);
    op.budget = shape_budget(raw_peak, settings.peak_rate);
    op.green = shape_green(raw_committed, settings.committed_rate);
    op.due = shape_due(op.time_value, raw_peak, settings.peak_rate);
    op.due_from = base_time;
    op.done = 1'b1;
  endfunction

  // Apply a settings write that took effect in the given cycle
  function automatic void commit_write(input cfg_item_t item, input longint at_cycle);
    int node = item.index / 2;
    bit peak_bucket = item.index[0];
    shape_node state = node_of(node);
    shape_commit old = state.commit_at(at_cycle - 1);
    shape_commit settings = new();
    shape_op eval = new();
    longint read_cycle = at_cycle - COMMIT_AFTER_READ;
    longint base_committed;
    longint base_peak;
    longint base_time;
    longint pend_committed;
    longint pend_peak;
    longint refill_committed = 0;
    longint refill_peak = 0;
    longint write_time = time_of(at_cycle);

    base_of(state, read_cycle, base_committed, base_peak, base_time);
    pend_of(state, read_cycle - FOLD_SPAN, at_cycle - 1, pend_committed, pend_peak);
    if (old.committed_rate != 0)
      refill_committed = shape_refill(
          base_committed, old.committed_rate, old.committed_burst, write_time - base_time
      );
    if (old.peak_rate != 0)
      refill_peak = shape_refill(base_peak, old.peak_rate, old.peak_burst, write_time - base_time);

    settings.cycle = at_cycle;
    settings.time_value = write_time;
    settings.committed_rate = old.committed_rate;
    settings.committed_burst = old.committed_burst;
    settings.peak_rate = old.peak_rate;
    settings.peak_burst = old.peak_burst;
    settings.base_committed = (old.committed_rate == 0) ? 0 :
        shape_charge(refill_committed, pend_committed);
    settings.base_peak = (old.peak_rate == 0) ? 0 : shape_charge(refill_peak, pend_peak);

    // The written bucket is clamped before the charges that missed the read are spent, and
    // the result is not floored
    if (peak_bucket) begin
      settings.peak_rate  = item.rate;
      settings.peak_burst = item.burst;
      if (item.rate == 0 || old.peak_rate == 0) begin
        settings.base_peak = shape_rewrite(refill_peak, old.peak_rate, item.rate, item.burst);
      end else begin
        settings.base_peak =
            shape_charge(shape_clamp(refill_peak, item.rate, item.burst), pend_peak);
      end
    end else begin
      settings.committed_rate  = item.rate;
      settings.committed_burst = item.burst;
      if (item.rate == 0 || old.committed_rate == 0) begin
        settings.base_committed =
            shape_rewrite(refill_committed, old.committed_rate, item.rate, item.burst);
      end else begin
        settings.base_committed =
            shape_charge(shape_clamp(refill_committed, item.rate, item.burst), pend_committed);
      end
    end
    state.commits.push_back(settings);

    eval.node = node;
    eval.cycle = at_cycle;
    eval.time_value = write_time;
    eval.budget = shape_budget(settings.base_peak, settings.peak_rate);
    eval.green = shape_green(settings.base_committed, settings.committed_rate);
    eval.due = shape_due(write_time, settings.base_peak, settings.peak_rate);
    eval.due_from = write_time;
    eval.done = 1'b1;
    expected_evals.push_back(eval);
    writes_done++;
  endfunction

  // A due time may be late by one cycle, plus the reciprocal's error over very long waits
  function automatic void check_due(input string what, input shape_op op, input longint seen);
    longint slack = 1 + ((op.due - op.due_from) >>> 28);
    longint error = seen - op.due;
    due_checks++;
    if (error > max_due_error) max_due_error = error;
    if (seen < op.due || seen > op.due + slack)
      note($sformatf(
           "%s node %0d: due %0d, expected %0d to %0d", what, op.node, seen, op.due, op.due + slack
           ));
  endfunction

  // Peak tokens that a charge of a quiet node would start from
  function automatic longint predict_peak(input int node, input longint at_cycle);
    shape_node state = node_of(node);
    shape_commit settings = state.commit_at(at_cycle);
    longint base_committed;
    longint base_peak;
    longint base_time;
    base_of(state, at_cycle, base_committed, base_peak, base_time);
    return shape_refill(
        base_peak, settings.peak_rate, settings.peak_burst, time_of(at_cycle) - base_time
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle driver and monitor

  // Charges scripted by a directed test, taken before random ones
  typedef struct {
    int     node;
    int     len;
    bit     green;
    bit     to_target;
    longint target;
  } charge_t;

  charge_t charge_script[$];

  function automatic int random_node();
    if (node_list.size() > 0) return node_list[$urandom_range(node_list.size()-1, 0)];
    if (hot_nodes > 0 && $urandom_range(99, 0) < hot_percent)
      return $urandom_range(hot_nodes - 1, 0);
    return $urandom_range(node_count - 1, 0);
  endfunction

  task automatic monitor_and_drive();
    shape_op op;
    bit taking;
    bit ready_next;

    // Landings
    if (flight.size() > 0 && flight[0].cycle + SHAPER_LATENCY < cycle) begin
      note($sformatf("no landing for the charge of cycle %0d", flight[0].cycle));
      void'(flight.pop_front());
    end
    if (dut.land_valid) begin
      if (flight.size() == 0 || flight[0].cycle + SHAPER_LATENCY != cycle) begin
        note("landing without a charge");
      end else begin
        op = flight.pop_front();
        resolve(op);
        landings++;
        if (int'(dut.land_node) != op.node)
          note($sformatf("landing of node %0d, expected %0d", dut.land_node, op.node));
        if (int'(dut.land_budget) != op.budget)
          note($sformatf(
               "node %0d at %0d: budget %0d, expected %0d",
               op.node,
               op.cycle,
               dut.land_budget,
               op.budget
               ));
        if (dut.land_green != op.green)
          note($sformatf(
               "node %0d at %0d: green %0d, expected %0d",
               op.node,
               op.cycle,
               dut.land_green,
               op.green
               ));
        if (op.budget == 0) check_due("landing", op, longint'(dut.land_due));
      end
    end

    // Config responses
    if (dut.cfg_rsp.ack) begin
      if (trace)
        $display(
            "trace %0d: ack error %0d for %s of %0d",
            cycle,
            dut.cfg_rsp.error,
            cfg_active.write ? "write" : "read",
            cfg_active.index
        );
      last_ack_at = cycle;
      if (!cfg_busy) begin
        note("config ack without a request");
      end else begin
        check_response(cfg_active, dut.cfg_rsp, cycle - COMMIT_TO_ACK);
        cfg_busy = 1'b0;
      end
    end
    if (cfg_busy && cycle - cfg_sent_at > CFG_ACK_TIMEOUT) begin
      note($sformatf("no ack within %0d cycles", CFG_ACK_TIMEOUT));
      cfg_busy = 1'b0;
    end

    // Evaluations, taken at the next edge with the ready driven now
    ready_next = $urandom_range(99, 0) < ready_percent;
    eval_ready <= ready_next;
    taking = dut.eval_valid && ready_next;
    if (taking) begin
      evals_seen++;
      if (trace) $display("trace %0d: evaluation of %0d", cycle, dut.eval_node);
      if (expected_evals.size() == 0) begin
        note("evaluation without a write");
      end else begin
        op = expected_evals.pop_front();
        eval_budget[op.node] = op.budget;
        if (int'(dut.eval_node) != op.node || int'(dut.eval_budget) != op.budget ||
            dut.eval_green != op.green)
          note($sformatf(
               "evaluation node %0d budget %0d green %0d, expected %0d %0d %0d",
               dut.eval_node,
               dut.eval_budget,
               dut.eval_green,
               op.node,
               op.budget,
               op.green
               ));
        else if (op.budget == 0) check_due("evaluation", op, longint'(dut.eval_due));
      end
    end

    // Next config request
    cfg_req <= '0;
    if (!cfg_busy && cfg_queue.size() > 0) begin
      cfg_active = cfg_queue.pop_front();
      cfg_req <= '{
          valid: 1'b1,
          write: cfg_active.write,
          table_id: table_id(),
          index: 16'(cfg_active.index),
          data: pack_shape(cfg_active.rate, cfg_active.burst)
      };
      cfg_busy = 1'b1;
      cfg_sent_at = cycle;
    end

    // Next charge
    charge_valid <= 1'b0;
    begin
      if (charge_script.size() > 0) begin
        charge_t item = charge_script.pop_front();
        if (item.to_target) drive_to_target(item.node, item.target);
        else if (item.node >= 0) void'(drive_charge(item.node, item.len, item.green));
      end else if (rate_mode) begin
        rate_step();
      end else if (charge_percent > 0 && $urandom_range(99, 0) < charge_percent) begin
        // Some picks find their queue empty and charge no bytes
        void'(drive_charge(
            random_node(),
            ($urandom_range(
                99, 0
            ) < empty_percent) ? 0 : $urandom_range(
                len_high, len_low
            ),
            $urandom_range(
                99, 0) < green_percent
        ));
      end
    end
  endtask

  function automatic logic [7:0] table_id();
    case (size)
      SIZE_PORT: return TBL_PORT_SHAPE;
      SIZE_GROUP: return TBL_GROUP_SHAPE;
      default: return TBL_QUEUE_SHAPE;
    endcase
  endfunction

  function automatic logic [63:0] pack_shape(input longint rate, input longint burst);
    logic [63:0] word = '0;
    word[32:0]  = 33'(rate);
    word[63:40] = 24'(burst);
    return word;
  endfunction

  function automatic shape_op drive_charge(input int node, input int len, input bit green);
    shape_op   op = new();
    shape_node state = node_of(node);
    op.node = node;
    op.cycle = cycle;
    op.time_value = time_of(cycle);
    op.len = len;
    op.green_in = green;
    op.done = 1'b0;
    state.prune(cycle);
    state.ops.push_back(op);
    flight.push_back(op);
    charge_valid <= 1'b1;
    charge_node  <= NODE_BITS'(node);
    charge_len   <= LEN_W'(len);
    charge_green <= green;
    return op;
  endfunction

  // Charge a quiet node so its peak tokens become exactly the target
  function automatic void drive_to_target(input int node, input longint target);
    longint tokens = predict_peak(node, cycle);
    longint bytes = (tokens - target) / SHAPE_ONE;
    if ((tokens - target) % SHAPE_ONE != 0 || bytes < 0) begin
      note($sformatf("node %0d cannot reach %0d from %0d", node, target, tokens));
      return;
    end
    void'(drive_charge(node, (bytes > LEN_MAX) ? LEN_MAX : int'(bytes), 1'b1));
  endfunction

  // Scheduler stand-in for the rate tests: charge only while the node is pickable
  function automatic void rate_step();
    shape_op op;
    int len;
    while (rate_ops.size() > 0 && rate_ops[0].done) begin
      op = rate_ops.pop_front();
      rate_budget = op.budget;
      rate_due = op.due;
      rate_green = op.green;
    end
    if (!rate_parked && rate_ops.size() == 0 && rate_budget == 0) begin
      rate_parked = 1'b1;
      rate_parks++;
      if (rate_window_start < 0) begin
        rate_window_start = cycle;
        $display("first parked at cycle %0d", cycle);
      end
    end
    if (rate_parked && time_of(cycle) >= rate_due) begin
      rate_parked = 1'b0;
      rate_budget = 1;
    end
    // A fast node is held back by its picks in flight before it ever parks
    if (!rate_parked && rate_budget - rate_ops.size() < 1 && rate_window_start < 0) begin
      rate_window_start = cycle;
      $display("first held back at cycle %0d", cycle);
    end
    if (!rate_parked && rate_budget - rate_ops.size() >= 1) begin
      len = $urandom_range(rate_len_max, rate_len_min);
      rate_ops.push_back(drive_charge(rate_node, len, rate_green));
      if (rate_window_start >= 0 && cycle < rate_window_start + rate_window) rate_bytes += len;
    end
  endfunction

  function automatic void check_response(input cfg_item_t item, input stm_cfg_rsp_t rsp,
                                         input longint at_cycle);
    bit in_range = item.index < 2 * node_count;
    bit accept = in_range && (!item.write || shape_write_ok(item.rate, item.burst));
    shape_commit settings;
    if (rsp.error == accept) begin
      note($sformatf(
           "%s of entry %0d rate %0d burst %0d: error %0d, expected %0d",
           item.write ? "write" : "read",
           item.index,
           item.rate,
           item.burst,
           rsp.error,
           !accept
           ));
      return;
    end
    if (!accept) begin
      refusals_seen++;
      return;
    end
    if (item.write) begin
      commit_write(item, at_cycle);
    end else begin
      settings = node_of(item.index / 2).commit_at(at_cycle);
      if (rsp.data != (item.index[0] ? pack_shape(
              settings.peak_rate, settings.peak_burst
          ) : pack_shape(
              settings.committed_rate, settings.committed_burst
          )))
        note($sformatf("read of entry %0d: %h", item.index, rsp.data));
    end
  endfunction

  // Requests sent in the first cycle after a reset, before the monitor runs
  bit early_pending = 1'b0;
  stm_cfg_req_t early_request = '0;

  always @(negedge clk) begin
    if (rst_n && dut.init_done) begin
      monitor_and_drive();
    end else begin
      charge_valid <= 1'b0;
      cfg_req <= '0;
      if (rst_n && early_pending) begin
        cfg_req <= early_request;
        early_pending = 1'b0;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d cycles", watchdog_limit);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers

  task automatic wait_cycles(input longint count);
    repeat (count) @(negedge clk);
  endtask

  task automatic start(input size_e use_size, input longint start_time);
    size = use_size;
    node_count = (use_size == SIZE_PORT) ? PORT_NODES :
        (use_size == SIZE_GROUP) ? GROUP_NODES : QUEUE_NODES;
    rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    now_base = start_time - cycle;
    rst_n = 1'b1;
    for (int i = 0; i < INIT_LIMIT && !dut.init_done; i++) @(negedge clk);
    if (!dut.init_done) begin
      $display("TEST FAILED: no init done within %0d cycles", INIT_LIMIT);
      $finish;
    end
    $display("%0d nodes ready at cycle %0d, time %0d", node_count, cycle, time_of(cycle));
  endtask

  function automatic void write_bucket(input int node, input bit peak_bucket, input longint rate,
                                       input longint burst);
    cfg_queue.push_back('{write: 1'b1, index: 2 * node + int'(peak_bucket), rate: rate,
                        burst: burst});
  endfunction

  function automatic void read_bucket(input int node, input bit peak_bucket);
    cfg_queue.push_back('{write: 1'b0, index: 2 * node + int'(peak_bucket), rate: 0, burst: 0});
  endfunction

  task automatic wait_config();
    while (cfg_queue.size() > 0 || cfg_busy) @(negedge clk);
  endtask

  task automatic wait_quiet();
    while (cfg_queue.size() > 0 || cfg_busy || charge_script.size() > 0 || flight.size() > 0 ||
           expected_evals.size() > 0)
      @(negedge clk);
  endtask

  function automatic void script_charge(input int node, input int len, input bit green);
    charge_script.push_back('{node: node, len: len, green: green, to_target: 1'b0, target: 0});
  endfunction

  function automatic void script_gap(input int count);
    repeat (count)
    charge_script.push_back('{node: -1, len: 0, green: 1'b0, to_target: 1'b0, target: 0});
  endfunction

  // Charge a quiet node down to exactly the given peak tokens
  task automatic charge_to(input int node, input longint target);
    for (int step = 0; step < 64; step++) begin
      wait_quiet();
      charge_script.push_back('{node: node, len: 0, green: 1'b1, to_target: 1'b1,
                              target: target});
      wait_quiet();
      if (last_op(node).peak == target) return;
    end
    note($sformatf("node %0d did not reach %0d", node, target));
  endtask

  function automatic shape_op last_op(input int node);
    shape_node state = node_of(node);
    return state.ops[$];
  endfunction

  task automatic expect_budget(input int node, input int budget, input string what);
    shape_op op;
    wait_quiet();
    op = last_op(node);
    $display("%s: budget %0d, due in %0d cycles", what, op.budget, op.due - op.time_value);
    if (op.budget != budget)
      note($sformatf("%s: model budget %0d, meant %0d", what, op.budget, budget));
  endtask

  task automatic finish_test();
    charge_percent = 0;
    rate_mode = 1'b0;
    wait_quiet();
    wait_cycles(20);
    wait_quiet();
    $display(
        "%0d landings, %0d due checks (latest by %0d), %0d writes, %0d refusals, %0d evaluations",
        landings, due_checks, max_due_error, writes_done, refusals_seen, evals_seen);
    if (landings == 0 && writes_done == 0) note("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first at %s", errors, first_error);
    $finish;
  endtask

  task automatic run_for(input longint count);
    longint stop = cycle + count;
    while (cycle < stop) begin
      wait_cycles(1000);
      if ((cycle % 100000) < 1000) $display("cycle %0d: %0d landings", cycle, landings);
    end
  endtask

  // Random rate, burst or refused setting
  function automatic void random_write(input int node, input bit peak_bucket);
    int kind = $urandom_range(9, 0);
    longint rate;
    longint burst;
    case (kind)
      0: rate = 0;
      1: rate = longint'(RATE_MIN) + $urandom_range(1000, 0);
      2: rate = longint'($urandom_range(32'd18640, 1));
      3: rate = shape_rate_of(400.0);
      4: rate = shape_rate_of(100.0);
      default: rate = shape_rate_of(real'($urandom_range(100, 1)));
    endcase
    case ($urandom_range(
        5, 0
    ))
      0: burst = LEN_MAX - $urandom_range(100, 1);
      1: burst = LEN_MAX;
      2: burst = 24'hFF_FFFF;
      default: burst = LEN_MAX + $urandom_range(60000, 0);
    endcase
    write_bucket(node, peak_bucket, rate, burst);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_smoke();
    start(SIZE_PORT, 64'h0000_0123_4567_0000);
    write_bucket(1, 1'b1, shape_rate_of(10.0), 20000);
    write_bucket(1, 1'b0, shape_rate_of(5.0), 12000);
    write_bucket(2, 1'b1, shape_rate_of(1.0), LEN_MAX);
    read_bucket(1, 1'b1);
    read_bucket(1, 1'b0);
    wait_config();
    for (int i = 0; i < 40; i++) begin
      script_charge(1 + i % 3, 1500, 1'b1);
      script_gap(i % 4);
    end
    wait_quiet();
    finish_test();
  endtask

  // Random charges, writes, reads and evaluation backpressure
  task automatic test_random(input size_e use_size, input longint cycles, input int hot);
    start(use_size, 64'h0000_8000_0000_0000 + longint'($urandom()));
    hot_nodes   = (hot > node_count) ? node_count : hot;
    hot_percent = 80;
    for (int node = 0; node < hot_nodes; node++) begin
      write_bucket(node, 1'b1, shape_rate_of(real'($urandom_range(100, 1))),
                   LEN_MAX + $urandom_range(50000, 0));
      if (node % 2 == 0) write_bucket(node, 1'b0, shape_rate_of(1.0), 2 * LEN_MAX);
    end
    wait_config();
    charge_percent = 85;
    ready_percent  = 70;
    for (longint done = 0; done < cycles; done += 200) begin
      if ($urandom_range(99, 0) < 30) begin
        int node = random_node();
        random_write(node, $urandom_range(1, 0));
        if ($urandom_range(3, 0) == 0) read_bucket(node, $urandom_range(1, 0));
        if ($urandom_range(19, 0) == 0)
          cfg_queue.push_back('{write: $urandom_range(1, 0), index: 2 * node_count + 1, rate: 0,
                              burst: 0});
      end
      wait_cycles(200);
    end
    finish_test();
  endtask

  // One node charged every cycle, with writes to it meanwhile
  task automatic test_every_cycle(input size_e use_size);
    start(use_size, 64'h0000_0000_0100_0000);
    for (int node = 0; node < 4; node++) begin
      write_bucket(node, 1'b1, shape_rate_of(100.0), 40000);
      write_bucket(node, 1'b0, shape_rate_of(40.0), 20000);
    end
    wait_config();
    hot_nodes = 1;
    hot_percent = 100;
    charge_percent = 100;
    len_low = 64;
    len_high = 400;
    green_percent = 70;
    wait_cycles(3000);
    for (int i = 0; i < 20; i++) begin
      random_write(0, $urandom_range(1, 0));
      wait_cycles(150);
    end
    write_bucket(0, 1'b1, shape_rate_of(100.0), 40000);
    wait_cycles(2000);
    hot_nodes = 4;
    len_high  = LEN_MAX;
    for (int i = 0; i < 20; i++) begin
      random_write($urandom_range(3, 0), $urandom_range(1, 0));
      wait_cycles(150);
    end
    finish_test();
  endtask

  // Budget and due at the boundaries, with byte-exact tokens from an integer rate
  task automatic test_boundary();
    longint rate = 2 * SHAPE_ONE;
    longint allow = shape_allowance(rate);
    start(SIZE_PORT, 64'h0000_0000_0000_1000);
    write_bucket(5, 1'b1, rate, LEN_MAX);
    wait_config();
    wait_cycles(30);

    charge_to(5, 0);
    expect_budget(5, 1, "no tokens");
    wait_cycles(40);
    charge_to(5, SHAPE_FRAME - allow);
    expect_budget(5, 1, "frame less allowance");
    wait_cycles(10);
    charge_to(5, SHAPE_FRAME - allow - SHAPE_ONE);
    expect_budget(5, 0, "one byte short");
    wait_cycles(10);
    charge_to(5, -allow);
    expect_budget(5, 0, "full allowance in debt");

    // Deep debt down to the floor, nine frames a cycle for a while
    for (int i = 0; i < 4000; i++) script_charge(5, LEN_MAX, 1'b1);
    wait_quiet();
    expect_budget(5, 0, "deep debt");
    if (last_op(5).peak != SHAPE_FLOOR) note("deep debt did not reach the floor");

    // Refill stops at the burst
    write_bucket(6, 1'b1, longint'(RATE_MIN), LEN_MAX);
    write_bucket(7, 1'b1, shape_rate_of(400.0), 24'hFF_FFFF);
    wait_config();
    wait_cycles(50000);
    script_charge(6, LEN_MAX, 1'b1);
    script_charge(6, LEN_MAX, 1'b1);
    script_charge(7, 64, 1'b1);
    wait_quiet();
    expect_budget(6, 0, "two frames from a full slow bucket");
    expect_budget(7, BUDGET_MAX, "a full large bucket");
    finish_test();
  endtask

  // Committed tokens are spent only by charges picked green
  task automatic test_green();
    start(SIZE_GROUP, 64'h0000_0000_0200_0000);
    write_bucket(9, 1'b0, shape_rate_of(1.0), LEN_MAX);
    write_bucket(9, 1'b1, shape_rate_of(50.0), 4 * LEN_MAX);
    write_bucket(10, 1'b0, 0, 0);
    wait_config();
    for (int i = 0; i < 200; i++) begin
      script_charge(9, 1500, 1'b0);
      script_charge(10, 1500, 1'b1);
      script_gap(20);
    end
    wait_quiet();
    if (!last_op(9).green) note("red charges made node 9 red");
    for (int i = 0; i < 20; i++) begin
      script_charge(9, 1500, 1'b1);
      script_gap(3);
    end
    wait_quiet();
    if (last_op(9).green) note("green charges left node 9 green");
    if (last_op(10).green) note("node 10 with its committed bucket off is green");
    finish_test();
  endtask

  // Rewrites of a node in debt, lower and higher rates, buckets on and off
  task automatic test_rewrite();
    start(SIZE_PORT, 64'h0000_0010_0000_0000);
    write_bucket(4, 1'b1, shape_rate_of(10.0), 2 * LEN_MAX);
    write_bucket(4, 1'b0, shape_rate_of(5.0), LEN_MAX);
    wait_config();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 12; i++) script_charge(4, LEN_MAX, 1'b1);
      wait_quiet();
      $display("round %0d in debt: budget %0d, due in %0d", round, last_op(4).budget, last_op(4
               ).due - last_op(4).time_value);
      case (round)
        0: write_bucket(4, 1'b1, shape_rate_of(1.0), LEN_MAX);
        1: write_bucket(4, 1'b1, shape_rate_of(100.0), 3 * LEN_MAX);
        2: write_bucket(4, 1'b0, 0, 0);
        3: write_bucket(4, 1'b0, shape_rate_of(2.0), 5 * LEN_MAX);
        4: write_bucket(4, 1'b1, 0, 0);
        default: write_bucket(4, 1'b1, shape_rate_of(3.0), LEN_MAX);
      endcase
      for (int i = 0; i < 30; i++) script_charge(4, 700, 1'b1);
      wait_quiet();
    end
    finish_test();
  endtask

  // Due times at the customer's range of rates
  task automatic test_rates();
    real rates[4] = '{0.001, 1.0, 100.0, 400.0};
    start(SIZE_PORT, 64'h0000_0000_7000_0000);
    foreach (rates[i]) begin
      longint rate = (i == 0) ? longint'(RATE_MIN) : shape_rate_of(rates[i]);
      write_bucket(i, 1'b1, rate, LEN_MAX + 1000 * i);
      write_bucket(i, 1'b0, (rate / 2 >= longint'(RATE_MIN)) ? rate / 2 : 0, LEN_MAX);
    end
    wait_config();
    for (int round = 0; round < 50; round++) begin
      foreach (rates[i]) begin
        for (int k = 0; k < 2 + (round % 3); k++)
        script_charge(i, $urandom_range(LEN_MAX, LEN_MIN), $urandom_range(1, 0));
        script_gap(round % 11);
      end
      wait_quiet();
      wait_cycles($urandom_range(3000, 1));
    end
    finish_test();
  endtask

  // Writes the specification refuses, and reads that show they changed nothing
  task automatic test_refusals();
    start(SIZE_PORT, 64'h0000_0000_0000_4000);
    write_bucket(2, 1'b1, shape_rate_of(10.0), 3 * LEN_MAX);
    write_bucket(2, 1'b1, longint'(RATE_MIN) - 1, 3 * LEN_MAX);
    write_bucket(2, 1'b1, 1, LEN_MAX);
    write_bucket(2, 1'b1, shape_rate_of(10.0), LEN_MAX - 1);
    write_bucket(2, 1'b0, longint'(RATE_MIN), 0);
    write_bucket(2, 1'b0, 0, 5);
    write_bucket(2, 1'b0, longint'(RATE_MIN), LEN_MAX);
    cfg_queue.push_back('{write: 1'b1, index: 2 * PORT_NODES, rate: 0, burst: 0});
    cfg_queue.push_back('{write: 1'b0, index: 2 * PORT_NODES + 7, rate: 0, burst: 0});
    cfg_queue.push_back('{write: 1'b1, index: 16'hFFFF, rate: shape_rate_of(1.0), burst: LEN_MAX
                        });
    read_bucket(2, 1'b1);
    read_bucket(2, 1'b0);
    read_bucket(15, 1'b1);
    wait_config();
    if (refusals_seen != 7) note($sformatf("%0d refusals, meant 7", refusals_seen));
    finish_test();
  endtask

  // Charge only while the node is pickable and measure its byte rate over the 10^6 cycles
  // after it is first held back
  task automatic test_rate(input real gbps, input longint burst, input int len_min,
                           input int len_max);
    longint rate = shape_rate_of(gbps);
    longint expected;
    longint tolerance;
    start(SIZE_PORT, 64'h0000_0000_0001_0000);
    write_bucket(0, 1'b1, rate, burst);
    write_bucket(0, 1'b0, rate / 2, burst);
    wait_config();
    $display("rate %.3f Gb/s (%0d), burst %0d, frames %0d to %0d", gbps, rate, burst, len_min,
             len_max);
    rate_len_min = len_min;
    rate_len_max = len_max;
    wait_quiet();
    rate_budget = eval_budget[rate_node];
    rate_mode   = 1'b1;
    while (rate_window_start < 0 || cycle < rate_window_start + rate_window) begin
      wait_cycles(1000);
      if (cycle % 100000 < 1000)
        $display(
            "cycle %0d: %0d bytes, %0d parks, %0d landings, budget %0d, peak %0d bytes",
            cycle,
            rate_bytes,
            rate_parks,
            landings,
            rate_budget,
            last_op(
                rate_node
            ).peak / SHAPE_ONE
        );
    end
    rate_mode = 1'b0;
    expected  = rate * rate_window / SHAPE_ONE;
    tolerance = (expected / 100 > LEN_MAX) ? expected / 100 : LEN_MAX;
    $display("sent %0d bytes in %0d cycles, setting %0d, ratio %.5f, %0d parks", rate_bytes,
             rate_window, expected, real'(rate_bytes) / real'(expected), rate_parks);
    if (rate_bytes > expected + tolerance || rate_bytes < expected - tolerance)
      note($sformatf("rate off by %0d bytes, tolerance %0d", rate_bytes - expected, tolerance));
    finish_test();
  endtask

  // Charges every cycle to 256 nodes whose address bits, folded four at a time
  // by exclusive or, are all zero. The banked macro RAMs pick a bank by that
  // fold, so a read and a write meet in one bank in every cycle unless the
  // write goes to the other copy.
  task automatic test_bank();
    start(SIZE_QUEUE, 64'h0000_0000_0500_0000);
    for (int high = 0; high < 256; high++)
      node_list.push_back(high * 16 + ((high % 16) ^ (high / 16)));
    foreach (node_list[i]) begin
      if (i < 32)
        write_bucket(node_list[i], 1'b1, shape_rate_of(real'($urandom_range(100, 10))),
                     3 * LEN_MAX);
    end
    wait_config();
    charge_percent = 100;
    wait_cycles(5000);
    finish_test();
  endtask

  // A write waits while the evaluation FIFO is full
  task automatic test_eval_hold();
    longint third_sent;
    start(SIZE_PORT, 64'h0000_0000_0400_0000);
    ready_percent = 0;
    write_bucket(1, 1'b1, shape_rate_of(10.0), 2 * LEN_MAX);
    write_bucket(2, 1'b1, shape_rate_of(20.0), 2 * LEN_MAX);
    write_bucket(3, 1'b1, shape_rate_of(30.0), 2 * LEN_MAX);
    charge_percent = 50;
    hot_nodes = 4;
    hot_percent = 100;
    while (cfg_queue.size() > 0) @(negedge clk);
    third_sent = cfg_sent_at;
    wait_cycles(20);
    if (writes_done != 2)
      note($sformatf("%0d writes acked with the FIFO full, meant 2", writes_done));
    ready_percent = 100;
    wait_config();
    $display("third write acked %0d cycles after its request", last_ack_at - third_sent);
    if (last_ack_at - third_sent < 20 + COMMIT_AFTER_READ)
      note("the third write did not wait for room in the FIFO");
    finish_test();
  endtask

  // Reset in mid-traffic, with a table read in the first cycle after it
  task automatic test_reset();
    start(SIZE_GROUP, 64'h0000_0000_0300_0000);
    for (int node = 0; node < 8; node++) write_bucket(node, 1'b1, shape_rate_of(20.0), 30000);
    wait_config();
    hot_nodes = 8;
    hot_percent = 90;
    charge_percent = 90;
    wait_cycles(2000);
    random_write(2, 1'b1);
    wait_cycles(20);
    rst_n = 1'b0;
    $display("reset at cycle %0d with %0d charges in flight", cycle, flight.size());
    wait_cycles(RESET_CYCLES);
    nodes.delete();
    flight.delete();
    expected_evals.delete();
    cfg_queue.delete();
    cfg_active = '{write: 1'b0, index: 5, rate: 0, burst: 0};
    early_request = '{valid: 1'b1, write: 1'b0, table_id: table_id(), index: 16'd5, data: '0};
    early_pending = 1'b1;
    cfg_busy = 1'b1;
    cfg_sent_at = cycle + node_count + 10;
    rst_n = 1'b1;
    while (!dut.init_done) @(negedge clk);
    $display("sweep done at cycle %0d", cycle);
    write_bucket(1, 1'b1, shape_rate_of(5.0), LEN_MAX);
    read_bucket(2, 1'b1);
    wait_cycles(3000);
    finish_test();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);

    case (test_name)
      "smoke": test_smoke();
      "random": test_random(SIZE_PORT, 40000, 16);
      "group_random": test_random(SIZE_GROUP, 30000, 24);
      "full_random": test_random(SIZE_QUEUE, 30000, 64);
      "every_cycle": test_every_cycle(SIZE_PORT);
      "full_every_cycle": test_every_cycle(SIZE_QUEUE);
      "boundary": test_boundary();
      "green": test_green();
      "rewrite": test_rewrite();
      "rates": test_rates();
      "refusals": test_refusals();
      "rate_1g": test_rate(1.0, LEN_MAX, LEN_MAX, LEN_MAX);
      "rate_10g": test_rate(10.0, 3 * LEN_MAX, LEN_MIN, LEN_MAX);
      "rate_100g": test_rate(100.0, 2 * LEN_MAX, LEN_MIN, 1500);
      "rate_400g": test_rate(400.0, LEN_MAX, 128, 128);
      "reset": test_reset();
      "eval_hold": test_eval_hold();
      "full_bank": test_bank();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
  end

endmodule
