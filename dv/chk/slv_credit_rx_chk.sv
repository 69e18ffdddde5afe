// Credit receiver checker

module slv_credit_rx_chk #(
    parameter int unsigned CREDITS = 8,
    parameter int unsigned FREE_W  = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              crd_init,
    input logic [FREE_W-1:0] crd_free_count,
    input logic              crd_return
);

  localparam int unsigned TOTAL_W = 40;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [TOTAL_W-1:0] returned_total_q;
  logic [TOTAL_W-1:0] freed_total_q;
  logic [TOTAL_W-1:0] returned_total;
  logic [TOTAL_W-1:0] freed_total;

  // Count returns and frees since the last initialisation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned_total_q <= '0;
      freed_total_q <= '0;
    end else if (crd_init) begin
      returned_total_q <= '0;
      freed_total_q <= '0;
    end else begin
      returned_total_q <= returned_total_q + TOTAL_W'(crd_return);
      freed_total_q <= freed_total_q + TOTAL_W'(crd_free_count);
    end
  end

  assign returned_total = returned_total_q + TOTAL_W'(crd_return);
  assign freed_total = freed_total_q + TOTAL_W'(crd_free_count);

  // Check the totals
  returns_within_budget :
  assert property (!crd_init |-> returned_total <= TOTAL_W'(CREDITS) + freed_total_q)
  else
    $error(
        "returned %0d credits against %0d plus %0d frees", returned_total, CREDITS, freed_total_q
    );

  frees_after_returns :
  assert property (!crd_init |-> freed_total <= returned_total_q)
  else $error("freed %0d buffers against %0d credits returned", freed_total, returned_total_q);

  // Check the initialisation
  silent_during_init :
  assert property (crd_init |-> !crd_return)
  else $error("crd_return during crd_init");

  controls_known :
  assert property (!$isunknown({crd_init, crd_free_count}))
  else $error("credit controls unknown");

endmodule
