// Memory port write side

module slv_mport_write
  import slv_pkg::*;
#(
    parameter  int unsigned WRITE_PLACES         = 3,
    parameter  int unsigned COMMIT_QUEUE_DEPTH   = 2,
    parameter  int unsigned ORDER_QUEUE_DEPTH    = 2,
    parameter  int unsigned W_BUFFER_DEPTH       = 4,
    localparam int unsigned ISSUE_W              = 1 + TRK_IDX_W + SLOT_IDX_W + MEM_LINE_W,
    localparam int unsigned WRITE_COUNT_W        = $clog2(WRITE_PLACES + 1),
    localparam int unsigned COMMIT_QUEUE_COUNT_W = $clog2(COMMIT_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Write winner of the select stage
    input  logic                     wr_grant_valid_s,
    input  logic [      ISSUE_W-1:0] wr_issue_s,
    output logic                     write_pool_has_free_s,
    output logic                     pipe_write_room_s,
    output logic [WRITE_COUNT_W-1:0] write_pool_count_p,

    // RAS priority
    input logic ras_urgent,
    input logic ras_write,

    // Data buffer
    output logic                              mport_dbuf_rd_valid,
    output dbuf_read_t                        mport_dbuf_rd,
    input  logic                              dbuf_mport_rd_ready,
    input  logic                              dbuf_mport_rdata_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // Line poison leaves on AW user, not with the beats.
    input  dbuf_rdata_t                       dbuf_mport_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [(1<<SLOT_IDX_W)-1:0] dbuf_mport_slot_ready,
    input  logic        [(1<<SLOT_IDX_W)-1:0] dbuf_mport_slot_poison,

    // AXI4 AW and W
    output logic    mport_mem_aw_valid,
    input  logic    mem_mport_aw_ready,
    output axi_ax_t mport_mem_aw,
    output logic    mport_mem_w_valid,
    input  logic    mem_mport_w_ready,
    output axi_w_t  mport_mem_w,

    output logic [COMMIT_QUEUE_COUNT_W-1:0] commit_queue_count
);

  localparam int unsigned PIPE_WRITE_LIMIT = WRITE_PLACES - 1;
  localparam int unsigned ORDER_QUEUE_COUNT_W = $clog2(ORDER_QUEUE_DEPTH + 1);
  localparam int unsigned W_BUFFER_COUNT_W = $clog2(W_BUFFER_DEPTH + 1);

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

  // Write pool
  issue_t                                              wr_place_s;
  logic    [       WRITE_PLACES-1:0]                   write_pool_valid_p;
  issue_t  [       WRITE_PLACES-1:0]                   write_pool_p;
  logic    [       WRITE_PLACES-1:0]                   write_pool_ready_p;
  logic    [       WRITE_PLACES-1:0][WRITE_PLACES-1:0] write_pool_older_p;
  logic    [       WRITE_PLACES-1:0]                   write_pool_free_p;
  logic    [       WRITE_PLACES-1:0]                   write_pool_load_s;
  logic    [       WRITE_PLACES-1:0]                   write_pool_take_p;
  logic                                                wr_slot_ready_s;
  logic    [      WRITE_COUNT_W-1:0]                   pipe_write_count_p;

  // Host line fetch
  logic    [       WRITE_PLACES-1:0]                   fetch_eligible_p;
  logic    [       WRITE_PLACES-1:0]                   fetch_pick_p;
  issue_t                                              fetch_pick_issue_p;
  logic                                                fetch_valid_f;
  logic    [       WRITE_PLACES-1:0]                   fetch_place_f;
  issue_t                                              fetch_issue_f;
  logic                                                fetch_poison_f;
  logic                                                fetch_load_f;
  logic                                                fetch_beat_f;
  logic                                                fetch_space_f;
  logic                                                fetch_active_f;
  logic                                                fetch_advance_f;
  logic                                                fetch_done_f;
  logic                                                fetch_inflight_b;
  logic                                                w_buffer_push_b;
  /* verilator lint_off UNUSEDSIGNAL */  // fetch_space_f reserves room before every fetch.
  logic                                                w_buffer_ready_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                w_buffer_valid_w;
  logic    [             BEAT_W-1:0]                   w_buffer_data_w;
  logic                                                w_buffer_pop_w;
  logic    [   W_BUFFER_COUNT_W-1:0]                   w_buffer_count;

  // Commit to AW
  commit_t                                             commit_in_f;
  logic                                                commit_queue_ready_f;
  logic                                                commit_queue_valid_c;
  commit_t                                             commit_queue_head_c;
  logic                                                commit_pipe_ok_c;
  logic    [       WRITE_PLACES-1:0]                   ras_place_p;
  logic    [       WRITE_PLACES-1:0]                   ras_pick_p;
  logic    [         MEM_LINE_W-1:0]                   ras_line_p;
  logic                                                commit_ras_ok_c;
  logic                                                commit_ras_c;
  logic                                                ras_turn_q;
  logic                                                write_commit_c;
  logic                                                aw_load_ok_c;
  logic                                                aw_valid_x;
  axi_ax_t                                             aw_x;

  // W beats
  logic                                                order_queue_ready_c;
  logic                                                order_queue_valid_w;
  logic                                                order_head_ras_w;
  /* verilator lint_off UNUSEDSIGNAL */  // Fullness is read from order_queue_ready_c.
  logic    [ORDER_QUEUE_COUNT_W-1:0]                   order_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                w_fire_w;
  logic                                                w_beat_q;

  // Keep a pool place that only RAS can take
  assign write_pool_has_free_s = |write_pool_free_p;
  assign pipe_write_room_s = write_pool_has_free_s &&
      (pipe_write_count_p < WRITE_COUNT_W'(PIPE_WRITE_LIMIT));

  // Place each write winner in the lowest free place
  assign wr_place_s = issue_t'(wr_issue_s);
  assign wr_slot_ready_s = dbuf_mport_slot_ready[wr_place_s.id.slot];
  assign write_pool_free_p = ~write_pool_valid_p;

  always_comb begin
    write_pool_load_s = '0;
    for (int place = WRITE_PLACES - 1; place >= 0; place--) begin
      if (write_pool_free_p[place]) write_pool_load_s = WRITE_PLACES'(1) << place;
    end
    if (!wr_grant_valid_s) write_pool_load_s = '0;
  end

  always_comb begin
    write_pool_count_p = '0;
    pipe_write_count_p = '0;
    for (int unsigned place = 0; place < WRITE_PLACES; place++) begin
      write_pool_count_p += WRITE_COUNT_W'(write_pool_valid_p[place]);
      pipe_write_count_p += WRITE_COUNT_W'(write_pool_valid_p[place] &&
                                           !write_pool_p[place].id.ras);
    end
  end

  assign write_pool_take_p = (fetch_place_f & {WRITE_PLACES{fetch_done_f}}) |
      (ras_pick_p & {WRITE_PLACES{write_commit_c && commit_ras_c}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pool_valid_p <= '0;
    end else begin
      write_pool_valid_p <= (write_pool_valid_p & ~write_pool_take_p) | write_pool_load_s;
    end
  end

  for (genvar place = 0; place < WRITE_PLACES; place++) begin : g_write_pool
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pool_p[place] <= '0;
      end else if (write_pool_load_s[place]) begin
        write_pool_p[place] <= wr_place_s;
      end
    end

    // Sample the slot state every cycle, a cycle behind the buffer.
    // A waiting write's slot bits only rise until its own release, so a late sample is safe.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pool_ready_p[place] <= 1'b0;
      end else begin
        write_pool_ready_p[place] <= write_pool_load_s[place] ? wr_slot_ready_s :
            dbuf_mport_slot_ready[write_pool_p[place].id.slot];
      end
    end

    // Order places by age, a loaded place being the youngest
    for (genvar other = 0; other < WRITE_PLACES; other++) begin : g_age
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_pool_older_p[place][other] <= 1'b0;
        end else if (write_pool_load_s[place]) begin
          write_pool_older_p[place][other] <= 1'b0;
        end else if (write_pool_load_s[other]) begin
          write_pool_older_p[place][other] <= 1'b1;
        end
      end
    end
  end

  // Pick the oldest host write whose line is in its slot, and the oldest sanitize write
  always_comb begin
    for (int unsigned place = 0; place < WRITE_PLACES; place++) begin
      fetch_eligible_p[place] = write_pool_valid_p[place] && write_pool_ready_p[place] &&
          !write_pool_p[place].id.ras && !(fetch_valid_f && fetch_place_f[place]);
      ras_place_p[place] = write_pool_valid_p[place] && write_pool_p[place].id.ras;
    end
  end

  always_comb begin
    for (int unsigned place = 0; place < WRITE_PLACES; place++) begin
      fetch_pick_p[place] = fetch_eligible_p[place];
      ras_pick_p[place]   = ras_place_p[place];
      for (int unsigned other = 0; other < WRITE_PLACES; other++) begin
        if ((other != place) && write_pool_older_p[other][place]) begin
          if (fetch_eligible_p[other]) fetch_pick_p[place] = 1'b0;
          if (ras_place_p[other]) ras_pick_p[place] = 1'b0;
        end
      end
    end
  end

  // Fetch host lines one after the other, each from its own place
  assign fetch_load_f = !fetch_valid_f || fetch_done_f;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_f <= 1'b0;
      fetch_place_f <= '0;
    end else if (fetch_load_f) begin
      fetch_valid_f <= |fetch_pick_p;
      fetch_place_f <= fetch_pick_p;
    end
  end

  always_comb begin
    fetch_pick_issue_p = '0;
    ras_line_p         = '0;
    for (int unsigned place = 0; place < WRITE_PLACES; place++) begin
      fetch_pick_issue_p |= write_pool_p[place] & {$bits(issue_t) {fetch_pick_p[place]}};
      ras_line_p |= write_pool_p[place].mem_line & {MEM_LINE_W{ras_pick_p[place]}};
    end
  end

  // Keep a copy of the fetched write and its line poison beside its place.
  // The slot then leaves a flop for the data buffer, whose bank arbiters and slot state
  // follow in the same cycle, and the poison lookup moves off that flop to the pick. A slot
  // that shows ready has both beats written, so its poison no longer changes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_issue_f  <= '0;
      fetch_poison_f <= 1'b0;
    end else if (fetch_load_f && (|fetch_pick_p)) begin
      fetch_issue_f  <= fetch_pick_issue_p;
      fetch_poison_f <= dbuf_mport_slot_poison[fetch_pick_issue_p.id.slot];
    end
  end

  // Read one beat a cycle while the W buffer has room for it and the beat in flight
  assign fetch_space_f = (W_BUFFER_COUNT_W'(fetch_inflight_b) + w_buffer_count) <
      W_BUFFER_COUNT_W'(W_BUFFER_DEPTH);
  assign fetch_active_f = fetch_valid_f && fetch_space_f && (!fetch_beat_f || commit_queue_ready_f);

  assign mport_dbuf_rd_valid = fetch_active_f;
  assign mport_dbuf_rd.slot = fetch_issue_f.id.slot;
  assign mport_dbuf_rd.beat = fetch_beat_f;
  assign mport_dbuf_rd.release_slot = fetch_beat_f;

  assign fetch_advance_f = fetch_active_f && dbuf_mport_rd_ready;
  assign fetch_done_f = fetch_advance_f && fetch_beat_f;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat_f     <= 1'b0;
      fetch_inflight_b <= 1'b0;
    end else begin
      if (fetch_advance_f) fetch_beat_f <= !fetch_beat_f;
      fetch_inflight_b <= fetch_advance_f;
    end
  end

  // Buffer the beat read last cycle
  assign w_buffer_push_b = fetch_inflight_b && dbuf_mport_rdata_valid;

  slv_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(W_BUFFER_DEPTH)
  ) u_w_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (w_buffer_push_b),
      .in_ready  (w_buffer_ready_b),
      .in_data   (dbuf_mport_rdata.data),
      .out_valid (w_buffer_valid_w),
      .out_ready (w_buffer_pop_w),
      .out_data  (w_buffer_data_w),
      .fifo_count(w_buffer_count)
  );

  // Queue fetched host lines for AW with their line poison
  assign commit_in_f.id       = fetch_issue_f.id;
  assign commit_in_f.mem_line = fetch_issue_f.mem_line;
  assign commit_in_f.poison   = fetch_poison_f;

  slv_fifo #(
      .WIDTH($bits(commit_t)),
      .DEPTH(COMMIT_QUEUE_DEPTH)
  ) u_commit_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fetch_done_f),
      .in_ready  (commit_queue_ready_f),
      .in_data   (commit_in_f),
      .out_valid (commit_queue_valid_c),
      .out_ready (write_commit_c && !commit_ras_c),
      .out_data  (commit_queue_head_c),
      .fifo_count(commit_queue_count)
  );

  // Commit a host line once both beats are read, so its W beats never wait on the data
  // buffer. Read data arrives in the cycle after the grant, ahead of the first W beat.
  // A sanitize write needs no data, and it alternates with host lines.
  assign commit_pipe_ok_c = commit_queue_valid_c && !(ras_urgent && ras_write);
  assign commit_ras_ok_c = |ras_place_p;
  assign commit_ras_c = commit_ras_ok_c && (!commit_pipe_ok_c || ras_turn_q);
  assign aw_load_ok_c = !aw_valid_x || mem_mport_aw_ready;
  assign write_commit_c = (commit_pipe_ok_c || commit_ras_ok_c) && aw_load_ok_c &&
      order_queue_ready_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_turn_q <= 1'b0;
    end else if (write_commit_c) begin
      ras_turn_q <= !commit_ras_c;
    end
  end

  // Load the AW register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_x <= 1'b0;
    end else if (aw_load_ok_c) begin
      aw_valid_x <= write_commit_c;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_x <= '0;
    end else if (write_commit_c) begin
      aw_x.id    <= commit_ras_c ? mem_id_t'({1'b1, TRK_IDX_W'(0), SLOT_IDX_W'(0)}) :
          commit_queue_head_c.id;
      aw_x.addr <= MEM_ADDR_W'({
        commit_ras_c ? ras_line_p : commit_queue_head_c.mem_line, LINE_SHIFT'(0)
      });
      aw_x.len <= AXI_LEN_LINE;
      aw_x.size <= AXI_SIZE_32B;
      aw_x.burst <= AXI_BURST_INCR;
      aw_x.lock <= 1'b0;
      aw_x.cache <= AXI_CACHE_LINE;
      aw_x.prot <= '0;
      aw_x.qos <= '0;
      aw_x.user <= AXI_USER_W'(!commit_ras_c && commit_queue_head_c.poison);
    end
  end

  assign mport_mem_aw_valid = aw_valid_x;
  assign mport_mem_aw       = aw_x;

  // Send W in commit order, zeros for a sanitize write
  slv_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_QUEUE_DEPTH)
  ) u_order_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (write_commit_c),
      .in_ready  (order_queue_ready_c),
      .in_data   (commit_ras_c),
      .out_valid (order_queue_valid_w),
      .out_ready (w_fire_w && w_beat_q),
      .out_data  (order_head_ras_w),
      .fifo_count(order_queue_count)
  );

  assign mport_mem_w_valid = order_queue_valid_w && (order_head_ras_w || w_buffer_valid_w);
  assign mport_mem_w.data = order_head_ras_w ? '0 : w_buffer_data_w;
  assign mport_mem_w.strb = '1;
  assign mport_mem_w.last = w_beat_q;

  assign w_fire_w = mport_mem_w_valid && mem_mport_w_ready;
  assign w_buffer_pop_w = w_fire_w && !order_head_ras_w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (w_fire_w) begin
      w_beat_q <= !w_beat_q;
    end
  end

endmodule
