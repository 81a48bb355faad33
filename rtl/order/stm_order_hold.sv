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

  // Check the next ticket of every remembered flow
  always_comb begin
    for (int k = 0; k < RANGES; k++) begin
      covers_next[k]  = in_range(next_r[k], first_r[k], last_r[k]);
      covers_after[k] = in_range(next_r[k] + 1'b1, first_r[k], last_r[k]);
      issue_same[k]   = i_issue_valid && (flow_r[k] == i_issue_flow);
    end
  end

  // Hold a request whose flow would be issued a remembered ticket
  always_comb begin
    o_hold = 1'b0;
    for (int k = 0; k < RANGES; k++) begin
      if (valid_r[k] && (flow_r[k] == i_request_flow)
          && (issue_same[k] ? covers_after[k] : covers_next[k])) begin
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

      // Record a timed-out ticket; a copy that falls inside the range was never exact
      if (record_here[k]) begin
        valid_nxt[k] = 1'b1;
        age_nxt[k]   = '0;
        last_nxt[k]  = i_record_ticket;
        if (record_fresh[k]) begin
          flow_nxt[k]  = i_record_flow;
          first_nxt[k] = i_record_ticket;
          next_nxt[k]  = i_record_ticket + 1'b1;
        end else if ((next_r[k] - last_r[k] - 1'b1) <= (i_record_ticket - last_r[k] - 1'b1)) begin
          next_nxt[k] = i_record_ticket + 1'b1;
        end
      end

      // Follow the flow's next ticket
      if (i_issue_valid && (record_fresh[k] ? (i_record_flow == i_issue_flow) : issue_same[k])) begin
        next_nxt[k] = i_issue_ticket + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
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
