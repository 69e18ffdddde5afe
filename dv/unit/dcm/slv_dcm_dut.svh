// Capacity manager under test

logic                                            clk;
logic                                            rst_n;

logic         [  NUM_PIPES-1:0]                  dec_dcm_bt_ren;
logic         [  NUM_PIPES-1:0][BLOCK_IDX_W-1:0] dec_dcm_bt_addr;
block_entry_t [  NUM_PIPES-1:0]                  dcm_dec_bt_entry;
logic                                            dcm_qos_hold;
logic                                            dcm_dec_generation;
logic         [  NUM_PIPES-1:0][            1:0] dec_dcm_gen_busy;
logic         [  NUM_PIPES-1:0][            1:0] trk_dcm_gen_busy;
logic                                            csr_dcm_cmd_valid;
dcm_cmd_t                                        csr_dcm_cmd;
logic                                            dcm_csr_cmd_ready;
logic                                            dcm_csr_event_valid;
event_t                                          dcm_csr_event;
logic                                            dcm_csr_busy;
logic                                            dcm_ras_sanitize_valid;
logic         [BLOCK_IDX_W-1:0]                  dcm_ras_sanitize_block;
ways_e                                           dcm_ras_sanitize_ways;
logic         [  GRANULE_W-1:0]                  dcm_ras_sanitize_granule;
logic                                            ras_dcm_sanitize_ready;
logic                                            ras_dcm_sanitize_done;
logic                                            dcm_sf_flush_valid;
logic         [BLOCK_IDX_W-1:0]                  dcm_sf_flush_block;
logic                                            sf_dcm_flush_done;
logic                                            ras_dcm_lookup_valid;
logic         [BLOCK_IDX_W-1:0]                  ras_dcm_lookup_block;
logic                                            dcm_ras_lookup_valid;
block_entry_t                                    dcm_ras_lookup_entry;
logic                                            dcm_init_done;
logic         [  NUM_HOSTS-1:0]                  dcm_csr_host_coherent;

slv_dcm #(
    .NUM_HOSTS (NUM_HOSTS),
    .NUM_PIPES (NUM_PIPES),
    .NUM_MPORTS(NUM_MPORTS),
    .BT_BLOCKS (BT_BLOCKS)
) u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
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
