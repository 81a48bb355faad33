// Twin banked RAM

module stm_ram_twin #(
    parameter int DEPTH = 4096,
    parameter int WIDTH = 36,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int MACRO_DEPTH = (DEPTH >= 8192) ? 2048 : (DEPTH >= 1024) ? 256 : 64,
    parameter int MACRO_WIDTH = (DEPTH >= 8192) ? 39 : (DEPTH >= 1024) ? 34 : 28
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic              o_wr_ready
);

  localparam int MACRO_BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int BANK_W = (MACRO_BANKS > 2) ? $clog2(MACRO_BANKS) : 1;
  localparam int BANKS = 1 << BANK_W;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROW_W = ADDR_W - BANK_W;
  localparam int ROWS = 1 << ROW_W;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COLUMNS*MACRO_WIDTH-1:0] line_t;

  // Fold the whole address into the bank number, as the banked RAM does
  function automatic bank_t bank_of(input logic [ADDR_W-1:0] addr);
    bank_t bank;
    bank = '0;
    for (int low = 0; low < ADDR_W; low += BANK_W) begin
      for (int bit_index = 0; bit_index < BANK_W; bit_index++) begin
        if (low + bit_index < ADDR_W) begin
          bank[bit_index] ^= addr[low+bit_index];
        end
      end
    end
    return bank;
  endfunction

  // The row reads only the upper part of the address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic row_t row_of(input logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:BANK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Write stage
  logic                    stage_valid_r;
  logic [      ADDR_W-1:0] stage_addr_r;
  bank_t                   stage_bank_r;
  logic [       WIDTH-1:0] stage_data_r;

  // Live copy of every word, marked a cycle after the macro write
  logic [        ROWS-1:0] live_r          [BANKS];
  logic                    mark_valid_r;
  bank_t                   mark_bank_r;
  row_t                    mark_row_r;
  logic                    mark_copy_r;
  logic [        ROWS-1:0] stage_live_r;
  logic [        ROWS-1:0] stage_live_nxt;
  logic                    mark_same_bank_r;
  logic                    stage_mark_hit;
  logic                    stage_read_live;
  logic                    write_copy;
  logic [             1:0] copy_written;
  logic [MACRO_ADDR_W-1:0] stage_bank_addr [2];

  // Read side
  bank_t                   read_bank;
  row_t                    read_row;
  logic                    read_live;
  logic                    rd_hit;
  logic                    rd_pending_r;
  logic                    rd_hit_r;
  logic [       WIDTH-1:0] rd_hit_data_r;
  logic [     2*BANKS-1:0] rd_select_r;
  logic [       WIDTH-1:0] rd_macro_data;
  logic [       WIDTH-1:0] rd_hold_r;
  line_t                   copy_rd_data    [2][BANKS];

  // Macro controls
  logic [       BANKS-1:0] stage_bank_hot_r;
  logic [       BANKS-1:0] bank_read;
  logic [       BANKS-1:0] bank_write      [2];
  logic [       BANKS-1:0] macro_enable    [2];
  logic [MACRO_ADDR_W-1:0] macro_addr      [2][BANKS];

  // Register every write, so that its enable and address reach the macros from
  // registers. The stage writes in the next cycle whatever the read does.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= i_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_addr_r <= i_wr_addr;
    stage_bank_r <= bank_of(i_wr_addr);
    stage_data_r <= i_wr_data;
    for (int b = 0; b < BANKS; b++) begin
      stage_bank_hot_r[b] <= (bank_of(i_wr_addr) == bank_t'(b));
    end
  end

  assign o_wr_ready = 1'b1;

  // Copy the live bits of the next stage's bank as the write is staged, with the mark
  // that lands in this cycle. The mark of the stage's own cycle comes from the write
  // staged before, and is taken by a compare of its row with the read row alone.
  always_comb begin
    stage_live_nxt = live_r[bank_of(i_wr_addr)];
    if (mark_valid_r && (mark_bank_r == bank_of(i_wr_addr))) begin
      stage_live_nxt[mark_row_r] = mark_copy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_live_r     <= stage_live_nxt;
    mark_same_bank_r <= stage_valid_r && (stage_bank_r == bank_of(i_wr_addr));
  end

  // Write the copy that the read leaves alone. The read takes the live copy of
  // its word, so the staged write goes to the other copy of the read row in the
  // stage's bank. A read of another bank, or none, meets no write, and then
  // either copy does. The late read address only picks one of the stage's
  // live bits, and the read enable stays off the choice.
  always_comb begin
    read_bank       = bank_of(i_rd_addr);
    read_row        = row_of(i_rd_addr);
    stage_mark_hit  = mark_same_bank_r && (mark_row_r == read_row);
    stage_read_live = stage_mark_hit ? mark_copy_r : stage_live_r[read_row];
    write_copy      = !stage_read_live;
    copy_written[0] = !write_copy;
    copy_written[1] = write_copy;
    for (int c = 0; c < 2; c++) begin
      stage_bank_addr[c] = copy_written[c] ? MACRO_ADDR_W'(row_of(stage_addr_r))
                                           : MACRO_ADDR_W'(read_row);
    end
  end

  // Mark the written copy live a cycle later. The write would otherwise reach
  // every bit of the table straight from the read address.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= stage_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_bank_r <= stage_bank_r;
    mark_row_r  <= row_of(stage_addr_r);
    mark_copy_r <= write_copy;
  end

  always_ff @(posedge i_clk) begin
    if (mark_valid_r) begin
      live_r[mark_bank_r][mark_row_r] <= mark_copy_r;
    end
  end

  // Read the bank in both copies unless the write takes it. The write never
  // takes the live copy of the read word. Both copies of the stage's bank are
  // enabled, so that the copy choice reaches only the write enables and rows.
  // The copy left unwritten reads the read row, which is used only when the
  // read falls in that bank.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b] = i_rd_en && (read_bank == bank_t'(b));
      for (int c = 0; c < 2; c++) begin
        bank_write[c][b] = stage_valid_r && stage_bank_hot_r[b] && copy_written[c];
        macro_enable[c][b] = bank_read[b] || (stage_valid_r && stage_bank_hot_r[b]);
        macro_addr[c][b] = stage_bank_hot_r[b] ? stage_bank_addr[c] : MACRO_ADDR_W'(read_row);
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        stm_ram_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .i_clk    (i_clk),
            .i_enable (macro_enable[c][b]),
            .i_write  (bank_write[c][b]),
            .i_addr   (macro_addr[c][b]),
            .i_wr_data(MACRO_WIDTH'(line_t'(stage_data_r) >> (column * MACRO_WIDTH))),
            .o_rd_data(copy_rd_data[c][b][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // Take a read of the staged word from the stage, as its macro write lands
  // in the same cycle
  assign rd_hit = stage_valid_r && (stage_addr_r == i_rd_addr);

  // Find the live copy of the read word, with the mark still pending
  always_comb begin
    read_live = live_r[read_bank][read_row];
    if (mark_valid_r && (mark_bank_r == read_bank) && (mark_row_r == read_row)) begin
      read_live = mark_copy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= i_rd_en;
    end
  end

  // Register a one-hot select of the macro that holds the read word
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_hit_r      <= rd_hit;
      rd_hit_data_r <= stage_data_r;
      for (int c = 0; c < 2; c++) begin
        for (int b = 0; b < BANKS; b++) begin
          rd_select_r[c*BANKS+b] <= (read_live == 1'(c)) && (read_bank == bank_t'(b));
        end
      end
    end
  end

  always_comb begin
    rd_macro_data = '0;
    for (int c = 0; c < 2; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        rd_macro_data |= {WIDTH{rd_select_r[c*BANKS+b]}} & WIDTH'(copy_rd_data[c][b]);
      end
    end
  end

  // Hold the last word between reads, as a macro output is lost on its next write
  always_ff @(posedge i_clk) begin
    if (rd_pending_r) begin
      rd_hold_r <= o_rd_data;
    end
  end

  always_comb begin
    if (!rd_pending_r) begin
      o_rd_data = rd_hold_r;
    end else if (rd_hit_r) begin
      o_rd_data = rd_hit_data_r;
    end else begin
      o_rd_data = rd_macro_data;
    end
  end

  if (ROW_W > MACRO_ADDR_W) begin : g_bad_size
    $error("stm_ram_twin: %0d words do not fit %0d banks of %0d", DEPTH, BANKS, MACRO_DEPTH);
  end

  read_keeps_live_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en && stage_valid_r && (read_bank == stage_bank_r) |-> (write_copy != read_live));

  wr_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (int'(i_wr_addr) < DEPTH));

  rd_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (int'(i_rd_addr) < DEPTH));

endmodule
