-- Tag pipeline of the slice, cycle by cycle, on one set.

-- SIZES
const
  NSB: 2;       -- super-blocks mapping to the set
  NSUB: 1;      -- lines per super-block (2 ran past five minutes)
  NSEG: 4;      -- segments in the set
  MAXSIZE: 2;   -- largest line in segments
  NREQ: 2;      -- front end request table
  NMSHR: 2;
  NID: 1;      -- one ID, the strictest same-ID case
  NHIST: 4;     -- delayed read copies kept after T5 (T6..T9)

type
  SbT: 0..NSB-1;
  LineT: 0..NSB*NSUB-1;       -- super-block is line div NSUB
  SegT: 0..NSEG-1;
  SizeT: 1..MAXSIZE;
  ReqIx: 1..NREQ;
  MshrIx: 0..NMSHR-1;
  IdT: 0..NID-1;
  HistIx: 1..NHIST;

  Entry: record
    valid: boolean;
    start: SegT;
    size: SizeT;
  end;

  SetState: record
    tag: array [SbT] of boolean;  -- super-block tag held by a way
    line: array [LineT] of Entry;
    free: array [SegT] of boolean;
  end;

  SrcT: enum { S_FE, S_MSHR, S_MAINT };
  KindT: enum { K_READ, K_WRITE, K_INSTALL, K_EVICT };
  ResT: enum { R_NONE, R_HIT, R_INPLACE, R_ALLOC, R_MISS, R_MERGE, R_REPLAY };
  RsnT: enum { N_NONE, N_SAME_ID, N_NO_MSHR, N_MSHR_BUSY, N_NO_SPACE };

  Op: record
    valid: boolean;
    src: SrcT;
    kind: KindT;
    line: LineT;
    size: SizeT;
    id: IdT;
    req: ReqIx;       -- front end entry
    mshr: MshrIx;     -- INSTALL source, or MSHR matched in T1
    owned: boolean;   -- T1 found an MSHR for the line
    res: ResT;
    rsn: RsnT;
    base: SetState;   -- set state the op works on
    start: SegT;      -- run found at T3
  end;

  -- Delayed copy kept for the same-ID rule only.
  Hist: record
    valid: boolean;
    id: IdT;
    req: ReqIx;
  end;

  ReqSt: enum { Q_FREE, Q_WAIT, Q_ISSUED, Q_TARGET };

  Req: record
    st: ReqSt;
    kind: KindT;
    line: LineT;
    size: SizeT;
    id: IdT;
    rsn: RsnT;
    mshr: MshrIx;
  end;

  MshrSt: enum { M_FREE, M_WAIT, M_FILLED, M_ISSUED };

  Mshr: record
    st: MshrSt;
    line: LineT;
    size: SizeT;
    rsn: RsnT;
  end;

  MaintSt: enum { X_IDLE, X_WAIT, X_ISSUED };

var
  ram: SetState;
  t1ram: SetState;                -- tag RAM data read for the op in T1
  t1: Op;
  t2: Op;
  t3: Op;
  t4: Op;
  t5: Op;
  hist: array [HistIx] of Hist;   -- T6 onwards, reads that missed or replayed
  req: array [ReqIx] of Req;      -- index order is age order
  fe_iss: Op;                     -- front end issue register
  mshr: array [MshrIx] of Mshr;
  maint: MaintSt;
  maint_line: LineT;

-- SET STATE FUNCTIONS
function sb_of(l: LineT): SbT;
begin
  return l / NSUB;
end;

function sb_empty(s: SetState; b: SbT; except: LineT): boolean;
begin
  return forall l: LineT do
    !(sb_of(l) = b & l != except & s.line[l].valid)
  end;
end;

-- First fit of a run of n segments with the line's old run counted as free.
function fit(s: SetState; l: LineT; n: SizeT; var at: SegT): boolean;
var f: array [SegT] of boolean;
    ok: boolean;
begin
  f := s.free;
  if s.line[l].valid then
    for g: SegT do
      if g >= s.line[l].start & g < s.line[l].start + s.line[l].size then
        f[g] := true;
      end;
    end;
  end;
  for a: SegT do
    if a + n <= NSEG then
      ok := true;
      for g: SegT do
        if g >= a & g < a + n & !f[g] then ok := false; end;
      end;
      if ok then
        at := a;
        return true;
      end;
    end;
  end;
  return false;
end;

function fits(s: SetState; l: LineT; n: SizeT): boolean;
var at: SegT;
begin
  return fit(s, l, n, at);
end;

procedure release_run(var s: SetState; l: LineT);
begin
  if s.line[l].valid then
    for g: SegT do
      if g >= s.line[l].start & g < s.line[l].start + s.line[l].size then
        s.free[g] := true;
      end;
    end;
    undefine s.line[l];
    s.line[l].valid := false;
  end;
end;

-- State an op leaves behind. An op that writes nothing passes on what it saw.
function next_state(o: Op): SetState;
var s: SetState;
    old: SizeT;
begin
  s := o.base;
  switch o.res
  case R_INPLACE:
    old := s.line[o.line].size;
    for g: SegT do
      if g >= s.line[o.line].start + o.size & g < s.line[o.line].start + old then
        s.free[g] := true;
      end;
    end;
    s.line[o.line].size := o.size;
  case R_ALLOC:
    if o.kind = K_EVICT then
      release_run(s, o.line);
      if sb_empty(s, sb_of(o.line), o.line) then
        s.tag[sb_of(o.line)] := false;
      end;
    else
      release_run(s, o.line);
      s.tag[sb_of(o.line)] := true;
      s.line[o.line].valid := true;
      s.line[o.line].start := o.start;
      s.line[o.line].size := o.size;
      for g: SegT do
        if g >= o.start & g < o.start + o.size then
          s.free[g] := false;
        end;
      end;
    end;
  else
  end;
  return s;
end;

-- An op allocates when it takes a tag or a run, or evicts.
function allocating(o: Op): boolean;
begin
  return o.valid & o.res = R_ALLOC;
end;

function mshr_owner(l: LineT): boolean;
begin
  return exists k: MshrIx do mshr[k].st != M_FREE & mshr[k].line = l end;
end;

function mshr_owner_ix(l: LineT): MshrIx;
begin
  for k: MshrIx do
    if mshr[k].st != M_FREE & mshr[k].line = l then return k; end;
  end;
  error "no owner";
end;

function mshr_free_count(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for k: MshrIx do
    if mshr[k].st = M_FREE then n := n + 1; end;
  end;
  return n;
end;

function missed_or_replayed(o: Op): boolean;
begin
  return o.valid & o.kind = K_READ & (o.res = R_MISS | o.res = R_MERGE | o.res = R_REPLAY);
end;

-- T2 DECISION
procedure decide_t2(var o: Op; claims: 0..NMSHR * 2);
var s: SetState;
begin
  s := o.base;
  switch o.kind
  case K_READ:
    -- Only older reads count. A read's own earlier pass must not replay it again.
    if (t3.valid & t3.src = S_FE & missed_or_replayed(t3) & t3.id = o.id & t3.req < o.req)
       | (t4.valid & t4.src = S_FE & missed_or_replayed(t4) & t4.id = o.id & t4.req < o.req)
       | (t5.valid & t5.src = S_FE & missed_or_replayed(t5) & t5.id = o.id & t5.req < o.req)
       | (exists h: HistIx do
            hist[h].valid & hist[h].id = o.id & hist[h].req < o.req
          end) then
      o.res := R_REPLAY;
      o.rsn := N_SAME_ID;
    elsif s.line[o.line].valid then
      o.res := R_HIT;
    elsif o.owned then
      o.res := R_MERGE;
    elsif mshr_free_count() > claims then
      o.res := R_MISS;
    else
      o.res := R_REPLAY;
      o.rsn := N_NO_MSHR;
    end;

  case K_WRITE:
    if o.owned then
      o.res := R_REPLAY;
      o.rsn := N_MSHR_BUSY;
    elsif s.line[o.line].valid & o.size <= s.line[o.line].size then
      o.res := R_INPLACE;
    else
      o.res := R_ALLOC;
    end;

  case K_INSTALL:
    assert !s.line[o.line].valid "line present while its MSHR owns it";
    o.res := R_ALLOC;

  case K_EVICT:
    if s.line[o.line].valid then
      o.res := R_ALLOC;
    else
      o.res := R_HIT;
    end;
  end;
end;

-- Retry conditions, re-checked in every cycle on committed state.
function retry_ok(r: RsnT; l: LineT; n: SizeT): boolean;
begin
  switch r
  case N_NO_MSHR:
    return mshr_free_count() > 0;
  case N_MSHR_BUSY:
    return !mshr_owner(l);
  case N_NO_SPACE:
    return fits(ram, l, n);
  else
    return true;
  end;
end;

-- FRONT END ELIGIBILITY
function eligible(i: ReqIx): boolean;
begin
  if req[i].st != Q_WAIT then return false; end;
  if !retry_ok(req[i].rsn, req[i].line, req[i].size) then return false; end;
  for j: ReqIx do
    if j < i & req[j].st != Q_FREE then
      if req[j].kind = req[i].kind & req[j].id = req[i].id
         & (req[j].st = Q_WAIT | (req[j].kind = K_READ & req[j].st = Q_TARGET)) then
        return false;
      end;
      if req[j].line = req[i].line & (req[j].kind = K_WRITE | req[i].kind = K_WRITE) then
        return false;
      end;
    end;
  end;
  return true;
end;

procedure remove_req(i: ReqIx);
begin
  -- An answered read no longer holds back younger reads.
  if t5.valid & t5.src = S_FE & t5.req = i & t5.kind = K_READ then t5.res := R_HIT; end;
  for h: HistIx do
    if hist[h].valid & hist[h].req = i then
      undefine hist[h];
      hist[h].valid := false;
    end;
  end;

  for j: ReqIx do
    if j >= i & j < NREQ then
      req[j] := req[j + 1];
      if t1.valid & t1.src = S_FE & t1.req = j + 1 then t1.req := j; end;
      if t2.valid & t2.src = S_FE & t2.req = j + 1 then t2.req := j; end;
      if t3.valid & t3.src = S_FE & t3.req = j + 1 then t3.req := j; end;
      if t4.valid & t4.src = S_FE & t4.req = j + 1 then t4.req := j; end;
      if t5.valid & t5.src = S_FE & t5.req = j + 1 then t5.req := j; end;
      for h: HistIx do
        if hist[h].valid & hist[h].req = j + 1 then hist[h].req := j; end;
      end;
      if fe_iss.valid & fe_iss.req = j + 1 then fe_iss.req := j; end;
    end;
  end;
  undefine req[NREQ];
  req[NREQ].st := Q_FREE;
end;

procedure answer_read(i: ReqIx);
begin
  for j: ReqIx do
    assert !(j < i & req[j].st != Q_FREE & req[j].kind = K_READ & req[j].id = req[i].id)
      "same-ID reads answered out of order";
  end;
  remove_req(i);
end;

function first_target(k: MshrIx): ReqIx;
begin
  for i: ReqIx do
    if req[i].st = Q_TARGET & req[i].mshr = k then return i; end;
  end;
  error "no target";
end;

procedure clear_op(var o: Op);
begin
  undefine o;
  o.valid := false;
end;

-- CLOCK
rule "clock"
  true
==>
var n1: Op;
    n2: Op;
    n3: Op;
    n4: Op;
    n5: Op;
    o: Op;
    stall: boolean;
    claims: 0..NMSHR * 2;
    granted: boolean;
    k: MshrIx;
    at: SegT;
begin
  -- T4 sees the state at the start of the cycle; its writes land at the end
  o := t4;
  clear_op(n5);
  if t4.valid then
    n5 := t4;
  end;

  -- T3: first fit on the forwarded free map
  n4 := t3;
  if t3.valid & t3.res = R_ALLOC & t3.kind != K_EVICT then
    if fit(t3.base, t3.line, t3.size, at) then
      n4.start := at;
    else
      n4.res := R_REPLAY;
      n4.rsn := N_NO_SPACE;
    end;
  end;

  -- T2: hit, miss, merge, credits
  n3 := t2;
  if t2.valid then
    claims := 0;
    if t3.valid & t3.res = R_MISS then claims := claims + 1; end;
    if t4.valid & t4.res = R_MISS then claims := claims + 1; end;
    decide_t2(n3, claims);
  end;

  -- T1: interlocks, then forwarding
  stall := false;
  if t1.valid then
    if allocating(n3) | allocating(t3) then stall := true; end;
    if (n3.valid & n3.line = t1.line & (n3.res = R_MISS | n3.kind = K_INSTALL))
       | (t3.valid & t3.line = t1.line & (t3.res = R_MISS | t3.kind = K_INSTALL))
       | (t4.valid & t4.line = t1.line & (t4.res = R_MISS | t4.kind = K_INSTALL)) then
      stall := true;
    end;
  end;

  if stall then
    clear_op(n2);
    n1 := t1;
  else
    n2 := t1;
    if t1.valid then
      n2.owned := mshr_owner(t1.line);
      if n2.owned then
        n2.mshr := mshr_owner_ix(t1.line);
      end;
      if n3.valid then
        n2.base := next_state(n3);
      elsif t3.valid then
        n2.base := next_state(t3);
      elsif t4.valid then
        n2.base := next_state(t4);
      elsif t5.valid then
        n2.base := next_state(t5);
      else
        n2.base := t1ram;
      end;
    end;
    clear_op(n1);
  end;

  -- T0: arbitrate, MSHR ahead of maintenance ahead of front end
  granted := false;
  if !stall then
    for m: MshrIx do
      if !granted & mshr[m].st = M_FILLED & retry_ok(mshr[m].rsn, mshr[m].line, mshr[m].size) then
        n1.valid := true;
        n1.src := S_MSHR;
        n1.kind := K_INSTALL;
        n1.line := mshr[m].line;
        n1.size := mshr[m].size;
        n1.mshr := m;
        n1.res := R_NONE;
        mshr[m].st := M_ISSUED;
        granted := true;
      end;
    end;
    if !granted & maint = X_WAIT then
      n1.valid := true;
      n1.src := S_MAINT;
      n1.kind := K_EVICT;
      n1.line := maint_line;
      n1.size := 1;
      n1.res := R_NONE;
      maint := X_ISSUED;
      granted := true;
    end;
    if !granted & fe_iss.valid then
      n1 := fe_iss;
      clear_op(fe_iss);
      granted := true;
    end;
    if granted then
      t1ram := ram;
    end;
  end;
  if !n1.valid then
    undefine t1ram;
  end;

  -- Issue register: the oldest eligible request
  if !fe_iss.valid then
    for i: ReqIx do
      if !fe_iss.valid & eligible(i) then
        fe_iss.valid := true;
        fe_iss.src := S_FE;
        fe_iss.kind := req[i].kind;
        fe_iss.line := req[i].line;
        fe_iss.size := req[i].size;
        fe_iss.id := req[i].id;
        fe_iss.req := i;
        fe_iss.res := R_NONE;
        req[i].st := Q_ISSUED;
        req[i].rsn := N_NONE;
      end;
    end;
  end;

  -- Same-ID history
  for h := NHIST to 2 by -1 do
    hist[h] := hist[h - 1];
  end;
  undefine hist[1];
  hist[1].valid := false;
  if t5.valid & t5.src = S_FE & missed_or_replayed(t5) then
    hist[1].valid := true;
    hist[1].id := t5.id;
    hist[1].req := t5.req;
  end;

  t1 := n1;
  t2 := n2;
  t3 := n3;
  t4 := n4;
  t5 := n5;

  -- T4: write, allocate, resolve
  if o.valid then
    assert o.base = ram "op missed the state written by an older op";
    ram := next_state(o);

    switch o.res
    case R_MISS:
      assert !mshr_owner(o.line) "two MSHRs for one line";
      k := 0;
      while mshr[k].st != M_FREE do k := k + 1; end;
      mshr[k].st := M_WAIT;
      mshr[k].line := o.line;
      mshr[k].rsn := N_NONE;
      req[o.req].st := Q_TARGET;
      req[o.req].mshr := k;
    case R_MERGE:
      assert mshr[o.mshr].st != M_FREE & mshr[o.mshr].line = o.line
        "merged into an MSHR that was freed";
      req[o.req].st := Q_TARGET;
      req[o.req].mshr := o.mshr;
      if mshr[o.mshr].st != M_WAIT then
        answer_read(o.req);
      end;
    case R_REPLAY:
      switch o.src
      case S_FE:
        req[o.req].st := Q_WAIT;
        req[o.req].rsn := o.rsn;
      case S_MSHR:
        mshr[o.mshr].st := M_FILLED;
        mshr[o.mshr].rsn := N_NO_SPACE;
      case S_MAINT:
        maint := X_WAIT;
      end;
    else
      switch o.src
      case S_FE:
        if o.kind = K_READ then
          answer_read(o.req);
        else
          remove_req(o.req);
        end;
      case S_MSHR:
        -- Read targets were answered from the fill buffer, so the INSTALL frees it.
        assert !(exists i: ReqIx do req[i].st = Q_TARGET & req[i].mshr = o.mshr end)
          "MSHR freed with a target unanswered";
        undefine mshr[o.mshr];
        mshr[o.mshr].st := M_FREE;
      case S_MAINT:
        maint := X_IDLE;
        undefine maint_line;
      end;
    end;
  end;

  -- A read held in the issue register can lose T0 to other sources for any
  -- number of cycles, so it is returned to the table once an older same-ID
  -- read misses or is replayed. The T3..T7 window alone misses this case.
  if fe_iss.valid & fe_iss.kind = K_READ then
    if exists j: ReqIx do
         j < fe_iss.req & req[j].st != Q_FREE & req[j].kind = K_READ
         & req[j].id = fe_iss.id & (req[j].st = Q_WAIT | req[j].st = Q_TARGET)
       end then
      req[fe_iss.req].st := Q_WAIT;
      clear_op(fe_iss);
    end;
  end;
end;

-- ENVIRONMENT
ruleset k: KindT; l: LineT; n: SizeT; id: IdT do
  rule "accept request"
    req[NREQ].st = Q_FREE & (k = K_READ | k = K_WRITE)
    & (k = K_WRITE | n = 1) & (k = K_READ | id = 0)
  ==>
  var i: ReqIx;
  begin
    i := NREQ;
    while i > 1 & req[i - 1].st = Q_FREE do i := i - 1; end;
    req[i].st := Q_WAIT;
    req[i].kind := k;
    req[i].line := l;
    req[i].size := n;
    req[i].id := id;
    req[i].rsn := N_NONE;
  end;
end;

-- Fill data arrive; read targets are answered from the fill buffer.
-- Fills are stored in one segment, which keeps the state count down.
ruleset k: MshrIx do
  rule "fill arrives"
    mshr[k].st = M_WAIT
  ==>
  begin
    while exists i: ReqIx do req[i].st = Q_TARGET & req[i].mshr = k end do
      answer_read(first_target(k));
    end;
    mshr[k].size := 1;
    mshr[k].st := M_FILLED;
    mshr[k].rsn := N_NONE;
  end;
end;

ruleset l: LineT do
  rule "maintenance evicts a line"
    maint = X_IDLE & ram.line[l].valid
  ==>
  begin
    maint := X_WAIT;
    maint_line := l;
  end;
end;

-- RESET
startstate
begin
  undefine ram;
  for b: SbT do ram.tag[b] := false; end;
  for l: LineT do ram.line[l].valid := false; end;
  for g: SegT do ram.free[g] := true; end;
  undefine t1ram;
  clear_op(t1);
  clear_op(t2);
  clear_op(t3);
  clear_op(t4);
  clear_op(t5);
  clear_op(fe_iss);
  for h: HistIx do
    undefine hist[h];
    hist[h].valid := false;
  end;
  for i: ReqIx do
    undefine req[i];
    req[i].st := Q_FREE;
  end;
  for k: MshrIx do
    undefine mshr[k];
    mshr[k].st := M_FREE;
  end;
  maint := X_IDLE;
  undefine maint_line;
end;

-- INVARIANTS
invariant "set invariant"
  forall g: SegT do
    (ram.free[g] ->
       forall l: LineT do
         !(ram.line[l].valid & g >= ram.line[l].start & g < ram.line[l].start + ram.line[l].size)
       end)
    & (!ram.free[g] ->
       exists l: LineT do
         ram.line[l].valid & g >= ram.line[l].start & g < ram.line[l].start + ram.line[l].size
       end)
  end
  & forall a: LineT do forall b: LineT do
    (a < b & ram.line[a].valid & ram.line[b].valid)
      -> (ram.line[a].start + ram.line[a].size <= ram.line[b].start
          | ram.line[b].start + ram.line[b].size <= ram.line[a].start)
  end end
  & forall l: LineT do
    ram.line[l].valid -> (ram.tag[sb_of(l)] & ram.line[l].start + ram.line[l].size <= NSEG)
  end;

invariant "one MSHR per line"
  forall a: MshrIx do forall b: MshrIx do
    (a != b & mshr[a].st != M_FREE & mshr[b].st != M_FREE) -> mshr[a].line != mshr[b].line
  end end;

invariant "no line cached while an MSHR owns it"
  forall k: MshrIx do
    mshr[k].st != M_FREE -> !ram.line[mshr[k].line].valid
  end;

-- A replayed op is always re-issued and every request drains.
liveness "every request completes"
  (forall i: ReqIx do req[i].st = Q_FREE end)
  & (forall k: MshrIx do mshr[k].st = M_FREE end)
  & maint = X_IDLE;
