// Host port checker

module slv_hport_chk
  import slv_pkg::*;
#(
    parameter  int unsigned NUM_PIPES          = 2,
    parameter  int unsigned LINK_CREDITS_MAX   = 16,
    parameter  int unsigned ORDER_COUNT_W      = 3,
    parameter  int unsigned RWD_LINES          = 4,
    parameter  int unsigned GRANT_DRAIN_CYCLES = 8,
    localparam int unsigned REQ_COUNT_W        = $clog2(REQ_CREDITS + 1),
    localparam int unsigned RWD_COUNT_W        = $clog2(RWD_CREDITS + 1),
    localparam int unsigned BIRSP_COUNT_W      = $clog2(BIRSP_CREDITS + 1),
    localparam int unsigned LINK_COUNT_W       = $clog2(LINK_CREDITS_MAX + 1),
    localparam int unsigned LINE_COUNT_W       = $clog2(RWD_LINES + 1),
    localparam int unsigned SPARE_W            = $clog2(RWD_LINES - RWD_CREDITS + 2),
    localparam int unsigned OWED_W             = $clog2(RWD_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Link block, host to device
    input logic             lnk_hport_req_valid,
    input logic             hport_lnk_req_ready,
    input logic [TAG_W-1:0] lnk_hport_req_tag,
    input logic             hport_lnk_req_credit,
    input logic             lnk_hport_rwd_valid,
    input logic             hport_lnk_rwd_ready,
    input logic [TAG_W-1:0] lnk_hport_rwd_tag,
    input logic             hport_lnk_rwd_credit,
    input logic             lnk_hport_birsp_valid,
    input logic             hport_lnk_birsp_ready,
    input logic             hport_lnk_birsp_credit,
    input logic             birsp_bad,

    // Link block, device to host
    input logic       hport_lnk_ndr_valid,
    input logic       lnk_hport_ndr_ready,
    input ndr_msg_t   hport_lnk_ndr_msg,
    input logic       lnk_hport_ndr_credit,
    input logic       hport_lnk_drs_valid,
    input logic       lnk_hport_drs_ready,
    input drs_msg_t   hport_lnk_drs_msg,
    input logic       lnk_hport_drs_credit,
    input logic       hport_lnk_bisnp_valid,
    input logic       lnk_hport_bisnp_ready,
    input bisnp_msg_t hport_lnk_bisnp_msg,
    input logic       lnk_hport_bisnp_credit,

    // Port reset
    input logic lnk_hport_reset_req,
    input logic csr_hport_reset_req,
    input logic hport_reset_active,
    input logic init_done,

    // Internal handshakes
    input logic        [NUM_PIPES-1:0]                 hport_qos_req_valid,
    input logic        [NUM_PIPES-1:0]                 qos_hport_req_pop,
    input logic        [NUM_PIPES-1:0]                 hport_qos_rwd_valid,
    input logic        [NUM_PIPES-1:0]                 qos_hport_rwd_pop,
    input logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_hport_slot,
    input logic                                        hport_dbuf_wr_valid,
    input dbuf_write_t                                 hport_dbuf_wr,
    input logic                                        dbuf_hport_wr_ready,
    input logic                                        dbuf_hport_drs_valid,
    input logic        [    TAG_W-1:0]                 dbuf_hport_drs_tag,
    input logic                                        hport_dbuf_drs_take,
    input logic                                        hport_dbuf_rd_valid,
    input dbuf_read_t                                  hport_dbuf_rd,
    input logic                                        dbuf_hport_rd_ready,
    input logic                                        dbuf_hport_rdata_valid,
    input logic        [NUM_PIPES-1:0]                 trk_hport_ndr_valid,
    input ndr_ready_t  [NUM_PIPES-1:0]                 trk_hport_ndr,
    input logic        [NUM_PIPES-1:0]                 hport_trk_ndr_take,
    input logic        [NUM_PIPES-1:0]                 sf_hport_bisnp_valid,
    input bisnp_msg_t  [NUM_PIPES-1:0]                 sf_hport_bisnp,
    input logic        [NUM_PIPES-1:0]                 hport_sf_bisnp_take,

    // Drain status for port reset
    input logic trk_hport_busy,
    input logic dbuf_hport_busy,
    input logic sf_hport_busy,
    input logic hport_sf_host_busy,

    // Design state
    input logic                     req_tag_set_valid,
    input logic                     rwd_tag_set_valid,
    input logic [  REQ_COUNT_W-1:0] req_credit_count,
    input logic [  RWD_COUNT_W-1:0] rwd_credit_count,
    input logic [BIRSP_COUNT_W-1:0] birsp_credit_count,
    input logic [ LINK_COUNT_W-1:0] ndr_credit_count,
    input logic [ LINK_COUNT_W-1:0] drs_credit_count,
    input logic [ LINK_COUNT_W-1:0] bisnp_credit_count,
    input logic                     req_entry_alloc,
    input logic                     req_entry_free_valid,
    input logic [    NUM_PIPES-1:0] req_queue_push,
    input logic [    NUM_PIPES-1:0] req_queue_ready,
    input logic [    NUM_PIPES-1:0] rwd_queue_push,
    input logic [    NUM_PIPES-1:0] rwd_queue_ready,
    input logic                     rwd_buffer_alloc,
    input logic                     rwd_buffer_free_valid,
    input logic [    RWD_LINES-1:0] rwd_buffer_busy,
    input logic                     port_open,
    input logic                     rwd_accept_stage,
    input logic [      SPARE_W-1:0] rwd_line_spare,
    input logic [       OWED_W-1:0] rwd_line_owed,
    input logic [    NUM_PIPES-1:0] ndr_hold_valid,
    input logic [    NUM_PIPES-1:0] bisnp_hold_valid,
    input logic                     drs_spare_push,
    input logic                     drs_spare_room,
    input logic                     drs_return_valid,
    input logic [ORDER_COUNT_W-1:0] drs_inside,
    input logic                     ingress_idle,
    input logic                     egress_idle,
    input logic                     snoop_idle,

    // Error counter pulses
    input logic [PORT_ERROR_KINDS-1:0] hport_csr_error_pulse
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned BISNP_TAGS = 1 << BI_IDX_W;
  localparam int unsigned MODEL_W = 8;

  logic req_transfer;
  logic rwd_transfer;
  logic rwd_first_transfer;
  logic birsp_transfer;
  logic ndr_transfer;
  logic drs_transfer_link;
  logic drs_first_transfer;
  logic drs_last_transfer;
  logic bisnp_transfer;

  logic rwd_second_q;
  logic drs_second_q;
  logic [TAG_W-1:0] drs_first_tag_q;
  logic [NUM_TAGS-1:0] tag_model_q;
  logic req_tag_new;
  logic rwd_tag_new;

  logic signed [MODEL_W-1:0] req_host_credit_q;
  logic signed [MODEL_W-1:0] rwd_host_credit_q;
  logic signed [MODEL_W-1:0] birsp_host_credit_q;
  logic signed [MODEL_W-1:0] ndr_link_credit_q;
  logic signed [MODEL_W-1:0] drs_link_credit_q;
  logic signed [MODEL_W-1:0] bisnp_link_credit_q;
  logic ndr_link_strobe_q;
  logic drs_link_strobe_q;
  logic bisnp_link_strobe_q;
  logic link_grant_open_q;

  // Decode transfers
  assign req_transfer = lnk_hport_req_valid && hport_lnk_req_ready;
  assign rwd_transfer = lnk_hport_rwd_valid && hport_lnk_rwd_ready;
  assign rwd_first_transfer = rwd_transfer && !rwd_second_q;
  assign birsp_transfer = lnk_hport_birsp_valid && hport_lnk_birsp_ready;
  assign ndr_transfer = hport_lnk_ndr_valid && lnk_hport_ndr_ready;
  assign drs_transfer_link = hport_lnk_drs_valid && lnk_hport_drs_ready;
  assign drs_first_transfer = drs_transfer_link && !drs_second_q;
  assign drs_last_transfer = drs_transfer_link && drs_second_q;
  assign bisnp_transfer = hport_lnk_bisnp_valid && lnk_hport_bisnp_ready;

  // Count beats of two-beat messages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwd_second_q <= 1'b0;
      drs_second_q <= 1'b0;
    end else if (hport_reset_active) begin
      rwd_second_q <= 1'b0;
      drs_second_q <= 1'b0;
    end else begin
      rwd_second_q <= rwd_second_q ^ rwd_transfer;
      drs_second_q <= drs_second_q ^ drs_transfer_link;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_first_tag_q <= '0;
    end else if (drs_first_transfer) begin
      drs_first_tag_q <= hport_lnk_drs_msg.tag;
    end
  end

  // Model the outstanding tags
  assign req_tag_new = req_transfer && !tag_model_q[lnk_hport_req_tag];
  assign rwd_tag_new = rwd_first_transfer && !tag_model_q[lnk_hport_rwd_tag]
      && !(req_tag_new && (lnk_hport_req_tag == lnk_hport_rwd_tag));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_model_q <= '0;
    end else if (hport_reset_active) begin
      tag_model_q <= '0;
    end else begin
      if (ndr_transfer) tag_model_q[hport_lnk_ndr_msg.tag] <= 1'b0;
      if (drs_last_transfer) tag_model_q[hport_lnk_drs_msg.tag] <= 1'b0;
      if (req_tag_new) tag_model_q[lnk_hport_req_tag] <= 1'b1;
      if (rwd_tag_new) tag_model_q[lnk_hport_rwd_tag] <= 1'b1;
    end
  end

  // Keep each link credit strobe for the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ndr_link_strobe_q   <= 1'b0;
      drs_link_strobe_q   <= 1'b0;
      bisnp_link_strobe_q <= 1'b0;
    end else begin
      ndr_link_strobe_q   <= lnk_hport_ndr_credit;
      drs_link_strobe_q   <= lnk_hport_drs_credit;
      bisnp_link_strobe_q <= lnk_hport_bisnp_credit;
    end
  end

  // Note the port's first REQ credit after each reset, which opens the link's grants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_grant_open_q <= 1'b0;
    end else if (hport_reset_active) begin
      link_grant_open_q <= 1'b0;
    end else if (hport_lnk_req_credit) begin
      link_grant_open_q <= 1'b1;
    end
  end

  // Model the credits on each side of the link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_host_credit_q   <= '0;
      rwd_host_credit_q   <= '0;
      birsp_host_credit_q <= '0;
      ndr_link_credit_q   <= '0;
      drs_link_credit_q   <= '0;
      bisnp_link_credit_q <= '0;
    end else if (hport_reset_active) begin
      req_host_credit_q   <= '0;
      rwd_host_credit_q   <= '0;
      birsp_host_credit_q <= '0;
      ndr_link_credit_q   <= '0;
      drs_link_credit_q   <= '0;
      bisnp_link_credit_q <= '0;
    end else begin
      req_host_credit_q <= req_host_credit_q + MODEL_W'(hport_lnk_req_credit)
          - MODEL_W'(req_transfer);
      rwd_host_credit_q <= rwd_host_credit_q + MODEL_W'(hport_lnk_rwd_credit)
          - MODEL_W'(rwd_first_transfer);
      birsp_host_credit_q <= birsp_host_credit_q + MODEL_W'(hport_lnk_birsp_credit)
          - MODEL_W'(birsp_transfer);
      ndr_link_credit_q <= ndr_link_credit_q + MODEL_W'(ndr_link_strobe_q) - MODEL_W'(ndr_transfer);
      drs_link_credit_q <= drs_link_credit_q + MODEL_W'(drs_link_strobe_q)
          - MODEL_W'(drs_first_transfer);
      bisnp_link_credit_q <= bisnp_link_credit_q + MODEL_W'(bisnp_link_strobe_q)
          - MODEL_W'(bisnp_transfer);
    end
  end

  // Device-to-host handshakes hold until ready
  a_ndr_stable :
  assert property (disable iff (!rst_n || hport_reset_active)
      hport_lnk_ndr_valid && !lnk_hport_ndr_ready |=> hport_lnk_ndr_valid
      && $stable(
      hport_lnk_ndr_msg
  ))
  else $error("NDR valid dropped or message changed before ready");

  a_drs_stable :
  assert property (disable iff (!rst_n || hport_reset_active)
      hport_lnk_drs_valid && !lnk_hport_drs_ready |=> hport_lnk_drs_valid
      && $stable(
      hport_lnk_drs_msg
  ))
  else $error("DRS valid dropped or beat changed before ready");

  a_bisnp_stable :
  assert property (disable iff (!rst_n || hport_reset_active)
      hport_lnk_bisnp_valid && !lnk_hport_bisnp_ready |=> hport_lnk_bisnp_valid
      && $stable(
      hport_lnk_bisnp_msg
  ))
  else $error("BISNP valid dropped or message changed before ready");

  a_dbuf_write_stable :
  assert property (hport_dbuf_wr_valid && !dbuf_hport_wr_ready |=> hport_dbuf_wr_valid && $stable(
      hport_dbuf_wr
  ))
  else $error("data buffer write dropped or changed before ready");

  a_dbuf_read_stable :
  assert property (hport_dbuf_rd_valid && !dbuf_hport_rd_ready |=> hport_dbuf_rd_valid && $stable(
      hport_dbuf_rd
  ))
  else $error("data buffer read dropped or changed before ready");

  // Two-beat DRS messages are framed by last
  a_drs_last :
  assert property (disable iff (!rst_n || hport_reset_active)
      drs_transfer_link |-> hport_lnk_drs_msg.last == drs_second_q)
  else $error("DRS last flag does not match the beat");

  a_drs_same_tag :
  assert property (disable iff (!rst_n || hport_reset_active)
      drs_last_transfer |-> hport_lnk_drs_msg.tag == drs_first_tag_q)
  else $error("DRS beats of one line carry different tags");

  // The link block grants no credit before the cycle after the port's first REQ credit
  a_link_credit_open :
  assert property ((lnk_hport_ndr_credit || lnk_hport_drs_credit || lnk_hport_bisnp_credit)
                   |-> link_grant_open_q)
  else $error("link credit granted before the port's first REQ credit after a reset");

  // No message without a credit
  a_ndr_credit :
  assert property (ndr_transfer |-> ndr_link_credit_q > 0)
  else $error("NDR sent without a link credit");

  a_drs_credit :
  assert property (drs_first_transfer |-> drs_link_credit_q > 0)
  else $error("DRS sent without a link credit");

  a_bisnp_credit :
  assert property (bisnp_transfer |-> bisnp_link_credit_q > 0)
  else $error("BISNP sent without a link credit");

  // The device accepts only what the host had credit for
  a_req_host_credit :
  assert property (req_transfer |-> req_host_credit_q > 0)
  else $error("REQ accepted while the host held no credit");

  a_rwd_host_credit :
  assert property (rwd_first_transfer |-> rwd_host_credit_q > 0)
  else $error("RWD accepted while the host held no credit");

  a_birsp_host_credit :
  assert property (birsp_transfer |-> birsp_host_credit_q > 0)
  else $error("BIRSP accepted while the host held no credit");

  // Credits granted to the host never exceed the specification's counts
  a_req_host_credit_range :
  assert property (req_host_credit_q >= 0 && req_host_credit_q <= MODEL_W'(REQ_CREDITS))
  else $error("REQ credits granted out of range");

  a_rwd_host_credit_range :
  assert property (rwd_host_credit_q >= 0 && rwd_host_credit_q <= MODEL_W'(RWD_CREDITS))
  else $error("RWD credits granted out of range");

  a_birsp_host_credit_range :
  assert property (birsp_host_credit_q >= 0 && birsp_host_credit_q <= MODEL_W'(BIRSP_CREDITS))
  else $error("BIRSP credits granted out of range");

  // Design credit counters stay in range and agree with the model
  a_req_counter :
  assert property (req_credit_count <= REQ_COUNT_W'(REQ_CREDITS)
      && MODEL_W'(req_credit_count) == req_host_credit_q)
  else $error("REQ credit counter out of range or off the model");

  a_rwd_counter :
  assert property (rwd_credit_count <= RWD_COUNT_W'(RWD_CREDITS)
      && MODEL_W'(rwd_credit_count) == rwd_host_credit_q)
  else $error("RWD credit counter out of range or off the model");

  a_birsp_counter :
  assert property (birsp_credit_count <= BIRSP_COUNT_W'(BIRSP_CREDITS)
      && MODEL_W'(birsp_credit_count) == birsp_host_credit_q)
  else $error("BIRSP credit counter out of range or off the model");

  a_link_counters :
  assert property (ndr_credit_count <= LINK_COUNT_W'(LINK_CREDITS_MAX)
      && drs_credit_count <= LINK_COUNT_W'(LINK_CREDITS_MAX)
      && bisnp_credit_count <= LINK_COUNT_W'(LINK_CREDITS_MAX))
  else $error("link credit counter out of range");

  // The link block never has more than LINK_CREDITS_MAX credits of a channel granted and unspent.
  // A credit is spent on the message's first transfer, which may free it for a grant in that cycle.
  a_ndr_grant_max :
  assert property (lnk_hport_ndr_credit |-> ndr_link_credit_q + MODEL_W'(ndr_link_strobe_q)
      - MODEL_W'(ndr_transfer) < MODEL_W'(LINK_CREDITS_MAX))
  else $error("link block granted more than %0d NDR credits", LINK_CREDITS_MAX);

  a_drs_grant_max :
  assert property (lnk_hport_drs_credit |-> drs_link_credit_q + MODEL_W'(drs_link_strobe_q)
      - MODEL_W'(drs_first_transfer) < MODEL_W'(LINK_CREDITS_MAX))
  else $error("link block granted more than %0d DRS credits", LINK_CREDITS_MAX);

  a_bisnp_grant_max :
  assert property (lnk_hport_bisnp_credit |-> bisnp_link_credit_q + MODEL_W'(bisnp_link_strobe_q)
      - MODEL_W'(bisnp_transfer) < MODEL_W'(LINK_CREDITS_MAX))
  else $error("link block granted more than %0d BISNP credits", LINK_CREDITS_MAX);

  // Ready is low and nothing is sent during a port reset or initialisation
  a_ready_in_reset :
  assert property (hport_reset_active |-> !hport_lnk_req_ready && !hport_lnk_rwd_ready
      && !hport_lnk_birsp_ready)
  else $error("ready high during a port reset");

  a_ready_before_init :
  assert property (!$past(
      init_done
  ) |-> !hport_lnk_req_ready && !hport_lnk_rwd_ready && !hport_lnk_birsp_ready)
  else $error("ready high before initialisation");

  a_quiet_in_reset :
  assert property (hport_reset_active |-> !hport_lnk_ndr_valid && !hport_lnk_drs_valid
      && !hport_lnk_bisnp_valid && !hport_lnk_req_credit && !hport_lnk_rwd_credit
      && !hport_lnk_birsp_credit)
  else $error("message or credit sent during a port reset");

  a_reset_held_by_request :
  assert property ($fell(
      hport_reset_active
  ) |-> !$past(
      lnk_hport_reset_req
  ) && !$past(
      csr_hport_reset_req
  ))
  else $error("port reset ended while a request was high");

  a_reset_starts :
  assert property (lnk_hport_reset_req || csr_hport_reset_req |=> hport_reset_active)
  else $error("port reset did not start after its request");

  // A port reset ends only after a cycle in which the filter's pass was done and no request of
  // the host could still reach the filter
  a_reset_end_filter :
  assert property ($fell(hport_reset_active) |-> $past(!sf_hport_busy && !hport_sf_host_busy))
  else $error("port reset ended while the filter or a request of the host was busy");

  a_reset_end_drained :
  assert property ($fell(hport_reset_active) |-> $past(
      !trk_hport_busy && !dbuf_hport_busy && (sf_hport_bisnp_valid == '0) && ingress_idle
      && egress_idle && snoop_idle
  ))
  else $error("port reset ended before the tracker, buffer, snoop offers or port had drained");

  // No grant while the port is in reset
  a_no_grant_in_reset :
  assert property (hport_reset_active |-> (qos_hport_req_pop == '0) && (qos_hport_rwd_pop == '0))
  else $error("request granted during a port reset");

  // Count GRANT_DRAIN_CYCLES down after each grant, as the tracker's busy flag lags a grant by up
  // to that many cycles
  localparam int unsigned GRANT_WINDOW_W = $clog2(GRANT_DRAIN_CYCLES + 1);

  logic grant_any;
  logic [GRANT_WINDOW_W-1:0] grant_window_q;

  assign grant_any = (qos_hport_req_pop != '0) || (qos_hport_rwd_pop != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_window_q <= '0;
    end else if (grant_any) begin
      grant_window_q <= GRANT_WINDOW_W'(GRANT_DRAIN_CYCLES);
    end else if (grant_window_q != '0) begin
      grant_window_q <= grant_window_q - 1'b1;
    end
  end

  // Keep the host busy towards the filter from a grant until the tracker's flag takes over
  a_host_busy_after_grant :
  assert property (grant_window_q != '0 |-> hport_sf_host_busy)
  else
    $error(
        "host busy low %0d cycles after a grant", 32'(GRANT_DRAIN_CYCLES + 1) - 32'(grant_window_q)
    );

  a_host_busy_tracker :
  assert property (trk_hport_busy |-> hport_sf_host_busy)
  else $error("host busy low while the tracker holds a request of the host");

  // Every response answers an outstanding tag, once
  a_ndr_tag_outstanding :
  assert property (disable iff (!rst_n || hport_reset_active)
      ndr_transfer |-> tag_model_q[hport_lnk_ndr_msg.tag])
  else $error("NDR for a tag that is not outstanding");

  a_drs_tag_outstanding :
  assert property (disable iff (!rst_n || hport_reset_active)
      drs_transfer_link |-> tag_model_q[hport_lnk_drs_msg.tag])
  else $error("DRS for a tag that is not outstanding");

  a_ndr_drs_distinct :
  assert property (ndr_transfer && drs_last_transfer |-> hport_lnk_ndr_msg.tag != hport_lnk_drs_msg.tag)
  else $error("NDR and DRS answer one tag in one cycle");

  // A message is accepted exactly when its tag is free
  a_req_accept :
  assert property (req_tag_set_valid == req_tag_new)
  else $error("REQ tag check disagrees with the model");

  a_rwd_accept :
  assert property (rwd_tag_set_valid == rwd_tag_new)
  else $error("RWD tag check disagrees with the model");

  // Queues and buffers never overflow
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    a_req_queue_room :
    assert property (req_queue_push[pipe] |-> req_queue_ready[pipe])
    else $error("REQ queue overflow");

    a_rwd_queue_room :
    assert property (rwd_queue_push[pipe] |-> rwd_queue_ready[pipe])
    else $error("RWD header queue overflow");

    a_req_pop_valid :
    assert property (qos_hport_req_pop[pipe] |-> hport_qos_req_valid[pipe])
    else $error("REQ pop without a valid head");

    a_rwd_pop_valid :
    assert property (qos_hport_rwd_pop[pipe] |-> hport_qos_rwd_valid[pipe])
    else $error("RWD pop without a valid head");

    a_ndr_take_valid :
    assert property (hport_trk_ndr_take[pipe] |-> trk_hport_ndr_valid[pipe])
    else $error("NDR taken without an offer");
  end

  // Every beat copied goes to the slot of a granted line, beat 0 first
  localparam int unsigned GLOBAL_SLOTS = 1 << SLOT_IDX_W;

  logic [GLOBAL_SLOTS-1:0] copy_slot_q;
  logic [GLOBAL_SLOTS-1:0] copy_beat_q;
  logic copy_write;

  assign copy_write = hport_dbuf_wr_valid && dbuf_hport_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_slot_q <= '0;
      copy_beat_q <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (qos_hport_rwd_pop[pipe] && !hport_reset_active) begin
          copy_slot_q[dbuf_hport_slot[pipe]] <= 1'b1;
          copy_beat_q[dbuf_hport_slot[pipe]] <= 1'b0;
        end
      end
      if (copy_write) begin
        copy_beat_q[hport_dbuf_wr.slot] <= !hport_dbuf_wr.beat;
        if (hport_dbuf_wr.beat) copy_slot_q[hport_dbuf_wr.slot] <= 1'b0;
      end
    end
  end

  a_copy_granted_slot :
  assert property (hport_dbuf_wr_valid |-> copy_slot_q[hport_dbuf_wr.slot])
  else $error("RWD beat copied to slot %0d, which no grant gave this port", hport_dbuf_wr.slot);

  a_copy_beat_order :
  assert property (hport_dbuf_wr_valid |-> hport_dbuf_wr.beat == copy_beat_q[hport_dbuf_wr.slot])
  else
    $error("RWD beat %0d copied to slot %0d out of order", hport_dbuf_wr.beat, hport_dbuf_wr.slot);

  // A grant takes a slot that no copy of this port still waits for
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_copy
    a_rwd_grant_slot_free :
    assert property (qos_hport_rwd_pop[pipe] && !hport_reset_active
        |-> !copy_slot_q[dbuf_hport_slot[pipe]])
    else $error("RWD granted slot %0d that still waits for a copy", dbuf_hport_slot[pipe]);
  end

  // A port drains every copy before it leaves a port reset
  a_copy_drained :
  assert property (!hport_reset_active && $past(hport_reset_active) |-> copy_slot_q == '0)
  else $error("port reset ended with copies outstanding");

  // An offer is taken as soon as its pipeline's holding register is free
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_take
    a_ndr_take_free :
    assert property (!hport_reset_active && trk_hport_ndr_valid[pipe] && !ndr_hold_valid[pipe]
        |-> hport_trk_ndr_take[pipe])
    else $error("NDR offer of pipeline %0d left waiting with its register free", pipe);

    a_bisnp_take_free :
    assert property (!hport_reset_active && sf_hport_bisnp_valid[pipe] && !bisnp_hold_valid[pipe]
        |-> hport_sf_bisnp_take[pipe])
    else $error("BISNP offer of pipeline %0d left waiting with its register free", pipe);

    a_bisnp_take_valid :
    assert property (hport_sf_bisnp_take[pipe] |-> sf_hport_bisnp_valid[pipe])
    else $error("BISNP taken without an offer");

    // Snoop tags index the back-invalidate table, with the pipeline above the local index
    a_bisnp_tag_range :
    assert property (sf_hport_bisnp_valid[pipe] |-> sf_hport_bisnp[pipe].tag < TAG_W'(BISNP_TAGS)
        && (NUM_PIPES == 1 || sf_hport_bisnp[pipe].tag[BI_LOCAL_W] == 1'(pipe)))
    else $error("BISNP tag %0h of pipeline %0d outside its table", sf_hport_bisnp[pipe].tag, pipe);
  end

  a_req_entry_room :
  assert property (req_entry_alloc |-> req_entry_free_valid)
  else $error("REQ header storage overflow");

  a_rwd_buffer_room :
  assert property (rwd_buffer_alloc |-> rwd_buffer_free_valid)
  else $error("RWD buffer overflow");

  // Every RWD credit held by the host is backed by a free line
  logic [LINE_COUNT_W-1:0] rwd_busy_lines;

  always_comb begin
    rwd_busy_lines = '0;
    for (int unsigned line = 0; line < RWD_LINES; line++) begin
      rwd_busy_lines = rwd_busy_lines + LINE_COUNT_W'(rwd_buffer_busy[line]);
    end
  end

  a_rwd_lines_cover_credits :
  assert property (32'(RWD_LINES) - 32'(rwd_busy_lines) >= 32'(rwd_host_credit_q))
  else $error("host holds %0d RWD credits with %0d lines busy", rwd_host_credit_q, rwd_busy_lines);

  // Busy, spare and owed lines add up to the lines beyond the credits
  a_rwd_line_account :
  assert property (port_open |-> 32'(rwd_busy_lines) + 32'(rwd_line_spare) - 32'(rwd_line_owed)
      - 32'(rwd_accept_stage) == 32'(RWD_LINES - RWD_CREDITS))
  else
    $error(
        "RWD line account off: %0d busy, %0d spare, %0d owed",
        rwd_busy_lines,
        rwd_line_spare,
        rwd_line_owed
    );

  a_rwd_spare_or_owed :
  assert property (rwd_line_spare == '0 || rwd_line_owed == '0)
  else $error("RWD lines both spare and owed");

  a_drs_buffer_room :
  assert property (drs_spare_push |-> drs_spare_room)
  else $error("DRS beat buffer overflow");

  a_drs_return :
  assert property (dbuf_hport_rdata_valid == drs_return_valid)
  else $error("data buffer read data not in the cycle after the grant");

  a_drs_take_valid :
  assert property (hport_dbuf_drs_take |-> dbuf_hport_drs_valid)
  else $error("DRS candidate taken without an offer");

  // Model the responses taken and not yet handed over, with the cycle of each take
  logic [31:0] cycle_q;
  logic [NUM_TAGS-1:0] response_inside_q;
  logic [NUM_TAGS-1:0] response_drs_q;
  logic [31:0] response_taken_q[NUM_TAGS];
  logic [31:0] bisnp_taken_q[BISNP_TAGS];
  logic [31:0] oldest_inside;
  int unsigned drs_inside_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_inside_q <= '0;
      response_drs_q <= '0;
    end else if (hport_reset_active) begin
      response_inside_q <= '0;
      response_drs_q <= '0;
    end else begin
      if (ndr_transfer) response_inside_q[hport_lnk_ndr_msg.tag] <= 1'b0;
      if (drs_last_transfer) response_inside_q[hport_lnk_drs_msg.tag] <= 1'b0;
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (hport_trk_ndr_take[pipe]) begin
          response_inside_q[trk_hport_ndr[pipe].tag] <= 1'b1;
          response_drs_q[trk_hport_ndr[pipe].tag] <= 1'b0;
          response_taken_q[trk_hport_ndr[pipe].tag] <= cycle_q;
        end
      end
      if (hport_dbuf_drs_take) begin
        response_inside_q[dbuf_hport_drs_tag] <= 1'b1;
        response_drs_q[dbuf_hport_drs_tag] <= 1'b1;
        response_taken_q[dbuf_hport_drs_tag] <= cycle_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (hport_sf_bisnp_take[pipe]) begin
        bisnp_taken_q[sf_hport_bisnp[pipe].tag[BI_IDX_W-1:0]] <= cycle_q;
      end
    end
  end

  // Search for the oldest response only when a BISNP transfers, because only that check reads it
  always_comb begin
    oldest_inside = '1;
    if (bisnp_transfer) begin
      for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
        if (response_inside_q[tag] && (response_taken_q[tag] < oldest_inside)) begin
          oldest_inside = response_taken_q[tag];
        end
      end
    end
  end

  assign drs_inside_model = $countones(response_inside_q & response_drs_q);

  // A BISNP never passes a response taken before it or in the same cycle
  a_bisnp_order :
  assert property (disable iff (!rst_n || hport_reset_active)
      bisnp_transfer |-> oldest_inside > bisnp_taken_q[hport_lnk_bisnp_msg.tag[BI_IDX_W-1:0]])
  else
    $error(
        "BISNP tag %0d handed over while a response taken in cycle %0d is still inside",
        hport_lnk_bisnp_msg.tag,
        oldest_inside
    );

  // The port's own count of lines inside matches the model and never wraps
  a_drs_inside :
  assert property (disable iff (!rst_n || hport_reset_active)
      32'(drs_inside) == drs_inside_model && drs_inside_model < (1 << ORDER_COUNT_W))
  else $error("port counts %0d DRS lines inside, model %0d", drs_inside, drs_inside_model);

  // Model the protocol errors of each cycle, one pulse each in the next cycle
  logic port_open_model;
  logic req_stalled_q;
  logic rwd_stalled_q;
  logic birsp_stalled_q;
  logic [PORT_ERROR_KINDS-1:0] error_model;

  assign port_open_model = !hport_reset_active && $past(init_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stalled_q   <= 1'b0;
      rwd_stalled_q   <= 1'b0;
      birsp_stalled_q <= 1'b0;
    end else begin
      req_stalled_q   <= lnk_hport_req_valid && !hport_lnk_req_ready && port_open_model;
      rwd_stalled_q   <= lnk_hport_rwd_valid && !hport_lnk_rwd_ready && port_open_model;
      birsp_stalled_q <= lnk_hport_birsp_valid && !hport_lnk_birsp_ready && port_open_model;
    end
  end

  always_comb begin
    error_model = '0;
    error_model[PORT_ERR_REQ_DUP] = req_transfer && tag_model_q[lnk_hport_req_tag];
    error_model[PORT_ERR_RWD_DUP] = rwd_first_transfer && !rwd_tag_new;
    error_model[PORT_ERR_REQ_OVERRUN] = lnk_hport_req_valid && !hport_lnk_req_ready
        && port_open_model && !req_stalled_q;
    error_model[PORT_ERR_RWD_OVERRUN] = lnk_hport_rwd_valid && !hport_lnk_rwd_ready
        && port_open_model && !rwd_stalled_q;
    error_model[PORT_ERR_BIRSP_OVERRUN] = lnk_hport_birsp_valid && !hport_lnk_birsp_ready
        && port_open_model && !birsp_stalled_q;
    error_model[PORT_ERR_BIRSP_BAD] = birsp_bad;
  end

  logic [PORT_ERROR_KINDS-1:0] error_model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_model_q <= '0;
    end else begin
      error_model_q <= error_model;
    end
  end

  a_error_pulse :
  assert property (hport_csr_error_pulse == error_model_q)
  else $error("error pulses %b, expected %b", hport_csr_error_pulse, error_model_q);

  // Grant the first credits in the cycle after the port opens, and none while it is closed
  logic port_was_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_was_open_q <= 1'b0;
    end else begin
      port_was_open_q <= port_open_model;
    end
  end

  // A port reset requested in the opening cycle starts in the next one, where a_quiet_in_reset
  // forbids the credit instead.
  a_first_credit :
  assert property (port_open_model && !port_was_open_q && init_done && !lnk_hport_reset_req
      && !csr_hport_reset_req |=> hport_lnk_req_credit && hport_lnk_rwd_credit
      && hport_lnk_birsp_credit)
  else $error("port opened without its first REQ, RWD and BIRSP credits in the next cycle");

  a_credit_while_open :
  assert property (hport_lnk_req_credit || hport_lnk_rwd_credit || hport_lnk_birsp_credit
      |-> port_was_open_q)
  else $error("credit granted in the cycle after the port was closed");

  // Control outputs are known after reset
  a_known :
  assert property (!$isunknown(
      {
        hport_lnk_req_ready,
        hport_lnk_rwd_ready,
        hport_lnk_birsp_ready,
        hport_lnk_req_credit,
        hport_lnk_rwd_credit,
        hport_lnk_birsp_credit,
        hport_lnk_ndr_valid,
        hport_lnk_drs_valid,
        hport_lnk_bisnp_valid,
        hport_reset_active,
        hport_dbuf_wr_valid,
        hport_dbuf_rd_valid,
        hport_dbuf_drs_take,
        hport_sf_bisnp_take,
        hport_trk_ndr_take,
        hport_qos_req_valid,
        hport_qos_rwd_valid,
        hport_csr_error_pulse,
        hport_sf_host_busy
      }
  ))
  else $error("control output unknown after reset");

endmodule
