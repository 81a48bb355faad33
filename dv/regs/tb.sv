// Register unit bench

module tb;
  import stm_pkg::*;
  import stm_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ACK_LIMIT = 64;
  localparam int END_SLACK = 32;
  localparam int DESCRIPTORS = 65536;

  // Table window commands and status bits
  localparam logic [31:0] CMD_READ = 32'h1;
  localparam logic [31:0] CMD_WRITE = 32'h2;
  localparam logic [31:0] STATUS_BUSY = 32'h1;
  localparam logic [31:0] STATUS_ERROR = 32'h2;

  logic                i_clk;
  logic                i_rst_n;
  logic                awvalid;
  logic                awready;
  logic         [15:0] awaddr;
  logic                wvalid;
  logic                wready;
  logic         [31:0] wdata;
  logic         [ 3:0] wstrb;
  logic                bvalid;
  logic                bready;
  logic         [ 1:0] bresp;
  logic                arvalid;
  logic                arready;
  logic         [15:0] araddr;
  logic                rvalid;
  logic                rready;
  logic         [31:0] rdata;
  logic         [ 1:0] rresp;
  logic                irq;
  stm_cfg_req_t        cfg_req;
  stm_cfg_rsp_t        cfg_rsp;
  stm_gcfg_t           gcfg;
  logic                init_done;
  logic                quiet;
  logic                switch_busy;
  logic                restart;
  logic                datapath_ready;
  stm_buf_cnt_t        buf_cnt;
  logic                reject_evt;
  logic                drop_evt;
  logic                resync_evt;
  logic                ecc_single_evt;
  logic                ecc_double_evt;
  logic                quarantine_evt;
  logic                audit_evt;
  logic                stuck_evt;
  logic                flush_done_evt;
  logic                timeout_valid;

  int                  errors;
  int                  seed;
  longint              cycle;

  // Owner model: answer after a set delay, or never when the delay is negative
  int                  owner_delay;
  logic                owner_error;
  logic         [63:0] owner_data;
  int                  requests;
  longint              request_cycle;
  stm_cfg_req_t        last_request;

  initial i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  stm_regs dut (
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
      .i_quiet(quiet),
      .i_switch_busy(switch_busy),
      .o_restart(restart),
      .o_datapath_ready(datapath_ready),
      .i_order_cnt('0),
      .i_buf_cnt(buf_cnt),
      .i_pacer_cnt('0),
      .i_reject_evt(reject_evt),
      .i_drop_evt(drop_evt),
      .i_resync_evt(resync_evt),
      .i_errmon('0),
      .i_errmon_irq({ecc_single_evt, ecc_double_evt, quarantine_evt, audit_evt, stuck_evt,
                     flush_done_evt}),
      .o_quarantine_log_pop(),
      .o_stuck_log_pop(),
      .o_flush_start(),
      .o_flush_queue(),
      .i_flush_refused(1'b0),
      .i_timeout_valid(timeout_valid),
      .i_timeout_flow('0),
      .i_timeout_ticket('0),
      .i_late_valid(1'b0),
      .i_late_flow('0),
      .i_late_ticket('0)
  );

  // Counters read 0 except the free count, which reads the full pool
  always_comb begin
    buf_cnt = '0;
    buf_cnt.free_count = COUNT_W'(DESCRIPTORS);
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  always @(posedge i_clk) cycle <= cycle + 1;

  // Owner of every table
  initial begin
    cfg_rsp = '0;
    forever begin
      @(posedge i_clk);
      if (i_rst_n && cfg_req.valid) begin
        requests++;
        request_cycle = cycle;
        last_request  = cfg_req;
        if (owner_delay >= 0) begin
          fork
            begin
              repeat (owner_delay - 1) @(negedge i_clk);
              @(negedge i_clk);
              cfg_rsp.ack   = 1'b1;
              cfg_rsp.error = owner_error;
              cfg_rsp.data  = owner_data;
              @(negedge i_clk);
              cfg_rsp = '0;
            end
          join_none
        end
      end
    end
  end

  function automatic void fail(input string message);
    $error("%s", message);
    errors++;
  endfunction

  `include "tb_axil_master.svh"
  `include "tb_access.svh"
  `include "tb_soft.svh"

  // Read with the response checked, and give the cycle of the read data
  task automatic axi_read_checked(input logic [15:0] address, output logic [31:0] data,
                                  output longint seen);
    logic [1:0] response;
    axi_read(address, data, response);
    seen = cycle - 1;
    if (response != 2'b00) fail($sformatf("read of 0x%04x got response %0d", address, response));
  endtask

  // Run one command and check when and how it ends
  task automatic run_command(input bit write, input int delay, input bit error);
    logic   [ 7:0] table_id;
    logic   [15:0] index;
    logic   [63:0] data;
    logic   [31:0] status;
    logic   [31:0] word;
    logic   [ 1:0] response;
    longint        seen;
    longint        done_cycle;
    bit            expect_error;
    int            sent_before;

    // Pick a writable entry that every table has
    table_id = 8'($urandom_range(1, 9));
    if (write && table_id == 8'h03) table_id = 8'h02;
    index = 16'($urandom_range(0, 15));
    data = {$urandom(), $urandom()};
    owner_delay = delay;
    owner_error = error;
    owner_data = {$urandom(), $urandom()};
    expect_error = (delay < 0) || error;
    sent_before = requests;

    axi_write(REG_TBL_ID, 32'(table_id), 4'hF, response);
    axi_write(REG_TBL_INDEX, 32'(index), 4'hF, response);
    axi_write(REG_TBL_DATA0, data[31:0], 4'hF, response);
    axi_write(REG_TBL_DATA1, data[63:32], 4'hF, response);
    axi_write(REG_TBL_CMD, write ? CMD_WRITE : CMD_READ, 4'hF, response);
    if (response != 2'b00) fail($sformatf("TBL_CMD write got response %0d", response));

    // Poll until the command ends
    do begin
      axi_read_checked(REG_TBL_STATUS, status, seen);
      if (requests > sent_before + 1) fail("more than one request for one command");
      if (seen > request_cycle + ACK_LIMIT + END_SLACK && requests > sent_before) begin
        fail($sformatf("still busy %0d cycles after the request", seen - request_cycle));
        break;
      end
    end while (status & STATUS_BUSY);
    done_cycle = seen;

    // Check the request on the bus
    if (requests != sent_before + 1) begin
      fail($sformatf("%0d requests for one command", requests - sent_before));
      return;
    end
    if (last_request.write !== write || last_request.table_id !== table_id
        || last_request.index !== index || (write && last_request.data !== data)) begin
      fail("request fields differ from the window registers");
    end

    // Check the end of the command
    if (delay < 0 && done_cycle <= request_cycle + ACK_LIMIT) begin
      fail($sformatf(
           "command without an ack ended %0d cycles after the request", done_cycle - request_cycle
           ));
    end
    if (((status & STATUS_ERROR) != 0) != expect_error) begin
      fail($sformatf(
           "ERROR is %0d after an ack delay of %0d with error %0d",
           (status & STATUS_ERROR) != 0,
           delay,
           error
           ));
    end
    if (!write && !expect_error) begin
      axi_read_checked(REG_TBL_DATA0, word, seen);
      if (word !== owner_data[31:0]) fail("TBL_DATA0 differs from the read data");
      axi_read_checked(REG_TBL_DATA1, word, seen);
      if (word !== owner_data[63:32]) fail("TBL_DATA1 differs from the read data");
    end
    $display(
        "%s table %0d index %0d, ack delay %0d, error %0d: ended after %0d cycles, status 0x%0x",
        write ? "write" : "read", table_id, index, delay, error, done_cycle - request_cycle,
        status);
  endtask

  task automatic test_ack_timeout();
    $display("owner never acks");
    run_command(1'b0, -1, 1'b0);
    run_command(1'b1, -1, 1'b0);

    $display("owner acks at the last allowed cycle");
    run_command(1'b0, ACK_LIMIT, 1'b0);
    run_command(1'b1, ACK_LIMIT, 1'b0);
    run_command(1'b0, ACK_LIMIT, 1'b1);

    $display("owner acks after random delays");
    for (int n = 0; n < 20; n++) begin
      run_command(1'($urandom()), $urandom_range(1, ACK_LIMIT), ($urandom_range(0, 3) == 0));
    end

    $display("timeout again after normal commands");
    run_command(1'b1, -1, 1'b0);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "ack_timeout";
    void'($urandom(seed));

    {awvalid, wvalid, bready, arvalid, rready} = '0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    {reject_evt, drop_evt, resync_evt, ecc_single_evt, ecc_double_evt, timeout_valid} = '0;
    {quarantine_evt, audit_evt, stuck_evt, flush_done_evt} = '0;
    init_done = 1'b1;
    quiet = 1'b1;
    switch_busy = 1'b0;
    owner_delay = -1;
    cycle = 0;
    $display("test %s seed %0d", test, seed);

    // Reset
    i_rst_n = 1'b0;
    repeat (8) @(posedge i_clk);
    @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (4) @(posedge i_clk);

    case (test)
      "ack_timeout": test_ack_timeout();
      "access": test_access();
      "first_cycle": test_first_cycle();
      "interrupts": test_interrupts();
      "window": test_window();
      "soft_reset": test_soft_reset();
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
