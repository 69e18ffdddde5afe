// Flop FIFO

module slv_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] fifo_count
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(DEPTH - 1);

  logic [WIDTH-1:0] entry_data_q[DEPTH];
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] entry_count_q;
  logic push;
  logic pop;

  // Decode handshakes
  assign in_ready = (entry_count_q != COUNT_W'(DEPTH));
  assign out_valid = (entry_count_q != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Store entries
  always_ff @(posedge clk) begin
    if (push) begin
      entry_data_q[write_pointer_q] <= in_data;
    end
  end

  assign out_data = entry_data_q[read_pointer_q];

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + 1'b1;
    end
  end

  // Track occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_count_q <= '0;
    end else if (push != pop) begin
      entry_count_q <= push ? entry_count_q + 1'b1 : entry_count_q - 1'b1;
    end
  end

  assign fifo_count = entry_count_q;

endmodule
