// Record queue checker

module slv_record_queue_chk #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned SOURCES = 4,
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned DROP_W  = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [SOURCES-1:0] rec_push,
    /* verilator lint_off UNUSEDSIGNAL */  // Record contents are checked by the unit testbenches.
    input logic [SOURCES-1:0][WIDTH-1:0] rec_push_data,
    input logic [WIDTH-1:0] rec_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rec_valid,
    input logic rec_pop,
    input logic [COUNT_W-1:0] rec_count,
    input logic [DROP_W-1:0] rec_dropped
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  int unsigned pushes;
  int unsigned room;
  int unsigned kept;
  int unsigned lost;

  // Work out what the queue must keep
  always_comb begin
    pushes = $countones(rec_push);
    room   = DEPTH - int'(rec_count) + ((rec_valid && rec_pop) ? 1 : 0);
    kept   = (pushes < room) ? pushes : room;
    lost   = pushes - kept;
  end

  count_in_range :
  assert property (rec_count <= COUNT_W'(DEPTH))
  else $error("record queue count %0d above DEPTH %0d", rec_count, DEPTH);

  valid_when_not_empty :
  assert property (rec_valid == (rec_count != '0))
  else $error("rec_valid disagrees with rec_count");

  keeps_while_room :
  assert property (1'b1 |=> int'(rec_count) == $past(
      int'(rec_count) + int'(kept) - ((rec_valid && rec_pop) ? 1 : 0)
  ))
  else $error("record queue did not keep every record that had room");

  counts_losses :
  assert property (1'b1 |=> longint'(rec_dropped) == $past(
      (longint'(rec_dropped) + longint'(lost) >
      longint'({DROP_W{1'b1}})) ? longint'({DROP_W{1'b1}}) : longint'(rec_dropped) + longint'(lost)
  ))
  else $error("record queue loss count wrong");

endmodule
