// Weighted round-robin over hosts

module slv_qos_wrr #(
    parameter  int unsigned NUM_HOSTS  = 8,
    parameter  int unsigned WEIGHT_W   = 8,
    localparam int unsigned HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0]               wrr_request,
    input logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] wrr_weight,
    input logic                               wrr_advance,

    output logic [ NUM_HOSTS-1:0] wrr_grant,
    output logic [HOST_IDX_W-1:0] wrr_grant_idx,
    output logic                  wrr_grant_valid
);

  localparam int unsigned CREDIT_W = WEIGHT_W + 1;

  logic [NUM_HOSTS-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_HOSTS-1:0] has_credit;
  logic [NUM_HOSTS-1:0] credited_request;
  logic [NUM_HOSTS-1:0] round_request;
  logic new_round;
  logic credit_enable;

  // Prefer hosts with grants left in this round
  // When no requesting host has any left, a new round starts and every host is refilled.
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      has_credit[host] = (credit_q[host] != '0);
    end
  end

  assign credited_request = wrr_request & has_credit;
  assign new_round = (credited_request == '0);
  assign round_request = new_round ? wrr_request : credited_request;

  slv_rr_arb #(
      .N(NUM_HOSTS)
  ) u_rr_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (round_request),
      .arb_advance    (wrr_advance),
      .arb_grant      (wrr_grant),
      .arb_grant_idx  (wrr_grant_idx),
      .arb_grant_valid(wrr_grant_valid)
  );

  // Spend or refill the credits
  // A refill adds the weight to what is left, up to two weights. A host that was briefly without
  // a head when the round ended thus keeps the grants it missed. A weight of zero counts as one.
  assign credit_enable = wrr_advance && wrr_grant_valid;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    logic [CREDIT_W-1:0] weight_one;
    logic [CREDIT_W-1:0] credit_cap;
    logic [  CREDIT_W:0] credit_sum;
    logic [CREDIT_W-1:0] credit_refill;
    logic [CREDIT_W-1:0] credit_start;
    logic [CREDIT_W-1:0] credit_next;

    assign weight_one = (wrr_weight[host] == '0) ? CREDIT_W'(1) : CREDIT_W'(wrr_weight[host]);
    assign credit_cap = {weight_one[CREDIT_W-2:0], 1'b0};
    assign credit_sum = (CREDIT_W + 1)'(credit_q[host]) + (CREDIT_W + 1)'(weight_one);
    assign credit_refill = (credit_sum > (CREDIT_W + 1)'(credit_cap)) ? credit_cap :
        CREDIT_W'(credit_sum);
    assign credit_start = new_round ? credit_refill : credit_q[host];
    assign credit_next = credit_start - CREDIT_W'(wrr_grant[host]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[host] <= '0;
      end else if (credit_enable) begin
        credit_q[host] <= credit_next;
      end
    end
  end

endmodule
