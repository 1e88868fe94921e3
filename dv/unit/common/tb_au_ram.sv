// RAM wrapper unit test

module tb_au_ram;

  import au_tb_pkg::*;

  logic clk = 1'b0;
  logic [5:0] done;

  always #5 clk = !clk;

  // Run both wrappers at the largest supported size and at odd sizes
  ram_bench #(
      .Depth  (4096),
      .Width  (1024),
      .TwoPort(0)
  ) u_1rw_large (
      .clk_i (clk),
      .done_o(done[0])
  );
  ram_bench #(
      .Depth  (4096),
      .Width  (1024),
      .TwoPort(1)
  ) u_1r1w_large (
      .clk_i (clk),
      .done_o(done[1])
  );
  ram_bench #(
      .Depth  (5),
      .Width  (8),
      .TwoPort(0)
  ) u_1rw_small (
      .clk_i (clk),
      .done_o(done[2])
  );
  ram_bench #(
      .Depth  (5),
      .Width  (8),
      .TwoPort(1)
  ) u_1r1w_small (
      .clk_i (clk),
      .done_o(done[3])
  );
  ram_bench #(
      .Depth  (1),
      .Width  (72),
      .TwoPort(0)
  ) u_1rw_single (
      .clk_i (clk),
      .done_o(done[4])
  );
  ram_bench #(
      .Depth  (64),
      .Width  (72),
      .TwoPort(1)
  ) u_1r1w_mid (
      .clk_i (clk),
      .done_o(done[5])
  );

  initial begin
    progress("ram: start");
    wait (&done);
    finish();
  end

  // Stop the run at about ten times its length
  initial watchdog(1_200_000);

endmodule

module ram_bench #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter bit TwoPort = 0
) (
    input  logic clk_i,
    output logic done_o
);

  import au_tb_pkg::*;

  localparam int unsigned AddressWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic write;
  logic read;
  logic [AddressWidth-1:0] write_address;
  logic [AddressWidth-1:0] read_address;
  logic [Width-1:0] wdata;
  logic [Width-1:0] wmask;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  bit expected_valid;

  if (TwoPort) begin : g_1r1w
    au_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk_i),
        .write_i(write),
        .waddr_i(write_address),
        .wdata_i(wdata),
        .wmask_i(wmask),
        .read_i (read),
        .raddr_i(read_address),
        .rdata_o(rdata)
    );
  end else begin : g_1rw
    logic request;
    logic [AddressWidth-1:0] address;

    // One port: a cycle either writes or reads
    assign request = write || read;
    assign address = write ? write_address : read_address;

    // Bit masks are drawn at random, so every bit is its own mask group
    au_ram_1rw #(
        .Depth         (Depth),
        .Width         (Width),
        .MaskGroupWidth(1)
    ) u_dut (
        .clk_i  (clk_i),
        .req_i  (request),
        .write_i(write),
        .addr_i (address),
        .wdata_i(wdata),
        .wmask_i(wmask),
        .rdata_o(rdata)
    );
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value = '0;
    for (int word = 0; word < Width; word += 32) begin
      value = (value << 32) | Width'($urandom);
    end
    return value;
  endfunction

  // Check the held read data, then drive one cycle
  task automatic cycle(bit do_write, bit do_read, int unsigned write_at, int unsigned read_at,
                       logic [Width-1:0] mask);
    @(negedge clk_i);
    if (expected_valid) begin
      check(rdata == expected, $sformatf(
            "%s %0dx%0d read data mismatch", TwoPort ? "1r1w" : "1rw", Depth, Width));
    end
    write = do_write;
    read = do_read && (TwoPort || !do_write);
    write_address = AddressWidth'(write_at);
    read_address = AddressWidth'(read_at);
    wdata = random_word();
    wmask = mask;
    if (read) begin
      expected = model[read_at];
      expected_valid = 1'b1;
    end
    if (write) begin
      model[write_at] = (model[write_at] & ~mask) | (wdata & mask);
    end
  endtask

  initial begin
    done_o = 1'b0;
    write = 1'b0;
    read = 1'b0;
    expected_valid = 1'b0;

    // Fill every address with full-width writes
    progress($sformatf("ram %s %0dx%0d: fill", TwoPort ? "1r1w" : "1rw", Depth, Width));
    for (int address = 0; address < Depth; address++) begin
      cycle(1'b1, 1'b0, address, 0, '1);
    end

    // Random masked writes and reads
    progress($sformatf("ram %s %0dx%0d: random access", TwoPort ? "1r1w" : "1rw", Depth, Width));
    for (int round = 0; round < 6000; round++) begin
      cycle($urandom_range(1), $urandom_range(2) != 0, $urandom_range(Depth - 1), $urandom_range(
            Depth - 1), ($urandom_range(3) == 0) ? '1 : random_word());
    end

    // Read and write one address in the same cycle
    if (TwoPort) begin
      progress($sformatf("ram 1r1w %0dx%0d: read during write", Depth, Width));
      for (int round = 0; round < 500; round++) begin
        int unsigned address = $urandom_range(Depth - 1);
        cycle(1'b1, 1'b1, address, address, random_word());
      end
    end

    // Idle cycles must hold the last read
    repeat (5) cycle(1'b0, 1'b0, 0, 0, '0);
    repeat (5) cycle(1'b1, 1'b0, 0, 0, '1);
    repeat (2) cycle(1'b0, 1'b0, 0, 0, '0);
    done_o = 1'b1;
  end

endmodule
