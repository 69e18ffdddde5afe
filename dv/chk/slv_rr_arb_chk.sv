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
  // The counts change only on an advance or when a counted request leaves, so other cycles
  // skip the update. A count at N is flagged as it is written, so the bound is still checked
  // in every cycle.
  logic [WAIT_W-1:0] wait_count_q[N];
  logic [N-1:0] waiting_q;
  logic count_change;
  logic over_q;
  logic [IDX_W-1:0] over_requester_q;
  logic [WAIT_W-1:0] over_count_q;

  assign count_change = (arb_advance && (arb_grant_valid || ((waiting_q & arb_grant) != '0))) ||
      ((waiting_q & ~arb_req) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned requester = 0; requester < N; requester++) begin
        wait_count_q[requester] <= '0;
      end
      waiting_q <= '0;
      over_q <= 1'b0;
      over_requester_q <= '0;
      over_count_q <= '0;
    end else if (count_change) begin
      logic [WAIT_W-1:0] count;
      logic over;
      over = 1'b0;
      for (int unsigned requester = 0; requester < N; requester++) begin
        count = wait_count_q[requester];
        if (!arb_req[requester] || (arb_grant[requester] && arb_advance)) begin
          count = '0;
        end else if (arb_advance && arb_grant_valid) begin
          count = count + 1'b1;
        end
        wait_count_q[requester] <= count;
        waiting_q[requester] <= (count != '0);
        if (!over && (count >= WAIT_W'(N))) begin
          over = 1'b1;
          over_requester_q <= IDX_W'(requester);
          over_count_q <= count;
        end
      end
      over_q <= over;
    end
  end

  waits_under_n_grants :
  assert property (!over_q)
  else $error("requester %0d passed over %0d times", over_requester_q, over_count_q);

endmodule
