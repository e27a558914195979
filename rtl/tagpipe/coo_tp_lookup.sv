// T1 set-state forwarding, tag compare and interlocks of the tag pipeline.
module coo_tp_lookup
  import coo_pkg::*;
  import coo_tp_pkg::*;
(
    input  logic                    t1_valid,
    input  op_kind_t                t1_kind,
    input  line_addr_t              t1_addr,
    input  logic       [SIZE_W-1:0] t1_size,
    input  set_state_t              ram_state,
    input  logic                    t2_valid,
    input  op_kind_t                t2_kind,
    input  op_kind_t                t2_orig_kind,
    input  line_addr_t              t2_addr,
    input  logic                    t2_line_hit,
    input  logic                    t2_sblock_hit,
    input  logic                    t2_in_place,
    input  logic                    t3_valid,
    input  op_kind_t                t3_kind,
    input  line_addr_t              t3_addr,
    input  logic                    t3_alloc,
    input  logic                    t3_evicts,
    input  logic                    t3_line_busy,
    input  set_state_t              t3_state,
    input  logic                    t4_valid,
    input  line_addr_t              t4_addr,
    input  logic                    t4_line_busy,
    input  set_state_t              t4_state,
    input  logic                    t5_valid,
    input  set_idx_t                t5_set,
    input  set_state_t              t5_state,
    output set_state_t              state,
    output logic       [  WAYS-1:0] match,
    output logic                    line_hit,
    output logic                    in_place,        // write hit that keeps its run
    output logic                    ahead_same_set,
    output logic                    stale,           // passes an older allocation of its set
    output logic                    stall
);

  set_idx_t                 set;
  tag_t                     tag;
  logic     [SB_LINE_W-1:0] line;
  logic                     t2_set_hit;
  logic                     t3_set_hit;
  logic                     t4_set_hit;
  logic                     t5_set_hit;
  logic                     t2_alloc;
  logic                     t2_blocks;
  logic                     t3_blocks;
  logic                     t2_passable;
  logic                     t3_passable;
  logic                     places_resident;
  logic                     passes;
  logic                     set_stall;
  logic                     line_stall;
  logic                     t2_line_busy;

  assign set = addr_set(t1_addr);
  assign tag = addr_tag(t1_addr);
  assign line = addr_sb_line(t1_addr);

  assign t2_set_hit = t2_valid && addr_set(t2_addr) == set;
  assign t3_set_hit = t3_valid && addr_set(t3_addr) == set;
  assign t4_set_hit = t4_valid && addr_set(t4_addr) == set;
  assign t5_set_hit = t5_valid && t5_set == set;

  // ALLOCATIONS AHEAD
  // The T2 op is judged by kind alone, because its exact outcome is too late for the arbiter.
  assign t2_alloc  = may_allocate(t2_kind) && !t2_in_place;
  assign t2_blocks = t2_set_hit && t2_alloc;
  assign t3_blocks = t3_set_hit && t3_alloc;

  // FORWARD MUX
  // An op that passes an allocation skips its state.
  always_comb begin
    if (t3_set_hit && !t3_alloc) begin
      state = t3_state;
    end else if (t4_set_hit) begin
      state = t4_state;
    end else if (t5_set_hit) begin
      state = t5_state;
    end else begin
      state = ram_state;
    end
  end

  // TAG COMPARE
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      match[way] = state.tags[way].tag == tag && sblock_resident(state.tags[way].lines);
    end
  end

  always_comb begin
    line_hit = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      line_hit |= match[way] && state.tags[way].lines[line].valid;
    end
  end

  // A full-line write or commit that does not grow is written in place and is forwarded like a
  // read hit. T2 checks the guess again on its own state and replays the op if it no longer holds.
  always_comb begin
    in_place = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      in_place |= match[way] && state.tags[way].lines[line].valid
          && state.tags[way].lines[line].size >= t1_size;
    end
    in_place &= t1_kind inside {OP_WRITE, OP_COMMIT};
  end

  assign ahead_same_set = t2_set_hit && !t2_alloc;

  // INTERLOCKS
  // A placement of another line of the set that evicts nothing changes only its own line entry,
  // the RRPV values and the free map. A placement in T2 evicts nothing when its super-block is
  // resident. A read, merge read or release decides on none of these, and neither does a write,
  // commit or INSTALL into a resident super-block, whose first fit in T3 takes the free map of
  // the row ahead. Such an op passes the placement and is rebased on the row ahead as it enters
  // T4. Every other op waits until the allocation reaches T4, where its state is final.
  assign t2_passable = t2_kind inside {OP_WRITE, OP_COMMIT, OP_INSTALL, OP_PLACE}
      && t2_sblock_hit && t2_addr != t1_addr;
  assign t3_passable = t3_kind inside {OP_WRITE, OP_COMMIT, OP_INSTALL, OP_PLACE}
      && !t3_evicts && t3_addr != t1_addr;
  assign places_resident = t1_kind inside {OP_WRITE, OP_COMMIT, OP_INSTALL} && |match;
  assign passes = (!may_allocate(t1_kind) || places_resident) && (!t2_blocks || t2_passable)
      && (!t3_blocks || t3_passable);

  assign set_stall = (t2_blocks || t3_blocks) && !passes;
  assign stale = passes && (t2_blocks || t3_blocks);

  assign t2_line_busy = ((t2_kind inside {OP_READ, OP_PWRITE}) && !t2_line_hit)
      || (t2_kind inside {OP_INSTALL, OP_RELEASE})
      || (t2_kind inside {OP_PLACE, OP_CCOMMIT} && t2_orig_kind == OP_INSTALL);

  assign line_stall = (t2_valid && t2_addr == t1_addr && t2_line_busy)
      || (t3_valid && t3_addr == t1_addr && t3_line_busy)
      || (t4_valid && t4_addr == t1_addr && t4_line_busy);

  assign stall = t1_valid && t1_kind != OP_INIT && (set_stall || line_stall);

endmodule
