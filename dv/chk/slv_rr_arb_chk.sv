// Round-robin arbiter checker

module slv_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] arb_req,
    input logic             arb_advance,
    input logic [    N-1:0] arb_grant,
    input logic [IDX_W-1:0] arb_grant_idx,
    input logic             arb_grant_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned WAIT_W = $clog2(N + 1) + 1;

  // Check the grant
  grant_onehot :
  assert property ($onehot0(arb_grant))
  else $error("arb_grant %b not one-hot", arb_grant);

  grant_requested :
  assert property ((arb_grant & ~arb_req) == '0)
  else $error("arb_grant %b outside arb_req %b", arb_grant, arb_req);

  valid_with_request :
  assert property (arb_grant_valid == (arb_req != '0))
  else $error("arb_grant_valid disagrees with arb_req %b", arb_req);

  index_matches_grant :
  assert property (arb_grant_valid |-> (32'(arb_grant_idx) < N) && arb_grant[arb_grant_idx])
  else $error("arb_grant_idx %0d disagrees with arb_grant %b", arb_grant_idx, arb_grant);

  // Count advances won by others while each request waits
  for (genvar requester = 0; requester < N; requester++) begin : g_fair
    logic [WAIT_W-1:0] wait_count_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_count_q <= '0;
      end else if (!arb_req[requester] || (arb_grant[requester] && arb_advance)) begin
        wait_count_q <= '0;
      end else if (arb_advance && arb_grant_valid) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end

    waits_under_n_grants :
    assert property (wait_count_q < WAIT_W'(N))
    else $error("requester %0d passed over %0d times", requester, wait_count_q);
  end

endmodule
