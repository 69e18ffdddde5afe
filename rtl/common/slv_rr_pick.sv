// Round-robin pick, index only

module slv_rr_pick #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] pick_req,
    input  logic             pick_advance,
    output logic [IDX_W-1:0] pick_idx,
    output logic             pick_valid
);

  localparam int unsigned DOUBLE_IDX_W = $clog2(2 * N);
  localparam int unsigned MASK_W = 1 << IDX_W;

  logic [IDX_W-1:0] last_winner_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Pointer values past N - 1 never occur, so the top of the mask is unused.
  logic [MASK_W-1:0] padded_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [N-1:0] priority_mask;
  logic [2*N-1:0] double_req;
  logic double_valid;
  logic [DOUBLE_IDX_W-1:0] double_idx;
  logic pointer_enable;

  // Mask requests at or below the last winner
  for (genvar bit_index = 0; bit_index <= IDX_W; bit_index++) begin : g_mask
    logic [(1<<bit_index)-1:0] above;

    if (bit_index == 0) begin : g_base
      assign above = 1'b0;
    end else begin : g_step
      localparam int unsigned HALF = 1 << (bit_index - 1);

      assign above[HALF-1:0] = g_mask[bit_index-1].above & {HALF{!last_winner_q[bit_index-1]}};
      assign above[2*HALF-1:HALF] = g_mask[bit_index-1].above |
          {HALF{!last_winner_q[bit_index-1]}};
    end
  end

  assign padded_mask   = g_mask[IDX_W].above;
  assign priority_mask = padded_mask[N-1:0];

  // Pick the lowest set bit of masked then unmasked requests
  assign double_req = {pick_req, pick_req & priority_mask};

  slv_ffs_index #(
      .N(2 * N)
  ) u_ffs (
      .ffs_in   (double_req),
      .ffs_valid(double_valid),
      .ffs_idx  (double_idx)
  );

  assign pick_valid = double_valid;

  // Fold the two halves
  always_comb begin
    if (double_idx >= DOUBLE_IDX_W'(N)) begin
      pick_idx = IDX_W'(double_idx - DOUBLE_IDX_W'(N));
    end else begin
      pick_idx = IDX_W'(double_idx);
    end
  end

  // Move the pointer past the winner
  assign pointer_enable = pick_advance && pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_winner_q <= IDX_W'(N - 1);
    end else if (pointer_enable) begin
      last_winner_q <= pick_idx;
    end
  end

endmodule
