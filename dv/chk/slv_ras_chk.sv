// RAS checker

module slv_ras_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_MPORTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic         [NUM_MPORTS-1:0] ras_mport_valid,
    input ras_mem_req_t [NUM_MPORTS-1:0] ras_mport_req,
    input logic         [NUM_MPORTS-1:0] mport_ras_ready,
    input logic         [NUM_MPORTS-1:0] mport_ras_done_valid,
    input logic                          dcm_ras_sanitize_valid,
    input logic                          ras_dcm_sanitize_ready,
    input logic                          ras_dcm_sanitize_done,
    input logic                          ras_dcm_lookup_valid,
    input logic                          dcm_ras_lookup_valid,
    input logic                          ras_csr_error_valid,
    input logic                          csr_ras_error_pop
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned OUTSTANDING_W = 8;

  logic sanitize_open_q;
  logic lookup_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sanitize_open_q <= 1'b0;
    end else if (dcm_ras_sanitize_valid && ras_dcm_sanitize_ready) begin
      sanitize_open_q <= 1'b1;
    end else if (ras_dcm_sanitize_done) begin
      sanitize_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open_q <= 1'b0;
    end else if (ras_dcm_lookup_valid) begin
      lookup_open_q <= 1'b1;
    end else if (dcm_ras_lookup_valid) begin
      lookup_open_q <= 1'b0;
    end
  end

  // Check the memory port requests
  for (genvar port = 0; port < NUM_MPORTS; port++) begin : g_port
    logic issue;
    logic [OUTSTANDING_W-1:0] reads_q;
    logic [OUTSTANDING_W-1:0] writes_q;

    // Count reads and writes in flight
    assign issue = ras_mport_valid[port] && mport_ras_ready[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_q  <= '0;
        writes_q <= '0;
      end else begin
        reads_q <= reads_q + OUTSTANDING_W'(issue && !ras_mport_req[port].write) -
            OUTSTANDING_W'(mport_ras_done_valid[port] && (reads_q != '0));
        writes_q <= writes_q + OUTSTANDING_W'(issue && ras_mport_req[port].write) -
            OUTSTANDING_W'(mport_ras_done_valid[port] && (reads_q == '0));
      end
    end

    reads_and_writes_apart :
    assert property (!((reads_q != '0) && (writes_q != '0)))
    else $error("scrub reads and sanitize writes in flight together on port %0d", port);

    one_scrub_read :
    assert property (reads_q <= OUTSTANDING_W'(1))
    else $error("more than one scrub read in flight on port %0d", port);

    sanitize_write_while_open :
    assert property (ras_mport_valid[port] && ras_mport_req[port].write |-> sanitize_open_q)
    else $error("sanitize write on port %0d with no sanitize in progress", port);

    sanitize_done_after_writes :
    assert property (
        ras_dcm_sanitize_done |-> (writes_q == '0) &&
        !(ras_mport_valid[port] && ras_mport_req[port].write))
    else $error("sanitize done with writes still in flight on port %0d", port);

    request_held :
    assert property (
        ras_mport_valid[port] && !mport_ras_ready[port] |=>
        ras_mport_valid[port] && $stable(
        ras_mport_req[port]
    ))
    else $error("RAS request to port %0d changed before it was taken", port);

    done_has_request :
    assert property (mport_ras_done_valid[port] |-> ((reads_q != '0) || (writes_q != '0)))
    else $error("RAS completion on port %0d with nothing outstanding", port);
  end

  // Check the sanitize and lookup handshakes
  sanitize_done_once :
  assert property (ras_dcm_sanitize_done |-> sanitize_open_q)
  else $error("sanitize done without a sanitize in progress");

  sanitize_ready_idle :
  assert property (ras_dcm_sanitize_ready |-> !sanitize_open_q)
  else $error("sanitize ready while one is in progress");

  one_lookup :
  assert property (ras_dcm_lookup_valid |-> !lookup_open_q)
  else $error("scrub lookup issued while one is outstanding");

  pop_only_valid :
  assert property (csr_ras_error_pop |-> ras_csr_error_valid)
  else $error("error record popped from an empty queue");

endmodule
