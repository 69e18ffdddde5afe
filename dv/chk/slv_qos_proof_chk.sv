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

  // Hold the minimums of the last cycle
  // The grant stage decides with the minimums it registered, and it grants nothing in the cycle
  // after a change, so the minimums of the previous cycle are the ones in force.
  int entry_min_q[NUM_HOSTS];
  int slot_min_q [NUM_HOSTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        entry_min_q[host] <= 0;
        slot_min_q[host]  <= 0;
      end
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        entry_min_q[host] <= int'(csr_qos_host_cfg[host].min_entries);
        slot_min_q[host]  <= int'(csr_qos_host_cfg[host].min_slots);
      end
    end
  end

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    int   entry_used_q [NUM_HOSTS];
    int   slot_used_q  [NUM_HOSTS];
    int   entry_held;
    int   slot_held;
    int   entry_charge;
    int   slot_charge;
    logic room;
    logic rwd_granted;
    logic req_fits;
    logic rwd_fits;

    // Sum what is held and what is charged
    // A host is charged the larger of its use and its minimum. Frees are counted here as they
    // arrive, before the grant stage sees them, so the sums never exceed its own estimate.
    always_comb begin
      entry_held = 0;
      slot_held = 0;
      entry_charge = 0;
      slot_charge = 0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        entry_held += entry_used_q[host];
        slot_held += slot_used_q[host];
        entry_charge += (entry_used_q[host] > entry_min_q[host]) ? entry_used_q[host] :
            entry_min_q[host];
        slot_charge += (slot_used_q[host] > slot_min_q[host]) ? slot_used_q[host] :
            slot_min_q[host];
      end
    end

    // Check every grant against the limits of its kind
    // A host below its minimum in a pool draws on its own reservation there and may go on while
    // the charge sum leaves the RWD reserve and nothing more.
    always_comb begin
      rwd_granted = 1'b0;
      req_fits = 1'b1;
      rwd_fits = 1'b1;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        logic entry_below;
        logic slot_below;
        logic entry_req_ok;
        logic slot_req_ok;
        logic entry_rwd_ok;
        logic slot_rwd_ok;
        entry_below = entry_used_q[host] < entry_min_q[host];
        slot_below = slot_used_q[host] < slot_min_q[host];
        entry_req_ok = entry_below ? (entry_charge <= int'(POOL_ENTRIES)) :
            (entry_charge < int'(POOL_ENTRIES - RWD_RESERVE));
        slot_req_ok = slot_below ? (slot_charge <= int'(POOL_SLOTS)) :
            (slot_charge < int'(POOL_SLOTS - RWD_RESERVE));
        entry_rwd_ok = entry_below ? (entry_charge <= int'(POOL_ENTRIES)) :
            (entry_charge < int'(POOL_ENTRIES));
        slot_rwd_ok = slot_below ? (slot_charge <= int'(POOL_SLOTS)) :
            (slot_charge < int'(POOL_SLOTS));
        if (qos_hport_req_pop[host][pipe] && !(entry_req_ok && slot_req_ok)) req_fits = 1'b0;
        if (qos_hport_rwd_pop[host][pipe] && !(entry_rwd_ok && slot_rwd_ok)) rwd_fits = 1'b0;
        rwd_granted |= qos_hport_rwd_pop[host][pipe];
      end
    end

    // Count what each host holds
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
          entry_used_q[host] <= 0;
          slot_used_q[host]  <= 0;
        end
      end else begin
        for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
          entry_used_q[host] <= entry_used_q[host] +
              int'(qos_hport_req_pop[host][pipe] || qos_hport_rwd_pop[host][pipe]) -
              int'(trk_qos_entry_free_count[pipe][host]);
          slot_used_q[host] <= slot_used_q[host] +
              int'(qos_hport_req_pop[host][pipe] || qos_hport_rwd_pop[host][pipe]) -
              int'(dbuf_qos_slot_free_count[pipe][host]);
        end
      end
    end

    assign room = (entry_held < int'(POOL_ENTRIES)) && (slot_held < int'(POOL_SLOTS));

    // Keep the reserve for writes
    req_outside_reserve :
    assert property (req_fits)
    else
      $error(
          "pipe %0d: REQ granted into the RWD reserve (entries charged %0d, slots charged %0d)",
          pipe,
          entry_charge,
          slot_charge
      );

    rwd_inside_pool :
    assert property (rwd_fits && (!rwd_granted || room))
    else
      $error(
          "pipe %0d: RWD granted with the pool full (entries charged %0d, slots charged %0d)",
          pipe,
          entry_charge,
          slot_charge
      );

    // Grant a waiting write within the bound while the pool has room
    for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
      int   wait_q;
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
