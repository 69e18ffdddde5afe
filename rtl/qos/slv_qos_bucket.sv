// Token bucket of one host

module slv_qos_bucket #(
    parameter int unsigned RATE_W = 16,
    parameter int unsigned BURST_W = 16,
    parameter int unsigned FRACTION_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [ RATE_W-1:0] bucket_rate,
    input logic [BURST_W-1:0] bucket_burst,
    input logic [        1:0] bucket_spent,

    output logic bucket_unregulated,
    output logic bucket_has_one,
    output logic bucket_has_two
);

  localparam int unsigned LEVEL_W = BURST_W + FRACTION_W;
  localparam int unsigned REFILL_W = LEVEL_W + 1;

  logic [BURST_W-1:0] burst_one;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] level_cap;
  logic [2:0][LEVEL_W-1:0] level_after;
  logic [LEVEL_W-1:0] level_next;

  // Read the whole tokens
  assign bucket_unregulated = (bucket_rate == '0);
  assign bucket_has_one = (level_q[LEVEL_W-1:FRACTION_W] != '0);
  assign bucket_has_two = (level_q[LEVEL_W-1:FRACTION_W+1] != '0);

  // Refill for each possible spend
  // The three outcomes are formed ahead of the grant so that only a mux follows it. A grant spends
  // only tokens the level holds, so the subtraction never wraps. A burst of 0 caps the level at one
  // token, because a cap of zero would never let the host be granted.
  assign burst_one = (bucket_burst == '0) ? BURST_W'(1) : bucket_burst;
  assign level_cap = {burst_one, FRACTION_W'(0)};

  always_comb begin
    for (int unsigned spent = 0; spent < 3; spent++) begin
      logic [REFILL_W-1:0] refill;
      refill = REFILL_W'(level_q) - (REFILL_W'(spent) << FRACTION_W) + REFILL_W'(bucket_rate);
      if (refill > REFILL_W'(level_cap)) begin
        level_after[spent] = level_cap;
      end else begin
        level_after[spent] = LEVEL_W'(refill);
      end
    end
  end

  // Update the level
  // An unregulated host keeps an empty bucket, so regulation starts from zero when a rate is set.
  always_comb begin
    if (bucket_unregulated) begin
      level_next = '0;
    end else begin
      case (bucket_spent)
        2'd0: level_next = level_after[0];
        2'd1: level_next = level_after[1];
        default: level_next = level_after[2];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_next;
    end
  end

endmodule
