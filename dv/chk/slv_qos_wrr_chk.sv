// Weighted round-robin checker

module slv_qos_wrr_chk #(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned WEIGHT_W  = 8,
    localparam int unsigned CREDIT_W  = WEIGHT_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0]               wrr_request,
    input logic [NUM_HOSTS-1:0]               wrr_waiting,
    input logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] wrr_weight,
    input logic                               wrr_advance,

    input logic [NUM_HOSTS-1:0] wrr_grant,
    input logic                 wrr_grant_valid,

    input logic [NUM_HOSTS-1:0][CREDIT_W-1:0] credit_q
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned CHECK_W = CREDIT_W + 2;

  // Widen the credits and weights
  logic signed [CHECK_W-1:0] credit[NUM_HOSTS];
  logic signed [CHECK_W-1:0] round_turns[NUM_HOSTS];
  logic [NUM_HOSTS-1:0] in_bounds;
  logic [NUM_HOSTS-1:0] has_credit;
  logic [NUM_HOSTS-1:0] credit_rose;
  logic grant_made;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      credit[host] = CHECK_W'($signed(credit_q[host]));
      round_turns[host] = (wrr_weight[host] == '0) ? CHECK_W'(1) : CHECK_W'(wrr_weight[host]);
      in_bounds[host] = (credit[host] >= -round_turns[host]) &&
          (credit[host] <= 2 * round_turns[host]);
      has_credit[host] = credit[host] > 0;
    end
  end

  assign grant_made = wrr_advance && wrr_grant_valid;

  // Grant only requesting hosts, whenever one requests
  grant_requested :
  assert property ((wrr_grant & ~wrr_request) == '0)
  else $error("wrr_grant %b outside wrr_request %b", wrr_grant, wrr_request);

  grant_with_request :
  assert property (wrr_grant_valid == (wrr_request != '0))
  else $error("wrr_grant_valid disagrees with wrr_request %b", wrr_request);

  // Serve a host with credit first
  credited_first :
  assert property (((wrr_request & has_credit) != '0) |-> ((wrr_grant & has_credit) != '0))
  else $error("wrr_grant %b passes over credited requests %b", wrr_grant, wrr_request & has_credit);

  // Keep each credit within one weight of debt and two weights of turns
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    credit_stays_bounded :
    assert property (in_bounds[host] ##1 $stable(wrr_weight[host]) |-> in_bounds[host])
    else $error("host %0d credit %0d outside its bounds", host, credit[host]);
  end

  // Change credits only with a grant, and refill only once no waiting host has credit
  logic signed [CHECK_W-1:0] credit_before[NUM_HOSTS];
  logic round_open_q;

  always_ff @(posedge clk) begin
    credit_before <= credit;
    round_open_q  <= (wrr_waiting & has_credit) != '0;
  end

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      credit_rose[host] = credit[host] > credit_before[host];
    end
  end

  credit_stable_without_grant :
  assert property (!grant_made |=> $stable(credit_q))
  else $error("credits changed without a grant");

  round_held_open :
  assert property (round_open_q |-> (credit_rose == '0))
  else $error("credits %b refilled while a waiting host had credit", credit_rose);

endmodule
