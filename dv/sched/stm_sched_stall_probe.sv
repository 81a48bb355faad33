// RAM write refusal probe

module stm_sched_stall_probe (
    input logic i_clk
);

  // Find whether this RAM's path names a unit
  function automatic bit in_unit(input string unit);
    string path;
    path = $sformatf("%m");
    for (int index = 0; index + unit.len() <= path.len(); index++) begin
      if (path.substr(index, index + unit.len() - 1) == unit) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Follow the bench's refusal rate. The shaper takes a charge in every cycle and has no hold,
  // so the RAMs of the shaping units refuse nothing. Their wheels are refused writes in their
  // own bench. A refusal rate of the list units alone replaces the bench's rate there.
  always @(posedge i_clk) begin
    if (in_unit("u_lists") && tb.list_stall_percent != 0) begin
      stm_ram_1r1w.wr_stall_percent <= tb.list_stall_percent;
    end else if (!in_unit("_shape")) begin
      stm_ram_1r1w.wr_stall_percent <= tb.ram_stall_percent;
    end
  end

endmodule
