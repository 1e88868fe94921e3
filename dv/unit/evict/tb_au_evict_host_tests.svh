// Directed and random tests of the eviction buffer and host agent

// Check that every granted D2H credit was used by exactly the expected messages
function automatic void expect_credits_spent(string what);
  check(req_credits_held == 0 && req_credit_budget == 0, $sformatf(
        "%s: %0d D2H request credits left unused", what, req_credits_held));
  check(data_credits_held == 0 && data_credit_budget == 0, $sformatf(
        "%s: %0d D2H data credits left unused", what, data_credits_held));
  check(rsp_credits_held == 0 && rsp_credit_budget == 0, $sformatf(
        "%s: %0d D2H response credits left unused", what, rsp_credits_held));
endfunction

// Pop the next request and check its opcode, line and CQID class
task automatic take_req(d2h_req_opcode_e opcode, line_addr_t addr, cqid_class_e cls,
                        output req_seen_t seen);
  wait_req(1, opcode.name());
  seen = req_log.pop_front();
  check(seen.req.opcode == opcode, $sformatf(
        "request opcode %s, expected %s", seen.req.opcode.name(), opcode.name()));
  check(seen.req.addr == addr, $sformatf(
        "%s for line %0h, expected %0h", opcode.name(), seen.req.addr, addr));
  check(seen.req.cqid[CqidWidth-1-:2] == cls, $sformatf(
        "%s CQID class %0d, expected %0d", opcode.name(), seen.req.cqid[CqidWidth-1-:2], cls));
endtask

task automatic take_release(line_addr_t addr, string what);
  wait_release(1, what);
  check(release_log.pop_front() == addr, {"released the wrong line: ", what});
endtask

task automatic take_data(uqid_t uqid, line_data_t data, bit poison, string what);
  d2h_data_t seen;
  wait_data(1, what);
  seen = data_log.pop_front();
  void'(data_cycle_log.pop_front());
  check(seen.uqid == uqid, $sformatf("%s: data UQID %0h, expected %0h", what, seen.uqid, uqid));
  check(seen.data == data, {what, ": wrong data"});
  check(seen.poison == poison, $sformatf("%s: poison %0b, expected %0b", what, seen.poison, poison
        ));
  check(!seen.bogus, {what, ": data marked bogus"});
endtask

task automatic test_initial_credits();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  progress("initial credits, and requests held while no credit was granted");
  wait_cycles(20);
  check(h2d_req_credit_total == 0 && h2d_rsp_credit_total == 0 && h2d_data_credit_total == 0,
        "credits returned before the reset sequencer finished");
  init_done = 1'b1;
  request   = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  do_alloc(request, id);
  wait_cycles(60);
  check(h2d_req_credit_total == int'(Cfg.H2dReqCredits), $sformatf(
        "H2D request initial credits %0d", h2d_req_credit_total));
  check(h2d_rsp_credit_total == int'(Cfg.H2dRspCredits), $sformatf(
        "H2D response initial credits %0d", h2d_rsp_credit_total));
  check(h2d_data_credit_total == int'(Cfg.H2dDataCredits), $sformatf(
        "H2D data initial credits %0d", h2d_data_credit_total));
  check(req_log.size() == 0, "request sent before any credit was granted");
  check(release_log.size() == 0, "CleanEvictNoData released before it was sent");
  req_credit_budget = 1;
  take_req(D2hCleanEvictNoData, request.addr, CqidCleanNoData, seen);
  take_release(request.addr, "CleanEvictNoData after its send");
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateI));
  expect_credits_spent("initial credits");
  expect_quiet("initial credits");
endtask

task automatic test_clean_no_data();
  evict_alloc_t first, second;
  evict_id_t id;
  req_seen_t seen_first, seen_second;
  progress("CleanEvictNoData: tags, release on send, GO-I counting");
  first = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  second = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  req_credit_budget = 2;
  do_alloc(first, id);
  do_alloc(second, id);
  take_req(D2hCleanEvictNoData, first.addr, CqidCleanNoData, seen_first);
  take_req(D2hCleanEvictNoData, second.addr, CqidCleanNoData, seen_second);
  check(seen_first.req.cqid != seen_second.req.cqid, "two CleanEvictNoData share a CQID");
  take_release(first.addr, "first CleanEvictNoData");
  take_release(second.addr, "second CleanEvictNoData");
  send_rsp(go_message(H2dGo, seen_second.req.cqid, '0, StateI));
  send_rsp(go_message(H2dGoErr, seen_first.req.cqid, '0, StateI));
  wait_cycles(5);
  check(err_log.size() == 0, "GO-I and GO-Err of sent CleanEvictNoData reported");
  send_rsp(go_message(H2dGo, seen_first.req.cqid, '0, StateI));
  wait_err(1, "GO-I with none outstanding");
  expect_err_detail(ErrProtocol, '0, 16'(seen_first.req.cqid), "GO-I with none outstanding");
  expect_credits_spent("CleanEvictNoData");
  expect_quiet("CleanEvictNoData");
endtask

task automatic test_clean_tag_reuse();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  cqid_t held;
  int tags = 2 ** CqidIndexWidth;
  progress($sformatf(
           "CleanEvictNoData tags: after %0d sends, a tag whose GO-I is due is skipped", tags));
  request = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  req_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hCleanEvictNoData, request.addr, CqidCleanNoData, seen);
  take_release(request.addr, "first CleanEvictNoData");
  held = seen.req.cqid;
  for (int n = 1; n < tags; n++) begin
    request = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
    req_credit_budget = 1;
    do_alloc(request, id);
    take_req(D2hCleanEvictNoData, request.addr, CqidCleanNoData, seen);
    take_release(request.addr, "CleanEvictNoData");
    check(seen.req.cqid != held, "CleanEvictNoData tag reused while its GO-I is due");
    send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateI));
  end
  request = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  req_credit_budget = 1;
  do_alloc(request, id);
  wait_cycles(30);
  check(req_log.size() == 0, "CleanEvictNoData sent onto a tag whose GO-I is due");
  send_rsp(go_message(H2dGo, held, '0, StateI));
  take_req(D2hCleanEvictNoData, request.addr, CqidCleanNoData, seen);
  check(seen.req.cqid == held, "CleanEvictNoData tags not used in order");
  take_release(request.addr, "CleanEvictNoData on a freed tag");
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateI));
  wait_cycles(5);
  expect_credits_spent("CleanEvictNoData tags");
  expect_quiet("CleanEvictNoData tags");
endtask

task automatic test_clean_downgrade();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  progress("CleanEvict not selected: sent as CleanEvictNoData, held for its victim data");
  cfg_clean_evict = 1'b0;
  request = make_alloc(EvictClean, random_addr(), 1'b1);
  req_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hCleanEvictNoData, request.addr, CqidCleanNoData, seen);
  wait_cycles(20);
  check(release_log.size() == 0, "entry released before its victim data arrived");
  send_victim(id, 1'b0, random_line());
  take_release(request.addr, "downgraded CleanEvict");
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateI));
  expect_credits_spent("CleanEvict not selected");
  expect_quiet("CleanEvict not selected");
endtask

task automatic test_clean_pull();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  line_data_t line;
  progress("CleanEvict with GO-WritePull");
  cfg_clean_evict = 1'b1;
  request = make_alloc(EvictClean, random_addr(), 1'b1);
  line = random_line();
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  send_victim(id, 1'b0, line);
  take_req(D2hCleanEvict, request.addr, CqidEvict, seen);
  check(seen.req.cqid == evict_cqid(id), "CleanEvict CQID does not name its entry");
  wait_cycles(2);
  check(evict_expect_go[id], "entry does not expect its GO");
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h5a1, StateI));
  take_data(12'h5a1, line, 1'b0, "CleanEvict pull");
  take_release(request.addr, "CleanEvict");
  cfg_clean_evict = 1'b0;
  expect_credits_spent("CleanEvict");
  expect_quiet("CleanEvict");
endtask

task automatic test_dirty_pull_before_data();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  line_data_t line;
  progress("DirtyEvict: GO-WritePull before the victim data, poisoned victim");
  request = make_alloc(EvictDirty, random_addr(), 1'b1);
  line = random_line();
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h077, StateI));
  wait_cycles(20);
  check(data_log.size() == 0, "pull data sent before the victim data arrived");
  check(release_log.size() == 0, "DirtyEvict released before its data was sent");
  send_victim(id, 1'b1, line);
  take_data(12'h077, line, 1'b1, "DirtyEvict pull");
  take_release(request.addr, "DirtyEvict");
  wait_err(1, "poisoned victim");
  expect_err(ErrVictimPoisoned, "poisoned victim");
  expect_credits_spent("DirtyEvict");
  expect_quiet("DirtyEvict");
endtask

task automatic test_dirty_drop_and_errors();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  progress("DirtyEvict with GO-WritePullDrop");
  request = make_alloc(EvictDirty, random_addr(), 1'b1);
  req_credit_budget = 1;
  do_alloc(request, id);
  send_victim(id, 1'b0, random_line());
  take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoWritePullDrop, seen.req.cqid, '0, StateI));
  take_release(request.addr, "DirtyEvict dropped");
  expect_credits_spent("DirtyEvict dropped");
  expect_quiet("DirtyEvict dropped");

  progress("DirtyEvict with GO-Err before its victim data");
  request = make_alloc(EvictDirty, random_addr(), 1'b1);
  req_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoErr, seen.req.cqid, '0, StateI));
  wait_cycles(15);
  check(release_log.size() == 0, "entry released before its victim data arrived");
  send_victim(id, 1'b0, random_line());
  take_release(request.addr, "DirtyEvict failed");
  wait_err(1, "GO-Err on DirtyEvict");
  if (err_log.size() > 0) check(err_log[0].addr == request.addr, "GO-Err logged with wrong line");
  expect_err(ErrGoError, "GO-Err on DirtyEvict");
  expect_credits_spent("DirtyEvict failed");
  expect_quiet("DirtyEvict failed");

  progress("CleanEvict with GO-Err and GO-WritePullDrop");
  cfg_clean_evict = 1'b1;
  request = make_alloc(EvictClean, random_addr(), 1'b1);
  req_credit_budget = 1;
  do_alloc(request, id);
  send_victim(id, 1'b0, random_line());
  take_req(D2hCleanEvict, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoErr, seen.req.cqid, '0, StateI));
  take_release(request.addr, "CleanEvict failed");
  request = make_alloc(EvictClean, random_addr(), 1'b1);
  req_credit_budget = 1;
  do_alloc(request, id);
  send_victim(id, 1'b0, random_line());
  take_req(D2hCleanEvict, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoWritePullDrop, seen.req.cqid, '0, StateI));
  take_release(request.addr, "CleanEvict dropped");
  cfg_clean_evict = 1'b0;
  expect_credits_spent("CleanEvict errors");
  expect_quiet("CleanEvict errors");
endtask

task automatic test_itomwr();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  write_done_t done;
  progress("ItoMWr with GO-WritePull");
  request = make_alloc(EvictItoMWr, random_addr(), 1'b0);
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hItoMWr, request.addr, CqidEvict, seen);
  wait_cycles(10);
  check(done_log.size() == 0, "ItoMWr completed before its GO");
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h3c3, StateI));
  take_data(12'h3c3, request.data, 1'b0, "ItoMWr pull");
  wait_done(1, "ItoMWr");
  done = done_log.pop_front();
  check(done.port == request.port && done.slot == request.slot,
        "ItoMWr completion names the wrong slot");
  check(!done.error, "ItoMWr completed with an error");
  take_release(request.addr, "ItoMWr");
  expect_credits_spent("ItoMWr");
  expect_quiet("ItoMWr");

  progress("ItoMWr with GO-Err");
  request = make_alloc(EvictItoMWr, random_addr(), 1'b0);
  req_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hItoMWr, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoErr, seen.req.cqid, '0, StateI));
  wait_done(1, "ItoMWr failed");
  done = done_log.pop_front();
  check(done.port == request.port && done.slot == request.slot,
        "failed ItoMWr names the wrong slot");
  check(done.error, "failed ItoMWr completed without an error");
  take_release(request.addr, "ItoMWr failed");
  expect_credits_spent("ItoMWr failed");
  expect_quiet("ItoMWr failed");
endtask

function automatic line_data_t merge_line(line_data_t written, line_mask_t mask, line_data_t fill);
  line_data_t merged;
  for (int b = 0; b < LineBytes; b++) merged[b*8+:8] = mask[b] ? written[b*8+:8] : fill[b*8+:8];
  return merged;
endfunction

task automatic test_write_out();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  line_data_t fill;
  for (int poison = 0; poison < 2; poison++) begin
    progress($sformatf("partial write-out: merge (poison %0d), then DirtyEvict", poison));
    request = make_alloc(EvictWriteOut, random_addr(), 1'b0);
    fill = random_line();
    req_credit_budget = 1;
    data_credit_budget = 1;
    do_alloc(request, id);
    wait_cycles(20);
    check(req_log.size() == 0, "write-out sent its request before the merge");
    send_merge(id, poison[0], fill);
    take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
    check(seen.req.cqid == evict_cqid(id), "write-out CQID does not name its entry");
    send_rsp(go_message(H2dGoWritePull, seen.req.cqid, uqid_t'(12'h100 + poison), StateI));
    take_data(uqid_t'(12'h100 + poison), merge_line(request.data, request.mask, fill), poison[0],
              "write-out pull");
    take_release(request.addr, "write-out");
    expect_credits_spent("write-out");
    expect_quiet("write-out");
  end
endtask

task automatic test_write_out_cancel();
  evict_alloc_t request;
  evict_id_t id;
  progress("partial write-out cancelled after a failed read for ownership");
  request = make_alloc(EvictWriteOut, random_addr(), 1'b0);
  do_alloc(request, id);
  wait_cycles(5);
  send_merge(id, 1'b0, random_line(), 1'b1);
  take_release(request.addr, "cancelled write-out");
  wait_cycles(10);
  check(req_log.size() == 0 && data_log.size() == 0, "cancelled write-out sent a message");
  check(done_log.size() == 0, "cancelled write-out answered the write itself");
  expect_credits_spent("cancelled write-out");
  expect_quiet("cancelled write-out");
endtask

task automatic test_bad_go_kind();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  line_data_t line;
  progress("GO kinds an eviction does not expect");
  request = make_alloc(EvictDirty, random_addr(), 1'b1);
  line = random_line();
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  send_victim(id, 1'b0, line);
  take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateM));
  wait_err(1, "GO to a DirtyEvict");
  expect_err_detail(ErrProtocol, '0, 16'(seen.req.cqid), "GO to a DirtyEvict");
  check(evict_expect_go[id], "DirtyEvict stopped expecting its GO after a bad one");
  check(data_log.size() == 0 && release_log.size() == 0, "bad GO acted on");
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h222, StateI));
  take_data(12'h222, line, 1'b0, "DirtyEvict after a bad GO");
  take_release(request.addr, "DirtyEvict after a bad GO");
  expect_credits_spent("bad GO to DirtyEvict");
  expect_quiet("bad GO to DirtyEvict");

  request = make_alloc(EvictItoMWr, random_addr(), 1'b0);
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hItoMWr, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoWritePullDrop, seen.req.cqid, '0, StateI));
  wait_err(1, "GO-WritePullDrop to an ItoMWr");
  expect_err_detail(ErrProtocol, request.addr, 16'(seen.req.cqid), "GO-WritePullDrop to an ItoMWr");
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h223, StateI));
  take_data(12'h223, request.data, 1'b0, "ItoMWr after a bad GO");
  wait_done(1, "ItoMWr after a bad GO");
  void'(done_log.pop_front());
  take_release(request.addr, "ItoMWr after a bad GO");
  expect_credits_spent("bad GO to ItoMWr");
  expect_quiet("bad GO to ItoMWr");
endtask

task automatic wait_mshr_go(int n);
  int waited = 0;
  while (mshr_go_log.size() < n && waited < Timeout) begin
    next_cycle();
    waited++;
  end
  check(mshr_go_log.size() >= n, "MSHR GO never delivered");
endtask

task automatic wait_mshr_data(int n);
  int waited = 0;
  while (mshr_data_log.size() < n && waited < Timeout) begin
    next_cycle();
    waited++;
  end
  check(mshr_data_log.size() >= n, "MSHR data never delivered");
endtask

task automatic test_mshr_path();
  req_seen_t seen;
  line_addr_t addr;
  line_data_t line;
  h2d_data_t message;
  mshr_go_t go;
  mshr_data_t data;
  int id;
  progress("MSHR request, data with backpressure, GO and GO-Err");
  id = Mshrs - 1;
  addr = random_addr();
  line = random_line();
  req_credit_budget = 1;
  send_mshr_req(D2hRdShared, id, addr);
  take_req(D2hRdShared, addr, CqidMshr, seen);
  check(seen.req.cqid == mshr_cqid(id), "MSHR CQID changed on the way out");
  mshr_expect_go[id] = 1'b1;
  mshr_expect_data[id] = 1'b1;
  mshr_data_ready = 1'b0;
  message.cqid = mshr_cqid(id);
  message.poison = 1'b1;
  message.data = line;
  send_data(message);
  wait_cycles(10);
  check(mshr_data_valid, "H2D data not offered to the MSHR file");
  check(mshr_data_log.size() == 0, "MSHR data taken without ready");
  mshr_data_ready = 1'b1;
  wait_mshr_data(1);
  mshr_expect_data[id] = 1'b0;
  data = mshr_data_log.pop_front();
  check(data.id == mshr_id_t'(id) && data.data == line && data.poison, "MSHR data content");
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateE));
  wait_mshr_go(1);
  mshr_expect_go[id] = 1'b0;
  go = mshr_go_log.pop_front();
  void'(mshr_go_lane_log.pop_front());
  check(go.id == mshr_id_t'(id) && go.kind == GoGrant && go.state == StateE, "MSHR GO content");

  id = 0;
  req_credit_budget = 1;
  send_mshr_req(D2hRdOwn, id, addr);
  take_req(D2hRdOwn, addr, CqidMshr, seen);
  mshr_expect_go[id] = 1'b1;
  send_rsp(go_message(H2dGoErr, seen.req.cqid, '0, StateI));
  wait_mshr_go(1);
  mshr_expect_go[id] = 1'b0;
  go = mshr_go_log.pop_front();
  void'(mshr_go_lane_log.pop_front());
  check(go.id == mshr_id_t'(id) && go.kind == GoError, "MSHR GO-Err content");
  expect_credits_spent("MSHR path");
  expect_quiet("MSHR path");
endtask

task automatic test_two_lanes();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t first, second;
  line_addr_t addr;
  line_data_t line;
  h2d_data_t message;
  int mshr = 7;
  progress("eviction and MSHR requests together, GOs on both lanes");
  request = make_alloc(EvictDirty, random_addr(), 1'b1);
  line = random_line();
  addr = random_addr();
  do_alloc(request, id);
  send_victim(id, 1'b0, line);
  fork
    send_mshr_req(D2hRdOwn, mshr, addr);
  join_none
  wait_cycles(5);
  check(req_log.size() == 0, "request sent without a credit");
  req_credit_budget = 2;
  wait_req(2, "eviction and MSHR together");
  first  = req_log.pop_front();
  second = req_log.pop_front();
  check(first.req.opcode == D2hDirtyEvict && first.lane == 0, "eviction not first on lane 0");
  check(second.req.opcode == D2hRdOwn, "MSHR request not second");
  if (ReqLanes > 1) begin
    check(second.lane == 1 && second.cycle == first.cycle, "two requests not sent in one cycle");
  end else begin
    check(second.cycle > first.cycle, "two requests in one cycle on one lane");
  end
  wait_cycles(2);
  mshr_expect_go[mshr] = 1'b1;
  mshr_expect_data[mshr] = 1'b1;
  data_credit_budget = 1;
  if (RspLanes > 1) begin
    send_rsp_pair(go_message(H2dGo, second.req.cqid, '0, StateM), go_message(
                  H2dGoWritePull, first.req.cqid, 12'h0ab, StateI));
  end else begin
    send_rsp(go_message(H2dGo, second.req.cqid, '0, StateM));
    send_rsp(go_message(H2dGoWritePull, first.req.cqid, 12'h0ab, StateI));
  end
  wait_mshr_go(1);
  mshr_expect_go[mshr] = 1'b0;
  check(mshr_go_log[0].id == mshr_id_t'(mshr) && mshr_go_log[0].state == StateM, "MSHR GO content");
  check(mshr_go_lane_log[0] == 0, "MSHR GO left on another lane than it arrived on");
  void'(mshr_go_log.pop_front());
  void'(mshr_go_lane_log.pop_front());
  take_data(12'h0ab, line, 1'b0, "DirtyEvict pulled beside an MSHR GO");
  take_release(request.addr, "DirtyEvict beside an MSHR");
  message.cqid   = second.req.cqid;
  message.poison = 1'b0;
  message.data   = line;
  send_data(message);
  wait_mshr_data(1);
  mshr_expect_data[mshr] = 1'b0;
  void'(mshr_data_log.pop_front());

  // Two evictions finished in one cycle
  if (RspLanes > 1) begin
    evict_alloc_t other;
    evict_id_t other_id;
    line_data_t other_line;
    other = make_alloc(EvictDirty, random_addr(), 1'b1);
    other_line = random_line();
    req_credit_budget = 2;
    data_credit_budget = 2;
    do_alloc(request, id);
    do_alloc(other, other_id);
    send_victim(id, 1'b0, line);
    send_victim(other_id, 1'b0, other_line);
    wait_req(2, "two DirtyEvicts");
    first  = req_log.pop_front();
    second = req_log.pop_front();
    send_rsp_pair(go_message(H2dGoWritePull, second.req.cqid, 12'h0c1, StateI), go_message(
                  H2dGoWritePull, first.req.cqid, 12'h0c2, StateI));
    wait_data(2, "two pulls in one cycle");
    for (int n = 0; n < 2; n++) begin
      d2h_data_t seen = data_log.pop_front();
      void'(data_cycle_log.pop_front());
      if (seen.uqid == 12'h0c1) begin
        check(seen.data == ((second.req.addr == request.addr) ? line : other_line),
              "pull data of the lane 0 GO");
      end else begin
        check(seen.uqid == 12'h0c2, "pull data with a stray UQID");
        check(seen.data == ((first.req.addr == request.addr) ? line : other_line),
              "pull data of the lane 1 GO");
      end
    end
    wait_release(2, "two DirtyEvicts");
    release_log.delete();
  end
  expect_credits_spent("two lanes");
  expect_quiet("two lanes");
endtask

task automatic test_unexpected();
  h2d_data_t message;
  h2d_req_t snoop;
  int credits_before;
  int sent = 0;
  progress("unexpected GOs, data and snoops are dropped, reported and credited");
  credits_before = h2d_rsp_credit_total;
  send_rsp(go_message(H2dGo, mshr_cqid(3), '0, StateS));
  send_rsp(go_message(H2dGoWritePull, evict_cqid(evict_id_t'(Evicts - 1)), 12'h001, StateI));
  send_rsp(go_message(H2dGo, {CqidMshr, 10'h3ff}, '0, StateS));
  sent = 3;
  mshr_expect_go[3] = 1'b1;
  send_rsp(go_message(H2dGoWritePull, mshr_cqid(3), 12'h002, StateI));
  sent++;
  if (RspLanes > 1) begin
    send_rsp_pair(go_message(H2dGo, mshr_cqid(3), '0, StateS), go_message(
                  H2dGo, mshr_cqid(3), '0, StateS));
    sent += 2;
  end else begin
    send_rsp(go_message(H2dGo, mshr_cqid(3), '0, StateS));
    sent++;
  end
  wait_mshr_go(1);
  mshr_expect_go[3] = 1'b0;
  void'(mshr_go_log.pop_front());
  void'(mshr_go_lane_log.pop_front());
  wait_cycles(5);
  check(mshr_go_log.size() == 0, "second GO to one MSHR in one cycle delivered");
  wait_err(sent - 1, "unexpected GOs");
  while (err_log.size() > 0) expect_err(ErrProtocol, "unexpected GO");
  wait_cycles(10);
  check(h2d_rsp_credit_total - credits_before == sent, $sformatf(
        "%0d H2D response credits returned for %0d messages",
        h2d_rsp_credit_total - credits_before,
        sent
        ));

  credits_before = h2d_data_credit_total;
  message.poison = 1'b0;
  message.data   = random_line();
  message.cqid   = mshr_cqid(3);
  send_data(message);
  message.cqid = evict_cqid('0);
  send_data(message);
  message.cqid = {CqidMshr, 10'h3ff};
  send_data(message);
  wait_err(3, "unexpected data");
  expect_err_detail(ErrProtocol, '0, 16'(mshr_cqid(3)), "unexpected data for an idle MSHR");
  expect_err_detail(ErrProtocol, '0, 16'(evict_cqid('0)), "unexpected data for an eviction");
  expect_err_detail(ErrProtocol, '0, 16'({CqidMshr, 10'h3ff}), "unexpected data for no MSHR");
  wait_cycles(10);
  check(mshr_data_log.size() == 0, "unexpected data delivered");
  check(h2d_data_credit_total - credits_before == 3, "unexpected data not credited");

  credits_before = h2d_req_credit_total;
  snoop.opcode = h2d_req_opcode_e'(2'd3);
  snoop.uqid = 12'h444;
  snoop.addr = random_addr();
  send_snoop(snoop);
  wait_err(1, "malformed snoop");
  expect_err_detail(ErrProtocol, snoop.addr, 16'(snoop.uqid), "malformed snoop");
  wait_cycles(10);
  check(snoop_log.size() == 0, "malformed snoop forwarded");
  check(h2d_req_credit_total - credits_before == 1, "malformed snoop not credited");
  expect_quiet("unexpected messages");
endtask

task automatic test_starved_requests();
  evict_alloc_t dirty, clean;
  evict_id_t id;
  req_seen_t seen;
  line_data_t line;
  h2d_data_t message;
  h2d_req_t snoop;
  int mshr = 9;
  progress("D2H request channel starved while data, GOs and snoops flow");
  dirty = make_alloc(EvictDirty, random_addr(), 1'b1);
  line = random_line();
  req_credit_budget = 1;
  do_alloc(dirty, id);
  send_victim(id, 1'b0, line);
  take_req(D2hDirtyEvict, dirty.addr, CqidEvict, seen);
  clean = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  do_alloc(clean, id);
  fork
    send_mshr_req(D2hRdShared, 20 % Mshrs, random_addr());
  join_none
  data_credit_budget = 1;
  rsp_credit_budget  = 1;
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h999, StateI));
  take_data(12'h999, line, 1'b0, "pull while requests are starved");
  take_release(dirty.addr, "DirtyEvict while requests are starved");
  mshr_expect_go[mshr] = 1'b1;
  mshr_expect_data[mshr] = 1'b1;
  message.cqid = mshr_cqid(mshr);
  message.poison = 1'b0;
  message.data = line;
  send_data(message);
  send_rsp(go_message(H2dGo, mshr_cqid(mshr), '0, StateS));
  wait_mshr_go(1);
  wait_mshr_data(1);
  mshr_expect_go[mshr]   = 1'b0;
  mshr_expect_data[mshr] = 1'b0;
  void'(mshr_go_log.pop_front());
  void'(mshr_go_lane_log.pop_front());
  void'(mshr_data_log.pop_front());
  snoop.opcode = SnpData;
  snoop.uqid   = 12'h321;
  snoop.addr   = random_addr();
  send_snoop(snoop);
  wait_cycles(5);
  check(snoop_log.size() == 1, "snoop not forwarded while requests are starved");
  snoop_log.delete();
  snoop_rsp_valid  = 1'b1;
  snoop_rsp.opcode = RspIHitI;
  snoop_rsp.uqid   = 12'h321;
  @(negedge clk);
  while (!snoop_rsp_ready) @(negedge clk);
  next_cycle();
  snoop_rsp_valid = 1'b0;
  wait_cycles(2);
  check(rsp_log.size() == 1 && rsp_log[0].uqid == 12'h321,
        "snoop response while requests are starved");
  rsp_log.delete();
  check(req_log.size() == 0, "request sent without a credit");
  check(release_log.size() == 0, "CleanEvictNoData released before it was sent");
  req_credit_budget = 2;
  wait_req(2, "after the request channel recovers");
  check(req_log[0].req.opcode == D2hCleanEvictNoData, "eviction request not first after the stall");
  check(req_log[1].req.opcode == D2hRdShared, "MSHR request not second after the stall");
  seen = req_log[0];
  req_log.delete();
  take_release(clean.addr, "CleanEvictNoData after the stall");
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateI));
  wait_cycles(5);
  expect_credits_spent("starved requests");
  expect_quiet("starved requests");
endtask

task automatic test_starved_data();
  evict_alloc_t dirty, clean;
  evict_id_t id;
  req_seen_t seen, clean_seen;
  line_data_t line;
  progress("D2H data channel starved while requests and releases flow");
  dirty = make_alloc(EvictDirty, random_addr(), 1'b1);
  line = random_line();
  req_credit_budget = 2;
  do_alloc(dirty, id);
  send_victim(id, 1'b0, line);
  take_req(D2hDirtyEvict, dirty.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h5e5, StateI));
  clean = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  do_alloc(clean, id);
  take_req(D2hCleanEvictNoData, clean.addr, CqidCleanNoData, clean_seen);
  take_release(clean.addr, "CleanEvictNoData while data is starved");
  send_rsp(go_message(H2dGo, clean_seen.req.cqid, '0, StateI));
  wait_cycles(20);
  check(data_log.size() == 0, "data sent without a credit");
  check(release_log.size() == 0, "DirtyEvict released before its data was sent");
  check(shadow_id.exists(dirty.addr), "DirtyEvict line not held while its data waits");
  data_credit_budget = 1;
  take_data(12'h5e5, line, 1'b0, "pull after the data channel recovers");
  take_release(dirty.addr, "DirtyEvict after the stall");
  expect_credits_spent("starved data");
  expect_quiet("starved data");
endtask

task automatic test_snoop_path();
  evict_alloc_t dirty;
  evict_id_t id;
  req_seen_t seen;
  line_data_t line;
  h2d_req_t snoop;
  int credits_before;
  progress("snoops buffered, snoop responses starved, snoop data before eviction data");
  snoop_req_ready = 1'b0;
  credits_before  = h2d_req_credit_total;
  for (int n = 0; n < 3; n++) begin
    snoop.opcode = h2d_req_opcode_e'(n);
    snoop.uqid   = uqid_t'(12'h700 + n);
    snoop.addr   = random_addr();
    send_snoop(snoop);
  end
  wait_cycles(10);
  check(snoop_log.size() == 0, "snoop taken without ready");
  check(h2d_req_credit_total == credits_before, "snoop credit returned before the snoop left");
  snoop_req_ready = 1'b1;
  wait_cycles(10);
  check(snoop_log.size() == 3, "buffered snoops not forwarded");
  for (int n = 0; n < 3 && snoop_log.size() > 0; n++) begin
    h2d_req_t seen_snoop = snoop_log.pop_front();
    check(seen_snoop.uqid == uqid_t'(12'h700 + n) && seen_snoop.opcode == h2d_req_opcode_e'(n),
          "snoops out of order");
  end
  check(h2d_req_credit_total - credits_before == 3, "snoop credits not returned");

  // Eviction data flows while snoop responses starve
  dirty = make_alloc(EvictDirty, random_addr(), 1'b1);
  line = random_line();
  req_credit_budget = 1;
  do_alloc(dirty, id);
  send_victim(id, 1'b0, line);
  take_req(D2hDirtyEvict, dirty.addr, CqidEvict, seen);
  snoop_rsp_valid = 1'b1;
  snoop_rsp.opcode = RspIHitSE;
  snoop_rsp.uqid = 12'h700;
  snoop_data_valid = 1'b1;
  snoop_data.uqid = 12'h701;
  snoop_data.bogus = 1'b0;
  snoop_data.poison = 1'b0;
  snoop_data.data = random_line();
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h702, StateI));
  wait_cycles(10);
  check(!snoop_rsp_ready && !snoop_data_ready, "snoop traffic taken without a credit");
  check(!evict_data_ready, "eviction data taken without a credit");
  data_credit_budget = 1;
  @(negedge clk);
  while (!snoop_data_ready) @(negedge clk);
  check(!evict_data_ready, "eviction data taken beside snoop data");
  next_cycle();
  snoop_data_valid = 1'b0;
  wait_data(1, "snoop data");
  check(data_log[0].uqid == 12'h701, "snoop data did not go first");
  void'(data_log.pop_front());
  void'(data_cycle_log.pop_front());
  data_credit_budget = 1;
  take_data(12'h702, line, 1'b0, "eviction data after snoop data");
  take_release(dirty.addr, "DirtyEvict while snoop responses starve");
  check(rsp_log.size() == 0, "snoop response sent without a credit");
  rsp_credit_budget = 1;
  @(negedge clk);
  while (!snoop_rsp_ready) @(negedge clk);
  next_cycle();
  snoop_rsp_valid = 1'b0;
  wait_cycles(2);
  check(rsp_log.size() == 1 && rsp_log[0].uqid == 12'h700 && rsp_log[0].opcode == RspIHitSE,
        "snoop response content");
  rsp_log.delete();
  expect_credits_spent("snoop path");
  expect_quiet("snoop path");
endtask

// Hand a snoop to an entry as S3 does and wait for the entry's answer
task automatic snoop_entry(evict_id_t id, line_addr_t addr, op_kind_e kind,
                           output evict_answer_t answer);
  int waited = 0;
  while (!entry_snoop_ready) next_cycle();
  entry_snoop_valid = 1'b1;
  entry_snoop.id = id;
  entry_snoop.addr = addr;
  entry_snoop.kind = kind;
  entry_snoop.tracker = tracker_id_t'($urandom);
  next_cycle();
  entry_snoop_valid = 1'b0;
  while (!entry_answer_valid && waited < Timeout) begin
    next_cycle();
    waited++;
  end
  check(entry_answer_valid, "no answer to a snoop of an eviction entry");
  answer = entry_answer;
  check(answer.tracker == entry_snoop.tracker, "entry answer names the tracker");
  next_cycle();
endtask

task automatic take_bogus(uqid_t uqid, string what);
  d2h_data_t seen;
  wait_data(1, what);
  seen = data_log.pop_front();
  void'(data_cycle_log.pop_front());
  check(seen.uqid == uqid, $sformatf("%s: data UQID %0h, expected %0h", what, seen.uqid, uqid));
  check(seen.bogus, {what, ": pull after the snoop took the line is not bogus"});
endtask

task automatic test_entry_snoops();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  line_data_t line;
  evict_answer_t answer;

  progress("snoop: SnpInv takes a DirtyEvict awaiting its GO, the pull is bogus");
  request = make_alloc(EvictDirty, random_addr(), 1'b1);
  line = random_line();
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  snoop_entry(id, request.addr, OpSnpInv, answer);
  check(answer.outcome == EvictSnoopRetry, "snoop retries while the victim data is in the array");
  send_victim(id, 1'b1, line);
  take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
  snoop_entry(id, request.addr, OpSnpInv, answer);
  check(answer.outcome == EvictSnoopDirty, "DirtyEvict gives its line to SnpInv");
  check(answer.data == line && answer.poison, "snoop gets the victim line with its poison");
  snoop_entry(id, request.addr, OpSnpData, answer);
  check(answer.outcome == EvictSnoopMiss, "a second snoop finds the line gone");
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h1a1, StateI));
  take_bogus(12'h1a1, "DirtyEvict after SnpInv");
  take_release(request.addr, "DirtyEvict after SnpInv");
  wait_err(1, "poisoned victim");
  expect_err(ErrVictimPoisoned, "poisoned victim");
  expect_credits_spent("DirtyEvict after SnpInv");
  expect_quiet("DirtyEvict after SnpInv");

  progress("snoop: SnpCur reads a DirtyEvict and leaves it, the pull is real");
  request = make_alloc(EvictDirty, random_addr(), 1'b1);
  line = random_line();
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  send_victim(id, 1'b0, line);
  take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
  snoop_entry(id, request.addr, OpSnpCur, answer);
  check(answer.outcome == EvictSnoopDirty && answer.data == line && !answer.poison,
        "SnpCur gets the line");
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h1a2, StateI));
  take_data(12'h1a2, line, 1'b0, "DirtyEvict after SnpCur");
  take_release(request.addr, "DirtyEvict after SnpCur");
  expect_credits_spent("DirtyEvict after SnpCur");
  expect_quiet("DirtyEvict after SnpCur");

  progress("snoop: an ItoMWr answers RspIHitI and keeps its data for the pull");
  request = make_alloc(EvictItoMWr, random_addr(), 1'b0);
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hItoMWr, request.addr, CqidEvict, seen);
  snoop_entry(id, request.addr, OpSnpInv, answer);
  check(answer.outcome == EvictSnoopMiss, "ItoMWr does not own the line");
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h1a3, StateI));
  take_data(12'h1a3, request.data, 1'b0, "ItoMWr after a snoop");
  wait_done(1, "ItoMWr after a snoop");
  void'(done_log.pop_front());
  take_release(request.addr, "ItoMWr after a snoop");
  expect_credits_spent("ItoMWr after a snoop");
  expect_quiet("ItoMWr after a snoop");

  progress("snoop: CleanEvictNoData not yet sent is clean, then still sent");
  request = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  do_alloc(request, id);
  snoop_entry(id, request.addr, OpSnpData, answer);
  check(answer.outcome == EvictSnoopClean, "unsent CleanEvictNoData answers from the clean line");
  req_credit_budget = 1;
  take_req(D2hCleanEvictNoData, request.addr, CqidCleanNoData, seen);
  take_release(request.addr, "CleanEvictNoData after a snoop");
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateI));
  wait_cycles(5);
  expect_credits_spent("CleanEvictNoData after a snoop");
  expect_quiet("CleanEvictNoData after a snoop");

  progress("snoop: a write-out entry after its merge gives the merged line");
  request = make_alloc(EvictWriteOut, random_addr(), 1'b0);
  line = random_line();
  req_credit_budget = 1;
  data_credit_budget = 1;
  do_alloc(request, id);
  snoop_entry(id, request.addr, OpSnpData, answer);
  check(answer.outcome == EvictSnoopRetry, "write-out retries before its merge");
  send_merge(id, 1'b0, line);
  wait_cycles(2);
  snoop_entry(id, request.addr, OpSnpData, answer);
  check(answer.outcome == EvictSnoopDirty && answer.data == merge_line(
        request.data, request.mask, line), "write-out gives the merged line");
  take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoWritePull, seen.req.cqid, 12'h1a4, StateI));
  take_bogus(12'h1a4, "write-out after SnpData");
  take_release(request.addr, "write-out after SnpData");
  expect_credits_spent("write-out after SnpData");
  expect_quiet("write-out after SnpData");

  progress("snoop: an entry that has its GO, or holds another line, does not answer for it");
  request = make_alloc(EvictDirty, random_addr(), 1'b1);
  req_credit_budget = 1;
  do_alloc(request, id);
  take_req(D2hDirtyEvict, request.addr, CqidEvict, seen);
  send_rsp(go_message(H2dGoWritePullDrop, seen.req.cqid, '0, StateI));
  wait_cycles(3);
  snoop_entry(id, request.addr, OpSnpInv, answer);
  check(answer.outcome == EvictSnoopMiss, "entry with its GO does not own the line");
  snoop_entry(id, request.addr ^ line_addr_t'(1), OpSnpInv, answer);
  check(answer.outcome == EvictSnoopRetry, "entry holding another line sends the snoop back");
  send_victim(id, 1'b0, random_line());
  take_release(request.addr, "DirtyEvict dropped after a snoop");
  expect_credits_spent("entry with its GO");
  expect_quiet("entry with its GO");
endtask

task automatic test_reserve();
  int limit = Evicts - Cfg.EvictDmReserve;
  evict_alloc_t request[];
  evict_id_t ids[];
  req_seen_t seen;
  int order[$];
  progress($sformatf("allocation stops at %0d entries for host lines", limit));
  request = new[limit];
  ids = new[limit];
  for (int n = 0; n < limit; n++) begin
    request[n] = make_alloc(EvictDirty, random_addr(), 1'b1);
    do_alloc(request[n], ids[n]);
  end
  alloc = make_alloc(EvictDirty, random_addr(), 1'b1);
  repeat (5) begin
    @(negedge clk);
    check(!alloc_ready.host, "host allocation allowed into the device-memory reserve");
    check(alloc_ready.claimed_host == '0, "claimed host allocation allowed into the reserve");
    check(alloc_ready.device, "device allocation refused with the reserve free");
  end
  next_cycle();
  for (int n = limit - 1; n >= 0; n--) send_victim(ids[n], 1'b0, random_line());
  req_credit_budget = limit;
  wait_req(limit, "full buffer");
  while (req_log.size() > 0) begin
    seen = req_log.pop_front();
    send_rsp(go_message(H2dGoWritePullDrop, seen.req.cqid, '0, StateI));
  end
  wait_release(limit, "full buffer");
  release_log.delete();
  expect_credits_spent("reserve");
  expect_quiet("reserve");
endtask

// Random traffic with a responding host
typedef struct {
  bit           valid;
  bit           cancelled;
  bit           go_seen;
  evict_kind_e  kind;
  evict_alloc_t request;
  line_data_t   expected;
  bit           poison;
  bit           pulled;
  bit           failed;
  bit           data_seen;
  bit           done_seen;
  uqid_t        uqid;
} record_t;

typedef struct {
  longint unsigned due;
  h2d_rsp_t message;
} go_plan_t;

typedef struct {
  longint unsigned due;
  evict_id_t id;
  bit poison;
  bit cancel;
  line_data_t data;
} delivery_t;

typedef struct {
  longint unsigned due;
  h2d_data_t message;
} data_plan_t;

record_t records[int];
int seq_of_id[int];
int seq_by_uqid[int];
bit mshr_finished = 1'b0;
int unsigned pulls_checked = 0;
int unsigned completions_checked = 0;
int unsigned releases_checked = 0;
go_plan_t go_plans[$];
data_plan_t data_plans[$];
delivery_t victim_plans[$];
delivery_t merge_plans[$];
bit random_running = 1'b0;
int unsigned next_uqid = 1;
int mshr_busy[int];

// Answer every request after a random delay
task automatic random_host();
  while (random_running) begin
    while (req_log.size() > 0) begin
      req_seen_t seen = req_log.pop_front();
      go_plan_t plan;
      longint unsigned due = cycle + $urandom_range(40);
      int pick = $urandom_range(99);
      plan.due = due;
      plan.message = go_message(H2dGo, seen.req.cqid, '0, StateI);
      if (seen.req.cqid[CqidWidth-1-:2] == CqidEvict && seq_of_id.exists(
              int'(seen.req.cqid[CqidIndexWidth-1:0])
          )) begin
        check(!records[seq_of_id[int'(seen.req.cqid[CqidIndexWidth-1:0])]].cancelled,
              "cancelled write-out sent a request");
      end
      case (seen.req.opcode)
        D2hCleanEvictNoData: begin
          if (pick < 10) plan.message.opcode = H2dGoErr;
        end
        D2hCleanEvict, D2hDirtyEvict, D2hItoMWr: begin
          plan.message.opcode = H2dGoWritePull;
          if (pick < 15) plan.message.opcode = H2dGoErr;
          else if (pick < 35 && seen.req.opcode != D2hItoMWr)
            plan.message.opcode = H2dGoWritePullDrop;
          plan.message.uqid = uqid_t'(next_uqid);
          next_uqid = (next_uqid % 4000) + 1;
        end
        default: begin
          data_plan_t fill;
          plan.message.state = StateE;
          if (pick < 10) begin
            plan.message.opcode = H2dGoErr;
          end else begin
            fill.due = cycle + $urandom_range(40);
            fill.message.cqid = seen.req.cqid;
            fill.message.poison = 1'b0;
            fill.message.data = random_line();
            data_plans.push_back(fill);
          end
        end
      endcase
      go_plans.push_back(plan);
    end
    next_cycle();
  end
endtask

// Drive due GOs, H2D data, victims and merges
task automatic random_drivers();
  while (random_running) begin
    int lanes_used = 0;
    h2d_rsp_valid = '0;
    for (int n = 0; n < go_plans.size() && lanes_used < RspLanes; n++) begin
      if (go_plans[n].due <= cycle && h2d_rsp_credits > 0 && $urandom_range(3) != 0) begin
        h2d_rsp_valid[lanes_used] = 1'b1;
        h2d_rsp[lanes_used] = go_plans[n].message;
        note_go(go_plans[n].message);
        h2d_rsp_credits--;
        lanes_used++;
        go_plans.delete(n);
        n--;
      end
    end
    h2d_data_valid = 1'b0;
    for (int n = 0; n < data_plans.size(); n++) begin
      if (data_plans[n].due <= cycle && h2d_data_credits > 0) begin
        h2d_data_valid = 1'b1;
        h2d_data = data_plans[n].message;
        h2d_data_credits--;
        data_plans.delete(n);
        break;
      end
    end
    victim_valid = 1'b0;
    for (int n = 0; n < victim_plans.size(); n++) begin
      if (victim_plans[n].due <= cycle) begin
        victim_valid = 1'b1;
        victim.id = victim_plans[n].id;
        victim.uncorrectable = victim_plans[n].poison;
        victim.data = victim_plans[n].data;
        victim_plans.delete(n);
        break;
      end
    end
    merge_valid = 1'b0;
    for (int n = 0; n < merge_plans.size(); n++) begin
      if (merge_plans[n].due <= cycle) begin
        merge_valid = 1'b1;
        merge.id = merge_plans[n].id;
        merge.poison = merge_plans[n].poison;
        merge.cancel = merge_plans[n].cancel;
        merge.data = merge_plans[n].data;
        merge_plans.delete(n);
        break;
      end
    end

    // Bring a waiting victim or merge forward beside a due one now and
    // then, so that the two writes meet in one cycle on a small buffer too
    if (victim_valid != merge_valid && $urandom_range(1) == 0) begin
      if (!merge_valid && merge_plans.size() > 0) begin
        merge_valid = 1'b1;
        merge.id = merge_plans[0].id;
        merge.poison = merge_plans[0].poison;
        merge.cancel = merge_plans[0].cancel;
        merge.data = merge_plans[0].data;
        merge_plans.delete(0);
      end else if (!victim_valid && victim_plans.size() > 0) begin
        victim_valid = 1'b1;
        victim.id = victim_plans[0].id;
        victim.uncorrectable = victim_plans[0].poison;
        victim.data = victim_plans[0].data;
        victim_plans.delete(0);
      end
    end
    hold_req = ($urandom_range(15) == 0) ? !hold_req : hold_req;
    hold_data = ($urandom_range(15) == 0) ? !hold_data : hold_data;
    mshr_data_ready = ($urandom_range(3) != 0);
    next_cycle();
  end
  h2d_rsp_valid = '0;
  h2d_data_valid = 1'b0;
  victim_valid = 1'b0;
  merge_valid = 1'b0;
  hold_req = 1'b0;
  hold_data = 1'b0;
  mshr_data_ready = 1'b1;
endtask

// Record what the eviction owes after its GO
function automatic void note_go(h2d_rsp_t message);
  int id;
  int seq;
  if (message.cqid[CqidWidth-1-:2] != CqidEvict) return;
  id = int'(message.cqid[CqidIndexWidth-1:0]);
  check(seq_of_id.exists(id), "GO planned for an entry that has no record");
  if (!seq_of_id.exists(id)) return;
  seq = seq_of_id[id];
  records[seq].go_seen = 1'b1;
  if (message.opcode == H2dGoWritePull) begin
    records[seq].pulled = 1'b1;
    records[seq].uqid = message.uqid;
    seq_by_uqid[int'(message.uqid)] = seq;
  end else if (message.opcode == H2dGoErr) begin
    records[seq].failed = 1'b1;
  end
endfunction

// Check pulled data, completions, releases and errors as they come
task automatic random_checker();
  while (random_running || records.num() > 0) begin
    while (data_log.size() > 0) begin
      d2h_data_t seen = data_log.pop_front();
      void'(data_cycle_log.pop_front());
      check(seq_by_uqid.exists(int'(seen.uqid)), "pull data with an unknown UQID");
      if (seq_by_uqid.exists(int'(seen.uqid))) begin
        int seq = seq_by_uqid[int'(seen.uqid)];
        seq_by_uqid.delete(int'(seen.uqid));
        check(seen.data == records[seq].expected, $sformatf("pull data of eviction %0d", seq));
        check(seen.poison == records[seq].poison, $sformatf("pull poison of eviction %0d", seq));
        records[seq].data_seen = 1'b1;
        pulls_checked++;
      end
    end
    while (done_log.size() > 0) begin
      write_done_t seen = done_log.pop_front();
      bit found = 1'b0;
      foreach (records[seq]) begin
        if (!found && records[seq].kind == EvictItoMWr && !records[seq].done_seen &&
            records[seq].request.port == seen.port &&
            records[seq].request.slot == seen.slot) begin
          found = 1'b1;
          records[seq].done_seen = 1'b1;
          completions_checked++;
          check(seen.error == records[seq].failed, "ItoMWr completion error flag");
          check(records[seq].failed || records[seq].data_seen,
                "ItoMWr completed before its data was sent");
        end
      end
      check(found, "write completion for no ItoMWr");
    end
    while (release_log.size() > 0) begin
      line_addr_t addr = release_log.pop_front();
      bit found = 1'b0;
      foreach (records[seq]) begin
        if (!found && records[seq].request.addr == addr) begin
          record_t entry = records[seq];
          found = 1'b1;
          if (entry.kind != EvictCleanNoData) begin
            check(entry.cancelled || entry.go_seen, "eviction released before its GO");
            check(entry.pulled == entry.data_seen, $sformatf(
                  "eviction %0d released, pulled %0b, data %0b", seq, entry.pulled, entry.data_seen
                  ));
            if (entry.kind == EvictItoMWr)
              check(entry.done_seen, "ItoMWr released before its completion");
          end
          records.delete(seq);
          releases_checked++;
        end
      end
      check(found, "release of a line with no record");
    end
    while (err_log.size() > 0) begin
      err_event_t seen = err_log.pop_front();
      check(seen.cls == ErrGoError || seen.cls == ErrVictimPoisoned, $sformatf(
            "unexpected error class %0d in random traffic", seen.cls));
    end
    next_cycle();
  end
endtask

// Issue MSHR requests and model their expectations
task automatic random_mshr(int count);
  for (int n = 0; n < count; n++) begin
    int id = $urandom_range(Mshrs - 1);
    while (mshr_busy.exists(
        id
    ) || mshr_expect_go[id] || mshr_expect_data[id]) begin
      id = $urandom_range(Mshrs - 1);
    end
    mshr_busy[id] = 1;
    mshr_expect_go[id] = 1'b1;
    mshr_expect_data[id] = 1'b1;
    send_mshr_req(D2hRdShared, id, random_addr());
    mshr_busy.delete(id);
    wait_cycles($urandom_range(8));
  end
endtask

// Clear MSHR expectations as data is delivered
task automatic random_mshr_sink();
  while (random_running) begin
    while (mshr_data_log.size() > 0) begin
      mshr_data_t seen = mshr_data_log.pop_front();
      check(mshr_expect_data[seen.id], "MSHR data delivered twice");
      mshr_expect_data[seen.id] = 1'b0;
    end
    while (mshr_go_log.size() > 0) begin
      mshr_go_t seen = mshr_go_log.pop_front();
      void'(mshr_go_lane_log.pop_front());
      check(mshr_expect_go[seen.id], "MSHR GO delivered twice");
      mshr_expect_go[seen.id] = 1'b0;
      if (seen.kind == GoError) mshr_expect_data[seen.id] = 1'b0;
    end
    next_cycle();
  end
endtask

// Claims of walk steps that wait for an entry. A step claims mostly after it
// was turned back, in a cycle without a host answer, and seldom at any other
// time, so that the answer is seen with claims beside many free entries too.
// A claim is served by a claimed allocation of the main loop, or ends
// without one. The flip flag follows the walker's range: a park for a flip
// clears every claim as the flag rises, and the flag falls only while no
// claim is held, as at the end of the flip's walk. Flips start only in the
// second half, so that a command's claims fill the first half alone, and
// the steps of a flip claim more often, so that the large build, which
// seldom runs short of entries, sees flip claims too.
bit flips_allowed = 1'b0;
walk_claims_t claims_held = '0;
walk_claims_t claims_served = '0;
int unsigned claimed_allocs = 0;
int unsigned claimed_by_rank[WalkSteps];

// Change the claims at the clock edge, as the walker's register does, so
// that an allocation decided after the edge sees them settled
task automatic random_claims();
  while (random_running) begin
    walk_claims_t next;
    @(posedge clk);
    next = claims & ~claims_served;
    claims_held = claims_held & ~claims_served;
    claims_served = '0;
    if ((!alloc_ready.host && $urandom_range(7) == 0) || $urandom_range(127) == 0 ||
        (claims_device && $urandom_range(15) == 0)) begin
      next[$urandom_range(WalkSteps-1)] = 1'b1;
    end
    if ($urandom_range(7) == 0) begin
      int step = $urandom_range(WalkSteps - 1);
      if (!claims_held[step]) next[step] = 1'b0;
    end

    // Change the flip flag only at an edge after which no claim is held
    if (flips_allowed && !claims_device && claims_held == '0 && $urandom_range(63) == 0) begin
      next = '0;
      claims_device = 1'b1;
    end else if (claims_device && next == '0 && $urandom_range(31) == 0) begin
      claims_device = 1'b0;
    end
    claims = next;
  end
  @(posedge clk);
  claims = '0;
  claims_device = 1'b0;
  flips_allowed = 1'b0;
  claims_held = '0;
  claims_served = '0;
endtask

task automatic test_random(int count);
  progress($sformatf("random traffic: %0d evictions, starved channels, random GO order", count));
  cfg_clean_evict = 1'b1;
  auto_credit = 1'b1;
  req_credit_budget = 3;
  data_credit_budget = 2;
  random_running = 1'b1;
  fork
    random_host();
    random_drivers();
    random_checker();
    random_mshr_sink();
    random_claims();
    begin
      random_mshr(count / 4);
      mshr_finished = 1'b1;
    end
  join_none
  for (int n = 0; n < count; n++) begin
    evict_alloc_t request;
    evict_id_t id;
    record_t entry;
    delivery_t delivery;
    walk_claims_t unserved;
    bit claimed = 1'b0;
    int step = 0;
    int coin = $urandom_range(1);
    int pick = $urandom_range(99);
    evict_kind_e kind = (pick < 30) ? EvictCleanNoData : (pick < 45) ? EvictClean :
                        (pick < 70) ? EvictDirty : (pick < 85) ? EvictItoMWr : EvictWriteOut;
    if (n == count / 2) begin
      cfg_clean_evict = 1'b0;
      flips_allowed   = 1'b1;
    end
    request = make_alloc(kind, random_addr(), kind == EvictClean || kind == EvictDirty);
    request.slot = slot_t'(n);

    // Serve a waiting claim with an allocation that carries no write data,
    // at a rank drawn below the count of claims
    unserved = claims & ~claims_held;
    if (kind inside {EvictCleanNoData, EvictClean, EvictDirty} && unserved != '0 && coin == 0) begin
      do step = $urandom_range(WalkSteps - 1); while (!unserved[step]);
      claims_held[step] = 1'b1;
      claimed = 1'b1;
    end
    do_alloc(request, id, claimed, 0, claimed);
    if (claimed) begin
      claims_served[step] = 1'b1;
      claimed_allocs++;
      claimed_by_rank[alloc_rank_sent]++;
    end
    entry.valid = 1'b1;
    entry.cancelled = 1'b0;
    entry.go_seen = 1'b0;
    entry.poison = 1'b0;
    entry.pulled = 1'b0;
    entry.failed = 1'b0;
    entry.data_seen = 1'b0;
    entry.done_seen = 1'b0;
    entry.uqid = '0;
    entry.kind = (kind == EvictClean && !cfg_clean_evict) ? EvictCleanNoData : kind;
    entry.request = request;
    entry.expected = request.data;
    if (request.data_from_array) begin
      delivery.due = cycle + $urandom_range(30);
      delivery.id = id;
      delivery.poison = ($urandom_range(19) == 0);
      delivery.cancel = 1'b0;
      delivery.data = random_line();
      entry.expected = delivery.data;
      entry.poison = delivery.poison;
      victim_plans.push_back(delivery);
    end
    if (kind == EvictWriteOut) begin
      delivery.due = cycle + $urandom_range(30);
      delivery.id = id;
      delivery.poison = ($urandom_range(9) == 0);
      delivery.cancel = ($urandom_range(9) == 0);
      delivery.data = random_line();
      entry.cancelled = delivery.cancel;
      entry.expected = merge_line(request.data, request.mask, delivery.data);
      entry.poison = delivery.poison;
      merge_plans.push_back(delivery);
    end
    records[n] = entry;
    seq_of_id[int'(id)] = n;
    wait_cycles($urandom_range(3));
  end
  begin
    int waited = 0;
    while ((records.num() > 0 || go_plans.size() > 0 || data_plans.size() > 0 || !mshr_finished ||
            mshr_expect_go != '0 || mshr_expect_data != '0) && waited < 20 * Timeout) begin
      next_cycle();
      waited++;
    end
    check(records.num() == 0, $sformatf("%0d evictions never finished", records.num()));
  end
  wait_cycles(100);
  random_running = 1'b0;
  wait_cycles(5);
  check(mshr_expect_go == '0 && mshr_expect_data == '0, "MSHR requests left unanswered");
  progress($sformatf(
           "random traffic: %0d releases, %0d pulls and %0d write completions checked",
           releases_checked,
           pulls_checked,
           completions_checked
           ));
  check(releases_checked == count, "not every random eviction was released");
  progress($sformatf(
           {
             "random traffic: cycles with both request lanes %0d, both response lanes %0d,",
             " victim beside merge %0d, allocation refused %0d"
           },
           both_request_lanes,
           both_response_lanes,
           victim_beside_merge,
           alloc_refused
           ));
  check(ReqLanes == 1 || both_request_lanes > 0, "random traffic never used both request lanes");
  check(RspLanes == 1 || both_response_lanes > 0, "random traffic never used both response lanes");
  check(victim_beside_merge > 0, "random traffic never sent a victim beside a merge");
  begin
    string by_rank = "";
    for (int rank = 0; rank < WalkSteps; rank++) begin
      if (rank > 0) by_rank = {by_rank, ", "};
      by_rank = {by_rank, $sformatf("%0d", claimed_by_rank[rank])};
    end
    progress($sformatf(
             {
               "random traffic: %0d claimed allocations (%s by rank), host held off in %0d cycles,",
               " device held off in %0d, flip claims held in %0d"
             },
             claimed_allocs,
             by_rank,
             claims_held_host_off,
             claims_held_device_off,
             flip_claims_held
             ));
  end
  check(claimed_allocs > 0, "random traffic never served a claim");
  // The large build seldom runs short of entries in this traffic, so there
  // only the directed test holds the device answer off for claims
  check(Evicts > 16 || claims_held_device_off > 0,
        "random traffic never held a device answer off for claims");
  check(flip_claims_held > 0, "random traffic never held flip claims");
  auto_credit = 1'b0;
  cfg_clean_evict = 1'b0;
endtask

// Put the block and the host model back to their reset state
task automatic reset_everything();
  rst_n = 1'b0;
  init_done = 1'b0;
  alloc_valid = 1'b0;
  victim_valid = 1'b0;
  merge_valid = 1'b0;
  mshr_req_valid = 1'b0;
  h2d_rsp_valid = '0;
  h2d_data_valid = 1'b0;
  h2d_req_valid = 1'b0;
  snoop_rsp_valid = 1'b0;
  snoop_data_valid = 1'b0;
  snoop_req_ready = 1'b1;
  mshr_data_ready = 1'b1;
  mshr_expect_go = '0;
  mshr_expect_data = '0;
  req_credits_held = 0;
  rsp_credits_held = 0;
  data_credits_held = 0;
  req_credit_budget = 0;
  rsp_credit_budget = 0;
  data_credit_budget = 0;
  h2d_req_credits = 0;
  h2d_rsp_credits = 0;
  h2d_data_credits = 0;
  h2d_req_credit_total = 0;
  h2d_rsp_credit_total = 0;
  h2d_data_credit_total = 0;
  req_log.delete();
  rsp_log.delete();
  data_log.delete();
  data_cycle_log.delete();
  snoop_log.delete();
  mshr_go_log.delete();
  mshr_go_lane_log.delete();
  mshr_data_log.delete();
  recall_valid = 1'b0;
  recall_go_log.delete();
  recall_go_lane_log.delete();
  mem_req_ready = 1'b0;
  mem_rsp_valid = 1'b0;
  mem_log.delete();
  block_valid = 1'b0;
  release_log.delete();
  done_log.delete();
  err_log.delete();
  shadow_id.delete();
endtask

task automatic test_reset_mid_traffic();
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  h2d_data_t message;
  h2d_req_t snoop;
  progress("core reset in mid-traffic, then an allocation in the first cycle after it");
  req_credit_budget = 2;
  for (int n = 0; n < 4 && n < int'(Evicts - Cfg.EvictDmReserve); n++) begin
    request = make_alloc(EvictDirty, random_addr(), 1'b1);
    do_alloc(request, id);
    send_victim(id, 1'b0, random_line());
  end
  wait_req(2, "traffic before the reset");
  send_rsp(go_message(H2dGoWritePull, req_log[0].req.cqid, 12'h600, StateI));
  mshr_expect_data[2] = 1'b1;
  mshr_data_ready = 1'b0;
  message.cqid = mshr_cqid(2);
  message.poison = 1'b0;
  message.data = random_line();
  send_data(message);
  snoop_req_ready = 1'b0;
  snoop.opcode = SnpInv;
  snoop.uqid = 12'h601;
  snoop.addr = random_addr();
  send_snoop(snoop);

  // Reset in the middle of a cycle
  @(negedge clk);
  reset_everything();
  repeat (3) @(negedge clk);
  check(evict_expect_go == '0, "entries expect GOs in reset");
  next_cycle();
  rst_n   = 1'b1;

  // Allocate in the first cycle after the reset
  request = make_alloc(EvictCleanNoData, random_addr(), 1'b0);
  do_alloc(request, id);
  check(evict_expect_go == '0, "entries expect GOs after the reset");
  check(!mshr_data_valid && !snoop_req_valid, "buffered H2D messages survived the reset");
  wait_cycles(20);
  check(req_log.size() == 0 && data_log.size() == 0,
        "message sent without a credit after the reset");
  check(h2d_req_credit_total == 0 && h2d_rsp_credit_total == 0 && h2d_data_credit_total == 0,
        "credits returned before the reset sequencer finished again");
  init_done = 1'b1;
  wait_cycles(40);
  check(
      h2d_req_credit_total == int'(Cfg.H2dReqCredits) &&
        h2d_rsp_credit_total == int'(Cfg.H2dRspCredits) &&
        h2d_data_credit_total == int'(Cfg.H2dDataCredits),
      "initial credits not returned exactly once after the reset");
  req_credit_budget = 1;
  take_req(D2hCleanEvictNoData, request.addr, CqidCleanNoData, seen);
  check(seen.req.cqid == {CqidCleanNoData, 10'd0}, "CleanEvictNoData numbering not reset");
  take_release(request.addr, "CleanEvictNoData after the reset");
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateI));
  send_rsp(go_message(H2dGo, seen.req.cqid, '0, StateI));
  wait_err(1, "GO-I counted from before the reset");
  expect_err(ErrProtocol, "GO-I counted from before the reset");
  expect_credits_spent("reset");
  expect_quiet("reset");
endtask

// Device-memory writes
task automatic wait_mem(int n, string what);
  int waited = 0;
  while (mem_log.size() < n && waited < Timeout) begin
    next_cycle();
    waited++;
  end
  check(mem_log.size() >= n, {"memory write never sent: ", what});
endtask

task automatic send_mem_rsp(evict_id_t id, bit error);
  mem_rsp_valid = 1'b1;
  mem_rsp.client = au_mem_pkg::MemClientEvict;
  mem_rsp.tag = mem_client_tag_t'(id);
  mem_rsp.error = error;
  next_cycle();
  mem_rsp_valid = 1'b0;
endtask

function automatic bit masked_equal(line_data_t a, line_data_t b, line_mask_t mask);
  for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
    if (mask[byte_index] && (a[byte_index*8+:8] != b[byte_index*8+:8])) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic take_mem(evict_alloc_t request, evict_id_t id, line_data_t data, line_mask_t mask,
                        bit poison, string what);
  mem_req_t seen;
  wait_mem(1, what);
  seen = mem_log.pop_front();
  check(seen.write && seen.addr == request.addr, $sformatf(
        "%s: memory write %0b to line %0h", what, seen.write, seen.addr));
  check(seen.tag == mem_client_tag_t'(id), $sformatf("%s: memory tag %0d", what, seen.tag));
  check(seen.mask == mask, $sformatf("%s: byte mask %h, expected %h", what, seen.mask, mask));
  check(masked_equal(seen.data, data, mask), {what, ": wrong memory data"});
  check(seen.poison == poison, $sformatf("%s: poison %0b", what, seen.poison));
endtask

task automatic test_device_victim();
  evict_alloc_t request;
  evict_id_t id;
  line_data_t line;
  int offered_before = evict_req_offered;
  progress("a dirty device-bias victim is written to memory and freed on the write response");
  mem_req_ready = 1'b1;
  request = make_alloc(EvictDevice, random_addr(), 1'b1);
  do_alloc(request, id);
  wait_cycles(10);
  check(mem_log.size() == 0, "memory write before the victim data");
  line = random_line();
  send_victim(id, 1'b0, line);
  take_mem(request, id, line, '1, 1'b0, "device victim");
  wait_cycles(20);
  check(release_log.size() == 0, "device victim released before its write response");
  send_mem_rsp(id, 1'b0);
  take_release(request.addr, "device victim");

  // A poisoned victim goes to memory poisoned, and a write error ends the entry all the same
  request = make_alloc(EvictDevice, random_addr(), 1'b1);
  do_alloc(request, id);
  line = random_line();
  send_victim(id, 1'b1, line);
  take_mem(request, id, line, '1, 1'b1, "poisoned device victim");
  wait_err(1, "poisoned device victim");
  expect_err(ErrVictimPoisoned, "poisoned device victim");
  send_mem_rsp(id, 1'b1);
  take_release(request.addr, "device victim with a write error");

  // The memory port holds the write off
  mem_req_ready = 1'b0;
  request = make_alloc(EvictDevice, random_addr(), 1'b1);
  do_alloc(request, id);
  line = random_line();
  send_victim(id, 1'b0, line);
  wait_cycles(10);
  check(mem_req_valid && mem_req.addr == request.addr, "held memory write not offered");
  mem_req_ready = 1'b1;
  take_mem(request, id, line, '1, 1'b0, "held device victim");
  send_mem_rsp(id, 1'b0);
  take_release(request.addr, "held device victim");
  check(evict_req_offered == offered_before, "device victim offered a D2H request");
  expect_credits_spent("device victims");
  expect_quiet("device victims");
endtask

task automatic test_device_direct_write();
  evict_alloc_t request;
  evict_id_t id;
  write_done_t done;
  int offered_before = evict_req_offered;
  progress("a device-memory-direct write goes out with its byte mask and is answered after B");
  mem_req_ready = 1'b1;
  for (int n = 0; n < 2; n++) begin
    request = make_alloc(EvictDevice, random_addr(), 1'b0);
    do_alloc(request, id);
    take_mem(request, id, request.data, request.mask, 1'b0, "direct write");
    wait_cycles(15);
    check(done_log.size() == 0 && release_log.size() == 0,
          "direct write answered before its write response");
    send_mem_rsp(id, n == 1);
    wait_done(1, "direct write");
    done = done_log.pop_front();
    check(done.port == request.port && done.slot == request.slot,
          "direct write answers the wrong slot");
    check(done.error == (n == 1), $sformatf("direct write answered with error %0b", done.error));
    take_release(request.addr, "direct write");
  end

  // Two writes, the second a full line, answered out of order
  begin
    evict_alloc_t second;
    evict_id_t second_id;
    request = make_alloc(EvictDevice, random_addr(), 1'b0);
    second = make_alloc(EvictDevice, random_addr(), 1'b0);
    second.mask = '1;
    do_alloc(request, id);
    do_alloc(second, second_id);
    take_mem(request, id, request.data, request.mask, 1'b0, "first of two writes");
    take_mem(second, second_id, second.data, '1, 1'b0, "second of two writes");
    send_mem_rsp(second_id, 1'b0);
    take_release(second.addr, "second of two writes");
    wait_done(1, "second of two writes");
    done = done_log.pop_front();
    check(done.slot == second.slot, "out-of-order write response answers the wrong write");
    send_mem_rsp(id, 1'b0);
    take_release(request.addr, "first of two writes");
    wait_done(1, "first of two writes");
    done = done_log.pop_front();
    check(done.slot == request.slot, "write response answers the wrong write");
  end
  check(evict_req_offered == offered_before, "direct write offered a D2H request");
  expect_credits_spent("direct writes");
  expect_quiet("direct writes");
endtask

task automatic test_device_reserve();
  int limit = Evicts - Cfg.EvictDmReserve;
  evict_alloc_t host_request[];
  evict_id_t host_ids[];
  evict_alloc_t device_request[];
  evict_id_t device_ids[];
  req_seen_t seen;
  progress($sformatf("device-memory writes use the last %0d entries", Cfg.EvictDmReserve));
  host_request = new[limit];
  host_ids = new[limit];
  device_request = new[Cfg.EvictDmReserve];
  device_ids = new[Cfg.EvictDmReserve];
  for (int n = 0; n < limit; n++) begin
    host_request[n] = make_alloc(EvictDirty, random_addr(), 1'b1);
    do_alloc(host_request[n], host_ids[n]);
  end
  for (int n = 0; n < int'(Cfg.EvictDmReserve); n++) begin
    device_request[n] = make_alloc(EvictDevice, random_addr(), 1'b1);
    do_alloc(device_request[n], device_ids[n]);
  end
  alloc = make_alloc(EvictDevice, random_addr(), 1'b1);
  repeat (5) begin
    @(negedge clk);
    check(!alloc_ready.device, "device write allowed into a full buffer");
    check(alloc_ready.claimed_device == '0, "claimed device write allowed into a full buffer");
  end
  next_cycle();

  // Drain the device writes, then the host evictions
  mem_req_ready = 1'b1;
  for (int n = 0; n < int'(Cfg.EvictDmReserve); n++) begin
    line_data_t line = random_line();
    send_victim(device_ids[n], 1'b0, line);
    take_mem(device_request[n], device_ids[n], line, '1, 1'b0, "reserved device write");
    send_mem_rsp(device_ids[n], 1'b0);
    take_release(device_request[n].addr, "reserved device write");
  end
  for (int n = 0; n < limit; n++) send_victim(host_ids[n], 1'b0, random_line());
  req_credit_budget = limit;
  wait_req(limit, "full buffer");
  while (req_log.size() > 0) begin
    seen = req_log.pop_front();
    send_rsp(go_message(H2dGoWritePullDrop, seen.req.cqid, '0, StateI));
  end
  wait_release(limit, "full buffer");
  release_log.delete();
  expect_credits_spent("device reserve");
  expect_quiet("device reserve");
endtask

task automatic test_device_granule();
  evict_alloc_t request;
  evict_id_t id;
  line_addr_t granule_mask;
  progress("the granule check sees the entries of the blocked granule");
  mem_req_ready = 1'b1;
  granule_mask = line_addr_t'('1) << 10;
  request = make_alloc(EvictDevice, random_addr(), 1'b1);
  do_alloc(request, id);
  block_mask  = granule_mask;
  block_base  = request.addr & granule_mask;
  block_valid = 1'b1;
  wait_cycles(2);
  check(in_granule, "entry of the blocked granule not seen");
  block_base = (request.addr ^ (line_addr_t'(1) << 12)) & granule_mask;
  wait_cycles(2);
  check(!in_granule, "entry of another granule seen");
  block_base  = request.addr & granule_mask;
  block_valid = 1'b0;
  wait_cycles(2);
  check(!in_granule, "granule check raised without a block");
  block_valid = 1'b1;
  wait_cycles(2);
  check(in_granule, "entry of the blocked granule not seen again");
  send_victim(id, 1'b0, random_line());
  wait_mem(1, "granule victim");
  void'(mem_log.pop_front());
  check(in_granule, "entry not seen while its write is outstanding");
  send_mem_rsp(id, 1'b0);
  take_release(request.addr, "granule victim");
  wait_cycles(2);
  check(!in_granule, "released entry still seen");
  block_valid = 1'b0;
  expect_quiet("granule check");
endtask

task automatic send_recall(int slot, line_addr_t addr);
  int waited = 0;
  recall_valid  = 1'b1;
  recall.opcode = D2hRdOwnNoData;
  recall.cqid   = {CqidRecall, CqidIndexWidth'(slot)};
  recall.addr   = addr;
  @(negedge clk);
  while (!recall_ready && waited < Timeout) begin
    @(negedge clk);
    waited++;
  end
  check(recall_ready, "recall never sent");
  next_cycle();
  recall_valid = 1'b0;
endtask

task automatic test_recalls();
  req_seen_t seen;
  line_addr_t addr;
  h2d_rsp_t go;
  int credits_before;
  int unsigned evict_gos_before;
  int mshr_sent = 0;
  int recall_sent = 0;
  progress("recalls share the D2H request lanes, and their GOs go to the flip engine");

  // A recall waits for a credit and goes out unchanged
  addr = random_addr();
  recall_valid = 1'b1;
  recall.opcode = D2hRdOwnNoData;
  recall.cqid = {CqidRecall, 10'd5};
  recall.addr = addr;
  wait_cycles(10);
  check(req_log.size() == 0, "recall sent without a credit");
  recall_valid = 1'b0;
  req_credit_budget = 1;
  send_recall(5, addr);
  take_req(D2hRdOwnNoData, addr, CqidRecall, seen);
  check(seen.req.cqid == {CqidRecall, 10'd5}, "recall CQID changed");

  // Every recall response reaches the flip engine on its lane, and nothing else
  credits_before = h2d_rsp_credit_total;
  evict_gos_before = evict_go_count;
  go = go_message(H2dGo, {CqidRecall, 10'd5}, '0, StateI);
  send_rsp(go);
  go = go_message(H2dGoErr, {CqidRecall, 10'd63}, '0, StateI);
  send_rsp(go);
  wait_cycles(4);
  check(recall_go_log.size() == 2, $sformatf("%0d recall GOs delivered of 2", recall_go_log.size()
        ));
  if (recall_go_log.size() == 2) begin
    check(recall_go_log[0].cqid == {CqidRecall, 10'd5} && recall_go_log[0].opcode == H2dGo,
          "recall GO delivered changed");
    check(recall_go_log[1] == go && recall_go_lane_log[1] == 0, "recall GO-Err delivered changed");
  end
  recall_go_log.delete();
  recall_go_lane_log.delete();
  check(mshr_go_log.size() == 0 && evict_go_count == evict_gos_before,
        "recall GO reached another owner");
  check(err_log.size() == 0, "recall GO logged as unexpected");
  if (RspLanes > 1) begin
    go = go_message(H2dGo, {CqidRecall, 10'd7}, '0, StateI);
    send_rsp_pair(go_message(H2dGo, mshr_cqid(1), '0, StateS), go);
    wait_cycles(4);
    check(recall_go_log.size() == 1 && recall_go_lane_log[0] == 1,
          "recall GO on lane 1 not delivered");
    wait_err(1, "GO to an idle MSHR beside a recall GO");
    expect_err(ErrProtocol, "GO to an idle MSHR beside a recall GO");
    recall_go_log.delete();
    recall_go_lane_log.delete();
    send_rsp_pair(go, go);
    wait_cycles(4);
    check(recall_go_log.size() == 1 && recall_go_lane_log[0] == 0, "duplicate recall GO delivered");
    wait_err(1, "duplicate recall GO");
    expect_err(ErrProtocol, "duplicate recall GO");
    recall_go_log.delete();
    recall_go_lane_log.delete();
  end
  wait_cycles(10);
  check(h2d_rsp_credit_total - credits_before == ((RspLanes > 1) ? 6 : 2),
        "recall responses not credited");

  // MSHR requests and recalls take turns
  req_credit_budget = 8;
  fork
    for (int n = 0; n < 4; n++) begin
      send_mshr_req(D2hRdShared, n, random_addr());
      mshr_sent++;
    end
    for (int n = 0; n < 4; n++) begin
      send_recall(n, random_addr());
      recall_sent++;
    end
  join
  wait_req(8, "MSHR requests and recalls");
  check(mshr_sent == 4 && recall_sent == 4, "MSHR requests or recalls not all sent");
  for (int n = 0; n < 8; n++) begin
    cqid_class_e cls = cqid_class_e'(req_log[n].req.cqid[CqidWidth-1-:2]);
    check(cls == ((n % 2 == 0) ? CqidMshr : CqidRecall), $sformatf(
          "request %0d of the mixed stream has class %0d", n, cls));
    if (ReqLanes > 1) begin
      check(req_log[n].lane == n % 2, $sformatf(
            "request %0d of the mixed stream on lane %0d", n, req_log[n].lane));
    end
  end
  req_log.delete();
  expect_credits_spent("recalls");
  expect_quiet("recalls");
endtask

// Clear the youngest claim. The claims of the claims test are made in step
// order, so the highest step that claims is the youngest.
task automatic serve_youngest_claim();
  for (int step = WalkSteps - 1; step >= 0; step--) begin
    if (claims[step]) begin
      claims[step] = 1'b0;
      return;
    end
  end
endtask

task automatic test_claims();
  int reserve = Cfg.EvictDmReserve;
  int fill = int'(Evicts) - reserve - 2;
  evict_alloc_t host_request[$];
  evict_id_t host_ids[$];
  evict_alloc_t device_request[$];
  evict_id_t device_ids[$];
  evict_alloc_t request;
  evict_id_t id;
  req_seen_t seen;
  progress("claims of walk steps keep the last two entries above the reserve");
  check(fill >= 0 && reserve <= WalkSteps, $sformatf(
        "claim test needs at least %0d entries and at most %0d reserved", reserve + 2, WalkSteps));
  if (fill < 0 || reserve > WalkSteps) return;

  // Fill up to the reserve and two entries
  for (int n = 0; n < fill; n++) begin
    request = make_alloc(EvictDirty, random_addr(), 1'b1);
    do_alloc(request, id);
    host_request.push_back(request);
    host_ids.push_back(id);
  end

  // Two steps claim the two entries left to host lines, so ranks 0 and 1
  // may take one each and ranks 2 and 3 none
  claims = walk_claims_t'(4'b0101);
  next_cycle();
  check(!alloc_ready.host && !alloc_ready.host_data, "host allocation allowed beside two claims");
  check(alloc_ready.claimed_host == walk_claims_t'(4'b0011), $sformatf(
        "claimed host answer %b with two entries above the reserve", alloc_ready.claimed_host));
  check(alloc_ready.claimed_device == rank_mask(reserve + 2), $sformatf(
        "claimed device answer %b with %0d entries free", alloc_ready.claimed_device, reserve + 2));
  check(!alloc_ready.device && !alloc_ready.device_data,
        "device write without a claim allowed into an entry that two host claims need");

  // Serve the younger claim at rank 1, then the older one at rank 0. Each
  // entry taken clears the highest claimed bit still set. The device answer
  // comes back only with the last claim served.
  for (int served = 0; served < 2; served++) begin
    request = make_alloc(EvictDirty, random_addr(), 1'b1);
    do_alloc(request, id, 1'b1, 1 - served);
    host_request.push_back(request);
    host_ids.push_back(id);
    serve_youngest_claim();
    next_cycle();
    check(!alloc_ready.host, $sformatf("host answer after %0d claims served", served + 1));
    check(alloc_ready.claimed_host == rank_mask(1 - served), $sformatf(
          "claimed host answer %b after %0d claims served", alloc_ready.claimed_host, served + 1));
    check(alloc_ready.device == (served == 1), $sformatf(
          "device answer %0b after %0d host claims served", alloc_ready.device, served + 1));
    check(alloc_ready.claimed_device == rank_mask(reserve + 1 - served), $sformatf(
          "claimed device answer %b after %0d served", alloc_ready.claimed_device, served + 1));
  end

  // Steps of a flip's walk claim the reserve itself
  progress($sformatf(
           "claims of a flip's walk take the %0d reserved entries from device writes", reserve));
  claims_device = 1'b1;
  for (int step = 0; step < reserve; step++) claims[step] = 1'b1;
  next_cycle();
  check(!alloc_ready.device && !alloc_ready.device_data, "device write allowed beside the claims");
  check(alloc_ready.claimed_device == rank_mask(reserve), $sformatf(
        "claimed device answer %b with the reserve free", alloc_ready.claimed_device));
  check(alloc_ready.claimed_host == '0, "claimed host answer with only the reserve free");

  // Serve them youngest first, each at its rank
  for (int served = 0; served < reserve; served++) begin
    request = make_alloc(EvictDevice, random_addr(), 1'b1);
    do_alloc(request, id, 1'b1, reserve - 1 - served);
    device_request.push_back(request);
    device_ids.push_back(id);
    serve_youngest_claim();
    next_cycle();
    check(!alloc_ready.device, $sformatf("device answer after %0d claims served", served + 1));
    check(alloc_ready.claimed_device == rank_mask(reserve - 1 - served), $sformatf(
          "claimed device answer %b after %0d served", alloc_ready.claimed_device, served + 1));
  end
  check(claims == '0, "claims left after every claimed allocation");

  // Drain with one claim held: the device writes first, then the host lines
  claims[WalkSteps-1] = 1'b1;
  mem_req_ready = 1'b1;
  for (int n = 0; n < reserve; n++) begin
    line_data_t line = random_line();
    send_victim(device_ids[n], 1'b0, line);
    take_mem(device_request[n], device_ids[n], line, '1, 1'b0, "claimed device write");
    send_mem_rsp(device_ids[n], 1'b0);
    take_release(device_request[n].addr, "claimed device write");
  end
  next_cycle();
  check(alloc_ready.device == (reserve > 1) && !alloc_ready.host,
        "answer with the reserve free and one claim");
  check(alloc_ready.claimed_host == '0 && alloc_ready.claimed_device == rank_mask(reserve),
        "claimed answer with the reserve free and one claim");
  for (int n = 0; n < host_ids.size(); n++) send_victim(host_ids[n], 1'b0, random_line());
  req_credit_budget = host_ids.size();
  wait_req(host_ids.size(), "claimed host lines");
  while (req_log.size() > 0) begin
    seen = req_log.pop_front();
    send_rsp(go_message(H2dGoWritePullDrop, seen.req.cqid, '0, StateI));
  end
  wait_release(host_ids.size(), "claimed host lines");
  release_log.delete();
  next_cycle();
  check(alloc_ready.host == (int'(Evicts) - 1 > reserve),
        "answer with every entry free and one claim");
  check(alloc_ready.claimed_host == rank_mask(int'(Evicts) - reserve),
        "claimed host answer with every entry free and one claim");
  claims = '0;
  next_cycle();
  claims_device = 1'b0;
  next_cycle();
  expect_credits_spent("claims");
  expect_quiet("claims");
endtask

// Free the device writes and the host evictions of a directed test
task automatic drain_lines(evict_alloc_t host_request[$], evict_id_t host_ids[$],
                           evict_alloc_t device_request[$], evict_id_t device_ids[$],
                           string what);
  req_seen_t seen;
  mem_req_ready = 1'b1;
  for (int n = 0; n < device_ids.size(); n++) begin
    line_data_t line = random_line();
    send_victim(device_ids[n], 1'b0, line);
    take_mem(device_request[n], device_ids[n], line, '1, 1'b0, what);
    send_mem_rsp(device_ids[n], 1'b0);
    take_release(device_request[n].addr, what);
  end
  for (int n = 0; n < host_ids.size(); n++) send_victim(host_ids[n], 1'b0, random_line());
  req_credit_budget = host_ids.size();
  wait_req(host_ids.size(), what);
  while (req_log.size() > 0) begin
    seen = req_log.pop_front();
    send_rsp(go_message(H2dGoWritePullDrop, seen.req.cqid, '0, StateI));
  end
  wait_release(host_ids.size(), what);
  release_log.delete();
  mem_req_ready = 1'b0;
endtask

// A command's claims may be for host-memory lines, which need more than the
// reserve free, so a device write without a claim must leave the reserve to
// them. A flip's claims are all for device-memory lines and leave it open.
task automatic test_claims_device();
  int reserve = Cfg.EvictDmReserve;
  int fill = int'(Evicts) - reserve - 2;
  evict_alloc_t host_request[$];
  evict_id_t host_ids[$];
  evict_alloc_t device_request[$];
  evict_id_t device_ids[$];
  evict_alloc_t request;
  evict_id_t id;
  progress("device writes without a claim leave the reserve to a command's claim");
  check(fill >= 0 && reserve >= 1, $sformatf(
        "device claim test needs at least %0d entries and a reserve", reserve + 2));
  if (fill < 0 || reserve < 1) return;

  // Fill up to the reserve and two entries
  for (int n = 0; n < fill; n++) begin
    request = make_alloc(EvictDirty, random_addr(), 1'b1);
    do_alloc(request, id);
    host_request.push_back(request);
    host_ids.push_back(id);
  end

  // One command claim with two entries above the reserve free leaves one
  // entry to a device write
  claims = walk_claims_t'(4'b0010);
  next_cycle();
  check(alloc_ready.device && alloc_ready.device_data && alloc_ready.claimed_host[0], $sformatf(
        "device %0b, device data %0b, claimed host [0] %0b with %0d free and one command claim",
        alloc_ready.device, alloc_ready.device_data, alloc_ready.claimed_host[0], reserve + 2));
  request = make_alloc(EvictDevice, random_addr(), 1'b1);
  do_alloc(request, id);
  device_request.push_back(request);
  device_ids.push_back(id);

  // With one entry above the reserve, it is the claim's
  next_cycle();
  check(!alloc_ready.device && !alloc_ready.device_data, $sformatf(
        "device write without a claim allowed with %0d free and one command claim", reserve + 1));
  check(alloc_ready.claimed_host[0] && !alloc_ready.claimed_host[1] && !alloc_ready.host,
        $sformatf("claimed host answer %b, host %0b with %0d free and one command claim",
                  alloc_ready.claimed_host, alloc_ready.host, reserve + 1));
  check(alloc_ready.claimed_device == rank_mask(reserve + 1), $sformatf(
        "claimed device answer %b with %0d free", alloc_ready.claimed_device, reserve + 1));

  // Without the claim the reserve is open again
  claims = '0;
  next_cycle();
  check(alloc_ready.device && alloc_ready.device_data,
        "device write refused with the reserve free and no claim");

  // A flip's claim leaves the reserve open to device writes without a claim
  progress("device writes without a claim use the reserve beside a flip's claim");
  claims_device = 1'b1;
  claims = walk_claims_t'(4'b0010);
  next_cycle();
  check(alloc_ready.device && alloc_ready.device_data && alloc_ready.claimed_host[0], $sformatf(
        "device %0b, device data %0b, claimed host [0] %0b with %0d free and one flip claim",
        alloc_ready.device, alloc_ready.device_data, alloc_ready.claimed_host[0], reserve + 1));

  // Device writes take every entry but the one the claim keeps
  for (int n = 0; n < reserve; n++) begin
    request = make_alloc(EvictDevice, random_addr(), 1'b1);
    do_alloc(request, id);
    device_request.push_back(request);
    device_ids.push_back(id);
  end
  next_cycle();
  check(!alloc_ready.device && alloc_ready.claimed_device == walk_claims_t'(4'b0001), $sformatf(
        "device %0b, claimed device %b with one entry free and one flip claim",
        alloc_ready.device, alloc_ready.claimed_device));
  check(alloc_ready.claimed_host == '0, "claimed host answer with one entry free");

  // Serve the claim and drain
  request = make_alloc(EvictDevice, random_addr(), 1'b1);
  do_alloc(request, id, 1'b1, 0);
  device_request.push_back(request);
  device_ids.push_back(id);
  claims = '0;
  next_cycle();
  claims_device = 1'b0;
  check(alloc_ready.claimed_device == '0 && !alloc_ready.device, "answer with every entry busy");
  drain_lines(host_request, host_ids, device_request, device_ids, "device writes beside claims");
  next_cycle();
  expect_credits_spent("device claims");
  expect_quiet("device claims");
endtask
