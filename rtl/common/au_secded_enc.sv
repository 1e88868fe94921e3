// SECDED encoder

`include "au_assert.svh"

// Hsiao code: odd-weight columns, so an even nonzero syndrome is a double error
module au_secded_enc #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = au_secded_pkg::au_secded_check_width(DataWidth)
) (
    input  logic [ DataWidth-1:0] data_i,
    output logic [CheckWidth-1:0] check_o
);

  localparam au_secded_pkg::au_secded_matrix_t Matrix = au_secded_pkg::au_secded_matrix(DataWidth);

  // Sum the columns of the set data bits
  always_comb begin
    check_o = '0;
    for (int unsigned index = 0; index < DataWidth; index++) begin
      if (data_i[index]) begin
        check_o = check_o ^ Matrix[index][CheckWidth-1:0];
      end
    end
  end

  // Assertions
  `AU_ASSERT_INIT(width_supported,
                  (DataWidth >= 1) && (DataWidth <= au_secded_pkg::AU_SECDED_MAX_DATA_WIDTH))
  `AU_ASSERT_COMB(check_known, $isunknown(data_i) || !$isunknown(check_o))

endmodule
