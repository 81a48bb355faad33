// One scheduler level

module stm_sched_level
  import stm_pkg::*;
  import stm_sched_pkg::*;
#(
    parameter int LISTS    = 2048,
    parameter int NODES    = 4096,
    parameter int ARRIVALS = 1,
    // Arrival paths whose arrivals the decision of the same cycle does not take
    parameter logic [ARRIVALS-1:0] LATE_PATHS = '0,
    // Hold back nodes whose shaper grant is used up
    parameter bit GATE = 1'b0,
    // Arrival path that gives back picks which made no pick at the level below, -1 for none
    parameter int RETURN_PATH = -1,
    // Count the pushes on their way into each parent's lists
    parameter bit PENDING = 1'b0,
    // Activations that can still reach a FIFO after its fill reaches the hold level: arrivals
    // after the arrival hold, and returns after the pick hold
    parameter int ARRIVE_SKID = 12,
    parameter int RETURN_SKID = 7,
    // Keep the list states in twin RAMs
    parameter bit LIST_TWIN = 1'b0,
    parameter int LIST_W   = (LISTS > 1) ? $clog2(LISTS) : 1,
    parameter int INDEX_W  = (NODES > 1) ? $clog2(NODES) : 1,
    parameter int PARENT_W = (LIST_W > CLASS_W) ? LIST_W - CLASS_W : 1,
    parameter int PARENTS  = LISTS / CLASSES
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_restart,
    output logic                               o_init_done,
    output logic                               o_pick_hold,
    output logic                               o_cfg_hold,
    output logic                               o_arrive_hold,
    // Arrivals of backlog, each possibly activating its node
    input  logic [ ARRIVALS-1:0]               i_arrive_valid,
    input  logic [ ARRIVALS-1:0][  NODE_W-1:0] i_arrive_node,
    input  logic [ ARRIVALS-1:0][PARENT_W-1:0] i_arrive_parent,
    input  logic [ ARRIVALS-1:0][         1:0] i_arrive_mode,
    input  logic [ ARRIVALS-1:0][ COUNT_W-1:0] i_arrive_delta,
    // Pick look, decided two cycles later, with the parent's list that it takes when its own
    // list is empty
    input  logic                               i_look_valid,
    input  logic [   LIST_W-1:0]               i_look_list,
    input  logic [   LIST_W-1:0]               i_look_second_list,
    input  logic                               i_look_cancel,
    output logic                               o_decide_live,
    output logic                               o_miss,
    output logic                               o_take,
    output logic [   NODE_W-1:0]               o_take_node,
    output logic                               o_take_remove,
    output logic                               o_take_keep,
    output logic [  COUNT_W-1:0]               o_take_backlog,
    output logic [LIST_COUNT_W-1:0]            o_take_count,
    output logic [   LIST_W-1:0]               o_take_list,
    // Walk of one parent's lists after a change of its mode, a child's class or a parent
    input  logic                               i_walk_start,
    input  logic [ PARENT_W-1:0]               i_walk_parent,
    output logic                               o_walk_busy,
    output logic                               o_walk_pop,
    output logic [   NODE_W-1:0]               o_walk_pop_node,
    output logic [  COUNT_W-1:0]               o_walk_pop_backlog,
    input  logic [ PARENT_W-1:0]               i_walk_pop_parent,
    input  logic [          1:0]               i_walk_pop_mode,
    // A node's backlog read in the look slot, answered two cycles later, and a push of a
    // node into a list outside its arrivals
    input  logic                               i_probe_valid,
    input  logic [   NODE_W-1:0]               i_probe_node,
    output logic                               o_probe_done,
    output logic [   NODE_W-1:0]               o_probe_node,
    output logic [  COUNT_W-1:0]               o_probe_backlog,
    output logic [   PRIO_W-1:0]               o_probe_prio,
    input  logic                               i_relist_valid,
    input  logic [   NODE_W-1:0]               i_relist_node,
    input  logic [   LIST_W-1:0]               i_relist_list,
    // The node of the decision may not be picked, and if so it is held outside
    input  logic                               i_head_block,
    input  logic                               i_block_holds,
    // Refunds of pick results
    input  logic                               i_refund_valid,
    input  logic [   NODE_W-1:0]               i_refund_node,
    input  logic [    LEN_W-1:0]               i_refund_len,
    input  logic                               i_refund_empty,
    // Node settings, read in the look slot and answered a cycle later
    input  logic                               i_cfg_look,
    input  logic [  INDEX_W-1:0]               i_cfg_node,
    output logic [   PRIO_W-1:0]               o_cfg_prio,
    output logic [QUANTUM_W-1:0]               o_cfg_quantum,
    input  logic                               i_cfg_write,
    input  logic [  INDEX_W-1:0]               i_cfg_write_node,
    input  logic [   PRIO_W-1:0]               i_cfg_write_prio,
    input  logic [QUANTUM_W-1:0]               i_cfg_write_quantum,
    // Lists that hold nodes, listed nodes, and arrivals about to list theirs
    output logic [    LISTS-1:0]               o_list_busy,
    output logic [ ARRIVALS-1:0]               o_arriving_valid,
    output logic [ ARRIVALS-1:0][  NODE_W-1:0] o_arriving_node,
    output logic [ ARRIVALS-1:0]               o_arriving_counted,
    output logic [ ARRIVALS-1:0][  LIST_W-1:0] o_arriving_list,
    output logic [ ARRIVALS-1:0][ COUNT_W-1:0] o_arriving_delta,
    output logic [    NODES-1:0]               o_listed,
    // Colors for shaped parents, and the shaper grants of the pick decision
    input  logic [    NODES-1:0]               i_green,
    input  logic [  PARENTS-1:0]               i_shaped,
    input  logic [    NODES-1:0]               i_held,
    input  logic                               i_grant_valid,
    input  logic [  INDEX_W-1:0]               i_grant_node,
    input  logic [  COUNT_W-1:0]               i_grant_value,
    output logic                               o_hold_valid,
    output logic [   NODE_W-1:0]               o_hold_node,
    output logic                               o_hold_want,
    output logic [   LIST_W-1:0]               o_hold_list,
    output logic [ ARRIVALS-1:0]               o_arrive_held,
    // Released nodes with the parent they name, and the parent and mode of their push a
    // cycle later
    input  logic                               i_release_valid,
    input  logic [   NODE_W-1:0]               i_release_node,
    input  logic [ PARENT_W-1:0]               i_release_parent,
    input  logic [ PARENT_W-1:0]               i_release1_parent,
    input  logic [          1:0]               i_release1_mode,
    // Parents with a push on its way into their lists
    output logic [  PARENTS-1:0]               o_parent_pending
);

  localparam int QCFG_W = PRIO_W + QUANTUM_W;
  localparam int QSTATE_W = COUNT_W + DEFICIT_W;
  localparam int ACTIVATION_DEPTH = 32;
  localparam int ACT_FILL_W = $clog2(ACTIVATION_DEPTH) + 1;

  // Results keep arriving for the whole buffer manager pipeline after picks pause
  localparam int RESULT_QUEUE_DEPTH = 16;

  // Arrivals keep coming for the notice skid after the hold rises
  localparam int ARRIVE_QUEUE_DEPTH = 16;

  // Writes of the pipeline keep coming after the hold rises
  localparam int WRITE_QUEUE_DEPTH = 16;
  localparam int ACT_PICK_W = (ARRIVALS > 1) ? $clog2(ARRIVALS) : 1;

  // Releases come at most one per cycle from the hold unit
  localparam int RELEASE_DEPTH = 16;

  // Moves wait behind every other push, and picks pause while four or more wait
  localparam int MOVE_DEPTH = 16;
  localparam int MOVE_HOLD_LEVEL = 4;

  // Looks of a parent that are issued before its class choice sees a shift
  localparam int SHIFT_LOOKS = 3;

  // Lists of a look: its own and the parent's second
  localparam int OWN = 0;
  localparam int SECOND = 1;

  // RAMs without the arrival counts
  localparam int RAM_QSTATE = 0;
  localparam int RAM_REFUND_RESULT = 1;
  localparam int RAM_REFUND_PICK = 2;
  localparam int RAM_QCFG = 3;
  localparam int RAMS = 4;

  // Write queue fill, wide enough for every queue depth used here
  localparam int LEVEL_W = 5;

  typedef logic [DEFICIT_W-1:0] deficit_t;

  // Activation waiting for its list push
  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [LIST_W-1:0] list;
  } activation_t;

  localparam int ACTIVATION_W = $bits(activation_t);

  // Pick-side state per node
  typedef struct packed {
    logic [COUNT_W-1:0] picks;
    deficit_t           credit;
  } qstate_t;

  // Settings per node
  typedef struct packed {
    logic [PRIO_W-1:0]    prio;
    logic [QUANTUM_W-1:0] quantum;
  } qcfg_t;

  // Sweeps and write queue levels
  logic            [      RAMS-1:0]               ram_init_done;
  logic            [      RAMS-1:0]               ram_hold;
  logic            [  ARRIVALS-1:0]               arrive_init_done;
  logic            [  ARRIVALS-1:0]               count_init_done;
  logic            [  ARRIVALS-1:0]               prio_init_done;
  logic            [  ARRIVALS-1:0]               arrive_hold;
  logic            [  ARRIVALS-1:0]               count_hold;
  logic            [  ARRIVALS-1:0]               prio_hold;
  logic            [  ARRIVALS-1:0]               arrive_ready;
  logic            [  ARRIVALS-1:0]               count_ready;
  logic            [  ARRIVALS-1:0]               prio_ready;
  logic            [  ARRIVALS-1:0][ LEVEL_W-1:0] arrive_level;
  logic            [  ARRIVALS-1:0][ LEVEL_W-1:0] count_level;
  logic            [  ARRIVALS-1:0][ LEVEL_W-1:0] prio_level;
  logic            [      RAMS-1:0]               ram_ready;
  logic            [      RAMS-1:0][ LEVEL_W-1:0] ram_level;
  logic                                           queues_taken;
  logic                                           queues_room;
  logic                                           list_init_done;
  logic                                           list_hold;
  logic                                           clear_n;
  logic                                           init_done_r;
  logic                                           pick_hold_r;

  // Arrival pipeline
  logic            [  ARRIVALS-1:0]               arrive1_valid_r;
  logic            [  ARRIVALS-1:0][  NODE_W-1:0] arrive1_node_r;
  logic            [  ARRIVALS-1:0][PARENT_W-1:0] arrive1_parent_r;
  logic            [  ARRIVALS-1:0][         1:0] arrive1_mode_r;
  logic            [  ARRIVALS-1:0][ COUNT_W-1:0] arrive1_delta_r;
  logic            [  ARRIVALS-1:0]               arrive1_listed_r;
  logic            [   COUNT_W-1:0]               arrive_rd          [ARRIVALS];
  logic            [    PRIO_W-1:0]               arrive_prio_rd     [ARRIVALS];
  logic            [   COUNT_W-1:0]               arrive_new         [ARRIVALS];
  logic            [  ARRIVALS-1:0]               arrive_wr_last_r;
  logic            [  ARRIVALS-1:0][  NODE_W-1:0] arrive_wr_node_r;
  logic            [   COUNT_W-1:0]               arrive_wr_count_r  [ARRIVALS];
  logic            [  ARRIVALS-1:0]               activate;
  activation_t                                    activation         [ARRIVALS];

  // Activations
  activation_t                                    act_fifo_head      [ARRIVALS];
  logic            [  ARRIVALS-1:0]               act_fifo_empty;
  logic            [  ARRIVALS-1:0]               act_fifo_full;
  logic            [  ARRIVALS-1:0]               act_fifo_pop;
  logic            [ACT_FILL_W-1:0]               act_fifo_count     [ARRIVALS];
  logic            [  ARRIVALS-1:0]               act_fifo_high;
  logic                                           act_arrive_hold;
  logic                                           act_pick_hold;
  logic                                           act_turn_r;
  logic            [ACT_PICK_W-1:0]               act_pick;
  logic                                           act_pop;
  logic                                           act_take;
  logic                                           act_stage_valid_r;
  activation_t                                    act_stage_r;
  activation_t                                    act_head;
  logic                                           act1_valid_r;
  activation_t                                    act1_r;

  // Refunds
  logic                                           refund1_valid_r;
  logic            [    NODE_W-1:0]               refund1_node_r;
  deficit_t                                       refund1_value_r;
  deficit_t                                       refund_rd;
  deficit_t                                       refund_new;
  logic                                           refund_wr_last_r;
  logic            [    NODE_W-1:0]               refund_wr_node_r;
  deficit_t                                       refund_wr_value_r;
  logic                                           refund_wr2_last_r;
  logic            [    NODE_W-1:0]               refund_wr2_node_r;
  deficit_t                                       refund_wr2_value_r;

  // Look and head stage
  logic                                           head_live_r;
  logic                                           head_walk_r;
  logic                                           head_probe_r;
  logic            [    NODE_W-1:0]               probe_node_r;
  logic                                           head_read;
  logic                                           head_dropped_r;
  logic                                           head_any;
  logic                                           head_live;
  logic                                           look_live;
  logic                                           look_blocked;
  logic                                           look_en;
  logic            [    LIST_W-1:0]               look_list;
  logic                                           head_cfg_r;
  logic            [    LIST_W-1:0]               head_list_r;
  logic            [    LIST_W-1:0]               head_list;
  logic                                           head_redirect;
  stm_list_state_t                                look_state;
  stm_list_state_t                                head_state;
  logic            [    NODE_W-1:0]               head_node;
  logic            [    NODE_W-1:0]               head_read_node;
  logic            [    NODE_W-1:0]               decide_next;
  logic                                           head_same;
  logic                                           head_follow;
  logic                                           head_second_r;
  logic            [    LIST_W-1:0]               head_second_list_r;
  logic                                           head_second;
  logic                                           head_second_taken;
  stm_list_state_t                                second_state;
  logic            [           1:0][LIST_W-1:0]   candidate_list;
  stm_list_state_t [           1:0]               candidate_base;
  stm_list_state_t [           1:0]               candidate_state;
  logic            [           1:0]               candidate_same;
  logic            [           1:0]               candidate_filled;
  logic            [           1:0][NODE_W-1:0]   candidate_node;
  logic                                           head_pickable;

  // Decide stage
  logic                                           decide_live_r;
  logic                                           decide_walk_r;
  logic                                           decide_probe_r;
  logic                                           decide_any;
  logic            [    LIST_W-1:0]               decide_list_r;
  stm_list_state_t                                decide_state_r;
  logic            [    NODE_W-1:0]               decide_node_r;
  logic                                           decide_follow_r;
  logic            [   COUNT_W-1:0]               follow_count_r     [ARRIVALS];
  deficit_t                                       follow_refund_r;
  qcfg_t                                          follow_qcfg_r;
  logic            [   COUNT_W-1:0]               pick_count_rd      [ARRIVALS];
  logic            [   COUNT_W-1:0]               pick_count         [ARRIVALS];
  logic            [   COUNT_W-1:0]               pick_arrived;
  logic            [   COUNT_W-1:0]               pick_base          [ARRIVALS];
  logic            [   COUNT_W-1:0]               pick_missed        [ARRIVALS];
  logic            [   COUNT_W-1:0]               arrive_wr_delta_r  [ARRIVALS];
  qstate_t                                        pick_qstate_rd;
  deficit_t                                       pick_refund_rd;
  qcfg_t                                          pick_qcfg_rd;
  qcfg_t                                          pick_qcfg;
  qstate_t                                        pick_qstate;
  deficit_t                                       pick_refund;
  logic            [   COUNT_W-1:0]               pick_backlog;
  deficit_t                                       pick_estimate;
  deficit_t                                       pick_remaining;
  logic                                           pick_take;
  logic                                           pick_remove;
  logic                                           pick_stale;
  logic                                           pick_leave;
  logic                                           pick_drop;
  logic                                           pick_rotate;
  logic                                           pick_move;
  logic                                           pick_push;
  logic            [   CLASS_W-1:0]               rotate_class;
  logic            [    LIST_W-1:0]               rotate_list;
  logic                                           rotate_away;
  logic                                           shift_ready;
  logic                                           pick_shift;
  logic            [           1:0]               head_shaped_busy;
  logic            [           1:0]               decide_shaped_busy_r;
  qstate_t                                        pick_qstate_new;
  logic                                           qstate_wr_last_r;
  logic            [    NODE_W-1:0]               qstate_wr_node_r;
  qstate_t                                        qstate_wr_value_r;
  logic                                           qstate_wr2_last_r;
  logic            [    NODE_W-1:0]               qstate_wr2_node_r;
  qstate_t                                        qstate_wr2_value_r;

  // Pushes of probed nodes
  activation_t                                    relist_in;
  activation_t                                    relist_head;
  logic                                           relist_empty;
  logic                                           relist_full;
  logic                                           relist_taken;
  // The relist FIFO fill is checked by its own assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [           2:0]               relist_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Shaper grants and releases of held nodes
  logic            [   COUNT_W-1:0]               grant_rd;
  logic            [   COUNT_W-1:0]               pick_grant;
  logic            [   COUNT_W-1:0]               pick_allow;
  logic            [   COUNT_W-1:0]               follow_grant_r;
  logic                                           pick_nogrant;
  logic            [   COUNT_W-1:0]               pick_returned;
  logic                                           grant_init_done;
  logic                                           pick_spent;
  logic                                           pick_turn;
  logic            [  ARRIVALS-1:0]               arrive_held;
  logic                                           release1_valid_r;
  logic            [    NODE_W-1:0]               release1_node_r;
  logic            [    PRIO_W-1:0]               release_prio_rd;
  logic            [    PRIO_W-1:0]               release_prio;
  logic                                           prio_wr_last_r;
  logic            [   INDEX_W-1:0]               prio_wr_node_r;
  logic            [    PRIO_W-1:0]               prio_wr_value_r;
  logic                                           release_prio_init_done;
  logic                                           release_prio_hold;
  logic                                           release_prio_ready;
  logic            [   LEVEL_W-1:0]               release_prio_level;
  activation_t                                    release_in;
  activation_t                                    release_head;
  logic                                           release_empty;
  logic                                           release_full;
  logic                                           release_taken;
  logic                                           release_direct;
  // The release FIFO fill is checked by its own assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [           4:0]               release_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Rotations into the other class list of a shaped parent
  activation_t                                    move_in;
  activation_t                                    move_head;
  logic                                           move_empty;
  logic                                           move_full;
  logic                                           move_taken;
  logic            [           4:0]               move_count;
  logic                                           move_hold;

  // Shift of a lone child into its new list, followed by the looks of the list it left
  logic                                           shift_last_r;
  logic            [           1:0]               shift_looks_r;
  logic                                           shift_open_r;
  logic            [    LIST_W-1:0]               shift_from_r;
  logic            [    LIST_W-1:0]               shift_to_r;
  stm_list_state_t                                shift_state_r;

  // Walk
  logic                                           walk_busy;
  logic            [  PARENT_W-1:0]               walk_parent;
  logic                                           walk_look;
  logic            [    LIST_W-1:0]               walk_look_list;
  logic                                           walk_push_valid;
  logic            [    NODE_W-1:0]               walk_push_node;
  logic            [    LIST_W-1:0]               walk_push_list;
  logic                                           walk_push_taken;
  logic                                           walk_quiet;

  // List updates
  logic                                           new_pick_valid;
  logic            [    LIST_W-1:0]               new_pick_list;
  stm_list_state_t                                new_pick_state;
  logic                                           new_act_valid;
  logic            [    LIST_W-1:0]               new_act_list;
  // An activation push only sets its list busy, so its new state goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  stm_list_state_t                                new_act_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [     LISTS-1:0]               list_busy_r;
  logic                                           busy_pick_r;
  logic            [    LIST_W-1:0]               busy_pick_list_r;
  logic                                           busy_pick_set_r;
  logic                                           busy_act_r;
  logic            [    LIST_W-1:0]               busy_act_list_r;
  logic                                           busy_act_set_r;
  logic            [     NODES-1:0]               listed_r;

  // Clear the datapath on a restart, and keep the priorities and quanta
  assign clear_n = i_rst_n && !i_restart;

  // Wait for every sweep
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= (&ram_init_done) && (&arrive_init_done) && (&count_init_done) &&
          (&prio_init_done) && release_prio_init_done && list_init_done && grant_init_done;
    end
  end

  assign o_init_done = init_done_r;

  // Pause picks while a write queue behind them fills. Results follow the picks, so the refund
  // queues count here although results cannot be paused themselves.
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      pick_hold_r <= 1'b0;
    end else begin
      pick_hold_r <= ram_hold[RAM_QSTATE] || ram_hold[RAM_REFUND_RESULT] ||
          ram_hold[RAM_REFUND_PICK] || move_hold || act_pick_hold;
    end
  end

  assign o_pick_hold = pick_hold_r || list_hold;
  assign o_cfg_hold  = ram_hold[RAM_QCFG] || (|prio_hold) || release_prio_hold;

  // Ask for a pause of the arrivals while their count queues or activation FIFOs fill, or a
  // walk waits for them
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      o_arrive_hold <= 1'b0;
    end else begin
      o_arrive_hold <= (|arrive_hold) || (|count_hold) || act_arrive_hold || walk_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Arrivals

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      arrive1_valid_r  <= '0;
      arrive_wr_last_r <= '0;
    end else begin
      arrive1_valid_r  <= i_arrive_valid;
      arrive_wr_last_r <= arrive1_valid_r;
    end
  end

  for (genvar path = 0; path < ARRIVALS; path++) begin : g_arrival
    always_ff @(posedge i_clk) begin
      arrive1_node_r[path]    <= i_arrive_node[path];
      arrive1_parent_r[path]  <= i_arrive_parent[path];
      arrive1_mode_r[path]    <= i_arrive_mode[path];
      arrive1_delta_r[path]   <= i_arrive_delta[path];
      arrive_wr_node_r[path]  <= arrive1_node_r[path];
      arrive_wr_count_r[path] <= arrive_new[path];
      arrive_wr_delta_r[path] <= arrive1_delta_r[path];
    end

    // Count the arrival, taking the previous write of the same node
    always_comb begin
      arrive_new[path] = arrive_rd[path];
      if (arrive_wr_last_r[path] && arrive_wr_node_r[path] == arrive1_node_r[path]) begin
        arrive_new[path] = arrive_wr_count_r[path];
      end
      arrive_new[path] = arrive_new[path] + arrive1_delta_r[path];
    end

    // Look up the listed flag as the arrival comes, taking this cycle's updates of it
    always_ff @(posedge i_clk) begin
      arrive1_listed_r[path] <=
          (listed_r[i_arrive_node[path][INDEX_W-1:0]] &&
           !(pick_drop && decide_node_r == i_arrive_node[path])) ||
          (|(activate & arrive_match(i_arrive_node[path]))) ||
          (i_release_valid && i_release_node == i_arrive_node[path]);
    end

    always_comb begin
      activation[path].node = arrive1_node_r[path];
      activation[path].list = LIST_W'({
        arrive1_parent_r[path],
        class_of(
          arrive1_mode_r[path], arrive_prio_rd[path], i_green[arrive1_node_r[path][INDEX_W-1:0]]
        )
      });
    end

    stm_ram_queued #(
        .LEVEL_W(LEVEL_W),
        .DEPTH(NODES),
        .WIDTH(COUNT_W),
        .QUEUE_DEPTH(ARRIVE_QUEUE_DEPTH),
        .HOLD_LEVEL(4)
    ) u_arrive (
        .i_clk(i_clk),
        .i_rst_n(clear_n),
        .o_init_done(arrive_init_done[path]),
        .i_rd_en(i_arrive_valid[path]),
        .i_rd_addr(i_arrive_node[path][INDEX_W-1:0]),
        .o_rd_data(arrive_rd[path]),
        .i_wr_en(arrive1_valid_r[path]),
        .i_wr_addr(arrive1_node_r[path][INDEX_W-1:0]),
        .i_wr_data(arrive_new[path]),
        .o_wr_ready(arrive_ready[path]),
        .o_level(arrive_level[path]),
        .o_hold(arrive_hold[path])
    );

    stm_ram_queued #(
        .LEVEL_W(LEVEL_W),
        .DEPTH(NODES),
        .WIDTH(COUNT_W),
        .QUEUE_DEPTH(ARRIVE_QUEUE_DEPTH),
        .HOLD_LEVEL(4)
    ) u_count (
        .i_clk(i_clk),
        .i_rst_n(clear_n),
        .o_init_done(count_init_done[path]),
        .i_rd_en(head_read),
        .i_rd_addr(head_read_node[INDEX_W-1:0]),
        .o_rd_data(pick_count_rd[path]),
        .i_wr_en(arrive1_valid_r[path]),
        .i_wr_addr(arrive1_node_r[path][INDEX_W-1:0]),
        .i_wr_data(arrive_new[path]),
        .o_wr_ready(count_ready[path]),
        .o_level(count_level[path]),
        .o_hold(count_hold[path])
    );

    stm_ram_queued #(
        .LEVEL_W    (LEVEL_W),
        .DEPTH      (NODES),
        .WIDTH      (PRIO_W),
        .QUEUE_DEPTH(WRITE_QUEUE_DEPTH),
        .HOLD_LEVEL (4)
    ) u_prio (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .o_init_done(prio_init_done[path]),
        .i_rd_en(i_arrive_valid[path]),
        .i_rd_addr(i_arrive_node[path][INDEX_W-1:0]),
        .o_rd_data(arrive_prio_rd[path]),
        .i_wr_en(i_cfg_write),
        .i_wr_addr(i_cfg_write_node),
        .i_wr_data(i_cfg_write_prio),
        .o_wr_ready(prio_ready[path]),
        .o_level(prio_level[path]),
        .o_hold(prio_hold[path])
    );

    stm_fifo #(
        .WIDTH(ACTIVATION_W),
        .DEPTH(ACTIVATION_DEPTH)
    ) u_activations (
        .i_clk  (i_clk),
        .i_rst_n(clear_n),
        .i_push (activate[path]),
        .i_data (activation[path]),
        .i_pop  (act_fifo_pop[path]),
        .o_data (act_fifo_head[path]),
        .o_empty(act_fifo_empty[path]),
        .o_full (act_fifo_full[path]),
        .o_count(act_fifo_count[path])
    );
  end

  // Fill of an activation FIFO at which its source is held
  function automatic int act_hold_level(input int path);
    return ACTIVATION_DEPTH - ((path == RETURN_PATH) ? RETURN_SKID : ARRIVE_SKID);
  endfunction

  // Arrivals of earlier paths in this cycle that name a node
  function automatic logic [ARRIVALS-1:0] arrive_match(input logic [NODE_W-1:0] node);
    logic [ARRIVALS-1:0] match;
    for (int path = 0; path < ARRIVALS; path++) begin
      match[path] = (arrive1_node_r[path] == node);
    end
    return match;
  endfunction

  // Activate a node that is in no list yet, once when two paths name it in one cycle. A node
  // that its shaper holds back is not activated, and the hold unit learns of its backlog.
  always_comb begin
    for (int path = 0; path < ARRIVALS; path++) begin
      activate[path] = arrive1_valid_r[path] &&
          (!arrive1_listed_r[path] ||
           (LATE_PATHS[path] && pick_drop && decide_node_r == arrive1_node_r[path])) &&
          (arrive1_delta_r[path] != '0) && !arrive1_delta_r[path][COUNT_W-1];
      arrive_held[path] = GATE && activate[path] &&
          (i_held[arrive1_node_r[path][INDEX_W-1:0]] ||
           ((o_hold_valid || (pick_stale && i_head_block && i_block_holds)) &&
            decide_node_r == arrive1_node_r[path]));
      if (arrive_held[path]) activate[path] = 1'b0;
      for (int earlier = 0; earlier < path; earlier++) begin
        if (activate[earlier] && arrive1_node_r[earlier] == arrive1_node_r[path]) begin
          activate[path] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Activations

  // Serve the walk's pushes first, then relists, releases, the activation FIFOs in turn, and
  // moves last. Moves are the only source that can pause, through the pick hold, so the
  // others never wait behind them. A release passes its FIFO when the FIFO is empty, so that
  // its priority read adds no cycle to a node that is released in every few cycles.
  always_comb begin
    act_fifo_pop = '0;
    walk_push_taken = 1'b0;
    act_head = act_fifo_head[0];
    relist_taken = 1'b0;
    release_taken = 1'b0;
    release_direct = 1'b0;
    move_taken = 1'b0;
    act_pop = (walk_push_valid || !relist_empty || !release_empty || release1_valid_r ||
               !(&act_fifo_empty) || !move_empty) && (!act_stage_valid_r || act_take);
    if (walk_push_valid) begin
      walk_push_taken = act_pop;
      act_head.node   = walk_push_node;
      act_head.list   = walk_push_list;
    end else if (!relist_empty) begin
      relist_taken = act_pop;
      act_head = relist_head;
    end else if (!release_empty) begin
      release_taken = act_pop;
      act_head = release_head;
    end else if (release1_valid_r) begin
      release_direct = act_pop;
      act_head = release_in;
    end else if (!(&act_fifo_empty)) begin
      act_fifo_pop[act_pick] = act_pop;
      act_head = act_fifo_head[act_pick];
    end else begin
      move_taken = act_pop;
      act_head   = move_head;
    end
  end

  // Hold the source of each activation FIFO while the FIFO keeps room only for the activations
  // that can still come. Returns follow picks, so their FIFO pauses picks instead of arrivals.
  always_comb begin
    act_arrive_hold = 1'b0;
    act_pick_hold   = 1'b0;
    for (int path = 0; path < ARRIVALS; path++) begin
      act_fifo_high[path] = int'(act_fifo_count[path]) >= act_hold_level(path);
      if (path == RETURN_PATH) act_pick_hold = act_pick_hold || act_fifo_high[path];
      else act_arrive_hold = act_arrive_hold || act_fifo_high[path];
    end
  end

  // Alternate the search order of the FIFOs
  always_comb begin
    act_pick = '0;
    for (int index = ARRIVALS - 1; index >= 0; index--) begin
      if (!act_fifo_empty[act_turn_r?ARRIVALS-1-index : index]) begin
        act_pick = ACT_PICK_W'(act_turn_r ? ARRIVALS - 1 - index : index);
      end
    end
  end

  // Stage the next activation in a register, so that its list read starts from a register
  assign act_take = act_stage_valid_r && init_done_r && !list_hold;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      act_turn_r        <= 1'b0;
      act_stage_valid_r <= 1'b0;
      act1_valid_r      <= 1'b0;
    end else begin
      if (act_pop) act_turn_r <= !act_turn_r;
      if (act_pop) begin
        act_stage_valid_r <= 1'b1;
      end else if (act_take) begin
        act_stage_valid_r <= 1'b0;
      end
      act1_valid_r <= act_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (act_pop) act_stage_r <= act_head;
    if (act_take) act1_r <= act_stage_r;
  end

  // ---------------------------------------------------------------------------
  // Refunds

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      refund1_valid_r   <= 1'b0;
      refund_wr_last_r  <= 1'b0;
      refund_wr2_last_r <= 1'b0;
    end else begin
      refund1_valid_r   <= i_refund_valid;
      refund_wr_last_r  <= refund1_valid_r;
      refund_wr2_last_r <= refund_wr_last_r;
    end
  end

  // Return the unknown-length charge less the real length
  always_ff @(posedge i_clk) begin
    refund1_node_r <= i_refund_node;
    refund1_value_r <= i_refund_empty ? DEFICIT_W'(UNKNOWN_LEN) :
        DEFICIT_W'(UNKNOWN_LEN) - DEFICIT_W'(i_refund_len);
    refund_wr_node_r <= refund1_node_r;
    refund_wr_value_r <= refund_new;
    refund_wr2_node_r <= refund_wr_node_r;
    refund_wr2_value_r <= refund_wr_value_r;
  end

  always_comb begin
    refund_new = refund_rd;
    if (refund_wr2_last_r && refund_wr2_node_r == refund1_node_r) begin
      refund_new = refund_wr2_value_r;
    end
    if (refund_wr_last_r && refund_wr_node_r == refund1_node_r) begin
      refund_new = refund_wr_value_r;
    end
    refund_new = refund_new + refund1_value_r;
  end

  stm_ram_queued #(
      .LEVEL_W(LEVEL_W),
      .DEPTH(NODES),
      .WIDTH(DEFICIT_W),
      .QUEUE_DEPTH(RESULT_QUEUE_DEPTH),
      .HOLD_LEVEL(4)
  ) u_refund_result (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .o_init_done(ram_init_done[RAM_REFUND_RESULT]),
      .i_rd_en(i_refund_valid),
      .i_rd_addr(i_refund_node[INDEX_W-1:0]),
      .o_rd_data(refund_rd),
      .i_wr_en(refund_wr_last_r),
      .i_wr_addr(refund_wr_node_r[INDEX_W-1:0]),
      .i_wr_data(refund_wr_value_r),
      .o_wr_ready(ram_ready[RAM_REFUND_RESULT]),
      .o_level(ram_level[RAM_REFUND_RESULT]),
      .o_hold(ram_hold[RAM_REFUND_RESULT])
  );

  stm_ram_queued #(
      .LEVEL_W(LEVEL_W),
      .DEPTH(NODES),
      .WIDTH(DEFICIT_W),
      .QUEUE_DEPTH(RESULT_QUEUE_DEPTH),
      .HOLD_LEVEL(4)
  ) u_refund_pick (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .o_init_done(ram_init_done[RAM_REFUND_PICK]),
      .i_rd_en(head_read),
      .i_rd_addr(head_read_node[INDEX_W-1:0]),
      .o_rd_data(pick_refund_rd),
      .i_wr_en(refund_wr_last_r),
      .i_wr_addr(refund_wr_node_r[INDEX_W-1:0]),
      .i_wr_data(refund_wr_value_r),
      .o_wr_ready(ram_ready[RAM_REFUND_PICK]),
      .o_level(ram_level[RAM_REFUND_PICK]),
      .o_hold(ram_hold[RAM_REFUND_PICK])
  );

  // ---------------------------------------------------------------------------
  // Head stage

  // A walk takes the look slot, and looks of the walked parent wait for it
  always_comb begin
    look_blocked = walk_busy && (PARENT_W'(i_look_list >> CLASS_W) == walk_parent);
    look_live    = i_look_valid && !walk_look && !i_probe_valid && !look_blocked;
    look_en      = look_live || walk_look;
    look_list    = walk_look ? walk_look_list : i_look_list;
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      head_live_r    <= 1'b0;
      head_walk_r    <= 1'b0;
      head_probe_r   <= 1'b0;
      head_dropped_r <= 1'b0;
      head_cfg_r     <= 1'b0;
      head_second_r  <= 1'b0;
    end else begin
      head_live_r    <= look_live;
      head_walk_r    <= walk_look;
      head_probe_r   <= i_probe_valid;
      head_dropped_r <= i_look_valid && !look_live;
      head_cfg_r     <= i_cfg_look;
      head_second_r  <= look_live && (i_look_second_list != i_look_list);
    end
  end

  always_ff @(posedge i_clk) begin
    head_list_r        <= look_list;
    head_second_list_r <= i_look_second_list;
    probe_node_r       <= i_probe_node;
  end

  assign head_any  = head_live_r || head_walk_r;
  assign head_read = head_any || head_probe_r;
  assign head_live = head_live_r && !i_look_cancel;

  // Follow a shifted child into its new list while the class choice still names the list it
  // left. That list is empty then, so the look would find nothing.
  always_comb begin
    head_redirect = head_live_r && (shift_looks_r != '0) && shift_open_r &&
        (head_list_r == shift_from_r) && !(act1_valid_r && act1_r.list == shift_from_r);
    candidate_list[OWN] = head_redirect ? shift_to_r : head_list_r;
    candidate_base[OWN] = head_redirect ? shift_state_r : look_state;
    candidate_list[SECOND] = head_second_list_r;
    candidate_base[SECOND] = second_state;
  end

  // Take the pick decided in this cycle, which closes the loop in one cycle. A shifted child
  // leaves with the state of the list it goes to.
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      candidate_state[index] = candidate_base[index];
      if (new_act_valid && new_act_list == candidate_list[index]) begin
        candidate_state[index] = new_act_state;
      end
      if (new_pick_valid && decide_list_r == candidate_list[index]) begin
        candidate_state[index] = new_pick_state;
      end
    end
  end

  // Read the node RAMs without waiting for the decision. Behind a pick of the same list the
  // head is either that pick's node again, whose state the decide stage forwards, or the next
  // lane's head, which is read here. Otherwise an activation changes the head only of an empty
  // list.
  always_comb begin
    decide_next = decide_state_r.head[decide_state_r.pop_lane+1'b1];
    for (int index = 0; index < 2; index++) begin
      candidate_same[index] = decide_any && (decide_list_r == candidate_list[index]);
      candidate_filled[index] = act1_valid_r && (new_act_list == candidate_list[index]);
      candidate_node[index] = list_head(candidate_base[index].head, candidate_base[index].pop_lane);
      if (candidate_filled[index] && candidate_base[index].count == '0) begin
        candidate_node[index] = act1_r.node;
      end
      if (candidate_same[index]) candidate_node[index] = decide_next;
    end
  end

  // Read the head of the parent's second list instead when the look's own list is empty or
  // its last node is being picked, because the class was chosen before the picks of the last
  // three cycles had reached the list flags. The decision of this cycle tells whether that
  // node stays, so it chooses the list only after the reads.
  always_comb begin
    head_second = head_second_r && (candidate_same[OWN] ?
        (decide_state_r.count == LIST_COUNT_W'(1)) :
        (candidate_base[OWN].count == '0 && !candidate_filled[OWN]));
    head_second_taken = head_second && !(candidate_same[OWN] && !(pick_leave || pick_move));
    head_list = candidate_list[head_second_taken];
    head_state = candidate_state[head_second_taken];
    head_node = list_head(head_state.head, head_state.pop_lane);
    head_same = head_any && candidate_same[head_second_taken];
    head_read_node = head_probe_r ? probe_node_r : candidate_node[head_second];
    head_follow = head_same &&
        (!(pick_leave || pick_rotate) || decide_state_r.count == LIST_COUNT_W'(1));

    // An activation merged into a list that its last node just left becomes the head, which
    // was not read, so this look makes no pick
    head_pickable = head_any && (head_state.count != '0) &&
        !(head_same && (pick_leave || pick_move) && decide_state_r.count == LIST_COUNT_W'(1));
  end

  assign o_miss = (head_live && !head_pickable) || (head_dropped_r && !i_look_cancel);

  stm_sched_list #(
      .LISTS (LISTS),
      .NODES (NODES),
      .TWIN  (LIST_TWIN),
      .LIST_W(LIST_W)
  ) u_lists (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .o_init_done(list_init_done),
      .o_hold(list_hold),
      .i_look_en(look_en),
      .i_look_list(look_list),
      .o_look_state(look_state),
      .i_second_en(look_live),
      .i_second_list(i_look_second_list),
      .o_second_state(second_state),
      .i_pick_look(decide_any),
      .i_pick_valid(decide_any && (pick_leave || pick_rotate)),
      .i_pick_list(decide_list_r),
      .i_pick_state(decide_state_r),
      .i_pick_pop(1'b1),
      .i_pick_push(pick_push),
      .i_pick_node(decide_node_r),
      .i_pick_shift(pick_shift),
      .i_pick_shift_list(rotate_list),
      .i_act_look(act_take),
      .i_act_look_list(act_stage_r.list),
      .i_act_valid(act1_valid_r),
      .i_act_list(act1_r.list),
      .i_act_node(act1_r.node),
      .o_new_pick_valid(new_pick_valid),
      .o_new_pick_list(new_pick_list),
      .o_new_pick_state(new_pick_state),
      .o_new_act_valid(new_act_valid),
      .o_new_act_list(new_act_list),
      .o_new_act_state(new_act_state)
  );

  // A pick writes its state in every cycle, so keep room for a run of refusals past the hold
  stm_ram_queued #(
      .LEVEL_W(LEVEL_W),
      .DEPTH(NODES),
      .WIDTH(QSTATE_W),
      .QUEUE_DEPTH(WRITE_QUEUE_DEPTH),
      .HOLD_LEVEL(4),
      .SWEEP_VALUE(QSTATE_W'(QUANTUM_MIN))
  ) u_qstate (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .o_init_done(ram_init_done[RAM_QSTATE]),
      .i_rd_en(head_read),
      .i_rd_addr(head_read_node[INDEX_W-1:0]),
      .o_rd_data(pick_qstate_rd),
      .i_wr_en(qstate_wr_last_r),
      .i_wr_addr(qstate_wr_node_r[INDEX_W-1:0]),
      .i_wr_data(qstate_wr_value_r),
      .o_wr_ready(ram_ready[RAM_QSTATE]),
      .o_level(ram_level[RAM_QSTATE]),
      .o_hold(ram_hold[RAM_QSTATE])
  );

  // The config slot reads the settings in the pick's place
  stm_ram_queued #(
      .LEVEL_W(LEVEL_W),
      .DEPTH(NODES),
      .WIDTH(QCFG_W),
      .SWEEP_VALUE(QCFG_W'(QUANTUM_MIN))
  ) u_qcfg (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(ram_init_done[RAM_QCFG]),
      .i_rd_en(head_read || head_cfg_r),
      .i_rd_addr(head_cfg_r ? i_cfg_node : head_read_node[INDEX_W-1:0]),
      .o_rd_data(pick_qcfg_rd),
      .i_wr_en(i_cfg_write),
      .i_wr_addr(i_cfg_write_node),
      .i_wr_data({i_cfg_write_prio, i_cfg_write_quantum}),
      .o_wr_ready(ram_ready[RAM_QCFG]),
      .o_level(ram_level[RAM_QCFG]),
      .o_hold(ram_hold[RAM_QCFG])
  );

  assign o_cfg_prio    = pick_qcfg_rd.prio;
  assign o_cfg_quantum = pick_qcfg_rd.quantum;

  // ---------------------------------------------------------------------------
  // Decide stage

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      decide_live_r  <= 1'b0;
      decide_walk_r  <= 1'b0;
      decide_probe_r <= 1'b0;
    end else begin
      decide_live_r  <= head_pickable && head_live;
      decide_walk_r  <= head_pickable && head_walk_r;
      decide_probe_r <= head_probe_r;
    end
  end

  assign decide_any    = decide_live_r || decide_walk_r;
  assign o_decide_live = decide_live_r;

  // Keep the values of this pick for a pick of the same node in the next cycle
  always_ff @(posedge i_clk) begin
    decide_follow_r <= head_follow;
    follow_count_r  <= pick_count;
    follow_refund_r <= pick_refund;
    follow_qcfg_r   <= pick_qcfg;
    follow_grant_r  <= pick_grant;
  end

  always_ff @(posedge i_clk) begin
    decide_list_r  <= (pick_shift && head_same) ? rotate_list : head_list;
    decide_state_r <= head_state;
    decide_node_r  <= head_probe_r ? probe_node_r : head_node;
  end

  // Note whether the parent's green and red lists may hold children. The flags take the list
  // updates still on their way to them, and a push or pick of this cycle counts as busy.
  always_comb begin
    for (int class_id = 0; class_id < 2; class_id++) begin
      logic [LIST_W-1:0] list;
      list = LIST_W'({PARENT_W'(head_list_r >> CLASS_W), CLASS_W'(class_id)});
      head_shaped_busy[class_id] = list_busy_r[list];
      if (busy_pick_r && busy_pick_list_r == list) head_shaped_busy[class_id] = busy_pick_set_r;
      if (busy_act_r && busy_act_list_r == list) head_shaped_busy[class_id] = busy_act_set_r;
      if ((act1_valid_r && act1_r.list == list) || (decide_any && decide_list_r == list)) begin
        head_shaped_busy[class_id] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    decide_shaped_busy_r <= head_shaped_busy;
  end

  // Add the arrivals that the RAM reads missed. Each is added as its delta rather than taken
  // as its new count, so that the backlog is one sum and not a chain of adds.
  always_comb begin
    pick_arrived  = '0;
    pick_returned = '0;
    for (int path = 0; path < ARRIVALS; path++) begin
      pick_base[path]   = decide_follow_r ? follow_count_r[path] : pick_count_rd[path];
      pick_missed[path] = '0;
      // A late path's arrival of the cycle before is in neither the RAM word nor the
      // forwarded count
      if ((!decide_follow_r || LATE_PATHS[path]) && arrive_wr_last_r[path] &&
          arrive_wr_node_r[path] == decide_node_r) begin
        pick_missed[path] = arrive_wr_delta_r[path];
      end
      if (!LATE_PATHS[path] && arrive1_valid_r[path] && arrive1_node_r[path] == decide_node_r) begin
        pick_missed[path] = pick_missed[path] + arrive1_delta_r[path];
      end
      pick_count[path] = pick_base[path] + pick_missed[path];
      if (path == RETURN_PATH) pick_returned = pick_count[path];
      pick_arrived = pick_arrived + pick_base[path] + pick_missed[path];
    end

    pick_qstate = pick_qstate_rd;
    if (qstate_wr2_last_r && qstate_wr2_node_r == decide_node_r) begin
      pick_qstate = qstate_wr2_value_r;
    end
    if (qstate_wr_last_r && qstate_wr_node_r == decide_node_r) begin
      pick_qstate = qstate_wr_value_r;
    end

    pick_qcfg   = decide_follow_r ? follow_qcfg_r : pick_qcfg_rd;

    pick_refund = decide_follow_r ? follow_refund_r : pick_refund_rd;
    if (!decide_follow_r && refund_wr2_last_r && refund_wr2_node_r == decide_node_r) begin
      pick_refund = refund_wr2_value_r;
    end
    if (refund_wr_last_r && refund_wr_node_r == decide_node_r) begin
      pick_refund = refund_wr_value_r;
    end
  end

  // Stay at the head, rotate with a new quantum, or leave when emptied or out of grant. A
  // head without backlog or grant leaves without a pick, and a walked node leaves for its new
  // list.
  always_comb begin
    pick_backlog = pick_arrived - pick_qstate.picks;
    pick_allow = pick_grant + pick_returned - pick_qstate.picks;
    pick_nogrant = GATE && decide_live_r && ($signed(pick_allow) < 1);
    pick_stale = decide_live_r && ((pick_backlog == '0) || i_head_block || pick_nogrant);
    pick_take = decide_live_r && !pick_stale;
    pick_spent = GATE && pick_take && (pick_allow == COUNT_W'(1));
    pick_estimate = pick_qstate.credit + pick_refund;
    pick_remaining = pick_estimate - DEFICIT_W'(UNKNOWN_LEN);
    pick_remove = pick_take && (pick_backlog == COUNT_W'(1));
    pick_turn = pick_take && !pick_remove && ($signed(pick_remaining) <= 0);
    pick_rotate = pick_turn && !pick_spent;
    pick_drop = pick_remove || pick_stale || pick_spent;
    pick_leave = pick_drop || decide_walk_r;

    // A rotated child of a shaped parent goes to the list of its color of now. A lone child
    // shifts there in the pick's list operation. Otherwise the push into another list takes
    // the activation port, so the pick only pops.
    pick_shift = pick_rotate && rotate_away && shift_ready;
    pick_move = pick_rotate && rotate_away && !shift_ready;
    pick_push = pick_rotate && !pick_move;

    pick_qstate_new.picks = pick_qstate.picks + 1'b1;
    pick_qstate_new.credit = pick_qstate.credit - DEFICIT_W'(UNKNOWN_LEN);
    if (pick_turn || pick_remove) begin
      pick_qstate_new.credit = pick_qstate_new.credit + DEFICIT_W'(pick_qcfg.quantum);
    end
    // Forget unused deficit of an emptied node, keep an overshoot
    if (pick_remove && $signed(pick_remaining) > 0) begin
      pick_qstate_new.credit = DEFICIT_W'(pick_qcfg.quantum) - pick_refund;
    end
  end

  assign o_take = pick_take;

  // Class of a rotation, decided off the loop from registers only
  // A child alone in its list shifts when its new list is empty and the activation writer is
  // free. A look in the head stage of its new list would miss the shift, so it waits for the
  // move FIFO, as does a child that shifted in the cycle before.
  always_comb begin
    rotate_class = i_green[decide_node_r[INDEX_W-1:0]] ? CLASS_W'(0) : CLASS_W'(1);
    rotate_list = LIST_W'({PARENT_W'(decide_list_r >> CLASS_W), rotate_class});
    rotate_away = i_shaped[PARENT_W'(decide_list_r >> CLASS_W)] &&
        (decide_list_r[CLASS_W-1:0] != rotate_class);
    shift_ready = (decide_state_r.count == LIST_COUNT_W'(1)) &&
        !decide_shaped_busy_r[rotate_class[0]] && !act1_valid_r && !shift_last_r &&
        !(head_any && candidate_list[OWN] == rotate_list) &&
        !(head_second && !candidate_same[OWN] && candidate_list[SECOND] == rotate_list);
  end

  // Report a node that leaves for want of grant, with whether backlog stays behind
  assign o_hold_valid    = pick_spent || (pick_nogrant && !i_head_block);
  assign o_hold_node     = decide_node_r;
  assign o_hold_want     = pick_take ? (pick_backlog != COUNT_W'(1)) : (pick_backlog != '0);
  assign o_hold_list     = decide_list_r;

  assign o_probe_done    = decide_probe_r;
  assign o_probe_node    = decide_node_r;
  assign o_probe_backlog = pick_backlog;
  assign o_probe_prio    = pick_qcfg.prio;
  assign o_take_node     = decide_node_r;
  assign o_take_remove   = pick_remove;
  assign o_take_keep     = pick_take && !pick_drop && !pick_move;
  assign o_take_backlog  = pick_backlog;
  assign o_take_count    = decide_state_r.count;
  assign o_take_list     = decide_list_r;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      qstate_wr_last_r  <= 1'b0;
      qstate_wr2_last_r <= 1'b0;
    end else begin
      qstate_wr_last_r  <= pick_take;
      qstate_wr2_last_r <= qstate_wr_last_r;
    end
  end

  // Write the pick state one cycle late, to keep the decision away from the RAM. The decide
  // stage forwards the last two writes, because a read misses the write of its own cycle.
  always_ff @(posedge i_clk) begin
    qstate_wr_node_r   <= decide_node_r;
    qstate_wr_value_r  <= pick_qstate_new;
    qstate_wr2_node_r  <= qstate_wr_node_r;
    qstate_wr2_value_r <= qstate_wr_value_r;
  end

  // ---------------------------------------------------------------------------
  // Pushes of probed nodes

  assign relist_in.node = i_relist_node;
  assign relist_in.list = i_relist_list;

  stm_fifo #(
      .WIDTH(ACTIVATION_W),
      .DEPTH(4)
  ) u_relists (
      .i_clk  (i_clk),
      .i_rst_n(clear_n),
      .i_push (i_relist_valid),
      .i_data (relist_in),
      .i_pop  (relist_taken),
      .o_data (relist_head),
      .o_empty(relist_empty),
      .o_full (relist_full),
      .o_count(relist_count)
  );

  // ---------------------------------------------------------------------------
  // Shaper grants

  // Read the released node's priority, so that it joins the class of its settings of now
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      release1_valid_r <= 1'b0;
      prio_wr_last_r   <= 1'b0;
    end else begin
      release1_valid_r <= i_release_valid;
      prio_wr_last_r   <= i_cfg_write;
    end
  end

  always_ff @(posedge i_clk) begin
    release1_node_r <= i_release_node;
    prio_wr_node_r  <= i_cfg_write_node;
    prio_wr_value_r <= i_cfg_write_prio;
  end

  stm_ram_queued #(
      .LEVEL_W    (LEVEL_W),
      .DEPTH      (NODES),
      .WIDTH      (PRIO_W),
      .QUEUE_DEPTH(WRITE_QUEUE_DEPTH),
      .HOLD_LEVEL (4)
  ) u_release_prio (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(release_prio_init_done),
      .i_rd_en(i_release_valid),
      .i_rd_addr(i_release_node[INDEX_W-1:0]),
      .o_rd_data(release_prio_rd),
      .i_wr_en(i_cfg_write),
      .i_wr_addr(i_cfg_write_node),
      .i_wr_data(i_cfg_write_prio),
      .o_wr_ready(release_prio_ready),
      .o_level(release_prio_level),
      .o_hold(release_prio_hold)
  );

  // Take a priority write of the read's own cycle, which the RAM read misses. A later write
  // finds the node listed and walks it.
  always_comb begin
    release_prio = release_prio_rd;
    if (prio_wr_last_r && prio_wr_node_r == release1_node_r[INDEX_W-1:0]) begin
      release_prio = prio_wr_value_r;
    end
  end

  assign release_in.node = release1_node_r;
  assign release_in.list = LIST_W'({
    i_release1_parent,
    class_of(i_release1_mode, release_prio, i_green[release1_node_r[INDEX_W-1:0]])
  });

  stm_fifo #(
      .WIDTH(ACTIVATION_W),
      .DEPTH(RELEASE_DEPTH)
  ) u_releases (
      .i_clk  (i_clk),
      .i_rst_n(clear_n),
      .i_push (release1_valid_r && !release_direct),
      .i_data (release_in),
      .i_pop  (release_taken),
      .o_data (release_head),
      .o_empty(release_empty),
      .o_full (release_full),
      .o_count(release_count)
  );

  // ---------------------------------------------------------------------------
  // Rotations into the other class list

  // Keep the moved node listed and push it like an activation. Its parent counts it as a push
  // on its way until its new list is busy.
  assign move_in.node = decide_node_r;
  assign move_in.list = rotate_list;

  stm_fifo #(
      .WIDTH(ACTIVATION_W),
      .DEPTH(MOVE_DEPTH)
  ) u_moves (
      .i_clk  (i_clk),
      .i_rst_n(clear_n),
      .i_push (pick_move),
      .i_data (move_in),
      .i_pop  (move_taken),
      .o_data (move_head),
      .o_empty(move_empty),
      .o_full (move_full),
      .o_count(move_count)
  );

  assign move_hold = (int'(move_count) >= MOVE_HOLD_LEVEL);

  // ---------------------------------------------------------------------------
  // Shifts of lone children

  // Keep the state of the shifted child's new list for the looks that still name the list it
  // left, and stop following once that list takes a push or a walk starts
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      shift_last_r  <= 1'b0;
      shift_looks_r <= '0;
      shift_open_r  <= 1'b0;
    end else begin
      shift_last_r <= pick_shift;
      if (pick_shift) begin
        shift_looks_r <= 2'(SHIFT_LOOKS);
        shift_open_r  <= 1'b1;
      end else if (walk_busy) begin
        shift_looks_r <= '0;
      end else begin
        if (shift_looks_r != '0) shift_looks_r <= shift_looks_r - 1'b1;
        if (new_act_valid && new_act_list == shift_from_r) shift_open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_shift) begin
      shift_from_r  <= decide_list_r;
      shift_to_r    <= rotate_list;
      shift_state_r <= new_pick_state;
    end else if (new_pick_valid && decide_list_r == shift_to_r) begin
      shift_state_r <= new_pick_state;
    end else if (new_act_valid && new_act_list == shift_to_r) begin
      shift_state_r <= new_act_state;
    end
  end

  if (GATE) begin : g_grant
    logic               grant_wr_last_r;
    logic [INDEX_W-1:0] grant_wr_node_r;
    logic [COUNT_W-1:0] grant_wr_value_r;
    logic               restarted_r;
    logic [COUNT_W-1:0] grant_key;
    logic [COUNT_W-1:0] grant_word;

    // Store grants XORed with a key that a restart changes, so that the sweep that writes
    // BUDGET_MAX reads back as GRANT_RESTART after a restart. Every bucket that is on is full
    // then, and a node may not pass more than that before its first landing. After i_rst_n
    // every bucket is off and BUDGET_MAX stands.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        restarted_r <= 1'b0;
      end else if (i_restart) begin
        restarted_r <= 1'b1;
      end
    end

    assign grant_key = restarted_r ? COUNT_W'(BUDGET_MAX ^ GRANT_RESTART) : '0;
    assign grant_rd  = grant_word ^ grant_key;

    // Take the grant writes that the RAM read missed: the one of the read's cycle and the one
    // of the decision's own cycle
    always_ff @(posedge i_clk) begin
      if (!clear_n) begin
        grant_wr_last_r <= 1'b0;
      end else begin
        grant_wr_last_r <= i_grant_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      grant_wr_node_r  <= i_grant_node;
      grant_wr_value_r <= i_grant_value;
    end

    always_comb begin
      pick_grant = decide_follow_r ? follow_grant_r : grant_rd;
      if (!decide_follow_r && grant_wr_last_r &&
          grant_wr_node_r == decide_node_r[INDEX_W-1:0]) begin
        pick_grant = grant_wr_value_r;
      end
      if (i_grant_valid && i_grant_node == decide_node_r[INDEX_W-1:0]) begin
        pick_grant = i_grant_value;
      end
    end

    // Grants are written only by the hold unit, at most one per cycle
    /* verilator lint_off UNUSEDSIGNAL */
    logic       grant_ready;
    logic [4:0] grant_level;
    logic       grant_hold;
    /* verilator lint_on UNUSEDSIGNAL */

    stm_ram_queued #(
        .LEVEL_W(LEVEL_W),
        .DEPTH(NODES),
        .WIDTH(COUNT_W),
        .QUEUE_DEPTH(WRITE_QUEUE_DEPTH),
        .HOLD_LEVEL(4),
        .SWEEP_VALUE(COUNT_W'(BUDGET_MAX))
    ) u_grant (
        .i_clk(i_clk),
        .i_rst_n(clear_n),
        .o_init_done(grant_init_done),
        .i_rd_en(head_read),
        .i_rd_addr(head_read_node[INDEX_W-1:0]),
        .o_rd_data(grant_word),
        .i_wr_en(i_grant_valid),
        .i_wr_addr(i_grant_node),
        .i_wr_data(i_grant_value ^ grant_key),
        .o_wr_ready(grant_ready),
        .o_level(grant_level),
        .o_hold(grant_hold)
    );

    grant_writes_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant_ready && int'(grant_level) < WRITE_QUEUE_DEPTH);
  end else begin : g_no_grant
    assign pick_grant      = COUNT_W'(BUDGET_MAX);
    assign grant_init_done = 1'b1;
    assign grant_rd        = '0;

    // Grants and held flags are not used at a level that holds nothing back
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_grant;
    assign unused_grant = i_grant_valid ^ (^i_grant_node) ^ (^i_grant_value) ^ (^i_held) ^
        (^follow_grant_r) ^ (^grant_rd);
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ---------------------------------------------------------------------------
  // Pushes on their way

  // Count every push from its FIFO entry until its list's busy flag is set, so that a parent
  // with a child about to join its lists is never taken for empty
  if (PENDING) begin : g_pending
    localparam int PENDING_W = 8;

    logic [PARENTS-1:0][PENDING_W-1:0] pending_r;
    logic                              act2_valid_r;
    logic [ LIST_W-1:0]                act2_list_r;

    // Follow each push to the cycle in which its list's busy flag is written
    always_ff @(posedge i_clk) begin
      if (!clear_n) begin
        act2_valid_r <= 1'b0;
      end else begin
        act2_valid_r <= act1_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      act2_list_r <= act1_r.list;
    end

    function automatic logic [PARENT_W-1:0] parent_of(input logic [LIST_W-1:0] list);
      return PARENT_W'(list >> CLASS_W);
    endfunction

    always_ff @(posedge i_clk) begin
      if (!clear_n) begin
        pending_r <= '0;
      end else begin
        for (int parent = 0; parent < PARENTS; parent++) begin
          logic [PENDING_W-1:0] count;
          count = pending_r[parent];
          for (int path = 0; path < ARRIVALS; path++) begin
            if (activate[path] && arrive1_parent_r[path] == PARENT_W'(parent)) begin
              count = count + 1'b1;
            end
          end
          if (i_release_valid && i_release_parent == PARENT_W'(parent)) begin
            count = count + 1'b1;
          end
          if (i_relist_valid && parent_of(i_relist_list) == PARENT_W'(parent)) begin
            count = count + 1'b1;
          end
          if (decide_walk_r && i_walk_pop_parent == PARENT_W'(parent)) count = count + 1'b1;
          if (pick_move && parent_of(decide_list_r) == PARENT_W'(parent)) count = count + 1'b1;
          if (act2_valid_r && parent_of(act2_list_r) == PARENT_W'(parent)) begin
            count = count - 1'b1;
          end
          pending_r[parent] <= count;
        end
      end
    end

    always_comb begin
      for (int parent = 0; parent < PARENTS; parent++) begin
        o_parent_pending[parent] = (pending_r[parent] != '0);
      end
    end

    pending_never_below_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) act2_valid_r |-> pending_r[parent_of(
        act2_list_r
    )] != '0);
  end else begin : g_no_pending
    // Only the pushes on their way use the parent that a release names
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_parent;
    assign unused_parent = ^i_release_parent;
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_parent_pending = '0;
  end

  // ---------------------------------------------------------------------------
  // Walk


  // Start the walk once earlier activations and moves are in their lists, because their
  // classes were chosen under the old settings. A pick of the walked parent still in the
  // head or decide stage can make a move, so wait for it too.
  always_comb begin
    walk_quiet = (&act_fifo_empty) && relist_empty && release_empty && !release1_valid_r &&
        move_empty && (arrive1_valid_r == '0) && !act_stage_valid_r && !act1_valid_r &&
        !(head_live_r && PARENT_W'(head_list_r >> CLASS_W) == walk_parent) &&
        !(decide_live_r && PARENT_W'(decide_list_r >> CLASS_W) == walk_parent);
  end

  stm_sched_walk #(
      .LIST_W  (LIST_W),
      .PARENT_W(PARENT_W)
  ) u_walk (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .i_start(i_walk_start),
      .i_parent(i_walk_parent),
      .o_busy(walk_busy),
      .o_parent(walk_parent),
      .i_quiet(walk_quiet),
      .i_slot_taken(i_cfg_look),
      .i_slot_wanted(i_look_valid && !look_blocked),
      .o_look(walk_look),
      .o_look_list(walk_look_list),
      .i_count_valid(head_walk_r),
      .i_count(look_state.count),
      .i_drop(head_walk_r && !head_pickable),
      .i_pop_valid(decide_walk_r),
      .i_pop_node(decide_node_r),
      .i_pop_prio(pick_qcfg.prio),
      .i_pop_parent(i_walk_pop_parent),
      .i_pop_mode(i_walk_pop_mode),
      .i_pop_green(i_green[decide_node_r[INDEX_W-1:0]]),
      .o_push_valid(walk_push_valid),
      .o_push_node(walk_push_node),
      .o_push_list(walk_push_list),
      .i_push_taken(walk_push_taken)
  );

  assign o_walk_busy        = walk_busy;
  assign o_walk_pop         = decide_walk_r;
  assign o_walk_pop_node    = decide_node_r;
  assign o_walk_pop_backlog = pick_backlog;

  // ---------------------------------------------------------------------------
  // Flags


  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      listed_r <= '0;
    end else begin
      if (pick_drop) listed_r[decide_node_r[INDEX_W-1:0]] <= 1'b0;
      for (int path = 0; path < ARRIVALS; path++) begin
        if (activate[path]) listed_r[arrive1_node_r[path][INDEX_W-1:0]] <= 1'b1;
      end
      if (i_relist_valid) listed_r[i_relist_node[INDEX_W-1:0]] <= 1'b1;
      if (i_release_valid) listed_r[i_release_node[INDEX_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      list_busy_r <= '0;
    end else begin
      if (busy_pick_r) list_busy_r[busy_pick_list_r] <= busy_pick_set_r;
      if (busy_act_r) list_busy_r[busy_act_list_r] <= busy_act_set_r;
    end
  end

  assign o_list_busy = list_busy_r;

  // Register the list updates before they reach the flags, to keep the flags out of the
  // decision's loop. A shift empties its old list on the activation writer.
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      busy_pick_r <= 1'b0;
      busy_act_r  <= 1'b0;
    end else begin
      busy_pick_r <= new_pick_valid;
      busy_act_r  <= new_act_valid || pick_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    busy_pick_list_r <= new_pick_list;
    busy_pick_set_r  <= (new_pick_state.count != '0);
    busy_act_list_r  <= pick_shift ? decide_list_r : new_act_list;
    busy_act_set_r   <= !pick_shift;
  end
  assign o_listed    = listed_r;

  assign o_arriving_valid = arrive1_valid_r;
  assign o_arrive_held    = arrive_held;
  assign o_arriving_node  = arrive1_node_r;

  // Report the arrivals that add to a listed node's backlog, with the node's list. Children of
  // a shaped parent are left out, because their color can change after their push.
  always_comb begin
    for (int path = 0; path < ARRIVALS; path++) begin
      o_arriving_counted[path] = arrive1_valid_r[path] &&
          (arrive1_listed_r[path] || activate[path]) && (arrive1_mode_r[path] != 2'(ARB_SHAPED));
      o_arriving_list[path] = activation[path].list;
      o_arriving_delta[path] = arrive1_delta_r[path];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions

  no_empty_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_take |-> pick_backlog != '0);

  read_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_pickable |-> head_node == (head_follow ? decide_node_r : head_read_node));

  activations_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (activate & act_fifo_full) == '0);

`ifndef SYNTHESIS
  // Count the pushes since each FIFO was last below its hold level, that cycle's included
  logic [ARRIVALS-1:0][5:0] act_skid_r;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      act_skid_r <= '0;
    end else begin
      for (int path = 0; path < ARRIVALS; path++) begin
        if (!act_fifo_high[path]) begin
          act_skid_r[path] <= 6'(activate[path]);
        end else if (activate[path] && act_skid_r[path] != '1) begin
          act_skid_r[path] <= act_skid_r[path] + 1'b1;
        end
      end
    end
  end

  for (genvar path = 0; path < ARRIVALS; path++) begin : g_skid
    hold_leaves_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        activate[path] && act_fifo_high[path] |->
        int'(act_skid_r[path]) <= ACTIVATION_DEPTH - act_hold_level(path));
  end
`endif

  arrivals_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arrive_valid[0] |-> int'(i_arrive_node[0]) < NODES);

  refund_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_refund_valid |-> int'(i_refund_node) < NODES);

  looks_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_look_valid || (|i_arrive_valid)) |-> init_done_r);

  relists_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_relist_valid |-> !relist_full);

  releases_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release1_valid_r && !release_direct |-> !release_full);

  moves_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_move |-> !move_full);

  shift_within_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_redirect |-> shift_state_r.count <= LIST_COUNT_W'(LANES));

  move_stays_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      move_taken |-> listed_r[move_head.node[INDEX_W-1:0]]);

  release_of_unlisted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> !listed_r[i_release_node[INDEX_W-1:0]]);

  no_pick_without_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_take |-> !GATE || $signed(
      pick_allow
  ) >= 1);

  relist_of_unlisted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_relist_valid |-> !listed_r[i_relist_node[INDEX_W-1:0]]);

  probe_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_valid |-> !walk_look && !i_cfg_look);

  look_or_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_any && head_cfg_r));

`ifndef SYNTHESIS
  // Shadow of list membership, for the assertions only
  logic [NODES-1:0] in_list_r;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      in_list_r <= '0;
    end else begin
      if (pick_leave || pick_move) in_list_r[decide_node_r[INDEX_W-1:0]] <= 1'b0;
      if (act1_valid_r) in_list_r[act1_r.node[INDEX_W-1:0]] <= 1'b1;
    end
  end

  activated_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act1_valid_r |-> !in_list_r[act1_r.node[INDEX_W-1:0]]);

  picked_from_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_take |-> in_list_r[decide_node_r[INDEX_W-1:0]]);

  listed_has_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act1_valid_r |-> listed_r[act1_r.node[INDEX_W-1:0]]);
`endif

  // Write queues
  always_comb begin
    queues_taken = (&ram_ready) && (&arrive_ready) && (&count_ready) && (&prio_ready) &&
        release_prio_ready;
    queues_room  = 1'b1;
    for (int ram = 0; ram < RAMS; ram++) begin
      if (int'(ram_level[ram]) >= ((ram == RAM_QCFG) ? 8 : 16)) begin
        queues_room = 1'b0;
      end
    end
    for (int path = 0; path < ARRIVALS; path++) begin
      if (int'(arrive_level[path]) >= ARRIVE_QUEUE_DEPTH) queues_room = 1'b0;
      if (int'(count_level[path]) >= ARRIVE_QUEUE_DEPTH) queues_room = 1'b0;
      if (int'(prio_level[path]) >= WRITE_QUEUE_DEPTH) queues_room = 1'b0;
    end
    if (int'(release_prio_level) >= WRITE_QUEUE_DEPTH) queues_room = 1'b0;
  end

  writes_never_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queues_taken);

  queues_keep_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queues_room);

endmodule
