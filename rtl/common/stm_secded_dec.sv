// SECDED decoder

module stm_secded_dec #(
    parameter int DATA_W = 64,
    parameter int CHECK_W = stm_secded_pkg::check_bits(DATA_W),
    parameter int CODE_W = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_single,
    output logic              o_double
);

  localparam int HAMMING_W = CODE_W - 1;
  localparam int SYNDROME_W = CHECK_W - 1;

  logic [HAMMING_W:1]  hamming;
  logic [HAMMING_W:1]  corrected;
  logic [SYNDROME_W-1:0] syndrome;
  logic                parity_error;

  assign hamming = i_code[CODE_W-1:1];
  assign parity_error = ^i_code;

  always_comb begin
    // Recompute each check over its covered positions
    for (int check = 0; check < SYNDROME_W; check++) begin
      logic parity;
      parity = 1'b0;
      for (int position = 1; position <= HAMMING_W; position++) begin
        if ((position & (1 << check)) != 0) begin
          parity ^= hamming[position];
        end
      end
      syndrome[check] = parity;
    end

    // Flip the single bit that the syndrome names
    corrected = hamming;
    if (parity_error) begin
      for (int position = 1; position <= HAMMING_W; position++) begin
        if (SYNDROME_W'(position) == syndrome) begin
          corrected[position] = ~hamming[position];
        end
      end
    end

    // Pick the data bits back out
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      o_data[bit_index] = corrected[stm_secded_pkg::data_position(bit_index)];
    end
  end

  // A syndrome beyond the code, or a clean parity with a syndrome, is uncorrectable
  assign o_single = parity_error && (syndrome <= SYNDROME_W'(HAMMING_W));
  assign o_double = (!parity_error && (syndrome != '0))
                  || (parity_error && (syndrome > SYNDROME_W'(HAMMING_W)));

endmodule
