// Round-robin arbiter

module slv_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] arb_req,
    input  logic             arb_advance,
    output logic [    N-1:0] arb_grant,
    output logic [IDX_W-1:0] arb_grant_idx,
    output logic             arb_grant_valid
);

  localparam int unsigned DOUBLE_IDX_W = $clog2(2 * N);

  logic [IDX_W-1:0] last_winner_q;
  logic [N-1:0] priority_mask;
  logic [2*N-1:0] double_req;
  logic double_valid;
  logic [DOUBLE_IDX_W-1:0] double_idx;
  logic [2*N-1:0] double_onehot;
  logic pointer_enable;

  // Mask requests at or below the last winner
  always_comb begin
    for (int unsigned req_index = 0; req_index < N; req_index++) begin
      priority_mask[req_index] = (IDX_W'(req_index) > last_winner_q);
    end
  end

  // Pick the lowest set bit of masked then unmasked requests
  assign double_req = {arb_req, arb_req & priority_mask};

  slv_ffs #(
      .N(2 * N)
  ) u_ffs (
      .ffs_in(double_req),
      .ffs_valid(double_valid),
      .ffs_idx(double_idx),
      .ffs_onehot(double_onehot)
  );

  // Fold the two halves
  assign arb_grant = double_onehot[N-1:0] | double_onehot[2*N-1:N];
  assign arb_grant_valid = double_valid;

  always_comb begin
    if (double_idx >= DOUBLE_IDX_W'(N)) begin
      arb_grant_idx = IDX_W'(double_idx - DOUBLE_IDX_W'(N));
    end else begin
      arb_grant_idx = IDX_W'(double_idx);
    end
  end

  // Move the pointer past the winner
  assign pointer_enable = arb_advance && arb_grant_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_winner_q <= IDX_W'(N - 1);
    end else if (pointer_enable) begin
      last_winner_q <= arb_grant_idx;
    end
  end

endmodule
