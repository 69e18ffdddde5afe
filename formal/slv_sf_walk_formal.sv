// Snoop filter walker proof harness

module slv_sf_walk_formal
  import slv_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 2,
    parameter  int unsigned SETS      = 4,
    localparam int unsigned SET_W     = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic clk,

    // Host ports and tracker
    input logic [NUM_HOSTS-1:0] hport_sf_reset_active,
    input logic [NUM_HOSTS-1:0] trk_sf_host_busy,

    // Block flush command
    input logic                   dcm_sf_flush_valid,
    input logic [BLOCK_IDX_W-1:0] dcm_sf_flush_block,

    // Filter pipeline choices
    input logic table_free_s0,
    input logic lookup_take_s0,
    input logic flush_more_s3,
    input logic lookup_walk_block_busy,
    input logic table_walk_block_busy
);

  typedef enum logic [1:0] {
    KIND_LOOKUP = 2'd0,
    KIND_RESET  = 2'd1,
    KIND_FLUSH  = 2'd2
  } kind_e;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Unit under proof
  logic                   walk_init_active;
  logic [      SET_W-1:0] walk_init_set;
  logic                   sf_init_done;
  logic [  NUM_HOSTS-1:0] sf_hport_busy;
  logic                   sf_dcm_flush_done;
  logic                   walk_valid_s0;
  logic                   walk_flush_s0;
  logic [      SET_W-1:0] walk_set_s0;
  logic [  NUM_HOSTS-1:0] walk_hosts_s0;
  logic [BLOCK_IDX_W-1:0] walk_block;
  logic                   lookup_walk_grant_s0;
  logic                   lookup_walk_more_valid_s3;
  logic [      SET_W-1:0] lookup_walk_more_set_s3;
  logic                   lookup_reset_busy;
  logic                   lookup_flush_busy;

  slv_sf_walk #(
      .NUM_HOSTS(NUM_HOSTS),
      .SETS     (SETS)
  ) u_walk (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .walk_init_active         (walk_init_active),
      .walk_init_set            (walk_init_set),
      .sf_init_done             (sf_init_done),
      .hport_sf_reset_active    (hport_sf_reset_active),
      .trk_sf_host_busy         (trk_sf_host_busy),
      .sf_hport_busy            (sf_hport_busy),
      .dcm_sf_flush_valid       (dcm_sf_flush_valid),
      .dcm_sf_flush_block       (dcm_sf_flush_block),
      .sf_dcm_flush_done        (sf_dcm_flush_done),
      .table_free_s0            (table_free_s0),
      .walk_valid_s0            (walk_valid_s0),
      .walk_flush_s0            (walk_flush_s0),
      .walk_set_s0              (walk_set_s0),
      .walk_hosts_s0            (walk_hosts_s0),
      .walk_block               (walk_block),
      .lookup_walk_grant_s0     (lookup_walk_grant_s0),
      .lookup_walk_more_valid_s3(lookup_walk_more_valid_s3),
      .lookup_walk_more_set_s3  (lookup_walk_more_set_s3),
      .lookup_reset_busy        (lookup_reset_busy),
      .lookup_flush_busy        (lookup_flush_busy),
      .lookup_walk_block_busy   (lookup_walk_block_busy),
      .table_walk_block_busy    (table_walk_block_busy)
  );

  // Filter pipeline stages
  logic             valid_s1;
  logic             valid_s2;
  logic             valid_s3;
  kind_e            kind_s0;
  kind_e            kind_s1;
  kind_e            kind_s2;
  kind_e            kind_s3;
  logic [SET_W-1:0] set_s1;
  logic [SET_W-1:0] set_s2;
  logic [SET_W-1:0] set_s3;

  // Share the port with lookups
  // A lookup may take any slot that the port rule leaves open, and the walker gets every other
  // one. The real alternation is one of the schedules explored.
  logic slot_free_s0;
  logic lookup_accept_s0;

  assign slot_free_s0 = !walk_init_active && !valid_s1 && !valid_s3;
  assign lookup_accept_s0 = lookup_take_s0 && slot_free_s0;
  assign lookup_walk_grant_s0 = walk_valid_s0 && slot_free_s0 && !lookup_accept_s0;

  // Move operations from s0 to s3
  assign kind_s0 = lookup_accept_s0 ? KIND_LOOKUP : (walk_flush_s0 ? KIND_FLUSH : KIND_RESET);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= lookup_accept_s0 || lookup_walk_grant_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
    kind_s1 <= kind_s0;
    kind_s2 <= kind_s1;
    kind_s3 <= kind_s2;
    set_s1  <= walk_set_s0;
    set_s2  <= set_s1;
    set_s3  <= set_s2;
  end

  // Report further ways of the block for a flush operation at its decide stage
  assign lookup_walk_more_valid_s3 = valid_s3 && (kind_s3 == KIND_FLUSH) && flush_more_s3;
  assign lookup_walk_more_set_s3 = set_s3;

  assign lookup_flush_busy = (valid_s1 && (kind_s1 == KIND_FLUSH))
      || (valid_s2 && (kind_s2 == KIND_FLUSH)) || (valid_s3 && (kind_s3 == KIND_FLUSH));
  assign lookup_reset_busy = (valid_s1 && (kind_s1 == KIND_RESET))
      || (valid_s2 && (kind_s2 == KIND_RESET)) || (valid_s3 && (kind_s3 == KIND_RESET));

  // Keep the sets that wait for a revisit
  // A report sets its bit from the next cycle, and only a flush grant on the set in a later cycle
  // clears it.
  logic             flush_grant_s0;
  logic [ SETS-1:0] report_hit;
  logic [ SETS-1:0] grant_hit;
  logic [ SETS-1:0] pending_q;
  logic             revisit_seen_q;
  logic             neighbours_seen_q;
  logic             neighbours_pending;

  assign flush_grant_s0 = lookup_walk_grant_s0 && walk_flush_s0;

  always_comb begin
    for (int unsigned set = 0; set < SETS; set++) begin
      report_hit[set] = lookup_walk_more_valid_s3 && (lookup_walk_more_set_s3 == SET_W'(set));
      grant_hit[set]  = flush_grant_s0 && (walk_set_s0 == SET_W'(set));
    end
  end

  assign neighbours_pending = (pending_q & (pending_q >> 1)) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      revisit_seen_q <= 1'b0;
      neighbours_seen_q <= 1'b0;
    end else begin
      pending_q <= report_hit | (pending_q & ~grant_hit);
      if (sf_dcm_flush_done) begin
        revisit_seen_q <= 1'b0;
        neighbours_seen_q <= 1'b0;
      end else begin
        revisit_seen_q <= revisit_seen_q || ((pending_q & grant_hit) != '0);
        neighbours_seen_q <= neighbours_seen_q || neighbours_pending;
      end
    end
  end

  // Finish a flush only once no set waits for a revisit
  always_comb begin
    if (rst_n) begin
      assert (!sf_dcm_flush_done || (pending_q == '0));
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_n) begin
      cover ((pending_q & (pending_q - 1'b1)) != '0);
      cover ((pending_q & (report_hit >> 1)) != '0);
      cover (sf_dcm_flush_done && revisit_seen_q);
      cover (sf_dcm_flush_done && neighbours_seen_q);
      cover (sf_dcm_flush_done && revisit_seen_q && (sf_hport_busy != '0));
    end
  end

endmodule
