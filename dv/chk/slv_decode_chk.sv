// Address decode checker

module slv_decode_chk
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

    input logic                           dec_dcm_bt_ren,
    input logic         [BLOCK_IDX_W-1:0] dec_dcm_bt_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // The channel mapping is checked by the decode unit testbench against its own model.
    input block_entry_t                   dcm_dec_bt_entry,
    input logic                           dcm_dec_generation,

    input logic     dec_trk_valid,
    input trk_req_t dec_trk_req,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [1:0] dec_dcm_gen_busy
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;

  typedef struct packed {
    pipe_req_t              req;
    logic                   hit;
    logic [BLOCK_IDX_W-1:0] block;
    logic                   generation;
  } stage_t;

  // Match the ranges of the requesting host
  longint unsigned host_block;
  logic request_hit;
  logic [BLOCK_IDX_W-1:0] request_block;

  always_comb begin
    host_block = longint'(qos_dec_req.hpa_line) >> BLOCK_LINES_SHIFT;
    request_hit = 1'b0;
    request_block = '0;
    for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
      range_t candidate;
      candidate = '0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (qos_dec_req.host == HOST_W'(host)) begin
          candidate = csr_dec_range[host][range];
        end
      end
      if (!request_hit && candidate.enable && (host_block >= longint'(candidate.hpa_base))
          && (host_block <= longint'(candidate.hpa_limit))) begin
        request_hit = 1'b1;
        request_block = BLOCK_IDX_W'(longint'(candidate.dpa_base) + host_block
                                     - longint'(candidate.hpa_base));
      end
    end
  end

  // Check the block table read
  read_for_every_request :
  assert property (dec_dcm_bt_ren == qos_dec_valid)
  else $error("dec_dcm_bt_ren %b with qos_dec_valid %b", dec_dcm_bt_ren, qos_dec_valid);

  read_of_mapped_block :
  assert property (qos_dec_valid && request_hit |-> dec_dcm_bt_addr == request_block)
  else $error("block table read at %0d, expected %0d", dec_dcm_bt_addr, request_block);

  // Follow each request through the stages
  logic d2_valid_q;
  stage_t d2_q;
  logic out_valid_q;
  stage_t out_q;
  status_e status_expected_q;
  logic coherent_expected_q;
  status_e status_expected;

  always_comb begin
    logic owner;
    logic state_allows;
    owner = dcm_dec_bt_entry.owners[d2_q.req.host];
    state_allows = (dcm_dec_bt_entry.state == BLOCK_ASSIGNED)
                   || (dcm_dec_bt_entry.state == BLOCK_REVOKING && d2_q.req.op == OP_WRBACK);
    if (d2_q.req.op == OP_BAD) begin
      status_expected = STATUS_OPCODE_ERR;
    end else if (!d2_q.hit) begin
      status_expected = STATUS_DECODE_ERR;
    end else if (!owner || !state_allows || (d2_q.req.op == OP_WRNC && dcm_dec_bt_entry.coherent)) begin
      status_expected = STATUS_ACCESS_ERR;
    end else begin
      status_expected = STATUS_OK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
      d2_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
      status_expected_q <= STATUS_OK;
      coherent_expected_q <= 1'b0;
    end else begin
      d2_valid_q <= qos_dec_valid;
      d2_q <= '{
          req: qos_dec_req,
          hit: request_hit,
          block: request_block,
          generation: dcm_dec_generation
      };
      out_valid_q <= d2_valid_q;
      out_q <= d2_q;
      status_expected_q <= status_expected;
      coherent_expected_q <= dcm_dec_bt_entry.coherent;
    end
  end

  // Check the result
  fixed_latency :
  assert property (dec_trk_valid == out_valid_q)
  else $error("dec_trk_valid %b two cycles after qos_dec_valid %b", dec_trk_valid, out_valid_q);

  status_by_precedence :
  assert property (dec_trk_valid |-> dec_trk_req.status == status_expected_q)
  else
    $error(
        "tag %0d: status %s, expected %s",
        dec_trk_req.tag,
        dec_trk_req.status.name(),
        status_expected_q.name()
    );

  refused_not_ok :
  assert property (dec_trk_valid && status_expected_q != STATUS_OK |-> dec_trk_req.status != STATUS_OK)
  else $error("tag %0d: refused request left with STATUS_OK", dec_trk_req.tag);

  request_carried :
  assert property (dec_trk_valid |-> dec_trk_req.host == out_q.req.host
                   && dec_trk_req.rwd == out_q.req.rwd && dec_trk_req.tag == out_q.req.tag
                   && dec_trk_req.op == out_q.req.op && dec_trk_req.slot == out_q.req.slot
                   && dec_trk_req.generation == out_q.generation)
  else $error("tag %0d: request fields changed in decode", dec_trk_req.tag);

  mapped_block_carried :
  assert property (dec_trk_valid && out_q.hit |-> dec_trk_req.block == out_q.block
                   && dec_trk_req.coherent == coherent_expected_q
                   && 64'(dec_trk_req.dpa_line >> BLOCK_LINES_SHIFT) == 64'(out_q.block)
                   && dec_trk_req.dpa_line[BLOCK_LINES_SHIFT-1:0]
                      == out_q.req.hpa_line[BLOCK_LINES_SHIFT-1:0])
  else $error("tag %0d: device block or line differs from the range match", dec_trk_req.tag);

  mport_in_range :
  assert property (dec_trk_valid |-> 32'(dec_trk_req.mport) < NUM_MPORTS)
  else $error("tag %0d: memory port %0d of %0d", dec_trk_req.tag, dec_trk_req.mport, NUM_MPORTS);

  // Fold the device line into its hash
  logic [LINE_HASH_W-1:0] hash_expected;

  always_comb begin
    hash_expected = '0;
    for (int unsigned bit_index = 0; bit_index < DPA_LINE_W; bit_index++) begin
      hash_expected[bit_index%LINE_HASH_W] ^= dec_trk_req.dpa_line[bit_index];
    end
  end

  line_hash_of_line :
  assert property (dec_trk_valid |-> dec_trk_req.line_hash == hash_expected)
  else
    $error(
        "tag %0d: line hash %h, expected %h", dec_trk_req.tag, dec_trk_req.line_hash, hash_expected
    );

  // Check the generations in flight
  for (genvar generation = 0; generation < 2; generation++) begin : g_generation
    generation_busy :
    assert property (dec_dcm_gen_busy[generation]
                     == ((qos_dec_valid && dcm_dec_generation == 1'(generation))
                         || (d2_valid_q && d2_q.generation == 1'(generation))
                         || (out_valid_q && out_q.generation == 1'(generation))))
    else $error("dec_dcm_gen_busy[%0d] is %b", generation, dec_dcm_gen_busy[generation]);
  end

endmodule
