// RAM write refusal probe

module stm_sched_stall_probe (
    input logic i_clk
);

  // Find whether this RAM belongs to the shaping of a level
  function automatic bit in_shaping();
    string path;
    path = $sformatf("%m");
    for (int index = 0; index + 6 <= path.len(); index++) begin
      if (path.substr(index, index + 5) == "_shape") return 1'b1;
    end
    return 1'b0;
  endfunction

  // Follow the bench's refusal rate. The shaper takes a charge in every cycle and has no hold,
  // so the RAMs of the shaping units refuse nothing. Their wheels are refused writes in their
  // own bench.
  always @(posedge i_clk) begin
    if (!in_shaping()) stm_ram_1r1w.wr_stall_percent <= tb.ram_stall_percent;
  end

endmodule
