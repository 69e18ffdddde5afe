// Host port

module slv_hport
  import slv_pkg::*;
#(
    parameter int unsigned HOST_ID     = 0,
    parameter int unsigned NUM_PIPES   = 2,
    parameter int unsigned BLOCK_SHIFT = 28
) (
    input logic clk,
    input logic rst_n,

    // Link block, host to device
    input  logic       lnk_hport_req_valid,
    output logic       hport_lnk_req_ready,
    input  req_msg_t   lnk_hport_req_msg,
    output logic       hport_lnk_req_credit,
    input  logic       lnk_hport_rwd_valid,
    output logic       hport_lnk_rwd_ready,
    input  rwd_msg_t   lnk_hport_rwd_msg,
    output logic       hport_lnk_rwd_credit,
    input  logic       lnk_hport_birsp_valid,
    output logic       hport_lnk_birsp_ready,
    input  birsp_msg_t lnk_hport_birsp_msg,
    output logic       hport_lnk_birsp_credit,

    // Link block, device to host
    output logic       hport_lnk_ndr_valid,
    input  logic       lnk_hport_ndr_ready,
    output ndr_msg_t   hport_lnk_ndr_msg,
    input  logic       lnk_hport_ndr_credit,
    output logic       hport_lnk_drs_valid,
    input  logic       lnk_hport_drs_ready,
    output drs_msg_t   hport_lnk_drs_msg,
    input  logic       lnk_hport_drs_credit,
    output logic       hport_lnk_bisnp_valid,
    input  logic       lnk_hport_bisnp_ready,
    output bisnp_msg_t hport_lnk_bisnp_msg,
    input  logic       lnk_hport_bisnp_credit,

    // Port reset
    input  logic lnk_hport_reset_req,
    input  logic csr_hport_reset_req,
    output logic hport_reset_active,
    input  logic init_done,

    // Queue heads offered to the grant stage
    output logic      [NUM_PIPES-1:0] hport_qos_req_valid,
    output host_req_t [NUM_PIPES-1:0] hport_qos_req,
    input  logic      [NUM_PIPES-1:0] qos_hport_req_pop,
    output logic      [NUM_PIPES-1:0] hport_qos_rwd_valid,
    output host_req_t [NUM_PIPES-1:0] hport_qos_rwd,
    input  logic      [NUM_PIPES-1:0] qos_hport_rwd_pop,

    // Slot each grant takes, and the write data copy
    input  logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_hport_slot,
    output logic                                        hport_dbuf_wr_valid,
    output dbuf_write_t                                 hport_dbuf_wr,
    input  logic                                        dbuf_hport_wr_ready,

    // Read data return
    input  logic        dbuf_hport_drs_valid,
    input  drs_ready_t  dbuf_hport_drs,
    output logic        hport_dbuf_drs_take,
    output logic        hport_dbuf_rd_valid,
    output dbuf_read_t  hport_dbuf_rd,
    input  logic        dbuf_hport_rd_ready,
    input  logic        dbuf_hport_rdata_valid,
    input  dbuf_rdata_t dbuf_hport_rdata,

    // Completions
    input  logic       [NUM_PIPES-1:0] trk_hport_ndr_valid,
    input  ndr_ready_t [NUM_PIPES-1:0] trk_hport_ndr,
    output logic       [NUM_PIPES-1:0] hport_trk_ndr_take,

    // Back-invalidation, one BISNP offer per pipeline
    input  logic       [NUM_PIPES-1:0] sf_hport_bisnp_valid,
    input  bisnp_msg_t [NUM_PIPES-1:0] sf_hport_bisnp,
    output logic       [NUM_PIPES-1:0] hport_sf_bisnp_take,
    output logic                       hport_sf_birsp_valid,
    output logic       [    TAG_W-1:0] hport_sf_birsp_tag,

    // Drain status for port reset
    input logic trk_hport_busy,
    input logic dbuf_hport_busy,
    input logic sf_hport_busy,
    output logic hport_sf_host_busy,

    input logic [LOAD_CLASS_W-1:0] qos_hport_load_class,

    // Events and error records
    output logic          hport_csr_event_valid,
    output event_t        hport_csr_event,
    output logic          hport_ras_error_valid,
    output error_record_t hport_ras_error,

    // One pulse per protocol error, by kind
    output logic [PORT_ERROR_KINDS-1:0] hport_csr_error_pulse
);

  localparam int unsigned LINK_CREDITS_MAX = 16;

  // Lines of the RWD buffer, enough for one beat a cycle over an 8-cycle line turnaround
  localparam int unsigned RWD_LINES = 4;

  // Responses a BISNP can find ahead of it inside the port
  localparam int unsigned ORDER_COUNT_W = 3;

  // A grant reaches the tracker's busy flag within this many cycles
  localparam int unsigned GRANT_DRAIN_CYCLES = 8;
  localparam int unsigned GRANT_DRAIN_W = $clog2(GRANT_DRAIN_CYCLES + 1);

  // Protocol error sources
  localparam int unsigned SOURCE_REQ_DUP = 0;
  localparam int unsigned SOURCE_RWD_DUP = 1;
  localparam int unsigned SOURCE_REQ_OVERRUN = 2;
  localparam int unsigned SOURCE_RWD_OVERRUN = 3;
  localparam int unsigned SOURCE_BIRSP_OVERRUN = 4;
  localparam int unsigned SOURCE_BIRSP_BAD = 5;
  localparam int unsigned SOURCE_PORT_RESET = 6;
  localparam int unsigned SOURCES = 7;
  localparam int unsigned SOURCE_IDX_W = $clog2(SOURCES);

  // Event info layout
  localparam int unsigned INFO_CHANNEL_LSB = 8;
  localparam logic [1:0] CHANNEL_REQ = 2'd0;
  localparam logic [1:0] CHANNEL_RWD = 2'd1;
  localparam logic [1:0] CHANNEL_BIRSP = 2'd2;

  logic reset_request;
  logic reset_start;
  logic reset_active_q;
  logic reset_active_next;
  logic port_drained;
  logic init_done_q;
  logic port_open;
  logic port_open_next;
  logic grant_any;
  logic [GRANT_DRAIN_W-1:0] grant_drain_q;
  logic grant_drain_enable;

  logic ndr_credit_return_q;
  logic drs_credit_return_q;
  logic bisnp_credit_return_q;

  logic ingress_idle;
  logic egress_idle;
  logic snoop_idle;

  logic [ORDER_COUNT_W-1:0] ndr_inside_next;
  logic ndr_handover;
  logic [ORDER_COUNT_W-1:0] drs_inside_next;
  logic drs_handover;

  logic [NUM_TAGS-1:0] tag_outstanding_q;
  logic [NUM_TAGS-1:0] tag_set;
  logic [NUM_TAGS-1:0] tag_clear;
  logic tag_enable;
  logic req_tag_set_valid;
  logic [TAG_W-1:0] req_tag_set;
  logic rwd_tag_set_valid;
  logic [TAG_W-1:0] rwd_tag_set;
  logic ndr_tag_clear_valid;
  logic [TAG_W-1:0] ndr_tag_clear;
  logic drs_tag_clear_valid;
  logic [TAG_W-1:0] drs_tag_clear;

  logic req_dup_valid;
  logic rwd_dup_valid;
  logic req_overrun_valid;
  logic rwd_overrun_valid;
  logic birsp_overrun_valid;
  logic birsp_bad_valid;

  logic [SOURCES-1:0] source_detect_r;
  logic [SOURCES-1:0][TAG_W-1:0] source_tag_r;
  logic [SOURCES-1:0] source_pending_q;
  logic [SOURCES-1:0][TAG_W-1:0] source_tag_q;
  logic [1:0] reset_cause_q;
  logic [SOURCES-1:0] source_grant;
  logic [SOURCE_IDX_W-1:0] source_grant_idx;
  logic source_grant_valid;
  logic event_valid_e;
  event_t event_e;
  event_t event_next;
  logic error_valid_e;
  error_record_t error_e;
  error_record_t error_next;
  logic [PORT_ERROR_KINDS-1:0] error_pulse_e;

  // Port reset
  assign reset_request = lnk_hport_reset_req || csr_hport_reset_req;
  assign reset_start = reset_request && !reset_active_q;

  assign port_drained = !reset_request && !trk_hport_busy && !dbuf_hport_busy && !sf_hport_busy
      && (sf_hport_bisnp_valid == '0) && ingress_idle && egress_idle && snoop_idle
      && (grant_drain_q == '0);

  assign reset_active_next = reset_active_q ? !port_drained : reset_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_active_q <= 1'b0;
    end else begin
      reset_active_q <= reset_active_next;
    end
  end

  assign hport_reset_active = reset_active_q;

  // Count down after each grant, because a granted request is not yet in the tracker's busy flag
  assign grant_any = (qos_hport_req_pop != '0) || (qos_hport_rwd_pop != '0);
  assign grant_drain_enable = grant_any || (grant_drain_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_drain_q <= '0;
    end else if (grant_drain_enable) begin
      grant_drain_q <= grant_any ? GRANT_DRAIN_W'(GRANT_DRAIN_CYCLES) : grant_drain_q - 1'b1;
    end
  end

  // Keep the filter's reset pass back while a request of the host can still reach the filter
  assign hport_sf_host_busy = trk_hport_busy || (grant_drain_q != '0);

  // Open the port after initialisation and outside a port reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  assign port_open = !reset_active_q && init_done_q;
  assign port_open_next = !reset_active_next && init_done;

  // Requests and write data
  slv_hport_ingress #(
      .NUM_PIPES  (NUM_PIPES),
      .BLOCK_SHIFT(BLOCK_SHIFT),
      .RWD_LINES  (RWD_LINES)
  ) u_ingress (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_open           (port_open),
      .port_open_next      (port_open_next),
      .reset_active        (reset_active_q),
      .lnk_hport_req_valid (lnk_hport_req_valid),
      .hport_lnk_req_ready (hport_lnk_req_ready),
      .lnk_hport_req_msg   (lnk_hport_req_msg),
      .hport_lnk_req_credit(hport_lnk_req_credit),
      .lnk_hport_rwd_valid (lnk_hport_rwd_valid),
      .hport_lnk_rwd_ready (hport_lnk_rwd_ready),
      .lnk_hport_rwd_msg   (lnk_hport_rwd_msg),
      .hport_lnk_rwd_credit(hport_lnk_rwd_credit),
      .tag_outstanding     (tag_outstanding_q),
      .req_tag_set_valid   (req_tag_set_valid),
      .req_tag_set         (req_tag_set),
      .rwd_tag_set_valid   (rwd_tag_set_valid),
      .rwd_tag_set         (rwd_tag_set),
      .hport_qos_req_valid (hport_qos_req_valid),
      .hport_qos_req       (hport_qos_req),
      .qos_hport_req_pop   (qos_hport_req_pop),
      .hport_qos_rwd_valid (hport_qos_rwd_valid),
      .hport_qos_rwd       (hport_qos_rwd),
      .qos_hport_rwd_pop   (qos_hport_rwd_pop),
      .dbuf_hport_slot     (dbuf_hport_slot),
      .hport_dbuf_wr_valid (hport_dbuf_wr_valid),
      .hport_dbuf_wr       (hport_dbuf_wr),
      .dbuf_hport_wr_ready (dbuf_hport_wr_ready),
      .req_dup_valid       (req_dup_valid),
      .rwd_dup_valid       (rwd_dup_valid),
      .req_overrun_valid   (req_overrun_valid),
      .rwd_overrun_valid   (rwd_overrun_valid),
      .ingress_idle        (ingress_idle)
  );

  // Register the link's credit strobes for the egress and snoop counters
  // The link block must not grant these credits before the cycle after the port's first REQ credit
  // strobe. A strobe that arrives earlier, while the reset synchronizer can still hold this block
  // in reset or a port reset clears the counters, may be lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_credit_return_q   <= 1'b0;
      drs_credit_return_q   <= 1'b0;
      bisnp_credit_return_q <= 1'b0;
    end else begin
      ndr_credit_return_q   <= lnk_hport_ndr_credit;
      drs_credit_return_q   <= lnk_hport_drs_credit;
      bisnp_credit_return_q <= lnk_hport_bisnp_credit;
    end
  end

  // Responses
  slv_hport_egress #(
      .NUM_PIPES       (NUM_PIPES),
      .LINK_CREDITS_MAX(LINK_CREDITS_MAX),
      .ORDER_COUNT_W   (ORDER_COUNT_W)
  ) u_egress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reset_active          (reset_active_q),
      .reset_active_next     (reset_active_next),
      .hport_lnk_ndr_valid   (hport_lnk_ndr_valid),
      .lnk_hport_ndr_ready   (lnk_hport_ndr_ready),
      .hport_lnk_ndr_msg     (hport_lnk_ndr_msg),
      .ndr_credit_return     (ndr_credit_return_q),
      .hport_lnk_drs_valid   (hport_lnk_drs_valid),
      .lnk_hport_drs_ready   (lnk_hport_drs_ready),
      .hport_lnk_drs_msg     (hport_lnk_drs_msg),
      .drs_credit_return     (drs_credit_return_q),
      .trk_hport_ndr_valid   (trk_hport_ndr_valid),
      .trk_hport_ndr         (trk_hport_ndr),
      .hport_trk_ndr_take    (hport_trk_ndr_take),
      .dbuf_hport_drs_valid  (dbuf_hport_drs_valid),
      .dbuf_hport_drs        (dbuf_hport_drs),
      .hport_dbuf_drs_take   (hport_dbuf_drs_take),
      .hport_dbuf_rd_valid   (hport_dbuf_rd_valid),
      .hport_dbuf_rd         (hport_dbuf_rd),
      .dbuf_hport_rd_ready   (dbuf_hport_rd_ready),
      .dbuf_hport_rdata_valid(dbuf_hport_rdata_valid),
      .dbuf_hport_rdata      (dbuf_hport_rdata),
      .qos_hport_load_class  (qos_hport_load_class),
      .ndr_tag_clear_valid   (ndr_tag_clear_valid),
      .ndr_tag_clear         (ndr_tag_clear),
      .drs_tag_clear_valid   (drs_tag_clear_valid),
      .drs_tag_clear         (drs_tag_clear),
      .ndr_inside_next       (ndr_inside_next),
      .ndr_handover          (ndr_handover),
      .drs_inside_next       (drs_inside_next),
      .drs_handover          (drs_handover),
      .egress_idle           (egress_idle)
  );

  // Back-invalidation
  slv_hport_snoop #(
      .NUM_PIPES       (NUM_PIPES),
      .LINK_CREDITS_MAX(LINK_CREDITS_MAX),
      .ORDER_COUNT_W   (ORDER_COUNT_W)
  ) u_snoop (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_open             (port_open),
      .port_open_next        (port_open_next),
      .reset_active          (reset_active_q),
      .reset_active_next     (reset_active_next),
      .lnk_hport_birsp_valid (lnk_hport_birsp_valid),
      .hport_lnk_birsp_ready (hport_lnk_birsp_ready),
      .lnk_hport_birsp_msg   (lnk_hport_birsp_msg),
      .hport_lnk_birsp_credit(hport_lnk_birsp_credit),
      .hport_lnk_bisnp_valid (hport_lnk_bisnp_valid),
      .lnk_hport_bisnp_ready (lnk_hport_bisnp_ready),
      .hport_lnk_bisnp_msg   (hport_lnk_bisnp_msg),
      .bisnp_credit_return   (bisnp_credit_return_q),
      .sf_hport_bisnp_valid  (sf_hport_bisnp_valid),
      .sf_hport_bisnp        (sf_hport_bisnp),
      .hport_sf_bisnp_take   (hport_sf_bisnp_take),
      .hport_sf_birsp_valid  (hport_sf_birsp_valid),
      .hport_sf_birsp_tag    (hport_sf_birsp_tag),
      .ndr_inside_next       (ndr_inside_next),
      .ndr_handover          (ndr_handover),
      .drs_inside_next       (drs_inside_next),
      .drs_handover          (drs_handover),
      .birsp_overrun_valid   (birsp_overrun_valid),
      .birsp_bad_valid       (birsp_bad_valid),
      .snoop_idle            (snoop_idle)
  );

  // Outstanding tags
  always_comb begin
    tag_set = '0;
    tag_set[req_tag_set] = req_tag_set_valid;
    tag_set[rwd_tag_set] |= rwd_tag_set_valid;
    tag_clear = '0;
    tag_clear[ndr_tag_clear] = ndr_tag_clear_valid;
    tag_clear[drs_tag_clear] |= drs_tag_clear_valid;
  end

  assign tag_enable = reset_active_q || req_tag_set_valid || rwd_tag_set_valid
      || ndr_tag_clear_valid || drs_tag_clear_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_outstanding_q <= '0;
    end else if (tag_enable) begin
      tag_outstanding_q <= reset_active_q ? '0 : ((tag_outstanding_q & ~tag_clear) | tag_set);
    end
  end

  // Collect protocol errors
  assign source_detect_r[SOURCE_REQ_DUP] = req_dup_valid;
  assign source_detect_r[SOURCE_RWD_DUP] = rwd_dup_valid;
  assign source_detect_r[SOURCE_REQ_OVERRUN] = req_overrun_valid;
  assign source_detect_r[SOURCE_RWD_OVERRUN] = rwd_overrun_valid;
  assign source_detect_r[SOURCE_BIRSP_OVERRUN] = birsp_overrun_valid;
  assign source_detect_r[SOURCE_BIRSP_BAD] = birsp_bad_valid;
  assign source_detect_r[SOURCE_PORT_RESET] = reset_start;

  assign source_tag_r[SOURCE_REQ_DUP] = lnk_hport_req_msg.tag;
  assign source_tag_r[SOURCE_RWD_DUP] = lnk_hport_rwd_msg.tag;
  assign source_tag_r[SOURCE_REQ_OVERRUN] = lnk_hport_req_msg.tag;
  assign source_tag_r[SOURCE_RWD_OVERRUN] = lnk_hport_rwd_msg.tag;
  assign source_tag_r[SOURCE_BIRSP_OVERRUN] = lnk_hport_birsp_msg.tag;
  assign source_tag_r[SOURCE_BIRSP_BAD] = lnk_hport_birsp_msg.tag;
  assign source_tag_r[SOURCE_PORT_RESET] = '0;

  // Keep the newest report of each source until it is sent
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        source_pending_q[source] <= 1'b0;
      end else if (source_detect_r[source] || source_grant[source]) begin
        source_pending_q[source] <= source_detect_r[source];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        source_tag_q[source] <= '0;
      end else if (source_detect_r[source]) begin
        source_tag_q[source] <= source_tag_r[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_cause_q <= '0;
    end else if (reset_start) begin
      reset_cause_q <= {csr_hport_reset_req, lnk_hport_reset_req};
    end
  end

  // Send one report a cycle, round-robin over sources
  slv_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (source_pending_q),
      .arb_advance    (1'b1),
      .arb_grant      (source_grant),
      .arb_grant_idx  (source_grant_idx),
      .arb_grant_valid(source_grant_valid)
  );

  // Build the event and the error record
  always_comb begin
    event_next = '0;
    event_next.host = HOST_W'(HOST_ID);
    event_next.info[TAG_W-1:0] = source_tag_q[source_grant_idx];
    case (source_grant_idx)
      SOURCE_IDX_W'(SOURCE_REQ_DUP): begin
        event_next.code = EVT_DUP_TAG;
        event_next.info[INFO_CHANNEL_LSB+:2] = CHANNEL_REQ;
      end
      SOURCE_IDX_W'(SOURCE_RWD_DUP): begin
        event_next.code = EVT_DUP_TAG;
        event_next.info[INFO_CHANNEL_LSB+:2] = CHANNEL_RWD;
      end
      SOURCE_IDX_W'(SOURCE_REQ_OVERRUN): begin
        event_next.code = EVT_CREDIT_OVERRUN;
        event_next.info[INFO_CHANNEL_LSB+:2] = CHANNEL_REQ;
      end
      SOURCE_IDX_W'(SOURCE_RWD_OVERRUN): begin
        event_next.code = EVT_CREDIT_OVERRUN;
        event_next.info[INFO_CHANNEL_LSB+:2] = CHANNEL_RWD;
      end
      SOURCE_IDX_W'(SOURCE_BIRSP_OVERRUN): begin
        event_next.code = EVT_CREDIT_OVERRUN;
        event_next.info[INFO_CHANNEL_LSB+:2] = CHANNEL_BIRSP;
      end
      SOURCE_IDX_W'(SOURCE_BIRSP_BAD): begin
        event_next.code = EVT_BAD_BIRSP;
        event_next.info[INFO_CHANNEL_LSB+:2] = CHANNEL_BIRSP;
      end
      default: begin
        event_next.code = EVT_PORT_RESET;
        event_next.info = {22'd0, reset_cause_q};
      end
    endcase
  end

  always_comb begin
    error_next = '0;
    error_next.code = ERR_PROTOCOL;
    error_next.host = HOST_W'(HOST_ID);
    error_next.tag = source_tag_q[source_grant_idx];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_e <= 1'b0;
      error_valid_e <= 1'b0;
    end else begin
      event_valid_e <= source_grant_valid;
      error_valid_e <= source_grant_valid && !source_grant[SOURCE_PORT_RESET];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_e <= '0;
      error_e <= '0;
    end else if (source_grant_valid) begin
      event_e <= event_next;
      error_e <= error_next;
    end
  end

  // Pulse every detected error for the counters, without the arbiter in the way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pulse_e <= '0;
    end else begin
      error_pulse_e[PORT_ERR_REQ_DUP] <= source_detect_r[SOURCE_REQ_DUP];
      error_pulse_e[PORT_ERR_RWD_DUP] <= source_detect_r[SOURCE_RWD_DUP];
      error_pulse_e[PORT_ERR_REQ_OVERRUN] <= source_detect_r[SOURCE_REQ_OVERRUN];
      error_pulse_e[PORT_ERR_RWD_OVERRUN] <= source_detect_r[SOURCE_RWD_OVERRUN];
      error_pulse_e[PORT_ERR_BIRSP_OVERRUN] <= source_detect_r[SOURCE_BIRSP_OVERRUN];
      error_pulse_e[PORT_ERR_BIRSP_BAD] <= source_detect_r[SOURCE_BIRSP_BAD];
    end
  end

  assign hport_csr_error_pulse = error_pulse_e;

  assign hport_csr_event_valid = event_valid_e;
  assign hport_csr_event = event_e;
  assign hport_ras_error_valid = error_valid_e;
  assign hport_ras_error = error_e;

endmodule
