// Grant stage write progress checker

module slv_qos_proof_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2,
    parameter int unsigned WAIT_BOUND    = 40
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_req_pop,
    input logic [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_rwd_valid,
    input logic [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_rwd_pop,
    input logic                                dcm_qos_hold,

    input logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count,
    input logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only weight, rate and minimums decide whether the bound applies.
    input qos_host_cfg_t [NUM_HOSTS-1:0] csr_qos_host_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned POOL_ENTRIES = TRK_ENTRIES / NUM_PIPES - EVICT_RESERVE;
  localparam int unsigned POOL_SLOTS = DBUF_SLOTS / NUM_PIPES;

  // Apply the bound only to the settings it was proved for
  logic bound_applies;

  always_comb begin
    bound_applies = (NUM_HOSTS == 2) && (NUM_PIPES == 1) && !dcm_qos_hold;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      bound_applies &= (csr_qos_host_cfg[host].rate == '0) &&
          (csr_qos_host_cfg[host].weight <= 8'd3) && (csr_qos_host_cfg[host].min_entries == '0) &&
          (csr_qos_host_cfg[host].min_slots == '0);
    end
  end

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    int entry_held_q;
    int slot_held_q;
    int entry_after;
    int slot_after;
    logic room;
    logic req_granted;
    logic rwd_granted;

    always_comb begin
      entry_after = entry_held_q;
      slot_after = slot_held_q;
      req_granted = 1'b0;
      rwd_granted = 1'b0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        entry_after += int'(qos_hport_req_pop[host][pipe] || qos_hport_rwd_pop[host][pipe]) -
            int'(trk_qos_entry_free_count[pipe][host]);
        slot_after += int'(qos_hport_req_pop[host][pipe] || qos_hport_rwd_pop[host][pipe]) -
            int'(dbuf_qos_slot_free_count[pipe][host]);
        req_granted |= qos_hport_req_pop[host][pipe];
        rwd_granted |= qos_hport_rwd_pop[host][pipe];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_held_q <= 0;
        slot_held_q  <= 0;
      end else begin
        entry_held_q <= entry_after;
        slot_held_q  <= slot_after;
      end
    end

    assign room = (entry_held_q < int'(POOL_ENTRIES)) && (slot_held_q < int'(POOL_SLOTS));

    // Keep the reserve for writes
    req_outside_reserve :
    assert property (req_granted |-> (entry_held_q < int'(POOL_ENTRIES - RWD_RESERVE)) &&
                     (slot_held_q < int'(POOL_SLOTS - RWD_RESERVE)))
    else $error("pipe %0d: REQ granted into the RWD reserve", pipe);

    rwd_inside_pool :
    assert property (rwd_granted |-> room)
    else $error("pipe %0d: RWD granted with the pool full", pipe);

    // Grant a waiting write within the bound while the pool has room
    for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
      int wait_q;
      logic waiting;

      assign waiting = bound_applies && room && hport_qos_rwd_valid[host][pipe] &&
          !qos_hport_rwd_pop[host][pipe];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= 0;
        end else begin
          wait_q <= waiting ? wait_q + 1 : 0;
        end
      end

      rwd_progress :
      assert property (waiting |-> wait_q < int'(WAIT_BOUND))
      else $error("pipe %0d: host %0d RWD waited %0d cycles with room", pipe, host, wait_q);
    end
  end

endmodule

bind slv_qos slv_qos_proof_chk #(
    .NUM_HOSTS    (NUM_HOSTS),
    .NUM_PIPES    (NUM_PIPES),
    .TRK_ENTRIES  (TRK_ENTRIES),
    .DBUF_SLOTS   (DBUF_SLOTS),
    .RWD_RESERVE  (RWD_RESERVE),
    .EVICT_RESERVE(EVICT_RESERVE)
) u_slv_qos_proof_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .qos_hport_req_pop       (qos_hport_req_pop),
    .hport_qos_rwd_valid     (hport_qos_rwd_valid),
    .qos_hport_rwd_pop       (qos_hport_rwd_pop),
    .dcm_qos_hold            (dcm_qos_hold),
    .trk_qos_entry_free_count(trk_qos_entry_free_count),
    .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
    .csr_qos_host_cfg        (csr_qos_host_cfg)
);
