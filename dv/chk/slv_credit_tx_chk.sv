// Credit sender checker

module slv_credit_tx_chk #(
    parameter int unsigned MAX_CREDITS = 8,
    localparam int unsigned COUNT_W = $clog2(MAX_CREDITS + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               crd_init,
    input logic               crd_return,
    input logic               crd_consume,
    input logic               crd_available,
    input logic [COUNT_W-1:0] crd_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [COUNT_W-1:0] expected_count;

  assign expected_count = crd_init ? '0 : crd_count + COUNT_W'(crd_return) - COUNT_W'(crd_consume);

  // Check sends against credits
  consume_with_credit :
  assert property (crd_consume |-> crd_available)
  else $error("crd_consume with no credit");

  available_with_count :
  assert property (crd_available == (crd_count != '0))
  else $error("crd_available disagrees with crd_count %0d", crd_count);

  // Check the count range where the count field can exceed MAX_CREDITS
  if ((1 << COUNT_W) - 1 > MAX_CREDITS) begin : g_range
    count_in_range :
    assert property (crd_count <= COUNT_W'(MAX_CREDITS))
    else $error("crd_count %0d above MAX_CREDITS %0d", crd_count, MAX_CREDITS);
  end

  return_below_max :
  assert property (crd_return && !crd_consume && !crd_init |-> crd_count < COUNT_W'(MAX_CREDITS))
  else $error("crd_return with crd_count already at MAX_CREDITS");

  count_follows_events :
  assert property (1'b1 |=> crd_count == $past(expected_count))
  else $error("crd_count did not follow returns and sends");

  controls_known :
  assert property (!$isunknown({crd_init, crd_return, crd_consume}))
  else $error("credit controls unknown");

endmodule
