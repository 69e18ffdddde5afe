// Credit count, sender side

module slv_credit_tx #(
    parameter int unsigned MAX_CREDITS = 8,
    localparam int unsigned COUNT_W = $clog2(MAX_CREDITS + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               crd_init,
    input  logic               crd_return,
    input  logic               crd_consume,
    output logic               crd_available,
    output logic [COUNT_W-1:0] crd_count
);

  logic [COUNT_W-1:0] credit_count_q;
  logic count_enable;

  // Update on a return or a send, not both
  assign count_enable = crd_init || (crd_return != crd_consume);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
    end else if (count_enable) begin
      if (crd_init) begin
        credit_count_q <= '0;
      end else if (crd_return) begin
        credit_count_q <= credit_count_q + 1'b1;
      end else begin
        credit_count_q <= credit_count_q - 1'b1;
      end
    end
  end

  assign crd_available = (credit_count_q != '0);
  assign crd_count = credit_count_q;

endmodule
