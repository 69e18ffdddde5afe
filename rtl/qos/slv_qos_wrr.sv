// Weighted round-robin over hosts

module slv_qos_wrr #(
    parameter  int unsigned NUM_HOSTS  = 8,
    parameter  int unsigned WEIGHT_W   = 8,
    localparam int unsigned HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0]               wrr_request,
    input logic [NUM_HOSTS-1:0]               wrr_waiting,
    input logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] wrr_weight,
    input logic                               wrr_advance,

    output logic [ NUM_HOSTS-1:0] wrr_grant,
    output logic [HOST_IDX_W-1:0] wrr_grant_idx,
    output logic                  wrr_grant_valid
);

  // Signed credit from one weight of debt up to two weights of turns
  localparam int unsigned CREDIT_W = WEIGHT_W + 2;

  logic [NUM_HOSTS-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_HOSTS-1:0][CREDIT_W-1:0] weight_one;
  logic [NUM_HOSTS-1:0] has_credit;
  logic [NUM_HOSTS-1:0] above_weight;
  logic [NUM_HOSTS-1:0] above_floor;
  logic [NUM_HOSTS-1:0] refill_above_floor;
  logic [NUM_HOSTS-1:0] credited_request;
  logic [NUM_HOSTS-1:0] round_request;
  logic new_round;
  logic credit_enable;

  // Compare each credit with its bounds
  // The compares are made on the registered credit, so none of them waits for the refill sum.
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      weight_one[host] = (wrr_weight[host] == '0) ? CREDIT_W'(1) : CREDIT_W'(wrr_weight[host]);
      has_credit[host] = $signed(credit_q[host]) > 0;
      above_weight[host] = $signed(credit_q[host]) > $signed(weight_one[host]);
      above_floor[host] = $signed(credit_q[host]) > -$signed(weight_one[host]);
      refill_above_floor[host] = $signed(credit_q[host]) > -$signed(weight_one[host] << 1);
    end
  end

  // Start a round once no waiting host has credit
  // A host whose head is refused by the pools still counts as waiting, so it holds the round open
  // and keeps its turns while the eligible hosts run into debt.
  assign new_round = ((wrr_waiting & has_credit) == '0);

  // Serve hosts with credit, then any eligible host
  assign credited_request = wrr_request & (new_round ? above_floor : has_credit);
  assign round_request = (credited_request != '0) ? credited_request : wrr_request;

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

  // Refill at a new round and charge the grant
  // A grant at the debt floor is not charged. An eligible host in debt is then still served
  // while a refused host holds the round open, and its debt stays within one weight.
  assign credit_enable = wrr_advance && wrr_grant_valid;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    logic signed [CREDIT_W-1:0] credit_start;
    logic signed [CREDIT_W-1:0] credit_spent;
    logic signed [CREDIT_W-1:0] credit_next;
    logic charge;

    always_comb begin
      if (!new_round) begin
        credit_start = $signed(credit_q[host]);
      end else if (above_weight[host]) begin
        credit_start = $signed(weight_one[host] << 1);
      end else begin
        credit_start = $signed(credit_q[host]) + $signed(weight_one[host]);
      end
    end

    // Take the charge after the arbiter as a select
    assign credit_spent = credit_start - CREDIT_W'(1);
    assign charge = wrr_grant[host] && (new_round ? refill_above_floor[host] : above_floor[host]);
    assign credit_next = charge ? credit_spent : credit_start;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[host] <= '0;
      end else if (credit_enable) begin
        credit_q[host] <= CREDIT_W'(credit_next);
      end
    end
  end

endmodule
