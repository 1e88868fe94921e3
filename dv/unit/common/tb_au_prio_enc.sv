// Priority encoder unit test

module tb_au_prio_enc;

  import au_tb_pkg::*;

  logic [5:0] done;

  // Run several widths in parallel
  prio_enc_bench #(.Width(1)) u_width1 (.done_o(done[0]));
  prio_enc_bench #(.Width(2)) u_width2 (.done_o(done[1]));
  prio_enc_bench #(.Width(3)) u_width3 (.done_o(done[2]));
  prio_enc_bench #(.Width(8)) u_width8 (.done_o(done[3]));
  prio_enc_bench #(.Width(33)) u_width33 (.done_o(done[4]));
  prio_enc_bench #(.Width(256)) u_width256 (.done_o(done[5]));

  initial begin
    progress("priority encoder: start");
    wait (&done);
    finish();
  end

  // Stop the run at about ten times its length
  initial watchdog(100_000);

endmodule

module prio_enc_bench #(
    parameter int unsigned Width = 8
) (
    output logic done_o
);

  import au_tb_pkg::*;

  localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1;

  logic [Width-1:0] request;
  logic valid;
  logic [IndexWidth-1:0] index;

  au_prio_enc #(
      .Width(Width)
  ) u_dut (
      .request_i(request),
      .valid_o  (valid),
      .index_o  (index)
  );

  task automatic apply(logic [Width-1:0] value);
    int lowest;
    request = value;
    #1;
    lowest = -1;
    for (int bit_index = Width - 1; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) begin
        lowest = bit_index;
      end
    end
    check(valid == (lowest >= 0), $sformatf("width %0d valid for %h", Width, value));
    if (lowest >= 0) begin
      check(int'(index) == lowest, $sformatf(
            "width %0d index %0d expected %0d for %h", Width, index, lowest, value));
    end
  endtask

  initial begin
    logic [Width-1:0] value;
    done_o = 1'b0;
    progress($sformatf("priority encoder %0d: single bits and zero", Width));
    apply('0);
    for (int bit_index = 0; bit_index < Width; bit_index++) begin
      apply(Width'(1) << bit_index);
      apply(~((Width'(1) << bit_index) - Width'(1)));
    end

    // Sparse random requests, so high indices win often enough
    progress($sformatf("priority encoder %0d: random requests", Width));
    for (int round = 0; round < 5000; round++) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        value[bit_index] = ($urandom_range(Width * 2) == 0);
      end
      apply(value);
    end
    done_o = 1'b1;
  end

endmodule
