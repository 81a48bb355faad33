// Ordered release timeout testbench

module tb;
  import stm_pkg::*;
  import stm_ref_pkg::*;

  localparam int SMALL_FLOWS = 16;
  localparam int SMALL_ROB = 16;
  localparam int FULL_FLOWS = FLOWS_MAX;
  localparam int FULL_ROB = ROB_MAX;
  localparam int FLOW_SHIFT = 20;
  localparam int TICKET_SHIFT = 8;
  localparam logic [7:0] STRAY_TAG = 8'hEE;
  localparam int LOST = -1;

  // Completions this close to the earliest expiry are decided by what the unit reports
  localparam int RACE_MARGIN = 4;
  localparam int DECIDE_CYCLES = 16;
  localparam int HOLD_SLACK = 8;
  localparam int STUCK_SLACK = 96;

  // Skip latency after expiry, and the skip spacing while several heads have expired
  localparam int SKIP_CYCLES = 8;
  localparam int SKIP_SPACING = 4;

  // The timeout report follows the skip by one cycle
  localparam int REPORT_DELAY = 1;
  localparam int REPORT_SLACK = SKIP_CYCLES + REPORT_DELAY;

  // Clock, reset and size select
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  `include "tb_common.svh"
  `include "tb_cover.svh"

  // Driven inputs
  logic tkt_valid = 1'b0;
  logic [FLOW_W-1:0] tkt_flow = '0;
  logic cpl_valid = 1'b0;
  logic [FLOW_W-1:0] cpl_flow = '0;
  logic [TICKET_W-1:0] cpl_ticket = '0;
  logic cpl_skip = 1'b0;
  logic [DESC_W-1:0] cpl_desc = '0;
  logic enq_ready = 1'b0;
  logic [31:0] timeout_cycles = 32'h0000_4000;
  logic [31:0] lifetime_cycles = 32'h0001_0000;
  stm_cfg_req_t cfg_req = '0;
  stm_gcfg_t gcfg;

  always_comb begin
    gcfg = '0;
    gcfg.timeout = timeout_cycles;
    gcfg.resync_interval = 32'h0000_0400;
    gcfg.watchdog_interval = 32'h0001_0000;
    gcfg.shared_max = COUNT_W'(65536);
    gcfg.engine_lifetime = lifetime_cycles;
  end

  `include "order_duts.svh"

  // Register block beside the small unit, for the logs
  logic axil_awvalid = 1'b0;
  logic axil_awready;
  logic [15:0] axil_awaddr = '0;
  logic axil_wvalid = 1'b0;
  logic axil_wready;
  logic [31:0] axil_wdata = '0;
  logic axil_bvalid;
  logic [1:0] axil_bresp;
  logic axil_arvalid = 1'b0;
  logic axil_arready;
  logic [15:0] axil_araddr = '0;
  logic axil_rvalid;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic irq;
  stm_cfg_req_t regs_cfg_req;
  stm_gcfg_t regs_gcfg;

  stm_regs #(
      .FLOWS(SMALL_FLOWS),
      .QUEUES(64),
      .GROUPS(8),
      .PORTS(4),
      .DESCRIPTORS(1024)
  ) u_regs (
      .i_clk(clk_small),
      .i_rst_n(rst_n),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr(axil_awaddr),
      .i_axil_awprot(3'b000),
      .i_axil_wvalid(axil_wvalid),
      .o_axil_wready(axil_wready),
      .i_axil_wdata(axil_wdata),
      .i_axil_wstrb(4'hF),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(1'b1),
      .o_axil_bresp(axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr(axil_araddr),
      .i_axil_arprot(3'b000),
      .o_axil_rvalid(axil_rvalid),
      .i_axil_rready(1'b1),
      .o_axil_rdata(axil_rdata),
      .o_axil_rresp(axil_rresp),
      .o_irq(irq),
      .o_cfg_req(regs_cfg_req),
      .i_cfg_rsp('0),
      .o_gcfg(regs_gcfg),
      .i_init_done(small_init_done),
      .i_quiet(1'b1),
      .i_switch_busy(1'b0),
      .o_restart(),
      .o_datapath_ready(),
      .i_order_cnt(small_cnt),
      .i_buf_cnt('0),
      .i_pacer_cnt('0),
      .i_reject_evt(small_reject),
      .i_drop_evt(1'b0),
      .i_resync_evt(1'b0),
      .i_errmon('0),
      .i_errmon_irq('0),
      .o_quarantine_log_pop(),
      .o_stuck_log_pop(),
      .o_flush_start(),
      .o_flush_queue(),
      .i_flush_refused(1'b0),
      .i_timeout_valid(small_timeout_valid),
      .i_timeout_flow(small_timeout_flow),
      .i_timeout_ticket(small_timeout_ticket),
      .i_late_valid(small_late_valid),
      .i_late_flow(small_late_flow),
      .i_late_ticket(small_late_ticket)
  );

  // Selected outputs
  logic init_done;
  logic quiet;
  logic tkt_ready;
  logic rsp_valid;
  logic [FLOW_W-1:0] rsp_flow;
  logic [TICKET_W-1:0] rsp_ticket;
  logic cpl_ready;
  logic enq_valid;
  stm_desc_t enq_desc;
  stm_cfg_rsp_t cfg_rsp;
  stm_order_cnt_t cnt;
  logic reject_evt;
  logic timeout_valid;
  logic [FLOW_W-1:0] timeout_flow;
  logic [TICKET_W-1:0] timeout_ticket;
  logic late_valid;
  logic [FLOW_W-1:0] late_flow;
  logic [TICKET_W-1:0] late_ticket;

  assign init_done = full ? full_init_done : small_init_done;
  assign quiet = full ? full_quiet : small_quiet;
  assign tkt_ready = full ? full_tkt_ready : small_tkt_ready;
  assign rsp_valid = full ? full_rsp_valid : small_rsp_valid;
  assign rsp_flow = full ? full_rsp_flow : small_rsp_flow;
  assign rsp_ticket = full ? full_rsp_ticket : small_rsp_ticket;
  assign cpl_ready = full ? full_cpl_ready : small_cpl_ready;
  assign enq_valid = full ? full_enq_valid : small_enq_valid;
  assign enq_desc = full ? full_enq_desc : small_enq_desc;
  assign cfg_rsp = full ? full_cfg_rsp : small_cfg_rsp;
  assign cnt = full ? full_cnt : small_cnt;
  assign reject_evt = full ? full_reject : small_reject;
  assign timeout_valid = full ? full_timeout_valid : small_timeout_valid;
  assign timeout_flow = full ? full_timeout_flow : small_timeout_flow;
  assign timeout_ticket = full ? full_timeout_ticket : small_timeout_ticket;
  assign late_valid = full ? full_late_valid : small_late_valid;
  assign late_flow = full ? full_late_flow : small_late_flow;
  assign late_ticket = full ? full_late_ticket : small_late_ticket;

  // Test state
  typedef struct {
    int flow;
    logic [TICKET_W-1:0] ticket;
    bit skip;
    stm_desc_t desc;
    longint due;
    bit exact;
  } completion_t;

  typedef struct {
    int flow;
    int delay;
  } request_t;

  // A deferred request may wait in the unit, and the model issues its ticket at the response
  typedef struct {
    longint due;
    int flow;
    logic [TICKET_W-1:0] ticket;
    bit deferred;
  } response_t;

  // A completion whose outcome waits for the unit's reports
  typedef struct {
    completion_t item;
    longint cycle;
    bit late_seen;
  } undecided_t;

  typedef struct {
    int flow;
    logic [TICKET_W-1:0] ticket;
    longint cycle;
  } report_t;

  ref_order model;
  ref_order_timeout tmodel;
  int flows;
  int rob_entries;

  request_t request_queue[$];
  response_t response_queue[$];
  completion_t engine_queue[$];
  completion_t sent_queue[$];
  undecided_t undecided[int];
  report_t late_expected[$];
  stm_desc_t unordered_expected[int][$];
  int plan[int];
  bit plan_skip[int];
  longint release_cycle[int];
  longint timeout_report[int];
  longint late_report[int];
  longint transfer_cycle[int];
  int requests_done = 0;
  int responses_done = 0;
  int deferred_count = 0;
  int waited_responses = 0;
  longint ready_high_count = 0;
  longint ready_high_at[longint];
  longint last_block_cycle = -1000000;
  int completions_done = 0;
  int outputs_seen = 0;
  int reject_pulses = 0;
  int timeout_pulses = 0;
  int late_pulses = 0;
  longint last_activity_cycle = 0;
  bit trace = 1'b0;
  bit plan_exact = 1'b0;
  bit stuck_flagged[int];
  longint restart_cycle = 0;

  // Skip latency and spacing
  longint last_timeout_cycle = 0;
  bit open_flows[int];
  int head_ticket[int];
  longint head_since[int];
  bit overdue_flagged[longint];
  longint last_completion[int];

  // Recent ROB departures, which the unit may not have seen yet
  int departures[16];
  int overdue_worst = 0;
  int overdue_gap_worst = 0;

  // Ticket requests held with nothing remembered
  bit hold_watch = 1'b1;
  bit stray_hold_flagged[int];

  // Engine settings
  bit engine_on = 1'b1;
  int engines = 4;
  int dead_engine = -1;
  bit dead_flows[int];
  int lost_percent = 0;
  int late_percent = 0;
  int skip_percent = 0;
  int delay_min = 1;
  int delay_max = 4;
  int late_extra = 40;
  int stray_percent = 0;
  int enq_ready_percent = 80;
  int request_gap_percent = 0;
  int lost_count = 0;
  int late_count = 0;

  // Timeout age statistics of one batch
  longint age_min = 0;
  longint age_max = 0;
  int age_count = 0;
  bit tkt_ready_watch = 1'b0;

  // A FLOW table command may hold the ticket port low for a cycle
  bit cfg_in_flight = 1'b0;
  int tkt_ready_drops = 0;

  // Report a mismatch
  function automatic void fail(input string message);
    errors++;
    if (first_error == "") first_error = message;
    $display("ERROR cycle %0d: %s", cycle, message);

    // Stop early once the unit is clearly broken, to keep the regression short
    if (errors == 10) begin
      $display("TEST FAILED: %s (%0d errors, stopped)", first_error, errors);
      $finish;
    end
  endfunction

  function automatic int key_of(input int flow, input logic [TICKET_W-1:0] ticket);
    return flow * TICKET_SPACE + int'(ticket);
  endfunction

  function automatic stm_desc_t make_desc(input int flow, input logic [TICKET_W-1:0] ticket,
                                          input logic [7:0] tag);
    stm_desc_t desc;
    desc.queue = QUEUE_W'($urandom());
    desc.len = LEN_W'($urandom_range(LEN_MAX, LEN_MIN));
    desc.flags = FLAGS_W'($urandom());
    desc.ptr = (PTR_W'(flow) << FLOW_SHIFT) | (PTR_W'(ticket) << TICKET_SHIFT) | PTR_W'(tag);
    return desc;
  endfunction

  function automatic void reset_age_stats();
    age_min = 64'h7FFF_FFFF_FFFF;
    age_max = 0;
    age_count = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Outcome bookkeeping

  // Apply a completion to the model and expect its late report
  function automatic ref_cpl_e apply_completion(input completion_t item, input longint when);
    ref_cpl_e outcome = tmodel.complete(item.flow, item.ticket, item.skip, item.desc, when);
    if (outcome == CPL_UNORDERED && !item.skip) begin
      unordered_expected[key_of(item.flow, item.ticket)].push_back(item.desc);
    end
    if (outcome == CPL_LATE) begin
      report_t report;
      report.flow = item.flow;
      report.ticket = item.ticket;
      report.cycle = when;
      late_expected.push_back(report);
    end
    if (item.desc.ptr[7:0] != STRAY_TAG && outcome != CPL_ACCEPT && outcome != CPL_UNORDERED &&
        outcome != CPL_LATE) begin
      fail($sformatf("flow %0d ticket %0d completed by the engine came out %s", item.flow,
                     item.ticket, outcome.name()));
    end
    return outcome;
  endfunction

  // Settle an undecided completion as accepted
  function automatic void accept_undecided(input int key);
    undecided_t entry = undecided[key];
    ref_cpl_e outcome;
    undecided.delete(key);
    if (entry.late_seen) begin
      fail($sformatf("flow %0d ticket %0d reported late with no timeout", entry.item.flow,
                     entry.item.ticket));
    end
    outcome = apply_completion(entry.item, entry.cycle);
    if (outcome != CPL_ACCEPT) begin
      fail($sformatf("flow %0d ticket %0d was %s when its race settled", entry.item.flow,
                     entry.item.ticket, outcome.name()));
    end
  endfunction

  // Accept the undecided completions of a flow that precede a ticket
  function automatic void accept_before(input int flow, input logic [TICKET_W-1:0] ticket,
                                        input bit inclusive);
    ref_flow state = model.get(flow);
    int limit = ticket_distance(state.serving, ticket);
    int keys[$];
    foreach (undecided[key]) begin
      if (undecided[key].item.flow == flow) begin
        int distance = ticket_distance(state.serving, undecided[key].item.ticket);
        if (distance < limit || (inclusive && distance == limit)) keys.push_back(key);
      end
    end
    keys.sort(entry_key) with (ticket_distance(state.serving, undecided[entry_key].item.ticket));
    foreach (keys[index]) accept_undecided(keys[index]);
  endfunction

  // Flag a request held while the model remembers nothing for it and the ROB has room
  function automatic void check_stray_hold(input int flow);
    int key = key_of(flow, model.get(flow).next_ticket);
    int recent = outputs_seen + int'(model.cnt.skips) + timeout_pulses -
        departures[(cycle + 1) % 16];
    if (!hold_watch || !tmodel.exact || stray_hold_flagged.exists(key)) return;
    if (cfg_in_flight) return;
    if (deferred_count > 0) return;
    if (rob_entries - model.total_outstanding() - recent < 4) return;
    stray_hold_flagged[key] = 1'b1;
    fail($sformatf("request of flow %0d for ticket %0d held with no remembered ticket, %0d of %0d ROB entries outstanding",
                   flow, model.get(flow).next_ticket, model.total_outstanding(), rob_entries));
  endfunction

  // ---------------------------------------------------------------------------
  // Bus-functional models

  task automatic ticket_driver();
    forever begin
      @(posedge clk);
      if (tkt_valid && rst_n && tkt_ready_watch && tkt_ready !== 1'b1) tkt_ready_drops++;
      if (tkt_valid && rst_n && init_done && tkt_ready === 1'b0) check_stray_hold(int'(tkt_flow));
      ready_high_count += longint'(rst_n && tkt_ready === 1'b1);
      ready_high_at[cycle] = ready_high_count;
      if (ready_high_at.exists(cycle - 64)) ready_high_at.delete(cycle - 64);
      if (tkt_valid && tkt_ready && rst_n) begin
        stm_mode_e mode;
        response_t response;
        int flow = int'(tkt_flow);
        response.flow = flow;
        response.due = cycle + TICKET_LATENCY;
        response.deferred = (deferred_count > 0) || tmodel.may_hold(flow, cycle);
        if (response.deferred) begin
          deferred_count++;
        end else begin
          response.ticket = tmodel.issue(flow, cycle, mode);
          if (trace) $display("%0d: ticket flow %0d ticket %0d", cycle, flow, response.ticket);
          transfer_cycle[key_of(flow, response.ticket)] = cycle;
          if (mode == MODE_ORDERED) open_flows[flow] = 1'b1;
        end
        response_queue.push_back(response);
        if (request_queue.size() > 0) void'(request_queue.pop_front());
        requests_done++;
        last_activity_cycle = cycle;
        tkt_valid <= 1'b0;
      end
      if (!(tkt_valid && !tkt_ready) && request_queue.size() > 0) begin
        if (request_queue[0].delay > 0) begin
          request_queue[0].delay--;
          tkt_valid <= 1'b0;
        end else if ($urandom_range(99, 0) >= request_gap_percent) begin
          tkt_valid <= 1'b1;
          tkt_flow <= FLOW_W'(request_queue[0].flow);
        end else begin
          tkt_valid <= 1'b0;
        end
      end
    end
  endtask

  // Decide what the engine does with a ticket
  function automatic void engine_take(input int flow, input logic [TICKET_W-1:0] ticket,
                                      input longint issued);
    int key = key_of(flow, ticket);
    completion_t item;
    longint earliest;
    longint latest;
    int delay;
    timeout_window(timeout_cycles, earliest, latest);
    item.flow = flow;
    item.ticket = ticket;
    item.skip = ($urandom_range(99, 0) < skip_percent);
    item.desc = make_desc(flow, ticket, 8'($urandom_range(8'hED, 0)));
    item.exact = 1'b0;
    if (plan_skip.exists(key)) begin
      item.skip = 1'b1;
      plan_skip.delete(key);
    end
    if (plan.exists(key)) begin
      delay = plan[key];
      item.exact = plan_exact;
      plan.delete(key);
    end else if (dead_flows.exists(flow) || (dead_engine >= 0 && flow % engines == dead_engine)) begin
      delay = LOST;
    end else if ($urandom_range(99, 0) < lost_percent) begin
      delay = LOST;
    end else if (timeout_cycles != 0 && $urandom_range(99, 0) < late_percent) begin
      delay = int'(latest) + $urandom_range(late_extra, 1);
      late_count++;
    end else begin
      delay = $urandom_range(delay_max, delay_min);
    end
    if (delay == LOST) begin
      lost_count++;
      return;
    end
    item.due = issued + delay;
    engine_queue.push_back(item);
  endfunction

  task automatic response_checker();
    forever begin
      @(posedge clk);
      if (response_queue.size() > 0 && response_queue[0].deferred && rsp_valid && rst_n) begin
        response_t expected = response_queue.pop_front();
        stm_mode_e mode;
        longint issued = cycle - TICKET_LATENCY;
        deferred_count--;
        responses_done++;
        if (cycle > expected.due) waited_responses++;
        if (cycle < expected.due) fail($sformatf("early ticket response for flow %0d", expected.flow));

        // The ticket left I1 two cycles ago, and ready stayed low from its own response time
        if (tmodel.surely_holds(expected.flow, issued + 1)) begin
          ref_hold_range range = tmodel.holding(expected.flow);
          fail($sformatf("flow %0d reissued ticket %0d %0d cycles after the last timeout of its range",
                         expected.flow, model.get(expected.flow).next_ticket,
                         issued - range.last_join));
        end
        if (cycle - 2 >= expected.due && ready_high_at.exists(expected.due - 1) &&
            ready_high_at.exists(cycle - 2) &&
            ready_high_at[cycle - 2] != ready_high_at[expected.due - 1]) begin
          fail($sformatf("ticket ready high while a request of flow %0d waited", expected.flow));
        end
        expected.ticket = tmodel.issue(expected.flow, issued, mode);
        if (trace) $display("%0d: ticket flow %0d ticket %0d", cycle, expected.flow, expected.ticket);
        transfer_cycle[key_of(expected.flow, expected.ticket)] = issued;
        if (mode == MODE_ORDERED) open_flows[expected.flow] = 1'b1;
        if (int'(rsp_flow) != expected.flow || rsp_ticket != expected.ticket) begin
          fail($sformatf("ticket response flow %0d ticket %0d, expected flow %0d ticket %0d",
                         rsp_flow, rsp_ticket, expected.flow, expected.ticket));
        end else if (engine_on) begin
          engine_take(expected.flow, expected.ticket, issued);
        end
      end else if (response_queue.size() > 0 && response_queue[0].deferred) begin
        // Still waiting
      end else if (response_queue.size() > 0 && response_queue[0].due == cycle) begin
        response_t expected = response_queue.pop_front();
        responses_done++;
        if (!rsp_valid) begin
          fail($sformatf("no ticket response for flow %0d ticket %0d", expected.flow,
                         expected.ticket));
        end else if (int'(rsp_flow) != expected.flow || rsp_ticket != expected.ticket) begin
          fail($sformatf("ticket response flow %0d ticket %0d, expected flow %0d ticket %0d",
                         rsp_flow, rsp_ticket, expected.flow, expected.ticket));
        end else if (engine_on) begin
          engine_take(expected.flow, expected.ticket, expected.due - TICKET_LATENCY);
        end
      end else if (rsp_valid && rst_n) begin
        fail($sformatf("unexpected ticket response flow %0d ticket %0d", rsp_flow, rsp_ticket));
      end
    end
  endtask

  // Index of the earliest due completion, or -1
  function automatic int next_completion(input longint by_cycle);
    int best = -1;
    foreach (engine_queue[index]) begin
      if (engine_queue[index].due <= by_cycle &&
          (best < 0 || engine_queue[index].due < engine_queue[best].due)) begin
        best = index;
      end
    end
    return best;
  endfunction

  // Build a stray late completion of a released ticket
  function automatic bit make_stray(output completion_t item);
    int flow = $urandom_range(flows - 1, 0);
    ref_flow state = model.get(flow);
    int room = TICKET_HALF - ticket_distance(state.serving, state.next_ticket);
    int behind;
    if (state.mode != MODE_ORDERED || state.old_mode != MODE_ORDERED || room < 2) return 1'b0;
    behind = $urandom_range((room > 300) ? 300 : room - 1, 1);
    if (behind > int'(model.cnt.tickets)) return 1'b0;
    item.flow = flow;
    item.ticket = ticket_add(state.serving, -behind);
    item.skip = $urandom_range(3, 0) == 0;
    item.desc = make_desc(flow, item.ticket, STRAY_TAG);
    item.exact = 1'b0;
    item.due = cycle;
    return 1'b1;
  endfunction

  task automatic completion_driver();
    forever begin
      @(posedge clk);
      if (cpl_valid && cpl_ready && rst_n) begin
        completion_t item = sent_queue.pop_front();
        int key = key_of(item.flow, item.ticket);
        ref_flow state = model.get(item.flow);
        bit open_ticket = state.mode_of(item.ticket) == MODE_ORDERED &&
            ticket_distance(state.serving, item.ticket) <
            ticket_distance(state.serving, model.ordered_limit(state)) &&
            !state.is_completed(item.ticket);
        if (item.exact && cycle != item.due) begin
          fail($sformatf("completion of flow %0d ticket %0d went at cycle %0d, planned %0d",
                         item.flow, item.ticket, cycle, item.due));
        end
        if (open_ticket && tmodel.may_have_expired(item.flow, item.ticket, cycle + RACE_MARGIN))
        begin
          undecided_t entry;
          entry.item = item;
          entry.cycle = cycle;
          entry.late_seen = 1'b0;
          undecided[key] = entry;
        end else begin
          void'(apply_completion(item, cycle));
        end
        if (trace) $display("%0d: completion flow %0d ticket %0d skip %0d%s", cycle, item.flow,
                            item.ticket, item.skip, undecided.exists(key) ? " undecided" : "");
        completions_done++;
        last_completion[item.flow] = cycle;
        last_activity_cycle = cycle;
        cpl_valid <= 1'b0;
      end
      if (!(cpl_valid && !cpl_ready)) begin
        int index = next_completion(cycle + 1);
        completion_t item;
        bit found = 1'b0;
        if (index >= 0) begin
          item = engine_queue[index];
          engine_queue.delete(index);
          found = 1'b1;
        end else if (stray_percent > 0 && $urandom_range(99, 0) < stray_percent) begin
          found = make_stray(item);
        end
        if (found) begin
          sent_queue.push_back(item);
          cpl_valid <= 1'b1;
          cpl_flow <= FLOW_W'(item.flow);
          cpl_ticket <= item.ticket;
          cpl_skip <= item.skip;
          cpl_desc <= item.desc;
        end else begin
          cpl_valid <= 1'b0;
        end
      end
    end
  endtask

  // Expired heads overdue by more than the skip latency must see a skip every few cycles
  function automatic void check_skip_latency();
    longint earliest;
    longint latest;
    int overdue = 0;
    int worst_flow = -1;
    int worst_ticket = 0;
    longint worst_deadline = 0;
    int flows_done[$];
    int expired_heads = 0;
    timeout_window(timeout_cycles, earliest, latest);

    // The unit may hold marks back while the hold table could be short of ranges
    foreach (open_flows[flow]) begin
      int open = tmodel.open_head(flow);
      if (open >= 0 && tmodel.age(flow, TICKET_W'(open), cycle) >= earliest) expired_heads++;
    end
    if (tmodel.may_wait_for_room(cycle, expired_heads)) last_block_cycle = cycle;
    foreach (open_flows[flow]) begin
      int open;
      int key;
      longint deadline;
      if (tmodel.first_open(flow) < 0) begin
        flows_done.push_back(flow);
        continue;
      end
      open = tmodel.open_head(flow);
      if (open < 0) continue;

      // Note when the ticket became the head
      if (!head_ticket.exists(flow) || head_ticket[flow] != open) begin
        head_ticket[flow] = open;
        head_since[flow] = cycle;
      end
      key = key_of(flow, TICKET_W'(open));
      if (undecided.exists(key)) continue;
      deadline = transfer_cycle[key] + latest;
      if (head_since[flow] > deadline) deadline = head_since[flow];
      if (last_block_cycle > deadline) deadline = last_block_cycle;

      // An engine skip ahead of it leaves the unit at a time the bench cannot see
      if (last_completion.exists(flow) && last_completion[flow] + DECIDE_CYCLES > deadline) begin
        deadline = last_completion[flow] + DECIDE_CYCLES;
      end
      deadline += REPORT_SLACK;
      if (cycle > deadline) begin
        overdue++;
        if (worst_flow < 0 || deadline < worst_deadline) begin
          worst_flow = flow;
          worst_ticket = open;
          worst_deadline = deadline;
        end
        if (cycle - deadline > overdue_worst) overdue_worst = int'(cycle - deadline);
      end
    end
    foreach (flows_done[index]) begin
      open_flows.delete(flows_done[index]);
      head_ticket.delete(flows_done[index]);
    end
    if (overdue > 0 && cycle - last_timeout_cycle > overdue_gap_worst) begin
      overdue_gap_worst = int'(cycle - last_timeout_cycle);
    end
    if (overdue > 0 && cycle - last_timeout_cycle > SKIP_SPACING) begin
      if (!overdue_flagged.exists(last_timeout_cycle)) begin
        overdue_flagged[last_timeout_cycle] = 1'b1;
        fail($sformatf("%0d expired heads overdue, no timeout for %0d cycles, flow %0d ticket %0d requested at cycle %0d",
                       overdue, cycle - last_timeout_cycle, worst_flow, worst_ticket,
                       transfer_cycle[key_of(worst_flow, TICKET_W'(worst_ticket))]));
      end
    end
  endfunction

  // Timeout and late reports
  task automatic report_monitor();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (reject_evt === 1'b1) reject_pulses++;

      if (late_valid === 1'b1) begin
        int key = key_of(int'(late_flow), late_ticket);
        int found = -1;
        late_pulses++;
        late_report[key] = cycle;
        if (trace) $display("%0d: late report flow %0d ticket %0d", cycle, late_flow, late_ticket);
        foreach (late_expected[index]) begin
          if (found < 0 && late_expected[index].flow == int'(late_flow) &&
              late_expected[index].ticket == late_ticket) begin
            found = index;
          end
        end
        if (found >= 0) late_expected.delete(found);
        else if (undecided.exists(key) && !undecided[key].late_seen) undecided[key].late_seen = 1'b1;
        else fail($sformatf("unexpected late report flow %0d ticket %0d", late_flow, late_ticket));
      end

      if (timeout_valid === 1'b1) begin
        int flow = int'(timeout_flow);
        int key = key_of(flow, timeout_ticket);
        longint age = tmodel.age(flow, timeout_ticket, cycle);
        string problem;
        timeout_pulses++;
        timeout_report[key] = cycle;
        last_timeout_cycle = cycle;
        if (trace) $display("%0d: timeout report flow %0d ticket %0d", cycle, flow, timeout_ticket);
        accept_before(flow, timeout_ticket, 1'b0);
        problem = tmodel.time_out(flow, timeout_ticket, cycle);
        if (problem != "") begin
          fail($sformatf("flow %0d ticket %0d: %s", flow, timeout_ticket, problem));
        end else begin
          if (age < age_min) age_min = age;
          if (age > age_max) age_max = age;
          age_count++;
        end
        if (undecided.exists(key)) begin
          undecided_t entry = undecided[key];
          undecided.delete(key);
          if (apply_completion(entry.item, entry.cycle) != CPL_LATE) begin
            fail($sformatf("completion of timed-out flow %0d ticket %0d was not late", flow,
                           timeout_ticket));
          end

          // Its late report may have come first
          if (entry.late_seen) void'(late_expected.pop_back());
        end
      end

      if (timeout_cycles != 0) check_skip_latency();
      departures[cycle % 16] = outputs_seen + int'(model.cnt.skips) + timeout_pulses;

      // Flag an incomplete head left well past its expiry
      if (cycle % 16 == 0 && timeout_cycles != 0) begin
        longint earliest;
        longint latest;
        timeout_window(timeout_cycles, earliest, latest);
        foreach (model.flow_state[flow]) begin
          int open = tmodel.first_open(flow);
          int key = key_of(flow, TICKET_W'(open));
          if (open >= 0 && !undecided.exists(key) && !stuck_flagged.exists(key) &&
              tmodel.age(flow, TICKET_W'(open), cycle) > latest + STUCK_SLACK &&
              cycle - last_block_cycle > STUCK_SLACK) begin
            stuck_flagged[key] = 1'b1;
            fail($sformatf("flow %0d ticket %0d not timed out %0d cycles after the request", flow,
                           open, tmodel.age(flow, TICKET_W'(open), cycle)));
          end
        end
      end

      // Settle races that got no report, and late reports that never came
      begin
        int keys[$];
        foreach (undecided[key]) begin
          if (cycle - undecided[key].cycle > DECIDE_CYCLES && !undecided[key].late_seen) begin
            keys.push_back(key);
          end else if (cycle - undecided[key].cycle > 4 * DECIDE_CYCLES + 2000) begin
            fail($sformatf("flow %0d ticket %0d reported late with no timeout",
                           undecided[key].item.flow, undecided[key].item.ticket));
            undecided.delete(key);
          end
        end
        foreach (keys[index]) accept_undecided(keys[index]);
      end
      while (late_expected.size() > 0 && cycle - late_expected[0].cycle > DECIDE_CYCLES) begin
        fail($sformatf("no late report for flow %0d ticket %0d", late_expected[0].flow,
                       late_expected[0].ticket));
        void'(late_expected.pop_front());
      end
    end
  endtask

  task automatic enqueue_sink();
    forever begin
      @(posedge clk);
      if (enq_valid && enq_ready && rst_n) begin
        int flow = int'(enq_desc.ptr[31:FLOW_SHIFT]);
        logic [TICKET_W-1:0] ticket = enq_desc.ptr[FLOW_SHIFT-1:TICKET_SHIFT];
        int key = key_of(flow, ticket);
        outputs_seen++;
        last_activity_cycle = cycle;
        release_cycle[key] = cycle;
        if (trace) $display("%0d: output flow %0d ticket %0d", cycle, flow, ticket);
        if (enq_desc.ptr[7:0] == STRAY_TAG) begin
          fail($sformatf("descriptor of a late completion released for flow %0d ticket %0d", flow,
                         ticket));
        end
        if (flow >= flows) begin
          fail($sformatf("released descriptor names flow %0d", flow));
        end else if (unordered_expected.exists(key)) begin
          if (unordered_expected[key][0] != enq_desc) begin
            fail($sformatf("unordered flow %0d ticket %0d: descriptor %h, expected %h", flow,
                           ticket, enq_desc, unordered_expected[key][0]));
          end
          void'(unordered_expected[key].pop_front());
          if (unordered_expected[key].size() == 0) unordered_expected.delete(key);
        end else begin
          logic [TICKET_W-1:0] expected_ticket;
          stm_desc_t expected_desc;
          accept_before(flow, ticket, 1'b1);
          if (!tmodel.release_next(flow, expected_ticket, expected_desc)) begin
            fail($sformatf("flow %0d released ticket %0d with nothing releasable", flow, ticket));
          end else if (expected_ticket != ticket || expected_desc != enq_desc) begin
            fail($sformatf("flow %0d released ticket %0d (%h), expected ticket %0d (%h)", flow,
                           ticket, enq_desc, expected_ticket, expected_desc));
          end
        end
      end
      enq_ready <= ($urandom_range(99, 0) < enq_ready_percent);
    end
  endtask

  // Send one config request and wait for its acknowledge
  task automatic cfg_access(input bit write, input logic [7:0] table_id, input int index,
                            input logic [63:0] data, output bit error,
                            output logic [63:0] read_data);
    stm_cfg_req_t request;
    cfg_in_flight = 1'b1;
    request.valid = 1'b1;
    request.write = write;
    request.table_id = table_id;
    request.index = 16'(index);
    request.data = data;
    @(posedge clk);
    cfg_req <= request;
    @(posedge clk);
    cfg_req <= '0;
    for (int wait_cycles = 0; wait_cycles <= CFG_ACK_TIMEOUT; wait_cycles++) begin
      if (cfg_rsp.ack) begin
        error = cfg_rsp.error;
        read_data = cfg_rsp.data;
        cfg_in_flight = 1'b0;
        return;
      end
      @(posedge clk);
    end
    cfg_in_flight = 1'b0;
    fail($sformatf("no config acknowledge for table %0d index %0d", table_id, index));
    error = 1'b1;
    read_data = '0;
  endtask

  task automatic write_mode(input int flow, input stm_mode_e mode);
    bit error;
    bit doubt;
    logic [63:0] read_data;
    bit accepted = tmodel.mode_write_allowed(flow, mode, cycle, doubt);
    cfg_access(1'b1, TBL_FLOW, flow, 64'(mode), error, read_data);
    $display("cycle %0d: flow %0d mode write %s %s%s", cycle, flow, mode.name(),
             error ? "refused" : "accepted", doubt ? " (a range may be ending)" : "");

    // Near a range's end the unit decides, and the model follows it
    if (doubt) begin
      model.get(flow).remembered = error;
      accepted = !error;
    end else if (error == accepted) begin
      fail($sformatf("flow %0d mode write %s: error %0d, expected %0d", flow, mode.name(), error,
                     !accepted));
    end
    if (accepted) void'(model.write_mode(flow, mode));
  endtask

  // Compare a FLOW entry at a drained point
  task automatic check_flow_entry(input int flow);
    bit error;
    bit doubt;
    logic [63:0] seen;
    logic [63:0] expected = tmodel.flow_word(flow, cycle, doubt);
    logic [63:0] mask = 64'h0FFF_0FFF_0FFF_0003;
    if (doubt) mask[1] = 1'b0;
    cfg_access(1'b0, TBL_FLOW, flow, '0, error, seen);
    if (error) fail($sformatf("FLOW read of flow %0d gave an error", flow));
    else if ((seen & mask) != (expected & mask)) begin
      fail($sformatf("FLOW entry %0d: %h, expected %h", flow, seen, expected));
    end
  endtask

  // Read one register of the register block
  task automatic reg_read(input logic [15:0] address, output logic [31:0] data);
    @(posedge clk);
    axil_arvalid <= 1'b1;
    axil_araddr <= address;
    do @(posedge clk); while (!axil_arready);
    axil_arvalid <= 1'b0;
    while (!axil_rvalid) @(posedge clk);
    data = axil_rdata;
    if (axil_rresp != 2'b00) fail($sformatf("read of %h got response %0d", address, axil_rresp));
  endtask

  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    @(posedge clk);
    axil_awvalid <= 1'b1;
    axil_awaddr <= address;
    axil_wvalid <= 1'b1;
    axil_wdata <= data;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (axil_awready) begin
        address_done = 1'b1;
        axil_awvalid <= 1'b0;
      end
      if (axil_wready) begin
        data_done = 1'b1;
        axil_wvalid <= 1'b0;
      end
    end
    while (!axil_bvalid) @(posedge clk);
    if (axil_bresp != 2'b00) fail($sformatf("write of %h got response %0d", address, axil_bresp));
  endtask

  // Compare a register with its expected value
  task automatic check_register(input string name, input logic [15:0] address,
                                input logic [31:0] expected);
    logic [31:0] seen;
    reg_read(address, seen);
    if (seen !== expected) fail($sformatf("%s reads %h, expected %h", name, seen, expected));
  endtask

  // Drain one log through its register and compare every entry
  task automatic check_log(input string name, input logic [15:0] address, ref_event_log log);
    int entries = log.entries.size();
    for (int index = 0; index <= entries; index++) begin
      check_register($sformatf("%s entry %0d", name, index), address, log.read());
    end
    $display("cycle %0d: %s drained, %0d entries", cycle, name, entries);
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers

  task automatic request(input int flow, input int count = 1, input int delay = 0);
    for (int index = 0; index < count; index++) begin
      request_t item;
      item.flow = flow;
      item.delay = (index == 0) ? delay : 0;
      request_queue.push_back(item);
    end
  endtask

  task automatic wait_requests(input int limit = 20000);
    longint start = cycle;
    while (request_queue.size() > 0 || response_queue.size() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("ticket requests stalled");
        request_queue.delete();
        return;
      end
    end
  endtask

  // Plan the completion of the flow's next tickets, a delay after each transfer
  function automatic void plan_next(input int flow, input int offset, input int delay);
    plan[key_of(flow, ticket_add(model.get(flow).next_ticket, offset))] = delay;
  endfunction

  task automatic complete_now(input int flow, input logic [TICKET_W-1:0] ticket,
                              input bit skip = 1'b0, input bit stray = 1'b0);
    completion_t item;
    item.flow = flow;
    item.ticket = ticket;
    item.skip = skip;
    item.desc = make_desc(flow, ticket, stray ? STRAY_TAG : 8'($urandom_range(8'hED, 0)));
    item.due = cycle;
    item.exact = 1'b0;
    engine_queue.push_back(item);
  endtask

  function automatic bit settled();
    return request_queue.size() == 0 && response_queue.size() == 0 && engine_queue.size() == 0 &&
        sent_queue.size() == 0 && !cpl_valid && !tkt_valid && undecided.size() == 0 &&
        late_expected.size() == 0;
  endfunction

  // Wait until every ordered ticket is released or timed out and nothing moved for a while
  task automatic wait_drained(input int idle_cycles = 40, input int limit = 100000);
    longint start = cycle;
    forever begin
      @(posedge clk);
      void'(tmodel.settle());
      tmodel.forget(cycle);
      if (settled() && model.total_outstanding() == 0 && unordered_expected.size() == 0 &&
          cycle - last_activity_cycle > idle_cycles && cycle - start > idle_cycles) begin
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf("traffic did not drain, %0d ordered tickets outstanding",
                       model.total_outstanding()));
        return;
      end
    end
  endtask

  // Close the ports, restart the unit once it is quiet and wait for its sweep. The
  // now-serving tickets follow the next tickets, and the remembered tickets stay. Ordered
  // tickets left open are dropped and held as the interface specification asks.
  task automatic soft_reset(input bit open_allowed = 1'b0);
    longint start = cycle;
    int quiet_cycles = 0;
    if (model.total_outstanding() != 0 && !open_allowed) begin
      fail("soft reset with ordered tickets outstanding");
    end
    drain <= 1'b1;
    while (quiet_cycles < 2) begin
      @(posedge clk);
      quiet_cycles = (quiet === 1'b1 && !tkt_valid && !cpl_valid) ? quiet_cycles + 1 : 0;
      if (cycle - start > 1000) begin
        fail("unit not quiet for the soft reset");
        break;
      end
    end
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    drain <= 1'b0;
    @(posedge clk);
    restart_cycle = cycle;
    tmodel.restart(cycle);
    foreach (model.flow_state[flow]) begin
      ref_flow state = model.flow_state[flow];
      model.ordered_outstanding -= state.outstanding();
      state.held.delete();
      state.held_skip.delete();
      state.held_desc.delete();
      state.serving = state.next_ticket;
    end
    $display("cycle %0d: soft reset after a drain of %0d cycles", cycle, cycle - start - 2);
    wait_init();
  endtask

  // Wait for a number of cycles
  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Compare counters and report counts at a drained point
  task automatic check_counts();
    stm_order_cnt_t expected = model.cnt;
    expected.timeouts = tmodel.timeouts;
    if (!tmodel.exact) begin
      $display("cycle %0d: hold table model not exact (%s)", cycle, tmodel.inexact_reason);
    end
    if (cnt != expected) begin
      fail($sformatf(
           "counters tkt %0d cpl %0d dup %0d late %0d oow %0d skip %0d rel %0d unord %0d tmo %0d, expected %0d %0d %0d %0d %0d %0d %0d %0d %0d",
           cnt.tickets, cnt.completions, cnt.duplicates, cnt.late, cnt.out_of_window, cnt.skips,
           cnt.released, cnt.unordered, cnt.timeouts, expected.tickets,
           expected.completions, expected.duplicates, expected.late, expected.out_of_window,
           expected.skips, expected.released, expected.unordered, expected.timeouts));
    end
    if (reject_pulses != model.rejects) begin
      fail($sformatf("%0d reject events, expected %0d", reject_pulses, model.rejects));
    end
    if (timeout_pulses != int'(tmodel.timeouts)) begin
      fail($sformatf("%0d timeout reports, expected %0d", timeout_pulses, tmodel.timeouts));
    end
    if (late_pulses != int'(tmodel.late_reports)) begin
      fail($sformatf("%0d late reports, expected %0d", late_pulses, tmodel.late_reports));
    end
    if (tkt_ready !== (rob_entries - model.total_outstanding() >= 4) && !tkt_valid) begin
      fail($sformatf("ticket ready %0d with %0d of %0d entries outstanding", tkt_ready,
                     model.total_outstanding(), rob_entries));
    end
    $display("cycle %0d: drained, %0d tickets, %0d completions, %0d released, %0d timeouts, %0d late, %0d responses after a wait",
             cycle, cnt.tickets, completions_done, outputs_seen, tmodel.timeouts,
             tmodel.late_reports, waited_responses);
    $display("MEASURE skips: expired heads at most %0d cycles past their deadline, longest wait for a skip while one was overdue %0d cycles",
             overdue_worst, overdue_gap_worst);
  endtask

  task automatic set_timeout(input logic [31:0] value);
    longint earliest;
    longint latest;
    @(posedge clk);
    timeout_cycles <= value;
    tmodel.timeout = value;
    @(posedge clk);
    timeout_window(value, earliest, latest);
    $display("cycle %0d: TIMEOUT %0d, expiry %0d to %0d cycles after the request", cycle, value,
             earliest, latest);
  endtask

  task automatic set_lifetime(input logic [31:0] value);
    @(posedge clk);
    lifetime_cycles <= value;
    tmodel.engine_lifetime = value;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // Engines that lose completions, deliver some late, and one that dies
  task automatic test_engines(input int tickets);
    set_timeout(32'd32);

    // Keep the lifetime short, because timeouts wait while the 16 ranges are taken
    set_lifetime(32'd1024);
    lost_percent = 3;
    late_percent = 4;
    skip_percent = 8;
    delay_max = 12;
    late_extra = 60;
    enq_ready_percent = 75;
    request_gap_percent = 10;
    for (int index = 0; index < tickets; index++) begin
      if (index == tickets / 3) begin
        dead_engine = 2;
        $display("cycle %0d: engine 2 dies, flows 2, 6, 10 and 14 lose every completion", cycle);
      end
      request($urandom_range(flows - 1, 0));
      if (index % 500 == 499) begin
        wait_requests();
        $display("cycle %0d: %0d tickets, %0d out, %0d timeouts, %0d late", cycle, index + 1,
                 outputs_seen, tmodel.timeouts, tmodel.late_reports);
      end
    end
    wait_requests();
    wait_drained();
    check_counts();
    for (int flow = 0; flow < flows; flow++) check_flow_entry(flow);
    $display("%0d lost, %0d delivered late, %0d timeouts, %0d late reports", lost_count,
             late_count, tmodel.timeouts, tmodel.late_reports);
    if (tmodel.timeouts == 0 || tmodel.late_reports == 0) fail("no timeout or no late completion");
  endtask

  // Corner case (a): engine skip and timeout skip at ticket 4,095
  task automatic test_wrap_skip();
    int skip_flow = 6;
    int timeout_flow_id = 7;
    set_timeout(32'd16);
    delay_max = 3;
    enq_ready_percent = 85;
    for (int round = 0; round < TICKET_SPACE + 8; round++) begin
      if (round == 4000) begin
        wait_requests();
        plan[key_of(timeout_flow_id, 12'd4095)] = LOST;
        plan[key_of(timeout_flow_id, 12'd0)] = LOST;
        plan[key_of(skip_flow, 12'd4095)] = 5;
        plan_skip[key_of(skip_flow, 12'd4095)] = 1'b1;
      end
      request(skip_flow);
      request(timeout_flow_id);
      if (round % 8 == 7) wait_requests();
      if (round % 1024 == 1023) $display("cycle %0d: %0d tickets per flow", cycle, round + 1);
    end

    // Engine skip at 4,095, completed out of order around the wrap
    wait_requests();
    wait_drained();
    $display("cycle %0d: flow %0d wrapped, %0d timeouts", cycle, timeout_flow_id,
             tmodel.timeouts);
    if (!timeout_report.exists(key_of(timeout_flow_id, 12'd4095)) ||
        !timeout_report.exists(key_of(timeout_flow_id, 12'd0))) begin
      fail("tickets 4095 and 0 were not both timed out");
    end else begin
      cover_point("ticket_wrap_skip");
    end

    // Late completions of the two timed-out tickets
    complete_now(timeout_flow_id, 12'd4095);
    complete_now(timeout_flow_id, 12'd0, 1'b1);
    wait_drained();
    check_counts();
    check_flow_entry(skip_flow);
    check_flow_entry(timeout_flow_id);
  endtask

  // One test point of the race sweep; returns 1 when the completion won
  task automatic race_point(input int flow, input bit behind, input int delay, output bit won);
    logic [TICKET_W-1:0] ticket;
    int key;
    if (behind) begin
      plan_next(flow, 0, LOST);
      plan_next(flow, 1, delay);
      ticket = ticket_add(model.get(flow).next_ticket, 1);
      request(flow, 2);
    end else begin
      plan_next(flow, 0, delay);
      ticket = model.get(flow).next_ticket;
      request(flow);
    end
    key = key_of(flow, ticket);
    wait_requests();
    wait_drained(20);
    won = release_cycle.exists(key) || (!timeout_report.exists(key) && !late_report.exists(key));
    if (release_cycle.exists(key) == timeout_report.exists(key)) begin
      fail($sformatf("flow %0d ticket %0d completed %0d cycles after the request: released %0d, timed out %0d",
                     flow, ticket, delay, release_cycle.exists(key),
                     timeout_report.exists(key)));
    end
    if (timeout_report.exists(key) != late_report.exists(key)) begin
      fail($sformatf("flow %0d ticket %0d: timeout reported %0d, late reported %0d", flow, ticket,
                     timeout_report.exists(key), late_report.exists(key)));
    end

    // Clear the lost ticket ahead of it
    if (behind) begin
      complete_now(flow, ticket_add(ticket, -1));
      wait_drained(10);
    end
  endtask

  // A completion meeting its own timeout, a cycle before and a cycle after
  task automatic test_race();
    longint earliest;
    longint latest;
    enq_ready_percent = 70;
    plan_exact = 1'b1;
    set_timeout(32'd16);
    timeout_window(timeout_cycles, earliest, latest);
    for (int behind = 0; behind < 2; behind++) begin
      int last_won = -1;
      int first_lost = -1;
      for (int delay = 6; delay <= 28; delay++) begin
        bit won;
        race_point(behind ? 9 : 8, behind, delay, won);
        $display("cycle %0d: %s completion %0d cycles after the request %s", cycle,
                 behind ? "second" : "lone", delay, won ? "released" : "late");
        if (won) begin
          last_won = delay;
          if (first_lost >= 0) fail($sformatf("completion at %0d won after one at %0d lost", delay,
                                              first_lost));
        end else if (first_lost < 0) begin
          first_lost = delay;
        end
      end
      $display("MEASURE race %s ticket: last completion released %0d cycles after the request, first late %0d (TIMEOUT %0d, first late allowed %0d to %0d)",
               behind ? "second" : "lone", last_won, first_lost, timeout_cycles, earliest,
               latest + SKIP_CYCLES + 1);
      if (first_lost < earliest || first_lost > latest + SKIP_CYCLES + 1 ||
          first_lost != last_won + 1) begin
        fail($sformatf("race boundary %0d/%0d outside the expiry window %0d to %0d", last_won,
                       first_lost, earliest, latest + SKIP_CYCLES + 1));
      end
    end
    check_counts();
  endtask

  // One live flow and forty dead ones, back to back. No request waits and the ROB stays
  // far from full, so the ticket port never closes.
  task automatic test_dead_flows(input int count, input bit same_bank);
    int live_flow = $urandom_range(flows - 1, 0);
    int dead_list[$];
    int taken = 0;
    longint first_transfer;
    longint last_transfer;
    real rate;
    set_timeout(32'd64);
    set_lifetime(32'($urandom_range(3000, 300)));
    delay_min = TICKET_LATENCY + 4;
    delay_max = TICKET_LATENCY + 4;
    skip_percent = 50;
    enq_ready_percent = 100;

    // Pick the dead flows. With same_bank they differ from the live flow by the same value
    // in two of the three nibbles of the flow id, so all share its bank where a RAM of
    // 4,096 words is split into 16 banks by the XOR of the nibbles.
    while (dead_list.size() < 40) begin
      int flow = $urandom_range(flows - 1, 0);
      if (same_bank) begin
        int step = $urandom_range(15, 1);
        int pair = $urandom_range(2, 0);
        flow = live_flow ^ ((pair == 0) ? (step * 'h011) : (pair == 1) ? (step * 'h101) : (step * 'h110));
      end
      if (flow != live_flow && !dead_flows.exists(flow)) begin
        dead_flows[flow] = 1'b1;
        dead_list.push_back(flow);
      end
    end
    $display("cycle %0d: live flow %0d, 40 dead flows%s, ENGINE_LIFETIME %0d", cycle, live_flow,
             same_bank ? " in its bank" : "", lifetime_cycles);

    // Queue the requests, one in eight for a dead flow
    for (int index = 0; index < count; index++) begin
      if ($urandom_range(7, 0) == 0) request(dead_list[$urandom_range(39, 0)]);
      else request(live_flow);
    end
    tkt_ready_drops = 0;
    tkt_ready_watch = 1'b1;
    first_transfer = cycle;
    while (request_queue.size() > 0 && cycle - first_transfer < 4 * count) begin
      @(posedge clk);
      if (tkt_valid && tkt_ready) begin
        if (taken == 0) first_transfer = cycle;
        last_transfer = cycle;
        taken++;
      end
    end
    tkt_ready_watch = 1'b0;
    wait_requests();
    rate = real'(taken) / real'(last_transfer - first_transfer + 1);
    $display("MEASURE dead flows: %0d requests in %0d cycles (%.4f per cycle), ticket ready low in %0d request cycles",
             taken, last_transfer - first_transfer + 1, rate, tkt_ready_drops);
    if (tkt_ready_drops != 0) fail($sformatf("ticket ready fell in %0d request cycles", tkt_ready_drops));
    if (rate < 0.998) fail($sformatf("%.4f requests per cycle", rate));
    wait_drained(40, 20000);
    check_counts();
    dead_flows.delete();
  endtask

  // Requests for 8 to 32 flows of one bank in turn, each ticket completed four cycles
  // after its response. No request waits, no FLOW command runs and the ROB holds a few
  // entries, so neither port may close.
  task automatic test_bank_flows(input int count);
    int bank = $urandom_range(15, 0);
    int wanted = $urandom_range(32, 8);
    int bank_list[$];
    bit chosen[int];
    int taken = 0;
    int cpl_drops = 0;
    int waited_before = waited_responses;
    longint first_transfer;
    longint last_transfer;
    real rate;
    set_timeout(32'd0);
    delay_min = TICKET_LATENCY + 4;
    delay_max = TICKET_LATENCY + 4;
    skip_percent = 0;
    enq_ready_percent = 100;

    // Pick flows whose three nibbles XOR to the bank, which a RAM of 4,096 words in 16
    // banks puts into one bank. The small unit takes any of its flows.
    if (wanted > flows) wanted = flows;
    while (bank_list.size() < wanted) begin
      int flow = $urandom_range(flows - 1, 0);
      if (flows >= 4096) begin
        flow = flow & 'hFF0;
        flow |= bank ^ ((flow >> 4) & 'hF) ^ ((flow >> 8) & 'hF);
      end
      if (!chosen.exists(flow)) begin
        chosen[flow] = 1'b1;
        bank_list.push_back(flow);
      end
    end
    $display("cycle %0d: %0d flows of bank %0d, first %0d", cycle, wanted, bank, bank_list[0]);

    // Offer one request per cycle, the flows in turn
    for (int index = 0; index < count; index++) request(bank_list[index % wanted]);
    tkt_ready_drops = 0;
    tkt_ready_watch = 1'b1;
    first_transfer = cycle;
    while (request_queue.size() > 0 && cycle - first_transfer < 4 * count) begin
      @(posedge clk);
      if (cpl_valid && !cpl_ready) cpl_drops++;
      if (tkt_valid && tkt_ready) begin
        if (taken == 0) first_transfer = cycle;
        last_transfer = cycle;
        taken++;
      end
    end
    tkt_ready_watch = 1'b0;
    wait_requests();
    rate = real'(taken) / real'(last_transfer - first_transfer + 1);
    $display("MEASURE bank flows: %0d requests in %0d cycles (%.4f per cycle), ticket ready low in %0d request cycles, completion ready low in %0d completion cycles",
             taken, last_transfer - first_transfer + 1, rate, tkt_ready_drops, cpl_drops);
    if (tkt_ready_drops != 0) fail($sformatf("ticket ready fell in %0d request cycles", tkt_ready_drops));
    if (cpl_drops != 0) fail($sformatf("completion ready fell in %0d completion cycles", cpl_drops));
    if (waited_responses != waited_before) fail("a request of the bank's flows waited");
    if (rate < 0.998) fail($sformatf("%.4f requests per cycle", rate));
    wait_drained(40, 20000);
    check_counts();
  endtask

  // FLOW table reads of an idle flow while another flow is requested in every cycle. The
  // read takes the I0 slot while the request port still offers the busy flow, whose record
  // sits in the issue write queue, and must still return the idle flow's own entry.
  task automatic test_flow_reads(input int reads);
    int busy_flow = $urandom_range(flows - 1, 0);
    int idle_flow = (busy_flow + $urandom_range(flows - 1, 1)) % flows;
    longint start;
    set_timeout(32'd0);
    delay_min = TICKET_LATENCY + 4;
    delay_max = TICKET_LATENCY + 4;
    skip_percent = 0;
    enq_ready_percent = 100;
    request(idle_flow, 3);
    request(busy_flow, 40);
    wait_requests();
    wait_drained(40, 20000);
    $display("cycle %0d: %0d FLOW reads of flow %0d while flow %0d is requested in every cycle",
             cycle, reads, idle_flow, busy_flow);
    request(busy_flow, 40 * reads);
    start = cycle;
    while (request_queue.size() > 40 * reads - 8 && cycle - start < 1000) @(posedge clk);
    for (int index = 0; index < reads && request_queue.size() > 0; index++) begin
      check_flow_entry(idle_flow);
      repeat ($urandom_range(12, 1)) @(posedge clk);
    end
    wait_requests();
    wait_drained(40, 20000);
    check_counts();
    check_flow_entry(idle_flow);
    check_flow_entry(busy_flow);
  endtask

  // A dead engine's flow at full rate next to live flows
  task automatic test_dead_flow(input int count);
    int dead_flow = 100;
    int dead_issued = 0;
    int worst_outstanding = 0;
    longint first_timeout = 0;
    longint last_timeout = 0;
    longint mixed_start = 0;
    longint alone_worst = 0;
    longint mixed_worst = 0;
    longint earliest;
    longint latest;
    set_timeout(32'd256);
    timeout_window(timeout_cycles, earliest, latest);
    engines = 128;
    dead_engine = dead_flow;
    delay_max = 40;
    enq_ready_percent = 85;
    reset_age_stats();
    tkt_ready_watch = 1'b1;

    // Dead flow alone at one request per cycle, then beside live flows
    for (int index = 0; index < count; index++) begin
      if (index >= count / 2 && index % 4 == 3) request($urandom_range(7, 0));
      else request(dead_flow);
    end
    fork
      wait_requests(count * 4);
      while (request_queue.size() > 0) begin
        int outstanding;
        @(posedge clk);
        outstanding = ticket_distance(model.get(dead_flow).serving,
                                      model.get(dead_flow).next_ticket);
        void'(tmodel.settle());
        if (outstanding > worst_outstanding) worst_outstanding = outstanding;
      end
    join
    tkt_ready_watch = 1'b0;
    wait_drained(40, 20000);

    // Split the ages at the first live request
    foreach (transfer_cycle[key]) begin
      if (key / TICKET_SPACE != dead_flow && (mixed_start == 0 || transfer_cycle[key] < mixed_start))
      begin
        mixed_start = transfer_cycle[key];
      end
    end
    foreach (timeout_report[key]) begin
      if (key / TICKET_SPACE == dead_flow) begin
        longint age = timeout_report[key] - transfer_cycle[key];
        if (first_timeout == 0 || timeout_report[key] < first_timeout) begin
          first_timeout = timeout_report[key];
        end
        if (timeout_report[key] > last_timeout) last_timeout = timeout_report[key];
        if (transfer_cycle[key] + latest + REPORT_SLACK < mixed_start) begin
          if (age > alone_worst) alone_worst = age;
        end else if (age > mixed_worst) begin
          mixed_worst = age;
        end
      end
    end
    dead_issued = model.get(dead_flow).next_ticket;
    $display("MEASURE dead flow: %0d tickets timed out in %0d cycles, at most %0d outstanding",
             tmodel.timeouts, last_timeout - first_timeout + 1, worst_outstanding);
    $display("MEASURE dead flow: oldest skip %0d cycles after the request alone, %0d beside live flows (expiry %0d to %0d)",
             alone_worst, mixed_worst, earliest, latest);
    $display("MEASURE dead flow: ticket ready low in %0d request cycles", tkt_ready_drops);
    if (tkt_ready_drops != 0) fail($sformatf("ticket ready fell %0d times", tkt_ready_drops));
    if (int'(tmodel.timeouts) != dead_issued) begin
      fail($sformatf("%0d timeouts for %0d dead tickets", tmodel.timeouts, dead_issued));
    end
    if (alone_worst > latest + REPORT_SLACK) begin
      fail($sformatf("lone dead flow skipped a ticket %0d cycles after the request", alone_worst));
    end
    if (worst_outstanding > rob_entries - 4) begin
      fail($sformatf("dead flow held %0d entries", worst_outstanding));
    end
    check_counts();
    check_flow_entry(dead_flow);
  endtask

  // Reorder buffer filled by a lost flow, then freed by the timeouts
  task automatic test_rob_full();
    int stuck_flow = 5;
    int first_batch = rob_entries - 3;
    int total = rob_entries + 6;
    longint earliest;
    longint latest;
    set_timeout(32'd256);
    timeout_window(timeout_cycles, earliest, latest);
    reset_age_stats();
    for (int index = 0; index < first_batch; index++) plan_next(stuck_flow, index, LOST);
    request(stuck_flow, total);
    request(3, 2);
    idle(200);
    $display("cycle %0d: %0d tickets issued, ticket ready %0d, completion ready %0d", cycle,
             requests_done, tkt_ready, cpl_ready);
    if (requests_done != first_batch) begin
      fail($sformatf("%0d tickets issued into an empty reorder buffer of %0d, expected %0d",
                     requests_done, rob_entries, first_batch));
    end
    if (tkt_ready !== 1'b0) fail("ticket ready high with the reorder buffer full");
    if (cpl_ready !== 1'b1) fail("completion ready low with the reorder buffer full");
    wait_requests();
    $display("MEASURE rob full: freed by timeouts, last request issued at cycle %0d, ages %0d to %0d (window %0d to %0d)",
             cycle, age_min, age_max, earliest, latest);
    if (age_count != first_batch) begin
      fail($sformatf("%0d timeouts freed the buffer, expected %0d", age_count, first_batch));
    end
    if (age_max > latest + REPORT_SLACK + first_batch) begin
      fail($sformatf("stuck ticket skipped %0d cycles after the request, latest %0d", age_max, latest));
    end
    wait_drained();
    for (int index = 0; index < first_batch; index++) complete_now(stuck_flow, TICKET_W'(index));
    wait_drained();
    check_counts();
    check_flow_entry(stuck_flow);
  endtask

  // Timeout ages of lone lost tickets against TIMEOUT and 17/16 of TIMEOUT
  task automatic test_measure();
    int values[] = '{16, 1, 48, 100, 256, 1000, 4000};
    int batch = 8;
    foreach (values[index]) begin
      longint earliest;
      longint latest;
      int base;
      set_timeout(values[index]);
      timeout_window(timeout_cycles, earliest, latest);
      reset_age_stats();
      for (int flow = 0; flow < batch; flow++) begin
        plan_next(flow, 0, LOST);
        request(flow, 1, $urandom_range(int'(timeout_tick(timeout_cycles)) + 2, 1));
      end
      wait_requests();
      idle(int'(latest) + 20);
      wait_drained();
      $display("MEASURE TIMEOUT %0d: skipped %0d to %0d cycles after the request, %.3f to %.3f of TIMEOUT (expected %0d to %0d)",
               timeout_cycles, age_min, age_max, real'(age_min) / real'(timeout_cycles),
               real'(age_max) / real'(timeout_cycles), earliest, latest);
      if (age_count != batch) fail($sformatf("%0d of %0d lost tickets timed out", age_count, batch));
      if (age_max > latest + REPORT_SLACK + SKIP_SPACING * (batch - 1)) begin
        fail($sformatf("TIMEOUT %0d: skipped %0d cycles after the request, latest %0d", timeout_cycles,
                       age_max, latest));
      end

      // Send the late completions
      for (int flow = 0; flow < batch; flow++) begin
        complete_now(flow, ticket_add(model.get(flow).next_ticket, -1));
      end
      wait_drained();
    end

    // TIMEOUT 0 holds a lost ticket for good
    set_timeout(32'd0);
    plan_next(11, 0, LOST);
    request(11, 3);
    wait_requests();
    idle(5000);
    if (timeout_pulses != int'(tmodel.timeouts)) fail("timeout reported with TIMEOUT at 0");
    if (release_cycle.exists(key_of(11, ticket_add(model.get(11).next_ticket, -2)))) begin
      fail("flow 11 moved with its first ticket lost and TIMEOUT at 0");
    end
    complete_now(11, ticket_add(model.get(11).next_ticket, -3));
    wait_drained();
    check_counts();
  endtask

  // Late completions dropped, counted and reported; timeouts reported and counted
  task automatic test_late();
    logic [TICKET_W-1:0] base;
    set_timeout(32'd32);
    enq_ready_percent = 60;

    // Lost tickets 0 and 2 of flow 1, completed after their timeouts
    plan_next(1, 0, LOST);
    plan_next(1, 2, LOST);
    request(1, 6);
    wait_requests();
    wait_drained();
    complete_now(1, 12'd0);
    complete_now(1, 12'd2, 1'b1);
    wait_drained();

    // Late completions of released tickets, a duplicate and an out-of-window one
    complete_now(1, 12'd3, 1'b0, 1'b1);
    complete_now(1, 12'd5, 1'b1, 1'b1);
    complete_now(1, 12'd2000, 1'b0, 1'b1);
    base = model.get(1).next_ticket;
    plan_next(1, 0, LOST);
    plan_next(1, 1, 3);
    request(1, 2);
    wait_requests();
    idle(4);
    complete_now(1, ticket_add(base, 1), 1'b0, 1'b1);
    wait_drained();
    complete_now(1, base);
    wait_drained();

    // A burst of timeouts on one flow, then a burst of their late completions
    base = model.get(4).next_ticket;
    for (int index = 0; index < 12; index++) plan_next(4, index, LOST);
    request(4, 12);
    wait_requests();
    wait_drained();
    for (int index = 0; index < 12; index++) complete_now(4, ticket_add(base, index), index % 2);
    wait_drained();

    // Late completions on every flow in consecutive cycles
    for (int flow = 0; flow < flows; flow++) begin
      plan_next(flow, 0, LOST);
      request(flow);
    end
    wait_requests();
    wait_drained();
    enq_ready_percent = 100;
    for (int flow = 0; flow < flows; flow++) begin
      complete_now(flow, ticket_add(model.get(flow).next_ticket, -1));
    end
    wait_drained();
    check_counts();
    if (tmodel.timeouts != 16 + 12 + 3 || tmodel.late_reports != 16 + 12 + 5) begin
      fail($sformatf("%0d timeouts and %0d late reports, planned 31 and 33", tmodel.timeouts,
                     tmodel.late_reports));
    end
    for (int flow = 0; flow < 5; flow++) check_flow_entry(flow);
  endtask

  // Lose the flow's next ticket and wait for its timeout
  task automatic lose_one(input int flow);
    set_timeout(32'd16);
    delay_max = 2;
    enq_ready_percent = 90;
    plan_next(flow, 0, LOST);
    request(flow, 1);
    wait_requests();
    wait_drained();
    if (!timeout_report.exists(key_of(flow, ticket_add(model.get(flow).next_ticket, -1)))) begin
      fail($sformatf("flow %0d ticket %0d did not time out", flow,
                     ticket_add(model.get(flow).next_ticket, -1)));
    end
  endtask

  // Issue tickets of one flow until its next ticket is reached
  task automatic run_flow_to(input int flow, input logic [TICKET_W-1:0] target);
    while (model.get(flow).next_ticket != target) begin
      int count = ticket_distance(model.get(flow).next_ticket, target);
      request(flow, (count > 64) ? 64 : count);
      wait_requests();
      if (model.get(flow).next_ticket % 1024 == 0) begin
        $display("cycle %0d: flow %0d at ticket %0d", cycle, flow, model.get(flow).next_ticket);
      end
    end
    wait_drained();
  endtask

  // Other flows pass while one flow waits to reissue a remembered ticket
  task automatic check_others_pass(input int first_flow);
    for (int index = 0; index < 4; index++) begin
      longint start = cycle;
      request(first_flow + index);
      wait_requests();
      if (cycle - start > TICKET_LATENCY + 4) begin
        fail($sformatf("flow %0d waited %0d cycles beside a held flow", first_flow + index,
                       cycle - start));
      end
    end
    wait_drained();
  endtask

  // Ask for the flow's next ticket and wait for its transfer, checking the hold meanwhile
  task automatic watch_hold(input int flow, input longint expected_by, input longint give_up,
                            output longint released);
    int target = responses_done + response_queue.size() + request_queue.size() + 1;
    bit late_noted = 1'b0;
    request(flow, 1);
    while (responses_done < target) begin
      @(posedge clk);
      if (cycle > expected_by && !late_noted) begin
        fail($sformatf("flow %0d still held at cycle %0d, expected by %0d", flow, cycle,
                       expected_by));
        late_noted = 1'b1;
      end
      if (cycle > give_up) begin
        fail($sformatf("flow %0d held for good", flow));
        break;
      end
    end
    released = cycle - TICKET_LATENCY - 1;
    wait_requests(100);
  endtask

  // Hold released by the engine lifetime
  task automatic test_hold_lifetime();
    int flow = 2;
    longint timed_out_at;
    longint released;
    set_lifetime(32'd9000);
    lose_one(flow);
    timed_out_at = timeout_report[key_of(flow, 12'd0)];
    run_flow_to(flow, 12'd0);
    check_others_pass(8);
    $display("cycle %0d: flow %0d asks for ticket 0 again, %0d cycles after its timeout", cycle,
             flow, cycle - timed_out_at);
    if (cycle > timed_out_at + lifetime_cycles - 200) fail("wrap took longer than the lifetime");
    watch_hold(flow, timed_out_at + (17 * longint'(lifetime_cycles)) / 16 + HOLD_SLACK,
               timed_out_at + 3 * lifetime_cycles, released);
    $display("MEASURE hold: ticket 0 reissued %0d cycles after its timeout (ENGINE_LIFETIME %0d, allowed %0d to %0d)",
             released - timed_out_at, lifetime_cycles, lifetime_cycles,
             (17 * longint'(lifetime_cycles)) / 16);
    if (released - timed_out_at < lifetime_cycles - HOLD_SLACK) begin
      fail($sformatf("ticket 0 of flow %0d reissued %0d cycles after its timeout", flow,
                     released - timed_out_at));
    end
    wait_drained();
    check_counts();
    check_flow_entry(flow);
  endtask

  // Hold kept to its lifetime after late completions and a duplicate
  task automatic test_hold_late();
    set_lifetime(32'd12000);

    // Late completion at once, then a duplicate 1,000 tickets on
    hold_after_late(2, 12'd0, 12'd1000);

    // Late completion 2,000 tickets on
    hold_after_late(13, 12'd2000, 12'd0);

    // Late completion at once, no duplicate
    hold_after_late(12, 12'd0, 12'd0);
    check_counts();
    check_flow_entry(2);
    check_flow_entry(12);
    check_flow_entry(13);
  endtask

  // Lose the flow's next ticket, complete it late at one point and again at another (0 for
  // none), then ask for the reissue and expect the hold until the range's lifetime has passed
  task automatic hold_after_late(input int flow, input logic [TICKET_W-1:0] late_at,
                                 input logic [TICKET_W-1:0] again_at);
    longint timed_out_at;
    longint released;
    logic [TICKET_W-1:0] lost;
    lose_one(flow);
    lost = ticket_add(model.get(flow).next_ticket, -1);
    timed_out_at = timeout_report[key_of(flow, lost)];
    if (late_at != 0) run_flow_to(flow, ticket_add(lost, int'(late_at)));
    complete_now(flow, lost);
    wait_drained();
    if (!late_report.exists(key_of(flow, lost))) fail($sformatf("no late report for flow %0d", flow));
    if (again_at != 0) begin
      run_flow_to(flow, ticket_add(lost, int'(again_at)));
      complete_now(flow, lost, 1'b0, 1'b1);
      wait_drained();
    end
    run_flow_to(flow, lost);
    $display("cycle %0d: flow %0d asks for ticket %0d again, %0d cycles after its timeout", cycle,
             flow, lost, cycle - timed_out_at);
    if (cycle > timed_out_at + lifetime_cycles - 200) fail("wrap took longer than the lifetime");
    watch_hold(flow, timed_out_at + (17 * longint'(lifetime_cycles)) / 16 + HOLD_SLACK,
               timed_out_at + 3 * lifetime_cycles, released);
    check_reissue(flow, lost, timed_out_at, released, "");
  endtask

  // Check that a remembered ticket was reissued no earlier than its lifetime and released
  task automatic check_reissue(input int flow, input logic [TICKET_W-1:0] lost,
                               input longint timed_out_at, input longint released,
                               input string context_text);
    $display("MEASURE hold: flow %0d reissued ticket %0d %0d cycles after its timeout%s (ENGINE_LIFETIME %0d)",
             flow, lost, released - timed_out_at, context_text, lifetime_cycles);
    if (released - timed_out_at < lifetime_cycles - HOLD_SLACK) begin
      fail($sformatf("flow %0d reissued ticket %0d %0d cycles after its timeout, before the lifetime",
                     flow, lost, released - timed_out_at));
    end
    wait_drained();
    if (!release_cycle.exists(key_of(flow, lost))) begin
      fail($sformatf("reissued ticket %0d of flow %0d did not release its descriptor", lost, flow));
    end
  endtask

  // A timed-out ticket stays remembered through soft resets. Its flow wraps after the
  // first one, the request for the number waits, and a second soft reset comes meanwhile.
  task automatic test_soft_hold();
    int flow = 3;
    int target;
    longint timed_out_at;
    longint asked_at;
    longint released;
    logic [TICKET_W-1:0] lost;
    set_lifetime(32'd24000);
    lose_one(flow);
    lost = ticket_add(model.get(flow).next_ticket, -1);
    timed_out_at = timeout_report[key_of(flow, lost)];

    // Restart, then check the pending bit and a mode change of the flow, which is refused
    soft_reset();
    check_flow_entry(flow);
    write_mode(flow, MODE_UNORDERED);
    check_flow_entry(flow);
    run_flow_to(flow, lost);
    check_others_pass(8);
    $display("cycle %0d: flow %0d asks for ticket %0d again, %0d cycles after its timeout", cycle,
             flow, lost, cycle - timed_out_at);
    if (cycle > timed_out_at + lifetime_cycles - 2000) fail("wrap took longer than the lifetime");

    // Ask for the number and send the old completion five cycles after the transfer
    target = responses_done + 1;
    request(flow, 1);
    while (requests_done < target) @(posedge clk);
    asked_at = cycle;
    idle(5);
    complete_now(flow, lost, 1'b0, 1'b1);
    while (!late_report.exists(key_of(flow, lost)) && cycle - asked_at < 100) @(posedge clk);
    if (!late_report.exists(key_of(flow, lost))) begin
      fail($sformatf("old completion of flow %0d ticket %0d not reported late", flow, lost));
    end
    if (responses_done >= target) fail($sformatf("flow %0d reissued ticket %0d at once", flow, lost));

    // Restart again while the request waits
    idle(20);
    soft_reset();
    check_flow_entry(flow);
    while (responses_done < target) begin
      @(posedge clk);
      if (cycle > timed_out_at + (17 * longint'(lifetime_cycles)) / 16 + HOLD_SLACK) begin
        fail($sformatf("flow %0d still held at cycle %0d", flow, cycle));
        break;
      end
    end
    released = cycle - TICKET_LATENCY - 1;
    check_reissue(flow, lost, timed_out_at, released, ", across two soft resets");
    check_counts();
    check_flow_entry(flow);
  endtask

  // An ordered ticket left open at a soft reset is held like a timed-out one. Its flow
  // wraps after the restart, the request for the number waits, and the old completion that
  // comes meanwhile is late. The reissued ticket then releases its own descriptor.
  task automatic test_soft_open();
    int flow = 5;
    int target;
    longint asked_at;
    longint restart_at;
    longint released;
    longint tick;
    longint hold_earliest;
    longint hold_latest;
    logic [TICKET_W-1:0] open;
    set_timeout(32'd4096);
    set_lifetime(32'd24000);
    tick = timeout_tick(timeout_cycles);
    hold_earliest = 16 * tick + 16 * timeout_tick(lifetime_cycles);
    hold_latest = 17 * tick + 17 * timeout_tick(lifetime_cycles);
    delay_min = 5;
    delay_max = 5;
    enq_ready_percent = 90;

    // Issue a ticket that its engine has not completed yet, and restart soon after
    open = model.get(flow).next_ticket;
    plan_next(flow, 0, LOST);
    request(flow, 1);
    wait_requests();
    asked_at = transfer_cycle[key_of(flow, open)];
    idle(200);
    if (model.total_outstanding() != 1) fail("no single ticket open before the soft reset");
    soft_reset(1'b1);
    restart_at = restart_cycle;
    if (restart_at - asked_at > 300) fail("soft reset came too late");
    $display("cycle %0d: flow %0d ticket %0d open across the soft reset, issued at cycle %0d",
             cycle, flow, open, asked_at);

    // Run the flow round to the open number, completing each ticket 2 cycles after its response
    run_flow_to(flow, open);
    check_others_pass(8);
    $display("cycle %0d: flow %0d asks for ticket %0d again, %0d cycles after its first issue",
             cycle, flow, open, cycle - asked_at);

    // Ask for the number and send the old completion five cycles after the transfer. The
    // new ticket's own completion follows it.
    target = responses_done + 1;
    plan_next(flow, 0, 20);
    request(flow, 1);
    while (requests_done < target) @(posedge clk);
    idle(5);
    complete_now(flow, open, 1'b0, 1'b1);
    while (!late_report.exists(key_of(flow, open)) && cycle - restart_at < hold_latest) begin
      @(posedge clk);
    end
    if (!late_report.exists(key_of(flow, open))) begin
      fail($sformatf("old completion of flow %0d ticket %0d not reported late", flow, open));
    end
    if (responses_done >= target) fail($sformatf("flow %0d reissued ticket %0d at once", flow, open));

    // The number comes back once the hold of the soft reset has ended
    while (responses_done < target) begin
      @(posedge clk);
      if (cycle - restart_at > hold_latest + 2 * HOLD_SLACK) begin
        fail($sformatf("flow %0d still held %0d cycles after the soft reset", flow,
                       cycle - restart_at));
        break;
      end
    end
    released = cycle - TICKET_LATENCY - 1;
    $display("MEASURE hold: flow %0d reissued ticket %0d %0d cycles after the soft reset (allowed %0d to %0d)",
             flow, open, released - restart_at, hold_earliest, hold_latest);
    if (released - restart_at < hold_earliest - HOLD_SLACK) begin
      fail($sformatf("flow %0d reissued ticket %0d %0d cycles after the soft reset, before the hold ended",
                     flow, open, released - restart_at));
    end
    wait_drained();
    if (!release_cycle.exists(key_of(flow, open))) begin
      fail($sformatf("reissued ticket %0d of flow %0d did not release its descriptor", open, flow));
    end
    check_counts();
    check_flow_entry(flow);
  endtask

  // Timeout and late logs of the register block: 16 entries, then lost counts
  task automatic test_logs();
    logic [31:0] status;
    set_timeout(32'd16);
    enq_ready_percent = 70;

    // Twenty timeouts in two batches, then twenty late completions
    for (int batch = 0; batch < 2; batch++) begin
      for (int flow = 0; flow < 10; flow++) begin
        plan_next(flow, 0, LOST);
        request(flow);
      end
      wait_requests();
      wait_drained();
    end
    for (int flow = 0; flow < 10; flow++) complete_now(flow, 12'd0);
    for (int flow = 0; flow < 10; flow++) complete_now(flow, 12'd1, 1'b1);
    wait_drained();
    check_counts();

    check_register("CNT_TIMEOUTS", REG_CNT_TIMEOUTS, tmodel.timeouts);
    check_register("CNT_LATE", 16'h010C, model.cnt.late);
    check_register("TIMEOUT_LOG_LOST", REG_TIMEOUT_LOG_LOST, tmodel.timeout_log.lost);
    check_register("LATE_LOG_LOST", REG_LATE_LOG_LOST, tmodel.late_log.lost);
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_TIMEOUT] || !status[IRQ_REJECT]) begin
      fail($sformatf("IRQ_STATUS %h lacks TIMEOUT or REJECT", status));
    end
    check_log("TIMEOUT_LOG", REG_TIMEOUT_LOG, tmodel.timeout_log);
    check_log("LATE_LOG", REG_LATE_LOG, tmodel.late_log);

    // The logs take entries again once read
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_TIMEOUT));
    check_register("IRQ_STATUS.TIMEOUT after clearing", REG_IRQ_STATUS,
                   32'(1 << IRQ_INIT_DONE) | 32'(1 << IRQ_REJECT) | (status & 32'h3C));
    plan_next(3, 0, LOST);
    request(3);
    wait_requests();
    wait_drained();
    complete_now(3, ticket_add(model.get(3).next_ticket, -1));
    wait_drained();
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_TIMEOUT]) fail("IRQ_STATUS.TIMEOUT not set again by a new timeout");
    check_log("TIMEOUT_LOG", REG_TIMEOUT_LOG, tmodel.timeout_log);
    check_log("LATE_LOG", REG_LATE_LOG, tmodel.late_log);
    check_register("TIMEOUT_LOG_LOST", REG_TIMEOUT_LOG_LOST, tmodel.timeout_log.lost);
    check_register("LATE_LOG_LOST", REG_LATE_LOG_LOST, tmodel.late_log.lost);
    check_counts();

    // Fill the hold table with ranges too far apart to join, then need one range more. The
    // timeout waits for a range to end instead of dropping one.
    for (int round = 0; round < tmodel.hold_ranges / flows; round++) begin
      for (int flow = 0; flow < flows; flow++) lose_first(flow, RANGE_STEP_MAX + 2);
      wait_requests(int'(3 * lifetime_cycles));
      wait_drained(40, int'(3 * lifetime_cycles));
    end
    lose_first(0, 1);
    wait_requests(int'(3 * lifetime_cycles));
    wait_drained(40, int'(3 * lifetime_cycles));
    $display("cycle %0d: %0d ranges, %0d timeouts recorded into a full table after a range ended",
             cycle, tmodel.ranges.size(), tmodel.full_table_records);
    if (tmodel.full_table_records == 0) fail("the table fill never made a timeout wait");
    check_counts();
  endtask

  // Lose the flow's next ticket and complete the rest of a short run
  task automatic lose_first(input int flow, input int count);
    plan_next(flow, 0, LOST);
    request(flow, count);
  endtask

  // Range of a flow in the model, or null
  function automatic ref_hold_range range_of(input int flow);
    foreach (tmodel.ranges[index]) if (tmodel.ranges[index].flow == flow) return tmodel.ranges[index];
    return null;
  endfunction

  // Refresh the ranges of a set of flows with one more lost ticket each
  task automatic refresh_ranges(input int first_flow, input int count);
    for (int flow = first_flow; flow < first_flow + count; flow++) lose_first(flow, 1);
  endtask

  // Ordered traffic on flows that never lose a completion
  task automatic live_traffic(input int first_flow);
    for (int flow = first_flow; flow < first_flow + 8; flow++) request(flow, 6);
  endtask

  // Send the late completion of every flow's ticket 0 three quarters of a lifetime after its
  // timeout, inside the time that engines are given
  task automatic send_late_zeros(input int first_flow, input int count, input longint lifetime);
    bit sent[int];
    while (sent.size() < count) begin
      @(posedge clk);
      for (int flow = first_flow; flow < first_flow + count; flow++) begin
        int key = key_of(flow, 12'd0);
        if (!sent.exists(flow) && timeout_report.exists(key) &&
            cycle >= timeout_report[key] + (3 * lifetime) / 4) begin
          complete_now(flow, 12'd0);
          sent[flow] = 1'b1;
        end
      end
    end
  endtask

  // Issue tickets of one flow until its next ticket is 0 again
  task automatic run_to_wrap(input int flow, input longint limit);
    while (model.get(flow).next_ticket != 12'd0) begin
      int left = ticket_distance(model.get(flow).next_ticket, 12'd0);
      request(flow, (left > 64) ? 64 : left);
      wait_requests(int'(limit));
    end
  endtask

  // More flows time out within one engine lifetime than the hold table has ranges, and every
  // flow then issues past the wrap. Timeouts wait for a range, so no hold is forgotten.
  task automatic test_hold_table();
    int count = full ? 64 : flows;
    int first_flow = full ? 200 : 0;
    longint lifetime = full ? 30000 : 12000;
    longint start;
    longint late_before;
    int taken[$];
    bit done[int];
    set_timeout(32'd64);
    set_lifetime(32'(lifetime));
    delay_max = 4;
    enq_ready_percent = 90;
    late_before = model.cnt.late;
    reset_age_stats();

    // Every flow loses ticket 0, and the engines complete the tickets behind it
    for (int flow = first_flow; flow < first_flow + count; flow++) lose_first(flow, full ? 4 : 1);
    fork
      send_late_zeros(first_flow, count, lifetime);
    join_none

    // Take the flows in timeout order; each runs to the wrap and asks for ticket 0 again
    start = cycle;
    while (taken.size() < count) begin
      int next = -1;
      for (int flow = first_flow; flow < first_flow + count; flow++) begin
        int key = key_of(flow, 12'd0);
        if (!done.exists(flow) && timeout_report.exists(key) &&
            (next < 0 || timeout_report[key] < timeout_report[key_of(next, 12'd0)])) begin
          next = flow;
        end
      end
      if (next < 0) begin
        @(posedge clk);
        if (cycle - start > 40 * lifetime) begin
          fail($sformatf("only %0d of %0d flows timed out", taken.size(), count));
          return;
        end
        continue;
      end
      done[next] = 1'b1;
      taken.push_back(next);
      run_to_wrap(next, 4 * lifetime);
      request(next, 1);
      wait_requests(int'(4 * lifetime));
      $display("cycle %0d: flow %0d reissued ticket 0, %0d cycles after its timeout, %0d flows done",
               cycle, next, cycle - timeout_report[key_of(next, 12'd0)], taken.size());
    end
    wait_drained(40, int'(4 * lifetime));
    check_counts();
    $display("MEASURE hold table: %0d flows, %0d timeouts %0d to %0d cycles after the request, %0d late, %0d responses after a wait",
             count, tmodel.timeouts, age_min, age_max, model.cnt.late - late_before,
             waited_responses);
    if (model.cnt.late - late_before != count) begin
      fail($sformatf("%0d late completions, expected %0d", model.cnt.late - late_before, count));
    end
    if (age_max < lifetime) fail("no timeout had to wait for a range");
    if (waited_responses == 0) fail("no reissue of a remembered ticket had to wait");
  endtask

  // Late completion of a timed-out ticket around mode writes
  task automatic test_late_mode();
    int flow = 3;
    int early_flow = 4;
    stm_order_cnt_t at_start;
    set_lifetime(32'd30000);

    // Timeout, 2,052 tickets, then a switch to unordered
    lose_one(flow);
    run_flow_to(flow, 12'd2052);
    write_mode(flow, MODE_UNORDERED);
    check_flow_entry(flow);
    at_start = cnt;
    complete_now(flow, 12'd0);
    wait_drained();
    check_counts();
    if (cnt.unordered != at_start.unordered || cnt.late != at_start.late + 1) begin
      fail($sformatf("ticket 0 of flow %0d after the mode write: unordered +%0d, late +%0d", flow,
                     cnt.unordered - at_start.unordered, cnt.late - at_start.late));
    end

    // Switch while ticket 0 is outstanding, timeout, then the boundary retires
    set_timeout(32'd64);
    plan_next(early_flow, 0, LOST);
    request(early_flow);
    wait_requests();
    write_mode(early_flow, MODE_UNORDERED);
    wait_drained();
    run_flow_to(early_flow, ticket_add(model.get(early_flow).boundary, TICKET_HALF + 4));
    if (model.get(early_flow).boundary_in_force()) fail("the boundary was not retired");
    if (model.get(early_flow).mode_of(12'd0) != MODE_UNORDERED) fail("ticket 0 is not unordered");
    at_start = cnt;
    complete_now(early_flow, 12'd0);
    wait_drained();
    check_counts();
    $display("cycle %0d: ticket 0 of flow %0d in unordered mode: late +%0d, unordered +%0d",
             cycle, early_flow, cnt.late - at_start.late, cnt.unordered - at_start.unordered);
    if (cnt.unordered != at_start.unordered || cnt.late != at_start.late + 1) begin
      fail("a remembered ticket in unordered mode was not counted late");
    end
    check_flow_entry(flow);
    check_flow_entry(early_flow);
  endtask

  // Two copies of a late completion, then the wrap within the lifetime
  task automatic test_late_twice();
    int flow = 6;
    set_lifetime(32'd12000);
    hold_after_late(flow, 12'd0, 12'd1000);
    if (!late_report.exists(key_of(flow, 12'd0))) fail("no late report for ticket 0");
    check_counts();
    if (tmodel.late_reports != 2) begin
      fail($sformatf("%0d late completions, expected both copies", tmodel.late_reports));
    end
    check_flow_entry(flow);
  endtask

  // Completion swept around its own timeout, lone and behind a lost ticket
  task automatic test_cpl_timeout();
    longint earliest;
    longint latest;
    enq_ready_percent = 100;
    plan_exact = 1'b1;
    set_timeout(32'd8);
    timeout_window(timeout_cycles, earliest, latest);
    for (int behind = 0; behind < 2; behind++) begin
      int first_lost = -1;
      int last_won = -1;
      int low = int'(earliest) - 6;
      int high = int'(latest) + SKIP_CYCLES + 6;
      for (int delay = low; delay <= high; delay++) begin
        bit won;
        race_point(behind ? 9 : 8, behind, delay, won);
        $display("cycle %0d: %s completion %0d cycles after the request %s", cycle,
                 behind ? "second" : "lone", delay, won ? "released" : "late");
        if (won && first_lost >= 0) fail($sformatf("completion at %0d won after one at %0d lost",
                                                   delay, first_lost));
        if (won) last_won = delay;
        else if (first_lost < 0) first_lost = delay;
      end
      $display("MEASURE completion against timeout, %s ticket: released up to %0d, late from %0d",
               behind ? "second" : "lone", last_won, first_lost);
      if (first_lost - 4 < low || first_lost + 4 > high || last_won + 1 != first_lost) begin
        fail($sformatf("sweep %0d to %0d does not reach 4 cycles either side of the boundary %0d",
                       low, high, first_lost));
      end

      // Every timeout logged, every late completion logged, nothing else
      check_log("TIMEOUT_LOG", REG_TIMEOUT_LOG, tmodel.timeout_log);
      check_log("LATE_LOG", REG_LATE_LOG, tmodel.late_log);
    end
    check_counts();
  endtask

  // Late completion and the next ticket's request around the release of the skip
  task automatic test_reuse();
    int flow = 5;
    int distance;
    longint calibrate_at;
    int offsets_seen[int];
    enq_ready_percent = 100;
    set_timeout(32'd8);
    delay_max = 2;

    // Cycles from the request to the timeout report of a lost ticket
    plan_next(flow, 0, LOST);
    request(flow);
    wait_requests();
    calibrate_at = transfer_cycle[key_of(flow, ticket_add(model.get(flow).next_ticket, -1))];
    wait_drained(20);
    distance = int'(timeout_report[key_of(flow, ticket_add(model.get(flow).next_ticket, -1))] -
                   calibrate_at) - REPORT_DELAY;
    complete_now(flow, ticket_add(model.get(flow).next_ticket, -1));
    wait_drained(20);
    $display("cycle %0d: a lost ticket is released as a skip %0d cycles after its request", cycle,
             distance);

    plan_exact = 1'b1;
    for (int offset = -4; offset <= 4; offset++) begin
      for (int shift = -1; shift <= 1; shift++) begin
        logic [TICKET_W-1:0] lost = model.get(flow).next_ticket;
        logic [TICKET_W-1:0] next = ticket_add(lost, 1);
        request_t item;
        longint skip_at;
        int seen;

        // The late completion and the next request, offset from the skip's release
        plan_next(flow, 0, distance + offset);
        request(flow);
        item.flow = flow;
        item.delay = distance + offset + shift - 1;
        request_queue.push_back(item);
        wait_requests();
        wait_drained(20);
        if (!timeout_report.exists(key_of(flow, lost))) begin
          $display("offset %0d: the completion won against the timeout", offset);
          if (offset >= 0) fail($sformatf("offset %0d: ticket %0d was not timed out", offset, lost));
          continue;
        end
        skip_at = timeout_report[key_of(flow, lost)] - REPORT_DELAY;
        seen = int'(transfer_cycle[key_of(flow, next)] - skip_at);
        offsets_seen[seen] = 1;
        $display("offset %0d: late completion and request of ticket %0d %0d and %0d cycles from the skip",
                 offset, next, int'(transfer_cycle[key_of(flow, lost)] + distance + offset - skip_at),
                 seen);
        if (!late_report.exists(key_of(flow, lost))) fail($sformatf("ticket %0d not late", lost));
        if (!release_cycle.exists(key_of(flow, next))) begin
          fail($sformatf("ticket %0d did not release its own descriptor", next));
        end
      end
    end
    for (int offset = -2; offset <= 2; offset++) begin
      if (!offsets_seen.exists(offset)) fail($sformatf("request offset %0d not reached", offset));
    end
    check_counts();
    check_flow_entry(flow);
  endtask

  // Two consecutive timed-out tickets and a switch to unordered
  task automatic test_two_timeouts();
    int flow = 7;
    int early_flow = 8;
    stm_order_cnt_t at_start;
    set_timeout(32'd64);

    // Switch after both timeouts
    plan_next(flow, 0, LOST);
    plan_next(flow, 1, LOST);
    request(flow, 2);
    wait_requests();
    wait_drained();
    write_mode(flow, MODE_UNORDERED);
    check_flow_entry(flow);

    // Switch before them
    plan_next(early_flow, 0, LOST);
    plan_next(early_flow, 1, LOST);
    request(early_flow, 2);
    wait_requests();
    write_mode(early_flow, MODE_UNORDERED);
    wait_drained();
    write_mode(early_flow, MODE_ORDERED);
    check_flow_entry(early_flow);

    at_start = cnt;
    for (int ticket = 0; ticket < 2; ticket++) begin
      complete_now(flow, TICKET_W'(ticket));
      complete_now(early_flow, TICKET_W'(ticket));
    end
    wait_drained();
    check_counts();
    $display("cycle %0d: four late completions: late +%0d, unordered +%0d", cycle,
             cnt.late - at_start.late, cnt.unordered - at_start.unordered);
    if (cnt.late != at_start.late + 4 || cnt.unordered != at_start.unordered) begin
      fail("a late completion of two timed-out tickets reached admission");
    end
  endtask

  // Mode writes between two timeouts of one flow
  task automatic test_range_mode();
    int flow = 9;
    int later_flow = 10;
    longint ended_by;
    stm_order_cnt_t at_start;
    set_lifetime(32'd1600);
    set_timeout(32'd16);
    delay_max = 2;

    // Refused while ticket 0 is remembered, so ticket 1 stays ordered
    lose_one(flow);
    write_mode(flow, MODE_UNORDERED);
    request(flow);
    wait_requests();
    wait_drained();
    write_mode(flow, MODE_ORDERED);
    lose_one(flow);
    at_start = cnt;
    complete_now(flow, 12'd1, 1'b0, 1'b1);
    wait_drained();
    check_counts();
    if (cnt.late != at_start.late + 1) fail("copy of ticket 1 inside the range was not late");
    check_flow_entry(flow);

    // Once the range has ended, the switch is taken and the switch back refused
    lose_one(later_flow);
    ended_by = timeout_report[key_of(later_flow, 12'd0)] +
        (17 * longint'(lifetime_cycles)) / 16 + 2 * HOLD_SLACK;
    while (cycle < ended_by) @(posedge clk);
    write_mode(later_flow, MODE_UNORDERED);
    plan_next(later_flow, 0, LOST);
    request(later_flow);
    wait_requests();
    write_mode(later_flow, MODE_ORDERED);
    check_flow_entry(later_flow);
    at_start = cnt;
    complete_now(later_flow, 12'd1);
    wait_drained();
    check_counts();
    if (model.get(later_flow).mode != MODE_UNORDERED) fail("the switch to unordered was refused");
    if (cnt.unordered != at_start.unordered + 1 || cnt.late != at_start.late) begin
      fail("unordered ticket 1 did not reach admission");
    end
  endtask

  // Random traffic with lost and late completions
  task automatic test_random(input int tickets, input int hot_flows);
    int values[] = '{16, 32, 64, 100};
    set_timeout(full ? 32'd256 : values[$urandom_range(values.size() - 1, 0)]);

    // Keep the lifetime short, because timeouts wait while the 16 ranges are taken
    set_lifetime(32'd2048);
    lost_percent = $urandom_range(5, 1);
    late_percent = $urandom_range(5, 1);
    skip_percent = 10;
    delay_max = int'(timeout_cycles) / 4;
    late_extra = int'(timeout_cycles);
    enq_ready_percent = $urandom_range(95, 60);
    request_gap_percent = $urandom_range(30, 0);
    stray_percent = 2;
    dead_engine = (seed % 2 == 1) ? $urandom_range(engines - 1, 0) : -1;
    $display("lost %0d%%, late %0d%%, ready %0d%%, dead engine %0d", lost_percent, late_percent,
             enq_ready_percent, dead_engine);

    // Two unordered flows before traffic
    write_mode(flows - 1, MODE_UNORDERED);
    write_mode(flows - 2, MODE_UNORDERED);

    for (int index = 0; index < tickets; index++) begin
      int flow = ($urandom_range(3, 0) == 0) ? $urandom_range(flows - 1, 0) :
          $urandom_range(hot_flows - 1, 0);
      request(flow);
      if (index % 500 == 499) begin
        wait_requests();
        $display("cycle %0d: %0d tickets, %0d out, %0d timeouts, %0d late", cycle, index + 1,
                 outputs_seen, tmodel.timeouts, tmodel.late_reports);
      end
    end
    wait_requests();
    stray_percent = 0;
    wait_drained();
    check_counts();
    for (int flow = 0; flow < flows && flow < 32; flow++) check_flow_entry(flow);
    if (tmodel.timeouts == 0 || tmodel.late_reports == 0) fail("no timeout or no late completion");
  endtask

  task automatic wait_init();
    longint start = cycle;
    while (init_done !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail("initialization sweep did not end");
        return;
      end
    end
    $display("cycle %0d: initialization done after %0d cycles", cycle, cycle - start);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    read_test_args("race", 400000);
    select_size();
    trace = $test$plusargs("TRACE");
    flows = full ? FULL_FLOWS : SMALL_FLOWS;
    rob_entries = full ? FULL_ROB : SMALL_ROB;
    model = new(flows, rob_entries);
    tmodel = new(model);
    tmodel.hold_ranges = full ? HOLD_RANGES : SMALL_HOLD_RANGES;
    $display("order timeout test %s seed %0d, %0d flows, %0d entries", test_name, seed, flows,
             rob_entries);

    fork
      ticket_driver();
      response_checker();
      completion_driver();
      report_monitor();
      enqueue_sink();
    join_none

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();

    case (test_name)
      "engines": test_engines(3000);
      "wrap_skip": test_wrap_skip();
      "race": test_race();
      "dead_flow": test_dead_flow(3000);
      "rob_timeout": test_rob_full();
      "measure": test_measure();
      "late": test_late();
      "hold_expiry": test_hold_lifetime();
      "hold_late": test_hold_late();
      "logs": test_logs();
      "hold_table": begin
        if (watchdog_limit < 2000000) watchdog_limit = 2000000;
        test_hold_table();
      end
      "late_mode": test_late_mode();
      "late_twice": test_late_twice();
      "cpl_timeout": test_cpl_timeout();
      "reuse": test_reuse();
      "soft_hold": test_soft_hold();
      "soft_open": test_soft_open();
      "dead_flows": test_dead_flows(6000, 1'b0);
      "dead_flows_bank": test_dead_flows(6000, 1'b1);
      "bank_flows": test_bank_flows(4000);
      "flow_reads": test_flow_reads(40);
      "two_timeouts": test_two_timeouts();
      "range_mode": test_range_mode();
      "lost_random": test_random(full ? 3000 : 2500, full ? 64 : 6);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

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
