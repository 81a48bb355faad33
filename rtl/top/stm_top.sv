// Stettler-TM top level

module stm_top
  import stm_pkg::*;
#(
    parameter int FLOWS = 4096,
    parameter int ROB_ENTRIES = 1024,
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int PORTS = 16,
    parameter int DESCRIPTORS = 65536
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Ticket requests
    input  logic                i_tkt_valid,
    input  logic [  FLOW_W-1:0] i_tkt_flow,
    output logic                o_tkt_ready,
    output logic                o_tkt_rsp_valid,
    output logic [  FLOW_W-1:0] o_tkt_rsp_flow,
    output logic [TICKET_W-1:0] o_tkt_rsp_ticket,
    // Completions
    input  logic                i_cpl_valid,
    output logic                o_cpl_ready,
    input  logic [  FLOW_W-1:0] i_cpl_flow,
    input  logic [TICKET_W-1:0] i_cpl_ticket,
    input  logic                i_cpl_skip,
    input  logic [  DESC_W-1:0] i_cpl_desc,
    // Dequeue stream
    output logic                o_deq_valid,
    output logic [  PORT_W-1:0] o_deq_port,
    output logic [  DESC_W-1:0] o_deq_desc,
    // Egress credits
    input  logic                i_crd_valid,
    input  logic [  PORT_W-1:0] i_crd_port,
    input  logic [CREDIT_W-1:0] i_crd_count,
    output logic                o_sync_valid,
    output logic [  PORT_W-1:0] o_sync_port,
    // AXI4-Lite
    input  logic                i_axil_awvalid,
    output logic                o_axil_awready,
    input  logic [        15:0] i_axil_awaddr,
    input  logic [         2:0] i_axil_awprot,
    input  logic                i_axil_wvalid,
    output logic                o_axil_wready,
    input  logic [        31:0] i_axil_wdata,
    input  logic [         3:0] i_axil_wstrb,
    output logic                o_axil_bvalid,
    input  logic                i_axil_bready,
    output logic [         1:0] o_axil_bresp,
    input  logic                i_axil_arvalid,
    output logic                o_axil_arready,
    input  logic [        15:0] i_axil_araddr,
    input  logic [         2:0] i_axil_arprot,
    output logic                o_axil_rvalid,
    input  logic                i_axil_rready,
    output logic [        31:0] o_axil_rdata,
    output logic [         1:0] o_axil_rresp,
    output logic                o_irq
);

  // Config bus and status
  stm_cfg_req_t   cfg_req;
  stm_cfg_rsp_t   cfg_rsp;
  stm_cfg_rsp_t   order_cfg_rsp;
  stm_cfg_rsp_t   bufmgr_cfg_rsp;
  stm_cfg_rsp_t   sched_cfg_rsp;
  stm_cfg_rsp_t   pacer_cfg_rsp;
  stm_gcfg_t      gcfg;
  stm_order_cnt_t order_cnt;
  stm_buf_cnt_t   buf_cnt;
  stm_pacer_cnt_t pacer_cnt;
  logic           order_init_done;
  logic           bufmgr_init_done;
  logic           sched_init_done;
  logic           errmon_init_done;
  logic           units_ready;
  logic           datapath_ready;
  logic           restart;
  logic           order_quiet;
  logic           pacer_quiet;
  logic           bufmgr_quiet;
  logic           reject_evt;
  logic           drop_evt;
  logic           resync_evt;
  logic           timeout_valid;
  logic [FLOW_W-1:0] timeout_flow;
  logic [TICKET_W-1:0] timeout_ticket;
  logic           late_valid;
  logic [FLOW_W-1:0] late_flow;
  logic [TICKET_W-1:0] late_ticket;
  stm_ecc_evt_t   ecc_desc;
  stm_ecc_evt_t   ecc_link0;
  stm_ecc_evt_t   ecc_link1;
  stm_ecc_evt_t   ecc_rob;

  // Error monitor
  logic [QUEUES-1:0]  quarantined;
  logic               quarantine_set;
  logic [QUEUE_W-1:0] quarantine_set_queue;
  logic               quarantine_valid;
  logic [QUEUE_W-1:0] quarantine_queue;
  logic               desc_drop;
  logic               deq_evt_valid;
  logic [QUEUE_W-1:0] deq_evt_queue;
  logic               deq_evt_last;
  logic               quarantine_log_pop;
  logic               stuck_log_pop;
  logic               flush_reg_start;
  logic [QUEUE_W-1:0] flush_reg_queue;
  logic               flush_refused;
  logic               flush_start;
  logic               flush_active;
  logic [QUEUE_W-1:0] flush_queue;
  logic               flush_snap_valid;
  stm_bufmgr_pkg::stm_bm_snap_t flush_snap;
  logic               bufmgr_advance;
  logic [stm_bufmgr_pkg::LANES-1:0] head_we;
  logic [QUEUE_W-1:0] head_queue;
  logic [DESC_IDX_W-1:0] head_data;
  logic               link1_rd_en;
  logic [DESC_IDX_W-1:0] link1_rd_addr;
  logic [DESC_IDX_W-1:0] link1_data;
  logic               link1_double;
  logic               flush_push_valid;
  logic [DESC_IDX_W-1:0] flush_push_entry;
  logic [COUNT_W+1:0] flush_held;
  logic               restore_start;
  logic [COUNT_W-1:0] flush_kept;
  logic               restore_taken;
  logic               scrub_fixed;
  stm_ecc_evt_t       scrub_bad;
  stm_ecc_evt_t       scrub_bad_link0;
  stm_ecc_evt_t       scrub_bad_link1;
  stm_errmon_pkg::stm_errmon_status_t errmon_status;
  stm_errmon_pkg::stm_errmon_irq_t    errmon_irq;

  // Enqueue path
  logic           enq_valid;
  stm_desc_t      enq_desc;
  logic           enq_ready;
  logic           notice_valid;
  logic [QUEUE_W-1:0] notice_queue;
  logic [GROUP_W-1:0] notice_group;
  logic           notice_ready;
  logic               regroup_valid;
  logic [QUEUE_W-1:0] regroup_queue;
  logic [GROUP_W-1:0] regroup_group;
  logic               regroup_ready;
  logic               walk_busy;
  logic               walk_running;
  logic [ QUEUES-1:0] queue_held;
  logic [ GROUPS-1:0] group_held;
  logic [  PORTS-1:0] port_held;

  // Port of each group, for the watchdog
  stm_port_t [GROUPS-1:0] group_port;

  // Blocks and unpicks of the error monitor
  logic               block_valid;
  logic [QUEUE_W-1:0] block_queue;
  logic               block_set;
  logic               unpick_valid;
  logic [QUEUE_W-1:0] unpick_queue;

  // Pick path
  logic               offer_valid;
  logic [ PORT_W-1:0] offer_port;
  logic               offer_done;
  logic               offer_taken;
  logic [ PORT_W-1:0] offer_done_port;
  logic               offer_counted;
  logic [OFFER_LEFT_W-1:0] offer_left;
  logic [  PORTS-1:0] port_backlog;
  logic               pick_valid;
  logic [QUEUE_W-1:0] pick_queue;
  logic [ PORT_W-1:0] pick_port;
  logic               pick_ready;
  logic               result_valid;
  logic [QUEUE_W-1:0] result_queue;
  logic [  LEN_W-1:0] result_len;
  logic               result_empty;
  logic               result_dropped;
  logic               deq_valid;
  logic [ PORT_W-1:0] deq_port;
  stm_desc_t          deq_desc;
  logic               deq_empty;

  // Layout switch between the pacer and the scheduler
  logic               switch_busy;
  logic               switch_scan;
  logic               switch_scan_done;
  logic [  PORTS-1:0] switch_ports;
  logic               switch_install;
  logic               switch_done;

  assign units_ready = order_init_done && bufmgr_init_done && sched_init_done && errmon_init_done;
  assign cfg_rsp = order_cfg_rsp | bufmgr_cfg_rsp | sched_cfg_rsp | pacer_cfg_rsp;

  stm_order #(
      .FLOWS(FLOWS),
      .ROB_ENTRIES(ROB_ENTRIES)
  ) u_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_datapath_ready(datapath_ready),
      .i_restart(restart),
      .o_init_done(order_init_done),
      .o_quiet(order_quiet),
      .i_tkt_valid(i_tkt_valid),
      .i_tkt_flow(i_tkt_flow),
      .o_tkt_ready(o_tkt_ready),
      .o_tkt_rsp_valid(o_tkt_rsp_valid),
      .o_tkt_rsp_flow(o_tkt_rsp_flow),
      .o_tkt_rsp_ticket(o_tkt_rsp_ticket),
      .i_cpl_valid(i_cpl_valid),
      .o_cpl_ready(o_cpl_ready),
      .i_cpl_flow(i_cpl_flow),
      .i_cpl_ticket(i_cpl_ticket),
      .i_cpl_skip(i_cpl_skip),
      .i_cpl_desc(i_cpl_desc),
      .o_enq_valid(enq_valid),
      .o_enq_desc(enq_desc),
      .i_enq_ready(enq_ready),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(order_cfg_rsp),
      .i_gcfg(gcfg),
      .o_cnt(order_cnt),
      .o_reject_evt(reject_evt),
      .o_timeout_valid(timeout_valid),
      .o_timeout_flow(timeout_flow),
      .o_timeout_ticket(timeout_ticket),
      .o_late_valid(late_valid),
      .o_late_flow(late_flow),
      .o_late_ticket(late_ticket),
      .o_ecc_rob(ecc_rob)
  );

  stm_bufmgr #(
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .DESCRIPTORS(DESCRIPTORS)
  ) u_bufmgr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(restart),
      .o_init_done(bufmgr_init_done),
      .o_quiet(bufmgr_quiet),
      .i_enq_valid(enq_valid),
      .i_enq_desc(enq_desc),
      .o_enq_ready(enq_ready),
      .o_notice_valid(notice_valid),
      .o_notice_queue(notice_queue),
      .o_notice_group(notice_group),
      .i_notice_ready(notice_ready),
      .o_regroup_valid(regroup_valid),
      .o_regroup_queue(regroup_queue),
      .o_regroup_group(regroup_group),
      .i_regroup_ready(regroup_ready),
      .i_walk_running(walk_running),
      .i_pick_valid(pick_valid),
      .i_pick_queue(pick_queue),
      .i_pick_port(pick_port),
      .o_pick_ready(pick_ready),
      .o_result_valid(result_valid),
      .o_result_queue(result_queue),
      .o_result_len(result_len),
      .o_result_empty(result_empty),
      .o_result_dropped(result_dropped),
      .o_deq_valid(deq_valid),
      .o_deq_port(deq_port),
      .o_deq_desc(deq_desc),
      .o_deq_empty(deq_empty),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(bufmgr_cfg_rsp),
      .i_gcfg(gcfg),
      .o_cnt(buf_cnt),
      .o_drop_evt(drop_evt),
      .o_ecc_desc(ecc_desc),
      .o_ecc_link0(ecc_link0),
      .o_ecc_link1(ecc_link1),
      .i_quarantined(quarantined),
      .i_quarantine_set(quarantine_set),
      .i_quarantine_set_queue(quarantine_set_queue),
      .o_quarantine_valid(quarantine_valid),
      .o_quarantine_queue(quarantine_queue),
      .o_desc_drop(desc_drop),
      .o_deq_evt_valid(deq_evt_valid),
      .o_deq_evt_queue(deq_evt_queue),
      .o_deq_evt_last(deq_evt_last),
      .i_flush_start(flush_start),
      .i_restore_start(restore_start),
      .i_flush_active(flush_active),
      .i_flush_queue(flush_queue),
      .i_flush_kept(flush_kept),
      .o_restore_taken(restore_taken),
      .o_flush_snap_valid(flush_snap_valid),
      .o_flush_snap(flush_snap),
      .o_advance(bufmgr_advance),
      .i_link1_rd_en(link1_rd_en),
      .i_link1_rd_addr(link1_rd_addr),
      .o_link1_data(link1_data),
      .o_link1_double(link1_double),
      .i_flush_push_valid(flush_push_valid),
      .i_flush_push_entry(flush_push_entry),
      .i_flush_held(flush_held),
      .o_scrub_fixed(scrub_fixed),
      .o_scrub_bad(scrub_bad),
      .o_scrub_bad_link0(scrub_bad_link0),
      .o_scrub_bad_link1(scrub_bad_link1),
      .o_head_we(head_we),
      .o_head_queue(head_queue),
      .o_head_data(head_data)
  );

  stm_errmon #(
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .PORTS(PORTS),
      .DESCRIPTORS(DESCRIPTORS)
  ) u_errmon (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(restart),
      .o_init_done(errmon_init_done),
      .i_watchdog_interval(gcfg.watchdog_interval),
      .i_ecc_desc(ecc_desc),
      .i_ecc_link0(ecc_link0),
      .i_ecc_link1(ecc_link1),
      .i_ecc_rob(ecc_rob),
      .i_desc_drop(desc_drop),
      .i_scrub_fixed(scrub_fixed),
      .i_scrub_bad(scrub_bad),
      .i_scrub_bad_link0(scrub_bad_link0),
      .i_scrub_bad_link1(scrub_bad_link1),
      .i_quarantine_valid(quarantine_valid),
      .i_quarantine_queue(quarantine_queue),
      .o_quarantined(quarantined),
      .o_quarantine_set(quarantine_set),
      .o_quarantine_set_queue(quarantine_set_queue),
      .i_notice_valid(notice_valid),
      .i_notice_queue(notice_queue),
      .i_notice_group(notice_group),
      .i_regroup_valid(regroup_valid && regroup_ready),
      .i_regroup_queue(regroup_queue),
      .i_regroup_group(regroup_group),
      .i_group_held(group_held),
      .i_port_held(port_held),
      .i_group_port(group_port),
      .i_switch_busy(switch_busy),
      .i_switch_ports(switch_ports),
      .i_deq_valid(deq_evt_valid),
      .i_deq_queue(deq_evt_queue),
      .i_deq_last(deq_evt_last),
      .i_buf_cnt(buf_cnt),
      .i_quarantine_log_pop(quarantine_log_pop),
      .o_flush_start(flush_start),
      .o_flush_active(flush_active),
      .o_restore_start(restore_start),
      .o_flush_kept(flush_kept),
      .i_restore_taken(restore_taken),
      .o_flush_queue(flush_queue),
      .i_snap_valid(flush_snap_valid),
      .i_snap(flush_snap),
      .i_advance(bufmgr_advance),
      .i_head_we(head_we),
      .i_head_queue(head_queue),
      .i_head_data(head_data),
      .o_link1_rd_en(link1_rd_en),
      .o_link1_rd_addr(link1_rd_addr),
      .i_link1_data(link1_data),
      .i_link1_double(link1_double),
      .o_push_valid(flush_push_valid),
      .o_push_entry(flush_push_entry),
      .o_flush_held(flush_held),
      .i_pick_valid(pick_valid),
      .i_pick_queue(pick_queue),
      .i_result_valid(result_valid),
      .i_result_queue(result_queue),
      .i_result_empty(result_empty),
      .i_result_dropped(result_dropped),
      .i_sched_busy(walk_busy),
      .i_sched_ready(notice_ready),
      .i_queue_held(queue_held),
      .o_block_valid(block_valid),
      .o_block_queue(block_queue),
      .o_block_set(block_set),
      .o_unpick_valid(unpick_valid),
      .o_unpick_queue(unpick_queue),
      .i_stuck_log_pop(stuck_log_pop),
      .i_flush_start(flush_reg_start),
      .i_flush_queue(flush_reg_queue),
      .o_flush_refused(flush_refused),
      .o_status(errmon_status),
      .o_irq(errmon_irq)
  );

  stm_sched #(
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .PORTS(PORTS)
  ) u_sched (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(restart),
      .o_init_done(sched_init_done),
      .i_notice_valid(notice_valid),
      .i_notice_queue(notice_queue),
      .i_notice_group(notice_group),
      .o_notice_ready(notice_ready),
      .i_regroup_valid(regroup_valid),
      .i_regroup_queue(regroup_queue),
      .i_regroup_group(regroup_group),
      .o_regroup_ready(regroup_ready),
      .o_walk_busy(walk_busy),
      .o_walk_running(walk_running),
      .o_queue_held(queue_held),
      .o_group_held(group_held),
      .o_port_held(port_held),
      .o_group_port(group_port),
      .i_block_valid(block_valid),
      .i_block_queue(block_queue),
      .i_block_set(block_set),
      .i_unpick_valid(unpick_valid),
      .i_unpick_queue(unpick_queue),
      .i_offer_valid(offer_valid),
      .i_offer_port(offer_port),
      .o_offer_done(offer_done),
      .o_offer_taken(offer_taken),
      .o_offer_port(offer_done_port),
      .o_offer_counted(offer_counted),
      .o_offer_left(offer_left),
      .o_port_backlog(port_backlog),
      .o_pick_valid(pick_valid),
      .o_pick_queue(pick_queue),
      .o_pick_port(pick_port),
      .i_result_valid(result_valid),
      .i_result_queue(result_queue),
      .i_result_len(result_len),
      .i_result_empty(result_empty),
      .i_switch_busy(switch_busy),
      .i_switch_scan(switch_scan),
      .o_switch_scan_done(switch_scan_done),
      .o_switch_ports(switch_ports),
      .i_switch_install(switch_install),
      .o_switch_done(switch_done),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(sched_cfg_rsp)
  );

  stm_pacer #(
      .PORTS(PORTS)
  ) u_pacer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_datapath_ready(datapath_ready),
      .o_quiet(pacer_quiet),
      .o_offer_valid(offer_valid),
      .o_offer_port(offer_port),
      .i_offer_done(offer_done),
      .i_offer_taken(offer_taken),
      .i_offer_port(offer_done_port),
      .i_offer_counted(offer_counted),
      .i_offer_left(offer_left),
      .i_port_backlog(port_backlog),
      .i_pick_ready(pick_ready),
      .i_deq_valid(deq_valid),
      .i_deq_port(deq_port),
      .i_deq_desc(deq_desc),
      .i_deq_empty(deq_empty),
      .o_deq_valid(o_deq_valid),
      .o_deq_port(o_deq_port),
      .o_deq_desc(o_deq_desc),
      .i_crd_valid(i_crd_valid),
      .i_crd_port(i_crd_port),
      .i_crd_count(i_crd_count),
      .o_sync_valid(o_sync_valid),
      .o_sync_port(o_sync_port),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(pacer_cfg_rsp),
      .i_gcfg(gcfg),
      .o_cnt(pacer_cnt),
      .o_resync_evt(resync_evt),
      .o_switch_busy(switch_busy),
      .o_switch_scan(switch_scan),
      .i_switch_scan_done(switch_scan_done),
      .i_switch_ports(switch_ports),
      .o_switch_install(switch_install),
      .i_switch_done(switch_done)
  );

  stm_regs #(
      .FLOWS(FLOWS),
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .PORTS(PORTS),
      .DESCRIPTORS(DESCRIPTORS)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awprot(i_axil_awprot),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(o_axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(o_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arprot(i_axil_arprot),
      .o_axil_rvalid(o_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .o_irq(o_irq),
      .o_cfg_req(cfg_req),
      .i_cfg_rsp(cfg_rsp),
      .o_gcfg(gcfg),
      .i_init_done(units_ready),
      .i_quiet(order_quiet && pacer_quiet && bufmgr_quiet),
      .i_switch_busy(switch_busy),
      .o_restart(restart),
      .o_datapath_ready(datapath_ready),
      .i_order_cnt(order_cnt),
      .i_buf_cnt(buf_cnt),
      .i_pacer_cnt(pacer_cnt),
      .i_reject_evt(reject_evt),
      .i_drop_evt(drop_evt),
      .i_resync_evt(resync_evt),
      .i_errmon(errmon_status),
      .i_errmon_irq(errmon_irq),
      .o_quarantine_log_pop(quarantine_log_pop),
      .o_stuck_log_pop(stuck_log_pop),
      .o_flush_start(flush_reg_start),
      .o_flush_queue(flush_reg_queue),
      .i_flush_refused(flush_refused),
      .i_timeout_valid(timeout_valid),
      .i_timeout_flow(timeout_flow),
      .i_timeout_ticket(timeout_ticket),
      .i_late_valid(late_valid),
      .i_late_flow(late_flow),
      .i_late_ticket(late_ticket)
  );

  // Top-level handshakes
  tkt_ready_needs_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tkt_ready |-> datapath_ready);

  cpl_ready_needs_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_ready |-> datapath_ready);

  // Picks offered before a soft reset can still leave until the restart
  deq_needs_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_deq_valid |-> units_ready);

  // A sync request leaves one cycle after it was due
  sync_needs_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sync_valid |-> $past(datapath_ready));

endmodule
