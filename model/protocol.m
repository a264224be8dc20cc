-- Appleby-LLC message protocol

const
  HART_COUNT: 3;
  LINE_COUNT: 2;
  TRACKER_COUNT: 2;
  EVICT_TRACKER_COUNT: 1;
  VALUE_COUNT: 2;
  QUEUE_DEPTH: 6;
  OUTSTANDING: 1;
  EVICTIONS_BESIDE: false;
  TXN_LIMIT: 2;
  SPECIAL_LIMIT: 1;
  UPGRADES: true;
  MAINTENANCE: false;
  STASHES: false;
  ATOMICS: false;
  QUOTA_LOW: 2;
  QUOTA_RAISE: false;
  GRANT_LIMIT: 1;
  FAULT_APPLY_BEFORE_DEPOSIT: false;
  FAULT_STALE_ANSWER: false;

type
  Hart: scalarset(HART_COUNT);
  Line: scalarset(LINE_COUNT);
  Trk: scalarset(TRACKER_COUNT + EVICT_TRACKER_COUNT);
  Val: 0..VALUE_COUNT-1;
  Count: 0..TRACKER_COUNT;
  Small: 0..2;
  HartCount: 0..HART_COUNT;
  QueueIndex: 0..QUEUE_DEPTH-1;
  QueueLength: 0..QUEUE_DEPTH;
  ChainIndex: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT-1;
  ChainLength: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;

  CacheState: enum { C_I, C_S, C_E, C_M };
  HomeState: enum { H_S, H_E, H_O, H_M };
  Op: enum { READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT_CLEAN,
             CLEAN_SHARED, CLEAN_INVALID, MAKE_INVALID, STASH, STASH_FILL,
             ATOMIC };
  HartPhase: enum { P_OUT, P_REFUSED };

  HartLine: record
    cs: CacheState;
    val: Val;
    op: Op;
    phase: HartPhase;
    wb: Val;
  end;

  HartRec: record
    line: array [Line] of HartLine;
    grants: Small;
  end;

  SnpKind: enum { SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_INVALID, SNP_CLEAN,
                  SNP_MAKE_INVALID, STASH_OFFER };
  SnpMsg: record
    kind: SnpKind;
    trk: Trk;
    req: Hart;
  end;

  RspKind: enum { M_COMP, M_DATA_PULL, M_RETRY_ACK, M_COMP_DATA, M_ATOMIC_DATA };
  RspMsg: record
    kind: RspKind;
    trk: Trk;
    grant: CacheState;
    val: Val;
    expect: Val;
  end;

  InKind: enum { I_SNP_RESP, I_SNP_RESP_DATA, I_COMP_ACK, I_WRITE_DATA,
                 I_STASH_ACCEPT, I_STASH_DECLINE };
  InMsg: record
    kind: InKind;
    trk: Trk;
    state: CacheState;
    dirty: boolean;
    fwd: boolean;
    val: Val;
  end;

  ReqEntry: record
    hart: Hart;
    line: Line;
    op: Op;
    target: Hart;
    granted: boolean;
  end;

  TrkState: enum { T_FREE, T_GRANT, T_CHAINED, T_SET_WAIT, T_REENTRY, T_ACTIVE };
  TrkClass: enum { K_REQUEST, K_EVICTION };
  StashPhase: enum { SP_COLLECT, SP_OFFER, SP_DONE };

  TrkRec: record
    state: TrkState;
    hart: Hart;
    line: Line;
    op: Op;
    target: Hart;
    snoop: array [Hart] of boolean;
    fwd: Hart;
    grant: CacheState;
    dataless: boolean;
    ack: boolean;
    data: boolean;
    stash: StashPhase;
    victim: Line;
    vsnoop: array [Hart] of boolean;
    amo: boolean;
    deposit: boolean;
  end;

  WayRec: record
    valid: boolean;
    line: Line;
    state: HomeState;
    sharers: array [Hart] of boolean;
    val: Val;
    amo_old: Val;
  end;

var
  harts: array [Hart] of HartRec;
  snp: array [Hart] of array [Line] of SnpMsg;
  rsp: array [Hart] of array [Line] of RspMsg;
  ans: array [Hart] of array [Line] of InMsg;
  acks: array [Hart] of array [Line] of InMsg;
  wdata: array [Hart] of array [Line] of InMsg;
  grant_msgs: array [Hart] of Small;
  fifo: array [QueueIndex] of ReqEntry;
  fifo_len: QueueLength;
  trk: array [Trk] of TrkRec;
  trk_class: array [Trk] of TrkClass;
  chain: array [Line] of array [ChainIndex] of Trk;
  chain_len: array [Line] of ChainLength;
  way: WayRec;
  mem: array [Line] of Val;
  latest: array [Line] of Val;
  owed: array [Hart] of Small;
  used: Count;
  quota_raised: boolean;
  closed: boolean;

-- Quota of the one partition

function Quota(): Count;
begin
  if quota_raised then
    return TRACKER_COUNT;
  endif;
  return QUOTA_LOW;
end;

function GrantCount(): Count;
var n: Count;
begin
  n := 0;
  for t: Trk do
    if trk[t].state = T_GRANT then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function GrantsFor(h: Hart): Count;
var n: Count;
begin
  n := 0;
  for t: Trk do
    if trk[t].state = T_GRANT then
      if trk[t].hart = h then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function Eviction(o: Op): boolean;
begin
  return o = EVICT_CLEAN | o = WRITE_BACK;
end;

function Refusable(o: Op): boolean;
begin
  return !Eviction(o);
end;

function ClassOf(o: Op): TrkClass;
begin
  if Eviction(o) then
    return K_EVICTION;
  endif;
  return K_REQUEST;
end;

-- Directory queries

function Resident(l: Line): boolean;
begin
  if !way.valid then
    return false;
  endif;
  return way.line = l;
end;

function NoSharers(): boolean;
begin
  return forall h: Hart do !way.sharers[h] endforall;
end;

function Owner(): Hart;
var r: Hart;
begin
  for h: Hart do
    if way.sharers[h] then
      r := h;
    endif;
  endfor;
  return r;
end;

-- Tracker queries

function Holds(t: Trk; l: Line): boolean;
begin
  if trk[t].state = T_ACTIVE | trk[t].state = T_SET_WAIT | trk[t].state = T_REENTRY then
    if trk[t].line = l then
      return true;
    endif;
  endif;
  if trk[t].state = T_ACTIVE then
    if !isundefined(trk[t].victim) then
      if trk[t].victim = l then
        return true;
      endif;
    endif;
  endif;
  return false;
end;

function LineHeld(l: Line): boolean;
begin
  return exists t: Trk do Holds(t, l) endexists;
end;

function SnoopPending(h: Hart; l: Line): boolean;
begin
  for t: Trk do
    if trk[t].state = T_ACTIVE then
      if trk[t].line = l & trk[t].snoop[h] then
        return true;
      endif;
      if !isundefined(trk[t].victim) then
        if trk[t].victim = l & trk[t].vsnoop[h] then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function AnySnoop(t: Trk): boolean;
begin
  return exists h: Hart do trk[t].snoop[h] endexists;
end;

function AnyVictimSnoop(t: Trk): boolean;
begin
  return exists h: Hart do trk[t].vsnoop[h] endexists;
end;

-- Message sends

procedure SendSnp(h: Hart; l: Line; k: SnpKind; t: Trk);
begin
  assert isundefined(snp[h][l].kind) "two snoops in one slot";
  snp[h][l].kind := k;
  snp[h][l].trk := t;
end;

procedure SendFwd(h: Hart; l: Line; k: SnpKind; t: Trk; r: Hart);
begin
  SendSnp(h, l, k, t);
  snp[h][l].req := r;
end;

procedure SendRsp(h: Hart; l: Line; k: RspKind; t: Trk);
begin
  assert isundefined(rsp[h][l].kind) "two responses in one slot";
  rsp[h][l].kind := k;
  rsp[h][l].trk := t;
end;

procedure SendComp(h: Hart; l: Line; t: Trk);
begin
  SendRsp(h, l, M_COMP, t);
end;

procedure SendGrantComp(h: Hart; l: Line; t: Trk; g: CacheState);
begin
  SendRsp(h, l, M_COMP, t);
  rsp[h][l].grant := g;
end;

procedure SendData(h: Hart; l: Line; t: Trk; g: CacheState; v: Val);
begin
  SendRsp(h, l, M_COMP_DATA, t);
  rsp[h][l].grant := g;
  rsp[h][l].val := v;
end;

procedure SendAtomicData(h: Hart; l: Line; t: Trk; v: Val; e: Val);
begin
  SendRsp(h, l, M_ATOMIC_DATA, t);
  rsp[h][l].val := v;
  rsp[h][l].expect := e;
end;

-- Snoop answers, CompAck and WriteData travel apart
procedure SendIn(h: Hart; l: Line; k: InKind; t: Trk);
begin
  if k = I_COMP_ACK then
    assert isundefined(acks[h][l].kind) "two CompAcks in one slot";
    acks[h][l].kind := k;
    acks[h][l].trk := t;
  elsif k = I_WRITE_DATA then
    assert isundefined(wdata[h][l].kind) "two WriteData in one slot";
    wdata[h][l].kind := k;
    wdata[h][l].trk := t;
  else
    assert isundefined(ans[h][l].kind) "two snoop answers in one slot";
    ans[h][l].kind := k;
    ans[h][l].trk := t;
  endif;
end;

procedure SendSnpResp(h: Hart; l: Line; t: Trk; s: CacheState; f: boolean);
begin
  SendIn(h, l, I_SNP_RESP, t);
  ans[h][l].state := s;
  ans[h][l].fwd := f;
end;

procedure SendSnpData(h: Hart; l: Line; t: Trk; s: CacheState; v: Val; f: boolean);
begin
  SendIn(h, l, I_SNP_RESP_DATA, t);
  ans[h][l].state := s;
  ans[h][l].dirty := true;
  ans[h][l].fwd := f;
  ans[h][l].val := v;
end;

-- Line chains and wakeups

procedure ReleaseLine(l: Line);
var n: Trk;
begin
  if chain_len[l] > 0 then
    n := chain[l][0];
    for i: ChainIndex do
      if i + 1 < chain_len[l] then
        chain[l][i] := chain[l][i + 1];
      endif;
    endfor;
    undefine chain[l][chain_len[l] - 1];
    chain_len[l] := chain_len[l] - 1;
    trk[n].state := T_REENTRY;
  endif;
  for t: Trk do
    if trk[t].state = T_SET_WAIT then
      trk[t].state := T_REENTRY;
    endif;
  endfor;
end;

procedure FreeTracker(t: Trk);
begin
  if trk_class[t] = K_REQUEST then
    used := used - 1;
  endif;
  undefine trk[t];
  trk[t].state := T_FREE;
end;

procedure Finish(t: Trk);
var l: Line;
begin
  l := trk[t].line;
  FreeTracker(t);
  ReleaseLine(l);
end;

-- Complete in the pipeline, releasing the line only if the tracker held it
procedure CompleteNow(t: Trk; fresh: boolean);
begin
  SendComp(trk[t].hart, trk[t].line, t);
  if fresh then
    FreeTracker(t);
  else
    Finish(t);
  endif;
end;

procedure TryFinish(t: Trk);
begin
  if trk[t].state = T_ACTIVE
     & !AnySnoop(t)
     & isundefined(trk[t].victim)
     & isundefined(trk[t].grant)
     & !trk[t].ack
     & !trk[t].data
     & !trk[t].amo then
    if isundefined(trk[t].stash) then
      Finish(t);
    elsif trk[t].stash = SP_DONE then
      Finish(t);
    endif;
  endif;
end;

-- Victim back-invalidation

procedure StartVictim(t: Trk; v: Line);
var any: boolean;
begin
  if way.state = H_O | way.state = H_M then
    mem[v] := way.val;
  endif;
  any := false;
  for h: Hart do
    if way.sharers[h] then
      SendSnp(h, v, SNP_INVALID, t);
      trk[t].vsnoop[h] := true;
      any := true;
    endif;
  endfor;
  if any then
    trk[t].victim := v;
  endif;
end;

procedure ClearWay();
begin
  undefine way;
  way.valid := false;
end;

procedure InvalidateHolders(t: Trk; k: SnpKind; skip: Hart; useskip: boolean);
begin
  for h: Hart do
    if way.sharers[h] & !(useskip & h = skip) then
      SendSnp(h, trk[t].line, k, t);
      trk[t].snoop[h] := true;
    endif;
  endfor;
end;

procedure SetOnly(h: Hart);
begin
  for i: Hart do
    way.sharers[i] := (i = h);
  endfor;
end;

procedure ClearSharers();
begin
  for i: Hart do
    way.sharers[i] := false;
  endfor;
end;

-- Send the grant held back for invalidations
procedure SendGrant(t: Trk);
begin
  if trk[t].dataless then
    SendGrantComp(trk[t].hart, trk[t].line, t, trk[t].grant);
  else
    SendData(trk[t].hart, trk[t].line, t, trk[t].grant, way.val);
  endif;
  undefine trk[t].grant;
  undefine trk[t].dataless;
  trk[t].ack := true;
end;

procedure ReadUnique(t: Trk);
var a: Hart; b: Hart;
begin
  a := trk[t].hart;
  switch way.state
  case H_S, H_O:
    if way.state = H_O then
      trk[t].grant := C_M;
    else
      trk[t].grant := C_E;
    endif;
    trk[t].dataless := false;
    InvalidateHolders(t, SNP_INVALID, a, false);
    way.state := H_E;
    SetOnly(a);
    if !AnySnoop(t) then
      SendGrant(t);
    endif;
  case H_E:
    b := Owner();
    SendFwd(b, trk[t].line, SNP_UNIQUE_FWD, t, a);
    trk[t].snoop[b] := true;
    trk[t].fwd := b;
    SetOnly(a);
    trk[t].ack := true;
  case H_M:
    way.state := H_E;
    SetOnly(a);
    SendData(a, trk[t].line, t, C_M, way.val);
    trk[t].ack := true;
  endswitch;
end;

-- Apply an atomic once its operand is in and no holder is left
function AtomicReady(t: Trk): boolean;
begin
  if trk[t].state != T_ACTIVE | trk[t].op != ATOMIC | !trk[t].amo | trk[t].data then
    return false;
  endif;
  return !AnySnoop(t);
end;

procedure AtomicStep(t: Trk);
var l: Line; old: Val; answer: Val;
begin
  if !AtomicReady(t) then
    return;
  endif;
  l := trk[t].line;
  assert Resident(l) & way.state = H_M "atomic applied to a line not held in M";

  -- Add one, as every write does, and answer with the value replaced
  old := way.val;
  assert old = latest[l] "atomic updates a stale value";
  answer := old;

  -- Answer with the previous atomic's old value when that fault is planted
  if FAULT_STALE_ANSWER then
    if !isundefined(way.amo_old) then
      answer := way.amo_old;
    endif;
    way.amo_old := old;
  endif;

  way.val := (old + 1) % VALUE_COUNT;
  SendAtomicData(trk[t].hart, l, t, answer, latest[l]);
  latest[l] := (latest[l] + 1) % VALUE_COUNT;
  trk[t].amo := false;
  TryFinish(t);
end;

-- Take the line as for a ReadUnique that leaves the requester nothing
procedure AtomicHit(t: Trk);
var b: Hart;
begin
  if way.state = H_E then
    b := Owner();
    SendSnp(b, trk[t].line, SNP_INVALID, t);
    trk[t].snoop[b] := true;
    trk[t].deposit := true;
  else
    InvalidateHolders(t, SNP_INVALID, trk[t].hart, false);
  endif;
  way.state := H_M;
  ClearSharers();
  trk[t].amo := true;
  AtomicStep(t);
end;

-- Pipeline decision for a tracker that holds its line
procedure Decide(t: Trk; fresh: boolean);
var l: Line; a: Hart; v: Line; b: Hart; listed: boolean;
begin
  l := trk[t].line;
  a := trk[t].hart;
  trk[t].state := T_ACTIVE;

  -- Handle a miss
  if !Resident(l) then
    switch trk[t].op
    case WRITE_BACK, EVICT_CLEAN, CLEAN_SHARED, CLEAN_INVALID, MAKE_INVALID:
      CompleteNow(t, fresh);
      return;
    else
      if way.valid then
        v := way.line;
        if LineHeld(v) then
          trk[t].state := T_SET_WAIT;
          return;
        endif;
        StartVictim(t, v);
      endif;
      undefine way;
      way.valid := true;
      way.line := l;
      ClearSharers();
      if trk[t].op = STASH then
        way.state := H_M;
        trk[t].stash := SP_COLLECT;
        trk[t].data := true;
        SendRsp(a, l, M_DATA_PULL, t);
      elsif trk[t].op = ATOMIC then
        way.state := H_M;
        way.val := mem[l];
        trk[t].amo := true;
        AtomicStep(t);
      else
        way.state := H_E;
        way.val := mem[l];
        way.sharers[a] := true;
        SendData(a, l, t, C_E, mem[l]);
        trk[t].ack := true;
      endif;
      return;
    endswitch;
  endif;

  -- Handle a hit
  listed := way.sharers[a];
  switch trk[t].op
  case READ_SHARED:
    assert !listed "ReadShared from a listed hart";
    switch way.state
    case H_S:
      if NoSharers() then
        way.state := H_E;
        way.sharers[a] := true;
        SendData(a, l, t, C_E, way.val);
      else
        way.sharers[a] := true;
        SendData(a, l, t, C_S, way.val);
      endif;
    case H_E:
      b := Owner();
      SendFwd(b, l, SNP_SHARED_FWD, t, a);
      trk[t].snoop[b] := true;
      trk[t].fwd := b;
      way.state := H_O;
      way.sharers[a] := true;
    case H_O:
      way.sharers[a] := true;
      SendData(a, l, t, C_S, way.val);
    case H_M:
      way.state := H_O;
      way.sharers[a] := true;
      SendData(a, l, t, C_S, way.val);
    endswitch;
    trk[t].ack := true;

  case READ_UNIQUE:
    assert !listed "ReadUnique from a listed hart";
    ReadUnique(t);

  case CLEAN_UNIQUE:
    if listed then
      assert way.state = H_S | way.state = H_O "CleanUnique from an exclusive holder";
      if way.state = H_O then
        trk[t].grant := C_M;
      else
        trk[t].grant := C_E;
      endif;
      trk[t].dataless := true;
      InvalidateHolders(t, SNP_INVALID, a, true);
      way.state := H_E;
      SetOnly(a);
      if !AnySnoop(t) then
        SendGrant(t);
      endif;
    else
      ReadUnique(t);
    endif;

  case WRITE_BACK:
    if listed then
      assert way.state = H_E "WriteBack from a sharer";
      SendRsp(a, l, M_DATA_PULL, t);
      trk[t].data := true;
      way.state := H_M;
      ClearSharers();
      undefine way.val;
    else
      CompleteNow(t, fresh);
      return;
    endif;

  case EVICT_CLEAN:
    if listed then
      assert way.state != H_M "EvictClean on M";
      way.sharers[a] := false;
      if way.state = H_E then
        way.state := H_S;
      elsif way.state = H_O & NoSharers() then
        way.state := H_M;
      endif;
    endif;
    CompleteNow(t, fresh);
    return;

  case CLEAN_SHARED:
    switch way.state
    case H_S:
      CompleteNow(t, fresh);
      return;
    case H_O, H_M:
      mem[l] := way.val;
      way.state := H_S;
      CompleteNow(t, fresh);
      return;
    case H_E:
      b := Owner();
      SendSnp(b, l, SNP_CLEAN, t);
      trk[t].snoop[b] := true;
    endswitch;

  case CLEAN_INVALID:
    if way.state = H_O | way.state = H_M then
      mem[l] := way.val;
    endif;
    InvalidateHolders(t, SNP_INVALID, a, false);
    ClearWay();
    if !AnySnoop(t) then
      CompleteNow(t, fresh);
      return;
    endif;

  case MAKE_INVALID:
    InvalidateHolders(t, SNP_MAKE_INVALID, a, false);
    ClearWay();
    if !AnySnoop(t) then
      latest[l] := mem[l];
      CompleteNow(t, fresh);
      return;
    endif;

  case STASH:
    InvalidateHolders(t, SNP_MAKE_INVALID, a, false);
    way.state := H_M;
    ClearSharers();
    undefine way.val;
    trk[t].stash := SP_COLLECT;
    trk[t].data := true;
    SendRsp(a, l, M_DATA_PULL, t);

  case ATOMIC:
    AtomicHit(t);

  else
    error "unexpected request";
  endswitch;
end;

-- Write the stash data once every old copy is gone, then offer the line
procedure StashWrite(t: Trk);
var l: Line; nv: Val;
begin
  l := trk[t].line;
  nv := (latest[l] + 1) % VALUE_COUNT;
  way.val := nv;
  latest[l] := nv;
  SendComp(trk[t].hart, l, t);
  SendSnp(trk[t].target, l, STASH_OFFER, t);
  trk[t].stash := SP_OFFER;
end;

procedure SnoopsDone(t: Trk);
var l: Line;
begin
  l := trk[t].line;
  switch trk[t].op
  case READ_UNIQUE, CLEAN_UNIQUE:
    if !isundefined(trk[t].grant) then
      SendGrant(t);
    endif;
  case CLEAN_SHARED, CLEAN_INVALID:
    SendComp(trk[t].hart, l, t);
  case MAKE_INVALID:
    latest[l] := mem[l];
    SendComp(trk[t].hart, l, t);
  case STASH:
    if !trk[t].data then
      StashWrite(t);
    endif;
  case ATOMIC:
    AtomicStep(t);
  else
  endswitch;
end;

-- Snoop response for the tracker's own line
procedure LineResponse(t: Trk; h: Hart; m: InMsg);
var a: Hart; l: Line;
begin
  a := trk[t].hart;
  l := trk[t].line;
  trk[t].snoop[h] := false;

  if !isundefined(trk[t].fwd) then
    assert trk[t].fwd = h "response from a hart not snooped";
    undefine trk[t].fwd;
    if trk[t].op = READ_SHARED then
      if m.kind = I_SNP_RESP_DATA & m.fwd then
        way.val := m.val;
        if m.state = C_I then
          way.sharers[h] := false;
        endif;
      elsif m.kind = I_SNP_RESP & !m.fwd & m.state = C_I then
        way.sharers[h] := false;
        way.state := H_E;
        SendData(a, l, t, C_E, way.val);
      else
        error "unexpected response to SnpSharedFwd";
      endif;
    else
      if m.kind = I_SNP_RESP & m.state = C_I & m.fwd then
      elsif m.kind = I_SNP_RESP & m.state = C_I & !m.fwd then
        SendData(a, l, t, C_E, way.val);
      else
        error "unexpected response to SnpUniqueFwd";
      endif;
    endif;
  else
    switch trk[t].op
    case READ_UNIQUE, CLEAN_UNIQUE, MAKE_INVALID, STASH:
      assert m.kind = I_SNP_RESP & m.state = C_I "unexpected response to an invalidation";
    case ATOMIC:
      assert m.state = C_I "copy kept after SnpInvalid";
      if m.kind = I_SNP_RESP_DATA then
        assert trk[t].deposit "dirty data from a hart that was not the owner";

        -- Apply ahead of the requester's deposit when that fault is planted
        if FAULT_APPLY_BEFORE_DEPOSIT & h = a & !AnySnoop(t) then
          AtomicStep(t);
          way.val := m.val;
          return;
        endif;

        way.val := m.val;
      endif;
    case CLEAN_INVALID:
      assert m.state = C_I "copy kept after SnpInvalid";
      if m.kind = I_SNP_RESP_DATA then
        mem[l] := m.val;
      endif;
    case CLEAN_SHARED:
      way.state := H_S;
      if m.kind = I_SNP_RESP_DATA then
        mem[l] := m.val;
        way.val := m.val;
      endif;
      if m.state = C_I then
        way.sharers[h] := false;
      endif;
    else
      error "snoop response for a request that sent none";
    endswitch;
  endif;

  if !AnySnoop(t) then
    SnoopsDone(t);
  endif;
  TryFinish(t);
end;

procedure VictimResponse(t: Trk; h: Hart; m: InMsg);
var v: Line;
begin
  v := trk[t].victim;
  trk[t].vsnoop[h] := false;
  assert m.state = C_I "victim copy kept";
  if m.kind = I_SNP_RESP_DATA then
    mem[v] := m.val;
  endif;
  if !AnyVictimSnoop(t) then
    undefine trk[t].victim;
    ReleaseLine(v);
  endif;
  TryFinish(t);
end;

function ExpectsLineSnoop(t: Trk; h: Hart; l: Line): boolean;
begin
  if trk[t].state != T_ACTIVE then
    return false;
  endif;
  return trk[t].line = l & trk[t].snoop[h];
end;

function ExpectsVictimSnoop(t: Trk; h: Hart; l: Line): boolean;
begin
  if trk[t].state != T_ACTIVE then
    return false;
  endif;
  if isundefined(trk[t].victim) then
    return false;
  endif;
  return trk[t].victim = l & trk[t].vsnoop[h];
end;

-- Pipeline entry of a decoded request
procedure Start(t: Trk; e: ReqEntry);
var l: Line;
begin
  l := e.line;
  undefine trk[t];
  trk[t].state := T_CHAINED;
  trk[t].hart := e.hart;
  trk[t].line := l;
  trk[t].op := e.op;
  if e.op = STASH then
    trk[t].target := e.target;
  endif;
  for h: Hart do
    trk[t].snoop[h] := false;
    trk[t].vsnoop[h] := false;
  endfor;
  trk[t].ack := false;
  trk[t].data := false;
  trk[t].amo := false;
  trk[t].deposit := false;

  -- Pull the operand at the first pass, waiting or not
  if e.op = ATOMIC then
    SendRsp(e.hart, l, M_DATA_PULL, t);
    trk[t].data := true;
  endif;

  if LineHeld(l) then
    chain[l][chain_len[l]] := t;
    chain_len[l] := chain_len[l] + 1;
  else
    Decide(t, true);
  endif;
end;

procedure PopFifo();
begin
  for i: QueueIndex do
    if i + 1 < fifo_len then
      fifo[i] := fifo[i + 1];
    endif;
  endfor;
  undefine fifo[fifo_len - 1];
  fifo_len := fifo_len - 1;
end;

procedure Enqueue(h: Hart; l: Line; o: Op; tg: Hart; g: boolean);
begin
  assert fifo_len < QUEUE_DEPTH "request buffer overflow";
  fifo[fifo_len].hart := h;
  fifo[fifo_len].line := l;
  fifo[fifo_len].op := o;
  if o = STASH then
    fifo[fifo_len].target := tg;
  endif;
  fifo[fifo_len].granted := g;
  fifo_len := fifo_len + 1;
end;

-- Hart helpers

function Idle(h: Hart; l: Line): boolean;
begin
  return isundefined(harts[h].line[l].op);
end;

function Holding(h: Hart): boolean;
begin
  return exists l: Line do
    !isundefined(harts[h].line[l].phase) & harts[h].line[l].phase = P_REFUSED
  endexists;
end;

function Outstanding(h: Hart): Small;
var n: Small;
begin
  n := 0;
  for l: Line do
    if !Idle(h, l) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function TotalOutstanding(): QueueLength;
var n: QueueLength;
begin
  n := 0;
  for h: Hart do
    for l: Line do
      if !Idle(h, l) then
        if harts[h].line[l].op != STASH_FILL then
          n := n + 1;
        endif;
      endif;
    endfor;
  endfor;
  return n;
end;

function Special(o: Op): boolean;
begin
  return o = CLEAN_SHARED | o = CLEAN_INVALID | o = MAKE_INVALID | o = STASH;
end;

function SpecialOutstanding(): QueueLength;
var n: QueueLength;
begin
  n := 0;
  for h: Hart do
    for l: Line do
      if !Idle(h, l) then
        if Special(harts[h].line[l].op) then
          n := n + 1;
        endif;
      endif;
    endfor;
  endfor;
  return n;
end;

function MayIssue(h: Hart; l: Line; o: Op): boolean;
begin
  if closed | !Idle(h, l) | fifo_len = QUEUE_DEPTH then
    return false;
  endif;
  if Refusable(o) & Holding(h) then
    return false;
  endif;
  if (o = CLEAN_SHARED | o = CLEAN_INVALID | o = MAKE_INVALID) & !MAINTENANCE then
    return false;
  endif;
  if o = STASH & !STASHES then
    return false;
  endif;
  if o = ATOMIC & !ATOMICS then
    return false;
  endif;
  if o = CLEAN_UNIQUE & !UPGRADES then
    return false;
  endif;
  if Special(o) & SpecialOutstanding() >= SPECIAL_LIMIT then
    return false;
  endif;
  -- An eviction may go beside the hart's other requests, for example a refused one
  if EVICTIONS_BESIDE & Eviction(o) then
    return Outstanding(h) <= OUTSTANDING & TotalOutstanding() < TXN_LIMIT;
  endif;
  return Outstanding(h) < OUTSTANDING & TotalOutstanding() < TXN_LIMIT;
end;

procedure Issue(h: Hart; l: Line; o: Op; tg: Hart);
begin
  harts[h].line[l].op := o;
  harts[h].line[l].phase := P_OUT;
  Enqueue(h, l, o, tg, false);
end;

procedure EndTxn(h: Hart; l: Line);
begin
  undefine harts[h].line[l].op;
  undefine harts[h].line[l].phase;
end;

procedure SetCopy(h: Hart; l: Line; s: CacheState);
begin
  harts[h].line[l].cs := s;
  if s = C_I then
    undefine harts[h].line[l].val;
  endif;
end;

function Quiescent(): boolean;
begin
  return fifo_len = 0
    & (forall t: Trk do trk[t].state = T_FREE endforall)
    & (forall h: Hart do
         owed[h] = 0 & grant_msgs[h] = 0 & harts[h].grants = 0
         & (forall l: Line do
              Idle(h, l) & isundefined(snp[h][l].kind)
              & isundefined(rsp[h][l].kind) & isundefined(ans[h][l].kind)
              & isundefined(acks[h][l].kind) & isundefined(wdata[h][l].kind)
            endforall)
       endforall);
end;

function BusyCount(): Count;
var n: Count;
begin
  n := 0;
  for t: Trk do
    if trk[t].state != T_FREE & trk_class[t] = K_REQUEST then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function SharerCount(): HartCount;
var n: HartCount;
begin
  n := 0;
  for h: Hart do
    if way.sharers[h] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Where the latest write of a line must be while no tracker holds it
function StableDataOk(l: Line): boolean;
var b: Hart;
begin
  if !Resident(l) then
    return mem[l] = latest[l];
  endif;
  switch way.state
  case H_S:
    return way.val = latest[l] & mem[l] = latest[l];
  case H_O, H_M:
    return way.val = latest[l];
  case H_E:
    b := Owner();
    if harts[b].line[l].cs = C_E | harts[b].line[l].cs = C_M then
      return true;
    endif;
    if harts[b].line[l].cs != C_I | Idle(b, l) then
      return false;
    endif;
    if harts[b].line[l].op = WRITE_BACK then
      if isundefined(harts[b].line[l].wb) then
        return false;
      endif;
      return harts[b].line[l].wb = latest[l];
    endif;
    if harts[b].line[l].op = EVICT_CLEAN then
      return way.val = latest[l] & mem[l] = latest[l];
    endif;
    return false;
  endswitch;
  return false;
end;

-- Races of an atomic that its check must reach

function BusyWith(t: Trk; o: Op): boolean;
begin
  if trk[t].state = T_FREE | trk[t].state = T_GRANT then
    return false;
  endif;
  return trk[t].op = o;
end;

function OperandWhileWaiting(): boolean;
begin
  return exists t: Trk do
    BusyWith(t, ATOMIC) & trk[t].state != T_ACTIVE & !trk[t].data
  endexists;
end;

function OperandAfterLine(): boolean;
begin
  return exists t: Trk do
    BusyWith(t, ATOMIC) & trk[t].state = T_ACTIVE & trk[t].amo & trk[t].data
    & !AnySnoop(t)
  endexists;
end;

function RequesterDepositPending(): boolean;
var a: Hart; l: Line;
begin
  for t: Trk do
    if BusyWith(t, ATOMIC) & trk[t].state = T_ACTIVE then
      a := trk[t].hart;
      l := trk[t].line;
      if !isundefined(ans[a][l].kind) then
        if ans[a][l].kind = I_SNP_RESP_DATA & ans[a][l].trk = t then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function EvictionCrossesAtomic(o: Op): boolean;
begin
  return exists t: Trk do exists h: Hart do
    BusyWith(t, ATOMIC) & trk[t].state = T_ACTIVE & trk[t].snoop[h]
    & h != trk[t].hart & !Idle(h, trk[t].line)
    & harts[h].line[trk[t].line].op = o
  endexists endexists;
end;

function AtomicBehind(o: Op): boolean;
begin
  return exists t: Trk do exists u: Trk do
    BusyWith(t, ATOMIC) & trk[t].state = T_CHAINED
    & BusyWith(u, o) & trk[u].state = T_ACTIVE & trk[u].line = trk[t].line
  endexists endexists;
end;

function BehindAtomic(o: Op): boolean;
begin
  return exists t: Trk do exists u: Trk do
    BusyWith(u, o) & trk[u].state = T_CHAINED
    & BusyWith(t, ATOMIC) & trk[t].state = T_ACTIVE & trk[u].line = trk[t].line
  endexists endexists;
end;

function AtomicBehindMaintenance(): boolean;
begin
  return AtomicBehind(CLEAN_SHARED) | AtomicBehind(CLEAN_INVALID)
    | AtomicBehind(MAKE_INVALID);
end;

function MaintenanceBehindAtomic(): boolean;
begin
  return BehindAtomic(CLEAN_SHARED) | BehindAtomic(CLEAN_INVALID)
    | BehindAtomic(MAKE_INVALID);
end;

function AtomicRefused(): boolean;
begin
  return exists h: Hart do exists l: Line do
    !Idle(h, l) & harts[h].line[l].op = ATOMIC & harts[h].line[l].phase = P_REFUSED
  endexists endexists;
end;

startstate
var n: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;
begin
  for h: Hart do
    for l: Line do
      undefine harts[h].line[l];
      harts[h].line[l].cs := C_I;
      undefine snp[h][l];
      undefine rsp[h][l];
      undefine ans[h][l];
      undefine acks[h][l];
      undefine wdata[h][l];
    endfor;
    harts[h].grants := 0;
    grant_msgs[h] := 0;
    owed[h] := 0;
  endfor;
  undefine fifo;
  fifo_len := 0;
  n := 0;
  for t: Trk do
    undefine trk[t];
    trk[t].state := T_FREE;
    if n < TRACKER_COUNT then
      trk_class[t] := K_REQUEST;
    else
      trk_class[t] := K_EVICTION;
    endif;
    n := n + 1;
  endfor;
  for l: Line do
    undefine chain[l];
    chain_len[l] := 0;
    mem[l] := 0;
    latest[l] := 0;
  endfor;
  ClearWay();
  used := 0;
  quota_raised := false;
  closed := false;
end;

-- Hart actions

ruleset h: Hart; l: Line do

  -- A hart may also write the copy that it keeps while its Atomic waits
  rule "hart writes"
    !closed & (Idle(h, l) | harts[h].line[l].op = ATOMIC)
    & (harts[h].line[l].cs = C_E | harts[h].line[l].cs = C_M)
  ==>
  begin
    latest[l] := (latest[l] + 1) % VALUE_COUNT;
    harts[h].line[l].cs := C_M;
    harts[h].line[l].val := latest[l];
  endrule;

  rule "hart sends ReadShared"
    harts[h].line[l].cs = C_I & MayIssue(h, l, READ_SHARED)
  ==>
  begin
    Issue(h, l, READ_SHARED, h);
  endrule;

  rule "hart sends ReadUnique"
    harts[h].line[l].cs = C_I & MayIssue(h, l, READ_UNIQUE)
  ==>
  begin
    Issue(h, l, READ_UNIQUE, h);
  endrule;

  rule "hart sends CleanUnique"
    harts[h].line[l].cs = C_S & MayIssue(h, l, CLEAN_UNIQUE)
  ==>
  begin
    Issue(h, l, CLEAN_UNIQUE, h);
  endrule;

  rule "hart evicts dirty"
    harts[h].line[l].cs = C_M & MayIssue(h, l, WRITE_BACK)
  ==>
  begin
    harts[h].line[l].wb := harts[h].line[l].val;
    SetCopy(h, l, C_I);
    Issue(h, l, WRITE_BACK, h);
  endrule;

  rule "hart evicts clean"
    (harts[h].line[l].cs = C_S | harts[h].line[l].cs = C_E)
    & MayIssue(h, l, EVICT_CLEAN)
  ==>
  begin
    SetCopy(h, l, C_I);
    Issue(h, l, EVICT_CLEAN, h);
  endrule;

  rule "hart sends Atomic"
    MayIssue(h, l, ATOMIC)
  ==>
  begin
    Issue(h, l, ATOMIC, h);
  endrule;

  rule "hart sends CleanShared"
    MayIssue(h, l, CLEAN_SHARED)
  ==>
  begin
    Issue(h, l, CLEAN_SHARED, h);
  endrule;

  rule "hart sends CleanInvalid"
    MayIssue(h, l, CLEAN_INVALID)
  ==>
  begin
    Issue(h, l, CLEAN_INVALID, h);
  endrule;

  rule "hart sends MakeInvalid"
    MayIssue(h, l, MAKE_INVALID)
  ==>
  begin
    Issue(h, l, MAKE_INVALID, h);
  endrule;

  rule "hart resends with grant"
    !isundefined(harts[h].line[l].phase)
    & harts[h].line[l].phase = P_REFUSED
    & harts[h].grants > 0
    & fifo_len < QUEUE_DEPTH
  ==>
  begin
    harts[h].grants := harts[h].grants - 1;
    harts[h].line[l].phase := P_OUT;
    Enqueue(h, l, harts[h].line[l].op, h, true);
  endrule;

  -- Answer a snoop
  rule "hart takes snoop"
    !isundefined(snp[h][l].kind)
  ==>
  var m: SnpMsg; cs: CacheState; hasbuf: boolean; v: Val;
  begin
    m := snp[h][l];
    undefine snp[h][l];
    cs := harts[h].line[l].cs;
    hasbuf := !isundefined(harts[h].line[l].wb);
    switch m.kind
    case SNP_SHARED_FWD:
      if cs = C_E | cs = C_M then
        v := harts[h].line[l].val;
        assert isundefined(rsp[m.req][l].kind) "forward target busy";
        SendData(m.req, l, m.trk, C_S, v);
        SendSnpData(h, l, m.trk, C_S, v, true);
        ans[h][l].dirty := (cs = C_M);
        SetCopy(h, l, C_S);
      elsif hasbuf then
        v := harts[h].line[l].wb;
        SendData(m.req, l, m.trk, C_S, v);
        SendSnpData(h, l, m.trk, C_I, v, true);
      elsif cs = C_I then
        SendSnpResp(h, l, m.trk, C_I, false);
      else
        error "SnpSharedFwd to a sharer";
      endif;
    case SNP_UNIQUE_FWD:
      if cs = C_E | cs = C_M then
        SendData(m.req, l, m.trk, cs, harts[h].line[l].val);
        SetCopy(h, l, C_I);
        SendSnpResp(h, l, m.trk, C_I, true);
      elsif hasbuf then
        SendData(m.req, l, m.trk, C_M, harts[h].line[l].wb);
        SendSnpResp(h, l, m.trk, C_I, true);
      elsif cs = C_I then
        SendSnpResp(h, l, m.trk, C_I, false);
      else
        error "SnpUniqueFwd to a sharer";
      endif;
    case SNP_INVALID:
      if cs = C_M then
        SendSnpData(h, l, m.trk, C_I, harts[h].line[l].val, false);
      elsif hasbuf then
        SendSnpData(h, l, m.trk, C_I, harts[h].line[l].wb, false);
      else
        SendSnpResp(h, l, m.trk, C_I, false);
      endif;
      SetCopy(h, l, C_I);
    case SNP_CLEAN:
      if cs = C_M then
        SendSnpData(h, l, m.trk, C_S, harts[h].line[l].val, false);
        SetCopy(h, l, C_S);
      elsif cs = C_E | cs = C_S then
        SendSnpResp(h, l, m.trk, C_S, false);
        SetCopy(h, l, C_S);
      elsif hasbuf then
        SendSnpData(h, l, m.trk, C_I, harts[h].line[l].wb, false);
      else
        SendSnpResp(h, l, m.trk, C_I, false);
      endif;
    case SNP_MAKE_INVALID:
      SetCopy(h, l, C_I);
      SendSnpResp(h, l, m.trk, C_I, false);
    case STASH_OFFER:
      assert cs = C_I "stash offer to a hart holding a copy";
      if Idle(h, l) then
        harts[h].line[l].op := STASH_FILL;
        harts[h].line[l].phase := P_OUT;
        SendIn(h, l, I_STASH_ACCEPT, m.trk);
      else
        SendIn(h, l, I_STASH_DECLINE, m.trk);
      endif;
    endswitch;
  endrule;

  rule "hart declines stash offer"
    !isundefined(snp[h][l].kind) & snp[h][l].kind = STASH_OFFER & Idle(h, l)
  ==>
  begin
    SendIn(h, l, I_STASH_DECLINE, snp[h][l].trk);
    undefine snp[h][l];
  endrule;

  -- Take a response from the slice or a forwarding hart
  rule "hart takes response"
    !isundefined(rsp[h][l].kind)
  ==>
  var m: RspMsg; o: Op;
  begin
    m := rsp[h][l];
    undefine rsp[h][l];
    assert !Idle(h, l) "response without a transaction";
    o := harts[h].line[l].op;
    assert harts[h].line[l].phase = P_OUT "response to a refused request";
    switch m.kind
    case M_RETRY_ACK:
      assert Refusable(o) "eviction refused";
      harts[h].line[l].phase := P_REFUSED;
    case M_DATA_PULL:
      if o = WRITE_BACK then
        SendIn(h, l, I_WRITE_DATA, m.trk);
        wdata[h][l].val := harts[h].line[l].wb;
        undefine harts[h].line[l].wb;
      elsif o = STASH | o = ATOMIC then
        SendIn(h, l, I_WRITE_DATA, m.trk);
      else
        error "DataPull for a request without data";
      endif;
    case M_COMP:
      switch o
      case CLEAN_UNIQUE:
        assert harts[h].line[l].cs = C_S "dataless upgrade to a hart without a copy";
        harts[h].line[l].cs := m.grant;
        SendIn(h, l, I_COMP_ACK, m.trk);
      case WRITE_BACK:
        undefine harts[h].line[l].wb;
      case EVICT_CLEAN, CLEAN_SHARED, CLEAN_INVALID, MAKE_INVALID, STASH:
      else
        error "Comp for a read";
      endswitch;
      EndTxn(h, l);
    case M_COMP_DATA:
      assert o = READ_SHARED | o = READ_UNIQUE | o = CLEAN_UNIQUE | o = STASH_FILL
        "CompData for a request that reads nothing";
      assert harts[h].line[l].cs = C_I "CompData to a hart holding a copy";
      assert m.val = latest[l] "read returns stale data";
      harts[h].line[l].cs := m.grant;
      harts[h].line[l].val := m.val;
      SendIn(h, l, I_COMP_ACK, m.trk);
      EndTxn(h, l);
    case M_ATOMIC_DATA:
      assert o = ATOMIC "AtomicData for another request";
      assert harts[h].line[l].cs = C_I "AtomicData to a hart holding a copy";
      assert m.val = m.expect "atomic returns a stale value";
      EndTxn(h, l);
    endswitch;
  endrule;

endruleset;

ruleset h: Hart; l: Line; tg: Hart do
  rule "hart sends Stash"
    tg != h
    & harts[h].line[l].cs = C_M
    & MayIssue(h, l, STASH)
  ==>
  begin
    Issue(h, l, STASH, tg);
  endrule;
endruleset;

ruleset h: Hart do
  rule "hart takes CreditGrant"
    grant_msgs[h] > 0
  ==>
  begin
    grant_msgs[h] := grant_msgs[h] - 1;
    harts[h].grants := harts[h].grants + 1;
  endrule;
endruleset;

-- Slice actions

function Refused(e: ReqEntry): boolean;
begin
  return !e.granted & Refusable(e.op) & used >= Quota();
end;

-- A refusal needs no free tracker, so it never waits for one
rule "slice refuses a request"
  fifo_len > 0 & Refused(fifo[0])
==>
var e: ReqEntry;
begin
  e := fifo[0];
  PopFifo();
  assert isundefined(rsp[e.hart][e.line].kind) "two responses in one slot";
  rsp[e.hart][e.line].kind := M_RETRY_ACK;
  owed[e.hart] := owed[e.hart] + 1;
endrule;

ruleset t: Trk do

  rule "slice decodes a request"
    fifo_len > 0
    & !Refused(fifo[0])
    & trk_class[t] = ClassOf(fifo[0].op)
    & (fifo[0].granted -> (trk[t].state = T_GRANT & trk[t].hart = fifo[0].hart))
    & (!fifo[0].granted -> trk[t].state = T_FREE)
  ==>
  var e: ReqEntry;
  begin
    e := fifo[0];
    PopFifo();
    if e.granted then
      assert Refusable(e.op) "granted resend of an eviction";
      owed[e.hart] := owed[e.hart] - 1;
    elsif trk_class[t] = K_REQUEST then
      used := used + 1;
    endif;
    Start(t, e);
  endrule;

  rule "slice re-enters a woken tracker"
    trk[t].state = T_REENTRY
  ==>
  begin
    Decide(t, false);
  endrule;

endruleset;

ruleset h: Hart; t: Trk do
  rule "slice sends CreditGrant"
    trk[t].state = T_FREE
    & trk_class[t] = K_REQUEST
    & owed[h] > GrantsFor(h)
    & used < Quota()
    & GrantCount() < GRANT_LIMIT
  ==>
  begin
    trk[t].state := T_GRANT;
    trk[t].hart := h;
    used := used + 1;
    grant_msgs[h] := grant_msgs[h] + 1;
  endrule;
endruleset;

procedure TakeHartMessage(h: Hart; l: Line; m: InMsg);
var t: Trk;
begin
  t := m.trk;
  switch m.kind
  case I_SNP_RESP, I_SNP_RESP_DATA:
    if ExpectsLineSnoop(t, h, l) then
      LineResponse(t, h, m);
    elsif ExpectsVictimSnoop(t, h, l) then
      VictimResponse(t, h, m);
    else
      error "unexpected snoop response";
    endif;
  case I_COMP_ACK:
    assert trk[t].state = T_ACTIVE "CompAck to an idle tracker";
    assert trk[t].line = l & trk[t].ack "unexpected CompAck";
    if trk[t].op = STASH then
      assert trk[t].target = h "CompAck from a hart not offered the line";
    else
      assert trk[t].hart = h "CompAck from a hart that did not read";
    endif;
    trk[t].ack := false;
    TryFinish(t);
  case I_WRITE_DATA:
    assert trk[t].state != T_FREE & trk[t].state != T_GRANT "WriteData to an idle tracker";
    assert trk[t].state = T_ACTIVE | trk[t].op = ATOMIC "WriteData to a waiting tracker";
    assert trk[t].line = l & trk[t].data & trk[t].hart = h "unexpected WriteData";
    trk[t].data := false;
    if trk[t].op = ATOMIC then
      AtomicStep(t);
    elsif trk[t].op = WRITE_BACK then
      way.val := m.val;
      SendComp(h, l, t);
    elsif !AnySnoop(t) then
      StashWrite(t);
    endif;
    TryFinish(t);
  case I_STASH_ACCEPT, I_STASH_DECLINE:
    assert trk[t].state = T_ACTIVE "stash answer to an idle tracker";
    assert trk[t].op = STASH & trk[t].line = l & trk[t].target = h "unexpected stash answer";
    assert trk[t].stash = SP_OFFER "stash answer before the offer";
    trk[t].stash := SP_DONE;
    if m.kind = I_STASH_ACCEPT then
      way.state := H_O;
      way.sharers[h] := true;
      SendData(h, l, t, C_S, way.val);
      trk[t].ack := true;
    endif;
    TryFinish(t);
  endswitch;
end;

ruleset h: Hart; l: Line do
  rule "slice takes a snoop answer"
    !isundefined(ans[h][l].kind)
  ==>
  var m: InMsg;
  begin
    m := ans[h][l];
    undefine ans[h][l];
    TakeHartMessage(h, l, m);
  endrule;

  rule "slice takes a CompAck"
    !isundefined(acks[h][l].kind)
  ==>
  var m: InMsg;
  begin
    m := acks[h][l];
    undefine acks[h][l];
    TakeHartMessage(h, l, m);
  endrule;

  rule "slice takes WriteData"
    !isundefined(wdata[h][l].kind)
  ==>
  var m: InMsg;
  begin
    m := wdata[h][l];
    undefine wdata[h][l];
    TakeHartMessage(h, l, m);
  endrule;
endruleset;

-- Raise the quota to every tracker while refused requests are owed

rule "software raises the quota"
  QUOTA_RAISE & !quota_raised & !closed
==>
begin
  quota_raised := true;
endrule;

-- Drain mode: new requests stop so that every started one must finish

rule "stop new requests"
  !closed
==>
begin
  closed := true;
endrule;

rule "resume after drain"
  closed & Quiescent()
==>
begin
  closed := false;
endrule;

-- Properties

invariant "one writer or many readers"
  forall l: Line do forall i: Hart do forall j: Hart do
    (i != j & (harts[i].line[l].cs = C_E | harts[i].line[l].cs = C_M))
      -> harts[j].line[l].cs = C_I
  endforall endforall endforall;

invariant "every copy holds the latest write"
  forall l: Line do forall h: Hart do
    harts[h].line[l].cs != C_I -> harts[h].line[l].val = latest[l]
  endforall endforall;

invariant "every copy is listed in the slice"
  forall l: Line do forall h: Hart do
    harts[h].line[l].cs != C_I
      -> ((Resident(l) & way.sharers[h]) | SnoopPending(h, l))
  endforall endforall;

invariant "an exclusive clean copy matches memory"
  forall l: Line do forall h: Hart do
    harts[h].line[l].cs = C_E -> mem[l] = latest[l]
  endforall endforall;

invariant "no two trackers hold one line"
  forall l: Line do forall i: Trk do forall j: Trk do
    (i != j & Holds(i, l)) -> !Holds(j, l)
  endforall endforall endforall;

invariant "only a held line has a chain"
  forall l: Line do chain_len[l] > 0 -> LineHeld(l) endforall;

invariant "the partition count matches the trackers"
  used = BusyCount();

invariant "the directory entry is well formed"
  way.valid ->
    ((way.state = H_E -> SharerCount() = 1)
     & (way.state = H_M -> SharerCount() = 0)
     & (way.state = H_O -> SharerCount() > 0));

invariant "the slice never drops the latest write"
  forall l: Line do !LineHeld(l) -> StableDataOk(l) endforall;

invariant "every tracker holds a request of its class"
  forall t: Trk do
    (trk[t].state != T_FREE & trk[t].state != T_GRANT)
      -> trk_class[t] = ClassOf(trk[t].op)
  endforall;

invariant "an eviction tracker reads nothing and snoops no hart"
  forall t: Trk do
    (trk_class[t] = K_EVICTION & trk[t].state = T_ACTIVE)
      -> (!AnySnoop(t) & isundefined(trk[t].victim) & !trk[t].ack)
  endforall;

cover "an atomic's operand arrives while it waits" !ATOMICS | OperandWhileWaiting();

cover "an atomic has its line before its operand" !ATOMICS | OperandAfterLine();

cover "an atomic waits for its requester's dirty data" !ATOMICS | RequesterDepositPending();

cover "a WriteBack crosses an atomic's SnpInvalid" !ATOMICS | EvictionCrossesAtomic(WRITE_BACK);

cover "an EvictClean crosses an atomic's SnpInvalid" !ATOMICS | EvictionCrossesAtomic(EVICT_CLEAN);

cover "an atomic waits behind a stash" !ATOMICS | !STASHES | AtomicBehind(STASH);

cover "an atomic waits behind a read" !ATOMICS | AtomicBehind(READ_SHARED);

cover "a ReadUnique waits behind an atomic" !ATOMICS | BehindAtomic(READ_UNIQUE);

cover "a CleanUnique waits behind an atomic" !ATOMICS | !UPGRADES | BehindAtomic(CLEAN_UNIQUE);

cover "an atomic waits behind a clean or invalidate" !ATOMICS | !MAINTENANCE | AtomicBehindMaintenance();

cover "a clean or invalidate waits behind an atomic" !ATOMICS | !MAINTENANCE | MaintenanceBehindAtomic();

cover "an atomic is refused at its quota" !ATOMICS | TXN_LIMIT <= QUOTA_LOW | AtomicRefused();
