// Timed-out ticket hold

module stm_order_hold
  import stm_pkg::*;
#(
    parameter int FLOW_IDX_W = 12,
    parameter int RANGES = 16,
    parameter int MERGE_GAP = 16,
    parameter int SPAN_MAX = 1024,
    parameter int AGE_W = 5
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_restart,
    input  logic                  i_tick,
    // Timeouts marked in the ROB, and their reports after release
    input  logic [           1:0] i_marks,
    input  logic                  i_report,
    output logic                  o_mark_allow,
    // Timed-out ticket, recorded in the cycle after its report
    input  logic                  i_record_valid,
    input  logic [FLOW_IDX_W-1:0] i_record_flow,
    input  logic [  TICKET_W-1:0] i_record_ticket,
    // Completion in its tag match stage
    input  logic [FLOW_IDX_W-1:0] i_lookup_flow,
    input  logic [  TICKET_W-1:0] i_lookup_ticket,
    output logic                  o_lookup_hit,
    // Ticket issued from I1
    input  logic                  i_issue_valid,
    input  logic [FLOW_IDX_W-1:0] i_issue_flow,
    input  logic [  TICKET_W-1:0] i_issue_ticket,
    // Request in I0, held or not in I1
    input  logic [FLOW_IDX_W-1:0] i_request_flow,
    output logic                  o_hold,
    // Mode write in I1
    input  logic [FLOW_IDX_W-1:0] i_config_flow,
    output logic                  o_config_held
);

  localparam logic [AGE_W-1:0] AGE_EXPIRED = AGE_W'(17);
  localparam int PENDING_W = $clog2(RANGES + 4);
  localparam int MARK_ROOM = 2;

  logic [    RANGES-1:0] valid_r;
  logic [    RANGES-1:0] valid_nxt;
  logic [FLOW_IDX_W-1:0] flow_r          [RANGES];
  logic [  TICKET_W-1:0] first_r         [RANGES];
  logic [  TICKET_W-1:0] last_r          [RANGES];
  logic [  TICKET_W-1:0] next_none_r     [RANGES];
  logic [  TICKET_W-1:0] next_issue_r    [RANGES];
  logic [  TICKET_W-1:0] next_ticket     [RANGES];
  logic [     AGE_W-1:0] age_r           [RANGES];
  logic [FLOW_IDX_W-1:0] flow_nxt        [RANGES];
  logic [  TICKET_W-1:0] first_nxt       [RANGES];
  logic [  TICKET_W-1:0] last_nxt        [RANGES];
  logic [     AGE_W-1:0] age_nxt         [RANGES];
  logic [    RANGES-1:0] request_same_r;
  logic [FLOW_IDX_W-1:0] request_flow_r;
  logic [    RANGES-1:0] covers_next;
  logic [    RANGES-1:0] issue_same;
  logic [  TICKET_W-1:0] next_if_none    [RANGES];
  logic [  TICKET_W-1:0] next_if_issue   [RANGES];
  logic [    RANGES-1:0] kept_if_none;
  logic [    RANGES-1:0] extend_if_none;
  logic [    RANGES-1:0] kept_if_issue;
  logic [    RANGES-1:0] extend_if_issue;
  logic                  fresh_if_none;
  logic                  fresh_if_issue;
  logic [    RANGES-1:0] moves_past;
  logic [  TICKET_W-1:0] issue_next;
  logic [  TICKET_W-1:0] record_next;
  logic                  issue_joins;
  logic                  issue_r;
  logic [    RANGES-1:0] kept_none_r;
  logic [    RANGES-1:0] kept_issue_r;
  logic [    RANGES-1:0] extend_none_r;
  logic [    RANGES-1:0] extend_issue_r;
  logic                  fresh_none_r;
  logic                  fresh_issue_r;
  logic [    RANGES-1:0] kept_next;
  logic [    RANGES-1:0] extend_next;
  logic                  fresh_next;
  logic [    RANGES-1:0] extended_r;
  logic [    RANGES-1:0] started_r;
  logic [    RANGES-1:0] lookup_hit;
  logic [    RANGES-1:0] merge_hit;
  logic [    RANGES-1:0] choice;
  logic                  merge_any;
  logic                  free_any;
  logic [    RANGES-1:0] taken;
  logic [  TICKET_W-1:0] rec_first;
  logic                  merge_rec;
  logic                  rec_valid_r;
  logic [    RANGES-1:0] rec_here_r;
  logic                  rec_merge_r;
  logic [FLOW_IDX_W-1:0] rec_flow_r;
  logic [  TICKET_W-1:0] rec_ticket_r;
  logic [    RANGES-1:0] record_here;
  logic [    RANGES-1:0] record_fresh;
  logic [ PENDING_W-1:0] pending_r;
  logic [ PENDING_W-1:0] pending_nxt;
  logic                  mark_allow_r;

  function automatic logic in_range(input logic [TICKET_W-1:0] ticket,
                                    input logic [TICKET_W-1:0] first,
                                    input logic [TICKET_W-1:0] last);
    return (ticket - first) <= (last - first);
  endfunction

  // Hold a request whose ticket is remembered. Its flow is compared with every range in
  // I0, against the flow each range has after the edge, so I1 only ORs the results.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RANGES; k++) begin
      request_same_r[k] <= (flow_nxt[k] == i_request_flow);
    end
    request_flow_r <= i_request_flow;
  end

  assign o_hold = ((request_same_r & covers_next) != '0);

  // Refuse a mode write while its flow has ranges, counting the one recorded now
  always_comb begin
    o_config_held = (i_record_valid && (i_record_flow == i_config_flow))
                 || (rec_valid_r && (rec_flow_r == i_config_flow));
    for (int k = 0; k < RANGES; k++) begin
      if (valid_r[k] && (flow_r[k] == i_config_flow)) begin
        o_config_held = 1'b1;
      end
    end
  end

  // Look up a completion among the remembered tickets
  always_comb begin
    for (int k = 0; k < RANGES; k++) begin
      lookup_hit[k] = valid_r[k] && (flow_r[k] == i_lookup_flow) &&
          in_range(i_lookup_ticket, first_r[k], last_r[k]);
    end
  end

  assign o_lookup_hit = (lookup_hit != '0);

  // Choose the range of a new timeout in a first step and record it in the next, so the
  // compares with every range and the update of the chosen one take a cycle each. A
  // record still in its second step is compared on its own, and its range is not free.
  always_comb begin
    rec_first = rec_ticket_r;
    for (int k = 0; k < RANGES; k++) begin
      if (rec_here_r[k] && !record_fresh[k]) begin
        rec_first = first_r[k];
      end
    end
    merge_rec = rec_valid_r && (rec_flow_r == i_record_flow)
             && ((i_record_ticket - rec_ticket_r) != '0)
             && (int'(TICKET_W'(i_record_ticket - rec_ticket_r)) <= MERGE_GAP)
             && (int'(TICKET_W'(i_record_ticket - rec_first)) < SPAN_MAX);
  end

  // Extend a range of the same flow, else take the lowest free range
  always_comb begin
    merge_hit = '0;
    for (int k = 0; k < RANGES; k++) begin
      merge_hit[k] = valid_r[k] && !rec_here_r[k] && (flow_r[k] == i_record_flow)
                  && ((i_record_ticket - last_r[k]) != '0)
                  && (int'(TICKET_W'(i_record_ticket - last_r[k])) <= MERGE_GAP)
                  && (int'(TICKET_W'(i_record_ticket - first_r[k])) < SPAN_MAX);
    end
    merge_any = merge_rec || (merge_hit != '0);
    taken     = valid_r | rec_here_r;
    free_any  = (taken != '1);
    choice    = '0;
    for (int k = RANGES - 1; k >= 0; k--) begin
      if ((merge_hit != '0) ? merge_hit[k] : !taken[k]) begin
        choice    = '0;
        choice[k] = 1'b1;
      end
    end
    if (merge_rec) begin
      choice = rec_here_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_here_r  <= '0;
    end else begin
      rec_valid_r <= i_record_valid;
      rec_here_r  <= i_record_valid ? choice : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_merge_r  <= merge_any;
    rec_flow_r   <= i_record_flow;
    rec_ticket_r <= i_record_ticket;
  end

  // A range that aged out since the choice is started afresh
  assign record_here  = rec_here_r;
  assign record_fresh = rec_here_r & ~(rec_merge_r ? valid_r : '0);

  // Let the ROB mark a timeout only while every mark not yet recorded still finds a free
  // range, two more included. A full table makes the timeout wait instead of forgetting.
  // The free ranges are counted before this cycle's record and ageing, and the record is
  // taken to need a range of its own, so the merge choice stays off this path.
  // A restart clears the ROB, so the marks not yet reported are dropped with it. The
  // ranges stay, because a late completion can still come after a soft reset.
  assign pending_nxt = i_restart ? '0 : pending_r + PENDING_W'(i_marks) - PENDING_W'(i_report);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      mark_allow_r <= 1'b1;
    end else begin
      pending_r <= pending_nxt;
      mark_allow_r <= (int'(RANGES - $countones(
          valid_r
      )) - int'(i_record_valid) - int'(rec_valid_r) >= int'(pending_nxt) + MARK_ROOM);
    end
  end

  assign o_mark_allow = mark_allow_r;

  // Update every range
  always_comb begin
    for (int k = 0; k < RANGES; k++) begin
      valid_nxt[k] = valid_r[k];
      flow_nxt[k]  = flow_r[k];
      first_nxt[k] = first_r[k];
      last_nxt[k]  = last_r[k];
      age_nxt[k]   = age_r[k];

      // Age out
      if (i_tick && valid_r[k]) begin
        age_nxt[k] = age_r[k] + 1'b1;
        if (age_r[k] + 1'b1 >= AGE_EXPIRED) begin
          valid_nxt[k] = 1'b0;
        end
      end

      // Record a timed-out ticket
      if (record_here[k]) begin
        valid_nxt[k] = 1'b1;
        age_nxt[k]   = '0;
        last_nxt[k]  = rec_ticket_r;
        if (record_fresh[k]) begin
          flow_nxt[k]  = rec_flow_r;
          first_nxt[k] = rec_ticket_r;
        end
      end
    end
  end

  // Follow the flow's next ticket for a range that is kept, extended or started. A copy
  // that falls inside an extended range was never exact and moves past it. Both cases of
  // the ticket issued in I1 are worked out in full and registered, and the issue, which is
  // decided late in I1, selects between them only after the edge.
  always_comb begin
    issue_next  = i_issue_ticket + 1'b1;
    record_next = rec_ticket_r + 1'b1;
    issue_joins = (rec_flow_r == i_issue_flow);
    for (int k = 0; k < RANGES; k++) begin
      moves_past[k]   = (next_ticket[k] - last_r[k] - 1'b1) <= (rec_ticket_r - last_r[k] - 1'b1);
      issue_same[k]   = (flow_r[k] == i_issue_flow);

      // No ticket issued
      next_if_none[k] = next_ticket[k];
      if (record_fresh[k] || (record_here[k] && moves_past[k])) begin
        next_if_none[k] = record_next;
      end

      // A ticket issued, of this range's flow or not
      next_if_issue[k] = next_if_none[k];
      if (record_fresh[k] ? issue_joins : issue_same[k]) begin
        next_if_issue[k] = issue_next;
      end
    end
  end

  // Compare the next ticket with the range kept, extended or started. Each source of the
  // next ticket is compared on its own, so no adder waits for a select.
  always_comb begin
    for (int k = 0; k < RANGES; k++) begin
      kept_if_none[k] = in_range(next_ticket[k], first_r[k], last_r[k]);
      extend_if_none[k] = moves_past[k] ? in_range(record_next, first_r[k], rec_ticket_r) :
          in_range(next_ticket[k], first_r[k], rec_ticket_r);
      kept_if_issue[k] = kept_if_none[k];
      extend_if_issue[k] = extend_if_none[k];
      if (issue_same[k]) begin
        kept_if_issue[k]   = in_range(issue_next, first_r[k], last_r[k]);
        extend_if_issue[k] = in_range(issue_next, first_r[k], rec_ticket_r);
      end
    end
    fresh_if_none  = (record_next == rec_ticket_r);
    fresh_if_issue = issue_joins ? (issue_next == rec_ticket_r) : fresh_if_none;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // Register every case and choose after the edge. The record choice and the issue are
  // too late to select among the compares before the edge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
    end else begin
      issue_r <= i_issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    kept_none_r    <= kept_if_none;
    kept_issue_r   <= kept_if_issue;
    extend_none_r  <= extend_if_none;
    extend_issue_r <= extend_if_issue;
    fresh_none_r   <= fresh_if_none;
    fresh_issue_r  <= fresh_if_issue;
    extended_r     <= record_here & ~record_fresh;
    started_r      <= record_fresh;
  end

  // Select the issued case
  always_comb begin
    kept_next   = issue_r ? kept_issue_r : kept_none_r;
    extend_next = issue_r ? extend_issue_r : extend_none_r;
    fresh_next  = issue_r ? fresh_issue_r : fresh_none_r;
    for (int k = 0; k < RANGES; k++) begin
      next_ticket[k] = issue_r ? next_issue_r[k] : next_none_r[k];
      covers_next[k] = valid_r[k] && (started_r[k] ? fresh_next
                                   : (extended_r[k] ? extend_next[k] : kept_next[k]));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RANGES; k++) begin
      flow_r[k] <= flow_nxt[k];
      first_r[k] <= first_nxt[k];
      last_r[k] <= last_nxt[k];
      next_none_r[k] <= next_if_none[k];
      next_issue_r[k] <= next_if_issue[k];
      age_r[k] <= age_nxt[k];
    end
  end

  // A record takes exactly one range, and a range is always there for it
  record_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_valid |-> $onehot(choice));

  record_finds_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_valid |-> merge_any || free_any);

  record_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      rec_here_r
  ) && (rec_valid_r == (rec_here_r != '0)));

  // Marks wait for room, and every mark is reported once
  marks_within_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_marks != '0) |-> mark_allow_r);

  pending_within_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_report && (pending_r == '0)) && (int'(pending_r) <= RANGES - $countones(
      valid_r
  )));

  for (genvar k = 0; k < RANGES; k++) begin : g_range
    // The flow compare made in I0 matches the range in I1
    request_compare :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        request_same_r[k] == (flow_r[k] == request_flow_r));

    // The compare made a cycle ahead matches the present range
    covers_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        covers_next[k] == (valid_r[k] && in_range(
        next_ticket[k], first_r[k], last_r[k]
    )));

    // Ranges stay short enough to tell apart from the next wrap
    range_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[k] |-> int'(TICKET_W'(last_r[k] - first_r[k])) < SPAN_MAX);
  end

endmodule
