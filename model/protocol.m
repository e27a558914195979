-- Request, MSHR, fill and write-back protocol of the slice at its smallest colliding size.

-- SIZES
const
  NLINE: 2;     -- both lines map to the one set
  NREQ: 2;      -- request table entries (also the B slots)
  NMSHR: 2;
  NWB: 2;       -- write-back entries
  NRESV: 1;     -- at most this many entries held as fill reservations
  NPOOL: 1;     -- eviction pool (NWB - NRESV)
  NID: 2;
  NHALF: 2;     -- a line holds two independently written halves

type
  LineT: scalarset(NLINE);
  ReqIx: 1..NREQ;
  MshrIx: scalarset(NMSHR);
  WbIx: scalarset(NWB);
  Rank: 0..NWB-1;
  IdT: scalarset(NID);
  HalfT: 0..NHALF-1;
  Data: array [HalfT] of boolean;  -- per half, equal to the last write
  PosT: 0..NREQ-1;

  KindT: enum { RD, FW, PW };
  ReqSt: enum { Q_FREE, Q_WAIT, Q_TARGET, Q_RQ, Q_MERGE, Q_WTGT, Q_DONE };

  Req: record
    st: ReqSt;
    kind: KindT;
    id: IdT;
    line: LineT;
    half: HalfT;      -- partial writes
    d: Data;          -- write data, merged line or read answer
    m: MshrIx;        -- MSHR of a target
    rpos: PosT;       -- place in the R return order
    err: boolean;
  end;

  MshrSt: enum { M_FREE, M_RESV_WAIT, M_RESV, M_AR, M_FILLED, M_DRAIN };

  Mshr: record
    st: MshrSt;
    line: LineT;
    resv: boolean;    -- holds an unused fill reservation
    d: Data;          -- fill buffer
    err: boolean;
  end;

  WbSt: enum { WB_FREE, WB_WAIT, WB_SENT };

  Wb: record
    st: WbSt;
    line: LineT;
    d: Data;
    pool: boolean;    -- taken from the pool, not from a reservation
    rank: Rank;       -- allocation order, 0 oldest
  end;

  Way: record
    valid: boolean;
    line: LineT;
    dirty: boolean;
    d: Data;
  end;

  MemWSt: enum { MW_IDLE, MW_GOT, MW_WRITTEN };

  MemW: record
    st: MemWSt;
    line: LineT;
    d: Data;
  end;

  MemR: record
    busy: boolean;
    line: LineT;
  end;

var
  req: array [ReqIx] of Req;     -- index order is age order
  mshr: array [MshrIx] of Mshr;
  wb: array [WbIx] of Wb;
  way: Way;
  mem: array [LineT] of Data;
  ar_out: array [MshrIx] of MemR;
  aw_out: array [WbIx] of MemW;

-- HELPERS
function is_write(k: KindT): boolean;
begin
  return k = FW | k = PW;
end;

function hit(l: LineT): boolean;
begin
  return way.valid & way.line = l;
end;

function owner(l: LineT): boolean;
begin
  return exists k: MshrIx do
    mshr[k].st != M_FREE & mshr[k].st != M_DRAIN & mshr[k].line = l
  end;
end;

function owner_ix(l: LineT): MshrIx;
begin
  for k: MshrIx do
    if mshr[k].st != M_FREE & mshr[k].st != M_DRAIN & mshr[k].line = l then
      return k;
    end;
  end;
  error "no owner";
end;

function free_mshr(): boolean;
begin
  return exists k: MshrIx do mshr[k].st = M_FREE end;
end;

function resv_used(): 0..NWB + NMSHR;
var n: 0..NWB + NMSHR;
begin
  n := 0;
  for k: MshrIx do
    if mshr[k].st != M_FREE & mshr[k].resv then n := n + 1; end;
  end;
  for e: WbIx do
    if wb[e].st != WB_FREE & !wb[e].pool then n := n + 1; end;
  end;
  return n;
end;

function pool_used(): 0..NWB;
var n: 0..NWB;
begin
  n := 0;
  for e: WbIx do
    if wb[e].st != WB_FREE & wb[e].pool then n := n + 1; end;
  end;
  return n;
end;

function wb_count(): 0..NWB;
var n: 0..NWB;
begin
  n := 0;
  for e: WbIx do
    if wb[e].st != WB_FREE then n := n + 1; end;
  end;
  return n;
end;

function wb_holds(l: LineT): boolean;
begin
  return exists e: WbIx do wb[e].st != WB_FREE & wb[e].line = l end;
end;

function rq_count(): 0..NREQ;
var n: 0..NREQ;
begin
  n := 0;
  for i: ReqIx do
    if req[i].st = Q_RQ then n := n + 1; end;
  end;
  return n;
end;

-- A dirty victim needs a pool slot unless the operation brings its own reservation.
function victim_needs_slot(l: LineT): boolean;
begin
  return way.valid & way.line != l & way.dirty;
end;

-- A write of half h of line l makes every other copy of that half stale.
procedure written(l: LineT; h: HalfT);
begin
  mem[l][h] := false;
  for e: WbIx do
    if wb[e].st != WB_FREE & wb[e].line = l then wb[e].d[h] := false; end;
    if aw_out[e].st != MW_IDLE & aw_out[e].line = l then aw_out[e].d[h] := false; end;
  end;
  for k: MshrIx do
    if (mshr[k].st = M_FILLED | mshr[k].st = M_DRAIN) & mshr[k].line = l then
      mshr[k].d[h] := false;
    end;
  end;
  for i: ReqIx do
    if req[i].st = Q_MERGE & req[i].line = l then req[i].d[h] := false; end;
  end;
  if way.valid & way.line = l then way.d[h] := false; end;
end;

-- ALLOCATION
procedure wb_alloc(l: LineT; d: Data; pool: boolean);
var found: boolean;
begin
  found := false;
  for e: WbIx do
    if !found & wb[e].st = WB_FREE then
      wb[e].st := WB_WAIT;
      wb[e].line := l;
      wb[e].d := d;
      wb[e].pool := pool;
      wb[e].rank := wb_count() - 1;
      found := true;
    end;
  end;
  assert found "write-back buffer overflow";
end;

procedure evict_for(l: LineT; pool: boolean);
begin
  if way.valid & way.line != l then
    if way.dirty then
      wb_alloc(way.line, way.d, pool);
    end;
    undefine way;
    way.valid := false;
  end;
end;

procedure mshr_alloc(l: LineT; var k: MshrIx);
var found: boolean;
begin
  found := false;
  for j: MshrIx do
    if !found & mshr[j].st = M_FREE then
      mshr[j].st := M_RESV_WAIT;
      mshr[j].line := l;
      mshr[j].resv := false;
      mshr[j].err := false;
      k := j;
      found := true;
    end;
  end;
  assert found "no free MSHR";
end;

-- ISSUE RULES
-- The front end dependency rules, evaluated on the request table in age order.
function eligible(i: ReqIx): boolean;
begin
  if req[i].st != Q_WAIT then return false; end;
  for j: ReqIx do
    if j < i & req[j].st != Q_FREE & req[j].id = req[i].id
       & is_write(req[j].kind) = is_write(req[i].kind) then
      if req[j].st = Q_WAIT then return false; end;
      if req[j].kind = RD & req[j].st = Q_TARGET then return false; end;
    end;
    if j < i & req[j].st != Q_FREE & req[j].line = req[i].line then
      if req[i].kind = RD then
        if is_write(req[j].kind)
           & (req[j].st = Q_WAIT | req[j].st = Q_MERGE | req[j].st = Q_WTGT) then
          return false;
        end;
      else
        if req[j].st = Q_WAIT | req[j].st = Q_TARGET
           | req[j].st = Q_MERGE | req[j].st = Q_WTGT then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- Retry conditions. A request that would be replayed is simply not issued, so
-- every retry waits on a state that is re-checked each step.
function can_complete(i: ReqIx): boolean;
var l: LineT;
begin
  l := req[i].line;
  switch req[i].kind
  case RD:
    return hit(l) | owner(l) | free_mshr();
  case FW:
    return !owner(l) & (hit(l) | !victim_needs_slot(l) | pool_used() < NPOOL);
  case PW:
    return !owner(l) & (hit(l) | free_mshr());
  end;
end;

-- UPSTREAM
ruleset k: KindT; id: IdT; l: LineT; h: HalfT do
  rule "accept request"
    req[NREQ].st = Q_FREE
    & (k = PW | h = 0)
  ==>
  var n: ReqIx;
  begin
    n := NREQ;
    while n > 1 & req[n - 1].st = Q_FREE do n := n - 1; end;
    req[n].st := Q_WAIT;
    req[n].kind := k;
    req[n].id := id;
    req[n].line := l;
    req[n].err := false;
    if k = PW then
      req[n].half := h;
    end;
  end;
end;

procedure remove_req(i: ReqIx);
begin
  -- The shift is guarded by index because an empty ranged loop still runs once in rumur.
  for j: ReqIx do
    if j >= i & j < NREQ then
      req[j] := req[j + 1];
    end;
  end;
  undefine req[NREQ];
  req[NREQ].st := Q_FREE;
end;

ruleset i: ReqIx do
  rule "R return"
    req[i].st = Q_RQ & req[i].rpos = 0
  ==>
  begin
    for j: ReqIx do
      assert !(j < i & req[j].st != Q_FREE & req[j].kind = RD & req[j].id = req[i].id)
        "same-ID reads returned out of order";
    end;
    for j: ReqIx do
      if req[j].st = Q_RQ & j != i then
        req[j].rpos := req[j].rpos - 1;
      end;
    end;
    remove_req(i);
  end;

  rule "B return"
    req[i].st = Q_DONE
    & !(exists j: ReqIx do
          j < i & req[j].st != Q_FREE & is_write(req[j].kind) & req[j].id = req[i].id
        end)
  ==>
  begin
    remove_req(i);
  end;
end;

-- TAG PIPELINE OPERATIONS
procedure answer(i: ReqIx; d: Data; err: boolean);
begin
  req[i].st := Q_RQ;
  req[i].rpos := rq_count() - 1;
  req[i].err := err;
  undefine req[i].m;
  if !err then
    assert d[0] & d[1] "read answered with stale data";
  end;
end;

ruleset i: ReqIx do
  rule "LOOKUP"
    eligible(i) & can_complete(i)
  ==>
  var l: LineT;
      k: MshrIx;
      d: Data;
  begin
    l := req[i].line;
    switch req[i].kind
    case RD:
      if hit(l) then
        answer(i, way.d, false);
      elsif owner(l) then
        req[i].st := Q_TARGET;
        req[i].m := owner_ix(l);
      else
        mshr_alloc(l, k);
        req[i].st := Q_TARGET;
        req[i].m := k;
      end;

    case FW:
      if !hit(l) then
        evict_for(l, true);
        way.valid := true;
        way.line := l;
      end;
      written(l, 0);
      written(l, 1);
      way.dirty := true;
      way.d[0] := true;
      way.d[1] := true;
      req[i].st := Q_DONE;

    case PW:
      if hit(l) then
        d := way.d;
        d[req[i].half] := true;
        req[i].d := d;
        req[i].st := Q_MERGE;
      else
        mshr_alloc(l, k);
        req[i].st := Q_WTGT;
        req[i].m := k;
      end;
    end;
  end;

  -- Second pass of a partial write. The line can have been evicted since the LOOKUP.
  rule "COMMIT"
    req[i].st = Q_MERGE
    & (hit(req[i].line) | !victim_needs_slot(req[i].line) | pool_used() < NPOOL)
  ==>
  var l: LineT;
      d: Data;
  begin
    l := req[i].line;
    assert !owner(l) "COMMIT meets an MSHR of its line";
    d := req[i].d;
    assert d[1 - req[i].half] "partial write merged stale data";
    if !hit(l) then
      evict_for(l, true);
      way.valid := true;
      way.line := l;
    end;
    written(l, req[i].half);
    way.dirty := true;
    way.d := d;
    req[i].st := Q_DONE;
    undefine req[i].d;
    undefine req[i].half;
  end;
end;

-- MSHR FILE
ruleset k: MshrIx do
  rule "reserve write-back slot"
    mshr[k].st = M_RESV_WAIT & resv_used() < NRESV
  ==>
  begin
    mshr[k].resv := true;
    mshr[k].st := M_RESV;
  end;

  -- The AR waits while any write-back of the line is in the buffer, checked at issue.
  rule "send AR"
    mshr[k].st = M_RESV & !wb_holds(mshr[k].line)
  ==>
  begin
    assert !ar_out[k].busy "ARID reused while outstanding";
    ar_out[k].busy := true;
    ar_out[k].line := mshr[k].line;
    mshr[k].st := M_AR;
  end;

  rule "answer read target"
    (mshr[k].st = M_FILLED | mshr[k].st = M_DRAIN)
    & exists i: ReqIx do req[i].st = Q_TARGET & req[i].m = k end
  ==>
  begin
    for i: ReqIx do
      if req[i].st = Q_TARGET & req[i].m = k then
        answer(i, mshr[k].d, mshr[k].err);
      end;
    end;
  end;

  rule "INSTALL or RELEASE"
    mshr[k].st = M_FILLED
  ==>
  var l: LineT;
      d: Data;
  begin
    l := mshr[k].line;
    if !mshr[k].err then
      assert !hit(l) "line installed while its MSHR owned it";
      d := mshr[k].d;
      evict_for(l, false);
      way.valid := true;
      way.line := l;
      way.d := d;
      way.dirty := false;
    end;
    for i: ReqIx do
      if req[i].st = Q_WTGT & req[i].m = k then
        if !mshr[k].err then
          written(l, req[i].half);
          way.dirty := true;
          way.d := d;
        end;
        req[i].st := Q_DONE;
        req[i].err := mshr[k].err;
        undefine req[i].d;
        undefine req[i].half;
        undefine req[i].m;
      end;
    end;

    -- The reservation went to the dirty victim, or is returned unused.
    mshr[k].resv := false;
    mshr[k].st := M_DRAIN;
  end;

  rule "free MSHR"
    mshr[k].st = M_DRAIN
    & !(exists i: ReqIx do req[i].st = Q_TARGET & req[i].m = k end)
  ==>
  begin
    undefine mshr[k];
    mshr[k].st := M_FREE;
    mshr[k].resv := false;
  end;
end;

procedure evict_wb_on_b(e: WbIx);
var r: Rank;
begin
  r := wb[e].rank;
  for j: WbIx do
    if wb[j].st != WB_FREE & wb[j].rank > r then
      wb[j].rank := wb[j].rank - 1;
    end;
  end;
  undefine wb[e];
  wb[e].st := WB_FREE;
end;

-- WRITE-BACK BUFFER
ruleset e: WbIx do
  rule "send write-back"
    wb[e].st = WB_WAIT
    & !(exists j: WbIx do
          wb[j].st != WB_FREE & wb[j].line = wb[e].line & wb[j].rank < wb[e].rank
        end)
  ==>
  begin
    assert aw_out[e].st = MW_IDLE "AWID reused while outstanding";
    aw_out[e].st := MW_GOT;
    aw_out[e].line := wb[e].line;
    aw_out[e].d := wb[e].d;
    wb[e].st := WB_SENT;
  end;
end;

-- DOWNSTREAM MEMORY
-- Responses come back in any order and a B can lag its write by any time.
ruleset k: MshrIx; bad: boolean do
  rule "memory returns R"
    ar_out[k].busy
  ==>
  var l: LineT;
  begin
    l := ar_out[k].line;
    if mshr[k].st != M_AR | mshr[k].line != l then
      error "R for an MSHR that does not expect it";
    end;
    if !bad then
      assert mem[l][0] & mem[l][1] "fill returned data older than a write-back";
      mshr[k].d := mem[l];
      for i: ReqIx do
        if req[i].st = Q_WTGT & req[i].m = k then
          mshr[k].d[req[i].half] := true;
        end;
      end;
    end;
    mshr[k].err := bad;
    mshr[k].st := M_FILLED;
    undefine ar_out[k];
    ar_out[k].busy := false;
  end;
end;

ruleset e: WbIx do
  rule "memory takes write"
    aw_out[e].st = MW_GOT
  ==>
  begin
    mem[aw_out[e].line] := aw_out[e].d;
    aw_out[e].st := MW_WRITTEN;
  end;

  rule "memory returns B"
    aw_out[e].st = MW_WRITTEN
  ==>
  begin
    if wb[e].st != WB_SENT | wb[e].line != aw_out[e].line then
      error "B for a write-back entry that does not expect it";
    end;
    evict_wb_on_b(e);
    undefine aw_out[e];
    aw_out[e].st := MW_IDLE;
  end;
end;

-- RESET
startstate
begin
  for i: ReqIx do
    undefine req[i];
    req[i].st := Q_FREE;
  end;
  for k: MshrIx do
    undefine mshr[k];
    mshr[k].st := M_FREE;
    mshr[k].resv := false;
    undefine ar_out[k];
    ar_out[k].busy := false;
  end;
  for e: WbIx do
    undefine wb[e];
    wb[e].st := WB_FREE;
    undefine aw_out[e];
    aw_out[e].st := MW_IDLE;
  end;
  undefine way;
  way.valid := false;
  for l: LineT do
    for h: HalfT do
      mem[l][h] := true;
    end;
  end;
end;

-- INVARIANTS
invariant "one MSHR per line"
  forall a: MshrIx do forall b: MshrIx do
    (a != b & mshr[a].st != M_FREE & mshr[a].st != M_DRAIN
     & mshr[b].st != M_FREE & mshr[b].st != M_DRAIN)
    -> mshr[a].line != mshr[b].line
  end end;

invariant "cached line has no owning MSHR"
  way.valid -> !owner(way.line);

invariant "reservations within limit"
  resv_used() <= NRESV & pool_used() <= NPOOL;

-- The newest copy of every line (cache, else youngest write-back, else memory) is current.
invariant "newest copy is the last write"
  (way.valid -> way.d[0] & way.d[1])
  & forall l: LineT do
    (!(way.valid & way.line = l) & !wb_holds(l)) -> mem[l][0] & mem[l][1]
  end
  & forall e: WbIx do
    (wb[e].st != WB_FREE & !(way.valid & way.line = wb[e].line)
     & !(exists j: WbIx do
           wb[j].st != WB_FREE & wb[j].line = wb[e].line & wb[j].rank > wb[e].rank
         end))
      -> wb[e].d[0] & wb[e].d[1]
  end;

-- From every reachable state all outstanding work can drain.
liveness "every request is answered"
  (forall i: ReqIx do req[i].st = Q_FREE end)
  & (forall k: MshrIx do mshr[k].st = M_FREE end)
  & (forall e: WbIx do wb[e].st = WB_FREE end);
