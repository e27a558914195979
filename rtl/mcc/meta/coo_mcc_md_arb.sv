// M0 choice between repack operations, installs, the flush walk and lookups.
module coo_mcc_md_arb
  import coo_pkg::SIZE_W;
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
(
    input  logic        rp_valid,
    input  rp_op_t      rp,
    output logic        rp_ready,
    input  logic        inst_valid,
    input  page_t       inst_page,
    input  md_entry_t   inst_entry,
    input  logic        inst_dirty,
    input  mshr_idx_t   inst_mshr,
    input  logic        inst_ok,       // buffer slot free and the set drained
    input  logic        inst_blocks,   // waits only for its set to drain
    output logic        inst_take,
    input  logic        walk_valid,
    input  md_set_t     walk_set,
    input  md_way_t     walk_way,
    input  logic        walk_ok,
    output logic        walk_take,
    input  logic        lookup_valid,
    input  mcc_lookup_t lookup_op,
    input  logic        lookup_open,   // data path space and no command running
    output logic        lookup_ready,
    output md_op_t      granted
);

  // PRIORITY
  assign rp_ready = 1'b1;
  assign inst_take = !rp_valid && inst_valid && inst_ok;
  assign walk_take = !rp_valid && !inst_take && walk_valid && walk_ok;

  // An install that waits only for its set to drain holds lookups back, so that hits to
  // its set cannot keep it out for ever.
  assign lookup_ready = lookup_open && !rp_valid && !inst_take && !walk_take
      && !(inst_valid && inst_blocks);

  always_comb begin
    granted = '0;
    if (rp_valid) begin
      granted.valid = 1'b1;
      granted.kind  = rp.kind == RPOP_INSTALL ? MD_RP_INSTALL : MD_RP_UNLOCK;
      granted.page  = rp.page;
      granted.entry = rp.entry;
    end else if (inst_take) begin
      granted.valid = 1'b1;
      granted.kind  = MD_INSTALL;
      granted.page  = inst_page;
      granted.entry = inst_entry;
      granted.dirty = inst_dirty;
      granted.mshr  = inst_mshr;
    end else if (walk_take) begin
      granted.valid = 1'b1;
      granted.kind  = MD_FLUSH;
      granted.page  = page_t'(walk_set);
      granted.way   = walk_way;
    end else begin
      granted.valid   = lookup_valid && lookup_ready;
      granted.kind    = MD_LOOKUP;
      granted.mop     = lookup_op.kind;
      granted.tag     = lookup_op.tag;
      granted.page    = lookup_op.page;
      granted.line    = lookup_op.line;
      granted.size    = lookup_op.size;
      granted.payload = lookup_op.payload;
    end
  end

endmodule
