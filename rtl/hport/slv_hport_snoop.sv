// Host port back-invalidation

module slv_hport_snoop
  import slv_pkg::*;
#(
    parameter  int unsigned NUM_PIPES        = 2,
    parameter  int unsigned LINK_CREDITS_MAX = 16,
    parameter  int unsigned ORDER_COUNT_W    = 3,
    localparam int unsigned PIPE_IDX_W       = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Port state
    input logic port_open,
    input logic port_open_next,
    input logic reset_active,
    input logic reset_active_next,

    // Link block
    input  logic       lnk_hport_birsp_valid,
    output logic       hport_lnk_birsp_ready,
    input  birsp_msg_t lnk_hport_birsp_msg,
    output logic       hport_lnk_birsp_credit,
    output logic       hport_lnk_bisnp_valid,
    input  logic       lnk_hport_bisnp_ready,
    output bisnp_msg_t hport_lnk_bisnp_msg,
    input  logic       bisnp_credit_return,

    // Snoop filter, one offer per pipeline
    input  logic       [NUM_PIPES-1:0] sf_hport_bisnp_valid,
    input  bisnp_msg_t [NUM_PIPES-1:0] sf_hport_bisnp,
    output logic       [NUM_PIPES-1:0] hport_sf_bisnp_take,
    output logic                       hport_sf_birsp_valid,
    output logic       [    TAG_W-1:0] hport_sf_birsp_tag,

    // Responses still inside the port, for the order of BISNP behind them
    input logic [ORDER_COUNT_W-1:0] ndr_inside_next,
    input logic                     ndr_handover,
    input logic [ORDER_COUNT_W-1:0] drs_inside_next,
    input logic                     drs_handover,

    // Protocol errors
    output logic birsp_overrun_valid,
    output logic birsp_bad_valid,

    output logic snoop_idle
);

  localparam int unsigned BISNP_TAGS = 1 << BI_IDX_W;
  localparam int unsigned LINK_COUNT_W = $clog2(LINK_CREDITS_MAX + 1);

  logic bisnp_credit_available;

  // The bound checker reads the credit count, and the grant is used one-hot
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINK_COUNT_W-1:0] bisnp_credit_count;
  logic [PIPE_IDX_W-1:0] hold_grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  logic flush;
  logic [NUM_PIPES-1:0] bisnp_take;
  logic [NUM_PIPES-1:0] hold_valid_h;
  logic [NUM_PIPES-1:0] hold_valid_enable;
  bisnp_msg_t [NUM_PIPES-1:0] hold_h;
  logic [NUM_PIPES-1:0][ORDER_COUNT_W-1:0] hold_ndr_ahead_h;
  logic [NUM_PIPES-1:0][ORDER_COUNT_W-1:0] hold_drs_ahead_h;
  logic [NUM_PIPES-1:0] hold_clear;
  logic [NUM_PIPES-1:0] hold_grant;
  logic [NUM_PIPES-1:0] hold_pop;
  logic hold_grant_valid;
  bisnp_msg_t hold_pick;

  logic bisnp_move;
  logic out_valid_o;
  logic out_free;
  logic out_load;
  logic out_valid_enable;
  bisnp_msg_t out_o;
  logic skid_valid_o;
  logic skid_load;
  logic skid_valid_enable;
  bisnp_msg_t skid_o;
  logic bisnp_transfer_o;

  logic birsp_ready;
  logic birsp_transfer_r;
  logic birsp_known_r;
  logic birsp_good_r;
  logic birsp_valid_b;
  logic [TAG_W-1:0] birsp_tag_b;

  logic [BISNP_TAGS-1:0] pending_q;
  logic [BISNP_TAGS-1:0] pending_set;
  logic [BISNP_TAGS-1:0] pending_clear;
  logic walker_valid;
  logic [BI_IDX_W-1:0] walker_idx;
  logic [BISNP_TAGS-1:0] walker_onehot;
  logic walker_ack;

  // Drop everything queued for the link as a port reset starts
  assign flush = reset_active || reset_active_next;

  // BISNP credits from the link block
  slv_credit_tx #(
      .MAX_CREDITS(LINK_CREDITS_MAX)
  ) u_bisnp_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_init     (reset_active),
      .crd_return   (bisnp_credit_return),
      .crd_consume  (bisnp_move),
      .crd_available(bisnp_credit_available),
      .crd_count    (bisnp_credit_count)
  );

  // Take each pipeline's offer into its own register, or for the host during a port reset
  assign bisnp_take = sf_hport_bisnp_valid & (reset_active ? '1 : (~hold_valid_h | hold_pop));
  assign hport_sf_bisnp_take = bisnp_take;

  // Hold each snoop behind the responses taken before it
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_hold
    assign hold_clear[pipe] = hold_valid_h[pipe] && (hold_ndr_ahead_h[pipe] == '0)
        && (hold_drs_ahead_h[pipe] == '0);
    assign hold_valid_enable[pipe] = flush || bisnp_take[pipe] || hold_pop[pipe];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_h[pipe] <= 1'b0;
      end else if (hold_valid_enable[pipe]) begin
        hold_valid_h[pipe] <= !flush && bisnp_take[pipe];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_h[pipe] <= '0;
      end else if (bisnp_take[pipe]) begin
        hold_h[pipe] <= sf_hport_bisnp[pipe];
      end
    end

    // Count the responses ahead, which leave in the order they were taken
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_ndr_ahead_h[pipe] <= '0;
        hold_drs_ahead_h[pipe] <= '0;
      end else if (bisnp_take[pipe]) begin
        hold_ndr_ahead_h[pipe] <= ndr_inside_next;
        hold_drs_ahead_h[pipe] <= drs_inside_next;
      end else begin
        if (ndr_handover && (hold_ndr_ahead_h[pipe] != '0)) begin
          hold_ndr_ahead_h[pipe] <= hold_ndr_ahead_h[pipe] - 1'b1;
        end
        if (drs_handover && (hold_drs_ahead_h[pipe] != '0)) begin
          hold_drs_ahead_h[pipe] <= hold_drs_ahead_h[pipe] - 1'b1;
        end
      end
    end
  end

  // Alternate pipelines among the snoops that are clear to go
  slv_rr_arb #(
      .N(NUM_PIPES)
  ) u_hold_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (hold_clear),
      .arb_advance    (bisnp_move),
      .arb_grant      (hold_grant),
      .arb_grant_idx  (hold_grant_idx),
      .arb_grant_valid(hold_grant_valid)
  );

  // Move the winner on while the skid register is free, so the link's ready never reaches a take.
  // A snoop moved as a port reset starts is dropped with the output and answered by the walker.
  assign bisnp_move = !reset_active && hold_grant_valid && bisnp_credit_available && !skid_valid_o;
  assign hold_pop   = bisnp_move ? hold_grant : '0;

  always_comb begin
    hold_pick = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (hold_grant[pipe]) hold_pick = hold_h[pipe];
    end
  end

  // Output register with a skid register behind it
  assign bisnp_transfer_o = out_valid_o && lnk_hport_bisnp_ready;
  assign out_free = !out_valid_o || bisnp_transfer_o;
  assign out_load = !flush && out_free && (skid_valid_o || bisnp_move);
  assign skid_load = !flush && bisnp_move && !out_free;
  assign out_valid_enable = flush || out_load || bisnp_transfer_o;
  assign skid_valid_enable = flush || skid_load || (skid_valid_o && out_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o  <= 1'b0;
      skid_valid_o <= 1'b0;
    end else begin
      if (out_valid_enable) out_valid_o <= out_load;
      if (skid_valid_enable) skid_valid_o <= skid_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_o <= '0;
    end else if (out_load) begin
      out_o <= skid_valid_o ? skid_o : hold_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_o <= '0;
    end else if (skid_load) begin
      skid_o <= hold_pick;
    end
  end

  assign hport_lnk_bisnp_valid = out_valid_o;
  assign hport_lnk_bisnp_msg   = out_o;

  // BIRSP credits, returned as each response is taken
  slv_hport_credit #(
      .CREDITS(BIRSP_CREDITS),
      .FREE_W (1)
  ) u_birsp_credit (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_open        (port_open),
      .port_open_next   (port_open_next),
      .msg_valid        (lnk_hport_birsp_valid),
      .msg_consume      (birsp_transfer_r),
      .msg_continue_next(1'b0),
      .free_count       (birsp_transfer_r),
      .credit_strobe    (hport_lnk_birsp_credit),
      .msg_ready        (birsp_ready),
      .overrun          (birsp_overrun_valid)
  );

  assign hport_lnk_birsp_ready = birsp_ready;
  assign birsp_transfer_r = lnk_hport_birsp_valid && birsp_ready;

  // Check the response against the snoops sent
  assign birsp_known_r = (lnk_hport_birsp_msg.tag[TAG_W-1:BI_IDX_W] == '0)
      && pending_q[lnk_hport_birsp_msg.tag[BI_IDX_W-1:0]];
  assign birsp_good_r = birsp_transfer_r && birsp_known_r && (lnk_hport_birsp_msg.opcode == BIRSP_BIACK);
  assign birsp_bad_valid = birsp_transfer_r && !birsp_good_r;

  // Answer pending snoops during a port reset, lowest tag first
  slv_ffs #(
      .N(BISNP_TAGS)
  ) u_walker_ffs (
      .ffs_in    (pending_q),
      .ffs_valid (walker_valid),
      .ffs_idx   (walker_idx),
      .ffs_onehot(walker_onehot)
  );

  assign walker_ack = reset_active && walker_valid;

  always_comb begin
    pending_set = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      pending_set[sf_hport_bisnp[pipe].tag[BI_IDX_W-1:0]] |= bisnp_take[pipe];
    end
    pending_clear = walker_ack ? walker_onehot : '0;
    pending_clear[lnk_hport_birsp_msg.tag[BI_IDX_W-1:0]] |= birsp_good_r;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if ((bisnp_take != '0) || walker_ack || birsp_good_r) begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
    end
  end

  // Register the response to the snoop filter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      birsp_valid_b <= 1'b0;
    end else begin
      birsp_valid_b <= birsp_good_r || walker_ack;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      birsp_tag_b <= '0;
    end else if (birsp_good_r || walker_ack) begin
      birsp_tag_b <= birsp_good_r ? lnk_hport_birsp_msg.tag : TAG_W'(walker_idx);
    end
  end

  assign hport_sf_birsp_valid = birsp_valid_b;
  assign hport_sf_birsp_tag = birsp_tag_b;

  assign snoop_idle = (pending_q == '0) && (hold_valid_h == '0) && !out_valid_o && !skid_valid_o;

endmodule
