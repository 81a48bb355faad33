// Stettler-TM top-level testbench

module tb;
  import stm_pkg::*;
  import stm_ref_pkg::*;

  localparam int FLOWS = 4096;
  localparam int ROB_ENTRIES = 1024;
  localparam int QUEUES = 4096;
  localparam int GROUPS = 256;
  localparam int PORTS = 16;
  localparam int DESCRIPTORS = 65536;

  localparam int ENGINES = 32;
  localparam int WHEEL = 4096;
  localparam int SWEEP_LIMIT = 4096 + 16;
  localparam int SYNC_EARLY = 4;
  localparam int SYNC_SLACK = PORTS + 3 + 8;
  localparam int MAX_PRINTED_ERRORS = 30;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design ports
  logic                tkt_valid;
  logic [  FLOW_W-1:0] tkt_flow;
  logic                tkt_ready;
  logic                tkt_rsp_valid;
  logic [  FLOW_W-1:0] tkt_rsp_flow;
  logic [TICKET_W-1:0] tkt_rsp_ticket;
  logic                cpl_valid;
  logic                cpl_ready;
  logic [  FLOW_W-1:0] cpl_flow;
  logic [TICKET_W-1:0] cpl_ticket;
  logic                cpl_skip;
  logic [  DESC_W-1:0] cpl_desc;
  logic                deq_valid;
  logic [  PORT_W-1:0] deq_port;
  logic [  DESC_W-1:0] deq_desc;
  logic                crd_valid;
  logic [  PORT_W-1:0] crd_port;
  logic [CREDIT_W-1:0] crd_count;
  logic                sync_valid;
  logic [  PORT_W-1:0] sync_port;
  logic                axil_awvalid;
  logic                axil_awready;
  logic [        15:0] axil_awaddr;
  logic [         2:0] axil_awprot;
  logic                axil_wvalid;
  logic                axil_wready;
  logic [        31:0] axil_wdata;
  logic [         3:0] axil_wstrb;
  logic                axil_bvalid;
  logic                axil_bready;
  logic [         1:0] axil_bresp;
  logic                axil_arvalid;
  logic                axil_arready;
  logic [        15:0] axil_araddr;
  logic [         2:0] axil_arprot;
  logic                axil_rvalid;
  logic                axil_rready;
  logic [        31:0] axil_rdata;
  logic [         1:0] axil_rresp;
  logic                irq;

  // A netlist takes no parameters, and is built at the sizes above
`ifndef STM_GATE_LEVEL
  stm_top #(
      .FLOWS(FLOWS),
      .ROB_ENTRIES(ROB_ENTRIES),
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .PORTS(PORTS),
      .DESCRIPTORS(DESCRIPTORS)
  ) dut (
`else
  stm_top dut (
`endif
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tkt_valid(tkt_valid),
      .i_tkt_flow(tkt_flow),
      .o_tkt_ready(tkt_ready),
      .o_tkt_rsp_valid(tkt_rsp_valid),
      .o_tkt_rsp_flow(tkt_rsp_flow),
      .o_tkt_rsp_ticket(tkt_rsp_ticket),
      .i_cpl_valid(cpl_valid),
      .o_cpl_ready(cpl_ready),
      .i_cpl_flow(cpl_flow),
      .i_cpl_ticket(cpl_ticket),
      .i_cpl_skip(cpl_skip),
      .i_cpl_desc(cpl_desc),
      .o_deq_valid(deq_valid),
      .o_deq_port(deq_port),
      .o_deq_desc(deq_desc),
      .i_crd_valid(crd_valid),
      .i_crd_port(crd_port),
      .i_crd_count(crd_count),
      .o_sync_valid(sync_valid),
      .o_sync_port(sync_port),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr(axil_awaddr),
      .i_axil_awprot(axil_awprot),
      .i_axil_wvalid(axil_wvalid),
      .o_axil_wready(axil_wready),
      .i_axil_wdata(axil_wdata),
      .i_axil_wstrb(axil_wstrb),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(axil_bready),
      .o_axil_bresp(axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr(axil_araddr),
      .i_axil_arprot(axil_arprot),
      .o_axil_rvalid(axil_rvalid),
      .i_axil_rready(axil_rready),
      .o_axil_rdata(axil_rdata),
      .o_axil_rresp(axil_rresp),
      .o_irq(irq)
  );

  // Order-to-buffer-manager interface, watched for release order and rates,
  // and the other inner signals that some tests watch
  wire                  enq_valid;
  wire                  enq_ready;
  stm_desc_t            enq_desc;
  wire                  probe_stuck_valid;
  wire [   QUEUE_W-1:0] probe_stuck_queue;
  wire                  probe_pick_valid;
  wire [   QUEUE_W-1:0] probe_pick_queue;
  wire                  probe_result_valid;
  wire                  probe_result_empty;
  wire [   QUEUE_W-1:0] probe_result_queue;
  wire [    QUEUES-1:0] probe_quarantined;
  wire [DESC_IDX_W-1:0] probe_pop_entry;
  wire [DESC_IDX_W-1:0] probe_scrub_addr;
  wire [DESC_IDX_W-1:0] probe_scrub_link_addr;
  wire                  probe_switch_busy;
  wire                  probe_switch_install;
  wire                  probe_datapath_ready;
  wire                  probe_restart;

  // A netlist keeps none of these names, so the gate-level build leaves them
  // unknown. Only tests that watch none of them can run on it.
`ifndef STM_GATE_LEVEL
  assign enq_valid = dut.u_order.o_enq_valid;
  assign enq_ready = dut.u_order.i_enq_ready;
  assign enq_desc = dut.u_order.o_enq_desc;
  assign probe_stuck_valid = dut.u_errmon.u_watchdog.o_stuck_valid;
  assign probe_stuck_queue = dut.u_errmon.u_watchdog.o_stuck_queue;
  assign probe_pick_valid = dut.u_sched.o_pick_valid;
  assign probe_pick_queue = dut.u_sched.o_pick_queue;
  assign probe_result_valid = dut.u_bufmgr.o_result_valid;
  assign probe_result_empty = dut.u_bufmgr.o_result_empty;
  assign probe_result_queue = dut.u_bufmgr.o_result_queue;
  assign probe_quarantined = dut.u_errmon.o_quarantined;
  assign probe_pop_entry = dut.u_bufmgr.u_store.u_free.o_pop_entry;
  assign probe_scrub_addr = dut.u_bufmgr.u_store.u_scrub.addr_r;
  assign probe_scrub_link_addr = dut.u_bufmgr.u_store.u_scrub_link.addr_r;
  assign probe_switch_busy = dut.u_pacer.o_switch_busy;
  assign probe_switch_install = dut.u_pacer.o_switch_install;
  assign probe_datapath_ready = dut.datapath_ready;
  assign probe_restart = dut.restart;
`else
  assign enq_valid = 1'bx;
  assign enq_ready = 1'bx;
  assign enq_desc = 'x;
  assign probe_stuck_valid = 1'bx;
  assign probe_stuck_queue = 'x;
  assign probe_pick_valid = 1'bx;
  assign probe_pick_queue = 'x;
  assign probe_result_valid = 1'bx;
  assign probe_result_empty = 1'bx;
  assign probe_result_queue = 'x;
  assign probe_quarantined = 'x;
  assign probe_pop_entry = 'x;
  assign probe_scrub_addr = 'x;
  assign probe_scrub_link_addr = 'x;
  assign probe_switch_busy = 1'bx;
  assign probe_switch_install = 1'bx;
  assign probe_datapath_ready = 1'bx;
  assign probe_restart = 1'bx;
`endif

  // Reference model
  ref_order order_model;
  ref_order_timeout timeout_model;
  ref_bufmgr buf_model;

  // Timeout tests drive ordered release through the timeout model
  bit timeout_mode = 1'b0;

  // Error log
  int errors = 0;
  string first_error = "";
  string test_name = "smoke";
  int unsigned seed = 1;

  function automatic void fail(input string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= MAX_PRINTED_ERRORS) $display("ERROR [%0d] %s", cycle, message);
  endfunction

  function automatic void note(input string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic void measure(input string name, input real value);
    $display("MEASURE %s %0.4f", name, value);
  endfunction

  `include "tb_cover.svh"

  // ---------------------------------------------------------------------------
  // Packet trace, keyed by the unique pointer of each descriptor

  typedef struct {
    int flow;
    int ticket;
    bit skip;
    bit ordered;
    stm_desc_t desc;
    bit completed;
    bit released;
    bit sent;
  } packet_t;

  packet_t packet[int unsigned];
  int unsigned next_pointer = 1;

  // Completion items held by the engines
  typedef enum int {
    ITEM_NORMAL,
    ITEM_RESEND,
    ITEM_OUT_OF_WINDOW,
    ITEM_RAW
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    int flow;
    logic [TICKET_W-1:0] ticket;
    bit skip;
    stm_desc_t desc;
    int engine;
    int ahead;
  } item_t;

  // Traffic knobs
  bit parser_on = 1'b0;
  int parser_percent = 100;
  int parser_flows[$];
  int parser_script[$];
  bit parser_manual = 1'b0;
  bit manual_flow[int];
  bit flow_paused[int];

  int latency_max = 900;
  int latency_fixed = -1;
  bit engine_by_flow = 1'b0;
  int skip_percent = 0;
  int illegal_percent = 0;
  int resend_percent = 0;
  int resend_delay_max = 300;
  int out_of_window_percent = 0;
  int cpl_idle_percent = 0;
  bit cpl_manual = 1'b0;
  int traffic_queues[$];
  int fixed_len = 0;
  int desc_script_queue[$];
  int desc_script_len[$];

  int consume_percent = 100;
  int lost_percent = 0;
  int answer_lost_percent = 0;
  int stall_toggle_permille = 0;
  int return_gap = 0;
  int sync_answer_delay = 8;
  bit egress_manual = 1'b0;
  bit port_frozen[PORTS];

  // Configuration mirrored from the register writes
  logic [PORT_W-1:0] group_port[];
  logic [PORT_W-1:0] group_port_next[GROUPS];
  bit layout_moving = 1'b0;
  logic [PORT_W-1:0] calendar[CALENDAR_SLOTS];
  int port_limit[PORTS];
  int port_limit_relaxed[PORTS];
  longint port_limit_relax_until[PORTS];
  logic [31:0] resync_interval = 32'h400;
  longint resync_changed_at = 0;

  // Running totals
  longint tickets_sent = 0;
  longint completions_sent = 0;
  longint releases_seen = 0;
  longint enq_stall_cycles = 0;
  longint sends_seen = 0;
  longint syncs_seen = 0;
  longint items_waiting = 0;
  longint pending_release = 0;
  longint rejects_sent = 0;
  int resends_sent = 0;

  // Corrected and detected memory errors that the current test expects
  int expect_ecc_single = 0;
  int expect_ecc_double = 0;

  // Logs for directed measurements
  bit log_enq = 1'b0;
  longint enq_log_cycle[$];
  int enq_log_flow[$];
  int enq_log_ticket[$];
  longint enq_log_stalls[$];
  bit log_deq = 1'b0;
  int deq_log_queue[$];
  int deq_log_port[$];
  int deq_log_len[$];

  // Held tickets of manually completed flows
  item_t held_items[$];

  // ---------------------------------------------------------------------------
  // Model reset

  task automatic reset_models();
    order_model = new(FLOWS, ROB_ENTRIES);
    timeout_model = new(order_model);
    timeout_mode = 1'b0;
    buf_model = new(QUEUES, GROUPS, DESCRIPTORS);
    group_port = new[GROUPS];
    foreach (group_port[group]) group_port[group] = PORT_W'(group % PORTS);
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) calendar[slot] = PORT_W'(slot);
    for (int port = 0; port < PORTS; port++) begin
      port_limit[port] = 32;
      port_limit_relaxed[port] = 32;
      port_limit_relax_until[port] = 0;
    end
    resync_interval = 32'h400;
    packet.delete();
    held_items.delete();
    tickets_sent = 0;
    completions_sent = 0;
    releases_seen = 0;
    sends_seen = 0;
    syncs_seen = 0;
    items_waiting = 0;
    pending_release = 0;
    rejects_sent = 0;
    resends_sent = 0;
    expect_ecc_single = 0;
    expect_ecc_double = 0;
  endtask

  initial reset_models();

  `include "tb_bfm.svh"
  `include "tb_axil.svh"
  `include "tb_tests.svh"
  `include "tb_layout.svh"
  `include "tb_regs.svh"
  `include "tb_errmon.svh"
  `include "tb_hooks.svh"

  // ---------------------------------------------------------------------------
  // Test selection and watchdog

  longint watchdog_cycles = 400000;
  bit test_claimed = 1'b0;

  function automatic bit test_selected(input string name);
    string selected = "smoke";
    void'($value$plusargs("TEST=%s", selected));
    return selected == name;
  endfunction

  // Give every test a process of its own, because Verilator inlines every task
  // call and one process that calls every test compiles to a single coroutine
  // of tens of thousands of lines
  `define TOP_TEST(name) \
    initial if (test_selected(`"name`")) begin \
      test_claimed = 1'b1; \
      if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed)); \
      test_``name(); \
      finish_test(); \
    end

  initial begin
    string name;
    if ($value$plusargs("TEST=%s", name)) test_name = name;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    $display("[0] test %s seed %0d", test_name, seed);
    #1;
    if (!test_claimed) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

  initial begin
    #1;
    wait (cycle >= watchdog_cycles);
    fail($sformatf("watchdog after %0d cycles", watchdog_cycles));
    finish_test();
  end

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Protocol checks on the block outputs

  axil_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil_bvalid && !axil_bready |=> axil_bvalid && $stable(axil_bresp));

  axil_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil_rvalid && !axil_rready |=> axil_rvalid && $stable(axil_rdata) && $stable(axil_rresp));

  tkt_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tkt_rsp_valid));

  deq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(deq_valid) && !$isunknown(sync_valid));

  // ---------------------------------------------------------------------------
  // Test list

  `TOP_TEST(smoke)
  `TOP_TEST(random_mixed)
  `TOP_TEST(cpl_spacing)
  `TOP_TEST(single_flow_rate)
  `TOP_TEST(contention)
  `TOP_TEST(mode_switch)
  `TOP_TEST(credit_layouts)
  `TOP_TEST(credit_resync)
  `TOP_TEST(queue_rate)
  `TOP_TEST(sched_share)
  `TOP_TEST(admission)
  `TOP_TEST(reset_traffic)
  `TOP_TEST(registers)
  `TOP_TEST(pool)
  `TOP_TEST(timeout_logs)
  `TOP_TEST(ticket_wait)
  `TOP_TEST(soft_ticket_wait)
  `TOP_TEST(rob_ecc)
  `TOP_TEST(layout_nochange)
  `TOP_TEST(layout_busy)
  `TOP_TEST(layout_switch)
  `TOP_TEST(layout_reset)
  `TOP_TEST(table_traffic)
  `TOP_TEST(first_access)
  `TOP_TEST(soft_access)
  `TOP_TEST(soft_traffic)
  `TOP_TEST(soft_quarantine)
  `TOP_TEST(soft_flush)
  `TOP_TEST(soft_midflight)
  `TOP_TEST(irq_resync)
  `TOP_TEST(irq_errmon)
  `TOP_TEST(irq_ecc)
  `TOP_TEST(header_fields)
  `TOP_TEST(header_unowned)
  `TOP_TEST(ecc_single)
  `TOP_TEST(ecc_desc_double)
  `TOP_TEST(ecc_link_double)
  `TOP_TEST(flush_rate)
  `TOP_TEST(flush_race)
  `TOP_TEST(flush_cases)
  `TOP_TEST(flush_double)
  `TOP_TEST(audit_traffic)
  `TOP_TEST(audit_plant)
  `TOP_TEST(watchdog)
  `TOP_TEST(watchdog_parent)
  `TOP_TEST(scrub)
  `TOP_TEST(scrub_once)
  `TOP_TEST(flush_block)
  `TOP_TEST(quarantine_block)
  `TOP_TEST(scrub_link_bad)
  `TOP_TEST(scrub_link_fixed)
  `TOP_TEST(scrub_stale)
  `TOP_TEST(scrub_link_stale)
  `TOP_TEST(rate_layouts)
  `TOP_TEST(shape_400g)
  `TOP_TEST(shape_every_cycle)
  `TOP_TEST(shape_rates)
  `TOP_TEST(shape_phases)
  `TOP_TEST(sp_to_dwrr)
  `TOP_TEST(layout_drain)

  // Keep the hierarchy tests and their monitors last, so the other tests keep their seeds
  `include "tb_hier.svh"

  // Tests written from the specification alone, after every other process
  `include "tb_shape.svh"
  `include "tb_recover.svh"

  `TOP_TEST(shape_levels)
  `TOP_TEST(shape_green)
  `TOP_TEST(shape_rewrite)
  `TOP_TEST(wheel_crowd)
  `TOP_TEST(soft_ports)
  `TOP_TEST(flush_sched)
  `TOP_TEST(flush_parked)

  // Tests of the shaped classes and of strict priority, after every other process
  `include "tb_tiers.svh"

  `TOP_TEST(shape_tiers_group)
  `TOP_TEST(shape_tiers_start)
  `TOP_TEST(sp_share)
  `TOP_TEST(sp_shaped)
  `TOP_TEST(shape_slow_levels)
  `TOP_TEST(shape_switch)

  `include "tb_cfgwrite.svh"

  `TOP_TEST(shape_write_traffic)
  `TOP_TEST(regroup_walk)

  `include "tb_rejoin.svh"

  `TOP_TEST(rejoin_group)
  `TOP_TEST(rejoin_priority)
  `TOP_TEST(rejoin_port)
  `TOP_TEST(rejoin_group_priority)
  `TOP_TEST(rejoin_mode)

  // Tests of lost offers, ticket readiness and holds across a soft reset, after every other process
  `include "tb_offer.svh"
  `include "tb_hold.svh"

  `TOP_TEST(offer_light_port)
  `TOP_TEST(offer_mixed_layout)
  `TOP_TEST(offer_shaped_port)
  `TOP_TEST(offer_shaped_group)
  `TOP_TEST(ticket_dead_flows)
  `TOP_TEST(soft_hold)

  // Tests of an SP port's offers, lone shaped children and hold unit events under traffic
  `include "tb_events.svh"

  `TOP_TEST(offer_sp_port)
  `TOP_TEST(shape_lone_green)
  `TOP_TEST(shape_lone_green_port)
  `TOP_TEST(parked_rewrite_queue)
  `TOP_TEST(parked_rewrite_group)
  `TOP_TEST(eval_traffic_group)
  `TOP_TEST(eval_traffic_random)

  // Tests of tickets outstanding at a soft reset and of dead flows in the live flow's bank
  `include "tb_tickets.svh"

  `TOP_TEST(soft_outstanding)
  `TOP_TEST(soft_three_flows)
  `TOP_TEST(ticket_dead_bank)

  // Tests of one port offered in every cycle under strict priority
  `include "tb_splook.svh"

  `TOP_TEST(sp_port_dense)
  `TOP_TEST(sp_group_dense)

  // Tests of activations in nearly every cycle
  `include "tb_activate.svh"

  `TOP_TEST(activate_spread)
  `TOP_TEST(reset_spread)

  // Ticket requests for different flows of one bank, after every other process
  `include "tb_bank.svh"

  `TOP_TEST(ticket_bank_rate)

endmodule
