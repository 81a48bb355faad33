// Walk of one parent's class lists

module stm_sched_walk
  import stm_pkg::*;
  import stm_sched_pkg::*;
#(
    parameter int LIST_W   = 11,
    parameter int PARENT_W = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Request, taken while idle
    input  logic                    i_start,
    input  logic [    PARENT_W-1:0] i_parent,
    output logic                    o_busy,
    output logic [    PARENT_W-1:0] o_parent,
    // Arrivals and their activations have drained, and the look slot is free
    input  logic                    i_quiet,
    input  logic                    i_slot_taken,
    input  logic                    i_slot_wanted,
    // Looks issued into the pick pipeline, and what they found
    output logic                    o_look,
    output logic [      LIST_W-1:0] o_look_list,
    input  logic                    i_count_valid,
    input  logic [LIST_COUNT_W-1:0] i_count,
    input  logic                    i_drop,
    input  logic                    i_pop_valid,
    input  logic [      NODE_W-1:0] i_pop_node,
    input  logic [      PRIO_W-1:0] i_pop_prio,
    input  logic [    PARENT_W-1:0] i_pop_parent,
    input  logic [             1:0] i_pop_mode,
    input  logic                    i_pop_green,
    // Pushes into the new lists
    output logic                    o_push_valid,
    output logic [      NODE_W-1:0] o_push_node,
    output logic [      LIST_W-1:0] o_push_list,
    input  logic                    i_push_taken
);

  localparam int DEPTH = 16;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_PROBE,
    WALK_COUNT,
    WALK_RUN,
    WALK_DRAIN
  } walk_state_e;

  // Re-push of one node
  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [LIST_W-1:0] list;
  } push_t;

  localparam int PUSH_W = $bits(push_t);

  walk_state_e                    state_r;
  walk_state_e                    state_nxt;
  logic        [    PARENT_W-1:0] parent_r;

  logic        [     CLASS_W-1:0] class_r;
  logic        [     CLASS_W-1:0] class_nxt;
  logic        [LIST_COUNT_W-1:0] left_r;
  logic        [LIST_COUNT_W-1:0] left_nxt;
  logic        [             1:0] flight_r;
  logic                           look_d1_r;
  logic                           look_d2_r;
  logic        [             1:0] flight_nxt;
  logic                           room;
  logic                           last_class;
  push_t                          push_in;
  push_t                          push_head;
  logic                           push_empty;
  logic                           push_full;
  logic        [             4:0] push_count;

  assign o_busy = (state_r != WALK_IDLE);
  assign o_parent = parent_r;

  // Look only while the re-push FIFO has room for every look in flight
  // Leave every second look slot to a pick of another parent that wants it, so both go on
  assign room = (int'(push_count) + int'(flight_r) + 1 < DEPTH) && !i_slot_taken &&
      !(i_slot_wanted && look_d1_r);
  assign last_class = (class_r == CLASS_W'(CLASSES - 1));

  always_comb begin
    state_nxt = state_r;
    class_nxt = class_r;
    left_nxt  = left_r;
    o_look    = 1'b0;
    case (state_r)
      WALK_IDLE: begin
        if (i_start) state_nxt = WALK_WAIT;
      end
      WALK_WAIT: begin
        class_nxt = '0;
        if (i_quiet) state_nxt = WALK_PROBE;
      end
      WALK_PROBE: begin
        if (room) begin
          o_look    = 1'b1;
          state_nxt = WALK_COUNT;
        end
      end
      WALK_COUNT: begin
        // The probe itself pops the first node
        left_nxt = (i_count == '0) ? '0 : i_count - 1'b1;
        if (left_nxt == '0) begin
          class_nxt = class_r + 1'b1;
          state_nxt = last_class ? WALK_DRAIN : WALK_PROBE;
        end else begin
          state_nxt = WALK_RUN;
        end
      end
      WALK_RUN: begin
        if (room) begin
          o_look   = 1'b1;
          left_nxt = left_r - 1'b1;
          if (left_nxt == '0) begin
            class_nxt = class_r + 1'b1;
            state_nxt = last_class ? WALK_DRAIN : WALK_PROBE;
          end
        end
      end
      WALK_DRAIN: begin
        if (flight_r == '0 && push_empty) state_nxt = WALK_IDLE;
      end
      default: state_nxt = WALK_IDLE;
    endcase
  end

  assign o_look_list = LIST_W'({parent_r, class_r});

  // Count looks until they reach the decision, where a pop is pushed in the same cycle. This
  // keeps the pick decision away from the walk's state.
  always_comb begin
    flight_nxt = flight_r + 2'(o_look) - 2'(look_d2_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_d1_r <= 1'b0;
      look_d2_r <= 1'b0;
    end else begin
      look_d1_r <= o_look;
      look_d2_r <= look_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= WALK_IDLE;
      class_r  <= '0;
      left_r   <= '0;
      flight_r <= '0;
    end else begin
      state_r  <= state_nxt;
      class_r  <= class_nxt;
      left_r   <= left_nxt;
      flight_r <= flight_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == WALK_IDLE && i_start) parent_r <= i_parent;
  end

  // Push every popped node into its class under its parent of now
  always_comb begin
    push_in.node = i_pop_node;
    push_in.list = LIST_W'({i_pop_parent, class_of(i_pop_mode, i_pop_prio, i_pop_green)});
  end

  stm_fifo #(
      .WIDTH(PUSH_W),
      .DEPTH(DEPTH)
  ) u_pushes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_pop_valid),
      .i_data (push_in),
      .i_pop  (i_push_taken),
      .o_data (push_head),
      .o_empty(push_empty),
      .o_full (push_full),
      .o_count(push_count)
  );

  assign o_push_valid = !push_empty;
  assign o_push_node  = push_head.node;
  assign o_push_list  = push_head.list;

  // Assertions
  pushes_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> !push_full);

  pops_were_looked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pop_valid || i_drop || i_count_valid) |-> flight_r != '0);

  pops_fit_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(flight_r) <= 2);

  pop_of_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> look_d2_r);

  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == WALK_IDLE);

endmodule
