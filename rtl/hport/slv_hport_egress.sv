// Host port responses

module slv_hport_egress
  import slv_pkg::*;
#(
    parameter int unsigned NUM_PIPES        = 2,
    parameter int unsigned LINK_CREDITS_MAX = 16,
    parameter int unsigned ORDER_COUNT_W    = 3
) (
    input logic clk,
    input logic rst_n,

    input logic reset_active,
    input logic reset_active_next,

    // Link block, device to host
    output logic     hport_lnk_ndr_valid,
    input  logic     lnk_hport_ndr_ready,
    output ndr_msg_t hport_lnk_ndr_msg,
    input  logic     ndr_credit_return,
    output logic     hport_lnk_drs_valid,
    input  logic     lnk_hport_drs_ready,
    output drs_msg_t hport_lnk_drs_msg,
    input  logic     drs_credit_return,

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

    // Responses inside the port, for the order of BISNP
    output logic [ORDER_COUNT_W-1:0] ndr_inside_next,
    output logic                     ndr_handover,
    output logic [ORDER_COUNT_W-1:0] drs_inside_next,
    output logic                     drs_handover,

    output logic egress_idle
);

  localparam int unsigned LINK_COUNT_W = $clog2(LINK_CREDITS_MAX + 1);

  // Lines taken ahead of their reads, and beats held besides the output register
  localparam int unsigned DRS_LINES = 2;
  localparam int unsigned DRS_SPARE_BEATS = 2;
  localparam int unsigned DRS_LINE_COUNT_W = $clog2(DRS_LINES + 1);
  localparam int unsigned DRS_SPARE_COUNT_W = $clog2(DRS_SPARE_BEATS + 1);
  localparam int unsigned DRS_BEAT_COUNT_W = 3;

  // A read is issued only when its beat has a place for certain on arrival
  localparam logic [DRS_BEAT_COUNT_W-1:0] DRS_BEAT_PLACES = DRS_BEAT_COUNT_W'(DRS_SPARE_BEATS + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             poison;
    logic             last;
  } beat_info_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic              poison;
    logic              last;
    logic [BEAT_W-1:0] data;
  } drs_beat_t;

  logic flush;

  // The bound checker reads the credit counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINK_COUNT_W-1:0] ndr_credit_count;
  logic [LINK_COUNT_W-1:0] drs_credit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // NDR
  logic ndr_credit_available;
  logic [NUM_PIPES-1:0] ndr_take;
  logic [NUM_PIPES-1:0] ndr_hold_valid_h;
  logic [NUM_PIPES-1:0] ndr_hold_valid_next;
  logic [NUM_PIPES-1:0] ndr_hold_enable;
  ndr_ready_t [NUM_PIPES-1:0] ndr_hold_h;
  logic [NUM_PIPES-1:0] ndr_hold_remain;
  logic [NUM_PIPES-1:0] ndr_pick;
  logic [NUM_PIPES-1:0] ndr_pop;
  logic ndr_pick_valid;
  ndr_ready_t ndr_pick_msg;
  logic ndr_move;
  logic ndr_transfer_o;
  logic ndr_out_free;
  logic ndr_out_load;
  logic ndr_out_valid_o;
  logic ndr_out_valid_next;
  ndr_msg_t ndr_out_o;
  logic ndr_skid_load;
  logic ndr_skid_valid_o;
  logic ndr_skid_valid_next;
  ndr_ready_t ndr_skid_o;
  ndr_ready_t ndr_out_source;

  // DRS
  logic drs_credit_available;
  logic drs_take;
  logic drs_line_valid;
  logic drs_line_room;
  drs_ready_t drs_line_head;
  logic [DRS_LINE_COUNT_W-1:0] drs_line_count;
  logic drs_line_pop;
  logic drs_read_beat_q;
  logic drs_source_valid;
  drs_ready_t drs_source;
  logic drs_source_beat;
  logic drs_read_free;
  logic drs_read_grant_i;
  logic [DRS_BEAT_COUNT_W-1:0] drs_beats_committed;
  logic drs_beat_room;
  logic drs_issue;
  logic drs_read_valid_i;
  dbuf_read_t drs_read_i;
  beat_info_t drs_read_info_i;
  logic drs_return_valid_d;
  beat_info_t drs_return_info_d;
  logic drs_arrive_d;
  drs_beat_t drs_arrive_beat_d;
  logic drs_spare_valid;
  logic drs_spare_push;
  logic drs_spare_pop;
  drs_beat_t drs_spare_head;
  logic [DRS_SPARE_COUNT_W-1:0] drs_spare_count;
  logic drs_candidate_valid;
  drs_beat_t drs_candidate;
  logic drs_out_free;
  logic drs_out_load;
  logic drs_out_valid_o;
  logic drs_out_valid_enable;
  drs_msg_t drs_out_o;
  logic drs_transfer_o;
  logic drs_credit_spend;
  logic [ORDER_COUNT_W-1:0] drs_inside_q;

  // Room follows from the beat count, as the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic drs_spare_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drop every response held for the link as a port reset starts
  assign flush = reset_active || reset_active_next;

  // NDR credits from the link block
  slv_credit_tx #(
      .MAX_CREDITS(LINK_CREDITS_MAX)
  ) u_ndr_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_init     (reset_active),
      .crd_return   (ndr_credit_return),
      .crd_consume  (ndr_move),
      .crd_available(ndr_credit_available),
      .crd_count    (ndr_credit_count)
  );

  // Take each pipeline's NDR into its own register, or drop it during a port reset
  assign ndr_take = trk_hport_ndr_valid & (reset_active ? '1 : (~ndr_hold_valid_h | ndr_pop));
  assign hport_trk_ndr_take = ndr_take;

  assign ndr_hold_remain = ndr_hold_valid_h & ~ndr_pop;
  assign ndr_hold_valid_next = flush ? '0 : (ndr_hold_remain | ndr_take);
  assign ndr_hold_enable = {NUM_PIPES{flush}} | ndr_take | ndr_pop;

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_ndr_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ndr_hold_valid_h[pipe] <= 1'b0;
      end else if (ndr_hold_enable[pipe]) begin
        ndr_hold_valid_h[pipe] <= ndr_hold_valid_next[pipe];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ndr_hold_h[pipe] <= '0;
      end else if (ndr_take[pipe]) begin
        ndr_hold_h[pipe] <= trk_hport_ndr[pipe];
      end
    end
  end

  // Send the older of the two held NDRs first, so NDRs leave in the order they were taken
  if (NUM_PIPES > 1) begin : g_ndr_age
    logic first_q;
    logic first_next;
    logic tie_next_q;

    always_comb begin
      if (ndr_hold_remain[0] && ndr_hold_remain[1]) begin
        first_next = first_q;
      end else if (ndr_hold_remain[0]) begin
        first_next = 1'b0;
      end else if (ndr_hold_remain[1]) begin
        first_next = 1'b1;
      end else begin
        first_next = tie_next_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_q <= 1'b0;
      end else begin
        first_q <= first_next;
      end
    end

    // Alternate pipelines between NDRs taken in one cycle
    logic ndr_tie;

    assign ndr_tie = (ndr_take == '1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tie_next_q <= 1'b0;
      end else if (ndr_tie) begin
        tie_next_q <= !tie_next_q;
      end
    end

    assign ndr_pick[0] = ndr_hold_valid_h[0] && (!ndr_hold_valid_h[1] || !first_q);
    assign ndr_pick[1] = ndr_hold_valid_h[1] && (!ndr_hold_valid_h[0] || first_q);
  end else begin : g_ndr_single
    assign ndr_pick = ndr_hold_valid_h;
  end

  assign ndr_pick_valid = (ndr_hold_valid_h != '0);

  always_comb begin
    ndr_pick_msg = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (ndr_pick[pipe]) ndr_pick_msg = ndr_hold_h[pipe];
    end
  end

  // Move the pick on while the skid register is free, so the link's ready never reaches a take.
  // An NDR moved as a port reset starts is dropped with the output.
  assign ndr_move = !reset_active && ndr_pick_valid && ndr_credit_available && !ndr_skid_valid_o;
  assign ndr_pop = ndr_move ? ndr_pick : '0;

  // Output register with a skid register behind it
  assign ndr_transfer_o = ndr_out_valid_o && lnk_hport_ndr_ready;
  assign ndr_out_free = !ndr_out_valid_o || ndr_transfer_o;
  assign ndr_out_load = !flush && ndr_out_free && (ndr_skid_valid_o || ndr_move);
  assign ndr_skid_load = !flush && ndr_move && !ndr_out_free;
  assign ndr_out_source = ndr_skid_valid_o ? ndr_skid_o : ndr_pick_msg;

  assign ndr_out_valid_next = !flush && (ndr_out_load || (ndr_out_valid_o && !ndr_transfer_o));
  assign ndr_skid_valid_next = !flush && (ndr_skid_load || (ndr_skid_valid_o && !ndr_out_free));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_out_valid_o  <= 1'b0;
      ndr_skid_valid_o <= 1'b0;
    end else begin
      ndr_out_valid_o  <= ndr_out_valid_next;
      ndr_skid_valid_o <= ndr_skid_valid_next;
    end
  end

  // Stamp the load class as the NDR enters the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_out_o <= '0;
    end else if (ndr_out_load) begin
      ndr_out_o.tag <= ndr_out_source.tag;
      ndr_out_o.status <= ndr_out_source.status;
      ndr_out_o.load_class <= qos_hport_load_class;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_skid_o <= '0;
    end else if (ndr_skid_load) begin
      ndr_skid_o <= ndr_pick_msg;
    end
  end

  assign hport_lnk_ndr_valid = ndr_out_valid_o;
  assign hport_lnk_ndr_msg = ndr_out_o;

  assign ndr_tag_clear_valid = ndr_transfer_o;
  assign ndr_tag_clear = ndr_out_o.tag;

  // Count NDRs inside the port
  always_comb begin
    ndr_inside_next = ORDER_COUNT_W'(ndr_out_valid_next) + ORDER_COUNT_W'(ndr_skid_valid_next);
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      ndr_inside_next += ORDER_COUNT_W'(ndr_hold_valid_next[pipe]);
    end
  end

  assign ndr_handover = ndr_transfer_o;

  // DRS credits from the link block
  slv_credit_tx #(
      .MAX_CREDITS(LINK_CREDITS_MAX)
  ) u_drs_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_init     (reset_active),
      .crd_return   (drs_credit_return),
      .crd_consume  (drs_credit_spend),
      .crd_available(drs_credit_available),
      .crd_count    (drs_credit_count)
  );

  // Take a ready line whenever the line queue has room, credit or not
  assign drs_take = dbuf_hport_drs_valid && drs_line_room;
  assign hport_dbuf_drs_take = drs_take;

  slv_fifo #(
      .WIDTH($bits(drs_ready_t)),
      .DEPTH(DRS_LINES)
  ) u_drs_lines (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (drs_take),
      .in_ready  (drs_line_room),
      .in_data   (dbuf_hport_drs),
      .out_valid (drs_line_valid),
      .out_ready (drs_line_pop),
      .out_data  (drs_line_head),
      .fifo_count(drs_line_count)
  );

  // Read the head line's beats in turn, starting a line just taken at once
  assign drs_source_valid = drs_line_valid || drs_take;
  assign drs_source = drs_line_valid ? drs_line_head : dbuf_hport_drs;
  assign drs_source_beat = drs_line_valid && drs_read_beat_q;

  // Count beats read or held, against the places left when each arrives
  assign drs_beats_committed = DRS_BEAT_COUNT_W'(drs_out_valid_o)
      + DRS_BEAT_COUNT_W'(drs_spare_count) + DRS_BEAT_COUNT_W'(drs_read_valid_i)
      + DRS_BEAT_COUNT_W'(drs_return_valid_d);
  assign drs_beat_room = flush
      || (drs_beats_committed < (DRS_BEAT_PLACES + DRS_BEAT_COUNT_W'(drs_transfer_o)));

  // Spend the line's credit on its beat 0 read, so no beat waits for a credit after its read
  assign drs_read_grant_i = drs_read_valid_i && dbuf_hport_rd_ready;
  assign drs_read_free = !drs_read_valid_i || dbuf_hport_rd_ready;
  assign drs_issue = drs_read_free && drs_source_valid && drs_beat_room
      && (flush || drs_source_beat || drs_credit_available);
  assign drs_credit_spend = drs_issue && !drs_source_beat && !flush;
  assign drs_line_pop = drs_issue && drs_source_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_read_beat_q <= 1'b0;
    end else if (drs_issue) begin
      drs_read_beat_q <= !drs_source_beat;
    end
  end

  // Register each beat read, so no pick reaches a bank arbiter in its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_read_valid_i <= 1'b0;
    end else if (drs_issue || drs_read_grant_i) begin
      drs_read_valid_i <= drs_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_read_i      <= '0;
      drs_read_info_i <= '0;
    end else if (drs_issue) begin
      drs_read_i.slot         <= drs_source.slot;
      drs_read_i.beat         <= drs_source_beat;
      drs_read_i.release_slot <= drs_source_beat;
      drs_read_info_i.tag     <= drs_source.tag;
      drs_read_info_i.poison  <= drs_source.poison;
      drs_read_info_i.last    <= drs_source_beat;
    end
  end

  assign hport_dbuf_rd_valid = drs_read_valid_i;
  assign hport_dbuf_rd = drs_read_i;

  // Follow each granted read to its data in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_return_valid_d <= 1'b0;
    end else begin
      drs_return_valid_d <= drs_read_grant_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_return_info_d <= '0;
    end else if (drs_read_grant_i) begin
      drs_return_info_d <= drs_read_info_i;
    end
  end

  // Form the arriving beat, dropping data during a port reset
  assign drs_arrive_d = dbuf_hport_rdata_valid && !flush;
  assign drs_arrive_beat_d.tag = drs_return_info_d.tag;
  assign drs_arrive_beat_d.poison = drs_return_info_d.poison || dbuf_hport_rdata.poison;
  assign drs_arrive_beat_d.last = drs_return_info_d.last;
  assign drs_arrive_beat_d.data = dbuf_hport_rdata.data;

  // Feed the output register from the spare beats first, then from the arriving beat
  assign drs_candidate_valid = drs_spare_valid || drs_arrive_d;
  assign drs_candidate = drs_spare_valid ? drs_spare_head : drs_arrive_beat_d;

  assign drs_transfer_o = drs_out_valid_o && lnk_hport_drs_ready;
  assign drs_out_free = !drs_out_valid_o || drs_transfer_o;
  assign drs_out_load = !flush && drs_out_free && drs_candidate_valid;

  assign drs_spare_push = drs_arrive_d && (drs_spare_valid || !drs_out_load);
  assign drs_spare_pop = drs_spare_valid && (flush || drs_out_load);

  slv_fifo #(
      .WIDTH($bits(drs_beat_t)),
      .DEPTH(DRS_SPARE_BEATS)
  ) u_drs_spare (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (drs_spare_push),
      .in_ready  (drs_spare_room),
      .in_data   (drs_arrive_beat_d),
      .out_valid (drs_spare_valid),
      .out_ready (drs_spare_pop),
      .out_data  (drs_spare_head),
      .fifo_count(drs_spare_count)
  );

  assign drs_out_valid_enable = flush || drs_out_load || drs_transfer_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_out_valid_o <= 1'b0;
    end else if (drs_out_valid_enable) begin
      drs_out_valid_o <= drs_out_load;
    end
  end

  // Stamp the load class as the beat enters the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_out_o <= '0;
    end else if (drs_out_load) begin
      drs_out_o.tag <= drs_candidate.tag;
      drs_out_o.poison <= drs_candidate.poison;
      drs_out_o.last <= drs_candidate.last;
      drs_out_o.load_class <= qos_hport_load_class;
      drs_out_o.data <= drs_candidate.data;
    end
  end

  assign hport_lnk_drs_valid = drs_out_valid_o;
  assign hport_lnk_drs_msg = drs_out_o;

  assign drs_tag_clear_valid = drs_transfer_o && drs_out_o.last;
  assign drs_tag_clear = drs_out_o.tag;

  // Count lines taken and not yet sent to their last beat
  assign drs_handover = drs_transfer_o && drs_out_o.last;
  assign drs_inside_next = flush ? '0
      : (drs_inside_q + ORDER_COUNT_W'(drs_take) - ORDER_COUNT_W'(drs_handover));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_inside_q <= '0;
    end else begin
      drs_inside_q <= drs_inside_next;
    end
  end

  assign egress_idle = (ndr_hold_valid_h == '0) && !ndr_out_valid_o && !ndr_skid_valid_o
      && (drs_line_count == '0) && !drs_read_valid_i && !drs_return_valid_d
      && (drs_spare_count == '0) && !drs_out_valid_o;

endmodule
