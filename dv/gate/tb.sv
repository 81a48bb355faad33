// Gate-level reset check

module tb;
  timeunit 1ns; timeprecision 1ps;

  import stm_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DEFAULT_CHECK_CYCLES = 4500;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design ports, every input held idle
  logic                tkt_ready;
  logic                tkt_rsp_valid;
  logic [  FLOW_W-1:0] tkt_rsp_flow;
  logic [TICKET_W-1:0] tkt_rsp_ticket;
  logic                cpl_ready;
  logic                deq_valid;
  logic [  PORT_W-1:0] deq_port;
  logic [  DESC_W-1:0] deq_desc;
  logic                sync_valid;
  logic [  PORT_W-1:0] sync_port;
  logic                axil_awready;
  logic                axil_wready;
  logic                axil_bvalid;
  logic [         1:0] axil_bresp;
  logic                axil_arready;
  logic                axil_rvalid;
  logic [        31:0] axil_rdata;
  logic [         1:0] axil_rresp;
  logic                irq;

  stm_top dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tkt_valid(1'b0),
      .i_tkt_flow('0),
      .o_tkt_ready(tkt_ready),
      .o_tkt_rsp_valid(tkt_rsp_valid),
      .o_tkt_rsp_flow(tkt_rsp_flow),
      .o_tkt_rsp_ticket(tkt_rsp_ticket),
      .i_cpl_valid(1'b0),
      .o_cpl_ready(cpl_ready),
      .i_cpl_flow('0),
      .i_cpl_ticket('0),
      .i_cpl_skip(1'b0),
      .i_cpl_desc('0),
      .o_deq_valid(deq_valid),
      .o_deq_port(deq_port),
      .o_deq_desc(deq_desc),
      .i_crd_valid(1'b0),
      .i_crd_port('0),
      .i_crd_count('0),
      .o_sync_valid(sync_valid),
      .o_sync_port(sync_port),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr('0),
      .i_axil_awprot('0),
      .i_axil_wvalid(1'b0),
      .o_axil_wready(axil_wready),
      .i_axil_wdata('0),
      .i_axil_wstrb('0),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(1'b0),
      .o_axil_bresp(axil_bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(axil_arready),
      .i_axil_araddr('0),
      .i_axil_arprot('0),
      .o_axil_rvalid(axil_rvalid),
      .i_axil_rready(1'b0),
      .o_axil_rdata(axil_rdata),
      .o_axil_rresp(axil_rresp),
      .o_irq(irq)
  );

  // Control outputs, in a fixed order for the report
  localparam int CONTROLS = 11;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "o_tkt_ready", "o_tkt_rsp_valid", "o_cpl_ready", "o_deq_valid", "o_sync_valid",
      "o_axil_awready", "o_axil_wready", "o_axil_bvalid", "o_axil_arready", "o_axil_rvalid", "o_irq"
  };

  wire [CONTROLS-1:0] controls = {
    irq, axil_rvalid, axil_arready, axil_bvalid, axil_wready, axil_awready,
    sync_valid, deq_valid, cpl_ready, tkt_rsp_valid, tkt_ready
  };

  int errors = 0;
  int check_cycles = DEFAULT_CHECK_CYCLES;
  bit unknown_seen[CONTROLS];
  bit tkt_ready_seen = 1'b0;
  bit cpl_ready_seen = 1'b0;

  // Report each control output the first time that it is unknown
  task automatic check_controls(input string phase);
    for (int index = 0; index < CONTROLS; index++) begin
      if ($isunknown(controls[index]) && !unknown_seen[index]) begin
        unknown_seen[index] = 1'b1;
        errors++;
        $display("ERROR [%0d] %s is %b %s", cycle, CONTROL_NAMES[index], controls[index], phase);
      end
    end
    if (tkt_ready === 1'b1) tkt_ready_seen = 1'b1;
    if (cpl_ready === 1'b1) cpl_ready_seen = 1'b1;
  endtask

  initial begin
    longint start;
    void'($value$plusargs("CHECK_CYCLES=%d", check_cycles));
    $display("[0] reset for %0d cycles from unknown state, then %0d cycles of checks", RESET_CYCLES,
             check_cycles);

    // Show the state before the first edge, which starts unknown
    #0.5;
    $display("[%0d] control outputs before the first clock edge: %b (o_irq first)", cycle, controls);

    // Hold reset from time zero, and sample away from the clock edge
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_controls("in the last reset cycle");
    rst_n = 1'b1;
    $display("[%0d] reset released", cycle);

    // Check every cycle after reset, through the initialization sweep
    start = cycle;
    while (cycle - start < check_cycles) begin
      @(negedge clk);
      check_controls("after reset");
      if ((cycle - start) % 1000 == 0) $display("[%0d] %0d cycles after reset", cycle, cycle - start);
    end
    for (int index = 0; index < CONTROLS; index++)
      $display("[%0d] %s = %b", cycle, CONTROL_NAMES[index], controls[index]);

    // Expect the block to leave its sweep, so that the outputs were seen in use
    if (!tkt_ready_seen || !cpl_ready_seen) begin
      errors++;
      $display("ERROR [%0d] ticket or completion ready never rose after reset", cycle);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
