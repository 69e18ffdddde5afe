// Patrol scrub walker

module slv_ras_scrub
  import slv_pkg::*;
#(
    parameter int unsigned NUM_MPORTS  = 4,
    parameter int unsigned BLOCK_SHIFT = 28
) (
    input logic clk,
    input logic rst_n,

    input  logic                  csr_ras_scrub_enable,
    input  logic [DPA_LINE_W-1:0] csr_ras_scrub_start,
    input  logic [DPA_LINE_W-1:0] csr_ras_scrub_end,
    input  logic [          15:0] csr_ras_scrub_interval,
    output logic [DPA_LINE_W-1:0] ras_csr_scrub_position,

    output logic                           ras_dcm_lookup_valid,
    output logic         [BLOCK_IDX_W-1:0] ras_dcm_lookup_block,
    input  logic                           dcm_ras_lookup_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // Owners, mode and the unsanitized bit do not affect a scrub read.
    input  block_entry_t                   dcm_ras_lookup_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read toward one memory port
    output logic                  scrub_valid,
    output logic [   MPORT_W-1:0] scrub_mport,
    output logic [MEM_LINE_W-1:0] scrub_line,
    input  logic                  scrub_take,
    input  logic                  scrub_done,
    input  logic                  scrub_error,

    output logic          scrub_record_valid,
    output error_record_t scrub_record
);

  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned BLOCK_FIELD_W = DPA_LINE_W - BLOCK_LINES_SHIFT;

  typedef enum logic [2:0] {
    SCRUB_OFF,
    SCRUB_CHECK,
    SCRUB_LOOKUP,
    SCRUB_MAP,
    SCRUB_ISSUE,
    SCRUB_WAIT
  } scrub_state_e;

  scrub_state_e state_q;
  logic [DPA_LINE_W-1:0] position_q;
  logic [15:0] timer_q;
  logic timer_due;
  logic running;
  logic restart_q;
  logic restart;
  logic cache_valid_q;
  logic [BLOCK_FIELD_W-1:0] cache_block_q;
  block_state_e cache_state_q;
  ways_e cache_ways_q;
  logic [GRANULE_W-1:0] cache_granule_q;
  logic [BLOCK_FIELD_W-1:0] position_block;
  logic position_outside;
  logic block_in_table;
  logic [DPA_LINE_W:0] next_block_line;
  logic [DPA_LINE_W-1:0] skip_position;
  logic [DPA_LINE_W-1:0] step_position;
  logic lookup_valid_q;
  logic [MPORT_W-1:0] mport_q;
  logic [MEM_LINE_W-1:0] mem_line_q;
  channel_addr_t position_map;
  logic record_valid_q;
  logic do_lookup;
  logic do_skip;
  logic do_map;

  assign running = csr_ras_scrub_enable && (csr_ras_scrub_interval != '0);
  assign restart = restart_q || !csr_ras_scrub_enable;
  assign timer_due = ({1'b0, timer_q} + 17'd1 >= {1'b0, csr_ras_scrub_interval});

  // Locate the position
  assign position_block = position_q[DPA_LINE_W-1:BLOCK_LINES_SHIFT];
  assign block_in_table = (DPA_LINE_W'(position_block) < DPA_LINE_W'(NUM_BLOCKS));
  assign position_outside = (position_q < csr_ras_scrub_start) || (position_q > csr_ras_scrub_end);
  assign next_block_line = {1'b0, position_block, {BLOCK_LINES_SHIFT{1'b0}}} +
      ((DPA_LINE_W + 1)'(1) << BLOCK_LINES_SHIFT);
  assign skip_position = (next_block_line > {1'b0, csr_ras_scrub_end}) ?
      csr_ras_scrub_start : next_block_line[DPA_LINE_W-1:0];
  assign step_position = (position_q >= csr_ras_scrub_end) ? csr_ras_scrub_start :
      position_q + 1'b1;

  // Lookups and reads share the interval, so a sweep over free blocks cannot flood the table
  always_comb begin
    do_lookup = 1'b0;
    do_skip   = 1'b0;
    do_map    = 1'b0;
    if ((state_q == SCRUB_CHECK) && running && !restart_q && !position_outside) begin
      if (!block_in_table) begin
        do_skip = 1'b1;
      end else if (!cache_valid_q || (cache_block_q != position_block)) begin
        do_lookup = timer_due;
      end else if (cache_state_q != BLOCK_ASSIGNED) begin
        do_skip = 1'b1;
      end else begin
        do_map = timer_due;
      end
    end
  end

  // Note a clear of ENABLE until the walk is back at its first line
  // A lookup or read in flight must still complete, and ENABLE may be set again before it does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
    end else if (state_q == SCRUB_OFF) begin
      restart_q <= 1'b0;
    end else if (!csr_ras_scrub_enable) begin
      restart_q <= 1'b1;
    end
  end

  // Sequence the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCRUB_OFF;
    end else begin
      unique case (state_q)
        SCRUB_OFF: if (running) state_q <= SCRUB_CHECK;
        SCRUB_CHECK: begin
          if (restart) begin
            state_q <= SCRUB_OFF;
          end else if (do_lookup) begin
            state_q <= SCRUB_LOOKUP;
          end else if (do_map) begin
            state_q <= SCRUB_MAP;
          end
        end
        SCRUB_LOOKUP: if (dcm_ras_lookup_valid) state_q <= restart ? SCRUB_OFF : SCRUB_CHECK;
        SCRUB_MAP: state_q <= SCRUB_ISSUE;
        SCRUB_ISSUE: if (scrub_take) state_q <= SCRUB_WAIT;
        SCRUB_WAIT: if (scrub_done) state_q <= restart ? SCRUB_OFF : SCRUB_CHECK;
        default: state_q <= SCRUB_OFF;
      endcase
    end
  end

  // Move the position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if ((state_q == SCRUB_OFF) || restart ||
                 ((state_q == SCRUB_CHECK) && position_outside)) begin
      position_q <= csr_ras_scrub_start;
    end else if (do_skip) begin
      position_q <= skip_position;
    end else if ((state_q == SCRUB_WAIT) && scrub_done) begin
      position_q <= step_position;
    end
  end

  assign ras_csr_scrub_position = position_q;

  // Pace reads and lookups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (do_lookup || scrub_take) begin
      timer_q <= '0;
    end else if (timer_q != '1) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // Look up each new block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= do_lookup;
    end
  end

  assign ras_dcm_lookup_valid = lookup_valid_q;
  assign ras_dcm_lookup_block = position_block[BLOCK_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_valid_q <= 1'b0;
    end else if (state_q == SCRUB_OFF) begin
      cache_valid_q <= 1'b0;
    end else if ((state_q == SCRUB_LOOKUP) && dcm_ras_lookup_valid) begin
      cache_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_block_q   <= '0;
      cache_state_q   <= BLOCK_FREE;
      cache_ways_q    <= WAYS_1;
      cache_granule_q <= '0;
    end else if ((state_q == SCRUB_LOOKUP) && dcm_ras_lookup_valid) begin
      cache_block_q   <= position_block;
      cache_state_q   <= dcm_ras_lookup_entry.state;
      cache_ways_q    <= dcm_ras_lookup_entry.ways;
      cache_granule_q <= dcm_ras_lookup_entry.granule;
    end
  end

  // Map the line to its channel
  assign position_map = map_line(
      position_q, cache_ways_q, cache_granule_q, BLOCK_SHIFT, NUM_MPORTS
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mport_q    <= '0;
      mem_line_q <= '0;
    end else if (state_q == SCRUB_MAP) begin
      mport_q    <= position_map.mport;
      mem_line_q <= position_map.mem_line;
    end
  end

  assign scrub_valid = (state_q == SCRUB_ISSUE);
  assign scrub_mport = mport_q;
  assign scrub_line  = mem_line_q;

  // Report a failed read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= (state_q == SCRUB_WAIT) && scrub_error;
    end
  end

  always_comb begin
    scrub_record = '0;
    scrub_record.code = ERR_SCRUB;
    scrub_record.mport = mport_q;
    scrub_record.mem_line = mem_line_q;
  end

  assign scrub_record_valid = record_valid_q;

endmodule
