// Configuration registers

module slv_csr
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_MPORTS    = 4,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2,
    parameter int unsigned BT_BLOCKS     = 2048,
    parameter int unsigned BLOCK_SHIFT   = 28
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  apb_csr_psel,
    input  logic                  apb_csr_penable,
    input  logic                  apb_csr_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_csr_paddr,
    input  logic [APB_DATA_W-1:0] apb_csr_pwdata,
    output logic [APB_DATA_W-1:0] csr_apb_prdata,
    output logic                  csr_apb_pready,
    output logic                  csr_apb_pslverr,

    // Decoder ranges
    output range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_dec_range,
    input  logic   [NUM_HOSTS-1:0]                      dcm_csr_host_coherent,

    // QoS
    output qos_host_cfg_t [NUM_HOSTS-1:0]              csr_qos_host_cfg,
    output logic          [          2:0][COUNT_W-1:0] csr_qos_load_threshold,

    // Fabric manager commands and events
    output logic     csr_dcm_cmd_valid,
    output dcm_cmd_t csr_dcm_cmd,
    input  logic     dcm_csr_cmd_ready,
    input  logic     dcm_csr_event_valid,
    input  event_t   dcm_csr_event,
    input  logic     dcm_csr_busy,
    input  logic     init_done,

    // Host ports
    output logic   [NUM_HOSTS-1:0]                       csr_hport_reset_req,
    input  logic   [NUM_HOSTS-1:0]                       hport_reset_active,
    input  logic   [NUM_HOSTS-1:0]                       hport_csr_event_valid,
    input  event_t [NUM_HOSTS-1:0]                       hport_csr_event,
    input  logic   [NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0] hport_csr_error_pulse,

    // Patrol scrub
    output logic                  csr_ras_scrub_enable,
    output logic [DPA_LINE_W-1:0] csr_ras_scrub_start,
    output logic [DPA_LINE_W-1:0] csr_ras_scrub_end,
    output logic [          15:0] csr_ras_scrub_interval,
    input  logic [DPA_LINE_W-1:0] ras_csr_scrub_position,

    // Error records
    input  logic                        ras_csr_error_valid,
    input  error_record_t               ras_csr_error,
    output logic                        csr_ras_error_pop,
    input  logic          [COUNT_W-1:0] ras_csr_error_count,
    input  logic          [       15:0] ras_csr_error_overflow,

    output logic csr_irq
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM_PORTS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM_POOLS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM_BLOCKS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_CMD_COUNT = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT_COUNT = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT_OVERFLOW = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR_LO = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR_HI = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR_COUNT = 16'h005C;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR_OVERFLOW = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_RESET = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_RESET_ACTIVE = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_CTRL = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 16'h00A4;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_START_LO = 16'h00A8;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_START_HI = 16'h00AC;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_END_LO = 16'h00B0;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_END_HI = 16'h00B4;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_POSITION_LO = 16'h00B8;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_POSITION_HI = 16'h00BC;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_THRESHOLD0 = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_THRESHOLD1 = 16'h00C4;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_THRESHOLD2 = 16'h00C8;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_HPA_BASE_LO = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_HPA_BASE_HI = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_HPA_LIMIT_LO = 16'h0108;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_HPA_LIMIT_HI = 16'h010C;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_DPA_BASE = 16'h0110;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_ENABLE = 16'h0114;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_SELECT = 16'h0118;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_COMMIT = 16'h011C;

  // Per-host blocks: QoS at 0x200 + 16 x host, error counters at 0x300 + 8 x host, ranges at
  // 0x400 + 128 x host + 32 x range
  localparam logic [APB_ADDR_W-1:0] QOS_BASE = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] PORT_ERROR_BASE = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] RANGE_BASE = 16'h0400;
  localparam int unsigned QOS_HOST_SHIFT = 4;
  localparam int unsigned PORT_ERROR_HOST_SHIFT = 3;
  localparam int unsigned RANGE_HOST_SHIFT = 7;
  localparam int unsigned RANGE_INDEX_SHIFT = 5;

  localparam logic [APB_DATA_W-1:0] DEVICE_ID = 32'h534C_5601;
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned EVENT_DEPTH = 16;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned EVENT_W = $bits(event_t);
  localparam int unsigned CMD_W = $bits(dcm_cmd_t);
  localparam int unsigned EVENT_SOURCES = NUM_HOSTS + 2;
  localparam int unsigned LOCAL_SOURCE = NUM_HOSTS + 1;
  localparam int unsigned INFO_W = $bits(dcm_csr_event.info);
  localparam int unsigned SCRUB_HIGH_W = DPA_LINE_W - APB_DATA_W;
  localparam int unsigned LINE_HIGH_W = MEM_LINE_W - APB_DATA_W;
  localparam int unsigned TRK_HALF = TRK_ENTRIES / NUM_PIPES;
  localparam int unsigned SLOT_HALF = DBUF_SLOTS / NUM_PIPES;
  localparam int unsigned COUNTERS_PER_WORD = APB_DATA_W / PORT_ERROR_COUNT_W;

  // Minimums stop one entry and one slot short of the shared pool, so it is never all reserved
  localparam int unsigned MIN_W = $bits(csr_qos_host_cfg[0].min_entries);
  localparam int unsigned MIN_SUM_W = MIN_W + HOST_W + 1;
  localparam int unsigned ENTRIES_LIMIT = TRK_HALF - EVICT_RESERVE - RWD_RESERVE - 1;
  localparam logic [MIN_SUM_W-1:0] MIN_ENTRIES_LIMIT = MIN_SUM_W'(ENTRIES_LIMIT);
  localparam logic [MIN_SUM_W-1:0] MIN_SLOTS_LIMIT = MIN_SUM_W'(SLOT_HALF - RWD_RESERVE - 1);

  // Logged for a refused QOS_MIN write
  localparam event_code_e EVT_QOS_REFUSED = event_code_e'(4'd6);

  // Interrupt bits
  localparam int unsigned IRQ_EVENT = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_CMD_DONE = 2;
  localparam int unsigned IRQ_RANGE_REFUSED = 3;
  localparam int unsigned IRQ_QOS_REFUSED = 4;

  localparam logic [7:0] QOS_WEIGHT_RESET = 8'd1;
  localparam logic [15:0] QOS_BURST_RESET = 16'd16;

  logic apb_setup;
  logic apb_access;
  logic apb_write;
  logic [APB_ADDR_W-1:0] address;
  logic address_mapped;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] read_data_a;
  logic slave_error_a;
  logic event_pop_a;
  logic error_pop_a;

  logic in_qos;
  logic in_port_error;
  logic in_range;
  logic [HOST_W-1:0] qos_host;
  logic [1:0] qos_word;
  logic [HOST_W-1:0] port_error_host;
  logic port_error_word;
  logic port_error_host_known;
  logic [HOST_W-1:0] range_host;
  logic [RANGE_W-1:0] range_index;
  logic [2:0] range_word;
  logic qos_host_known;
  logic range_host_known;
  range_t read_range;

  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_set;
  logic irq_q;

  logic [NUM_HOSTS-1:0] port_reset_q;
  logic scrub_enable_q;
  logic [15:0] scrub_interval_q;
  logic [DPA_LINE_W-1:0] scrub_start_q;
  logic [DPA_LINE_W-1:0] scrub_end_q;
  logic [2:0][COUNT_W-1:0] load_threshold_q;
  qos_host_cfg_t [NUM_HOSTS-1:0] qos_q;

  logic min_write;
  logic [MIN_SUM_W-1:0] min_entries_others;
  logic [MIN_SUM_W-1:0] min_slots_others;
  logic [MIN_SUM_W-1:0] min_entries_others_a;
  logic [MIN_SUM_W-1:0] min_slots_others_a;
  logic min_entries_over;
  logic min_slots_over;
  logic min_refused;
  logic min_refused_l;
  event_t min_event_l;

  logic [NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0][PORT_ERROR_COUNT_W-1:0] port_error_count_q;
  logic [NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0] port_error_clear;
  logic [2*COUNTERS_PER_WORD-1:0][PORT_ERROR_COUNT_W-1:0] port_error_read;

  logic cmd_write;
  logic cmd_push_ready;
  logic [CMD_W-1:0] cmd_data;
  logic [CMD_W-1:0] cmd_head;
  logic [CMD_COUNT_W-1:0] cmd_count;
  dcm_cmd_t cmd_word;
  logic cmd_refused_l;
  logic [BLOCK_IDX_W-1:0] cmd_refused_block_l;

  logic [EVENT_SOURCES-1:0] event_push;
  logic [EVENT_SOURCES-1:0][EVENT_W-1:0] event_push_data;
  logic event_valid;
  logic [EVENT_W-1:0] event_head;
  logic event_pop;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic [15:0] event_dropped;
  event_t local_event;

  logic [HPA_BLOCK_W-1:0] stage_hpa_base;
  logic [HPA_BLOCK_W-1:0] stage_hpa_limit;
  logic [BLOCK_IDX_W-1:0] stage_dpa_base;
  logic stage_enable;
  logic [HOST_W-1:0] stage_host;
  logic [RANGE_W-1:0] stage_range;
  logic [3:0] commit_result;
  logic range_event_valid;
  event_t range_event;

  // Decode APB phases
  assign apb_setup = apb_csr_psel && !apb_csr_penable;
  assign apb_access = apb_csr_psel && apb_csr_penable;
  assign apb_write = apb_access && apb_csr_pwrite && !slave_error_a;
  assign address = apb_csr_paddr;

  // Locate per-host blocks
  assign in_qos = (address >= QOS_BASE) && (address < QOS_BASE + (16'd1 << (QOS_HOST_SHIFT + 3)));
  assign in_port_error = (address >= PORT_ERROR_BASE) &&
      (address < PORT_ERROR_BASE + (16'd1 << (PORT_ERROR_HOST_SHIFT + 3)));
  assign in_range = (address >= RANGE_BASE) &&
      (address < RANGE_BASE + (16'd1 << (RANGE_HOST_SHIFT + 3)));
  assign qos_host = address[QOS_HOST_SHIFT+:HOST_W];
  assign qos_word = address[3:2];
  assign port_error_host = address[PORT_ERROR_HOST_SHIFT+:HOST_W];
  assign port_error_word = address[2];
  assign range_host = address[RANGE_HOST_SHIFT+:HOST_W];
  assign range_index = address[RANGE_INDEX_SHIFT+:RANGE_W];
  assign range_word = address[4:2];
  assign qos_host_known = ({1'b0, qos_host} < (HOST_W + 1)'(NUM_HOSTS));
  assign range_host_known = ({1'b0, range_host} < (HOST_W + 1)'(NUM_HOSTS));
  assign port_error_host_known = ({1'b0, port_error_host} < (HOST_W + 1)'(NUM_HOSTS));

  assign read_range = csr_dec_range[range_host][range_index];

  // Read the addressed register
  always_comb begin
    read_data = '0;
    address_mapped = 1'b1;
    if (address[1:0] != 2'b00) begin
      address_mapped = 1'b0;
    end else if (in_qos) begin
      address_mapped = qos_host_known;
      if (qos_host_known) begin
        unique case (qos_word)
          2'd0: read_data = APB_DATA_W'(qos_q[qos_host].weight);
          2'd1: read_data = APB_DATA_W'(qos_q[qos_host].rate);
          2'd2: read_data = APB_DATA_W'(qos_q[qos_host].burst);
          default:
          read_data = APB_DATA_W'({qos_q[qos_host].min_slots, qos_q[qos_host].min_entries});
        endcase
      end
    end else if (in_port_error) begin
      address_mapped = port_error_host_known;
      if (port_error_host_known) begin
        read_data = port_error_word ? port_error_read[COUNTERS_PER_WORD+:COUNTERS_PER_WORD] :
            port_error_read[0+:COUNTERS_PER_WORD];
      end
    end else if (in_range) begin
      address_mapped = range_host_known && (range_word < 3'd6);
      if (range_host_known) begin
        unique case (range_word)
          3'd0: read_data = read_range.hpa_base[APB_DATA_W-1:0];
          3'd1: read_data = APB_DATA_W'(read_range.hpa_base[HPA_BLOCK_W-1:APB_DATA_W]);
          3'd2: read_data = read_range.hpa_limit[APB_DATA_W-1:0];
          3'd3: read_data = APB_DATA_W'(read_range.hpa_limit[HPA_BLOCK_W-1:APB_DATA_W]);
          3'd4: read_data = APB_DATA_W'(read_range.dpa_base);
          3'd5: read_data = APB_DATA_W'(read_range.enable);
          default: ;
        endcase
      end
    end else begin
      unique case (address)
        REG_ID: read_data = DEVICE_ID;
        REG_PARAM_PORTS:
        read_data = {8'(RANGES_PER_HOST), 8'(NUM_PIPES), 8'(NUM_MPORTS), 8'(NUM_HOSTS)};
        REG_PARAM_POOLS: read_data = {16'(DBUF_SLOTS), 16'(TRK_ENTRIES)};
        REG_PARAM_BLOCKS: read_data = {8'd0, 8'(BLOCK_SHIFT), 16'(BT_BLOCKS)};
        REG_STATUS: read_data = APB_DATA_W'({dcm_csr_busy, init_done});
        REG_IRQ_STATUS: read_data = APB_DATA_W'(irq_status_q);
        REG_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable_q);
        REG_CMD: read_data = '0;
        REG_CMD_COUNT: read_data = APB_DATA_W'(cmd_count);
        REG_EVENT: read_data = event_valid ? {1'b1, event_head} : '0;
        REG_EVENT_COUNT: read_data = APB_DATA_W'(event_count);
        REG_EVENT_OVERFLOW: read_data = APB_DATA_W'(event_dropped);
        REG_ERROR_LO: begin
          if (ras_csr_error_valid) read_data = ras_csr_error.mem_line[APB_DATA_W-1:0];
        end
        REG_ERROR_HI: begin
          read_data[31] = 1'b1;
          read_data[30:28] = ras_csr_error.code;
          read_data[24+:HOST_W] = ras_csr_error.host;
          read_data[16+:TAG_W] = ras_csr_error.tag;
          read_data[12+:MPORT_W] = ras_csr_error.mport;
          read_data[LINE_HIGH_W-1:0] = ras_csr_error.mem_line[MEM_LINE_W-1:APB_DATA_W];
          if (!ras_csr_error_valid) read_data = '0;
        end
        REG_ERROR_COUNT: read_data = APB_DATA_W'(ras_csr_error_count);
        REG_ERROR_OVERFLOW: read_data = APB_DATA_W'(ras_csr_error_overflow);
        REG_PORT_RESET: read_data = APB_DATA_W'(port_reset_q);
        REG_PORT_RESET_ACTIVE: read_data = APB_DATA_W'(hport_reset_active);
        REG_SCRUB_CTRL: read_data = APB_DATA_W'(scrub_enable_q);
        REG_SCRUB_INTERVAL: read_data = APB_DATA_W'(scrub_interval_q);
        REG_SCRUB_START_LO: read_data = scrub_start_q[APB_DATA_W-1:0];
        REG_SCRUB_START_HI: read_data = APB_DATA_W'(scrub_start_q[DPA_LINE_W-1:APB_DATA_W]);
        REG_SCRUB_END_LO: read_data = scrub_end_q[APB_DATA_W-1:0];
        REG_SCRUB_END_HI: read_data = APB_DATA_W'(scrub_end_q[DPA_LINE_W-1:APB_DATA_W]);
        REG_SCRUB_POSITION_LO: read_data = ras_csr_scrub_position[APB_DATA_W-1:0];
        REG_SCRUB_POSITION_HI:
        read_data = APB_DATA_W'(ras_csr_scrub_position[DPA_LINE_W-1:APB_DATA_W]);
        REG_LOAD_THRESHOLD0: read_data = APB_DATA_W'(load_threshold_q[0]);
        REG_LOAD_THRESHOLD1: read_data = APB_DATA_W'(load_threshold_q[1]);
        REG_LOAD_THRESHOLD2: read_data = APB_DATA_W'(load_threshold_q[2]);
        REG_RANGE_HPA_BASE_LO: read_data = stage_hpa_base[APB_DATA_W-1:0];
        REG_RANGE_HPA_BASE_HI: read_data = APB_DATA_W'(stage_hpa_base[HPA_BLOCK_W-1:APB_DATA_W]);
        REG_RANGE_HPA_LIMIT_LO: read_data = stage_hpa_limit[APB_DATA_W-1:0];
        REG_RANGE_HPA_LIMIT_HI: read_data = APB_DATA_W'(stage_hpa_limit[HPA_BLOCK_W-1:APB_DATA_W]);
        REG_RANGE_DPA_BASE: read_data = APB_DATA_W'(stage_dpa_base);
        REG_RANGE_ENABLE: read_data = APB_DATA_W'(stage_enable);
        REG_RANGE_SELECT: read_data = APB_DATA_W'({stage_host, 6'd0, stage_range});
        REG_RANGE_COMMIT: read_data = APB_DATA_W'(commit_result);
        default: address_mapped = 1'b0;
      endcase
    end
  end

  // Capture read data and the error in the setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_a   <= '0;
      slave_error_a <= 1'b0;
    end else if (apb_setup) begin
      read_data_a   <= apb_csr_pwrite ? '0 : read_data;
      slave_error_a <= !address_mapped;
    end
  end

  // Pop only what the setup phase returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pop_a <= 1'b0;
      error_pop_a <= 1'b0;
    end else begin
      event_pop_a <= apb_setup && !apb_csr_pwrite && (address == REG_EVENT) && event_valid;
      error_pop_a <= apb_setup && !apb_csr_pwrite && (address == REG_ERROR_HI) &&
          ras_csr_error_valid;
    end
  end

  assign event_pop = apb_access && event_pop_a;
  assign csr_ras_error_pop = apb_access && error_pop_a;

  assign csr_apb_prdata = read_data_a;
  assign csr_apb_pready = 1'b1;
  assign csr_apb_pslverr = apb_access && slave_error_a;

  // Interrupt
  assign irq_set[IRQ_EVENT] = (event_count != '0);
  assign irq_set[IRQ_ERROR] = ras_csr_error_valid;
  assign irq_set[IRQ_CMD_DONE] = dcm_csr_event_valid && (dcm_csr_event.code == EVT_CMD_RESULT);
  assign irq_set[IRQ_RANGE_REFUSED] = range_event_valid;
  assign irq_set[IRQ_QOS_REFUSED] = min_refused_l;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (apb_write && (address == REG_IRQ_STATUS)) begin
      irq_status_q <= (irq_status_q & ~apb_csr_pwdata[IRQ_W-1:0]) | irq_set;
    end else if (irq_set != '0) begin
      irq_status_q <= irq_status_q | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (apb_write && (address == REG_IRQ_ENABLE)) begin
      irq_enable_q <= apb_csr_pwdata[IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign csr_irq = irq_q;

  // Port resets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_reset_q <= '0;
    end else if (apb_write && (address == REG_PORT_RESET)) begin
      port_reset_q <= apb_csr_pwdata[NUM_HOSTS-1:0];
    end
  end

  assign csr_hport_reset_req = port_reset_q;

  // Patrol scrub
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b0;
    end else if (apb_write && (address == REG_SCRUB_CTRL)) begin
      scrub_enable_q <= apb_csr_pwdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_interval_q <= '0;
    end else if (apb_write && (address == REG_SCRUB_INTERVAL)) begin
      scrub_interval_q <= apb_csr_pwdata[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_start_q <= '0;
    end else if (apb_write && (address == REG_SCRUB_START_LO)) begin
      scrub_start_q[APB_DATA_W-1:0] <= apb_csr_pwdata;
    end else if (apb_write && (address == REG_SCRUB_START_HI)) begin
      scrub_start_q[DPA_LINE_W-1:APB_DATA_W] <= apb_csr_pwdata[SCRUB_HIGH_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_end_q <= '0;
    end else if (apb_write && (address == REG_SCRUB_END_LO)) begin
      scrub_end_q[APB_DATA_W-1:0] <= apb_csr_pwdata;
    end else if (apb_write && (address == REG_SCRUB_END_HI)) begin
      scrub_end_q[DPA_LINE_W-1:APB_DATA_W] <= apb_csr_pwdata[SCRUB_HIGH_W-1:0];
    end
  end

  assign csr_ras_scrub_enable = scrub_enable_q;
  assign csr_ras_scrub_interval = scrub_interval_q;
  assign csr_ras_scrub_start = scrub_start_q;
  assign csr_ras_scrub_end = scrub_end_q;

  // Load-class thresholds at a quarter, a half and three quarters of a tracker half
  for (genvar level = 0; level < 3; level++) begin : g_threshold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_threshold_q[level] <= COUNT_W'((TRK_HALF * (level + 1)) / 4);
      end else if (apb_write && (address == REG_LOAD_THRESHOLD0 + 16'(4 * level))) begin
        load_threshold_q[level] <= apb_csr_pwdata[COUNT_W-1:0];
      end
    end
  end

  assign csr_qos_load_threshold = load_threshold_q;

  // Sum the other hosts' minimums in the setup phase
  // QOS_MIN changes only through APB writes, so the sums still hold in the access phase.
  always_comb begin
    min_entries_others = '0;
    min_slots_others   = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (qos_host != HOST_W'(host)) begin
        min_entries_others += MIN_SUM_W'(qos_q[host].min_entries);
        min_slots_others += MIN_SUM_W'(qos_q[host].min_slots);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_entries_others_a <= '0;
      min_slots_others_a   <= '0;
    end else if (apb_setup) begin
      min_entries_others_a <= min_entries_others;
      min_slots_others_a   <= min_slots_others;
    end
  end

  // Refuse minimums that overcommit a pool
  assign min_write = apb_write && in_qos && (qos_word == 2'd3);
  assign min_entries_over = (min_entries_others_a + MIN_SUM_W'(apb_csr_pwdata[7:0])) >
      MIN_ENTRIES_LIMIT;
  assign min_slots_over = (min_slots_others_a + MIN_SUM_W'(apb_csr_pwdata[15:8])) > MIN_SLOTS_LIMIT;
  assign min_refused = min_write && (min_entries_over || min_slots_over);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_refused_l <= 1'b0;
    end else begin
      min_refused_l <= min_refused;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_event_l <= '0;
    end else if (min_refused) begin
      min_event_l.code <= EVT_QOS_REFUSED;
      min_event_l.host <= qos_host;
      min_event_l.info <= INFO_W'({min_slots_over, min_entries_over, apb_csr_pwdata[15:0]});
    end
  end

  // Per-host QoS
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_qos
    logic host_write;

    assign host_write = apb_write && in_qos && (qos_host == HOST_W'(host)) && !min_refused;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qos_q[host] <= '{
            weight: QOS_WEIGHT_RESET,
            rate: '0,
            burst: QOS_BURST_RESET,
            min_entries: '0,
            min_slots: '0
        };
      end else if (host_write) begin
        unique case (qos_word)
          2'd0: qos_q[host].weight <= apb_csr_pwdata[7:0];
          2'd1: qos_q[host].rate <= apb_csr_pwdata[15:0];
          2'd2: qos_q[host].burst <= apb_csr_pwdata[15:0];
          default: begin
            qos_q[host].min_entries <= apb_csr_pwdata[7:0];
            qos_q[host].min_slots   <= apb_csr_pwdata[15:8];
          end
        endcase
      end
    end
  end

  assign csr_qos_host_cfg = qos_q;

  // Count protocol errors per host and kind
  // An error in the cycle of a clear is counted after the clear, so the counter reads 1.
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_port_error
    for (genvar kind = 0; kind < PORT_ERROR_KINDS; kind++) begin : g_kind
      localparam int unsigned LANE = (kind % COUNTERS_PER_WORD) * PORT_ERROR_COUNT_W;

      logic count_enable;
      logic [PORT_ERROR_COUNT_W-1:0] count_next;

      assign port_error_clear[host][kind] = apb_write && in_port_error &&
          (port_error_host == HOST_W'(host)) &&
          (port_error_word == 1'(kind / COUNTERS_PER_WORD)) &&
          (apb_csr_pwdata[LANE+:PORT_ERROR_COUNT_W] != '0);

      assign count_enable = port_error_clear[host][kind] ||
          (hport_csr_error_pulse[host][kind] && (port_error_count_q[host][kind] != '1));

      always_comb begin
        if (port_error_clear[host][kind]) begin
          count_next = PORT_ERROR_COUNT_W'(hport_csr_error_pulse[host][kind]);
        end else begin
          count_next = port_error_count_q[host][kind] + 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_error_count_q[host][kind] <= '0;
        end else if (count_enable) begin
          port_error_count_q[host][kind] <= count_next;
        end
      end
    end
  end

  always_comb begin
    port_error_read = '0;
    for (int unsigned kind = 0; kind < PORT_ERROR_KINDS; kind++) begin
      port_error_read[kind] = port_error_count_q[port_error_host][kind];
    end
  end

  // Decoder ranges
  slv_csr_range #(
      .NUM_HOSTS(NUM_HOSTS),
      .BT_BLOCKS(BT_BLOCKS)
  ) u_range (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stage_base_lo_write  (apb_write && (address == REG_RANGE_HPA_BASE_LO)),
      .stage_base_hi_write  (apb_write && (address == REG_RANGE_HPA_BASE_HI)),
      .stage_limit_lo_write (apb_write && (address == REG_RANGE_HPA_LIMIT_LO)),
      .stage_limit_hi_write (apb_write && (address == REG_RANGE_HPA_LIMIT_HI)),
      .stage_dpa_base_write (apb_write && (address == REG_RANGE_DPA_BASE)),
      .stage_enable_write   (apb_write && (address == REG_RANGE_ENABLE)),
      .stage_select_write   (apb_write && (address == REG_RANGE_SELECT)),
      .commit_write         (apb_write && (address == REG_RANGE_COMMIT) && apb_csr_pwdata[0]),
      .write_data           (apb_csr_pwdata),
      .stage_hpa_base       (stage_hpa_base),
      .stage_hpa_limit      (stage_hpa_limit),
      .stage_dpa_base       (stage_dpa_base),
      .stage_enable         (stage_enable),
      .stage_host           (stage_host),
      .stage_range          (stage_range),
      .commit_result        (commit_result),
      .dcm_csr_host_coherent(dcm_csr_host_coherent),
      .csr_dec_range        (csr_dec_range),
      .range_event_valid    (range_event_valid),
      .range_event          (range_event)
  );

  // Command queue
  assign cmd_write = apb_write && (address == REG_CMD);

  always_comb begin
    cmd_word = '0;
    cmd_word.block = apb_csr_pwdata[BLOCK_IDX_W-1:0];
    cmd_word.opcode = cmd_opcode_e'(apb_csr_pwdata[14:12]);
    cmd_word.coherent = apb_csr_pwdata[15];
    cmd_word.owners = apb_csr_pwdata[16+:MAX_HOSTS];
    cmd_word.ways = ways_e'(apb_csr_pwdata[25:24]);
    cmd_word.granule = apb_csr_pwdata[28+:GRANULE_W];
  end

  assign cmd_data = cmd_word;

  slv_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cmd_write),
      .in_ready  (cmd_push_ready),
      .in_data   (cmd_data),
      .out_valid (csr_dcm_cmd_valid),
      .out_ready (dcm_csr_cmd_ready),
      .out_data  (cmd_head),
      .fifo_count(cmd_count)
  );

  assign csr_dcm_cmd = dcm_cmd_t'(cmd_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_refused_l <= 1'b0;
    end else begin
      cmd_refused_l <= cmd_write && !cmd_push_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_refused_block_l <= '0;
    end else if (cmd_write && !cmd_push_ready) begin
      cmd_refused_block_l <= cmd_word.block;
    end
  end

  // Event log
  // Each local refusal is logged in the cycle after its own APB access, so no two fall in one
  // cycle.
  always_comb begin
    local_event = range_event;
    if (cmd_refused_l) begin
      local_event = '0;
      local_event.code = EVT_CMD_RESULT;
      local_event.info = INFO_W'({CMD_ERR_QUEUE_FULL, cmd_refused_block_l});
    end else if (min_refused_l) begin
      local_event = min_event_l;
    end
  end

  always_comb begin
    event_push = '0;
    event_push_data = '0;
    event_push[0] = dcm_csr_event_valid;
    event_push_data[0] = dcm_csr_event;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      event_push[1+host] = hport_csr_event_valid[host];
      event_push_data[1+host] = hport_csr_event[host];
    end
    event_push[LOCAL_SOURCE] = cmd_refused_l || range_event_valid || min_refused_l;
    event_push_data[LOCAL_SOURCE] = local_event;
  end

  slv_record_queue #(
      .WIDTH  (EVENT_W),
      .SOURCES(EVENT_SOURCES),
      .DEPTH  (EVENT_DEPTH),
      .DROP_W (16)
  ) u_event_log (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_push     (event_push),
      .rec_push_data(event_push_data),
      .rec_valid    (event_valid),
      .rec_data     (event_head),
      .rec_pop      (event_pop),
      .rec_count    (event_count),
      .rec_dropped  (event_dropped)
  );

endmodule
