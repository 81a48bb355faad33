// Register header check

module tb;
  import stm_pkg::*;
  import stm_regs_pkg::*;

  localparam int PORTS = 16;
  localparam int WATCHDOG_CYCLES = 200000;

  import "DPI-C" function int hdr_count();
  import "DPI-C" function string hdr_name(input int index);
  import "DPI-C" function longint hdr_value(input int index);

  logic                        i_clk;
  logic                        i_rst_n;

  `include "tb_axil_master.svh"

  logic                        irq;
  stm_cfg_req_t                cfg_req;
  stm_cfg_rsp_t                cfg_rsp;
  stm_gcfg_t                   gcfg;
  logic                        init_done;
  stm_order_cnt_t              order_cnt;
  stm_buf_cnt_t                buf_cnt;
  stm_errmon_pkg::stm_errmon_status_t errmon_status;
  stm_pacer_cnt_t              pacer_cnt;
  logic                        reject_evt;
  logic                        drop_evt;
  logic                        resync_evt;
  logic                        pacer_resync_evt;
  logic                        ecc_single_evt;
  logic                        ecc_double_evt;
  logic                        quarantine_evt;
  logic                        audit_evt;
  logic                        stuck_evt;
  logic                        quarantine_log_pop;
  logic                        stuck_log_pop;
  logic                        flush_start;
  logic [11:0]                 flush_queue;
  logic                        flush_done_evt;
  logic                        timeout_valid;
  logic           [      11:0] timeout_flow;
  logic           [      11:0] timeout_ticket;
  logic                        late_valid;
  logic           [      11:0] late_flow;
  logic           [      11:0] late_ticket;
  logic                        offer_valid;
  logic           [PORT_W-1:0] offer_port;
  logic                        deq_valid;
  logic           [PORT_W-1:0] deq_port;
  logic           [DESC_W-1:0] deq_desc;
  logic                        sync_valid;
  logic           [PORT_W-1:0] sync_port;
  stm_pacer_cnt_t              pacer_cnt_unused;
  logic                        switch_busy;
  logic                        switch_scan;
  logic                        switch_install;
  logic                        switch_scan_done;
  logic                        switch_done;

  int                          errors;
  int                          seed;
  longint                      header           [string];
  longint                      rtl              [string];
  bit                          by_behaviour     [string];

  initial i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  stm_regs #(
      .PORTS(PORTS)
  ) dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr(awaddr),
      .i_axil_awprot(3'b000),
      .i_axil_wvalid(wvalid),
      .o_axil_wready(wready),
      .i_axil_wdata(wdata),
      .i_axil_wstrb(wstrb),
      .o_axil_bvalid(bvalid),
      .i_axil_bready(bready),
      .o_axil_bresp(bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr(araddr),
      .i_axil_arprot(3'b000),
      .o_axil_rvalid(rvalid),
      .i_axil_rready(rready),
      .o_axil_rdata(rdata),
      .o_axil_rresp(rresp),
      .o_irq(irq),
      .o_cfg_req(cfg_req),
      .i_cfg_rsp(cfg_rsp),
      .o_gcfg(gcfg),
      .i_init_done(init_done),
      .i_quiet(1'b1),
      .i_switch_busy(1'b0),
      .o_restart(),
      .o_datapath_ready(),
      .i_order_cnt(order_cnt),
      .i_buf_cnt(buf_cnt),
      .i_pacer_cnt(pacer_cnt),
      .i_reject_evt(reject_evt),
      .i_drop_evt(drop_evt),
      .i_resync_evt(resync_evt),
      .i_errmon(errmon_status),
      .i_errmon_irq({ecc_single_evt, ecc_double_evt, quarantine_evt, audit_evt, stuck_evt,
                     flush_done_evt}),
      .o_quarantine_log_pop(quarantine_log_pop),
      .o_stuck_log_pop(stuck_log_pop),
      .o_flush_start(flush_start),
      .o_flush_queue(flush_queue),
      .i_flush_refused(1'b0),
      .i_timeout_valid(timeout_valid),
      .i_timeout_flow(timeout_flow),
      .i_timeout_ticket(timeout_ticket),
      .i_late_valid(late_valid),
      .i_late_flow(late_flow),
      .i_late_ticket(late_ticket)
  );

  // The pacer owns the PORT and CALENDAR tables
  stm_pacer #(
      .PORTS(PORTS)
  ) u_pacer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_datapath_ready(init_done),
      .o_quiet(),
      .o_offer_valid(offer_valid),
      .o_offer_port(offer_port),
      .i_offer_done(1'b0),
      .i_offer_taken(1'b0),
      .i_offer_port('0),
      .i_offer_counted(1'b0),
      .i_offer_left('0),
      .i_port_backlog('0),
      .i_pick_ready(1'b0),
      .i_deq_valid(1'b0),
      .i_deq_port('0),
      .i_deq_desc('0),
      .i_deq_empty(1'b0),
      .o_deq_valid(deq_valid),
      .o_deq_port(deq_port),
      .o_deq_desc(deq_desc),
      .i_crd_valid(1'b0),
      .i_crd_port('0),
      .i_crd_count('0),
      .o_sync_valid(sync_valid),
      .o_sync_port(sync_port),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(cfg_rsp),
      .i_gcfg(gcfg),
      .o_cnt(pacer_cnt_unused),
      .o_resync_evt(pacer_resync_evt),
      .o_switch_busy(switch_busy),
      .o_switch_scan(switch_scan),
      .i_switch_scan_done(switch_scan_done),
      .i_switch_ports('0),
      .o_switch_install(switch_install),
      .i_switch_done(switch_done)
  );

  // Answer the pacer's layout switch as a scheduler with no group moves
  always_ff @(posedge i_clk) begin
    switch_scan_done <= i_rst_n && switch_scan;
    switch_done      <= i_rst_n && switch_install;
  end

  // Counter inputs carry a pattern made from the offset in the specification
  function automatic logic [31:0] pattern(input int offset);
    return 32'hC0DE_0000 | 32'(offset);
  endfunction

  always_comb begin
    order_cnt.tickets = pattern('h100);
    order_cnt.completions = pattern('h104);
    order_cnt.duplicates = pattern('h108);
    order_cnt.late = pattern('h10C);
    order_cnt.out_of_window = pattern('h110);
    order_cnt.skips = pattern('h114);
    order_cnt.released = pattern('h118);
    order_cnt.unordered = pattern('h11C);
    order_cnt.timeouts = pattern('h120);
    order_cnt.ecc_single = '0;
    order_cnt.ecc_double = '0;
    buf_cnt.accepted = pattern('h140);
    buf_cnt.dequeued = pattern('h144);
    buf_cnt.drops[DROP_QUEUE] = pattern('h148);
    buf_cnt.drops[DROP_GROUP] = pattern('h14C);
    buf_cnt.drops[DROP_SHARED] = pattern('h150);
    buf_cnt.drops[DROP_POOL] = pattern('h154);
    buf_cnt.drops[DROP_ERROR] = pattern('h158);
    buf_cnt.drops[DROP_FLUSH] = pattern('h15C);
    buf_cnt.drops[DROP_QUARANTINE] = pattern('h160);
    buf_cnt.free_count = 17'h0_0164;
    errmon_status = '0;
    errmon_status.ecc_single = pattern('h168);
    errmon_status.ecc_double = pattern('h16C);
    errmon_status.ecc_dropped = pattern('h170);
    errmon_status.desc_single = pattern('h1A0);
    errmon_status.desc_double = pattern('h1A4);
    errmon_status.link_single = pattern('h1A8);
    errmon_status.link_double = pattern('h1AC);
    errmon_status.rob_single = pattern('h1B0);
    errmon_status.rob_double = pattern('h1B4);
    errmon_status.flushed = pattern('h174);
    errmon_status.scrub_fixed = pattern('h178);
    errmon_status.flush_count = 17'h0_0084;
    pacer_cnt.sent = pattern('h180);
    pacer_cnt.resyncs = pattern('h184);
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  function automatic void fail(input string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic longint hdr(input string name);
    if (!header.exists(name)) begin
      fail($sformatf("header lacks %s", name));
      return 0;
    end
    return header[name];
  endfunction

  task automatic expect_read(input string name, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(16'(hdr(name)), data, response);
    if (response != 2'b00) fail($sformatf("%s read got response %0d", name, response));
    if (data !== expected) fail($sformatf("%s read 0x%08x, expected 0x%08x", name, data, expected));
  endtask

  task automatic expect_write(input string name, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] response;
    axi_write(16'(hdr(name)), data, 4'hF, response);
    if (response != expected) fail($sformatf("%s write got response %0d", name, response));
  endtask

  task automatic table_command(input longint id, input int index, input logic [63:0] data,
                               input logic [31:0] command, output logic [63:0] result,
                               output logic [31:0] status);
    logic [31:0] word;
    logic [ 1:0] response;
    axi_write(16'(hdr("STM_REG_TBL_ID")), 32'(id), 4'hF, response);
    axi_write(16'(hdr("STM_REG_TBL_INDEX")), 32'(index), 4'hF, response);
    axi_write(16'(hdr("STM_REG_TBL_DATA0")), data[31:0], 4'hF, response);
    axi_write(16'(hdr("STM_REG_TBL_DATA1")), data[63:32], 4'hF, response);
    axi_write(16'(hdr("STM_REG_TBL_CMD")), command, 4'hF, response);
    if (response != 2'b00) fail("TBL_CMD write refused");
    do
      axi_read(16'(hdr("STM_REG_TBL_STATUS")), status, response);
    while ((status & 32'(hdr(
        "STM_TBL_STATUS_BUSY"
    ))) != 0);
    axi_read(16'(hdr("STM_REG_TBL_DATA0")), word, response);
    result[31:0] = word;
    axi_read(16'(hdr("STM_REG_TBL_DATA1")), word, response);
    result[63:32] = word;
  endtask

  task automatic pulse_event(input int which);
    @(negedge i_clk);
    case (which)
      1: reject_evt = 1'b1;
      2: drop_evt = 1'b1;
      3: resync_evt = 1'b1;
      4: ecc_single_evt = 1'b1;
      5: ecc_double_evt = 1'b1;
      6: timeout_valid = 1'b1;
      7: quarantine_evt = 1'b1;
      8: audit_evt = 1'b1;
      9: stuck_evt = 1'b1;
      10: flush_done_evt = 1'b1;
      default: ;
    endcase
    @(negedge i_clk);
    {reject_evt, drop_evt, resync_evt, ecc_single_evt, ecc_double_evt, timeout_valid} = '0;
    {quarantine_evt, audit_evt, stuck_evt, flush_done_evt} = '0;
  endtask

  // Send one report to a log
  task automatic report(input bit late, input logic [11:0] flow, input logic [11:0] ticket);
    @(negedge i_clk);
    if (late) begin
      late_valid  = 1'b1;
      late_flow   = flow;
      late_ticket = ticket;
    end else begin
      timeout_valid  = 1'b1;
      timeout_flow   = flow;
      timeout_ticket = ticket;
    end
    @(negedge i_clk);
    {timeout_valid, late_valid} = '0;
  endtask

  function automatic logic [31:0] log_entry(input logic [11:0] flow, input logic [11:0] ticket);
    return 32'(hdr("STM_LOG_VALID")) | ((32'(flow) & 32'(hdr("STM_LOG_FLOW_MASK"))) << hdr(
        "STM_LOG_FLOW_SHIFT")) | ((32'(ticket) & 32'(hdr("STM_LOG_TICKET_MASK"))) << hdr(
        "STM_LOG_TICKET_SHIFT"));
  endfunction

  // Fill a log past its depth and read it back in order
  task automatic check_log(input bit late);
    string log_name;
    string lost_name;
    int depth;
    logic [11:0] flows[$];
    logic [11:0] tickets[$];
    log_name = late ? "STM_REG_LATE_LOG" : "STM_REG_TIMEOUT_LOG";
    lost_name = late ? "STM_REG_LATE_LOG_LOST" : "STM_REG_TIMEOUT_LOG_LOST";
    depth = int'(hdr("STM_LOG_DEPTH"));
    expect_read(log_name, 32'h0);
    for (int index = 0; index < depth + 3; index++) begin
      logic [11:0] flow = 12'($urandom());
      logic [11:0] ticket = 12'($urandom());
      report(late, flow, ticket);
      if (index < depth) begin
        flows.push_back(flow);
        tickets.push_back(ticket);
      end
    end
    expect_read(lost_name, 32'd3);
    for (int index = 0; index < depth; index++) begin
      expect_read(log_name, log_entry(flows[index], tickets[index]));
    end
    expect_read(log_name, 32'h0);
    report(late, 12'hABC, 12'h123);
    expect_read(log_name, log_entry(12'hABC, 12'h123));
    expect_write(log_name, 32'h0, 2'b10);
  endtask

  // RTL values that the header must repeat
  task automatic collect_rtl();
    rtl["STM_REG_ID"] = 64'(REG_ID);
    rtl["STM_REG_CTRL"] = 64'(REG_CTRL);
    rtl["STM_REG_STATUS"] = 64'(REG_STATUS);
    rtl["STM_REG_IRQ_STATUS"] = 64'(REG_IRQ_STATUS);
    rtl["STM_REG_IRQ_ENABLE"] = 64'(REG_IRQ_ENABLE);
    rtl["STM_REG_TIMEOUT"] = 64'(REG_TIMEOUT);
    rtl["STM_REG_RESYNC_INTERVAL"] = 64'(REG_RESYNC_INTERVAL);
    rtl["STM_REG_WATCHDOG_INTERVAL"] = 64'(REG_WATCHDOG_INTERVAL);
    rtl["STM_REG_SHARED_MAX"] = 64'(REG_SHARED_MAX);
    rtl["STM_REG_ENGINE_LIFETIME"] = 64'(REG_ENGINE_LIFETIME);
    rtl["STM_REG_TBL_ID"] = 64'(REG_TBL_ID);
    rtl["STM_REG_TBL_INDEX"] = 64'(REG_TBL_INDEX);
    rtl["STM_REG_TBL_DATA0"] = 64'(REG_TBL_DATA0);
    rtl["STM_REG_TBL_DATA1"] = 64'(REG_TBL_DATA1);
    rtl["STM_REG_TBL_CMD"] = 64'(REG_TBL_CMD);
    rtl["STM_REG_TBL_STATUS"] = 64'(REG_TBL_STATUS);
    rtl["STM_REG_TIMEOUT_LOG"] = 64'(REG_TIMEOUT_LOG);
    rtl["STM_REG_TIMEOUT_LOG_LOST"] = 64'(REG_TIMEOUT_LOG_LOST);
    rtl["STM_REG_LATE_LOG"] = 64'(REG_LATE_LOG);
    rtl["STM_REG_LATE_LOG_LOST"] = 64'(REG_LATE_LOG_LOST);
    rtl["STM_REG_QUARANTINE_LOG"] = 64'(REG_QUARANTINE_LOG);
    rtl["STM_REG_AUDIT_STATUS"] = 64'(REG_AUDIT_STATUS);
    rtl["STM_REG_STUCK_LOG"] = 64'(REG_STUCK_LOG);
    rtl["STM_REG_ECC_ADDR_DESC"] = 64'(REG_ECC_ADDR_DESC);
    rtl["STM_REG_ECC_ADDR_LINK0"] = 64'(REG_ECC_ADDR_LINK0);
    rtl["STM_REG_ECC_ADDR_LINK1"] = 64'(REG_ECC_ADDR_LINK1);
    rtl["STM_REG_ECC_ADDR_ROB"] = 64'(REG_ECC_ADDR_ROB);
    rtl["STM_REG_CNT_ECC_DROPPED"] = 64'(REG_CNT_ECC_DROPPED);
    rtl["STM_REG_CNT_ECC_DESC_SINGLE"] = 64'(REG_CNT_ECC_DESC_SINGLE);
    rtl["STM_REG_CNT_ECC_DESC_DOUBLE"] = 64'(REG_CNT_ECC_DESC_DOUBLE);
    rtl["STM_REG_CNT_ECC_LINK_SINGLE"] = 64'(REG_CNT_ECC_LINK_SINGLE);
    rtl["STM_REG_CNT_ECC_LINK_DOUBLE"] = 64'(REG_CNT_ECC_LINK_DOUBLE);
    rtl["STM_REG_CNT_ECC_ROB_SINGLE"] = 64'(REG_CNT_ECC_ROB_SINGLE);
    rtl["STM_REG_CNT_ECC_ROB_DOUBLE"] = 64'(REG_CNT_ECC_ROB_DOUBLE);
    rtl["STM_ECC_ADDR_DOUBLE"] = 64'(1) << ECC_ADDR_DOUBLE;
    rtl["STM_ECC_ADDR_VALID"] = 64'(1) << ECC_ADDR_VALID;
    rtl["STM_REG_CNT_TICKETS"] = 64'(REG_CNT_TICKETS);
    rtl["STM_REG_CNT_COMPLETIONS"] = 64'(REG_CNT_COMPLETIONS);
    rtl["STM_REG_CNT_DUPLICATES"] = 64'(REG_CNT_DUPLICATES);
    rtl["STM_REG_CNT_LATE"] = 64'(REG_CNT_LATE);
    rtl["STM_REG_CNT_OUT_OF_WINDOW"] = 64'(REG_CNT_OUT_OF_WINDOW);
    rtl["STM_REG_CNT_SKIPS"] = 64'(REG_CNT_SKIPS);
    rtl["STM_REG_CNT_RELEASED"] = 64'(REG_CNT_RELEASED);
    rtl["STM_REG_CNT_UNORDERED"] = 64'(REG_CNT_UNORDERED);
    rtl["STM_REG_CNT_TIMEOUTS"] = 64'(REG_CNT_TIMEOUTS);
    rtl["STM_REG_CNT_ACCEPTED"] = 64'(REG_CNT_ACCEPTED);
    rtl["STM_REG_CNT_DEQUEUED"] = 64'(REG_CNT_DEQUEUED);
    rtl["STM_REG_CNT_DROP_QUEUE"] = 64'(REG_CNT_DROP_QUEUE);
    rtl["STM_REG_CNT_DROP_GROUP"] = 64'(REG_CNT_DROP_GROUP);
    rtl["STM_REG_CNT_DROP_SHARED"] = 64'(REG_CNT_DROP_SHARED);
    rtl["STM_REG_CNT_DROP_POOL"] = 64'(REG_CNT_DROP_POOL);
    rtl["STM_REG_CNT_DROP_ERROR"] = 64'(REG_CNT_DROP_ERROR);
    rtl["STM_REG_CNT_DROP_FLUSH"] = 64'(REG_CNT_DROP_FLUSH);
    rtl["STM_REG_CNT_DROP_QUARANTINE"] = 64'(REG_CNT_DROP_QUARANTINE);
    rtl["STM_REG_FREE_COUNT"] = 64'(REG_FREE_COUNT);
    rtl["STM_REG_CNT_ECC_SINGLE"] = 64'(REG_CNT_ECC_SINGLE);
    rtl["STM_REG_CNT_ECC_DOUBLE"] = 64'(REG_CNT_ECC_DOUBLE);
    rtl["STM_REG_CNT_SENT"] = 64'(REG_CNT_SENT);
    rtl["STM_REG_CNT_RESYNCS"] = 64'(REG_CNT_RESYNCS);
    rtl["STM_ID_VALUE"] = 64'(ID_VALUE);
    rtl["STM_TIMEOUT_RESET"] = 64'(TIMEOUT_RESET);
    rtl["STM_RESYNC_INTERVAL_RESET"] = 64'(RESYNC_INTERVAL_RESET);
    rtl["STM_WATCHDOG_INTERVAL_RESET"] = 64'(WATCHDOG_INTERVAL_RESET);
    rtl["STM_SHARED_MAX_RESET"] = 64'(SHARED_MAX_RESET);
    rtl["STM_ENGINE_LIFETIME_RESET"] = 64'(ENGINE_LIFETIME_RESET);
    rtl["STM_CTRL_SOFT_RESET_SHIFT"] = 64'(CTRL_SOFT_RESET);
    rtl["STM_CTRL_SOFT_RESET_MASK"] = 64'(1) << CTRL_SOFT_RESET;
    rtl["STM_STATUS_INIT_DONE_SHIFT"] = 64'(STATUS_INIT_DONE);
    rtl["STM_STATUS_INIT_DONE_MASK"] = 64'(1) << STATUS_INIT_DONE;
    rtl["STM_IRQ_INIT_DONE_SHIFT"] = 64'(IRQ_INIT_DONE);
    rtl["STM_IRQ_REJECT_SHIFT"] = 64'(IRQ_REJECT);
    rtl["STM_IRQ_DROP_SHIFT"] = 64'(IRQ_DROP);
    rtl["STM_IRQ_RESYNC_SHIFT"] = 64'(IRQ_RESYNC);
    rtl["STM_IRQ_ECC_SINGLE_SHIFT"] = 64'(IRQ_ECC_SINGLE);
    rtl["STM_IRQ_ECC_DOUBLE_SHIFT"] = 64'(IRQ_ECC_DOUBLE);
    rtl["STM_IRQ_TIMEOUT_SHIFT"] = 64'(IRQ_TIMEOUT);
    rtl["STM_IRQ_QUARANTINE_SHIFT"] = 64'(IRQ_QUARANTINE);
    rtl["STM_IRQ_AUDIT_SHIFT"] = 64'(IRQ_AUDIT);
    rtl["STM_IRQ_STUCK_SHIFT"] = 64'(IRQ_STUCK);
    rtl["STM_IRQ_QUARANTINE"] = 64'(1) << IRQ_QUARANTINE;
    rtl["STM_IRQ_AUDIT"] = 64'(1) << IRQ_AUDIT;
    rtl["STM_IRQ_STUCK"] = 64'(1) << IRQ_STUCK;
    rtl["STM_IRQ_FLUSH_DONE_SHIFT"] = 64'(IRQ_FLUSH_DONE);
    rtl["STM_IRQ_FLUSH_DONE"] = 64'(1) << IRQ_FLUSH_DONE;
    rtl["STM_REG_FLUSH"] = 64'(REG_FLUSH);
    rtl["STM_REG_FLUSH_COUNT"] = 64'(REG_FLUSH_COUNT);
    rtl["STM_REG_CNT_FLUSHED"] = 64'(REG_CNT_FLUSHED);
    rtl["STM_REG_CNT_SCRUB_FIXED"] = 64'(REG_CNT_SCRUB_FIXED);
    rtl["STM_FLUSH_START"] = 64'(1) << FLUSH_START;
    rtl["STM_IRQ_INIT_DONE"] = 64'(1) << IRQ_INIT_DONE;
    rtl["STM_IRQ_REJECT"] = 64'(1) << IRQ_REJECT;
    rtl["STM_IRQ_DROP"] = 64'(1) << IRQ_DROP;
    rtl["STM_IRQ_RESYNC"] = 64'(1) << IRQ_RESYNC;
    rtl["STM_IRQ_ECC_SINGLE"] = 64'(1) << IRQ_ECC_SINGLE;
    rtl["STM_IRQ_ECC_DOUBLE"] = 64'(1) << IRQ_ECC_DOUBLE;
    rtl["STM_IRQ_TIMEOUT"] = 64'(1) << IRQ_TIMEOUT;
    rtl["STM_IRQ_ALL"] = (64'(1) << IRQ_BITS) - 1;
    rtl["STM_SHARED_MAX_MASK"] = (64'(1) << SHARED_MAX_W) - 1;
    rtl["STM_LOG_DEPTH"] = 64'(LOG_DEPTH);
    rtl["STM_LOG_VALID"] = 64'(1) << LOG_VALID;
    rtl["STM_LOG_FLOW_SHIFT"] = 64'(LOG_FLOW_LSB);
    rtl["STM_LOG_FLOW_MASK"] = 64'('hFFF);
    rtl["STM_LOG_TICKET_SHIFT"] = 64'(LOG_TICKET_LSB);
    rtl["STM_LOG_TICKET_MASK"] = 64'('hFFF);
    rtl["STM_TBL_ID_MASK"] = (64'(1) << TBL_ID_W) - 1;
    rtl["STM_TBL_INDEX_MASK"] = (64'(1) << TBL_INDEX_W) - 1;
    rtl["STM_TBL_CMD_READ"] = 64'(1) << TBL_CMD_READ;
    rtl["STM_TBL_CMD_WRITE"] = 64'(1) << TBL_CMD_WRITE;
    rtl["STM_TBL_STATUS_BUSY"] = 64'(1) << TBL_STATUS_BUSY;
    rtl["STM_TBL_STATUS_ERROR"] = 64'(1) << TBL_STATUS_ERROR;
    rtl["STM_TBL_FLOW"] = 64'(TBL_FLOW);
    rtl["STM_TBL_QUEUE"] = 64'(TBL_QUEUE);
    rtl["STM_TBL_QUEUE_STAT"] = 64'(TBL_QUEUE_STAT);
    rtl["STM_TBL_QUEUE_DROP"] = 64'(TBL_QUEUE_DROP);
    rtl["STM_TBL_GROUP_ADM"] = 64'(TBL_GROUP_ADM);
    rtl["STM_TBL_QUEUE_SCHED"] = 64'(TBL_QUEUE_SCHED);
    rtl["STM_TBL_GROUP_SCHED"] = 64'(TBL_GROUP_SCHED);
    rtl["STM_TBL_PORT"] = 64'(TBL_PORT);
    rtl["STM_TBL_CALENDAR"] = 64'(TBL_CALENDAR);
    rtl["STM_TBL_LAYOUT_CAL"] = 64'(TBL_LAYOUT_CAL);
    rtl["STM_TBL_LAYOUT_PORT"] = 64'(TBL_LAYOUT_PORT);
    rtl["STM_TBL_LAYOUT"] = 64'(TBL_LAYOUT);
    rtl["STM_TBL_PORT_SCHED"] = 64'(TBL_PORT_SCHED);
    rtl["STM_TBL_QUEUE_SHAPE"] = 64'(TBL_QUEUE_SHAPE);
    rtl["STM_TBL_GROUP_SHAPE"] = 64'(TBL_GROUP_SHAPE);
    rtl["STM_TBL_PORT_SHAPE"] = 64'(TBL_PORT_SHAPE);
    rtl["STM_TBL_LAYOUT_GRP"] = 64'(TBL_LAYOUT_GRP);

    // Field widths that the shared package fixes
    rtl["STM_GROUP_MODE_SHAPED"] = 64'(ARB_SHAPED);
    rtl["STM_QUANTUM_MIN"] = 64'(LEN_MAX);
    rtl["STM_QUEUE_SCHED_PRIORITY_MASK"] = (64'(1) << PRIO_W) - 1;
    rtl["STM_QUEUE_SCHED_QUANTUM_MASK"] = (64'(1) << QUANTUM_W) - 1;
    rtl["STM_GROUP_SCHED_PRIORITY_MASK"] = (64'(1) << PRIO_W) - 1;
    rtl["STM_GROUP_SCHED_QUANTUM_MASK"] = (64'(1) << QUANTUM_W) - 1;
    rtl["STM_GROUP_SCHED_PORT_MASK"] = (64'(1) << PORT_W) - 1;
    rtl["STM_PORT_SCHED_MODE_MASK"] = (64'(1) << $bits(stm_arb_e)) - 1;
    rtl["STM_SHAPE_RATE_MASK"] = (64'(1) << RATE_W) - 1;
    rtl["STM_SHAPE_RATE_FRACTION_BITS"] = 64'(RATE_FRAC);
    rtl["STM_SHAPE_RATE_MIN"] = 64'(RATE_MIN);
    rtl["STM_SHAPE_BURST_MASK"] = (64'(1) << BURST_W) - 1;
    rtl["STM_SHAPE_BURST_MIN"] = 64'(LEN_MAX);
    rtl["STM_QUEUE_GROUP_MASK"] = (64'(1) << GROUP_W) - 1;
    rtl["STM_QUEUE_MAXIMUM_MASK"] = (64'(1) << COUNT_W) - 1;
    rtl["STM_QUEUE_RESERVED_MASK"] = (64'(1) << COUNT_W) - 1;
    rtl["STM_QUEUE_STAT_LENGTH_MASK"] = (64'(1) << COUNT_W) - 1;
    rtl["STM_GROUP_ADM_MAXIMUM_MASK"] = (64'(1) << COUNT_W) - 1;
    rtl["STM_GROUP_ADM_OCCUPANCY_MASK"] = (64'(1) << COUNT_W) - 1;
    rtl["STM_FLOW_NEXT_TICKET_MASK"] = (64'(1) << TICKET_W) - 1;
    rtl["STM_FLOW_NOW_SERVING_MASK"] = (64'(1) << TICKET_W) - 1;
    rtl["STM_FLOW_BOUNDARY_MASK"] = (64'(1) << TICKET_W) - 1;
    rtl["STM_PORT_LIMIT_MASK"] = (64'(1) << CREDIT_W) - 1;
    rtl["STM_PORT_SENT_MASK"] = (64'(1) << CREDIT_W) - 1;
    rtl["STM_PORT_CONSUMED_MASK"] = (64'(1) << CREDIT_W) - 1;
    rtl["STM_CALENDAR_PORT_MASK"] = (64'(1) << PORT_W) - 1;
    rtl["STM_LAYOUT_CAL_PORT_MASK"] = (64'(1) << PORT_W) - 1;
    rtl["STM_LAYOUT_PORT_LIMIT_MASK"] = (64'(1) << CREDIT_W) - 1;
    rtl["STM_LAYOUT_GRP_PORT_MASK"] = (64'(1) << PORT_W) - 1;
    rtl["STM_CALENDAR_SLOTS"] = 64'(CALENDAR_SLOTS);
    rtl["STM_GROUP_MODE_SP"] = 64'(ARB_SP);
    rtl["STM_GROUP_MODE_DWRR"] = 64'(ARB_DWRR);
  endtask

  // Compare every header entry with the RTL
  task automatic compare_header();
    int checked;
    int unchecked;
    checked   = 0;
    unchecked = 0;
    for (int index = 0; index < hdr_count(); index++) begin
      header[hdr_name(index)] = hdr_value(index);
    end
    $display("header holds %0d entries", header.num());
    foreach (rtl[name]) begin
      if (!header.exists(name)) fail($sformatf("header lacks %s", name));
    end
    foreach (header[name]) begin
      if (rtl.exists(name)) begin
        if (header[name] != rtl[name]) begin
          fail($sformatf(
               "%s is 0x%0x in the header, 0x%0x in the RTL", name, header[name], rtl[name]));
        end
        checked++;
      end else if (!(name.substr(0, 8) inside {"STM_PORT_", "STM_CALEN", "STM_LAYOU"})) begin
        $display("  not held in the RTL packages, left to the top-level header tests: %s", name);
        unchecked++;
      end
    end
    $display("compared %0d header entries with the RTL packages, %0d left to the top-level tests",
             checked, unchecked);
  endtask

  // Check the header against register behaviour
  task automatic check_behaviour();
    logic   [31:0] data;
    logic   [ 1:0] response;
    logic   [63:0] result;
    logic   [31:0] status;
    longint        limit_shift;
    longint        limit_mask;
    longint        port_shift;
    longint        port_mask;

    $display("reset values and counters");
    expect_read("STM_REG_ID", 32'(hdr("STM_ID_VALUE")));
    expect_read("STM_REG_CTRL", 32'h0);
    expect_read("STM_REG_TIMEOUT", 32'(hdr("STM_TIMEOUT_RESET")));
    expect_read("STM_REG_RESYNC_INTERVAL", 32'(hdr("STM_RESYNC_INTERVAL_RESET")));
    expect_read("STM_REG_WATCHDOG_INTERVAL", 32'(hdr("STM_WATCHDOG_INTERVAL_RESET")));
    expect_read("STM_REG_SHARED_MAX", 32'(hdr("STM_SHARED_MAX_RESET")));
    expect_read("STM_REG_ENGINE_LIFETIME", 32'(hdr("STM_ENGINE_LIFETIME_RESET")));
    expect_read("STM_REG_STATUS", 32'(hdr("STM_STATUS_INIT_DONE_MASK")));
    foreach (header[name]) begin
      if ((name.substr(0, 11) == "STM_REG_CNT_") || (name == "STM_REG_FREE_COUNT")) begin
        logic [31:0] expected;
        expected = (name == "STM_REG_FREE_COUNT") ? 32'h164 : pattern(int'(header[name]));
        expect_read(name, expected);
      end
    end

    $display("writable fields");
    expect_write("STM_REG_SHARED_MAX", 32'hFFFF_FFFF, 2'b00);
    expect_read("STM_REG_SHARED_MAX", 32'(hdr("STM_SHARED_MAX_MASK")));
    expect_write("STM_REG_IRQ_ENABLE", 32'hFFFF_FFFF, 2'b00);
    expect_read("STM_REG_IRQ_ENABLE", 32'(hdr("STM_IRQ_ALL")));
    expect_write("STM_REG_ENGINE_LIFETIME", 32'h1234_5678, 2'b00);
    expect_read("STM_REG_ENGINE_LIFETIME", 32'h1234_5678);
    if (gcfg.engine_lifetime != 32'h1234_5678) fail("ENGINE_LIFETIME does not reach o_gcfg");
    expect_write("STM_REG_TIMEOUT", 32'h0000_0040, 2'b00);
    if (gcfg.timeout != 32'h0000_0040) fail("TIMEOUT does not reach o_gcfg");
    expect_write("STM_REG_TBL_ID", 32'hFFFF_FFFF, 2'b00);
    expect_read("STM_REG_TBL_ID", 32'(hdr("STM_TBL_ID_MASK")));
    expect_write("STM_REG_TBL_INDEX", 32'hFFFF_FFFF, 2'b00);
    expect_read("STM_REG_TBL_INDEX", 32'(hdr("STM_TBL_INDEX_MASK")));
    expect_write("STM_REG_ID", 32'h0, 2'b10);
    expect_write("STM_REG_TBL_STATUS", 32'h0, 2'b10);
    expect_write("STM_REG_CNT_SENT", 32'h0, 2'b10);

    $display("interrupt bits");
    expect_write("STM_REG_IRQ_STATUS", 32'(hdr("STM_IRQ_ALL")), 2'b00);
    expect_read("STM_REG_IRQ_STATUS", 32'h0);
    begin
      string bit_names[11];
      bit_names = '{
          "",
          "STM_IRQ_REJECT",
          "STM_IRQ_DROP",
          "STM_IRQ_RESYNC",
          "STM_IRQ_ECC_SINGLE",
          "STM_IRQ_ECC_DOUBLE",
          "STM_IRQ_TIMEOUT",
          "STM_IRQ_QUARANTINE",
          "STM_IRQ_AUDIT",
          "STM_IRQ_STUCK",
          "STM_IRQ_FLUSH_DONE"
      };
      for (int which = 1; which < 11; which++) begin
        pulse_event(which);
        expect_read("STM_REG_IRQ_STATUS", 32'(hdr(bit_names[which])));
        if (!irq) fail($sformatf("%s did not raise the interrupt", bit_names[which]));
        expect_write("STM_REG_IRQ_STATUS", 32'(hdr(bit_names[which])), 2'b00);
        expect_read("STM_REG_IRQ_STATUS", 32'h0);
      end
    end

    $display("timeout and late logs");
    expect_write("STM_REG_IRQ_STATUS", 32'(hdr("STM_IRQ_ALL")), 2'b00);
    while (1) begin
      logic [31:0] drained;
      axi_read(16'(hdr("STM_REG_TIMEOUT_LOG")), drained, response);
      if (drained == 0) break;
    end
    check_log(1'b0);
    check_log(1'b1);

    $display("table window through PORT and CALENDAR");
    limit_shift = hdr("STM_PORT_LIMIT_SHIFT");
    limit_mask  = hdr("STM_PORT_LIMIT_MASK");
    port_shift  = hdr("STM_CALENDAR_PORT_SHIFT");
    port_mask   = hdr("STM_CALENDAR_PORT_MASK");
    table_command(hdr("STM_TBL_PORT"), 5, '0, 32'(hdr("STM_TBL_CMD_READ")), result, status);
    if (status != 0) fail($sformatf("PORT read status 0x%0x", status));
    if (((result >> limit_shift) & limit_mask) != hdr("STM_PORT_LIMIT_RESET")) begin
      fail($sformatf("PORT limit reads 0x%0x", result));
    end
    if (((result >> hdr("STM_PORT_SENT_SHIFT")) & hdr("STM_PORT_SENT_MASK")) != 0) begin
      fail("PORT sent is not 0");
    end
    if (((result >> hdr("STM_PORT_CONSUMED_SHIFT")) & hdr("STM_PORT_CONSUMED_MASK")) != 0) begin
      fail("PORT consumed is not 0");
    end
    table_command(hdr("STM_TBL_PORT"), 5, 64'(12345) << limit_shift, 32'(hdr("STM_TBL_CMD_WRITE")),
                  result, status);
    table_command(hdr("STM_TBL_PORT"), 5, '0, 32'(hdr("STM_TBL_CMD_READ")), result, status);
    if (((result >> limit_shift) & limit_mask) != 12345) fail("PORT limit write lost");
    table_command(hdr("STM_TBL_CALENDAR"), 3, '0, 32'(hdr("STM_TBL_CMD_READ")), result, status);
    if (((result >> port_shift) & port_mask) != 3) fail("CALENDAR slot 3 does not name port 3");
    table_command(hdr("STM_TBL_CALENDAR"), 3, 64'(9) << port_shift, 32'(hdr("STM_TBL_CMD_WRITE")),
                  result, status);
    table_command(hdr("STM_TBL_CALENDAR"), 3, '0, 32'(hdr("STM_TBL_CMD_READ")), result, status);
    if (((result >> port_shift) & port_mask) != 9) fail("CALENDAR write lost");

    $display("layout switch through LAYOUT_PORT, LAYOUT_CAL and LAYOUT");
    begin
      longint shadow_limit_shift = hdr("STM_LAYOUT_PORT_LIMIT_SHIFT");
      longint shadow_limit_mask = hdr("STM_LAYOUT_PORT_LIMIT_MASK");
      longint shadow_port_shift = hdr("STM_LAYOUT_CAL_PORT_SHIFT");
      longint shadow_port_mask = hdr("STM_LAYOUT_CAL_PORT_MASK");
      logic [31:0] read_command = 32'(hdr("STM_TBL_CMD_READ"));
      logic [31:0] write_command = 32'(hdr("STM_TBL_CMD_WRITE"));
      table_command(hdr("STM_TBL_LAYOUT_PORT"), 5, '0, read_command, result, status);
      if (((result >> shadow_limit_shift) & shadow_limit_mask) != 12345)
        fail("PORT write did not reach LAYOUT_PORT");
      table_command(hdr("STM_TBL_LAYOUT_CAL"), 3, '0, read_command, result, status);
      if (((result >> shadow_port_shift) & shadow_port_mask) != 9)
        fail("CALENDAR write did not reach LAYOUT_CAL");
      table_command(hdr("STM_TBL_LAYOUT_CAL"), 3, 64'(6) << shadow_port_shift, write_command,
                    result, status);
      table_command(hdr("STM_TBL_LAYOUT"), 0, 64'(hdr("STM_LAYOUT_START")), write_command, result,
                    status);
      if (status != 0) fail($sformatf("LAYOUT start status 0x%0x", status));
      do table_command(hdr("STM_TBL_LAYOUT"), 0, '0, read_command, result, status);
      while ((result & hdr("STM_LAYOUT_BUSY")) != 0);
      if (((result >> hdr("STM_LAYOUT_SWITCHES_SHIFT")) & hdr("STM_LAYOUT_SWITCHES_MASK")) != 1)
        fail($sformatf("LAYOUT reads 0x%0x after one switch", result));
      table_command(hdr("STM_TBL_CALENDAR"), 3, '0, read_command, result, status);
      if (((result >> port_shift) & port_mask) != 6) fail("switch did not install LAYOUT_CAL");
    end
    table_command(hdr("STM_TBL_CALENDAR"), int'(hdr("STM_CALENDAR_SLOTS")), '0, 32'(hdr(
                  "STM_TBL_CMD_READ")), result, status);
    if (status != 32'(hdr("STM_TBL_STATUS_ERROR"))) fail("slot beyond the calendar not refused");
    table_command(64'h77, 0, '0, 32'(hdr("STM_TBL_CMD_READ")), result, status);
    if (status != 32'(hdr("STM_TBL_STATUS_ERROR"))) fail("unknown table not refused");
  endtask

  initial begin
    string test;
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;

    // Refuse a test name other than the bench's one test
    if ($value$plusargs("TEST=%s", test) && test != "header") begin
      $display("TEST FAILED: unknown test %s", test);
      $finish;
    end
    void'($urandom(seed));
    {awvalid, wvalid, bready, arvalid, rready} = '0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    {reject_evt, drop_evt, resync_evt, ecc_single_evt, ecc_double_evt} = '0;
    {quarantine_evt, audit_evt, stuck_evt, flush_done_evt} = '0;
    {timeout_valid, late_valid} = '0;
    {timeout_flow, timeout_ticket, late_flow, late_ticket} = '0;
    init_done = 1'b0;
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (3) @(negedge i_clk);
    init_done = 1'b1;

    $display("comparing the header with the RTL packages");
    collect_rtl();
    compare_header();
    check_behaviour();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d header mismatches", errors);
    $finish;
  end

endmodule
