// Write history forwarding

module stm_bufmgr_fwd #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32,
    parameter int DEPTH  = 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_advance,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [DATA_W-1:0] i_wr_data,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [DATA_W-1:0] i_data,
    output logic [DATA_W-1:0] o_data
);

  logic [ DEPTH-1:0] valid_r;
  logic [ADDR_W-1:0] addr_r  [DEPTH];
  logic [DATA_W-1:0] data_r  [DEPTH];

  // Record the writes of the last advancing cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[DEPTH-2:0], i_wr_en};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      addr_r[0] <= i_wr_addr;
      data_r[0] <= i_wr_data;
      for (int slot = 1; slot < DEPTH; slot++) begin
        addr_r[slot] <= addr_r[slot-1];
        data_r[slot] <= data_r[slot-1];
      end
    end
  end

  // Apply them oldest first so the newest wins
  always_comb begin
    o_data = i_data;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (valid_r[slot] && (addr_r[slot] == i_addr)) begin
        o_data = data_r[slot];
      end
    end
  end

  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "stm_bufmgr_fwd needs a depth of two or more");
  end

endmodule
