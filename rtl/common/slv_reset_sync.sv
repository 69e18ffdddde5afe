// Reset synchronizer

module slv_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [1:0] sync_q;

  // Assert at once and release two edges later
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[1];

endmodule
