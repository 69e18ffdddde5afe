// Grant to tracker checker

module slv_grant_trk_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS          = 8,
    parameter int unsigned NUM_PIPES          = 2,
    parameter int unsigned GRANT_DRAIN_CYCLES = 8
) (
    input logic clk,
    input logic rst_n,

    // Grants
    input logic [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_req_pop,
    input logic [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_rwd_pop,

    // Tracker allocations
    input logic     [NUM_PIPES-1:0] dec_trk_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the host of an allocation is read.
    input trk_req_t [NUM_PIPES-1:0] dec_trk_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // Busy flags of each host
    input logic [NUM_HOSTS-1:0] trk_hport_busy,
    input logic [NUM_HOSTS-1:0] hport_sf_host_busy
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Room for one grant a cycle over the longest time to allocation, and one more
  localparam int unsigned DEPTH = GRANT_DRAIN_CYCLES + 2;
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned PENDING_W = $clog2(NUM_PIPES * DEPTH + 1);

  logic [31:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Queue each pipeline's grants in order, as decode keeps them in order
  logic [NUM_PIPES-1:0] grant_valid;
  logic [NUM_PIPES-1:0][HOST_W-1:0] grant_host;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] grant_by_host;
  logic [NUM_HOSTS-1:0][NUM_PIPES-1:0] alloc_by_host;

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    logic [2*NUM_HOSTS-1:0] pops;
    logic [HOST_W-1:0] host_q[DEPTH];
    logic [31:0] granted_q[DEPTH];
    logic [POINTER_W-1:0] write_q;
    logic [POINTER_W-1:0] read_q;
    logic [FILL_W-1:0] fill_q;

    always_comb begin
      grant_host[pipe] = '0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        pops[2*host] = qos_hport_req_pop[host][pipe];
        pops[2*host+1] = qos_hport_rwd_pop[host][pipe];
        grant_by_host[pipe][host] = pops[2*host] || pops[2*host+1];
        if (grant_by_host[pipe][host]) grant_host[pipe] = HOST_W'(host);
        alloc_by_host[host][pipe] = dec_trk_valid[pipe]
            && (dec_trk_req[pipe].host == HOST_W'(host));
      end
    end

    assign grant_valid[pipe] = pops != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= '0;
        read_q  <= '0;
        fill_q  <= '0;
      end else begin
        if (grant_valid[pipe]) write_q <= (write_q == POINTER_W'(DEPTH - 1)) ? '0 : write_q + 1'b1;
        if (dec_trk_valid[pipe]) read_q <= (read_q == POINTER_W'(DEPTH - 1)) ? '0 : read_q + 1'b1;
        fill_q <= fill_q + FILL_W'(grant_valid[pipe]) - FILL_W'(dec_trk_valid[pipe]);
      end
    end

    always_ff @(posedge clk) begin
      if (grant_valid[pipe]) begin
        host_q[write_q] <= grant_host[pipe];
        granted_q[write_q] <= cycle_q;
      end
    end

    a_one_grant :
    assert property ($onehot0(pops))
    else $error("pipeline %0d granted more than one request in a cycle", pipe);

    a_queue_room :
    assert property (grant_valid[pipe] |-> fill_q < FILL_W'(DEPTH))
    else $error("pipeline %0d holds %0d grants not yet allocated", pipe, fill_q);

    // Every allocation is the oldest grant of its pipeline, for the same host
    a_alloc_granted :
    assert property (dec_trk_valid[pipe] |-> fill_q != '0)
    else $error("pipeline %0d allocated a tracker entry that no grant asked for", pipe);

    a_alloc_host :
    assert property (dec_trk_valid[pipe] && (fill_q != '0)
        |-> dec_trk_req[pipe].host == host_q[read_q])
    else
      $error(
          "pipeline %0d allocated for host %0d, oldest grant was for host %0d",
          pipe,
          dec_trk_req[pipe].host,
          host_q[read_q]
      );

    // A grant reaches the tracker within GRANT_DRAIN_CYCLES, so the port's count covers it
    a_alloc_in_time :
    assert property (fill_q != '0 |-> cycle_q - granted_q[read_q] <= GRANT_DRAIN_CYCLES)
    else
      $error(
          "pipeline %0d grant for host %0d not allocated %0d cycles later",
          pipe,
          host_q[read_q],
          cycle_q - granted_q[read_q]
      );
  end

  // Count each host's grants not yet allocated
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    logic [PENDING_W-1:0] pending_q;
    logic [PENDING_W-1:0] granted_now;
    logic [PENDING_W-1:0] allocated_now;

    always_comb begin
      granted_now   = '0;
      allocated_now = '0;
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        granted_now   = granted_now + PENDING_W'(grant_by_host[pipe][host]);
        allocated_now = allocated_now + PENDING_W'(alloc_by_host[host][pipe]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= '0;
      end else begin
        pending_q <= pending_q + granted_now - allocated_now;
      end
    end

    // The filter must see the host busy while a grant is on its way to the tracker
    a_pending_host_busy :
    assert property (pending_q != '0 |-> hport_sf_host_busy[host])
    else
      $error("host %0d not busy towards the filter with %0d grants on their way", host, pending_q);

    // The tracker's flag takes over in the cycle after the allocation
    a_alloc_tracker_busy :
    assert property (alloc_by_host[host] != '0 |=> trk_hport_busy[host])
    else $error("host %0d allocated without its tracker busy flag in the next cycle", host);
  end

endmodule

bind slv_top slv_grant_trk_chk #(
    .NUM_HOSTS(NUM_HOSTS),
    .NUM_PIPES(NUM_PIPES)
) u_slv_grant_trk_chk (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .qos_hport_req_pop (qos_hport_req_pop),
    .qos_hport_rwd_pop (qos_hport_rwd_pop),
    .dec_trk_valid     (dec_trk_valid),
    .dec_trk_req       (dec_trk_req),
    .trk_hport_busy    (trk_hport_busy),
    .hport_sf_host_busy(hport_sf_host_busy)
);
