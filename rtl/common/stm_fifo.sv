// Flip-flop FIFO

module stm_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic             o_full,
    output logic [  PTR_W:0] o_count
);

  logic [WIDTH-1:0] entries_r[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] tail_nxt;
  logic [  PTR_W:0] count_r;
  logic [  PTR_W:0] count_nxt;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] pointer);
    return (int'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  // Pointers and count
  always_comb begin
    head_nxt  = i_pop ? advance(head_r) : head_r;
    tail_nxt  = i_push ? advance(tail_r) : tail_r;
    count_nxt = count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // Storage needs no reset
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entries_r[tail_r] <= i_data;
    end
  end

  assign o_data  = entries_r[head_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (int'(count_r) == DEPTH);
  assign o_count = count_r;

  no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));

  no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

endmodule
