// Tag pipeline access to the write-back buffer: pool count and T4 allocation.
interface coo_wb_if;
  import coo_pkg::*;

  logic [WB_CNT_W-1:0] pool_avail;   // free entries not covered by fill reservations, 0 while closed
  logic                free_valid;
  logic [WB_IDX_W-1:0] free_idx;     // entry taken by the next allocation

  logic                alloc_valid;
  line_addr_t          alloc_addr;
  logic                alloc_use_resv;  // consumes one fill reservation
  logic                resv_return;     // fill reservation returned unused
  logic [WB_CNT_W:0]   pool_claims;     // pool entries claimed by operations in T3 and T4
  logic [WB_CNT_W-1:0] pool_claims_t4;  // pool entries still owed to the operation in T4
  logic                pool_grant;      // an operation passes the pool check with a need
  logic                maint_done;      // clean or flush resolved
  set_idx_t            maint_set;

  modport pipe(
      input pool_avail,
      input free_valid,
      input free_idx,
      output alloc_valid,
      output alloc_addr,
      output alloc_use_resv,
      output resv_return,
      output pool_claims,
      output pool_claims_t4,
      output pool_grant,
      output maint_done,
      output maint_set
  );
  modport wb(
      output pool_avail,
      output free_valid,
      output free_idx,
      input alloc_valid,
      input alloc_addr,
      input alloc_use_resv,
      input resv_return,
      input pool_claims,
      input pool_claims_t4,
      input pool_grant,
      input maint_done,
      input maint_set
  );
endinterface
