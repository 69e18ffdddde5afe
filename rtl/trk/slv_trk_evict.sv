// Tracker eviction entries

module slv_trk_evict
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE          = 0,
    parameter  int unsigned ENTRIES       = 128,
    parameter  int unsigned EVICT_RESERVE = 2,
    localparam int unsigned LOCAL_W       = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned KEY_W         = LINE_HASH_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Filter outcomes
    input logic       sf_trk_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only an eviction outcome is taken here, and the entry bits above the local index carry
    // the pipeline.
    input sf_result_t sf_trk_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entry table view
    input logic [ENTRIES-1:0]             entry_valid,
    input logic [ENTRIES-1:0]             entry_woken,
    input logic [ENTRIES-1:0]             entry_wake_now,
    input logic [ENTRIES-1:0]             entry_passed,
    input logic [ENTRIES-1:0]             entry_wrback,
    input logic [ENTRIES-1:0]             entry_evict,
    input logic [ENTRIES-1:0]             entry_lowerable,
    input logic [ENTRIES-1:0][ KEY_W-1:0] entry_key,
    input logic [ENTRIES-1:0]             entry_alloc_set,
    input logic [ENTRIES-1:0][HOST_W-1:0] entry_host,

    // Request in the allocate stage
    input  logic             alloc_fire,
    input  logic             request_ok,
    input  logic             request_wrback,
    input  logic [KEY_W-1:0] request_key,
    output logic             request_evict_hit,
    output logic             request_record_hit,

    // Eviction entry allocation
    output logic               evict_alloc_valid,
    output logic               evict_alloc_found,
    output logic [LOCAL_W-1:0] evict_alloc_index,
    output logic [ENTRIES-1:0] evict_alloc_set,
    output logic [  KEY_W-1:0] evict_alloc_key,
    output logic [ HOST_W-1:0] evict_alloc_host,

    // Entries held by an eviction, and evictions that wait for older entries
    output logic [ENTRIES-1:0] evict_held,
    output logic [ENTRIES-1:0] evict_wait,

    // Retirement
    input logic [ENTRIES-1:0] evict_retire,

    // Victim lines
    output logic [EVICT_RESERVE-1:0]                 record_valid,
    output logic [EVICT_RESERVE-1:0][   LOCAL_W-1:0] record_entry,
    output logic [EVICT_RESERVE-1:0][DPA_LINE_W-1:0] record_line,
    output logic                                     record_found,
    output logic                                     evict_idle,

    output logic                 trk_sf_evict_valid,
    output logic [TRK_IDX_W-1:0] trk_sf_evict_entry
);

  // Capture an eviction outcome
  logic capture_e;
  logic request_valid_v;
  logic [LOCAL_W-1:0] requester_v;
  logic [DPA_LINE_W-1:0] victim_line_v;
  logic [KEY_W-1:0] victim_key_v;

  assign capture_e = sf_trk_result_valid && (sf_trk_result.outcome == SF_EVICT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_v <= 1'b0;
    end else begin
      request_valid_v <= capture_e;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_e) begin
      requester_v   <= sf_trk_result.entry[LOCAL_W-1:0];
      victim_line_v <= sf_trk_result.victim_line;
      victim_key_v  <= {1'b1, hash_of_line(sf_trk_result.victim_line)};
    end
  end

  // Take the highest free entry, away from the lowest one that a request takes
  logic [ENTRIES-1:0] free_v;
  logic [ENTRIES-1:0] free_above_v;
  logic [ENTRIES-1:0] free_onehot_v;
  logic [LOCAL_W-1:0] free_index_v;

  assign free_v = ~entry_valid;

  // Mark the highest free entry by a prefix OR from the top, with no index compare
  always_comb begin
    free_above_v[ENTRIES-1] = 1'b0;
    for (int entry = ENTRIES - 2; entry >= 0; entry--) begin
      free_above_v[entry] = free_above_v[entry+1] || free_v[entry+1];
    end
  end

  assign free_onehot_v = free_v & ~free_above_v;
  assign evict_alloc_found = (free_v != '0);

  always_comb begin
    free_index_v = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      free_index_v |= LOCAL_W'(entry) & {LOCAL_W{free_onehot_v[entry]}};
    end
  end

  assign evict_alloc_valid = request_valid_v;
  assign evict_alloc_index = free_index_v;
  assign evict_alloc_key   = victim_key_v;
  assign evict_alloc_host  = entry_host[requester_v];

  assign evict_alloc_set   = free_onehot_v & {ENTRIES{request_valid_v}};

  // Compare the victim hash with every live entry
  // Evictions neither wait for nor hold one another, because two evictions are never of one line.
  logic [ENTRIES-1:0] requester_onehot_v;
  logic [ENTRIES-1:0] victim_match_v;
  logic [ENTRIES-1:0] passed_match_v;
  logic [ENTRIES-1:0] raise_match_v;
  logic wrback_hit_v;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      requester_onehot_v[entry] = (requester_v == LOCAL_W'(entry));
      victim_match_v[entry] = entry_valid[entry] && !entry_woken[entry] && !entry_wake_now[entry] &&
          !entry_evict[entry] && (entry_key[entry] == victim_key_v);
    end
  end

  // Wait for passed entries and WrBacks, and hold the others except the requester
  assign passed_match_v = victim_match_v & (entry_passed | entry_wrback);
  assign raise_match_v  = victim_match_v & ~entry_passed & ~entry_wrback & ~requester_onehot_v;

  // A request allocated in the same cycle is not in the compare, so pair it here: a WrBack is
  // waited for by the eviction and any other request is held by it
  assign wrback_hit_v = alloc_fire && request_ok && request_wrback &&
      (request_key == victim_key_v) && request_valid_v;
  assign request_evict_hit = request_valid_v && (request_key == victim_key_v);

  // Report the entry to the filter
  logic evict_report_valid_c;
  logic [TRK_IDX_W-1:0] evict_report_entry_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_report_valid_c <= 1'b0;
    end else begin
      evict_report_valid_c <= request_valid_v;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid_v) begin
      evict_report_entry_c <= global_entry(evict_alloc_index);
    end
  end

  assign trk_sf_evict_valid = evict_report_valid_c;
  assign trk_sf_evict_entry = evict_report_entry_c;

  // Keep each live eviction's victim line
  logic [EVICT_RESERVE-1:0] record_valid_q;
  logic [EVICT_RESERVE-1:0][LOCAL_W-1:0] record_entry_q;
  logic [EVICT_RESERVE-1:0][DPA_LINE_W-1:0] record_line_q;
  logic [EVICT_RESERVE-1:0][KEY_W-1:0] record_key_q;
  logic [EVICT_RESERVE-1:0] record_retire;
  logic [EVICT_RESERVE-1:0] record_pick_onehot;

  /* verilator lint_off PINCONNECTEMPTY */  // The one-hot output selects the record.
  slv_ffs #(
      .N(EVICT_RESERVE)
  ) u_record_ffs (
      .ffs_in    (~record_valid_q),
      .ffs_valid (record_found),
      .ffs_idx   (),
      .ffs_onehot(record_pick_onehot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
      record_retire[record] = record_valid_q[record] && evict_retire[record_entry_q[record]];
    end
  end

  for (genvar record = 0; record < EVICT_RESERVE; record++) begin : g_record
    logic record_load;

    assign record_load = request_valid_v && record_pick_onehot[record];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_valid_q[record] <= 1'b0;
      end else if (record_load || record_retire[record]) begin
        record_valid_q[record] <= record_load;
      end
    end

    always_ff @(posedge clk) begin
      if (record_load) begin
        record_entry_q[record] <= evict_alloc_index;
        record_line_q[record]  <= victim_line_v;
        record_key_q[record]   <= victim_key_v;
      end
    end
  end

  // Compare a new request with each live eviction
  logic [EVICT_RESERVE-1:0] record_hit_a;
  logic [EVICT_RESERVE-1:0] record_waiting_a;
  logic request_held_a;

  assign request_held_a = alloc_fire && request_ok && !request_wrback;

  always_comb begin
    for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
      record_hit_a[record] = record_valid_q[record] && !record_retire[record] &&
          (record_key_q[record] == request_key);
      record_waiting_a[record] = record_hit_a[record] && entry_lowerable[record_entry_q[record]];
    end
  end

  assign request_record_hit = (record_hit_a != '0);

  // Hold the entries that wait for an eviction until it retires
  logic [EVICT_RESERVE-1:0][ENTRIES-1:0] hold_q;
  logic [EVICT_RESERVE-1:0][ENTRIES-1:0] watch_q;
  logic [EVICT_RESERVE-1:0] wait_q;

  for (genvar record = 0; record < EVICT_RESERVE; record++) begin : g_order
    logic record_load;
    logic [ENTRIES-1:0] hold_next;
    logic [ENTRIES-1:0] watch_next;
    logic [ENTRIES-1:0] watch_left;
    logic [ENTRIES-1:0] entry_start;
    logic hold_alloc;
    logic watch_alloc;

    assign record_load = request_valid_v && record_pick_onehot[record];

    // Hold the unpassed older entries and every later request of the line; wait for the passed
    // older entries and for WrBacks allocated before the eviction looks up
    assign entry_start = entry_alloc_set | evict_alloc_set;

    // Load and extend in one term each, because both vectors are empty while the record is free
    always_comb begin
      if (record_load) begin
        hold_alloc  = request_held_a && request_evict_hit;
        watch_alloc = wrback_hit_v;
      end else begin
        hold_alloc  = request_held_a && record_hit_a[record];
        watch_alloc = alloc_fire && request_ok && request_wrback && record_waiting_a[record];
      end
      hold_next = (hold_q[record] & ~entry_start) | (raise_match_v & {ENTRIES{record_load}}) |
          (entry_alloc_set & {ENTRIES{hold_alloc}});
      watch_next = (watch_q[record] & ~entry_start) | (passed_match_v & {ENTRIES{record_load}}) |
          (entry_alloc_set & {ENTRIES{watch_alloc}});
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[record] <= '0;
      end else if (record_retire[record]) begin
        hold_q[record] <= '0;
      end else begin
        hold_q[record] <= hold_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_q[record] <= '0;
      end else if (record_retire[record]) begin
        watch_q[record] <= '0;
      end else begin
        watch_q[record] <= watch_next;
      end
    end

    // Register the wait to keep the reduction off the lookup pick. A WrBack watched from this
    // cycle counts at once, because its entry is not yet in the reduction. An entry is woken
    // before or as it is freed, so a free entry never counts.
    assign watch_left = watch_q[record] & ~entry_woken;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[record] <= 1'b0;
      end else if (record_load) begin
        wait_q[record] <= (passed_match_v != '0) || watch_alloc;
      end else begin
        wait_q[record] <= (watch_left != '0) || watch_alloc;
      end
    end
  end

  always_comb begin
    evict_held = '0;
    evict_wait = '0;
    for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
      evict_held |= hold_q[record];
      if (record_valid_q[record] && wait_q[record]) begin
        evict_wait[record_entry_q[record]] = 1'b1;
      end
    end
  end

  assign record_valid = record_valid_q;
  assign record_entry = record_entry_q;
  assign record_line  = record_line_q;
  assign evict_idle   = !request_valid_v && (record_valid_q == '0);

  function automatic logic [TRK_IDX_W-1:0] global_entry(input logic [LOCAL_W-1:0] local_index);
    logic [TRK_IDX_W-1:0] index;
    index = '0;
    index[LOCAL_W-1:0] = local_index;
    index[TRK_IDX_W-1] = PIPE[0];
    return index;
  endfunction

endmodule
