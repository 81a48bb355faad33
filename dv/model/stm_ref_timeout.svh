  // Stuck-ticket timeout model

  localparam int TIMEOUT_TICKS = 17;
  localparam int TIMEOUT_SLICES = 16;
  localparam int LOG_DEPTH = 16;
  localparam int LOG_VALID_BIT = 31;
  localparam logic [15:0] REG_TIMEOUT_LOG_LOST = 16'h0064;
  localparam logic [15:0] REG_LATE_LOG = 16'h0068;

  // Cycles per age tick
  function automatic longint timeout_tick(input logic [31:0] timeout);
    longint tick = longint'(timeout) / TIMEOUT_SLICES;
    return (tick < 1) ? 1 : tick;
  endfunction

  function automatic logic [31:0] pack_log_entry(input int flow, input logic [TICKET_W-1:0] ticket);
    logic [31:0] word = '0;
    word[LOG_VALID_BIT] = 1'b1;
    word[27:16] = FLOW_W'(flow);
    word[11:0] = ticket;
    return word;
  endfunction

  // Timeout or late log: a read removes the oldest entry, a push into a full log is lost
  class ref_event_log;
    logic [31:0] entries[$];
    logic [31:0] lost = '0;

    function automatic void push(input int flow, input logic [TICKET_W-1:0] ticket);
      if (entries.size() >= LOG_DEPTH) lost++;
      else entries.push_back(pack_log_entry(flow, ticket));
    endfunction

    function automatic logic [31:0] read();
      if (entries.size() == 0) return '0;
      return entries.pop_front();
    endfunction

    function automatic void clear();
      entries.delete();
      lost = '0;
    endfunction
  endclass

  // Ordered release with the timeout: wraps ref_order and keeps the timed-out tickets
  class ref_order_timeout;
    ref_order order;
    logic [31:0] timeout = 32'h0000_4000;
    longint engine_lifetime = 32'h0001_0000;
    logic [31:0] timeouts = '0;
    logic [31:0] late_reports = '0;
    ref_event_log timeout_log;
    ref_event_log late_log;
    longint issue_cycle[int];
    longint timeout_cycle[int];
    bit timed_out[int];
    bit skipped[int];

    function new(input ref_order order);
      this.order = order;
      timeout_log = new();
      late_log = new();
    endfunction

    function automatic int key_of(input int flow, input logic [TICKET_W-1:0] ticket);
      return flow * TICKET_SPACE + int'(ticket);
    endfunction

    // Issue a ticket and note its cycle
    function automatic logic [TICKET_W-1:0] issue(input int flow, input longint cycle,
                                                  output stm_mode_e mode);
      logic [TICKET_W-1:0] ticket = order.issue(flow, mode);
      int key = key_of(flow, ticket);
      issue_cycle[key] = cycle;

      // A reissued number ends the memory of its timed-out predecessor
      timed_out.delete(key);
      timeout_cycle.delete(key);
      return ticket;
    endfunction

    function automatic longint age(input int flow, input logic [TICKET_W-1:0] ticket,
                                   input longint cycle);
      int key = key_of(flow, ticket);
      if (!issue_cycle.exists(key)) return -1;
      return cycle - issue_cycle[key];
    endfunction

    // The ticket may have expired by this cycle
    function automatic bit may_have_expired(input int flow, input logic [TICKET_W-1:0] ticket,
                                            input longint cycle);
      longint earliest;
      longint latest;
      if (timeout == 0) return 1'b0;
      timeout_window(timeout, earliest, latest);
      return age(flow, ticket, cycle) >= earliest;
    endfunction

    // First ticket of the flow that is neither completed nor timed out, or -1
    function automatic int first_open(input int flow);
      ref_flow state = order.get(flow);
      logic [TICKET_W-1:0] limit = order.ordered_limit(state);
      for (logic [TICKET_W-1:0] ticket = state.serving; ticket != limit; ticket++) begin
        if (!state.is_completed(ticket)) return int'(ticket);
      end
      return -1;
    endfunction

    // Apply a timeout seen at the output; returns an empty string or what was wrong
    function automatic string time_out(input int flow, input logic [TICKET_W-1:0] ticket,
                                       input longint cycle);
      ref_flow state = order.get(flow);
      int key = key_of(flow, ticket);
      int expected = first_open(flow);
      longint earliest;
      longint latest;
      if (timeout == 0) return "timeout while TIMEOUT is 0";
      if (expected < 0) return "timeout with no incomplete ordered ticket";
      if (expected != int'(ticket)) begin
        return $sformatf("timeout of ticket %0d, first incomplete ticket is %0d", ticket, expected);
      end
      timeout_window(timeout, earliest, latest);
      if (age(flow, ticket, cycle) < earliest) begin
        return $sformatf("timeout %0d cycles after issue, earliest %0d", age(flow, ticket, cycle),
                         earliest);
      end

      // Complete it as a skip that the release passes over without counting
      state.held[key % TICKET_SPACE] = 1'b1;
      state.held_skip[key % TICKET_SPACE] = 1'b1;
      timed_out[key] = 1'b1;
      skipped[key] = 1'b1;
      timeout_cycle[key] = cycle;
      timeouts++;
      timeout_log.push(flow, ticket);
      return "";
    endfunction

    // The block still remembers the timed-out ticket
    function automatic bit remembers(input int flow, input logic [TICKET_W-1:0] ticket,
                                     input longint cycle);
      int key = key_of(flow, ticket);
      return timed_out.exists(key) && cycle < timeout_cycle[key] + engine_lifetime;
    endfunction

    // A request of the flow is held now
    function automatic bit holds(input int flow, input longint cycle);
      return remembers(flow, order.get(flow).next_ticket, cycle);
    endfunction

    // Forget the timed-out tickets whose lifetime has passed
    function automatic void forget(input longint cycle);
      foreach (timed_out[key]) begin
        if (cycle >= timeout_cycle[key] + engine_lifetime) begin
          timed_out.delete(key);
          timeout_cycle.delete(key);
        end
      end
    endfunction

    // Classify a completion; a remembered timed-out ticket is late whatever the window says
    function automatic ref_cpl_e complete(input int flow, input logic [TICKET_W-1:0] ticket,
                                          input bit skip, input stm_desc_t desc,
                                          input longint cycle);
      int key = key_of(flow, ticket);
      ref_cpl_e outcome;
      if (remembers(flow, ticket, cycle) && order.get(flow).mode_of(ticket) == MODE_ORDERED) begin
        timed_out.delete(key);
        timeout_cycle.delete(key);
        order.cnt.late++;
        order.rejects++;
        outcome = CPL_LATE;
      end else begin
        outcome = order.complete(flow, ticket, skip, desc);
      end
      if (outcome == CPL_LATE) begin
        late_reports++;
        late_log.push(flow, ticket);
      end
      return outcome;
    endfunction

    // Pass one completed skip or timed-out ticket at the head of a flow
    function automatic bit pass_skip(input int flow);
      ref_flow state = order.get(flow);
      int slot = int'(state.serving);
      int key = key_of(flow, state.serving);
      if (state.serving == order.ordered_limit(state) || !state.is_completed(state.serving) ||
          !state.held_skip[slot]) begin
        return 1'b0;
      end
      state.held.delete(slot);
      state.held_skip.delete(slot);
      state.held_desc.delete(slot);
      state.serving = ticket_add(state.serving, 1);
      order.ordered_outstanding--;
      issue_cycle.delete(key);
      if (skipped.exists(key)) skipped.delete(key);
      else order.cnt.skips++;
      return 1'b1;
    endfunction

    // Take the next releasable descriptor; timed-out tickets count in neither skips nor releases
    function automatic bit release_next(input int flow, output logic [TICKET_W-1:0] ticket,
                                        output stm_desc_t desc);
      ref_flow state = order.get(flow);
      int slot;
      while (pass_skip(flow)) begin
      end
      if (state.serving == order.ordered_limit(state) || !state.is_completed(state.serving)) begin
        return 1'b0;
      end
      slot = int'(state.serving);
      ticket = state.serving;
      desc = state.held_desc[slot];
      state.held.delete(slot);
      state.held_skip.delete(slot);
      state.held_desc.delete(slot);
      issue_cycle.delete(key_of(flow, ticket));
      state.serving = ticket_add(state.serving, 1);
      order.ordered_outstanding--;
      order.cnt.released++;
      return 1'b1;
    endfunction

    // Pass over the completed skips and timeouts at the head of every flow
    function automatic int settle();
      int left = 0;
      foreach (order.flow_state[flow]) begin
        ref_flow state = order.flow_state[flow];
        while (pass_skip(flow)) begin
        end
        if (state.serving != order.ordered_limit(state) && state.is_completed(state.serving)) left++;
      end
      return left;
    endfunction
  endclass
