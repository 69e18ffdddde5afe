// Snoop filter walkers

module slv_sf_walk
  import slv_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned SETS      = 1024,
    localparam int unsigned SET_W     = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Clear after reset
    output logic             walk_init_active,
    output logic [SET_W-1:0] walk_init_set,
    output logic             sf_init_done,

    // Port reset
    input  logic [NUM_HOSTS-1:0] hport_sf_reset_active,
    input  logic [NUM_HOSTS-1:0] hport_sf_host_busy,
    output logic [NUM_HOSTS-1:0] sf_hport_busy,

    // Block flush
    input  logic                   dcm_sf_flush_valid,
    input  logic [BLOCK_IDX_W-1:0] dcm_sf_flush_block,
    output logic                   sf_dcm_flush_done,

    // Set operations through the filter pipeline
    input  logic                   table_free_s0,
    output logic                   walk_valid_s0,
    output logic                   walk_flush_s0,
    output logic [      SET_W-1:0] walk_set_s0,
    output logic [  NUM_HOSTS-1:0] walk_hosts_s0,
    output logic [BLOCK_IDX_W-1:0] walk_block,
    input  logic                   lookup_walk_grant_s0,

    // Progress of the operations
    input logic             lookup_walk_more_valid_s3,
    input logic [SET_W-1:0] lookup_walk_more_set_s3,
    input logic             lookup_reset_busy,
    input logic             lookup_flush_busy,
    input logic             lookup_walk_block_busy,
    input logic             table_walk_block_busy
);

  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS - 1);

  // Clear every set after reset
  logic init_active_q;
  logic init_done_q;
  logic [SET_W-1:0] init_set_q;
  logic init_last;

  assign init_last = init_active_q && (init_set_q == LAST_SET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_done_q <= 1'b0;
      init_set_q <= '0;
    end else if (init_active_q) begin
      init_active_q <= !init_last;
      init_done_q <= init_last;
      init_set_q <= init_set_q + 1'b1;
    end
  end

  assign walk_init_active = init_active_q;
  assign walk_init_set = init_set_q;
  assign sf_init_done = init_done_q;

  // Remove reset hosts, one pass over the sets for every group that joins together
  typedef enum logic [1:0] {
    HOST_IDLE  = 2'd0,
    HOST_WAIT  = 2'd1,
    HOST_WALK  = 2'd2,
    HOST_CLEAN = 2'd3
  } host_state_e;

  host_state_e [NUM_HOSTS-1:0] host_state_q;
  logic [NUM_HOSTS-1:0] host_join;
  logic pass_active_q;
  logic pass_issued_q;
  logic [SET_W-1:0] pass_set_q;
  logic [NUM_HOSTS-1:0] pass_hosts_q;
  logic pass_start;
  logic pass_end;
  logic reset_request_s0;
  logic reset_grant_s0;

  // Hold the port in reset from its first cycle until the host's pass has ended
  // Busy follows reset active without a register, because the walk sees a reset only a cycle
  // later and a one-cycle reset of an idle port would otherwise end before the walk knew of it.
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      host_join[host] = (host_state_q[host] == HOST_WAIT) && hport_sf_reset_active[host]
          && !hport_sf_host_busy[host];
      sf_hport_busy[host] = hport_sf_reset_active[host] && (host_state_q[host] != HOST_CLEAN);
    end
  end

  assign pass_start = init_done_q && !pass_active_q && (host_join != '0);
  assign pass_end = pass_active_q && pass_issued_q && !lookup_reset_busy;
  assign reset_request_s0 = pass_active_q && !pass_issued_q;
  assign reset_grant_s0 = lookup_walk_grant_s0 && reset_request_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state_q <= '{default: HOST_IDLE};
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        case (host_state_q[host])
          HOST_IDLE: begin
            if (hport_sf_reset_active[host]) begin
              host_state_q[host] <= HOST_WAIT;
            end
          end
          HOST_WAIT: begin
            if (pass_start && host_join[host]) begin
              host_state_q[host] <= HOST_WALK;
            end
          end
          HOST_WALK: begin
            if (pass_end) begin
              host_state_q[host] <= HOST_CLEAN;
            end
          end
          default: begin
            if (!hport_sf_reset_active[host]) begin
              host_state_q[host] <= HOST_IDLE;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q <= 1'b0;
      pass_issued_q <= 1'b0;
      pass_set_q <= '0;
    end else if (pass_start) begin
      pass_active_q <= 1'b1;
      pass_issued_q <= 1'b0;
      pass_set_q <= '0;
    end else if (pass_end) begin
      pass_active_q <= 1'b0;
    end else if (reset_grant_s0) begin
      pass_issued_q <= (pass_set_q == LAST_SET);
      pass_set_q <= pass_set_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_hosts_q <= host_join;
    end
  end

  // Flush one block, revisiting a set while it still holds lines of the block
  typedef enum logic [1:0] {
    FLUSH_IDLE  = 2'd0,
    FLUSH_WALK  = 2'd1,
    FLUSH_DRAIN = 2'd2,
    FLUSH_DONE  = 2'd3
  } flush_state_e;

  flush_state_e flush_state_q;
  logic [SET_W-1:0] flush_set_q;
  logic [BLOCK_IDX_W-1:0] flush_block_q;
  logic flush_request_s0;
  logic flush_grant_s0;
  logic flush_revisit;
  logic flush_settled;

  assign flush_request_s0 = (flush_state_q == FLUSH_WALK) && table_free_s0;
  assign flush_grant_s0 = lookup_walk_grant_s0 && !reset_request_s0;
  assign flush_settled = !lookup_flush_busy && !lookup_walk_block_busy && !table_walk_block_busy;

  // Step back only to a set behind the walk position. A report for a later set needs nothing,
  // because the walk reaches that set again, and obeying it would skip a revisit still waiting.
  assign flush_revisit = lookup_walk_more_valid_s3 && (lookup_walk_more_set_s3 < flush_set_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state_q <= FLUSH_IDLE;
      flush_set_q   <= '0;
    end else begin
      case (flush_state_q)
        FLUSH_IDLE: begin
          if (init_done_q && dcm_sf_flush_valid) begin
            flush_state_q <= FLUSH_WALK;
            flush_set_q   <= '0;
          end
        end
        FLUSH_WALK: begin
          if (flush_revisit) begin
            flush_set_q <= lookup_walk_more_set_s3;
          end else if (flush_grant_s0) begin
            flush_set_q <= flush_set_q + 1'b1;
            if (flush_set_q == LAST_SET) begin
              flush_state_q <= FLUSH_DRAIN;
            end
          end
        end
        FLUSH_DRAIN: begin
          if (lookup_walk_more_valid_s3) begin
            flush_state_q <= FLUSH_WALK;
            flush_set_q   <= lookup_walk_more_set_s3;
          end else if (flush_settled) begin
            flush_state_q <= FLUSH_DONE;
          end
        end
        default: begin
          if (!dcm_sf_flush_valid) begin
            flush_state_q <= FLUSH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((flush_state_q == FLUSH_IDLE) && dcm_sf_flush_valid) begin
      flush_block_q <= dcm_sf_flush_block;
    end
  end

  assign sf_dcm_flush_done = (flush_state_q == FLUSH_DONE) && dcm_sf_flush_valid;

  // Offer one operation, a reset pass ahead of the flush
  assign walk_valid_s0 = reset_request_s0 || flush_request_s0;
  assign walk_flush_s0 = !reset_request_s0;
  assign walk_set_s0 = reset_request_s0 ? pass_set_q : flush_set_q;
  assign walk_hosts_s0 = pass_hosts_q;
  assign walk_block = flush_block_q;

endmodule
