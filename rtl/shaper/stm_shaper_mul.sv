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

  // Split both operands into parts of at most 16 bits
  localparam int PART_MAX = 16;
  localparam int A_PARTS = (A_W + PART_MAX - 1) / PART_MAX;
  localparam int B_PARTS = (B_W + PART_MAX - 1) / PART_MAX;
  localparam int A_PART_W = (A_W + A_PARTS - 1) / A_PARTS;
  localparam int B_PART_W = (B_W + B_PARTS - 1) / B_PARTS;
  localparam int A_FULL_W = A_PARTS * A_PART_W;
  localparam int B_FULL_W = B_PARTS * B_PART_W;
  localparam int PARTIAL_W = A_PART_W + B_PART_W;
  localparam int ROW_W = A_FULL_W + B_PART_W;

  typedef logic [PARTIAL_W-1:0] partial_t;
  typedef logic [ROW_W-1:0] row_t;

  logic     [ A_FULL_W-1:0] a_full;
  logic     [ B_FULL_W-1:0] b_full;
  logic     [ A_FULL_W-1:0] a_r;
  logic     [ B_FULL_W-1:0] b_r;
  partial_t                 partial_r[B_PARTS] [A_PARTS];
  row_t                     row_r    [B_PARTS];
  row_t                     row      [B_PARTS];
  logic     [PRODUCT_W-1:0] total;

  assign a_full = A_FULL_W'(i_a);
  assign b_full = B_FULL_W'(i_b);

  // Register the operands
  always_ff @(posedge i_clk) begin
    a_r <= a_full;
    b_r <= b_full;
  end

  // Form every partial product, each in a stage of its own
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < B_PARTS; j++) begin
      for (int i = 0; i < A_PARTS; i++) begin
        partial_r[j][i] <= PARTIAL_W'(a_r[i*A_PART_W+:A_PART_W]) * PARTIAL_W'(b_r[j*B_PART_W+:B_PART_W]);
      end
    end
  end

  // Sum each row of partial products, then the rows
  always_comb begin
    for (int j = 0; j < B_PARTS; j++) begin
      row[j] = '0;
      for (int i = 0; i < A_PARTS; i++)
      row[j] = row[j] + (row_t'(partial_r[j][i]) << (i * A_PART_W));
    end
  end

  always_ff @(posedge i_clk) begin
    row_r <= row;
  end

  always_comb begin
    total = '0;
    for (int j = 0; j < B_PARTS; j++) total = total + (PRODUCT_W'(row_r[j]) << (j * B_PART_W));
  end

  always_ff @(posedge i_clk) begin
    o_product <= total;
  end

endmodule
