// FIFO checker

module slv_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2,
    parameter bit IN_HOLD = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // in_data is checked only when IN_HOLD is set.
    input logic [  WIDTH-1:0] in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] fifo_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic push;
  logic pop;
  logic [COUNT_W-1:0] expected_count;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign expected_count = fifo_count + COUNT_W'(push) - COUNT_W'(pop);

  // Check occupancy where the count field can exceed DEPTH
  if ((1 << COUNT_W) - 1 > DEPTH) begin : g_range
    count_in_range :
    assert property (fifo_count <= COUNT_W'(DEPTH))
    else $error("fifo_count %0d above DEPTH %0d", fifo_count, DEPTH);
  end

  ready_when_not_full :
  assert property (in_ready == (fifo_count != COUNT_W'(DEPTH)))
  else $error("in_ready disagrees with fifo_count %0d", fifo_count);

  valid_when_not_empty :
  assert property (out_valid == (fifo_count != '0))
  else $error("out_valid disagrees with fifo_count %0d", fifo_count);

  count_follows_handshakes :
  assert property (1'b1 |=> fifo_count == $past(expected_count))
  else $error("fifo_count did not follow push and pop");

  // Check the output side
  out_held_until_taken :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("out_valid dropped or out_data changed before out_ready");

  handshake_known :
  assert property (!$isunknown({in_valid, out_ready}))
  else $error("in_valid or out_ready unknown");

  // Check the input side where the sender must hold its offer
  if (IN_HOLD) begin : g_in_hold
    in_held_until_taken :
    assert property (in_valid && !in_ready |=> in_valid && $stable(in_data))
    else $error("in_valid dropped or in_data changed before in_ready");
  end

endmodule
