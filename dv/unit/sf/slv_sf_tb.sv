// Snoop filter unit testbench

module slv_sf_tb
  import slv_pkg::*;
  import slv_sf_model_pkg::*;
#(
    parameter int unsigned PIPE          = 0,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned SETS          = 1024,
    parameter int unsigned WAYS          = 8,
    parameter int unsigned BIT_ENTRIES   = 16,
    parameter int unsigned EVICT_RESERVE = 2,
    parameter int unsigned TRK_ENTRIES   = 128,
    parameter int unsigned BLOCK_SHIFT   = 28
);

  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned OFFSET_W = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned LOCAL_W = TRK_IDX_W - 1;
  localparam int unsigned WINDOW_BLOCKS = 32;
  localparam int unsigned WINDOW_BASE = 704;
  localparam int unsigned WATCHDOG_CYCLES = 4 * SETS + 4000;
  localparam int unsigned WALK_BOUND = 4 * SETS + 600;
  localparam int unsigned INIT_BOUND = 4 * SETS + 200;
  localparam int unsigned FLUSH_BOUND = 8 * SETS + 4000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned KIND_REPORTS = 3;
  localparam int unsigned HOST_READS = 4;
  localparam int unsigned READ_SPARE = 6;

  typedef enum int {
    ST_NEW,
    ST_WAIT,
    ST_FILTER,
    ST_PASSED,
    ST_BI,
    ST_WAKE,
    ST_RETRY,
    ST_MEMORY,
    ST_DONE
  } state_e;

  typedef enum int {
    HOST_I,
    HOST_S,
    HOST_E,
    HOST_M
  } cache_e;

  typedef class lookup_rec;

  // Tracker entry of the model tracker
  class trk_req;
    int id;
    op_e op;
    int host;
    line_t line;
    int hash;
    int local_entry;
    state_e state;
    longint alloc_cycle;
    bit blockers[int];
    bit passed;
    bit bi_done_seen;
    bit refused;
    int retry_mark;
    longint due;
    trk_req requester;
    bit forced;
    bit raw;
    int epoch;
    bit hold;
    longint present_after;
    longint first_accept;
    longint retire_cycle;
    longint held_at_accept;
    line_t victim;
    sf_outcome_e outcomes[$];
    bi_group groups[$];
    lookup_rec rec;
  endclass

  // Lookup waiting to be applied to the reference model
  class lookup_rec;
    trk_req req;
    lookup_info_t info;
    bit has_result;
    bit processed;
    longint early_done;
    int retired_at_accept;
    bi_group group;
  endclass

  // BIInv held by a host model until it answers
  class host_bi;
    int host;
    line_t line;
    int tag;
    longint due;
    trk_req wait_req;
  endclass

  typedef struct {
    int host;
    line_t line;
    longint cycle;
  } bi_log_t;

  typedef struct {
    int set;
    longint cycle;
  } walk_event_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Filter ports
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
  logic [NUM_HOSTS-1:0] sf_hport_bisnp_valid;
  bisnp_msg_t [NUM_HOSTS-1:0] sf_hport_bisnp;
  logic [NUM_HOSTS-1:0] hport_sf_bisnp_take;
  logic [NUM_HOSTS-1:0] hport_sf_birsp_valid;
  logic [NUM_HOSTS-1:0][TAG_W-1:0] hport_sf_birsp_tag;
  range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_sf_range;
  logic [NUM_HOSTS-1:0] hport_sf_reset_active;
  logic [NUM_HOSTS-1:0] hport_sf_host_busy;
  logic [NUM_HOSTS-1:0] sf_hport_busy;
  logic dcm_sf_flush_valid;
  logic [BLOCK_IDX_W-1:0] dcm_sf_flush_block;
  logic sf_dcm_flush_done;
  logic sf_init_done;

  logic [NUM_HOSTS-1:0] take_enable;

  assign hport_sf_bisnp_take = sf_hport_bisnp_valid & take_enable;

  slv_sf #(
      .PIPE         (PIPE),
      .NUM_PIPES    (NUM_PIPES),
      .NUM_HOSTS    (NUM_HOSTS),
      .SETS         (SETS),
      .WAYS         (WAYS),
      .BIT_ENTRIES  (BIT_ENTRIES),
      .EVICT_RESERVE(EVICT_RESERVE),
      .TRK_ENTRIES  (TRK_ENTRIES),
      .BLOCK_SHIFT  (BLOCK_SHIFT)
  ) u_sf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_sf_lookup_valid  (trk_sf_lookup_valid),
      .trk_sf_lookup        (trk_sf_lookup),
      .sf_trk_read_ready    (sf_trk_read_ready),
      .sf_trk_wrback_ready  (sf_trk_wrback_ready),
      .sf_trk_result_valid  (sf_trk_result_valid),
      .sf_trk_result        (sf_trk_result),
      .trk_sf_evict_valid   (trk_sf_evict_valid),
      .trk_sf_evict_entry   (trk_sf_evict_entry),
      .sf_trk_bi_done_valid (sf_trk_bi_done_valid),
      .sf_trk_bi_done_entry (sf_trk_bi_done_entry),
      .sf_hport_bisnp_valid (sf_hport_bisnp_valid),
      .sf_hport_bisnp       (sf_hport_bisnp),
      .hport_sf_bisnp_take  (hport_sf_bisnp_take),
      .hport_sf_birsp_valid (hport_sf_birsp_valid),
      .hport_sf_birsp_tag   (hport_sf_birsp_tag),
      .csr_sf_range         (csr_sf_range),
      .hport_sf_reset_active(hport_sf_reset_active),
      .hport_sf_host_busy   (hport_sf_host_busy),
      .sf_hport_busy        (sf_hport_busy),
      .dcm_sf_flush_valid   (dcm_sf_flush_valid),
      .dcm_sf_flush_block   (dcm_sf_flush_block),
      .sf_dcm_flush_done    (sf_dcm_flush_done),
      .sf_init_done         (sf_init_done)
  );

  // Testbench state
  sf_model model;
  trk_req alive[$];
  trk_req alloc_queue[$];
  trk_req entry_req[int];
  int free_locals[$];
  lookup_rec inflight[$];
  trk_req presented;
  trk_req evict_reports[$];
  longint evict_report_due[$];
  int evict_live;
  int evict_pending;
  int evict_retired;
  int next_id;

  int cache[longint];
  trk_req host_line_req[longint];
  host_bi inbox[$];
  host_bi ack_driven[NUM_HOSTS];
  bit foreign_driven[NUM_HOSTS];
  int host_reads[NUM_HOSTS];
  int host_epoch[NUM_HOSTS];
  bit ack_hold[NUM_HOSTS];
  bit host_quiet[NUM_HOSTS];
  bi_log_t bi_log[$];
  trk_req forced_log[$];

  bit reset_req[NUM_HOSTS];
  bit walk_opened[NUM_HOSTS];
  longint walk_open_cycle[NUM_HOSTS];
  bit walk_end_pending[NUM_HOSTS];
  longint walk_end_cycle[NUM_HOSTS];
  longint reset_rise_cycle[NUM_HOSTS];
  longint release_after[NUM_HOSTS];
  int release_spread;
  bit busy_fell[NUM_HOSTS];
  bit busy_at_rise[NUM_HOSTS];
  bit walk_late[NUM_HOSTS];
  int pass_sets_seen[NUM_HOSTS];
  longint pass_first_grant[NUM_HOSTS];
  longint pass_set_cycle[NUM_HOSTS][SETS];
  logic [NUM_HOSTS-1:0] reset_prev;
  logic [NUM_HOSTS-1:0] busy_prev;
  int walks_done;
  int resets_started;
  int resets_held;
  int resets_pulsed;

  bit flush_req;
  int flush_req_block;
  bit flush_active;
  int flush_block;
  bi_group flush_groups[$];
  bit flush_done_seen;
  longint flush_done_cycle;
  bit flush_sets[int];
  longint flush_drop_cycle;
  int flushes_done;
  bit walk_watch;
  walk_event_t walk_grants[$];
  walk_event_t walk_reports[$];

  line_t pool[$];
  bit traffic_on;
  bit traffic_paused;
  int requests_issued;
  int traffic_rate;
  int ack_max;
  int take_rate;
  int idle_rate;
  int foreign_rate;
  int long_memory_rate;
  int report_delay_min;
  int report_delay_max;
  bit evict_hold;
  bit block_reads_now;

  bit read_ready_seen;
  bit wrback_ready_seen;
  bit bench_active;
  bit init_seen;
  longint reset_release_cycle;
  longint cycle;
  longint last_progress;
  int unsigned errors;
  int unsigned printed_errors;
  int error_kinds[string];
  bit trace;
  string test_name;
  int unsigned seed;
  int wrback_full_accepts;
  int marked_retries_seen;
  range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] ranges;

  // Report a failed check; repeats of one kind are counted after the first few
  function automatic void fail(input string message);
    string kind;
    kind = kind_of(message);
    errors++;
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    error_kinds[kind]++;
    if (error_kinds[kind] > KIND_REPORTS) return;
    printed_errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (printed_errors >= MAX_ERRORS) begin
      $display("FAIL: %s stopped after %0d errors", test_name, errors);
      $finish;
    end
  endfunction

  // Message without its numbers
  function automatic string kind_of(input string message);
    string kind;
    string word;
    bit digit;
    kind  = "";
    word  = "";
    digit = 1'b0;
    for (int index = 0; index <= message.len(); index++) begin
      byte character;
      character = (index < message.len()) ? message[index] : " ";
      if (character == " ") begin
        if (!digit && (word.len() != 0)) kind = {kind, " ", word};
        word  = "";
        digit = 1'b0;
      end else begin
        if ((character >= "0") && (character <= "9")) digit = 1'b1;
        word = {word, string'(character)};
      end
    end
    return kind;
  endfunction

  function automatic void drain_model_errors();
    while (model.errors.size() != 0) fail(model.errors.pop_front());
  endfunction

  function automatic int unsigned draw(input int unsigned range);
    return (range <= 1) ? 0 : $urandom_range(range - 1, 0);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return draw(100) < percent;
  endfunction

  // Addresses
  function automatic int entry_of(trk_req req);
    return int'(TRK_IDX_W'((NUM_PIPES > 1 ? PIPE : 0) << LOCAL_W) | TRK_IDX_W'(req.local_entry));
  endfunction

  function automatic bit right_pipe(line_t line);
    return pipe_of_line(DPA_LINE_W'(line), BLOCK_SHIFT, NUM_PIPES) == 1'(PIPE);
  endfunction

  function automatic int hash_of(line_t line);
    return int'(hash_of_line(DPA_LINE_W'(line)));
  endfunction

  function automatic int block_of(line_t line);
    return int'(line >> OFFSET_W);
  endfunction

  function automatic int set_of(line_t line);
    return int'(line & line_t'(SETS - 1));
  endfunction

  function automatic bit set_usable(int set);
    if (SET_W < OFFSET_W) return 1'b1;
    return right_pipe(line_t'(set));
  endfunction

  function automatic int pick_set();
    int set;
    do set = draw(SETS); while (!set_usable(set));
    return set;
  endfunction

  function automatic line_t make_line(int set, int block);
    line_t offset;
    line_t line;
    offset = {$urandom(), $urandom()};
    offset &= (line_t'(1) << OFFSET_W) - 1;
    offset = (offset & ~line_t'(SETS - 1)) | line_t'(set);
    line   = (line_t'(block) << OFFSET_W) | offset;
    if (!right_pipe(line) && (SET_W < OFFSET_W)) line ^= line_t'(1) << SET_W;
    return line;
  endfunction

  // Line of a set with a chosen hash; only for the 256 MB block
  function automatic line_t make_line_hash(int set, int hash);
    line_t line;
    line = make_line(set, WINDOW_BASE + draw(WINDOW_BLOCKS));
    line ^= line_t'(hash_of(line) ^ hash) << 12;
    if (!right_pipe(line)) line ^= (line_t'(1) << 10) | (line_t'(1) << 22);
    if ((hash_of(line) != hash) || (set_of(line) != set) || !right_pipe(line)) begin
      fail($sformatf("testbench: no line of set %0d with hash %0h", set, hash));
    end
    return line;
  endfunction

  line_t used_lines[line_t];

  function automatic line_t fresh_line(int set);
    line_t line;
    do line = make_line(set, WINDOW_BASE + draw(WINDOW_BLOCKS)); while (used_lines.exists(line));
    used_lines[line] = 1'b1;
    return line;
  endfunction

  function automatic line_t fresh_line_in(int set, int block);
    line_t line;
    do line = make_line(set, block); while (used_lines.exists(line));
    used_lines[line] = 1'b1;
    return line;
  endfunction

  // Decoder ranges of every host
  function automatic void build_ranges();
    int half;
    half = WINDOW_BLOCKS / 2;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      longint base0;
      longint base1;
      longint base3;
      base0 = 64'h100 * (host + 1) + draw(64);
      base1 = 64'h8_0000 + 64'h100 * (host + 1) + draw(64);
      base3 = 64'h4_0000 + 64'h100 * (host + 1);
      ranges[host][0] = '{
          enable: 1'b1,
          hpa_base: HPA_BLOCK_W'(base0),
          hpa_limit: HPA_BLOCK_W'(base0 + half - 1),
          dpa_base: BLOCK_IDX_W'(WINDOW_BASE)
      };
      ranges[host][1] = '{
          enable: 1'b1,
          hpa_base: HPA_BLOCK_W'(base1),
          hpa_limit: HPA_BLOCK_W'(base1 + half - 1),
          dpa_base: BLOCK_IDX_W'(WINDOW_BASE + half)
      };
      ranges[host][2] = '{
          enable: 1'b0,
          hpa_base: HPA_BLOCK_W'(base0),
          hpa_limit: HPA_BLOCK_W'(base0 + half - 1),
          dpa_base: BLOCK_IDX_W'(WINDOW_BASE + 1)
      };
      ranges[host][3] = '{
          enable: 1'b1,
          hpa_base: HPA_BLOCK_W'(base3),
          hpa_limit: HPA_BLOCK_W'(base3 + 7),
          dpa_base: BLOCK_IDX_W'(100)
      };
    end
  endfunction

  function automatic bit line_of_hpa(int host, logic [HPA_LINE_W-1:0] addr, output line_t line);
    longint unsigned hpa_block;
    hpa_block = longint'(addr) >> OFFSET_W;
    line = 0;
    for (int index = 0; index < RANGES_PER_HOST; index++) begin
      range_t range;
      range = ranges[host][index];
      if (!range.enable) continue;
      if ((hpa_block >= longint'(range.hpa_base)) && (hpa_block <= longint'(range.hpa_limit))) begin
        line = ((line_t'(range.dpa_base) + hpa_block - line_t'(range.hpa_base)) << OFFSET_W) |
               (line_t'(addr) & ((line_t'(1) << OFFSET_W) - 1));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Host caches
  function automatic cache_e cache_state(int host, line_t line);
    longint key;
    key = sf_model::key_of(host, line);
    return cache.exists(key) ? cache_e'(cache[key]) : HOST_I;
  endfunction

  function automatic void set_cache(int host, line_t line, cache_e state);
    longint key;
    key = sf_model::key_of(host, line);
    if (state == HOST_I) cache.delete(key);
    else cache[key] = int'(state);
  endfunction

  function automatic int ack_delay();
    if (chance(5)) return 20 + draw(60);
    return 1 + draw(ack_max);
  endfunction

  function automatic int memory_latency();
    if (chance(long_memory_rate)) return 40 + draw(100);
    return 2 + draw(20);
  endfunction

  // Requests
  function automatic trk_req new_request(int host, op_e op, line_t line, bit raw = 1'b0,
                                         bit forced = 1'b0);
    trk_req req;
    longint key;
    req = new();
    req.id = next_id++;
    req.op = op;
    req.host = host;
    req.line = line;
    req.hash = hash_of(line);
    req.state = ST_NEW;
    req.raw = raw;
    req.forced = forced;
    req.epoch = host_epoch[host];
    req.hold = 1'b0;
    req.requester = null;
    req.first_accept = -1;
    req.retire_cycle = -1;
    req.rec = null;
    key = sf_model::key_of(host, line);
    if (!raw) begin
      host_line_req[key] = req;
      if (op == OP_WRBACK) set_cache(host, line, HOST_I);
      else host_reads[host]++;
    end
    alloc_queue.push_back(req);
    return req;
  endfunction

  function automatic trk_req issue(int host, op_e op, line_t line);
    return new_request(host, op, line);
  endfunction

  function automatic trk_req issue_raw(int host, op_e op, line_t line);
    return new_request(host, op, line, 1'b1);
  endfunction

  function automatic bit issued_memory(trk_req req);
    return (req.state == ST_MEMORY) || (req.state == ST_DONE);
  endfunction

  function automatic bit try_alloc(trk_req req);
    int need;
    int pick;
    need = (req.op == OP_WRBACK) ? EVICT_RESERVE + 1 : EVICT_RESERVE + READ_SPARE;
    if (free_locals.size() < need) return 1'b0;
    pick = draw(free_locals.size());
    req.local_entry = free_locals[pick];
    free_locals.delete(pick);
    req.alloc_cycle = cycle;
    if (req.op != OP_WRBACK) begin
      foreach (alive[index])
      if (alive[index].hash == req.hash) req.blockers[alive[index].id] = 1'b1;
    end else begin
      foreach (alive[index]) begin
        trk_req other;
        other = alive[index];
        if ((other.hash != req.hash) || (other.op == OP_WRBACK) || issued_memory(other)) continue;
        if ((other.op == OP_EVICT) && other.passed) continue;
        other.blockers[req.id] = 1'b1;
      end
    end
    req.state = ST_WAIT;
    alive.push_back(req);
    entry_req[entry_of(req)] = req;
    return 1'b1;
  endfunction

  // Eviction entry for a requester that got SF_EVICT
  function automatic trk_req alloc_eviction(trk_req requester);
    trk_req eviction;
    int pick;
    eviction = new();
    eviction.id = next_id++;
    eviction.op = OP_EVICT;
    eviction.host = requester.host;
    eviction.line = requester.victim;
    eviction.hash = hash_of(requester.victim);
    eviction.requester = requester;
    eviction.raw = 1'b1;
    eviction.epoch = host_epoch[requester.host];
    eviction.first_accept = -1;
    eviction.retire_cycle = -1;
    eviction.rec = null;
    eviction.hold = 1'b0;
    if (free_locals.size() == 0) begin
      fail("no tracker entry left for an eviction: more evictions live than EVICT_RESERVE");
      return null;
    end
    pick = draw(free_locals.size());
    eviction.local_entry = free_locals[pick];
    free_locals.delete(pick);
    eviction.alloc_cycle = cycle;
    foreach (alive[index]) begin
      trk_req other;
      other = alive[index];
      if ((other.hash != eviction.hash) || (other == requester)) continue;
      if (other.passed) eviction.blockers[other.id] = 1'b1;
      else if (other.op != OP_WRBACK) other.blockers[eviction.id] = 1'b1;
    end
    eviction.state = ST_WAIT;
    eviction.present_after = cycle + 1 + draw(3);
    alive.push_back(eviction);
    entry_req[entry_of(eviction)] = eviction;
    return eviction;
  endfunction

  function automatic void retire(trk_req req);
    longint key;
    req.state = ST_DONE;
    req.retire_cycle = cycle;
    foreach (alive[index]) begin
      if (alive[index] == req) begin
        alive.delete(index);
        break;
      end
    end
    if (entry_req.exists(entry_of(req)) && (entry_req[entry_of(req)] == req)) begin
      entry_req.delete(entry_of(req));
    end
    free_locals.push_back(req.local_entry);
    foreach (alive[index]) alive[index].blockers.delete(req.id);
    last_progress = cycle;
    if (req.op == OP_EVICT) begin
      evict_live--;
      evict_retired++;
      return;
    end
    key = sf_model::key_of(req.host, req.line);
    if (req.raw) return;
    if (host_line_req.exists(key) && (host_line_req[key] == req)) host_line_req.delete(key);
    if (req.op == OP_WRBACK) begin
      foreach (inbox[index]) begin
        if (inbox[index].wait_req == req) begin
          inbox[index].wait_req = null;
          inbox[index].due = cycle + ack_delay();
        end
      end
      return;
    end
    host_reads[req.host]--;
    if (req.epoch != host_epoch[req.host]) return;
    if (req.op == OP_RDS) set_cache(req.host, req.line, HOST_S);
    if (req.op == OP_RDE) set_cache(req.host, req.line, HOST_E);
  endfunction

  // Table entries that are certainly held
  function automatic int held_entries();
    int held;
    bit tags [int];
    held = evict_pending;
    // Skip a flush entry with no BIInv sent yet. The model opens every entry of a flush at its
    // start, but the filter takes a table entry only when the walker reaches the line's set.
    foreach (model.open_groups[index]) begin
      if ((model.open_groups[index].kind != GROUP_FLUSH) || (model.open_groups[index].sent != 0))
        held++;
    end
    foreach (model.unmatched[index]) begin
      if (!model.unmatched[index].acked) tags[model.unmatched[index].tag] = 1'b1;
    end
    return held + tags.size();
  endfunction

  function automatic bit read_in_flight();
    foreach (inflight[index]) begin
      if (!inflight[index].processed && (inflight[index].info.op != OP_WRBACK) &&
          (inflight[index].info.op != OP_EVICT))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit walk_running();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (walk_opened[host] && (hport_sf_reset_active[host] || walk_end_pending[host])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit read_stalled(line_t line);
    if (block_reads_now) return 1'b1;
    if (flush_active && flush_sets.exists(set_of(line))) return 1'b1;
    if (walk_running() && model.set_has_ghost(set_of(line))) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit presentable(trk_req req);
    if (req.hold) return 1'b0;
    if (req.op == OP_WRBACK) return req.state == ST_WAIT;
    if (req.op == OP_EVICT) begin
      return (req.state == ST_WAIT) && (req.blockers.size() == 0) && !evict_hold &&
          (cycle >= req.present_after);
    end
    if (req.blockers.size() != 0) return 1'b0;
    if (req.state == ST_RETRY) begin
      if (evict_retired <= req.retry_mark) return 1'b0;
    end else if (req.state != ST_WAIT) begin
      return 1'b0;
    end
    return !read_stalled(req.line);
  endfunction

  // Observe the cycle that ends
  always @(posedge clk) begin
    if (rst_n && bench_active) observe_cycle();
  end

  task automatic observe_cycle();
    cycle++;

    // Readies depend on filter state only
    if ((sf_trk_read_ready !== read_ready_seen) || (sf_trk_wrback_ready !== wrback_ready_seen)) begin
      fail($sformatf(
           "readies changed inside a cycle: read %b -> %b, WrBack %b -> %b",
           read_ready_seen,
           sf_trk_read_ready,
           wrback_ready_seen,
           sf_trk_wrback_ready
           ));
    end
    if (!sf_init_done) fail("sf_init_done fell after it had risen");

    // Track the eviction slots each lookup in flight has seen
    foreach (inflight[index]) begin
      if (!inflight[index].has_result && (evict_live > inflight[index].info.window_max_evictions)) begin
        inflight[index].info.window_max_evictions = evict_live;
      end
    end

    observe_lookup();
    if (sf_trk_result_valid) observe_result();
    process_inflight();
    observe_bisnp();
    observe_birsp();
    if (sf_trk_bi_done_valid) observe_bi_done();
    observe_pass();
    observe_walkers();
    observe_flush();
    if (walk_watch) observe_walk();
    model.check_unmatched((inflight.size() != 0) ? inflight[0].info.accept_cycle : cycle);
    drain_model_errors();
    if ((cycle % 64) == 0) check_inclusion();

    // Watchdog
    if (!idle() && (cycle - last_progress > WATCHDOG_CYCLES)) begin
      fail($sformatf(
           "watchdog: no progress for %0d cycles, %0d entries live, %0d lookups in flight",
           WATCHDOG_CYCLES,
           alive.size(),
           inflight.size()
           ));
      dump_state();
      $display("FAIL: %s", test_name);
      $finish;
    end
  endtask

  task automatic observe_lookup();
    trk_req req;
    lookup_rec rec;
    bit ready;
    if (!trk_sf_lookup_valid || (presented == null)) return;
    req = presented;
    ready = ((req.op == OP_WRBACK) || (req.op == OP_EVICT)) ? sf_trk_wrback_ready :
        sf_trk_read_ready;
    if (!ready) return;
    rec = new();
    rec.req = req;
    rec.info.op = req.op;
    rec.info.host = req.host;
    rec.info.line = req.line;
    rec.info.entry = entry_of(req);
    rec.info.accept_cycle = cycle;
    rec.info.wake_valid = 1'b0;
    rec.info.live_evictions = evict_live;
    rec.info.window_max_evictions = evict_live;
    rec.has_result = 1'b0;
    rec.processed = 1'b0;
    rec.early_done = -1;
    rec.retired_at_accept = evict_retired;
    rec.group = null;
    req.rec = rec;
    req.state = ST_FILTER;
    req.held_at_accept = held_entries();
    if (req.first_accept < 0) req.first_accept = cycle;
    inflight.push_back(rec);
    last_progress = cycle;
    if (trace) begin
      $display("[%0d] lookup entry %0d %s host %0d line %h", cycle, rec.info.entry, req.op.name(),
               req.host, req.line);
    end
    if ((req.op != OP_WRBACK) && (req.op != OP_EVICT) && (req.held_at_accept >= BIT_ENTRIES)) begin
      fail($sformatf(
           "%s of line %h accepted while all %0d table entries hold back-invalidates",
           req.op.name(),
           req.line,
           BIT_ENTRIES
           ));
    end
    if ((req.op == OP_WRBACK) && (req.held_at_accept >= BIT_ENTRIES)) wrback_full_accepts++;
  endtask

  task automatic observe_result();
    lookup_rec rec;
    trk_req req;
    int entry;
    entry = int'(sf_trk_result.entry);
    rec   = null;
    foreach (inflight[index]) begin
      if (!inflight[index].has_result && (inflight[index].info.entry == entry)) begin
        rec = inflight[index];
        break;
      end
    end
    if (rec == null) begin
      fail($sformatf(
           "result %s for entry %0d, which has no lookup in flight",
           sf_trk_result.outcome.name(),
           entry
           ));
      return;
    end
    last_progress = cycle;
    rec.has_result = 1'b1;
    rec.info.result_cycle = cycle;
    rec.info.outcome = sf_trk_result.outcome;
    rec.info.victim = line_t'(sf_trk_result.victim_line);
    rec.info.wake_valid = sf_trk_result.wake_valid;
    rec.info.wake_entry = int'(sf_trk_result.wake_entry);
    rec.info.live_evictions = evict_live;
    req = rec.req;
    req.outcomes.push_back(sf_trk_result.outcome);
    if (trace) begin
      $display("[%0d] result entry %0d %s victim %h wake %0d/%0d, evictions live %0d", cycle,
               entry, sf_trk_result.outcome.name(), sf_trk_result.victim_line,
               sf_trk_result.wake_valid, sf_trk_result.wake_entry, evict_live);
    end

    // Tracker reaction
    case (req.op)
      OP_RDNC, OP_RDS, OP_RDE: begin
        case (sf_trk_result.outcome)
          SF_PROCEED: begin
            req.passed = 1'b1;
            req.state  = ST_PASSED;
          end
          SF_WAIT_BI: begin
            req.passed = 1'b1;
            req.state  = ST_BI;
          end
          SF_EVICT: begin
            if (req.op == OP_RDNC) fail($sformatf("SF_EVICT for RdNC of line %h", req.line));
            req.state  = ST_WAKE;
            req.victim = line_t'(sf_trk_result.victim_line);
            evict_live++;
            evict_pending++;
            evict_reports.push_back(req);
            evict_report_due.push_back(cycle + report_delay_min + draw(
                                       report_delay_max - report_delay_min + 1));
          end
          SF_RETRY: begin
            req.state = ST_RETRY;
            req.retry_mark = rec.retired_at_accept;
          end
          default: begin
            fail($sformatf(
                 "outcome %s for %s of line %h",
                 sf_trk_result.outcome.name(),
                 req.op.name(),
                 req.line
                 ));
            req.state = ST_MEMORY;
            req.due   = cycle + 1;
          end
        endcase
      end
      OP_WRBACK: begin
        req.state = ST_MEMORY;
        if (sf_trk_result.outcome == SF_PROCEED) begin
          req.passed = 1'b1;
          req.due = cycle + memory_latency();
        end else begin
          req.refused = 1'b1;
          req.due = cycle + 2;
        end
      end
      default: begin
        if (sf_trk_result.outcome == SF_WAIT_BI) begin
          req.passed = 1'b1;
          req.state  = ST_BI;
          evict_pending--;
        end else begin
          fail($sformatf(
               "outcome %s for the eviction of line %h", sf_trk_result.outcome.name(), req.line));
          evict_pending--;
          retire(req);
        end
      end
    endcase

    // Requester of an executed eviction
    if (sf_trk_result.wake_valid) begin
      int wake;
      wake = int'(sf_trk_result.wake_entry);
      if (!entry_req.exists(wake) || (entry_req[wake].state != ST_WAKE)) begin
        fail($sformatf("wake for entry %0d, which waits for no eviction", wake));
      end else begin
        // A woken requester holds the record the eviction wrote, so later evictions wait for it
        entry_req[wake].state  = ST_PASSED;
        entry_req[wake].passed = 1'b1;
      end
    end
  endtask

  task automatic process_inflight();
    while ((inflight.size() != 0) && inflight[0].has_result) begin
      lookup_rec rec;
      bi_group   group;
      rec = inflight.pop_front();
      finish_walks(rec.info.accept_cycle);
      group = model.apply(rec.info);
      rec.processed = 1'b1;
      rec.group = group;
      if (group != null) rec.req.groups.push_back(group);
      if (rec.early_done >= 0) begin
        if (group != null) model.group_done(group, rec.early_done);
        else
          fail($sformatf(
               "bi_done for entry %0d, whose lookup needed no back-invalidate", rec.info.entry));
      end
    end
    finish_walks((inflight.size() != 0) ? inflight[0].info.accept_cycle : cycle + 1);
  endtask

  // A walk counts as done for lookups accepted after the busy bit fell
  function automatic void finish_walks(longint accept_cycle);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (walk_end_pending[host] && (accept_cycle > walk_end_cycle[host])) begin
        model.walk_end(host);
        walk_end_pending[host] = 1'b0;
      end
    end
  endfunction

  task automatic observe_birsp();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (!hport_sf_birsp_valid[host] || foreign_driven[host]) continue;
      if (ack_driven[host] == null) begin
        fail("testbench: BIAck without a record");
        continue;
      end
      model.birsp_seen(host, ack_driven[host].line, ack_driven[host].tag, cycle);
      if (trace) $display("[%0d] BIAck host %0d tag %0d", cycle, host, ack_driven[host].tag);
      last_progress = cycle;
    end
  endtask

  task automatic observe_bisnp();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      bisnp_msg_t message;
      line_t line;
      int tag;
      if (!sf_hport_bisnp_valid[host] || !hport_sf_bisnp_take[host]) continue;
      message = sf_hport_bisnp[host];
      tag = int'(message.tag);
      last_progress = cycle;
      if (message.opcode != BISNP_BIINV) begin
        fail($sformatf("BISNP to host %0d with opcode %0d", host, message.opcode));
      end
      if ((message.tag[6:5] != 2'b00) || (message.tag[4] != 1'((NUM_PIPES > 1) ? PIPE : 0)) ||
          (int'(message.tag[3:0]) >= BIT_ENTRIES)) begin
        fail($sformatf("BISNP to host %0d with tag %b", host, message.tag));
      end
      if (!line_of_hpa(host, message.addr, line)) begin
        fail($sformatf(
             "BISNP to host %0d for address %h outside its decoder ranges", host, message.addr));
        continue;
      end
      bi_log.push_back('{host: host, line: line, cycle: cycle});
      if (trace) $display("[%0d] BIInv host %0d line %h tag %0d", cycle, host, line, tag);
      model.bisnp_seen(host, line, tag, cycle);
      deliver(host, line, tag);
    end
  endtask

  // Host reaction to a BIInv
  function automatic void deliver(int host, line_t line, int tag);
    host_bi item;
    longint key;
    trk_req wrback;
    item = new();
    item.host = host;
    item.line = line;
    item.tag = tag;
    item.wait_req = null;
    key = sf_model::key_of(host, line);
    wrback = null;
    if (host_line_req.exists(key) && (host_line_req[key].op == OP_WRBACK))
      wrback = host_line_req[key];
    if (hport_sf_reset_active[host]) begin
      item.due = cycle + 1 + draw(3);
    end else if (flush_active && (block_of(line) == flush_block)) begin
      set_cache(host, line, HOST_I);
      item.due = cycle + ack_delay();
    end else begin
      if ((cache_state(host, line) == HOST_M) && (wrback == null)) begin
        wrback = new_request(host, OP_WRBACK, line, 1'b0, 1'b1);
        forced_log.push_back(wrback);
      end
      set_cache(host, line, HOST_I);
      if (wrback != null) item.wait_req = wrback;
      else item.due = cycle + ack_delay();
    end
    inbox.push_back(item);
  endfunction

  task automatic observe_bi_done();
    int entry;
    trk_req req;
    lookup_rec rec;
    entry = int'(sf_trk_bi_done_entry);
    last_progress = cycle;
    if (trace) $display("[%0d] bi_done entry %0d", cycle, entry);
    if (!entry_req.exists(
            entry
        ) || (entry_req[entry].state != ST_BI) || entry_req[entry].bi_done_seen) begin
      fail($sformatf("bi_done for entry %0d, which waits for no back-invalidate", entry));
      return;
    end
    req = entry_req[entry];
    req.bi_done_seen = 1'b1;
    rec = req.rec;
    if (rec.processed) begin
      if (rec.group != null) model.group_done(rec.group, cycle);
      else fail($sformatf("bi_done for entry %0d, whose lookup needed no back-invalidate", entry));
    end else begin
      rec.early_done = cycle;
    end
    if (req.op == OP_EVICT) retire(req);
  endtask

  // Sets of each host's reset pass, which may start only after the host released the filter
  task automatic observe_pass();
    int set;
    if (!u_sf.lookup_walk_grant_s0 || u_sf.walk_flush_s0) return;
    set = int'(u_sf.walk_set_s0);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (!u_sf.walk_hosts_s0[host]) continue;
      if (!hport_sf_reset_active[host] || !walk_opened[host] || (cycle <= walk_open_cycle[host]) ||
          busy_fell[host]) begin
        fail($sformatf(
             "reset pass of host %0d granted set %0d while hport_sf_host_busy[%0d] held it back",
             host,
             set,
             host
             ));
        continue;
      end
      if (pass_first_grant[host] < 0) pass_first_grant[host] = cycle;
      if (pass_set_cycle[host][set] < walk_open_cycle[host]) pass_sets_seen[host]++;
      pass_set_cycle[host][set] = cycle;
    end
  endtask

  task automatic observe_walkers();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      bit active;
      bit busy;
      active = hport_sf_reset_active[host];
      busy   = sf_hport_busy[host];

      // Busy from the first cycle of a reset
      if (active && !reset_prev[host]) begin
        reset_rise_cycle[host] = cycle;
        busy_fell[host] = 1'b0;
        busy_at_rise[host] = busy;
        if (!busy) begin
          fail($sformatf("sf_hport_busy[%0d] low in the first cycle of its port reset", host));
        end
      end

      // Pass done, once per reset
      if (active && !busy && !busy_fell[host]) begin
        if (!walk_opened[host] || (cycle <= walk_open_cycle[host])) begin
          fail($sformatf("sf_hport_busy[%0d] fell before hport_sf_host_busy released the host",
                         host));
          // Remove the host from the model anyway, because the reset ends now
          if (!walk_opened[host]) begin
            walk_opened[host] = 1'b1;
            walk_open_cycle[host] = cycle;
            model.walk_begin(host);
          end
        end else if (pass_sets_seen[host] != SETS) begin
          fail($sformatf(
               "sf_hport_busy[%0d] fell after its reset pass granted %0d of %0d sets",
               host,
               pass_sets_seen[host],
               SETS
               ));
        end
        busy_fell[host] = 1'b1;
        walk_end_pending[host] = 1'b1;
        walk_end_cycle[host] = cycle;
        walks_done++;
        last_progress = cycle;
      end else if (active && busy && busy_fell[host]) begin
        fail($sformatf("sf_hport_busy[%0d] rose again during one port reset", host));
        busy_fell[host] = 1'b0;
      end

      if (busy && walk_opened[host] && !walk_late[host] &&
          (cycle > walk_open_cycle[host] + WALK_BOUND)) begin
        fail($sformatf(
             "port-reset walk of host %0d not done %0d cycles after the host released it",
             host,
             WALK_BOUND
             ));
        walk_late[host] = 1'b1;
      end
      if (busy && !active) begin
        fail($sformatf("sf_hport_busy[%0d] high without a port reset", host));
      end
    end
    reset_prev = hport_sf_reset_active;
    busy_prev  = sf_hport_busy;
  endtask

  task automatic observe_flush();
    if (dcm_sf_flush_valid) begin
      if (sf_dcm_flush_done && !flush_done_seen) begin
        flush_done_seen = 1'b1;
        flush_done_cycle = cycle;
        last_progress = cycle;
        foreach (flush_groups[index]) model.group_done(flush_groups[index], cycle);
      end else if (!sf_dcm_flush_done && flush_done_seen) begin
        fail("sf_dcm_flush_done fell while dcm_sf_flush_valid is high");
      end
    end else if (sf_dcm_flush_done && (cycle > flush_drop_cycle + 1)) begin
      fail("sf_dcm_flush_done high without a flush");
    end
  endtask

  // Log the flush grants and revisit reports of the set pipeline
  // Only the directed flush tests read them, through the filter's hierarchy, to time their lookups.
  task automatic observe_walk();
    if (u_sf.lookup_walk_grant_s0 && u_sf.walk_flush_s0) begin
      walk_grants.push_back('{set: int'(u_sf.walk_set_s0), cycle: cycle});
    end
    if (u_sf.lookup_walk_more_valid_s3) begin
      walk_reports.push_back('{set: int'(u_sf.lookup_walk_more_set_s3), cycle: cycle});
      if (trace) begin
        $display("[%0d] revisit report for set %0d", cycle, u_sf.lookup_walk_more_set_s3);
      end
    end
  endtask

  function automatic longint walk_event_cycle(walk_event_t events[$], int set, longint from);
    foreach (events[index]) begin
      if ((events[index].set == set) && (events[index].cycle >= from)) return events[index].cycle;
    end
    return -1;
  endfunction

  // Every host that holds a line is named by the model
  function automatic void check_inclusion();
    foreach (cache[key]) begin
      int host;
      line_t line;
      host = int'(key & 15);
      line = line_t'(key) >> 4;
      if (!model.names(host, line)) begin
        fail($sformatf("reference model: host %0d holds line %h but no record names it", host, line
             ));
      end
    end
  endfunction

  function automatic bit idle();
    return (alive.size() == 0) && (alloc_queue.size() == 0) && (inflight.size() == 0) &&
        (inbox.size() == 0) && (model.open_groups.size() == 0) && (evict_reports.size() == 0) &&
        !flush_req && !flush_active && !reset_pending() && !walk_running();
  endfunction

  function automatic bit reset_pending();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (reset_req[host] != hport_sf_reset_active[host]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void dump_state();
    foreach (alive[index]) begin
      $display("  entry %0d: req %0d %s host %0d line %h state %s blockers %0d outcomes %0d",
               entry_of(alive[index]), alive[index].id, alive[index].op.name(), alive[index].host,
               alive[index].line, alive[index].state.name(), alive[index].blockers.size(),
               alive[index].outcomes.size());
    end
    foreach (model.open_groups[index]) begin
      $display("  table entry of line %h tag %0d: required %b sent %b acked %b",
               model.open_groups[index].line, model.open_groups[index].tag,
               model.open_groups[index].required, model.open_groups[index].sent,
               model.open_groups[index].acked);
    end
    foreach (inbox[index]) begin
      $display("  host %0d holds BIInv of line %h due %0d", inbox[index].host, inbox[index].line,
               inbox[index].due);
    end
    $display("  readies %b %b, evictions live %0d", sf_trk_read_ready, sf_trk_wrback_ready,
             evict_live);
  endfunction

  // Drive the next cycle
  always @(negedge clk) begin
    if (rst_n && bench_active) drive_cycle();
    else drive_idle();
  end

  task automatic drive_idle();
    trk_sf_lookup_valid <= 1'b0;
    trk_sf_lookup <= '0;
    trk_sf_evict_valid <= 1'b0;
    trk_sf_evict_entry <= '0;
    hport_sf_birsp_valid <= '0;
    hport_sf_birsp_tag <= '0;
    hport_sf_reset_active <= '0;
    hport_sf_host_busy <= '0;
    dcm_sf_flush_valid <= 1'b0;
    dcm_sf_flush_block <= '0;
    take_enable <= '0;
    csr_sf_range <= ranges;
    presented = null;
    read_ready_seen = sf_trk_read_ready;
    wrback_ready_seen = sf_trk_wrback_ready;
  endtask

  task automatic drive_cycle();
    block_reads_now   = 1'b0;
    read_ready_seen   = sf_trk_read_ready;
    wrback_ready_seen = sf_trk_wrback_ready;
    csr_sf_range <= ranges;

    drive_reset_and_busy();
    drive_traffic();
    drive_alloc();
    drive_progress();
    drive_reports();
    drive_flush();
    drive_lookup();
    drive_acks();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      take_enable[host] <= hport_sf_reset_active[host] || chance(take_rate);
    end
  endtask

  // Host port model: reset active and the host's hold on the filter's pass
  // Reset active falls in the first cycle the filter allows, the one after sf_hport_busy was low,
  // so that the filter alone must keep the port in reset until the host is removed.
  task automatic drive_reset_and_busy();
    logic [NUM_HOSTS-1:0] busy;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      int count;
      bit active;
      bit starting;
      active = hport_sf_reset_active[host];
      starting = reset_req[host] && !active;

      // Start a port reset
      if (starting) begin
        longint dropped[$];
        host_epoch[host]++;
        foreach (cache[key]) if (int'(key & 15) == host) dropped.push_back(key);
        foreach (dropped[index]) cache.delete(dropped[index]);
        foreach (inbox[index]) begin
          if (inbox[index].host == host) begin
            inbox[index].wait_req = null;
            inbox[index].due = cycle + 1 + draw(3);
          end
        end
        walk_opened[host] = 1'b0;
        release_after[host] = cycle + draw(release_spread + 1);
        active = 1'b1;

      // End it after a cycle with the filter done
      end else if (active && !reset_req[host] && !busy_prev[host]) begin
        active = 1'b0;
      end
      hport_sf_reset_active[host] <= active;

      // Requests of the host that can still reach the filter
      count = 0;
      foreach (alive[index])
      if ((alive[index].host == host) && (alive[index].op != OP_EVICT)) count++;
      foreach (alloc_queue[index]) if (alloc_queue[index].host == host) count++;
      busy[host] = count != 0;
      if (starting) begin
        resets_started++;
        if (count != 0) resets_held++;
      end

      // Release the pass only with no read between the filter port and the model
      if (active && !walk_opened[host]) begin
        if ((count == 0) && !read_in_flight() && (cycle >= release_after[host])) begin
          walk_opened[host] = 1'b1;
          walk_open_cycle[host] = cycle + 1;
          model.walk_begin(host);
          block_reads_now = 1'b1;
          walk_late[host] = 1'b0;
          pass_sets_seen[host] = 0;
          pass_first_grant[host] = -1;
        end else begin
          busy[host] = 1'b1;
        end
      end
    end
    hport_sf_host_busy <= busy;
  endtask

  task automatic drive_traffic();
    if (!traffic_on || traffic_paused) return;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      line_t line;
      longint key;
      int pick;
      op_e op;
      bit send;
      if (reset_req[host] || hport_sf_reset_active[host] || host_quiet[host]) continue;
      if (!chance(traffic_rate) || (pool.size() == 0)) continue;
      line = pool[draw(pool.size())];
      if ((flush_req || flush_active) && (block_of(line) == flush_req_block)) continue;
      key = sf_model::key_of(host, line);
      if (host_line_req.exists(key)) continue;
      pick = draw(100);
      send = 1'b0;
      case (cache_state(
          host, line
      ))
        HOST_I: begin
          if (host_reads[host] < HOST_READS) begin
            send = 1'b1;
            op   = (pick < 20) ? OP_RDNC : (pick < 60) ? OP_RDS : OP_RDE;
          end
        end
        HOST_S: begin
          if ((pick < 30) && (host_reads[host] < HOST_READS)) begin
            send = 1'b1;
            op   = OP_RDE;
          end else if (pick < 50) begin
            set_cache(host, line, HOST_I);
          end
        end
        HOST_E: begin
          if (pick < 40) set_cache(host, line, HOST_M);
          else if (pick < 60) begin
            send = 1'b1;
            op   = OP_WRBACK;
          end else if (pick < 75) set_cache(host, line, HOST_I);
        end
        default: begin
          if (pick < 40) begin
            send = 1'b1;
            op   = OP_WRBACK;
          end
        end
      endcase
      if (send) begin
        void'(new_request(host, op, line));
        requests_issued++;
      end
    end
  endtask

  task automatic drive_alloc();
    bit reads_blocked;
    reads_blocked = 1'b0;
    for (int index = 0; index < alloc_queue.size(); index++) begin
      trk_req req;
      req = alloc_queue[index];
      if ((req.op != OP_WRBACK) && reads_blocked) continue;
      if (try_alloc(req)) begin
        alloc_queue.delete(index);
        index--;
      end else if (req.op != OP_WRBACK) begin
        reads_blocked = 1'b1;
      end
    end
  endtask

  // Memory issue and completion
  task automatic drive_progress();
    trk_req done[$];
    foreach (alive[index]) begin
      trk_req req;
      req = alive[index];
      if ((req.state == ST_MEMORY) && (req.due <= cycle)) begin
        done.push_back(req);
      end else if ((req.op != OP_WRBACK) && (req.op != OP_EVICT) && (req.blockers.size() == 0) &&
                   ((req.state == ST_PASSED) || ((req.state == ST_BI) && req.bi_done_seen))) begin
        req.state = ST_MEMORY;
        req.due   = cycle + memory_latency();
      end
    end
    foreach (done[index]) retire(done[index]);
  endtask

  task automatic drive_reports();
    trk_sf_evict_valid <= 1'b0;
    if ((evict_reports.size() != 0) && (evict_report_due[0] <= cycle)) begin
      trk_req requester;
      trk_req eviction;
      requester = evict_reports.pop_front();
      void'(evict_report_due.pop_front());
      eviction = alloc_eviction(requester);
      if (eviction != null) begin
        if (trace) begin
          $display("[%0d] report eviction entry %0d of %h for entry %0d", cycle, entry_of(eviction
                   ), eviction.line, entry_of(requester));
        end
        trk_sf_evict_valid <= 1'b1;
        trk_sf_evict_entry <= TRK_IDX_W'(entry_of(eviction));
      end
    end
  endtask

  task automatic drive_lookup();
    trk_req chosen;
    trk_req ready_list[$];
    trk_req other_list[$];
    chosen = null;
    if (!chance(idle_rate)) begin
      foreach (alive[index]) begin
        trk_req req;
        req = alive[index];
        if (!presentable(req)) continue;
        if (req.op == OP_WRBACK) begin
          if (chosen == null) chosen = req;
          continue;
        end
        if (((req.op == OP_EVICT) ? sf_trk_wrback_ready : sf_trk_read_ready))
          ready_list.push_back(req);
        else other_list.push_back(req);
      end
      if (chosen == null) begin
        if (ready_list.size() != 0) chosen = ready_list[draw(ready_list.size())];
        else if (other_list.size() != 0) chosen = other_list[draw(other_list.size())];
      end
    end
    presented = chosen;
    trk_sf_lookup_valid <= chosen != null;
    if (chosen != null) begin
      trk_sf_lookup <= '{
          entry: TRK_IDX_W'(entry_of(chosen)),
          host: HOST_W'(chosen.host),
          op: chosen.op,
          dpa_line: DPA_LINE_W'(chosen.line)
      };
    end else begin
      trk_sf_lookup <= '0;
    end
  endtask

  task automatic drive_acks();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      ack_driven[host] = null;
      foreign_driven[host] = 1'b0;
      if (!ack_hold[host] || hport_sf_reset_active[host]) begin
        foreach (inbox[index]) begin
          if ((inbox[index].host == host) && (inbox[index].wait_req == null) &&
              (inbox[index].due <= cycle)) begin
            ack_driven[host] = inbox[index];
            inbox.delete(index);
            break;
          end
        end
      end
      if ((ack_driven[host] == null) && (NUM_PIPES > 1) && chance(foreign_rate)) begin
        int local_index;
        local_index = draw(16);
        foreach (model.live_sent[key]) begin
          if (model.live_sent[key].host == host) local_index = model.live_sent[key].tag & 15;
        end
        foreign_driven[host] = 1'b1;
        hport_sf_birsp_valid[host] <= 1'b1;
        hport_sf_birsp_tag[host]   <= TAG_W'({1'(PIPE ^ 1), 4'(local_index)});
      end else if (ack_driven[host] != null) begin
        hport_sf_birsp_valid[host] <= 1'b1;
        hport_sf_birsp_tag[host]   <= TAG_W'(ack_driven[host].tag);
      end else begin
        hport_sf_birsp_valid[host] <= 1'b0;
        hport_sf_birsp_tag[host]   <= '0;
      end
    end
  endtask

  task automatic drive_flush();
    if (flush_req && !flush_active) begin
      bit ready;
      ready = !read_in_flight() && (evict_live == 0) && (evict_pending == 0) &&
          (evict_reports.size() == 0);
      foreach (alive[index]) begin
        if ((alive[index].op == OP_EVICT) || (block_of(alive[index].line) == flush_req_block)) begin
          ready = 1'b0;
        end
      end
      foreach (alloc_queue[index]) begin
        if (block_of(alloc_queue[index].line) == flush_req_block) ready = 1'b0;
      end
      if (ready) begin
        flush_active = 1'b1;
        flush_block = flush_req_block;
        flush_done_seen = 1'b0;
        flush_sets.delete();
        foreach (model.filter[line]) begin
          if (block_of(line) == flush_block) flush_sets[set_of(line)] = 1'b1;
        end
        flush_groups.delete();
        model.flush_begin(flush_block, cycle + 1, flush_groups);
        block_reads_now = 1'b1;
      end
    end
    dcm_sf_flush_valid <= flush_active;
    dcm_sf_flush_block <= BLOCK_IDX_W'(flush_active ? flush_block : 0);
  endtask

  // Helpers for directed tests
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  task automatic wait_retired(trk_req req, input int limit = 20000);
    for (int step = 0; step < limit; step++) begin
      if (req.state == ST_DONE) return;
      tick();
    end
    fail($sformatf(
         "%s of host %0d for line %h not retired after %0d cycles",
         req.op.name(),
         req.host,
         req.line,
         limit
         ));
  endtask

  task automatic wait_outcome(trk_req req, input int count = 1, input int limit = 5000);
    for (int step = 0; step < limit; step++) begin
      if (req.outcomes.size() >= count) return;
      tick();
    end
    fail($sformatf(
         "%s of host %0d for line %h has no outcome after %0d cycles",
         req.op.name(),
         req.host,
         req.line,
         limit
         ));
  endtask

  task automatic wait_accepted(trk_req req, input int limit = 5000);
    for (int step = 0; step < limit; step++) begin
      if (req.first_accept >= 0) return;
      tick();
    end
    fail($sformatf("%s of line %h never accepted", req.op.name(), req.line));
  endtask

  task automatic wait_quiet(input int limit = 50000);
    for (int step = 0; step < limit; step++) begin
      if (idle()) return;
      tick();
    end
    fail($sformatf("not quiet after %0d cycles", limit));
    dump_state();
  endtask

  // Hosts that took a BIInv for a line within a window
  function automatic logic [MAX_HOSTS-1:0] bi_hosts(line_t line, longint from, longint upto);
    logic [MAX_HOSTS-1:0] hosts;
    hosts = '0;
    foreach (bi_log[index]) begin
      if ((bi_log[index].line == line) && (bi_log[index].cycle >= from) &&
          (bi_log[index].cycle <= upto))
        hosts[bi_log[index].host] = 1'b1;
    end
    return hosts;
  endfunction

  function automatic logic [MAX_HOSTS-1:0] host_bit(input int host);
    return MAX_HOSTS'(1) << host;
  endfunction

  function automatic bit contains(input int list[$], input int value);
    foreach (list[index]) if (list[index] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Check the first outcome of a request and the hosts its lookup back-invalidated
  task automatic expect_req(trk_req req, sf_outcome_e outcome, logic [MAX_HOSTS-1:0] hosts,
                            string label);
    logic [MAX_HOSTS-1:0] seen;
    wait_retired(req);
    if (req.outcomes.size() == 0) begin
      fail($sformatf("%s: no outcome", label));
      return;
    end
    if (req.outcomes[0] != outcome) begin
      fail($sformatf(
           "%s: %s by host %0d for line %h got %s, expected %s",
           label,
           req.op.name(),
           req.host,
           req.line,
           req.outcomes[0].name(),
           outcome.name()
           ));
    end
    seen = bi_hosts(req.line, req.first_accept, req.retire_cycle);
    if (seen != hosts) begin
      fail($sformatf("%s: BIInv went to hosts %b, expected %b", label, seen, hosts));
    end
    $display("[%0d] %s: %s by host %0d -> %s, BIInv %b", cycle, label, req.op.name(), req.host,
             req.outcomes[0].name(), seen);
  endtask

  task automatic take_line(int host, op_e op, line_t line, cache_e state = HOST_I);
    trk_req req;
    req = issue(host, op, line);
    wait_retired(req);
    if (state != HOST_I) set_cache(host, line, state);
  endtask

  task automatic flush_block_now(int block, input int hold_host = -1, input int hold_cycles = 0);
    longint start;
    $display("[%0d] flush of block %0d", cycle, block);
    flush_req_block = block;
    flush_req = 1'b1;
    traffic_paused = 1'b1;
    start = cycle;
    while (!flush_active) begin
      tick();
      if (cycle - start > FLUSH_BOUND) begin
        fail("flush could not start");
        dump_state();
        flush_req = 1'b0;
        traffic_paused = 1'b0;
        return;
      end
    end
    traffic_paused = 1'b0;
    if (hold_host >= 0) begin
      ack_hold[hold_host] = 1'b1;
      ticks(hold_cycles);
      if (flush_done_seen) begin
        fail($sformatf("flush done while host %0d still holds its BIAcks", hold_host));
      end
      ack_hold[hold_host] = 1'b0;
    end
    start = cycle;
    while (!flush_done_seen) begin
      tick();
      if (cycle - start > FLUSH_BOUND) begin
        fail($sformatf("flush of block %0d not done after %0d cycles", block, FLUSH_BOUND));
        dump_state();
        break;
      end
    end
    ticks(1 + draw(4));
    flush_active = 1'b0;
    flush_req = 1'b0;
    flush_sets.delete();
    flush_drop_cycle = cycle + 1;
    flushes_done++;
    ticks(3);
    $display("[%0d] flush of block %0d done (%0d table entries)", cycle, block,
             flush_groups.size());
  endtask

  // Port reset from a request held until the pass is done, or from a one-cycle request
  task automatic port_reset(int host, input int hold_cycles = 0, input bit pulse = 1'b0);
    longint start;
    string kind;
    kind = pulse ? "one-cycle request" : "request held through the pass";
    $display("[%0d] port reset of host %0d, %s", cycle, host, kind);
    busy_fell[host] = 1'b0;
    reset_req[host] = 1'b1;
    start = cycle;
    if (pulse) begin
      resets_pulsed++;
      tick();
      reset_req[host] = 1'b0;
    end
    while (!busy_fell[host]) begin
      tick();
      if (cycle - start > WALK_BOUND + FLUSH_BOUND) begin
        fail($sformatf("port reset of host %0d never finished", host));
        dump_state();
        break;
      end
    end
    if (!pulse) begin
      ticks(hold_cycles + 1 + draw(5));
      reset_req[host] = 1'b0;
    end
    wait_reset_end(host, start);
    ticks(3);
    $display("[%0d] port reset of host %0d done", cycle, host);
  endtask

  // Wait for reset active to fall
  task automatic wait_reset_end(int host, longint start);
    while (hport_sf_reset_active[host]) begin
      tick();
      if (cycle - start > WALK_BOUND + FLUSH_BOUND) begin
        fail($sformatf("reset active of host %0d never fell", host));
        break;
      end
    end
  endtask

  // Lines used by random traffic
  task automatic build_pool(int set_count, int per_set);
    int sets_used[$];
    pool.delete();
    for (int count = 0; count < set_count; count++) begin
      int set;
      do set = pick_set(); while ((SETS > set_count) && contains(sets_used, set));
      sets_used.push_back(set);
      for (int index = 0; index < per_set; index++) pool.push_back(fresh_line(set));
    end
  endtask

  // Reset the whole bench and the filter
  task automatic full_reset();
    bench_active = 1'b0;
    rst_n = 1'b0;
    ticks(4);
    clear_bench();
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    wait_init();
  endtask

  function automatic void clear_bench();
    model.clear();
    alive.delete();
    alloc_queue.delete();
    entry_req.delete();
    free_locals.delete();
    for (int local_index = 0; local_index < TRK_ENTRIES; local_index++) begin
      free_locals.push_back(local_index);
    end
    inflight.delete();
    presented = null;
    evict_reports.delete();
    evict_report_due.delete();
    evict_live = 0;
    evict_pending = 0;
    cache.delete();
    host_line_req.delete();
    inbox.delete();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      ack_driven[host] = null;
      foreign_driven[host] = 1'b0;
      host_reads[host] = 0;
      ack_hold[host] = 1'b0;
      host_quiet[host] = 1'b0;
      reset_req[host] = 1'b0;
      walk_opened[host] = 1'b0;
      walk_end_pending[host] = 1'b0;
      busy_fell[host] = 1'b0;
      walk_late[host] = 1'b0;
      pass_sets_seen[host] = 0;
      pass_first_grant[host] = -1;
      for (int set = 0; set < SETS; set++) pass_set_cycle[host][set] = -1;
    end
    reset_prev = '0;
    busy_prev = '0;
    flush_req = 1'b0;
    flush_active = 1'b0;
    flush_groups.delete();
    flush_sets.delete();
    flush_done_seen = 1'b0;
    walk_watch = 1'b0;
    walk_grants.delete();
    walk_reports.delete();
    evict_hold = 1'b0;
  endfunction

  task automatic wait_init();
    longint start;
    int waited;
    waited = 0;
    while (!sf_init_done) begin
      @(posedge clk);
      #1;
      waited++;
      if (sf_trk_result_valid || sf_trk_bi_done_valid || (sf_hport_bisnp_valid != 0) ||
          (sf_hport_busy != 0) || sf_dcm_flush_done)
        fail("filter output active before sf_init_done");
      if (waited > INIT_BOUND) begin
        fail($sformatf("sf_init_done not high %0d cycles after reset", INIT_BOUND));
        $display("FAIL: %s", test_name);
        $finish;
      end
    end
    $display("[%0d] sf_init_done after %0d cycles", cycle, waited);
    @(negedge clk);
    read_ready_seen = sf_trk_read_ready;
    wrback_ready_seen = sf_trk_wrback_ready;
    bench_active = 1'b1;
    last_progress = cycle;
    tick();
  endtask

  // Directed: hits, misses and the filter actions table
  task automatic run_hit_miss();
    line_t line_x;
    line_t line_y;
    int set;
    trk_req req;
    set = pick_set();
    line_x = fresh_line(set);
    line_y = fresh_line(set);
    $display("[%0d] hit_miss: line %h, set %0d", cycle, line_x, set);
    expect_req(issue(0, OP_RDS, line_x), SF_PROCEED, '0, "RdS miss");
    expect_req(issue(1, OP_RDS, line_x), SF_PROCEED, '0, "RdS hit with a sharer");
    expect_req(issue(2, OP_RDNC, line_x), SF_PROCEED, '0, "RdNC without owner");
    expect_req(issue(2, OP_RDE, line_x), SF_WAIT_BI, (host_bit(0) | host_bit(1)),
               "RdE with two sharers");
    expect_req(issue(0, OP_RDNC, line_x), SF_WAIT_BI, host_bit(2), "RdNC with an owner");
    expect_req(issue(1, OP_RDS, line_x), SF_WAIT_BI, host_bit(2),
               "RdS with an owner that RdNC invalidated");
    expect_req(issue(1, OP_RDE, line_x), SF_PROCEED, '0, "RdE by the only sharer");
    set_cache(1, line_x, HOST_I);
    expect_req(issue(1, OP_RDS, line_x), SF_PROCEED, '0, "RdS by the recorded owner");
    expect_req(issue(3, OP_RDS, line_x), SF_PROCEED, '0, "RdS after the owned flag was cleared");
    expect_req(issue(1, OP_RDE, line_x), SF_WAIT_BI, host_bit(3),
               "RdE by a sharer leaves its own record");
    expect_req(issue(3, OP_RDNC, line_y), SF_PROCEED, '0, "RdNC miss");
    expect_req(issue(3, OP_RDNC, line_y), SF_PROCEED, '0, "RdNC miss leaves no record");
    expect_req(issue(0, OP_RDE, line_y), SF_PROCEED, '0, "RdE miss");
    expect_req(issue(2, OP_RDNC, line_y), SF_WAIT_BI, host_bit(0), "RdNC of an owned line");
    expect_req(issue(0, OP_RDE, line_y), SF_PROCEED, '0, "RdE by a recorded owner that dropped");
    expect_req(issue(2, OP_RDS, line_y), SF_WAIT_BI, host_bit(0), "RdS of an owned line");
    expect_req(issue(0, OP_RDS, line_y), SF_PROCEED, '0, "RdS by a second sharer");
    expect_req(issue(3, OP_RDE, line_y), SF_WAIT_BI, (host_bit(0) | host_bit(2)),
               "RdE invalidates every other holder");
    wait_quiet();
  endtask

  // Directed: evictions, two at once, and a third that finds no slot
  task automatic run_evict();
    line_t lines[$];
    logic [MAX_HOSTS-1:0] holders[line_t];
    int set;
    trk_req requester;
    trk_req first;
    trk_req second;
    trk_req third;
    trk_req uncached;
    line_t victim;
    set = pick_set();
    $display("[%0d] evict: set %0d", cycle, set);
    for (int index = 0; index < WAYS + 4; index++) lines.push_back(fresh_line(set));
    for (int index = 0; index < WAYS; index++) begin
      int host;
      host = index % NUM_HOSTS;
      take_line(host, (index % 2) ? OP_RDE : OP_RDS, lines[index]);
      holders[lines[index]] = host_bit(host);
    end
    take_line(1 % NUM_HOSTS, OP_RDS, lines[0]);
    holders[lines[0]] |= host_bit(1 % NUM_HOSTS);

    // One eviction
    requester = issue(2 % NUM_HOSTS, OP_RDS, lines[WAYS]);
    wait_retired(requester);
    if ((requester.outcomes.size() != 1) || (requester.outcomes[0] != SF_EVICT)) begin
      fail($sformatf("miss in a full set: outcomes %p, expected one SF_EVICT", requester.outcomes));
    end else begin
      victim = requester.victim;
      if (!holders.exists(victim)) begin
        fail($sformatf("victim %h is not a line of the set", victim));
      end else begin
        wait_quiet();
        if (bi_hosts(victim, requester.first_accept, cycle) != holders[victim]) begin
          fail($sformatf(
               "eviction of %h sent BIInv to %b, holders %b",
               victim,
               bi_hosts(
                   victim, requester.first_accept, cycle
               ),
               holders[victim]
               ));
        end
        $display("[%0d] evict: victim %h, holders %b", cycle, victim, holders[victim]);
        holders.delete(victim);
      end
    end
    wait_quiet();
    expect_req(issue(3 % NUM_HOSTS, OP_RDE, lines[WAYS]), SF_WAIT_BI,
               ((3 % NUM_HOSTS) == (2 % NUM_HOSTS)) ? '0 : host_bit(2 % NUM_HOSTS),
               "RdE finds the requester written by the eviction");
    wait_quiet();

    // Two evictions held, a third miss finds no slot
    evict_hold = 1'b1;
    first = issue(0, OP_RDS, lines[WAYS+1]);
    second = issue(1 % NUM_HOSTS, OP_RDE, lines[WAYS+2]);
    wait_outcome(first);
    wait_outcome(second);
    third = issue(0, OP_RDE, lines[WAYS+3]);
    wait_outcome(third);
    uncached = issue(1 % NUM_HOSTS, OP_RDNC, fresh_line(set));
    wait_outcome(uncached);
    if ((first.outcomes[0] != SF_EVICT) || (second.outcomes[0] != SF_EVICT)) begin
      fail($sformatf(
           "two misses in a full set: %s and %s, expected SF_EVICT twice",
           first.outcomes[0].name(),
           second.outcomes[0].name()
           ));
    end else if (first.victim == second.victim) begin
      fail($sformatf("victim %h marked twice", first.victim));
    end
    if (third.outcomes[0] != SF_RETRY) begin
      fail($sformatf(
           "miss with %0d evictions live: %s, expected SF_RETRY",
           EVICT_RESERVE,
           third.outcomes[0].name()
           ));
    end
    if (uncached.outcomes[0] != SF_PROCEED) begin
      fail($sformatf("RdNC miss in a full set: %s, expected SF_PROCEED", uncached.outcomes[0].name()
           ));
    end
    ticks(20);
    evict_hold = 1'b0;
    wait_retired(third);
    if (third.outcomes[third.outcomes.size()-1] != SF_EVICT) begin
      fail($sformatf(
           "retried miss ended with %s, expected SF_EVICT",
           third.outcomes[third.outcomes.size()-1].name()
           ));
    end
    $display("[%0d] evict: victims %h %h, retried miss outcomes %p", cycle, first.victim,
             second.victim, third.outcomes);
    wait_quiet();

    // Two executed evictions still wait for their BIAcks, so a third miss finds no slot
    for (int host = 0; host < NUM_HOSTS; host++) ack_hold[host] = 1'b1;
    first  = issue(0, OP_RDS, fresh_line(set));
    second = issue(1 % NUM_HOSTS, OP_RDS, fresh_line(set));
    wait_outcome(first);
    wait_outcome(second);
    while ((first.state == ST_WAKE) || (second.state == ST_WAKE)) tick();
    ticks(10);
    if (evict_live != EVICT_RESERVE) begin
      fail($sformatf(
           "%0d evictions live before the third miss, expected %0d", evict_live, EVICT_RESERVE));
    end
    third = issue(0, OP_RDE, fresh_line(set));
    wait_outcome(third);
    if (third.outcomes[0] != SF_RETRY) begin
      fail($sformatf(
           "miss while %0d executed evictions wait for BIAcks: %s, expected SF_RETRY",
           EVICT_RESERVE,
           third.outcomes[0].name()
           ));
    end
    $display("[%0d] evict: miss with two evictions waiting for BIAcks -> %s", cycle,
             third.outcomes[0].name());
    ticks(20);
    for (int host = 0; host < NUM_HOSTS; host++) ack_hold[host] = 1'b0;
    wait_quiet();
  endtask

  // Directed: the victim's hash equals the requester's
  task automatic run_evict_same_hash();
    line_t lines[$];
    int set;
    int hash;
    set  = pick_set();
    hash = draw(1 << LINE_HASH_W);
    $display("[%0d] evict_same_hash: set %0d, hash %03h", cycle, set, hash);
    for (int index = 0; index < WAYS + 4; index++) begin
      line_t line;
      int tries;
      tries = 0;
      do begin
        line = make_line_hash(set, hash);
        tries++;
      end while (used_lines.exists(
          line
      ) && (tries < 1000));
      if (tries >= 1000) begin
        fail("testbench: too few lines with one set and hash");
        return;
      end
      used_lines[line] = 1'b1;
      lines.push_back(line);
    end
    for (int index = 0; index < WAYS; index++) begin
      take_line(index % NUM_HOSTS, (index % 3 == 0) ? OP_RDE : OP_RDS, lines[index],
                (index % 3 == 0) ? HOST_M : HOST_I);
    end
    for (int round = 0; round < 4; round++) begin
      trk_req requester;
      trk_req younger;
      line_t  target;
      requester = issue(round % NUM_HOSTS, (round % 2) ? OP_RDE : OP_RDS, lines[WAYS+round]);
      target = lines[draw(WAYS)];
      younger = issue((round + 1) % NUM_HOSTS, OP_RDE, target);
      wait_retired(requester);
      wait_retired(younger);
      if (requester.outcomes[0] != SF_EVICT) begin
        fail($sformatf("round %0d: miss in a full set got %s", round, requester.outcomes[0].name()
             ));
      end else if (hash_of(requester.victim) != hash) begin
        fail($sformatf("round %0d: victim %h has another hash", round, requester.victim));
      end
      $display("[%0d] evict_same_hash: round %0d victim %h, younger RdE of %h outcomes %p", cycle,
               round, requester.victim, target, younger.outcomes);
      wait_quiet();
    end
  endtask

  // Directed: WrBack into a marked way, and a read that finds its line marked
  task automatic run_marked_way();
    line_t lines[$];
    int owner_of_line[line_t];
    int set;
    trk_req requester;
    trk_req wrback;
    trk_req second;
    trk_req eviction;
    line_t victim;
    set = pick_set();
    $display("[%0d] marked_way: set %0d", cycle, set);
    for (int index = 0; index < WAYS; index++) begin
      lines.push_back(fresh_line(set));
      take_line(index % NUM_HOSTS, OP_RDE, lines[index], HOST_M);
      owner_of_line[lines[index]] = index % NUM_HOSTS;
    end

    // The owner writes back the marked victim before its eviction runs
    evict_hold = 1'b1;
    requester  = issue(0, OP_RDS, fresh_line(set));
    wait_outcome(requester);
    if (requester.outcomes[0] != SF_EVICT) begin
      fail($sformatf("miss in a full set got %s", requester.outcomes[0].name()));
      evict_hold = 1'b0;
      wait_quiet();
      return;
    end
    victim = requester.victim;
    wrback = issue(owner_of_line[victim], OP_WRBACK, victim);
    expect_req(wrback, SF_PROCEED, '0, "WrBack of a marked victim by its owner");
    second = issue(1 % NUM_HOSTS, OP_RDE, fresh_line(set));
    wait_outcome(second);
    if (second.outcomes[0] != SF_EVICT) begin
      fail($sformatf(
           "miss with a marked, emptied way: %s, expected SF_EVICT", second.outcomes[0].name()));
    end else if (second.victim == victim) begin
      fail($sformatf("victim %h marked twice", victim));
    end
    ticks(10);
    evict_hold = 1'b0;
    wait_retired(requester);
    wait_retired(second);
    wait_quiet();
    if (bi_hosts(victim, requester.first_accept, cycle) != '0) begin
      fail($sformatf(
           "eviction of the emptied way %h sent BIInv to %b",
           victim,
           bi_hosts(
               victim, requester.first_accept, cycle
           )
           ));
    end

    // A read of the victim races the marking miss; residents go oldest first
    report_delay_min = 1;
    report_delay_max = 1;
    for (int round = 0; (round < 48) && (marked_retries_seen == 0); round++) begin
      line_t  residents[$];
      trk_req readers  [$];
      foreach (model.filter[line]) if (set_of(line) == set) residents.push_back(line);
      residents.sort() with (model.inserted.exists(item) ? model.inserted[item] : 0);
      requester = issue(round % NUM_HOSTS, OP_RDS, fresh_line(set));
      foreach (residents[index]) begin
        trk_req reader;
        reader = issue((round + 1) % NUM_HOSTS, OP_RDNC, residents[index]);
        reader.hold = 1'b1;
        readers.push_back(reader);
      end
      wait_accepted(requester);
      foreach (readers[index]) begin
        readers[index].hold = 1'b0;
        if (index < 2) ticks(2);
      end
      wait_quiet();
      foreach (readers[index]) begin
        if (readers[index].outcomes[0] == SF_RETRY) begin
          marked_retries_seen++;
          if (readers[index].line != requester.victim) begin
            fail($sformatf(
                 "RdNC of %h got SF_RETRY, but the victim was %h",
                 readers[index].line,
                 requester.victim
                 ));
          end
          if (readers[index].outcomes[readers[index].outcomes.size()-1] != SF_PROCEED) begin
            fail($sformatf(
                 "RdNC of the evicted line %h ended with %s",
                 readers[index].line,
                 readers[index].outcomes[readers[index].outcomes.size()-1].name()
                 ));
          end
          $display("[%0d] marked_way: RdNC of victim %h found it marked in round %0d", cycle,
                   readers[index].line, round);
        end
      end
      if (trace) begin
        $display("[%0d] marked_way: round %0d victim %h, first readers %h %h", cycle, round,
                 requester.victim, readers[0].line, readers[1].line);
      end
    end
    report_delay_min = 0;
    report_delay_max = 1;
    if (marked_retries_seen == 0) fail("no read found its line marked in 48 rounds");
  endtask

  // Directed: WrBack crossing BIInv, legal through the filter or the table
  task automatic run_wrback();
    int set;
    line_t line;
    trk_req reader;
    set  = pick_set();

    // RdE crossing: the table names the earlier owner, the filter keeps the new owner
    line = fresh_line(set);
    $display("[%0d] wrback: RdE crossing on %h", cycle, line);
    take_line(0, OP_RDE, line, HOST_M);
    reader = issue(1, OP_RDE, line);
    expect_req(reader, SF_WAIT_BI, host_bit(0), "RdE of a modified line");
    check_forced_wrback(0, line, reader.first_accept);
    expect_req(issue(2 % NUM_HOSTS, OP_RDS, line), SF_WAIT_BI, host_bit(1),
               "RdS after a table WrBack still finds the new owner");

    // RdNC crossing: the filter still names the owner
    line = fresh_line(set);
    $display("[%0d] wrback: RdNC crossing on %h", cycle, line);
    take_line(0, OP_RDE, line, HOST_M);
    reader = issue(1, OP_RDNC, line);
    expect_req(reader, SF_WAIT_BI, host_bit(0), "RdNC of a modified line");
    check_forced_wrback(0, line, reader.first_accept);
    expect_req(issue(2 % NUM_HOSTS, OP_RDS, line), SF_PROCEED, '0,
               "RdS after the owner was removed by its WrBack");

    // RdS crossing
    line = fresh_line(set);
    $display("[%0d] wrback: RdS crossing on %h", cycle, line);
    take_line(0, OP_RDE, line, HOST_M);
    reader = issue(1, OP_RDS, line);
    expect_req(reader, SF_WAIT_BI, host_bit(0), "RdS of a modified line");
    check_forced_wrback(0, line, reader.first_accept);
    expect_req(issue(0, OP_RDE, line), SF_WAIT_BI, host_bit(1),
               "RdE after a table WrBack invalidates the RdS requester only");

    // WrBack allocated ahead of a read of its line
    line = fresh_line(set);
    $display("[%0d] wrback: WrBack ahead of RdE on %h", cycle, line);
    take_line(0, OP_RDE, line, HOST_M);
    begin
      trk_req wrback;
      wrback = issue(0, OP_WRBACK, line);
      reader = issue(1, OP_RDE, line);
      expect_req(wrback, SF_PROCEED, '0, "WrBack of the owner");
      expect_req(reader, SF_PROCEED, '0, "RdE after the owner wrote back");
    end

    // Read allocated ahead of a voluntary WrBack: either order at the filter is legal
    line = fresh_line(set);
    take_line(0, OP_RDE, line, HOST_M);
    begin
      trk_req wrback;
      reader = issue(1, OP_RDE, line);
      wrback = issue(0, OP_WRBACK, line);
      wait_retired(reader);
      wait_retired(wrback);
      if (wrback.outcomes[0] != SF_PROCEED) begin
        fail($sformatf("WrBack racing an RdE of its line got %s", wrback.outcomes[0].name()));
      end
      $display("[%0d] wrback: RdE racing a WrBack -> %s, WrBack -> %s", cycle,
               reader.outcomes[0].name(), wrback.outcomes[0].name());
    end

    // Eviction of a modified victim: the WrBack passes through the table
    begin
      line_t lines[$];
      trk_req requester;
      int set2;
      set2 = pick_set();
      for (int index = 0; index < WAYS; index++) begin
        lines.push_back(fresh_line(set2));
        take_line(index % NUM_HOSTS, OP_RDE, lines[index], HOST_M);
      end
      requester = issue(0, OP_RDS, fresh_line(set2));
      wait_retired(requester);
      wait_quiet();
      if (requester.outcomes[0] != SF_EVICT) begin
        fail($sformatf("miss in a full set got %s", requester.outcomes[0].name()));
      end else begin
        int owner;
        owner = -1;
        foreach (lines[index]) if (lines[index] == requester.victim) owner = index % NUM_HOSTS;
        check_forced_wrback(owner, requester.victim, requester.first_accept);
      end
    end
    wait_quiet();
  endtask

  // The last WrBack a host sent for a line passed the filter
  task automatic check_forced_wrback(int host, line_t line, longint since);
    trk_req found;
    wait_quiet();
    found = null;
    foreach (forced_log[index]) begin
      if ((forced_log[index].host == host) && (forced_log[index].line == line) &&
          (forced_log[index].alloc_cycle >= since))
        found = forced_log[index];
    end
    if (found == null) begin
      fail($sformatf("host %0d sent no WrBack of line %h after its BIInv", host, line));
      return;
    end
    if ((found.outcomes.size() == 0) || (found.outcomes[0] != SF_PROCEED)) begin
      fail($sformatf(
           "WrBack of host %0d for line %h crossing its BIInv got %p", host, line, found.outcomes));
    end else begin
      $display("[%0d] WrBack of host %0d for %h crossing its BIInv -> SF_PROCEED", cycle, host,
               line);
    end
  endtask

  // Directed: WrBacks that neither the filter nor the table allows
  task automatic run_wrback_illegal();
    int set;
    line_t line;
    line_t other;
    trk_req reader;
    set  = pick_set();

    line = fresh_line(set);
    take_line(0, OP_RDS, line);
    expect_req(issue_raw(0, OP_WRBACK, line), SF_REFUSE, '0, "WrBack by a sharer");
    expect_req(issue(1, OP_RDE, line), SF_WAIT_BI, host_bit(0), "refused WrBack left the sharer");

    line = fresh_line(set);
    expect_req(issue_raw(1, OP_WRBACK, line), SF_REFUSE, '0, "WrBack of a line nobody holds");
    expect_req(issue(0, OP_RDS, line), SF_PROCEED, '0, "refused WrBack left no record");

    line = fresh_line(set);
    take_line(0, OP_RDE, line);
    expect_req(issue(1, OP_RDE, line), SF_WAIT_BI, host_bit(0), "RdE of an exclusive line");
    wait_quiet();
    expect_req(issue_raw(0, OP_WRBACK, line), SF_REFUSE, '0,
               "WrBack of the earlier owner after its entry was released");
    expect_req(issue(2 % NUM_HOSTS, OP_RDS, line), SF_WAIT_BI, host_bit(1),
               "refused WrBack left the owner");

    if (NUM_HOSTS > 2) begin
      line = fresh_line(set);
      take_line(0, OP_RDS, line);
      take_line(1, OP_RDS, line);
      ack_hold[0] = 1'b1;
      reader = issue(2, OP_RDE, line);
      ticks(60);
      expect_req(issue_raw(1, OP_WRBACK, line), SF_REFUSE, '0,
                 "WrBack by a sharer while the table holds the line");
      expect_req(issue_raw(3 % NUM_HOSTS, OP_WRBACK, line), SF_REFUSE, '0,
                 "WrBack by a stranger while the table holds the line");
      ack_hold[0] = 1'b0;
      expect_req(reader, SF_WAIT_BI, (host_bit(0) | host_bit(1)), "RdE of a shared line");
    end

    line  = fresh_line(set);
    other = fresh_line(set);
    take_line(0, OP_RDE, line);
    expect_req(issue_raw(0, OP_WRBACK, other), SF_REFUSE, '0,
               "WrBack of the owner of another line");
    ack_hold[0] = 1'b1;
    reader = issue(1, OP_RDE, line);
    ticks(60);
    expect_req(issue_raw(0, OP_WRBACK, other), SF_REFUSE, '0,
               "WrBack of the earlier owner for another line of the set");
    ack_hold[0] = 1'b0;
    wait_quiet();
  endtask

  // Directed: table full, reads held back and WrBacks passing
  task automatic run_table_full();
    line_t lines[$];
    trk_req readers[$];
    trk_req late;
    int low_cycles;
    $display("[%0d] table_full: %0d entries", cycle, BIT_ENTRIES);
    for (int index = 0; index < BIT_ENTRIES; index++) begin
      lines.push_back(fresh_line(pick_set()));
      take_line(0, OP_RDE, lines[index], HOST_M);
    end
    ack_hold[0] = 1'b1;
    foreach (lines[index]) readers.push_back(issue(1, OP_RDE, lines[index]));
    foreach (readers[index]) wait_outcome(readers[index]);
    late = issue(1, OP_RDS, fresh_line(pick_set()));
    low_cycles = 0;
    for (int step = 0; step < 200; step++) begin
      tick();
      if (held_entries() >= BIT_ENTRIES) begin
        low_cycles++;
        if (sf_trk_read_ready) fail("sf_trk_read_ready high with every table entry in use");
      end
    end
    if (low_cycles == 0) fail("table never full");
    if (late.first_accept >= 0) fail("read accepted with the table full");
    if (wrback_full_accepts == 0) fail("no WrBack reached the filter while the table was full");
    $display("[%0d] table_full: table full for %0d cycles, %0d WrBacks accepted meanwhile", cycle,
             low_cycles, wrback_full_accepts);
    ack_hold[0] = 1'b0;
    foreach (readers[index])
      expect_req(readers[index], SF_WAIT_BI, host_bit(0), "RdE behind a full table");
    wait_retired(late);
    wait_quiet();
  endtask

  // Directed: port reset removes a host only after its entries are gone
  task automatic run_port_reset();
    int set;
    int set2;
    line_t owned;
    line_t shared;
    line_t stale;
    line_t alone[$];
    line_t other;
    line_t mine;
    trk_req wrback;
    trk_req reader;
    trk_req during_wrback;
    trk_req during_read;
    set = pick_set();
    do set2 = pick_set(); while (set2 == set);
    owned  = fresh_line(set);
    stale  = fresh_line(set);
    shared = fresh_line(set2);
    other  = fresh_line(set2);
    mine   = fresh_line(set2);
    $display("[%0d] port_reset: host 0, sets %0d and %0d", cycle, set, set2);
    take_line(0, OP_RDE, owned, HOST_M);
    take_line(0, OP_RDE, stale);
    set_cache(0, stale, HOST_I);
    take_line(0, OP_RDS, shared);
    take_line(1, OP_RDS, shared);
    take_line(1, OP_RDE, other);
    take_line(1, OP_RDE, mine, HOST_M);
    for (int index = 0; index < WAYS - 2; index++) begin
      alone.push_back(fresh_line(set));
      take_line(0, OP_RDS, alone[index]);
    end

    // Host 0 keeps entries: a WrBack held at the port and a read behind a held BIAck
    wrback = issue(0, OP_WRBACK, owned);
    wrback.hold = 1'b1;
    ack_hold[1] = 1'b1;
    reader = issue(0, OP_RDS, other);
    ticks(40);
    busy_fell[0] = 1'b0;
    reset_req[0] = 1'b1;
    ticks(80);
    if (!sf_hport_busy[0]) fail("sf_hport_busy low while host 0 still has tracker entries");
    wrback.hold = 1'b0;
    expect_req(wrback, SF_PROCEED, '0, "WrBack of a host in reset, before its walk");
    ticks(40);
    if (!sf_hport_busy[0]) fail("sf_hport_busy low while host 0 still has tracker entries");
    ack_hold[1] = 1'b0;
    wait_retired(reader);

    // Other traffic while the walk runs
    while (!walk_opened[0]) tick();
    during_wrback = issue(1, OP_WRBACK, mine);
    during_read   = issue(1, OP_RDE, shared);
    while (!busy_fell[0]) begin
      tick();
      if (cycle - walk_open_cycle[0] > WALK_BOUND + 100) begin
        fail("port-reset walk never finished");
        break;
      end
    end
    $display("[%0d] port_reset: walk done after %0d cycles", cycle, cycle - walk_open_cycle[0]);
    expect_req(during_wrback, SF_PROCEED, '0, "WrBack during the walk");
    wait_retired(during_read);
    ticks(5);
    reset_req[0] = 1'b0;
    ticks(5);

    // No later lookup may name host 0, and its ways are free again
    expect_req(issue(2 % NUM_HOSTS, OP_RDE, owned), SF_PROCEED, '0, "RdE of a line host 0 owned");
    expect_req(issue(2 % NUM_HOSTS, OP_RDE, stale), SF_PROCEED, '0, "RdE of a line host 0 dropped");
    expect_req(issue(0, OP_RDE, shared), SF_WAIT_BI, host_bit(1), "RdE of a line host 0 shared");
    expect_req(issue(1, OP_RDE, other), SF_PROCEED, '0,
               "RdE of a line host 0 read before its walk");
    foreach (alone[index]) begin
      expect_req(issue(1, OP_RDE, alone[index]), SF_PROCEED, '0, "RdE of a line only host 0 held");
    end
    wait_quiet();
  endtask

  // Directed: the shortest port reset the filter allows, on an idle host
  task automatic run_port_reset_pulse();
    int sets[$];
    line_t lines[$];
    line_t shared[$];
    longint start;
    int set_count;
    set_count = (SETS > 16) ? 4 : 3;
    for (int count = 0; count < set_count; count++) begin
      int set;
      line_t owned;
      line_t alone;
      line_t both;
      do set = pick_set(); while (contains(sets, set));
      sets.push_back(set);
      owned = fresh_line(set);
      alone = fresh_line(set);
      both  = fresh_line(set);
      take_line(0, OP_RDE, owned, HOST_M);
      take_line(0, OP_RDS, alone);
      take_line(0, OP_RDS, both);
      take_line(1, OP_RDS, both);
      lines.push_back(owned);
      lines.push_back(alone);
      shared.push_back(both);
    end
    wait_quiet();
    $display("[%0d] port_reset_pulse: host 0 holds %0d lines in sets %p", cycle,
             lines.size() + shared.size(), sets);

    // One-cycle request, with the host releasing the filter at once
    release_spread = 0;
    start = cycle;
    resets_pulsed++;
    reset_req[0] = 1'b1;
    tick();
    reset_req[0] = 1'b0;
    wait_reset_end(0, start);
    $display("[%0d] port_reset_pulse: reset active for %0d cycles, busy in its first cycle %b",
             cycle, cycle - reset_rise_cycle[0], busy_at_rise[0]);
    $display("[%0d] port_reset_pulse: pass of %0d sets from cycle %0d", cycle, pass_sets_seen[0],
             pass_first_grant[0]);
    if (!busy_at_rise[0]) fail("port_reset_pulse: sf_hport_busy[0] low in the first reset cycle");
    if (!busy_fell[0]) fail("port_reset_pulse: reset active fell before sf_hport_busy[0] did");
    if (pass_sets_seen[0] != SETS) begin
      fail($sformatf("port_reset_pulse: the pass of host 0 granted %0d of %0d sets",
                     pass_sets_seen[0], SETS));
    end
    ticks(2);

    // No line names host 0 any more
    foreach (lines[index]) begin
      expect_req(issue(1, OP_RDE, lines[index]), SF_PROCEED, '0,
                 "port_reset_pulse: RdE of a line only host 0 held");
    end
    foreach (shared[index]) begin
      expect_req(issue(1, OP_RDE, shared[index]), SF_PROCEED, '0,
                 "port_reset_pulse: RdE of a line host 0 shared");
    end
    foreach (lines[index]) begin
      if (model.names(0, lines[index])) begin
        fail($sformatf("port_reset_pulse: reference model still names host 0 for line %h",
                       lines[index]));
      end
    end
    wait_quiet();
  endtask

  // Directed: reads granted before a port reset reach the filter during it
  task automatic run_port_reset_late_busy();
    int set;
    int set2;
    line_t fresh;
    line_t hit;
    line_t held[$];
    trk_req late_fresh;
    trk_req late_hit;
    longint start;
    longint last_accept;
    set = pick_set();
    do set2 = pick_set(); while (set2 == set);
    fresh = fresh_line(set);
    hit   = fresh_line(set2);
    take_line(1, OP_RDS, hit);
    for (int index = 0; index < 3; index++) begin
      held.push_back(fresh_line(set));
      take_line(0, OP_RDS, held[index]);
    end
    wait_quiet();
    $display("[%0d] port_reset_late_busy: lines %h and %h, sets %0d and %0d", cycle, fresh, hit,
             set, set2);

    // Two reads the host port granted, held back from the filter port
    late_fresh = issue(0, OP_RDS, fresh);
    late_hit = issue(0, OP_RDS, hit);
    late_fresh.hold = 1'b1;
    late_hit.hold = 1'b1;
    ticks(3);

    // One-cycle request, reset active then ended by the model as early as it may
    release_spread = 0;
    start = cycle;
    resets_pulsed++;
    reset_req[0] = 1'b1;
    tick();
    reset_req[0] = 1'b0;
    for (int step = 0; step < 24; step++) begin
      tick();
      if (!hport_sf_reset_active[0]) begin
        fail("port_reset_late_busy: reset active fell while host 0 still had reads for the filter");
        break;
      end
    end
    late_fresh.hold = 1'b0;
    late_hit.hold = 1'b0;
    expect_req(late_fresh, SF_PROCEED, '0, "port_reset_late_busy: RdS miss presented in the reset");
    expect_req(late_hit, SF_PROCEED, '0, "port_reset_late_busy: RdS hit presented in the reset");
    wait_reset_end(0, start);
    last_accept = (late_fresh.first_accept > late_hit.first_accept) ? late_fresh.first_accept :
        late_hit.first_accept;
    $display("[%0d] port_reset_late_busy: reset from cycle %0d, reads accepted at %0d and %0d",
             cycle, reset_rise_cycle[0], late_fresh.first_accept, late_hit.first_accept);
    $display("[%0d] port_reset_late_busy: host released at %0d, pass from %0d", cycle,
             walk_open_cycle[0], pass_first_grant[0]);

    // The pass ran after the reads, then ended the reset
    if ((late_fresh.first_accept <= reset_rise_cycle[0]) ||
        (late_hit.first_accept <= reset_rise_cycle[0])) begin
      fail("port_reset_late_busy: a read reached the filter before the reset began");
    end
    if (pass_first_grant[0] < 0) begin
      fail("port_reset_late_busy: no reset pass carried host 0");
    end else if (pass_first_grant[0] <= last_accept) begin
      fail($sformatf("port_reset_late_busy: the pass started at cycle %0d, before the read at %0d",
                     pass_first_grant[0], last_accept));
    end
    if (!busy_fell[0] || (pass_sets_seen[0] != SETS)) begin
      fail($sformatf("port_reset_late_busy: reset ended after a pass of %0d of %0d sets",
                     pass_sets_seen[0], SETS));
    end
    ticks(2);

    // No line names host 0 any more
    expect_req(issue(1, OP_RDE, fresh), SF_PROCEED, '0,
               "port_reset_late_busy: RdE of the line host 0 read during its reset");
    expect_req(issue(1, OP_RDE, hit), SF_PROCEED, '0,
               "port_reset_late_busy: RdE of the line host 0 shared during its reset");
    foreach (held[index]) begin
      expect_req(issue(1, OP_RDE, held[index]), SF_PROCEED, '0,
                 "port_reset_late_busy: RdE of a line host 0 held before its reset");
    end
    wait_quiet();
  endtask

  // Directed: block flush with traffic on another block
  task automatic run_flush();
    int block;
    int other_block;
    line_t lines[$];
    block = WINDOW_BASE;
    other_block = WINDOW_BASE + 1;
    $display("[%0d] flush: block %0d, traffic on block %0d", cycle, block, other_block);
    for (int index = 0; index < 6; index++) begin
      int set;
      line_t line;
      set  = pick_set();
      line = fresh_line_in(set, block);
      lines.push_back(line);
      take_line(index % NUM_HOSTS, OP_RDS, line);
      take_line((index + 1) % NUM_HOSTS, (index % 2) ? OP_RDE : OP_RDS, line,
                (index % 2) ? HOST_M : HOST_I);
      pool.push_back(fresh_line_in(set, other_block));
      pool.push_back(fresh_line_in(set, other_block));
    end
    traffic_on = 1'b1;
    ticks(300);
    flush_block_now(block, 1 % NUM_HOSTS, 150);
    ticks(300);
    traffic_on = 1'b0;
    wait_quiet();
    foreach (lines[index]) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (cache_state(host, lines[index]) != HOST_I) begin
          fail($sformatf(
               "host %0d still holds line %h after its block was flushed", host, lines[index]));
        end
      end
      expect_req(issue(index % NUM_HOSTS, OP_RDE, lines[index]), SF_PROCEED, '0,
                 "RdE after the flush");
    end
    flush_block_now(WINDOW_BASE + 2);
    flush_block_now(block);
    wait_quiet();
  endtask

  // Check that a flush reported done only after its BIInv to a line's holder
  function automatic void expect_flushed_first(line_t line, int host, longint start, string label);
    longint sent;
    sent = -1;
    foreach (bi_log[index]) begin
      if ((bi_log[index].line == line) && (bi_log[index].host == host) &&
          (bi_log[index].cycle >= start) && (sent < 0))
        sent = bi_log[index].cycle;
    end
    if (sent < 0) begin
      fail($sformatf("%s: no BIInv to host %0d for line %h", label, host, line));
    end else if (sent >= flush_done_cycle) begin
      fail($sformatf(
           "%s: flush done at cycle %0d, BIInv for line %h only at cycle %0d",
           label,
           flush_done_cycle,
           line,
           sent
           ));
    end
  endfunction

  // Directed: flush done waits for the flush operations still in the set pipeline
  // Only the last set holds a line of the block, so the table is empty while its operation is
  // in the pipeline. The sweep then holds the BIAck of an early set for a growing number of
  // cycles, so that its table entry empties at each step of the last operation's pass.
  task automatic run_flush_drain();
    int block;
    int first_set;
    int last_set;
    int holder;
    int keeper;
    longint start;
    longint lag;
    line_t last_line;
    line_t early_line;
    block = WINDOW_BASE + 3;
    first_set = 0;
    while (!set_usable(first_set)) first_set++;
    last_set = SETS - 1;
    while (!set_usable(last_set)) last_set--;
    holder = 0;
    keeper = 1 % NUM_HOSTS;

    // Flush a block held only in the last set
    last_line = fresh_line_in(last_set, block);
    take_line(holder, OP_RDE, last_line, HOST_M);
    $display("[%0d] flush_drain: line %h of set %0d held by host %0d", cycle, last_line, last_set,
             holder);
    start = cycle;
    flush_block_now(block);
    expect_flushed_first(last_line, holder, start, "last set only");
    lag = -1;
    foreach (bi_log[index]) begin
      if ((bi_log[index].line == last_line) && (bi_log[index].cycle >= start) && (lag < 0))
        lag = bi_log[index].cycle - start;
    end
    if (lag < 0) begin
      fail("flush_drain: no BIInv for the last set, so the sweep has no reference");
      return;
    end
    $display("[%0d] flush_drain: BIInv for the last set %0d cycles after the flush request", cycle,
             lag);

    // Release an early set's BIAck around the last operation's pass
    for (int step = 0; step < 16; step++) begin
      int hold;
      early_line = fresh_line_in(first_set, block);
      last_line  = fresh_line_in(last_set, block);
      take_line(keeper, OP_RDE, early_line, HOST_M);
      take_line(holder, OP_RDE, last_line, HOST_M);
      hold = int'(lag) - 16 + step;
      if (hold < 1) hold = 1;
      $display("[%0d] flush_drain: step %0d, host %0d holds its BIAck for %0d cycles", cycle, step,
               keeper, hold);
      start = cycle;
      flush_block_now(block, keeper, hold);
      expect_flushed_first(early_line, keeper, start, $sformatf("step %0d, early set", step));
      expect_flushed_first(last_line, holder, start, $sformatf("step %0d, last set", step));
    end
    wait_quiet();
  endtask

  // Directed: two neighbouring sets that both need a second flush visit, with a lookup between
  // The lookup is held until the first set's revisit report has been seen and then takes the next
  // slot, so the second set's report arrives while the first set still waits for its revisit.
  task automatic run_flush_revisit();
    int starts[$];
    int saved_idle_rate;

    // Present the lookup in every cycle once it is released
    saved_idle_rate = idle_rate;
    idle_rate = 0;
    starts.push_back(1 + draw(SETS - 3));
    starts.push_back(SETS - 2);
    starts.push_back(0);
    foreach (starts[round]) begin
      int set;
      set = starts[round];
      while ((set < SETS - 1) && !(set_usable(set) && set_usable(set + 1))) set++;
      if (set >= SETS - 1) begin
        fail($sformatf("flush_revisit: no two neighbouring sets from set %0d", starts[round]));
        continue;
      end
      flush_revisit_round(round, set);
    end
    idle_rate = saved_idle_rate;
    wait_quiet();
  endtask

  task automatic flush_revisit_round(int round, int set);
    int block;
    int other_set;
    int requester;
    line_t lines[4];
    logic [MAX_HOSTS-1:0] holders[4];
    trk_req lookup;
    longint start;
    longint report_cycle;
    longint second_report;
    longint revisit_grant;
    block = WINDOW_BASE + 4 + round;

    // Fill two ways of the block in each set, two holders on the first line of each
    for (int index = 0; index < 4; index++) begin
      int host;
      host = index % NUM_HOSTS;
      lines[index] = fresh_line_in(set + index / 2, block);
      take_line(host, OP_RDS, lines[index]);
      holders[index] = host_bit(host);
      if (((index % 2) == 0) && (NUM_HOSTS > 1)) begin
        take_line((host + 1) % NUM_HOSTS, OP_RDS, lines[index]);
        holders[index] |= host_bit((host + 1) % NUM_HOSTS);
      end
    end

    // Hold a read of another block in a set away from the pair
    other_set = (set + SETS / 2) % SETS;
    while (!set_usable(other_set) || (other_set == set) || (other_set == set + 1)) begin
      other_set = (other_set + 1) % SETS;
    end
    lookup = issue(1 % NUM_HOSTS, OP_RDS, fresh_line_in(other_set, WINDOW_BASE + 16));
    lookup.hold = 1'b1;
    ticks(20);
    $display("[%0d] flush_revisit: round %0d, block %0d in sets %0d and %0d, lookup in set %0d",
             cycle, round, block, set, set + 1, other_set);

    // Flush, and release the read once the first set's report is seen
    walk_grants.delete();
    walk_reports.delete();
    walk_watch = 1'b1;
    start = cycle;
    report_cycle = -1;
    fork
      flush_block_now(block);
      begin
        for (int step = 0; (step < FLUSH_BOUND) && (report_cycle < 0); step++) begin
          tick();
          report_cycle = walk_event_cycle(walk_reports, set, start);
        end
        lookup.hold = 1'b0;
      end
    join
    walk_watch = 1'b0;
    wait_retired(lookup);

    // Check the slot order around the two reports
    if (report_cycle < 0) begin
      fail($sformatf("flush_revisit: no revisit report for set %0d", set));
    end else begin
      second_report = walk_event_cycle(walk_reports, set + 1, report_cycle);
      revisit_grant = walk_event_cycle(walk_grants, set, report_cycle);
      $display("[%0d] flush_revisit: reports at %0d and %0d, lookup at %0d, revisit at %0d",
               cycle, report_cycle, second_report, lookup.first_accept, revisit_grant);
      if (lookup.first_accept != report_cycle + 1) begin
        fail($sformatf("flush_revisit: lookup accepted at cycle %0d, not after the report at %0d",
                       lookup.first_accept, report_cycle));
      end
      if (second_report != report_cycle + 2) begin
        fail($sformatf("flush_revisit: report for set %0d at cycle %0d, expected %0d", set + 1,
                       second_report, report_cycle + 2));
      end
      if ((revisit_grant < 0) || (revisit_grant > flush_done_cycle)) begin
        fail($sformatf("flush_revisit: set %0d not visited again before the flush was done", set));
      end
    end

    // Every holder took its BIInv before the flush was done
    // The reference model checks the BIAcks when the flush reports done.
    foreach (lines[index]) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (holders[index][host]) begin
          expect_flushed_first(lines[index], host, start, $sformatf("round %0d, line %0d", round,
                                                                    index));
        end
      end
    end

    // No host keeps a line, and the filter keeps no way of the block
    foreach (lines[index]) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (cache_state(host, lines[index]) != HOST_I) begin
          fail($sformatf("flush_revisit: host %0d still holds line %h of set %0d after the flush",
                         host, lines[index], set_of(lines[index])));
        end
      end
    end
    foreach (lines[index]) begin
      requester = (index + 1) % NUM_HOSTS;
      expect_req(issue(requester, OP_RDE, lines[index]), SF_PROCEED, '0, $sformatf(
                 "round %0d, RdE of line %0d after the flush", round, index));
    end
  endtask

  // Directed: a reset clears a full filter
  task automatic run_reinit();
    int sets_used[$];
    line_t lines[$];
    for (int count = 0; count < 2; count++) begin
      int set;
      do set = pick_set(); while (contains(sets_used, set));
      sets_used.push_back(set);
      for (int index = 0; index < WAYS; index++) begin
        line_t line;
        line = fresh_line(set);
        lines.push_back(line);
        take_line(index % NUM_HOSTS, OP_RDE, line);
      end
    end
    wait_quiet();
    $display("[%0d] reinit: reset with %0d records", cycle, lines.size());
    full_reset();
    foreach (lines[index]) begin
      expect_req(issue((index + 1) % NUM_HOSTS, OP_RDS, lines[index]), SF_PROCEED, '0,
                 "RdS after reset");
    end
    wait_quiet();
  endtask

  // Random traffic over a few sets
  task automatic run_random(int requests, int set_count, int per_set, int resets, int flushes);
    int reset_every;
    int flush_every;
    int next_reset;
    int next_flush;
    build_pool(set_count, per_set);
    $display("[%0d] random: %0d requests over %0d lines in %0d sets", cycle, requests, pool.size(),
             set_count);
    reset_every = (resets > 0) ? requests / (resets + 1) : requests + 1;
    flush_every = (flushes > 0) ? requests / (flushes + 1) : requests + 1;
    next_reset  = reset_every;
    next_flush  = flush_every;
    traffic_on  = 1'b1;
    while (requests_issued < requests) begin
      tick();
      if ((resets > 0) && (requests_issued >= next_reset) && (NUM_HOSTS > 1)) begin
        next_reset += reset_every;
        port_reset(draw(NUM_HOSTS), draw(50), chance(50));
      end
      if ((flushes > 0) && (requests_issued >= next_flush)) begin
        next_flush += flush_every;
        flush_block_now(WINDOW_BASE + draw(WINDOW_BLOCKS));
      end
      if ((cycle % 5000) == 0) begin
        $display("[%0d] random: %0d requests, %0d entries live, outcomes %p", cycle,
                 requests_issued, alive.size(), model.count_outcome);
      end
    end
    traffic_on = 1'b0;
    wait_quiet();
  endtask

  // Flush every block and check nothing is left
  task automatic final_checks();
    bit blocks[int];
    wait_quiet();
    foreach (used_lines[line]) blocks[block_of(line)] = 1'b1;
    foreach (blocks[block]) flush_block_now(block);
    wait_quiet();
    foreach (cache[key]) begin
      fail($sformatf(
           "host %0d still holds line %h after every block was flushed",
           int'(key & 15),
           line_t'(key) >> 4
           ));
    end
    if (model.filter.size() != 0) begin
      fail($sformatf(
           "reference model keeps %0d records after every block was flushed", model.filter.size()));
    end
    if ((model.expected.size() != 0) || (model.unmatched.size() != 0) ||
        (model.live_sent.size() != 0)) begin
      fail($sformatf(
           "%0d BIInvs never sent, %0d unexplained, %0d unanswered",
           model.expected.size(),
           model.unmatched.size(),
           model.live_sent.size()
           ));
    end
    if ((evict_live != 0) || (evict_pending != 0)) fail("evictions left live");
    if (free_locals.size() != TRK_ENTRIES) fail("tracker entries left allocated");
    ticks(20);
    if (!sf_trk_read_ready || !sf_trk_wrback_ready) fail("filter not ready when idle");
    if (sf_hport_busy != '0) fail("sf_hport_busy high when idle");
    drain_model_errors();
  endtask

  initial begin
    int requests;
    int set_count;
    int per_set;
    int resets;
    int flushes;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", requests)) requests = 3000;
    if (!$value$plusargs("sets=%d", set_count)) set_count = 3;
    if (!$value$plusargs("per_set=%d", per_set)) per_set = 12;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = 0;
    if (!$value$plusargs("rate=%d", traffic_rate)) traffic_rate = 10;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    ack_max = 12;
    release_spread = 8;
    take_rate = 70;
    idle_rate = 10;
    foreign_rate = 20;
    long_memory_rate = 8;
    report_delay_min = 0;
    report_delay_max = 1;
    errors = 0;
    printed_errors = 0;
    cycle = 0;
    next_id = 0;
    evict_retired = 0;
    requests_issued = 0;
    wrback_full_accepts = 0;
    marked_retries_seen = 0;
    walks_done = 0;
    resets_started = 0;
    resets_held = 0;
    resets_pulsed = 0;
    flushes_done = 0;
    flush_drop_cycle = 0;
    traffic_on = 1'b0;
    bench_active = 1'b0;
    model = new(NUM_HOSTS, SETS, WAYS, EVICT_RESERVE, BLOCK_SHIFT);
    build_ranges();
    clear_bench();
    $display(
        "%s: pipe %0d of %0d, %0d hosts, %0d sets, %0d table entries, block shift %0d, seed %0d",
        test_name, PIPE, NUM_PIPES, NUM_HOSTS, SETS, BIT_ENTRIES, BLOCK_SHIFT, seed);

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    case (test_name)
      "hit_miss": run_hit_miss();
      "evict": run_evict();
      "evict_same_hash": run_evict_same_hash();
      "marked_way": run_marked_way();
      "wrback": run_wrback();
      "wrback_illegal": run_wrback_illegal();
      "table_full": run_table_full();
      "port_reset": run_port_reset();
      "port_reset_pulse": run_port_reset_pulse();
      "port_reset_late_busy": run_port_reset_late_busy();
      "flush": run_flush();
      "flush_drain": run_flush_drain();
      "flush_revisit": run_flush_revisit();
      "reinit": run_reinit();
      "random": run_random(requests, set_count, per_set, resets, flushes);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();

    $display("[%0d] outcomes %p, evictions with holders %0d, empty %0d", cycle,
             model.count_outcome, model.count_evict_with_holders, model.count_evict_empty);
    $display("[%0d] WrBacks through the filter %0d, through the table %0d, refused %0d", cycle,
             model.count_filter_wrback, model.count_table_wrback, model.count_refused);
    $display("[%0d] retries for a marked line %0d, for no slot %0d, walks %0d, flushes %0d", cycle,
             model.count_marked_retry, model.count_slot_retry, walks_done, flushes_done);
    $display("[%0d] port resets %0d, %0d with requests still to reach the filter, %0d one-cycle",
             cycle, resets_started, resets_held, resets_pulsed);
    foreach (error_kinds[kind]) begin
      if (error_kinds[kind] > KIND_REPORTS) begin
        $display("[%0d] %0d errors of kind:%s", cycle, error_kinds[kind], kind);
      end
    end
    if (errors == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s with %0d errors", test_name, errors);
    $finish;
  end

  // Stop a run that never finishes
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2000000;
    repeat (limit) @(posedge clk);
    $display("FAIL: %s cycle limit of %0d reached", test_name, limit);
    $finish;
  end

endmodule
