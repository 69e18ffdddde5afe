// Gate-level reset and port test

`timescale 1ns / 1ps

module slv_gate_reset_tb;
  import slv_pkg::*;

  // Reduced build
  localparam int NUM_HOSTS = 2;
  localparam int NUM_MPORTS = 2;
  localparam int BLOCK_SHIFT = 28;
  localparam int LINE_BLOCK_SHIFT = BLOCK_SHIFT - LINE_SHIFT;

  localparam int REQ_W = $bits(req_msg_t);
  localparam int RWD_W = $bits(rwd_msg_t);
  localparam int BIRSP_W = $bits(birsp_msg_t);
  localparam int NDR_W = $bits(ndr_msg_t);
  localparam int DRS_W = $bits(drs_msg_t);
  localparam int BISNP_W = $bits(bisnp_msg_t);
  localparam int AX_W = $bits(axi_ax_t);
  localparam int W_W = $bits(axi_w_t);
  localparam int B_W = $bits(axi_b_t);
  localparam int R_W = $bits(axi_r_t);

  // Run limits
  localparam int RESET_CYCLES = 16;
  localparam int INIT_LIMIT = 20000;
  localparam int MAX_CYCLES = 40000;
  localparam int QUEUE_DEPTH = 32;
  localparam int MAX_IN_FLIGHT = 6;
  localparam int MEM_LINES = 32;

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_PARAM_PORTS = 16'h004;
  localparam logic [15:0] REG_PARAM_POOLS = 16'h008;
  localparam logic [15:0] REG_PARAM_BLOCKS = 16'h00C;
  localparam logic [15:0] REG_STATUS = 16'h010;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] REG_CMD = 16'h040;
  localparam logic [15:0] REG_CMD_COUNT = 16'h044;
  localparam logic [15:0] REG_EVENT = 16'h048;
  localparam logic [15:0] REG_EVENT_COUNT = 16'h04C;
  localparam logic [15:0] REG_EVENT_OVERFLOW = 16'h050;
  localparam logic [15:0] REG_ERROR_LO = 16'h054;
  localparam logic [15:0] REG_ERROR_HI = 16'h058;
  localparam logic [15:0] REG_ERROR_COUNT = 16'h05C;
  localparam logic [15:0] REG_ERROR_OVERFLOW = 16'h060;
  localparam logic [15:0] REG_PORT_RESET = 16'h080;
  localparam logic [15:0] REG_PORT_RESET_ACTIVE = 16'h084;
  localparam logic [15:0] REG_SCRUB_CTRL = 16'h0A0;
  localparam logic [15:0] REG_SCRUB_INTERVAL = 16'h0A4;
  localparam logic [15:0] REG_SCRUB_START_LO = 16'h0A8;
  localparam logic [15:0] REG_SCRUB_START_HI = 16'h0AC;
  localparam logic [15:0] REG_SCRUB_END_LO = 16'h0B0;
  localparam logic [15:0] REG_SCRUB_END_HI = 16'h0B4;
  localparam logic [15:0] REG_SCRUB_POSITION_LO = 16'h0B8;
  localparam logic [15:0] REG_SCRUB_POSITION_HI = 16'h0BC;
  localparam logic [15:0] REG_LOAD_THRESHOLD0 = 16'h0C0;
  localparam logic [15:0] REG_RANGE_HPA_BASE_LO = 16'h100;
  localparam logic [15:0] REG_RANGE_HPA_BASE_HI = 16'h104;
  localparam logic [15:0] REG_RANGE_HPA_LIMIT_LO = 16'h108;
  localparam logic [15:0] REG_RANGE_HPA_LIMIT_HI = 16'h10C;
  localparam logic [15:0] REG_RANGE_DPA_BASE = 16'h110;
  localparam logic [15:0] REG_RANGE_ENABLE = 16'h114;
  localparam logic [15:0] REG_RANGE_SELECT = 16'h118;
  localparam logic [15:0] REG_RANGE_COMMIT = 16'h11C;
  localparam logic [15:0] REG_QOS_BASE = 16'h200;
  localparam logic [15:0] REG_PORT_ERR_BASE = 16'h300;
  localparam logic [15:0] REG_RANGE_BASE = 16'h400;

  // Register field values
  localparam logic [31:0] DEVICE_ID = 32'h534C5601;
  localparam logic [31:0] IRQ_EVENT = 32'h01;
  localparam logic [31:0] IRQ_ERROR = 32'h02;
  localparam logic [31:0] IRQ_CMD_DONE = 32'h04;
  localparam logic [31:0] IRQ_RANGE_REFUSED = 32'h08;
  localparam logic [31:0] IRQ_QOS_REFUSED = 32'h10;
  localparam logic [3:0] EVENT_QOS_REFUSED = 4'd6;
  localparam logic [3:0] COMMIT_ACCEPTED = 4'd0;
  localparam logic [3:0] COMMIT_HPA_OVERLAP = 4'd1;
  localparam logic [3:0] COMMIT_DPA_OVERLAP = 4'd2;
  localparam logic [3:0] COMMIT_BAD_HOST = 4'd4;
  localparam logic [3:0] COMMIT_BAD_BOUNDS = 4'd5;

  // Ports of the device
  logic clk;
  logic rst_n;

  logic [NUM_HOSTS-1:0] lnk_slv_req_valid;
  logic [NUM_HOSTS-1:0] slv_lnk_req_ready;
  logic [NUM_HOSTS*REQ_W-1:0] lnk_slv_req_msg;
  logic [NUM_HOSTS-1:0] slv_lnk_req_credit;
  logic [NUM_HOSTS-1:0] lnk_slv_rwd_valid;
  logic [NUM_HOSTS-1:0] slv_lnk_rwd_ready;
  logic [NUM_HOSTS*RWD_W-1:0] lnk_slv_rwd_msg;
  logic [NUM_HOSTS-1:0] slv_lnk_rwd_credit;
  logic [NUM_HOSTS-1:0] lnk_slv_birsp_valid;
  logic [NUM_HOSTS-1:0] slv_lnk_birsp_ready;
  logic [NUM_HOSTS*BIRSP_W-1:0] lnk_slv_birsp_msg;
  logic [NUM_HOSTS-1:0] slv_lnk_birsp_credit;
  logic [NUM_HOSTS-1:0] slv_lnk_ndr_valid;
  logic [NUM_HOSTS-1:0] lnk_slv_ndr_ready;
  logic [NUM_HOSTS*NDR_W-1:0] slv_lnk_ndr_msg;
  logic [NUM_HOSTS-1:0] lnk_slv_ndr_credit;
  logic [NUM_HOSTS-1:0] slv_lnk_drs_valid;
  logic [NUM_HOSTS-1:0] lnk_slv_drs_ready;
  logic [NUM_HOSTS*DRS_W-1:0] slv_lnk_drs_msg;
  logic [NUM_HOSTS-1:0] lnk_slv_drs_credit;
  logic [NUM_HOSTS-1:0] slv_lnk_bisnp_valid;
  logic [NUM_HOSTS-1:0] lnk_slv_bisnp_ready;
  logic [NUM_HOSTS*BISNP_W-1:0] slv_lnk_bisnp_msg;
  logic [NUM_HOSTS-1:0] lnk_slv_bisnp_credit;
  logic [NUM_HOSTS-1:0] lnk_slv_port_reset_req;
  logic [NUM_HOSTS-1:0] slv_lnk_port_reset_active;

  logic [NUM_MPORTS-1:0] slv_mem_aw_valid;
  logic [NUM_MPORTS-1:0] mem_slv_aw_ready;
  logic [NUM_MPORTS*AX_W-1:0] slv_mem_aw;
  logic [NUM_MPORTS-1:0] slv_mem_w_valid;
  logic [NUM_MPORTS-1:0] mem_slv_w_ready;
  logic [NUM_MPORTS*W_W-1:0] slv_mem_w;
  logic [NUM_MPORTS-1:0] mem_slv_b_valid;
  logic [NUM_MPORTS-1:0] slv_mem_b_ready;
  logic [NUM_MPORTS*B_W-1:0] mem_slv_b;
  logic [NUM_MPORTS-1:0] slv_mem_ar_valid;
  logic [NUM_MPORTS-1:0] mem_slv_ar_ready;
  logic [NUM_MPORTS*AX_W-1:0] slv_mem_ar;
  logic [NUM_MPORTS-1:0] mem_slv_r_valid;
  logic [NUM_MPORTS-1:0] slv_mem_r_ready;
  logic [NUM_MPORTS*R_W-1:0] mem_slv_r;

  logic apb_slv_psel;
  logic apb_slv_penable;
  logic apb_slv_pwrite;
  logic [APB_ADDR_W-1:0] apb_slv_paddr;
  logic [APB_DATA_W-1:0] apb_slv_pwdata;
  logic [APB_DATA_W-1:0] slv_apb_prdata;
  logic slv_apb_pready;
  logic slv_apb_pslverr;
  logic slv_irq;

  // Device under test, the netlist or the RTL of the reduced build
`ifdef SLV_GATE_NETLIST
  slv_top u_dut (.*);
`else
  slv_top #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_MPORTS (NUM_MPORTS),
      .TRK_ENTRIES(64),
      .DBUF_SLOTS (64),
      .DBUF_BANKS (2),
      .SF_SETS    (64),
      .BIT_ENTRIES(8),
      .RWD_RESERVE(4),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_dut (
      .*
  );
`endif

  // Verdict
  int failures;
  string first_failure;
  int checks;
  int cycle;

  task automatic fail(input string reason);
    if (failures == 0) first_failure = reason;
    failures++;
    $display("gate: ERROR at cycle %0d: %s", cycle, reason);
  endtask

  task automatic finish_run();
    if (failures == 0) begin
      $display("PASS slv_gate_reset_tb: %0d checks, %0d cycles", checks, cycle);
    end else begin
      $display("FAIL slv_gate_reset_tb: %0d of %0d checks failed, first: %s", failures, checks,
               first_failure);
    end
    $finish;
  endtask

  // Clock and cycle watchdog
  initial clk = 1'b0;
  always #1 clk = !clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Flush the log often, because a netlist run is slow
    if (cycle % 100 == 0) $fflush();
    if (cycle == MAX_CYCLES) begin
      fail($sformatf("cycle watchdog: the test did not end in %0d cycles", MAX_CYCLES));
      finish_run();
    end
  end

  // Host side state, indexed by host
  logic [REQ_W-1:0] req_queue[NUM_HOSTS*QUEUE_DEPTH];
  logic req_queue_answered[NUM_HOSTS*QUEUE_DEPTH];
  int req_head[NUM_HOSTS];
  int req_tail[NUM_HOSTS];
  int req_sent[NUM_HOSTS];
  logic [RWD_W-1:0] rwd_queue[NUM_HOSTS*QUEUE_DEPTH];
  logic [BEAT_W-1:0] rwd_queue_high[NUM_HOSTS*QUEUE_DEPTH];
  logic rwd_queue_answered[NUM_HOSTS*QUEUE_DEPTH];
  int rwd_head[NUM_HOSTS];
  int rwd_tail[NUM_HOSTS];
  int rwd_beat[NUM_HOSTS];
  int rwd_sent[NUM_HOSTS];
  logic [BIRSP_W-1:0] birsp_queue[NUM_HOSTS*QUEUE_DEPTH];
  int birsp_head[NUM_HOSTS];
  int birsp_tail[NUM_HOSTS];
  int birsp_sent[NUM_HOSTS];
  int in_flight[NUM_HOSTS];
  logic req_active[NUM_HOSTS];
  logic rwd_active[NUM_HOSTS];
  logic birsp_active[NUM_HOSTS];

  int req_credit[NUM_HOSTS];
  int rwd_credit[NUM_HOSTS];
  int birsp_credit[NUM_HOSTS];
  int req_credit_total[NUM_HOSTS];
  int rwd_credit_total[NUM_HOSTS];
  int birsp_credit_total[NUM_HOSTS];
  int first_credit_cycle;
  int first_ready_cycle;

  // Link side credits granted to the device
  int ndr_grant_pending[NUM_HOSTS];
  int drs_grant_pending[NUM_HOSTS];
  int bisnp_grant_pending[NUM_HOSTS];
  int ndr_device_credit[NUM_HOSTS];
  int drs_device_credit[NUM_HOSTS];
  int bisnp_device_credit[NUM_HOSTS];
  logic link_open[NUM_HOSTS];
  int link_open_cycle[NUM_HOSTS];
  int link_first_grant_cycle[NUM_HOSTS];

  // Expected responses, indexed by host and tag
  logic expect_pending[NUM_HOSTS*NUM_TAGS];
  logic [STATUS_W-1:0] expect_status[NUM_HOSTS*NUM_TAGS];
  int ndr_seen[NUM_HOSTS];
  logic ndr_stalled[NUM_HOSTS];
  logic [NDR_W-1:0] ndr_stalled_msg[NUM_HOSTS];
  int unexpected_device_messages;
  int ndr_stall_count;

  // Memory side state
  int aw_count;
  int w_count;
  int ar_count;
  logic [NUM_MPORTS-1:0] b_pending;
  logic [AXI_ID_W-1:0] b_id[NUM_MPORTS];
  int r_beats_left[NUM_MPORTS];
  logic [AXI_ID_W-1:0] r_id[NUM_MPORTS];
  logic [2*AXI_DATA_W-1:0] r_line[NUM_MPORTS];
  logic [MEM_ADDR_W-1:0] aw_addr[NUM_MPORTS];
  logic [2*AXI_DATA_W-1:0] w_line[NUM_MPORTS];
  int w_beat[NUM_MPORTS];
  logic aw_held[NUM_MPORTS];
  logic mem_valid[NUM_MPORTS*MEM_LINES];
  logic [MEM_ADDR_W-1:0] mem_addr[NUM_MPORTS*MEM_LINES];
  logic [2*AXI_DATA_W-1:0] mem_data[NUM_MPORTS*MEM_LINES];

  // Output check
  logic check_known_on;
  string known_phase;
  string first_unknown;

  task automatic check_known(input string name, input logic [7:0] value, input int width);
    for (int index = 0; index < width; index++) begin
      if (value[index] !== 1'b0 && value[index] !== 1'b1 && first_unknown == "") begin
        first_unknown = $sformatf("%s[%0d]", name, index);
        fail($sformatf(
             "%s is %b %s, the first control output found unknown",
             first_unknown,
             value[index],
             known_phase
             ));
      end
    end
  endtask

  task automatic check_controls();
    checks++;
    check_known("slv_lnk_req_ready", 8'(slv_lnk_req_ready), NUM_HOSTS);
    check_known("slv_lnk_req_credit", 8'(slv_lnk_req_credit), NUM_HOSTS);
    check_known("slv_lnk_rwd_ready", 8'(slv_lnk_rwd_ready), NUM_HOSTS);
    check_known("slv_lnk_rwd_credit", 8'(slv_lnk_rwd_credit), NUM_HOSTS);
    check_known("slv_lnk_birsp_ready", 8'(slv_lnk_birsp_ready), NUM_HOSTS);
    check_known("slv_lnk_birsp_credit", 8'(slv_lnk_birsp_credit), NUM_HOSTS);
    check_known("slv_lnk_ndr_valid", 8'(slv_lnk_ndr_valid), NUM_HOSTS);
    check_known("slv_lnk_drs_valid", 8'(slv_lnk_drs_valid), NUM_HOSTS);
    check_known("slv_lnk_bisnp_valid", 8'(slv_lnk_bisnp_valid), NUM_HOSTS);
    check_known("slv_lnk_port_reset_active", 8'(slv_lnk_port_reset_active), NUM_HOSTS);
    check_known("slv_mem_aw_valid", 8'(slv_mem_aw_valid), NUM_MPORTS);
    check_known("slv_mem_w_valid", 8'(slv_mem_w_valid), NUM_MPORTS);
    check_known("slv_mem_b_ready", 8'(slv_mem_b_ready), NUM_MPORTS);
    check_known("slv_mem_ar_valid", 8'(slv_mem_ar_valid), NUM_MPORTS);
    check_known("slv_mem_r_ready", 8'(slv_mem_r_ready), NUM_MPORTS);
    check_known("slv_apb_pready", 8'(slv_apb_pready), 1);
    check_known("slv_apb_pslverr", 8'(slv_apb_pslverr), 1);
    check_known("slv_irq", 8'(slv_irq), 1);
  endtask

  // Drive every input at the falling edge and sample the outputs just after it
  always @(negedge clk) begin : drive_and_sample
    rwd_msg_t rwd;
    ndr_msg_t ndr;
    axi_ax_t ax;
    axi_w_t w;
    axi_b_t b;
    axi_r_t r;
    int slot;
    int found;

    // Drive the host ports from the state left by the last sample
    for (int host = 0; host < NUM_HOSTS; host++) begin
      slot = host * QUEUE_DEPTH + req_head[host] % QUEUE_DEPTH;
      if (!req_active[host] && req_head[host] != req_tail[host] && req_credit[host] > 0
          && (req_queue_answered[slot] == 1'b0 || in_flight[host] < MAX_IN_FLIGHT)) begin
        req_active[host] = 1'b1;
      end
      lnk_slv_req_valid[host] = req_active[host];
      lnk_slv_req_msg[host*REQ_W+:REQ_W] = req_active[host] ? req_queue[slot] : '0;

      slot = host * QUEUE_DEPTH + rwd_head[host] % QUEUE_DEPTH;
      if (!rwd_active[host] && rwd_head[host] != rwd_tail[host] && rwd_credit[host] > 0
          && (rwd_queue_answered[slot] == 1'b0 || in_flight[host] < MAX_IN_FLIGHT)) begin
        rwd_active[host] = 1'b1;
        rwd_beat[host]   = 0;
      end
      rwd = rwd_queue[slot];
      if (rwd_beat[host] == 1) begin
        rwd.last = 1'b1;
        rwd.data = rwd_queue_high[slot];
      end
      lnk_slv_rwd_valid[host] = rwd_active[host];
      lnk_slv_rwd_msg[host*RWD_W+:RWD_W] = rwd_active[host] ? rwd : '0;

      slot = host * QUEUE_DEPTH + birsp_head[host] % QUEUE_DEPTH;
      if (!birsp_active[host] && birsp_head[host] != birsp_tail[host]
          && birsp_credit[host] > 0) begin
        birsp_active[host] = 1'b1;
      end
      lnk_slv_birsp_valid[host] = birsp_active[host];
      lnk_slv_birsp_msg[host*BIRSP_W+:BIRSP_W] = birsp_active[host] ? birsp_queue[slot] : '0;

      // Stall NDR one cycle in four to see the device hold it
      lnk_slv_ndr_ready[host] = (cycle % 4) != 3;
      lnk_slv_drs_ready[host] = 1'b1;
      lnk_slv_bisnp_ready[host] = 1'b1;

      // Grant link credits only from the cycle after the port's first REQ credit
      lnk_slv_ndr_credit[host] = link_open[host] && ndr_grant_pending[host] > 0;
      lnk_slv_drs_credit[host] = link_open[host] && drs_grant_pending[host] > 0;
      lnk_slv_bisnp_credit[host] = link_open[host] && bisnp_grant_pending[host] > 0;
      if (link_first_grant_cycle[host] < 0 && (lnk_slv_ndr_credit[host]
          || lnk_slv_drs_credit[host] || lnk_slv_bisnp_credit[host])) begin
        link_first_grant_cycle[host] = cycle;
      end
    end

    // Drive the memory ports
    for (int port = 0; port < NUM_MPORTS; port++) begin
      mem_slv_aw_ready[port] = !aw_held[port];
      mem_slv_w_ready[port] = aw_held[port] && !b_pending[port];
      mem_slv_ar_ready[port] = r_beats_left[port] == 0;
      b.id = b_id[port];
      b.resp = AXI_RESP_OKAY;
      mem_slv_b_valid[port] = b_pending[port];
      mem_slv_b[port*B_W+:B_W] = b_pending[port] ? b : '0;
      r.id = r_id[port];
      r.data = (r_beats_left[port] == 1) ? r_line[port][AXI_DATA_W+:AXI_DATA_W]
          : r_line[port][0+:AXI_DATA_W];
      r.resp = AXI_RESP_OKAY;
      r.last = r_beats_left[port] == 1;
      mem_slv_r_valid[port] = r_beats_left[port] > 0;
      mem_slv_r[port*R_W+:R_W] = (r_beats_left[port] > 0) ? r : '0;
    end

    // Let the netlist settle
    #0.2;
    if (check_known_on) check_controls();

    for (int host = 0; host < NUM_HOSTS; host++) begin
      // Count the device's credits and the first open cycle
      if (slv_lnk_req_credit[host] === 1'b1 && !link_open[host]) begin
        link_open[host] = 1'b1;
        link_open_cycle[host] = cycle;
      end
      if (slv_lnk_req_credit[host] === 1'b1) begin
        req_credit[host]++;
        req_credit_total[host]++;
      end
      if (slv_lnk_rwd_credit[host] === 1'b1) begin
        rwd_credit[host]++;
        rwd_credit_total[host]++;
      end
      if (slv_lnk_birsp_credit[host] === 1'b1) begin
        birsp_credit[host]++;
        birsp_credit_total[host]++;
      end
      if (first_credit_cycle < 0 && (slv_lnk_req_credit[host] === 1'b1
          || slv_lnk_rwd_credit[host] === 1'b1 || slv_lnk_birsp_credit[host] === 1'b1)) begin
        first_credit_cycle = cycle;
      end
      if (first_ready_cycle < 0 && (slv_lnk_req_ready[host] === 1'b1
          || slv_lnk_rwd_ready[host] === 1'b1 || slv_lnk_birsp_ready[host] === 1'b1)) begin
        first_ready_cycle = cycle;
      end
      if (req_credit[host] > REQ_CREDITS || rwd_credit[host] > RWD_CREDITS
          || birsp_credit[host] > BIRSP_CREDITS) begin
        fail($sformatf(
             "host %0d holds more credits than the device grants (REQ %0d RWD %0d BIRSP %0d)",
             host,
             req_credit[host],
             rwd_credit[host],
             birsp_credit[host]
             ));
      end

      // Send REQ
      if (lnk_slv_req_valid[host] && slv_lnk_req_ready[host] === 1'b1) begin
        slot = host * QUEUE_DEPTH + req_head[host] % QUEUE_DEPTH;
        if (req_queue_answered[slot]) in_flight[host]++;
        req_head[host]++;
        req_sent[host]++;
        req_credit[host]--;
        req_active[host] = 1'b0;
      end

      // Send RWD, two beats
      if (lnk_slv_rwd_valid[host] && slv_lnk_rwd_ready[host] === 1'b1) begin
        slot = host * QUEUE_DEPTH + rwd_head[host] % QUEUE_DEPTH;
        if (rwd_beat[host] == 0) begin
          if (rwd_queue_answered[slot]) in_flight[host]++;
          rwd_credit[host]--;
          rwd_beat[host] = 1;
        end else begin
          rwd_beat[host] = 0;
          rwd_head[host]++;
          rwd_sent[host]++;
          rwd_active[host] = 1'b0;
        end
      end

      // Send BIRSP
      if (lnk_slv_birsp_valid[host] && slv_lnk_birsp_ready[host] === 1'b1) begin
        birsp_head[host]++;
        birsp_sent[host]++;
        birsp_credit[host]--;
        birsp_active[host] = 1'b0;
      end

      // Check that a stalled NDR is held
      ndr = slv_lnk_ndr_msg[host*NDR_W+:NDR_W];
      if (ndr_stalled[host]) begin
        checks++;
        if (slv_lnk_ndr_valid[host] !== 1'b1 || ndr !== ndr_stalled_msg[host]) begin
          fail($sformatf("host %0d: NDR was withdrawn or changed before it was accepted", host));
        end
      end
      ndr_stalled[host] = slv_lnk_ndr_valid[host] === 1'b1 && !lnk_slv_ndr_ready[host];
      if (ndr_stalled[host]) ndr_stall_count++;
      ndr_stalled_msg[host] = ndr;

      // Take NDR
      if (slv_lnk_ndr_valid[host] === 1'b1 && lnk_slv_ndr_ready[host]) begin
        checks++;
        ndr_seen[host]++;
        if (ndr_device_credit[host] == 0) begin
          fail($sformatf("host %0d: NDR sent without an NDR credit", host));
        end else begin
          ndr_device_credit[host]--;
        end
        slot = host * NUM_TAGS + int'(ndr.tag);
        if (^ndr === 1'bx) begin
          fail($sformatf("host %0d: NDR with unknown fields %b", host, ndr));
        end else if (!expect_pending[slot]) begin
          fail($sformatf("host %0d: NDR for tag %0d, which has no response due", host, ndr.tag));
        end else begin
          if (ndr.status !== expect_status[slot]) begin
            fail($sformatf(
                 "host %0d: NDR tag %0d status %0d, expected %0d",
                 host,
                 ndr.tag,
                 ndr.status,
                 expect_status[slot]
                 ));
          end
          if (ndr.load_class !== 2'd0) begin
            fail($sformatf(
                 "host %0d: NDR tag %0d load class %0d, expected 0", host, ndr.tag, ndr.load_class
                 ));
          end
          expect_pending[slot] = 1'b0;
          in_flight[host]--;
        end
      end

      // Take DRS and BISNP, which no test here should cause
      if (slv_lnk_drs_valid[host] === 1'b1) begin
        unexpected_device_messages++;
        fail($sformatf("host %0d: DRS beat with no assigned block", host));
      end
      if (slv_lnk_bisnp_valid[host] === 1'b1) begin
        unexpected_device_messages++;
        fail($sformatf("host %0d: BISNP with no shared-coherent block", host));
      end

      // Grant credits to the device
      if (lnk_slv_ndr_credit[host]) begin
        ndr_grant_pending[host]--;
        ndr_device_credit[host]++;
      end
      if (lnk_slv_drs_credit[host]) begin
        drs_grant_pending[host]--;
        drs_device_credit[host]++;
      end
      if (lnk_slv_bisnp_credit[host]) begin
        bisnp_grant_pending[host]--;
        bisnp_device_credit[host]++;
      end
    end

    // Memory ports: store written lines, answer reads, and count every transfer
    for (int port = 0; port < NUM_MPORTS; port++) begin
      if (mem_slv_b_valid[port] && slv_mem_b_ready[port] === 1'b1) b_pending[port] = 1'b0;
      if (mem_slv_r_valid[port] && slv_mem_r_ready[port] === 1'b1) r_beats_left[port]--;

      if (slv_mem_aw_valid[port] === 1'b1 && mem_slv_aw_ready[port]) begin
        ax = slv_mem_aw[port*AX_W+:AX_W];
        aw_count++;
        aw_held[port] = 1'b1;
        aw_addr[port] = ax.addr;
        b_id[port] = ax.id;
        w_beat[port] = 0;
      end else if (slv_mem_w_valid[port] === 1'b1 && mem_slv_w_ready[port]) begin
        w = slv_mem_w[port*W_W+:W_W];
        w_count++;
        w_line[port][w_beat[port]*AXI_DATA_W+:AXI_DATA_W] = w.data;
        w_beat[port]++;
        if (w.last) begin
          found = -1;
          for (int line = 0; line < MEM_LINES; line++) begin
            if (found < 0 && (!mem_valid[port*MEM_LINES+line]
                              || mem_addr[port*MEM_LINES+line] == aw_addr[port])) begin
              found = line;
            end
          end
          if (found < 0) begin
            fail($sformatf("memory port %0d: the memory model is full", port));
          end else begin
            mem_valid[port*MEM_LINES+found] = 1'b1;
            mem_addr[port*MEM_LINES+found]  = aw_addr[port];
            mem_data[port*MEM_LINES+found]  = w_line[port];
          end
          aw_held[port]   = 1'b0;
          b_pending[port] = 1'b1;
        end
      end

      if (slv_mem_ar_valid[port] === 1'b1 && mem_slv_ar_ready[port]) begin
        ax = slv_mem_ar[port*AX_W+:AX_W];
        ar_count++;
        r_id[port]   = ax.id;
        r_line[port] = '0;
        for (int line = 0; line < MEM_LINES; line++) begin
          if (mem_valid[port*MEM_LINES+line] && mem_addr[port*MEM_LINES+line] == ax.addr) begin
            r_line[port] = mem_data[port*MEM_LINES+line];
          end
        end
        r_beats_left[port] = 2;
      end
    end
  end

  // APB requester
  task automatic apb_transfer(input logic write, input logic [15:0] address,
                              input logic [31:0] write_data, output logic [31:0] read_data,
                              output logic error);
    int waited;
    @(negedge clk);
    apb_slv_psel = 1'b1;
    apb_slv_penable = 1'b0;
    apb_slv_pwrite = write;
    apb_slv_paddr = address;
    apb_slv_pwdata = write_data;
    @(negedge clk);
    apb_slv_penable = 1'b1;
    #0.3;
    waited = 0;
    while (slv_apb_pready !== 1'b1) begin
      @(negedge clk);
      #0.3;
      waited++;
      if (waited > 16) begin
        fail($sformatf("APB transfer to 0x%03h got no pready", address));
        break;
      end
    end
    read_data = slv_apb_prdata;
    error = slv_apb_pslverr;
    @(negedge clk);
    apb_slv_psel = 1'b0;
    apb_slv_penable = 1'b0;
    apb_slv_pwrite = 1'b0;
    apb_slv_paddr = '0;
    apb_slv_pwdata = '0;
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] data);
    logic error;
    apb_transfer(1'b0, address, '0, data, error);
    checks++;
    if (error !== 1'b0) fail($sformatf("read of 0x%03h completed with pslverr", address));
  endtask

  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_transfer(1'b1, address, data, unused, error);
    checks++;
    if (error !== 1'b0) fail($sformatf("write of 0x%03h completed with pslverr", address));
  endtask

  task automatic expect_reg(input logic [15:0] address, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    reg_read(address, data);
    checks++;
    if (data !== expected) begin
      fail($sformatf("%s (0x%03h) read 0x%08h, expected 0x%08h", name, address, data, expected));
    end
  endtask

  task automatic expect_slverr(input logic write, input logic [15:0] address, input string name);
    logic [31:0] data;
    logic error;
    apb_transfer(write, address, 32'hA5A5_5A5A, data, error);
    checks++;
    if (error !== 1'b1) begin
      fail($sformatf(
           "%s of 0x%03h (%s) completed without pslverr", write ? "write" : "read", address, name));
    end else if (!write && data !== '0) begin
      fail($sformatf(
           "read of 0x%03h (%s) with pslverr returned 0x%08h, expected 0", address, name, data));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Events and error records the testbench expects, in order
  logic [3:0] event_code_queue[64];
  logic [2:0] event_host_queue[64];
  logic [23:0] event_info_queue[64];
  logic [23:0] event_mask_queue[64];
  logic event_host_known[64];
  int event_expected;
  logic [2:0] error_code_queue[64];
  logic [2:0] error_host_queue[64];
  logic [6:0] error_tag_queue[64];
  int error_expected;

  task automatic expect_event(input logic [3:0] code, input logic [2:0] host,
                              input logic [23:0] info, input logic [23:0] mask);
    event_code_queue[event_expected] = code;
    event_host_queue[event_expected] = host;
    event_info_queue[event_expected] = info;
    event_mask_queue[event_expected] = mask;
    event_host_known[event_expected] = code != EVT_CMD_RESULT;
    event_expected++;
  endtask

  task automatic expect_error(input logic [2:0] code, input logic [2:0] host,
                              input logic [6:0] tag);
    error_code_queue[error_expected] = code;
    error_host_queue[error_expected] = host;
    error_tag_queue[error_expected]  = tag;
    error_expected++;
  endtask

  // Drain the event log and compare it with the expected list
  task automatic check_events(input string step);
    logic [31:0] data;
    wait_cycles(8);
    expect_reg(REG_EVENT_COUNT, 32'(event_expected), $sformatf("EVENT_COUNT after %s", step));
    for (int index = 0; index < event_expected; index++) begin
      reg_read(REG_EVENT, data);
      checks++;
      if (data[31] !== 1'b1 || data[30:27] !== event_code_queue[index]
          || (event_host_known[index] && data[26:24] !== event_host_queue[index])
          || (data[23:0] & event_mask_queue[index]) !== event_info_queue[index]) begin
        fail($sformatf(
             "%s: event %0d read 0x%08h, expected code %0d host %0d info 0x%06h/0x%06h",
             step,
             index,
             data,
             event_code_queue[index],
             event_host_queue[index],
             event_info_queue[index],
             event_mask_queue[index]
             ));
      end
    end
    expect_reg(REG_EVENT, 32'h0, $sformatf("EVENT after draining %s", step));
    expect_reg(REG_EVENT_OVERFLOW, 32'h0, "EVENT_OVERFLOW");
    event_expected = 0;
  endtask

  // Drain the error record queue and compare it with the expected list
  task automatic check_errors(input string step);
    logic [31:0] data;
    wait_cycles(8);
    expect_reg(REG_ERROR_COUNT, 32'(error_expected), $sformatf("ERROR_COUNT after %s", step));
    for (int index = 0; index < error_expected; index++) begin
      reg_read(REG_ERROR_LO, data);
      reg_read(REG_ERROR_HI, data);
      checks++;
      if (data[31] !== 1'b1 || data[30:28] !== error_code_queue[index]
          || data[26:24] !== error_host_queue[index] || data[22:16] !== error_tag_queue[index]) begin
        fail($sformatf(
             "%s: error record %0d ERROR_HI 0x%08h, expected code %0d host %0d tag %0d",
             step,
             index,
             data,
             error_code_queue[index],
             error_host_queue[index],
             error_tag_queue[index]
             ));
      end
    end
    expect_reg(REG_ERROR_HI, 32'h0, $sformatf("ERROR_HI after draining %s", step));
    expect_reg(REG_ERROR_OVERFLOW, 32'h0, "ERROR_OVERFLOW");
    error_expected = 0;
  endtask

  // Host requests
  task automatic send_req(input int host, input logic [6:0] tag, input logic [2:0] opcode,
                          input logic [HPA_LINE_W-1:0] line, input logic answered,
                          input logic [2:0] status);
    req_msg_t msg;
    int slot;
    msg.tag = tag;
    msg.opcode = opcode;
    msg.addr = line;
    slot = host * QUEUE_DEPTH + req_tail[host] % QUEUE_DEPTH;
    req_queue[slot] = msg;
    req_queue_answered[slot] = answered;
    req_tail[host]++;
    if (answered) begin
      expect_pending[host*NUM_TAGS+tag] = 1'b1;
      expect_status[host*NUM_TAGS+tag]  = status;
    end
  endtask

  task automatic send_rwd(input int host, input logic [6:0] tag, input logic [2:0] opcode,
                          input logic [HPA_LINE_W-1:0] line, input logic answered,
                          input logic [2:0] status);
    rwd_msg_t msg;
    int slot;
    msg.tag = tag;
    msg.opcode = opcode;
    msg.addr = line;
    msg.poison = 1'b0;
    msg.last = 1'b0;
    msg.data = {8{24'hC0FFEE, tag, 1'b0}};
    slot = host * QUEUE_DEPTH + rwd_tail[host] % QUEUE_DEPTH;
    rwd_queue[slot] = msg;
    rwd_queue_high[slot] = ~msg.data;
    rwd_queue_answered[slot] = answered;
    rwd_tail[host]++;
    if (answered) begin
      expect_pending[host*NUM_TAGS+tag] = 1'b1;
      expect_status[host*NUM_TAGS+tag]  = status;
    end
  endtask

  task automatic send_birsp(input int host, input logic [6:0] tag);
    birsp_msg_t msg;
    msg.tag = tag;
    msg.opcode = BIRSP_BIACK;
    birsp_queue[host*QUEUE_DEPTH+birsp_tail[host]%QUEUE_DEPTH] = msg;
    birsp_tail[host]++;
  endtask

  // Wait until every queued message of a host has been sent
  task automatic wait_sent(input int host, input string step);
    int waited;
    waited = 0;
    while (req_head[host] != req_tail[host] || rwd_head[host] != rwd_tail[host]
           || birsp_head[host] != birsp_tail[host]) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("%s: host %0d could not send its messages in 2000 cycles", step, host));
        break;
      end
    end
  endtask

  // Wait until every expected response of a host has arrived
  function automatic int pending_count(input int host);
    int count;
    count = 0;
    for (int tag = 0; tag < NUM_TAGS; tag++) count += expect_pending[host*NUM_TAGS+tag];
    return count;
  endfunction

  task automatic wait_answered(input int host, input string step);
    int waited;
    int pending;
    waited  = 0;
    pending = pending_count(host);
    while (pending != 0 && waited <= 4000) begin
      @(negedge clk);
      waited++;
      pending = pending_count(host);
    end
    if (pending != 0) begin
      fail($sformatf(
           "%s: host %0d still waits for %0d responses after 4000 cycles", step, host, pending));
    end
  endtask

  // Line address of a host block
  function automatic logic [HPA_LINE_W-1:0] block_line(input int block, input int offset);
    return (HPA_LINE_W'(block) << LINE_BLOCK_SHIFT) + HPA_LINE_W'(offset);
  endfunction

  // Range commit
  task automatic commit_range(input int host, input int range, input logic [35:0] hpa_base,
                              input logic [35:0] hpa_limit, input logic [10:0] dpa_base,
                              input logic enable, input logic [3:0] expected, input string name);
    reg_write(REG_RANGE_HPA_BASE_LO, hpa_base[31:0]);
    reg_write(REG_RANGE_HPA_BASE_HI, 32'(hpa_base[35:32]));
    reg_write(REG_RANGE_HPA_LIMIT_LO, hpa_limit[31:0]);
    reg_write(REG_RANGE_HPA_LIMIT_HI, 32'(hpa_limit[35:32]));
    reg_write(REG_RANGE_DPA_BASE, 32'(dpa_base));
    reg_write(REG_RANGE_ENABLE, 32'(enable));
    reg_write(REG_RANGE_SELECT, (32'(host) << 8) | 32'(range));
    reg_write(REG_RANGE_COMMIT, 32'h1);
    expect_reg(REG_RANGE_COMMIT, 32'(expected), $sformatf("RANGE_COMMIT after %s", name));
    if (expected != COMMIT_ACCEPTED) begin
      expect_event(EVT_RANGE_REFUSED, 3'(host), (24'(range) << 8) | 24'(expected), 24'h00030F);
    end
  endtask

  task automatic expect_range(input int host, input int range, input logic [35:0] hpa_base,
                              input logic [35:0] hpa_limit, input logic [10:0] dpa_base,
                              input logic enable);
    logic [15:0] base;
    base = REG_RANGE_BASE + 16'(host * 16'h80 + range * 16'h20);
    expect_reg(base + 16'h00, hpa_base[31:0], $sformatf(
               "HPA_BASE_LO of host %0d range %0d", host, range));
    expect_reg(base + 16'h04, 32'(hpa_base[35:32]), "HPA_BASE_HI");
    expect_reg(base + 16'h08, hpa_limit[31:0], "HPA_LIMIT_LO");
    expect_reg(base + 16'h0C, 32'(hpa_limit[35:32]), "HPA_LIMIT_HI");
    expect_reg(base + 16'h10, 32'(dpa_base), "DPA_BASE");
    expect_reg(base + 16'h14, 32'(enable), "ENABLE");
  endtask

  // Fabric manager command
  task automatic run_command(input logic [2:0] opcode, input logic [10:0] block,
                             input logic [7:0] owners, input logic [1:0] ways,
                             input logic [2:0] granule, input logic [3:0] result);
    logic [31:0] count;
    logic [31:0] data;
    int waited;
    reg_write(REG_CMD,
              (32'(granule) << 28) | (32'(ways) << 24) | (32'(owners) << 16)
              | (32'(opcode) << 12) | 32'(block));
    expect_event(EVT_CMD_RESULT, 3'd0, (24'(result) << 11) | 24'(block), 24'h007FFF);
    waited = 0;
    do begin
      reg_read(REG_CMD_COUNT, count);
      reg_read(REG_STATUS, data);
      waited++;
    end while ((count !== 32'h0 || data !== 32'h1) && waited < 200);
    checks++;
    if (count !== 32'h0 || data !== 32'h1) begin
      fail($sformatf(
           "command %0d: CMD_COUNT 0x%0h and STATUS 0x%0h did not settle", opcode, count, data));
    end
  endtask

  // Test sequence
  initial begin
    logic [31:0] data;
    int init_cycles;
    int reset_release_cycle;
    int last_zero_status_cycle;

    failures = 0;
    checks = 0;
    first_failure = "";
    first_unknown = "";
    check_known_on = 1'b0;
    known_phase = "";
    first_credit_cycle = -1;
    first_ready_cycle = -1;
    unexpected_device_messages = 0;
    ndr_stall_count = 0;
    event_expected = 0;
    error_expected = 0;
    aw_count = 0;
    w_count = 0;
    ar_count = 0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      req_head[host] = 0;
      req_tail[host] = 0;
      req_sent[host] = 0;
      rwd_head[host] = 0;
      rwd_tail[host] = 0;
      rwd_beat[host] = 0;
      rwd_sent[host] = 0;
      birsp_head[host] = 0;
      birsp_tail[host] = 0;
      birsp_sent[host] = 0;
      in_flight[host] = 0;
      req_active[host] = 1'b0;
      rwd_active[host] = 1'b0;
      birsp_active[host] = 1'b0;
      req_credit[host] = 0;
      rwd_credit[host] = 0;
      birsp_credit[host] = 0;
      req_credit_total[host] = 0;
      rwd_credit_total[host] = 0;
      birsp_credit_total[host] = 0;
      ndr_grant_pending[host] = 0;
      drs_grant_pending[host] = 0;
      bisnp_grant_pending[host] = 0;
      ndr_device_credit[host] = 0;
      drs_device_credit[host] = 0;
      bisnp_device_credit[host] = 0;
      link_open[host] = 1'b0;
      link_open_cycle[host] = -1;
      link_first_grant_cycle[host] = -1;
      ndr_seen[host] = 0;
      ndr_stalled[host] = 1'b0;
      ndr_stalled_msg[host] = '0;
    end
    // Host 0's link grants one NDR credit, and host 1's one DRS and one BISNP credit, in the first
    // cycle allowed
    ndr_grant_pending[0]   = 1;
    drs_grant_pending[1]   = 1;
    bisnp_grant_pending[1] = 1;
    for (int slot = 0; slot < NUM_HOSTS * NUM_TAGS; slot++) begin
      expect_pending[slot] = 1'b0;
      expect_status[slot]  = '0;
    end
    for (int port = 0; port < NUM_MPORTS; port++) begin
      b_pending[port] = 1'b0;
      b_id[port] = '0;
      r_beats_left[port] = 0;
      r_id[port] = '0;
      r_line[port] = '0;
      aw_held[port] = 1'b0;
      aw_addr[port] = '0;
      w_line[port] = '0;
      w_beat[port] = 0;
      for (int line = 0; line < MEM_LINES; line++) mem_valid[port*MEM_LINES+line] = 1'b0;
    end

    // Hold every input idle and reset the device, whose flops and macros start at X
    rst_n = 1'b0;
    lnk_slv_req_valid = '0;
    lnk_slv_req_msg = '0;
    lnk_slv_rwd_valid = '0;
    lnk_slv_rwd_msg = '0;
    lnk_slv_birsp_valid = '0;
    lnk_slv_birsp_msg = '0;
    lnk_slv_ndr_ready = '0;
    lnk_slv_ndr_credit = '0;
    lnk_slv_drs_ready = '0;
    lnk_slv_drs_credit = '0;
    lnk_slv_bisnp_ready = '0;
    lnk_slv_bisnp_credit = '0;
    lnk_slv_port_reset_req = '0;
    mem_slv_aw_ready = '0;
    mem_slv_w_ready = '0;
    mem_slv_b_valid = '0;
    mem_slv_b = '0;
    mem_slv_ar_ready = '0;
    mem_slv_r_valid = '0;
    mem_slv_r = '0;
    apb_slv_psel = 1'b0;
    apb_slv_penable = 1'b0;
    apb_slv_pwrite = 1'b0;
    apb_slv_paddr = '0;
    apb_slv_pwdata = '0;
    $display("gate: reset asserted for %0d cycles, netlist state left at X", RESET_CYCLES);

    // Check the outputs from the second reset cycle on
    wait_cycles(2);
    known_phase = "during reset";
    check_known_on = 1'b1;
    wait_cycles(RESET_CYCLES - 2);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    known_phase = "after reset";
    $display("gate: reset released at cycle %0d", cycle);

    // Wait for INIT_DONE
    last_zero_status_cycle = -1;
    do begin
      reg_read(REG_STATUS, data);
      checks++;
      if (data[31:2] !== '0 || ^data[1:0] === 1'bx) begin
        fail($sformatf("STATUS read 0x%08h during initialisation", data));
      end
      if (data[0] !== 1'b1) last_zero_status_cycle = cycle;
    end while (data[0] !== 1'b1 && cycle - reset_release_cycle < INIT_LIMIT);
    init_cycles = cycle - reset_release_cycle;
    checks++;
    if (data[0] !== 1'b1) begin
      fail($sformatf("STATUS.INIT_DONE did not rise in %0d cycles", INIT_LIMIT));
      finish_run();
    end
    $display("gate: INIT_DONE read %0d cycles after reset, %s", init_cycles,
             first_unknown == "" ? "control outputs known so far" : "an output was unknown");

    // Ports stay closed until INIT_DONE
    checks++;
    if (first_credit_cycle >= 0 && first_credit_cycle <= last_zero_status_cycle) begin
      fail($sformatf(
           "a credit was returned at cycle %0d, before STATUS read INIT_DONE at %0d",
           first_credit_cycle,
           last_zero_status_cycle
           ));
    end
    checks++;
    if (first_ready_cycle >= 0 && first_ready_cycle <= last_zero_status_cycle) begin
      fail($sformatf(
           "a host port raised ready at cycle %0d, before STATUS read INIT_DONE at %0d",
           first_ready_cycle,
           last_zero_status_cycle
           ));
    end

    // Credits granted after initialisation
    wait_cycles(20);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      checks++;
      if (req_credit_total[host] != REQ_CREDITS || rwd_credit_total[host] != RWD_CREDITS
          || birsp_credit_total[host] != BIRSP_CREDITS) begin
        fail($sformatf(
             "host %0d was granted REQ %0d RWD %0d BIRSP %0d credits, expected %0d %0d %0d",
             host,
             req_credit_total[host],
             rwd_credit_total[host],
             birsp_credit_total[host],
             REQ_CREDITS,
             RWD_CREDITS,
             BIRSP_CREDITS
             ));
      end
    end
    for (int host = 0; host < NUM_HOSTS; host++) begin
      checks++;
      if (link_open_cycle[host] < 0 || link_first_grant_cycle[host] != link_open_cycle[host] + 1) begin
        fail($sformatf(
             "host %0d: first link credit in cycle %0d, first REQ credit in cycle %0d",
             host,
             link_first_grant_cycle[host],
             link_open_cycle[host]
             ));
      end
    end
    $display(
        "gate: link credits granted in cycles %0d and %0d, each the cycle after the port's first REQ credit",
        link_first_grant_cycle[0], link_first_grant_cycle[1]);
    $display("gate: credits granted, checking register reset values");

    // Reset values
    expect_reg(REG_ID, DEVICE_ID, "ID");
    expect_reg(REG_PARAM_PORTS, 32'h04020202, "PARAM_PORTS");
    expect_reg(REG_PARAM_POOLS, 32'h00400040, "PARAM_POOLS");
    expect_reg(REG_PARAM_BLOCKS, 32'h001C0800, "PARAM_BLOCKS");
    expect_reg(REG_STATUS, 32'h1, "STATUS");
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_reg(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    expect_reg(REG_CMD, 32'h0, "CMD");
    expect_reg(REG_CMD_COUNT, 32'h0, "CMD_COUNT");
    expect_reg(REG_EVENT, 32'h0, "EVENT");
    expect_reg(REG_EVENT_COUNT, 32'h0, "EVENT_COUNT");
    expect_reg(REG_EVENT_OVERFLOW, 32'h0, "EVENT_OVERFLOW");
    expect_reg(REG_ERROR_LO, 32'h0, "ERROR_LO");
    expect_reg(REG_ERROR_HI, 32'h0, "ERROR_HI");
    expect_reg(REG_ERROR_COUNT, 32'h0, "ERROR_COUNT");
    expect_reg(REG_ERROR_OVERFLOW, 32'h0, "ERROR_OVERFLOW");
    expect_reg(REG_PORT_RESET, 32'h0, "PORT_RESET");
    expect_reg(REG_PORT_RESET_ACTIVE, 32'h0, "PORT_RESET_ACTIVE");
    expect_reg(REG_SCRUB_CTRL, 32'h0, "SCRUB_CTRL");
    expect_reg(REG_SCRUB_INTERVAL, 32'h0, "SCRUB_INTERVAL");
    expect_reg(REG_SCRUB_START_LO, 32'h0, "SCRUB_START_LO");
    expect_reg(REG_SCRUB_START_HI, 32'h0, "SCRUB_START_HI");
    expect_reg(REG_SCRUB_END_LO, 32'h0, "SCRUB_END_LO");
    expect_reg(REG_SCRUB_END_HI, 32'h0, "SCRUB_END_HI");
    expect_reg(REG_SCRUB_POSITION_LO, 32'h0, "SCRUB_POSITION_LO");
    expect_reg(REG_SCRUB_POSITION_HI, 32'h0, "SCRUB_POSITION_HI");
    expect_reg(REG_LOAD_THRESHOLD0, 32'd8, "LOAD_THRESHOLD0");
    expect_reg(REG_LOAD_THRESHOLD0 + 16'h4, 32'd16, "LOAD_THRESHOLD1");
    expect_reg(REG_LOAD_THRESHOLD0 + 16'h8, 32'd24, "LOAD_THRESHOLD2");
    for (int index = 0; index < 6; index++) begin
      expect_reg(REG_RANGE_HPA_BASE_LO + 16'(4 * index), 32'h0, "range staging register");
    end
    expect_reg(REG_RANGE_SELECT, 32'h0, "RANGE_SELECT");
    expect_reg(REG_RANGE_COMMIT, 32'h0, "RANGE_COMMIT");
    for (int host = 0; host < NUM_HOSTS; host++) begin
      expect_reg(REG_QOS_BASE + 16'(16 * host), 32'd1, $sformatf("QOS_WEIGHT of host %0d", host));
      expect_reg(REG_QOS_BASE + 16'(16 * host + 4), 32'd0, "QOS_RATE");
      expect_reg(REG_QOS_BASE + 16'(16 * host + 8), 32'd16, "QOS_BURST");
      expect_reg(REG_QOS_BASE + 16'(16 * host + 12), 32'd0, "QOS_MIN");
      expect_reg(REG_PORT_ERR_BASE + 16'(8 * host), 32'd0, "PORT_ERR_COUNT0");
      expect_reg(REG_PORT_ERR_BASE + 16'(8 * host + 4), 32'd0, "PORT_ERR_COUNT1");
      for (int range = 0; range < RANGES_PER_HOST; range++) expect_range(host, range, 0, 0, 0, 0);
    end

    // Transfers answered with pslverr
    $display("gate: checking pslverr and write/read-back");
    expect_slverr(1'b0, 16'h7FC, "unmapped");
    expect_slverr(1'b1, 16'h7FC, "unmapped");
    expect_slverr(1'b0, 16'h002, "unaligned");
    expect_slverr(1'b0, REG_QOS_BASE + 16'h20, "QoS of host 2");
    expect_slverr(1'b1, REG_QOS_BASE + 16'h20, "QoS of host 2");
    expect_slverr(1'b0, REG_PORT_ERR_BASE + 16'h10, "error counters of host 2");
    expect_slverr(1'b0, REG_RANGE_BASE + 16'h100, "range of host 2");
    expect_reg(REG_ID, DEVICE_ID, "ID after refused transfers");

    // Write and read back
    reg_write(REG_ID, 32'hFFFF_FFFF);
    expect_reg(REG_ID, DEVICE_ID, "ID after a write");
    reg_write(REG_QOS_BASE + 16'h10, 32'hFFFF_FF5A);
    reg_write(REG_QOS_BASE + 16'h14, 32'hFFFF_1234);
    reg_write(REG_QOS_BASE + 16'h18, 32'h0001_0020);
    expect_reg(REG_QOS_BASE + 16'h10, 32'h5A, "QOS_WEIGHT of host 1");
    expect_reg(REG_QOS_BASE + 16'h14, 32'h1234, "QOS_RATE of host 1");
    expect_reg(REG_QOS_BASE + 16'h18, 32'h0020, "QOS_BURST of host 1");
    expect_reg(REG_QOS_BASE + 16'h00, 32'd1, "QOS_WEIGHT of host 0");
    reg_write(REG_QOS_BASE + 16'h10, 32'd1);
    reg_write(REG_QOS_BASE + 16'h14, 32'd0);
    reg_write(REG_QOS_BASE + 16'h18, 32'd16);
    reg_write(REG_LOAD_THRESHOLD0, 32'hFFFF_FFFF);
    expect_reg(REG_LOAD_THRESHOLD0, 32'h1FF, "LOAD_THRESHOLD0");
    reg_write(REG_LOAD_THRESHOLD0, 32'd8);
    expect_reg(REG_LOAD_THRESHOLD0, 32'd8, "LOAD_THRESHOLD0");
    reg_write(REG_SCRUB_START_LO, 32'h89AB_CDEF);
    reg_write(REG_SCRUB_START_HI, 32'hFFFF_FFFF);
    reg_write(REG_SCRUB_END_LO, 32'h1234_5678);
    reg_write(REG_SCRUB_INTERVAL, 32'h0003_4567);
    expect_reg(REG_SCRUB_START_LO, 32'h89AB_CDEF, "SCRUB_START_LO");
    expect_reg(REG_SCRUB_START_HI, 32'h1, "SCRUB_START_HI");
    expect_reg(REG_SCRUB_END_LO, 32'h1234_5678, "SCRUB_END_LO");
    expect_reg(REG_SCRUB_INTERVAL, 32'h4567, "SCRUB_INTERVAL");
    expect_reg(REG_SCRUB_CTRL, 32'h0, "SCRUB_CTRL");
    reg_write(REG_SCRUB_INTERVAL, 32'h0);
    reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE");
    checks++;
    if (slv_irq !== 1'b0) fail("irq is set with IRQ_STATUS clear");

    // QoS minimums: 25 entries and 27 slots in the reduced build
    $display("gate: checking QOS_MIN limits");
    reg_write(REG_QOS_BASE + 16'h0C, 32'h0000_0302);
    expect_reg(REG_QOS_BASE + 16'h0C, 32'h0302, "QOS_MIN of host 0");
    reg_write(REG_QOS_BASE + 16'h1C, 32'h0000_1917);
    expect_reg(REG_QOS_BASE + 16'h1C, 32'h0000, "QOS_MIN of host 1 after a refused write");
    expect_event(EVENT_QOS_REFUSED, 3'd1, 24'h021917, 24'h03FFFF);
    reg_write(REG_QOS_BASE + 16'h1C, 32'h0000_1817);
    expect_reg(REG_QOS_BASE + 16'h1C, 32'h1817, "QOS_MIN of host 1 at both limits");
    reg_write(REG_QOS_BASE + 16'h1C, 32'h0000_1818);
    expect_reg(REG_QOS_BASE + 16'h1C, 32'h1817, "QOS_MIN of host 1 after a refused write");
    expect_event(EVENT_QOS_REFUSED, 3'd1, 24'h011818, 24'h03FFFF);
    reg_write(REG_QOS_BASE + 16'h1C, 32'h0);
    reg_write(REG_QOS_BASE + 16'h0C, 32'h0);
    expect_reg(REG_QOS_BASE + 16'h0C, 32'h0, "QOS_MIN of host 0");
    wait_cycles(2);
    checks++;
    if (slv_irq !== 1'b1) fail("irq is clear with IRQ_STATUS.QOS_REFUSED set and enabled");
    expect_reg(REG_IRQ_STATUS, IRQ_EVENT | IRQ_QOS_REFUSED, "IRQ_STATUS after QOS_MIN refusals");
    check_events("QOS_MIN refusals");

    // Decoder ranges
    $display("gate: checking decoder range commits");
    commit_range(0, 1, 36'h10, 36'h11, 11'h20, 1'b1, COMMIT_ACCEPTED, "a new range");
    commit_range(0, 2, 36'h11, 36'h12, 11'h40, 1'b1, COMMIT_HPA_OVERLAP, "an HPA overlap");
    commit_range(0, 2, 36'h20, 36'h21, 11'h21, 1'b1, COMMIT_DPA_OVERLAP, "a DPA overlap");
    commit_range(0, 2, 36'h21, 36'h20, 11'h40, 1'b1, COMMIT_BAD_BOUNDS, "limit below base");
    commit_range(0, 2, 36'h20, 36'h21, 11'h7FF, 1'b1, COMMIT_BAD_BOUNDS, "DPA past the table");
    commit_range(2, 0, 36'h20, 36'h21, 11'h40, 1'b1, COMMIT_BAD_HOST, "a missing host");
    commit_range(0, 3, 36'h8_0000_0011, 36'h8_0000_0012, 11'h20, 1'b0, COMMIT_ACCEPTED,
                 "a disabled overlap");
    expect_range(0, 1, 36'h10, 36'h11, 11'h20, 1'b1);
    expect_range(0, 2, 0, 0, 0, 0);
    expect_range(0, 3, 36'h8_0000_0011, 36'h8_0000_0012, 11'h20, 1'b0);
    expect_range(1, 1, 0, 0, 0, 0);
    expect_reg(REG_IRQ_STATUS, IRQ_EVENT | IRQ_QOS_REFUSED | IRQ_RANGE_REFUSED,
               "IRQ_STATUS after refused commits");
    check_events("range commits");

    // Commands that need no sanitize
    $display("gate: checking refused commands and SET_INTERLEAVE");
    run_command(3'd1, 11'h020, 8'h00, 2'd0, 3'd0, CMD_ERR_NOT_ASSIGNED);
    run_command(3'd0, 11'h021, 8'h00, 2'd0, 3'd0, CMD_ERR_NO_OWNER);
    run_command(3'd0, 11'h022, 8'h04, 2'd0, 3'd0, CMD_ERR_NO_OWNER);
    run_command(3'd2, 11'h023, 8'h01, 2'd0, 3'd0, CMD_ERR_NOT_ASSIGNED);
    run_command(3'd3, 11'h024, 8'h00, 2'd2, 3'd0, CMD_ERR_BAD_WAYS);
    run_command(3'd3, 11'h025, 8'h00, 2'd3, 3'd0, CMD_ERR_BAD_WAYS);
    run_command(3'd3, 11'h026, 8'h00, 2'd1, 3'd5, CMD_ERR_BAD_GRANULE);
    run_command(3'd7, 11'h027, 8'h01, 2'd0, 3'd0, CMD_ERR_BAD_OPCODE);
    run_command(3'd3, 11'h7FE, 8'h00, 2'd1, 3'd4, CMD_DONE);
    expect_reg(REG_IRQ_STATUS, IRQ_EVENT | IRQ_QOS_REFUSED | IRQ_RANGE_REFUSED | IRQ_CMD_DONE,
               "IRQ_STATUS after commands");
    check_events("commands");

    // Clear the interrupt
    reg_write(REG_IRQ_STATUS, 32'h1F);
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C");
    wait_cycles(2);
    checks++;
    if (slv_irq !== 1'b0) fail("irq stays set after IRQ_STATUS was cleared");
    expect_reg(REG_EVENT_COUNT, 32'h0, "EVENT_COUNT");

    // Host 0: refused reads and writes, answered by NDR
    $display("gate: host 0 sends refused requests");
    // The NDR credit granted in the first allowed cycle is one of host 0's three
    ndr_grant_pending[0]   = 2;
    drs_grant_pending[0]   = 2;
    bisnp_grant_pending[0] = 2;
    drs_grant_pending[1]   = 1;
    bisnp_grant_pending[1] = 1;
    send_req(0, 7'd1, REQ_RDNC, block_line(16'h10, 5), 1'b1, STATUS_ACCESS_ERR);
    send_req(0, 7'd2, REQ_RDNC, block_line(16'h30, 0), 1'b1, STATUS_DECODE_ERR);
    send_req(0, 7'd3, 3'd6, block_line(16'h30, 0), 1'b1, STATUS_OPCODE_ERR);
    send_req(0, 7'd4, REQ_RDS, block_line(16'h11, 7), 1'b1, STATUS_ACCESS_ERR);
    send_req(0, 7'd5, REQ_RDE, block_line(16'h10, 0), 1'b1, STATUS_ACCESS_ERR);
    send_rwd(0, 7'd6, RWD_WRNC, block_line(16'h10, 1), 1'b1, STATUS_ACCESS_ERR);
    send_rwd(0, 7'd7, RWD_WRNC, block_line(16'h12, 0), 1'b1, STATUS_DECODE_ERR);
    send_rwd(0, 7'd8, 3'd4, block_line(16'h10, 2), 1'b1, STATUS_OPCODE_ERR);
    send_rwd(0, 7'd9, RWD_WRBACK, block_line(16'h11, 3), 1'b1, STATUS_ACCESS_ERR);
    for (int tag = 10; tag < 24; tag++) begin
      send_req(0, 7'(tag), REQ_RDNC, block_line(tag[0] ? 16'h11 : 16'h50, tag), 1'b1,
               tag[0] ? STATUS_ACCESS_ERR : STATUS_DECODE_ERR);
    end
    for (int tag = 24; tag < 30; tag++) begin
      send_rwd(0, 7'(tag), RWD_WRNC, block_line(tag[0] ? 16'h10 : 16'h08, tag), 1'b1,
               tag[0] ? STATUS_ACCESS_ERR : STATUS_DECODE_ERR);
    end

    // Withhold NDR credits to see the device wait for them
    wait_cycles(200);
    checks++;
    if (ndr_seen[0] != 3) begin
      fail($sformatf("host 0 received %0d NDR with 3 NDR credits granted", ndr_seen[0]));
    end
    ndr_grant_pending[0] = 40;
    wait_sent(0, "host 0 requests");
    wait_answered(0, "host 0 requests");
    $display("gate: host 0 received %0d NDR", ndr_seen[0]);

    // Host 1: duplicate tags and a BIRSP for no back-invalidate, with NDR credits withheld
    $display("gate: host 1 sends a duplicate tag");
    send_req(1, 7'd9, REQ_RDNC, block_line(16'h10, 0), 1'b1, STATUS_DECODE_ERR);
    wait_sent(1, "host 1 first request");
    wait_cycles(40);
    send_req(1, 7'd9, REQ_RDNC, block_line(16'h10, 1), 1'b0, STATUS_OK);
    wait_sent(1, "host 1 duplicate REQ");
    expect_event(EVT_DUP_TAG, 3'd1, 24'h0, 24'h0);
    expect_error(ERR_PROTOCOL, 3'd1, 7'd9);
    wait_cycles(40);
    send_rwd(1, 7'd9, RWD_WRNC, block_line(16'h10, 2), 1'b0, STATUS_OK);
    wait_sent(1, "host 1 duplicate RWD");
    expect_event(EVT_DUP_TAG, 3'd1, 24'h0, 24'h0);
    expect_error(ERR_PROTOCOL, 3'd1, 7'd9);
    wait_cycles(40);
    send_birsp(1, 7'd3);
    wait_sent(1, "host 1 BIRSP");
    expect_event(EVT_BAD_BIRSP, 3'd1, 24'h0, 24'h0);
    expect_error(ERR_PROTOCOL, 3'd1, 7'd3);
    wait_cycles(40);
    checks++;
    if (ndr_seen[1] != 0) fail("host 1 received NDR without an NDR credit");
    expect_reg(REG_PORT_ERR_BASE + 16'h8, 32'h0000_0101, "PORT_ERR_COUNT0 of host 1");
    expect_reg(REG_PORT_ERR_BASE + 16'hC, 32'h0000_0100, "PORT_ERR_COUNT1 of host 1");
    expect_reg(REG_PORT_ERR_BASE + 16'h0, 32'h0, "PORT_ERR_COUNT0 of host 0");
    expect_reg(REG_PORT_ERR_BASE + 16'h4, 32'h0, "PORT_ERR_COUNT1 of host 0");
    wait_cycles(2);
    checks++;
    if (slv_irq !== 1'b1) fail("irq is clear with IRQ_STATUS.EVENT set and enabled");
    expect_reg(REG_IRQ_STATUS, IRQ_EVENT | IRQ_ERROR, "IRQ_STATUS after protocol errors");
    check_events("protocol errors");
    check_errors("protocol errors");

    // Release the held response, then reuse its tag
    ndr_grant_pending[1] = 4;
    wait_answered(1, "host 1 held response");
    wait_cycles(20);
    checks++;
    if (ndr_seen[1] != 1) begin
      fail($sformatf("host 1 received %0d NDR for one accepted request", ndr_seen[1]));
    end
    send_req(1, 7'd9, REQ_RDNC, block_line(16'h10, 3), 1'b1, STATUS_DECODE_ERR);
    wait_sent(1, "host 1 reused tag");
    wait_answered(1, "host 1 reused tag");

    // Clear one counter and the interrupt
    reg_write(REG_PORT_ERR_BASE + 16'h8, 32'h0000_00FF);
    expect_reg(REG_PORT_ERR_BASE + 16'h8, 32'h0000_0100, "PORT_ERR_COUNT0 of host 1 after W1C");
    reg_write(REG_PORT_ERR_BASE + 16'hC, 32'h0000_FF00);
    expect_reg(REG_PORT_ERR_BASE + 16'hC, 32'h0, "PORT_ERR_COUNT1 of host 1 after W1C");
    reg_write(REG_IRQ_STATUS, 32'h1F);
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS at the end");
    expect_reg(REG_EVENT_COUNT, 32'h0, "EVENT_COUNT at the end");
    expect_reg(REG_ERROR_COUNT, 32'h0, "ERROR_COUNT at the end");
    expect_reg(REG_STATUS, 32'h1, "STATUS at the end");
    wait_cycles(20);

    // Every credit is back with the host
    for (int host = 0; host < NUM_HOSTS; host++) begin
      checks++;
      if (req_credit[host] != REQ_CREDITS || rwd_credit[host] != RWD_CREDITS
          || birsp_credit[host] != BIRSP_CREDITS) begin
        fail($sformatf(
             "host %0d holds REQ %0d RWD %0d BIRSP %0d credits at the end, expected %0d %0d %0d",
             host,
             req_credit[host],
             rwd_credit[host],
             birsp_credit[host],
             REQ_CREDITS,
             RWD_CREDITS,
             BIRSP_CREDITS
             ));
      end
    end
    checks++;
    if (ndr_seen[0] != 29 || ndr_seen[1] != 2) begin
      fail($sformatf("NDR count host 0 %0d host 1 %0d, expected 29 and 2", ndr_seen[0], ndr_seen[1]
           ));
    end
    checks++;
    if (aw_count != 0 || w_count != 0 || ar_count != 0) begin
      fail($sformatf(
           "memory ports saw %0d AW, %0d W and %0d AR with no block assigned",
           aw_count,
           w_count,
           ar_count
           ));
    end
    checks++;
    if (unexpected_device_messages != 0) fail("DRS or BISNP seen");
    checks++;
    if (ndr_stall_count == 0)
      fail("no NDR was offered while ready was low, so holding was not checked");

    $display(
        "gate: sent REQ %0d/%0d RWD %0d/%0d BIRSP %0d/%0d (host 0/1), NDR %0d/%0d, %0d NDR stalls",
        req_sent[0], req_sent[1], rwd_sent[0], rwd_sent[1], birsp_sent[0], birsp_sent[1],
        ndr_seen[0], ndr_seen[1], ndr_stall_count);
    if (first_unknown == "") begin
      $display(
          "gate: reset check passed, every control output was 0 or 1 from reset cycle 2 to cycle %0d",
          cycle);
    end else begin
      $display("gate: reset check failed, first unknown output %s", first_unknown);
    end
    finish_run();
  end

endmodule
