// Grant stage and load class

module slv_qos
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned NUM_MPORTS    = 4,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2
) (
    input logic clk,
    input logic rst_n,

    // Queue heads from the host ports
    input  logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_req_valid,
    input  host_req_t [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_req,
    output logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_req_pop,
    input  logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_rwd_valid,
    input  host_req_t [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_rwd,
    output logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_rwd_pop,

    // Grants
    output logic      [NUM_PIPES-1:0] qos_dec_valid,
    output pipe_req_t [NUM_PIPES-1:0] qos_dec_req,
    input  logic                      dcm_qos_hold,

    // Free slot each grant takes
    /* verilator lint_off UNUSEDSIGNAL */
    // The slot charge guarantees a free slot for every grant, and the bound checker asserts it.
    input logic [NUM_PIPES-1:0]                 dbuf_qos_slot_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_qos_slot,

    // Entry and slot returns per host
    input logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count,
    input logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count,

    // Settings
    input qos_host_cfg_t [NUM_HOSTS-1:0]              csr_qos_host_cfg,
    input logic          [          2:0][COUNT_W-1:0] csr_qos_load_threshold,

    // Load class
    input  logic [   NUM_PIPES-1:0][COUNT_W-1:0] trk_qos_occupancy,
    input  logic [  NUM_MPORTS-1:0][COUNT_W-1:0] mport_qos_queue_count,
    output logic [LOAD_CLASS_W-1:0]              qos_hport_load_class
);

  localparam int unsigned TRK_HALF = TRK_ENTRIES / NUM_PIPES;
  localparam int unsigned SLOT_POOL = DBUF_SLOTS / NUM_PIPES;
  localparam int unsigned HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int unsigned WEIGHT_W = $bits(csr_qos_host_cfg[0].weight);
  localparam int unsigned MIN_W = $bits(csr_qos_host_cfg[0].min_entries);

  // Settings per host
  logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] host_weight;
  logic [NUM_HOSTS-1:0][MIN_W-1:0] host_min_entries;
  logic [NUM_HOSTS-1:0][MIN_W-1:0] host_min_slots;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      host_weight[host] = csr_qos_host_cfg[host].weight;
      host_min_entries[host] = csr_qos_host_cfg[host].min_entries;
      host_min_slots[host] = csr_qos_host_cfg[host].min_slots;
    end
  end

  // Accounting per pipeline
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] entry_req_ok_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] entry_rwd_ok_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] slot_req_ok_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] slot_rwd_ok_g;
  logic [NUM_PIPES-1:0] grant_valid_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] grant_host_g;

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_account
    slv_qos_account #(
        .NUM_HOSTS  (NUM_HOSTS),
        .POOL_SIZE  (TRK_HALF),
        .HELD       (EVICT_RESERVE),
        .RWD_RESERVE(RWD_RESERVE),
        .FREE_W     (4),
        .MIN_W      (MIN_W)
    ) u_entry_account (
        .clk           (clk),
        .rst_n         (rst_n),
        .grant_valid   (grant_valid_g[pipe]),
        .grant_host    (grant_host_g[pipe]),
        .free_count    (trk_qos_entry_free_count[pipe]),
        .host_min      (host_min_entries),
        .account_req_ok(entry_req_ok_g[pipe]),
        .account_rwd_ok(entry_rwd_ok_g[pipe])
    );

    slv_qos_account #(
        .NUM_HOSTS  (NUM_HOSTS),
        .POOL_SIZE  (SLOT_POOL),
        .HELD       (0),
        .RWD_RESERVE(RWD_RESERVE),
        .FREE_W     (4),
        .MIN_W      (MIN_W)
    ) u_slot_account (
        .clk           (clk),
        .rst_n         (rst_n),
        .grant_valid   (grant_valid_g[pipe]),
        .grant_host    (grant_host_g[pipe]),
        .free_count    (dbuf_qos_slot_free_count[pipe]),
        .host_min      (host_min_slots),
        .account_req_ok(slot_req_ok_g[pipe]),
        .account_rwd_ok(slot_rwd_ok_g[pipe])
    );
  end

  // Find eligible queue heads
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] req_candidate_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] rwd_candidate_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] host_eligible_g;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        req_candidate_g[pipe][host] = hport_qos_req_valid[host][pipe] && entry_req_ok_g[pipe][host]
                                    && slot_req_ok_g[pipe][host];
        rwd_candidate_g[pipe][host] = hport_qos_rwd_valid[host][pipe] && entry_rwd_ok_g[pipe][host]
                                    && slot_rwd_ok_g[pipe][host];
        host_eligible_g[pipe][host] = req_candidate_g[pipe][host] || rwd_candidate_g[pipe][host];
      end
    end
  end

  // Token buckets shared by the pipelines
  logic [NUM_HOSTS-1:0] bucket_unregulated;
  logic [NUM_HOSTS-1:0] bucket_has_one;
  logic [NUM_HOSTS-1:0] bucket_has_two;
  logic [NUM_HOSTS-1:0][1:0] bucket_spent;
  logic [NUM_HOSTS-1:0] preferred_pipe_q;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_bucket
    slv_qos_bucket #(
        .RATE_W    ($bits(csr_qos_host_cfg[host].rate)),
        .BURST_W   ($bits(csr_qos_host_cfg[host].burst)),
        .FRACTION_W(8)
    ) u_bucket (
        .clk               (clk),
        .rst_n             (rst_n),
        .bucket_rate       (csr_qos_host_cfg[host].rate),
        .bucket_burst      (csr_qos_host_cfg[host].burst),
        .bucket_spent      (bucket_spent[host]),
        .bucket_unregulated(bucket_unregulated[host]),
        .bucket_has_one    (bucket_has_one[host]),
        .bucket_has_two    (bucket_has_two[host])
    );
  end

  // Gate hosts on their tokens
  // A host eligible in both pipelines needs one token for its preferred pipeline and two for the
  // other, so two grants in one cycle are always paid for. A head refused by the pools still counts
  // as waiting for the arbiter's rounds, but a head held back by its bucket does not.
  logic [NUM_HOSTS-1:0] eligible_in_both_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] token_ok_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] arb_request_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] arb_waiting_g;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      eligible_in_both_g[host] = (NUM_PIPES > 1) && host_eligible_g[0][host]
                               && host_eligible_g[NUM_PIPES-1][host];
    end
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (bucket_unregulated[host]) begin
          token_ok_g[pipe][host] = 1'b1;
        end else if (eligible_in_both_g[host] && (preferred_pipe_q[host] != 1'(pipe))) begin
          token_ok_g[pipe][host] = bucket_has_two[host];
        end else begin
          token_ok_g[pipe][host] = bucket_has_one[host];
        end
        arb_request_g[pipe][host] = host_eligible_g[pipe][host] && token_ok_g[pipe][host];
        arb_waiting_g[pipe][host] = (hport_qos_req_valid[host][pipe]
                                  || hport_qos_rwd_valid[host][pipe])
                                  && (bucket_unregulated[host] || bucket_has_one[host]);
      end
    end
  end

  // Arbitrate each pipeline
  logic [NUM_PIPES-1:0][HOST_IDX_W-1:0] grant_idx_g;
  logic [NUM_PIPES-1:0] arb_valid_g;

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_arb
    slv_qos_wrr #(
        .NUM_HOSTS(NUM_HOSTS),
        .WEIGHT_W (WEIGHT_W)
    ) u_wrr (
        .clk            (clk),
        .rst_n          (rst_n),
        .wrr_request    (arb_request_g[pipe]),
        .wrr_waiting    (arb_waiting_g[pipe]),
        .wrr_weight     (host_weight),
        .wrr_advance    (!dcm_qos_hold),
        .wrr_grant      (grant_host_g[pipe]),
        .wrr_grant_idx  (grant_idx_g[pipe]),
        .wrr_grant_valid(arb_valid_g[pipe])
    );

    assign grant_valid_g[pipe] = arb_valid_g[pipe] && !dcm_qos_hold;
  end

  // Alternate REQ and RWD within a host
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] pick_rwd_g;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0] last_rwd_q;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        pick_rwd_g[pipe][host] = rwd_candidate_g[pipe][host]
                               && (!req_candidate_g[pipe][host] || !last_rwd_q[pipe][host]);
      end
    end
  end

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_kind
    for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
      logic kind_enable;

      assign kind_enable = grant_valid_g[pipe] && grant_host_g[pipe][host];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_rwd_q[pipe][host] <= 1'b0;
        end else if (kind_enable) begin
          last_rwd_q[pipe][host] <= pick_rwd_g[pipe][host];
        end
      end
    end
  end

  // Pop the granted heads
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        qos_hport_req_pop[host][pipe] = grant_valid_g[pipe] && grant_host_g[pipe][host]
                                        && !pick_rwd_g[pipe][host];
        qos_hport_rwd_pop[host][pipe] = grant_valid_g[pipe] && grant_host_g[pipe][host]
                                        && pick_rwd_g[pipe][host];
      end
    end
  end

  // Spend tokens and move the preferred pipeline
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_spend
    logic preferred_granted;

    always_comb begin
      bucket_spent[host] = '0;
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        bucket_spent[host] = bucket_spent[host] +
            2'(grant_valid_g[pipe] && grant_host_g[pipe][host]);
      end
    end

    assign preferred_granted = grant_valid_g[preferred_pipe_q[host]]
                               && grant_host_g[preferred_pipe_q[host]][host];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        preferred_pipe_q[host] <= 1'b0;
      end else if (preferred_granted && (NUM_PIPES > 1)) begin
        preferred_pipe_q[host] <= !preferred_pipe_q[host];
      end
    end
  end

  // Register the grants
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_out
    host_req_t granted_head_g;
    pipe_req_t grant_g;
    pipe_req_t grant_d1;
    logic grant_valid_d1;

    always_comb begin
      granted_head_g = '0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (grant_host_g[pipe][host]) begin
          granted_head_g |= pick_rwd_g[pipe][host] ? hport_qos_rwd[host][pipe] :
              hport_qos_req[host][pipe];
        end
      end
    end

    always_comb begin
      grant_g.host = HOST_W'(grant_idx_g[pipe]);
      grant_g.rwd = |(grant_host_g[pipe] & pick_rwd_g[pipe]);
      grant_g.tag = granted_head_g.tag;
      grant_g.op = granted_head_g.op;
      grant_g.hpa_line = granted_head_g.hpa_line;
      grant_g.slot = dbuf_qos_slot[pipe];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_valid_d1 <= 1'b0;
      end else begin
        grant_valid_d1 <= grant_valid_g[pipe];
      end
    end

    always_ff @(posedge clk) begin
      if (grant_valid_g[pipe]) begin
        grant_d1 <= grant_g;
      end
    end

    assign qos_dec_valid[pipe] = grant_valid_d1;
    assign qos_dec_req[pipe]   = grant_d1;
  end

  // Load class
  slv_qos_load #(
      .NUM_PIPES (NUM_PIPES),
      .NUM_MPORTS(NUM_MPORTS)
  ) u_load (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_threshold   (csr_qos_load_threshold),
      .trk_occupancy    (trk_qos_occupancy),
      .mport_queue_count(mport_qos_queue_count),
      .load_class       (qos_hport_load_class)
  );

endmodule
