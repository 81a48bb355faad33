  // ---------------------------------------------------------------------------
  // Soft reset sequence

  localparam int SOFT_SWEEP = 300;
  localparam int SOFT_LIMIT = 2000;

  int     restarts = 0;
  int     restart_cycles = 0;
  longint restart_cycle = -1;
  longint ack_cycle = -1;
  int     sweep_left = 0;
  bit     ready_in_sweep = 1'b0;
  bit     units_sweep = 1'b0;

  // Units drop their ready in the cycle after the restart and sweep again.
  // Other tests keep the ready high, so a restart ends at once there.
  always @(posedge i_clk) begin
    if (i_rst_n && restart && units_sweep) begin
      restarts++;
      restart_cycles++;
      restart_cycle = cycle;
      init_done <= 1'b0;
      sweep_left = SOFT_SWEEP;
    end else if (!init_done && sweep_left > 0) begin
      sweep_left--;
      if (sweep_left == 0) init_done <= 1'b1;
    end
    if (!init_done && datapath_ready) ready_in_sweep = 1'b1;
    if (cfg_rsp.ack) ack_cycle = cycle;
  end

  // Wait for the datapath to be ready again after a restart
  task automatic soft_wait_ready(input string what);
    longint start = cycle;
    while (!datapath_ready || restarts == 0) begin
      @(posedge i_clk);
      if (cycle - start > SOFT_LIMIT) begin
        fail($sformatf("%s: the soft reset does not end", what));
        return;
      end
    end
  endtask

  task automatic soft_expect(input logic [15:0] address, input logic [31:0] expected, input string what);
    logic [31:0] data;
    longint seen;
    axi_read_checked(address, data, seen);
    if (data !== expected) fail($sformatf("%s reads 0x%08x, expected 0x%08x", what, data, expected));
  endtask

  task automatic test_soft_reset();
    logic [1:0] response;
    logic [31:0] status;
    longint seen;
    longint write_cycle;

    units_sweep = 1'b1;

    $display("the restart waits for quiet");
    axi_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, response);
    quiet = 1'b0;
    axi_write(REG_CTRL, 32'h1, 4'hF, response);
    if (response != 2'b00) fail($sformatf("CTRL write got response %0d", response));
    soft_expect(REG_CTRL, 32'h1, "CTRL while draining");
    soft_expect(REG_STATUS, 32'h0, "STATUS while draining");
    if (datapath_ready) fail("datapath ready while draining");
    repeat (40) @(posedge i_clk);
    if (restarts != 0) fail("restart before the datapath is quiet");
    quiet = 1'b1;
    soft_wait_ready("quiet");
    if (restarts != 1 || restart_cycles != 1) fail($sformatf("%0d restarts lasting %0d cycles", restarts, restart_cycles));
    if (ready_in_sweep) fail("datapath ready during the sweep");
    soft_expect(REG_CTRL, 32'h0, "CTRL after the sweep");
    soft_expect(REG_STATUS, 32'h1, "STATUS after the sweep");
    axi_read_checked(REG_IRQ_STATUS, status, seen);
    if (!status[IRQ_INIT_DONE]) fail("IRQ_STATUS.INIT_DONE not set after the sweep");

    $display("writing 0 has no effect");
    axi_write(REG_CTRL, 32'h0, 4'hF, response);
    repeat (20) @(posedge i_clk);
    if (restarts != 1) fail("a write of 0 restarted the datapath");

    $display("a flush asked during the soft reset is refused");
    axi_write(REG_CTRL, 32'h1, 4'hF, response);
    axi_write(REG_FLUSH, 32'h8000_0005, 4'hF, response);
    if (response != 2'b10) fail($sformatf("flush during the soft reset got response %0d", response));
    soft_wait_ready("flush");
    if (restarts != 2) fail($sformatf("%0d restarts, expected 2", restarts));
    axi_write(REG_FLUSH, 32'h8000_0005, 4'hF, response);
    if (response != 2'b00) fail($sformatf("flush after the soft reset got response %0d", response));

    $display("a soft reset is refused while a layout switch runs");
    switch_busy = 1'b1;
    axi_write(REG_CTRL, 32'h1, 4'hF, response);
    if (response != 2'b10) fail($sformatf("CTRL write during a switch got response %0d", response));
    soft_expect(REG_CTRL, 32'h0, "CTRL after a refused soft reset");
    repeat (20) @(posedge i_clk);
    if (restarts != 2) fail("a refused soft reset restarted the datapath");
    switch_busy = 1'b0;

    $display("the restart waits for a table command on the bus");
    owner_delay = 40;
    owner_error = 1'b0;
    owner_data = '0;
    axi_write(REG_TBL_ID, 32'h1, 4'hF, response);
    axi_write(REG_TBL_INDEX, 32'h0, 4'hF, response);
    axi_write(REG_TBL_CMD, CMD_READ, 4'hF, response);
    axi_write(REG_CTRL, 32'h1, 4'hF, response);
    write_cycle = cycle;
    soft_wait_ready("table command");
    if (restarts != 3) fail($sformatf("%0d restarts, expected 3", restarts));
    if (restart_cycle <= ack_cycle)
      fail($sformatf("restart at cycle %0d, before the ack at cycle %0d", restart_cycle, ack_cycle));
    if (ack_cycle < write_cycle) fail("the table command ended before the soft reset was written");
    axi_read_checked(REG_TBL_STATUS, status, seen);
    if (status != 32'h0) fail($sformatf("TBL_STATUS reads 0x%0x after the soft reset", status));
    owner_delay = -1;
  endtask
