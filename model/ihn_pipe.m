-- SIZES
const
  NUM_TRK   : 3;
  NUM_LINES : 4;          -- all lines map to the one set
  NUM_WAYS  : 2;

type
  Trk  : scalarset(NUM_TRK);
  Line : scalarset(NUM_LINES);
  Way  : scalarset(NUM_WAYS);
  Slot : 0..NUM_TRK-1;
  Fill : 0..NUM_TRK;

  Kind     : enum { K_READ, K_EVICT };     -- allocates, or frees its way
  TrkState : enum { T_FREE, T_NEW, T_SLEEP, T_WOKEN, T_RERUN, T_REPLAY, T_RUN };
  Decision : enum { D_NONE, D_HIT, D_FILL, D_VICTIM, D_FREE, D_MISS, D_REPLAY };

  Stage : record
    valid   : boolean;
    trk     : Trk;
    rerun   : boolean;                    -- owns its line, no CAM check
    camhit  : boolean;
    locked  : array [Way] of boolean;     -- sampled in s1
    freed   : boolean;                    -- a release of the set since s1
    dec     : Decision;
    way     : Way;
  end;

  Tracker : record
    st       : TrkState;
    kind     : Kind;
    line     : Line;
    link     : Trk;                       -- chain predecessor
    linkvic  : boolean;                   -- waits on the predecessor's victim
    maindone : boolean;
    vic      : boolean;                   -- victim slot in flight
    vline    : Line;
  end;

  Entry : record
    valid : boolean;
    line  : Line;
  end;

var
  s0, s1, s2, s3, s4 : Stage;
  trk   : array [Trk] of Tracker;
  ways  : array [Way] of Entry;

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

-- A running tracker locks its way. A release hands the lock to the woken
-- request until its rerun leaves s0, so the line cannot become a victim
-- between the release and the rerun.
function Locks(u : Trk) : boolean;
begin
  return trk[u].st = T_RUN
         | trk[u].st = T_WOKEN
         | (trk[u].st = T_RERUN & s0.valid & s0.trk = u);
end;

function Active(l : Line) : boolean;
begin
  return exists u : Trk do Locks(u) & trk[u].line = l end;
end;

function HasLinked(u : Trk; viaVictim : boolean) : boolean;
begin
  return exists w : Trk do
           trk[w].st = T_SLEEP & trk[w].link = u & trk[w].linkvic = viaVictim
         end;
end;

-- completions of this cycle: main flow of mt if mf, victim of vt if vf
function MainEnds(u : Trk; mf : boolean; mt : Trk) : boolean;
begin
  return mf & mt = u;
end;

function VictimLeaves(u : Trk; vf : boolean; vt : Trk) : boolean;
begin
  return vf & vt = u;
end;

function Releases(u : Trk; mf : boolean; mt : Trk;
                  vf : boolean; vt : Trk) : boolean;
begin
  return trk[u].st = T_RUN
         & (MainEnds(u, mf, mt) | VictimLeaves(u, vf, vt))
         & (trk[u].maindone | MainEnds(u, mf, mt))
         & (!trk[u].vic | VictimLeaves(u, vf, vt));
end;

function VictimOf(u : Trk; l : Line) : boolean;
begin
  return trk[u].st = T_RUN & trk[u].vic & trk[u].vline = l;
end;

function PipeBusy() : boolean;
begin
  return s1.valid | s2.valid | s3.valid | s4.valid;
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
procedure WakeLinked(u : Trk; viaVictim : boolean);
begin
  for w : Trk do
    if trk[w].st = T_SLEEP then
      if trk[w].link = u & trk[w].linkvic = viaVictim then
        trk[w].st := T_WOKEN;
        undefine trk[w].link;
        undefine trk[w].linkvic;
      end;
    end;
  end;
end;

procedure Complete(u : Trk; mainEnds : boolean; victimLeaves : boolean);
begin
  alias tr : trk[u] do
    if victimLeaves then
      tr.vic := false;
      undefine tr.vline;
      WakeLinked(u, true);
    end;
    if mainEnds then
      tr.maindone := true;
    end;
    if tr.maindone & !tr.vic then
      WakeLinked(u, false);
      for w : Trk do
        if trk[w].st = T_REPLAY then
          trk[w].st := T_WOKEN;
        end;
      end;
      undefine trk[u];
      tr.st := T_FREE;
    end;
  end;
end;

-- S4: the single filter write and the tracker start
procedure WriteStage(var op : Stage; freed : boolean);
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

  if op.dec = D_FILL | op.dec = D_VICTIM then
    if exists u : Trk do VictimOf(u, l) end then
      error "victim line reused while its back-invalidation is in flight";
    end;
  end;
  if exists u : Trk do u != t & trk[u].st = T_RUN & trk[u].line = l end then
    error "two transactions on one line";
  end;
  if exists u : Trk do VictimOf(u, l) end then
    error "transaction on a line whose back-invalidation is in flight";
  end;

  if op.dec = D_VICTIM then
    trk[t].vic := true;
    trk[t].vline := ways[op.way].line;
  else
    trk[t].vic := false;
  end;
  if op.dec = D_FILL | op.dec = D_VICTIM then
    ways[op.way].valid := true;
    ways[op.way].line := l;
  elsif op.dec = D_FREE then
    undefine ways[op.way];
    ways[op.way].valid := false;
  end;
  trk[t].st := T_RUN;
  trk[t].maindone := false;
  PopOrder(l, t);
end;

-- S3: hit, replacement and decision; s1 read what the last write left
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
    if ways[w].valid then
      if ways[w].line = l then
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

-- S1: RAM read, pending-line CAM and locked ways
procedure ReadStage(var op : Stage; mf : boolean; mt : Trk;
                    vf : boolean; vt : Trk; freed : boolean;
                    var next : Tracker);
var
  t    : Trk;
  l    : Line;
  tail : Trk;
  tvic : boolean;
  hit  : boolean;
begin
  next := trk[op.trk];
  t := op.trk;
  l := trk[t].line;
  for w : Way do
    op.locked[w] := ways[w].valid & Active(ways[w].line);
  end;
  op.freed := freed;
  op.camhit := false;
  if op.rerun then
    return;
  end;
  PushOrder(l, t);

  -- CAM over the line and victim line of every tracker that has passed s1
  hit := false;
  for u : Trk do
    if u != t & Allocated(u) & trk[u].st != T_NEW then
      if trk[u].line = l & !HasLinked(u, false) then
        assert !hit "two chain tails";
        hit := true;
        tail := u;
        tvic := false;
      end;
      if VictimOf(u, l) then
        if !HasLinked(u, true) then
          assert !hit "two chain tails";
          hit := true;
          tail := u;
          tvic := true;
        end;
      end;
    end;
  end;

  if hit then
    op.camhit := true;
    -- a tail that leaves in this cycle hands the line over at once
    if (!tvic & Releases(tail, mf, mt, vf, vt))
       | (tvic & VictimLeaves(tail, vf, vt)) then
      next.st := T_WOKEN;
    else
      next.st := T_SLEEP;
      next.link := tail;
      next.linkvic := tvic;
    end;
  end;
end;

-- ONE CLOCK CYCLE
-- Every stage decides from the state at the start of the cycle. The s1
-- link is applied after this cycle's releases, so a release never sees it.
procedure Cycle(arrive : boolean; l : Line; k : Kind;
                mf : boolean; mt : Trk; vf : boolean; vt : Trk;
                vw : Way; wk : Trk);
var
  n4, n3, n2, n1, n0 : Stage;
  moves : boolean;
  freed : boolean;
  next  : Tracker;
  woken : boolean;
begin
  woken := trk[wk].st = T_WOKEN;
  freed := exists u : Trk do Releases(u, mf, mt, vf, vt) end;
  n4 := s3;
  n3 := s2;
  n2 := s1;
  ClearStage(n1);
  ClearStage(n0);
  if freed then
    if n4.valid then
      n4.freed := true;
    end;
    if n3.valid then
      n3.freed := true;
    end;
  end;

  if s3.valid then
    DecideStage(n4, vw);
  end;
  if s1.valid then
    ReadStage(n2, mf, mt, vf, vt, freed, next);
  end;
  if vf then
    Complete(vt, MainEnds(vt, mf, mt), true);
  end;
  if mf & !(vf & vt = mt) then
    Complete(mt, true, false);
  end;
  if s4.valid then
    WriteStage(s4, freed);
  end;
  if s1.valid then
    trk[n2.trk] := next;
  end;

  -- set interlock: every lookup reads what the previous one wrote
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

  s4 := n4;
  s3 := n3;
  s2 := n2;
  s1 := n1;
  s0 := n0;
end;

-- INPUTS OF ONE CYCLE
-- A cycle takes at most one port request, one main-flow completion and
-- one victim completion. The woken request picked by s0 and the victim
-- way are free choices.
function EventOk(mf : boolean; mt : Trk; vf : boolean; vt : Trk) : boolean;
begin
  return (!mf | (trk[mt].st = T_RUN & !trk[mt].maindone))
         & (!vf | (trk[vt].st = T_RUN & trk[vt].vic));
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

ruleset mf : boolean; mt : Trk; vf : boolean; vt : Trk; vw : Way; wk : Trk do
  rule "cycle"
    EventOk(mf, mt, vf, vt) & WayOk(vw) & WokenOk(wk)
  ==>
  var
    l : Line;
  begin
    Cycle(false, l, K_READ, mf, mt, vf, vt, vw, wk);
  end;

  ruleset l : Line; k : Kind do
    rule "cycle with a port request"
      EventOk(mf, mt, vf, vt) & WayOk(vw) & WokenOk(wk) & ArriveOk()
    ==>
    begin
      Cycle(true, l, k, mf, mt, vf, vt, vw, wk);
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
  for t : Trk do
    undefine trk[t];
    trk[t].st := T_FREE;
  end;
  for w : Way do
    undefine ways[w];
    ways[w].valid := false;
  end;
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

invariant "one lookup per set in s1 to s4"
  (s1.valid -> !(s2.valid | s3.valid | s4.valid))
  & (s2.valid -> !(s3.valid | s4.valid))
  & (s3.valid -> !s4.valid);

invariant "a sleeping request has a predecessor"
  forall t : Trk do
    trk[t].st = T_SLEEP ->
      (Allocated(trk[t].link)
       & (trk[t].linkvic -> VictimOf(trk[t].link, trk[t].line))
       & (!trk[t].linkvic -> trk[trk[t].link].line = trk[t].line))
  end;

invariant "a replaying request has a tracker to wait for"
  forall t : Trk do
    trk[t].st = T_REPLAY ->
      exists u : Trk do u != t & Allocated(u) & trk[u].st != T_REPLAY end
  end;

invariant "a victim line is not in the filter"
  forall t : Trk do
    (trk[t].st = T_RUN & trk[t].vic)
      -> forall w : Way do !(ways[w].valid & ways[w].line = trk[t].vline) end
  end;

-- COVERAGE
cover "two requests sleep on one line"
  exists t : Trk do
    exists u : Trk do
      t != u & trk[t].st = T_SLEEP & trk[u].st = T_SLEEP
      & trk[t].line = trk[u].line
    end
  end;

cover "a request sleeps on a victim chain"
  exists t : Trk do trk[t].st = T_SLEEP & trk[t].linkvic end;

cover "a tail that leaves in the link cycle wakes the request directly"
  s2.valid & s2.camhit & trk[s2.trk].st = T_WOKEN;

cover "all ways locked and the request replays"
  exists t : Trk do trk[t].st = T_REPLAY end;

cover "a replay sees a release after its lock sample"
  s4.valid & s4.dec = D_REPLAY & s4.freed;

cover "a victim is taken while another line of the set has a chain"
  exists t : Trk do
    trk[t].st = T_RUN & trk[t].vic
    & exists u : Trk do trk[u].st = T_SLEEP & !trk[u].linkvic end
  end;

liveness "every request completes"
  forall t : Trk do trk[t].st = T_FREE end;
