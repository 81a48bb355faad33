// RAM write refusal probe

module stm_wheel_stall_probe (
    input logic i_clk
);

  // Follow the bench's refusal rate
  always @(posedge i_clk) stm_ram_1r1w.wr_stall_percent <= tb.ram_stall_percent;

endmodule
