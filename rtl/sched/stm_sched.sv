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
  localparam int QLISTS = GROUPS * CLASSES;
  localparam int QLIST_W = $clog2(QLISTS);
  localparam int GLISTS = PORTS * CLASSES;
  localparam int GLIST_W = $clog2(GLISTS);
  localparam int QPARENT_W = (QLIST_W > CLASS_W) ? QLIST_W - CLASS_W : 1;
  localparam int GPARENT_W = (GLIST_W > CLASS_W) ? GLIST_W - CLASS_W : 1;

  // Group arrivals: notices, and picks that found no queue
  localparam int NOTICE = 0;
  localparam int RETURN = 1;
  localparam int GROUP_ARRIVALS = 2;

  // Picks whose results are outstanding, beyond the 16 that the result latency allows
  localparam int CONTEXT_DEPTH = 32;

  // Group of a pick, to charge its result
  typedef struct packed {logic [GROUP_W-1:0] group;} context_t;

  localparam int CONTEXT_W = $bits(context_t);

  // Init and holds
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

  // Level interfaces
  logic         [GROUP_ARRIVALS-1:0]                group_arrive_valid;
  logic         [GROUP_ARRIVALS-1:0][   NODE_W-1:0] group_arrive_node;
  logic         [GROUP_ARRIVALS-1:0][GPARENT_W-1:0] group_arrive_parent;
  logic         [GROUP_ARRIVALS-1:0][          1:0] group_arrive_mode;
  logic                                             group_look_valid;
  logic         [       GLIST_W-1:0]                group_look_list;
  // A group pick that finds no queue is returned through the queue level's miss
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                             group_miss;
  logic                                             group_remove;
  logic                                             queue_remove;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             group_take;
  logic         [        NODE_W-1:0]                group_node;
  logic         [        PRIO_W-1:0]                group_cfg_prio;
  logic         [     QUANTUM_W-1:0]                group_cfg_quantum;
  logic         [        GLISTS-1:0]                group_list_busy;
  logic         [        GROUPS-1:0]                group_listed;

  logic                                             queue_look_valid;
  logic         [       QLIST_W-1:0]                queue_look_list;
  logic                                             queue_miss;
  logic                                             queue_take;
  logic         [        NODE_W-1:0]                queue_node;
  logic         [        PRIO_W-1:0]                queue_cfg_prio;
  logic         [     QUANTUM_W-1:0]                queue_cfg_quantum;
  logic         [        QLISTS-1:0]                queue_list_busy;
  logic         [        QUEUES-1:0]                queue_listed;

  // Notices in flight
  logic                                             notice1_valid_r;
  logic         [       QUEUE_W-1:0]                notice1_queue_r;
  logic         [       GROUP_W-1:0]                notice1_group_r;
  logic                                             return1_valid_r;
  logic         [      GINDEX_W-1:0]                return1_group_r;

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
  logic         [       CLASS_W-1:0]                offer_class;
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

  // Config decision
  logic                                             cfg_queue_table;
  logic                                             cfg_group_table;
  logic                                             cfg_port_table;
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
  logic                                             cfg_port_in_flight;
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

  function automatic logic [CLASSES-1:0] queue_classes(input logic [QLISTS-1:0] busy,
                                                       input logic [GINDEX_W-1:0] group);
    logic [CLASSES-1:0] classes;
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      classes[class_id] = busy[QLIST_W'({group, CLASS_W'(class_id)})];
    end
    return classes;
  endfunction

  // Wait for both levels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= group_init_done && queue_init_done;
    end
  end

  assign o_init_done = init_done_r;
  assign pick_hold   = group_pick_hold || queue_pick_hold;

  // ---------------------------------------------------------------------------
  // Notices and returned group picks

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice1_valid_r <= 1'b0;
      return1_valid_r <= 1'b0;
    end else begin
      notice1_valid_r <= i_notice_valid;
      return1_valid_r <= queue_miss;
    end
  end

  always_ff @(posedge i_clk) begin
    notice1_queue_r <= i_notice_queue;
    notice1_group_r <= i_notice_group;
    return1_group_r <= stage3_group_r;
  end

  // Count a notice at its group, and return a group pick that found no queue
  always_comb begin
    group_arrive_valid[NOTICE] = i_notice_valid;
    group_arrive_node[NOTICE] = NODE_W'(i_notice_group);
    group_arrive_parent[NOTICE] =
        GPARENT_W'(group_port_r[i_notice_group[GINDEX_W-1:0]][PINDEX_W-1:0]);
    group_arrive_mode[NOTICE]   =
        port_mode_r[group_port_r[i_notice_group[GINDEX_W-1:0]][PINDEX_W-1:0]];

    group_arrive_valid[RETURN] = queue_miss;
    group_arrive_node[RETURN] = NODE_W'(stage3_group_r);
    group_arrive_parent[RETURN] = GPARENT_W'(group_port_r[stage3_group_r][PINDEX_W-1:0]);
    group_arrive_mode[RETURN] = port_mode_r[group_port_r[stage3_group_r][PINDEX_W-1:0]];
  end

  // ---------------------------------------------------------------------------
  // Config requests

  assign cfg_busy = stage1_cfg_r || stage2_cfg_r || stage3_cfg_r || stage4_cfg_r;
  assign cfg_inject = cfg_pending_r && init_done_r && !cfg_busy && !group_cfg_hold &&
      !queue_cfg_hold;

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
       i_cfg_req.table_id == TBL_PORT_SCHED);

  always_ff @(posedge i_clk) begin
    if (cfg_request) begin
      cfg_r <= i_cfg_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: the port's lowest busy class

  always_comb begin
    offer_class      = lowest_class(group_classes(group_list_busy, i_offer_port));
    group_look_valid = i_offer_valid && !cfg_inject && !pick_hold;
    group_look_list  = GLIST_W'({i_offer_port[PINDEX_W-1:0], offer_class});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_offer_r <= 1'b0;
      stage1_cfg_r   <= 1'b0;
      stage2_offer_r <= 1'b0;
      stage2_cfg_r   <= 1'b0;
      stage3_offer_r <= 1'b0;
      stage3_cfg_r   <= 1'b0;
      stage4_offer_r <= 1'b0;
      stage4_cfg_r   <= 1'b0;
    end else begin
      stage1_offer_r <= i_offer_valid;
      stage1_cfg_r   <= cfg_inject;
      stage2_offer_r <= stage1_offer_r;
      stage2_cfg_r   <= stage1_cfg_r;
      stage3_offer_r <= stage2_offer_r;
      stage3_cfg_r   <= stage2_cfg_r;
      stage4_offer_r <= stage3_offer_r;
      stage4_cfg_r   <= stage3_cfg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_port_r     <= i_offer_port;
    stage2_port_r     <= stage1_port_r;
    stage3_port_r     <= stage2_port_r;
    stage3_group_r    <= group_node[GINDEX_W-1:0];
    stage3_gprio_r    <= group_cfg_prio;
    stage3_gquantum_r <= group_cfg_quantum;
    stage4_port_r     <= stage3_port_r;
    stage4_group_r    <= stage3_group_r;
    stage4_gprio_r    <= stage3_gprio_r;
    stage4_gquantum_r <= stage3_gquantum_r;
  end

  // ---------------------------------------------------------------------------
  // Stages 1 and 2: the port's group

  stm_sched_level #(
      .LISTS   (GLISTS),
      .NODES   (GROUPS),
      .ARRIVALS(GROUP_ARRIVALS)
  ) u_groups (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(group_init_done),
      .o_pick_hold(group_pick_hold),
      .o_cfg_hold(group_cfg_hold),
      .i_arrive_valid(group_arrive_valid),
      .i_arrive_node(group_arrive_node),
      .i_arrive_parent(group_arrive_parent),
      .i_arrive_mode(group_arrive_mode),
      .i_look_valid(group_look_valid),
      .i_look_list(group_look_list),
      .o_miss(group_miss),
      .o_take(group_take),
      .o_take_node(group_node),
      .o_take_remove(group_remove),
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
      .o_listed(group_listed)
  );

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: the group's queue

  // Choose the class from the group of stage 2, which is a register. A class emptied by a pick
  // still in flight makes the queue level miss, and the group pick is returned.
  always_comb begin
    queue_look_valid = group_take;
    queue_look_list = QLIST_W'({
      group_node[GINDEX_W-1:0],
      lowest_class(queue_classes(queue_list_busy, group_node[GINDEX_W-1:0]))
    });
  end

  stm_sched_level #(
      .LISTS   (QLISTS),
      .NODES   (QUEUES),
      .ARRIVALS(1)
  ) u_queues (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(queue_init_done),
      .o_pick_hold(queue_pick_hold),
      .o_cfg_hold(queue_cfg_hold),
      .i_arrive_valid(i_notice_valid),
      .i_arrive_node(NODE_W'(i_notice_queue)),
      .i_arrive_parent(QPARENT_W'(i_notice_group[GINDEX_W-1:0])),
      .i_arrive_mode(group_mode_r[i_notice_group[GINDEX_W-1:0]]),
      .i_look_valid(queue_look_valid),
      .i_look_list(queue_look_list),
      .o_miss(queue_miss),
      .o_take(queue_take),
      .o_take_node(queue_node),
      .o_take_remove(queue_remove),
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
      .o_listed(queue_listed)
  );

  // ---------------------------------------------------------------------------
  // Stage 5: the pick

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_offer_done  <= 1'b0;
      o_offer_taken <= 1'b0;
      o_pick_valid  <= 1'b0;
    end else begin
      o_offer_done  <= stage4_offer_r;
      o_offer_taken <= stage4_offer_r && queue_take;
      o_pick_valid  <= queue_take;
    end
  end

  always_ff @(posedge i_clk) begin
    o_offer_port <= stage4_port_r;
    o_pick_queue <= queue_node;
    o_pick_port  <= stage4_port_r;
  end

  // Remember the group of every pick until its result
  assign context_in.group = GROUP_W'(stage4_group_r);

  stm_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXT_DEPTH)
  ) u_context (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_take),
      .i_data (context_in),
      .i_pop  (i_result_valid),
      .o_data (context_head),
      .o_empty(context_empty),
      .o_full (context_full),
      .o_count(context_count)
  );

  // ---------------------------------------------------------------------------
  // Config decision in stage 4

  always_comb begin
    cfg_queue_table = (cfg_r.table_id == TBL_QUEUE_SCHED);
    cfg_group_table = (cfg_r.table_id == TBL_GROUP_SCHED);
    cfg_port_table = (cfg_r.table_id == TBL_PORT_SCHED);
    cfg_queue = cfg_r.index[QINDEX_W-1:0];
    cfg_group = cfg_r.index[GINDEX_W-1:0];
    cfg_port = cfg_r.index[PINDEX_W-1:0];
    cfg_index_ok = cfg_queue_table ? (int'(cfg_r.index) < QUEUES) :
        cfg_group_table ? (int'(cfg_r.index) < GROUPS) : (int'(cfg_r.index) < PORTS);

    cfg_prio = cfg_queue_table ? cfg_r.data[PRIO_W-1:0] : cfg_r.data[16+:PRIO_W];
    cfg_quantum = cfg_queue_table ? cfg_r.data[16+:QUANTUM_W] : cfg_r.data[32+:QUANTUM_W];

    cfg_queue_in_flight = queue_listed[cfg_queue] ||
        (notice1_valid_r && notice1_queue_r[QINDEX_W-1:0] == cfg_queue) ||
        (i_notice_valid && i_notice_queue[QINDEX_W-1:0] == cfg_queue);
    cfg_group_in_flight = group_listed[cfg_group] ||
        (notice1_valid_r && notice1_group_r[GINDEX_W-1:0] == cfg_group) ||
        (i_notice_valid && i_notice_group[GINDEX_W-1:0] == cfg_group) ||
        (return1_valid_r && return1_group_r == cfg_group) ||
        (queue_miss && stage3_group_r == cfg_group);
    cfg_port_in_flight = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_port_r[group][PINDEX_W-1:0] == cfg_port &&
          (group_listed[group] ||
           (notice1_valid_r && int'(notice1_group_r[GINDEX_W-1:0]) == group) ||
           (i_notice_valid && int'(i_notice_group[GINDEX_W-1:0]) == group) ||
           (return1_valid_r && int'(return1_group_r) == group) ||
           (queue_miss && int'(stage3_group_r) == group))) begin
        cfg_port_in_flight = 1'b1;
      end
    end

    cfg_error = !cfg_index_ok;
    if (cfg_r.write && cfg_queue_table && cfg_index_ok) begin
      if (cfg_quantum < QUANTUM_W'(QUANTUM_MIN)) cfg_error = 1'b1;
      if (cfg_prio != queue_cfg_prio && cfg_queue_in_flight) cfg_error = 1'b1;
    end
    if (cfg_r.write && cfg_group_table && cfg_index_ok) begin
      if (cfg_r.data[1:0] > 2'(ARB_SHAPED)) cfg_error = 1'b1;
      if (int'(cfg_r.data[8+:PORT_W]) >= PORTS) cfg_error = 1'b1;
      if (cfg_quantum < QUANTUM_W'(QUANTUM_MIN)) cfg_error = 1'b1;
      if (cfg_group_in_flight &&
          (cfg_r.data[1:0] != group_mode_r[cfg_group] ||
           cfg_r.data[8+:PORT_W] != group_port_r[cfg_group] || cfg_prio != stage4_gprio_r)) begin
        cfg_error = 1'b1;
      end
    end
    if (cfg_r.write && cfg_port_table && cfg_index_ok) begin
      if (cfg_r.data[1:0] > 2'(ARB_SHAPED)) cfg_error = 1'b1;
      if (cfg_r.data[1:0] != port_mode_r[cfg_port] && cfg_port_in_flight) cfg_error = 1'b1;
    end

    cfg_write_queue = stage4_cfg_r && cfg_r.write && cfg_queue_table && !cfg_error;
    cfg_write_group = stage4_cfg_r && cfg_r.write && cfg_group_table && !cfg_error;
    cfg_write_port = stage4_cfg_r && cfg_r.write && cfg_port_table && !cfg_error;

    cfg_rd_data = '0;
    if (cfg_queue_table) begin
      cfg_rd_data[PRIO_W-1:0]    = queue_cfg_prio;
      cfg_rd_data[16+:QUANTUM_W] = queue_cfg_quantum;
    end else if (cfg_group_table) begin
      cfg_rd_data[1:0]           = group_mode_r[cfg_group];
      cfg_rd_data[8+:PORT_W]     = group_port_r[cfg_group];
      cfg_rd_data[16+:PRIO_W]    = stage4_gprio_r;
      cfg_rd_data[32+:QUANTUM_W] = stage4_gquantum_r;
    end else begin
      cfg_rd_data[1:0] = port_mode_r[cfg_port];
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

  // Group and port settings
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_mode_r <= {PORTS{2'(ARB_DWRR)}};
    end else if (cfg_write_port) begin
      port_mode_r[cfg_port] <= cfg_r.data[1:0];
    end
  end

  // Ports whose lists hold a group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_port_backlog <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        o_port_backlog[port] <= |group_classes(group_list_busy, PORT_W'(port));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions

  offer_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer_valid |-> ##5 o_offer_done);

  answer_has_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_offer_done |-> $past(
      i_offer_valid, 5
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

  group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_take |-> int'(group_node) < GROUPS);

  result_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> int'(i_result_queue) < QUEUES);

  offers_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_offer_valid || i_notice_valid) |-> init_done_r);

endmodule
