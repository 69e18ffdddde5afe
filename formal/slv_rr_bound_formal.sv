// Round-robin bound proof harness

module slv_rr_bound_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic [N-1:0] arb_req
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [N-1:0] arb_grant;
  logic [IDX_W-1:0] arb_grant_idx;
  logic arb_grant_valid;

  // Arbiter with its pointer moving on every grant, as each bound instance has it
  slv_rr_arb #(
      .N(N)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (arb_req),
      .arb_advance    (1'b1),
      .arb_grant      (arb_grant),
      .arb_grant_idx  (arb_grant_idx),
      .arb_grant_valid(arb_grant_valid)
  );

  slv_rr_bound_chk #(
      .N(N)
  ) u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .arb_req  (arb_req),
      .arb_grant(arb_grant)
  );

endmodule
