// Snoop engine unit test

module tb_au_snoop;

  import au_pkg::*;
  import au_cxl_pkg::*;

  // Take the build configuration, with the small grid point of the runner
  function automatic au_cfg_t bench_cfg();
    au_cfg_t cfg;
    cfg = AuCfgDefault;
`ifdef TB_CFG_TINY
    cfg.NumWays = 4;
    cfg.NumSets = 64;
    cfg.NumBanks = 2;
    cfg.H2dReqCredits = 2;
`endif
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = bench_cfg();
  localparam int unsigned Entries = Cfg.H2dReqCredits;
  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned Banks = Cfg.NumBanks;
  localparam int unsigned SetBits = $clog2(Cfg.NumSets);
  localparam int unsigned TagBits = LineAddrWidth - SetBits;
  localparam int unsigned WayIndexWidth = $clog2(Ways);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Evicts = Cfg.NumEvicts;
  localparam int unsigned Lines = 24;
  localparam int unsigned Timeout = 3000;
  localparam int unsigned LatencyLimit = 12;

  typedef logic [TagBits-1:0] tag_t;

  // Bookkeeping
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  function automatic void progress(string what);
    $display("[cycle %0d] %s", cycle, what);
  endfunction

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Engine ports
  logic req_valid;
  logic req_ready;
  h2d_req_t req;
  logic done;
  logic rsp_valid;
  logic rsp_ready;
  d2h_rsp_t rsp;
  logic data_valid;
  logic data_ready;
  d2h_data_t data;
  logic op_valid;
  logic op_ready;
  pipe_op_t op;
  logic result_valid;
  snoop_result_t result;
  logic tag_write_valid;
  line_addr_t tag_write_addr;
  logic release_valid;
  line_addr_t release_addr;
  logic answer_valid;
  evict_answer_t answer;
  logic answer_data_wait;
  logic [Evicts-1:0] data_wake;
  logic stage_valid;
  logic stage_ready;
  evict_snoop_t stage;
  logic [Banks-1:0] slot_free;
  logic array_valid;
  logic array_ready;
  snoop_return_t array_line;
  logic err_valid;
  err_event_t err;

  // Decision ports, driven as the S3 stage would
  logic s3_valid;
  pipe_op_t s3_op;
  mshr_lookup_t s3_mshr;
  evict_lookup_t s3_evict;
  logic s3_hit;
  logic [WayIndexWidth-1:0] s3_hit_way;
  logic s3_error;
  mesi_e [Ways-1:0] s3_states;
  logic [Ways-1:0] s3_poisons;
  tag_t [Ways-1:0] s3_tags;
  logic [Banks-1:0] bank_ready;
  logic evict_ready;
  logic array_snoop_valid;
  array_snoop_t array_snoop;
  logic evict_snoop_valid;
  evict_snoop_t evict_snoop;
  logic mshr_snoop_valid;
  logic decide_tag_write;
  logic [WayIndexWidth-1:0] decide_tag_way;
  mesi_e decide_tag_state;
  logic decide_tag_poison;

  au_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .req_valid_i             (req_valid),
      .req_ready_o             (req_ready),
      .req_i                   (req),
      .done_o                  (done),
      .rsp_valid_o             (rsp_valid),
      .rsp_ready_i             (rsp_ready),
      .rsp_o                   (rsp),
      .data_valid_o            (data_valid),
      .data_ready_i            (data_ready),
      .data_o                  (data),
      .op_valid_o              (op_valid),
      .op_ready_i              (op_ready),
      .op_o                    (op),
      .result_valid_i          (result_valid),
      .result_i                (result),
      .result_evict_i          (evict_snoop.id),
      .tag_write_valid_i       (tag_write_valid),
      .tag_write_addr_i        (tag_write_addr),
      .mshr_release_valid_i    (release_valid),
      .mshr_release_addr_i     (release_addr),
      .stage_valid_o           (stage_valid),
      .stage_ready_i           (stage_ready),
      .stage_o                 (stage),
      .evict_answer_valid_i    (answer_valid),
      .evict_answer_i          (answer),
      .evict_answer_data_wait_i(answer_data_wait),
      .evict_data_wake_i       (data_wake),
      .slot_free_i             (slot_free),
      .array_valid_i           (array_valid),
      .array_ready_o           (array_ready),
      .array_i                 (array_line),
      .err_valid_o             (err_valid),
      .err_o                   (err)
  );

  au_snoop_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .valid_i            (s3_valid),
      .op_i               (s3_op),
      .mshr_i             (s3_mshr),
      .evict_i            (s3_evict),
      .hit_i              (s3_hit),
      .hit_way_i          (s3_hit_way),
      .error_i            (s3_error),
      .states_i           (s3_states),
      .poisons_i          (s3_poisons),
      .tags_i             (s3_tags),
      .bank_snoop_ready_i (bank_ready),
      .evict_snoop_ready_i(evict_ready),
      .result_valid_o     (result_valid),
      .result_o           (result),
      .array_snoop_valid_o(array_snoop_valid),
      .array_snoop_o      (array_snoop),
      .evict_snoop_valid_o(evict_snoop_valid),
      .evict_snoop_o      (evict_snoop),
      .mshr_snoop_valid_o (mshr_snoop_valid),
      .tag_write_o        (decide_tag_write),
      .tag_way_o          (decide_tag_way),
      .tag_state_o        (decide_tag_state),
      .tag_poison_o       (decide_tag_poison)
  );

  // What a snoop meets on its line, as the bench sets it up
  typedef enum {
    SceneArray,
    SceneUpgrade,
    SceneMiss,
    SceneOwned,
    SceneEvict
  } scene_e;

  typedef struct {
    scene_e scene;
    mesi_e state;
    logic poison;
    int way;
    evict_snoop_outcome_e outcome;
    int retries;
    int bank_busy;
    int tag_errors;
    scene_e after;
    mesi_e after_state;
  } line_scene_t;

  // One snoop in flight, as the bench expects it
  typedef struct {
    bit active;
    h2d_req_opcode_e opcode;
    line_addr_t addr;
    longint unsigned sent;
    bit conflict;
    bit retried;
    bit waiting;
    bit stage_wait;
    bit data_wait;
    bit slot_wait;
    bit slot_seen_free;
    int slot_bank;
    evict_id_t evict_id;
    tracker_id_t tracker;
    bit rsp_seen;
    bit data_seen;
    bit data_due;
    d2h_rsp_opcode_e expect_rsp;
    bit expect_data;
    logic expect_poison;
    line_data_t expect_line;
    bit expect_error;
  } snoop_t;

  line_scene_t scene[line_addr_t];
  snoop_t snoops[uqid_t];
  line_addr_t pool[Lines];
  int outstanding = 0;
  int sent_count = 0;
  int done_count = 0;
  int answered_count = 0;
  int lost_count = 0;
  int rsp_count = 0;
  int data_count = 0;
  int err_count = 0;
  int expect_err_count = 0;
  int latency_max = 0;
  int latency_checked = 0;
  int op_ready_pct = 100;
  int port_ready_pct = 100;
  int delay_max = 3;

  // Eviction buffer's snoop stage, busy from a snoop's entry to its answer,
  // and the snoops in line for it in the order they found it busy
  bit stage_busy = 0;
  int stage_hold_pct = 25;
  int stage_waits = 0;
  int data_waits = 0;
  int data_races = 0;
  int slot_waits = 0;
  uqid_t stage_line[$];

  // Snoop slots, each busy until its cycle
  longint unsigned slot_busy_until[Banks];

  // Pipeline stages: the scene is sampled at S1, as the lookups are
  typedef struct {
    bit valid;
    pipe_op_t op;
    line_scene_t seen;
  } stage_t;

  stage_t s1;
  stage_t s2;
  stage_t s3;

  // Timed events of the bench
  typedef struct {
    longint unsigned at;
    int kind;
    line_addr_t addr;
    tracker_id_t tracker;
    evict_snoop_outcome_e outcome;
    logic poison;
    logic uncorrectable;
    line_data_t line;
    bit data_wait;
    evict_id_t evict_id;
  } event_t;

  localparam int EventWake = 0;
  localparam int EventRelease = 1;
  localparam int EventAnswer = 2;
  localparam int EventLine = 3;
  localparam int EventData = 4;

  event_t events[$];

  function automatic event_t new_event(int kind, int delay);
    event_t item;
    item.at = cycle + longint'(delay);
    item.kind = kind;
    item.addr = '0;
    item.tracker = '0;
    item.outcome = EvictSnoopRetry;
    item.poison = 1'b0;
    item.uncorrectable = 1'b0;
    item.line = '0;
    item.data_wait = 0;
    item.evict_id = '0;
    return item;
  endfunction

  function automatic snoop_t new_snoop(h2d_req_opcode_e opcode, line_addr_t addr);
    snoop_t snoop;
    snoop.active = 1;
    snoop.opcode = opcode;
    snoop.addr = addr;
    snoop.sent = cycle;
    snoop.conflict = 0;
    snoop.retried = 0;
    snoop.waiting = 0;
    snoop.stage_wait = 0;
    snoop.data_wait = 0;
    snoop.slot_wait = 0;
    snoop.slot_seen_free = 0;
    snoop.slot_bank = 0;
    snoop.evict_id = '0;
    snoop.tracker = '0;
    snoop.rsp_seen = 0;
    snoop.data_seen = 0;
    snoop.data_due = 0;
    snoop.expect_rsp = RspIHitI;
    snoop.expect_data = 0;
    snoop.expect_poison = 1'b0;
    snoop.expect_line = '0;
    snoop.expect_error = 0;
    return snoop;
  endfunction
  event_t line_queue[$];

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineBits / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic tag_t tag_of(line_addr_t addr);
    return addr[LineAddrWidth-1:SetBits];
  endfunction

  function automatic op_kind_e kind_of(h2d_req_opcode_e opcode);
    case (opcode)
      SnpInv:  return OpSnpInv;
      SnpCur:  return OpSnpCur;
      default: return OpSnpData;
    endcase
  endfunction

  // Responses of the interface specification, written out per case
  function automatic d2h_rsp_opcode_e table_response(h2d_req_opcode_e opcode, mesi_e state);
    case (state)
      StateM:
      case (opcode)
        SnpData: return RspSFwdM;
        SnpInv:  return RspIFwdM;
        default: return RspVFwdV;
      endcase
      StateE, StateS:
      case (opcode)
        SnpData: return RspSHitSE;
        SnpInv:  return RspIHitSE;
        default: return RspVHitV;
      endcase
      default: return RspIHitI;
    endcase
  endfunction

  function automatic d2h_rsp_opcode_e entry_response(h2d_req_opcode_e opcode,
                                                     evict_snoop_outcome_e outcome);
    if (outcome == EvictSnoopMiss) return RspIHitI;
    if (outcome == EvictSnoopClean) return (opcode == SnpCur) ? RspVHitV : RspIHitSE;
    return (opcode == SnpCur) ? RspVFwdV : RspIFwdM;
  endfunction

  // Next state of the line in the array after the snoop
  function automatic mesi_e table_next(h2d_req_opcode_e opcode, mesi_e state);
    if (state == StateI) return StateI;
    if (opcode == SnpInv) return StateI;
    if (opcode == SnpData) return StateS;
    return state;
  endfunction

  function automatic line_scene_t random_scene();
    line_scene_t value;
    int pick;
    value.outcome = EvictSnoopMiss;
    value.retries = 0;
    value.after = SceneArray;
    value.after_state = StateI;
    value.way = rand_range(0, Ways - 1);
    value.poison = ($urandom_range(9) == 0);
    value.state = mesi_e'($urandom_range(3));
    value.bank_busy = ($urandom_range(4) == 0) ? rand_range(1, 3) : 0;
    value.tag_errors = ($urandom_range(9) == 0) ? 1 : 0;
    pick = $urandom_range(99);
    if (pick < 50) begin
      value.scene = SceneArray;
    end else if (pick < 60) begin
      value.scene = SceneUpgrade;
      value.state = StateS;
    end else if (pick < 67) begin
      value.scene = SceneMiss;
    end else if (pick < 82) begin
      value.scene = SceneOwned;
      value.after = ($urandom_range(3) == 0) ? SceneUpgrade : SceneArray;
      value.after_state = (value.after == SceneUpgrade) ? StateS : mesi_e'(rand_range(1, 3));
    end else begin
      value.scene   = SceneEvict;
      value.outcome = evict_snoop_outcome_e'(rand_range(1, 3));
      value.retries = ($urandom_range(3) == 0) ? rand_range(1, 2) : 0;
    end
    return value;
  endfunction

  // Drive the S3 inputs from the scene seen at S1
  task automatic drive_s3();
    line_scene_t seen;
    s3_valid = s3.valid;
    s3_op = s3.op;
    s3_mshr = '0;
    s3_evict = '0;
    s3_hit = 1'b0;
    s3_hit_way = '0;
    s3_error = 1'b0;
    for (int bank = 0; bank < Banks; bank++) slot_free[bank] = (cycle >= slot_busy_until[bank]);
    bank_ready  = slot_free;
    stage_ready = !stage_busy;
    evict_ready = !stage_busy && !stage_valid;
    for (int way = 0; way < Ways; way++) begin
      s3_states[way] = mesi_e'($urandom_range(3));
      s3_poisons[way] = $urandom_range(1);
      s3_tags[way] = tag_t'($urandom) ^ tag_of(s3.op.addr) ^ tag_t'(1);
      if (s3_tags[way] == tag_of(s3.op.addr)) s3_tags[way] = ~s3_tags[way];
    end
    if (!s3.valid) return;
    seen = s3.seen;
    s3_error = (seen.tag_errors != 0);
    s3_mshr.id = mshr_id_t'($urandom);
    s3_mshr.way = way_t'(seen.way);
    foreach (snoops[key]) begin
      if (snoops[key].active && snoops[key].addr == s3.op.addr) s3_evict.id = snoops[key].evict_id;
    end
    case (seen.scene)
      SceneArray: begin
        s3_hit = (seen.state != StateI);
        s3_hit_way = WayIndexWidth'(seen.way);
        if (seen.state != StateI) begin
          s3_states[seen.way] = seen.state;
          s3_poisons[seen.way] = seen.poison;
          s3_tags[seen.way] = tag_of(s3.op.addr);
        end
        // Hold the slot busy for a few cycles, as an access under way does
        if (seen.state == StateM && seen.bank_busy != 0 && slot_free[s3.op.addr[BankBits-1:0]]) begin
          slot_busy_until[s3.op.addr[BankBits-1:0]] = cycle + longint'(rand_range(1, 6));
          slot_free[s3.op.addr[BankBits-1:0]] = 1'b0;
          bank_ready = slot_free;
        end
      end
      SceneUpgrade: begin
        s3_mshr.hit = 1'b1;
        s3_states[seen.way] = seen.state;
        s3_poisons[seen.way] = seen.poison;
        s3_tags[seen.way] = tag_of(s3.op.addr);
      end
      SceneMiss: begin
        s3_mshr.hit = 1'b1;
        s3_mshr.no_way = $urandom_range(1);
      end
      SceneOwned: begin
        s3_mshr.hit = 1'b1;
        s3_mshr.has_go = 1'b1;
      end
      default: begin
        s3_evict.hit = 1'b1;
      end
    endcase
  endtask

  // Plan the eviction entry's answer to a snoop that enters the stage
  task automatic plan_answer(uqid_t uqid, tracker_id_t tracker);
    event_t answer_event;
    snoop_t snoop;
    line_addr_t addr;
    snoop = snoops[uqid];
    addr = snoop.addr;
    stage_busy = 1;
    // Hold the stage now and then, as a starved D2H data channel does
    if ($urandom_range(99) < stage_hold_pct) begin
      answer_event = new_event(EventAnswer, rand_range(20, 80));
    end else begin
      answer_event = new_event(EventAnswer, rand_range(2, 5));
    end
    answer_event.tracker = tracker;
    answer_event.addr = addr;
    answer_event.evict_id = snoop.evict_id;
    answer_event.poison = $urandom_range(1);
    answer_event.line = random_line();
    if (scene[addr].retries != 0) begin
      // Sent back before the victim data, or by an entry that has gone
      answer_event.outcome   = EvictSnoopRetry;
      answer_event.data_wait = $urandom_range(1);
      scene[addr].retries--;
    end else begin
      answer_event.outcome = scene[addr].outcome;
      snoop.expect_rsp = entry_response(snoop.opcode, scene[addr].outcome);
      snoop.expect_data = (scene[addr].outcome == EvictSnoopDirty);
      snoop.expect_poison = answer_event.poison;
      snoop.expect_line = answer_event.line;
    end
    events.push_back(answer_event);
    snoops[uqid] = snoop;
  endtask

  // Check the snoop that the engine hands to the free stage
  task automatic check_stage();
    uqid_t uqid;
    if (stage_ready && stage_line.size() != 0) begin
      check(stage_valid, "the free stage takes the first snoop in line");
    end
    if (!(stage_valid && stage_ready)) return;
    if (stage_line.size() == 0) begin
      check(0, "a snoop enters the stage with none in line");
      return;
    end
    uqid = stage_line.pop_front();
    check(snoops[uqid].stage_wait, "the snoop entering the stage waited for it");
    check(
        stage.tracker == snoops[uqid].tracker && stage.id == snoops[uqid].evict_id &&
          stage.addr == snoops[uqid].addr && stage.kind == kind_of(
        snoops[uqid].opcode), $sformatf(
        "snoop on line %h enters the stage in line order with its entry", stage.addr));
    snoops[uqid].stage_wait = 0;
    plan_answer(uqid, stage.tracker);
  endtask

  // Check the decision against the scene, and plan what follows it
  task automatic check_s3();
    line_scene_t seen;
    snoop_t snoop;
    uqid_t uqid;
    line_addr_t addr;
    bit found;
    if (!s3.valid) return;
    seen  = s3.seen;
    addr  = s3.op.addr;
    found = 0;
    foreach (snoops[key]) begin
      if (snoops[key].active && snoops[key].addr == addr) begin
        uqid  = key;
        found = 1;
      end
    end
    check(found, $sformatf("S3 snoop on line %h has a snoop outstanding", addr));
    if (!found) return;
    snoop = snoops[uqid];
    check(result_valid && result.tracker == s3.op.tracker, "decision names the tracker");

    if (seen.tag_errors != 0) begin
      check(result.action == SnoopRetry, "tag error retries");
      check(!decide_tag_write && !array_snoop_valid && !evict_snoop_valid && !mshr_snoop_valid,
            "tag error sends nothing");
      scene[addr].tag_errors--;
      snoops[uqid].retried = 1;
      return;
    end

    case (seen.scene)
      SceneArray, SceneUpgrade, SceneMiss: begin
        mesi_e state;
        state = (seen.scene == SceneMiss) ? StateI : seen.state;
        if (seen.scene == SceneArray && state == StateM && !bank_ready[addr[BankBits-1:0]]) begin
          check(result.action == SnoopRetry, "busy snoop slot retries");
          check(!decide_tag_write && !array_snoop_valid, "busy slot changes nothing");
          if (scene[addr].bank_busy != 0) scene[addr].bank_busy--;
          snoops[uqid].retried = 1;
          snoops[uqid].slot_wait = 1;
          snoops[uqid].slot_seen_free = 0;
          snoops[uqid].slot_bank = int'(addr[BankBits-1:0]);
          slot_waits++;
          return;
        end
        snoop.expect_rsp  = table_response(snoop.opcode, state);
        snoop.expect_data = (state == StateM);
        check(decide_tag_write == (table_next(snoop.opcode, state) != state), $sformatf(
              "tag write for %s from %s", snoop.opcode.name(), state.name()));
        if (decide_tag_write) begin
          check(decide_tag_way == WayIndexWidth'(seen.way), "tag write names the way");
          check(decide_tag_state == table_next(snoop.opcode, state), "tag write state");
          check(decide_tag_poison == seen.poison, "tag write keeps the poison");
        end
        check(array_snoop_valid == snoop.expect_data, "line read only for a modified line");
        check(!evict_snoop_valid && !mshr_snoop_valid, "no eviction or MSHR request");
        if (array_snoop_valid) begin
          event_t line_event;
          check(
              array_snoop.addr == addr && array_snoop.way == way_t'(seen.way) &&
                array_snoop.poisoned == seen.poison && array_snoop.tracker == s3.op.tracker,
              "snoop read fields");
          line_event = new_event(EventLine, rand_range(1, 8));
          line_event.tracker = s3.op.tracker;
          line_event.poison = seen.poison;
          line_event.uncorrectable = ($urandom_range(7) == 0);
          line_event.line = random_line();
          events.push_back(line_event);
          snoop.expect_poison = seen.poison || line_event.uncorrectable;
          snoop.expect_line = line_event.line;
          snoop.expect_error = line_event.uncorrectable;
          snoop.data_due = 1;
          if (line_event.uncorrectable) expect_err_count++;
        end
        if (seen.scene != SceneMiss) begin
          scene[addr].state = table_next(snoop.opcode, state);
        end
      end
      SceneOwned: begin
        event_t wake;
        check(result.action == SnoopWait, "a snoop waits for an MSHR holding its GO");
        check(mshr_snoop_valid, "the MSHR is told to take no merges");
        check(!decide_tag_write && !array_snoop_valid && !evict_snoop_valid,
              "a waiting snoop sends nothing else");
        snoop.conflict = 1;
        // A release seen while the snoop was in flight has already changed
        // the line, and the engine runs the snoop again at once
        if (!snoop.waiting && scene[addr].scene == SceneOwned) begin
          snoop.waiting = 1;
          wake = new_event($urandom_range(1) ? EventWake : EventRelease, rand_range(1, 30));
          wake.addr = addr;
          events.push_back(wake);
        end
      end
      default: begin
        if (!evict_ready) begin
          check(result.action == SnoopStageWait, "a snoop waits for the busy snoop stage");
          check(!evict_snoop_valid && !decide_tag_write && !array_snoop_valid && !mshr_snoop_valid,
                "a snoop waiting for the stage sends nothing");
          snoop.conflict = 1;
          snoop.stage_wait = 1;
          snoop.tracker = s3.op.tracker;
          stage_line.push_back(uqid);
          stage_waits++;
        end else begin
          check(result.action == SnoopToEvict, "eviction entry answers");
          check(
              evict_snoop_valid && evict_snoop.id == s3_evict.id && evict_snoop.addr == addr &&
                evict_snoop.kind == kind_of(
              snoop.opcode) && evict_snoop.tracker == s3.op.tracker, "eviction request fields");
          snoop.conflict = 1;
          snoop.tracker  = s3.op.tracker;
          snoops[uqid]   = snoop;
          plan_answer(uqid, s3.op.tracker);
          snoop = snoops[uqid];
        end
      end
    endcase
    snoops[uqid] = snoop;
  endtask

  // Fire the timed events that are due
  task automatic drive_events();
    event_t keep[$];
    tag_write_valid = 1'b0;
    release_valid = 1'b0;
    answer_valid = 1'b0;
    answer_data_wait = 1'b0;
    data_wake = '0;
    foreach (events[index]) begin
      event_t item;
      item = events[index];
      if (item.at > cycle) begin
        keep.push_back(item);
      end else if (item.kind == EventLine) begin
        line_queue.push_back(item);
      end else if (item.kind == EventData) begin
        // The entry's data is written, which wakes the snoop sent back for it
        data_wake[item.evict_id[$clog2(Evicts)-1:0]] = 1'b1;
        foreach (snoops[key]) begin
          if (snoops[key].active && snoops[key].addr == item.addr) snoops[key].data_wait = 0;
        end
      end else if (item.kind == EventAnswer) begin
        if (answer_valid) begin
          keep.push_back(item);
        end else begin
          // The stage is free from its answer on
          stage_busy = 0;
          if (item.outcome == EvictSnoopRetry && item.data_wait) begin
            event_t data_event;
            data_event = new_event(EventData, rand_range(1, 30));
            data_event.addr = item.addr;
            data_event.evict_id = item.evict_id;
            answer_data_wait = 1'b1;
            data_waits++;
            if ($urandom_range(3) == 0) begin
              // The data is written in the cycle of the stage's decision
              data_wake[item.evict_id[$clog2(Evicts)-1:0]] = 1'b1;
              data_races++;
            end else begin
              keep.push_back(data_event);
              foreach (snoops[key]) begin
                if (snoops[key].active && snoops[key].addr == item.addr) begin
                  snoops[key].data_wait = 1;
                end
              end
            end
          end
          if (item.outcome == EvictSnoopRetry) begin
            foreach (snoops[key]) begin
              if (snoops[key].active && snoops[key].addr == item.addr) snoops[key].retried = 1;
            end
          end
          answer_valid = 1'b1;
          answer.tracker = item.tracker;
          answer.outcome = item.outcome;
          answer.poison = item.poison;
          answer.data = item.line;
        end
      end else begin
        // A fill tag write never meets a snoop of its set in S1 to S3
        bit in_flight;
        in_flight = (s1.valid && s1.op.addr == item.addr) ||
            (s2.valid && s2.op.addr == item.addr) || (s3.valid && s3.op.addr == item.addr);
        if ((item.kind == EventWake && (in_flight || tag_write_valid)) ||
            (item.kind == EventRelease && release_valid)) begin
          keep.push_back(item);
        end else begin
          if (item.kind == EventWake) begin
            tag_write_valid = 1'b1;
            tag_write_addr  = item.addr;
          end else begin
            release_valid = 1'b1;
            release_addr  = item.addr;
          end
          scene[item.addr].scene = scene[item.addr].after;
          scene[item.addr].state = scene[item.addr].after_state;
          foreach (snoops[key]) begin
            if (snoops[key].active && snoops[key].addr == item.addr) snoops[key].waiting = 0;
          end
        end
      end
    end
    events = keep;

    // Lines from the array, held until taken
    array_valid = (line_queue.size() != 0);
    if (array_valid) begin
      array_line.tracker = line_queue[0].tracker;
      array_line.poisoned = line_queue[0].poison;
      array_line.uncorrectable = line_queue[0].uncorrectable;
      array_line.data = line_queue[0].line;
    end
  endtask

  // Offer a new snoop on a line without one
  task automatic offer_snoop(int percent);
    line_addr_t addr;
    bit busy;
    req_valid = 1'b0;
    if (outstanding >= Entries || $urandom_range(99) >= percent) return;
    addr = pool[$urandom_range(Lines-1)];
    busy = 0;
    foreach (snoops[key]) begin
      if (snoops[key].active && snoops[key].addr == addr) busy = 1;
    end
    if (busy) return;
    req.opcode = h2d_req_opcode_e'($urandom_range(2));
    req.addr   = addr;
    req.uqid   = uqid_t'($urandom);
    while (snoops.exists(req.uqid) && snoops[req.uqid].active) req.uqid = uqid_t'($urandom);
    req_valid = 1'b1;
  endtask

  // Record what the engine took and sent in this cycle
  task automatic observe();
    if (req_valid && req_ready) begin
      bit used[Evicts];
      snoops[req.uqid] = new_snoop(req.opcode, req.addr);
      // Give the line an eviction entry of its own, as lines never share one
      foreach (snoops[key]) begin
        if (snoops[key].active && key != req.uqid) used[snoops[key].evict_id] = 1;
      end
      do begin
        snoops[req.uqid].evict_id = evict_id_t'($urandom_range(Evicts - 1));
      end while (used[snoops[req.uqid].evict_id]);
      outstanding++;
      sent_count++;
      if (!scene.exists(req.addr) || $urandom_range(1)) scene[req.addr] = random_scene();
    end

    if (op_valid && op_ready) begin
      bit match;
      match = 0;
      foreach (snoops[key]) begin
        if (snoops[key].active && snoops[key].addr == op.addr && kind_of(
                snoops[key].opcode
            ) == op.kind) begin
          match = 1;
        end
      end
      check(op.source == SrcSnoop && match, $sformatf(
            "issued snoop %s on line %h belongs to a snoop", op.kind.name(), op.addr));

      // Waiting snoops stay out of the pipeline until their wake-up
      foreach (snoops[key]) begin
        if (snoops[key].active && snoops[key].addr == op.addr) begin
          check(!snoops[key].stage_wait, $sformatf(
                "snoop on line %h in line for the stage runs through the pipeline", op.addr));
          check(!snoops[key].data_wait, $sformatf(
                "snoop on line %h runs again before its entry's data arrived", op.addr));
          if (snoops[key].slot_wait) begin
            check(snoops[key].slot_seen_free, $sformatf(
                  "snoop on line %h runs again before its snoop slot is free", op.addr));
            snoops[key].slot_wait = 0;
          end
        end
      end
    end

    if (rsp_valid && rsp_ready) begin
      rsp_count++;
      if (!snoops.exists(rsp.uqid) || !snoops[rsp.uqid].active) begin
        check(0, $sformatf("response for UQID %h, which has no snoop", rsp.uqid));
      end else begin
        snoop_t snoop;
        snoop = snoops[rsp.uqid];
        check(!snoop.rsp_seen, $sformatf("one response for UQID %h", rsp.uqid));
        check(!snoop.waiting, "no response while the MSHR holds the line");
        check(rsp.opcode == snoop.expect_rsp, $sformatf(
              "%s on line %h answered %s, expected %s",
              snoop.opcode.name(),
              snoop.addr,
              rsp.opcode.name(),
              snoop.expect_rsp.name()
              ));
        if (!snoop.conflict && !snoop.retried && op_ready_pct == 100 && port_ready_pct == 100) begin
          int latency;
          latency = int'(cycle - snoop.sent);
          if (latency > latency_max) latency_max = latency;
          latency_checked++;
          check(latency <= LatencyLimit, $sformatf(
                "snoop without conflict answered after %0d cycles", latency));
        end
        snoop.rsp_seen   = 1;
        snoops[rsp.uqid] = snoop;
      end
    end

    if (data_valid && data_ready) begin
      data_count++;
      if (!snoops.exists(data.uqid) || !snoops[data.uqid].active) begin
        check(0, $sformatf("snoop data for UQID %h, which has no snoop", data.uqid));
      end else begin
        snoop_t snoop;
        snoop = snoops[data.uqid];
        check(snoop.expect_data && !snoop.data_seen, $sformatf(
              "data for UQID %h only with a forwarding response, once", data.uqid));
        check(!data.bogus, "snoop data is never bogus");
        check(data.poison == snoop.expect_poison, "snoop data poison");
        check(data.data == snoop.expect_line, "snoop data is the line read");
        snoop.data_seen   = 1;
        snoops[data.uqid] = snoop;
      end
    end

    if (array_valid && array_ready) void'(line_queue.pop_front());

    if (err_valid) begin
      err_count++;
      check(err.cls == ErrVictimPoisoned, "uncorrectable snoop line is logged");
    end

    // A freed tracker returns its credit once everything was sent
    if (done) begin
      done_count++;
      outstanding--;
      check(done_count <= answered_count, "a credit returns only after a snoop is fully answered");
    end
  endtask

  // Retire snoops that are fully answered
  task automatic retire();
    foreach (snoops[key]) begin
      if (snoops[key].active && snoops[key].rsp_seen &&
          (snoops[key].data_seen == snoops[key].expect_data)) begin
        snoops[key].active = 0;
        answered_count++;
      end
    end
  endtask

  // One clock cycle of the bench
  task automatic step(int offer_percent);
    @(negedge clk);
    drive_events();
    drive_s3();
    foreach (snoops[key]) begin
      if (snoops[key].active && snoops[key].slot_wait && slot_free[snoops[key].slot_bank]) begin
        snoops[key].slot_seen_free = 1;
      end
    end
    offer_snoop(offer_percent);
    op_ready   = ($urandom_range(99) < op_ready_pct);
    rsp_ready  = ($urandom_range(99) < port_ready_pct);
    data_ready = ($urandom_range(99) < port_ready_pct);
    #1;
    check_stage();
    check_s3();
    @(posedge clk);
    #0;
    observe();
    retire();

    // Advance the stages; the lookups of S1 see the scene of this cycle
    s3 = s2;
    s2 = s1;
    s1.valid = op_valid && op_ready;
    s1.op = op;
    if (s1.valid) s1.seen = scene[op.addr];
  endtask

  task automatic run(int cycles, int offer_percent);
    for (int index = 0; index < cycles; index++) step(offer_percent);
  endtask

  task automatic drain(string what);
    int waited;
    waited = 0;
    while ((outstanding != 0 || events.size() != 0 || line_queue.size() != 0) &&
           waited < Timeout) begin
      step(0);
      waited++;
    end
    check(outstanding == 0, $sformatf("%s: every snoop answered (%0d left)", what, outstanding));
  endtask

  task automatic reset_bench();
    rst_n = 1'b0;
    s1.valid = 0;
    s2.valid = 0;
    s3.valid = 0;
    events.delete();
    line_queue.delete();
    stage_busy = 0;
    stage_line.delete();
    foreach (slot_busy_until[bank]) slot_busy_until[bank] = 0;
    snoops.delete();
    lost_count += outstanding;
    outstanding = 0;
    req_valid = 1'b0;
    op_ready = 1'b0;
    rsp_ready = 1'b0;
    data_ready = 1'b0;
    tag_write_valid = 1'b0;
    release_valid = 1'b0;
    answer_valid = 1'b0;
    answer_data_wait = 1'b0;
    data_wake = '0;
    stage_ready = 1'b0;
    slot_free = '0;
    array_valid = 1'b0;
    s3_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int index = 0; index < Lines; index++) begin
      pool[index] = line_addr_t'({$urandom, $urandom});
    end
    $display("snoop engine test: %0d trackers, %0d ways, %0d banks, seed %0d", Entries, Ways,
             Banks, seed);
    reset_bench();

    progress("latency: one snoop at a time, every port ready");
    for (int index = 0; index < 40; index++) begin
      step(100);
      run(20, 0);
    end
    drain("latency");

    progress("random: snoops at full rate, ports ready");
    run(3000, 80);
    drain("random, ports ready");

    progress("random: arbiter and ports with backpressure");
    op_ready_pct   = 60;
    port_ready_pct = 50;
    run(4000, 60);
    drain("random with backpressure");

    progress("random: response and data ports stalled for long stretches");
    port_ready_pct = 5;
    run(2000, 90);
    port_ready_pct = 100;
    drain("stalled ports");

    progress("reset in mid-traffic, then traffic again");
    op_ready_pct   = 80;
    port_ready_pct = 80;
    run(500, 80);
    reset_bench();
    check(!rsp_valid && !data_valid && !op_valid && !done, "nothing pending after reset");
    run(2000, 70);
    drain("after reset");

    check(done_count + lost_count == sent_count, $sformatf(
          "one credit per snoop: %0d credits, %0d snoops lost in reset, %0d snoops",
          done_count,
          lost_count,
          sent_count
          ));
    check(err_count == expect_err_count, $sformatf(
          "%0d error events, expected %0d", err_count, expect_err_count));
    check(latency_checked > 0, "latency measured");
    check(stage_waits > 0 && data_waits > 0 && data_races > 0 && slot_waits > 0, $sformatf(
          "%0d waits for the snoop stage, %0d for victim data (%0d with the data in the same cycle), %0d for a snoop slot",
          stage_waits,
          data_waits,
          data_races,
          slot_waits
          ));
    $display("MEASURED snoop response latency without conflict: max %0d cycles over %0d snoops",
             latency_max, latency_checked);
    $display("%0d snoops, %0d responses, %0d lines sent", sent_count, rsp_count, data_count);
    $display("%0d waits for the snoop stage, %0d for victim data, %0d for a snoop slot",
             stage_waits, data_waits, slot_waits);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop the run at about ten times its length
  localparam longint unsigned WatchdogCycles = 150_000;
  initial begin
    #(64'd10 * WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
