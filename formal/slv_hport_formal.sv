// Host port proof harness

module slv_hport_formal
  import slv_pkg::*;
(
    input logic clk,

    // Any one tag, held for the whole trace
    input logic [TAG_W-1:0] watch_tag,

    // Link block
    input logic       lnk_hport_req_valid,
    input req_msg_t   lnk_hport_req_msg,
    input logic       lnk_hport_rwd_valid,
    input rwd_msg_t   lnk_hport_rwd_msg,
    input logic       lnk_hport_birsp_valid,
    input birsp_msg_t lnk_hport_birsp_msg,
    input logic       lnk_hport_ndr_ready,
    input logic       lnk_hport_ndr_credit,
    input logic       lnk_hport_drs_ready,
    input logic       lnk_hport_drs_credit,
    input logic       lnk_hport_bisnp_ready,
    input logic       lnk_hport_bisnp_credit,
    input logic       lnk_hport_reset_req,

    // Grant stage and tracker
    input logic                        qos_hport_req_pop,
    input logic                        qos_hport_rwd_pop,
    input logic       [SLOT_IDX_W-1:0] dbuf_hport_slot,
    input logic                        trk_hport_ndr_valid,
    input ndr_ready_t                  trk_hport_ndr,
    input logic                        trk_hport_busy,

    // Data buffer
    input logic        dbuf_hport_wr_ready,
    input logic        dbuf_hport_drs_valid,
    input drs_ready_t  dbuf_hport_drs,
    input logic        dbuf_hport_rd_ready,
    input dbuf_rdata_t dbuf_hport_rdata,
    input logic        dbuf_hport_busy,

    input logic [LOAD_CLASS_W-1:0] qos_hport_load_class
);

  localparam int unsigned LINK_CREDITS_MAX = 16;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Return read data the cycle after the buffer grants the read
  logic hport_dbuf_rd_valid;
  dbuf_read_t hport_dbuf_rd;
  logic rdata_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_valid_q <= 1'b0;
    end else begin
      rdata_valid_q <= hport_dbuf_rd_valid && dbuf_hport_rd_ready;
    end
  end

  // Unit under proof
  logic                                 hport_lnk_req_ready;
  logic                                 hport_lnk_req_credit;
  logic                                 hport_lnk_rwd_ready;
  logic                                 hport_lnk_rwd_credit;
  logic                                 hport_lnk_birsp_ready;
  logic                                 hport_lnk_birsp_credit;
  logic                                 hport_lnk_ndr_valid;
  ndr_msg_t                             hport_lnk_ndr_msg;
  logic                                 hport_lnk_drs_valid;
  drs_msg_t                             hport_lnk_drs_msg;
  logic                                 hport_lnk_bisnp_valid;
  bisnp_msg_t                           hport_lnk_bisnp_msg;
  logic                                 hport_reset_active;
  logic          [                 0:0] hport_qos_req_valid;
  host_req_t     [                 0:0] hport_qos_req;
  logic          [                 0:0] hport_qos_rwd_valid;
  host_req_t     [                 0:0] hport_qos_rwd;
  logic                                 hport_dbuf_wr_valid;
  dbuf_write_t                          hport_dbuf_wr;
  logic                                 hport_dbuf_drs_take;
  logic          [                 0:0] hport_trk_ndr_take;
  logic                                 hport_sf_bisnp_take;
  logic                                 hport_sf_birsp_valid;
  logic          [           TAG_W-1:0] hport_sf_birsp_tag;
  logic                                 hport_csr_event_valid;
  event_t                               hport_csr_event;
  logic                                 hport_ras_error_valid;
  error_record_t                        hport_ras_error;
  logic          [PORT_ERROR_KINDS-1:0] hport_csr_error_pulse;

  slv_hport #(
      .HOST_ID    (0),
      .NUM_PIPES  (1),
      .BLOCK_SHIFT(MIN_BLOCK_SHIFT)
  ) u_hport (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lnk_hport_req_valid   (lnk_hport_req_valid),
      .hport_lnk_req_ready   (hport_lnk_req_ready),
      .lnk_hport_req_msg     (lnk_hport_req_msg),
      .hport_lnk_req_credit  (hport_lnk_req_credit),
      .lnk_hport_rwd_valid   (lnk_hport_rwd_valid),
      .hport_lnk_rwd_ready   (hport_lnk_rwd_ready),
      .lnk_hport_rwd_msg     (lnk_hport_rwd_msg),
      .hport_lnk_rwd_credit  (hport_lnk_rwd_credit),
      .lnk_hport_birsp_valid (lnk_hport_birsp_valid),
      .hport_lnk_birsp_ready (hport_lnk_birsp_ready),
      .lnk_hport_birsp_msg   (lnk_hport_birsp_msg),
      .hport_lnk_birsp_credit(hport_lnk_birsp_credit),
      .hport_lnk_ndr_valid   (hport_lnk_ndr_valid),
      .lnk_hport_ndr_ready   (lnk_hport_ndr_ready),
      .hport_lnk_ndr_msg     (hport_lnk_ndr_msg),
      .lnk_hport_ndr_credit  (lnk_hport_ndr_credit),
      .hport_lnk_drs_valid   (hport_lnk_drs_valid),
      .lnk_hport_drs_ready   (lnk_hport_drs_ready),
      .hport_lnk_drs_msg     (hport_lnk_drs_msg),
      .lnk_hport_drs_credit  (lnk_hport_drs_credit),
      .hport_lnk_bisnp_valid (hport_lnk_bisnp_valid),
      .lnk_hport_bisnp_ready (lnk_hport_bisnp_ready),
      .hport_lnk_bisnp_msg   (hport_lnk_bisnp_msg),
      .lnk_hport_bisnp_credit(lnk_hport_bisnp_credit),
      .lnk_hport_reset_req   (lnk_hport_reset_req),
      .csr_hport_reset_req   (1'b0),
      .hport_reset_active    (hport_reset_active),
      .init_done             (1'b1),
      .hport_qos_req_valid   (hport_qos_req_valid),
      .hport_qos_req         (hport_qos_req),
      .qos_hport_req_pop     (qos_hport_req_pop),
      .hport_qos_rwd_valid   (hport_qos_rwd_valid),
      .hport_qos_rwd         (hport_qos_rwd),
      .qos_hport_rwd_pop     (qos_hport_rwd_pop),
      .dbuf_hport_slot       (dbuf_hport_slot),
      .hport_dbuf_wr_valid   (hport_dbuf_wr_valid),
      .hport_dbuf_wr         (hport_dbuf_wr),
      .dbuf_hport_wr_ready   (dbuf_hport_wr_ready),
      .dbuf_hport_drs_valid  (dbuf_hport_drs_valid),
      .dbuf_hport_drs        (dbuf_hport_drs),
      .hport_dbuf_drs_take   (hport_dbuf_drs_take),
      .hport_dbuf_rd_valid   (hport_dbuf_rd_valid),
      .hport_dbuf_rd         (hport_dbuf_rd),
      .dbuf_hport_rd_ready   (dbuf_hport_rd_ready),
      .dbuf_hport_rdata_valid(rdata_valid_q),
      .dbuf_hport_rdata      (dbuf_hport_rdata),
      .trk_hport_ndr_valid   (trk_hport_ndr_valid),
      .trk_hport_ndr         (trk_hport_ndr),
      .hport_trk_ndr_take    (hport_trk_ndr_take),
      .sf_hport_bisnp_valid  (1'b0),
      .sf_hport_bisnp        ('0),
      .hport_sf_bisnp_take   (hport_sf_bisnp_take),
      .hport_sf_birsp_valid  (hport_sf_birsp_valid),
      .hport_sf_birsp_tag    (hport_sf_birsp_tag),
      .trk_hport_busy        (trk_hport_busy),
      .dbuf_hport_busy       (dbuf_hport_busy),
      .sf_hport_busy         (1'b0),
      .qos_hport_load_class  (qos_hport_load_class),
      .hport_csr_event_valid (hport_csr_event_valid),
      .hport_csr_event       (hport_csr_event),
      .hport_ras_error_valid (hport_ras_error_valid),
      .hport_ras_error       (hport_ras_error),
      .hport_csr_error_pulse (hport_csr_error_pulse)
  );

  // Decode the link handshakes
  logic req_transfer;
  logic rwd_transfer;
  logic rwd_first;
  logic rwd_second_q;
  logic ndr_transfer;
  logic drs_transfer;
  logic drs_last;

  assign req_transfer = lnk_hport_req_valid && hport_lnk_req_ready;
  assign rwd_transfer = lnk_hport_rwd_valid && hport_lnk_rwd_ready;
  assign rwd_first = rwd_transfer && !rwd_second_q;
  assign ndr_transfer = hport_lnk_ndr_valid && lnk_hport_ndr_ready;
  assign drs_transfer = hport_lnk_drs_valid && lnk_hport_drs_ready;
  assign drs_last = drs_transfer && hport_lnk_drs_msg.last;

  always_ff @(posedge clk) begin
    if (!rst_n || hport_reset_active) begin
      rwd_second_q <= 1'b0;
    end else if (rwd_transfer) begin
      rwd_second_q <= !rwd_second_q;
    end
  end

  // Shadow of the watched tag
  logic watch_q;
  logic outstanding_q;
  logic drs_started_q;
  logic pending_q;
  logic req_new;
  logic rwd_new;
  logic ndr_watched;
  logic drs_watched;
  logic take_watched;
  logic answered;

  always_ff @(posedge clk) watch_q <= watch_tag;

  assign req_new = req_transfer && (lnk_hport_req_msg.tag == watch_tag) && !outstanding_q;
  assign rwd_new = rwd_first && (lnk_hport_rwd_msg.tag == watch_tag) && !outstanding_q;
  assign ndr_watched = ndr_transfer && (hport_lnk_ndr_msg.tag == watch_tag);
  assign drs_watched = drs_transfer && (hport_lnk_drs_msg.tag == watch_tag);
  assign answered = ndr_watched || (drs_watched && hport_lnk_drs_msg.last);
  assign take_watched = (hport_trk_ndr_take[0] && (trk_hport_ndr.tag == watch_tag)) ||
      (hport_dbuf_drs_take && (dbuf_hport_drs.tag == watch_tag));

  always_ff @(posedge clk) begin
    if (!rst_n || hport_reset_active) begin
      outstanding_q <= 1'b0;
      drs_started_q <= 1'b0;
    end else begin
      if (req_new || rwd_new) begin
        outstanding_q <= 1'b1;
      end else if (answered) begin
        outstanding_q <= 1'b0;
      end
      if (drs_watched) begin
        drs_started_q <= !hport_lnk_drs_msg.last;
      end
    end
  end

  logic answered_q;

  always_ff @(posedge clk) answered_q <= rst_n && answered;

  // Note the request forwarded to the grant stage under the watched tag
  logic forward_watched;
  logic forwarded_q;

  assign forward_watched = (qos_hport_req_pop && (hport_qos_req[0].tag == watch_tag)) ||
      (qos_hport_rwd_pop && (hport_qos_rwd[0].tag == watch_tag));

  always_ff @(posedge clk) begin
    if (!rst_n || hport_reset_active || req_new || rwd_new) begin
      forwarded_q <= 1'b0;
    end else if (forward_watched) begin
      forwarded_q <= 1'b1;
    end
  end

  // A response is pending inside the device until the port takes it, port reset or not
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (take_watched) begin
      pending_q <= 1'b0;
    end else if (forward_watched) begin
      pending_q <= 1'b1;
    end
  end

  // Count granted write lines until their copy into the slot ends
  localparam int unsigned COPY_OWED_W = 4;

  logic [COPY_OWED_W-1:0] copy_owed_q;
  logic copy_done;

  assign copy_done = hport_dbuf_wr_valid && dbuf_hport_wr_ready && hport_dbuf_wr.beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_owed_q <= '0;
    end else begin
      copy_owed_q <= copy_owed_q + COPY_OWED_W'(qos_hport_rwd_pop && !hport_reset_active)
          - COPY_OWED_W'(copy_done);
    end
  end

  // Count the RWD credits held by the host, and the free lines of the port
  localparam int unsigned RWD_HELD_W = 4;

  logic [RWD_HELD_W-1:0] rwd_host_credit_q;
  logic [RWD_HELD_W-1:0] rwd_free_lines;

  always_ff @(posedge clk) begin
    if (!rst_n || !u_hport.port_open) begin
      rwd_host_credit_q <= '0;
    end else begin
      rwd_host_credit_q <= rwd_host_credit_q + RWD_HELD_W'(hport_lnk_rwd_credit)
          - RWD_HELD_W'(rwd_first);
    end
  end

  always_comb begin
    rwd_free_lines = '0;
    for (int unsigned line = 0; line < u_hport.RWD_LINES; line++) begin
      rwd_free_lines = rwd_free_lines + RWD_HELD_W'(!u_hport.u_ingress.buffer_busy_q[line]);
    end
  end

  // Constrain the environment
  always_comb begin
    if (rst_n) begin
      assume (watch_tag == watch_q);

      // Offer a response only for a pending request, from one source at a time
      if (trk_hport_ndr_valid && (trk_hport_ndr.tag == watch_tag)) begin
        assume (pending_q);
      end
      if (dbuf_hport_drs_valid && (dbuf_hport_drs.tag == watch_tag)) begin
        assume (pending_q);
        assume (!(trk_hport_ndr_valid && (trk_hport_ndr.tag == watch_tag)));
      end
      if (pending_q) begin
        assume (trk_hport_busy);
      end

      // Pop only valid heads
      assume (!qos_hport_req_pop || hport_qos_req_valid[0]);
      assume (!qos_hport_rwd_pop || hport_qos_rwd_valid[0]);

      // Return no more link credits than the port can count
      assume (!lnk_hport_ndr_credit || ((u_hport.u_egress.ndr_credit_count
          + u_hport.ndr_credit_return_q) < LINK_CREDITS_MAX));
      assume (!lnk_hport_drs_credit || ((u_hport.u_egress.drs_credit_count
          + u_hport.drs_credit_return_q) < LINK_CREDITS_MAX));
      assume (!lnk_hport_bisnp_credit);

      // Carry no data
      assume (lnk_hport_rwd_msg.data == '0);
      assume (dbuf_hport_rdata.data == '0);
    end
  end

  // Hand the link only responses of outstanding tags, one per request
  always_comb begin
    if (rst_n) begin
      assert (!ndr_watched || (outstanding_q && !drs_started_q));
      assert (!drs_watched || outstanding_q);
      assert (!(ndr_watched && drs_watched));
    end
  end

  // Forward one request per accepted tag
  always_comb begin
    if (rst_n) begin
      assert (!forward_watched || (outstanding_q && !forwarded_q));
      assert (!(qos_hport_req_pop && qos_hport_rwd_pop &&
                (hport_qos_req[0].tag == watch_tag) && (hport_qos_rwd[0].tag == watch_tag)));
    end
  end

  // Back every RWD credit of the host with a free line, and grant at most the credit count
  always_comb begin
    if (rst_n) begin
      assert (rwd_host_credit_q <= RWD_HELD_W'(RWD_CREDITS));
      assert (rwd_free_lines >= rwd_host_credit_q);
    end
  end

  // Copy only granted lines, each once, and leave a port reset with every copy done
  always_comb begin
    if (rst_n) begin
      assert (!hport_dbuf_wr_valid || (copy_owed_q != '0));
      assert (copy_owed_q <= COPY_OWED_W'(u_hport.RWD_LINES));
      assert (!(u_hport.reset_active_q && !u_hport.reset_active_next) || (copy_owed_q == '0));
    end
  end

  // Free the tag only with its response
  always_comb begin
    if (rst_n && !hport_reset_active) begin
      assert (u_hport.tag_outstanding_q[watch_tag] == outstanding_q);
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_n) begin
      cover (ndr_watched);
      cover (drs_watched && hport_lnk_drs_msg.last);
      cover (req_new && answered_q);
      cover (copy_done);
    end
  end

endmodule
