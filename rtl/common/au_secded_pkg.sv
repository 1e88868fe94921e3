// SECDED code tables

package au_secded_pkg;

  // Largest check width the tables cover
  localparam int unsigned AU_SECDED_MAX_CHECK_WIDTH = 10;
  localparam int unsigned AU_SECDED_MAX_DATA_WIDTH =
      2 ** (AU_SECDED_MAX_CHECK_WIDTH - 1) - AU_SECDED_MAX_CHECK_WIDTH;

  typedef logic [AU_SECDED_MAX_CHECK_WIDTH-1:0] au_secded_column_t;
  typedef au_secded_column_t [AU_SECDED_MAX_DATA_WIDTH-1:0] au_secded_matrix_t;

  // Check bits to flip in a freshly encoded word to mark it uncorrectable.
  // Two check bits give an even, nonzero syndrome at every data width, which
  // decodes as a double error. Use the low CheckWidth bits.
  localparam au_secded_column_t AU_SECDED_POISON = au_secded_column_t'(2'b11);

  // Check width of a Hamming code plus the overall parity bit
  function automatic int unsigned au_secded_check_width(int unsigned data_width);
    int unsigned width;
    width = AU_SECDED_MAX_CHECK_WIDTH;
    for (int candidate = AU_SECDED_MAX_CHECK_WIDTH; candidate >= 2; candidate--) begin
      if ((2 ** (candidate - 1)) >= (data_width + candidate)) begin
        width = candidate;
      end
    end
    return width;
  endfunction

  // Hsiao columns of the data bits, odd weights from three upwards in order
  function automatic au_secded_matrix_t au_secded_matrix(int unsigned data_width);
    au_secded_matrix_t matrix;
    int unsigned check_width;
    int unsigned filled;
    int unsigned weight;
    matrix = '0;
    filled = 0;
    check_width = au_secded_check_width(data_width);
    for (int target = 3; target <= int'(check_width); target += 2) begin
      for (int value = 0; value < (2 ** check_width); value++) begin
        weight = $countones(value);
        if ((weight == target) && (filled < data_width)) begin
          matrix[filled] = au_secded_column_t'(value);
          filled++;
        end
      end
    end
    return matrix;
  endfunction

endpackage
