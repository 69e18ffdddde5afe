// Data buffer checker

module slv_dbuf_chk
  import slv_pkg::*;
#(
    parameter int unsigned DBUF_SLOTS = 256,
    parameter int unsigned DBUF_BANKS = 8,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_MPORTS = 4,
    parameter int unsigned FILL_BOUND = 256,
    localparam int unsigned PORTS = NUM_HOSTS + NUM_MPORTS,
    localparam int unsigned PHYS_W = $clog2(DBUF_SLOTS),
    localparam int unsigned BEATS = BEATS_PER_LINE,
    localparam int unsigned DRS_LANES = (NUM_HOSTS > 1) ? 2 : 1
) (
    input logic clk,
    input logic rst_n,

    // Pools
    input logic        [NUM_PIPES-1:0]                 dbuf_qos_slot_valid,
    input logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_qos_slot,
    input logic        [NUM_PIPES-1:0]                 qos_dbuf_alloc_valid,
    input slot_alloc_t [NUM_PIPES-1:0]                 qos_dbuf_alloc,
    input logic        [NUM_PIPES-1:0]                 trk_dbuf_release_valid,
    input logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0] trk_dbuf_release_slot,

    // Requesters and banks
    input logic        [     PORTS-1:0]            port_wr_valid_b0,
    input dbuf_write_t [     PORTS-1:0]            port_wr_b0,
    input logic        [     PORTS-1:0]            port_wr_ready_b0,
    input logic        [     PORTS-1:0]            port_rd_valid_b0,
    input dbuf_read_t  [     PORTS-1:0]            port_rd_b0,
    input logic        [     PORTS-1:0]            port_rd_ready_b0,
    input logic        [DBUF_BANKS-1:0][PORTS-1:0] bank_wr_grant_b0,
    input logic        [DBUF_BANKS-1:0][PORTS-1:0] bank_rd_grant_b0,

    // Slot state
    input logic [DBUF_SLOTS-1:0]            slot_allocated,
    input logic [DBUF_SLOTS-1:0][BEATS-1:0] slot_written,

    // DRS offers
    input logic       [NUM_HOSTS-1:0] dbuf_hport_drs_valid,
    input drs_ready_t [NUM_HOSTS-1:0] dbuf_hport_drs,
    input logic       [NUM_HOSTS-1:0] hport_dbuf_drs_take,

    // Busy
    input logic [NUM_HOSTS-1:0] dbuf_hport_busy,

    // DRS pick lanes
    input logic [DRS_LANES-1:0][DBUF_SLOTS-1:0] lane_candidates_c,
    input logic [DRS_LANES-1:0][DBUF_SLOTS-1:0] lane_grant_c,
    input logic [DRS_LANES-1:0]                 lane_load_c
);

  localparam int unsigned POOL_SLOTS = DBUF_SLOTS / NUM_PIPES;
  localparam int unsigned POOL_W = $clog2(POOL_SLOTS);

  function automatic logic [PHYS_W-1:0] phys_of(input logic [SLOT_IDX_W-1:0] slot);
    return (NUM_PIPES > 1) ? PHYS_W'({slot[SLOT_IDX_W-1], slot[POOL_W-1:0]}) :
        PHYS_W'(slot[POOL_W-1:0]);
  endfunction

  // Check that a slot index names a slot of the pool
  function automatic logic in_pool(input logic [SLOT_IDX_W-1:0] slot, input int unsigned pipe);
    logic [SLOT_IDX_W-1:0] local_bits;
    local_bits = slot & SLOT_IDX_W'((1 << (SLOT_IDX_W - 1)) - 1);
    return (32'(local_bits) < POOL_SLOTS) && (32'(slot[SLOT_IDX_W-1]) == pipe);
  endfunction

  // Accept a write in the allocation cycle, which the buffer keeps
  function automatic logic writable(input logic [SLOT_IDX_W-1:0] slot);
    logic hit;
    hit = slot_allocated[phys_of(slot)];
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      hit |= qos_dbuf_alloc_valid[pipe] && (phys_of(qos_dbuf_alloc[pipe].slot) == phys_of(slot));
    end
    return hit;
  endfunction

  // Keep the kind and host of each slot from its allocation
  logic [DBUF_SLOTS-1:0] slot_read_q;
  logic [DBUF_SLOTS-1:0][HOST_W-1:0] slot_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_read_q <= '0;
      slot_host_q <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (qos_dbuf_alloc_valid[pipe]) begin
          slot_read_q[phys_of(qos_dbuf_alloc[pipe].slot)] <= qos_dbuf_alloc[pipe].read;
          slot_host_q[phys_of(qos_dbuf_alloc[pipe].slot)] <= qos_dbuf_alloc[pipe].host;
        end
      end
    end
  end

  // Name the only requester that may write a slot, the memory ports for a read line and the
  // owner's host port for a write line, because a held release is counted for that writer
  function automatic logic rightful_writer(input logic [SLOT_IDX_W-1:0] slot,
                                           input int unsigned port);
    logic read;
    logic [HOST_W-1:0] host;
    read = slot_read_q[phys_of(slot)];
    host = slot_host_q[phys_of(slot)];
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (qos_dbuf_alloc_valid[pipe] && (phys_of(qos_dbuf_alloc[pipe].slot) == phys_of(slot))) begin
        read = qos_dbuf_alloc[pipe].read;
        host = qos_dbuf_alloc[pipe].host;
      end
    end
    return read ? (port >= NUM_HOSTS) : (port == 32'(host));
  endfunction

  // Age each write line that is still missing beats
  // The owner's host port copies a granted line at once, and it holds at most four lines, so
  // a write line left unfilled for FILL_BOUND cycles has no copy coming and its slot is lost.
  localparam int unsigned AGE_W = $clog2(FILL_BOUND + 1);

  logic [DBUF_SLOTS-1:0][AGE_W-1:0] fill_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_age_q <= '0;
    end else begin
      for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
        if (!slot_allocated[phys] || slot_read_q[phys] || (&slot_written[phys])) begin
          fill_age_q[phys] <= '0;
        end else if (fill_age_q[phys] != AGE_W'(FILL_BOUND)) begin
          fill_age_q[phys] <= fill_age_q[phys] + AGE_W'(1);
        end
      end
    end
  end

  for (genvar phys = 0; phys < DBUF_SLOTS; phys++) begin : g_slot
    write_line_filled :
    assert property (@(posedge clk) disable iff (!rst_n) fill_age_q[phys] != AGE_W'(FILL_BOUND))
    else
      $error(
          "write line in slot %0d of host %0d unfilled for %0d cycles",
          phys,
          slot_host_q[phys],
          FILL_BOUND
      );
  end

  // Check allocation and release per pool
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pool
    offer_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        dbuf_qos_slot_valid[pipe] |-> !slot_allocated[phys_of(
        dbuf_qos_slot[pipe]
    )])
    else $error("pipe %0d offers allocated slot %0d", pipe, dbuf_qos_slot[pipe]);

    // Every grant finds a free slot, which the slot charge of the grant stage guarantees
    alloc_with_slot :
    assert property (@(posedge clk) disable iff (!rst_n) qos_dbuf_alloc_valid[pipe] |-> $past(
        dbuf_qos_slot_valid[pipe]
    ))
    else $error("pipe %0d granted without a free slot", pipe);

    // The slot of the last grant is recorded only now, so the offer must pass it over
    offer_not_allocating :
    assert property (@(posedge clk) disable iff (!rst_n)
        dbuf_qos_slot_valid[pipe] && qos_dbuf_alloc_valid[pipe]
        |-> phys_of(
        dbuf_qos_slot[pipe]
    ) != phys_of(
        qos_dbuf_alloc[pipe].slot
    ))
    else $error("pipe %0d offers slot %0d in the cycle it is recorded", pipe, dbuf_qos_slot[pipe]);

    alloc_in_pool :
    assert property (@(posedge clk) disable iff (!rst_n) qos_dbuf_alloc_valid[pipe] |-> in_pool(
        qos_dbuf_alloc[pipe].slot, pipe
    ))
    else $error("pipe %0d allocates slot %0d outside its pool", pipe, qos_dbuf_alloc[pipe].slot);

    alloc_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        qos_dbuf_alloc_valid[pipe] |-> !slot_allocated[phys_of(
        qos_dbuf_alloc[pipe].slot
    )])
    else $error("slot %0d allocated twice", qos_dbuf_alloc[pipe].slot);

    release_in_pool :
    assert property (@(posedge clk) disable iff (!rst_n) trk_dbuf_release_valid[pipe] |-> in_pool(
        trk_dbuf_release_slot[pipe], pipe
    ))
    else $error("pipe %0d releases slot %0d outside its pool", pipe, trk_dbuf_release_slot[pipe]);

    release_allocated :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_dbuf_release_valid[pipe] |-> slot_allocated[phys_of(
        trk_dbuf_release_slot[pipe]
    )])
    else $error("pipe %0d releases free slot %0d", pipe, trk_dbuf_release_slot[pipe]);
  end

  // Check every requester
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    wr_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_wr_ready_b0[port] |-> port_wr_valid_b0[port])
    else $error("requester %0d write ready without valid", port);

    rd_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_rd_ready_b0[port] |-> port_rd_valid_b0[port])
    else $error("requester %0d read ready without valid", port);

    wr_allocated :
    assert property (@(posedge clk) disable iff (!rst_n) port_wr_ready_b0[port] |-> writable(
        port_wr_b0[port].slot
    ))
    else $error("requester %0d writes free slot %0d", port, port_wr_b0[port].slot);

    wr_rightful :
    assert property (@(posedge clk) disable iff (!rst_n) port_wr_ready_b0[port] |-> rightful_writer(
        port_wr_b0[port].slot, port
    ))
    else
      $error("requester %0d writes slot %0d, which it does not fill", port, port_wr_b0[port].slot);

    // Refuse a second write of a beat, because it could meet a read of that beat in the RAM
    wr_beat_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_wr_ready_b0[port] |-> !slot_written[phys_of(
        port_wr_b0[port].slot
    )][port_wr_b0[port].beat])
    else
      $error(
          "requester %0d rewrites slot %0d beat %0d",
          port,
          port_wr_b0[port].slot,
          port_wr_b0[port].beat
      );

    rd_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_rd_ready_b0[port] |-> slot_allocated[phys_of(
        port_rd_b0[port].slot
    )] && slot_written[phys_of(
        port_rd_b0[port].slot
    )][port_rd_b0[port].beat])
    else
      $error(
          "requester %0d read of unwritten slot %0d beat %0d",
          port,
          port_rd_b0[port].slot,
          port_rd_b0[port].beat
      );
  end

  // Check one write and one read per bank
  for (genvar bank = 0; bank < DBUF_BANKS; bank++) begin : g_bank
    one_write :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_wr_grant_b0[bank]))
    else $error("bank %0d grants writes %b", bank, bank_wr_grant_b0[bank]);

    one_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_rd_grant_b0[bank]))
    else $error("bank %0d grants reads %b", bank, bank_rd_grant_b0[bank]);
  end

  // Check DRS takes
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    take_with_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
        hport_dbuf_drs_take[host] |-> dbuf_hport_drs_valid[host])
    else $error("host %0d takes without an offer", host);

    offer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        dbuf_hport_drs_valid[host] && !hport_dbuf_drs_take[host] |=> dbuf_hport_drs_valid[host]
        && $stable(
        dbuf_hport_drs[host]
    ))
    else $error("host %0d offer withdrawn or changed before its take", host);

    offer_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        dbuf_hport_drs_valid[host] |-> slot_allocated[phys_of(
        dbuf_hport_drs[host].slot
    )] && (&slot_written[phys_of(
        dbuf_hport_drs[host].slot
    )]))
    else
      $error(
          "host %0d offers slot %0d that is not a complete line", host, dbuf_hport_drs[host].slot
      );
  end

  // Check busy against the slots each host holds and its grants, a cycle late
  logic [(1<<HOST_W)-1:0] host_holds;

  always_comb begin
    host_holds = '0;
    for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
      host_holds[slot_host_q[phys]] |= slot_allocated[phys];
    end
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      host_holds[qos_dbuf_alloc[pipe].host] |= qos_dbuf_alloc_valid[pipe];
    end
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_busy
    busy_follows_slots :
    assert property (@(posedge clk) disable iff (!rst_n) dbuf_hport_busy[host] == $past(
        host_holds[host]
    ))
    else $error("host %0d busy is %0b, but its slots and grants said otherwise", host,
                dbuf_hport_busy[host]);
  end

  // Log DRS delivery per host
  // With +dbuf_stats=<period>, print running counts every period cycles: lines complete,
  // offers loaded, takes, the cycles from a line's completion to its offer, and the cycles in
  // which a host had a complete line but no offer.
  localparam int unsigned HOST_SLOTS = 1 << HOST_W;

  int unsigned                   stats_period;
  int unsigned                   stats_countdown;
  longint                        stats_cycle;
  logic        [NUM_HOSTS-1:0]   stats_offer_valid_q;
  logic        [NUM_HOSTS-1:0]   stats_take_q;
  logic        [DBUF_SLOTS-1:0]  stats_complete;
  logic        [DBUF_SLOTS-1:0]  stats_complete_q;
  logic        [DBUF_SLOTS-1:0]  stats_offered_q;
  logic        [NUM_HOSTS-1:0]   stats_load;
  logic        [HOST_SLOTS-1:0]  stats_waiting;
  int unsigned                   stats_new_lines   [HOST_SLOTS];
  longint                        stats_complete_cycle[DBUF_SLOTS];
  longint                        stats_lines       [HOST_SLOTS];
  longint                        stats_loads       [NUM_HOSTS];
  longint                        stats_takes       [NUM_HOSTS];
  longint                        stats_wait        [NUM_HOSTS];
  longint                        stats_wait_max    [NUM_HOSTS];
  longint                        stats_starved     [NUM_HOSTS];

  initial begin
    if (!$value$plusargs("dbuf_stats=%d", stats_period)) stats_period = 0;
  end

  // Find completed lines, lines still waiting for an offer and offers loaded this cycle
  always_comb begin
    stats_waiting = '0;
    for (int unsigned host = 0; host < HOST_SLOTS; host++) stats_new_lines[host] = 0;
    for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
      stats_complete[phys] = slot_allocated[phys] && slot_read_q[phys] && (&slot_written[phys]);
      if (stats_complete[phys] && !stats_complete_q[phys]) begin
        stats_new_lines[slot_host_q[phys]]++;
      end
      if (stats_complete[phys] && !stats_offered_q[phys]) begin
        stats_waiting[slot_host_q[phys]] = 1'b1;
      end
    end
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      stats_load[host] = dbuf_hport_drs_valid[host] &&
          (!stats_offer_valid_q[host] || stats_take_q[host]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_cycle         <= 0;
      stats_countdown     <= 0;
      stats_offer_valid_q <= '0;
      stats_take_q        <= '0;
      stats_complete_q    <= '0;
      stats_offered_q     <= '0;
    end else if (stats_period != 0) begin
      stats_cycle         <= stats_cycle + 1;
      stats_offer_valid_q <= dbuf_hport_drs_valid;
      stats_take_q        <= hport_dbuf_drs_take;
      stats_complete_q    <= stats_complete;
      for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
        if (stats_complete[phys] && !stats_complete_q[phys]) begin
          stats_complete_cycle[phys] <= stats_cycle;
        end
        if (!stats_complete[phys]) stats_offered_q[phys] <= 1'b0;
      end
      for (int unsigned host = 0; host < HOST_SLOTS; host++) begin
        stats_lines[host] <= stats_lines[host] + longint'(stats_new_lines[host]);
      end
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (stats_load[host]) begin
          stats_offered_q[phys_of(dbuf_hport_drs[host].slot)] <= 1'b1;
          stats_loads[host] <= stats_loads[host] + 1;
          stats_wait[host] <= stats_wait[host] + stats_cycle -
              stats_complete_cycle[phys_of(dbuf_hport_drs[host].slot)];
          if (stats_cycle - stats_complete_cycle[phys_of(dbuf_hport_drs[host].slot)] >
              stats_wait_max[host]) begin
            stats_wait_max[host] <= stats_cycle -
                stats_complete_cycle[phys_of(dbuf_hport_drs[host].slot)];
          end
        end
        if (hport_dbuf_drs_take[host]) stats_takes[host] <= stats_takes[host] + 1;
        if (stats_waiting[host] && !dbuf_hport_drs_valid[host]) begin
          stats_starved[host] <= stats_starved[host] + 1;
        end
      end

      // Print the counts up to the cycle before
      if (stats_countdown == 0) begin
        stats_countdown <= stats_period - 1;
        for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
          $display("dbuf_stats cycle %0d host %0d lines %0d loads %0d takes %0d wait %0d wait_max %0d starved %0d",
                   stats_cycle, host, stats_lines[host], stats_loads[host], stats_takes[host],
                   stats_wait[host], stats_wait_max[host], stats_starved[host]);
        end
      end else begin
        stats_countdown <= stats_countdown - 1;
      end
    end
  end

  // Bound each pick lane's wait
  // A pick held back for the poison record is not served, so only loaded picks count as grants.
  for (genvar lane = 0; lane < DRS_LANES; lane++) begin : g_drs_lane
    logic [DBUF_SLOTS-1:0] lane_served;

    assign lane_served = lane_grant_c[lane] & {DBUF_SLOTS{lane_load_c[lane]}};

    slv_rr_bound_chk #(
        .N(DBUF_SLOTS)
    ) u_drs_rr_bound_chk (
        .clk      (clk),
        .rst_n    (rst_n),
        .arb_req  (lane_candidates_c[lane]),
        .arb_grant(lane_served)
    );
  end

endmodule
