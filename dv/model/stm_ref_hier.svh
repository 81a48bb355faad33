  // ---------------------------------------------------------------------------
  // Hierarchy expectations: shaped rates, arbitration shares and the layout switch

  localparam real CLOCK_HZ = 450.0e6;
  localparam longint SHAPE_WINDOW = 1000000;
  localparam real SHAPE_TOLERANCE = 0.01;
  localparam real RATE_UNLIMITED = 1.0e12;
  localparam int SHARE_PICKS_IN_FLIGHT = 16;

  // Table rates and bytes, on top of the token-bucket functions
  function automatic logic [RATE_W-1:0] rate_of_gbps(input real gbps);
    return RATE_W'(shape_rate_of(gbps, CLOCK_HZ / 1.0e6));
  endfunction

  function automatic real rate_bytes(input logic [RATE_W-1:0] rate);
    return real'(rate) / real'(SHAPE_ONE);
  endfunction

  // Shape table word: [32:0] rate, [63:40] burst
  function automatic logic [63:0] pack_shape(input logic [RATE_W-1:0] rate,
                                             input logic [BURST_W-1:0] burst);
    logic [63:0] word = '0;
    word[RATE_W-1:0] = rate;
    word[40+:BURST_W] = burst;
    return word;
  endfunction

  function automatic bit shape_write_refused(input logic [RATE_W-1:0] rate,
                                             input logic [BURST_W-1:0] burst);
    return !shape_write_ok(longint'(rate), longint'(burst));
  endfunction

  function automatic real debt_allowance_bytes(input logic [RATE_W-1:0] peak);
    return real'(shape_allowance(longint'(peak))) / real'(SHAPE_ONE);
  endfunction

  // Most bytes a shaped node can send in an interval, because its tokens start
  // at most at the burst and end at least at minus the allowance
  function automatic real shape_interval_max(input logic [RATE_W-1:0] peak,
                                             input logic [BURST_W-1:0] burst,
                                             input longint cycles);
    return real'(burst) + debt_allowance_bytes(peak) + rate_bytes(peak) * real'(cycles);
  endfunction

  // Tolerance of a peak rate over a window, 1% or one maximum frame
  function automatic real shape_tolerance(input real bytes_per_cycle, input longint cycles);
    real share = SHAPE_TOLERANCE * bytes_per_cycle * real'(cycles);
    return (share > real'(LEN_MAX)) ? share : real'(LEN_MAX);
  endfunction

  // Tolerance of a rate that comes from DWRR sharing, one quantum plus one
  // maximum frame per pick in flight, and never tighter than the peak rule
  function automatic real share_tolerance(input real bytes_per_cycle, input longint cycles,
                                          input int quantum);
    real dwrr = real'(quantum) + real'(SHARE_PICKS_IN_FLIGHT * LEN_MAX);
    real peak_rule = shape_tolerance(bytes_per_cycle, cycles);
    return (dwrr > peak_rule) ? dwrr : peak_rule;
  endfunction

  // Most picks of one child whose length is not yet known, because a length
  // is known at most 24 cycles after its pick
  localparam int DWRR_PICKS_IN_FLIGHT_MAX = 24;

  // Largest difference over any window between a child's bytes and its share
  // of its class by quanta, while it stays backlogged in that class
  function automatic real dwrr_window_bound(input int quantum);
    return real'(quantum) + real'(DWRR_PICKS_IN_FLIGHT_MAX * LEN_MAX);
  endfunction

  // Split of a shaped parent when every pick of a green child, in either
  // class, uses its committed tokens. Every child then gets one quantum per
  // round of the red class, and a child whose committed rate is above that
  // takes green turns up to its committed rate. Find the round rate by
  // bisection, so each child gets the larger of its rounds and its committed rate.
  function automatic void shaped_round_share(input real capacity, input real committed[], input int quantum[],
                                             output real alloc[]);
    real low = 0.0;
    real high = capacity / real'(QUANTUM_MIN);
    alloc = new[committed.size()];
    repeat (80) begin
      real rounds = (low + high) / 2.0;
      real total = 0.0;
      foreach (committed[child]) begin
        real turns = rounds * real'(quantum[child]);
        total += (committed[child] > turns) ? committed[child] : turns;
      end
      if (total > capacity) high = rounds;
      else low = rounds;
    end
    foreach (committed[child]) begin
      real turns = low * real'(quantum[child]);
      alloc[child] = (committed[child] > turns) ? committed[child] : turns;
    end
  endfunction

  // Cycles from the start of a backlog until a node is first held back, when it
  // could otherwise send at the given rate. A node that is never held back gets -1.
  function automatic longint shape_first_park(input logic [RATE_W-1:0] peak,
                                              input logic [BURST_W-1:0] burst,
                                              input real carried);
    real excess = carried - rate_bytes(peak);
    if (peak == '0 || excess <= 0.0) return -1;
    return longint'((real'(burst) + debt_allowance_bytes(peak)) / excess) + 1;
  endfunction

  // Longest wait after a rewrite of a parked node with no pick in flight. Its
  // debt is clamped to the new allowance, and it is pickable again once its
  // tokens are back at one maximum frame less that allowance.
  function automatic longint shape_rewrite_wait(input logic [RATE_W-1:0] peak);
    real deficit = real'(LEN_MAX);
    return longint'(deficit / rate_bytes(peak)) + 1;
  endfunction

  // Peak tokens of a node that has held backlog since its first charge, so its
  // bucket has not been full since then
  function automatic longint shape_tokens_backlogged(input logic [RATE_W-1:0] peak,
                                                     input logic [BURST_W-1:0] burst,
                                                     input longint first_charge,
                                                     input longint charged_bytes,
                                                     input longint now);
    return shape_bytes(longint'(burst)) + longint'(peak) * (now - first_charge) -
        shape_bytes(charged_bytes);
  endfunction

  // Due time of a parked node whose peak bucket is rewritten at the given
  // cycle: its tokens are kept and clamped, and its wait is computed again
  // with the new rate. A node that is pickable at once is due at the write.
  function automatic longint shape_rewrite_due(input longint tokens,
                                               input logic [RATE_W-1:0] old_peak,
                                               input logic [RATE_W-1:0] peak,
                                               input logic [BURST_W-1:0] burst,
                                               input longint now);
    longint kept = shape_rewrite(tokens, longint'(old_peak), longint'(peak), longint'(burst));
    return shape_due(now, kept, longint'(peak));
  endfunction

  // Frame length that brings a node, whose tokens were zero after its first
  // charge, back to pickable at the target cycle after a second charge
  function automatic int shape_len_due_at(input logic [RATE_W-1:0] peak, input longint first_charge,
                                          input longint target);
    real len = rate_bytes(peak) * real'(target - first_charge) + debt_allowance_bytes(peak) - real'(LEN_MAX);
    if (len < real'(LEN_MIN)) return LEN_MIN;
    if (len > real'(LEN_MAX)) return LEN_MAX;
    return int'(len);
  endfunction

  // Due time of such a node after the second charge of the given length
  function automatic real shape_due_after(input logic [RATE_W-1:0] peak, input longint first_charge,
                                          input int len);
    return real'(first_charge) + (real'(len) + real'(LEN_MAX) - debt_allowance_bytes(peak)) / rate_bytes(peak);
  endfunction

  // Weighted max-min sharing of a capacity among children with caps, added in
  // place, so every child gets its demand or the common level times its weight
  function automatic void water_fill(input real capacity, input real demand[], input real weight[],
                                     input bit member[], inout real alloc[]);
    bit open[];
    real left = capacity;
    bit changed;
    open = new[demand.size()];
    foreach (demand[child]) begin
      open[child] = member[child] && weight[child] > 0.0 && demand[child] > 0.0;
    end
    do begin
      real weight_sum = 0.0;
      real level;
      changed = 1'b0;
      foreach (open[child]) if (open[child]) weight_sum += weight[child];
      if (weight_sum == 0.0 || left <= 0.0) break;
      level = left / weight_sum;
      foreach (open[child]) begin
        if (open[child] && demand[child] <= level * weight[child]) begin
          alloc[child] += demand[child];
          left -= demand[child];
          open[child] = 1'b0;
          changed = 1'b1;
        end
      end
      if (!changed) begin
        foreach (open[child]) if (open[child]) alloc[child] += level * weight[child];
        left = 0.0;
      end
    end while (changed);
  endfunction

  // Share a parent's capacity among its children by its arbitration mode. SP
  // serves classes in order, DWRR shares one class by quanta, and shaped mode
  // serves committed rates first and shares the rest by quanta.
  function automatic void arbitrate(input stm_arb_e mode, input real capacity, input real demand[],
                                    input int quantum[], input int priority_level[],
                                    input real committed[], output real alloc[]);
    int count = demand.size();
    real weight[];
    bit member[];
    real left = capacity;
    alloc = new[count];
    weight = new[count];
    member = new[count];
    foreach (demand[child]) begin
      alloc[child] = 0.0;
      weight[child] = real'(quantum[child]);
    end
    case (mode)
      ARB_SP: begin
        for (int class_id = 0; class_id < CLASSES; class_id++) begin
          real served_before = 0.0;
          real served_after = 0.0;
          foreach (demand[child]) begin
            member[child] = priority_level[child] == class_id;
            served_before += alloc[child];
          end
          water_fill(left, demand, weight, member, alloc);
          foreach (alloc[child]) served_after += alloc[child];
          left -= served_after - served_before;
        end
      end
      ARB_SHAPED: begin
        real green[];
        real red[];
        real used = 0.0;
        green = new[count];
        red = new[count];
        foreach (demand[child]) begin
          green[child] = (committed[child] < demand[child]) ? committed[child] : demand[child];
          member[child] = 1'b1;
        end
        water_fill(left, green, weight, member, alloc);
        foreach (alloc[child]) begin
          used += alloc[child];
          red[child] = demand[child] - alloc[child];
        end
        water_fill(left - used, red, weight, member, alloc);
      end
      default: begin
        foreach (demand[child]) member[child] = 1'b1;
        water_fill(left, demand, weight, member, alloc);
      end
    endcase
  endfunction

  // Expected long-run byte rates of every node, from the settings, the offered
  // load of each queue and the calendar. The pacer gives each cycle to one
  // port, sharing cycles by calendar slots among the ports that want them, so
  // ports share one descriptor per cycle. A port's bytes per descriptor are
  // the mean frame length of its traffic, weighted by descriptors.
  class ref_hier;
    int queues;
    int groups;
    int ports;

    // Settings in bytes per cycle, with RATE_UNLIMITED for a bucket that is off
    real queue_peak[];
    real queue_committed[];
    int queue_quantum[];
    int queue_priority[];
    int queue_group[];
    real queue_offered[];
    real queue_length[];
    real group_peak[];
    real group_committed[];
    int group_quantum[];
    int group_priority[];
    stm_arb_e group_mode[];
    int group_port[];
    real port_peak[];
    real port_committed[];
    stm_arb_e port_mode[];
    int port_slots[];
    real port_descriptor_cap[];

    // Results in bytes per cycle
    real queue_rate[];
    real group_rate[];
    real port_rate[];
    real queue_demand[];
    real group_demand[];
    real port_demand[];

    function new(input int queues = QUEUES_MAX, input int groups = GROUPS_MAX,
                 input int ports = PORTS_MAX);
      this.queues = queues;
      this.groups = groups;
      this.ports = ports;
      queue_peak = new[queues];
      queue_committed = new[queues];
      queue_quantum = new[queues];
      queue_priority = new[queues];
      queue_group = new[queues];
      queue_offered = new[queues];
      queue_length = new[queues];
      group_peak = new[groups];
      group_committed = new[groups];
      group_quantum = new[groups];
      group_priority = new[groups];
      group_mode = new[groups];
      group_port = new[groups];
      port_peak = new[ports];
      port_committed = new[ports];
      port_mode = new[ports];
      port_slots = new[ports];
      port_descriptor_cap = new[ports];
      foreach (queue_peak[queue]) begin
        queue_peak[queue] = RATE_UNLIMITED;
        queue_committed[queue] = 0.0;
        queue_quantum[queue] = QUANTUM_MIN;
        queue_priority[queue] = 0;
        queue_group[queue] = queue / (queues / groups);
        queue_offered[queue] = 0.0;
        queue_length[queue] = real'(LEN_MAX);
      end
      foreach (group_peak[group]) begin
        group_peak[group] = RATE_UNLIMITED;
        group_committed[group] = 0.0;
        group_quantum[group] = QUANTUM_MIN;
        group_priority[group] = 0;
        group_mode[group] = ARB_DWRR;
        group_port[group] = group % ports;
      end
      foreach (port_peak[port]) begin
        port_peak[port] = RATE_UNLIMITED;
        port_committed[port] = 0.0;
        port_mode[port] = ARB_DWRR;
        port_slots[port] = 0;
        port_descriptor_cap[port] = 1.0;
      end
      for (int slot = 0; slot < CALENDAR_SLOTS && slot < ports; slot++) port_slots[slot]++;
    endfunction

    function automatic void set_calendar(input logic [PORT_W-1:0] calendar[CALENDAR_SLOTS]);
      foreach (port_slots[port]) port_slots[port] = 0;
      for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
        if (int'(calendar[slot]) < ports) port_slots[calendar[slot]]++;
      end
    endfunction

    // Offered load of a queue that never runs dry
    function automatic void backlog(input int queue, input real length);
      queue_offered[queue] = RATE_UNLIMITED;
      queue_length[queue] = length;
    endfunction

    function automatic real min_of(input real first, input real second);
      return (first < second) ? first : second;
    endfunction

    function automatic void compute();
      real port_bytes_per_descriptor[];
      real descriptors_wanted[];
      real descriptor_share[];
      real slot_weight[];
      bit every_port[];
      real group_descriptors[];
      real port_descriptors[];
      queue_rate = new[queues];
      group_rate = new[groups];
      port_rate = new[ports];
      queue_demand = new[queues];
      group_demand = new[groups];
      port_demand = new[ports];
      group_descriptors = new[groups];
      port_descriptors = new[ports];
      port_bytes_per_descriptor = new[ports];
      descriptors_wanted = new[ports];
      descriptor_share = new[ports];
      slot_weight = new[ports];
      every_port = new[ports];

      // Demand bottom up, each node capped by its own peak
      foreach (group_demand[group]) begin
        group_demand[group] = 0.0;
        group_descriptors[group] = 0.0;
      end
      foreach (port_demand[port]) begin
        port_demand[port] = 0.0;
        port_descriptors[port] = 0.0;
      end
      foreach (queue_demand[queue]) begin
        queue_demand[queue] = min_of(queue_offered[queue], queue_peak[queue]);
        group_demand[queue_group[queue]] += queue_demand[queue];
        if (queue_demand[queue] > 0.0)
          group_descriptors[queue_group[queue]] += queue_demand[queue] / queue_length[queue];
      end
      foreach (group_demand[group]) begin
        real capped = min_of(group_demand[group], group_peak[group]);
        if (group_demand[group] > 0.0) group_descriptors[group] *= capped / group_demand[group];
        group_demand[group] = capped;
        port_demand[group_port[group]] += capped;
        port_descriptors[group_port[group]] += group_descriptors[group];
      end

      // Ports share one descriptor per cycle by calendar slots
      foreach (port_demand[port]) begin
        real capped = min_of(port_demand[port], port_peak[port]);
        port_bytes_per_descriptor[port] =
            (port_descriptors[port] > 0.0) ? port_demand[port] / port_descriptors[port] : real'(LEN_MAX);
        port_demand[port] = capped;
        descriptors_wanted[port] =
            min_of(capped / port_bytes_per_descriptor[port], port_descriptor_cap[port]);
        descriptor_share[port] = 0.0;
        slot_weight[port] = real'(port_slots[port]);
        every_port[port] = 1'b1;
      end
      water_fill(1.0, descriptors_wanted, slot_weight, every_port, descriptor_share);
      foreach (port_rate[port]) port_rate[port] = descriptor_share[port] * port_bytes_per_descriptor[port];

      // Each port's rate shared among its groups, each group's among its queues
      for (int port = 0; port < ports; port++) begin
        int members[$];
        real demand[];
        int quantum[];
        int priority_level[];
        real committed[];
        real alloc[];
        foreach (group_port[group]) if (group_port[group] == port) members.push_back(group);
        demand = new[members.size()];
        quantum = new[members.size()];
        priority_level = new[members.size()];
        committed = new[members.size()];
        foreach (members[index]) begin
          demand[index] = group_demand[members[index]];
          quantum[index] = group_quantum[members[index]];
          priority_level[index] = group_priority[members[index]];
          committed[index] = group_committed[members[index]];
        end
        arbitrate(port_mode[port], port_rate[port], demand, quantum, priority_level, committed, alloc);
        foreach (members[index]) group_rate[members[index]] = alloc[index];
      end
      for (int group = 0; group < groups; group++) begin
        int members[$];
        real demand[];
        int quantum[];
        int priority_level[];
        real committed[];
        real alloc[];
        foreach (queue_group[queue]) if (queue_group[queue] == group) members.push_back(queue);
        if (members.size() == 0) continue;
        demand = new[members.size()];
        quantum = new[members.size()];
        priority_level = new[members.size()];
        committed = new[members.size()];
        foreach (members[index]) begin
          demand[index] = queue_demand[members[index]];
          quantum[index] = queue_quantum[members[index]];
          priority_level[index] = queue_priority[members[index]];
          committed[index] = queue_committed[members[index]];
        end
        arbitrate(group_mode[group], group_rate[group], demand, quantum, priority_level, committed,
                  alloc);
        foreach (members[index]) queue_rate[members[index]] = alloc[index];
      end
    endfunction

    // A node's own peak decides its rate when its parent and port carry it
    function automatic bit queue_at_peak(input int queue);
      return queue_peak[queue] < RATE_UNLIMITED &&
          queue_rate[queue] >= queue_peak[queue] * (1.0 - 1.0e-9);
    endfunction

    function automatic bit group_at_peak(input int group);
      return group_peak[group] < RATE_UNLIMITED &&
          group_rate[group] >= group_peak[group] * (1.0 - 1.0e-9);
    endfunction

    function automatic bit port_at_peak(input int port);
      return port_peak[port] < RATE_UNLIMITED &&
          port_rate[port] >= port_peak[port] * (1.0 - 1.0e-9);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Layout switch

  typedef struct {
    logic [PORT_W-1:0] calendar[CALENDAR_SLOTS];
    int limit[PORTS_MAX];
    logic [PORT_W-1:0] group_port[GROUPS_MAX];
  } ref_layout_t;

  // Ports a switch affects, which are those a changed slot names before or
  // after, those whose limit changes, and both ports of every group that moves
  function automatic void switch_affected_ports(input ref_layout_t old_layout, input ref_layout_t new_layout,
                                          input int groups, output bit affected[PORTS_MAX]);
    foreach (affected[port]) affected[port] = 1'b0;
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
      if (old_layout.calendar[slot] != new_layout.calendar[slot]) begin
        if (int'(old_layout.calendar[slot]) < PORTS_MAX) affected[old_layout.calendar[slot]] = 1'b1;
        if (int'(new_layout.calendar[slot]) < PORTS_MAX) affected[new_layout.calendar[slot]] = 1'b1;
      end
    end
    for (int port = 0; port < PORTS_MAX; port++) begin
      if (old_layout.limit[port] != new_layout.limit[port]) affected[port] = 1'b1;
    end
    for (int group = 0; group < groups; group++) begin
      if (old_layout.group_port[group] != new_layout.group_port[group]) begin
        affected[old_layout.group_port[group]] = 1'b1;
        affected[new_layout.group_port[group]] = 1'b1;
      end
    end
  endfunction

  // Writes refused while a switch is busy. The shadow tables, the calendar and
  // a start are refused whatever they hold, PORT and GROUP_SCHED only when they
  // change the limit or the port.
  function automatic bit switch_write_refused(input logic [7:0] table_id, input bit busy,
                                              input bit changes_value, input logic [63:0] data);
    if (!busy) return 1'b0;
    case (table_id)
      TBL_LAYOUT_CAL, TBL_LAYOUT_PORT, TBL_LAYOUT_GRP, TBL_CALENDAR: return 1'b1;
      TBL_LAYOUT: return data[0];
      TBL_PORT, TBL_GROUP_SCHED: return changes_value;
      default: return 1'b0;
    endcase
  endfunction

  // Calendar of a uniform layout: the given number of ports, each every so many slots
  function automatic void uniform_calendar(input int ports_used,
                                           output logic [PORT_W-1:0] calendar[CALENDAR_SLOTS]);
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) calendar[slot] = PORT_W'(slot % ports_used);
  endfunction

  // LAYOUT entry 0: [0] busy, [63:32] switches completed
  function automatic bit switch_busy_of(input logic [63:0] word);
    return word[0];
  endfunction

  function automatic int switch_count_of(input logic [63:0] word);
    return int'(word[63:32]);
  endfunction
