// RAM with write queue

module stm_ram_queued #(
    parameter int               DEPTH          = 4096,
    parameter int               WIDTH          = 16,
    parameter int               ADDR_W         = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int               QUEUE_DEPTH    = 8,
    parameter int               HOLD_LEVEL     = QUEUE_DEPTH / 2,
    parameter bit               SWEEP          = 1'b1,
    parameter logic [WIDTH-1:0] SWEEP_VALUE    = '0,
    parameter bit               READ_FORWARD   = 1'b0,
    parameter bit               WRITE_BUFFERED = 1'b0,
    parameter bit               TWIN           = 1'b0,
    parameter int               LEVEL_W        = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic               o_init_done,
    input  logic               i_rd_en,
    input  logic [ ADDR_W-1:0] i_rd_addr,
    output logic [  WIDTH-1:0] o_rd_data,
    input  logic               i_wr_en,
    input  logic [ ADDR_W-1:0] i_wr_addr,
    input  logic [  WIDTH-1:0] i_wr_data,
    output logic               o_wr_ready,
    output logic [LEVEL_W-1:0] o_level,
    output logic               o_hold
);

  localparam int SLOT_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;

  // Clear sweep
  logic [       ADDR_W:0] sweep_count_r;
  logic                   sweep_done_r;

  // Write queue, at most one entry per address
  logic [QUEUE_DEPTH-1:0] valid_r;
  logic [     ADDR_W-1:0] addr_r        [QUEUE_DEPTH];
  logic [      WIDTH-1:0] data_r        [QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] wr_match;
  logic [QUEUE_DEPTH-1:0] free;
  logic                   wr_take;
  logic                   queue_ready;
  logic                   queue_take;

  // Write into the queue, from the input stage when writes are buffered
  logic                   stage_valid_r;
  logic [     ADDR_W-1:0] stage_addr_r;
  logic [      WIDTH-1:0] stage_data_r;
  logic                   stage_hit;
  logic                   queue_wr_en;
  logic [     ADDR_W-1:0] queue_wr_addr;
  logic [      WIDTH-1:0] queue_wr_data;
  logic                   queue_busy;
  logic                   drain;
  logic [     SLOT_W-1:0] drain_slot;
  logic                   direct;
  logic                   merge;
  logic [     SLOT_W-1:0] merge_slot;
  logic                   absorbed;
  logic                   alloc;
  logic [     SLOT_W-1:0] alloc_slot;

  // Read search
  logic [QUEUE_DEPTH-1:0] rd_match;
  logic                   rd_hit;
  logic [      WIDTH-1:0] rd_hit_data;
  logic                   rd_hit_r;
  logic [      WIDTH-1:0] rd_hit_data_r;
  logic [      WIDTH-1:0] ram_rd_data;

  // RAM write port
  logic                   ram_wr_en;
  logic [     ADDR_W-1:0] ram_wr_addr;
  logic [      WIDTH-1:0] ram_wr_data;
  logic                   ram_wr_ready;

  // Clear one word per accepted write after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_count_r <= '0;
      sweep_done_r  <= !SWEEP;
    end else if (!sweep_done_r && ram_wr_ready) begin
      sweep_count_r <= sweep_count_r + 1'b1;
      sweep_done_r  <= (int'(sweep_count_r) == DEPTH - 1);
    end
  end

  assign o_init_done = sweep_done_r;

  // Report the queue level, and ask the writer to pause from the hold level on
  always_comb begin
    o_level = LEVEL_W'($countones(valid_r)) + LEVEL_W'(WRITE_BUFFERED && stage_valid_r);
    o_hold  = int'(o_level) >= HOLD_LEVEL;
  end

  // Take buffered writes into a stage register first, so that the queue
  // logic starts from registers
  always_comb begin
    if (WRITE_BUFFERED) begin
      queue_wr_en   = stage_valid_r;
      queue_wr_addr = stage_addr_r;
      queue_wr_data = stage_data_r;
    end else begin
      queue_wr_en   = i_wr_en;
      queue_wr_addr = i_wr_addr;
      queue_wr_data = i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (WRITE_BUFFERED) begin
      if (wr_take) stage_valid_r <= 1'b1;
      else if (queue_take) stage_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      stage_addr_r <= i_wr_addr;
      stage_data_r <= i_wr_data;
    end
  end

  // Choose the entry to drain and a free entry
  always_comb begin
    queue_busy = |valid_r;
    drain_slot = '0;
    for (int slot = QUEUE_DEPTH - 1; slot >= 0; slot--) begin
      if (valid_r[slot]) drain_slot = SLOT_W'(slot);
    end
    drain = queue_busy && ram_wr_ready && sweep_done_r;

    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      wr_match[slot] = valid_r[slot] && (addr_r[slot] == queue_wr_addr);
      free[slot]     = !valid_r[slot] || (drain && SLOT_W'(slot) == drain_slot);
    end

    merge_slot = '0;
    alloc_slot = '0;
    for (int slot = QUEUE_DEPTH - 1; slot >= 0; slot--) begin
      if (wr_match[slot]) merge_slot = SLOT_W'(slot);
      if (free[slot]) alloc_slot = SLOT_W'(slot);
    end

    // Refuse writes while no entry is free, so the writer keeps its word
    queue_ready = |free;
    queue_take = queue_wr_en && queue_ready;
    o_wr_ready = WRITE_BUFFERED ? (!stage_valid_r || queue_ready) : queue_ready;
    wr_take = i_wr_en && o_wr_ready;

    // A write to the entry being drained replaces the drained data instead. With
    // buffered writes it takes a new entry, so that the RAM is written from
    // registers only.
    direct = !WRITE_BUFFERED && queue_take && !queue_busy && ram_wr_ready;
    merge       = queue_take && !direct && (|wr_match) &&
        !(WRITE_BUFFERED && drain && (merge_slot == drain_slot));
    absorbed = !WRITE_BUFFERED && merge && drain && (merge_slot == drain_slot);
    alloc = queue_take && !direct && !merge;
  end

  // Drain the queue ahead of new writes
  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = queue_wr_addr;
    ram_wr_data = queue_wr_data;
    if (!sweep_done_r) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = sweep_count_r[ADDR_W-1:0];
      ram_wr_data = SWEEP_VALUE;
    end else if (drain) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = addr_r[drain_slot];
      ram_wr_data = absorbed ? queue_wr_data : data_r[drain_slot];
    end else if (direct) begin
      ram_wr_en = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (drain) valid_r[drain_slot] <= 1'b0;
      if (alloc) valid_r[alloc_slot] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge && !absorbed) begin
      data_r[merge_slot] <= queue_wr_data;
    end
    if (alloc) begin
      addr_r[alloc_slot] <= queue_wr_addr;
      data_r[alloc_slot] <= queue_wr_data;
    end
  end

  // Search the queue and the stage with the read, newest last, and the write of
  // the same cycle if asked
  always_comb begin
    rd_hit      = 1'b0;
    rd_hit_data = i_wr_data;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      rd_match[slot] = valid_r[slot] && (addr_r[slot] == i_rd_addr);
      if (rd_match[slot]) begin
        rd_hit      = 1'b1;
        rd_hit_data = data_r[slot];
      end
    end
    stage_hit = WRITE_BUFFERED && stage_valid_r && (stage_addr_r == i_rd_addr);
    if (stage_hit) begin
      rd_hit      = 1'b1;
      rd_hit_data = stage_data_r;
    end
    if (READ_FORWARD && wr_take && (i_wr_addr == i_rd_addr)) begin
      rd_hit      = 1'b1;
      rd_hit_data = i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_hit_r <= 1'b0;
    end else if (i_rd_en) begin
      rd_hit_r <= rd_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en && rd_hit) begin
      rd_hit_data_r <= rd_hit_data;
    end
  end

  assign o_rd_data = rd_hit_r ? rd_hit_data_r : ram_rd_data;

  // A twin RAM never refuses a write, so its queue stays empty
  stm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .TWIN (TWIN)
  ) u_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_en   (i_rd_en),
      .i_rd_addr (i_rd_addr),
      .o_rd_data (ram_rd_data),
      .i_wr_en   (ram_wr_en),
      .i_wr_addr (ram_wr_addr),
      .i_wr_data (ram_wr_data),
      .o_wr_ready(ram_wr_ready)
  );

  // Assertions
  writes_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> sweep_done_r);

  one_entry_per_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_match));

  refused_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en && !o_wr_ready |=> i_wr_en && $stable(
      i_wr_addr
  ) && $stable(
      i_wr_data
  ));

  level_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(o_level) <= QUEUE_DEPTH + int'(WRITE_BUFFERED));

endmodule
