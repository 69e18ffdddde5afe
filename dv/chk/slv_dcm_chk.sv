// Dynamic-capacity manager checker

module slv_dcm_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                               dcm_qos_hold,
    input logic        [  NUM_PIPES-1:0]      dec_dcm_bt_ren,
    input logic                               cmd_access_t1,
    input logic                               table_read_t1,
    input logic                               table_write_t1,
    input logic                               write_unsanitized_t1,
    input logic                               read_unsanitized_t2,
    input logic                               dcm_dec_generation,
    input logic        [  NUM_PIPES-1:0][1:0] dec_dcm_gen_busy,
    input logic        [  NUM_PIPES-1:0][1:0] trk_dcm_gen_busy,
    input logic                               csr_dcm_cmd_valid,
    input cmd_opcode_e                        csr_dcm_cmd_opcode,
    input logic        [BLOCK_IDX_W-1:0]      csr_dcm_cmd_block,
    input logic                               dcm_csr_cmd_ready,
    input logic                               dcm_csr_event_valid,
    input event_code_e                        dcm_csr_event_code,
    input logic        [BLOCK_IDX_W-1:0]      dcm_csr_event_block,
    input logic                               dcm_csr_busy,
    input logic                               dcm_ras_sanitize_valid,
    input logic                               ras_dcm_sanitize_ready,
    input logic                               ras_dcm_sanitize_done,
    input logic                               dcm_sf_flush_valid,
    input logic                               sf_dcm_flush_done,
    input logic                               dcm_init_done
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic command_open_q;
  logic [BLOCK_IDX_W-1:0] command_block_q;
  logic sanitize_open_q;
  logic accept;
  logic new_generation_busy;
  logic interleave_q;
  logic interleave_read_t2;
  logic group_marked_q;
  logic group_marked;
  logic group_write;

  assign accept = csr_dcm_cmd_valid && dcm_csr_cmd_ready;

  // Track the command and sanitize in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_open_q <= 1'b0;
    end else if (accept) begin
      command_open_q <= 1'b1;
    end else if (dcm_csr_event_valid) begin
      command_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_block_q <= '0;
    end else if (accept) begin
      command_block_q <= csr_dcm_cmd_block;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sanitize_open_q <= 1'b0;
    end else if (dcm_ras_sanitize_valid && ras_dcm_sanitize_ready) begin
      sanitize_open_q <= 1'b1;
    end else if (ras_dcm_sanitize_done) begin
      sanitize_open_q <= 1'b0;
    end
  end

  // Collect the unsanitized bits that an interleave reads from its group
  // Every table access of the manager during SET_INTERLEAVE belongs to the group walk, so the
  // opcode taken at acceptance and the access strobes are enough to tell reads from writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interleave_q <= 1'b0;
    end else if (accept) begin
      interleave_q <= (csr_dcm_cmd_opcode == CMD_SET_INTERLEAVE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interleave_read_t2 <= 1'b0;
    end else begin
      interleave_read_t2 <= interleave_q && cmd_access_t1 && table_read_t1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_marked_q <= 1'b0;
    end else if (accept) begin
      group_marked_q <= 1'b0;
    end else if (interleave_read_t2 && read_unsanitized_t2) begin
      group_marked_q <= 1'b1;
    end
  end

  assign group_marked = group_marked_q || (interleave_read_t2 && read_unsanitized_t2);
  assign group_write  = interleave_q && cmd_access_t1 && table_write_t1;

  always_comb begin
    new_generation_busy = 1'b0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      new_generation_busy |= dec_dcm_gen_busy[pipe][dcm_dec_generation];
      new_generation_busy |= trk_dcm_gen_busy[pipe][dcm_dec_generation];
    end
  end

  // Check table borrowing
  access_after_hold :
  assert property ((table_read_t1 || table_write_t1) |-> $past(dcm_qos_hold))
  else $error("block table accessed without a hold in the cycle before");

  access_without_decode :
  assert property ((table_read_t1 || table_write_t1) |-> (dec_dcm_bt_ren == '0))
  else $error("block table accessed in the same cycle as a decode read");

  one_access :
  assert property (!(table_read_t1 && table_write_t1))
  else $error("read and write of the block table in one cycle");

  // Check the command sequence
  // The result event is registered, so it is valid in the first idle cycle. The next command
  // can be taken in that cycle but not earlier.
  one_command :
  assert property (accept && command_open_q |-> dcm_csr_event_valid)
  else $error("command accepted while another is in progress");

  event_names_command :
  assert property (dcm_csr_event_valid |-> (dcm_csr_event_block == command_block_q))
  else $error("command result names another block than the command in progress");

  event_closes_command :
  assert property (dcm_csr_event_valid |-> command_open_q)
  else $error("command result without a command");

  event_is_result :
  assert property (dcm_csr_event_valid |-> (dcm_csr_event_code == EVT_CMD_RESULT))
  else $error("manager logged an event other than a command result");

  ready_only_idle :
  assert property (dcm_csr_cmd_ready |-> (!dcm_csr_busy && dcm_init_done))
  else $error("command ready while busy or before the table is cleared");

  init_done_stays :
  assert property (dcm_init_done |=> dcm_init_done)
  else $error("dcm_init_done fell");

  hold_while_clearing :
  assert property (!dcm_init_done |-> dcm_qos_hold)
  else $error("grants allowed before the table is cleared");

  // Check generation reuse
  generation_reused_when_drained :
  assert property ($changed(dcm_dec_generation) |-> !new_generation_busy)
  else $error("generation reused while requests still carry it");

  // Check the unsanitized mark of an interleaved group
  group_write_keeps_mark :
  assert property (group_write && group_marked |-> write_unsanitized_t1)
  else $error("interleave wrote a block sanitized although a block of its group was unsanitized");

  group_write_adds_no_mark :
  assert property (group_write && !group_marked |-> !write_unsanitized_t1)
  else $error("interleave marked a block unsanitized although its whole group was sanitized");

  // Check the sanitize and flush handshakes
  sanitize_held :
  assert property (dcm_ras_sanitize_valid && !ras_dcm_sanitize_ready |=> dcm_ras_sanitize_valid)
  else $error("sanitize request dropped before it was taken");

  sanitize_one_at_a_time :
  assert property (dcm_ras_sanitize_valid |-> !sanitize_open_q)
  else $error("sanitize requested while one is in progress");

  flush_held :
  assert property (dcm_sf_flush_valid && !sf_dcm_flush_done |=> dcm_sf_flush_valid)
  else $error("flush request dropped before it was done");

endmodule
