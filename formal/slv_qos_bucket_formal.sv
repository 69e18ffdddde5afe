// Token bucket proof harness

module slv_qos_bucket_formal #(
    parameter int unsigned RATE_W = 16,
    parameter int unsigned BURST_W = 16,
    parameter int unsigned FRACTION_W = 8
) (
    input logic clk,

    // Settings, held after reset
    input logic [ RATE_W-1:0] bucket_rate,
    input logic [BURST_W-1:0] bucket_burst,

    // Grants of the cycle, one per pipeline
    input logic [1:0] bucket_spent
);

  localparam int unsigned TOKEN = 1 << FRACTION_W;
  localparam int unsigned LEVEL_W = BURST_W + FRACTION_W;
  localparam int unsigned GAINED_W = RATE_W + 1;
  localparam int unsigned ALLOWANCE_W = BURST_W + FRACTION_W + 3;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Unit under proof
  logic bucket_unregulated;
  logic bucket_has_one;
  logic bucket_has_two;

  slv_qos_bucket #(
      .RATE_W    (RATE_W),
      .BURST_W   (BURST_W),
      .FRACTION_W(FRACTION_W)
  ) u_bucket (
      .clk               (clk),
      .rst_n             (rst_n),
      .bucket_rate       (bucket_rate),
      .bucket_burst      (bucket_burst),
      .bucket_spent      (bucket_spent),
      .bucket_unregulated(bucket_unregulated),
      .bucket_has_one    (bucket_has_one),
      .bucket_has_two    (bucket_has_two)
  );

  // Keep the settings of the cycle before
  logic [RATE_W-1:0] rate_q;
  logic [BURST_W-1:0] burst_q;
  logic regulated;

  always_ff @(posedge clk) begin
    rate_q  <= bucket_rate;
    burst_q <= bucket_burst;
  end

  assign regulated = (bucket_rate != '0);

  // Spend only as the grant stage does
  // A regulated host is granted once only with a whole token and twice only with two. An
  // unregulated host is granted without tokens.
  always_comb begin
    if (rst_n) begin
      assume (bucket_rate == rate_q);
      assume (bucket_burst == burst_q);
      assume (bucket_spent <= 2'd2);
      if (regulated) begin
        assume ((bucket_spent != 2'd1) || bucket_has_one);
        assume ((bucket_spent != 2'd2) || bucket_has_two);
      end
    end else begin
      assume (bucket_spent == '0);
    end
  end

  // Add up the refill since the last spend or since reset
  // The level is empty in the first cycle after reset and keeps at least nothing after a spend,
  // so it has gained at least cycles x rate since either. The sum stops at one token, which it
  // reaches after ceil(256 / rate) cycles.
  logic [GAINED_W-1:0] refill_base;
  logic [GAINED_W-1:0] refill_sum;
  logic [GAINED_W-1:0] refill_gained_q;
  logic refill_full;
  logic refill_full_q;

  assign refill_base = (bucket_spent != '0) ? '0 : refill_gained_q;
  assign refill_sum  = refill_base + GAINED_W'(bucket_rate);
  assign refill_full = (refill_gained_q == GAINED_W'(TOKEN));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_gained_q <= '0;
    end else if (refill_sum > GAINED_W'(TOKEN)) begin
      refill_gained_q <= GAINED_W'(TOKEN);
    end else begin
      refill_gained_q <= refill_sum;
    end
    refill_full_q <= refill_full;
  end

  // Hold a whole token once one has been gained
  // The second assertion is the invariant that carries the first. PDR does not find it alone.
`ifndef SLV_FORMAL_BOUND
  always_comb begin
    if (rst_n && regulated) begin
      assert (!refill_full || bucket_has_one);
      assert (u_bucket.level_q >= LEVEL_W'(refill_gained_q));
    end
  end
`endif

  // Track the grants left over every interval, in 1/256 tokens
  // The allowance is the least over all interval starts of rate x T + burst + 1 less the tokens
  // spent since the start, with a burst of 0 taken as 1. A new interval starts in every cycle, so
  // the next allowance is the smaller of what is left and burst + 1, plus the refill.
  // Store the allowance less the level, one token and one refill, and add them back each cycle.
  // PDR cannot relate two wide registers, but it proves a range of this difference at once. The
  // update is the plain one rewritten in that difference and holds whatever the level does.
  logic signed [ALLOWANCE_W-1:0] level_cap;
  logic signed [ALLOWANCE_W-1:0] rate_taken;
  logic signed [ALLOWANCE_W-1:0] level_taken;
  logic signed [ALLOWANCE_W-1:0] level_next_taken;
  logic signed [ALLOWANCE_W-1:0] spent_fraction;
  logic signed [ALLOWANCE_W-1:0] refill;
  logic signed [ALLOWANCE_W-1:0] refill_excess;
  logic signed [ALLOWANCE_W-1:0] allowance_now;
  logic signed [ALLOWANCE_W-1:0] excess_q;

  assign level_cap = ((bucket_burst == '0) ? ALLOWANCE_W'(1) : ALLOWANCE_W'(bucket_burst))
      <<< FRACTION_W;
  assign rate_taken = ALLOWANCE_W'(bucket_rate);
  assign level_taken = ALLOWANCE_W'(u_bucket.level_q);
  assign level_next_taken = ALLOWANCE_W'(u_bucket.level_next);
  assign spent_fraction = ALLOWANCE_W'(bucket_spent) <<< FRACTION_W;
  assign refill = level_taken - spent_fraction + rate_taken;
  assign refill_excess = excess_q + refill;
  assign allowance_now = excess_q + level_taken + TOKEN + rate_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excess_q <= level_cap;
    end else if (refill_excess > level_cap) begin
      excess_q <= level_cap - level_next_taken;
    end else begin
      excess_q <= refill_excess - level_next_taken;
    end
  end

  // Keep the grants within rate x T + burst + 1
  // The second assertion is the invariant that carries the first.
`ifdef SLV_FORMAL_BOUND
  always_comb begin
    if (rst_n && regulated) begin
      assert (spent_fraction <= allowance_now);
      assert ((excess_q >= 0) && (excess_q < (ALLOWANCE_W'(1) <<< LEVEL_W)));
    end
  end
`endif

`ifdef SLV_FORMAL_TRACKER
  // Check the stored difference against the plain allowance
  // Only the tracker task asserts this, by k-induction, because PDR cannot prove a sum of
  // registers.
  logic signed [ALLOWANCE_W-1:0] allowance_fresh;
  logic signed [ALLOWANCE_W-1:0] allowance_left;
  logic signed [ALLOWANCE_W-1:0] allowance_q;

  assign allowance_fresh = level_cap + TOKEN;
  assign allowance_left  = allowance_q - spent_fraction;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allowance_q <= allowance_fresh + rate_taken;
    end else if (allowance_left > allowance_fresh) begin
      allowance_q <= allowance_fresh + rate_taken;
    end else begin
      allowance_q <= allowance_left + rate_taken;
    end
  end

  always_comb begin
    if (rst_n && regulated) begin
      assert (allowance_now == allowance_q);
    end
  end
`endif

`ifndef SLV_FORMAL_BOUND
  // Keep an unregulated bucket empty
  always_comb begin
    if (rst_n && !regulated) begin
      assert (bucket_unregulated);
      assert (!bucket_has_one);
      assert (!bucket_has_two);
    end
  end
`endif

  // Reach the interesting cases
  // The exact refill point shows that the refill bound is tight: a token arrives in the cycle in
  // which the sum reaches one token, after a spend. The last point spends down to one token and
  // one refill of allowance, the least that the level leaves.
  logic has_one_q;
  logic spent_before_q;

  always_ff @(posedge clk) begin
    has_one_q <= bucket_has_one;
    if (!rst_n) begin
      spent_before_q <= 1'b0;
    end else if (bucket_spent != '0) begin
      spent_before_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && regulated) begin
      cover (bucket_spent == 2'd2);
      cover ((bucket_burst == '0) && (bucket_spent == 2'd1));
      cover ((bucket_burst == '0) && (bucket_spent == 2'd1) && spent_before_q);
      cover (bucket_has_one && !has_one_q && refill_full && !refill_full_q && spent_before_q);
      cover ((bucket_spent != '0) && (allowance_now - spent_fraction == TOKEN + rate_taken));
    end
  end

endmodule
