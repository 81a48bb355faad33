  // Calendar wheel model

  localparam int WHEEL_FINE_SLOTS = 1024;
  localparam int WHEEL_FINE_CYCLES = 64;
  localparam int WHEEL_COARSE_SLOTS = 1024;
  localparam int WHEEL_COARSE_CYCLES = 65536;
  localparam longint WHEEL_FINE_SPAN = longint'(WHEEL_FINE_SLOTS) * WHEEL_FINE_CYCLES;
  localparam longint WHEEL_HORIZON = longint'(WHEEL_COARSE_SLOTS) * WHEEL_COARSE_CYCLES;

  // Absolute time of a 32-bit due time, taken within half the count of an absolute now
  function automatic longint wheel_unwrap(input logic [31:0] due, input longint now);
    logic [31:0] ahead = due - now[31:0];
    return now + longint'($signed(ahead));
  endfunction

  // Absolute fine slot number of a time
  function automatic longint wheel_fine_number(input longint time_value);
    return time_value >>> $clog2(WHEEL_FINE_CYCLES);
  endfunction

  // Slot of a due time: the first slot that starts at or after it
  function automatic longint wheel_due_slot(input longint due);
    return wheel_fine_number(due + WHEEL_FINE_CYCLES - 1);
  endfunction

  // Earliest allowed return: the start of that slot, never before the due time
  function automatic longint wheel_earliest(input longint due);
    return wheel_due_slot(due) * WHEEL_FINE_CYCLES;
  endfunction

  // A park is legal when its due time is less than the horizon ahead
  function automatic bit wheel_due_legal(input longint due, input longint now);
    return due - now < WHEEL_HORIZON;
  endfunction

  // Placement: the fine wheel takes a due time inside the fine horizon
  function automatic bit wheel_is_coarse(input longint due, input longint now);
    return due - now >= WHEEL_FINE_SPAN;
  endfunction

  // A node already due at its park has no slot order against the others
  function automatic bit wheel_past_due(input longint due, input longint now);
    return due < now;
  endfunction

  // Outcome of an unlink against the returns of the same park: exactly one
  function automatic bit wheel_race_ok(input bit returned, input bit found);
    return returned != found;
  endfunction

  // One parked node
  typedef struct {
    int     node;
    longint due;
    longint parked_at;
    longint park_number;
    longint slot;
    bit     past_due;
    bit     unlinking;
    bit     returned;
    bit     owed;
  } ref_wheel_entry_t;

  // Wheel contents and the order in which nodes may return
  class ref_wheel;
    int nodes;
    ref_wheel_entry_t entry[int];
    int slot_order[longint][$];
    int past_order[$];
    longint next_park_number = 0;
    longint parks = 0;
    longint returns = 0;
    longint unlinks_found = 0;
    longint unlinks_missed = 0;
    longint coarse_parks = 0;
    longint past_parks = 0;

    function new(input int nodes);
      this.nodes = nodes;
    endfunction

    function automatic bit is_parked(input int node);
      return entry.exists(node);
    endfunction

    function automatic int parked_count();
      return entry.num();
    endfunction

    // Take a park; returns an error text or ""
    function automatic string park(input int node, input logic [31:0] due, input longint now);
      ref_wheel_entry_t item;
      if (node >= nodes) return $sformatf("park of node %0d beyond %0d nodes", node, nodes);
      if (entry.exists(node)) return $sformatf("node %0d parked twice", node);
      item.node = node;
      item.due = wheel_unwrap(due, now);
      item.parked_at = now;
      item.park_number = next_park_number++;
      item.past_due = wheel_past_due(item.due, now);
      item.slot = wheel_due_slot(item.due);
      item.unlinking = 1'b0;
      item.returned = 1'b0;
      item.owed = 1'b0;
      if (!wheel_due_legal(item.due, now)) return $sformatf("node %0d parked beyond the horizon", node);
      entry[node] = item;
      if (item.past_due) past_order.push_back(node);
      else slot_order[item.slot].push_back(node);
      parks++;
      if (wheel_is_coarse(item.due, now)) coarse_parks++;
      if (item.past_due) past_parks++;
      return "";
    endfunction

    // Earliest return: the park of a node already due, else the start of its slot
    function automatic longint earliest_of(input int node);
      if (entry[node].past_due) return entry[node].parked_at;
      return wheel_earliest(entry[node].due);
    endfunction

    // A node shown on the return port must be due
    function automatic string check_shown(input int node, input longint now);
      if (!entry.exists(node) || entry[node].returned)
        return $sformatf("node %0d shown for return while not parked", node);
      if (now < entry[node].due)
        return $sformatf("node %0d shown at %0d, before its due time %0d", node, now, entry[node].due);
      if (now < earliest_of(node))
        return $sformatf("node %0d shown at %0d, %0d cycles before its slot starts (due %0d)", node,
                         now, earliest_of(node) - now, entry[node].due);
      return "";
    endfunction

    // Remove one node from its order list
    function automatic void drop_order(input int node);
      int found[$];
      if (entry[node].past_due) begin
        found = past_order.find_first_index(item) with (item == node);
        if (found.size() != 0) past_order.delete(found[0]);
      end else begin
        found = slot_order[entry[node].slot].find_first_index(item) with (item == node);
        if (found.size() != 0) slot_order[entry[node].slot].delete(found[0]);
        if (slot_order[entry[node].slot].size() == 0) slot_order.delete(entry[node].slot);
      end
    endfunction

    // Nodes that must have come out before this one: earlier slots and earlier
    // parks of the same slot, leaving out those with an unlink in flight
    function automatic string check_order(input int node);
      longint slot;
      if (entry[node].past_due) begin
        foreach (past_order[index]) begin
          if (past_order[index] == node) break;
          if (!entry[past_order[index]].unlinking)
            return $sformatf("node %0d (parked due) returned ahead of node %0d parked due before it",
                             node, past_order[index]);
        end
        return "";
      end
      if (!slot_order.first(slot)) return "";
      do begin
        int members[$];
        if (slot > entry[node].slot) break;
        members = slot_order[slot];
        foreach (members[index]) begin
          int other = members[index];
          if (other == node) return "";
          if (!entry[other].unlinking)
            return $sformatf(
                "node %0d (fine slot %0d, park %0d) returned ahead of node %0d (fine slot %0d, park %0d)",
                node, entry[node].slot, entry[node].park_number, other, slot, entry[other].park_number);
        end
      end while (slot_order.next(slot));
      return "";
    endfunction

    // Take a return; lateness counts from the later of the slot start and the park
    function automatic string return_node(input int node, input longint now, output longint lateness);
      string message;
      lateness = 0;
      message = check_shown(node, now);
      if (message != "") return message;
      message = check_order(node);
      drop_order(node);
      lateness = now - ((earliest_of(node) > entry[node].parked_at) ? earliest_of(node) :
                                                                          entry[node].parked_at);
      returns++;
      if (entry[node].unlinking) entry[node].returned = 1'b1;
      else entry.delete(node);
      return message;
    endfunction

    function automatic string unlink_start(input int node);
      if (!entry.exists(node) || entry[node].returned)
        return $sformatf("unlink of node %0d, which is not parked", node);
      if (entry[node].unlinking) return $sformatf("second unlink of node %0d in flight", node);
      entry[node].unlinking = 1'b1;
      return "";
    endfunction

    // Close an unlink with the reported outcome
    function automatic string unlink_done(input int node, input bit found);
      bit returned;
      if (!entry.exists(node) || !entry[node].unlinking)
        return $sformatf("unlink done for node %0d with no unlink in flight", node);
      returned = entry[node].returned;
      entry[node].unlinking = 1'b0;
      if (found) unlinks_found++;
      else unlinks_missed++;
      if (returned && found) begin
        entry.delete(node);
        return $sformatf("node %0d both returned and reported found by its unlink", node);
      end
      if (returned) begin
        entry.delete(node);
        return "";
      end
      if (found) begin
        drop_order(node);
        entry.delete(node);
        return "";
      end

      // Not found and not yet returned: the return must still come
      entry[node].owed = 1'b1;
      return "";
    endfunction

    function automatic bit is_unlinking(input int node);
      return entry.exists(node) && entry[node].unlinking;
    endfunction

    function automatic bit is_owed(input int node);
      return entry.exists(node) && entry[node].owed;
    endfunction

    function automatic longint due_of(input int node);
      return entry[node].due;
    endfunction

    // Parked nodes due by the given time
    function automatic int due_by(input longint time_value);
      int count = 0;
      foreach (entry[node]) if (wheel_earliest(entry[node].due) <= time_value) count++;
      return count;
    endfunction

    function automatic void clear();
      entry.delete();
      slot_order.delete();
      past_order.delete();
    endfunction
  endclass
