// Behavioral device-memory home for the self-test builds

module au_tb_dm_standin
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_tb_dm_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // M2S request
    input  logic     m2s_req_valid_i,
    input  m2s_req_t m2s_req_i,
    output logic     m2s_req_credit_o,

    // M2S request with data
    input  logic     m2s_rwd_valid_i,
    input  m2s_rwd_t m2s_rwd_i,
    output logic     m2s_rwd_credit_o,

    // S2M responses
    output logic     s2m_ndr_valid_o,
    output s2m_ndr_t s2m_ndr_o,
    input  logic     s2m_ndr_credit_i,
    output logic     s2m_drs_valid_o,
    output s2m_drs_t s2m_drs_o,
    input  logic     s2m_drs_credit_i,

    // Host-path memory master
    au_tb_axi_if bus
);


  localparam int unsigned Bytes = Cfg.MemDataWidth / 8;
  localparam int unsigned Beats = LineBytes / Bytes;

  typedef enum int {
    Idle,
    ReadAddr,
    ReadData,
    WriteAddr,
    WriteData,
    WriteResp,
    Answer
  } state_e;

  // One M2S message in arrival order
  typedef struct {
    bit         write;
    int         opcode;
    mem_tag_t   tag;
    line_addr_t addr;
    bit         poison;
    line_mask_t mask;
    line_data_t data;
  } job_t;

  job_t jobs[$];
  job_t job;
  state_e state;
  int beat;
  bit aw_done;
  bit error;
  line_data_t read_data;
  int unsigned ndr_credits;
  int unsigned drs_credits;
  int unsigned req_due;
  int unsigned rwd_due;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs.delete();
      state <= Idle;
      m2s_req_credit_o <= 1'b0;
      m2s_rwd_credit_o <= 1'b0;
      s2m_ndr_valid_o <= 1'b0;
      s2m_drs_valid_o <= 1'b0;
      s2m_ndr_o <= '0;
      s2m_drs_o <= '0;
      bus.awvalid <= 1'b0;
      bus.wvalid <= 1'b0;
      bus.arvalid <= 1'b0;
      bus.bready <= 1'b0;
      bus.rready <= 1'b0;
      bus.awuser <= 1'b0;
      bus.wuser <= 1'b0;
      ndr_credits <= 0;
      drs_credits <= 0;
      req_due <= Cfg.M2sReqCredits;
      rwd_due <= Cfg.M2sRwdCredits;
    end else begin
      automatic int unsigned ndr_held = ndr_credits + 32'(s2m_ndr_credit_i);
      automatic int unsigned drs_held = drs_credits + 32'(s2m_drs_credit_i);
      automatic int unsigned req_d = req_due;
      automatic int unsigned rwd_d = rwd_due;

      // Take messages
      if (m2s_req_valid_i) begin
        job_t next;
        next.write = 1'b0;
        next.opcode = int'(m2s_req_i.opcode);
        next.tag = m2s_req_i.tag;
        next.addr = m2s_req_i.addr;
        next.poison = 1'b0;
        next.mask = '0;
        next.data = '0;
        jobs.push_back(next);
        req_d++;
      end
      if (m2s_rwd_valid_i) begin
        job_t next;
        next.write = 1'b1;
        next.opcode = int'(m2s_rwd_i.opcode);
        next.tag = m2s_rwd_i.tag;
        next.addr = m2s_rwd_i.addr;
        next.poison = m2s_rwd_i.poison;
        next.mask = m2s_rwd_i.mask;
        next.data = m2s_rwd_i.data;
        jobs.push_back(next);
        rwd_d++;
      end
      m2s_req_credit_o <= req_d != 0;
      m2s_rwd_credit_o <= rwd_d != 0;
      if (req_d != 0) req_d--;
      if (rwd_d != 0) rwd_d--;

      s2m_ndr_valid_o <= 1'b0;
      s2m_drs_valid_o <= 1'b0;
      bus.bready <= 1'b1;
      bus.rready <= 1'b1;

      // Perform one request at a time at memory
      case (state)
        Idle: begin
          if (jobs.size() != 0) begin
            automatic longint unsigned addr;
            job  = jobs.pop_front();
            addr = longint'(au_dm_map(longint'(job.addr))) << 6;
            beat <= 0;
            error <= 1'b0;
            aw_done <= 1'b0;
            if (!job.write && job.opcode == int'(MemInv)) begin
              state <= Answer;
            end else if (!job.write) begin
              bus.arvalid <= 1'b1;
              bus.araddr <= addr;
              bus.arid <= 8'h01;
              bus.arlen <= 8'(Beats - 1);
              bus.arsize <= 3'($clog2(Bytes));
              bus.arburst <= 2'b01;
              state <= ReadAddr;
            end else begin
              bus.awvalid <= 1'b1;
              bus.awaddr <= addr;
              bus.awid <= 8'h02;
              bus.awlen <= 8'(Beats - 1);
              bus.awsize <= 3'($clog2(Bytes));
              bus.awburst <= 2'b01;
              bus.awuser <= job.poison;
              state <= WriteAddr;
            end
          end
        end
        ReadAddr: begin
          if (bus.arready) begin
            bus.arvalid <= 1'b0;
            state <= ReadData;
          end
        end
        ReadData: begin
          if (bus.rvalid) begin
            read_data[8*Bytes*beat+:8*Bytes] <= bus.rdata[8*Bytes-1:0];
            if (bus.rresp != 2'b00 || bus.ruser) error <= 1'b1;
            beat <= beat + 1;
            if (bus.rlast) state <= Answer;
          end
        end
        WriteAddr: begin
          if (bus.awready) begin
            bus.awvalid <= 1'b0;
            bus.wvalid <= 1'b1;
            bus.wdata <= 512'(job.data[0+:8*Bytes]);
            bus.wstrb <= 64'(job.mask[0+:Bytes]);
            bus.wlast <= Beats == 1;
            bus.wuser <= job.poison;
            state <= WriteData;
          end
        end
        WriteData: begin
          if (bus.wready) begin
            if (beat == Beats - 1) begin
              bus.wvalid <= 1'b0;
              state <= WriteResp;
            end else begin
              bus.wdata <= 512'(job.data[8*Bytes*(beat+1)+:8*Bytes]);
              bus.wstrb <= 64'(job.mask[Bytes*(beat+1)+:Bytes]);
              bus.wlast <= beat + 1 == Beats - 1;
            end
            beat <= beat + 1;
          end
        end
        WriteResp: begin
          if (bus.bvalid) state <= Answer;
        end
        default: begin
          if (job.write || job.opcode == int'(MemInv)) begin
            if (ndr_held != 0) begin
              s2m_ndr_valid_o <= 1'b1;
              s2m_ndr_o.opcode <= Cmp;
              s2m_ndr_o.tag <= job.tag;
              ndr_held--;
              state <= Idle;
            end
          end else if (drs_held != 0) begin
            s2m_drs_valid_o <= 1'b1;
            s2m_drs_o.tag <= job.tag;
            s2m_drs_o.poison <= error;
            s2m_drs_o.data <= read_data;
            drs_held--;
            state <= Idle;
          end
        end
      endcase

      ndr_credits <= ndr_held;
      drs_credits <= drs_held;
      req_due <= req_d;
      rwd_due <= rwd_d;
    end
  end

endmodule
