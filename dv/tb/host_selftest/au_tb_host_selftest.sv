// Channel model self-test with a scripted device

module au_tb_host_selftest;
  import au_pkg::*;
  import au_cxl_pkg::*;

  localparam int unsigned ReqLanes = 2;
  localparam int unsigned RspLanes = 2;
  localparam int unsigned Rtt = 180;
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned DeviceReadyCycles = 30;
  localparam int unsigned TxMaxCredits = 64;
  localparam int unsigned WatchdogCycles = 200000;

  import "DPI-C" function int au_host_outstanding();
  import "DPI-C" function int au_host_errors();
  import "DPI-C" function int au_host_final_check();
  import "DPI-C" function void au_host_read_line(
    input longint unsigned line_addr,
    output bit [LineBits-1:0] data
  );
  import "DPI-C" function void au_host_peer_write(input longint unsigned line_addr);
  import "DPI-C" function int au_host_peer_log_pop(
    output longint unsigned line_addr,
    output bit [LineBits-1:0] data,
    output longint unsigned cycle
  );
  import "DPI-C" function void au_host_inject_poison(input longint unsigned line_addr);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Channels
  logic [ReqLanes-1:0] d2h_req_valid;
  d2h_req_t [ReqLanes-1:0] d2h_req;
  logic [ReqLanes-1:0] d2h_req_credit;
  logic d2h_rsp_valid;
  d2h_rsp_t d2h_rsp;
  logic d2h_rsp_credit;
  logic d2h_data_valid;
  d2h_data_t d2h_data;
  logic d2h_data_credit;
  logic h2d_req_valid;
  h2d_req_t h2d_req;
  logic h2d_req_credit;
  logic [RspLanes-1:0] h2d_rsp_valid;
  h2d_rsp_t [RspLanes-1:0] h2d_rsp;
  logic [RspLanes-1:0] h2d_rsp_credit;
  logic h2d_data_valid;
  h2d_data_t h2d_data;
  logic h2d_data_credit;
  logic m2s_req_valid;
  m2s_req_t m2s_req;
  logic m2s_rwd_valid;
  m2s_rwd_t m2s_rwd;
  logic s2m_ndr_credit;
  logic s2m_drs_credit;

  au_tb_cxl #(
      .Cfg(AuCfgLarge),
      .RttDefault(Rtt)
  ) u_cxl (
      .clk_i(clk),
      .rst_ni(rst_n),
      .d2h_req_valid_i(d2h_req_valid),
      .d2h_req_i(d2h_req),
      .d2h_req_credit_o(d2h_req_credit),
      .d2h_rsp_valid_i(d2h_rsp_valid),
      .d2h_rsp_i(d2h_rsp),
      .d2h_rsp_credit_o(d2h_rsp_credit),
      .d2h_data_valid_i(d2h_data_valid),
      .d2h_data_i(d2h_data),
      .d2h_data_credit_o(d2h_data_credit),
      .h2d_req_valid_o(h2d_req_valid),
      .h2d_req_o(h2d_req),
      .h2d_req_credit_i(h2d_req_credit),
      .h2d_rsp_valid_o(h2d_rsp_valid),
      .h2d_rsp_o(h2d_rsp),
      .h2d_rsp_credit_i(h2d_rsp_credit),
      .h2d_data_valid_o(h2d_data_valid),
      .h2d_data_o(h2d_data),
      .h2d_data_credit_i(h2d_data_credit),
      .m2s_req_valid_o(m2s_req_valid),
      .m2s_req_o(m2s_req),
      .m2s_req_credit_i(1'b0),
      .m2s_rwd_valid_o(m2s_rwd_valid),
      .m2s_rwd_o(m2s_rwd),
      .m2s_rwd_credit_i(1'b0),
      .s2m_ndr_valid_i(1'b0),
      .s2m_ndr_i('0),
      .s2m_ndr_credit_o(s2m_ndr_credit),
      .s2m_drs_valid_i(1'b0),
      .s2m_drs_i('0),
      .s2m_drs_credit_o(s2m_drs_credit)
  );

  // Scripted device state
  longint unsigned cyc = 0;
  int device_errors = 0;
  int unsigned req_credits;
  int unsigned rsp_credits;
  int unsigned data_credits;
  int unsigned h2d_req_room;
  int unsigned h2d_rsp_room;
  int unsigned h2d_data_room;
  int unsigned h2d_req_due;
  int unsigned h2d_rsp_due;
  int unsigned h2d_data_due;
  int unsigned ready_wait;
  int unsigned both_req_lanes;
  int unsigned both_rsp_lanes;
  d2h_req_t req_q[$];
  d2h_rsp_t rsp_q[$];
  d2h_data_t data_q[$];
  longint unsigned sent_at[int];
  longint unsigned go_at[int];
  h2d_rsp_t go_msg[int];
  longint unsigned data_at[int];
  h2d_data_t data_msg[int];
  h2d_req_t snoop_q[$];

  function automatic void device_error(string message);
    device_errors++;
    $display("device: ERROR at cycle %0d: %s", cyc, message);
  endfunction

  // Initial host image, written independently of the C model
  function automatic logic [63:0] splitmix64(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic line_data_t init_line(longint unsigned line_addr);
    line_data_t data;
    for (int w = 0; w < WordsPerLine; w++) begin
      data[w*WordBits+:WordBits] = splitmix64((line_addr << 3) | 64'(w));
    end
    return data;
  endfunction

  always @(posedge clk) cyc <= cyc + 1;

  // Device channel logic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2h_req_valid <= '0;
      d2h_req <= '0;
      d2h_rsp_valid <= 1'b0;
      d2h_rsp <= '0;
      d2h_data_valid <= 1'b0;
      d2h_data <= '0;
      h2d_req_credit <= 1'b0;
      h2d_rsp_credit <= '0;
      h2d_data_credit <= 1'b0;
      req_credits = 0;
      rsp_credits = 0;
      data_credits = 0;
      h2d_req_room = 0;
      h2d_rsp_room = 0;
      h2d_data_room = 0;
      h2d_req_due = 8;
      h2d_rsp_due = 16;
      h2d_data_due = 16;
      ready_wait = DeviceReadyCycles;
      req_q.delete();
      rsp_q.delete();
      data_q.delete();
      sent_at.delete();
      go_at.delete();
      go_msg.delete();
      data_at.delete();
      data_msg.delete();
      snoop_q.delete();
    end else begin
      logic [RspLanes-1:0] rsp_credit;
      int cqid;
      d2h_req_t msg;

      // Collect credits for the D2H channels
      req_credits += $countones(d2h_req_credit);
      rsp_credits += 32'(d2h_rsp_credit);
      data_credits += 32'(d2h_data_credit);
      if (req_credits > TxMaxCredits || rsp_credits > TxMaxCredits ||
          data_credits > TxMaxCredits) begin
        device_error("more credits than the specification's maximum");
      end

      // Receive H2D messages; each frees its buffer slot at once
      for (int lane = 0; lane < RspLanes; lane++) begin
        if (h2d_rsp_valid[lane]) begin
          cqid = int'(h2d_rsp[lane].cqid);
          if (lane > 0 && !h2d_rsp_valid[0]) device_error("H2D response on lane 1 alone");
          if (h2d_rsp_room == 0) device_error("H2D response without a credit");
          else h2d_rsp_room--;
          h2d_rsp_due++;
          if (!sent_at.exists(cqid)) device_error($sformatf("GO for unused CQID %0d", cqid));
          if (go_at.exists(cqid)) device_error($sformatf("second GO for CQID %0d", cqid));
          go_at[cqid]  = cyc;
          go_msg[cqid] = h2d_rsp[lane];
        end
      end
      if (&h2d_rsp_valid) both_rsp_lanes++;
      if (h2d_data_valid) begin
        cqid = int'(h2d_data.cqid);
        if (h2d_data_room == 0) device_error("H2D data without a credit");
        else h2d_data_room--;
        h2d_data_due++;
        if (!sent_at.exists(cqid)) device_error($sformatf("data for unused CQID %0d", cqid));
        if (data_at.exists(cqid)) device_error($sformatf("second data for CQID %0d", cqid));
        data_at[cqid]  = cyc;
        data_msg[cqid] = h2d_data;
      end
      if (h2d_req_valid) begin
        if (h2d_req_room == 0) device_error("H2D request without a credit");
        else h2d_req_room--;
        h2d_req_due++;
        snoop_q.push_back(h2d_req);
      end

      // Return H2D credits once ready
      rsp_credit = '0;
      h2d_req_credit  <= 1'b0;
      h2d_data_credit <= 1'b0;
      if (ready_wait != 0) begin
        ready_wait--;
      end else begin
        for (int lane = 0; lane < RspLanes && h2d_rsp_due != 0; lane++) begin
          rsp_credit[lane] = 1'b1;
          h2d_rsp_due--;
          h2d_rsp_room++;
        end
        if (h2d_req_due != 0) begin
          h2d_req_credit <= 1'b1;
          h2d_req_due--;
          h2d_req_room++;
        end
        if (h2d_data_due != 0) begin
          h2d_data_credit <= 1'b1;
          h2d_data_due--;
          h2d_data_room++;
        end
      end
      h2d_rsp_credit <= rsp_credit;

      // Send queued D2H messages while credits last
      d2h_req_valid  <= '0;
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (req_q.size() != 0 && req_credits != 0) begin
          msg = req_q.pop_front();
          d2h_req_valid[lane] <= 1'b1;
          d2h_req[lane] <= msg;
          sent_at[int'(msg.cqid)] = cyc + 1;
          req_credits--;
          if (lane == 1) both_req_lanes++;
        end
      end
      d2h_rsp_valid <= 1'b0;
      if (rsp_q.size() != 0 && rsp_credits != 0) begin
        d2h_rsp_valid <= 1'b1;
        d2h_rsp <= rsp_q.pop_front();
        rsp_credits--;
      end
      d2h_data_valid <= 1'b0;
      if (data_q.size() != 0 && data_credits != 0) begin
        d2h_data_valid <= 1'b1;
        d2h_data <= data_q.pop_front();
        data_credits--;
      end
    end
  end

  // Stimulus helpers
  task automatic send_req(d2h_req_opcode_e opcode, int cqid, longint unsigned line_addr);
    d2h_req_t msg;
    msg.opcode = opcode;
    msg.cqid   = cqid_t'(cqid);
    msg.addr   = line_addr_t'(line_addr);
    sent_at.delete(cqid);
    go_at.delete(cqid);
    data_at.delete(cqid);
    req_q.push_back(msg);
  endtask

  task automatic send_data(int uqid, logic bogus, line_data_t data);
    d2h_data_t msg;
    msg.uqid   = uqid_t'(uqid);
    msg.bogus  = bogus;
    msg.poison = 1'b0;
    msg.data   = data;
    data_q.push_back(msg);
  endtask

  task automatic send_rsp(d2h_rsp_opcode_e opcode, int uqid);
    d2h_rsp_t msg;
    msg.opcode = opcode;
    msg.uqid   = uqid_t'(uqid);
    rsp_q.push_back(msg);
  endtask

  // Wait for the GO (and data if asked) of a CQID; returns 0 on time-out
  task automatic wait_answer(int cqid, bit want_data, int unsigned limit, output bit ok);
    ok = 1'b0;
    for (int unsigned c = 0; c < limit; c++) begin
      @(posedge clk);
      if (go_at.exists(cqid) && (!want_data || data_at.exists(cqid))) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  int passed = 0;
  int failed = 0;
  int step_errors;
  string step_name;

  task automatic step_begin(string name);
    step_name   = name;
    step_errors = device_errors + au_host_errors();
    $display("test %s", name);
  endtask

  task automatic step_check(bit condition, string message);
    if (!condition) begin
      device_error({step_name, ": ", message});
    end
  endtask

  task automatic step_end();
    if (device_errors + au_host_errors() == step_errors) begin
      passed++;
      $display("pass %s", step_name);
    end else begin
      failed++;
      $display("FAIL %s", step_name);
    end
  endtask

  task automatic core_reset();
    rst_n <= 1'b0;
    wait_cycles(ResetCycles);
    rst_n <= 1'b1;
    for (int c = 0; c < 100 && req_credits == 0; c++) @(posedge clk);
  endtask

  // Directed steps
  task automatic test_fill_data();
    bit ok;
    step_begin("fill_data");
    send_req(D2hRdShared, 1, 'h1000);
    wait_answer(1, 1'b1, 2000, ok);
    step_check(ok, "no GO and data");
    if (ok) begin
      step_check(go_msg[1].opcode == H2dGo && go_msg[1].state == StateE, "not GO-E");
      step_check(data_msg[1].data == init_line('h1000), "fill data differs from the image");
      step_check(!data_msg[1].poison, "fill poisoned");
    end
    step_end();
  endtask

  task automatic test_round_trip();
    bit ok;
    longint unsigned sum = 0;
    int go_first = 0;
    int data_first = 0;
    real mean;
    int unsigned rtt = Rtt;
    void'($value$plusargs("rtt=%d", rtt));
    step_begin("round_trip");
    // Send pairs at two thirds of a line per cycle, below the data channel's rate
    for (int i = 0; i < 600; i += 2) begin
      send_req(D2hRdCurr, 100 + i, 'h20000 + 64'(i) * 37);
      send_req(D2hRdCurr, 101 + i, 'h20000 + 64'(i + 1) * 37);
      wait_cycles(3);
    end
    for (int i = 0; i < 600; i++) begin
      wait_answer(100 + i, 1'b1, 3000, ok);
      step_check(ok, $sformatf("CQID %0d not answered", 100 + i));
      if (!ok) break;
      sum += (go_at[100+i] > data_at[100+i] ? go_at[100+i] : data_at[100+i]) - sent_at[100+i];
      if (go_at[100+i] < data_at[100+i]) go_first++;
      if (data_at[100+i] < go_at[100+i]) data_first++;
    end
    mean = real'(sum) / 600.0;
    $display("  mean round trip %0.1f cycles (target %0d), GO first %0d, data first %0d", mean,
             rtt, go_first, data_first);
    step_check(mean > real'(rtt) - 4.0 && mean < real'(rtt) + 4.0, "mean round trip off");
    step_check(go_first > 100 && data_first > 100, "GO and data order not mixed");
    step_check(both_req_lanes > 0, "D2H request lane 1 never used");
    step_check(both_rsp_lanes > 0, "H2D response lane 1 never used");
    step_end();
  endtask

  task automatic test_write_back();
    bit ok;
    line_data_t value;
    line_data_t image;
    step_begin("write_back");
    send_req(D2hRdOwn, 2, 'h3000);
    wait_answer(2, 1'b1, 2000, ok);
    step_check(ok, "no answer to RdOwn");
    send_req(D2hDirtyEvict, 3, 'h3000);
    wait_answer(3, 1'b0, 2000, ok);
    step_check(ok && go_msg[3].opcode == H2dGoWritePull, "DirtyEvict not pulled");
    value = {16{32'hC0DE_0001}};
    send_data(int'(go_msg[3].uqid), 1'b0, value);
    wait_cycles(10);
    au_host_read_line('h3000, image);
    step_check(image == value, "write-back not in the host image");
    step_check(au_host_outstanding() == 0, "transactions left");
    step_end();
  endtask

  task automatic test_snoop();
    bit ok;
    h2d_req_t snoop;
    line_data_t value;
    line_data_t logged;
    line_data_t image;
    longint unsigned line_addr;
    longint unsigned at;
    step_begin("snoop");
    send_req(D2hRdOwn, 4, 'h4000);
    wait_answer(4, 1'b1, 2000, ok);
    step_check(ok, "no answer to RdOwn");
    au_host_peer_write('h4000);
    for (int c = 0; c < 100 && snoop_q.size() == 0; c++) @(posedge clk);
    step_check(snoop_q.size() == 1, "no snoop");
    if (snoop_q.size() != 0) begin
      snoop = snoop_q.pop_front();
      step_check(snoop.opcode == SnpInv && snoop.addr == line_addr_t'('h4000), "wrong snoop");
      value = {16{32'h5A5A_0004}};
      send_data(int'(snoop.uqid), 1'b0, value);
      send_rsp(RspIFwdM, int'(snoop.uqid));
      wait_cycles(10);
      step_check(au_host_peer_log_pop(line_addr, logged, at) == 1 && line_addr == 'h4000,
                 "peer write not logged");
      au_host_read_line('h4000, image);
      step_check(image == logged, "peer write not in the host image");
    end
    step_check(au_host_outstanding() == 0, "transactions left");
    step_end();
  endtask

  task automatic test_poison();
    bit ok;
    step_begin("poison");
    au_host_inject_poison('h5000);
    send_req(D2hRdCurr, 5, 'h5000);
    wait_answer(5, 1'b1, 2000, ok);
    step_check(ok && data_msg[5].poison, "fill not poisoned");
    step_end();
  endtask

  task automatic test_starve_h2d_data();
    bit ok;
    int gos = 0;
    int datas = 0;
    int unsigned rtt = Rtt;
    void'($value$plusargs("rtt=%d", rtt));
    step_begin("starve_h2d_data");
    u_cxl.set_starve("h2d_data", u_cxl.cycles() + 1, 800);
    for (int i = 0; i < 20; i++) send_req(D2hRdCurr, 700 + i, 'h30000 + 64'(i));
    wait_cycles(rtt + 100);
    for (int i = 0; i < 20; i++) begin
      if (go_at.exists(700 + i)) gos++;
      if (data_at.exists(700 + i)) datas++;
    end
    $display("  after %0d cycles: %0d GOs, %0d data", rtt + 100, gos, datas);
    step_check(gos == 20 && datas == 0, "starved data channel not isolated");
    for (int i = 0; i < 20; i++) begin
      wait_answer(700 + i, 1'b1, 2000, ok);
      step_check(ok, "data not delivered after the window");
    end
    step_end();
  endtask

  task automatic test_starve_d2h_req();
    bit ok;
    int gos = 0;
    step_begin("starve_d2h_req");
    u_cxl.set_starve("d2h_req", u_cxl.cycles() + 1, 500);
    for (int i = 0; i < 40; i++) send_req(D2hRdCurr, 800 + i, 'h40000 + 64'(i));
    wait_cycles(450);
    for (int i = 0; i < 40; i++) if (go_at.exists(800 + i)) gos++;
    step_check(gos == 0, "requests passed a starved channel");
    step_check(req_q.size() >= 8, "credits not withheld");
    for (int i = 0; i < 40; i++) begin
      wait_answer(800 + i, 1'b1, 3000, ok);
      step_check(ok, "request not answered after the window");
    end
    step_end();
  endtask

  task automatic test_reset_mid_traffic();
    bit ok;
    step_begin("reset_mid_traffic");
    for (int i = 0; i < 50; i++) send_req(D2hRdShared, 900 + i, 'h50000 + 64'(i));
    wait_cycles(100);
    step_check(au_host_outstanding() != 0, "nothing in flight before reset");
    core_reset();
    step_check(au_host_outstanding() == 0, "transactions survived the reset");
    step_check(req_credits != 0, "no credits after reset");
    send_req(D2hRdShared, 900, 'h50000);
    wait_answer(900, 1'b1, 2000, ok);
    step_check(ok, "no answer after reset");
    if (ok) step_check(data_msg[900].data == init_line('h50000), "stale data after reset");
    wait_cycles(400);
    step_check(go_at.num() == 1, "GO of a request from before the reset");
    step_end();
  endtask

  task automatic test_final();
    step_begin("final_check");
    step_check(au_host_final_check() == 0, "host model final check failed");
    step_end();
  endtask

  // Watchdog
  initial begin
    wait_cycles(WatchdogCycles);
    $display("watchdog: no progress after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    wait_cycles(ResetCycles);
    rst_n <= 1'b1;
    for (int c = 0; c < 100 && req_credits == 0; c++) @(posedge clk);
    test_fill_data();
    test_round_trip();
    test_write_back();
    test_snoop();
    test_poison();
    test_starve_h2d_data();
    test_starve_d2h_req();
    test_reset_mid_traffic();
    test_final();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
