// RAM wrapper checker

module ram_checker #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 72,
    parameter bit TWIN = 1'b0,
    parameter int CYCLES = 20000,
    parameter string NAME = "ram"
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int POOL = 16;

  // Requests in ten cycles
  localparam int LOAD = TWIN ? 8 : 7;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              wr_ready;

  // Probes into the wrapper
  logic              rd_hit;
  logic              wr_merge;
  logic              same_bank;

  // Both branches are named g_dut, so that g_dut.dut reaches either wrapper
  if (TWIN) begin : g_dut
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

    assign rd_hit = dut.rd_hit;
    assign wr_merge = 1'b0;
    assign same_bank = dut.stage_valid_r && (dut.read_bank == dut.stage_bank_r);
  end else begin : g_dut
    stm_ram_banked #(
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

    assign rd_hit = dut.rd_hit;
    assign wr_merge = dut.wr_merge;
    assign same_bank = 1'b0;
  end

  // Reference model
  logic  [ WIDTH-1:0] model           [DEPTH];
  bit                 known           [DEPTH];
  logic  [ADDR_W-1:0] pool            [ POOL];
  string              test;
  int                 cycle;
  int                 checked_reads;
  int                 unknown_reads;
  int                 hit_reads;
  int                 same_bank_cycles;
  int                 refused_writes;
  int                 merged_writes;
  int                 accepted_writes;
  bit                 check_pending;
  bit                 hold_pending;
  int                 held_reads;
  logic  [ WIDTH-1:0] expected;
  logic  [ADDR_W-1:0] expected_addr;
  bit                 hold_write;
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
    return 1 << g_dut.dut.BANK_W;
  endfunction

  // Bank of an address: the XOR of its slices of bank-number width
  function automatic int bank_hash(input logic [ADDR_W-1:0] addr);
    int bank_w = g_dut.dut.BANK_W;
    int bank = 0;
    for (int bit_index = 0; bit_index < ADDR_W; bit_index++) begin
      bank ^= int'(addr[bit_index]) << (bit_index % bank_w);
    end
    return bank;
  endfunction

  // Move an address into the hot bank
  function automatic logic [ADDR_W-1:0] to_hot_bank(input logic [ADDR_W-1:0] addr);
    return addr ^ ADDR_W'(bank_hash(addr) ^ (hot_bank & (bank_count() - 1)));
  endfunction

  // Pick an address for the chosen test. On the twin RAM every test but the
  // random one keeps most reads and writes in one bank, which a single-port
  // bank could not serve in one cycle.
  function automatic logic [ADDR_W-1:0] pick_addr(input bit for_read);
    logic [ADDR_W-1:0] addr;
    if (TWIN) begin
      addr = ($urandom_range(1, 0) == 0) ? pool[$urandom_range(POOL-1, 0)] : random_addr();
      if (test != "random" && $urandom_range(9, 0) < 8) begin
        addr = to_hot_bank(addr);
      end
      return addr;
    end
    case (test)
      "hot": return ADDR_W'($urandom_range(7, 0) * 3);
      "collide": begin
        // Keep reads and most writes in one bank so that writes wait in the buffer
        addr = ($urandom_range(1, 0) == 0) ? pool[$urandom_range(POOL-1, 0)] : random_addr();
        if (for_read || $urandom_range(9, 0) < 8) begin
          addr = to_hot_bank(addr);
        end
        return addr;
      end
      default: begin
        return ($urandom_range(1, 0) == 0) ? pool[$urandom_range(POOL-1, 0)] : random_addr();
      end
    endcase
  endfunction

  // Forget everything, since buffered and staged writes are lost in a reset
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
    hold_write = 1'b0;
    hot_bank = 0;
    if (TWIN) begin
      $display("%s: %0d x %0d in two copies of %0d banks, test %s", NAME, DEPTH, WIDTH,
               bank_count(), test);
    end else begin
      $display("%s: %0d x %0d in %0d banks, test %s", NAME, DEPTH, WIDTH, bank_count(), test);
    end
  end

  // Drive requests away from the sampling edge
  always @(negedge i_clk) begin
    if (!i_rst_n || o_done) begin
      rd_en = 1'b0;
      wr_en = 1'b0;
    end else begin
      if (cycle % 256 == 0) begin
        hot_bank = TWIN ? $urandom_range(bank_count() - 1, 0) : int'(random_addr());
      end
      rd_en   = ($urandom_range(9, 0) < LOAD);
      rd_addr = pick_addr(1'b1);

      // Retry a refused write or drop it
      if (!hold_write) begin
        wr_en   = ($urandom_range(9, 0) < LOAD);
        wr_addr = pick_addr(1'b0);
        wr_data = random_word();
        if (wr_en && $urandom_range(3, 0) == 0) begin
          pool[$urandom_range(POOL-1, 0)] = wr_addr;
        end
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
      if (rd_en && rd_hit) begin
        hit_reads++;
      end
      if (rd_en && same_bank) begin
        same_bank_cycles++;
      end

      // Fail a refused write of the twin RAM, which must take one in every cycle
      hold_write = 1'b0;
      if (wr_en && wr_ready) begin
        accepted_writes++;
        if (wr_merge) begin
          merged_writes++;
        end
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end else if (wr_en) begin
        refused_writes++;
        if (TWIN) begin
          o_errors++;
          $error("%s: write of %0h refused", NAME, wr_addr);
        end else begin
          hold_write = ($urandom_range(1, 0) == 0);
        end
      end

      if (cycle % 5000 == 0) begin
        if (TWIN) begin
          $display("%s: cycle %0d, %0d reads checked, %0d from the stage, %0d cycles with a read and a write in one bank",
                   NAME, cycle, checked_reads, hit_reads, same_bank_cycles);
        end else begin
          $display("%s: cycle %0d, %0d reads checked, %0d from the buffer, %0d writes refused",
                   NAME, cycle, checked_reads, hit_reads, refused_writes);
        end
      end
      if (cycle >= CYCLES) begin
        if (TWIN) begin
          $display(
              "%s: done, %0d reads checked (%0d from the stage, %0d held), %0d writes, %0d cycles with a read and a write in one bank, %0d reads of unwritten words",
              NAME, checked_reads, hit_reads, held_reads, accepted_writes, same_bank_cycles,
              unknown_reads);
        end else begin
          $display(
              "%s: done, %0d reads checked (%0d from the buffer, %0d held), %0d writes (%0d merged, %0d refused), %0d reads of unwritten words",
              NAME, checked_reads, hit_reads, held_reads, accepted_writes, merged_writes,
              refused_writes, unknown_reads);
        end
        o_done = 1'b1;
      end
    end
  end

endmodule
