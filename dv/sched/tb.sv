// Scheduler testbench

module tb;
  import stm_pkg::*;
  import stm_ref_pkg::*;

  localparam int SMALL_QUEUES = 64;
  localparam int SMALL_GROUPS = 8;
  localparam int SMALL_PORTS = 4;
  localparam int FULL_QUEUES = QUEUES_MAX;
  localparam int FULL_GROUPS = GROUPS_MAX;
  localparam int FULL_PORTS = PORTS_MAX;
  localparam int ANSWER_LIMIT = 16;
  localparam int SETTLE_CYCLES = 40;
  localparam int RESTART_PICK_GAP = 64;
  localparam int RESTART_SWEEP_MAX = 4100;
  localparam int FAIR_SLOTS = 1 << 15;
  localparam int REJOIN_CYCLES = 12;
  localparam int NOTICE_LAG = 8;
  // Cycles from the acknowledge of a rewrite that frees a parked node to its next pick
  localparam int REWRITE_PICK_LIMIT = 100;

  // Offer policies of the pacer model
  typedef enum int {
    OFFER_OFF,
    OFFER_FIXED,
    OFFER_RANDOM,
    OFFER_BACKLOG,
    OFFER_MODEL
  } offer_mode_e;

  // Clock, reset and size select
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  `include "tb_common.svh"

  // RAM write refusals, and those of the list units alone
  int unsigned ram_stall_percent = 0;
  int unsigned list_stall_percent = 0;

  bind stm_ram_1r1w stm_sched_stall_probe u_stall_probe (.i_clk(i_clk));

  // Driven inputs
  logic notice_valid = 1'b0;
  logic [QUEUE_W-1:0] notice_queue = '0;
  logic [GROUP_W-1:0] notice_group = '0;
  logic regroup_valid = 1'b0;
  logic switch_busy = 1'b0;
  logic block_valid = 1'b0;
  logic [QUEUE_W-1:0] block_queue = '0;
  logic block_set = 1'b0;
  logic unpick_valid = 1'b0;
  logic [QUEUE_W-1:0] unpick_queue = '0;
  logic switch_scan = 1'b0;
  logic switch_install = 1'b0;
  bit switch_stopped[PORTS_MAX];
  logic [QUEUE_W-1:0] regroup_queue = '0;
  logic [GROUP_W-1:0] regroup_group = '0;
  logic restart = 1'b0;
  logic offer_valid = 1'b0;
  logic [PORT_W-1:0] offer_port = '0;
  logic result_valid = 1'b0;
  logic [QUEUE_W-1:0] result_queue = '0;
  logic [LEN_W-1:0] result_len = '0;
  logic result_empty = 1'b0;
  stm_cfg_req_t cfg_req = '0;

  // Outputs of both sizes
  typedef struct packed {
    logic                 init_done;
    logic                 notice_ready;
    logic                 regroup_ready;
    logic                 walk_busy;
    logic                 offer_done;
    logic                 offer_taken;
    logic [PORT_W-1:0]    offer_port;
    logic [PORTS_MAX-1:0] port_backlog;
    logic                 switch_scan_done;
    logic [PORTS_MAX-1:0] switch_ports;
    logic                 switch_done;
    logic                 pick_valid;
    logic [QUEUE_W-1:0]   pick_queue;
    logic [PORT_W-1:0]    pick_port;
    stm_cfg_rsp_t         cfg_rsp;
  } dut_out_t;

  dut_out_t small_out;
  dut_out_t full_out;
  dut_out_t dut;
  logic [SMALL_PORTS-1:0] small_backlog;
  logic [SMALL_PORTS-1:0] small_switch_ports;

  assign small_out.port_backlog = PORTS_MAX'(small_backlog);
  assign small_out.switch_ports = PORTS_MAX'(small_switch_ports);
  assign dut = full ? full_out : small_out;

  stm_sched #(
      .QUEUES(SMALL_QUEUES),
      .GROUPS(SMALL_GROUPS),
      .PORTS (SMALL_PORTS)
  ) u_small (
      .i_clk(clk_small),
      .i_rst_n(rst_n),
      .i_restart(restart),
      .o_init_done(small_out.init_done),
      .i_notice_valid(notice_valid),
      .i_notice_queue(notice_queue),
      .i_notice_group(notice_group),
      .o_notice_ready(small_out.notice_ready),
      .i_regroup_valid(regroup_valid),
      .i_regroup_queue(regroup_queue),
      .i_regroup_group(regroup_group),
      .o_regroup_ready(small_out.regroup_ready),
      .o_walk_busy(small_out.walk_busy),
      .o_walk_running(),
      .i_block_valid(block_valid),
      .i_block_queue(block_queue),
      .i_block_set(block_set),
      .i_unpick_valid(unpick_valid),
      .i_unpick_queue(unpick_queue),
      .i_offer_valid(offer_valid),
      .i_offer_port(offer_port),
      .o_offer_done(small_out.offer_done),
      .o_offer_taken(small_out.offer_taken),
      .o_offer_port(small_out.offer_port),
      .o_offer_counted(),
      .o_offer_left(),
      .o_port_backlog(small_backlog),
      .o_pick_valid(small_out.pick_valid),
      .o_pick_queue(small_out.pick_queue),
      .o_pick_port(small_out.pick_port),
      .i_result_valid(result_valid),
      .i_result_queue(result_queue),
      .i_result_len(result_len),
      .i_result_empty(result_empty),
      .i_switch_busy(switch_busy),
      .i_switch_scan(switch_scan),
      .o_switch_scan_done(small_out.switch_scan_done),
.o_switch_ports(small_switch_ports),
      .i_switch_install(switch_install),
      .o_switch_done(small_out.switch_done),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(small_out.cfg_rsp)
  );

  stm_sched #(
      .QUEUES(FULL_QUEUES),
      .GROUPS(FULL_GROUPS),
      .PORTS (FULL_PORTS)
  ) u_full (
      .i_clk(clk_full),
      .i_rst_n(rst_n),
      .i_restart(restart),
      .o_init_done(full_out.init_done),
      .i_notice_valid(notice_valid),
      .i_notice_queue(notice_queue),
      .i_notice_group(notice_group),
      .o_notice_ready(full_out.notice_ready),
      .i_regroup_valid(regroup_valid),
      .i_regroup_queue(regroup_queue),
      .i_regroup_group(regroup_group),
      .o_regroup_ready(full_out.regroup_ready),
      .o_walk_busy(full_out.walk_busy),
      .o_walk_running(),
      .i_block_valid(block_valid),
      .i_block_queue(block_queue),
      .i_block_set(block_set),
      .i_unpick_valid(unpick_valid),
      .i_unpick_queue(unpick_queue),
      .i_offer_valid(offer_valid),
      .i_offer_port(offer_port),
      .o_offer_done(full_out.offer_done),
      .o_offer_taken(full_out.offer_taken),
      .o_offer_port(full_out.offer_port),
      .o_offer_counted(),
      .o_offer_left(),
      .o_port_backlog(full_out.port_backlog),
      .o_pick_valid(full_out.pick_valid),
      .o_pick_queue(full_out.pick_queue),
      .o_pick_port(full_out.pick_port),
      .i_result_valid(result_valid),
      .i_result_queue(result_queue),
      .i_result_len(result_len),
      .i_result_empty(result_empty),
      .i_switch_busy(switch_busy),
      .i_switch_scan(switch_scan),
      .o_switch_scan_done(full_out.switch_scan_done),
      .o_switch_ports(full_out.switch_ports),
      .i_switch_install(switch_install),
      .o_switch_done(full_out.switch_done),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(full_out.cfg_rsp)
  );

  // Test state
  // A notice, or a group change of a queue when regroup is set
  typedef struct {
    int queue;
    int group;
    int len;
    bit regroup;
  } notice_t;

  typedef struct {
    int port;
    int cycle;
  } offer_t;

  typedef struct {
    int queue;
    int len;
    int due;
  } result_t;

  ref_sched model;
  int queues;
  int groups;
  int ports;
  bit trace = 1'b0;

  // Buffer manager side
  notice_t notice_fifo[$];
  int notice_gap_percent = 0;
  int skid_left = NOTICE_SKID;
  int skid_use_percent = 50;
  int notices_after_ready_fell = 0;
  int regroups_done = 0;
  int walk_until = -1;
  int port_change_cycle[];
  int port_from[];
  int last_refused[PORTS_MAX];
  int group_lag_empty[GROUPS_MAX];
  offer_t group_notice_log[$];
  int recent_notices[$];
  int regroup_cycle[];
  int regroup_from[];
  int notice_len_now = 0;
  int lengths[][$];
  int pending_notices[];
  int next_group[];
  int in_flight[];
  result_t result_fifo[$];
  int result_latency_min = 7;
  int result_latency_max = 7;
  int last_result_due = 0;

  // Pacer side
  offer_mode_e offer_mode = OFFER_OFF;
  int offer_fixed_port = 0;
  int offer_percent = 100;
  int offer_every = 1;
  offer_t offers_open[$];

  // Config bus
  stm_cfg_req_t cfg_request;
  bit cfg_send = 1'b0;
  bit cfg_busy = 1'b0;
  bit cfg_acked = 1'b0;
  int cfg_sent_cycle = 0;
  stm_cfg_rsp_t cfg_answer;

  // Error monitor side: 0 release, 1 block, 2 unpick
  typedef struct {
    int queue;
    int kind;
  } hook_t;

  hook_t hook_fifo[$];
  int block_cycle[];

  // Scoreboard state
  int notice_cycles[][$];
  int last_event_cycle[];
  int group_event_cycle[];
  int mode_since[];
  int port_mode_since[];
  int group_ready_cycle[];
  longint group_bytes[];
  bit members[][int];
  longint bytes[];
  int picks_of[];
  bit starved[];
  int offers_made = 0;
  int offers_taken = 0;
  int offers_answered = 0;
  int answers_at_last_take = 0;
  int answer_latency_min = 1 << 30;
  int answer_latency_max = 0;
  int results_sent = 0;
  int sp_checks = 0;
  bit sp_checks_on = 1'b1;
  int last_activity_cycle = 0;
  int pick_sequence[$];
  int pick_cycles[$];

  // FIFO fairness of one list, on queue or group ids
  bit fair_on = 1'b0;
  bit fair_by_group = 1'b0;
  int fair_count = 0;
  int fair_last[int];
  bit fair_stayed[int];
  int fair_tree[];
  int fair_violations = 0;

  function automatic void fail(input string message);
    errors++;
    if (first_error == "") first_error = message;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Fairness tree

  function automatic void fair_reset();
    fair_tree = new[2 * FAIR_SLOTS];
    foreach (fair_tree[index]) fair_tree[index] = -1;
    fair_last.delete();
    fair_stayed.delete();
    fair_count = 0;
  endfunction

  function automatic void fair_set(input int slot, input int value);
    int node = slot + FAIR_SLOTS;
    fair_tree[node] = value;
    while (node > 1) begin
      node = node / 2;
      fair_tree[node] = (fair_tree[2*node] > fair_tree[2*node+1]) ? fair_tree[2*node] :
          fair_tree[2*node+1];
    end
  endfunction

  // Largest previous-pick index over slots first..last
  function automatic int fair_max(input int first, input int last);
    int result = -1;
    int low = first + FAIR_SLOTS;
    int high = last + FAIR_SLOTS + 1;
    while (low < high) begin
      if (low % 2 == 1) begin
        if (fair_tree[low] > result) result = fair_tree[low];
        low++;
      end
      if (high % 2 == 1) begin
        high--;
        if (fair_tree[high] > result) result = fair_tree[high];
      end
      low = low / 2;
      high = high / 2;
    end
    return result;
  endfunction

  // A listed id goes behind every id listed before it, so no id is served twice between two of its turns
  function automatic void fair_pick(input int id, input bit stays_listed);
    int previous = fair_last.exists(id) ? fair_last[id] : -1;
    if (fair_count >= FAIR_SLOTS) return;
    if (previous >= 0 && fair_stayed[id] && previous + 1 < fair_count) begin
      int overtaker = fair_max(previous + 1, fair_count - 1);
      if (overtaker > previous) begin
        fair_violations++;
        fail($sformatf("%s %0d at pick %0d: another was served twice since its turn at pick %0d",
                       fair_by_group ? "group" : "queue", id, fair_count, previous));
      end
    end
    fair_set(fair_count, previous);
    fair_last[id] = fair_count;
    fair_stayed[id] = stays_listed;
    fair_count++;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard

  function automatic void take_answer();
    offer_t offer;
    if (dut.offer_done !== 1'b1) begin
      if (dut.pick_valid === 1'b1) fail("pick without an offer answer");
      return;
    end
    offers_answered++;
    last_activity_cycle = cycle;
    if (offers_open.size() == 0) begin
      fail("offer answer without an offer");
      return;
    end
    offer = offers_open.pop_front();
    if (int'(dut.offer_port) != offer.port) begin
      fail($sformatf("answer for port %0d, oldest offer was port %0d", dut.offer_port,
                     offer.port));
    end
    if (cycle - offer.cycle < answer_latency_min) answer_latency_min = cycle - offer.cycle;
    if (cycle - offer.cycle > answer_latency_max) answer_latency_max = cycle - offer.cycle;
    if (dut.offer_taken !== dut.pick_valid) begin
      fail($sformatf("answer taken %0d with pick valid %0d", dut.offer_taken, dut.pick_valid));
    end
    if (dut.offer_taken !== 1'b1) last_refused[offer.port] = cycle;
    if (dut.offer_taken === 1'b1) begin
      offers_taken++;
      answers_at_last_take = offers_answered;
    end
    if (dut.pick_valid === 1'b1) take_pick(offer.port);
  endfunction

  function automatic void take_pick(input int port);
    int queue = int'(dut.pick_queue);
    int group;
    int len;
    result_t result;
    if (queue >= queues) begin
      fail($sformatf("pick of queue %0d beyond the table", queue));
      return;
    end
    group = model.queue_group[queue];
    if (int'(dut.pick_port) != port) begin
      fail($sformatf("pick of queue %0d for port %0d, offer was port %0d", queue, dut.pick_port,
                     port));
    end
    // Picks made before a change of group or port may still come for the old port
    if (model.group_port[group] != port &&
        !(cycle - regroup_cycle[queue] <= ANSWER_LIMIT &&
          model.group_port[regroup_from[queue]] == port) &&
        !(cycle - port_change_cycle[group] <= ANSWER_LIMIT && port_from[group] == port)) begin
      fail($sformatf("pick of queue %0d of group %0d (port %0d) on an offer of port %0d", queue,
                     group, model.group_port[group], port));
    end
    if (trace) $display("TRACE cycle %0d: pick queue %0d port %0d", cycle, queue, port);
    if (model.blocked[queue] && cycle - block_cycle[queue] > ANSWER_LIMIT) begin
      fail($sformatf("pick of queue %0d, blocked since cycle %0d", queue, block_cycle[queue]));
    end
    if (model.backlog[queue] > 0) begin
      sp_check(queue);
      port_sp_check(group);
    end
    if (!model.pick(queue)) begin
      fail($sformatf("pick of queue %0d without backlog", queue));
      return;
    end
    last_event_cycle[queue] = cycle;
    group_event_cycle[group] = cycle;
    if (model.backlog[queue] == 0) begin
      members[group].delete(queue);
      starved[queue] = 1'b1;
    end

    len = lengths[queue].pop_front();
    void'(notice_cycles[queue].pop_front());
    bytes[queue] += len;
    group_bytes[group] += len;
    recent_notices.delete();
    for (int index = group_notice_log.size() - 1; index >= 0; index--) begin
      if (group_notice_log[index].cycle < cycle - NOTICE_LAG) break;
      if (group_notice_log[index].port == group) recent_notices.push_back(index);
    end
    if (model.group_backlog[group] - recent_notices.size() <= 0) group_lag_empty[group] = cycle;
    picks_of[queue]++;
    pick_sequence.push_back(queue);
    pick_cycles.push_back(cycle);
    if (fair_on) begin
      if (fair_by_group) fair_pick(group, model.group_backlog[group] > 0);
      else fair_pick(queue, model.backlog[queue] > 0);
    end

    // Schedule the result in pick order
    result.queue = queue;
    result.len = len;
    result.due = cycle + $urandom_range(result_latency_max, result_latency_min);
    if (result.due <= last_result_due) result.due = last_result_due + 1;
    last_result_due = result.due;
    result_fifo.push_back(result);
    in_flight[queue]++;
  endfunction

  // Cycle of the oldest element of a group
  function automatic int oldest_notice(input int group);
    int oldest = cycle;
    bit queued[int];
    queued = members[group];
    foreach (queued[queue]) begin
      if (!model.blocked[queue] && notice_cycles[queue].size() > 0 &&
          notice_cycles[queue][0] < oldest) begin
        oldest = notice_cycles[queue][0];
      end
    end
    return oldest;
  endfunction

  // No group of a higher class may wait in an SP port once its notice has settled
  function automatic void port_sp_check(input int group);
    int port = model.group_port[group];
    if (!sp_checks_on) return;
    if (model.port_mode[port] != int'(ARB_SP) || cycle - port_mode_since[port] < SETTLE_CYCLES) return;

    // A group pick that found its queue's class just emptied is answered not taken, and the
    // group rejoins its class list a few cycles later. So does a group whose count ran out
    // while its latest notices were still on their way.
    if (cycle - last_refused[port] <= REJOIN_CYCLES) return;
    for (int other = 0; other < groups; other++) begin
      if (other != group && model.group_port[other] == port && model.group_backlog[other] > 0 &&
          model.group_priority[other] < model.group_priority[group] &&
          cycle - group_ready_cycle[other] >= SETTLE_CYCLES &&
          cycle - group_lag_empty[other] > REJOIN_CYCLES &&
          oldest_notice(other) <= cycle - SETTLE_CYCLES) begin
        fail($sformatf("SP port %0d picked group %0d (priority %0d) while group %0d (priority %0d) holds an element noticed %0d cycles ago",
                       port, group, model.group_priority[group], other,
                       model.group_priority[other], cycle - oldest_notice(other)));
        return;
      end
    end
    sp_checks++;
  endfunction

  // No element of a higher class may wait in an SP group once its notice has settled
  function automatic void sp_check(input int queue);
    int group = model.queue_group[queue];
    bit waiting[int];
    if (!sp_checks_on) return;
    if (model.group_mode[group] != int'(ARB_SP) || cycle - mode_since[group] < SETTLE_CYCLES) return;
    waiting = members[group];
    foreach (waiting[other]) begin
      if (other != queue && !model.blocked[other] &&
          model.priority_level[other] < model.priority_level[queue] &&
          cycle - notice_cycles[other][0] >= SETTLE_CYCLES) begin
        fail($sformatf("SP group %0d picked queue %0d (priority %0d) while queue %0d (priority %0d) holds an element noticed %0d cycles ago",
                       group, queue, model.priority_level[queue], other,
                       model.priority_level[other], cycle - notice_cycles[other][0]));
        return;
      end
    end
    sp_checks++;
  endfunction

  function automatic void take_config();
    if (dut.cfg_rsp.ack === 1'b1) begin
      if (!cfg_busy || cfg_acked) fail("config acknowledge without a request");
      cfg_answer = dut.cfg_rsp;
      cfg_acked = 1'b1;
    end else if (dut.cfg_rsp !== '0) begin
      fail($sformatf("config response %h without an acknowledge", dut.cfg_rsp));
    end
  endfunction

  // A group change taken at this edge
  function automatic void take_regroup();
    int queue = int'(regroup_queue);
    int group = int'(regroup_group);
    int old = model.queue_group[queue];
    if (trace) $display("TRACE cycle %0d: regroup queue %0d from group %0d to %0d", cycle, queue, old, group);
    if (members[old].exists(queue)) begin
      members[old].delete(queue);
      members[group][queue] = 1'b1;
    end
    if (model.group_backlog[group] == 0 && model.backlog[queue] > 0) group_ready_cycle[group] = cycle;
    regroup_cycle[queue] = cycle;
    regroup_from[queue] = old;
    if (old != group) note_walk(old, queue);
    model.regroup(queue, group);
    mode_since[group] = (walk_until > cycle) ? walk_until : cycle;
    port_mode_since[model.group_port[group]] = mode_since[group];
    group_event_cycle[old] = cycle;
    group_event_cycle[group] = cycle;
    last_event_cycle[queue] = cycle;
    last_activity_cycle = cycle;
    regroups_done++;
  endfunction

  // Inputs that the unit takes at this edge
  function automatic void take_inputs();
    if (notice_valid) begin
      int queue = int'(notice_queue);
      int group = int'(notice_group);
      if (model.backlog[queue] == 0) members[group][queue] = 1'b1;
      if (model.group_backlog[group] == 0) group_ready_cycle[group] = cycle;
      group_notice_log.push_back('{port: group, cycle: cycle});
      if (group_notice_log.size() > 64) void'(group_notice_log.pop_front());
      notice_cycles[queue].push_back(cycle);
      model.notice(queue, group);
      if (trace) $display("TRACE cycle %0d: notice queue %0d group %0d", cycle, queue, group);
      lengths[queue].push_back(notice_len_now);
      pending_notices[queue]--;
      last_event_cycle[queue] = cycle;
      group_event_cycle[group] = cycle;
      last_activity_cycle = cycle;
    end
    if (offer_valid) begin
      offer_t offer;
      offer.port = int'(offer_port);
      offer.cycle = cycle;
      offers_open.push_back(offer);
      offers_made++;
    end
    if (result_valid) results_sent++;
    if (block_valid) begin
      int queue = int'(block_queue);
      model.block(queue, block_set);
      block_cycle[queue] = cycle;
      if (trace) $display("TRACE cycle %0d: block queue %0d set %0d", cycle, queue, block_set);
    end
    if (unpick_valid) begin
      int queue = int'(unpick_queue);
      int group = model.queue_group[queue];
      if (!model.unpick(queue)) begin
        fail($sformatf("unpick of queue %0d with backlog %0d, blocked %0d", queue,
                       model.backlog[queue] + 1, model.blocked[queue]));
      end else begin
        void'(lengths[queue].pop_front());
        void'(notice_cycles[queue].pop_front());
        if (model.backlog[queue] == 0) members[group].delete(queue);
      end
      if (trace) $display("TRACE cycle %0d: unpick queue %0d", cycle, queue);
    end
  endfunction

  function automatic int choose_port();
    int candidates[$];
    case (offer_mode)
      OFFER_FIXED: return offer_fixed_port;
      OFFER_RANDOM: return $urandom_range(ports - 1, 0);
      OFFER_BACKLOG: begin
        for (int port = 0; port < ports; port++) if (dut.port_backlog[port]) candidates.push_back(port);
        if (candidates.size() == 0 || $urandom_range(9, 0) == 0) return $urandom_range(ports - 1, 0);
        return candidates[$urandom_range(candidates.size() - 1, 0)];
      end
      OFFER_MODEL: begin
        for (int port = 0; port < ports; port++) begin
          if (model.port_has_backlog(port) && !switch_stopped[port]) candidates.push_back(port);
        end
        if (candidates.size() == 0) return -1;
        return candidates[$urandom_range(candidates.size() - 1, 0)];
      end
      default: return -1;
    endcase
  endfunction

  // One process drives every input, so each signal gets exactly one assignment per edge
  always @(posedge clk) begin
    logic next_notice_valid;
    logic next_regroup_valid;
    logic next_block_valid;
    logic next_unpick_valid;
    logic next_offer_valid;
    logic next_result_valid;
    stm_cfg_req_t next_cfg;
    next_notice_valid = 1'b0;
    next_regroup_valid = 1'b0;
    next_block_valid = 1'b0;
    next_unpick_valid = 1'b0;
    next_offer_valid = 1'b0;
    next_result_valid = 1'b0;
    next_cfg = '0;
    if (rst_n) begin
      take_answer();
      if (offers_open.size() > 0 && cycle - offers_open[0].cycle > ANSWER_LIMIT) begin
        fail($sformatf("offer of port %0d from cycle %0d not answered", offers_open[0].port,
                       offers_open[0].cycle));
        void'(offers_open.pop_front());
      end
      take_config();
      take_inputs();

      // Notice within the ready and its skid, or a group change held until taken
      if (regroup_valid && dut.regroup_ready === 1'b1) begin
        take_regroup();
        next_regroup_valid = 1'b0;
      end else if (regroup_valid) begin
        next_regroup_valid = 1'b1;
      end
      if (dut.notice_ready === 1'b1) skid_left = NOTICE_SKID;
      if (!next_regroup_valid && notice_fifo.size() > 0 && notice_fifo[0].regroup) begin
        automatic notice_t item = notice_fifo.pop_front();
        next_regroup_valid = 1'b1;
        regroup_queue <= QUEUE_W'(item.queue);
        regroup_group <= GROUP_W'(item.group);
      end else if (!next_regroup_valid && notice_fifo.size() > 0 &&
                   $urandom_range(99, 0) >= notice_gap_percent &&
                   (ram_stall_percent == 0 || $urandom_range(3, 0) == 0) &&
                   (dut.notice_ready === 1'b1 ||
                    (skid_left > 0 && $urandom_range(99, 0) < skid_use_percent))) begin
        automatic notice_t item = notice_fifo.pop_front();
        if (dut.notice_ready !== 1'b1) begin
          skid_left--;
          notices_after_ready_fell++;
        end
        next_notice_valid = 1'b1;
        notice_queue <= QUEUE_W'(item.queue);
        notice_group <= GROUP_W'(item.group);
        notice_len_now = item.len;
      end

      // Offer
      if (offer_mode != OFFER_OFF && dut.init_done && cycle % offer_every == 0 &&
          $urandom_range(99, 0) < offer_percent) begin
        automatic int port = choose_port();
        if (port >= 0) begin
          next_offer_valid = 1'b1;
          offer_port <= PORT_W'(port);
        end
      end

      // Result
      if (result_fifo.size() > 0 && result_fifo[0].due <= cycle) begin
        automatic result_t item = result_fifo.pop_front();
        next_result_valid = 1'b1;
        in_flight[item.queue]--;
        result_queue <= QUEUE_W'(item.queue);
        result_len <= LEN_W'(item.len);
        result_empty <= 1'b0;
      end

      // Block, release or unpick, one per cycle
      if (hook_fifo.size() > 0) begin
        automatic hook_t item = hook_fifo.pop_front();
        if (item.kind == 2) begin
          next_unpick_valid = 1'b1;
          unpick_queue <= QUEUE_W'(item.queue);
        end else begin
          next_block_valid = 1'b1;
          block_queue <= QUEUE_W'(item.queue);
          block_set <= (item.kind == 1);
        end
      end

      // Config request
      if (cfg_send) begin
        next_cfg = cfg_request;
        cfg_send = 1'b0;
        cfg_sent_cycle = cycle + 1;
      end
    end
    notice_valid <= next_notice_valid;
    regroup_valid <= next_regroup_valid;
    block_valid <= next_block_valid;
    unpick_valid <= next_unpick_valid;
    offer_valid <= next_offer_valid;
    result_valid <= next_result_valid;
    cfg_req <= next_cfg;
  end

  // ---------------------------------------------------------------------------
  // Bus-functional tasks

  task automatic step(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic notice(input int queue, input int count = 1, input int len = LEN_MAX,
                        input int group = -1);
    for (int index = 0; index < count; index++) begin
      notice_t item;
      item.queue = queue;
      item.group = (group >= 0) ? group : next_group[queue];
      next_group[queue] = item.group;
      item.len = (len > 0) ? len : $urandom_range(LEN_MAX, LEN_MIN);
      item.regroup = 1'b0;
      notice_fifo.push_back(item);
      pending_notices[queue]++;
    end
  endtask

  // Queue a group change of a queue behind the notices sent so far
  task automatic regroup(input int queue, input int group);
    notice_t item;
    item.queue = queue;
    item.group = group;
    item.len = 0;
    item.regroup = 1'b1;
    next_group[queue] = group;
    notice_fifo.push_back(item);
  endtask

  task automatic wait_notices();
    while (notice_fifo.size() > 0 || regroup_valid) step();
    step(2);
  endtask

  // Send one config request and wait for its acknowledge
  task automatic cfg_access(input bit write, input logic [7:0] table_id, input int index,
                            input logic [63:0] data, output bit acked, output bit error,
                            output logic [63:0] read_data);
    cfg_request.valid = 1'b1;
    cfg_request.write = write;
    cfg_request.table_id = table_id;
    cfg_request.index = 16'(index);
    cfg_request.data = data;
    cfg_acked = 1'b0;
    cfg_busy = 1'b1;
    cfg_send = 1'b1;
    while (cfg_send) step();
    while (!cfg_acked && cycle - cfg_sent_cycle <= CFG_ACK_TIMEOUT) step();
    step();
    cfg_busy = 1'b0;
    acked = cfg_acked;
    error = cfg_answer.error;
    read_data = cfg_answer.data;
  endtask

  // Write a table entry and compare the outcome with the model
  task automatic table_write(input logic [7:0] table_id, input int index, input logic [63:0] data,
                             output bit error);
    ref_verdict_e verdict;
    ref_verdict_e verdict_acked;
    int sent = cycle;
    bit acked;
    logic [63:0] read_data;
    bit moved = 1'b0;
    bit needs_walk;
    verdict = model.verdict(table_id, index, data);
    needs_walk = (verdict == VERDICT_ACCEPT) && model.needs_walk(table_id, index, data);
    cfg_access(1'b1, table_id, index, data, acked, error, read_data);
    verdict_acked = model.verdict(table_id, index, data);

    // A write that needs a walk is refused while an earlier walk may still run
    if (verdict == VERDICT_ACCEPT && model.moves_children(table_id, index, data) &&
        sent <= walk_until) begin
      verdict = VERDICT_EITHER;
    end

    // Backlog that moved around the request makes the outcome timing dependent
    if (table_id == TBL_QUEUE_SCHED) begin
      moved = index < queues && last_event_cycle[index] >= sent - 8;
    end else if (table_id == TBL_GROUP_SCHED) begin
      moved = index < groups && group_event_cycle[index] >= sent - 8;
    end else begin
      for (int group = 0; group < groups; group++) begin
        if (model.group_port[group] == index && group_event_cycle[group] >= sent - 8) moved = 1'b1;
      end
    end
    if (moved || verdict != verdict_acked) verdict = VERDICT_EITHER;
    if (!acked) begin
      fail($sformatf("no acknowledge for table %0d index %0d", table_id, index));
      error = 1'b1;
      return;
    end
    if (verdict == VERDICT_ACCEPT && error) begin
      fail($sformatf("table %0d index %0d write %h refused, expected accepted", table_id, index,
                     data));
    end
    if (verdict == VERDICT_REFUSE && !error) begin
      if (table_id == TBL_QUEUE_SCHED) begin
        fail($sformatf("table %0d index %0d write %h accepted, expected refused (backlog %0d, priority %0d)",
                       table_id, index, data, model.backlog[index], model.priority_level[index]));
      end else if (table_id == TBL_GROUP_SCHED) begin
        fail($sformatf("table %0d index %0d write %h accepted, expected refused (backlog %0d, mode %0d, port %0d, priority %0d)",
                       table_id, index, data, model.group_backlog[index], model.group_mode[index],
                       model.group_port[index], model.group_priority[index]));
      end else begin
        fail($sformatf("table %0d index %0d write %h accepted, expected refused (mode %0d)",
                       table_id, index, data, model.port_mode[index]));
      end
    end
    if (trace) begin
      $display("TRACE cycle %0d: table %0d index %0d write %h sent %0d error %0d verdict %s",
               cycle, table_id, index, data, sent, error, verdict.name());
    end
    if (!error && index < model_size(table_id) &&
        (needs_walk || model.needs_walk(table_id, index, data))) begin
      note_walk(table_id == TBL_PORT_SCHED ? -1 : walked_group(table_id, index), index);
    end
    if (!error) begin
      int settle_start = (walk_until > cycle) ? walk_until : cycle;
      if (table_id == TBL_GROUP_SCHED && index < groups &&
          int'(data[1:0]) != model.group_mode[index]) begin
        mode_since[index] = settle_start;
      end
      if (table_id == TBL_QUEUE_SCHED && index < queues &&
          int'(data[2:0]) != model.priority_level[index]) begin
        mode_since[model.queue_group[index]] = settle_start;
      end
      if (table_id == TBL_PORT_SCHED && index < ports &&
          int'(data[1:0]) != model.port_mode[index]) begin
        port_mode_since[index] = settle_start;
      end
      if (table_id == TBL_GROUP_SCHED && index < groups &&
          int'(data[11:8]) != model.group_port[index]) begin
        int new_port = int'(data[11:8]);
        port_change_cycle[index] = cycle;
        port_from[index] = model.group_port[index];
        if (new_port < ports) port_mode_since[new_port] = settle_start;
      end
      if (table_id == TBL_GROUP_SCHED && index < groups &&
          int'(data[18:16]) != model.group_priority[index]) begin
        port_mode_since[model.group_port[index]] = settle_start;
      end
      if (index < model_size(table_id)) model.table_apply(table_id, index, data);
    end
  endtask

  // Queue-level parent of a table write
  function automatic int walked_group(input logic [7:0] table_id, input int index);
    return (table_id == TBL_QUEUE_SCHED) ? model.queue_group[index] : index;
  endfunction

  // Keep the time by which a walk of a group's queues and of every port's groups has ended
  function automatic void note_walk(input int group, input int index);
    int children = 0;
    for (int other = 0; other < groups; other++) if (model.group_backlog[other] > 0) children++;
    if (group >= 0) begin
      for (int queue = 0; queue < queues; queue++) begin
        if (model.queue_group[queue] == group && model.backlog[queue] > 0) children++;
      end
    end
    walk_until = cycle + 2 * (children + 2 * CLASSES) + 64;
  endfunction

  function automatic int model_size(input logic [7:0] table_id);
    if (table_id == TBL_QUEUE_SCHED) return queues;
    if (table_id == TBL_GROUP_SCHED || table_id == TBL_LAYOUT_GRP) return groups;
    return ports;
  endfunction

  task automatic expect_write(input logic [7:0] table_id, input int index,
                              input logic [63:0] data, input bit refused);
    bit error;
    table_write(table_id, index, data, error);
    if (error != refused) begin
      fail($sformatf("table %0d index %0d write %h: error %0d, expected %0d", table_id, index,
                     data, error, refused));
    end
  endtask

  task automatic table_check(input logic [7:0] table_id, input int index);
    bit acked;
    bit error;
    logic [63:0] seen;
    logic [63:0] expected = model.table_read(table_id, index);
    cfg_access(1'b0, table_id, index, '0, acked, error, seen);
    if (!acked || error) begin
      fail($sformatf("table %0d index %0d read: acknowledge %0d error %0d", table_id, index,
                     acked, error));
    end else if (seen != expected) begin
      fail($sformatf("table %0d index %0d reads %h, expected %h", table_id, index, seen,
                     expected));
    end
  endtask

  task automatic set_queue(input int queue, input int priority_level, input int quantum);
    expect_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(PRIO_W'(priority_level),
                                                          QUANTUM_W'(quantum)), 1'b0);
  endtask

  task automatic set_group(input int group, input int mode, input int port,
                           input int priority_level = -1, input int quantum = -1);
    if (priority_level < 0) priority_level = model.group_priority[group];
    if (quantum < 0) quantum = model.group_quantum[group];
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'(mode), PORT_W'(port),
                                                          PRIO_W'(priority_level),
                                                          QUANTUM_W'(quantum)), 1'b0);
  endtask

  task automatic set_port(input int port, input int mode);
    expect_write(TBL_PORT_SCHED, port, pack_port_sched(2'(mode)), 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers

  // Wait until a walk started by the last writes may have ended
  task automatic wait_walk();
    while (cycle <= walk_until) step();
  endtask

  // Offer until every notice is picked and every result is back
  task automatic drain(input string label, input int limit = 200000);
    int start = cycle;
    offer_mode = OFFER_MODEL;
    offer_percent = 100;
    forever begin
      step();
      if (notice_fifo.size() == 0 && model.picks + model.unpicks + model.discards == model.notices &&
          offers_open.size() == 0 &&
          result_fifo.size() == 0 && !notice_valid && !result_valid)
        break;
      if (cycle - start > limit) begin
        fail($sformatf("%s: %0d notices not picked after %0d cycles", label,
                       model.notices - model.picks, limit));
        break;
      end
    end
    offer_mode = OFFER_OFF;
    step(4);
    $display("cycle %0d: %s drained, %0d notices, %0d picks, %0d of %0d offers taken", cycle,
             label, model.notices, model.picks, offers_taken, offers_made);
  endtask

  // Port backlog must agree with the picks still possible once everything is still
  task automatic check_port_backlog();
    int stale_offers = 0;
    step(SETTLE_CYCLES);

    // A group whose backlog left with a queue that changed group is dropped when its port is
    // next offered, so offer such ports as the pacer would
    for (int round = 0; round < 4; round++) begin
      for (int port = 0; port < ports; port++) begin
        if (dut.port_backlog[port] && !model.port_has_backlog(port)) begin
          offer_mode = OFFER_FIXED;
          offer_fixed_port = port;
          offer_percent = 100;
          step();
          offer_mode = OFFER_OFF;
          step(ANSWER_LIMIT);
          stale_offers++;
        end
      end
    end
    if (stale_offers > 0) $display("cycle %0d: %0d offers dropped stale groups", cycle, stale_offers);
    step(SETTLE_CYCLES);
    for (int port = 0; port < ports; port++) begin
      if (dut.port_backlog[port] !== model.port_has_backlog(port)) begin
        fail($sformatf("port %0d backlog bit %0d, expected %0d", port, dut.port_backlog[port],
                       model.port_has_backlog(port)));
      end
    end
  endtask

  task automatic check_end();
    if (model.picks + model.unpicks + model.discards != model.notices) begin
      fail($sformatf("%0d notices, %0d picks", model.notices, model.picks));
    end
    if (offers_answered != offers_made) begin
      fail($sformatf("%0d offers, %0d answers", offers_made, offers_answered));
    end
    if (results_sent != model.picks) fail($sformatf("%0d picks, %0d results", model.picks, results_sent));
    $display("answer latency %0d to %0d cycles, %0d strict-priority checks", answer_latency_min,
             answer_latency_max, sp_checks);
  endtask

  function automatic void clear_stats();
    foreach (group_bytes[group]) group_bytes[group] = 0;
    foreach (bytes[queue]) begin
      bytes[queue] = 0;
      picks_of[queue] = 0;
      starved[queue] = 1'b0;
    end
    pick_sequence.delete();
    pick_cycles.delete();
  endfunction

  // Keep every member queue backlogged with random lengths
  task automatic keep_backlog(input int members_list[], input int target, input int len,
                              input int picks_wanted);
    longint first = model.picks;
    while (model.picks - first < picks_wanted) begin
      if (notice_fifo.size() < 2) begin
        int best = -1;
        int best_level = target;
        foreach (members_list[index]) begin
          int queue = members_list[index];
          int level = model.backlog[queue] + pending_notices[queue];
          if (level < best_level) begin
            best = queue;
            best_level = level;
          end
        end
        if (best >= 0) notice(best, 1, len);
      end
      step();
    end
  endtask

  // Compare byte shares of queues kept backlogged with the model
  task automatic check_shares(input string label, input int members_list[], input real tolerance);
    real expected[];
    longint total = 0;
    model.shares(members_list, expected);
    foreach (members_list[index]) total += bytes[members_list[index]];
    foreach (members_list[index]) begin
      int queue = members_list[index];
      real seen = (total > 0) ? real'(bytes[queue]) / real'(total) : 0.0;
      $display("MEASURE %s queue %0d quantum %0d priority %0d picks %0d bytes %0d share %.4f expected %.4f",
               label, queue, model.quantum[queue], model.priority_level[queue], picks_of[queue],
               bytes[queue], seen, expected[index]);
      if (starved[queue]) fail($sformatf("%s: queue %0d ran out of backlog during the measurement",
                                         label, queue));
      if (expected[index] == 0.0 && bytes[queue] != 0) begin
        fail($sformatf("%s: queue %0d got %0d bytes, expected none", label, queue, bytes[queue]));
      end
      if (expected[index] > 0.0 && (seen < expected[index] * (1.0 - tolerance) ||
                                    seen > expected[index] * (1.0 + tolerance))) begin
        fail($sformatf("%s: queue %0d byte share %.4f, expected %.4f within %.0f%%", label,
                       queue, seen, expected[index], tolerance * 100.0));
      end
    end
  endtask

  // Compare byte shares of groups kept backlogged with the model
  task automatic check_group_shares(input string label, input int groups_list[],
                                    input real tolerance);
    real expected[];
    longint total = 0;
    model.group_shares(groups_list, expected);
    foreach (groups_list[index]) total += group_bytes[groups_list[index]];
    foreach (groups_list[index]) begin
      int group = groups_list[index];
      real seen = (total > 0) ? real'(group_bytes[group]) / real'(total) : 0.0;
      $display("MEASURE %s group %0d quantum %0d priority %0d bytes %0d share %.4f expected %.4f",
               label, group, model.group_quantum[group], model.group_priority[group],
               group_bytes[group], seen, expected[index]);
      if (expected[index] == 0.0 && group_bytes[group] != 0) begin
        fail($sformatf("%s: group %0d got %0d bytes, expected none", label, group,
                       group_bytes[group]));
      end
      if (expected[index] > 0.0 && (seen < expected[index] * (1.0 - tolerance) ||
                                    seen > expected[index] * (1.0 + tolerance))) begin
        fail($sformatf("%s: group %0d byte share %.4f, expected %.4f within %.0f%%", label,
                       group, seen, expected[index], tolerance * 100.0));
      end
    end
  endtask

  // Picks per offer up to the last pick
  task automatic measure_rate(input string label, input int offers_at_start,
                              input int taken_at_start, input real minimum);
    int offers = answers_at_last_take - offers_at_start;
    real rate = (offers > 0) ? real'(offers_taken - taken_at_start) / real'(offers) : 0.0;
    $display("MEASURE %s picks_per_offer %.4f (%0d picks, %0d offers, %0d%% RAM writes refused)",
             label, rate, offers_taken - taken_at_start, offers,
             ram_stall_percent);
    if (ram_stall_percent == 0 && rate < minimum) begin
      fail($sformatf("%s: %.4f picks per offer, expected at least %.3f", label, rate, minimum));
    end
  endtask

  // Offer one port until a given number of picks, counting only offers while picks remain
  task automatic offer_until(input int port, input longint picks_target, input int limit);
    int start = cycle;
    offer_mode = OFFER_FIXED;
    offer_fixed_port = port;
    offer_percent = 100;
    while (model.picks < picks_target && cycle - start < limit) step();
    offer_mode = OFFER_OFF;
    if (model.picks < picks_target) fail($sformatf("only %0d of %0d picks after %0d cycles",
                                                   model.picks, picks_target, limit));
    step(ANSWER_LIMIT);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_smoke();
    for (int queue = 0; queue < queues; queue += queues / 16) notice(queue, 3, 0);
    wait_notices();
    check_port_backlog();
    drain("smoke");
    check_port_backlog();
    for (int queue = 0; queue < 4; queue++) table_check(TBL_QUEUE_SCHED, queue);
    for (int group = 0; group < 4; group++) table_check(TBL_GROUP_SCHED, group);
  endtask

  // One port, one group, one queue: a pick for every offer
  task automatic test_one_queue(input int count);
    int offers_at_start;
    int taken_at_start;
    int first_pick;
    int gaps = 0;
    notice(0, 64, 0);
    wait_notices();
    notice(0, count - 64, 0);
    offers_at_start = offers_answered;
    taken_at_start = offers_taken;
    clear_stats();
    offer_until(0, count, 4 * count);

    // Every offer from the first pick to the last must be taken
    first_pick = pick_cycles[0];
    for (int index = 1; index < pick_cycles.size(); index++) begin
      if (pick_cycles[index] != pick_cycles[index-1] + 1) gaps++;
    end
    $display("MEASURE one_queue picks %0d in %0d cycles, %0d gaps", pick_cycles.size(),
             pick_cycles[pick_cycles.size()-1] - first_pick + 1, gaps);
    if (ram_stall_percent == 0 && gaps != 0) fail($sformatf("one queue: %0d gaps between picks", gaps));
    measure_rate("one_queue", offers_at_start, taken_at_start, 0.99);
    drain("one queue");
  endtask

  // Every queue of one group, each pick rotating to the next queue
  task automatic test_rotate(input int rounds);
    int offers_at_start;
    int taken_at_start;
    for (int round = 0; round < rounds; round++) begin
      for (int queue = 0; queue < queues; queue++) notice(queue, 1, LEN_MAX, 0);
    end
    $display("cycle %0d: %0d notices to one group", cycle, rounds * queues);
    wait_notices();
    step(SETTLE_CYCLES);
    clear_stats();
    fair_reset();
    fair_on = 1'b1;
    offers_at_start = offers_answered;
    taken_at_start = offers_taken;
    offer_until(0, longint'(rounds) * queues, 20 * rounds * queues);
    measure_rate($sformatf("rotate_%0d", queues), offers_at_start, taken_at_start, 0.98);

    // Each round serves every queue once in the order of the first
    for (int index = 0; index < pick_sequence.size(); index++) begin
      if (index >= queues && pick_sequence[index] != pick_sequence[index-queues]) begin
        fail($sformatf("pick %0d is queue %0d, one round earlier it was queue %0d", index,
                       pick_sequence[index], pick_sequence[index-queues]));
        break;
      end
    end
    for (int queue = 0; queue < queues; queue++) begin
      if (picks_of[queue] != rounds) begin
        fail($sformatf("queue %0d picked %0d times in %0d rounds", queue, picks_of[queue], rounds));
        break;
      end
    end
    fair_on = 1'b0;
    drain("rotate");
    check_port_backlog();
  endtask

  // Every group under one port, served one pick per turn
  task automatic test_port_groups(input int rounds);
    int offers_at_start;
    int taken_at_start;
    int group_sequence[$];
    int per_group = queues / groups;
    for (int group = 0; group < groups; group++) if (group % ports != 0) set_group(group, 1, 0);
    for (int round = 0; round < rounds; round++) begin
      for (int group = 0; group < groups; group++) notice(group * per_group + round % 2, 1);
    end
    wait_notices();
    step(SETTLE_CYCLES);
    clear_stats();
    fair_reset();
    fair_on = 1'b1;
    fair_by_group = 1'b1;
    offers_at_start = offers_answered;
    taken_at_start = offers_taken;
    offer_until(0, longint'(rounds) * groups, 20 * rounds * groups);
    measure_rate($sformatf("port_groups_%0d", groups), offers_at_start, taken_at_start, 0.98);
    foreach (pick_sequence[index]) group_sequence.push_back(model.queue_group[pick_sequence[index]]);
    for (int index = groups; index < group_sequence.size(); index++) begin
      if (group_sequence[index] != group_sequence[index-groups]) begin
        fail($sformatf("pick %0d is of group %0d, one turn earlier group %0d", index,
                       group_sequence[index], group_sequence[index-groups]));
        break;
      end
    end
    fair_on = 1'b0;
    fair_by_group = 1'b0;
    drain("port groups");
    check_port_backlog();
  endtask

  // One pop, one rotation push and one activation push on one list in every cycle
  task automatic test_list_push();
    int offers_at_start;
    int taken_at_start;
    int busy = 16;
    int pushes = queues - busy;
    for (int queue = 0; queue < busy; queue++) notice(queue, 2 * pushes / busy + 8, LEN_MAX, 0);
    wait_notices();
    step(SETTLE_CYCLES);
    clear_stats();
    fair_reset();
    fair_on = 1'b1;
    offers_at_start = offers_answered;
    taken_at_start = offers_taken;

    // New queues arrive one per cycle while the busy ones rotate
    for (int queue = busy; queue < queues; queue++) notice(queue, 1, LEN_MAX, 0);
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 100;
    while (notice_fifo.size() > 0) step();
    step(SETTLE_CYCLES);
    offer_mode = OFFER_OFF;
    step(ANSWER_LIMIT);
    measure_rate("list_push", offers_at_start, taken_at_start, 0.98);
    $display("MEASURE list_push %0d activations during %0d picks, %0d fairness checks",
             pushes, pick_sequence.size(), fair_count);
    fair_on = 1'b0;
    drain("list push");
  endtask

  // DWRR byte shares in proportion to the quanta
  task automatic test_dwrr_share(input int picks_wanted, input int len);
    int members_list[] = '{0, 1, 2, 3};
    int quanta[] = '{9216, 18432, 27648, 46080};
    int priorities[] = '{3, 0, 7, 1};

    // A DWRR group ignores the priorities
    foreach (members_list[index]) set_queue(members_list[index], priorities[index], quanta[index]);
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog(members_list, 48, len, 200);
    clear_stats();
    keep_backlog(members_list, 48, len, picks_wanted);
    offer_mode = OFFER_OFF;
    check_shares((len > 0) ? $sformatf("dwrr_%0d", len) : "dwrr", members_list, 0.02);
    drain("dwrr");
  endtask

  // Strict priority order, preemption and DWRR within one priority
  task automatic test_priority(input int picks_wanted);
    int priorities[] = '{3, 1, 7, 0, 5, 1, 2, 6};
    int previous = -1;
    int equal_members[] = '{0, 1, 5};
    int all_members[] = '{0, 1, 4, 5};
    int low_picks;
    set_group(0, int'(ARB_SP), 0);
    foreach (priorities[queue]) set_queue(queue, priorities[queue], LEN_MAX);

    // Everything queued first, then served class by class
    foreach (priorities[queue]) notice(queue, 12, 0);
    wait_notices();
    step(SETTLE_CYCLES);
    clear_stats();
    offer_until(0, model.notices, 20000);
    foreach (pick_sequence[index]) begin
      int level = model.priority_level[pick_sequence[index]];
      if (level < previous) begin
        fail($sformatf("pick %0d of queue %0d at priority %0d after priority %0d", index,
                       pick_sequence[index], level, previous));
        break;
      end
      previous = level;
    end
    drain("priority order");

    // A higher class that wakes up takes over
    notice(2, 400, 0);
    wait_notices();
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    step(100);
    notice(3, 30, 0);
    wait_notices();
    step(SETTLE_CYCLES);
    low_picks = picks_of[2];
    while (model.backlog[3] > 0) step();
    $display("queue 3 woke and drained while queue 2 took %0d picks", picks_of[2] - low_picks);
    drain("preemption");

    // Equal priorities share by quantum, a lower class waits
    set_queue(0, 1, 9216);
    set_queue(1, 1, 27648);
    set_queue(5, 1, 18432);
    set_queue(4, 5, 9216);
    clear_stats();
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog(all_members, 48, 0, 200);
    clear_stats();
    keep_backlog(all_members, 48, 0, picks_wanted);
    offer_mode = OFFER_OFF;
    check_shares("priority_dwrr", equal_members, 0.02);
    if (bytes[4] != 0) fail($sformatf("queue 4 at priority 5 got %0d bytes", bytes[4]));
    drain("equal priority");
  endtask

  // Groups of one port under SP, DWRR or shaped arbitration
  task automatic test_port_mode(input stm_arb_e mode, input int picks_wanted);
    int group_list[] = '{0, 1, 2, 3};
    int quanta[] = '{9216, 18432, 27648, 46080};
    int priorities[] = '{3, 0, 7, 1};
    int per_group = queues / groups;
    int queue_list[4];
    int previous = -1;
    string label = (mode == ARB_SP) ? "port_sp" : (mode == ARB_DWRR) ? "port_dwrr" : "port_shaped";

    // Four groups with one queue each under port 0
    set_port(0, int'(mode));
    foreach (group_list[index]) begin
      set_group(group_list[index], int'(ARB_DWRR), 0, priorities[index], quanta[index]);
      queue_list[index] = group_list[index] * per_group;
    end

    // Everything queued first, then served in group priority order under SP
    foreach (queue_list[index]) notice(queue_list[index], 12, 0);
    wait_notices();
    step(SETTLE_CYCLES);
    clear_stats();
    offer_until(0, model.notices, 20000);
    if (mode == ARB_SP) begin
      foreach (pick_sequence[index]) begin
        int level = model.group_priority[model.queue_group[pick_sequence[index]]];
        if (level < previous) begin
          fail($sformatf("pick %0d of queue %0d in a group at priority %0d after priority %0d",
                         index, pick_sequence[index], level, previous));
          break;
        end
        previous = level;
      end
    end
    drain($sformatf("%s order", label));

    // Shares with every group backlogged
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog(queue_list, 48, 0, 200);
    clear_stats();
    keep_backlog(queue_list, 48, 0, picks_wanted);
    offer_mode = OFFER_OFF;
    check_group_shares(label, group_list, 0.03);
    drain(label);
    check_port_backlog();
  endtask

  // Write a port's peak bucket
  task automatic set_port_peak(input int port, input longint rate, input longint burst);
    bit acked;
    bit error;
    logic [63:0] read_data;
    cfg_access(1'b1, TBL_PORT_SHAPE, 2 * port + 1, {24'(burst), 7'd0, 33'(rate)}, acked, error,
               read_data);
    if (!acked || error) begin
      fail($sformatf("port %0d peak rate %0d burst %0d: acknowledge %0d error %0d", port, rate,
                     burst, acked, error));
    end
  endtask

  // Keep queues backlogged for the given cycles
  task automatic keep_backlog_for(input int members_list[], input int len, input int cycles);
    int end_cycle = cycle + cycles;
    while (cycle < end_cycle) begin
      if (notice_fifo.size() < 2) begin
        foreach (members_list[index]) begin
          int queue = members_list[index];
          if (model.backlog[queue] + pending_notices[queue] < 8) begin
            notice(queue, 1, len);
            break;
          end
        end
      end
      step();
    end
  endtask

  // Keep one queue backlogged with notices sent ahead of those already waiting
  task automatic keep_backlog_ahead(input int queue, input int len, input int cycles);
    int end_cycle = cycle + cycles;
    while (cycle < end_cycle) begin
      if (model.backlog[queue] + pending_notices[queue] < 16) begin
        notice_t item;
        item.queue = queue;
        item.group = next_group[queue];
        item.len = len;
        item.regroup = 1'b0;
        notice_fifo.push_front(item);
        pending_notices[queue]++;
      end
      step();
    end
  endtask

  // A port parked far ahead is taken off the wheel when its rate is rewritten
  task automatic test_port_rewrite();
    int members_list[] = '{0};
    longint rate = longint'(RATE_MIN);
    int parked_at;
    set_group(0, int'(ARB_DWRR), 0);
    set_port_peak(0, rate, LEN_MAX);

    // Spend the burst and the allowance, so the port waits for about 33 million cycles
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog_for(members_list, LEN_MAX, 2000);
    if (dut.port_backlog[0]) fail("port_rewrite: port 0 still offered after its allowance");
    parked_at = cycle;
    step(500);
    if (dut.port_backlog[0]) fail("port_rewrite: port 0 offered while parked");

    // A faster rate lets it go at once
    set_port_peak(0, shape_rate_of(100.0), LEN_MAX);
    keep_backlog_for(members_list, LEN_MAX, 2000);
    if (bytes[0] < 20 * LEN_MAX) begin
      fail($sformatf("port_rewrite: %0d bytes in the 2000 cycles after the rewrite", bytes[0]));
    end
    $display("port_rewrite: parked at cycle %0d, %0d bytes picked by cycle %0d", parked_at,
             bytes[0], cycle);
    offer_mode = OFFER_OFF;
    set_port_peak(0, 0, 0);
    drain("port rewrite");
    check_port_backlog();
  endtask

  // A rewrite that leaves an idle port without budget and with nothing in flight parks it, and
  // the wheel returns it at its due time
  task automatic test_port_unpickable();
    int members_list[] = '{0};
    longint fast = shape_rate_of(100.0);
    longint slow = shape_rate_of(1.0);
    longint tokens = -shape_allowance(slow);
    longint wait_cycles;
    longint start_bytes;
    int rewrite_cycle;
    int first_pick = -1;
    set_group(0, int'(ARB_DWRR), 0);
    set_port_peak(0, fast, LEN_MAX);

    // Run the port deep into its allowance, then stop offering until every pick has landed
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog_for(members_list, LEN_MAX, 3000);
    offer_mode = OFFER_OFF;
    keep_backlog_for(members_list, LEN_MAX, 200);

    // The slower rate clamps the debt to its own allowance, which leaves no budget
    set_port_peak(0, slow, LEN_MAX);
    rewrite_cycle = cycle;
    wait_cycles = shape_due(0, tokens, slow);
    step(200);
    if (dut.port_backlog[0]) fail("port_unpickable: port 0 offered without budget");

    // Offer it anyway, and expect its next pick at the due time
    start_bytes = bytes[0];
    offer_mode = OFFER_FIXED;
    while (cycle < rewrite_cycle + wait_cycles * 2 && first_pick < 0) begin
      keep_backlog_for(members_list, LEN_MAX, 1);
      if (bytes[0] != start_bytes) first_pick = cycle;
    end
    $display("port_unpickable: rewrite at cycle %0d, due after %0d cycles, next pick at cycle %0d",
             rewrite_cycle, wait_cycles, first_pick);
    if (first_pick < 0) begin
      fail("port_unpickable: port 0 never picked again");
    end else if (first_pick < rewrite_cycle + wait_cycles - 200 ||
                 first_pick > rewrite_cycle + wait_cycles + 1000) begin
      fail($sformatf("port_unpickable: next pick %0d cycles after the rewrite, due after %0d",
                     first_pick - rewrite_cycle, wait_cycles));
    end
    offer_mode = OFFER_OFF;
    set_port_peak(0, 0, 0);
    drain("port unpickable");
    check_port_backlog();
  endtask

  // Unlinks of port 0 by the order of their answer and the port's return
  int unlink_orders[4];
  bit unlink_return_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_small.u_port_shape.g_gate.unlinking_r[0] && u_small.u_port_shape.g_gate.return_valid &&
          u_small.u_port_shape.g_gate.return_node == 0) begin
        unlink_return_seen <= 1'b1;
      end
      if (u_small.u_port_shape.g_gate.unlink_done &&
          u_small.u_port_shape.g_gate.unlink_node_r == 0) begin
        if (u_small.u_port_shape.g_gate.unlink_found) begin
          unlink_orders[0]++;
        end else if (u_small.u_port_shape.g_gate.return_valid &&
                     u_small.u_port_shape.g_gate.return_node == 0) begin
          unlink_orders[2]++;
        end else if (unlink_return_seen) begin
          unlink_orders[1]++;
        end else begin
          unlink_orders[3]++;
        end
        unlink_return_seen <= 1'b0;
      end
    end
  end

  // Rewrites of a parked port at times around its return, so that the return comes before
  // the unlink's answer, with it, or after it
  task automatic test_port_unlink_race(input int rounds);
    int members_list[] = '{0};
    longint rate = shape_rate_of(16.0);
    int start_bytes;
    set_group(0, int'(ARB_DWRR), 0);
    set_port_peak(0, rate, LEN_MAX);
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] due;
      logic [31:0] slot_start;
      int offset = round % 80 - 70;
      int guard = cycle + 20000;

      // Wait for a park, then write at the chosen time before or after the due time
      while (!u_small.u_port_shape.g_gate.parked_r[0] && cycle < guard) begin
        keep_backlog_for(members_list, LEN_MAX, 1);
      end
      if (cycle >= guard) begin
        fail($sformatf("port_unlink_race: round %0d, port 0 never parked", round));
        break;
      end
      // The wheel returns the port once its drain enters the first 64-cycle slot at or after
      // the due time
      due = u_small.u_port_shape.g_gate.due_r[0];
      slot_start = (due + 32'd63) & ~32'd63;
      while ($signed(u_small.now_r[31:0] - slot_start) < offset && cycle < guard) begin
        keep_backlog_for(members_list, LEN_MAX, 1);
      end
      set_port_peak(0, rate + longint'(round % 2), LEN_MAX);
    end

    // The port must still run at its rate
    step(100);
    start_bytes = bytes[0];
    keep_backlog_for(members_list, LEN_MAX, 20000);
    $display("port_unlink_race: unlinks found %0d, return before answer %0d, with answer %0d, after answer %0d; %0d bytes in the last 20000 cycles",
             unlink_orders[0], unlink_orders[1], unlink_orders[2], unlink_orders[3],
             bytes[0] - start_bytes);
    if (bytes[0] - start_bytes < 5 * LEN_MAX) fail("port_unlink_race: port 0 stalled");
    // Require a found unlink and a return on either side of the answer. A return in the very
    // cycle of the answer is counted but not required, because the sweep need not reach it.
    for (int order = 0; order < 4; order++) begin
      if (order != 2 && unlink_orders[order] == 0) begin
        fail($sformatf("port_unlink_race: no unlink of order %0d", order));
      end
    end
    offer_mode = OFFER_OFF;
    set_port_peak(0, 0, 0);
    drain("port unlink race");
    check_port_backlog();
  endtask

  // Write one bucket of a queue or group shaper
  task automatic set_node_bucket(input logic [7:0] table_id, input int node, input bit peak,
                                 input longint rate, input longint burst);
    bit acked;
    bit error;
    logic [63:0] read_data;
    cfg_access(1'b1, table_id, 2 * node + int'(peak), {24'(burst), 7'd0, 33'(rate)}, acked,
               error, read_data);
    if (!acked || error) begin
      fail($sformatf("table %0d node %0d bucket %0d rate %0d burst %0d: acknowledge %0d error %0d",
                     table_id, node, peak, rate, burst, acked, error));
    end
  endtask

  // Bytes of a list of queues
  function automatic longint bytes_of(input int members_list[]);
    longint sum = 0;
    foreach (members_list[index]) sum += bytes[members_list[index]];
    return sum;
  endfunction

  // A shaped port, group or queue is held to its peak rate while queues 0 and 1 of group 0 stay
  // backlogged. The port and the group carry both queues, the shaped queue only itself, and
  // the unshaped queue 1 then takes the rest.
  task automatic test_rate(input logic [7:0] table_id, input int window);
    int members_list[] = '{0, 1};
    int shaped_list[] = (table_id == TBL_QUEUE_SHAPE) ? '{0} : '{0, 1};
    string label = (table_id == TBL_PORT_SHAPE) ? "port_rate" :
        (table_id == TBL_GROUP_SHAPE) ? "group_rate" : "queue_rate";
    real gbps = 40.0;
    longint rate = shape_rate_of(gbps);
    longint burst = 2 * LEN_MAX;
    longint start_bytes;
    longint seen;
    real expected;
    real tolerance;
    set_group(0, int'(ARB_DWRR), 0);
    set_node_bucket(table_id, 0, 1'b1, rate, burst);

    // Offer far more often than the rate allows, and measure after the burst and allowance
    // are spent
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog_for(members_list, 0, 3 * int'(shape_allowance(rate) / rate) + 5000);
    start_bytes = bytes_of(shaped_list);
    keep_backlog_for(members_list, 0, window);
    seen = bytes_of(shaped_list) - start_bytes;
    expected = real'(rate) / real'(SHAPE_ONE) * real'(window);
    tolerance = 2.0 * LEN_MAX + 0.005 * expected;
    $display("%s: %0d bytes in %0d cycles at %.1f Gb/s, expected %.0f (tolerance %.0f)", label,
             seen, window, gbps, expected, tolerance);
    if (real'(seen) > expected + tolerance || real'(seen) < expected - tolerance) begin
      fail($sformatf("%s: %0d bytes in %0d cycles, expected %.0f +- %.0f", label, seen, window,
                     expected, tolerance));
    end

    // Turn the shaper off and drain
    offer_mode = OFFER_OFF;
    set_node_bucket(table_id, 0, 1'b1, 0, 0);
    drain(label);
    check_port_backlog();
  endtask

  // A node parked far ahead goes at once when its rate is raised, and a node whose rewrite
  // to a lower rate leaves it without budget picks next at the due time of the new rate
  task automatic test_node_rewrite(input logic [7:0] table_id);
    int members_list[] = (table_id == TBL_QUEUE_SHAPE) ? '{0} : '{0, 1};
    string label = (table_id == TBL_QUEUE_SHAPE) ? "queue_rewrite" : "group_rewrite";
    longint fast = shape_rate_of(100.0);
    longint slow = shape_rate_of(1.0);
    longint wait_cycles;
    longint start_bytes;
    int rewrite_cycle;
    int first_pick = -1;
    set_group(0, int'(ARB_DWRR), 0);

    // Higher rate: spend the burst and allowance at 1 Mb/s, then raise the rate while parked
    set_node_bucket(table_id, 0, 1'b1, longint'(RATE_MIN), LEN_MAX);
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog_for(members_list, LEN_MAX, 2000);
    start_bytes = bytes_of(members_list);
    keep_backlog_for(members_list, LEN_MAX, 500);
    if (bytes_of(members_list) != start_bytes) begin
      fail($sformatf("%s: %0d bytes picked while parked at 1 Mb/s", label,
                     bytes_of(members_list) - start_bytes));
    end
    set_node_bucket(table_id, 0, 1'b1, fast, LEN_MAX);
    start_bytes = bytes_of(members_list);
    keep_backlog_for(members_list, LEN_MAX, 2000);
    $display("%s: %0d bytes in the 2000 cycles after the rate was raised", label,
             bytes_of(members_list) - start_bytes);
    if (bytes_of(members_list) - start_bytes < 20 * LEN_MAX) begin
      fail($sformatf("%s: %0d bytes in the 2000 cycles after the rate was raised", label,
                     bytes_of(members_list) - start_bytes));
    end

    // Lower rate: run deep into the allowance at 100 Gb/s, let every pick land, then rewrite
    keep_backlog_for(members_list, LEN_MAX, 3000);
    offer_mode = OFFER_OFF;
    keep_backlog_for(members_list, LEN_MAX, 200);
    set_node_bucket(table_id, 0, 1'b1, slow, LEN_MAX);
    rewrite_cycle = cycle;
    wait_cycles = shape_due(0, -shape_allowance(slow), slow);
    start_bytes = bytes_of(members_list);

    // The evaluation reaches the scheduler a few cycles after the acknowledge, so offer only
    // once it has surely arrived
    keep_backlog_for(members_list, LEN_MAX, 100);
    offer_mode = OFFER_FIXED;
    while (cycle < rewrite_cycle + wait_cycles * 2 && first_pick < 0) begin
      keep_backlog_for(members_list, LEN_MAX, 1);
      if (bytes_of(members_list) != start_bytes) first_pick = cycle;
    end
    $display("%s: lowered at cycle %0d, due after %0d cycles, next pick at cycle %0d", label,
             rewrite_cycle, wait_cycles, first_pick);
    if (first_pick < 0) begin
      fail($sformatf("%s: never picked again after the rate was lowered", label));
    end else if (first_pick < rewrite_cycle + wait_cycles - 200 ||
                 first_pick > rewrite_cycle + wait_cycles + 1000) begin
      fail($sformatf("%s: next pick %0d cycles after the rate was lowered, due after %0d", label,
                     first_pick - rewrite_cycle, wait_cycles));
    end
    offer_mode = OFFER_OFF;
    set_node_bucket(table_id, 0, 1'b1, 0, 0);
    drain(label);
    check_port_backlog();
  endtask

  // Offer port 0 until the shaped node stops being picked, which leaves it parked
  task automatic run_until_parked(input int queue, input string label, output int picks);
    int last_pick = cycle;
    int seen = picks_of[queue];
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 100;
    while (cycle - last_pick < 400) begin
      step();
      if (picks_of[queue] != seen) begin
        seen = picks_of[queue];
        last_pick = cycle;
      end
    end
    offer_mode = OFFER_OFF;
    step(ANSWER_LIMIT);
    picks = picks_of[queue];
    $display("cycle %0d: %s queue %0d parked after %0d picks", cycle, label, queue, picks);
  endtask

  // Keep a queue deep in 64-byte frames, so that its group's count never runs out
  task automatic keep_deep_backlog(input int queue, input int cycles);
    int end_cycle = cycle + cycles;
    while (cycle < end_cycle) begin
      if (notice_fifo.size() < 4 && model.backlog[queue] + pending_notices[queue] < 64) begin
        notice(queue, 1, LEN_MIN);
      end
      step();
    end
  endtask

  // Spend the burst and allowance of node 0 so that it is parked with backlog
  task automatic park_with_backlog(input logic [7:0] table_id, input longint rate,
                                   input int frames, input string label, output int picks);
    set_node_bucket(table_id, 0, 1'b1, rate, LEN_MAX);
    notice(0, frames, LEN_MAX);
    wait_notices();
    run_until_parked(0, label, picks);
    if (picks == 0 || picks >= frames) begin
      fail($sformatf("%s: %0d of %0d frames before the park", label, picks, frames));
    end
  endtask

  // A node parked by its shaper rejoins its parent of now, in the class of that parent's mode:
  // a queue that changed group is picked only on its new group's port, and a group that
  // changed port only on its new port. The new parent is in SP mode with a sibling of a
  // higher class, so the node waits while the sibling has backlog and goes once it has none.
  task automatic test_rejoin_parent(input bit group_level);
    string label = group_level ? "rejoin_port" : "rejoin_group";
    logic [7:0] table_id = group_level ? TBL_GROUP_SHAPE : TBL_QUEUE_SHAPE;
    int sibling = queues / groups;
    longint rate = shape_rate_of(10.0);
    int frames = 8;
    int frame_cycles = int'(SHAPE_FRAME / rate);
    int picks;
    int window;
    int start;
    if (group_level) begin
      set_port(1, int'(ARB_SP));
      set_group(0, int'(ARB_DWRR), 0, 5);
      set_group(1, int'(ARB_DWRR), 1, 3);
    end else begin
      set_group(0, int'(ARB_DWRR), 0);
      set_group(1, int'(ARB_SP), 1);
      set_queue(0, 5, LEN_MAX);
      set_queue(sibling, 3, LEN_MAX);
    end
    park_with_backlog(table_id, rate, frames, label, picks);

    // Move the parked node to port 1 and offer every port while the sibling is busy
    if (group_level) set_group(0, int'(ARB_DWRR), 1, 5);
    else regroup(0, 1);
    wait_notices();
    offer_mode = OFFER_RANDOM;
    offer_percent = 50;
    keep_deep_backlog(sibling, 2 * frame_cycles);
    $display("MEASURE %s %0d frames while the sibling of a higher class was busy", label,
             picks_of[0] - picks);
    if (picks_of[0] != picks) begin
      fail($sformatf("%s: %0d frames picked ahead of a busy sibling of a higher class", label,
                     picks_of[0] - picks));
    end

    // Let the sibling drain, then the node goes on its new port
    window = (frames - picks + 2) * frame_cycles + 2000;
    start = cycle;
    while (cycle - start < window && model.backlog[0] > 0) step();
    offer_mode = OFFER_OFF;
    step(ANSWER_LIMIT);
    $display("MEASURE %s %0d frames after the move in %0d cycles, %0d left (window %0d)", label,
             picks_of[0] - picks, cycle - start, model.backlog[0], window);
    if (model.backlog[0] != 0) begin
      fail($sformatf("%s: queue 0 keeps %0d of %0d frames %0d cycles after the sibling ran dry",
                     label, model.backlog[0], frames - picks, window));
    end

    set_node_bucket(table_id, 0, 1'b1, 0, 0);
    drain(label);
    check_port_backlog();
    for (int group = 0; group < groups; group++) begin
      if (model.group_backlog[group] != 0) begin
        fail($sformatf("%s: group %0d keeps backlog %0d", label, group,
                       model.group_backlog[group]));
      end
    end
  endtask

  // A node parked by its shaper rejoins the class of its priority of now. Its parent is in SP
  // mode and a sibling of a higher class is kept backlogged, so the node is served after its
  // park only if it rejoins the class that it was raised to while parked.
  task automatic test_rejoin_priority(input bit group_level);
    string label = group_level ? "rejoin_group_priority" : "rejoin_priority";
    logic [7:0] table_id = group_level ? TBL_GROUP_SHAPE : TBL_QUEUE_SHAPE;
    int sibling = group_level ? 4 * (queues / groups) : 1;
    longint rate = shape_rate_of(10.0);
    int frames = 6;
    int frame_cycles = int'(SHAPE_FRAME / rate);
    int picks;
    int window;
    int start;
    int first_pick = -1;
    int sibling_picks;
    if (group_level) begin
      set_port(0, int'(ARB_SP));
      set_group(0, int'(ARB_DWRR), 0, 5);
      set_group(4, int'(ARB_DWRR), 0, 3);
    end else begin
      set_group(0, int'(ARB_SP), 0);
      set_queue(0, 5, LEN_MAX);
      set_queue(1, 3, LEN_MAX);
    end
    park_with_backlog(table_id, rate, frames, label, picks);

    // Keep the sibling's higher class busy, then raise the parked node above it
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_deep_backlog(sibling, 200);
    if (group_level) set_group(0, int'(ARB_DWRR), 0, 0);
    else set_queue(0, 0, LEN_MAX);

    // The parked node is passed over until its due time, which the bench's own strict
    // priority checks do not model, so the test checks the class order itself
    window = (frames - picks + 2) * frame_cycles + 2000;
    if (group_level) port_mode_since[0] = cycle + window;
    else mode_since[0] = cycle + window;
    start = cycle;
    sibling_picks = picks_of[sibling];
    while (cycle - start < window && model.backlog[0] > 0) begin
      keep_deep_backlog(sibling, 1);
      if (first_pick < 0 && picks_of[0] != picks) first_pick = cycle;
    end
    offer_mode = OFFER_OFF;
    step(ANSWER_LIMIT);
    $display("MEASURE %s first pick %0d cycles after the write, %0d frames left, sibling %0d picks (window %0d)",
             label, (first_pick < 0) ? -1 : first_pick - start, model.backlog[0],
             picks_of[sibling] - sibling_picks, window);
    if (picks_of[sibling] == sibling_picks) fail($sformatf("%s: sibling not served", label));
    if (model.backlog[0] != 0) begin
      fail($sformatf("%s: node 0 keeps %0d of %0d frames %0d cycles after its priority was raised",
                     label, model.backlog[0], frames - picks, window));
    end

    set_node_bucket(table_id, 0, 1'b1, 0, 0);
    drain(label);
    check_port_backlog();
  endtask

  // A parked node whose peak bucket is turned off rejoins its parent at once, also while a
  // sibling under the same parent is picked in every cycle and so lands in every cycle
  task automatic test_rewrite_busy(input bit group_level);
    string label = group_level ? "group_rewrite_busy" : "queue_rewrite_busy";
    logic [7:0] table_id = group_level ? TBL_GROUP_SHAPE : TBL_QUEUE_SHAPE;
    int sibling = group_level ? 4 * (queues / groups) : 1;
    int frames = 8;
    int window = 600;
    int picks;
    int start;
    int first_pick = -1;
    int sibling_picks;
    int offers;
    if (group_level) begin
      set_port(0, int'(ARB_DWRR));
      set_group(0, int'(ARB_DWRR), 0);
      set_group(4, int'(ARB_DWRR), 0);
    end else begin
      set_group(0, int'(ARB_DWRR), 0);
    end
    park_with_backlog(table_id, longint'(RATE_MIN), frames, label, picks);

    // Run the sibling at one pick per cycle, with notices queued for the whole window. Its
    // frames are of the largest length, so that its DWRR turn ends after one or two picks.
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 100;
    notice(sibling, 64, LEN_MAX);
    wait_notices();
    notice(sibling, window + 200, LEN_MAX);
    step(100);

    // Turn the peak bucket off while parked
    set_node_bucket(table_id, 0, 1'b1, 0, 0);
    start = cycle;
    sibling_picks = picks_of[sibling];
    offers = offers_made;
    while (cycle - start < window && first_pick < 0) begin
      step();
      if (picks_of[0] != picks) first_pick = cycle;
    end
    $display("MEASURE %s first pick %0d cycles after the write, sibling %0d picks in %0d offers",
             label, (first_pick < 0) ? -1 : first_pick - start, picks_of[sibling] - sibling_picks,
             offers_made - offers);
    if (picks_of[sibling] - sibling_picks < (cycle - start) * 3 / 4) begin
      fail($sformatf("%s: sibling picked %0d times in %0d cycles, not in nearly every cycle",
                     label, picks_of[sibling] - sibling_picks, cycle - start));
    end
    if (first_pick < 0) begin
      fail($sformatf("%s: node 0 not picked in the %0d cycles after its peak bucket was turned off",
                     label, window));
    end else if (first_pick - start > REWRITE_PICK_LIMIT) begin
      fail($sformatf("%s: node 0 picked %0d cycles after its peak bucket was turned off, limit %0d",
                     label, first_pick - start, REWRITE_PICK_LIMIT));
    end

    // Let the rest go
    while (cycle - start < 4 * window && model.backlog[0] > 0) step();
    offer_mode = OFFER_OFF;
    drain(label);
    check_port_backlog();
  endtask

  // A shaped group serves a green queue before a red one: while the committed bucket of
  // queue 0 is not used up, queue 1 (committed bucket off, so red) gets no pick
  task automatic test_shaped_green();
    int members_list[] = '{0, 1};
    longint committed = shape_rate_of(1.0);
    longint burst = 40 * LEN_MAX;
    longint red_bytes_while_green = -1;
    set_group(0, int'(ARB_SHAPED), 0);
    set_node_bucket(TBL_QUEUE_SHAPE, 0, 1'b0, committed, burst);
    step(100);
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    while (bytes[0] < burst - 4 * LEN_MAX) begin
      keep_backlog_for(members_list, LEN_MAX, 1);
      if (bytes[1] != 0 && red_bytes_while_green < 0) red_bytes_while_green = bytes[1];
    end
    $display("shaped_green: %0d bytes of green queue 0, red queue 1 first picked with %0d bytes",
             bytes[0], red_bytes_while_green);
    if (red_bytes_while_green >= 0) begin
      fail($sformatf("shaped_green: red queue 1 picked while queue 0 had %0d committed bytes left",
                     burst - bytes[0]));
    end
    offer_mode = OFFER_OFF;
    set_node_bucket(TBL_QUEUE_SHAPE, 0, 1'b0, 0, 0);
    set_group(0, int'(ARB_DWRR), 0);
    drain("shaped green");
    check_port_backlog();
  endtask

  // Bytes of a queue, or of a group at the group level
  function automatic longint node_bytes(input bit group_level, input int node);
    return group_level ? group_bytes[node] : bytes[node];
  endfunction

  // A child of a shaped parent turns red while it rotates, and its next rotation takes it to
  // class 1, so its green sibling gets its committed rate. Port 0 is held to 40 Gb/s by its
  // peak bucket. The children are queues 0 and 1 of shaped group 0, or at the group level
  // groups 0 and 4 of shaped port 0 with one queue each. The red child is listed first, and
  // both start green.
  task automatic test_shaped_rotate(input bit group_level, input int window);
    int red = 0;
    int green = group_level ? 4 : 1;
    int members_list[] = group_level ? '{0, 32} : '{0, 1};
    logic [7:0] table_id = group_level ? TBL_GROUP_SHAPE : TBL_QUEUE_SHAPE;
    string label = group_level ? "port_shaped_rotate" : "shaped_rotate";
    longint capacity = shape_rate_of(40.0);
    longint red_committed = shape_rate_of(1.0);
    longint green_committed = shape_rate_of(30.0);
    longint red_burst = 2 * LEN_MAX;
    longint green_burst = 4 * LEN_MAX;
    ref_hier expected = new(queues, groups, ports);
    longint red_start;
    longint green_start;
    real red_seen;
    real green_seen;
    real total_expected;
    real total_tolerance;
    real floor;
    real floor_tolerance;
    real ceiling;
    real model_green;
    real share_limit;

    // Set the modes, the port's peak and both committed buckets
    if (group_level) begin
      set_group(0, int'(ARB_DWRR), 0);
      set_group(4, int'(ARB_DWRR), 0);
      set_port(0, int'(ARB_SHAPED));
    end else begin
      set_group(0, int'(ARB_SHAPED), 0);
    end
    wait_walk();
    set_node_bucket(TBL_PORT_SHAPE, 0, 1'b1, capacity, 2 * LEN_MAX);
    set_node_bucket(table_id, red, 1'b0, red_committed, red_burst);
    set_node_bucket(table_id, green, 1'b0, green_committed, green_burst);
    step(100);

    // Expect the shares of the reference model
    expected.port_peak[0] = real'(capacity) / real'(SHAPE_ONE);
    expected.port_descriptor_cap[0] = 0.5;
    if (group_level) begin
      expected.port_mode[0] = ARB_SHAPED;
      expected.group_port[4] = 0;
      expected.group_committed[red] = real'(red_committed) / real'(SHAPE_ONE);
      expected.group_committed[green] = real'(green_committed) / real'(SHAPE_ONE);
    end else begin
      expected.group_mode[0] = ARB_SHAPED;
      expected.queue_committed[red] = real'(red_committed) / real'(SHAPE_ONE);
      expected.queue_committed[green] = real'(green_committed) / real'(SHAPE_ONE);
    end
    foreach (members_list[index]) expected.backlog(members_list[index], real'(LEN_MAX));
    expected.compute();

    // Run past the port's burst and allowance, then measure
    $display("cycle %0d: %s, both children backlogged", cycle, label);
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog_for(members_list, LEN_MAX, 3 * int'(shape_allowance(capacity) / capacity) + 5000);
    red_start = node_bytes(group_level, red);
    green_start = node_bytes(group_level, green);
    keep_backlog_for(members_list, LEN_MAX, window);
    red_seen = real'(node_bytes(group_level, red) - red_start);
    green_seen = real'(node_bytes(group_level, green) - green_start);

    // The port runs at its peak, the green sibling gets at least its committed rate and its
    // share in the model, and the red child at most what the committed rate leaves. The
    // committed bucket can hold up to its burst at either end of the window.
    total_expected = expected.port_rate[0] * real'(window);
    total_tolerance = shape_tolerance(expected.port_rate[0], window);
    floor = real'(green_committed) / real'(SHAPE_ONE) * real'(window);
    floor_tolerance = shape_tolerance(real'(green_committed) / real'(SHAPE_ONE), window) +
        real'(green_burst);
    ceiling = total_expected - floor;
    $display("MEASURE %s red %0.0f bytes, green %0.0f bytes in %0d cycles, port expected %0.0f",
             label, red_seen, green_seen, window, total_expected);
    $display("MEASURE %s class_moves %0d", label, class_moves);
    model_green = (group_level ? expected.group_rate[green] : expected.queue_rate[green]) *
        real'(window);
    share_limit = share_tolerance(model_green / real'(window), window, QUANTUM_MIN);
    $display("MEASURE %s model green %0.0f bytes (tolerance %0.0f), green floor %0.0f", label,
             model_green, share_limit, floor);
    if (!expected.port_at_peak(0)) begin
      fail($sformatf("%s: the model holds port 0 below its peak", label));
    end
    if (red_seen + green_seen > total_expected + total_tolerance ||
        red_seen + green_seen < total_expected - total_tolerance) begin
      fail($sformatf("%s: port 0 sent %0.0f bytes, expected %0.0f +- %0.0f", label,
                     red_seen + green_seen, total_expected, total_tolerance));
    end
    if (green_seen < floor - floor_tolerance) begin
      fail($sformatf("%s: green %s %0d sent %0.0f bytes, below its committed %0.0f less %0.0f",
                     label, group_level ? "group" : "queue", green, green_seen, floor,
                     floor_tolerance));
    end
    if (green_seen > model_green + share_limit || green_seen < model_green - share_limit) begin
      fail($sformatf("%s: green %s %0d sent %0.0f bytes, the model expects %0.0f +- %0.0f",
                     label, group_level ? "group" : "queue", green, green_seen, model_green,
                     share_limit));
    end
    if (red_seen > ceiling + total_tolerance + floor_tolerance) begin
      fail($sformatf("%s: red %s %0d sent %0.0f bytes, more than the %0.0f left by the green",
                     label, group_level ? "group" : "queue", red, red_seen, ceiling));
    end

    // Turn the shapers off and drain
    offer_mode = OFFER_OFF;
    set_node_bucket(table_id, red, 1'b0, 0, 0);
    set_node_bucket(table_id, green, 1'b0, 0, 0);
    set_node_bucket(TBL_PORT_SHAPE, 0, 1'b1, 0, 0);
    if (group_level) set_port(0, int'(ARB_DWRR));
    else set_group(0, int'(ARB_DWRR), 0);
    wait_walk();
    drain(label);
    check_port_backlog();
  endtask

  // A lone child of a shaped parent turns green and red in turn, and every offer is taken
  task automatic test_shaped_alone(input bit group_level);
    string label = group_level ? "port_shaped_alone" : "shaped_alone";
    logic [7:0] table_id = group_level ? TBL_GROUP_SHAPE : TBL_QUEUE_SHAPE;
    longint committed = longint'(32) * SHAPE_ONE;
    int count = 4000;
    int offers_at_start;
    int taken_at_start;
    int color_changes = 0;
    int moves_at_start;
    bit last_green;
    int end_cycle;

    // Shape the parent and give its only child a committed 32 bytes per cycle
    if (group_level) begin
      set_group(0, int'(ARB_DWRR), 0);
      set_port(0, int'(ARB_SHAPED));
    end else begin
      set_group(0, int'(ARB_SHAPED), 0);
    end
    wait_walk();
    set_node_bucket(table_id, 0, 1'b0, committed, 20000);
    step(100);

    // Offer port 0 in every cycle while 64-byte frames keep the queue backlogged
    $display("cycle %0d: %s, %0d frames of 64 bytes", cycle, label, count);
    notice(0, 64, LEN_MIN);
    wait_notices();
    notice(0, count - 64, LEN_MIN);
    offers_at_start = offers_answered;
    taken_at_start = offers_taken;
    moves_at_start = class_moves;
    last_green = group_level ? u_small.group_green_all[0] : u_small.queue_green_all[0];
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 100;
    end_cycle = cycle + 4 * count;
    while (model.picks < count && cycle < end_cycle) begin
      bit green = group_level ? u_small.group_green_all[0] : u_small.queue_green_all[0];
      if (green != last_green) color_changes++;
      last_green = green;
      step();
    end
    offer_mode = OFFER_OFF;
    step(ANSWER_LIMIT);
    $display("MEASURE %s color_changes %0d class_moves %0d", label, color_changes,
             class_moves - moves_at_start);
    if (color_changes < 4) fail($sformatf("%s: the child changed color only %0d times", label,
                                          color_changes));
    if (class_moves == moves_at_start) begin
      fail($sformatf("%s: no rotation of the child changed its class", label));
    end
    measure_rate(label, offers_at_start, taken_at_start, 0.998);

    // Turn the shaper off and drain
    set_node_bucket(table_id, 0, 1'b0, 0, 0);
    if (group_level) set_port(0, int'(ARB_DWRR));
    else set_group(0, int'(ARB_DWRR), 0);
    wait_walk();
    drain(label);
    check_port_backlog();
  endtask

  // A red child alone under a shaped parent turns green, and a green sibling joins it later.
  // The lone child takes class 0 at its first rotation after it turns green, so the two share
  // class 0 by DWRR with equal quanta and the child with 64-byte frames gets most picks. The
  // children are queues 0 and 1 of shaped group 0, or at the group level groups 0 and 4 of
  // shaped port 0 with one queue each.
  task automatic test_shaped_lone_green(input bit group_level);
    string label = group_level ? "port_shaped_lone_green" : "shaped_lone_green";
    logic [7:0] table_id = group_level ? TBL_GROUP_SHAPE : TBL_QUEUE_SHAPE;
    int lone = 0;
    int sibling = group_level ? 4 : 1;
    int sibling_queue = group_level ? 32 : 1;
    longint committed = shape_rate_of(400.0);
    int count = 4000;
    int window = 1000;
    int offers_at_start;
    int taken_at_start;
    int moves_at_start;
    int lone_picks;
    int sibling_picks;
    int lone_start;
    int sibling_start;
    longint lone_bytes;
    longint sibling_bytes;

    // Shape the parent and keep the sibling green throughout
    if (group_level) begin
      set_group(0, int'(ARB_DWRR), 0);
      set_group(4, int'(ARB_DWRR), 0);
      set_port(0, int'(ARB_SHAPED));
    end else begin
      set_group(0, int'(ARB_SHAPED), 0);
    end
    wait_walk();
    set_node_bucket(table_id, sibling, 1'b0, committed, (longint'(1) << BURST_W) - 1);
    step(100);

    // Serve the lone child red, with its committed bucket off
    $display("cycle %0d: %s, %0d frames of 64 bytes for the red lone child", cycle, label, count);
    notice(0, 64, LEN_MIN);
    wait_notices();
    notice(0, count - 64, LEN_MIN);
    offers_at_start = offers_answered;
    taken_at_start = offers_taken;
    moves_at_start = class_moves;
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 100;
    step(200);
    if (group_level ? u_small.group_green_all[0] : u_small.queue_green_all[0]) begin
      fail($sformatf("%s: the lone child is green with its committed bucket off", label));
    end

    // Turn it green and let it rotate alone about three times
    set_node_bucket(table_id, lone, 1'b0, committed, 20000);
    step(400);
    if (!(group_level ? u_small.group_green_all[0] : u_small.queue_green_all[0])) begin
      fail($sformatf("%s: the lone child is not green after its bucket was set", label));
    end
    $display("MEASURE %s class_moves_alone %0d", label, class_moves - moves_at_start);
    if (class_moves == moves_at_start) begin
      fail($sformatf("%s: no rotation of the lone child changed its class", label));
    end

    // Back the sibling with maximum frames and count the picks of both
    $display("cycle %0d: %s, green sibling %0d backlogged", cycle, label, sibling);
    keep_backlog_ahead(sibling_queue, LEN_MAX, 100);
    lone_start = picks_of[0];
    sibling_start = picks_of[sibling_queue];
    lone_bytes = bytes[0];
    sibling_bytes = bytes[sibling_queue];
    keep_backlog_ahead(sibling_queue, LEN_MAX, window);
    lone_picks = picks_of[0] - lone_start;
    sibling_picks = picks_of[sibling_queue] - sibling_start;
    lone_bytes = bytes[0] - lone_bytes;
    sibling_bytes = bytes[sibling_queue] - sibling_bytes;
    $display("MEASURE %s lone %0d picks %0d bytes, sibling %0d picks %0d bytes in %0d cycles",
             label, lone_picks, lone_bytes, sibling_picks, sibling_bytes, window);

    // Equal quanta in one class give each child a turn of 9,216 bytes in every round, so the
    // lone child makes at least one pick for each of the sibling's and most picks overall
    if (sibling_picks == 0) fail($sformatf("%s: the green sibling made no pick", label));
    if (lone_picks < sibling_picks || lone_picks * 2 < window) begin
      fail($sformatf("%s: the green lone child made %0d picks and its sibling %0d in %0d cycles",
                     label, lone_picks, sibling_picks, window));
    end
    while (model.backlog[0] + pending_notices[0] > 0) keep_backlog_ahead(sibling_queue, LEN_MAX, 1);
    offer_mode = OFFER_OFF;
    step(ANSWER_LIMIT);
    measure_rate(label, offers_at_start, taken_at_start, 0.998);

    // Turn the shapers off and drain
    set_node_bucket(table_id, lone, 1'b0, 0, 0);
    set_node_bucket(table_id, sibling, 1'b0, 0, 0);
    if (group_level) set_port(0, int'(ARB_DWRR));
    else set_group(0, int'(ARB_DWRR), 0);
    wait_walk();
    drain(label);
    check_port_backlog();
  endtask

  // Whether a queue of the crowd has no pick time yet
  function automatic bit crowd_waiting(input int pick_times[]);
    foreach (pick_times[queue]) if (pick_times[queue] < 0) return 1'b1;
    return 1'b0;
  endfunction

  // More queues fall due in one wheel slot than its 64 cycles can drain: 160 queues at
  // 1 Gb/s, whose second frames are shortened so that every one is due at the same time. Each
  // must return at or after its due time, and the last within the drain of the crowd.
  task automatic test_queue_crowd();
    localparam int CROWD = 160;
    longint rate = shape_rate_of(1.0);
    real bytes_per_cycle = real'(rate) / real'(SHAPE_ONE);
    int first_pick[] = new[CROWD];
    int third_pick[] = new[CROWD];
    int crowd_list[] = new[CROWD];
    int first_min;
    real due;
    real earliest = 1.0e18;
    real latest = -1.0e18;
    int guard;
    if (!full) begin
      fail("queue_crowd needs the full size");
      return;
    end
    foreach (crowd_list[queue]) begin
      crowd_list[queue] = queue;
      set_node_bucket(TBL_QUEUE_SHAPE, queue, 1'b1, rate, LEN_MAX);
    end

    // First frames, and the time of each first pick
    offer_mode = OFFER_BACKLOG;
    offer_percent = 100;
    foreach (crowd_list[queue]) notice(queue, 1, LEN_MAX);
    guard = cycle + 20000;
    foreach (first_pick[queue]) first_pick[queue] = -1;
    while (cycle < guard && crowd_waiting(first_pick)) begin
      step();
      foreach (first_pick[queue]) if (first_pick[queue] < 0 && picks_of[queue] == 1) first_pick[queue] = cycle;
    end
    first_min = first_pick[0];
    foreach (first_pick[queue]) if (first_pick[queue] < first_min) first_min = first_pick[queue];
    if (first_min < 0) begin
      fail("queue_crowd: a queue of the crowd was never picked");
      return;
    end

    // Second frames shorter by what the rate earns after the earliest first pick, so that
    // every queue is due a frame time after it, and third frames to show the returns
    foreach (crowd_list[queue]) begin
      notice(queue, 1, LEN_MAX - int'(real'(first_pick[queue] - first_min) * bytes_per_cycle));
    end
    foreach (crowd_list[queue]) notice(queue, 1, LEN_MAX);
    due = real'(first_min) + real'(result_latency_min) + real'(LEN_MAX) / bytes_per_cycle;
    foreach (third_pick[queue]) third_pick[queue] = -1;
    guard = int'(due) + 20000;
    while (cycle < guard && crowd_waiting(third_pick)) begin
      step();
      foreach (third_pick[queue]) if (third_pick[queue] < 0 && picks_of[queue] == 3) third_pick[queue] = cycle;
    end
    foreach (third_pick[queue]) begin
      real lateness = real'(third_pick[queue]) - due;
      if (third_pick[queue] < 0) begin
        fail($sformatf("queue_crowd: queue %0d never returned", queue));
        continue;
      end
      if (lateness < earliest) earliest = lateness;
      if (lateness > latest) latest = lateness;
      if (lateness < 0.0) begin
        fail($sformatf("queue_crowd: queue %0d picked %0.0f cycles before its due time", queue,
                       -lateness));
      end
      if (lateness > real'(CROWD + 256)) begin
        fail($sformatf("queue_crowd: queue %0d picked %0.0f cycles after its due time", queue,
                       lateness));
      end
    end
    $display("queue_crowd: %0d queues due at cycle %0.0f, third picks from %0.0f to %0.0f cycles after it",
             CROWD, due, earliest, latest);
    offer_mode = OFFER_OFF;
    foreach (crowd_list[queue]) set_node_bucket(TBL_QUEUE_SHAPE, queue, 1'b1, 0, 0);
    drain("queue crowd");
    check_port_backlog();
  endtask

  // An SP or shaped parent whose first class gets one 64-byte frame every 3 to 8 cycles over a
  // second class that stays backlogged, offered in every cycle or in every second cycle. The
  // first class empties at most of its picks, and every offer must still be taken. Under a
  // shaped parent the sparse child is green, with a committed rate well above its traffic,
  // and the deep child is red, with its committed bucket off.
  task automatic test_sp_sparse(input bit group_level, input int every = 2,
                                input bit shaped = 1'b0);
    string label = {group_level ? "port_" : "", shaped ? "shaped_" : "sp_",
                    (every == 1) ? "dense" : "sparse"};
    logic [7:0] table_id = group_level ? TBL_GROUP_SHAPE : TBL_QUEUE_SHAPE;
    int parent_mode = shaped ? int'(ARB_SHAPED) : int'(ARB_SP);
    int sparse_group = 0;
    int deep_group = group_level ? 1 : 0;
    int sparse_queue = 0;
    int deep_queue = 1;
    int count = (every == 1) ? 6000 : 3000;
    int window = 4000;
    int offers_at_start;
    int taken_at_start;
    int end_cycle;
    int next_notice;
    int sparse_notices = 0;

    // Classes 0 and 1 under one SP or shaped parent on port 0
    if (group_level) begin
      set_port(0, parent_mode);
      set_group(sparse_group, int'(ARB_DWRR), 0, 0);
      set_group(deep_group, int'(ARB_DWRR), 0, 1);
    end else begin
      set_group(sparse_group, parent_mode, 0);
      set_queue(sparse_queue, 0, QUANTUM_MIN);
      set_queue(deep_queue, 1, QUANTUM_MIN);
    end
    wait_walk();
    if (shaped) begin
      set_node_bucket(table_id, group_level ? sparse_group : sparse_queue, 1'b0,
                      longint'(64) * SHAPE_ONE, 20000);
    end
    step(SETTLE_CYCLES);

    // Fill the second class, then offer port 0 in every cycle or every second cycle
    $display("cycle %0d: %s, %0d frames behind one frame every 3 to 8 cycles", cycle, label,
             count);
    notice(deep_queue, count, LEN_MIN, deep_group);
    wait_notices();
    offers_at_start = offers_answered;
    taken_at_start = offers_taken;
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 100;
    offer_every = every;
    end_cycle = cycle + window;
    next_notice = cycle;
    while (cycle < end_cycle) begin
      if (cycle >= next_notice) begin
        notice(sparse_queue, 1, LEN_MIN, sparse_group);
        sparse_notices++;
        next_notice = cycle + $urandom_range(8, 3);
      end
      step();
    end
    offer_mode = OFFER_OFF;
    offer_every = 1;
    step(ANSWER_LIMIT);
    $display("MEASURE %s sparse_frames %0d", label, sparse_notices);
    if (model.backlog[deep_queue] == 0) fail($sformatf("%s: the second class ran empty", label));
    measure_rate(label, offers_at_start, taken_at_start, 0.998);

    if (shaped) begin
      set_node_bucket(table_id, group_level ? sparse_group : sparse_queue, 1'b0, 0, 0);
    end
    drain(label);
    check_port_backlog();
  endtask

  // Strict priority switched to DWRR under backlog gives the starved queue its share
  task automatic test_sp_to_dwrr(input int picks_wanted);
    int members_list[] = '{0, 1};
    set_group(0, int'(ARB_SP), 0);
    set_queue(0, 0, 9216);
    set_queue(1, 7, 18432);

    // Queue 1 starves while queue 0 has backlog
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog(members_list, 48, 0, 200);
    clear_stats();
    keep_backlog(members_list, 48, 0, picks_wanted / 4);
    check_shares("sp_before", members_list, 0.02);

    // Switch with both queues backlogged, and measure once the walk has ended
    set_group(0, int'(ARB_DWRR), 0);
    while (cycle <= walk_until) keep_backlog(members_list, 48, 0, 1);
    keep_backlog(members_list, 48, 0, 200);
    clear_stats();
    keep_backlog(members_list, 48, 0, picks_wanted);
    offer_mode = OFFER_OFF;
    check_shares("sp_to_dwrr", members_list, 0.03);
    drain("sp to dwrr");
  endtask

  // A backlogged queue moves to an empty group under traffic, then back and forth
  task automatic test_regroup(input int moves);
    int per_group = queues / groups;
    int queue = 3 * per_group + 1;
    int home = 3;
    int away = (groups > 9) ? 9 : groups - 2;
    int other = 3 * per_group + 2;
    int picks_at_move;
    notice(queue, 100, 0);
    notice(other, 20, 0);
    wait_notices();
    step(SETTLE_CYCLES);
    if (model.group_backlog[away] != 0) fail($sformatf("group %0d is not empty", away));

    // Move with offers running, then keep enqueuing under the new group
    offer_mode = OFFER_MODEL;
    offer_percent = 60;
    step(20);
    picks_at_move = picks_of[queue];
    regroup(queue, away);
    notice(queue, 20, 0);
    wait_notices();
    step(200);
    $display("MEASURE regroup queue %0d moved from group %0d to %0d with backlog, %0d picks before the move",
             queue, home, away, picks_at_move);
    drain("regroup");
    check_port_backlog();
    if (model.group_backlog[home] != 0 || model.group_backlog[away] != 0) begin
      fail("groups keep backlog after the drain");
    end

    // Back and forth while the queue is enqueued and dequeued every cycle
    offer_mode = OFFER_MODEL;
    offer_percent = 100;
    for (int move = 0; move < moves; move++) begin
      notice(queue, 4, 0);
      regroup(queue, (move % 2 == 0) ? home : away);
      notice(queue, 4, 0);
      while (notice_fifo.size() > 2) step();
    end
    wait_notices();
    $display("MEASURE regroup %0d group changes taken under traffic", regroups_done);
    drain("regroup back and forth");
    check_port_backlog();
  endtask

  // Layout switch of every group onto port 0 while traffic drains, as from four ports to one
  task automatic test_switch(input int rounds);
    logic [PORTS_MAX-1:0] expected;
    int start;
    int per_group = queues / groups;
    int moved_picks;
    bit error;
    for (int group = 0; group < groups; group++) notice(group * per_group, 8, 0);
    wait_notices();
    offer_mode = OFFER_MODEL;
    offer_percent = 80;
    for (int round = 0; round < rounds; round++) begin
      int target = (round % 2 == 0) ? 0 : -1;

      // Write the new layout into the shadow map, then start
      for (int group = 0; group < groups; group++) begin
        int port = (target >= 0) ? target : group % ports;
        expect_write(TBL_LAYOUT_GRP, group, 64'(port), 1'b0);
      end
      table_check(TBL_LAYOUT_GRP, 1);
      table_check(TBL_GROUP_SCHED, 1);
      for (int group = 0; group < groups; group++) notice(group * per_group + 1, 2, 0);
      expected = model.switch_ports();
      switch_busy = 1'b1;
      model.switch_busy = 1'b1;
      foreach (switch_stopped[port]) switch_stopped[port] = expected[port];
      step(ANSWER_LIMIT);

      // Refused while busy
      expect_write(TBL_LAYOUT_GRP, 0, 64'(1), 1'b1);
      table_write(TBL_GROUP_SCHED, 1, pack_group_sched(2'(model.group_mode[1]),
                                                       PORT_W'((model.group_port[1] + 1) % ports),
                                                       PRIO_W'(model.group_priority[1]),
                                                       QUANTUM_W'(model.group_quantum[1])), error);
      if (!error) fail("a port change was taken during a layout switch");

      // Scan, then install and wait for the move
      switch_scan = 1'b1;
      step();
      switch_scan = 1'b0;
      start = cycle;
      while (dut.switch_scan_done !== 1'b1 && cycle - start < groups + 16) step();
      if (dut.switch_scan_done !== 1'b1) fail("no scan answer within GROUPS + 16 cycles");
      if (dut.switch_ports !== expected) begin
        fail($sformatf("scan found ports %b, expected %b", dut.switch_ports, expected));
      end
      step(4);
      switch_install = 1'b1;
      step();
      switch_install = 1'b0;
      foreach (port_change_cycle[group]) begin
        port_change_cycle[group] = cycle;
        port_from[group] = model.group_port[group];
      end
      model.switch_install();
      start = cycle;
      while (dut.switch_done !== 1'b1 && cycle - start < 2 * ports * (groups + 16) + 64) step();
      if (dut.switch_done !== 1'b1) fail("the group move of the layout switch did not end");
      $display("MEASURE switch round %0d ports %b moved in %0d cycles", round, expected,
               cycle - start);
      switch_busy = 1'b0;
      model.switch_busy = 1'b0;
      foreach (switch_stopped[port]) switch_stopped[port] = 1'b0;
      table_check(TBL_GROUP_SCHED, 1);
      step(200);
    end
    drain("switch");
    check_port_backlog();
  endtask

  // Queues blocked under traffic, flushed in part or whole, and released
  task automatic test_block(input int rounds);
    int members_list[] = '{0, 1, 2, 3};
    int group_picks;
    for (int round = 0; round < rounds; round++) begin
      int blocked = 1 + round % 3;
      int flushed;

      // Block one queue while all four are served
      offer_mode = OFFER_FIXED;
      offer_fixed_port = 0;
      offer_percent = 60;
      keep_backlog(members_list, 16, 0, 100);
      hook_fifo.push_back('{queue: blocked, kind: 1});
      while (hook_fifo.size() > 0) step();
      group_picks = picks_of[blocked];
      keep_backlog(members_list, 16, 0, 200);

      // Flush part of its backlog, or all of it every third round
      flushed = (round % 3 == 2) ? model.backlog[blocked] : model.backlog[blocked] / 2;
      for (int index = 0; index < flushed; index++) hook_fifo.push_back('{queue: blocked, kind: 2});
      while (hook_fifo.size() > 0) step();
      $display("cycle %0d: queue %0d blocked, %0d flushed, %0d left", cycle, blocked, flushed,
               model.backlog[blocked]);

      // Move it to another group while blocked every third round
      if (round % 3 == 1) begin
        regroup(blocked, groups - 1 - round % 2);
        wait_notices();
      end

      // The others drain, and the port shows no backlog for the blocked queue alone
      offer_mode = OFFER_MODEL;
      offer_percent = 100;
      while (model.port_has_backlog(0)) step();
      offer_mode = OFFER_OFF;
      step(ANSWER_LIMIT);
      check_port_backlog();

      // Released, it drains
      hook_fifo.push_back('{queue: blocked, kind: 0});
      while (hook_fifo.size() > 0) step();
      step(SETTLE_CYCLES);
      drain($sformatf("block round %0d", round));
      check_port_backlog();
    end
    $display("MEASURE block %0d rounds, %0d descriptors flushed, %0d picked", rounds,
             model.unpicks, model.picks);
    for (int queue = 0; queue < 4; queue++) if (next_group[queue] != 0) regroup(queue, 0);
    wait_notices();
  endtask

  // A walk of one group under full traffic of another group of the same port
  task automatic test_walk_share();
    int per_group = queues / groups;
    int walked[$];
    int other = per_group;
    int members_list[];
    int start;
    int walk_cycles = 0;
    int other_picks;
    int offers_at_start;
    int limit = 2 * (per_group + 2 * CLASSES) + 32;
    for (int queue = 0; queue < per_group; queue++) walked.push_back(queue);
    members_list = new[per_group + 1];
    foreach (walked[index]) members_list[index] = walked[index];
    members_list[per_group] = other;
    set_group(0, int'(ARB_SP), 0);
    set_group(1, int'(ARB_DWRR), 0);
    foreach (members_list[index]) notice(members_list[index], 40, LEN_MAX);
    notice(other, 200, LEN_MAX);
    wait_notices();
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 100;
    step(100);

    // Switch group 0 to DWRR with every queue listed, and count while the walk runs
    clear_stats();
    offers_at_start = offers_made;
    fork
      set_group(0, int'(ARB_DWRR), 0);
      begin
        while (dut.walk_busy !== 1'b1) step();
        start = cycle;
        other_picks = picks_of[other];
        while (dut.walk_busy === 1'b1) step();
        walk_cycles = cycle - start;
        other_picks = picks_of[other] - other_picks;
      end
    join
    $display("MEASURE walk_share walk of %0d queues took %0d cycles, the other group made %0d picks meanwhile (%.2f per cycle)",
             per_group, walk_cycles, other_picks, real'(other_picks) / real'(walk_cycles));
    if (walk_cycles > limit) fail($sformatf("walk took %0d cycles, bound %0d", walk_cycles, limit));
    if (other_picks == 0) fail("the other group made no pick during the walk");
    offer_mode = OFFER_OFF;
    drain("walk share");
  endtask

  // Quanta of 9,216 with 9,000-byte and 100-byte frames share bytes equally
  task automatic test_row16(input int rounds);
    int members_list[] = '{0, 1};
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 70;
    notice(0, 40, 9000);
    notice(1, 800, 100);
    wait_notices();
    clear_stats();
    while (picks_of[0] < rounds) begin
      if (notice_fifo.size() < 2) begin
        if (model.backlog[0] + pending_notices[0] < 40) notice(0, 1, 9000);
        else if (model.backlog[1] + pending_notices[1] < 800) notice(1, 1, 100);
      end
      step();
    end
    offer_mode = OFFER_OFF;
    check_shares("row16", members_list, 0.04);
    drain("row16");
  endtask

  // Table refusals and accepted writes taking effect
  task automatic test_tables();
    int group = 1;
    int queue = group * (queues / groups);
    int other = queue + 1;
    int new_port = (model.group_port[group] + 1) % ports;
    int old_port = model.group_port[group];
    int wrong_picks;
    bit acked;
    bit error;
    logic [63:0] seen;

    // Reset values
    for (int index = 0; index < queues; index += queues / 8) table_check(TBL_QUEUE_SCHED, index);
    for (int index = 0; index < groups; index += groups / 8) table_check(TBL_GROUP_SCHED, index);

    // Quantum bounds and indices beyond the tables
    expect_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd2, 20'(QUANTUM_MIN - 1)), 1'b1);
    expect_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd2, 20'd0), 1'b1);
    table_check(TBL_QUEUE_SCHED, queue);
    expect_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd2, 20'(QUANTUM_MIN)), 1'b0);
    expect_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd2, 20'hFFFFF), 1'b0);
    table_check(TBL_QUEUE_SCHED, queue);
    expect_write(TBL_QUEUE_SCHED, queues, pack_queue_sched(3'd1, 20'(QUANTUM_MIN)), 1'b1);
    expect_write(TBL_GROUP_SCHED, groups, pack_group_sched(2'd1, 4'd0), 1'b1);
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'd3, PORT_W'(old_port)), 1'b1);
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'd1, PORT_W'(old_port), 3'd0,
                                                          20'(QUANTUM_MIN - 1)), 1'b1);
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'd2, PORT_W'(old_port), 3'd5,
                                                          20'd30000), 1'b0);
    table_check(TBL_GROUP_SCHED, group);
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'd1, PORT_W'(old_port)), 1'b0);
    expect_write(TBL_PORT_SCHED, old_port, pack_port_sched(2'd3), 1'b1);
    expect_write(TBL_PORT_SCHED, ports, pack_port_sched(2'd0), 1'b1);
    expect_write(TBL_PORT_SCHED, old_port, pack_port_sched(2'd2), 1'b0);
    table_check(TBL_PORT_SCHED, old_port);
    expect_write(TBL_PORT_SCHED, old_port, pack_port_sched(2'd1), 1'b0);
    for (int port = 0; port < ports; port++) table_check(TBL_PORT_SCHED, port);
    if (ports < PORTS_MAX) begin
      expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'd1, PORT_W'(ports)), 1'b1);
    end
    table_check(TBL_GROUP_SCHED, group);

    // Writes of tables the unit does not own get no response
    cfg_access(1'b0, TBL_PORT, 0, '0, acked, error, seen);
    if (acked) fail("the scheduler answered a PORT table read");
    cfg_access(1'b1, TBL_QUEUE, 0, 64'h1, acked, error, seen);
    if (acked) fail("the scheduler answered a QUEUE table write");

    // Backlogged queue: a new priority is taken with a walk, and a second one waits for it
    notice(queue, 6, 0);
    wait_notices();
    expect_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd4, 20'(QUANTUM_MIN)), 1'b0);
    table_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd3, 20'(QUANTUM_MIN)), error);
    wait_walk();
    expect_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd2, 20'd20000), 1'b0);
    wait_walk();
    table_check(TBL_QUEUE_SCHED, queue);

    // Backlogged group: mode, priority and port changes are taken
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'(ARB_SP), PORT_W'(old_port)), 1'b0);
    wait_walk();
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'(ARB_SP), PORT_W'(old_port), 3'd3),
                 1'b0);
    wait_walk();
    expect_write(TBL_PORT_SCHED, old_port, pack_port_sched(2'(ARB_SP)), 1'b0);
    wait_walk();
    expect_write(TBL_PORT_SCHED, old_port, pack_port_sched(2'(ARB_DWRR)), 1'b0);
    wait_walk();
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'(ARB_DWRR), PORT_W'(old_port), 3'd0,
                                                          20'd40000), 1'b0);
    wait_walk();
    table_check(TBL_GROUP_SCHED, group);
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'(ARB_DWRR), PORT_W'(new_port)), 1'b0);
    wait_walk();
    table_check(TBL_GROUP_SCHED, group);
    check_port_backlog();

    // The moved group is served on its new port only
    notice(queue, 10, 0);
    notice(other, 10, 0);
    wait_notices();
    check_port_backlog();
    offer_mode = OFFER_FIXED;
    offer_fixed_port = old_port;
    wrong_picks = int'(model.picks);
    step(50);
    offer_mode = OFFER_OFF;
    step(ANSWER_LIMIT);
    if (model.picks != wrong_picks) fail("the moved group was picked on its old port");
    offer_until(new_port, model.notices, 2000);

    // Priority and mode writes on an empty group take effect
    expect_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(3'd6, 20'(QUANTUM_MIN)), 1'b0);
    expect_write(TBL_QUEUE_SCHED, other, pack_queue_sched(3'd1, 20'(QUANTUM_MIN)), 1'b0);
    step(SETTLE_CYCLES);
    for (int index = 0; index < 3; index++) begin
      offer_mode = OFFER_FIXED;
      offer_fixed_port = new_port;
      step();
      offer_mode = OFFER_OFF;
      step(ANSWER_LIMIT);
    end
    expect_write(TBL_GROUP_SCHED, group, pack_group_sched(2'(ARB_SP), PORT_W'(new_port)), 1'b0);
    table_check(TBL_QUEUE_SCHED, queue);
    table_check(TBL_QUEUE_SCHED, other);
    table_check(TBL_GROUP_SCHED, group);
    notice(queue, 10, 0);
    notice(other, 10, 0);
    wait_notices();
    step(SETTLE_CYCLES);
    clear_stats();
    offer_until(new_port, model.notices, 2000);
    for (int index = 0; index < 10; index++) begin
      if (pick_sequence[index] != other) begin
        fail($sformatf("SP group: pick %0d is queue %0d, expected queue %0d at priority 1",
                       index, pick_sequence[index], other));
        break;
      end
    end
    drain("tables");
    check_port_backlog();
  endtask

  // Offer a port once and wait until a pick's charge has landed
  task automatic offer_once(input int port, output bit taken);
    int taken_before = offers_taken;
    offer_mode = OFFER_FIXED;
    offer_fixed_port = port;
    offer_percent = 100;
    step();
    offer_mode = OFFER_OFF;
    step(RESTART_PICK_GAP);
    taken = offers_taken != taken_before;
  endtask

  // Offer one pick at a time until the first one refused
  task automatic count_burst(input int port, output int picks);
    bit taken = 1'b1;
    picks = 0;
    while (taken && picks <= BUDGET_MAX) begin
      offer_once(port, taken);
      if (taken) picks++;
    end
  endtask

  // Frames of LEN_MAX that a full peak bucket passes before its first hold
  function automatic int burst_picks(input longint rate, input longint burst);
    longint tokens = shape_bytes(burst);
    int picks = 0;
    while (shape_budget(tokens, rate) >= 1 && picks <= BUDGET_MAX) begin
      tokens = shape_refill(shape_charge(tokens, LEN_MAX), rate, burst, RESTART_PICK_GAP + 1);
      picks++;
    end
    return picks;
  endfunction

  // Offer a port in every cycle with its queues backlogged, and count the picks until the
  // shaper holds them
  task automatic burst_every_cycle(input int port, input int members_list[], input string label,
                                   input int expected);
    int picks_before = 0;
    int picks = 0;
    foreach (members_list[index]) picks_before += picks_of[members_list[index]];
    offer_mode = OFFER_FIXED;
    offer_fixed_port = port;
    offer_percent = 100;
    keep_backlog_for(members_list, LEN_MAX, 4 * RESTART_PICK_GAP);
    offer_mode = OFFER_OFF;
    while (result_fifo.size() > 0 || offers_open.size() > 0) step();
    foreach (members_list[index]) picks += picks_of[members_list[index]];
    picks -= picks_before;
    $display("MEASURE restart_%s_burst_every_cycle picks %0d expected %0d", label, picks, expected);
    if (picks != expected) begin
      fail($sformatf("restart: %0d picks of a full %s bucket, expected %0d", picks, label,
                     expected));
    end
  endtask

  // Pulse the restart and empty the model and the bench's own queues
  task automatic restart_bench();
    restart = 1'b1;
    step();
    restart = 1'b0;
    model.restart();
    foreach (lengths[queue]) lengths[queue].delete();
    foreach (notice_cycles[queue]) notice_cycles[queue].delete();
    foreach (members[group]) members[group].delete();
  endtask

  // A soft reset empties every queue and releases every block, and keeps the settings
  task automatic test_restart();
    int members_list[] = '{0, 1, 2, 3};
    int quanta[] = '{9216, 18432, 27648, 46080};
    int priorities[] = '{3, 0, 7, 1};
    int shaped = queues / groups;
    int shaped_port = model.group_port[model.queue_group[shaped]];
    int blocked_queue = 2 * queues / groups + 4;
    longint rate = shape_rate_of(1.0);
    longint burst = 6 * LEN_MAX;
    int expected = burst_picks(rate, burst);
    int picks;
    int start;
    int taken_before;
    bit taken;
    int other_port;
    int other_queue = -1;
    int third_port;
    int third_queue = -1;

    // Spend the burst of a shaped queue and leave it parked with backlog
    foreach (members_list[index]) set_queue(members_list[index], priorities[index], quanta[index]);
    set_node_bucket(TBL_QUEUE_SHAPE, shaped, 1'b1, rate, burst);
    notice(shaped, 2 * expected, LEN_MAX);
    wait_notices();
    count_burst(shaped_port, picks);
    $display("MEASURE restart_burst_before picks %0d expected %0d", picks, expected);
    if (picks != expected) begin
      fail($sformatf("restart: %0d picks of a fresh bucket before its hold, expected %0d", picks,
                     expected));
    end

    // Rewrite the bucket while it is spent, so that its settings hold the spent tokens too
    set_node_bucket(TBL_QUEUE_SHAPE, shaped, 1'b1, rate, burst);
    offer_once(shaped_port, taken);
    if (taken) fail("restart: a spent bucket was picked after a rewrite that keeps its tokens");

    // Leave backlog on every queue from the third group up, one of them blocked, and a DWRR
    // group in mid-round
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog(members_list, 16, 0, 300);
    offer_mode = OFFER_OFF;
    for (int queue = 2 * queues / groups; queue < queues; queue++) notice(queue, 2, 0);
    hook_fifo.push_back('{queue: blocked_queue, kind: 1});
    wait_notices();
    while (result_fifo.size() > 0 || offers_open.size() > 0 || hook_fifo.size() > 0) step();
    step(RESTART_PICK_GAP);
    $display("cycle %0d: restart with %0d notices, %0d picks", cycle, model.notices, model.picks);

    // Restart, and offer every port in every cycle once the sweep has ended
    restart_bench();
    start = cycle;
    taken_before = offers_taken;
    offer_mode = OFFER_RANDOM;
    offer_percent = 100;
    step();
    if (dut.init_done !== 1'b0) fail("restart: init done still high after the restart");
    while (dut.init_done !== 1'b1 && cycle - start < 2 * RESTART_SWEEP_MAX) step();
    $display("MEASURE restart_sweep_cycles %0d", cycle - start);
    if (cycle - start > RESTART_SWEEP_MAX) begin
      fail($sformatf("restart: sweep took %0d cycles", cycle - start));
    end
    step(1000);
    offer_mode = OFFER_OFF;
    step(ANSWER_LIMIT);
    $display("cycle %0d: %0d offers after the restart, %0d taken", cycle,
             offers_made - offers_open.size(), offers_taken - taken_before);
    if (offers_taken != taken_before) begin
      fail($sformatf("restart: %0d picks without a notice after the restart",
                     offers_taken - taken_before));
    end
    if (dut.port_backlog !== '0) begin
      fail($sformatf("restart: port backlog %b after the restart", dut.port_backlog));
    end

    // Settings kept: table reads, the DWRR shares and a full bucket
    foreach (members_list[index]) table_check(TBL_QUEUE_SCHED, members_list[index]);
    for (int group = 0; group < groups; group++) table_check(TBL_GROUP_SCHED, group);
    offer_mode = OFFER_FIXED;
    offer_fixed_port = 0;
    offer_percent = 50;
    keep_backlog(members_list, 48, 0, 200);
    clear_stats();
    keep_backlog(members_list, 48, 0, 12000);
    offer_mode = OFFER_OFF;
    check_shares("restart_dwrr", members_list, 0.02);

    notice(shaped, 2 * expected, LEN_MAX);
    wait_notices();
    count_burst(shaped_port, picks);
    $display("MEASURE restart_burst_after picks %0d expected %0d", picks, expected);
    if (picks != expected) begin
      fail($sformatf("restart: %0d picks of a bucket before its hold after the restart, expected %0d",
                     picks, expected));
    end

    // Restart again with the queue's bucket spent and a port and a group shaped, and offer in
    // every cycle. Each full bucket passes its burst and allowance before its first hold and no
    // more, whatever the picks in flight before its first landing.
    other_port = (shaped_port + 1) % ports;
    third_port = (shaped_port + 2) % ports;
    for (int queue = 0; queue < queues; queue++) begin
      int port = model.group_port[model.queue_group[queue]];
      if (port == other_port && other_queue < 0) other_queue = queue;
      if (port == third_port && third_queue < 0) third_queue = queue;
    end
    set_port_peak(other_port, rate, burst);
    set_node_bucket(TBL_GROUP_SHAPE, model.queue_group[third_queue], 1'b1, rate, burst);
    while (result_fifo.size() > 0 || offers_open.size() > 0 || hook_fifo.size() > 0) step();
    step(RESTART_PICK_GAP);
    restart_bench();
    start = cycle;
    step();
    while (dut.init_done !== 1'b1 && cycle - start < 2 * RESTART_SWEEP_MAX) step();
    if (dut.init_done !== 1'b1) fail("restart: the second sweep does not end");
    burst_every_cycle(shaped_port, '{shaped}, "queue", expected);
    burst_every_cycle(other_port, '{other_queue}, "port", expected);
    burst_every_cycle(third_port, '{third_queue}, "group", expected);
    set_port_peak(other_port, 0, 0);
    set_node_bucket(TBL_GROUP_SHAPE, model.queue_group[third_queue], 1'b1, 0, 0);

    // The block was released
    notice(blocked_queue, 2, 0);
    set_node_bucket(TBL_QUEUE_SHAPE, shaped, 1'b1, 0, 0);
    drain("restart");
    check_port_backlog();
  endtask

  // Random notices, offers, result latencies and table writes
  // Rotations that change class at the small size, counted to show that a test reaches them
  int class_moves = 0;

  always @(posedge clk) begin

    if (rst_n) class_moves <= class_moves + int'(u_small.u_queues.pick_move) +
        int'(u_small.u_groups.pick_move) + int'(u_small.u_queues.pick_shift) +
        int'(u_small.u_groups.pick_shift);
  end

  // Committed buckets of random rates on every group and on the busy queues, and every parent
  // shaped, so that colors change while nodes rotate
  task automatic shape_for_random();
    longint rates[4] = '{shape_rate_of(5.0), shape_rate_of(20.0), shape_rate_of(80.0),
                         shape_rate_of(200.0)};
    for (int queue = 0; queue < 16; queue++) begin
      set_node_bucket(TBL_QUEUE_SHAPE, queue, 1'b0, rates[$urandom_range(3, 0)],
                      $urandom_range(4, 1) * LEN_MAX);
    end
    for (int group = 0; group < groups; group++) begin
      set_node_bucket(TBL_GROUP_SHAPE, group, 1'b0, rates[$urandom_range(3, 0)],
                      $urandom_range(4, 1) * LEN_MAX);
      set_group(group, int'(ARB_SHAPED), group % ports);
    end
    for (int port = 0; port < ports; port++) set_port(port, int'(ARB_SHAPED));
    wait_walk();
  endtask

  // Hold queues and groups with peak buckets, so that they are held and parked while their
  // priorities, modes, groups and ports change. The strict-priority checks do not model a
  // node passed over for want of grant, so they are off.
  task automatic hold_for_random();
    longint rates[4] = '{shape_rate_of(5.0), shape_rate_of(20.0), shape_rate_of(80.0),
                         shape_rate_of(200.0)};
    for (int queue = 0; queue < 16; queue++) begin
      set_node_bucket(TBL_QUEUE_SHAPE, queue, 1'b1, rates[$urandom_range(3, 0)],
                      $urandom_range(2, 1) * LEN_MAX);
    end
    for (int group = 0; group < groups; group++) begin
      set_node_bucket(TBL_GROUP_SHAPE, group, 1'b1, rates[$urandom_range(3, 1)],
                      $urandom_range(2, 1) * LEN_MAX);
    end
    sp_checks_on = 1'b0;
  endtask

  // Group changes that found their queue held, and those that met its release
  int held_regroups = 0;
  int late_walks = 0;

  always @(posedge clk) begin
    if (rst_n && (full ? u_full.regroup_held : u_small.regroup_held)) held_regroups++;
    if (rst_n && (full ? u_full.regroup_late_walk : u_small.regroup_late_walk)) late_walks++;
  end

  task automatic unhold_for_random();
    for (int queue = 0; queue < 16; queue++) set_node_bucket(TBL_QUEUE_SHAPE, queue, 1'b1, 0, 0);
    for (int group = 0; group < groups; group++) set_node_bucket(TBL_GROUP_SHAPE, group, 1'b1, 0, 0);
  endtask

  task automatic test_random(input int cycles, input bit shaped = 1'b0, input bit held = 1'b0);
    int start = cycle;
    if (shaped) shape_for_random();
    if (held) hold_for_random();
    result_latency_min = 2;
    result_latency_max = 24;
    offer_mode = OFFER_BACKLOG;
    offer_percent = 70;
    notice_gap_percent = 40;
    while (cycle - start < cycles) begin
      int choice = $urandom_range(999, 0);
      if (notice_fifo.size() < 4) begin
        int queue = ($urandom_range(3, 0) == 0) ? $urandom_range(queues - 1, 0) :
            $urandom_range(15, 0);
        int group = next_group[queue];

        // Move an idle queue to another group now and then. An idle queue can still be held by
        // its shaper, so with holds the move is sent as a group change first, as the buffer
        // manager does for every change of a queue's group.
        if (model.backlog[queue] == 0 && pending_notices[queue] == 0 && in_flight[queue] == 0 &&
            $urandom_range(19, 0) == 0) begin
          group = $urandom_range(groups - 1, 0);
          if (held && group != next_group[queue]) regroup(queue, group);
        end
        notice(queue, $urandom_range(3, 1), 0, group);
      end
      if (choice < 4) begin
        int queue = $urandom_range(queues - 1, 0);
        bit error;
        int quantum = ($urandom_range(4, 0) == 0) ? $urandom_range(QUANTUM_MIN, 0) :
            $urandom_range(4 * QUANTUM_MIN, QUANTUM_MIN);
        table_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(PRIO_W'($urandom_range(7, 0)),
                                                             QUANTUM_W'(quantum)), error);
      end else if (choice < 8) begin
        int group = $urandom_range(groups - 1, 0);
        bit error;
        int port = ($urandom_range(9, 0) == 0) ? $urandom_range(15, 0) : $urandom_range(ports - 1, 0);
        int quantum = ($urandom_range(4, 0) == 0) ? $urandom_range(QUANTUM_MIN, 0) :
            $urandom_range(4 * QUANTUM_MIN, QUANTUM_MIN);
        table_write(TBL_GROUP_SCHED, group, pack_group_sched(2'($urandom_range(3, 0) == 0 ?
                                                                $urandom_range(3, 0) :
                                                                $urandom_range(2, 0)),
                                                             PORT_W'(port),
                                                             PRIO_W'($urandom_range(7, 0)),
                                                             QUANTUM_W'(quantum)), error);
      end else if (choice < 9) begin
        bit error;
        table_write(TBL_PORT_SCHED, $urandom_range(ports, 0),
                    pack_port_sched(2'($urandom_range(3, 0))), error);
      end else if (choice < 10) begin
        int queue = $urandom_range(queues - 1, 0);
        table_check(TBL_QUEUE_SCHED, queue);
      end else if (choice < 13) begin
        int queue = ($urandom_range(3, 0) == 0) ? $urandom_range(queues - 1, 0) :
            $urandom_range(15, 0);
        regroup(queue, $urandom_range(groups - 1, 0));
      end
      step();
      if ((cycle - start) % 5000 == 0) begin
        $display("cycle %0d: %0d notices, %0d picks, %0d of %0d offers taken", cycle,
                 model.notices, model.picks, offers_taken, offers_made);
      end
    end
    if (held) unhold_for_random();
    drain("random");
    check_port_backlog();
    for (int queue = 0; queue < queues; queue += (full ? 97 : 1)) table_check(TBL_QUEUE_SCHED, queue);
    for (int group = 0; group < groups; group += (full ? 13 : 1)) table_check(TBL_GROUP_SCHED, group);
    for (int port = 0; port < ports; port++) table_check(TBL_PORT_SCHED, port);
    if (shaped) begin
      $display("MEASURE random_shaped class_moves %0d", class_moves);
      if (class_moves == 0) fail("random_shaped: no rotation changed class");
    end
    if (held) begin
      $display("MEASURE random_held held_regroups %0d late_walks %0d", held_regroups, late_walks);
      if (held_regroups == 0) fail("random_held: no group change found its queue held");
    end
  endtask

  // Send a notice in nearly every cycle, each to a queue of the next group, so that both levels
  // activate a node in nearly every cycle while refused list writes make the list unit hold
  task automatic test_dense_activations(input int count);
    int start;
    int notices_before = model.notices;
    int list_holds = 0;
    int group_fill_peak = 0;
    int queue_fill_peak = 0;
    int ready_low = 0;
    int span;
    int per_group = queues / groups;
    result_latency_min = 2;
    result_latency_max = 16;
    offer_mode = OFFER_MODEL;
    offer_percent = 100;
    notice_gap_percent = 0;
    skid_use_percent = 100;
    list_stall_percent = 40;
    start = cycle;
    for (int index = 0; index < count; index++) begin
      int group = index % groups;
      while (notice_fifo.size() >= 4) step_dense(list_holds, group_fill_peak, queue_fill_peak, ready_low);
      notice(group * per_group + $urandom_range(per_group - 1, 0), 1,
             $urandom_range(256, 64), group);
      if (index % 2000 == 0) $display("cycle %0d: %0d notices sent", cycle, index);
    end
    wait_notices();
    span = cycle - start;
    list_stall_percent = 0;
    drain("dense_activations");
    check_port_backlog();
    $display("MEASURE dense_activations notices %0d cycles %0d list_hold_cycles %0d ready_low_cycles %0d",
             model.notices - notices_before, span, list_holds, ready_low);
    $display("MEASURE dense_activations peak_fill group %0d queue %0d", group_fill_peak,
             queue_fill_peak);
    if (list_holds == 0) fail("dense_activations: the list units never held");
  endtask

  // Step one cycle and record the list holds and activation FIFO fills of the notice paths
  task automatic step_dense(inout int list_holds, inout int group_fill_peak,
                            inout int queue_fill_peak, inout int ready_low);
    step();
    if (full) begin
      if (u_full.u_groups.list_hold || u_full.u_queues.list_hold) list_holds++;
      if (int'(u_full.u_groups.act_fifo_count[0]) > group_fill_peak)
        group_fill_peak = int'(u_full.u_groups.act_fifo_count[0]);
      if (int'(u_full.u_queues.act_fifo_count[0]) > queue_fill_peak)
        queue_fill_peak = int'(u_full.u_queues.act_fifo_count[0]);
    end else begin
      if (u_small.u_groups.list_hold || u_small.u_queues.list_hold) list_holds++;
      if (int'(u_small.u_groups.act_fifo_count[0]) > group_fill_peak)
        group_fill_peak = int'(u_small.u_groups.act_fifo_count[0]);
      if (int'(u_small.u_queues.act_fifo_count[0]) > queue_fill_peak)
        queue_fill_peak = int'(u_small.u_queues.act_fifo_count[0]);
    end
    if (dut.notice_ready !== 1'b1) ready_low++;
  endtask

  task automatic wait_init();
    int start = cycle;
    while (dut.init_done !== 1'b1) begin
      step();
      if (cycle - start > 3 * QUEUES_MAX) begin
        fail("initialization sweep did not end");
        return;
      end
    end
    $display("cycle %0d: initialization done after %0d cycles", cycle, cycle - start);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    read_test_args("smoke", 400000);
    select_size();
    void'($value$plusargs("STALL=%d", ram_stall_percent));
    trace = $test$plusargs("TRACE");
    queues = full ? FULL_QUEUES : SMALL_QUEUES;
    groups = full ? FULL_GROUPS : SMALL_GROUPS;
    ports = full ? FULL_PORTS : SMALL_PORTS;
    model = new(queues, groups, ports);
    lengths = new[QUEUES_MAX];
    pending_notices = new[QUEUES_MAX];
    in_flight = new[QUEUES_MAX];
    next_group = new[QUEUES_MAX];
    foreach (next_group[queue]) next_group[queue] = queue / (queues / groups);
    notice_cycles = new[QUEUES_MAX];
    last_event_cycle = new[QUEUES_MAX];
    bytes = new[QUEUES_MAX];
    picks_of = new[QUEUES_MAX];
    starved = new[QUEUES_MAX];
    group_event_cycle = new[GROUPS_MAX];
    mode_since = new[GROUPS_MAX];
    port_mode_since = new[PORTS_MAX];
    group_ready_cycle = new[GROUPS_MAX];
    group_bytes = new[GROUPS_MAX];
    regroup_cycle = new[QUEUES_MAX];
    block_cycle = new[QUEUES_MAX];
    port_change_cycle = new[GROUPS_MAX];
    port_from = new[GROUPS_MAX];
    foreach (port_change_cycle[group]) port_change_cycle[group] = -1000;
    regroup_from = new[QUEUES_MAX];
    foreach (regroup_cycle[queue]) regroup_cycle[queue] = -1000;
    members = new[GROUPS_MAX];
    foreach (last_event_cycle[queue]) last_event_cycle[queue] = -1000;
    foreach (group_event_cycle[group]) group_event_cycle[group] = -1000;
    $display("sched test %s seed %0d, %0d queues, %0d groups, %0d ports, %0d%% RAM writes refused",
             test_name, seed, queues, groups, ports, ram_stall_percent);

    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;
    wait_init();

    case (test_name)
      "smoke": test_smoke();
      "one_queue": test_one_queue(full ? 3000 : 2000);
      "rotate": test_rotate(full ? 3 : 40);
      "port_groups": test_port_groups(full ? 4 : 64);
      "list_push": test_list_push();
      "dwrr_share": test_dwrr_share(12000, 0);
      "dwrr_fixed": test_dwrr_share(30000, 1024);
      "priority": test_priority(8000);
      "row16": test_row16(150);
      "sp_to_dwrr": test_sp_to_dwrr(12000);
      "sp_sparse": test_sp_sparse(1'b0);
      "port_sp_sparse": test_sp_sparse(1'b1);
      "sp_dense": test_sp_sparse(1'b0, 1);
      "port_sp_dense": test_sp_sparse(1'b1, 1);
      "shaped_dense": test_sp_sparse(1'b0, 1, 1'b1);
      "port_shaped_dense": test_sp_sparse(1'b1, 1, 1'b1);
      "switch": test_switch(4);
      "block": test_block(6);
      "walk_share": test_walk_share();
      "regroup": test_regroup(full ? 40 : 100);
      "port_sp": test_port_mode(ARB_SP, 4000);
      "port_dwrr": test_port_mode(ARB_DWRR, 12000);
      "port_shaped": test_port_mode(ARB_SHAPED, 12000);
      "tables": test_tables();
      "port_rate": test_rate(TBL_PORT_SHAPE, 100000);
      "port_rewrite": test_port_rewrite();
      "port_unpickable": test_port_unpickable();
      "port_unlink_race": test_port_unlink_race(160);
      "queue_rate": test_rate(TBL_QUEUE_SHAPE, 100000);
      "group_rate": test_rate(TBL_GROUP_SHAPE, 100000);
      "queue_rewrite": test_node_rewrite(TBL_QUEUE_SHAPE);
      "group_rewrite": test_node_rewrite(TBL_GROUP_SHAPE);
      "rejoin_group": test_rejoin_parent(1'b0);
      "rejoin_port": test_rejoin_parent(1'b1);
      "rejoin_priority": test_rejoin_priority(1'b0);
      "rejoin_group_priority": test_rejoin_priority(1'b1);
      "queue_rewrite_busy": test_rewrite_busy(1'b0);
      "group_rewrite_busy": test_rewrite_busy(1'b1);
      "shaped_green": test_shaped_green();
      "shaped_rotate": test_shaped_rotate(1'b0, 200000);
      "port_shaped_rotate": test_shaped_rotate(1'b1, 200000);
      "shaped_alone": test_shaped_alone(1'b0);
      "port_shaped_alone": test_shaped_alone(1'b1);
      "shaped_lone_green": test_shaped_lone_green(1'b0);
      "port_shaped_lone_green": test_shaped_lone_green(1'b1);
      "queue_crowd": test_queue_crowd();
      "random": test_random(full ? 20000 : 30000);
      "random_shaped": test_random(30000, 1'b1);
      "random_held": test_random(30000, 1'b0, 1'b1);
      "restart": test_restart();
      "dense_activations": test_dense_activations(full ? 8000 : 6000);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    check_end();

    report_result();
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
