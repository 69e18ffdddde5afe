// Memory port checker

module slv_mport_chk
  import slv_pkg::*;
#(
    parameter  int unsigned PORT           = 0,
    parameter  int unsigned NUM_PIPES      = 2,
    parameter  int unsigned QUEUE_DEPTH    = 4,
    parameter  int unsigned WRITE_PLACES   = 3,
    localparam int unsigned QUEUE_COUNT_W  = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned RAS_WAIT_LIMIT = 7,
    localparam int unsigned PLACE_W        = 1 + TRK_IDX_W + SLOT_IDX_W + MEM_LINE_W
) (
    input logic clk,
    input logic rst_n,

    // Input queues
    input logic [NUM_PIPES-1:0]                    trk_mport_valid,
    input logic [NUM_PIPES-1:0]                    mport_trk_ready,
    input logic [NUM_PIPES-1:0][QUEUE_COUNT_W-1:0] queue_count,

    // RAS requests
    input logic         ras_mport_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the direction of a RAS request is checked.
    input ras_mem_req_t ras_mport_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         mport_ras_ready,

    // Write pool, fetch and commit
    input logic [   WRITE_PLACES-1:0]              write_pool_valid_p,
    input logic [   WRITE_PLACES-1:0][PLACE_W-1:0] write_pool_p,
    input logic [   WRITE_PLACES-1:0]              write_pool_load_s,
    input logic [        PLACE_W-1:0]              wr_issue_s,
    input logic                                    fetch_valid_f,
    input logic [   WRITE_PLACES-1:0]              fetch_place_f,
    input logic [        PLACE_W-1:0]              fetch_issue_f,
    input logic                                    fetch_poison_f,
    input logic                                    fetch_done_f,
    input logic                                    commit_queue_valid_c,
    input logic [   WRITE_PLACES-1:0]              ras_pick_p,
    input logic                                    write_commit_c,
    input logic                                    commit_ras_c,
    input logic [(1<<SLOT_IDX_W)-1:0]              dbuf_mport_slot_ready,
    input logic [(1<<SLOT_IDX_W)-1:0]              dbuf_mport_slot_poison,

    // AXI4 master
    input logic    mport_mem_aw_valid,
    input logic    mem_mport_aw_ready,
    input axi_ax_t mport_mem_aw,
    input logic    mport_mem_w_valid,
    input logic    mem_mport_w_ready,
    input axi_w_t  mport_mem_w,
    input logic    mport_mem_ar_valid,
    input logic    mem_mport_ar_ready,
    input axi_ax_t mport_mem_ar,
    input logic    mem_mport_r_valid,
    input logic    mport_mem_r_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the ID and last of R are checked.
    input axi_r_t  mem_mport_r,
    /* verilator lint_on UNUSEDSIGNAL */

    // Data buffer reads in flight
    input logic fetch_inflight_b,
    input logic dbuf_mport_rdata_valid
);

  // Fields of a pool place, laid out as in the memory port
  typedef struct packed {
    logic                  ras;
    logic [TRK_IDX_W-1:0]  entry;
    logic [SLOT_IDX_W-1:0] slot;
    logic [MEM_LINE_W-1:0] mem_line;
  } pool_place_t;

  logic w_beat_q;
  logic r_open_q;
  logic [AXI_ID_W-1:0] r_open_id_q;

  // Write pool reference state
  pool_place_t [WRITE_PLACES-1:0] pool_place;
  logic [31:0] load_count_q;
  logic [WRITE_PLACES-1:0][31:0] place_stamp_q;
  logic [WRITE_PLACES-1:0] place_data_seen_q;
  /* verilator lint_off UNUSEDSIGNAL */  // Only the slot of a loaded write is looked up.
  pool_place_t incoming_place;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WRITE_PLACES-1:0] place_waiting;
  logic [WRITE_PLACES-1:0] place_ras;
  logic [WRITE_PLACES-1:0] fetch_started;
  logic fetch_start;
  int unsigned fetch_place_index;
  logic [31:0] fetch_stamp;
  logic [SLOT_IDX_W-1:0] fetch_slot;
  logic fetch_passed_over;
  logic fetch_started_q;
  logic [31:0] oldest_waiting;
  logic [31:0] oldest_waiting_q;
  logic passes_write_without_data;
  logic [31:0] ras_stamp;
  logic ras_passed_over;
  logic pool_has_free;
  int unsigned pipe_places;

  // Commit and W reference state
  logic [2:0] fetched_beats_q;
  logic [2:0] fetched_beats;
  logic [2:0] committed_lines_q;
  logic host_commit_ok;
  logic last_commit_ras_q;
  logic [$clog2(RAS_WAIT_LIMIT+1)-1:0] ras_wait_q;
  logic ras_write_urgent;

  // Check AW
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_aw_valid && !mem_mport_aw_ready |=> mport_mem_aw_valid && $stable(
      mport_mem_aw
  ))
  else $error("port %0d AW dropped or changed before AWREADY", PORT);

  aw_line_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_aw_valid |-> (mport_mem_aw.len == AXI_LEN_LINE) &&
      (mport_mem_aw.size == AXI_SIZE_32B) && (mport_mem_aw.burst == AXI_BURST_INCR) &&
      (mport_mem_aw.addr[LINE_SHIFT-1:0] == '0))
  else $error("port %0d AW is not one aligned line", PORT);

  // Check AR
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_ar_valid && !mem_mport_ar_ready |=> mport_mem_ar_valid && $stable(
      mport_mem_ar
  ))
  else $error("port %0d AR dropped or changed before ARREADY", PORT);

  ar_line_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_ar_valid |-> (mport_mem_ar.len == AXI_LEN_LINE) &&
      (mport_mem_ar.size == AXI_SIZE_32B) && (mport_mem_ar.burst == AXI_BURST_INCR) &&
      (mport_mem_ar.addr[LINE_SHIFT-1:0] == '0))
  else $error("port %0d AR is not one aligned line", PORT);

  // Check W, two beats a burst with last on the second
  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_w_valid && !mem_mport_w_ready |=> mport_mem_w_valid && $stable(
      mport_mem_w
  ))
  else $error("port %0d W dropped or changed before WREADY", PORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (mport_mem_w_valid && mem_mport_w_ready) begin
      w_beat_q <= !w_beat_q;
    end
  end

  w_last_on_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_w_valid |-> (mport_mem_w.last == w_beat_q) && (mport_mem_w.strb == '1))
  else $error("port %0d W beat %0d has last %0b", PORT, w_beat_q, mport_mem_w.last);

  // Check the memory model keeps a burst's R beats together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open_q    <= 1'b0;
      r_open_id_q <= '0;
    end else if (mem_mport_r_valid && mport_mem_r_ready) begin
      r_open_q    <= !mem_mport_r.last;
      r_open_id_q <= mem_mport_r.id;
    end
  end

  r_beats_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_mport_r_valid && r_open_q |-> mem_mport_r.last && (mem_mport_r.id == r_open_id_q))
  else $error("port %0d R beat of id %0h splits burst %0h", PORT, mem_mport_r.id, r_open_id_q);

  // Check the buffer returns every fetched beat
  rdata_follows_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_mport_rdata_valid == fetch_inflight_b)
  else $error("port %0d buffer read data out of step with fetches", PORT);

  assign pool_place = write_pool_p;
  assign incoming_place = wr_issue_s;

  // Stamp each place with its load order and note whether its slot held the line a cycle ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_count_q      <= '0;
      place_stamp_q     <= '0;
      place_data_seen_q <= '0;
    end else begin
      if (|write_pool_load_s) load_count_q <= load_count_q + 1;
      for (int place = 0; place < WRITE_PLACES; place++) begin
        if (write_pool_load_s[place]) place_stamp_q[place] <= load_count_q;
        place_data_seen_q[place] <= dbuf_mport_slot_ready[write_pool_load_s[place] ?
            incoming_place.slot : pool_place[place].slot];
      end
    end
  end

  // Count cycles that a RAS request waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_wait_q <= '0;
    end else if (!ras_mport_valid || mport_ras_ready) begin
      ras_wait_q <= '0;
    end else if (32'(ras_wait_q) < RAS_WAIT_LIMIT) begin
      ras_wait_q <= ras_wait_q + 1'b1;
    end
  end

  assign ras_write_urgent = ras_mport_valid && ras_mport_req.write &&
      (32'(ras_wait_q) == RAS_WAIT_LIMIT);

  // Find the place that starts its fetch and the places it passes over
  assign fetch_start = !fetch_valid_f || fetch_done_f;

  always_comb begin
    fetch_stamp   = '0;
    fetch_slot    = '0;
    fetch_place_index = 0;
    pool_has_free = 1'b0;
    pipe_places   = 0;
    for (int place = 0; place < WRITE_PLACES; place++) begin
      if (fetch_place_f[place]) begin
        fetch_stamp = place_stamp_q[place];
        fetch_slot = pool_place[place].slot;
        fetch_place_index = place;
      end
      place_ras[place] = write_pool_valid_p[place] && pool_place[place].ras;
      place_waiting[place] = write_pool_valid_p[place] && !pool_place[place].ras &&
          place_data_seen_q[place] && !(fetch_valid_f && fetch_place_f[place]);
      fetch_started[place] = fetch_start && place_waiting[place];
      if (write_pool_valid_p[place] && !pool_place[place].ras) pipe_places++;
      if (!write_pool_valid_p[place]) pool_has_free = 1'b1;
    end
  end

  // Track committed lines and the read beats of host lines not yet committed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_beats_q   <= '0;
      committed_lines_q <= '0;
      last_commit_ras_q <= 1'b1;
    end else begin
      fetched_beats_q <= fetched_beats_q + 3'(fetch_inflight_b) -
          ((write_commit_c && !commit_ras_c) ? 3'd2 : 3'd0);
      committed_lines_q <= committed_lines_q + 3'(write_commit_c) -
          3'(mport_mem_w_valid && mem_mport_w_ready && mport_mem_w.last);
      if (write_commit_c) last_commit_ras_q <= commit_ras_c;
    end
  end

  assign fetched_beats  = fetched_beats_q + 3'(fetch_inflight_b);
  assign host_commit_ok = commit_queue_valid_c && (fetched_beats >= 3'd2) && !ras_write_urgent;

  // Note the oldest place that could start its fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_started_q  <= 1'b0;
      oldest_waiting_q <= '0;
    end else begin
      fetch_started_q  <= |fetch_started;
      oldest_waiting_q <= oldest_waiting;
    end
  end

  always_comb begin
    oldest_waiting = '1;
    for (int place = 0; place < WRITE_PLACES; place++) begin
      if (fetch_started[place] && (place_stamp_q[place] < oldest_waiting)) begin
        oldest_waiting = place_stamp_q[place];
      end
    end
    passes_write_without_data = 1'b0;
    for (int place = 0; place < WRITE_PLACES; place++) begin
      if ((|fetch_started) && write_pool_valid_p[place] && !pool_place[place].ras &&
          !place_data_seen_q[place] && (place_stamp_q[place] < oldest_waiting)) begin
        passes_write_without_data = 1'b1;
      end
    end
  end

  always_comb begin
    fetch_passed_over = fetch_started_q && (fetch_stamp != oldest_waiting_q);
    ras_stamp = '0;
    ras_passed_over = 1'b0;
    for (int place = 0; place < WRITE_PLACES; place++) begin
      if (ras_pick_p[place]) ras_stamp = place_stamp_q[place];
    end
    for (int place = 0; place < WRITE_PLACES; place++) begin
      if (write_commit_c && commit_ras_c && place_ras[place] && !ras_pick_p[place] &&
          (place_stamp_q[place] < ras_stamp)) begin
        ras_passed_over = 1'b1;
      end
    end
  end

  // Check that a host write is fetched with its data, oldest first, and never held by a
  // write without data
  fetch_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid_f |-> $onehot(
      fetch_place_f & write_pool_valid_p
  ) && dbuf_mport_slot_ready[fetch_slot])
  else $error("port %0d fetches slot %0d without its line", PORT, fetch_slot);

  fetch_copy_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid_f |-> fetch_issue_f == write_pool_p[fetch_place_index])
  else $error("port %0d fetch copy differs from place %0d", PORT, fetch_place_index);

  fetch_poison_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid_f |-> fetch_poison_f == dbuf_mport_slot_poison[fetch_slot])
  else $error("port %0d fetch poison differs from slot %0d", PORT, fetch_slot);

  ready_write_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) |fetch_started |=> fetch_valid_f)
  else $error("port %0d left a write whose data is present without a fetch", PORT);

  fetch_oldest_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_passed_over)
  else $error("port %0d fetched a write past an older one whose data is present", PORT);

  // Check that a host line commits with both beats read and that W never waits for data
  commit_with_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_commit_c && !commit_ras_c |-> fetched_beats >= 3'd2)
  else $error("port %0d committed a host line before both beats were read", PORT);

  w_follows_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_w_valid == (committed_lines_q != '0))
  else
    $error(
        "port %0d W valid %0b with %0d committed lines", PORT, mport_mem_w_valid, committed_lines_q
    );

  // Check that sanitize and host lines alternate, and that sanitize lines keep their order
  commit_classes_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_commit_c && host_commit_ok && (|place_ras) |-> commit_ras_c != last_commit_ras_q)
  else
    $error(
        "port %0d gave %0s lines two commits in a row", PORT, commit_ras_c ? "sanitize" : "host"
    );

  sanitize_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !ras_passed_over)
  else $error("port %0d committed sanitize writes out of order", PORT);

  // Check that a sanitize write always finds a place within its wait limit
  pipe_writes_leave_place :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_places < WRITE_PLACES)
  else $error("port %0d pipeline writes hold all %0d places", PORT, WRITE_PLACES);

  urgent_sanitize_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      ras_write_urgent && pool_has_free |-> mport_ras_ready)
  else $error("port %0d urgent sanitize write refused with a free place", PORT);

  urgent_sanitize_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
      ras_write_urgent && write_commit_c |-> commit_ras_c)
  else $error("port %0d committed a host line while a sanitize write was urgent", PORT);

  // Record a host write that goes ahead of an older one without data
  write_reordered :
  cover property (@(posedge clk) disable iff (!rst_n) passes_write_without_data);

  // Check the input queues
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_queue
    queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count[pipe]) <= QUEUE_DEPTH)
    else $error("port %0d pipe %0d queue holds %0d", PORT, pipe, queue_count[pipe]);

    full_refuses :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(queue_count[pipe]) == QUEUE_DEPTH) |-> !mport_trk_ready[pipe])
    else $error("port %0d pipe %0d queue ready while full", PORT, pipe);
  end

  // Record that a pipeline offered while the queue was full
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_cover
    queue_full_offer :
    cover property (@(posedge clk) disable iff (!rst_n)
        trk_mport_valid[pipe] && !mport_trk_ready[pipe]);
  end

endmodule
