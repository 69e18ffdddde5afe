// Host model controls and record

class slv_tb_host_ctl;
  int host;

  // Directed messages, sent in order on their channel
  slv_model_txn req_queue[$];
  slv_model_txn rwd_queue[$];
  slv_tb_gen gen;

  // Caching agent of shared-coherent lines, and the BIAcks it has released
  slv_tb_cache cache;
  int biack_ready[$];

  // Behaviour
  int ready_percent;
  int ndr_ready_percent;
  int drs_ready_percent;
  int bisnp_ready_percent;
  int credit_gap_percent;
  int withhold_per_mille;
  int withhold_max;
  int issue_percent;
  int max_outstanding;
  bit lifo_tags;
  bit allow_bisnp;
  int link_ndr_credits;
  int link_drs_credits;
  int link_bisnp_credits;
  // Link credit grants held back to a cycle, by channel
  localparam int LINK_NDR = 0;
  localparam int LINK_DRS = 1;
  localparam int LINK_BISNP = 2;
  longint link_hold_until[3];
  // Link credits that the device holds, by channel
  int device_credits[3];
  int overrun_requests;
  int rwd_overrun_requests;
  int birsp_overrun_requests;
  int dup_requests;
  bit rwd_beat1_noise;
  bit reset_requested;
  // Idle cycles between the beats of an RWD line, and a DRS second beat held by ready
  int rwd_gap_percent;
  int rwd_gap_max;
  bit drs_hold_last;

  // Record
  slv_model_txn outstanding[int];
  slv_model_txn finished[$];
  bit keep_finished;
  int requests_sent;
  int pipe_lines_shift;
  int sent_in_pipe[MAX_PIPES];
  int reads_done;
  int writes_done;
  int lines_delivered;
  int issue_chances;
  int issues_drawn;
  longint read_latency_sum;
  int errors_answered;
  int dups_sent;
  int overruns_sent;
  int resets_seen;
  int bisnp_seen;
  longint last_progress;
  bit in_reset;
  bit bisnp_offered;
  int req_credits;
  int rwd_credits;
  int birsp_credits;
  longint reset_end_cycle;
  longint first_credit_cycle;
  longint full_credit_cycle;
  int credit_strobes;

  // Cycle of the first REQ credit after the global reset, and of the first link grant of each
  // device-to-host channel after it
  longint link_open_cycle;
  longint link_first_grant[3];

  // Credit strobes of the port since it last opened, by channel, while a test asks for them
  localparam int CREDIT_REQ = 0;
  localparam int CREDIT_RWD = 1;
  localparam int CREDIT_BIRSP = 2;
  bit log_credits;
  longint credit_log[3][$];

  // Response transfers with the cycle each message was first offered, while a test asks for them
  typedef struct {
    bit drs;
    int tag;
    bit last;
    longint offer_cycle;
    longint cycle;
    int load_class;
  } beat_t;
  bit keep_beats;
  beat_t beats[$];
  bit ndr_offered;
  bit drs_offered;
  int drs_lines_paired;
  int rwd_gap_lines;

  // Link transfers, for rate figures
  longint rwd_beats;
  longint ndr_messages;
  longint drs_beats;

  function new(int host);
    this.host = host;
    gen = null;
    ready_percent = 85;
    ndr_ready_percent = -1;
    drs_ready_percent = -1;
    bisnp_ready_percent = -1;
    cache = null;
    bisnp_offered = 1'b0;
    credit_gap_percent = 20;
    withhold_per_mille = 3;
    withhold_max = 100;
    issue_percent = 100;
    max_outstanding = NUM_TAGS;
    lifo_tags = 1'b0;
    allow_bisnp = 1'b0;
    link_ndr_credits = 16;
    link_drs_credits = 16;
    link_bisnp_credits = 8;
    foreach (link_hold_until[channel]) link_hold_until[channel] = 0;
    foreach (device_credits[channel]) device_credits[channel] = 0;
    overrun_requests = 0;
    rwd_overrun_requests = 0;
    birsp_overrun_requests = 0;
    dup_requests = 0;
    rwd_beat1_noise = 1'b0;
    reset_requested = 1'b0;
    rwd_gap_percent = 0;
    rwd_gap_max = 4;
    drs_hold_last = 1'b0;
    log_credits = 1'b0;
    keep_beats = 1'b0;
    ndr_offered = 1'b0;
    drs_offered = 1'b0;
    keep_finished = 1'b0;
    pipe_lines_shift = 0;
    clear_counts();
  endfunction

  function void clear_counts();
    requests_sent = 0;
    foreach (sent_in_pipe[pipe]) sent_in_pipe[pipe] = 0;
    reads_done = 0;
    writes_done = 0;
    lines_delivered = 0;
    issue_chances = 0;
    issues_drawn = 0;
    read_latency_sum = 0;
    errors_answered = 0;
    dups_sent = 0;
    overruns_sent = 0;
    resets_seen = 0;
    bisnp_seen = 0;
    drs_lines_paired = 0;
    rwd_gap_lines = 0;
  endfunction

  // Drop all backpressure, for latency figures
  function void quiet();
    ready_percent = 100;
    credit_gap_percent = 0;
    withhold_per_mille = 0;
  endfunction

  // Pipeline of a line: parity of its line bits inside the block
  function int pipe_of(bit [HPA_LINE_W-1:0] addr);
    int parity;
    parity = 0;
    for (int bit_index = 0; bit_index < pipe_lines_shift; bit_index++)
      parity ^= int'(addr[bit_index]);
    return parity;
  endfunction

  function bit idle();
    return outstanding.size() == 0 && req_queue.size() == 0 && rwd_queue.size() == 0;
  endfunction

  // Queue a directed message
  function slv_model_txn send(bit rwd, bit [OPCODE_W-1:0] opcode, bit [HPA_LINE_W-1:0] addr,
                              slv_line_t data = '0, bit [1:0] poison_beats = 2'b00);
    slv_model_txn txn;
    txn = new();
    txn.host = host;
    txn.rwd = rwd;
    txn.opcode = opcode;
    txn.addr = addr;
    txn.data = data;
    txn.poison_beats = poison_beats;
    txn.want_tag = -1;
    if (rwd) rwd_queue.push_back(txn);
    else req_queue.push_back(txn);
    return txn;
  endfunction

  function string outstanding_text();
    string text;
    int shown;
    text = "";
    shown = 0;
    foreach (outstanding[tag]) begin
      if (shown < 8)
        text = {text, $sformatf("\n    %0s issued at cycle %0d", outstanding[tag].describe(),
                                outstanding[tag].issue_cycle)};
      shown++;
    end
    if (shown > 8) text = {text, $sformatf("\n    ... and %0d more", shown - 8)};
    return text;
  endfunction
endclass
