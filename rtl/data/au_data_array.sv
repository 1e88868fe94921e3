// Data array

`include "au_assert.svh"

module au_data_array
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned ScrubDepth = 2,
    localparam int unsigned Banks = Cfg.NumBanks
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      req_valid_i,
    input  array_req_t                req_i,
    output logic          [Banks-1:0] bank_ready_o,
    input  logic                      fill_valid_i,
    output logic                      fill_ready_o,
    input  fill_req_t                 fill_i,
    input  logic                      snoop_valid_i,
    input  array_snoop_t              snoop_i,
    output logic          [Banks-1:0] snoop_ready_o,
    output logic                      snoop_return_valid_o,
    input  logic                      snoop_return_ready_i,
    output snoop_return_t             snoop_return_o,
    output logic                      read_return_valid_o,
    output read_return_t              read_return_o,
    output logic                      victim_valid_o,
    output victim_data_t              victim_o,
    output logic                      scrub_valid_o,
    input  logic                      scrub_ready_i,
    output scrub_t                    scrub_o,
    output logic                      err_valid_o,
    output err_event_t                err_o
);

  typedef au_data_pkg::bank_op_t bank_op_t;
  typedef au_data_pkg::bank_result_t bank_result_t;
  typedef au_data_pkg::bank_event_t bank_event_t;

  localparam int unsigned BankIndexWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned ReturnInputs = Banks + 1;
  localparam int unsigned ForwardInput = Banks;
  localparam int unsigned ScrubCountWidth = $clog2(ScrubDepth + 1);

  typedef logic [BankIndexWidth-1:0] bank_index_t;

  // Request routing
  logic active_q;
  logic [Banks-1:0] bank_pipe_ready;
  bank_index_t req_bank;
  bank_index_t fill_bank;
  bank_op_t pipe_op;
  bank_op_t fill_op;
  logic fill_needs_bank;
  logic fill_needs_forward;
  logic fill_fire;
  logic [Banks-1:0] pipe_push;
  logic [Banks-1:0] fill_push;
  logic [Banks-1:0] bank_fill_ready;

  // Snoop slots
  bank_index_t snoop_bank;
  logic [Banks-1:0] snoop_push;
  logic [Banks-1:0] bank_snoop_ready;
  logic [Banks-1:0] snoop_result_valid;
  snoop_return_t [Banks-1:0] snoop_result;
  logic [Banks-1:0] snoop_grant;
  logic [BankIndexWidth-1:0] snoop_index;
  logic [Banks-1:0] snoop_taken;
  logic snoop_return_free;
  logic snoop_return_load;

  // Bank outputs
  logic [Banks-1:0] result_valid;
  bank_result_t [Banks-1:0] result;
  logic [Banks-1:0] result_taken;
  logic [Banks-1:0] event_valid;
  bank_event_t [Banks-1:0] event_data;

  // Forward register
  logic forward_valid_d, forward_valid_q;
  read_return_t forward_d, forward_q;
  logic forward_free;

  // Output arbitration
  logic [ReturnInputs-1:0] return_request;
  logic [ReturnInputs-1:0] return_grant;
  logic [$clog2(ReturnInputs)-1:0] return_index;
  logic [Banks-1:0] victim_request;
  logic [Banks-1:0] victim_grant;
  logic [BankIndexWidth-1:0] victim_index;
  logic [Banks-1:0] event_grant;
  logic [BankIndexWidth-1:0] event_index;
  bank_event_t event_selected;
  logic event_selected_valid;
  logic scrub_push;
  logic scrub_push_ready;
  logic [ScrubCountWidth-1:0] scrub_count;

  // Output registers
  logic read_return_valid_d, read_return_valid_q;
  read_return_t read_return_d, read_return_q;
  logic victim_valid_d, victim_valid_q;
  victim_data_t victim_d, victim_q;
  logic snoop_return_valid_d, snoop_return_valid_q;
  snoop_return_t snoop_return_d, snoop_return_q;
  logic err_valid_d, err_valid_q;
  err_event_t err_d, err_q;

  // Select the bank from the low set index bits
  assign req_bank   = (Banks > 1) ? req_i.addr[BankIndexWidth-1:0] : '0;
  assign fill_bank  = (Banks > 1) ? fill_i.addr[BankIndexWidth-1:0] : '0;
  assign snoop_bank = (Banks > 1) ? snoop_i.addr[BankIndexWidth-1:0] : '0;

  // Translate pipeline requests
  always_comb begin
    case (req_i.kind)
      ArrayWrite: pipe_op.kind = au_data_pkg::BankWrite;
      ArrayVictim: pipe_op.kind = au_data_pkg::BankVictim;
      default: pipe_op.kind = au_data_pkg::BankRead;
    endcase
    pipe_op.scrub = (req_i.kind == ArrayRead);
    pipe_op.error = req_i.poisoned;
    pipe_op.addr  = req_i.addr;
    pipe_op.way   = req_i.way;
    pipe_op.port  = req_i.port;
    pipe_op.slot  = req_i.slot;
    pipe_op.evict = req_i.evict;
    pipe_op.mask  = req_i.mask;
    pipe_op.data  = req_i.data;
  end

  // Translate fill requests
  always_comb begin
    case (fill_i.kind)
      FillRead: fill_op.kind = au_data_pkg::BankRead;
      default:  fill_op.kind = au_data_pkg::BankWrite;
    endcase
    fill_op.scrub = 1'b0;
    fill_op.error = fill_i.error || fill_i.poison;
    fill_op.addr  = fill_i.addr;
    fill_op.way   = fill_i.way;
    fill_op.port  = fill_i.port;
    fill_op.slot  = fill_i.slot;
    fill_op.evict = '0;
    fill_op.mask  = (fill_i.kind == FillLine) ? '1 : fill_i.mask;
    fill_op.data  = fill_i.data;
  end

  // Take no request until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign bank_ready_o = active_q ? bank_pipe_ready : '0;

  // Accept a fill when its bank and its forward can both take it
  assign fill_needs_bank = (fill_i.kind != FillForward);
  assign fill_needs_forward = (fill_i.kind == FillForward) || ((fill_i.kind == FillLine) &&
                                                               fill_i.forward);
  assign fill_ready_o = active_q && (!fill_needs_bank || bank_fill_ready[fill_bank]) &&
      (!fill_needs_forward || forward_free);
  assign fill_fire = fill_valid_i && fill_ready_o;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      pipe_push[bank]  = req_valid_i && (req_bank == BankIndexWidth'(bank));
      fill_push[bank]  = fill_fire && fill_needs_bank && (fill_bank == BankIndexWidth'(bank));
      snoop_push[bank] = snoop_valid_i && (snoop_bank == BankIndexWidth'(bank));
    end
  end

  assign snoop_ready_o = active_q ? bank_snoop_ready : '0;

  // Banks
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    au_data_bank #(
        .Cfg       (Cfg),
        .QueueDepth(QueueDepth)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .pipe_push_i   (pipe_push[bank]),
        .pipe_op_i     (pipe_op),
        .pipe_ready_o  (bank_pipe_ready[bank]),
        .fill_push_i   (fill_push[bank]),
        .fill_op_i     (fill_op),
        .fill_ready_o  (bank_fill_ready[bank]),
        .snoop_push_i  (snoop_push[bank]),
        .snoop_op_i    (snoop_i),
        .snoop_ready_o (bank_snoop_ready[bank]),
        .snoop_valid_o (snoop_result_valid[bank]),
        .snoop_o       (snoop_result[bank]),
        .snoop_taken_i (snoop_taken[bank]),
        .result_valid_o(result_valid[bank]),
        .result_o      (result[bank]),
        .result_taken_i(result_taken[bank]),
        .event_valid_o (event_valid[bank]),
        .event_o       (event_data[bank]),
        .event_taken_i (event_grant[bank])
    );
  end

  // Hold forwarded fill data until it wins the return
  assign forward_free = !forward_valid_q || return_grant[ForwardInput];

  always_comb begin
    forward_valid_d = forward_valid_q && !return_grant[ForwardInput];
    forward_d = forward_q;
    if (fill_fire && fill_needs_forward) begin
      forward_valid_d = 1'b1;
      forward_d.port  = fill_i.port;
      forward_d.slot  = fill_i.slot;
      forward_d.error = fill_i.error || fill_i.poison;
      forward_d.data  = fill_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= forward_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    forward_q <= forward_d;
  end

  // Arbitrate the read return among banks and the forward
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      return_request[bank] = result_valid[bank] && !result[bank].victim;
      victim_request[bank] = result_valid[bank] && result[bank].victim;
    end
    return_request[ForwardInput] = forward_valid_q;
  end

  au_rr_arb #(
      .Inputs(ReturnInputs)
  ) u_return_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (return_request),
      .advance_i    (|return_request),
      .grant_o      (return_grant),
      .grant_index_o(return_index)
  );

  always_comb begin
    read_return_valid_d = |return_request;
    read_return_d = forward_q & {$bits(read_return_t) {return_grant[ForwardInput]}};
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      read_return_d.port |= result[bank].port & {$bits(port_id_t) {return_grant[bank]}};
      read_return_d.slot |= result[bank].slot & {$bits(slot_t) {return_grant[bank]}};
      read_return_d.error |= result[bank].error & return_grant[bank];
      read_return_d.data |= result[bank].data & {LineBits{return_grant[bank]}};
    end
  end

  // Arbitrate the victim data among banks
  au_rr_arb #(
      .Inputs(Banks)
  ) u_victim_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (victim_request),
      .advance_i    (|victim_request),
      .grant_o      (victim_grant),
      .grant_index_o(victim_index)
  );

  always_comb begin
    victim_valid_d = |victim_request;
    victim_d = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      victim_d.id |= result[bank].evict & {$bits(evict_id_t) {victim_grant[bank]}};
      victim_d.uncorrectable |= result[bank].error & victim_grant[bank];
      victim_d.data |= result[bank].data & {LineBits{victim_grant[bank]}};
    end
  end

  // Take the bank result in its grant cycle, since both outputs have no ready
  assign result_taken = return_grant[Banks-1:0] | victim_grant;

  // Register the read return and victim outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_return_valid_q <= 1'b0;
      victim_valid_q <= 1'b0;
    end else begin
      read_return_valid_q <= read_return_valid_d;
      victim_valid_q <= victim_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    read_return_q <= read_return_d;
    victim_q <= victim_d;
  end

  assign read_return_valid_o = read_return_valid_q;
  assign read_return_o = read_return_q;
  assign victim_valid_o = victim_valid_q;
  assign victim_o = victim_q;

  // Arbitrate the snoop lines among banks while the output register can load
  assign snoop_return_free = !snoop_return_valid_q || snoop_return_ready_i;
  assign snoop_return_load = (|snoop_result_valid) && snoop_return_free;

  au_rr_arb #(
      .Inputs(Banks)
  ) u_snoop_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (snoop_result_valid),
      .advance_i    (snoop_return_load),
      .grant_o      (snoop_grant),
      .grant_index_o(snoop_index)
  );

  assign snoop_taken = snoop_grant & {Banks{snoop_return_free}};

  always_comb begin
    snoop_return_d = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      snoop_return_d |= snoop_result[bank] & {$bits(snoop_return_t) {snoop_grant[bank]}};
    end
  end

  // Register the snoop return, held until the consumer takes it
  assign snoop_return_valid_d = snoop_return_load || (snoop_return_valid_q && !snoop_return_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_return_valid_q <= 1'b0;
    end else begin
      snoop_return_valid_q <= snoop_return_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_return_load) begin
      snoop_return_q <= snoop_return_d;
    end
  end

  assign snoop_return_valid_o = snoop_return_valid_q;
  assign snoop_return_o = snoop_return_q;

  // Arbitrate the error events among banks
  au_rr_arb #(
      .Inputs(Banks)
  ) u_event_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (event_valid),
      .advance_i    (|event_valid),
      .grant_o      (event_grant),
      .grant_index_o(event_index)
  );

  always_comb begin
    event_selected = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      event_selected |= event_data[bank] & {$bits(bank_event_t) {event_grant[bank]}};
    end
  end

  assign event_selected_valid = |event_valid;

  // Register the error event
  assign err_valid_d = event_selected_valid;
  assign err_d = event_selected.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_d;
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Queue scrub requests from the selected event, a cycle ahead of err_o. A
  // request that finds the queue full is dropped: the read has already
  // answered with an error and the next read of the line will ask again.
  assign scrub_push = event_selected_valid && event_selected.scrub;

  au_fifo #(
      .T    (scrub_t),
      .Depth(ScrubDepth)
  ) u_scrub_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(scrub_push),
      .push_ready_o(scrub_push_ready),
      .push_data_i ('{addr: event_selected.err.addr, way: event_selected.way}),
      .pop_valid_o (scrub_valid_o),
      .pop_ready_i (scrub_ready_i),
      .pop_data_o  (scrub_o),
      .count_o     (scrub_count)
  );

  // Assertions
  `AU_ASSERT_INIT(banks_supported, (Banks >= 1) && (Banks <= MaxBanks))
  `AU_ASSERT_KNOWN(request_valid_known, {req_valid_i, fill_valid_i, scrub_ready_i})
  `AU_ASSERT_KNOWN(output_valid_known, {read_return_valid_o, victim_valid_o, snoop_return_valid_o,
                                        scrub_valid_o, err_valid_o, bank_ready_o, fill_ready_o})
  `AU_ASSERT(snoop_return_ready_known, snoop_return_valid_o |-> !$isunknown(snoop_return_ready_i))
  `AU_ASSERT(request_to_ready_bank, req_valid_i |-> bank_ready_o[req_bank])
  `AU_ASSERT(snoop_to_ready_bank, snoop_valid_i |-> snoop_ready_o[snoop_bank])
  `AU_ASSERT_ONEHOT0(one_snoop_return, snoop_grant)
  `AU_ASSERT(snoop_load_granted, snoop_return_load |-> (|snoop_grant))
  `AU_ASSERT(snoop_taken_when_free, (|snoop_taken) |-> snoop_return_free)
  `AU_ASSERT(snoop_return_not_overwritten,
             (snoop_return_valid_o && !snoop_return_ready_i) |-> !snoop_return_load)
  `AU_ASSERT_STABLE_VALID(snoop_return_stable, snoop_return_valid_o, snoop_return_ready_i,
                          snoop_return_o)
  `AU_ASSERT(request_kind_legal, req_valid_i |-> (req_i.kind != array_kind_e'(2'd3)))
  `AU_ASSERT_STABLE_VALID(fill_stable, fill_valid_i, fill_ready_o, fill_i)
  `AU_ASSERT_ONEHOT0(one_read_return, return_grant)
  `AU_ASSERT_ONEHOT0(one_victim, victim_grant)
  `AU_ASSERT_ONEHOT0(one_event, event_grant)
  `AU_ASSERT(return_granted, read_return_valid_d |-> (|return_grant))
  `AU_ASSERT(victim_granted, victim_valid_d |-> (|victim_grant))
  `AU_ASSERT(event_granted, err_valid_d |-> (|event_grant))
  `AU_ASSERT(return_registered, read_return_valid_o == $past(|return_grant))
  `AU_ASSERT(victim_registered, victim_valid_o == $past(|victim_grant))
  `AU_ASSERT(event_registered, err_valid_o == $past(|event_grant))
  `AU_ASSERT(return_and_victim_apart, (return_grant[Banks-1:0] & victim_grant) == '0)
  `AU_ASSERT(scrub_count_in_range, scrub_count <= ScrubCountWidth'(ScrubDepth))
  `AU_COVER(scrub_dropped, scrub_push && !scrub_push_ready)
  `AU_COVER(snoop_return_held,
            snoop_return_valid_o && !snoop_return_ready_i && (|snoop_result_valid))
  `AU_COVER(fill_held_by_forward, fill_valid_i && fill_needs_forward && !forward_free)

endmodule
