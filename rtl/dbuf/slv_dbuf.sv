// Data buffer

module slv_dbuf
  import slv_pkg::*;
#(
    parameter int unsigned DBUF_SLOTS = 256,
    parameter int unsigned DBUF_BANKS = 8,
    parameter int unsigned NUM_PIPES  = 2,
    parameter int unsigned NUM_HOSTS  = 8,
    parameter int unsigned NUM_MPORTS = 4
) (
    input logic clk,
    input logic rst_n,

    // Slot pools, taken at grant
    output logic        [NUM_PIPES-1:0]                 dbuf_qos_slot_valid,
    output logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_qos_slot,
    input  logic        [NUM_PIPES-1:0]                 qos_dbuf_alloc_valid,
    input  slot_alloc_t [NUM_PIPES-1:0]                 qos_dbuf_alloc,
    input  logic        [NUM_PIPES-1:0]                 trk_dbuf_release_valid,
    input  logic        [NUM_PIPES-1:0][SLOT_IDX_W-1:0] trk_dbuf_release_slot,

    // Host port writes and reads
    input  logic        [NUM_HOSTS-1:0] hport_dbuf_wr_valid,
    input  dbuf_write_t [NUM_HOSTS-1:0] hport_dbuf_wr,
    output logic        [NUM_HOSTS-1:0] dbuf_hport_wr_ready,
    input  logic        [NUM_HOSTS-1:0] hport_dbuf_rd_valid,
    input  dbuf_read_t  [NUM_HOSTS-1:0] hport_dbuf_rd,
    output logic        [NUM_HOSTS-1:0] dbuf_hport_rd_ready,
    output logic        [NUM_HOSTS-1:0] dbuf_hport_rdata_valid,
    output dbuf_rdata_t [NUM_HOSTS-1:0] dbuf_hport_rdata,

    // Memory port writes and reads
    input  logic        [NUM_MPORTS-1:0] mport_dbuf_wr_valid,
    input  dbuf_write_t [NUM_MPORTS-1:0] mport_dbuf_wr,
    output logic        [NUM_MPORTS-1:0] dbuf_mport_wr_ready,
    input  logic        [NUM_MPORTS-1:0] mport_dbuf_rd_valid,
    input  dbuf_read_t  [NUM_MPORTS-1:0] mport_dbuf_rd,
    output logic        [NUM_MPORTS-1:0] dbuf_mport_rd_ready,
    output logic        [NUM_MPORTS-1:0] dbuf_mport_rdata_valid,
    output dbuf_rdata_t [NUM_MPORTS-1:0] dbuf_mport_rdata,

    // Slot state for write issue
    output logic [(1<<SLOT_IDX_W)-1:0] dbuf_mport_slot_ready,
    output logic [(1<<SLOT_IDX_W)-1:0] dbuf_mport_slot_poison,

    // Read data ready for each host
    output logic       [NUM_HOSTS-1:0] dbuf_hport_drs_valid,
    output drs_ready_t [NUM_HOSTS-1:0] dbuf_hport_drs,
    input  logic       [NUM_HOSTS-1:0] hport_dbuf_drs_take,

    // Accounting and status
    output logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count,
    output logic [NUM_HOSTS-1:0]                     dbuf_hport_busy,

    output logic          dbuf_ras_error_valid,
    output error_record_t dbuf_ras_error
);

  // Geometry
  localparam int unsigned POOL_SLOTS = DBUF_SLOTS / NUM_PIPES;
  localparam int unsigned POOL_W = $clog2(POOL_SLOTS);
  localparam int unsigned PHYS_W = $clog2(DBUF_SLOTS);
  localparam int unsigned BANK_W = $clog2(DBUF_BANKS);
  localparam int unsigned BANK_IDX_W = (DBUF_BANKS > 1) ? BANK_W : 1;
  localparam int unsigned ROWS = BEATS_PER_LINE * DBUF_SLOTS / DBUF_BANKS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned BEAT_ADDR_W = PHYS_W + 1;
  localparam int unsigned PORTS = NUM_HOSTS + NUM_MPORTS;
  localparam int unsigned FREE_SOURCES = NUM_PIPES + 2 * DBUF_BANKS;
  localparam int unsigned FREE_COUNT_W = 4;
  localparam int unsigned BUSY_COUNT_W = PHYS_W + 1;
  localparam int unsigned DRS_LANES = (NUM_HOSTS > 1) ? 2 : 1;
  localparam int unsigned LANE_W = 1;

  if ((NUM_PIPES < 1) || (NUM_PIPES > MAX_PIPES) || (POOL_SLOTS < 2) ||
      (POOL_SLOTS * NUM_PIPES != DBUF_SLOTS) || ((1 << POOL_W) != POOL_SLOTS) ||
      (POOL_SLOTS > (1 << (SLOT_IDX_W - 1))) || ((1 << BANK_W) != DBUF_BANKS) ||
      (DBUF_BANKS > BEATS_PER_LINE * DBUF_SLOTS)) begin : g_bad_geometry
    $error(
        "slv_dbuf: unsupported geometry %0d slots, %0d banks, %0d pipes",
        DBUF_SLOTS,
        DBUF_BANKS,
        NUM_PIPES
    );
  end

  // Per-slot state, indexed by the physical slot {pipe, local index}
  typedef struct packed {
    logic                      allocated;
    logic                      read;
    logic [BEATS_PER_LINE-1:0] written;
    logic                      poison;
    logic                      taken;
    logic                      error_pending;
    logic                      release_wait;
    logic [HOST_W-1:0]         host;
  } slot_state_t;

  function automatic logic [PHYS_W-1:0] phys_of(input logic [SLOT_IDX_W-1:0] slot);
    logic [PHYS_W-1:0] phys;
    phys = PHYS_W'(slot[POOL_W-1:0]);
    if (NUM_PIPES > 1) phys[PHYS_W-1] = slot[SLOT_IDX_W-1];
    return phys;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] global_of(input logic [PHYS_W-1:0] phys);
    logic [SLOT_IDX_W-1:0] slot;
    slot = SLOT_IDX_W'(phys[POOL_W-1:0]);
    if (NUM_PIPES > 1) slot[SLOT_IDX_W-1] = phys[PHYS_W-1];
    return slot;
  endfunction

  function automatic logic pipe_of(input logic [PHYS_W-1:0] phys);
    return (NUM_PIPES > 1) ? phys[PHYS_W-1] : 1'b0;
  endfunction

  // Consecutive beat addresses rotate over the banks, so a slot's two beats and its neighbours differ
  function automatic logic [BANK_IDX_W-1:0] bank_of(input logic [PHYS_W-1:0] phys,
                                                    input logic beat);
    return (DBUF_BANKS > 1) ? BANK_IDX_W'({phys, beat}) : '0;
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [PHYS_W-1:0] phys, input logic beat);
    logic [BEAT_ADDR_W-1:0] address;
    address = {phys, beat};
    return ROW_W'(address >> BANK_W);
  endfunction

  // Take the pipeline of a bank row from its top bit, which is the slot's
  function automatic logic pipe_at(input logic [ROW_W-1:0] row);
    return row[ROW_W-1] && (NUM_PIPES > 1);
  endfunction

  // Serve odd and even hosts on separate DRS lanes
  /* verilator lint_off UNUSEDSIGNAL */  // The lane takes the host's low bit only.
  function automatic logic [LANE_W-1:0] lane_of(input logic [HOST_W-1:0] host);
    return host[LANE_W-1:0] & {LANE_W{DRS_LANES > 1}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Requesters, host ports before memory ports
  logic          [       PORTS-1:0]                                       port_wr_valid_b0;
  dbuf_write_t   [       PORTS-1:0]                                       port_wr_b0;
  logic          [       PORTS-1:0]                                       port_wr_ready_b0;
  logic          [       PORTS-1:0]                                       port_rd_valid_b0;
  dbuf_read_t    [       PORTS-1:0]                                       port_rd_b0;
  logic          [       PORTS-1:0]                                       port_rd_ready_b0;
  dbuf_rdata_t   [       PORTS-1:0]                                       port_rdata_b1;
  logic          [       PORTS-1:0][        PHYS_W-1:0]                   port_wr_phys_b0;
  logic          [       PORTS-1:0][        PHYS_W-1:0]                   port_rd_phys_b0;
  logic          [       PORTS-1:0][    BANK_IDX_W-1:0]                   port_wr_bank_b0;
  logic          [       PORTS-1:0][    BANK_IDX_W-1:0]                   port_rd_bank_b0;
  logic          [       PORTS-1:0][         ROW_W-1:0]                   port_wr_row_b0;
  logic          [       PORTS-1:0][         ROW_W-1:0]                   port_rd_row_b0;
  logic          [       PORTS-1:0][        BEAT_W-1:0]                   port_wr_data_b0;
  logic          [       PORTS-1:0]                                       port_wr_poison_b0;
  logic          [       PORTS-1:0]                                       port_rd_release_b0;
  logic          [       PORTS-1:0][    DBUF_BANKS-1:0]                   port_rd_bank_hit_b0;

  // Banks
  logic          [  DBUF_BANKS-1:0][          ROWS-1:0]                   bank_written;
  logic          [  DBUF_BANKS-1:0][          ROWS-1:0]                   bank_poison;
  logic          [  DBUF_BANKS-1:0][          ROWS-1:0]                   bank_deferred_free;
  logic          [  DBUF_BANKS-1:0][        HOST_W-1:0][        ROWS-1:0] bank_host;
  logic          [  DBUF_BANKS-1:0][         PORTS-1:0]                   bank_rd_written_b0;
  logic          [  DBUF_BANKS-1:0][         PORTS-1:0]                   bank_wr_req_b0;
  logic          [  DBUF_BANKS-1:0][         PORTS-1:0]                   bank_wr_grant_b0;
  logic          [  DBUF_BANKS-1:0][         PORTS-1:0]                   bank_rd_req_b0;
  logic          [  DBUF_BANKS-1:0][         PORTS-1:0]                   bank_rd_grant_b0;
  logic          [  DBUF_BANKS-1:0][        BEAT_W-1:0]                   bank_rdata_b1;

  // Bank event lanes
  logic          [  DBUF_BANKS-1:0]                                       bank_wr_event_valid_b0;
  logic          [  DBUF_BANKS-1:0][         ROW_W-1:0]                   bank_wr_event_row_b0;
  logic          [  DBUF_BANKS-1:0]                                       bank_wr_event_poison_b0;
  logic          [  DBUF_BANKS-1:0]                                       bank_rd_event_valid_b0;
  logic          [  DBUF_BANKS-1:0][         ROW_W-1:0]                   bank_rd_event_row_b0;
  logic          [  DBUF_BANKS-1:0]                                       bank_rd_event_release_b0;
  logic          [  DBUF_BANKS-1:0][          ROWS-1:0]                   bank_wr_row_hit_b0;
  logic          [  DBUF_BANKS-1:0][          ROWS-1:0]                   bank_release_row_hit_b0;

  // Read return
  logic          [       PORTS-1:0]                                       rdata_valid_b1;
  logic          [       PORTS-1:0][    DBUF_BANKS-1:0]                   rdata_bank_b1;
  logic          [  DBUF_BANKS-1:0]                                       bank_rd_poison_b1;

  // Slot state
  slot_state_t   [  DBUF_SLOTS-1:0]                                       slot_q;
  slot_state_t   [  DBUF_SLOTS-1:0]                                       slot_next;
  logic          [       TAG_W-1:0][    DBUF_SLOTS-1:0]                   slot_tag_q;
  logic          [  DBUF_SLOTS-1:0]                                       slot_enable;
  logic          [  DBUF_SLOTS-1:0]                                       slot_alloc_hit;
  slot_alloc_t   [  DBUF_SLOTS-1:0]                                       slot_alloc_record;
  logic          [  DBUF_SLOTS-1:0]                                       slot_release_hit;
  logic          [  DBUF_SLOTS-1:0]                                       slot_trk_release_hit;
  logic          [  DBUF_SLOTS-1:0]                                       slot_release_defer;
  logic          [  DBUF_SLOTS-1:0]                                       slot_deferred_free;
  logic          [  DBUF_SLOTS-1:0][BEATS_PER_LINE-1:0]                   slot_write_hit;
  logic          [  DBUF_SLOTS-1:0]                                       slot_write_poison;
  logic          [  DBUF_SLOTS-1:0]                                       slot_take_hit;
  logic          [  DBUF_SLOTS-1:0]                                       slot_error_clear;
  logic          [  DBUF_SLOTS-1:0]                                       slot_error_start;
  logic          [  DBUF_SLOTS-1:0]                                       slot_candidate_c;
  logic          [  DBUF_SLOTS-1:0]                                       slot_allocated;
  logic          [  DBUF_SLOTS-1:0][BEATS_PER_LINE-1:0]                   slot_written;
  logic          [  DBUF_SLOTS-1:0]                                       slot_error_pending;
  logic          [  DBUF_SLOTS-1:0]                                       slot_poison;
  logic          [      HOST_W-1:0][    DBUF_SLOTS-1:0]                   slot_host;

  // DRS pick lanes, each serving the hosts of its lane, and offers
  logic          [   DRS_LANES-1:0][    DBUF_SLOTS-1:0]                   lane_candidates_c;
  logic          [   DRS_LANES-1:0][    DBUF_SLOTS-1:0]                   lane_grant_c;
  logic          [   DRS_LANES-1:0][        HOST_W-1:0]                   lane_host_c;
  drs_ready_t    [   DRS_LANES-1:0]                                       lane_offer_c;
  logic          [   DRS_LANES-1:0]                                       lane_load_c;
  logic          [   DRS_LANES-1:0][    DBUF_SLOTS-1:0]                   lane_select_c;
  logic          [ (1<<HOST_W)-1:0]                                       host_offer_open_c;
  logic          [   NUM_HOSTS-1:0]                                       drs_offer_load_c;
  drs_ready_t    [   NUM_HOSTS-1:0]                                       drs_offer_next_c;
  logic          [   NUM_HOSTS-1:0]                                       drs_offer_valid_o;
  drs_ready_t    [   NUM_HOSTS-1:0]                                       drs_offer_o;

  // Error records
  logic                                                                   error_pick_valid;
  logic                                                                   error_valid_o;
  error_record_t                                                          error_o;

  // Free accounting
  logic          [FREE_SOURCES-1:0]                                       free_valid_f0;
  logic          [FREE_SOURCES-1:0]                                       free_pipe_f0;
  logic          [FREE_SOURCES-1:0][        HOST_W-1:0]                   free_host_f0;
  logic          [FREE_SOURCES-1:0]                                       free_valid_f1;
  logic          [FREE_SOURCES-1:0]                                       free_pipe_f1;
  logic          [FREE_SOURCES-1:0][        HOST_W-1:0]                   free_host_f1;
  logic          [   NUM_PIPES-1:0][     NUM_HOSTS-1:0][FREE_COUNT_W-1:0] free_count_f1;
  logic          [   NUM_PIPES-1:0][     NUM_HOSTS-1:0][FREE_COUNT_W-1:0] free_count_f2;
  logic          [   NUM_HOSTS-1:0][  BUSY_COUNT_W-1:0]                   busy_count_q;
  logic          [   NUM_HOSTS-1:0][  BUSY_COUNT_W-1:0]                   busy_count_next;
  logic          [   NUM_HOSTS-1:0]                                       busy_next;
  logic          [   NUM_HOSTS-1:0]                                       busy_q;

  // Merge requesters
  assign port_wr_valid_b0       = {mport_dbuf_wr_valid, hport_dbuf_wr_valid};
  assign port_wr_b0             = {mport_dbuf_wr, hport_dbuf_wr};
  assign port_rd_valid_b0       = {mport_dbuf_rd_valid, hport_dbuf_rd_valid};
  assign port_rd_b0             = {mport_dbuf_rd, hport_dbuf_rd};

  assign dbuf_hport_wr_ready    = port_wr_ready_b0[NUM_HOSTS-1:0];
  assign dbuf_mport_wr_ready    = port_wr_ready_b0[PORTS-1:NUM_HOSTS];
  assign dbuf_hport_rd_ready    = port_rd_ready_b0[NUM_HOSTS-1:0];
  assign dbuf_mport_rd_ready    = port_rd_ready_b0[PORTS-1:NUM_HOSTS];
  assign dbuf_hport_rdata_valid = rdata_valid_b1[NUM_HOSTS-1:0];
  assign dbuf_mport_rdata_valid = rdata_valid_b1[PORTS-1:NUM_HOSTS];
  assign dbuf_hport_rdata       = port_rdata_b1[NUM_HOSTS-1:0];
  assign dbuf_mport_rdata       = port_rdata_b1[PORTS-1:NUM_HOSTS];

  // Decode bank and row of each request
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_wr_phys_b0[port]    = phys_of(port_wr_b0[port].slot);
      port_wr_bank_b0[port]    = bank_of(port_wr_phys_b0[port], port_wr_b0[port].beat);
      port_wr_row_b0[port]     = row_of(port_wr_phys_b0[port], port_wr_b0[port].beat);
      port_wr_data_b0[port]    = port_wr_b0[port].data;
      port_wr_poison_b0[port]  = port_wr_b0[port].poison;
      port_rd_phys_b0[port]    = phys_of(port_rd_b0[port].slot);
      port_rd_bank_b0[port]    = bank_of(port_rd_phys_b0[port], port_rd_b0[port].beat);
      port_rd_row_b0[port]     = row_of(port_rd_phys_b0[port], port_rd_b0[port].beat);
      port_rd_release_b0[port] = port_rd_b0[port].release_slot;
      for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
        port_rd_bank_hit_b0[port][bank] = port_rd_valid_b0[port] &&
            (port_rd_bank_b0[port] == BANK_IDX_W'(bank));
      end
    end
  end

  // Arrange the slot bits that the banks look up by row
  always_comb begin
    for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        logic [BEAT_ADDR_W-1:0] address;
        address = BEAT_ADDR_W'(row * DBUF_BANKS + bank);
        bank_written[bank][row] = slot_written[address[BEAT_ADDR_W-1:1]][address[0]];
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        int unsigned phys;
        phys = (row * DBUF_BANKS + bank) >> 1;
        bank_poison[bank][row] = slot_q[phys].poison;
        bank_deferred_free[bank][row] = slot_deferred_free[phys];
        for (int unsigned bit_index = 0; bit_index < HOST_W; bit_index++) begin
          bank_host[bank][bit_index][row] = slot_q[phys].host[bit_index];
        end
      end
    end
  end

  // Route requests to banks, a read only once its beat is written.
  // Each bank looks up the written bit by row rather than by slot, which takes a third of the
  // select depth off the path into the bank arbiter.
  always_comb begin
    for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        bank_wr_req_b0[bank][port] = port_wr_valid_b0[port] &&
            (port_wr_bank_b0[port] == BANK_IDX_W'(bank));
        bank_rd_written_b0[bank][port] = bank_written[bank][port_rd_row_b0[port]];
        bank_rd_req_b0[bank][port] = port_rd_bank_hit_b0[port][bank] &&
            bank_rd_written_b0[bank][port];
      end
    end
  end

  for (genvar bank = 0; bank < DBUF_BANKS; bank++) begin : g_bank
    slv_dbuf_bank #(
        .ROWS      (ROWS),
        .REQUESTERS(PORTS)
    ) u_bank (
        .clk                  (clk),
        .rst_n                (rst_n),
        .bank_wr_req          (bank_wr_req_b0[bank]),
        .bank_wr_row          (port_wr_row_b0),
        .bank_wr_data         (port_wr_data_b0),
        .bank_wr_poison       (port_wr_poison_b0),
        .bank_wr_grant        (bank_wr_grant_b0[bank]),
        .bank_rd_req          (bank_rd_req_b0[bank]),
        .bank_rd_row          (port_rd_row_b0),
        .bank_rd_release      (port_rd_release_b0),
        .bank_rd_grant        (bank_rd_grant_b0[bank]),
        .bank_rdata           (bank_rdata_b1[bank]),
        .bank_wr_event_valid  (bank_wr_event_valid_b0[bank]),
        .bank_wr_event_row    (bank_wr_event_row_b0[bank]),
        .bank_wr_event_poison (bank_wr_event_poison_b0[bank]),
        .bank_rd_event_valid  (bank_rd_event_valid_b0[bank]),
        .bank_rd_event_row    (bank_rd_event_row_b0[bank]),
        .bank_rd_event_release(bank_rd_event_release_b0[bank])
    );
  end

  // Collect grants
  always_comb begin
    port_wr_ready_b0 = '0;
    port_rd_ready_b0 = '0;
    for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
      port_wr_ready_b0 |= bank_wr_grant_b0[bank];
      port_rd_ready_b0 |= bank_rd_grant_b0[bank];
    end
  end

  // Decode each bank's granted write and releasing read to its rows
  always_comb begin
    for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        bank_wr_row_hit_b0[bank][row] = bank_wr_event_valid_b0[bank] &&
            (bank_wr_event_row_b0[bank] == ROW_W'(row));
        bank_release_row_hit_b0[bank][row] = bank_rd_event_valid_b0[bank] &&
            bank_rd_event_release_b0[bank] && (bank_rd_event_row_b0[bank] == ROW_W'(row));
      end
    end
  end

  // Return read data the cycle after the grant, with the poison of the bank's read slot.
  // Keep each port's bank one-hot, because an and-or select of 256 bits maps to far fewer cells
  // than a mux tree on the bank index.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_valid_b1 <= '0;
    end else begin
      rdata_valid_b1 <= port_rd_ready_b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_bank_b1 <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (port_rd_ready_b0[port]) begin
          for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
            rdata_bank_b1[port][bank] <= bank_rd_grant_b0[bank][port];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rd_poison_b1 <= '0;
    end else begin
      for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
        if (bank_rd_event_valid_b0[bank]) begin
          bank_rd_poison_b1[bank] <= bank_poison[bank][bank_rd_event_row_b0[bank]];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_rdata_b1[port] = '0;
      for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
        port_rdata_b1[port].poison |= bank_rd_poison_b1[bank] && rdata_bank_b1[port][bank];
        port_rdata_b1[port].data |= bank_rdata_b1[bank] & {BEAT_W{rdata_bank_b1[port][bank]}};
      end
    end
  end

  // Decode slot events, taking allocations and releases from the slot's own pipeline
  always_comb begin
    for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
      logic pipe;
      pipe = pipe_of(PHYS_W'(phys));
      slot_alloc_hit[phys] = qos_dbuf_alloc_valid[pipe] &&
          (phys_of(qos_dbuf_alloc[pipe].slot) == PHYS_W'(phys));
      slot_alloc_record[phys] = qos_dbuf_alloc[pipe];
      slot_trk_release_hit[phys] = trk_dbuf_release_valid[pipe] &&
          (phys_of(trk_dbuf_release_slot[pipe]) == PHYS_W'(phys));
      slot_release_hit[phys] = slot_trk_release_hit[phys];
      slot_write_hit[phys] = '0;
      slot_write_poison[phys] = 1'b0;

      // Take writes and releases from the row decode of the bank that holds the beat
      for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
        logic [BANK_IDX_W-1:0] bank;
        logic [     ROW_W-1:0] row;
        bank = bank_of(PHYS_W'(phys), 1'(beat));
        row  = row_of(PHYS_W'(phys), 1'(beat));
        if (bank_wr_row_hit_b0[bank][row]) begin
          slot_write_hit[phys][beat] = 1'b1;
          slot_write_poison[phys] |= bank_wr_event_poison_b0[bank];
        end
        slot_release_hit[phys] |= bank_release_row_hit_b0[bank][row];
      end
      slot_take_hit[phys] = 1'b0;
      for (int unsigned lane = 0; lane < DRS_LANES; lane++) begin
        slot_take_hit[phys] |= lane_load_c[lane] && lane_grant_c[lane][phys];
      end
    end
  end

  // Build next slot state
  always_comb begin
    for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
      slot_next[phys] = slot_q[phys];
      slot_error_start[phys] = slot_q[phys].allocated && slot_q[phys].read &&
          !(&slot_q[phys].written) && (&(slot_q[phys].written | slot_write_hit[phys])) &&
          (slot_q[phys].poison || slot_write_poison[phys]);

      // Hold the release of a write line the host port is still filling, because its beats
      // follow the grant and may trail a refusal
      slot_release_defer[phys] = slot_trk_release_hit[phys] && !slot_q[phys].read &&
          !(&(slot_q[phys].written | slot_write_hit[phys]));
      slot_deferred_free[phys] = slot_q[phys].release_wait &&
          (&(slot_q[phys].written | slot_write_hit[phys]));

      if (slot_alloc_hit[phys]) begin
        // Keep a write of the same cycle, because the host port writes from the cycle after grant
        slot_next[phys].allocated     = 1'b1;
        slot_next[phys].read          = slot_alloc_record[phys].read;
        slot_next[phys].written       = slot_write_hit[phys];
        slot_next[phys].poison        = slot_write_poison[phys];
        slot_next[phys].taken         = 1'b0;
        slot_next[phys].error_pending = 1'b0;
        slot_next[phys].release_wait  = 1'b0;
        slot_next[phys].host          = slot_alloc_record[phys].host;
      end else if (slot_release_defer[phys]) begin
        slot_next[phys].written      = slot_q[phys].written | slot_write_hit[phys];
        slot_next[phys].poison       = slot_q[phys].poison | slot_write_poison[phys];
        slot_next[phys].release_wait = 1'b1;
      end else if (slot_release_hit[phys] || slot_deferred_free[phys]) begin
        slot_next[phys].allocated     = 1'b0;
        slot_next[phys].written       = '0;
        slot_next[phys].poison        = 1'b0;
        slot_next[phys].taken         = 1'b0;
        slot_next[phys].error_pending = 1'b0;
        slot_next[phys].release_wait  = 1'b0;
      end else begin
        slot_next[phys].written = slot_q[phys].written | slot_write_hit[phys];
        slot_next[phys].poison = slot_q[phys].poison | slot_write_poison[phys];
        slot_next[phys].taken = slot_q[phys].taken | slot_take_hit[phys];
        slot_next[phys].error_pending = (slot_q[phys].error_pending && !slot_error_clear[phys]) ||
            slot_error_start[phys];
      end

      slot_enable[phys] = slot_alloc_hit[phys] || slot_release_hit[phys] ||
          slot_deferred_free[phys] ||
          (slot_write_hit[phys] != '0) || slot_take_hit[phys] || slot_error_clear[phys];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
        if (slot_enable[phys]) begin
          slot_q[phys] <= slot_next[phys];
        end
      end
    end
  end

  // Store tags apart, because only a picked slot's tag is read
  always_ff @(posedge clk) begin
    for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
      if (slot_alloc_hit[phys]) begin
        for (int unsigned bit_index = 0; bit_index < TAG_W; bit_index++) begin
          slot_tag_q[bit_index][phys] <= slot_alloc_record[phys].tag[bit_index];
        end
      end
    end
  end

  // Flatten slot state for lookups
  // A read line is a DRS candidate once complete, untaken and its poison record sent.
  always_comb begin
    for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
      slot_allocated[phys]     = slot_q[phys].allocated;
      slot_written[phys]       = slot_q[phys].written;
      slot_error_pending[phys] = slot_q[phys].error_pending;
      slot_poison[phys]        = slot_q[phys].poison;
      for (int unsigned bit_index = 0; bit_index < HOST_W; bit_index++) begin
        slot_host[bit_index][phys] = slot_q[phys].host[bit_index];
      end
      slot_candidate_c[phys] = slot_q[phys].allocated && slot_q[phys].read &&
          (&slot_q[phys].written) && !slot_q[phys].taken && !slot_q[phys].error_pending;
    end
  end

  // Offer the lowest free slot of each pool to the grant stage
  // The grant of the cycle before is allocated only now, so its slot is left out of the offer.
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pool
    logic [POOL_SLOTS-1:0] pool_free;
    logic [    POOL_W-1:0] pool_idx;
    logic [    PHYS_W-1:0] pool_phys;

    assign pool_free = ~slot_allocated[pipe*POOL_SLOTS+:POOL_SLOTS]
        & ~slot_alloc_hit[pipe*POOL_SLOTS+:POOL_SLOTS];

    /* verilator lint_off PINCONNECTEMPTY */  // The offer needs the index only.
    slv_ffs #(
        .N(POOL_SLOTS)
    ) u_free_ffs (
        .ffs_in    (pool_free),
        .ffs_valid (dbuf_qos_slot_valid[pipe]),
        .ffs_idx   (pool_idx),
        .ffs_onehot()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign pool_phys = PHYS_W'(pipe * POOL_SLOTS) | PHYS_W'(pool_idx);
    assign dbuf_qos_slot[pipe] = global_of(pool_phys);
  end

  // Slot state seen by the memory ports
  always_comb begin
    dbuf_mport_slot_ready  = '0;
    dbuf_mport_slot_poison = '0;
    for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
      dbuf_mport_slot_ready[global_of(PHYS_W'(phys))] = slot_q[phys].allocated &&
          (&slot_q[phys].written);
      dbuf_mport_slot_poison[global_of(PHYS_W'(phys))] = slot_q[phys].poison;
    end
  end

  // Pick one DRS candidate per lane among the slots of the lane's hosts that have no offer
  assign host_offer_open_c = (1 << HOST_W)'(~drs_offer_valid_o);

  for (genvar lane = 0; lane < DRS_LANES; lane++) begin : g_drs_lane
    logic [PHYS_W-1:0] lane_idx_c;
    logic              lane_pick_valid_c;
    logic              lane_advance_c;

    always_comb begin
      for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
        lane_candidates_c[lane][phys] = slot_candidate_c[phys] &&
            (lane_of(slot_q[phys].host) == LANE_W'(lane)) && host_offer_open_c[slot_q[phys].host];
      end
    end

    slv_rr_arb #(
        .N(DBUF_SLOTS)
    ) u_drs_arb (
        .clk            (clk),
        .rst_n          (rst_n),
        .arb_req        (lane_candidates_c[lane]),
        .arb_advance    (lane_advance_c),
        .arb_grant      (lane_grant_c[lane]),
        .arb_grant_idx  (lane_idx_c),
        .arb_grant_valid(lane_pick_valid_c)
    );

    // Lend lane 0's read path to the poison record, which holds the lane's pick for that cycle
    if (lane == 0) begin : g_shared_read
      assign lane_select_c[lane] = slot_error_clear |
          (lane_grant_c[lane] & {DBUF_SLOTS{!error_pick_valid}});
      assign lane_advance_c = !error_pick_valid;
    end else begin : g_own_read
      assign lane_select_c[lane] = lane_grant_c[lane];
      assign lane_advance_c = 1'b1;
    end

    assign lane_load_c[lane] = lane_pick_valid_c && lane_advance_c;

    // Read the picked slot's host, tag and poison through the lane's own one-hot read path
    always_comb begin
      lane_offer_c[lane] = '0;
      lane_host_c[lane]  = '0;
      lane_offer_c[lane].slot = global_of(lane_idx_c);
      for (int unsigned phys = 0; phys < DBUF_SLOTS; phys++) begin
        lane_offer_c[lane].poison |= slot_poison[phys] && lane_select_c[lane][phys];
        for (int unsigned bit_index = 0; bit_index < HOST_W; bit_index++) begin
          lane_host_c[lane][bit_index] |= slot_host[bit_index][phys] && lane_select_c[lane][phys];
        end
        for (int unsigned bit_index = 0; bit_index < TAG_W; bit_index++) begin
          lane_offer_c[lane].tag[bit_index] |= slot_tag_q[bit_index][phys] &&
              lane_select_c[lane][phys];
        end
      end
      if ((DRS_LANES > 1) && (lane != 0)) lane_host_c[lane][LANE_W-1:0] = LANE_W'(lane);
    end
  end

  // Register a lane's pick as its host's offer, marking the slot taken, so the pick reaches no
  // host port logic in its own cycle. An offer lasts until the port takes it.
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      logic [LANE_W-1:0] lane;
      lane = lane_of(HOST_W'(host));
      drs_offer_load_c[host] = lane_load_c[lane] && (lane_host_c[lane] == HOST_W'(host));
      drs_offer_next_c[host] = lane_offer_c[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_offer_valid_o <= '0;
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (drs_offer_load_c[host] || hport_dbuf_drs_take[host]) begin
          drs_offer_valid_o[host] <= drs_offer_load_c[host];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drs_offer_o <= '0;
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (drs_offer_load_c[host]) begin
          drs_offer_o[host] <= drs_offer_next_c[host];
        end
      end
    end
  end

  assign dbuf_hport_drs_valid = drs_offer_valid_o;
  assign dbuf_hport_drs       = drs_offer_o;

  // Report each poisoned read line once, lowest slot first
  /* verilator lint_off PINCONNECTEMPTY */  // The record reads its slot by the one-hot pick.
  slv_ffs #(
      .N(DBUF_SLOTS)
  ) u_error_ffs (
      .ffs_in    (slot_error_pending),
      .ffs_valid (error_pick_valid),
      .ffs_idx   (),
      .ffs_onehot(slot_error_clear)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_o <= 1'b0;
    end else begin
      error_valid_o <= error_pick_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_o <= '0;
    end else if (error_pick_valid) begin
      error_o.code     <= ERR_POISON_READ;
      error_o.host     <= lane_host_c[0];
      error_o.tag      <= lane_offer_c[0].tag;
      error_o.mport    <= '0;
      error_o.mem_line <= '0;
    end
  end

  assign dbuf_ras_error_valid = error_valid_o;
  assign dbuf_ras_error       = error_o;

  // Collect frees on their lanes, tracker releases first, then releasing reads and the beats
  // that complete a held release, one lane of each per bank
  always_comb begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      logic [POOL_W-1:0] index;
      index = trk_dbuf_release_slot[pipe][POOL_W-1:0];
      free_valid_f0[pipe] = trk_dbuf_release_valid[pipe] &&
          !(|slot_release_defer[pipe*POOL_SLOTS+:POOL_SLOTS]);
      free_pipe_f0[pipe] = 1'(pipe);
      for (int unsigned bit_index = 0; bit_index < HOST_W; bit_index++) begin
        free_host_f0[pipe][bit_index] = slot_host[bit_index][PHYS_W'(pipe*POOL_SLOTS)|PHYS_W'(index)];
      end
    end
    for (int unsigned bank = 0; bank < DBUF_BANKS; bank++) begin
      free_valid_f0[NUM_PIPES+bank] = bank_rd_event_valid_b0[bank] &&
          bank_rd_event_release_b0[bank];
      free_pipe_f0[NUM_PIPES+bank] = pipe_at(bank_rd_event_row_b0[bank]);
      for (int unsigned bit_index = 0; bit_index < HOST_W; bit_index++) begin
        free_host_f0[NUM_PIPES+bank][bit_index] =
            bank_host[bank][bit_index][bank_rd_event_row_b0[bank]];
        free_host_f0[NUM_PIPES+DBUF_BANKS+bank][bit_index] =
            bank_host[bank][bit_index][bank_wr_event_row_b0[bank]];
      end
      free_valid_f0[NUM_PIPES+DBUF_BANKS+bank] = bank_wr_event_valid_b0[bank] &&
          bank_deferred_free[bank][bank_wr_event_row_b0[bank]];
      free_pipe_f0[NUM_PIPES+DBUF_BANKS+bank] = pipe_at(bank_wr_event_row_b0[bank]);
    end
  end

  // Register each free with its owner, then count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_f1 <= '0;
    end else begin
      free_valid_f1 <= free_valid_f0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pipe_f1 <= '0;
      free_host_f1 <= '0;
    end else begin
      for (int unsigned source = 0; source < FREE_SOURCES; source++) begin
        if (free_valid_f0[source]) begin
          free_pipe_f1[source] <= free_pipe_f0[source];
          free_host_f1[source] <= free_host_f0[source];
        end
      end
    end
  end

  always_comb begin
    free_count_f1 = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        for (int unsigned source = 0; source < FREE_SOURCES; source++) begin
          free_count_f1[pipe][host] += FREE_COUNT_W'(free_valid_f1[source] &&
              (free_pipe_f1[source] == 1'(pipe)) && (free_host_f1[source] == HOST_W'(host)));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_f2 <= '0;
    end else begin
      free_count_f2 <= free_count_f1;
    end
  end

  assign dbuf_qos_slot_free_count = free_count_f2;

  // Count each host's slots, adding grants and taking off the frees counted for the grant stage.
  // The frees arrive a cycle after the slot empties, so busy still falls a cycle after the last
  // free, which errs on the safe side for port reset.
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      busy_count_next[host] = busy_count_q[host];
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        busy_count_next[host] += BUSY_COUNT_W'(qos_dbuf_alloc_valid[pipe] &&
            (qos_dbuf_alloc[pipe].host == HOST_W'(host)));
        busy_count_next[host] -= BUSY_COUNT_W'(free_count_f1[pipe][host]);
      end
      busy_next[host] = (busy_count_next[host] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count_q <= '0;
    end else begin
      busy_count_q <= busy_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_next;
    end
  end

  assign dbuf_hport_busy = busy_q;

endmodule
