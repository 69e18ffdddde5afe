// Memory model controls and record

class slv_tb_mem_ctl;
  int latency;
  bit in_order;
  int ar_ready_percent;
  int aw_ready_percent;
  int w_ready_percent;
  int gap_percent;
  bit keep_on_reset;
  axi_resp_e error_resp;
  int error_beats;
  int r_gap_percent;

  // Responses of a port held back to a chosen cycle: the B handshake, or the last R beat, falls in
  // that cycle at the earliest
  longint b_hold_until[MAX_MPORTS];
  longint r_hold_until[MAX_MPORTS];

  // Fail a host AR or AW to a channel line while a host write of that line, or for an AW a host
  // read of it, is still outstanding, because the memory may complete the two in either order
  bit check_line_overlap;

  // Record of every port
  int reads[MAX_MPORTS];
  int writes[MAX_MPORTS];
  int read_errors;
  int write_errors;
  int scrub_reads;
  int sanitize_writes;
  longint last_ar_cycle;
  longint last_r_cycle;
  int outstanding[MAX_MPORTS];
  int responses_waiting[MAX_MPORTS];
  int reads_waiting[MAX_MPORTS];
  longint first_b_cycle[MAX_MPORTS];
  longint first_r_done_cycle[MAX_MPORTS];
  int line_overlaps;

  // Host completions handed over at the ports, kept while a test asks for them
  typedef struct {
    longint cycle;
    int port;
    longint addr;
    bit write;
  } completion_t;
  bit keep_completions;
  completion_t completions[$];

  // Sanitize writes in the cycle their AW is first offered, kept while a test asks for them. W
  // carries no ID, so a sanitize write is known only by its AW.
  typedef struct {
    longint cycle;
    int port;
    longint addr;
  } offer_t;
  bit keep_sanitize_offers;
  offer_t sanitize_offers[$];

  // Lines a test places in memory, by channel key, taken by the port at its next cycle
  slv_line_t preload[longint];

  // Stale data in lines never written, standing for what memory held before the reset. Set it
  // before any traffic, because a line written with zeros is only kept while it is set.
  bit fill;

  function new();
    latency = 80;
    in_order = 1'b0;
    ar_ready_percent = 75;
    aw_ready_percent = 75;
    w_ready_percent = 90;
    gap_percent = 20;
    keep_on_reset = 1'b0;
    error_resp = AXI_RESP_SLVERR;
    error_beats = 0;
    r_gap_percent = 0;
    check_line_overlap = 1'b0;
    keep_completions = 1'b0;
    keep_sanitize_offers = 1'b0;
    fill = $test$plusargs("mem_fill");
    line_overlaps = 0;
    read_errors = 0;
    write_errors = 0;
    scrub_reads = 0;
    sanitize_writes = 0;
    foreach (reads[port]) begin
      reads[port] = 0;
      writes[port] = 0;
      outstanding[port] = 0;
      responses_waiting[port] = 0;
      reads_waiting[port] = 0;
      b_hold_until[port] = 0;
      r_hold_until[port] = 0;
      first_b_cycle[port] = -1;
      first_r_done_cycle[port] = -1;
    end
  endfunction

  // Hold every response of the given ports until released
  function void hold(bit [MAX_MPORTS-1:0] ports);
    for (int port = 0; port < MAX_MPORTS; port++) begin
      if (!ports[port]) continue;
      b_hold_until[port] = 64'h7fff_ffff_ffff_ffff;
      r_hold_until[port] = 64'h7fff_ffff_ffff_ffff;
    end
  endfunction

  function void release_at(bit [MAX_MPORTS-1:0] ports, longint at_cycle);
    for (int port = 0; port < MAX_MPORTS; port++) begin
      if (!ports[port]) continue;
      b_hold_until[port] = at_cycle;
      r_hold_until[port] = at_cycle;
      first_b_cycle[port] = -1;
      first_r_done_cycle[port] = -1;
    end
  endfunction

  // Data of a line that was never written
  function slv_line_t unwritten(int port, longint line);
    slv_line_t data;
    if (!fill) return '0;
    for (int word = 0; word < $bits(slv_line_t) / 64; word++)
      data[word * 64 +: 64] = {8'hA5, 4'(port), 4'(word), 48'(line)};
    return data;
  endfunction

  // Drop all backpressure, for latency figures
  function void quiet();
    ar_ready_percent = 100;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    gap_percent = 0;
  endfunction

  function void noisy();
    ar_ready_percent = 75;
    aw_ready_percent = 75;
    w_ready_percent = 90;
    gap_percent = 20;
  endfunction
endclass
