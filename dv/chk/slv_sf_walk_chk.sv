// Snoop filter flush walker checker

module slv_sf_walk_chk #(
    parameter  int unsigned SETS  = 1024,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Set operations and their reports
    input logic             lookup_walk_grant_s0,
    input logic             walk_flush_s0,
    input logic [SET_W-1:0] walk_set_s0,
    input logic             lookup_walk_more_valid_s3,
    input logic [SET_W-1:0] lookup_walk_more_set_s3,

    // Block flush
    input logic sf_dcm_flush_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Keep the sets that wait for a revisit
  // A report sets its bit from the next cycle, and only a flush grant on the set in a later cycle
  // clears it. The report is written last, so a grant in the report's own cycle does not count.
  logic flush_grant;
  logic [SETS-1:0] pending_q;
  logic pending_any;

  assign flush_grant = lookup_walk_grant_s0 && walk_flush_s0;
  assign pending_any = pending_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      if (flush_grant) begin
        pending_q[walk_set_s0] <= 1'b0;
      end
      if (lookup_walk_more_valid_s3) begin
        pending_q[lookup_walk_more_set_s3] <= 1'b1;
      end
    end
  end

  // Name the lowest waiting set in a failure
  function automatic int first_pending();
    for (int set = 0; set < SETS; set++) begin
      if (pending_q[set]) return set;
    end
    return -1;
  endfunction

  flush_done_after_revisits :
  assert property (sf_dcm_flush_done |-> !pending_any)
  else $error("flush done while set %0d still waits for a revisit", first_pending());

  walk_grant_not_at_report :
  assert property (!(lookup_walk_grant_s0 && lookup_walk_more_valid_s3))
  else $error("walker granted set %0d in the cycle of a report for set %0d", walk_set_s0,
              lookup_walk_more_set_s3);

endmodule

bind slv_sf_walk slv_sf_walk_chk #(.SETS(SETS)) u_slv_sf_walk_chk (.*);
