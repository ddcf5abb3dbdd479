-- CONFIGURATION

const
  LINES: 3;
  WAYS: 2;
  TRACKERS: 2;
  WBUFS: 2;
  READERS: 2;         -- merge limit, four in the design
  RD_ENTRIES: 2;
  WR_ENTRIES: 1;      -- write class, which also carries the cleans
  ENTRIES: RD_ENTRIES + WR_ENTRIES;
  READ_ERRORS: false; -- RRESP may report an error
  CLEANS: false;      -- the write class may issue cleans
  LOSS_MAX: 2;        -- replays that a request may lose to younger ones
  HOLD_MAY_ALLOC: false;  -- the set rule holds reads and full-line writes, hit or miss
  SINGLE_RESERVATION: false;  -- one reservation per pool, the form of finding P3
  TRACK_DATA: true;   -- data ages, dropped only to cut a search down

  -- data ages: newest write, older, or a corrupt merge
  STALE: 1;
  GARBAGE: 2;

  -- rules under test, cleared one at a time to reproduce a counterexample
  FIX_CLASS_ORDER: true;
  FIX_NO_LATE_FORWARD: true;
  FIX_RESERVE: true;
  FIX_LINE_ORDER: true;
  FIX_SET_ORDER: true;

type
  LineT: scalarset(LINES);
  WayT: scalarset(WAYS);
  TrkT: scalarset(TRACKERS);
  WbT: scalarset(WBUFS);
  EntryT: scalarset(ENTRIES);
  RankT: 0..ENTRIES - 1;
  AgeT: 0..GARBAGE;
  LossT: 0..LOSS_MAX + 1;
  ReaderCount: 0..READERS;

  ClassT: enum { C_RD, C_WB };
  OpT: enum { OP_READ, OP_FULL, OP_PARTIAL, OP_CLEAN };
  EntryState: enum { E_IDLE, E_READY, E_SLEEP, E_FILL, E_FWD };
  Reason: enum { R_LINE, R_SET, R_TRK, R_WB };
  TrkState: enum { T_FREE, T_WAIT_WB, T_AR_SENT, T_INVAL };
  WbState: enum { W_FREE, W_READY, W_ISSUED, W_B_DONE };
  WbKind: enum { K_VICTIM, K_THROUGH, K_AROUND, K_CLEAN };

  EntryRec: record
    cls: ClassT;          -- fixed at start
    st: EntryState;
    op: OpT;
    line: LineT;
    rank: RankT;          -- arrival order of uncommitted entries
    slept: boolean;
    why: Reason;          -- last return reason
    want_trk: boolean;    -- tracker reservation, held from the first return for it
    want_wb: boolean;     -- write-back reservation, held likewise
    on_trk: TrkT;         -- fill it waits for
    on_wb: WbT;           -- entry it forwards from
    overtaken: boolean;   -- a younger request took what it waits for
    losses: LossT;
  end;

  -- single reservation of a pool, for the entry named
  ResvRec: record
    on: boolean;
    e: EntryT;
  end;

  TrkRec: record
    st: TrkState;
    line: LineT;
    alloc: boolean;
    way: WayT;
    readers: ReaderCount;
    wait_wb: WbT;
  end;

  WayRec: record
    valid: boolean;
    line: LineT;
    dirty: boolean;
    data: AgeT;
  end;

  WbRec: record
    st: WbState;
    line: LineT;
    kind: WbKind;
    data: AgeT;
    fwd: ReaderCount;
    late: LossT;          -- forwards taken after B
  end;

var
  entry: array [EntryT] of EntryRec;
  resv_trk: ResvRec;
  resv_wb: ResvRec;
  trk: array [TrkT] of TrkRec;
  way: array [WayT] of WayRec;
  wb: array [WbT] of WbRec;
  mem: array [LineT] of AgeT;

-- CLASSES

function OpAllowed(e: EntryT; op: OpT): boolean;
begin
  if entry[e].cls = C_RD then
    return op = OP_READ;
  else
    return op = OP_FULL | op = OP_PARTIAL | (CLEANS & op = OP_CLEAN);
  endif;
end;

function Uncommitted(e: EntryT): boolean;
begin
  return entry[e].st = E_READY | entry[e].st = E_SLEEP;
end;

function CountUncommitted(): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  for e: EntryT do
    if Uncommitted(e) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- LOOKUPS

function TrkOpen(t: TrkT): boolean;
begin
  return trk[t].st != T_FREE;
end;

function WbLive(b: WbT): boolean;
begin
  return wb[b].st != W_FREE;
end;

function HasTrk(x: LineT): boolean;
begin
  return exists t: TrkT do TrkOpen(t) & trk[t].line = x end;
end;

function TrkOfLine(x: LineT): TrkT;
begin
  for t: TrkT do
    if TrkOpen(t) & trk[t].line = x then
      return t;
    endif;
  endfor;
  error "no tracker holds the line";
end;

function HasWb(x: LineT): boolean;
begin
  return exists b: WbT do WbLive(b) & wb[b].line = x end;
end;

function WbOfLine(x: LineT): WbT;
begin
  for b: WbT do
    if WbLive(b) & wb[b].line = x then
      return b;
    endif;
  endfor;
  error "no write-back entry holds the line";
end;

-- A way held by an open tracker waits for its fill. Its tag hit counts as a
-- pending miss, and it is no victim candidate.
function Pending(w: WayT): boolean;
begin
  return exists t: TrkT do TrkOpen(t) & trk[t].alloc & trk[t].way = w end;
end;

function AnyCandidate(): boolean;
begin
  return exists w: WayT do !Pending(w) end;
end;

function HitWay(x: LineT): boolean;
begin
  return exists w: WayT do way[w].valid & way[w].line = x & !Pending(w) end;
end;

function WayOf(x: LineT): WayT;
begin
  for w: WayT do
    if way[w].valid & way[w].line = x then
      return w;
    endif;
  endfor;
  error "no way holds the line";
end;

-- A full-line entry answers reads of its line until its B has arrived.
function Forwards(x: LineT): boolean;
var b: WbT;
begin
  if !HasWb(x) then
    return false;
  endif;
  b := WbOfLine(x);
  return wb[b].kind != K_AROUND & !(FIX_NO_LATE_FORWARD & wb[b].st = W_B_DONE);
end;

-- After its B a full-line entry keeps its line busy for reads, which are
-- returned and replay once the entry is freed.
function Drained(x: LineT): boolean;
var b: WbT;
begin
  if !HasWb(x) then
    return false;
  endif;
  b := WbOfLine(x);
  return FIX_NO_LATE_FORWARD & wb[b].kind != K_AROUND & wb[b].st = W_B_DONE;
end;

-- POOLS

function FreeTrks(): 0..TRACKERS;
var n: 0..TRACKERS;
begin
  n := 0;
  for t: TrkT do
    if trk[t].st = T_FREE then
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
    if wb[b].st = W_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function Holds(r: ResvRec; e: EntryT): boolean;
begin
  return r.on & r.e = e;
end;

-- Entry f has been returned for want of the pool that r names, so it holds
-- its own reservation of that pool.
function Wants(f: EntryT; r: Reason): boolean;
begin
  if !Uncommitted(f) then
    return false;
  elsif r = R_TRK then
    return entry[f].want_trk;
  else
    return entry[f].want_wb;
  endif;
end;

-- Free members kept from e: one for every older holder when e holds a
-- reservation, and one for every holder when it does not.
function Kept(e: EntryT; r: Reason): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  if FIX_RESERVE then
    for f: EntryT do
      if f != e & Wants(f, r) then
        if !Wants(e, r) | entry[f].rank < entry[e].rank then
          n := n + 1;
        endif;
      endif;
    endfor;
  endif;
  return n;
end;

-- With a single reservation its last free member is kept for the holder,
-- and any other request needs two free.
function HasTrkFor(e: EntryT): boolean;
begin
  if SINGLE_RESERVATION then
    return FreeTrks() >= 2 | (FreeTrks() = 1 & (!resv_trk.on | resv_trk.e = e));
  else
    return FreeTrks() > Kept(e, R_TRK);
  endif;
end;

function HasWbFor(e: EntryT): boolean;
begin
  if SINGLE_RESERVATION then
    return FreeWbs() >= 2 | (FreeWbs() = 1 & (!resv_wb.on | resv_wb.e = e));
  else
    return FreeWbs() > Kept(e, R_WB);
  endif;
end;

function FreeTrk(): TrkT;
begin
  for t: TrkT do
    if trk[t].st = T_FREE then
      return t;
    endif;
  endfor;
  error "no tracker";
end;

function FreeWb(): WbT;
begin
  for b: WbT do
    if wb[b].st = W_FREE then
      return b;
    endif;
  endfor;
  error "no write-back entry";
end;

-- The single reservation goes to the oldest uncommitted entry that has
-- been returned for want of that pool, when none is held. It stays with
-- that entry until the entry commits, whatever its later returns.
procedure Raise(var resv: ResvRec; r: Reason);
begin
  if SINGLE_RESERVATION & FIX_RESERVE & !resv.on then
    for f: EntryT do
      if Wants(f, r) then
        if !resv.on then
          resv.on := true;
          resv.e := f;
        elsif entry[f].rank < entry[resv.e].rank then
          resv.e := f;
        endif;
      endif;
    endfor;
  endif;
end;

procedure Reserve();
begin
  Raise(resv_trk, R_TRK);
  Raise(resv_wb, R_WB);
end;

-- Decides whether an operation reaching commit now picks a victim way.
-- Only then do the rule parameters w and alloc carry a choice.
function PicksWay(e: EntryT): boolean;
var x: LineT;
begin
  x := entry[e].line;
  if HasTrk(x) | HitWay(x) then
    return false;
  endif;
  switch entry[e].op
  case OP_READ:
    return !Forwards(x) & !Drained(x);
  case OP_FULL:
    return !HasWb(x);
  else
    return false;
  endswitch;
end;

-- AGES

-- A write to line x commits, so every copy of x is one version older.
procedure BumpLine(x: LineT);
begin
  if TRACK_DATA then
    if mem[x] = 0 then
      mem[x] := STALE;
    endif;
    for w: WayT do
      if way[w].valid & way[w].line = x & !isundefined(way[w].data) then
        if way[w].data = 0 then
          way[w].data := STALE;
        endif;
      endif;
    endfor;
    for b: WbT do
      if WbLive(b) & wb[b].line = x then
        if wb[b].data = 0 then
          wb[b].data := STALE;
        endif;
      endif;
    endfor;
  endif;
  for e: EntryT do
    assert !((entry[e].st = E_FILL | entry[e].st = E_FWD) & entry[e].line = x)
      "a write commits while a read of its line waits for data";
  endfor;
end;

-- ENTRIES

-- Entry e commits and leaves the uncommitted set, dropping any reservation
-- it holds.
procedure Retire(e: EntryT);
var r: RankT;
begin
  for f: EntryT do
    if f != e & entry[f].cls = entry[e].cls & Uncommitted(f) then
      assert !(entry[f].rank < entry[e].rank & entry[f].line = entry[e].line)
        "requests of one class to one line commit out of arrival order";
    endif;
  endfor;

  r := entry[e].rank;
  for f: EntryT do
    if Uncommitted(f) & f != e then
      if entry[f].rank > r then
        entry[f].rank := entry[f].rank - 1;
      endif;
    endif;
  endfor;
  if Holds(resv_trk, e) then
    resv_trk.on := false;
    undefine resv_trk.e;
  endif;
  if Holds(resv_wb, e) then
    resv_wb.on := false;
    undefine resv_wb.e;
  endif;
  undefine entry[e].rank;
  undefine entry[e].slept;
  undefine entry[e].why;
  undefine entry[e].want_trk;
  undefine entry[e].want_wb;
  undefine entry[e].overtaken;
  undefine entry[e].losses;
end;

procedure Finish(e: EntryT);
var c: ClassT;
begin
  c := entry[e].cls;
  undefine entry[e];
  entry[e].cls := c;
  entry[e].st := E_IDLE;
end;

-- Entry s waits for r, asleep or woken and not yet replayed.
function Waits(s: EntryT; r: Reason): boolean;
begin
  return Uncommitted(s) & entry[s].slept & entry[s].why = r;
end;

-- A replay that ends asleep again after a younger request took what it
-- waited for is a lost replay. The return that first gives an entry its
-- own reservation replays it at once, because the members it was refused
-- may all have been kept for older holders, and no event need follow.
procedure Sleep(e: EntryT; r: Reason);
var first: boolean;
begin
  if entry[e].overtaken then
    if entry[e].losses <= LOSS_MAX then
      entry[e].losses := entry[e].losses + 1;
    endif;
    assert entry[e].losses <= LOSS_MAX "a sleeping request loses its replay without bound";
  endif;
  first := (r = R_TRK & !entry[e].want_trk) | (r = R_WB & !entry[e].want_wb);
  entry[e].overtaken := false;
  entry[e].st := E_SLEEP;
  entry[e].slept := true;
  entry[e].why := r;
  if r = R_TRK then
    entry[e].want_trk := true;
  elsif r = R_WB then
    entry[e].want_wb := true;
  endif;
  if first & FIX_RESERVE & !SINGLE_RESERVATION then
    entry[e].st := E_READY;
  endif;
end;

-- Entry s holds the single reservation that covers what it waits for. An
-- entry with its own reservation is not covered, so a younger request that
-- takes a member of its pool still counts against it.
function Covered(s: EntryT; r: Reason): boolean;
begin
  return (r = R_TRK & Holds(resv_trk, s)) | (r = R_WB & Holds(resv_wb, s));
end;

-- Marks every entry s, older than e, that waits for what e takes. A line
-- counts when e leaves it busy.
procedure NotePass(e: EntryT; r: Reason; x: LineT);
begin
  for s: EntryT do
    if s != e & Waits(s, r) & !Covered(s, r) then
      if entry[s].rank < entry[e].rank & (r != R_LINE | entry[s].line = x) then
        entry[s].overtaken := true;
      endif;
    endif;
  endfor;
end;

-- RELEASE

-- Every sleeper of a reason wakes on its event. A line sleeper wakes on
-- either event, whatever the line.
procedure WakeOn(trk_close: boolean);
begin
  for f: EntryT do
    if entry[f].st = E_SLEEP then
      if entry[f].why = R_LINE |
         (trk_close & (entry[f].why = R_SET | entry[f].why = R_TRK)) |
         (!trk_close & entry[f].why = R_WB) then
        entry[f].st := E_READY;
      endif;
    endif;
  endfor;
end;

procedure CloseTrk(t: TrkT);
begin
  undefine trk[t];
  trk[t].st := T_FREE;
  WakeOn(true);
end;

-- A tracker that waits for the entry sends its AR once the entry is freed.
procedure ReleaseWb(b: WbT);
begin
  undefine wb[b];
  wb[b].st := W_FREE;
  for t: TrkT do
    if trk[t].st = T_WAIT_WB then
      if trk[t].wait_wb = b then
        undefine trk[t].wait_wb;
        assert !HasWb(trk[t].line) "AR issued while a write-back entry holds the line";
        trk[t].st := T_AR_SENT;
      endif;
    endif;
  endfor;
  WakeOn(false);
end;

-- ALLOCATION

procedure AllocWb(e: EntryT; x: LineT; k: WbKind; d: AgeT);
var b: WbT;
begin
  assert !HasWb(x) "second write-back entry for one line";
  NotePass(e, R_WB, x);
  b := FreeWb();
  undefine wb[b];
  wb[b].st := W_READY;
  wb[b].line := x;
  wb[b].kind := k;
  wb[b].data := d;
  wb[b].fwd := 0;
  wb[b].late := 0;
end;

function VictimNeedsWb(w: WayT): boolean;
begin
  return way[w].valid & way[w].dirty;
end;

-- Empties way w for a new line, moving a dirty line into a write-back entry.
procedure Evict(e: EntryT; w: WayT);
begin
  NotePass(e, R_SET, entry[e].line);
  if VictimNeedsWb(w) then
    AllocWb(e, way[w].line, K_VICTIM, way[w].data);
  endif;
  undefine way[w];
  way[w].valid := false;
end;

procedure AllocTrk(e: EntryT; x: LineT; alloc: boolean; w: WayT);
var t: TrkT;
begin
  assert !HasTrk(x) "second tracker for one line";
  NotePass(e, R_TRK, x);
  if alloc then
    assert !Pending(w) "two trackers hold one way";
  endif;
  t := FreeTrk();
  undefine trk[t];
  trk[t].st := T_AR_SENT;
  trk[t].line := x;
  trk[t].alloc := alloc;
  trk[t].readers := 1;
  if alloc then
    trk[t].way := w;
    way[w].valid := true;
    way[w].line := x;
    way[w].dirty := false;
  endif;
  if HasWb(x) then
    trk[t].st := T_WAIT_WB;
    trk[t].wait_wb := WbOfLine(x);
  endif;
  entry[e].on_trk := t;
end;

-- COMMIT

-- Commits entry e or puts it to sleep. The choice of victim w and of the
-- allocate policy matters only where PicksWay holds. Return reasons are
-- taken in the order line busy, set full, tracker full, write-back full.
procedure Commit(e: EntryT; w: WayT; alloc: boolean);
var x: LineT;
var t: TrkT;
var b: WbT;
var hw: WayT;
var old: AgeT;
begin
  x := entry[e].line;

  switch entry[e].op
  case OP_READ:
    -- merge
    if HasTrk(x) then
      t := TrkOfLine(x);
      if trk[t].st = T_INVAL | trk[t].readers = READERS then
        Sleep(e, R_LINE);
        return;
      endif;
      trk[t].readers := trk[t].readers + 1;
      NotePass(e, R_LINE, x);
      Retire(e);
      entry[e].st := E_FILL;
      entry[e].on_trk := t;
      return;
    endif;

    -- hit
    if HitWay(x) then
      assert way[WayOf(x)].data = 0 "read hit returns stale data";
      Retire(e);
      Finish(e);
      return;
    endif;

    -- forward from a full-line entry
    if HasWb(x) then
      b := WbOfLine(x);
      if wb[b].kind != K_AROUND & wb[b].st = W_B_DONE & !FIX_NO_LATE_FORWARD then
        if wb[b].late <= LOSS_MAX then
          wb[b].late := wb[b].late + 1;
        endif;
        assert wb[b].late <= LOSS_MAX "forwards keep a drained write-back entry alive";
      endif;
      if Forwards(x) then
        wb[b].fwd := wb[b].fwd + 1;
        NotePass(e, R_LINE, x);
        Retire(e);
        entry[e].st := E_FWD;
        entry[e].on_wb := b;
        return;
      endif;
      if Drained(x) then
        Sleep(e, R_LINE);
        return;
      endif;
    endif;

    -- miss, which waits for a partial write-back entry of its line to be freed
    if alloc & !AnyCandidate() then
      Sleep(e, R_SET);
      return;
    endif;
    if !HasTrkFor(e) then
      Sleep(e, R_TRK);
      return;
    endif;
    if alloc & VictimNeedsWb(w) & !HasWbFor(e) then
      Sleep(e, R_WB);
      return;
    endif;
    if alloc then
      Evict(e, w);
    endif;
    AllocTrk(e, x, alloc, w);
    NotePass(e, R_LINE, x);
    t := entry[e].on_trk;
    Retire(e);
    entry[e].st := E_FILL;
    entry[e].on_trk := t;
    return;

  case OP_FULL, OP_PARTIAL:
    if HasTrk(x) | HasWb(x) then
      Sleep(e, R_LINE);
      return;
    endif;

    if HitWay(x) then
      -- a partial write merges into the line by read-modify-write
      hw := WayOf(x);
      old := way[hw].data;
      BumpLine(x);
      if entry[e].op = OP_PARTIAL & old != 0 then
        way[hw].data := GARBAGE;
      else
        way[hw].data := 0;
      endif;
      way[hw].dirty := true;

    elsif entry[e].op = OP_PARTIAL | !alloc then
      -- write-around or write-through
      if !HasWbFor(e) then
        Sleep(e, R_WB);
        return;
      endif;
      BumpLine(x);
      NotePass(e, R_LINE, x);
      if entry[e].op = OP_PARTIAL then
        AllocWb(e, x, K_AROUND, 0);
      else
        AllocWb(e, x, K_THROUGH, 0);
      endif;

    else
      -- allocate and write the whole line, with no memory read
      if !AnyCandidate() then
        Sleep(e, R_SET);
        return;
      endif;
      if VictimNeedsWb(w) & !HasWbFor(e) then
        Sleep(e, R_WB);
        return;
      endif;
      Evict(e, w);
      BumpLine(x);
      way[w].valid := true;
      way[w].line := x;
      way[w].dirty := true;
      way[w].data := 0;
    endif;

  case OP_CLEAN:
    -- a pending way fills clean, and a line with an entry is not dirty
    if !HasTrk(x) & HitWay(x) then
      hw := WayOf(x);
      if way[hw].dirty then
        if !HasWbFor(e) then
          Sleep(e, R_WB);
          return;
        endif;
        AllocWb(e, x, K_CLEAN, way[hw].data);
        way[hw].dirty := false;
      endif;
    endif;
  endswitch;

  -- writes and cleans are done at commit
  Retire(e);
  Finish(e);
end;

-- INVARIANTS

invariant "at most one tracker per line"
  forall t1: TrkT do forall t2: TrkT do
    (t1 != t2 & TrkOpen(t1) & TrkOpen(t2)) -> trk[t1].line != trk[t2].line
  end end;

invariant "at most one write-back entry per line"
  forall b1: WbT do forall b2: WbT do
    (b1 != b2 & WbLive(b1) & WbLive(b2)) -> wb[b1].line != wb[b2].line
  end end;

invariant "no two open trackers hold one way"
  forall t1: TrkT do forall t2: TrkT do
    (t1 != t2 & TrkOpen(t1) & TrkOpen(t2) & trk[t1].alloc & trk[t2].alloc) ->
      trk[t1].way != trk[t2].way
  end end;

invariant "one way per line"
  forall w1: WayT do forall w2: WayT do
    (w1 != w2 & way[w1].valid & way[w2].valid) -> way[w1].line != way[w2].line
  end end;

invariant "a valid way that is not pending holds the newest data"
  forall w: WayT do
    (way[w].valid & !Pending(w)) -> way[w].data = 0
  end;

invariant "a dirty line has no write-back entry"
  forall w: WayT do
    (way[w].valid & !Pending(w) & way[w].dirty) -> !HasWb(way[w].line)
  end;

-- The newest data of every line is in memory, in a dirty way or in a
-- write-back entry that has not reached memory yet.
invariant "no write is lost"
  forall x: LineT do
    mem[x] = 0 |
    exists w: WayT do
      way[w].valid & way[w].line = x & way[w].dirty & way[w].data = 0
    end |
    exists b: WbT do
      wb[b].st = W_READY & wb[b].line = x & wb[b].data = 0 &
      (wb[b].kind != K_AROUND | mem[x] = STALE)
    end
  end;

invariant "no read of a line while its write is outstanding"
  forall t: TrkT do forall b: WbT do
    (trk[t].st = T_AR_SENT & wb[b].st = W_ISSUED) -> trk[t].line != wb[b].line
  end end;

invariant "a reservation names an uncommitted entry"
  (resv_trk.on -> Uncommitted(resv_trk.e)) & (resv_wb.on -> Uncommitted(resv_wb.e));

-- START

startstate
var n: 0..ENTRIES;
begin
  n := 0;
  for e: EntryT do
    undefine entry[e];
    entry[e].st := E_IDLE;
    if n < RD_ENTRIES then
      entry[e].cls := C_RD;
    else
      entry[e].cls := C_WB;
    endif;
    n := n + 1;
  endfor;
  undefine resv_trk;
  resv_trk.on := false;
  undefine resv_wb;
  resv_wb.on := false;
  for t: TrkT do
    undefine trk[t];
    trk[t].st := T_FREE;
  endfor;
  for w: WayT do
    undefine way[w];
    way[w].valid := false;
  endfor;
  for b: WbT do
    undefine wb[b];
    wb[b].st := W_FREE;
  endfor;
  for x: LineT do
    mem[x] := 0;
  endfor;
end;

-- REQUESTS

ruleset e: EntryT; op: OpT; x: LineT do
  rule "accept"
    entry[e].st = E_IDLE & OpAllowed(e, op)
  ==>
  begin
    entry[e].rank := CountUncommitted();
    entry[e].st := E_READY;
    entry[e].op := op;
    entry[e].line := x;
    entry[e].slept := false;
    entry[e].want_trk := false;
    entry[e].want_wb := false;
    entry[e].overtaken := false;
    entry[e].losses := 0;
  end;
end;

-- The issue rules. A request is held back while an older request of its
-- class to its line is uncommitted, or an older request of any class that
-- was returned for its line still waits. A request that misses is held back
-- while an older request returned for a full set still waits. With one set,
-- every request is in that set.
function SetHeld(e: EntryT): boolean;
begin
  if HOLD_MAY_ALLOC then
    return entry[e].op = OP_READ | entry[e].op = OP_FULL;
  else
    return !HitWay(entry[e].line);
  endif;
end;

function Allowed(e: EntryT): boolean;
begin
  if entry[e].st != E_READY then
    return false;
  endif;
  for f: EntryT do
    if f != e & Uncommitted(f) then
      if entry[f].rank < entry[e].rank then
        if FIX_CLASS_ORDER & entry[f].cls = entry[e].cls & entry[f].line = entry[e].line then
          return false;
        endif;
        if FIX_LINE_ORDER & entry[f].line = entry[e].line & Waits(f, R_LINE) then
          return false;
        endif;
        if FIX_SET_ORDER & Waits(f, R_SET) & SetHeld(e) then
          return false;
        endif;
      endif;
    endif;
  endfor;
  return true;
end;

-- Among the entries of a class that the rules allow, woken entries go oldest
-- first and ahead of entries that have never issued. Arbitration across
-- classes is free.
function Eligible(e: EntryT): boolean;
begin
  if !Allowed(e) then
    return false;
  endif;
  for f: EntryT do
    if f != e & entry[f].cls = entry[e].cls & Allowed(f) then
      if entry[f].slept = entry[e].slept & entry[f].rank < entry[e].rank then
        return false;
      endif;
      if entry[f].slept & !entry[e].slept then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

ruleset e: EntryT; w: WayT; alloc: boolean do
  rule "commit"
    Eligible(e) &
    (PicksWay(e) -> (!alloc | !AnyCandidate() | !Pending(w))) &
    (!PicksWay(e) -> alloc)
  ==>
  var held_trk: boolean;
  var held_wb: boolean;
  var free_trk: 0..TRACKERS;
  var free_wb: 0..WBUFS;
  begin
    held_trk := Wants(e, R_TRK);
    held_wb := Wants(e, R_WB);
    free_trk := FreeTrks();
    free_wb := FreeWbs();
    Commit(e, w, alloc);
    Reserve();

    -- a holder that commits without a member of its pool wakes that pool's
    -- sleepers, because a younger holder may have been refused for it alone
    if FIX_RESERVE & !SINGLE_RESERVATION & !Uncommitted(e) then
      if held_trk & FreeTrks() = free_trk then
        WakeOn(true);
      endif;
      if held_wb & FreeWbs() = free_wb then
        WakeOn(false);
      endif;
    endif;
  end;
end;

-- MEMORY READS

ruleset t: TrkT; ok: boolean do
  rule "R"
    trk[t].st = T_AR_SENT & (ok | READ_ERRORS)
  ==>
  var d: AgeT;
  begin
    d := mem[trk[t].line];
    for e: EntryT do
      if entry[e].st = E_FILL then
        if entry[e].on_trk = t then
          if ok then
            assert d = 0 "fill returns data other than the newest write";
          endif;
          Finish(e);
        endif;
      endif;
    endfor;
    if ok then
      if trk[t].alloc then
        way[trk[t].way].data := d;
      endif;
      CloseTrk(t);
    elsif trk[t].alloc then
      trk[t].st := T_INVAL;
    else
      CloseTrk(t);
    endif;
  end;
end;

-- The way allocated for a failed fill is invalidated by an internal tag
-- pipeline operation before the tracker frees.
ruleset t: TrkT do
  rule "invalidate failed fill"
    trk[t].st = T_INVAL
  ==>
  var w: WayT;
  begin
    w := trk[t].way;
    undefine way[w];
    way[w].valid := false;
    CloseTrk(t);
  end;
end;

-- MEMORY WRITES

ruleset b: WbT do
  -- memory takes the line when AW and W are sent, and B follows
  rule "issue AW and W"
    wb[b].st = W_READY
  ==>
  var x: LineT;
  begin
    x := wb[b].line;
    if TRACK_DATA then
      if wb[b].kind = K_AROUND then
        -- strobes merge only into the version that the write was made against
        if wb[b].data = 0 & mem[x] = STALE then
          mem[x] := 0;
        else
          mem[x] := GARBAGE;
        endif;
      else
        mem[x] := wb[b].data;
      endif;
    endif;
    wb[b].st := W_ISSUED;
  end;

  rule "B"
    wb[b].st = W_ISSUED
  ==>
  begin
    if wb[b].fwd = 0 then
      ReleaseWb(b);
    else
      wb[b].st := W_B_DONE;
    endif;
  end;
end;

-- FORWARDS

ruleset e: EntryT do
  rule "forward response"
    entry[e].st = E_FWD
  ==>
  var b: WbT;
  begin
    b := entry[e].on_wb;
    assert WbLive(b) & wb[b].line = entry[e].line "forward reads another line's data";
    assert wb[b].data = 0 "forward returns data other than the newest write";
    wb[b].fwd := wb[b].fwd - 1;
    Finish(e);
    if wb[b].st = W_B_DONE & wb[b].fwd = 0 then
      ReleaseWb(b);
    endif;
  end;
end;

-- PROGRESS

liveness "the slice can always drain"
  forall e: EntryT do entry[e].st = E_IDLE end &
  forall t: TrkT do trk[t].st = T_FREE end &
  forall b: WbT do wb[b].st = W_FREE end;
