// Write-queued RAM checker

module ram_queued_checker #(
    parameter int                DEPTH          = 256,
    parameter int                WIDTH          = 16,
    parameter bit                SWEEP          = 1'b1,
    parameter logic  [WIDTH-1:0] SWEEP_VALUE    = '0,
    parameter bit                READ_FORWARD   = 1'b0,
    parameter bit                WRITE_BUFFERED = 1'b0,
    parameter int                CYCLES         = 20000,
    parameter string             NAME           = "queued"
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int QUEUE_DEPTH = 8;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  logic               init_done;
  logic               rd_en;
  logic [ ADDR_W-1:0] rd_addr;
  logic [  WIDTH-1:0] rd_data;
  logic               wr_en;
  logic [ ADDR_W-1:0] wr_addr;
  logic [  WIDTH-1:0] wr_data;
  logic               wr_ready;
  logic [LEVEL_W-1:0] level;
  logic               hold;

  stm_ram_queued #(
      .DEPTH         (DEPTH),
      .WIDTH         (WIDTH),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .SWEEP         (SWEEP),
      .SWEEP_VALUE   (SWEEP_VALUE),
      .READ_FORWARD  (READ_FORWARD),
      .WRITE_BUFFERED(WRITE_BUFFERED)
  ) dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (rd_data),
      .i_wr_en    (wr_en),
      .i_wr_addr  (wr_addr),
      .i_wr_data  (wr_data),
      .o_wr_ready (wr_ready),
      .o_level    (level),
      .o_hold     (hold)
  );

  // Reference model
  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  string test;
  int cycle;
  int checked_reads;
  int forwarded_reads;
  int refused_writes;
  int accepted_writes;
  int hold_cycles;
  int full_cycles;
  int stall_percent;
  bit check_pending;
  logic [WIDTH-1:0] expected;
  logic [ADDR_W-1:0] expected_addr;
  bit hold_write;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom()});
  endfunction

  // Keep to a few addresses so that reads meet queued writes
  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(3, 0) != 0) return ADDR_W'($urandom_range(11, 0));
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  // Forget unswept words, since queued writes are lost in a reset
  task automatic forget_all();
    for (int i = 0; i < DEPTH; i++) begin
      known[i] = SWEEP;
      model[i] = SWEEP_VALUE;
    end
    check_pending = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    forget_all();
    o_done = 1'b0;
    o_errors = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    hold_write = 1'b0;
    $display("%s: %0d x %0d, sweep %0d, read forward %0d, buffered writes %0d, test %s", NAME,
             DEPTH, WIDTH, SWEEP, READ_FORWARD, WRITE_BUFFERED, test);
  end

  // Change the refusal rate in phases, with long runs of refusals
  always @(posedge i_clk) begin
    case ((cycle / 1000) % 4)
      0: stall_percent = 0;
      1: stall_percent = 30;
      2: stall_percent = 90;
      default: stall_percent = 60;
    endcase
    dut.u_ram.wr_stall_percent <= stall_percent;
  end

  // Drive requests away from the sampling edge, holding a refused write
  always @(negedge i_clk) begin
    if (!i_rst_n || o_done || !init_done) begin
      rd_en = 1'b0;
      wr_en = 1'b0;
      hold_write = 1'b0;
    end else begin
      rd_en   = ($urandom_range(9, 0) < 7);
      rd_addr = pick_addr();
      if (!hold_write) begin
        wr_en   = ($urandom_range(9, 0) < 8);
        wr_addr = pick_addr();
        wr_data = random_word();
        if (rd_en && $urandom_range(3, 0) == 0) wr_addr = rd_addr;
      end
    end
  end

  // Check reads and follow accepted writes
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      forget_all();
      hold_write = 1'b0;
    end else if (!o_done) begin
      cycle++;

      if (check_pending) begin
        checked_reads++;
        if (rd_data !== expected) begin
          o_errors++;
          $error("%s: read of %0h gave %0h, expected %0h", NAME, expected_addr, rd_data, expected);
        end
      end

      // A forwarding read sees the write taken in its own cycle
      if (READ_FORWARD && wr_en && wr_ready) begin
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
        if (rd_en && wr_addr == rd_addr) forwarded_reads++;
      end
      check_pending = rd_en && known[rd_addr];
      expected = model[rd_addr];
      expected_addr = rd_addr;

      hold_write = 1'b0;
      if (wr_en && wr_ready) begin
        accepted_writes++;
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end else if (wr_en) begin
        refused_writes++;
        hold_write = 1'b1;
      end

      if (hold) hold_cycles++;
      if (int'(level) == QUEUE_DEPTH) full_cycles++;
      if (hold != (int'(level) >= QUEUE_DEPTH / 2)) begin
        o_errors++;
        $error("%s: hold %0d at queue level %0d", NAME, hold, level);
      end

      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, %0d reads checked, %0d writes refused", NAME, cycle,
                 checked_reads, refused_writes);
      end
      if (cycle >= CYCLES) begin
        $display(
            "%s: done, %0d reads checked (%0d forwarded), %0d writes (%0d refused), %0d cycles on hold, %0d full",
            NAME, checked_reads, forwarded_reads, accepted_writes, refused_writes, hold_cycles,
            full_cycles);
        o_done = 1'b1;
      end
    end
  end

endmodule
