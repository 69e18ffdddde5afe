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
  localparam int unsigned PIPE_WRITE_LIMIT = WRITE_PLACES - 1;
  localparam int unsigned COMMIT_QUEUE_DEPTH = 2;
  localparam int unsigned COMMIT_QUEUE_COUNT_W = $clog2(COMMIT_QUEUE_DEPTH + 1);
  localparam int unsigned ORDER_QUEUE_DEPTH = 2;
  localparam int unsigned ORDER_QUEUE_COUNT_W = $clog2(ORDER_QUEUE_DEPTH + 1);
  localparam int unsigned W_BUFFER_DEPTH = 4;
  localparam int unsigned W_BUFFER_COUNT_W = $clog2(W_BUFFER_DEPTH + 1);
  localparam int unsigned R_SKID_DEPTH = 3;
  localparam int unsigned R_SKID_COUNT_W = $clog2(R_SKID_DEPTH + 1);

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

  typedef struct packed {
    mem_id_t               id;
    logic [MEM_LINE_W-1:0] mem_line;
    logic                  poison;
  } commit_t;

  typedef struct packed {
    mem_id_t           id;
    logic              beat;
    logic              poison;
    logic              line_poison;
    logic              line_fault;
    logic [BEAT_W-1:0] data;
  } r_beat_t;

  // Input queues
  logic      [           NUM_PIPES-1:0]                    queue_valid;
  mem_req_t  [           NUM_PIPES-1:0]                    queue_head;
  logic      [           NUM_PIPES-1:0]                    queue_pop;
  logic      [           NUM_PIPES-1:0][QUEUE_COUNT_W-1:0] queue_count;

  // Source selection
  logic      [             SOURCES-1:0]                    source_valid;
  logic      [             SOURCES-1:0]                    source_write;
  issue_t    [             SOURCES-1:0]                    source_issue;
  logic      [             SOURCES-1:0]                    source_masked;
  logic      [             SOURCES-1:0]                    rd_req;
  logic      [             SOURCES-1:0]                    rd_grant;
  logic                                                    rd_grant_valid;
  issue_t                                                  rd_issue;
  logic      [             SOURCES-1:0]                    wr_req;
  logic      [             SOURCES-1:0]                    wr_grant;
  logic                                                    wr_grant_valid;
  issue_t                                                  wr_issue;
  /* verilator lint_off UNUSEDSIGNAL */  // The winners are selected one-hot.
  logic      [        SOURCE_IDX_W-1:0]                    rd_grant_idx;
  logic      [        SOURCE_IDX_W-1:0]                    wr_grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [          RAS_WAIT_W-1:0]                    ras_wait_q;
  logic                                                    ras_urgent;
  logic                                                    ras_issue;

  // Read issue
  logic                                                    ar_load_ok;
  logic                                                    ar_valid_q;
  axi_ax_t                                                 ar_q;

  // Write pool
  logic      [        WRITE_PLACES-1:0]                    write_pool_valid_q;
  issue_t    [        WRITE_PLACES-1:0]                    write_pool_q;
  logic      [        WRITE_PLACES-1:0]                    write_pool_ready_q;
  logic      [        WRITE_PLACES-1:0][ WRITE_PLACES-1:0] write_pool_older_q;
  logic      [        WRITE_PLACES-1:0]                    write_pool_free;
  logic      [        WRITE_PLACES-1:0]                    write_pool_load;
  logic      [        WRITE_PLACES-1:0]                    write_pool_take;
  logic                                                    wr_slot_ready;
  logic                                                    write_pool_has_free;
  logic                                                    pipe_write_room;
  logic      [       WRITE_COUNT_W-1:0]                    write_pool_count;
  logic      [       WRITE_COUNT_W-1:0]                    pipe_write_count;

  // Host line fetch
  logic      [        WRITE_PLACES-1:0]                    fetch_eligible;
  logic      [        WRITE_PLACES-1:0]                    fetch_pick;
  logic                                                    fetch_valid_q;
  logic      [        WRITE_PLACES-1:0]                    fetch_place_q;
  issue_t                                                  fetch_issue;
  logic                                                    fetch_load;
  logic                                                    fetch_beat_q;
  logic                                                    fetch_space;
  logic                                                    fetch_active;
  logic                                                    fetch_advance;
  logic                                                    fetch_done;
  logic                                                    fetch_inflight_q;
  logic                                                    w_buffer_push;
  /* verilator lint_off UNUSEDSIGNAL */  // fetch_space reserves room before every fetch.
  logic                                                    w_buffer_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    w_buffer_valid;
  logic      [              BEAT_W-1:0]                    w_buffer_data;
  logic                                                    w_buffer_pop;
  logic      [    W_BUFFER_COUNT_W-1:0]                    w_buffer_count;

  // Commit to AW
  commit_t                                                 commit_in;
  logic                                                    commit_queue_ready;
  logic                                                    commit_queue_valid;
  commit_t                                                 commit_queue_head;
  logic      [COMMIT_QUEUE_COUNT_W-1:0]                    commit_queue_count;
  logic                                                    commit_pipe_ok;
  logic      [        WRITE_PLACES-1:0]                    ras_place;
  logic      [        WRITE_PLACES-1:0]                    ras_pick;
  logic      [          MEM_LINE_W-1:0]                    ras_commit_line;
  logic                                                    commit_ras_ok;
  logic                                                    commit_ras;
  logic                                                    ras_turn_q;
  logic                                                    write_commit;
  logic                                                    aw_load_ok;
  logic                                                    aw_valid_q;
  axi_ax_t                                                 aw_q;

  // W beats
  logic                                                    order_queue_ready;
  logic                                                    order_queue_valid;
  logic                                                    order_head_ras;
  /* verilator lint_off UNUSEDSIGNAL */  // Fullness is read from order_queue_ready.
  logic      [ ORDER_QUEUE_COUNT_W-1:0]                    order_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    w_fire;
  logic                                                    w_beat_q;

  // R beats
  logic                                                    r_fire;
  r_beat_t                                                 r_beat_in;
  mem_id_t                                                 r_id;
  logic                                                    r_poison;
  logic                                                    r_fault;
  logic                                                    r_line_poison_q;
  logic                                                    r_line_fault_q;
  logic                                                    r_skid_valid;
  r_beat_t                                                 r_skid_head;
  logic                                                    r_skid_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // Fullness is read from mport_mem_r_ready.
  logic      [      R_SKID_COUNT_W-1:0]                    r_skid_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completions
  /* verilator lint_off UNUSEDSIGNAL */  // A write response needs no slot.
  mem_id_t                                                 b_id;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    b_ras_fire;
  logic                                                    rd_done_valid_q;
  mem_done_t                                               rd_done_q;
  logic                                                    wr_done_valid_q;
  mem_done_t                                               wr_done_q;
  logic                                                    ras_done_valid_q;
  logic                                                    ras_done_error_q;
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
        .out_valid (queue_valid[pipe]),
        .out_ready (queue_pop[pipe]),
        .out_data  (queue_head[pipe]),
        .fifo_count(queue_count[pipe])
    );
  end

  // Gather queue heads and the RAS request
  always_comb begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      source_valid[pipe]          = queue_valid[pipe];
      source_write[pipe]          = queue_head[pipe].write;
      source_issue[pipe].id.ras   = 1'b0;
      source_issue[pipe].id.entry = queue_head[pipe].entry;
      source_issue[pipe].id.slot  = queue_head[pipe].slot;
      source_issue[pipe].mem_line = queue_head[pipe].mem_line;
    end
    source_valid[RAS_SOURCE]          = ras_mport_valid;
    source_write[RAS_SOURCE]          = ras_mport_req.write;
    source_issue[RAS_SOURCE].id.ras   = 1'b1;
    source_issue[RAS_SOURCE].id.entry = '0;
    source_issue[RAS_SOURCE].id.slot  = '0;
    source_issue[RAS_SOURCE].mem_line = ras_mport_req.mem_line;
  end

  // Hold back the pipelines on RAS's channel once RAS has waited its limit
  assign ras_urgent = (ras_wait_q == RAS_WAIT_LIMIT);

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      source_masked[source] = ras_urgent && (source != RAS_SOURCE) &&
          (source_write[source] == ras_mport_req.write);
    end
  end

  assign ar_load_ok = !ar_valid_q || mem_mport_ar_ready;

  // Keep a pool place that only RAS can take
  assign write_pool_has_free = |write_pool_free;
  assign pipe_write_room = write_pool_has_free &&
      (pipe_write_count < WRITE_COUNT_W'(PIPE_WRITE_LIMIT));

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      rd_req[source] = source_valid[source] && !source_write[source] && !source_masked[source] &&
          ar_load_ok;
      wr_req[source] = source_valid[source] && source_write[source] && !source_masked[source] &&
          ((source == RAS_SOURCE) ? write_pool_has_free : pipe_write_room);
    end
  end

  slv_rr_arb #(
      .N(SOURCES)
  ) u_rd_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (rd_req),
      .arb_advance    (1'b1),
      .arb_grant      (rd_grant),
      .arb_grant_idx  (rd_grant_idx),
      .arb_grant_valid(rd_grant_valid)
  );

  slv_rr_arb #(
      .N(SOURCES)
  ) u_wr_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (wr_req),
      .arb_advance    (1'b1),
      .arb_grant      (wr_grant),
      .arb_grant_idx  (wr_grant_idx),
      .arb_grant_valid(wr_grant_valid)
  );

  always_comb begin
    rd_issue = '0;
    wr_issue = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      rd_issue |= source_issue[source] & {$bits(issue_t) {rd_grant[source]}};
      wr_issue |= source_issue[source] & {$bits(issue_t) {wr_grant[source]}};
    end
  end

  // Pop the winners
  assign queue_pop = rd_grant[NUM_PIPES-1:0] | wr_grant[NUM_PIPES-1:0];
  assign ras_issue = rd_grant[RAS_SOURCE] || wr_grant[RAS_SOURCE];
  assign mport_ras_ready = ras_issue;

  // Count cycles that RAS waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_wait_q <= '0;
    end else if (!ras_mport_valid || ras_issue) begin
      ras_wait_q <= '0;
    end else if (!ras_urgent) begin
      ras_wait_q <= ras_wait_q + 1'b1;
    end
  end

  // Load the AR register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load_ok) begin
      ar_valid_q <= rd_grant_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q <= '0;
    end else if (rd_grant_valid) begin
      ar_q.id    <= rd_issue.id;
      ar_q.addr  <= MEM_ADDR_W'({rd_issue.mem_line, LINE_SHIFT'(0)});
      ar_q.len   <= AXI_LEN_LINE;
      ar_q.size  <= AXI_SIZE_32B;
      ar_q.burst <= AXI_BURST_INCR;
      ar_q.lock  <= 1'b0;
      ar_q.cache <= AXI_CACHE_LINE;
      ar_q.prot  <= '0;
      ar_q.qos   <= '0;
      ar_q.user  <= '0;
    end
  end

  assign mport_mem_ar_valid = ar_valid_q;
  assign mport_mem_ar       = ar_q;

  // Place each write winner in the lowest free place
  assign wr_slot_ready      = dbuf_mport_slot_ready[wr_issue.id.slot];
  assign write_pool_free    = ~write_pool_valid_q;

  always_comb begin
    write_pool_load = '0;
    for (int place = WRITE_PLACES - 1; place >= 0; place--) begin
      if (write_pool_free[place]) write_pool_load = WRITE_PLACES'(1) << place;
    end
    if (!wr_grant_valid) write_pool_load = '0;
  end

  always_comb begin
    write_pool_count = '0;
    pipe_write_count = '0;
    for (int unsigned place = 0; place < WRITE_PLACES; place++) begin
      write_pool_count += WRITE_COUNT_W'(write_pool_valid_q[place]);
      pipe_write_count += WRITE_COUNT_W'(write_pool_valid_q[place] && !write_pool_q[place].id.ras);
    end
  end

  assign write_pool_take = (fetch_place_q & {WRITE_PLACES{fetch_done}}) |
      (ras_pick & {WRITE_PLACES{write_commit && commit_ras}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pool_valid_q <= '0;
    end else begin
      write_pool_valid_q <= (write_pool_valid_q & ~write_pool_take) | write_pool_load;
    end
  end

  for (genvar place = 0; place < WRITE_PLACES; place++) begin : g_write_pool
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pool_q[place] <= '0;
      end else if (write_pool_load[place]) begin
        write_pool_q[place] <= wr_issue;
      end
    end

    // Sample the slot state every cycle, a cycle behind the buffer.
    // A waiting write's slot bits only rise until its own release, so a late sample is safe.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pool_ready_q[place] <= 1'b0;
      end else begin
        write_pool_ready_q[place] <= write_pool_load[place] ? wr_slot_ready :
            dbuf_mport_slot_ready[write_pool_q[place].id.slot];
      end
    end

    // Order places by age, a loaded place being the youngest
    for (genvar other = 0; other < WRITE_PLACES; other++) begin : g_age
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_pool_older_q[place][other] <= 1'b0;
        end else if (write_pool_load[place]) begin
          write_pool_older_q[place][other] <= 1'b0;
        end else if (write_pool_load[other]) begin
          write_pool_older_q[place][other] <= 1'b1;
        end
      end
    end
  end

  // Pick the oldest host write whose line is in its slot, and the oldest sanitize write
  always_comb begin
    for (int unsigned place = 0; place < WRITE_PLACES; place++) begin
      fetch_eligible[place] = write_pool_valid_q[place] && write_pool_ready_q[place] &&
          !write_pool_q[place].id.ras && !(fetch_valid_q && fetch_place_q[place]);
      ras_place[place] = write_pool_valid_q[place] && write_pool_q[place].id.ras;
    end
  end

  always_comb begin
    for (int unsigned place = 0; place < WRITE_PLACES; place++) begin
      fetch_pick[place] = fetch_eligible[place];
      ras_pick[place]   = ras_place[place];
      for (int unsigned other = 0; other < WRITE_PLACES; other++) begin
        if ((other != place) && write_pool_older_q[other][place]) begin
          if (fetch_eligible[other]) fetch_pick[place] = 1'b0;
          if (ras_place[other]) ras_pick[place] = 1'b0;
        end
      end
    end
  end

  // Fetch host lines one after the other, each from its own place
  assign fetch_load = !fetch_valid_q || fetch_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_place_q <= '0;
    end else if (fetch_load) begin
      fetch_valid_q <= |fetch_pick;
      fetch_place_q <= fetch_pick;
    end
  end

  always_comb begin
    fetch_issue     = '0;
    ras_commit_line = '0;
    for (int unsigned place = 0; place < WRITE_PLACES; place++) begin
      fetch_issue |= write_pool_q[place] & {$bits(issue_t) {fetch_place_q[place]}};
      ras_commit_line |= write_pool_q[place].mem_line & {MEM_LINE_W{ras_pick[place]}};
    end
  end

  // Read one beat a cycle while the W buffer has room for it and the beat in flight
  assign fetch_space = (W_BUFFER_COUNT_W'(fetch_inflight_q) + w_buffer_count) <
      W_BUFFER_COUNT_W'(W_BUFFER_DEPTH);
  assign fetch_active = fetch_valid_q && fetch_space && (!fetch_beat_q || commit_queue_ready);

  assign mport_dbuf_rd_valid = fetch_active;
  assign mport_dbuf_rd.slot = fetch_issue.id.slot;
  assign mport_dbuf_rd.beat = fetch_beat_q;
  assign mport_dbuf_rd.release_slot = fetch_beat_q;

  assign fetch_advance = fetch_active && dbuf_mport_rd_ready;
  assign fetch_done = fetch_advance && fetch_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat_q     <= 1'b0;
      fetch_inflight_q <= 1'b0;
    end else begin
      if (fetch_advance) fetch_beat_q <= !fetch_beat_q;
      fetch_inflight_q <= fetch_advance;
    end
  end

  // Buffer the beat read last cycle
  assign w_buffer_push = fetch_inflight_q && dbuf_mport_rdata_valid;

  slv_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(W_BUFFER_DEPTH)
  ) u_w_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (w_buffer_push),
      .in_ready  (w_buffer_ready),
      .in_data   (dbuf_mport_rdata.data),
      .out_valid (w_buffer_valid),
      .out_ready (w_buffer_pop),
      .out_data  (w_buffer_data),
      .fifo_count(w_buffer_count)
  );

  // Queue fetched host lines for AW, with the line poison seen at the last read
  assign commit_in.id       = fetch_issue.id;
  assign commit_in.mem_line = fetch_issue.mem_line;
  assign commit_in.poison   = dbuf_mport_slot_poison[fetch_issue.id.slot];

  slv_fifo #(
      .WIDTH($bits(commit_t)),
      .DEPTH(COMMIT_QUEUE_DEPTH)
  ) u_commit_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fetch_done),
      .in_ready  (commit_queue_ready),
      .in_data   (commit_in),
      .out_valid (commit_queue_valid),
      .out_ready (write_commit && !commit_ras),
      .out_data  (commit_queue_head),
      .fifo_count(commit_queue_count)
  );

  // Commit a host line once both beats are read, so its W beats never wait on the data
  // buffer. Read data arrives in the cycle after the grant, ahead of the first W beat.
  // A sanitize write needs no data, and it alternates with host lines.
  assign commit_pipe_ok = commit_queue_valid && !(ras_urgent && ras_mport_req.write);
  assign commit_ras_ok = |ras_place;
  assign commit_ras = commit_ras_ok && (!commit_pipe_ok || ras_turn_q);
  assign aw_load_ok = !aw_valid_q || mem_mport_aw_ready;
  assign write_commit = (commit_pipe_ok || commit_ras_ok) && aw_load_ok && order_queue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_turn_q <= 1'b0;
    end else if (write_commit) begin
      ras_turn_q <= !commit_ras;
    end
  end

  // Load the AW register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load_ok) begin
      aw_valid_q <= write_commit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q <= '0;
    end else if (write_commit) begin
      aw_q.id    <= commit_ras ? mem_id_t'({1'b1, TRK_IDX_W'(0), SLOT_IDX_W'(0)}) :
          commit_queue_head.id;
      aw_q.addr <= MEM_ADDR_W'({
        commit_ras ? ras_commit_line : commit_queue_head.mem_line, LINE_SHIFT'(0)
      });
      aw_q.len <= AXI_LEN_LINE;
      aw_q.size <= AXI_SIZE_32B;
      aw_q.burst <= AXI_BURST_INCR;
      aw_q.lock <= 1'b0;
      aw_q.cache <= AXI_CACHE_LINE;
      aw_q.prot <= '0;
      aw_q.qos <= '0;
      aw_q.user <= AXI_USER_W'(!commit_ras && commit_queue_head.poison);
    end
  end

  assign mport_mem_aw_valid = aw_valid_q;
  assign mport_mem_aw       = aw_q;

  // Send W in commit order, zeros for a sanitize write
  slv_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_QUEUE_DEPTH)
  ) u_order_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (write_commit),
      .in_ready  (order_queue_ready),
      .in_data   (commit_ras),
      .out_valid (order_queue_valid),
      .out_ready (w_fire && w_beat_q),
      .out_data  (order_head_ras),
      .fifo_count(order_queue_count)
  );

  assign mport_mem_w_valid = order_queue_valid && (order_head_ras || w_buffer_valid);
  assign mport_mem_w.data = order_head_ras ? '0 : w_buffer_data;
  assign mport_mem_w.strb = '1;
  assign mport_mem_w.last = w_beat_q;

  assign w_fire = mport_mem_w_valid && mem_mport_w_ready;
  assign w_buffer_pop = w_fire && !order_head_ras;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (w_fire) begin
      w_beat_q <= !w_beat_q;
    end
  end

  // Take R beats into the skid
  assign r_id                  = mem_id_t'(mem_mport_r.id);
  assign r_fire                = mem_mport_r_valid && mport_mem_r_ready;
  assign r_poison              = mem_mport_r.resp[1];
  assign r_fault               = (mem_mport_r.resp != AXI_RESP_OKAY);

  assign r_beat_in.id          = r_id;
  assign r_beat_in.beat        = mem_mport_r.last;
  assign r_beat_in.poison      = r_poison;
  assign r_beat_in.line_poison = r_poison || (mem_mport_r.last && r_line_poison_q);
  assign r_beat_in.line_fault  = r_fault || (mem_mport_r.last && r_line_fault_q);
  assign r_beat_in.data        = mem_mport_r.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_line_poison_q <= 1'b0;
      r_line_fault_q  <= 1'b0;
    end else if (r_fire) begin
      r_line_poison_q <= !mem_mport_r.last && r_poison;
      r_line_fault_q  <= !mem_mport_r.last && r_fault;
    end
  end

  slv_fifo #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(R_SKID_DEPTH)
  ) u_r_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mem_mport_r_valid),
      .in_ready  (mport_mem_r_ready),
      .in_data   (r_beat_in),
      .out_valid (r_skid_valid),
      .out_ready (r_skid_pop),
      .out_data  (r_skid_head),
      .fifo_count(r_skid_count)
  );

  // Write host lines to their slot and drop scrub data
  assign mport_dbuf_wr_valid = r_skid_valid && !r_skid_head.id.ras;
  assign mport_dbuf_wr.slot = r_skid_head.id.slot;
  assign mport_dbuf_wr.beat = r_skid_head.beat;
  assign mport_dbuf_wr.poison = r_skid_head.poison;
  assign mport_dbuf_wr.data = r_skid_head.data;

  // Give a B completion of RAS the done pulse first, because the skid can wait a cycle
  assign b_id = mem_id_t'(mem_mport_b.id);
  assign b_ras_fire = mem_mport_b_valid && b_id.ras;
  assign r_skid_pop = r_skid_valid && (r_skid_head.id.ras ? !b_ras_fire : dbuf_mport_wr_ready);

  assign mport_mem_b_ready = 1'b1;

  // Register completions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_valid_q <= 1'b0;
      rd_done_q       <= '0;
    end else begin
      rd_done_valid_q <= r_skid_pop && !r_skid_head.id.ras && r_skid_head.beat;
      if (r_skid_pop && !r_skid_head.id.ras && r_skid_head.beat) begin
        rd_done_q.entry <= r_skid_head.id.entry;
        rd_done_q.error <= r_skid_head.line_poison;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_valid_q <= 1'b0;
      wr_done_q       <= '0;
    end else begin
      wr_done_valid_q <= mem_mport_b_valid && !b_id.ras;
      if (mem_mport_b_valid && !b_id.ras) begin
        wr_done_q.entry <= b_id.entry;
        wr_done_q.error <= (mem_mport_b.resp != AXI_RESP_OKAY);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_done_valid_q <= 1'b0;
      ras_done_error_q <= 1'b0;
    end else begin
      ras_done_valid_q <= b_ras_fire || (r_skid_pop && r_skid_head.id.ras && r_skid_head.beat);
      if (b_ras_fire) begin
        ras_done_error_q <= (mem_mport_b.resp != AXI_RESP_OKAY);
      end else if (r_skid_pop && r_skid_head.id.ras && r_skid_head.beat) begin
        ras_done_error_q <= r_skid_head.line_fault;
      end
    end
  end

  assign mport_trk_rd_done_valid = rd_done_valid_q;
  assign mport_trk_rd_done       = rd_done_q;
  assign mport_trk_wr_done_valid = wr_done_valid_q;
  assign mport_trk_wr_done       = wr_done_q;
  assign mport_ras_done_valid    = ras_done_valid_q;
  assign mport_ras_done_error    = ras_done_error_q;

  // Count requests waiting to issue
  always_comb begin
    queue_total = COUNT_W'(write_pool_count) + COUNT_W'(commit_queue_count);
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
