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
    input  logic                  i_tick,
    // Timed-out ticket, recorded after its release
    input  logic                  i_record_valid,
    input  logic [FLOW_IDX_W-1:0] i_record_flow,
    input  logic [  TICKET_W-1:0] i_record_ticket,
    output logic                  o_dropped,
    // Completion in its tag match stage
    input  logic [FLOW_IDX_W-1:0] i_lookup_flow,
    input  logic [  TICKET_W-1:0] i_lookup_ticket,
    output logic                  o_lookup_hit,
    // Ticket taken from the issue record in I1
    input  logic                  i_issue_valid,
    input  logic [FLOW_IDX_W-1:0] i_issue_flow,
    input  logic [  TICKET_W-1:0] i_issue_ticket,
    // Request in I0
    input  logic [FLOW_IDX_W-1:0] i_request_flow,
    output logic                  o_hold,
    // Mode write in I1
    input  logic [FLOW_IDX_W-1:0] i_config_flow,
    output logic                  o_config_held
);

  localparam logic [AGE_W-1:0] AGE_EXPIRED = AGE_W'(17);

  logic [    RANGES-1:0] valid_r;
  logic [    RANGES-1:0] valid_nxt;
  logic [FLOW_IDX_W-1:0] flow_r         [RANGES];
  logic [  TICKET_W-1:0] first_r        [RANGES];
  logic [  TICKET_W-1:0] last_r         [RANGES];
  logic [  TICKET_W-1:0] next_r         [RANGES];
  logic [     AGE_W-1:0] age_r          [RANGES];
  logic [FLOW_IDX_W-1:0] flow_nxt       [RANGES];
  logic [  TICKET_W-1:0] first_nxt      [RANGES];
  logic [  TICKET_W-1:0] last_nxt       [RANGES];
  logic [  TICKET_W-1:0] next_nxt       [RANGES];
  logic [     AGE_W-1:0] age_nxt        [RANGES];
  logic [    RANGES-1:0] covers_next;
  logic [    RANGES-1:0] covers_after;
  logic [    RANGES-1:0] issue_same;
  logic [  TICKET_W-1:0] next_kept      [RANGES];
  logic [  TICKET_W-1:0] next_extend    [RANGES];
  logic [  TICKET_W-1:0] next_fresh     [RANGES];
  logic [    RANGES-1:0] kept_next;
  logic [    RANGES-1:0] kept_after;
  logic [    RANGES-1:0] extend_next;
  logic [    RANGES-1:0] extend_after;
  logic                  fresh_next;
  logic                  fresh_after;
  logic [    RANGES-1:0] moves_past;
  logic [  TICKET_W-1:0] issue_next;
  logic [  TICKET_W-1:0] issue_after;
  logic [  TICKET_W-1:0] record_next;
  logic [  TICKET_W-1:0] record_after;
  logic                  issue_joins;
  logic [    RANGES-1:0] kept_next_r;
  logic [    RANGES-1:0] kept_after_r;
  logic [    RANGES-1:0] extend_next_r;
  logic [    RANGES-1:0] extend_after_r;
  logic                  fresh_next_r;
  logic                  fresh_after_r;
  logic [    RANGES-1:0] extended_r;
  logic [    RANGES-1:0] started_r;
  logic [    RANGES-1:0] lookup_hit;
  logic [    RANGES-1:0] merge_hit;
  logic [    RANGES-1:0] record_here;
  logic [    RANGES-1:0] record_fresh;
  logic                  merge_any;
  logic                  free_any;
  logic [    RANGES-1:0] before_r       [RANGES];
  logic [    RANGES-1:0] oldest;
  logic [    RANGES-1:0] aging_out;
  logic                  victim_leaving;
  logic                  dropped;
  logic                  dropped_r;

  function automatic logic in_range(input logic [TICKET_W-1:0] ticket,
                                    input logic [TICKET_W-1:0] first,
                                    input logic [TICKET_W-1:0] last);
    return (ticket - first) <= (last - first);
  endfunction

  // Match the ticket in I1 with every remembered flow
  always_comb begin
    for (int k = 0; k < RANGES; k++) begin
      issue_same[k] = i_issue_valid && (flow_r[k] == i_issue_flow);
    end
  end

  // Hold a request whose flow would be issued a remembered ticket
  always_comb begin
    o_hold = 1'b0;
    for (int k = 0; k < RANGES; k++) begin
      if ((flow_r[k] == i_request_flow) && (issue_same[k] ? covers_after[k] : covers_next[k])) begin
        o_hold = 1'b1;
      end
    end
  end

  // Refuse a mode write while its flow has ranges, counting the one recorded now
  always_comb begin
    o_config_held = i_record_valid && (i_record_flow == i_config_flow);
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

  // Track which range of every pair joined last. A full table has recorded into every range
  // since reset, which makes the order complete, so the matrix needs no reset.
  always_comb begin
    for (int i = 0; i < RANGES; i++) begin
      oldest[i] = 1'b1;
      for (int j = 0; j < RANGES; j++) begin
        if (i != j && !before_r[i][j]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < RANGES; i++) begin
      for (int j = 0; j < RANGES; j++) begin
        if (record_here[j]) begin
          before_r[i][j] <= (i != j);
        end else if (record_here[i]) begin
          before_r[i][j] <= 1'b0;
        end
      end
    end
  end

  // Extend a range of the same flow, else take the lowest free range, else the oldest
  always_comb begin
    merge_hit = '0;
    for (int k = 0; k < RANGES; k++) begin
      merge_hit[k] = valid_r[k] && (flow_r[k] == i_record_flow)
                  && ((i_record_ticket - last_r[k]) != '0)
                  && (int'(TICKET_W'(i_record_ticket - last_r[k])) <= MERGE_GAP)
                  && (int'(TICKET_W'(i_record_ticket - first_r[k])) < SPAN_MAX);
    end
    merge_any   = (merge_hit != '0);
    free_any    = (valid_r != '1);
    record_here = '0;
    for (int k = RANGES - 1; k >= 0; k--) begin
      if (merge_any ? merge_hit[k] : !valid_r[k]) begin
        record_here    = '0;
        record_here[k] = i_record_valid;
      end
    end
    if (!merge_any && !free_any) begin
      record_here = i_record_valid ? oldest : '0;
    end
    record_fresh = merge_any ? '0 : record_here;
  end

  // Count a range dropped early, not one that ages out in this cycle anyway
  assign victim_leaving = i_tick && ((oldest & aging_out) != '0);
  assign dropped = i_record_valid && !merge_any && !free_any && !victim_leaving;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= 1'b0;
    end else begin
      dropped_r <= dropped;
    end
  end

  assign o_dropped = dropped_r;

  // Update every range
  always_comb begin
    for (int k = 0; k < RANGES; k++) begin
      valid_nxt[k] = valid_r[k];
      flow_nxt[k]  = flow_r[k];
      first_nxt[k] = first_r[k];
      last_nxt[k]  = last_r[k];
      next_nxt[k]  = next_r[k];
      age_nxt[k]   = age_r[k];

      // Age out
      aging_out[k] = (age_r[k] + 1'b1 >= AGE_EXPIRED);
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
        last_nxt[k]  = i_record_ticket;
        if (record_fresh[k]) begin
          flow_nxt[k]  = i_record_flow;
          first_nxt[k] = i_record_ticket;
        end
      end
      next_nxt[k] = record_fresh[k] ? next_fresh[k] : (record_here[k] ? next_extend[k] : next_kept[k]);
    end
  end

  // Follow the flow's next ticket for a range that is kept, extended or started. A copy
  // that falls inside an extended range was never exact and moves past it.
  always_comb begin
    for (int k = 0; k < RANGES; k++) begin
      moves_past[k]  = (next_r[k] - last_r[k] - 1'b1) <= (i_record_ticket - last_r[k] - 1'b1);
      next_kept[k]   = issue_same[k] ? i_issue_ticket + 1'b1 : next_r[k];
      next_extend[k] = next_kept[k];
      if (!issue_same[k] && moves_past[k]) begin
        next_extend[k] = i_record_ticket + 1'b1;
      end
      next_fresh[k] = (i_issue_valid && (i_record_flow == i_issue_flow)) ? i_issue_ticket + 1'b1
                                                                        : i_record_ticket + 1'b1;
    end
  end

  // Compare the next ticket and the one after with the range kept, extended or started.
  // Each source of the next ticket is compared on its own and the result is selected,
  // so no adder waits for a select.
  always_comb begin
    issue_next   = i_issue_ticket + 1'b1;
    issue_after  = i_issue_ticket + TICKET_W'(2);
    record_next  = i_record_ticket + 1'b1;
    record_after = i_record_ticket + TICKET_W'(2);
    for (int k = 0; k < RANGES; k++) begin
      kept_next[k] = issue_same[k] ? in_range(issue_next, first_r[k], last_r[k]) :
          in_range(next_r[k], first_r[k], last_r[k]);
      kept_after[k] = issue_same[k] ? in_range(issue_after, first_r[k], last_r[k]) :
          in_range(next_r[k] + 1'b1, first_r[k], last_r[k]);
      if (issue_same[k]) begin
        extend_next[k]  = in_range(issue_next, first_r[k], i_record_ticket);
        extend_after[k] = in_range(issue_after, first_r[k], i_record_ticket);
      end else if (moves_past[k]) begin
        extend_next[k]  = in_range(record_next, first_r[k], i_record_ticket);
        extend_after[k] = in_range(record_after, first_r[k], i_record_ticket);
      end else begin
        extend_next[k]  = in_range(next_r[k], first_r[k], i_record_ticket);
        extend_after[k] = in_range(next_r[k] + 1'b1, first_r[k], i_record_ticket);
      end
    end
    issue_joins = i_issue_valid && (i_record_flow == i_issue_flow);
    fresh_next = issue_joins ? (issue_next == i_record_ticket) : (record_next == i_record_ticket);
    fresh_after = issue_joins ? (issue_after == i_record_ticket) : (record_after == i_record_ticket);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // Register every case and choose after the edge. The record choice is too late to
  // select among the compares before the edge, and the request port sees only this mux.
  always_ff @(posedge i_clk) begin
    kept_next_r    <= kept_next;
    kept_after_r   <= kept_after;
    extend_next_r  <= extend_next;
    extend_after_r <= extend_after;
    fresh_next_r   <= fresh_next;
    fresh_after_r  <= fresh_after;
    extended_r     <= record_here & ~record_fresh;
    started_r      <= record_fresh;
  end

  always_comb begin
    for (int k = 0; k < RANGES; k++) begin
      covers_next[k] = valid_r[k] && (started_r[k] ? fresh_next_r
                                   : (extended_r[k] ? extend_next_r[k] : kept_next_r[k]));
      covers_after[k] = valid_r[k] && (started_r[k] ? fresh_after_r
                                    : (extended_r[k] ? extend_after_r[k] : kept_after_r[k]));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RANGES; k++) begin
      flow_r[k]  <= flow_nxt[k];
      first_r[k] <= first_nxt[k];
      last_r[k]  <= last_nxt[k];
      next_r[k]  <= next_nxt[k];
      age_r[k]   <= age_nxt[k];
    end
  end

  // A record takes exactly one range
  record_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_valid |-> $onehot(record_here));

  // Only a full table drops a range early
  drop_needs_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dropped |-> (valid_r == '1) && !merge_any);


  for (genvar k = 0; k < RANGES; k++) begin : g_range
    // The compares made a cycle ahead match the present range
    covers_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (covers_next[k] == (valid_r[k] && in_range(
        next_r[k], first_r[k], last_r[k]
    ))) && (covers_after[k] == (valid_r[k] && in_range(
        next_r[k] + 1'b1, first_r[k], last_r[k]
    ))));

    // Ranges stay short enough to tell apart from the next wrap
    range_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[k] |-> int'(TICKET_W'(last_r[k] - first_r[k])) < SPAN_MAX);

    // The range that joined first has the least lifetime left
    oldest_has_highest_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r == '1) |-> $onehot(
        oldest
    ) && (!oldest[k] || (age_r[k] >= age_r[(k+1)%RANGES])));
  end

endmodule
