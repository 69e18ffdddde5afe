// Silverton-PMC top-level testbench

module slv_tb
  import slv_pkg::*;
  import slv_model_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_regs_pkg::*;
#(
    parameter int unsigned NUM_HOSTS   = 8,
    parameter int unsigned NUM_MPORTS  = 4,
    parameter int unsigned TRK_ENTRIES = 256,
    parameter int unsigned DBUF_SLOTS  = 256,
    parameter int unsigned DBUF_BANKS  = 8,
    parameter int unsigned SF_SETS     = 1024,
    parameter int unsigned BIT_ENTRIES = 32,
    parameter int unsigned RWD_RESERVE = 8,
    parameter int unsigned BLOCK_SHIFT = 28
);

  logic clk;
  logic rst_n;
  slv_tb_ctrl_if ctrl (.clk(clk));
  slv_tb_reset_tests env;

  // Host ports
  logic       [NUM_HOSTS-1:0] lnk_slv_req_valid;
  logic       [NUM_HOSTS-1:0] slv_lnk_req_ready;
  req_msg_t   [NUM_HOSTS-1:0] lnk_slv_req_msg;
  logic       [NUM_HOSTS-1:0] slv_lnk_req_credit;
  logic       [NUM_HOSTS-1:0] lnk_slv_rwd_valid;
  logic       [NUM_HOSTS-1:0] slv_lnk_rwd_ready;
  rwd_msg_t   [NUM_HOSTS-1:0] lnk_slv_rwd_msg;
  logic       [NUM_HOSTS-1:0] slv_lnk_rwd_credit;
  logic       [NUM_HOSTS-1:0] lnk_slv_birsp_valid;
  logic       [NUM_HOSTS-1:0] slv_lnk_birsp_ready;
  birsp_msg_t [NUM_HOSTS-1:0] lnk_slv_birsp_msg;
  logic       [NUM_HOSTS-1:0] slv_lnk_birsp_credit;
  logic       [NUM_HOSTS-1:0] slv_lnk_ndr_valid;
  logic       [NUM_HOSTS-1:0] lnk_slv_ndr_ready;
  ndr_msg_t   [NUM_HOSTS-1:0] slv_lnk_ndr_msg;
  logic       [NUM_HOSTS-1:0] lnk_slv_ndr_credit;
  logic       [NUM_HOSTS-1:0] slv_lnk_drs_valid;
  logic       [NUM_HOSTS-1:0] lnk_slv_drs_ready;
  drs_msg_t   [NUM_HOSTS-1:0] slv_lnk_drs_msg;
  logic       [NUM_HOSTS-1:0] lnk_slv_drs_credit;
  logic       [NUM_HOSTS-1:0] slv_lnk_bisnp_valid;
  logic       [NUM_HOSTS-1:0] lnk_slv_bisnp_ready;
  bisnp_msg_t [NUM_HOSTS-1:0] slv_lnk_bisnp_msg;
  logic       [NUM_HOSTS-1:0] lnk_slv_bisnp_credit;
  logic       [NUM_HOSTS-1:0] lnk_slv_port_reset_req;
  logic       [NUM_HOSTS-1:0] slv_lnk_port_reset_active;

  assign rst_n = ctrl.rst_n;
  assign lnk_slv_port_reset_req = ctrl.port_reset_req[NUM_HOSTS-1:0];
  assign ctrl.port_reset_active = MAX_HOSTS'(slv_lnk_port_reset_active);

  // Memory ports
  logic    [NUM_MPORTS-1:0] slv_mem_aw_valid;
  logic    [NUM_MPORTS-1:0] mem_slv_aw_ready;
  axi_ax_t [NUM_MPORTS-1:0] slv_mem_aw;
  logic    [NUM_MPORTS-1:0] slv_mem_w_valid;
  logic    [NUM_MPORTS-1:0] mem_slv_w_ready;
  axi_w_t  [NUM_MPORTS-1:0] slv_mem_w;
  logic    [NUM_MPORTS-1:0] mem_slv_b_valid;
  logic    [NUM_MPORTS-1:0] slv_mem_b_ready;
  axi_b_t  [NUM_MPORTS-1:0] mem_slv_b;
  logic    [NUM_MPORTS-1:0] slv_mem_ar_valid;
  logic    [NUM_MPORTS-1:0] mem_slv_ar_ready;
  axi_ax_t [NUM_MPORTS-1:0] slv_mem_ar;
  logic    [NUM_MPORTS-1:0] mem_slv_r_valid;
  logic    [NUM_MPORTS-1:0] slv_mem_r_ready;
  axi_r_t  [NUM_MPORTS-1:0] mem_slv_r;


  slv_top #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_MPORTS (NUM_MPORTS),
      .TRK_ENTRIES(TRK_ENTRIES),
      .DBUF_SLOTS (DBUF_SLOTS),
      .DBUF_BANKS (DBUF_BANKS),
      .SF_SETS    (SF_SETS),
      .BIT_ENTRIES(BIT_ENTRIES),
      .RWD_RESERVE(RWD_RESERVE),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lnk_slv_req_valid        (lnk_slv_req_valid),
      .slv_lnk_req_ready        (slv_lnk_req_ready),
      .lnk_slv_req_msg          (lnk_slv_req_msg),
      .slv_lnk_req_credit       (slv_lnk_req_credit),
      .lnk_slv_rwd_valid        (lnk_slv_rwd_valid),
      .slv_lnk_rwd_ready        (slv_lnk_rwd_ready),
      .lnk_slv_rwd_msg          (lnk_slv_rwd_msg),
      .slv_lnk_rwd_credit       (slv_lnk_rwd_credit),
      .lnk_slv_birsp_valid      (lnk_slv_birsp_valid),
      .slv_lnk_birsp_ready      (slv_lnk_birsp_ready),
      .lnk_slv_birsp_msg        (lnk_slv_birsp_msg),
      .slv_lnk_birsp_credit     (slv_lnk_birsp_credit),
      .slv_lnk_ndr_valid        (slv_lnk_ndr_valid),
      .lnk_slv_ndr_ready        (lnk_slv_ndr_ready),
      .slv_lnk_ndr_msg          (slv_lnk_ndr_msg),
      .lnk_slv_ndr_credit       (lnk_slv_ndr_credit),
      .slv_lnk_drs_valid        (slv_lnk_drs_valid),
      .lnk_slv_drs_ready        (lnk_slv_drs_ready),
      .slv_lnk_drs_msg          (slv_lnk_drs_msg),
      .lnk_slv_drs_credit       (lnk_slv_drs_credit),
      .slv_lnk_bisnp_valid      (slv_lnk_bisnp_valid),
      .lnk_slv_bisnp_ready      (lnk_slv_bisnp_ready),
      .slv_lnk_bisnp_msg        (slv_lnk_bisnp_msg),
      .lnk_slv_bisnp_credit     (lnk_slv_bisnp_credit),
      .lnk_slv_port_reset_req   (lnk_slv_port_reset_req),
      .slv_lnk_port_reset_active(slv_lnk_port_reset_active),
      .slv_mem_aw_valid         (slv_mem_aw_valid),
      .mem_slv_aw_ready         (mem_slv_aw_ready),
      .slv_mem_aw               (slv_mem_aw),
      .slv_mem_w_valid          (slv_mem_w_valid),
      .mem_slv_w_ready          (mem_slv_w_ready),
      .slv_mem_w                (slv_mem_w),
      .mem_slv_b_valid          (mem_slv_b_valid),
      .slv_mem_b_ready          (slv_mem_b_ready),
      .mem_slv_b                (mem_slv_b),
      .slv_mem_ar_valid         (slv_mem_ar_valid),
      .mem_slv_ar_ready         (mem_slv_ar_ready),
      .slv_mem_ar               (slv_mem_ar),
      .mem_slv_r_valid          (mem_slv_r_valid),
      .slv_mem_r_ready          (slv_mem_r_ready),
      .mem_slv_r                (mem_slv_r),
      .apb_slv_psel             (ctrl.psel),
      .apb_slv_penable          (ctrl.penable),
      .apb_slv_pwrite           (ctrl.pwrite),
      .apb_slv_paddr            (ctrl.paddr),
      .apb_slv_pwdata           (ctrl.pwdata),
      .slv_apb_prdata           (ctrl.prdata),
      .slv_apb_pready           (ctrl.pready),
      .slv_apb_pslverr          (ctrl.pslverr),
      .slv_irq                  (ctrl.irq)
  );

  // Host models
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : hosts
    slv_tb_host #(
        .HOST(host)
    ) host_model (
        .clk              (clk),
        .rst_n            (rst_n),
        .req_valid        (lnk_slv_req_valid[host]),
        .req_ready        (slv_lnk_req_ready[host]),
        .req_msg          (lnk_slv_req_msg[host]),
        .req_credit       (slv_lnk_req_credit[host]),
        .rwd_valid        (lnk_slv_rwd_valid[host]),
        .rwd_ready        (slv_lnk_rwd_ready[host]),
        .rwd_msg          (lnk_slv_rwd_msg[host]),
        .rwd_credit       (slv_lnk_rwd_credit[host]),
        .birsp_valid      (lnk_slv_birsp_valid[host]),
        .birsp_ready      (slv_lnk_birsp_ready[host]),
        .birsp_msg        (lnk_slv_birsp_msg[host]),
        .birsp_credit     (slv_lnk_birsp_credit[host]),
        .ndr_valid        (slv_lnk_ndr_valid[host]),
        .ndr_ready        (lnk_slv_ndr_ready[host]),
        .ndr_msg          (slv_lnk_ndr_msg[host]),
        .ndr_credit       (lnk_slv_ndr_credit[host]),
        .drs_valid        (slv_lnk_drs_valid[host]),
        .drs_ready        (lnk_slv_drs_ready[host]),
        .drs_msg          (slv_lnk_drs_msg[host]),
        .drs_credit       (lnk_slv_drs_credit[host]),
        .bisnp_valid      (slv_lnk_bisnp_valid[host]),
        .bisnp_ready      (lnk_slv_bisnp_ready[host]),
        .bisnp_msg        (slv_lnk_bisnp_msg[host]),
        .bisnp_credit     (lnk_slv_bisnp_credit[host]),
        .port_reset_req   (lnk_slv_port_reset_req[host]),
        .port_reset_active(slv_lnk_port_reset_active[host])
    );
  end

  // Memory models
  for (genvar port = 0; port < NUM_MPORTS; port++) begin : mports
    slv_tb_mem #(
        .PORT(port)
    ) memory (
        .clk     (clk),
        .rst_n   (rst_n),
        .aw_valid(slv_mem_aw_valid[port]),
        .aw_ready(mem_slv_aw_ready[port]),
        .aw      (slv_mem_aw[port]),
        .w_valid (slv_mem_w_valid[port]),
        .w_ready (mem_slv_w_ready[port]),
        .w       (slv_mem_w[port]),
        .b_valid (mem_slv_b_valid[port]),
        .b_ready (slv_mem_b_ready[port]),
        .b       (mem_slv_b[port]),
        .ar_valid(slv_mem_ar_valid[port]),
        .ar_ready(mem_slv_ar_ready[port]),
        .ar      (slv_mem_ar[port]),
        .r_valid (mem_slv_r_valid[port]),
        .r_ready (slv_mem_r_ready[port]),
        .r       (mem_slv_r[port])
    );
  end


  // Raise an armed port reset request in the cycle after an RWD first beat
  always @(posedge clk) begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (ctrl.reset_in_rwd_line[host] && lnk_slv_rwd_valid[host] && slv_lnk_rwd_ready[host]
          && !lnk_slv_rwd_msg[host].last) begin
        ctrl.port_reset_req[host] <= 1'b1;
        ctrl.reset_in_rwd_line[host] <= 1'b0;
      end
    end
  end

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a run that makes no progress
  always @(posedge clk) begin
    if (env != null && rst_n && !env.test_done) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        slv_tb_host_ctl ctl;
        ctl = host_ctl[host];
        if (ctl.idle() || ctl.last_progress == 0) ctl.last_progress = cycle;
        if (!ctl.in_reset && !ctl.idle() && cycle - ctl.last_progress > env.watchdog_cycles)
          env.fail_now($sformatf("watchdog: host %0d made no progress for %0d cycles", host,
                                 env.watchdog_cycles));
      end
      if (cycle > env.max_cycles) env.fail_now($sformatf("cycle limit of %0d reached", env.max_cycles));
      if (model.errors >= model.max_errors) env.fail_now($sformatf("%0d errors", model.errors));
    end
    if (env != null && cycle % 20_000 == 0 && cycle > 0 && !env.test_done)
      $display("cycle %0d: %0d requests sent, %0d responses checked, %0d lines delivered, %0d errors",
               cycle, env.sum_hosts("sent"), model.counted("responses"), env.sum_hosts("lines"),
               model.errors);
  end

  // Run the test named by +test
  initial begin
    string name;
    int value;
    longint cycle_limit;
    cycle = 0;
    ctrl.rst_n = 1'b0;
    ctrl.port_reset_req = '0;
    ctrl.reset_in_rwd_line = '0;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    seed = longint'(value);
    verbose = $test$plusargs("verbose");
    model = new(NUM_HOSTS, NUM_MPORTS, BLOCK_SHIFT);
    mem_ctl = new();
    if ($value$plusargs("latency=%d", value)) mem_ctl.latency = value;
    mem_ctl.in_order = $test$plusargs("mem_in_order");
    for (int host = 0; host < MAX_HOSTS; host++) host_ctl[host] = new(host);
    env = new(ctrl, NUM_HOSTS, NUM_MPORTS, BLOCK_SHIFT);
    env.apb.idle();
    if ($value$plusargs("watchdog=%d", value)) env.watchdog_cycles = value;

    // Cap the cycle limit at +max_cycles, also where a test raises its own limit
    if ($value$plusargs("max_cycles=%d", cycle_limit)) begin
      fork
        forever begin
          @(posedge clk);
          if (env.max_cycles > cycle_limit) env.max_cycles = cycle_limit;
        end
      join_none
    end

    if (!$value$plusargs("test=%s", name)) name = "private_accept";
    env.test_name = name;
    $display("test %0s: seed %0d, %0d hosts, %0d memory ports, block shift %0d", name, seed,
             NUM_HOSTS, NUM_MPORTS, BLOCK_SHIFT);

    repeat (10) @(posedge clk);
    ctrl.rst_n <= 1'b1;
    env.run_test(name);
    env.finish_test();
  end

endmodule
