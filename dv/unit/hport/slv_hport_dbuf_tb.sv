// Host port with data buffer, directed tests

module slv_hport_dbuf_tb;
  import slv_pkg::*;

  // The models keep their state in variables updated in order inside one task
  /* verilator lint_off BLKSEQ */

  localparam int unsigned HOST_ID = 0;
  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned BLOCK_SHIFT = 16;
  localparam int unsigned DBUF_SLOTS = 64;
  localparam int unsigned DBUF_BANKS = 2;
  localparam int unsigned NUM_HOSTS = 2;
  localparam int unsigned NUM_MPORTS = 2;
  localparam int unsigned GLOBAL_SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned LINK_CREDITS = 16;

  // Cycles from a grant to the tracker, and from a memory request to its first beat
  localparam int unsigned DECODE_CYCLES = 3;
  localparam int unsigned MEMORY_CYCLES = 20;
  localparam int unsigned WRITE_CYCLES = 10;

  // Rate windows
  localparam int unsigned WARMUP_CYCLES = 400;
  localparam int unsigned WINDOW_CYCLES = 4000;

  typedef enum int unsigned {
    TAG_FREE,
    TAG_READ,
    TAG_READ_ERROR,
    TAG_WRITE
  } tag_kind_e;

  typedef struct {
    int unsigned due;
    logic [TAG_W-1:0] tag;
    tag_kind_e kind;
    logic [SLOT_IDX_W-1:0] slot;
  } grant_t;

  typedef struct {
    int unsigned due;
    ndr_ready_t  ndr;
  } ndr_job_t;

  typedef struct {
    int unsigned due;
    logic [SLOT_IDX_W-1:0] slot;
    logic [TAG_W-1:0] tag;
  } memory_job_t;

  logic clk;
  logic rst_n;

  // Outputs these tests leave to the bound checkers are not read here
  /* verilator lint_off UNUSEDSIGNAL */

  // Host port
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
  logic hport_reset_active;
  logic hport_sf_host_busy;
  logic [NUM_PIPES-1:0] hport_qos_req_valid;
  host_req_t [NUM_PIPES-1:0] hport_qos_req;
  logic [NUM_PIPES-1:0] qos_hport_req_pop;
  logic [NUM_PIPES-1:0] hport_qos_rwd_valid;
  host_req_t [NUM_PIPES-1:0] hport_qos_rwd;
  logic [NUM_PIPES-1:0] qos_hport_rwd_pop;
  logic [NUM_PIPES-1:0] trk_hport_ndr_valid;
  ndr_ready_t [NUM_PIPES-1:0] trk_hport_ndr;
  logic [NUM_PIPES-1:0] hport_trk_ndr_take;
  logic [NUM_PIPES-1:0] sf_hport_bisnp_valid;
  bisnp_msg_t [NUM_PIPES-1:0] sf_hport_bisnp;
  logic [NUM_PIPES-1:0] hport_sf_bisnp_take;
  logic hport_sf_birsp_valid;
  logic [TAG_W-1:0] hport_sf_birsp_tag;
  logic hport_csr_event_valid;
  event_t hport_csr_event;
  logic hport_ras_error_valid;
  error_record_t hport_ras_error;
  logic [PORT_ERROR_KINDS-1:0] hport_csr_error_pulse;

  // Data buffer, host port 0 connected and host port 1 idle
  logic [NUM_PIPES-1:0] dbuf_qos_slot_valid;
  logic [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_qos_slot;
  logic [NUM_PIPES-1:0] qos_dbuf_alloc_valid;
  slot_alloc_t [NUM_PIPES-1:0] qos_dbuf_alloc;
  logic [NUM_PIPES-1:0] trk_dbuf_release_valid;
  logic [NUM_PIPES-1:0][SLOT_IDX_W-1:0] trk_dbuf_release_slot;
  logic [NUM_HOSTS-1:0] host_wr_valid;
  dbuf_write_t [NUM_HOSTS-1:0] host_wr;
  logic [NUM_HOSTS-1:0] host_wr_ready;
  logic [NUM_HOSTS-1:0] host_rd_valid;
  dbuf_read_t [NUM_HOSTS-1:0] host_rd;
  logic [NUM_HOSTS-1:0] host_rd_ready;
  logic [NUM_HOSTS-1:0] host_rdata_valid;
  dbuf_rdata_t [NUM_HOSTS-1:0] host_rdata;
  logic [NUM_HOSTS-1:0] host_drs_valid;
  drs_ready_t [NUM_HOSTS-1:0] host_drs;
  logic [NUM_HOSTS-1:0] host_drs_take;
  logic [NUM_HOSTS-1:0] host_busy;
  logic [NUM_MPORTS-1:0] mport_dbuf_wr_valid;
  dbuf_write_t [NUM_MPORTS-1:0] mport_dbuf_wr;
  logic [NUM_MPORTS-1:0] dbuf_mport_wr_ready;
  logic [NUM_MPORTS-1:0] dbuf_mport_rd_ready;
  logic [NUM_MPORTS-1:0] dbuf_mport_rdata_valid;
  dbuf_rdata_t [NUM_MPORTS-1:0] dbuf_mport_rdata;
  logic [GLOBAL_SLOTS-1:0] dbuf_mport_slot_ready;
  logic [GLOBAL_SLOTS-1:0] dbuf_mport_slot_poison;
  logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count;
  logic dbuf_ras_error_valid;
  error_record_t dbuf_ras_error;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_hport #(
      .HOST_ID    (HOST_ID),
      .NUM_PIPES  (NUM_PIPES),
      .BLOCK_SHIFT(BLOCK_SHIFT)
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
      .lnk_hport_reset_req   (1'b0),
      .csr_hport_reset_req   (1'b0),
      .hport_reset_active    (hport_reset_active),
      .init_done             (1'b1),
      .hport_qos_req_valid   (hport_qos_req_valid),
      .hport_qos_req         (hport_qos_req),
      .qos_hport_req_pop     (qos_hport_req_pop),
      .hport_qos_rwd_valid   (hport_qos_rwd_valid),
      .hport_qos_rwd         (hport_qos_rwd),
      .qos_hport_rwd_pop     (qos_hport_rwd_pop),
      .dbuf_hport_slot       (dbuf_qos_slot),
      .hport_dbuf_wr_valid   (host_wr_valid[0]),
      .hport_dbuf_wr         (host_wr[0]),
      .dbuf_hport_wr_ready   (host_wr_ready[0]),
      .dbuf_hport_drs_valid  (host_drs_valid[0]),
      .dbuf_hport_drs        (host_drs[0]),
      .hport_dbuf_drs_take   (host_drs_take[0]),
      .hport_dbuf_rd_valid   (host_rd_valid[0]),
      .hport_dbuf_rd         (host_rd[0]),
      .dbuf_hport_rd_ready   (host_rd_ready[0]),
      .dbuf_hport_rdata_valid(host_rdata_valid[0]),
      .dbuf_hport_rdata      (host_rdata[0]),
      .trk_hport_ndr_valid   (trk_hport_ndr_valid),
      .trk_hport_ndr         (trk_hport_ndr),
      .hport_trk_ndr_take    (hport_trk_ndr_take),
      .sf_hport_bisnp_valid  (sf_hport_bisnp_valid),
      .sf_hport_bisnp        (sf_hport_bisnp),
      .hport_sf_bisnp_take   (hport_sf_bisnp_take),
      .hport_sf_birsp_valid  (hport_sf_birsp_valid),
      .hport_sf_birsp_tag    (hport_sf_birsp_tag),
      .trk_hport_busy        (1'b0),
      .dbuf_hport_busy       (host_busy[0]),
      .sf_hport_busy         (1'b0),
      .hport_sf_host_busy    (hport_sf_host_busy),
      .qos_hport_load_class  ('0),
      .hport_csr_event_valid (hport_csr_event_valid),
      .hport_csr_event       (hport_csr_event),
      .hport_ras_error_valid (hport_ras_error_valid),
      .hport_ras_error       (hport_ras_error),
      .hport_csr_error_pulse (hport_csr_error_pulse)
  );

  assign host_wr_valid[1] = 1'b0;
  assign host_wr[1] = '0;
  assign host_rd_valid[1] = 1'b0;
  assign host_rd[1] = '0;
  assign host_drs_take[1] = 1'b0;

  slv_dbuf #(
      .DBUF_SLOTS(DBUF_SLOTS),
      .DBUF_BANKS(DBUF_BANKS),
      .NUM_PIPES (NUM_PIPES),
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_MPORTS(NUM_MPORTS)
  ) u_dbuf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dbuf_qos_slot_valid     (dbuf_qos_slot_valid),
      .dbuf_qos_slot           (dbuf_qos_slot),
      .qos_dbuf_alloc_valid    (qos_dbuf_alloc_valid),
      .qos_dbuf_alloc          (qos_dbuf_alloc),
      .trk_dbuf_release_valid  (trk_dbuf_release_valid),
      .trk_dbuf_release_slot   (trk_dbuf_release_slot),
      .hport_dbuf_wr_valid     (host_wr_valid),
      .hport_dbuf_wr           (host_wr),
      .dbuf_hport_wr_ready     (host_wr_ready),
      .hport_dbuf_rd_valid     (host_rd_valid),
      .hport_dbuf_rd           (host_rd),
      .dbuf_hport_rd_ready     (host_rd_ready),
      .dbuf_hport_rdata_valid  (host_rdata_valid),
      .dbuf_hport_rdata        (host_rdata),
      .mport_dbuf_wr_valid     (mport_dbuf_wr_valid),
      .mport_dbuf_wr           (mport_dbuf_wr),
      .dbuf_mport_wr_ready     (dbuf_mport_wr_ready),
      .mport_dbuf_rd_valid     ('0),
      .mport_dbuf_rd           ('0),
      .dbuf_mport_rd_ready     (dbuf_mport_rd_ready),
      .dbuf_mport_rdata_valid  (dbuf_mport_rdata_valid),
      .dbuf_mport_rdata        (dbuf_mport_rdata),
      .dbuf_mport_slot_ready   (dbuf_mport_slot_ready),
      .dbuf_mport_slot_poison  (dbuf_mport_slot_poison),
      .dbuf_hport_drs_valid    (host_drs_valid),
      .dbuf_hport_drs          (host_drs),
      .hport_dbuf_drs_take     (host_drs_take),
      .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
      .dbuf_hport_busy         (host_busy),
      .dbuf_ras_error_valid    (dbuf_ras_error_valid),
      .dbuf_ras_error          (dbuf_ras_error)
  );

  // Test state
  string test_name;
  int unsigned cycle;
  int unsigned errors;

  tag_kind_e tag_kind[NUM_TAGS];
  logic [HPA_LINE_W-1:0] tag_line[NUM_TAGS];
  int unsigned outstanding;

  int unsigned req_credit;
  int unsigned rwd_credit;
  int unsigned birsp_credit;
  int unsigned ndr_credit_owed;
  int unsigned drs_credit_owed;
  int unsigned bisnp_credit_owed;
  bit link_open;
  logic rwd_second;
  logic [TAG_W-1:0] rwd_tag;
  logic drs_second;
  logic [TAG_W-1:0] drs_tag;

  // Traffic switches
  logic send_reads;
  logic send_read_errors;
  logic send_writes;
  logic host_answers;
  logic one_pending;
  logic req_sent;
  logic rwd_sent;
  logic birsp_sent;
  logic [TAG_W-1:0] one_tag;

  grant_t grant_queue[NUM_PIPES][$];
  ndr_job_t ndr_queue[NUM_PIPES][$];
  slot_alloc_t alloc_next[NUM_PIPES][$];
  logic last_rwd[NUM_PIPES];
  int unsigned slots_charged[NUM_PIPES];
  logic [SLOT_IDX_W-1:0] release_queue[NUM_PIPES][$];
  memory_job_t memory_queue[$];
  logic [SLOT_IDX_W-1:0] write_slot_of_tag[NUM_TAGS];
  logic write_slot_live[NUM_TAGS];
  logic [NUM_MPORTS-1:0] memory_busy;
  memory_job_t memory_job[NUM_MPORTS];
  logic memory_beat[NUM_MPORTS];
  logic [TAG_W-1:0] birsp_queue[$];

  // Snoop filter offers
  logic [NUM_PIPES-1:0] bisnp_offer;
  bisnp_msg_t bisnp_offer_msg[NUM_PIPES];
  int unsigned bisnp_taken_cycle[NUM_PIPES];
  int unsigned bisnp_link_cycle[1<<BI_IDX_W];
  logic [(1<<BI_IDX_W)-1:0] bisnp_on_link;
  int unsigned birsp_seen;

  // Transfers and the cycle of the last one of each kind
  int unsigned req_transfers;
  int unsigned rwd_beats;
  int unsigned ndr_transfers;
  int unsigned drs_beats;
  int unsigned drs_lines;
  int unsigned ndr_last_cycle;
  int unsigned drs_last_cycle;
  logic [TAG_W-1:0] ndr_last_tag;
  logic [TAG_W-1:0] drs_last_tag;

  // NDR offers wait for this cycle, and the tags reach the link in this order
  int unsigned ndr_offer_cycle;
  logic [TAG_W-1:0] ndr_link_order[$];

  function automatic logic chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [BEAT_W-1:0] beat_data(input logic [TAG_W-1:0] tag, input logic beat);
    return {8{tag, beat, 24'h5a_0000 | 24'(tag)}};
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  // Only the line bits inside a block pick the pipeline
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pipe_of(input logic [HPA_LINE_W-1:0] line);
    return pipe_of_line(line[DPA_LINE_W-1:0], BLOCK_SHIFT, NUM_PIPES);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Draw a line of the wanted pipeline
  function automatic logic [HPA_LINE_W-1:0] line_of_pipe(input logic pipe);
    logic [HPA_LINE_W-1:0] line;
    line = HPA_LINE_W'({$urandom, $urandom});
    if (pipe_of(line) != pipe) line[0] = !line[0];
    return line;
  endfunction

  function automatic int free_tag();
    for (int attempt = 0; attempt < 32; attempt++) begin
      int tag;
      tag = int'($urandom_range(NUM_TAGS - 1));
      if (tag_kind[tag] == TAG_FREE) return tag;
    end
    return -1;
  endfunction

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Drive every model input for this cycle
  task automatic drive();
    // Drop the messages that transferred at the last edge
    if (req_sent) lnk_hport_req_valid = 1'b0;
    if (rwd_sent) lnk_hport_rwd_valid = 1'b0;
    if (birsp_sent) lnk_hport_birsp_valid = 1'b0;
    req_sent   = 1'b0;
    rwd_sent   = 1'b0;
    birsp_sent = 1'b0;

    // Host REQ and RWD
    if (!lnk_hport_req_valid && req_credit > 0 && one_pending) begin
      one_pending = 1'b0;
      lnk_hport_req_valid = 1'b1;
      lnk_hport_req_msg.tag = one_tag;
      lnk_hport_req_msg.opcode = REQ_RDS;
      lnk_hport_req_msg.addr = tag_line[one_tag];
    end else if (!lnk_hport_req_valid && req_credit > 0 && (send_reads || send_read_errors)) begin
      int tag;
      tag = free_tag();
      if (tag >= 0) begin
        tag_kind[tag] = send_reads ? TAG_READ : TAG_READ_ERROR;
        tag_line[tag] = line_of_pipe(1'($urandom));
        outstanding++;
        lnk_hport_req_valid = 1'b1;
        lnk_hport_req_msg.tag = TAG_W'(tag);
        lnk_hport_req_msg.opcode = REQ_RDS;
        lnk_hport_req_msg.addr = tag_line[tag];
      end
    end

    if (!lnk_hport_rwd_valid) begin
      if (rwd_second) begin
        lnk_hport_rwd_valid = 1'b1;
        lnk_hport_rwd_msg.data = beat_data(rwd_tag, 1'b1);
        lnk_hport_rwd_msg.last = 1'b1;
      end else if (send_writes && rwd_credit > 0) begin
        int tag;
        tag = free_tag();
        if (tag >= 0) begin
          tag_kind[tag] = TAG_WRITE;
          tag_line[tag] = line_of_pipe(1'($urandom));
          outstanding++;
          rwd_tag = TAG_W'(tag);
          lnk_hport_rwd_valid = 1'b1;
          lnk_hport_rwd_msg = '0;
          lnk_hport_rwd_msg.tag = TAG_W'(tag);
          lnk_hport_rwd_msg.opcode = RWD_WRNC;
          lnk_hport_rwd_msg.addr = tag_line[tag];
          lnk_hport_rwd_msg.data = beat_data(TAG_W'(tag), 1'b0);
        end
      end
    end

    // Host answers snoops
    if (!lnk_hport_birsp_valid && host_answers && birsp_credit > 0 && birsp_queue.size() != 0) begin
      lnk_hport_birsp_valid = 1'b1;
      lnk_hport_birsp_msg.tag = birsp_queue.pop_front();
      lnk_hport_birsp_msg.opcode = BIRSP_BIACK;
    end

    // Link block returns one credit a cycle per channel, once the port has granted a REQ credit
    lnk_hport_ndr_credit   = link_open && ndr_credit_owed > 0;
    lnk_hport_drs_credit   = link_open && drs_credit_owed > 0;
    lnk_hport_bisnp_credit = link_open && bisnp_credit_owed > 0;

    // Grant stage records the slots of the last cycle's grants
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      qos_dbuf_alloc_valid[pipe] = 1'b0;
      qos_dbuf_alloc[pipe] = '0;
      if (alloc_next[pipe].size() != 0) begin
        qos_dbuf_alloc_valid[pipe] = 1'b1;
        qos_dbuf_alloc[pipe] = alloc_next[pipe].pop_front();
      end
    end
    // One grant a pipeline each cycle while the pool has a slot uncharged, alternating REQ and
    // RWD when both wait
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      logic take_rwd;
      logic room;
      room = slots_charged[pipe] < DBUF_SLOTS / NUM_PIPES;
      take_rwd = room && hport_qos_rwd_valid[pipe] &&
          (!hport_qos_req_valid[pipe] || !last_rwd[pipe]);
      qos_hport_rwd_pop[pipe] = take_rwd;
      qos_hport_req_pop[pipe] = room && hport_qos_req_valid[pipe] && !take_rwd;
      if (qos_hport_rwd_pop[pipe] || qos_hport_req_pop[pipe]) begin
        last_rwd[pipe] = take_rwd;
        slots_charged[pipe]++;
      end
    end

    // Tracker starts memory reads, releases refused requests' slots and offers NDRs
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      trk_hport_ndr_valid[pipe] = 1'b0;
      trk_hport_ndr[pipe] = '0;

      if (grant_queue[pipe].size() != 0 && grant_queue[pipe][0].due <= cycle) begin
        grant_t grant;
        grant = grant_queue[pipe].pop_front();
        if (grant.kind == TAG_READ_ERROR) begin
          ndr_queue[pipe].push_back('{due: cycle,
                                    ndr: '{tag: grant.tag, status: STATUS_DECODE_ERR}});
          release_queue[pipe].push_back(grant.slot);
        end else if (grant.kind == TAG_READ) begin
          memory_queue.push_back('{due: cycle + MEMORY_CYCLES, slot: grant.slot, tag: grant.tag
                                 });
        end else begin
          write_slot_of_tag[grant.tag] = grant.slot;
          write_slot_live[grant.tag]   = 1'b1;
        end
      end

      if (ndr_queue[pipe].size() != 0 && ndr_queue[pipe][0].due <= cycle &&
          ndr_offer_cycle <= cycle) begin
        trk_hport_ndr_valid[pipe] = 1'b1;
        trk_hport_ndr[pipe] = ndr_queue[pipe][0].ndr;
      end
    end

    // Complete writes once both beats are in their slot
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (write_slot_live[tag] && dbuf_mport_slot_ready[write_slot_of_tag[tag]]) begin
        logic pipe;
        pipe = write_slot_of_tag[tag][SLOT_IDX_W-1];
        write_slot_live[tag] = 1'b0;
        release_queue[pipe].push_back(write_slot_of_tag[tag]);
        ndr_queue[pipe].push_back('{due: cycle + WRITE_CYCLES,
                                  ndr: '{tag: TAG_W'(tag), status: STATUS_OK}});
      end
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      trk_dbuf_release_valid[pipe] = 1'b0;
      trk_dbuf_release_slot[pipe]  = '0;
      if (release_queue[pipe].size() != 0) begin
        trk_dbuf_release_valid[pipe] = 1'b1;
        trk_dbuf_release_slot[pipe]  = release_queue[pipe].pop_front();
      end
    end

    // Memory ports write read lines, beat 0 then beat 1
    for (int port = 0; port < NUM_MPORTS; port++) begin
      if (!memory_busy[port] && memory_queue.size() != 0 && memory_queue[0].due <= cycle) begin
        memory_job[port]  = memory_queue.pop_front();
        memory_busy[port] = 1'b1;
        memory_beat[port] = 1'b0;
      end
      mport_dbuf_wr_valid[port]  = memory_busy[port];
      mport_dbuf_wr[port].slot   = memory_job[port].slot;
      mport_dbuf_wr[port].beat   = memory_beat[port];
      mport_dbuf_wr[port].poison = 1'b0;
      mport_dbuf_wr[port].data   = beat_data(memory_job[port].tag, memory_beat[port]);
    end

    // Snoop filter offers
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      sf_hport_bisnp_valid[pipe] = bisnp_offer[pipe];
      sf_hport_bisnp[pipe] = bisnp_offer_msg[pipe];
    end
  endtask

  // Apply this cycle's handshakes to the models
  task automatic sample ();
    if (hport_lnk_req_credit) req_credit++;
    if (hport_lnk_req_credit) link_open = 1'b1;

    // Return the charge of every slot the buffer reports free
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        slots_charged[pipe] -= int'(dbuf_qos_slot_free_count[pipe][host]);
      end
    end
    if (hport_lnk_rwd_credit) rwd_credit++;
    if (hport_lnk_birsp_credit) birsp_credit++;
    if (lnk_hport_ndr_credit) ndr_credit_owed--;
    if (lnk_hport_drs_credit) drs_credit_owed--;
    if (lnk_hport_bisnp_credit) bisnp_credit_owed--;

    if (lnk_hport_req_valid && hport_lnk_req_ready) begin
      req_credit--;
      req_transfers++;
      req_sent = 1'b1;
    end

    if (lnk_hport_rwd_valid && hport_lnk_rwd_ready) begin
      if (!rwd_second) rwd_credit--;
      rwd_beats++;
      rwd_second = !rwd_second;
      rwd_sent   = 1'b1;
    end

    if (lnk_hport_birsp_valid && hport_lnk_birsp_ready) begin
      birsp_credit--;
      birsp_sent = 1'b1;
    end

    // Grants reach the tracker after decode
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (qos_hport_req_pop[pipe]) begin
        logic [TAG_W-1:0] tag;
        tag = hport_qos_req[pipe].tag;
        if (pipe_of(hport_qos_req[pipe].hpa_line) != 1'(pipe)) fail("REQ in the wrong pipeline");
        grant_queue[pipe].push_back('{due: cycle + DECODE_CYCLES, tag: tag, kind: tag_kind[tag],
                                    slot: dbuf_qos_slot[pipe]});
        alloc_next[pipe].push_back('{slot: dbuf_qos_slot[pipe], host: HOST_W'(HOST_ID), tag: tag,
                                   read: tag_kind[tag] != TAG_WRITE});
      end
      if (qos_hport_rwd_pop[pipe]) begin
        logic [TAG_W-1:0] tag;
        tag = hport_qos_rwd[pipe].tag;
        grant_queue[pipe].push_back('{due: cycle + DECODE_CYCLES, tag: tag, kind: TAG_WRITE,
                                    slot: dbuf_qos_slot[pipe]});
        alloc_next[pipe].push_back('{slot: dbuf_qos_slot[pipe], host: HOST_W'(HOST_ID), tag: tag,
                                   read: 1'b0});
      end
      if (hport_trk_ndr_take[pipe]) void'(ndr_queue[pipe].pop_front());
    end

    for (int port = 0; port < NUM_MPORTS; port++) begin
      if (mport_dbuf_wr_valid[port] && dbuf_mport_wr_ready[port]) begin
        if (memory_beat[port]) memory_busy[port] = 1'b0;
        memory_beat[port] = 1'b1;
      end
    end

    // Responses at the host
    if (hport_lnk_ndr_valid && lnk_hport_ndr_ready) begin
      logic [TAG_W-1:0] tag;
      tag = hport_lnk_ndr_msg.tag;
      ndr_transfers++;
      ndr_last_cycle = cycle;
      ndr_last_tag   = tag;
      ndr_link_order.push_back(tag);
      ndr_credit_owed++;
      if (tag_kind[tag] == TAG_READ_ERROR) begin
        if (hport_lnk_ndr_msg.status != STATUS_DECODE_ERR) fail("NDR status wrong");
      end else if (tag_kind[tag] == TAG_WRITE) begin
        if (hport_lnk_ndr_msg.status != STATUS_OK) fail("write NDR status wrong");
      end else begin
        fail($sformatf("NDR for tag %0d that expects none", tag));
      end
      tag_kind[tag] = TAG_FREE;
      outstanding--;
    end

    if (hport_lnk_drs_valid && lnk_hport_drs_ready) begin
      logic [TAG_W-1:0] tag;
      tag = hport_lnk_drs_msg.tag;
      drs_beats++;
      if (tag_kind[tag] != TAG_READ) fail($sformatf("DRS for tag %0d that expects none", tag));
      if (hport_lnk_drs_msg.last != drs_second) fail("DRS last flag wrong");
      if (drs_second && tag != drs_tag) fail("DRS beats of two tags");
      if (hport_lnk_drs_msg.data != beat_data(tag, drs_second)) begin
        fail($sformatf("DRS tag %0d beat %0d data wrong", tag, drs_second));
      end
      if (drs_second) begin
        drs_lines++;
        drs_last_cycle = cycle;
        drs_last_tag   = tag;
        drs_credit_owed++;
        tag_kind[tag] = TAG_FREE;
        outstanding--;
      end
      drs_tag = tag;
      drs_second = !drs_second;
    end

    if (hport_lnk_bisnp_valid && lnk_hport_bisnp_ready) begin
      logic [BI_IDX_W-1:0] tag;
      tag = hport_lnk_bisnp_msg.tag[BI_IDX_W-1:0];
      bisnp_credit_owed++;
      bisnp_link_cycle[tag] = cycle;
      bisnp_on_link[tag] = 1'b1;
      birsp_queue.push_back(hport_lnk_bisnp_msg.tag);
    end

    // Snoop filter
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (hport_sf_bisnp_take[pipe]) begin
        bisnp_offer[pipe] = 1'b0;
        bisnp_taken_cycle[pipe] = cycle;
      end
    end
    if (hport_sf_birsp_valid) birsp_seen++;
  endtask

  // One cycle: drive after the falling edge, then record the handshakes of the coming edge
  task automatic step();
    @(negedge clk);
    drive();
    #1;
    sample ();
    cycle++;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic offer_bisnp(input logic pipe, input logic [BI_LOCAL_W-1:0] index);
    bisnp_offer[pipe] = 1'b1;
    bisnp_offer_msg[pipe].tag = TAG_W'({pipe, index});
    bisnp_offer_msg[pipe].opcode = BISNP_BIINV;
    bisnp_offer_msg[pipe].addr = line_of_pipe(pipe);
    $display("cycle %0d: snoop filter of pipeline %0d offers BISNP tag %0d", cycle, pipe,
             bisnp_offer_msg[pipe].tag);
  endtask

  task automatic wait_bisnp_taken(input logic pipe);
    int unsigned start;
    start = cycle;
    while (bisnp_offer[pipe] && cycle - start < 50) step();
    if (bisnp_offer[pipe]) fail($sformatf("BISNP of pipeline %0d never taken", pipe));
  endtask

  // Send one request of the given kind and wait for the port to take its response
  task automatic send_one(input tag_kind_e kind, input logic [TAG_W-1:0] tag);
    int unsigned start;
    tag_kind[tag] = kind;
    tag_line[tag] = line_of_pipe(1'($urandom));
    outstanding++;
    one_pending = 1'b1;
    one_tag = tag;
    start = cycle;
    while (cycle - start < 200) begin
      logic taken;
      step();
      taken = (kind == TAG_READ) && host_drs_take[0] && (host_drs[0].tag == tag);
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        taken |= hport_trk_ndr_take[pipe] && (trk_hport_ndr[pipe].tag == tag);
      end
      if (taken) return;
    end
    fail($sformatf("response of tag %0d never taken", tag));
  endtask

  // Step until a snoop reaches the link
  task automatic wait_bisnp_link(input logic [BI_IDX_W-1:0] tag);
    int unsigned start;
    start = cycle;
    while (!bisnp_on_link[tag] && cycle - start < 100) step();
  endtask

  // A snoop waits for responses taken before it, and only for those
  task automatic test_order();
    localparam logic [BI_IDX_W-1:0] FIRST = {1'b1, 4'd3};
    localparam logic [BI_IDX_W-1:0] SECOND = {1'b0, 4'd9};

    $display("cycle %0d: NDR ahead of a snoop, no NDR credit", cycle);
    send_one(TAG_READ_ERROR, 7'd20);
    offer_bisnp(1'b1, FIRST[BI_LOCAL_W-1:0]);
    wait_bisnp_taken(1'b1);
    run(60);
    if (hport_lnk_bisnp_valid || bisnp_on_link[FIRST]) fail("BISNP passed a waiting NDR");
    if (ndr_transfers != 0) fail("NDR sent without a credit");
    $display("cycle %0d: BISNP held for %0d cycles behind the NDR, granting NDR credits", cycle,
             cycle - bisnp_taken_cycle[1]);
    ndr_credit_owed = LINK_CREDITS;
    wait_bisnp_link(FIRST);
    if (!bisnp_on_link[FIRST]) begin
      fail("BISNP never sent after the NDR");
    end else if (bisnp_link_cycle[FIRST] <= ndr_last_cycle || ndr_last_tag != 7'd20) begin
      fail("BISNP not after the NDR ahead of it");
    end else begin
      $display("cycle %0d: NDR handed over in cycle %0d, BISNP in cycle %0d", cycle,
               ndr_last_cycle, bisnp_link_cycle[FIRST]);
    end

    $display("cycle %0d: DRS line ahead of a snoop, no DRS credit", cycle);
    send_one(TAG_READ, 7'd5);
    offer_bisnp(1'b0, SECOND[BI_LOCAL_W-1:0]);
    wait_bisnp_taken(1'b0);

    // A response taken after the snoop neither holds it nor is held by it
    send_one(TAG_READ_ERROR, 7'd40);
    run(100);
    if (hport_lnk_bisnp_valid || bisnp_on_link[SECOND]) begin
      fail("BISNP passed a DRS line stalled by credits");
    end
    if (drs_beats != 0) fail("DRS sent without a credit");
    if (ndr_last_tag != 7'd40) fail("NDR taken after the snoop did not go ahead of it");
    $display("cycle %0d: BISNP held for %0d cycles behind the DRS line, granting DRS credits",
             cycle, cycle - bisnp_taken_cycle[0]);
    drs_credit_owed = LINK_CREDITS;
    wait_bisnp_link(SECOND);
    if (!bisnp_on_link[SECOND]) begin
      fail("BISNP never sent after the DRS line");
    end else if (bisnp_link_cycle[SECOND] <= drs_last_cycle || drs_last_tag != 7'd5) begin
      fail("BISNP not after the DRS line ahead of it");
    end else begin
      $display("cycle %0d: last DRS beat handed over in cycle %0d, BISNP in cycle %0d", cycle,
               drs_last_cycle, bisnp_link_cycle[SECOND]);
    end

    // Both answers reach the snoop filter
    run(40);
    if (birsp_seen != 2) begin
      fail($sformatf("%0d BIRSPs reached the snoop filter, expected 2", birsp_seen));
    end
    if (outstanding != 0) fail($sformatf("%0d tags unanswered", outstanding));
  endtask

  // Queue a refused read in the given pipeline and wait for its NDR to reach the tracker model,
  // which holds it until ndr_offer_cycle
  task automatic queue_refusal(input logic pipe, input logic [TAG_W-1:0] tag);
    int unsigned start;
    int unsigned queued;
    tag_kind[tag] = TAG_READ_ERROR;
    tag_line[tag] = line_of_pipe(pipe);
    outstanding++;
    one_pending = 1'b1;
    one_tag = tag;
    queued = ndr_queue[pipe].size();
    start = cycle;
    while (ndr_queue[pipe].size() == queued && cycle - start < 200) step();
    if (ndr_queue[pipe].size() == queued) fail($sformatf("NDR of tag %0d never queued", tag));
  endtask

  // Step until the link has taken the given number of NDRs
  task automatic wait_ndrs(input int unsigned count);
    int unsigned start;
    start = cycle;
    while (ndr_link_order.size() < count && cycle - start < 200) step();
    if (ndr_link_order.size() < count) begin
      fail($sformatf("%0d of %0d NDRs reached the link", ndr_link_order.size(), count));
    end
  endtask

  // Offer both pipelines' NDRs in one cycle, round after round with no other NDR between, and
  // expect the pipeline that goes first to change from each tie to the next
  task automatic test_ndr_tie(input int unsigned rounds);
    int unsigned alternations;
    logic last_first_pipe;
    alternations = 0;
    last_first_pipe = 1'b0;
    for (int unsigned round = 0; round < rounds; round++) begin
      logic [TAG_W-1:0] pair_tag[NUM_PIPES];
      logic [NUM_PIPES-1:0] taken;
      logic first_pipe;
      int unsigned sent;

      // Hold both refusals back and offer them together
      pair_tag[0] = TAG_W'(2 * round);
      pair_tag[1] = TAG_W'(2 * round + 1);
      sent = ndr_link_order.size();
      ndr_offer_cycle = '1;
      queue_refusal(1'b0, pair_tag[0]);
      queue_refusal(1'b1, pair_tag[1]);
      ndr_offer_cycle = cycle;
      step();

      // Check that the port took both in that cycle
      taken = '0;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        taken[pipe] = hport_trk_ndr_take[pipe] && (trk_hport_ndr[pipe].tag == pair_tag[pipe]);
      end
      if (taken != '1) begin
        fail($sformatf("round %0d: NDRs of both pipelines not taken in one cycle (%b)", round, taken
             ));
        continue;
      end

      // Check that both reach the link and note which pipeline went first
      wait_ndrs(sent + 2);
      if (ndr_link_order.size() < sent + 2) continue;
      if (ndr_link_order[sent] == pair_tag[0] && ndr_link_order[sent+1] == pair_tag[1]) begin
        first_pipe = 1'b0;
      end else if (ndr_link_order[sent] == pair_tag[1] && ndr_link_order[sent+1] == pair_tag[0])
      begin
        first_pipe = 1'b1;
      end else begin
        fail($sformatf(
             "round %0d: the link took tags %0d %0d, expected %0d and %0d",
             round,
             ndr_link_order[sent],
             ndr_link_order[sent+1],
             pair_tag[0],
             pair_tag[1]
             ));
        continue;
      end
      $display("cycle %0d: tie %0d, pipeline %0d first", cycle, round, first_pipe);

      // Compare with the previous tie, whose order is the only reference
      if (round != 0) begin
        if (first_pipe == last_first_pipe) begin
          fail($sformatf(
               "round %0d: pipeline %0d went first in two ties in a row", round, first_pipe));
        end else begin
          alternations++;
        end
      end
      last_first_pipe = first_pipe;
      run(8);
    end
    $display("cycle %0d: %0d of %0d ties after the first changed the leading pipeline", cycle,
             alternations, rounds - 1);
    if (outstanding != 0) fail($sformatf("%0d tags unanswered", outstanding));
  endtask

  // Measure one channel in steady state against one transfer a cycle
  task automatic test_rate(input string channel);
    int unsigned start_count;
    int unsigned count;
    real rate;
    string unit;

    send_reads = (channel == "drs");
    send_read_errors = (channel == "ndr");
    send_writes = (channel == "rwd");
    $display("cycle %0d: streaming for the %s channel", cycle, channel);
    run(WARMUP_CYCLES);

    start_count = (channel == "drs") ? drs_beats : (channel == "rwd") ? rwd_beats : ndr_transfers;
    run(WINDOW_CYCLES);
    count = ((channel == "drs") ? drs_beats : (channel == "rwd") ? rwd_beats : ndr_transfers)
        - start_count;
    rate = real'(count) / real'(WINDOW_CYCLES);
    unit = (channel == "ndr") ? "messages" : "beats";
    $display("%s: %0d %s in %0d steady cycles, %0.3f a cycle (target 1.000)", channel, count, unit,
             WINDOW_CYCLES, rate);
    if (count < WINDOW_CYCLES) fail($sformatf("%s channel below one transfer a cycle", channel));

    // Drain
    send_reads = 1'b0;
    send_read_errors = 1'b0;
    send_writes = 1'b0;
    while ((outstanding != 0 || rwd_second) && cycle < 100000) step();
    if (outstanding != 0) fail($sformatf("%0d tags unanswered after the drain", outstanding));
    $display("cycle %0d: drained, %0d DRS lines, %0d RWD beats, %0d NDRs", cycle, drs_lines,
             rwd_beats, ndr_transfers);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "order";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      tag_kind[tag] = TAG_FREE;
      write_slot_live[tag] = 1'b0;
    end
    cycle = 0;
    errors = 0;
    outstanding = 0;
    req_credit = 0;
    rwd_credit = 0;
    birsp_credit = 0;
    ndr_credit_owed = LINK_CREDITS;
    drs_credit_owed = LINK_CREDITS;
    bisnp_credit_owed = LINK_CREDITS;
    link_open = 1'b0;
    one_pending = 1'b0;
    one_tag = '0;
    req_sent = 1'b0;
    rwd_sent = 1'b0;
    birsp_sent = 1'b0;
    rwd_second = 1'b0;
    drs_second = 1'b0;
    send_reads = 1'b0;
    send_read_errors = 1'b0;
    send_writes = 1'b0;
    host_answers = 1'b1;
    memory_busy = '0;
    bisnp_offer = '0;
    bisnp_on_link = '0;
    birsp_seen = 0;
    req_transfers = 0;
    rwd_beats = 0;
    ndr_transfers = 0;
    drs_beats = 0;
    drs_lines = 0;
    ndr_last_cycle = 0;
    drs_last_cycle = 0;
    ndr_last_tag = '0;
    drs_last_tag = '0;
    ndr_offer_cycle = 0;
    for (int port = 0; port < NUM_MPORTS; port++) begin
      memory_job[port]  = '{due: 0, slot: '0, tag: '0};
      memory_beat[port] = 1'b0;
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      bisnp_offer_msg[pipe] = '0;
      last_rwd[pipe] = 1'b0;
      slots_charged[pipe] = 0;
    end

    lnk_hport_req_valid = 1'b0;
    lnk_hport_req_msg = '0;
    lnk_hport_rwd_valid = 1'b0;
    lnk_hport_rwd_msg = '0;
    lnk_hport_birsp_valid = 1'b0;
    lnk_hport_birsp_msg = '0;
    lnk_hport_ndr_ready = 1'b1;
    lnk_hport_drs_ready = 1'b1;
    lnk_hport_bisnp_ready = 1'b1;
    lnk_hport_ndr_credit = 1'b0;
    lnk_hport_drs_credit = 1'b0;
    lnk_hport_bisnp_credit = 1'b0;
    qos_hport_req_pop = '0;
    qos_hport_rwd_pop = '0;
    trk_hport_ndr_valid = '0;
    trk_hport_ndr = '0;
    qos_dbuf_alloc_valid = '0;
    qos_dbuf_alloc = '0;
    trk_dbuf_release_valid = '0;
    trk_dbuf_release_slot = '0;
    mport_dbuf_wr_valid = '0;
    mport_dbuf_wr = '0;
    sf_hport_bisnp_valid = '0;
    sf_hport_bisnp = '0;

    $display("test %s", test_name);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Withhold the link's NDR and DRS credits in the order test
    if (test_name == "order") begin
      ndr_credit_owed = 0;
      drs_credit_owed = 0;
    end
    run(30);
    if (req_credit != REQ_CREDITS || rwd_credit != RWD_CREDITS || birsp_credit != BIRSP_CREDITS) begin
      fail($sformatf("credits after init %0d %0d %0d", req_credit, rwd_credit, birsp_credit));
    end

    case (test_name)
      "order": test_order();
      "rate_drs": test_rate("drs");
      "rate_rwd": test_rate("rwd");
      "rate_ndr": test_rate("ndr");
      "ndr_tie": test_ndr_tie(16);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("PASS");
    else $display("FAIL with %0d errors", errors);
    $finish;
  end

endmodule
