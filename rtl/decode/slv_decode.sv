// Address decode and ownership check

module slv_decode
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS   = 8,
    parameter int unsigned NUM_MPORTS  = 4,
    parameter int unsigned BLOCK_SHIFT = 28
) (
    input logic clk,
    input logic rst_n,

    input logic      qos_dec_valid,
    input pipe_req_t qos_dec_req,

    input range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_dec_range,

    // Block table read, data the next cycle
    output logic                           dec_dcm_bt_ren,
    output logic         [BLOCK_IDX_W-1:0] dec_dcm_bt_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // The unsanitized bit matters only to the capacity manager.
    input  block_entry_t                   dcm_dec_bt_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           dcm_dec_generation,

    output logic     dec_trk_valid,
    output trk_req_t dec_trk_req,

    // Generations still in the decode stages
    output logic [1:0] dec_dcm_gen_busy
);

  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;

  typedef struct packed {
    logic [HOST_W-1:0]      host;
    logic                   rwd;
    logic [TAG_W-1:0]       tag;
    op_e                    op;
    logic [SLOT_IDX_W-1:0]  slot;
    logic                   range_hit;
    logic                   generation;
    logic [BLOCK_IDX_W-1:0] block;
    logic [DPA_LINE_W-1:0]  dpa_line;
  } d2_req_t;

  // D1: select the ranges of the host
  range_t [RANGES_PER_HOST-1:0] host_range_d1;
  logic [HPA_BLOCK_W-1:0] hpa_block_d1;
  logic [BLOCK_LINES_SHIFT-1:0] block_offset_d1;

  assign host_range_d1 = csr_dec_range[HOST_IDX_W'(qos_dec_req.host)];
  assign hpa_block_d1 = HPA_BLOCK_W'(qos_dec_req.hpa_line >> BLOCK_LINES_SHIFT);
  assign block_offset_d1 = qos_dec_req.hpa_line[BLOCK_LINES_SHIFT-1:0];

  // D1: match every range in parallel
  // Only the low bits of the offset reach the device block, because a range never spans more
  // blocks than the device has.
  logic [RANGES_PER_HOST-1:0] range_hit_d1;
  logic [RANGES_PER_HOST-1:0][BLOCK_IDX_W-1:0] range_dpa_block_d1;

  always_comb begin
    for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
      range_hit_d1[range] = host_range_d1[range].enable &&
          (hpa_block_d1 >= host_range_d1[range].hpa_base) &&
          (hpa_block_d1 <= host_range_d1[range].hpa_limit);
      range_dpa_block_d1[range] = host_range_d1[range].dpa_base + hpa_block_d1[BLOCK_IDX_W-1:0] -
          host_range_d1[range].hpa_base[BLOCK_IDX_W-1:0];
    end
  end

  // D1: take the lowest hit
  // Ranges of one host never overlap, so the priority only makes a misprogrammed table
  // deterministic.
  logic [BLOCK_IDX_W-1:0] dpa_block_d1;
  logic hit_d1;

  always_comb begin
    dpa_block_d1 = '0;
    for (int range = RANGES_PER_HOST - 1; range >= 0; range--) begin
      if (range_hit_d1[range]) begin
        dpa_block_d1 = range_dpa_block_d1[range];
      end
    end
  end

  assign hit_d1 = |range_hit_d1;

  // D1: read the block table
  assign dec_dcm_bt_ren = qos_dec_valid;
  assign dec_dcm_bt_addr = dpa_block_d1;

  // D1 to D2 register
  d2_req_t req_d1;
  d2_req_t req_d2;
  logic valid_d2;

  always_comb begin
    req_d1.host = qos_dec_req.host;
    req_d1.rwd = qos_dec_req.rwd;
    req_d1.tag = qos_dec_req.tag;
    req_d1.op = qos_dec_req.op;
    req_d1.slot = qos_dec_req.slot;
    req_d1.range_hit = hit_d1;
    req_d1.generation = dcm_dec_generation;
    req_d1.block = dpa_block_d1;
    req_d1.dpa_line = (DPA_LINE_W'(dpa_block_d1) << BLOCK_LINES_SHIFT) |
        DPA_LINE_W'(block_offset_d1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2 <= 1'b0;
    end else begin
      valid_d2 <= qos_dec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qos_dec_valid) begin
      req_d2 <= req_d1;
    end
  end

  // D2: check the request against its block
  logic owner_ok_d2;
  logic state_ok_d2;
  logic access_refused_d2;
  status_e status_d2;

  assign owner_ok_d2 = dcm_dec_bt_entry.owners[req_d2.host];
  assign state_ok_d2 = (dcm_dec_bt_entry.state == BLOCK_ASSIGNED) ||
      ((dcm_dec_bt_entry.state == BLOCK_REVOKING) && (req_d2.op == OP_WRBACK));
  assign access_refused_d2 = !owner_ok_d2 || !state_ok_d2 ||
      ((req_d2.op == OP_WRNC) && dcm_dec_bt_entry.coherent);

  always_comb begin
    if (req_d2.op == OP_BAD) begin
      status_d2 = STATUS_OPCODE_ERR;
    end else if (!req_d2.range_hit) begin
      status_d2 = STATUS_DECODE_ERR;
    end else if (access_refused_d2) begin
      status_d2 = STATUS_ACCESS_ERR;
    end else begin
      status_d2 = STATUS_OK;
    end
  end

  // D2: map the line to its channel
  channel_addr_t channel_d2;

  assign channel_d2 = map_line(
      req_d2.dpa_line, dcm_dec_bt_entry.ways, dcm_dec_bt_entry.granule, BLOCK_SHIFT, NUM_MPORTS
  );

  // D2 to output register
  trk_req_t trk_req_d2;
  trk_req_t trk_req_a;
  logic trk_valid_a;

  always_comb begin
    trk_req_d2.host = req_d2.host;
    trk_req_d2.rwd = req_d2.rwd;
    trk_req_d2.tag = req_d2.tag;
    trk_req_d2.op = req_d2.op;
    trk_req_d2.status = status_d2;
    trk_req_d2.coherent = dcm_dec_bt_entry.coherent;
    trk_req_d2.generation = req_d2.generation;
    trk_req_d2.block = req_d2.block;
    trk_req_d2.dpa_line = req_d2.dpa_line;
    trk_req_d2.mport = channel_d2.mport;
    trk_req_d2.mem_line = channel_d2.mem_line;
    trk_req_d2.line_hash = hash_of_line(req_d2.dpa_line);
    trk_req_d2.slot = req_d2.slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_a <= 1'b0;
    end else begin
      trk_valid_a <= valid_d2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      trk_req_a <= trk_req_d2;
    end
  end

  assign dec_trk_valid = trk_valid_a;
  assign dec_trk_req   = trk_req_a;

  // Report generations in flight
  always_comb begin
    for (int unsigned generation = 0; generation < 2; generation++) begin
      dec_dcm_gen_busy[generation] = (qos_dec_valid && (dcm_dec_generation == 1'(generation)))
                                     || (valid_d2 && (req_d2.generation == 1'(generation)))
                                     || (trk_valid_a && (trk_req_a.generation == 1'(generation)));
    end
  end

endmodule
