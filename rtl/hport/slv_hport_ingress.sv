// Host port ingress

module slv_hport_ingress
  import slv_pkg::*;
#(
    parameter int unsigned NUM_PIPES   = 2,
    parameter int unsigned BLOCK_SHIFT = 28,
    parameter int unsigned RWD_LINES   = 4
) (
    input logic clk,
    input logic rst_n,

    // Port state
    input logic port_open,
    input logic port_open_next,
    input logic reset_active,

    // Link block, host to device
    input  logic     lnk_hport_req_valid,
    output logic     hport_lnk_req_ready,
    input  req_msg_t lnk_hport_req_msg,
    output logic     hport_lnk_req_credit,
    input  logic     lnk_hport_rwd_valid,
    output logic     hport_lnk_rwd_ready,
    // Beats are framed by count, so last is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rwd_msg_t lnk_hport_rwd_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     hport_lnk_rwd_credit,

    // Tag check
    input  logic [NUM_TAGS-1:0] tag_outstanding,
    output logic                req_tag_set_valid,
    output logic [   TAG_W-1:0] req_tag_set,
    output logic                rwd_tag_set_valid,
    output logic [   TAG_W-1:0] rwd_tag_set,

    // Queue heads offered to the grant stage
    output logic      [NUM_PIPES-1:0] hport_qos_req_valid,
    output host_req_t [NUM_PIPES-1:0] hport_qos_req,
    input  logic      [NUM_PIPES-1:0] qos_hport_req_pop,
    output logic      [NUM_PIPES-1:0] hport_qos_rwd_valid,
    output host_req_t [NUM_PIPES-1:0] hport_qos_rwd,
    input  logic      [NUM_PIPES-1:0] qos_hport_rwd_pop,

    // Slot each grant takes, and the copy of granted lines into their slots
    input  logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_hport_slot,
    output logic                                        hport_dbuf_wr_valid,
    output dbuf_write_t                                 hport_dbuf_wr,
    input  logic                                        dbuf_hport_wr_ready,

    // Protocol errors
    output logic req_dup_valid,
    output logic rwd_dup_valid,
    output logic req_overrun_valid,
    output logic rwd_overrun_valid,

    output logic ingress_idle
);

  localparam int unsigned REQ_FREE_W = 2;
  localparam int unsigned REQ_ENTRY_W = $clog2(REQ_CREDITS);
  localparam int unsigned RWD_FREE_W = 3;
  localparam int unsigned REQ_QUEUE_COUNT_W = $clog2(REQ_CREDITS + 1);

  localparam int unsigned RWD_SPARE_LINES = RWD_LINES - RWD_CREDITS;
  localparam int unsigned RWD_QUEUE_COUNT_W = $clog2(RWD_LINES + 1);
  localparam int unsigned LINE_COUNT_W = $clog2(RWD_LINES + 1);
  // One bit more than needed for some line counts, so that no spare lines still gets a bit
  localparam int unsigned SPARE_W = $clog2(RWD_SPARE_LINES + 2);
  localparam int unsigned LINE_W = (RWD_LINES > 1) ? $clog2(RWD_LINES) : 1;
  localparam int unsigned OWED_W = $clog2(RWD_CREDITS + 1);
  localparam int unsigned RESERVE_W = LINE_COUNT_W + 1;
  localparam int unsigned BUFFER_ADDR_W = LINE_W + $clog2(BEATS_PER_LINE);

  if (RWD_LINES < RWD_CREDITS) begin : g_lines_check
    $error("RWD_LINES must be at least RWD_CREDITS");
  end

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    op_e                   op;
    logic [HPA_LINE_W-1:0] hpa_line;
  } header_t;

  // Opcode maps
  function automatic op_e op_of_req(input logic [OPCODE_W-1:0] opcode);
    case (opcode)
      REQ_RDNC: return OP_RDNC;
      REQ_RDS:  return OP_RDS;
      REQ_RDE:  return OP_RDE;
      default:  return OP_BAD;
    endcase
  endfunction

  function automatic op_e op_of_rwd(input logic [OPCODE_W-1:0] opcode);
    case (opcode)
      RWD_WRNC:   return OP_WRNC;
      RWD_WRBACK: return OP_WRBACK;
      default:    return OP_BAD;
    endcase
  endfunction

  logic req_ready;
  logic req_transfer_r;
  logic req_dup_r;
  logic req_accept_r;
  logic req_pipe_r;
  header_t req_header_r;
  logic [REQ_FREE_W-1:0] req_free_count;

  logic [REQ_CREDITS-1:0] req_entry_busy_q;
  logic [REQ_CREDITS-1:0] req_entry_alloc_r;
  logic [REQ_CREDITS-1:0] req_entry_free;
  logic [REQ_CREDITS-1:0] req_entry_free_onehot;
  logic [REQ_ENTRY_W-1:0] req_entry_free_idx;
  header_t req_entry_header_q[REQ_CREDITS];

  logic [NUM_PIPES-1:0] req_queue_push_r;
  logic [NUM_PIPES-1:0] req_queue_valid;
  logic [NUM_PIPES-1:0] req_queue_pop;
  logic [NUM_PIPES-1:0][REQ_ENTRY_W-1:0] req_queue_entry;

  logic rwd_ready;
  logic rwd_transfer_r;
  logic rwd_first_r;
  logic rwd_second_r;
  logic rwd_dup_r;
  logic rwd_accept_r;
  logic rwd_pipe_r;
  header_t rwd_header_r;
  logic rwd_mid_q;
  logic rwd_mid_next;
  logic rwd_mid_drop_q;
  logic rwd_mid_pipe_q;
  logic [LINE_W-1:0] rwd_mid_buffer_q;
  logic rwd_mid_enable;
  logic rwd_second_write_r;
  logic rwd_dup_done_r;
  logic [RWD_FREE_W-1:0] rwd_free_count;

  logic [NUM_PIPES-1:0] rwd_queue_push_r;
  logic [NUM_PIPES-1:0] rwd_queue_valid;
  logic [NUM_PIPES-1:0] rwd_queue_pop;
  logic [NUM_PIPES-1:0] rwd_queue_offer;
  logic [NUM_PIPES-1:0][LINE_W-1:0] rwd_queue_line;
  logic [NUM_PIPES-1:0][RWD_QUEUE_COUNT_W-1:0] rwd_queue_count;

  logic [RWD_LINES-1:0] buffer_busy_q;
  logic [RWD_LINES-1:0] buffer_alloc_r;
  logic [RWD_LINES-1:0] buffer_free;
  logic [RWD_LINES-1:0] buffer_flush;
  logic [RWD_LINES-1:0] buffer_poison_q;
  logic [LINE_W-1:0] buffer_free_idx;
  logic [RWD_LINES-1:0] buffer_free_onehot;
  logic buffer_ram_wen;
  logic [BUFFER_ADDR_W-1:0] buffer_ram_waddr;
  logic buffer_ram_ren;
  logic [BUFFER_ADDR_W-1:0] buffer_ram_raddr;
  logic [BEAT_W-1:0] buffer_ram_rdata;
  header_t buffer_header_q[RWD_LINES];

  logic rwd_accept_c;
  logic [LINE_COUNT_W-1:0] line_free_count;
  logic signed [RESERVE_W-1:0] line_reserve;
  logic [SPARE_W-1:0] line_spare_q;
  logic [SPARE_W-1:0] line_spare_next;
  logic [OWED_W-1:0] line_owed_q;
  logic [OWED_W-1:0] line_owed_next;
  logic line_account_enable;

  logic [RWD_LINES-1:0] move_pending_q;
  logic [RWD_LINES-1:0] move_pending_set;
  logic [RWD_LINES-1:0] move_pick_in;
  logic [RWD_LINES-1:0][SLOT_IDX_W-1:0] move_slot_q;
  logic [RWD_LINES-1:0][SLOT_IDX_W-1:0] move_slot_next;
  logic move_pick_valid;
  logic [LINE_W-1:0] move_pick_idx;
  logic [RWD_LINES-1:0] move_pick_onehot;

  logic mover_active_m;

  // Queue room and a free line follow from the credits, as the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PIPES-1:0] req_queue_ready;
  logic [NUM_PIPES-1:0][REQ_QUEUE_COUNT_W-1:0] req_queue_count;
  logic [NUM_PIPES-1:0] rwd_queue_ready;
  logic req_entry_free_valid;
  logic buffer_free_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [LINE_W-1:0] mover_buffer_m;
  logic mover_beat_m;
  logic mover_write_m;
  logic mover_done_m;
  logic mover_load;
  logic mover_active_enable;
  logic [RWD_LINES-1:0] mover_done_onehot_m;

  // REQ handshake and tag check
  assign req_transfer_r = lnk_hport_req_valid && req_ready;
  assign req_dup_r = tag_outstanding[lnk_hport_req_msg.tag];
  assign req_accept_r = req_transfer_r && !req_dup_r;
  assign req_pipe_r = pipe_of_line(lnk_hport_req_msg.addr[DPA_LINE_W-1:0], BLOCK_SHIFT, NUM_PIPES);

  assign req_header_r.tag = lnk_hport_req_msg.tag;
  assign req_header_r.op = op_of_req(lnk_hport_req_msg.opcode);
  assign req_header_r.hpa_line = lnk_hport_req_msg.addr;

  assign req_tag_set_valid = req_accept_r;
  assign req_tag_set = lnk_hport_req_msg.tag;
  assign req_dup_valid = req_transfer_r && req_dup_r;

  // Store REQ headers in entries shared by both pipelines
  // Both queues together never hold more than the host's credits, and an overrun message waits
  // for the credit of a popped entry, so one entry per credit is enough.
  slv_ffs #(
      .N(REQ_CREDITS)
  ) u_req_entry_ffs (
      .ffs_in    (~req_entry_busy_q),
      .ffs_valid (req_entry_free_valid),
      .ffs_idx   (req_entry_free_idx),
      .ffs_onehot(req_entry_free_onehot)
  );

  assign req_entry_alloc_r = req_accept_r ? req_entry_free_onehot : '0;

  for (genvar entry = 0; entry < REQ_CREDITS; entry++) begin : g_req_entry
    always_ff @(posedge clk) begin
      if (req_entry_alloc_r[entry]) begin
        req_entry_header_q[entry] <= req_header_r;
      end
    end
  end

  // Queue entry indices, one queue per pipeline
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_req_queue
    assign req_queue_push_r[pipe] = req_accept_r && (req_pipe_r == 1'(pipe));
    assign req_queue_pop[pipe] = req_queue_valid[pipe] && (reset_active || qos_hport_req_pop[pipe]);

    slv_fifo #(
        .WIDTH(REQ_ENTRY_W),
        .DEPTH(REQ_CREDITS)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (req_queue_push_r[pipe]),
        .in_ready  (req_queue_ready[pipe]),
        .in_data   (req_entry_free_idx),
        .out_valid (req_queue_valid[pipe]),
        .out_ready (req_queue_pop[pipe]),
        .out_data  (req_queue_entry[pipe]),
        .fifo_count(req_queue_count[pipe])
    );

    assign hport_qos_req_valid[pipe] = req_queue_valid[pipe] && !reset_active;
    assign hport_qos_req[pipe].tag = req_entry_header_q[req_queue_entry[pipe]].tag;
    assign hport_qos_req[pipe].op = req_entry_header_q[req_queue_entry[pipe]].op;
    assign hport_qos_req[pipe].hpa_line = req_entry_header_q[req_queue_entry[pipe]].hpa_line;
  end

  // Release the entries of popped heads
  always_comb begin
    req_entry_free = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (req_queue_pop[pipe]) begin
        req_entry_free[req_queue_entry[pipe]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_entry_busy_q <= '0;
    end else if (req_accept_r || (req_entry_free != '0)) begin
      req_entry_busy_q <= (req_entry_busy_q & ~req_entry_free) | req_entry_alloc_r;
    end
  end

  // Return a REQ credit per pop and per dropped message
  always_comb begin
    req_free_count = REQ_FREE_W'(req_transfer_r && req_dup_r);
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      req_free_count = req_free_count + REQ_FREE_W'(req_queue_pop[pipe]);
    end
  end

  slv_hport_credit #(
      .CREDITS(REQ_CREDITS),
      .FREE_W (REQ_FREE_W)
  ) u_req_credit (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_open        (port_open),
      .port_open_next   (port_open_next),
      .msg_valid        (lnk_hport_req_valid),
      .msg_consume      (req_transfer_r),
      .msg_continue_next(1'b0),
      .free_count       (req_free_count),
      .credit_strobe    (hport_lnk_req_credit),
      .msg_ready        (req_ready),
      .overrun          (req_overrun_valid)
  );

  assign hport_lnk_req_ready = req_ready;

  // RWD handshake and tag check
  assign rwd_transfer_r = lnk_hport_rwd_valid && rwd_ready;
  assign rwd_first_r = rwd_transfer_r && !rwd_mid_q;
  assign rwd_second_r = rwd_transfer_r && rwd_mid_q;

  // A REQ accepted in the same cycle claims its tag first
  assign rwd_dup_r = tag_outstanding[lnk_hport_rwd_msg.tag]
      || (req_accept_r && (lnk_hport_req_msg.tag == lnk_hport_rwd_msg.tag));
  assign rwd_accept_r = rwd_first_r && !rwd_dup_r;
  assign rwd_pipe_r = pipe_of_line(lnk_hport_rwd_msg.addr[DPA_LINE_W-1:0], BLOCK_SHIFT, NUM_PIPES);

  assign rwd_tag_set_valid = rwd_accept_r;
  assign rwd_tag_set = lnk_hport_rwd_msg.tag;
  assign rwd_dup_valid = rwd_first_r && rwd_dup_r;

  // Track the second beat
  assign rwd_mid_next = port_open && (rwd_transfer_r ? !rwd_mid_q : rwd_mid_q);
  assign rwd_mid_enable = rwd_transfer_r || !port_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwd_mid_q <= 1'b0;
    end else if (rwd_mid_enable) begin
      rwd_mid_q <= rwd_mid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwd_mid_drop_q   <= 1'b0;
      rwd_mid_pipe_q   <= 1'b0;
      rwd_mid_buffer_q <= '0;
    end else if (rwd_first_r) begin
      rwd_mid_drop_q   <= rwd_dup_r;
      rwd_mid_pipe_q   <= rwd_pipe_r;
      rwd_mid_buffer_q <= buffer_free_idx;
    end
  end

  assign rwd_second_write_r = rwd_second_r && !rwd_mid_drop_q;
  assign rwd_dup_done_r = rwd_second_r && rwd_mid_drop_q;

  // Allocate a line of the RWD buffer on the first beat
  slv_ffs #(
      .N(RWD_LINES)
  ) u_buffer_ffs (
      .ffs_in    (~buffer_busy_q),
      .ffs_valid (buffer_free_valid),
      .ffs_idx   (buffer_free_idx),
      .ffs_onehot(buffer_free_onehot)
  );

  assign buffer_alloc_r = rwd_accept_r ? buffer_free_onehot : '0;

  // Map the RWD header
  assign rwd_header_r.tag = lnk_hport_rwd_msg.tag;
  assign rwd_header_r.op = op_of_rwd(lnk_hport_rwd_msg.opcode);
  assign rwd_header_r.hpa_line = lnk_hport_rwd_msg.addr;

  // Queue line indices, holding back the newest until its second beat
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_rwd_queue
    logic head_incomplete;

    assign rwd_queue_push_r[pipe] = rwd_accept_r && (rwd_pipe_r == 1'(pipe));
    assign head_incomplete = rwd_mid_q && !rwd_mid_drop_q && (rwd_mid_pipe_q == 1'(pipe))
        && (rwd_queue_count[pipe] == RWD_QUEUE_COUNT_W'(1));
    assign rwd_queue_offer[pipe] = rwd_queue_valid[pipe] && !reset_active && !head_incomplete;
    assign rwd_queue_pop[pipe] = reset_active ? rwd_queue_valid[pipe]
        : (qos_hport_rwd_pop[pipe] && rwd_queue_offer[pipe]);

    slv_fifo #(
        .WIDTH(LINE_W),
        .DEPTH(RWD_LINES)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (rwd_queue_push_r[pipe]),
        .in_ready  (rwd_queue_ready[pipe]),
        .in_data   (buffer_free_idx),
        .out_valid (rwd_queue_valid[pipe]),
        .out_ready (rwd_queue_pop[pipe]),
        .out_data  (rwd_queue_line[pipe]),
        .fifo_count(rwd_queue_count[pipe])
    );

    assign hport_qos_rwd_valid[pipe] = rwd_queue_offer[pipe];
    assign hport_qos_rwd[pipe].tag = buffer_header_q[rwd_queue_line[pipe]].tag;
    assign hport_qos_rwd[pipe].op = buffer_header_q[rwd_queue_line[pipe]].op;
    assign hport_qos_rwd[pipe].hpa_line = buffer_header_q[rwd_queue_line[pipe]].hpa_line;
  end

  // Free the lines of headers flushed by a port reset
  always_comb begin
    buffer_flush = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (reset_active && rwd_queue_pop[pipe]) begin
        buffer_flush[rwd_queue_line[pipe]] = 1'b1;
      end
    end
  end

  // Write each beat into the buffer RAM, one beat a cycle
  assign buffer_ram_wen   = rwd_accept_r || rwd_second_write_r;
  assign buffer_ram_waddr = rwd_accept_r ? {buffer_free_idx, 1'b0} : {rwd_mid_buffer_q, 1'b1};

  slv_ram_1r1w #(
      .WORDS(RWD_LINES * BEATS_PER_LINE),
      .WIDTH(BEAT_W)
  ) u_buffer_ram (
      .clk      (clk),
      .ram_ren  (buffer_ram_ren),
      .ram_raddr(buffer_ram_raddr),
      .ram_rdata(buffer_ram_rdata),
      .ram_wen  (buffer_ram_wen),
      .ram_waddr(buffer_ram_waddr),
      .ram_wdata(lnk_hport_rwd_msg.data)
  );

  // Store headers and line poison
  for (genvar line = 0; line < RWD_LINES; line++) begin : g_line
    logic first_write;
    logic second_write;

    assign first_write  = buffer_alloc_r[line];
    assign second_write = rwd_second_write_r && (rwd_mid_buffer_q == LINE_W'(line));

    always_ff @(posedge clk) begin
      if (first_write) begin
        buffer_header_q[line] <= rwd_header_r;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_poison_q[line] <= 1'b0;
      end else if (first_write || second_write) begin
        buffer_poison_q[line] <= lnk_hport_rwd_msg.poison || (second_write && buffer_poison_q[line]);
      end
    end
  end

  // Note the slot of each granted line for the copy
  always_comb begin
    move_pending_set = '0;
    move_slot_next   = move_slot_q;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (rwd_queue_pop[pipe] && !reset_active) begin
        move_pending_set[rwd_queue_line[pipe]] = 1'b1;
        move_slot_next[rwd_queue_line[pipe]]   = dbuf_hport_slot[pipe];
      end
    end
  end

  for (genvar line = 0; line < RWD_LINES; line++) begin : g_move_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        move_slot_q[line] <= '0;
      end else if (move_pending_set[line]) begin
        move_slot_q[line] <= move_slot_next[line];
      end
    end
  end

  // Pick the next line to copy, taking a line granted in this cycle at once
  assign move_pick_in = move_pending_q | move_pending_set;

  slv_ffs #(
      .N(RWD_LINES)
  ) u_move_ffs (
      .ffs_in    (move_pick_in),
      .ffs_valid (move_pick_valid),
      .ffs_idx   (move_pick_idx),
      .ffs_onehot(move_pick_onehot)
  );

  assign mover_write_m = mover_active_m && dbuf_hport_wr_ready;
  assign mover_done_m = mover_write_m && mover_beat_m;
  assign mover_load = move_pick_valid && (!mover_active_m || mover_done_m);
  assign mover_active_enable = mover_load || mover_done_m;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pending_q <= '0;
    end else if (mover_load || (move_pending_set != '0)) begin
      move_pending_q <= move_pick_in & ~(mover_load ? move_pick_onehot : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mover_active_m <= 1'b0;
    end else if (mover_active_enable) begin
      mover_active_m <= mover_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mover_buffer_m <= '0;
    end else if (mover_load) begin
      mover_buffer_m <= move_pick_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mover_beat_m <= 1'b0;
    end else if (mover_load || mover_write_m) begin
      mover_beat_m <= !mover_load && !mover_beat_m;
    end
  end

  // Read each beat a cycle ahead, beat 0 at the load and beat 1 as beat 0 is taken
  // The RAM output holds while the data buffer stalls. A granted line is complete and stays
  // allocated until its copy ends, so no read meets a write of the same word.
  assign buffer_ram_ren = mover_load || (mover_write_m && !mover_beat_m);
  assign buffer_ram_raddr = mover_load ? {move_pick_idx, 1'b0} : {mover_buffer_m, 1'b1};

  // Copy the line into its slot, beat 0 then beat 1
  assign hport_dbuf_wr_valid = mover_active_m;
  assign hport_dbuf_wr.slot = move_slot_q[mover_buffer_m];
  assign hport_dbuf_wr.beat = mover_beat_m;
  assign hport_dbuf_wr.poison = buffer_poison_q[mover_buffer_m];
  assign hport_dbuf_wr.data = buffer_ram_rdata;

  // Release lines
  always_comb begin
    mover_done_onehot_m = '0;
    mover_done_onehot_m[mover_buffer_m] = mover_done_m;
  end

  assign buffer_free = mover_done_onehot_m | buffer_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_busy_q <= '0;
    end else if ((buffer_alloc_r != '0) || (buffer_free != '0)) begin
      buffer_busy_q <= (buffer_busy_q & ~buffer_free) | buffer_alloc_r;
    end
  end

  // Count freed lines
  always_comb begin
    line_free_count = '0;
    for (int unsigned line = 0; line < RWD_LINES; line++) begin
      line_free_count = line_free_count + LINE_COUNT_W'(buffer_free[line]);
    end
  end

  // Register the allocation for the line account, off the tag check path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwd_accept_c <= 1'b0;
    end else begin
      rwd_accept_c <= rwd_accept_r;
    end
  end

  // Track free lines that back no credit (spare) and credits waiting for a line (owed)
  assign line_reserve = RESERVE_W'(line_spare_q) - RESERVE_W'(line_owed_q)
      + RESERVE_W'(line_free_count) - RESERVE_W'(rwd_accept_c);

  always_comb begin
    if (!port_open) begin
      line_spare_next = SPARE_W'(RWD_SPARE_LINES);
      line_owed_next  = '0;
    end else if (line_reserve < 0) begin
      line_spare_next = '0;
      line_owed_next  = OWED_W'(-line_reserve);
    end else begin
      line_spare_next = SPARE_W'(line_reserve);
      line_owed_next  = '0;
    end
  end

  assign line_account_enable = !port_open || rwd_accept_c || (line_free_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_spare_q <= SPARE_W'(RWD_SPARE_LINES);
      line_owed_q  <= '0;
    end else if (line_account_enable) begin
      line_spare_q <= line_spare_next;
      line_owed_q  <= line_owed_next;
    end
  end

  // Return an RWD credit per allocation that finds a spare line, per line that pays an owed
  // credit and per dropped message
  assign rwd_free_count = RWD_FREE_W'(rwd_dup_done_r) + RWD_FREE_W'(rwd_accept_c)
      + RWD_FREE_W'(line_owed_q) - RWD_FREE_W'(line_owed_next);

  slv_hport_credit #(
      .CREDITS(RWD_CREDITS),
      .FREE_W (RWD_FREE_W)
  ) u_rwd_credit (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_open        (port_open),
      .port_open_next   (port_open_next),
      .msg_valid        (lnk_hport_rwd_valid),
      .msg_consume      (rwd_first_r),
      .msg_continue_next(rwd_mid_next),
      .free_count       (rwd_free_count),
      .credit_strobe    (hport_lnk_rwd_credit),
      .msg_ready        (rwd_ready),
      .overrun          (rwd_overrun_valid)
  );

  assign hport_lnk_rwd_ready = rwd_ready;

  // Report an empty ingress for the end of a port reset
  always_comb begin
    ingress_idle = (buffer_busy_q == '0);
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      ingress_idle = ingress_idle && !req_queue_valid[pipe] && !rwd_queue_valid[pipe];
    end
  end

endmodule
