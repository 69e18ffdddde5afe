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

  // Lines a test places in memory, by channel key, taken by the port at its next cycle
  slv_line_t preload[longint];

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
    read_errors = 0;
    write_errors = 0;
    scrub_reads = 0;
    sanitize_writes = 0;
    foreach (reads[port]) begin
      reads[port] = 0;
      writes[port] = 0;
      outstanding[port] = 0;
    end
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
