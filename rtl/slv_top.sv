// Silverton-PMC top level

module slv_top
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_MPORTS    = 4,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned DBUF_BANKS    = 8,
    parameter int unsigned SF_SETS       = 1024,
    parameter int unsigned SF_WAYS       = 8,
    parameter int unsigned BIT_ENTRIES   = 32,
    parameter int unsigned BT_BLOCKS     = 2048,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2,
    parameter int unsigned BLOCK_SHIFT   = 28
) (
    input logic clk,
    input logic rst_n,

    // Host ports, link block to device
    input  logic       [NUM_HOSTS-1:0] lnk_slv_req_valid,
    output logic       [NUM_HOSTS-1:0] slv_lnk_req_ready,
    input  req_msg_t   [NUM_HOSTS-1:0] lnk_slv_req_msg,
    output logic       [NUM_HOSTS-1:0] slv_lnk_req_credit,
    input  logic       [NUM_HOSTS-1:0] lnk_slv_rwd_valid,
    output logic       [NUM_HOSTS-1:0] slv_lnk_rwd_ready,
    input  rwd_msg_t   [NUM_HOSTS-1:0] lnk_slv_rwd_msg,
    output logic       [NUM_HOSTS-1:0] slv_lnk_rwd_credit,
    input  logic       [NUM_HOSTS-1:0] lnk_slv_birsp_valid,
    output logic       [NUM_HOSTS-1:0] slv_lnk_birsp_ready,
    input  birsp_msg_t [NUM_HOSTS-1:0] lnk_slv_birsp_msg,
    output logic       [NUM_HOSTS-1:0] slv_lnk_birsp_credit,

    // Host ports, device to link block
    output logic       [NUM_HOSTS-1:0] slv_lnk_ndr_valid,
    input  logic       [NUM_HOSTS-1:0] lnk_slv_ndr_ready,
    output ndr_msg_t   [NUM_HOSTS-1:0] slv_lnk_ndr_msg,
    input  logic       [NUM_HOSTS-1:0] lnk_slv_ndr_credit,
    output logic       [NUM_HOSTS-1:0] slv_lnk_drs_valid,
    input  logic       [NUM_HOSTS-1:0] lnk_slv_drs_ready,
    output drs_msg_t   [NUM_HOSTS-1:0] slv_lnk_drs_msg,
    input  logic       [NUM_HOSTS-1:0] lnk_slv_drs_credit,
    output logic       [NUM_HOSTS-1:0] slv_lnk_bisnp_valid,
    input  logic       [NUM_HOSTS-1:0] lnk_slv_bisnp_ready,
    output bisnp_msg_t [NUM_HOSTS-1:0] slv_lnk_bisnp_msg,
    input  logic       [NUM_HOSTS-1:0] lnk_slv_bisnp_credit,

    // Host port resets
    input  logic [NUM_HOSTS-1:0] lnk_slv_port_reset_req,
    output logic [NUM_HOSTS-1:0] slv_lnk_port_reset_active,

    // Memory ports
    output logic    [NUM_MPORTS-1:0] slv_mem_aw_valid,
    input  logic    [NUM_MPORTS-1:0] mem_slv_aw_ready,
    output axi_ax_t [NUM_MPORTS-1:0] slv_mem_aw,
    output logic    [NUM_MPORTS-1:0] slv_mem_w_valid,
    input  logic    [NUM_MPORTS-1:0] mem_slv_w_ready,
    output axi_w_t  [NUM_MPORTS-1:0] slv_mem_w,
    input  logic    [NUM_MPORTS-1:0] mem_slv_b_valid,
    output logic    [NUM_MPORTS-1:0] slv_mem_b_ready,
    input  axi_b_t  [NUM_MPORTS-1:0] mem_slv_b,
    output logic    [NUM_MPORTS-1:0] slv_mem_ar_valid,
    input  logic    [NUM_MPORTS-1:0] mem_slv_ar_ready,
    output axi_ax_t [NUM_MPORTS-1:0] slv_mem_ar,
    input  logic    [NUM_MPORTS-1:0] mem_slv_r_valid,
    output logic    [NUM_MPORTS-1:0] slv_mem_r_ready,
    input  axi_r_t  [NUM_MPORTS-1:0] mem_slv_r,

    // Configuration
    input  logic                  apb_slv_psel,
    input  logic                  apb_slv_penable,
    input  logic                  apb_slv_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_slv_paddr,
    input  logic [APB_DATA_W-1:0] apb_slv_pwdata,
    output logic [APB_DATA_W-1:0] slv_apb_prdata,
    output logic                  slv_apb_pready,
    output logic                  slv_apb_pslverr,

    output logic slv_irq
);

  localparam int unsigned TRK_HALF = TRK_ENTRIES / NUM_PIPES;
  localparam int unsigned BIT_HALF = BIT_ENTRIES / NUM_PIPES;

  // Host port to grant
  logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_req_valid;
  host_req_t [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_req;
  logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_req_pop;
  logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_rwd_valid;
  host_req_t [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_rwd;
  logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_rwd_pop;

  // Grant, decode and block table
  logic         [NUM_PIPES-1:0]                  qos_dec_valid;
  pipe_req_t    [NUM_PIPES-1:0]                  qos_dec_req;
  logic                                          dcm_qos_hold;
  logic         [NUM_PIPES-1:0]                  dec_dcm_bt_ren;
  logic         [NUM_PIPES-1:0][BLOCK_IDX_W-1:0] dec_dcm_bt_addr;
  block_entry_t [NUM_PIPES-1:0]                  dcm_dec_bt_entry;
  logic                                          dcm_dec_generation;
  logic         [NUM_PIPES-1:0][1:0]             dec_dcm_gen_busy;
  logic         [NUM_PIPES-1:0]                  dec_trk_valid;
  trk_req_t     [NUM_PIPES-1:0]                  dec_trk_req;

  // Tracker
  logic        [NUM_PIPES-1:0]                  trk_dbuf_release_valid;
  logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0]  trk_dbuf_release_slot;
  logic        [NUM_PIPES-1:0][NUM_MPORTS-1:0]  trk_mport_valid;
  mem_req_t    [NUM_PIPES-1:0]                  trk_mport_req;
  logic        [NUM_PIPES-1:0][NUM_MPORTS-1:0]  mport_trk_ready;
  logic        [NUM_PIPES-1:0][NUM_HOSTS-1:0]   trk_hport_ndr_valid;
  ndr_ready_t  [NUM_PIPES-1:0][NUM_HOSTS-1:0]   trk_hport_ndr;
  logic        [NUM_PIPES-1:0][NUM_HOSTS-1:0]   hport_trk_ndr_take;
  logic        [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count;
  logic        [NUM_PIPES-1:0][COUNT_W-1:0]     trk_qos_occupancy;
  logic        [NUM_PIPES-1:0][1:0]             trk_dcm_gen_busy;
  logic        [NUM_PIPES-1:0][NUM_HOSTS-1:0]   trk_hport_busy_by_pipe;
  logic        [NUM_HOSTS-1:0]                  trk_hport_busy;
  logic          [NUM_PIPES-1:0]                trk_ras_error_valid;
  error_record_t [NUM_PIPES-1:0]                trk_ras_error;

  // Data buffer
  logic        [NUM_PIPES-1:0]                     dbuf_qos_slot_valid;
  logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0]     dbuf_qos_slot;
  logic        [NUM_PIPES-1:0]                     qos_dbuf_alloc_valid;
  slot_alloc_t [NUM_PIPES-1:0]                     qos_dbuf_alloc;
  logic        [NUM_HOSTS-1:0]                     hport_dbuf_wr_valid;
  dbuf_write_t [NUM_HOSTS-1:0]                     hport_dbuf_wr;
  logic        [NUM_HOSTS-1:0]                     dbuf_hport_wr_ready;
  logic        [NUM_HOSTS-1:0]                     hport_dbuf_rd_valid;
  dbuf_read_t  [NUM_HOSTS-1:0]                     hport_dbuf_rd;
  logic        [NUM_HOSTS-1:0]                     dbuf_hport_rd_ready;
  logic        [NUM_HOSTS-1:0]                     dbuf_hport_rdata_valid;
  dbuf_rdata_t [NUM_HOSTS-1:0]                     dbuf_hport_rdata;
  logic        [NUM_MPORTS-1:0]                    mport_dbuf_wr_valid;
  dbuf_write_t [NUM_MPORTS-1:0]                    mport_dbuf_wr;
  logic        [NUM_MPORTS-1:0]                    dbuf_mport_wr_ready;
  logic        [NUM_MPORTS-1:0]                    mport_dbuf_rd_valid;
  dbuf_read_t  [NUM_MPORTS-1:0]                    mport_dbuf_rd;
  logic        [NUM_MPORTS-1:0]                    dbuf_mport_rd_ready;
  logic        [NUM_MPORTS-1:0]                    dbuf_mport_rdata_valid;
  dbuf_rdata_t [NUM_MPORTS-1:0]                    dbuf_mport_rdata;
  logic        [(1<<SLOT_IDX_W)-1:0]               dbuf_mport_slot_ready;
  logic        [(1<<SLOT_IDX_W)-1:0]               dbuf_mport_slot_poison;
  logic        [NUM_HOSTS-1:0]                     dbuf_hport_drs_valid;
  drs_ready_t  [NUM_HOSTS-1:0]                     dbuf_hport_drs;
  logic        [NUM_HOSTS-1:0]                     hport_dbuf_drs_take;
  logic        [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count;
  logic        [NUM_HOSTS-1:0]                     dbuf_hport_busy;
  logic                                            dbuf_ras_error_valid;
  error_record_t                                   dbuf_ras_error;

  // Memory ports
  logic      [NUM_MPORTS-1:0][NUM_PIPES-1:0] mport_valid_by_pipe;
  logic      [NUM_MPORTS-1:0][NUM_PIPES-1:0] mport_ready_by_pipe;
  logic      [NUM_MPORTS-1:0]                mport_trk_rd_done_valid;
  mem_done_t [NUM_MPORTS-1:0]                mport_trk_rd_done;
  logic      [NUM_MPORTS-1:0]                mport_trk_wr_done_valid;
  mem_done_t [NUM_MPORTS-1:0]                mport_trk_wr_done;
  logic      [NUM_MPORTS-1:0][COUNT_W-1:0]   mport_qos_queue_count;

  // RAS
  logic         [NUM_MPORTS-1:0] ras_mport_valid;
  ras_mem_req_t [NUM_MPORTS-1:0] ras_mport_req;
  logic         [NUM_MPORTS-1:0] mport_ras_ready;
  logic         [NUM_MPORTS-1:0] mport_ras_done_valid;
  logic         [NUM_MPORTS-1:0] mport_ras_done_error;
  logic                          ras_dcm_lookup_valid;
  logic         [BLOCK_IDX_W-1:0] ras_dcm_lookup_block;
  logic                          dcm_ras_lookup_valid;
  block_entry_t                  dcm_ras_lookup_entry;
  logic                          dcm_ras_sanitize_valid;
  logic         [BLOCK_IDX_W-1:0] dcm_ras_sanitize_block;
  ways_e                         dcm_ras_sanitize_ways;
  logic         [GRANULE_W-1:0]  dcm_ras_sanitize_granule;
  logic                          ras_dcm_sanitize_ready;
  logic                          ras_dcm_sanitize_done;
  logic          [NUM_HOSTS-1:0] hport_ras_error_valid;
  error_record_t [NUM_HOSTS-1:0] hport_ras_error;
  logic                          ras_csr_error_valid;
  error_record_t                 ras_csr_error;
  logic                          csr_ras_error_pop;
  logic          [15:0]          ras_csr_error_overflow;
  logic          [COUNT_W-1:0]   ras_csr_error_count;

  // Snoop filter
  logic       [NUM_PIPES-1:0]                  trk_sf_lookup_valid;
  sf_lookup_t [NUM_PIPES-1:0]                  trk_sf_lookup;
  logic       [NUM_PIPES-1:0]                  sf_trk_read_ready;
  logic       [NUM_PIPES-1:0]                  sf_trk_wrback_ready;
  logic       [NUM_PIPES-1:0]                  sf_trk_result_valid;
  sf_result_t [NUM_PIPES-1:0]                  sf_trk_result;
  logic       [NUM_PIPES-1:0]                  trk_sf_evict_valid;
  logic       [NUM_PIPES-1:0][TRK_IDX_W-1:0]   trk_sf_evict_entry;
  logic       [NUM_PIPES-1:0]                  sf_trk_bi_done_valid;
  logic       [NUM_PIPES-1:0][TRK_IDX_W-1:0]   sf_trk_bi_done_entry;
  logic       [NUM_PIPES-1:0][NUM_HOSTS-1:0]   sf_hport_bisnp_valid;
  bisnp_msg_t [NUM_PIPES-1:0][NUM_HOSTS-1:0]   sf_hport_bisnp;
  logic       [NUM_PIPES-1:0][NUM_HOSTS-1:0]   hport_sf_bisnp_take;
  logic       [NUM_HOSTS-1:0]                  hport_sf_birsp_valid;
  logic       [NUM_HOSTS-1:0][TAG_W-1:0]       hport_sf_birsp_tag;
  logic       [NUM_PIPES-1:0][NUM_HOSTS-1:0]   sf_hport_busy_by_pipe;
  logic       [NUM_HOSTS-1:0]                  sf_hport_busy;
  logic       [NUM_HOSTS-1:0]                  hport_sf_host_busy;
  logic       [NUM_PIPES-1:0][NUM_HOSTS-1:0]   hport_trk_drs_take;
  logic       [NUM_HOSTS-1:0][SLOT_IDX_W-1:0]  hport_trk_drs_slot;
  logic                                        dcm_sf_flush_valid;
  logic       [BLOCK_IDX_W-1:0]                dcm_sf_flush_block;
  logic       [NUM_PIPES-1:0]                  sf_dcm_flush_done_by_pipe;
  logic                                        sf_dcm_flush_done;
  logic       [NUM_PIPES-1:0]                  sf_init_done;

  // Registers and status
  range_t        [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_dec_range;
  qos_host_cfg_t [NUM_HOSTS-1:0]                      csr_qos_host_cfg;
  logic          [2:0][COUNT_W-1:0]                   csr_qos_load_threshold;
  logic          [LOAD_CLASS_W-1:0]                   qos_hport_load_class;
  logic                                               csr_dcm_cmd_valid;
  dcm_cmd_t                                           csr_dcm_cmd;
  logic                                               dcm_csr_cmd_ready;
  logic                                               dcm_csr_event_valid;
  event_t                                             dcm_csr_event;
  logic                                               dcm_csr_busy;
  logic                                               dcm_init_done;
  logic          [NUM_HOSTS-1:0]                      dcm_csr_host_coherent;
  logic          [NUM_HOSTS-1:0]                      csr_hport_reset_req;
  logic          [NUM_HOSTS-1:0]                      hport_reset_active;
  logic          [NUM_HOSTS-1:0]                      hport_csr_event_valid;
  event_t        [NUM_HOSTS-1:0]                      hport_csr_event;
  logic          [NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0] hport_csr_error_pulse;
  logic                                               csr_ras_scrub_enable;
  logic          [DPA_LINE_W-1:0]                     csr_ras_scrub_start;
  logic          [DPA_LINE_W-1:0]                     csr_ras_scrub_end;
  logic          [15:0]                               csr_ras_scrub_interval;
  logic          [DPA_LINE_W-1:0]                     ras_csr_scrub_position;
  logic                                               init_done;

  // Synchronize the release of reset
  logic core_rst_n;

  slv_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // Hold every port until the block table and the filter are cleared
  assign init_done = dcm_init_done && (&sf_init_done);
  assign slv_lnk_port_reset_active = hport_reset_active;

  // Host ports
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_hport
    logic [NUM_PIPES-1:0]       trk_ndr_valid;
    ndr_ready_t [NUM_PIPES-1:0] trk_ndr;
    logic [NUM_PIPES-1:0]       trk_ndr_take;
    logic [NUM_PIPES-1:0]       bisnp_valid;
    bisnp_msg_t [NUM_PIPES-1:0] bisnp;
    logic [NUM_PIPES-1:0]       bisnp_take;

    for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
      assign trk_ndr_valid[pipe] = trk_hport_ndr_valid[pipe][host];
      assign trk_ndr[pipe] = trk_hport_ndr[pipe][host];
      assign hport_trk_ndr_take[pipe][host] = trk_ndr_take[pipe];
      assign bisnp_valid[pipe] = sf_hport_bisnp_valid[pipe][host];
      assign bisnp[pipe] = sf_hport_bisnp[pipe][host];
      assign hport_sf_bisnp_take[pipe][host] = bisnp_take[pipe];

      // Tell the slot's own tracker half that its read data was handed over
      assign hport_trk_drs_take[pipe][host] = hport_dbuf_drs_take[host] &&
          ((NUM_PIPES == 1) || (dbuf_hport_drs[host].slot[SLOT_IDX_W-1] == 1'(pipe)));
    end

    assign hport_trk_drs_slot[host] = dbuf_hport_drs[host].slot;

    slv_hport #(
        .HOST_ID    (host),
        .NUM_PIPES  (NUM_PIPES),
        .BLOCK_SHIFT(BLOCK_SHIFT)
    ) u_hport (
        .clk                   (clk),
        .rst_n                 (core_rst_n),
        .lnk_hport_req_valid   (lnk_slv_req_valid[host]),
        .hport_lnk_req_ready   (slv_lnk_req_ready[host]),
        .lnk_hport_req_msg     (lnk_slv_req_msg[host]),
        .hport_lnk_req_credit  (slv_lnk_req_credit[host]),
        .lnk_hport_rwd_valid   (lnk_slv_rwd_valid[host]),
        .hport_lnk_rwd_ready   (slv_lnk_rwd_ready[host]),
        .lnk_hport_rwd_msg     (lnk_slv_rwd_msg[host]),
        .hport_lnk_rwd_credit  (slv_lnk_rwd_credit[host]),
        .lnk_hport_birsp_valid (lnk_slv_birsp_valid[host]),
        .hport_lnk_birsp_ready (slv_lnk_birsp_ready[host]),
        .lnk_hport_birsp_msg   (lnk_slv_birsp_msg[host]),
        .hport_lnk_birsp_credit(slv_lnk_birsp_credit[host]),
        .hport_lnk_ndr_valid   (slv_lnk_ndr_valid[host]),
        .lnk_hport_ndr_ready   (lnk_slv_ndr_ready[host]),
        .hport_lnk_ndr_msg     (slv_lnk_ndr_msg[host]),
        .lnk_hport_ndr_credit  (lnk_slv_ndr_credit[host]),
        .hport_lnk_drs_valid   (slv_lnk_drs_valid[host]),
        .lnk_hport_drs_ready   (lnk_slv_drs_ready[host]),
        .hport_lnk_drs_msg     (slv_lnk_drs_msg[host]),
        .lnk_hport_drs_credit  (lnk_slv_drs_credit[host]),
        .hport_lnk_bisnp_valid (slv_lnk_bisnp_valid[host]),
        .lnk_hport_bisnp_ready (lnk_slv_bisnp_ready[host]),
        .hport_lnk_bisnp_msg   (slv_lnk_bisnp_msg[host]),
        .lnk_hport_bisnp_credit(lnk_slv_bisnp_credit[host]),
        .lnk_hport_reset_req   (lnk_slv_port_reset_req[host]),
        .csr_hport_reset_req   (csr_hport_reset_req[host]),
        .hport_reset_active    (hport_reset_active[host]),
        .init_done             (init_done),
        .hport_qos_req_valid   (hport_qos_req_valid[host]),
        .hport_qos_req         (hport_qos_req[host]),
        .qos_hport_req_pop     (qos_hport_req_pop[host]),
        .hport_qos_rwd_valid   (hport_qos_rwd_valid[host]),
        .hport_qos_rwd         (hport_qos_rwd[host]),
        .qos_hport_rwd_pop     (qos_hport_rwd_pop[host]),
        .dbuf_hport_slot       (dbuf_qos_slot),
        .hport_dbuf_wr_valid   (hport_dbuf_wr_valid[host]),
        .hport_dbuf_wr         (hport_dbuf_wr[host]),
        .dbuf_hport_wr_ready   (dbuf_hport_wr_ready[host]),
        .dbuf_hport_drs_valid  (dbuf_hport_drs_valid[host]),
        .dbuf_hport_drs        (dbuf_hport_drs[host]),
        .hport_dbuf_drs_take   (hport_dbuf_drs_take[host]),
        .hport_dbuf_rd_valid   (hport_dbuf_rd_valid[host]),
        .hport_dbuf_rd         (hport_dbuf_rd[host]),
        .dbuf_hport_rd_ready   (dbuf_hport_rd_ready[host]),
        .dbuf_hport_rdata_valid(dbuf_hport_rdata_valid[host]),
        .dbuf_hport_rdata      (dbuf_hport_rdata[host]),
        .trk_hport_ndr_valid   (trk_ndr_valid),
        .trk_hport_ndr         (trk_ndr),
        .hport_trk_ndr_take    (trk_ndr_take),
        .sf_hport_bisnp_valid  (bisnp_valid),
        .sf_hport_bisnp        (bisnp),
        .hport_sf_bisnp_take   (bisnp_take),
        .hport_sf_birsp_valid  (hport_sf_birsp_valid[host]),
        .hport_sf_birsp_tag    (hport_sf_birsp_tag[host]),
        .trk_hport_busy        (trk_hport_busy[host]),
        .dbuf_hport_busy       (dbuf_hport_busy[host]),
        .sf_hport_busy         (sf_hport_busy[host]),
        .hport_sf_host_busy    (hport_sf_host_busy[host]),
        .qos_hport_load_class  (qos_hport_load_class),
        .hport_csr_event_valid (hport_csr_event_valid[host]),
        .hport_csr_event       (hport_csr_event[host]),
        .hport_ras_error_valid (hport_ras_error_valid[host]),
        .hport_ras_error       (hport_ras_error[host]),
        .hport_csr_error_pulse (hport_csr_error_pulse[host])
    );
  end

  // Grant stage
  slv_qos #(
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_PIPES    (NUM_PIPES),
      .NUM_MPORTS   (NUM_MPORTS),
      .TRK_ENTRIES  (TRK_ENTRIES),
      .DBUF_SLOTS   (DBUF_SLOTS),
      .RWD_RESERVE  (RWD_RESERVE),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) u_qos (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .hport_qos_req_valid     (hport_qos_req_valid),
      .hport_qos_req           (hport_qos_req),
      .qos_hport_req_pop       (qos_hport_req_pop),
      .hport_qos_rwd_valid     (hport_qos_rwd_valid),
      .hport_qos_rwd           (hport_qos_rwd),
      .qos_hport_rwd_pop       (qos_hport_rwd_pop),
      .qos_dec_valid           (qos_dec_valid),
      .qos_dec_req             (qos_dec_req),
      .dcm_qos_hold            (dcm_qos_hold),
      .dbuf_qos_slot_valid     (dbuf_qos_slot_valid),
      .dbuf_qos_slot           (dbuf_qos_slot),
      .trk_qos_entry_free_count(trk_qos_entry_free_count),
      .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
      .csr_qos_host_cfg        (csr_qos_host_cfg),
      .csr_qos_load_threshold  (csr_qos_load_threshold),
      .trk_qos_occupancy       (trk_qos_occupancy),
      .mport_qos_queue_count   (mport_qos_queue_count),
      .qos_hport_load_class    (qos_hport_load_class)
  );

  // Request pipelines
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    slv_decode #(
        .NUM_HOSTS  (NUM_HOSTS),
        .NUM_MPORTS (NUM_MPORTS),
        .BLOCK_SHIFT(BLOCK_SHIFT)
    ) u_decode (
        .clk               (clk),
        .rst_n             (core_rst_n),
        .qos_dec_valid     (qos_dec_valid[pipe]),
        .qos_dec_req       (qos_dec_req[pipe]),
        .csr_dec_range     (csr_dec_range),
        .dec_dcm_bt_ren    (dec_dcm_bt_ren[pipe]),
        .dec_dcm_bt_addr   (dec_dcm_bt_addr[pipe]),
        .dcm_dec_bt_entry  (dcm_dec_bt_entry[pipe]),
        .dcm_dec_generation(dcm_dec_generation),
        .dec_trk_valid     (dec_trk_valid[pipe]),
        .dec_trk_req       (dec_trk_req[pipe]),
        .dec_dcm_gen_busy  (dec_dcm_gen_busy[pipe])
    );

    slv_trk #(
        .PIPE         (pipe),
        .ENTRIES      (TRK_HALF),
        .NUM_HOSTS    (NUM_HOSTS),
        .NUM_MPORTS   (NUM_MPORTS),
        .RWD_RESERVE  (RWD_RESERVE),
        .EVICT_RESERVE(EVICT_RESERVE)
    ) u_trk (
        .clk                     (clk),
        .rst_n                   (core_rst_n),
        .dec_trk_valid           (dec_trk_valid[pipe]),
        .dec_trk_req             (dec_trk_req[pipe]),
        .trk_dbuf_release_valid  (trk_dbuf_release_valid[pipe]),
        .trk_dbuf_release_slot   (trk_dbuf_release_slot[pipe]),
        .trk_mport_valid         (trk_mport_valid[pipe]),
        .trk_mport_req           (trk_mport_req[pipe]),
        .mport_trk_ready         (mport_trk_ready[pipe]),
        .mport_trk_rd_done_valid (mport_trk_rd_done_valid),
        .mport_trk_rd_done       (mport_trk_rd_done),
        .mport_trk_wr_done_valid (mport_trk_wr_done_valid),
        .mport_trk_wr_done       (mport_trk_wr_done),
        .trk_hport_ndr_valid     (trk_hport_ndr_valid[pipe]),
        .trk_hport_ndr           (trk_hport_ndr[pipe]),
        .hport_trk_ndr_take      (hport_trk_ndr_take[pipe]),
        .trk_qos_entry_free_count(trk_qos_entry_free_count[pipe]),
        .trk_qos_occupancy       (trk_qos_occupancy[pipe]),
        .trk_dcm_gen_busy        (trk_dcm_gen_busy[pipe]),
        .trk_hport_busy          (trk_hport_busy_by_pipe[pipe]),
        .trk_ras_error_valid     (trk_ras_error_valid[pipe]),
        .trk_ras_error           (trk_ras_error[pipe]),
        .trk_sf_lookup_valid     (trk_sf_lookup_valid[pipe]),
        .trk_sf_lookup           (trk_sf_lookup[pipe]),
        .sf_trk_read_ready       (sf_trk_read_ready[pipe]),
        .sf_trk_wrback_ready     (sf_trk_wrback_ready[pipe]),
        .sf_trk_result_valid     (sf_trk_result_valid[pipe]),
        .sf_trk_result           (sf_trk_result[pipe]),
        .trk_sf_evict_valid      (trk_sf_evict_valid[pipe]),
        .trk_sf_evict_entry      (trk_sf_evict_entry[pipe]),
        .sf_trk_bi_done_valid    (sf_trk_bi_done_valid[pipe]),
        .sf_trk_bi_done_entry    (sf_trk_bi_done_entry[pipe]),
        .hport_trk_drs_take      (hport_trk_drs_take[pipe]),
        .hport_trk_drs_slot      (hport_trk_drs_slot)
    );

    slv_sf #(
        .PIPE         (pipe),
        .NUM_PIPES    (NUM_PIPES),
        .NUM_HOSTS    (NUM_HOSTS),
        .SETS         (SF_SETS),
        .WAYS         (SF_WAYS),
        .BIT_ENTRIES  (BIT_HALF),
        .EVICT_RESERVE(EVICT_RESERVE),
        .TRK_ENTRIES  (TRK_HALF),
        .BLOCK_SHIFT  (BLOCK_SHIFT)
    ) u_sf (
        .clk                  (clk),
        .rst_n                (core_rst_n),
        .trk_sf_lookup_valid  (trk_sf_lookup_valid[pipe]),
        .trk_sf_lookup        (trk_sf_lookup[pipe]),
        .sf_trk_read_ready    (sf_trk_read_ready[pipe]),
        .sf_trk_wrback_ready  (sf_trk_wrback_ready[pipe]),
        .sf_trk_result_valid  (sf_trk_result_valid[pipe]),
        .sf_trk_result        (sf_trk_result[pipe]),
        .trk_sf_evict_valid   (trk_sf_evict_valid[pipe]),
        .trk_sf_evict_entry   (trk_sf_evict_entry[pipe]),
        .sf_trk_bi_done_valid (sf_trk_bi_done_valid[pipe]),
        .sf_trk_bi_done_entry (sf_trk_bi_done_entry[pipe]),
        .sf_hport_bisnp_valid (sf_hport_bisnp_valid[pipe]),
        .sf_hport_bisnp       (sf_hport_bisnp[pipe]),
        .hport_sf_bisnp_take  (hport_sf_bisnp_take[pipe]),
        .hport_sf_birsp_valid (hport_sf_birsp_valid),
        .hport_sf_birsp_tag   (hport_sf_birsp_tag),
        .csr_sf_range         (csr_dec_range),
        .hport_sf_reset_active(hport_reset_active),
        .hport_sf_host_busy   (hport_sf_host_busy),
        .sf_hport_busy        (sf_hport_busy_by_pipe[pipe]),
        .dcm_sf_flush_valid   (dcm_sf_flush_valid),
        .dcm_sf_flush_block   (dcm_sf_flush_block),
        .sf_dcm_flush_done    (sf_dcm_flush_done_by_pipe[pipe]),
        .sf_init_done         (sf_init_done[pipe])
    );
  end

  // Merge tracker and filter status over the pipelines
  always_comb begin
    trk_hport_busy = '0;
    sf_hport_busy = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      trk_hport_busy |= trk_hport_busy_by_pipe[pipe];
      sf_hport_busy |= sf_hport_busy_by_pipe[pipe];
    end
  end

  assign sf_dcm_flush_done = &sf_dcm_flush_done_by_pipe;

  // Dynamic-capacity manager
  slv_dcm #(
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_PIPES (NUM_PIPES),
      .NUM_MPORTS(NUM_MPORTS),
      .BT_BLOCKS (BT_BLOCKS)
  ) u_dcm (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .dec_dcm_bt_ren          (dec_dcm_bt_ren),
      .dec_dcm_bt_addr         (dec_dcm_bt_addr),
      .dcm_dec_bt_entry        (dcm_dec_bt_entry),
      .dcm_qos_hold            (dcm_qos_hold),
      .dcm_dec_generation      (dcm_dec_generation),
      .dec_dcm_gen_busy        (dec_dcm_gen_busy),
      .trk_dcm_gen_busy        (trk_dcm_gen_busy),
      .csr_dcm_cmd_valid       (csr_dcm_cmd_valid),
      .csr_dcm_cmd             (csr_dcm_cmd),
      .dcm_csr_cmd_ready       (dcm_csr_cmd_ready),
      .dcm_csr_event_valid     (dcm_csr_event_valid),
      .dcm_csr_event           (dcm_csr_event),
      .dcm_csr_busy            (dcm_csr_busy),
      .dcm_ras_sanitize_valid  (dcm_ras_sanitize_valid),
      .dcm_ras_sanitize_block  (dcm_ras_sanitize_block),
      .dcm_ras_sanitize_ways   (dcm_ras_sanitize_ways),
      .dcm_ras_sanitize_granule(dcm_ras_sanitize_granule),
      .ras_dcm_sanitize_ready  (ras_dcm_sanitize_ready),
      .ras_dcm_sanitize_done   (ras_dcm_sanitize_done),
      .dcm_sf_flush_valid      (dcm_sf_flush_valid),
      .dcm_sf_flush_block      (dcm_sf_flush_block),
      .sf_dcm_flush_done       (sf_dcm_flush_done),
      .ras_dcm_lookup_valid    (ras_dcm_lookup_valid),
      .ras_dcm_lookup_block    (ras_dcm_lookup_block),
      .dcm_ras_lookup_valid    (dcm_ras_lookup_valid),
      .dcm_ras_lookup_entry    (dcm_ras_lookup_entry),
      .dcm_init_done           (dcm_init_done),
      .dcm_csr_host_coherent   (dcm_csr_host_coherent)
  );

  // Record each grant's slot in the data buffer, a cycle after the grant
  always_comb begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      qos_dbuf_alloc_valid[pipe] = qos_dec_valid[pipe];
      qos_dbuf_alloc[pipe].slot = qos_dec_req[pipe].slot;
      qos_dbuf_alloc[pipe].host = qos_dec_req[pipe].host;
      qos_dbuf_alloc[pipe].tag = qos_dec_req[pipe].tag;
      // Mark every REQ grant a read line, even one with an unknown opcode. A REQ carries no data,
      // so a write line's held release would wait forever for beats that never come.
      qos_dbuf_alloc[pipe].read = !qos_dec_req[pipe].rwd;
    end
  end

  // Data buffer
  slv_dbuf #(
      .DBUF_SLOTS(DBUF_SLOTS),
      .DBUF_BANKS(DBUF_BANKS),
      .NUM_PIPES (NUM_PIPES),
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_MPORTS(NUM_MPORTS)
  ) u_dbuf (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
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

  // Memory ports
  for (genvar port = 0; port < NUM_MPORTS; port++) begin : g_mport
    for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
      assign mport_valid_by_pipe[port][pipe] = trk_mport_valid[pipe][port];
      assign mport_trk_ready[pipe][port] = mport_ready_by_pipe[port][pipe];
    end

    slv_mport #(
        .PORT     (port),
        .NUM_PIPES(NUM_PIPES)
    ) u_mport (
        .clk                    (clk),
        .rst_n                  (core_rst_n),
        .trk_mport_valid        (mport_valid_by_pipe[port]),
        .trk_mport_req          (trk_mport_req),
        .mport_trk_ready        (mport_ready_by_pipe[port]),
        .ras_mport_valid        (ras_mport_valid[port]),
        .ras_mport_req          (ras_mport_req[port]),
        .mport_ras_ready        (mport_ras_ready[port]),
        .mport_ras_done_valid   (mport_ras_done_valid[port]),
        .mport_ras_done_error   (mport_ras_done_error[port]),
        .mport_mem_aw_valid     (slv_mem_aw_valid[port]),
        .mem_mport_aw_ready     (mem_slv_aw_ready[port]),
        .mport_mem_aw           (slv_mem_aw[port]),
        .mport_mem_w_valid      (slv_mem_w_valid[port]),
        .mem_mport_w_ready      (mem_slv_w_ready[port]),
        .mport_mem_w            (slv_mem_w[port]),
        .mem_mport_b_valid      (mem_slv_b_valid[port]),
        .mport_mem_b_ready      (slv_mem_b_ready[port]),
        .mem_mport_b            (mem_slv_b[port]),
        .mport_mem_ar_valid     (slv_mem_ar_valid[port]),
        .mem_mport_ar_ready     (mem_slv_ar_ready[port]),
        .mport_mem_ar           (slv_mem_ar[port]),
        .mem_mport_r_valid      (mem_slv_r_valid[port]),
        .mport_mem_r_ready      (slv_mem_r_ready[port]),
        .mem_mport_r            (mem_slv_r[port]),
        .mport_dbuf_wr_valid    (mport_dbuf_wr_valid[port]),
        .mport_dbuf_wr          (mport_dbuf_wr[port]),
        .dbuf_mport_wr_ready    (dbuf_mport_wr_ready[port]),
        .mport_dbuf_rd_valid    (mport_dbuf_rd_valid[port]),
        .mport_dbuf_rd          (mport_dbuf_rd[port]),
        .dbuf_mport_rd_ready    (dbuf_mport_rd_ready[port]),
        .dbuf_mport_rdata_valid (dbuf_mport_rdata_valid[port]),
        .dbuf_mport_rdata       (dbuf_mport_rdata[port]),
        .dbuf_mport_slot_ready  (dbuf_mport_slot_ready),
        .dbuf_mport_slot_poison (dbuf_mport_slot_poison),
        .mport_trk_rd_done_valid(mport_trk_rd_done_valid[port]),
        .mport_trk_rd_done      (mport_trk_rd_done[port]),
        .mport_trk_wr_done_valid(mport_trk_wr_done_valid[port]),
        .mport_trk_wr_done      (mport_trk_wr_done[port]),
        .mport_qos_queue_count  (mport_qos_queue_count[port])
    );
  end

  // RAS
  slv_ras #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_PIPES  (NUM_PIPES),
      .NUM_MPORTS (NUM_MPORTS),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_ras (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .csr_ras_scrub_enable    (csr_ras_scrub_enable),
      .csr_ras_scrub_start     (csr_ras_scrub_start),
      .csr_ras_scrub_end       (csr_ras_scrub_end),
      .csr_ras_scrub_interval  (csr_ras_scrub_interval),
      .ras_csr_scrub_position  (ras_csr_scrub_position),
      .ras_dcm_lookup_valid    (ras_dcm_lookup_valid),
      .ras_dcm_lookup_block    (ras_dcm_lookup_block),
      .dcm_ras_lookup_valid    (dcm_ras_lookup_valid),
      .dcm_ras_lookup_entry    (dcm_ras_lookup_entry),
      .dcm_ras_sanitize_valid  (dcm_ras_sanitize_valid),
      .dcm_ras_sanitize_block  (dcm_ras_sanitize_block),
      .dcm_ras_sanitize_ways   (dcm_ras_sanitize_ways),
      .dcm_ras_sanitize_granule(dcm_ras_sanitize_granule),
      .ras_dcm_sanitize_ready  (ras_dcm_sanitize_ready),
      .ras_dcm_sanitize_done   (ras_dcm_sanitize_done),
      .ras_mport_valid         (ras_mport_valid),
      .ras_mport_req           (ras_mport_req),
      .mport_ras_ready         (mport_ras_ready),
      .mport_ras_done_valid    (mport_ras_done_valid),
      .mport_ras_done_error    (mport_ras_done_error),
      .hport_ras_error_valid   (hport_ras_error_valid),
      .hport_ras_error         (hport_ras_error),
      .trk_ras_error_valid     (trk_ras_error_valid),
      .trk_ras_error           (trk_ras_error),
      .dbuf_ras_error_valid    (dbuf_ras_error_valid),
      .dbuf_ras_error          (dbuf_ras_error),
      .ras_csr_error_valid     (ras_csr_error_valid),
      .ras_csr_error           (ras_csr_error),
      .csr_ras_error_pop       (csr_ras_error_pop),
      .ras_csr_error_count     (ras_csr_error_count),
      .ras_csr_error_overflow  (ras_csr_error_overflow)
  );

  // Registers
  slv_csr #(
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_MPORTS   (NUM_MPORTS),
      .NUM_PIPES    (NUM_PIPES),
      .TRK_ENTRIES  (TRK_ENTRIES),
      .DBUF_SLOTS   (DBUF_SLOTS),
      .RWD_RESERVE  (RWD_RESERVE),
      .EVICT_RESERVE(EVICT_RESERVE),
      .BT_BLOCKS    (BT_BLOCKS),
      .BLOCK_SHIFT  (BLOCK_SHIFT)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .apb_csr_psel          (apb_slv_psel),
      .apb_csr_penable       (apb_slv_penable),
      .apb_csr_pwrite        (apb_slv_pwrite),
      .apb_csr_paddr         (apb_slv_paddr),
      .apb_csr_pwdata        (apb_slv_pwdata),
      .csr_apb_prdata        (slv_apb_prdata),
      .csr_apb_pready        (slv_apb_pready),
      .csr_apb_pslverr       (slv_apb_pslverr),
      .csr_dec_range         (csr_dec_range),
      .dcm_csr_host_coherent (dcm_csr_host_coherent),
      .csr_qos_host_cfg      (csr_qos_host_cfg),
      .csr_qos_load_threshold(csr_qos_load_threshold),
      .csr_dcm_cmd_valid     (csr_dcm_cmd_valid),
      .csr_dcm_cmd           (csr_dcm_cmd),
      .dcm_csr_cmd_ready     (dcm_csr_cmd_ready),
      .dcm_csr_event_valid   (dcm_csr_event_valid),
      .dcm_csr_event         (dcm_csr_event),
      .dcm_csr_busy          (dcm_csr_busy),
      .init_done             (init_done),
      .csr_hport_reset_req   (csr_hport_reset_req),
      .hport_reset_active    (hport_reset_active),
      .hport_csr_event_valid (hport_csr_event_valid),
      .hport_csr_event       (hport_csr_event),
      .hport_csr_error_pulse (hport_csr_error_pulse),
      .csr_ras_scrub_enable  (csr_ras_scrub_enable),
      .csr_ras_scrub_start   (csr_ras_scrub_start),
      .csr_ras_scrub_end     (csr_ras_scrub_end),
      .csr_ras_scrub_interval(csr_ras_scrub_interval),
      .ras_csr_scrub_position(ras_csr_scrub_position),
      .ras_csr_error_valid   (ras_csr_error_valid),
      .ras_csr_error         (ras_csr_error),
      .csr_ras_error_pop     (csr_ras_error_pop),
      .ras_csr_error_count   (ras_csr_error_count),
      .ras_csr_error_overflow(ras_csr_error_overflow),
      .csr_irq               (slv_irq)
  );

endmodule
