// Cache maintenance tests, included in the harness

  localparam int unsigned MaintTimeout = 400_000;

  import "DPI-C" function int au_host_device_holds(input longint unsigned line_addr);
  import "DPI-C" function int au_host_device_lines();
  import "DPI-C" function int au_ref_check_settled(
    input longint line_addr,
    input longint since,
    input bit [511:0] data
  );

  // Clean and invalidate the whole cache, then wait for MAINT_DONE as a driver would
  task automatic drain_maint();
    bit [31:0] irq;
    bit [31:0] status;
    longint unsigned start = cycle_count;
    int held = au_host_device_lines();
    note($sformatf("the host counts %0d lines as held by the device", held));
    apb_write(reg_const("IRQ_STATUS"), reg_const("IRQ_MAINT_DONE"));
    walk_start(0, 64'hffff_ffff_ffff_ffff);
    apb_write(reg_const("MAINT_CMD"), reg_const("MAINT_OP_CLEAN_INVALIDATE") |
              reg_const("MAINT_CMD_WHOLE") | reg_const("MAINT_CMD_START"));
    note("draining the cache with a clean and invalidate of the whole cache");
    do begin
      apb_read(reg_const("IRQ_STATUS"), irq);
    end while ((irq & reg_const("IRQ_MAINT_DONE")) == 0 && cycle_count - start < MaintTimeout);
    check((irq & reg_const("IRQ_MAINT_DONE")) != 0, $sformatf(
          "drain: clean and invalidate did not end within %0d cycles", MaintTimeout));
    apb_read(reg_const("MAINT_STATUS"), status);
    check((status & reg_const("MAINT_STATUS_BUSY")) == 0,
          "drain: MAINT_STATUS busy after MAINT_DONE");
    apb_write(reg_const("IRQ_STATUS"), reg_const("IRQ_MAINT_DONE"));
    walk_active = 1'b0;
    note($sformatf("clean and invalidate ended after %0d cycles", cycle_count - start));
    wait_quiet("drain");

    // Check that the host no longer counts any line as held by the device
    held = au_host_device_lines();
    check(held == 0, $sformatf("drain: the host still counts %0d lines as held by the device",
                               held));
  endtask

  longint unsigned maint_issued;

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
    maint_issued = cycle_count;
    walk_start(whole ? 0 : base, whole ? 64'hffff_ffff_ffff_ffff : lines);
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
    walk_active = 1'b0;
    note($sformatf("maintenance %s ended after %0d cycles", op, cycle_count - start));
  endtask

  // Compare the host memory image of a run of lines with the model while the second agent runs
  task automatic host_image_errors(longint unsigned base, int lines, output int errors);
    bit [511:0] value;
    errors = 0;
    for (int k = 0; k < lines; k++) begin
      settled_image(base + k, value);
      errors += au_ref_check_image(longint'(base + k), value);
    end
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
    longint unsigned range[$];
    longint lost;
    longint shared;
    int errors;
    for (int k = 0; k < lines; k++) range.push_back(base + longint'(k));

    note("dirty lines inside and outside the range");
    lost = lost_evictions(range, "dirty_evict");
    for (int k = 0; k < lines + outside; k++) write_line(k % Ports, k % 16, base + longint'(k));
    wait_quiet("writes");
    dirty = count_of("dirty_evict");
    maint_command("CLEAN", 1'b0, base, longint'(lines));
    wait_quiet("write-backs");
    expect_evictions("dirty_evict", dirty, lost, range, lines);
    host_image_errors(base, lines, errors);
    check(errors == 0, "cleaned lines reached host memory");

    note("lines outside the range still hit");
    prior = own_count("d2h_req");
    for (int k = 0; k < outside; k++) read_line(0, k, base + longint'(lines + k));
    wait_quiet("reads outside the range");
    expect_own_delta("d2h_req", prior, 0);

    // A line that a random SnpData left clean in S is not touched by the clean, so it still hits
    note("cleaned host-memory lines were given up");
    shared = lines_count(range, "peer_shared_held");
    prior = count_of("rd_shared");
    for (int k = 0; k < lines; k++) read_line(k % Ports, k % 16, base + longint'(k));
    wait_quiet("reads of the range");
    expect_delta("rd_shared", prior, lines - shared);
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
    longint unsigned dirty_lines[$];
    longint unsigned all_lines[$];
    longint dirty_lost;
    longint clean_lost;
    for (int k = 0; k < written; k++) dirty_lines.push_back(base + longint'(k) * 37);
    all_lines = dirty_lines;
    for (int k = 0; k < read; k++) all_lines.push_back(base + 'h1000 + longint'(k) * 41);

    note("dirty and clean lines across many sets");
    dirty_lost = lost_evictions(dirty_lines, "dirty_evict");
    clean_lost = lost_evictions(all_lines, "clean_evict");
    for (int k = 0; k < written; k++) write_line(k % Ports, k % 16, base + longint'(k) * 37);
    for (int k = 0; k < read; k++) read_line(k % Ports, k % 16, base + 'h1000 + longint'(k) * 41);
    wait_quiet("fills");
    dirty = count_of("dirty_evict");
    clean = count_of("clean_evict_no_data") + count_of("clean_evict");
    maint_command("INVALIDATE", 1'b1, 0, 0);
    wait_quiet("evictions");
    expect_evictions("dirty_evict", dirty, dirty_lost, dirty_lines, written);
    // A random snoop that took a clean line counts as its eviction, and a dirty line that a
    // random SnpData left in S leaves as a clean line
    clean_lost = lost_evictions(all_lines, "clean_evict") - clean_lost;
    check(longint'(count_of("clean_evict_no_data") + count_of("clean_evict") - clean) + clean_lost
          == longint'(read), $sformatf("every clean line given up once (%0d taken by the second agent)",
                                     clean_lost));
    for (int k = 0; k < written; k++) begin
      bit [511:0] value;
      settled_image(base + longint'(k) * 37, value);
      check(au_ref_check_image(longint'(base + longint'(k) * 37), value) == 0,
            "invalidated dirty line reached host memory");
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

  // Check the lines of a finished command that no burst touched since it was issued. Their
  // host image must hold every write, and after an invalidate the host must not count them as
  // held. Two more clocks let the model take the second agent's last writes first.
  task automatic check_settled(string op, bit whole, longint unsigned base, longint unsigned lines,
                               inout int checked, inout int written);
    int count = 0;
    int dirty = 0;
    clocks(2);
    @(negedge clk);
    for (int i = 0; i < au_ref_line_count(); i++) begin
      longint unsigned line_addr = longint'(au_ref_line_addr(i));
      int result;
      if (!whole && (line_addr < base || line_addr >= base + lines)) continue;
      result = au_ref_check_settled(longint'(line_addr), longint'(maint_issued),
                                    image_line(line_addr));
      if (result < 0) continue;
      count++;
      if (au_ref_line_written(i) != 0) dirty++;
      if (op != "CLEAN" && au_host_device_holds(line_addr) != 0) begin
        au_ref_fail($sformatf("%s: line %h still held by the device after %s", test_name,
                              line_addr, op));
      end
    end
    note($sformatf("%0d lines of the range untouched while %s ran, %0d of them written before",
                   count, op, dirty));
    checked += count;
    written += dirty;
  endtask

  // Commands of every kind while the ports and the second agent run random traffic. A range
  // lies in the first half of the pool and the ports keep to the second half while it runs,
  // so the first half is checked when the command ends. The pool holds at most two lines
  // per set, so no line leaves the cache as a victim.
  task automatic test_maint_random_peer();
    longint unsigned base = 'h62_0000;
    int half = NumSets < 64 ? int'(NumSets) : 64;
    int rounds = 12 * int'(soak_scale);
    int checked = 0;
    int written = 0;
    string ops[3] = '{"CLEAN", "INVALIDATE", "CLEAN_INVALIDATE"};
    peer_on();
    gen.id_count = 16;
    gen.max_len = 4;
    set_backpressure(80, 80);
    for (int round = 0; round < rounds; round++) begin
      string op = ops[test_rng.below(3)];
      bit whole = test_rng.percent(30);
      longint unsigned first = base + test_rng.below(half);
      longint unsigned lines = 1 + test_rng.below(half);

      // Traffic over the whole pool, then over the second half only
      gen.base_line = base;
      gen.lines = 2 * half;
      random_traffic((1 << Ports) - 1, 24, 60);
      clocks(100 + int'(test_rng.below(400)));
      gen.base_line = base + longint'(half);
      gen.lines = half;
      random_traffic((1 << Ports) - 1, 24, 60);

      maint_command(op, whole, first, lines);
      check_settled(op, whole, first, lines, checked, written);
    end
    note($sformatf("%0d lines checked at the end of a command, %0d of them written before",
                   checked, written));
    check(checked > 0 && written > 0, "no written line was left untouched by a command");
  endtask

  // Dispatch
  task automatic run_maint_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "maint_clean_range": test_maint_clean_range();
      "maint_invalidate_whole": test_maint_invalidate_whole();
      "maint_traffic": test_maint_traffic();
      "maint_random_peer": test_maint_random_peer();
      default: found = 1'b0;
    endcase
  endtask
