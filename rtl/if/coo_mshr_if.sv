// Tag pipeline access to the MSHR file: T1 match and T4 allocation.
interface coo_mshr_if;
  import coo_pkg::*;

  // T1 match
  line_addr_t                  lookup_addr;
  logic                        lookup_hit;
  logic       [MSHR_IDX_W-1:0] lookup_idx;
  logic                        lookup_full;   // no room for another read target

  // Free entries for allocation at T2
  logic       [MSHRS-1:0]      free_vec;

  // T4 allocation or merge
  logic                        alloc_valid;
  logic                        alloc_new;     // 1 allocate alloc_idx, 0 merge into it
  logic       [MSHR_IDX_W-1:0] alloc_idx;
  line_addr_t                  alloc_addr;
  logic                        alloc_write;   // target is a partial write
  logic       [TAG_ID_W-1:0]   alloc_tag_id;  // request table entry of the target
  line_strb_t                  alloc_strb;
  line_t                       alloc_data;

  modport pipe(
      output lookup_addr,
      input lookup_hit,
      input lookup_idx,
      input lookup_full,
      input free_vec,
      output alloc_valid,
      output alloc_new,
      output alloc_idx,
      output alloc_addr,
      output alloc_write,
      output alloc_tag_id,
      output alloc_strb,
      output alloc_data
  );
  modport mshr(
      input lookup_addr,
      output lookup_hit,
      output lookup_idx,
      output lookup_full,
      output free_vec,
      input alloc_valid,
      input alloc_new,
      input alloc_idx,
      input alloc_addr,
      input alloc_write,
      input alloc_tag_id,
      input alloc_strb,
      input alloc_data
  );
endinterface
