// Tracker same-line order

module slv_trk_order
  import slv_pkg::*;
#(
    parameter  int unsigned ENTRIES = 128,
    parameter  int unsigned LANES   = 10,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned KEY_W   = LINE_HASH_W + 1,
    localparam int unsigned LOWER_W = $clog2(LANES + 2)
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input logic [ENTRIES-1:0]            entry_valid,
    input logic [ENTRIES-1:0]            entry_woken,
    input logic [ENTRIES-1:0]            entry_wake_now,
    input logic [ENTRIES-1:0]            entry_lowerable,
    input logic [ENTRIES-1:0]            entry_evict,
    input logic [ENTRIES-1:0]            entry_skip,
    input logic [ENTRIES-1:0][KEY_W-1:0] entry_key,

    // Request in the allocate stage
    input  logic               alloc_fire,
    input  logic [LOCAL_W-1:0] alloc_index,
    input  logic               request_ok,
    input  logic               request_wrback,
    input  logic [  KEY_W-1:0] request_key,
    input  logic               request_evict_hit,
    output logic               request_blocked,

    // Count of the request allocated in the previous cycle
    output logic [ENTRIES-1:0] build_set,
    output logic [LOCAL_W-1:0] build_count,
    output logic [ENTRIES-1:0] wrback_hold,

    // Wakes, one per lane, and one eviction retirement
    input logic [  LANES-1:0]              lane_wake,
    input logic [  LANES-1:0][LOCAL_W-1:0] lane_wake_entry,
    input logic                            evict_wake,
    input logic [LOCAL_W-1:0]              evict_wake_entry,

    output logic [ENTRIES-1:0]              evict_lower,
    output logic [ENTRIES-1:0][LOWER_W-1:0] entry_lower_sum
);

  localparam int unsigned MATCH_SUM_W = $clog2(ENTRIES + 1);

  // Match older live entries of the same line hash and class
  logic [ENTRIES-1:0] alloc_match_a;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      alloc_match_a[entry] = entry_valid[entry] && !entry_woken[entry] && !entry_wake_now[entry] &&
          (entry_key[entry] == request_key);
    end
  end

  // An eviction entry allocated in this cycle is not in the compare and is counted apart
  assign request_blocked = request_ok && !request_wrback &&
      ((alloc_match_a != '0) || request_evict_hit);

  // Build stage registers
  logic alloc_valid_c;
  logic alloc_blocked_c;
  logic alloc_wrback_c;
  logic alloc_evict_hit_c;
  logic [LOCAL_W-1:0] alloc_index_c;
  logic [ENTRIES-1:0] alloc_match_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_c <= 1'b0;
    end else begin
      alloc_valid_c <= alloc_fire && request_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      alloc_blocked_c <= request_blocked;
      alloc_wrback_c <= request_wrback;
      alloc_evict_hit_c <= request_evict_hit;
      alloc_index_c <= alloc_index;
      alloc_match_c <= alloc_match_a;
    end
  end

  // Count the blockers of the previous allocation
  logic [MATCH_SUM_W-1:0] build_sum_c;

  always_comb begin
    build_sum_c = MATCH_SUM_W'(alloc_evict_hit_c);
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      build_sum_c = build_sum_c + MATCH_SUM_W'(alloc_match_c[entry]);
    end
  end

  // The sum of older entries never reaches ENTRIES, so the top bit is always clear.
  assign build_count = alloc_blocked_c ? LOCAL_W'(build_sum_c) : '0;

  // Write every new entry's count, blocked or not, because the broadcasts registered in its
  // allocate cycle are already left out of its match and must not lower it again.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      build_set[entry] = alloc_valid_c && (alloc_index_c == LOCAL_W'(entry));
    end
  end

  // Make unissued entries of a WrBack's line wait for it
  assign wrback_hold = alloc_match_c & entry_lowerable & {ENTRIES{alloc_valid_c && alloc_wrback_c}};

  // Broadcast each wake's key in the next cycle, to keep the key mux and the compare in
  // separate stages. Allocation already leaves the waking entry out through entry_wake_now.
  logic [LANES-1:0] broadcast_valid_b;
  logic [LANES-1:0][KEY_W-1:0] broadcast_key_b;
  logic evict_broadcast_valid_b;
  logic [KEY_W-1:0] evict_broadcast_key_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broadcast_valid_b <= '0;
      evict_broadcast_valid_b <= 1'b0;
    end else begin
      broadcast_valid_b <= lane_wake;
      evict_broadcast_valid_b <= evict_wake;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_broadcast
    always_ff @(posedge clk) begin
      if (lane_wake[lane]) begin
        broadcast_key_b[lane] <= entry_key[lane_wake_entry[lane]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (evict_wake) begin
      evict_broadcast_key_b <= entry_key[evict_wake_entry];
    end
  end

  // Count matching broadcasts per entry
  // Evictions ignore one another, and a requester skips one eviction broadcast of its own hash,
  // because it never counted its own eviction.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      evict_lower[entry] = evict_broadcast_valid_b && !entry_evict[entry] &&
          (evict_broadcast_key_b == entry_key[entry]);
      entry_lower_sum[entry] = LOWER_W'(evict_lower[entry] && !entry_skip[entry]);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        entry_lower_sum[entry] = entry_lower_sum[entry] + LOWER_W'(broadcast_valid_b[lane] &&
            (broadcast_key_b[lane] == entry_key[entry]));
      end
    end
  end

endmodule
