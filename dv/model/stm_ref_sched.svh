  // Queue-level scheduler model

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
    int backlog[];
    int queue_group[];
    int group_backlog[];
    bit group_listed[];
    int offers_since_empty[];
    longint picks = 0;
    longint notices = 0;

    function new(input int queues = QUEUES_MAX, input int groups = GROUPS_MAX,
                 input int ports = PORTS_MAX);
      this.queues = queues;
      this.groups = groups;
      this.ports = ports;
      priority_level = new[queues];
      quantum = new[queues];
      backlog = new[queues];
      queue_group = new[queues];
      group_mode = new[groups];
      group_port = new[groups];
      group_backlog = new[groups];
      group_listed = new[groups];
      offers_since_empty = new[groups];
      foreach (quantum[queue]) begin
        priority_level[queue] = 0;
        quantum[queue] = QUANTUM_MIN;
        backlog[queue] = 0;
        queue_group[queue] = queue / (queues / groups);
      end
      foreach (group_mode[group]) begin
        group_mode[group] = int'(ARB_DWRR);
        group_port[group] = group % ports;
        group_backlog[group] = 0;
        group_listed[group] = 1'b0;
        offers_since_empty[group] = 0;
      end
    endfunction

    // Class list a queue joins when it is activated
    function automatic int class_of(input int queue);
      return (group_mode[queue_group[queue]] == int'(ARB_SP)) ? priority_level[queue] : 0;
    endfunction

    // Count one notice of a queue, carrying the group the buffer manager names
    function automatic void notice(input int queue, input int group);
      if (backlog[queue] == 0) queue_group[queue] = group;
      backlog[queue]++;
      group_backlog[queue_group[queue]]++;
      group_listed[queue_group[queue]] = 1'b1;
      offers_since_empty[queue_group[queue]] = 0;
      notices++;
    endfunction

    // Count one pick; 0 when the queue had no backlog
    function automatic bit pick(input int queue);
      int group = queue_group[queue];
      if (backlog[queue] == 0) return 1'b0;
      backlog[queue]--;
      group_backlog[group]--;
      if (group_backlog[group] == 0) offers_since_empty[group] = 0;
      picks++;
      return 1'b1;
    endfunction

    // Count an offer made after a group of the port emptied
    function automatic void offer(input int port, input int settle_offers);
      foreach (group_listed[group]) begin
        if (group_listed[group] && group_port[group] == port && group_backlog[group] == 0) begin
          offers_since_empty[group]++;
          if (offers_since_empty[group] >= settle_offers) group_listed[group] = 1'b0;
        end
      end
    endfunction

    // Groups still listed at a port, for the settle bound of offer()
    function automatic int listed_at(input int port);
      int count = 0;
      foreach (group_listed[group]) if (group_listed[group] && group_port[group] == port) count++;
      return count;
    endfunction

    function automatic bit port_has_backlog(input int port);
      foreach (group_backlog[group]) begin
        if (group_backlog[group] > 0 && group_port[group] == port) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Expected outcome of a QUEUE_SCHED write
    function automatic ref_verdict_e queue_sched_verdict(input int index, input logic [63:0] data);
      if (index >= queues) return VERDICT_REFUSE;
      if (int'(data[35:16]) < QUANTUM_MIN) return VERDICT_REFUSE;
      if (int'(data[2:0]) != priority_level[index] && backlog[index] != 0) return VERDICT_REFUSE;
      return VERDICT_ACCEPT;
    endfunction

    // Expected outcome of a GROUP_SCHED write
    function automatic ref_verdict_e group_sched_verdict(input int index, input logic [63:0] data);
      bit new_mode;
      bit new_port;
      if (index >= groups) return VERDICT_REFUSE;
      if (data[1]) return VERDICT_REFUSE;
      if (int'(data[11:8]) >= ports) return VERDICT_REFUSE;
      new_mode = int'(data[1:0]) != group_mode[index];
      new_port = int'(data[11:8]) != group_port[index];
      if ((new_mode || new_port) && group_backlog[index] != 0) return VERDICT_REFUSE;
      if (new_port && group_listed[index]) begin
        return (offers_since_empty[index] == 0) ? VERDICT_REFUSE : VERDICT_EITHER;
      end
      return VERDICT_ACCEPT;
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
      end
    endfunction

    function automatic logic [63:0] table_read(input logic [7:0] table_id, input int index);
      if (table_id == TBL_QUEUE_SCHED) begin
        return pack_queue_sched(PRIO_W'(priority_level[index]), QUANTUM_W'(quantum[index]));
      end
      if (table_id == TBL_GROUP_SCHED) begin
        return pack_group_sched(2'(group_mode[index]), PORT_W'(group_port[index]));
      end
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
  endclass
