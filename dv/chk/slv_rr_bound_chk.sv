// Round-robin bound checker

module slv_rr_bound_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] arb_req,
    input logic [N-1:0] arb_grant
);

  localparam int unsigned PASSED_W = $clog2(N + 1);

  logic grant_made;

  assign grant_made = arb_grant != '0;

  for (genvar requester = 0; requester < N; requester++) begin : g_requester
    logic passed_over;
    logic [PASSED_W-1:0] passed_count_q;

    assign passed_over = grant_made && arb_req[requester] && !arb_grant[requester];

    // Count grants to others while this requester asks.
    // A grant made while it does not ask can move the pointer past it, so the count restarts.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        passed_count_q <= '0;
      end else if (arb_grant[requester] || (grant_made && !arb_req[requester])) begin
        passed_count_q <= '0;
      end else if (passed_over) begin
        passed_count_q <= passed_count_q + 1'b1;
      end
    end

    // Grant a waiting requester within N-1 grants to others.
    // The clock is written on the property, which is one expression, so Yosys can read this file.
    served_within_round :
    assert property (@(posedge clk) disable iff (!rst_n)
        !passed_over || (passed_count_q < PASSED_W'(N - 1)))
    else $error("requester %0d passed over %0d times", requester, passed_count_q + 1'b1);
  end

endmodule
