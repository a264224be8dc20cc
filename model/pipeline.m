-- Appleby-LLC tag pipeline and trackers

const
  TRACKER_COUNT: 2;
  EVICT_TRACKER_COUNT: 1;
  WAY_COUNT: 2;
  LINES_PER_SET: 3;
  QUEUE_DEPTH: 1;
  ENTRY_COUNT: 1;
  UPDATES: false;
  STASHES: false;
  REQUEST_SETS: 2;
  EVICT_BOTH_SETS: false;
  WRITE_WAITS: false;

  -- Set one to false to get its counterexample back
  FIX_READ_BYPASS: true;
  FIX_RELEASE_RACE: true;
  FIX_ENTRY_CHECK: true;
  FIX_STASH_WAIT: true;
  FIX_RETIRE_WINDOW: true;
  FIX_LOOK_AGAIN: true;

type
  Trk: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT-1;
  Way: 0..WAY_COUNT-1;
  Set: 0..1;
  Index: scalarset(LINES_PER_SET);
  Line: record
    set: Set;
    index: Index;
  end;
  QueueIndex: 0..QUEUE_DEPTH-1;
  QueueLength: 0..QUEUE_DEPTH;
  EntryCount: -1..ENTRY_COUNT;

  Req: enum { READ, EVICT, WRITE_BACK, STASH, CLEAN };
  MemState: enum { M_NONE, M_JOB, M_LOOKED, M_WAIT, M_DONE };
  WriteCount: 0..2;
  UpdateState: enum { U_NONE, U_ASKED, U_PIPE };
  OpKind: enum { NEW, REENTER, UPDATE };
  TrkState: enum { T_FREE, T_RESERVED, T_ACTIVE, T_WAIT_LINE, T_WAIT_SET,
                   T_WAIT_ENTRY, T_PENDING, T_PIPE };

  WayEntry: record
    valid: boolean;
    index: Index;
  end;

  Row: record
    way: array [Way] of WayEntry;
  end;

  TrkRec: record
    state: TrkState;
    req: Req;
    line: Line;
    target: Way;
    victim: Index;
    succ: Trk;
    vsucc: Trk;
    update: UpdateState;
    mem: MemState;
  end;

  Stage: record
    valid: boolean;
    kind: OpKind;
    req: Req;
    line: Line;
    target: Way;
    trk: Trk;
    stale: boolean;
    tail: Trk;
    tail_victim: boolean;
    holder: Trk;
    busy: array [Index] of boolean;
    tail_released: boolean;
    holder_released: boolean;
    set_released: boolean;
    entry_ok: boolean;
    entry_taken: boolean;
    entry_freed: boolean;
  end;

  QueueEntry: record
    set: Set;
    row: Row;
  end;

  Event: enum { E_NONE, E_FINISH, E_VICTIM_DONE, E_UPDATE, E_ENTRY_FREE };

var
  trk: array [Trk] of TrkRec;
  s1: Stage;
  s2: Stage;
  s3: Stage;
  s4: Stage;
  ram: array [Set] of Row;
  latest: array [Set] of Row;
  queue: array [QueueIndex] of QueueEntry;
  queue_len: QueueLength;
  free_entries: EntryCount;
  claimed: 0..ENTRY_COUNT;
  offer: record
    valid: boolean;
    line: Line;
    req: Req;
    target: Way;
  end;
  pending: array [Set] of array [Index] of WriteCount;
  memop: record
    valid: boolean;
    retire: boolean;
    line: Line;
  end;

function SetOf(l: Line): Set;
begin
  return l.set;
end;

function MakeLine(s: Set; i: Index): Line;
var l: Line;
begin
  l.set := s;
  l.index := i;
  return l;
end;

function VictimLine(t: Trk): Line;
begin
  return MakeLine(trk[t].line.set, trk[t].victim);
end;

-- Tracker classes, request trackers first

function EvictionTracker(t: Trk): boolean;
begin
  return t >= TRACKER_COUNT;
end;

function EvictionReq(r: Req): boolean;
begin
  return r = EVICT | r = WRITE_BACK;
end;

-- Chain queries

function HeadOf(t: Trk; l: Line): boolean;
begin
  switch trk[t].state
  case T_ACTIVE, T_WAIT_SET, T_WAIT_ENTRY, T_PENDING, T_PIPE:
    if trk[t].line = l then
      return true;
    endif;
    if !isundefined(trk[t].victim) then
      return VictimLine(t) = l;
    endif;
  else
  endswitch;
  return false;
end;

function OnChain(t: Trk; l: Line): boolean;
begin
  if trk[t].state = T_WAIT_LINE then
    return trk[t].line = l;
  endif;
  return HeadOf(t, l);
end;

function LineHeld(l: Line): boolean;
begin
  return exists t: Trk do OnChain(t, l) endexists;
end;

-- Only an active tracker makes its line's way busy, and a waiting one does not
function ActiveOn(t: Trk; l: Line): boolean;
begin
  if trk[t].state != T_ACTIVE then
    return false;
  endif;
  if trk[t].line = l then
    return true;
  endif;
  if isundefined(trk[t].victim) then
    return false;
  endif;
  return VictimLine(t) = l;
end;

function LineBusy(l: Line): boolean;
begin
  if !FIX_STASH_WAIT then
    return LineHeld(l);
  endif;
  return exists t: Trk do ActiveOn(t, l) endexists;
end;

-- A tracker is the successor slot owner for a line if it holds it as its victim
function VictimRole(t: Trk; l: Line): boolean;
begin
  if trk[t].state != T_ACTIVE then
    return false;
  endif;
  if isundefined(trk[t].victim) then
    return false;
  endif;
  return VictimLine(t) = l;
end;

function HasNext(t: Trk; l: Line): boolean;
begin
  if VictimRole(t, l) then
    return !isundefined(trk[t].vsucc);
  endif;
  return !isundefined(trk[t].succ);
end;

function IsTail(t: Trk; l: Line): boolean;
begin
  return OnChain(t, l) & !HasNext(t, l);
end;

-- Row helpers

function WayOf(r: Row; l: Line): 0..WAY_COUNT;
begin
  for w: Way do
    if r.way[w].valid then
      if r.way[w].index = l.index then
        return w;
      endif;
    endif;
  endfor;
  return WAY_COUNT;
end;

-- Requests to the second set may fill only way 0, as a one-way mask would allow
function Allowed(s: Set; w: Way): boolean;
begin
  return s = 0 | w = 0;
end;

-- A stash may fill only its target's way, as a one-way mask would allow
function TrkAllows(t: Trk; w: Way): boolean;
begin
  if trk[t].req = STASH then
    return w = trk[t].target;
  endif;
  return Allowed(SetOf(trk[t].line), w);
end;

function FreeWay(r: Row; s: Set): 0..WAY_COUNT;
begin
  for w: Way do
    if Allowed(s, w) & !r.way[w].valid then
      return w;
    endif;
  endfor;
  return WAY_COUNT;
end;

-- Lowest way whose line no tracker holds, standing in for RRIP
function VictimWay(r: Row; s: Set; busy: array [Index] of boolean): 0..WAY_COUNT;
begin
  for w: Way do
    if Allowed(s, w) & r.way[w].valid then
      if !busy[r.way[w].index] then
        return w;
      endif;
    endif;
  endfor;
  return WAY_COUNT;
end;

function QueuedRow(s: Set): 0..QUEUE_DEPTH;
var found: 0..QUEUE_DEPTH;
begin
  found := QUEUE_DEPTH;
  for i: QueueIndex do
    if i < queue_len then
      if queue[i].set = s then
        found := i;
      endif;
    endif;
  endfor;
  return found;
end;

-- Wakeups

procedure NoteRelease(var st: Stage; t: Trk; l: Line; victim: boolean);
begin
  if st.valid then
    if SetOf(st.line) = SetOf(l) then
      st.set_released := true;
    endif;
    if !isundefined(st.tail) then
      if st.tail = t & st.line = l & st.tail_victim = victim then
        st.tail_released := true;
      endif;
    endif;
    if !isundefined(st.holder) then
      if st.holder = t & st.line = l & victim then
        st.holder_released := true;
      endif;
    endif;
  endif;
end;

procedure NoteEntry(var st: Stage);
begin
  if st.valid then
    st.entry_freed := true;
  endif;
end;

-- Release one line of a tracker and wake what waits on it
procedure ReleaseLine(t: Trk; l: Line; victim: boolean);
var n: Trk;
begin
  if victim then
    if !isundefined(trk[t].vsucc) then
      n := trk[t].vsucc;
      undefine trk[t].vsucc;
      assert trk[n].state = T_WAIT_LINE "woken tracker was not waiting";
      trk[n].state := T_PENDING;
    endif;
  else
    if !isundefined(trk[t].succ) then
      n := trk[t].succ;
      undefine trk[t].succ;
      assert trk[n].state = T_WAIT_LINE "woken tracker was not waiting";
      trk[n].state := T_PENDING;
    endif;
  endif;
  for u: Trk do
    if trk[u].state = T_WAIT_SET then
      if SetOf(trk[u].line) = SetOf(l) then
        trk[u].state := T_PENDING;
      endif;
    endif;
  endfor;
  NoteRelease(s2, t, l, victim);
  NoteRelease(s3, t, l, victim);
  NoteRelease(s4, t, l, victim);
end;

procedure FreeEntry();
begin
  free_entries := free_entries + 1;
  for u: Trk do
    if trk[u].state = T_WAIT_ENTRY then
      trk[u].state := T_PENDING;
    endif;
  endfor;
  NoteEntry(s4);
end;

procedure FreeTracker(t: Trk);
begin
  undefine trk[t];
  trk[t].state := T_FREE;
end;

-- Keep the successors of a tracker that re-enters
procedure Park(t: Trk; st: Stage; s: TrkState);
begin
  trk[t].state := s;
  trk[t].req := st.req;
  trk[t].line := st.line;
  if st.req = STASH then
    trk[t].target := st.target;
  else
    undefine trk[t].target;
  endif;
  trk[t].update := U_NONE;
  trk[t].mem := M_NONE;
end;

procedure Snapshot(var st: Stage);
begin
  for i: Index do
    st.busy[i] := LineBusy(MakeLine(SetOf(st.line), i));
  endfor;
  undefine st.tail;
  undefine st.tail_victim;
  undefine st.holder;
  -- A new request chains behind the last request on its line, else behind a victim hold
  for t: Trk do
    if IsTail(t, st.line) & !VictimRole(t, st.line) then
      st.tail := t;
      st.tail_victim := false;
    endif;
  endfor;
  for t: Trk do
    if isundefined(st.tail) & IsTail(t, st.line) then
      st.tail := t;
      st.tail_victim := VictimRole(t, st.line);
    endif;
    if VictimRole(t, st.line) then
      st.holder := t;
    endif;
  endfor;
  st.tail_released := false;
  st.holder_released := false;
  st.set_released := false;
end;

function NeedsVictim(st: Stage): boolean;
var r: Row;
begin
  r := latest[SetOf(st.line)];
  if st.kind = UPDATE then
    return false;
  endif;
  if st.req = STASH then
    return WayOf(r, st.line) != st.target & r.way[st.target].valid;
  endif;
  return st.req = READ & WayOf(r, st.line) = WAY_COUNT & FreeWay(r, SetOf(st.line)) = WAY_COUNT;
end;

-- Move or place a stashed line into its target's way, freeing its old way
procedure PlaceStash(var out: Row; l: Line; target: Way);
var w: 0..WAY_COUNT;
begin
  w := WayOf(out, l);
  if w != WAY_COUNT then
    out.way[w].valid := false;
    undefine out.way[w].index;
  endif;
  out.way[target].valid := true;
  out.way[target].index := l.index;
end;

-- Decide at S4, returning the row to write
procedure Decide(st: Stage; var out: Row; var writes: boolean);
var t: Trk; l: Line; w: 0..WAY_COUNT; v: Line; held: boolean; used: boolean;
begin
  t := st.trk;
  l := st.line;
  out := latest[SetOf(l)];
  writes := false;
  used := false;

  if st.kind = UPDATE then
    -- Write a tracker's own directory update
    assert WayOf(out, l) != WAY_COUNT "update of a line that is not resident";
    trk[t].update := U_NONE;
    writes := true;
  else
    held := st.kind = NEW & !isundefined(st.tail);
    w := WayOf(out, l);
    if held & FIX_RELEASE_RACE & st.tail_released then
      -- Go round again because the tail left after the lookup
      Park(t, st, T_PENDING);
    elsif held then
      -- Chain behind the last tracker on the line
      Park(t, st, T_WAIT_LINE);
      if st.tail_victim then
        assert isundefined(trk[st.tail].vsucc) "tail already has a successor";
        trk[st.tail].vsucc := t;
      else
        assert isundefined(trk[st.tail].succ) "tail already has a successor";
        trk[st.tail].succ := t;
      endif;
    elsif st.kind = REENTER & !isundefined(st.holder) & st.holder_released then
      -- Go round again because the victim hold on the line ended after the lookup
      Park(t, st, T_PENDING);
    elsif st.kind = REENTER & !isundefined(st.holder) then
      -- A waiting tracker's line was evicted meanwhile, so chain behind the victim hold
      Park(t, st, T_WAIT_LINE);
      assert isundefined(trk[st.holder].vsucc) "victim hold already has a successor";
      trk[st.holder].vsucc := t;
    elsif st.req = CLEAN then
      -- Start the memory job of a clean, which waits for the writes of its line
      Park(t, st, T_ACTIVE);
      trk[t].mem := M_JOB;
    elsif st.req = STASH & w = st.target then
      -- Write a stash in place
      Park(t, st, T_ACTIVE);
      writes := true;
    elsif st.req = STASH & !out.way[st.target].valid then
      -- Move or fill a stash into its invalid target way
      PlaceStash(out, l, st.target);
      Park(t, st, T_ACTIVE);
      writes := true;
    elsif st.req = STASH & !st.entry_ok then
      if FIX_RELEASE_RACE & st.entry_freed then
        Park(t, st, T_PENDING);
      else
        Park(t, st, T_WAIT_ENTRY);
      endif;
    elsif st.req = STASH & st.busy[out.way[st.target].index] then
      -- Wait for the target way, whose line is busy
      if FIX_RELEASE_RACE & st.set_released then
        Park(t, st, T_PENDING);
      else
        Park(t, st, T_WAIT_SET);
      endif;
    elsif st.req = STASH then
      -- Evict the line of the target way and move or fill the stash there
      v := MakeLine(SetOf(l), out.way[st.target].index);
      assert !LineBusy(v) "busy way chosen as victim";
      if !st.entry_taken then
        assert free_entries > 0 "writeback buffer entry claimed twice";
        free_entries := free_entries - 1;
      endif;
      used := true;
      claimed := claimed + 1;
      PlaceStash(out, l, st.target);
      Park(t, st, T_ACTIVE);
      trk[t].victim := v.index;
      writes := true;
    elsif st.req = WRITE_BACK & w != WAY_COUNT then
      -- Pull the data of a dirty eviction and hold the line until it is written
      Park(t, st, T_ACTIVE);
      writes := true;
    elsif EvictionReq(st.req) then
      -- Complete a clean or stale eviction in the pipeline
      writes := w != WAY_COUNT;
      if st.kind = REENTER then
        ReleaseLine(t, l, false);
      endif;
      FreeTracker(t);
    elsif w != WAY_COUNT then
      -- Serve a hit
      Park(t, st, T_ACTIVE);
      writes := true;
    elsif FreeWay(out, SetOf(l)) != WAY_COUNT then
      -- Fill an invalid way
      w := FreeWay(out, SetOf(l));
      Park(t, st, T_ACTIVE);
      if WRITE_WAITS then
        trk[t].mem := M_JOB;
      endif;
      out.way[w].valid := true;
      out.way[w].index := l.index;
      writes := true;
    elsif !st.entry_ok then
      -- Wait for a writeback buffer entry
      if FIX_RELEASE_RACE & st.entry_freed then
        Park(t, st, T_PENDING);
      else
        Park(t, st, T_WAIT_ENTRY);
      endif;
    elsif VictimWay(out, SetOf(l), st.busy) = WAY_COUNT then
      -- Wait for a way of the set
      if FIX_RELEASE_RACE & st.set_released then
        Park(t, st, T_PENDING);
      else
        Park(t, st, T_WAIT_SET);
      endif;
    else
      -- Evict the chosen way and install the line
      w := VictimWay(out, SetOf(l), st.busy);
      v := MakeLine(SetOf(l), out.way[w].index);
      assert !LineBusy(v) "busy way chosen as victim";
      if !st.entry_taken then
        assert free_entries > 0 "writeback buffer entry claimed twice";
        free_entries := free_entries - 1;
      endif;
      used := true;
      claimed := claimed + 1;
      Park(t, st, T_ACTIVE);
      if WRITE_WAITS then
        trk[t].mem := M_JOB;
      endif;
      trk[t].victim := v.index;
      out.way[w].index := l.index;
      writes := true;
    endif;
  endif;

  -- Give back an entry taken at S3 and not needed
  if st.entry_taken & !used then
    FreeEntry();
  endif;
end;

function ChainedRight(w: Trk): boolean;
var n: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;
begin
  n := 0;
  for t: Trk do
    if trk[t].state != T_FREE & trk[t].state != T_RESERVED then
      if !isundefined(trk[t].succ) then
        if trk[t].succ = w then
          if !OnChain(t, trk[w].line) | VictimRole(t, trk[w].line) then
            return false;
          endif;
          n := n + 1;
        endif;
      endif;
      if !isundefined(trk[t].vsucc) then
        if trk[t].vsucc = w then
          if !VictimRole(t, trk[w].line) then
            return false;
          endif;
          n := n + 1;
        endif;
      endif;
    endif;
  endfor;
  return n = 1;
end;

-- Every waiting tracker will be woken
function WillWake(t: Trk): boolean;
var s: Set;
begin
  switch trk[t].state
  case T_WAIT_LINE:
    return ChainedRight(t);
  case T_WAIT_SET:
    s := SetOf(trk[t].line);
    return forall w: Way do
      TrkAllows(t, w) -> (latest[s].way[w].valid
                          & LineBusy(MakeLine(s, latest[s].way[w].index)))
    endforall;
  case T_WAIT_ENTRY:
    return free_entries <= 0;
  else
    return true;
  endswitch;
end;

function SameSet(a: Stage; b: Stage): boolean;
begin
  if !a.valid | !b.valid then
    return false;
  endif;
  return SetOf(a.line) = SetOf(b.line);
end;

function FirstWaiting(): 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;
begin
  for t: Trk do
    if trk[t].state = T_PENDING then
      return t;
    endif;
    if trk[t].state = T_ACTIVE then
      if trk[t].update = U_ASKED then
        return t;
      endif;
    endif;
  endfor;
  return TRACKER_COUNT + EVICT_TRACKER_COUNT;
end;

function FirstFree(r: Req): 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;
begin
  for t: Trk do
    if trk[t].state = T_FREE & EvictionTracker(t) = EvictionReq(r) then
      return t;
    endif;
  endfor;
  return TRACKER_COUNT + EVICT_TRACKER_COUNT;
end;

function FirstJob(): 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;
begin
  for t: Trk do
    if trk[t].state = T_ACTIVE then
      if trk[t].mem = M_JOB then
        return t;
      endif;
    endif;
  endfor;
  return TRACKER_COUNT + EVICT_TRACKER_COUNT;
end;

function PendingWrites(l: Line): WriteCount;
begin
  return pending[l.set][l.index];
end;

function JobDone(t: Trk): boolean;
begin
  return trk[t].mem = M_NONE | trk[t].mem = M_DONE;
end;

function EmptyStage(): Stage;
var st: Stage;
begin
  undefine st;
  st.valid := false;
  return st;
end;

startstate
begin
  for t: Trk do
    undefine trk[t];
    trk[t].state := T_FREE;
  endfor;
  s1 := EmptyStage();
  s2 := EmptyStage();
  s3 := EmptyStage();
  s4 := EmptyStage();
  for s: Set do
    undefine ram[s];
    for w: Way do
      ram[s].way[w].valid := false;
    endfor;
    latest[s] := ram[s];
  endfor;
  undefine queue;
  queue_len := 0;
  free_entries := ENTRY_COUNT;
  claimed := 0;
  undefine offer;
  for s: Set do
    for i: Index do
      pending[s][i] := 0;
    endfor;
  endfor;
  undefine memop;
end;

-- One clock cycle with the request offer and one tracker event

function EventOk(ev: Event; et: Trk): boolean;
begin
  switch ev
  case E_NONE:
    return et = 0;
  case E_ENTRY_FREE:
    return et = 0 & claimed > 0;
  case E_FINISH:
    return trk[et].state = T_ACTIVE & trk[et].update = U_NONE
      & isundefined(trk[et].victim) & JobDone(et);
  case E_VICTIM_DONE:
    return trk[et].state = T_ACTIVE & !isundefined(trk[et].victim);
  case E_UPDATE:
    return UPDATES & trk[et].state = T_ACTIVE & trk[et].update = U_NONE;
  endswitch;
  return false;
end;

procedure Cycle(ev: Event; et: Trk);
var
  stall4: boolean; move34: boolean; move23: boolean; move12: boolean;
  hold1: boolean; drain: boolean;
  n2: Stage; n4: Stage; old4: Stage;
  pick: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT; f: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;
  q: 0..QUEUE_DEPTH; out: Row; writes: boolean; l: Line; decide: boolean;
  job: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;
begin
  -- Make the comparators of last cycle's waits live
  for t: Trk do
    if trk[t].state = T_ACTIVE then
      if trk[t].mem = M_LOOKED then
        trk[t].mem := M_WAIT;
      endif;
    endif;
  endfor;

  -- Work out which stages advance
  stall4 := s4.valid & queue_len = QUEUE_DEPTH;
  move34 := s3.valid & (!s4.valid | !stall4);
  move23 := s2.valid & (!s3.valid | move34);
  hold1 := SameSet(s1, s2) | SameSet(s1, s3) | SameSet(s1, s4);
  move12 := s1.valid & !hold1 & (!s2.valid | move23);
  drain := queue_len > 0 & !move12;
  decide := s4.valid & !stall4;

  -- Read the row and look up the trackers at S1
  n2 := EmptyStage();
  if move12 then
    n2 := s1;
    n2.stale := ram[SetOf(s1.line)] != latest[SetOf(s1.line)];
    q := QueuedRow(SetOf(s1.line));
    if FIX_READ_BYPASS & q < QUEUE_DEPTH then
      n2.stale := queue[q].row != latest[SetOf(s1.line)];
    endif;
    Snapshot(n2);
  endif;

  -- Bypass, check the row and the entry count at S3
  n4 := EmptyStage();
  if move34 then
    n4 := s3;
    q := QueuedRow(SetOf(s3.line));
    if q < QUEUE_DEPTH then
      n4.stale := queue[q].row != latest[SetOf(s3.line)];
    endif;
    assert !n4.stale "S3 sees an old directory row";
    undefine n4.stale;
    n4.entry_ok := free_entries > 0;
    n4.entry_taken := false;
    n4.entry_freed := false;
    if FIX_ENTRY_CHECK & n4.entry_ok & NeedsVictim(n4) then
      free_entries := free_entries - 1;
      n4.entry_taken := true;
    endif;
  endif;

  -- Shift the stage registers
  old4 := s4;
  if move34 then
    s4 := n4;
  elsif decide then
    s4 := EmptyStage();
  endif;
  if move23 then
    s3 := s2;
  elsif move34 then
    s3 := EmptyStage();
  endif;
  if move12 then
    s2 := n2;
  elsif move23 then
    s2 := EmptyStage();
  endif;
  -- Pick at S0: re-entries and updates first, then the new request
  if move12 | !s1.valid then
    s1 := EmptyStage();
    pick := FirstWaiting();
    if pick < TRACKER_COUNT + EVICT_TRACKER_COUNT then
      s1.valid := true;
      s1.trk := pick;
      s1.line := trk[pick].line;
      s1.req := trk[pick].req;
      if trk[pick].req = STASH then
        s1.target := trk[pick].target;
      endif;
      if trk[pick].state = T_PENDING then
        s1.kind := REENTER;
        trk[pick].state := T_PIPE;
      else
        s1.kind := UPDATE;
        trk[pick].update := U_PIPE;
      endif;
    elsif offer.valid then
      f := FirstFree(offer.req);
      s1.valid := true;
      s1.kind := NEW;
      s1.trk := f;
      s1.line := offer.line;
      s1.req := offer.req;
      if offer.req = STASH then
        s1.target := offer.target;
      endif;
      trk[f].state := T_RESERVED;
    endif;
  endif;

  -- Apply the tracker event of this cycle
  switch ev
  case E_FINISH:
    l := trk[et].line;
    NoteRelease(old4, et, l, false);
    ReleaseLine(et, l, false);
    FreeTracker(et);
  case E_VICTIM_DONE:
    l := VictimLine(et);
    NoteRelease(old4, et, l, true);
    ReleaseLine(et, l, true);
    undefine trk[et].victim;
  case E_UPDATE:
    trk[et].update := U_ASKED;
  case E_ENTRY_FREE:
    claimed := claimed - 1;
    NoteEntry(old4);
    FreeEntry();
  else
  endswitch;

  -- Look up the pending writes of one memory job
  job := FirstJob();
  if job < TRACKER_COUNT + EVICT_TRACKER_COUNT then
    if PendingWrites(trk[job].line) > 0 then
      trk[job].mem := M_LOOKED;
    else
      trk[job].mem := M_DONE;
    endif;
  endif;

  -- Decide or retire a write and wake the jobs of its line
  if memop.valid then
    l := memop.line;
    if memop.retire then
      pending[l.set][l.index] := pending[l.set][l.index] - 1;
      for t: Trk do
        if trk[t].state = T_ACTIVE then
          if trk[t].line = l & trk[t].mem = M_WAIT then
            if FIX_LOOK_AGAIN then
              trk[t].mem := M_JOB;
            else
              trk[t].mem := M_DONE;
            endif;
          elsif trk[t].line = l & trk[t].mem = M_LOOKED & FIX_RETIRE_WINDOW then
            -- The job looked up in this cycle, before its comparator is live
            trk[t].mem := M_JOB;
          endif;
        endif;
      endfor;
    else
      pending[l.set][l.index] := pending[l.set][l.index] + 1;
    endif;
  endif;

  -- Decide at S4 and queue the row write
  if decide then
    Decide(old4, out, writes);
    if writes then
      latest[SetOf(old4.line)] := out;
      queue[queue_len].set := SetOf(old4.line);
      queue[queue_len].row := out;
      queue_len := queue_len + 1;
    endif;
  endif;

  -- Write the oldest queued row while the bank is not read
  if drain then
    ram[queue[0].set] := queue[0].row;
    for i: QueueIndex do
      if i + 1 < queue_len then
        queue[i] := queue[i + 1];
      endif;
    endfor;
    undefine queue[queue_len - 1];
    queue_len := queue_len - 1;
  endif;
  undefine offer;
  undefine memop;
end;

ruleset ev: Event; et: Trk do
  rule "cycle without request"
    EventOk(ev, et)
  ==>
  begin
    undefine offer;
    offer.valid := false;
    undefine memop;
    memop.valid := false;
    Cycle(ev, et);
  endrule;
endruleset;

-- Writes are decided only for lines that no tracker holds, as by an earlier
-- eviction, so a job never meets a write decided after its lookup
ruleset ns: Set; ni: Index; retire: boolean do
  rule "cycle with a write decided or retired"
    WRITE_WAITS & ns < REQUEST_SETS
    & (retire -> pending[ns][ni] > 0)
    & (!retire -> (pending[ns][ni] < 2 & !LineHeld(MakeLine(ns, ni))))
  ==>
  begin
    undefine offer;
    offer.valid := false;
    memop.valid := true;
    memop.retire := retire;
    memop.line := MakeLine(ns, ni);
    Cycle(E_NONE, 0);
  endrule;
endruleset;

-- A request is offered only while a tracker of its class is free, as the
-- request buffer stops draining otherwise
ruleset ns: Set; ni: Index; nr: Req; nw: Way; ev: Event; et: Trk do
  rule "cycle with request"
    FirstFree(nr) < TRACKER_COUNT + EVICT_TRACKER_COUNT & ns < REQUEST_SETS
    & (EvictionReq(nr) -> (ns = 0 | EVICT_BOTH_SETS)) & EventOk(ev, et)
    & (nr = STASH -> STASHES & ns = 0) & (nr != STASH -> nw = 0)
    & (nr = CLEAN -> WRITE_WAITS)
  ==>
  begin
    undefine memop;
    memop.valid := false;
    offer.valid := true;
    offer.line := MakeLine(ns, ni);
    offer.req := nr;
    if nr = STASH then
      offer.target := nw;
    endif;
    Cycle(ev, et);
  endrule;
endruleset;

-- Properties

function OneHolder(s: Set; x: Index): boolean;
var l: Line; n: 0..TRACKER_COUNT+EVICT_TRACKER_COUNT;
begin
  l.set := s;
  l.index := x;
  n := 0;
  for t: Trk do
    if HeadOf(t, l) then
      n := n + 1;
    endif;
  endfor;
  -- A waiting head may share its line with the victim hold that evicts it
  if FIX_STASH_WAIT & n = 2 then
    return (exists t: Trk do VictimRole(t, l) endexists)
      & (exists t: Trk do HeadOf(t, l) & trk[t].state != T_ACTIVE endexists);
  endif;
  return n <= 1;
end;

invariant "no two trackers hold one line"
  forall s: Set do forall x: Index do OneHolder(s, x) endforall endforall;

invariant "every waiting tracker will be woken"
  forall t: Trk do WillWake(t) endforall;

invariant "an active tracker's line is resident"
  forall t: Trk do
    (trk[t].state = T_ACTIVE & trk[t].req != CLEAN)
      -> WayOf(latest[SetOf(trk[t].line)], trk[t].line) != WAY_COUNT
  endforall;

invariant "entry counts add up"
  free_entries >= 0 & free_entries + claimed <= ENTRY_COUNT;

-- Stash cases that the stash check must reach, met at once without stashes

function EvictedWhileWaiting(): boolean;
begin
  for t: Trk do
    switch trk[t].state
    case T_WAIT_SET, T_WAIT_ENTRY, T_PENDING, T_PIPE:
      for u: Trk do
        if VictimRole(u, trk[t].line) then
          return true;
        endif;
      endfor;
    else
    endswitch;
  endfor;
  return false;
end;

function StashBehindVictim(): boolean;
begin
  for u: Trk do
    if trk[u].state = T_ACTIVE then
      if !isundefined(trk[u].vsucc) then
        if trk[trk[u].vsucc].req = STASH then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

cover "the line of a waiting tracker is a victim" !STASHES | EvictedWhileWaiting();

cover "a stash waits behind the victim hold of its line" !STASHES | StashBehindVictim();

invariant "an eviction tracker never chooses a victim or waits for a way or entry"
  forall t: Trk do
    EvictionTracker(t)
      -> (trk[t].state != T_WAIT_SET & trk[t].state != T_WAIT_ENTRY
          & isundefined(trk[t].victim))
  endforall;

invariant "every tracker holds a request of its class"
  forall t: Trk do
    (trk[t].state != T_FREE & trk[t].state != T_RESERVED)
      -> EvictionTracker(t) = EvictionReq(trk[t].req)
  endforall;

-- Write waits

function WaitLost(t: Trk): boolean;
begin
  if trk[t].state != T_ACTIVE then
    return false;
  endif;
  return trk[t].mem = M_WAIT & PendingWrites(trk[t].line) = 0;
end;

function DoneEarly(t: Trk): boolean;
begin
  if trk[t].state != T_ACTIVE then
    return false;
  endif;
  return trk[t].mem = M_DONE & PendingWrites(trk[t].line) > 0;
end;

function CleanBehindTwo(): boolean;
begin
  for t: Trk do
    if trk[t].state = T_ACTIVE then
      if trk[t].req = CLEAN & trk[t].mem = M_WAIT & PendingWrites(trk[t].line) = 2 then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

invariant "a waiting memory job has a write to wake it"
  forall t: Trk do !WaitLost(t) endforall;

invariant "a memory job ends only when no write of its line is pending"
  forall t: Trk do !DoneEarly(t) endforall;

cover "a clean waits for two writes of its line" !WRITE_WAITS | CleanBehindTwo();
