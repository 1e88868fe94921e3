// Cache maintenance tests, included in the harness

  localparam int unsigned MaintTimeout = 400_000;

  // Issue one command through the registers and wait for its end
  task automatic maint_command(string op, bit whole, longint unsigned base, longint unsigned lines);
    bit [31:0] status;
    bit [31:0] irq;
    longint unsigned start = cycle_count;
    apb_write(reg_const("IRQ_STATUS"), reg_const("IRQ_MAINT_DONE"));
    apb_write(reg_const("MAINT_BASE_LO"), 32'(base << 6));
    apb_write(reg_const("MAINT_BASE_HI"), 32'(base >> 26));
    apb_write(reg_const("MAINT_LINES_LO"), lines[31:0]);
    apb_write(reg_const("MAINT_LINES_HI"), 32'(lines >> 32));
    apb_write(reg_const("MAINT_CMD"), reg_const({"MAINT_OP_", op}) | reg_const("MAINT_CMD_START") |
              (whole ? reg_const("MAINT_CMD_WHOLE") : 32'h0));
    note($sformatf("maintenance %s %s issued", op, whole ? "of the whole cache" : $sformatf(
         "of %0d lines from %0h", lines, base)));
    do begin
      apb_read(reg_const("MAINT_STATUS"), status);
    end while ((status & (reg_const("MAINT_STATUS_PENDING") | reg_const("MAINT_STATUS_BUSY"))) != 0
               && cycle_count - start < MaintTimeout);
    check((status & (reg_const("MAINT_STATUS_PENDING") | reg_const("MAINT_STATUS_BUSY"))) == 0,
          $sformatf("maintenance %s did not end within %0d cycles", op, MaintTimeout));
    apb_read(reg_const("IRQ_STATUS"), irq);
    check((irq & reg_const("IRQ_MAINT_DONE")) != 0, "MAINT_DONE set at the end of the command");
    note($sformatf("maintenance %s ended after %0d cycles", op, cycle_count - start));
  endtask

  // Compare the memory image of a run of lines with the model
  function automatic int image_errors(longint unsigned base, int lines);
    int errors = 0;
    for (int k = 0; k < lines; k++) begin
      errors += au_ref_check_image(longint'(base + k), image_line(base + k));
    end
    return errors;
  endfunction

  // Clean by range: dirty lines of the range are written back once and given
  // up, lines outside it stay in the cache
  task automatic test_maint_clean_range();
    longint unsigned base = 'h60_0000;
    int lines = 24;
    int outside = 4;
    longint unsigned dirty;
    longint unsigned prior;

    note("dirty lines inside and outside the range");
    for (int k = 0; k < lines + outside; k++) write_line(k % Ports, k % 16, base + longint'(k));
    wait_quiet("writes");
    dirty = count_of("dirty_evict");
    maint_command("CLEAN", 1'b0, base, longint'(lines));
    wait_quiet("write-backs");
    expect_delta("dirty_evict", dirty, lines);
    check(image_errors(base, lines) == 0, "cleaned lines reached host memory");

    note("lines outside the range still hit");
    prior = count_of("d2h_req");
    for (int k = 0; k < outside; k++) read_line(0, k, base + longint'(lines + k));
    wait_quiet("reads outside the range");
    expect_delta("d2h_req", prior, 0);

    note("cleaned host-memory lines were given up");
    prior = count_of("rd_shared");
    for (int k = 0; k < lines; k++) read_line(k % Ports, k % 16, base + longint'(k));
    wait_quiet("reads of the range");
    expect_delta("rd_shared", prior, lines);
  endtask

  // Invalidate of the whole cache: dirty lines are written back, clean ones
  // given up, and every line misses afterwards
  task automatic test_maint_invalidate_whole();
    longint unsigned base = 'h61_0000;
    int written = 16;
    int read = 16;
    longint unsigned dirty;
    longint unsigned clean;
    longint unsigned prior;

    note("dirty and clean lines across many sets");
    for (int k = 0; k < written; k++) write_line(k % Ports, k % 16, base + longint'(k) * 37);
    for (int k = 0; k < read; k++) read_line(k % Ports, k % 16, base + 'h1000 + longint'(k) * 41);
    wait_quiet("fills");
    dirty = count_of("dirty_evict");
    clean = count_of("clean_evict_no_data") + count_of("clean_evict");
    maint_command("INVALIDATE", 1'b1, 0, 0);
    wait_quiet("evictions");
    expect_delta("dirty_evict", dirty, written);
    check(count_of("clean_evict_no_data") + count_of("clean_evict") - clean == longint'(read),
          "every clean line given up once");
    for (int k = 0; k < written; k++) begin
      check(au_ref_check_image(longint'(base + longint'(k) * 37), image_line(base + longint'(k) * 37))
            == 0, "invalidated dirty line reached host memory");
    end

    note("every line misses after the invalidate");
    prior = count_of("rd_shared");
    for (int k = 0; k < written; k++) read_line(k % Ports, k % 16, base + longint'(k) * 37);
    for (int k = 0; k < read; k++) read_line(k % Ports, k % 16, base + 'h1000 + longint'(k) * 41);
    wait_quiet("reads after the invalidate");
    expect_delta("rd_shared", prior, written + read);
  endtask

  // Commands of every kind while the ports run random traffic; the end of the
  // test checks that no write is lost
  task automatic test_maint_traffic();
    random_traffic((1 << Ports) - 1, 300, 60);
    clocks(200);
    maint_command("CLEAN", 1'b1, 0, 0);
    maint_command("CLEAN_INVALIDATE", 1'b0, 'h40_0000, 4096);
    maint_command("INVALIDATE", 1'b1, 0, 0);
  endtask

  // Dispatch
  task automatic run_maint_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "maint_clean_range": test_maint_clean_range();
      "maint_invalidate_whole": test_maint_invalidate_whole();
      "maint_traffic": test_maint_traffic();
      default: found = 1'b0;
    endcase
  endtask
