// Sanitize write lanes

module slv_ras_sanitize
  import slv_pkg::*;
#(
    parameter int unsigned NUM_MPORTS  = 4,
    parameter int unsigned BLOCK_SHIFT = 28
) (
    input logic clk,
    input logic rst_n,

    input  logic                    dcm_ras_sanitize_valid,
    input  logic  [BLOCK_IDX_W-1:0] dcm_ras_sanitize_block,
    input  ways_e                   dcm_ras_sanitize_ways,
    input  logic  [  GRANULE_W-1:0] dcm_ras_sanitize_granule,
    output logic                    ras_dcm_sanitize_ready,
    output logic                    ras_dcm_sanitize_done,

    // One lane per memory port
    output logic [NUM_MPORTS-1:0]                 lane_valid,
    output logic [NUM_MPORTS-1:0][MEM_LINE_W-1:0] lane_line,
    output logic [NUM_MPORTS-1:0][MEM_LINE_W-1:0] lane_base,
    input  logic [NUM_MPORTS-1:0]                 lane_take,
    input  logic [NUM_MPORTS-1:0]                 port_sanitize_idle
);

  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned LANE_COUNT_W = BLOCK_LINES_SHIFT;
  localparam int unsigned GRANULE_LINES_SHIFT = 8 - LINE_SHIFT;

  typedef enum logic [1:0] {
    SANITIZE_IDLE,
    SANITIZE_MAP,
    SANITIZE_RUN,
    SANITIZE_DONE
  } sanitize_state_e;

  sanitize_state_e state_q;
  logic [BLOCK_IDX_W-1:0] block_q;
  ways_e ways_q;
  logic [GRANULE_W-1:0] granule_q;
  logic [LANE_COUNT_W-1:0] lane_last;
  logic [NUM_MPORTS-1:0] lane_active_q;
  logic [NUM_MPORTS-1:0][MEM_LINE_W-1:0] lane_base_q;
  logic [NUM_MPORTS-1:0][LANE_COUNT_W-1:0] lane_count_q;
  logic lanes_finished;

  // Sequence one sanitize
  assign ras_dcm_sanitize_ready = (state_q == SANITIZE_IDLE);
  assign lanes_finished = (lane_active_q == '0) && (&port_sanitize_idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SANITIZE_IDLE;
    end else begin
      unique case (state_q)
        SANITIZE_IDLE: if (dcm_ras_sanitize_valid) state_q <= SANITIZE_MAP;
        SANITIZE_MAP:  state_q <= SANITIZE_RUN;
        SANITIZE_RUN:  if (lanes_finished) state_q <= SANITIZE_DONE;
        SANITIZE_DONE: state_q <= SANITIZE_IDLE;
        default:       state_q <= SANITIZE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q   <= '0;
      ways_q    <= WAYS_1;
      granule_q <= '0;
    end else if ((state_q == SANITIZE_IDLE) && dcm_ras_sanitize_valid) begin
      block_q   <= dcm_ras_sanitize_block;
      ways_q    <= dcm_ras_sanitize_ways;
      granule_q <= dcm_ras_sanitize_granule;
    end
  end

  assign ras_dcm_sanitize_done = (state_q == SANITIZE_DONE);

  // Each lane covers one channel's share, a contiguous run of channel lines
  assign lane_last = LANE_COUNT_W'({LANE_COUNT_W{1'b1}} >> ((ways_q == WAYS_4) ? 2 :
      (ways_q == WAYS_2) ? 1 : 0));

  for (genvar port = 0; port < NUM_MPORTS; port++) begin : g_lane
    logic [DPA_LINE_W-1:0] first_line;
    logic [DPA_LINE_W-1:0] channel_in_set;
    channel_addr_t first_map;

    // Map the first line of this lane's channel
    assign channel_in_set = DPA_LINE_W'(port) & ((DPA_LINE_W'(1) << ((ways_q == WAYS_4) ? 2 :
        (ways_q == WAYS_2) ? 1 : 0)) - 1'b1);
    assign first_line = (DPA_LINE_W'(block_q) << BLOCK_LINES_SHIFT) |
        (channel_in_set << (GRANULE_W'(GRANULE_LINES_SHIFT) + granule_q));
    assign first_map = map_line(first_line, ways_q, granule_q, BLOCK_SHIFT, NUM_MPORTS);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_active_q[port] <= 1'b0;
        lane_base_q[port]   <= '0;
      end else if (state_q == SANITIZE_MAP) begin
        lane_active_q[port] <= (first_map.mport == MPORT_W'(port));
        lane_base_q[port]   <= first_map.mem_line;
      end else if (lane_take[port] && (lane_count_q[port] == lane_last)) begin
        lane_active_q[port] <= 1'b0;
      end
    end

    // Walk the lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_count_q[port] <= '0;
      end else if (state_q == SANITIZE_MAP) begin
        lane_count_q[port] <= '0;
      end else if (lane_take[port]) begin
        lane_count_q[port] <= lane_count_q[port] + 1'b1;
      end
    end

    assign lane_valid[port] = lane_active_q[port];
    assign lane_line[port]  = lane_base_q[port] | MEM_LINE_W'(lane_count_q[port]);
    assign lane_base[port]  = lane_base_q[port];
  end

endmodule
