// Ordered release testbench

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
  localparam int DUP_FLAG = 5;

  // Clock, reset and size select
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  `include "tb_common.svh"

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
  logic [31:0] engine_lifetime = 32'h0001_0000;
  stm_cfg_req_t cfg_req = '0;
  stm_gcfg_t gcfg;

  assign gcfg.timeout = timeout_cycles;
  assign gcfg.resync_interval = 32'h0000_0400;
  assign gcfg.watchdog_interval = 32'h0001_0000;
  assign gcfg.shared_max = COUNT_W'(65536);
  assign gcfg.engine_lifetime = engine_lifetime;

  `include "order_duts.svh"

  // Selected outputs
  logic init_done;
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
    int delay;
  } completion_t;

  typedef struct {
    int flow;
    int delay;
  } request_t;

  // A deferred request waits in the unit, and the model issues its ticket at the response
  typedef struct {
    int due;
    int flow;
    logic [TICKET_W-1:0] ticket;
    bit deferred;
  } response_t;

  ref_order model;
  int flows;
  int rob_entries;

  request_t request_queue[$];
  completion_t completion_queue[$];
  response_t response_queue[$];
  response_t pending_issue[$];
  completion_t engine_pool[$];
  stm_desc_t unordered_expected[int][$];
  int release_cycle[int];
  int issue_cycle[int];
  bit timed_out[int];
  int complete_cycle[int];
  int released_order[$];
  int requests_done = 0;
  int completions_done = 0;
  int outputs_seen = 0;
  int reject_pulses = 0;
  int timeout_pulses = 0;
  int late_expected[$];
  int issue_hold_cycles = 0;
  bit ecc_drop[int];
  int ecc_single_pulses = 0;
  int ecc_double_pulses = 0;
  bit ecc_entries[int];
  int deferred_count = 0;
  int responses_done = 0;
  int wait_cycles_seen = 0;
  int ready_high_count = 0;
  int ready_high_at[int];
  int enq_ready_percent = 100;
  int request_gap_percent = 0;
  int engine_percent = 0;
  int skip_percent = 0;
  int stray_percent = 0;
  int stray_flows = 1;
  int strays_sent[5];
  bit engine_on = 1'b0;
  bit engine_in_order = 1'b0;
  bit check_ready_rule = 1'b1;
  int last_output_cycle = 0;
  int last_activity_cycle = 0;
  ref_cpl_e last_outcome;

  // Report a mismatch
  function automatic void fail(input string message);
    errors++;
    if (first_error == "") first_error = message;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic int key_of(input int flow, input logic [TICKET_W-1:0] ticket);
    return flow * TICKET_SPACE + int'(ticket);
  endfunction

  function automatic stm_desc_t make_desc(input int flow, input logic [TICKET_W-1:0] ticket,
                                          input logic [7:0] tag, input bit duplicate);
    stm_desc_t desc;
    desc.queue = QUEUE_W'($urandom());
    desc.len = LEN_W'($urandom_range(LEN_MAX, LEN_MIN));
    desc.flags = FLAGS_W'($urandom());
    desc.flags[DUP_FLAG] = duplicate;
    desc.ptr = (PTR_W'(flow) << FLOW_SHIFT) | (PTR_W'(ticket) << TICKET_SHIFT) | PTR_W'(tag);
    return desc;
  endfunction

  // Skip an incomplete head whose timeout has come; 0 when it is not due
  function automatic bit expire_head(input int flow);
    ref_flow state = model.get(flow);
    longint earliest;
    longint latest;
    int key = key_of(flow, state.serving);
    if (timeout_cycles == 0 || !issue_cycle.exists(key)) return 1'b0;
    timeout_window(timeout_cycles, earliest, latest);
    if (cycle - issue_cycle[key] < earliest) return 1'b0;
    timed_out[key] = 1'b1;
    if (engine_lifetime != 0) state.remembered = 1'b1;
    return model.time_out(flow);
  endfunction

  // Match a timeout report with the model, taking the skip if the scoreboard has not yet
  function automatic void check_timeout(input int flow, input logic [TICKET_W-1:0] ticket);
    ref_flow state = model.get(flow);
    int key = key_of(flow, ticket);
    longint earliest;
    longint latest;
    timeout_pulses++;
    timeout_window(timeout_cycles, earliest, latest);
    if (timed_out.exists(key)) return;

    // Skips ahead of the ticket were released before it timed out
    if (model.settle_flow(flow)) begin
      fail($sformatf("timeout of flow %0d ticket %0d with a descriptor still to release", flow,
                     ticket));
    end
    if (state.serving != ticket || state.is_completed(ticket) || !issue_cycle.exists(key)) begin
      fail($sformatf("timeout of flow %0d ticket %0d, which is not an incomplete head", flow,
                     ticket));
      return;
    end
    if (cycle - issue_cycle[key] < earliest || cycle - issue_cycle[key] > latest + 8) begin
      fail($sformatf("flow %0d ticket %0d timed out %0d cycles after issue, window %0d to %0d",
                     flow, ticket, cycle - issue_cycle[key], earliest, latest));
    end
    timed_out[key] = 1'b1;
    if (engine_lifetime != 0) state.remembered = 1'b1;
    void'(model.time_out(flow));
  endfunction

  // Skip every due head at a quiet point
  function automatic void expire_all();
    foreach (model.flow_state[flow]) begin
      while (expire_head(flow)) void'(model.settle());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bus-functional models

  task automatic ticket_driver();
    forever begin
      @(posedge clk);
      // Count the cycles with ready high, to check the waits against them
      ready_high_count += int'(rst_n && tkt_ready === 1'b1);
      ready_high_at[cycle] = ready_high_count;
      if (rst_n && response_queue.size() > 0 && response_queue[0].due < cycle) wait_cycles_seen++;
      if (tkt_valid && tkt_ready && rst_n) begin
        stm_mode_e mode;
        response_t response;
        response.flow = int'(tkt_flow);
        response.due = cycle + TICKET_LATENCY;
        response.deferred = (deferred_count > 0) || (pending_issue.size() > 0) ||
            model.issue_waits(response.flow);
        if (response.deferred) begin
          deferred_count++;
        end else begin
          response.ticket = model.issue(int'(tkt_flow), mode);
          issue_cycle[key_of(response.flow, response.ticket)] = cycle;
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

  task automatic response_checker();
    forever begin
      @(posedge clk);
      while (pending_issue.size() > 0 && !model.issue_waits(pending_issue[0].flow)) begin
        stm_mode_e mode;
        response_t issued = pending_issue.pop_front();
        if (model.issue(issued.flow, mode) != issued.ticket) begin
          fail($sformatf("the model issued another ticket than %0d to flow %0d", issued.ticket,
                         issued.flow));
        end
        issue_cycle[key_of(issued.flow, issued.ticket)] = issued.due;
        if (engine_on) begin
          completion_t item;
          item.flow = issued.flow;
          item.ticket = issued.ticket;
          item.skip = ($urandom_range(99, 0) < skip_percent);
          item.desc = make_desc(issued.flow, issued.ticket, 8'($urandom_range(8'hED, 0)), 1'b0);
          item.delay = 0;
          engine_pool.push_back(item);
        end
      end
      if (!rst_n) begin
        while (response_queue.size() > 0 && response_queue[0].due <= cycle) begin
          void'(response_queue.pop_front());
        end
        continue;
      end
      if (response_queue.size() > 0 && response_queue[0].deferred && rsp_valid) begin
        stm_mode_e mode;
        response_t expected = response_queue.pop_front();
        ref_flow state = model.get(expected.flow);
        deferred_count--;
        responses_done++;
        if (cycle < expected.due) fail($sformatf("early ticket response for flow %0d", expected.flow));

        // Ready stays low from the request's own response time until it leaves I1
        if (cycle - 2 >= expected.due && ready_high_at.exists(expected.due - 1) &&
            ready_high_at[cycle - 2] != ready_high_at[expected.due - 1]) begin
          fail($sformatf("ticket ready high in %0d cycles while flow %0d waited",
                         ready_high_at[cycle - 2] - ready_high_at[expected.due - 1],
                         expected.flow));
        end

        // Old ordered tickets before the boundary must all be completed by now
        for (logic [TICKET_W-1:0] ticket = state.serving; ticket != model.ordered_limit(state);
             ticket++) begin
          if (model.issue_waits(expected.flow) && !state.is_completed(ticket)) begin
            fail($sformatf("flow %0d issued ticket %0d while old ticket %0d is open", expected.flow,
                           state.next_ticket, ticket));
            break;
          end
        end
        // The model issues it once it has seen the old tickets leave
        expected.ticket = state.next_ticket;
        foreach (pending_issue[index]) begin
          if (pending_issue[index].flow == expected.flow) expected.ticket++;
        end
        $display("cycle %0d: flow %0d ticket %0d issued %0d cycles after its request", cycle,
                 expected.flow, expected.ticket, cycle - expected.due + TICKET_LATENCY);
        if (int'(rsp_flow) != expected.flow || rsp_ticket != expected.ticket) begin
          fail($sformatf("ticket response flow %0d ticket %0d, expected flow %0d ticket %0d",
                         rsp_flow, rsp_ticket, expected.flow, expected.ticket));
        end
        expected.due = cycle - TICKET_LATENCY;
        pending_issue.push_back(expected);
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
          completion_t item;
          item.flow = expected.flow;
          item.ticket = expected.ticket;
          item.skip = ($urandom_range(99, 0) < skip_percent);
          item.desc = make_desc(expected.flow, expected.ticket, 8'($urandom_range(8'hED, 0)), 1'b0);
          item.delay = 0;
          engine_pool.push_back(item);
        end
      end else if (rsp_valid) begin
        fail($sformatf("unexpected ticket response flow %0d ticket %0d", rsp_flow, rsp_ticket));
      end
    end
  endtask

  task automatic completion_driver();
    forever begin
      @(posedge clk);
      if (cpl_valid && cpl_ready && rst_n) begin
        completion_t item;
        ref_cpl_e outcome;
        item.flow = int'(cpl_flow);
        item.ticket = cpl_ticket;
        item.skip = cpl_skip;
        item.desc = cpl_desc;
        if (completion_queue.size() > 0) void'(completion_queue.pop_front());
        outcome = model.complete(item.flow, item.ticket, item.skip, item.desc);
        last_outcome = outcome;
        complete_cycle[key_of(item.flow, item.ticket)] = cycle;
        if (outcome == CPL_LATE) late_expected.push_back(key_of(item.flow, item.ticket));
        if (outcome == CPL_UNORDERED && !item.skip) begin
          unordered_expected[key_of(item.flow, item.ticket)].push_back(item.desc);
        end
        if (item.desc.ptr[7:0] != STRAY_TAG && outcome != CPL_ACCEPT && outcome != CPL_UNORDERED &&
            !(outcome == CPL_LATE && timed_out.exists(key_of(item.flow, item.ticket)))) begin
          fail($sformatf("testbench completed flow %0d ticket %0d twice (%s)", item.flow,
                         item.ticket, outcome.name()));
        end
        completions_done++;
        last_activity_cycle = cycle;
        cpl_valid <= 1'b0;
      end
      if (!(cpl_valid && !cpl_ready) && completion_queue.size() > 0) begin
        if (completion_queue[0].delay > 0) begin
          completion_queue[0].delay--;
          cpl_valid <= 1'b0;
        end else begin
          cpl_valid <= 1'b1;
          cpl_flow <= FLOW_W'(completion_queue[0].flow);
          cpl_ticket <= completion_queue[0].ticket;
          cpl_skip <= completion_queue[0].skip;
          cpl_desc <= completion_queue[0].desc;
        end
      end
    end
  endtask

  // Build a stray completion whose outcome does not depend on release timing
  function automatic bit make_stray(output completion_t item, output ref_cpl_e kind);
    int flow = ($urandom_range(3, 0) == 0) ? $urandom_range(flows - 1, 0) :
        $urandom_range(stray_flows - 1, 0);
    ref_flow state = model.get(flow);
    int choice = $urandom_range(2, 0);
    if (state.mode != MODE_ORDERED || state.old_mode != MODE_ORDERED) return 1'b0;
    item.flow = flow;
    item.skip = $urandom_range(3, 0) == 0;
    item.delay = 0;
    if (choice == 0) begin
      // Duplicate of a completed ticket that waits behind an incomplete one
      int span = ticket_distance(state.serving, state.next_ticket);
      bit gap_seen = 1'b0;
      for (int step = 0; step < span; step++) begin
        logic [TICKET_W-1:0] ticket = ticket_add(state.serving, step);
        if (!state.is_completed(ticket)) gap_seen = 1'b1;
        else if (gap_seen) begin
          item.ticket = ticket;
          kind = CPL_DUPLICATE;
          item.desc = make_desc(flow, ticket, STRAY_TAG, 1'b1);
          return 1'b1;
        end
      end
      return 1'b0;
    end
    if (choice == 1) begin
      item.ticket = ticket_add(state.serving, -int'($urandom_range(600, 1)));
      kind = CPL_LATE;
    end else begin
      item.ticket = ticket_add(state.next_ticket, $urandom_range(1500, 200));
      kind = CPL_OUT_OF_WINDOW;
    end
    item.desc = make_desc(flow, item.ticket, STRAY_TAG, 1'b1);
    return 1'b1;
  endfunction

  task automatic engine();
    forever begin
      @(posedge clk);
      if (!engine_on || completion_queue.size() > 1) continue;
      if (stray_percent > 0 && completion_queue.size() == 0 &&
          $urandom_range(99, 0) < stray_percent) begin
        completion_t item;
        ref_cpl_e kind;
        if (make_stray(item, kind)) begin
          completion_queue.push_back(item);
          strays_sent[kind]++;
          continue;
        end
      end
      if (engine_pool.size() > 0 && $urandom_range(99, 0) < engine_percent) begin
        int index = engine_in_order ? 0 : $urandom_range(engine_pool.size() - 1, 0);
        completion_queue.push_back(engine_pool[index]);
        engine_pool.delete(index);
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
        last_output_cycle = cycle;
        last_activity_cycle = cycle;
        release_cycle[key] = cycle;
        released_order.push_back(key);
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
          bit found = model.release_next(flow, expected_ticket, expected_desc);
          while (!found && expire_head(flow)) begin
            found = model.release_next(flow, expected_ticket, expected_desc);
          end

          // Pass over the descriptors that a double-bit error drops
          while (found && ecc_drop.exists(key_of(flow, expected_ticket))) begin
            ecc_drop.delete(key_of(flow, expected_ticket));
            found = model.release_next(flow, expected_ticket, expected_desc);
          end
          if (!found) begin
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

  task automatic event_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && reject_evt === 1'b1) reject_pulses++;
      if (rst_n && late_valid === 1'b1) begin
        int key = key_of(int'(late_flow), late_ticket);
        if (late_expected.size() == 0 || late_expected[0] != key) begin
          fail($sformatf("late report flow %0d ticket %0d not expected", late_flow, late_ticket));
        end else begin
          void'(late_expected.pop_front());
        end
      end
      if (rst_n && timeout_valid === 1'b1) check_timeout(int'(timeout_flow), timeout_ticket);
      if (rst_n && !init_done && (tkt_ready !== 1'b0 || cpl_ready !== 1'b0)) begin
        fail("ticket or completion ready high before the sweep ended");
      end
      if (rst_n && !init_done && enq_valid === 1'b1) fail("descriptor sent before the sweep ended");
      if (!rst_n && cycle > 2 && (tkt_ready === 1'b1 || cpl_ready === 1'b1)) begin
        fail("ticket or completion ready high while in reset");
      end
    end
  endtask

  // Send one config request and wait for its acknowledge
  task automatic cfg_access(input bit write, input logic [7:0] table_id, input int index,
                            input logic [63:0] data, output bit error,
                            output logic [63:0] read_data);
    stm_cfg_req_t request;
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
        return;
      end
      @(posedge clk);
    end
    fail($sformatf("no config acknowledge for table %0d index %0d", table_id, index));
    error = 1'b1;
    read_data = '0;
  endtask

  // Write a flow's mode and compare the outcome with the model
  task automatic write_mode(input int flow, input stm_mode_e mode);
    bit error;
    logic [63:0] read_data;
    bit accepted = model.write_mode(flow, mode);
    cfg_access(1'b1, TBL_FLOW, flow, 64'(mode), error, read_data);
    $display("cycle %0d: flow %0d mode write %s %s", cycle, flow, mode.name(),
             error ? "refused" : "accepted");
    if (error == accepted) begin
      fail($sformatf("flow %0d mode write %s: error %0d, expected %0d", flow, mode.name(), error,
                     !accepted));
    end
  endtask

  // Read a FLOW entry and compare it at a quiet point
  task automatic check_flow_entry(input int flow);
    bit error;
    logic [63:0] seen;
    logic [63:0] expected = model.flow_word(flow);
    logic [63:0] mask = 64'h0FFF_0000_0FFF_0003;
    ref_flow state = model.get(flow);
    if (state.mode == MODE_ORDERED) mask[43:32] = '1;
    cfg_access(1'b0, TBL_FLOW, flow, '0, error, seen);
    if (error) fail($sformatf("FLOW read of flow %0d gave an error", flow));
    else if ((seen & mask) != (expected & mask)) begin
      fail($sformatf("FLOW entry %0d: %h, expected %h (mask %h)", flow, seen, expected, mask));
    end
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

  task automatic wait_requests();
    int start = cycle;
    while (request_queue.size() > 0 || response_queue.size() > 0 || pending_issue.size() > 0) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("ticket requests stalled");
        return;
      end
    end
  endtask

  task automatic complete(input int flow, input logic [TICKET_W-1:0] ticket, input bit skip = 0,
                          input int delay = 0);
    completion_t item;
    item.flow = flow;
    item.ticket = ticket;
    item.skip = skip;
    item.desc = make_desc(flow, ticket, 8'($urandom_range(8'hED, 0)), 1'b0);
    item.delay = delay;
    completion_queue.push_back(item);
  endtask

  task automatic stray(input int flow, input logic [TICKET_W-1:0] ticket);
    completion_t item;
    item.flow = flow;
    item.ticket = ticket;
    item.skip = 1'b0;
    item.desc = make_desc(flow, ticket, STRAY_TAG, 1'b1);
    item.delay = 0;
    completion_queue.push_back(item);
  endtask

  // Wait until every queue is empty and no descriptor moved for a while
  task automatic wait_quiet(input int idle_cycles = 40);
    int start = cycle;
    forever begin
      @(posedge clk);
      if (request_queue.size() == 0 && response_queue.size() == 0 && pending_issue.size() == 0 &&
          completion_queue.size() == 0 && !cpl_valid && !tkt_valid &&
          (!engine_on || engine_pool.size() == 0) && cycle - last_activity_cycle > idle_cycles &&
          cycle - start > idle_cycles) begin
        break;
      end
      if (cycle - start > 100000) begin
        fail("traffic did not drain");
        return;
      end
    end
    if (model.settle() != 0) fail("completed descriptors were not released");
  endtask

  // Compare counters, events and leftovers at a quiet point
  task automatic check_quiet_state();
    stm_order_cnt_t expected = model.cnt;
    if (cnt != expected) begin
      fail($sformatf(
           "counters tickets %0d cpl %0d dup %0d late %0d oow %0d skip %0d rel %0d unord %0d tmo %0d, expected %0d %0d %0d %0d %0d %0d %0d %0d %0d",
           cnt.tickets, cnt.completions, cnt.duplicates, cnt.late, cnt.out_of_window, cnt.skips,
           cnt.released, cnt.unordered, cnt.timeouts, expected.tickets, expected.completions,
           expected.duplicates, expected.late, expected.out_of_window, expected.skips,
           expected.released, expected.unordered, expected.timeouts));
    end
    if (timeout_pulses != int'(model.cnt.timeouts)) begin
      fail($sformatf("%0d timeout reports, expected %0d", timeout_pulses, model.cnt.timeouts));
    end
    if (late_expected.size() != 0) begin
      fail($sformatf("%0d late completions were not reported", late_expected.size()));
    end
    if (reject_pulses != model.rejects) begin
      fail($sformatf("%0d reject events, expected %0d", reject_pulses, model.rejects));
    end
    if (unordered_expected.size() != 0) begin
      fail($sformatf("%0d unordered descriptors never came out", unordered_expected.size()));
    end
    if (check_ready_rule && tkt_ready !== (rob_entries - model.total_outstanding() >= 4)) begin
      fail($sformatf("ticket ready %0d with %0d of %0d entries outstanding", tkt_ready,
                     model.total_outstanding(), rob_entries));
    end
    if (enq_ready_percent == 100 && cpl_ready !== 1'b1) begin
      fail("completion ready low at a quiet point");
    end
    $display("cycle %0d: quiet, %0d tickets, %0d completions, %0d released, %0d outstanding",
             cycle, cnt.tickets, completions_done, outputs_seen, model.total_outstanding());
  endtask

  // Release gap of a ticket after its predecessor, or -1 if it was completed later
  function automatic int release_gap(input int flow, input logic [TICKET_W-1:0] ticket);
    int key = key_of(flow, ticket);
    int previous = key_of(flow, ticket_add(ticket, -1));
    if (!release_cycle.exists(key) || !release_cycle.exists(previous)) return -1;
    if (!complete_cycle.exists(key)) return -1;
    if (complete_cycle[key] >= release_cycle[previous]) return -1;
    return release_cycle[key] - release_cycle[previous];
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_smoke();
    for (int flow = 0; flow < 4; flow++) request(flow, 3);
    wait_requests();
    for (int flow = 0; flow < 4; flow++) begin
      for (int ticket = 0; ticket < 3; ticket++) complete(flow, TICKET_W'(ticket));
    end
    wait_quiet();
    check_quiet_state();
    for (int flow = 0; flow < 4; flow++) check_flow_entry(flow);
  endtask

  task automatic test_random(input int tickets, input int hot_flows);
    engine_on = 1'b1;
    enq_ready_percent = 70;
    request_gap_percent = 20;
    engine_percent = 60;
    skip_percent = 10;
    stray_percent = 6;
    stray_flows = hot_flows;

    // Make a few flows unordered before traffic
    for (int flow = flows - 2; flow < flows; flow++) write_mode(flow, MODE_UNORDERED);

    for (int index = 0; index < tickets; index++) begin
      int flow = ($urandom_range(3, 0) == 0) ? $urandom_range(flows - 1, 0) :
          $urandom_range(hot_flows - 1, 0);
      request(flow);
      if (index % 500 == 499) begin
        wait_requests();
        $display("cycle %0d: %0d tickets requested, %0d descriptors out", cycle, index + 1,
                 outputs_seen);
      end
    end
    wait_requests();
    stray_percent = 0;
    wait_quiet(60);
    enq_ready_percent = 100;
    repeat (5) @(posedge clk);
    check_quiet_state();
    for (int flow = 0; flow < flows && flow < 32; flow++) check_flow_entry(flow);
    $display("strays sent: %0d duplicate, %0d late, %0d out of window",
             strays_sent[CPL_DUPLICATE], strays_sent[CPL_LATE], strays_sent[CPL_OUT_OF_WINDOW]);
    if (strays_sent[CPL_DUPLICATE] == 0 || strays_sent[CPL_LATE] == 0 ||
        strays_sent[CPL_OUT_OF_WINDOW] == 0) begin
      fail("random traffic sent no stray of some kind");
    end
  endtask

  task automatic test_reject();
    // Tickets 0 to 3 of flow 1, ticket 0 held back
    request(1, 4);
    wait_requests();
    complete(1, 12'd1);
    complete(1, 12'd2);
    complete(1, 12'd3, 1'b1);
    wait_quiet();
    stray(1, 12'd2);
    stray(1, 12'd3);
    stray(1, 12'd4);
    stray(1, 12'd2047);
    stray(1, 12'd4095);
    stray(1, 12'd2049);
    wait_quiet();
    check_quiet_state();

    // Release, then the old tickets are late
    complete(1, 12'd0);
    wait_quiet();
    stray(1, 12'd0);
    stray(1, 12'd3);
    stray(1, 12'd4);
    stray(1, TICKET_W'(4 - 2048));
    stray(1, TICKET_W'(4 - 2049));
    wait_quiet();
    check_quiet_state();
    check_flow_entry(1);
    if (model.cnt.duplicates != 2 || model.cnt.late != 5 || model.cnt.out_of_window != 4) begin
      fail("reject test did not produce the planned mix of outcomes");
    end
  endtask

  task automatic test_mode();
    bit error;
    logic [63:0] read_data;

    // Ordered tickets 0 to 3, ticket 0 held back
    request(2, 4);
    wait_requests();
    complete(2, 12'd1);
    complete(2, 12'd2);
    wait_quiet();
    write_mode(2, MODE_UNORDERED);
    check_flow_entry(2);

    // Unordered tickets pass the held ordered ones
    request(2, 4);
    wait_requests();
    complete(2, 12'd5);
    complete(2, 12'd6, 1'b1);
    complete(2, 12'd7);
    wait_quiet();
    if (outputs_seen != 2) fail($sformatf("%0d descriptors out, expected 2", outputs_seen));

    // Refused while ordered tickets before the boundary are held
    write_mode(2, MODE_ORDERED);
    check_flow_entry(2);
    write_mode(2, MODE_UNORDERED);
    check_flow_entry(2);

    // Still refused once they are released, because the boundary is in force
    complete(2, 12'd0);
    complete(2, 12'd3);
    complete(2, 12'd4);
    wait_quiet();
    check_flow_entry(2);
    write_mode(2, MODE_ORDERED);
    check_flow_entry(2);

    // Retire the boundary with 2,048 unordered tickets
    retire_boundary(2);
    check_flow_entry(2);

    // An unordered ticket outstanding at the switch is still handled as unordered
    request(2, 1);
    wait_requests();
    write_mode(2, MODE_ORDERED);
    check_flow_entry(2);
    complete(2, ticket_add(model.get(2).next_ticket, -1));
    request(2, 4);
    wait_requests();
    begin
      logic [TICKET_W-1:0] base = model.get(2).boundary;
      complete(2, ticket_add(base, 3));
      complete(2, ticket_add(base, 1));
      complete(2, ticket_add(base, 2));
      complete(2, base);
    end
    wait_quiet();
    write_mode(2, MODE_ORDERED);
    check_flow_entry(2);
    check_quiet_state();

    // A write beyond the table is refused
    cfg_access(1'b1, TBL_FLOW, flows, 64'h1, error, read_data);
    if (!error) fail("FLOW write beyond the table was accepted");
  endtask

  // Issue unordered tickets, completing each, until the flow's boundary is retired
  task automatic retire_boundary(input int flow);
    int count = TICKET_HALF - ticket_distance(model.get(flow).boundary,
                                              model.get(flow).next_ticket) + 1;
    bit engine_was = engine_on;
    engine_on = 1'b1;
    engine_percent = 100;
    request(flow, count);
    wait_requests();
    wait_quiet();
    engine_on = engine_was;
    $display("cycle %0d: flow %0d issued %0d tickets, boundary %s", cycle, flow, count,
             model.get(flow).boundary_in_force() ? "still in force" : "retired");
    if (model.get(flow).boundary_in_force()) fail("boundary not retired in the model");
  endtask

  task automatic test_rob_full();
    int expected_issued = rob_entries - 3;
    check_ready_rule = 1'b1;
    request(5, rob_entries + 4);
    repeat (200) @(posedge clk);
    $display("cycle %0d: %0d tickets issued with no completion, ready %0d", cycle, requests_done,
             tkt_ready);
    if (requests_done != expected_issued) begin
      fail($sformatf("%0d tickets issued into an empty reorder buffer of %0d, expected %0d",
                     requests_done, rob_entries, expected_issued));
    end
    if (model.total_outstanding() > rob_entries) fail("more tickets outstanding than entries");
    if (cpl_ready !== 1'b1) fail("completion ready low while the reorder buffer is full");

    // Free one entry at a time
    for (int ticket = 0; ticket < 7; ticket++) begin
      complete(5, TICKET_W'(ticket));
      repeat (30) @(posedge clk);
      if (requests_done != expected_issued + ticket + 1) begin
        fail($sformatf("%0d tickets issued after %0d releases, expected %0d", requests_done,
                       ticket + 1, expected_issued + ticket + 1));
      end
    end
    wait_requests();
    for (int ticket = 7; ticket < rob_entries + 4; ticket++) complete(5, TICKET_W'(ticket));
    wait_quiet();
    check_quiet_state();
    check_flow_entry(5);
  endtask

  task automatic test_wrap();
    int batch = rob_entries - 4;
    int issued = 0;
    while (issued < TICKET_SPACE + 64) begin
      int order[$];
      request(3, batch);
      wait_requests();
      for (int index = 0; index < batch; index++) order.push_back(issued + index);
      order.shuffle();
      foreach (order[index]) begin
        logic [TICKET_W-1:0] ticket = TICKET_W'(order[index]);
        complete(3, ticket, (ticket == 12'd4095) || ($urandom_range(15, 0) == 0));
      end
      issued += batch;
      wait_quiet(8);
      if (issued % 1024 < batch) $display("cycle %0d: %0d tickets of flow 3", cycle, issued);
    end
    check_quiet_state();
    check_flow_entry(3);
  endtask

  // Consecutive tickets completed a set number of cycles apart, forward and reverse
  task automatic test_row1();
    logic [TICKET_W-1:0] base = '0;
    for (int gap = 0; gap <= 8; gap++) begin
      for (int reverse = 0; reverse < 2; reverse++) begin
        request(6, 4);
        wait_requests();
        for (int step = 0; step < 4; step++) begin
          int index = reverse ? 3 - step : step;
          complete(6, ticket_add(base, index), 1'b0, (step == 0) ? 0 : gap);
        end
        base = ticket_add(base, 4);
        wait_quiet(10);
      end
    end

    // Successor completed around the release of its predecessor
    for (int offset = 0; offset <= 8; offset++) begin
      request(7, 2);
      wait_requests();
      complete(7, TICKET_W'(2 * offset));
      complete(7, TICKET_W'(2 * offset + 1), offset % 3 == 2, offset);
      wait_quiet(10);
    end
    check_quiet_state();
  endtask

  // One ordered flow releases a descriptor every cycle
  task automatic test_row2(input int count);
    int first;
    int last;
    request(8, count);
    wait_requests();
    for (int ticket = 0; ticket < count; ticket++) complete(8, TICKET_W'(ticket));
    wait_quiet();
    first = release_cycle[key_of(8, 12'd0)];
    last = release_cycle[key_of(8, TICKET_W'(count - 1))];
    $display("single flow: %0d descriptors released in %0d cycles", count, last - first + 1);
    if (last - first + 1 != count) begin
      fail($sformatf("%0d in-order descriptors took %0d cycles to release", count,
                     last - first + 1));
    end

    // Streaming requests and completions
    if (full) begin
      int stream = 2000;
      engine_on = 1'b1;
      engine_percent = 100;
      engine_in_order = 1'b1;
      first = outputs_seen;
      request(9, stream);
      wait_requests();
      wait_quiet();
      first = release_cycle[key_of(9, 12'd0)];
      last = release_cycle[key_of(9, TICKET_W'(stream - 1))];
      $display("single flow stream: %0d descriptors released in %0d cycles", stream,
               last - first + 1);
      if (last - first + 1 != stream) begin
        fail($sformatf("%0d streamed in-order descriptors took %0d cycles to release", stream,
                       last - first + 1));
      end
    end
    check_quiet_state();
  endtask

  // Release gaps with several flows releasable at once
  task automatic test_target_c(input int most_flows, input int chain);
    int worst[int];
    int histogram[int];
    logic [TICKET_W-1:0] base[int];
    for (int contenders = 1; contenders <= most_flows; contenders++) begin
      for (int flow = 0; flow < contenders; flow++) begin
        base[flow] = model.get(flow).next_ticket;
        request(flow, chain);
      end
      wait_requests();
      for (int flow = 0; flow < contenders; flow++) begin
        for (int step = 1; step < chain; step++) complete(flow, ticket_add(base[flow], step));
      end
      wait_quiet(10);
      for (int flow = 0; flow < contenders; flow++) complete(flow, base[flow]);
      wait_quiet(10);

      worst[contenders] = 0;
      histogram.delete();
      for (int flow = 0; flow < contenders; flow++) begin
        for (int step = 1; step < chain; step++) begin
          int gap = release_gap(flow, ticket_add(base[flow], step));
          if (gap < 0) continue;
          histogram[gap]++;
          if (gap > worst[contenders]) worst[contenders] = gap;
        end
      end
      $write("%0d contending flows: worst gap %0d, gaps", contenders, worst[contenders]);
      foreach (histogram[gap]) $write(" %0d:%0d", gap, histogram[gap]);
      $display("");
      if (contenders <= 4 && worst[contenders] > 4) begin
        fail($sformatf("release gap %0d with %0d contending flows", worst[contenders],
                       contenders));
      end
      if (worst[contenders] > contenders && worst[contenders] > 4) begin
        fail($sformatf("release gap %0d with %0d contending flows exceeds one per other flow",
                       worst[contenders], contenders));
      end
    end
    check_quiet_state();
  endtask

  // Stuck tickets skipped by the timeout
  task automatic test_timeout();
    longint earliest;
    longint latest;
    int gap;
    timeout_cycles = 32'd64;
    timeout_window(timeout_cycles, earliest, latest);

    // One lost completion ahead of completed ones
    request(4, 6);
    wait_requests();
    for (int ticket = 1; ticket < 6; ticket++) complete(4, TICKET_W'(ticket));
    wait_quiet(int'(latest) + 20);
    expire_all();
    if (!release_cycle.exists(key_of(4, 12'd1))) begin
      fail("no release after a timed-out ticket");
      gap = -1;
    end else begin
      gap = release_cycle[key_of(4, 12'd1)] - issue_cycle[key_of(4, 12'd0)];
    end
    $display("ticket 1 released %0d cycles after ticket 0 was issued (window %0d to %0d)", gap,
             earliest, latest);
    if (gap >= 0 && (gap < earliest || gap > latest + 8)) begin
      fail($sformatf("timed-out ticket skipped %0d cycles after issue, window %0d to %0d", gap,
                     earliest, latest));
    end

    // Its completion is late
    complete(4, 12'd0);
    wait_quiet();

    // A dead engine loses its whole flow
    request(10, 8);
    wait_requests();
    repeat (int'(latest) + 40) @(posedge clk);
    expire_all();
    wait_quiet();
    request(10, 2);
    wait_requests();
    complete(10, 12'd8);
    complete(10, 12'd9, 1'b1);
    wait_quiet();
    check_quiet_state();
    $display("%0d tickets timed out", model.cnt.timeouts);
    if (model.cnt.timeouts != 9) begin
      fail($sformatf("%0d tickets timed out, expected 9", model.cnt.timeouts));
    end
    check_flow_entry(4);
    check_flow_entry(10);
  endtask

  // Second mode write while the first boundary is in force
  task automatic test_mode_twice();
    int flow = 5;
    logic [TICKET_W-1:0] base;
    int unordered_before;

    // At once after the first write, both further changes are refused
    write_mode(flow, MODE_UNORDERED);
    request(flow, 4);
    wait_requests();
    write_mode(flow, MODE_ORDERED);
    write_mode(flow, MODE_UNORDERED);
    check_flow_entry(flow);
    for (int ticket = 0; ticket < 4; ticket++) complete(flow, TICKET_W'(ticket));
    wait_quiet();
    check_quiet_state();

    // With the first boundary retired, the switch back is refused while the new one is in force
    retire_boundary(flow);
    base = model.get(flow).next_ticket;
    request(flow, 4);
    wait_requests();
    write_mode(flow, MODE_ORDERED);
    check_flow_entry(flow);
    write_mode(flow, MODE_UNORDERED);
    check_flow_entry(flow);
    unordered_before = int'(cnt.unordered);
    for (int step = 3; step >= 0; step--) complete(flow, ticket_add(base, step));
    wait_quiet();
    check_quiet_state();
    $display("cycle %0d: four held completions gave %0d unordered descriptors, %0d late", cycle,
             int'(cnt.unordered) - unordered_before, cnt.late);
    if (int'(cnt.unordered) - unordered_before != 4 || cnt.late != 0) begin
      fail("held completions of the first mode did not all reach admission as unordered");
    end
    if (model.get(flow).mode != MODE_ORDERED) fail("the planned switch to ordered was refused");
  endtask

  // A completion held past 2,048 further tickets, then a switch to ordered
  task automatic test_old_unordered();
    int flow = 9;
    int contrast = 10;
    logic [TICKET_W-1:0] kept;
    stm_order_cnt_t at_start;

    // Within the limit: ticket 0 comes back after 2,047 further tickets, still unordered
    write_mode(contrast, MODE_UNORDERED);
    request(contrast, 1);
    wait_requests();
    engine_on = 1'b1;
    engine_percent = 100;
    request(contrast, TICKET_HALF - 1);
    wait_requests();
    wait_quiet();
    engine_on = 1'b0;
    at_start = cnt;
    complete(contrast, 12'd0);
    wait_quiet();
    check_quiet_state();
    if (cnt.unordered != at_start.unordered + 1) fail("ticket 0 within the limit was not admitted");

    // Past the limit: the boundary retires, the flow turns ordered and ticket 0 falls in its window
    write_mode(flow, MODE_UNORDERED);
    request(flow, 1);
    wait_requests();
    kept = ticket_add(model.get(flow).next_ticket, -1);
    retire_boundary(flow);
    write_mode(flow, MODE_ORDERED);
    check_flow_entry(flow);
    at_start = cnt;
    stray(flow, kept);
    wait_quiet();
    check_quiet_state();
    $display("cycle %0d: ticket %0d of flow %0d after the switch: unordered +%0d, late +%0d, out of window +%0d",
             cycle, kept, flow, cnt.unordered - at_start.unordered, cnt.late - at_start.late,
             cnt.out_of_window - at_start.out_of_window);
    if (cnt.unordered != at_start.unordered || cnt.released != at_start.released) begin
      fail("a completion held past 2,048 tickets reached admission");
    end
    if (model.rejects == 0) fail("the late completion was not rejected in the model");
    check_flow_entry(flow);
  endtask

  // Second copy of an ordered ticket that comes back just inside the 2,048 tickets
  task automatic test_boundary_duplicate();
    int flow = 12;
    stm_order_cnt_t at_start;

    // Issue ordered ticket 0 and hold both of its copies
    request(flow, 1);
    wait_requests();
    write_mode(flow, MODE_UNORDERED);
    check_flow_entry(flow);

    // Release ticket 0 with the first copy
    complete(flow, 12'd0);
    wait_quiet();
    check_quiet_state();
    if (!release_cycle.exists(key_of(flow, 12'd0))) fail("ticket 0 was not released");

    // Issue and complete 2,047 unordered tickets past ticket 0
    engine_on = 1'b1;
    engine_percent = 100;
    request(flow, TICKET_HALF - 1);
    wait_requests();
    wait_quiet();
    engine_on = 1'b0;
    check_quiet_state();
    $display("cycle %0d: flow %0d next ticket %0d, boundary %0d %s", cycle, flow,
             model.get(flow).next_ticket, model.get(flow).boundary,
             model.get(flow).boundary_in_force() ? "in force" : "retired");
    if (!model.get(flow).boundary_in_force()) fail("boundary retired before ticket B + 2048");

    // Send the second copy
    at_start = cnt;
    stray(flow, 12'd0);
    wait_quiet();
    check_quiet_state();
    $display("cycle %0d: second copy of ticket 0 was %s, late +%0d, unordered +%0d, released +%0d",
             cycle, last_outcome.name(), cnt.late - at_start.late,
             cnt.unordered - at_start.unordered, cnt.released - at_start.released);
    if (last_outcome != CPL_LATE) begin
      fail($sformatf("the model classified the second copy %s", last_outcome.name()));
    end
    if (cnt.late != at_start.late + 1) fail("the second copy was not counted late");
    if (cnt.unordered != at_start.unordered || cnt.released != at_start.released) begin
      fail("the second copy of ticket 0 reached admission");
    end
    check_flow_entry(flow);
  endtask

  // Count the ECC events of the ROB descriptor RAM
  always @(posedge clk) begin
    stm_ecc_evt_t event_now;
    event_now = full ? full_ecc : small_ecc;
    if (rst_n && event_now.single) ecc_single_pulses++;
    if (rst_n && event_now.double) ecc_double_pulses++;
    if (rst_n && (event_now.single || event_now.double)) ecc_entries[int'(event_now.addr)] = 1'b1;
  end

  // Flip bits of every word of the ROB descriptor RAM, as a fault in the RAM would
  function automatic void flip_rob_words(input int bits);
    for (int address = 0; address < rob_entries; address++) begin
      int first = $urandom_range(71, 0);
      for (int index = 0; index < bits; index++) begin
        if (full) u_full.u_rob.u_desc_ram.flip_bit(address, (first + 13 * index) % 72);
        else u_small.u_rob.u_desc_ram.flip_bit(address, (first + 13 * index) % 72);
      end
    end
  endfunction

  // Single-bit errors in the ROB are corrected, double-bit errors drop the descriptor
  task automatic test_rob_ecc();
    int flow = 3;
    int stored = 7;
    for (int round = 0; round < 2; round++) begin
      int bits = round + 1;
      logic [TICKET_W-1:0] base = model.get(flow).next_ticket;
      ecc_entries.delete();

      // Hold the first ticket back so the others wait in the RAM
      request(flow, stored + 1);
      wait_requests();
      for (int index = 1; index <= stored; index++) complete(flow, ticket_add(base, index));
      repeat (40) @(posedge clk);
      flip_rob_words(bits);
      $display("cycle %0d: flipped %0d bits in each of %0d ROB words", cycle, bits, rob_entries);
      if (bits == 1) begin
        model.cnt.ecc_single += stored;
      end else begin
        model.cnt.ecc_double += stored;
        for (int index = 1; index <= stored; index++) ecc_drop[key_of(flow, ticket_add(base, index))] = 1'b1;
      end
      begin
        int seen = outputs_seen;
        complete(flow, base);
        while (outputs_seen == seen) @(posedge clk);
        repeat (40) @(posedge clk);
      end

      // Drops at the end of the flow leave no later release to pass them
      begin
        logic [TICKET_W-1:0] ticket;
        stm_desc_t desc;
        while (ecc_drop.size() > 0 && model.release_next(flow, ticket, desc)) begin
          if (!ecc_drop.exists(key_of(flow, ticket))) fail($sformatf("ticket %0d was not released", ticket));
          ecc_drop.delete(key_of(flow, ticket));
        end
      end
      wait_quiet();
      check_quiet_state();
      $display("cycle %0d: %0d single and %0d double events on %0d entries, %0d descriptors out",
               cycle, ecc_single_pulses, ecc_double_pulses, ecc_entries.size(), outputs_seen);
      if (ecc_entries.size() != stored) fail($sformatf("events on %0d entries, expected %0d", ecc_entries.size(), stored));
    end
    if (ecc_single_pulses != stored || ecc_double_pulses != stored) begin
      fail($sformatf("%0d single and %0d double events, expected %0d each", ecc_single_pulses,
                     ecc_double_pulses, stored));
    end
    if (outputs_seen != stored + 2) fail($sformatf("%0d descriptors out, expected %0d", outputs_seen, stored + 2));
  endtask

  // Unordered flow whose old ordered tickets stay out until its issue reaches B + 2048
  task automatic test_boundary_stall();
    int flow = 13;
    int other = 14;
    int start;
    stm_order_cnt_t at_start;
    timeout_cycles = 0;

    // Ordered tickets 0 to 3, then the switch, with 1 and 2 completed behind 0
    request(flow, 4);
    wait_requests();
    write_mode(flow, MODE_UNORDERED);
    complete(flow, 12'd1);
    complete(flow, 12'd2);
    wait_quiet();
    at_start = cnt;

    // Unordered tickets up to the boundary window's end, then one more and one of another flow
    engine_on = 1'b1;
    engine_percent = 100;
    request(flow, TICKET_HALF + 1);
    request(other, 2);
    start = cycle;
    while (!(response_queue.size() > 0 && response_queue[0].deferred &&
             cycle > response_queue[0].due + 200)) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("the flow never reached the stall");
        return;
      end
    end
    $display("cycle %0d: flow %0d waits at ticket %0d, boundary %0d, %0d requests behind it",
             cycle, flow, model.get(flow).next_ticket, model.get(flow).boundary,
             response_queue.size() - 1);
    if (!model.issue_waits(flow)) fail("the model does not expect the issue to wait");
    if (tkt_ready !== 1'b0) fail("ticket ready high while the flow waits");
    if (cnt.tickets != at_start.tickets + TICKET_HALF) begin
      fail($sformatf("%0d tickets issued before the stall, expected %0d",
                     cnt.tickets - at_start.tickets, TICKET_HALF));
    end

    // The stuck completions come in the old mode, after which the issue goes on
    complete(flow, 12'd3);
    complete(flow, 12'd0);
    wait_requests();
    wait_quiet();
    engine_on = 1'b0;
    check_quiet_state();
    $display("cycle %0d: released +%0d, unordered +%0d, %0d cycles with a request waiting",
             cycle, cnt.released - at_start.released, cnt.unordered - at_start.unordered,
             wait_cycles_seen);
    if (model.get(flow).boundary_in_force()) fail("the boundary was not retired in the model");
    if (cnt.released - at_start.released < 4) fail("the old ordered tickets were not released");
    if (cnt.unordered - at_start.unordered != TICKET_HALF + 1) begin
      fail($sformatf("%0d unordered descriptors, expected %0d", cnt.unordered - at_start.unordered,
                     TICKET_HALF + 1));
    end
    check_flow_entry(flow);
    check_flow_entry(other);
  endtask

  // Ticket issue meeting the release of the flow's last ticket
  task automatic test_issue_release(input int first_offset, input int last_offset);
    int flow = 11;
    int baseline;
    int offsets_seen[int];
    logic [TICKET_W-1:0] ticket;
    enq_ready_percent = 100;
    repeat (2) @(posedge clk);

    // Completion to output of a ticket with nothing ahead of it
    ticket = model.get(flow).next_ticket;
    request(flow);
    wait_requests();
    complete(flow, ticket);
    wait_quiet(10);
    baseline = release_cycle[key_of(flow, ticket)] - complete_cycle[key_of(flow, ticket)];
    $display("cycle %0d: lone ticket out %0d cycles after its completion", cycle, baseline);

    for (int offset = first_offset; offset <= last_offset; offset++) begin
      logic [TICKET_W-1:0] first = model.get(flow).next_ticket;
      logic [TICKET_W-1:0] second = ticket_add(first, 1);
      int first_key = key_of(flow, first);
      int second_key = key_of(flow, second);
      int seen_offset;
      int bound;
      request(flow);
      wait_requests();

      // Request the second ticket offset cycles after the first one's completion
      complete(flow, first, 1'b0, 4);
      request(flow, 1, 4 + offset);
      wait_requests();
      complete(flow, second);
      wait_quiet(10);

      seen_offset = issue_cycle[second_key] - complete_cycle[first_key];
      offsets_seen[seen_offset] = 1;
      if (!release_cycle.exists(second_key)) begin
        fail($sformatf("offset %0d: ticket %0d never released", seen_offset, second));
        continue;
      end
      bound = complete_cycle[second_key] + baseline;
      if (release_cycle[first_key] + 4 > bound) bound = release_cycle[first_key] + 4;
      $display("offset %0d: ticket %0d requested %0d cycles after the output of ticket %0d, out %0d cycles after its completion (bound %0d)",
               seen_offset, second, issue_cycle[second_key] - release_cycle[first_key], first,
               release_cycle[second_key] - complete_cycle[second_key],
               bound - complete_cycle[second_key]);
      if (release_cycle[second_key] > bound) begin
        fail($sformatf("offset %0d: ticket %0d out %0d cycles after its completion, bound %0d",
                       seen_offset, second, release_cycle[second_key] - complete_cycle[second_key],
                       bound - complete_cycle[second_key]));
      end
    end
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      if (!offsets_seen.exists(offset)) fail($sformatf("offset %0d was not reached", offset));
    end
    check_quiet_state();
    check_flow_entry(flow);
  endtask

  // Reset in mid-traffic, then start again from ticket 0
  task automatic test_reset();
    engine_on = 1'b1;
    engine_percent = 50;
    enq_ready_percent = 80;
    for (int index = 0; index < 200; index++) request($urandom_range(flows - 1, 0));
    repeat (150) @(posedge clk);
    $display("cycle %0d: reset in traffic", cycle);
    rst_n <= 1'b0;
    engine_on = 1'b0;
    request_queue.delete();
    completion_queue.delete();
    engine_pool.delete();

    // Keep only the responses that leave before the reset edge
    for (int index = response_queue.size() - 1; index >= 0; index--) begin
      if (response_queue[index].due > cycle + 1) response_queue.delete(index);
    end
    repeat (3) @(posedge clk);

    // Drop the held requests once the drivers have let go of them
    tkt_valid <= 1'b0;
    cpl_valid <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    model = new(flows, rob_entries);
    unordered_expected.delete();
    release_cycle.delete();
    issue_cycle.delete();
    timed_out.delete();
    late_expected.delete();
    reject_pulses = 0;
    timeout_pulses = 0;
    @(posedge clk);
    if (enq_valid === 1'b1 || tkt_ready !== 1'b0) fail("traffic right after reset");
    wait_init();
    test_smoke();
  endtask

  task automatic wait_init();
    int start = cycle;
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
    read_test_args("smoke", 200000);
    select_size();
    flows = full ? FULL_FLOWS : SMALL_FLOWS;
    rob_entries = full ? FULL_ROB : SMALL_ROB;
    model = new(flows, rob_entries);
    $display("order test %s seed %0d, %0d flows, %0d entries", test_name, seed, flows,
             rob_entries);

    fork
      ticket_driver();
      response_checker();
      completion_driver();
      engine();
      enqueue_sink();
      event_monitor();
    join_none

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();

    case (test_name)
      "smoke": test_smoke();
      "random": test_random(full ? 4000 : 3000, full ? 64 : 6);
      "reject": test_reject();
      "mode": test_mode();
      "rob_full": test_rob_full();
      "wrap": test_wrap();
      "row1": test_row1();
      "row2": test_row2(rob_entries - 4);
      "target_c": test_target_c(full ? 8 : 4, full ? 12 : 3);
      "reset": test_reset();
      "timeout": test_timeout();
      "mode_twice": test_mode_twice();
      "old_unordered": test_old_unordered();
      "boundary_duplicate": test_boundary_duplicate();
      "boundary_stall": test_boundary_stall();
      "rob_ecc": test_rob_ecc();
      "issue_release": test_issue_release(-4, 10);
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
