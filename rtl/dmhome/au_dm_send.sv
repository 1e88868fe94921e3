// Device-memory home S2M send

`include "au_assert.svh"

module au_dm_send
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mem_pkg::*;
  import au_dm_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned TxCountWidth = $clog2(Cfg.TxMaxCredits + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Second issue stage, with the tag and poison of its tracker
    input  logic          second_valid_i,
    input  logic          second_drs_i,
    input  logic          second_ndr_i,
    input  track_action_e second_action_i,
    input  line_data_t    second_data_i,
    input  mem_tag_t      second_tag_i,
    input  logic          second_poison_i,
    output logic          drs_ready_o,
    output logic          ndr_ready_o,

    // Memory answers, with the tags of their trackers. An answer that the
    // S2M queue cannot take stays with its tracker, a read's data in the
    // line RAM while its write port is free.
    input  logic        mem_rd_rsp_valid_i,
    output logic        mem_rd_rsp_ready_o,
    input  mem_rd_rsp_t mem_rd_rsp_i,
    input  mem_tag_t    rd_tag_i,
    input  logic        ram_free_i,
    input  logic        mem_wr_rsp_valid_i,
    output logic        mem_wr_rsp_ready_o,
    input  mem_tag_t    wr_tag_i,
    output logic        rd_rsp_fire_o,
    output logic        rd_rsp_direct_o,
    output logic        wr_rsp_fire_o,
    output logic        wr_rsp_direct_o,

    // S2M channels
    output logic     s2m_ndr_valid_o,
    output s2m_ndr_t s2m_ndr_o,
    input  logic     s2m_ndr_credit_i,
    output logic     s2m_drs_valid_o,
    output s2m_drs_t s2m_drs_o,
    input  logic     s2m_drs_credit_i,

    // Credits held beyond the messages already queued
    output logic [TxCountWidth-1:0] drs_spare_o,
    output logic [TxCountWidth-1:0] ndr_spare_o
);

  logic drs_push_valid;
  s2m_drs_t drs_push;
  logic drs_head_valid;
  logic drs_send;
  logic [TxCountWidth-1:0] drs_credits;
  logic ndr_push_valid;
  s2m_ndr_t ndr_push;
  logic ndr_head_valid;
  logic ndr_send;
  logic [TxCountWidth-1:0] ndr_credits;
  logic [1:0] drs_count;
  logic [1:0] ndr_count;

  // Let the issue stage go ahead of answers from memory. Take every write
  // answer and every read answer that finds room, so that the host-path
  // master never holds a B or a read slot for a starved S2M channel.
  assign rd_rsp_direct_o = drs_ready_o && !(second_valid_i && second_drs_i);
  assign mem_rd_rsp_ready_o = rd_rsp_direct_o || ram_free_i;
  assign rd_rsp_fire_o = mem_rd_rsp_valid_i && mem_rd_rsp_ready_o;
  assign wr_rsp_direct_o = ndr_ready_o && !(second_valid_i && second_ndr_i);
  assign mem_wr_rsp_ready_o = 1'b1;
  assign wr_rsp_fire_o = mem_wr_rsp_valid_i;

  always_comb begin
    drs_push_valid = 1'b0;
    drs_push = '0;
    if (second_valid_i && second_drs_i && drs_ready_o) begin
      drs_push_valid = 1'b1;
      drs_push.tag = second_tag_i;
      drs_push.poison = (second_action_i == ActionDrsPoison) || second_poison_i;
      drs_push.data = (second_action_i == ActionDrsPoison) ? '0 : second_data_i;
    end else if (rd_rsp_fire_o && rd_rsp_direct_o) begin
      drs_push_valid = 1'b1;
      drs_push.tag = rd_tag_i;
      drs_push.poison = mem_rd_rsp_i.poison || mem_rd_rsp_i.error;
      drs_push.data = mem_rd_rsp_i.data;
    end
  end

  always_comb begin
    ndr_push_valid = 1'b0;
    ndr_push = '0;
    ndr_push.opcode = Cmp;
    if (second_valid_i && second_ndr_i && ndr_ready_o) begin
      ndr_push_valid = 1'b1;
      ndr_push.tag   = second_tag_i;
    end else if (wr_rsp_fire_o && wr_rsp_direct_o) begin
      ndr_push_valid = 1'b1;
      ndr_push.tag   = wr_tag_i;
    end
  end

  // Response queues
  au_fifo #(
      .T    (s2m_drs_t),
      .Depth(2)
  ) u_drs_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(drs_push_valid),
      .push_ready_o(drs_ready_o),
      .push_data_i (drs_push),
      .pop_valid_o (drs_head_valid),
      .pop_ready_i (drs_send),
      .pop_data_o  (s2m_drs_o),
      .count_o     (drs_count)
  );

  au_fifo #(
      .T    (s2m_ndr_t),
      .Depth(2)
  ) u_ndr_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ndr_push_valid),
      .push_ready_o(ndr_ready_o),
      .push_data_i (ndr_push),
      .pop_valid_o (ndr_head_valid),
      .pop_ready_i (ndr_send),
      .pop_data_o  (s2m_ndr_o),
      .count_o     (ndr_count)
  );

  // Send on S2M while credits last
  au_credit_tx #(
      .MaxCredits(Cfg.TxMaxCredits),
      .Lanes     (1)
  ) u_drs_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_return_i(s2m_drs_credit_i),
      .consume_i      (drs_send),
      .available_o    (drs_credits)
  );

  au_credit_tx #(
      .MaxCredits(Cfg.TxMaxCredits),
      .Lanes     (1)
  ) u_ndr_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_return_i(s2m_ndr_credit_i),
      .consume_i      (ndr_send),
      .available_o    (ndr_credits)
  );

  assign drs_send = drs_head_valid && (drs_credits != '0);
  assign ndr_send = ndr_head_valid && (ndr_credits != '0);
  assign s2m_drs_valid_o = drs_send;
  assign s2m_ndr_valid_o = ndr_send;

  // Spare credits for the intake's tracker shares
  assign drs_spare_o = (drs_credits > TxCountWidth'(drs_count)) ?
      drs_credits - TxCountWidth'(drs_count) : '0;
  assign ndr_spare_o = (ndr_credits > TxCountWidth'(ndr_count)) ?
      ndr_credits - TxCountWidth'(ndr_count) : '0;

  // Assertions
  `AU_ASSERT_KNOWN(control_known, {mem_rd_rsp_valid_i, mem_wr_rsp_valid_i, s2m_drs_valid_o,
                                   s2m_ndr_valid_o})
  `AU_ASSERT(drs_push_room, drs_push_valid |-> drs_ready_o)
  `AU_ASSERT(ndr_push_room, ndr_push_valid |-> ndr_ready_o)
  `AU_ASSERT(write_answer_taken, mem_wr_rsp_ready_o)
  `AU_ASSERT(read_answer_taken, (mem_rd_rsp_valid_i && ram_free_i) |-> mem_rd_rsp_ready_o)

endmodule
