// Decoder range registers

module slv_csr_range
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned BT_BLOCKS = 2048
) (
    input logic clk,
    input logic rst_n,

    // Staging writes from the register decode
    input logic                  stage_base_lo_write,
    input logic                  stage_base_hi_write,
    input logic                  stage_limit_lo_write,
    input logic                  stage_limit_hi_write,
    input logic                  stage_dpa_base_write,
    input logic                  stage_enable_write,
    input logic                  stage_select_write,
    input logic                  commit_write,
    input logic [APB_DATA_W-1:0] write_data,

    // Staged values for read-back
    output logic [HPA_BLOCK_W-1:0] stage_hpa_base,
    output logic [HPA_BLOCK_W-1:0] stage_hpa_limit,
    output logic [BLOCK_IDX_W-1:0] stage_dpa_base,
    output logic                   stage_enable,
    output logic [     HOST_W-1:0] stage_host,
    output logic [    RANGE_W-1:0] stage_range,
    output logic [            3:0] commit_result,

    input  logic   [NUM_HOSTS-1:0]                      dcm_csr_host_coherent,
    output range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_dec_range,

    output logic   range_event_valid,
    output event_t range_event
);

  localparam int unsigned SPAN_W = BLOCK_IDX_W + 1;
  localparam int unsigned HIGH_W = HPA_BLOCK_W - APB_DATA_W;
  localparam int unsigned INFO_W = $bits(range_event.info);

  // Commit results
  localparam logic [3:0] RANGE_ACCEPTED = 4'd0;
  localparam logic [3:0] RANGE_HPA_OVERLAP = 4'd1;
  localparam logic [3:0] RANGE_DPA_OVERLAP = 4'd2;
  localparam logic [3:0] RANGE_HOST_COHERENT = 4'd3;
  localparam logic [3:0] RANGE_BAD_HOST = 4'd4;
  localparam logic [3:0] RANGE_BAD_BOUNDS = 4'd5;

  logic [HPA_BLOCK_W-1:0] stage_hpa_base_q;
  logic [HPA_BLOCK_W-1:0] stage_hpa_limit_q;
  logic [BLOCK_IDX_W-1:0] stage_dpa_base_q;
  logic stage_enable_q;
  logic [HOST_W-1:0] stage_host_q;
  logic [RANGE_W-1:0] stage_range_q;
  logic [HPA_BLOCK_W:0] stage_difference;
  logic [SPAN_W-1:0] stage_span_q;
  logic stage_empty_q;
  logic [SPAN_W:0] stage_dpa_end;
  logic [3:0] result_q;
  logic [3:0] check_result;
  logic host_known;
  logic host_coherent;
  logic [RANGES_PER_HOST-1:0] hpa_overlap;
  logic [RANGES_PER_HOST-1:0] dpa_overlap;
  logic commit_accept;
  logic event_valid_l;
  event_t event_l;

  range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] range_q;
  logic [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0][BLOCK_IDX_W-1:0] dpa_end_q;
  range_t [RANGES_PER_HOST-1:0] host_ranges;
  logic [RANGES_PER_HOST-1:0][BLOCK_IDX_W-1:0] host_dpa_ends;

  // Stage the words of a range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_hpa_base_q <= '0;
    end else if (stage_base_lo_write || stage_base_hi_write) begin
      if (stage_base_lo_write) stage_hpa_base_q[APB_DATA_W-1:0] <= write_data;
      if (stage_base_hi_write) stage_hpa_base_q[HPA_BLOCK_W-1:APB_DATA_W] <= write_data[HIGH_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_hpa_limit_q <= '0;
    end else if (stage_limit_lo_write || stage_limit_hi_write) begin
      if (stage_limit_lo_write) stage_hpa_limit_q[APB_DATA_W-1:0] <= write_data;
      if (stage_limit_hi_write) begin
        stage_hpa_limit_q[HPA_BLOCK_W-1:APB_DATA_W] <= write_data[HIGH_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_dpa_base_q <= '0;
    end else if (stage_dpa_base_write) begin
      stage_dpa_base_q <= write_data[BLOCK_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_enable_q <= 1'b0;
    end else if (stage_enable_write) begin
      stage_enable_q <= write_data[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_host_q  <= '0;
      stage_range_q <= '0;
    end else if (stage_select_write) begin
      stage_host_q  <= write_data[8+:HOST_W];
      stage_range_q <= write_data[RANGE_W-1:0];
    end
  end

  assign stage_hpa_base   = stage_hpa_base_q;
  assign stage_hpa_limit  = stage_hpa_limit_q;
  assign stage_dpa_base   = stage_dpa_base_q;
  assign stage_enable     = stage_enable_q;
  assign stage_host       = stage_host_q;
  assign stage_range      = stage_range_q;

  // Register the span one cycle ahead, because a commit comes at least two cycles after a staging write
  assign stage_difference = {1'b0, stage_hpa_limit_q} - {1'b0, stage_hpa_base_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_span_q  <= '0;
      stage_empty_q <= 1'b0;
    end else begin
      stage_span_q  <= ((stage_difference >> SPAN_W) != '0) ? '1 : stage_difference[SPAN_W-1:0];
      stage_empty_q <= stage_difference[HPA_BLOCK_W];
    end
  end

  assign stage_dpa_end = {1'b0, SPAN_W'(stage_dpa_base_q)} + {1'b0, stage_span_q};

  // Compare against the other enabled ranges of the host
  assign host_known = ({1'b0, stage_host_q} < (HOST_W + 1)'(NUM_HOSTS));

  always_comb begin
    host_ranges   = '0;
    host_dpa_ends = '0;
    host_coherent = 1'b0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (stage_host_q == HOST_W'(host)) begin
        host_ranges   = range_q[host];
        host_dpa_ends = dpa_end_q[host];
        host_coherent = dcm_csr_host_coherent[host];
      end
    end
  end

  for (genvar index = 0; index < RANGES_PER_HOST; index++) begin : g_overlap
    logic other_enabled;

    assign other_enabled = host_ranges[index].enable && (stage_range_q != RANGE_W'(index));
    assign hpa_overlap[index] = other_enabled &&
        (stage_hpa_base_q <= host_ranges[index].hpa_limit) &&
        (host_ranges[index].hpa_base <= stage_hpa_limit_q);
    assign dpa_overlap[index] = other_enabled &&
        (stage_dpa_base_q <= host_dpa_ends[index]) &&
        ((SPAN_W + 1)'(host_ranges[index].dpa_base) <= stage_dpa_end);
  end

  always_comb begin
    check_result = RANGE_ACCEPTED;
    if (!host_known) begin
      check_result = RANGE_BAD_HOST;
    end else if (host_coherent) begin
      check_result = RANGE_HOST_COHERENT;
    end else if (stage_enable_q) begin
      if (stage_empty_q || (stage_dpa_end >= (SPAN_W + 1)'(BT_BLOCKS))) begin
        check_result = RANGE_BAD_BOUNDS;
      end else if (hpa_overlap != '0) begin
        check_result = RANGE_HPA_OVERLAP;
      end else if (dpa_overlap != '0) begin
        check_result = RANGE_DPA_OVERLAP;
      end
    end
  end

  assign commit_accept = commit_write && (check_result == RANGE_ACCEPTED);

  // Commit the staged range
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    for (genvar index = 0; index < RANGES_PER_HOST; index++) begin : g_range
      logic selected;

      assign selected = commit_accept && (stage_host_q == HOST_W'(host)) &&
          (stage_range_q == RANGE_W'(index));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          range_q[host][index]   <= '0;
          dpa_end_q[host][index] <= '0;
        end else if (selected) begin
          range_q[host][index] <= '{
              enable: stage_enable_q,
              hpa_base: stage_hpa_base_q,
              hpa_limit: stage_hpa_limit_q,
              dpa_base: stage_dpa_base_q
          };
          dpa_end_q[host][index] <= BLOCK_IDX_W'(stage_dpa_end);
        end
      end
    end
  end

  assign csr_dec_range = range_q;

  // Keep the last result for software
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= RANGE_ACCEPTED;
    end else if (commit_write) begin
      result_q <= check_result;
    end
  end

  assign commit_result = result_q;

  // Log a refusal
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_l <= 1'b0;
    end else begin
      event_valid_l <= commit_write && !commit_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_l <= '0;
    end else if (commit_write && !commit_accept) begin
      event_l.code <= EVT_RANGE_REFUSED;
      event_l.host <= stage_host_q;
      event_l.info <= INFO_W'({stage_range_q, 4'b0000, check_result});
    end
  end

  assign range_event_valid = event_valid_l;
  assign range_event = event_l;

endmodule
