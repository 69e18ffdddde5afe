// Host port reset test

module slv_hport_reset_tb;
  import slv_pkg::*;

  // The models keep their state in variables updated in order inside one clocked block
  /* verilator lint_off BLKSEQ */

  localparam int unsigned HOST_ID = 5;
  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned BLOCK_SHIFT = 16;
  localparam int unsigned SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned LINK_CREDITS = 4;
  localparam int unsigned DECODE_CYCLES = 4;
  localparam int unsigned WAIT_LIMIT = 200;

  // A grant shows in the tracker's busy flag in the fourth cycle after it, as in the device
  localparam int unsigned TRACKER_CYCLES = 4;
  localparam int unsigned TRACKER_HOLD = 12;
  localparam int unsigned PULSE_WALK_CYCLES = 12;
  localparam int unsigned GRANT_WALK_CYCLES = 6;

  logic clk;
  logic rst_n;

  logic lnk_hport_req_valid;
  logic hport_lnk_req_ready;
  req_msg_t lnk_hport_req_msg;
  logic hport_lnk_req_credit;
  logic lnk_hport_rwd_valid;
  logic hport_lnk_rwd_ready;
  rwd_msg_t lnk_hport_rwd_msg;
  logic hport_lnk_rwd_credit;
  logic lnk_hport_birsp_valid;
  logic hport_lnk_birsp_ready;
  birsp_msg_t lnk_hport_birsp_msg;
  logic hport_lnk_birsp_credit;
  logic hport_lnk_ndr_valid;
  logic lnk_hport_ndr_ready;
  // No request of this test is answered by an NDR
  /* verilator lint_off UNUSEDSIGNAL */
  ndr_msg_t hport_lnk_ndr_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lnk_hport_ndr_credit;
  logic hport_lnk_drs_valid;
  logic lnk_hport_drs_ready;
  // The load class is not modelled
  /* verilator lint_off UNUSEDSIGNAL */
  drs_msg_t hport_lnk_drs_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lnk_hport_drs_credit;
  logic hport_lnk_bisnp_valid;
  logic lnk_hport_bisnp_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  bisnp_msg_t hport_lnk_bisnp_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lnk_hport_bisnp_credit;
  logic lnk_hport_reset_req;
  logic link_reset_level;
  logic link_reset_pulse;
  logic csr_hport_reset_req;
  logic hport_reset_active;
  logic init_done;
  logic [NUM_PIPES-1:0] hport_qos_req_valid;
  host_req_t [NUM_PIPES-1:0] hport_qos_req;
  logic [NUM_PIPES-1:0] qos_hport_req_pop;
  // The test sends no RWD
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PIPES-1:0] hport_qos_rwd_valid;
  host_req_t [NUM_PIPES-1:0] hport_qos_rwd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PIPES-1:0] qos_hport_rwd_pop;
  logic [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_hport_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic hport_dbuf_wr_valid;
  dbuf_write_t hport_dbuf_wr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dbuf_hport_wr_ready;
  logic dbuf_hport_drs_valid;
  drs_ready_t dbuf_hport_drs;
  logic hport_dbuf_drs_take;
  logic hport_dbuf_rd_valid;
  dbuf_read_t hport_dbuf_rd;
  logic dbuf_hport_rd_ready;
  logic dbuf_hport_rdata_valid;
  dbuf_rdata_t dbuf_hport_rdata;
  logic [NUM_PIPES-1:0] trk_hport_ndr_valid;
  ndr_ready_t [NUM_PIPES-1:0] trk_hport_ndr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PIPES-1:0] hport_trk_ndr_take;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PIPES-1:0] sf_hport_bisnp_valid;
  bisnp_msg_t [NUM_PIPES-1:0] sf_hport_bisnp;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PIPES-1:0] hport_sf_bisnp_take;
  logic hport_sf_birsp_valid;
  logic [TAG_W-1:0] hport_sf_birsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic trk_hport_busy;
  logic dbuf_hport_busy;
  logic sf_hport_busy;
  logic hport_sf_host_busy;
  logic [LOAD_CLASS_W-1:0] qos_hport_load_class;
  logic hport_csr_event_valid;
  logic hport_ras_error_valid;
  // The cause encoding of a port reset event is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  event_t hport_csr_event;
  error_record_t hport_ras_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PORT_ERROR_KINDS-1:0] hport_csr_error_pulse;

  slv_hport #(
      .HOST_ID    (HOST_ID),
      .NUM_PIPES  (NUM_PIPES),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_dut (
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
      .csr_hport_reset_req   (csr_hport_reset_req),
      .hport_reset_active    (hport_reset_active),
      .init_done             (init_done),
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
      .dbuf_hport_rdata_valid(dbuf_hport_rdata_valid),
      .dbuf_hport_rdata      (dbuf_hport_rdata),
      .trk_hport_ndr_valid   (trk_hport_ndr_valid),
      .trk_hport_ndr         (trk_hport_ndr),
      .hport_trk_ndr_take    (hport_trk_ndr_take),
      .sf_hport_bisnp_valid  (sf_hport_bisnp_valid),
      .sf_hport_bisnp        (sf_hport_bisnp),
      .hport_sf_bisnp_take   (hport_sf_bisnp_take),
      .hport_sf_birsp_valid  (hport_sf_birsp_valid),
      .hport_sf_birsp_tag    (hport_sf_birsp_tag),
      .trk_hport_busy        (trk_hport_busy),
      .dbuf_hport_busy       (dbuf_hport_busy),
      .sf_hport_busy         (sf_hport_busy),
      .hport_sf_host_busy    (hport_sf_host_busy),
      .qos_hport_load_class  (qos_hport_load_class),
      .hport_csr_event_valid (hport_csr_event_valid),
      .hport_csr_event       (hport_csr_event),
      .hport_ras_error_valid (hport_ras_error_valid),
      .hport_ras_error       (hport_ras_error),
      .hport_csr_error_pulse (hport_csr_error_pulse)
  );

  assign lnk_hport_reset_req = link_reset_level || link_reset_pulse;

  // Filter's port reset pass, busy from the first cycle of a port reset until the pass is done
  typedef enum int unsigned {
    WALK_IDLE,
    WALK_WAIT,
    WALK_PASS,
    WALK_CLEAN
  } walk_e;

  walk_e walk_state;
  int unsigned walk_left;

  assign sf_hport_busy = hport_reset_active && (walk_state != WALK_CLEAN);

  // Test state
  typedef struct {
    logic [TAG_W-1:0]  tag;
    logic [BEAT_W-1:0] data[2];
  } drs_line_t;

  logic [BEAT_W-1:0] slot_data[SLOTS][2];
  drs_ready_t drs_offers[$];
  drs_line_t drs_expected[$];
  host_req_t granted[$];

  int unsigned errors;
  int unsigned cycle;
  int unsigned req_credit;
  int unsigned rwd_credit;
  int unsigned birsp_credit;
  int first_req_strobe;
  int last_req_strobe;
  int unsigned req_strobes;
  bit link_open;
  bit drs_hold;
  int unsigned ndr_grant_left;
  int unsigned drs_grant_left;
  int unsigned bisnp_grant_left;
  int unsigned drs_credit_held;
  bit drs_second_beat;
  int unsigned drs_beats;
  int unsigned drs_lines;
  int unsigned drs_takes;
  bit grant_on;
  bit req_pending;
  logic [TAG_W-1:0] req_pending_tag;
  bit request_before;
  bit active_before;
  int unsigned reset_events;
  int unsigned walk_cycles;
  int unsigned walk_passes;
  int walk_start_cycle;
  int walk_end_cycle;
  int reset_start_cycle;
  int reset_end_cycle;
  int unsigned tracker_arrival[$];
  int unsigned tracker_left;
  int tracker_first_cycle;
  int grant_cycle;
  bit grant_at_reset;
  bit pulse_armed;

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int word = 0; word < BEAT_W / 32; word++) beat[word*32+:32] = $urandom;
    return beat;
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  // Check the outputs that must hold their reset values while rst_n is low
  task automatic check_reset_values(input string when);
    if (hport_reset_active) fail({"port reset active ", when});
    if (hport_lnk_req_ready || hport_lnk_rwd_ready || hport_lnk_birsp_ready)
      fail({"ready high ", when});
    if (hport_lnk_req_credit || hport_lnk_rwd_credit || hport_lnk_birsp_credit)
      fail({"credit returned ", when});
    if (hport_lnk_ndr_valid || hport_lnk_drs_valid || hport_lnk_bisnp_valid)
      fail({"message offered ", when});
    if (hport_csr_event_valid || hport_ras_error_valid || hport_csr_error_pulse != '0)
      fail({"event or error reported ", when});
  endtask

  // Forget the link's and the units' state, as a global reset does
  task automatic clear_models();
    req_credit = 0;
    rwd_credit = 0;
    birsp_credit = 0;
    first_req_strobe = -1;
    last_req_strobe = -1;
    req_strobes = 0;
    link_open = 1'b0;
    ndr_grant_left = LINK_CREDITS;
    drs_grant_left = LINK_CREDITS;
    bisnp_grant_left = LINK_CREDITS;
    drs_credit_held = 0;
    drs_second_beat = 1'b0;
    request_before = 1'b0;
    active_before = 1'b0;
    reset_events = 0;
    grant_on = 1'b0;
    drs_offers.delete();
    drs_expected.delete();
    granted.delete();
    req_pending = 1'b0;
    tracker_arrival.delete();
    tracker_left = 0;
    walk_passes = 0;
  endtask

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model the link block, grant stage and data buffer
  always @(posedge clk) begin
    if (!rst_n) begin
      check_reset_values("at a clock edge in global reset");
      lnk_hport_req_valid    <= 1'b0;
      lnk_hport_ndr_credit   <= 1'b0;
      lnk_hport_drs_credit   <= 1'b0;
      lnk_hport_bisnp_credit <= 1'b0;
      dbuf_hport_drs_valid   <= 1'b0;
      dbuf_hport_rdata_valid <= 1'b0;
      trk_hport_busy         <= 1'b0;
      walk_state             <= WALK_IDLE;
    end else begin
      cycle++;

      // A granted request is busy towards the filter until the tracker model shows it
      if (tracker_arrival.size() != 0 && !hport_sf_host_busy)
        fail("host busy low towards the filter with a grant not yet in the tracker");
      if (trk_hport_busy && !hport_sf_host_busy)
        fail("host busy low towards the filter while the tracker holds a request");

      // Model the filter's pass, which starts once no request of the host can reach the filter
      case (walk_state)
        WALK_IDLE: if (hport_reset_active) walk_state <= WALK_WAIT;
        WALK_WAIT: begin
          if (hport_reset_active && !hport_sf_host_busy) begin
            if (tracker_arrival.size() != 0 || trk_hport_busy)
              fail("filter pass started with a request of the host still on its way");
            walk_state <= (walk_cycles == 0) ? WALK_CLEAN : WALK_PASS;
            walk_left <= walk_cycles;
            walk_start_cycle = cycle;
            $display("cycle %0d: filter pass starts", cycle);
          end
        end
        WALK_PASS: begin
          walk_left <= walk_left - 1;
          if (walk_left <= 1) begin
            walk_state <= WALK_CLEAN;
            walk_end_cycle = cycle;
            walk_passes++;
          end
        end
        default: if (!hport_reset_active) walk_state <= WALK_IDLE;
      endcase
      if (!hport_reset_active && (walk_state == WALK_WAIT || walk_state == WALK_PASS))
        fail("port reset ended before the filter's pass");
      if (hport_reset_active && !active_before) reset_start_cycle = cycle;
      if (!hport_reset_active && active_before) reset_end_cycle = cycle;

      // Model the tracker's busy flag of the host
      while (tracker_arrival.size() != 0 && tracker_arrival[0] <= cycle) begin
        void'(tracker_arrival.pop_front());
        if (tracker_first_cycle < 0) tracker_first_cycle = cycle + 1;
        tracker_left = TRACKER_HOLD;
      end
      trk_hport_busy <= tracker_left != 0;
      if (tracker_left != 0) tracker_left--;

      // A port reset starts in the cycle after its request, and never without one
      if (hport_reset_active && !active_before && !request_before)
        fail("port reset active without a request in the cycle before");
      if (request_before && !active_before && !hport_reset_active)
        fail("port reset did not start in the cycle after its request");
      request_before = lnk_hport_reset_req || csr_hport_reset_req;
      active_before  = hport_reset_active;

      // Count port reset events
      if (hport_csr_event_valid) begin
        if (hport_csr_event.code == EVT_PORT_RESET
            && hport_csr_event.host == HOST_W'(HOST_ID)) begin
          reset_events++;
          $display("cycle %0d: port reset event", cycle);
        end else begin
          fail($sformatf("unexpected event %0d", hport_csr_event.code));
        end
      end
      if (hport_ras_error_valid) fail("unexpected error record");

      // Drop the link block's state during a port reset
      if (hport_reset_active) begin
        req_credit = 0;
        rwd_credit = 0;
        birsp_credit = 0;
        link_open = 1'b0;
        first_req_strobe = -1;
        req_strobes = 0;
        ndr_grant_left = LINK_CREDITS;
        drs_grant_left = LINK_CREDITS;
        bisnp_grant_left = LINK_CREDITS;
        drs_credit_held = 0;
        drs_second_beat = 1'b0;
        drs_expected.delete();
      end

      // Count credits from the device
      if (hport_lnk_req_credit) begin
        req_credit++;
        req_strobes++;
        if (first_req_strobe < 0) first_req_strobe = cycle;
        last_req_strobe = cycle;
      end
      if (hport_lnk_rwd_credit) rwd_credit++;
      if (hport_lnk_birsp_credit) birsp_credit++;

      // Send the next REQ once the last has transferred
      if (lnk_hport_req_valid && hport_lnk_req_ready) begin
        req_credit--;
        lnk_hport_req_valid <= 1'b0;
      end
      if (req_pending && (!lnk_hport_req_valid || hport_lnk_req_ready)) begin
        if (req_credit == 0) fail("no REQ credit to send a read");
        req_pending = 1'b0;
        lnk_hport_req_valid <= 1'b1;
        lnk_hport_req_msg.tag <= req_pending_tag;
        lnk_hport_req_msg.opcode <= 3'd0;
        lnk_hport_req_msg.addr <= HPA_LINE_W'({$urandom, $urandom});
      end

      // Check DRS beats, each line against a credit granted in an earlier cycle
      if (hport_lnk_drs_valid && lnk_hport_drs_ready) begin
        drs_beats++;
        if (!drs_second_beat) begin
          if (drs_credit_held == 0) fail("DRS line started while the port held no DRS credit");
          else drs_credit_held--;
        end
        if (drs_expected.size() == 0) begin
          fail($sformatf("DRS beat for tag %0d that no read expects", hport_lnk_drs_msg.tag));
        end else begin
          if (hport_lnk_drs_msg.tag != drs_expected[0].tag)
            fail($sformatf("DRS tag %0d, expected %0d", hport_lnk_drs_msg.tag, drs_expected[0].tag
                 ));
          if (hport_lnk_drs_msg.last != drs_second_beat)
            fail($sformatf("DRS last %0d on beat %0d", hport_lnk_drs_msg.last, drs_second_beat));
          if (hport_lnk_drs_msg.data != drs_expected[0].data[drs_second_beat])
            fail($sformatf("DRS beat %0d data mismatch", drs_second_beat));
          if (hport_lnk_drs_msg.poison) fail("DRS poisoned");
          if (drs_second_beat) begin
            void'(drs_expected.pop_front());
            drs_lines++;
          end
        end
        drs_second_beat = !drs_second_beat;
      end
      if (lnk_hport_drs_credit) drs_credit_held++;

      // Grant link credits from the cycle after the port's first REQ credit
      lnk_hport_ndr_credit   <= 1'b0;
      lnk_hport_drs_credit   <= 1'b0;
      lnk_hport_bisnp_credit <= 1'b0;
      if (link_open && !hport_reset_active) begin
        if (ndr_grant_left > 0) begin
          lnk_hport_ndr_credit <= 1'b1;
          ndr_grant_left--;
        end
        if (bisnp_grant_left > 0) begin
          lnk_hport_bisnp_credit <= 1'b1;
          bisnp_grant_left--;
        end
        if (!drs_hold && drs_grant_left > 0) begin
          lnk_hport_drs_credit <= 1'b1;
          drs_grant_left--;
        end
      end
      if (hport_lnk_req_credit && !hport_reset_active) link_open = 1'b1;

      // Record grants, none of them during a port reset
      if (hport_reset_active && (qos_hport_req_pop != '0)) fail("read granted during a port reset");
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (hport_qos_req_valid[pipe] && qos_hport_req_pop[pipe]) begin
          granted.push_back(hport_qos_req[pipe]);
          tracker_arrival.push_back(cycle + TRACKER_CYCLES - 1);
          grant_cycle = cycle;
        end
      end

      // Offer read lines and answer beat reads
      if (hport_dbuf_drs_take) begin
        void'(drs_offers.pop_front());
        drs_takes++;
      end
      dbuf_hport_rdata_valid <= 1'b0;
      if (hport_dbuf_rd_valid && dbuf_hport_rd_ready) begin
        if (hport_dbuf_rd.release_slot != hport_dbuf_rd.beat) fail("slot released on beat 0");
        dbuf_hport_rdata_valid  <= 1'b1;
        dbuf_hport_rdata.data   <= slot_data[hport_dbuf_rd.slot][hport_dbuf_rd.beat];
        dbuf_hport_rdata.poison <= 1'b0;
      end
      dbuf_hport_drs_valid <= drs_offers.size() != 0;
      dbuf_hport_drs <= (drs_offers.size() != 0) ? drs_offers[0] : '0;
    end
  end

  // Pop valid heads while a grant is wanted, and pulse a link reset request for one cycle
  always @(negedge clk) begin
    link_reset_pulse <= 1'b0;
    if (pulse_armed) begin
      pulse_armed = 1'b0;
      link_reset_pulse <= 1'b1;
    end
    if (grant_at_reset && (hport_qos_req_valid != '0)) begin
      grant_at_reset = 1'b0;
      link_reset_pulse <= 1'b1;
      qos_hport_req_pop <= hport_qos_req_valid & (~hport_qos_req_valid + 1'b1);
    end else begin
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        qos_hport_req_pop[pipe] <= rst_n && grant_on && hport_qos_req_valid[pipe];
      end
    end
  end

  // Check that the port grants exactly its credits, REQ one per cycle
  task automatic check_credits(input string after);
    int unsigned waited;
    waited = 0;
    while (waited < WAIT_LIMIT && (req_credit < REQ_CREDITS || rwd_credit < RWD_CREDITS
        || birsp_credit < BIRSP_CREDITS)) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    if (req_credit != REQ_CREDITS || rwd_credit != RWD_CREDITS || birsp_credit != BIRSP_CREDITS)
      fail($sformatf(
           "credits after %s: REQ %0d, RWD %0d, BIRSP %0d",
           after,
           req_credit,
           rwd_credit,
           birsp_credit
           ));
    else if (last_req_strobe - first_req_strobe != REQ_CREDITS - 1)
      fail($sformatf(
           "REQ credits after %s spread over %0d cycles",
           after,
           last_req_strobe - first_req_strobe + 1
           ));
    else $display("cycle %0d: credits granted after %s", cycle, after);
  endtask

  // Send one RdNC and have the grant stage pop it
  task automatic send_read(input logic [TAG_W-1:0] tag);
    bit done;
    int unsigned grants_before;
    grants_before = granted.size();
    req_pending_tag = tag;
    req_pending = 1'b1;
    grant_on = 1'b1;
    done = 1'b0;
    for (int waited = 0; waited < WAIT_LIMIT && !done; waited++) begin
      @(posedge clk);
      done = granted.size() > grants_before;
    end
    grant_on = 1'b0;
    if (!done) fail($sformatf("read of tag %0d never granted", tag));
    else if (granted[$].tag != tag || granted[$].op != OP_RDNC)
      fail($sformatf("grant of tag %0d op %0d, expected tag %0d", granted[$].tag, granted[$].op, tag
           ));
  endtask

  // Offer a read's line to the port while the link holds its DRS credits back, then grant them
  // The port takes the line at once and must not start it until a DRS credit has come.
  task automatic first_read_before_drs_credit(
      input logic [TAG_W-1:0] tag, input logic [SLOT_IDX_W-1:0] slot, input string after);
    bit taken;
    int unsigned lines_before;
    int unsigned takes_before;
    int unsigned beats_before;

    drs_hold = 1'b1;
    send_read(tag);
    repeat (DECODE_CYCLES) @(posedge clk);

    // Offer the line
    slot_data[slot][0] = random_beat();
    slot_data[slot][1] = random_beat();
    drs_expected.push_back('{tag: tag, data: slot_data[slot]});
    takes_before = drs_takes;
    beats_before = drs_beats;
    lines_before = drs_lines;
    drs_offers.push_back('{slot: slot, tag: tag, poison: 1'b0});
    taken = 1'b0;
    for (int waited = 0; waited < WAIT_LIMIT && !taken; waited++) begin
      @(posedge clk);
      taken = drs_takes > takes_before;
    end
    if (!taken) fail("DRS line not taken");
    $display("cycle %0d: first DRS line after %s taken with no DRS credit", cycle, after);

    // Check that nothing leaves before the credit
    repeat (20) @(posedge clk);
    if (drs_beats != beats_before) fail("DRS sent before the link block granted a DRS credit");
    drs_hold = 1'b0;
    for (int waited = 0; waited < WAIT_LIMIT && drs_lines == lines_before; waited++) @(posedge clk);
    if (drs_lines != lines_before + 1) fail($sformatf("DRS line after %s not returned", after));
    else $display("cycle %0d: DRS line after %s returned on its credit", cycle, after);
  endtask

  // Wait for reset active to take a level, and report whether it did
  task automatic wait_reset_active(input logic level, output bit reached);
    reached = 1'b0;
    for (int waited = 0; waited < WAIT_LIMIT && !reached; waited++) begin
      @(posedge clk);
      reached = hport_reset_active == level;
    end
  endtask

  // Pulse a link reset request for one cycle on an idle port, with a filter pass longer than that
  task automatic reset_pulse_idle();
    bit reached;
    int unsigned events_before;
    int unsigned passes_before;
    walk_cycles = PULSE_WALK_CYCLES;
    repeat (10) @(posedge clk);
    if (hport_qos_req_valid != '0 || trk_hport_busy || hport_sf_host_busy)
      fail("port not idle before the reset pulse");
    events_before = reset_events;
    passes_before = walk_passes;
    $display("cycle %0d: one-cycle link reset request on an idle port", cycle);
    pulse_armed = 1'b1;
    wait_reset_active(1'b1, reached);
    if (!reached) begin
      fail("port reset did not start after a one-cycle request");
      return;
    end
    wait_reset_active(1'b0, reached);
    if (!reached) begin
      fail("port reset never ended");
      return;
    end

    // Check that reset active held until the filter's pass was done
    $display("cycle %0d: port reset active from cycle %0d, filter pass from cycle %0d to %0d",
             cycle, reset_start_cycle, walk_start_cycle, walk_end_cycle);
    if (walk_passes != passes_before + 1)
      fail("no filter pass ran for the one-cycle reset request");
    else if (reset_end_cycle - walk_end_cycle > 3)
      fail($sformatf("port reset ended %0d cycles after the filter's pass",
                     reset_end_cycle - walk_end_cycle));
    check_credits("the reset pulse");
    if (reset_events != events_before + 1)
      fail($sformatf("%0d port reset events for the pulse, expected 1",
                     reset_events - events_before));
  endtask

  // Grant one of two queued reads in the cycle of a one-cycle link reset request
  // The grant stage keeps popping during the reset, so the other read must be dropped unseen.
  task automatic reset_with_grant();
    bit reached;
    int unsigned grants_before;
    int unsigned passes_before;
    walk_cycles = GRANT_WALK_CYCLES;
    repeat (10) @(posedge clk);

    // Queue two reads and hold their grants back
    for (int read = 0; read < 2; read++) begin
      req_pending_tag = TAG_W'(23 + read);
      req_pending = 1'b1;
      reached = 1'b0;
      for (int waited = 0; waited < WAIT_LIMIT && !reached; waited++) begin
        @(posedge clk);
        reached = !req_pending && !lnk_hport_req_valid;
      end
    end
    reached = 1'b0;
    for (int waited = 0; waited < WAIT_LIMIT && !reached; waited++) begin
      @(posedge clk);
      reached = hport_qos_req_valid != '0;
    end
    if (!reached) begin
      fail("reads never offered to the grant stage");
      return;
    end
    repeat (DECODE_CYCLES) @(posedge clk);
    grants_before = granted.size();
    passes_before = walk_passes;
    tracker_first_cycle = -1;
    walk_start_cycle = -1;
    $display("cycle %0d: granting one of two reads with a one-cycle link reset request", cycle);
    grant_at_reset = 1'b1;
    grant_on = 1'b1;
    wait_reset_active(1'b1, reached);
    if (!reached) begin
      grant_on = 1'b0;
      fail("port reset did not start after a one-cycle request");
      return;
    end
    wait_reset_active(1'b0, reached);
    grant_on = 1'b0;
    if (!reached) begin
      fail("port reset never ended");
      return;
    end

    // Check the order: grant, tracker busy, filter pass, end of reset
    $display("cycle %0d: grant in cycle %0d, reset active from %0d, tracker busy from %0d", cycle,
             grant_cycle, reset_start_cycle, tracker_first_cycle);
    $display("cycle %0d: filter pass from cycle %0d to %0d", cycle, walk_start_cycle,
             walk_end_cycle);
    if (granted.size() != grants_before + 1)
      fail($sformatf("%0d reads granted around the reset request, expected 1",
                     granted.size() - grants_before));
    else if (reset_start_cycle != grant_cycle + 1)
      fail($sformatf("port reset started in cycle %0d, expected %0d", reset_start_cycle,
                     grant_cycle + 1));
    if (tracker_first_cycle != grant_cycle + int'(TRACKER_CYCLES))
      fail($sformatf("tracker model busy from cycle %0d, expected %0d", tracker_first_cycle,
                     grant_cycle + int'(TRACKER_CYCLES)));
    if (walk_passes != passes_before + 1) fail("no filter pass ran for the reset");
    else if (walk_start_cycle < tracker_first_cycle + int'(TRACKER_HOLD))
      fail($sformatf("filter pass started in cycle %0d, before the tracker model's busy fell",
                     walk_start_cycle));
    check_credits("the reset with a grant");
  endtask

  // Stimulus
  initial begin
    int unsigned seed;
    string test_name;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "global";

    rst_n = 1'b1;
    init_done = 1'b0;
    errors = 0;
    cycle = 0;
    drs_beats = 0;
    drs_lines = 0;
    drs_takes = 0;
    drs_hold = 1'b1;
    clear_models();
    lnk_hport_req_msg = '0;
    lnk_hport_req_valid = 1'b0;
    lnk_hport_ndr_credit = 1'b0;
    lnk_hport_drs_credit = 1'b0;
    lnk_hport_bisnp_credit = 1'b0;
    link_reset_level = 1'b0;
    link_reset_pulse = 1'b0;
    pulse_armed = 1'b0;
    grant_at_reset = 1'b0;
    walk_state = WALK_IDLE;
    walk_left = 0;
    walk_cycles = 1 + $urandom % 20;
    walk_start_cycle = -1;
    walk_end_cycle = -1;
    reset_start_cycle = -1;
    reset_end_cycle = -1;
    tracker_first_cycle = -1;
    grant_cycle = -1;
    csr_hport_reset_req = 1'b0;
    dbuf_hport_drs_valid = 1'b0;
    dbuf_hport_drs = '0;
    dbuf_hport_rdata_valid = 1'b0;
    qos_hport_req_pop = '0;
    lnk_hport_rwd_valid = 1'b0;
    lnk_hport_rwd_msg = '0;
    lnk_hport_birsp_valid = 1'b0;
    lnk_hport_birsp_msg = '0;
    lnk_hport_ndr_ready = 1'b1;
    lnk_hport_drs_ready = 1'b1;
    lnk_hport_bisnp_ready = 1'b1;
    qos_hport_rwd_pop = '0;
    dbuf_hport_slot = '0;
    dbuf_hport_wr_ready = 1'b1;
    dbuf_hport_rd_ready = 1'b1;
    dbuf_hport_rdata = '0;
    trk_hport_ndr_valid = '0;
    trk_hport_ndr = '0;
    sf_hport_bisnp_valid = '0;
    sf_hport_bisnp = '0;
    trk_hport_busy = 1'b0;
    dbuf_hport_busy = 1'b0;
    qos_hport_load_class = '0;

    // Global reset alone
    // Drop rst_n after time zero, so that the asynchronous reset sees an edge.
    $display("global reset from power-up");
    #1 rst_n = 1'b0;
    #1 check_reset_values("at power-up");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    if (req_credit != 0 || hport_lnk_req_ready) fail("port open before initialisation");
    init_done <= 1'b1;
    check_credits("the global reset");

    // Run one port reset case on the idle port, or go on with global resets
    if (test_name != "global") begin
      if (test_name == "pulse") reset_pulse_idle();
      else if (test_name == "inflight") reset_with_grant();
      else fail({"unknown test ", test_name});
      if (errors == 0) $display("PASS");
      else $display("FAIL with %0d errors", errors);
      $finish;
    end

    first_read_before_drs_credit(TAG_W'(17), SLOT_IDX_W'(9), "the global reset");
    if (reset_events != 0) fail($sformatf("%0d port reset events with no request", reset_events));

    // Hold a DRS beat at the link and queue a read
    $display("cycle %0d: global reset with a DRS beat waiting and a read queued", cycle);
    lnk_hport_drs_ready <= 1'b0;
    drs_hold = 1'b0;
    send_read(TAG_W'(40));
    repeat (DECODE_CYCLES) @(posedge clk);
    slot_data[3][0] = random_beat();
    slot_data[3][1] = random_beat();
    drs_expected.push_back('{tag: TAG_W'(40), data: slot_data[3]});
    drs_offers.push_back('{slot: SLOT_IDX_W'(3), tag: TAG_W'(40), poison: 1'b0});
    for (int waited = 0; waited < WAIT_LIMIT && !hport_lnk_drs_valid; waited++) @(posedge clk);
    if (!hport_lnk_drs_valid) fail("DRS beat of the read in flight not offered");
    req_pending_tag = TAG_W'(41);
    req_pending = 1'b1;
    repeat (3) @(posedge clk);

    // Drop rst_n between clock edges, in mid-traffic
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    clear_models();
    drs_hold = 1'b1;
    #1 check_reset_values("as rst_n falls");
    repeat (4) @(posedge clk);
    lnk_hport_drs_ready <= 1'b1;

    // Request a port reset from the link in the first cycle after the global reset
    rst_n <= 1'b1;
    link_reset_level <= 1'b1;
    repeat (2) @(posedge clk);
    init_done <= 1'b1;
    repeat (3) @(posedge clk);
    link_reset_level <= 1'b0;
    for (int waited = 0; waited < WAIT_LIMIT && hport_reset_active; waited++) @(posedge clk);
    if (hport_reset_active) fail("port reset never ended");
    check_credits("the port reset");
    if (reset_events != 1)
      fail($sformatf("%0d port reset events for one port reset, expected 1", reset_events));
    first_read_before_drs_credit(TAG_W'(41), SLOT_IDX_W'(12), "the port reset");

    if (errors == 0) $display("PASS");
    else $display("FAIL with %0d errors", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (20000) @(posedge clk);
    $display("FAIL: cycle watchdog");
    $finish;
  end

endmodule
