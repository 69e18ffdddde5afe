// Tracker DRS take match

module slv_trk_retire
  import slv_pkg::*;
#(
    parameter int unsigned ENTRIES   = 128,
    parameter int unsigned NUM_HOSTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input logic [ENTRIES-1:0] entry_drs,

    // Slot of each allocated request
    input logic [   ENTRIES-1:0] alloc_set,
    input logic [SLOT_IDX_W-1:0] alloc_slot,

    // DRS lines handed to the host ports
    input logic [NUM_HOSTS-1:0]                 hport_trk_drs_take,
    input logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] hport_trk_drs_slot,

    output logic [ENTRIES-1:0] take_hit
);

  // Register the takes, which come late in the host port's cycle
  logic [NUM_HOSTS-1:0] take_valid_e;
  logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] take_slot_e;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_e <= '0;
    end else begin
      take_valid_e <= hport_trk_drs_take;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (hport_trk_drs_take[host]) begin
        take_slot_e[host] <= hport_trk_drs_slot[host];
      end
    end
  end

  // Keep the slot of each request, compared by every entry at each take
  logic [ENTRIES-1:0][SLOT_IDX_W-1:0] entry_slot_q;

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (alloc_set[entry]) begin
        entry_slot_q[entry] <= alloc_slot;
      end
    end
  end

  // Match each take with the coherent read waiting on its slot
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      take_hit[entry] = 1'b0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (take_valid_e[host] && (take_slot_e[host] == entry_slot_q[entry])) begin
          take_hit[entry] = entry_drs[entry];
        end
      end
    end
  end

endmodule
