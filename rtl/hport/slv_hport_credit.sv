// Host port receive credits

module slv_hport_credit #(
    parameter  int unsigned CREDITS = 8,
    parameter  int unsigned FREE_W  = 2,
    localparam int unsigned COUNT_W = $clog2(CREDITS + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              port_open,
    input  logic              port_open_next,
    input  logic              msg_valid,
    input  logic              msg_consume,
    input  logic              msg_continue_next,
    input  logic [FREE_W-1:0] free_count,
    output logic              credit_strobe,
    output logic              msg_ready,
    output logic              overrun
);

  logic [COUNT_W-1:0] credit_count;
  logic credit_init;
  logic credit_return;
  logic credit_available;
  logic credit_available_next;
  logic credit_strobe_q;
  logic msg_ready_q;
  logic msg_ready_next;
  logic overrun_seen_q;
  logic overrun_seen_enable;
  logic msg_transfer;

  // Hold every credit while the port is closed
  assign credit_init = !port_open;

  // Return freed credits
  slv_credit_rx #(
      .CREDITS(CREDITS),
      .FREE_W (FREE_W)
  ) u_credit_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .crd_init      (credit_init),
      .crd_free_count(free_count),
      .crd_return    (credit_return)
  );

  // Register the strobe to the link block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_strobe_q <= 1'b0;
    end else begin
      credit_strobe_q <= credit_return && port_open_next;
    end
  end

  assign credit_strobe = credit_strobe_q;

  // Count credits held by the host
  slv_credit_tx #(
      .MAX_CREDITS(CREDITS)
  ) u_host_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_init     (credit_init),
      .crd_return   (credit_strobe_q),
      .crd_consume  (msg_consume),
      .crd_available(credit_available),
      .crd_count    (credit_count)
  );

  // Predict the host's credit for the next cycle
  assign credit_available_next = port_open && (credit_strobe_q || (credit_count > COUNT_W'(1))
      || (credit_available && !msg_consume));

  // Register ready
  assign msg_ready_next = port_open_next && (msg_continue_next || credit_available_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_ready_q <= 1'b0;
    end else begin
      msg_ready_q <= msg_ready_next;
    end
  end

  assign msg_ready = msg_ready_q;

  // Flag an overrun once per stalled message
  assign msg_transfer = msg_valid && msg_ready_q;
  assign overrun = msg_valid && port_open && !msg_ready_q && !overrun_seen_q;
  assign overrun_seen_enable = overrun || msg_transfer || !port_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_seen_q <= 1'b0;
    end else if (overrun_seen_enable) begin
      overrun_seen_q <= overrun;
    end
  end

endmodule
