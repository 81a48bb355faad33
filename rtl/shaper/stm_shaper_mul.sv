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

  // Split A into nibbles and B into bytes
  localparam int A_PART_W = 4;
  localparam int B_PART_W = 8;
  localparam int A_PARTS = (A_W + A_PART_W - 1) / A_PART_W;
  localparam int B_PARTS = (B_W + B_PART_W - 1) / B_PART_W;
  localparam int A_FULL_W = A_PARTS * A_PART_W;
  localparam int B_FULL_W = B_PARTS * B_PART_W;
  localparam int PARTIAL_W = A_PART_W + B_PART_W;

  // Partial products of one B byte and every third A nibble do not overlap, so
  // each such set is one addend
  localparam int SPREAD = (PARTIAL_W + A_PART_W - 1) / A_PART_W;
  localparam int ADDENDS = SPREAD * B_PARTS;

  // The final add is split into segments, whose carries are resolved a cycle later
  localparam int SEGMENTS = 5;
  localparam int SEGMENT = (PRODUCT_W + SEGMENTS - 1) / SEGMENTS;
  localparam int FULL_W = SEGMENTS * SEGMENT;

  typedef logic [PARTIAL_W-1:0] partial_t;
  typedef logic [PRODUCT_W-1:0] addend_t;

  logic     [A_FULL_W-1:0] a_full;
  logic     [B_FULL_W-1:0] b_full;
  logic     [A_FULL_W-1:0] a_r;
  logic     [B_FULL_W-1:0] b_r;
  partial_t                partial_r      [B_PARTS] [A_PARTS];
  addend_t                 addend         [ADDENDS];
  addend_t                 level          [ADDENDS];
  addend_t                 save_sum;
  addend_t                 save_carry;
  logic     [  FULL_W-1:0] sum_word;
  logic     [  FULL_W-1:0] carry_word;
  logic     [SEGMENTS-1:0][SEGMENT-1:0] part_r;
  logic     [SEGMENTS-1:0] part_carry_r;
  logic     [SEGMENTS-1:0] part_full_r;
  logic     [SEGMENTS-1:0] carry_in;
  // The top segment is padded to the width of the others
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [  FULL_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_full = A_FULL_W'(i_a);
  assign b_full = B_FULL_W'(i_b);

  // Register the operands
  always_ff @(posedge i_clk) begin
    a_r <= a_full;
    b_r <= b_full;
  end

  // Form every partial product
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < B_PARTS; j++) begin
      for (int i = 0; i < A_PARTS; i++) begin
        partial_r[j][i] <= PARTIAL_W'(a_r[i*A_PART_W+:A_PART_W]) *
            PARTIAL_W'(b_r[j*B_PART_W+:B_PART_W]);
      end
    end
  end

  // Place the partial products side by side in their addends
  always_comb begin
    for (int n = 0; n < ADDENDS; n++) addend[n] = '0;
    for (int j = 0; j < B_PARTS; j++) begin
      for (int i = 0; i < A_PARTS; i++) begin
        addend[SPREAD*j+i%SPREAD] = addend[SPREAD*j+i%SPREAD] |
            (addend_t'(partial_r[j][i]) << (i * A_PART_W + j * B_PART_W));
      end
    end
  end

  // Reduce the addends to a sum and a carry word, three words into two at
  // each level of full adders
  always_comb begin
    int count;
    int next_count;
    level = addend;
    count = ADDENDS;
    while (count > 2) begin
      next_count = 0;
      for (int n = 0; n + 2 < count; n = n + 3) begin
        addend_t x;
        addend_t y;
        addend_t z;
        x = level[n];
        y = level[n+1];
        z = level[n+2];
        level[next_count] = x ^ y ^ z;
        level[next_count+1] = ((x & y) | (x & z) | (y & z)) << 1;
        next_count = next_count + 2;
      end
      for (int n = count - count % 3; n < count; n++) begin
        level[next_count] = level[n];
        next_count = next_count + 1;
      end
      count = next_count;
    end
    save_sum   = level[0];
    save_carry = level[1];
  end

  // Add each segment on its own
  assign sum_word   = FULL_W'(save_sum);
  assign carry_word = FULL_W'(save_carry);

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SEGMENTS; k++) begin
      {part_carry_r[k], part_r[k]} <= (SEGMENT + 1)'(sum_word[k*SEGMENT+:SEGMENT]) +
          (SEGMENT + 1)'(carry_word[k*SEGMENT+:SEGMENT]);
      part_full_r[k] <= &(sum_word[k*SEGMENT+:SEGMENT] ^ carry_word[k*SEGMENT+:SEGMENT]);
    end
  end

  // Carry into each segment, from the one below or through it. A segment's sum is all ones
  // exactly when its two words differ in every bit, which needs no carry chain.
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int k = 0; k < SEGMENTS; k++) begin
      carry_in[k] = carry;
      carry = part_carry_r[k] || (carry && part_full_r[k]);
    end
    for (int k = 0; k < SEGMENTS; k++) begin
      product[k*SEGMENT+:SEGMENT] = part_r[k] + SEGMENT'(carry_in[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    o_product <= product[PRODUCT_W-1:0];
  end

endmodule
