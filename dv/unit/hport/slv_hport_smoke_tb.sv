// Host port smoke test

module slv_hport_smoke_tb;
  import slv_pkg::*;

  // The models keep their state in variables updated in order inside one clocked block
  /* verilator lint_off BLKSEQ */

  localparam int unsigned HOST_ID = 3;
  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned BLOCK_SHIFT = 16;
  localparam int unsigned BISNP_TAGS = 1 << BI_IDX_W;
  localparam int unsigned SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned DECODE_CYCLES = 4;
  localparam int unsigned BAD_BIRSP_TAG = 5;
  localparam int unsigned OVERRUN_BIRSP_TAG = 9;

  logic clk;
  logic rst_n;
  logic synced_rst_n;
  logic port_rst_n;
  logic sync_reset;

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
  ndr_msg_t hport_lnk_ndr_msg;
  logic lnk_hport_ndr_credit;
  logic hport_lnk_drs_valid;
  logic lnk_hport_drs_ready;
  drs_msg_t hport_lnk_drs_msg;
  logic lnk_hport_drs_credit;
  logic hport_lnk_bisnp_valid;
  logic lnk_hport_bisnp_ready;
  bisnp_msg_t hport_lnk_bisnp_msg;
  logic lnk_hport_bisnp_credit;
  logic lnk_hport_reset_req;
  logic csr_hport_reset_req;
  logic hport_reset_active;
  logic init_done;
  logic [NUM_PIPES-1:0] hport_qos_req_valid;
  host_req_t [NUM_PIPES-1:0] hport_qos_req;
  logic [NUM_PIPES-1:0] qos_hport_req_pop;
  logic [NUM_PIPES-1:0] hport_qos_rwd_valid;
  host_req_t [NUM_PIPES-1:0] hport_qos_rwd;
  logic [NUM_PIPES-1:0] qos_hport_rwd_pop;
  logic [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_hport_slot;
  logic hport_dbuf_wr_valid;
  dbuf_write_t hport_dbuf_wr;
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
  logic [NUM_PIPES-1:0] hport_trk_ndr_take;
  logic [NUM_PIPES-1:0] sf_hport_bisnp_valid;
  bisnp_msg_t [NUM_PIPES-1:0] sf_hport_bisnp;
  logic [NUM_PIPES-1:0] hport_sf_bisnp_take;
  logic hport_sf_birsp_valid;
  logic [TAG_W-1:0] hport_sf_birsp_tag;
  logic trk_hport_busy;
  logic dbuf_hport_busy;
  logic sf_hport_busy;
  logic hport_sf_host_busy;
  logic [LOAD_CLASS_W-1:0] qos_hport_load_class;
  logic hport_csr_event_valid;
  event_t hport_csr_event;
  logic hport_ras_error_valid;
  error_record_t hport_ras_error;
  logic [PORT_ERROR_KINDS-1:0] hport_csr_error_pulse;

  // Reset the port through the synchronizer with +sync_reset, as the top level does
  slv_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(synced_rst_n)
  );

  assign port_rst_n = sync_reset ? synced_rst_n : rst_n;

  slv_hport #(
      .HOST_ID    (HOST_ID),
      .NUM_PIPES  (NUM_PIPES),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (port_rst_n),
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

  // Test state
  typedef enum int unsigned {
    KIND_NONE,
    KIND_READ,
    KIND_WRITE
  } kind_e;

  typedef struct {
    kind_e kind;
    op_e op;
    logic [HPA_LINE_W-1:0] line;
    logic [BEAT_W-1:0] data[2];
    logic poison;
    logic granted;
  } host_tag_t;

  typedef struct {
    int unsigned due;
    int unsigned epoch;
    logic pipe;
    logic rwd;
    host_req_t request;
  } grant_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic read;
    logic [BEAT_W-1:0] data[2];
    logic poison;
    logic [1:0] written;
    logic released;
    logic decided;
    logic refused;
  } slot_t;

  host_tag_t host_tag[NUM_TAGS];
  logic [NUM_TAGS-1:0] answer_expected;
  logic [STATUS_W-1:0] expected_status[NUM_TAGS];
  logic [SLOT_IDX_W-1:0] expected_slot[NUM_TAGS];
  logic expect_drs[NUM_TAGS];

  slot_t slot_state[SLOTS];
  logic [SLOTS-1:0] slot_busy;
  int unsigned next_slot;
  logic [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_hport_slot_next;

  ndr_ready_t ndr_queue[NUM_PIPES][$];
  logic [SLOT_IDX_W-1:0] write_slot_of_tag[NUM_TAGS];
  drs_ready_t drs_queue[$];
  grant_t grant_queue[$];
  logic [TAG_W-1:0] write_tag_of_slot[SLOTS];

  int unsigned link_credits;
  int unsigned cycle_limit;
  int unsigned req_credit;
  int unsigned rwd_credit;
  int unsigned birsp_credit;
  int unsigned ndr_grant_left;
  int unsigned drs_grant_left;
  int unsigned bisnp_grant_left;
  bit link_open;
  bit link_may_grant;
  int link_open_cycle;
  int first_open_cycle;
  int first_grant_cycle;
  int unsigned ndr_return_owed;
  int unsigned drs_return_owed;
  int unsigned bisnp_return_owed;
  logic rwd_second_beat;
  logic drs_second_beat;
  logic [TAG_W-1:0] drs_first_tag;

  logic [BISNP_TAGS-1:0] sf_pending;
  logic sf_snoop_busy;
  logic [TAG_W-1:0] host_bisnp_queue[$];
  bisnp_msg_t sf_sent[BISNP_TAGS];
  logic [BISNP_TAGS-1:0] sf_sent_valid;
  int unsigned birsp_count;
  int unsigned bisnp_sent;

  int unsigned errors;
  int unsigned cycle;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned error_responses;
  int unsigned dup_events;
  int unsigned dup_records;
  int unsigned dup_pulses;
  int unsigned other_pulses;
  int unsigned reset_events;
  int unsigned dropped_responses;
  int unsigned moves_written;
  logic traffic_on;
  logic snoops_on;
  logic host_answers;
  logic send_one;
  logic link_stall;
  logic collide_armed;
  logic collide_pending;
  int unsigned collisions;
  logic reset_on_grant;
  int unsigned reset_length;
  int unsigned resets_seen;
  logic dup_armed;
  logic dup_pending;
  logic ndr_fresh;
  logic drs_fresh;
  logic [LOAD_CLASS_W-1:0] class_previous;
  logic [LOAD_CLASS_W-1:0] drs_class_expected;
  int unsigned drs_class_checks[2];
  int unsigned drs_class_stalls;
  int unsigned drs_class_splits;
  int unsigned dup_expected;
  logic req_channel_free;
  logic rwd_channel_free;
  logic pipe_of_slot[SLOTS];
  logic [TAG_W-1:0] dup_tag;
  logic in_port_reset;
  logic pair_armed;
  logic report_watch;
  event_code_e report_codes[$];
  logic [TAG_W-1:0] report_tags[$];
  logic birsp_credited;
  logic overrun_armed;
  logic overrun_waiting;
  int unsigned overrun_pulses;
  int unsigned bad_birsp_pulses;

  // Filter's port reset pass, busy from the first cycle of a port reset until the pass is done
  typedef enum int unsigned {
    WALK_IDLE,
    WALK_WAIT,
    WALK_PASS,
    WALK_CLEAN
  } walk_e;

  walk_e walk_state;
  int unsigned walk_left;
  int unsigned walk_passes;

  assign sf_hport_busy = sf_snoop_busy || (hport_reset_active && (walk_state != WALK_CLEAN));

  // Draw a 256-bit beat
  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int word = 0; word < BEAT_W / 32; word++) beat[word*32+:32] = $urandom;
    return beat;
  endfunction

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Pick a free tag
  function automatic int pick_tag();
    int tag;
    for (int attempt = 0; attempt < 16; attempt++) begin
      tag = int'($urandom % NUM_TAGS);
      if (host_tag[tag].kind == KIND_NONE) return tag;
    end
    return -1;
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  // Hand a granted request to the tracker and buffer models
  task automatic take_grant(input logic pipe, input logic rwd, input host_req_t request,
                            input logic stale);
    logic refused;
    // A grant made before a port reset still completes inside the device
    if (stale) begin
      if (!rwd) begin
        ndr_queue[pipe].push_back('{tag: request.tag, status: STATUS_ACCESS_ERR});
      end else begin
        decide_write(pipe, request.tag, chance(50));
      end
    end else if (!rwd) begin
      if (host_tag[request.tag].kind != KIND_READ || host_tag[request.tag].granted) begin
        fail($sformatf("REQ grant of unexpected tag %0d", request.tag));
      end else begin
        if (request.op != host_tag[request.tag].op) fail("REQ op mapped wrongly");
        if (request.hpa_line != host_tag[request.tag].line) fail("REQ line changed");
        if (1'(pipe) != pipe_of_line(request.hpa_line[DPA_LINE_W-1:0], BLOCK_SHIFT, NUM_PIPES))
          fail("REQ in the wrong pipeline");
        host_tag[request.tag].granted = 1'b1;
        if (request.op == OP_BAD || chance(20)) begin
          expect_drs[request.tag] = 1'b0;
          expected_status[request.tag] = (request.op == OP_BAD) ? STATUS_OPCODE_ERR
                  : STATUS_ACCESS_ERR;
          ndr_queue[pipe].push_back('{tag: request.tag,
                                    status: status_e'(expected_status[request.tag])});
        end else begin
          while (slot_busy[next_slot] || offered(next_slot)) next_slot = (next_slot + 1) % SLOTS;
          slot_busy[next_slot] = 1'b1;
          slot_state[next_slot].tag = request.tag;
          slot_state[next_slot].read = 1'b1;
          slot_state[next_slot].data[0] = random_beat();
          slot_state[next_slot].data[1] = random_beat();
          slot_state[next_slot].poison = chance(10);
          slot_state[next_slot].written = 2'b11;
          slot_state[next_slot].released = 1'b0;
          expect_drs[request.tag] = 1'b1;
          expected_slot[request.tag] = SLOT_IDX_W'(next_slot);
          drs_queue.push_back('{slot: SLOT_IDX_W'(next_slot), tag: request.tag,
                              poison: slot_state[next_slot].poison});
          next_slot = (next_slot + 1) % SLOTS;
        end
      end
    end

    if (rwd && !stale) begin
      if (host_tag[request.tag].kind != KIND_WRITE || host_tag[request.tag].granted) begin
        fail($sformatf("RWD grant of unexpected tag %0d", request.tag));
      end else begin
        if (request.op != host_tag[request.tag].op) fail("RWD op mapped wrongly");
        if (request.hpa_line != host_tag[request.tag].line) fail("RWD line changed");
        if (1'(pipe) != pipe_of_line(request.hpa_line[DPA_LINE_W-1:0], BLOCK_SHIFT, NUM_PIPES))
          fail("RWD in the wrong pipeline");
        host_tag[request.tag].granted = 1'b1;
        refused = (request.op == OP_BAD) || chance(15);
        expect_drs[request.tag] = 1'b0;
        expected_status[request.tag] = (request.op == OP_BAD) ? STATUS_OPCODE_ERR
                : refused ? STATUS_ACCESS_ERR : STATUS_OK;
        decide_write(pipe, request.tag, refused);
      end
    end
  endtask

  // Take a write slot at its grant, as the data buffer offers it
  task automatic grant_write_slot(input logic pipe, input logic [TAG_W-1:0] tag);
    logic [SLOT_IDX_W-1:0] slot;
    slot = dbuf_hport_slot[pipe];
    if (slot_busy[slot]) fail($sformatf("slot %0d offered while busy", slot));
    slot_busy[slot] = 1'b1;
    slot_state[slot].tag = tag;
    slot_state[slot].read = 1'b0;
    slot_state[slot].written = 2'b00;
    slot_state[slot].decided = 1'b0;
    slot_state[slot].refused = 1'b0;
    write_tag_of_slot[slot] = tag;
    write_slot_of_tag[tag] = slot;
    pipe_of_slot[slot] = 1'(pipe);
  endtask

  // Answer a write once the tracker has decided it and its copy has landed; a refusal is
  // answered at once
  task automatic finish_write(input logic [SLOT_IDX_W-1:0] slot);
    if (slot_state[slot].decided && slot_state[slot].written == 2'b11) begin
      slot_busy[slot] = 1'b0;
      if (!slot_state[slot].refused) begin
        ndr_queue[pipe_of_slot[slot]].push_back('{tag: write_tag_of_slot[slot], status: STATUS_OK
                                                });
      end
    end
  endtask

  task automatic decide_write(input logic pipe, input logic [TAG_W-1:0] tag, input logic refused);
    logic [SLOT_IDX_W-1:0] slot;
    slot = write_slot_of_tag[tag];
    slot_state[slot].decided = 1'b1;
    slot_state[slot].refused = refused;
    if (refused) ndr_queue[pipe].push_back('{tag: tag, status: status_e'(expected_status[tag])});
    finish_write(slot);
  endtask

  function automatic logic offered(input int unsigned slot);
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (int'(dbuf_hport_slot[pipe]) == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Offer a free slot per pipeline, two different ones
  task automatic offer_slots();
    // Keep an offer until a grant takes it, so slots are reused no sooner than the read model expects
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (slot_busy[dbuf_hport_slot_next[pipe]] ||
          (pipe == 1 && dbuf_hport_slot_next[1] == dbuf_hport_slot_next[0])) begin
        while (slot_busy[next_slot] || (pipe == 1 && next_slot == int'(dbuf_hport_slot_next[0])))
        begin
          next_slot = (next_slot + 1) % SLOTS;
        end
        dbuf_hport_slot_next[pipe] = SLOT_IDX_W'(next_slot);
        next_slot = (next_slot + 1) % SLOTS;
      end
    end
    dbuf_hport_slot <= dbuf_hport_slot_next;
  endtask

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Forget the host's state at a port reset
  task automatic host_reset();
    resets_seen++;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (host_tag[tag].kind != KIND_NONE) dropped_responses++;
      host_tag[tag].kind   = KIND_NONE;
      answer_expected[tag] = 1'b0;
    end
    req_credit = 0;
    rwd_credit = 0;
    birsp_credit = 0;
    link_open = 1'b0;
    ndr_grant_left = 0;
    drs_grant_left = 0;
    bisnp_grant_left = 0;
    ndr_return_owed = 0;
    drs_return_owed = 0;
    bisnp_return_owed = 0;
    rwd_second_beat = 1'b0;
    drs_second_beat = 1'b0;
    host_bisnp_queue.delete();
    sf_sent_valid = '0;
    lnk_hport_req_valid   <= 1'b0;
    lnk_hport_rwd_valid   <= 1'b0;
    lnk_hport_birsp_valid <= 1'b0;
    dup_pending = 1'b0;
    collide_pending = 1'b0;
  endtask

  // Host, link, grant, tracker and buffer models
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle == cycle_limit) begin
        fail("test did not finish");
        $display("FAIL");
        $finish;
      end

      // Link block credits to and from the device
      if (hport_lnk_req_credit && !link_open && !hport_reset_active) begin
        link_open = 1'b1;
        link_open_cycle = cycle;
        if (first_open_cycle < 0) first_open_cycle = cycle;
      end
      if (hport_lnk_req_credit) req_credit++;
      if (hport_lnk_rwd_credit) rwd_credit++;
      if (hport_lnk_birsp_credit) birsp_credit++;

      // Request a one-cycle register reset right after a grant
      csr_hport_reset_req <= 1'b0;
      if (reset_on_grant && ((hport_qos_req_valid & qos_hport_req_pop) != '0)) begin
        reset_on_grant = 1'b0;
        csr_hport_reset_req <= 1'b1;
        $display("cycle %0d: register reset in the cycle after a grant", cycle);
      end

      // A grant is busy towards the filter until the tracker model holds it
      if (grant_queue.size() != 0 && !hport_sf_host_busy)
        fail("host busy low towards the filter with a grant not yet in the tracker");
      if (trk_hport_busy && !hport_sf_host_busy)
        fail("host busy low towards the filter while the tracker holds a request");

      // Filter's pass starts once no request of the host can reach the filter
      case (walk_state)
        WALK_IDLE: if (hport_reset_active) walk_state <= WALK_WAIT;
        WALK_WAIT: begin
          if (hport_reset_active && !hport_sf_host_busy) begin
            if (grant_queue.size() != 0 || trk_hport_busy)
              fail("filter pass started with a request of the host still on its way");
            walk_state <= WALK_PASS;
            walk_left <= 1 + $urandom % 40;
          end
        end
        WALK_PASS: begin
          walk_left <= walk_left - 1;
          if (walk_left <= 1) begin
            walk_state <= WALK_CLEAN;
            walk_passes++;
          end
        end
        default: if (!hport_reset_active) walk_state <= WALK_IDLE;
      endcase
      if (!hport_reset_active && (walk_state == WALK_WAIT || walk_state == WALK_PASS))
        fail("port reset ended before the filter's pass");

      // Grant stage pops reach the tracker after the decode stages
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (hport_qos_req_valid[pipe] && qos_hport_req_pop[pipe]) begin
          grant_queue.push_back('{due: cycle + DECODE_CYCLES, epoch: resets_seen, pipe: 1'(pipe),
                                rwd: 1'b0, request: hport_qos_req[pipe]});
        end
        if (hport_qos_rwd_valid[pipe] && qos_hport_rwd_pop[pipe]) begin
          grant_write_slot(1'(pipe), hport_qos_rwd[pipe].tag);
          grant_queue.push_back('{due: cycle + DECODE_CYCLES, epoch: resets_seen, pipe: 1'(pipe),
                                rwd: 1'b1, request: hport_qos_rwd[pipe]});
        end
      end
      if (hport_reset_active) begin
        reset_length++;
        if (reset_length == 5000) begin
          fail("port reset never ended");
          $display("FAIL");
          $finish;
        end
      end else begin
        reset_length = 0;
      end
      if (hport_reset_active && !in_port_reset) begin
        in_port_reset = 1'b1;
        $display("cycle %0d: port reset active, dropping host state", cycle);
        host_reset();
      end
      if (!hport_reset_active && in_port_reset) begin
        in_port_reset = 1'b0;
        ndr_grant_left = link_credits;
        drs_grant_left = link_credits;
        bisnp_grant_left = link_credits;
        $display("cycle %0d: port reset done", cycle);
      end

      // REQ transfer; a duplicate whose tag was answered meanwhile is a new request
      req_channel_free = !lnk_hport_req_valid || hport_lnk_req_ready;
      rwd_channel_free = rwd_second_beat ? (lnk_hport_rwd_valid && hport_lnk_rwd_ready)
          : !lnk_hport_rwd_valid;
      if (lnk_hport_req_valid && hport_lnk_req_ready) begin
        req_credit--;
        if (dup_pending && answer_expected[lnk_hport_req_msg.tag]) begin
          dup_pending = 1'b0;
          dup_expected++;
        end else begin
          if (dup_pending) dup_armed = 1'b1;
          dup_pending = 1'b0;
          answer_expected[lnk_hport_req_msg.tag] = 1'b1;
          host_tag[lnk_hport_req_msg.tag].kind = KIND_READ;
          host_tag[lnk_hport_req_msg.tag].line = lnk_hport_req_msg.addr;
          host_tag[lnk_hport_req_msg.tag].granted = 1'b0;
          host_tag[lnk_hport_req_msg.tag].op = (lnk_hport_req_msg.opcode == 3'd0) ? OP_RDNC
              : (lnk_hport_req_msg.opcode == 3'd1) ? OP_RDS
              : (lnk_hport_req_msg.opcode == 3'd2) ? OP_RDE : OP_BAD;
        end
        lnk_hport_req_valid <= 1'b0;
      end

      // RWD transfers
      if (lnk_hport_rwd_valid && hport_lnk_rwd_ready) begin
        if (!rwd_second_beat) begin
          if (collide_pending) begin
            if (lnk_hport_rwd_msg.tag != dup_tag || !(lnk_hport_req_valid && hport_lnk_req_ready))
              fail("REQ and RWD with one tag did not transfer together");
            collide_pending = 1'b0;
            collisions++;
            dup_expected++;
          end
          rwd_credit--;
          rwd_second_beat = 1'b1;
          lnk_hport_rwd_msg.data   <= host_tag[lnk_hport_rwd_msg.tag].data[1];
          lnk_hport_rwd_msg.last   <= 1'b1;
          lnk_hport_rwd_msg.poison <= host_tag[lnk_hport_rwd_msg.tag].poison && chance(50);
          if (chance(40)) lnk_hport_rwd_valid <= 1'b0;
        end else begin
          rwd_second_beat = 1'b0;
          lnk_hport_rwd_valid <= 1'b0;
        end
      end

      // Resume an RWD after a gap between its beats
      if (rwd_second_beat && !lnk_hport_rwd_valid && !in_port_reset && chance(40)) begin
        lnk_hport_rwd_valid <= 1'b1;
      end

      // A BIRSP sent with a credit waits only during a port reset
      if (lnk_hport_birsp_valid && birsp_credited && !hport_lnk_birsp_ready && !hport_reset_active)
        fail("BIRSP ready low while the host holds a credit");

      // BIRSP transfer
      if (lnk_hport_birsp_valid && hport_lnk_birsp_ready) begin
        // The BIAck sent without a credit takes the first credit the port returns. A strobe in the
        // transfer cycle is counted above but is not yet held by the host.
        if (overrun_waiting) begin
          overrun_waiting = 1'b0;
          if (birsp_credit == 32'(hport_lnk_birsp_credit))
            fail("BIAck without a credit accepted before a credit came back");
          else
            $display("cycle %0d: BIAck without a credit accepted after a credit came back", cycle);
        end
        birsp_credit--;
        lnk_hport_birsp_valid <= 1'b0;
      end

      // Send a REQ, now and then reusing an outstanding tag
      if (!in_port_reset && (traffic_on || send_one) && req_channel_free && req_credit > 0
          && chance(
              40
          )) begin
        int tag;
        send_one = 1'b0;
        for (int index = 0; index < NUM_TAGS; index++) begin
          if (dup_armed && answer_expected[index] && host_tag[index].granted && !dup_pending) begin
            dup_pending = 1'b1;
            dup_tag = TAG_W'(index);
          end
        end
        if (dup_pending) begin
          dup_armed = 1'b0;
          lnk_hport_req_valid <= 1'b1;
          lnk_hport_req_msg.tag <= dup_tag;
          lnk_hport_req_msg.opcode <= 3'd0;
          lnk_hport_req_msg.addr <= HPA_LINE_W'($urandom);
          $display("cycle %0d: sending REQ with outstanding tag %0d", cycle, dup_tag);

          // Both channels hold a credit, so the BIRSP transfers with the REQ
          if (pair_armed && !lnk_hport_birsp_valid && birsp_credit > 0) begin
            pair_armed = 1'b0;
            birsp_credited = 1'b1;
            lnk_hport_birsp_valid <= 1'b1;
            lnk_hport_birsp_msg.tag <= TAG_W'(BAD_BIRSP_TAG);
            lnk_hport_birsp_msg.opcode <= BIRSP_BIACK;
            $display("cycle %0d: sending a BIAck for tag %0d with no BISNP", cycle, BAD_BIRSP_TAG);
          end
        end else begin
          tag = pick_tag();
          if (tag >= 0) begin
            host_tag[tag].kind = KIND_READ;
            host_tag[tag].granted = 1'b0;
            answer_expected[tag] = 1'b1;
            lnk_hport_req_valid <= 1'b1;
            lnk_hport_req_msg.tag <= TAG_W'(tag);
            lnk_hport_req_msg.opcode <= chance(5) ? 3'd5 : 3'($urandom % 3);
            lnk_hport_req_msg.addr <= HPA_LINE_W'({$urandom, $urandom});

            // Both channels hold a credit, so both transfer next cycle and the REQ wins the tag
            if (collide_armed && rwd_channel_free && !rwd_second_beat && rwd_credit > 0) begin
              collide_armed = 1'b0;
              collide_pending = 1'b1;
              dup_tag = TAG_W'(tag);
              lnk_hport_rwd_valid <= 1'b1;
              lnk_hport_rwd_msg.tag <= TAG_W'(tag);
              lnk_hport_rwd_msg.opcode <= 3'd0;
              lnk_hport_rwd_msg.addr <= HPA_LINE_W'({$urandom, $urandom});
              lnk_hport_rwd_msg.data <= random_beat();
              lnk_hport_rwd_msg.poison <= 1'b0;
              lnk_hport_rwd_msg.last <= 1'b0;
              $display("cycle %0d: sending REQ and RWD with one tag %0d", cycle, tag);
            end
          end
        end
      end

      // Send an RWD
      if (!in_port_reset && traffic_on && rwd_channel_free && !collide_pending && rwd_credit > 0
          && chance(
              30
          )) begin
        int tag;
        tag = pick_tag();
        if (tag >= 0) begin
          host_tag[tag].kind = KIND_WRITE;
          host_tag[tag].granted = 1'b0;
          host_tag[tag].data[0] = random_beat();
          host_tag[tag].data[1] = random_beat();
          host_tag[tag].poison = chance(10);
          host_tag[tag].line = HPA_LINE_W'({$urandom, $urandom});
          host_tag[tag].op = chance(5) ? OP_BAD : (chance(50) ? OP_WRNC : OP_WRBACK);
          answer_expected[tag] = 1'b1;
          lnk_hport_rwd_valid <= 1'b1;
          lnk_hport_rwd_msg.tag <= TAG_W'(tag);
          lnk_hport_rwd_msg.opcode <= (host_tag[tag].op == OP_BAD) ? 3'd6
              : (host_tag[tag].op == OP_WRNC) ? 3'd0 : 3'd1;
          lnk_hport_rwd_msg.addr <= host_tag[tag].line;
          lnk_hport_rwd_msg.data <= host_tag[tag].data[0];
          lnk_hport_rwd_msg.poison <= host_tag[tag].poison;
          lnk_hport_rwd_msg.last <= 1'b0;
        end
      end

      // Answer snoops
      if (!in_port_reset && host_answers && !lnk_hport_birsp_valid && birsp_credit > 0
          && host_bisnp_queue.size() != 0 && chance(
              30
          )) begin
        birsp_credited = 1'b1;
        lnk_hport_birsp_valid <= 1'b1;
        lnk_hport_birsp_msg.tag <= host_bisnp_queue.pop_front();
        lnk_hport_birsp_msg.opcode <= BIRSP_BIACK;
      end

      // Offer a BIAck during a port reset, so it is still waiting without a credit as the port opens
      if (overrun_armed && in_port_reset && hport_reset_active && !lnk_hport_birsp_valid) begin
        overrun_armed   = 1'b0;
        overrun_waiting = 1'b1;
        birsp_credited  = 1'b0;
        lnk_hport_birsp_valid <= 1'b1;
        lnk_hport_birsp_msg.tag <= TAG_W'(OVERRUN_BIRSP_TAG);
        lnk_hport_birsp_msg.opcode <= BIRSP_BIACK;
        $display("cycle %0d: sending a BIAck for tag %0d with no BIRSP credit", cycle,
                 OVERRUN_BIRSP_TAG);
      end

      // An NDR or a DRS beat carries the load class of the cycle before it was first offered, and a
      // stalled DRS beat keeps it
      if (hport_lnk_ndr_valid && ndr_fresh && hport_lnk_ndr_msg.load_class != class_previous) begin
        fail("NDR load class is not the class at its load");
      end
      if (hport_lnk_drs_valid && drs_fresh) begin
        if (drs_second_beat && class_previous != drs_class_expected) drs_class_splits++;
        drs_class_expected = class_previous;
        drs_class_checks[drs_second_beat]++;
        if (!lnk_hport_drs_ready) drs_class_stalls++;
      end
      if (hport_lnk_drs_valid && hport_lnk_drs_msg.load_class != drs_class_expected) begin
        fail($sformatf(
             "DRS tag %0d beat %0d %s with load class %0d, expected %0d",
             hport_lnk_drs_msg.tag,
             drs_second_beat,
             drs_fresh ? string'("first offered") : string'("stalled"),
             hport_lnk_drs_msg.load_class,
             drs_class_expected
             ));
      end
      ndr_fresh = !hport_lnk_ndr_valid || lnk_hport_ndr_ready;
      drs_fresh = !hport_lnk_drs_valid || lnk_hport_drs_ready;
      class_previous = qos_hport_load_class;

      // NDR and DRS arrive at the host
      if (hport_lnk_ndr_valid && lnk_hport_ndr_ready) begin
        logic [TAG_W-1:0] tag;
        tag = hport_lnk_ndr_msg.tag;
        ndr_return_owed++;
        if (!answer_expected[tag] || expect_drs[tag]) begin
          fail($sformatf("NDR for tag %0d that expects no NDR", tag));
        end else if (hport_lnk_ndr_msg.status != expected_status[tag]) begin
          fail($sformatf(
               "NDR tag %0d status %0d, expected %0d",
               tag,
               hport_lnk_ndr_msg.status,
               expected_status[tag]
               ));
        end
        if (host_tag[tag].kind == KIND_WRITE && expected_status[tag] == STATUS_OK) writes_done++;
        else error_responses++;
        answer_expected[tag] = 1'b0;
        host_tag[tag].kind   = KIND_NONE;
      end

      if (hport_lnk_drs_valid && lnk_hport_drs_ready) begin
        logic [TAG_W-1:0] tag;
        logic [SLOT_IDX_W-1:0] slot;
        tag  = hport_lnk_drs_msg.tag;
        slot = expected_slot[tag];
        if (!answer_expected[tag] || !expect_drs[tag]) begin
          fail($sformatf("DRS for tag %0d that expects no DRS", tag));
        end else begin
          if (hport_lnk_drs_msg.data != slot_state[slot].data[drs_second_beat]) begin
            fail($sformatf("DRS tag %0d beat %0d data mismatch", tag, drs_second_beat));
          end
          if (hport_lnk_drs_msg.poison != slot_state[slot].poison) begin
            fail($sformatf("DRS tag %0d poison %0d", tag, hport_lnk_drs_msg.poison));
          end
          if (hport_lnk_drs_msg.last != drs_second_beat) fail("DRS last flag wrong");
          if (drs_second_beat && tag != drs_first_tag) fail("DRS beats of different tags");
        end
        if (drs_second_beat) begin
          drs_return_owed++;
          answer_expected[tag] = 1'b0;
          host_tag[tag].kind   = KIND_NONE;
          reads_done++;
        end
        drs_first_tag   = tag;
        drs_second_beat = !drs_second_beat;
      end

      if (hport_lnk_bisnp_valid && lnk_hport_bisnp_ready) begin
        logic [BI_IDX_W-1:0] tag;
        tag = hport_lnk_bisnp_msg.tag[BI_IDX_W-1:0];
        if (hport_lnk_bisnp_msg.tag >= TAG_W'(BISNP_TAGS) || !sf_sent_valid[tag]) begin
          fail("BISNP that the filter did not send");
        end else if (hport_lnk_bisnp_msg != sf_sent[tag]) begin
          fail("BISNP changed on its way");
        end
        sf_sent_valid[tag] = 1'b0;
        bisnp_return_owed++;
        host_bisnp_queue.push_back(hport_lnk_bisnp_msg.tag);
      end

      // Link block returns and grants device-to-host credits
      lnk_hport_ndr_credit   <= 1'b0;
      lnk_hport_drs_credit   <= 1'b0;
      lnk_hport_bisnp_credit <= 1'b0;
      // Grant only from the cycle after the port's first REQ credit, and with +sync_reset in exactly
      // that cycle
      link_may_grant = !hport_reset_active && !in_port_reset && link_open;
      if (link_may_grant && (chance(60) || (sync_reset && cycle == link_open_cycle))) begin
        if (first_grant_cycle < 0) first_grant_cycle = cycle;
        if (ndr_grant_left > 0 || ndr_return_owed > 0) begin
          lnk_hport_ndr_credit <= 1'b1;
          if (ndr_grant_left > 0) ndr_grant_left--;
          else ndr_return_owed--;
        end
        if (drs_grant_left > 0 || drs_return_owed > 0) begin
          lnk_hport_drs_credit <= 1'b1;
          if (drs_grant_left > 0) drs_grant_left--;
          else drs_return_owed--;
        end
        if (bisnp_grant_left > 0 || bisnp_return_owed > 0) begin
          lnk_hport_bisnp_credit <= 1'b1;
          if (bisnp_grant_left > 0) bisnp_grant_left--;
          else bisnp_return_owed--;
        end
      end
      lnk_hport_ndr_ready   <= !link_stall && chance(70);
      lnk_hport_drs_ready   <= !link_stall && chance(70);
      lnk_hport_bisnp_ready <= !link_stall && chance(70);

      // Deliver due grants
      while (grant_queue.size() != 0 && grant_queue[0].due <= cycle) begin
        grant_t grant;
        grant = grant_queue.pop_front();
        take_grant(grant.pipe, grant.rwd, grant.request, grant.epoch != resets_seen);
      end

      // Tracker offers NDRs
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (hport_trk_ndr_take[pipe]) void'(ndr_queue[pipe].pop_front());
      end

      // Data buffer writes
      if (hport_dbuf_wr_valid && dbuf_hport_wr_ready) begin
        logic [SLOT_IDX_W-1:0] slot;
        logic [TAG_W-1:0] tag;
        slot = hport_dbuf_wr.slot;
        tag  = write_tag_of_slot[slot];
        if (!slot_busy[slot] || slot_state[slot].read) begin
          fail($sformatf("write to slot %0d that is not a write slot", slot));
        end else if (slot_state[slot].written[hport_dbuf_wr.beat]) begin
          fail($sformatf("beat %0d of slot %0d written twice", hport_dbuf_wr.beat, slot));
        end else begin
          if (!in_port_reset && host_tag[tag].kind == KIND_WRITE) begin
            if (hport_dbuf_wr.data != host_tag[tag].data[hport_dbuf_wr.beat]) begin
              fail($sformatf("write tag %0d beat %0d data mismatch", tag, hport_dbuf_wr.beat));
            end
            if (hport_dbuf_wr.poison != host_tag[tag].poison) begin
              fail(
                  $sformatf(
                  "write tag %0d beat %0d poison %0d", tag, hport_dbuf_wr.beat, hport_dbuf_wr.poison
                  ));
            end
          end
          slot_state[slot].written[hport_dbuf_wr.beat] = 1'b1;
          if (slot_state[slot].written == 2'b11) begin
            moves_written++;
            finish_write(slot);
          end
        end
      end
      dbuf_hport_wr_ready <= chance(70);

      // Data buffer candidates and reads
      if (hport_dbuf_drs_take) void'(drs_queue.pop_front());
      dbuf_hport_rdata_valid <= 1'b0;
      if (hport_dbuf_rd_valid && dbuf_hport_rd_ready) begin
        logic [SLOT_IDX_W-1:0] slot;
        slot = hport_dbuf_rd.slot;
        if (!slot_busy[slot] || !slot_state[slot].read) begin
          fail($sformatf("read of slot %0d that holds no read", slot));
        end
        if (hport_dbuf_rd.release_slot != hport_dbuf_rd.beat) fail("release not on beat 1");
        dbuf_hport_rdata_valid  <= 1'b1;
        dbuf_hport_rdata.data   <= slot_state[slot].data[hport_dbuf_rd.beat];
        dbuf_hport_rdata.poison <= slot_state[slot].poison;
        if (hport_dbuf_rd.release_slot) slot_busy[slot] = 1'b0;
      end
      dbuf_hport_rd_ready <= chance(75);
      offer_slots();

      // Snoop filter
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (hport_sf_bisnp_take[pipe]) begin
          logic [BI_IDX_W-1:0] tag;
          tag = sf_hport_bisnp[pipe].tag[BI_IDX_W-1:0];
          if (!in_port_reset && !hport_reset_active) begin
            sf_sent[tag] = sf_hport_bisnp[pipe];
            sf_sent_valid[tag] = 1'b1;
          end
          sf_pending[tag] = 1'b1;
          bisnp_sent++;
          sf_hport_bisnp_valid[pipe] <= 1'b0;
        end
      end
      if (hport_sf_birsp_valid) begin
        if (!sf_pending[hport_sf_birsp_tag[BI_IDX_W-1:0]]) begin
          fail($sformatf("BIRSP for tag %0d that was not sent", hport_sf_birsp_tag));
        end
        sf_pending[hport_sf_birsp_tag[BI_IDX_W-1:0]] = 1'b0;
        birsp_count++;
      end
      // Each pipeline offers snoops with its own half of the tags
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (snoops_on && !sf_hport_bisnp_valid[pipe] && !hport_sf_bisnp_take[pipe] && chance(
                15
            )) begin
          logic [BI_IDX_W-1:0] tag;
          tag = {1'(pipe), BI_LOCAL_W'($urandom)};
          if (!sf_pending[tag]) begin
            sf_hport_bisnp_valid[pipe] <= 1'b1;
            sf_hport_bisnp[pipe].tag <= TAG_W'(tag);
            sf_hport_bisnp[pipe].opcode <= BISNP_BIINV;
            sf_hport_bisnp[pipe].addr <= HPA_LINE_W'({$urandom, $urandom});
          end
        end
      end

      // Protocol records
      if (report_watch) begin
        if (hport_csr_event_valid) report_codes.push_back(hport_csr_event.code);
        if (hport_ras_error_valid) report_tags.push_back(hport_ras_error.tag);
        if (hport_csr_event_valid && hport_csr_event.host != HOST_W'(HOST_ID))
          fail("event host wrong");
        if (hport_ras_error_valid && (hport_ras_error.code != ERR_PROTOCOL
            || hport_ras_error.host != HOST_W'(HOST_ID))) begin
          fail("unexpected error record");
        end
      end else if (hport_csr_event_valid) begin
        if (hport_csr_event.host != HOST_W'(HOST_ID)) fail("event host wrong");
        case (hport_csr_event.code)
          EVT_DUP_TAG: begin
            dup_events++;
            if (hport_csr_event.info[TAG_W-1:0] != dup_tag) fail("dup event tag wrong");
          end
          EVT_PORT_RESET: reset_events++;
          default: fail($sformatf("unexpected event %0d", hport_csr_event.code));
        endcase
      end
      if (hport_ras_error_valid && !report_watch) begin
        if (hport_ras_error.code != ERR_PROTOCOL || hport_ras_error.tag != dup_tag
            || hport_ras_error.host != HOST_W'(HOST_ID) || hport_ras_error.mport != '0
            || hport_ras_error.mem_line != '0) begin
          fail("unexpected error record");
        end
        dup_records++;
      end

      // Error counter pulses
      dup_pulses += $countones(
          hport_csr_error_pulse & PORT_ERROR_KINDS'((1 << PORT_ERR_REQ_DUP) | (1 << PORT_ERR_RWD_DUP))
      );
      other_pulses += $countones(
          hport_csr_error_pulse & ~PORT_ERROR_KINDS'((1 << PORT_ERR_REQ_DUP) | (1 << PORT_ERR_RWD_DUP))
      );
      overrun_pulses += 32'(hport_csr_error_pulse[PORT_ERR_BIRSP_OVERRUN]);
      bad_birsp_pulses += 32'(hport_csr_error_pulse[PORT_ERR_BIRSP_BAD]);

      qos_hport_load_class <= LOAD_CLASS_W'($urandom);

      // Offer queue heads and busy flags for the next cycle
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        trk_hport_ndr_valid[pipe] <= ndr_queue[pipe].size() != 0;
        trk_hport_ndr[pipe] <= (ndr_queue[pipe].size() != 0) ? ndr_queue[pipe][0] : '0;
      end
      dbuf_hport_drs_valid <= drs_queue.size() != 0;
      dbuf_hport_drs <= (drs_queue.size() != 0) ? drs_queue[0] : '0;
      // A grant shows in the tracker's busy flag only once it has reached the tracker model
      begin
        logic busy;
        busy = 1'b0;
        for (int pipe = 0; pipe < NUM_PIPES; pipe++) busy |= ndr_queue[pipe].size() != 0;
        for (int slot = 0; slot < SLOTS; slot++) busy |= slot_busy[slot] && !slot_state[slot].read;
        trk_hport_busy <= busy;
      end
      dbuf_hport_busy <= (slot_busy != '0);
      sf_snoop_busy   <= (sf_pending != '0);
    end
  end

  // Grant stage pops valid heads at random
  always @(negedge clk) begin
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      qos_hport_req_pop[pipe] <= hport_qos_req_valid[pipe] && chance(60);
      qos_hport_rwd_pop[pipe] <= hport_qos_rwd_valid[pipe] && chance(60);
    end
  end

  // Reset the port from the link block or a register, then check the credits come back
  task automatic port_reset(input logic from_link, input int unsigned length);
    host_answers = 1'b0;
    repeat (20) @(posedge clk);

    // Stall the link so responses wait in the output registers as a link reset starts
    link_stall = from_link;
    repeat (10) @(posedge clk);
    if (from_link) $display("cycle %0d: requesting port reset from the link", cycle);
    else $display("cycle %0d: requesting port reset from a register", cycle);
    if (from_link) begin
      lnk_hport_reset_req <= 1'b1;
      repeat (length) @(posedge clk);
      lnk_hport_reset_req <= 1'b0;
    end else begin
      reset_on_grant = 1'b1;
      wait (!reset_on_grant);
    end
    traffic_on = 1'b0;
    wait (hport_reset_active);
    repeat (2) @(posedge clk);
    link_stall = 1'b0;
    wait (!hport_reset_active);
    repeat (20) @(posedge clk);
    if (req_credit != REQ_CREDITS || rwd_credit != RWD_CREDITS || birsp_credit != BIRSP_CREDITS)
      fail($sformatf("credits after port reset %0d %0d %0d", req_credit, rwd_credit, birsp_credit));
    host_answers = 1'b1;
    traffic_on   = 1'b1;
  endtask

  // Stop traffic and wait for every answer, with the link credits granted after the global reset
  task automatic drain_from_global_reset();
    int unsigned waited;
    int unsigned tags_left;
    int unsigned snoops_left;
    traffic_on = 1'b0;
    snoops_on = 1'b0;
    waited = 0;
    while (waited < 3000 && (answer_expected != '0 || sf_pending != '0)) begin
      @(posedge clk);
      waited++;
    end
    tags_left   = $countones(answer_expected);
    snoops_left = $countones(sf_pending);
    if (tags_left != 0 || snoops_left != 0)
      fail($sformatf(
           "%0d tags and %0d snoops unanswered before the first port reset", tags_left, snoops_left
           ));
    else
      $display("cycle %0d: every answer back on the credits granted after the global reset", cycle);
    traffic_on = 1'b1;
    snoops_on  = 1'b1;
  endtask

  // Reset an otherwise idle port in the cycle after its only grant
  task automatic reset_after_lone_grant();
    traffic_on = 1'b0;
    snoops_on  = 1'b0;
    repeat (3000) begin
      @(posedge clk);
      if (answer_expected == '0 && sf_pending == '0 && grant_queue.size() == 0
          && !trk_hport_busy && !dbuf_hport_busy)
        break;
    end
    repeat (10) @(posedge clk);
    $display("cycle %0d: idle port, sending one request and resetting after its grant", cycle);
    reset_on_grant = 1'b1;
    send_one = 1'b1;
    wait (!reset_on_grant);
    wait (hport_reset_active);
    wait (!hport_reset_active);
    repeat (40) @(posedge clk);
    if (req_credit != REQ_CREDITS || rwd_credit != RWD_CREDITS || birsp_credit != BIRSP_CREDITS)
      fail($sformatf("credits after port reset %0d %0d %0d", req_credit, rwd_credit, birsp_credit));
    traffic_on = 1'b1;
    snoops_on  = 1'b1;
  endtask

  // Report a lone duplicate, then a duplicate and a bad BIRSP of one cycle
  // The responses wait at the stalled link, so the granted tag stays outstanding. The
  // duplicate's source was served last, so round-robin sends the bad BIRSP first.
  task automatic report_order();
    int tag;
    link_stall   = 1'b1;
    report_watch = 1'b1;
    send_one     = 1'b1;
    tag          = -1;
    repeat (2000) begin
      @(posedge clk);
      for (int index = 0; index < NUM_TAGS; index++) begin
        if (answer_expected[index] && host_tag[index].granted) tag = index;
      end
      if (tag >= 0) break;
    end
    if (tag < 0) begin
      fail("REQ for the report order never granted");
      return;
    end
    $display("cycle %0d: tag %0d granted, sending a lone duplicate", cycle, tag);
    dup_armed = 1'b1;
    send_one  = 1'b1;
    repeat (500) begin
      @(posedge clk);
      if (report_codes.size() != 0) break;
    end
    repeat (10) @(posedge clk);
    $display("cycle %0d: sending a duplicate and a bad BIRSP together", cycle);
    pair_armed = 1'b1;
    dup_armed  = 1'b1;
    send_one   = 1'b1;
    repeat (500) begin
      @(posedge clk);
      if (report_codes.size() >= 3) break;
    end
    repeat (10) @(posedge clk);
    if (report_codes.size() != 3 || report_tags.size() != 3) begin
      fail($sformatf(
           "%0d events and %0d records for the report order, expected 3 each",
           report_codes.size(),
           report_tags.size()
           ));
    end else begin
      if (report_codes[0] != EVT_DUP_TAG || report_tags[0] != TAG_W'(tag))
        fail("lone duplicate not reported");
      if (report_codes[1] != EVT_BAD_BIRSP || report_tags[1] != TAG_W'(BAD_BIRSP_TAG))
        fail($sformatf(
             "bad BIRSP not reported ahead of the duplicate (event %0d, record tag %0d)",
             report_codes[1],
             report_tags[1]
             ));
      if (report_codes[2] != EVT_DUP_TAG || report_tags[2] != TAG_W'(tag))
        fail($sformatf(
             "duplicate not reported after the bad BIRSP (event %0d, record tag %0d)",
             report_codes[2],
             report_tags[2]
             ));
    end
  endtask

  // Reset the port with a BIAck waiting that holds no BIRSP credit, then answer snoops again
  // Every back-invalidate is answered during the reset, so the BIAck is also a bad BIRSP.
  task automatic birsp_overrun();
    int unsigned overrun_before;
    int unsigned bad_before;
    int unsigned pulses_before;
    int unsigned answers_before;
    int unsigned overruns;
    int unsigned bad_birsps;
    int unsigned port_resets;
    int unsigned errors_before;
    traffic_on   = 1'b0;
    snoops_on    = 1'b0;
    host_answers = 1'b0;
    link_stall   = 1'b0;
    repeat (20) @(posedge clk);

    // Watch the reports of this phase alone
    report_codes.delete();
    report_tags.delete();
    report_watch = 1'b1;
    overrun_before = overrun_pulses;
    bad_before = bad_birsp_pulses;
    pulses_before = dup_pulses + other_pulses;
    errors_before = errors;

    // Reset from the link and offer the BIAck while the port is in reset
    $display("cycle %0d: port reset with a BIAck offered before the BIRSP credits return", cycle);
    overrun_armed = 1'b1;
    lnk_hport_reset_req <= 1'b1;
    repeat (6) @(posedge clk);
    lnk_hport_reset_req <= 1'b0;
    repeat (3000) begin
      @(posedge clk);
      if (!overrun_armed && !overrun_waiting) break;
    end
    if (overrun_armed || overrun_waiting) begin
      fail("BIAck without a credit never accepted");
      return;
    end

    // Answer new snoops on the returned credits
    answers_before = birsp_count;
    host_answers = 1'b1;
    snoops_on = 1'b1;
    repeat (3000) begin
      @(posedge clk);
      if (birsp_count >= answers_before + 4) break;
    end
    snoops_on = 1'b0;
    repeat (2000) begin
      @(posedge clk);
      if (sf_pending == '0 && !lnk_hport_birsp_valid) break;
    end
    repeat (20) @(posedge clk);

    // Check credits, reports and counter pulses
    if (birsp_count < answers_before + 4)
      fail($sformatf(
           "%0d BIAcks accepted after the overrun, expected 4", birsp_count - answers_before));
    if (sf_pending != '0) fail("snoops never answered after the overrun");
    if (birsp_credit != BIRSP_CREDITS)
      fail($sformatf(
           "%0d BIRSP credits after the overrun, expected %0d", birsp_credit, BIRSP_CREDITS));
    overruns = 0;
    bad_birsps = 0;
    port_resets = 0;
    foreach (report_codes[index]) begin
      if (report_codes[index] == EVT_CREDIT_OVERRUN) overruns++;
      if (report_codes[index] == EVT_BAD_BIRSP) bad_birsps++;
      if (report_codes[index] == EVT_PORT_RESET) port_resets++;
    end
    if (report_codes.size() != 3 || overruns != 1 || bad_birsps != 1 || port_resets != 1)
      fail($sformatf(
           "%0d events (%0d overrun, %0d bad BIRSP, %0d port reset), expected one of each",
           report_codes.size(),
           overruns,
           bad_birsps,
           port_resets
           ));
    if (report_tags.size() != 2)
      fail($sformatf("%0d error records, expected 2", report_tags.size()));
    foreach (report_tags[index]) begin
      if (report_tags[index] != TAG_W'(OVERRUN_BIRSP_TAG))
        fail($sformatf("error record tag %0d, expected %0d", report_tags[index], OVERRUN_BIRSP_TAG
             ));
    end
    if (overrun_pulses - overrun_before != 1 || bad_birsp_pulses - bad_before != 1
        || dup_pulses + other_pulses - pulses_before != 2)
      fail($sformatf(
           "%0d overrun and %0d bad BIRSP pulses of %0d, expected one each",
           overrun_pulses - overrun_before,
           bad_birsp_pulses - bad_before,
           dup_pulses + other_pulses - pulses_before
           ));
    if (errors == errors_before)
      $display(
          "cycle %0d: BIRSP overrun reported once and %0d BIAcks accepted after it",
          cycle,
          birsp_count - answers_before
      );
  endtask

  // Stimulus
  initial begin
    int unsigned cycles;
    int unsigned seed;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    if (!$value$plusargs("link_credits=%d", link_credits)) link_credits = 3;
    cycle_limit = 2 * cycles + 20000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    sync_reset = $test$plusargs("sync_reset");

    rst_n = 1'b0;
    init_done = 1'b0;
    lnk_hport_reset_req = 1'b0;
    csr_hport_reset_req = 1'b0;
    lnk_hport_req_valid = 1'b0;
    lnk_hport_req_msg = '0;
    lnk_hport_rwd_valid = 1'b0;
    lnk_hport_rwd_msg = '0;
    lnk_hport_birsp_valid = 1'b0;
    lnk_hport_birsp_msg = '0;
    lnk_hport_ndr_ready = 1'b0;
    lnk_hport_drs_ready = 1'b0;
    lnk_hport_bisnp_ready = 1'b0;
    lnk_hport_ndr_credit = 1'b0;
    lnk_hport_drs_credit = 1'b0;
    lnk_hport_bisnp_credit = 1'b0;
    qos_hport_req_pop = '0;
    qos_hport_rwd_pop = '0;
    dbuf_hport_slot = '0;
    dbuf_hport_slot_next = '0;
    dbuf_hport_wr_ready = 1'b0;
    dbuf_hport_rd_ready = 1'b0;
    dbuf_hport_rdata_valid = 1'b0;
    dbuf_hport_rdata = '0;
    sf_hport_bisnp_valid = '0;
    sf_hport_bisnp = '0;
    sf_sent_valid = '0;
    qos_hport_load_class = '0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      host_tag[tag].kind = KIND_NONE;
      expect_drs[tag] = 1'b0;
    end
    answer_expected = '0;
    dup_expected = 0;
    ndr_fresh = 1'b1;
    drs_fresh = 1'b1;
    class_previous = '0;
    drs_class_expected = '0;
    drs_class_checks = '{0, 0};
    drs_class_stalls = 0;
    drs_class_splits = 0;
    trk_hport_ndr_valid = '0;
    trk_hport_ndr = '0;
    dbuf_hport_drs_valid = 1'b0;
    dbuf_hport_drs = '0;
    trk_hport_busy = 1'b0;
    dbuf_hport_busy = 1'b0;
    sf_snoop_busy = 1'b0;
    walk_state = WALK_IDLE;
    walk_left = 0;
    walk_passes = 0;
    slot_busy = '0;
    sf_pending = '0;
    next_slot = 0;
    req_credit = 0;
    rwd_credit = 0;
    birsp_credit = 0;
    ndr_return_owed = 0;
    drs_return_owed = 0;
    bisnp_return_owed = 0;
    rwd_second_beat = 1'b0;
    drs_second_beat = 1'b0;
    dup_pending = 1'b0;
    ndr_grant_left = link_credits;
    drs_grant_left = link_credits;
    bisnp_grant_left = link_credits;
    errors = 0;
    cycle = 0;
    link_open = 1'b0;
    link_open_cycle = -1;
    first_open_cycle = -1;
    first_grant_cycle = -1;
    traffic_on = 1'b0;
    dup_armed = 1'b0;
    in_port_reset = 1'b0;
    snoops_on = 1'b0;
    host_answers = 1'b1;
    resets_seen = 0;
    send_one = 1'b0;
    link_stall = 1'b0;
    reset_on_grant = 1'b0;
    collide_armed = 1'b0;
    collide_pending = 1'b0;
    collisions = 0;
    pair_armed = 1'b0;
    report_watch = 1'b0;
    birsp_credited = 1'b0;
    overrun_armed = 1'b0;
    overrun_waiting = 1'b0;
    overrun_pulses = 0;
    bad_birsp_pulses = 0;
    reset_length = 0;

    $display("reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Hold initialisation and check that the port stays closed
    repeat (20) @(posedge clk);
    if (req_credit != 0 || rwd_credit != 0 || hport_lnk_req_ready) fail("port open before init");
    init_done <= 1'b1;
    repeat (20) @(posedge clk);
    if (req_credit != REQ_CREDITS || rwd_credit != RWD_CREDITS || birsp_credit != BIRSP_CREDITS)
      fail($sformatf("credits after init %0d %0d %0d", req_credit, rwd_credit, birsp_credit));
    $display("cycle %0d: credits granted, starting traffic", cycle);

    // Random traffic
    traffic_on = 1'b1;
    snoops_on = 1'b1;
    host_answers = 1'b1;
    repeat (cycles / 4) @(posedge clk);
    drain_from_global_reset();

    // Port resets under traffic with snoops left unanswered
    port_reset(1'b1, 6);
    repeat (cycles / 4) @(posedge clk);
    port_reset(1'b0, 1);
    reset_after_lone_grant();

    // A duplicate tag after the last reset, so a lost credit shows at the end
    dup_armed = 1'b1;
    repeat (cycles / 8) @(posedge clk);
    if (dup_events == 0) fail("duplicate REQ not reported");
    collide_armed = 1'b1;
    repeat (cycles / 8) @(posedge clk);

    // Drain
    $display("cycle %0d: draining", cycle);
    traffic_on = 1'b0;
    snoops_on  = 1'b0;
    repeat (2000) begin
      @(posedge clk);
      if (answer_expected == '0 && sf_pending == '0 && !lnk_hport_req_valid
          && !lnk_hport_rwd_valid && !lnk_hport_birsp_valid)
        break;
    end
    if (answer_expected != '0)
      fail($sformatf("%0d tags never answered", $countones(answer_expected)));
    if (sf_pending != '0) fail("snoops never answered");
    if (req_credit != REQ_CREDITS || rwd_credit != RWD_CREDITS)
      fail($sformatf("credits not all returned %0d %0d", req_credit, rwd_credit));
    if (collisions != 1) fail("REQ and RWD with one tag were not sent");
    if (dup_expected < 2 || dup_events != dup_expected || dup_records != dup_expected)
      fail($sformatf(
           "dup expected %0d, events %0d, records %0d", dup_expected, dup_events, dup_records));
    if (dup_pulses != dup_expected || other_pulses != 0)
      fail($sformatf(
           "dup expected %0d, pulses %0d, other pulses %0d", dup_expected, dup_pulses, other_pulses
           ));
    if (reset_events != 3) fail($sformatf("%0d port reset events", reset_events));
    if (walk_passes != 3) fail($sformatf("%0d filter passes for 3 port resets", walk_passes));
    if (reads_done < 50 || writes_done < 30 || birsp_count < 10) fail("too little traffic");

    // Count the DRS load class checks
    $display("DRS load class checked on %0d beat 0 and %0d beat 1, %0d stalled, %0d lines split",
             drs_class_checks[0], drs_class_checks[1], drs_class_stalls, drs_class_splits);
    if (drs_class_checks[0] < 100 || drs_class_checks[1] < 100 || drs_class_stalls < 50
        || drs_class_splits < 50)
      fail("too few DRS load class checks");
    if (sync_reset) begin
      if (first_open_cycle < 0 || first_grant_cycle != first_open_cycle)
        fail($sformatf(
             "first link credit decided in cycle %0d, first REQ credit seen in cycle %0d",
             first_grant_cycle,
             first_open_cycle
             ));
      else
        $display(
            "cycle %0d: link credits granted in the first cycle after the first REQ credit",
            first_grant_cycle + 1
        );
    end
    report_order();
    birsp_overrun();

    $display("reads %0d, writes %0d, error responses %0d, dropped at reset %0d, snoops %0d/%0d",
             reads_done, writes_done, error_responses, dropped_responses, birsp_count, bisnp_sent);
    if (errors == 0) $display("PASS");
    else $display("FAIL with %0d errors", errors);
    $finish;
  end

endmodule

