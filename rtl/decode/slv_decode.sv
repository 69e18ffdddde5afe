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
    logic [RWD_BUF_W-1:0]   rwd_buf;
    logic                   range_hit;
    logic                   generation;
    logic [BLOCK_IDX_W-1:0] block;
    logic [DPA_LINE_W-1:0]  dpa_line;
  } d2_req_t;

  // D1: select the ranges of the host
  range_t [RANGES_PER_HOST-1:0] host_range;
  logic [HPA_BLOCK_W-1:0] hpa_block;
  logic [BLOCK_LINES_SHIFT-1:0] block_offset;

  assign host_range = csr_dec_range[HOST_IDX_W'(qos_dec_req.host)];
  assign hpa_block = HPA_BLOCK_W'(qos_dec_req.hpa_line >> BLOCK_LINES_SHIFT);
  assign block_offset = qos_dec_req.hpa_line[BLOCK_LINES_SHIFT-1:0];

  // D1: match every range in parallel
  // Only the low bits of the offset reach the device block, because a range never spans more
  // blocks than the device has.
  logic [RANGES_PER_HOST-1:0] range_hit;
  logic [RANGES_PER_HOST-1:0][BLOCK_IDX_W-1:0] range_dpa_block;

  always_comb begin
    for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
      range_hit[range] = host_range[range].enable && (hpa_block >= host_range[range].hpa_base)
                         && (hpa_block <= host_range[range].hpa_limit);
      range_dpa_block[range] = host_range[range].dpa_base + hpa_block[BLOCK_IDX_W-1:0]
                               - host_range[range].hpa_base[BLOCK_IDX_W-1:0];
    end
  end

  // D1: take the lowest hit
  // Ranges of one host never overlap, so the priority only makes a misprogrammed table
  // deterministic.
  logic [BLOCK_IDX_W-1:0] d1_dpa_block;
  logic d1_range_hit;

  always_comb begin
    d1_dpa_block = '0;
    for (int range = RANGES_PER_HOST - 1; range >= 0; range--) begin
      if (range_hit[range]) begin
        d1_dpa_block = range_dpa_block[range];
      end
    end
  end

  assign d1_range_hit = |range_hit;

  // D1: read the block table
  assign dec_dcm_bt_ren = qos_dec_valid;
  assign dec_dcm_bt_addr = d1_dpa_block;

  // D1 to D2 register
  d2_req_t d2_next;
  d2_req_t d2_q;
  logic d2_valid_q;

  always_comb begin
    d2_next.host = qos_dec_req.host;
    d2_next.rwd = qos_dec_req.rwd;
    d2_next.tag = qos_dec_req.tag;
    d2_next.op = qos_dec_req.op;
    d2_next.rwd_buf = qos_dec_req.rwd_buf;
    d2_next.range_hit = d1_range_hit;
    d2_next.generation = dcm_dec_generation;
    d2_next.block = d1_dpa_block;
    d2_next.dpa_line = (DPA_LINE_W'(d1_dpa_block) << BLOCK_LINES_SHIFT) | DPA_LINE_W'(block_offset);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
    end else begin
      d2_valid_q <= qos_dec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qos_dec_valid) begin
      d2_q <= d2_next;
    end
  end

  // D2: check the request against its block
  logic owner_ok;
  logic state_ok;
  logic access_refused;
  status_e d2_status;

  assign owner_ok = dcm_dec_bt_entry.owners[d2_q.host];
  assign state_ok = (dcm_dec_bt_entry.state == BLOCK_ASSIGNED)
                    || ((dcm_dec_bt_entry.state == BLOCK_REVOKING) && (d2_q.op == OP_WRBACK));
  assign access_refused = !owner_ok || !state_ok
                          || ((d2_q.op == OP_WRNC) && dcm_dec_bt_entry.coherent);

  always_comb begin
    if (d2_q.op == OP_BAD) begin
      d2_status = STATUS_OPCODE_ERR;
    end else if (!d2_q.range_hit) begin
      d2_status = STATUS_DECODE_ERR;
    end else if (access_refused) begin
      d2_status = STATUS_ACCESS_ERR;
    end else begin
      d2_status = STATUS_OK;
    end
  end

  // D2: map the line to its channel
  channel_addr_t d2_channel;

  assign d2_channel = map_line(
      d2_q.dpa_line, dcm_dec_bt_entry.ways, dcm_dec_bt_entry.granule, BLOCK_SHIFT, NUM_MPORTS
  );

  // D2 to output register
  trk_req_t out_next;
  trk_req_t out_q;
  logic out_valid_q;

  always_comb begin
    out_next.host = d2_q.host;
    out_next.rwd = d2_q.rwd;
    out_next.tag = d2_q.tag;
    out_next.op = d2_q.op;
    out_next.status = d2_status;
    out_next.coherent = dcm_dec_bt_entry.coherent;
    out_next.generation = d2_q.generation;
    out_next.block = d2_q.block;
    out_next.dpa_line = d2_q.dpa_line;
    out_next.mport = d2_channel.mport;
    out_next.mem_line = d2_channel.mem_line;
    out_next.line_hash = hash_of_line(d2_q.dpa_line);
    out_next.rwd_buf = d2_q.rwd_buf;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= d2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q) begin
      out_q <= out_next;
    end
  end

  assign dec_trk_valid = out_valid_q;
  assign dec_trk_req   = out_q;

  // Report generations in flight
  always_comb begin
    for (int unsigned generation = 0; generation < 2; generation++) begin
      dec_dcm_gen_busy[generation] = (qos_dec_valid && (dcm_dec_generation == 1'(generation)))
                                     || (d2_valid_q && (d2_q.generation == 1'(generation)))
                                     || (out_valid_q && (out_q.generation == 1'(generation)));
    end
  end

endmodule
