// Round-robin arbiter test case

module tb_slv_rr_arb_case #(
    parameter int unsigned N = 4,
    parameter int unsigned CYCLES = 4000,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic rst_n;
  logic [N-1:0] arb_req;
  logic arb_advance;
  logic [N-1:0] arb_grant;
  logic [IDX_W-1:0] arb_grant_idx;
  logic arb_grant_valid;

  slv_rr_arb #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(arb_req),
      .arb_advance(arb_advance),
      .arb_grant(arb_grant),
      .arb_grant_idx(arb_grant_idx),
      .arb_grant_valid(arb_grant_valid)
  );

  // Reference pointer, the index of the last winner
  int unsigned model_last;
  int unsigned grants[N];
  int unsigned resets;

  function automatic void check_grant(int unsigned cycle);
    bit expected_valid;
    int unsigned expected_index;
    logic [N-1:0] expected_grant;
    expected_valid = 1'b0;
    expected_index = 0;
    for (int unsigned step = 1; step <= N; step++) begin
      int unsigned candidate;
      candidate = (model_last + step) % N;
      if (!expected_valid && arb_req[candidate]) begin
        expected_valid = 1'b1;
        expected_index = candidate;
      end
    end
    expected_grant = '0;
    if (expected_valid) expected_grant[expected_index] = 1'b1;

    if ((arb_grant_valid !== expected_valid) || (arb_grant !== expected_grant) ||
        (expected_valid && (32'(arb_grant_idx) != expected_index))) begin
      errors++;
      if (errors <= 5) begin
        $display("FAIL: slv_rr_arb N=%0d cycle %0d request %b last %0d gave grant %b index %0d", N,
                 cycle, arb_req, model_last, arb_grant, arb_grant_idx);
      end
    end

    // Move the pointer as the coming edge will
    if (expected_valid && arb_advance) begin
      model_last = expected_index;
      grants[expected_index]++;
    end
  endfunction

  initial begin
    int unsigned reset_cycle;
    int unsigned density;
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    resets = 0;
    density = 50;
    for (int unsigned index = 0; index < N; index++) grants[index] = 0;
    reset_cycle = CYCLES / 2 + $urandom_range(CYCLES / 4);

    // Start in reset
    rst_n = 1'b0;
    arb_req = '0;
    arb_advance = 1'b0;
    model_last = N - 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle != 0) @(negedge clk);

      // Reset in mid-traffic and request in the first cycle after it
      if (cycle == reset_cycle) begin
        rst_n = 1'b0;
        resets++;
        model_last = N - 1;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end

      // Change the request density now and then
      if ((cycle % 128) == 0) density = 20 + 20 * $urandom_range(4);

      for (int unsigned index = 0; index < N; index++) begin
        arb_req[index] = ($urandom_range(99) < density);
      end
      arb_advance = ($urandom_range(3) != 0);
      #1;
      check_grant(cycle);
    end

    @(negedge clk);
    arb_req = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (grants[index] == 0) begin
        errors++;
        $display("FAIL: slv_rr_arb N=%0d requester %0d never won", N, index);
      end
    end
    $display("slv_rr_arb N=%0d: %0d cycles, %0d resets, %0d errors", N, CYCLES, resets, errors);
    done = 1'b1;
  end

endmodule
