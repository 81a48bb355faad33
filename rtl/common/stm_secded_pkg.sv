// SECDED code layout

package stm_secded_pkg;

  // Hamming check bits plus the overall parity bit
  function automatic int check_bits(input int data_w);
    int hamming;
    hamming = 0;
    while ((1 << hamming) < data_w + hamming + 1) begin
      hamming++;
    end
    return hamming + 1;
  endfunction

  // Hamming position of a data bit, skipping powers of two
  function automatic int data_position(input int bit_index);
    int position;
    int seen;
    position = 0;
    seen = -1;
    while (seen < bit_index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        seen++;
      end
    end
    return position;
  endfunction

endpackage
