// Tracker write data moves and slot releases

module slv_trk_move
  import slv_pkg::*;
#(
    parameter int unsigned ENTRIES = 128
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input logic      [ENTRIES-1:0]                 entry_move_pending,
    input rwd_move_t [ENTRIES-1:0]                 entry_move,
    input logic      [ENTRIES-1:0]                 entry_release_pending,
    input logic      [ENTRIES-1:0][SLOT_IDX_W-1:0] entry_slot,

    // Requests from the allocate stage
    input  logic                       alloc_move_valid,
    input  rwd_move_t                  alloc_move,
    output logic                       alloc_move_taken,
    input  logic                       alloc_release_valid,
    input  logic      [SLOT_IDX_W-1:0] alloc_release_slot,
    output logic                       alloc_release_taken,

    output logic [ENTRIES-1:0] move_clear,
    output logic [ENTRIES-1:0] release_clear,

    output logic                       trk_hport_move_valid,
    output rwd_move_t                  trk_hport_move,
    output logic                       trk_dbuf_release_valid,
    output logic      [SLOT_IDX_W-1:0] trk_dbuf_release_slot
);

  localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  // Pick a waiting move, or send a new one at once when none waits
  logic move_pick_valid_p;
  logic [LOCAL_W-1:0] move_pick_p;
  logic move_valid_o;
  rwd_move_t move_o;

  slv_rr_arb #(
      .N(ENTRIES)
  ) u_move_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (entry_move_pending),
      .arb_advance    (1'b1),
      .arb_grant      (move_clear),
      .arb_grant_idx  (move_pick_p),
      .arb_grant_valid(move_pick_valid_p)
  );

  assign alloc_move_taken = alloc_move_valid && !move_pick_valid_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid_o <= 1'b0;
    end else begin
      move_valid_o <= move_pick_valid_p || alloc_move_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (move_pick_valid_p) begin
      move_o <= entry_move[move_pick_p];
    end else if (alloc_move_valid) begin
      move_o <= alloc_move;
    end
  end

  assign trk_hport_move_valid = move_valid_o;
  assign trk_hport_move = move_o;

  // Release refused requests' slots the same way
  // A release follows its allocation by at least a cycle, so that the data buffer never sees an
  // allocation and a release of one slot together.
  logic release_pick_valid_p;
  logic [LOCAL_W-1:0] release_pick_p;
  logic release_valid_o;
  logic [SLOT_IDX_W-1:0] release_slot_o;

  slv_rr_arb #(
      .N(ENTRIES)
  ) u_release_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (entry_release_pending),
      .arb_advance    (1'b1),
      .arb_grant      (release_clear),
      .arb_grant_idx  (release_pick_p),
      .arb_grant_valid(release_pick_valid_p)
  );

  assign alloc_release_taken = alloc_release_valid && !release_pick_valid_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_o <= 1'b0;
    end else begin
      release_valid_o <= release_pick_valid_p || alloc_release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (release_pick_valid_p) begin
      release_slot_o <= entry_slot[release_pick_p];
    end else if (alloc_release_valid) begin
      release_slot_o <= alloc_release_slot;
    end
  end

  assign trk_dbuf_release_valid = release_valid_o;
  assign trk_dbuf_release_slot  = release_slot_o;

endmodule
