// Tag pipeline tests, included in the harness after the main tests

`ifndef AU_TB_SELFTEST
  // Keep every port and the second agent on the lines of one set, so that
  // operations of the set wait at the arbiter whenever a fill tag write of
  // the set becomes pending, and one of them is picked as soon as it may go
  task automatic test_pipe_fill_first_cycle();
    longint unsigned base = 'he8_0000;
    int lines = int'(NumWays) + 6;
    int bursts = 400;
    int issued = 0;
    int requests = 0;
    bit touched[longint unsigned];
    longint unsigned fills = allocations();
    host_knob("rtt", 24);
    host_knob("jitter", 16);
    host_knob("snoop_delay", 0);
    set_backpressure(100, 100);
    au_host_peer_range(base, longint'(lines) * longint'(NumSets));
    host_knob("peer_rate", 80);
    host_knob("peer_write_pct", 30);
    host_knob("snoop_any_pct", 100);
    host_knob("peer", 1);
    note($sformatf("%0d lines of one set, %0d bursts per port", lines, bursts));

    // Feed short bursts on every port, about half of them partial writes
    while (issued < bursts) begin
      for (int p = 0; p < Ports; p++) begin
        longint unsigned line_addr = base + longint'(test_rng.below(lines)) * longint'(NumSets);
        if (masters[p].ar_queue.size() < 4) begin
          read_line(p, int'(test_rng.below(16)), line_addr);
          touched[line_addr] = 1'b1;
          requests++;
        end
        if (masters[p].aw_queue.size() < 4) begin
          write_line(p, int'(test_rng.below(16)), line_addr, CacheWriteBack, test_rng.percent(50));
          touched[line_addr] = 1'b1;
          requests++;
        end
      end
      issued++;
      clocks(4);
    end
    wait_quiet("traffic on one set");
    host_knob("peer", 0);
    note($sformatf("%0d requests to %0d lines, %0d reads for ownership or shared copies",
                   requests, touched.size(), allocations() - fills));

    // Expect at least one allocating read for every line the ports touched
    check(allocations() - fills >= longint'(touched.size()), "too few fills of the set");
  endtask

  // Reads for ownership or a shared copy, one for every write-back allocation
  function automatic longint unsigned allocations();
    return count_of("rd_own") + count_of("rd_own_no_data") + count_of("rd_shared");
  endfunction
`endif

  function automatic bit pipe_test_exists(string name);
    case (name)
`ifndef AU_TB_SELFTEST
      "pipe_fill_first_cycle": return 1'b1;
`endif
      default: return 1'b0;
    endcase
  endfunction

  task automatic pipe_run_test(string name);
    case (name)
`ifndef AU_TB_SELFTEST
      "pipe_fill_first_cycle": test_pipe_fill_first_cycle();
`endif
      default: au_ref_fail({"unknown tag pipeline test ", name});
    endcase
  endtask
