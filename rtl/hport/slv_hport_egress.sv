// Host port responses

module slv_hport_egress
  import slv_pkg::*;
#(
    parameter int unsigned NUM_PIPES        = 2,
    parameter int unsigned LINK_CREDITS_MAX = 16
) (
    input logic clk,
    input logic rst_n,

    input logic reset_active,
    input logic reset_active_next,

    // Link block, device to host
    output logic     hport_lnk_ndr_valid,
    input  logic     lnk_hport_ndr_ready,
    output ndr_msg_t hport_lnk_ndr_msg,
    input  logic     lnk_hport_ndr_credit,
    output logic     hport_lnk_drs_valid,
    input  logic     lnk_hport_drs_ready,
    output drs_msg_t hport_lnk_drs_msg,
    input  logic     lnk_hport_drs_credit,

    // Completions
    input  logic       [NUM_PIPES-1:0] trk_hport_ndr_valid,
    input  ndr_ready_t [NUM_PIPES-1:0] trk_hport_ndr,
    output logic       [NUM_PIPES-1:0] hport_trk_ndr_take,

    // Read data return
    input  logic        dbuf_hport_drs_valid,
    input  drs_ready_t  dbuf_hport_drs,
    output logic        hport_dbuf_drs_take,
    output logic        hport_dbuf_rd_valid,
    output dbuf_read_t  hport_dbuf_rd,
    input  logic        dbuf_hport_rd_ready,
    input  logic        dbuf_hport_rdata_valid,
    input  dbuf_rdata_t dbuf_hport_rdata,

    input logic [LOAD_CLASS_W-1:0] qos_hport_load_class,

    // Tags answered
    output logic             ndr_tag_clear_valid,
    output logic [TAG_W-1:0] ndr_tag_clear,
    output logic             drs_tag_clear_valid,
    output logic [TAG_W-1:0] drs_tag_clear,

    output logic egress_idle
);

  localparam int unsigned LINK_COUNT_W = $clog2(LINK_CREDITS_MAX + 1);
  localparam int unsigned PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;

  logic ndr_credit_available;
  logic [NUM_PIPES-1:0] ndr_grant;

  // The bound checker reads the credit counts, and the grant is used one-hot
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINK_COUNT_W-1:0] ndr_credit_count;
  logic [LINK_COUNT_W-1:0] drs_credit_count;
  logic [PIPE_IDX_W-1:0] ndr_grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ndr_grant_valid;
  logic ndr_room;
  logic ndr_send;
  logic ndr_valid_q;
  logic ndr_valid_enable;
  ndr_msg_t ndr_msg_q;
  ndr_msg_t ndr_msg_next;
  logic ndr_transfer;

  logic drs_credit_available;
  logic drs_transfer;
  logic drs_room;
  logic drs_take_send;
  logic drs_take_drop;
  logic drs_take;
  logic drs_read;
  logic drs_busy_q;
  logic drs_busy_enable;
  logic drs_reading_q;
  logic drs_read_beat_q;
  logic drs_arrive_beat_q;
  logic drs_drop_q;
  logic drs_push;
  drs_ready_t drs_line_q;
  drs_msg_t drs_beat;
  logic drs_head_valid_q;
  logic drs_tail_valid_q;
  drs_msg_t drs_head_q;
  drs_msg_t drs_tail_q;
  logic drs_head_load;
  logic drs_tail_load;
  logic drs_buffer_enable;

  // NDR credits from the link block
  slv_credit_tx #(
      .MAX_CREDITS(LINK_CREDITS_MAX)
  ) u_ndr_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_init     (reset_active),
      .crd_return   (lnk_hport_ndr_credit),
      .crd_consume  (ndr_send),
      .crd_available(ndr_credit_available),
      .crd_count    (ndr_credit_count)
  );

  // Alternate pipelines when both offer
  slv_rr_arb #(
      .N(NUM_PIPES)
  ) u_ndr_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (trk_hport_ndr_valid),
      .arb_advance    (ndr_send),
      .arb_grant      (ndr_grant),
      .arb_grant_idx  (ndr_grant_idx),
      .arb_grant_valid(ndr_grant_valid)
  );

  assign ndr_transfer = ndr_valid_q && lnk_hport_ndr_ready;
  assign ndr_room = !ndr_valid_q || lnk_hport_ndr_ready;
  assign ndr_send = !reset_active_next && !reset_active && ndr_grant_valid && ndr_credit_available
      && ndr_room;

  // Drop every offered NDR during a port reset
  assign hport_trk_ndr_take = reset_active ? trk_hport_ndr_valid : (ndr_send ? ndr_grant : '0);

  // Register the NDR
  always_comb begin
    ndr_msg_next = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (ndr_grant[pipe]) begin
        ndr_msg_next.tag = trk_hport_ndr[pipe].tag;
        ndr_msg_next.status = trk_hport_ndr[pipe].status;
      end
    end
    ndr_msg_next.load_class = qos_hport_load_class;
  end

  // Clear the output as the port reset starts
  assign ndr_valid_enable = reset_active_next || ndr_send || ndr_transfer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_valid_q <= 1'b0;
    end else if (ndr_valid_enable) begin
      ndr_valid_q <= ndr_send;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_msg_q <= '0;
    end else if (ndr_send) begin
      ndr_msg_q <= ndr_msg_next;
    end
  end

  assign hport_lnk_ndr_valid = ndr_valid_q;
  assign hport_lnk_ndr_msg = ndr_msg_q;

  assign ndr_tag_clear_valid = ndr_transfer;
  assign ndr_tag_clear = ndr_msg_q.tag;

  // DRS credits from the link block
  slv_credit_tx #(
      .MAX_CREDITS(LINK_CREDITS_MAX)
  ) u_drs_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_init     (reset_active),
      .crd_return   (lnk_hport_drs_credit),
      .crd_consume  (drs_take_send),
      .crd_available(drs_credit_available),
      .crd_count    (drs_credit_count)
  );

  // Take a line only when the output buffer will hold both beats
  assign drs_transfer = drs_head_valid_q && lnk_hport_drs_ready;
  assign drs_room = !drs_tail_valid_q && (!drs_head_valid_q || lnk_hport_drs_ready);
  assign drs_take_send = !reset_active_next && !reset_active && dbuf_hport_drs_valid && !drs_busy_q
      && drs_credit_available && drs_room;
  assign drs_take_drop = reset_active && dbuf_hport_drs_valid && !drs_busy_q;
  assign drs_take = drs_take_send || drs_take_drop;
  assign hport_dbuf_drs_take = drs_take;

  // Read beat 0 in the take cycle, then beat 1 with release
  assign hport_dbuf_rd_valid = drs_take || (drs_busy_q && drs_reading_q);
  assign hport_dbuf_rd.slot = drs_take ? dbuf_hport_drs.slot : drs_line_q.slot;
  assign hport_dbuf_rd.beat = !drs_take && drs_read_beat_q;
  assign hport_dbuf_rd.release_slot = !drs_take && drs_read_beat_q;
  assign drs_read = hport_dbuf_rd_valid && dbuf_hport_rd_ready;

  // Hold the line being returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_line_q <= '0;
    end else if (drs_take) begin
      drs_line_q <= dbuf_hport_drs;
    end
  end

  assign drs_busy_enable = drs_take || (dbuf_hport_rdata_valid && drs_arrive_beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_busy_q <= 1'b0;
    end else if (drs_busy_enable) begin
      drs_busy_q <= drs_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_reading_q   <= 1'b0;
      drs_read_beat_q <= 1'b0;
    end else if (drs_take || drs_read) begin
      drs_reading_q   <= !(drs_read && drs_read_beat_q && !drs_take);
      drs_read_beat_q <= drs_read || (drs_read_beat_q && !drs_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_arrive_beat_q <= 1'b0;
    end else if (dbuf_hport_rdata_valid) begin
      drs_arrive_beat_q <= !drs_arrive_beat_q;
    end
  end

  // Drop the data of a line taken or caught by a port reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_drop_q <= 1'b0;
    end else if (drs_take || reset_active) begin
      drs_drop_q <= reset_active;
    end
  end

  // Queue arriving beats in the two-beat output buffer
  assign drs_push = dbuf_hport_rdata_valid && !drs_drop_q && !reset_active;

  assign drs_beat.tag = drs_line_q.tag;
  assign drs_beat.poison = drs_line_q.poison || dbuf_hport_rdata.poison;
  assign drs_beat.last = drs_arrive_beat_q;
  assign drs_beat.load_class = qos_hport_load_class;
  assign drs_beat.data = dbuf_hport_rdata.data;

  assign drs_head_load = drs_transfer ? (drs_tail_valid_q || drs_push)
      : (!drs_head_valid_q && drs_push);
  assign drs_tail_load = drs_push && drs_head_valid_q && (drs_tail_valid_q || !drs_transfer);
  assign drs_buffer_enable = reset_active_next || drs_transfer || drs_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_head_valid_q <= 1'b0;
      drs_tail_valid_q <= 1'b0;
    end else if (drs_buffer_enable) begin
      drs_head_valid_q <= !reset_active_next
          && (drs_head_load || (drs_head_valid_q && !drs_transfer));
      drs_tail_valid_q <= !reset_active_next
          && (drs_tail_load || (drs_tail_valid_q && !drs_transfer));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_head_q <= '0;
    end else if (drs_head_load) begin
      drs_head_q <= drs_tail_valid_q ? drs_tail_q : drs_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_tail_q <= '0;
    end else if (drs_tail_load) begin
      drs_tail_q <= drs_beat;
    end
  end

  assign hport_lnk_drs_valid = drs_head_valid_q;
  assign hport_lnk_drs_msg = drs_head_q;

  assign drs_tag_clear_valid = drs_transfer && drs_head_q.last;
  assign drs_tag_clear = drs_head_q.tag;

  assign egress_idle = !drs_busy_q;

endmodule
