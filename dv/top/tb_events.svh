  // ---------------------------------------------------------------------------
  // Offers of an SP port, lone children of shaped parents and hold unit events

  localparam int SP_PORT_FILL = 3000;
  localparam int SP_PORT_CYCLES = 2000;
  localparam int SP_PORT_FLOW = 100;
  localparam int SP_PORT_GAP_MIN = 3;
  localparam int SP_PORT_GAP_MAX = 8;
  localparam real SP_PORT_SHARE_MIN = 0.49;

  localparam logic [RATE_W-1:0] LONE_COMMITTED = RATE_W'(64'd7456540444);
  localparam int LONE_BURST = 20000;
  localparam int LONE_RIVAL_BURST = 16777215;
  localparam int LONE_FILL = 4000;
  localparam int LONE_ALONE_CYCLES = 200;
  localparam int LONE_ROTATE_CYCLES = 400;
  localparam int LONE_CYCLES = 1000;
  localparam int LONE_FLOW = 200;

  localparam int PARKED_SIBLING_FRAMES = 3920;
  localparam int PARKED_FRAMES = 80;
  localparam int PARKED_SETTLE = 400;
  localparam int PARKED_WATCH = 600;

  // A rejoined node waits behind at most one turn of its sibling: one quantum
  // of 64-byte frames (144 picks), 24 picks whose length is not yet known and
  // 32 cycles of the pick and send pipeline
  localparam int PARKED_SEND_BOUND = QUANTUM_MIN / LEN_MIN + DWRR_PICKS_IN_FLIGHT_MAX + 32;

  localparam int EVAL_WRITES = 200;
  localparam int EVAL_COMMANDS = 240;
  localparam int EVAL_GAP_MIN = 5;
  localparam int EVAL_GAP_MAX = 150;
  localparam int EVAL_RANDOM_GAP_MAX = 20;
  localparam int EVAL_POLL_LIMIT = 2000;

  // Sparse arrivals, one request of a flow after a gap drawn from a range
  int sparse_gap_min = 0;
  int sparse_gap_max = 0;
  int sparse_flow = 0;
  longint sparse_next = 0;

  always @(posedge clk) begin
    if (rst_n && sparse_gap_max > 0 && cycle >= sparse_next) begin
      parser_script.push_back(sparse_flow);
      sparse_next = cycle + $urandom_range(sparse_gap_max, sparse_gap_min);
    end
  end

  // Send times of one watched queue and the sends of its sibling
  int watched_queue = -1;
  int sibling_queue = -1;
  longint watched_sends[$];
  longint sibling_sends = 0;

  always @(posedge clk) begin
    if (rst_n && deq_valid) begin
      automatic stm_desc_t desc = stm_desc_t'(deq_desc);
      if (int'(desc.queue) == watched_queue) watched_sends.push_back(cycle);
      if (int'(desc.queue) == sibling_queue) sibling_sends++;
    end
  end

  // ---------------------------------------------------------------------------
  // Ports A and B in alternate slots, A in SP with a sparse group at priority 0
  // over a backlogged group at priority 1

  task automatic test_offer_sp_port();
    int port_a = 0;
    int port_b = 1;
    int group_sparse = 0;
    int group_backlogged = PORTS;
    int queue_sparse = group_sparse * (QUEUES / GROUPS);
    int queue_backlogged = group_backlogged * (QUEUES / GROUPS);
    int queue_b = port_b * (QUEUES / GROUPS);
    longint start_cycle;
    longint start_a;
    longint start_b;
    longint start_sparse;
    real share_a;
    real share_b;
    watchdog_cycles = 120000;
    start_block();

    note("port 0 in the even slots, port 1 in the odd slots, port 0 in SP");
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) set_calendar(slot, (slot % 2 == 0) ? port_a : port_b);
    set_port_mode(port_a, ARB_SP);
    set_group(group_sparse, ARB_DWRR, port_a, 0, QUANTUM_MIN);
    set_group(group_backlogged, ARB_DWRR, port_a, 1, QUANTUM_MIN);

    offer_fill(queue_backlogged, SP_PORT_FILL);
    offer_fill(queue_b, SP_PORT_FILL);

    // Complete the sparse arrivals 3 cycles after their response, 2 of them in the engines' wheel
    latency_fixed = 1;
    traffic_queues.delete();
    traffic_queues.push_back(queue_sparse);
    set_port_limit(port_a, OFFER_LIMIT);
    set_port_limit(port_b, OFFER_LIMIT);
    note($sformatf("one arrival for queue %0d every %0d to %0d cycles", queue_sparse, SP_PORT_GAP_MIN,
                   SP_PORT_GAP_MAX));
    sparse_flow = SP_PORT_FLOW;
    sparse_next = cycle;
    sparse_gap_min = SP_PORT_GAP_MIN;
    sparse_gap_max = SP_PORT_GAP_MAX;
    wait_cycles(200);

    backlog_watch({queue_backlogged, queue_b});
    start_cycle = cycle;
    start_a = port_sends[port_a];
    start_b = port_sends[port_b];
    start_sparse = queue_frames[queue_sparse];
    for (int quarter = 1; quarter <= 4; quarter++) begin
      wait_cycles(SP_PORT_CYCLES / 4);
      note($sformatf("offer_sp_port: window %0d%%, port %0d sent %0d, port %0d sent %0d", 25 * quarter, port_a,
                     port_sends[port_a] - start_a, port_b, port_sends[port_b] - start_b));
    end
    share_a = real'(port_sends[port_a] - start_a) / real'(cycle - start_cycle);
    share_b = real'(port_sends[port_b] - start_b) / real'(cycle - start_cycle);
    measure("offer_sp_port_a_sends_per_cycle", share_a);
    measure("offer_sp_port_b_sends_per_cycle", share_b);
    measure("offer_sp_port_sends_per_cycle", share_a + share_b);
    measure("offer_sp_port_sparse_sends_per_cycle", real'(queue_frames[queue_sparse] - start_sparse) /
            real'(cycle - start_cycle));
    if (share_a < SP_PORT_SHARE_MIN)
      fail($sformatf("offer_sp_port: port %0d sent %0.4f per cycle over %0d cycles from cycle %0d, expected at least %0.2f",
                     port_a, share_a, cycle - start_cycle, start_cycle, SP_PORT_SHARE_MIN));
    if (share_b < SP_PORT_SHARE_MIN)
      fail($sformatf("offer_sp_port: port %0d sent %0.4f per cycle over %0d cycles from cycle %0d, expected at least %0.2f",
                     port_b, share_b, cycle - start_cycle, start_cycle, SP_PORT_SHARE_MIN));
    if (share_a + share_b < FULL_RATE_MIN)
      fail($sformatf("offer_sp_port: %0.4f sends per cycle over %0d cycles from cycle %0d, expected at least %0.3f",
                     share_a + share_b, cycle - start_cycle, start_cycle, FULL_RATE_MIN));
    backlog_expect("offer_sp_port", queue_backlogged, 1);
    backlog_expect("offer_sp_port", queue_b, 1);
    backlog_watch_on = 1'b0;

    sparse_gap_max = 0;
    drain("SP port with a sparse first class");
    check_counters();
    check_pool();
  endtask

  // ---------------------------------------------------------------------------
  // A red child alone under a shaped parent turns green, then a green sibling
  // with jumbo frames joins class 0 beside it

  task automatic lone_green(input bit port_level);
    string name = port_level ? "shape_lone_green_port" : "shape_lone_green";
    int level = port_level ? LEVEL_GROUP : LEVEL_QUEUE;
    int port = 0;
    int node_x = 0;
    int node_y = port_level ? PORTS : 1;
    int queue_x = port_level ? node_x * (QUEUES / GROUPS) : node_x;
    int queue_y = port_level ? node_y * (QUEUES / GROUPS) : node_y;
    longint start_cycle;
    longint bytes_x;
    longint bytes_y;
    longint frames_x;
    longint frames_y;
    real total;
    real bound = dwrr_window_bound(QUANTUM_MIN);
    watchdog_cycles = 150000;
    start_block();

    if (port_level) begin
      note($sformatf("port %0d shaped, group %0d without a shaper, group %0d green", port, node_x, node_y));
      set_port_mode(port, ARB_SHAPED);
    end else begin
      note($sformatf("group 0 shaped on port %0d, queue %0d without a shaper, queue %0d green", port, node_x,
                     node_y));
      set_group(0, ARB_SHAPED, port, 0, QUANTUM_MIN);
    end
    set_shape(level, node_y, 1'b0, LONE_COMMITTED, LONE_RIVAL_BURST);

    // Serve the red child alone, then turn it green
    offer_fill(queue_x, LONE_FILL);
    set_port_limit(port, OFFER_LIMIT);
    wait_cycles(LONE_ALONE_CYCLES);
    note($sformatf("%s %0d committed bucket to 400 Gb/s, burst %0d", level_name(level), node_x, LONE_BURST));
    set_shape(level, node_x, 1'b0, LONE_COMMITTED, LONE_BURST);
    wait_cycles(LONE_ROTATE_CYCLES);

    // Feed the green sibling one jumbo frame per cycle from one ordered flow
    note($sformatf("queue %0d fed one %0d-byte frame per cycle", queue_y, LEN_MAX));
    parser_flows.delete();
    parser_flows.push_back(LONE_FLOW);
    traffic_queues.delete();
    traffic_queues.push_back(queue_y);
    fixed_len = LEN_MAX;
    parser_on = 1'b1;
    `WAIT_FOR(buf_model.length[queue_y] != 0, 200, $sformatf("queue %0d to become backlogged", queue_y))

    backlog_watch({queue_x, queue_y});
    start_cycle = cycle;
    bytes_x = queue_bytes[queue_x];
    bytes_y = queue_bytes[queue_y];
    frames_x = queue_frames[queue_x];
    frames_y = queue_frames[queue_y];
    for (int quarter = 1; quarter <= 4; quarter++) begin
      wait_cycles(LONE_CYCLES / 4);
      note($sformatf("%s: window %0d%%, %0d frames of queue %0d, %0d of queue %0d", name, 25 * quarter,
                     queue_frames[queue_x] - frames_x, queue_x, queue_frames[queue_y] - frames_y, queue_y));
    end
    bytes_x = queue_bytes[queue_x] - bytes_x;
    bytes_y = queue_bytes[queue_y] - bytes_y;
    frames_x = queue_frames[queue_x] - frames_x;
    frames_y = queue_frames[queue_y] - frames_y;
    parser_on = 1'b0;
    total = real'(bytes_x + bytes_y);

    measure($sformatf("%s_x_frames_per_cycle", name), real'(frames_x) / real'(cycle - start_cycle));
    measure($sformatf("%s_y_frames_per_cycle", name), real'(frames_y) / real'(cycle - start_cycle));
    measure($sformatf("%s_x_bytes", name), real'(bytes_x));
    measure($sformatf("%s_y_bytes", name), real'(bytes_y));
    measure($sformatf("%s_x_error_bytes", name), real'(bytes_x) - total / 2.0);
    measure($sformatf("%s_dwrr_bound_bytes", name), bound);

    // Equal quanta give equal bytes within the DWRR bound, so x takes most frames
    if (real'(bytes_x) < total / 2.0 - bound || real'(bytes_x) > total / 2.0 + bound)
      fail($sformatf("%s: %s %0d sent %0d bytes and %s %0d %0d bytes in %0d cycles from cycle %0d, expected each within %0.0f of %0.0f",
                     name, level_name(level), node_x, bytes_x, level_name(level), node_y, bytes_y,
                     cycle - start_cycle, start_cycle, bound, total / 2.0));
    if (2 * frames_x <= frames_x + frames_y)
      fail($sformatf("%s: %s %0d sent %0d of %0d frames in %0d cycles from cycle %0d, expected more than half", name,
                     level_name(level), node_x, frames_x, frames_x + frames_y, cycle - start_cycle, start_cycle));
    backlog_expect(name, queue_x, 1);
    backlog_expect(name, queue_y, 1);
    backlog_watch_on = 1'b0;

    drain(name);
    check_counters();
    check_pool();
  endtask

  task automatic test_shape_lone_green();
    lone_green(1'b0);
  endtask

  task automatic test_shape_lone_green_port();
    lone_green(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // A node parked at 1 Mb/s whose peak bucket is turned off while its sibling
  // is picked in every cycle

  task automatic parked_rewrite(input bit group_level);
    string name = group_level ? "parked_rewrite_group" : "parked_rewrite_queue";
    int level = group_level ? LEVEL_GROUP : LEVEL_QUEUE;
    int port = $urandom_range(PORTS - 1, 0);
    int group_x = port + PORTS * $urandom_range(GROUPS / PORTS - 1, 0);
    int group_y = group_x;
    int queue_x;
    int queue_y;
    int node_y;
    int first_sends;
    int allowed_sends;
    longint issued;
    longint written;
    longint sibling_start;
    longint first_after;
    watchdog_cycles = 150000;

    // Draw the sibling at the same level, a queue of the group or a group of the port
    if (group_level) group_y = (group_x + PORTS * $urandom_range(GROUPS / PORTS - 1, 1)) % GROUPS;
    queue_x = group_x * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    queue_y = group_y * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0);
    if (queue_y == queue_x) queue_y = group_y * (QUEUES / GROUPS) + (queue_x + 1) % (QUEUES / GROUPS);
    node_y = group_level ? group_y : queue_y;
    start_block();

    note($sformatf("port %0d: %s %0d with a 1 Mb/s peak bucket (queue %0d), sibling queue %0d of group %0d", port,
                   level_name(level), node_y, queue_y, queue_x, group_x));
    set_shape(level, node_y, 1'b1, RATE_MIN, LEN_MAX);
    offer_fill(queue_x, PARKED_SIBLING_FRAMES);
    traffic_queues.delete();
    traffic_queues.push_back(queue_y);
    fixed_len = LEN_MAX;
    run_tickets(PARKED_FRAMES);
    wait_completions_done();

    // A full burst of one frame and an allowance of one frame pass two picks
    allowed_sends = 2;
    watched_queue = queue_y;
    sibling_queue = queue_x;
    watched_sends.delete();
    sibling_sends = 0;
    backlog_watch({queue_x});
    set_port_limit(port, OFFER_LIMIT);
    `WAIT_FOR(watched_sends.size() != 0, 2000, $sformatf("the first send of queue %0d", queue_y))
    wait_cycles(PARKED_SETTLE);
    first_sends = watched_sends.size();
    note($sformatf("%s: queue %0d sent %0d frames and is parked", name, queue_y, first_sends));
    if (first_sends > allowed_sends)
      fail($sformatf("%s: queue %0d sent %0d frames at 1 Mb/s with a one-frame burst, expected at most %0d", name,
                     queue_y, first_sends, allowed_sends));

    note($sformatf("%s %0d peak bucket turned off", level_name(level), node_y));
    issued = cycle;
    set_shape(level, node_y, 1'b1, '0, 0);
    written = cycle;
    sibling_start = sibling_sends;
    measure($sformatf("%s_write_cycles", name), real'(written - issued));

    `WAIT_FOR(watched_sends.size() > first_sends || cycle > written + PARKED_WATCH, PARKED_WATCH + 10,
              "the watch after the write")
    first_after = (watched_sends.size() > first_sends) ? watched_sends[first_sends] - written : -1;
    measure($sformatf("%s_sibling_sends_per_cycle", name), real'(sibling_sends - sibling_start) /
            real'(cycle - written));
    measure($sformatf("%s_first_send_after_write", name), (first_after >= 0) ? real'(first_after) :
            real'(cycle - written));
    if (first_after < 0)
      fail($sformatf("%s: queue %0d sent nothing in the %0d cycles after its peak bucket was turned off at cycle %0d, while queue %0d sent %0d",
                     name, queue_y, cycle - written, written, queue_x, sibling_sends - sibling_start));
    else if (first_after > PARKED_SEND_BOUND)
      fail($sformatf("%s: queue %0d sent %0d cycles after its peak bucket was turned off at cycle %0d, expected within %0d",
                     name, queue_y, first_after, written, PARKED_SEND_BOUND));
    backlog_expect(name, queue_x, 1);
    backlog_watch_on = 1'b0;

    watched_queue = -1;
    sibling_queue = -1;
    drain(name);
    check_counters();
    check_pool();
  endtask

  task automatic test_parked_rewrite_queue();
    parked_rewrite(1'b0);
  endtask

  task automatic test_parked_rewrite_group();
    parked_rewrite(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Table commands under one completion and one send per cycle, each timed
  // from its TBL_CMD write to the status read that finds it done

  longint command_busy_worst = 0;
  longint command_answer_worst = 0;
  longint command_answer_total = 0;
  int command_count = 0;

  task automatic timed_command(input stm_table_e table_id, input int index, input bit write,
                               input logic [63:0] data, input string what, output logic [63:0] seen);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    longint applied;
    longint last_busy;
    longint asked;
    reg_write(REG_TBL_ID, 32'(table_id));
    reg_write(REG_TBL_INDEX, 32'(index));
    if (write) begin
      reg_write(REG_TBL_DATA0, data[31:0]);
      reg_write(REG_TBL_DATA1, data[63:32]);
    end
    reg_write(REG_TBL_CMD, write ? 32'h2 : 32'h1);

    // Poll the status, remembering the last read that still found it busy
    applied = cycle;
    last_busy = applied;
    do begin
      asked = cycle;
      reg_read(REG_TBL_STATUS, status);
      if (status[0]) last_busy = asked;
    end while (status[0] && cycle - applied < EVAL_POLL_LIMIT);
    command_count++;
    command_answer_total += cycle - applied;
    if (last_busy - applied > command_busy_worst) command_busy_worst = last_busy - applied;
    if (cycle - applied > command_answer_worst) command_answer_worst = cycle - applied;

    if (status[0])
      fail($sformatf("%s: table 0x%02h index %0d still busy %0d cycles after its command", what, table_id, index,
                     cycle - applied));
    else if (last_busy - applied >= CFG_ACK_TIMEOUT)
      fail($sformatf("%s: table 0x%02h index %0d still busy at a status read %0d cycles after its command, beyond the %0d-cycle time-out",
                     what, table_id, index, last_busy - applied, CFG_ACK_TIMEOUT));
    if (status[1])
      fail($sformatf("%s: table 0x%02h index %0d %s ended with ERROR after %0d cycles", what, table_id, index,
                     write ? "write" : "read", cycle - applied));
    seen = '0;
    if (!write) begin
      reg_read(REG_TBL_DATA0, low);
      reg_read(REG_TBL_DATA1, high);
      seen = {high, low};
    end
  endtask

  // Read an entry and compare it with the value it must hold
  task automatic timed_expect(input stm_table_e table_id, input int index, input logic [63:0] expected,
                              input string what);
    logic [63:0] seen;
    timed_command(table_id, index, 1'b0, '0, what, seen);
    if (seen !== expected)
      fail($sformatf("%s: table 0x%02h index %0d reads %h, expected %h", what, table_id, index, seen, expected));
  endtask

  function automatic logic [63:0] random_shape_word();
    return pack_shape(cfg_random_rate(), BURST_W'($urandom_range(CFG_BURST_MAX, LEN_MAX)));
  endfunction

  function automatic int table_size(input stm_table_e table_id);
    case (table_id)
      TBL_FLOW: return FLOWS;
      TBL_QUEUE, TBL_QUEUE_STAT, TBL_QUEUE_DROP, TBL_QUEUE_SCHED: return QUEUES;
      TBL_GROUP_ADM, TBL_GROUP_SCHED, TBL_LAYOUT_GRP: return GROUPS;
      TBL_PORT, TBL_PORT_SCHED, TBL_LAYOUT_PORT: return PORTS;
      TBL_CALENDAR, TBL_LAYOUT_CAL: return CALENDAR_SLOTS;
      TBL_QUEUE_SHAPE: return 2 * QUEUES;
      TBL_GROUP_SHAPE: return 2 * GROUPS;
      TBL_PORT_SHAPE: return 2 * PORTS;
      default: return 1;
    endcase
  endfunction

  // Twelve ordered flows into 24 queues on 24 groups over every port, with the
  // queues backed up so that a pick is made in every cycle
  task automatic eval_start(output int queues[$], output int groups[$]);
    watchdog_cycles = 400000;
    start_block();
    note("24 queues on 24 groups over every port, 64-byte frames on 12 ordered flows completed after 4 cycles");
    traffic_defaults();
    pick_flows(CFG_FLOWS);
    latency_fixed = 4;
    engine_by_flow = 1'b1;
    fixed_len = LEN_MIN;
    for (int index = 0; index < CFG_QUEUES; index++) begin
      int group = index + GROUPS / 2 * $urandom_range(1, 0);
      groups.push_back(group);
      queues.push_back(group * (QUEUES / GROUPS) + $urandom_range(QUEUES / GROUPS - 1, 0));
    end
    traffic_queues = queues;
    hold_ports();
    run_tickets(CFG_PREFILL);
    wait_completions_done();
    open_ports(32);
    parser_on = 1'b1;
    wait_cycles(500);
    command_busy_worst = 0;
    command_answer_worst = 0;
    command_answer_total = 0;
    command_count = 0;
    axil_delay_max = 0;
  endtask

  // Turn the written buckets off, drain and check
  task automatic eval_finish(input string name, input logic [63:0] written[int], input longint start_cycle,
                             input longint start_sends, input longint start_releases);
    logic [63:0] unused;
    measure($sformatf("%s_enqueues_per_cycle", name), real'(releases_seen - start_releases) /
            real'(cycle - start_cycle));
    measure($sformatf("%s_dequeues_per_cycle", name), real'(sends_seen - start_sends) / real'(cycle - start_cycle));
    measure($sformatf("%s_commands", name), real'(command_count));
    measure($sformatf("%s_mean_answer_cycles", name), real'(command_answer_total) / real'(command_count));
    measure($sformatf("%s_longest_answer_cycles", name), real'(command_answer_worst));
    measure($sformatf("%s_longest_busy_seen_cycles", name), real'(command_busy_worst));
    parser_on = 1'b0;

    note($sformatf("turning %0d written shaper entries off", written.size()));
    foreach (written[key]) begin
      int level = key / CFG_ENTRIES;
      int index = key % CFG_ENTRIES;
      timed_command(cfg_table(level), index, 1'b1, '0, $sformatf("%s shaper entry %0d off", level_name(level),
                                                                 index), unused);
    end
    axil_delay_max = 2;
    drain(name);
    check_counters();
    check_pool();
  endtask

  // GROUP_SHAPE peak buckets of the groups in use, one write every 5 to 150 cycles
  task automatic test_eval_traffic_group();
    int queues[$];
    int groups[$];
    logic [63:0] written[int];
    longint start_cycle;
    longint start_sends;
    longint start_releases;
    eval_start(queues, groups);
    start_cycle = cycle;
    start_sends = sends_seen;
    start_releases = releases_seen;

    for (int number = 0; number < EVAL_WRITES; number++) begin
      int group = groups[$urandom_range(CFG_QUEUES - 1, 0)];
      int index = 2 * group + 1;
      logic [63:0] word = random_shape_word();
      logic [63:0] unused;
      string what = $sformatf("write %0d, group %0d peak bucket rate %0d burst %0d", number, group,
                              word[RATE_W-1:0], word[40+:BURST_W]);
      wait_cycles($urandom_range(EVAL_GAP_MAX, EVAL_GAP_MIN));
      timed_command(TBL_GROUP_SHAPE, index, 1'b1, word, what, unused);
      written[LEVEL_GROUP * CFG_ENTRIES + index] = word;
      timed_expect(TBL_GROUP_SHAPE, index, word, what);
      if (number % 40 == 39)
        note($sformatf("%0d group peak writes, longest answer %0d cycles, %0d sent", number + 1,
                       command_answer_worst, sends_seen));
    end
    eval_finish("eval_traffic_group", written, start_cycle, start_sends, start_releases);
  endtask

  // Random table commands one after another, with shaper entries written back
  // with their own values among them
  task automatic test_eval_traffic_random();
    int queues[$];
    int groups[$];
    logic [63:0] written[int];
    longint start_cycle;
    longint start_sends;
    longint start_releases;
    int kinds[6] = '{0, 0, 0, 0, 0, 0};
    eval_start(queues, groups);
    start_cycle = cycle;
    start_sends = sends_seen;
    start_releases = releases_seen;

    for (int number = 0; number < EVAL_COMMANDS; number++) begin
      int draw = $urandom_range(99, 0);
      int level = $urandom_range(2, 0);
      int item = $urandom_range(CFG_QUEUES - 1, 0);
      int node = (level == LEVEL_QUEUE) ? queues[item] : (level == LEVEL_GROUP) ? groups[item] :
          $urandom_range(PORTS - 1, 0);
      int index = 2 * node + $urandom_range(1, 0);
      int key = level * CFG_ENTRIES + index;
      stm_table_e table_id = cfg_table(level);
      logic [63:0] held = written.exists(key) ? written[key] : '0;
      logic [63:0] word;
      logic [63:0] seen;
      string what;
      wait_cycles($urandom_range(EVAL_RANDOM_GAP_MAX, 0));

      if (draw < 35) begin
        // Write a shaper entry with a new legal value
        word = random_shape_word();
        what = $sformatf("command %0d, %s %0d bucket %0d rate %0d burst %0d", number, level_name(level), node,
                         index % 2, word[RATE_W-1:0], word[40+:BURST_W]);
        timed_command(table_id, index, 1'b1, word, what, seen);
        written[key] = word;
        timed_expect(table_id, index, word, what);
        kinds[0]++;
      end else if (draw < 55) begin
        // Write a shaper entry back with its own value
        what = $sformatf("command %0d, %s %0d bucket %0d written back", number, level_name(level), node, index % 2);
        timed_command(table_id, index, 1'b0, '0, what, seen);
        if (seen !== held) fail($sformatf("%s: reads %h, expected %h", what, seen, held));
        timed_command(table_id, index, 1'b1, seen, what, word);
        written[key] = seen;
        timed_expect(table_id, index, seen, what);
        kinds[1]++;
      end else if (draw < 80) begin
        // Read any entry of any table
        stm_table_e any = stm_table_e'($urandom_range(int'(TBL_LAYOUT), int'(TBL_FLOW)));
        int entry = $urandom_range(table_size(any) - 1, 0);
        what = $sformatf("command %0d, read of table 0x%02h index %0d", number, any, entry);
        timed_command(any, entry, 1'b0, '0, what, seen);
        kinds[2]++;
      end else if (draw < 90) begin
        // Write a scheduling entry of a node in use back with its own value
        stm_table_e sched = (level == LEVEL_QUEUE) ? TBL_QUEUE_SCHED : (level == LEVEL_GROUP) ? TBL_GROUP_SCHED :
            TBL_PORT_SCHED;
        what = $sformatf("command %0d, table 0x%02h index %0d written back", number, sched, node);
        timed_command(sched, node, 1'b0, '0, what, seen);
        timed_command(sched, node, 1'b1, seen, what, word);
        timed_expect(sched, node, seen, what);
        kinds[3]++;
      end else if (draw < 95) begin
        // Write a calendar slot or a credit limit back with its own value
        stm_table_e port_table = ($urandom_range(1, 0) == 0) ? TBL_CALENDAR : TBL_PORT;
        int entry = $urandom_range(15, 0);
        logic [63:0] mask = (port_table == TBL_PORT) ? 64'hFFFF : 64'hF;
        what = $sformatf("command %0d, table 0x%02h index %0d written back", number, port_table, entry);
        timed_command(port_table, entry, 1'b0, '0, what, seen);
        timed_command(port_table, entry, 1'b1, seen, what, word);
        timed_command(port_table, entry, 1'b0, '0, what, word);
        if ((word & mask) !== (seen & mask)) fail($sformatf("%s: reads %h, expected %h", what, word & mask, seen & mask));
        kinds[4]++;
      end else begin
        // Write a queue's admission entry back with its own value
        what = $sformatf("command %0d, QUEUE %0d written back", number, queues[item]);
        timed_command(TBL_QUEUE, queues[item], 1'b0, '0, what, seen);
        if (seen !== buf_model.table_read(TBL_QUEUE, queues[item]))
          fail($sformatf("%s: reads %h, expected %h", what, seen, buf_model.table_read(TBL_QUEUE, queues[item])));
        timed_command(TBL_QUEUE, queues[item], 1'b1, seen, what, word);
        timed_expect(TBL_QUEUE, queues[item], seen, what);
        kinds[5]++;
      end
      if (number % 40 == 39)
        note($sformatf("%0d random commands, longest answer %0d cycles, %0d sent", number + 1, command_answer_worst,
                       sends_seen));
    end
    note($sformatf("%0d shaper writes, %0d write-backs, %0d reads, %0d scheduling, %0d port and %0d queue write-backs",
                   kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5]));
    eval_finish("eval_traffic_random", written, start_cycle, start_sends, start_releases);
  endtask
