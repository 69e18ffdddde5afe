// Device load seen from the ports

class slv_model_load;
  slv_model_map map;
  slv_model_blocks blocks;
  int num_hosts;
  int block_shift;

  // Load class check
  localparam int HELD_HISTORY = 256;
  bit enabled;
  int lag;
  int thresholds[3];
  bit upper_known;
  int checked[4];
  int failures;
  longint worst_cycle;
  string worst_text;

  // Requests accepted at the host ports and not yet answered
  int outstanding;
  bit after_reset;

  // Tracker bursts between their address handshake and their last R beat or B
  int in_flight;
  int read_owner[longint];
  int write_owner[longint];

  // Bursts of one host and pipeline in memory
  int host_in_flight[MAX_HOSTS][MAX_PIPES];
  int host_peak[MAX_HOSTS][MAX_PIPES];

  // Bursts of each host sent to memory since the start, and the sends of one watched host
  longint host_bursts[MAX_HOSTS];
  int watch_host;
  typedef struct {
    int port;
    longint addr;
    longint cycle;
  } burst_t;
  burst_t watched[$];

  // Bounds of each recent cycle, oldest first
  typedef struct {
    longint cycle;
    int low_min;
    int high_max;
    int low_end;
    int high_end;
  } span_t;
  span_t spans[$];

  function new(slv_model_map map, slv_model_blocks blocks, int num_hosts, int block_shift);
    this.map = map;
    this.blocks = blocks;
    this.num_hosts = num_hosts;
    this.block_shift = block_shift;
    enabled = 1'b0;
    lag = 4;
    thresholds = '{32, 64, 96};
    watch_host = -1;
    foreach (host_bursts[host]) host_bursts[host] = 0;
    failures = 0;
    worst_text = "";
    foreach (checked[index]) checked[index] = 0;
    reset();
  endfunction

  function void reset();
    outstanding = 0;
    after_reset = 1'b1;
    in_flight = 0;
    upper_known = 1'b1;
    read_owner.delete();
    write_owner.delete();
    spans.delete();
    clear_peaks();
    foreach (host_in_flight[host, pipe]) host_in_flight[host][pipe] = 0;
  endfunction

  function void clear_peaks();
    foreach (host_peak[host, pipe]) host_peak[host][pipe] = 0;
  endfunction

  function int class_of(int occupancy);
    int load_class;
    load_class = 0;
    foreach (thresholds[level]) if (occupancy >= thresholds[level]) load_class = level + 1;
    return load_class;
  endfunction

  function int low_now();
    return in_flight;
  endfunction

  // Every entry in use belongs to an unanswered request, and a queued memory request holds an
  // entry that is not in memory, so entries plus queued requests stay below 2 x outstanding
  // minus the bursts in memory
  function int high_now();
    if (!upper_known) return 1 << 20;
    return 2 * outstanding - in_flight;
  endfunction

  // Fold the bounds after a change into the span of its cycle
  function void note(longint now);
    span_t span;
    int low;
    int high;
    low = low_now();
    high = high_now();
    if (spans.size() > 0 && spans[$].cycle == now) begin
      if (low < spans[$].low_min) spans[$].low_min = low;
      if (high > spans[$].high_max) spans[$].high_max = high;
      spans[$].low_end = low;
      spans[$].high_end = high;
      return;
    end
    span.cycle = now;
    span.low_min = low;
    span.high_max = high;
    if (spans.size() > 0) begin
      if (spans[$].low_end < span.low_min) span.low_min = spans[$].low_end;
      if (spans[$].high_end > span.high_max) span.high_max = spans[$].high_end;
    end
    span.low_end = low;
    span.high_end = high;
    spans.push_back(span);

    // Keep one span older than the window, for the value in force at its start. The window
    // of a response that its link held reaches back to the cycle it was first offered.
    while (spans.size() > 2 && spans[1].cycle < now - lag - HELD_HISTORY - 1)
      void'(spans.pop_front());
  endfunction

  // Bounds over the cycles from first - lag to now
  function void window(longint first, longint now, output int low, output int high);
    low = low_now();
    high = high_now();
    for (int index = spans.size() - 1; index >= 0; index--) begin
      if (spans[index].cycle >= first - lag) begin
        if (spans[index].low_min < low) low = spans[index].low_min;
        if (spans[index].high_max > high) high = spans[index].high_max;
      end else begin
        if (spans[index].low_end < low) low = spans[index].low_end;
        if (spans[index].high_end > high) high = spans[index].high_end;
        break;
      end
    end
  endfunction

  // Host requests
  function void on_request(longint now);
    outstanding++;
    after_reset = 1'b0;
    note(now);
  endfunction

  function string check(slv_model_txn txn, bit drs, longint now);
    int low;
    int high;
    int low_class;
    int high_class;
    int seen;
    longint first;
    check = "";
    if (!enabled) return check;

    // A message that waits for the link's ready keeps the class it was offered with
    first = now;
    if (txn.resp_offer_cycle > 0 && txn.resp_offer_cycle < now)
      first = (txn.resp_offer_cycle < now - HELD_HISTORY) ? now - HELD_HISTORY
                                                          : txn.resp_offer_cycle;
    window(first, now, low, high);
    low_class = class_of(low);
    high_class = class_of(high);
    seen = int'(txn.resp_load_class);
    checked[seen]++;
    if (seen >= low_class && seen <= high_class) return check;
    failures++;
    check = $sformatf("%0s: %0s at cycle %0d (offered at %0d) carries load class %0d, but between cycles %0d and %0d %0d to %0s tracker bursts were in memory with %0d requests outstanding, so the class must lie in %0d..%0d (thresholds %0d, %0d, %0d)",
                      txn.describe(), drs ? "DRS" : "NDR", now, first, seen, first - lag, now, low,
                      upper_known ? $sformatf("%0d", high) : "any number of", outstanding,
                      low_class, high_class, thresholds[0], thresholds[1], thresholds[2]);
    worst_cycle = now;
    worst_text = check;
  endfunction

  function void on_response(longint now);
    outstanding--;
    note(now);
  endfunction

  // A port reset leaves requests in the device whose end the ports do not show. The host
  // models settle a global reset before any new request, and the device is then empty.
  function void on_abandon(longint now);
    if (after_reset) return;
    outstanding--;
    upper_known = 1'b0;
    note(now);
  endfunction

  // Host and pipeline of a burst, or -1 for a line of no single owner
  function void owner_of(int port, longint addr, output int host, output int pipe);
    longint dpa_line;
    longint offset;
    int block;
    bit [MAX_HOSTS-1:0] owners;
    host = -1;
    pipe = 0;
    dpa_line = map.to_device(port, addr);
    block = int'(dpa_line >> (block_shift - LINE_SHIFT));
    if (block >= NUM_BLOCKS) return;
    owners = blocks.owners[block];
    if ($countones(owners) != 1) return;
    for (int index = 0; index < MAX_HOSTS; index++) if (owners[index]) host = index;
    offset = dpa_line & ((longint'(1) << (block_shift - LINE_SHIFT)) - 1);
    pipe = $countones(offset) % 2;
  endfunction

  // Memory port bursts
  function void on_issue(int port, bit [AXI_ID_W-1:0] id, longint addr, bit ras, bit write,
                         longint now);
    longint key;
    int host;
    int pipe;
    if (ras) return;
    key = (longint'(port) << AXI_ID_W) | longint'(id);
    owner_of(port, addr, host, pipe);
    if (write) write_owner[key] = host * MAX_PIPES + pipe;
    else read_owner[key] = host * MAX_PIPES + pipe;
    in_flight++;
    if (host >= 0) begin
      host_bursts[host]++;
      if (host == watch_host) watched.push_back('{port, addr, now});
      host_in_flight[host][pipe]++;
      if (host_in_flight[host][pipe] > host_peak[host][pipe])
        host_peak[host][pipe] = host_in_flight[host][pipe];
    end
    note(now);
  endfunction

  function void on_complete(int port, bit [AXI_ID_W-1:0] id, bit write, longint now);
    longint key;
    int owner;
    key = (longint'(port) << AXI_ID_W) | longint'(id);
    if (write ? !write_owner.exists(key) : !read_owner.exists(key)) return;
    owner = write ? write_owner[key] : read_owner[key];
    if (write) write_owner.delete(key);
    else read_owner.delete(key);
    in_flight--;
    if (owner >= 0) host_in_flight[owner / MAX_PIPES][owner % MAX_PIPES]--;
    note(now);
  endfunction

  function void summary();
    if (!enabled) return;
    $display("  load class checks: %0d, %0d, %0d and %0d responses of classes 0 to 3, %0d outside the bounds, window %0d cycles",
             checked[0], checked[1], checked[2], checked[3], failures, lag);
  endfunction
endclass
