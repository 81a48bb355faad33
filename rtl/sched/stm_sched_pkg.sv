// Scheduler list types

package stm_sched_pkg;

  import stm_pkg::*;

  // Lanes per striped list
  localparam int LANES = 4;
  localparam int LANE_W = 2;

  // Node and count widths at full size, shared by every level
  localparam int NODE_W = QUEUE_W;
  localparam int LIST_COUNT_W = QUEUE_W + 1;

  // Class lists per parent
  localparam int CLASS_W = 3;

  // State of one striped list
  typedef struct packed {
    logic [LIST_COUNT_W-1:0]      count;
    logic [LANE_W-1:0]            pop_lane;
    logic [LANES-1:0][NODE_W-1:0] head;
    logic [LANES-1:0][NODE_W-1:0] tail;
  } stm_list_state_t;

  localparam int LIST_STATE_W = $bits(stm_list_state_t);

  // Picks that every bucket that is on allows when full, since its burst and its debt
  // allowance are a frame each at least
  localparam int GRANT_RESTART = 2;

  // Deficit arithmetic
  localparam int DEFICIT_W = 24;
  localparam int QUANTUM_MIN = LEN_MAX;
  localparam int UNKNOWN_LEN = LEN_MAX;

  // Head of the lane that is popped next
  function automatic logic [NODE_W-1:0] list_head(input logic [LANES-1:0][NODE_W-1:0] head,
                                                  input logic [LANE_W-1:0] pop_lane);
    return head[pop_lane];
  endfunction

  // Lowest class that holds a child
  function automatic logic [CLASS_W-1:0] lowest_class(input logic [CLASSES-1:0] busy);
    logic [CLASS_W-1:0] class_id;
    class_id = '0;
    for (int index = CLASSES - 1; index >= 0; index--) begin
      if (busy[index]) class_id = CLASS_W'(index);
    end
    return class_id;
  endfunction

  // Class that a child joins under its parent's mode. A shaped parent serves green children
  // in class 0 and red ones in class 1.
  function automatic logic [CLASS_W-1:0] class_of(input logic [1:0] mode,
                                                  input logic [PRIO_W-1:0] prio, input logic green);
    logic [CLASS_W-1:0] class_id;
    case (mode)
      2'(ARB_SP): class_id = CLASS_W'(prio);
      2'(ARB_SHAPED): class_id = green ? CLASS_W'(0) : CLASS_W'(1);
      default: class_id = '0;
    endcase
    return class_id;
  endfunction

endpackage
