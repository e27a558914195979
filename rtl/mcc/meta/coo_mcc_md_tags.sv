// M1 tag compare, RRIP victim choice and set state of the metadata cache.
module coo_mcc_md_tags
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                rd_en,           // M0 reads the tags of rd_set
    input  md_set_t                             rd_set,
    input  logic                                m1_valid,
    input  md_kind_t                            m1_kind,
    input  page_t                               m1_page,
    input  md_way_t                             m1_way,
    input  logic                                lock_valid,
    input  page_t                               lock_page,
    input  logic                                invalidate_all,
    input  logic                                dirty_wr,        // M4 sets or clears one dirty bit
    input  md_set_t                             dirty_set,
    input  md_way_t                             dirty_way,
    input  logic                                dirty_value,
    output logic                                hit,
    output md_way_t                             hit_way,
    output md_way_t                             victim_way,
    output logic                                victim_dirty,    // victim holds a dirty entry
    output page_t                               victim_page,
    output page_t                               walk_page,
    output logic     [MD_SETS-1:0][MD_WAYS-1:0] valid_bits,
    output logic     [MD_SETS-1:0][MD_WAYS-1:0] dirty_bits
);

  localparam int unsigned SET_TAGS_W = MD_WAYS * MD_TAG_W;

  typedef logic [MD_WAYS-1:0][MD_TAG_W-1:0] set_tags_t;

  logic      [MD_SETS-1:0][MD_WAYS-1:0][RRPV_W-1:0] rrpv;
  set_tags_t                                        ram_tags;
  set_tags_t                                        tags;
  logic                                             tag_wr;
  set_tags_t                                        tag_wr_data;
  set_tags_t                                        tag_wr_mask;
  logic                                             fwd_valid;
  md_set_t                                          fwd_set;
  md_way_t                                          fwd_way;
  md_tag_t                                          fwd_tag;
  md_set_t                                          set;
  md_tag_t                                          tag;
  logic      [MD_WAYS-1:0]                          match;
  logic      [MD_WAYS-1:0]                          candidate;
  logic      [ RRPV_W-1:0]                          max_rrpv;
  logic      [ RRPV_W-1:0]                          age;
  logic                                             install;

  assign set = page_set(m1_page);
  assign tag = page_tag(m1_page);
  assign install = m1_valid && m1_kind == MD_INSTALL;

  // TAG ARRAY
  coo_ram_1r1w #(
      .DEPTH(MD_SETS),
      .WIDTH(SET_TAGS_W)
  ) u_tag_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(ram_tags),
      .wr_en  (tag_wr),
      .wr_addr(set),
      .wr_data(tag_wr_data),
      .wr_mask(tag_wr_mask)
  );

  // The tag written in the cycle of this op's read is missing from the RAM data.
  always_comb begin
    tags = ram_tags;
    if (fwd_valid && fwd_set == set) begin
      tags[fwd_way] = fwd_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
    end else begin
      fwd_valid <= tag_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_wr) begin
      fwd_set <= set;
      fwd_way <= victim_way;
      fwd_tag <= tag;
    end
  end

  // COMPARE
  always_comb begin
    for (int way = 0; way < MD_WAYS; way++) begin
      match[way] = valid_bits[set][way] && tags[way] == tag;
    end
  end

  assign hit = |match;

  always_comb begin
    hit_way = '0;
    for (int way = MD_WAYS - 1; way >= 0; way--) begin
      if (match[way]) begin
        hit_way = md_way_t'(way);
      end
    end
  end

  assign walk_page = {tags[m1_way], set};

  // VICTIM
  // The locked page stays resident until the repack engine installs or unlocks it.
  always_comb begin
    for (int way = 0; way < MD_WAYS; way++) begin
      candidate[way] = !(lock_valid && valid_bits[set][way] && {tags[way], set} == lock_page);
    end
  end

  always_comb begin
    logic found_free;
    found_free = 1'b0;
    max_rrpv   = '0;
    victim_way = '0;
    for (int way = 0; way < MD_WAYS; way++) begin
      if (candidate[way] && valid_bits[set][way] && rrpv[set][way] > max_rrpv) begin
        max_rrpv = rrpv[set][way];
      end
    end
    for (int way = MD_WAYS - 1; way >= 0; way--) begin
      if (candidate[way] && rrpv[set][way] == max_rrpv) begin
        victim_way = md_way_t'(way);
      end
    end

    // A free way is taken first and ages nobody.
    for (int way = MD_WAYS - 1; way >= 0; way--) begin
      if (candidate[way] && !valid_bits[set][way]) begin
        victim_way = md_way_t'(way);
        found_free = 1'b1;
      end
    end
    age = found_free ? '0 : RRPV_MAX - max_rrpv;
  end

  assign victim_dirty = valid_bits[set][victim_way] && dirty_bits[set][victim_way];
  assign victim_page = {tags[victim_way], set};

  // SET STATE UPDATE
  assign tag_wr = install;

  always_comb begin
    tag_wr_data = '0;
    tag_wr_mask = '0;
    tag_wr_data[victim_way] = tag;
    tag_wr_mask[victim_way] = '1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_bits <= '0;
    end else if (invalidate_all) begin
      valid_bits <= '0;
    end else if (install) begin
      valid_bits[set][victim_way] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrpv <= '0;
    end else if (install) begin
      for (int way = 0; way < MD_WAYS; way++) begin
        if (md_way_t'(way) == victim_way) begin
          rrpv[set][way] <= RRPV_INSERT;
        end else if (candidate[way] && valid_bits[set][way]) begin
          rrpv[set][way] <= rrpv[set][way] + age;
        end
      end
    end else if (m1_valid && m1_kind == MD_LOOKUP && hit) begin
      rrpv[set][hit_way] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_bits <= '0;
    end else if (invalidate_all) begin
      dirty_bits <= '0;
    end else if (dirty_wr) begin
      dirty_bits[dirty_set][dirty_way] <= dirty_value;
    end
  end

endmodule
