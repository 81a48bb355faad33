// RAM fault probe

module stm_ram_probe #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 72
) (
    input logic i_clk
);

  // Follow the bench's refusal rate and flip one bit in every word on request
  always @(posedge i_clk) begin
    stm_ram_1r1w.wr_stall_percent <= tb.ram_stall_percent;
    if (tb.flip_request && tb.flip_width == WIDTH && tb.flip_depth == DEPTH) begin
      for (int unsigned address = 0; address < DEPTH; address++) begin
        stm_ram_1r1w.flip_bit(address, $urandom_range(WIDTH - 1, 0));
      end
      tb.flipped_rams++;
      $display("flipped one bit in each of %0d words of %m", DEPTH);
    end
  end

endmodule
