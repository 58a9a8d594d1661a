-- SIZES
const
  NUM_TRK   : 2;          -- the table entry holds a line as well
  NUM_LINES : 4;          -- all lines map to the one set
  NUM_WAYS  : 2;

type
  Trk  : scalarset(NUM_TRK);
  Line : scalarset(NUM_LINES);
  Way  : scalarset(NUM_WAYS);
  Slot : 0..NUM_TRK-1;
  Fill : 0..NUM_TRK;

  Kind     : enum { K_READ, K_EVICT };     -- allocates and is acknowledged, or frees its way
  TrkState : enum { T_FREE, T_NEW, T_SLEEP, T_WAKING, T_WOKEN, T_RERUN, T_REPLAY,
                    T_RUN, T_ACKWAIT };
  LinkKind : enum { LK_MAIN, LK_VIC, LK_TAB };
  Decision : enum { D_NONE, D_HIT, D_FILL, D_VICTIM, D_FREE, D_MISS, D_REPLAY };

  Entry : record
    valid : boolean;
    line  : Line;
  end;

  Stage : record
    valid   : boolean;
    trk     : Trk;
    rerun   : boolean;                    -- owns its line, no CAM check
    camhit  : boolean;
    rd      : array [Way] of Entry;       -- macro read at the end of s1
    locked  : array [Way] of boolean;     -- mask sampled in s2
    freed   : boolean;                    -- a release of the set since the mask
    dec     : Decision;
    way     : Way;
  end;

  Tracker : record
    st       : TrkState;
    kind     : Kind;
    line     : Line;
    link     : Trk;                       -- chain predecessor (not for LK_TAB)
    lk       : LinkKind;
    maindone : boolean;
    vic      : boolean;                   -- victim slot in flight
    vline    : Line;
  end;

var
  s0, s1, s2, s3, s4, s5, s6 : Stage;
  trk   : array [Trk] of Tracker;
  ways  : array [Way] of Entry;
  tab   : Entry;                          -- the comp-ack table, one entry
  rel   : Entry;                          -- table release of the previous cycle

  -- arrival order at s1 per line, checked when each request starts
  order : array [Line] of record
            n : Fill;
            q : array [Slot] of Trk;
          end;

-- HELPERS
procedure ClearStage(var s : Stage);
begin
  undefine s;
  s.valid := false;
end;

function Allocated(t : Trk) : boolean;
begin
  return trk[t].st != T_FREE;
end;

-- A running or ack-waiting tracker locks its way. A tracker release hands
-- the lock to the woken request until its rerun leaves s0. A table entry
-- locks its line's way, and its release register keeps the lock for one
-- cycle while the woken request takes it over.
function Locks(u : Trk) : boolean;
begin
  return trk[u].st = T_RUN
         | trk[u].st = T_ACKWAIT
         | trk[u].st = T_WOKEN
         | (trk[u].st = T_RERUN & s0.valid & s0.trk = u);
end;

function LineLocked(l : Line) : boolean;
begin
  return (exists u : Trk do Locks(u) & trk[u].line = l end)
         | (tab.valid & tab.line = l)
         | (rel.valid & rel.line = l);
end;

function HasLinked(u : Trk; kind : LinkKind) : boolean;
begin
  return exists w : Trk do
           trk[w].st = T_SLEEP & trk[w].lk = kind & trk[w].link = u
         end;
end;

function TableHasLinked() : boolean;
begin
  return exists w : Trk do trk[w].st = T_SLEEP & trk[w].lk = LK_TAB end;
end;

function VictimOf(u : Trk; l : Line) : boolean;
begin
  return trk[u].st = T_RUN & trk[u].vic & trk[u].vline = l;
end;

-- events of this cycle: main flow of mt if mf, victim of vt if vf
function MainEnds(u : Trk; mf : boolean; mt : Trk) : boolean;
begin
  return mf & mt = u;
end;

function VictimLeaves(u : Trk; vf : boolean; vt : Trk) : boolean;
begin
  return vf & vt = u;
end;

-- the flow has sent its last message and handed back its victim
function Ends(u : Trk; mf : boolean; mt : Trk; vf : boolean; vt : Trk) : boolean;
begin
  return trk[u].st = T_RUN
         & (MainEnds(u, mf, mt) | VictimLeaves(u, vf, vt))
         & (trk[u].maindone | MainEnds(u, mf, mt))
         & (!trk[u].vic | VictimLeaves(u, vf, vt));
end;

-- a release of the line: an evict that ends, or the COMP_ACK of a read that
-- found the table full
function Releases(u : Trk; mf : boolean; mt : Trk; vf : boolean; vt : Trk) : boolean;
begin
  return (Ends(u, mf, mt, vf, vt) & trk[u].kind = K_EVICT)
         | (trk[u].st = T_ACKWAIT & MainEnds(u, mf, mt));
end;

function PipeBusy() : boolean;
begin
  return s1.valid | s2.valid | s3.valid | s4.valid | s5.valid;
end;

function AnyWoken() : boolean;
begin
  return exists u : Trk do trk[u].st = T_WOKEN end;
end;

function FreeTracker() : boolean;
begin
  return exists u : Trk do trk[u].st = T_FREE end;
end;

procedure PushOrder(l : Line; t : Trk);
begin
  assert order[l].n < NUM_TRK "order queue full";
  order[l].q[order[l].n] := t;
  order[l].n := order[l].n + 1;
end;

procedure PopOrder(l : Line; t : Trk);
begin
  if order[l].n = 0 then
    error "request started without reaching s1";
  end;
  if order[l].q[0] != t then
    error "requests to one line served out of order";
  end;
  for i : Slot do
    if i < order[l].n - 1 then
      order[l].q[i] := order[l].q[i + 1];
    end;
  end;
  order[l].n := order[l].n - 1;
  undefine order[l].q[order[l].n];
end;

-- COMPLETIONS
procedure WakeLinked(u : Trk; kind : LinkKind);
begin
  for w : Trk do
    if trk[w].st = T_SLEEP then
      if trk[w].lk = kind & trk[w].link = u then
        trk[w].st := T_WOKEN;
        undefine trk[w].link;
        undefine trk[w].lk;
      end;
    end;
  end;
end;

procedure WakeReplays();
begin
  for w : Trk do
    if trk[w].st = T_REPLAY then
      trk[w].st := T_WOKEN;
    end;
  end;
end;

-- A read whose last message has gone moves its line, chain included, into
-- the table when the registered room flag allows and frees at once. A
-- request linking behind it in this cycle is carried over by ReadStage.
procedure Complete(u : Trk; mainEnds : boolean; victimLeaves : boolean;
                   moves : boolean);
begin
  alias tr : trk[u] do
    if tr.st = T_ACKWAIT then
      WakeLinked(u, LK_MAIN);
      WakeReplays();
      undefine trk[u];
      tr.st := T_FREE;
      return;
    end;
    if victimLeaves then
      tr.vic := false;
      undefine tr.vline;
      WakeLinked(u, LK_VIC);
    end;
    if mainEnds then
      tr.maindone := true;
    end;
    if tr.maindone & !tr.vic then
      if tr.kind = K_EVICT then
        WakeLinked(u, LK_MAIN);
        WakeReplays();
        undefine trk[u];
        tr.st := T_FREE;
      elsif moves then
        tab.valid := true;
        tab.line := tr.line;
        for w : Trk do
          if trk[w].st = T_SLEEP then
            if trk[w].lk = LK_MAIN & trk[w].link = u then
              trk[w].lk := LK_TAB;
              undefine trk[w].link;
            end;
          end;
        end;
        undefine trk[u];
        tr.st := T_FREE;
      else
        tr.st := T_ACKWAIT;
        tr.maindone := false;
        undefine tr.vline;
      end;
    end;
  end;
end;

-- S5: tracker start and the victim hand-off; the filter write goes to s6
procedure StartStage(var op : Stage; freed : boolean);
var
  t : Trk;
  l : Line;
begin
  t := op.trk;
  l := trk[t].line;
  if op.camhit then
    return;
  end;
  if op.dec = D_REPLAY then
    -- a release after the lock sample would otherwise never wake the replay
    if op.freed | freed then
      trk[t].st := T_WOKEN;
    else
      trk[t].st := T_REPLAY;
    end;
    return;
  end;

  if exists u : Trk do VictimOf(u, l) end then
    error "transaction on a line whose back-invalidation is in flight";
  end;
  if exists u : Trk do
       u != t & (trk[u].st = T_RUN | trk[u].st = T_ACKWAIT) & trk[u].line = l
     end then
    error "two transactions on one line";
  end;
  if tab.valid & tab.line = l then
    error "transaction on a line that waits for its COMP_ACK";
  end;

  if op.dec = D_VICTIM then
    trk[t].vic := true;
    trk[t].vline := op.rd[op.way].line;
    if tab.valid & tab.line = op.rd[op.way].line then
      error "victim is a line that waits for its COMP_ACK";
    end;
  else
    trk[t].vic := false;
  end;
  trk[t].st := T_RUN;
  trk[t].maindone := false;
  PopOrder(l, t);
end;

-- S6: the macros write what s5 loaded into the write registers
procedure WriteStage(op : Stage);
begin
  if op.camhit then
    return;
  end;
  if op.dec = D_FILL | op.dec = D_VICTIM then
    ways[op.way].valid := true;
    ways[op.way].line := trk[op.trk].line;
  elsif op.dec = D_FREE then
    undefine ways[op.way];
    ways[op.way].valid := false;
  end;
end;

-- S3: hit, replacement and decision on the data read in s1
procedure DecideStage(var op : Stage; vw : Way);
var
  t      : Trk;
  l      : Line;
  hit    : boolean;
  hw     : Way;
  free   : boolean;
  fw     : Way;
begin
  t := op.trk;
  l := trk[t].line;
  if op.camhit then
    op.dec := D_NONE;
    return;
  end;
  hit := false;
  free := false;
  for w : Way do
    if op.rd[w].valid then
      if op.rd[w].line = l then
        hit := true;
        hw := w;
      end;
    else
      free := true;
      fw := w;
    end;
  end;

  if hit then
    op.way := hw;
    if trk[t].kind = K_EVICT then
      op.dec := D_FREE;
    else
      op.dec := D_HIT;
    end;
  elsif trk[t].kind = K_EVICT then
    op.dec := D_MISS;
  elsif free then
    op.dec := D_FILL;
    op.way := fw;
  elsif forall w : Way do op.locked[w] end then
    op.dec := D_REPLAY;
  else
    assert !op.locked[vw] "victim choice guard";
    op.dec := D_VICTIM;
    op.way := vw;
  end;
end;

-- S1: macro read and the pending-line CAM
procedure ReadStage(var op : Stage; mf : boolean; mt : Trk;
                    vf : boolean; vt : Trk; ae : boolean;
                    moving : boolean; mover : Trk; var next : Tracker);
var
  t    : Trk;
  l    : Line;
  tail : Trk;
  tk   : LinkKind;
  hit  : boolean;
begin
  next := trk[op.trk];
  t := op.trk;
  l := trk[t].line;
  if s6.valid then
    error "a read meets a write of its set";
  end;
  for w : Way do
    op.rd[w] := ways[w];
  end;
  op.camhit := false;
  if op.rerun then
    return;
  end;
  PushOrder(l, t);

  -- CAM over the line and victim of every tracker that has passed s1, and
  -- over the table
  hit := false;
  if tab.valid & tab.line = l & !TableHasLinked() then
    hit := true;
    tk := LK_TAB;
  end;
  for u : Trk do
    if u != t & Allocated(u) & trk[u].st != T_NEW then
      if trk[u].line = l & !HasLinked(u, LK_MAIN) then
        assert !hit "two chain tails";
        hit := true;
        tail := u;
        tk := LK_MAIN;
      end;
      if VictimOf(u, l) & !HasLinked(u, LK_VIC) then
        assert !hit "two chain tails";
        hit := true;
        tail := u;
        tk := LK_VIC;
      end;
    end;
  end;

  if hit then
    op.camhit := true;
    next.st := T_SLEEP;
    next.lk := tk;
    if tk != LK_TAB then
      next.link := tail;
    end;
    -- a head that leaves in this cycle hands the line over at once
    if tk = LK_MAIN then
      if Releases(tail, mf, mt, vf, vt) then
        next.st := T_WOKEN;
      elsif moving & mover = tail then
        next.lk := LK_TAB;
      end;
    elsif tk = LK_VIC then
      if VictimLeaves(tail, vf, vt) then
        next.st := T_WOKEN;
      end;
    elsif ae then
      -- the table wakes through its registered wake vector
      next.st := T_WAKING;
    end;
    if next.st != T_SLEEP | next.lk = LK_TAB then
      undefine next.link;
    end;
    if next.st != T_SLEEP then
      undefine next.lk;
    end;
  end;
end;

-- ONE CLOCK CYCLE
-- Every stage decides from the state at the start of the cycle. The s1
-- link is applied after this cycle's releases, so a release never sees it.
procedure Cycle(arrive : boolean; l : Line; k : Kind;
                mf : boolean; mt : Trk; vf : boolean; vt : Trk;
                ae : boolean; vw : Way; wk : Trk);
var
  n6, n5, n4, n3, n2, n1, n0 : Stage;
  waking : array [Trk] of boolean;
  moves  : boolean;
  freed  : boolean;
  room   : boolean;
  moving : boolean;
  mover  : Trk;
  next   : Tracker;
  woken  : boolean;
  relnext : Entry;
begin
  woken := trk[wk].st = T_WOKEN;
  for u : Trk do
    waking[u] := trk[u].st = T_WAKING;
  end;

  -- a table release counts in its set one cycle late, through its register
  freed := (exists u : Trk do Releases(u, mf, mt, vf, vt) end) | rel.valid;

  -- at most one move, and only while the registered room flag is set
  room := !tab.valid;
  moving := false;
  if room & vf then
    if Ends(vt, mf, mt, vf, vt) & trk[vt].kind = K_READ then
      moving := true;
      mover := vt;
    end;
  end;
  if room & !moving & mf then
    if Ends(mt, mf, mt, vf, vt) & trk[mt].kind = K_READ then
      moving := true;
      mover := mt;
    end;
  end;

  n6 := s5;
  n5 := s4;
  n4 := s3;
  n3 := s2;
  n2 := s1;
  ClearStage(n1);
  ClearStage(n0);

  -- S2: the locked-way mask
  if s2.valid then
    for w : Way do
      n3.locked[w] := s2.rd[w].valid & LineLocked(s2.rd[w].line);
    end;
    n3.freed := false;
  end;
  if freed then
    if n5.valid then
      n5.freed := true;
    end;
    if n4.valid then
      n4.freed := true;
    end;
    if n3.valid then
      n3.freed := true;
    end;
  end;

  if s3.valid then
    DecideStage(n4, vw);
    undefine n4.locked;
  end;
  if s1.valid then
    ReadStage(n2, mf, mt, vf, vt, ae, moving, mover, next);
  end;
  if s6.valid then
    WriteStage(s6);
  end;

  -- releases, moves and the table
  relnext.valid := false;
  if ae then
    for w : Trk do
      if trk[w].st = T_SLEEP then
        if trk[w].lk = LK_TAB then
          trk[w].st := T_WAKING;
          undefine trk[w].link;
          undefine trk[w].lk;
        end;
      end;
    end;
    relnext.valid := true;
    relnext.line := tab.line;
    undefine tab;
    tab.valid := false;
  end;
  if rel.valid then
    WakeReplays();
  end;
  if vf then
    Complete(vt, MainEnds(vt, mf, mt), true, moving & mover = vt);
  end;
  if mf & !(vf & vt = mt) then
    Complete(mt, true, false, moving & mover = mt);
  end;
  if s5.valid then
    StartStage(s5, freed);
    undefine n6.rd;
    undefine n6.locked;
    undefine n6.freed;
  end;
  if s1.valid then
    trk[n2.trk] := next;
  end;
  if !relnext.valid then
    undefine relnext.line;
  end;
  rel := relnext;

  -- set interlock over s1 to s5
  moves := s0.valid & !PipeBusy();
  if moves then
    n1 := s0;
  elsif s0.valid then
    n0 := s0;
  end;

  -- s0 arbitration: woken requests first, then a port request
  if !n0.valid then
    if woken then
      n0.valid := true;
      n0.trk := wk;
      n0.rerun := true;
      trk[wk].st := T_RERUN;
    elsif arrive then
      for u : Trk do
        if !n0.valid & trk[u].st = T_FREE then
          n0.valid := true;
          n0.trk := u;
          n0.rerun := false;
          trk[u].st := T_NEW;
          trk[u].kind := k;
          trk[u].line := l;
          trk[u].vic := false;
        end;
      end;
    end;
  end;

  -- the registered wake vector of the table reaches its request
  for u : Trk do
    if waking[u] & trk[u].st = T_WAKING then
      trk[u].st := T_WOKEN;
    end;
  end;

  s6 := n6;
  s5 := n5;
  s4 := n4;
  s3 := n3;
  s2 := n2;
  s1 := n1;
  s0 := n0;
end;

-- INPUTS OF ONE CYCLE
-- A cycle takes at most one port request, one main-flow event (the last
-- message of a running flow, or the COMP_ACK of a tracker that found the
-- table full), one victim completion and one COMP_ACK of the table. The
-- woken request picked by s0 and the victim way are free choices.
function EventOk(mf : boolean; mt : Trk; vf : boolean; vt : Trk; ae : boolean) : boolean;
begin
  return (!mf | (trk[mt].st = T_RUN & !trk[mt].maindone) | trk[mt].st = T_ACKWAIT)
         & (!vf | (trk[vt].st = T_RUN & trk[vt].vic))
         & (!ae | tab.valid);
end;

function WayOk(vw : Way) : boolean;
begin
  if !s3.valid then
    return true;
  end;
  if s3.camhit then
    return true;
  end;
  return !s3.locked[vw] | forall w : Way do s3.locked[w] end;
end;

function WokenOk(wk : Trk) : boolean;
begin
  return !AnyWoken() | trk[wk].st = T_WOKEN;
end;

function ArriveOk() : boolean;
begin
  return FreeTracker() & !AnyWoken() & (!s0.valid | !PipeBusy());
end;

ruleset mf : boolean; mt : Trk; vf : boolean; vt : Trk; ae : boolean;
        vw : Way; wk : Trk do
  rule "cycle"
    EventOk(mf, mt, vf, vt, ae) & WayOk(vw) & WokenOk(wk)
  ==>
  var
    l : Line;
  begin
    Cycle(false, l, K_READ, mf, mt, vf, vt, ae, vw, wk);
  end;

  ruleset l : Line; k : Kind do
    rule "cycle with a port request"
      EventOk(mf, mt, vf, vt, ae) & WayOk(vw) & WokenOk(wk) & ArriveOk()
    ==>
    begin
      Cycle(true, l, k, mf, mt, vf, vt, ae, vw, wk);
    end;
  end;
end;

-- START
startstate "reset"
begin
  ClearStage(s0);
  ClearStage(s1);
  ClearStage(s2);
  ClearStage(s3);
  ClearStage(s4);
  ClearStage(s5);
  ClearStage(s6);
  for t : Trk do
    undefine trk[t];
    trk[t].st := T_FREE;
  end;
  for w : Way do
    undefine ways[w];
    ways[w].valid := false;
  end;
  undefine tab;
  tab.valid := false;
  undefine rel;
  rel.valid := false;
  for l : Line do
    undefine order[l];
    order[l].n := 0;
  end;
end;

-- INVARIANTS
invariant "the filter never holds a line twice"
  forall v : Way do
    forall w : Way do
      (v != w & ways[v].valid & ways[w].valid) -> ways[v].line != ways[w].line
    end
  end;

invariant "one lookup per set in s1 to s6"
  (s1.valid -> !(s2.valid | s3.valid | s4.valid | s5.valid | s6.valid))
  & (s2.valid -> !(s3.valid | s4.valid | s5.valid | s6.valid))
  & (s3.valid -> !(s4.valid | s5.valid | s6.valid))
  & (s4.valid -> !(s5.valid | s6.valid))
  & (s5.valid -> !s6.valid);

invariant "a sleeping request has a predecessor"
  forall t : Trk do
    trk[t].st = T_SLEEP ->
      ((trk[t].lk = LK_TAB -> (tab.valid & tab.line = trk[t].line))
       & (trk[t].lk = LK_VIC -> VictimOf(trk[t].link, trk[t].line))
       & (trk[t].lk = LK_MAIN ->
            (Allocated(trk[t].link) & trk[trk[t].link].line = trk[t].line)))
  end;

invariant "a replaying request has a tracker or entry to wait for"
  forall t : Trk do
    trk[t].st = T_REPLAY ->
      (tab.valid | rel.valid
       | exists u : Trk do u != t & Allocated(u) & trk[u].st != T_REPLAY end)
  end;

invariant "a victim line is not in the filter once written"
  forall t : Trk do
    (trk[t].st = T_RUN & trk[t].vic)
      -> forall w : Way do
           (ways[w].valid & ways[w].line = trk[t].vline)
             -> (s6.valid & s6.dec = D_VICTIM & s6.way = w)
         end
  end;

invariant "a line that waits for its COMP_ACK stays in the filter"
  tab.valid -> exists w : Way do ways[w].valid & ways[w].line = tab.line end;

-- COVERAGE
cover "two requests sleep on one line"
  exists t : Trk do
    exists u : Trk do
      t != u & trk[t].st = T_SLEEP & trk[u].st = T_SLEEP
      & trk[t].line = trk[u].line
    end
  end;

cover "a request sleeps on a victim chain"
  exists t : Trk do trk[t].st = T_SLEEP & trk[t].lk = LK_VIC end;

cover "a request sleeps behind a table entry"
  exists t : Trk do trk[t].st = T_SLEEP & trk[t].lk = LK_TAB end;

cover "a read finds the table full and waits for its COMP_ACK"
  exists t : Trk do trk[t].st = T_ACKWAIT end;

cover "a tail that leaves in the link cycle wakes the request directly"
  s2.valid & s2.camhit & trk[s2.trk].st = T_WOKEN;

cover "a table entry releases in the link cycle"
  s2.valid & s2.camhit & (trk[s2.trk].st = T_WAKING | trk[s2.trk].st = T_WOKEN)
  & rel.valid;

cover "an op reads the mask in the cycle after a table release"
  s2.valid & !s2.camhit & rel.valid;

cover "all ways locked and the request replays"
  exists t : Trk do trk[t].st = T_REPLAY end;

cover "a replay sees a release after its lock sample"
  s5.valid & s5.dec = D_REPLAY & s5.freed;

cover "a victim is taken while another line of the set has a chain"
  exists t : Trk do
    trk[t].st = T_RUN & trk[t].vic
    & exists u : Trk do trk[u].st = T_SLEEP & trk[u].lk != LK_VIC end
  end;

liveness "every request completes"
  forall t : Trk do trk[t].st = T_FREE end;
