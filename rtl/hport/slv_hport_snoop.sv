// Host port back-invalidation

module slv_hport_snoop
  import slv_pkg::*;
#(
    parameter int unsigned LINK_CREDITS_MAX = 16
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
    input  logic       lnk_hport_bisnp_credit,

    // Snoop filter
    input  logic                   sf_hport_bisnp_valid,
    input  bisnp_msg_t             sf_hport_bisnp,
    output logic                   hport_sf_bisnp_take,
    output logic                   hport_sf_birsp_valid,
    output logic       [TAG_W-1:0] hport_sf_birsp_tag,

    // Protocol errors
    output logic birsp_overrun_valid,
    output logic birsp_bad_valid,

    output logic snoop_idle
);

  localparam int unsigned BISNP_TAGS = 1 << BI_IDX_W;
  localparam int unsigned LINK_COUNT_W = $clog2(LINK_CREDITS_MAX + 1);

  logic bisnp_credit_available;

  // The bound checker reads the credit count
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINK_COUNT_W-1:0] bisnp_credit_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bisnp_room;
  logic bisnp_send;
  logic bisnp_take;
  logic bisnp_transfer;
  logic bisnp_valid_q;
  logic bisnp_valid_enable;
  bisnp_msg_t bisnp_msg_q;

  logic birsp_ready;
  logic birsp_transfer;
  logic birsp_known;
  logic birsp_good;
  logic birsp_valid_q;
  logic [TAG_W-1:0] birsp_tag_q;

  logic [BISNP_TAGS-1:0] pending_q;
  logic [BISNP_TAGS-1:0] pending_set;
  logic [BISNP_TAGS-1:0] pending_clear;
  logic walker_valid;
  logic [BI_IDX_W-1:0] walker_idx;
  logic [BISNP_TAGS-1:0] walker_onehot;
  logic walker_ack;

  // BISNP credits from the link block
  slv_credit_tx #(
      .MAX_CREDITS(LINK_CREDITS_MAX)
  ) u_bisnp_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_init     (reset_active),
      .crd_return   (lnk_hport_bisnp_credit),
      .crd_consume  (bisnp_send),
      .crd_available(bisnp_credit_available),
      .crd_count    (bisnp_credit_count)
  );

  // Pass a BISNP on, or take it for the host during a port reset
  assign bisnp_transfer = bisnp_valid_q && lnk_hport_bisnp_ready;
  assign bisnp_room = !bisnp_valid_q || lnk_hport_bisnp_ready;
  assign bisnp_send = !reset_active_next && !reset_active && sf_hport_bisnp_valid
      && bisnp_credit_available && bisnp_room;
  assign bisnp_take = bisnp_send || (reset_active && sf_hport_bisnp_valid);
  assign hport_sf_bisnp_take = bisnp_take;

  // Clear the output as the port reset starts
  assign bisnp_valid_enable = reset_active_next || bisnp_send || bisnp_transfer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bisnp_valid_q <= 1'b0;
    end else if (bisnp_valid_enable) begin
      bisnp_valid_q <= bisnp_send;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bisnp_msg_q <= '0;
    end else if (bisnp_send) begin
      bisnp_msg_q <= sf_hport_bisnp;
    end
  end

  assign hport_lnk_bisnp_valid = bisnp_valid_q;
  assign hport_lnk_bisnp_msg   = bisnp_msg_q;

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
      .msg_consume      (birsp_transfer),
      .msg_continue_next(1'b0),
      .free_count       (birsp_transfer),
      .credit_strobe    (hport_lnk_birsp_credit),
      .msg_ready        (birsp_ready),
      .overrun          (birsp_overrun_valid)
  );

  assign hport_lnk_birsp_ready = birsp_ready;
  assign birsp_transfer = lnk_hport_birsp_valid && birsp_ready;

  // Check the response against the snoops sent
  assign birsp_known = (lnk_hport_birsp_msg.tag[TAG_W-1:BI_IDX_W] == '0)
      && pending_q[lnk_hport_birsp_msg.tag[BI_IDX_W-1:0]];
  assign birsp_good = birsp_transfer && birsp_known && (lnk_hport_birsp_msg.opcode == BIRSP_BIACK);
  assign birsp_bad_valid = birsp_transfer && !birsp_good;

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
    pending_set[sf_hport_bisnp.tag[BI_IDX_W-1:0]] = bisnp_take;
    pending_clear = walker_ack ? walker_onehot : '0;
    pending_clear[lnk_hport_birsp_msg.tag[BI_IDX_W-1:0]] |= birsp_good;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (bisnp_take || walker_ack || birsp_good) begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
    end
  end

  // Register the response to the snoop filter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      birsp_valid_q <= 1'b0;
    end else begin
      birsp_valid_q <= birsp_good || walker_ack;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      birsp_tag_q <= '0;
    end else if (birsp_good || walker_ack) begin
      birsp_tag_q <= birsp_good ? lnk_hport_birsp_msg.tag : TAG_W'(walker_idx);
    end
  end

  assign hport_sf_birsp_valid = birsp_valid_q;
  assign hport_sf_birsp_tag = birsp_tag_q;

  assign snoop_idle = (pending_q == '0) && !bisnp_valid_q;

endmodule
