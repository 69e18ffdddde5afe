// Credit return, receiver side

module slv_credit_rx #(
    parameter int unsigned CREDITS = 8,
    parameter int unsigned FREE_W  = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              crd_init,
    input  logic [FREE_W-1:0] crd_free_count,
    output logic              crd_return
);

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned PENDING_W = (CREDIT_W > FREE_W) ? CREDIT_W : FREE_W;

  logic [PENDING_W-1:0] pending_count_q;
  logic [PENDING_W-1:0] pending_sum;
  logic [PENDING_W-1:0] pending_next;
  logic pending_enable;

  // Return one credit a cycle while any is owed
  assign crd_return  = (pending_count_q != '0) && !crd_init;

  // Add frees and remove the returned credit
  assign pending_sum = pending_count_q + PENDING_W'(crd_free_count) - PENDING_W'(crd_return);

  // Reload the whole count during initialisation, because the sender restarts from zero
  always_comb begin
    if (crd_init) begin
      pending_next = PENDING_W'(CREDITS);
    end else begin
      pending_next = pending_sum;
    end
  end

  assign pending_enable = crd_init || crd_return || (crd_free_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= PENDING_W'(CREDITS);
    end else if (pending_enable) begin
      pending_count_q <= pending_next;
    end
  end

endmodule
