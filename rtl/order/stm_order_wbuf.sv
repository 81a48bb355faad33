// Order RAM write buffer

module stm_order_wbuf #(
    parameter int DEPTH = 4,
    parameter int ADDR_W = 10,
    parameter int DATA_W = 72,
    parameter bit KEEP_LAST = 1'b0,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [ ADDR_W-1:0] i_push_addr,
    input  logic [ DATA_W-1:0] i_push_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_wr_en,
    output logic [ ADDR_W-1:0] o_wr_addr,
    output logic [ DATA_W-1:0] o_wr_data,
    input  logic               i_wr_ready,
    input  logic [ ADDR_W-1:0] i_lookup_addr,
    output logic               o_lookup_hit,
    output logic [ DATA_W-1:0] o_lookup_data,
    input  logic [ ADDR_W-1:0] i_queued_addr,
    output logic               o_queued
);

  logic [ ADDR_W-1:0] addr_r       [DEPTH];
  logic [ DATA_W-1:0] data_r       [DEPTH];
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] slot;
  logic               pop;
  logic               last_valid_r;
  logic [ ADDR_W-1:0] last_addr_r;
  logic [ DATA_W-1:0] last_data_r;

  assign pop       = (count_r != '0) && i_wr_ready;
  assign o_wr_en   = (count_r != '0);
  assign o_wr_addr = addr_r[0];
  assign o_wr_data = data_r[0];
  assign o_count   = count_r;

  // Count and push slot
  always_comb begin
    slot      = count_r - COUNT_W'(pop);
    count_nxt = slot + COUNT_W'(i_push);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Shift toward slot 0 as the oldest write leaves. The push slot is written
  // whether or not the push comes, because the push is decided late and the
  // slot holds no write otherwise.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < DEPTH; j++) begin
      if (int'(slot) == j) begin
        addr_r[j] <= i_push_addr;
        data_r[j] <= i_push_data;
      end else if (pop && (j < DEPTH - 1)) begin
        addr_r[j] <= addr_r[j+1];
        data_r[j] <= data_r[j+1];
      end
    end
  end

  // Keep the write that reached the RAM last cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else begin
      last_valid_r <= KEEP_LAST && pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      last_addr_r <= addr_r[0];
      last_data_r <= data_r[0];
    end
  end

  // Look up the newest write to an address
  always_comb begin
    o_lookup_hit  = last_valid_r && (last_addr_r == i_lookup_addr);
    o_lookup_data = last_data_r;
    for (int j = 0; j < DEPTH; j++) begin
      if ((j < int'(count_r)) && (addr_r[j] == i_lookup_addr)) begin
        o_lookup_hit  = 1'b1;
        o_lookup_data = data_r[j];
      end
    end
  end

  // Find a queued write to an address, which the lookup still sees in the next cycle
  always_comb begin
    o_queued = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      if ((j < int'(count_r)) && (addr_r[j] == i_queued_addr)) begin
        o_queued = 1'b1;
      end
    end
  end

  no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(count_r) < DEPTH) || pop);

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);

endmodule
