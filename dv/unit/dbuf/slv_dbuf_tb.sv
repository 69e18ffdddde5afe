// Data buffer unit testbench

module slv_dbuf_tb
  import slv_pkg::*;
#(
    parameter int unsigned DBUF_SLOTS = 256,
    parameter int unsigned DBUF_BANKS = 8,
    parameter int unsigned NUM_PIPES  = 2,
    parameter int unsigned NUM_HOSTS  = 8,
    parameter int unsigned NUM_MPORTS = 4
);

  localparam int unsigned PORTS = NUM_HOSTS + NUM_MPORTS;
  localparam int unsigned POOL_SLOTS = DBUF_SLOTS / NUM_PIPES;
  localparam int unsigned GLOBAL_SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned POOL_STRIDE = GLOBAL_SLOTS / 2;
  localparam int unsigned FREE_LATENCY = 2;
  localparam int unsigned IDLE_LIMIT = 2000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned NO_RESET = 32'hffff_ffff;

  typedef struct {
    int unsigned slot;
    logic beat;
    logic poison;
    logic [BEAT_W-1:0] data;
  } write_job_t;

  typedef struct {
    int unsigned slot;
    logic beat;
    logic release_slot;
  } read_job_t;

  typedef struct {
    int unsigned slot;
    int unsigned due;
  } release_job_t;

  // Device under test
  logic                                                  clk;
  logic                                                  rst_n;

  logic          [   NUM_PIPES-1:0]                      dbuf_qos_slot_valid;
  logic          [   NUM_PIPES-1:0][SLOT_IDX_W-1:0]      dbuf_qos_slot;
  logic          [   NUM_PIPES-1:0]                      qos_dbuf_alloc_valid;
  slot_alloc_t   [   NUM_PIPES-1:0]                      qos_dbuf_alloc;
  logic          [   NUM_PIPES-1:0]                      trk_dbuf_release_valid;
  logic          [   NUM_PIPES-1:0][SLOT_IDX_W-1:0]      trk_dbuf_release_slot;
  logic          [   NUM_HOSTS-1:0]                      hport_dbuf_wr_valid;
  dbuf_write_t   [   NUM_HOSTS-1:0]                      hport_dbuf_wr;
  logic          [   NUM_HOSTS-1:0]                      dbuf_hport_wr_ready;
  logic          [   NUM_HOSTS-1:0]                      hport_dbuf_rd_valid;
  dbuf_read_t    [   NUM_HOSTS-1:0]                      hport_dbuf_rd;
  logic          [   NUM_HOSTS-1:0]                      dbuf_hport_rd_ready;
  logic          [   NUM_HOSTS-1:0]                      dbuf_hport_rdata_valid;
  dbuf_rdata_t   [   NUM_HOSTS-1:0]                      dbuf_hport_rdata;
  logic          [  NUM_MPORTS-1:0]                      mport_dbuf_wr_valid;
  dbuf_write_t   [  NUM_MPORTS-1:0]                      mport_dbuf_wr;
  logic          [  NUM_MPORTS-1:0]                      dbuf_mport_wr_ready;
  logic          [  NUM_MPORTS-1:0]                      mport_dbuf_rd_valid;
  dbuf_read_t    [  NUM_MPORTS-1:0]                      mport_dbuf_rd;
  logic          [  NUM_MPORTS-1:0]                      dbuf_mport_rd_ready;
  logic          [  NUM_MPORTS-1:0]                      dbuf_mport_rdata_valid;
  dbuf_rdata_t   [  NUM_MPORTS-1:0]                      dbuf_mport_rdata;
  logic          [GLOBAL_SLOTS-1:0]                      dbuf_mport_slot_ready;
  logic          [GLOBAL_SLOTS-1:0]                      dbuf_mport_slot_poison;
  logic          [   NUM_HOSTS-1:0]                      dbuf_hport_drs_valid;
  drs_ready_t    [   NUM_HOSTS-1:0]                      dbuf_hport_drs;
  logic          [   NUM_HOSTS-1:0]                      hport_dbuf_drs_take;
  logic          [   NUM_PIPES-1:0][ NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count;
  logic          [   NUM_HOSTS-1:0]                      dbuf_hport_busy;
  logic                                                  dbuf_ras_error_valid;
  error_record_t                                         dbuf_ras_error;

  slv_dbuf #(
      .DBUF_SLOTS(DBUF_SLOTS),
      .DBUF_BANKS(DBUF_BANKS),
      .NUM_PIPES (NUM_PIPES),
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_MPORTS(NUM_MPORTS)
  ) u_dbuf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dbuf_qos_slot_valid     (dbuf_qos_slot_valid),
      .dbuf_qos_slot           (dbuf_qos_slot),
      .qos_dbuf_alloc_valid    (qos_dbuf_alloc_valid),
      .qos_dbuf_alloc          (qos_dbuf_alloc),
      .trk_dbuf_release_valid  (trk_dbuf_release_valid),
      .trk_dbuf_release_slot   (trk_dbuf_release_slot),
      .hport_dbuf_wr_valid     (hport_dbuf_wr_valid),
      .hport_dbuf_wr           (hport_dbuf_wr),
      .dbuf_hport_wr_ready     (dbuf_hport_wr_ready),
      .hport_dbuf_rd_valid     (hport_dbuf_rd_valid),
      .hport_dbuf_rd           (hport_dbuf_rd),
      .dbuf_hport_rd_ready     (dbuf_hport_rd_ready),
      .dbuf_hport_rdata_valid  (dbuf_hport_rdata_valid),
      .dbuf_hport_rdata        (dbuf_hport_rdata),
      .mport_dbuf_wr_valid     (mport_dbuf_wr_valid),
      .mport_dbuf_wr           (mport_dbuf_wr),
      .dbuf_mport_wr_ready     (dbuf_mport_wr_ready),
      .mport_dbuf_rd_valid     (mport_dbuf_rd_valid),
      .mport_dbuf_rd           (mport_dbuf_rd),
      .dbuf_mport_rd_ready     (dbuf_mport_rd_ready),
      .dbuf_mport_rdata_valid  (dbuf_mport_rdata_valid),
      .dbuf_mport_rdata        (dbuf_mport_rdata),
      .dbuf_mport_slot_ready   (dbuf_mport_slot_ready),
      .dbuf_mport_slot_poison  (dbuf_mport_slot_poison),
      .dbuf_hport_drs_valid    (dbuf_hport_drs_valid),
      .dbuf_hport_drs          (dbuf_hport_drs),
      .hport_dbuf_drs_take     (hport_dbuf_drs_take),
      .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
      .dbuf_hport_busy         (dbuf_hport_busy),
      .dbuf_ras_error_valid    (dbuf_ras_error_valid),
      .dbuf_ras_error          (dbuf_ras_error)
  );

  // Reference model of every slot, indexed by pool slot number (pipe * pool size + local index)
  logic                      model_allocated     [DBUF_SLOTS];
  logic                      model_read          [DBUF_SLOTS];
  int unsigned               model_host          [DBUF_SLOTS];
  int unsigned               model_tag           [DBUF_SLOTS];
  logic         [       1:0] model_written       [DBUF_SLOTS];
  logic                      model_poison        [DBUF_SLOTS];
  logic                      model_taken         [DBUF_SLOTS];
  logic                      model_record_due    [DBUF_SLOTS];
  logic                      model_record_seen   [DBUF_SLOTS];
  logic                      model_refused       [DBUF_SLOTS];
  logic                      model_release_wait  [DBUF_SLOTS];
  int unsigned               model_grant_cycle   [DBUF_SLOTS];
  int unsigned               model_complete_cycle[DBUF_SLOTS];
  int unsigned               model_record_cycle  [DBUF_SLOTS];
  logic         [BEAT_W-1:0] model_data          [DBUF_SLOTS] [        2];
  logic                      model_tag_used      [ NUM_HOSTS] [ NUM_TAGS];
  logic                      model_busy_previous [ NUM_HOSTS];
  logic                      offer_valid_previous[ NUM_HOSTS];
  drs_ready_t                offer_previous      [ NUM_HOSTS];
  logic                      take_previous       [ NUM_HOSTS];

  // Requester agents, host ports before memory ports
  write_job_t                write_queue         [     PORTS] [        $];
  read_job_t                 read_queue          [     PORTS] [        $];
  release_job_t              release_queue       [ NUM_PIPES] [        $];
  logic                      grant_pending       [ NUM_PIPES];
  slot_alloc_t               grant_record        [ NUM_PIPES];
  logic                      write_active        [     PORTS];
  logic                      read_active         [     PORTS];
  logic                      return_due          [     PORTS];
  logic         [BEAT_W-1:0] return_data         [     PORTS];
  logic                      return_poison       [     PORTS];

  // Counters
  int unsigned               cycle;
  int unsigned               seed;
  int unsigned               traffic_cycles;
  int unsigned               load_percent;
  int unsigned               take_percent;
  int unsigned               pool_full_cycles;
  int unsigned               reset_cycle;
  int unsigned               resets_done;
  logic                      force_alloc;
  int unsigned               errors;
  int unsigned               idle_cycles;
  int unsigned               allocations;
  int unsigned               refusals;
  int unsigned               lines_written;
  int unsigned               lines_read;
  int unsigned               beats_checked;
  int unsigned               records_seen;
  int unsigned               records_due;
  int unsigned               poisoned_lines;
  int unsigned               early_reads;
  int unsigned               expected_free       [ NUM_PIPES] [NUM_HOSTS];
  int unsigned               counted_free        [ NUM_PIPES] [NUM_HOSTS];
  logic                      traffic_on;
  logic                      progress;

  // Map a pool slot number to the slot index seen at the ports
  function automatic logic [SLOT_IDX_W-1:0] global_slot(input int unsigned slot);
    return SLOT_IDX_W'((slot / POOL_SLOTS) * POOL_STRIDE + (slot % POOL_SLOTS));
  endfunction

  function automatic int unsigned pool_slot(input logic [SLOT_IDX_W-1:0] slot);
    return (int'(slot) / POOL_STRIDE) * POOL_SLOTS + (int'(slot) % POOL_STRIDE);
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int unsigned word = 0; word < BEAT_W / 32; word++) begin
      beat[word*32+:32] = $urandom;
    end
    return beat;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "slv_dbuf_tb: stopping after %0d errors", errors);
    end
  endtask

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Check read data returned the cycle after each grant
  task automatic check_returns();
    for (int unsigned port = 0; port < PORTS; port++) begin
      logic valid;
      dbuf_rdata_t rdata;
      if (port < NUM_HOSTS) begin
        valid = dbuf_hport_rdata_valid[port];
        rdata = dbuf_hport_rdata[port];
      end else begin
        valid = dbuf_mport_rdata_valid[port-NUM_HOSTS];
        rdata = dbuf_mport_rdata[port-NUM_HOSTS];
      end
      if (valid != return_due[port]) begin
        fail($sformatf("requester %0d rdata_valid %0b, expected %0b", port, valid, return_due[port]
             ));
      end else if (valid) begin
        beats_checked++;
        if (rdata.data !== return_data[port]) begin
          fail($sformatf("requester %0d read data mismatch", port));
        end
        if (rdata.poison !== return_poison[port]) begin
          fail(
              $sformatf(
              "requester %0d read poison %0b, expected %0b", port, rdata.poison, return_poison[port]
              ));
        end
      end
      return_due[port] = 1'b0;
    end
  endtask

  // Check error records against the model
  task automatic check_records();
    int found;
    if (!dbuf_ras_error_valid) return;
    found = -1;
    for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
      if (model_allocated[slot] && model_record_due[slot] && !model_record_seen[slot] &&
          (model_host[slot] == int'(dbuf_ras_error.host)) &&
          (model_tag[slot] == int'(dbuf_ras_error.tag))) begin
        found = slot;
      end
    end
    if (dbuf_ras_error.code != ERR_POISON_READ) begin
      fail($sformatf("error record code %0d", dbuf_ras_error.code));
    end else if (found < 0) begin
      fail($sformatf(
           "unexpected poison record host %0d tag %0d", dbuf_ras_error.host, dbuf_ras_error.tag));
    end else begin
      model_record_seen[found]  = 1'b1;
      model_record_cycle[found] = cycle;
      records_seen++;
    end
  endtask

  // Check the slot offers, which leave out the grant recorded in this cycle
  task automatic check_offers();
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      int lowest;
      lowest = -1;
      for (int unsigned local_slot = 0; local_slot < POOL_SLOTS; local_slot++) begin
        if ((lowest < 0) && !model_allocated[pipe*POOL_SLOTS+local_slot]) begin
          lowest = pipe * POOL_SLOTS + local_slot;
        end
      end
      if (lowest < 0) pool_full_cycles++;
      if (dbuf_qos_slot_valid[pipe] != (lowest >= 0)) begin
        fail($sformatf("pipe %0d slot offer valid %0b", pipe, dbuf_qos_slot_valid[pipe]));
      end else if ((lowest >= 0) && (dbuf_qos_slot[pipe] != global_slot(lowest))) begin
        fail($sformatf(
             "pipe %0d offers slot %0h, lowest free is %0h",
             pipe,
             dbuf_qos_slot[pipe],
             global_slot(
                 lowest
             )
             ));
      end
    end
  endtask

  // Check slot state and status outputs
  task automatic check_state();
    logic busy_now[NUM_HOSTS];

    for (int unsigned host = 0; host < NUM_HOSTS; host++) busy_now[host] = 1'b0;

    for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
      logic ready;
      ready = model_allocated[slot] && (model_written[slot] == 2'b11);
      if (dbuf_mport_slot_ready[global_slot(slot)] != ready) begin
        fail($sformatf(
             "slot %0h ready %0b, expected %0b",
             global_slot(
                 slot
             ),
             dbuf_mport_slot_ready[global_slot(
                 slot
             )],
             ready
             ));
      end
      if (model_allocated[slot] && (dbuf_mport_slot_poison[global_slot(
              slot
          )] != model_poison[slot])) begin
        fail($sformatf(
             "slot %0h poison %0b, expected %0b",
             global_slot(
                 slot
             ),
             dbuf_mport_slot_poison[global_slot(
                 slot
             )],
             model_poison[slot]
             ));
      end
      // The buffer records a grant a cycle after it, and busy follows a cycle after that
      if (model_allocated[slot] && (model_grant_cycle[slot] + 1 != cycle)) begin
        busy_now[model_host[slot]] = 1'b1;
      end
    end

    for (int unsigned slot = 0; slot < GLOBAL_SLOTS; slot++) begin
      if ((int'(slot) % POOL_STRIDE >= POOL_SLOTS || slot / POOL_STRIDE >= NUM_PIPES) &&
          dbuf_mport_slot_ready[slot]) begin
        fail($sformatf("slot index %0h outside every pool shows ready", slot));
      end
    end

    // Busy may trail the last free by one cycle
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (busy_now[host] && !dbuf_hport_busy[host]) begin
        fail($sformatf("host %0d holds slots but busy is low", host));
      end
      if (dbuf_hport_busy[host] && !busy_now[host] && !model_busy_previous[host]) begin
        fail($sformatf("host %0d busy without slots", host));
      end
      model_busy_previous[host] = busy_now[host];
    end

    // Accumulate registered free counts
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        counted_free[pipe][host] += dbuf_qos_slot_free_count[pipe][host];
        if (counted_free[pipe][host] > expected_free[pipe][host]) begin
          fail($sformatf(
               "pipe %0d host %0d counted %0d frees, model has %0d",
               pipe,
               host,
               counted_free[pipe][host],
               expected_free[pipe][host]
               ));
        end
      end
    end
  endtask

  // Check DRS offers and take some of them
  task automatic drive_drs();
    logic [NUM_HOSTS-1:0] new_offer;
    logic [NUM_HOSTS-1:0] ready;

    // Find the offers loaded this cycle
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      new_offer[host] = dbuf_hport_drs_valid[host] && !offer_valid_previous[host];
    end

    // Find each host's lines due for an offer, two cycles after the last beat or the cycle
    // after the poison record
    ready = '0;
    for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
      if (model_allocated[slot] && model_read[slot] && !model_taken[slot] &&
          (model_written[slot] == 2'b11) &&
          (model_poison[slot] ? model_record_seen[slot] && (cycle >= model_record_cycle[slot] + 1) :
                                (cycle >= model_complete_cycle[slot] + 2))) begin
        ready[model_host[slot]] = 1'b1;
      end
    end

    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      logic lane_busy;
      hport_dbuf_drs_take[host] = 1'b0;

      // Offer a due line except in the cycle after a take, when the offer register refills.
      // Odd and even hosts have a pick lane each, so a line may also wait while its lane's
      // pick goes to another host of the same lane, and an even host's line while the poison
      // record borrows the even lane's read.
      lane_busy = ((host % 2) == 0) && dbuf_ras_error_valid;
      for (int unsigned other = 0; other < NUM_HOSTS; other++) begin
        lane_busy |= (other != host) && ((other % 2) == (host % 2)) && new_offer[other];
      end
      if (ready[host] && !lane_busy && !dbuf_hport_drs_valid[host] && !take_previous[host]) begin
        fail($sformatf("host %0d has a complete line but no DRS offer", host));
      end

      // Hold an offer until it is taken
      if (offer_valid_previous[host] && !take_previous[host] &&
          (!dbuf_hport_drs_valid[host] || (dbuf_hport_drs[host] != offer_previous[host]))) begin
        fail($sformatf("host %0d withdrew or changed its DRS offer before the take", host));
      end

      if (dbuf_hport_drs_valid[host]) begin
        int unsigned slot;
        slot = pool_slot(dbuf_hport_drs[host].slot);
        if (slot >= DBUF_SLOTS || !model_allocated[slot] || !model_read[slot]) begin
          fail($sformatf(
               "host %0d offered slot %0h that holds no read", host, dbuf_hport_drs[host].slot));
        end else if (model_host[slot] != host) begin
          fail($sformatf(
               "host %0d offered slot %0h of host %0d",
               host,
               dbuf_hport_drs[host].slot,
               model_host[slot]
               ));
        end else if (model_written[slot] != 2'b11) begin
          fail($sformatf("host %0d offered incomplete slot %0h", host, dbuf_hport_drs[host].slot));
        end else if (model_taken[slot]) begin
          fail($sformatf("host %0d offered slot %0h again", host, dbuf_hport_drs[host].slot));
        end else if (model_tag[slot] != int'(dbuf_hport_drs[host].tag) ||
                     model_poison[slot] != dbuf_hport_drs[host].poison) begin
          fail($sformatf(
               "host %0d offer of slot %0h carries tag %0d poison %0b",
               host,
               dbuf_hport_drs[host].slot,
               dbuf_hport_drs[host].tag,
               dbuf_hport_drs[host].poison
               ));
        end else if (model_poison[slot] && !model_record_seen[slot]) begin
          fail($sformatf(
               "host %0d offered poisoned slot %0h before its record",
               host,
               dbuf_hport_drs[host].slot
               ));
        end else if (chance(take_percent)) begin
          hport_dbuf_drs_take[host] = 1'b1;
        end
      end
      offer_valid_previous[host] = dbuf_hport_drs_valid[host];
      offer_previous[host] = dbuf_hport_drs[host];
      take_previous[host] = hport_dbuf_drs_take[host];
    end
  endtask

  // Record last cycle's grants like the grant stage, and release slots like the trackers
  task automatic drive_pools();
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      qos_dbuf_alloc_valid[pipe]   = grant_pending[pipe];
      qos_dbuf_alloc[pipe]         = grant_record[pipe];
      grant_pending[pipe]          = 1'b0;
      trk_dbuf_release_valid[pipe] = 1'b0;
      trk_dbuf_release_slot[pipe]  = '0;

      if (release_queue[pipe].size() > 0 && release_queue[pipe][0].due <= cycle) begin
        trk_dbuf_release_valid[pipe] = 1'b1;
        trk_dbuf_release_slot[pipe]  = global_slot(release_queue[pipe][0].slot);
      end
    end
  endtask

  // Grant a request on the slot offered in this cycle
  task automatic grant_slots();
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (traffic_on && dbuf_qos_slot_valid[pipe] && (force_alloc || chance(load_percent))) begin
        int unsigned host;
        int tag;
        host = $urandom_range(NUM_HOSTS - 1);
        tag  = -1;
        for (int unsigned attempt = 0; attempt < 4 && tag < 0; attempt++) begin
          int unsigned candidate;
          candidate = $urandom_range(NUM_TAGS - 1);
          if (!model_tag_used[host][candidate]) tag = candidate;
        end
        if (tag >= 0) begin
          grant_pending[pipe]     = 1'b1;
          grant_record[pipe].slot = dbuf_qos_slot[pipe];
          grant_record[pipe].host = HOST_W'(host);
          grant_record[pipe].tag  = TAG_W'(tag);
          grant_record[pipe].read = chance(50);
          model_grant(pipe);
        end
      end
    end
  endtask

  task automatic model_grant(input int unsigned pipe);
    begin
      int unsigned slot;
      int unsigned host;
      slot = pool_slot(grant_record[pipe].slot);
      host = grant_record[pipe].host;
      allocations++;
      progress                                     = 1'b1;
      model_allocated[slot]                        = 1'b1;
      model_read[slot]                             = grant_record[pipe].read;
      model_host[slot]                             = host;
      model_tag[slot]                              = grant_record[pipe].tag;
      model_written[slot]                          = 2'b00;
      model_poison[slot]                           = 1'b0;
      model_taken[slot]                            = 1'b0;
      model_record_due[slot]                       = 1'b0;
      model_record_seen[slot]                      = 1'b0;
      model_refused[slot]                          = 1'b0;
      model_release_wait[slot]                     = 1'b0;
      model_grant_cycle[slot]                      = cycle;
      model_tag_used[host][grant_record[pipe].tag] = 1'b1;

      if (chance(8)) begin
        // Release a refused request a few cycles after its grant, unwritten if a read, while
        // the host port may still copy it if a write
        release_queue[pipe].push_back('{slot: slot, due: cycle + 2 + $urandom_range(3)});
        refusals++;
        model_refused[slot] = 1'b1;
        if (!model_read[slot]) begin
          write_job_t job;
          for (int unsigned index = 0; index < 2; index++) begin
            job.slot   = slot;
            job.beat   = 1'(index);
            job.poison = chance(6);
            job.data   = random_beat();
            write_queue[host].push_back(job);
          end
        end
      end else begin
        int unsigned writer;
        logic reversed;
        write_job_t job;
        // Fill read lines from a memory port in beat order and write lines from their host
        writer   = model_read[slot] ? NUM_HOSTS + $urandom_range(NUM_MPORTS - 1) : host;
        reversed = !model_read[slot] && chance(25);
        for (int unsigned index = 0; index < 2; index++) begin
          job.slot   = slot;
          job.beat   = 1'(index) ^ reversed;
          job.poison = chance(6);
          job.data   = random_beat();
          write_queue[writer].push_back(job);
        end
        // Some write lines are read before their data is in, to test the written check
        if (!model_read[slot] && chance(40)) begin
          int unsigned reader;
          reader = NUM_HOSTS + $urandom_range(NUM_MPORTS - 1);
          read_queue[reader].push_back('{slot: slot, beat: 1'b0, release_slot: 1'b0});
          read_queue[reader].push_back('{slot: slot, beat: 1'b1, release_slot: 1'b1});
          early_reads++;
        end
      end
    end
  endtask

  // Present each requester's head job, holding it until granted
  task automatic drive_ports();
    for (int unsigned port = 0; port < PORTS; port++) begin
      dbuf_write_t write;
      dbuf_read_t  read;
      write = '0;
      read  = '0;
      if (!write_active[port] && write_queue[port].size() > 0 && chance(70)) begin
        write_active[port] = 1'b1;
      end
      if (!read_active[port] && read_queue[port].size() > 0 && chance(70)) begin
        read_active[port] = 1'b1;
      end
      if (write_active[port]) begin
        write.slot   = global_slot(write_queue[port][0].slot);
        write.beat   = write_queue[port][0].beat;
        write.poison = write_queue[port][0].poison;
        write.data   = write_queue[port][0].data;
      end
      if (read_active[port]) begin
        read.slot         = global_slot(read_queue[port][0].slot);
        read.beat         = read_queue[port][0].beat;
        read.release_slot = read_queue[port][0].release_slot;
      end
      if (port < NUM_HOSTS) begin
        hport_dbuf_wr_valid[port] = write_active[port];
        hport_dbuf_wr[port]       = write;
        hport_dbuf_rd_valid[port] = read_active[port];
        hport_dbuf_rd[port]       = read;
      end else begin
        mport_dbuf_wr_valid[port-NUM_HOSTS] = write_active[port];
        mport_dbuf_wr[port-NUM_HOSTS]       = write;
        mport_dbuf_rd_valid[port-NUM_HOSTS] = read_active[port];
        mport_dbuf_rd[port-NUM_HOSTS]       = read;
      end
    end
  endtask

  // Free a slot in the model
  task automatic model_free(input int unsigned slot);
    expected_free[slot/POOL_SLOTS][model_host[slot]]++;
    model_tag_used[model_host[slot]][model_tag[slot]] = 1'b0;
    if (model_record_due[slot] && !model_record_seen[slot]) begin
      fail($sformatf("slot %0h freed before its poison record", global_slot(slot)));
    end
    model_allocated[slot] = 1'b0;
    model_written[slot]   = 2'b00;
    model_poison[slot]    = 1'b0;
  endtask

  // Apply the handshakes of the coming edge to the model
  task automatic sample_handshakes();
    progress = 1'b0;

    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (trk_dbuf_release_valid[pipe]) begin
        int unsigned slot;
        slot = release_queue[pipe][0].slot;
        void'(release_queue[pipe].pop_front());
        progress = 1'b1;
        // A write line still being filled is freed by its last beat
        if (!model_read[slot] && (model_written[slot] != 2'b11)) model_release_wait[slot] = 1'b1;
        else model_free(slot);
      end
    end

    // Reads see the slot as it was before this edge's writes
    for (int unsigned port = 0; port < PORTS; port++) begin
      logic ready;
      ready = (port < NUM_HOSTS) ? dbuf_hport_rd_ready[port] : dbuf_mport_rd_ready[port-NUM_HOSTS];
      if (ready && !read_active[port]) begin
        fail($sformatf("requester %0d read ready without a request", port));
      end else if (ready) begin
        read_job_t job;
        job = read_queue[port].pop_front();
        read_active[port] = 1'b0;
        progress = 1'b1;
        if (!model_allocated[job.slot] || !model_written[job.slot][job.beat]) begin
          fail($sformatf(
               "requester %0d granted unwritten slot %0h beat %0d",
               port,
               global_slot(
                   job.slot
               ),
               job.beat
               ));
        end
        return_due[port]    = 1'b1;
        return_data[port]   = model_data[job.slot][job.beat];
        return_poison[port] = model_poison[job.slot];
        if (job.release_slot) begin
          lines_read++;
          model_free(job.slot);
        end
      end
    end

    for (int unsigned port = 0; port < PORTS; port++) begin
      logic ready;
      ready = (port < NUM_HOSTS) ? dbuf_hport_wr_ready[port] : dbuf_mport_wr_ready[port-NUM_HOSTS];
      if (ready && !write_active[port]) begin
        fail($sformatf("requester %0d write ready without a request", port));
      end else if (ready) begin
        write_job_t job;
        job = write_queue[port].pop_front();
        write_active[port] = 1'b0;
        progress = 1'b1;
        if (!model_allocated[job.slot] || model_written[job.slot][job.beat]) begin
          fail($sformatf(
               "testbench wrote slot %0h beat %0d out of turn", global_slot(job.slot), job.beat));
        end
        model_written[job.slot][job.beat] = 1'b1;
        model_data[job.slot][job.beat] = job.data;
        model_poison[job.slot] |= job.poison;
        if (model_written[job.slot] == 2'b11) begin
          lines_written++;
          model_complete_cycle[job.slot] = cycle;
          if (model_read[job.slot] && model_poison[job.slot]) begin
            model_record_due[job.slot] = 1'b1;
            records_due++;
          end
          if (model_poison[job.slot]) poisoned_lines++;
          // A refused write line whose release came first is freed by this beat
          if (model_release_wait[job.slot]) begin
            model_free(job.slot);
          end else if (!model_read[job.slot] && !model_refused[job.slot]) begin
            // Write lines not yet queued for reading go to a memory port now
            int unsigned reader;
            logic queued;
            queued = 1'b0;
            for (int unsigned other = NUM_HOSTS; other < PORTS; other++) begin
              foreach (read_queue[other][index]) begin
                if (read_queue[other][index].slot == job.slot) queued = 1'b1;
              end
            end
            if (!queued) begin
              reader = NUM_HOSTS + $urandom_range(NUM_MPORTS - 1);
              read_queue[reader].push_back('{slot: job.slot, beat: 1'b0, release_slot: 1'b0});
              read_queue[reader].push_back('{slot: job.slot, beat: 1'b1, release_slot: 1'b1});
            end
          end
        end
      end
    end

    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (hport_dbuf_drs_take[host]) begin
        int unsigned slot;
        slot = pool_slot(dbuf_hport_drs[host].slot);
        model_taken[slot] = 1'b1;
        progress = 1'b1;
        read_queue[host].push_back('{slot: slot, beat: 1'b0, release_slot: 1'b0});
        read_queue[host].push_back('{slot: slot, beat: 1'b1, release_slot: 1'b1});
      end
    end

    if (dbuf_ras_error_valid) progress = 1'b1;
  endtask

  function automatic int unsigned allocated_count();
    int unsigned count;
    count = 0;
    for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) count += model_allocated[slot];
    return count;
  endfunction

  function automatic logic work_left();
    logic left;
    left = 1'b0;
    for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) left |= model_allocated[slot];
    for (int unsigned port = 0; port < PORTS; port++) begin
      left |= (write_queue[port].size() > 0) || (read_queue[port].size() > 0);
    end
    return left;
  endfunction

  // Check the last edge, drive, then record this edge's handshakes
  task automatic run_cycle();
    check_returns();
    check_records();
    check_state();
    drive_drs();
    drive_pools();
    drive_ports();
    #1;
    check_offers();
    sample_handshakes();
    grant_slots();
    idle_cycles = progress ? 0 : idle_cycles + 1;
    if (idle_cycles > IDLE_LIMIT) begin
      $fatal(1, "slv_dbuf_tb: watchdog, no handshake for %0d cycles at cycle %0d", IDLE_LIMIT,
             cycle);
    end
    cycle++;
  endtask

  task automatic step();
    @(negedge clk);
    run_cycle();
  endtask

  // Clear the model and the agents
  task automatic clear_model();
    for (int unsigned slot = 0; slot < DBUF_SLOTS; slot++) begin
      model_allocated[slot]    = 1'b0;
      model_read[slot]         = 1'b0;
      model_host[slot]         = 0;
      model_tag[slot]          = 0;
      model_written[slot]      = 2'b00;
      model_poison[slot]       = 1'b0;
      model_taken[slot]        = 1'b0;
      model_record_due[slot]   = 1'b0;
      model_record_seen[slot]  = 1'b0;
      model_refused[slot]      = 1'b0;
      model_release_wait[slot] = 1'b0;
      model_grant_cycle[slot]  = 0;
    end
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      model_busy_previous[host] = 1'b0;
      offer_valid_previous[host] = 1'b0;
      offer_previous[host] = '0;
      take_previous[host] = 1'b0;
      for (int unsigned tag = 0; tag < NUM_TAGS; tag++) model_tag_used[host][tag] = 1'b0;
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      write_active[port] = 1'b0;
      read_active[port]  = 1'b0;
      return_due[port]   = 1'b0;
      write_queue[port].delete();
      read_queue[port].delete();
    end
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      grant_pending[pipe] = 1'b0;
      grant_record[pipe]  = '0;
      release_queue[pipe].delete();
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        expected_free[pipe][host] = 0;
        counted_free[pipe][host]  = 0;
      end
    end

    // Forget poison records that a reset discards
    records_due = records_seen;
  endtask

  // Drive idle inputs
  task automatic drive_idle();
    qos_dbuf_alloc_valid   = '0;
    qos_dbuf_alloc         = '0;
    trk_dbuf_release_valid = '0;
    trk_dbuf_release_slot  = '0;
    hport_dbuf_wr_valid    = '0;
    hport_dbuf_wr          = '0;
    hport_dbuf_rd_valid    = '0;
    hport_dbuf_rd          = '0;
    mport_dbuf_wr_valid    = '0;
    mport_dbuf_wr          = '0;
    mport_dbuf_rd_valid    = '0;
    mport_dbuf_rd          = '0;
    hport_dbuf_drs_take    = '0;
  endtask

  // Reset in mid-traffic and allocate in the first cycle after it
  task automatic reset_midway();
    @(negedge clk);
    $display("cycle %0d: reset with %0d slots allocated", cycle, allocated_count());
    rst_n = 1'b0;
    clear_model();
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    force_alloc = 1'b1;
    run_cycle();
    force_alloc = 1'b0;
    if (grant_pending[0] == 1'b0 && grant_pending[NUM_PIPES-1] == 1'b0) begin
      fail("no grant in the first cycle after reset");
    end
    resets_done++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 20000;
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 70;
    if (!$value$plusargs("take=%d", take_percent)) take_percent = 60;
    if (!$value$plusargs("reset_at=%d", reset_cycle)) reset_cycle = NO_RESET;
    void'($urandom(seed));
    $display("slv_dbuf_tb: %0d slots, %0d banks, %0d pipes, %0d hosts, %0d memory ports, seed %0d",
             DBUF_SLOTS, DBUF_BANKS, NUM_PIPES, NUM_HOSTS, NUM_MPORTS, seed);

    clear_model();
    cycle            = 0;
    errors           = 0;
    idle_cycles      = 0;
    allocations      = 0;
    refusals         = 0;
    lines_written    = 0;
    lines_read       = 0;
    beats_checked    = 0;
    records_seen     = 0;
    records_due      = 0;
    poisoned_lines   = 0;
    early_reads      = 0;
    pool_full_cycles = 0;
    resets_done      = 0;
    force_alloc      = 1'b0;
    traffic_on       = 1'b0;

    // Hold idle inputs through reset
    drive_idle();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run random traffic
    traffic_on = 1'b1;
    while (cycle < traffic_cycles) begin
      if (cycle == reset_cycle) reset_midway();
      else step();
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d allocations, %0d lines written, %0d lines read, %0d beats checked",
                 cycle, allocations, lines_written, lines_read, beats_checked);
      end
    end

    // Drain every slot
    $display("cycle %0d: traffic stopped, draining", cycle);
    traffic_on = 1'b0;
    while (work_left()) step();
    repeat (FREE_LATENCY + 2) step();

    // Check that every slot came back
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (!dbuf_qos_slot_valid[pipe] || (dbuf_qos_slot[pipe] != global_slot(
              pipe * POOL_SLOTS
          ))) begin
        fail($sformatf("pipe %0d pool not empty at the end", pipe));
      end
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (counted_free[pipe][host] != expected_free[pipe][host]) begin
          fail($sformatf(
               "pipe %0d host %0d counted %0d frees, expected %0d",
               pipe,
               host,
               counted_free[pipe][host],
               expected_free[pipe][host]
               ));
        end
      end
    end
    if (dbuf_hport_busy != '0) fail($sformatf("busy %b after the drain", dbuf_hport_busy));
    if (records_seen != records_due) begin
      fail($sformatf("%0d poison records seen, %0d expected", records_seen, records_due));
    end
    if ((reset_cycle != NO_RESET) && (resets_done != 1)) fail("the mid-traffic reset did not run");
    if (allocations == 0 || lines_read == 0 || records_due == 0 || early_reads == 0) begin
      fail("traffic did not reach every case");
    end

    $display("cycle %0d: %0d allocations, %0d refused, %0d lines written, %0d lines read", cycle,
             allocations, refusals, lines_written, lines_read);
    $display(
        "cycle %0d: %0d beats checked, %0d poisoned lines, %0d poison records, %0d early reads",
        cycle, beats_checked, poisoned_lines, records_seen, early_reads);
    $display("cycle %0d: a pool was full in %0d pool-cycles", cycle, pool_full_cycles);
    if (errors != 0) begin
      $fatal(1, "slv_dbuf_tb: FAIL with %0d errors", errors);
    end
    $display("PASS: slv_dbuf_tb");
    $finish;
  end

endmodule
