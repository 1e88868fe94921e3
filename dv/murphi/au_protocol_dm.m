-- Device-host protocol, device-memory lines with bias and flips

const
  LINE_COUNT : 2;
  REQUEST_DEPTH : 2;

  -- Set false to replay finding 2 of the design review: the host answers a
  -- recall before its write-back has reached device memory.
  FIX_GO_AFTER_WRITEBACK : true;

  -- Set false to replay the flip hang of dm_random_mixed seed 7: the cancel
  -- of a caching M2S read is a request through the home's single flip
  -- request register, which the flip engine takes only while the flip to
  -- device bias runs (or, when it has ended, as the start of a flip to host
  -- bias). With the fix, the bias lookup of the read cancels the flip.
  FIX_LOOKUP_CANCEL : true;
  -- With FIX_LOOKUP_CANCEL false, set false to leave out the cancel that
  -- reaches an idle engine, so that the search shows the register's deadlock
  -- rather than the stale host copy that such a cancel leaves.
  LATE_CANCEL_STARTS_FLIP : true;

  -- Home read trackers (DRS class) and M2S request credits, and the lines of
  -- the second granule, whose caching reads wait for its flip to host bias.
  -- With two trackers a read can find one free beside a waiting read, but
  -- the search then runs far past five minutes.
  TRACKERS : 1;
  M2S_CREDITS : 1;
  OTHER_LINES : 2;

  -- Set false to let a flip to device bias run on while a home flip request
  -- of another granule waits for the engine.
  FIX_PREEMPT : true;
  -- Set false for the broad preempt, which cancels whenever the home's flip
  -- request waits. The narrow one cancels only while the intake is blocked:
  -- a read waits in the M2S request buffer and every tracker is taken.
  PREEMPT_NARROW : true;
  -- Set false to make a cancelled flip to device bias wait for the GO of
  -- every recall it has sent before the engine is free.
  FIX_DRAIN : true;

  -- Set false to unblock the granule in the step that writes device bias,
  -- while a host write that the home decided as host bias still waits for
  -- the host-path memory master. With the fix, the granule stays blocked
  -- until every such write has been taken by the memory ports.
  FIX_HOST_WRITE_FENCE : true;

  -- Set true for the home's host operations in the tag pipeline: the host
  -- keeps a MemRd with SnpCur and a MemWr or MemWrPtl of each line
  -- outstanding together. The granule is then in device bias from reset,
  -- and the flips of the other configuration, the second granule, D2H
  -- traffic and the peer's caching are left out.
  HOME_PIPELINE : false;
  -- Set false to let a host operation pass S3 while another home tracker
  -- holds the merged write data of its line.
  FIX_HELD_LINE_RETRY : true;
  -- Set true to make a host write retry at S3 also while a host read of its
  -- line holds the line.
  WRITE_WAITS_FOR_READ : false;
  -- Set true to keep a write's hold on its line until its Cmp is sent,
  -- rather than until memory's B.
  HOLD_UNTIL_CMP : false;
  -- Set true to keep a read's hold on its line until its DRS is sent,
  -- rather than until its data is in hand.
  READ_HOLD_UNTIL_DRS : false;
  -- Set true to withhold every S2M DRS or NDR credit from the home.
  DRS_STARVED : false;
  NDR_STARVED : false;
  -- With HOME_PIPELINE, set true to let one flip of the granule to host bias
  -- be requested at any time. Host accesses after it go to memory, and the
  -- accelerator then stays idle.
  HOME_FLIP : false;
  -- Set false to start the walk of that flip while a host access still holds
  -- a line of the granule.
  FLIP_WAITS_FOR_HOLDS : true;

type
  Line : scalarset(LINE_COUNT);
  OtherLine : scalarset(OTHER_LINES);
  -- Bit 0 stands for byte 0 of the line, bit 1 for the other bytes
  Value : 0..3;
  RequestIndex : 0..REQUEST_DEPTH-1;
  RequestCount : 0..REQUEST_DEPTH;
  ReadCount : 0..LINE_COUNT+OTHER_LINES;

  CacheState : enum { ST_I, ST_E, ST_M };
  RequestOp : enum { RD_CURR, RD_OWN, RD_OWN_NO_DATA, ITOM_WR, DIRTY_EVICT };
  Source : enum { SRC_MSHR, SRC_EVICT, SRC_FLIP };
  GoKind : enum { GO, GO_WRITE_PULL };
  GoState : enum { GO_I, GO_E, GO_M };
  MshrKind : enum { MSHR_CURRENT, MSHR_STREAM_WRITE };
  EvictKind : enum { EVICT_DIRTY, EVICT_ITOM };
  SnoopType : enum { SNP_DATA, SNP_INV, SNP_CUR };
  M2SOp : enum { MEM_RD, MEM_WR };
  WriteKind : enum { WRITE_BACK, WRITE_NEW };
  S2MKind : enum { S2M_NDR, S2M_DRS };
  Bias : enum { BIAS_HOST, BIAS_DEVICE };
  -- FLIP_FENCE: device bias is written, and the granule stays blocked until
  -- the home's host-bias writes of it have reached the memory ports.
  -- FLIP_HOST_WAIT: a flip to host bias has blocked the granule and waits
  -- for the lines that the home holds.
  FlipState : enum { FLIP_NONE, FLIP_TO_DEVICE, FLIP_HOST_WAIT, FLIP_TO_HOST, FLIP_FENCE };
  RecallState : enum { RECALL_IDLE, RECALL_SENT, RECALL_DONE };
  -- The home's flip request register, and a caching read of the second
  -- granule: in the M2S request buffer, in a tracker that wants a flip
  -- request, or in a tracker that waits for the flip's end
  FlipRegister : enum { REG_EMPTY, REG_OTHER, REG_CANCEL };
  OtherRead : enum { OTHER_NONE, OTHER_BUFFER, OTHER_WANT, OTHER_WAIT };
  -- An M2S read waits at the host for a credit, in the request buffer for a
  -- tracker, or in its tracker
  M2SPlace : enum { PLACE_HOST, PLACE_BUFFER, PLACE_TRACKER };
  PeerState : enum { PEER_I, PEER_S, PEER_M };
  HomePhase : enum { HOME_IDLE, HOME_MEMORY, HOME_PULL, HOME_DEVICE_OWNS };
  -- A host read or write: in its tracker before S3, holding its line and
  -- waiting for the host-path master, or waiting for its S2M credit. The
  -- line is free again in that last state. READ_HOST and WRITE_HOST wait for
  -- the master after a host-bias lookup and hold no line.
  HostReadState : enum { READ_NONE, READ_TRACKER, READ_MEMORY, READ_HOST, READ_ANSWER };
  HostWriteState : enum { WRITE_NONE, WRITE_TRACKER, WRITE_MEMORY, WRITE_HOST, WRITE_ANSWER };
  HomeTask : enum { TASK_PEER_READ, TASK_PEER_OWN, TASK_PEER_CURRENT, TASK_PEER_WRITEBACK,
                    TASK_HOST_WRITE, TASK_RD_CURR, TASK_RD_OWN, TASK_RECALL,
                    TASK_ITOM_WR, TASK_DIRTY_EVICT };

  Tag : record
    state : CacheState;
    value : Value;
  end;

  Mshr : record
    valid : boolean;
    kind : MshrKind;
    have_go : boolean;
    filled : boolean;
    value : Value;
  end;

  EvictEntry : record
    valid : boolean;
    kind : EvictKind;
    value : Value;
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
    state : GoState;
  end;

  DataMessage : record
    valid : boolean;
    value : Value;
  end;

  -- A write that the home decided as host bias is queued for the host-path
  -- master, whose AW the memory may hold, and is performed when the master
  -- takes it
  M2SMessage : record
    valid : boolean;
    op : M2SOp;
    snoop : SnoopType;
    place : M2SPlace;
    value : Value;
    kind : WriteKind;
    queued : boolean;
  end;

  S2MMessage : record
    valid : boolean;
    kind : S2MKind;
    value : Value;
    current : Value;
  end;

  Peer : record
    state : PeerState;
    value : Value;
  end;

  Home : record
    phase : HomePhase;
    task : HomeTask;
    value : Value;
  end;

  -- Values of the line while the read was outstanding and before it took
  -- its data, every one of which it may return
  HostRead : record
    state : HostReadState;
    allowed : array [Value] of boolean;
  end;

  HostWrite : record
    state : HostWriteState;
    partial : boolean;
    value : Value;
  end;

var
  -- device
  tag : array [Line] of Tag;
  mshr : array [Line] of Mshr;
  evict : array [Line] of EvictEntry;
  dram : array [Line] of Value;

  -- one granule holds both lines
  bias : Bias;
  flip : FlipState;
  flip_cancelled : boolean;
  recall : array [Line] of RecallState;
  software_saw_cancel : boolean;
  -- recalls of a cancelled flip still outstanding, the granule blocked
  draining : boolean;

  -- second granule, its flip to host bias, and the home's flip register
  other_read : array [OtherLine] of OtherRead;
  other_bias : Bias;
  flip_reg : FlipRegister;
  flip_reg_line : Line;
  cancel_wait : array [Line] of boolean;

  -- channels
  d2h_request : array [Line] of RequestQueue;
  h2d_go : array [Line] of array [Source] of GoMessage;
  h2d_data : array [Line] of DataMessage;
  d2h_pull : array [Line] of DataMessage;
  m2s : array [Line] of M2SMessage;
  s2m : array [Line] of S2MMessage;

  -- host
  peer : array [Line] of Peer;
  home : array [Line] of Home;
  host_read : array [Line] of HostRead;
  host_write : array [Line] of HostWrite;

  latest : array [Line] of Value;

-- Helpers

function new_value(l : Line) : Value;
begin
  return 3 - latest[l];
end;

-- A MemWrPtl whose mask leaves byte 0 clear
function partial_value(value : Value) : Value;
begin
  if value >= 2 then
    return value - 2;
  else
    return value + 2;
  end;
end;

procedure set_latest(l : Line; value : Value);
begin
  latest[l] := value;
  if host_read[l].state = READ_TRACKER | host_read[l].state = READ_MEMORY
     | host_read[l].state = READ_HOST then
    host_read[l].allowed[value] := true;
  end;
end;

-- An access that was decided in device bias has left its hold before the
-- flip to host bias ends, so an answer that waits in host bias holds nothing.
function write_holds_line(l : Line) : boolean;
begin
  return host_write[l].state = WRITE_MEMORY
         | (HOLD_UNTIL_CMP & bias = BIAS_DEVICE & host_write[l].state = WRITE_ANSWER);
end;

function read_holds_line(l : Line) : boolean;
begin
  return host_read[l].state = READ_MEMORY
         | (READ_HOLD_UNTIL_DRS & bias = BIAS_DEVICE & host_read[l].state = READ_ANSWER);
end;

-- Accelerator operations retry while a home tracker holds their line
function home_holds_line(l : Line) : boolean;
begin
  return write_holds_line(l) | read_holds_line(l);
end;

function granule_open() : boolean;
begin
  return flip = FLIP_NONE & !draining;
end;

-- The flip engine runs one flip at a time. The second granule's flip is a
-- single step, so the engine is idle whenever the first granule has no flip.
function engine_idle() : boolean;
begin
  return flip = FLIP_NONE;
end;

function host_write_queued() : boolean;
begin
  return exists l : Line do m2s[l].valid & m2s[l].op = MEM_WR & m2s[l].queued end;
end;

function credits_used() : ReadCount;
var count : ReadCount;
begin
  count := 0;
  for l : Line do
    if m2s[l].valid & m2s[l].op = MEM_RD & m2s[l].place = PLACE_BUFFER then
      count := count + 1;
    end;
  end;
  for o : OtherLine do
    if other_read[o] = OTHER_BUFFER then
      count := count + 1;
    end;
  end;
  return count;
end;

function trackers_used() : ReadCount;
var count : ReadCount;
begin
  count := 0;
  for l : Line do
    if m2s[l].valid & m2s[l].op = MEM_RD & m2s[l].place = PLACE_TRACKER then
      count := count + 1;
    end;
  end;
  for o : OtherLine do
    if other_read[o] = OTHER_WANT | other_read[o] = OTHER_WAIT then
      count := count + 1;
    end;
  end;
  return count;
end;

function intake_blocked() : boolean;
begin
  return credits_used() > 0 & trackers_used() = TRACKERS;
end;

function host_bias_ops_pending() : boolean;
begin
  return exists l : Line do mshr[l].valid | evict[l].valid end;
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

procedure send_go(l : Line; source : Source; kind : GoKind; state : GoState);
begin
  assert !h2d_go[l][source].valid "second GO in flight to one tracker";
  h2d_go[l][source].valid := true;
  h2d_go[l][source].kind := kind;
  h2d_go[l][source].state := state;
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

-- A read crosses the port when it has a credit, and goes on into a tracker
-- when one is free. A caching read of the flipping granule cancels the flip
-- as it crosses, before it has a tracker.
procedure cross_port(l : Line);
begin
  if credits_used() < M2S_CREDITS then
    if FIX_LOOKUP_CANCEL & flip = FLIP_TO_DEVICE & m2s[l].snoop != SNP_CUR then
      flip_cancelled := true;
    end;
    if trackers_used() < TRACKERS then
      m2s[l].place := PLACE_TRACKER;
    else
      m2s[l].place := PLACE_BUFFER;
    end;
  end;
end;

procedure send_m2s(l : Line; op : M2SOp; snoop : SnoopType; value : Value; kind : WriteKind);
begin
  assert !m2s[l].valid "second M2S request outstanding";
  m2s[l].valid := true;
  m2s[l].op := op;
  m2s[l].queued := false;
  if op = MEM_RD then
    m2s[l].snoop := snoop;
    m2s[l].place := PLACE_HOST;
    cross_port(l);
  else
    m2s[l].value := value;
    m2s[l].kind := kind;
  end;
end;

procedure reply_s2m(l : Line; kind : S2MKind; value : Value);
begin
  assert !s2m[l].valid "second S2M response outstanding";
  s2m[l].valid := true;
  s2m[l].kind := kind;
  if kind = S2M_DRS then
    s2m[l].value := value;
    s2m[l].current := latest[l];
  end;
  undefine m2s[l];
  m2s[l].valid := false;
end;

procedure home_wait_memory(l : Line; task : HomeTask);
begin
  home[l].phase := HOME_MEMORY;
  home[l].task := task;
end;

procedure home_idle(l : Line);
begin
  undefine home[l];
  home[l].phase := HOME_IDLE;
end;

procedure invalidate_tag(l : Line);
begin
  tag[l].state := ST_I;
  undefine tag[l].value;
end;

-- Recalls still outstanding when a cancelled flip ends are drained after it
procedure end_flip();
begin
  flip := FLIP_NONE;
  undefine flip_cancelled;
  draining := false;
  for l : Line do
    if recall[l] = RECALL_SENT then
      draining := true;
    else
      recall[l] := RECALL_IDLE;
    end;
  end;
end;

-- Accelerator, device bias: the device is the home and needs no host message

ruleset l : Line do

  rule "device-bias read hit"
    bias = BIAS_DEVICE & granule_open() & !home_holds_line(l) & tag[l].state != ST_I
  ==>
  begin
    assert tag[l].value = latest[l] "read returned a stale value";
  end;

  rule "device-bias read miss fills"
    bias = BIAS_DEVICE & granule_open() & !home_holds_line(l) & tag[l].state = ST_I
  ==>
  begin
    assert dram[l] = latest[l] "fill read a stale value";
    tag[l].state := ST_E;
    tag[l].value := dram[l];
  end;

  rule "device-bias write"
    bias = BIAS_DEVICE & granule_open() & !home_holds_line(l)
  ==>
  begin
    if tag[l].state = ST_I then
      assert dram[l] = latest[l] "partial write merged into a stale line";
    end;
    tag[l].state := ST_M;
    tag[l].value := new_value(l);
    set_latest(l, tag[l].value);
  end;

  rule "device-bias direct write"
    bias = BIAS_DEVICE & granule_open() & !home_holds_line(l) & tag[l].state = ST_I
  ==>
  begin
    dram[l] := new_value(l);
    set_latest(l, dram[l]);
  end;

  rule "device-bias victim"
    tag[l].state != ST_I & flip != FLIP_TO_HOST & !home_holds_line(l)
  ==>
  begin
    if tag[l].state = ST_M then
      dram[l] := tag[l].value;
    end;
    invalidate_tag(l);
  end;

  -- Accelerator, host bias: never cached, reaches the host over D2H

  rule "host-bias read sends RdCurr"
    !HOME_PIPELINE & bias = BIAS_HOST & granule_open() & !mshr[l].valid & !evict[l].valid
  ==>
  begin
    mshr[l].valid := true;
    mshr[l].kind := MSHR_CURRENT;
    mshr[l].have_go := false;
    mshr[l].filled := false;
    send_request(l, RD_CURR, SRC_MSHR);
  end;

  rule "host-bias full write sends ItoMWr"
    !HOME_PIPELINE & bias = BIAS_HOST & granule_open() & !mshr[l].valid & !evict[l].valid
  ==>
  begin
    evict[l].valid := true;
    evict[l].kind := EVICT_ITOM;
    evict[l].value := new_value(l);
    send_request(l, ITOM_WR, SRC_EVICT);
  end;

  rule "host-bias partial write sends RdOwn"
    !HOME_PIPELINE & bias = BIAS_HOST & granule_open() & !mshr[l].valid & !evict[l].valid
  ==>
  begin
    mshr[l].valid := true;
    mshr[l].kind := MSHR_STREAM_WRITE;
    mshr[l].have_go := false;
    mshr[l].filled := false;
    send_request(l, RD_OWN, SRC_MSHR);
  end;

  rule "MSHR takes its GO"
    h2d_go[l][SRC_MSHR].valid
  ==>
  var go : GoMessage;
  begin
    go := h2d_go[l][SRC_MSHR];
    clear_go(l, SRC_MSHR);
    if !(mshr[l].valid & !mshr[l].have_go) then
      error "GO for an MSHR that waits for none";
    end;
    if go.kind != GO
       | (mshr[l].kind = MSHR_CURRENT & go.state != GO_I)
       | (mshr[l].kind = MSHR_STREAM_WRITE & go.state = GO_I) then
      error "GO does not match the request";
    end;
    mshr[l].have_go := true;
  end;

  rule "MSHR takes its data"
    h2d_data[l].valid
  ==>
  begin
    if !(mshr[l].valid & !mshr[l].filled) then
      error "data for an MSHR that expects none";
    end;
    mshr[l].filled := true;
    mshr[l].value := h2d_data[l].value;
    undefine h2d_data[l];
    h2d_data[l].valid := false;
  end;

  -- The partial write merges with ownership and leaves at once as a DirtyEvict.
  rule "MSHR completes"
    mshr[l].valid & mshr[l].have_go & mshr[l].filled & !evict[l].valid
  ==>
  begin
    if mshr[l].kind = MSHR_STREAM_WRITE then
      assert mshr[l].value = latest[l] "partial write merged into a stale line";
      evict[l].valid := true;
      evict[l].kind := EVICT_DIRTY;
      evict[l].value := new_value(l);
      set_latest(l, evict[l].value);
      send_request(l, DIRTY_EVICT, SRC_EVICT);
    end;
    undefine mshr[l];
    mshr[l].valid := false;
  end;

  rule "eviction entry takes its GO"
    h2d_go[l][SRC_EVICT].valid
  ==>
  begin
    if !evict[l].valid | h2d_go[l][SRC_EVICT].kind != GO_WRITE_PULL then
      error "unexpected GO at the eviction buffer";
    end;
    clear_go(l, SRC_EVICT);
    assert !d2h_pull[l].valid "second write-pull data in flight";
    d2h_pull[l].valid := true;
    d2h_pull[l].value := evict[l].value;
    undefine evict[l];
    evict[l].valid := false;
  end;

  -- Flip to device bias

  rule "recall sends RdOwnNoData"
    flip = FLIP_TO_DEVICE & !flip_cancelled & !host_bias_ops_pending()
    & !draining & recall[l] = RECALL_IDLE
  ==>
  begin
    recall[l] := RECALL_SENT;
    send_request(l, RD_OWN_NO_DATA, SRC_FLIP);
  end;

  rule "recall takes its GO"
    h2d_go[l][SRC_FLIP].valid
  ==>
  begin
    if recall[l] != RECALL_SENT
       | h2d_go[l][SRC_FLIP].kind != GO | h2d_go[l][SRC_FLIP].state = GO_I then
      error "unexpected GO for a recall";
    end;
    clear_go(l, SRC_FLIP);
    if draining then
      -- A recall of the cancelled flip: a later flip recalls the line again
      recall[l] := RECALL_IDLE;
      draining := exists m : Line do recall[m] = RECALL_SENT end;
    else
      recall[l] := RECALL_DONE;
    end;
  end;

  -- Flip to host bias: write back and drop every copy, no host message

  rule "flip to host walks a line"
    flip = FLIP_TO_HOST & tag[l].state != ST_I
  ==>
  begin
    if tag[l].state = ST_M then
      dram[l] := tag[l].value;
    end;
    invalidate_tag(l);
  end;

  -- Device-memory home

  rule "M2S read crosses the port"
    m2s[l].valid & m2s[l].op = MEM_RD & m2s[l].place = PLACE_HOST
    & credits_used() < M2S_CREDITS
  ==>
  begin
    cross_port(l);
  end;

  rule "M2S read takes a tracker"
    m2s[l].valid & m2s[l].op = MEM_RD & m2s[l].place = PLACE_BUFFER
    & trackers_used() < TRACKERS
  ==>
  begin
    m2s[l].place := PLACE_TRACKER;
  end;

  rule "device memory serves M2S"
    m2s[l].valid & !m2s[l].queued
    & (m2s[l].op = MEM_WR | m2s[l].place = PLACE_TRACKER)
    & !cancel_wait[l]
    & flip != FLIP_TO_HOST
    & !(bias = BIAS_DEVICE & m2s[l].op = MEM_RD & m2s[l].snoop != SNP_CUR)
  ==>
  begin
    alias request : m2s[l] do
      if !FIX_LOOKUP_CANCEL & request.op = MEM_RD & bias = BIAS_HOST
         & flip = FLIP_TO_DEVICE & request.snoop != SNP_CUR then
        -- Without the fix the read waits to send its cancel through the
        -- flip register.
        cancel_wait[l] := true;
      elsif request.op = MEM_RD then
        if bias = BIAS_DEVICE then
          -- SnpCur: a dirty device copy supplies the data.
          if tag[l].state = ST_M then
            reply_s2m(l, S2M_DRS, tag[l].value);
          else
            reply_s2m(l, S2M_DRS, dram[l]);
          end;
        else
          -- A caching read cancels a running flip to device bias.
          if flip = FLIP_TO_DEVICE & request.snoop != SNP_CUR then
            flip_cancelled := true;
          end;
          assert tag[l].state = ST_I "device caches a host-bias line";
          reply_s2m(l, S2M_DRS, dram[l]);
        end;
      elsif bias = BIAS_DEVICE then
        -- The host bytes merge into the dirty copy, and the whole line goes
        -- to memory through the write table, which orders later fills.
        assert request.kind = WRITE_NEW "host write-back to a device-bias line";
        set_latest(l, request.value);
        invalidate_tag(l);
        dram[l] := request.value;
        reply_s2m(l, S2M_NDR, 0);
      else
        -- Host bias: the write waits for the host-path master.
        request.queued := true;
      end;
    end;
  end;

  -- The host-path master takes a host-bias write into the write table, and
  -- from then on a fill of the line waits for it. The memory may hold the
  -- write for any time before.
  rule "host-path master takes a host-bias write"
    m2s[l].valid & m2s[l].op = MEM_WR & m2s[l].queued
  ==>
  begin
    alias request : m2s[l] do
      if request.kind = WRITE_BACK then
        assert request.value = latest[l] "host write-back of a stale value";
      else
        set_latest(l, request.value);
      end;
      assert tag[l].state = ST_I "host-bias write reached memory under a device copy";
      dram[l] := request.value;
    end;
    reply_s2m(l, S2M_NDR, 0);
  end;

  -- Without the fix: the read's cancel waits for the flip register, and the
  -- engine takes it while the flip of its granule runs. A cancel that
  -- reaches an idle engine starts a flip to host bias, and the read goes on
  -- at once as in the RTL.
  rule "home loads a cancel into the flip register"
    cancel_wait[l] & flip_reg = REG_EMPTY
  ==>
  begin
    flip_reg := REG_CANCEL;
    flip_reg_line := l;
  end;

  rule "engine takes a cancel"
    flip_reg = REG_CANCEL & flip_reg_line = l
    & (flip = FLIP_TO_DEVICE | (LATE_CANCEL_STARTS_FLIP & engine_idle()))
  ==>
  begin
    if flip = FLIP_TO_DEVICE then
      flip_cancelled := true;
    elsif bias = BIAS_DEVICE then
      flip := FLIP_TO_HOST;
    end;
    flip_reg := REG_EMPTY;
    undefine flip_reg_line;
    cancel_wait[l] := false;
    assert tag[l].state = ST_I | bias = BIAS_DEVICE "device caches a host-bias line";
    reply_s2m(l, S2M_DRS, dram[l]);
  end;

end;

-- Second granule. A caching host read of one of its lines takes a credit and
-- then a tracker. In device bias it asks for a flip to host bias through the
-- flip register and waits for the flip's end, and in host bias it is served
-- at once. The reads are sent only while a flip to device bias of the first
-- granule runs and has not been cancelled. The flip to host bias is one step
-- of the idle engine, and software's flip back to device bias is part of the
-- step that serves the last read.

-- Software flips the granule back to device bias once its last read is
-- served, in the same step.
procedure serve_other_read(o : OtherLine);
begin
  other_read[o] := OTHER_NONE;
  if forall p : OtherLine do other_read[p] = OTHER_NONE end then
    other_bias := BIAS_DEVICE;
  end;
end;

ruleset o : OtherLine do

  rule "host sends a caching read to the second granule"
    other_read[o] = OTHER_NONE & flip = FLIP_TO_DEVICE & !flip_cancelled
    & credits_used() < M2S_CREDITS
  ==>
  begin
    other_read[o] := OTHER_BUFFER;
  end;

  rule "second-granule read takes a tracker and looks up its bias"
    other_read[o] = OTHER_BUFFER & trackers_used() < TRACKERS
  ==>
  begin
    if other_bias = BIAS_DEVICE then
      other_read[o] := OTHER_WANT;
    else
      serve_other_read(o);
    end;
  end;

  rule "second-granule read loads the flip register"
    other_read[o] = OTHER_WANT & flip_reg = REG_EMPTY
  ==>
  begin
    flip_reg := REG_OTHER;
    other_read[o] := OTHER_WAIT;
  end;

  rule "second-granule read is served after the flip"
    other_read[o] = OTHER_WAIT & other_bias = BIAS_HOST
  ==>
  begin
    serve_other_read(o);
  end;

end;

-- The home's request preempts a flip to device bias of the first granule.
-- The RTL's wait for a blocked intake is left out, because the rule may
-- fire at any point of the blocked interval.
rule "home flip request preempts a flip to device bias"
  FIX_PREEMPT & flip_reg = REG_OTHER & flip = FLIP_TO_DEVICE & !flip_cancelled
  & (!PREEMPT_NARROW | intake_blocked())
==>
begin
  flip_cancelled := true;
end;

rule "engine flips the second granule to host bias"
  flip_reg = REG_OTHER & engine_idle()
==>
begin
  flip_reg := REG_EMPTY;
  other_bias := BIAS_HOST;
end;

rule "software starts a flip to device bias"
  !HOME_PIPELINE & bias = BIAS_HOST & engine_idle() & flip_reg = REG_EMPTY
==>
begin
  flip := FLIP_TO_DEVICE;
  flip_cancelled := false;
  software_saw_cancel := false;
end;

rule "flip to device bias ends"
  flip = FLIP_TO_DEVICE
  & (flip_cancelled & (FIX_DRAIN | forall l : Line do recall[l] != RECALL_SENT end)
     | !flip_cancelled & forall l : Line do recall[l] = RECALL_DONE end)
==>
begin
  if flip_cancelled then
    software_saw_cancel := true;
    end_flip();
  else
    bias := BIAS_DEVICE;
    if FIX_HOST_WRITE_FENCE then
      flip := FLIP_FENCE;
    else
      end_flip();
    end;
  end;
end;

-- The granule is unblocked once no write decided as host bias waits for the
-- memory ports. Writes that arrive meanwhile find device bias.
rule "fence of a flip to device bias ends"
  flip = FLIP_FENCE & !host_write_queued()
==>
begin
  end_flip();
end;

rule "flip to host bias starts"
  !HOME_PIPELINE & bias = BIAS_DEVICE & engine_idle()
==>
begin
  flip := FLIP_TO_HOST;
end;

-- Software's flip request, or a caching MemRd or a MemInv with SnpInv of the
-- granule, whose own wait for the flip is left out
rule "flip to host bias is requested"
  HOME_PIPELINE & HOME_FLIP & bias = BIAS_DEVICE & flip = FLIP_NONE
==>
begin
  flip := FLIP_HOST_WAIT;
end;

-- Start the walk once no host access holds a line of the granule
rule "flip to host bias stops waiting for held lines"
  flip = FLIP_HOST_WAIT
  & (!FLIP_WAITS_FOR_HOLDS | forall l : Line do !home_holds_line(l) end)
==>
begin
  flip := FLIP_TO_HOST;
end;

rule "flip to host bias ends"
  flip = FLIP_TO_HOST & forall l : Line do tag[l].state = ST_I end
==>
begin
  bias := BIAS_HOST;
  end_flip();
end;

-- Host home agent

ruleset l : Line do

  rule "home serves a device request"
    home[l].phase = HOME_IDLE & d2h_request[l].count > 0
    | home[l].phase = HOME_DEVICE_OWNS & d2h_request[l].count > 0
  ==>
  var request : Request;
  begin
    request := d2h_request[l].entries[0];
    pop_request(l);
    if home[l].phase = HOME_DEVICE_OWNS & request.op != DIRTY_EVICT then
      error "device request while the device owns the line";
    end;
    switch request.op
    case RD_CURR:
      if peer[l].state = PEER_M then
        send_go(l, request.source, GO, GO_I);
        send_data(l, peer[l].value);
      else
        send_m2s(l, MEM_RD, SNP_CUR, 0, WRITE_NEW);
        home_wait_memory(l, TASK_RD_CURR);
      end;
    case RD_OWN:
      if peer[l].state = PEER_M then
        -- The dirty peer copy goes to the device, which writes it back.
        send_go(l, request.source, GO, GO_M);
        send_data(l, peer[l].value);
        home[l].phase := HOME_DEVICE_OWNS;
      else
        send_m2s(l, MEM_RD, SNP_CUR, 0, WRITE_NEW);
        home_wait_memory(l, TASK_RD_OWN);
      end;
      peer[l].state := PEER_I;
      undefine peer[l].value;
    case RD_OWN_NO_DATA:
      if peer[l].state = PEER_M then
        send_m2s(l, MEM_WR, SNP_CUR, peer[l].value, WRITE_BACK);
        if FIX_GO_AFTER_WRITEBACK then
          home_wait_memory(l, TASK_RECALL);
        else
          send_go(l, request.source, GO, GO_E);
          home_wait_memory(l, TASK_PEER_WRITEBACK);
        end;
      else
        send_go(l, request.source, GO, GO_E);
      end;
      peer[l].state := PEER_I;
      undefine peer[l].value;
    case ITOM_WR:
      peer[l].state := PEER_I;
      undefine peer[l].value;
      send_go(l, request.source, GO_WRITE_PULL, GO_I);
      home[l].phase := HOME_PULL;
      home[l].task := TASK_ITOM_WR;
    case DIRTY_EVICT:
      if home[l].phase != HOME_DEVICE_OWNS then
        error "DirtyEvict of a line the device does not own";
      end;
      send_go(l, request.source, GO_WRITE_PULL, GO_I);
      home[l].phase := HOME_PULL;
      home[l].task := TASK_DIRTY_EVICT;
    end;
  end;

  rule "home takes write-pull data"
    d2h_pull[l].valid
  ==>
  begin
    if home[l].phase != HOME_PULL then
      error "write-pull data the home did not ask for";
    end;
    if home[l].task = TASK_ITOM_WR then
      send_m2s(l, MEM_WR, SNP_CUR, d2h_pull[l].value, WRITE_NEW);
    else
      send_m2s(l, MEM_WR, SNP_CUR, d2h_pull[l].value, WRITE_BACK);
    end;
    home_wait_memory(l, home[l].task);
    undefine d2h_pull[l];
    d2h_pull[l].valid := false;
  end;

  rule "home takes an S2M response"
    s2m[l].valid
  ==>
  var response : S2MMessage;
  begin
    response := s2m[l];
    undefine s2m[l];
    s2m[l].valid := false;
    if home[l].phase != HOME_MEMORY then
      error "S2M response the home did not ask for";
    end;
    switch home[l].task
    case TASK_PEER_READ, TASK_PEER_OWN, TASK_PEER_CURRENT, TASK_RD_CURR, TASK_RD_OWN:
      if response.kind != S2M_DRS then error "read answered without data"; end;
      assert response.value = response.current "device memory returned a stale value";
    else
      if response.kind != S2M_NDR then error "write answered with data"; end;
    end;
    switch home[l].task
    case TASK_PEER_READ:
      peer[l].state := PEER_S;
      peer[l].value := response.value;
      home_idle(l);
    case TASK_PEER_OWN:
      peer[l].state := PEER_M;
      peer[l].value := new_value(l);
      set_latest(l, peer[l].value);
      home_idle(l);
    case TASK_RD_CURR:
      send_go(l, SRC_MSHR, GO, GO_I);
      send_data(l, response.value);
      home_idle(l);
    case TASK_RD_OWN:
      send_go(l, SRC_MSHR, GO, GO_M);
      send_data(l, response.value);
      undefine home[l];
      home[l].phase := HOME_DEVICE_OWNS;
    case TASK_RECALL:
      send_go(l, SRC_FLIP, GO, GO_E);
      home_idle(l);
    else
      home_idle(l);
    end;
  end;

  -- Host CPU traffic to device memory, through M2S only

  rule "peer caching read"
    !HOME_PIPELINE & home[l].phase = HOME_IDLE & peer[l].state = PEER_I
  ==>
  begin
    send_m2s(l, MEM_RD, SNP_DATA, 0, WRITE_NEW);
    home_wait_memory(l, TASK_PEER_READ);
  end;

  rule "peer read for ownership"
    !HOME_PIPELINE & home[l].phase = HOME_IDLE & peer[l].state != PEER_M
  ==>
  begin
    send_m2s(l, MEM_RD, SNP_INV, 0, WRITE_NEW);
    home_wait_memory(l, TASK_PEER_OWN);
    peer[l].state := PEER_I;
    undefine peer[l].value;
  end;

  rule "host non-caching read"
    !HOME_PIPELINE & home[l].phase = HOME_IDLE & peer[l].state = PEER_I
  ==>
  begin
    send_m2s(l, MEM_RD, SNP_CUR, 0, WRITE_NEW);
    home_wait_memory(l, TASK_PEER_CURRENT);
  end;

  rule "host non-caching write"
    !HOME_PIPELINE & home[l].phase = HOME_IDLE & peer[l].state = PEER_I
  ==>
  begin
    send_m2s(l, MEM_WR, SNP_CUR, new_value(l), WRITE_NEW);
    home_wait_memory(l, TASK_HOST_WRITE);
  end;

  rule "peer evicts"
    home[l].phase = HOME_IDLE & peer[l].state != PEER_I
  ==>
  begin
    if peer[l].state = PEER_M then
      send_m2s(l, MEM_WR, SNP_CUR, peer[l].value, WRITE_BACK);
      home_wait_memory(l, TASK_PEER_WRITEBACK);
    end;
    peer[l].state := PEER_I;
    undefine peer[l].value;
  end;

end;

-- Host reads and writes through the tag pipeline, and through the bias
-- lookup alone once the granule has host bias. A tracker is taken as the
-- request arrives, and the tracker classes and their reserves are left out.

function value_before_write(l : Line) : Value;
begin
  if host_write[l].partial then
    return partial_value(host_write[l].value);
  else
    return 3 - host_write[l].value;
  end;
end;

procedure read_takes_data(l : Line; value : Value);
begin
  assert host_read[l].allowed[value] "host read returned a stale value";
  undefine host_read[l].allowed;
  host_read[l].state := READ_ANSWER;
end;

ruleset l : Line do

  -- A read that arrives while a write of its line is held may be served
  -- ahead of it. Once the master has taken the write, the home returns the
  -- merged line or a later one, so the check leaves the older value out.
  rule "host sends a MemRd with SnpCur"
    HOME_PIPELINE & host_read[l].state = READ_NONE
  ==>
  begin
    for v : Value do
      host_read[l].allowed[v] := false;
    end;
    host_read[l].allowed[latest[l]] := true;
    if host_write[l].state = WRITE_MEMORY then
      host_read[l].allowed[value_before_write(l)] := true;
    end;
    host_read[l].state := READ_TRACKER;
  end;

  ruleset partial : boolean do
    rule "host sends a MemWr or MemWrPtl"
      HOME_PIPELINE & host_write[l].state = WRITE_NONE
    ==>
    begin
      host_write[l].state := WRITE_TRACKER;
      host_write[l].partial := partial;
    end;
  end;

  -- A dirty copy supplies the data, and a clean or missing line is read
  -- from memory.
  rule "home decides a host read at S3"
    host_read[l].state = READ_TRACKER & bias = BIAS_DEVICE & granule_open()
    & !(FIX_HELD_LINE_RETRY & write_holds_line(l))
  ==>
  begin
    if tag[l].state = ST_M then
      read_takes_data(l, tag[l].value);
    else
      host_read[l].state := READ_MEMORY;
    end;
  end;

  -- The write takes the dirty copy and invalidates the way, and its tracker
  -- holds the merged line until memory's B.
  rule "home decides a host write at S3"
    host_write[l].state = WRITE_TRACKER & bias = BIAS_DEVICE & granule_open()
    & !(WRITE_WAITS_FOR_READ & read_holds_line(l))
  ==>
  var base : Value;
  begin
    if tag[l].state = ST_M then
      base := tag[l].value;
    else
      base := dram[l];
    end;
    assert base = latest[l] "host write merged into a stale line";
    alias request : host_write[l] do
      if request.partial then
        request.value := partial_value(base);
      else
        request.value := new_value(l);
      end;
      invalidate_tag(l);
      set_latest(l, request.value);
      request.state := WRITE_MEMORY;
    end;
  end;

  -- A host-bias access goes to the master after its bias lookup and meets
  -- no held line, so the flip must have waited for every hold.
  rule "home decides a host-bias read"
    host_read[l].state = READ_TRACKER & bias = BIAS_HOST & granule_open()
  ==>
  begin
    host_read[l].state := READ_HOST;
  end;

  rule "home decides a host-bias write"
    host_write[l].state = WRITE_TRACKER & bias = BIAS_HOST & granule_open()
  ==>
  begin
    host_write[l].state := WRITE_HOST;
  end;

  -- The master keeps a read behind a write of the same line only once the
  -- write is in its write table, so the two are taken in either order.
  rule "host-path master takes a host read"
    host_read[l].state = READ_MEMORY | host_read[l].state = READ_HOST
  ==>
  begin
    read_takes_data(l, dram[l]);
  end;

  rule "host-path master takes a host write"
    host_write[l].state = WRITE_MEMORY
  ==>
  begin
    dram[l] := host_write[l].value;
    undefine host_write[l].value;
    undefine host_write[l].partial;
    host_write[l].state := WRITE_ANSWER;
  end;

  -- A host-bias write merges its bytes at memory.
  rule "host-path master takes a host-bias write"
    host_write[l].state = WRITE_HOST
  ==>
  begin
    assert dram[l] = latest[l] "host write merged into a stale line";
    if host_write[l].partial then
      dram[l] := partial_value(dram[l]);
    else
      dram[l] := new_value(l);
    end;
    set_latest(l, dram[l]);
    undefine host_write[l].partial;
    host_write[l].state := WRITE_ANSWER;
  end;

  rule "home sends the DRS"
    host_read[l].state = READ_ANSWER & !DRS_STARVED
  ==>
  begin
    undefine host_read[l];
    host_read[l].state := READ_NONE;
  end;

  rule "home sends the Cmp"
    host_write[l].state = WRITE_ANSWER & !NDR_STARVED
  ==>
  begin
    undefine host_write[l];
    host_write[l].state := WRITE_NONE;
  end;

end;

startstate "reset"
begin
  if HOME_PIPELINE then
    bias := BIAS_DEVICE;
  else
    bias := BIAS_HOST;
  end;
  flip := FLIP_NONE;
  software_saw_cancel := false;
  draining := false;
  other_bias := BIAS_DEVICE;
  flip_reg := REG_EMPTY;
  for o : OtherLine do
    other_read[o] := OTHER_NONE;
  end;
  for l : Line do
    recall[l] := RECALL_IDLE;
    cancel_wait[l] := false;
    tag[l].state := ST_I;
    mshr[l].valid := false;
    evict[l].valid := false;
    dram[l] := 0;
    latest[l] := 0;
    d2h_request[l].count := 0;
    for s : Source do
      h2d_go[l][s].valid := false;
    end;
    h2d_data[l].valid := false;
    d2h_pull[l].valid := false;
    m2s[l].valid := false;
    s2m[l].valid := false;
    peer[l].state := PEER_I;
    home[l].phase := HOME_IDLE;
    host_read[l].state := READ_NONE;
    host_write[l].state := WRITE_NONE;
  end;
end;

-- Invariants

invariant "device never caches a host-bias line"
  bias = BIAS_HOST & flip != FLIP_TO_HOST -> forall l : Line do tag[l].state = ST_I end;

invariant "no host copy survives a flip to device bias"
  bias = BIAS_DEVICE -> forall l : Line do
    peer[l].state = PEER_I & home[l].phase != HOME_DEVICE_OWNS
  end;

invariant "copies hold the latest value"
  forall l : Line do
    (tag[l].state != ST_I -> tag[l].value = latest[l])
    & (peer[l].state != PEER_I -> peer[l].value = latest[l])
  end;

invariant "one writer or many readers"
  forall l : Line do
    !(tag[l].state != ST_I & peer[l].state != PEER_I)
  end;

invariant "memory holds the latest value of a line that no one holds dirty"
  forall l : Line do
    (tag[l].state != ST_M & peer[l].state != PEER_M & !mshr[l].valid & !evict[l].valid
     & !d2h_pull[l].valid & !m2s[l].valid & home[l].phase != HOME_DEVICE_OWNS
     & home[l].phase != HOME_PULL & host_write[l].state != WRITE_MEMORY)
    -> dram[l] = latest[l]
  end;

invariant "held write data is the latest value"
  forall l : Line do
    host_write[l].state = WRITE_MEMORY
    -> host_write[l].value = latest[l] & tag[l].state = ST_I
  end;

liveness "everything outstanding completes"
  flip = FLIP_NONE & !draining & flip_reg = REG_EMPTY
  & (forall o : OtherLine do other_read[o] = OTHER_NONE end)
  & forall l : Line do
    !mshr[l].valid & !evict[l].valid & d2h_request[l].count = 0
    & home[l].phase = HOME_IDLE & !m2s[l].valid & !s2m[l].valid
  end;

liveness "host reads and writes complete"
  forall l : Line do
    (DRS_STARVED | host_read[l].state = READ_NONE)
    & (NDR_STARVED | host_write[l].state = WRITE_NONE)
  end;

liveness "a flip to host bias completes"
  !HOME_FLIP | bias = BIAS_HOST & flip = FLIP_NONE;
