// Data buffer proof harness

module slv_dbuf_formal
  import slv_pkg::*;
#(
    parameter int unsigned DBUF_SLOTS = 4,
    parameter int unsigned NUM_HOSTS  = 2,
    parameter int unsigned NUM_MPORTS = 1
) (
    input logic clk,

    // Grant stage and tracker
    input logic        grant_valid,
    input slot_alloc_t grant,
    input logic        grant_refused,

    // Requesters
    input logic        [ NUM_HOSTS-1:0] hport_dbuf_wr_valid,
    input dbuf_write_t [ NUM_HOSTS-1:0] hport_dbuf_wr,
    input logic        [ NUM_HOSTS-1:0] hport_dbuf_rd_valid,
    input dbuf_read_t  [ NUM_HOSTS-1:0] hport_dbuf_rd,
    input logic        [NUM_MPORTS-1:0] mport_dbuf_wr_valid,
    input dbuf_write_t [NUM_MPORTS-1:0] mport_dbuf_wr,
    input logic        [NUM_MPORTS-1:0] mport_dbuf_rd_valid,
    input dbuf_read_t  [NUM_MPORTS-1:0] mport_dbuf_rd,
    input logic        [ NUM_HOSTS-1:0] hport_dbuf_drs_take
);

  localparam int unsigned PORTS = NUM_HOSTS + NUM_MPORTS;
  localparam int unsigned SLOT_W = $clog2(DBUF_SLOTS);
  localparam int unsigned FREE_W = 4;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Record a grant's slot a cycle after the grant, as the top level does
  logic        qos_dbuf_alloc_valid;
  slot_alloc_t qos_dbuf_alloc;
  logic        alloc_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qos_dbuf_alloc_valid <= 1'b0;
    end else begin
      qos_dbuf_alloc_valid <= grant_valid;
    end
    qos_dbuf_alloc <= grant;
    alloc_refused  <= grant_refused;
  end

  // Release a refused request's slot one cycle after its allocation, as the tracker does
  logic                  release_valid_q;
  logic [SLOT_IDX_W-1:0] release_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= qos_dbuf_alloc_valid && alloc_refused;
    end
    release_slot_q <= qos_dbuf_alloc.slot;
  end

  // Unit under proof
  logic          [                 0:0]                                    dbuf_qos_slot_valid;
  logic          [                 0:0][SLOT_IDX_W-1:0]                    dbuf_qos_slot;
  logic          [       NUM_HOSTS-1:0]                                    dbuf_hport_wr_ready;
  logic          [       NUM_HOSTS-1:0]                                    dbuf_hport_rd_ready;
  logic          [       NUM_HOSTS-1:0]                                    dbuf_hport_rdata_valid;
  dbuf_rdata_t   [       NUM_HOSTS-1:0]                                    dbuf_hport_rdata;
  logic          [      NUM_MPORTS-1:0]                                    dbuf_mport_wr_ready;
  logic          [      NUM_MPORTS-1:0]                                    dbuf_mport_rd_ready;
  logic          [      NUM_MPORTS-1:0]                                    dbuf_mport_rdata_valid;
  dbuf_rdata_t   [      NUM_MPORTS-1:0]                                    dbuf_mport_rdata;
  logic          [(1<<SLOT_IDX_W)-1:0]                                     dbuf_mport_slot_ready;
  logic          [(1<<SLOT_IDX_W)-1:0]                                     dbuf_mport_slot_poison;
  logic          [       NUM_HOSTS-1:0]                                    dbuf_hport_drs_valid;
  drs_ready_t    [       NUM_HOSTS-1:0]                                    dbuf_hport_drs;
  logic          [                 0:0][NUM_HOSTS-1:0][FREE_W-1:0]         dbuf_qos_slot_free_count;
  logic          [       NUM_HOSTS-1:0]                                    dbuf_hport_busy;
  logic                                                                    dbuf_ras_error_valid;
  error_record_t                                                           dbuf_ras_error;

  slv_dbuf #(
      .DBUF_SLOTS(DBUF_SLOTS),
      .DBUF_BANKS(1),
      .NUM_PIPES (1),
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_MPORTS(NUM_MPORTS)
  ) u_dbuf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dbuf_qos_slot_valid     (dbuf_qos_slot_valid),
      .dbuf_qos_slot           (dbuf_qos_slot),
      .qos_dbuf_alloc_valid    (qos_dbuf_alloc_valid),
      .qos_dbuf_alloc          (qos_dbuf_alloc),
      .trk_dbuf_release_valid  (release_valid_q),
      .trk_dbuf_release_slot   (release_slot_q),
      .hport_dbuf_wr_valid     (hport_dbuf_wr_valid),
      .hport_dbuf_wr           (hport_dbuf_wr),
      .dbuf_hport_wr_ready     (dbuf_hport_wr_ready),
      .hport_dbuf_rd_valid     (hport_dbuf_rd_valid),
      .hport_dbuf_rd           (hport_dbuf_rd),
      .dbuf_hport_rd_ready     (dbuf_hport_rd_ready),
      .dbuf_hport_rdata_valid  (dbuf_hport_rdata_valid),
      .dbuf_hport_rdata        (dbuf_hport_rdata),
      .mport_dbuf_wr_valid     (mport_dbuf_wr_valid),
      .mport_dbuf_wr           (mport_dbuf_wr),
      .dbuf_mport_wr_ready     (dbuf_mport_wr_ready),
      .mport_dbuf_rd_valid     (mport_dbuf_rd_valid),
      .mport_dbuf_rd           (mport_dbuf_rd),
      .dbuf_mport_rd_ready     (dbuf_mport_rd_ready),
      .dbuf_mport_rdata_valid  (dbuf_mport_rdata_valid),
      .dbuf_mport_rdata        (dbuf_mport_rdata),
      .dbuf_mport_slot_ready   (dbuf_mport_slot_ready),
      .dbuf_mport_slot_poison  (dbuf_mport_slot_poison),
      .dbuf_hport_drs_valid    (dbuf_hport_drs_valid),
      .dbuf_hport_drs          (dbuf_hport_drs),
      .hport_dbuf_drs_take     (hport_dbuf_drs_take),
      .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
      .dbuf_hport_busy         (dbuf_hport_busy),
      .dbuf_ras_error_valid    (dbuf_ras_error_valid),
      .dbuf_ras_error          (dbuf_ras_error)
  );

  // Merge the requesters, host ports first
  logic        [PORTS-1:0] port_wr_valid;
  dbuf_write_t [PORTS-1:0] port_wr;
  logic        [PORTS-1:0] port_wr_ready;
  logic        [PORTS-1:0] port_rd_valid;
  dbuf_read_t  [PORTS-1:0] port_rd;
  logic        [PORTS-1:0] port_rd_ready;

  assign port_wr_valid = {mport_dbuf_wr_valid, hport_dbuf_wr_valid};
  assign port_wr       = {mport_dbuf_wr, hport_dbuf_wr};
  assign port_wr_ready = {dbuf_mport_wr_ready, dbuf_hport_wr_ready};
  assign port_rd_valid = {mport_dbuf_rd_valid, hport_dbuf_rd_valid};
  assign port_rd       = {mport_dbuf_rd, hport_dbuf_rd};
  assign port_rd_ready = {dbuf_mport_rd_ready, dbuf_hport_rd_ready};

  // Shadow of every slot, kept from the ports
  logic [DBUF_SLOTS-1:0]                     shadow_alloc_q;
  logic [DBUF_SLOTS-1:0]                     shadow_refused_q;
  logic [DBUF_SLOTS-1:0]                     shadow_read_q;
  logic [DBUF_SLOTS-1:0]                     shadow_wait_q;
  logic [DBUF_SLOTS-1:0]                     trk_release_hit;
  logic [DBUF_SLOTS-1:0]                     free_hit;
  logic [DBUF_SLOTS-1:0]                     wait_set;
  logic [DBUF_SLOTS-1:0][BEATS_PER_LINE-1:0] shadow_written_q;
  logic [DBUF_SLOTS-1:0][        HOST_W-1:0] shadow_host_q;

  logic [    SLOT_W-1:0]                     alloc_slot;
  logic [DBUF_SLOTS-1:0]                     release_hit;
  logic [DBUF_SLOTS-1:0]                     release_twice;
  logic [DBUF_SLOTS-1:0][BEATS_PER_LINE-1:0] write_hit;

  assign alloc_slot = qos_dbuf_alloc.slot[SLOT_W-1:0];

  always_comb begin
    release_hit     = '0;
    release_twice   = '0;
    write_hit       = '0;
    trk_release_hit = '0;
    if (release_valid_q) begin
      release_hit[release_slot_q[SLOT_W-1:0]] = 1'b1;
      trk_release_hit[release_slot_q[SLOT_W-1:0]] = 1'b1;
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (port_rd_valid[port] && port_rd_ready[port] && port_rd[port].release_slot) begin
        release_twice[port_rd[port].slot[SLOT_W-1:0]] |= release_hit[port_rd[port].slot[SLOT_W-1:0]];
        release_hit[port_rd[port].slot[SLOT_W-1:0]] = 1'b1;
      end
      if (port_wr_valid[port] && port_wr_ready[port]) begin
        write_hit[port_wr[port].slot[SLOT_W-1:0]][port_wr[port].beat] = 1'b1;
      end
    end

    // A tracker release of a write line still being filled waits for its last beat
    for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
      wait_set[slot] = trk_release_hit[slot] && !shadow_read_q[slot] &&
          !(&(shadow_written_q[slot] | write_hit[slot]));
      free_hit[slot] = (release_hit[slot] && !wait_set[slot]) ||
          (shadow_wait_q[slot] && (&(shadow_written_q[slot] | write_hit[slot])));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_alloc_q   <= '0;
      shadow_refused_q <= '0;
      shadow_read_q    <= '0;
      shadow_wait_q    <= '0;
      shadow_written_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
        if (free_hit[slot]) begin
          shadow_alloc_q[slot]   <= 1'b0;
          shadow_wait_q[slot]    <= 1'b0;
          shadow_written_q[slot] <= '0;
        end else begin
          shadow_wait_q[slot]    <= shadow_wait_q[slot] || wait_set[slot];
          shadow_written_q[slot] <= shadow_written_q[slot] | write_hit[slot];
        end
      end
      if (qos_dbuf_alloc_valid) begin
        shadow_alloc_q[alloc_slot]   <= 1'b1;
        shadow_refused_q[alloc_slot] <= alloc_refused;
        shadow_read_q[alloc_slot]    <= qos_dbuf_alloc.read;
        shadow_wait_q[alloc_slot]    <= 1'b0;
        shadow_host_q[alloc_slot]    <= qos_dbuf_alloc.host;
        shadow_written_q[alloc_slot] <= write_hit[alloc_slot];
      end
    end
  end

  // Count the frees of each host two cycles back
  logic [NUM_HOSTS-1:0][FREE_W-1:0] release_count;
  logic [NUM_HOSTS-1:0][FREE_W-1:0] release_count_q;
  logic [NUM_HOSTS-1:0][FREE_W-1:0] release_count_q2;

  always_comb begin
    release_count = '0;
    for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (free_hit[slot] && (shadow_host_q[slot] == HOST_W'(host))) begin
          release_count[host] += FREE_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_count_q  <= '0;
      release_count_q2 <= '0;
    end else begin
      release_count_q  <= release_count;
      release_count_q2 <= release_count_q;
    end
  end

  // Constrain the environment
  always_comb begin
    if (!rst_n) begin
      assume (!grant_valid);
      assume (hport_dbuf_wr_valid == '0);
      assume (hport_dbuf_rd_valid == '0);
      assume (mport_dbuf_wr_valid == '0);
      assume (mport_dbuf_rd_valid == '0);
      assume (hport_dbuf_drs_take == '0);
    end else begin
      // Grant on the offered slot only
      if (grant_valid) begin
        assume (dbuf_qos_slot_valid[0]);
        assume (grant.slot == dbuf_qos_slot[0]);
        assume (32'(grant.host) < NUM_HOSTS);
        assume (grant.tag[TAG_W-1:2] == '0);
      end

      // Write each beat of a live slot once, a refused write line too, and read only live slots
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (port_wr_valid[port]) begin
          assume (port_wr[port].slot[SLOT_IDX_W-1:SLOT_W] == '0);
          assume (port_wr[port].data == '0);
          assume ((shadow_alloc_q[port_wr[port].slot[SLOT_W-1:0]] &&
                   !(shadow_refused_q[port_wr[port].slot[SLOT_W-1:0]] &&
                     shadow_read_q[port_wr[port].slot[SLOT_W-1:0]])) ||
                  (qos_dbuf_alloc_valid && !(alloc_refused && qos_dbuf_alloc.read) &&
                   (alloc_slot == port_wr[port].slot[SLOT_W-1:0])));
          assume (!shadow_written_q[port_wr[port].slot[SLOT_W-1:0]][port_wr[port].beat]);
          // Memory ports fill read lines, and the owner's host port fills a write line
          if ((qos_dbuf_alloc_valid && (alloc_slot == port_wr[port].slot[SLOT_W-1:0]))) begin
            assume (qos_dbuf_alloc.read ? (port >= NUM_HOSTS) : (port == 32'(qos_dbuf_alloc.host)));
          end else begin
            assume (shadow_read_q[port_wr[port].slot[SLOT_W-1:0]] ? (port >= NUM_HOSTS) :
                    (port == 32'(shadow_host_q[port_wr[port].slot[SLOT_W-1:0]])));
          end
        end
        if (port_rd_valid[port]) begin
          assume (port_rd[port].slot[SLOT_IDX_W-1:SLOT_W] == '0);
          assume (shadow_alloc_q[port_rd[port].slot[SLOT_W-1:0]] &&
                  !shadow_refused_q[port_rd[port].slot[SLOT_W-1:0]]);
        end
      end

      // Take only offered lines
      assume ((hport_dbuf_drs_take & ~dbuf_hport_drs_valid) == '0);
    end
  end

  // Offer only free slots, passing over the one being recorded, and offer one while any is free
  logic [DBUF_SLOTS-1:0] recording;

  always_comb begin
    recording = '0;
    if (qos_dbuf_alloc_valid) recording[alloc_slot] = 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      assert (!dbuf_qos_slot_valid[0] ||
              ((dbuf_qos_slot[0][SLOT_IDX_W-1:SLOT_W] == '0) &&
               !shadow_alloc_q[dbuf_qos_slot[0][SLOT_W-1:0]] &&
               !recording[dbuf_qos_slot[0][SLOT_W-1:0]]));
      assert (dbuf_qos_slot_valid[0] || ((shadow_alloc_q | recording) == '1));
    end
  end

  // Allocate a slot once, and release only allocated slots, once
  always_comb begin
    if (rst_n) begin
      assert (!qos_dbuf_alloc_valid || !shadow_alloc_q[alloc_slot]);
      assert ((release_hit & ~shadow_alloc_q) == '0);
      assert (release_twice == '0);
      assert (u_dbuf.slot_allocated == shadow_alloc_q);
    end
  end

  // Grant a read only once its beat is written
  always_comb begin
    if (rst_n) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        assert (!(port_rd_valid[port] && port_rd_ready[port]) ||
                shadow_written_q[port_rd[port].slot[SLOT_W-1:0]][port_rd[port].beat]);
      end
    end
  end

  // Report every free once, to the owning host
  always_comb begin
    if (rst_n) begin
      assert (dbuf_qos_slot_free_count[0] == release_count_q2);
    end
  end

  // Keep each host busy while it holds a slot or is granted one, a cycle late
  logic [NUM_HOSTS-1:0] host_holds;
  logic [NUM_HOSTS-1:0] host_holds_q;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      host_holds[host] = qos_dbuf_alloc_valid && (qos_dbuf_alloc.host == HOST_W'(host));
      for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
        host_holds[host] |= shadow_alloc_q[slot] && (shadow_host_q[slot] == HOST_W'(host));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_holds_q <= '0;
    end else begin
      host_holds_q <= host_holds;
    end
  end

  // Count each host's slots with the frees of the last cycle, which the count takes off a
  // cycle late
  logic [NUM_HOSTS-1:0][SLOT_W+1:0] host_slots;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      host_slots[host] = (SLOT_W + 2)'(release_count_q[host]);
      for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
        host_slots[host] += (SLOT_W + 2)'(shadow_alloc_q[slot] &&
                                          (shadow_host_q[slot] == HOST_W'(host)));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        assert (32'(u_dbuf.busy_count_q[host]) == 32'(host_slots[host]));
      end
      assert (dbuf_hport_busy == host_holds_q);
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_n) begin
      cover ((shadow_alloc_q == '1) && (release_hit != '0));
      cover (qos_dbuf_alloc_valid && (release_count_q2 != '0) && (shadow_alloc_q != '0));
      cover ((shadow_wait_q != '0) && (free_hit != '0));
      cover (release_valid_q && (dbuf_qos_slot_free_count[0][1] != '0));
      cover (port_rd_valid[PORTS-1] && !port_rd_ready[PORTS-1] && (dbuf_hport_rd_ready != '0) &&
             !shadow_written_q[port_rd[PORTS-1].slot[SLOT_W-1:0]][port_rd[PORTS-1].beat]);
    end
  end

endmodule
