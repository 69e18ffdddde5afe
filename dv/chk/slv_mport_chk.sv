// Memory port checker

module slv_mport_chk
  import slv_pkg::*;
#(
    parameter  int unsigned PORT          = 0,
    parameter  int unsigned NUM_PIPES     = 2,
    parameter  int unsigned QUEUE_DEPTH   = 4,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Input queues
    input logic [NUM_PIPES-1:0]                    trk_mport_valid,
    input logic [NUM_PIPES-1:0]                    mport_trk_ready,
    input logic [NUM_PIPES-1:0][QUEUE_COUNT_W-1:0] queue_count,

    // AXI4 master
    input logic    mport_mem_aw_valid,
    input logic    mem_mport_aw_ready,
    input axi_ax_t mport_mem_aw,
    input logic    mport_mem_w_valid,
    input logic    mem_mport_w_ready,
    input axi_w_t  mport_mem_w,
    input logic    mport_mem_ar_valid,
    input logic    mem_mport_ar_ready,
    input axi_ax_t mport_mem_ar,
    input logic    mem_mport_r_valid,
    input logic    mport_mem_r_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the ID and last of R are checked.
    input axi_r_t  mem_mport_r,
    /* verilator lint_on UNUSEDSIGNAL */

    // Data buffer reads in flight
    input logic fetch_inflight_q,
    input logic fetch_zero_q,
    input logic dbuf_mport_rdata_valid
);

  logic w_beat_q;
  logic r_open_q;
  logic [AXI_ID_W-1:0] r_open_id_q;

  // Check AW
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_aw_valid && !mem_mport_aw_ready |=> mport_mem_aw_valid && $stable(
      mport_mem_aw
  ))
  else $error("port %0d AW dropped or changed before AWREADY", PORT);

  aw_line_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_aw_valid |-> (mport_mem_aw.len == AXI_LEN_LINE) &&
      (mport_mem_aw.size == AXI_SIZE_32B) && (mport_mem_aw.burst == AXI_BURST_INCR) &&
      (mport_mem_aw.addr[LINE_SHIFT-1:0] == '0))
  else $error("port %0d AW is not one aligned line", PORT);

  // Check AR
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_ar_valid && !mem_mport_ar_ready |=> mport_mem_ar_valid && $stable(
      mport_mem_ar
  ))
  else $error("port %0d AR dropped or changed before ARREADY", PORT);

  ar_line_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_ar_valid |-> (mport_mem_ar.len == AXI_LEN_LINE) &&
      (mport_mem_ar.size == AXI_SIZE_32B) && (mport_mem_ar.burst == AXI_BURST_INCR) &&
      (mport_mem_ar.addr[LINE_SHIFT-1:0] == '0))
  else $error("port %0d AR is not one aligned line", PORT);

  // Check W, two beats a burst with last on the second
  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_w_valid && !mem_mport_w_ready |=> mport_mem_w_valid && $stable(
      mport_mem_w
  ))
  else $error("port %0d W dropped or changed before WREADY", PORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (mport_mem_w_valid && mem_mport_w_ready) begin
      w_beat_q <= !w_beat_q;
    end
  end

  w_last_on_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      mport_mem_w_valid |-> (mport_mem_w.last == w_beat_q) && (mport_mem_w.strb == '1))
  else $error("port %0d W beat %0d has last %0b", PORT, w_beat_q, mport_mem_w.last);

  // Check the memory model keeps a burst's R beats together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open_q    <= 1'b0;
      r_open_id_q <= '0;
    end else if (mem_mport_r_valid && mport_mem_r_ready) begin
      r_open_q    <= !mem_mport_r.last;
      r_open_id_q <= mem_mport_r.id;
    end
  end

  r_beats_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_mport_r_valid && r_open_q |-> mem_mport_r.last && (mem_mport_r.id == r_open_id_q))
  else $error("port %0d R beat of id %0h splits burst %0h", PORT, mem_mport_r.id, r_open_id_q);

  // Check the buffer returns every fetched beat
  rdata_follows_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_mport_rdata_valid == (fetch_inflight_q && !fetch_zero_q))
  else $error("port %0d buffer read data out of step with fetches", PORT);

  // Check the input queues
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_queue
    queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count[pipe]) <= QUEUE_DEPTH)
    else $error("port %0d pipe %0d queue holds %0d", PORT, pipe, queue_count[pipe]);

    full_refuses :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(queue_count[pipe]) == QUEUE_DEPTH) |-> !mport_trk_ready[pipe])
    else $error("port %0d pipe %0d queue ready while full", PORT, pipe);
  end

  // Record that a pipeline offered while the queue was full
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_cover
    queue_full_offer :
    cover property (@(posedge clk) disable iff (!rst_n)
        trk_mport_valid[pipe] && !mport_trk_ready[pipe]);
  end

endmodule
