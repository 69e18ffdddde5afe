// Find-first-set test case

module tb_slv_ffs_case #(
    parameter int unsigned N = 8,
    parameter int unsigned VECTORS = 3000,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] ffs_in;
  logic ffs_valid;
  logic [IDX_W-1:0] ffs_idx;
  logic [N-1:0] ffs_onehot;

  slv_ffs #(
      .N(N)
  ) u_dut (
      .ffs_in(ffs_in),
      .ffs_valid(ffs_valid),
      .ffs_idx(ffs_idx),
      .ffs_onehot(ffs_onehot)
  );

  // Draw a vector that is empty, sparse or dense
  function automatic logic [N-1:0] random_vector();
    logic [N-1:0] vector;
    vector = '0;
    case ($urandom_range(
        3
    ))
      0: vector = '0;
      1: vector[$urandom_range(N-1)] = 1'b1;
      2: begin
        vector[$urandom_range(N-1)] = 1'b1;
        vector[$urandom_range(N-1)] = 1'b1;
      end
      default: begin
        for (int unsigned bit_index = 0; bit_index < N; bit_index++) begin
          vector[bit_index] = ($urandom_range(3) == 0);
        end
      end
    endcase
    return vector;
  endfunction

  initial begin
    bit expected_valid;
    int unsigned expected_index;
    logic [N-1:0] expected_onehot;
    void'($urandom(SEED));
    done   = 1'b0;
    errors = 0;
    ffs_in = '0;

    for (int unsigned vector_index = 0; vector_index < VECTORS; vector_index++) begin
      @(negedge clk);
      ffs_in = random_vector();
      #1;

      // Search from bit 0 for the model
      expected_valid = 1'b0;
      expected_index = 0;
      for (int bit_index = N - 1; bit_index >= 0; bit_index--) begin
        if (ffs_in[bit_index]) begin
          expected_valid = 1'b1;
          expected_index = bit_index;
        end
      end
      expected_onehot = '0;
      if (expected_valid) expected_onehot[expected_index] = 1'b1;

      if ((ffs_valid !== expected_valid) || (ffs_onehot !== expected_onehot) ||
          (expected_valid && (32'(ffs_idx) != expected_index))) begin
        errors++;
        if (errors <= 5) begin
          $display("FAIL: slv_ffs N=%0d input %b gave valid %b index %0d onehot %b", N, ffs_in,
                   ffs_valid, ffs_idx, ffs_onehot);
        end
      end
    end

    $display("slv_ffs N=%0d: %0d vectors, %0d errors", N, VECTORS, errors);
    done = 1'b1;
  end

endmodule
