-- Page, metadata and repack protocol of the compression controller at its smallest colliding size.

-- SIZES
const
  NLINE: 2;      -- lines of the one page
  NREQ: 2;       -- request table entries
  NID: 1;
  NBLOCK: 3;     -- blocks 0 and 1 are class 0, block 2 is class 1
  NPOS: 4;       -- segment positions per block
  RAW: 2;        -- segments of an uncompressed line, and of the inflation slot
  FIXED: 1;      -- the class whose slots are all RAW

type
  LineT: 0..NLINE-1;
  SizeT: 0..RAW;
  SumT: 0..NLINE * RAW;
  PosT: 0..NPOS-1;
  BlockT: 0..NBLOCK-1;
  ClassT: 0..1;
  ReqIx: 1..NREQ;
  AgeT: 0..NREQ-1;
  IdT: scalarset(NID);

  -- A cell holds the last written data of its line, or nothing of use.
  Cell: record
    valid: boolean;
    line: LineT;
  end;

  Entry: record
    mapped: boolean;
    cls: ClassT;
    blk: BlockT;
    stored: array [LineT] of SizeT;
    slot: array [LineT] of SizeT;
    infl_valid: boolean;
    infl_line: LineT;
  end;

  KindT: enum { RD, WR };
  ReqSt: enum { Q_FREE, Q_WAIT, Q_DATA, Q_LANDED, Q_REPACK, Q_ANS };

  Req: record
    st: ReqSt;
    kind: KindT;
    id: IdT;
    line: LineT;
    size: SizeT;      -- writes
    age: AgeT;        -- 0 oldest
    wfill: boolean;   -- waits for the metadata fill
    ok: boolean;      -- response OKAY, else an error response
    blk: BlockT;      -- data access
    pos: PosT;
  end;

  -- Each copy of the entry is tracked only as equal to the entry in force or not.
  CacheSt: record
    valid: boolean;
    dirty: boolean;
    cur: boolean;
  end;

  WbSt: enum { WB_NONE, WB_WAIT, WB_SENT, WB_LANDED };
  Wb: record
    st: WbSt;
    cur: boolean;
  end;

  FillSt: enum { F_NONE, F_WAITB, F_AR, F_DATA };
  Fill: record
    st: FillSt;
    cur: boolean;
    err: boolean;
  end;

  EngSt: enum { E_IDLE, E_POP, E_DRAIN, E_MOVE, E_INSTALL, E_PUSH_OLD, E_ABANDON };
  WoSt: enum { WO_NONE, WO_SENT, WO_LANDED, WO_DONE };
  Engine: record
    st: EngSt;
    trig: ReqIx;
    line: LineT;
    size: SizeT;
    need: ClassT;
    old_mapped: boolean;
    old_blk: BlockT;
    newblk: BlockT;
    newcls: ClassT;
    gathered: array [LineT] of boolean;
    wo: array [LineT] of WoSt;
    err: boolean;
  end;

var
  req: array [ReqIx] of Req;
  cells: array [BlockT] of array [PosT] of Cell;
  truth: Entry;                        -- the entry in force, in pipeline order
  mdc: CacheSt;
  md_mem_cur: boolean;
  wb: Wb;
  fill: Fill;
  locked: boolean;
  eng: Engine;
  free: array [BlockT] of boolean;     -- on the free list of its class

-- CLASSES AND LAYOUT
function block_class(b: BlockT): ClassT;
begin
  if b = NBLOCK - 1 then return 1; else return 0; end;
end;

function class_cap(c: ClassT): SumT;
begin
  if c = FIXED then return NLINE * RAW; else return 3; end;
end;

function packed_end(e: Entry): SumT;
var n: SumT;
begin
  n := 0;
  for j: LineT do n := n + e.slot[j]; end;
  return n;
end;

function inflated(e: Entry; i: LineT): boolean;
begin
  return e.infl_valid & e.infl_line = i;
end;

function line_pos(e: Entry; i: LineT): PosT;
var n: SumT;
begin
  if inflated(e, i) then return class_cap(e.cls) - RAW; end;
  n := 0;
  for j: LineT do
    if j < i then n := n + e.slot[j]; end;
  end;
  return n;
end;

procedure clear_entry(var e: Entry);
begin
  undefine e;
  e.mapped := false;
  for j: LineT do e.stored[j] := 0; end;
  e.infl_valid := false;
end;

-- DATA CELLS
procedure mark_stale(i: LineT; keep: BlockT; keep_valid: boolean);
begin
  for b: BlockT do
    for p: PosT do
      if cells[b][p].valid & cells[b][p].line = i & !(keep_valid & b = keep) then
        undefine cells[b][p];
        cells[b][p].valid := false;
      end;
    end;
  end;
end;

procedure write_cells(b: BlockT; p: PosT; n: SizeT; i: LineT; fresh: boolean);
begin
  for k: PosT do
    if k >= p & k < p + n then
      if k >= class_cap(block_class(b)) then error "write past the end of its block"; end;
      if fresh then
        cells[b][k].valid := true;
        cells[b][k].line := i;
      else
        undefine cells[b][k];
        cells[b][k].valid := false;
      end;
    end;
  end;
end;

function cells_hold(b: BlockT; p: PosT; n: SizeT; i: LineT): boolean;
begin
  for k: PosT do
    if k >= p & k < p + n then
      if k >= class_cap(block_class(b)) then return false; end;
      if !cells[b][k].valid | cells[b][k].line != i then return false; end;
    end;
  end;
  return true;
end;

procedure free_cells(b: BlockT);
begin
  for p: PosT do
    undefine cells[b][p];
    cells[b][p].valid := false;
  end;
end;

-- REQUESTS
function older(a: ReqIx; b: ReqIx): boolean;
begin
  return req[a].st != Q_FREE & req[b].st != Q_FREE & req[a].age < req[b].age;
end;

function line_clear(i: ReqIx): boolean;
begin
  return !exists j: ReqIx do
    older(j, i) & req[j].line = req[i].line
    & (req[i].kind = WR | req[j].kind = WR) & req[j].st != Q_ANS
  end;
end;

function occupied(): 0..NREQ;
var n: 0..NREQ;
begin
  n := 0;
  for i: ReqIx do
    if req[i].st != Q_FREE then n := n + 1; end;
  end;
  return n;
end;

procedure answer(i: ReqIx; ok: boolean);
begin
  req[i].st := Q_ANS;
  req[i].ok := ok;
  req[i].wfill := false;
  undefine req[i].blk;
  undefine req[i].pos;
end;

-- FREE LISTS
function pool_avail(c: ClassT): boolean;
begin
  return exists b: BlockT do free[b] & block_class(b) >= c end;
end;

function place_count(b: BlockT): 0..4;
var n: 0..4;
begin
  n := 0;
  if truth.mapped & truth.blk = b then n := n + 1; end;
  if (eng.st = E_DRAIN | eng.st = E_MOVE | eng.st = E_INSTALL | eng.st = E_ABANDON)
     & eng.newblk = b then n := n + 1; end;
  if eng.st = E_PUSH_OLD & eng.old_blk = b then n := n + 1; end;
  if free[b] then n := n + 1; end;
  return n;
end;

-- PLACEMENT
procedure start_repack(i: ReqIx; need: ClassT);
begin
  locked := true;
  eng.st := E_POP;
  eng.trig := i;
  eng.line := req[i].line;
  eng.size := req[i].size;
  eng.need := need;
  eng.old_mapped := truth.mapped;
  if truth.mapped then eng.old_blk := truth.blk; else undefine eng.old_blk; end;
  eng.err := false;
  for j: LineT do
    eng.gathered[j] := false;
    eng.wo[j] := WO_NONE;
  end;
  req[i].st := Q_REPACK;
end;

function new_packed(l: LineT; s: SizeT): SumT;
var n: SumT;
begin
  n := 0;
  for j: LineT do
    if j = l then n := n + s; else n := n + truth.stored[j]; end;
  end;
  return n;
end;

-- UPSTREAM REQUESTS
ruleset k: KindT; id: IdT; l: LineT; s: SizeT do
  rule "request accepted"
    occupied() < NREQ & (k = WR | s = 0)
  ==>
  var slot_found: boolean;
  begin
    slot_found := false;
    for i: ReqIx do
      if !slot_found & req[i].st = Q_FREE then
        slot_found := true;
        req[i].st := Q_WAIT;
        req[i].kind := k;
        req[i].id := id;
        req[i].line := l;
        if k = WR then req[i].size := s; else undefine req[i].size; end;
        req[i].age := occupied() - 1;
        req[i].wfill := false;
        undefine req[i].ok;
      end;
    end;
  end;
end;

-- Same-ID responses leave in request order, each direction on its own.
ruleset i: ReqIx do
  rule "response sent"
    req[i].st = Q_ANS
    & !exists j: ReqIx do older(j, i) & req[j].id = req[i].id & req[j].kind = req[i].kind end
  ==>
  var a: AgeT;
  begin
    a := req[i].age;
    for j: ReqIx do
      if req[j].st != Q_FREE & req[j].age > a then req[j].age := req[j].age - 1; end;
    end;
    undefine req[i];
    req[i].st := Q_FREE;
  end;
end;

-- METADATA PIPELINE, one atomic step per lookup
ruleset i: ReqIx do
  rule "lookup misses"
    req[i].st = Q_WAIT & !req[i].wfill & line_clear(i) & !locked & !mdc.valid
  ==>
  begin
    if fill.st = F_NONE then
      if wb.st = WB_WAIT then
        -- The write-back has not left, so the fill takes the entry from it.
        mdc.valid := true;
        mdc.dirty := true;
        mdc.cur := wb.cur;
        undefine wb;
        wb.st := WB_NONE;
      elsif wb.st = WB_NONE then
        fill.st := F_AR;
        req[i].wfill := true;
      else
        fill.st := F_WAITB;
        req[i].wfill := true;
      end;
    else
      req[i].wfill := true;
    end;
  end;

  rule "lookup hits"
    req[i].st = Q_WAIT & !req[i].wfill & line_clear(i) & !locked & mdc.valid
  ==>
  var l: LineT;
  var s: SizeT;
  var need: ClassT;
  begin
    if !mdc.cur then error "lookup used a stale entry"; end;
    l := req[i].line;
    if req[i].kind = RD then
      if !truth.mapped | truth.stored[l] = 0 then
        answer(i, true);
      else
        req[i].st := Q_DATA;
        req[i].blk := truth.blk;
        req[i].pos := line_pos(truth, l);
      end;
    else
      s := req[i].size;
      if !truth.mapped & s = 0 then
        answer(i, true);
      elsif truth.mapped & (inflated(truth, l) | s <= truth.slot[l]) then
        mark_stale(l, 0, false);
        truth.stored[l] := s;
        md_mem_cur := false;
        mdc.dirty := true;
        if s = 0 then
          answer(i, true);
        else
          req[i].st := Q_DATA;
          req[i].blk := truth.blk;
          req[i].pos := line_pos(truth, l);
        end;
      elsif truth.mapped & !truth.infl_valid & truth.cls != FIXED
            & packed_end(truth) + RAW <= class_cap(truth.cls) then
        mark_stale(l, 0, false);
        truth.infl_valid := true;
        truth.infl_line := l;
        truth.stored[l] := s;
        md_mem_cur := false;
        mdc.dirty := true;
        req[i].st := Q_DATA;
        req[i].blk := truth.blk;
        req[i].pos := line_pos(truth, l);
      else
        if new_packed(l, s) <= class_cap(0) then need := 0; else need := FIXED; end;
        if eng.st = E_IDLE & pool_avail(need) then
          start_repack(i, need);
        elsif eng.st = E_IDLE then
          answer(i, false);
        end;
        -- otherwise the write is replayed until the engine is idle
      end;
    end;
  end;
end;

-- A cached entry is evicted by traffic to other pages, unless it is locked.
rule "entry evicted"
  mdc.valid & !locked & fill.st = F_NONE
==>
begin
  if wb.st != WB_NONE then error "a write-back of the page already exists"; end;
  if mdc.dirty then
    wb.st := WB_WAIT;
    wb.cur := mdc.cur;
  end;
  undefine mdc;
  mdc.valid := false;
end;

-- METADATA WRITE-BACK AND FILL
rule "write-back sends AW"
  wb.st = WB_WAIT
==>
begin
  wb.st := WB_SENT;
end;

rule "memory takes write-back"
  wb.st = WB_SENT
==>
begin
  md_mem_cur := wb.cur;
  wb.st := WB_LANDED;
end;

rule "write-back B"
  wb.st = WB_LANDED
==>
begin
  undefine wb;
  wb.st := WB_NONE;
end;

rule "fill sends AR after the write-back B"
  fill.st = F_WAITB & wb.st = WB_NONE
==>
begin
  fill.st := F_AR;
end;

ruleset bad: boolean do
  rule "memory answers fill"
    fill.st = F_AR
  ==>
  begin
    fill.cur := md_mem_cur;
    fill.err := bad;
    fill.st := F_DATA;
  end;
end;

rule "fill installs"
  fill.st = F_DATA
==>
begin
  if mdc.valid then error "fill of an entry that is cached"; end;
  if !fill.err then
    mdc.valid := true;
    mdc.dirty := false;
    mdc.cur := fill.cur;
  end;
  for i: ReqIx do
    if req[i].st = Q_WAIT & req[i].wfill then
      if fill.err then answer(i, false); else req[i].wfill := false; end;
    end;
  end;
  undefine fill;
  fill.st := F_NONE;
end;

-- DATA ACCESSES
ruleset i: ReqIx do
  rule "memory serves line read"
    req[i].st = Q_DATA & req[i].kind = RD
  ==>
  begin
    if !cells_hold(req[i].blk, req[i].pos, truth.stored[req[i].line], req[i].line) then
      error "read returned data other than the last write";
    end;
    answer(i, true);
  end;

  rule "memory takes line write"
    req[i].st = Q_DATA & req[i].kind = WR
  ==>
  begin
    write_cells(req[i].blk, req[i].pos, req[i].size, req[i].line, true);
    req[i].st := Q_LANDED;
  end;

  rule "line write B"
    req[i].st = Q_LANDED
  ==>
  begin
    answer(i, true);
  end;
end;

-- REPACK ENGINE
ruleset b: BlockT do
  rule "engine pops a block"
    eng.st = E_POP & free[b] & block_class(b) >= eng.need
    & !exists k: BlockT do free[k] & block_class(k) >= eng.need & block_class(k) < block_class(b) end
  ==>
  begin
    eng.newblk := b;
    eng.newcls := block_class(b);
    free[b] := false;
    free_cells(b);
    eng.st := E_DRAIN;
  end;
end;

rule "page drained"
  eng.st = E_DRAIN & !exists i: ReqIx do req[i].st = Q_DATA | req[i].st = Q_LANDED end
==>
begin
  eng.st := E_MOVE;
end;

function new_slot(j: LineT): SizeT;
begin
  if eng.newcls = FIXED then return RAW; end;
  if j = eng.line then return eng.size; end;
  return truth.stored[j];
end;

function new_size(j: LineT): SizeT;
begin
  if j = eng.line then return eng.size; end;
  return truth.stored[j];
end;

function new_pos(j: LineT): PosT;
var n: SumT;
begin
  n := 0;
  for k: LineT do
    if k < j then n := n + new_slot(k); end;
  end;
  return n;
end;

ruleset j: LineT; bad: boolean do
  rule "gather reads a line"
    eng.st = E_MOVE & !eng.err & j != eng.line & truth.stored[j] > 0 & !eng.gathered[j]
  ==>
  begin
    if bad then
      eng.err := true;
    else
      if !cells_hold(truth.blk, line_pos(truth, j), truth.stored[j], j) then
        error "gather read data other than the last write";
      end;
      eng.gathered[j] := true;
    end;
  end;
end;

ruleset j: LineT do
  rule "write-out B"
    eng.st = E_MOVE & eng.wo[j] = WO_LANDED
  ==>
  begin
    eng.wo[j] := WO_DONE;
  end;

  rule "write-out sent"
    eng.st = E_MOVE & !eng.err & new_size(j) > 0 & eng.wo[j] = WO_NONE
    & (j = eng.line | eng.gathered[j])
  ==>
  begin
    eng.wo[j] := WO_SENT;
  end;

  rule "memory takes write-out"
    eng.st = E_MOVE & eng.wo[j] = WO_SENT
  ==>
  begin
    write_cells(eng.newblk, new_pos(j), new_size(j), j, true);
    eng.wo[j] := WO_LANDED;
  end;
end;

rule "lines written out"
  eng.st = E_MOVE & !eng.err
  & forall j: LineT do new_size(j) = 0 | eng.wo[j] = WO_DONE end
==>
begin
  eng.st := E_INSTALL;
end;

rule "repack abandoned"
  eng.st = E_MOVE & eng.err
  & forall j: LineT do eng.wo[j] = WO_NONE | eng.wo[j] = WO_DONE end
==>
begin
  eng.st := E_ABANDON;
end;

rule "engine installs the entry"
  eng.st = E_INSTALL
==>
begin
  if !mdc.valid then error "the locked entry left the cache"; end;
  mark_stale(eng.line, eng.newblk, true);
  truth.mapped := true;
  truth.cls := eng.newcls;
  truth.blk := eng.newblk;
  for j: LineT do
    truth.stored[j] := new_size(j);
    truth.slot[j] := new_slot(j);
  end;
  truth.infl_valid := false;
  undefine truth.infl_line;
  md_mem_cur := false;
  mdc.dirty := true;
  locked := false;
  answer(eng.trig, true);
  if eng.old_mapped then
    eng.st := E_PUSH_OLD;
  else
    undefine eng;
    eng.st := E_IDLE;
  end;
end;

-- A push waits for room in the cache, which a spill makes.
rule "old block pushed"
  eng.st = E_PUSH_OLD
==>
begin
  free_cells(eng.old_blk);
  free[eng.old_blk] := true;
  undefine eng;
  eng.st := E_IDLE;
end;

rule "new block pushed back and page unlocked"
  eng.st = E_ABANDON
==>
begin
  free_cells(eng.newblk);
  free[eng.newblk] := true;
  locked := false;
  answer(eng.trig, false);
  undefine eng;
  eng.st := E_IDLE;
end;

-- RESET AND SOFTWARE SET-UP
-- Every block starts on the free list of its class.
startstate
begin
  for i: ReqIx do
    undefine req[i];
    req[i].st := Q_FREE;
  end;
  for b: BlockT do free_cells(b); end;
  clear_entry(truth);
  md_mem_cur := true;
  undefine mdc;
  mdc.valid := false;
  undefine wb;
  wb.st := WB_NONE;
  undefine fill;
  fill.st := F_NONE;
  locked := false;
  undefine eng;
  eng.st := E_IDLE;
  for b: BlockT do free[b] := true; end;
end;

-- INVARIANTS
invariant "every block has exactly one place"
  forall b: BlockT do place_count(b) = 1 end;

invariant "the newest entry copy is the entry in force"
  (mdc.valid -> mdc.cur)
  & ((!mdc.valid & wb.st != WB_NONE) -> wb.cur)
  & ((!mdc.valid & wb.st = WB_NONE) -> md_mem_cur);

invariant "a cached entry has no write-back in the buffer"
  mdc.valid -> wb.st = WB_NONE;

invariant "lines lie inside the block and never overlap"
  truth.mapped ->
    (forall j: LineT do
       line_pos(truth, j) + truth.stored[j] <= class_cap(truth.cls)
       & (inflated(truth, j) | truth.stored[j] <= truth.slot[j])
     end)
    & (truth.infl_valid -> packed_end(truth) + RAW <= class_cap(truth.cls))
    & forall a: LineT do forall b: LineT do
        (a < b & truth.stored[a] > 0 & truth.stored[b] > 0)
        -> (line_pos(truth, a) + truth.stored[a] <= line_pos(truth, b)
            | line_pos(truth, b) + truth.stored[b] <= line_pos(truth, a))
      end end;

invariant "only the engine locks the page"
  locked = (eng.st != E_IDLE & eng.st != E_PUSH_OLD);

-- From every reachable state all outstanding work can drain.
liveness "every request is answered"
  (forall i: ReqIx do req[i].st = Q_FREE end)
  & eng.st = E_IDLE & fill.st = F_NONE & wb.st = WB_NONE;
