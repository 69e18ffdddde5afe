// Tracker completion and filter events

module slv_trk_event
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE         = 0,
    parameter  int unsigned ENTRIES      = 128,
    parameter  int unsigned NUM_MPORTS   = 4,
    parameter  int unsigned RETIRE_LANES = 2,
    localparam int unsigned LOCAL_W      = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned MPORT_LANES  = 2 * NUM_MPORTS,
    localparam int unsigned LANES        = MPORT_LANES + RETIRE_LANES,
    localparam int unsigned FREES        = NUM_MPORTS + RETIRE_LANES
) (
    // Memory completions, filtered by pipeline
    input logic      [NUM_MPORTS-1:0] mport_trk_rd_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read errors travel as slot poison, and the entry bits above the local index carry only
    // the pipeline.
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_rd_done,
    input logic      [NUM_MPORTS-1:0] mport_trk_wr_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_wr_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Filter outcomes and back-invalidate completion
    input logic                       sf_trk_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The entry bits above the local index carry only the pipeline, and the victim goes elsewhere.
    input sf_result_t                 sf_trk_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       sf_trk_bi_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The entry bits above the local index carry only the pipeline.
    input logic       [TRK_IDX_W-1:0] sf_trk_bi_done_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entry table view
    input logic [ENTRIES-1:0]             entry_coherent_read,
    input logic [ENTRIES-1:0]             entry_evict,
    input logic [ENTRIES-1:0]             entry_held,
    input logic [ENTRIES-1:0]             entry_lookup,
    input logic [ENTRIES-1:0]             entry_write,
    input logic [ENTRIES-1:0][HOST_W-1:0] entry_host,

    // Retirements of coherent reads and refused WrBacks
    input logic [RETIRE_LANES-1:0]              retire_valid_e,
    /* verilator lint_off UNUSEDSIGNAL */
    // The low index bits of a retirement are its lane.
    input logic [RETIRE_LANES-1:0][LOCAL_W-1:0] retire_index_e,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [     ENTRIES-1:0]              retire_set_e,

    // Memory completions per entry
    output logic [ENTRIES-1:0] read_done_e,
    output logic [ENTRIES-1:0] write_done_e,
    output logic [ENTRIES-1:0] write_error_e,

    // Filter events per entry
    output logic               result_proceed_e,
    output logic               result_wait_bi_e,
    output logic               result_evict_e,
    output logic               result_retry_e,
    output logic               result_refuse_e,
    output logic [ENTRIES-1:0] result_hit_e,
    output logic [ENTRIES-1:0] wake_hit_e,
    output logic [ENTRIES-1:0] bi_done_hit_e,
    output logic [ENTRIES-1:0] evict_retire_e,
    output logic               evict_retire_any_e,

    // Wakes, per entry and per lane
    output logic [ENTRIES-1:0]              wake_now_e,
    output logic [  LANES-1:0]              lane_wake_e,
    output logic [  LANES-1:0][LOCAL_W-1:0] lane_wake_entry_e,

    // Frees per host
    output logic [FREES-1:0]             free_valid_e,
    output logic [FREES-1:0][HOST_W-1:0] free_host_e
);

  localparam int unsigned RETIRE_W = (RETIRE_LANES > 1) ? $clog2(RETIRE_LANES) : 1;

  logic [MPORT_LANES-1:0] lane_valid_e;
  logic [MPORT_LANES-1:0][LOCAL_W-1:0] lane_entry_e;
  logic [MPORT_LANES-1:0] lane_error_e;

  // Decode completion lanes, reads first
  always_comb begin
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      lane_valid_e[port] = mport_trk_rd_done_valid[port] &&
          (mport_trk_rd_done[port].entry[TRK_IDX_W-1] == PIPE[0]);
      lane_entry_e[port] = mport_trk_rd_done[port].entry[LOCAL_W-1:0];
      lane_error_e[port] = 1'b0;
      lane_valid_e[NUM_MPORTS+port] = mport_trk_wr_done_valid[port] &&
          (mport_trk_wr_done[port].entry[TRK_IDX_W-1] == PIPE[0]);
      lane_entry_e[NUM_MPORTS+port] = mport_trk_wr_done[port].entry[LOCAL_W-1:0];
      lane_error_e[NUM_MPORTS+port] = mport_trk_wr_done[port].error;
    end
  end

  // Decode each completion lane to one-hot once
  logic [MPORT_LANES-1:0][ENTRIES-1:0] lane_hit_e;

  always_comb begin
    for (int unsigned lane = 0; lane < MPORT_LANES; lane++) begin
      lane_hit_e[lane] = '0;
      lane_hit_e[lane][lane_entry_e[lane]] = lane_valid_e[lane];
    end
  end

  // Spread the lanes over the entries
  always_comb begin
    read_done_e   = '0;
    write_done_e  = '0;
    write_error_e = '0;
    for (int unsigned lane = 0; lane < MPORT_LANES; lane++) begin
      if (lane < NUM_MPORTS) begin
        read_done_e |= lane_hit_e[lane];
      end else begin
        write_done_e |= lane_hit_e[lane];
        write_error_e |= lane_hit_e[lane] & {ENTRIES{lane_error_e[lane]}};
      end
    end
  end

  // Decode filter events
  assign result_proceed_e = (sf_trk_result.outcome == SF_PROCEED);
  assign result_wait_bi_e = (sf_trk_result.outcome == SF_WAIT_BI);
  assign result_evict_e   = (sf_trk_result.outcome == SF_EVICT);
  assign result_retry_e   = (sf_trk_result.outcome == SF_RETRY);
  assign result_refuse_e  = (sf_trk_result.outcome == SF_REFUSE);

  always_comb begin
    result_hit_e = '0;
    wake_hit_e = '0;
    bi_done_hit_e = '0;
    result_hit_e[sf_trk_result.entry[LOCAL_W-1:0]] = sf_trk_result_valid;
    wake_hit_e[sf_trk_result.wake_entry[LOCAL_W-1:0]] = sf_trk_result_valid &&
        sf_trk_result.wake_valid;
    bi_done_hit_e[sf_trk_bi_done_entry[LOCAL_W-1:0]] = sf_trk_bi_done_valid;
  end

  // Retire an eviction at its back-invalidate completion, even one that arrives with its outcome
  assign evict_retire_e = bi_done_hit_e & entry_evict &
      (entry_held | (entry_lookup & result_hit_e & {ENTRIES{result_wait_bi_e}}));
  assign evict_retire_any_e = (evict_retire_e != '0);

  // Wake each entry once: private reads at their data, writes at their response, coherent reads
  // at their DRS take, refused WrBacks at their outcome and evictions at their completion
  assign wake_now_e = (read_done_e & ~entry_coherent_read) | write_done_e | retire_set_e |
      evict_retire_e;

  // Rebuild each retirement's entry from its lane, because retire lane n serves only the entries
  // whose low index bits are n, which halves the muxes below
  logic [RETIRE_LANES-1:0][LOCAL_W-1:0] retire_entry_e;

  always_comb begin
    for (int unsigned lane = 0; lane < RETIRE_LANES; lane++) begin
      retire_entry_e[lane] = {retire_index_e[lane][LOCAL_W-1:RETIRE_W], RETIRE_W'(lane)};
    end
  end

  // Collect the wakes that lower blocker counts
  always_comb begin
    for (int unsigned lane = 0; lane < MPORT_LANES; lane++) begin
      lane_wake_entry_e[lane] = lane_entry_e[lane];
      lane_wake_e[lane] = lane_valid_e[lane] &&
          !((lane < NUM_MPORTS) && entry_coherent_read[lane_entry_e[lane]]);
    end
    for (int unsigned lane = 0; lane < RETIRE_LANES; lane++) begin
      lane_wake_entry_e[MPORT_LANES+lane] = retire_entry_e[lane];
      lane_wake_e[MPORT_LANES+lane] = retire_valid_e[lane];
    end
  end

  // Report frees with their host
  always_comb begin
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      free_valid_e[port] = lane_valid_e[port] && !entry_coherent_read[lane_entry_e[port]];
      free_host_e[port]  = entry_host[lane_entry_e[port]];
    end
    for (int unsigned lane = 0; lane < RETIRE_LANES; lane++) begin
      free_valid_e[NUM_MPORTS+lane] = retire_valid_e[lane] && !entry_write[retire_entry_e[lane]];
      free_host_e[NUM_MPORTS+lane]  = entry_host[retire_entry_e[lane]];
    end
  end

endmodule
