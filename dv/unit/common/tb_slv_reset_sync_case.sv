// Reset synchronizer test case

module tb_slv_reset_sync_case #(
    parameter int unsigned PULSES = 200,
    parameter int unsigned SEED   = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  logic rst_n_in;
  logic rst_n_out;
  int unsigned edges_since_release;

  slv_reset_sync u_dut (
      .clk(clk),
      .rst_n_in(rst_n_in),
      .rst_n_out(rst_n_out)
  );

  // Count edges since the input released
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      edges_since_release <= 0;
    end else if (edges_since_release < 3) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  function automatic void check_output(string when);
    bit expected;
    expected = rst_n_in && (edges_since_release >= 2);
    if (rst_n_out !== expected) begin
      errors++;
      if (errors <= 5) begin
        $display("FAIL: slv_reset_sync %s at %0t: rst_n_out %b, expected %b", when, $time,
                 rst_n_out, expected);
      end
    end
  endfunction

  // Check after every edge
  always @(posedge clk) begin
    #1;
    if (!done) check_output("after edge");
  end

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    rst_n_in = 1'b0;
    #23;
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      // Release a few edges before the next assertion, clear of the edges themselves
      repeat ($urandom_range(5)) @(posedge clk);
      repeat ($urandom_range(8, 2)) #1;
      rst_n_in = 1'b1;
      repeat ($urandom_range(5)) @(posedge clk);
      repeat ($urandom_range(8, 2)) #1;

      // Assert between edges and expect the output low at once
      rst_n_in = 1'b0;
      #1;
      check_output("at assertion");
    end
    rst_n_in = 1'b1;
    repeat (4) @(posedge clk);
    #2;
    check_output("at end");
    $display("slv_reset_sync: %0d pulses, %0d errors", PULSES, errors);
    done = 1'b1;
  end

endmodule
