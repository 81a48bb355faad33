  // ---------------------------------------------------------------------------
  // Bus monitor and register shadow

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int MAP_END = 16'h0200;

  typedef struct {
    logic [15:0] address;
    longint      taken;
  } address_seen_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  strobe;
    longint      taken;
  } data_seen_t;

  typedef struct {
    logic [15:0] address;
    logic [1:0]  response;
    longint      received;
  } write_seen_t;

  typedef struct {
    logic [31:0]  value;
    longint from;
  } history_entry_t;

  // Compare read data with the shadow only in tests without events
  bit                    check_values = 1'b0;

  address_seen_t         aw_seen             [$];
  data_seen_t            w_seen              [$];
  write_seen_t           writes_open         [$];
  address_seen_t         reads_open          [$];
  history_entry_t        history             [logic [15:0]][$];
  longint                reset_end;
  int                    writes_checked;
  int                    reads_checked;
  logic                  b_hold_r;
  logic           [ 1:0] b_resp_r;
  logic                  r_hold_r;
  logic           [31:0] r_data_r;
  logic           [ 1:0] r_resp_r;
  int                    b_low_cycles;
  int                    r_low_cycles;

  // Value of a register before any write after reset, with the sweep over or not
  function automatic logic [31:0] start_value(input logic [15:0] address, input bit swept);
    case (address)
      REG_STATUS: return 32'(init_done);
      REG_IRQ_STATUS: return 32'(swept) << IRQ_INIT_DONE;
      default: return reg_reset(address, DESCRIPTORS);
    endcase
  endfunction

  function automatic void shadow_reset(input bit swept);
    history.delete();
    for (int address = 0; address < MAP_END; address += 4) begin
      history_entry_t entry;
      entry.value = start_value(16'(address), swept);
      entry.from  = 0;
      history[16'(address)].push_back(entry);
    end
  endfunction

  // Record a value that reads accepted from a given cycle on must return
  function automatic void shadow_set(input logic [15:0] address, input logic [31:0] value,
                                     input longint from);
    history_entry_t entry;
    entry.value = value;
    entry.from  = from;
    history[address].push_back(entry);
  endfunction

  // Value that a read accepted in a given cycle must return
  function automatic logic [31:0] shadow_at(input logic [15:0] address, input longint accepted);
    logic [15:0] word = {address[15:2], 2'b00};
    logic [31:0] value = '0;
    if (!history.exists(word)) return '0;
    foreach (history[word][index]) begin
      if (history[word][index].from <= accepted) value = history[word][index].value;
    end
    return value;
  endfunction

  // A write received in cycle R is applied in R + 1 and replied in R + 2, so
  // a read accepted from R + 2 on sees it
  function automatic logic [1:0] shadow_write(input logic [15:0] address, input logic [31:0] data,
                                              input logic [3:0] strobe, input longint received);
    logic [15:0] word = {address[15:2], 2'b00};
    ref_reg_kind_e kind = reg_kind(address);
    history_entry_t entry;
    logic [31:0] lanes;
    if (kind == REG_UNMAPPED || kind == REG_RO) return RESP_SLVERR;
    for (int lane = 0; lane < 4; lane++) lanes[lane*8+:8] = {8{strobe[lane]}};
    entry.value = history[word][$].value;
    entry.from  = received + 2;
    case (kind)
      REG_RW:  entry.value = reg_apply_write(word, entry.value, data, strobe);
      REG_W1C: entry.value = irq_update(entry.value, data & lanes, '0);
      default: ;
    endcase
    history[word].push_back(entry);
    return RESP_OKAY;
  endfunction

  // Record handshakes and check replies and their stability
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (awready || wready || arready) fail("a ready is high in reset");
      aw_seen.delete();
      w_seen.delete();
      writes_open.delete();
      reads_open.delete();
      b_hold_r <= 1'b0;
      r_hold_r <= 1'b0;
      b_low_cycles = 0;
      r_low_cycles = 0;
      reset_end = cycle + 1;
    end else begin

      // Pair write address and data
      if (awvalid && awready) aw_seen.push_back('{awaddr, cycle});
      if (wvalid && wready) w_seen.push_back('{wdata, wstrb, cycle});
      if (aw_seen.size() != 0 && w_seen.size() != 0) begin
        address_seen_t address;
        data_seen_t data;
        write_seen_t write;
        address = aw_seen.pop_front();
        data = w_seen.pop_front();
        write.address = address.address;
        write.received = (address.taken > data.taken) ? address.taken : data.taken;
        write.response = shadow_write(address.address, data.data, data.strobe, write.received);
        writes_open.push_back(write);
      end

      // Check the write reply
      if (b_hold_r && !(bvalid && bresp == b_resp_r)) fail("write reply changed before BREADY");
      if (bvalid && !b_hold_r && writes_open.size() != 0
            && cycle != writes_open[0].received + 2) begin
        fail($sformatf(
             "write reply %0d cycles after both halves, expected 2", cycle - writes_open[0].received
             ));
      end
      if (bvalid && bready) begin
        if (writes_open.size() == 0) begin
          fail("write reply without a write");
        end else begin
          write_seen_t write;
          write = writes_open.pop_front();
          if (check_values && bresp !== write.response) begin
            fail(
                $sformatf(
                "write of 0x%04x got response %0d, expected %0d", write.address, bresp, write.response
                ));
          end
          writes_checked++;
        end
      end
      b_hold_r <= bvalid && !bready;
      b_resp_r <= bresp;
      b_low_cycles = (bvalid && !bready) ? b_low_cycles + 1 : 0;

      // Check the read reply
      if (arvalid && arready) reads_open.push_back('{araddr, cycle});
      if (r_hold_r && !(rvalid && rdata == r_data_r && rresp == r_resp_r)) begin
        fail("read reply changed before RREADY");
      end
      if (rvalid && rready) begin
        if (reads_open.size() == 0) begin
          fail("read reply without a read");
        end else begin
          address_seen_t read;
          ref_reg_kind_e kind;
          logic [1:0] expected_resp;
          logic [31:0] expected_data;
          read = reads_open.pop_front();
          kind = reg_kind(read.address);
          expected_resp = (kind == REG_UNMAPPED) ? RESP_SLVERR : RESP_OKAY;
          expected_data = (kind == REG_UNMAPPED) ? '0 : shadow_at(read.address, read.taken);
          if (rresp !== expected_resp) begin
            fail($sformatf(
                 "read of 0x%04x got response %0d, expected %0d", read.address, rresp, expected_resp
                 ));
          end
          if ((check_values || kind == REG_UNMAPPED) && rdata !== expected_data) begin
            fail($sformatf(
                 "read of 0x%04x accepted %0d cycles after reset returned 0x%08x, expected 0x%08x",
                 read.address,
                 read.taken - reset_end,
                 rdata,
                 expected_data
                 ));
          end
          reads_checked++;
        end
      end
      r_hold_r <= rvalid && !rready;
      r_data_r <= rdata;
      r_resp_r <= rresp;
      r_low_cycles = (rvalid && !rready) ? r_low_cycles + 1 : 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream drivers

  typedef struct {
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
    int          address_delay;
    int          data_delay;
  } write_item_t;

  typedef struct {
    logic [15:0] address;
    int          delay;
  } read_item_t;

  write_item_t write_items         [$];
  read_item_t  read_items          [$];
  int          ready_percent = 100;
  int          ready_hold = 0;
  bit          drivers_on = 1'b0;

  // Drive one write, address and data each after their own delay
  task automatic drive_write(input write_item_t item);
    fork
      begin
        repeat (item.address_delay) @(negedge i_clk);
        awvalid = 1'b1;
        awaddr  = item.address;
        do @(posedge i_clk); while (!awready);
        @(negedge i_clk);
        awvalid = 1'b0;
      end
      begin
        repeat (item.data_delay) @(negedge i_clk);
        wvalid = 1'b1;
        wdata  = item.data;
        wstrb  = item.strobe;
        do @(posedge i_clk); while (!wready);
        @(negedge i_clk);
        wvalid = 1'b0;
      end
    join
  endtask

  task automatic drive_read(input read_item_t item);
    repeat (item.delay) @(negedge i_clk);
    arvalid = 1'b1;
    araddr  = item.address;
    do @(posedge i_clk); while (!arready);
    @(negedge i_clk);
    arvalid = 1'b0;
  endtask

  // Writes in order, the next one starting as soon as both halves are taken
  initial begin
    @(negedge i_clk);
    forever begin
      if (drivers_on && write_items.size() != 0) begin
        write_item_t item;
        item = write_items.pop_front();
        drive_write(item);
      end else begin
        @(negedge i_clk);
      end
    end
  end

  initial begin
    @(negedge i_clk);
    forever begin
      if (drivers_on && read_items.size() != 0) begin
        read_item_t item;
        item = read_items.pop_front();
        drive_read(item);
      end else begin
        @(negedge i_clk);
      end
    end
  end

  // Take replies at random, holding each ready low for a while first
  initial begin
    forever begin
      @(negedge i_clk);
      if (drivers_on) begin
        bready = (b_low_cycles >= ready_hold) && ($urandom_range(99, 0) < ready_percent);
        rready = (r_low_cycles >= ready_hold) && ($urandom_range(99, 0) < ready_percent);
      end
    end
  end

  task automatic streams_idle();
    longint start = cycle;
    while (write_items.size() != 0 || read_items.size() != 0 || awvalid || wvalid || arvalid
             || writes_open.size() != 0 || reads_open.size() != 0 || aw_seen.size() != 0
             || w_seen.size() != 0) begin
      @(posedge i_clk);
      if (cycle - start > 20000) begin
        fail("streams did not finish");
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Address pools

  logic [15:0] map_writable[$];
  logic [15:0] map_readable[$];
  logic [15:0] map_unmapped[$];

  // Every offset the model maps, except the command register, which would start commands
  task automatic sort_map();
    logic [15:0] far[$] = '{16'h0200, 16'h0400, 16'h1000, 16'h8000, 16'hFFFC};
    map_writable.delete();
    map_readable.delete();
    map_unmapped.delete();
    for (int address = 0; address < MAP_END; address += 4) begin
      case (reg_kind(
          16'(address)
      ))
        REG_UNMAPPED: map_unmapped.push_back(16'(address));
        REG_RW, REG_W1C: begin
          map_writable.push_back(16'(address));
          map_readable.push_back(16'(address));
        end
        REG_WO: ;
        default: map_readable.push_back(16'(address));
      endcase
    end
    foreach (far[index]) map_unmapped.push_back(far[index]);
  endtask

  function automatic logic [15:0] any_of(input logic [15:0] pool[$]);
    return pool[$urandom_range(pool.size()-1, 0)];
  endfunction

  // Mostly writable registers, some read-only and unmapped ones, with random low address bits
  function automatic write_item_t random_write(input int order);
    write_item_t item;
    int pick = $urandom_range(99, 0);
    int gap = $urandom_range(4, 1);
    if (pick < 80) item.address = any_of(map_writable);
    else if (pick < 90) item.address = any_of(map_readable);
    else item.address = any_of(map_unmapped);
    item.address = item.address | 16'($urandom_range(3, 0));
    item.data = $urandom;
    item.strobe = ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;

    // Keep the soft reset bit clear, because it would restart the datapath
    if ({item.address[15:2], 2'b00} == REG_CTRL) item.data[0] = 1'b0;
    case (order)
      0: {item.address_delay, item.data_delay} = {32'd0, 32'd0};
      1: {item.address_delay, item.data_delay} = {32'd0, 32'(gap)};
      2: {item.address_delay, item.data_delay} = {32'(gap), 32'd0};
      default: begin
        item.address_delay = $urandom_range(3, 0);
        item.data_delay = $urandom_range(3, 0);
      end
    endcase
    return item;
  endfunction

  function automatic read_item_t random_read(input int delay_max);
    read_item_t item;
    int pick = $urandom_range(99, 0);
    if (pick < 50) item.address = any_of(map_writable);
    else if (pick < 90) item.address = any_of(map_readable);
    else item.address = any_of(map_unmapped);
    item.address = item.address | 16'($urandom_range(3, 0));
    item.delay   = $urandom_range(delay_max, 0);
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  // Read every offset, write every writable one, then streams in every handshake order
  task automatic test_access();
    string order_names[4] = '{"both together", "address before data", "data before address", "mixed"};
    check_values = 1'b1;
    shadow_reset(1'b1);
    sort_map();
    drivers_on = 1'b1;
    $display("%0d writable, %0d other readable, %0d unmapped offsets", map_writable.size(),
             map_readable.size() - map_writable.size(), map_unmapped.size());

    $display("reset values of every offset");
    for (int address = 0; address < MAP_END; address += 4) read_items.push_back('{16'(address), 0});
    foreach (map_unmapped[index]) read_items.push_back('{map_unmapped[index], 0});
    streams_idle();

    $display("every writable register, every strobe lane alone");
    foreach (map_writable[index]) begin
      for (int lane = 0; lane < 4; lane++) begin
        write_items.push_back('{map_writable[index], $urandom, 4'(1 << lane), 0, 0});
        read_items.push_back('{map_writable[index], 6});
      end
    end
    streams_idle();

    $display("read-only and unmapped offsets refuse writes");
    foreach (map_readable[index]) begin
      if (reg_kind(map_readable[index]) == REG_RO) begin
        write_items.push_back('{map_readable[index], 32'hFFFF_FFFF, 4'hF, 0, 0});
        read_items.push_back('{map_readable[index], 6});
      end
    end
    foreach (map_unmapped[index]) write_items.push_back('{map_unmapped[index], $urandom, 4'hF, 0, 0});
    streams_idle();

    for (int order = 0; order < 4; order++) begin
      $display("back-to-back writes, %s, replies taken at once", order_names[order]);
      ready_percent = 100;
      ready_hold = 0;
      repeat (40) write_items.push_back(random_write(order));
      streams_idle();

      $display("writes and reads interleaved, %s, ready held low", order_names[order]);
      ready_percent = 60;
      ready_hold = $urandom_range(5, 1);
      repeat (60) begin
        write_items.push_back(random_write(order));
        read_items.push_back(random_read(2));
      end
      streams_idle();
    end

    $display("back-to-back reads");
    ready_percent = 100;
    ready_hold = 0;
    repeat (80) read_items.push_back(random_read(0));
    streams_idle();

    $display("reads meet writes of the same register");
    for (int offset = 0; offset < 6; offset++) begin
      write_item_t item = '{REG_TIMEOUT, $urandom, 4'hF, 0, 0};
      write_items.push_back(item);
      read_items.push_back('{REG_TIMEOUT, offset});
      streams_idle();
    end

    $display("%0d writes and %0d reads checked against the model", writes_checked, reads_checked);
    if (writes_checked < 500 || reads_checked < 400) fail("too few accesses checked");
  endtask

  // Access in the first cycle after each reset, with the valids raised during reset
  task automatic test_first_cycle();
    logic [31:0] timeout_value;
    check_values = 1'b1;
    drivers_on = 1'b0;
    bready = 1'b1;
    rready = 1'b1;
    for (int round = 0; round < 6; round++) begin
      longint accepted_at;
      bit mid_write = (round % 2) == 1;

      // Leave a write and a read unfinished into the reset
      if (mid_write) begin
        bready = 1'b0;
        rready = 1'b0;
        fork
          drive_write('{REG_ENGINE_LIFETIME, $urandom, 4'hF, 0, 0});
          drive_read('{REG_ENGINE_LIFETIME, 0});
        join
        repeat (2) @(negedge i_clk);
        if (!bvalid || !rvalid) fail("replies not waiting before the reset");
      end

      // Reset with the next access already presented
      @(negedge i_clk);
      i_rst_n = 1'b0;
      init_done = (round < 4);
      timeout_value = $urandom;
      awvalid = 1'b1;
      awaddr = REG_TIMEOUT;
      wvalid = 1'b1;
      wdata = timeout_value;
      wstrb = 4'hF;
      arvalid = 1'b1;
      araddr = (round % 3 == 0) ? REG_ID : (round % 3 == 1) ? REG_TIMEOUT : REG_STATUS;
      repeat ($urandom_range(3, 1)) @(negedge i_clk);
      if (bvalid || rvalid) fail("a reply is valid in reset");
      shadow_reset(1'b0);
      bready  = 1'b1;
      rready  = 1'b1;
      i_rst_n = 1'b1;

      // Every channel must take its transfer in the first cycle
      @(posedge i_clk);
      accepted_at = cycle;
      if (!awready || !wready || !arready) begin
        fail($sformatf(
             "round %0d: readies %b%b%b in the first cycle after reset",
             round,
             awready,
             wready,
             arready
             ));
      end
      @(negedge i_clk);
      {awvalid, wvalid, arvalid} = '0;

      // The sweep end sets INIT_DONE, which a read sees from two cycles after it
      if (init_done) shadow_set(REG_IRQ_STATUS, 32'(1) << IRQ_INIT_DONE, accepted_at + 2);
      repeat (6) @(negedge i_clk);
      if (bvalid || rvalid) fail("a reply was not taken");
      if (writes_open.size() != 0 || reads_open.size() != 0) fail("an access got no reply");
      if (gcfg.timeout !== timeout_value) fail("the first write after reset was lost");
      drive_read('{REG_IRQ_STATUS, 0});

      // Then the sweep ends, and a late INIT_DONE still sets its interrupt bit
      if (!init_done) begin
        init_done = 1'b1;
        shadow_set(REG_STATUS, 32'h1, cycle + 2);
        shadow_set(REG_IRQ_STATUS, 32'(1) << IRQ_INIT_DONE, cycle + 2);
        repeat (2) @(negedge i_clk);
        drive_read('{REG_STATUS, 0});
        drive_read('{REG_IRQ_STATUS, 0});
      end
      repeat (4) @(negedge i_clk);
      $display("round %0d: write and read taken in cycle %0d after reset", round,
               accepted_at - reset_end);
    end
    if (writes_checked != 6 || reads_checked != 16) begin
      fail($sformatf(
           "%0d writes and %0d reads checked, expected 6 and 16", writes_checked, reads_checked));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts

  function automatic string irq_name(input int source);
    case (source)
      0: return "INIT_DONE";
      1: return "REJECT";
      2: return "DROP";
      3: return "RESYNC";
      4: return "ECC_SINGLE";
      5: return "ECC_DOUBLE";
      6: return "TIMEOUT";
      7: return "QUARANTINE";
      8: return "AUDIT";
      9: return "STUCK";
      10: return "FLUSH_DONE";
      default: return $sformatf("bit %0d", source);
    endcase
  endfunction

  logic [31:0] irq_status_model;
  logic [31:0] irq_enable_model;

  task automatic event_pulse(input int source, input int cycles);
    @(negedge i_clk);
    case (source)
      IRQ_REJECT: reject_evt = 1'b1;
      IRQ_DROP: drop_evt = 1'b1;
      IRQ_RESYNC: resync_evt = 1'b1;
      IRQ_ECC_SINGLE: ecc_single_evt = 1'b1;
      IRQ_ECC_DOUBLE: ecc_double_evt = 1'b1;
      IRQ_TIMEOUT: timeout_valid = 1'b1;
      IRQ_QUARANTINE: quarantine_evt = 1'b1;
      IRQ_AUDIT: audit_evt = 1'b1;
      IRQ_STUCK: stuck_evt = 1'b1;
      IRQ_FLUSH_DONE: flush_done_evt = 1'b1;
      default: fail($sformatf("no event input for interrupt bit %0d", source));
    endcase
    repeat (cycles) @(negedge i_clk);
    {reject_evt, drop_evt, resync_evt, ecc_single_evt, ecc_double_evt, timeout_valid} = '0;
    {quarantine_evt, audit_evt, stuck_evt, flush_done_evt} = '0;
    irq_status_model = irq_update(irq_status_model, '0, 32'(1) << source);
  endtask

  task automatic irq_write(input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe);
    logic [ 1:0] response;
    logic [31:0] lanes;
    for (int lane = 0; lane < 4; lane++) lanes[lane*8+:8] = {8{strobe[lane]}};
    axi_write(address, data, strobe, response);
    if (response != RESP_OKAY) fail($sformatf("write of 0x%04x got response %0d", address, response));
    if (address == REG_IRQ_STATUS) irq_status_model = irq_update(irq_status_model, data & lanes, '0);
    else irq_enable_model = reg_apply_write(address, irq_enable_model, data, strobe);
  endtask

  // Compare status, enable and the output with the model
  task automatic irq_check(input string what);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(REG_IRQ_STATUS, data, response);
    if (data !== irq_status_model) begin
      fail($sformatf("%s: IRQ_STATUS reads 0x%08x, expected 0x%08x", what, data, irq_status_model));
    end
    axi_read(REG_IRQ_ENABLE, data, response);
    if (data !== irq_enable_model) begin
      fail($sformatf("%s: IRQ_ENABLE reads 0x%08x, expected 0x%08x", what, data, irq_enable_model));
    end
    if (irq !== irq_level(irq_status_model, irq_enable_model)) begin
      fail($sformatf(
           "%s: o_irq is %b with status 0x%0x and enable 0x%0x",
           what,
           irq,
           irq_status_model,
           irq_enable_model
           ));
    end
  endtask

  // Send an event pulse across a clearing write of the same bit
  task automatic race_clear(input int source, input int offset);
    logic [1:0] response;
    fork
      axi_write(REG_IRQ_STATUS, 32'(1) << source, 4'hF, response);
      begin
        repeat (offset) @(negedge i_clk);
        event_pulse(source, 1);
      end
    join
  endtask

  task automatic test_interrupts();
    check_values = 1'b0;
    drivers_on = 1'b0;
    irq_status_model = 32'(1) << IRQ_INIT_DONE;
    irq_enable_model = '0;
    irq_check("after reset");

    $display("reserved bits read 0 and ignore writes");
    irq_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF);
    irq_check("enable written with ones");
    irq_write(REG_IRQ_STATUS, ~32'((1 << IRQ_BITS) - 1), 4'hF);
    irq_check("reserved status bits written");

    $display("INIT_DONE cleared, and set again by the next sweep end");
    irq_write(REG_IRQ_STATUS, 32'(1) << IRQ_INIT_DONE, 4'hF);
    irq_check("INIT_DONE cleared");
    @(negedge i_clk);
    init_done = 1'b0;
    repeat (5) @(negedge i_clk);
    irq_check("sweep running");
    init_done = 1'b1;
    irq_status_model = irq_update(irq_status_model, '0, 32'(1) << IRQ_INIT_DONE);
    repeat (2) @(negedge i_clk);
    irq_check("sweep ended");

    for (int source = 0; source < IRQ_BITS; source++) begin
      logic [31:0] bit_mask = 32'(1) << source;
      $display("source %0d %s", source, irq_name(source));
      irq_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF);
      irq_write(REG_IRQ_ENABLE, 32'h0, 4'hF);
      irq_check("all clear");

      // Raised while masked, then unmasked, then the other bits enabled only
      if (source == IRQ_INIT_DONE) begin
        @(negedge i_clk);
        init_done = 1'b0;
        repeat (3) @(negedge i_clk);
        init_done = 1'b1;
        irq_status_model = irq_update(irq_status_model, '0, bit_mask);
        repeat (2) @(negedge i_clk);
      end else begin
        event_pulse(source, $urandom_range(3, 1));
      end
      irq_check("raised and masked");
      irq_write(REG_IRQ_ENABLE, bit_mask, 4'hF);
      irq_check("raised and enabled");
      irq_write(REG_IRQ_ENABLE, ~bit_mask, 4'hF);
      irq_check("raised, other bits enabled");
      irq_write(REG_IRQ_ENABLE, bit_mask, 4'hF);

      // A clear without the strobe of the lane clears nothing
      irq_write(REG_IRQ_STATUS, bit_mask, ~4'(1 << (source / 8)));
      irq_check("clear without its lane");
      irq_write(REG_IRQ_STATUS, ~bit_mask, 4'hF);
      irq_check("other bits cleared");
      irq_write(REG_IRQ_STATUS, bit_mask, 4'hF);
      irq_check("cleared");

      // An event in the cycle of the clearing write keeps the bit set
      if (source != IRQ_INIT_DONE) begin
        for (int offset = 0; offset < 6; offset++) begin
          race_clear(source, offset);
          repeat (2) @(negedge i_clk);
          irq_status_model[source] = 1'bx;
          begin
            logic [31:0] data;
            logic [ 1:0] response;
            axi_read(REG_IRQ_STATUS, data, response);
            irq_status_model[source] = data[source];
            $display("  event %0d cycles into a clearing write leaves the bit %0d", offset,
                     data[source]);
          end
          if (offset == 0 && irq_status_model[source]) fail("an event before the clear survived it");
          if (offset >= 1 && !irq_status_model[source]) begin
            fail("an event in or after the cycle of the clear was lost");
          end
          irq_check("after the race");
        end

        // Held across the whole write, the event must win
        fork
          irq_write(REG_IRQ_STATUS, bit_mask, 4'hF);
          event_pulse(source, 8);
        join
        irq_check("event held across a clear");
        if (!irq) fail("o_irq low with the event held across the clear");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table window rules

  // Entries of each table, from the interface specification at full size
  function automatic int table_entries(input logic [7:0] table_id);
    case (table_id)
      8'h01: return 4096;
      8'h02, 8'h03, 8'h04, 8'h06: return 4096;
      8'h05, 8'h07, 8'h10: return 256;
      8'h08, 8'h0A, 8'h0F: return 16;
      8'h09, 8'h0E: return 16;
      8'h0B: return 2 * 4096;
      8'h0C: return 2 * 256;
      8'h0D: return 2 * 16;
      8'h11: return 1;
      default: return 0;
    endcase
  endfunction

  task automatic window_write(input logic [15:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, input logic [1:0] expected);
    logic [1:0] response;
    axi_write(address, data, strobe, response);
    if (response !== expected) begin
      fail($sformatf(
           "write of 0x%08x to 0x%04x got response %0d, expected %0d",
           data,
           address,
           response,
           expected
           ));
    end
  endtask

  task automatic window_expect(input logic [15:0] address, input logic [31:0] expected,
                               input string what);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(address, data, response);
    if (response !== RESP_OKAY || data !== expected) begin
      fail($sformatf(
           "%s: 0x%04x reads 0x%08x with response %0d, expected 0x%08x",
           what,
           address,
           data,
           response,
           expected
           ));
    end
  endtask

  // Poll until the command ends, and give its status
  task automatic window_wait(output logic [31:0] status);
    logic [1:0] response;
    longint start = cycle;
    do begin
      axi_read(REG_TBL_STATUS, status, response);
      if (cycle - start > 2000) begin
        fail("table command still busy after 2,000 cycles");
        return;
      end
    end while (status & STATUS_BUSY);
  endtask

  // Run one command and check its status and how many requests reached the bus
  task automatic window_command(input logic [7:0] table_id, input int index, input bit write,
                                input bit expect_error, input int expect_requests, input string what);
    logic [31:0] status;
    int requests_before = requests;
    window_write(REG_TBL_ID, 32'(table_id), 4'hF, RESP_OKAY);
    window_write(REG_TBL_INDEX, 32'(index), 4'hF, RESP_OKAY);
    window_write(REG_TBL_CMD, write ? CMD_WRITE : CMD_READ, 4'hF, RESP_OKAY);
    window_wait(status);
    if (((status & STATUS_ERROR) != 0) != expect_error) begin
      fail($sformatf("%s: status 0x%0x, expected ERROR %0d", what, status, expect_error));
    end
    if (requests - requests_before != expect_requests) begin
      fail($sformatf(
           "%s: %0d requests on the config bus, expected %0d",
           what,
           requests - requests_before,
           expect_requests
           ));
    end
  endtask

  task automatic test_window();
    logic [31:0] status;
    logic [63:0] loaded;
    int requests_before;
    check_values = 1'b0;
    drivers_on   = 1'b0;
    owner_delay  = ACK_LIMIT;
    owner_error  = 1'b0;

    $display("window writes and a second command while busy are refused");
    owner_data = {$urandom, $urandom};
    window_write(REG_TBL_DATA0, 32'h1111_1111, 4'hF, RESP_OKAY);
    window_write(REG_TBL_DATA1, 32'h2222_2222, 4'hF, RESP_OKAY);
    window_write(REG_TBL_ID, 32'h02, 4'hF, RESP_OKAY);
    window_write(REG_TBL_INDEX, 32'd5, 4'hF, RESP_OKAY);
    requests_before = requests;
    window_write(REG_TBL_CMD, CMD_READ, 4'hF, RESP_OKAY);
    window_expect(REG_TBL_STATUS, STATUS_BUSY, "TBL_STATUS after the command");
    window_write(REG_TBL_ID, 32'h03, 4'hF, RESP_SLVERR);
    window_write(REG_TBL_INDEX, 32'd6, 4'hF, RESP_SLVERR);
    window_write(REG_TBL_DATA0, 32'h3333_3333, 4'hF, RESP_SLVERR);
    window_write(REG_TBL_DATA1, 32'h4444_4444, 4'hF, RESP_SLVERR);
    window_write(REG_TBL_CMD, CMD_WRITE, 4'hF, RESP_SLVERR);
    window_expect(REG_TBL_ID, 32'h02, "TBL_ID after a refused write");
    window_expect(REG_TBL_INDEX, 32'd5, "TBL_INDEX after a refused write");
    window_wait(status);
    if (status != 0) fail($sformatf("read ended with status 0x%0x", status));
    if (requests - requests_before != 1)
      fail($sformatf("%0d requests for one command", requests - requests_before));
    if (last_request.table_id !== 8'h02 || last_request.index !== 16'd5 || last_request.write) begin
      fail("the request does not carry the window registers");
    end
    window_expect(REG_TBL_DATA0, owner_data[31:0], "TBL_DATA0 after the read");
    window_expect(REG_TBL_DATA1, owner_data[63:32], "TBL_DATA1 after the read");
    loaded = owner_data;

    $display("commands that start nothing");
    requests_before = requests;
    window_write(REG_TBL_CMD, 32'h0, 4'hF, RESP_OKAY);
    window_expect(REG_TBL_STATUS, 32'h0, "TBL_STATUS after a command of 0");
    window_write(REG_TBL_CMD, CMD_READ, 4'b1110, RESP_OKAY);
    window_expect(REG_TBL_STATUS, 32'h0, "TBL_STATUS after a command without lane 0");
    window_write(REG_TBL_CMD, CMD_READ | CMD_WRITE, 4'hF, RESP_SLVERR);
    window_expect(REG_TBL_STATUS, 32'h0, "TBL_STATUS after a command with both bits");
    window_expect(REG_TBL_CMD, 32'h0, "TBL_CMD");
    repeat (40) @(negedge i_clk);
    if (requests != requests_before) fail("a command that starts nothing reached the config bus");

    $display("a failed read keeps the data registers");
    owner_error = 1'b1;
    window_command(8'h04, 7, 1'b0, 1'b1, 1, "read refused by its owner");
    window_expect(REG_TBL_DATA0, loaded[31:0], "TBL_DATA0 after a refused read");
    window_expect(REG_TBL_DATA1, loaded[63:32], "TBL_DATA1 after a refused read");
    owner_error = 1'b0;

    $display("unknown tables, indices beyond each table and the read-only table");
    for (int position = 0; position < 4; position++) begin
      logic [7:0] unknown;
      unknown = (position == 0) ? 8'h00 : (position == 1) ? 8'h12 : (position == 2) ? 8'h40 : 8'hFF;
      window_command(unknown, 0, 1'b0, 1'b1, 0, $sformatf("unknown table 0x%02x", unknown));
    end
    for (int table_id = 1; table_id <= 8'h11; table_id++) begin
      int entries = table_entries(8'(table_id));
      window_command(8'(table_id), entries - 1, 1'b0, 1'b0, 1, $sformatf(
                     "table 0x%02x, last entry", table_id));
      window_command(8'(table_id), entries, 1'b0, 1'b1, 0, $sformatf(
                     "table 0x%02x, beyond the table", table_id));
    end
    window_command(8'h03, 0, 1'b1, 1'b1, 0, "write of QUEUE_STAT");
    window_command(8'h02, 0, 1'b1, 1'b0, 1, "write of QUEUE");

    $display("a command waits for the end of the sweep");
    @(negedge i_clk);
    init_done = 1'b0;
    requests_before = requests;
    window_write(REG_TBL_ID, 32'h08, 4'hF, RESP_OKAY);
    window_write(REG_TBL_INDEX, 32'd1, 4'hF, RESP_OKAY);
    window_write(REG_TBL_CMD, CMD_READ, 4'hF, RESP_OKAY);
    repeat (200) @(negedge i_clk);
    window_expect(REG_TBL_STATUS, STATUS_BUSY, "TBL_STATUS during the sweep");
    if (requests != requests_before) fail("a request reached the config bus during the sweep");
    init_done = 1'b1;
    window_wait(status);
    if (status != 0) fail($sformatf("command after the sweep ended with status 0x%0x", status));
    if (requests - requests_before != 1)
      fail("the command did not reach the config bus after the sweep");
  endtask
