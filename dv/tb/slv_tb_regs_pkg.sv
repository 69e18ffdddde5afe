// Register offsets and fields

package slv_tb_regs_pkg;

  // Identification and status
  localparam bit [15:0] REG_ID = 16'h000;
  localparam bit [15:0] REG_PARAM_PORTS = 16'h004;
  localparam bit [15:0] REG_PARAM_POOLS = 16'h008;
  localparam bit [15:0] REG_PARAM_BLOCKS = 16'h00C;
  localparam bit [15:0] REG_STATUS = 16'h010;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_DCM_BUSY = 1;
  localparam bit [31:0] ID_VALUE = 32'h534C_5601;

  // Interrupt
  localparam bit [15:0] REG_IRQ_STATUS = 16'h020;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h024;
  localparam int unsigned IRQ_EVENT = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_CMD_DONE = 2;
  localparam int unsigned IRQ_RANGE_REFUSED = 3;
  localparam int unsigned IRQ_QOS_REFUSED = 4;

  // Commands, events and error records
  localparam bit [15:0] REG_CMD = 16'h040;
  localparam bit [15:0] REG_CMD_COUNT = 16'h044;
  localparam bit [15:0] REG_EVENT = 16'h048;
  localparam bit [15:0] REG_EVENT_COUNT = 16'h04C;
  localparam bit [15:0] REG_EVENT_OVERFLOW = 16'h050;
  localparam bit [15:0] REG_ERROR_LO = 16'h054;
  localparam bit [15:0] REG_ERROR_HI = 16'h058;
  localparam bit [15:0] REG_ERROR_COUNT = 16'h05C;
  localparam bit [15:0] REG_ERROR_OVERFLOW = 16'h060;
  localparam int unsigned CMD_RESULT_QUEUE_FULL = 15;
  localparam int unsigned EVENT_CODE_QOS_REFUSED = 6;
  localparam int unsigned QOS_REFUSED_ENTRIES_OVER = 16;
  localparam int unsigned QOS_REFUSED_SLOTS_OVER = 17;

  // Port resets
  localparam bit [15:0] REG_PORT_RESET = 16'h080;
  localparam bit [15:0] REG_PORT_RESET_ACTIVE = 16'h084;

  // Patrol scrub
  localparam bit [15:0] REG_SCRUB_CTRL = 16'h0A0;
  localparam bit [15:0] REG_SCRUB_INTERVAL = 16'h0A4;

  // Load class
  localparam bit [15:0] REG_LOAD_THRESHOLD0 = 16'h0C0;
  localparam bit [15:0] REG_LOAD_THRESHOLD1 = 16'h0C4;
  localparam bit [15:0] REG_LOAD_THRESHOLD2 = 16'h0C8;

  // Per-host QoS
  localparam bit [15:0] REG_QOS_BASE = 16'h200;
  localparam bit [15:0] QOS_HOST_STRIDE = 16'h010;
  localparam bit [15:0] QOS_WEIGHT = 16'h0;
  localparam bit [15:0] QOS_RATE = 16'h4;
  localparam bit [15:0] QOS_BURST = 16'h8;
  localparam bit [15:0] QOS_MIN = 16'hC;

  // Per-host protocol error counters
  localparam bit [15:0] REG_PORT_ERR_BASE = 16'h300;
  localparam bit [15:0] PORT_ERR_HOST_STRIDE = 16'h008;
  localparam bit [15:0] PORT_ERR_COUNT0 = 16'h0;
  localparam bit [15:0] PORT_ERR_COUNT1 = 16'h4;

  // Decoder ranges, read back and staged
  localparam bit [15:0] REG_RANGE_VIEW_BASE = 16'h400;
  localparam bit [15:0] RANGE_VIEW_HOST_STRIDE = 16'h080;
  localparam bit [15:0] RANGE_VIEW_STRIDE = 16'h020;
  localparam bit [15:0] RANGE_VIEW_HPA_BASE_LO = 16'h00;
  localparam bit [15:0] RANGE_VIEW_HPA_BASE_HI = 16'h04;
  localparam bit [15:0] RANGE_VIEW_HPA_LIMIT_LO = 16'h08;
  localparam bit [15:0] RANGE_VIEW_HPA_LIMIT_HI = 16'h0C;
  localparam bit [15:0] RANGE_VIEW_DPA_BASE = 16'h10;
  localparam bit [15:0] RANGE_VIEW_ENABLE = 16'h14;
  localparam bit [15:0] REG_RANGE_HPA_BASE_LO = 16'h100;
  localparam bit [15:0] REG_RANGE_HPA_BASE_HI = 16'h104;
  localparam bit [15:0] REG_RANGE_HPA_LIMIT_LO = 16'h108;
  localparam bit [15:0] REG_RANGE_HPA_LIMIT_HI = 16'h10C;
  localparam bit [15:0] REG_RANGE_DPA_BASE = 16'h110;
  localparam bit [15:0] REG_RANGE_ENABLE = 16'h114;
  localparam bit [15:0] REG_RANGE_SELECT = 16'h118;
  localparam bit [15:0] REG_RANGE_COMMIT = 16'h11C;
  localparam int unsigned RANGE_ACCEPTED = 0;
  localparam int unsigned RANGE_HPA_OVERLAP = 1;
  localparam int unsigned RANGE_DPA_OVERLAP = 2;
  localparam int unsigned RANGE_HOST_COHERENT = 3;
  localparam int unsigned RANGE_BAD_HOST = 4;
  localparam int unsigned RANGE_BAD_BOUNDS = 5;

  // Command word
  function automatic bit [31:0] cmd_word(input bit [2:0] opcode, input bit [10:0] block,
                                         input bit [7:0] owners, input bit coherent,
                                         input bit [1:0] ways, input bit [2:0] granule);
    bit [31:0] word;
    word = '0;
    word[10:0] = block;
    word[14:12] = opcode;
    word[15] = coherent;
    word[23:16] = owners;
    word[25:24] = ways;
    word[30:28] = granule;
    return word;
  endfunction

endpackage
