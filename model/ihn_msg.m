-- SIZES
const
  NUM_CPORTS : 3;         -- ports 0 and 1 MESI, port 2 MEI
  MEI_PORT   : 2;
  IO_SRC     : 3;         -- the I/O writer follows the caching ports
  NUM_ADDR   : 2;         -- both lines map to the one filter way
  NUM_TRK    : 2;

type
  Port : 0..NUM_CPORTS-1;
  Src  : 0..NUM_CPORTS;
  Addr : scalarset(NUM_ADDR);
  Trk  : scalarset(NUM_TRK);
  Val  : boolean;         -- true while the copy holds the last written value

  CacheState : enum { C_I, C_S, C_E, C_M };
  HomeState  : enum { H_I, H_S, H_UC, H_UD };
  Op         : enum { OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE,
                      OP_WRITE_BACK, OP_EVICT, OP_WRITE_FULL };
  SnpOp      : enum { SNP_SHARED, SNP_CLEAN, SNP_UNIQUE, SNP_INVALID };
  ReqPhase   : enum { Q_IDLE, Q_SENT, Q_HOME, Q_RETRIED };

  -- CLUSTER SIDE
  Line : record
    st     : CacheState;
    val    : Val;
    op     : Op;              -- outstanding request
    ph     : ReqPhase;
    wbline : boolean;         -- write-back buffer still answers for the line
    wbval  : Val;
    cancel : boolean;
  end;

  IoWriter : record
    ph   : ReqPhase;
    addr : Addr;
  end;

  SnpMsg : record
    valid : boolean;
    op    : SnpOp;
    addr  : Addr;
  end;

  -- HOME SIDE
  Presence : array [Port] of boolean;

  Entry : record
    valid : boolean;
    addr  : Addr;
    st    : HomeState;
    pres  : Presence;
  end;

  VicPhase : enum { V_NONE, V_WAIT, V_SNOOP };

  Tracker : record
    busy     : boolean;
    src      : Src;
    op       : Op;
    addr     : Addr;
    done     : boolean;       -- requester answered, write done
    grant    : HomeState;
    dataless : boolean;
    ns       : Presence;      -- snoop responses outstanding
    bufv     : boolean;       -- line buffer
    bufval   : Val;
    bufdirty : boolean;
    rd       : boolean;       -- read buffer
    rdval    : Val;
    vic      : VicPhase;
    vaddr    : Addr;
    vst      : HomeState;
    vpres    : Presence;
  end;

var
  nonalloc : boolean;         -- MEI shared-read policy

  cl       : array [Port] of array [Addr] of Line;
  io       : IoWriter;

  snp      : array [Port] of array [Trk] of SnpMsg;
  comp     : array [Port] of array [Addr] of boolean;

  entry    : Entry;
  lost     : boolean;
  trk      : array [Trk] of Tracker;
  retried  : array [Port] of boolean;
  mem      : array [Addr] of Val;

-- PORT TABLE
function IsMei(p : Port) : boolean;
begin
  return p = MEI_PORT;
end;

function CanHoldS(p : Port) : boolean;
begin
  return p != MEI_PORT;
end;

-- port 0 drops clean lines silently, ports 1 and 2 send evicts
function Silent(p : Port) : boolean;
begin
  return p = 0;
end;

function MapSnoop(p : Port; k : SnpOp) : SnpOp;
begin
  if IsMei(p) & k = SNP_SHARED then
    return SNP_UNIQUE;
  end;
  return k;
end;

-- HELPERS
function SnoopsDone(t : Trk) : boolean;
begin
  return forall p : Port do !trk[t].ns[p] end;
end;

function Idle(p : Port) : boolean;
begin
  return forall b : Addr do cl[p][b].ph = Q_IDLE end;
end;

-- each cluster cache has one line
function Empty(p : Port) : boolean;
begin
  return forall b : Addr do cl[p][b].st = C_I end;
end;

-- a free tracker is reserved for each retried port
function TrackerFree() : boolean;
var
  free  : 0..NUM_TRK;
  owed  : 0..NUM_CPORTS;
begin
  free := 0;
  owed := 0;
  for t : Trk do
    if !trk[t].busy then
      free := free + 1;
    end;
  end;
  for p : Port do
    if retried[p] then
      owed := owed + 1;
    end;
  end;
  return free > owed;
end;

function AnyFree() : boolean;
begin
  return exists t : Trk do !trk[t].busy end;
end;

function DataAddr(t : Trk) : Addr;
begin
  if trk[t].vic = V_SNOOP then
    return trk[t].vaddr;
  end;
  return trk[t].addr;
end;

-- PENDING LINES AND LOCKED WAYS
-- The CAM holds the line and the victim line of every tracker.
function LinePending(a : Addr) : boolean;
begin
  return exists u : Trk do
    trk[u].busy
    & (trk[u].addr = a | (trk[u].vic != V_NONE & trk[u].vaddr = a))
  end;
end;

-- the entry's way is locked while its line belongs to a tracker
function WayLocked(a : Addr) : boolean;
begin
  return entry.valid & entry.addr != a
    & exists u : Trk do trk[u].busy & trk[u].addr = entry.addr end;
end;

-- the lookup allocates: a miss of a caching read or upgrade, but for the
-- non-allocating read in a lost set
function NeedsWay(s : Src; op : Op; a : Addr) : boolean;
begin
  return !(entry.valid & entry.addr = a)
    & (op = OP_READ_SHARED | op = OP_READ_UNIQUE | op = OP_CLEAN_UNIQUE)
    & !(op = OP_READ_SHARED & lost & s = MEI_PORT & nonalloc);
end;

-- A request that finds a tracker but a pending line, or that needs the
-- locked way, is held at its port, and so is a credit grant to such a
-- request. The sleep in a wait chain and the all-locked replay are in the
-- pipeline model.
function Blocked(s : Src; op : Op; a : Addr) : boolean;
begin
  return LinePending(a) | (NeedsWay(s, op, a) & WayLocked(a));
end;

-- DATA FRESHNESS
-- A write marks every other copy of the line stale, wherever it is.
procedure Written(a : Addr);
begin
  mem[a] := false;
  for p : Port do
    if cl[p][a].st != C_I then
      cl[p][a].val := false;
    end;
    if cl[p][a].ph != Q_IDLE then
      if cl[p][a].op = OP_WRITE_BACK then
        cl[p][a].wbval := false;
      end;
    end;
  end;
  for t : Trk do
    if trk[t].busy then
      if trk[t].bufv then
        if DataAddr(t) = a then
          trk[t].bufval := false;
        end;
      end;
      if trk[t].rd then
        if trk[t].addr = a then
          trk[t].rdval := false;
        end;
      end;
    end;
  end;
end;

-- PORT RECEIVERS CALLED BY THE HOME
-- Nothing else can reach a line while it is pending, so a grant, its
-- comp-ack, a go-ahead and its write data each take one step.
procedure PortGrantData(p : Port; a : Addr; g : HomeState; v : Val);
begin
  alias c : cl[p][a] do
    if c.ph != Q_HOME then
      error "grant data without a request at the home";
    end;
    if c.op = OP_READ_SHARED | c.op = OP_READ_UNIQUE then
      if c.st != C_I then
        error "read grant to a valid line";
      end;
    elsif c.op != OP_CLEAN_UNIQUE then
      error "grant data for a write-back or evict";
    end;

    -- a data-only grant is a snapshot taken when the data was read
    if g != H_I & !v then
      error "read returned a stale value";
    end;

    if g = H_S then
      if IsMei(p) then
        error "shared grant to a port that cannot hold S";
      end;
      c.st := C_S;
      c.val := v;
    elsif g = H_UC then
      c.st := C_E;
      c.val := v;
    elsif g = H_I then
      if !IsMei(p) | c.op != OP_READ_SHARED | !nonalloc then
        error "data-only grant outside the non-allocating policy";
      end;
      c.st := C_I;
      undefine c.val;
    else
      error "dirty grant";
    end;
    undefine c.op;
    c.ph := Q_IDLE;
  end;
end;

procedure PortGrant(p : Port; a : Addr);
begin
  alias c : cl[p][a] do
    if c.ph != Q_HOME | c.op != OP_CLEAN_UNIQUE then
      error "dataless grant without an upgrade";
    end;
    if c.st != C_S then
      error "dataless grant to a port that lost its copy";
    end;
    c.st := C_E;
    undefine c.op;
    c.ph := Q_IDLE;
  end;
end;

procedure PortWriteData(p : Port; a : Addr);
begin
  alias c : cl[p][a] do
    if c.ph != Q_HOME | c.op != OP_WRITE_BACK then
      error "go-ahead without a write-back";
    end;

    -- memory is written iff the write-back was not cancelled
    if !c.cancel then
      if !c.wbval then
        error "write-back without cancel carries a stale value";
      end;
      mem[a] := c.wbval;
    end;

    -- the buffer stops answering snoops once its data has left
    c.wbline := false;
    comp[p][a] := true;
  end;
end;

procedure PortEvictDone(p : Port; a : Addr);
begin
  alias c : cl[p][a] do
    if c.ph != Q_HOME | c.op != OP_EVICT then
      error "completion without an evict";
    end;
    undefine c.op;
    c.ph := Q_IDLE;
  end;
end;

-- HOME ACTIONS
procedure Snoop(t : Trk; p : Port; k : SnpOp; a : Addr);
begin
  assert !snp[p][t].valid & !trk[t].ns[p] "two snoops of one tracker to one port";
  snp[p][t].valid := true;
  snp[p][t].op := MapSnoop(p, k);
  snp[p][t].addr := a;
  trk[t].ns[p] := true;
end;

procedure MemRead(t : Trk);
begin
  assert !trk[t].rd "second memory read";
  trk[t].rd := true;
  trk[t].rdval := mem[trk[t].addr];
  if !trk[t].rdval then
    error "memory read returned a stale value";
  end;
end;

procedure DropBuffer(t : Trk);
begin
  trk[t].bufv := false;
  undefine trk[t].bufval;
  undefine trk[t].bufdirty;
end;

procedure SendData(t : Trk; v : Val);
begin
  PortGrantData(trk[t].src, trk[t].addr, trk[t].grant, v);
  trk[t].done := true;
end;

procedure LaunchVictim(t : Trk);
begin
  for p : Port do
    if trk[t].vpres[p] then
      if trk[t].vst = H_S then
        Snoop(t, p, SNP_INVALID, trk[t].vaddr);
      else
        Snoop(t, p, SNP_UNIQUE, trk[t].vaddr);
      end;
    end;
  end;
  trk[t].vic := V_SNOOP;
end;

procedure VictimProgress(t : Trk);
begin
  if trk[t].vic = V_SNOOP & SnoopsDone(t) then
    if trk[t].bufv & trk[t].bufdirty then
      mem[trk[t].vaddr] := trk[t].bufval;
    end;
    DropBuffer(t);
    trk[t].vic := V_NONE;
    undefine trk[t].vaddr;
    undefine trk[t].vst;
    undefine trk[t].vpres;
  end;
end;

-- TRACKER PROGRESS
procedure Step(t : Trk);
begin
  VictimProgress(t);

  -- main line after its snoops; victim snoops never overlap them
  if !trk[t].done & (trk[t].vic = V_SNOOP | SnoopsDone(t)) then
    if trk[t].op = OP_WRITE_FULL then
      DropBuffer(t);
      Written(trk[t].addr);
      mem[trk[t].addr] := true;
      undefine io;
      io.ph := Q_IDLE;
      trk[t].done := true;
    elsif trk[t].dataless then
      PortGrant(trk[t].src, trk[t].addr);
      trk[t].done := true;
    elsif trk[t].bufv & trk[t].vic != V_SNOOP then
      if trk[t].rd then
        error "snoop data where memory was read in parallel";
      end;
      if trk[t].bufdirty then
        mem[trk[t].addr] := trk[t].bufval;
      end;
      SendData(t, trk[t].bufval);
      DropBuffer(t);
    else
      if !trk[t].rd then
        MemRead(t);
      end;
      SendData(t, trk[t].rdval);
    end;
  end;

  -- a lost-set broadcast drains the line buffer before its victim
  if trk[t].vic = V_WAIT & trk[t].done then
    LaunchVictim(t);
    VictimProgress(t);
  end;

  if trk[t].done & trk[t].vic = V_NONE then
    undefine trk[t];
    trk[t].busy := false;
  end;
end;

-- LOOKUP AND DECIDE
-- The single filter write. The old entry becomes the victim.
procedure Install(t : Trk; st : HomeState; pres : Presence; drain : boolean);
begin
  if entry.valid then
    assert entry.addr != trk[t].addr "install over a hit";
    trk[t].vaddr := entry.addr;
    trk[t].vst := entry.st;
    trk[t].vpres := entry.pres;
    if drain then
      trk[t].vic := V_WAIT;
    else
      LaunchVictim(t);
    end;
  end;
  entry.valid := true;
  entry.addr := trk[t].addr;
  entry.st := st;
  entry.pres := pres;
end;

procedure SnoopAll(t : Trk; h : Presence; k : SnpOp);
begin
  for p : Port do
    if h[p] then
      Snoop(t, p, k, trk[t].addr);
    end;
  end;
end;

procedure OnlyPresent(var pres : Presence; r : Port);
begin
  for p : Port do
    pres[p] := (p = r);
  end;
end;

procedure ClearEntry();
begin
  undefine entry;
  entry.valid := false;
end;

procedure RemovePresence(r : Port);
begin
  if entry.st = H_S then
    entry.pres[r] := false;
  end;
  if entry.st != H_S | (forall p : Port do !entry.pres[p] end) then
    ClearEntry();
  end;
end;

-- write an entry naming r only, over a hit or as an allocation
procedure WriteOwn(t : Trk; hit : boolean; st : HomeState; r : Port; drain : boolean);
var
  pres : Presence;
begin
  OnlyPresent(pres, r);
  if hit then
    entry.st := st;
    entry.pres := pres;
  else
    Install(t, st, pres, drain);
  end;
end;

-- Lookup kinds: none (a miss in a set that is not lost, or no other
-- holder), shared, owned, and lost (a miss in a lost set, where every
-- other port may hold the line dirty).
procedure Lookup(t : Trk);
var
  a      : Addr;
  r      : Src;
  hit    : boolean;
  h      : Presence;
  none   : boolean;
  shared : boolean;
  owned  : boolean;
  miss   : boolean;
  op     : Op;
  pres   : Presence;
begin
  a := trk[t].addr;
  r := trk[t].src;
  op := trk[t].op;
  hit := entry.valid & entry.addr = a;
  miss := !hit & lost;
  for p : Port do
    if miss then
      h[p] := p != r;
    else
      h[p] := hit & entry.pres[p] & p != r;
    end;
  end;
  none := !miss & !(exists p : Port do h[p] end);
  shared := !none & !miss & entry.st = H_S;
  owned := !none & !miss & entry.st != H_S;

  if op = OP_WRITE_BACK | op = OP_EVICT then
    if hit then
      if entry.pres[r] then
        RemovePresence(r);
      end;
    end;
    if op = OP_WRITE_BACK then
      PortWriteData(r, a);
    else
      PortEvictDone(r, a);
    end;
    trk[t].done := true;

  elsif op = OP_WRITE_FULL then
    SnoopAll(t, h, SNP_INVALID);
    if hit then
      ClearEntry();
    end;

  elsif op = OP_CLEAN_UNIQUE & !lost & hit & entry.st = H_S
        & entry.pres[r] then
    SnoopAll(t, h, SNP_INVALID);
    WriteOwn(t, true, H_UD, r, false);
    trk[t].grant := H_UC;
    trk[t].dataless := true;

  elsif op = OP_CLEAN_UNIQUE & lost then
    -- every upgrade in a lost set snoops every other port, hit or miss
    for p : Port do h[p] := p != r; end;
    SnoopAll(t, h, SNP_UNIQUE);
    WriteOwn(t, hit, H_UD, r, true);
    trk[t].grant := H_UC;

  elsif op = OP_READ_SHARED then
    if none then
      MemRead(t);
      trk[t].grant := H_UC;
      WriteOwn(t, hit, H_UC, r, false);
    elsif shared & CanHoldS(r) then
      MemRead(t);
      trk[t].grant := H_S;
      entry.pres[r] := true;
    elsif shared & !nonalloc then
      SnoopAll(t, h, SNP_INVALID);
      MemRead(t);
      trk[t].grant := H_UC;
      WriteOwn(t, true, H_UC, r, false);
    elsif shared then
      MemRead(t);
      trk[t].grant := H_I;
    elsif CanHoldS(r) then
      SnoopAll(t, h, SNP_SHARED);
      trk[t].grant := H_S;
      if owned then
        for p : Port do
          entry.pres[p] := p = r | (h[p] & CanHoldS(p));
        end;
        entry.st := H_S;
      else
        for p : Port do pres[p] := true; end;
        Install(t, H_S, pres, true);
      end;
    elsif !nonalloc then
      SnoopAll(t, h, SNP_UNIQUE);
      trk[t].grant := H_UC;
      WriteOwn(t, hit, H_UD, r, true);
    else
      SnoopAll(t, h, SNP_CLEAN);
      trk[t].grant := H_I;
    end;

  else
    -- read unique, and upgrades that run as read unique
    trk[t].grant := H_UC;
    if none then
      MemRead(t);
      WriteOwn(t, hit, H_UD, r, false);
    elsif shared then
      SnoopAll(t, h, SNP_INVALID);
      MemRead(t);
      WriteOwn(t, true, H_UD, r, false);
    else
      SnoopAll(t, h, SNP_UNIQUE);
      WriteOwn(t, hit, H_UD, r, true);
    end;
  end;
end;

-- ALLOCATION AND RETRY
-- A request that finds no tracker stays with its port until a credit. Free
-- trackers hold no state, so the first one found stands for any of them.
procedure Accept(s : Src; op : Op; a : Addr; granted : boolean);
var
  found : boolean;
  t     : Trk;
begin
  if granted | TrackerFree() then
    found := false;
    for u : Trk do
      if !found & !trk[u].busy then
        t := u;
        found := true;
      end;
    end;
    assert found "granted request without a tracker";
    undefine trk[t];
    trk[t].busy := true;
    trk[t].src := s;
    trk[t].op := op;
    trk[t].addr := a;
    trk[t].done := false;
    trk[t].dataless := false;
    for p : Port do trk[t].ns[p] := false; end;
    trk[t].bufv := false;
    trk[t].rd := false;
    trk[t].vic := V_NONE;
    Lookup(t);
    Step(t);
  else
    assert s != IO_SRC "retry of the I/O bridge";
    assert !retried[s] "second retry of one port";
    cl[s][a].ph := Q_RETRIED;
    retried[s] := true;
  end;
end;

-- PORT RULES
ruleset p : Port; a : Addr do

  -- a read from an empty cache changes nothing at its port while it
  -- travels, so it reaches the home in the step it is sent
  rule "port reads shared"
    Idle(p) & Empty(p) & (!TrackerFree() | !Blocked(p, OP_READ_SHARED, a))
  ==>
  begin
    cl[p][a].op := OP_READ_SHARED;
    cl[p][a].ph := Q_HOME;
    Accept(p, OP_READ_SHARED, a, false);
  end;

  rule "port reads unique"
    Idle(p) & Empty(p) & (!TrackerFree() | !Blocked(p, OP_READ_UNIQUE, a))
  ==>
  begin
    cl[p][a].op := OP_READ_UNIQUE;
    cl[p][a].ph := Q_HOME;
    Accept(p, OP_READ_UNIQUE, a, false);
  end;

  rule "port upgrades"
    Idle(p) & cl[p][a].st = C_S
  ==>
  begin
    cl[p][a].op := OP_CLEAN_UNIQUE;
    cl[p][a].ph := Q_SENT;
  end;

  rule "port evicts a clean line"
    Idle(p) & (cl[p][a].st = C_S | cl[p][a].st = C_E)
  ==>
  begin
    cl[p][a].st := C_I;
    undefine cl[p][a].val;
    if !Silent(p) then
      cl[p][a].op := OP_EVICT;
      cl[p][a].ph := Q_SENT;
    end;
  end;

  rule "port writes back"
    Idle(p) & cl[p][a].st = C_M
  ==>
  begin
    cl[p][a].wbline := true;
    cl[p][a].wbval := cl[p][a].val;
    cl[p][a].cancel := false;
    cl[p][a].st := C_I;
    undefine cl[p][a].val;
    cl[p][a].op := OP_WRITE_BACK;
    cl[p][a].ph := Q_SENT;
  end;

  rule "port stores"
    cl[p][a].st = C_E
  ==>
  begin
    Written(a);
    cl[p][a].st := C_M;
    cl[p][a].val := true;
  end;

  rule "home takes port request"
    cl[p][a].ph = Q_SENT & (!TrackerFree() | !Blocked(p, cl[p][a].op, a))
  ==>
  begin
    cl[p][a].ph := Q_HOME;
    Accept(p, cl[p][a].op, a, false);
  end;

  -- The credit, the re-sent request and its acceptance are one step. The
  -- port does nothing with a credit but re-send, and the reserved tracker
  -- takes the request unconditionally.
  rule "home grants a credit"
    retried[p] & cl[p][a].ph = Q_RETRIED & AnyFree()
    & !Blocked(p, cl[p][a].op, a)
  ==>
  begin
    retried[p] := false;
    cl[p][a].ph := Q_HOME;
    Accept(p, cl[p][a].op, a, true);
  end;

  rule "port takes write-back completion"
    comp[p][a]
  ==>
  begin
    alias c : cl[p][a] do
      if c.ph != Q_HOME | c.op != OP_WRITE_BACK then
        error "completion without a write-back";
      end;
      undefine c.op;
      undefine c.wbline;
      undefine c.wbval;
      undefine c.cancel;
      c.ph := Q_IDLE;
      comp[p][a] := false;
    end;
  end;

end;

-- SNOOP ANSWERS
ruleset p : Port; t : Trk do
  rule "port answers snoop"
    snp[p][t].valid
  ==>
  var
    a     : Addr;
    k     : SnpOp;
    data  : boolean;
    dirty : boolean;
    v     : Val;
  begin
    a := snp[p][t].addr;
    k := snp[p][t].op;
    data := false;
    dirty := false;
    alias c : cl[p][a] do
      if c.ph != Q_IDLE & c.op = OP_WRITE_BACK & c.wbline then
        -- answered from the write-back buffer, which cancels the write-back
        if k != SNP_INVALID then
          if !c.wbval then
            error "write-back buffer answered a snoop with a stale value";
          end;
          data := true;
          dirty := true;
          v := c.wbval;
        end;
        c.wbline := false;
        c.cancel := true;
      elsif c.st = C_S then
        if IsMei(p) then
          error "MEI port in S";
        end;
        if k = SNP_UNIQUE | k = SNP_INVALID then
          c.st := C_I;
          undefine c.val;
        end;
      elsif c.st = C_E | c.st = C_M then
        -- SNP_INVALID discards the data
        data := k != SNP_INVALID;
        dirty := (c.st = C_M);
        v := c.val;
        if k = SNP_SHARED then
          c.st := C_S;
        elsif k = SNP_CLEAN then
          c.st := C_E;
        else
          c.st := C_I;
          undefine c.val;
        end;
      end;
    end;
    undefine snp[p][t];
    snp[p][t].valid := false;

    -- the home sinks the response and its data in the step they are sent
    if !trk[t].busy | !trk[t].ns[p] then
      error "unexpected snoop response";
    end;
    trk[t].ns[p] := false;
    if data then
      if trk[t].bufv then
        error "two data transfers into one line buffer";
      end;
      trk[t].bufv := true;
      trk[t].bufval := v;
      trk[t].bufdirty := dirty;
    end;
    Step(t);
  end;
end;

-- I/O WRITER
-- The bridge retries inside the block, and a request that waits there is
-- seen nowhere, so the write is issued when a tracker can take it.
ruleset a : Addr do
  rule "I/O writes a full line"
    io.ph = Q_IDLE & TrackerFree() & !Blocked(IO_SRC, OP_WRITE_FULL, a)
  ==>
  begin
    io.ph := Q_HOME;
    io.addr := a;
    Accept(IO_SRC, OP_WRITE_FULL, a, false);
  end;
end;

-- an uncorrectable error drops the entry and sets the sticky flag
rule "set is lost"
  !lost
==>
begin
  lost := true;
  ClearEntry();
end;

-- START
ruleset na : boolean do
  startstate "reset"
  begin
    nonalloc := na;
    for p : Port do
      for a : Addr do
        undefine cl[p][a];
        cl[p][a].st := C_I;
        cl[p][a].ph := Q_IDLE;
        comp[p][a] := false;
      end;
      for t : Trk do
        undefine snp[p][t];
        snp[p][t].valid := false;
      end;
      retried[p] := false;
    end;
    undefine io;
    io.ph := Q_IDLE;
    ClearEntry();
    lost := false;
    for t : Trk do
      undefine trk[t];
      trk[t].busy := false;
    end;
    for a : Addr do
      mem[a] := true;
    end;
  end;
end;

-- INVARIANTS
invariant "one writer or many readers"
  forall a : Addr do
    forall p : Port do
      (cl[p][a].st = C_E | cl[p][a].st = C_M) ->
        forall q : Port do q = p | cl[q][a].st = C_I end
    end
  end;

invariant "every valid copy holds the last written value"
  forall a : Addr do
    forall p : Port do
      cl[p][a].st != C_I -> cl[p][a].val
    end
  end;

-- a pending full-line write may discard the dirty copy it replaces
invariant "memory is stale only while a dirty copy exists"
  forall a : Addr do
    !mem[a] ->
      ((exists p : Port do
          (cl[p][a].st = C_M & cl[p][a].val)
          | (cl[p][a].ph != Q_IDLE & cl[p][a].op = OP_WRITE_BACK
             & cl[p][a].wbline & cl[p][a].wbval)
        end)
       | (exists t : Trk do
            (trk[t].busy & trk[t].bufv & trk[t].bufdirty & trk[t].bufval
             & DataAddr(t) = a)
            | (trk[t].busy & trk[t].op = OP_WRITE_FULL
               & trk[t].addr = a)
          end))
  end;

invariant "every valid copy is present in the filter"
  forall a : Addr do
    forall p : Port do
      cl[p][a].st != C_I ->
        (lost
         | (entry.valid & entry.addr = a & entry.pres[p])
         | (exists t : Trk do
              trk[t].busy
              & ((trk[t].addr = a & trk[t].vic != V_SNOOP & trk[t].ns[p])
                 | (trk[t].vic = V_WAIT & trk[t].vaddr = a & trk[t].vpres[p])
                 | (trk[t].vic = V_SNOOP & trk[t].vaddr = a & trk[t].ns[p]))
            end))
    end
  end;

invariant "owner entries name one port"
  entry.valid ->
    (entry.st != H_I
     & (entry.st = H_S
        | (forall p : Port do
             forall q : Port do (entry.pres[p] & entry.pres[q]) -> p = q end
           end))
     & exists p : Port do entry.pres[p] end);

invariant "every outstanding request is accounted for"
  forall p : Port do
    forall a : Addr do
      (cl[p][a].ph = Q_HOME ->
         (comp[p][a]
          | exists t : Trk do trk[t].busy & trk[t].src = p & trk[t].addr = a end))
      & (cl[p][a].ph = Q_RETRIED -> retried[p])
    end
  end;

-- With two trackers a stuck transaction no longer stops the other line, so
-- deadlock detection alone would miss it.
liveness "every transaction can finish"
  forall t : Trk do !trk[t].busy end;

-- COVERAGE
cover "a request is retried and later served on a credit"
  exists p : Port do exists a : Addr do cl[p][a].ph = Q_RETRIED end end;

cover "a write-back crosses a snoop and is cancelled"
  exists p : Port do
    exists a : Addr do
      cl[p][a].ph != Q_IDLE & cl[p][a].op = OP_WRITE_BACK & cl[p][a].cancel
    end
  end;

cover "an upgrade has lost its copy before its lookup"
  exists p : Port do
    exists a : Addr do
      cl[p][a].ph = Q_SENT & cl[p][a].op = OP_CLEAN_UNIQUE & cl[p][a].st = C_I
    end
  end;

cover "a dirty MEI line is back-invalidated while a request to it waits"
  exists t : Trk do
    trk[t].busy & trk[t].vic = V_SNOOP
    & cl[MEI_PORT][trk[t].vaddr].st = C_M
    & exists p : Port do
        cl[p][trk[t].vaddr].ph = Q_SENT | cl[p][trk[t].vaddr].ph = Q_RETRIED
      end
  end;

cover "a dirty line is left untracked by a lost set"
  lost & exists p : Port do
    exists a : Addr do
      cl[p][a].st = C_M & !(entry.valid & entry.addr = a)
    end
  end;

cover "a lost-set broadcast holds its victim until the buffer drains"
  exists t : Trk do trk[t].busy & trk[t].vic = V_WAIT end;

cover "a non-allocating read snoops the owner"
  nonalloc & exists t : Trk do
    trk[t].busy & trk[t].op = OP_READ_SHARED
    & trk[t].grant = H_I & exists p : Port do trk[t].ns[p] end
  end;

cover "an I/O write meets a dirty owner"
  exists t : Trk do
    trk[t].busy & trk[t].op = OP_WRITE_FULL
    & exists p : Port do trk[t].ns[p] & cl[p][trk[t].addr].st = C_M end
  end;

cover "two transactions to different lines run at once"
  exists t : Trk do
    exists u : Trk do
      t != u & trk[t].busy & trk[u].busy
      & trk[t].addr != trk[u].addr
    end
  end;

cover "a request waits on a pending line"
  exists p : Port do
    exists a : Addr do cl[p][a].ph = Q_SENT & LinePending(a) end
  end;

cover "a request waits for a locked way"
  exists p : Port do
    exists a : Addr do
      cl[p][a].ph = Q_SENT & !LinePending(a)
      & NeedsWay(p, cl[p][a].op, a) & WayLocked(a)
    end
  end;
