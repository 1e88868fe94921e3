// Data array unit test

module tb_au_data_array;

  import au_pkg::*;

  localparam au_cfg_t Cfg = AuCfgDefault;
  localparam int unsigned Banks = Cfg.NumBanks;
  localparam int unsigned Sets = Cfg.NumSets;
  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Rows = Sets / Banks * Ways;
  localparam int unsigned CheckBits = 8;
  localparam int unsigned CodeWordBits = WordBits + CheckBits;
  localparam int unsigned RowBits = WordsPerLine * CodeWordBits;
  localparam int unsigned Tags = 1 << ($bits(port_id_t) + $bits(slot_t));
  localparam int unsigned VictimIds = 1 << $bits(evict_id_t);
  localparam int unsigned SnoopTrackers = 16;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned HotSets = 4 * Banks;
  localparam time ClockPeriod = 10;
  localparam longint ResetWindow = 64;

  typedef logic [WordsPerLine-1:0] word_mask_t;
  typedef logic [RowBits-1:0] row_data_t;

  // Expected completion of a read, victim or forward
  typedef struct {
    line_data_t data;
    logic       error;
    word_mask_t compare;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClockPeriod / 2) clk = !clk;

  // Device under test
  logic req_valid;
  array_req_t req;
  logic [Banks-1:0] bank_ready;
  logic fill_valid;
  logic fill_ready;
  logic snoop_valid;
  array_snoop_t snoop;
  logic [Banks-1:0] snoop_ready;
  logic snoop_return_valid;
  logic snoop_return_ready;
  snoop_return_t snoop_return;
  fill_req_t fill;
  logic read_return_valid;
  read_return_t read_return;
  logic victim_valid;
  victim_data_t victim;
  logic scrub_valid;
  logic scrub_ready;
  scrub_t scrub;
  logic err_valid;
  err_event_t err;

  au_data_array #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .req_valid_i         (req_valid),
      .req_i               (req),
      .bank_ready_o        (bank_ready),
      .fill_valid_i        (fill_valid),
      .fill_ready_o        (fill_ready),
      .fill_i              (fill),
      .snoop_valid_i       (snoop_valid),
      .snoop_i             (snoop),
      .snoop_ready_o       (snoop_ready),
      .snoop_return_valid_o(snoop_return_valid),
      .snoop_return_ready_i(snoop_return_ready),
      .snoop_return_o      (snoop_return),
      .read_return_valid_o (read_return_valid),
      .read_return_o       (read_return),
      .victim_valid_o      (victim_valid),
      .victim_o            (victim),
      .scrub_valid_o       (scrub_valid),
      .scrub_ready_i       (scrub_ready),
      .scrub_o             (scrub),
      .err_valid_o         (err_valid),
      .err_o               (err)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // Reference image, indexed by set * Ways + way
  line_data_t image[int];
  word_mask_t bad_words[int];
  word_mask_t soft_words[int];
  int written[$];
  bit is_written[int];
  longint last_write[int];
  longint cycle_count = 0;

  always @(posedge clk) cycle_count++;

  // Outstanding completions
  expect_t expected_return[int];
  expect_t expected_victim[int];
  int free_tags[$];
  int free_victims[$];
  expect_t expected_snoop[int];
  int free_trackers[$];
  int snoops_seen = 0;
  longint snoop_sent_cycle[int];
  longint snoop_latency[int];
  int returns_seen = 0;
  time last_return_time = 0;
  int victims_seen = 0;
  err_event_t events_seen[$];
  scrub_t scrubs_seen[$];

  // Storage access through the RAM models
  int peek_bank;
  int peek_row;
  row_data_t peek_data[Banks];
  logic poke_valid = 1'b0;
  int poke_bank;
  int poke_row;
  row_data_t poke_flip;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_storage
    assign peek_data[bank] = dut.gen_bank[bank].u_bank.u_ram.memory_q[peek_row];

    // flip at the rising edge, when the idle bank does not write
    always @(posedge clk) begin
      if (poke_valid && (poke_bank == bank)) begin
        dut.gen_bank[bank].u_bank.u_ram.memory_q[poke_row] =
            dut.gen_bank[bank].u_bank.u_ram.memory_q[poke_row] ^ poke_flip;
      end
    end
  end

  // Map a line to its place in the array
  function automatic int set_of(line_addr_t addr);
    return int'(addr) % Sets;
  endfunction

  function automatic int bank_of(int set);
    return set % Banks;
  endfunction

  function automatic int row_of(int set, int way);
    return (set / Banks) * Ways + way;
  endfunction

  function automatic line_addr_t make_addr(int set);
    line_addr_t addr;
    addr = {$urandom(), $urandom()};
    addr = (addr / Sets) * Sets + line_addr_t'(set);
    return addr;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int part = 0; part < LineBits / 32; part++) begin
      line[part*32+:32] = $urandom();
    end
    return line;
  endfunction

  // Draw write masks: whole line, whole words only, or any bytes
  function automatic line_mask_t random_mask();
    line_mask_t mask;
    int shape;
    shape = $urandom_range(0, 3);
    mask  = {$urandom(), $urandom()};
    if (shape == 0) begin
      mask = '1;
    end else if (shape == 1) begin
      for (int word = 0; word < WordsPerLine; word++) begin
        mask[word*WordBytes+:WordBytes] = {WordBytes{mask[word*WordBytes]}};
      end
    end
    return mask;
  endfunction

  // Apply a write to the image in queue order
  function automatic void model_write(int index, line_mask_t mask, line_data_t data);
    logic [WordBytes-1:0] word_mask;
    if (!is_written.exists(index)) begin
      is_written[index] = 1'b1;
      written.push_back(index);
      image[index] = '0;
      bad_words[index] = '0;
      soft_words[index] = '0;
    end
    last_write[index] = cycle_count;
    for (int word = 0; word < WordsPerLine; word++) begin
      word_mask = mask[word*WordBytes+:WordBytes];
      if (word_mask != '0) begin
        // a rewritten word carries fresh check bits unless it stays poisoned
        soft_words[index][word] = 1'b0;
        if (&word_mask) begin
          bad_words[index][word] = 1'b0;
        end
      end
      for (int byte_index = 0; byte_index < WordBytes; byte_index++) begin
        if (word_mask[byte_index]) begin
          image[index][(word*WordBytes+byte_index)*8+:8] = data[(word*WordBytes+byte_index)*8+:8];
        end
      end
    end
  endfunction

  function automatic expect_t model_read(int index, logic error);
    expect_t result;
    result.data = image[index];
    result.error = error || (bad_words[index] != '0);
    result.compare = ~bad_words[index];
    return result;
  endfunction

  function automatic bit line_matches(line_data_t actual, expect_t expected);
    for (int word = 0; word < WordsPerLine; word++) begin
      if (expected.compare[word] &&
          (actual[word*WordBits+:WordBits] != expected.data[word*WordBits+:WordBits])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Record what a request must produce
  function automatic void model_pipe(array_req_t request);
    int index;
    int tag;
    index = set_of(request.addr) * Ways + int'(request.way);
    tag   = int'({request.port, request.slot});
    unique case (request.kind)
      ArrayRead: expected_return[tag] = model_read(index, request.poisoned);
      ArrayVictim: expected_victim[int'(request.evict)] = model_read(index, request.poisoned);
      default: model_write(index, request.mask, request.data);
    endcase
  endfunction

  function automatic void model_fill(fill_req_t request);
    int index;
    int tag;
    expect_t forward;
    index = set_of(request.addr) * Ways + int'(request.way);
    tag = int'({request.port, request.slot});
    forward.data = request.data;
    forward.error = request.error || request.poison;
    forward.compare = '1;
    unique case (request.kind)
      FillLine: begin
        model_write(index, '1, request.data);
        if (request.forward) expected_return[tag] = forward;
      end
      FillRead:  expected_return[tag] = model_read(index, request.error || request.poison);
      FillWrite: model_write(index, request.mask, request.data);
      default:   expected_return[tag] = forward;
    endcase
  endfunction

  // Check every completion as it leaves
  always @(negedge clk) begin
    if (rst_n) begin
      if (read_return_valid) begin
        int tag;
        tag = int'({read_return.port, read_return.slot});
        returns_seen++;
        last_return_time = $time;
        if (!expected_return.exists(tag)) begin
          check(1'b0, $sformatf("unexpected read return for tag %0d", tag));
        end else begin
          check(read_return.error == expected_return[tag].error, $sformatf(
                "read return error flag, tag %0d: got %0b", tag, read_return.error));
          check(line_matches(read_return.data, expected_return[tag]), $sformatf(
                "read return data, tag %0d", tag));
          expected_return.delete(tag);
          free_tags.push_back(tag);
        end
      end

      if (victim_valid) begin
        int id;
        id = int'(victim.id);
        victims_seen++;
        if (!expected_victim.exists(id)) begin
          check(1'b0, $sformatf("unexpected victim %0d", id));
        end else begin
          check(victim.uncorrectable == expected_victim[id].error, $sformatf(
                "victim %0d uncorrectable flag: got %0b", id, victim.uncorrectable));
          check(line_matches(victim.data, expected_victim[id]), $sformatf("victim %0d data", id));
          expected_victim.delete(id);
          free_victims.push_back(id);
        end
      end

      if (snoop_return_valid && snoop_return_ready) begin
        int id;
        id = int'(snoop_return.tracker);
        snoops_seen++;
        if (!expected_snoop.exists(id)) begin
          check(1'b0, $sformatf("unexpected snoop line for tracker %0d", id));
        end else begin
          check(snoop_return.uncorrectable == (expected_snoop[id].compare != '1), $sformatf(
                "snoop line %0d uncorrectable flag: got %0b", id, snoop_return.uncorrectable));
          check(snoop_return.poisoned == expected_snoop[id].error, "snoop line poison");
          check(line_matches(snoop_return.data, expected_snoop[id]), $sformatf(
                "snoop line %0d data", id));
          snoop_latency[id] = cycle_count - snoop_sent_cycle[id];
          expected_snoop.delete(id);
          free_trackers.push_back(id);
        end
      end

      if (err_valid) events_seen.push_back(err);
      if (scrub_valid && scrub_ready) scrubs_seen.push_back(scrub);
    end
  end

  // Request drivers
  function automatic int pick_written();
    return written[$urandom_range(0, written.size()-1)];
  endfunction

  function automatic int pick_hot();
    int set;
    set = $urandom_range(0, HotSets - 1);
    if ($urandom_range(0, 3) == 0) set = $urandom_range(0, Sets - 1);
    return set * Ways + $urandom_range(0, Ways - 1);
  endfunction

  function automatic line_addr_t addr_of(int index);
    return make_addr(index / Ways);
  endfunction

  function automatic array_req_t random_pipe(output bit ok);
    array_req_t request;
    int index;
    int choice;
    int tag;
    request = '0;
    ok = 1'b0;
    choice = $urandom_range(0, 99);
    if ((written.size() == 0) || (choice >= 75)) begin
      index = pick_hot();
      request.kind = ArrayWrite;
      request.mask = '1;
      request.data = random_line();
    end else if (choice < 35) begin
      if (free_tags.size() == 0) return request;
      index = pick_written();
      request.kind = ArrayRead;
      request.poisoned = ($urandom_range(0, 15) == 0);
      tag = free_tags.pop_front();
      {request.port, request.slot} = tag[$bits(port_id_t)+$bits(slot_t)-1:0];
    end else if (choice < 50) begin
      if (free_victims.size() == 0) return request;
      index = pick_written();
      request.kind = ArrayVictim;
      request.poisoned = ($urandom_range(0, 15) == 0);
      request.evict = evict_id_t'(free_victims.pop_front());
    end else begin
      index = pick_written();
      request.kind = ArrayWrite;
      request.mask = random_mask();
      request.data = random_line();
    end
    request.addr = addr_of(index);
    request.way = way_t'(index % Ways);
    ok = 1'b1;
    return request;
  endfunction

  function automatic fill_req_t random_fill(output bit ok);
    fill_req_t request;
    int index;
    int choice;
    int tag;
    request = '0;
    ok = 1'b0;
    if (free_tags.size() == 0) return request;
    choice = $urandom_range(0, 99);
    request.data = random_line();
    request.poison = ($urandom_range(0, 15) == 0);
    request.error = ($urandom_range(0, 31) == 0);
    if ((written.size() == 0) || (choice < 40)) begin
      index = pick_hot();
      request.kind = FillLine;
      request.forward = ($urandom_range(0, 1) == 0);
    end else if (choice < 60) begin
      index = pick_written();
      request.kind = FillRead;
    end else if (choice < 85) begin
      index = pick_written();
      request.kind = FillWrite;
      request.mask = random_mask();
    end else begin
      index = pick_hot();
      request.kind = FillForward;
    end
    if ((request.kind == FillRead) || (request.kind == FillForward) || request.forward) begin
      tag = free_tags.pop_front();
      {request.port, request.slot} = tag[$bits(port_id_t)+$bits(slot_t)-1:0];
    end
    request.addr = addr_of(index);
    request.way = way_t'(index % Ways);
    ok = 1'b1;
    return request;
  endfunction

  // Run random pipeline and fill traffic
  task automatic random_traffic(int cycles, int pipe_percent, int fill_percent);
    bit fill_pending;
    bit ok;
    array_req_t next_req;
    fill_pending = 1'b0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      req_valid = 1'b0;
      if ($urandom_range(0, 99) < pipe_percent) begin
        next_req = random_pipe(ok);
        if (ok && bank_ready[bank_of(set_of(next_req.addr))]) begin
          req_valid = 1'b1;
          req = next_req;
        end else if (ok) begin
          // give back what the dropped request held
          if (next_req.kind == ArrayRead) free_tags.push_back(int'({next_req.port, next_req.slot}));
          if (next_req.kind == ArrayVictim) free_victims.push_back(int'(next_req.evict));
        end
      end
      if (!fill_pending && ($urandom_range(0, 99) < fill_percent)) begin
        fill = random_fill(ok);
        fill_pending = ok;
      end
      fill_valid = fill_pending;
      snoop_valid = 1'b0;
      snoop_return_ready = ($urandom_range(0, 99) < 80);
      if ((written.size() != 0) && (free_trackers.size() != 0) && ($urandom_range(
              0, 99
          ) < 10)) begin
        int index;
        index = pick_written();
        if (snoop_ready[bank_of(
                index/Ways
            )] && !(req_valid && (set_of(
                req.addr
            ) * Ways + int'(req.way) == index)) && !(fill_valid && (set_of(
                fill.addr
            ) * Ways + int'(fill.way) == index))) begin
          snoop_valid = 1'b1;
          snoop = snoop_request(index, free_trackers.pop_front(), $urandom_range(0, 15) == 0);
        end
      end
      #1;
      if (snoop_valid) model_snoop(snoop);
      if (req_valid) model_pipe(req);
      if (fill_valid && fill_ready) begin
        model_fill(fill);
        fill_pending = 1'b0;
      end
      if ((cycle % 5000) == 4999) begin
        $display("  cycle %0d: %0d returns, %0d victims, %0d writes held", cycle + 1, returns_seen,
                 victims_seen, written.size());
      end
    end
    @(negedge clk);
    req_valid = 1'b0;
    fill_valid = 1'b0;
    snoop_valid = 1'b0;
    snoop_return_ready = 1'b1;
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while (((expected_return.num() != 0) || (expected_victim.num() != 0) ||
            (expected_snoop.num() != 0)) && (wait_cycles < 2000)) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (10) @(negedge clk);
    check(expected_return.num() == 0, $sformatf("%0d read returns missing", expected_return.num()));
    check(expected_victim.num() == 0, $sformatf("%0d victims missing", expected_victim.num()));
    check(expected_snoop.num() == 0, $sformatf("%0d snoop lines missing", expected_snoop.num()));
  endtask

  // Snoop reads through the bank's snoop slot; the line expected is the
  // image with every write queued before the snoop
  function automatic array_snoop_t snoop_request(int index, int id, logic poisoned);
    array_snoop_t request;
    request.addr = addr_of(index);
    request.way = way_t'(index % Ways);
    request.poisoned = poisoned;
    request.tracker = tracker_id_t'(id);
    return request;
  endfunction

  function automatic void model_snoop(array_snoop_t request);
    int index;
    expect_t line;
    index = set_of(request.addr) * Ways + int'(request.way);
    line  = model_read(index, request.poisoned);
    // the poison flag tells a poisoned line; a bad word shows as uncorrectable
    if (bad_words[index] != '0) line.compare = ~bad_words[index];
    else line.compare = '1;
    line.error = request.poisoned;
    expected_snoop[int'(request.tracker)] = line;
    snoop_sent_cycle[int'(request.tracker)] = cycle_count;
  endfunction

  task automatic send_snoop(array_snoop_t request);
    @(negedge clk);
    while (!snoop_ready[bank_of(set_of(request.addr))]) @(negedge clk);
    snoop_valid = 1'b1;
    snoop = request;
    model_snoop(request);
    @(negedge clk);
    snoop_valid = 1'b0;
  endtask

  // Single requests for the directed tests
  task automatic send_pipe(array_req_t request);
    @(negedge clk);
    while (!bank_ready[bank_of(set_of(request.addr))]) @(negedge clk);
    req_valid = 1'b1;
    req = request;
    model_pipe(request);
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  function automatic array_req_t pipe_request(array_kind_e kind, int index, int tag);
    array_req_t request;
    request = '0;
    request.kind = kind;
    request.addr = addr_of(index);
    request.way = way_t'(index % Ways);
    {request.port, request.slot} = tag[$bits(port_id_t)+$bits(slot_t)-1:0];
    request.evict = evict_id_t'(tag % VictimIds);
    return request;
  endfunction

  task automatic write_line(int index, line_mask_t mask, line_data_t data);
    array_req_t request;
    request = pipe_request(ArrayWrite, index, 0);
    request.mask = mask;
    request.data = data;
    send_pipe(request);
  endtask

  task automatic read_line(int index, int tag);
    send_pipe(pipe_request(ArrayRead, index, tag));
  endtask

  // Flip stored bits of one word (data bits from 0, check bits from WordBits)
  task automatic inject(int index, int word, int first_bit, int second_bit);
    int set;
    set = index / Ways;
    @(negedge clk);
    poke_bank = bank_of(set);
    poke_row = row_of(set, index % Ways);
    poke_flip = '0;
    poke_flip[word*CodeWordBits+first_bit] = 1'b1;
    if (second_bit >= 0) poke_flip[word*CodeWordBits+second_bit] = 1'b1;
    poke_valid = 1'b1;
    @(negedge clk);
    poke_valid = 1'b0;
    if (second_bit >= 0) bad_words[index][word] = 1'b1;
    else soft_words[index][word] = 1'b1;
  endtask

  task automatic expect_event(err_class_e cls, int index, int word, string what);
    err_event_t event_data;
    check(events_seen.size() == 1, $sformatf("%s: %0d error events", what, events_seen.size()));
    if (events_seen.size() != 0) begin
      event_data = events_seen.pop_front();
      check(event_data.cls == cls, $sformatf("%s: event class %0d", what, event_data.cls));
      check(set_of(event_data.addr) == index / Ways, $sformatf("%s: event address", what));
      check(event_data.info[10:8] == 3'(word), $sformatf(
            "%s: event word %0d", what, event_data.info[10:8]));
      check(event_data.info[15:12] == 4'(index % Ways), $sformatf("%s: event way", what));
    end
    events_seen.delete();
  endtask

  task automatic expect_no_event(string what);
    check(events_seen.size() == 0, $sformatf(
          "%s: %0d unexpected error events", what, events_seen.size()));
    events_seen.delete();
  endtask

  // Directed error cases on lines the random traffic did not use
  task automatic directed_tests();
    int index;
    int tag;
    line_mask_t mask;
    array_req_t request;
    time start;
    int latency;

    index = (Sets - 1) * Ways + 1;
    tag   = 1;
    scrubs_seen.delete();

    $display("directed: read latency to an idle bank");
    write_line(index, '1, random_line());
    drain();
    @(negedge clk);
    req_valid = 1'b1;
    req = pipe_request(ArrayRead, index, tag);
    model_pipe(req);
    start = $time;
    @(negedge clk);
    req_valid = 1'b0;
    drain();
    latency = int'((last_return_time - start) / ClockPeriod);
    check(latency <= 4, $sformatf("read returned %0d cycles after the request cycle", latency));

    $display("directed: single-bit error on a read");
    inject(index, 3, 17, -1);
    read_line(index, tag);
    drain();
    expect_event(ErrDataCorrected, index, 3, "single-bit read");
    check(scrubs_seen.size() == 0, "single-bit read raised a scrub");

    $display("directed: single-bit check-bit error on a victim");
    inject(index, 6, WordBits + 2, -1);
    request = pipe_request(ArrayVictim, index, tag);
    send_pipe(request);
    drain();
    expect_event(ErrDataCorrected, index, 3, "victim with two corrected words");

    $display("directed: double-bit error on a read");
    inject(index, 5, 4, 40);
    read_line(index, tag);
    drain();
    expect_event(ErrDataUncorrectable, index, 5, "double-bit read");
    check(scrubs_seen.size() == 1, $sformatf("double-bit read: %0d scrubs", scrubs_seen.size()));
    if (scrubs_seen.size() != 0) begin
      check(set_of(scrubs_seen[0].addr) == index / Ways, "scrub address");
      check(scrubs_seen[0].way == way_t'(index % Ways), "scrub way");
    end
    scrubs_seen.delete();

    $display("directed: double-bit error on a victim");
    send_pipe(pipe_request(ArrayVictim, index, tag));
    drain();
    expect_event(ErrDataUncorrectable, index, 5, "double-bit victim");
    check(scrubs_seen.size() == 0, "victim raised a scrub");

    $display("directed: partial write over an uncorrectable word");
    mask = '0;
    mask[5*WordBytes+:2] = '1;
    mask[WordBytes+:WordBytes] = '1;
    write_line(index, mask, random_line());
    drain();
    expect_event(ErrDataUncorrectable, index, 5, "partial write merge");
    read_line(index, tag);
    drain();
    expect_event(ErrDataUncorrectable, index, 5, "read after poisoned merge");
    scrubs_seen.delete();
    send_pipe(pipe_request(ArrayVictim, index, tag));
    drain();
    expect_event(ErrDataUncorrectable, index, 5, "victim after poisoned merge");

    $display("directed: full word write clears the uncorrectable word");
    mask = '0;
    mask[5*WordBytes+:WordBytes] = '1;
    write_line(index, mask, random_line());
    drain();
    expect_no_event("full word write");
    read_line(index, tag);
    drain();
    expect_event(ErrDataCorrected, index, 3, "read after full word write");

    $display("directed: partial write over a correctable word");
    inject(index, 2, 63, -1);
    mask = '0;
    mask[2*WordBytes+:3] = '1;
    write_line(index, mask, random_line());
    drain();
    expect_event(ErrDataCorrected, index, 2, "partial write correction");
    read_line(index, tag);
    drain();
    expect_event(ErrDataCorrected, index, 3, "remaining single-bit error");

    $display("directed: poisoned read of a clean line");
    write_line(index, '1, random_line());
    request = pipe_request(ArrayRead, index, tag);
    request.poisoned = 1'b1;
    send_pipe(request);
    drain();
    expect_no_event("poisoned read");

    $display("directed: merge that covers an uncorrectable word completely");
    inject(index, 4, 10, 20);
    mask = '0;
    mask[4*WordBytes+:WordBytes] = '1;
    mask[6*WordBytes+:3] = '1;
    write_line(index, mask, random_line());
    drain();
    expect_no_event("merge over a covered word");
    read_line(index, tag);
    drain();
    expect_no_event("read after merge over a covered word");

    $display("directed: scrub requests beyond the queue are dropped");
    scrub_ready = 1'b0;
    inject(index, 0, 1, 2);
    for (int count = 0; count < 3; count++) begin
      read_line(index, tag + count);
      drain();
      expect_event(ErrDataUncorrectable, index, 0, "repeated uncorrectable read");
    end
    scrub_ready = 1'b1;
    repeat (5) @(negedge clk);
    check(scrubs_seen.size() == 2, $sformatf("%0d scrubs kept of 3", scrubs_seen.size()));
    scrubs_seen.delete();
  endtask

  // Directed: the snoop slot goes ahead of the queue but after writes to its row
  task automatic snoop_tests();
    int index;
    int other;
    int id;
    line_mask_t mask;

    index = 2 * Ways + 1;
    other = (2 + Banks) * Ways + 2;
    write_line(index, '1, random_line());
    write_line(other, '1, random_line());
    drain();

    $display("directed: snoop read behind a partial write to its row");
    mask = '0;
    mask[3*WordBytes+:3] = '1;
    write_line(index, mask, random_line());
    send_snoop(snoop_request(index, 0, 1'b0));
    drain();

    $display("directed: a write queued after the snoop does not reach it");
    @(negedge clk);
    snoop_valid = 1'b1;
    snoop = snoop_request(index, 1, 1'b0);
    model_snoop(snoop);
    @(negedge clk);
    snoop_valid = 1'b0;
    req_valid = 1'b1;
    req = pipe_request(ArrayWrite, index, 0);
    req.mask = '1;
    req.data = random_line();
    model_pipe(req);
    @(negedge clk);
    req_valid = 1'b0;
    drain();

    $display("directed: snoop read beside partial writes to other rows of its bank");
    for (int count = 0; count < 3; count++) begin
      mask = '0;
      mask[count*WordBytes+:2] = '1;
      req = pipe_request(ArrayWrite, other, 0);
      req.mask = mask;
      req.data = random_line();
      send_pipe(req);
    end
    send_snoop(snoop_request(index, 2, 1'b0));
    drain();
    check(snoop_latency[2] <= 6, $sformatf(
          "snoop beside three read-modify-writes returned after %0d cycles", snoop_latency[2]));

    $display("directed: poisoned line and uncorrectable word on a snoop read");
    send_snoop(snoop_request(index, 3, 1'b1));
    drain();
    inject(index, 6, 2, 9);
    send_snoop(snoop_request(index, 4, 1'b0));
    drain();
    expect_event(ErrDataUncorrectable, index, 6, "uncorrectable snoop read");
    check(scrubs_seen.size() == 1, "uncorrectable snoop read asks for a scrub");
    scrubs_seen.delete();
    write_line(index, '1, random_line());
    drain();
  endtask

  // Reset in mid-traffic and access in the first cycle after it
  task automatic reset_in_traffic();
    int kept[$];
    int index;
    array_req_t request;
    @(negedge clk);
    req_valid = 1'b0;
    fill_valid = 1'b0;
    snoop_valid = 1'b0;
    rst_n = 1'b0;

    // forget the completions and the writes that may still have been queued
    expected_return.delete();
    expected_victim.delete();
    expected_snoop.delete();
    free_trackers.delete();
    for (int id = 0; id < SnoopTrackers; id++) free_trackers.push_back(id);
    free_tags.delete();
    free_victims.delete();
    for (int tag = 0; tag < Tags; tag++) free_tags.push_back(tag);
    for (int id = 0; id < VictimIds; id++) free_victims.push_back(id);
    foreach (written[position]) begin
      index = written[position];
      if (cycle_count - last_write[index] < ResetWindow) begin
        is_written.delete(index);
      end else begin
        kept.push_back(index);
      end
    end
    $display("reset: %0d of %0d lines kept", kept.size(), written.size());
    written = kept;

    repeat (3) begin
      @(negedge clk);
      check((bank_ready == '0) && !fill_ready, "ready asserted in reset");
    end
    rst_n   = 1'b1;

    // read a kept line as soon as its bank is ready
    index   = written[0];
    request = pipe_request(ArrayRead, index, free_tags.pop_front());
    @(negedge clk);
    check(bank_ready[bank_of(index/Ways)], "bank not ready in the first cycle after reset");
    req_valid = 1'b1;
    req = request;
    model_pipe(request);
    @(negedge clk);
    req_valid = 1'b0;
    drain();
  endtask

  // Compare the stored lines with the image, directly and through reads
  task automatic final_check();
    int index;
    int mismatches;
    row_data_t row;
    mismatches = 0;
    foreach (written[position]) begin
      index = written[position];
      peek_bank = bank_of(index / Ways);
      peek_row = row_of(index / Ways, index % Ways);
      #1;
      row = peek_data[peek_bank];
      for (int word = 0; word < WordsPerLine; word++) begin
        if (!bad_words[index][word] && !soft_words[index][word] &&
            (row[word*CodeWordBits+:WordBits] != image[index][word*WordBits+:WordBits])) begin
          mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf("%0d stored words differ from the image", mismatches));

    foreach (written[position]) begin
      int tag;
      while (free_tags.size() == 0) @(negedge clk);
      tag = free_tags.pop_front();
      read_line(written[position], tag);
    end
    drain();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int tag = 0; tag < Tags; tag++) free_tags.push_back(tag);
    for (int id = 0; id < VictimIds; id++) free_victims.push_back(id);
    for (int id = 0; id < SnoopTrackers; id++) free_trackers.push_back(id);

    req_valid = 1'b0;
    req = '0;
    fill_valid = 1'b0;
    fill = '0;
    snoop_valid = 1'b0;
    snoop = '0;
    snoop_return_ready = 1'b1;
    scrub_ready = 1'b1;
    $display("data array test: %0d banks, %0d sets, %0d ways, seed %0d", Banks, Sets, Ways, seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("random: pipeline and fill traffic for %0d cycles", RandomCycles);
    random_traffic(RandomCycles / 2, 70, 60);
    $display("random: full load");
    random_traffic(RandomCycles / 2, 100, 100);
    reset_in_traffic();
    $display("random: traffic after reset");
    random_traffic(RandomCycles / 4, 70, 60);
    drain();
    expect_no_event("random traffic");

    $display("final: %0d lines against the image", written.size());
    final_check();
    expect_no_event("final reads");

    directed_tests();

    snoop_tests();

    $display("%0d returns, %0d victims, %0d snoop lines checked", returns_seen, victims_seen,
             snoops_seen);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop the run at about ten times its length
  localparam longint unsigned WatchdogCycles = 400_000;
  initial begin
    #(ClockPeriod * WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
