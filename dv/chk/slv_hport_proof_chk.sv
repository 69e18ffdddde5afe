// Host port tag checker

module slv_hport_proof_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic       lnk_hport_req_valid,
    input logic       hport_lnk_req_ready,
    input logic       lnk_hport_rwd_valid,
    input logic       hport_lnk_rwd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tags and the last flag of the messages are read.
    input req_msg_t   lnk_hport_req_msg,
    input rwd_msg_t   lnk_hport_rwd_msg,
    input drs_msg_t   hport_lnk_drs_msg,
    input ndr_msg_t   hport_lnk_ndr_msg,
    input host_req_t  [NUM_PIPES-1:0] hport_qos_req,
    input host_req_t  [NUM_PIPES-1:0] hport_qos_rwd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       hport_lnk_ndr_valid,
    input logic       lnk_hport_ndr_ready,
    input logic       hport_lnk_drs_valid,
    input logic       lnk_hport_drs_ready,
    input logic       hport_reset_active,

    input logic [NUM_PIPES-1:0] qos_hport_req_pop,
    input logic [NUM_PIPES-1:0] qos_hport_rwd_pop,

    input logic [NUM_TAGS-1:0] tag_outstanding_q
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Decode the link handshakes
  logic req_transfer;
  logic rwd_transfer;
  logic rwd_first;
  logic rwd_second_q;
  logic ndr_transfer;
  logic drs_transfer;
  logic drs_last;
  logic req_new;
  logic rwd_new;

  assign req_transfer = lnk_hport_req_valid && hport_lnk_req_ready;
  assign rwd_transfer = lnk_hport_rwd_valid && hport_lnk_rwd_ready;
  assign rwd_first = rwd_transfer && !rwd_second_q;
  assign ndr_transfer = hport_lnk_ndr_valid && lnk_hport_ndr_ready;
  assign drs_transfer = hport_lnk_drs_valid && lnk_hport_drs_ready;
  assign drs_last = drs_transfer && hport_lnk_drs_msg.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwd_second_q <= 1'b0;
    end else if (hport_reset_active) begin
      rwd_second_q <= 1'b0;
    end else if (rwd_transfer) begin
      rwd_second_q <= !rwd_second_q;
    end
  end

  // Model every tag from the link
  logic [NUM_TAGS-1:0] outstanding_q;
  logic [NUM_TAGS-1:0] drs_open_q;
  logic [NUM_TAGS-1:0] forwarded_q;
  logic [NUM_TAGS-1:0] answered;
  logic [NUM_TAGS-1:0] accepted;
  logic [NUM_TAGS-1:0] forwarded;
  logic [NUM_TAGS-1:0] forwarded_twice;

  assign req_new = req_transfer && !outstanding_q[lnk_hport_req_msg.tag];
  assign rwd_new = rwd_first && !outstanding_q[lnk_hport_rwd_msg.tag] &&
      !(req_new && (lnk_hport_req_msg.tag == lnk_hport_rwd_msg.tag));

  always_comb begin
    answered = '0;
    accepted = '0;
    forwarded = '0;
    forwarded_twice = '0;
    if (ndr_transfer) answered[hport_lnk_ndr_msg.tag] = 1'b1;
    if (drs_last) answered[hport_lnk_drs_msg.tag] = 1'b1;
    if (req_new) accepted[lnk_hport_req_msg.tag] = 1'b1;
    if (rwd_new) accepted[lnk_hport_rwd_msg.tag] = 1'b1;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (qos_hport_req_pop[pipe]) begin
        forwarded_twice[hport_qos_req[pipe].tag] |= forwarded[hport_qos_req[pipe].tag];
        forwarded[hport_qos_req[pipe].tag] = 1'b1;
      end
      if (qos_hport_rwd_pop[pipe]) begin
        forwarded_twice[hport_qos_rwd[pipe].tag] |= forwarded[hport_qos_rwd[pipe].tag];
        forwarded[hport_qos_rwd[pipe].tag] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      drs_open_q <= '0;
      forwarded_q <= '0;
    end else if (hport_reset_active) begin
      outstanding_q <= '0;
      drs_open_q <= '0;
      forwarded_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q & ~answered) | accepted;
      forwarded_q <= (forwarded_q | forwarded) & ~accepted;
      if (drs_transfer) drs_open_q[hport_lnk_drs_msg.tag] <= !hport_lnk_drs_msg.last;
    end
  end

  // Hand the link only responses of outstanding tags, one per request
  response_outstanding :
  assert property (ndr_transfer |-> outstanding_q[hport_lnk_ndr_msg.tag] &&
                   !drs_open_q[hport_lnk_ndr_msg.tag])
  else $error("NDR for tag %0d, which is not outstanding or has DRS open", hport_lnk_ndr_msg.tag);

  data_outstanding :
  assert property (drs_transfer |-> outstanding_q[hport_lnk_drs_msg.tag])
  else $error("DRS beat for tag %0d, which is not outstanding", hport_lnk_drs_msg.tag);

  one_response_per_cycle :
  assert property (ndr_transfer && drs_transfer |-> hport_lnk_ndr_msg.tag != hport_lnk_drs_msg.tag)
  else $error("NDR and DRS for tag %0d in one cycle", hport_lnk_ndr_msg.tag);

  // Forward one request per accepted tag
  forward_once :
  assert property ((forwarded != '0) |->
                   ((forwarded & ~(outstanding_q & ~forwarded_q)) == '0) && (forwarded_twice == '0))
  else $error("request forwarded twice or without an accepted tag, tags %h", forwarded);

  // Free a tag only with its response
  tag_free_with_response :
  assert property (!hport_reset_active |-> tag_outstanding_q == outstanding_q)
  else $error("port tags %h differ from the link model %h", tag_outstanding_q, outstanding_q);

  tag_reused :
  cover property (req_new && $past(ndr_transfer) &&
                  (lnk_hport_req_msg.tag == $past(hport_lnk_ndr_msg.tag)));

endmodule

bind slv_hport slv_hport_proof_chk #(
    .NUM_PIPES(NUM_PIPES)
) u_slv_hport_proof_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lnk_hport_req_valid(lnk_hport_req_valid),
    .hport_lnk_req_ready(hport_lnk_req_ready),
    .lnk_hport_req_msg  (lnk_hport_req_msg),
    .lnk_hport_rwd_valid(lnk_hport_rwd_valid),
    .hport_lnk_rwd_ready(hport_lnk_rwd_ready),
    .lnk_hport_rwd_msg  (lnk_hport_rwd_msg),
    .hport_lnk_drs_msg  (hport_lnk_drs_msg),
    .hport_lnk_ndr_msg  (hport_lnk_ndr_msg),
    .hport_qos_req      (hport_qos_req),
    .hport_qos_rwd      (hport_qos_rwd),
    .hport_lnk_ndr_valid(hport_lnk_ndr_valid),
    .lnk_hport_ndr_ready(lnk_hport_ndr_ready),
    .hport_lnk_drs_valid(hport_lnk_drs_valid),
    .lnk_hport_drs_ready(lnk_hport_drs_ready),
    .hport_reset_active (hport_reset_active),
    .qos_hport_req_pop  (qos_hport_req_pop),
    .qos_hport_rwd_pop  (qos_hport_rwd_pop),
    .tag_outstanding_q  (tag_outstanding_q)
);
