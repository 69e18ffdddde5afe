// Back-invalidate emission for one host

module slv_sf_bisnp
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE        = 0,
    parameter  int unsigned NUM_PIPES   = 2,
    parameter  int unsigned BIT_ENTRIES = 16,
    parameter  int unsigned BLOCK_SHIFT = 28,
    localparam int unsigned TABLE_IDX_W = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Table entries still to send to this host
    input logic [BIT_ENTRIES-1:0]                 table_unsent_b0,
    input logic [BIT_ENTRIES-1:0][DPA_LINE_W-1:0] table_line,

    // Decoder ranges of this host
    input range_t [RANGES_PER_HOST-1:0] csr_sf_range,

    // Entry taken into the pipeline
    output logic                   bisnp_pick_valid_b0,
    output logic [TABLE_IDX_W-1:0] bisnp_pick_index_b0,

    // Host port
    output logic       sf_hport_bisnp_valid,
    output bisnp_msg_t sf_hport_bisnp,
    input  logic       hport_sf_bisnp_take
);

  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned HPA_BLOCK_USED_W = HPA_LINE_W - BLOCK_LINES_SHIFT;
  localparam logic PIPE_BIT = (NUM_PIPES > 1) ? PIPE[0] : 1'b0;

  // Hold every stage while the host port has not taken the output
  logic advance_b3;
  logic pick_valid_b0;
  logic [TABLE_IDX_W-1:0] pick_index_b0;
  /* verilator lint_off UNUSEDSIGNAL */  // The pick needs the grant index only.
  logic [BIT_ENTRIES-1:0] pick_grant_b0;
  /* verilator lint_on UNUSEDSIGNAL */

  logic valid_b3;

  assign advance_b3 = !valid_b3 || hport_sf_bisnp_take;

  // B0: pick an entry round-robin
  slv_rr_arb #(
      .N(BIT_ENTRIES)
  ) u_pick_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (table_unsent_b0),
      .arb_advance    (advance_b3),
      .arb_grant      (pick_grant_b0),
      .arb_grant_idx  (pick_index_b0),
      .arb_grant_valid(pick_valid_b0)
  );

  assign bisnp_pick_valid_b0 = advance_b3 && pick_valid_b0;
  assign bisnp_pick_index_b0 = pick_index_b0;

  // B0: offset of the block from each range base, and the span of each range
  logic valid_b1;
  logic [TABLE_IDX_W-1:0] index_b1;
  logic [BLOCK_LINES_SHIFT-1:0] offset_b1;
  logic [RANGES_PER_HOST-1:0] enable_b1;
  logic [RANGES_PER_HOST-1:0] below_b1;
  logic [RANGES_PER_HOST-1:0][BLOCK_IDX_W-1:0] distance_b1;
  logic [RANGES_PER_HOST-1:0] span_negative_b1;
  logic [RANGES_PER_HOST-1:0] span_wide_b1;
  logic [RANGES_PER_HOST-1:0][BLOCK_IDX_W-1:0] span_low_b1;
  logic [RANGES_PER_HOST-1:0][HPA_BLOCK_USED_W-1:0] base_b1;

  logic [DPA_LINE_W-1:0] pick_line_b0;
  logic [BLOCK_IDX_W-1:0] pick_block_b0;
  logic [RANGES_PER_HOST-1:0] range_below_b0;
  logic [RANGES_PER_HOST-1:0][BLOCK_IDX_W-1:0] range_distance_b0;
  logic [RANGES_PER_HOST-1:0] range_span_negative_b0;
  logic [RANGES_PER_HOST-1:0][HPA_BLOCK_W-1:0] range_span_b0;

  assign pick_line_b0  = table_line[pick_index_b0];
  assign pick_block_b0 = BLOCK_IDX_W'(pick_line_b0 >> BLOCK_LINES_SHIFT);

  always_comb begin
    for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
      {range_below_b0[range], range_distance_b0[range]} = {1'b0, pick_block_b0}
          - {1'b0, csr_sf_range[range].dpa_base};
      {range_span_negative_b0[range], range_span_b0[range]} = {1'b0, csr_sf_range[range].hpa_limit}
          - {1'b0, csr_sf_range[range].hpa_base};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b1 <= 1'b0;
    end else if (advance_b3) begin
      valid_b1 <= pick_valid_b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_b3 && pick_valid_b0) begin
      index_b1  <= pick_index_b0;
      offset_b1 <= pick_line_b0[BLOCK_LINES_SHIFT-1:0];
      for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
        enable_b1[range] <= csr_sf_range[range].enable;
        below_b1[range] <= range_below_b0[range];
        distance_b1[range] <= range_distance_b0[range];
        span_negative_b1[range] <= range_span_negative_b0[range];
        span_wide_b1[range] <= |range_span_b0[range][HPA_BLOCK_W-1:BLOCK_IDX_W];
        span_low_b1[range] <= range_span_b0[range][BLOCK_IDX_W-1:0];
        base_b1[range] <= csr_sf_range[range].hpa_base[HPA_BLOCK_USED_W-1:0];
      end
    end
  end

  // B1: take the range that holds the block
  // Ranges of one host never overlap in device blocks, so the lowest hit is the only one.
  logic valid_b2;
  logic [TABLE_IDX_W-1:0] index_b2;
  logic [BLOCK_LINES_SHIFT-1:0] offset_b2;
  logic [HPA_BLOCK_USED_W-1:0] base_b2;
  logic [BLOCK_IDX_W-1:0] distance_b2;

  logic [RANGES_PER_HOST-1:0] range_hit_b1;
  logic [HPA_BLOCK_USED_W-1:0] hit_base_b1;
  logic [BLOCK_IDX_W-1:0] hit_distance_b1;

  always_comb begin
    hit_base_b1 = '0;
    hit_distance_b1 = '0;
    for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
      range_hit_b1[range] = enable_b1[range] && !below_b1[range] && !span_negative_b1[range]
          && (span_wide_b1[range] || (distance_b1[range] <= span_low_b1[range]));
    end
    for (int range = RANGES_PER_HOST - 1; range >= 0; range--) begin
      if (range_hit_b1[range]) begin
        hit_base_b1 = base_b1[range];
        hit_distance_b1 = distance_b1[range];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b2 <= 1'b0;
    end else if (advance_b3) begin
      valid_b2 <= valid_b1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_b3 && valid_b1) begin
      index_b2 <= index_b1;
      offset_b2 <= offset_b1;
      base_b2 <= hit_base_b1;
      distance_b2 <= hit_distance_b1;
    end
  end

  // B2: add the host block
  bisnp_msg_t message_b3;
  bisnp_msg_t message_b2;
  logic [HPA_BLOCK_USED_W-1:0] host_block_b2;

  assign host_block_b2 = base_b2 + HPA_BLOCK_USED_W'(distance_b2);

  always_comb begin
    message_b2.tag = TAG_W'({PIPE_BIT, BI_LOCAL_W'(index_b2)});
    message_b2.opcode = BISNP_BIINV;
    message_b2.addr = {host_block_b2, offset_b2};
  end

  // B3: hold the message for the host port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b3 <= 1'b0;
    end else if (advance_b3) begin
      valid_b3 <= valid_b2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_b3 && valid_b2) begin
      message_b3 <= message_b2;
    end
  end

  assign sf_hport_bisnp_valid = valid_b3;
  assign sf_hport_bisnp = message_b3;

endmodule
