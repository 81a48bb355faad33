// Queue-level scheduler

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
    output logic                       o_init_done,
    // Enqueue notices
    input  logic                       i_notice_valid,
    input  logic         [QUEUE_W-1:0] i_notice_queue,
    input  logic         [GROUP_W-1:0] i_notice_group,
    // Port offers
    input  logic                       i_offer_valid,
    input  logic         [ PORT_W-1:0] i_offer_port,
    output logic                       o_offer_done,
    output logic                       o_offer_taken,
    output logic         [ PORT_W-1:0] o_offer_port,
    output logic         [  PORTS-1:0] o_port_backlog,
    // Picks and their results
    output logic                       o_pick_valid,
    output logic         [QUEUE_W-1:0] o_pick_queue,
    output logic         [ PORT_W-1:0] o_pick_port,
    input  logic                       i_result_valid,
    input  logic         [QUEUE_W-1:0] i_result_queue,
    input  logic         [  LEN_W-1:0] i_result_len,
    input  logic                       i_result_empty,
    // Config bus
    input  stm_cfg_req_t               i_cfg_req,
    output stm_cfg_rsp_t               o_cfg_rsp
);

  localparam int QINDEX_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;
  localparam int GINDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int PINDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int CLASS_W = $clog2(CLASSES);
  localparam int QLISTS = GROUPS * CLASSES;
  localparam int QLIST_W = GINDEX_W + CLASS_W;
  localparam int QCFG_W = PRIO_W + QUANTUM_W;
  localparam int QSTATE_W = COUNT_W + DEFICIT_W;
  localparam int GCOUNT_W = QINDEX_W + 1;

  typedef logic [DEFICIT_W-1:0] deficit_t;

  // Activation waiting for its list push
  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [GROUP_W-1:0] group;
    logic [CLASS_W-1:0] class_id;
  } activation_t;

  localparam int ACTIVATION_W = $bits(activation_t);
  localparam int ACTIVATION_DEPTH = 16;

  // Results keep arriving for the whole buffer manager pipeline after picks pause
  localparam int RESULT_QUEUE_DEPTH = 16;

  // Per-queue pick-side state
  typedef struct packed {
    logic [COUNT_W-1:0] picks;
    deficit_t           credit;
  } qstate_t;

  // Per-queue configuration
  typedef struct packed {
    logic [PRIO_W-1:0]    prio;
    logic [QUANTUM_W-1:0] quantum;
  } qcfg_t;

  // Initialization sweep
  logic            [             6:0]               ram_init_done;

  // Write queue levels. Notices cannot be paused, so the levels of the two notice count
  // RAMs go unused and queue_fits in each RAM catches an overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [             6:0]               ram_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             port_list_hold;
  logic                                             queue_list_hold;
  logic                                             pick_hold_r;
  logic                                             pick_hold;
  logic                                             init_done;
  logic                                             port_list_done;
  logic                                             queue_list_done;

  // Group and port state in flip-flops
  logic            [      QUEUES-1:0]               listed_r;
  logic            [      GROUPS-1:0][GCOUNT_W-1:0] group_count_r;
  logic            [      GROUPS-1:0]               on_port_list_r;
  logic            [      GROUPS-1:0][ CLASSES-1:0] class_busy_r;
  logic            [      GROUPS-1:0][         1:0] group_mode_r;
  logic            [      GROUPS-1:0][  PORT_W-1:0] group_port_r;
  logic            [       PORTS-1:0]               port_busy_r;
  logic                                             group_remove_r;
  logic            [    GINDEX_W-1:0]               group_remove_group_r;
  logic                                             port_update_pick_r;
  logic            [    PINDEX_W-1:0]               port_update_pick_list_r;
  logic            [LIST_COUNT_W-1:0]               port_update_pick_count_r;
  logic                                             port_update_act_r;
  logic            [    PINDEX_W-1:0]               port_update_act_list_r;

  // Notice pipeline
  logic                                             notice1_valid_r;
  logic            [     QUEUE_W-1:0]               notice1_queue_r;
  logic            [     GROUP_W-1:0]               notice1_group_r;
  logic            [     COUNT_W-1:0]               notice_enq_rd;
  logic            [      PRIO_W-1:0]               notice_prio_rd;
  logic            [     COUNT_W-1:0]               notice_enq_new;
  logic                                             notice_wr_last_r;
  logic            [     QUEUE_W-1:0]               notice_wr_queue_r;
  logic            [     COUNT_W-1:0]               notice_wr_count_r;
  logic                                             notice_activate;
  logic                                             notice1_listed_r;
  activation_t                                      notice_activation;

  // Activation pipeline
  activation_t                                      act_head;
  logic                                             act_empty;
  logic                                             act_pop;
  logic                                             act1_valid_r;
  activation_t                                      act1_r;
  logic            [      PORT_W-1:0]               act1_port_r;
  logic                                             act_group_push;

  // Result pipeline
  logic                                             result1_valid_r;
  logic            [     QUEUE_W-1:0]               result1_queue_r;
  deficit_t                                         result1_refund_r;
  deficit_t                                         refund_rd_a;
  deficit_t                                         refund_new;
  logic                                             refund_wr_last_r;
  logic            [     QUEUE_W-1:0]               refund_wr_queue_r;
  deficit_t                                         refund_wr_value_r;

  // Config slot
  logic                                             cfg_request;
  logic                                             cfg_pending_r;
  stm_cfg_req_t                                     cfg_r;
  logic                                             cfg_inject;
  logic                                             cfg_busy;

  // Offer pipeline
  logic                                             stage1_offer_r;
  logic                                             stage1_cfg_r;
  logic            [      PORT_W-1:0]               stage1_port_r;
  stm_list_state_t                                  port_look;
  logic                                             stage1_live;
  logic            [      NODE_W-1:0]               stage1_group;
  logic                                             stage1_stale;
  logic                                             stage1_pickable;
  logic            [     CLASS_W-1:0]               stage1_class;
  logic            [     QLIST_W-1:0]               stage1_list;

  logic                                             stage2_offer_r;
  logic                                             stage2_cfg_r;
  logic                                             stage2_live_r;
  logic            [      PORT_W-1:0]               stage2_port_r;
  logic            [    GINDEX_W-1:0]               stage2_group_r;
  logic            [     QLIST_W-1:0]               stage2_list_r;

  logic                                             stage3_offer_r;
  logic                                             stage3_cfg_r;
  logic                                             stage3_live_r;
  logic            [      PORT_W-1:0]               stage3_port_r;
  logic            [    GINDEX_W-1:0]               stage3_group_r;
  logic            [     QLIST_W-1:0]               stage3_list_r;
  stm_list_state_t                                  queue_look;
  stm_list_state_t                                  stage3_base;
  stm_list_state_t                                  stage3_state;
  logic            [      NODE_W-1:0]               stage3_queue;
  logic            [      NODE_W-1:0]               stage3_read_queue;
  logic            [      NODE_W-1:0]               stage3_look_head;
  logic            [      NODE_W-1:0]               stage4_next;
  logic                                             stage3_same;
  logic                                             stage3_follow;
  logic                                             stage3_pickable;

  logic                                             stage4_offer_r;
  logic                                             stage4_cfg_r;
  logic                                             stage4_live_r;
  logic            [      PORT_W-1:0]               stage4_port_r;
  logic            [    GINDEX_W-1:0]               stage4_group_r;
  logic            [     QLIST_W-1:0]               stage4_list_r;
  stm_list_state_t                                  stage4_state_r;
  logic            [      NODE_W-1:0]               stage4_queue_r;
  logic                                             stage4_follow_r;
  logic            [     COUNT_W-1:0]               follow_enq_r;
  deficit_t                                         follow_refund_r;
  qcfg_t                                            follow_qcfg_r;

  // Pick decision
  logic            [     COUNT_W-1:0]               pick_enq_rd;
  qstate_t                                          pick_qstate_rd;
  deficit_t                                         pick_refund_rd;
  qcfg_t                                            pick_qcfg_rd;
  qcfg_t                                            pick_qcfg;
  logic            [     COUNT_W-1:0]               pick_enq;
  qstate_t                                          pick_qstate;
  deficit_t                                         pick_refund;
  logic            [     COUNT_W-1:0]               pick_backlog;
  deficit_t                                         pick_estimate;
  deficit_t                                         pick_remaining;
  logic                                             pick_take;
  logic                                             pick_remove;
  logic                                             pick_rotate;
  qstate_t                                          pick_qstate_new;
  logic                                             qstate_wr_last_r;
  logic            [     QUEUE_W-1:0]               qstate_wr_queue_r;
  qstate_t                                          qstate_wr_value_r;
  logic                                             qstate_wr2_last_r;
  logic            [     QUEUE_W-1:0]               qstate_wr2_queue_r;
  qstate_t                                          qstate_wr2_value_r;

  // Config decision
  logic                                             cfg_queue_table;
  logic                                             cfg_group_table;
  logic                                             cfg_index_ok;
  logic                                             cfg_error;
  logic                                             cfg_write_queue;
  logic                                             cfg_write_group;
  logic            [    GINDEX_W-1:0]               cfg_group;
  logic            [     QUEUE_W-1:0]               cfg_queue;
  logic                                             cfg_queue_in_flight;
  logic                                             cfg_group_in_flight;
  qcfg_t                                            cfg_qcfg_new;
  logic            [            63:0]               cfg_rd_data;

  // List memories
  logic                                             port_new_pick_valid;
  logic            [    PINDEX_W-1:0]               port_new_pick_list;
  logic                                             port_new_act_valid;
  logic            [    PINDEX_W-1:0]               port_new_act_list;
  // Only the count of a new port list state is needed, for the port backlog flags
  /* verilator lint_off UNUSEDSIGNAL */
  stm_list_state_t                                  port_new_pick_state;
  stm_list_state_t                                  port_new_act_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             queue_new_pick_valid;
  logic            [     QLIST_W-1:0]               queue_new_pick_list;
  stm_list_state_t                                  queue_new_pick_state;
  logic                                             queue_new_act_valid;
  logic            [     QLIST_W-1:0]               queue_new_act_list;
  stm_list_state_t                                  queue_new_act_state;

  // Activation FIFO fill
  logic                                             activations_full;
  logic            [             4:0]               activations_count;

  // Lowest busy class of a group
  function automatic logic [CLASS_W-1:0] lowest_class(input logic [CLASSES-1:0] busy);
    logic [CLASS_W-1:0] class_id;
    class_id = '0;
    for (int index = CLASSES - 1; index >= 0; index--) begin
      if (busy[index]) class_id = CLASS_W'(index);
    end
    return class_id;
  endfunction

  // Decline offers while a write queue behind the picks fills. Results follow the picks, so
  // the refund queues count here although results cannot be paused themselves.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_hold_r <= 1'b0;
    end else begin
      pick_hold_r <= ram_hold[3] || ram_hold[4] || ram_hold[5];
    end
  end

  assign pick_hold = pick_hold_r || queue_list_hold || port_list_hold;

  // Wait for every RAM sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= (&ram_init_done) && port_list_done && queue_list_done;
    end
  end

  assign o_init_done = init_done;

  // ---------------------------------------------------------------------------
  // Notices

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice1_valid_r <= 1'b0;
    end else begin
      notice1_valid_r <= i_notice_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    notice1_queue_r <= i_notice_queue;
    notice1_group_r <= i_notice_group;
  end

  // Count the notice, taking the previous write of the same queue
  always_comb begin
    notice_enq_new = notice_enq_rd;
    if (notice_wr_last_r && notice_wr_queue_r == notice1_queue_r) begin
      notice_enq_new = notice_wr_count_r;
    end
    notice_enq_new = notice_enq_new + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_wr_last_r <= 1'b0;
    end else begin
      notice_wr_last_r <= notice1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    notice_wr_queue_r <= notice1_queue_r;
    notice_wr_count_r <= notice_enq_new;
  end

  // Activate a queue that is in no list yet
  // Look up the listed flag as the notice arrives, taking this cycle's updates of it
  always_ff @(posedge i_clk) begin
    notice1_listed_r <=
        (listed_r[i_notice_queue[QINDEX_W-1:0]] &&
         !(pick_take && pick_remove && stage4_queue_r == i_notice_queue)) ||
        (notice_activate && notice1_queue_r == i_notice_queue);
  end

  assign notice_activate = notice1_valid_r && !notice1_listed_r;

  always_comb begin
    notice_activation.queue_id = notice1_queue_r;
    notice_activation.group = notice1_group_r;
    notice_activation.class_id =
        (group_mode_r[notice1_group_r[GINDEX_W-1:0]] == 2'(ARB_SP)) ? notice_prio_rd : '0;
  end

  stm_sched_ram #(
      .DEPTH(QUEUES),
      .WIDTH(COUNT_W)
  ) u_enq_notice (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(ram_init_done[0]),
      .i_rd_en(i_notice_valid),
      .i_rd_addr(i_notice_queue[QINDEX_W-1:0]),
      .o_rd_data(notice_enq_rd),
      .i_wr_en(notice1_valid_r),
      .i_wr_addr(notice1_queue_r[QINDEX_W-1:0]),
      .i_wr_data(notice_enq_new),
      .o_hold(ram_hold[0])
  );

  stm_sched_ram #(
      .DEPTH(QUEUES),
      .WIDTH(COUNT_W)
  ) u_enq_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(ram_init_done[1]),
      .i_rd_en(stage3_live_r),
      .i_rd_addr(stage3_read_queue[QINDEX_W-1:0]),
      .o_rd_data(pick_enq_rd),
      .i_wr_en(notice1_valid_r),
      .i_wr_addr(notice1_queue_r[QINDEX_W-1:0]),
      .i_wr_data(notice_enq_new),
      .o_hold(ram_hold[1])
  );

  stm_sched_ram #(
      .DEPTH(QUEUES),
      .WIDTH(PRIO_W)
  ) u_prio (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(ram_init_done[2]),
      .i_rd_en(i_notice_valid),
      .i_rd_addr(i_notice_queue[QINDEX_W-1:0]),
      .o_rd_data(notice_prio_rd),
      .i_wr_en(cfg_write_queue),
      .i_wr_addr(cfg_queue[QINDEX_W-1:0]),
      .i_wr_data(cfg_qcfg_new.prio),
      .o_hold(ram_hold[2])
  );

  // ---------------------------------------------------------------------------
  // Activations

  stm_fifo #(
      .WIDTH(ACTIVATION_W),
      .DEPTH(ACTIVATION_DEPTH)
  ) u_activations (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (notice_activate),
      .i_data (notice_activation),
      .i_pop  (act_pop),
      .o_data (act_head),
      .o_empty(act_empty),
      .o_full (activations_full),
      .o_count(activations_count)
  );

  assign act_pop = !act_empty && init_done && !queue_list_hold && !port_list_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act1_valid_r <= 1'b0;
    end else begin
      act1_valid_r <= act_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    act1_r      <= act_head;
    act1_port_r <= group_port_r[act_head.group[GINDEX_W-1:0]];
  end

  // Put the group on its port list with its first listed queue
  assign act_group_push = act1_valid_r && !on_port_list_r[act1_r.group[GINDEX_W-1:0]];

  // ---------------------------------------------------------------------------
  // Results

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result1_valid_r  <= 1'b0;
      refund_wr_last_r <= 1'b0;
    end else begin
      result1_valid_r  <= i_result_valid;
      refund_wr_last_r <= result1_valid_r;
    end
  end

  // Return the unknown-length charge less the real length
  always_ff @(posedge i_clk) begin
    result1_queue_r <= i_result_queue;
    result1_refund_r <= i_result_empty ? DEFICIT_W'(UNKNOWN_LEN)
                                       : DEFICIT_W'(UNKNOWN_LEN) - DEFICIT_W'(i_result_len);
    refund_wr_queue_r <= result1_queue_r;
    refund_wr_value_r <= refund_new;
  end

  always_comb begin
    refund_new = refund_rd_a;
    if (refund_wr_last_r && refund_wr_queue_r == result1_queue_r) begin
      refund_new = refund_wr_value_r;
    end
    refund_new = refund_new + result1_refund_r;
  end

  stm_sched_ram #(
      .DEPTH(QUEUES),
      .WIDTH(DEFICIT_W),
      .QUEUE_DEPTH(RESULT_QUEUE_DEPTH),
      .HOLD_LEVEL(4)
  ) u_refund_result (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(ram_init_done[3]),
      .i_rd_en(i_result_valid),
      .i_rd_addr(i_result_queue[QINDEX_W-1:0]),
      .o_rd_data(refund_rd_a),
      .i_wr_en(result1_valid_r),
      .i_wr_addr(result1_queue_r[QINDEX_W-1:0]),
      .i_wr_data(refund_new),
      .o_hold(ram_hold[3])
  );

  stm_sched_ram #(
      .DEPTH(QUEUES),
      .WIDTH(DEFICIT_W),
      .QUEUE_DEPTH(RESULT_QUEUE_DEPTH),
      .HOLD_LEVEL(4)
  ) u_refund_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(ram_init_done[4]),
      .i_rd_en(stage3_live_r),
      .i_rd_addr(stage3_read_queue[QINDEX_W-1:0]),
      .o_rd_data(pick_refund_rd),
      .i_wr_en(result1_valid_r),
      .i_wr_addr(result1_queue_r[QINDEX_W-1:0]),
      .i_wr_data(refund_new),
      .o_hold(ram_hold[4])
  );

  // ---------------------------------------------------------------------------
  // Config requests

  assign cfg_busy   = stage1_cfg_r || stage2_cfg_r || stage3_cfg_r || stage4_cfg_r;
  assign cfg_inject = cfg_pending_r && init_done && !cfg_busy && !ram_hold[2] && !ram_hold[6];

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
      (i_cfg_req.table_id == TBL_QUEUE_SCHED || i_cfg_req.table_id == TBL_GROUP_SCHED);

  always_ff @(posedge i_clk) begin
    if (cfg_request) begin
      cfg_r <= i_cfg_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: the port's head group

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_offer_r <= 1'b0;
      stage1_cfg_r   <= 1'b0;
    end else begin
      stage1_offer_r <= i_offer_valid;
      stage1_cfg_r   <= cfg_inject;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_port_r <= i_offer_port;
  end

  // Drop a group whose last queue emptied after its last turn
  always_comb begin
    stage1_live = stage1_offer_r && !stage1_cfg_r && !pick_hold && (port_look.count != '0);
    stage1_group = list_head(port_look.head, port_look.pop_lane);
    stage1_stale = (group_count_r[stage1_group[GINDEX_W-1:0]] == '0);
    stage1_pickable = stage1_live && !stage1_stale &&
                      (class_busy_r[stage1_group[GINDEX_W-1:0]] != '0);
    stage1_class = lowest_class(class_busy_r[stage1_group[GINDEX_W-1:0]]);
    stage1_list = {stage1_group[GINDEX_W-1:0], stage1_class};
  end

  stm_sched_list #(
      .LISTS (PORTS),
      .NODES (GROUPS),
      .LIST_W(PINDEX_W)
  ) u_port_lists (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(port_list_done),
      .o_hold(port_list_hold),
      .i_look_en(i_offer_valid),
      .i_look_list(i_offer_port[PINDEX_W-1:0]),
      .o_look_state(port_look),
      .i_pick_look(stage1_live),
      .i_pick_valid(stage1_live),
      .i_pick_list(stage1_port_r[PINDEX_W-1:0]),
      .i_pick_state(port_look),
      .i_pick_pop(1'b1),
      .i_pick_push(!stage1_stale),
      .i_pick_node(stage1_group),
      .i_act_look(act_pop),
      .i_act_look_list(group_port_r[act_head.group[GINDEX_W-1:0]][PINDEX_W-1:0]),
      .i_act_valid(act_group_push),
      .i_act_list(act1_port_r[PINDEX_W-1:0]),
      .i_act_node(NODE_W'(act1_r.group)),
      .o_new_pick_valid(port_new_pick_valid),
      .o_new_pick_list(port_new_pick_list),
      .o_new_pick_state(port_new_pick_state),
      .o_new_act_valid(port_new_act_valid),
      .o_new_act_list(port_new_act_list),
      .o_new_act_state(port_new_act_state)
  );

  // ---------------------------------------------------------------------------
  // Stage 2: look up the chosen class list

  // Register the class choice before the queue list read, because the port list state that
  // chooses it arrives late in stage 1. A class emptied meanwhile is caught in stage 3.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_offer_r <= 1'b0;
      stage2_cfg_r   <= 1'b0;
      stage2_live_r  <= 1'b0;
    end else begin
      stage2_offer_r <= stage1_offer_r;
      stage2_cfg_r   <= stage1_cfg_r;
      stage2_live_r  <= stage1_pickable;
    end
  end

  always_ff @(posedge i_clk) begin
    stage2_port_r  <= stage1_port_r;
    stage2_group_r <= stage1_group[GINDEX_W-1:0];
    stage2_list_r  <= stage1_list;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: the group's head queue

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage3_offer_r <= 1'b0;
      stage3_cfg_r   <= 1'b0;
      stage3_live_r  <= 1'b0;
    end else begin
      stage3_offer_r <= stage2_offer_r;
      stage3_cfg_r   <= stage2_cfg_r;
      stage3_live_r  <= stage2_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage3_port_r  <= stage2_port_r;
    stage3_group_r <= stage2_group_r;
    stage3_list_r  <= stage2_list_r;
  end

  // Take the pick decided in this cycle, which closes the loop in one cycle
  always_comb begin
    stage3_base = queue_look;
    if (queue_new_act_valid && queue_new_act_list == stage3_list_r) begin
      stage3_base = queue_new_act_state;
    end
    stage3_state = stage3_base;
    if (queue_new_pick_valid && queue_new_pick_list == stage3_list_r) begin
      stage3_state = queue_new_pick_state;
    end
    stage3_queue = list_head(stage3_state.head, stage3_state.pop_lane);
  end

  // Read the queue RAMs without waiting for the decision. Behind a pick of the same list the
  // head is either that pick's queue again, whose state stage 4 forwards, or the next lane's
  // head, which is read here. Otherwise an activation changes the head only of an empty list.
  always_comb begin
    stage3_same = stage3_live_r && stage4_live_r && (stage4_list_r == stage3_list_r);
    stage4_next = stage4_state_r.head[stage4_state_r.pop_lane+1'b1];
    stage3_look_head = list_head(queue_look.head, queue_look.pop_lane);
    if (act1_valid_r && queue_new_act_list == stage3_list_r && queue_look.count == '0) begin
      stage3_look_head = act1_r.queue_id;
    end
    stage3_read_queue = stage3_same ? stage4_next : stage3_look_head;
    stage3_follow = stage3_same &&
        (!(pick_remove || pick_rotate) || stage4_state_r.count == LIST_COUNT_W'(1));

    // An activation merged into a list that its last queue just left becomes the head, which
    // was not read, so this offer makes no pick
    stage3_pickable = stage3_live_r && (stage3_state.count != '0) &&
        !(stage3_same && pick_remove && stage4_state_r.count == LIST_COUNT_W'(1));
  end

  stm_sched_list #(
      .LISTS (QLISTS),
      .NODES (QUEUES),
      .LIST_W(QLIST_W)
  ) u_queue_lists (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(queue_list_done),
      .o_hold(queue_list_hold),
      .i_look_en(stage2_live_r),
      .i_look_list(stage2_list_r),
      .o_look_state(queue_look),
      .i_pick_look(stage4_live_r),
      .i_pick_valid(stage4_live_r && (pick_remove || pick_rotate)),
      .i_pick_list(stage4_list_r),
      .i_pick_state(stage4_state_r),
      .i_pick_pop(1'b1),
      .i_pick_push(pick_rotate),
      .i_pick_node(stage4_queue_r),
      .i_act_look(act_pop),
      .i_act_look_list({act_head.group[GINDEX_W-1:0], act_head.class_id}),
      .i_act_valid(act1_valid_r),
      .i_act_list({act1_r.group[GINDEX_W-1:0], act1_r.class_id}),
      .i_act_node(act1_r.queue_id),
      .o_new_pick_valid(queue_new_pick_valid),
      .o_new_pick_list(queue_new_pick_list),
      .o_new_pick_state(queue_new_pick_state),
      .o_new_act_valid(queue_new_act_valid),
      .o_new_act_list(queue_new_act_list),
      .o_new_act_state(queue_new_act_state)
  );

  stm_sched_ram #(
      .DEPTH(QUEUES),
      .WIDTH(QSTATE_W),
      .SWEEP_VALUE(QSTATE_W'(QUANTUM_MIN))
  ) u_qstate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(ram_init_done[5]),
      .i_rd_en(stage3_live_r),
      .i_rd_addr(stage3_read_queue[QINDEX_W-1:0]),
      .o_rd_data(pick_qstate_rd),
      .i_wr_en(qstate_wr_last_r),
      .i_wr_addr(qstate_wr_queue_r[QINDEX_W-1:0]),
      .i_wr_data(qstate_wr_value_r),
      .o_hold(ram_hold[5])
  );

  // The config slot reads the table entry in the pick's place
  stm_sched_ram #(
      .DEPTH(QUEUES),
      .WIDTH(QCFG_W),
      .SWEEP_VALUE(QCFG_W'(QUANTUM_MIN))
  ) u_qcfg (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(ram_init_done[6]),
      .i_rd_en(stage3_live_r || stage3_cfg_r),
      .i_rd_addr(stage3_cfg_r ? cfg_r.index[QINDEX_W-1:0] : stage3_read_queue[QINDEX_W-1:0]),
      .o_rd_data(pick_qcfg_rd),
      .i_wr_en(cfg_write_queue),
      .i_wr_addr(cfg_queue[QINDEX_W-1:0]),
      .i_wr_data(cfg_qcfg_new),
      .o_hold(ram_hold[6])
  );

  // ---------------------------------------------------------------------------
  // Stage 4: decide the pick

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage4_offer_r <= 1'b0;
      stage4_cfg_r   <= 1'b0;
      stage4_live_r  <= 1'b0;
    end else begin
      stage4_offer_r <= stage3_offer_r;
      stage4_cfg_r   <= stage3_cfg_r;
      stage4_live_r  <= stage3_pickable;
    end
  end

  // Keep the values of this pick for a pick of the same queue in the next cycle
  always_ff @(posedge i_clk) begin
    stage4_follow_r <= stage3_follow;
    follow_enq_r    <= pick_enq;
    follow_refund_r <= pick_refund;
    follow_qcfg_r   <= pick_qcfg;
  end

  always_ff @(posedge i_clk) begin
    stage4_port_r  <= stage3_port_r;
    stage4_group_r <= stage3_group_r;
    stage4_list_r  <= stage3_list_r;
    stage4_state_r <= stage3_state;
    stage4_queue_r <= stage3_queue;
  end

  // Take writes that the RAM reads missed
  always_comb begin
    pick_enq = stage4_follow_r ? follow_enq_r : pick_enq_rd;
    if (notice_wr_last_r && notice_wr_queue_r == stage4_queue_r) begin
      pick_enq = notice_wr_count_r;
    end
    if (notice1_valid_r && notice1_queue_r == stage4_queue_r) begin
      pick_enq = notice_enq_new;
    end

    pick_qstate = pick_qstate_rd;
    if (qstate_wr2_last_r && qstate_wr2_queue_r == stage4_queue_r) begin
      pick_qstate = qstate_wr2_value_r;
    end
    if (qstate_wr_last_r && qstate_wr_queue_r == stage4_queue_r) begin
      pick_qstate = qstate_wr_value_r;
    end

    pick_qcfg   = stage4_follow_r ? follow_qcfg_r : pick_qcfg_rd;

    pick_refund = stage4_follow_r ? follow_refund_r : pick_refund_rd;
    if (refund_wr_last_r && refund_wr_queue_r == stage4_queue_r) begin
      pick_refund = refund_wr_value_r;
    end
  end

  // Stay at the head, rotate with a new quantum, or leave when emptied
  always_comb begin
    pick_take              = stage4_live_r;
    pick_backlog           = pick_enq - pick_qstate.picks;
    pick_estimate          = pick_qstate.credit + pick_refund;
    pick_remaining         = pick_estimate - DEFICIT_W'(UNKNOWN_LEN);
    pick_remove            = (pick_backlog == COUNT_W'(1));
    pick_rotate            = !pick_remove && ($signed(pick_remaining) <= 0);

    pick_qstate_new.picks  = pick_qstate.picks + 1'b1;
    pick_qstate_new.credit = pick_qstate.credit - DEFICIT_W'(UNKNOWN_LEN);
    if (pick_rotate || pick_remove) begin
      pick_qstate_new.credit = pick_qstate_new.credit + DEFICIT_W'(pick_qcfg.quantum);
    end
    // Forget unused deficit of an emptied queue, keep an overshoot
    if (pick_remove && $signed(pick_remaining) > 0) begin
      pick_qstate_new.credit = DEFICIT_W'(pick_qcfg.quantum) - pick_refund;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qstate_wr_last_r  <= 1'b0;
      qstate_wr2_last_r <= 1'b0;
    end else begin
      qstate_wr_last_r  <= pick_take;
      qstate_wr2_last_r <= qstate_wr_last_r;
    end
  end

  // Write the pick state one cycle late, to keep the decision away from the RAM. Stage 4
  // forwards the last two writes, because a read misses the write of its own cycle.
  always_ff @(posedge i_clk) begin
    qstate_wr_queue_r  <= stage4_queue_r;
    qstate_wr_value_r  <= pick_qstate_new;
    qstate_wr2_queue_r <= qstate_wr_queue_r;
    qstate_wr2_value_r <= qstate_wr_value_r;
  end

  // Answer the offer and send the pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_offer_done  <= 1'b0;
      o_offer_taken <= 1'b0;
      o_pick_valid  <= 1'b0;
    end else begin
      o_offer_done  <= stage4_offer_r;
      o_offer_taken <= stage4_offer_r && pick_take;
      o_pick_valid  <= pick_take;
    end
  end

  always_ff @(posedge i_clk) begin
    o_offer_port <= stage4_port_r;
    o_pick_queue <= stage4_queue_r;
    o_pick_port  <= stage4_port_r;
  end

  // ---------------------------------------------------------------------------
  // Config decision in stage 4

  always_comb begin
    cfg_queue_table = (cfg_r.table_id == TBL_QUEUE_SCHED);
    cfg_group_table = (cfg_r.table_id == TBL_GROUP_SCHED);
    cfg_queue = cfg_r.index[QUEUE_W-1:0];
    cfg_group = cfg_r.index[GINDEX_W-1:0];
    cfg_index_ok = cfg_queue_table ? (int'(cfg_r.index) < QUEUES) : (int'(cfg_r.index) < GROUPS);

    cfg_qcfg_new.prio = cfg_r.data[PRIO_W-1:0];
    cfg_qcfg_new.quantum = cfg_r.data[16+:QUANTUM_W];

    cfg_queue_in_flight = listed_r[cfg_r.index[QINDEX_W-1:0]] ||
                          (notice1_valid_r && notice1_queue_r == cfg_queue) ||
                          (i_notice_valid && i_notice_queue == cfg_queue);
    cfg_group_in_flight = (group_count_r[cfg_group] != '0) ||
                          (notice1_valid_r && notice1_group_r[GINDEX_W-1:0] == cfg_group) ||
                          (i_notice_valid && i_notice_group[GINDEX_W-1:0] == cfg_group);

    cfg_error = !cfg_index_ok;
    if (cfg_r.write && cfg_queue_table && cfg_index_ok) begin
      if (cfg_qcfg_new.quantum < QUANTUM_W'(QUANTUM_MIN)) cfg_error = 1'b1;
      if (cfg_qcfg_new.prio != pick_qcfg_rd.prio && cfg_queue_in_flight) cfg_error = 1'b1;
    end
    if (cfg_r.write && cfg_group_table && cfg_index_ok) begin
      if (cfg_r.data[1:0] > 2'(ARB_DWRR)) cfg_error = 1'b1;
      if (int'(cfg_r.data[8+:PORT_W]) >= PORTS) cfg_error = 1'b1;
      if (cfg_r.data[1:0] != group_mode_r[cfg_group] && cfg_group_in_flight) cfg_error = 1'b1;

      // Keep the port while the group is still listed there after its last queue emptied
      if (cfg_r.data[8+:PORT_W] != group_port_r[cfg_group] &&
          (cfg_group_in_flight || on_port_list_r[cfg_group])) begin
        cfg_error = 1'b1;
      end
    end

    cfg_write_queue = stage4_cfg_r && cfg_r.write && cfg_queue_table && !cfg_error;
    cfg_write_group = stage4_cfg_r && cfg_r.write && cfg_group_table && !cfg_error;

    cfg_rd_data = '0;
    if (cfg_queue_table) begin
      cfg_rd_data[PRIO_W-1:0]    = pick_qcfg_rd.prio;
      cfg_rd_data[16+:QUANTUM_W] = pick_qcfg_rd.quantum;
    end else begin
      cfg_rd_data[1:0]       = group_mode_r[cfg_group];
      cfg_rd_data[8+:PORT_W] = group_port_r[cfg_group];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cfg_rsp <= '0;
    end else begin
      o_cfg_rsp.ack   <= stage4_cfg_r;
      o_cfg_rsp.error <= stage4_cfg_r && cfg_error;
      o_cfg_rsp.data  <= (stage4_cfg_r && !cfg_r.write && !cfg_error) ? cfg_rd_data : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue, group and port flags

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r <= '0;
    end else begin
      if (pick_take && pick_remove) listed_r[stage4_queue_r[QINDEX_W-1:0]] <= 1'b0;
      if (notice_activate) listed_r[notice1_queue_r[QINDEX_W-1:0]] <= 1'b1;
    end
  end

  // Count a removal one cycle late, to keep the decision off the group counters. A group
  // that looks busy one cycle too long is dropped when its port next reaches it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_remove_r <= 1'b0;
    end else begin
      group_remove_r <= pick_take && pick_remove;
    end
  end

  always_ff @(posedge i_clk) begin
    group_remove_group_r <= stage4_group_r;
  end

  // Count listed queues per group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_count_r <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        if ((notice_activate && int'(notice1_group_r[GINDEX_W-1:0]) == group) &&
            !(group_remove_r && int'(group_remove_group_r) == group)) begin
          group_count_r[group] <= group_count_r[group] + 1'b1;
        end else if (!(notice_activate && int'(notice1_group_r[GINDEX_W-1:0]) == group) &&
                     (group_remove_r && int'(group_remove_group_r) == group)) begin
          group_count_r[group] <= group_count_r[group] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_port_list_r <= '0;
    end else begin
      if (stage1_live && stage1_stale) on_port_list_r[stage1_group[GINDEX_W-1:0]] <= 1'b0;
      if (act_group_push) on_port_list_r[act1_r.group[GINDEX_W-1:0]] <= 1'b1;
    end
  end

  // Register the port list updates, because the port list state comes late in stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_update_pick_r <= 1'b0;
      port_update_act_r  <= 1'b0;
    end else begin
      port_update_pick_r <= port_new_pick_valid;
      port_update_act_r  <= port_new_act_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    port_update_pick_list_r  <= port_new_pick_list;
    port_update_pick_count_r <= port_new_pick_state.count;
    port_update_act_list_r   <= port_new_act_list;
  end

  // Track which class lists and port lists hold nodes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_busy_r <= '0;
      port_busy_r  <= '0;
    end else begin
      if (queue_new_pick_valid) begin
        class_busy_r[queue_new_pick_list[QLIST_W-1:CLASS_W]][queue_new_pick_list[CLASS_W-1:0]] <=
            (queue_new_pick_state.count != '0);
      end
      if (queue_new_act_valid) begin
        class_busy_r[queue_new_act_list[QLIST_W-1:CLASS_W]][queue_new_act_list[CLASS_W-1:0]] <=
            1'b1;
      end
      if (port_update_pick_r) begin
        port_busy_r[port_update_pick_list_r] <= (port_update_pick_count_r != '0);
      end
      if (port_update_act_r) port_busy_r[port_update_act_list_r] <= 1'b1;
    end
  end

  assign o_port_backlog = port_busy_r;

  // Group table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_mode_r[group] <= 2'(ARB_DWRR);
        group_port_r[group] <= PORT_W'(group % PORTS);
      end
    end else if (cfg_write_group) begin
      group_mode_r[cfg_group] <= cfg_r.data[1:0];
      group_port_r[cfg_group] <= cfg_r.data[8+:PORT_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions

  no_empty_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_take |-> pick_backlog != '0);

  offer_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer_valid |-> ##5 o_offer_done);

  answer_has_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_offer_done |-> $past(
      i_offer_valid, 5
  ));

  read_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage3_pickable |-> stage3_queue == (stage3_follow ? stage4_queue_r : stage3_read_queue));

  cfg_slot_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage4_cfg_r |-> cfg_r.valid);

  taken_means_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_offer_taken == o_pick_valid);

  activations_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notice_activate |-> !activations_full);

  notice_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_notice_valid |-> (int'(i_notice_queue) < QUEUES) && (int'(i_notice_group) < GROUPS));

  result_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> int'(i_result_queue) < QUEUES);

  activation_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(activations_count) <= ACTIVATION_DEPTH);

  offers_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_offer_valid || i_notice_valid) |-> init_done);

`ifndef SYNTHESIS
  // Shadow of list membership, for the assertions only
  logic [QUEUES-1:0] in_list_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_list_r <= '0;
    end else begin
      if (pick_take && pick_remove) in_list_r[stage4_queue_r[QINDEX_W-1:0]] <= 1'b0;
      if (act1_valid_r) in_list_r[act1_r.queue_id[QINDEX_W-1:0]] <= 1'b1;
    end
  end

  activated_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act1_valid_r |-> !in_list_r[act1_r.queue_id[QINDEX_W-1:0]]);

  picked_from_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_take |-> in_list_r[stage4_queue_r[QINDEX_W-1:0]]);

  listed_has_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act1_valid_r |-> listed_r[act1_r.queue_id[QINDEX_W-1:0]]);
`endif

endmodule
