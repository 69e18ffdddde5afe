// Tracker same-line order

module slv_trk_order
  import slv_pkg::*;
#(
    parameter  int unsigned ENTRIES = 128,
    parameter  int unsigned LANES   = 2,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned ORDER_W = LOCAL_W,
    localparam int unsigned KEY_W   = LINE_HASH_W + 1,
    localparam int unsigned LOWER_W = $clog2(LANES + 1),
    localparam int unsigned GROUP   = ENTRIES / LANES,
    localparam int unsigned GROUP_W = (GROUP > 1) ? $clog2(GROUP) : 1
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input logic [ENTRIES-1:0]              entry_valid,
    input logic [ENTRIES-1:0]              entry_woken,
    input logic [ENTRIES-1:0]              entry_wake_now,
    input logic [ENTRIES-1:0]              entry_lowerable,
    input logic [ENTRIES-1:0]              entry_wrback,
    input logic [ENTRIES-1:0]              entry_evict,
    input logic [ENTRIES-1:0]              entry_link,
    input logic [ENTRIES-1:0]              entry_succ_valid,
    input logic [ENTRIES-1:0][LOCAL_W-1:0] entry_succ,
    input logic [ENTRIES-1:0][  KEY_W-1:0] entry_key,

    // Request in the allocate stage
    input  logic               alloc_fire,
    input  logic [LOCAL_W-1:0] alloc_index,
    input  logic               request_ok,
    input  logic               request_wrback,
    input  logic [  KEY_W-1:0] request_key,
    input  logic               request_evict_hit,
    input  logic               request_record_hit,
    output logic               request_blocked,

    // Links of the request allocated in the previous cycle
    output logic [ENTRIES-1:0] build_set,
    output logic               build_link,
    output logic [ORDER_W-1:0] build_count,
    output logic [ENTRIES-1:0] succ_set,
    output logic [LOCAL_W-1:0] succ_value,
    output logic [ENTRIES-1:0] wrback_hold,
    output logic [ENTRIES-1:0] wrback_pick_hold,

    // Wakes, one per lane, lane n serving the entries whose low index bits are n
    input logic [LANES-1:0]              lane_wake,
    input logic [LANES-1:0][GROUP_W-1:0] lane_wake_member,

    output logic [ENTRIES-1:0]              link_clear,
    output logic [ENTRIES-1:0][LOWER_W-1:0] entry_lower_sum
);

  localparam int unsigned OPEN_SUM_W = $clog2(ENTRIES + 1);

  // Match live entries of the same line hash and class. Evictions are ordered by their records.
  logic [ENTRIES-1:0] alloc_match_a;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      alloc_match_a[entry] = entry_valid[entry] && !entry_woken[entry] && !entry_wake_now[entry] &&
          (entry_key[entry] == request_key);
    end
  end

  // Block on any match here and find the exact predecessors in the next cycle
  assign request_blocked = request_ok && !request_wrback &&
      (((alloc_match_a & ~entry_evict) != '0) || request_evict_hit || request_record_hit);

  // Link stage registers
  logic alloc_valid_c;
  logic alloc_wrback_c;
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
      alloc_wrback_c <= request_wrback;
      alloc_index_c  <= alloc_index;
      alloc_match_c  <= alloc_match_a;
    end
  end

  // Find the tail of the line, the open WrBacks and, for a WrBack, the oldest unissued entry.
  // An entry woken in the allocate cycle sends its wake from the state of this cycle, so it
  // still takes a link here.
  logic [ENTRIES-1:0] tail_c;
  logic [ENTRIES-1:0] open_c;
  logic [ENTRIES-1:0] issued_c;
  logic [ENTRIES-1:0] front_c;
  logic [ENTRIES-1:0] chain_c;
  logic [ENTRIES-1:0] link_pending_c;
  logic issued_found_c;
  logic [LOCAL_W-1:0] issued_succ_c;
  logic [LOCAL_W-1:0] front_index_c;

  assign chain_c = alloc_match_c & ~entry_wrback & ~entry_evict & ~entry_woken;
  assign link_pending_c = entry_link & ~link_clear;
  assign tail_c = chain_c & ~entry_succ_valid;
  assign open_c = alloc_match_c & entry_wrback & ~entry_succ_valid & ~entry_woken;
  assign issued_c = chain_c & ~entry_lowerable & entry_succ_valid;
  assign front_c = chain_c & entry_lowerable & ~link_pending_c;
  assign issued_found_c = (issued_c != '0);

  // Select by one-hot AND-OR, because at most one entry of a line is in each vector
  always_comb begin
    issued_succ_c = '0;
    front_index_c = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      issued_succ_c |= entry_succ[entry] & {LOCAL_W{issued_c[entry]}};
      front_index_c |= LOCAL_W'(entry) & {LOCAL_W{front_c[entry]}};
    end
  end

  // Count the open WrBacks that a new request waits for
  logic [OPEN_SUM_W-1:0] open_sum_c;

  always_comb begin
    open_sum_c = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      open_sum_c = open_sum_c + OPEN_SUM_W'(open_c[entry]);
    end
  end

  // Link a request behind the tail and the open WrBacks, or a WrBack in front of the oldest
  // unissued entry. A WrBack with nothing to hold stays open for the next request.
  logic [ENTRIES-1:0] wrback_front_c;
  logic wrback_front_found_c;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      wrback_front_c[entry] = front_c[entry] ||
          (issued_found_c && (issued_succ_c == LOCAL_W'(entry)));
      build_set[entry] = alloc_valid_c && (alloc_index_c == LOCAL_W'(entry));
    end
  end

  assign wrback_front_found_c = (wrback_front_c != '0);

  // The open count never reaches ENTRIES, so the top bit is always clear.
  assign build_link = !alloc_wrback_c && (tail_c != '0);
  assign build_count = alloc_wrback_c ? '0 : ORDER_W'(open_sum_c);
  assign succ_set = !alloc_valid_c ? '0 : alloc_wrback_c ?
      (build_set & {ENTRIES{wrback_front_found_c}}) : (tail_c | open_c);
  assign succ_value = !alloc_wrback_c ? alloc_index_c :
      issued_found_c ? issued_succ_c : front_index_c;
  assign wrback_hold = wrback_front_c & {ENTRIES{alloc_valid_c && alloc_wrback_c}};

  // Hold every unissued entry of the line from a pick in this cycle, to keep the mux above off
  // the pick path
  assign wrback_pick_hold = alloc_match_c & entry_lowerable &
      {ENTRIES{alloc_valid_c && alloc_wrback_c}};

  // Send each wake to its successor in the next cycle, after the links of the allocate cycle
  // are written
  logic [LANES-1:0] lane_valid_b;
  logic [LANES-1:0][GROUP_W-1:0] lane_member_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_b <= '0;
    end else begin
      lane_valid_b <= lane_wake;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_wake[lane]) begin
        lane_member_b[lane] <= lane_wake_member[lane];
      end
    end
  end

  // Read the successor through the lane's own group mux. Clear its link, or lower its count
  // when the wake is a WrBack's.
  logic [LANES-1:0] lane_link_b;
  logic [LANES-1:0] lane_lower_b;
  logic [LANES-1:0][LOCAL_W-1:0] lane_succ_b;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [GROUP-1:0][LOCAL_W-1:0] group_succ;
    logic [GROUP-1:0] group_succ_valid;
    logic [GROUP-1:0] group_wrback;

    always_comb begin
      for (int unsigned member = 0; member < GROUP; member++) begin
        group_succ[member] = entry_succ[member*LANES+lane];
        group_succ_valid[member] = entry_succ_valid[member*LANES+lane];
        group_wrback[member] = entry_wrback[member*LANES+lane];
      end
    end

    assign lane_succ_b[lane] = group_succ[lane_member_b[lane]];
    assign lane_link_b[lane] = lane_valid_b[lane] && group_succ_valid[lane_member_b[lane]] &&
        !group_wrback[lane_member_b[lane]];
    assign lane_lower_b[lane] = lane_valid_b[lane] && group_succ_valid[lane_member_b[lane]] &&
        group_wrback[lane_member_b[lane]];
  end

  // Decode each lane's successor to one-hot once, shared by every entry
  logic [LANES-1:0][ENTRIES-1:0] lane_succ_hit_b;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_succ_hit_b[lane] = '0;
      lane_succ_hit_b[lane][lane_succ_b[lane]] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      link_clear[entry] = 1'b0;
      entry_lower_sum[entry] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_succ_hit_b[lane][entry]) begin
          link_clear[entry] |= lane_link_b[lane];
          entry_lower_sum[entry] = entry_lower_sum[entry] + LOWER_W'(lane_lower_b[lane]);
        end
      end
    end
  end

endmodule
