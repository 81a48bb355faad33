// Twin RAM checker

module ram_twin_checker #(
    parameter int DEPTH = 4096,
    parameter int WIDTH = 36,
    parameter int CYCLES = 20000,
    parameter string NAME = "twin"
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int POOL = 16;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              wr_ready;

  stm_ram_twin #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_en   (rd_en),
      .i_rd_addr (rd_addr),
      .o_rd_data (rd_data),
      .i_wr_en   (wr_en),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .o_wr_ready(wr_ready)
  );

  // Reference model
  logic  [ WIDTH-1:0] model           [DEPTH];
  bit                 known           [DEPTH];
  logic  [ADDR_W-1:0] pool            [ POOL];
  string              test;
  int                 cycle;
  int                 checked_reads;
  int                 unknown_reads;
  int                 stage_reads;
  int                 same_bank_cycles;
  int                 refused_writes;
  int                 accepted_writes;
  bit                 check_pending;
  bit                 hold_pending;
  int                 held_reads;
  logic  [ WIDTH-1:0] expected;
  logic  [ADDR_W-1:0] expected_addr;
  int                 hot_bank;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  function automatic int bank_count();
    return 1 << dut.BANK_W;
  endfunction

  // Bank of an address: the XOR of its slices of bank-number width
  function automatic int bank_hash(input logic [ADDR_W-1:0] addr);
    int bank_w = dut.BANK_W;
    int bank = 0;
    for (int bit_index = 0; bit_index < ADDR_W; bit_index++) begin
      bank ^= int'(addr[bit_index]) << (bit_index % bank_w);
    end
    return bank;
  endfunction

  // Pick an address for the chosen test. Every test but the random one keeps most reads
  // and writes in one bank, which a single-port bank could not serve in one cycle.
  function automatic logic [ADDR_W-1:0] pick_addr();
    logic [ADDR_W-1:0] addr;
    addr = ($urandom_range(1, 0) == 0) ? pool[$urandom_range(POOL-1, 0)] : random_addr();
    if (test != "random" && $urandom_range(9, 0) < 8) begin
      addr = addr ^ ADDR_W'(bank_hash(addr) ^ (hot_bank & (bank_count() - 1)));
    end
    return addr;
  endfunction

  // Forget everything, since the staged write is lost in a reset
  task automatic forget_all();
    for (int i = 0; i < DEPTH; i++) begin
      known[i] = 1'b0;
    end
    check_pending = 1'b0;
    hold_pending  = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "random";
    end
    for (int i = 0; i < POOL; i++) begin
      pool[i] = random_addr();
    end
    forget_all();
    o_done = 1'b0;
    o_errors = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    hot_bank = 0;
    $display("%s: %0d x %0d in two copies of %0d banks, test %s", NAME, DEPTH, WIDTH,
             bank_count(), test);
  end

  // Drive requests away from the sampling edge
  always @(negedge i_clk) begin
    if (!i_rst_n || o_done) begin
      rd_en = 1'b0;
      wr_en = 1'b0;
    end else begin
      if (cycle % 256 == 0) begin
        hot_bank = $urandom_range(bank_count() - 1, 0);
      end
      rd_en   = ($urandom_range(9, 0) < 8);
      rd_addr = pick_addr();
      wr_en   = ($urandom_range(9, 0) < 8);
      wr_addr = pick_addr();
      wr_data = random_word();
      if (wr_en && $urandom_range(3, 0) == 0) begin
        pool[$urandom_range(POOL-1, 0)] = wr_addr;
      end
    end
  end

  // Check reads and follow writes, every one of which must be taken
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      forget_all();
    end else if (!o_done) begin
      cycle++;

      if (check_pending || hold_pending) begin
        checked_reads++;
        if (hold_pending) held_reads++;
        if (rd_data !== expected) begin
          o_errors++;
          $error("%s: read of %0h gave %0h, expected %0h%s", NAME, expected_addr, rd_data,
                 expected, hold_pending ? " (held)" : "");
        end
      end

      // Expect the last word to hold through cycles without a read
      if (rd_en) begin
        check_pending = known[rd_addr];
        hold_pending = 1'b0;
        expected = model[rd_addr];
        expected_addr = rd_addr;
      end else begin
        hold_pending  = check_pending || hold_pending;
        check_pending = 1'b0;
      end
      if (rd_en && !known[rd_addr]) begin
        unknown_reads++;
      end
      if (rd_en && dut.rd_hit) begin
        stage_reads++;
      end
      if (rd_en && dut.stage_valid_r && (dut.read_bank == dut.stage_bank_r)) begin
        same_bank_cycles++;
      end

      if (wr_en && wr_ready) begin
        accepted_writes++;
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end else if (wr_en) begin
        refused_writes++;
        o_errors++;
        $error("%s: write of %0h refused", NAME, wr_addr);
      end

      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, %0d reads checked, %0d from the stage, %0d cycles with a read and a write in one bank",
                 NAME, cycle, checked_reads, stage_reads, same_bank_cycles);
      end
      if (cycle >= CYCLES) begin
        $display(
            "%s: done, %0d reads checked (%0d from the stage, %0d held), %0d writes, %0d cycles with a read and a write in one bank, %0d reads of unwritten words",
            NAME, checked_reads, stage_reads, held_reads, accepted_writes, same_bank_cycles,
            unknown_reads);
        o_done = 1'b1;
      end
    end
  end

endmodule
