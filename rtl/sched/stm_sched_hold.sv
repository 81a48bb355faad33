// Shaper holds of one list level

module stm_sched_hold
  import stm_pkg::*;
  import stm_sched_pkg::*;
#(
    parameter int NODES    = 4096,
    parameter int LIST_W   = 11,
    parameter int ARRIVALS = 1,
    // Picks whose landings are outstanding: results, the shaper and the registers between
    parameter int FLIGHT   = 64,
    // Cycles from a pick hold to the last pick or hold of the level that it lets through
    parameter int PICK_DRAIN = 4,
    parameter int INDEX_W  = (NODES > 1) ? $clog2(NODES) : 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    output logic                             o_init_done,
    output logic                             o_pick_hold,
    input  logic [        31:0]              i_now,
    // Picks of the level, in the order of their charges, and picks not yet taken below
    input  logic                             i_take_valid,
    input  logic [ INDEX_W-1:0]              i_take_node,
    input  logic [         1:0]              i_pending_valid,
    input  logic [         1:0][INDEX_W-1:0] i_pending_node,
    // Results of the level's picks, in pick order
    input  logic                             i_charge_valid,
    input  logic [ INDEX_W-1:0]              i_charge_node,
    input  logic [   LEN_W-1:0]              i_charge_len,
    // Shaper answers
    input  logic                             i_land_valid,
    input  logic [ INDEX_W-1:0]              i_land_node,
    input  logic [BUDGET_W-1:0]              i_land_budget,
    input  logic [  TIME_W-1:0]              i_land_due,
    input  logic                             i_eval_valid,
    input  logic [ INDEX_W-1:0]              i_eval_node,
    input  logic [BUDGET_W-1:0]              i_eval_budget,
    input  logic [  TIME_W-1:0]              i_eval_due,
    output logic                             o_eval_ready,
    // Nodes that the pick decision left out for want of grant
    input  logic                             i_hold_valid,
    input  logic [ INDEX_W-1:0]              i_hold_node,
    input  logic                             i_hold_want,
    input  logic [  LIST_W-1:0]              i_hold_list,
    // Backlog that reached a held node
    input  logic [ARRIVALS-1:0]              i_want_valid,
    input  logic [ARRIVALS-1:0][ NODE_W-1:0] i_want_node,
    // New list of a held node whose parent changed
    input  logic                             i_move_valid,
    input  logic [ INDEX_W-1:0]              i_move_node,
    input  logic [  LIST_W-1:0]              i_move_list,
    output logic                             o_move_busy,
    // Grants, held flags and releases for the level
    output logic                             o_grant_valid,
    output logic [ INDEX_W-1:0]              o_grant_node,
    output logic [ COUNT_W-1:0]              o_grant_value,
    output logic [   NODES-1:0]              o_held,
    output logic [   NODES-1:0]              o_parked,
    output logic                             o_release_valid,
    output logic [ INDEX_W-1:0]              o_release_node,
    output logic [  LIST_W-1:0]              o_release_list
);

  // Wheel time, modulo its own width
  localparam int WHEEL_TIME_W = 32;
  localparam int FLIGHT_W = $clog2(FLIGHT);
  localparam int PARK_DEPTH = 16;
  localparam int RECHECK_DEPTH = 16;
  // Charges from the shaper input to the landing, with room for the push of the landing cycle
  localparam int CHARGE_DEPTH = 2 ** $clog2(SHAPER_LATENCY + 2);
  localparam int GAIN_W = $clog2(CHARGE_DEPTH + 1);
  localparam int ALLOW_W = $clog2(BUDGET_MAX + CHARGE_DEPTH + FLIGHT + 1) + 1;

  // Picks pause when a FIFO holds this many
  localparam int HOLD_FILL = 8;
  // A waiting evaluation or unlink end pauses one pick, and pauses another if no gap in the
  // charges follows within this many cycles
  localparam int GAP_RETRY = 16;
  // Picks stop once an event has lost this many cycles to landings (a move to holds), and
  // stay stopped until it is taken. The landing gap of a paused pick comes about 24 cycles
  // after the pause, so a smaller value would stop the picks behind most shaper writes.
  localparam int EVENT_WAIT = 32;
  // Once picks stop, at most PICK_DRAIN more are made and at most FLIGHT picks are in flight,
  // so no more than FLIGHT + PICK_DRAIN landings follow. One cycle registers the hold.
  localparam int LAND_LIMIT = EVENT_WAIT + PICK_DRAIN + FLIGHT + 2;
  localparam int MOVE_LIMIT = EVENT_WAIT + PICK_DRAIN + 2;
  localparam int WAIT_W = $clog2(LAND_LIMIT + 1);

  // Events of the answer pipeline
  typedef enum logic [2:0] {
    EVENT_LAND,
    EVENT_RESOLVE,
    EVENT_RETURN,
    EVENT_RECHECK,
    EVENT_EVAL
  } event_t;

  // Budget and due time of the node's last landing or evaluation
  typedef struct packed {
    logic [BUDGET_W-1:0]     budget;
    logic [WHEEL_TIME_W-1:0] due;
  } last_t;

  localparam int LAST_W = $bits(last_t);

  // Park request for the wheel
  typedef struct packed {
    logic [INDEX_W-1:0]      node;
    logic [WHEEL_TIME_W-1:0] due;
  } park_t;

  localparam int PARK_W = $bits(park_t);

  // Picks in flight, pushed at the pick and popped at the landing
  logic   [      FLIGHT-1:0]              flight_valid_r;
  logic   [      FLIGHT-1:0][INDEX_W-1:0] flight_node_r;
  logic   [    FLIGHT_W-1:0]              flight_wr_r;
  logic   [    FLIGHT_W-1:0]              flight_rd_r;
  logic   [      FLIGHT-1:0][ FLIGHT_W:0] flight_later_r;

  // Node flags
  logic   [       NODES-1:0]              held_r;
  logic   [       NODES-1:0]              want_r;
  logic   [       NODES-1:0]              parked_r;

  // Stage 0
  logic                                   event_valid;
  event_t                                 event_kind;
  logic   [     INDEX_W-1:0]              event_node;
  logic   [    BUDGET_W-1:0]              event_budget;
  logic   [WHEEL_TIME_W-1:0]              event_due;
  logic   [      GAIN_W-1:0]              land_gain;
  logic                                   return_valid;
  logic   [     INDEX_W-1:0]              return_node;
  logic                                   return_ready;
  logic                                   return_take;
  logic                                   return_of_unlink;
  logic                                   resolve_now;
  logic                                   resolve_take;
  logic                                   recheck_take;
  logic                                   eval_take;
  logic   [      FLIGHT_W:0]              land_others;
  logic                                   land_busy;
  logic                                   eval_busy;
  logic                                   recheck_busy;
  logic                                   event_busy;
  logic                                   event_take_hit;
  logic   [     ALLOW_W-1:0]              land_allow;
  logic                                   event_same;
  logic                                   event_held;
  logic                                   event_parked;
  logic                                   event_want;
  logic   [     COUNT_W-1:0]              event_addend;
  logic   [SHAPER_LATENCY-1:0]            charge_line_r;
  logic                                   landing_gap_ahead;
  logic                                   gap_wanted;
  logic                                   gap_pause;
  logic                                   event_stall;

  // Stage 1
  logic                                   s1_valid_r;
  event_t                                 s1_kind_r;
  logic   [     INDEX_W-1:0]              s1_node_r;
  logic   [    BUDGET_W-1:0]              s1_budget_r;
  logic   [WHEEL_TIME_W-1:0]              s1_due_r;
  logic   [      GAIN_W-1:0]              s1_gain_r;
  logic                                   s1_busy_r;
  logic                                   s1_allow0_r;
  logic                                   s1_allow1_r;
  logic                                   s1_held_r;
  logic                                   s1_parked_r;
  logic                                   s1_want_r;
  logic                                   s1_budget_some_r;
  logic   [     COUNT_W-1:0]              s1_addend_r;
  logic                                   s1_take_hit;
  logic   [     COUNT_W-1:0]              landed_rd;
  logic   [     COUNT_W-1:0]              s1_landed;
  logic   [     COUNT_W-1:0]              landed_new;
  last_t                                  last_rd;
  last_t                                  s1_last;
  logic   [      LIST_W-1:0]              list_rd;
  logic   [      LIST_W-1:0]              s1_list;
  logic                                   s1_quiet;
  logic                                   s1_want;
  logic                                   s1_allow;
  logic                                   s1_release;
  logic                                   s1_unhold;
  logic                                   s1_park;
  logic   [WHEEL_TIME_W-1:0]              s1_park_due;
  logic                                   s1_unlink;
  logic                                   s1_grant;
  logic   [     COUNT_W-1:0]              s1_grant_value;
  logic                                   land_wr_r;
  logic   [     INDEX_W-1:0]              land_wr_node_r;
  logic   [     COUNT_W-1:0]              land_wr_value_r;
  logic                                   last_wr;
  last_t                                  last_wr_value;
  logic                                   last_wr_r;
  logic   [     INDEX_W-1:0]              last_wr_node_r;
  last_t                                  last_wr_value_r;
  logic                                   hold_wr_r;
  logic   [     INDEX_W-1:0]              hold_wr_node_r;
  logic   [      LIST_W-1:0]              hold_wr_list_r;

  // List change of a held node, written in a cycle without a hold
  logic                                   move_pending_r;
  logic   [     INDEX_W-1:0]              move_node_r;
  logic   [      LIST_W-1:0]              move_list_r;
  logic                                   move_wr;
  logic                                   move_wr_r;

  // Unlink of a parked node after an evaluation, one at a time
  logic                                   unlink_busy_r;
  logic                                   unlink_sent_r;
  logic                                   unlink_answered_r;
  logic                                   unlink_found_r;
  logic                                   unlink_returned_r;
  logic   [     INDEX_W-1:0]              unlink_node_r;
  logic   [    BUDGET_W-1:0]              unlink_budget_r;
  logic   [WHEEL_TIME_W-1:0]              unlink_due_r;
  logic                                   unlink_valid;
  logic                                   unlink_ready;
  logic                                   unlink_done;
  logic                                   unlink_found;

  // Parks and rechecks
  park_t                                  park_in;
  park_t                                  park_head;
  logic                                   park_empty;
  logic                                   park_full;
  logic                                   park_valid;
  logic                                   park_ready;
  logic                                   recheck_push;
  logic   [     INDEX_W-1:0]              recheck_head;
  logic                                   recheck_empty;
  logic                                   recheck_full;
  // The FIFO fills are checked by their own assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [             4:0]              park_count;
  logic   [             4:0]              recheck_count;
  logic   [             4:0]              gap_retry_r;
  logic   [        WAIT_W-1:0]            resolve_wait_r;
  logic   [        WAIT_W-1:0]            eval_wait_r;
  logic   [        WAIT_W-1:0]            return_wait_r;
  logic   [        WAIT_W-1:0]            recheck_wait_r;
  logic   [        WAIT_W-1:0]            move_wait_r;
  logic   [        WAIT_W-1:0]            hold_run_r;
  logic   [      TIME_W-1:0]              unused_due;
  /* verilator lint_on UNUSEDSIGNAL */

  // Memories
  logic   [             4:0]              init_done;
  logic                                   wheel_init_done;
  // Writes come at most one per cycle, and the assertions check the queues
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [             2:0]              ram_ready;
  logic   [             2:0][        4:0] ram_level;
  logic   [             2:0]              ram_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_due = i_land_due ^ i_eval_due;

  // ---------------------------------------------------------------------------
  // Charges on their way to the landing

  // Every landing comes exactly SHAPER_LATENCY cycles after its charge, so a cycle without a
  // charge shows a landing gap that far ahead. The oldest bit is the landing of this cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_line_r <= '0;
    end else begin
      charge_line_r <= {charge_line_r[SHAPER_LATENCY-2:0], i_charge_valid};
    end
  end

  assign landing_gap_ahead = !(&charge_line_r[SHAPER_LATENCY-2:0]) || !i_charge_valid;

  // ---------------------------------------------------------------------------
  // Picks in flight

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_valid_r <= '0;
      flight_wr_r    <= '0;
      flight_rd_r    <= '0;
    end else begin
      if (i_take_valid) begin
        flight_valid_r[flight_wr_r] <= 1'b1;
        flight_wr_r <= flight_wr_r + 1'b1;
      end
      if (i_land_valid) begin
        flight_valid_r[flight_rd_r] <= 1'b0;
        flight_rd_r <= flight_rd_r + 1'b1;
      end
    end
  end

  // Count the later picks of the same node behind each pick, which are exactly its node's
  // other picks in flight when it lands
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < FLIGHT; slot++) begin
      if (i_take_valid && flight_wr_r == FLIGHT_W'(slot)) begin
        flight_node_r[slot]  <= i_take_node;
        flight_later_r[slot] <= '0;
      end else if (i_take_valid && flight_valid_r[slot] && flight_node_r[slot] == i_take_node) begin
        flight_later_r[slot] <= flight_later_r[slot] + 1'b1;
      end
    end
  end

  // Find the picks in flight of the nodes that an evaluation or a recheck would name. Neither
  // is taken in a cycle with a landing.
  always_comb begin
    eval_busy    = 1'b0;
    recheck_busy = 1'b0;
    for (int slot = 0; slot < FLIGHT; slot++) begin
      if (flight_valid_r[slot] && flight_node_r[slot] == i_eval_node) eval_busy = 1'b1;
      if (flight_valid_r[slot] && flight_node_r[slot] == recheck_head) recheck_busy = 1'b1;
    end
  end

  assign land_others = flight_later_r[flight_rd_r];
  assign land_busy   = land_others != '0;

  // Count the picks charged after each landing by their lengths, which its budget leaves out
  stm_sched_charges #(
      .NODES  (NODES),
      .DEPTH  (CHARGE_DEPTH),
      .INDEX_W(INDEX_W)
  ) u_charges (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_charge_valid(i_charge_valid),
      .i_charge_node (i_charge_node),
      .i_charge_len  (i_charge_len),
      .i_land_valid  (i_land_valid),
      .i_land_node   (i_land_node),
      .o_land_gain   (land_gain)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: one event per cycle, landings first

  // End an unlink at a found answer, or at the return once no answer is outstanding
  assign resolve_now = unlink_busy_r &&
      ((unlink_answered_r && unlink_found_r) ||
       (unlink_returned_r && (unlink_answered_r || !unlink_sent_r)));
  assign resolve_take = resolve_now && !i_land_valid;

  // Take an evaluation in the first cycle without a landing, ahead of returns and rechecks. It
  // waits out an unlink and the evaluation before it, which may start one, and needs room for a
  // park behind the one that stage 1 may push.
  assign o_eval_ready = !i_land_valid && !unlink_busy_r &&
      !(s1_valid_r && s1_kind_r == EVENT_EVAL) && int'(park_count) < PARK_DEPTH - 1;
  assign eval_take = i_eval_valid && o_eval_ready;

  assign return_ready = !i_land_valid && !resolve_now && !eval_take;
  assign return_take = return_valid && return_ready;
  // A return in the cycle that starts the unlink belongs to it too
  assign return_of_unlink = (unlink_busy_r && return_node == unlink_node_r) ||
      (s1_unlink && return_node == s1_node_r);
  assign recheck_take = !i_land_valid && !resolve_now && !eval_take &&
      !(return_valid && !return_of_unlink) && !recheck_empty;

  always_comb begin
    event_valid  = 1'b1;
    event_kind   = EVENT_LAND;
    event_node   = i_land_node;
    event_budget = i_land_budget;
    event_due    = i_land_due[WHEEL_TIME_W-1:0];
    if (i_land_valid) begin
      event_kind = EVENT_LAND;
    end else if (resolve_now) begin
      event_kind   = EVENT_RESOLVE;
      event_node   = unlink_node_r;
      event_budget = unlink_budget_r;
      event_due    = unlink_due_r;
    end else if (eval_take) begin
      event_kind   = EVENT_EVAL;
      event_node   = i_eval_node;
      event_budget = i_eval_budget;
      event_due    = i_eval_due[WHEEL_TIME_W-1:0];
    end else if (return_take && !return_of_unlink) begin
      event_kind = EVENT_RETURN;
      event_node = return_node;
    end else if (recheck_take) begin
      event_kind = EVENT_RECHECK;
      event_node = recheck_head;
    end else begin
      event_valid = 1'b0;
    end
  end

  // Work out in stage 0 what stage 1 needs of the event's node, so that stage 1 only adds
  // its own cycle's pick. The node's flags take the writes of this cycle, stage 1's among
  // them.
  always_comb begin
    case (event_kind)
      EVENT_LAND:    event_busy = land_busy;
      EVENT_EVAL:    event_busy = eval_busy;
      EVENT_RECHECK: event_busy = recheck_busy;
      default:       event_busy = 1'b0;
    endcase
  end

  assign event_take_hit = i_take_valid && i_take_node == event_node;
  assign land_allow = ALLOW_W'(i_land_budget) + ALLOW_W'(land_gain) - ALLOW_W'(land_others);
  assign event_same = s1_valid_r && s1_node_r == event_node;

  always_comb begin
    event_held   = held_r[event_node];
    event_parked = parked_r[event_node];
    event_want   = want_r[event_node];
    for (int path = 0; path < ARRIVALS; path++) begin
      if (i_want_valid[path] && i_want_node[path][INDEX_W-1:0] == event_node) event_want = 1'b1;
    end
    if (event_same && s1_unhold) begin
      event_held   = 1'b0;
      event_parked = 1'b0;
      event_want   = 1'b0;
    end
    if (event_same && s1_park) event_parked = 1'b1;
    if (i_hold_valid && i_hold_node == event_node) begin
      event_held = 1'b1;
      event_want = i_hold_want;
    end
  end

  // Add the budget and gain to the landed count ahead of the read
  always_comb begin
    case (event_kind)
      EVENT_LAND:   event_addend = COUNT_W'(1) + COUNT_W'(event_budget) + COUNT_W'(land_gain);
      EVENT_RETURN: event_addend = COUNT_W'(1);
      default:      event_addend = COUNT_W'(event_budget);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= event_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_kind_r        <= event_kind;
    s1_node_r        <= event_node;
    s1_budget_r      <= event_budget;
    s1_due_r         <= event_due;
    s1_gain_r        <= i_land_valid ? land_gain : '0;
    s1_busy_r        <= event_busy || event_take_hit;
    s1_allow0_r      <= event_take_hit ? $signed(land_allow) > 1 : $signed(land_allow) > 0;
    s1_allow1_r      <= event_take_hit ? $signed(land_allow) > 2 : $signed(land_allow) > 1;
    s1_held_r        <= event_held;
    s1_parked_r      <= event_parked;
    s1_want_r        <= event_want;
    s1_budget_some_r <= event_budget != '0;
    s1_addend_r      <= event_addend;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: grant, release or park

  // Take the writes that the RAM reads of stage 0 missed
  always_comb begin
    s1_landed = landed_rd;
    if (land_wr_r && land_wr_node_r == s1_node_r) s1_landed = land_wr_value_r;
    s1_last = last_rd;
    if (last_wr_r && last_wr_node_r == s1_node_r) s1_last = last_wr_value_r;
    s1_list = list_rd;
    if (hold_wr_r && hold_wr_node_r == s1_node_r) s1_list = hold_wr_list_r;
    if ((move_pending_r || move_wr_r) && move_node_r == s1_node_r) s1_list = move_list_r;
    s1_want = s1_want_r;
    for (int path = 0; path < ARRIVALS; path++) begin
      if (i_want_valid[path] && i_want_node[path][INDEX_W-1:0] == s1_node_r) s1_want = 1'b1;
    end
    landed_new = s1_landed + COUNT_W'(s1_kind_r == EVENT_LAND);
  end

  // Take this cycle's pick and the picks not yet taken into the node's picks in flight
  assign s1_take_hit = i_take_valid && i_take_node == s1_node_r;

  always_comb begin
    s1_quiet = !s1_busy_r && !s1_take_hit;
    for (int stage = 0; stage < 2; stage++) begin
      if (i_pending_valid[stage] && i_pending_node[stage] == s1_node_r) s1_quiet = 1'b0;
    end
    s1_allow = s1_take_hit ? s1_allow1_r : s1_allow0_r;
  end

  // A landing grants its node's landed picks plus the budget, and the node may go on while
  // the budget covers its picks still in flight. Picks charged after the landing count by
  // their lengths, which the gain gives back. A wheel return grants one pick beyond the
  // landed ones, because its due time covers one frame.
  always_comb begin
    s1_grant       = 1'b0;
    s1_grant_value = s1_landed + s1_addend_r;
    s1_release     = 1'b0;
    s1_unhold      = 1'b0;
    s1_park        = 1'b0;
    s1_park_due    = s1_due_r;
    s1_unlink      = 1'b0;
    last_wr        = 1'b0;
    last_wr_value  = '{budget: s1_budget_r, due: s1_due_r};
    if (s1_valid_r) begin
      case (s1_kind_r)
        EVENT_LAND: begin
          s1_grant = 1'b1;
          last_wr  = 1'b1;
          if (s1_held_r) begin
            if (s1_allow) begin
              s1_unhold = 1'b1;
            end else if (s1_quiet) begin
              s1_park = 1'b1;
            end
          end
        end
        EVENT_RESOLVE: begin
          s1_grant = 1'b1;
          if (s1_budget_some_r) begin
            s1_unhold = 1'b1;
          end else begin
            s1_park = 1'b1;
          end
        end
        EVENT_RETURN: begin
          s1_grant  = 1'b1;
          s1_unhold = 1'b1;
        end
        EVENT_RECHECK: begin
          if (s1_held_r && !s1_parked_r && s1_quiet) begin
            if (s1_last.budget != '0) begin
              s1_unhold = 1'b1;
            end else begin
              s1_park     = 1'b1;
              s1_park_due = s1_last.due;
            end
          end
        end
        default: begin
          last_wr = 1'b1;
          if (s1_parked_r) begin
            s1_unlink = 1'b1;
          end else begin
            s1_grant = 1'b1;
            if (s1_held_r && s1_quiet) begin
              if (s1_budget_some_r) begin
                s1_unhold = 1'b1;
              end else begin
                s1_park = 1'b1;
              end
            end
          end
        end
      endcase
    end
    s1_release = s1_unhold && s1_want;
  end

  assign o_grant_valid   = s1_grant;
  assign o_grant_node    = s1_node_r;
  assign o_grant_value   = s1_grant_value;
  assign o_release_valid = s1_release;
  assign o_release_node  = s1_node_r;
  assign o_release_list  = s1_list;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_wr_r <= 1'b0;
      last_wr_r <= 1'b0;
      hold_wr_r <= 1'b0;
    end else begin
      land_wr_r <= s1_valid_r && s1_kind_r == EVENT_LAND;
      last_wr_r <= last_wr;
      hold_wr_r <= i_hold_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    land_wr_node_r  <= s1_node_r;
    land_wr_value_r <= landed_new;
    last_wr_node_r  <= s1_node_r;
    last_wr_value_r <= last_wr_value;
    hold_wr_node_r  <= i_hold_node;
    hold_wr_list_r  <= i_hold_list;
  end

  // Keep a held node's new list until the list RAM's write port is free. The list that it is
  // released into comes from this register until the RAM holds it.
  assign move_wr = move_pending_r && !i_hold_valid;
  assign o_move_busy = move_pending_r || move_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_pending_r <= 1'b0;
      move_wr_r      <= 1'b0;
    end else begin
      move_pending_r <= i_move_valid || (move_pending_r && !move_wr);
      move_wr_r      <= move_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_move_valid) begin
      move_node_r <= i_move_node;
      move_list_r <= i_move_list;
    end
  end

  // Keep the node flags. A held node is in no list until it is released.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      want_r   <= '0;
      parked_r <= '0;
    end else begin
      for (int path = 0; path < ARRIVALS; path++) begin
        if (i_want_valid[path]) want_r[i_want_node[path][INDEX_W-1:0]] <= 1'b1;
      end
      if (s1_unhold) begin
        held_r[s1_node_r]   <= 1'b0;
        want_r[s1_node_r]   <= 1'b0;
        parked_r[s1_node_r] <= 1'b0;
      end
      if (s1_park) parked_r[s1_node_r] <= 1'b1;
      if (i_hold_valid) begin
        held_r[i_hold_node] <= 1'b1;
        want_r[i_hold_node] <= i_hold_want;
      end
    end
  end

  assign o_held = held_r;
  assign o_parked = parked_r;

  // Look again at a node that left for want of grant with nothing in flight, which no
  // landing will revisit
  assign recheck_push = i_hold_valid && !(i_take_valid && i_take_node == i_hold_node);

  stm_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(RECHECK_DEPTH)
  ) u_rechecks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (recheck_push),
      .i_data (i_hold_node),
      .i_pop  (recheck_take),
      .o_data (recheck_head),
      .o_empty(recheck_empty),
      .o_full (recheck_full),
      .o_count(recheck_count)
  );

  // Pause one pick for a waiting evaluation or unlink end when no landing gap is in sight. The
  // missing charge then shows up in the charge line and the event takes its landing gap.
  assign gap_wanted = (i_eval_valid && !eval_take) || (resolve_now && !resolve_take);
  assign gap_pause = gap_wanted && !landing_gap_ahead && gap_retry_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_retry_r <= '0;
    end else if (gap_pause) begin
      gap_retry_r <= 5'(GAP_RETRY);
    end else if (gap_retry_r != '0) begin
      gap_retry_r <= gap_retry_r - 1'b1;
    end
  end

  // Count the cycles that a waiting event loses to landings, or a move to holds. An evaluation
  // that waits out an unlink loses its cycles to the unlink, whose end is counted itself.
  function automatic logic [WAIT_W-1:0] wait_next(input logic waiting, input logic lost,
                                                  input logic [WAIT_W-1:0] count);
    if (!waiting) return '0;
    if (lost && count != '1) return count + 1'b1;
    return count;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resolve_wait_r <= '0;
      eval_wait_r    <= '0;
      return_wait_r  <= '0;
      recheck_wait_r <= '0;
      move_wait_r    <= '0;
    end else begin
      resolve_wait_r <= wait_next(resolve_now && !resolve_take, i_land_valid, resolve_wait_r);
      eval_wait_r <= wait_next(i_eval_valid && !eval_take, i_land_valid && !unlink_busy_r,
                               eval_wait_r);
      return_wait_r <= wait_next(return_valid && !return_take, i_land_valid, return_wait_r);
      recheck_wait_r <= wait_next(!recheck_empty && !recheck_take, i_land_valid, recheck_wait_r);
      move_wait_r <= wait_next(move_pending_r && !move_wr, i_hold_valid, move_wait_r);
    end
  end

  assign event_stall = int'(resolve_wait_r) >= EVENT_WAIT || int'(eval_wait_r) >= EVENT_WAIT ||
      int'(return_wait_r) >= EVENT_WAIT || int'(recheck_wait_r) >= EVENT_WAIT ||
      int'(move_wait_r) >= EVENT_WAIT;

  // Pause picks, and so their landings, while rechecks or parks pile up or an event has
  // waited too long
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pick_hold <= 1'b0;
      hold_run_r  <= '0;
    end else begin
      o_pick_hold <= (int'(recheck_count) >= HOLD_FILL) || (int'(park_count) >= HOLD_FILL) ||
          event_stall || gap_pause;
      if (!o_pick_hold) begin
        hold_run_r <= '0;
      end else if (hold_run_r != '1) begin
        hold_run_r <= hold_run_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unlinks

  // Send the unlink once every park before it has reached the wheel
  assign unlink_valid = unlink_busy_r && !unlink_sent_r && !unlink_returned_r && park_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unlink_busy_r     <= 1'b0;
      unlink_sent_r     <= 1'b0;
      unlink_answered_r <= 1'b0;
      unlink_found_r    <= 1'b0;
      unlink_returned_r <= 1'b0;
    end else begin
      if (s1_unlink) begin
        unlink_busy_r     <= 1'b1;
        unlink_sent_r     <= 1'b0;
        unlink_answered_r <= 1'b0;
        unlink_found_r    <= 1'b0;
        unlink_returned_r <= return_take && return_of_unlink;
      end else if (resolve_take) begin
        unlink_busy_r <= 1'b0;
      end else begin
        if (unlink_valid && unlink_ready) unlink_sent_r <= 1'b1;
        if (unlink_done) begin
          unlink_answered_r <= 1'b1;
          unlink_found_r    <= unlink_found;
        end
        if (return_take && return_of_unlink) unlink_returned_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_unlink) begin
      unlink_node_r   <= s1_node_r;
      unlink_budget_r <= s1_budget_r;
      unlink_due_r    <= s1_due_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Wheel

  assign park_in.node = s1_node_r;
  assign park_in.due  = s1_park_due;
  assign park_valid   = !park_empty && !unlink_valid;

  stm_fifo #(
      .WIDTH(PARK_W),
      .DEPTH(PARK_DEPTH)
  ) u_parks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s1_park),
      .i_data (park_in),
      .i_pop  (park_valid && park_ready),
      .o_data (park_head),
      .o_empty(park_empty),
      .o_full (park_full),
      .o_count(park_count)
  );

  stm_wheel #(
      .NODES (NODES),
      .TIME_W(WHEEL_TIME_W)
  ) u_wheel (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_now         (i_now),
      .i_park_valid  (park_valid),
      .i_park_node   (park_head.node),
      .i_park_due    (park_head.due),
      .o_park_ready  (park_ready),
      .i_unlink_valid(unlink_valid),
      .i_unlink_node (unlink_node_r),
      .o_unlink_ready(unlink_ready),
      .o_unlink_done (unlink_done),
      .o_unlink_found(unlink_found),
      .o_return_valid(return_valid),
      .o_return_node (return_node),
      .i_return_ready(return_ready),
      .o_init_done   (wheel_init_done)
  );

  // ---------------------------------------------------------------------------
  // Memories

  stm_ram_queued #(
      .DEPTH      (NODES),
      .WIDTH      (COUNT_W),
      .QUEUE_DEPTH(16),
      .LEVEL_W    (5)
  ) u_landed (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(init_done[0]),
      .i_rd_en(event_valid),
      .i_rd_addr(event_node),
      .o_rd_data(landed_rd),
      .i_wr_en(s1_valid_r && s1_kind_r == EVENT_LAND),
      .i_wr_addr(s1_node_r),
      .i_wr_data(landed_new),
      .o_wr_ready(ram_ready[0]),
      .o_level(ram_level[0]),
      .o_hold(ram_hold[0])
  );

  stm_ram_queued #(
      .DEPTH      (NODES),
      .WIDTH      (LAST_W),
      .QUEUE_DEPTH(16),
      .LEVEL_W    (5),
      .SWEEP_VALUE(LAST_W'({BUDGET_W'(BUDGET_MAX), WHEEL_TIME_W'(0)}))
  ) u_last (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(init_done[1]),
      .i_rd_en(event_valid),
      .i_rd_addr(event_node),
      .o_rd_data(last_rd),
      .i_wr_en(last_wr),
      .i_wr_addr(s1_node_r),
      .i_wr_data(last_wr_value),
      .o_wr_ready(ram_ready[1]),
      .o_level(ram_level[1]),
      .o_hold(ram_hold[1])
  );

  stm_ram_queued #(
      .DEPTH      (NODES),
      .WIDTH      (LIST_W),
      .QUEUE_DEPTH(16),
      .LEVEL_W    (5)
  ) u_list (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(init_done[2]),
      .i_rd_en(event_valid),
      .i_rd_addr(event_node),
      .o_rd_data(list_rd),
      .i_wr_en(i_hold_valid || move_wr),
      .i_wr_addr(i_hold_valid ? i_hold_node : move_node_r),
      .i_wr_data(i_hold_valid ? i_hold_list : move_list_r),
      .o_wr_ready(ram_ready[2]),
      .o_level(ram_level[2]),
      .o_hold(ram_hold[2])
  );

  assign init_done[3] = wheel_init_done;
  assign init_done[4] = 1'b1;
  assign o_init_done  = &init_done;

  // ---------------------------------------------------------------------------
  // Assertions

  // Picks of a node in flight, for the checks of stage 1 below
  function automatic int flight_picks(input logic [FLIGHT-1:0] valid,
                                      input logic [FLIGHT-1:0][INDEX_W-1:0] nodes,
                                      input logic [INDEX_W-1:0] node);
    int picks;
    picks = 0;
    for (int slot = 0; slot < FLIGHT; slot++) begin
      if (valid[slot] && nodes[slot] == node) picks = picks + 1;
    end
    return picks;
  endfunction

  stage1_flags_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> s1_held_r == held_r[s1_node_r] && s1_parked_r == parked_r[s1_node_r] &&
      s1_want_r == want_r[s1_node_r]);

  stage1_picks_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_kind_r == EVENT_LAND || s1_kind_r == EVENT_EVAL ||
      s1_kind_r == EVENT_RECHECK) |-> s1_busy_r == (flight_picks(
      flight_valid_r, flight_node_r, s1_node_r
  ) != 0));

  stage1_allow_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_kind_r == EVENT_LAND |-> s1_allow == (int'(s1_budget_r) +
      int'(s1_gain_r) - flight_picks(
      flight_valid_r, flight_node_r, s1_node_r
  ) - int'(s1_take_hit) > 0));

  stage1_grant_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_grant && s1_kind_r != EVENT_RETURN |->
      s1_grant_value == landed_new + COUNT_W'(s1_budget_r) + COUNT_W'(s1_gain_r));

  flight_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid |-> !flight_valid_r[flight_wr_r] || i_land_valid && flight_rd_r == flight_wr_r);

  landing_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land_valid |-> flight_valid_r[flight_rd_r] && flight_node_r[flight_rd_r] == i_land_node);

  park_of_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_park |-> held_r[s1_node_r] && (s1_kind_r == EVENT_RESOLVE || !parked_r[s1_node_r]));

  landing_not_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land_valid |-> !parked_r[i_land_node]);

  return_of_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) return_valid |-> parked_r[return_node]);

  hold_of_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_valid |-> !held_r[i_hold_node]);

  parks_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_park |-> !park_full);

  rechecks_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recheck_push |-> !recheck_full);

  landing_follows_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land_valid |-> charge_line_r[SHAPER_LATENCY-1]);

  picks_stop_at_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid || i_hold_valid |-> int'(hold_run_r) < PICK_DRAIN);

  resolve_taken_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(resolve_wait_r) < LAND_LIMIT);

  eval_taken_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(eval_wait_r) < LAND_LIMIT);

  return_taken_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(return_wait_r) < LAND_LIMIT);

  recheck_taken_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(recheck_wait_r) < LAND_LIMIT);

  move_taken_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(move_wait_r) < MOVE_LIMIT);

  move_of_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_move_valid |-> held_r[i_move_node] && !o_move_busy);

  ram_writes_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &ram_ready);

endmodule
