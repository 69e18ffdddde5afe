// Owner-set proof harness

module slv_owner_formal
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS   = 2,
    parameter int unsigned BT_BLOCKS   = 4,
    parameter int unsigned TRK_ENTRIES = 4,
    parameter int unsigned DBUF_SLOTS  = 4,
    parameter int unsigned BLOCK_SHIFT = MIN_BLOCK_SHIFT,
    parameter int unsigned RECORDS     = 4,
    parameter int unsigned TAGS        = 4,
    parameter int unsigned HPA_BLOCKS  = 8
) (
    input logic clk,

    // Queue heads of the host ports, in fields narrowed to the values used
    input logic [NUM_HOSTS-1:0]                       req_valid,
    input logic [NUM_HOSTS-1:0][    $clog2(TAGS)-1:0] req_tag,
    input logic [NUM_HOSTS-1:0][                 1:0] req_kind,
    input logic [NUM_HOSTS-1:0][$clog2(HPA_BLOCKS):0] req_line,
    input logic [NUM_HOSTS-1:0]                       rwd_valid,
    input logic [NUM_HOSTS-1:0][    $clog2(TAGS)-1:0] rwd_tag,
    input logic [NUM_HOSTS-1:0][                 1:0] rwd_kind,
    input logic [NUM_HOSTS-1:0][$clog2(HPA_BLOCKS):0] rwd_line,

    // Decoder ranges, held for the whole trace
    input logic [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0]                         range_enable,
    input logic [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0][$clog2(HPA_BLOCKS)-1:0] range_base,
    input logic [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0][$clog2(HPA_BLOCKS)-1:0] range_limit,
    input logic [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0][ $clog2(BT_BLOCKS)-1:0] range_dpa,

    // Fabric manager commands, sanitize and flush
    input logic     cmd_valid,
    input dcm_cmd_t cmd,
    input logic     sanitize_ready,
    input logic     sanitize_done,
    input logic     flush_done,

    // Filter readiness
    input logic sf_read_ready,
    input logic sf_wrback_ready,

    // Host port side of the responses and of RWD data
    input logic [NUM_HOSTS-1:0]                         ndr_take,
    input logic [NUM_HOSTS-1:0]                         drs_take,
    input logic [NUM_HOSTS-1:0]                         drs_read_valid,
    input logic [NUM_HOSTS-1:0][$clog2(DBUF_SLOTS)-1:0] drs_read_slot,
    input logic [NUM_HOSTS-1:0]                         rwd_write_valid,
    input logic [NUM_HOSTS-1:0][$clog2(DBUF_SLOTS)-1:0] rwd_write_slot,
    input logic [NUM_HOSTS-1:0]                         rwd_write_beat,

    // Memory side
    input logic                       aw_ready,
    input logic                       w_ready,
    input logic                       ar_ready,
    input logic                       b_valid,
    input logic [$clog2(RECORDS)-1:0] b_record,
    input logic [                1:0] b_resp,
    input logic                       r_valid,
    input logic [$clog2(RECORDS)-1:0] r_record,
    input logic [                1:0] r_resp
);

  localparam int unsigned SLOT_W = $clog2(DBUF_SLOTS);
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned BLOCK_W = $clog2(BT_BLOCKS);
  localparam int unsigned TENURES = 4;
  localparam int unsigned TENURE_W = $clog2(TENURES);
  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned ORDINAL_W = 3;
  localparam int unsigned TAG_IDX_W = $clog2(TAGS);
  localparam int unsigned HPA_IDX_W = $clog2(HPA_BLOCKS);
  localparam logic [TENURE_W-1:0] LAST_TENURE = TENURE_W'(TENURES - 1);

  // Data beats carry their source in the low bits
  localparam int unsigned DATA_MEMORY = 0;
  localparam int unsigned DATA_BLOCK_LSB = 1;
  localparam int unsigned DATA_OUTSIDE = DATA_BLOCK_LSB + BLOCK_W;
  localparam int unsigned DATA_TENURE_LSB = DATA_OUTSIDE + 1;
  localparam int unsigned DATA_W = DATA_TENURE_LSB + TENURE_W;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Build queue heads and ranges from the narrow fields
  host_req_t [NUM_HOSTS-1:0] req_head;
  host_req_t [NUM_HOSTS-1:0] rwd_head;
  range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] ranges;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      req_head[host] = '0;
      req_head[host].tag = TAG_W'(req_tag[host]);
      req_head[host].op = (req_kind[host] == 2'd3) ? OP_BAD : op_e'(req_kind[host]);
      req_head[host].hpa_line = (HPA_LINE_W'(req_line[host][HPA_IDX_W:1]) << BLOCK_LINES_SHIFT) |
          HPA_LINE_W'(req_line[host][0]);
      rwd_head[host] = '0;
      rwd_head[host].tag = TAG_W'(rwd_tag[host]);
      rwd_head[host].op = (rwd_kind[host] == 2'd0) ? OP_WRNC :
          (rwd_kind[host] == 2'd1) ? OP_WRBACK : OP_BAD;
      rwd_head[host].hpa_line = (HPA_LINE_W'(rwd_line[host][HPA_IDX_W:1]) << BLOCK_LINES_SHIFT) |
          HPA_LINE_W'(rwd_line[host][0]);
      for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
        ranges[host][range] = '0;
        ranges[host][range].enable = range_enable[host][range];
        ranges[host][range].hpa_base = HPA_BLOCK_W'(range_base[host][range]);
        ranges[host][range].hpa_limit = HPA_BLOCK_W'(range_limit[host][range]);
        ranges[host][range].dpa_base = BLOCK_IDX_W'(range_dpa[host][range]);
      end
    end
  end

  // Interconnect
  logic          [      NUM_HOSTS-1:0][            0:0]      qos_hport_req_pop;
  logic          [      NUM_HOSTS-1:0][            0:0]      qos_hport_rwd_pop;
  logic          [                0:0]                       qos_dec_valid;
  pipe_req_t     [                0:0]                       qos_dec_req;
  logic          [   LOAD_CLASS_W-1:0]                       qos_hport_load_class;

  logic                                                      dcm_qos_hold;
  logic          [                0:0]                       dec_dcm_bt_ren;
  logic          [                0:0][BLOCK_IDX_W-1:0]      dec_dcm_bt_addr;
  block_entry_t  [                0:0]                       dcm_dec_bt_entry;
  logic                                                      dcm_dec_generation;
  logic          [                0:0][            1:0]      dec_dcm_gen_busy;
  logic          [                0:0]                       dec_trk_valid;
  trk_req_t      [                0:0]                       dec_trk_req;

  logic          [                0:0]                       qos_dbuf_alloc_valid;
  slot_alloc_t   [                0:0]                       qos_dbuf_alloc;
  logic          [                0:0]                       trk_dbuf_release_valid;
  logic          [                0:0][ SLOT_IDX_W-1:0]      trk_dbuf_release_slot;
  logic          [                0:0][            0:0]      trk_mport_valid;
  mem_req_t      [                0:0]                       trk_mport_req;
  logic          [                0:0][            0:0]      mport_trk_ready;
  logic          [                0:0][  NUM_HOSTS-1:0]      trk_hport_ndr_valid;
  ndr_ready_t    [                0:0][  NUM_HOSTS-1:0]      trk_hport_ndr;
  logic          [                0:0][  NUM_HOSTS-1:0]      hport_trk_ndr_take;
  logic          [                0:0][  NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count;
  logic          [                0:0][    COUNT_W-1:0]      trk_qos_occupancy;
  logic          [                0:0][            1:0]      trk_dcm_gen_busy;
  logic          [      NUM_HOSTS-1:0]                       trk_hport_busy;
  logic                                                      trk_ras_error_valid;
  error_record_t                                             trk_ras_error;
  logic                                                      trk_sf_lookup_valid;
  sf_lookup_t                                                trk_sf_lookup;
  logic                                                      sf_trk_result_valid;
  sf_result_t                                                sf_trk_result;
  logic                                                      trk_sf_evict_valid;
  logic          [      TRK_IDX_W-1:0]                       trk_sf_evict_entry;

  logic          [                0:0]                       dbuf_qos_slot_valid;
  logic          [                0:0][ SLOT_IDX_W-1:0]      dbuf_qos_slot;
  logic          [      NUM_HOSTS-1:0]                       hport_dbuf_wr_valid;
  dbuf_write_t   [      NUM_HOSTS-1:0]                       hport_dbuf_wr;
  logic          [      NUM_HOSTS-1:0]                       dbuf_hport_wr_ready;
  logic          [      NUM_HOSTS-1:0]                       hport_dbuf_rd_valid;
  dbuf_read_t    [      NUM_HOSTS-1:0]                       hport_dbuf_rd;
  logic          [      NUM_HOSTS-1:0]                       dbuf_hport_rd_ready;
  logic          [      NUM_HOSTS-1:0]                       dbuf_hport_rdata_valid;
  dbuf_rdata_t   [      NUM_HOSTS-1:0]                       dbuf_hport_rdata;
  logic          [                0:0]                       mport_dbuf_wr_valid;
  dbuf_write_t   [                0:0]                       mport_dbuf_wr;
  logic          [                0:0]                       dbuf_mport_wr_ready;
  logic          [                0:0]                       mport_dbuf_rd_valid;
  dbuf_read_t    [                0:0]                       mport_dbuf_rd;
  logic          [                0:0]                       dbuf_mport_rd_ready;
  logic          [                0:0]                       dbuf_mport_rdata_valid;
  dbuf_rdata_t   [                0:0]                       dbuf_mport_rdata;
  logic          [(1<<SLOT_IDX_W)-1:0]                       dbuf_mport_slot_ready;
  logic          [(1<<SLOT_IDX_W)-1:0]                       dbuf_mport_slot_poison;
  logic          [      NUM_HOSTS-1:0]                       dbuf_hport_drs_valid;
  drs_ready_t    [      NUM_HOSTS-1:0]                       dbuf_hport_drs;
  logic          [      NUM_HOSTS-1:0]                       hport_dbuf_drs_take;
  logic          [                0:0][  NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count;
  logic          [      NUM_HOSTS-1:0]                       dbuf_hport_busy;
  logic                                                      dbuf_ras_error_valid;
  error_record_t                                             dbuf_ras_error;

  logic          [                0:0]                       mport_trk_rd_done_valid;
  mem_done_t     [                0:0]                       mport_trk_rd_done;
  logic          [                0:0]                       mport_trk_wr_done_valid;
  mem_done_t     [                0:0]                       mport_trk_wr_done;
  logic          [        COUNT_W-1:0]                       mport_qos_queue_count;
  logic                                                      mport_ras_ready;
  logic                                                      mport_ras_done_valid;
  logic                                                      mport_ras_done_error;

  logic                                                      mem_aw_valid;
  logic                                                      mem_aw_ready;
  axi_ax_t                                                   mem_aw;
  logic                                                      mem_w_valid;
  logic                                                      mem_w_ready;
  axi_w_t                                                    mem_w;
  logic                                                      mem_b_valid;
  logic                                                      mem_b_ready;
  axi_b_t                                                    mem_b;
  logic                                                      mem_ar_valid;
  logic                                                      mem_ar_ready;
  axi_ax_t                                                   mem_ar;
  logic                                                      mem_r_valid;
  logic                                                      mem_r_ready;
  axi_r_t                                                    mem_r;

  logic                                                      csr_dcm_cmd_ready;
  logic                                                      dcm_csr_event_valid;
  event_t                                                    dcm_csr_event;
  logic                                                      dcm_csr_busy;
  logic                                                      dcm_ras_sanitize_valid;
  logic          [    BLOCK_IDX_W-1:0]                       dcm_ras_sanitize_block;
  ways_e                                                     dcm_ras_sanitize_ways;
  logic          [      GRANULE_W-1:0]                       dcm_ras_sanitize_granule;
  logic                                                      ras_dcm_sanitize_done;
  logic                                                      dcm_sf_flush_valid;
  logic          [    BLOCK_IDX_W-1:0]                       dcm_sf_flush_block;
  logic                                                      dcm_ras_lookup_valid;
  block_entry_t                                              dcm_ras_lookup_entry;
  logic                                                      dcm_init_done;
  logic          [      NUM_HOSTS-1:0]                       dcm_csr_host_coherent;

  // Grant stage, unregulated hosts
  slv_qos #(
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_PIPES    (1),
      .NUM_MPORTS   (1),
      .TRK_ENTRIES  (TRK_ENTRIES),
      .DBUF_SLOTS   (DBUF_SLOTS),
      .RWD_RESERVE  (1),
      .EVICT_RESERVE(1)
  ) u_qos (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hport_qos_req_valid     (req_valid),
      .hport_qos_req           (req_head),
      .qos_hport_req_pop       (qos_hport_req_pop),
      .hport_qos_rwd_valid     (rwd_valid),
      .hport_qos_rwd           (rwd_head),
      .qos_hport_rwd_pop       (qos_hport_rwd_pop),
      .qos_dec_valid           (qos_dec_valid),
      .qos_dec_req             (qos_dec_req),
      .dcm_qos_hold            (dcm_qos_hold),
      .dbuf_qos_slot_valid     (dbuf_qos_slot_valid),
      .dbuf_qos_slot           (dbuf_qos_slot),
      .trk_qos_entry_free_count(trk_qos_entry_free_count),
      .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
      .csr_qos_host_cfg        ('0),
      .csr_qos_load_threshold  ('0),
      .trk_qos_occupancy       (trk_qos_occupancy),
      .mport_qos_queue_count   (mport_qos_queue_count),
      .qos_hport_load_class    (qos_hport_load_class)
  );

  // Decode
  slv_decode #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_MPORTS (1),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_decode (
      .clk               (clk),
      .rst_n             (rst_n),
      .qos_dec_valid     (qos_dec_valid[0]),
      .qos_dec_req       (qos_dec_req[0]),
      .csr_dec_range     (ranges),
      .dec_dcm_bt_ren    (dec_dcm_bt_ren[0]),
      .dec_dcm_bt_addr   (dec_dcm_bt_addr[0]),
      .dcm_dec_bt_entry  (dcm_dec_bt_entry[0]),
      .dcm_dec_generation(dcm_dec_generation),
      .dec_trk_valid     (dec_trk_valid[0]),
      .dec_trk_req       (dec_trk_req[0]),
      .dec_dcm_gen_busy  (dec_dcm_gen_busy[0])
  );

  // Block table and command sequencer
  logic                               sanitize_open_q;
  logic [  BLOCK_W-1:0]               sanitize_block_q;
  logic [BT_BLOCKS-1:0][TENURE_W-1:0] tenure_q;
  logic                               sanitize_finish;

  assign sanitize_finish = sanitize_done && sanitize_open_q &&
      (tenure_q[sanitize_block_q] != LAST_TENURE);
  assign ras_dcm_sanitize_done = sanitize_finish;

  slv_dcm #(
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_PIPES (1),
      .NUM_MPORTS(1),
      .BT_BLOCKS (BT_BLOCKS)
  ) u_dcm (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dec_dcm_bt_ren          (dec_dcm_bt_ren),
      .dec_dcm_bt_addr         (dec_dcm_bt_addr),
      .dcm_dec_bt_entry        (dcm_dec_bt_entry),
      .dcm_qos_hold            (dcm_qos_hold),
      .dcm_dec_generation      (dcm_dec_generation),
      .dec_dcm_gen_busy        (dec_dcm_gen_busy),
      .trk_dcm_gen_busy        (trk_dcm_gen_busy),
      .csr_dcm_cmd_valid       (cmd_valid),
      .csr_dcm_cmd             (cmd),
      .dcm_csr_cmd_ready       (csr_dcm_cmd_ready),
      .dcm_csr_event_valid     (dcm_csr_event_valid),
      .dcm_csr_event           (dcm_csr_event),
      .dcm_csr_busy            (dcm_csr_busy),
      .dcm_ras_sanitize_valid  (dcm_ras_sanitize_valid),
      .dcm_ras_sanitize_block  (dcm_ras_sanitize_block),
      .dcm_ras_sanitize_ways   (dcm_ras_sanitize_ways),
      .dcm_ras_sanitize_granule(dcm_ras_sanitize_granule),
      .ras_dcm_sanitize_ready  (sanitize_ready),
      .ras_dcm_sanitize_done   (ras_dcm_sanitize_done),
      .dcm_sf_flush_valid      (dcm_sf_flush_valid),
      .dcm_sf_flush_block      (dcm_sf_flush_block),
      .sf_dcm_flush_done       (flush_done && dcm_sf_flush_valid),
      .ras_dcm_lookup_valid    (1'b0),
      .ras_dcm_lookup_block    ('0),
      .dcm_ras_lookup_valid    (dcm_ras_lookup_valid),
      .dcm_ras_lookup_entry    (dcm_ras_lookup_entry),
      .dcm_init_done           (dcm_init_done),
      .dcm_csr_host_coherent   (dcm_csr_host_coherent)
  );

  // Pass every filter lookup one cycle after it transfers
  // The filter is replaced by a stub that answers SF_PROCEED and starts no back-invalidate or
  // eviction, so coherent blocks run through the tracker as they would with no other holder.
  logic lookup_read;
  logic lookup_fire;

  assign lookup_read = (trk_sf_lookup.op == OP_RDNC) || (trk_sf_lookup.op == OP_RDS) ||
      (trk_sf_lookup.op == OP_RDE);
  assign lookup_fire = trk_sf_lookup_valid && (lookup_read ? sf_read_ready : sf_wrback_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sf_trk_result_valid <= 1'b0;
      sf_trk_result <= '0;
    end else begin
      sf_trk_result_valid <= lookup_fire;
      sf_trk_result <= '0;
      sf_trk_result.entry <= trk_sf_lookup.entry;
      sf_trk_result.outcome <= SF_PROCEED;
    end
  end

  // Tracker
  logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] drs_slot;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      drs_slot[host] = dbuf_hport_drs[host].slot;
    end
  end

  slv_trk #(
      .PIPE         (0),
      .ENTRIES      (TRK_ENTRIES),
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_MPORTS   (1),
      .RWD_RESERVE  (1),
      .EVICT_RESERVE(1)
  ) u_trk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dec_trk_valid           (dec_trk_valid[0]),
      .dec_trk_req             (dec_trk_req[0]),
      .trk_dbuf_release_valid  (trk_dbuf_release_valid[0]),
      .trk_dbuf_release_slot   (trk_dbuf_release_slot[0]),
      .trk_mport_valid         (trk_mport_valid[0]),
      .trk_mport_req           (trk_mport_req[0]),
      .mport_trk_ready         (mport_trk_ready[0]),
      .mport_trk_rd_done_valid (mport_trk_rd_done_valid),
      .mport_trk_rd_done       (mport_trk_rd_done),
      .mport_trk_wr_done_valid (mport_trk_wr_done_valid),
      .mport_trk_wr_done       (mport_trk_wr_done),
      .trk_hport_ndr_valid     (trk_hport_ndr_valid[0]),
      .trk_hport_ndr           (trk_hport_ndr[0]),
      .hport_trk_ndr_take      (hport_trk_ndr_take[0]),
      .trk_qos_entry_free_count(trk_qos_entry_free_count[0]),
      .trk_qos_occupancy       (trk_qos_occupancy[0]),
      .trk_dcm_gen_busy        (trk_dcm_gen_busy[0]),
      .trk_hport_busy          (trk_hport_busy),
      .trk_ras_error_valid     (trk_ras_error_valid),
      .trk_ras_error           (trk_ras_error),
      .trk_sf_lookup_valid     (trk_sf_lookup_valid),
      .trk_sf_lookup           (trk_sf_lookup),
      .sf_trk_read_ready       (sf_read_ready),
      .sf_trk_wrback_ready     (sf_wrback_ready),
      .sf_trk_result_valid     (sf_trk_result_valid),
      .sf_trk_result           (sf_trk_result),
      .trk_sf_evict_valid      (trk_sf_evict_valid),
      .trk_sf_evict_entry      (trk_sf_evict_entry),
      .sf_trk_bi_done_valid    (1'b0),
      .sf_trk_bi_done_entry    ('0),
      .hport_trk_drs_take      (hport_dbuf_drs_take),
      .hport_trk_drs_slot      (drs_slot)
  );

  // Record each grant's slot a cycle after the grant, as the top level does
  always_comb begin
    qos_dbuf_alloc_valid[0] = qos_dec_valid[0];
    qos_dbuf_alloc[0].slot = qos_dec_req[0].slot;
    qos_dbuf_alloc[0].host = qos_dec_req[0].host;
    qos_dbuf_alloc[0].tag = qos_dec_req[0].tag;
    qos_dbuf_alloc[0].read = (qos_dec_req[0].op == OP_RDNC) || (qos_dec_req[0].op == OP_RDS) ||
        (qos_dec_req[0].op == OP_RDE);
  end

  // Data buffer
  slv_dbuf #(
      .DBUF_SLOTS(DBUF_SLOTS),
      .DBUF_BANKS(1),
      .NUM_PIPES (1),
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_MPORTS(1)
  ) u_dbuf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dbuf_qos_slot_valid     (dbuf_qos_slot_valid),
      .dbuf_qos_slot           (dbuf_qos_slot),
      .qos_dbuf_alloc_valid    (qos_dbuf_alloc_valid),
      .qos_dbuf_alloc          (qos_dbuf_alloc),
      .trk_dbuf_release_valid  (trk_dbuf_release_valid),
      .trk_dbuf_release_slot   (trk_dbuf_release_slot),
      .hport_dbuf_wr_valid     (hport_dbuf_wr_valid),
      .hport_dbuf_wr           (hport_dbuf_wr),
      .dbuf_hport_wr_ready     (dbuf_hport_wr_ready),
      .hport_dbuf_rd_valid     (hport_dbuf_rd_valid),
      .hport_dbuf_rd           (hport_dbuf_rd),
      .dbuf_hport_rd_ready     (dbuf_hport_rd_ready),
      .dbuf_hport_rdata_valid  (dbuf_hport_rdata_valid),
      .dbuf_hport_rdata        (dbuf_hport_rdata),
      .mport_dbuf_wr_valid     (mport_dbuf_wr_valid),
      .mport_dbuf_wr           (mport_dbuf_wr),
      .dbuf_mport_wr_ready     (dbuf_mport_wr_ready),
      .mport_dbuf_rd_valid     (mport_dbuf_rd_valid),
      .mport_dbuf_rd           (mport_dbuf_rd),
      .dbuf_mport_rd_ready     (dbuf_mport_rd_ready),
      .dbuf_mport_rdata_valid  (dbuf_mport_rdata_valid),
      .dbuf_mport_rdata        (dbuf_mport_rdata),
      .dbuf_mport_slot_ready   (dbuf_mport_slot_ready),
      .dbuf_mport_slot_poison  (dbuf_mport_slot_poison),
      .dbuf_hport_drs_valid    (dbuf_hport_drs_valid),
      .dbuf_hport_drs          (dbuf_hport_drs),
      .hport_dbuf_drs_take     (hport_dbuf_drs_take),
      .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
      .dbuf_hport_busy         (dbuf_hport_busy),
      .dbuf_ras_error_valid    (dbuf_ras_error_valid),
      .dbuf_ras_error          (dbuf_ras_error)
  );

  // Memory port, with no scrub or sanitize traffic
  slv_mport #(
      .PORT     (0),
      .NUM_PIPES(1)
  ) u_mport (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .trk_mport_valid        (trk_mport_valid[0]),
      .trk_mport_req          (trk_mport_req),
      .mport_trk_ready        (mport_trk_ready[0]),
      .ras_mport_valid        (1'b0),
      .ras_mport_req          ('0),
      .mport_ras_ready        (mport_ras_ready),
      .mport_ras_done_valid   (mport_ras_done_valid),
      .mport_ras_done_error   (mport_ras_done_error),
      .mport_mem_aw_valid     (mem_aw_valid),
      .mem_mport_aw_ready     (mem_aw_ready),
      .mport_mem_aw           (mem_aw),
      .mport_mem_w_valid      (mem_w_valid),
      .mem_mport_w_ready      (mem_w_ready),
      .mport_mem_w            (mem_w),
      .mem_mport_b_valid      (mem_b_valid),
      .mport_mem_b_ready      (mem_b_ready),
      .mem_mport_b            (mem_b),
      .mport_mem_ar_valid     (mem_ar_valid),
      .mem_mport_ar_ready     (mem_ar_ready),
      .mport_mem_ar           (mem_ar),
      .mem_mport_r_valid      (mem_r_valid),
      .mport_mem_r_ready      (mem_r_ready),
      .mem_mport_r            (mem_r),
      .mport_dbuf_wr_valid    (mport_dbuf_wr_valid[0]),
      .mport_dbuf_wr          (mport_dbuf_wr[0]),
      .dbuf_mport_wr_ready    (dbuf_mport_wr_ready[0]),
      .mport_dbuf_rd_valid    (mport_dbuf_rd_valid[0]),
      .mport_dbuf_rd          (mport_dbuf_rd[0]),
      .dbuf_mport_rd_ready    (dbuf_mport_rd_ready[0]),
      .dbuf_mport_rdata_valid (dbuf_mport_rdata_valid[0]),
      .dbuf_mport_rdata       (dbuf_mport_rdata[0]),
      .dbuf_mport_slot_ready  (dbuf_mport_slot_ready),
      .dbuf_mport_slot_poison (dbuf_mport_slot_poison),
      .mport_trk_rd_done_valid(mport_trk_rd_done_valid[0]),
      .mport_trk_rd_done      (mport_trk_rd_done[0]),
      .mport_trk_wr_done_valid(mport_trk_wr_done_valid[0]),
      .mport_trk_wr_done      (mport_trk_wr_done[0]),
      .mport_qos_queue_count  (mport_qos_queue_count)
  );

  // Owner sets per block and tenure
  // A tenure of a block starts at reset and at the end of every sanitize of the block, so the
  // data of one tenure is never seen in another. Its owner set is every mask that a completed
  // ADD or MOVE gave the block while the tenure lasted. A MOVE, and an ADD of a block not
  // sanitized since reset, give their mask only to a tenure that started during the command.
  logic        [  BT_BLOCKS-1:0][TENURES-1:0][NUM_HOSTS-1:0] owners_q;
  logic        [  BT_BLOCKS-1:0]                             write_barred_q;
  dcm_cmd_t                                                  cmd_q;
  logic        [   TENURE_W-1:0]                             cmd_tenure_q;
  logic                                                      event_fresh;
  logic                                                      cmd_taken;
  logic                                                      sanitize_start;
  cmd_result_e                                               event_result;
  logic        [BLOCK_IDX_W-1:0]                             event_block;
  logic                                                      event_done;
  logic                                                      event_grant;

  assign cmd_taken = cmd_valid && csr_dcm_cmd_ready;
  assign sanitize_start = dcm_ras_sanitize_valid && sanitize_ready;
  assign event_result = cmd_result_e'(dcm_csr_event.info[BLOCK_IDX_W+:4]);
  assign event_block = dcm_csr_event.info[BLOCK_IDX_W-1:0];
  assign event_done = dcm_csr_event_valid && (event_result == CMD_DONE);
  assign event_fresh = (cmd_q.opcode == CMD_ADD) && (cmd_tenure_q != '0);
  assign event_grant = event_done && ((cmd_q.opcode == CMD_ADD) || (cmd_q.opcode == CMD_MOVE)) &&
      (event_fresh || (tenure_q[BLOCK_W'(event_block)] != cmd_tenure_q));

  always_ff @(posedge clk) begin
    if (cmd_taken) begin
      cmd_q <= cmd;
      cmd_tenure_q <= tenure_q[BLOCK_W'(cmd.block)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owners_q         <= '0;
      tenure_q         <= '0;
      write_barred_q   <= '0;
      sanitize_open_q  <= 1'b0;
      sanitize_block_q <= '0;
    end else begin
      if (sanitize_start) begin
        sanitize_open_q <= 1'b1;
        sanitize_block_q <= BLOCK_W'(dcm_ras_sanitize_block);
        write_barred_q[BLOCK_W'(dcm_ras_sanitize_block)] <= 1'b1;
      end
      if (sanitize_finish) begin
        sanitize_open_q <= 1'b0;
        tenure_q[sanitize_block_q] <= tenure_q[sanitize_block_q] + 1'b1;
        owners_q[sanitize_block_q][tenure_q[sanitize_block_q]+1'b1] <= '0;
      end
      if (dcm_csr_event_valid && (event_block < BLOCK_IDX_W'(BT_BLOCKS))) begin
        write_barred_q[BLOCK_W'(event_block)] <= 1'b0;
      end
      if (event_grant) begin
        owners_q[BLOCK_W'(event_block)][tenure_q[BLOCK_W'(event_block)]] <=
            owners_q[BLOCK_W'(event_block)][tenure_q[BLOCK_W'(event_block)]] |
            cmd_q.owners[NUM_HOSTS-1:0];
      end
    end
  end

  // Host side: tags in use, from pop to NDR or DRS take
  logic [NUM_HOSTS-1:0][TAGS-1:0] tag_live_q;
  logic [NUM_HOSTS-1:0]           req_pop;
  logic [NUM_HOSTS-1:0]           rwd_pop;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      req_pop[host] = qos_hport_req_pop[host][0];
      rwd_pop[host] = qos_hport_rwd_pop[host][0];
      hport_trk_ndr_take[0][host] = ndr_take[host] && trk_hport_ndr_valid[0][host];
      hport_dbuf_drs_take[host] = drs_take[host] && dbuf_hport_drs_valid[host];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_live_q <= '0;
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (hport_trk_ndr_take[0][host]) begin
          tag_live_q[host][TAG_IDX_W'(trk_hport_ndr[0][host].tag)] <= 1'b0;
        end
        if (hport_dbuf_drs_take[host]) begin
          tag_live_q[host][TAG_IDX_W'(dbuf_hport_drs[host].tag)] <= 1'b0;
        end
        if (req_pop[host]) begin
          tag_live_q[host][req_tag[host]] <= 1'b1;
        end
        if (rwd_pop[host]) begin
          tag_live_q[host][rwd_tag[host]] <= 1'b1;
        end
      end
    end
  end

  // Host side: read each taken DRS line, beat 0 then beat 1 with release
  logic [NUM_HOSTS-1:0][DBUF_SLOTS-1:0] drs_taken_q;
  logic [NUM_HOSTS-1:0][DBUF_SLOTS-1:0] drs_beat_q;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      hport_dbuf_rd_valid[host] = drs_read_valid[host] && drs_taken_q[host][drs_read_slot[host]];
      hport_dbuf_rd[host].slot = SLOT_IDX_W'(drs_read_slot[host]);
      hport_dbuf_rd[host].beat = drs_beat_q[host][drs_read_slot[host]];
      hport_dbuf_rd[host].release_slot = drs_beat_q[host][drs_read_slot[host]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drs_taken_q <= '0;
      drs_beat_q  <= '0;
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (hport_dbuf_rd_valid[host] && dbuf_hport_rd_ready[host]) begin
          drs_beat_q[host][drs_read_slot[host]] <= !drs_beat_q[host][drs_read_slot[host]];
          if (drs_beat_q[host][drs_read_slot[host]]) begin
            drs_taken_q[host][drs_read_slot[host]] <= 1'b0;
          end
        end
        if (hport_dbuf_drs_take[host]) begin
          drs_taken_q[host][SLOT_W'(dbuf_hport_drs[host].slot)] <= 1'b1;
          drs_beat_q[host][SLOT_W'(dbuf_hport_drs[host].slot)]  <= 1'b0;
        end
      end
    end
  end

  // Host side: copy RWD data into each slot that a move names, tagged with the writer
  logic [DBUF_SLOTS-1:0][       1:0] move_beats_q;
  logic [DBUF_SLOTS-1:0][HOST_W-1:0] move_host_q;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      hport_dbuf_wr_valid[host] = rwd_write_valid[host] &&
          move_beats_q[rwd_write_slot[host]][rwd_write_beat[host]] &&
          (move_host_q[rwd_write_slot[host]] == HOST_W'(host));
      hport_dbuf_wr[host] = '0;
      hport_dbuf_wr[host].slot = SLOT_IDX_W'(rwd_write_slot[host]);
      hport_dbuf_wr[host].beat = rwd_write_beat[host];
      hport_dbuf_wr[host].data[DATA_BLOCK_LSB] = 1'(host);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_beats_q <= '0;
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (hport_dbuf_wr_valid[host] && dbuf_hport_wr_ready[host]) begin
          move_beats_q[rwd_write_slot[host]][rwd_write_beat[host]] <= 1'b0;
        end
      end
      // The host port copies a write line into the slot its grant took
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (qos_hport_rwd_pop[host][0]) begin
          move_beats_q[SLOT_W'(dbuf_qos_slot[0])] <= 2'b11;
          move_host_q[SLOT_W'(dbuf_qos_slot[0])]  <= HOST_W'(host);
        end
      end
    end
  end

  // Memory side: outstanding reads, answered in any order, two beats back to back
  logic   [ RECORDS-1:0]               ar_live_q;
  logic   [ RECORDS-1:0][AXI_ID_W-1:0] ar_id_q;
  logic   [ RECORDS-1:0][ BLOCK_W-1:0] ar_block_q;
  logic   [ RECORDS-1:0]               ar_outside_q;
  logic   [RECORD_W-1:0]               ar_free_index;
  logic                                ar_free;
  logic                                r_burst_q;
  logic   [RECORD_W-1:0]               r_burst_record_q;
  logic                                r_hold_q;
  axi_r_t                              r_hold_beat_q;
  logic   [RECORD_W-1:0]               r_hold_record_q;
  logic   [RECORD_W-1:0]               r_source;
  logic   [  DATA_W-1:0]               r_tag;
  axi_r_t                              r_beat;

  always_comb begin
    ar_free = 1'b0;
    ar_free_index = '0;
    for (int record = RECORDS - 1; record >= 0; record--) begin
      if (!ar_live_q[record]) begin
        ar_free = 1'b1;
        ar_free_index = RECORD_W'(record);
      end
    end
  end

  assign mem_ar_ready = ar_ready && ar_free;

  assign r_source = r_burst_q ? r_burst_record_q : r_record;

  always_comb begin
    r_tag = '0;
    r_tag[DATA_MEMORY] = 1'b1;
    r_tag[DATA_BLOCK_LSB+:BLOCK_W] = ar_block_q[r_source];
    r_tag[DATA_OUTSIDE] = ar_outside_q[r_source];
    r_tag[DATA_TENURE_LSB+:TENURE_W] = tenure_q[ar_block_q[r_source]];
    r_beat = '0;
    r_beat.id = ar_id_q[r_source];
    r_beat.data[DATA_W-1:0] = r_tag;
    r_beat.resp = r_resp;
    r_beat.last = r_burst_q;
  end

  assign mem_r_valid = r_hold_q || (r_valid && ar_live_q[r_source]);
  assign mem_r = r_hold_q ? r_hold_beat_q : r_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_live_q <= '0;
      r_burst_q <= 1'b0;
      r_hold_q  <= 1'b0;
    end else begin
      r_hold_q <= mem_r_valid && !mem_r_ready;
      if (!r_hold_q) begin
        r_hold_beat_q   <= r_beat;
        r_hold_record_q <= r_source;
      end
      if (mem_r_valid && mem_r_ready) begin
        if (mem_r.last) begin
          r_burst_q <= 1'b0;
          ar_live_q[r_hold_q?r_hold_record_q : r_source] <= 1'b0;
        end else begin
          r_burst_q <= 1'b1;
          r_burst_record_q <= r_hold_q ? r_hold_record_q : r_source;
        end
      end
      if (mem_ar_valid && mem_ar_ready) begin
        ar_live_q[ar_free_index]    <= 1'b1;
        ar_id_q[ar_free_index]      <= mem_ar.id;
        ar_block_q[ar_free_index]   <= BLOCK_W'(mem_ar.addr[BLOCK_SHIFT+:BLOCK_W]);
        ar_outside_q[ar_free_index] <= (mem_ar.addr[MEM_ADDR_W-1:BLOCK_SHIFT+BLOCK_W] != '0);
      end
    end
  end

  // Memory side: outstanding writes, W in AW order, B in any order once W is complete
  logic [  RECORDS-1:0]                aw_live_q;
  logic [  RECORDS-1:0][ AXI_ID_W-1:0] aw_id_q;
  logic [  RECORDS-1:0][  BLOCK_W-1:0] aw_block_q;
  logic [  RECORDS-1:0]                aw_outside_q;
  logic [  RECORDS-1:0][ORDINAL_W-1:0] aw_ordinal_q;
  logic [  RECORDS-1:0]                aw_written_q;
  logic [ORDINAL_W-1:0]                aw_count_q;
  logic [ORDINAL_W-1:0]                w_count_q;
  logic [ RECORD_W-1:0]                aw_free_index;
  logic                                aw_free;
  logic [ RECORD_W-1:0]                w_record;
  logic                                b_hold_q;
  logic [ RECORD_W-1:0]                b_hold_record_q;
  logic [          1:0]                b_hold_resp_q;
  logic [ RECORD_W-1:0]                b_source;

  always_comb begin
    aw_free = 1'b0;
    aw_free_index = '0;
    w_record = '0;
    for (int record = RECORDS - 1; record >= 0; record--) begin
      if (!aw_live_q[record]) begin
        aw_free = 1'b1;
        aw_free_index = RECORD_W'(record);
      end
      if (aw_live_q[record] && (aw_ordinal_q[record] == w_count_q)) begin
        w_record = RECORD_W'(record);
      end
    end
  end

  assign mem_aw_ready = aw_ready && aw_free;
  assign mem_w_ready = w_ready && (w_count_q != aw_count_q);

  assign b_source = b_hold_q ? b_hold_record_q : b_record;
  assign mem_b_valid = b_hold_q || (b_valid && aw_live_q[b_record] && aw_written_q[b_record]);
  assign mem_b.id = aw_id_q[b_source];
  assign mem_b.resp = b_hold_q ? b_hold_resp_q : b_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_live_q  <= '0;
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_hold_q   <= 1'b0;
    end else begin
      b_hold_q <= mem_b_valid && !mem_b_ready;
      if (!b_hold_q) begin
        b_hold_record_q <= b_record;
        b_hold_resp_q   <= b_resp;
      end
      if (mem_b_valid && mem_b_ready) begin
        aw_live_q[b_source] <= 1'b0;
      end
      if (mem_w_valid && mem_w_ready && mem_w.last) begin
        w_count_q <= w_count_q + 1'b1;
        aw_written_q[w_record] <= 1'b1;
      end
      if (mem_aw_valid && mem_aw_ready) begin
        aw_count_q                  <= aw_count_q + 1'b1;
        aw_live_q[aw_free_index]    <= 1'b1;
        aw_id_q[aw_free_index]      <= mem_aw.id;
        aw_block_q[aw_free_index]   <= BLOCK_W'(mem_aw.addr[BLOCK_SHIFT+:BLOCK_W]);
        aw_outside_q[aw_free_index] <= (mem_aw.addr[MEM_ADDR_W-1:BLOCK_SHIFT+BLOCK_W] != '0);
        aw_ordinal_q[aw_free_index] <= aw_count_q;
        aw_written_q[aw_free_index] <= 1'b0;
      end
    end
  end

  // Constrain the environment
  logic [NUM_HOSTS-1:0] req_valid_q;
  logic [NUM_HOSTS-1:0] rwd_valid_q;
  logic [NUM_HOSTS-1:0] req_pop_q;
  logic [NUM_HOSTS-1:0] rwd_pop_q;
  host_req_t [NUM_HOSTS-1:0] req_head_q;
  host_req_t [NUM_HOSTS-1:0] rwd_head_q;
  range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] ranges_q;
  logic [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0][HPA_IDX_W:0] range_top;

  always_ff @(posedge clk) begin
    req_valid_q <= rst_n ? req_valid : '0;
    rwd_valid_q <= rst_n ? rwd_valid : '0;
    req_pop_q   <= req_pop;
    rwd_pop_q   <= rwd_pop;
    req_head_q  <= req_head;
    rwd_head_q  <= rwd_head;
    ranges_q    <= ranges;
  end

  always_comb begin
    // Keep the ranges legal and fixed, inside the first HPA_BLOCKS host blocks
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
        range_top[host][range] = (HPA_IDX_W + 1)'(range_dpa[host][range]) +
            (HPA_IDX_W + 1)'(range_limit[host][range]) - (HPA_IDX_W + 1)'(range_base[host][range]);
        if (range_enable[host][range]) begin
          assume (range_base[host][range] <= range_limit[host][range]);
          assume (range_top[host][range] < (HPA_IDX_W + 1)'(BT_BLOCKS));
        end else begin
          assume (ranges[host][range] == '0);
        end
      end
    end
    if (rst_n) begin
      assume (ranges == ranges_q);
    end

    // Commands name blocks of the table or just past it
    assume (cmd.block < BLOCK_IDX_W'(2 * BT_BLOCKS));

    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (!rst_n) begin
        assume (!req_valid[host]);
        assume (!rwd_valid[host]);
      end else begin
        // Keep a queue head until it is popped
        if (req_valid_q[host] && !req_pop_q[host]) begin
          assume (req_valid[host] && (req_head[host] == req_head_q[host]));
        end
        if (rwd_valid_q[host] && !rwd_pop_q[host]) begin
          assume (rwd_valid[host] && (rwd_head[host] == rwd_head_q[host]));
        end
      end

      // Use each tag once at a time
      if (req_valid[host]) begin
        assume (!tag_live_q[host][req_tag[host]]);
      end
      if (rwd_valid[host]) begin
        assume (!tag_live_q[host][rwd_tag[host]]);
      end
      if (req_valid[host] && rwd_valid[host]) begin
        assume (req_head[host].tag != rwd_head[host].tag);
      end
    end

    // Answer only outstanding reads, and keep a burst's beats together
    if (rst_n && r_valid && !r_burst_q) begin
      assume (ar_live_q[r_record]);
    end
  end

`ifdef SLV_OWNER_FORMAL_SCRIPT
  // Script the commands: an ADD of block 0 to host 0, then one MOVE of it to host 1
  logic     add_taken_q;
  logic     add_done_q;
  logic     move_taken_q;
  logic     move_done_q;
  dcm_cmd_t cmd_script;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_taken_q  <= 1'b0;
      add_done_q   <= 1'b0;
      move_taken_q <= 1'b0;
      move_done_q  <= 1'b0;
    end else begin
      if (cmd_taken && (cmd.opcode == CMD_ADD)) begin
        add_taken_q <= 1'b1;
      end
      if (cmd_taken && (cmd.opcode == CMD_MOVE)) begin
        move_taken_q <= 1'b1;
      end
      if (add_taken_q && !move_taken_q && dcm_csr_event_valid) begin
        add_done_q <= 1'b1;
      end
      if (move_taken_q && dcm_csr_event_valid) begin
        move_done_q <= 1'b1;
      end
    end
  end

  always_comb begin
    cmd_script = '0;
    cmd_script.opcode = add_taken_q ? CMD_MOVE : CMD_ADD;
    cmd_script.owners = add_taken_q ? MAX_HOSTS'(2) : MAX_HOSTS'(1);
  end

  always_comb begin
    assume (!cmd_valid || !move_taken_q);
    assume (cmd == cmd_script);

    // Map host blocks 0 to 3 to blocks 0 to 3 and use one line, one read tag and one write tag
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      assume (range_enable[host] == 4'b0001);
      assume (range_base[host][0] == '0);
      assume (range_limit[host][0] == 3'd3);
      assume (range_dpa[host][0] == '0);
      assume (req_kind[host] == 2'd0);
      assume (req_tag[host] == '0);
      assume (req_line[host] == '0);
      assume (rwd_kind[host] == 2'd0);
      assume (rwd_tag[host] == TAG_IDX_W'(1));
      assume (rwd_line[host] == '0);
    end

    // Host 0 writes only until the MOVE is taken, and host 1 reads only once it is taken
`ifndef SLV_OWNER_FORMAL_WRITES
    if (move_taken_q) begin
      assume (!rwd_valid[0] || (rwd_valid_q[0] && !rwd_pop_q[0]));
    end
`endif
    if (!move_taken_q) begin
      assume (!req_valid[1]);
    end
    assume (!rwd_valid[1]);
  end
`endif

`ifdef SLV_OWNER_FORMAL_EAGER
  // Pick the lowest waiting slot, record and beat
  logic [NUM_HOSTS-1:0][SLOT_W-1:0] first_taken;
  logic [NUM_HOSTS-1:0][SLOT_W-1:0] first_move_slot;
  logic [ RECORD_W-1:0]             first_read;
  logic [ RECORD_W-1:0]             first_written;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      first_taken[host] = '0;
      first_move_slot[host] = '0;
      for (int slot = DBUF_SLOTS - 1; slot >= 0; slot--) begin
        if (drs_taken_q[host][slot]) begin
          first_taken[host] = SLOT_W'(slot);
        end
        if ((move_beats_q[slot] != '0) && (move_host_q[slot] == HOST_W'(host))) begin
          first_move_slot[host] = SLOT_W'(slot);
        end
      end
    end
    first_read = '0;
    first_written = '0;
    for (int record = RECORDS - 1; record >= 0; record--) begin
      if (ar_live_q[record]) begin
        first_read = RECORD_W'(record);
      end
      if (aw_live_q[record] && aw_written_q[record]) begin
        first_written = RECORD_W'(record);
      end
    end
  end

  // Fix every input but host 1's reads to one schedule
  always_comb begin
    // Offer the commands at once and end sanitizes and flushes at once
    assume (cmd_valid == !move_taken_q);
    assume (sanitize_ready && sanitize_done && flush_done);
    assume (sf_read_ready && sf_wrback_ready);

    // Answer memory at once, lowest record first
    assume (aw_ready && w_ready && ar_ready);
    assume (r_valid == (r_burst_q || (ar_live_q != '0)));
    assume (b_valid);
    assume ((r_resp == 2'd0) && (b_resp == 2'd0));
    if (!r_burst_q) begin
      assume (r_record == first_read);
    end
    assume (b_record == first_written);

    // Send host 0's reads whenever the tag is free
    assume (req_valid[0] == !tag_live_q[0][0]);

`ifdef SLV_OWNER_FORMAL_WRITES
    // Send host 0's writes whenever the tag is free
    assume (rwd_valid[0] == !tag_live_q[0][1]);
`else
    // Send host 0's writes from the ADD's result until the MOVE is taken
    assume (rwd_valid[0] == (((add_done_q && !move_taken_q) ||
                              (rwd_valid_q[0] && !rwd_pop_q[0])) && !tag_live_q[0][1]));
`endif

    // Take every response at once and serve the lowest waiting slot and beat
    assume ((ndr_take == '1) && (drs_take == '1) && (drs_read_valid == '1));
    assume (rwd_write_valid == '1);
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      assume (drs_read_slot[host] == first_taken[host]);
      assume (rwd_write_slot[host] == first_move_slot[host]);
      assume (rwd_write_beat[host] == !move_beats_q[first_move_slot[host]][0]);
    end
  end
`endif

`ifdef SLV_OWNER_FORMAL_COVER
  // Send host 1's reads whenever the tag is free once the MOVE is done
  always_comb begin
    assume (req_valid[1] == (move_done_q && !tag_live_q[1][0]));
  end
`endif

  // No response carries a block's data to a host outside the owner set of its tenure
  logic [NUM_HOSTS-1:0][DATA_W-1:0] drs_tag;
  logic [NUM_HOSTS-1:0]             drs_owner;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      drs_tag[host] = dbuf_hport_rdata[host].data[DATA_W-1:0];
      drs_owner[host] = drs_tag[host][DATA_MEMORY] && !drs_tag[host][DATA_OUTSIDE] &&
          owners_q[drs_tag[host][DATA_BLOCK_LSB+:BLOCK_W]]
                  [drs_tag[host][DATA_TENURE_LSB+:TENURE_W]][host];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        assert (!dbuf_hport_rdata_valid[host] || drs_owner[host]);
      end
    end
  end

  // A host write reaches memory only for an owner of the block's current tenure, and never
  // from the start of the block's sanitize to its command result
  logic [DATA_W-1:0] w_tag;
  logic [BLOCK_W-1:0] w_block;
  logic w_owner;
  logic aw_barred;

  assign w_tag = mem_w.data[DATA_W-1:0];
  assign w_block = aw_block_q[w_record];
  assign w_owner = !w_tag[DATA_MEMORY] && !aw_outside_q[w_record] &&
      owners_q[w_block][tenure_q[w_block]][1'(w_tag[DATA_BLOCK_LSB])];
  assign aw_barred = write_barred_q[BLOCK_W'(mem_aw.addr[BLOCK_SHIFT+:BLOCK_W])];

  always_comb begin
    if (rst_n) begin
      assert (!(mem_w_valid && mem_w_ready) || w_owner);
      assert (!(mem_aw_valid && mem_aw_ready) || !aw_barred);
    end
  end

  // Never more bursts outstanding than the tracker has entries
  always_comb begin
    if (rst_n) begin
      assert (!mem_ar_valid || ar_free);
      assert (!mem_aw_valid || aw_free);
    end
  end

  // Find the losing host's read line handed over while a MOVE of its block runs
  logic [BT_BLOCKS-1:0] move_active_q;
  logic [BT_BLOCKS-1:0][NUM_HOSTS-1:0] move_owners_q;
  logic [NUM_HOSTS-1:0] losing_read;
  logic [BLOCK_W-1:0] cmd_block;

  assign cmd_block = BLOCK_W'(cmd.block);

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      losing_read[host] = dbuf_hport_rdata_valid[host] && drs_owner[host] &&
          move_active_q[drs_tag[host][DATA_BLOCK_LSB+:BLOCK_W]] &&
          !move_owners_q[drs_tag[host][DATA_BLOCK_LSB+:BLOCK_W]][host];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_active_q <= '0;
    end else begin
      if (dcm_csr_event_valid && (event_block < BLOCK_IDX_W'(BT_BLOCKS))) begin
        move_active_q[BLOCK_W'(event_block)] <= 1'b0;
      end
      // Set after the clear, because a MOVE can be taken in the cycle of the previous result
      if (cmd_taken && (cmd.opcode == CMD_MOVE) && (cmd.block < BLOCK_IDX_W'(BT_BLOCKS))) begin
        move_active_q[cmd_block] <= 1'b1;
        move_owners_q[cmd_block] <= cmd.owners[NUM_HOSTS-1:0];
      end
    end
  end

  // Find the gaining host's read of the tenure that a MOVE started
  logic [BT_BLOCKS-1:0][TENURES-1:0][NUM_HOSTS-1:0] move_gain_q;
  logic [BT_BLOCKS-1:0] move_handover_q;
  logic [NUM_HOSTS-1:0] gaining_read;
  logic [NUM_HOSTS-1:0] gaining_read_after_handover;
  logic [BLOCK_W-1:0] grant_block;

  assign grant_block = BLOCK_W'(event_block);

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      gaining_read[host] = dbuf_hport_rdata_valid[host] && drs_owner[host] &&
          move_gain_q[drs_tag[host][DATA_BLOCK_LSB+:BLOCK_W]]
                     [drs_tag[host][DATA_TENURE_LSB+:TENURE_W]][host];
      gaining_read_after_handover[host] = gaining_read[host] &&
          move_handover_q[drs_tag[host][DATA_BLOCK_LSB+:BLOCK_W]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_gain_q <= '0;
      move_handover_q <= '0;
    end else begin
      if (cmd_taken && (cmd.opcode == CMD_MOVE) && (cmd.block < BLOCK_IDX_W'(BT_BLOCKS))) begin
        move_handover_q[cmd_block] <= 1'b0;
      end
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (losing_read[host]) begin
          move_handover_q[drs_tag[host][DATA_BLOCK_LSB+:BLOCK_W]] <= 1'b1;
        end
      end
      if (event_grant && (cmd_q.opcode == CMD_MOVE)) begin
        move_gain_q[grant_block][tenure_q[grant_block]] <=
            cmd_q.owners[NUM_HOSTS-1:0] & ~owners_q[grant_block][cmd_tenure_q];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (event_grant);
`ifdef SLV_OWNER_FORMAL_WRITES
      cover (mem_w_valid && mem_w_ready);
`endif
      cover (losing_read != '0);
      cover (gaining_read != '0);
      cover (gaining_read_after_handover != '0);
    end
  end

endmodule
