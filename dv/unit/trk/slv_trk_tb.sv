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

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Tracker ports
  logic dec_trk_valid;
  trk_req_t dec_trk_req;
  logic dbuf_trk_slot_valid;
  logic [SLOT_IDX_W-1:0] dbuf_trk_slot;
  logic trk_dbuf_alloc_valid;
  slot_alloc_t trk_dbuf_alloc;
  logic trk_dbuf_release_valid;
  logic [SLOT_IDX_W-1:0] trk_dbuf_release_slot;
  logic trk_hport_move_valid;
  rwd_move_t trk_hport_move;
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
      .dbuf_trk_slot_valid     (dbuf_trk_slot_valid),
      .dbuf_trk_slot           (dbuf_trk_slot),
      .trk_dbuf_alloc_valid    (trk_dbuf_alloc_valid),
      .trk_dbuf_alloc          (trk_dbuf_alloc),
      .trk_dbuf_release_valid  (trk_dbuf_release_valid),
      .trk_dbuf_release_slot   (trk_dbuf_release_slot),
      .trk_hport_move_valid    (trk_hport_move_valid),
      .trk_hport_move          (trk_hport_move),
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
      .trk_ras_error           (trk_ras_error)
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
    logic [RWD_BUF_W-1:0] rwd_buf;
    int send_cycle;
    bit hold_memory;
  } stimulus_t;

  typedef struct {
    stimulus_t stim;
    bit ok;
    bit write;
    bit wrback;
    int unsigned slot;
    longint alloc_cycle;
    bit presented;
    longint present_cycle;
    bit issued;
    longint issue_cycle;
    int unsigned entry;
    bit woken;
    longint woken_cycle;
    bit done_error;
    bit moved;
    bit released;
    bit ndr_taken;
    longint ndr_cycle;
    bit error_recorded;
    bit completed;
    bit hold_memory;
    longint release_cycle;
  } record_t;

  typedef struct {
    int id;
    longint due_cycle;
  } memory_item_t;

  record_t records[$];
  stimulus_t stimulus_queue[$];
  memory_item_t memory_pending[NUM_MPORTS][$];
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
  bit traffic_done;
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
    stim.rwd_buf = RWD_BUF_W'(draw(4));
    stim.send_cycle = -1;
    stim.hold_memory = 1'b0;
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
    return make_stimulus(draw(NUM_HOSTS), op, status, 1'(draw(2)), draw(LINE_COUNT));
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

      // Allocation
      if (trk_dbuf_alloc_valid != dec_trk_valid) begin
        fail("slot allocation does not follow the request");
      end
      if (dec_trk_valid) begin
        id = records.size();
        record.stim = stimulus_queue.pop_front();
        record.ok = (record.stim.status == STATUS_OK);
        record.write = (record.stim.op == OP_WRNC) || (record.stim.op == OP_WRBACK);
        record.wrback = (record.stim.op == OP_WRBACK) && record.stim.coherent;
        record.slot = dbuf_trk_slot;
        record.alloc_cycle = cycle;
        record.presented = 1'b0;
        record.issued = 1'b0;
        record.woken = !record.ok;
        record.woken_cycle = cycle;
        record.done_error = 1'b0;
        record.moved = 1'b0;
        record.released = 1'b0;
        record.ndr_taken = 1'b0;
        record.error_recorded = 1'b0;
        record.completed = 1'b0;
        record.hold_memory = record.stim.hold_memory;
        record.release_cycle = 0;
        records.push_back(record);
        if ((trk_dbuf_alloc.slot != dbuf_trk_slot) ||
            (trk_dbuf_alloc.host != HOST_W'(record.stim.host)) ||
            (trk_dbuf_alloc.tag != TAG_W'(record.stim.tag)) ||
            (trk_dbuf_alloc.read != (record.ok && !record.write))) begin
          fail($sformatf("slot record of request %0d is wrong", id));
        end
        slot_owner[dbuf_trk_slot] = id;
        entries_in_use++;
        live_by_host[record.stim.host]++;
        live_by_generation[record.stim.generation]++;
        allocated_by_host[record.stim.host]++;
      end

      // Slot release of refused requests
      if (trk_dbuf_release_valid) begin
        id = record_of_slot(trk_dbuf_release_slot);
        if (id >= 0) begin
          if (records[id].ok || records[id].released || (records[id].alloc_cycle != cycle - 1)) begin
            fail($sformatf("unexpected release of slot %0d", trk_dbuf_release_slot));
          end
          records[id].released = 1'b1;
          slot_owner[trk_dbuf_release_slot] = -1;
        end
      end

      // Write data moves
      if (trk_hport_move_valid) begin
        id = -1;
        for (int index = records.size() - 1; index >= 0; index--) begin
          if ((records[index].slot == trk_hport_move.slot) &&
              (records[index].alloc_cycle == cycle - 1)) begin
            id = index;
            break;
          end
        end
        if (id < 0) begin
          fail($sformatf("move for slot %0d without a request", trk_hport_move.slot));
        end else if (!records[id].stim.rwd || records[id].moved ||
                     (trk_hport_move.host != HOST_W'(records[id].stim.host)) ||
                     (trk_hport_move.rwd_buf != records[id].stim.rwd_buf) ||
                     (trk_hport_move.discard != !records[id].ok)) begin
          fail($sformatf("wrong move for request %0d", id));
        end else begin
          records[id].moved = 1'b1;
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
              (trk_mport_req.entry[TRK_IDX_W-1] != 1'(PIPE))) begin
            fail($sformatf("wrong memory request for request %0d", id));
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
            records[id].entry = trk_mport_req.entry;
            if (entry_owner[trk_mport_req.entry] >= 0) begin
              fail($sformatf(
                   "entry %0d issued while it holds request %0d",
                   trk_mport_req.entry,
                   entry_owner[trk_mport_req.entry]
                   ));
            end
            entry_owner[trk_mport_req.entry] = id;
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
          entry_owner[lane_done.entry] = -1;
          if (id < 0) begin
            fail("completion without an issued request");
            continue;
          end
          records[id].woken = 1'b1;
          records[id].woken_cycle = cycle;
          records[id].done_error = lane_done.error;
          slot_owner[records[id].slot] = -1;
          last_progress = cycle;
          if (lane == 0) begin
            records[id].completed = 1'b1;
            entries_in_use--;
            live_by_host[records[id].stim.host]--;
            live_by_generation[records[id].stim.generation]--;
            freed_by_host[records[id].stim.host]++;
            expected_free_count[records[id].stim.host]++;
            tag_owner[records[id].stim.host][records[id].stim.tag] = -1;
          end
        end
      end

      // Responses without data
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (trk_hport_ndr_valid[host]) begin
          id = tag_owner[host][trk_hport_ndr[host].tag];
          if (id < 0) begin
            fail($sformatf("NDR for free tag %0d of host %0d", trk_hport_ndr[host].tag, host));
            continue;
          end
          if (records[id].ok && (!records[id].write || !records[id].woken)) begin
            fail($sformatf("NDR for request %0d before its write completed", id));
          end
          if (!records[id].ok && (trk_hport_ndr[host].status != records[id].stim.status)) begin
            fail($sformatf(
                 "NDR status %0d for refused request %0d, expected %0d",
                 trk_hport_ndr[host].status,
                 id,
                 records[id].stim.status
                 ));
          end
          if (records[id].ok && (trk_hport_ndr[host].status !=
              (records[id].done_error ? STATUS_WRITE_ERR : STATUS_OK))) begin
            fail($sformatf("NDR status %0d for write %0d", trk_hport_ndr[host].status, id));
          end
          if (hport_trk_ndr_take[host]) begin
            records[id].ndr_taken = 1'b1;
            records[id].ndr_cycle = cycle;
            records[id].completed = 1'b1;
            entries_in_use--;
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

  task automatic drive_cycle();
    if (!rst_n) begin
      dec_trk_valid <= 1'b0;
      dec_trk_req <= '0;
      dbuf_trk_slot_valid <= 1'b1;
      dbuf_trk_slot <= '0;
      mport_trk_ready <= '0;
      mport_trk_rd_done_valid <= '0;
      mport_trk_rd_done <= '0;
      mport_trk_wr_done_valid <= '0;
      mport_trk_wr_done <= '0;
      take_enable <= '0;
    end else begin
      int   slot;
      int   tag;
      logic send;

      cycle++;

      // Offer a request when an entry and a slot are free
      slot = lowest_free_slot();
      dbuf_trk_slot <= (slot >= 0) ? SLOT_IDX_W'(slot) : '0;
      dbuf_trk_slot_valid <= (slot >= 0);
      send = 1'b0;
      tag  = -1;
      if ((stimulus_queue.size() != 0) && (slot >= 0) && (entries_in_use < ENTRIES)) begin
        if (stimulus_queue[0].send_cycle >= 0) begin
          send = (cycle >= stimulus_queue[0].send_cycle);
        end else begin
          send = chance(request_rate);
        end
        if (send) begin
          tag  = free_tag(stimulus_queue[0].host);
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
        dec_trk_req.rwd_buf <= stim.rwd_buf;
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
    stimulus_t stim;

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
        fail($sformatf("fairness: request %0d not issued %0d cycles after its port opened",
                       target, FAIR_BOUND));
        $display("FAIL: %s", test_name);
        $finish;
      end
      @(posedge clk);
    end
    if (!records[target].issued) fail("fairness: high entry never issued");
    else $display("[%0d] fairness: request %0d issued %0d cycles after its port opened, %0d requests",
                  cycle, target, records[target].issue_cycle - open_cycle, line_count);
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

  task automatic wait_until_allocated(input int id, input int limit);
    for (int step = 0; step < limit; step++) begin
      if (id < records.size()) return;
      @(posedge clk);
    end
  endtask

  // Random traffic over a few lines
  task automatic run_random();
    int id;
    $display("[%0d] random: %0d requests over %0d lines", cycle, request_total, LINE_COUNT);
    for (int count = 0; count < int'(request_total); count++) begin
      while (stimulus_queue.size() > 8) @(posedge clk);
      send_request(random_stimulus(), id);
      if ((count % 1000) == 999) begin
        $display("[%0d] random: %0d requests queued, %0d entries in use", cycle, count + 1,
                 entries_in_use);
      end
      if ((count % 1500) == 1499) begin
        // Stall the hosts for a while so that responses pile up
        ndr_hold = '1;
        wait_cycles(200);
        ndr_hold = '0;
      end
    end
    wait_drained(50000);
  endtask

  // Check that nothing is left behind
  task automatic check_end();
    int unsigned allocated;
    int unsigned freed;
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
      if (records[id].ok && !records[id].issued) fail($sformatf("request %0d never issued", id));
      if (records[id].stim.rwd && !records[id].moved) fail($sformatf("request %0d not moved", id));
      if (records[id].done_error && records[id].write && !records[id].error_recorded) begin
        fail($sformatf("write %0d has no error record", id));
      end
      if ((records[id].ok && (records[id].write != records[id].ndr_taken)) ||
          (!records[id].ok && !records[id].ndr_taken)) begin
        fail($sformatf("request %0d response count wrong", id));
      end
    end
    if (lowest_free_slot() != 0) fail("slots left allocated");
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (slot_owner[slot] >= 0) fail($sformatf("slot %0d never freed", slot));
    end
    if ((trk_qos_occupancy != '0) || (trk_hport_busy != '0) || (trk_dcm_gen_busy != '0)) begin
      fail("tracker not idle at the end");
    end
    $display("[%0d] %0d requests, %0d entries allocated and %0d freed", cycle, records.size(),
             allocated, freed);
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
    build_lines();
    ndr_hold = '0;
    port_block = '0;
    cycle = 0;
    last_progress = 0;
    errors = 0;
    entries_in_use = 0;
    expected_host_busy = '0;
    expected_generation_busy = '0;
    for (int slot = 0; slot < (1 << SLOT_IDX_W); slot++) slot_owner[slot] = -1;
    for (int entry = 0; entry < (1 << TRK_IDX_W); entry++) entry_owner[entry] = -1;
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
      "refused": run_refused();
      "random": run_random();
      "fairness": run_fairness();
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
