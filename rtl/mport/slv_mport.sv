// Memory port

module slv_mport
  import slv_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // The port number serves the bound checker only.
    parameter int unsigned PORT      = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_PIPES = 2
) (
    input logic clk,
    input logic rst_n,

    // Requests from the pipelines
    input  logic     [NUM_PIPES-1:0] trk_mport_valid,
    input  mem_req_t [NUM_PIPES-1:0] trk_mport_req,
    output logic     [NUM_PIPES-1:0] mport_trk_ready,

    // Scrub and sanitize traffic
    input  logic         ras_mport_valid,
    input  ras_mem_req_t ras_mport_req,
    output logic         mport_ras_ready,
    output logic         mport_ras_done_valid,
    output logic         mport_ras_done_error,

    // AXI4 master
    output logic    mport_mem_aw_valid,
    input  logic    mem_mport_aw_ready,
    output axi_ax_t mport_mem_aw,
    output logic    mport_mem_w_valid,
    input  logic    mem_mport_w_ready,
    output axi_w_t  mport_mem_w,
    input  logic    mem_mport_b_valid,
    output logic    mport_mem_b_ready,
    input  axi_b_t  mem_mport_b,
    output logic    mport_mem_ar_valid,
    input  logic    mem_mport_ar_ready,
    output axi_ax_t mport_mem_ar,
    input  logic    mem_mport_r_valid,
    output logic    mport_mem_r_ready,
    input  axi_r_t  mem_mport_r,

    // Data buffer
    output logic                              mport_dbuf_wr_valid,
    output dbuf_write_t                       mport_dbuf_wr,
    input  logic                              dbuf_mport_wr_ready,
    output logic                              mport_dbuf_rd_valid,
    output dbuf_read_t                        mport_dbuf_rd,
    input  logic                              dbuf_mport_rd_ready,
    input  logic                              dbuf_mport_rdata_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // Line poison leaves on AW user, not with the beats.
    input  dbuf_rdata_t                       dbuf_mport_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [(1<<SLOT_IDX_W)-1:0] dbuf_mport_slot_ready,
    input  logic        [(1<<SLOT_IDX_W)-1:0] dbuf_mport_slot_poison,

    // Completions to the tracker
    output logic      mport_trk_rd_done_valid,
    output mem_done_t mport_trk_rd_done,
    output logic      mport_trk_wr_done_valid,
    output mem_done_t mport_trk_wr_done,

    output logic [COUNT_W-1:0] mport_qos_queue_count
);

  // Queue sizes
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WRITE_PLACES = 3;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_PLACES + 1);
  localparam int unsigned COMMIT_QUEUE_DEPTH = 2;
  localparam int unsigned COMMIT_QUEUE_COUNT_W = $clog2(COMMIT_QUEUE_DEPTH + 1);
  localparam int unsigned ORDER_QUEUE_DEPTH = 2;
  localparam int unsigned W_BUFFER_DEPTH = 4;
  localparam int unsigned R_SKID_DEPTH = 3;

  // Issue sources, pipelines before RAS
  localparam int unsigned SOURCES = NUM_PIPES + 1;
  localparam int unsigned RAS_SOURCE = NUM_PIPES;
  localparam int unsigned SOURCE_IDX_W = $clog2(SOURCES);
  localparam int unsigned RAS_WAIT_W = 3;
  localparam logic [RAS_WAIT_W-1:0] RAS_WAIT_LIMIT = 3'd7;

  localparam logic [3:0] AXI_CACHE_LINE = 4'b0011;

  typedef struct packed {
    logic                  ras;
    logic [TRK_IDX_W-1:0]  entry;
    logic [SLOT_IDX_W-1:0] slot;
  } mem_id_t;

  typedef struct packed {
    mem_id_t               id;
    logic [MEM_LINE_W-1:0] mem_line;
  } issue_t;

  // Input queues
  logic      [           NUM_PIPES-1:0]                    queue_valid_s;
  mem_req_t  [           NUM_PIPES-1:0]                    queue_head_s;
  logic      [           NUM_PIPES-1:0]                    queue_pop_s;
  logic      [           NUM_PIPES-1:0][QUEUE_COUNT_W-1:0] queue_count;

  // Source selection
  logic      [             SOURCES-1:0]                    source_valid_s;
  logic      [             SOURCES-1:0]                    source_write_s;
  issue_t    [             SOURCES-1:0]                    source_issue_s;
  logic      [             SOURCES-1:0]                    source_masked_s;
  logic      [             SOURCES-1:0]                    rd_req_s;
  logic      [             SOURCES-1:0]                    rd_grant_s;
  logic                                                    rd_grant_valid_s;
  issue_t                                                  rd_issue_s;
  logic      [             SOURCES-1:0]                    wr_req_s;
  logic      [             SOURCES-1:0]                    wr_grant_s;
  logic                                                    wr_grant_valid_s;
  issue_t                                                  wr_issue_s;
  /* verilator lint_off UNUSEDSIGNAL */  // The winners are selected one-hot.
  logic      [        SOURCE_IDX_W-1:0]                    rd_grant_idx_s;
  logic      [        SOURCE_IDX_W-1:0]                    wr_grant_idx_s;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [          RAS_WAIT_W-1:0]                    ras_wait_q;
  logic                                                    ras_urgent;
  logic                                                    ras_issue_s;
  logic                                                    write_pool_has_free_s;
  logic                                                    pipe_write_room_s;

  // Read issue
  logic                                                    ar_load_ok_s;
  logic                                                    ar_valid_x;
  axi_ax_t                                                 ar_x;

  // Completions
  /* verilator lint_off UNUSEDSIGNAL */  // A write response needs no slot.
  mem_id_t                                                 b_id_k;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    b_ras_fire_k;
  logic                                                    ras_read_done_k;
  logic                                                    ras_read_error_k;
  logic                                                    wr_done_valid_d;
  mem_done_t                                               wr_done_d;
  logic                                                    ras_done_valid_d;
  logic                                                    ras_done_error_d;

  // Requests waiting to issue
  logic      [       WRITE_COUNT_W-1:0]                    write_pool_count_p;
  logic      [COMMIT_QUEUE_COUNT_W-1:0]                    commit_queue_count;
  logic      [             COUNT_W-1:0]                    queue_total;
  logic      [             COUNT_W-1:0]                    queue_total_q;

  // Queue each pipeline's requests
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_queue
    slv_fifo #(
        .WIDTH($bits(mem_req_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (trk_mport_valid[pipe]),
        .in_ready  (mport_trk_ready[pipe]),
        .in_data   (trk_mport_req[pipe]),
        .out_valid (queue_valid_s[pipe]),
        .out_ready (queue_pop_s[pipe]),
        .out_data  (queue_head_s[pipe]),
        .fifo_count(queue_count[pipe])
    );
  end

  // Gather queue heads and the RAS request
  always_comb begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      source_valid_s[pipe]          = queue_valid_s[pipe];
      source_write_s[pipe]          = queue_head_s[pipe].write;
      source_issue_s[pipe].id.ras   = 1'b0;
      source_issue_s[pipe].id.entry = queue_head_s[pipe].entry;
      source_issue_s[pipe].id.slot  = queue_head_s[pipe].slot;
      source_issue_s[pipe].mem_line = queue_head_s[pipe].mem_line;
    end
    source_valid_s[RAS_SOURCE]          = ras_mport_valid;
    source_write_s[RAS_SOURCE]          = ras_mport_req.write;
    source_issue_s[RAS_SOURCE].id.ras   = 1'b1;
    source_issue_s[RAS_SOURCE].id.entry = '0;
    source_issue_s[RAS_SOURCE].id.slot  = '0;
    source_issue_s[RAS_SOURCE].mem_line = ras_mport_req.mem_line;
  end

  // Hold back the pipelines on RAS's channel once RAS has waited its limit
  assign ras_urgent = (ras_wait_q == RAS_WAIT_LIMIT);

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      source_masked_s[source] = ras_urgent && (source != RAS_SOURCE) &&
          (source_write_s[source] == ras_mport_req.write);
    end
  end

  assign ar_load_ok_s = !ar_valid_x || mem_mport_ar_ready;

  // Offer each source to the arbiter of its direction
  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      rd_req_s[source] = source_valid_s[source] && !source_write_s[source] &&
          !source_masked_s[source] && ar_load_ok_s;
      wr_req_s[source] = source_valid_s[source] && source_write_s[source] &&
          !source_masked_s[source] &&
          ((source == RAS_SOURCE) ? write_pool_has_free_s : pipe_write_room_s);
    end
  end

  slv_rr_arb #(
      .N(SOURCES)
  ) u_rd_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (rd_req_s),
      .arb_advance    (1'b1),
      .arb_grant      (rd_grant_s),
      .arb_grant_idx  (rd_grant_idx_s),
      .arb_grant_valid(rd_grant_valid_s)
  );

  slv_rr_arb #(
      .N(SOURCES)
  ) u_wr_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (wr_req_s),
      .arb_advance    (1'b1),
      .arb_grant      (wr_grant_s),
      .arb_grant_idx  (wr_grant_idx_s),
      .arb_grant_valid(wr_grant_valid_s)
  );

  always_comb begin
    rd_issue_s = '0;
    wr_issue_s = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      rd_issue_s |= source_issue_s[source] & {$bits(issue_t) {rd_grant_s[source]}};
      wr_issue_s |= source_issue_s[source] & {$bits(issue_t) {wr_grant_s[source]}};
    end
  end

  // Pop the winners
  assign queue_pop_s = rd_grant_s[NUM_PIPES-1:0] | wr_grant_s[NUM_PIPES-1:0];
  assign ras_issue_s = rd_grant_s[RAS_SOURCE] || wr_grant_s[RAS_SOURCE];
  assign mport_ras_ready = ras_issue_s;

  // Count cycles that RAS waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_wait_q <= '0;
    end else if (!ras_mport_valid || ras_issue_s) begin
      ras_wait_q <= '0;
    end else if (!ras_urgent) begin
      ras_wait_q <= ras_wait_q + 1'b1;
    end
  end

  // Load the AR register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_x <= 1'b0;
    end else if (ar_load_ok_s) begin
      ar_valid_x <= rd_grant_valid_s;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_x <= '0;
    end else if (rd_grant_valid_s) begin
      ar_x.id    <= rd_issue_s.id;
      ar_x.addr  <= MEM_ADDR_W'({rd_issue_s.mem_line, LINE_SHIFT'(0)});
      ar_x.len   <= AXI_LEN_LINE;
      ar_x.size  <= AXI_SIZE_32B;
      ar_x.burst <= AXI_BURST_INCR;
      ar_x.lock  <= 1'b0;
      ar_x.cache <= AXI_CACHE_LINE;
      ar_x.prot  <= '0;
      ar_x.qos   <= '0;
      ar_x.user  <= '0;
    end
  end

  assign mport_mem_ar_valid = ar_valid_x;
  assign mport_mem_ar       = ar_x;
  // Pool, fetch and commit host writes, and send AW and W
  slv_mport_write #(
      .WRITE_PLACES      (WRITE_PLACES),
      .COMMIT_QUEUE_DEPTH(COMMIT_QUEUE_DEPTH),
      .ORDER_QUEUE_DEPTH (ORDER_QUEUE_DEPTH),
      .W_BUFFER_DEPTH    (W_BUFFER_DEPTH)
  ) u_write (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wr_grant_valid_s      (wr_grant_valid_s),
      .wr_issue_s            (wr_issue_s),
      .write_pool_has_free_s (write_pool_has_free_s),
      .pipe_write_room_s     (pipe_write_room_s),
      .write_pool_count_p    (write_pool_count_p),
      .ras_urgent            (ras_urgent),
      .ras_write             (ras_mport_req.write),
      .mport_dbuf_rd_valid   (mport_dbuf_rd_valid),
      .mport_dbuf_rd         (mport_dbuf_rd),
      .dbuf_mport_rd_ready   (dbuf_mport_rd_ready),
      .dbuf_mport_rdata_valid(dbuf_mport_rdata_valid),
      .dbuf_mport_rdata      (dbuf_mport_rdata),
      .dbuf_mport_slot_ready (dbuf_mport_slot_ready),
      .dbuf_mport_slot_poison(dbuf_mport_slot_poison),
      .mport_mem_aw_valid    (mport_mem_aw_valid),
      .mem_mport_aw_ready    (mem_mport_aw_ready),
      .mport_mem_aw          (mport_mem_aw),
      .mport_mem_w_valid     (mport_mem_w_valid),
      .mem_mport_w_ready     (mem_mport_w_ready),
      .mport_mem_w           (mport_mem_w),
      .commit_queue_count    (commit_queue_count)
  );

  // Write R beats into their slots
  slv_mport_read #(
      .R_SKID_DEPTH(R_SKID_DEPTH)
  ) u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mem_mport_r_valid      (mem_mport_r_valid),
      .mport_mem_r_ready      (mport_mem_r_ready),
      .mem_mport_r            (mem_mport_r),
      .mport_dbuf_wr_valid    (mport_dbuf_wr_valid),
      .mport_dbuf_wr          (mport_dbuf_wr),
      .dbuf_mport_wr_ready    (dbuf_mport_wr_ready),
      .b_ras_fire_k           (b_ras_fire_k),
      .mport_trk_rd_done_valid(mport_trk_rd_done_valid),
      .mport_trk_rd_done      (mport_trk_rd_done),
      .ras_read_done_k        (ras_read_done_k),
      .ras_read_error_k       (ras_read_error_k)
  );

  // Take every B and pick out RAS's own
  assign b_id_k = mem_id_t'(mem_mport_b.id);
  assign b_ras_fire_k = mem_mport_b_valid && b_id_k.ras;

  assign mport_mem_b_ready = 1'b1;

  // Register write and RAS completions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_valid_d <= 1'b0;
      wr_done_d       <= '0;
    end else begin
      wr_done_valid_d <= mem_mport_b_valid && !b_id_k.ras;
      if (mem_mport_b_valid && !b_id_k.ras) begin
        wr_done_d.entry <= b_id_k.entry;
        wr_done_d.error <= (mem_mport_b.resp != AXI_RESP_OKAY);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_done_valid_d <= 1'b0;
      ras_done_error_d <= 1'b0;
    end else begin
      ras_done_valid_d <= b_ras_fire_k || ras_read_done_k;
      if (b_ras_fire_k) begin
        ras_done_error_d <= (mem_mport_b.resp != AXI_RESP_OKAY);
      end else if (ras_read_done_k) begin
        ras_done_error_d <= ras_read_error_k;
      end
    end
  end

  assign mport_trk_wr_done_valid = wr_done_valid_d;
  assign mport_trk_wr_done       = wr_done_d;
  assign mport_ras_done_valid    = ras_done_valid_d;
  assign mport_ras_done_error    = ras_done_error_d;

  // Count requests waiting to issue
  always_comb begin
    queue_total = COUNT_W'(write_pool_count_p) + COUNT_W'(commit_queue_count);
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      queue_total += COUNT_W'(queue_count[pipe]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_total_q <= '0;
    end else begin
      queue_total_q <= queue_total;
    end
  end

  assign mport_qos_queue_count = queue_total_q;

endmodule
