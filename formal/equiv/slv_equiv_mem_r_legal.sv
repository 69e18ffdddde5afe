// Memory R beat order monitor

module slv_equiv_mem_r_legal
  import slv_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   r_valid,
    input  logic   r_ready,
    input  axi_r_t r,
    output logic   legal
);

  logic                transfer;
  logic                broken;
  logic                second_q;
  logic [AXI_ID_W-1:0] burst_id_q;
  logic                broken_q = 1'b0;

  // Check each beat against the open burst
  assign transfer = r_valid && r_ready;
  assign broken   = transfer && (second_q ? !r.last || r.id != burst_id_q : r.last);
  assign legal    = !broken && !broken_q;

  // Track the open burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (transfer) begin
      second_q <= !r.last;
    end
  end

  always_ff @(posedge clk) begin
    if (transfer && !r.last) begin
      burst_id_q <= r.id;
    end
  end

  // Hold a broken rule through later resets, because storage without reset keeps what the
  // illegal beat wrote. The initial value keeps Yosys from folding this set-only register to
  // one before the flow sets every register to start at zero.
  always_ff @(posedge clk) begin
    if (broken) begin
      broken_q <= 1'b1;
    end
  end

endmodule
