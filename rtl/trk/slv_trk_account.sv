// Tracker occupancy, frees and busy flags

module slv_trk_account
  import slv_pkg::*;
#(
    parameter int unsigned ENTRIES   = 128,
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned FREES     = 6
) (
    input logic clk,
    input logic rst_n,

    // Entry table view (an eviction entry belongs to no host or generation)
    input logic [ENTRIES-1:0] entry_owned,
    input logic [ENTRIES-1:0] entry_generation,

    // Allocations
    input logic              alloc_fire,
    input logic [HOST_W-1:0] alloc_host,
    input logic              alloc_generation,
    input logic              evict_alloc_valid,

    // Frees
    input logic [NUM_HOSTS-1:0]             ndr_free,
    input logic [    FREES-1:0]             free_valid,
    input logic [    FREES-1:0][HOST_W-1:0] free_host,
    input logic                             evict_free,

    output logic [NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count,
    output logic [  COUNT_W-1:0]      trk_qos_occupancy,
    output logic [          1:0]      trk_dcm_gen_busy,
    output logic [NUM_HOSTS-1:0]      trk_hport_busy
);

  localparam int unsigned FREE_SUM_W = $clog2(FREES + NUM_HOSTS + 2);
  localparam int unsigned HOST_COUNT_W = $clog2(ENTRIES + 1);

  // Count frees per host
  logic [NUM_HOSTS-1:0][3:0] free_count_e;
  logic [FREE_SUM_W-1:0] free_total_e;

  always_comb begin
    free_total_e = FREE_SUM_W'(evict_free);
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      free_count_e[host] = 4'(ndr_free[host]);
      free_total_e = free_total_e + FREE_SUM_W'(ndr_free[host]);
    end
    for (int unsigned source = 0; source < FREES; source++) begin
      free_total_e = free_total_e + FREE_SUM_W'(free_valid[source]);
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (free_valid[source] && (free_host[source] == HOST_W'(host))) begin
          free_count_e[host] = free_count_e[host] + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_qos_entry_free_count <= '0;
    end else begin
      trk_qos_entry_free_count <= free_count_e;
    end
  end

  // Track occupancy, eviction entries included
  logic [COUNT_W-1:0] occupancy_q;
  logic occupancy_enable;

  assign occupancy_enable = alloc_fire || evict_alloc_valid || (free_total_e != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (occupancy_enable) begin
      occupancy_q <= occupancy_q + COUNT_W'(alloc_fire) + COUNT_W'(evict_alloc_valid) -
          COUNT_W'(free_total_e);
    end
  end

  assign trk_qos_occupancy = occupancy_q;

  // Count each host's entries from its allocations and reported frees
  // The frees above name the host of every entry that leaves, so the count equals the host's
  // entries without a compare of every entry's host.
  logic [NUM_HOSTS-1:0] host_busy;
  logic [NUM_HOSTS-1:0] host_busy_q;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host_count
    logic host_alloc;
    logic [HOST_COUNT_W-1:0] host_count_q;

    assign host_alloc = alloc_fire && (alloc_host == HOST_W'(host));
    assign host_busy[host] = (host_count_q != '0) || host_alloc;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_count_q <= '0;
      end else if (host_alloc || (free_count_e[host] != '0)) begin
        host_count_q <= host_count_q + HOST_COUNT_W'(host_alloc) -
            HOST_COUNT_W'(free_count_e[host]);
      end
    end
  end

  // Report busy generations, counting the entry being allocated
  logic [1:0] generation_busy;
  logic [1:0] generation_busy_q;

  always_comb begin
    generation_busy = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (entry_owned[entry]) begin
        generation_busy[entry_generation[entry]] = 1'b1;
      end
    end
    if (alloc_fire) begin
      generation_busy[alloc_generation] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q <= '0;
      generation_busy_q <= '0;
    end else begin
      host_busy_q <= host_busy;
      generation_busy_q <= generation_busy;
    end
  end

  assign trk_hport_busy   = host_busy_q;
  assign trk_dcm_gen_busy = generation_busy_q;

endmodule
