// Multi-source record queue

module slv_record_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned SOURCES = 4,
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned DROP_W  = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [SOURCES-1:0]            rec_push,
    input logic [SOURCES-1:0][WIDTH-1:0] rec_push_data,

    output logic               rec_valid,
    output logic [  WIDTH-1:0] rec_data,
    input  logic               rec_pop,
    output logic [COUNT_W-1:0] rec_count,
    output logic [ DROP_W-1:0] rec_dropped
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned RANK_W = $clog2(SOURCES + 1);
  localparam int unsigned SUM_W = (RANK_W > COUNT_W) ? RANK_W : COUNT_W;

  logic [WIDTH-1:0] entry_data_q[DEPTH];
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] entry_count_q;
  logic [DROP_W-1:0] dropped_q;

  logic pop;
  logic [SUM_W-1:0] room;
  logic [SOURCES-1:0][RANK_W-1:0] source_rank;
  logic [SOURCES-1:0] source_accept;
  logic [SOURCES-1:0][POINTER_W-1:0] source_target;
  logic [RANK_W-1:0] push_total;
  logic [SUM_W-1:0] push_accepted;
  logic [SUM_W-1:0] push_lost;
  logic [DEPTH-1:0] entry_write;
  logic [DEPTH-1:0][WIDTH-1:0] entry_write_data;

  // Pointers wrap by overflow
  if (DEPTH != (1 << POINTER_W)) begin : g_depth_check
    $error("slv_record_queue: DEPTH %0d is not a power of two", DEPTH);
  end

  // Pop the head
  assign rec_valid = (entry_count_q != '0);
  assign rec_data = entry_data_q[read_pointer_q];
  assign pop = rec_valid && rec_pop;
  assign rec_count = entry_count_q;
  assign rec_dropped = dropped_q;

  // Room counts the slot freed by a pop in the same cycle
  assign room = SUM_W'(DEPTH) - SUM_W'(entry_count_q) + SUM_W'(pop);

  // Rank the pushes of this cycle, lowest source first
  always_comb begin
    logic [RANK_W-1:0] running;
    running = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      source_rank[source] = running;
      running = running + RANK_W'(rec_push[source]);
    end
    push_total = running;
  end

  // Place every push that fits
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    assign source_accept[source] = rec_push[source] && (SUM_W'(source_rank[source]) < room);
    assign source_target[source] = write_pointer_q + POINTER_W'(source_rank[source]);
  end

  assign push_accepted = (SUM_W'(push_total) < room) ? SUM_W'(push_total) : room;
  assign push_lost = SUM_W'(push_total) - push_accepted;

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      entry_write[entry] = 1'b0;
      entry_write_data[entry] = '0;
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (source_accept[source] && (source_target[source] == POINTER_W'(entry))) begin
          entry_write[entry] = 1'b1;
          entry_write_data[entry] = entry_write_data[entry] | rec_push_data[source];
        end
      end
    end
  end

  // Store records
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (entry_write[entry]) begin
        entry_data_q[entry] <= entry_write_data[entry];
      end
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_accepted != '0) begin
      write_pointer_q <= write_pointer_q + POINTER_W'(push_accepted);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_count_q <= '0;
    end else if ((push_accepted != '0) || pop) begin
      entry_count_q <= COUNT_W'(SUM_W'(entry_count_q) + push_accepted - SUM_W'(pop));
    end
  end

  // Count lost records, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (push_lost != '0) begin
      if ({1'b0, dropped_q} + (DROP_W + 1)'(push_lost) > (DROP_W + 1)'({DROP_W{1'b1}})) begin
        dropped_q <= '1;
      end else begin
        dropped_q <= dropped_q + DROP_W'(push_lost);
      end
    end
  end

endmodule
