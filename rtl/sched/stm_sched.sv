// Port, group and queue scheduler

module stm_sched
  import stm_pkg::*;
  import stm_sched_pkg::*;
#(
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int PORTS  = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_restart,
    output logic                       o_init_done,
    // Enqueue notices
    input  logic                       i_notice_valid,
    input  logic         [QUEUE_W-1:0] i_notice_queue,
    input  logic         [GROUP_W-1:0] i_notice_group,
    output logic                       o_notice_ready,
    // Group changes of queues, in order with the notices
    input  logic                       i_regroup_valid,
    input  logic         [QUEUE_W-1:0] i_regroup_queue,
    input  logic         [GROUP_W-1:0] i_regroup_group,
    output logic                       o_regroup_ready,
    output logic                       o_walk_busy,
    output logic                       o_walk_running,
    // Queues held back by their shaper, for the watchdog
    output logic         [ QUEUES-1:0] o_queue_held,
    output logic         [ GROUPS-1:0] o_group_held,
    output logic         [  PORTS-1:0] o_port_held,
    output stm_port_t    [ GROUPS-1:0] o_group_port,
    // Error monitor: block or release a queue, and lower its backlog without a pick
    input  logic                       i_block_valid,
    input  logic         [QUEUE_W-1:0] i_block_queue,
    input  logic                       i_block_set,
    input  logic                       i_unpick_valid,
    input  logic         [QUEUE_W-1:0] i_unpick_queue,
    // Port offers
    input  logic                       i_offer_valid,
    input  logic         [ PORT_W-1:0] i_offer_port,
    output logic                       o_offer_done,
    output logic                       o_offer_taken,
    output logic         [ PORT_W-1:0] o_offer_port,
    output logic                       o_offer_counted,
    output logic  [OFFER_LEFT_W-1:0]   o_offer_left,
    output logic         [  PORTS-1:0] o_port_backlog,
    // Picks and their results
    output logic                       o_pick_valid,
    output logic         [QUEUE_W-1:0] o_pick_queue,
    output logic         [ PORT_W-1:0] o_pick_port,
    input  logic                       i_result_valid,
    input  logic         [QUEUE_W-1:0] i_result_queue,
    input  logic         [  LEN_W-1:0] i_result_len,
    input  logic                       i_result_empty,
    // Layout switch with the pacer
    input  logic                       i_switch_busy,
    input  logic                       i_switch_scan,
    output logic                       o_switch_scan_done,
    output logic         [  PORTS-1:0] o_switch_ports,
    input  logic                       i_switch_install,
    output logic                       o_switch_done,
    // Config bus
    input  stm_cfg_req_t               i_cfg_req,
    output stm_cfg_rsp_t               o_cfg_rsp
);

  localparam int QINDEX_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;
  localparam int GINDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int PINDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int QLISTS = GROUPS * CLASSES;
  localparam int QLIST_W = $clog2(QLISTS);
  localparam int GLISTS = PORTS * CLASSES;
  localparam int GLIST_W = $clog2(GLISTS);
  localparam int QPARENT_W = (QLIST_W > CLASS_W) ? QLIST_W - CLASS_W : 1;
  localparam int GPARENT_W = (GLIST_W > CLASS_W) ? GLIST_W - CLASS_W : 1;

  // Group arrivals: notices, picks that found no queue, and backlog of a queue that changed
  // group
  localparam int NOTICE = 0;
  localparam int RETURN = 1;
  localparam int MOVE = 2;
  localparam int GROUP_ARRIVALS = 3;

  // Queue arrivals: notices, and descriptors that left without a pick
  localparam int UNPICK = 1;
  localparam int QUEUE_ARRIVALS = 2;

  // Blocks and releases waiting for their probe
  localparam int HOOK_SLOTS = 4;
  localparam int HOOK_W = $clog2(HOOK_SLOTS);

  // The group decision does not take returns and moves of its own cycle. A group that such
  // an arrival would have kept listed is listed again by it.
  localparam logic [GROUP_ARRIVALS-1:0] GROUP_LATE_PATHS = 3'b110;

  // Count a notice at its group only once its queue can be in a class list, so that a group
  // pick finds the queue: four cycles from the notice to the activation push
  localparam int NOTICE_DELAY = 4;

  // Notices that can still reach an activation FIFO after its hold rises: those already on
  // their way, those sent during the hold and ready registers, the skid after the ready falls,
  // and one more for a sender that counts its skid from the ready of the cycle before
  localparam int QUEUE_ARRIVE_SKID = NOTICE_SKID + 5;
  localparam int GROUP_ARRIVE_SKID = NOTICE_SKID + NOTICE_DELAY + 5;

  // Group returns that can still reach their FIFO after the pick hold rises, one per look in
  // flight
  localparam int RETURN_SKID = 7;

  // Group arrivals that a config write must see
  localparam int ARRIVING = 2 * GROUP_ARRIVALS;

  // Picks whose results are outstanding, beyond the 16 that the result latency allows
  localparam int CONTEXT_DEPTH = 32;

  // Largest count of descriptors left that an answer carries
  localparam logic signed [OFFER_LEFT_W+4:0] LEFT_FULL =
      (OFFER_LEFT_W + 5)'(2 ** OFFER_LEFT_W - 1);

  // Group and port of a pick and the colors at the pick, to charge its result
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [PORT_W-1:0]  port;
    logic               queue_green;
    logic               group_green;
    logic               port_green;
  } context_t;

  localparam int CONTEXT_W = $bits(context_t);

  // Init and holds
  logic                                             clear_n;
  logic                                             init_done_r;
  logic                                             group_init_done;
  logic                                             queue_init_done;
  logic                                             group_pick_hold;
  logic                                             queue_pick_hold;
  logic                                             group_cfg_hold;
  logic                                             queue_cfg_hold;
  logic                                             pick_hold;

  // Settings in flip-flops
  logic         [        GROUPS-1:0][          1:0] group_mode_r;
  logic         [        GROUPS-1:0][   PORT_W-1:0] group_port_r;
  logic         [         PORTS-1:0][          1:0] port_mode_r;
  logic         [        GROUPS-1:0]                group_shaped;
  logic         [         PORTS-1:0]                port_shaped;

  // Level interfaces
  logic         [GROUP_ARRIVALS-1:0]                group_arrive_valid;
  logic         [GROUP_ARRIVALS-1:0][   NODE_W-1:0] group_arrive_node;
  logic         [GROUP_ARRIVALS-1:0][GPARENT_W-1:0] group_arrive_parent;
  logic         [GROUP_ARRIVALS-1:0][          1:0] group_arrive_mode;
  logic         [GROUP_ARRIVALS-1:0][  COUNT_W-1:0] group_arrive_delta;
  logic                                             group_arrive_hold;
  logic                                             queue_arrive_hold;

  // Walks
  logic                                             group_walk_busy;
  logic                                             queue_walk_busy;
  logic                                             group_walk_start_r;
  logic         [     GPARENT_W-1:0]                group_walk_parent_r;
  logic                                             group_walk_pop;
  logic         [        NODE_W-1:0]                group_walk_node;
  logic         [     GPARENT_W-1:0]                group_walk_to;
  logic         [               1:0]                group_walk_to_mode;
  logic                                             queue_walk_start_r;
  logic         [     QPARENT_W-1:0]                queue_walk_parent_r;
  logic                                             queue_walk_pop;
  logic         [        NODE_W-1:0]                queue_walk_node;
  logic         [       COUNT_W-1:0]                queue_walk_backlog;
  logic         [     QPARENT_W-1:0]                queue_walk_to;
  logic         [               1:0]                queue_walk_to_mode;
  logic                                             queue_walk_moved;
  logic                                             walk_any;

  // Layout switch
  logic         [        GROUPS-1:0][   PORT_W-1:0] layout_port_r;
  logic         [         PORTS-1:0]                switch_left_r;
  logic                                             switch_moving_r;
  logic         [      PINDEX_W-1:0]                switch_next;
  logic                                             switch_walk;

  // Queue-to-group map, written by notices and group changes
  logic                                             map_rd_en;
  logic         [      QINDEX_W-1:0]                map_rd_addr;
  logic         [       GROUP_W-1:0]                map_notice_rd;
  logic         [       GROUP_W-1:0]                map_regroup_rd;
  logic         [        QUEUES-1:0]                map_live_r;
  logic                                             map_live_sel_r;
  logic                                             map_fwd_r;
  logic         [       GROUP_W-1:0]                map_fwd_group_r;
  logic         [       GROUP_W-1:0]                map_group;
  logic         [               1:0]                map_init_done;
  // The regroup bank never refuses for long, because regroups come one at a time
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [               1:0]                map_hold;
  logic         [               1:0]                map_ready;
  logic         [               1:0][          4:0] map_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue arrivals
  logic         [QUEUE_ARRIVALS-1:0]                queue_arrive_valid;
  logic         [QUEUE_ARRIVALS-1:0][   NODE_W-1:0] queue_arrive_node;
  logic         [QUEUE_ARRIVALS-1:0][QPARENT_W-1:0] queue_arrive_parent;
  logic         [QUEUE_ARRIVALS-1:0][          1:0] queue_arrive_mode;
  logic         [QUEUE_ARRIVALS-1:0][  COUNT_W-1:0] queue_arrive_delta;

  // Blocked queues, and queues whose backlog their group does not count
  logic         [        QUEUES-1:0]                blocked_r;
  logic         [        QUEUES-1:0]                excluded_r;
  logic         [    HOOK_SLOTS-1:0]                hook_valid_r;
  logic         [    HOOK_SLOTS-1:0][ QINDEX_W-1:0] hook_queue_r;
  logic         [    HOOK_SLOTS-1:0]                hook_set_r;
  logic         [    HOOK_SLOTS-1:0][  COUNT_W-1:0] hook_notices_r;
  logic         [    HOOK_SLOTS-1:0][  COUNT_W-1:0] hook_unpicks_r;
  logic         [          HOOK_W:0]                hook_fill;
  logic                                             hook_push;
  logic                                             hook_pop;
  logic                                             hook_read;
  logic                                             hook_read_r;
  logic                                             hook_group_valid_r;
  logic         [       GROUP_W-1:0]                hook_group_r;
  logic                                             hook_probe;
  logic                                             hook_probe_sent_r;
  logic                                             queue_probe_done;
  logic         [        NODE_W-1:0]                queue_probe_node;
  logic         [       COUNT_W-1:0]                queue_probe_backlog;
  logic         [        PRIO_W-1:0]                queue_probe_prio;
  logic                                             release_now;
  logic                                             relist_valid;
  logic         [       QLIST_W-1:0]                relist_list;
  logic                                             hook_move_valid_r;
  logic         [       GROUP_W-1:0]                hook_move_group_r;
  logic         [       COUNT_W-1:0]                hook_move_delta_r;
  logic                                             notice_counted;
  logic         [       GROUP_W-1:0]                move_group;
  logic                                             queue_late;
  logic                                             stage4_miss_r;

  // Group change of a queue
  logic                                             regroup_take;
  logic                                             regroup0_valid_r;
  logic                                             regroup1_valid_r;
  logic         [      QINDEX_W-1:0]                regroup_queue_r;
  logic         [       GROUP_W-1:0]                regroup_group_r;
  logic         [       GROUP_W-1:0]                regroup_old_r;
  logic                                             regroup_active_r;
  logic         [       COUNT_W-1:0]                regroup_post_r;
  logic                                             regroup_listed;
  logic                                             regroup_held;
  logic                                             regroup_probe_wait_r;
  logic                                             regroup_probe_sent_r;
  logic                                             regroup_probe;
  logic                                             regroup_probe_done;
  logic                                             regroup_late_walk;
  logic                                             regroup_walk_wait_r;
  logic                                             regroup_walk_wait;
  logic                                             regroup_late_hold;
  logic         [       QLIST_W-1:0]                queue_hold_to;
  logic         [       COUNT_W-1:0]                regroup_picks_r;
  logic                                             hook_probe_done;
  logic                                             move_old_r;
  logic                                             move_new_r;
  logic         [       COUNT_W-1:0]                move_count_r;
  logic                                             notice_ready_r;
  logic                                             group_look_valid;
  logic         [       GLIST_W-1:0]                group_look_list;
  logic         [       GLIST_W-1:0]                group_look_second_list;
  logic         [       GLIST_W-1:0]                group_take_list;
  // Removals show in the list flags, a group pick that finds no queue returns through the
  // queue level's miss, the queue level's arrivals are the notices themselves, and only the
  // group level's list counts are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                             group_miss;
  logic         [       COUNT_W-1:0]                group_walk_backlog;
  logic                                             group_remove;
  logic                                             queue_remove;
  logic                                             queue_keep;
  logic         [       COUNT_W-1:0]                queue_backlog;
  logic         [  LIST_COUNT_W-1:0]                queue_list_count;
  logic         [       QLIST_W-1:0]                queue_take_list;
  logic                                             queue_decide_live;
  logic                                             group_probe_done;
  logic         [        NODE_W-1:0]                group_probe_node;
  logic         [       COUNT_W-1:0]                group_probe_backlog;
  logic         [        PRIO_W-1:0]                group_probe_prio;
  logic         [QUEUE_ARRIVALS-1:0]                queue_arriving_valid;
  logic         [QUEUE_ARRIVALS-1:0][   NODE_W-1:0] queue_arriving_node;
  logic         [QUEUE_ARRIVALS-1:0]                queue_arriving_counted;
  logic         [QUEUE_ARRIVALS-1:0][  QLIST_W-1:0] queue_arriving_list;
  logic         [QUEUE_ARRIVALS-1:0][  COUNT_W-1:0] queue_arriving_delta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             group_take;
  logic                                             group_keep;
  logic         [       COUNT_W-1:0]                group_backlog;
  logic         [  LIST_COUNT_W-1:0]                group_list_count;
  logic                                             group_decide_live;
  logic                                             stage3_cancel_r;
  logic         [        NODE_W-1:0]                group_node;
  logic         [        PRIO_W-1:0]                group_cfg_prio;
  logic         [     QUANTUM_W-1:0]                group_cfg_quantum;
  logic         [        GLISTS-1:0]                group_list_busy;
  logic         [        GROUPS-1:0]                group_listed;

  logic                                             queue_look_valid;
  logic         [       QLIST_W-1:0]                queue_look_list;
  logic         [       QLIST_W-1:0]                queue_look_second_list;
  logic                                             queue_miss;
  logic                                             queue_take;
  logic         [        NODE_W-1:0]                queue_node;
  logic         [        PRIO_W-1:0]                queue_cfg_prio;
  logic         [     QUANTUM_W-1:0]                queue_cfg_quantum;
  logic         [        QLISTS-1:0]                queue_list_busy;
  logic         [        QUEUES-1:0]                queue_listed;

  // Notices in flight
  logic                                             notice_valid_r;
  logic         [       QUEUE_W-1:0]                notice_queue_r;
  logic         [       GROUP_W-1:0]                notice_group_r;
  logic                                             notice1_valid_r;
  logic         [       QUEUE_W-1:0]                notice1_queue_r;
  logic         [       GROUP_W-1:0]                notice1_group_r;
  logic         [  NOTICE_DELAY-1:0]                notice_delay_valid_r;
  logic         [  NOTICE_DELAY-1:0][ GINDEX_W-1:0] notice_delay_group_r;
  logic         [      ARRIVING-1:0]                arriving_valid;
  logic         [      ARRIVING-1:0][ GINDEX_W-1:0] arriving_group;
  logic         [GROUP_ARRIVALS-1:0]                group_arriving_valid;
  logic         [GROUP_ARRIVALS-1:0][   NODE_W-1:0] group_arriving_node;
  logic         [GROUP_ARRIVALS-1:0]                group_arriving_counted;
  logic         [GROUP_ARRIVALS-1:0][  GLIST_W-1:0] group_arriving_list;
  logic         [GROUP_ARRIVALS-1:0][  COUNT_W-1:0] group_arriving_delta;
  logic                                             return1_valid_r;
  logic         [      GINDEX_W-1:0]                return1_group_r;

  // Shaping
  logic         [        TIME_W-1:0]                now_r;
  logic         [         LEN_W-1:0]                charge_len;
  logic         [               2:0]                shape_init_done;
  stm_cfg_rsp_t [               2:0]                shape_cfg_rsp;
  stm_cfg_rsp_t                                     level_cfg_rsp;
  logic                                             queue_green;
  logic                                             group_green;
  logic                                             port_green;
  logic         [         PORTS-1:0]                port_pickable;
  logic         [        QUEUES-1:0]                queue_green_all;
  logic         [        GROUPS-1:0]                group_green_all;
  logic         [               1:0]                hold_init_done;
  logic         [               1:0]                hold_pick_hold;
  logic                                             queue_land_valid;
  logic         [      QINDEX_W-1:0]                queue_land_node;
  logic         [      BUDGET_W-1:0]                queue_land_budget;
  logic         [        TIME_W-1:0]                queue_land_due;
  logic                                             queue_eval_valid;
  logic         [      QINDEX_W-1:0]                queue_eval_node;
  logic         [      BUDGET_W-1:0]                queue_eval_budget;
  logic         [        TIME_W-1:0]                queue_eval_due;
  logic                                             queue_eval_ready;
  logic                                             queue_grant_valid;
  logic         [      QINDEX_W-1:0]                queue_grant_node;
  logic         [       COUNT_W-1:0]                queue_grant_value;
  logic         [        QUEUES-1:0]                queue_held;
  logic                                             queue_hold_valid;
  logic         [        NODE_W-1:0]                queue_hold_node;
  logic                                             queue_hold_want;
  logic         [       QLIST_W-1:0]                queue_hold_list;
  logic         [QUEUE_ARRIVALS-1:0]                queue_arrive_held;
  logic                                             queue_release_valid;
  logic         [      QINDEX_W-1:0]                queue_release_node;
  // The hold unit keeps a held queue's group, and its class is chosen again at the release
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       QLIST_W-1:0]                queue_release_saved;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [      GINDEX_W-1:0]                queue_release_group;
  logic                                             queue_release1_valid_r;
  logic         [      QINDEX_W-1:0]                queue_release1_node_r;
  logic         [      GINDEX_W-1:0]                queue_release1_group_r;
  logic                                             queue_move_valid;
  logic                                             queue_move_busy;
  logic                                             group_land_valid;
  logic         [      GINDEX_W-1:0]                group_land_node;
  logic         [      BUDGET_W-1:0]                group_land_budget;
  logic         [        TIME_W-1:0]                group_land_due;
  logic                                             group_eval_valid;
  logic         [      GINDEX_W-1:0]                group_eval_node;
  logic         [      BUDGET_W-1:0]                group_eval_budget;
  logic         [        TIME_W-1:0]                group_eval_due;
  logic                                             group_eval_ready;
  logic                                             group_grant_valid;
  logic         [      GINDEX_W-1:0]                group_grant_node;
  logic         [       COUNT_W-1:0]                group_grant_value;
  logic         [        GROUPS-1:0]                group_held;
  logic                                             group_hold_valid;
  logic                                             group_hold_want;
  logic         [       GLIST_W-1:0]                group_hold_list;
  logic         [GROUP_ARRIVALS-1:0]                group_arrive_held;
  logic                                             group_release_valid;
  logic                                             stage4_take_r;
  logic         [        GROUPS-1:0]                queue_parent_pending;
  logic         [        GROUPS-1:0]                group_eligible;
  logic         [        GROUPS-1:0]                group_dormant_r;
  logic                                             group_dormant_set;
  logic                                             group_wake_valid;
  logic         [      GINDEX_W-1:0]                group_wake_node;
  logic                                             group_push_valid;
  logic         [      GINDEX_W-1:0]                group_push_node;
  logic         [      GINDEX_W-1:0]                group_push1_node_r;
  logic         [      PINDEX_W-1:0]                group_push1_port;
  logic         [      GINDEX_W-1:0]                group_release_node;
  // A group node is narrower than the level's node field, and a released group goes under its
  // port of now, not the one it left
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [        NODE_W-1:0]                group_hold_node;
  logic         [       GLIST_W-1:0]                group_release_saved;
  logic                                             group_move_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  // Queues and groups are charged and colored, and the group and port shapers answer here
  // only with colors and the port's grants
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [        QUEUES-1:0]                queue_pickable;
  logic         [        GROUPS-1:0]                group_pickable;
  logic                                             port_land_valid;
  logic         [      PINDEX_W-1:0]                port_land_node;
  logic         [      BUDGET_W-1:0]                port_land_budget;
  logic         [        TIME_W-1:0]                port_land_due;
  logic                                             port_eval_valid;
  logic         [      PINDEX_W-1:0]                port_eval_node;
  logic         [      BUDGET_W-1:0]                port_eval_budget;
  logic         [        TIME_W-1:0]                port_eval_due;
  logic         [         PORTS-1:0]                port_green_all;
  logic         [        QUEUES-1:0]                queue_parked;
  logic         [         PORTS-1:0]                group_parent_pending;
  logic         [        GROUPS-1:0]                group_parked;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick context
  context_t                                         context_in;
  context_t                                         context_head;
  logic                                             context_empty;
  logic                                             context_full;
  // The context FIFO fill is checked by its assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [               5:0]                context_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Config slot
  logic                                             cfg_request;
  logic                                             cfg_pending_r;
  stm_cfg_req_t                                     cfg_r;
  logic                                             cfg_inject;
  logic                                             cfg_busy;

  // Offer pipeline
  logic                                             offer_valid_r;
  logic         [        PORT_W-1:0]                offer_port_r;
  logic         [         PORTS-1:0][  CLASS_W-1:0] port_class_r;
  logic         [         PORTS-1:0][  CLASS_W-1:0] port_next_class_r;
  logic         [        GROUPS-1:0][  CLASS_W-1:0] group_class_r;
  logic         [        GROUPS-1:0][  CLASS_W-1:0] group_next_class_r;
  logic                                             stage1_offer_r;
  logic                                             stage1_cfg_r;
  logic         [        PORT_W-1:0]                stage1_port_r;
  logic                                             stage2_offer_r;
  logic                                             stage2_cfg_r;
  logic         [        PORT_W-1:0]                stage2_port_r;
  logic                                             stage3_offer_r;
  logic                                             stage3_cfg_r;
  logic         [        PORT_W-1:0]                stage3_port_r;
  logic         [      GINDEX_W-1:0]                stage3_group_r;
  logic         [        PRIO_W-1:0]                stage3_gprio_r;
  logic         [     QUANTUM_W-1:0]                stage3_gquantum_r;
  logic                                             stage4_offer_r;
  logic                                             stage4_cfg_r;
  logic         [        PORT_W-1:0]                stage4_port_r;
  logic         [      GINDEX_W-1:0]                stage4_group_r;
  logic         [        PRIO_W-1:0]                stage4_gprio_r;
  logic         [     QUANTUM_W-1:0]                stage4_gquantum_r;
  logic         [       GROUP_W-1:0]                stage4_map_r;
  logic                                             stage3_counted_r;
  logic                                             stage3_keep_r;
  logic         [       COUNT_W-1:0]                stage3_backlog_r;
  logic         [  LIST_COUNT_W-1:0]                stage3_list_count_r;
  logic                                             stage4_counted_r;
  logic         [  OFFER_LEFT_W-1:0]                stage4_left_r;

  // Descriptors left per group list, and the class of each group decision
  logic         [       GLIST_W-1:0]                stage3_list_r;
  logic         [        GLISTS-1:0][OFFER_LEFT_W-1:0] list_left_r;
  logic         [  OFFER_LEFT_W-1:0]                stage3_own_left;
  logic         [  OFFER_LEFT_W-1:0]                stage3_port_left;
  logic signed  [               6:0]                arriving_step     [GROUP_ARRIVALS];

  // Config decision
  logic                                             cfg_queue_table;
  logic                                             cfg_group_table;
  logic                                             cfg_port_table;
  logic                                             cfg_layout_table;
  logic                                             cfg_write_layout;
  logic                                             cfg_index_ok;
  logic                                             cfg_error;
  logic                                             cfg_write_queue;
  logic                                             cfg_write_group;
  logic                                             cfg_write_port;
  logic         [      QINDEX_W-1:0]                cfg_queue;
  logic         [      GINDEX_W-1:0]                cfg_group;
  logic         [      PINDEX_W-1:0]                cfg_port;
  logic                                             cfg_queue_in_flight;
  logic                                             cfg_group_in_flight;
  logic                                             cfg_group_queues_in_flight;
  logic                                             cfg_port_in_flight;
  logic                                             cfg_queue_walk;
  logic                                             cfg_group_queue_walk;
  logic                                             cfg_group_group_walk;
  logic                                             cfg_port_walk;
  logic         [       GROUP_W-1:0]                cfg_queue_group;
  logic         [        PRIO_W-1:0]                cfg_prio;
  logic         [     QUANTUM_W-1:0]                cfg_quantum;
  logic         [              63:0]                cfg_rd_data;

  // Class lists of one parent
  function automatic logic [CLASSES-1:0] group_classes(input logic [GLISTS-1:0] busy,
                                                       input logic [PORT_W-1:0] port);
    logic [CLASSES-1:0] classes;
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      classes[class_id] = busy[GLIST_W'({port[PINDEX_W-1:0], CLASS_W'(class_id)})];
    end
    return classes;
  endfunction

  // Lowest busy class above the lowest one, or the lowest when no other is busy
  function automatic logic [CLASS_W-1:0] next_class(input logic [CLASSES-1:0] busy);
    logic [CLASSES-1:0] rest;
    rest = busy & (busy - 1'b1);
    return (rest != '0) ? lowest_class(rest) : lowest_class(busy);
  endfunction

  function automatic logic [CLASSES-1:0] queue_classes(input logic [QLISTS-1:0] busy,
                                                       input logic [GINDEX_W-1:0] group);
    logic [CLASSES-1:0] classes;
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      classes[class_id] = busy[QLIST_W'({group, CLASS_W'(class_id)})];
    end
    return classes;
  endfunction

  // Clear the datapath on a restart. The configuration, the queue-to-group map and the
  // offer answers keep the full reset, and the shaper time keeps running.
  assign clear_n = i_rst_n && !i_restart;

  // Wait for both levels
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= group_init_done && queue_init_done && (&map_init_done) &&
          (&shape_init_done) && (&hold_init_done);
    end
  end

  assign o_init_done = init_done_r;
  assign o_queue_held = queue_held;
  assign o_group_held = group_held;
  assign o_port_held = ~port_pickable;
  assign o_group_port = group_port_r;
  assign pick_hold = group_pick_hold || queue_pick_hold || (|hold_pick_hold);

  // ---------------------------------------------------------------------------
  // Notices and returned group picks

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      notice1_valid_r <= 1'b0;
      return1_valid_r <= 1'b0;
      stage4_miss_r   <= 1'b0;
    end else begin
      notice1_valid_r <= notice_valid_r;
      return1_valid_r <= stage4_miss_r || queue_late;
      stage4_miss_r   <= queue_miss;
    end
  end

  // Register the notice before its RAM reads
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      notice_valid_r <= 1'b0;
    end else begin
      notice_valid_r <= i_notice_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    notice_queue_r <= i_notice_queue;
    notice_group_r <= i_notice_group;
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      notice_delay_valid_r <= '0;
    end else begin
      notice_delay_valid_r <= {notice_delay_valid_r[NOTICE_DELAY-2:0], notice_counted};
    end
  end

  always_ff @(posedge i_clk) begin
    notice_delay_group_r <= {notice_delay_group_r[NOTICE_DELAY-2:0], notice_group_r[GINDEX_W-1:0]};
  end

  // Arrivals that took the settings of this cycle or earlier on their way to a group's
  // list. A later arrival takes the settings of a write of this cycle.
  always_comb begin
    for (int path = 0; path < GROUP_ARRIVALS; path++) begin
      arriving_valid[path] = group_arrive_valid[path];
      arriving_group[path] = group_arrive_node[path][GINDEX_W-1:0];
      arriving_valid[GROUP_ARRIVALS+path] = group_arriving_valid[path];
      arriving_group[GROUP_ARRIVALS+path] = group_arriving_node[path][GINDEX_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    notice1_queue_r <= notice_queue_r;
    notice1_group_r <= notice_group_r;
    return1_group_r <= stage4_group_r;
  end

  // Count a notice at its group, and return a group pick that found no queue
  always_comb begin
    group_arrive_valid[NOTICE] = notice_delay_valid_r[NOTICE_DELAY-1];
    group_arrive_node[NOTICE] = NODE_W'(notice_delay_group_r[NOTICE_DELAY-1]);
    group_arrive_parent[NOTICE] =
        GPARENT_W'(group_port_r[notice_delay_group_r[NOTICE_DELAY-1]][PINDEX_W-1:0]);
    group_arrive_mode[NOTICE] =
        port_mode_r[group_port_r[notice_delay_group_r[NOTICE_DELAY-1]][PINDEX_W-1:0]];

    group_arrive_valid[RETURN] = return1_valid_r;
    group_arrive_node[RETURN] = NODE_W'(return1_group_r);
    group_arrive_parent[RETURN] = GPARENT_W'(group_port_r[return1_group_r][PINDEX_W-1:0]);
    group_arrive_mode[RETURN] = port_mode_r[group_port_r[return1_group_r][PINDEX_W-1:0]];

    group_arrive_valid[MOVE] = move_old_r || move_new_r || hook_move_valid_r;
    move_group = hook_move_group_r;
    if (move_new_r) move_group = regroup_group_r;
    if (move_old_r) move_group = regroup_old_r;
    group_arrive_node[MOVE] = NODE_W'(move_group);
    group_arrive_parent[MOVE] =
        GPARENT_W'(group_port_r[group_arrive_node[MOVE][GINDEX_W-1:0]][PINDEX_W-1:0]);
    group_arrive_mode[MOVE] =
        port_mode_r[group_port_r[group_arrive_node[MOVE][GINDEX_W-1:0]][PINDEX_W-1:0]];

    group_arrive_delta[NOTICE] = COUNT_W'(1);
    group_arrive_delta[RETURN] = COUNT_W'(1);
    group_arrive_delta[MOVE] = move_old_r ? -move_count_r :
        move_new_r ? move_count_r : hook_move_delta_r;
  end

  // Count notices at the queue, and a descriptor that left without a pick as a negative one
  always_comb begin
    queue_arrive_valid[NOTICE]  = notice_valid_r;
    queue_arrive_node[NOTICE]   = NODE_W'(notice_queue_r);
    queue_arrive_parent[NOTICE] = QPARENT_W'(notice_group_r[GINDEX_W-1:0]);
    queue_arrive_mode[NOTICE]   = group_mode_r[notice_group_r[GINDEX_W-1:0]];
    queue_arrive_delta[NOTICE]  = COUNT_W'(1);

    queue_arrive_valid[UNPICK]  = i_unpick_valid;
    queue_arrive_node[UNPICK]   = NODE_W'(i_unpick_queue);
    queue_arrive_parent[UNPICK] = '0;
    queue_arrive_mode[UNPICK]   = '0;
    queue_arrive_delta[UNPICK]  = '1;
  end

  // ---------------------------------------------------------------------------
  // Config requests


  assign cfg_busy = stage1_cfg_r || stage2_cfg_r || stage3_cfg_r || stage4_cfg_r;
  assign cfg_inject = cfg_pending_r && init_done_r && !cfg_busy && !group_cfg_hold &&
      !queue_cfg_hold && !regroup0_valid_r && !regroup1_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_pending_r <= 1'b0;
    end else if (cfg_request) begin
      cfg_pending_r <= 1'b1;
    end else if (cfg_inject) begin
      cfg_pending_r <= 1'b0;
    end
  end

  assign cfg_request = i_cfg_req.valid &&
      (i_cfg_req.table_id == TBL_QUEUE_SCHED || i_cfg_req.table_id == TBL_GROUP_SCHED ||
       i_cfg_req.table_id == TBL_PORT_SCHED || i_cfg_req.table_id == TBL_LAYOUT_GRP);

  always_ff @(posedge i_clk) begin
    if (cfg_request) begin
      cfg_r <= i_cfg_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: the port's lowest busy class

  // Register the offer first, because its port chooses the list RAM's address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
    end else begin
      offer_valid_r <= i_offer_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    offer_port_r <= i_offer_port;
  end

  // Look up the port's lowest busy class with its next one, which the group level takes when
  // a recent pick has emptied the first
  always_comb begin
    group_look_valid = offer_valid_r && !cfg_inject && !pick_hold &&
        port_pickable[offer_port_r[PINDEX_W-1:0]];
    group_look_list = GLIST_W'({
      offer_port_r[PINDEX_W-1:0], port_class_r[offer_port_r[PINDEX_W-1:0]]
    });
    group_look_second_list = GLIST_W'({
      offer_port_r[PINDEX_W-1:0], port_next_class_r[offer_port_r[PINDEX_W-1:0]]
    });
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_offer_r <= 1'b0;
      stage1_cfg_r <= 1'b0;
      stage3_cancel_r <= 1'b0;
      stage2_offer_r <= 1'b0;
      stage2_cfg_r <= 1'b0;
      stage3_offer_r <= 1'b0;
      stage3_cfg_r <= 1'b0;
      stage4_offer_r <= 1'b0;
      stage4_cfg_r <= 1'b0;
    end else begin
      stage1_offer_r <= offer_valid_r;
      stage1_cfg_r <= cfg_inject;
      stage3_cancel_r <= group_decide_live && !group_take;
      stage2_offer_r <= stage1_offer_r;
      stage2_cfg_r <= stage1_cfg_r;
      stage3_offer_r <= stage2_offer_r;
      stage3_cfg_r <= stage2_cfg_r;
      stage4_offer_r <= stage3_offer_r;
      stage4_cfg_r <= stage3_cfg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_port_r <= offer_port_r;
    stage3_list_r <= group_take_list;
    stage2_port_r <= stage1_port_r;
    stage3_port_r <= stage2_port_r;
    stage3_group_r <= group_node[GINDEX_W-1:0];
    stage3_gprio_r <= group_cfg_prio;
    stage3_gquantum_r <= group_cfg_quantum;
    stage4_port_r <= stage3_port_r;
    stage4_group_r <= stage3_group_r;
    stage4_gprio_r <= stage3_gprio_r;
    stage4_gquantum_r <= stage3_gquantum_r;
    stage4_map_r      <= (notice1_valid_r && notice1_queue_r[QINDEX_W-1:0] == cfg_queue) ?
        notice1_group_r : map_group;
  end

  // Count the descriptors of the picked group's list that later offers can still pick, at
  // least. These are the group's backlog after its pick, if it stays listed, and one for each
  // other group of the list.
  function automatic logic [OFFER_LEFT_W-1:0] offer_left(input logic keep,
                                                         input logic [COUNT_W-1:0] backlog,
                                                         input logic [LIST_COUNT_W-1:0] count);
    logic [OFFER_LEFT_W:0] own;
    logic [OFFER_LEFT_W:0] others;
    logic [OFFER_LEFT_W+1:0] total;
    own = '0;
    if (keep) begin
      own = (backlog > COUNT_W'({OFFER_LEFT_W{1'b1}})) ? {1'b0, {OFFER_LEFT_W{1'b1}}} :
          (OFFER_LEFT_W + 1)'(backlog - 1'b1);
    end
    others = '0;
    if (count != '0) begin
      others = (count > LIST_COUNT_W'({OFFER_LEFT_W{1'b1}})) ? {1'b0, {OFFER_LEFT_W{1'b1}}} :
          (OFFER_LEFT_W + 1)'(count - 1'b1);
    end
    total = (OFFER_LEFT_W + 2)'(own) + (OFFER_LEFT_W + 2)'(others);
    return (total > (OFFER_LEFT_W + 2)'({OFFER_LEFT_W{1'b1}})) ? '1 : OFFER_LEFT_W'(total);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage3_counted_r <= 1'b0;
      stage4_counted_r <= 1'b0;
    end else begin
      stage3_counted_r <= group_decide_live;
      stage4_counted_r <= stage3_counted_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage3_keep_r       <= group_keep;
    stage3_backlog_r    <= group_backlog;
    stage3_list_count_r <= group_list_count;
    stage4_left_r       <= stage3_port_left;
  end

  // Add the kept counts of the port's other busy lists, at least one each
  always_comb begin
    logic [OFFER_LEFT_W+3:0] total;
    stage3_own_left = offer_left(stage3_keep_r, stage3_backlog_r, stage3_list_count_r);
    total = (OFFER_LEFT_W + 4)'(stage3_own_left);
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      logic [GLIST_W-1:0] list;
      list = GLIST_W'({stage3_port_r[PINDEX_W-1:0], CLASS_W'(class_id)});
      if (list != stage3_list_r && group_list_busy[list]) begin
        total = total + ((list_left_r[list] == '0) ? (OFFER_LEFT_W + 4)'(1) :
            (OFFER_LEFT_W + 4)'(list_left_r[list]));
      end
    end
    stage3_port_left = (total > (OFFER_LEFT_W + 4)'({OFFER_LEFT_W{1'b1}})) ? '1 :
        OFFER_LEFT_W'(total);
  end

  // Bound each arrival's step to -32..31. A count of at most 15 comes out the same, because
  // only the move path steps down and the two others add one each.
  always_comb begin
    for (int path = 0; path < GROUP_ARRIVALS; path++) begin
      logic signed [COUNT_W-1:0] delta;
      delta = $signed(group_arriving_delta[path]);
      arriving_step[path] = (delta > COUNT_W'(31)) ? 7'sd31 :
          (delta < -COUNT_W'(32)) ? -7'sd32 : 7'(delta);
    end
  end

  // Keep each list's count from its last group decision, plus the arrivals since. The lists of
  // a walked port are cleared, because the walk moves groups without decisions.
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      list_left_r <= '0;
    end else begin
      for (int list = 0; list < GLISTS; list++) begin
        logic signed [OFFER_LEFT_W+4:0] value;
        value = (OFFER_LEFT_W + 5)'(list_left_r[list]);
        if (stage3_counted_r && stage3_list_r == GLIST_W'(list)) begin
          value = (OFFER_LEFT_W + 5)'(stage3_own_left);
        end
        for (int path = 0; path < GROUP_ARRIVALS; path++) begin
          if (group_arriving_counted[path] && group_arriving_list[path] == GLIST_W'(list)) begin
            value = value + (OFFER_LEFT_W + 5)'(arriving_step[path]);
          end
        end
        if (value < 0) value = '0;
        if (value > LEFT_FULL) value = LEFT_FULL;
        if (group_walk_busy &&
            PINDEX_W'(list >> CLASS_W) == group_walk_parent_r[PINDEX_W-1:0]) begin
          value = '0;
        end
        list_left_r[list] <= OFFER_LEFT_W'(value);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 and 2: the port's group

  stm_sched_level #(
      .LISTS      (GLISTS),
      .NODES      (GROUPS),
      .ARRIVALS   (GROUP_ARRIVALS),
      .LATE_PATHS (GROUP_LATE_PATHS),
      .GATE       (1'b1),
      .RETURN_PATH(RETURN),
      .ARRIVE_SKID(GROUP_ARRIVE_SKID),
      .RETURN_SKID(RETURN_SKID),
      .LIST_TWIN  (1'b1)
  ) u_groups (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .o_init_done(group_init_done),
      .o_pick_hold(group_pick_hold),
      .o_cfg_hold(group_cfg_hold),
      .o_arrive_hold(group_arrive_hold),
      .i_arrive_valid(group_arrive_valid),
      .i_arrive_node(group_arrive_node),
      .i_arrive_parent(group_arrive_parent),
      .i_arrive_mode(group_arrive_mode),
      .i_arrive_delta(group_arrive_delta),
      .i_look_valid(group_look_valid),
      .i_look_list(group_look_list),
      .i_look_second_list(group_look_second_list),
      .o_miss(group_miss),
      .i_look_cancel(1'b0),
      .o_decide_live(group_decide_live),
      .o_take(group_take),
      .o_take_node(group_node),
      .o_take_remove(group_remove),
      .o_take_keep(group_keep),
      .o_take_backlog(group_backlog),
      .o_take_count(group_list_count),
      .o_take_list(group_take_list),
      .i_walk_start(group_walk_start_r),
      .i_walk_parent(group_walk_parent_r),
      .o_walk_busy(group_walk_busy),
      .o_walk_pop(group_walk_pop),
      .o_walk_pop_node(group_walk_node),
      .o_walk_pop_backlog(group_walk_backlog),
      .i_walk_pop_parent(group_walk_to),
      .i_walk_pop_mode(group_walk_to_mode),
      .i_refund_valid(i_result_valid),
      .i_refund_node(NODE_W'(context_head.group)),
      .i_refund_len(i_result_len),
      .i_refund_empty(i_result_empty),
      .i_cfg_look(cfg_inject),
      .i_cfg_node(cfg_group),
      .o_cfg_prio(group_cfg_prio),
      .o_cfg_quantum(group_cfg_quantum),
      .i_cfg_write(cfg_write_group),
      .i_cfg_write_node(cfg_group),
      .i_cfg_write_prio(cfg_prio),
      .i_cfg_write_quantum(cfg_quantum),
      .o_list_busy(group_list_busy),
      .o_arriving_valid(group_arriving_valid),
      .o_arriving_node(group_arriving_node),
      .o_arriving_counted(group_arriving_counted),
      .o_arriving_list(group_arriving_list),
      .o_arriving_delta(group_arriving_delta),
      .i_probe_valid(1'b0),
      .i_probe_node('0),
      .o_probe_done(group_probe_done),
      .o_probe_node(group_probe_node),
      .o_probe_backlog(group_probe_backlog),
      .o_probe_prio(group_probe_prio),
      .i_relist_valid(1'b0),
      .i_relist_node('0),
      .i_relist_list('0),
      .i_head_block(!group_eligible[group_node[GINDEX_W-1:0]]),
      .i_block_holds(1'b1),
      .o_listed(group_listed),
      .i_green(group_green_all),
      .i_shaped(port_shaped),
      .i_held(group_held | group_dormant_r),
      .i_grant_valid(group_grant_valid),
      .i_grant_node(group_grant_node),
      .i_grant_value(group_grant_value),
      .o_hold_valid(group_hold_valid),
      .o_hold_node(group_hold_node),
      .o_hold_want(group_hold_want),
      .o_hold_list(group_hold_list),
      .o_arrive_held(group_arrive_held),
      .i_release_valid(group_push_valid),
      .i_release_node(NODE_W'(group_push_node)),
      .i_release_parent('0),
      .i_release1_parent(GPARENT_W'(group_push1_port)),
      .i_release1_mode(port_mode_r[group_push1_port]),
      .o_parent_pending(group_parent_pending)
  );

  // Hold groups whose shaper grant is used up, and park them on the group wheel. A group's
  // picks are counted when its queue is picked, because a group pick that finds no queue is
  // given back.
  stm_sched_hold #(
      .NODES   (GROUPS),
      .LIST_W  (GLIST_W),
      .ARRIVALS(GROUP_ARRIVALS)
  ) u_group_hold (
      .i_clk          (i_clk),
      .i_rst_n        (clear_n),
      .o_init_done    (hold_init_done[1]),
      .o_pick_hold    (hold_pick_hold[1]),
      .i_now          (now_r[31:0]),
      .i_take_valid   (queue_take),
      .i_take_node    (stage4_group_r),
      .i_pending_valid({stage4_take_r, group_take}),
      .i_pending_node ({stage3_group_r, group_node[GINDEX_W-1:0]}),
      .i_charge_valid (i_result_valid),
      .i_charge_node  (context_head.group[GINDEX_W-1:0]),
      .i_charge_len   (charge_len),
      .i_land_valid   (group_land_valid),
      .i_land_node    (group_land_node),
      .i_land_budget  (group_land_budget),
      .i_land_due     (group_land_due),
      .i_eval_valid   (group_eval_valid),
      .i_eval_node    (group_eval_node),
      .i_eval_budget  (group_eval_budget),
      .i_eval_due     (group_eval_due),
      .o_eval_ready   (group_eval_ready),
      .i_hold_valid   (group_hold_valid),
      .i_hold_node    (group_hold_node[GINDEX_W-1:0]),
      .i_hold_want    (group_hold_want),
      .i_hold_list    (group_hold_list),
      .i_want_valid   (group_arrive_held),
      .i_want_node    (group_arriving_node),
      .i_move_valid   (1'b0),
      .i_move_node    ('0),
      .i_move_list    ('0),
      .o_move_busy    (group_move_busy),
      .o_grant_valid  (group_grant_valid),
      .o_grant_node   (group_grant_node),
      .o_grant_value  (group_grant_value),
      .o_held         (group_held),
      .o_parked       (group_parked),
      .o_release_valid(group_release_valid),
      .o_release_node (group_release_node),
      .o_release_list (group_release_saved)
  );

  // Follow a group pick until its queue pick
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      stage4_take_r <= 1'b0;
    end else begin
      stage4_take_r <= group_take;
    end
  end

  // Take a group whose queues are all held or parked off its port's lists, and list it again
  // once a queue of it is listed or on its way into a list. Its arrivals meanwhile are kept
  // from activating it.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_eligible[group] = (|queue_classes(queue_list_busy, GINDEX_W'(group))) ||
          queue_parent_pending[group];
    end
  end

  assign group_dormant_set = group_decide_live && !group_take &&
      !group_eligible[group_node[GINDEX_W-1:0]];

  always_comb begin
    group_wake_valid = 1'b0;
    group_wake_node  = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_dormant_r[group] && group_eligible[group] && !group_held[group]) begin
        group_wake_valid = 1'b1;
        group_wake_node  = GINDEX_W'(group);
      end
    end

    // Releases of the hold unit go first, because they cannot wait
    group_push_valid = group_release_valid || group_wake_valid;
    group_push_node  = group_release_valid ? group_release_node : group_wake_node;
  end

  // Push a released or woken group under its port of now. The port is taken a cycle after
  // the release, when the group is listed, so a port change of the release's own cycle is
  // seen here and a later one walks the group.
  always_ff @(posedge i_clk) begin
    group_push1_node_r <= group_push_node;
  end

  assign group_push1_port = group_port_r[group_push1_node_r][PINDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      group_dormant_r <= '0;
    end else begin
      if (group_push_valid) group_dormant_r[group_push_node] <= 1'b0;
      if (group_dormant_set) group_dormant_r[group_node[GINDEX_W-1:0]] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: the group's queue

  // Choose the classes from the group of stage 2, which is a register, as the port level does
  always_comb begin
    queue_look_valid = group_decide_live;
    queue_look_list = QLIST_W'({
      group_node[GINDEX_W-1:0], group_class_r[group_node[GINDEX_W-1:0]]
    });
    queue_look_second_list = QLIST_W'({
      group_node[GINDEX_W-1:0], group_next_class_r[group_node[GINDEX_W-1:0]]
    });
  end

  stm_sched_level #(
      .LISTS   (QLISTS),
      .NODES   (QUEUES),
      .ARRIVALS(QUEUE_ARRIVALS),
      .GATE       (1'b1),
      .PENDING    (1'b1),
      .ARRIVE_SKID(QUEUE_ARRIVE_SKID)
  ) u_queues (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .o_init_done(queue_init_done),
      .o_pick_hold(queue_pick_hold),
      .o_cfg_hold(queue_cfg_hold),
      .o_arrive_hold(queue_arrive_hold),
      .i_arrive_valid(queue_arrive_valid),
      .i_arrive_node(queue_arrive_node),
      .i_arrive_parent(queue_arrive_parent),
      .i_arrive_mode(queue_arrive_mode),
      .i_arrive_delta(queue_arrive_delta),
      .i_look_valid(queue_look_valid),
      .i_look_list(queue_look_list),
      .i_look_second_list(queue_look_second_list),
      .o_miss(queue_miss),
      .i_look_cancel(stage3_cancel_r),
      .o_decide_live(queue_decide_live),
      .o_take(queue_take),
      .o_take_node(queue_node),
      .o_take_remove(queue_remove),
      .o_take_keep(queue_keep),
      .o_take_backlog(queue_backlog),
      .o_take_count(queue_list_count),
      .o_take_list(queue_take_list),
      .i_walk_start(queue_walk_start_r),
      .i_walk_parent(queue_walk_parent_r),
      .o_walk_busy(queue_walk_busy),
      .o_walk_pop(queue_walk_pop),
      .o_walk_pop_node(queue_walk_node),
      .o_walk_pop_backlog(queue_walk_backlog),
      .i_walk_pop_parent(queue_walk_to),
      .i_walk_pop_mode(queue_walk_to_mode),
      .i_refund_valid(i_result_valid),
      .i_refund_node(NODE_W'(i_result_queue)),
      .i_refund_len(i_result_len),
      .i_refund_empty(i_result_empty),
      .i_cfg_look(stage2_cfg_r),
      .i_cfg_node(cfg_queue),
      .o_cfg_prio(queue_cfg_prio),
      .o_cfg_quantum(queue_cfg_quantum),
      .i_cfg_write(cfg_write_queue),
      .i_cfg_write_node(cfg_queue),
      .i_cfg_write_prio(cfg_prio),
      .i_cfg_write_quantum(cfg_quantum),
      .o_list_busy(queue_list_busy),
      .o_arriving_valid(queue_arriving_valid),
      .o_arriving_node(queue_arriving_node),
      .o_arriving_counted(queue_arriving_counted),
      .o_arriving_list(queue_arriving_list),
      .o_arriving_delta(queue_arriving_delta),
      .i_probe_valid(hook_probe || regroup_probe),
      .i_probe_node(NODE_W'(regroup_probe_wait_r ? regroup_queue_r : hook_queue_r[0])),
      .o_probe_done(queue_probe_done),
      .o_probe_node(queue_probe_node),
      .o_probe_backlog(queue_probe_backlog),
      .o_probe_prio(queue_probe_prio),
      .i_relist_valid(relist_valid),
      .i_relist_node(queue_probe_node),
      .i_relist_list(relist_list),
      .i_head_block(blocked_r[queue_node[QINDEX_W-1:0]]),
      .i_block_holds(1'b0),
      .o_listed(queue_listed),
      .i_green(queue_green_all),
      .i_shaped(group_shaped),
      .i_held(queue_held),
      .i_grant_valid(queue_grant_valid),
      .i_grant_node(queue_grant_node),
      .i_grant_value(queue_grant_value),
      .o_hold_valid(queue_hold_valid),
      .o_hold_node(queue_hold_node),
      .o_hold_want(queue_hold_want),
      .o_hold_list(queue_hold_list),
      .o_arrive_held(queue_arrive_held),
      .i_release_valid(queue_release_valid),
      .i_release_node(NODE_W'(queue_release_node)),
      .i_release_parent(QPARENT_W'(queue_release_group)),
      .i_release1_parent(QPARENT_W'(queue_release1_group_r)),
      .i_release1_mode(group_mode_r[queue_release1_group_r]),
      .o_parent_pending(queue_parent_pending)
  );

  // Hold queues whose shaper grant is used up, and park them on the queue wheel
  stm_sched_hold #(
      .NODES   (QUEUES),
      .LIST_W  (QLIST_W),
      .ARRIVALS(QUEUE_ARRIVALS)
  ) u_queue_hold (
      .i_clk          (i_clk),
      .i_rst_n        (clear_n),
      .o_init_done    (hold_init_done[0]),
      .o_pick_hold    (hold_pick_hold[0]),
      .i_now          (now_r[31:0]),
      .i_take_valid   (queue_take),
      .i_take_node    (queue_node[QINDEX_W-1:0]),
      .i_pending_valid('0),
      .i_pending_node ('0),
      .i_charge_valid (i_result_valid),
      .i_charge_node  (i_result_queue[QINDEX_W-1:0]),
      .i_charge_len   (charge_len),
      .i_land_valid   (queue_land_valid),
      .i_land_node    (queue_land_node),
      .i_land_budget  (queue_land_budget),
      .i_land_due     (queue_land_due),
      .i_eval_valid   (queue_eval_valid),
      .i_eval_node    (queue_eval_node),
      .i_eval_budget  (queue_eval_budget),
      .i_eval_due     (queue_eval_due),
      .o_eval_ready   (queue_eval_ready),
      .i_hold_valid   (queue_hold_valid),
      .i_hold_node    (queue_hold_node[QINDEX_W-1:0]),
      .i_hold_want    (queue_hold_want),
      .i_hold_list    (queue_hold_to),
      .i_want_valid   (queue_arrive_held),
      .i_want_node    (queue_arriving_node),
      .i_move_valid   (queue_move_valid),
      .i_move_node    (regroup_queue_r),
      .i_move_list    (QLIST_W'({regroup_group_r[GINDEX_W-1:0], CLASS_W'(0)})),
      .o_move_busy    (queue_move_busy),
      .o_grant_valid  (queue_grant_valid),
      .o_grant_node   (queue_grant_node),
      .o_grant_value  (queue_grant_value),
      .o_held         (queue_held),
      .o_parked       (queue_parked),
      .o_release_valid(queue_release_valid),
      .o_release_node (queue_release_node),
      .o_release_list (queue_release_saved)
  );

  // Release a queue under its group of now, which the hold unit keeps. The queue level
  // chooses the class from the group's mode and the queue's priority of now, and takes the
  // mode a cycle after the release, once the queue counts as on its way.
  assign queue_release_group = queue_release_saved[QLIST_W-1:CLASS_W];

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      queue_release1_valid_r <= 1'b0;
    end else begin
      queue_release1_valid_r <= queue_release_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_release1_node_r  <= queue_release_node;
    queue_release1_group_r <= queue_release_group;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: the pick

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_offer_done    <= 1'b0;
      o_offer_taken   <= 1'b0;
      o_offer_counted <= 1'b0;
      o_pick_valid    <= 1'b0;
    end else begin
      o_offer_done    <= stage4_offer_r;
      o_offer_taken   <= stage4_offer_r && queue_take;
      o_offer_counted <= stage4_offer_r && stage4_counted_r;
      o_pick_valid    <= queue_take;
    end
  end

  always_ff @(posedge i_clk) begin
    o_offer_port <= stage4_port_r;
    o_offer_left <= stage4_left_r;
    o_pick_queue <= queue_node;
    o_pick_port  <= stage4_port_r;
  end

  // Remember the group, port and colors of every pick until its result
  assign context_in.group = GROUP_W'(stage4_group_r);
  assign context_in.port = stage4_port_r;
  assign context_in.queue_green = queue_green;
  assign context_in.group_green = group_green;
  assign context_in.port_green = port_green;

  stm_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXT_DEPTH)
  ) u_context (
      .i_clk  (i_clk),
      .i_rst_n(clear_n),
      .i_push (queue_take),
      .i_data (context_in),
      .i_pop  (i_result_valid),
      .o_data (context_head),
      .o_empty(context_empty),
      .o_full (context_full),
      .o_count(context_count)
  );

  // ---------------------------------------------------------------------------
  // Shaping

  // Count cycles for the shapers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // Charge every result to the queue, and to the group and port of its pick
  assign charge_len = i_result_empty ? '0 : i_result_len;

  stm_sched_shape #(
      .NODES   (QUEUES),
      .TABLE_ID(TBL_QUEUE_SHAPE)
  ) u_queue_shape (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (i_restart),
      .o_init_done   (shape_init_done[0]),
      .i_now         (now_r),
      .i_color_node  (queue_node[QINDEX_W-1:0]),
      .o_color_green (queue_green),
      .i_look_valid  (1'b0),
      .i_look_node   ('0),
      .i_take_valid  (1'b0),
      .o_pickable    (queue_pickable),
      .i_charge_valid(i_result_valid),
      .i_charge_node (i_result_queue[QINDEX_W-1:0]),
      .i_charge_len  (charge_len),
      .i_charge_green(context_head.queue_green),
      .i_cfg_req     (i_cfg_req),
      .o_land_valid  (queue_land_valid),
      .o_land_node   (queue_land_node),
      .o_land_budget (queue_land_budget),
      .o_land_due    (queue_land_due),
      .o_eval_valid  (queue_eval_valid),
      .o_eval_node   (queue_eval_node),
      .o_eval_budget (queue_eval_budget),
      .o_eval_due    (queue_eval_due),
      .i_eval_ready  (queue_eval_ready),
      .o_green       (queue_green_all),
      .o_cfg_rsp     (shape_cfg_rsp[0])
  );

  stm_sched_shape #(
      .NODES   (GROUPS),
      .TABLE_ID(TBL_GROUP_SHAPE)
  ) u_group_shape (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (i_restart),
      .o_init_done   (shape_init_done[1]),
      .i_now         (now_r),
      .i_color_node  (stage4_group_r),
      .o_color_green (group_green),
      .i_look_valid  (1'b0),
      .i_look_node   ('0),
      .i_take_valid  (1'b0),
      .o_pickable    (group_pickable),
      .i_charge_valid(i_result_valid),
      .i_charge_node (context_head.group[GINDEX_W-1:0]),
      .i_charge_len  (charge_len),
      .i_charge_green(context_head.group_green),
      .i_cfg_req     (i_cfg_req),
      .o_land_valid  (group_land_valid),
      .o_land_node   (group_land_node),
      .o_land_budget (group_land_budget),
      .o_land_due    (group_land_due),
      .o_eval_valid  (group_eval_valid),
      .o_eval_node   (group_eval_node),
      .o_eval_budget (group_eval_budget),
      .o_eval_due    (group_eval_due),
      .i_eval_ready  (group_eval_ready),
      .o_green       (group_green_all),
      .o_cfg_rsp     (shape_cfg_rsp[1])
  );

  stm_sched_shape #(
      .NODES   (PORTS),
      .TABLE_ID(TBL_PORT_SHAPE),
      .GATE    (1'b1)
  ) u_port_shape (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (i_restart),
      .o_init_done   (shape_init_done[2]),
      .i_now         (now_r),
      .i_color_node  (stage4_port_r[PINDEX_W-1:0]),
      .o_color_green (port_green),
      .i_look_valid  (group_look_valid),
      .i_look_node   (offer_port_r[PINDEX_W-1:0]),
      .i_take_valid  (queue_take),
      .o_pickable    (port_pickable),
      .i_charge_valid(i_result_valid),
      .i_charge_node (context_head.port[PINDEX_W-1:0]),
      .i_charge_len  (charge_len),
      .i_charge_green(context_head.port_green),
      .i_cfg_req     (i_cfg_req),
      .o_land_valid  (port_land_valid),
      .o_land_node   (port_land_node),
      .o_land_budget (port_land_budget),
      .o_land_due    (port_land_due),
      .o_eval_valid  (port_eval_valid),
      .o_eval_node   (port_eval_node),
      .o_eval_budget (port_eval_budget),
      .o_eval_due    (port_eval_due),
      .i_eval_ready  (1'b1),
      .o_green       (port_green_all),
      .o_cfg_rsp     (shape_cfg_rsp[2])
  );

  // ---------------------------------------------------------------------------
  // Config decision in stage 4

  always_comb begin
    cfg_queue_table = (cfg_r.table_id == TBL_QUEUE_SCHED);
    cfg_group_table = (cfg_r.table_id == TBL_GROUP_SCHED);
    cfg_port_table = (cfg_r.table_id == TBL_PORT_SCHED);
    cfg_layout_table = (cfg_r.table_id == TBL_LAYOUT_GRP);
    cfg_queue = cfg_r.index[QINDEX_W-1:0];
    cfg_group = cfg_r.index[GINDEX_W-1:0];
    cfg_port = cfg_r.index[PINDEX_W-1:0];
    cfg_index_ok = cfg_queue_table ? (int'(cfg_r.index) < QUEUES) :
        (cfg_group_table || cfg_layout_table) ? (int'(cfg_r.index) < GROUPS) :
        (int'(cfg_r.index) < PORTS);

    cfg_prio = cfg_queue_table ? cfg_r.data[PRIO_W-1:0] : cfg_r.data[16+:PRIO_W];
    cfg_quantum = cfg_queue_table ? cfg_r.data[16+:QUANTUM_W] : cfg_r.data[32+:QUANTUM_W];

    cfg_queue_in_flight = queue_listed[cfg_queue] ||
        (notice1_valid_r && notice1_queue_r[QINDEX_W-1:0] == cfg_queue) ||
        (notice_valid_r && notice_queue_r[QINDEX_W-1:0] == cfg_queue);
    // Compare each arrival with the written node, which is shallower than marking the
    // arriving groups in a vector
    cfg_group_in_flight = group_listed[cfg_group];
    cfg_port_in_flight = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_port_r[group][PINDEX_W-1:0] == cfg_port && group_listed[group]) begin
        cfg_port_in_flight = 1'b1;
      end
    end
    for (int source = 0; source < ARRIVING; source++) begin
      if (arriving_valid[source] && arriving_group[source] == cfg_group) begin
        cfg_group_in_flight = 1'b1;
      end
      if (arriving_valid[source] &&
          group_port_r[arriving_group[source]][PINDEX_W-1:0] == cfg_port) begin
        cfg_port_in_flight = 1'b1;
      end
    end

    // A group's queue lists can hold queues while the group is not listed, because a notice
    // is still on its way to the group level, the group is held, or a released queue is on its
    // way into the lists. A mode change walks them then too.
    cfg_group_queues_in_flight = cfg_group_in_flight || group_eligible[cfg_group] ||
        (queue_release1_valid_r && queue_release1_group_r == cfg_group) ||
        (notice_valid_r && notice_group_r[GINDEX_W-1:0] == cfg_group);
    for (int stage = 0; stage < NOTICE_DELAY; stage++) begin
      if (notice_delay_valid_r[stage] && notice_delay_group_r[stage] == cfg_group) begin
        cfg_group_queues_in_flight = 1'b1;
      end
    end

    // Take the group of the queue from the latest notice still on its way to the map
    cfg_queue_group = stage4_map_r;
    if (notice1_valid_r && notice1_queue_r[QINDEX_W-1:0] == cfg_queue) begin
      cfg_queue_group = notice1_group_r;
    end
    if (notice_valid_r && notice_queue_r[QINDEX_W-1:0] == cfg_queue) begin
      cfg_queue_group = notice_group_r;
    end


    // Walk the lists that hold children whose class or parent changes
    cfg_queue_walk = cfg_queue_table && cfg_prio != queue_cfg_prio && cfg_queue_in_flight;
    cfg_group_queue_walk = cfg_group_table && cfg_r.data[1:0] != group_mode_r[cfg_group] &&
        cfg_group_queues_in_flight;
    cfg_group_group_walk = cfg_group_table && cfg_group_in_flight &&
        (cfg_prio != stage4_gprio_r || cfg_r.data[8+:PORT_W] != group_port_r[cfg_group]);
    cfg_port_walk = cfg_port_table && cfg_r.data[1:0] != port_mode_r[cfg_port] &&
        cfg_port_in_flight;

    cfg_error = !cfg_index_ok;
    if (cfg_r.write && cfg_queue_table && cfg_index_ok) begin
      if (cfg_quantum < QUANTUM_W'(QUANTUM_MIN)) cfg_error = 1'b1;
    end
    if (cfg_r.write && cfg_group_table && cfg_index_ok) begin
      if (cfg_r.data[1:0] > 2'(ARB_SHAPED)) cfg_error = 1'b1;
      if (int'(cfg_r.data[8+:PORT_W]) >= PORTS) cfg_error = 1'b1;
      if (cfg_quantum < QUANTUM_W'(QUANTUM_MIN)) cfg_error = 1'b1;
    end
    if (cfg_r.write && cfg_port_table && cfg_index_ok) begin
      if (cfg_r.data[1:0] > 2'(ARB_SHAPED)) cfg_error = 1'b1;
    end
    if (cfg_r.write && cfg_layout_table && cfg_index_ok) begin
      if (int'(cfg_r.data[PORT_W-1:0]) >= PORTS || i_switch_busy) cfg_error = 1'b1;
    end

    // The group map stays as it is while a layout switch runs
    if (cfg_r.write && cfg_group_table && i_switch_busy &&
        cfg_r.data[8+:PORT_W] != group_port_r[cfg_group]) begin
      cfg_error = 1'b1;
    end
    if (cfg_r.write && walk_any &&
        (cfg_queue_walk || cfg_group_queue_walk || cfg_group_group_walk || cfg_port_walk)) begin
      cfg_error = 1'b1;
    end

    cfg_write_queue = stage4_cfg_r && cfg_r.write && cfg_queue_table && !cfg_error;
    cfg_write_group = stage4_cfg_r && cfg_r.write && cfg_group_table && !cfg_error;
    cfg_write_port = stage4_cfg_r && cfg_r.write && cfg_port_table && !cfg_error;
    cfg_write_layout = stage4_cfg_r && cfg_r.write && cfg_layout_table && !cfg_error;

    cfg_rd_data = '0;
    if (cfg_queue_table) begin
      cfg_rd_data[PRIO_W-1:0]    = queue_cfg_prio;
      cfg_rd_data[16+:QUANTUM_W] = queue_cfg_quantum;
    end else if (cfg_group_table) begin
      cfg_rd_data[1:0]           = group_mode_r[cfg_group];
      cfg_rd_data[8+:PORT_W]     = group_port_r[cfg_group];
      cfg_rd_data[16+:PRIO_W]    = stage4_gprio_r;
      cfg_rd_data[32+:QUANTUM_W] = stage4_gquantum_r;
    end else if (cfg_layout_table) begin
      cfg_rd_data[PORT_W-1:0] = layout_port_r[cfg_group];
    end else begin
      cfg_rd_data[1:0] = port_mode_r[cfg_port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_cfg_rsp <= '0;
    end else begin
      level_cfg_rsp.ack   <= stage4_cfg_r;
      level_cfg_rsp.error <= stage4_cfg_r && cfg_error;
      level_cfg_rsp.data  <= (stage4_cfg_r && !cfg_r.write && !cfg_error) ? cfg_rd_data : '0;
    end
  end

  assign o_cfg_rsp = level_cfg_rsp | shape_cfg_rsp[0] | shape_cfg_rsp[1] | shape_cfg_rsp[2];

  // Start the walks of an accepted write
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      queue_walk_start_r <= 1'b0;
      group_walk_start_r <= 1'b0;
    end else begin
      queue_walk_start_r <= (cfg_write_queue && cfg_queue_walk) ||
          (cfg_write_group && cfg_group_queue_walk) ||
          (regroup1_valid_r && regroup_listed && map_group != regroup_group_r) ||
          regroup_late_walk;
      group_walk_start_r <= (cfg_write_group && cfg_group_group_walk) ||
          (cfg_write_port && cfg_port_walk) || switch_walk;
    end
  end

  // Keep the walked group for the whole walk, because walked queues go back under it
  always_ff @(posedge i_clk) begin
    if (regroup1_valid_r) begin
      queue_walk_parent_r <= QPARENT_W'(map_group[GINDEX_W-1:0]);
    end else if (cfg_write_group && cfg_group_queue_walk) begin
      queue_walk_parent_r <= QPARENT_W'(cfg_group);
    end else if (cfg_write_queue && cfg_queue_walk) begin
      queue_walk_parent_r <= QPARENT_W'(cfg_queue_group[GINDEX_W-1:0]);
    end
  end

  // Walk the group's old port when it changes port
  always_ff @(posedge i_clk) begin
    if (switch_walk) begin
      group_walk_parent_r <= GPARENT_W'(switch_next);
    end else if (cfg_write_port) begin
      group_walk_parent_r <= GPARENT_W'(cfg_port);
    end else begin
      group_walk_parent_r <= GPARENT_W'(group_port_r[cfg_group][PINDEX_W-1:0]);
    end
  end

  // Push a walked node under its parent and mode of now, a queue that changes group under
  // its new group
  always_comb begin
    group_walk_to = GPARENT_W'(group_port_r[group_walk_node[GINDEX_W-1:0]][PINDEX_W-1:0]);
    group_walk_to_mode = port_mode_r[group_port_r[group_walk_node[GINDEX_W-1:0]][PINDEX_W-1:0]];

    queue_walk_moved = queue_walk_pop && regroup_active_r &&
        (queue_walk_node[QINDEX_W-1:0] == regroup_queue_r);
    queue_walk_to = queue_walk_moved ? QPARENT_W'(regroup_group_r[GINDEX_W-1:0]) :
        queue_walk_parent_r;
    queue_walk_to_mode = group_mode_r[queue_walk_to[GINDEX_W-1:0]];
  end

  assign walk_any = group_walk_busy || queue_walk_busy || group_walk_start_r ||
      queue_walk_start_r || regroup0_valid_r || regroup1_valid_r || regroup_active_r ||
      switch_moving_r;

  // ---------------------------------------------------------------------------
  // Layout switch

  // Compare the shadow group map with the one in force
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_switch_scan_done <= 1'b0;
      o_switch_ports     <= '0;
    end else begin
      o_switch_scan_done <= i_switch_scan;
      if (i_switch_scan) begin
        o_switch_ports <= '0;
        for (int group = 0; group < GROUPS; group++) begin
          if (layout_port_r[group] != group_port_r[group]) begin
            o_switch_ports[group_port_r[group][PINDEX_W-1:0]]  <= 1'b1;
            o_switch_ports[layout_port_r[group][PINDEX_W-1:0]] <= 1'b1;
          end
        end
      end
    end
  end

  // Install the shadow map, then walk every port that a group left, one after another
  always_comb begin
    switch_next = '0;
    for (int port = PORTS - 1; port >= 0; port--) begin
      if (switch_left_r[port]) switch_next = PINDEX_W'(port);
    end
    switch_walk = switch_moving_r && (switch_left_r != '0) && !group_walk_busy &&
        !group_walk_start_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_left_r   <= '0;
      switch_moving_r <= 1'b0;
      o_switch_done   <= 1'b0;
    end else begin
      o_switch_done <= 1'b0;
      if (i_switch_install) begin
        switch_moving_r <= 1'b1;
        for (int group = 0; group < GROUPS; group++) begin
          if (layout_port_r[group] != group_port_r[group]) begin
            switch_left_r[group_port_r[group][PINDEX_W-1:0]] <= 1'b1;
          end
        end
      end else if (switch_walk) begin
        switch_left_r[switch_next] <= 1'b0;
      end else if (switch_moving_r && switch_left_r == '0 && !group_walk_busy &&
                   !group_walk_start_r) begin
        switch_moving_r <= 1'b0;
        o_switch_done   <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue-to-group map

  // Read for a group change in its second cycle, and for the config slot in stage 2
  assign map_rd_en = regroup0_valid_r || stage2_cfg_r || hook_read;
  assign map_rd_addr = regroup0_valid_r ? regroup_queue_r : hook_read ? hook_queue_r[0] : cfg_queue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_live_r <= '0;
    end else begin
      if (notice1_valid_r) map_live_r[notice1_queue_r[QINDEX_W-1:0]] <= 1'b0;
      if (regroup1_valid_r) map_live_r[regroup_queue_r] <= 1'b1;
    end
  end

  // Take a write of the read's own cycle, which the RAM read misses
  always_ff @(posedge i_clk) begin
    if (map_rd_en) begin
      map_live_sel_r <= map_live_r[map_rd_addr];
      map_fwd_r <= (notice1_valid_r && notice1_queue_r[QINDEX_W-1:0] == map_rd_addr) ||
          (notice_valid_r && notice_queue_r[QINDEX_W-1:0] == map_rd_addr);
      map_fwd_group_r <= (notice_valid_r && notice_queue_r[QINDEX_W-1:0] == map_rd_addr) ?
          notice_group_r : notice1_group_r;
    end
  end

  always_comb begin
    map_group = map_live_sel_r ? map_regroup_rd : map_notice_rd;
    if (map_fwd_r) map_group = map_fwd_group_r;
  end

  stm_ram_queued #(
      .DEPTH(QUEUES),
      .WIDTH(GROUP_W),
      .QUEUE_DEPTH(16),
      .HOLD_LEVEL(4)
  ) u_map_notice (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(map_init_done[0]),
      .i_rd_en(map_rd_en),
      .i_rd_addr(map_rd_addr),
      .o_rd_data(map_notice_rd),
      .i_wr_en(notice1_valid_r),
      .i_wr_addr(notice1_queue_r[QINDEX_W-1:0]),
      .i_wr_data(notice1_group_r),
      .o_wr_ready(map_ready[0]),
      .o_level(map_level[0]),
      .o_hold(map_hold[0])
  );

  stm_ram_queued #(
      .DEPTH  (QUEUES),
      .WIDTH  (GROUP_W),
      .LEVEL_W(5)
  ) u_map_regroup (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(map_init_done[1]),
      .i_rd_en(map_rd_en),
      .i_rd_addr(map_rd_addr),
      .o_rd_data(map_regroup_rd),
      .i_wr_en(regroup1_valid_r),
      .i_wr_addr(regroup_queue_r),
      .i_wr_data(regroup_group_r),
      .o_wr_ready(map_ready[1]),
      .o_level(map_level[1]),
      .o_hold(map_hold[1])
  );

  // ---------------------------------------------------------------------------
  // Group changes

  // Take a change only while no walk runs and no config access is under way
  assign o_regroup_ready = init_done_r && !walk_any && !cfg_busy && !cfg_pending_r &&
      !move_old_r && !move_new_r && (hook_valid_r == '0) && !hook_move_valid_r &&
      !queue_move_busy;
  assign regroup_take = i_regroup_valid && o_regroup_ready;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      regroup0_valid_r <= 1'b0;
      regroup1_valid_r <= 1'b0;
    end else begin
      regroup0_valid_r <= regroup_take;
      regroup1_valid_r <= regroup0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (regroup_take) begin
      regroup_queue_r <= i_regroup_queue[QINDEX_W-1:0];
      regroup_group_r <= i_regroup_group;
    end
    if (regroup1_valid_r) regroup_old_r <= map_group;
  end

  // A notice of the cycle of the change counts under the old group
  assign regroup_listed = queue_listed[regroup_queue_r] ||
      (notice1_valid_r && notice1_queue_r[QINDEX_W-1:0] == regroup_queue_r);

  // Give a held queue its new group in the hold unit, which releases it there, and probe its
  // backlog to move it between the group counts. A release of the change's own cycle went out
  // under the old group, so that queue is walked instead, a cycle late.
  assign regroup_held = regroup1_valid_r && !regroup_listed && map_group != regroup_group_r &&
      queue_held[regroup_queue_r];
  assign queue_move_valid = regroup_held;
  assign regroup_late_walk = regroup_probe_wait_r && !regroup_probe_sent_r &&
      queue_release1_valid_r && queue_release1_node_r == regroup_queue_r;

  // A listed queue can leave its list for want of grant before the walk reaches it. Hold it
  // under its new group then, and probe it once the walk has ended.
  assign regroup_walk_wait = regroup_walk_wait_r ||
      (regroup1_valid_r && regroup_listed && map_group != regroup_group_r);
  assign regroup_late_hold = regroup_walk_wait && queue_hold_valid &&
      queue_hold_node[QINDEX_W-1:0] == regroup_queue_r;
  assign queue_hold_to = regroup_late_hold ?
      QLIST_W'({regroup_group_r[GINDEX_W-1:0], queue_hold_list[CLASS_W-1:0]}) : queue_hold_list;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      regroup_walk_wait_r <= 1'b0;
    end else if (regroup_walk_wait && !queue_walk_moved && !regroup_late_hold && regroup_active_r) begin
      regroup_walk_wait_r <= 1'b1;
    end else begin
      regroup_walk_wait_r <= regroup_late_walk;
    end
  end

  // Count the queue's notices after the change, which its new group has already counted
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      regroup_active_r <= 1'b0;
      regroup_post_r   <= '0;
    end else begin
      if (regroup_take) begin
        regroup_active_r <= 1'b1;
        regroup_post_r   <= '0;
      end else if (regroup_active_r && !regroup0_valid_r && !regroup1_valid_r &&
                   !queue_walk_start_r && !queue_walk_busy && !regroup_probe_wait_r) begin
        regroup_active_r <= 1'b0;
      end
      if (regroup_active_r && !regroup0_valid_r && notice_valid_r &&
          notice_queue_r[QINDEX_W-1:0] == regroup_queue_r) begin
        regroup_post_r <= regroup_post_r + 1'b1;
      end
    end
  end

  // Probe a held queue in a look slot that no walk and no config access takes. The queue can
  // be released into its new group before the probe and picked there, and those picks are
  // counted, because the new group's pick count has them.
  assign regroup_probe = regroup_probe_wait_r && !regroup_probe_sent_r && !regroup_late_walk &&
      !stage2_cfg_r && !queue_walk_busy && !queue_walk_start_r;
  assign regroup_probe_done = queue_probe_done && regroup_probe_sent_r;
  assign hook_probe_done = queue_probe_done && !regroup_probe_sent_r;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      regroup_probe_wait_r <= 1'b0;
      regroup_probe_sent_r <= 1'b0;
      regroup_picks_r      <= '0;
    end else begin
      if (regroup_held || regroup_late_hold) begin
        regroup_probe_wait_r <= 1'b1;
      end else if (regroup_probe_done || regroup_late_walk) begin
        regroup_probe_wait_r <= 1'b0;
      end
      if (regroup_probe) begin
        regroup_probe_sent_r <= 1'b1;
      end else if (regroup_probe_done) begin
        regroup_probe_sent_r <= 1'b0;
      end
      if (regroup_held || regroup_late_hold) begin
        regroup_picks_r <= '0;
      end else if (queue_take && queue_node[QINDEX_W-1:0] == regroup_queue_r) begin
        regroup_picks_r <= regroup_picks_r + 1'b1;
      end
    end
  end

  // Move the queue's backlog from its old group to the new one when the walk moves the queue
  // or the probe reads a held one
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      move_old_r <= 1'b0;
      move_new_r <= 1'b0;
    end else begin
      if (((queue_walk_moved && queue_walk_backlog != regroup_post_r) ||
           (regroup_probe_done && queue_probe_backlog + regroup_picks_r != regroup_post_r)) &&
          !excluded_r[regroup_queue_r]) begin
        move_old_r <= 1'b1;
      end else if (move_old_r) begin
        move_old_r <= 1'b0;
        move_new_r <= 1'b1;
      end else begin
        move_new_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_walk_moved) move_count_r <= queue_walk_backlog - regroup_post_r;
    if (regroup_probe_done) begin
      move_count_r <= queue_probe_backlog + regroup_picks_r - regroup_post_r;
    end
  end

  // Tell the buffer manager while a group change would wait for a walk or a block
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      o_walk_busy <= 1'b0;
    end else begin
      o_walk_busy <= walk_any || (hook_valid_r != '0) || hook_move_valid_r;
    end
  end

  // Tell the buffer manager while a group change would wait for a walk. A layout switch
  // counts from its start, because it installs and walks later without a table access.
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      o_walk_running <= 1'b0;
    end else begin
      o_walk_running <= walk_any || i_switch_busy;
    end
  end

  // Pause notices while a count queue fills or a walk runs
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      notice_ready_r <= 1'b0;
    end else begin
      notice_ready_r <= init_done_r && !group_arrive_hold && !queue_arrive_hold &&
          !map_hold[0] && !walk_any;
    end
  end

  assign o_notice_ready = notice_ready_r;

  // ---------------------------------------------------------------------------
  // Blocked queues

  // A queue pick that found its queue empty or blocked returns its group pick
  assign queue_late = queue_decide_live && !queue_take;

  // Take a block or release in order. A blocked queue is picked no more at once, and its
  // group stops counting its notices. Its backlog leaves the group's count when its probe
  // reads it, less the notices that came after the block and plus the descriptors that
  // left without a pick meanwhile, which the group's count did not follow.
  assign hook_push = i_block_valid;
  assign hook_pop = hook_probe_done;
  assign hook_fill = (HOOK_W + 1)'($countones(hook_valid_r));

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      hook_valid_r <= '0;
    end else begin
      for (int slot = 0; slot < HOOK_SLOTS; slot++) begin
        logic [HOOK_SLOTS:0] valid_next;
        valid_next = {1'b0, hook_valid_r};
        if (hook_pop) valid_next = valid_next >> 1;
        if (hook_push) valid_next[hook_fill-(hook_pop?1 : 0)] = 1'b1;
        hook_valid_r[slot] <= valid_next[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < HOOK_SLOTS; slot++) begin
      int from;
      from = hook_pop ? slot + 1 : slot;
      if (from < HOOK_SLOTS) begin
        hook_queue_r[slot] <= hook_queue_r[from];
        hook_set_r[slot] <= hook_set_r[from];
        hook_notices_r[slot] <= hook_notices_r[from] +
            COUNT_W'(notice_valid_r && notice_queue_r[QINDEX_W-1:0] == hook_queue_r[from]);
        hook_unpicks_r[slot] <= hook_unpicks_r[from] +
            COUNT_W'(i_unpick_valid && i_unpick_queue[QINDEX_W-1:0] == hook_queue_r[from]);
      end
      if (hook_push && int'(hook_fill) - int'(hook_pop) == slot) begin
        hook_queue_r[slot] <= i_block_queue[QINDEX_W-1:0];
        hook_set_r[slot] <= i_block_set;
        hook_notices_r[slot] <= '0;
        hook_unpicks_r[slot] <= COUNT_W'(i_unpick_valid && i_unpick_queue == i_block_queue);
      end
    end
  end

  // Read the queue's group in a free cycle of the map, then probe the queue's backlog in a
  // look slot that no walk and no config access takes
  assign hook_read = hook_valid_r[0] && !hook_read_r && !hook_group_valid_r && !walk_any &&
      !regroup0_valid_r && !stage2_cfg_r && !cfg_inject;
  assign hook_probe = hook_group_valid_r && !hook_probe_sent_r && !stage2_cfg_r &&
      !queue_walk_busy && !queue_walk_start_r;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      hook_read_r        <= 1'b0;
      hook_group_valid_r <= 1'b0;
      hook_probe_sent_r  <= 1'b0;
    end else begin
      hook_read_r <= hook_read;
      if (hook_read_r) begin
        hook_group_valid_r <= 1'b1;
      end else if (hook_pop) begin
        hook_group_valid_r <= 1'b0;
      end
      if (hook_probe) begin
        hook_probe_sent_r <= 1'b1;
      end else if (hook_pop) begin
        hook_probe_sent_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hook_read_r) hook_group_r <= map_group;
  end

  // Release the queue, give its group its backlog back, and list it again unless its shaper
  // holds it, which lists it when the hold ends
  assign release_now = hook_probe_done && !hook_set_r[0];
  assign relist_valid = release_now && (queue_probe_backlog != '0) &&
      !queue_listed[queue_probe_node[QINDEX_W-1:0]] &&
      !queue_held[queue_probe_node[QINDEX_W-1:0]] &&
      !(queue_arriving_valid[NOTICE] && queue_arriving_node[NOTICE] == queue_probe_node);
  assign relist_list = QLIST_W'({
    hook_group_r[GINDEX_W-1:0],
    class_of(
        group_mode_r[hook_group_r[GINDEX_W-1:0]],
        queue_probe_prio,
        queue_green_all[queue_probe_node[QINDEX_W-1:0]]
    )
  });

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      blocked_r  <= '0;
      excluded_r <= '0;
    end else begin
      if (release_now) begin
        blocked_r[hook_queue_r[0]]  <= 1'b0;
        excluded_r[hook_queue_r[0]] <= 1'b0;
      end
      if (i_block_valid && i_block_set) begin
        blocked_r[i_block_queue[QINDEX_W-1:0]]  <= 1'b1;
        excluded_r[i_block_queue[QINDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  // A notice of a queue that its group does not count, unless released in this cycle
  assign notice_counted = notice_valid_r && !(excluded_r[notice_queue_r[QINDEX_W-1:0]] &&
      !(release_now && hook_queue_r[0] == notice_queue_r[QINDEX_W-1:0]));

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      hook_move_valid_r <= 1'b0;
    end else begin
      hook_move_valid_r <= hook_probe_done &&
          (hook_set_r[0] ? (queue_probe_backlog + hook_unpicks_r[0] != hook_notices_r[0]) :
                           (queue_probe_backlog != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    hook_move_group_r <= hook_group_r;
    hook_move_delta_r <= hook_set_r[0] ?
        hook_notices_r[0] - queue_probe_backlog - hook_unpicks_r[0] : queue_probe_backlog;
  end

  // Group and port settings


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_mode_r[group] <= 2'(ARB_DWRR);
        group_port_r[group] <= PORT_W'(group % PORTS);
      end
    end else if (i_switch_install) begin
      group_port_r <= layout_port_r;
    end else if (cfg_write_group) begin
      group_mode_r[cfg_group] <= cfg_r.data[1:0];
      group_port_r[cfg_group] <= cfg_r.data[8+:PORT_W];
    end
  end

  // Shadow group map, written with the map outside a switch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        layout_port_r[group] <= PORT_W'(group % PORTS);
      end
    end else if (cfg_write_layout || (cfg_write_group && !i_switch_busy)) begin
      layout_port_r[cfg_group] <= cfg_group_table ? cfg_r.data[8+:PORT_W] : cfg_r.data[PORT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_mode_r <= {PORTS{2'(ARB_DWRR)}};
    end else if (cfg_write_port) begin
      port_mode_r[cfg_port] <= cfg_r.data[1:0];
    end
  end

  // Parents in shaped mode, whose rotated children change class with their color
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_shaped[group] = (group_mode_r[group] == 2'(ARB_SHAPED));
    end
    for (int port = 0; port < PORTS; port++) begin
      port_shaped[port] = (port_mode_r[port] == 2'(ARB_SHAPED));
    end
  end

  // Ports whose lists hold a group, and the class each port serves next. The choice is a
  // cycle old when an offer uses it, to keep the list flags off the offer's list read.
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      o_port_backlog <= '0;
      port_class_r   <= '0;
      port_next_class_r <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        o_port_backlog[port] <= |group_classes(
            group_list_busy, PORT_W'(port)
        ) && port_pickable[port];
        port_class_r[port] <= lowest_class(group_classes(group_list_busy, PORT_W'(port)));
        port_next_class_r[port] <= next_class(group_classes(group_list_busy, PORT_W'(port)));
      end
    end
  end

  // Choose each group's class a cycle ahead too, to keep the group pick off the queue list read
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      group_class_r <= '0;
      group_next_class_r <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_class_r[group] <= lowest_class(queue_classes(queue_list_busy, GINDEX_W'(group)));
        group_next_class_r[group] <=
            next_class(queue_classes(queue_list_busy, GINDEX_W'(group)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions

  offer_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer_valid |-> ##6 o_offer_done);

  answer_has_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_offer_done |-> $past(
      i_offer_valid, 6
  ));

  cfg_slot_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage4_cfg_r |-> cfg_r.valid);

  taken_means_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_offer_taken == o_pick_valid);

  pick_has_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_take |-> stage4_offer_r);

  context_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_take |-> !context_full);

  result_has_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result_valid |-> !context_empty);

  notice_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_notice_valid |-> (int'(i_notice_queue) < QUEUES) && (int'(i_notice_group) < GROUPS));

  config_and_regroup_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cfg_inject && regroup_take) && !(hook_read && regroup_take));

  hooks_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_block_valid |-> int'(hook_fill) - int'(hook_pop) < HOOK_SLOTS);

  unpick_of_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unpick_valid |-> blocked_r[i_unpick_queue[QINDEX_W-1:0]] ||
                         (i_block_valid && i_block_set && i_block_queue == i_unpick_queue));

  probe_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hook_probe_done |-> hook_valid_r[0] && queue_probe_node[QINDEX_W-1:0] == hook_queue_r[0]);

  probes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(regroup_probe && hook_probe));

  moves_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hook_move_valid_r |-> !move_old_r && !move_new_r);

  walked_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_walk_pop |-> int'(group_walk_node) < GROUPS);

  install_after_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_switch_install |-> i_switch_busy && !switch_moving_r);

  group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_take |-> int'(group_node) < GROUPS);

  result_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> int'(i_result_queue) < QUEUES);

  offers_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_offer_valid || i_notice_valid) |-> init_done_r);

  held_not_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((queue_held & queue_listed) == '0) && ((group_held & group_listed) == '0));

  parked_not_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((queue_parked & queue_listed) == '0) && ((group_parked & group_listed) == '0));

  dormant_not_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (group_dormant_r & group_listed) == '0);

  map_writes_never_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&map_ready) && (int'(map_level[0]) < 16) && (int'(map_level[1]) < 16));

endmodule
