  // Stuck-ticket timeout model

  localparam int TIMEOUT_TICKS = 17;
  localparam int TIMEOUT_SLICES = 16;
  localparam int LOG_DEPTH = 16;
  localparam int LOG_VALID_BIT = 31;
  localparam int HOLD_RANGES = 64;
  localparam int SMALL_HOLD_RANGES = 16;
  localparam int RANGE_STEP_MAX = 16;
  localparam int RANGE_SPAN_MAX = 1024;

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

  // One range of timed-out tickets of a flow
  class ref_hold_range;
    int flow;
    logic [TICKET_W-1:0] first;
    logic [TICKET_W-1:0] last;
    longint last_join;

    // Cycles by which the latest end follows the earliest, beyond the lifetime's own spread
    longint spread = 0;

    function new(input int flow, input logic [TICKET_W-1:0] ticket, input longint cycle);
      this.flow = flow;
      first = ticket;
      last = ticket;
      last_join = cycle;
    endfunction

    function automatic bit covers(input int flow, input logic [TICKET_W-1:0] ticket);
      return flow == this.flow && ticket_distance(first, ticket) <= ticket_distance(first, last);
    endfunction

    function automatic bit may_join(input logic [TICKET_W-1:0] ticket);
      int past_last = ticket_distance(last, ticket);
      return past_last >= 1 && past_last <= RANGE_STEP_MAX &&
          ticket_distance(first, ticket) < RANGE_SPAN_MAX;
    endfunction
  endclass

  // Ordered release with the timeout: wraps ref_order and keeps the timed-out tickets
  class ref_order_timeout;
    ref_order order;
    logic [31:0] timeout = 32'h0000_4000;
    longint engine_lifetime = 32'h0001_0000;
    int hold_ranges = HOLD_RANGES;
    logic [31:0] timeouts = '0;
    logic [31:0] late_reports = '0;
    ref_event_log timeout_log;
    ref_event_log late_log;
    longint issue_cycle[int];
    bit skipped[int];

    // Hold table and how sure the model is of it
    ref_hold_range ranges[$];

    // Ordered tickets open at the last soft resets, held apart from the table
    ref_hold_range open_ranges[$];
    int full_table_records = 0;
    bit exact = 1'b1;
    string inexact_reason = "";

    // Cycles of slack around the hold ends, for the record and report latency
    longint hold_slack = 8;

    function new(input ref_order order);
      this.order = order;
      timeout_log = new();
      late_log = new();
    endfunction

    function automatic int key_of(input int flow, input logic [TICKET_W-1:0] ticket);
      return flow * TICKET_SPACE + int'(ticket);
    endfunction

    function automatic void lose_exactness(input string reason);
      if (exact) inexact_reason = reason;
      exact = 1'b0;
    endfunction

    // Hold bounds after the last join: at least the lifetime, at most 17 ticks
    function automatic longint hold_min();
      return engine_lifetime;
    endfunction

    function automatic longint hold_max();
      return TIMEOUT_TICKS * timeout_tick(32'(engine_lifetime));
    endfunction

    // The range is held for certain, or may already be gone
    function automatic bit surely_held(input ref_hold_range range, input longint cycle);
      return cycle < range.last_join + hold_min() - hold_slack;
    endfunction

    function automatic bit surely_gone(input ref_hold_range range, input longint cycle);
      return cycle > range.last_join + range.spread + hold_max() + hold_slack;
    endfunction

    // Drop the ranges whose lifetime has certainly passed
    function automatic void forget(input longint cycle);
      for (int index = ranges.size() - 1; index >= 0; index--) begin
        if (surely_gone(ranges[index], cycle)) ranges.delete(index);
      end
      for (int index = open_ranges.size() - 1; index >= 0; index--) begin
        if (surely_gone(open_ranges[index], cycle)) open_ranges.delete(index);
      end
    endfunction

    // Soft reset: every flow's open ordered tickets are held from now for 17 timeout
    // ticks and then 17 lifetime ticks. A range still held from a soft reset before is
    // joined and held again.
    function automatic void restart(input longint cycle);
      longint tick = timeout_tick(timeout);
      forget(cycle);
      if (engine_lifetime == 0) open_ranges.delete();
      foreach (order.flow_state[flow]) begin
        ref_flow state = order.flow_state[flow];
        int found = -1;
        int open = state.outstanding();
        ref_hold_range range;
        foreach (open_ranges[index]) begin
          if (open_ranges[index].flow == flow) found = index;
        end
        if (found < 0 && (open == 0 || engine_lifetime == 0)) continue;
        if (found >= 0) begin
          range = open_ranges[found];
          if (!surely_held(range, cycle)) begin
            lose_exactness($sformatf("flow %0d range of a soft reset may end at the next one",
                                     flow));
          end
        end else begin
          range = new(flow, state.serving, cycle);
          open_ranges.push_back(range);
        end
        if (open > 0) range.last = ticket_add(order.ordered_limit(state), -1);
        range.last_join = cycle + (TIMEOUT_TICKS - 1) * tick;
        range.spread = tick;
      end
    endfunction

    // Index of the range holding the ticket, or -1
    function automatic int find_range(input int flow, input logic [TICKET_W-1:0] ticket);
      int found = -1;
      foreach (ranges[index]) begin
        if (found < 0 && ranges[index].covers(flow, ticket)) found = index;
      end
      return found;
    endfunction

    // Range of the table or of a soft reset that holds the ticket, or null
    function automatic ref_hold_range covering(input int flow, input logic [TICKET_W-1:0] ticket);
      int found = find_range(flow, ticket);
      if (found >= 0) return ranges[found];
      foreach (open_ranges[index]) begin
        if (open_ranges[index].covers(flow, ticket)) return open_ranges[index];
      end
      return null;
    endfunction

    // The unit may hold back a timeout for lack of ranges: it marks a timeout only while
    // the free ranges exceed the marks not yet recorded by two. Each expired head may be
    // such a mark.
    function automatic bit may_wait_for_room(input longint cycle, input int expired_heads);
      forget(cycle);
      return ranges.size() + expired_heads + 2 > hold_ranges;
    endfunction

    // Issue a ticket and note its cycle
    function automatic logic [TICKET_W-1:0] issue(input int flow, input longint cycle,
                                                  output stm_mode_e mode);
      logic [TICKET_W-1:0] ticket = order.issue(flow, mode);
      int found = find_range(flow, ticket);
      issue_cycle[key_of(flow, ticket)] = cycle;

      // A reissued number shows that its range has ended in the unit
      if (found >= 0) ranges.delete(found);
      for (int index = open_ranges.size() - 1; index >= 0; index--) begin
        if (open_ranges[index].covers(flow, ticket)) open_ranges.delete(index);
      end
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

    // Open ticket at the head once the completed skips before it are passed, or -1
    function automatic int open_head(input int flow);
      ref_flow state = order.get(flow);
      logic [TICKET_W-1:0] limit = order.ordered_limit(state);
      for (logic [TICKET_W-1:0] ticket = state.serving; ticket != limit; ticket++) begin
        if (!state.is_completed(ticket)) return int'(ticket);
        if (!state.held_skip[int'(ticket)]) return -1;
      end
      return -1;
    endfunction

    // Record a timeout in the hold table; returns an empty string or what was wrong
    function automatic string record(input int flow, input logic [TICKET_W-1:0] ticket,
                                     input longint cycle);
      ref_hold_range fresh;
      int oldest = -1;
      if (engine_lifetime == 0) return "";
      forget(cycle);

      // Join a range of the flow
      foreach (ranges[index]) begin
        if (ranges[index].flow == flow && ranges[index].may_join(ticket)) begin
          if (!surely_held(ranges[index], cycle)) begin
            lose_exactness($sformatf("flow %0d ticket %0d joins a range near its end", flow,
                                     ticket));
          end
          ranges[index].last = ticket;
          ranges[index].last_join = cycle;
          return "";
        end
      end

      // A full table in the model means the oldest range has ended in the unit, because the
      // unit records a timeout only into a free range. Ranges age alike, so the oldest ends
      // first, and one still surely held shows a forgotten hold.
      while (ranges.size() >= hold_ranges) begin
        oldest = 0;
        foreach (ranges[index]) begin
          if (ranges[index].last_join < ranges[oldest].last_join) oldest = index;
        end
        if (surely_held(ranges[oldest], cycle)) begin
          return $sformatf("timeout of flow %0d ticket %0d recorded while all %0d ranges are held",
                           flow, ticket, hold_ranges);
        end
        ranges.delete(oldest);
        full_table_records++;
      end
      fresh = new(flow, ticket, cycle);
      ranges.push_back(fresh);
      return "";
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
      skipped[key] = 1'b1;
      timeouts++;
      timeout_log.push(flow, ticket);
      return record(flow, ticket, cycle);
    endfunction

    // The block still remembers the ticket
    function automatic bit remembers(input int flow, input logic [TICKET_W-1:0] ticket,
                                     input longint cycle);
      forget(cycle);
      return covering(flow, ticket) != null;
    endfunction

    // A request of the flow is held for certain, or may be held
    function automatic bit surely_holds(input int flow, input longint cycle);
      ref_hold_range range;
      forget(cycle);
      range = covering(flow, order.get(flow).next_ticket);
      return range != null && surely_held(range, cycle);
    endfunction

    function automatic bit may_hold(input int flow, input longint cycle);
      forget(cycle);
      return covering(flow, order.get(flow).next_ticket) != null;
    endfunction

    // The flow has timed-out tickets remembered; doubt when that depends on a range's end
    function automatic bit flow_remembered(input int flow, input longint cycle, output bit doubt);
      bit sure = 1'b0;
      bit maybe = 1'b0;
      forget(cycle);
      foreach (ranges[index]) begin
        if (ranges[index].flow == flow) begin
          maybe = 1'b1;
          if (surely_held(ranges[index], cycle)) sure = 1'b1;
        end
      end
      doubt = maybe && !sure;
      return sure;
    endfunction

    // Expected outcome of a mode write, without applying it
    function automatic bit mode_write_allowed(input int flow, input stm_mode_e mode,
                                              input longint cycle, output bit doubt);
      ref_flow state = order.get(flow);
      state.remembered = flow_remembered(flow, cycle, doubt);
      if (mode == state.mode || state.boundary_in_force()) doubt = 1'b0;
      return mode == state.mode || !state.pending();
    endfunction

    // Expected FLOW word, with doubt on the pending bit near a range's end
    function automatic logic [63:0] flow_word(input int flow, input longint cycle,
                                              output bit doubt);
      ref_flow state = order.get(flow);
      state.remembered = flow_remembered(flow, cycle, doubt);
      if (state.boundary_in_force()) doubt = 1'b0;
      return order.flow_word(flow);
    endfunction

    // Range that holds the flow's next ticket, or null
    function automatic ref_hold_range holding(input int flow);
      return covering(flow, order.get(flow).next_ticket);
    endfunction

    // Classify a completion; a remembered ticket is late whatever the window says
    function automatic ref_cpl_e complete(input int flow, input logic [TICKET_W-1:0] ticket,
                                          input bit skip, input stm_desc_t desc,
                                          input longint cycle);
      ref_cpl_e outcome;
      ref_hold_range range;
      forget(cycle);
      pass_timeouts(flow);
      range = covering(flow, ticket);

      // A ticket of a soft reset is held only while its flow's mode calls it ordered
      if (range != null && find_range(flow, ticket) < 0 &&
          order.get(flow).mode_of(ticket) != MODE_ORDERED) begin
        range = null;
      end
      if (range != null) begin
        if (!surely_held(range, cycle) && classify(order.get(flow).serving,
                                                   order.ordered_limit(order.get(flow)), ticket,
                                                   1'b0) != CPL_LATE) begin
          lose_exactness($sformatf("flow %0d ticket %0d completed while its range may end", flow,
                                   ticket));
        end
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

    // Pass the timed-out tickets at the head, which the unit has released before their reports
    function automatic void pass_timeouts(input int flow);
      ref_flow state = order.get(flow);
      while (state.serving != order.ordered_limit(state) &&
             skipped.exists(key_of(flow, state.serving)) && pass_skip(flow)) begin
      end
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

    // Pass over the completed skips and timeouts at the head of one flow or of every flow
    function automatic void settle_flow(input int flow);
      while (pass_skip(flow)) begin
      end
    endfunction

    function automatic int settle();
      int left = 0;
      foreach (order.flow_state[flow]) begin
        ref_flow state = order.flow_state[flow];
        settle_flow(flow);
        if (state.serving != order.ordered_limit(state) && state.is_completed(state.serving)) left++;
      end
      return left;
    endfunction
  endclass
