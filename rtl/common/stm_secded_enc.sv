// SECDED encoder

module stm_secded_enc #(
    parameter int DATA_W = 64,
    parameter int CHECK_W = stm_secded_pkg::check_bits(DATA_W),
    parameter int CODE_W = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int HAMMING_W = CODE_W - 1;

  logic [HAMMING_W:1] hamming;
  logic               overall;

  always_comb begin
    hamming = '0;

    // Place data bits on positions that are not powers of two
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      hamming[stm_secded_pkg::data_position(bit_index)] = i_data[bit_index];
    end

    // Compute each check bit over its covered positions
    for (int check = 0; check < CHECK_W - 1; check++) begin
      logic parity;
      parity = 1'b0;
      for (int position = 1; position <= HAMMING_W; position++) begin
        if ((position & (1 << check)) != 0) begin
          parity ^= hamming[position];
        end
      end
      hamming[1<<check] = parity;
    end

    overall = ^hamming;
  end

  assign o_code = {hamming, overall};

endmodule
