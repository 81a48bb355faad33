  // Scheduler model: ports, groups and queues

  // Outcome of a table write when the bench cannot see the exact moment it is applied
  typedef enum int {
    VERDICT_ACCEPT,
    VERDICT_REFUSE,
    VERDICT_EITHER
  } ref_verdict_e;

  class ref_sched;
    int queues;
    int groups;
    int ports;
    int priority_level[];
    int quantum[];
    int group_mode[];
    int group_port[];
    int group_priority[];
    int group_quantum[];
    int port_mode[];
    int layout_port[];
    bit switch_busy = 1'b0;
    int backlog[];
    int queue_group[];
    int group_backlog[];
    bit blocked[];
    bit blocked_queues[int];
    longint unpicks = 0;
    longint picks = 0;
    longint notices = 0;
    longint discards = 0;

    function new(input int queues = QUEUES_MAX, input int groups = GROUPS_MAX,
                 input int ports = PORTS_MAX);
      this.queues = queues;
      this.groups = groups;
      this.ports = ports;
      priority_level = new[queues];
      quantum = new[queues];
      backlog = new[queues];
      queue_group = new[queues];
      blocked = new[queues];
      group_mode = new[groups];
      group_port = new[groups];
      group_priority = new[groups];
      group_quantum = new[groups];
      group_backlog = new[groups];
      layout_port = new[groups];
      port_mode = new[ports];
      foreach (quantum[queue]) begin
        priority_level[queue] = 0;
        quantum[queue] = QUANTUM_MIN;
        backlog[queue] = 0;
        queue_group[queue] = queue / (queues / groups);
      end
      foreach (group_mode[group]) begin
        group_mode[group] = int'(ARB_DWRR);
        group_port[group] = group % ports;
        group_priority[group] = 0;
        group_quantum[group] = QUANTUM_MIN;
        group_backlog[group] = 0;
        layout_port[group] = group % ports;
      end
      foreach (port_mode[port]) port_mode[port] = int'(ARB_DWRR);
    endfunction

    // Class a child joins under its parent's mode; with no committed rate a shaped child is red
    function automatic int class_in(input int mode, input int priority_value);
      if (mode == int'(ARB_SP)) return priority_value;
      if (mode == int'(ARB_SHAPED)) return 1;
      return 0;
    endfunction

    function automatic int class_of(input int queue);
      return class_in(group_mode[queue_group[queue]], priority_level[queue]);
    endfunction

    function automatic int group_class(input int group);
      return class_in(port_mode[group_port[group]], group_priority[group]);
    endfunction

    // Count one notice of a queue, carrying the group the buffer manager names
    function automatic void notice(input int queue, input int group);
      if (backlog[queue] == 0) queue_group[queue] = group;
      backlog[queue]++;
      group_backlog[queue_group[queue]]++;
      notices++;
    endfunction

    // Move a queue and its backlog to another group
    function automatic void regroup(input int queue, input int group);
      group_backlog[queue_group[queue]] -= backlog[queue];
      group_backlog[group] += backlog[queue];
      queue_group[queue] = group;
    endfunction

    // Count one pick; 0 when the queue had no backlog
    function automatic bit pick(input int queue);
      if (backlog[queue] == 0) return 1'b0;
      backlog[queue]--;
      group_backlog[queue_group[queue]]--;
      picks++;
      return 1'b1;
    endfunction

    // A port has backlog while a queue of one of its groups has backlog and is not blocked
    function automatic bit port_has_backlog(input int port);
      foreach (group_backlog[group]) begin
        if (group_port[group] == port && group_backlog[group] > blocked_backlog(group)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic int blocked_backlog(input int group);
      int sum = 0;
      foreach (blocked_queues[queue]) if (queue_group[queue] == group) sum += backlog[queue];
      return sum;
    endfunction

    // A soft reset discards every queued descriptor and releases every block. The settings
    // and the queue-to-group map are kept.
    function automatic void restart();
      foreach (backlog[queue]) begin
        discards += backlog[queue];
        backlog[queue] = 0;
        blocked[queue] = 1'b0;
      end
      foreach (group_backlog[group]) group_backlog[group] = 0;
      blocked_queues.delete();
    endfunction

    // Block or release a queue for the error monitor
    function automatic void block(input int queue, input bit set);
      blocked[queue] = set;
      if (set) blocked_queues[queue] = 1'b1;
      else blocked_queues.delete(queue);
    endfunction

    // One descriptor of a blocked queue leaves without a pick
    function automatic bit unpick(input int queue);
      if (backlog[queue] == 0 || !blocked[queue]) return 1'b0;
      backlog[queue]--;
      group_backlog[queue_group[queue]]--;
      unpicks++;
      return 1'b1;
    endfunction

    // Expected outcome of a write when no walk runs. A write that needs a walk while another
    // walk runs is refused, which the caller judges from the time of the last walk.
    function automatic ref_verdict_e verdict(input logic [7:0] table_id, input int index,
                                             input logic [63:0] data);
      case (table_id)
        TBL_QUEUE_SCHED: begin
          if (index >= queues || int'(data[35:16]) < QUANTUM_MIN) return VERDICT_REFUSE;
        end
        TBL_GROUP_SCHED: begin
          if (index >= groups || data[1:0] == 2'd3 || int'(data[11:8]) >= ports ||
              int'(data[51:32]) < QUANTUM_MIN) begin
            return VERDICT_REFUSE;
          end
          if (switch_busy && int'(data[11:8]) != group_port[index]) return VERDICT_REFUSE;
        end
        TBL_LAYOUT_GRP: begin
          if (index >= groups || int'(data[3:0]) >= ports || switch_busy) return VERDICT_REFUSE;
        end
        default: begin
          if (index >= ports || data[1:0] == 2'd3) return VERDICT_REFUSE;
        end
      endcase
      return VERDICT_ACCEPT;
    endfunction

    // A write that moves backlogged children to another class or parent needs a walk
    function automatic bit needs_walk(input logic [7:0] table_id, input int index,
                                      input logic [63:0] data);
      case (table_id)
        TBL_LAYOUT_GRP: return 1'b0;
        TBL_QUEUE_SCHED: return int'(data[2:0]) != priority_level[index] && backlog[index] != 0;
        TBL_GROUP_SCHED: begin
          return group_backlog[index] != 0 &&
              (int'(data[1:0]) != group_mode[index] || int'(data[11:8]) != group_port[index] ||
               int'(data[18:16]) != group_priority[index]);
        end
        default: return int'(data[1:0]) != port_mode[index] && port_has_backlog(index);
      endcase
    endfunction

    // A write that changes a class or a parent needs a walk whenever children are listed
    function automatic bit moves_children(input logic [7:0] table_id, input int index,
                                          input logic [63:0] data);
      case (table_id)
        TBL_LAYOUT_GRP: return 1'b0;
        TBL_QUEUE_SCHED: return int'(data[2:0]) != priority_level[index];
        TBL_GROUP_SCHED: begin
          return int'(data[1:0]) != group_mode[index] || int'(data[11:8]) != group_port[index] ||
              int'(data[18:16]) != group_priority[index];
        end
        default: return int'(data[1:0]) != port_mode[index];
      endcase
    endfunction

    // Children that a walk of the write's parent visits at most
    function automatic int walk_children(input logic [7:0] table_id);
      return (table_id == TBL_QUEUE_SCHED || table_id == TBL_GROUP_SCHED) ? queues : groups;
    endfunction

    // Apply an accepted write
    function automatic void table_apply(input logic [7:0] table_id, input int index,
                                        input logic [63:0] data);
      if (table_id == TBL_QUEUE_SCHED) begin
        priority_level[index] = int'(data[2:0]);
        quantum[index] = int'(data[35:16]);
      end else if (table_id == TBL_GROUP_SCHED) begin
        group_mode[index] = int'(data[1:0]);
        group_port[index] = int'(data[11:8]);
        group_priority[index] = int'(data[18:16]);
        group_quantum[index] = int'(data[51:32]);
        if (!switch_busy) layout_port[index] = group_port[index];
      end else if (table_id == TBL_PORT_SCHED) begin
        port_mode[index] = int'(data[1:0]);
      end else if (table_id == TBL_LAYOUT_GRP) begin
        layout_port[index] = int'(data[3:0]);
      end
    endfunction

    // Ports that a layout switch affects through the group map: old and new port of every
    // group whose port changes
    function automatic logic [PORTS_MAX-1:0] switch_ports();
      logic [PORTS_MAX-1:0] affected = '0;
      foreach (layout_port[group]) begin
        if (layout_port[group] != group_port[group]) begin
          affected[group_port[group]] = 1'b1;
          affected[layout_port[group]] = 1'b1;
        end
      end
      return affected;
    endfunction

    // The shadow map takes effect
    function automatic void switch_install();
      foreach (layout_port[group]) group_port[group] = layout_port[group];
    endfunction

    function automatic logic [63:0] table_read(input logic [7:0] table_id, input int index);
      if (table_id == TBL_QUEUE_SCHED) begin
        return pack_queue_sched(PRIO_W'(priority_level[index]), QUANTUM_W'(quantum[index]));
      end
      if (table_id == TBL_GROUP_SCHED) begin
        return pack_group_sched(2'(group_mode[index]), PORT_W'(group_port[index]),
                                PRIO_W'(group_priority[index]), QUANTUM_W'(group_quantum[index]));
      end
      if (table_id == TBL_PORT_SCHED) return pack_port_sched(2'(port_mode[index]));
      if (table_id == TBL_LAYOUT_GRP) return 64'(layout_port[index]);
      return '0;
    endfunction

    // Long-run byte shares of some queues of one group with constant backlog
    function automatic void shares(input int members[], output real share[]);
      int member_quantum[];
      int member_priority[];
      bit backlogged[];
      member_quantum = new[members.size()];
      member_priority = new[members.size()];
      backlogged = new[members.size()];
      foreach (members[index]) begin
        member_quantum[index] = quantum[members[index]];
        member_priority[index] = priority_level[members[index]];
        backlogged[index] = 1'b1;
      end
      expected_share(member_quantum, member_priority, backlogged,
                     stm_arb_e'(group_mode[queue_group[members[0]]]), share);
    endfunction

    // Long-run byte shares of some groups of one port with constant backlog
    function automatic void group_shares(input int members[], output real share[]);
      int member_quantum[];
      int member_priority[];
      bit backlogged[];
      member_quantum = new[members.size()];
      member_priority = new[members.size()];
      backlogged = new[members.size()];
      foreach (members[index]) begin
        member_quantum[index] = group_quantum[members[index]];
        member_priority[index] = group_priority[members[index]];
        backlogged[index] = 1'b1;
      end
      expected_share(member_quantum, member_priority, backlogged,
                     stm_arb_e'(port_mode[group_port[members[0]]]), share);
    endfunction
  endclass
