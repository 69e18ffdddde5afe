// Entry or slot accounting of one pool

module slv_qos_account #(
    parameter int unsigned NUM_HOSTS   = 8,
    parameter int unsigned POOL_SIZE   = 128,
    parameter int unsigned HELD        = 2,
    parameter int unsigned RWD_RESERVE = 8,
    parameter int unsigned FREE_W      = 4,
    parameter int unsigned MIN_W       = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                 grant_valid,
    input logic [NUM_HOSTS-1:0] grant_host,

    input logic [NUM_HOSTS-1:0][FREE_W-1:0] free_count,
    input logic [NUM_HOSTS-1:0][ MIN_W-1:0] host_min,

    output logic [NUM_HOSTS-1:0] account_req_ok,
    output logic [NUM_HOSTS-1:0] account_rwd_ok
);

  localparam int unsigned USED_W = $clog2(POOL_SIZE + 1);
  localparam int unsigned CHARGE_W = (USED_W > MIN_W) ? USED_W : MIN_W;
  localparam int unsigned SUM_W = CHARGE_W + $clog2(NUM_HOSTS + 1);
  localparam int SHARED_SIZE = int'(POOL_SIZE) - int'(HELD) - int'(RWD_RESERVE);
  localparam int RWD_SIZE = SHARED_SIZE + int'(RWD_RESERVE);
  localparam int unsigned LEVELS = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [NUM_HOSTS-1:0][USED_W-1:0] used_q;
  logic [NUM_HOSTS-1:0][FREE_W-1:0] free_q;
  logic [NUM_HOSTS-1:0][MIN_W-1:0] min_q;
  logic [NUM_HOSTS-1:0] below_min;
  logic [SUM_W-1:0] charge_sum;
  logic [SUM_W-1:0] charge_sum_q;
  logic grant_cost;
  logic grant_cost_q;
  logic settle;
  logic settle_q;
  logic shared_req_ok;
  logic shared_rwd_ok;
  logic reserve_ok;

  // Compare the pool estimate with its limits
  // The estimate is the registered charge sum plus one for a grant of the last cycle that took from
  // the shared pool. Frees of the last cycle are left out, so the estimate errs on the safe side.
  function automatic logic sum_below(input logic [SUM_W-1:0] sum, input logic extra,
                                     input int limit);
    if (extra) begin
      return int'(sum) < limit - 1;
    end
    return int'(sum) < limit;
  endfunction

  assign shared_req_ok = sum_below(charge_sum_q, grant_cost_q, SHARED_SIZE);
  assign shared_rwd_ok = sum_below(charge_sum_q, grant_cost_q, RWD_SIZE);
  assign reserve_ok = sum_below(charge_sum_q, grant_cost_q, RWD_SIZE + 1);

  // Decide eligibility per host
  // A host below its minimum draws on its own reservation. It is still held while the pool is
  // overcommitted, which only a minimum raised under traffic can cause.
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      below_min[host] = CHARGE_W'(used_q[host]) < CHARGE_W'(min_q[host]);
      account_req_ok[host] = !settle_q && ((below_min[host] && reserve_ok) || shared_req_ok);
      account_rwd_ok[host] = !settle_q && ((below_min[host] && reserve_ok) || shared_rwd_ok);
    end
  end

  // Count charges per host
  assign grant_cost = grant_valid && |(grant_host & ~below_min);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '0;
    end else begin
      free_q <= free_count;
    end
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    logic used_enable;
    logic [USED_W-1:0] used_next;

    assign used_enable = (grant_valid && grant_host[host]) || (free_q[host] != '0);
    assign used_next = used_q[host] + USED_W'(grant_valid && grant_host[host])
                       - USED_W'(free_q[host]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        used_q[host] <= '0;
      end else if (used_enable) begin
        used_q[host] <= used_next;
      end
    end
  end

  // Sum the charges in a tree
  // Each host is charged the larger of its use and its minimum, so the unused part of every
  // reservation stays out of the shared pool.
  logic [LEVELS:0][LEAVES-1:0][SUM_W-1:0] charge_tree;

  always_comb begin
    charge_tree = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (CHARGE_W'(used_q[host]) > CHARGE_W'(min_q[host])) begin
        charge_tree[0][host] = SUM_W'(used_q[host]);
      end else begin
        charge_tree[0][host] = SUM_W'(min_q[host]);
      end
    end
    for (int unsigned level = 1; level <= LEVELS; level++) begin
      for (int unsigned node = 0; node < (LEAVES >> level); node++) begin
        charge_tree[level][node] = charge_tree[level-1][2*node] + charge_tree[level-1][2*node+1];
      end
    end
  end

  assign charge_sum = charge_tree[LEVELS][0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_sum_q <= '0;
      grant_cost_q <= 1'b0;
    end else begin
      charge_sum_q <= charge_sum;
      grant_cost_q <= grant_cost;
    end
  end

  // Settle after a change of minimum
  // A changed minimum reaches the charge sum one cycle after the eligibility compare sees it, so
  // grants stop for that cycle. Grants also wait for the first sum after reset.
  assign settle = (host_min != min_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_q <= '0;
      settle_q <= 1'b1;
    end else begin
      min_q <= host_min;
      settle_q <= settle;
    end
  end

endmodule
