// Memory port read side

module slv_mport_read
  import slv_pkg::*;
#(
    parameter int unsigned R_SKID_DEPTH = 3
) (
    input logic clk,
    input logic rst_n,

    // AXI4 R
    input  logic   mem_mport_r_valid,
    output logic   mport_mem_r_ready,
    input  axi_r_t mem_mport_r,

    // Slot writes
    output logic        mport_dbuf_wr_valid,
    output dbuf_write_t mport_dbuf_wr,
    input  logic        dbuf_mport_wr_ready,

    // RAS write response, which takes the done pulse first
    input logic b_ras_fire_k,

    // Completions
    output logic      mport_trk_rd_done_valid,
    output mem_done_t mport_trk_rd_done,
    output logic      ras_read_done_k,
    output logic      ras_read_error_k
);

  localparam int unsigned R_SKID_COUNT_W = $clog2(R_SKID_DEPTH + 1);

  typedef struct packed {
    logic                  ras;
    logic [TRK_IDX_W-1:0]  entry;
    logic [SLOT_IDX_W-1:0] slot;
  } mem_id_t;

  typedef struct packed {
    mem_id_t           id;
    logic              beat;
    logic              poison;
    logic              line_poison;
    logic              line_fault;
    logic [BEAT_W-1:0] data;
  } r_beat_t;

  logic                           r_fire_r;
  r_beat_t                        r_beat_r;
  mem_id_t                        r_id_r;
  logic                           r_poison_r;
  logic                           r_fault_r;
  logic                           r_line_poison_q;
  logic                           r_line_fault_q;
  logic                           r_skid_valid_k;
  r_beat_t                        r_skid_head_k;
  logic                           r_skid_pop_k;
  /* verilator lint_off UNUSEDSIGNAL */  // Fullness is read from mport_mem_r_ready.
  logic      [R_SKID_COUNT_W-1:0] r_skid_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           rd_done_valid_d;
  mem_done_t                      rd_done_d;

  // Take R beats into the skid
  assign r_id_r               = mem_id_t'(mem_mport_r.id);
  assign r_fire_r             = mem_mport_r_valid && mport_mem_r_ready;
  assign r_poison_r           = mem_mport_r.resp[1];
  assign r_fault_r            = (mem_mport_r.resp != AXI_RESP_OKAY);

  assign r_beat_r.id          = r_id_r;
  assign r_beat_r.beat        = mem_mport_r.last;
  assign r_beat_r.poison      = r_poison_r;
  assign r_beat_r.line_poison = r_poison_r || (mem_mport_r.last && r_line_poison_q);
  assign r_beat_r.line_fault  = r_fault_r || (mem_mport_r.last && r_line_fault_q);
  assign r_beat_r.data        = mem_mport_r.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_line_poison_q <= 1'b0;
      r_line_fault_q  <= 1'b0;
    end else if (r_fire_r) begin
      r_line_poison_q <= !mem_mport_r.last && r_poison_r;
      r_line_fault_q  <= !mem_mport_r.last && r_fault_r;
    end
  end

  slv_fifo #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(R_SKID_DEPTH)
  ) u_r_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mem_mport_r_valid),
      .in_ready  (mport_mem_r_ready),
      .in_data   (r_beat_r),
      .out_valid (r_skid_valid_k),
      .out_ready (r_skid_pop_k),
      .out_data  (r_skid_head_k),
      .fifo_count(r_skid_count)
  );

  // Write host lines to their slot and drop scrub data
  assign mport_dbuf_wr_valid = r_skid_valid_k && !r_skid_head_k.id.ras;
  assign mport_dbuf_wr.slot = r_skid_head_k.id.slot;
  assign mport_dbuf_wr.beat = r_skid_head_k.beat;
  assign mport_dbuf_wr.poison = r_skid_head_k.poison;
  assign mport_dbuf_wr.data = r_skid_head_k.data;

  // Let a RAS write response take the done pulse first, because the skid can wait a cycle
  assign r_skid_pop_k = r_skid_valid_k &&
      (r_skid_head_k.id.ras ? !b_ras_fire_k : dbuf_mport_wr_ready);

  // Register read completions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_valid_d <= 1'b0;
      rd_done_d       <= '0;
    end else begin
      rd_done_valid_d <= r_skid_pop_k && !r_skid_head_k.id.ras && r_skid_head_k.beat;
      if (r_skid_pop_k && !r_skid_head_k.id.ras && r_skid_head_k.beat) begin
        rd_done_d.entry <= r_skid_head_k.id.entry;
        rd_done_d.error <= r_skid_head_k.line_poison;
      end
    end
  end

  assign mport_trk_rd_done_valid = rd_done_valid_d;
  assign mport_trk_rd_done       = rd_done_d;

  // Finish scrub reads at their last beat
  assign ras_read_done_k         = r_skid_pop_k && r_skid_head_k.id.ras && r_skid_head_k.beat;
  assign ras_read_error_k        = r_skid_head_k.line_fault;

endmodule
