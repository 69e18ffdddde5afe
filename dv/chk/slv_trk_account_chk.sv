// Tracker busy-host checker

module slv_trk_account_chk
  import slv_pkg::*;
#(
    parameter int unsigned ENTRIES   = 128,
    parameter int unsigned NUM_HOSTS = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             alloc_fire,
    input logic [   HOST_W-1:0]             alloc_host,
    input logic [  ENTRIES-1:0]             entry_owned,
    input logic [  ENTRIES-1:0][HOST_W-1:0] entry_host,
    input logic [NUM_HOSTS-1:0]             trk_hport_busy
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Mark each host that owns an entry or is allocating one
  logic [NUM_HOSTS-1:0] owner_busy;
  logic [NUM_HOSTS-1:0] owner_busy_q;

  always_comb begin
    owner_busy = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (entry_owned[entry] && (entry_host[entry] == HOST_W'(host))) begin
          owner_busy[host] = 1'b1;
        end
      end
    end
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (alloc_fire && (alloc_host == HOST_W'(host))) begin
        owner_busy[host] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_busy_q <= '0;
    end else begin
      owner_busy_q <= owner_busy;
    end
  end

  // Compare the counted busy flags with the entries' owners
  busy_matches_owners :
  assert property (trk_hport_busy == owner_busy_q)
  else $error("trk_hport_busy %b, entries' owners %b", trk_hport_busy, owner_busy_q);

endmodule
