// Tracker completion and filter events

module slv_trk_event
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE       = 0,
    parameter  int unsigned ENTRIES    = 128,
    parameter  int unsigned NUM_MPORTS = 4,
    parameter  int unsigned LANES      = 2,
    localparam int unsigned LOCAL_W    = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned GROUP      = ENTRIES / LANES,
    localparam int unsigned GROUP_W    = (GROUP > 1) ? $clog2(GROUP) : 1
) (
    input logic clk,
    input logic rst_n,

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
    input logic [ENTRIES-1:0]             entry_retire,
    input logic [ENTRIES-1:0]             entry_write,
    input logic [ENTRIES-1:0][HOST_W-1:0] entry_host,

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

    // Lane winners, per entry and per lane
    output logic [ENTRIES-1:0]              lane_set_e,
    output logic [ENTRIES-1:0]              wake_now_e,
    output logic [  LANES-1:0]              lane_wake_e,
    output logic [  LANES-1:0][GROUP_W-1:0] lane_wake_member_e,

    // Frees per host, one per lane
    output logic [LANES-1:0]             free_valid_e,
    output logic [LANES-1:0][HOST_W-1:0] free_host_e
);

  if ((LANES < 2) || ((LANES & (LANES - 1)) != 0) || (GROUP * LANES != ENTRIES)) begin : g_bad_lanes
    $error("slv_trk_event: LANES must be a power of two that divides ENTRIES");
  end

  logic [NUM_MPORTS-1:0] read_valid_e;
  logic [NUM_MPORTS-1:0] write_valid_e;
  logic [NUM_MPORTS-1:0][ENTRIES-1:0] read_hit_e;
  logic [NUM_MPORTS-1:0][ENTRIES-1:0] write_hit_e;

  // Decode each completion of this pipeline to one-hot once
  always_comb begin
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      read_valid_e[port] = mport_trk_rd_done_valid[port] &&
          (mport_trk_rd_done[port].entry[TRK_IDX_W-1] == PIPE[0]);
      write_valid_e[port] = mport_trk_wr_done_valid[port] &&
          (mport_trk_wr_done[port].entry[TRK_IDX_W-1] == PIPE[0]);
      read_hit_e[port] = '0;
      write_hit_e[port] = '0;
      read_hit_e[port][mport_trk_rd_done[port].entry[LOCAL_W-1:0]] = read_valid_e[port];
      write_hit_e[port][mport_trk_wr_done[port].entry[LOCAL_W-1:0]] = write_valid_e[port];
    end
  end

  // Spread the completions over the entries
  always_comb begin
    read_done_e   = '0;
    write_done_e  = '0;
    write_error_e = '0;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      read_done_e |= read_hit_e[port];
      write_done_e |= write_hit_e[port];
      write_error_e |= write_hit_e[port] & {ENTRIES{mport_trk_wr_done[port].error}};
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

  // Queue private reads and writes in their entries until they win their lane. A coherent read
  // waits in its retire state for its DRS take instead.
  logic [ENTRIES-1:0] lane_arrive_e;
  logic [ENTRIES-1:0] lane_wait_q;

  assign lane_arrive_e = (read_done_e & ~entry_coherent_read) | write_done_e;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_wait_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (lane_arrive_e[entry] || lane_set_e[entry]) begin
          lane_wait_q[entry] <= lane_arrive_e[entry];
        end
      end
    end
  end

  // Pick one waiting entry per lane, lane n serving the entries whose low index bits are n.
  // The pick is registered, so that a win reaches the allocation compare from flops. The entry
  // picked last cycle is left out while it wins.
  logic [LANES-1:0] pick_valid_e;
  logic [LANES-1:0][GROUP_W-1:0] pick_e;
  logic [LANES-1:0][GROUP-1:0] lane_request_p;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index output is used, and the bound checker reads the grant vector.
  logic [LANES-1:0][GROUP-1:0] lane_grant_p;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [GROUP_W-1:0] lane_pick_p;
    logic lane_pick_valid_p;

    always_comb begin
      for (int unsigned member = 0; member < GROUP; member++) begin
        lane_request_p[lane][member] = (lane_wait_q[member*LANES+lane] ||
            lane_arrive_e[member*LANES+lane] || entry_retire[member*LANES+lane]) &&
            !(pick_valid_e[lane] && (pick_e[lane] == GROUP_W'(member)));
      end
    end

    slv_rr_arb #(
        .N(GROUP)
    ) u_lane_arb (
        .clk            (clk),
        .rst_n          (rst_n),
        .arb_req        (lane_request_p[lane]),
        .arb_advance    (1'b1),
        .arb_grant      (lane_grant_p[lane]),
        .arb_grant_idx  (lane_pick_p),
        .arb_grant_valid(lane_pick_valid_p)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_valid_e[lane] <= 1'b0;
      end else begin
        pick_valid_e[lane] <= lane_pick_valid_p;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_pick_valid_p) begin
        pick_e[lane] <= lane_pick_p;
      end
    end

    for (genvar member = 0; member < GROUP; member++) begin : g_member
      assign lane_set_e[member*LANES+lane] = pick_valid_e[lane] &&
          (pick_e[lane] == GROUP_W'(member));
    end

    // Read the winner's host and kind through the lane's own group mux
    logic [GROUP-1:0][HOST_W-1:0] group_host;
    logic [GROUP-1:0] group_write;

    always_comb begin
      for (int unsigned member = 0; member < GROUP; member++) begin
        group_host[member]  = entry_host[member*LANES+lane];
        group_write[member] = entry_write[member*LANES+lane];
      end
    end

    // Free a read at its win; a write or refused WrBack frees at its NDR take
    assign free_valid_e[lane] = pick_valid_e[lane] && !group_write[pick_e[lane]];
    assign free_host_e[lane] = group_host[pick_e[lane]];
    assign lane_wake_e[lane] = pick_valid_e[lane];
    assign lane_wake_member_e[lane] = pick_e[lane];
  end

  // Wake each entry once, at its win or, for an eviction, at its completion
  assign wake_now_e = lane_set_e | evict_retire_e;

endmodule
