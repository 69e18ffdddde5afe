// Tracker unit testbench

module slv_trk_tb
  import slv_pkg::*;
#(
    parameter int unsigned ENTRIES       = 128,
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_MPORTS    = 4,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2
);

  localparam int unsigned PIPE = 0;
  localparam int unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned LINE_COUNT = 6;
  localparam int unsigned LOCAL_W = $clog2(ENTRIES);
  localparam int OUTCOME_RANDOM = -1;
  localparam int ENTRY_FREE = -1;
  localparam int SEND_HELD = 32'h7fff_ffff;

  // Two wake lanes a half, each serving every second entry, so a completion that queues wins
  // within one round-robin pass of its lane and one cycle for the registered pick
  localparam int unsigned LANE_BOUND = ENTRIES / 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Tracker ports
  logic dec_trk_valid;
  trk_req_t dec_trk_req;
  logic trk_dbuf_release_valid;
  logic [SLOT_IDX_W-1:0] trk_dbuf_release_slot;
  logic [NUM_MPORTS-1:0] trk_mport_valid;
  mem_req_t trk_mport_req;
  logic [NUM_MPORTS-1:0] mport_trk_ready;
  logic [NUM_MPORTS-1:0] mport_trk_rd_done_valid;
  mem_done_t [NUM_MPORTS-1:0] mport_trk_rd_done;
  logic [NUM_MPORTS-1:0] mport_trk_wr_done_valid;
  mem_done_t [NUM_MPORTS-1:0] mport_trk_wr_done;
  logic [NUM_HOSTS-1:0] trk_hport_ndr_valid;
  ndr_ready_t [NUM_HOSTS-1:0] trk_hport_ndr;
  logic [NUM_HOSTS-1:0] hport_trk_ndr_take;
  logic [NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count;
  logic [COUNT_W-1:0] trk_qos_occupancy;
  logic [1:0] trk_dcm_gen_busy;
  logic [NUM_HOSTS-1:0] trk_hport_busy;
  logic trk_ras_error_valid;
  error_record_t trk_ras_error;
  logic trk_sf_lookup_valid;
  sf_lookup_t trk_sf_lookup;
  logic sf_trk_read_ready;
  logic sf_trk_wrback_ready;
  logic sf_trk_result_valid;
  sf_result_t sf_trk_result;
  logic trk_sf_evict_valid;
  logic [TRK_IDX_W-1:0] trk_sf_evict_entry;
  logic sf_trk_bi_done_valid;
  logic [TRK_IDX_W-1:0] sf_trk_bi_done_entry;
  logic [NUM_HOSTS-1:0] hport_trk_drs_take;
  logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] hport_trk_drs_slot;

  slv_trk #(
      .PIPE         (PIPE),
      .ENTRIES      (ENTRIES),
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_MPORTS   (NUM_MPORTS),
      .RWD_RESERVE  (RWD_RESERVE),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) u_trk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dec_trk_valid           (dec_trk_valid),
      .dec_trk_req             (dec_trk_req),
      .trk_dbuf_release_valid  (trk_dbuf_release_valid),
      .trk_dbuf_release_slot   (trk_dbuf_release_slot),
      .trk_mport_valid         (trk_mport_valid),
      .trk_mport_req           (trk_mport_req),
      .mport_trk_ready         (mport_trk_ready),
      .mport_trk_rd_done_valid (mport_trk_rd_done_valid),
      .mport_trk_rd_done       (mport_trk_rd_done),
      .mport_trk_wr_done_valid (mport_trk_wr_done_valid),
      .mport_trk_wr_done       (mport_trk_wr_done),
      .trk_hport_ndr_valid     (trk_hport_ndr_valid),
      .trk_hport_ndr           (trk_hport_ndr),
      .hport_trk_ndr_take      (hport_trk_ndr_take),
      .trk_qos_entry_free_count(trk_qos_entry_free_count),
      .trk_qos_occupancy       (trk_qos_occupancy),
      .trk_dcm_gen_busy        (trk_dcm_gen_busy),
      .trk_hport_busy          (trk_hport_busy),
      .trk_ras_error_valid     (trk_ras_error_valid),
      .trk_ras_error           (trk_ras_error),
      .trk_sf_lookup_valid     (trk_sf_lookup_valid),
      .trk_sf_lookup           (trk_sf_lookup),
      .sf_trk_read_ready       (sf_trk_read_ready),
      .sf_trk_wrback_ready     (sf_trk_wrback_ready),
      .sf_trk_result_valid     (sf_trk_result_valid),
      .sf_trk_result           (sf_trk_result),
      .trk_sf_evict_valid      (trk_sf_evict_valid),
      .trk_sf_evict_entry      (trk_sf_evict_entry),
      .sf_trk_bi_done_valid    (sf_trk_bi_done_valid),
      .sf_trk_bi_done_entry    (sf_trk_bi_done_entry),
      .hport_trk_drs_take      (hport_trk_drs_take),
      .hport_trk_drs_slot      (hport_trk_drs_slot)
  );

  // Request records of the reference model
  typedef struct {
    int unsigned host;
    int unsigned tag;
    op_e op;
    status_e status;
    logic coherent;
    logic generation;
    logic [DPA_LINE_W-1:0] line;
    logic [MEM_LINE_W-1:0] mem_line;
    int unsigned mport;
    logic rwd;
    int send_cycle;
    bit hold_memory;
    int outcome;
    logic [DPA_LINE_W-1:0] victim;
    bit hold_take;
    bit hold_bi;
    bit hold_outcome;
    int want_tag;
  } stimulus_t;

  typedef struct {
    stimulus_t stim;
    bit ok;
    bit write;
    bit wrback;
    bit coherent_read;
    bit filtered;
    int unsigned slot;
    int unsigned entry;
    longint alloc_cycle;
    bit presented;
    longint present_cycle;
    bit issued;
    longint issue_cycle;
    bit woken;
    longint woken_cycle;
    bit lane_wait;
    longint lane_wait_cycle;
    bit lane_won;
    longint lane_won_cycle;
    bit done_error;
    bit released;
    bit ndr_taken;
    longint ndr_cycle;
    bit error_recorded;
    bit completed;
    bit hold_memory;
    longint release_cycle;
    int lookups;
    longint lookup_cycle;
    bit lookup_pending;
    bit go;
    longint go_cycle;
    bit bi_wait;
    bit wake_wait;
    longint wake_cycle;
    bit retry_wait;
    bit filter_refused;
    bit hold_bi;
    bit hold_outcome;
    bit data_done;
    bit taken;
    longint take_cycle;
    bit hold_take;
  } record_t;

  typedef struct {
    int requester;
    logic [DPA_LINE_W-1:0] line;
    longint outcome_cycle;
    bit reported;
    int unsigned entry;
    longint alloc_cycle;
    bit looked_up;
    longint lookup_cycle;
    bit executed;
    bit retired;
    longint retire_cycle;
    bit hold_bi;
  } eviction_t;

  // A lookup at the filter, or a back-invalidate waiting to finish
  typedef struct {
    bit eviction;
    int id;
    longint due_cycle;
  } filter_item_t;

  typedef struct {
    int id;
    longint due_cycle;
  } memory_item_t;

  record_t records[$];
  stimulus_t stimulus_queue[$];
  memory_item_t memory_pending[NUM_MPORTS][$];
  memory_item_t take_pending[NUM_HOSTS][$];
  eviction_t evictions[$];
  int unreported_evictions[$];
  int retry_waiters[$];
  filter_item_t filter_pending[$];
  filter_item_t done_pending[$];
  int slot_owner[1 << SLOT_IDX_W];
  int entry_owner[1 << TRK_IDX_W];
  int tag_owner[NUM_HOSTS][NUM_TAGS];
  bit [NUM_HOSTS-1:0] ndr_hold;
  bit [NUM_MPORTS-1:0] port_block;
  logic [DPA_LINE_W-1:0] lines[LINE_COUNT];

  longint cycle;
  longint last_progress;
  int unsigned errors;
  int unsigned entries_in_use;
  int unsigned requests_in_use;
  int unsigned evict_slots;
  int unsigned live_by_host[NUM_HOSTS];
  int unsigned live_by_generation[2];
  int unsigned expected_free_count[NUM_HOSTS];
  int unsigned allocated_by_host[NUM_HOSTS];
  int unsigned freed_by_host[NUM_HOSTS];
  int unsigned reported_free_by_host[NUM_HOSTS];
  logic [NUM_HOSTS-1:0] expected_host_busy;
  logic [1:0] expected_generation_busy;
  int unsigned request_rate;
  int unsigned take_rate;
  int unsigned ready_rate;
  int unsigned refuse_rate;
  int unsigned write_error_rate;
  int unsigned long_latency_rate;
  int unsigned coherent_rate;
  int unsigned sf_read_rate;
  int unsigned sf_wrback_rate;
  int unsigned sf_latency;
  int unsigned bi_delay;
  int unsigned drs_delay;
  int unsigned wait_bi_rate;
  int unsigned evict_rate;
  int unsigned retry_rate;
  int unsigned wrback_refuse_rate;
  int unsigned evictions_started;
  int unsigned retries_sent;
  int unsigned refusals_sent;
  bit pair_pending;
  bit filter_paced;
  bit filter_closed;
  bit filter_read_closed;
  bit filter_wrback_closed;
  bit [2:0] filter_accepts;
  string test_name;
  int unsigned seed;
  int unsigned request_total;
  logic [NUM_HOSTS-1:0] take_enable;

  assign hport_trk_ndr_take = trk_hport_ndr_valid & take_enable & ~ndr_hold;

  // Report a failed check
  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors >= 20) begin
      $display("FAIL: %s stopped after %0d errors", test_name, errors);
      $finish;
    end
  endfunction

  function automatic int unsigned draw(input int unsigned range);
    return $urandom_range(range - 1, 0);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return draw(100) < percent;
  endfunction

  function automatic logic [TRK_IDX_W-1:0] global_entry(input int unsigned local_index);
    return TRK_IDX_W'(local_index) | TRK_IDX_W'(PIPE << (TRK_IDX_W - 1));
  endfunction

  function automatic bit is_read(input op_e op);
    return (op == OP_RDNC) || (op == OP_RDS) || (op == OP_RDE);
  endfunction

  // Build a line set in which pairs of lines share a hash
  function automatic void build_lines();
    lines[0] = DPA_LINE_W'(33'h0_1234_5678);
    lines[1] = lines[0] ^ DPA_LINE_W'(33'h0_0000_1001);
    lines[2] = DPA_LINE_W'(33'h1_0abc_0def);
    lines[3] = lines[2] ^ DPA_LINE_W'(33'h0_0000_5005);
    lines[4] = DPA_LINE_W'(33'h0_7777_0123);
    lines[5] = DPA_LINE_W'(33'h0_0f0f_0f0f);
  endfunction

  function automatic int unsigned port_of_line(input logic [DPA_LINE_W-1:0] line);
    return int'(line[7:6] ^ line[1:0]) % NUM_MPORTS;
  endfunction

  // Make a request from the stimulus fields
  function automatic stimulus_t make_stimulus(input int unsigned host, input op_e op,
                                              input status_e status, input logic coherent,
                                              input int unsigned line_index);
    stimulus_t stim;
    stim.host = host;
    stim.tag = 0;
    stim.op = op;
    stim.status = status;
    stim.coherent = coherent;
    stim.generation = 1'(draw(2));
    stim.line = lines[line_index];
    stim.mem_line = MEM_LINE_W'(lines[line_index]) ^ MEM_LINE_W'(34'h2_5a5a_0000);
    stim.mport = port_of_line(lines[line_index]);
    stim.rwd = (op == OP_WRNC) || (op == OP_WRBACK) || ((op == OP_BAD) && draw(2) == 1);
    stim.send_cycle = -1;
    stim.hold_memory = 1'b0;
    stim.outcome = OUTCOME_RANDOM;
    stim.victim = '0;
    stim.hold_take = 1'b0;
    stim.hold_bi = 1'b0;
    stim.hold_outcome = 1'b0;
    stim.want_tag = -1;
    return stim;
  endfunction

  function automatic stimulus_t random_stimulus();
    op_e op;
    status_e status;
    int unsigned pick;
    pick = draw(100);
    if (pick < 25) op = OP_RDNC;
    else if (pick < 40) op = OP_RDS;
    else if (pick < 50) op = OP_RDE;
    else if (pick < 80) op = OP_WRNC;
    else op = OP_WRBACK;
    status = STATUS_OK;
    if (chance(refuse_rate)) begin
      pick = draw(3);
      status = (pick == 0) ? STATUS_DECODE_ERR : (pick == 1) ? STATUS_ACCESS_ERR : STATUS_OPCODE_ERR;
      if (status == STATUS_OPCODE_ERR) op = OP_BAD;
    end
    return make_stimulus(draw(NUM_HOSTS), op, status, 1'(chance(coherent_rate)), draw(LINE_COUNT));
  endfunction

  function automatic int free_tag(input int unsigned host);
    int start;
    start = draw(NUM_TAGS);
    for (int offset = 0; offset < NUM_TAGS; offset++) begin
      if (tag_owner[host][(start+offset)%NUM_TAGS] < 0) return (start + offset) % NUM_TAGS;
    end
    return -1;
  endfunction

  function automatic int lowest_free_slot();
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (slot_owner[slot] < 0) return slot;
    end
    return -1;
  endfunction

  function automatic int record_of_slot(input logic [SLOT_IDX_W-1:0] slot);
    if (slot_owner[slot] < 0) begin
      fail($sformatf("slot %0d has no request", slot));
    end
    return slot_owner[slot];
  endfunction

  // Entries are named by record number, by -2 minus the eviction number, or free
  function automatic int eviction_owner(input int index);
    return -2 - index;
  endfunction

  function automatic void claim_entry(input int unsigned entry, input int owner);
    if (entry_owner[entry] != ENTRY_FREE) begin
      fail($sformatf("entry %0d allocated while it holds owner %0d", entry, entry_owner[entry]));
    end
    entry_owner[entry] = owner;
  endfunction

  // Count live evictions of a line
  function automatic bit line_under_eviction(input logic [DPA_LINE_W-1:0] line);
    foreach (evictions[index]) begin
      if (!evictions[index].retired && (evictions[index].line == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check same-line order when a request first reaches a memory port
  function automatic void check_order(input int id);
    record_t issuing;
    issuing = records[id];
    for (int other = 0; other < records.size(); other++) begin
      if ((other == id) || !records[other].ok || records[other].completed) continue;
      if ((records[other].stim.line != issuing.stim.line) ||
          (records[other].stim.coherent != issuing.stim.coherent))
        continue;
      if ((records[other].alloc_cycle < issuing.alloc_cycle) && !issuing.wrback &&
          !records[other].woken) begin
        fail($sformatf("request %0d issued before older request %0d of its line woke", id, other));
      end
      // A WrBack makes every other same-line request still in the tracker wait for it; the
      // issue register is one stage deep, so a request presented by the next cycle had left
      if (records[other].wrback && !issuing.wrback &&
          (records[other].alloc_cycle > issuing.alloc_cycle) &&
          (issuing.present_cycle > records[other].alloc_cycle + 1) && !records[other].woken) begin
        fail($sformatf(
             "request %0d (allocated %0d, presented %0d) issued ahead of younger WrBack %0d (allocated %0d)",
             id,
             issuing.alloc_cycle,
             issuing.present_cycle,
             other,
             records[other].alloc_cycle
             ));
      end
    end
  endfunction

  // Check that a lookup comes at the head of its line
  function automatic void check_lookup_order(input int id);
    for (int other = 0; other < records.size(); other++) begin
      if ((other == id) || !records[other].ok || records[other].completed) continue;
      if ((records[other].stim.line != records[id].stim.line) || !records[other].stim.coherent)
        continue;
      if ((records[other].alloc_cycle < records[id].alloc_cycle) && !records[id].wrback &&
          !records[other].woken) begin
        fail($sformatf("request %0d looked up before older request %0d of its line woke", id, other
             ));
      end
    end
  endfunction

  // Check that no eviction of the line holds a lookup
  // An eviction holds every request of its victim line from the cycle after its allocation,
  // older ones included, except its requester and WrBacks. An entry that had passed the filter
  // never looks up again.
  function automatic void check_lookup_unheld(input int id);
    foreach (evictions[index]) begin
      if (!records[id].wrback && evictions[index].reported && !evictions[index].retired &&
          (evictions[index].requester != id) &&
          (evictions[index].line == records[id].stim.line)) begin
        fail($sformatf(
             "request %0d (allocated %0d) looked up while eviction %0d (allocated %0d) of its line is live",
             id,
             records[id].alloc_cycle,
             index,
             evictions[index].alloc_cycle
             ));
      end
    end
  endfunction

  // Check that an eviction looks up after the passed entries of its victim
  // The eviction counts entries that passed the filter before it was allocated, WrBacks, and
  // entries that skip the filter once released to memory, which is a cycle before they show.
  function automatic void check_eviction_order(input int index);
    bit older;
    bit counted;
    longint start;
    start = evictions[index].alloc_cycle;
    for (int other = 0; other < records.size(); other++) begin
      if (!records[other].ok || records[other].completed || records[other].woken) continue;
      if ((records[other].stim.line != evictions[index].line) || !records[other].stim.coherent)
        continue;
      older = (records[other].alloc_cycle < start) ||
          ((records[other].alloc_cycle == start) && records[other].wrback);
      counted = records[other].wrback || (records[other].go && (records[other].go_cycle < start)) ||
          (!records[other].filtered && records[other].presented &&
           (records[other].present_cycle <= start + 1));
      if (older && counted) begin
        fail($sformatf(
             "eviction %0d looked up before passed request %0d of its victim", index, other));
      end
    end
  endfunction

  // Pick the filter outcome of a lookup
  function automatic sf_outcome_e pick_outcome(input int id);
    int unsigned pick;
    if ((records[id].stim.outcome != OUTCOME_RANDOM) && (records[id].lookups == 1)) begin
      return sf_outcome_e'(records[id].stim.outcome);
    end
    if (records[id].wrback) begin
      return chance(wrback_refuse_rate) ? SF_REFUSE : SF_PROCEED;
    end
    pick = draw(100);
    if ((pick < evict_rate) && (records[id].stim.op != OP_RDNC) &&
        (evict_slots < EVICT_RESERVE)) begin
      return SF_EVICT;
    end
    if ((pick < evict_rate + retry_rate) && (evict_slots != 0)) begin
      return SF_RETRY;
    end
    if (pick < evict_rate + retry_rate + wait_bi_rate) begin
      return SF_WAIT_BI;
    end
    return SF_PROCEED;
  endfunction

  function automatic logic [DPA_LINE_W-1:0] pick_victim(input int id, output bit found);
    int start;
    logic [DPA_LINE_W-1:0] line;
    found = 1'b0;
    if ((records[id].stim.outcome == int'(SF_EVICT)) && (records[id].lookups == 1)) begin
      found = 1'b1;
      return records[id].stim.victim;
    end
    start = draw(LINE_COUNT);
    for (int offset = 0; offset < LINE_COUNT; offset++) begin
      line = lines[(start+offset)%LINE_COUNT];
      if ((line != records[id].stim.line) && !line_under_eviction(line)) begin
        found = 1'b1;
        return line;
      end
    end
    return '0;
  endfunction

  // Observe the cycle that ends, then drive the next one
  always @(posedge clk) begin
    if (rst_n) begin
      observe_cycle();
    end
    drive_cycle();
  end

  task automatic observe_cycle();
    begin
      int id;
      record_t record;

      // Eviction entries reported in this cycle
      if (trk_sf_evict_valid) begin
        if (unreported_evictions.size() == 0) begin
          fail("eviction entry reported without an eviction outcome");
        end else begin
          id = unreported_evictions.pop_front();
          if (evictions[id].outcome_cycle != cycle - 2) begin
            fail($sformatf(
                 "eviction %0d reported %0d cycles after its outcome",
                 id,
                 cycle - evictions[id].outcome_cycle
                 ));
          end
          if (trk_sf_evict_entry[TRK_IDX_W-1] != 1'(PIPE)) fail("eviction entry of the other pipe");
          evictions[id].reported = 1'b1;
          evictions[id].entry = trk_sf_evict_entry;
          evictions[id].alloc_cycle = cycle - 1;
          claim_entry(trk_sf_evict_entry, eviction_owner(id));
          entries_in_use++;
          last_progress = cycle;
        end
      end
      foreach (unreported_evictions[index]) begin
        if (evictions[unreported_evictions[index]].outcome_cycle < cycle - 2) begin
          fail($sformatf("eviction %0d not reported within two cycles", unreported_evictions[index]
               ));
        end
      end

      // Compare the accounting outputs
      if (trk_qos_occupancy != COUNT_W'(entries_in_use)) begin
        fail($sformatf("occupancy %0d, expected %0d", trk_qos_occupancy, entries_in_use));
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (32'(trk_qos_entry_free_count[host]) != expected_free_count[host]) begin
          fail($sformatf(
               "host %0d free count %0d, expected %0d",
               host,
               trk_qos_entry_free_count[host],
               expected_free_count[host]
               ));
        end
        reported_free_by_host[host] += trk_qos_entry_free_count[host];
        expected_free_count[host] = 0;
      end
      if (trk_hport_busy != expected_host_busy) begin
        fail($sformatf("host busy %b, expected %b", trk_hport_busy, expected_host_busy));
      end
      if (trk_dcm_gen_busy != expected_generation_busy) begin
        fail($sformatf("generation busy %b, expected %b", trk_dcm_gen_busy, expected_generation_busy
             ));
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        expected_host_busy[host] = (live_by_host[host] != 0) ||
            (dec_trk_valid && (dec_trk_req.host == HOST_W'(host)));
      end
      for (int generation = 0; generation < 2; generation++) begin
        expected_generation_busy[generation] = (live_by_generation[generation] != 0) ||
            (dec_trk_valid && (dec_trk_req.generation == 1'(generation)));
      end

      // Allocation, with the slot the request took at grant
      if (dec_trk_valid) begin
        id = records.size();
        record.stim = stimulus_queue.pop_front();
        record.ok = (record.stim.status == STATUS_OK);
        record.write = (record.stim.op == OP_WRNC) || (record.stim.op == OP_WRBACK);
        record.wrback = (record.stim.op == OP_WRBACK) && record.stim.coherent;
        record.coherent_read = is_read(record.stim.op) && record.stim.coherent;
        record.filtered = record.ok && (record.wrback || record.coherent_read);
        record.slot = dec_trk_req.slot;
        // The tracker's entry names the request at the filter and the memory ports
        record.entry = int'(global_entry(int'(u_trk.alloc_index_a)));
        record.alloc_cycle = cycle;
        record.presented = 1'b0;
        record.issued = 1'b0;
        record.woken = !record.ok;
        record.woken_cycle = cycle;
        record.lane_wait = 1'b0;
        record.lane_won = 1'b0;
        record.done_error = 1'b0;
        record.released = 1'b0;
        record.ndr_taken = 1'b0;
        record.error_recorded = 1'b0;
        record.completed = 1'b0;
        record.hold_memory = record.stim.hold_memory;
        record.release_cycle = 0;
        record.lookups = 0;
        record.lookup_pending = 1'b0;
        record.go = 1'b0;
        record.bi_wait = 1'b0;
        record.wake_wait = 1'b0;
        record.retry_wait = 1'b0;
        record.filter_refused = 1'b0;
        record.hold_bi = record.stim.hold_bi;
        record.hold_outcome = record.stim.hold_outcome;
        record.data_done = 1'b0;
        record.taken = 1'b0;
        record.hold_take = record.stim.hold_take;
        records.push_back(record);
        claim_entry(record.entry, id);
        slot_owner[dec_trk_req.slot] = id;
        entries_in_use++;
        requests_in_use++;
        live_by_host[record.stim.host]++;
        live_by_generation[record.stim.generation]++;
        allocated_by_host[record.stim.host]++;
      end

      // Slot release of refused requests
      if (trk_dbuf_release_valid) begin
        id = record_of_slot(trk_dbuf_release_slot);
        if (id >= 0) begin
          if ((records[id].ok && !records[id].filter_refused) || records[id].released ||
              (records[id].alloc_cycle >= cycle)) begin
            fail($sformatf("unexpected release of slot %0d", trk_dbuf_release_slot));
          end
          records[id].released = 1'b1;
          slot_owner[trk_dbuf_release_slot] = -1;
        end
      end

      // Memory issue
      if (!$onehot0(trk_mport_valid)) begin
        fail("more than one memory port selected");
      end
      for (int port = 0; port < NUM_MPORTS; port++) begin
        if (trk_mport_valid[port]) begin
          id = record_of_slot(trk_mport_req.slot);
          if (id < 0) continue;
          if (!records[id].ok || (records[id].stim.mport != port) ||
              (trk_mport_req.write != records[id].write) ||
              (trk_mport_req.mem_line != records[id].stim.mem_line) ||
              (trk_mport_req.entry != TRK_IDX_W'(records[id].entry))) begin
            fail($sformatf("wrong memory request for request %0d", id));
          end
          if (records[id].filtered && (!records[id].go || records[id].bi_wait ||
                                       records[id].wake_wait || records[id].filter_refused)) begin
            fail($sformatf("coherent request %0d issued before the filter let it", id));
          end
          if (records[id].issued) begin
            fail($sformatf("request %0d issued twice", id));
          end
          if (!records[id].presented) begin
            records[id].presented = 1'b1;
            records[id].present_cycle = cycle;
            check_order(id);
          end
          if (mport_trk_ready[port]) begin
            memory_item_t item;
            records[id].issued = 1'b1;
            records[id].issue_cycle = cycle;
            item.id = id;
            item.due_cycle = cycle + 1 + (chance(long_latency_rate) ? 40 + draw(80) : draw(12));
            memory_pending[port].push_back(item);
            last_progress = cycle;
          end
        end
      end

      // Memory completions driven this cycle
      for (int port = 0; port < NUM_MPORTS; port++) begin
        for (int lane = 0; lane < 2; lane++) begin
          logic lane_valid;
          mem_done_t lane_done;
          lane_valid = (lane == 0) ? mport_trk_rd_done_valid[port] : mport_trk_wr_done_valid[port];
          lane_done  = (lane == 0) ? mport_trk_rd_done[port] : mport_trk_wr_done[port];
          if (!lane_valid || (lane_done.entry[TRK_IDX_W-1] != 1'(PIPE))) continue;
          id = entry_owner[lane_done.entry];
          if ((id < 0) || !records[id].issued || records[id].data_done || records[id].woken) begin
            fail("completion without an issued request");
            continue;
          end
          records[id].done_error = lane_done.error;
          last_progress = cycle;
          if (lane == 0) begin
            memory_item_t item;
            // The host port takes every read line later, and a coherent read frees at the take
            records[id].data_done = 1'b1;
            item.id = id;
            item.due_cycle = cycle + 1 + draw(drs_delay + 1);
            take_pending[records[id].stim.host].push_back(item);
            if (!records[id].coherent_read) begin
              records[id].woken = 1'b1;
              records[id].woken_cycle = cycle;
              records[id].lane_wait = 1'b1;
              records[id].lane_wait_cycle = cycle;
            end
          end else begin
            records[id].woken = 1'b1;
            records[id].woken_cycle = cycle;
            records[id].lane_wait = 1'b1;
            records[id].lane_wait_cycle = cycle;
            slot_owner[records[id].slot] = -1;
          end
        end
      end

      // Lane wins of private reads and writes, and retirements of coherent reads and refused
      // WrBacks. The lane strobe only names the entry. The free count and timing are checked here.
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_trk.lane_set_e[entry]) begin
          id = entry_owner[global_entry(entry)];
          if (id < 0) begin
            fail($sformatf("entry %0d won a lane without a request", entry));
          end else if (records[id].lane_wait) begin
            records[id].lane_wait = 1'b0;
            records[id].lane_won = 1'b1;
            records[id].lane_won_cycle = cycle;
            last_progress = cycle;
            if (!records[id].write) begin
              records[id].completed = 1'b1;
              entry_owner[global_entry(entry)] = ENTRY_FREE;
              entries_in_use--;
              requests_in_use--;
              live_by_host[records[id].stim.host]--;
              live_by_generation[records[id].stim.generation]--;
              freed_by_host[records[id].stim.host]++;
              expected_free_count[records[id].stim.host]++;
            end
          end else if (records[id].lane_won) begin
            fail($sformatf("request %0d won its lane twice", id));
          end else if (records[id].coherent_read) begin
            if (!records[id].taken)
              fail($sformatf("coherent read %0d freed before its DRS take", id));
            records[id].woken = 1'b1;
            records[id].woken_cycle = cycle;
            records[id].completed = 1'b1;
            entry_owner[global_entry(entry)] = ENTRY_FREE;
            entries_in_use--;
            requests_in_use--;
            live_by_host[records[id].stim.host]--;
            live_by_generation[records[id].stim.generation]--;
            freed_by_host[records[id].stim.host]++;
            expected_free_count[records[id].stim.host]++;
            last_progress = cycle;
          end else if (records[id].filter_refused) begin
            records[id].woken = 1'b1;
            records[id].woken_cycle = cycle;
          end else begin
            fail($sformatf("request %0d retired, neither a coherent read nor refused", id));
          end
        end
      end

      // Responses without data
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (trk_hport_ndr_valid[host]) begin
          status_e expected_status;
          id = tag_owner[host][trk_hport_ndr[host].tag];
          if (id < 0) begin
            fail($sformatf("NDR for free tag %0d of host %0d", trk_hport_ndr[host].tag, host));
            continue;
          end
          if (records[id].ok && (!records[id].write || !records[id].woken)) begin
            fail($sformatf("NDR for request %0d before its write completed", id));
          end
          if (records[id].ok && !records[id].filter_refused && !records[id].lane_won) begin
            fail($sformatf("NDR for request %0d before its write won its lane", id));
          end
          if (!records[id].ok) expected_status = records[id].stim.status;
          else if (records[id].filter_refused) expected_status = STATUS_ACCESS_ERR;
          else expected_status = records[id].done_error ? STATUS_WRITE_ERR : STATUS_OK;
          if (trk_hport_ndr[host].status != expected_status) begin
            fail($sformatf(
                 "NDR status %0d for request %0d, expected %0d",
                 trk_hport_ndr[host].status,
                 id,
                 expected_status
                 ));
          end
          if ((!records[id].ok || records[id].filter_refused) && !records[id].released) begin
            fail($sformatf("NDR for request %0d offered before its slot release", id));
          end
          if (hport_trk_ndr_take[host]) begin
            records[id].ndr_taken = 1'b1;
            records[id].ndr_cycle = cycle;
            records[id].completed = 1'b1;
            entry_owner[records[id].entry] = ENTRY_FREE;
            entries_in_use--;
            requests_in_use--;
            live_by_host[host]--;
            live_by_generation[records[id].stim.generation]--;
            freed_by_host[host]++;
            expected_free_count[host]++;
            tag_owner[host][records[id].stim.tag] = -1;
            last_progress = cycle;
          end
        end
      end

      // Write error records
      if (trk_ras_error_valid) begin
        id = tag_owner[trk_ras_error.host][trk_ras_error.tag];
        if ((id < 0) || (trk_ras_error.code != ERR_WRITE) || !records[id].done_error ||
            records[id].error_recorded ||
            (trk_ras_error.mport != MPORT_W'(records[id].stim.mport)) ||
            (trk_ras_error.mem_line != records[id].stim.mem_line)) begin
          fail($sformatf(
               "unexpected error record for host %0d tag %0d", trk_ras_error.host, trk_ras_error.tag
               ));
        end else begin
          records[id].error_recorded = 1'b1;
        end
      end

      observe_filter();

      // Serve every queued completion within the lane bound
      for (int entry = 0; entry < ENTRIES; entry++) begin
        id = entry_owner[global_entry(entry)];
        if ((id >= 0) && records[id].lane_wait && (cycle - records[id].lane_wait_cycle > LANE_BOUND))
        begin
          fail($sformatf(
               "request %0d waited %0d cycles for its lane", id, cycle - records[id].lane_wait_cycle
               ));
          records[id].lane_wait_cycle = cycle;
        end
      end

      // Watchdog
      if ((cycle - last_progress > WATCHDOG_CYCLES) && (entries_in_use != 0)) begin
        fail($sformatf(
             "watchdog: no progress for %0d cycles with %0d entries in use",
             WATCHDOG_CYCLES,
             entries_in_use
             ));
        $display("FAIL: %s", test_name);
        $finish;
      end
    end
  endtask

  // Lookups, outcomes, back-invalidate completions and DRS takes of the ending cycle
  task automatic observe_filter();
    int id;
    int owner;
    bit lookup_read;
    bit lookup_fire;
    bit evict_retired;
    bit evictions_idle;
    filter_item_t item;

    evictions_idle = (evict_slots == 0);
    evict_retired = 1'b0;

    // Lookups
    lookup_read = is_read(trk_sf_lookup.op);
    lookup_fire = trk_sf_lookup_valid && (lookup_read ? sf_trk_read_ready : sf_trk_wrback_ready);
    filter_accepts = {filter_accepts[1:0], lookup_fire};
    if (trk_sf_lookup_valid && lookup_read && !sf_trk_read_ready) begin
      fail("read lookup presented without sf_trk_read_ready");
    end
    if (lookup_fire) begin
      owner = entry_owner[trk_sf_lookup.entry];
      item.due_cycle = cycle + 1 + draw(sf_latency + 1);
      if (trk_sf_lookup.entry[TRK_IDX_W-1] != 1'(PIPE)) begin
        fail("lookup for an entry of the other pipe");
      end else if (owner >= 0) begin
        id = owner;
        if (!records[id].filtered || records[id].lookup_pending || records[id].go ||
            records[id].wake_wait || records[id].filter_refused ||
            (trk_sf_lookup.op != records[id].stim.op) ||
            (trk_sf_lookup.host != HOST_W'(records[id].stim.host)) ||
            (trk_sf_lookup.dpa_line != records[id].stim.line)) begin
          fail($sformatf("unexpected lookup for request %0d", id));
        end
        if (records[id].retry_wait) begin
          fail($sformatf("request %0d looked up again before an eviction retired", id));
        end
        if (records[id].lookups == 0) check_lookup_order(id);
        check_lookup_unheld(id);
        records[id].lookups++;
        records[id].lookup_cycle = cycle;
        records[id].lookup_pending = 1'b1;
        item.eviction = 1'b0;
        item.id = id;
        filter_pending.push_back(item);
      end else if (owner <= -2) begin
        id = -2 - owner;
        if ((trk_sf_lookup.op != OP_EVICT) || evictions[id].looked_up ||
            (trk_sf_lookup.dpa_line != evictions[id].line)) begin
          fail($sformatf("unexpected lookup for eviction %0d", id));
        end
        check_eviction_order(id);
        evictions[id].looked_up = 1'b1;
        evictions[id].lookup_cycle = cycle;
        item.eviction = 1'b1;
        item.id = id;
        filter_pending.push_back(item);
      end else begin
        fail($sformatf("lookup for free entry %0d", trk_sf_lookup.entry));
      end
      last_progress = cycle;
    end

    // Outcomes driven this cycle
    if (sf_trk_result_valid) begin
      owner = entry_owner[sf_trk_result.entry];
      if (owner <= -2) begin
        id = -2 - owner;
        evictions[id].executed = 1'b1;
        records[evictions[id].requester].wake_wait = 1'b0;
        records[evictions[id].requester].go = 1'b1;
        records[evictions[id].requester].go_cycle = cycle;
        records[evictions[id].requester].wake_cycle = cycle;
      end else if (owner >= 0) begin
        id = owner;
        records[id].lookup_pending = 1'b0;
        unique case (sf_trk_result.outcome)
          SF_PROCEED: begin
            records[id].go = 1'b1;
            records[id].go_cycle = cycle;
          end
          SF_WAIT_BI: begin
            records[id].go = 1'b1;
            records[id].go_cycle = cycle;
            records[id].bi_wait = 1'b1;
          end
          SF_EVICT: begin
            eviction_t eviction;
            records[id].wake_wait = 1'b1;
            eviction.requester = id;
            eviction.line = sf_trk_result.victim_line;
            eviction.outcome_cycle = cycle;
            eviction.reported = 1'b0;
            eviction.entry = 0;
            eviction.alloc_cycle = 0;
            eviction.looked_up = 1'b0;
            eviction.executed = 1'b0;
            eviction.retired = 1'b0;
            eviction.hold_bi = records[id].hold_bi;
            unreported_evictions.push_back(evictions.size());
            evictions.push_back(eviction);
            evict_slots++;
            evictions_started++;
          end
          SF_RETRY: begin
            records[id].retry_wait = 1'b1;
            retry_waiters.push_back(id);
          end
          SF_REFUSE: records[id].filter_refused = 1'b1;
          default:   fail("unknown outcome driven");
        endcase
      end else begin
        fail("outcome for a free entry");
      end
    end

    // Back-invalidate completions driven this cycle
    if (sf_trk_bi_done_valid) begin
      owner = entry_owner[sf_trk_bi_done_entry];
      if (owner <= -2) begin
        id = -2 - owner;
        evictions[id].retired = 1'b1;
        evictions[id].retire_cycle = cycle;
        entry_owner[sf_trk_bi_done_entry] = ENTRY_FREE;
        entries_in_use--;
        evict_slots--;
        evict_retired = 1'b1;
        last_progress = cycle;
      end else if (owner >= 0) begin
        records[owner].bi_wait = 1'b0;
      end
    end

    // A retried lookup may go again once an eviction retires, or at once when none is live
    if (evict_retired || evictions_idle) begin
      foreach (retry_waiters[index]) records[retry_waiters[index]].retry_wait = 1'b0;
      retry_waiters.delete();
    end

    // DRS takes driven this cycle
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (hport_trk_drs_take[host]) begin
        id = slot_owner[hport_trk_drs_slot[host]];
        if ((id < 0) || !records[id].data_done || records[id].taken) begin
          fail($sformatf("testbench took slot %0d without read data", hport_trk_drs_slot[host]));
        end else begin
          records[id].taken = 1'b1;
          records[id].take_cycle = cycle;
          slot_owner[hport_trk_drs_slot[host]] = -1;
          tag_owner[host][records[id].stim.tag] = -1;
        end
      end
    end
  endtask

  task automatic drive_cycle();
    if (!rst_n) begin
      dec_trk_valid <= 1'b0;
      dec_trk_req <= '0;
      mport_trk_ready <= '0;
      mport_trk_rd_done_valid <= '0;
      mport_trk_rd_done <= '0;
      mport_trk_wr_done_valid <= '0;
      mport_trk_wr_done <= '0;
      take_enable <= '0;
      sf_trk_read_ready <= 1'b0;
      sf_trk_wrback_ready <= 1'b0;
      sf_trk_result_valid <= 1'b0;
      sf_trk_result <= '0;
      sf_trk_bi_done_valid <= 1'b0;
      sf_trk_bi_done_entry <= '0;
      hport_trk_drs_take <= '0;
      hport_trk_drs_slot <= '0;
    end else begin
      int   slot;
      int   tag;
      logic send;

      cycle++;

      // Offer a request when an entry outside the eviction reserve and a slot are free
      slot = lowest_free_slot();
      send = 1'b0;
      tag  = -1;
      if ((stimulus_queue.size() != 0) && (slot >= 0) &&
          (requests_in_use < ENTRIES - EVICT_RESERVE)) begin
        if (stimulus_queue[0].send_cycle >= 0) begin
          send = (cycle >= stimulus_queue[0].send_cycle);
        end else begin
          send = chance(request_rate);
        end
        if (send) begin
          if (stimulus_queue[0].want_tag < 0) begin
            tag = free_tag(stimulus_queue[0].host);
          end else if (tag_owner[stimulus_queue[0].host][stimulus_queue[0].want_tag] < 0) begin
            tag = stimulus_queue[0].want_tag;
          end
          send = (tag >= 0);
        end
      end
      dec_trk_valid <= send;
      if (send) begin
        stimulus_t stim;
        stimulus_queue[0].tag = tag;
        stim = stimulus_queue[0];
        tag_owner[stim.host][tag] = records.size();
        dec_trk_req.host <= HOST_W'(stim.host);
        dec_trk_req.rwd <= stim.rwd;
        dec_trk_req.tag <= TAG_W'(tag);
        dec_trk_req.op <= stim.op;
        dec_trk_req.status <= stim.status;
        dec_trk_req.coherent <= stim.coherent;
        dec_trk_req.generation <= stim.generation;
        dec_trk_req.block <= BLOCK_IDX_W'(draw(2048));
        dec_trk_req.dpa_line <= stim.line;
        dec_trk_req.mport <= MPORT_W'(stim.mport);
        dec_trk_req.mem_line <= stim.mem_line;
        dec_trk_req.line_hash <= hash_of_line(stim.line);
        dec_trk_req.slot <= SLOT_IDX_W'(slot);
      end

      // Memory ports: random ready and completions after their latency
      for (int port = 0; port < NUM_MPORTS; port++) begin
        int read_pick;
        int write_pick;
        mport_trk_ready[port] <= chance(ready_rate) && !port_block[port];
        read_pick  = -1;
        write_pick = -1;
        for (int index = 0; index < memory_pending[port].size(); index++) begin
          memory_item_t item;
          item = memory_pending[port][index];
          if (records[item.id].hold_memory) begin
            if ((records[item.id].release_cycle == 0) || (records[item.id].release_cycle > cycle))
              continue;
          end else if (item.due_cycle > cycle) begin
            continue;
          end
          if (records[item.id].write && (write_pick < 0)) write_pick = index;
          if (!records[item.id].write && (read_pick < 0)) read_pick = index;
        end
        mport_trk_rd_done_valid[port] <= 1'b0;
        mport_trk_wr_done_valid[port] <= 1'b0;
        if (read_pick >= 0) begin
          mport_trk_rd_done_valid[port] <= 1'b1;
          mport_trk_rd_done[port].entry <= TRK_IDX_W'(
              records[memory_pending[port][read_pick].id].entry);
          mport_trk_rd_done[port].error <= chance(5);
        end else if (chance(3)) begin
          // Completions of the other pipeline must be ignored
          mport_trk_rd_done_valid[port] <= 1'b1;
          mport_trk_rd_done[port].entry <= TRK_IDX_W'(draw(
              ENTRIES
          )) | TRK_IDX_W'(1 << (TRK_IDX_W - 1));
          mport_trk_rd_done[port].error <= 1'b0;
        end
        if (write_pick >= 0) begin
          mport_trk_wr_done_valid[port] <= 1'b1;
          mport_trk_wr_done[port].entry <= TRK_IDX_W'(
              records[memory_pending[port][write_pick].id].entry);
          mport_trk_wr_done[port].error <= chance(write_error_rate);
        end else if (chance(3)) begin
          mport_trk_wr_done_valid[port] <= 1'b1;
          mport_trk_wr_done[port].entry <= TRK_IDX_W'(draw(
              ENTRIES
          )) | TRK_IDX_W'(1 << (TRK_IDX_W - 1));
          mport_trk_wr_done[port].error <= 1'(draw(2));
        end
        if (write_pick > read_pick) begin
          if (write_pick >= 0) memory_pending[port].delete(write_pick);
          if (read_pick >= 0) memory_pending[port].delete(read_pick);
        end else begin
          if (read_pick >= 0) memory_pending[port].delete(read_pick);
          if (write_pick >= 0) memory_pending[port].delete(write_pick);
        end
      end

      // Host ports take responses at random
      for (int host = 0; host < NUM_HOSTS; host++) begin
        take_enable[host] <= chance(take_rate);
      end

      drive_filter();
    end
  endtask

  // Behavioural snoop filter: readies at random, one outcome and one completion a cycle
  task automatic drive_filter();
    int pick;
    filter_item_t item;
    sf_result_t result;

    // Pace the readies as the set pipeline does, which takes nothing while S1 or S3 is busy
    if (filter_closed) begin
      sf_trk_read_ready   <= 1'b0;
      sf_trk_wrback_ready <= 1'b0;
    end else if (filter_paced) begin
      sf_trk_read_ready   <= !filter_accepts[0] && !filter_accepts[2];
      sf_trk_wrback_ready <= !filter_accepts[0] && !filter_accepts[2];
    end else begin
      sf_trk_read_ready   <= chance(sf_read_rate) && !filter_read_closed;
      sf_trk_wrback_ready <= chance(sf_wrback_rate) && !filter_wrback_closed;
    end

    // Answer in order of arrival, passing over an outcome that a test holds back
    sf_trk_result_valid <= 1'b0;
    pick = -1;
    for (int index = 0; index < filter_pending.size(); index++) begin
      item = filter_pending[index];
      if ((item.due_cycle <= cycle) && (item.eviction || !records[item.id].hold_outcome)) begin
        pick = index;
        break;
      end
    end
    if (pick >= 0) begin
      item = filter_pending[pick];
      filter_pending.delete(pick);
      result = '0;
      if (item.eviction) begin
        // The eviction executes: its completion follows and its requester goes on
        filter_item_t done;
        result.entry = TRK_IDX_W'(evictions[item.id].entry);
        result.outcome = SF_WAIT_BI;
        result.wake_valid = 1'b1;
        result.wake_entry = TRK_IDX_W'(records[evictions[item.id].requester].entry);
        done.eviction = 1'b1;
        done.id = item.id;
        done.due_cycle = cycle + 1 + draw(bi_delay + 1);
        done_pending.push_back(done);
      end else begin
        sf_outcome_e outcome;
        bit found;
        outcome = pick_outcome(item.id);
        result.entry = TRK_IDX_W'(records[item.id].entry);
        if (outcome == SF_EVICT) begin
          result.victim_line = pick_victim(item.id, found);
          if (!found) outcome = SF_PROCEED;
        end
        result.outcome = outcome;
        // Release a held request so that it reaches the tracker with the eviction entry
        if ((outcome == SF_EVICT) && pair_pending && (stimulus_queue.size() != 0)) begin
          stimulus_queue[0].send_cycle = int'(cycle) + 1;
          pair_pending = 1'b0;
        end
        if (outcome == SF_WAIT_BI) begin
          filter_item_t done;
          done.eviction = 1'b0;
          done.id = item.id;
          done.due_cycle = cycle + 1 + draw(bi_delay + 1);
          done_pending.push_back(done);
        end
        if (outcome == SF_RETRY) retries_sent++;
        if (outcome == SF_REFUSE) refusals_sent++;
      end
      sf_trk_result_valid <= 1'b1;
      sf_trk_result <= result;
    end

    sf_trk_bi_done_valid <= 1'b0;
    for (int index = 0; index < done_pending.size(); index++) begin
      item = done_pending[index];
      if ((item.due_cycle > cycle) ||
          (item.eviction ? evictions[item.id].hold_bi : records[item.id].hold_bi)) begin
        continue;
      end
      sf_trk_bi_done_valid <= 1'b1;
      sf_trk_bi_done_entry <= TRK_IDX_W'(item.eviction ? evictions[item.id].entry :
                                                         records[item.id].entry);
      done_pending.delete(index);
      break;
    end

    // Host ports take read lines some cycles after the data is in the slot
    for (int host = 0; host < NUM_HOSTS; host++) begin
      hport_trk_drs_take[host] <= 1'b0;
      for (int index = 0; index < take_pending[host].size(); index++) begin
        if ((take_pending[host][index].due_cycle > cycle) ||
            records[take_pending[host][index].id].hold_take) begin
          continue;
        end
        hport_trk_drs_take[host] <= 1'b1;
        hport_trk_drs_slot[host] <= SLOT_IDX_W'(records[take_pending[host][index].id].slot);
        take_pending[host].delete(index);
        break;
      end
    end
  endtask

  // Wait helpers for directed cases
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_issued(input int id, input int limit);
    for (int step = 0; step < limit; step++) begin
      if ((id < records.size()) && records[id].issued) return;
      @(posedge clk);
    end
  endtask

  task automatic wait_until_woken(input int id, input int limit);
    for (int step = 0; step < limit; step++) begin
      if ((id < records.size()) && records[id].woken) return;
      @(posedge clk);
    end
  endtask

  task automatic wait_until_allocated(input int id, input int limit);
    for (int step = 0; step < limit; step++) begin
      if (id < records.size()) return;
      @(posedge clk);
    end
  endtask

  task automatic wait_until_looked_up(input int id, input int limit);
    for (int step = 0; step < limit; step++) begin
      if ((id < records.size()) && (records[id].lookups != 0)) return;
      @(posedge clk);
    end
  endtask

  task automatic wait_drained(input int limit);
    for (int step = 0; step < limit; step++) begin
      if ((stimulus_queue.size() == 0) && (entries_in_use == 0)) return;
      @(posedge clk);
    end
  endtask

  // Queue one request and return its record number
  task automatic send_request(input stimulus_t stim, output int id);
    id = records.size() + stimulus_queue.size();
    stimulus_queue.push_back(stim);
  endtask

  // Read allocated between a write's completion and its NDR
  task automatic run_r1();
    int write_id;
    int read_id;
    int same_cycle_write;
    int same_cycle_read;
    stimulus_t stim;

    $display("[%0d] r1: read after a write's B, with the write's NDR held", cycle);
    ndr_hold[0] = 1'b1;
    send_request(make_stimulus(0, OP_WRNC, STATUS_OK, 1'b0, 0), write_id);
    wait_until_woken(write_id, 500);
    if (!records[write_id].woken) fail("r1: write never completed");
    wait_cycles(3);
    send_request(make_stimulus(1, OP_RDNC, STATUS_OK, 1'b0, 0), read_id);
    wait_until_issued(read_id, 200);
    if (!records[read_id].issued) fail("r1: read waits for the write's NDR");
    wait_until_woken(read_id, 500);
    if (records[write_id].ndr_taken) fail("r1: write NDR taken while held");
    ndr_hold[0] = 1'b0;
    wait_drained(2000);

    $display("[%0d] r1: read allocated in the cycle of the write's B", cycle);
    ndr_hold[0] = 1'b1;
    stim = make_stimulus(0, OP_WRNC, STATUS_OK, 1'b0, 1);
    stim.hold_memory = 1'b1;
    send_request(stim, same_cycle_write);
    wait_until_issued(same_cycle_write, 500);
    wait_cycles(2);
    // Release the write so that its B lands as the read reaches the allocate stage
    stim = make_stimulus(1, OP_RDS, STATUS_OK, 1'b0, 1);
    stim.send_cycle = int'(cycle) + 4;
    send_request(stim, same_cycle_read);
    records[same_cycle_write].release_cycle = cycle + 4;
    wait_until_issued(same_cycle_read, 200);
    if (!records[same_cycle_read].issued) fail("r1: same-cycle read waits for the write's NDR");
    if (records[same_cycle_read].alloc_cycle != records[same_cycle_write].woken_cycle) begin
      fail($sformatf(
           "r1: read allocated at %0d and write B at %0d, not one cycle",
           records[same_cycle_read].alloc_cycle,
           records[same_cycle_write].woken_cycle
           ));
    end
    ndr_hold[0] = 1'b0;
    wait_drained(2000);
  endtask

  // WrBack overtaking older requests of its line
  task automatic run_wrback();
    int first_read;
    int second_read;
    int wrback;
    int late_read;
    stimulus_t stim;

    $display("[%0d] wrback: WrBack passes a blocked read of its line", cycle);
    stim = make_stimulus(0, OP_RDE, STATUS_OK, 1'b1, 2);
    stim.hold_memory = 1'b1;
    send_request(stim, first_read);
    wait_until_issued(first_read, 200);
    send_request(make_stimulus(1, OP_RDS, STATUS_OK, 1'b1, 2), second_read);
    wait_cycles(10);
    if (records[second_read].presented) fail("wrback: second read not blocked");
    stim = make_stimulus(0, OP_WRBACK, STATUS_OK, 1'b1, 2);
    stim.hold_memory = 1'b1;
    send_request(stim, wrback);
    wait_until_issued(wrback, 200);
    if (!records[wrback].issued) fail("wrback: WrBack waits behind older requests");
    records[first_read].hold_memory = 1'b0;
    wait_until_woken(first_read, 500);
    wait_cycles(30);
    if (records[second_read].presented) fail("wrback: read issued before the WrBack completed");
    records[wrback].hold_memory = 1'b0;
    wait_until_issued(second_read, 500);
    if (!records[second_read].issued) fail("wrback: read never issued after the WrBack");
    wait_drained(2000);

    $display("[%0d] wrback: WrBack passes a released read stalled at its port", cycle);
    stim = make_stimulus(0, OP_RDNC, STATUS_OK, 1'b1, 3);
    stim.hold_memory = 1'b1;
    send_request(stim, first_read);
    wait_until_issued(first_read, 200);
    send_request(make_stimulus(1, OP_RDNC, STATUS_OK, 1'b1, 3), second_read);
    wait_cycles(5);
    port_block[records[first_read].stim.mport] = 1'b1;
    records[first_read].hold_memory = 1'b0;
    wait_until_woken(first_read, 500);
    wait_cycles(5);
    send_request(make_stimulus(0, OP_WRBACK, STATUS_OK, 1'b1, 3), wrback);
    send_request(make_stimulus(1, OP_RDNC, STATUS_OK, 1'b1, 3), late_read);
    wait_cycles(10);
    port_block = '0;
    wait_until_woken(wrback, 500);
    wait_drained(2000);
    if (records[second_read].present_cycle < records[wrback].present_cycle) begin
      fail("wrback: stalled read issued ahead of the WrBack");
    end
    if (records[late_read].present_cycle < records[wrback].woken_cycle) begin
      fail("wrback: younger read issued before the WrBack completed");
    end
  endtask

  // Two WrBacks of one line, holding the same unissued read or left open for a later one
  task automatic run_wrback_pair();
    int first_read;
    int second_read;
    int first_wrback;
    int second_wrback;
    int late_read;
    stimulus_t stim;

    $display("[%0d] wrback_pair: two WrBacks hold one blocked read", cycle);
    stim = make_stimulus(0, OP_RDE, STATUS_OK, 1'b1, 4);
    stim.hold_memory = 1'b1;
    send_request(stim, first_read);
    wait_until_issued(first_read, 200);
    send_request(make_stimulus(1, OP_RDS, STATUS_OK, 1'b1, 4), second_read);
    stim = make_stimulus(0, OP_WRBACK, STATUS_OK, 1'b1, 4);
    stim.hold_memory = 1'b1;
    send_request(stim, first_wrback);
    stim = make_stimulus(1, OP_WRBACK, STATUS_OK, 1'b1, 4);
    stim.hold_memory = 1'b1;
    send_request(stim, second_wrback);
    wait_until_issued(first_wrback, 200);
    wait_until_issued(second_wrback, 200);
    if (!records[first_wrback].issued || !records[second_wrback].issued) begin
      fail("wrback_pair: a WrBack waits behind older requests");
    end
    records[first_read].hold_memory = 1'b0;
    wait_until_woken(first_read, 500);
    records[first_wrback].hold_memory = 1'b0;
    wait_until_woken(first_wrback, 500);
    wait_cycles(30);
    if (records[second_read].presented) fail("wrback_pair: read issued before both WrBacks");
    records[second_wrback].hold_memory = 1'b0;
    wait_until_issued(second_read, 500);
    if (!records[second_read].issued) fail("wrback_pair: read never issued after the WrBacks");
    wait_drained(2000);

    $display("[%0d] wrback_pair: two open WrBacks hold a later read", cycle);
    stim = make_stimulus(0, OP_RDNC, STATUS_OK, 1'b1, 5);
    stim.hold_memory = 1'b1;
    send_request(stim, first_read);
    wait_until_issued(first_read, 200);
    stim = make_stimulus(0, OP_WRBACK, STATUS_OK, 1'b1, 5);
    stim.hold_memory = 1'b1;
    send_request(stim, first_wrback);
    stim = make_stimulus(1, OP_WRBACK, STATUS_OK, 1'b1, 5);
    stim.hold_memory = 1'b1;
    send_request(stim, second_wrback);
    wait_until_issued(second_wrback, 200);
    send_request(make_stimulus(1, OP_RDS, STATUS_OK, 1'b1, 5), late_read);
    records[second_wrback].hold_memory = 1'b0;
    wait_until_woken(second_wrback, 500);
    records[first_read].hold_memory = 1'b0;
    wait_until_woken(first_read, 500);
    wait_cycles(30);
    if (records[late_read].presented) fail("wrback_pair: read issued before an open WrBack");
    records[first_wrback].hold_memory = 1'b0;
    wait_until_issued(late_read, 500);
    if (!records[late_read].issued) fail("wrback_pair: read never issued after the WrBacks");
    wait_drained(2000);

    $display("[%0d] wrback_pair: a WrBack that woke holds no later read", cycle);
    stim = make_stimulus(0, OP_WRBACK, STATUS_OK, 1'b1, 2);
    send_request(stim, first_wrback);
    wait_until_woken(first_wrback, 500);
    send_request(make_stimulus(1, OP_RDS, STATUS_OK, 1'b1, 2), late_read);
    wait_until_issued(late_read, 200);
    if (!records[late_read].issued) fail("wrback_pair: read waits for a woken WrBack");
    wait_drained(2000);
  endtask

  // Refused requests answer with their status and block nothing
  task automatic run_refused();
    int held_read;
    int refused[$];
    int after;
    int id;
    stimulus_t stim;

    $display("[%0d] refused: every status on both channels", cycle);
    stim = make_stimulus(0, OP_RDNC, STATUS_OK, 1'b0, 4);
    stim.hold_memory = 1'b1;
    send_request(stim, held_read);
    wait_until_issued(held_read, 200);
    send_request(make_stimulus(1, OP_RDS, STATUS_DECODE_ERR, 1'b0, 5), id);
    refused.push_back(id);
    send_request(make_stimulus(1, OP_WRNC, STATUS_ACCESS_ERR, 1'b0, 5), id);
    refused.push_back(id);
    send_request(make_stimulus(0, OP_BAD, STATUS_OPCODE_ERR, 1'b0, 5), id);
    refused.push_back(id);
    send_request(make_stimulus(1, OP_WRBACK, STATUS_ACCESS_ERR, 1'b0, 4), id);
    refused.push_back(id);
    send_request(make_stimulus(0, OP_RDE, STATUS_DECODE_ERR, 1'b1, 4), id);
    refused.push_back(id);
    send_request(make_stimulus(1, OP_RDNC, STATUS_OK, 1'b0, 5), after);
    wait_until_issued(after, 200);
    if (!records[after].issued) fail("refused: a refused request blocked its line");
    wait_cycles(100);
    foreach (refused[index]) begin
      id = refused[index];
      if (!records[id].ndr_taken) fail($sformatf("refused: request %0d got no NDR", id));
      if (!records[id].released) fail($sformatf("refused: request %0d kept its slot", id));
      if (records[id].presented) fail($sformatf("refused: request %0d reached memory", id));
      if (records[id].lookups != 0) fail($sformatf("refused: request %0d looked up", id));
    end
    records[held_read].hold_memory = 1'b0;
    wait_drained(2000);
  endtask

  // Released entries of one port are served in turn
  // Reads to distinct lines are queued on port 0 while it is closed, so that the last of them
  // holds a high entry. Lower entries keep being freed and refilled while the port opens at
  // random, and the high entry must still reach the port within the bound.
  task automatic run_fairness();
    localparam int unsigned BACKLOG = ENTRIES * 3 / 8;
    localparam int unsigned FAIR_BOUND = ENTRIES * 4;
    localparam int unsigned FAIR_CYCLES = ENTRIES * 40;
    int target;
    int id;
    int unsigned line_count;
    longint open_cycle;
    longint start;

    $display("[%0d] fairness: %0d reads held at closed port 0", cycle, BACKLOG);
    ready_rate = 100;
    long_latency_rate = 0;
    port_block[0] = 1'b1;
    line_count = 0;

    // Queue the backlog behind the closed port
    for (int count = 0; count < int'(BACKLOG); count++) begin
      send_request(fairness_stimulus(line_count), id);
      line_count++;
    end
    target = id;
    wait_until_allocated(target, 2000);
    if (target >= records.size()) begin
      fail("fairness: backlog never allocated");
      return;
    end
    wait_cycles(10);
    $display("[%0d] fairness: request %0d holds the highest released entry", cycle, target);

    // Open the port and keep low entries busy
    port_block[0] = 1'b0;
    open_cycle = cycle;
    start = cycle;
    while (cycle - start < FAIR_CYCLES) begin
      while (stimulus_queue.size() < 4) begin
        send_request(fairness_stimulus(line_count), id);
        line_count++;
      end
      if (!records[target].issued && (cycle - open_cycle > FAIR_BOUND)) begin
        fail($sformatf(
             "fairness: request %0d not issued %0d cycles after its port opened", target, FAIR_BOUND
             ));
        $display("FAIL: %s", test_name);
        $finish;
      end
      @(posedge clk);
    end
    if (!records[target].issued) fail("fairness: high entry never issued");
    else
      $display(
          "[%0d] fairness: request %0d issued %0d cycles after its port opened, %0d requests",
          cycle,
          target,
          records[target].issue_cycle - open_cycle,
          line_count
      );
    wait_drained(20000);
  endtask

  function automatic stimulus_t fairness_stimulus(input int unsigned index);
    stimulus_t stim;
    stim = make_stimulus(draw(NUM_HOSTS), OP_RDNC, STATUS_OK, 1'b0, 0);
    stim.line = DPA_LINE_W'(33'h0_4000_0000) + DPA_LINE_W'(index % 4096);
    stim.mem_line = MEM_LINE_W'(stim.line);
    stim.mport = 0;
    return stim;
  endfunction

  // Make a coherent request with a given first outcome
  function automatic stimulus_t coherent_stimulus(input int unsigned host, input op_e op,
                                                  input int unsigned line_index,
                                                  input sf_outcome_e outcome);
    stimulus_t stim;
    stim = make_stimulus(host % NUM_HOSTS, op, STATUS_OK, 1'b1, line_index);
    stim.outcome = int'(outcome);
    return stim;
  endfunction

  // Evictions: the requester's own hash, waiting for passed entries only, and retries
  task automatic run_evict();
    int older_read;
    int blocked_read;
    int requester;
    int younger_read;
    int retried;
    int paired;
    int eviction;
    stimulus_t stim;

    $display("[%0d] evict: requester and victim share a hash", cycle);
    stim = coherent_stimulus(0, OP_RDS, 0, SF_EVICT);
    stim.victim = lines[1];
    stim.hold_bi = 1'b1;
    send_request(stim, requester);
    wait_until_looked_up(requester, 200);
    wait_cycles(2);
    send_request(coherent_stimulus(1, OP_RDNC, 1, SF_PROCEED), younger_read);
    wait_until_issued(requester, 300);
    eviction = evictions.size() - 1;
    if ((eviction < 0) || (evictions[eviction].requester != requester)) begin
      fail("evict: no eviction started");
    end else begin
      if (!records[requester].issued || evictions[eviction].retired) begin
        fail("evict: requester waits for its eviction to retire");
      end
      wait_cycles(40);
      if (records[younger_read].lookups != 0) begin
        fail("evict: younger read of the victim looked up before the eviction retired");
      end
      evictions[eviction].hold_bi = 1'b0;
    end
    wait_drained(3000);

    $display("[%0d] evict: eviction waits for passed entries only", cycle);
    stim = coherent_stimulus(1, OP_RDE, 2, SF_PROCEED);
    stim.hold_memory = 1'b1;
    send_request(stim, older_read);
    wait_until_issued(older_read, 300);
    send_request(coherent_stimulus(0, OP_RDNC, 2, SF_PROCEED), blocked_read);
    stim = coherent_stimulus(1, OP_RDS, 4, SF_EVICT);
    stim.victim = lines[2];
    send_request(stim, requester);
    wait_until_looked_up(requester, 300);
    wait_cycles(30);
    eviction = evictions.size() - 1;
    if ((eviction < 0) || (evictions[eviction].requester != requester)) begin
      fail("evict: no eviction started for the second requester");
    end else begin
      if (evictions[eviction].looked_up) fail("evict: eviction ran ahead of a passed read");
      records[older_read].hold_memory = 1'b0;
      for (int step = 0; (step < 500) && !evictions[eviction].retired; step++) @(posedge clk);
      if (!evictions[eviction].retired) fail("evict: eviction never retired");
      if (records[blocked_read].lookups != 0) begin
        if (records[blocked_read].lookup_cycle <= evictions[eviction].retire_cycle) begin
          fail("evict: held read looked up before the eviction retired");
        end
      end
    end
    wait_drained(3000);

    $display("[%0d] evict: requester held at its port while its own-hash eviction retires", cycle);
    stim = coherent_stimulus(1, OP_RDE, 1, SF_EVICT);
    stim.victim = lines[0];
    port_block[stim.mport] = 1'b1;
    send_request(stim, requester);
    wait_until_looked_up(requester, 300);
    eviction = -1;
    for (int step = 0; step < 300; step++) begin
      if ((evictions.size() != 0) && (evictions[evictions.size()-1].requester == requester) &&
          evictions[evictions.size()-1].retired) begin
        eviction = evictions.size() - 1;
        break;
      end
      @(posedge clk);
    end
    if (eviction < 0) fail("evict: own-hash eviction never retired");
    if (records[requester].issued) fail("evict: requester issued through a closed port");
    wait_cycles(5);
    port_block = '0;
    wait_drained(3000);
    if (!records[requester].issued) fail("evict: requester never issued after its eviction");

    $display("[%0d] evict: read of the victim allocated with the eviction entry", cycle);
    stim = coherent_stimulus(0, OP_RDS, 4, SF_EVICT);
    stim.victim = lines[2];
    stim.hold_bi = 1'b1;
    send_request(stim, requester);
    stim = coherent_stimulus(1, OP_RDNC, 2, SF_PROCEED);
    stim.send_cycle = SEND_HELD;
    send_request(stim, paired);
    pair_pending = 1'b1;
    wait_until_allocated(paired, 300);
    wait_cycles(1);
    eviction = evictions.size() - 1;
    if ((paired >= records.size()) || (eviction < 0) ||
        (records[paired].alloc_cycle != evictions[eviction].alloc_cycle)) begin
      fail($sformatf(
           "evict: read allocated at %0d, eviction entry at %0d",
           (paired < records.size()) ? records[paired].alloc_cycle : -1,
           (eviction >= 0) ? evictions[eviction].alloc_cycle : -1
           ));
    end else begin
      wait_cycles(40);
      if (records[paired].lookups != 0) fail("evict: paired read looked up past the eviction");
      evictions[eviction].hold_bi = 1'b0;
    end
    wait_drained(3000);

    $display("[%0d] evict: WrBack of the victim allocated with the eviction entry", cycle);
    stim = coherent_stimulus(1, OP_RDE, 5, SF_EVICT);
    stim.victim = lines[3];
    send_request(stim, requester);
    stim = coherent_stimulus(0, OP_WRBACK, 3, SF_PROCEED);
    stim.send_cycle = SEND_HELD;
    stim.hold_memory = 1'b1;
    send_request(stim, paired);
    pair_pending = 1'b1;
    wait_until_allocated(paired, 300);
    wait_cycles(1);
    eviction = evictions.size() - 1;
    if ((paired >= records.size()) || (eviction < 0) ||
        (records[paired].alloc_cycle != evictions[eviction].alloc_cycle)) begin
      fail("evict: WrBack not allocated in the eviction entry's cycle");
    end else begin
      wait_until_issued(paired, 300);
      wait_cycles(30);
      if (evictions[eviction].looked_up) fail("evict: eviction looked up before the WrBack wrote");
      records[paired].release_cycle = cycle + 1;
    end
    wait_drained(3000);

    $display("[%0d] evict: a retried lookup waits for the eviction to retire", cycle);
    stim = coherent_stimulus(0, OP_RDE, 5, SF_EVICT);
    stim.victim = lines[4];
    stim.hold_bi = 1'b1;
    send_request(stim, requester);
    wait_until_issued(requester, 300);
    eviction = evictions.size() - 1;
    send_request(coherent_stimulus(1, OP_RDS, 3, SF_RETRY), retried);
    wait_until_looked_up(retried, 300);
    wait_cycles(40);
    if (records[retried].lookups != 1) fail("evict: retried lookup went again too early");
    if (eviction >= 0) evictions[eviction].hold_bi = 1'b0;
    wait_drained(3000);
    if (records[retried].lookups != 2) begin
      fail($sformatf("evict: retried request looked up %0d times", records[retried].lookups));
    end
  endtask

  // A coherent read frees its entry and wakes its line only at its DRS take
  task automatic run_drs();
    int first_read;
    int second_read;
    stimulus_t stim;

    $display("[%0d] drs: coherent read held until the host port takes its line", cycle);
    stim = coherent_stimulus(0, OP_RDS, 5, SF_PROCEED);
    stim.hold_take = 1'b1;
    send_request(stim, first_read);
    send_request(coherent_stimulus(1, OP_RDE, 5, SF_PROCEED), second_read);
    wait_until_issued(first_read, 300);
    for (int step = 0; (step < 300) && !records[first_read].data_done; step++) @(posedge clk);
    wait_cycles(60);
    if (records[first_read].completed) fail("drs: read freed before its take");
    if (records[second_read].lookups != 0) fail("drs: next read looked up before the take");
    if (entries_in_use != 2) fail($sformatf("drs: %0d entries in use, expected 2", entries_in_use));
    records[first_read].hold_take = 1'b0;
    wait_drained(2000);
    if (records[second_read].lookup_cycle <= records[first_read].take_cycle) begin
      fail("drs: next read looked up before the take");
    end
  endtask

  // A refused WrBack answers with an access error and writes nothing
  task automatic run_refuse();
    int wrback;
    int read_after;
    stimulus_t stim;

    $display("[%0d] refuse: WrBack refused by the filter", cycle);
    stim = coherent_stimulus(0, OP_WRBACK, 2, SF_REFUSE);
    send_request(stim, wrback);
    send_request(coherent_stimulus(1, OP_RDS, 2, SF_PROCEED), read_after);
    wait_drained(2000);
    if (!records[wrback].filter_refused || records[wrback].presented) begin
      fail("refuse: refused WrBack reached memory");
    end
    if (!records[wrback].ndr_taken || !records[wrback].released) begin
      fail("refuse: refused WrBack not answered and released");
    end
    if (!records[read_after].issued) fail("refuse: read after the refused WrBack never issued");
  endtask

  // Every tag of every host answered by an NDR while an eviction entry is live
  // An eviction takes the highest free entry, which requests seldom reach, so the host and tag
  // left in its fields are unknown, and the sweep covers every pair.
  task automatic run_evict_tags();
    int requester;
    int eviction;
    int id;
    int answered;
    stimulus_t stim;

    $display("[%0d] evict_tags: eviction held while every host reuses every tag", cycle);
    stim = coherent_stimulus(0, OP_RDE, 5, SF_EVICT);
    stim.victim = lines[2];
    stim.hold_bi = 1'b1;
    send_request(stim, requester);
    wait_until_looked_up(requester, 300);
    for (int step = 0; step < 100; step++) begin
      if ((evictions.size() != 0) && evictions[evictions.size()-1].reported) break;
      @(posedge clk);
    end
    eviction = evictions.size() - 1;
    if ((eviction < 0) || !evictions[eviction].reported) begin
      fail("evict_tags: no eviction entry allocated");
      return;
    end
    $display("[%0d] evict_tags: eviction %0d holds entry %0d", cycle, eviction,
             evictions[eviction].entry);

    // Alternate refused reads and writes, so that each tag is freed by an NDR take
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        while (stimulus_queue.size() > 8) @(posedge clk);
        if (tag % 2 == 0) stim = make_stimulus(host, OP_RDNC, STATUS_DECODE_ERR, 1'b0, 4);
        else stim = make_stimulus(host, OP_WRNC, STATUS_OK, 1'b0, 4);
        stim.want_tag = tag;
        send_request(stim, id);
      end
    end

    // Wait for the sweep to drain
    for (int step = 0; (step < 40000) && ((stimulus_queue.size() != 0) || (requests_in_use != 0));
         step++) begin
      @(posedge clk);
    end

    // Require every NDR of the sweep before the eviction retires
    answered = 0;
    for (int index = requester + 1; index <= id; index++) begin
      if ((index < records.size()) && records[index].ndr_taken) answered++;
    end
    if (answered != id - requester) begin
      fail($sformatf("evict_tags: %0d of %0d requests got their NDR", answered, id - requester));
    end
    if (evictions[eviction].retired) fail("evict_tags: eviction retired during the tag sweep");
    $display("[%0d] evict_tags: %0d NDRs taken with entry %0d live", cycle, answered,
             evictions[eviction].entry);
    evictions[eviction].hold_bi = 1'b0;
    wait_drained(3000);
  endtask

  // Tell whether a lookup register holds a request's lookup
  function automatic bit read_register_holds(input int id);
    return u_trk.u_lookup.read_valid_l &&
        (u_trk.u_lookup.read_lookup_l.entry == TRK_IDX_W'(records[id].entry));
  endfunction

  function automatic bit wrback_register_holds(input int id);
    return u_trk.u_lookup.wrback_valid_l &&
        (u_trk.u_lookup.wrback_lookup_l.entry == TRK_IDX_W'(records[id].entry));
  endfunction

  // Start an eviction while a read of its victim waits in the read lookup register
  // The read ready stays low from before the read loads until the eviction has executed, so the
  // read is still in the register when the eviction holds it, and must not look up before the
  // eviction's back-invalidate completion. Beside a WrBack, a WrBack of another line waits in its
  // own register with the WrBack ready low while the read ready opens.
  task automatic run_held_read_case(input string phase, input bit from_ram,
                                    input bit beside_wrback);
    int older_read;
    int wrback;
    int victim_read;
    int requester;
    int eviction;
    stimulus_t stim;

    $display("[%0d] held_read: read of the victim loaded %s", cycle, phase);

    // Hold an older read of the victim line at memory, so that the victim's read waits in its
    // entry and is loaded later from the payload RAM
    older_read = -1;
    if (from_ram) begin
      stim = coherent_stimulus(1, OP_RDNC, 2, SF_PROCEED);
      stim.hold_memory = 1'b1;
      send_request(stim, older_read);
      wait_until_issued(older_read, 300);
      if (!records[older_read].issued) begin
        fail("held_read: older read of the victim never issued");
        return;
      end
      send_request(coherent_stimulus(1, OP_RDNC, 2, SF_PROCEED), victim_read);
      wait_until_allocated(victim_read, 300);
    end

    // Send the requester and hold its outcome
    stim = coherent_stimulus(0, OP_RDS, 4, SF_EVICT);
    stim.victim = lines[2];
    stim.hold_outcome = 1'b1;
    stim.hold_bi = 1'b1;
    send_request(stim, requester);
    wait_until_looked_up(requester, 300);
    if ((requester >= records.size()) || (records[requester].lookups == 0)) begin
      fail("held_read: requester never looked up");
      return;
    end

    // Close the read ready and load the victim's read into the register
    filter_read_closed = 1'b1;
    if (from_ram) begin
      records[older_read].hold_memory = 1'b0;
      wait_until_woken(older_read, 500);
      if (!records[older_read].woken) fail("held_read: older read of the victim never retired");
    end else begin
      send_request(coherent_stimulus(1, OP_RDNC, 2, SF_PROCEED), victim_read);
      wait_until_allocated(victim_read, 300);
    end
    wait_cycles(6);
    if ((victim_read >= records.size()) || !read_register_holds(victim_read)) begin
      fail("held_read: read of the victim is not in the read lookup register");
      filter_read_closed = 1'b0;
      records[requester].hold_outcome = 1'b0;
      wait_drained(3000);
      return;
    end

    // Start the eviction and let it execute with its completion held
    records[requester].hold_outcome = 1'b0;
    eviction = -1;
    for (int step = 0; step < 300; step++) begin
      if ((evictions.size() != 0) && (evictions[evictions.size()-1].requester == requester) &&
          evictions[evictions.size()-1].executed) begin
        eviction = evictions.size() - 1;
        break;
      end
      @(posedge clk);
    end
    if (eviction < 0) begin
      fail("held_read: eviction of the victim never executed");
      filter_read_closed = 1'b0;
      wait_drained(3000);
      return;
    end
    if (!read_register_holds(victim_read)) begin
      fail("held_read: read of the victim left the register while the read ready was low");
    end

    // Load a WrBack of another line that the filter does not take yet
    wrback = -1;
    if (beside_wrback) begin
      filter_wrback_closed = 1'b1;
      send_request(coherent_stimulus(0, OP_WRBACK, 5, SF_PROCEED), wrback);
      wait_until_allocated(wrback, 300);
      wait_cycles(4);
      if ((wrback >= records.size()) || !wrback_register_holds(wrback)) begin
        fail("held_read: WrBack is not in the WrBack lookup register");
      end
    end

    // Open the read ready while the eviction is live
    filter_read_closed = 1'b0;
    wait_cycles(20);
    filter_wrback_closed = 1'b0;
    wait_cycles(20);
    if (records[victim_read].lookups != 0) begin
      fail($sformatf(
           "held_read: read of the victim looked up at %0d, before its eviction's sf_trk_bi_done",
           records[victim_read].lookup_cycle
           ));
    end
    evictions[eviction].hold_bi = 1'b0;
    wait_drained(3000);

    // Require one lookup of the read after the completion
    if (!evictions[eviction].retired) begin
      fail("held_read: eviction never retired");
    end else if (records[victim_read].lookups != 1) begin
      fail($sformatf("held_read: read of the victim looked up %0d times",
                     records[victim_read].lookups));
    end else if (records[victim_read].lookup_cycle <= evictions[eviction].retire_cycle) begin
      fail($sformatf(
           "held_read: read of the victim looked up at %0d, eviction retired at %0d",
           records[victim_read].lookup_cycle,
           evictions[eviction].retire_cycle
           ));
    end else begin
      $display("[%0d] held_read: eviction retired at %0d, read of the victim looked up at %0d",
               cycle, evictions[eviction].retire_cycle, records[victim_read].lookup_cycle);
    end
  endtask

  task automatic run_held_read();
    run_held_read_case("by the allocate bypass", 1'b0, 1'b0);
    run_held_read_case("from the payload RAM", 1'b1, 1'b0);
    run_held_read_case("by the allocate bypass, beside a waiting WrBack", 1'b0, 1'b1);
  endtask

  // Send a batch of RdS hits to distinct lines and check the lookup rate against the filter's
  task automatic send_rate_batch(input string phase, input int unsigned count,
                                 input int unsigned line_base);
    int first_id;
    int id;
    longint first_cycle;
    longint last_cycle;
    longint gap;
    longint widest;
    longint previous;
    stimulus_t stim;

    first_id = records.size() + stimulus_queue.size();
    for (int unsigned index = 0; index < count; index++) begin
      stim = coherent_stimulus(index, OP_RDS, 4, SF_PROCEED);
      stim.line = DPA_LINE_W'(33'h0_2000_0000) | DPA_LINE_W'(line_base + index);
      stim.mem_line = MEM_LINE_W'(stim.line) ^ MEM_LINE_W'(34'h2_5a5a_0000);
      stim.mport = port_of_line(stim.line);
      stim.send_cycle = 0;
      send_request(stim, id);
    end

    // Open the filter once every request holds an entry
    if (filter_closed) begin
      wait_until_allocated(first_id + int'(count) - 1, 2000);
      wait_cycles(4);
      $display("[%0d] lookup_rate: %s: %0d entries waiting, filter opened", cycle, phase, count);
      filter_closed = 1'b0;
    end
    wait_drained(5000);

    // Measure from the first lookup to the last
    first_cycle = -1;
    last_cycle = -1;
    widest = 0;
    previous = -1;
    for (int index = first_id; index < first_id + int'(count); index++) begin
      if (records[index].lookups != 1) begin
        fail($sformatf("lookup_rate: request %0d looked up %0d times", index, records[index].lookups
             ));
        continue;
      end
      if ((first_cycle < 0) || (records[index].lookup_cycle < first_cycle)) begin
        first_cycle = records[index].lookup_cycle;
      end
      if (records[index].lookup_cycle > last_cycle) last_cycle = records[index].lookup_cycle;
    end
    for (longint step = first_cycle; step <= last_cycle; step++) begin
      for (int index = first_id; index < first_id + int'(count); index++) begin
        if (records[index].lookup_cycle != step) continue;
        gap = (previous < 0) ? 0 : step - previous;
        if (gap > widest) widest = gap;
        previous = step;
      end
    end
    $display("[%0d] lookup_rate: %s: %0d lookups in %0d cycles, widest gap %0d", cycle, phase,
             count, last_cycle - first_cycle + 1, widest);
    if ((last_cycle - first_cycle) > 2 * (longint'(count) - 1)) begin
      fail($sformatf(
           "lookup_rate: %s: %0d lookups took %0d cycles, more than one per two",
           phase,
           count,
           last_cycle - first_cycle + 1
           ));
    end
  endtask

  // Lookup rate of RdS hits against a filter that takes one lookup every other cycle
  task automatic run_lookup_rate();
    $display("[%0d] lookup_rate: filter paced to one lookup per two cycles", cycle);
    filter_paced  = 1'b1;
    filter_closed = 1'b1;
    send_rate_batch("waiting entries", 48, 0);
    send_rate_batch("allocation stream", 48, 64);
  endtask

  // Burst of completions on every memory port at once, more than the wake lanes take in a cycle
  task automatic run_lane_burst();
    int first_id;
    int id;
    int unsigned count;
    longint widest;
    stimulus_t stim;

    count = ENTRIES / 2;
    $display("[%0d] lane_burst: %0d private reads and writes held at memory, then released", cycle,
             count);
    first_id = records.size() + stimulus_queue.size();
    for (int unsigned index = 0; index < count; index++) begin
      stim = make_stimulus(index % NUM_HOSTS, (index % 2 == 0) ? OP_RDNC : OP_WRNC, STATUS_OK,
                           1'b0, 0);
      stim.line = DPA_LINE_W'(33'h0_3000_0000) | DPA_LINE_W'(index);
      stim.mem_line = MEM_LINE_W'(stim.line) ^ MEM_LINE_W'(34'h2_5a5a_0000);
      stim.mport = port_of_line(stim.line);
      stim.rwd = (index % 2 != 0);
      stim.hold_memory = 1'b1;
      send_request(stim, id);
    end
    for (int index = first_id; index < first_id + int'(count); index++) begin
      wait_until_issued(index, 2000);
      if (!records[index].issued) fail($sformatf("lane_burst: request %0d never issued", index));
    end

    // Release every held completion in one cycle
    for (int index = first_id; index < first_id + int'(count); index++) begin
      records[index].release_cycle = cycle + 1;
    end
    wait_drained(5000);

    // Require that the burst queued behind the lanes
    widest = 0;
    for (int index = first_id; index < first_id + int'(count); index++) begin
      if (!records[index].lane_won) begin
        fail($sformatf("lane_burst: request %0d never won its lane", index));
      end else if (records[index].lane_won_cycle - records[index].lane_wait_cycle > widest) begin
        widest = records[index].lane_won_cycle - records[index].lane_wait_cycle;
      end
    end
    $display("[%0d] lane_burst: longest wait for a lane %0d cycles, bound %0d", cycle, widest,
             LANE_BOUND);
    if (widest < 2) fail("lane_burst: no completion waited behind another on its lane");
  endtask

  // Random traffic over a few lines
  task automatic run_random();
    int id;
    $display("[%0d] random: %0d requests over %0d lines, %0d%% coherent", cycle, request_total,
             LINE_COUNT, coherent_rate);
    for (int count = 0; count < int'(request_total); count++) begin
      while (stimulus_queue.size() > 8) @(posedge clk);
      send_request(random_stimulus(), id);
      if ((count % 1000) == 999) begin
        $display("[%0d] random: %0d requests queued, %0d entries in use, %0d evictions", cycle,
                 count + 1, entries_in_use, evictions_started);
      end
      if ((count % 1500) == 1499) begin
        // Stall the hosts for a while so that responses pile up
        ndr_hold = '1;
        wait_cycles(200);
        ndr_hold = '0;
      end
    end
    wait_drained(50000);
    $display("[%0d] random: %0d evictions, %0d retries and %0d refusals sent", cycle,
             evictions_started, retries_sent, refusals_sent);
  endtask

  // Check that nothing is left behind
  task automatic check_end();
    int unsigned allocated;
    int unsigned freed;
    bit takes_left;
    // Let the last read lines be taken
    for (int step = 0; step < 2000; step++) begin
      takes_left = 1'b0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        foreach (take_pending[host][index]) begin
          takes_left |= !records[take_pending[host][index].id].hold_take;
        end
      end
      if (!takes_left) break;
      @(posedge clk);
    end
    wait_cycles(10);
    allocated = 0;
    freed = 0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      allocated += allocated_by_host[host];
      freed += reported_free_by_host[host];
      if (reported_free_by_host[host] != allocated_by_host[host]) begin
        fail($sformatf(
             "host %0d: %0d entries allocated, %0d reported free",
             host,
             allocated_by_host[host],
             reported_free_by_host[host]
             ));
      end
    end
    foreach (records[id]) begin
      if (!records[id].completed) fail($sformatf("request %0d never completed", id));
      if (records[id].ok && !records[id].issued && !records[id].filter_refused) begin
        fail($sformatf("request %0d never issued", id));
      end
      if (records[id].filtered && (records[id].lookups == 0)) begin
        fail($sformatf("coherent request %0d never looked up", id));
      end
      if (records[id].lookup_pending || records[id].bi_wait || records[id].wake_wait) begin
        fail($sformatf("request %0d still waits for the filter", id));
      end
      if (records[id].done_error && records[id].write && !records[id].error_recorded) begin
        fail($sformatf("write %0d has no error record", id));
      end
      if ((records[id].ok && (records[id].write != records[id].ndr_taken)) ||
          (!records[id].ok && !records[id].ndr_taken)) begin
        fail($sformatf("request %0d response count wrong", id));
      end
    end
    foreach (evictions[index]) begin
      if (!evictions[index].reported || !evictions[index].looked_up ||
          !evictions[index].executed || !evictions[index].retired) begin
        fail($sformatf("eviction %0d did not run to retirement", index));
      end
    end
    if ((filter_pending.size() != 0) || (done_pending.size() != 0) || (evict_slots != 0)) begin
      fail("filter exchange left unfinished");
    end
    for (int host = 0; host < NUM_HOSTS; host++) begin
      foreach (take_pending[host][index]) begin
        if (!records[take_pending[host][index].id].hold_take) begin
          fail($sformatf("read %0d never taken", take_pending[host][index].id));
        end
      end
    end
    if (lowest_free_slot() != 0) fail("slots left allocated");
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (slot_owner[slot] >= 0) fail($sformatf("slot %0d never freed", slot));
    end
    for (int entry = 0; entry < (1 << TRK_IDX_W); entry++) begin
      if (entry_owner[entry] != ENTRY_FREE) fail($sformatf("entry %0d never freed", entry));
    end
    if ((trk_qos_occupancy != '0) || (trk_hport_busy != '0) || (trk_dcm_gen_busy != '0)) begin
      fail("tracker not idle at the end");
    end
    $display("[%0d] %0d requests, %0d evictions, %0d entries allocated and %0d freed", cycle,
             records.size(), evictions.size(), allocated, freed);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", request_total)) request_total = 3000;
    void'($urandom(seed));
    request_rate = 70;
    take_rate = 60;
    ready_rate = 75;
    refuse_rate = 8;
    write_error_rate = 5;
    long_latency_rate = 15;
    coherent_rate = 50;
    // The filter answers quickly and passes everything unless a test asks otherwise
    sf_read_rate = 100;
    sf_wrback_rate = 100;
    sf_latency = 2;
    bi_delay = 4;
    drs_delay = 3;
    wait_bi_rate = 0;
    evict_rate = 0;
    retry_rate = 0;
    wrback_refuse_rate = 0;
    evictions_started = 0;
    retries_sent = 0;
    refusals_sent = 0;
    pair_pending = 1'b0;
    filter_paced = 1'b0;
    filter_closed = 1'b0;
    filter_read_closed = 1'b0;
    filter_wrback_closed = 1'b0;
    filter_accepts = '0;
    build_lines();
    ndr_hold = '0;
    port_block = '0;
    cycle = 0;
    last_progress = 0;
    errors = 0;
    entries_in_use = 0;
    requests_in_use = 0;
    evict_slots = 0;
    expected_host_busy = '0;
    expected_generation_busy = '0;
    for (int slot = 0; slot < (1 << SLOT_IDX_W); slot++) slot_owner[slot] = -1;
    for (int entry = 0; entry < (1 << TRK_IDX_W); entry++) entry_owner[entry] = ENTRY_FREE;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      live_by_host[host] = 0;
      expected_free_count[host] = 0;
      allocated_by_host[host] = 0;
      freed_by_host[host] = 0;
      reported_free_by_host[host] = 0;
      for (int tag = 0; tag < NUM_TAGS; tag++) tag_owner[host][tag] = -1;
    end
    live_by_generation[0] = 0;
    live_by_generation[1] = 0;
    $display("%s: %0d entries, %0d hosts, %0d memory ports, seed %0d", test_name, ENTRIES,
             NUM_HOSTS, NUM_MPORTS, seed);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    case (test_name)
      "r1": run_r1();
      "wrback": run_wrback();
      "wrback_pair": run_wrback_pair();
      "refused": run_refused();
      "random": begin
        // Mix every filter outcome into the traffic
        sf_read_rate = 70;
        sf_wrback_rate = 80;
        sf_latency = 6;
        bi_delay = 30;
        drs_delay = 12;
        wait_bi_rate = 20;
        evict_rate = 12;
        retry_rate = 8;
        wrback_refuse_rate = 10;
        if (!$value$plusargs("coherent=%d", coherent_rate)) coherent_rate = 50;
        run_random();
      end
      "fairness": run_fairness();
      "lane_burst": run_lane_burst();
      "evict": run_evict();
      "drs": run_drs();
      "refuse": run_refuse();
      "evict_tags": run_evict_tags();
      "held_read": run_held_read();
      "lookup_rate": begin
        ready_rate = 100;
        take_rate  = 100;
        run_lookup_rate();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    check_end();

    if (errors == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s with %0d errors", test_name, errors);
    $finish;
  end

  // Stop a run that never finishes
  initial begin
    #(64'd10 * 64'd400000);
    $display("FAIL: %s cycle limit reached", test_name);
    $finish;
  end

endmodule
