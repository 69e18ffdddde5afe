// Data buffer slot accounting checker

module slv_dbuf_proof_chk
  import slv_pkg::*;
#(
    parameter  int unsigned DBUF_SLOTS = 256,
    parameter  int unsigned NUM_PIPES  = 2,
    parameter  int unsigned NUM_HOSTS  = 8,
    parameter  int unsigned NUM_MPORTS = 4,
    localparam int unsigned PORTS      = NUM_HOSTS + NUM_MPORTS,
    localparam int unsigned PHYS_W     = $clog2(DBUF_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    input logic        [NUM_PIPES-1:0]                 dbuf_trk_slot_valid,
    input logic        [NUM_PIPES-1:0]                 trk_dbuf_alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot and host fields are counted.
    input slot_alloc_t [NUM_PIPES-1:0]                 trk_dbuf_alloc,
    input dbuf_read_t  [    PORTS-1:0]                 port_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_PIPES-1:0]                 trk_dbuf_release_valid,
    input logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0] trk_dbuf_release_slot,
    input logic        [    PORTS-1:0]                 port_rd_ready,

    input logic [DBUF_SLOTS-1:0] slot_allocated,

    input logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned POOL_SLOTS = DBUF_SLOTS / NUM_PIPES;
  localparam int unsigned POOL_W = $clog2(POOL_SLOTS);

  function automatic logic [PHYS_W-1:0] phys_of(input logic [SLOT_IDX_W-1:0] slot);
    return (NUM_PIPES > 1) ? PHYS_W'({slot[SLOT_IDX_W-1], slot[POOL_W-1:0]}) :
        PHYS_W'(slot[POOL_W-1:0]);
  endfunction

  // Record the host of each slot from its allocation
  logic [DBUF_SLOTS-1:0][HOST_W-1:0] slot_host_q;

  always_ff @(posedge clk) begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (trk_dbuf_alloc_valid[pipe]) begin
        slot_host_q[phys_of(trk_dbuf_alloc[pipe].slot)] <= trk_dbuf_alloc[pipe].host;
      end
    end
  end

  // Count releases per pool and host
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] release_count;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] release_count_q;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] release_count_q2;

  function automatic logic pipe_of(input logic [PHYS_W-1:0] phys);
    return (NUM_PIPES > 1) ? phys[PHYS_W-1] : 1'b0;
  endfunction

  always_comb begin
    release_count = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (trk_dbuf_release_valid[pipe]) begin
        release_count[pipe][slot_host_q[phys_of(trk_dbuf_release_slot[pipe])]] += 4'd1;
      end
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (port_rd_ready[port] && port_rd[port].release_slot) begin
        release_count[pipe_of(phys_of(port_rd[port].slot))][
            slot_host_q[phys_of(port_rd[port].slot)]] += 4'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q  <= '0;
      release_count_q2 <= '0;
    end else begin
      release_count_q  <= release_count;
      release_count_q2 <= release_count_q;
    end
  end

  // Offer a slot whenever the pool has one free
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pool
    offer_while_free :
    assert property (!dbuf_trk_slot_valid[pipe] |-> &slot_allocated[pipe*POOL_SLOTS+:POOL_SLOTS])
    else $error("pipe %0d offers no slot with free slots in its pool", pipe);
  end

  // Report every free once, to its pool and host
  free_reported :
  assert property (dbuf_qos_slot_free_count == release_count_q2)
  else $error("slot frees reported %h, released %h", dbuf_qos_slot_free_count, release_count_q2);

endmodule

bind slv_dbuf slv_dbuf_proof_chk #(
    .DBUF_SLOTS(DBUF_SLOTS),
    .NUM_PIPES (NUM_PIPES),
    .NUM_HOSTS (NUM_HOSTS),
    .NUM_MPORTS(NUM_MPORTS)
) u_slv_dbuf_proof_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dbuf_trk_slot_valid     (dbuf_trk_slot_valid),
    .trk_dbuf_alloc_valid    (trk_dbuf_alloc_valid),
    .trk_dbuf_alloc          (trk_dbuf_alloc),
    .port_rd                 (port_rd_b0),
    .trk_dbuf_release_valid  (trk_dbuf_release_valid),
    .trk_dbuf_release_slot   (trk_dbuf_release_slot),
    .port_rd_ready           (port_rd_ready_b0),
    .slot_allocated          (slot_allocated),
    .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count)
);
