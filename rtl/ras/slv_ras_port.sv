// RAS traffic for one memory port

module slv_ras_port
  import slv_pkg::*;
#(
    parameter int unsigned SANITIZE_LIMIT = 32
) (
    input logic clk,
    input logic rst_n,

    // Scrub read offered to this port
    input  logic                  scrub_valid,
    input  logic [MEM_LINE_W-1:0] scrub_line,
    output logic                  scrub_take,
    output logic                  scrub_done,
    output logic                  scrub_error,

    // Sanitize lane of this port
    input  logic                  lane_valid,
    input  logic [MEM_LINE_W-1:0] lane_line,
    output logic                  lane_take,
    output logic                  sanitize_error,
    output logic                  sanitize_idle,

    // Memory port
    output logic         ras_mport_valid,
    output ras_mem_req_t ras_mport_req,
    input  logic         mport_ras_ready,
    input  logic         mport_ras_done_valid,
    input  logic         mport_ras_done_error
);

  localparam int unsigned OUTSTANDING_W = $clog2(SANITIZE_LIMIT + 1);

  logic out_valid_q;
  ras_mem_req_t out_req_q;
  logic out_scrub_q;
  logic out_accept;
  logic out_advance;
  logic scrub_busy_q;
  logic [OUTSTANDING_W-1:0] sanitize_count_q;
  logic sanitize_issue;
  logic sanitize_complete;
  logic sanitize_room;

  // Keep scrub and sanitize apart on this port, because a completion does not say which it is
  assign out_accept = out_valid_q && mport_ras_ready;
  assign out_advance = !out_valid_q || mport_ras_ready;
  assign sanitize_room = (sanitize_count_q < OUTSTANDING_W'(SANITIZE_LIMIT - 1));

  assign scrub_take = scrub_valid && !out_valid_q && !scrub_busy_q && (sanitize_count_q == '0);
  assign lane_take = lane_valid && !scrub_valid && !scrub_busy_q && out_advance &&
      !(out_valid_q && out_scrub_q) && sanitize_room;

  // Hold the request for the memory port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (scrub_take || lane_take) begin
      out_valid_q <= 1'b1;
    end else if (out_accept) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_req_q   <= '0;
      out_scrub_q <= 1'b0;
    end else if (scrub_take) begin
      out_req_q   <= '{write: 1'b0, mem_line: scrub_line};
      out_scrub_q <= 1'b1;
    end else if (lane_take) begin
      out_req_q   <= '{write: 1'b1, mem_line: lane_line};
      out_scrub_q <= 1'b0;
    end
  end

  assign ras_mport_valid = out_valid_q;
  assign ras_mport_req   = out_req_q;

  // Track the scrub read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy_q <= 1'b0;
    end else if (out_accept && out_scrub_q) begin
      scrub_busy_q <= 1'b1;
    end else if (mport_ras_done_valid && scrub_busy_q) begin
      scrub_busy_q <= 1'b0;
    end
  end

  assign scrub_done = mport_ras_done_valid && scrub_busy_q;
  assign scrub_error = scrub_done && mport_ras_done_error;

  // Count sanitize writes in flight
  assign sanitize_issue = out_accept && !out_scrub_q;
  assign sanitize_complete = mport_ras_done_valid && !scrub_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sanitize_count_q <= '0;
    end else if (sanitize_issue != sanitize_complete) begin
      sanitize_count_q <= sanitize_issue ? sanitize_count_q + 1'b1 : sanitize_count_q - 1'b1;
    end
  end

  assign sanitize_error = sanitize_complete && mport_ras_done_error;
  assign sanitize_idle  = (sanitize_count_q == '0) && !(out_valid_q && !out_scrub_q);

endmodule
