// SECDED encoder and decoder unit test

module tb_au_secded;

  import au_tb_pkg::*;

  logic [6:0] done;

  // Run several data widths in parallel, with the expected check widths
  secded_bench #(
      .DataWidth(64),
      .ExpectedCheckWidth(8)
  ) u_width64 (
      .done_o(done[0])
  );
  secded_bench #(
      .DataWidth(32),
      .ExpectedCheckWidth(7)
  ) u_width32 (
      .done_o(done[1])
  );
  secded_bench #(
      .DataWidth(57),
      .ExpectedCheckWidth(7)
  ) u_width57 (
      .done_o(done[2])
  );
  secded_bench #(
      .DataWidth(27),
      .ExpectedCheckWidth(7)
  ) u_width27 (
      .done_o(done[3])
  );
  secded_bench #(
      .DataWidth(26),
      .ExpectedCheckWidth(6)
  ) u_width26 (
      .done_o(done[4])
  );
  secded_bench #(
      .DataWidth(8),
      .ExpectedCheckWidth(5)
  ) u_width8 (
      .done_o(done[5])
  );
  secded_bench #(
      .DataWidth(128),
      .ExpectedCheckWidth(9)
  ) u_width128 (
      .done_o(done[6])
  );

  initial begin
    progress("secded: start");
    wait (&done);
    finish();
  end

  // Stop the run at about ten times its length
  initial watchdog(500_000);

endmodule

module secded_bench #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned ExpectedCheckWidth = 8
) (
    output logic done_o
);

  import au_tb_pkg::*;

  localparam int unsigned CheckWidth = au_secded_pkg::au_secded_check_width(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam logic [CheckWidth-1:0] Poison = au_secded_pkg::AU_SECDED_POISON[CheckWidth-1:0];

  logic [DataWidth-1:0] data;
  logic [CheckWidth-1:0] check_bits;
  logic [DataWidth-1:0] stored_data;
  logic [CheckWidth-1:0] stored_check;
  logic [DataWidth-1:0] corrected;
  logic [CheckWidth-1:0] syndrome;
  logic single_error;
  logic double_error;

  au_secded_enc #(
      .DataWidth(DataWidth)
  ) u_encoder (
      .data_i (data),
      .check_o(check_bits)
  );

  au_secded_dec #(
      .DataWidth(DataWidth)
  ) u_decoder (
      .data_i        (stored_data),
      .check_i       (stored_check),
      .data_o        (corrected),
      .syndrome_o    (syndrome),
      .single_error_o(single_error),
      .double_error_o(double_error)
  );

  // Encode, flip the given code bits, and decode
  task automatic store(logic [DataWidth-1:0] value, logic [CodeWidth-1:0] flips);
    data = value;
    #1;
    {stored_check, stored_data} = {check_bits, value} ^ flips;
    #1;
  endtask

  task automatic expect_clean(logic [DataWidth-1:0] value);
    store(value, '0);
    check(!single_error && !double_error && syndrome == '0 && corrected == value, $sformatf(
          "width %0d clean word %h flagged", DataWidth, value));
  endtask

  task automatic expect_single(logic [DataWidth-1:0] value, int position);
    store(value, CodeWidth'(1) << position);
    check(single_error && !double_error && syndrome != '0, $sformatf(
          "width %0d single flip at %0d not flagged", DataWidth, position));
    check(corrected == value, $sformatf(
          "width %0d single flip at %0d not corrected", DataWidth, position));
  endtask

  task automatic expect_double(logic [DataWidth-1:0] value, int first, int second);
    store(value, (CodeWidth'(1) << first) | (CodeWidth'(1) << second));
    check(double_error && !single_error, $sformatf(
          "width %0d flips at %0d and %0d not detected", DataWidth, first, second));
  endtask

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] value;
    for (int word = 0; word < DataWidth; word += 32) begin
      value = (value << 32) | DataWidth'($urandom);
    end
    return value;
  endfunction

  initial begin
    logic [DataWidth-1:0] value;
    int first;
    int second;
    done_o = 1'b0;

    progress($sformatf("secded %0d: check width", DataWidth));
    check(CheckWidth == ExpectedCheckWidth, $sformatf(
          "width %0d has %0d check bits, expected %0d", DataWidth, CheckWidth, ExpectedCheckWidth));

    // Every single flip of a few words, and every pair of one word
    progress($sformatf("secded %0d: exhaustive single and double flips", DataWidth));
    expect_clean('0);
    expect_clean('1);
    for (int round = 0; round < 4; round++) begin
      value = random_data();
      expect_clean(value);
      for (int position = 0; position < CodeWidth; position++) begin
        expect_single(value, position);
      end
    end
    value = random_data();
    for (first = 0; first < CodeWidth; first++) begin
      for (second = first + 1; second < CodeWidth; second++) begin
        expect_double(value, first, second);
      end
    end

    // Random words and flips
    progress($sformatf("secded %0d: random flips", DataWidth));
    for (int round = 0; round < 3000; round++) begin
      value = random_data();
      expect_clean(value);
      expect_single(value, $urandom_range(CodeWidth - 1));
      first  = $urandom_range(CodeWidth - 1);
      second = (first + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
      expect_double(value, first, second);
    end

    // The poison pattern must decode as a double error and nothing else
    progress($sformatf("secded %0d: poison pattern", DataWidth));
    for (int round = 0; round < 1000; round++) begin
      value = (round == 0) ? '0 : random_data();
      data  = value;
      #1;
      stored_data  = value;
      stored_check = check_bits ^ Poison;
      #1;
      check(double_error && !single_error && syndrome != '0, $sformatf(
            "width %0d poisoned word %h not a double error", DataWidth, value));
    end
    done_o = 1'b1;
  end

endmodule
