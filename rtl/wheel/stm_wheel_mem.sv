// Wheel memories

module stm_wheel_mem #(
    parameter int NODES     = 4096,
    parameter int NODE_W    = 12,
    parameter int INFO_W    = 13,
    parameter int ENTRY_W   = 54,
    parameter int WORD_W    = 132,
    parameter int RAM_LISTS = 2048,
    parameter int LIST_W    = 12
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic               o_init_done,
    output logic               o_hold,
    // Node list and lane
    input  logic               i_info_rd_en,
    input  logic [ NODE_W-1:0] i_info_rd_addr,
    output logic [ INFO_W-1:0] o_info_rd_data,
    input  logic               i_info_wr_en,
    input  logic [ NODE_W-1:0] i_info_wr_addr,
    input  logic [ INFO_W-1:0] i_info_wr_data,
    // Links of the operation pipeline
    input  logic               i_link_rd_en,
    input  logic [ NODE_W-1:0] i_link_rd_addr,
    output logic [ NODE_W-1:0] o_prev_rd_data,
    output logic [ENTRY_W-1:0] o_next_rd_data,
    input  logic               i_prev_wr_en,
    input  logic [ NODE_W-1:0] i_prev_wr_addr,
    input  logic [ NODE_W-1:0] i_prev_wr_data,
    input  logic               i_next_wr_en,
    input  logic [ NODE_W-1:0] i_next_wr_addr,
    input  logic [ENTRY_W-1:0] i_next_wr_data,
    // Successor reads of the two cursors
    input  logic               i_drain_rd_en,
    input  logic [ NODE_W-1:0] i_drain_rd_addr,
    output logic [ENTRY_W-1:0] o_drain_rd_data,
    input  logic               i_cascade_rd_en,
    input  logic [ NODE_W-1:0] i_cascade_rd_addr,
    output logic [ENTRY_W-1:0] o_cascade_rd_data,
    // List words, the staging list's word held in flip-flops
    input  logic               i_lists_rd_en,
    input  logic [ LIST_W-1:0] i_lists_rd_addr,
    output logic [ WORD_W-1:0] o_lists_rd_data,
    input  logic               i_keep_rd_en,
    input  logic [ LIST_W-1:0] i_keep_rd_addr,
    output logic [ WORD_W-1:0] o_keep_rd_data,
    input  logic               i_lists_wr_en,
    input  logic [ LIST_W-1:0] i_lists_wr_addr,
    input  logic [ WORD_W-1:0] i_lists_wr_data
);

  localparam int RAM_LIST_W = LIST_W - 1;
  localparam int RAMS = 7;
  localparam int QUEUE_DEPTH = 8;
  localparam int HOLD_LEVEL = QUEUE_DEPTH / 2;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  // Each operation in flight writes at most one word per RAM
  localparam int IN_FLIGHT = 3;

  typedef enum int {
    RAM_INFO         = 0,
    RAM_PREV         = 1,
    RAM_NEXT         = 2,
    RAM_NEXT_DRAIN   = 3,
    RAM_NEXT_CASCADE = 4,
    RAM_LISTS_OPS    = 5,
    RAM_LISTS_KEEP   = 6
  } ram_e;

  logic [  RAMS-1:0]              init_done;
  logic [  RAMS-1:0]              holds;
  logic [  RAMS-1:0]              wr_ready;
  logic [  RAMS-1:0][LEVEL_W-1:0] levels;
  logic [  RAMS-1:0]              wr_en;

  // Staging word
  logic [WORD_W-1:0]              staging_r;
  logic [WORD_W-1:0]              staging_fwd;
  logic                           staging_wr;
  logic                           lists_rd_staging;
  logic                           keep_rd_staging;
  logic                           lists_staging_r;
  logic                           keep_staging_r;
  logic [WORD_W-1:0]              lists_staging_data_r;
  logic [WORD_W-1:0]              keep_staging_data_r;
  logic [WORD_W-1:0]              lists_ram_rd;
  logic [WORD_W-1:0]              keep_ram_rd;
  logic                           lists_ram_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_init_done <= 1'b0;
    end else begin
      o_init_done <= &init_done;
    end
  end

  assign o_hold = |holds;

  // Keep the staging word in flip-flops, read like a RAM word
  assign staging_wr = i_lists_wr_en && i_lists_wr_addr[LIST_W-1];
  assign lists_ram_wr = i_lists_wr_en && !i_lists_wr_addr[LIST_W-1];
  assign staging_fwd = staging_wr ? i_lists_wr_data : staging_r;
  assign lists_rd_staging = i_lists_rd_en && i_lists_rd_addr[LIST_W-1];
  assign keep_rd_staging = i_keep_rd_en && i_keep_rd_addr[LIST_W-1];

  always_ff @(posedge i_clk) begin
    if (staging_wr) staging_r <= i_lists_wr_data;
    if (lists_rd_staging) lists_staging_data_r <= staging_fwd;
    if (keep_rd_staging) keep_staging_data_r <= staging_fwd;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lists_staging_r <= 1'b0;
      keep_staging_r  <= 1'b0;
    end else begin
      if (i_lists_rd_en) lists_staging_r <= i_lists_rd_addr[LIST_W-1];
      if (i_keep_rd_en) keep_staging_r <= i_keep_rd_addr[LIST_W-1];
    end
  end

  assign o_lists_rd_data = lists_staging_r ? lists_staging_data_r : lists_ram_rd;
  assign o_keep_rd_data = keep_staging_r ? keep_staging_data_r : keep_ram_rd;

  assign wr_en = {
    lists_ram_wr, lists_ram_wr, i_next_wr_en, i_next_wr_en, i_next_wr_en, i_prev_wr_en, i_info_wr_en
  };

  stm_ram_queued #(
      .DEPTH         (NODES),
      .WIDTH         (INFO_W),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .HOLD_LEVEL    (HOLD_LEVEL),
      .READ_FORWARD  (1'b1),
      .WRITE_BUFFERED(1'b1)
  ) u_info (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done[RAM_INFO]),
      .i_rd_en    (i_info_rd_en),
      .i_rd_addr  (i_info_rd_addr),
      .o_rd_data  (o_info_rd_data),
      .i_wr_en    (i_info_wr_en),
      .i_wr_addr  (i_info_wr_addr),
      .i_wr_data  (i_info_wr_data),
      .o_wr_ready (wr_ready[RAM_INFO]),
      .o_level    (levels[RAM_INFO]),
      .o_hold     (holds[RAM_INFO])
  );

  stm_ram_queued #(
      .DEPTH         (NODES),
      .WIDTH         (NODE_W),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .HOLD_LEVEL    (HOLD_LEVEL),
      .READ_FORWARD  (1'b1),
      .WRITE_BUFFERED(1'b1)
  ) u_prev (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done[RAM_PREV]),
      .i_rd_en    (i_link_rd_en),
      .i_rd_addr  (i_link_rd_addr),
      .o_rd_data  (o_prev_rd_data),
      .i_wr_en    (i_prev_wr_en),
      .i_wr_addr  (i_prev_wr_addr),
      .i_wr_data  (i_prev_wr_data),
      .o_wr_ready (wr_ready[RAM_PREV]),
      .o_level    (levels[RAM_PREV]),
      .o_hold     (holds[RAM_PREV])
  );

  // Next links, one copy per reader
  stm_ram_queued #(
      .DEPTH         (NODES),
      .WIDTH         (ENTRY_W),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .HOLD_LEVEL    (HOLD_LEVEL),
      .READ_FORWARD  (1'b1),
      .WRITE_BUFFERED(1'b1)
  ) u_next (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done[RAM_NEXT]),
      .i_rd_en    (i_link_rd_en),
      .i_rd_addr  (i_link_rd_addr),
      .o_rd_data  (o_next_rd_data),
      .i_wr_en    (i_next_wr_en),
      .i_wr_addr  (i_next_wr_addr),
      .i_wr_data  (i_next_wr_data),
      .o_wr_ready (wr_ready[RAM_NEXT]),
      .o_level    (levels[RAM_NEXT]),
      .o_hold     (holds[RAM_NEXT])
  );

  stm_ram_queued #(
      .DEPTH         (NODES),
      .WIDTH         (ENTRY_W),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .HOLD_LEVEL    (HOLD_LEVEL),
      .READ_FORWARD  (1'b1),
      .WRITE_BUFFERED(1'b1)
  ) u_next_drain (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done[RAM_NEXT_DRAIN]),
      .i_rd_en    (i_drain_rd_en),
      .i_rd_addr  (i_drain_rd_addr),
      .o_rd_data  (o_drain_rd_data),
      .i_wr_en    (i_next_wr_en),
      .i_wr_addr  (i_next_wr_addr),
      .i_wr_data  (i_next_wr_data),
      .o_wr_ready (wr_ready[RAM_NEXT_DRAIN]),
      .o_level    (levels[RAM_NEXT_DRAIN]),
      .o_hold     (holds[RAM_NEXT_DRAIN])
  );

  stm_ram_queued #(
      .DEPTH         (NODES),
      .WIDTH         (ENTRY_W),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .HOLD_LEVEL    (HOLD_LEVEL),
      .READ_FORWARD  (1'b1),
      .WRITE_BUFFERED(1'b1)
  ) u_next_cascade (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done[RAM_NEXT_CASCADE]),
      .i_rd_en    (i_cascade_rd_en),
      .i_rd_addr  (i_cascade_rd_addr),
      .o_rd_data  (o_cascade_rd_data),
      .i_wr_en    (i_next_wr_en),
      .i_wr_addr  (i_next_wr_addr),
      .i_wr_data  (i_next_wr_data),
      .o_wr_ready (wr_ready[RAM_NEXT_CASCADE]),
      .o_level    (levels[RAM_NEXT_CASCADE]),
      .o_hold     (holds[RAM_NEXT_CASCADE])
  );

  // Slot heads and tails, one copy for the operations and one for slot upkeep
  stm_ram_queued #(
      .DEPTH         (RAM_LISTS),
      .WIDTH         (WORD_W),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .HOLD_LEVEL    (HOLD_LEVEL),
      .READ_FORWARD  (1'b1),
      .WRITE_BUFFERED(1'b1)
  ) u_lists (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done[RAM_LISTS_OPS]),
      .i_rd_en    (i_lists_rd_en && !i_lists_rd_addr[LIST_W-1]),
      .i_rd_addr  (i_lists_rd_addr[RAM_LIST_W-1:0]),
      .o_rd_data  (lists_ram_rd),
      .i_wr_en    (lists_ram_wr),
      .i_wr_addr  (i_lists_wr_addr[RAM_LIST_W-1:0]),
      .i_wr_data  (i_lists_wr_data),
      .o_wr_ready (wr_ready[RAM_LISTS_OPS]),
      .o_level    (levels[RAM_LISTS_OPS]),
      .o_hold     (holds[RAM_LISTS_OPS])
  );

  stm_ram_queued #(
      .DEPTH         (RAM_LISTS),
      .WIDTH         (WORD_W),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .HOLD_LEVEL    (HOLD_LEVEL),
      .READ_FORWARD  (1'b1),
      .WRITE_BUFFERED(1'b1)
  ) u_lists_keep (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done[RAM_LISTS_KEEP]),
      .i_rd_en    (i_keep_rd_en && !i_keep_rd_addr[LIST_W-1]),
      .i_rd_addr  (i_keep_rd_addr[RAM_LIST_W-1:0]),
      .o_rd_data  (keep_ram_rd),
      .i_wr_en    (lists_ram_wr),
      .i_wr_addr  (i_lists_wr_addr[RAM_LIST_W-1:0]),
      .i_wr_data  (i_lists_wr_data),
      .o_wr_ready (wr_ready[RAM_LISTS_KEEP]),
      .o_level    (levels[RAM_LISTS_KEEP]),
      .o_hold     (holds[RAM_LISTS_KEEP])
  );

  // Assertions
  if (RAM_LISTS != (1 << RAM_LIST_W)) begin : g_bad_lists
    $error("The list RAM must have a power-of-two depth");
  end

  ram_writes_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_en & ~wr_ready) == '0);

  for (genvar ram = 0; ram < RAMS; ram++) begin : g_bound
    ram_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(levels[ram]) <= HOLD_LEVEL + IN_FLIGHT);
  end

endmodule
