// Tracker checker

module slv_trk_chk
  import slv_pkg::*;
#(
    parameter int unsigned PIPE = 0,
    parameter int unsigned ENTRIES = 128,
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_MPORTS = 4,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned LANES = 2 * NUM_MPORTS,
    localparam int unsigned LANE_SUM_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports of the tracker
    input logic                       dec_trk_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that order requests are checked here.
    input trk_req_t                   dec_trk_req,
    input logic                       dbuf_trk_slot_valid,
    input logic      [NUM_MPORTS-1:0] trk_mport_valid,
    input mem_req_t                   trk_mport_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_MPORTS-1:0] mport_trk_ready,
    input logic      [NUM_MPORTS-1:0] mport_trk_rd_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_rd_done,
    input logic      [NUM_MPORTS-1:0] mport_trk_wr_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_wr_done,
    input logic      [ NUM_HOSTS-1:0] trk_hport_ndr_valid,
    input logic      [ NUM_HOSTS-1:0] hport_trk_ndr_take,

    // Entry table
    input logic [ENTRIES-1:0][           1:0] entry_state_q,
    input logic [ENTRIES-1:0][   LOCAL_W-1:0] entry_count_q,
    input logic [ENTRIES-1:0]                 entry_woken_q,
    input logic [ENTRIES-1:0]                 entry_wrback,
    input logic [ENTRIES-1:0]                 entry_write,
    input logic [ENTRIES-1:0]                 entry_wait,
    input logic [ENTRIES-1:0][LANE_SUM_W-1:0] entry_wake_sum,
    input logic [ENTRIES-1:0]                 wrback_hold,
    input logic [ENTRIES-1:0]                 build_set,
    input logic [ENTRIES-1:0]                 alloc_set,
    input logic [ENTRIES-1:0]                 issue_set,
    input logic [ENTRIES-1:0]                 take_free,
    input logic                               alloc_found,
    input logic [LOCAL_W-1:0]                 alloc_index,
    input logic                               fresh_issue,
    input logic                               request_blocked
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_WAIT = 2'd1;
  localparam logic [1:0] STATE_ISSUED = 2'd2;
  localparam logic [1:0] STATE_NDR = 2'd3;

  // Decode completions of this pipeline
  logic [ENTRIES-1:0] read_hit;
  logic [ENTRIES-1:0] write_hit;
  logic [ENTRIES-1:0] lane_collision;

  always_comb begin
    read_hit = '0;
    write_hit = '0;
    lane_collision = '0;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_rd_done_valid[port] &&
          (mport_trk_rd_done[port].entry[TRK_IDX_W-1] == PIPE[0])) begin
        if (read_hit[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] ||
            write_hit[mport_trk_rd_done[port].entry[LOCAL_W-1:0]]) begin
          lane_collision[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] = 1'b1;
        end
        read_hit[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_wr_done_valid[port] &&
          (mport_trk_wr_done[port].entry[TRK_IDX_W-1] == PIPE[0])) begin
        if (read_hit[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] ||
            write_hit[mport_trk_wr_done[port].entry[LOCAL_W-1:0]]) begin
          lane_collision[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] = 1'b1;
        end
        write_hit[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end
  end

  // Allocate only free entries
  alloc_entry_free :
  assert property (dec_trk_valid |-> alloc_found && (entry_state_q[alloc_index] == STATE_FREE))
  else $error("entry %0d allocated while in use", alloc_index);

  alloc_with_slot :
  assert property (dec_trk_valid |-> dbuf_trk_slot_valid)
  else $error("request allocated without a slot offer");

  // Free only valid entries
  logic [ENTRIES-1:0] issued_read;
  logic [ENTRIES-1:0] issued_write;
  logic [ENTRIES-1:0] ndr_entry;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      issued_read[entry] = (entry_state_q[entry] == STATE_ISSUED) && !entry_write[entry];
      issued_write[entry] = (entry_state_q[entry] == STATE_ISSUED) && entry_write[entry];
      ndr_entry[entry] = (entry_state_q[entry] == STATE_NDR);
    end
  end

  read_done_issued :
  assert property ((read_hit & ~issued_read) == '0)
  else $error("read completion for entries %h not issued reads", read_hit & ~issued_read);

  write_done_issued :
  assert property ((write_hit & ~issued_write) == '0)
  else $error("write completion for entries %h not issued writes", write_hit & ~issued_write);

  take_frees_ndr :
  assert property ((take_free & ~ndr_entry) == '0)
  else $error("take frees entries %h without a pending NDR", take_free & ~ndr_entry);

  take_offered :
  assert property ((hport_trk_ndr_take & ~trk_hport_ndr_valid) == '0)
  else
    $error(
        "NDR taken from hosts %b with nothing offered", hport_trk_ndr_take & ~trk_hport_ndr_valid
    );

  // Wake each entry exactly once
  one_completion_per_entry :
  assert property (lane_collision == '0)
  else $error("two completions for entries %h in one cycle", lane_collision);

  wake_once :
  assert property (((read_hit | write_hit) & entry_woken_q) == '0)
  else $error("second wake broadcast from entries %h", (read_hit | write_hit) & entry_woken_q);

  free_after_wake :
  assert property ((take_free & ~entry_woken_q) == '0)
  else $error("entries %h freed before their wake broadcast", take_free & ~entry_woken_q);

  // Keep the counts from wrapping
  logic [ENTRIES-1:0] count_underflow;
  logic [ENTRIES-1:0] count_overflow;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      count_underflow[entry] = entry_wait[entry] && !entry_wrback[entry] &&
          !alloc_set[entry] && !build_set[entry] &&
          (32'(entry_wake_sum[entry]) > 32'(entry_count_q[entry]) + 32'(wrback_hold[entry]));
      count_overflow[entry] = wrback_hold[entry] && !alloc_set[entry] && !build_set[entry] &&
          (32'(entry_count_q[entry]) == ENTRIES - 1);
    end
  end

  count_no_underflow :
  assert property (count_underflow == '0)
  else $error("blocker count underflow in entries %h", count_underflow);

  count_no_overflow :
  assert property (count_overflow == '0)
  else $error("blocker count overflow in entries %h", count_overflow);

  // Issue only unblocked entries
  logic [ENTRIES-1:0] issue_blocked;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      issue_blocked[entry] = issue_set[entry] &&
          ((entry_state_q[entry] != STATE_WAIT) || (entry_count_q[entry] != '0));
    end
  end

  release_unblocked :
  assert property (issue_blocked == '0)
  else $error("blocked entries %h released", issue_blocked);

  bypass_unblocked :
  assert property (fresh_issue |-> dec_trk_valid && !request_blocked)
  else $error("blocked request bypassed to a memory port");

  mport_valid_onehot :
  assert property ($onehot0(trk_mport_valid))
  else $error("trk_mport_valid %b not one-hot", trk_mport_valid);

  // Shadow allocation order and completion
  logic [63:0] alloc_sequence_q;
  logic [ENTRIES-1:0][63:0] entry_sequence_q;
  logic [ENTRIES-1:0] shadow_valid_q;
  logic [ENTRIES-1:0] shadow_ok_q;
  logic [ENTRIES-1:0] shadow_wrback_q;
  logic [ENTRIES-1:0] shadow_handed_q;
  logic [ENTRIES-1:0] shadow_woken_q;
  logic [ENTRIES-1:0][LINE_HASH_W:0] shadow_key_q;
  logic issue_fire;
  logic [LOCAL_W-1:0] issue_entry;

  assign issue_fire  = (trk_mport_valid & mport_trk_ready) != '0;
  assign issue_entry = trk_mport_req.entry[LOCAL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_sequence_q <= '0;
      shadow_valid_q   <= '0;
      shadow_handed_q  <= '0;
      shadow_woken_q   <= '0;
    end else begin
      shadow_woken_q <= shadow_woken_q | read_hit | write_hit;
      shadow_valid_q <= shadow_valid_q & ~read_hit & ~take_free;
      if (issue_fire) begin
        shadow_handed_q[issue_entry] <= 1'b1;
      end
      if (dec_trk_valid) begin
        alloc_sequence_q <= alloc_sequence_q + 1'b1;
        entry_sequence_q[alloc_index] <= alloc_sequence_q;
        shadow_valid_q[alloc_index] <= 1'b1;
        shadow_ok_q[alloc_index] <= (dec_trk_req.status == STATUS_OK);
        shadow_wrback_q[alloc_index] <= (dec_trk_req.op == OP_WRBACK);
        shadow_handed_q[alloc_index] <= 1'b0;
        shadow_woken_q[alloc_index] <= (dec_trk_req.status != STATUS_OK);
        shadow_key_q[alloc_index] <= {dec_trk_req.coherent, dec_trk_req.line_hash};
      end
    end
  end

  // Compare the issuing entry with every older entry of its line hash and class
  logic [ENTRIES-1:0] older_unhanded;
  logic [ENTRIES-1:0] older_unwoken;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      older_unhanded[entry] = 1'b0;
      older_unwoken[entry]  = 1'b0;
      if (issue_fire && shadow_valid_q[entry] && shadow_ok_q[entry] &&
          (LOCAL_W'(entry) != issue_entry) &&
          (shadow_key_q[entry] == shadow_key_q[issue_entry]) &&
          (entry_sequence_q[entry] < entry_sequence_q[issue_entry]) &&
          !shadow_wrback_q[issue_entry]) begin
        older_unhanded[entry] = !shadow_handed_q[entry];
        older_unwoken[entry]  = !shadow_woken_q[entry];
      end
    end
  end

  issue_in_order :
  assert property (older_unhanded == '0)
  else $error("entry %0d issued ahead of older entries %h", issue_entry, older_unhanded);

  issue_after_wake :
  assert property (older_unwoken == '0)
  else $error("entry %0d issued before older entries %h woke", issue_entry, older_unwoken);

  issue_once :
  assert property (issue_fire |-> shadow_valid_q[issue_entry] && shadow_ok_q[issue_entry] &&
                   !shadow_handed_q[issue_entry])
  else $error("entry %0d issued twice or without a request", issue_entry);

endmodule
