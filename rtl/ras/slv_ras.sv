// Poison, scrub, sanitize and error records

module slv_ras
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS   = 8,
    parameter int unsigned NUM_PIPES   = 2,
    parameter int unsigned NUM_MPORTS  = 4,
    parameter int unsigned BLOCK_SHIFT = 28
) (
    input logic clk,
    input logic rst_n,

    // Patrol scrub settings, in device lines
    input  logic                  csr_ras_scrub_enable,
    input  logic [DPA_LINE_W-1:0] csr_ras_scrub_start,
    input  logic [DPA_LINE_W-1:0] csr_ras_scrub_end,
    input  logic [          15:0] csr_ras_scrub_interval,
    output logic [DPA_LINE_W-1:0] ras_csr_scrub_position,

    // Block table lookup for scrub
    output logic                           ras_dcm_lookup_valid,
    output logic         [BLOCK_IDX_W-1:0] ras_dcm_lookup_block,
    input  logic                           dcm_ras_lookup_valid,
    input  block_entry_t                   dcm_ras_lookup_entry,

    // Sanitize
    input  logic                    dcm_ras_sanitize_valid,
    input  logic  [BLOCK_IDX_W-1:0] dcm_ras_sanitize_block,
    input  ways_e                   dcm_ras_sanitize_ways,
    input  logic  [  GRANULE_W-1:0] dcm_ras_sanitize_granule,
    output logic                    ras_dcm_sanitize_ready,
    output logic                    ras_dcm_sanitize_done,

    // Memory port traffic
    output logic         [NUM_MPORTS-1:0] ras_mport_valid,
    output ras_mem_req_t [NUM_MPORTS-1:0] ras_mport_req,
    input  logic         [NUM_MPORTS-1:0] mport_ras_ready,
    input  logic         [NUM_MPORTS-1:0] mport_ras_done_valid,
    input  logic         [NUM_MPORTS-1:0] mport_ras_done_error,

    // Error sources
    input logic          [NUM_HOSTS-1:0] hport_ras_error_valid,
    input error_record_t [NUM_HOSTS-1:0] hport_ras_error,
    input logic          [NUM_PIPES-1:0] trk_ras_error_valid,
    input error_record_t [NUM_PIPES-1:0] trk_ras_error,
    input logic                          dbuf_ras_error_valid,
    input error_record_t                 dbuf_ras_error,

    // Error record queue
    output logic                        ras_csr_error_valid,
    output error_record_t               ras_csr_error,
    input  logic                        csr_ras_error_pop,
    output logic          [COUNT_W-1:0] ras_csr_error_count,
    output logic          [       15:0] ras_csr_error_overflow
);

  localparam int unsigned ERROR_DEPTH = 16;
  localparam int unsigned HPORT_SOURCE = 0;
  localparam int unsigned TRK_SOURCE = HPORT_SOURCE + NUM_HOSTS;
  localparam int unsigned DBUF_SOURCE = TRK_SOURCE + NUM_PIPES;
  localparam int unsigned SCRUB_SOURCE = DBUF_SOURCE + 1;
  localparam int unsigned SANITIZE_SOURCE = SCRUB_SOURCE + 1;
  localparam int unsigned ERROR_SOURCES = SANITIZE_SOURCE + NUM_MPORTS;
  localparam int unsigned RECORD_W = $bits(error_record_t);
  localparam int unsigned QUEUE_COUNT_W = $clog2(ERROR_DEPTH + 1);

  logic scrub_valid;
  logic [MPORT_W-1:0] scrub_mport;
  logic [MEM_LINE_W-1:0] scrub_line;
  logic scrub_take;
  logic scrub_done;
  logic scrub_error;
  logic scrub_record_valid;
  error_record_t scrub_record;
  logic [NUM_MPORTS-1:0] port_scrub_take;
  logic [NUM_MPORTS-1:0] port_scrub_done;
  logic [NUM_MPORTS-1:0] port_scrub_error;

  logic [NUM_MPORTS-1:0] lane_valid;
  logic [NUM_MPORTS-1:0][MEM_LINE_W-1:0] lane_line;
  logic [NUM_MPORTS-1:0][MEM_LINE_W-1:0] lane_base;
  logic [NUM_MPORTS-1:0] lane_take;
  logic [NUM_MPORTS-1:0] port_sanitize_idle;
  logic [NUM_MPORTS-1:0] port_sanitize_error;

  logic [ERROR_SOURCES-1:0] error_push;
  logic [ERROR_SOURCES-1:0][RECORD_W-1:0] error_push_data;
  logic [RECORD_W-1:0] error_head;
  logic [QUEUE_COUNT_W-1:0] error_count;

  // Patrol scrub
  slv_ras_scrub #(
      .NUM_MPORTS (NUM_MPORTS),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_scrub (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_ras_scrub_enable  (csr_ras_scrub_enable),
      .csr_ras_scrub_start   (csr_ras_scrub_start),
      .csr_ras_scrub_end     (csr_ras_scrub_end),
      .csr_ras_scrub_interval(csr_ras_scrub_interval),
      .ras_csr_scrub_position(ras_csr_scrub_position),
      .ras_dcm_lookup_valid  (ras_dcm_lookup_valid),
      .ras_dcm_lookup_block  (ras_dcm_lookup_block),
      .dcm_ras_lookup_valid  (dcm_ras_lookup_valid),
      .dcm_ras_lookup_entry  (dcm_ras_lookup_entry),
      .scrub_valid           (scrub_valid),
      .scrub_mport           (scrub_mport),
      .scrub_line            (scrub_line),
      .scrub_take            (scrub_take),
      .scrub_done            (scrub_done),
      .scrub_error           (scrub_error),
      .scrub_record_valid    (scrub_record_valid),
      .scrub_record          (scrub_record)
  );

  assign scrub_take  = |port_scrub_take;
  assign scrub_done  = |port_scrub_done;
  assign scrub_error = |port_scrub_error;

  // Sanitize
  slv_ras_sanitize #(
      .NUM_MPORTS (NUM_MPORTS),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_sanitize (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dcm_ras_sanitize_valid  (dcm_ras_sanitize_valid),
      .dcm_ras_sanitize_block  (dcm_ras_sanitize_block),
      .dcm_ras_sanitize_ways   (dcm_ras_sanitize_ways),
      .dcm_ras_sanitize_granule(dcm_ras_sanitize_granule),
      .ras_dcm_sanitize_ready  (ras_dcm_sanitize_ready),
      .ras_dcm_sanitize_done   (ras_dcm_sanitize_done),
      .lane_valid              (lane_valid),
      .lane_line               (lane_line),
      .lane_base               (lane_base),
      .lane_take               (lane_take),
      .port_sanitize_idle      (port_sanitize_idle)
  );

  // Memory port traffic
  for (genvar port = 0; port < NUM_MPORTS; port++) begin : g_port
    slv_ras_port u_port (
        .clk                 (clk),
        .rst_n               (rst_n),
        .scrub_valid         (scrub_valid && (scrub_mport == MPORT_W'(port))),
        .scrub_line          (scrub_line),
        .scrub_take          (port_scrub_take[port]),
        .scrub_done          (port_scrub_done[port]),
        .scrub_error         (port_scrub_error[port]),
        .lane_valid          (lane_valid[port]),
        .lane_line           (lane_line[port]),
        .lane_take           (lane_take[port]),
        .sanitize_error      (port_sanitize_error[port]),
        .sanitize_idle       (port_sanitize_idle[port]),
        .ras_mport_valid     (ras_mport_valid[port]),
        .ras_mport_req       (ras_mport_req[port]),
        .mport_ras_ready     (mport_ras_ready[port]),
        .mport_ras_done_valid(mport_ras_done_valid[port]),
        .mport_ras_done_error(mport_ras_done_error[port])
    );
  end

  // Gather error records
  always_comb begin
    error_push = '0;
    error_push_data = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      error_push[HPORT_SOURCE+host] = hport_ras_error_valid[host];
      error_push_data[HPORT_SOURCE+host] = hport_ras_error[host];
    end
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      error_push[TRK_SOURCE+pipe] = trk_ras_error_valid[pipe];
      error_push_data[TRK_SOURCE+pipe] = trk_ras_error[pipe];
    end
    error_push[DBUF_SOURCE] = dbuf_ras_error_valid;
    error_push_data[DBUF_SOURCE] = dbuf_ras_error;
    error_push[SCRUB_SOURCE] = scrub_record_valid;
    error_push_data[SCRUB_SOURCE] = scrub_record;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      error_record_t record;
      record = '0;
      record.code = ERR_WRITE;
      record.mport = MPORT_W'(port);
      record.mem_line = lane_base[port];
      error_push[SANITIZE_SOURCE+port] = port_sanitize_error[port];
      error_push_data[SANITIZE_SOURCE+port] = record;
    end
  end

  // Queue error records
  slv_record_queue #(
      .WIDTH  (RECORD_W),
      .SOURCES(ERROR_SOURCES),
      .DEPTH  (ERROR_DEPTH),
      .DROP_W (16)
  ) u_error_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_push     (error_push),
      .rec_push_data(error_push_data),
      .rec_valid    (ras_csr_error_valid),
      .rec_data     (error_head),
      .rec_pop      (csr_ras_error_pop),
      .rec_count    (error_count),
      .rec_dropped  (ras_csr_error_overflow)
  );

  assign ras_csr_error = error_record_t'(error_head);
  assign ras_csr_error_count = COUNT_W'(error_count);

endmodule
