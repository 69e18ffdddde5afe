// Snoop filter walker proof harness

module slv_sf_walk_formal
  import slv_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 2,
    parameter  int unsigned SETS      = 4,
    localparam int unsigned SET_W     = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic clk,

    // Host ports
    input logic [NUM_HOSTS-1:0] hport_sf_reset_active,
    input logic [NUM_HOSTS-1:0] hport_sf_host_busy,

    // Block flush command
    input logic                   dcm_sf_flush_valid,
    input logic [BLOCK_IDX_W-1:0] dcm_sf_flush_block,

    // Filter pipeline choices
    input logic table_free_s0,
    input logic lookup_take_s0,
    input logic flush_more_s3,
    input logic lookup_walk_block_busy,
    input logic table_walk_block_busy
);

  typedef enum logic [1:0] {
    KIND_LOOKUP = 2'd0,
    KIND_RESET  = 2'd1,
    KIND_FLUSH  = 2'd2
  } kind_e;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Unit under proof
  logic                   walk_init_active;
  logic [      SET_W-1:0] walk_init_set;
  logic                   sf_init_done;
  logic [  NUM_HOSTS-1:0] sf_hport_busy;
  logic                   sf_dcm_flush_done;
  logic                   walk_valid_s0;
  logic                   walk_flush_s0;
  logic [      SET_W-1:0] walk_set_s0;
  logic [  NUM_HOSTS-1:0] walk_hosts_s0;
  logic [BLOCK_IDX_W-1:0] walk_block;
  logic                   lookup_walk_grant_s0;
  logic                   lookup_walk_more_valid_s3;
  logic [      SET_W-1:0] lookup_walk_more_set_s3;
  logic                   lookup_reset_busy;
  logic                   lookup_flush_busy;

  slv_sf_walk #(
      .NUM_HOSTS(NUM_HOSTS),
      .SETS     (SETS)
  ) u_walk (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .walk_init_active         (walk_init_active),
      .walk_init_set            (walk_init_set),
      .sf_init_done             (sf_init_done),
      .hport_sf_reset_active    (hport_sf_reset_active),
      .hport_sf_host_busy       (hport_sf_host_busy),
      .sf_hport_busy            (sf_hport_busy),
      .dcm_sf_flush_valid       (dcm_sf_flush_valid),
      .dcm_sf_flush_block       (dcm_sf_flush_block),
      .sf_dcm_flush_done        (sf_dcm_flush_done),
      .table_free_s0            (table_free_s0),
      .walk_valid_s0            (walk_valid_s0),
      .walk_flush_s0            (walk_flush_s0),
      .walk_set_s0              (walk_set_s0),
      .walk_hosts_s0            (walk_hosts_s0),
      .walk_block               (walk_block),
      .lookup_walk_grant_s0     (lookup_walk_grant_s0),
      .lookup_walk_more_valid_s3(lookup_walk_more_valid_s3),
      .lookup_walk_more_set_s3  (lookup_walk_more_set_s3),
      .lookup_reset_busy        (lookup_reset_busy),
      .lookup_flush_busy        (lookup_flush_busy),
      .lookup_walk_block_busy   (lookup_walk_block_busy),
      .table_walk_block_busy    (table_walk_block_busy)
  );

  // Filter pipeline stages
  logic             valid_s1;
  logic             valid_s2;
  logic             valid_s3;
  kind_e            kind_s0;
  kind_e            kind_s1;
  kind_e            kind_s2;
  kind_e            kind_s3;
  logic [SET_W-1:0] set_s1;
  logic [SET_W-1:0] set_s2;
  logic [SET_W-1:0] set_s3;

  // Share the port with lookups
  // A lookup may take any slot that the port rule leaves open, and the walker gets every other
  // one. The real alternation is one of the schedules explored.
  logic slot_free_s0;
  logic lookup_accept_s0;

  assign slot_free_s0 = !walk_init_active && !valid_s1 && !valid_s3;
  assign lookup_accept_s0 = lookup_take_s0 && slot_free_s0;
  assign lookup_walk_grant_s0 = walk_valid_s0 && slot_free_s0 && !lookup_accept_s0;

  // Move operations from s0 to s3
  assign kind_s0 = lookup_accept_s0 ? KIND_LOOKUP : (walk_flush_s0 ? KIND_FLUSH : KIND_RESET);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= lookup_accept_s0 || lookup_walk_grant_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
    kind_s1 <= kind_s0;
    kind_s2 <= kind_s1;
    kind_s3 <= kind_s2;
    set_s1  <= walk_set_s0;
    set_s2  <= set_s1;
    set_s3  <= set_s2;
  end

  // Report further ways of the block for a flush operation at its decide stage
  assign lookup_walk_more_valid_s3 = valid_s3 && (kind_s3 == KIND_FLUSH) && flush_more_s3;
  assign lookup_walk_more_set_s3 = set_s3;

  assign lookup_flush_busy = (valid_s1 && (kind_s1 == KIND_FLUSH))
      || (valid_s2 && (kind_s2 == KIND_FLUSH)) || (valid_s3 && (kind_s3 == KIND_FLUSH));
  assign lookup_reset_busy = (valid_s1 && (kind_s1 == KIND_RESET))
      || (valid_s2 && (kind_s2 == KIND_RESET)) || (valid_s3 && (kind_s3 == KIND_RESET));

  // Keep the sets that wait for a revisit
  // A report sets its bit from the next cycle, and only a flush grant on the set in a later cycle
  // clears it.
  logic             flush_grant_s0;
  logic [ SETS-1:0] report_hit;
  logic [ SETS-1:0] grant_hit;
  logic [ SETS-1:0] pending_q;
  logic             revisit_seen_q;
  logic             neighbours_seen_q;
  logic             neighbours_pending;

  assign flush_grant_s0 = lookup_walk_grant_s0 && walk_flush_s0;

  always_comb begin
    for (int unsigned set = 0; set < SETS; set++) begin
      report_hit[set] = lookup_walk_more_valid_s3 && (lookup_walk_more_set_s3 == SET_W'(set));
      grant_hit[set]  = flush_grant_s0 && (walk_set_s0 == SET_W'(set));
    end
  end

  assign neighbours_pending = (pending_q & (pending_q >> 1)) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      revisit_seen_q <= 1'b0;
      neighbours_seen_q <= 1'b0;
    end else begin
      pending_q <= report_hit | (pending_q & ~grant_hit);
      if (sf_dcm_flush_done) begin
        revisit_seen_q <= 1'b0;
        neighbours_seen_q <= 1'b0;
      end else begin
        revisit_seen_q <= revisit_seen_q || ((pending_q & grant_hit) != '0);
        neighbours_seen_q <= neighbours_seen_q || neighbours_pending;
      end
    end
  end

  // Finish a flush only once no set waits for a revisit
  always_comb begin
    if (rst_n) begin
      assert (!sf_dcm_flush_done || (pending_q == '0));
    end
  end

`ifdef SLV_FORMAL_INDUCTION
  // Tie the pending sets to the flush walk
  // k-induction needs these invariants, because without them it starts from walker states that no
  // trace reaches. They read the walker's flush state, and only the induction tasks assert them.
  localparam logic [1:0] FLUSH_WALK = 2'd1;
  localparam logic [1:0] FLUSH_DRAIN = 2'd2;
  localparam logic [1:0] FLUSH_DONE = 2'd3;

  logic [SETS-1:0] behind_walk;

  always_comb begin
    for (int unsigned set = 0; set < SETS; set++) begin
      behind_walk[set] = SET_W'(set) < u_walk.flush_set_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (u_walk.flush_state_q == FLUSH_WALK) begin
        assert ((pending_q & behind_walk) == '0);
      end
      if (u_walk.flush_state_q == FLUSH_DRAIN) begin
        assert (pending_q == '0);
      end
      if (u_walk.flush_state_q == FLUSH_DONE) begin
        assert (pending_q == '0);
        assert (!lookup_flush_busy);
      end
    end
  end
`endif

  // Reach the interesting cases
  always_comb begin
    if (rst_n) begin
      cover ((pending_q & (pending_q - 1'b1)) != '0);
      cover ((pending_q & (report_hit >> 1)) != '0);
      cover (sf_dcm_flush_done && revisit_seen_q);
      cover (sf_dcm_flush_done && neighbours_seen_q);
      cover (sf_dcm_flush_done && revisit_seen_q && (sf_hport_busy != '0));
    end
  end

`ifdef SLV_SF_WALK_FORMAL_PORT
  // Drive port resets as a host port does
  // A port lowers reset active only in the cycle after it saw the filter's busy low, and grants
  // nothing while in reset. A request granted just before the reset can still raise its busy in
  // the first cycle of reset active.
  logic [NUM_HOSTS-1:0] reset_active_q;
  logic [NUM_HOSTS-1:0] host_busy_q;
  logic [NUM_HOSTS-1:0] walk_busy_q;

  always_ff @(posedge clk) begin
    reset_active_q <= rst_n ? hport_sf_reset_active : '0;
    host_busy_q    <= hport_sf_host_busy;
    walk_busy_q    <= sf_hport_busy;
  end

  always_comb begin
    if (!rst_n) begin
      assume (hport_sf_reset_active == '0);
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (reset_active_q[host] && !hport_sf_reset_active[host]) begin
          assume (!walk_busy_q[host]);
        end
        if (reset_active_q[host] && hport_sf_reset_active[host]) begin
          assume (!hport_sf_host_busy[host] || host_busy_q[host]);
        end
      end
    end
  end

  // Record the sets cleared for each host in its reset
  // A set counts once a reset operation that carries the host is granted on it, in a cycle of the
  // reset after the host's busy was last high.
  logic                           reset_grant_s0;
  logic [     SETS-1:0]           reset_grant_hit;
  logic [NUM_HOSTS-1:0][SETS-1:0] cleared_q;
  logic [NUM_HOSTS-1:0]           cleared_all;
  logic [NUM_HOSTS-1:0]           pass_ended;
  logic [NUM_HOSTS-1:0]           ended_q;
  logic [NUM_HOSTS-1:0]           walk_fell;

  assign reset_grant_s0 = lookup_walk_grant_s0 && !walk_flush_s0;

  always_comb begin
    for (int unsigned set = 0; set < SETS; set++) begin
      reset_grant_hit[set] = reset_grant_s0 && (walk_set_s0 == SET_W'(set));
    end
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      cleared_all[host] = &cleared_q[host];
      pass_ended[host] = ended_q[host] || (cleared_all[host] && !lookup_reset_busy);
      walk_fell[host] = hport_sf_reset_active[host] && walk_busy_q[host] && !sf_hport_busy[host];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q <= '0;
      ended_q   <= '0;
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (!hport_sf_reset_active[host] || hport_sf_host_busy[host]) begin
          cleared_q[host] <= '0;
          ended_q[host]   <= 1'b0;
        end else begin
          if (walk_hosts_s0[host]) begin
            cleared_q[host] <= cleared_q[host] | reset_grant_hit;
          end
          ended_q[host] <= pass_ended[host];
        end
      end
    end
  end

  // Hold each port in reset until its pass has ended, and clear only hosts that wait for it
  always_comb begin
    if (rst_n) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (hport_sf_reset_active[host] && !reset_active_q[host]) begin
          assert (sf_hport_busy[host]);
        end
        if (hport_sf_reset_active[host] && !pass_ended[host]) begin
          assert (sf_hport_busy[host]);
        end
        if (walk_fell[host]) begin
          assert (cleared_all[host]);
          assert (!lookup_reset_busy);
        end
        if (reset_grant_s0 && walk_hosts_s0[host]) begin
          assert (hport_sf_reset_active[host] && !hport_sf_host_busy[host]);
        end
      end
    end
  end

`ifdef SLV_FORMAL_INDUCTION
  // Tie each host's record to the reset pass
  // These invariants read the walker's host states and pass registers. A host walks exactly while
  // it is in the active pass, and has a cleared bit for every set the pass has granted.
  localparam logic [1:0] HOST_IDLE = 2'd0;
  localparam logic [1:0] HOST_WAIT = 2'd1;
  localparam logic [1:0] HOST_WALK = 2'd2;
  localparam logic [1:0] HOST_CLEAN = 2'd3;

  logic [NUM_HOSTS-1:0] host_waiting;
  logic [NUM_HOSTS-1:0] host_walking;
  logic [NUM_HOSTS-1:0] host_clean;
  logic [     SETS-1:0] pass_granted;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      host_waiting[host] = u_walk.host_state_q[host] == HOST_WAIT;
      host_walking[host] = u_walk.host_state_q[host] == HOST_WALK;
      host_clean[host]   = u_walk.host_state_q[host] == HOST_CLEAN;
    end
    for (int unsigned set = 0; set < SETS; set++) begin
      pass_granted[set] = u_walk.pass_issued_q || (SET_W'(set) < u_walk.pass_set_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (u_walk.pass_active_q) begin
        assert (u_walk.pass_hosts_q == host_walking);
      end else begin
        assert (host_walking == '0);
        assert (!lookup_reset_busy);
      end
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (u_walk.host_state_q[host] != HOST_IDLE) begin
          assert (reset_active_q[host]);
        end
        if (host_waiting[host] || host_walking[host]) begin
          assert (walk_busy_q[host]);
        end
        if (host_walking[host]) begin
          assert (!host_busy_q[host]);
          assert ((pass_granted & ~cleared_q[host]) == '0);
        end
        if (host_clean[host]) begin
          assert (!host_busy_q[host]);
          assert (cleared_all[host]);
          assert (ended_q[host]);
        end
        if (host_clean[host] && walk_busy_q[host]) begin
          assert (!u_walk.pass_active_q);
        end
      end
    end
  end
`endif

  // Track the reset cases to reach
  logic [NUM_HOSTS-1:0]      walk_fell_q;
  logic [NUM_HOSTS-1:0]      after_init_q;
  logic [NUM_HOSTS-1:0][1:0] host_busy_cycles_q;
  logic [NUM_HOSTS-1:0]      reset_fell;
  logic [NUM_HOSTS-1:0]      short_reset;
  logic [NUM_HOSTS-1:0]      busy_reset;
  logic                      shared_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_fell_q        <= '0;
      after_init_q       <= '0;
      host_busy_cycles_q <= '0;
      shared_seen_q      <= 1'b0;
    end else begin
      walk_fell_q <= walk_fell;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (!hport_sf_reset_active[host]) begin
          after_init_q[host] <= sf_init_done;
          host_busy_cycles_q[host] <= '0;
        end else if (hport_sf_host_busy[host] && (host_busy_cycles_q[host] != 2'd3)) begin
          host_busy_cycles_q[host] <= host_busy_cycles_q[host] + 2'd1;
        end
      end
      if (reset_grant_s0 && ((walk_hosts_s0 & (walk_hosts_s0 - 1'b1)) != '0)) begin
        shared_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      reset_fell[host] = reset_active_q[host] && !hport_sf_reset_active[host];
      short_reset[host] = reset_fell[host] && walk_fell_q[host] && ended_q[host]
          && after_init_q[host] && (host_busy_cycles_q[host] == '0);
      busy_reset[host] = walk_fell[host] && (host_busy_cycles_q[host] == 2'd3);
    end
  end

  // Reach a shortest reset, a reset that waits for its host and a shared pass
  always_comb begin
    if (rst_n) begin
      cover (short_reset != '0);
      cover (busy_reset != '0);
      cover (shared_seen_q && ((walk_fell & (walk_fell - 1'b1)) != '0));
    end
  end
`endif

endmodule
