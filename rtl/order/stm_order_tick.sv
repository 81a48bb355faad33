// Order age tick

module stm_order_tick (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [31:0] i_interval,
    output logic        o_enable,
    output logic        o_tick
);

  localparam int STEP_W = 28;

  logic [STEP_W-1:0] last_r;
  logic [STEP_W-1:0] count_r;
  logic              due;
  logic              tick_r;
  logic              enable_r;

  // Tick every interval / 16 cycles, at least every cycle. The last count of a period is
  // registered, so the configuration input reaches no compare directly.
  assign due = (count_r >= last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      tick_r   <= 1'b0;
      enable_r <= 1'b0;
      last_r   <= '0;
    end else begin
      last_r   <= (i_interval[31:4] == '0) ? '0 : i_interval[31:4] - 1'b1;
      count_r  <= due ? '0 : count_r + 1'b1;
      tick_r   <= due;
      enable_r <= (i_interval != '0);
    end
  end

  // Register the enable, so the configuration input reaches no expiry compare directly
  assign o_tick   = tick_r;
  assign o_enable = enable_r;

  // A shortened interval takes effect at the next tick
  count_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due |=> count_r == '0);

endmodule
