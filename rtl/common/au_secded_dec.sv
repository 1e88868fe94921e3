// SECDED decoder

`include "au_assert.svh"

module au_secded_dec #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = au_secded_pkg::au_secded_check_width(DataWidth)
) (
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] syndrome_o,
    output logic                  single_error_o,
    output logic                  double_error_o
);

  localparam au_secded_pkg::au_secded_matrix_t Matrix = au_secded_pkg::au_secded_matrix(DataWidth);

  logic [CheckWidth-1:0] expected_check;
  logic [DataWidth-1:0] data_flip;
  logic check_bit_error;
  logic syndrome_odd;

  // Recompute the check bits
  au_secded_enc #(
      .DataWidth(DataWidth)
  ) u_encoder (
      .data_i (data_i),
      .check_o(expected_check)
  );

  assign syndrome_o   = expected_check ^ check_i;
  assign syndrome_odd = ^syndrome_o;

  // Locate a single flipped bit
  always_comb begin
    for (int unsigned index = 0; index < DataWidth; index++) begin
      data_flip[index] = (syndrome_o == Matrix[index][CheckWidth-1:0]);
    end
  end

  always_comb begin
    check_bit_error = 1'b0;
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      check_bit_error = check_bit_error || (syndrome_o == (CheckWidth'(1) << row));
    end
  end

  // Correct and classify
  assign data_o = data_i ^ data_flip;
  assign single_error_o = syndrome_odd && ((|data_flip) || check_bit_error);
  assign double_error_o = (syndrome_o != '0) && !single_error_o;

  // Assertions
  `AU_ASSERT_COMB(flip_onehot0, $isunknown(syndrome_o) || $onehot0(data_flip))
  `AU_ASSERT_COMB(error_exclusive, $isunknown(syndrome_o) || !(single_error_o && double_error_o))

endmodule
