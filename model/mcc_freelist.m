-- One free list of the compression controller: on-chip cache, stack in memory, spills and refills.

-- SIZES
const
  NBLOCK: 3;
  NCACHE: 2;     -- numbers the on-chip cache holds
  NSTACK: 3;     -- words of the stack in memory

type
  BlockT: scalarset(NBLOCK);
  CacheIx: 0..NCACHE-1;
  CacheCount: 0..NCACHE;
  StackIx: 0..NSTACK-1;
  StackCount: 0..NSTACK;

  Word: record
    valid: boolean;
    blk: BlockT;
  end;

  XferSt: enum { X_NONE, X_SPILL_SENT, X_SPILL_LANDED, X_REFILL_SENT, X_REFILL_DATA };
  Xfer: record
    st: XferSt;
    idx: StackIx;
    blk: BlockT;
  end;

var
  cache: array [CacheIx] of Word;   -- entries below ccount are valid
  ccount: CacheCount;
  mcount: StackCount;               -- the allocator's count of the stack in memory
  stack: array [StackIx] of Word;   -- a word keeps its old number after a refill
  x: Xfer;                          -- the one transfer in flight
  owned: array [BlockT] of boolean; -- held by a page or by the repack engine

-- HELPERS
function place_count(b: BlockT): 0..4;
var n: 0..4;
begin
  n := 0;
  if owned[b] then n := n + 1; end;
  for i: CacheIx do
    if i < ccount & cache[i].blk = b then n := n + 1; end;
  end;
  for w: StackIx do
    if w < mcount & stack[w].valid & stack[w].blk = b
       & !(x.st = X_SPILL_SENT & x.idx = w) then n := n + 1; end;
  end;
  if x.st = X_SPILL_SENT & x.blk = b then n := n + 1; end;
  if x.st = X_REFILL_SENT & stack[x.idx].valid & stack[x.idx].blk = b then n := n + 1; end;
  if x.st = X_REFILL_DATA & x.blk = b then n := n + 1; end;
  return n;
end;

-- POPS AND PUSHES
rule "repack pops a block"
  ccount > 0
==>
begin
  owned[cache[ccount - 1].blk] := true;
  undefine cache[ccount - 1];
  ccount := ccount - 1;
end;

ruleset b: BlockT do
  rule "old block pushed"
    owned[b] & ccount < NCACHE
  ==>
  begin
    owned[b] := false;
    cache[ccount].valid := true;
    cache[ccount].blk := b;
    ccount := ccount + 1;
  end;
end;

-- TRANSFERS
rule "spill sent"
  ccount = NCACHE & x.st = X_NONE & mcount < NSTACK
==>
begin
  x.st := X_SPILL_SENT;
  x.idx := mcount;
  x.blk := cache[ccount - 1].blk;
  mcount := mcount + 1;
  undefine cache[ccount - 1];
  ccount := ccount - 1;
end;

rule "memory takes spill"
  x.st = X_SPILL_SENT
==>
begin
  stack[x.idx].valid := true;
  stack[x.idx].blk := x.blk;
  x.st := X_SPILL_LANDED;
end;

rule "spill B"
  x.st = X_SPILL_LANDED
==>
begin
  undefine x;
  x.st := X_NONE;
end;

-- A refill waits for the B of an earlier spill, because memory may serve a read before an older write.
rule "refill sent"
  ccount = 0 & mcount > 0 & x.st = X_NONE
==>
begin
  mcount := mcount - 1;
  x.st := X_REFILL_SENT;
  x.idx := mcount;
end;

rule "memory answers refill"
  x.st = X_REFILL_SENT
==>
begin
  if !stack[x.idx].valid then error "refill read a word never written"; end;
  x.blk := stack[x.idx].blk;
  x.st := X_REFILL_DATA;
end;

rule "refill fills the cache"
  x.st = X_REFILL_DATA & ccount < NCACHE
==>
begin
  cache[ccount].valid := true;
  cache[ccount].blk := x.blk;
  ccount := ccount + 1;
  undefine x;
  x.st := X_NONE;
end;

-- RESET AND SOFTWARE SET-UP
-- Software wrote every block into the stack and set the count.
startstate
begin
  undefine cache;
  ccount := 0;
  undefine stack;
  mcount := 0;
  for b: BlockT do
    stack[mcount].valid := true;
    stack[mcount].blk := b;
    mcount := mcount + 1;
    owned[b] := false;
  end;
  undefine x;
  x.st := X_NONE;
end;

-- INVARIANTS
invariant "every block has exactly one place"
  forall b: BlockT do place_count(b) = 1 end;

invariant "the stack stays within its capacity"
  mcount <= NSTACK;

-- Every owned block can come back, and every free block can be popped again.
liveness "the list can settle with every block cached or stacked"
  x.st = X_NONE & forall b: BlockT do !owned[b] end;
