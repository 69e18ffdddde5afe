// Snoop filter lookup cover points

module slv_sf_decide_cov
  import slv_pkg::*;
#(
    parameter int unsigned WAYS = 8,
    parameter int unsigned WAY_W = 12,
    parameter int unsigned MARK_BIT = WAY_W - 1
) (
    input logic                             clk,
    input logic                             decide_valid_s3,
    input logic                             decide_reset_s3,
    input logic                             decide_flush_s3,
    input sf_lookup_t                       decide_lookup_s3,
    input logic       [WAYS-1:0][WAY_W-1:0] decide_row_s3,
    input logic       [WAYS-1:0]            decide_hit_s3,
    input logic       [WAYS-1:0]            decide_free_s3,
    input logic                             evict_free_s3
);

  typedef enum int {
    WAY_HIT,
    WAY_HIT_MARKED,
    WAY_MISS_FREE,
    WAY_MISS_FULL,
    WAY_MISS_FULL_NO_RECORD
  } way_case_e;

  // What each read lookup found in its set
  covergroup cg_sf_lookup with function sample (op_e op, way_case_e way_case);
    cp_op: coverpoint op {bins rdnc = {OP_RDNC}; bins rds = {OP_RDS}; bins rde = {OP_RDE};}
    cp_way: coverpoint way_case {
      bins hit = {WAY_HIT};
      bins hit_marked = {WAY_HIT_MARKED};
      bins miss_free_way = {WAY_MISS_FREE};
      bins miss_full_set = {WAY_MISS_FULL};
      bins miss_no_eviction_record = {WAY_MISS_FULL_NO_RECORD};
    }
    op_x_way: cross cp_op, cp_way;
  endgroup

  // Walker passes through the set pipeline
  covergroup cg_sf_walk with function sample (bit reset_pass, bit flush);
    cp_port_reset_walk: coverpoint reset_pass {bins yes = {1};}
    cp_flush_walk: coverpoint flush {bins yes = {1};}
  endgroup

  cg_sf_lookup cov_lookup = new();
  cg_sf_walk   cov_walk = new();

  // Read the mark from the top bit of the used way record, below any padding
  function automatic way_case_e way_case_of();
    for (int way = 0; way < WAYS; way++) begin
      if (decide_hit_s3[way]) return decide_row_s3[way][MARK_BIT] ? WAY_HIT_MARKED : WAY_HIT;
    end
    if (decide_free_s3 != '0) return WAY_MISS_FREE;
    return evict_free_s3 ? WAY_MISS_FULL : WAY_MISS_FULL_NO_RECORD;
  endfunction

  always @(posedge clk) begin
    if (decide_valid_s3) begin
      if (decide_reset_s3 || decide_flush_s3) begin
        cov_walk.sample(decide_reset_s3, decide_flush_s3);
      end else if (decide_lookup_s3.op inside {OP_RDNC, OP_RDS, OP_RDE}) begin
        cov_lookup.sample(decide_lookup_s3.op, way_case_of());
      end
    end
  end

endmodule
