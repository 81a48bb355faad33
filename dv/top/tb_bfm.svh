  // ---------------------------------------------------------------------------
  // Descriptor and item builders

  item_t wheel[WHEEL][$];
  item_t engine_fifo[ENGINES][$];
  item_t direct_items[$];
  longint direct_at[$];
  int engine_turn = 0;

  function automatic int pick_len();
    if (desc_script_len.size() != 0) return desc_script_len.pop_front();
    if (illegal_percent != 0 && $urandom_range(99, 0) < illegal_percent) begin
      if ($urandom_range(1, 0) == 0) return $urandom_range(LEN_MIN - 1, 0);
      return $urandom_range(16383, LEN_MAX + 1);
    end
    if (fixed_len != 0) return fixed_len;
    return $urandom_range(LEN_MAX, LEN_MIN);
  endfunction

  function automatic int pick_queue();
    if (desc_script_queue.size() != 0) return desc_script_queue.pop_front();
    if (traffic_queues.size() == 0) return $urandom_range(QUEUES - 1, 0);
    return traffic_queues[$urandom_range(traffic_queues.size() - 1, 0)];
  endfunction

  // Build a traced descriptor for one ticket
  function automatic item_t make_item(input int flow, input logic [TICKET_W-1:0] ticket, input bit ordered);
    item_t item;
    packet_t entry;
    int unsigned pointer = next_pointer++;
    item.kind = ITEM_NORMAL;
    item.flow = flow;
    item.ticket = ticket;
    item.skip = (skip_percent != 0) && ($urandom_range(99, 0) < skip_percent);
    item.desc.queue = QUEUE_W'(pick_queue());
    item.desc.len = LEN_W'(pick_len());
    item.desc.flags = FLAGS_W'($urandom);
    item.desc.ptr = pointer;
    item.engine = engine_by_flow ? (flow % ENGINES) : $urandom_range(ENGINES - 1, 0);
    item.ahead = 0;
    entry.flow = flow;
    entry.ticket = ticket;
    entry.skip = item.skip;
    entry.ordered = ordered;
    entry.desc = item.desc;
    entry.completed = 1'b0;
    entry.released = 1'b0;
    entry.sent = 1'b0;
    packet[pointer] = entry;
    return item;
  endfunction

  function automatic void schedule_item(input item_t item, input int delay);
    int slot = int'((cycle + 1 + delay) % WHEEL);
    wheel[slot].push_back(item);
    items_waiting++;
  endfunction

  // ---------------------------------------------------------------------------
  // Parser

  // A deferred request may wait in the block; the model issues its ticket only once the
  // block has issued it and the model has seen what it waited for
  typedef struct {
    int flow;
    logic [TICKET_W-1:0] ticket;
    bit ordered;
    longint due;
    bit deferred;
  } pending_rsp_t;

  pending_rsp_t pending_rsp[$];
  pending_rsp_t model_issue_pending[$];
  int deferred_count = 0;
  int waited_responses = 0;
  longint ready_high_count = 0;
  longint ready_high_at[longint];

  // The block may make a request of the flow wait
  function automatic bit issue_may_wait(input int flow);
    if (timeout_mode) return timeout_model.order.issue_waits(flow) || timeout_model.may_hold(flow, cycle);
    return order_model.issue_waits(flow);
  endfunction

  // Record one ticket transfer in the model
  function automatic void ticket_transfer(input int flow);
    pending_rsp_t entry;
    stm_mode_e mode;
    entry.flow = flow;
    entry.due = cycle + TICKET_LATENCY;
    entry.deferred = (deferred_count > 0) || (model_issue_pending.size() > 0) || issue_may_wait(flow);
    if (entry.deferred) begin
      deferred_count++;
    end else begin
      if (timeout_mode) entry.ticket = timeout_model.issue(flow, cycle, mode);
      else entry.ticket = order_model.issue(flow, mode);
      entry.ordered = (mode == MODE_ORDERED);
    end
    pending_rsp.push_back(entry);
    tickets_sent++;
  endfunction

  // Issue the waited tickets in the model in request order, once it no longer holds them
  function automatic void issue_waited();
    while (model_issue_pending.size() > 0 && !issue_may_wait(model_issue_pending[0].flow)) begin
      pending_rsp_t entry = model_issue_pending.pop_front();
      stm_mode_e mode;
      logic [TICKET_W-1:0] ticket;
      if (timeout_mode) ticket = timeout_model.issue(entry.flow, entry.due, mode);
      else ticket = order_model.issue(entry.flow, mode);
      if (ticket != entry.ticket)
        fail($sformatf("the model issued ticket %0d to flow %0d, the block %0d", ticket, entry.flow, entry.ticket));
      entry.ordered = (mode == MODE_ORDERED);
      ticket_issued(entry);
    end
  endfunction

  // Check a response that came after a wait: in order, never early, and with ready low
  // from the request's own response time until the ticket left the issue pipeline
  function automatic void waited_response(input pending_rsp_t entry);
    logic [TICKET_W-1:0] ticket;
    ref_flow state = timeout_mode ? timeout_model.order.get(entry.flow) : order_model.get(entry.flow);
    deferred_count--;
    if (cycle > entry.due) waited_responses++;
    if (cycle < entry.due) fail($sformatf("early ticket response for flow %0d", entry.flow));
    if (cycle - 2 >= entry.due && ready_high_at.exists(entry.due - 1) && ready_high_at.exists(cycle - 2) &&
        ready_high_at[cycle - 2] != ready_high_at[entry.due - 1])
      fail($sformatf("ticket ready high while a request of flow %0d waited", entry.flow));
    ticket = state.next_ticket;
    foreach (model_issue_pending[index]) if (model_issue_pending[index].flow == entry.flow) ticket++;
    if (int'(tkt_rsp_flow) != entry.flow || tkt_rsp_ticket != ticket)
      fail($sformatf("ticket response flow %0d ticket %0d, expected flow %0d ticket %0d", tkt_rsp_flow,
                     tkt_rsp_ticket, entry.flow, ticket));
    entry.ticket = ticket;
    entry.due = cycle - TICKET_LATENCY;
    model_issue_pending.push_back(entry);
  endfunction

  // Hand an issued ticket to an engine
  function automatic void ticket_issued(input pending_rsp_t entry);
    item_t item = make_item(entry.flow, entry.ticket, entry.ordered);
    if (manual_flow.exists(entry.flow)) begin
      held_items.push_back(item);
      return;
    end
    schedule_item(item, (latency_fixed >= 0) ? latency_fixed : $urandom_range(latency_max, 0));
    if (entry.ordered && out_of_window_percent != 0 && $urandom_range(99, 0) < out_of_window_percent) begin
      item_t bogus = item;
      bogus.kind = ITEM_OUT_OF_WINDOW;
      bogus.ahead = $urandom_range(200, 40);
      bogus.desc.ptr = 32'hFFFF_FFFF;
      schedule_item(bogus, $urandom_range(latency_max, 0));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!parser_manual) tkt_valid <= 1'b0;
      pending_rsp.delete();
      model_issue_pending.delete();
      deferred_count = 0;
    end else begin
      // Check responses
      ready_high_count += longint'(tkt_ready === 1'b1);
      ready_high_at[cycle] = ready_high_count;
      if (ready_high_at.exists(cycle - 64)) ready_high_at.delete(cycle - 64);
      issue_waited();
      if (tkt_rsp_valid && pending_rsp.size() != 0 && pending_rsp[0].deferred) begin
        waited_response(pending_rsp.pop_front());
      end else if (pending_rsp.size() != 0 && pending_rsp[0].deferred) begin
        // Still waiting
      end else if (tkt_rsp_valid) begin
        if (pending_rsp.size() == 0) begin
          fail($sformatf("ticket response flow %0d ticket %0d with no request", tkt_rsp_flow, tkt_rsp_ticket));
        end else begin
          automatic pending_rsp_t entry = pending_rsp.pop_front();
          if (cycle != entry.due)
            fail($sformatf("ticket response for flow %0d at cycle %0d, expected %0d", entry.flow, cycle, entry.due));
          if (int'(tkt_rsp_flow) != entry.flow || tkt_rsp_ticket != entry.ticket)
            fail($sformatf("ticket response flow %0d ticket %0d, expected flow %0d ticket %0d", tkt_rsp_flow,
                           tkt_rsp_ticket, entry.flow, entry.ticket));
          ticket_issued(entry);
        end
      end else if (pending_rsp.size() != 0 && pending_rsp[0].due <= cycle) begin
        fail($sformatf("missing ticket response for flow %0d ticket %0d", pending_rsp[0].flow, pending_rsp[0].ticket));
        void'(pending_rsp.pop_front());
      end

      // Drive requests
      if (!parser_manual) begin
        if (tkt_valid && tkt_ready) ticket_transfer(int'(tkt_flow));
        if (!tkt_valid || tkt_ready) begin
          automatic int flow = -1;
          if (parser_script.size() != 0) begin
            flow = parser_script.pop_front();
          end else if (parser_on && parser_flows.size() != 0 && $urandom_range(99, 0) < parser_percent) begin
            flow = parser_flows[$urandom_range(parser_flows.size() - 1, 0)];
            if (flow_paused.exists(flow)) flow = -1;
          end
          tkt_valid <= (flow >= 0);
          tkt_flow  <= (flow >= 0) ? FLOW_W'(flow) : FLOW_W'($urandom);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engines and the completion port

  // Record one completion transfer in the model
  function automatic void completion_transfer(input item_t item);
    ref_cpl_e outcome;
    if (timeout_mode) outcome = timeout_model.complete(item.flow, item.ticket, item.skip, item.desc, cycle);
    else outcome = order_model.complete(item.flow, item.ticket, item.skip, item.desc);
    completions_sent++;
    case (item.kind)
      ITEM_NORMAL: begin
        if (outcome != CPL_ACCEPT && outcome != CPL_UNORDERED) begin
          fail($sformatf("model rejects first completion of flow %0d ticket %0d (%s)", item.flow, item.ticket,
                         outcome.name()));
        end
        if (packet.exists(item.desc.ptr)) begin
          packet[item.desc.ptr].completed = 1'b1;
          packet[item.desc.ptr].ordered = (outcome == CPL_ACCEPT);
        end
        if (!item.skip) pending_release++;
        if (outcome == CPL_ACCEPT && resend_percent != 0 && $urandom_range(99, 0) < resend_percent) begin
          item_t copy = item;
          copy.kind = ITEM_RESEND;
          schedule_item(copy, $urandom_range(resend_delay_max, 1));
        end
      end
      ITEM_RESEND: begin
        resends_sent++;
        rejects_sent++;
        if (outcome != CPL_DUPLICATE && outcome != CPL_LATE)
          fail($sformatf("resent completion of flow %0d ticket %0d classified %s by the model", item.flow,
                         item.ticket, outcome.name()));
      end
      ITEM_OUT_OF_WINDOW: begin
        rejects_sent++;
        if (outcome != CPL_OUT_OF_WINDOW)
          fail($sformatf("bogus completion of flow %0d ticket %0d classified %s by the model", item.flow,
                         item.ticket, outcome.name()));
      end
      default: begin
        if (outcome != CPL_ACCEPT && outcome != CPL_UNORDERED) rejects_sent++;
        else if (!item.skip) pending_release++;
      end
    endcase
  endfunction

  // Choose the next completion, direct items first
  function automatic bit next_completion(output item_t item);
    if (direct_items.size() != 0 && direct_at[0] <= cycle) begin
      item = direct_items.pop_front();
      void'(direct_at.pop_front());
      return 1'b1;
    end
    if (cpl_idle_percent != 0 && $urandom_range(99, 0) < cpl_idle_percent) return 1'b0;
    for (int step = 0; step < ENGINES; step++) begin
      int engine = (engine_turn + step) % ENGINES;
      if (engine_fifo[engine].size() != 0) begin
        item = engine_fifo[engine].pop_front();
        engine_turn = (engine + 1) % ENGINES;
        items_waiting--;
        if (item.kind == ITEM_OUT_OF_WINDOW) begin
          ref_flow state = order_model.get(item.flow);
          if (state.mode_of(state.next_ticket) != MODE_ORDERED ||
              !top_out_of_window_safe(state.outstanding(), item.ahead))
            return 1'b0;
          item.ticket = top_out_of_window_ticket(state.next_ticket, item.ahead);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  item_t cpl_item;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!cpl_manual) cpl_valid <= 1'b0;
      for (int slot = 0; slot < WHEEL; slot++) wheel[slot].delete();
      for (int engine = 0; engine < ENGINES; engine++) engine_fifo[engine].delete();
      direct_items.delete();
      direct_at.delete();
    end else begin
      // Move due items to their engines
      begin
        automatic int slot = int'(cycle % WHEEL);
        while (wheel[slot].size() != 0) begin
          automatic item_t item = wheel[slot].pop_front();
          engine_fifo[item.engine].push_back(item);
        end
      end

      if (!cpl_manual) begin
        if (cpl_valid && cpl_ready) completion_transfer(cpl_item);
        if (!cpl_valid || cpl_ready) begin
          item_t item;
          if (next_completion(item)) begin
            cpl_item <= item;
            cpl_valid <= 1'b1;
            cpl_flow <= FLOW_W'(item.flow);
            cpl_ticket <= item.ticket;
            cpl_skip <= item.skip;
            cpl_desc <= item.desc;
          end else begin
            cpl_valid <= 1'b0;
            cpl_flow <= FLOW_W'($urandom);
            cpl_desc <= {$urandom, $urandom};
          end
        end
      end
    end
  end

  // Queue a completion for an exact cycle
  function automatic void complete_at(input item_t item, input longint at);
    direct_items.push_back(item);
    direct_at.push_back(at);
  endfunction

  // ---------------------------------------------------------------------------
  // Release monitor on the order-to-buffer-manager interface

  function automatic void release_seen(input stm_desc_t desc);
    int unsigned pointer = desc.ptr;
    packet_t entry;
    ref_bufmgr_admit_check(desc);
    if (!packet.exists(pointer)) begin
      fail($sformatf("released descriptor with unknown pointer %0d", pointer));
      return;
    end
    entry = packet[pointer];
    if (!entry.completed) fail($sformatf("pointer %0d released before its completion", pointer));
    if (entry.released) fail($sformatf("pointer %0d (flow %0d ticket %0d) released twice", pointer, entry.flow, entry.ticket));
    if (entry.skip) fail($sformatf("skip of flow %0d ticket %0d released", entry.flow, entry.ticket));
    if (desc !== entry.desc) fail($sformatf("pointer %0d released as %h, completed as %h", pointer, desc, entry.desc));
    if (entry.ordered) begin
      logic [TICKET_W-1:0] ticket;
      stm_desc_t expected;
      bit found;
      if (timeout_mode) begin
        apply_timeouts(entry.flow, 1'b0);
        found = timeout_model.release_next(entry.flow, ticket, expected);
      end else begin
        found = order_model.release_next(entry.flow, ticket, expected);
      end
      if (!found) begin
        fail($sformatf("flow %0d released ticket %0d while an earlier ticket is not completed", entry.flow,
                       entry.ticket));
      end else if (ticket != TICKET_W'(entry.ticket)) begin
        fail($sformatf("flow %0d released ticket %0d, expected ticket %0d", entry.flow, entry.ticket, ticket));
      end
    end
    packet[pointer].released = 1'b1;
    pending_release--;
    releases_seen++;
    if (log_enq) begin
      enq_log_cycle.push_back(cycle);
      enq_log_flow.push_back(entry.flow);
      enq_log_ticket.push_back(entry.ticket);
      enq_log_stalls.push_back(enq_stall_cycles);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Timeouts of lost tickets in the model

  // The top level does not see a timeout when it happens, so the model skips a
  // lost head either when a later ticket of its flow is released (it may have
  // expired) or once it has surely been skipped (17 ticks and 8 cycles of
  // pipeline, with room in the hold table). Tests space the losses of different
  // flows so both give one order.
  bit lost_ticket[int];
  int lost_flows[$];

  function automatic void lose_ticket(input int flow, input logic [TICKET_W-1:0] ticket);
    lost_ticket[timeout_model.key_of(flow, ticket)] = 1'b1;
    if (!listed(flow, lost_flows)) lost_flows.push_back(flow);
  endfunction

  // Flows whose head is an expired lost ticket, each of which may take a range
  function automatic int lost_heads();
    int count = 0;
    foreach (lost_flows[index]) begin
      int head = timeout_model.first_open(lost_flows[index]);
      if (head >= 0 && lost_ticket.exists(timeout_model.key_of(lost_flows[index], TICKET_W'(head))) &&
          timeout_model.may_have_expired(lost_flows[index], TICKET_W'(head), cycle))
        count++;
    end
    return count;
  endfunction

  function automatic void apply_timeouts(input int flow, input bit surely);
    longint earliest;
    longint latest;
    timeout_window(timeout_model.timeout, earliest, latest);
    forever begin
      int head = timeout_model.first_open(flow);
      int key;
      bit due;
      string problem;
      if (head < 0) break;
      key = timeout_model.key_of(flow, TICKET_W'(head));
      if (!lost_ticket.exists(key)) break;
      // A timeout may also wait while the hold table could be short of ranges
      if (surely) due = timeout_model.age(flow, TICKET_W'(head), cycle) >= latest + 8 &&
          !timeout_model.may_wait_for_room(cycle, lost_heads());
      else due = timeout_model.may_have_expired(flow, TICKET_W'(head), cycle);
      if (!due) break;
      problem = timeout_model.time_out(flow, TICKET_W'(head), cycle);
      if (problem != "") fail($sformatf("timeout of flow %0d ticket %0d: %s", flow, head, problem));
      lost_ticket.delete(key);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && timeout_mode) begin
      foreach (lost_flows[index]) apply_timeouts(lost_flows[index], 1'b1);
    end
  end

  // Admission in the model, in the order the buffer manager sees the descriptors
  function automatic void ref_bufmgr_admit_check(input stm_desc_t desc);
    void'(buf_model.admit(desc));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (enq_valid && !enq_ready) enq_stall_cycles++;
      if (enq_valid && enq_ready) release_seen(enq_desc);
    end
  end

  // ---------------------------------------------------------------------------
  // Egress: dequeue scoreboard, credits and sync requests

  logic [CREDIT_W-1:0] egress_received[PORTS];
  logic [CREDIT_W-1:0] egress_consumed[PORTS];
  logic [CREDIT_W-1:0] egress_returned[PORTS];
  logic [CREDIT_W-1:0] block_consumed[PORTS];
  longint last_credit_event[PORTS];
  longint expiry_at[PORTS];
  bit expiry_open[PORTS];
  bit expiry_optional[PORTS];
  longint outstanding_since[PORTS];
  longint sync_answer_at[PORTS];
  bit sync_answer_due[PORTS];
  bit sync_answer_lost[PORTS];
  int return_turn = 0;
  longint calendar_relax_until = 0;
  longint port_sends[PORTS];
  longint port_syncs[PORTS];

  function automatic int check_limit(input int port);
    if (cycle < port_limit_relax_until[port]) return port_limit_relaxed[port];
    return port_limit[port];
  endfunction

  function automatic bit port_named(input int port);
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
      if (int'(calendar[slot]) == port) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void send_seen(input int port, input stm_desc_t desc);
    stm_desc_t expected;
    int queue = int'(desc.queue);
    int unsigned pointer = desc.ptr;
    if (!buf_model.dequeue(queue, expected)) begin
      fail($sformatf("port %0d sent pointer %0d from queue %0d, which holds nothing", port, pointer, queue));
    end else if (expected !== desc) begin
      fail($sformatf("queue %0d sent pointer %0d, expected pointer %0d first", queue, pointer, expected.ptr));
    end
    if (port != int'(group_port[buf_model.group_of[queue]]) &&
        !(layout_moving && port == int'(group_port_next[buf_model.group_of[queue]])))
      fail($sformatf("queue %0d of group %0d sent on port %0d, expected port %0d", queue, buf_model.group_of[queue],
                     port, group_port[buf_model.group_of[queue]]));
    if (cycle >= calendar_relax_until && !port_named(port)) fail($sformatf("port %0d sent although no calendar slot names it", port));
    if (packet.exists(pointer)) begin
      if (packet[pointer].sent) fail($sformatf("pointer %0d sent twice", pointer));
      packet[pointer].sent = 1'b1;
    end
    sends_seen++;
    port_sends[port]++;
    if (log_deq) begin
      deq_log_queue.push_back(queue);
      deq_log_port.push_back(port);
      deq_log_len.push_back(int'(desc.len));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!egress_manual) crd_valid <= 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        egress_received[port] = '0;
        egress_consumed[port] = '0;
        egress_returned[port] = '0;
        block_consumed[port] = '0;
        last_credit_event[port] = cycle;
        expiry_open[port] = 1'b0;
        outstanding_since[port] = cycle;
        sync_answer_due[port] = 1'b0;
        port_sends[port] = 0;
        port_syncs[port] = 0;
      end
    end else begin
      // Receive and check the credit limit against what reached the block
      if (deq_valid) begin
        automatic int port = int'(deq_port);
        if (credit_outstanding(egress_received[port], block_consumed[port]) == 0) outstanding_since[port] = cycle;
        egress_received[port]++;
        if (top_credit_overrun(egress_received[port], block_consumed[port], check_limit(port)))
          fail($sformatf("port %0d holds %0d descriptors outstanding, limit %0d", port,
                         credit_outstanding(egress_received[port], block_consumed[port]), check_limit(port)));
        send_seen(port, deq_desc);
      end

      // Returns sampled by the block in this cycle
      // A return after the expiry may cancel the request that is waiting for its turn
      if (crd_valid) begin
        block_consumed[crd_port] = crd_count;
        last_credit_event[crd_port] = cycle;
        if (expiry_open[crd_port]) expiry_optional[crd_port] = 1'b1;
      end

      // Interval expiry, counted from the last return, sync request or first send
      for (int port = 0; port < PORTS; port++) begin
        automatic longint restart = (last_credit_event[port] > outstanding_since[port]) ? last_credit_event[port] :
            outstanding_since[port];
        if (resync_interval != 0 && credit_outstanding(egress_received[port], block_consumed[port]) != 0 &&
            cycle - restart == longint'(resync_interval) - SYNC_EARLY) begin
          expiry_at[port] = cycle;
          expiry_open[port] = 1'b1;
          expiry_optional[port] = 1'b0;
        end
      end

      // Sync requests, each after an expiry and within its turn among the ports
      if (sync_valid) begin
        automatic int port = int'(sync_port);
        syncs_seen++;
        port_syncs[port]++;
        if (cycle > resync_changed_at + SYNC_SLACK) begin
          if (resync_interval == 0)
            fail($sformatf("sync request on port %0d with RESYNC_INTERVAL 0", port));
          else if (!expiry_open[port])
            fail($sformatf("sync request on port %0d before its interval of %0d quiet cycles", port, resync_interval));
          else if (top_sync_missing(cycle - expiry_at[port], SYNC_EARLY, SYNC_SLACK))
            fail($sformatf("sync request on port %0d came %0d cycles after its interval", port,
                           cycle - expiry_at[port] - SYNC_EARLY));
        end
        expiry_open[port] = 1'b0;
        last_credit_event[port] = cycle;
        sync_answer_due[port] = 1'b1;
        sync_answer_at[port] = cycle + $urandom_range(sync_answer_delay, 1);
        sync_answer_lost[port] = (answer_lost_percent != 0) && ($urandom_range(99, 0) < answer_lost_percent);
      end

      // Missing sync requests
      for (int port = 0; port < PORTS; port++) begin
        if (expiry_open[port] && !expiry_optional[port] && cycle > resync_changed_at + SYNC_SLACK &&
            top_sync_missing(cycle - expiry_at[port], SYNC_EARLY, SYNC_SLACK + 4)) begin
          fail($sformatf("port %0d outstanding %0d with no return and no sync request %0d cycles after its interval",
                         port, credit_outstanding(egress_received[port], block_consumed[port]),
                         cycle - expiry_at[port] - SYNC_EARLY));
          expiry_open[port] = 1'b0;
        end
      end

      // Consume, with stalls
      for (int port = 0; port < PORTS; port++) begin
        if (stall_toggle_permille != 0 && $urandom_range(999, 0) < stall_toggle_permille)
          port_frozen[port] = !port_frozen[port];
        if (!port_frozen[port] && egress_consumed[port] != egress_received[port] &&
            $urandom_range(99, 0) < consume_percent)
          egress_consumed[port]++;
      end

      // Return one running count per cycle, sync answers first
      if (!egress_manual) begin
        automatic int chosen = -1;
        automatic bit lost = 1'b0;
        for (int port = 0; port < PORTS && chosen < 0; port++) begin
          if (sync_answer_due[port] && sync_answer_at[port] <= cycle) begin
            chosen = port;
            lost = sync_answer_lost[port];
            sync_answer_due[port] = 1'b0;
          end
        end
        for (int step = 0; step < PORTS && chosen < 0; step++) begin
          automatic int port = (return_turn + step) % PORTS;
          if (egress_consumed[port] != egress_returned[port] && (return_gap == 0 || $urandom_range(return_gap, 0) == 0)) begin
            chosen = port;
            lost = (lost_percent != 0) && ($urandom_range(99, 0) < lost_percent);
            return_turn = (port + 1) % PORTS;
          end
        end
        if (chosen >= 0) begin
          egress_returned[chosen] = egress_consumed[chosen];
          crd_valid <= !lost;
          crd_port <= PORT_W'(chosen);
          crd_count <= egress_consumed[chosen];
        end else begin
          crd_valid <= 1'b0;
          crd_port <= PORT_W'($urandom);
          crd_count <= CREDIT_W'($urandom);
        end
      end
    end
  end
