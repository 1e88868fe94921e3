-- Tag pipeline model

const
  LINE_COUNT: 3;
  SET_COUNT: 1;
  WAY_COUNT: 2;
  PORT_COUNT: 1;
  PORT_LIMIT: 2;
  MSHR_COUNT: 2;
  MERGE_LIMIT: 2;
  EVICT_COUNT: 1;
  REPLAY_COUNT: 2;
  BANK_DEPTH: 2;
  HOST_DEPTH: 2;
  OP_LIMIT: 2;
  SNOOP_LIMIT: 1;

type
  LineT: 0..LINE_COUNT - 1;
  SetT: 0..SET_COUNT - 1;
  WayT: 0..WAY_COUNT - 1;
  PortT: 0..PORT_COUNT - 1;
  MshrT: 0..MSHR_COUNT - 1;
  EvictT: 0..EVICT_COUNT - 1;
  ReplayT: 0..REPLAY_COUNT - 1;
  OpT: 0..OP_LIMIT - 1;
  OpCountT: 0..OP_LIMIT;
  SnoopCountT: 0..SNOOP_LIMIT;

  -- Line values: 0 is the value after reset, k + 1 the value written by operation k
  ValueT: 0..OP_LIMIT;

  -- MSHR operation list: the primary plus the merged secondaries
  ListT: 0..MERGE_LIMIT;
  ListCountT: 0..MERGE_LIMIT + 1;

  StageT: 1..4;
  BankT: 0..BANK_DEPTH - 1;
  BankCountT: 0..BANK_DEPTH;
  HostT: 0..HOST_DEPTH - 1;
  HostCountT: 0..HOST_DEPTH;

  KindT: enum { READ, WRITE };
  MesiT: enum { INVALID, EXCLUSIVE, MODIFIED };
  SourceT: enum { SRC_PORT, SRC_REPLAY, SRC_SNOOP };
  MshrStateT: enum { M_FREE, M_SEND, M_WAIT, M_TAG_WRITE };
  TrackerStateT: enum { T_FREE, T_READY, T_PIPE, T_WAIT_MSHR, T_WAIT_DATA };
  BankKindT: enum { B_READ, B_WRITE, B_FILL, B_EVICT };
  HostKindT: enum { H_READ, H_CLEAN, H_DIRTY };

  TagRec: record
    state: MesiT;
    line: LineT;
  end;

  StageRec: record
    valid: boolean;
    source: SourceT;
    op: OpT;
    slot: ReplayT;
    line: LineT;
    mshrHit: boolean;
    mshr: MshrT;
    evictHit: boolean;
    evict: EvictT;
    snoopHit: boolean;
    replayHit: boolean;
    tagHit: boolean;
    way: WayT;
    tagWrite: boolean;
    writeWay: WayT;
    writeState: MesiT;
  end;

  MshrRec: record
    state: MshrStateT;
    line: LineT;
    way: WayT;
    goFlight: boolean;
    go: boolean;
    dataFlight: boolean;
    dataValid: boolean;
    data: ValueT;
    fillQueued: boolean;
    ops: array [ListT] of OpT;
    count: ListCountT;
    next: ListCountT;
    dirty: boolean;
    snoopWait: boolean;
  end;

  EvictRec: record
    valid: boolean;
    line: LineT;
    dirty: boolean;
    sent: boolean;
    hasData: boolean;
    data: ValueT;
    given: boolean;
    pulled: boolean;
  end;

  ReplayRec: record
    valid: boolean;
    busy: boolean;
    op: OpT;
    older: array [ReplayT] of boolean;
  end;

  BankRec: record
    kind: BankKindT;
    set: SetT;
    way: WayT;
    line: LineT;
    op: OpT;
    value: ValueT;
    evict: EvictT;
  end;

  SlotRec: record
    valid: boolean;
    set: SetT;
    way: WayT;
    line: LineT;
  end;

  TrackerRec: record
    state: TrackerStateT;
    line: LineT;
  end;

  HostRec: record
    kind: HostKindT;
    index: 0..MSHR_COUNT + EVICT_COUNT;
  end;

  HostQueueRec: record
    count: HostCountT;
    entry: array [HostT] of HostRec;
  end;

  -- The MSHR file's registered fill tag write. The arbiter's copy is loaded
  -- from the same next value, so it holds the same MSHR in every cycle.
  TagRegRec: record
    valid: boolean;
    mshr: MshrT;
  end;

  StateRec: record
    -- tag and data arrays
    tag: array [SetT] of array [WayT] of TagRec;
    data: array [SetT] of array [WayT] of ValueT;

    -- pipeline, tables and queues
    stage: array [StageT] of StageRec;
    mshr: array [MshrT] of MshrRec;
    evict: array [EvictT] of EvictRec;
    replay: array [ReplayT] of ReplayRec;
    bank: array [BankT] of BankRec;
    bankCount: BankCountT;
    slot: SlotRec;
    tracker: TrackerRec;
    tagReg: TagRegRec;

    -- host
    host: array [LineT] of HostQueueRec;
    memory: array [LineT] of ValueT;
    snoopsLeft: SnoopCountT;

    -- reference state for the checks
    nextOp: OpCountT;
    opLine: array [OpT] of LineT;
    opKind: array [OpT] of KindT;
    opPort: array [OpT] of PortT;
    opDone: array [OpT] of boolean;
    golden: array [LineT] of ValueT;
    owned: array [LineT] of boolean;
  end;

var
  g: StateRec;

-- Address mapping

function SetOf(l: LineT): SetT;
begin
  return l % SET_COUNT;
end;

-- Table lookups

function Reserved(var s: StateRec; set: SetT; w: WayT): boolean;
begin
  for m: MshrT do
    if s.mshr[m].state != M_FREE & SetOf(s.mshr[m].line) = set & s.mshr[m].way = w then
      return true;
    endif;
  endfor;
  return false;
end;

function SetBusy(var s: StateRec; set: SetT): boolean;
begin
  for i: StageT do
    if s.stage[i].valid & SetOf(s.stage[i].line) = set then
      return true;
    endif;
  endfor;
  if s.tagReg.valid & SetOf(s.mshr[s.tagReg.mshr].line) = set then
    return true;
  endif;
  return false;
end;

function FreeReplay(var s: StateRec): 0..REPLAY_COUNT;
var n: 0..REPLAY_COUNT;
begin
  n := 0;
  for r: ReplayT do
    if !s.replay[r].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function AccInFlight(var s: StateRec): 0..3;
var n: 0..3;
begin
  n := 0;
  for i: StageT do
    if i <= 3 & s.stage[i].valid & s.stage[i].source != SRC_SNOOP then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function Outstanding(var s: StateRec; p: PortT): OpCountT;
var n: OpCountT;
begin
  n := 0;
  for o: OpT do
    if o < s.nextOp & s.opPort[o] = p & !s.opDone[o] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function QueuedWrite(var s: StateRec; l: LineT): boolean;
begin
  for b: BankT do
    if b < s.bankCount & s.bank[b].line = l & (s.bank[b].kind = B_WRITE | s.bank[b].kind = B_FILL) then
      return true;
    endif;
  endfor;
  return false;
end;

-- Completion checks

procedure Complete(o: OpT; v: ValueT);
var l: LineT;
begin
  l := g.opLine[o];
  assert !g.opDone[o] "operation completed twice";
  for j: OpT do
    if j < o & g.opLine[j] = l & (g.opKind[j] = WRITE | g.opKind[o] = WRITE) then
      assert g.opDone[j] "operations to one line out of arbiter order";
    endif;
  endfor;
  if g.opKind[o] = READ then
    assert v = g.golden[l] "read returns a stale value";
  else
    assert g.owned[l] "write applied to a line the device does not own";
    g.golden[l] := o + 1;
  endif;
  g.opDone[o] := true;
end;

procedure SnoopDone(l: LineT);
begin
  g.owned[l] := false;
  clear g.tracker;
end;

procedure SnoopData(l: LineT; v: ValueT);
begin
  assert v = g.golden[l] "snoop forwards a stale value";
  g.memory[l] := v;
  SnoopDone(l);
end;

-- Queues

procedure BankPush(kind: BankKindT; set: SetT; w: WayT; l: LineT; o: OpT; v: ValueT; e: EvictT);
var n: BankCountT;
begin
  n := g.bankCount;
  assert n < BANK_DEPTH "bank queue overflow";
  clear g.bank[n];
  g.bank[n].kind := kind;
  g.bank[n].set := set;
  g.bank[n].way := w;
  g.bank[n].line := l;
  if kind = B_READ | kind = B_WRITE then
    g.bank[n].op := o;
  endif;
  if kind = B_FILL then
    g.bank[n].value := v;
  endif;
  if kind = B_EVICT then
    g.bank[n].evict := e;
  endif;
  g.bankCount := n + 1;
end;

procedure BankPop();
begin
  for b: BankT do
    if b + 1 < BANK_DEPTH then
      g.bank[b] := g.bank[b + 1];
    endif;
  endfor;
  clear g.bank[BANK_DEPTH - 1];
  g.bankCount := g.bankCount - 1;
end;

procedure HostPush(l: LineT; kind: HostKindT; index: 0..MSHR_COUNT + EVICT_COUNT);
var n: HostCountT;
begin
  n := g.host[l].count;
  assert n < HOST_DEPTH "host request queue overflow";
  g.host[l].entry[n].kind := kind;
  g.host[l].entry[n].index := index;
  g.host[l].count := n + 1;
end;

procedure HostPop(l: LineT);
begin
  for h: HostT do
    if h + 1 < HOST_DEPTH then
      g.host[l].entry[h] := g.host[l].entry[h + 1];
    endif;
  endfor;
  clear g.host[l].entry[HOST_DEPTH - 1];
  g.host[l].count := g.host[l].count - 1;
end;

procedure ReplayFree(r: ReplayT);
begin
  clear g.replay[r];
  for x: ReplayT do
    g.replay[x].older[r] := false;
  endfor;
end;

procedure ReplayPush(o: OpT; var s: StateRec);
var found: boolean;
begin
  found := false;
  for r: ReplayT do
    if !found & !s.replay[r].valid then
      found := true;
      g.replay[r].valid := true;
      g.replay[r].busy := false;
      g.replay[r].op := o;
      for x: ReplayT do
        g.replay[r].older[x] := false;
        if x != r then
          g.replay[x].older[r] := s.replay[x].valid;
        endif;
      endfor;
    endif;
  endfor;
  assert found "replay queue overflow";
end;

-- One clock cycle

procedure Clock(portValid: boolean; p: PortT; l: LineT; k: KindT; pick: WayT);
var
  old: StateRec;
  st: StageRec;
  nx: StageRec;
  line: LineT;
  set: SetT;
  picked: boolean;
  best: ReplayT;
  found: boolean;
  replay: boolean;
  done: boolean;
  pipeSlot: boolean;
  m: MshrT;
  e: EvictT;
  w: WayT;
  victim: WayT;
  victimFound: boolean;
  o: OpT;
  fillDone: boolean;
  sent: boolean;
  snoopRead: boolean;
  tagWritten: boolean;
  merged: boolean;
  mergeMshr: MshrT;
begin
  old := g;

  ---------------------------------------------------------------- S4
  st := old.stage[4];
  if st.valid & st.tagWrite then
    set := SetOf(st.line);
    g.tag[set][st.writeWay].state := st.writeState;
    if st.writeState = INVALID then
      g.tag[set][st.writeWay].line := 0;
    endif;
  endif;

  ---------------------------------------------------------------- S3
  st := old.stage[3];
  nx := st;
  pipeSlot := false;
  merged := false;
  mergeMshr := 0;
  if st.valid then
    line := st.line;
    set := SetOf(line);

    if st.source = SRC_SNOOP then
      -- Snoop decide
      if st.evictHit & old.evict[st.evict].valid & old.evict[st.evict].line = line then
        e := st.evict;
        if old.evict[e].dirty & !old.evict[e].given then
          if old.evict[e].hasData then
            g.evict[e].given := true;
            SnoopData(line, old.evict[e].data);
          else
            -- The victim read is still queued, so retry from the tracker.
            g.tracker.state := T_READY;
          endif;
        else
          SnoopDone(line);
        endif;
      elsif st.mshrHit then
        m := st.mshr;
        assert old.mshr[m].state != M_FREE & old.mshr[m].line = line "MSHR match lost between S1 and S3";
        if old.mshr[m].go then
          g.mshr[m].snoopWait := true;
          g.tracker.state := T_WAIT_MSHR;
        else
          SnoopDone(line);
        endif;
      elsif st.tagHit then
        nx.tagWrite := true;
        nx.writeWay := st.way;
        nx.writeState := INVALID;
        if old.tag[set][st.way].state = MODIFIED then
          g.slot.valid := true;
          g.slot.set := set;
          g.slot.way := st.way;
          g.slot.line := line;
          g.tracker.state := T_WAIT_DATA;
        else
          SnoopDone(line);
        endif;
      else
        SnoopDone(line);
      endif;

    else
      -- Accelerator decide
      o := st.op;
      replay := false;
      done := true;
      if st.snoopHit | st.replayHit | (st.evictHit & old.evict[st.evict].valid & old.evict[st.evict].line = line) then
        replay := true;
      elsif st.mshrHit then
        m := st.mshr;
        assert old.mshr[m].state != M_FREE & old.mshr[m].line = line "MSHR match lost between S1 and S3";
        if old.mshr[m].state != M_TAG_WRITE & !old.mshr[m].snoopWait & old.mshr[m].count <= MERGE_LIMIT then
          g.mshr[m].ops[old.mshr[m].count] := o;
          g.mshr[m].count := old.mshr[m].count + 1;
          merged := true;
          mergeMshr := m;
        else
          replay := true;
        endif;
      elsif st.tagHit then
        if old.bankCount < BANK_DEPTH then
          pipeSlot := true;
          if g.opKind[o] = READ then
            BankPush(B_READ, set, st.way, line, o, 0, 0);
          else
            BankPush(B_WRITE, set, st.way, line, o, 0, 0);
            if old.tag[set][st.way].state = EXCLUSIVE then
              nx.tagWrite := true;
              nx.writeWay := st.way;
              nx.writeState := MODIFIED;
            endif;
          endif;
        else
          replay := true;
        endif;
      else
        -- Miss: MSHR, victim, eviction entry and bank slot
        found := false;
        for i: MshrT do
          if !found & old.mshr[i].state = M_FREE then
            found := true;
            m := i;
          endif;
        endfor;
        victimFound := false;
        for i: WayT do
          if !victimFound & old.tag[set][i].state = INVALID & !Reserved(old, set, i) then
            victimFound := true;
            victim := i;
          endif;
        endfor;
        if !victimFound & !Reserved(old, set, pick) then
          victimFound := true;
          victim := pick;
        endif;
        for i: WayT do
          if !victimFound & !Reserved(old, set, i) then
            victimFound := true;
            victim := i;
          endif;
        endfor;
        if !found | !victimFound then
          replay := true;
        elsif old.tag[set][victim].state = INVALID then
          g.mshr[m].state := M_SEND;
        else
          e := 0;
          victimFound := false;
          for i: EvictT do
            if !victimFound & !old.evict[i].valid then
              victimFound := true;
              e := i;
            endif;
          endfor;
          if !victimFound then
            replay := true;
          elsif old.tag[set][victim].state = MODIFIED & old.bankCount >= BANK_DEPTH then
            replay := true;
          else
            g.mshr[m].state := M_SEND;
            g.evict[e].valid := true;
            g.evict[e].line := old.tag[set][victim].line;
            g.evict[e].dirty := old.tag[set][victim].state = MODIFIED;
            if old.tag[set][victim].state = MODIFIED then
              pipeSlot := true;
              BankPush(B_EVICT, set, victim, old.tag[set][victim].line, 0, 0, e);
            endif;
          endif;
        endif;
        if !replay then
          g.mshr[m].line := line;
          g.mshr[m].way := victim;
          g.mshr[m].ops[0] := o;
          g.mshr[m].count := 1;
          g.mshr[m].next := 0;
        endif;
      endif;

      -- Replay queue bookkeeping
      if st.source = SRC_REPLAY then
        if replay then
          g.replay[st.slot].busy := false;
        else
          ReplayFree(st.slot);
        endif;
      elsif replay then
        ReplayPush(o, old);
      endif;
    endif;
  endif;
  g.stage[4] := nx;
  if !st.valid then
    clear g.stage[4];
  endif;

  ---------------------------------------------------------------- S2
  st := old.stage[2];
  nx := st;
  if st.valid then
    set := SetOf(st.line);
    for i: WayT do
      if old.tag[set][i].state != INVALID & old.tag[set][i].line = st.line & !Reserved(old, set, i) then
        nx.tagHit := true;
        nx.way := i;
      endif;
    endfor;
  endif;
  g.stage[3] := nx;

  ---------------------------------------------------------------- S1
  st := old.stage[1];
  nx := st;
  if st.valid then
    line := st.line;
    for i: MshrT do
      if old.mshr[i].state != M_FREE & old.mshr[i].line = line then
        nx.mshrHit := true;
        nx.mshr := i;
      endif;
    endfor;
    for i: EvictT do
      if old.evict[i].valid & old.evict[i].line = line then
        nx.evictHit := true;
        nx.evict := i;
      endif;
    endfor;
    if st.source != SRC_SNOOP then
      nx.snoopHit := old.tracker.state != T_FREE & old.tracker.line = line;
      for r: ReplayT do
        if old.replay[r].valid & old.opLine[old.replay[r].op] = line then
          if st.source = SRC_PORT then
            nx.replayHit := true;
          elsif r != st.slot & old.replay[r].older[st.slot] then
            nx.replayHit := true;
          endif;
        endif;
      endfor;
    endif;
  endif;
  g.stage[2] := nx;

  ---------------------------------------------------------------- S0
  clear nx;
  picked := false;
  if old.tracker.state = T_READY & !SetBusy(old, SetOf(old.tracker.line)) then
    picked := true;
    nx.valid := true;
    nx.source := SRC_SNOOP;
    nx.line := old.tracker.line;
    g.tracker.state := T_PIPE;
  endif;
  if !picked then
    found := false;
    best := 0;
    for r: ReplayT do
      if old.replay[r].valid & !old.replay[r].busy & !SetBusy(old, SetOf(old.opLine[old.replay[r].op])) then
        -- Only the oldest entry of a line may leave.
        replay := false;
        for x: ReplayT do
          if x != r & old.replay[x].valid & old.replay[x].older[r] & old.opLine[old.replay[x].op] = old.opLine[old.replay[r].op] then
            replay := true;
          endif;
        endfor;
        if !replay & (!found | old.replay[r].older[best]) then
          found := true;
          best := r;
        endif;
      endif;
    endfor;
    if found then
      picked := true;
      nx.valid := true;
      nx.source := SRC_REPLAY;
      nx.op := old.replay[best].op;
      nx.slot := best;
      nx.line := old.opLine[old.replay[best].op];
      g.replay[best].busy := true;
    endif;
  endif;
  if !picked & portValid & old.nextOp < OP_LIMIT & Outstanding(old, p) < PORT_LIMIT
     & FreeReplay(old) > AccInFlight(old) & !SetBusy(old, SetOf(l)) then
    picked := true;
    o := old.nextOp;
    g.opLine[o] := l;
    g.opKind[o] := k;
    g.opPort[o] := p;
    g.nextOp := old.nextOp + 1;
    nx.valid := true;
    nx.source := SRC_PORT;
    nx.op := o;
    nx.line := l;
  endif;
  g.stage[1] := nx;

  ---------------------------------------------------------------- MSHRs
  fillDone := false;
  for i: MshrT do
    if old.mshr[i].state = M_WAIT then
      -- Forward the primary read
      o := old.mshr[i].ops[0];
      if old.mshr[i].next = 0 & old.opKind[o] = READ & old.mshr[i].go & old.mshr[i].dataValid then
        Complete(o, old.mshr[i].data);
        g.mshr[i].next := 1;
      endif;

      -- Queue the fill write, then the merged operations in order
      if !fillDone & old.bankCount + (pipeSlot ? 1 : 0) < BANK_DEPTH then
        if old.mshr[i].dataValid & !old.mshr[i].fillQueued then
          fillDone := true;
          BankPush(B_FILL, SetOf(old.mshr[i].line), old.mshr[i].way, old.mshr[i].line, 0, old.mshr[i].data, 0);
          g.mshr[i].fillQueued := true;
        elsif old.mshr[i].go & old.mshr[i].fillQueued & old.mshr[i].next < old.mshr[i].count
              & !(old.mshr[i].next = 0 & old.opKind[o] = READ) then
          fillDone := true;
          o := old.mshr[i].ops[old.mshr[i].next];
          if old.opKind[o] = READ then
            BankPush(B_READ, SetOf(old.mshr[i].line), old.mshr[i].way, old.mshr[i].line, o, 0, 0);
          else
            BankPush(B_WRITE, SetOf(old.mshr[i].line), old.mshr[i].way, old.mshr[i].line, o, 0, 0);
            g.mshr[i].dirty := true;
          endif;
          g.mshr[i].next := old.mshr[i].next + 1;
        endif;
      endif;

      -- Close once every operation is queued. A merge at S3 in the same
      -- cycle keeps the MSHR open, or the merged operation would be lost.
      if old.mshr[i].go & old.mshr[i].fillQueued & old.mshr[i].next = old.mshr[i].count
         & !(merged & mergeMshr = i) then
        g.mshr[i].state := M_TAG_WRITE;
      endif;
    endif;
  endfor;

  -- Fill tag write from the tag register
  tagWritten := false;
  if old.tagReg.valid & !(old.stage[4].valid & old.stage[4].tagWrite) then
    m := old.tagReg.mshr;
    set := SetOf(old.mshr[m].line);
    found := false;
    for j: StageT do
      if j <= 3 & old.stage[j].valid & SetOf(old.stage[j].line) = set then
        found := true;
      endif;
    endfor;
    if !found then
      tagWritten := true;
      g.tag[set][old.mshr[m].way].line := old.mshr[m].line;
      g.tag[set][old.mshr[m].way].state := old.mshr[m].dirty ? MODIFIED : EXCLUSIVE;
      if old.tracker.state = T_WAIT_MSHR & old.tracker.line = old.mshr[m].line then
        g.tracker.state := T_READY;
      endif;
      clear g.mshr[m];
    endif;
  endif;

  -- Load the tag register with the next MSHR that has closed, in the cycle
  -- after its close, as the finish queue does
  if !old.tagReg.valid | tagWritten then
    clear g.tagReg;
    found := false;
    for i: MshrT do
      if !found & old.mshr[i].state = M_TAG_WRITE & !(old.tagReg.valid & old.tagReg.mshr = i) then
        found := true;
        g.tagReg.valid := true;
        g.tagReg.mshr := i;
      endif;
    endfor;
  endif;

  ---------------------------------------------------------------- D2H requests
  sent := false;
  for i: EvictT do
    if !sent & old.evict[i].valid & !old.evict[i].sent then
      sent := true;
      if old.evict[i].dirty then
        HostPush(old.evict[i].line, H_DIRTY, i);
        g.evict[i].sent := true;
      else
        -- CleanEvictNoData frees its entry when sent
        HostPush(old.evict[i].line, H_CLEAN, 0);
        clear g.evict[i];
      endif;
    endif;
  endfor;
  for i: MshrT do
    if !sent & old.mshr[i].state = M_SEND then
      sent := true;
      HostPush(old.mshr[i].line, H_READ, i);
      g.mshr[i].state := M_WAIT;
    endif;
  endfor;

  ---------------------------------------------------------------- Bank
  snoopRead := false;
  if old.slot.valid & !QueuedWrite(old, old.slot.line) then
    snoopRead := true;
    clear g.slot;
    SnoopData(old.slot.line, old.data[old.slot.set][old.slot.way]);
  elsif old.bankCount > 0 then
    switch old.bank[0].kind
    case B_READ:
      Complete(old.bank[0].op, old.data[old.bank[0].set][old.bank[0].way]);
    case B_WRITE:
      Complete(old.bank[0].op, 0);
      g.data[old.bank[0].set][old.bank[0].way] := old.bank[0].op + 1;
    case B_FILL:
      g.data[old.bank[0].set][old.bank[0].way] := old.bank[0].value;
    case B_EVICT:
      g.evict[old.bank[0].evict].hasData := true;
      g.evict[old.bank[0].evict].data := old.data[old.bank[0].set][old.bank[0].way];
    endswitch;
    BankPop();
  endif;

  ---------------------------------------------------------------- D2H data
  -- Snoop data goes first, so eviction data waits a cycle behind it.
  sent := snoopRead;
  for i: EvictT do
    if !sent & old.evict[i].valid & old.evict[i].pulled & old.evict[i].hasData then
      sent := true;
      if !old.evict[i].given & !g.evict[i].given then
        assert old.evict[i].data = g.golden[old.evict[i].line] "eviction writes back a stale value";
        g.memory[old.evict[i].line] := old.evict[i].data;
        g.owned[old.evict[i].line] := false;
      endif;
      clear g.evict[i];
    endif;
  endfor;

  ---------------------------------------------------------------- Idle fields
  -- The old tag of a reserved way and the data of a free way are never read
  -- again, so clear them to keep equivalent states equal.
  for s: SetT do
    for i: WayT do
      if Reserved(g, s, i) then
        clear g.tag[s][i];
      elsif g.tag[s][i].state = INVALID & !(g.slot.valid & g.slot.set = s & g.slot.way = i)
            & !exists b: BankT do b < g.bankCount & g.bank[b].set = s & g.bank[b].way = i endexists then
        g.data[s][i] := 0;
      endif;
    endfor;
  endfor;
end;

---------------------------------------------------------------- Rules

ruleset p: PortT; l: LineT; k: KindT; pick: WayT do
  rule "clock with port request"
    true
  ==>
    Clock(true, p, l, k, pick);
  endrule;
endruleset;

ruleset pick: WayT do
  rule "clock"
    true
  ==>
    Clock(false, 0, 0, READ, pick);
  endrule;
endruleset;

-- The host answers the oldest request of a line, never while its own snoop
-- to that line is unanswered.
ruleset l: LineT do
  rule "host answers request"
    g.host[l].count > 0 & !(g.tracker.state != T_FREE & g.tracker.line = l)
  ==>
  var h: HostRec;
  begin
    h := g.host[l].entry[0];
    switch h.kind
    case H_READ:
      g.mshr[h.index].goFlight := true;
      g.mshr[h.index].dataFlight := true;
      g.mshr[h.index].data := g.memory[l];
    case H_CLEAN:
      g.owned[l] := false;
    case H_DIRTY:
      g.evict[h.index].pulled := true;
    endswitch;
    HostPop(l);
  endrule;
endruleset;

ruleset m: MshrT do
  rule "host delivers GO"
    g.mshr[m].goFlight
  ==>
  begin
    assert !g.owned[g.mshr[m].line] "line granted while the device still owns it";
    g.mshr[m].goFlight := false;
    g.mshr[m].go := true;
    g.owned[g.mshr[m].line] := true;
  endrule;

  rule "host delivers data"
    g.mshr[m].dataFlight
  ==>
  begin
    g.mshr[m].dataFlight := false;
    g.mshr[m].dataValid := true;
  endrule;
endruleset;

-- A snoop never overtakes a GO the host has already produced for its line.
ruleset l: LineT do
  rule "host sends SnpInv"
    g.snoopsLeft > 0 & g.tracker.state = T_FREE
    & !exists m: MshrT do g.mshr[m].state != M_FREE & g.mshr[m].line = l & g.mshr[m].goFlight endexists
  ==>
  begin
    g.snoopsLeft := g.snoopsLeft - 1;
    g.tracker.state := T_READY;
    g.tracker.line := l;
  endrule;
endruleset;

function Quiet(): boolean;
begin
  if g.nextOp != OP_LIMIT | g.bankCount != 0 | g.slot.valid | g.tracker.state != T_FREE then
    return false;
  endif;
  for o: OpT do
    if !g.opDone[o] then return false; endif;
  endfor;
  for i: StageT do
    if g.stage[i].valid then return false; endif;
  endfor;
  for m: MshrT do
    if g.mshr[m].state != M_FREE then return false; endif;
  endfor;
  for e: EvictT do
    if g.evict[e].valid then return false; endif;
  endfor;
  for r: ReplayT do
    if g.replay[r].valid then return false; endif;
  endfor;
  for l: LineT do
    if g.host[l].count != 0 then return false; endif;
  endfor;
  return true;
end;

-- Start with line 0 in way 0 and line 1 in way 1 of set 0, each clean or
-- dirty, so a short run already meets victims and write-backs.
procedure Reset(firstDirty: boolean; secondDirty: boolean);
begin
  clear g;
  g.snoopsLeft := SNOOP_LIMIT;
  g.tag[SetOf(0)][0].state := firstDirty ? MODIFIED : EXCLUSIVE;
  g.tag[SetOf(0)][0].line := 0;
  g.tag[SetOf(1)][1].state := secondDirty ? MODIFIED : EXCLUSIVE;
  g.tag[SetOf(1)][1].line := 1;
  g.owned[0] := true;
  g.owned[1] := true;
end;

-- A finished run returns to a start state, so a state with no way forward
-- is always a deadlock.
ruleset firstDirty: boolean; secondDirty: boolean do
  rule "run complete"
    Quiet()
  ==>
  begin
    Reset(firstDirty, secondDirty);
  endrule;

  startstate "prefilled set"
  begin
    Reset(firstDirty, secondDirty);
  endstartstate;
endruleset;

---------------------------------------------------------------- Invariants

function Locations(o: OpT): 0..8;
var n: 0..8;
begin
  n := 0;
  for i: StageT do
    if i <= 3 & g.stage[i].valid & g.stage[i].source != SRC_SNOOP & g.stage[i].op = o then
      n := n + 1;
    endif;
  endfor;
  for r: ReplayT do
    if g.replay[r].valid & !g.replay[r].busy & g.replay[r].op = o then
      n := n + 1;
    endif;
  endfor;
  for m: MshrT do
    if g.mshr[m].state != M_FREE then
      for i: ListT do
        if i >= g.mshr[m].next & i < g.mshr[m].count & g.mshr[m].ops[i] = o then
          n := n + 1;
        endif;
      endfor;
    endif;
  endfor;
  for b: BankT do
    if b < g.bankCount & (g.bank[b].kind = B_READ | g.bank[b].kind = B_WRITE) & g.bank[b].op = o then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "every accelerator operation is held in exactly one place until it completes"
  forall o: OpT do
    o < g.nextOp -> Locations(o) = (g.opDone[o] ? 0 : 1)
  endforall;

invariant "a line is valid in at most one unreserved way"
  forall s: SetT do forall a: WayT do forall b: WayT do
    (a < b & g.tag[s][a].state != INVALID & g.tag[s][b].state != INVALID
     & !Reserved(g, s, a) & !Reserved(g, s, b)) -> g.tag[s][a].line != g.tag[s][b].line
  endforall endforall endforall;

invariant "a reserved way belongs to one MSHR"
  forall a: MshrT do forall b: MshrT do
    (a < b & g.mshr[a].state != M_FREE & g.mshr[b].state != M_FREE
     & SetOf(g.mshr[a].line) = SetOf(g.mshr[b].line)) -> g.mshr[a].way != g.mshr[b].way
  endforall endforall;

function Holders(l: LineT): 0..8;
var n: 0..8;
begin
  n := 0;
  for w: WayT do
    if g.tag[SetOf(l)][w].state != INVALID & g.tag[SetOf(l)][w].line = l & !Reserved(g, SetOf(l), w) then
      n := n + 1;
    endif;
  endfor;
  for m: MshrT do
    if g.mshr[m].state != M_FREE & g.mshr[m].line = l then
      n := n + 1;
    endif;
  endfor;
  for e: EvictT do
    if g.evict[e].valid & g.evict[e].line = l then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "a line has at most one holder among tag array, MSHRs and eviction entries"
  forall l: LineT do
    Holders(l) <= 1
  endforall;

invariant "the same-set interlock keeps one operation per set in S1 to S4"
  forall a: StageT do forall b: StageT do
    (a < b & g.stage[a].valid & g.stage[b].valid) -> SetOf(g.stage[a].line) != SetOf(g.stage[b].line)
  endforall endforall;

invariant "host memory is current for a line the device does not hold"
  forall l: LineT do
    (Holders(l) = 0 & !g.owned[l]
     & !exists b: BankT do b < g.bankCount & g.bank[b].line = l endexists
     & !(g.slot.valid & g.slot.line = l)) -> g.memory[l] = g.golden[l]
  endforall;
