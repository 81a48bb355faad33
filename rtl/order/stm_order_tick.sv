// Order age tick

module stm_order_tick (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [31:0] i_interval,
    output logic        o_enable,
    output logic        o_tick
);

  localparam int STEP_W = 28;

  logic [STEP_W-1:0] period;
  logic [STEP_W-1:0] count_r;
  logic              due;
  logic              tick_r;

  // Tick every interval / 16 cycles, at least every cycle
  assign period   = (i_interval[31:4] == '0) ? STEP_W'(1) : i_interval[31:4];
  assign o_enable = (i_interval != '0);
  assign due      = (count_r >= period - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      tick_r  <= 1'b0;
    end else begin
      count_r <= due ? '0 : count_r + 1'b1;
      tick_r  <= due;
    end
  end

  assign o_tick = tick_r;

  // A shortened interval takes effect at the next tick
  count_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due |=> count_r == '0);

endmodule
