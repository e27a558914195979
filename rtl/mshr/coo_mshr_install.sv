// Fill requests to the compressor and the queue of INSTALL and RELEASE operations.
module coo_mshr_install
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic take_valid,
    output logic take_ready,
    input logic [MSHR_IDX_W-1:0] take_idx,
    input logic take_release,
    input line_addr_t take_addr,
    input line_t take_line,  // fill buffer read data, a cycle after the take
    input line_addr_t comp_addr,  // line of the MSHR named by comp_res
    input logic comp_dirty,
    coo_comp_req_if.requester fill_req,
    coo_comp_res_if.sink comp_res,
    coo_op_if.source install_op
);

  // Every taken entry claims a queue slot at once, because the compressor has no back-pressure.
  localparam int unsigned DEPTH = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic                  release_op;
    logic [MSHR_IDX_W-1:0] idx;
    line_addr_t            addr;
    logic [SIZE_W-1:0]     size;
    line_t                 payload;
    logic                  dirty;
  } slot_t;

  logic  [   COUNT_W-1:0] claims_q;
  logic  [   COUNT_W-1:0] count_q;
  logic  [     PTR_W-1:0] head_q;
  slot_t                  slot_q         [DEPTH];

  logic                   take;
  logic                   take_install;
  logic                   take_install_q;
  logic  [MSHR_IDX_W-1:0] take_idx_q;
  logic                   comp_push;
  logic                   pop;

  // The request register is loaded a cycle after the take, when the line has been read, so a
  // take is refused in the cycle after another.
  assign take_ready   = claims_q < COUNT_W'(DEPTH) && (!fill_req.valid || fill_req.ready)
      && !take_install_q;
  assign take = take_valid && take_ready;
  assign take_install = take && !take_release;
  assign comp_push = comp_res.valid && comp_res.res.dst == CDST_FILL;
  assign pop = install_op.valid && install_op.ready;

  // FILL REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_install_q <= 1'b0;
    end else begin
      take_install_q <= take_install;
    end
  end

  always_ff @(posedge clk) begin
    if (take_install) take_idx_q <= take_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_req.valid <= 1'b0;
    end else if (take_install_q) begin
      fill_req.valid <= 1'b1;
    end else if (fill_req.ready) begin
      fill_req.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_install_q) begin
      fill_req.req.data    <= take_line;
      fill_req.req.dst     <= CDST_FILL;
      fill_req.req.dst_idx <= TAG_ID_W'(take_idx_q);
    end
  end

  // CLAIMS AND QUEUE
  logic [PTR_W-1:0] comp_pos;
  logic [PTR_W-1:0] release_pos;
  logic             release_push;

  assign release_push = take && take_release;
  assign comp_pos     = head_q + PTR_W'(count_q);
  assign release_pos  = comp_pos + comp_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claims_q <= '0;
      count_q  <= '0;
      head_q   <= '0;
    end else begin
      claims_q <= claims_q + COUNT_W'(take) - COUNT_W'(pop);
      count_q  <= count_q + COUNT_W'(comp_push) + COUNT_W'(release_push) - COUNT_W'(pop);
      if (pop) head_q <= head_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (comp_push) begin
      slot_q[comp_pos].release_op <= 1'b0;
      slot_q[comp_pos].idx        <= MSHR_IDX_W'(comp_res.res.dst_idx);
      slot_q[comp_pos].addr       <= comp_addr;
      slot_q[comp_pos].size       <= comp_res.res.size;
      slot_q[comp_pos].payload    <= comp_res.res.payload;
      slot_q[comp_pos].dirty      <= comp_dirty;
    end
    if (release_push) begin
      slot_q[release_pos].release_op <= 1'b1;
      slot_q[release_pos].idx        <= take_idx;
      slot_q[release_pos].addr       <= take_addr;
      slot_q[release_pos].size       <= '0;
      slot_q[release_pos].payload    <= '0;
      slot_q[release_pos].dirty      <= 1'b0;
    end
  end

  // OPERATION
  slot_t head;

  assign head = slot_q[head_q];
  assign install_op.valid = count_q != '0;

  always_comb begin
    install_op.op        = '0;
    install_op.op.kind   = head.release_op ? OP_RELEASE : OP_INSTALL;
    install_op.op.src    = SRC_MSHR;
    install_op.op.tag_id = TAG_ID_W'(head.idx);
    install_op.op.addr   = head.addr;
    install_op.op.size   = head.size;
    install_op.op.data   = head.payload;
    install_op.op.dirty  = head.dirty;
  end

endmodule
