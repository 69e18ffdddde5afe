// Silverton-PMC shared definitions

package slv_pkg;

  // Field widths at full size; smaller builds leave the upper bits zero
  localparam int unsigned MAX_HOSTS = 8;
  localparam int unsigned HOST_W = 3;
  localparam int unsigned MAX_MPORTS = 4;
  localparam int unsigned MPORT_W = 2;
  localparam int unsigned MAX_PIPES = 2;
  localparam int unsigned TAG_W = 7;
  localparam int unsigned NUM_TAGS = 1 << TAG_W;
  localparam int unsigned OPCODE_W = 3;
  localparam int unsigned STATUS_W = 3;
  localparam int unsigned LOAD_CLASS_W = 2;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned LINE_SHIFT = 6;

  // Addresses
  localparam int unsigned HPA_W = 52;
  localparam int unsigned HPA_LINE_W = HPA_W - LINE_SHIFT;
  localparam int unsigned BLOCK_IDX_W = 11;
  localparam int unsigned NUM_BLOCKS = 1 << BLOCK_IDX_W;
  localparam int unsigned MAX_BLOCK_SHIFT = 28;
  localparam int unsigned MIN_BLOCK_SHIFT = 16;
  localparam int unsigned HPA_BLOCK_W = HPA_W - MIN_BLOCK_SHIFT;
  localparam int unsigned DPA_W = BLOCK_IDX_W + MAX_BLOCK_SHIFT;
  localparam int unsigned DPA_LINE_W = DPA_W - LINE_SHIFT;
  localparam int unsigned MEM_ADDR_W = 40;
  localparam int unsigned MEM_LINE_W = MEM_ADDR_W - LINE_SHIFT;
  localparam int unsigned RANGES_PER_HOST = 4;
  localparam int unsigned RANGE_W = 2;

  // Pools and tables
  localparam int unsigned TRK_IDX_W = 8;
  localparam int unsigned SLOT_IDX_W = 8;
  localparam int unsigned LINE_HASH_W = 12;
  localparam int unsigned BI_IDX_W = 5;
  localparam int unsigned COUNT_W = 9;

  // Memory ports
  localparam int unsigned AXI_ID_W = 17;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_USER_W = 1;

  // Configuration port
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Credits granted by each receiver after reset
  localparam int unsigned REQ_CREDITS = 8;
  localparam int unsigned RWD_CREDITS = 4;
  localparam int unsigned BIRSP_CREDITS = 4;

  // Host-to-device opcodes
  typedef enum logic [OPCODE_W-1:0] {
    REQ_RDNC = 3'd0,
    REQ_RDS  = 3'd1,
    REQ_RDE  = 3'd2
  } req_opcode_e;

  typedef enum logic [OPCODE_W-1:0] {
    RWD_WRNC   = 3'd0,
    RWD_WRBACK = 3'd1
  } rwd_opcode_e;

  typedef enum logic [OPCODE_W-1:0] {
    BISNP_BIINV = 3'd0
  } bisnp_opcode_e;

  typedef enum logic [OPCODE_W-1:0] {
    BIRSP_BIACK = 3'd0
  } birsp_opcode_e;

  // Response status on NDR
  typedef enum logic [STATUS_W-1:0] {
    STATUS_OK         = 3'd0,
    STATUS_DECODE_ERR = 3'd1,
    STATUS_ACCESS_ERR = 3'd2,
    STATUS_OPCODE_ERR = 3'd3,
    STATUS_WRITE_ERR  = 3'd4
  } status_e;

  // Request operation inside the pipelines
  typedef enum logic [2:0] {
    OP_RDNC   = 3'd0,
    OP_RDS    = 3'd1,
    OP_RDE    = 3'd2,
    OP_WRNC   = 3'd3,
    OP_WRBACK = 3'd4,
    OP_EVICT  = 3'd5,
    OP_BAD    = 3'd7
  } op_e;

  // Host port messages
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [OPCODE_W-1:0]   opcode;
    logic [HPA_LINE_W-1:0] addr;
  } req_msg_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [OPCODE_W-1:0]   opcode;
    logic [HPA_LINE_W-1:0] addr;
    logic                  poison;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } rwd_msg_t;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [STATUS_W-1:0]     status;
    logic [LOAD_CLASS_W-1:0] load_class;
  } ndr_msg_t;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic                    poison;
    logic                    last;
    logic [LOAD_CLASS_W-1:0] load_class;
    logic [BEAT_W-1:0]       data;
  } drs_msg_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [OPCODE_W-1:0]   opcode;
    logic [HPA_LINE_W-1:0] addr;
  } bisnp_msg_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [OPCODE_W-1:0] opcode;
  } birsp_msg_t;

  // AXI4 channels
  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } axi_resp_e;

  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [7:0] AXI_LEN_LINE = 8'd1;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic [AXI_USER_W-1:0] user;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  // Block table
  typedef enum logic [1:0] {
    BLOCK_FREE       = 2'd0,
    BLOCK_ASSIGNED   = 2'd1,
    BLOCK_REVOKING   = 2'd2,
    BLOCK_SANITIZING = 2'd3
  } block_state_e;

  typedef enum logic [1:0] {
    WAYS_1 = 2'd0,
    WAYS_2 = 2'd1,
    WAYS_4 = 2'd2
  } ways_e;

  // Granule is 256 B shifted left by this code (0 = 256 B, 4 = 4 KB)
  localparam int unsigned GRANULE_W = 3;
  localparam int unsigned GRANULE_MAX = 4;

  typedef struct packed {
    block_state_e           state;
    logic                   coherent;
    logic [MAX_HOSTS-1:0]   owners;
    ways_e                  ways;
    logic [GRANULE_W-1:0]   granule;
    logic                   unsanitized;
  } block_entry_t;

  localparam int unsigned BLOCK_ENTRY_W = $bits(block_entry_t);

  // Decoder range, block aligned; hpa fields are HPA >> BLOCK_SHIFT
  typedef struct packed {
    logic                   enable;
    logic [HPA_BLOCK_W-1:0] hpa_base;
    logic [HPA_BLOCK_W-1:0] hpa_limit;
    logic [BLOCK_IDX_W-1:0] dpa_base;
  } range_t;

  // Host port to grant: head of one queue
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    op_e                   op;
    logic [HPA_LINE_W-1:0] hpa_line;
  } host_req_t;

  // Grant to decode
  typedef struct packed {
    logic [HOST_W-1:0]     host;
    logic                  rwd;
    logic [TAG_W-1:0]      tag;
    op_e                   op;
    logic [HPA_LINE_W-1:0] hpa_line;
    logic [SLOT_IDX_W-1:0] slot;
  } pipe_req_t;

  // Decode to tracker
  typedef struct packed {
    logic [HOST_W-1:0]      host;
    logic                   rwd;
    logic [TAG_W-1:0]       tag;
    op_e                    op;
    status_e                status;
    logic                   coherent;
    logic                   generation;
    logic [BLOCK_IDX_W-1:0] block;
    logic [DPA_LINE_W-1:0]  dpa_line;
    logic [MPORT_W-1:0]     mport;
    logic [MEM_LINE_W-1:0]  mem_line;
    logic [LINE_HASH_W-1:0] line_hash;
    logic [SLOT_IDX_W-1:0]  slot;
  } trk_req_t;

  // Snoop filter: a tracker entry's turn at the filter port
  typedef struct packed {
    logic [TRK_IDX_W-1:0]  entry;
    logic [HOST_W-1:0]     host;
    op_e                   op;
    logic [DPA_LINE_W-1:0] dpa_line;
  } sf_lookup_t;

  // Snoop filter outcome for the entry that looked up
  typedef enum logic [2:0] {
    SF_PROCEED = 3'd0,
    SF_WAIT_BI = 3'd1,
    SF_EVICT   = 3'd2,
    SF_RETRY   = 3'd3,
    SF_REFUSE  = 3'd4
  } sf_outcome_e;

  typedef struct packed {
    logic [TRK_IDX_W-1:0]  entry;
    sf_outcome_e           outcome;
    logic [DPA_LINE_W-1:0] victim_line;
    logic                  wake_valid;
    logic [TRK_IDX_W-1:0]  wake_entry;
  } sf_result_t;

  // Back-invalidate tags carry the pipeline above the table index
  localparam int unsigned BI_LOCAL_W = BI_IDX_W - 1;

  // Tracker to memory port
  typedef struct packed {
    logic                  write;
    logic [TRK_IDX_W-1:0]  entry;
    logic [SLOT_IDX_W-1:0] slot;
    logic [MEM_LINE_W-1:0] mem_line;
  } mem_req_t;

  // Memory port completion to tracker
  typedef struct packed {
    logic [TRK_IDX_W-1:0] entry;
    logic                 error;
  } mem_done_t;

  // Tracker to host port: move RWD data into its slot, or drop it
  typedef struct packed {
    logic [HOST_W-1:0]     host;
    logic [SLOT_IDX_W-1:0] slot;
    logic                  discard;
  } rwd_move_t;

  // Slot allocation record
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic [HOST_W-1:0]     host;
    logic [TAG_W-1:0]      tag;
    logic                  read;
  } slot_alloc_t;

  // Data buffer beat access
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic                  beat;
    logic                  poison;
    logic [BEAT_W-1:0]     data;
  } dbuf_write_t;

  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic                  beat;
    logic                  release_slot;
  } dbuf_read_t;

  typedef struct packed {
    logic              poison;
    logic [BEAT_W-1:0] data;
  } dbuf_rdata_t;

  // Read data ready for a host
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic [TAG_W-1:0]      tag;
    logic                  poison;
  } drs_ready_t;

  // Completion without data for a host
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    status_e          status;
  } ndr_ready_t;

  // Scrub and sanitize traffic
  typedef struct packed {
    logic                  write;
    logic [MEM_LINE_W-1:0] mem_line;
  } ras_mem_req_t;

  // Fabric manager commands
  typedef enum logic [2:0] {
    CMD_ADD            = 3'd0,
    CMD_RELEASE        = 3'd1,
    CMD_MOVE           = 3'd2,
    CMD_SET_INTERLEAVE = 3'd3
  } cmd_opcode_e;

  typedef struct packed {
    cmd_opcode_e            opcode;
    logic [BLOCK_IDX_W-1:0] block;
    logic [MAX_HOSTS-1:0]   owners;
    logic                   coherent;
    ways_e                  ways;
    logic [GRANULE_W-1:0]   granule;
  } dcm_cmd_t;

  typedef enum logic [3:0] {
    CMD_DONE            = 4'd0,
    CMD_ERR_NOT_FREE    = 4'd1,
    CMD_ERR_NOT_ASSIGNED = 4'd2,
    CMD_ERR_GROUP_BUSY  = 4'd3,
    CMD_ERR_BAD_WAYS    = 4'd4,
    CMD_ERR_BAD_GRANULE = 4'd5,
    CMD_ERR_NO_OWNER    = 4'd6,
    CMD_ERR_BAD_OPCODE  = 4'd7,
    CMD_ERR_BAD_BLOCK   = 4'd8,
    CMD_ERR_QUEUE_FULL  = 4'd15
  } cmd_result_e;

  // Event log record
  typedef enum logic [3:0] {
    EVT_CMD_RESULT     = 4'd0,
    EVT_DUP_TAG        = 4'd1,
    EVT_CREDIT_OVERRUN = 4'd2,
    EVT_RANGE_REFUSED  = 4'd3,
    EVT_PORT_RESET     = 4'd4,
    EVT_BAD_BIRSP      = 4'd5
  } event_code_e;

  typedef struct packed {
    event_code_e       code;
    logic [HOST_W-1:0] host;
    logic [23:0]       info;
  } event_t;

  // Error record
  typedef enum logic [2:0] {
    ERR_POISON_READ = 3'd0,
    ERR_SCRUB       = 3'd1,
    ERR_WRITE       = 3'd2,
    ERR_PROTOCOL    = 3'd3
  } error_code_e;

  typedef struct packed {
    error_code_e           code;
    logic [HOST_W-1:0]     host;
    logic [TAG_W-1:0]      tag;
    logic [MPORT_W-1:0]    mport;
    logic [MEM_LINE_W-1:0] mem_line;
  } error_record_t;

  // Protocol error kinds counted per host port
  typedef enum logic [2:0] {
    PORT_ERR_REQ_DUP       = 3'd0,
    PORT_ERR_RWD_DUP       = 3'd1,
    PORT_ERR_REQ_OVERRUN   = 3'd2,
    PORT_ERR_RWD_OVERRUN   = 3'd3,
    PORT_ERR_BIRSP_OVERRUN = 3'd4,
    PORT_ERR_BIRSP_BAD     = 3'd5
  } port_error_e;

  localparam int unsigned PORT_ERROR_KINDS = 6;
  localparam int unsigned PORT_ERROR_COUNT_W = 8;

  // Per-host QoS settings
  typedef struct packed {
    logic [7:0]  weight;
    logic [15:0] rate;
    logic [15:0] burst;
    logic [7:0]  min_entries;
    logic [7:0]  min_slots;
  } qos_host_cfg_t;

  // Pipeline of a line, from the line bits inside a block
  function automatic logic pipe_of_line(input logic [DPA_LINE_W-1:0] line,
                                        input int unsigned block_shift,
                                        input int unsigned num_pipes);
    logic parity;
    parity = 1'b0;
    for (int unsigned bit_index = 0; bit_index < MAX_BLOCK_SHIFT - LINE_SHIFT; bit_index++) begin
      if (bit_index < block_shift - LINE_SHIFT) parity ^= line[bit_index];
    end
    return (num_pipes > 1) ? parity : 1'b0;
  endfunction

  // Same-line hash used by the tracker
  function automatic logic [LINE_HASH_W-1:0] hash_of_line(input logic [DPA_LINE_W-1:0] line);
    logic [3*LINE_HASH_W-1:0] padded;
    padded = {{(3 * LINE_HASH_W - DPA_LINE_W) {1'b0}}, line};
    return padded[LINE_HASH_W-1:0] ^ padded[2*LINE_HASH_W-1:LINE_HASH_W]
           ^ padded[3*LINE_HASH_W-1:2*LINE_HASH_W];
  endfunction

  // Channel of a device line under the interleave of its group
  typedef struct packed {
    logic [MPORT_W-1:0]    mport;
    logic [MEM_LINE_W-1:0] mem_line;
  } channel_addr_t;

  // Stripe each set of W blocks of a group over W channels at the granule;
  // every channel keeps exactly one block's worth of each group
  function automatic channel_addr_t map_line(input logic [DPA_LINE_W-1:0] line,
                                             input ways_e ways,
                                             input logic [GRANULE_W-1:0] granule,
                                             input int unsigned block_shift,
                                             input int unsigned num_mports);
    channel_addr_t result;
    int unsigned block_lines_shift;
    int unsigned mport_shift;
    logic [DPA_LINE_W-1:0] block_offset;
    logic [DPA_LINE_W-1:0] block_index;
    logic [DPA_LINE_W-1:0] group;
    logic [DPA_LINE_W-1:0] index_in_group;
    logic [DPA_LINE_W-1:0] set_line;
    logic [DPA_LINE_W-1:0] granule_mask;
    logic [DPA_LINE_W-1:0] channel_line;
    logic [DPA_LINE_W-1:0] channel_in_set;
    logic [3:0] ways_shift;
    logic [3:0] granule_shift;
    block_lines_shift = block_shift - LINE_SHIFT;
    mport_shift = (num_mports >= 4) ? 2 : (num_mports == 2) ? 1 : 0;
    ways_shift = (ways == WAYS_4) ? 4'd2 : (ways == WAYS_2) ? 4'd1 : 4'd0;
    granule_shift = 4'd2 + 4'(granule);
    block_offset = line & ((DPA_LINE_W'(1) << block_lines_shift) - 1'b1);
    block_index = line >> block_lines_shift;
    group = block_index >> mport_shift;
    index_in_group = block_index & ((DPA_LINE_W'(1) << mport_shift) - 1'b1);
    set_line = ((index_in_group & ((DPA_LINE_W'(1) << ways_shift) - 1'b1)) << block_lines_shift)
               | block_offset;
    granule_mask = (DPA_LINE_W'(1) << granule_shift) - 1'b1;
    channel_in_set = (set_line >> granule_shift) & ((DPA_LINE_W'(1) << ways_shift) - 1'b1);
    channel_line = ((set_line >> (granule_shift + ways_shift)) << granule_shift)
                   | (set_line & granule_mask);
    result.mport = MPORT_W'(((index_in_group >> ways_shift) << ways_shift) | channel_in_set);
    result.mem_line = (MEM_LINE_W'(group) << block_lines_shift) | MEM_LINE_W'(channel_line);
    return result;
  endfunction

endpackage
