-- CONFIGURATION

const
  LINES: 3;
  WAYS: 2;
  TRACKERS: 2;
  WBUFS: 2;
  ENTRIES: 2;
  READERS: 2;         -- merge limit, four in the design
  STAGES: 5;          -- P0 to P4
  WINDOW: 3;          -- cycles of row writes kept for forwarding, P4 included
  NOALLOC_READS: false;  -- reads may miss without allocating a way
  REPLACEMENT: true;  -- hits update the replacement bit

  -- rules under test, cleared one at a time to reproduce a counterexample
  FIX_READ_SEES_BUFFER: true;
  FIX_RESERVE_COUNTS_P4: true;
  FIX_WAKE_FROM_ISSUE: true;

type
  LineT: scalarset(LINES);
  WayT: 0..WAYS - 1;
  TrkT: 0..TRACKERS - 1;
  TrkIdx: 0..TRACKERS;    -- TRACKERS is none
  WbT: 0..WBUFS - 1;
  WbIdx: 0..WBUFS;        -- WBUFS is none
  EntryT: scalarset(ENTRIES);
  StageT: 0..STAGES - 1;
  HistT: 1..WINDOW - 1;
  AgeT: 0..2;             -- cycles since an allocation, saturating

  OpT: enum { OP_READ, OP_WRITE };
  EntryState: enum { E_IDLE, E_READY, E_PIPE, E_SLEEP };
  Reason: enum { R_TRK, R_WB, R_SET, R_LINE };
  Action: enum { A_HIT, A_MERGE, A_FORWARD, A_MISS, A_WRITE_HIT, A_WRITE_MISS,
                 A_SLEEP };

  WayRec: record
    valid: boolean;
    line: LineT;
    dirty: boolean;
    hot: boolean;         -- replacement state, RRPV reduced to one bit
  end;

  Row: array [WayT] of WayRec;

  -- a row write that may be absent
  RowSlot: record
    full: boolean;
    row: Row;
  end;

  EntryRec: record
    st: EntryState;
    op: OpT;
    line: LineT;
    alloc: boolean;       -- allocate policy of a read
    why: Reason;
    event: boolean;       -- a wake event seen since it was recorded
  end;

  OpRec: record
    full: boolean;
    e: EntryT;
    snap: Row;            -- row read at P1
    trk_seen: TrkIdx;     -- P2 searches
    wb_seen: WbIdx;
    held_seen: array [WayT] of boolean;
    act: Action;          -- P3 decision
    why: Reason;
    target_trk: TrkIdx;
    target_wb: WbIdx;
    victim: WayT;
    new_row: RowSlot;
    needs_trk: boolean;
    needs_wb: boolean;
  end;

  TrkRec: record
    open: boolean;
    line: LineT;
    alloc: boolean;
    way: WayT;
    readers: 0..READERS;
    age: AgeT;
  end;

  WbRec: record
    live: boolean;
    line: LineT;
    age: AgeT;
  end;

var
  entry: array [EntryT] of EntryRec;
  pipe: array [StageT] of OpRec;
  sram: Row;
  wbuf: RowSlot;                    -- row write buffer of the single bank
  hist: array [HistT] of RowSlot;   -- row writes of the last cycles
  truth: Row;                       -- the row after every commit so far
  trk: array [TrkT] of TrkRec;
  wb: array [WbT] of WbRec;

-- ROWS

function HitIn(r: Row; x: LineT): boolean;
begin
  return exists w: WayT do r[w].valid & r[w].line = x end;
end;

function WayIn(r: Row; x: LineT): WayT;
begin
  for w: WayT do
    if r[w].valid & r[w].line = x then
      return w;
    endif;
  endfor;
  error "line not in row";
end;

function RowEq(a: Row; b: Row): boolean;
begin
  for w: WayT do
    if a[w].valid != b[w].valid then
      return false;
    endif;
    if a[w].valid then
      if a[w].line != b[w].line | a[w].dirty != b[w].dirty | a[w].hot != b[w].hot then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- MSHR

function FreeTrks(): 0..TRACKERS;
var n: 0..TRACKERS;
begin
  n := 0;
  for t: TrkT do
    if !trk[t].open then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function FreeWbs(): 0..WBUFS;
var n: 0..WBUFS;
begin
  n := 0;
  for b: WbT do
    if !wb[b].live then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function TrkOfLine(x: LineT): TrkIdx;
begin
  for t: TrkT do
    if trk[t].open & trk[t].line = x then
      return t;
    endif;
  endfor;
  return TRACKERS;
end;

function WbOfLine(x: LineT): WbIdx;
begin
  for b: WbT do
    if wb[b].live & wb[b].line = x then
      return b;
    endif;
  endfor;
  return WBUFS;
end;

function HeldNow(w: WayT): boolean;
begin
  return exists t: TrkT do trk[t].open & trk[t].alloc & trk[t].way = w end;
end;

-- The window supplies the trackers and write-back entries allocated since
-- the P2 search of the operation in P3, by the operation in P4 this cycle
-- and by the one that committed last cycle.
function NewTrkOfLine(x: LineT): TrkIdx;
begin
  for t: TrkT do
    if trk[t].open & trk[t].age <= 1 & trk[t].line = x then
      return t;
    endif;
  endfor;
  return TRACKERS;
end;

function NewWbOfLine(x: LineT): WbIdx;
begin
  for b: WbT do
    if wb[b].live & wb[b].age <= 1 & wb[b].line = x then
      return b;
    endif;
  endfor;
  return WBUFS;
end;

-- Ways that the operation in P3 treats as held: those its P2 search saw and
-- those of trackers allocated since.
function HeldInView(w: WayT): boolean;
begin
  return pipe[3].held_seen[w] |
         exists t: TrkT do
           trk[t].open & trk[t].age <= 1 & trk[t].alloc & trk[t].way = w
         end;
end;

-- STAGE P3

-- The row seen by the operation in P3: the newest row write since its read,
-- from the operation in P4, the recent row writes and the buffer, or else
-- the row read at P1.
function View(p4row: RowSlot): Row;
begin
  if p4row.full then
    return p4row.row;
  endif;
  for h: HistT do
    if hist[h].full then
      return hist[h].row;
    endif;
  endfor;
  if wbuf.full then
    return wbuf.row;
  endif;
  return pipe[3].snap;
end;

-- The operation in P3 decides from its view of the row and of the trackers
-- and write-back entries. Resources are reserved here, counting the
-- operation in P4, so that an operation that changes the tag state always
-- commits.
procedure Decide(v: Row; pre_trk: 0..TRACKERS; pre_wb: 0..WBUFS);
var e: EntryT;
var x: LineT;
var t: TrkIdx;
var b: WbIdx;
var w: WayT;
var found: boolean;
var free_trk: 0..TRACKERS;
var free_wb: 0..WBUFS;
begin
  e := pipe[3].e;
  x := entry[e].line;
  -- the operation in P4 has taken its resources already this cycle
  free_trk := FreeTrks();
  free_wb := FreeWbs();
  if !FIX_RESERVE_COUNTS_P4 then
    free_trk := pre_trk;
    free_wb := pre_wb;
  endif;

  t := pipe[3].trk_seen;
  if t = TRACKERS then
    t := NewTrkOfLine(x);
  endif;
  b := pipe[3].wb_seen;
  if b = WBUFS then
    b := NewWbOfLine(x);
  endif;

  pipe[3].new_row.full := false;
  pipe[3].needs_trk := false;
  pipe[3].needs_wb := false;
  pipe[3].target_trk := t;
  pipe[3].target_wb := b;

  -- pending line
  if t != TRACKERS then
    if entry[e].op = OP_READ then
      pipe[3].act := A_MERGE;
    else
      pipe[3].act := A_SLEEP;
      pipe[3].why := R_LINE;
    endif;
    return;
  endif;

  -- hit
  if HitIn(v, x) then
    w := WayIn(v, x);
    pipe[3].new_row.row := v;
    pipe[3].new_row.row[w].hot := REPLACEMENT;
    if entry[e].op = OP_READ then
      pipe[3].act := A_HIT;
    else
      pipe[3].act := A_WRITE_HIT;
      pipe[3].new_row.row[w].dirty := true;
    endif;
    pipe[3].new_row.full := !RowEq(pipe[3].new_row.row, v);
    if !pipe[3].new_row.full then
      undefine pipe[3].new_row.row;
    endif;
    return;
  endif;

  -- line in a write-back entry
  if b != WBUFS then
    if entry[e].op = OP_READ then
      pipe[3].act := A_FORWARD;
    else
      pipe[3].act := A_SLEEP;
      pipe[3].why := R_LINE;
    endif;
    return;
  endif;

  -- miss
  if entry[e].op = OP_READ & free_trk = 0 then
    pipe[3].act := A_SLEEP;
    pipe[3].why := R_TRK;
    return;
  endif;
  if entry[e].op = OP_READ & !entry[e].alloc then
    pipe[3].act := A_MISS;
    pipe[3].needs_trk := true;
    return;
  endif;

  -- victim: an invalid way, else a cold one, else the lowest, never a held one
  found := false;
  for u: WayT do
    if !found & !HeldInView(u) & !v[u].valid then
      w := u;
      found := true;
    endif;
  endfor;
  for u: WayT do
    if !found & !HeldInView(u) & !v[u].hot then
      w := u;
      found := true;
    endif;
  endfor;
  for u: WayT do
    if !found & !HeldInView(u) then
      w := u;
      found := true;
    endif;
  endfor;
  if !found then
    pipe[3].act := A_SLEEP;
    pipe[3].why := R_SET;
    return;
  endif;

  if v[w].valid & v[w].dirty & free_wb = 0 then
    pipe[3].act := A_SLEEP;
    pipe[3].why := R_WB;
    return;
  endif;

  pipe[3].victim := w;
  pipe[3].needs_wb := v[w].valid & v[w].dirty;
  pipe[3].new_row.full := true;
  pipe[3].new_row.row := v;
  for u: WayT do
    if v[u].valid then
      pipe[3].new_row.row[u].hot := false;
    endif;
  endfor;
  undefine pipe[3].new_row.row[w];
  pipe[3].new_row.row[w].valid := true;
  pipe[3].new_row.row[w].line := x;
  pipe[3].new_row.row[w].hot := false;
  if entry[e].op = OP_READ then
    pipe[3].act := A_MISS;
    pipe[3].needs_trk := true;
    pipe[3].new_row.row[w].dirty := false;
  else
    pipe[3].act := A_WRITE_MISS;
    pipe[3].new_row.row[w].dirty := true;
  endif;
end;

-- ENTRIES

procedure Sleep(e: EntryT; r: Reason);
begin
  entry[e].why := r;
  if entry[e].event then
    -- the event came while the operation was in the pipeline
    entry[e].st := E_READY;
    undefine entry[e].why;
  else
    entry[e].st := E_SLEEP;
  endif;
  entry[e].event := false;
end;

procedure Finish(e: EntryT);
begin
  undefine entry[e];
  entry[e].st := E_IDLE;
end;

-- A tracker close or a write-back free wakes the sleepers that wait for it,
-- and is recorded for the operations still in the pipeline.
procedure Event(is_trk: boolean; x: LineT);
begin
  for e: EntryT do
    if entry[e].st = E_SLEEP then
      if (is_trk & entry[e].why != R_WB) | (!is_trk & entry[e].why != R_TRK & entry[e].why != R_SET) then
        if entry[e].why != R_LINE | entry[e].line = x then
          entry[e].st := E_READY;
          undefine entry[e].why;
        endif;
      endif;
    elsif entry[e].st = E_PIPE & FIX_WAKE_FROM_ISSUE then
      entry[e].event := true;
    endif;
  endfor;
end;

-- STAGE P4

-- Commits the operation in P4 and returns its row write, if any. Only an
-- operation whose row change is replacement state alone may be returned.
procedure Commit(var out: RowSlot);
var e: EntryT;
var x: LineT;
var t: TrkIdx;
var b: WbIdx;
var w: WayT;
begin
  out.full := false;
  undefine out.row;
  e := pipe[4].e;
  x := entry[e].line;
  switch pipe[4].act
  case A_MERGE:
    t := pipe[4].target_trk;
    if trk[t].open & trk[t].line = x & trk[t].readers < READERS then
      trk[t].readers := trk[t].readers + 1;
      Finish(e);
    elsif trk[t].open & trk[t].line = x then
      Sleep(e, R_LINE);
    else
      -- the tracker closed after P2, so the read replays at once
      entry[e].st := E_READY;
      entry[e].event := false;
    endif;

  case A_FORWARD:
    b := pipe[4].target_wb;
    if wb[b].live & wb[b].line = x then
      Finish(e);
    else
      entry[e].st := E_READY;
      entry[e].event := false;
    endif;

  case A_SLEEP:
    Sleep(e, pipe[4].why);

  case A_HIT, A_WRITE_HIT:
    out := pipe[4].new_row;
    Finish(e);

  case A_MISS, A_WRITE_MISS:
    assert TrkOfLine(x) = TRACKERS "second tracker for one line";
    assert WbOfLine(x) = WBUFS "miss allocates a line that sits in a write-back entry";
    if pipe[4].new_row.full then
      w := pipe[4].victim;
      assert !HeldNow(w) "two trackers hold one way";
    endif;
    if !pipe[4].new_row.full then
      -- no-allocate read
    elsif pipe[4].needs_wb then
      assert FreeWbs() > 0 "an operation that changes the tag state finds no write-back entry";
      assert WbOfLine(truth[w].line) = WBUFS "second write-back entry for one line";
      for u: WbT do
        if !wb[u].live & pipe[4].needs_wb then
          wb[u].live := true;
          wb[u].line := truth[w].line;
          wb[u].age := 0;
          pipe[4].needs_wb := false;
        endif;
      endfor;
    else
      assert !(truth[w].valid & truth[w].dirty) "a dirty victim is dropped without a write-back";
    endif;
    if pipe[4].needs_trk then
      assert FreeTrks() > 0 "an operation that changes the tag state finds no tracker";
      for u: TrkT do
        if !trk[u].open & pipe[4].needs_trk then
          trk[u].open := true;
          trk[u].line := x;
          trk[u].alloc := pipe[4].new_row.full;
          if trk[u].alloc then
            trk[u].way := w;
          endif;
          trk[u].readers := 1;
          trk[u].age := 0;
          pipe[4].needs_trk := false;
        endif;
      endfor;
    endif;
    out := pipe[4].new_row;
    Finish(e);
  endswitch;

  if out.full then
    truth := out.row;
  endif;
end;

-- INVARIANTS

invariant "at most one tracker per line"
  forall t1: TrkT do forall t2: TrkT do
    (t1 != t2 & trk[t1].open & trk[t2].open) -> trk[t1].line != trk[t2].line
  end end;

invariant "at most one write-back entry per line"
  forall b1: WbT do forall b2: WbT do
    (b1 != b2 & wb[b1].live & wb[b2].live) -> wb[b1].line != wb[b2].line
  end end;

invariant "no two open trackers hold one way"
  forall t1: TrkT do forall t2: TrkT do
    (t1 != t2 & trk[t1].open & trk[t2].open & trk[t1].alloc & trk[t2].alloc) ->
      trk[t1].way != trk[t2].way
  end end;

invariant "a line is cached or waits for its fill, never both in two places"
  forall t: TrkT do
    (trk[t].open & !trk[t].alloc) -> !HitIn(truth, trk[t].line)
  end;

invariant "a tracker holds the way of its line"
  forall t: TrkT do
    (trk[t].open & trk[t].alloc) -> (truth[trk[t].way].valid & truth[trk[t].way].line = trk[t].line &
                    !truth[trk[t].way].dirty)
  end;

invariant "one way per line"
  forall w1: WayT do forall w2: WayT do
    (w1 != w2 & truth[w1].valid & truth[w2].valid) -> truth[w1].line != truth[w2].line
  end end;

invariant "a dirty line has no write-back entry"
  forall w: WayT do
    (truth[w].valid & truth[w].dirty) -> WbOfLine(truth[w].line) = WBUFS
  end;

invariant "the bank and its buffer hold the newest row"
  (wbuf.full & RowEq(wbuf.row, truth)) | (!wbuf.full & RowEq(sram, truth));

-- START

startstate
begin
  for e: EntryT do
    undefine entry[e];
    entry[e].st := E_IDLE;
  endfor;
  for s: StageT do
    undefine pipe[s];
    pipe[s].full := false;
  endfor;
  for w: WayT do
    undefine sram[w];
    sram[w].valid := false;
  endfor;
  truth := sram;
  undefine wbuf;
  wbuf.full := false;
  for h: HistT do
    undefine hist[h];
    hist[h].full := false;
  endfor;
  for t: TrkT do
    undefine trk[t];
    trk[t].open := false;
  endfor;
  for b: WbT do
    undefine wb[b];
    wb[b].live := false;
  endfor;
end;

-- REQUESTS

ruleset e: EntryT; op: OpT; x: LineT; alloc: boolean do
  rule "accept"
    entry[e].st = E_IDLE & (alloc | (op = OP_READ & NOALLOC_READS))
  ==>
  begin
    entry[e].st := E_READY;
    entry[e].op := op;
    entry[e].line := x;
    entry[e].alloc := alloc;
    entry[e].event := false;
  end;
end;

-- CLOCK

function LineInPipe(x: LineT): boolean;
begin
  return exists s: StageT do pipe[s].full & entry[pipe[s].e].line = x end;
end;

-- One clock cycle. Parameter go says whether entry iss issues, and ct and fb
-- pick a tracker that closes and a write-back entry that frees at the end of
-- the cycle (TRACKERS and WBUFS for none). A bubble fires once per entry, to
-- the same state.
ruleset iss: EntryT; go: boolean; ct: TrkIdx; fb: WbIdx do
  rule "cycle"
    (!go | (entry[iss].st = E_READY & !LineInPipe(entry[iss].line))) &
    (ct = TRACKERS | trk[ct].open) &
    (fb = WBUFS | wb[fb].live) &
    (go | ct != TRACKERS | fb != WBUFS | wbuf.full |
     exists s: StageT do pipe[s].full end)
  ==>
  var p4row: RowSlot;
  var v: Row;
  var pre_trk: 0..TRACKERS;
  var pre_wb: 0..WBUFS;
  var bank_read: boolean;
  var x: LineT;
  var h: 0..WINDOW;
  begin
    -- P2 searches the trackers and write-back entries as they stand at the
    -- start of the cycle
    if pipe[2].full then
      x := entry[pipe[2].e].line;
      pipe[2].trk_seen := TrkOfLine(x);
      pipe[2].wb_seen := WbOfLine(x);
      for w: WayT do
        pipe[2].held_seen[w] := HeldNow(w);
      endfor;
    endif;

    -- P4 commit
    pre_trk := FreeTrks();
    pre_wb := FreeWbs();
    p4row.full := false;
    if pipe[4].full then
      Commit(p4row);
    endif;

    -- P3 decision from the forwarded view
    if pipe[3].full then
      v := View(p4row);
      assert RowEq(v, truth) "the decision stage sees a stale row";
      Decide(v, pre_trk, pre_wb);
      undefine pipe[3].snap;
      undefine pipe[3].trk_seen;
      undefine pipe[3].wb_seen;
      undefine pipe[3].held_seen;
      if pipe[3].act != A_MERGE then
        undefine pipe[3].target_trk;
      endif;
      if pipe[3].act != A_FORWARD then
        undefine pipe[3].target_wb;
      endif;
    endif;

    -- bank port, where a read in P1 also sees the buffer, a row write that
    -- meets the read waits in the buffer, and a newer write of the same row
    -- replaces the buffered one
    bank_read := pipe[1].full;
    if bank_read then
      pipe[1].snap := sram;
      if FIX_READ_SEES_BUFFER & wbuf.full then
        pipe[1].snap := wbuf.row;
      endif;
      if p4row.full then
        wbuf := p4row;
      endif;
    elsif p4row.full then
      sram := p4row.row;
      undefine wbuf;
      wbuf.full := false;
    elsif wbuf.full then
      sram := wbuf.row;
      undefine wbuf;
      wbuf.full := false;
    endif;

    -- window history
    h := WINDOW - 1;
    while h > 1 do
      hist[h] := hist[h - 1];
      h := h - 1;
    endwhile;
    hist[1] := p4row;

    -- shift
    for s := STAGES - 1 to 1 by -1 do
      pipe[s] := pipe[s - 1];
    endfor;
    undefine pipe[0];
    pipe[0].full := false;

    -- P0 issue
    if go then
      pipe[0].full := true;
      pipe[0].e := iss;
      entry[iss].st := E_PIPE;
      entry[iss].event := false;
    endif;

    -- allocation ages for the window
    for t: TrkT do
      if trk[t].open & trk[t].age < 2 then
        trk[t].age := trk[t].age + 1;
      endif;
    endfor;
    for b: WbT do
      if wb[b].live & wb[b].age < 2 then
        wb[b].age := wb[b].age + 1;
      endif;
    endfor;

    -- fills and B responses
    if ct != TRACKERS then
      x := trk[ct].line;
      undefine trk[ct];
      trk[ct].open := false;
      Event(true, x);
    endif;
    if fb != WBUFS then
      x := wb[fb].line;
      undefine wb[fb];
      wb[fb].live := false;
      Event(false, x);
    endif;
  end;
end;

-- PROGRESS

liveness "the pipeline can always drain"
  forall e: EntryT do entry[e].st = E_IDLE end &
  forall t: TrkT do !trk[t].open end &
  forall b: WbT do !wb[b].live end;
