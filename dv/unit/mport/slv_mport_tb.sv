// Memory port unit testbench

module slv_mport_tb
  import slv_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
);

  localparam int unsigned HALF = 128;
  localparam int unsigned SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned RAS_SHARE_CYCLES = 8;
  localparam int unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned STREAM_WINDOW = 64;
  localparam int unsigned LATE_FILL_CYCLES = 400;
  localparam int unsigned LATE_FOLLOWERS = 24;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Memory port ports
  logic        [NUM_PIPES-1:0] trk_mport_valid;
  mem_req_t    [NUM_PIPES-1:0] trk_mport_req;
  logic        [NUM_PIPES-1:0] mport_trk_ready;
  logic                        ras_mport_valid;
  ras_mem_req_t                ras_mport_req;
  logic                        mport_ras_ready;
  logic                        mport_ras_done_valid;
  logic                        mport_ras_done_error;
  logic                        mport_mem_aw_valid;
  logic                        mem_mport_aw_ready;
  axi_ax_t                     mport_mem_aw;
  logic                        mport_mem_w_valid;
  logic                        mem_mport_w_ready;
  axi_w_t                      mport_mem_w;
  logic                        mem_mport_b_valid;
  logic                        mport_mem_b_ready;
  axi_b_t                      mem_mport_b;
  logic                        mport_mem_ar_valid;
  logic                        mem_mport_ar_ready;
  axi_ax_t                     mport_mem_ar;
  logic                        mem_mport_r_valid;
  logic                        mport_mem_r_ready;
  axi_r_t                      mem_mport_r;
  logic                        mport_dbuf_wr_valid;
  dbuf_write_t                 mport_dbuf_wr;
  logic                        dbuf_mport_wr_ready;
  logic                        mport_dbuf_rd_valid;
  dbuf_read_t                  mport_dbuf_rd;
  logic                        dbuf_mport_rd_ready;
  logic                        dbuf_mport_rdata_valid;
  dbuf_rdata_t                 dbuf_mport_rdata;
  logic        [    SLOTS-1:0] dbuf_mport_slot_ready;
  logic        [    SLOTS-1:0] dbuf_mport_slot_poison;
  logic                        mport_trk_rd_done_valid;
  mem_done_t                   mport_trk_rd_done;
  logic                        mport_trk_wr_done_valid;
  mem_done_t                   mport_trk_wr_done;
  logic        [  COUNT_W-1:0] mport_qos_queue_count;

  slv_mport #(
      .PORT     (0),
      .NUM_PIPES(NUM_PIPES)
  ) u_mport (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .trk_mport_valid        (trk_mport_valid),
      .trk_mport_req          (trk_mport_req),
      .mport_trk_ready        (mport_trk_ready),
      .ras_mport_valid        (ras_mport_valid),
      .ras_mport_req          (ras_mport_req),
      .mport_ras_ready        (mport_ras_ready),
      .mport_ras_done_valid   (mport_ras_done_valid),
      .mport_ras_done_error   (mport_ras_done_error),
      .mport_mem_aw_valid     (mport_mem_aw_valid),
      .mem_mport_aw_ready     (mem_mport_aw_ready),
      .mport_mem_aw           (mport_mem_aw),
      .mport_mem_w_valid      (mport_mem_w_valid),
      .mem_mport_w_ready      (mem_mport_w_ready),
      .mport_mem_w            (mport_mem_w),
      .mem_mport_b_valid      (mem_mport_b_valid),
      .mport_mem_b_ready      (mport_mem_b_ready),
      .mem_mport_b            (mem_mport_b),
      .mport_mem_ar_valid     (mport_mem_ar_valid),
      .mem_mport_ar_ready     (mem_mport_ar_ready),
      .mport_mem_ar           (mport_mem_ar),
      .mem_mport_r_valid      (mem_mport_r_valid),
      .mport_mem_r_ready      (mport_mem_r_ready),
      .mem_mport_r            (mem_mport_r),
      .mport_dbuf_wr_valid    (mport_dbuf_wr_valid),
      .mport_dbuf_wr          (mport_dbuf_wr),
      .dbuf_mport_wr_ready    (dbuf_mport_wr_ready),
      .mport_dbuf_rd_valid    (mport_dbuf_rd_valid),
      .mport_dbuf_rd          (mport_dbuf_rd),
      .dbuf_mport_rd_ready    (dbuf_mport_rd_ready),
      .dbuf_mport_rdata_valid (dbuf_mport_rdata_valid),
      .dbuf_mport_rdata       (dbuf_mport_rdata),
      .dbuf_mport_slot_ready  (dbuf_mport_slot_ready),
      .dbuf_mport_slot_poison (dbuf_mport_slot_poison),
      .mport_trk_rd_done_valid(mport_trk_rd_done_valid),
      .mport_trk_rd_done      (mport_trk_rd_done),
      .mport_trk_wr_done_valid(mport_trk_wr_done_valid),
      .mport_trk_wr_done      (mport_trk_wr_done),
      .mport_qos_queue_count  (mport_qos_queue_count)
  );

  // Requests of the reference model
  typedef struct {
    bit ras;
    bit write;
    int unsigned entry;
    int unsigned slot;
    logic [MEM_LINE_W-1:0] mem_line;
    longint fill_cycle;
    longint ready_cycle;
    bit issued;
    bit launched;
    bit data_sent;
    bit responded;
    bit error;
    int beats_written;
    bit released;
    bit done;
  } request_t;

  // Bursts held by the memory model
  typedef struct {
    int id;
    logic [AXI_ID_W-1:0] axi_id;
    longint due;
    bit write;
    bit address_taken;
    int beats;
  } burst_t;

  request_t requests[$];
  int entry_owner[1 << TRK_IDX_W];
  int slot_owner[SLOTS];
  int ras_queue[$];
  int ras_read_order[$];
  int ras_write_order[$];
  burst_t read_bursts[$];
  burst_t write_bursts[$];
  logic [BEAT_W-1:0] slot_data[SLOTS][2];
  bit slot_beat_poison[SLOTS][2];
  bit slot_written[SLOTS][2];

  // Memory model state
  int r_active;
  int r_beat;
  bit r_poisoned;
  bit r_faulted;
  int w_beats_seen;
  int rdata_slot;
  int rdata_beat;
  bit rdata_pending;
  int ras_waiting;
  int ras_done_expected[2];
  int ras_done_seen[2];

  // Knobs
  int unsigned request_rate;
  int unsigned write_percent;
  int unsigned ras_rate;
  int unsigned ready_rate;
  int unsigned dbuf_ready_rate;
  int unsigned latency_max;
  int unsigned slverr_rate;
  int unsigned fill_delay_max;
  int late_fill_delay;
  bit ras_share_check;
  bit traffic_on;

  longint cycle;
  longint last_progress;
  longint ar_count;
  longint aw_count;
  longint w_count;
  longint r_count;
  longint b_count;
  longint rd_done_count;
  longint wr_done_count;
  longint error_count;
  int unsigned errors;
  string test_name;
  int unsigned seed;
  int unsigned request_total;
  int unsigned request_made;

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

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int word = 0; word < BEAT_W / 32; word++) beat[word*32+:32] = $urandom();
    return beat;
  endfunction

  function automatic logic [AXI_ID_W-1:0] expected_id(input int id);
    if (requests[id].ras) return {1'b1, TRK_IDX_W'(0), SLOT_IDX_W'(0)};
    return {1'b0, TRK_IDX_W'(requests[id].entry), SLOT_IDX_W'(requests[id].slot)};
  endfunction

  // Check the fields common to AR and AW
  function automatic void check_ax(input string channel, input axi_ax_t ax, input int id,
                                   input logic user);
    if (ax.id !== expected_id(id)) begin
      fail($sformatf("%s id %h, expected %h", channel, ax.id, expected_id(id)));
    end
    if (ax.addr !== MEM_ADDR_W'({requests[id].mem_line, 6'b0})) begin
      fail($sformatf("%s addr %h, expected line %h", channel, ax.addr, requests[id].mem_line));
    end
    if ((ax.len !== 8'd1) || (ax.size !== 3'd5) || (ax.burst !== 2'b01) ||
        (ax.cache !== 4'b0011) || (ax.lock !== 1'b0) || (ax.prot !== 3'd0) ||
        (ax.qos !== 4'd0) || (ax.user !== AXI_USER_W'(user))) begin
      fail($sformatf("%s fields len %0d size %0d burst %0d cache %b lock %b prot %0d qos %0d user %b",
                     channel, ax.len, ax.size, ax.burst, ax.cache, ax.lock, ax.prot, ax.qos,
                     ax.user));
    end
  endfunction

  // Pick a free entry and slot of one pipeline
  function automatic int free_index(input int unsigned pipe, input bit slot_pick);
    int start;
    start = draw(HALF);
    for (int offset = 0; offset < HALF; offset++) begin
      int index;
      index = (pipe << 7) | ((start + offset) % HALF);
      if (slot_pick ? (slot_owner[index] < 0) : (entry_owner[index] < 0)) return index;
    end
    return -1;
  endfunction

  function automatic int new_request(input bit ras, input bit write, input int unsigned pipe);
    request_t request;
    int id;
    request.ras = ras;
    request.write = write;
    request.entry = 0;
    request.slot = 0;
    request.mem_line = {$urandom(), $urandom()};
    request.fill_cycle = -1;
    request.ready_cycle = -1;
    request.issued = 1'b0;
    request.launched = 1'b0;
    request.data_sent = 1'b0;
    request.responded = 1'b0;
    request.error = 1'b0;
    request.beats_written = 0;
    request.released = ras || !write;
    request.done = 1'b0;
    id = requests.size();
    if (!ras) begin
      int entry;
      int slot;
      entry = free_index(pipe, 1'b0);
      slot = free_index(pipe, 1'b1);
      if ((entry < 0) || (slot < 0)) return -1;
      request.entry = entry;
      request.slot = slot;
      entry_owner[entry] = id;
      slot_owner[slot] = id;
      slot_written[slot][0] = 1'b0;
      slot_written[slot][1] = 1'b0;
      if (write) begin
        request.fill_cycle = cycle + ((late_fill_delay >= 0) ? late_fill_delay :
                                      draw(fill_delay_max + 1));
        late_fill_delay = -1;
        slot_data[slot][0] = random_beat();
        slot_data[slot][1] = random_beat();
        slot_beat_poison[slot][0] = chance(5);
        slot_beat_poison[slot][1] = chance(5);
      end
    end
    requests.push_back(request);
    return id;
  endfunction

  function automatic void finish_request(input int id);
    requests[id].done = 1'b1;
    last_progress = cycle;
    if (!requests[id].ras) begin
      entry_owner[requests[id].entry] = -1;
      if (requests[id].released || !requests[id].write) slot_owner[requests[id].slot] = -1;
    end
  endfunction

  // Observe the cycle that ends, then drive the next one
  always @(posedge clk) begin
    if (rst_n) begin
      observe_cycle();
    end
    drive_cycle();
  end

  int pipe_request[NUM_PIPES];
  int ras_request;
  int stream_ar_idle;
  int stream_w_idle;
  bit stream_check_ar;
  bit stream_check_w;

  task automatic observe_cycle();
    int id;

    // Requests taken from the pipelines and RAS
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (trk_mport_valid[pipe] && mport_trk_ready[pipe]) pipe_request[pipe] = -1;
    end
    if (ras_mport_valid && mport_ras_ready) begin
      ras_queue.push_back(ras_request);
      if (requests[ras_request].write) ras_write_order.push_back(ras_request);
      else ras_read_order.push_back(ras_request);
      ras_request = -1;
      ras_waiting = 0;
    end else if (ras_mport_valid && (ras_mport_req.write ? (mem_mport_aw_ready && mem_mport_w_ready) :
                                     mem_mport_ar_ready)) begin
      // Count only cycles in which the memory would take the RAS request
      ras_waiting++;
      if (ras_share_check && (ras_waiting >= int'(RAS_SHARE_CYCLES))) begin
        fail($sformatf("RAS %s waited %0d cycles with the memory ready",
                       ras_mport_req.write ? "sanitize" : "scrub", ras_waiting));
        ras_waiting = 0;
      end
    end

    // AR
    if (mport_mem_ar_valid && mem_mport_ar_ready) begin
      burst_t burst;
      if (mport_mem_ar.id[AXI_ID_W-1]) begin
        id = (ras_read_order.size() != 0) ? ras_read_order.pop_front() : -1;
      end else begin
        id = entry_owner[mport_mem_ar.id[SLOT_IDX_W+:TRK_IDX_W]];
      end
      if ((id < 0) || requests[id].write || requests[id].issued) begin
        fail($sformatf("AR id %h matches no waiting read", mport_mem_ar.id));
      end else begin
        requests[id].issued = 1'b1;
        check_ax("AR", mport_mem_ar, id, 1'b0);
        burst.id = id;
        burst.axi_id = mport_mem_ar.id;
        burst.due = cycle + 1 + draw(latency_max + 1);
        burst.write = 1'b0;
        burst.address_taken = 1'b1;
        burst.beats = 0;
        read_bursts.push_back(burst);
        ar_count++;
      end
    end

    // AW
    if (mport_mem_aw_valid) begin
      if (mport_mem_aw.id[AXI_ID_W-1]) begin
        id = (ras_write_order.size() != 0) ? ras_write_order[0] : -1;
      end else begin
        id = entry_owner[mport_mem_aw.id[SLOT_IDX_W+:TRK_IDX_W]];
      end
      if ((id < 0) || !requests[id].write || requests[id].issued) begin
        fail($sformatf("AW id %h matches no waiting write", mport_mem_aw.id));
      end else begin
        bit poison;
        poison = 1'b0;
        if (!requests[id].ras) begin
          // The launch sees slot ready one cycle before AW is valid
          if ((requests[id].ready_cycle < 0) || (cycle <= requests[id].ready_cycle)) begin
            fail($sformatf("AW for slot %0d before its line is in the slot", requests[id].slot));
          end
          poison = slot_beat_poison[requests[id].slot][0] || slot_beat_poison[requests[id].slot][1];
        end
        check_ax("AW", mport_mem_aw, id, poison);

        // W beats can pass AW, so the burst is opened when AW first shows
        if (!requests[id].launched) begin
          burst_t burst;
          requests[id].launched = 1'b1;
          burst.id = id;
          burst.axi_id = mport_mem_aw.id;
          burst.due = -1;
          burst.write = 1'b1;
          burst.address_taken = 1'b0;
          burst.beats = 0;
          write_bursts.push_back(burst);
        end
        if (mem_mport_aw_ready) begin
          if (requests[id].ras) void'(ras_write_order.pop_front());
          requests[id].issued = 1'b1;
          foreach (write_bursts[index]) begin
            if (write_bursts[index].id == id) write_bursts[index].address_taken = 1'b1;
          end
          aw_count++;
        end
      end
    end

    // W beats follow AW order
    if (mport_mem_w_valid && mem_mport_w_ready) begin
      int burst_index;
      logic [BEAT_W-1:0] expected;
      burst_index = -1;
      foreach (write_bursts[index]) begin
        if (write_bursts[index].beats < 2) begin
          burst_index = index;
          break;
        end
      end
      if (burst_index < 0) begin
        fail("W beat without an AW");
      end else begin
        id = write_bursts[burst_index].id;
        expected = requests[id].ras ? '0 :
            slot_data[requests[id].slot][write_bursts[burst_index].beats];
        if (mport_mem_w.data !== expected) begin
          fail($sformatf("W beat %0d of request %0d carries wrong data",
                         write_bursts[burst_index].beats, id));
        end
        if ((mport_mem_w.strb !== '1) ||
            (mport_mem_w.last !== (write_bursts[burst_index].beats == 1))) begin
          fail($sformatf("W beat %0d of request %0d strb or last wrong",
                         write_bursts[burst_index].beats, id));
        end
        write_bursts[burst_index].beats++;
        if (write_bursts[burst_index].beats == 2) begin
          write_bursts[burst_index].due = cycle + 1 + draw(latency_max + 1);
          requests[id].data_sent = 1'b1;
        end
        w_count++;
      end
    end

    // B
    if (mem_mport_b_valid) begin
      if (!mport_mem_b_ready) fail("B not taken");
      b_count++;
    end

    // R beats handed over
    if (mem_mport_r_valid && mport_mem_r_ready) begin
      r_count++;
    end

    // Slot writes from R
    if (mport_dbuf_wr_valid && dbuf_mport_wr_ready) begin
      id = slot_owner[mport_dbuf_wr.slot];
      if ((id < 0) || requests[id].write) begin
        fail($sformatf("slot write to slot %0d without a read", mport_dbuf_wr.slot));
      end else begin
        int beat;
        beat = requests[id].beats_written;
        if (mport_dbuf_wr.beat !== 1'(beat)) fail($sformatf("slot %0d beat %0d out of order",
                                                            mport_dbuf_wr.slot, beat));
        if ((mport_dbuf_wr.data !== slot_data[mport_dbuf_wr.slot][beat]) ||
            (mport_dbuf_wr.poison !== slot_beat_poison[mport_dbuf_wr.slot][beat])) begin
          fail($sformatf("slot %0d beat %0d written with wrong data or poison", mport_dbuf_wr.slot,
                         beat));
        end
        slot_written[mport_dbuf_wr.slot][beat] = 1'b1;
        requests[id].beats_written++;
      end
    end

    // Slot reads for W
    if (rdata_pending) begin
      rdata_pending = 1'b0;
    end
    if (mport_dbuf_rd_valid && dbuf_mport_rd_ready) begin
      id = slot_owner[mport_dbuf_rd.slot];
      rdata_pending = 1'b1;
      rdata_slot = mport_dbuf_rd.slot;
      rdata_beat = mport_dbuf_rd.beat;
      if ((id < 0) || !requests[id].write || requests[id].ras) begin
        fail($sformatf("slot read of slot %0d without a write", mport_dbuf_rd.slot));
      end else begin
        if (!slot_written[mport_dbuf_rd.slot][mport_dbuf_rd.beat]) begin
          fail($sformatf("slot %0d beat %0d read before it was written", mport_dbuf_rd.slot,
                         mport_dbuf_rd.beat));
        end
        if (mport_dbuf_rd.release_slot !== mport_dbuf_rd.beat) begin
          fail($sformatf("slot %0d beat %0d release %b", mport_dbuf_rd.slot, mport_dbuf_rd.beat,
                         mport_dbuf_rd.release_slot));
        end
        if (mport_dbuf_rd.release_slot) begin
          requests[id].released = 1'b1;
          if (requests[id].done) slot_owner[mport_dbuf_rd.slot] = -1;
        end
      end
    end

    // Completions to the tracker
    if (mport_trk_rd_done_valid) begin
      id = entry_owner[mport_trk_rd_done.entry];
      if ((id < 0) || requests[id].write || !requests[id].responded) begin
        fail($sformatf("read done for entry %0d without a response", mport_trk_rd_done.entry));
      end else begin
        if (requests[id].beats_written != 2) fail($sformatf("read done for entry %0d before both beats were written", mport_trk_rd_done.entry));
        if (mport_trk_rd_done.error !== requests[id].error) begin
          fail($sformatf("read done for entry %0d error %b, expected %b",
                         mport_trk_rd_done.entry, mport_trk_rd_done.error, requests[id].error));
        end
        rd_done_count++;
        finish_request(id);
      end
    end
    if (mport_trk_wr_done_valid) begin
      id = entry_owner[mport_trk_wr_done.entry];
      if ((id < 0) || !requests[id].write || !requests[id].responded) begin
        fail($sformatf("write done for entry %0d without a B", mport_trk_wr_done.entry));
      end else begin
        if (mport_trk_wr_done.error !== requests[id].error) begin
          fail($sformatf("write done for entry %0d error %b, expected %b",
                         mport_trk_wr_done.entry, mport_trk_wr_done.error, requests[id].error));
        end
        wr_done_count++;
        finish_request(id);
      end
    end
    if (mport_ras_done_valid) begin
      ras_done_seen[mport_ras_done_error]++;
      if (ras_queue.size() == 0) fail("RAS done without a RAS request");
      else finish_request(ras_queue.pop_front());
      if (ras_done_seen[mport_ras_done_error] > ras_done_expected[mport_ras_done_error]) begin
        fail($sformatf("more RAS completions with error %b than responses", mport_ras_done_error));
      end
    end

    // Back-to-back issue while the memory is always ready
    stream_ar_idle = (stream_check_ar && !mport_mem_ar_valid) ? stream_ar_idle + 1 : stream_ar_idle;
    stream_w_idle = (stream_check_w && !mport_mem_w_valid) ? stream_w_idle + 1 : stream_w_idle;

    // Watchdog
    if ((cycle - last_progress > WATCHDOG_CYCLES) && (outstanding() != 0)) begin
      fail($sformatf("watchdog: no completion for %0d cycles, %0d requests open",
                     WATCHDOG_CYCLES, outstanding()));
      $display("FAIL: %s", test_name);
      $finish;
    end
  endtask

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (requests[id]) if (!requests[id].done) count++;
    return count;
  endfunction

  task automatic drive_cycle();
    if (!rst_n) begin
      trk_mport_valid <= '0;
      trk_mport_req <= '0;
      ras_mport_valid <= 1'b0;
      ras_mport_req <= '0;
      mem_mport_aw_ready <= 1'b0;
      mem_mport_w_ready <= 1'b0;
      mem_mport_ar_ready <= 1'b0;
      mem_mport_b_valid <= 1'b0;
      mem_mport_b <= '0;
      mem_mport_r_valid <= 1'b0;
      mem_mport_r <= '0;
      dbuf_mport_wr_ready <= 1'b0;
      dbuf_mport_rd_ready <= 1'b0;
      dbuf_mport_rdata_valid <= 1'b0;
      dbuf_mport_rdata <= '0;
      dbuf_mport_slot_ready <= '0;
      dbuf_mport_slot_poison <= '0;
    end else begin
      cycle++;

      // Offer requests from the pipelines
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if ((pipe_request[pipe] < 0) && traffic_on && (request_made < request_total) &&
            chance(request_rate)) begin
          pipe_request[pipe] = new_request(1'b0, chance(write_percent), pipe);
          if (pipe_request[pipe] >= 0) request_made++;
        end
        trk_mport_valid[pipe] <= (pipe_request[pipe] >= 0);
        if (pipe_request[pipe] >= 0) begin
          trk_mport_req[pipe].write <= requests[pipe_request[pipe]].write;
          trk_mport_req[pipe].entry <= TRK_IDX_W'(requests[pipe_request[pipe]].entry);
          trk_mport_req[pipe].slot <= SLOT_IDX_W'(requests[pipe_request[pipe]].slot);
          trk_mport_req[pipe].mem_line <= requests[pipe_request[pipe]].mem_line;
        end
      end

      // Offer scrub reads and sanitize writes
      if ((ras_request < 0) && traffic_on && chance(ras_rate)) begin
        ras_request = new_request(1'b1, chance(50), 0);
      end
      ras_mport_valid <= (ras_request >= 0);
      if (ras_request >= 0) begin
        ras_mport_req.write <= requests[ras_request].write;
        ras_mport_req.mem_line <= requests[ras_request].mem_line;
      end

      // Fill write slots after their delay
      foreach (requests[id]) begin
        if (!requests[id].ras && requests[id].write && (requests[id].fill_cycle >= 0) &&
            (requests[id].fill_cycle <= cycle)) begin
          slot_written[requests[id].slot][0] = 1'b1;
          slot_written[requests[id].slot][1] = 1'b1;
          requests[id].fill_cycle = -1;
          requests[id].ready_cycle = cycle;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        dbuf_mport_slot_ready[slot] <= slot_written[slot][0] && slot_written[slot][1];
        dbuf_mport_slot_poison[slot] <= slot_beat_poison[slot][0] || slot_beat_poison[slot][1];
      end

      // Buffer ports
      dbuf_mport_wr_ready <= chance(dbuf_ready_rate);
      dbuf_mport_rd_ready <= chance(dbuf_ready_rate);
      dbuf_mport_rdata_valid <= rdata_pending;
      if (rdata_pending) begin
        dbuf_mport_rdata.data <= slot_data[rdata_slot][rdata_beat];
        dbuf_mport_rdata.poison <= slot_beat_poison[rdata_slot][rdata_beat];
      end

      // Address and data channels
      mem_mport_ar_ready <= chance(ready_rate);
      mem_mport_aw_ready <= chance(ready_rate);
      mem_mport_w_ready <= chance(ready_rate);

      drive_r();
      drive_b();
    end
  endtask

  // Return R bursts in any order, the two beats of a burst together
  task automatic drive_r();
    bit beat_taken;
    beat_taken = mem_mport_r_valid && mport_mem_r_ready;
    if (beat_taken) begin
      r_beat++;
      if (r_beat == 2) begin
        requests[read_bursts[r_active].id].responded = 1'b1;
        if (requests[read_bursts[r_active].id].ras) begin
          ras_done_expected[r_faulted]++;
        end
        read_bursts.delete(r_active);
        r_active = -1;
      end
    end
    if (mem_mport_r_valid && !beat_taken) return;
    if (r_active < 0) begin
      int picks[$];
      foreach (read_bursts[index]) begin
        bit oldest;
        oldest = 1'b1;
        for (int older = 0; older < index; older++) begin
          if (read_bursts[older].axi_id == read_bursts[index].axi_id) oldest = 1'b0;
        end
        if (oldest && (read_bursts[index].due <= cycle)) picks.push_back(index);
      end
      if ((picks.size() == 0) || !chance(ready_rate)) begin
        mem_mport_r_valid <= 1'b0;
        return;
      end
      r_active = picks[draw(picks.size())];
      r_beat = 0;
      r_poisoned = 1'b0;
      r_faulted = 1'b0;
    end
    begin
      int id;
      logic [1:0] resp;
      id = read_bursts[r_active].id;
      resp = chance(slverr_rate) ? (chance(70) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) :
          AXI_RESP_OKAY;
      r_faulted |= (resp != AXI_RESP_OKAY);
      if (!requests[id].ras) begin
        slot_data[requests[id].slot][r_beat] = random_beat();
        slot_beat_poison[requests[id].slot][r_beat] = resp[1];
        requests[id].error |= resp[1];
      end
      mem_mport_r_valid <= 1'b1;
      mem_mport_r.id <= read_bursts[r_active].axi_id;
      mem_mport_r.data <= requests[id].ras ? random_beat() : slot_data[requests[id].slot][r_beat];
      mem_mport_r.resp <= resp;
      mem_mport_r.last <= (r_beat == 1);
    end
  endtask

  // Answer complete writes in any order across IDs
  task automatic drive_b();
    int picks[$];
    int pick;
    int id;
    logic [1:0] resp;
    if (mem_mport_b_valid && !mport_mem_b_ready) return;
    mem_mport_b_valid <= 1'b0;
    foreach (write_bursts[index]) begin
      bit oldest;
      oldest = 1'b1;
      for (int older = 0; older < index; older++) begin
        if (write_bursts[older].axi_id == write_bursts[index].axi_id) oldest = 1'b0;
      end
      if (oldest && write_bursts[index].address_taken && (write_bursts[index].beats == 2) &&
          (write_bursts[index].due <= cycle)) begin
        picks.push_back(index);
      end
    end
    if ((picks.size() == 0) || !chance(ready_rate)) return;
    pick = picks[draw(picks.size())];
    id = write_bursts[pick].id;
    resp = chance(slverr_rate) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    requests[id].responded = 1'b1;
    requests[id].error = (resp != AXI_RESP_OKAY);
    if (requests[id].ras) ras_done_expected[requests[id].error]++;
    mem_mport_b_valid <= 1'b1;
    mem_mport_b.id <= write_bursts[pick].axi_id;
    mem_mport_b.resp <= resp;
    write_bursts.delete(pick);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(input int limit);
    for (int step = 0; step < limit; step++) begin
      if ((outstanding() == 0) && (pipe_request[0] < 0) && (ras_request < 0)) return;
      @(posedge clk);
    end
    fail($sformatf("%0d requests never completed", outstanding()));
  endtask

  // Random traffic with backpressure, reordering and errors
  task automatic run_random();
    $display("[%0d] random: %0d requests", cycle, request_total);
    traffic_on = 1'b1;
    while (request_made < request_total) begin
      wait_cycles(1000);
      $display("[%0d] random: %0d requests, %0d AR, %0d AW, %0d open", cycle, request_made,
               ar_count, aw_count, outstanding());
    end
    traffic_on = 1'b0;
    wait_drained(20000);
  endtask

  // RAS must issue once in eight cycles against full pipelines
  task automatic run_ras();
    $display("[%0d] ras: always-ready memory, full pipelines and RAS traffic", cycle);
    ready_rate = 100;
    dbuf_ready_rate = 100;
    fill_delay_max = 0;
    request_rate = 100;
    ras_rate = 100;
    ras_share_check = 1'b1;
    traffic_on = 1'b1;
    while (request_made < request_total) wait_cycles(100);
    traffic_on = 1'b0;
    ras_share_check = 1'b0;
    wait_drained(20000);
  endtask

  // RAS share under random backpressure and slot fills
  task automatic run_ras_busy();
    $display("[%0d] ras_busy: random memory, full pipelines and RAS traffic", cycle);
    request_rate = 100;
    ras_rate = 100;
    ras_share_check = 1'b1;
    traffic_on = 1'b1;
    while (request_made < request_total) wait_cycles(100);
    traffic_on = 1'b0;
    ras_share_check = 1'b0;
    wait_drained(20000);
  endtask

  // Writes whose data is in the slot pass one whose data is late
  task automatic run_late_data();
    int late_id;
    longint late_fill;
    ready_rate = 100;
    dbuf_ready_rate = 100;
    fill_delay_max = 0;
    latency_max = 0;
    slverr_rate = 0;
    request_rate = 100;
    write_percent = 100;
    ras_rate = 0;

    $display("[%0d] late_data: one write waits %0d cycles for its data, %0d writes follow", cycle,
             LATE_FILL_CYCLES, LATE_FOLLOWERS);
    late_fill_delay = LATE_FILL_CYCLES;
    late_id = requests.size();
    request_total = request_made + 1 + LATE_FOLLOWERS;
    traffic_on = 1'b1;
    while (requests.size() <= late_id) wait_cycles(1);
    late_fill = requests[late_id].fill_cycle;
    while ((request_made < request_total) && (cycle < late_fill)) wait_cycles(1);
    traffic_on = 1'b0;
    while (cycle < late_fill) wait_cycles(1);

    $display("[%0d] late_data: %0d write completions before the late line reached its slot", cycle,
             wr_done_count);
    if (request_made != request_total) begin
      fail($sformatf("only %0d of %0d writes were taken while the late write waited",
                     request_made, request_total));
    end
    if (wr_done_count != LATE_FOLLOWERS) begin
      fail($sformatf("%0d of %0d following writes completed while the late write waited",
                     wr_done_count, LATE_FOLLOWERS));
    end
    wait_drained(5000);
  endtask

  // AR and W stay busy while the memory is always ready
  task automatic run_stream();
    ready_rate = 100;
    dbuf_ready_rate = 100;
    fill_delay_max = 0;
    latency_max = 0;
    slverr_rate = 0;
    request_rate = 100;
    ras_rate = 0;

    $display("[%0d] stream: reads back to back", cycle);
    write_percent = 0;
    request_total = request_made + 200;
    traffic_on = 1'b1;
    wait_cycles(16);
    stream_check_ar = 1'b1;
    wait_cycles(STREAM_WINDOW);
    stream_check_ar = 1'b0;
    traffic_on = 1'b0;
    if (stream_ar_idle != 0) begin
      fail($sformatf("stream: AR idle %0d of %0d cycles", stream_ar_idle, STREAM_WINDOW));
    end
    wait_drained(5000);

    $display("[%0d] stream: writes back to back", cycle);
    write_percent = 100;
    request_total = request_made + 200;
    traffic_on = 1'b1;
    wait_cycles(16);
    stream_check_w = 1'b1;
    wait_cycles(STREAM_WINDOW);
    stream_check_w = 1'b0;
    traffic_on = 1'b0;
    if (stream_w_idle != 0) begin
      fail($sformatf("stream: W idle %0d of %0d cycles", stream_w_idle, STREAM_WINDOW));
    end
    wait_drained(5000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", request_total)) request_total = 4000;
    void'($urandom(seed));
    request_rate = 60;
    write_percent = 45;
    ras_rate = 5;
    ready_rate = 70;
    dbuf_ready_rate = 80;
    latency_max = 40;
    slverr_rate = 5;
    fill_delay_max = 30;
    late_fill_delay = -1;
    ras_share_check = 1'b0;
    traffic_on = 1'b0;
    stream_check_ar = 1'b0;
    stream_check_w = 1'b0;
    stream_ar_idle = 0;
    stream_w_idle = 0;
    cycle = 0;
    last_progress = 0;
    errors = 0;
    request_made = 0;
    ar_count = 0;
    aw_count = 0;
    w_count = 0;
    r_count = 0;
    b_count = 0;
    rd_done_count = 0;
    wr_done_count = 0;
    r_active = -1;
    r_beat = 0;
    rdata_pending = 1'b0;
    ras_waiting = 0;
    ras_request = -1;
    ras_done_expected = '{0, 0};
    ras_done_seen = '{0, 0};
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) pipe_request[pipe] = -1;
    for (int entry = 0; entry < (1 << TRK_IDX_W); entry++) entry_owner[entry] = -1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_owner[slot] = -1;
      slot_written[slot] = '{1'b0, 1'b0};
      slot_beat_poison[slot] = '{1'b0, 1'b0};
    end
    $display("%s: %0d pipelines, seed %0d", test_name, NUM_PIPES, seed);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    case (test_name)
      "random": run_random();
      "ras": run_ras();
      "ras_busy": run_ras_busy();
      "stream": run_stream();
      "late_data": run_late_data();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(20);

    if (ras_done_seen[0] != ras_done_expected[0] || ras_done_seen[1] != ras_done_expected[1]) begin
      fail($sformatf("RAS completions %0d ok and %0d error, expected %0d and %0d",
                     ras_done_seen[0], ras_done_seen[1], ras_done_expected[0],
                     ras_done_expected[1]));
    end
    if (mport_qos_queue_count != '0) fail("queue count not zero at the end");
    $display("[%0d] %0d AR, %0d AW, %0d W beats, %0d R beats, %0d B", cycle, ar_count, aw_count,
             w_count, r_count, b_count);
    $display("[%0d] %0d read and %0d write completions, %0d RAS completions", cycle,
             rd_done_count, wr_done_count, ras_done_seen[0] + ras_done_seen[1]);
    if (request_made == 0 || (ar_count + aw_count) == 0) fail("no traffic was run");
    if (errors == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s with %0d errors", test_name, errors);
    $finish;
  end

  // Stop a run that never finishes
  initial begin
    #(64'd10 * 64'd2000000);
    $display("FAIL: %s cycle limit reached", test_name);
    $finish;
  end

endmodule
