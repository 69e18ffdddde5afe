// Index-only pick equivalence harness

module slv_pick_equiv_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         reset_request_n,
    input logic [N-1:0] request,
    input logic         advance
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  // Hold reset for the first cycle, then reset whenever asked
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && reset_request_n;

  // Find first set, both forms
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the index and valid outputs have an index-only counterpart.
  logic [N-1:0] ffs_onehot;
  logic [N-1:0] arb_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ffs_valid;
  logic [IDX_W-1:0] ffs_idx;
  logic index_valid;
  logic [IDX_W-1:0] index_idx;

  slv_ffs #(
      .N(N)
  ) u_ffs (
      .ffs_in    (request),
      .ffs_valid (ffs_valid),
      .ffs_idx   (ffs_idx),
      .ffs_onehot(ffs_onehot)
  );

  slv_ffs_index #(
      .N(N)
  ) u_ffs_index (
      .ffs_in   (request),
      .ffs_valid(index_valid),
      .ffs_idx  (index_idx)
  );

  // Round-robin, both forms, from the same reset and advance
  logic arb_valid;
  logic [IDX_W-1:0] arb_idx;
  logic pick_valid;
  logic [IDX_W-1:0] pick_idx;

  slv_rr_arb #(
      .N(N)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (request),
      .arb_advance    (advance),
      .arb_grant      (arb_grant),
      .arb_grant_idx  (arb_idx),
      .arb_grant_valid(arb_valid)
  );

  slv_rr_pick #(
      .N(N)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .pick_req    (request),
      .pick_advance(advance),
      .pick_idx    (pick_idx),
      .pick_valid  (pick_valid)
  );

  // Compare outputs in every cycle, and the pointers so that induction closes
  always_comb begin
    assert (index_valid == ffs_valid);
    assert (index_idx == ffs_idx);
    assert (pick_valid == arb_valid);
    assert (pick_idx == arb_idx);
    assert (u_pick.last_winner_q == u_arb.last_winner_q);
  end

endmodule
