// Ordered release types

package stm_order_pkg;

  import stm_pkg::*;

  // Issue-side flow record
  typedef struct packed {
    logic [TICKET_W-1:0] next_ticket;
    logic [ROB_W-1:0]    last_entry;
    logic                switched;
    stm_mode_e           mode;
    logic [TICKET_W-1:0] boundary;
  } stm_flow_issue_t;

  // Completion-side copy of the mode and boundary
  typedef struct packed {
    logic                switched;
    stm_mode_e           mode;
    logic [TICKET_W-1:0] boundary;
  } stm_flow_mode_t;

  // Outcome of a completion in C2
  typedef struct packed {
    logic accepted;
    logic duplicate;
    logic late;
    logic out_of_window;
  } stm_outcome_t;

  localparam logic [TICKET_W-1:0] HALF_TICKETS = TICKET_W'(1 << (TICKET_W - 1));

  function automatic stm_flow_mode_t mode_view(input logic switched, input stm_mode_e mode,
                                               input logic [TICKET_W-1:0] boundary);
    stm_flow_mode_t view;
    view.switched = switched;
    view.mode     = mode;
    view.boundary = boundary;
    return view;
  endfunction

  // A ticket in the half window from the boundary belongs to the current mode
  function automatic stm_mode_e ticket_mode(input stm_flow_mode_t record,
                                            input logic [TICKET_W-1:0] ticket);
    logic [TICKET_W-1:0] distance;
    distance = ticket - record.boundary;
    if (!record.switched || !distance[TICKET_W-1]) begin
      return record.mode;
    end
    return (record.mode == MODE_ORDERED) ? MODE_UNORDERED : MODE_ORDERED;
  endfunction

  // Late means from 1 to half the ticket space behind now-serving
  function automatic logic ticket_late(input logic [TICKET_W-1:0] serving,
                                       input logic [TICKET_W-1:0] ticket);
    logic [TICKET_W-1:0] behind;
    behind = serving - ticket;
    return (behind != '0) && (behind <= HALF_TICKETS);
  endfunction

endpackage
