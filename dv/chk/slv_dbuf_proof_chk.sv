// Data buffer slot accounting checker

module slv_dbuf_proof_chk
  import slv_pkg::*;
#(
    parameter  int unsigned DBUF_SLOTS = 256,
    parameter  int unsigned NUM_PIPES  = 2,
    parameter  int unsigned NUM_HOSTS  = 8,
    localparam int unsigned PHYS_W     = $clog2(DBUF_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    input logic        [NUM_PIPES-1:0] dbuf_qos_slot_valid,
    input logic        [NUM_PIPES-1:0] qos_dbuf_alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot and host fields are counted.
    input slot_alloc_t [NUM_PIPES-1:0] qos_dbuf_alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [DBUF_SLOTS-1:0] slot_allocated,
    input logic [DBUF_SLOTS-1:0] slot_alloc_hit,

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
      if (qos_dbuf_alloc_valid[pipe]) begin
        slot_host_q[phys_of(qos_dbuf_alloc[pipe].slot)] <= qos_dbuf_alloc[pipe].host;
      end
    end
  end

  // Count the slots that fell free in the cycle before, per pool and host
  // A free is counted from the allocated bits alone, so a held release counts once it lands.
  logic [DBUF_SLOTS-1:0] slot_allocated_q;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] release_count;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] release_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_allocated_q <= '0;
    end else begin
      slot_allocated_q <= slot_allocated;
    end
  end

  always_comb begin
    release_count = '0;
    for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
      if (slot_allocated_q[phys] && !slot_allocated[phys]) begin
        release_count[phys/POOL_SLOTS][slot_host_q[phys]] += 4'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q <= '0;
    end else begin
      release_count_q <= release_count;
    end
  end

  // Offer a slot whenever the pool has one free
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pool
    offer_while_free :
    assert property (!dbuf_qos_slot_valid[pipe] |-> &(slot_allocated[pipe*POOL_SLOTS+:POOL_SLOTS]
        | slot_alloc_hit[pipe*POOL_SLOTS+:POOL_SLOTS]))
    else $error("pipe %0d offers no slot with free slots in its pool", pipe);
  end

  // Report every free once, to its pool and host
  free_reported :
  assert property (dbuf_qos_slot_free_count == release_count_q)
  else $error("slot frees reported %h, released %h", dbuf_qos_slot_free_count, release_count_q);

endmodule

bind slv_dbuf slv_dbuf_proof_chk #(
    .DBUF_SLOTS(DBUF_SLOTS),
    .NUM_PIPES (NUM_PIPES),
    .NUM_HOSTS (NUM_HOSTS)
) u_slv_dbuf_proof_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dbuf_qos_slot_valid     (dbuf_qos_slot_valid),
    .qos_dbuf_alloc_valid    (qos_dbuf_alloc_valid),
    .qos_dbuf_alloc          (qos_dbuf_alloc),
    .slot_alloc_hit          (slot_alloc_hit),
    .slot_allocated          (slot_allocated),
    .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count)
);
