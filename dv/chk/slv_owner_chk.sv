// Owner-set checker

module slv_owner_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS   = 8,
    parameter int unsigned NUM_MPORTS  = 4,
    parameter int unsigned NUM_PIPES   = 2,
    parameter int unsigned BT_BLOCKS   = 2048,
    parameter int unsigned BLOCK_SHIFT = 28
) (
    input logic clk,
    input logic rst_n,

    // Commands and their results
    input logic     csr_dcm_cmd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The block and mode of a command come back with its result.
    input dcm_cmd_t csr_dcm_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     dcm_csr_cmd_ready,
    input logic     dcm_csr_event_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the result and block of the event info are read.
    input event_t   dcm_csr_event,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sanitize of a block
    input logic                   dcm_ras_sanitize_valid,
    input logic [BLOCK_IDX_W-1:0] dcm_ras_sanitize_block,
    input logic                   ras_dcm_sanitize_ready,
    input logic                   ras_dcm_sanitize_done,

    // Slot allocations, to name the writer of each slot
    input logic        [NUM_PIPES-1:0] qos_dbuf_alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot and host of an allocation are read.
    input slot_alloc_t [NUM_PIPES-1:0] qos_dbuf_alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests the trackers hand to the memory ports
    input logic     [NUM_PIPES-1:0][NUM_MPORTS-1:0] trk_mport_valid,
    input mem_req_t [NUM_PIPES-1:0]                 trk_mport_req,
    input logic     [NUM_PIPES-1:0][NUM_MPORTS-1:0] mport_trk_ready,

    // Memory ports
    input logic    [NUM_MPORTS-1:0] slv_mem_aw_valid,
    input logic    [NUM_MPORTS-1:0] mem_slv_aw_ready,
    input logic    [NUM_MPORTS-1:0] slv_mem_ar_valid,
    input logic    [NUM_MPORTS-1:0] mem_slv_ar_ready,
    input logic    [NUM_MPORTS-1:0] mem_slv_r_valid,
    input logic    [NUM_MPORTS-1:0] slv_mem_r_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only ids and addresses are read, never data.
    input axi_ax_t [NUM_MPORTS-1:0] slv_mem_aw,
    input axi_ax_t [NUM_MPORTS-1:0] slv_mem_ar,
    input axi_r_t  [NUM_MPORTS-1:0] mem_slv_r,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read lines handed to the host ports, and DRS beats on the links
    input logic       [NUM_HOSTS-1:0] dbuf_hport_drs_valid,
    input drs_ready_t [NUM_HOSTS-1:0] dbuf_hport_drs,
    input logic       [NUM_HOSTS-1:0] hport_dbuf_drs_take,
    input logic       [NUM_HOSTS-1:0] slv_lnk_drs_valid,
    input logic       [NUM_HOSTS-1:0] lnk_slv_drs_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tag and last flag of a DRS beat are read.
    input drs_msg_t   [NUM_HOSTS-1:0] slv_lnk_drs_msg
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A block's tenure ends with every sanitize of the block. Sixteen are kept, so a DRS line
  // still names its owner set after fifteen more sanitizes of its block.
  localparam int unsigned TENURE_W = 4;
  localparam int unsigned TENURES = 1 << TENURE_W;
  localparam int unsigned GROUPS = (BT_BLOCKS + NUM_MPORTS - 1) / NUM_MPORTS;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned ENTRIES = 1 << TRK_IDX_W;
  localparam logic [MAX_HOSTS-1:0] HOST_MASK = MAX_HOSTS'((1 << NUM_HOSTS) - 1);

  typedef struct packed {
    logic                   outside;
    logic [BLOCK_IDX_W-1:0] block;
  } line_block_t;

  typedef struct packed {
    logic                                    valid;
    line_block_t                             source;
    logic [BEATS_PER_LINE-1:0][TENURE_W-1:0] tenure;
  } line_record_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Find the device block of a channel line, inverting the interleave of its group
  ways_e group_ways_q[GROUPS];
  logic [GRANULE_W-1:0] group_granule_q[GROUPS];

  function automatic line_block_t block_of(input int unsigned port,
                                           input logic [MEM_ADDR_W-1:0] addr);
    line_block_t result;
    logic [MEM_ADDR_W-1:0] group_index;
    logic [MEM_ADDR_W-1:0] channel_byte;
    logic [MEM_ADDR_W-1:0] ways_mask;
    logic [MEM_ADDR_W-1:0] granule_index;
    logic [MEM_ADDR_W-1:0] set_byte;
    logic [MEM_ADDR_W-1:0] block;
    logic [GROUP_W-1:0] group_short;
    int unsigned ways_shift;
    int unsigned granule_shift;
    group_index = addr >> BLOCK_SHIFT;
    channel_byte = addr & ((MEM_ADDR_W'(1) << BLOCK_SHIFT) - 1'b1);
    result = '0;
    if (group_index >= MEM_ADDR_W'(GROUPS)) begin
      result.outside = 1'b1;
      return result;
    end
    group_short = GROUP_W'(group_index);
    ways_shift = (group_ways_q[group_short] == WAYS_4) ? 2 :
        (group_ways_q[group_short] == WAYS_2) ? 1 : 0;
    ways_mask = (MEM_ADDR_W'(1) << ways_shift) - 1'b1;
    granule_shift = 8 + 32'(group_granule_q[group_short]);
    granule_index = ((channel_byte >> granule_shift) << ways_shift) |
        (MEM_ADDR_W'(port) & ways_mask);
    set_byte = (granule_index << granule_shift) |
        (channel_byte & ((MEM_ADDR_W'(1) << granule_shift) - 1'b1));
    block = group_index * MEM_ADDR_W'(NUM_MPORTS) + (MEM_ADDR_W'(port) & ~ways_mask) +
        (set_byte >> BLOCK_SHIFT);
    result.outside = (block >= MEM_ADDR_W'(BT_BLOCKS));
    result.block = BLOCK_IDX_W'(block);
    return result;
  endfunction

  // Follow commands, sanitizes and owner sets
  // A MOVE, and an ADD of a block not sanitized since reset, give their mask only to a tenure
  // that started during the command.
  logic [TENURE_W-1:0] tenure_q[BT_BLOCKS];
  logic [MAX_HOSTS-1:0] owners_q[BT_BLOCKS][TENURES];
  logic sanitizing_q[BT_BLOCKS];
  logic sanitized_q[BT_BLOCKS];
  cmd_opcode_e cmd_opcode_q;
  logic [MAX_HOSTS-1:0] cmd_owners_q;
  logic [TENURE_W-1:0] cmd_tenure_q;
  logic cmd_sanitized_q;
  logic event_grant;
  ways_e cmd_ways_q;
  logic [GRANULE_W-1:0] cmd_granule_q;
  logic [GROUP_W-1:0] event_group;
  logic [BLOCK_IDX_W-1:0] sanitize_block_q;
  cmd_result_e event_result;
  logic [BLOCK_IDX_W-1:0] event_block;
  logic event_done;

  assign event_result = cmd_result_e'(dcm_csr_event.info[BLOCK_IDX_W+:4]);
  assign event_block = dcm_csr_event.info[BLOCK_IDX_W-1:0];
  assign event_group = GROUP_W'(32'(event_block) / NUM_MPORTS);
  assign event_grant = event_done &&
      (((cmd_opcode_q == CMD_ADD) && cmd_sanitized_q) ||
       (((cmd_opcode_q == CMD_ADD) || (cmd_opcode_q == CMD_MOVE)) &&
        (tenure_q[event_block] != cmd_tenure_q)));
  assign event_done = dcm_csr_event_valid && (event_result == CMD_DONE) &&
      (32'(event_block) < BT_BLOCKS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned block = 0; block < BT_BLOCKS; block++) begin
        tenure_q[block] <= '0;
        sanitizing_q[block] <= 1'b0;
        sanitized_q[block] <= 1'b0;
        for (int unsigned tenure = 0; tenure < TENURES; tenure++) begin
          owners_q[block][tenure] <= '0;
        end
      end
      for (int unsigned index = 0; index < GROUPS; index++) begin
        group_ways_q[index] <= WAYS_1;
        group_granule_q[index] <= '0;
      end
      cmd_opcode_q <= CMD_ADD;
      cmd_owners_q <= '0;
      cmd_tenure_q <= '0;
      cmd_sanitized_q <= 1'b0;
      cmd_ways_q <= WAYS_1;
      cmd_granule_q <= '0;
      sanitize_block_q <= '0;
    end else begin
      if (csr_dcm_cmd_valid && dcm_csr_cmd_ready) begin
        cmd_opcode_q <= csr_dcm_cmd.opcode;
        cmd_owners_q <= csr_dcm_cmd.owners;
        if (32'(csr_dcm_cmd.block) < BT_BLOCKS) begin
          cmd_tenure_q <= tenure_q[csr_dcm_cmd.block];
          cmd_sanitized_q <= sanitized_q[csr_dcm_cmd.block];
        end
        cmd_ways_q <= csr_dcm_cmd.ways;
        cmd_granule_q <= csr_dcm_cmd.granule;
      end
      if (dcm_ras_sanitize_valid && ras_dcm_sanitize_ready) begin
        sanitize_block_q <= dcm_ras_sanitize_block;
        sanitizing_q[dcm_ras_sanitize_block] <= 1'b1;
      end
      if (ras_dcm_sanitize_done) begin
        tenure_q[sanitize_block_q] <= tenure_q[sanitize_block_q] + 1'b1;
        sanitized_q[sanitize_block_q] <= 1'b1;
        owners_q[sanitize_block_q][tenure_q[sanitize_block_q]+1'b1] <= '0;
      end
      if (dcm_csr_event_valid && (32'(event_block) < BT_BLOCKS)) begin
        sanitizing_q[event_block] <= 1'b0;
      end
      if (event_grant) begin
        owners_q[event_block][tenure_q[event_block]] <=
            owners_q[event_block][tenure_q[event_block]] | (cmd_owners_q & HOST_MASK);
      end
      if (event_done && (cmd_opcode_q == CMD_SET_INTERLEAVE)) begin
        group_ways_q[event_group] <= cmd_ways_q;
        group_granule_q[event_group] <= cmd_granule_q;
      end
    end
  end

  // Follow each slot from its memory read to its DRS take
  line_block_t slot_source_q[SLOTS];
  logic [BEATS_PER_LINE-1:0][TENURE_W-1:0] slot_tenure_q[SLOTS];
  logic [HOST_W-1:0] slot_host_q[SLOTS];
  logic [HOST_W-1:0] entry_writer_q[ENTRIES];
  logic [NUM_MPORTS-1:0] r_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        slot_source_q[slot] <= '0;
        slot_tenure_q[slot] <= '0;
        slot_host_q[slot]   <= '0;
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        entry_writer_q[entry] <= '0;
      end
      r_second_q <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (qos_dbuf_alloc_valid[pipe]) begin
          slot_host_q[qos_dbuf_alloc[pipe].slot] <= qos_dbuf_alloc[pipe].host;
        end
      end
      // Name the writer while the write still holds its slot, because the slot is released
      // before AW and may then be allocated again
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (((trk_mport_valid[pipe] & mport_trk_ready[pipe]) != '0) && trk_mport_req[pipe].write)
        begin
          entry_writer_q[trk_mport_req[pipe].entry] <= slot_host_q[trk_mport_req[pipe].slot];
        end
      end
      for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
        if (slv_mem_ar_valid[port] && mem_slv_ar_ready[port] && !slv_mem_ar[port].id[AXI_ID_W-1])
        begin
          slot_source_q[slv_mem_ar[port].id[SLOT_IDX_W-1:0]] <=
              block_of(port, slv_mem_ar[port].addr);
        end
        if (mem_slv_r_valid[port] && slv_mem_r_ready[port]) begin
          r_second_q[port] <= !mem_slv_r[port].last;
          if (!mem_slv_r[port].id[AXI_ID_W-1]) begin
            slot_tenure_q[mem_slv_r[port].id[SLOT_IDX_W-1:0]][r_second_q[port]] <=
                tenure_q[slot_source_q[mem_slv_r[port].id[SLOT_IDX_W-1:0]].block];
          end
        end
      end
    end
  end

  // Hand each taken line's source to its host and tag
  line_record_t line_q[NUM_HOSTS][NUM_TAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
          line_q[host][tag] <= '0;
        end
      end
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (slv_lnk_drs_valid[host] && lnk_slv_drs_ready[host] && slv_lnk_drs_msg[host].last) begin
          line_q[host][slv_lnk_drs_msg[host].tag].valid <= 1'b0;
        end
        if (dbuf_hport_drs_valid[host] && hport_dbuf_drs_take[host]) begin
          line_q[host][dbuf_hport_drs[host].tag].valid <= 1'b1;
          line_q[host][dbuf_hport_drs[host].tag].source <= slot_source_q[dbuf_hport_drs[host].slot];
          line_q[host][dbuf_hport_drs[host].tag].tenure <= slot_tenure_q[dbuf_hport_drs[host].slot];
        end
      end
    end
  end

  // No DRS beat carries a block's data to a host outside the owner set of its tenure
  // The assertions read only the owner sets they index, so the simulator samples a few bits
  // instead of every owner set of every block.
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    logic drs_transfer;
    line_record_t line;
    logic [TENURE_W-1:0] beat_tenure;
    logic [MAX_HOSTS-1:0] line_owners;
    logic drs_owner;
    logic drs_stale;

    assign drs_transfer = slv_lnk_drs_valid[host] && lnk_slv_drs_ready[host];
    assign line = line_q[host][slv_lnk_drs_msg[host].tag];
    assign beat_tenure = line.tenure[slv_lnk_drs_msg[host].last];
    assign line_owners = owners_q[line.source.block][beat_tenure];
    assign drs_owner = line.valid && !line.source.outside && line_owners[host];
    assign drs_stale = beat_tenure != tenure_q[line.source.block];

    drs_to_owner :
    assert property (drs_transfer |-> drs_owner)
    else
      $error(
          "DRS beat for host %0d tag %0d carries block %0d tenure %0d (record %0b, outside %0b), owners %h",
          host,
          slv_lnk_drs_msg[host].tag,
          line.source.block,
          beat_tenure,
          line.valid,
          line.source.outside,
          line_owners
      );

    drs_of_earlier_tenure :
    cover property (drs_transfer && drs_owner && drs_stale);
  end

  // A host write reaches memory only from an owner of the block's current tenure, and no host
  // access reaches it from the start of the block's sanitize to its command result
  for (genvar port = 0; port < NUM_MPORTS; port++) begin : g_port
    logic aw_host;
    line_block_t aw_source;
    logic [HOST_W-1:0] writer;
    logic [MAX_HOSTS-1:0] aw_owners;
    logic aw_sanitizing;
    logic ar_host;
    line_block_t ar_source;
    logic ar_sanitizing;

    assign aw_host = slv_mem_aw_valid[port] && mem_slv_aw_ready[port] &&
        !slv_mem_aw[port].id[AXI_ID_W-1];
    assign aw_source = block_of(port, slv_mem_aw[port].addr);
    assign writer = entry_writer_q[slv_mem_aw[port].id[SLOT_IDX_W+:TRK_IDX_W]];
    assign aw_owners = owners_q[aw_source.block][tenure_q[aw_source.block]];
    assign aw_sanitizing = sanitizing_q[aw_source.block];

    write_by_owner :
    assert property (aw_host |-> !aw_source.outside && aw_owners[writer])
    else
      $error(
          "port %0d writes block %0d for host %0d, owners of the tenure %h",
          port,
          aw_source.block,
          writer,
          aw_owners
      );

    write_outside_sanitize :
    assert property (aw_host |-> !aw_sanitizing)
    else $error("port %0d writes block %0d during its sanitize", port, aw_source.block);

    // Leave a read outside every block to the DRS check
    assign ar_host = slv_mem_ar_valid[port] && mem_slv_ar_ready[port] &&
        !slv_mem_ar[port].id[AXI_ID_W-1] && !ar_source.outside;
    assign ar_source = block_of(port, slv_mem_ar[port].addr);
    assign ar_sanitizing = sanitizing_q[ar_source.block];

    read_outside_sanitize :
    assert property (ar_host |-> !ar_sanitizing)
    else $error("port %0d reads block %0d during its sanitize", port, ar_source.block);
  end

endmodule

bind slv_top slv_owner_chk #(
    .NUM_HOSTS  (NUM_HOSTS),
    .NUM_MPORTS (NUM_MPORTS),
    .NUM_PIPES  (NUM_PIPES),
    .BT_BLOCKS  (BT_BLOCKS),
    .BLOCK_SHIFT(BLOCK_SHIFT)
) u_slv_owner_chk (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .csr_dcm_cmd_valid     (csr_dcm_cmd_valid),
    .csr_dcm_cmd           (csr_dcm_cmd),
    .dcm_csr_cmd_ready     (dcm_csr_cmd_ready),
    .dcm_csr_event_valid   (dcm_csr_event_valid),
    .dcm_csr_event         (dcm_csr_event),
    .dcm_ras_sanitize_valid(dcm_ras_sanitize_valid),
    .dcm_ras_sanitize_block(dcm_ras_sanitize_block),
    .ras_dcm_sanitize_ready(ras_dcm_sanitize_ready),
    .ras_dcm_sanitize_done (ras_dcm_sanitize_done),
    .qos_dbuf_alloc_valid  (qos_dbuf_alloc_valid),
    .qos_dbuf_alloc        (qos_dbuf_alloc),
    .trk_mport_valid       (trk_mport_valid),
    .trk_mport_req         (trk_mport_req),
    .mport_trk_ready       (mport_trk_ready),
    .slv_mem_aw_valid      (slv_mem_aw_valid),
    .mem_slv_aw_ready      (mem_slv_aw_ready),
    .slv_mem_ar_valid      (slv_mem_ar_valid),
    .mem_slv_ar_ready      (mem_slv_ar_ready),
    .mem_slv_r_valid       (mem_slv_r_valid),
    .slv_mem_r_ready       (slv_mem_r_ready),
    .slv_mem_aw            (slv_mem_aw),
    .slv_mem_ar            (slv_mem_ar),
    .mem_slv_r             (mem_slv_r),
    .dbuf_hport_drs_valid  (dbuf_hport_drs_valid),
    .dbuf_hport_drs        (dbuf_hport_drs),
    .hport_dbuf_drs_take   (hport_dbuf_drs_take),
    .slv_lnk_drs_valid     (slv_lnk_drs_valid),
    .lnk_slv_drs_ready     (lnk_slv_drs_ready),
    .slv_lnk_drs_msg       (slv_lnk_drs_msg)
);
