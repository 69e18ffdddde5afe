// Dynamic-capacity manager

module slv_dcm
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS  = 8,
    parameter int unsigned NUM_PIPES  = 2,
    parameter int unsigned NUM_MPORTS = 4,
    parameter int unsigned BT_BLOCKS  = 2048
) (
    input logic clk,
    input logic rst_n,

    // Block table reads of the pipelines
    input  logic         [NUM_PIPES-1:0]                  dec_dcm_bt_ren,
    input  logic         [NUM_PIPES-1:0][BLOCK_IDX_W-1:0] dec_dcm_bt_addr,
    output block_entry_t [NUM_PIPES-1:0]                  dcm_dec_bt_entry,
    output logic                                          dcm_qos_hold,
    output logic                                          dcm_dec_generation,

    // Quiesce
    input logic [NUM_PIPES-1:0][1:0] dec_dcm_gen_busy,
    input logic [NUM_PIPES-1:0][1:0] trk_dcm_gen_busy,

    // Fabric manager commands
    input  logic     csr_dcm_cmd_valid,
    input  dcm_cmd_t csr_dcm_cmd,
    output logic     dcm_csr_cmd_ready,
    output logic     dcm_csr_event_valid,
    output event_t   dcm_csr_event,
    output logic     dcm_csr_busy,

    // Sanitize and flush
    output logic                    dcm_ras_sanitize_valid,
    output logic  [BLOCK_IDX_W-1:0] dcm_ras_sanitize_block,
    output ways_e                   dcm_ras_sanitize_ways,
    output logic  [  GRANULE_W-1:0] dcm_ras_sanitize_granule,
    input  logic                    ras_dcm_sanitize_ready,
    input  logic                    ras_dcm_sanitize_done,
    output logic                    dcm_sf_flush_valid,
    output logic  [BLOCK_IDX_W-1:0] dcm_sf_flush_block,
    input  logic                    sf_dcm_flush_done,

    // Table lookup for patrol scrub
    input  logic                           ras_dcm_lookup_valid,
    input  logic         [BLOCK_IDX_W-1:0] ras_dcm_lookup_block,
    output logic                           dcm_ras_lookup_valid,
    output block_entry_t                   dcm_ras_lookup_entry,

    output logic                 dcm_init_done,
    output logic [NUM_HOSTS-1:0] dcm_csr_host_coherent
);

  // Table geometry; 39 bits makes each table exactly one fakeram7_2048x39
  localparam int unsigned BT_WIDTH = 39;
  localparam int unsigned BT_ADDR_W = (BT_BLOCKS > 1) ? $clog2(BT_BLOCKS) : 1;
  localparam int unsigned GROUP_W = (NUM_MPORTS > 1) ? $clog2(NUM_MPORTS) : 1;
  localparam int unsigned OWNED_W = BLOCK_IDX_W + 1;
  localparam int unsigned INFO_W = $bits(dcm_csr_event.info);

  // Old-generation busy must stay low this many cycles, so that a source that registers its
  // busy flag cannot hide a request during the hand-off between decode and the tracker
  localparam int unsigned QUIET_CYCLES = 2;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  localparam logic [MAX_HOSTS-1:0] HOST_MASK = MAX_HOSTS'((1 << NUM_HOSTS) - 1);
  localparam logic [BT_ADDR_W-1:0] LAST_BLOCK = BT_ADDR_W'(BT_BLOCKS - 1);
  localparam logic [GROUP_W-1:0] LAST_IN_GROUP = GROUP_W'(NUM_MPORTS - 1);

  localparam block_entry_t INIT_ENTRY = '{
      state: BLOCK_FREE,
      coherent: 1'b0,
      owners: '0,
      ways: WAYS_1,
      granule: '0,
      unsanitized: 1'b1
  };

  localparam block_entry_t OUTSIDE_ENTRY = '{
      state: BLOCK_FREE,
      coherent: 1'b0,
      owners: '0,
      ways: WAYS_1,
      granule: '0,
      unsanitized: 1'b0
  };

  if (BLOCK_ENTRY_W > BT_WIDTH) begin : g_width_check
    $error("slv_dcm: block entry of %0d bits exceeds the table width", BLOCK_ENTRY_W);
  end

  typedef enum logic [4:0] {
    DCM_INIT,
    DCM_IDLE,
    DCM_DECODE,
    DCM_READ,
    DCM_READ_WAIT,
    DCM_EVALUATE,
    DCM_WRITE_REVOKING,
    DCM_DRAIN_REVOKING,
    DCM_FLUSH,
    DCM_WRITE_SANITIZING,
    DCM_DRAIN_SANITIZING,
    DCM_SANITIZE_REQ,
    DCM_SANITIZE_WAIT,
    DCM_WRITE_FINAL,
    DCM_GROUP_READ,
    DCM_GROUP_WAIT,
    DCM_GROUP_EVALUATE,
    DCM_GROUP_WRITE,
    DCM_DONE
  } dcm_state_e;

  dcm_state_e state_q;
  dcm_state_e state_d;
  logic hold_t0;
  logic hold_d;
  logic borrowed_t1;
  logic init_done_q;
  logic [BT_ADDR_W-1:0] init_index_q;
  logic generation_q;
  logic [QUIET_W-1:0] quiet_count_q;

  dcm_cmd_t cmd_q;
  logic [MAX_HOSTS-1:0] cmd_owners;
  block_entry_t entry_q;
  cmd_result_e result_q;
  cmd_result_e decode_result;
  logic cmd_in_table;
  logic [BT_ADDR_W-1:0] cmd_addr;

  logic [GROUP_W-1:0] group_index_q;
  logic [BT_ADDR_W-1:0] group_addr;
  logic group_read_t2;
  logic group_free_q;
  logic group_unsanitized_q;

  logic lookup_pending_q;
  logic [BLOCK_IDX_W-1:0] lookup_block_q;
  logic lookup_access_t1;
  logic lookup_read_t2;
  logic lookup_outside_t2;
  logic lookup_valid_t3;
  block_entry_t lookup_entry_t3;

  logic table_state;
  logic cmd_access_t1;
  logic table_read_t1;
  logic table_write_t1;
  logic [BT_ADDR_W-1:0] table_addr_t1;
  block_entry_t table_entry_t1;
  logic [NUM_PIPES-1:0][BT_WIDTH-1:0] ram_rdata_t2;
  block_entry_t read_entry_t2;

  logic old_generation_busy;
  logic generation_flip;
  logic event_valid_q;
  logic [NUM_HOSTS-1:0][OWNED_W-1:0] coherent_count_q;

  // Classify states that use the table port
  function automatic logic uses_table(dcm_state_e state);
    return (state == DCM_INIT) || (state == DCM_READ) || (state == DCM_WRITE_REVOKING) ||
        (state == DCM_WRITE_SANITIZING) || (state == DCM_WRITE_FINAL) ||
        (state == DCM_GROUP_READ) || (state == DCM_GROUP_WRITE);
  endfunction

  // Check the command fields
  assign cmd_owners = cmd_q.owners & HOST_MASK;
  assign cmd_in_table = ({1'b0, cmd_q.block} < (BLOCK_IDX_W + 1)'(BT_BLOCKS));
  assign cmd_addr = BT_ADDR_W'(cmd_q.block);

  always_comb begin
    decode_result = CMD_DONE;
    if (cmd_q.opcode > CMD_SET_INTERLEAVE) begin
      decode_result = CMD_ERR_BAD_OPCODE;
    end else if (!cmd_in_table) begin
      decode_result = CMD_ERR_BAD_BLOCK;
    end else if (((cmd_q.opcode == CMD_ADD) || (cmd_q.opcode == CMD_MOVE)) &&
                 (cmd_owners == '0)) begin
      decode_result = CMD_ERR_NO_OWNER;
    end else if (cmd_q.opcode == CMD_SET_INTERLEAVE) begin
      if ((cmd_q.ways > WAYS_4) || ((32'd1 << cmd_q.ways) > NUM_MPORTS)) begin
        decode_result = CMD_ERR_BAD_WAYS;
      end else if (cmd_q.granule > GRANULE_W'(GRANULE_MAX)) begin
        decode_result = CMD_ERR_BAD_GRANULE;
      end
    end
  end

  // Track the old generation
  always_comb begin
    old_generation_busy = 1'b0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      old_generation_busy |= dec_dcm_gen_busy[pipe][!generation_q];
      old_generation_busy |= trk_dcm_gen_busy[pipe][!generation_q];
    end
  end

  // Sequence commands
  assign table_state   = uses_table(state_q);
  assign cmd_access_t1 = borrowed_t1 && table_state;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DCM_INIT: begin
        if (cmd_access_t1 && (init_index_q == LAST_BLOCK)) state_d = DCM_IDLE;
      end
      DCM_IDLE: begin
        if (csr_dcm_cmd_valid) state_d = DCM_DECODE;
      end
      DCM_DECODE: begin
        if (decode_result != CMD_DONE) begin
          state_d = DCM_DONE;
        end else if (cmd_q.opcode == CMD_SET_INTERLEAVE) begin
          state_d = DCM_GROUP_READ;
        end else begin
          state_d = DCM_READ;
        end
      end
      DCM_READ: begin
        if (cmd_access_t1) state_d = DCM_READ_WAIT;
      end
      DCM_READ_WAIT: state_d = DCM_EVALUATE;
      DCM_EVALUATE: begin
        if (cmd_q.opcode == CMD_ADD) begin
          if (entry_q.state != BLOCK_FREE) begin
            state_d = DCM_DONE;
          end else if (entry_q.unsanitized) begin
            state_d = DCM_SANITIZE_REQ;
          end else begin
            state_d = DCM_WRITE_FINAL;
          end
        end else if (entry_q.state != BLOCK_ASSIGNED) begin
          state_d = DCM_DONE;
        end else begin
          state_d = DCM_WRITE_REVOKING;
        end
      end
      DCM_WRITE_REVOKING: begin
        if (cmd_access_t1) state_d = DCM_DRAIN_REVOKING;
      end
      DCM_DRAIN_REVOKING: begin
        if (quiet_count_q == QUIET_W'(QUIET_CYCLES)) begin
          state_d = entry_q.coherent ? DCM_FLUSH : DCM_WRITE_SANITIZING;
        end
      end
      DCM_FLUSH: begin
        if (sf_dcm_flush_done) state_d = DCM_WRITE_SANITIZING;
      end
      DCM_WRITE_SANITIZING: begin
        if (cmd_access_t1) state_d = DCM_DRAIN_SANITIZING;
      end
      DCM_DRAIN_SANITIZING: begin
        if (quiet_count_q == QUIET_W'(QUIET_CYCLES)) state_d = DCM_SANITIZE_REQ;
      end
      DCM_SANITIZE_REQ: begin
        if (ras_dcm_sanitize_ready) state_d = DCM_SANITIZE_WAIT;
      end
      DCM_SANITIZE_WAIT: begin
        if (ras_dcm_sanitize_done) state_d = DCM_WRITE_FINAL;
      end
      DCM_WRITE_FINAL: begin
        if (cmd_access_t1) state_d = DCM_DONE;
      end
      DCM_GROUP_READ: begin
        if (cmd_access_t1 && (group_index_q == LAST_IN_GROUP)) state_d = DCM_GROUP_WAIT;
      end
      DCM_GROUP_WAIT: state_d = DCM_GROUP_EVALUATE;
      DCM_GROUP_EVALUATE: state_d = group_free_q ? DCM_GROUP_WRITE : DCM_DONE;
      DCM_GROUP_WRITE: begin
        if (cmd_access_t1 && (group_index_q == LAST_IN_GROUP)) state_d = DCM_DONE;
      end
      DCM_DONE: state_d = DCM_IDLE;
      default: state_d = DCM_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DCM_INIT;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // Hold the grants one cycle ahead of every table access
  assign lookup_access_t1 = borrowed_t1 && !table_state && lookup_pending_q;
  assign hold_d = uses_table(
      state_d
  ) || ras_dcm_lookup_valid || (lookup_pending_q && !lookup_access_t1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_t0 <= 1'b1;
      borrowed_t1 <= 1'b0;
    end else begin
      hold_t0 <= hold_d;
      borrowed_t1 <= hold_t0;
    end
  end

  assign dcm_qos_hold = hold_t0;

  // Clear the table after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= '0;
    end else if (cmd_access_t1 && (state_q == DCM_INIT)) begin
      init_index_q <= init_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if ((state_q == DCM_INIT) && (state_d == DCM_IDLE)) begin
      init_done_q <= 1'b1;
    end
  end

  assign dcm_init_done = init_done_q;

  // Accept a command
  assign dcm_csr_cmd_ready = (state_q == DCM_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if ((state_q == DCM_IDLE) && csr_dcm_cmd_valid) begin
      cmd_q <= csr_dcm_cmd;
    end
  end

  // Record the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= CMD_DONE;
    end else begin
      unique case (state_q)
        DCM_DECODE: result_q <= decode_result;
        DCM_EVALUATE: begin
          if ((cmd_q.opcode == CMD_ADD) && (entry_q.state != BLOCK_FREE)) begin
            result_q <= CMD_ERR_NOT_FREE;
          end else if ((cmd_q.opcode != CMD_ADD) && (entry_q.state != BLOCK_ASSIGNED)) begin
            result_q <= CMD_ERR_NOT_ASSIGNED;
          end
        end
        DCM_GROUP_EVALUATE: begin
          if (!group_free_q) result_q <= CMD_ERR_GROUP_BUSY;
        end
        default: ;
      endcase
    end
  end

  // Capture the block entry read
  assign read_entry_t2 = block_entry_t'(ram_rdata_t2[0][BLOCK_ENTRY_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= OUTSIDE_ENTRY;
    end else if (state_q == DCM_READ_WAIT) begin
      entry_q <= read_entry_t2;
    end
  end

  // Walk the interleave group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_index_q <= '0;
    end else if (state_q == DCM_DECODE) begin
      group_index_q <= '0;
    end else if (cmd_access_t1 &&
                 ((state_q == DCM_GROUP_READ) || (state_q == DCM_GROUP_WRITE))) begin
      group_index_q <= (group_index_q == LAST_IN_GROUP) ? '0 : group_index_q + 1'b1;
    end
  end

  if (NUM_MPORTS > 1) begin : g_group
    assign group_addr = {cmd_addr[BT_ADDR_W-1:GROUP_W], group_index_q};
  end else begin : g_single
    assign group_addr = cmd_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_read_t2 <= 1'b0;
    end else begin
      group_read_t2 <= cmd_access_t1 && (state_q == DCM_GROUP_READ);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_free_q <= 1'b1;
    end else if (state_q == DCM_DECODE) begin
      group_free_q <= 1'b1;
    end else if (group_read_t2 && (read_entry_t2.state != BLOCK_FREE)) begin
      group_free_q <= 1'b0;
    end
  end

  // Mark the whole group unsanitized when one block of it is, because a new interleave moves
  // each block onto channel lines that other blocks of the group held before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_unsanitized_q <= 1'b0;
    end else if (state_q == DCM_DECODE) begin
      group_unsanitized_q <= 1'b0;
    end else if (group_read_t2 && read_entry_t2.unsanitized) begin
      group_unsanitized_q <= 1'b1;
    end
  end

  // Flip the generation when a revocation step is written
  assign generation_flip = cmd_access_t1 &&
      ((state_q == DCM_WRITE_REVOKING) || (state_q == DCM_WRITE_SANITIZING));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= 1'b0;
    end else if (generation_flip) begin
      generation_q <= !generation_q;
    end
  end

  assign dcm_dec_generation = generation_q;

  // Count quiet cycles of the old generation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count_q <= '0;
    end else if (generation_flip || old_generation_busy) begin
      quiet_count_q <= '0;
    end else if (quiet_count_q != QUIET_W'(QUIET_CYCLES)) begin
      quiet_count_q <= quiet_count_q + 1'b1;
    end
  end

  // Choose the table access
  always_comb begin
    table_read_t1  = 1'b0;
    table_write_t1 = 1'b0;
    table_addr_t1  = cmd_addr;
    table_entry_t1 = entry_q;
    if (cmd_access_t1) begin
      unique case (state_q)
        DCM_INIT: begin
          table_write_t1 = 1'b1;
          table_addr_t1  = init_index_q;
          table_entry_t1 = INIT_ENTRY;
        end
        DCM_READ: table_read_t1 = 1'b1;
        DCM_WRITE_REVOKING: begin
          table_write_t1 = 1'b1;
          table_entry_t1.state = BLOCK_REVOKING;
        end
        DCM_WRITE_SANITIZING: begin
          table_write_t1 = 1'b1;
          table_entry_t1.state = BLOCK_SANITIZING;
        end
        DCM_WRITE_FINAL: begin
          table_write_t1 = 1'b1;
          table_entry_t1.unsanitized = 1'b0;
          if (cmd_q.opcode == CMD_RELEASE) begin
            table_entry_t1.state = BLOCK_FREE;
            table_entry_t1.coherent = 1'b0;
            table_entry_t1.owners = '0;
          end else begin
            table_entry_t1.state = BLOCK_ASSIGNED;
            table_entry_t1.coherent = cmd_q.coherent;
            table_entry_t1.owners = cmd_owners;
          end
        end
        DCM_GROUP_READ: begin
          table_read_t1 = 1'b1;
          table_addr_t1 = group_addr;
        end
        DCM_GROUP_WRITE: begin
          table_write_t1 = 1'b1;
          table_addr_t1 = group_addr;
          table_entry_t1 = '{
              state: BLOCK_FREE,
              coherent: 1'b0,
              owners: '0,
              ways: cmd_q.ways,
              granule: cmd_q.granule,
              unsanitized: group_unsanitized_q
          };
        end
        default:  ;
      endcase
    end else if (lookup_access_t1) begin
      table_read_t1 = 1'b1;
      table_addr_t1 = BT_ADDR_W'(lookup_block_q);
    end
  end

  // Block tables, one per pipeline, written together
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_table
    logic ram_ce_t1;
    logic ram_we_t1;
    logic [BT_ADDR_W-1:0] ram_addr_t1;

    if (pipe == 0) begin : g_reader
      assign ram_ce_t1 = table_read_t1 || table_write_t1 || dec_dcm_bt_ren[pipe];
    end else begin : g_copy
      assign ram_ce_t1 = table_write_t1 || dec_dcm_bt_ren[pipe];
    end

    assign ram_we_t1 = table_write_t1;
    assign ram_addr_t1 = (table_read_t1 || table_write_t1) ? table_addr_t1 :
        BT_ADDR_W'(dec_dcm_bt_addr[pipe]);

    slv_ram_1p #(
        .WORDS(BT_BLOCKS),
        .WIDTH(BT_WIDTH)
    ) u_table (
        .clk      (clk),
        .ram_ce   (ram_ce_t1),
        .ram_we   (ram_we_t1),
        .ram_addr (ram_addr_t1),
        .ram_wdata(BT_WIDTH'(table_entry_t1)),
        .ram_rdata(ram_rdata_t2[pipe])
    );

    assign dcm_dec_bt_entry[pipe] = block_entry_t'(ram_rdata_t2[pipe][BLOCK_ENTRY_W-1:0]);
  end

  // Serve scrub lookups between command accesses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pending_q <= 1'b0;
      lookup_block_q   <= '0;
    end else if (ras_dcm_lookup_valid) begin
      lookup_pending_q <= 1'b1;
      lookup_block_q   <= ras_dcm_lookup_block;
    end else if (lookup_access_t1) begin
      lookup_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_read_t2 <= 1'b0;
      lookup_outside_t2 <= 1'b0;
    end else begin
      lookup_read_t2 <= lookup_access_t1;
      lookup_outside_t2 <= ({1'b0, lookup_block_q} >= (BLOCK_IDX_W + 1)'(BT_BLOCKS));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_t3 <= 1'b0;
    end else begin
      lookup_valid_t3 <= lookup_read_t2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_entry_t3 <= OUTSIDE_ENTRY;
    end else if (lookup_read_t2) begin
      lookup_entry_t3 <= lookup_outside_t2 ? OUTSIDE_ENTRY : read_entry_t2;
    end
  end

  assign dcm_ras_lookup_valid = lookup_valid_t3;
  assign dcm_ras_lookup_entry = lookup_entry_t3;

  // Count coherent blocks per host
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    logic gain;
    logic loss;

    assign gain = cmd_access_t1 && (state_q == DCM_WRITE_FINAL) && (cmd_q.opcode != CMD_RELEASE) &&
        cmd_q.coherent && cmd_owners[host];
    assign loss = cmd_access_t1 && (state_q == DCM_WRITE_SANITIZING) && entry_q.coherent &&
        entry_q.owners[host];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coherent_count_q[host] <= '0;
      end else if (gain != loss) begin
        coherent_count_q[host] <= gain ? coherent_count_q[host] + 1'b1 :
            coherent_count_q[host] - 1'b1;
      end
    end

    assign dcm_csr_host_coherent[host] = (coherent_count_q[host] != '0);
  end

  // Sanitize and flush requests
  assign dcm_ras_sanitize_valid = (state_q == DCM_SANITIZE_REQ);
  assign dcm_ras_sanitize_block = cmd_q.block;
  assign dcm_ras_sanitize_ways = entry_q.ways;
  assign dcm_ras_sanitize_granule = entry_q.granule;
  assign dcm_sf_flush_valid = (state_q == DCM_FLUSH);
  assign dcm_sf_flush_block = cmd_q.block;

  // Report the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= (state_q == DCM_DONE);
    end
  end

  always_comb begin
    dcm_csr_event = '0;
    dcm_csr_event.code = EVT_CMD_RESULT;
    dcm_csr_event.info = INFO_W'({result_q, cmd_q.block});
  end

  assign dcm_csr_event_valid = event_valid_q;
  assign dcm_csr_busy = (state_q != DCM_IDLE);

endmodule
