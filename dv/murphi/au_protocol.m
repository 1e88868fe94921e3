-- Device-host protocol, host-memory lines

const
  LINE_COUNT : 2;
  PEER_LINES : 1;
  WAY_COUNT : 1;
  MSHR_COUNT : 1;
  EVICT_COUNT : 1;
  OP_SLOTS : 2;
  CLEAN_GO_LIMIT : 1;
  REQUEST_DEPTH : 3;

  -- Set one of these false to replay the design review's failing case.
  FIX_SNOOP_WAITS_FOR_MSHR : true;
  FIX_UPGRADE_WRITES_S_FIRST : true;
  FIX_ITOMWR_ANSWERS_MISS : true;

type
  Line : 0..LINE_COUNT-1;
  Value : 0..1;
  OpIndex : 0..OP_SLOTS-1;
  OpCount : 0..OP_SLOTS;
  RequestIndex : 0..REQUEST_DEPTH-1;
  RequestCount : 0..REQUEST_DEPTH;
  CleanCount : 0..CLEAN_GO_LIMIT;

  CacheState : enum { ST_I, ST_S, ST_E, ST_M };
  RequestOp : enum { RD_CURR, RD_SHARED, RD_OWN, RD_OWN_NO_DATA, ITOM_WR,
                     CLEAN_EVICT, CLEAN_EVICT_NO_DATA, DIRTY_EVICT };
  Source : enum { SRC_MSHR, SRC_EVICT, SRC_CLEAN };
  GoKind : enum { GO, GO_WRITE_PULL, GO_WRITE_PULL_DROP, GO_ERR };
  SnoopOp : enum { SNP_DATA, SNP_INV, SNP_CUR };
  SnoopResponse : enum { RSP_I_HIT_I, RSP_V_HIT_V, RSP_I_HIT_SE, RSP_S_HIT_SE,
                         RSP_S_FWD_M, RSP_I_FWD_M, RSP_V_FWD_V };
  OpKind : enum { OP_READ, OP_WRITE };
  MshrKind : enum { MSHR_FILL, MSHR_CURRENT, MSHR_STREAM_WRITE };
  MshrPhase : enum { MSHR_WAIT_GO, MSHR_HAVE_GO };
  EvictKind : enum { EVICT_CLEAN, EVICT_DIRTY, EVICT_ITOM };
  PeerState : enum { PEER_I, PEER_S, PEER_M };
  DirectoryState : enum { DIR_I, DIR_S, DIR_OWNER };
  HomePhase : enum { HOME_IDLE, HOME_SNOOP, HOME_PULL };
  PeerOp : enum { PEER_READ, PEER_OWN, PEER_CURRENT };

  Tag : record
    state : CacheState;
    value : Value;
  end;

  Operation : record
    kind : OpKind;
    full : boolean;
  end;

  Mshr : record
    valid : boolean;
    kind : MshrKind;
    request : RequestOp;
    upgrade : boolean;
    holding : boolean;
    phase : MshrPhase;
    granted : CacheState;
    filled : boolean;
    value : Value;
    dirty : boolean;
    ops : array [OpIndex] of Operation;
    count : OpCount;
  end;

  EvictEntry : record
    valid : boolean;
    kind : EvictKind;
    value : Value;
    snooped : boolean;
  end;

  Request : record
    op : RequestOp;
    source : Source;
  end;

  RequestQueue : record
    count : RequestCount;
    entries : array [RequestIndex] of Request;
  end;

  GoMessage : record
    valid : boolean;
    kind : GoKind;
    state : CacheState;
    ahead : boolean;
  end;

  DataMessage : record
    valid : boolean;
    value : Value;
  end;

  PullData : record
    valid : boolean;
    value : Value;
    bogus : boolean;
  end;

  SnoopMessage : record
    valid : boolean;
    op : SnoopOp;
  end;

  SnoopReply : record
    valid : boolean;
    response : SnoopResponse;
    has_data : boolean;
    value : Value;
    current : Value;
  end;

  Peer : record
    state : PeerState;
    value : Value;
  end;

  Home : record
    phase : HomePhase;
    peer_op : PeerOp;
    pull_op : RequestOp;
    pull_from_owner : boolean;
  end;

var
  -- device
  tag : array [Line] of Tag;
  mshr : array [Line] of Mshr;
  evict : array [Line] of EvictEntry;
  clean_go : array [Line] of CleanCount;

  -- channels
  d2h_request : array [Line] of RequestQueue;
  h2d_go : array [Line] of array [Source] of GoMessage;
  h2d_data : array [Line] of DataMessage;
  h2d_snoop : array [Line] of SnoopMessage;
  d2h_snoop_reply : array [Line] of SnoopReply;
  d2h_pull : array [Line] of PullData;

  -- host
  memory : array [Line] of Value;
  directory : array [Line] of DirectoryState;
  peer : array [Line] of Peer;
  home : array [Line] of Home;

  -- value of the latest write in the global order
  latest : array [Line] of Value;

-- Helpers

function ways_used() : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for l : Line do
    if tag[l].state != ST_I | (mshr[l].valid & mshr[l].kind = MSHR_FILL) then
      n := n + 1;
    end;
  end;
  return n;
end;

function mshrs_used() : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for l : Line do
    if mshr[l].valid then n := n + 1; end;
  end;
  return n;
end;

function evicts_used() : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for l : Line do
    if evict[l].valid then n := n + 1; end;
  end;
  return n;
end;

function line_busy(l : Line) : boolean;
begin
  return mshr[l].valid | evict[l].valid;
end;

function go_ahead_of_snoop(l : Line) : boolean;
begin
  return exists s : Source do h2d_go[l][s].valid & h2d_go[l][s].ahead end;
end;

function snoop_at_device(l : Line) : boolean;
begin
  return h2d_snoop[l].valid & !go_ahead_of_snoop(l);
end;

function expects_data(op : RequestOp) : boolean;
begin
  return op = RD_CURR | op = RD_SHARED | op = RD_OWN;
end;

procedure send_request(l : Line; op : RequestOp; source : Source);
begin
  assert d2h_request[l].count < REQUEST_DEPTH "request queue overflow";
  d2h_request[l].entries[d2h_request[l].count].op := op;
  d2h_request[l].entries[d2h_request[l].count].source := source;
  d2h_request[l].count := d2h_request[l].count + 1;
end;

procedure pop_request(l : Line);
begin
  for i : RequestIndex do
    if i < d2h_request[l].count - 1 then
      d2h_request[l].entries[i] := d2h_request[l].entries[i + 1];
    end;
  end;
  undefine d2h_request[l].entries[d2h_request[l].count - 1];
  d2h_request[l].count := d2h_request[l].count - 1;
end;

procedure send_go(l : Line; source : Source; kind : GoKind; state : CacheState);
begin
  assert !h2d_go[l][source].valid "second GO in flight to one tracker";
  h2d_go[l][source].valid := true;
  h2d_go[l][source].kind := kind;
  h2d_go[l][source].state := state;
  h2d_go[l][source].ahead := false;
end;

procedure send_data(l : Line; value : Value);
begin
  assert !h2d_data[l].valid "second data message in flight";
  h2d_data[l].valid := true;
  h2d_data[l].value := value;
end;

procedure clear_go(l : Line; source : Source);
begin
  undefine h2d_go[l][source];
  h2d_go[l][source].valid := false;
end;

procedure free_mshr(l : Line);
begin
  undefine mshr[l];
  mshr[l].valid := false;
end;

procedure free_evict(l : Line);
begin
  undefine evict[l];
  evict[l].valid := false;
end;

procedure invalidate_tag(l : Line);
begin
  tag[l].state := ST_I;
  undefine tag[l].value;
end;

procedure pop_op(l : Line);
begin
  for i : OpIndex do
    if i < mshr[l].count - 1 then
      mshr[l].ops[i] := mshr[l].ops[i + 1];
    end;
  end;
  undefine mshr[l].ops[mshr[l].count - 1];
  mshr[l].count := mshr[l].count - 1;
end;

procedure open_mshr(l : Line; kind : MshrKind; request : RequestOp; upgrade : boolean;
                    op_kind : OpKind; full : boolean);
begin
  assert mshrs_used() < MSHR_COUNT "no free MSHR";
  undefine mshr[l];
  mshr[l].valid := true;
  mshr[l].kind := kind;
  mshr[l].request := request;
  mshr[l].upgrade := upgrade;
  mshr[l].holding := false;
  mshr[l].phase := MSHR_WAIT_GO;
  mshr[l].filled := false;
  mshr[l].dirty := false;
  mshr[l].count := 1;
  mshr[l].ops[0].kind := op_kind;
  if op_kind = OP_WRITE then
    mshr[l].ops[0].full := full;
  end;
  send_request(l, request, SRC_MSHR);
end;

procedure open_evict(l : Line; kind : EvictKind; value : Value; request : RequestOp);
begin
  assert !evict[l].valid & evicts_used() < EVICT_COUNT "no free eviction entry";
  evict[l].valid := true;
  evict[l].kind := kind;
  evict[l].value := value;
  evict[l].snooped := false;
  send_request(l, request, SRC_EVICT);
end;

-- The host removes the peer's copy, taking its dirty data back first.
procedure peer_invalidate(l : Line);
begin
  if peer[l].state = PEER_M then
    memory[l] := peer[l].value;
  end;
  peer[l].state := PEER_I;
  undefine peer[l].value;
end;

procedure peer_clean(l : Line);
begin
  if peer[l].state = PEER_M then
    memory[l] := peer[l].value;
    peer[l].state := PEER_S;
  end;
end;

-- A snoop in flight must arrive after every GO the home has already sent.
procedure send_snoop(l : Line; op : SnoopOp);
begin
  assert !h2d_snoop[l].valid "second snoop outstanding";
  for s : Source do
    if h2d_go[l][s].valid then
      h2d_go[l][s].ahead := true;
    end;
  end;
  h2d_snoop[l].valid := true;
  h2d_snoop[l].op := op;
end;

procedure reply_snoop(l : Line; response : SnoopResponse; has_data : boolean; value : Value);
begin
  assert !d2h_snoop_reply[l].valid "second snoop reply";
  d2h_snoop_reply[l].valid := true;
  d2h_snoop_reply[l].response := response;
  d2h_snoop_reply[l].has_data := has_data;
  if has_data then
    d2h_snoop_reply[l].value := value;
  end;
  -- The value a current read must return: the one at the time of the reply.
  if h2d_snoop[l].op = SNP_CUR then
    d2h_snoop_reply[l].current := latest[l];
  end;
  undefine h2d_snoop[l];
  h2d_snoop[l].valid := false;
end;

-- Answer a snoop from a stable cache state.
procedure reply_from_state(l : Line; state : CacheState; value : Value; may_keep : boolean);
begin
  switch h2d_snoop[l].op
  case SNP_INV:
    switch state
    case ST_M: reply_snoop(l, RSP_I_FWD_M, true, value);
    case ST_E, ST_S: reply_snoop(l, RSP_I_HIT_SE, false, 0);
    case ST_I: reply_snoop(l, RSP_I_HIT_I, false, 0);
    end;
    if may_keep then invalidate_tag(l); end;
  case SNP_DATA:
    switch state
    case ST_M:
      reply_snoop(l, RSP_S_FWD_M, true, value);
      if may_keep then tag[l].state := ST_S; end;
    case ST_E, ST_S:
      reply_snoop(l, RSP_S_HIT_SE, false, 0);
      if may_keep then tag[l].state := ST_S; end;
    case ST_I: reply_snoop(l, RSP_I_HIT_I, false, 0);
    end;
  case SNP_CUR:
    switch state
    case ST_M: reply_snoop(l, RSP_V_FWD_V, true, value);
    case ST_E, ST_S: reply_snoop(l, RSP_V_HIT_V, false, 0);
    case ST_I: reply_snoop(l, RSP_I_HIT_I, false, 0);
    end;
  end;
end;

-- Every write stores the complement of the latest value, so a write that is
-- lost, applied twice or applied to a stale copy always shows.
function new_value(l : Line) : Value;
begin
  return 1 - latest[l];
end;

procedure check_read(l : Line; value : Value);
begin
  assert value = latest[l] "read returned a stale value";
end;

-- Accelerator

ruleset l : Line; full : boolean do

  rule "write hit in E or M"
    !line_busy(l) & (tag[l].state = ST_E | tag[l].state = ST_M)
  ==>
  begin
    tag[l].state := ST_M;
    tag[l].value := new_value(l);
    latest[l] := tag[l].value;
  end;

  -- The line stays S in the array while the upgrade waits for its GO.
  rule "write hit in S opens an upgrade"
    !line_busy(l) & tag[l].state = ST_S & mshrs_used() < MSHR_COUNT
  ==>
  begin
    open_mshr(l, MSHR_FILL, (full ? RD_OWN_NO_DATA : RD_OWN), true, OP_WRITE, full);
  end;

  rule "allocating write miss"
    !line_busy(l) & tag[l].state = ST_I & ways_used() < WAY_COUNT
    & mshrs_used() < MSHR_COUNT
  ==>
  begin
    open_mshr(l, MSHR_FILL, (full ? RD_OWN_NO_DATA : RD_OWN), false, OP_WRITE, full);
  end;

  rule "streaming write miss"
    !line_busy(l) & tag[l].state = ST_I
    & (full -> evicts_used() < EVICT_COUNT) & (!full -> mshrs_used() < MSHR_COUNT)
  ==>
  begin
    if full then
      open_evict(l, EVICT_ITOM, new_value(l), ITOM_WR);
    else
      open_mshr(l, MSHR_STREAM_WRITE, RD_OWN, false, OP_WRITE, false);
    end;
  end;

  rule "write merges into MSHR"
    mshr[l].valid & mshr[l].kind = MSHR_FILL & mshr[l].count < OP_SLOTS
    & !mshr[l].holding & !snoop_at_device(l)
  ==>
  begin
    mshr[l].ops[mshr[l].count].kind := OP_WRITE;
    mshr[l].ops[mshr[l].count].full := full;
    mshr[l].count := mshr[l].count + 1;
  end;

end;

ruleset l : Line do

  rule "read hit"
    !line_busy(l) & tag[l].state != ST_I
  ==>
  begin
    check_read(l, tag[l].value);
  end;

  rule "allocating read miss"
    !line_busy(l) & tag[l].state = ST_I & ways_used() < WAY_COUNT
    & mshrs_used() < MSHR_COUNT
  ==>
  begin
    open_mshr(l, MSHR_FILL, RD_SHARED, false, OP_READ, false);
  end;

  rule "streaming read miss"
    !line_busy(l) & tag[l].state = ST_I & mshrs_used() < MSHR_COUNT
  ==>
  begin
    open_mshr(l, MSHR_CURRENT, RD_CURR, false, OP_READ, false);
  end;

  rule "read merges into MSHR"
    mshr[l].valid & mshr[l].kind = MSHR_FILL & mshr[l].count < OP_SLOTS
    & !mshr[l].holding & !snoop_at_device(l)
  ==>
  begin
    mshr[l].ops[mshr[l].count].kind := OP_READ;
    mshr[l].count := mshr[l].count + 1;
  end;

  -- Victims

  rule "clean victim sends CleanEvictNoData"
    !line_busy(l) & (tag[l].state = ST_S | tag[l].state = ST_E)
    & clean_go[l] < CLEAN_GO_LIMIT
  ==>
  begin
    invalidate_tag(l);
    clean_go[l] := clean_go[l] + 1;
    send_request(l, CLEAN_EVICT_NO_DATA, SRC_CLEAN);
  end;

  rule "exclusive victim sends CleanEvict"
    !line_busy(l) & tag[l].state = ST_E & evicts_used() < EVICT_COUNT
  ==>
  begin
    open_evict(l, EVICT_CLEAN, tag[l].value, CLEAN_EVICT);
    invalidate_tag(l);
  end;

  rule "dirty victim sends DirtyEvict"
    !line_busy(l) & tag[l].state = ST_M & evicts_used() < EVICT_COUNT
  ==>
  begin
    open_evict(l, EVICT_DIRTY, tag[l].value, DIRTY_EVICT);
    invalidate_tag(l);
  end;

  -- MSHR

  rule "MSHR takes its GO"
    h2d_go[l][SRC_MSHR].valid
  ==>
  var go : GoMessage;
  begin
    go := h2d_go[l][SRC_MSHR];
    clear_go(l, SRC_MSHR);
    if !(mshr[l].valid & mshr[l].phase = MSHR_WAIT_GO) then
      error "GO for an MSHR that waits for none";
    end;
    switch go.kind
    case GO_ERR:
      -- Unanswered operations fail; the array keeps whatever state it holds.
      assert !h2d_data[l].valid "data sent with GO-Err";
      if mshr[l].kind = MSHR_FILL & mshr[l].upgrade then
        assert tag[l].state = ST_S | tag[l].state = ST_I "upgrade over a non-S line";
      end;
      if mshr[l].holding then
        tag[l].state := ST_S;
        tag[l].value := mshr[l].value;
      end;
      free_mshr(l);
    case GO:
      switch mshr[l].request
      case RD_SHARED:
        if go.state != ST_S & go.state != ST_E then error "bad GO state for RdShared"; end;
      case RD_OWN, RD_OWN_NO_DATA:
        if go.state != ST_E & go.state != ST_M then error "bad GO state for ownership"; end;
      case RD_CURR:
        if go.state != ST_I then error "bad GO state for RdCurr"; end;
      else
        error "MSHR holds a request that takes no GO";
      end;
      mshr[l].phase := MSHR_HAVE_GO;
      mshr[l].granted := go.state;
    else
      error "MSHR got a write-pull GO";
    end;
  end;

  rule "MSHR takes its data"
    h2d_data[l].valid
  ==>
  begin
    if !(mshr[l].valid & expects_data(mshr[l].request) & !mshr[l].filled) then
      error "data for an MSHR that expects none";
    end;
    mshr[l].filled := true;
    mshr[l].value := h2d_data[l].value;
    undefine h2d_data[l];
    h2d_data[l].valid := false;
  end;

  rule "MSHR performs its next operation"
    mshr[l].valid & mshr[l].phase = MSHR_HAVE_GO & mshr[l].count > 0
    & (mshr[l].filled | (mshr[l].ops[0].kind = OP_WRITE & mshr[l].ops[0].full))
  ==>
  begin
    alias m : mshr[l]; op : mshr[l].ops[0] do
      if op.kind = OP_READ then
        if m.kind != MSHR_CURRENT then
          check_read(l, m.value);
        end;
        pop_op(l);
      elsif m.granted = ST_E | m.granted = ST_M then
        m.value := new_value(l);
        m.filled := true;
        m.dirty := true;
        latest[l] := m.value;
        pop_op(l);
      elsif m.granted = ST_S then
        -- Finding 4 of the design review: finish the reads, write S, then
        -- send the upgrade as a new request, so a snoop is answered from S.
        if FIX_UPGRADE_WRITES_S_FIRST then
          tag[l].state := ST_S;
          tag[l].value := m.value;
          m.upgrade := true;
        else
          m.holding := true;
        end;
        m.request := (op.full ? RD_OWN_NO_DATA : RD_OWN);
        m.phase := MSHR_WAIT_GO;
        undefine m.granted;
        m.filled := false;
        if !m.holding then
          undefine m.value;
        end;
        send_request(l, m.request, SRC_MSHR);
      else
        error "write merged into a non-caching MSHR";
      end;
    end;
  end;

  rule "MSHR completes"
    mshr[l].valid & mshr[l].phase = MSHR_HAVE_GO & mshr[l].count = 0
    & (mshr[l].kind = MSHR_STREAM_WRITE -> evicts_used() < EVICT_COUNT)
  ==>
  begin
    alias m : mshr[l] do
      switch m.kind
      case MSHR_FILL:
        tag[l].state := (m.dirty ? ST_M : m.granted);
        tag[l].value := m.value;
      case MSHR_STREAM_WRITE:
        -- The merged line leaves at once as a DirtyEvict.
        assert m.dirty "streaming write completed without its write";
        open_evict(l, EVICT_DIRTY, m.value, DIRTY_EVICT);
      case MSHR_CURRENT:
      end;
      free_mshr(l);
    end;
  end;

  -- Eviction buffer

  rule "eviction entry takes its GO"
    h2d_go[l][SRC_EVICT].valid
  ==>
  var go : GoMessage;
  begin
    go := h2d_go[l][SRC_EVICT];
    clear_go(l, SRC_EVICT);
    if !evict[l].valid then
      error "GO for a free eviction entry";
    end;
    switch go.kind
    case GO_WRITE_PULL:
      assert !d2h_pull[l].valid "second write-pull data in flight";
      d2h_pull[l].valid := true;
      d2h_pull[l].value := evict[l].value;
      -- A snoop took the line, so the pulled data is stale.
      d2h_pull[l].bogus := evict[l].snooped;
      free_evict(l);
    case GO_WRITE_PULL_DROP:
      if evict[l].kind = EVICT_ITOM then
        error "ItoMWr dropped";
      end;
      free_evict(l);
    else
      error "eviction entry got a GO it cannot take";
    end;
  end;

  rule "CleanEvictNoData GO arrives"
    h2d_go[l][SRC_CLEAN].valid
  ==>
  begin
    if !(h2d_go[l][SRC_CLEAN].kind = GO & h2d_go[l][SRC_CLEAN].state = ST_I) then
      error "CleanEvictNoData answered with other than GO-I";
    end;
    if clean_go[l] = 0 then
      error "GO-I with no CleanEvictNoData outstanding";
    end;
    clean_go[l] := clean_go[l] - 1;
    clear_go(l, SRC_CLEAN);
  end;

  -- Snoop engine

  rule "device answers a snoop"
    snoop_at_device(l)
    -- Finding 3 of the design review: a snoop waits while an MSHR holding
    -- its GO fills and applies its merged operations.
    & !(mshr[l].valid & mshr[l].phase = MSHR_HAVE_GO & FIX_SNOOP_WAITS_FOR_MSHR)
    & !(mshr[l].valid & mshr[l].holding)
  ==>
  begin
    if mshr[l].valid & mshr[l].phase = MSHR_HAVE_GO then
      -- Only reached with the finding 3 fix disabled.
      if mshr[l].filled then
        reply_from_state(l, (mshr[l].dirty ? ST_M : mshr[l].granted), mshr[l].value, false);
      else
        reply_from_state(l, ST_I, 0, false);
      end;
    elsif mshr[l].valid then
      -- Waiting for its GO: answer from the array (S for an upgrade, else I).
      if tag[l].state = ST_I then
        reply_from_state(l, ST_I, 0, false);
      else
        assert tag[l].state = ST_S "MSHR waits for GO over a line above S";
        reply_from_state(l, ST_S, tag[l].value, true);
      end;
    elsif evict[l].valid then
      switch evict[l].kind
      case EVICT_ITOM:
        -- Finding 7 of the design review: an ItoMWr entry does not own the
        -- line before its GO, so it keeps its data for the WritePull.
        if FIX_ITOMWR_ANSWERS_MISS then
          reply_snoop(l, RSP_I_HIT_I, false, 0);
        else
          reply_snoop(l, RSP_I_FWD_M, true, evict[l].value);
        end;
      case EVICT_DIRTY:
        if evict[l].snooped then
          reply_snoop(l, RSP_I_HIT_I, false, 0);
        else
          reply_snoop(l, RSP_I_FWD_M, true, evict[l].value);
          evict[l].snooped := true;
        end;
      case EVICT_CLEAN:
        if evict[l].snooped then
          reply_snoop(l, RSP_I_HIT_I, false, 0);
        else
          reply_snoop(l, RSP_I_HIT_SE, false, 0);
          evict[l].snooped := true;
        end;
      end;
    elsif tag[l].state = ST_I then
      reply_from_state(l, ST_I, 0, false);
    else
      reply_from_state(l, tag[l].state, tag[l].value, true);
    end;
  end;

end;

-- Host home agent

ruleset l : Line; err : boolean do

  rule "home serves a device request"
    home[l].phase = HOME_IDLE & d2h_request[l].count > 0
  ==>
  var request : Request;
  begin
    request := d2h_request[l].entries[0];
    pop_request(l);
    switch request.op
    case RD_SHARED:
      if err then
        send_go(l, request.source, GO_ERR, ST_I);
      else
        peer_clean(l);
        assert memory[l] = latest[l] "home sends stale data";
        if peer[l].state = PEER_I then
          directory[l] := DIR_OWNER;
          send_go(l, request.source, GO, ST_E);
        else
          directory[l] := DIR_S;
          send_go(l, request.source, GO, ST_S);
        end;
        send_data(l, memory[l]);
      end;
    case RD_OWN:
      if err then
        send_go(l, request.source, GO_ERR, ST_I);
      else
        peer_invalidate(l);
        assert memory[l] = latest[l] "home sends stale data";
        directory[l] := DIR_OWNER;
        send_go(l, request.source, GO, ST_M);
        send_data(l, memory[l]);
      end;
    case RD_OWN_NO_DATA:
      if err then
        send_go(l, request.source, GO_ERR, ST_I);
      else
        peer_invalidate(l);
        directory[l] := DIR_OWNER;
        send_go(l, request.source, GO, ST_E);
      end;
    case RD_CURR:
      if err then
        send_go(l, request.source, GO_ERR, ST_I);
      else
        if peer[l].state = PEER_M then
          memory[l] := peer[l].value;
        end;
        assert memory[l] = latest[l] "home sends stale data";
        send_go(l, request.source, GO, ST_I);
        send_data(l, memory[l]);
      end;
    case ITOM_WR:
      assert directory[l] = DIR_I "ItoMWr from a device that holds the line";
      peer_invalidate(l);
      send_go(l, request.source, GO_WRITE_PULL, ST_I);
      home[l].phase := HOME_PULL;
      home[l].pull_op := ITOM_WR;
      home[l].pull_from_owner := false;
    case CLEAN_EVICT_NO_DATA:
      directory[l] := DIR_I;
      send_go(l, request.source, GO, ST_I);
    case CLEAN_EVICT, DIRTY_EVICT:
      home[l].pull_from_owner := (directory[l] = DIR_OWNER);
      directory[l] := DIR_I;
      -- The host may drop a clean line, and a dirty one it no longer expects.
      if err & (request.op = CLEAN_EVICT | !home[l].pull_from_owner) then
        send_go(l, request.source, GO_WRITE_PULL_DROP, ST_I);
        home[l].pull_from_owner := false;
      else
        send_go(l, request.source, GO_WRITE_PULL, ST_I);
        home[l].phase := HOME_PULL;
        home[l].pull_op := request.op;
      end;
      if home[l].phase != HOME_PULL then
        undefine home[l].pull_from_owner;
      end;
    end;
  end;

end;

ruleset l : Line do

  rule "home takes write-pull data"
    d2h_pull[l].valid
  ==>
  begin
    if home[l].phase != HOME_PULL then
      error "write-pull data the home did not ask for";
    end;
    switch home[l].pull_op
    case ITOM_WR:
      assert !d2h_pull[l].bogus "ItoMWr data marked bogus";
      memory[l] := d2h_pull[l].value;
      latest[l] := d2h_pull[l].value;
    case DIRTY_EVICT:
      if d2h_pull[l].bogus then
        assert !home[l].pull_from_owner "owner's dirty data marked bogus";
      else
        assert home[l].pull_from_owner "write-back from a device that no longer owns the line";
        assert d2h_pull[l].value = latest[l] "write-back of a stale value";
        memory[l] := d2h_pull[l].value;
      end;
    case CLEAN_EVICT:
      if !d2h_pull[l].bogus then
        assert d2h_pull[l].value = memory[l] "clean write-back differs from memory";
      end;
    end;
    undefine d2h_pull[l];
    d2h_pull[l].valid := false;
    undefine home[l].pull_op;
    undefine home[l].pull_from_owner;
    home[l].phase := HOME_IDLE;
  end;

  rule "home takes a snoop reply"
    d2h_snoop_reply[l].valid
  ==>
  var reply : SnoopReply;
  begin
    reply := d2h_snoop_reply[l];
    undefine d2h_snoop_reply[l];
    d2h_snoop_reply[l].valid := false;
    if home[l].phase != HOME_SNOOP then
      error "snoop reply the home did not ask for";
    end;
    assert reply.has_data = (reply.response = RSP_S_FWD_M | reply.response = RSP_I_FWD_M
                             | reply.response = RSP_V_FWD_V) "snoop data does not match reply";
    switch home[l].peer_op
    case PEER_OWN:
      if !(reply.response = RSP_I_HIT_I | reply.response = RSP_I_HIT_SE
           | reply.response = RSP_I_FWD_M) then
        error "SnpInv left a device copy";
      end;
    case PEER_READ:
      if reply.response = RSP_V_HIT_V | reply.response = RSP_V_FWD_V then
        error "SnpData answered as SnpCur";
      end;
    case PEER_CURRENT:
      if reply.response = RSP_S_FWD_M | reply.response = RSP_S_HIT_SE then
        error "SnpCur answered as SnpData";
      end;
    end;
    if reply.has_data then
      if home[l].peer_op = PEER_CURRENT then
        assert reply.value = reply.current "snoop forwarded a stale value";
      else
        assert reply.value = latest[l] "snoop forwarded a stale value";
      end;
      memory[l] := reply.value;
    end;
    switch reply.response
    case RSP_I_HIT_I, RSP_I_HIT_SE, RSP_I_FWD_M:
      directory[l] := DIR_I;
    case RSP_S_HIT_SE, RSP_S_FWD_M:
      directory[l] := DIR_S;
    else
    end;
    switch home[l].peer_op
    case PEER_READ:
      peer[l].state := PEER_S;
      peer[l].value := memory[l];
    case PEER_OWN:
      -- The peer writes once it owns the line.
      peer[l].state := PEER_M;
      peer[l].value := new_value(l);
      latest[l] := peer[l].value;
    case PEER_CURRENT:
      assert memory[l] = reply.current "current read returned a stale value";
    end;
    undefine home[l].peer_op;
    home[l].phase := HOME_IDLE;
  end;

  rule "peer evicts"
    l < PEER_LINES & home[l].phase = HOME_IDLE & peer[l].state != PEER_I
  ==>
  begin
    peer_invalidate(l);
  end;

end;

-- The home snoops the device whenever its directory may hold the line, and
-- may snoop an absent device too, as an imprecise snoop filter would.
ruleset l : Line; op : PeerOp; snoop : boolean do

  rule "peer request at the home"
    l < PEER_LINES & home[l].phase = HOME_IDLE
    & ((op = PEER_READ & peer[l].state = PEER_I)
       | (op = PEER_OWN & peer[l].state != PEER_M)
       | (op = PEER_CURRENT & peer[l].state = PEER_I))
    & (snoop | directory[l] != DIR_I)
  ==>
  begin
    home[l].phase := HOME_SNOOP;
    home[l].peer_op := op;
    switch op
    case PEER_READ: send_snoop(l, SNP_DATA);
    case PEER_OWN: send_snoop(l, SNP_INV);
    case PEER_CURRENT: send_snoop(l, SNP_CUR);
    end;
  end;

  rule "peer request without a snoop"
    l < PEER_LINES & home[l].phase = HOME_IDLE & directory[l] = DIR_I & !snoop
    & ((op = PEER_READ & peer[l].state = PEER_I)
       | (op = PEER_OWN & peer[l].state != PEER_M)
       | (op = PEER_CURRENT & peer[l].state = PEER_I))
  ==>
  begin
    assert memory[l] = latest[l] "home memory is stale";
    switch op
    case PEER_READ:
      peer[l].state := PEER_S;
      peer[l].value := memory[l];
    case PEER_OWN:
      peer[l].state := PEER_M;
      peer[l].value := new_value(l);
      latest[l] := peer[l].value;
    case PEER_CURRENT:
    end;
  end;

end;

startstate "reset"
begin
  for l : Line do
    tag[l].state := ST_I;
    mshr[l].valid := false;
    evict[l].valid := false;
    clean_go[l] := 0;
    d2h_request[l].count := 0;
    for s : Source do
      h2d_go[l][s].valid := false;
    end;
    h2d_data[l].valid := false;
    h2d_snoop[l].valid := false;
    d2h_snoop_reply[l].valid := false;
    d2h_pull[l].valid := false;
    memory[l] := 0;
    latest[l] := 0;
    directory[l] := DIR_I;
    peer[l].state := PEER_I;
    home[l].phase := HOME_IDLE;
  end;
end;

-- Invariants

-- A victim still holds the line until a snoop takes it or the home has
-- served its request; after that only the GO is outstanding.
function evict_holds(l : Line) : boolean;
begin
  return evict[l].valid & evict[l].kind != EVICT_ITOM & !evict[l].snooped
       & directory[l] != DIR_I;
end;

function device_holds(l : Line) : boolean;
begin
  return tag[l].state != ST_I
       | (mshr[l].valid & mshr[l].phase = MSHR_HAVE_GO & mshr[l].kind != MSHR_CURRENT)
       | evict_holds(l);
end;

function device_owns(l : Line) : boolean;
begin
  return tag[l].state = ST_E | tag[l].state = ST_M
       | (mshr[l].valid & mshr[l].phase = MSHR_HAVE_GO
          & (mshr[l].granted = ST_E | mshr[l].granted = ST_M))
       | (evict_holds(l) & directory[l] = DIR_OWNER);
end;

invariant "one writer or many readers"
  forall l : Line do
    (device_owns(l) -> peer[l].state = PEER_I)
    & (peer[l].state = PEER_M -> !device_holds(l))
  end;

invariant "device copies hold the latest value"
  forall l : Line do
    -- The way holds the MSHR's working copy once the MSHR has its GO.
    (tag[l].state != ST_I & !(mshr[l].valid & mshr[l].phase = MSHR_HAVE_GO)
     -> tag[l].value = latest[l])
    & (evict_holds(l) -> evict[l].value = latest[l])
    & (mshr[l].valid & mshr[l].phase = MSHR_HAVE_GO & mshr[l].kind != MSHR_CURRENT
       & mshr[l].filled -> mshr[l].value = latest[l])
  end;

invariant "peer copy holds the latest value"
  forall l : Line do
    peer[l].state != PEER_I -> peer[l].value = latest[l]
  end;

invariant "ways are not overcommitted"
  ways_used() <= WAY_COUNT;

-- Every request, snoop and write-pull can still be brought to an end.
liveness "everything outstanding completes"
  forall l : Line do
    !mshr[l].valid & !evict[l].valid & clean_go[l] = 0
    & d2h_request[l].count = 0 & home[l].phase = HOME_IDLE
    & !h2d_snoop[l].valid & !d2h_snoop_reply[l].valid
  end;
