// Pipelined multiplier

module stm_shaper_mul #(
    parameter int A_W       = 33,
    parameter int B_W       = 38,
    parameter int PRODUCT_W = A_W + B_W
) (
    input  logic                 i_clk,
    input  logic [      A_W-1:0] i_a,
    input  logic [      B_W-1:0] i_b,
    output logic [PRODUCT_W-1:0] o_product
);

  localparam int A_LO = (A_W + 1) / 2;
  localparam int A_HI = A_W - A_LO;
  localparam int B_LO = (B_W + 1) / 2;
  localparam int B_HI = B_W - B_LO;
  localparam int LOW_W = A_W + B_LO;
  localparam int HIGH_W = A_W + B_HI;

  // Each partial product is about 16 by 16 bits and takes a stage of its own
  logic [A_LO+B_LO-1:0] low_low_r;
  logic [A_HI+B_LO-1:0] high_low_r;
  logic [A_LO+B_HI-1:0] low_high_r;
  logic [A_HI+B_HI-1:0] high_high_r;
  logic [LOW_W-1:0] low_sum_r;
  logic [HIGH_W-1:0] high_sum_r;

  // Form the partial products
  always_ff @(posedge i_clk) begin
    low_low_r   <= (A_LO + B_LO)'(i_a[A_LO-1:0]) * (A_LO + B_LO)'(i_b[B_LO-1:0]);
    high_low_r  <= (A_HI + B_LO)'(i_a[A_W-1:A_LO]) * (A_HI + B_LO)'(i_b[B_LO-1:0]);
    low_high_r  <= (A_LO + B_HI)'(i_a[A_LO-1:0]) * (A_LO + B_HI)'(i_b[B_W-1:B_LO]);
    high_high_r <= (A_HI + B_HI)'(i_a[A_W-1:A_LO]) * (A_HI + B_HI)'(i_b[B_W-1:B_LO]);
  end

  // Add them in pairs, one add a stage
  always_ff @(posedge i_clk) begin
    low_sum_r  <= LOW_W'(low_low_r) + (LOW_W'(high_low_r) << A_LO);
    high_sum_r <= HIGH_W'(low_high_r) + (HIGH_W'(high_high_r) << A_LO);
  end

  always_ff @(posedge i_clk) begin
    o_product <= PRODUCT_W'(low_sum_r) + (PRODUCT_W'(high_sum_r) << B_LO);
  end

endmodule
