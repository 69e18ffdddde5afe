// Tracker issue stage

module slv_trk_issue
  import slv_pkg::*;
#(
    parameter int unsigned PIPE = 0,
    parameter int unsigned ENTRIES = 128,
    parameter int unsigned NUM_MPORTS = 4,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input logic [ENTRIES-1:0]              entry_candidate,
    input logic [ENTRIES-1:0]              entry_hold,
    input logic [ENTRIES-1:0][MPORT_W-1:0] entry_mport,

    // Payload read
    output logic                  issue_ram_want,
    input  logic                  issue_ram_grant,
    output logic [   LOCAL_W-1:0] issue_ram_raddr,
    input  logic [MEM_LINE_W-1:0] ram_mem_line,
    input  logic [SLOT_IDX_W-1:0] ram_slot,
    input  logic [   MPORT_W-1:0] ram_mport,
    input  op_e                   ram_op,

    // Request from the allocate stage
    input  logic                   fresh_valid,
    input  logic     [MPORT_W-1:0] fresh_mport,
    input  mem_req_t               fresh_req,
    output logic                   fresh_issue,

    output logic [ENTRIES-1:0] issue_set,

    output logic     [NUM_MPORTS-1:0] trk_mport_valid,
    output mem_req_t                  trk_mport_req,
    input  logic     [NUM_MPORTS-1:0] mport_trk_ready
);

  // Find the ports that can take a request next cycle
  logic issue_valid_i;
  logic [MPORT_W-1:0] issue_port_i;
  mem_req_t issue_req_i;
  logic issue_fire_i;
  logic issue_free_i;
  logic [NUM_MPORTS-1:0] port_open;

  // A port whose queue has room may take the next request even while the issue register
  // drives it; if the queue then fills, the register simply waits for ready.
  always_comb begin
    issue_fire_i = 1'b0;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      port_open[port] = mport_trk_ready[port];
      if (issue_valid_i && (issue_port_i == MPORT_W'(port)) && mport_trk_ready[port]) begin
        issue_fire_i = 1'b1;
      end
    end
  end

  assign issue_free_i = !issue_valid_i || issue_fire_i;

  // Find released entries whose port is open, and those of the new request's port
  logic [ENTRIES-1:0] entry_port_open;
  logic [ENTRIES-1:0] entry_fresh_port_a;

  always_comb begin
    entry_port_open = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
        if (entry_mport[entry] == MPORT_W'(port)) begin
          entry_port_open[entry] = port_open[port];
        end
      end
      entry_fresh_port_a[entry] = entry_candidate[entry] && (entry_mport[entry] == fresh_mport);
    end
  end

  // Pick a released entry and read its payload
  logic release_valid_r;
  logic [LOCAL_W-1:0] release_index_r;
  logic [ENTRIES-1:0] release_onehot_r;
  logic [ENTRIES-1:0] pick_request_p;
  logic [LOCAL_W-1:0] pick_index_p;
  logic pick_valid_p;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      release_onehot_r[entry] = release_valid_r && (release_index_r == LOCAL_W'(entry));
    end
  end

  assign pick_request_p = entry_candidate & entry_port_open & ~entry_hold & ~release_onehot_r;

  slv_rr_pick #(
      .N(ENTRIES)
  ) u_release_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .pick_req    (pick_request_p),
      .pick_advance(issue_ram_grant),
      .pick_idx    (pick_index_p),
      .pick_valid  (pick_valid_p)
  );

  logic issue_ram_ren_p;

  assign issue_ram_want  = pick_valid_p;
  assign issue_ram_ren_p = pick_valid_p && issue_ram_grant;
  assign issue_ram_raddr = pick_index_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= issue_ram_ren_p;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_ram_ren_p) begin
      release_index_r <= pick_index_p;
    end
  end

  // Load the issue register, released entries first
  logic release_load_r;
  logic [MPORT_W-1:0] release_port_r;
  mem_req_t release_req_r;
  logic fresh_port_open_a;
  logic release_port_open_r;
  logic fresh_port_released_a;

  // Take the port and request fields of a released entry from its payload read
  assign release_port_r = ram_mport;

  assign fresh_port_released_a = (entry_fresh_port_a != '0);

  always_comb begin
    fresh_port_open_a   = 1'b0;
    release_port_open_r = 1'b0;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (fresh_mport == MPORT_W'(port)) begin
        fresh_port_open_a = port_open[port];
      end
      if (release_port_r == MPORT_W'(port)) begin
        release_port_open_r = port_open[port];
      end
    end
  end

  assign release_load_r = release_valid_r && entry_candidate[release_index_r] &&
      !entry_hold[release_index_r] && issue_free_i && release_port_open_r;

  // Bypass the payload RAM only when no released entry waits for the port, to keep the
  // round-robin fair.
  assign fresh_issue = fresh_valid && !release_valid_r && issue_free_i && fresh_port_open_a &&
      !fresh_port_released_a;

  assign release_req_r.write = (ram_op == OP_WRNC) || (ram_op == OP_WRBACK);
  assign release_req_r.entry = global_entry(release_index_r);
  assign release_req_r.slot = ram_slot;
  assign release_req_r.mem_line = ram_mem_line;

  assign issue_set = release_onehot_r & {ENTRIES{release_load_r}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_i <= 1'b0;
    end else if (release_load_r || fresh_issue || issue_fire_i) begin
      issue_valid_i <= release_load_r || fresh_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (release_load_r) begin
      issue_port_i <= release_port_r;
      issue_req_i  <= release_req_r;
    end else if (fresh_issue) begin
      issue_port_i <= fresh_mport;
      issue_req_i  <= fresh_req;
    end
  end

  // Drive the memory ports
  always_comb begin
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      trk_mport_valid[port] = issue_valid_i && (issue_port_i == MPORT_W'(port));
    end
  end

  assign trk_mport_req = issue_req_i;

  function automatic logic [TRK_IDX_W-1:0] global_entry(input logic [LOCAL_W-1:0] local_index);
    logic [TRK_IDX_W-1:0] index;
    index = '0;
    index[LOCAL_W-1:0] = local_index;
    index[TRK_IDX_W-1] = PIPE[0];
    return index;
  endfunction

endmodule
