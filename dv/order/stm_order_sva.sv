// Ordered release invariants

module stm_order_sva
  import stm_pkg::*;
#(
    parameter int FLOWS = 4096,
    parameter int ROB_ENTRIES = 1024,
    parameter int FLOW_IDX_W = 12,
    parameter int ENTRY_W = 10
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_restart,
    input stm_gcfg_t                  i_gcfg,
    // Issue and mode writes
    input logic                       i_issue,
    input logic      [FLOW_IDX_W-1:0] i_issue_flow,
    input logic                       i_mode_apply,
    input logic      [FLOW_IDX_W-1:0] i_mode_flow,
    input logic                       i_serving_set,
    // Reorder buffer
    input logic                       i_alloc,
    input logic      [FLOW_IDX_W-1:0] i_alloc_flow,
    input logic      [  TICKET_W-1:0] i_alloc_ticket,
    input logic      [     ENTRY_W:0] i_free_count,
    input logic                       i_accepted,
    input logic      [FLOW_IDX_W-1:0] i_accepted_flow,
    input logic      [  TICKET_W-1:0] i_accepted_ticket,
    input logic                       i_accepted_skip,
    input logic      [    DESC_W-1:0] i_accepted_desc,
    input logic                       i_release,
    input logic      [FLOW_IDX_W-1:0] i_release_flow,
    input logic      [  TICKET_W-1:0] i_release_ticket,
    input logic                       i_release_skip,
    input logic                       i_release_timeout,
    input logic                       i_release_allow,
    input logic                       i_mark_allow,
    input logic                       i_desc_valid,
    input logic      [    DESC_W-1:0] i_desc,
    input logic                       i_desc_double
);

  // Old-mode ordered tickets may stay out until the flow reaches its boundary plus half the space
  localparam int ISSUED_SPAN = (1 << (TICKET_W - 1)) + ROB_ENTRIES;
  localparam int HISTORY = 65536;
  localparam int SKIP_FIRST = 8;
  localparam int SKIP_EACH = 4;

  typedef logic [FLOW_W+TICKET_W-1:0] key_t;

  function automatic key_t key(input logic [FLOW_IDX_W-1:0] flow,
                               input logic [TICKET_W-1:0] ticket);
    return {FLOW_W'(flow), ticket};
  endfunction

  // Next ticket and next release of every flow
  logic [TICKET_W-1:0] issued_r   [FLOWS];
  logic [TICKET_W-1:0] expected_r [FLOWS];
  logic [TICKET_W-1:0] boundary_r;
  logic [   ENTRY_W:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        issued_r[f]   <= '0;
        expected_r[f] <= '0;
      end
      held_r <= '0;
    end else if (i_restart) begin
      // A restart drops every open ticket and serves from the next one
      for (int f = 0; f < FLOWS; f++) begin
        expected_r[f] <= issued_r[f];
      end
      held_r <= '0;
    end else begin
      if (i_issue) begin
        issued_r[i_issue_flow] <= issued_r[i_issue_flow] + 1'b1;
      end
      if (i_release) begin
        expected_r[i_release_flow] <= expected_r[i_release_flow] + 1'b1;
      end
      if (i_serving_set) begin
        expected_r[i_mode_flow] <= boundary_r;
      end
      held_r <= held_r + (ENTRY_W + 1)'(i_alloc) - (ENTRY_W + 1)'(i_release);
    end
  end

  // Take the boundary from the tickets counted here when the write is applied
  always_ff @(posedge i_clk) begin
    if (i_mode_apply) begin
      boundary_r <= issued_r[i_mode_flow];
    end
  end

  // Accepted descriptors not yet released, and released ones not yet read
  stm_desc_t stored         [key_t];
  stm_desc_t reading        [    $];
  logic      accept_desc;
  logic      accept_seen;
  logic      release_stored;
  stm_desc_t reading_front;
  logic      reading_any;

  assign accept_desc = i_accepted && !i_accepted_skip;

  always_comb begin
    accept_seen    = stored.exists(key(i_accepted_flow, i_accepted_ticket));
    release_stored = stored.exists(key(i_release_flow, i_release_ticket));
    reading_any    = reading.size() != 0;
    reading_front  = reading_any ? reading[0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      stored.delete();
      reading.delete();
    end else begin
      if ((i_desc_valid || i_desc_double) && reading_any) begin
        void'(reading.pop_front());
      end
      if (i_release && release_stored) begin
        if (!i_release_skip) begin
          reading.push_back(stored[key(i_release_flow, i_release_ticket)]);
        end
        stored.delete(key(i_release_flow, i_release_ticket));
      end
      if (accept_desc) begin
        stored[key(i_accepted_flow, i_accepted_ticket)] = i_accepted_desc;
      end
    end
  end

  // Expiry of every ordered ticket, and the cycle each flow's head took its place
  longint unsigned        cycle_r;
  longint unsigned        blocked_r;
  longint unsigned        timeouts_r;
  longint unsigned        blocked_at   [HISTORY];
  longint unsigned        timeouts_at  [HISTORY];
  longint unsigned        expire_at    [  key_t];
  longint unsigned        head_at      [  FLOWS];
  longint unsigned        config_at;
  logic            [31:0] timeout_r;
  longint unsigned        tick;
  longint unsigned        skip_start;
  longint unsigned        skip_waited;
  longint unsigned        skip_others;
  logic                   skip_checked;

  always_comb begin
    tick = longint'(i_gcfg.timeout >> 4);
    if (tick == 0) begin
      tick = 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r    <= 0;
      blocked_r  <= 0;
      timeouts_r <= 0;
      config_at  <= 0;
      timeout_r  <= i_gcfg.timeout;
      expire_at.delete();
      for (int f = 0; f < FLOWS; f++) begin
        head_at[f] <= 0;
      end
    end else begin
      blocked_at[cycle_r%HISTORY]  <= blocked_r;
      timeouts_at[cycle_r%HISTORY] <= timeouts_r;
      cycle_r    <= cycle_r + 1;
      blocked_r  <= blocked_r + longint'(!(i_release_allow && i_mark_allow));
      timeouts_r <= timeouts_r + longint'(i_release && i_release_timeout);
      timeout_r  <= i_gcfg.timeout;
      if (i_gcfg.timeout != timeout_r) begin
        config_at <= cycle_r;
      end
      if (i_restart) begin
        expire_at.delete();
      end
      if (i_alloc && (i_gcfg.timeout != 0)) begin
        expire_at[key(i_alloc_flow, i_alloc_ticket)] = cycle_r - 2 + 17 * tick;
      end
      if (i_release) begin
        expire_at.delete(key(i_release_flow, i_release_ticket));
        head_at[i_release_flow] <= cycle_r + 1;
      end
      if (i_serving_set) begin
        head_at[i_mode_flow] <= cycle_r + 1;
      end
    end
  end

  // Wait of a timed-out head since it was both head and expired, in cycles the
  // release could take it, and the other timeouts meanwhile
  always_comb begin
    skip_checked = 1'b0;
    skip_start   = 0;
    skip_waited  = 0;
    skip_others  = 0;
    if (i_release && i_release_timeout && expire_at.exists(
            key(i_release_flow, i_release_ticket)
        )) begin
      skip_start = expire_at[key(i_release_flow, i_release_ticket)];
      if (head_at[i_release_flow] > skip_start) begin
        skip_start = head_at[i_release_flow];
      end
      skip_checked = (skip_start > config_at + 17 * tick) && (skip_start + HISTORY > cycle_r)
                  && (skip_start < cycle_r);
      if (skip_checked) begin
        skip_waited = (cycle_r - skip_start) - (blocked_r - blocked_at[skip_start%HISTORY]);
        skip_others = timeouts_r - timeouts_at[skip_start%HISTORY];
      end
    end
  end

  // Every flow releases in ticket order, and only tickets it was issued
  ticket_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release |-> i_release_ticket == expected_r[i_release_flow]);

  released_was_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release |-> int'(TICKET_W'(issued_r[i_release_flow] - i_release_ticket - 1'b1)) < ISSUED_SPAN);

  // Every entry is free or held by exactly one outstanding ticket
  rob_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc || i_release |=> int'(i_free_count) + int'(held_r) == ROB_ENTRIES);

  // A descriptor is accepted once, released once and read out unchanged
  accepted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_desc |-> !accept_seen);

  release_has_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release && !i_release_skip |-> release_stored);

  skip_loses_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release && i_release_skip |-> !release_stored);

  descriptor_intact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid |-> reading_any && (i_desc == reading_front));

  dropped_was_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_double |-> reading_any);

  // An expired head leaves within 8 cycles, plus 4 for each other head skipped meanwhile
  timeout_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skip_checked |-> skip_waited <= SKIP_FIRST + SKIP_EACH * skip_others);

endmodule

bind stm_order stm_order_sva #(
    .FLOWS(FLOWS),
    .ROB_ENTRIES(ROB_ENTRIES),
    .FLOW_IDX_W(FLOW_IDX_W),
    .ENTRY_W(ENTRY_W)
) u_order_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_restart(i_restart),
    .i_gcfg(i_gcfg),
    .i_issue(i1_issue),
    .i_issue_flow(i1_index),
    .i_mode_apply(i1_valid_r && i1_cfg_r && issue_push),
    .i_mode_flow(cfg_flow_r),
    .i_serving_set(cfg_serve_fire && cfg_set_serving),
    .i_alloc(i2_valid_r && i2_alloc_r),
    .i_alloc_flow(i2_flow_r[FLOW_IDX_W-1:0]),
    .i_alloc_ticket(i2_ticket_r),
    .i_free_count(free_count),
    .i_accepted(rob_accepted),
    .i_accepted_flow(c2_flow_r),
    .i_accepted_ticket(c2_ticket_r),
    .i_accepted_skip(c2_skip_r),
    .i_accepted_desc(c2_desc_r),
    .i_release(release_fire),
    .i_release_flow(release_flow),
    .i_release_ticket(release_ticket),
    .i_release_skip(release_skip),
    .i_release_timeout(release_timeout),
    .i_release_allow(release_allow),
    .i_mark_allow(mark_allow),
    .i_desc_valid(desc_valid),
    .i_desc(desc),
    .i_desc_double(ecc_rob.double)
);
