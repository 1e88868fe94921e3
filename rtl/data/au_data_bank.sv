// Data array bank

`include "au_assert.svh"

module au_data_bank
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned FreeWidth = $clog2(QueueDepth + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      pipe_push_i,
    input  au_data_pkg::bank_op_t     pipe_op_i,
    output logic                      pipe_ready_o,
    input  logic                      fill_push_i,
    input  au_data_pkg::bank_op_t     fill_op_i,
    output logic                      fill_ready_o,
    input  logic                      snoop_push_i,
    input  array_snoop_t              snoop_op_i,
    output logic                      snoop_ready_o,
    output logic                      snoop_valid_o,
    output snoop_return_t             snoop_o,
    input  logic                      snoop_taken_i,
    output logic                      result_valid_o,
    output au_data_pkg::bank_result_t result_o,
    input  logic                      result_taken_i,
    output logic                      event_valid_o,
    output au_data_pkg::bank_event_t  event_o,
    input  logic                      event_taken_i
);

  typedef au_data_pkg::check_t check_t;
  typedef au_data_pkg::row_data_t row_data_t;
  typedef au_data_pkg::word_mask_t word_mask_t;
  typedef au_data_pkg::word_index_t word_index_t;
  typedef au_data_pkg::bank_op_t bank_op_t;
  typedef au_data_pkg::bank_access_t bank_access_t;
  typedef au_data_pkg::bank_result_t bank_result_t;
  typedef au_data_pkg::bank_event_t bank_event_t;
  typedef au_data_pkg::data_err_info_t data_err_info_t;

  localparam int unsigned CheckBits = au_data_pkg::CheckBits;
  localparam int unsigned CodeWordBits = au_data_pkg::CodeWordBits;
  localparam int unsigned RowBits = au_data_pkg::RowBits;
  localparam int unsigned SetIndexWidth = $clog2(Cfg.NumSets);
  localparam int unsigned BankBits = $clog2(Cfg.NumBanks);
  localparam int unsigned WayIndexWidth = $clog2(Cfg.NumWays);
  localparam int unsigned Rows = Cfg.NumSets / Cfg.NumBanks * Cfg.NumWays;
  localparam int unsigned RowWidth = $clog2(Rows);

  localparam check_t PoisonCheck = check_t'(au_secded_pkg::AU_SECDED_POISON);

  typedef logic [RowWidth-1:0] row_t;

  // Queue
  logic [FreeWidth-1:0] queue_free;
  logic head_valid;
  bank_op_t head;
  bank_op_t [QueueDepth-1:0] ordered;
  logic pop;

  // Snoop slot
  logic slot_valid_q;
  array_snoop_t slot_q;
  logic [FreeWidth-1:0] slot_wait_d, slot_wait_q;
  logic [FreeWidth-1:0] push_wait;
  logic slot_due;
  logic snoop_issue;
  logic snoop_out_free;
  logic snoop_valid_d, snoop_valid_q;
  snoop_return_t snoop_d, snoop_q;

  // Access stage
  logic head_merge;
  logic head_plain_write;
  logic issue;
  logic access_valid_d, access_valid_q;
  bank_access_t access_d, access_q;
  logic access_done;
  logic writeback;
  logic event_free;
  logic result_free;

  // RAM port
  logic ram_req;
  logic ram_write;
  row_t ram_addr;
  row_data_t ram_wdata;
  row_data_t ram_wmask;
  row_data_t ram_rdata;

  // Words of the line
  word_mask_t head_touched;
  word_mask_t head_partial;
  word_mask_t single_error;
  word_mask_t double_error;
  word_mask_t checked;
  word_mask_t corrected_words;
  word_mask_t uncorrectable_words;
  word_mask_t poison_words;
  line_data_t corrected;
  line_data_t merged;
  check_t [WordsPerLine-1:0] syndrome;
  check_t [WordsPerLine-1:0] fresh_check;
  check_t [WordsPerLine-1:0] merged_check;

  // Outputs
  logic result_valid_d, result_valid_q;
  bank_result_t result_d, result_q;
  logic event_valid_d, event_valid_q;
  bank_event_t event_d, event_q;
  logic report;
  logic report_uncorrectable;
  word_mask_t report_words;
  logic report_found;
  word_index_t report_word;
  data_err_info_t report_info;

  au_data_queue #(
      .T    (bank_op_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_push_i (pipe_push_i),
      .first_data_i (pipe_op_i),
      .second_push_i(fill_push_i),
      .second_data_i(fill_op_i),
      .free_o       (queue_free),
      .head_valid_o (head_valid),
      .head_o       (head),
      .ordered_o    (ordered),
      .pop_i        (pop)
  );

  // Keep one slot for the pipeline, which cannot wait
  assign pipe_ready_o = (queue_free >= FreeWidth'(1));
  assign fill_ready_o = (queue_free >= FreeWidth'(2));

  // Classify the words a write touches
  always_comb begin
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      head_touched[word] = |head.mask[word*WordBytes+:WordBytes];
      head_partial[word] = head_touched[word] && !(&head.mask[word*WordBytes+:WordBytes]);
    end
  end

  assign head_merge = (head.kind == au_data_pkg::BankWrite) && (|head_partial);
  assign head_plain_write = (head.kind == au_data_pkg::BankWrite) && !head_merge;

  // Decide when the waiting access finishes
  assign event_free = !event_valid_q || event_taken_i;
  assign result_free = !result_valid_q || result_taken_i;
  assign snoop_out_free = !snoop_valid_q || snoop_taken_i;
  assign access_done = access_valid_q && event_free &&
      (access_q.merge || (access_q.snoop ? snoop_out_free : result_free));
  assign writeback = access_done && access_q.merge;

  // Count the queued writes of the snoop's row that must go first: every
  // entry up to the last write to that set and way
  always_comb begin
    push_wait = '0;
    for (int unsigned position = 0; position < QueueDepth; position++) begin
      if ((FreeWidth'(position) < (FreeWidth'(QueueDepth) - queue_free)) &&
          (ordered[position].kind == au_data_pkg::BankWrite) &&
          (ordered[position].addr[SetIndexWidth-1:0] == snoop_op_i.addr[SetIndexWidth-1:0]) &&
          (ordered[position].way == snoop_op_i.way)) begin
        push_wait = FreeWidth'(position + 1);
      end
    end
  end

  always_comb begin
    slot_wait_d = slot_wait_q;
    if (snoop_push_i) begin
      slot_wait_d = push_wait;
    end
    if (pop && (slot_wait_d != '0)) begin
      slot_wait_d = slot_wait_d - 1'b1;
    end
  end

  // The snoop read goes ahead of the queue once those writes are done. While
  // it is due, the head waits, so no later write to the line can pass it.
  assign slot_due = slot_valid_q && (slot_wait_q == '0);
  assign snoop_issue = slot_due && !(access_valid_q && access_q.merge) &&
      (!access_valid_q || access_done);
  assign snoop_ready_o = !slot_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_wait_q  <= '0;
    end else begin
      slot_wait_q <= slot_wait_d;
      if (snoop_push_i) begin
        slot_valid_q <= 1'b1;
      end else if (snoop_issue) begin
        slot_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_push_i) begin
      slot_q <= snoop_op_i;
    end
  end

  // Pick the next access. A merge keeps its queue entry until the write-back,
  // so the head is blocked meanwhile. A plain write may pass a read that is
  // waiting for its output because the RAM holds the read data until the next
  // read.
  assign issue = head_valid && !slot_due && !(access_valid_q && access_q.merge) &&
      (head_plain_write || !access_valid_q || access_done);
  assign pop = (issue && !head_merge) || writeback;

  // Drive the RAM
  assign ram_req = issue || writeback || snoop_issue;
  assign ram_write = (issue && head_plain_write) || writeback;
  assign ram_addr = snoop_issue ? {slot_q.addr[SetIndexWidth-1:BankBits],
                                   slot_q.way[WayIndexWidth-1:0]} :
      {head.addr[SetIndexWidth-1:BankBits], head.way[WayIndexWidth-1:0]};

  always_comb begin
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      ram_wdata[word*CodeWordBits+:CodeWordBits] = {
        merged_check[word], merged[word*WordBits+:WordBits]
      };
      ram_wmask[word*CodeWordBits+:CodeWordBits] = {CodeWordBits{head_touched[word]}};
    end
  end

  au_ram_1rw #(
      .Depth         (Rows),
      .Width         (RowBits),
      .MaskGroupWidth(CodeWordBits)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .rdata_o(ram_rdata)
  );

  // Track the access in flight
  always_comb begin
    access_valid_d = access_valid_q;
    access_d = access_q;
    if (access_done) begin
      access_valid_d = 1'b0;
    end
    if (issue && !head_plain_write) begin
      access_valid_d = 1'b1;
      access_d.kind = head.kind;
      access_d.merge = head_merge;
      access_d.snoop = 1'b0;
      access_d.tracker = '0;
      access_d.scrub = head.scrub;
      access_d.error = head.error;
      access_d.addr = head.addr;
      access_d.way = head.way;
      access_d.port = head.port;
      access_d.slot = head.slot;
      access_d.evict = head.evict;
    end
    if (snoop_issue) begin
      access_valid_d = 1'b1;
      access_d = '0;
      access_d.kind = au_data_pkg::BankRead;
      access_d.snoop = 1'b1;
      access_d.tracker = slot_q.tracker;
      access_d.scrub = 1'b1;
      access_d.error = slot_q.poisoned;
      access_d.addr = slot_q.addr;
      access_d.way = slot_q.way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_valid_q <= 1'b0;
    end else begin
      access_valid_q <= access_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    access_q <= access_d;
  end

  // Correct every word
  for (genvar word = 0; word < WordsPerLine; word++) begin : gen_word
    au_secded_dec #(
        .DataWidth(WordBits)
    ) u_decoder (
        .data_i        (ram_rdata[word*CodeWordBits+:WordBits]),
        .check_i       (ram_rdata[word*CodeWordBits+WordBits+:CheckBits]),
        .data_o        (corrected[word*WordBits+:WordBits]),
        .syndrome_o    (syndrome[word]),
        .single_error_o(single_error[word]),
        .double_error_o(double_error[word])
    );

    au_secded_enc #(
        .DataWidth(WordBits)
    ) u_encoder (
        .data_i (merged[word*WordBits+:WordBits]),
        .check_o(fresh_check[word])
    );
  end

  // Merge the write bytes over the corrected line. On a write-back this path
  // runs from the RAM output through correction, merge and encoding to the RAM
  // input in one cycle, and it is the longest path of the bank.
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      merged[byte_index*8+:8] = head.mask[byte_index] ?
          head.data[byte_index*8+:8] : corrected[byte_index*8+:8];
    end
  end

  // Keep an uncorrectable word uncorrectable unless the write covers it all.
  // Fresh check bits would otherwise hide the error from later reads.
  always_comb begin
    checked = access_q.merge ? head_partial : '1;
    corrected_words = single_error & checked;
    uncorrectable_words = double_error & checked;
    poison_words = writeback ? uncorrectable_words : '0;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      merged_check[word] = fresh_check[word] ^ (poison_words[word] ? PoisonCheck : '0);
    end
  end

  // Report the first uncorrectable word, else the first corrected one
  assign report_uncorrectable = |uncorrectable_words;
  assign report_words = report_uncorrectable ? uncorrectable_words : corrected_words;
  assign report = access_done && (|report_words);

  au_prio_enc #(
      .Width(WordsPerLine)
  ) u_report_enc (
      .request_i(report_words),
      .valid_o  (report_found),
      .index_o  (report_word)
  );

  always_comb begin
    report_info.way = access_q.way;
    report_info.multiple = ($countones(corrected_words | uncorrectable_words) > 1);
    report_info.word = report_word;
    report_info.syndrome = syndrome[report_word];
  end

  // Load the output registers
  always_comb begin
    result_valid_d = result_valid_q && !result_taken_i;
    result_d = result_q;
    if (access_done && !access_q.merge && !access_q.snoop) begin
      result_valid_d  = 1'b1;
      result_d.victim = (access_q.kind == au_data_pkg::BankVictim);
      result_d.error  = access_q.error || report_uncorrectable;
      result_d.port   = access_q.port;
      result_d.slot   = access_q.slot;
      result_d.evict  = access_q.evict;
      result_d.data   = corrected;
    end

    snoop_valid_d = snoop_valid_q && !snoop_taken_i;
    snoop_d = snoop_q;
    if (access_done && access_q.snoop) begin
      snoop_valid_d = 1'b1;
      snoop_d.tracker = access_q.tracker;
      snoop_d.poisoned = access_q.error;
      snoop_d.uncorrectable = report_uncorrectable;
      snoop_d.data = corrected;
    end

    event_valid_d = event_valid_q && !event_taken_i;
    event_d = event_q;
    if (report) begin
      event_valid_d = 1'b1;
      event_d.err.cls = report_uncorrectable ? ErrDataUncorrectable : ErrDataCorrected;
      event_d.err.addr = access_q.addr;
      event_d.err.info = report_info;
      event_d.scrub = access_q.scrub && report_uncorrectable;
      event_d.way = access_q.way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      event_valid_q  <= 1'b0;
      snoop_valid_q  <= 1'b0;
    end else begin
      result_valid_q <= result_valid_d;
      event_valid_q  <= event_valid_d;
      snoop_valid_q  <= snoop_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
    event_q  <= event_d;
    snoop_q  <= snoop_d;
  end

  assign snoop_valid_o = snoop_valid_q;
  assign snoop_o = snoop_q;

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

  // Assertions
  `AU_ASSERT_INIT(banks_power_of_two,
                  (Cfg.NumBanks >= 1) && ((Cfg.NumBanks & (Cfg.NumBanks - 1)) == 0))
  `AU_ASSERT_INIT(sets_cover_banks,
                  (Cfg.NumSets >= 2 * Cfg.NumBanks) && ((Cfg.NumSets & (Cfg.NumSets - 1)) == 0))
  `AU_ASSERT_INIT(
      ways_power_of_two,
      (Cfg.NumWays >= 2) && (Cfg.NumWays <= MaxWays) && ((Cfg.NumWays & (Cfg.NumWays - 1)) == 0))
  `AU_ASSERT_INIT(info_fits, $bits(data_err_info_t) == $bits(event_d.err.info))
  `AU_ASSERT_INIT(queue_has_fill_room, QueueDepth >= 2)
  `AU_ASSERT_KNOWN(push_known, {pipe_push_i, fill_push_i, result_taken_i, event_taken_i})
  `AU_ASSERT(pipe_push_when_ready, pipe_push_i |-> pipe_ready_o)
  `AU_ASSERT(fill_push_when_ready, fill_push_i |-> fill_ready_o)
  `AU_ASSERT(ram_access_known, ram_req |-> !$isunknown({ram_write, ram_addr}))
  `AU_ASSERT(issue_excludes_writeback, !(issue && writeback))
  `AU_ASSERT(
      writeback_on_own_entry,
      writeback |-> (head_valid && head_merge && (head.addr == access_q.addr) && (head.way == access_q.way)))
  `AU_ASSERT(result_taken_when_valid, result_taken_i |-> result_valid_q)
  `AU_ASSERT(event_taken_when_valid, event_taken_i |-> event_valid_q)
  `AU_ASSERT(
      result_not_overwritten,
      (result_valid_q && !result_taken_i) |-> !(access_done && !access_q.merge && !access_q.snoop))
  `AU_ASSERT(snoop_not_overwritten,
             (snoop_valid_q && !snoop_taken_i) |-> !(access_done && access_q.snoop))
  `AU_ASSERT(snoop_push_when_ready, snoop_push_i |-> snoop_ready_o)
  `AU_ASSERT(snoop_taken_when_valid, snoop_taken_i |-> snoop_valid_q)
  `AU_ASSERT(snoop_issue_alone, snoop_issue |-> !(issue || writeback))
  `AU_ASSERT(event_not_overwritten, (event_valid_q && !event_taken_i) |-> !report)
  `AU_ASSERT(report_has_word, report |-> report_found)
  `AU_ASSERT(poison_only_partial, writeback |-> ((poison_words & ~head_partial) == '0))

endmodule
