// T0 fixed-priority arbiter and initialization walk of the tag pipeline.
module coo_tp_arb
  import coo_pkg::*;
  import coo_tp_pkg::*;
#(
    parameter int unsigned SOURCES = 5
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    accept,     // T1 is loaded at this edge
    input  logic      [SOURCES-1:0] src_valid,  // index 0 has the highest priority
    input  op_t       [SOURCES-1:0] src_op,
    output logic      [SOURCES-1:0] src_ready,
    output stage_op_t               granted,
    output logic                    init_done
);

  localparam int unsigned ENGINE_PORT = 0;

  logic [  SET_W-1:0] init_set;
  logic               init_last;
  logic [SOURCES-1:0] pick;
  op_t                init_op;

  // INITIALIZATION WALK
  assign init_last = init_set == SET_W'(SETS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_set  <= '0;
      init_done <= 1'b0;
    end else if (!init_done && accept) begin
      init_set  <= init_set + SET_W'(1);
      init_done <= init_last;
    end
  end

  always_comb begin
    init_op      = '0;
    init_op.kind = OP_INIT;
    init_op.src  = SRC_INIT;
    init_op.addr = line_addr_t'({init_set, SB_LINE_W'(0)});
  end

  // SOURCE PRIORITY
  always_comb begin
    pick = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (src_valid[source] && pick == '0) begin
        pick[source] = 1'b1;
      end
    end
  end

  assign src_ready = (accept && init_done) ? pick : '0;

  always_comb begin
    granted = '0;
    if (!init_done) begin
      granted.valid = accept;
      granted.op    = init_op;
    end else begin
      granted.valid       = accept && (pick != '0);
      granted.from_engine = pick[ENGINE_PORT];
      for (int source = 0; source < SOURCES; source++) begin
        if (pick[source]) begin
          granted.op = src_op[source];
        end
      end
    end
  end

endmodule
