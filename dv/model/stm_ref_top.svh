  // ---------------------------------------------------------------------------
  // Top-level expectations

  // Ticket number for a completion that must land out of window: ahead of
  // the next ticket by more than the requests in flight, and short of half
  // the ticket space behind now-serving
  function automatic logic [TICKET_W-1:0] top_out_of_window_ticket(input logic [TICKET_W-1:0] next_ticket,
                                                                   input int ahead);
    return ticket_add(next_ticket, ahead);
  endfunction

  function automatic bit top_out_of_window_safe(input int outstanding, input int ahead);
    return (ahead >= 16) && (outstanding + ahead < TICKET_HALF);
  endfunction

  // Egress view of one port: what it received against the last count that reached the block
  function automatic bit top_credit_overrun(input logic [CREDIT_W-1:0] received,
                                            input logic [CREDIT_W-1:0] returned,
                                            input int limit);
    return credit_outstanding(received, returned) > limit;
  endfunction

  // A sync request is due once the port has been quiet for the interval, and
  // goes out within its turn among the ports
  function automatic bit top_sync_missing(input longint since_expiry, input int early, input int slack);
    return since_expiry > longint'(early + slack);
  endfunction

  // Port of a queue through the queue and group maps
  function automatic int top_port_of(input int group, input logic [PORT_W-1:0] group_port[]);
    return int'(group_port[group]);
  endfunction

  // Byte share against the DWRR expectation, within a tolerance
  function automatic bit top_share_close(input real seen, input real expected, input real tolerance);
    return (seen >= expected - tolerance) && (seen <= expected + tolerance);
  endfunction
