  // ---------------------------------------------------------------------------
  // AXI4-Lite master

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  int axil_delay_max = 2;

  initial begin
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    axil_bready = 1'b0;
    axil_arvalid = 1'b0;
    axil_rready = 1'b0;
    axil_awaddr = '0;
    axil_awprot = '0;
    axil_wdata = '0;
    axil_wstrb = '0;
    axil_araddr = '0;
    axil_arprot = '0;
  end

  task automatic axil_write_bus(input logic [15:0] address, input logic [31:0] data, input logic [3:0] strobe,
                            output logic [1:0] resp);
    int address_delay = $urandom_range(axil_delay_max, 0);
    int data_delay = $urandom_range(axil_delay_max, 0);
    int reply_delay = $urandom_range(axil_delay_max, 0);
    fork
      begin
        repeat (address_delay) @(posedge clk);
        axil_awvalid <= 1'b1;
        axil_awaddr  <= address;
        axil_awprot  <= 3'($urandom);
        do @(posedge clk); while (!axil_awready);
        axil_awvalid <= 1'b0;
      end
      begin
        repeat (data_delay) @(posedge clk);
        axil_wvalid <= 1'b1;
        axil_wdata  <= data;
        axil_wstrb  <= strobe;
        do @(posedge clk); while (!axil_wready);
        axil_wvalid <= 1'b0;
      end
    join
    repeat (reply_delay) @(posedge clk);
    axil_bready <= 1'b1;
    do @(posedge clk); while (!axil_bvalid);
    resp = axil_bresp;
    axil_bready <= 1'b0;
  endtask

  task automatic axil_read_bus(input logic [15:0] address, output logic [31:0] data, output logic [1:0] resp);
    int address_delay = $urandom_range(axil_delay_max, 0);
    int reply_delay = $urandom_range(axil_delay_max, 0);
    repeat (address_delay) @(posedge clk);
    axil_arvalid <= 1'b1;
    axil_araddr  <= address;
    axil_arprot  <= 3'($urandom);
    do @(posedge clk); while (!axil_arready);
    axil_arvalid <= 1'b0;
    repeat (reply_delay) @(posedge clk);
    axil_rready <= 1'b1;
    do @(posedge clk); while (!axil_rvalid);
    data = axil_rdata;
    resp = axil_rresp;
    axil_rready <= 1'b0;
  endtask

  // One agent per direction runs the bus, so that a test's many register
  // accesses compile to a request and a wait each. A write and a read can
  // still overlap.
  typedef struct {
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } axil_request_t;

  axil_request_t write_requests[$];
  axil_request_t read_requests[$];
  logic [1:0] write_replies[int];
  logic [31:0] read_data_replies[int];
  logic [1:0] read_replies[int];
  int writes_issued = 0;
  int writes_done = 0;
  int reads_issued = 0;
  int reads_done = 0;

  initial begin
    forever begin
      axil_request_t request;
      logic [1:0] resp;
      wait (write_requests.size() != 0);
      request = write_requests.pop_front();
      axil_write_bus(request.address, request.data, request.strobe, resp);
      write_replies[writes_done] = resp;
      writes_done++;
    end
  end

  initial begin
    forever begin
      axil_request_t request;
      logic [31:0] data;
      logic [1:0] resp;
      wait (read_requests.size() != 0);
      request = read_requests.pop_front();
      axil_read_bus(request.address, data, resp);
      read_data_replies[reads_done] = data;
      read_replies[reads_done] = resp;
      reads_done++;
    end
  end

  task automatic axil_write(input logic [15:0] address, input logic [31:0] data, input logic [3:0] strobe,
                            output logic [1:0] resp);
    int number = writes_issued++;
    axil_request_t request;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    write_requests.push_back(request);
    wait (writes_done > number);
    resp = write_replies[number];
    write_replies.delete(number);
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data, output logic [1:0] resp);
    int number = reads_issued++;
    axil_request_t request;
    request.address = address;
    request.data = '0;
    request.strobe = '0;
    read_requests.push_back(request);
    wait (reads_done > number);
    data = read_data_replies[number];
    resp = read_replies[number];
    read_data_replies.delete(number);
    read_replies.delete(number);
  endtask

  // Register access with the response the register map calls for
  function automatic logic [1:0] expected_write_resp(input logic [15:0] address);
    ref_reg_kind_e kind = reg_kind(address);
    return (kind == REG_UNMAPPED || kind == REG_RO) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(address, data, 4'hF, resp);
    if (resp !== expected_write_resp(address))
      fail($sformatf("write of %h to 0x%04h got response %0d", data, address, resp));
    if ({address[15:2], 2'b00} == REG_RESYNC_INTERVAL) begin
      resync_interval = data;
      resync_changed_at = cycle;
    end
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(address, data, resp);
    if (reg_kind(address) == REG_UNMAPPED) begin
      if (resp !== RESP_SLVERR || data !== 32'h0)
        fail($sformatf("read of unmapped 0x%04h got response %0d data %h", address, resp, data));
    end else if (resp !== RESP_OKAY) begin
      fail($sformatf("read of 0x%04h got response %0d", address, resp));
    end
  endtask

  task automatic reg_expect(input logic [15:0] address, input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(address, data);
    if (data !== expected) fail($sformatf("%s (0x%04h) reads %0d (0x%h), expected %0d (0x%h)", what, address, data,
                                          data, expected, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Table window

  task automatic table_wait(output logic [31:0] status);
    longint start = cycle;
    do begin
      reg_read(REG_TBL_STATUS, status);
      if (cycle - start > 20000) begin
        fail("table command still busy after 20000 cycles");
        return;
      end
    end while (status[0]);
  endtask

  task automatic table_access_bus(input logic [7:0] table_id, input int index, input bit write,
                                  input logic [63:0] wdata, output logic [63:0] rdata, output bit error);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    reg_write(REG_TBL_ID, 32'(table_id));
    reg_write(REG_TBL_INDEX, 32'(index));
    if (write) begin
      reg_write(REG_TBL_DATA0, wdata[31:0]);
      reg_write(REG_TBL_DATA1, wdata[63:32]);
    end
    reg_write(REG_TBL_CMD, write ? 32'h2 : 32'h1);
    table_wait(status);
    error = status[1];
    rdata = '0;
    if (!write) begin
      reg_read(REG_TBL_DATA0, low);
      reg_read(REG_TBL_DATA1, high);
      rdata = {high, low};
    end
  endtask

  // Table commands run in their own process too, for the same reason
  typedef struct {
    logic [7:0]  table_id;
    int          index;
    bit          write;
    logic [63:0] data;
  } table_request_t;

  table_request_t table_requests[$];
  logic [63:0] table_data_replies[int];
  bit table_error_replies[int];
  int tables_issued = 0;
  int tables_done = 0;

  initial begin
    forever begin
      table_request_t request;
      logic [63:0] data;
      bit error;
      wait (table_requests.size() != 0);
      request = table_requests.pop_front();
      table_access_bus(request.table_id, request.index, request.write, request.data, data, error);
      table_data_replies[tables_done] = data;
      table_error_replies[tables_done] = error;
      tables_done++;
    end
  end

  task automatic table_access(input logic [7:0] table_id, input int index, input bit write, input logic [63:0] wdata,
                              output logic [63:0] rdata, output bit error);
    int number = tables_issued++;
    table_request_t request;
    request.table_id = table_id;
    request.index = index;
    request.write = write;
    request.data = wdata;
    table_requests.push_back(request);
    wait (tables_done > number);
    rdata = table_data_replies[number];
    error = table_error_replies[number];
    table_data_replies.delete(number);
    table_error_replies.delete(number);
  endtask

  task automatic table_write(input logic [7:0] table_id, input int index, input logic [63:0] data,
                             input bit expect_error, input string what);
    logic [63:0] unused;
    bit error;
    table_access(table_id, index, 1'b1, data, unused, error);
    if (error != expect_error)
      fail($sformatf("%s: table 0x%02h index %0d write %s, expected %s", what, table_id, index,
                     error ? "refused" : "accepted", expect_error ? "refused" : "accepted"));
  endtask

  task automatic table_read(input logic [7:0] table_id, input int index, output logic [63:0] data);
    bit error;
    table_access(table_id, index, 1'b0, '0, data, error);
    if (error) fail($sformatf("read of table 0x%02h index %0d ended with ERROR", table_id, index));
  endtask

  task automatic table_expect(input logic [7:0] table_id, input int index, input logic [63:0] expected,
                              input logic [63:0] mask, input string what);
    logic [63:0] data;
    table_read(table_id, index, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("%s: table 0x%02h index %0d reads %h, expected %h", what, table_id, index, data & mask,
                     expected & mask));
  endtask

  // ---------------------------------------------------------------------------
  // Configuration through the window, mirrored in the model

  task automatic set_queue(input int queue, input bit enable, input int group, input int maximum, input int reserved);
    logic [63:0] word = pack_queue(enable, GROUP_W'(group), COUNT_W'(maximum), COUNT_W'(reserved));
    bit regroup = group < GROUPS && group != buf_model.group_of[queue];
    bit accepted = buf_model.table_write(TBL_QUEUE, queue, word);

    // Retry a group change, which is refused while a walk or a layout switch runs
    if (accepted && regroup) write_walk(TBL_QUEUE, queue, word, "QUEUE group change");
    else table_write(TBL_QUEUE, queue, word, !accepted, "QUEUE");
  endtask

  task automatic set_group_max(input int group, input int maximum);
    logic [63:0] word = pack_group_adm(COUNT_W'(maximum), '0);
    bit accepted = buf_model.table_write(TBL_GROUP_ADM, group, word);
    table_write(TBL_GROUP_ADM, group, word, !accepted, "GROUP_ADM");
  endtask

  // A new port may be refused until the old port is next offered, so retry
  task automatic set_group_sched(input int group, input int mode, input int port);
    bit refused = (mode > 1);
    bit error;
    logic [63:0] unused;
    int attempts = 0;
    do begin
      if (attempts != 0) wait_cycles(300);
      table_access(TBL_GROUP_SCHED, group, 1'b1, pack_group_sched(2'(mode), PORT_W'(port)), unused, error);
      attempts++;
    end while (error && !refused && int'(group_port[group]) != port && attempts < 8);
    if (error != refused)
      fail($sformatf("GROUP_SCHED: group %0d write %s after %0d attempts, expected %s", group,
                     error ? "refused" : "accepted", attempts, refused ? "refused" : "accepted"));
    if (!refused) group_port[group] = PORT_W'(port);
  endtask

  task automatic set_queue_sched(input int queue, input int priority_level, input int quantum);
    bit refused = (quantum < QUANTUM_MIN);
    table_write(TBL_QUEUE_SCHED, queue, pack_queue_sched(PRIO_W'(priority_level), QUANTUM_W'(quantum)), refused,
                "QUEUE_SCHED");
  endtask

  task automatic set_port_limit(input int port, input int limit);
    // Keep the larger limit in force for a while, because offers made before
    // the write may still send against the old limit
    port_limit_relaxed[port] = (limit > port_limit[port]) ? limit : port_limit[port];
    port_limit_relax_until[port] = cycle + 1000;
    table_write(TBL_PORT, port, pack_port(CREDIT_W'(limit), '0, '0), 1'b0, "PORT");
    port_limit[port] = limit;
    port_limit_relax_until[port] = cycle + 64;
  endtask

  // Offers made before the write may still send on the old port for a while
  task automatic set_calendar(input int slot, input int port);
    calendar_relax_until = cycle + 100000;
    table_write(TBL_CALENDAR, slot, pack_calendar(PORT_W'(port)), 1'b0, "CALENDAR");
    calendar[slot] = PORT_W'(port);
    calendar_relax_until = cycle + 64;
  endtask

  // Mode write with the refusal and the boundary checked against the model
  task automatic set_flow_mode(input int flow, input stm_mode_e mode, input bit compare_serving);
    bit accepted = order_model.write_mode(flow, mode);
    logic [63:0] word;
    logic [63:0] expected;
    logic [63:0] mask = 64'h0FFF_0000_0FFF_0001;
    table_write(TBL_FLOW, flow, 64'(mode), !accepted, "FLOW mode");
    table_read(TBL_FLOW, flow, word);
    expected = order_model.flow_word(flow);
    if (compare_serving) mask = (mode == MODE_ORDERED) ? 64'h0FFF_0FFF_0FFF_0003 : 64'h0FFF_0000_0FFF_0003;
    if ((word & mask) !== (expected & mask))
      fail($sformatf("flow %0d table word %h after mode write, expected %h (mask %h)", flow, word, expected, mask));
    note($sformatf("flow %0d mode write %s %s, boundary %0d", flow, mode.name(), accepted ? "accepted" : "refused",
                   word[59:48]));
  endtask
