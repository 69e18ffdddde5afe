// AXI4 memory model

module slv_tb_mem
  import slv_pkg::*;
  import slv_model_pkg::*;
  import slv_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic    aw_valid,
    output logic    aw_ready,
    input  axi_ax_t aw,
    input  logic    w_valid,
    output logic    w_ready,
    input  axi_w_t  w,
    output logic    b_valid,
    input  logic    b_ready,
    output axi_b_t  b,
    input  logic    ar_valid,
    output logic    ar_ready,
    input  axi_ax_t ar,
    output logic    r_valid,
    input  logic    r_ready,
    output axi_r_t  r
);

  typedef struct {
    bit [AXI_ID_W-1:0] id;
    longint addr;
    longint due;
    slv_line_t data;
    bit [1:0] error_beats;
  } read_t;

  typedef struct {
    bit [AXI_ID_W-1:0] id;
    longint addr;
    bit poison;
    longint due;
    slv_line_t data;
    bit have_data;
  } write_t;

  slv_tb_rng rng;

  // Sparse storage: an absent line reads as zeros, or as stale data with the fill on
  slv_line_t storage[longint];
  bit poisoned[longint];

  read_t reads[$];
  write_t writes[$];
  write_t responses[$];
  bit [BEAT_W-1:0] w_data[$];
  bit w_last[$];
  int read_ids[bit [AXI_ID_W-1:0]];
  int write_ids[bit [AXI_ID_W-1:0]];
  int lines_reading[longint];
  int lines_writing[longint];

  read_t burst;
  bit burst_second;
  write_t response;
  bit in_reset;
  bit ar_was_waiting;
  axi_ax_t ar_last;
  bit aw_was_waiting;
  axi_ax_t aw_last;
  bit w_was_waiting;
  axi_w_t w_seen;
  bit bus_to_w;

  initial in_reset = 1'b1;

  function automatic void fail(string text);
    model.error($sformatf("memory port %0d at cycle %0d: %0s", PORT, cycle, text));
  endfunction

  // Fields that every burst must carry
  function automatic void check_burst(string name, axi_ax_t ax, bit write);
    if (ax.len != AXI_LEN_LINE) fail($sformatf("%0s len %0d", name, ax.len));
    if (ax.size != AXI_SIZE_32B) fail($sformatf("%0s size %0d", name, ax.size));
    if (ax.burst != AXI_BURST_INCR) fail($sformatf("%0s burst type %0d", name, ax.burst));
    if (ax.addr[LINE_SHIFT-1:0] != '0) fail($sformatf("%0s address 0x%0h not line aligned", name, ax.addr));
    if (ax.cache != 4'b0011 || ax.prot != '0 || ax.qos != '0 || ax.lock != 1'b0)
      fail($sformatf("%0s cache %0h prot %0h qos %0h lock %0h", name, ax.cache, ax.prot,
                     ax.qos, ax.lock));
    if (!write && ax.user != '0) fail($sformatf("%0s user %0h", name, ax.user));
  endfunction

  function automatic int pick_ready_read();
    int choices[$];
    if (cycle + 2 < mem_ctl.r_hold_until[PORT]) return -1;
    foreach (reads[i]) begin
      if (reads[i].due <= cycle) begin
        bit older;
        older = 1'b0;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1'b1;
        if (!older) choices.push_back(i);
        if (mem_ctl.in_order) break;
      end
    end
    if (choices.size() == 0) return -1;
    if (choices.size() < 2 && rng.percent(mem_ctl.gap_percent)) return -1;
    return choices[rng.below(choices.size())];
  endfunction

  function automatic int pick_ready_write();
    int choices[$];
    if (cycle + 1 < mem_ctl.b_hold_until[PORT]) return -1;
    foreach (responses[i]) begin
      if (responses[i].due <= cycle) begin
        bit older;
        older = 1'b0;
        for (int j = 0; j < i; j++) if (responses[j].id == responses[i].id) older = 1'b1;
        if (!older) choices.push_back(i);
        if (mem_ctl.in_order) break;
      end
    end
    if (choices.size() == 0) return -1;
    if (choices.size() < 2 && rng.percent(mem_ctl.gap_percent)) return -1;
    return choices[rng.below(choices.size())];
  endfunction

  always @(posedge clk) begin
    longint line;
    int index;
    if (rng == null) rng = new(seed, 1000 + PORT);

    if (!rst_n) begin
      // Drop every burst in flight and keep the contents if asked
      if (!in_reset && !mem_ctl.keep_on_reset) begin
        storage.delete();
        poisoned.delete();
      end
      in_reset = 1'b1;
      reads.delete();
      writes.delete();
      responses.delete();
      w_data.delete();
      w_last.delete();
      read_ids.delete();
      write_ids.delete();
      lines_reading.delete();
      lines_writing.delete();
      burst_second = 1'b0;
      ar_was_waiting = 1'b0;
      aw_was_waiting = 1'b0;
      w_was_waiting = 1'b0;
      bus_to_w = 1'b0;
      mem_ctl.outstanding[PORT] = 0;
      mem_ctl.responses_waiting[PORT] = 0;
      mem_ctl.reads_waiting[PORT] = 0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      ar_ready <= 1'b0;
      b_valid <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      in_reset = 1'b0;

      // Take the lines a test placed for this port
      if (mem_ctl.preload.num() > 0) begin
        longint placed[$];
        foreach (mem_ctl.preload[key]) if (int'(key >> 40) == PORT) placed.push_back(key);
        foreach (placed[i]) begin
          storage[placed[i] & ((longint'(1) << 40) - 1)] = mem_ctl.preload[placed[i]];
          mem_ctl.preload.delete(placed[i]);
        end
      end

      // Note the first cycle of each sanitize AW offer
      if (mem_ctl.keep_sanitize_offers && aw_valid && aw.id[ID_RAS_BIT] && !aw_was_waiting)
        mem_ctl.sanitize_offers.push_back('{cycle: cycle, port: PORT, addr: longint'(aw.addr)});

      // Valid and payload stay until the handshake
      if (ar_was_waiting && (!ar_valid || ar != ar_last)) fail("AR changed before its handshake");
      if (aw_was_waiting && (!aw_valid || aw != aw_last)) fail("AW changed before its handshake");
      if (w_was_waiting && (!w_valid || w != w_seen)) fail("W changed before its handshake");
      ar_was_waiting = ar_valid && !ar_ready;
      aw_was_waiting = aw_valid && !aw_ready;
      w_was_waiting = w_valid && !w_ready;
      ar_last = ar;
      aw_last = aw;
      w_seen = w;

      // Read address: the data is taken now
      if (ar_valid && ar_ready) begin
        read_t entry;
        check_burst("AR", ar, 1'b0);
        // Scrub and sanitize IDs carry no entry or slot, so only theirs may repeat
        if (read_ids.exists(ar.id) && !ar.id[ID_RAS_BIT])
          fail($sformatf("AR ID 0x%0h reused before its completion", ar.id));
        read_ids[ar.id] = read_ids.exists(ar.id) ? read_ids[ar.id] + 1 : 1;
        line = longint'(ar.addr) >> LINE_SHIFT;
        entry.id = ar.id;
        entry.addr = longint'(ar.addr);
        entry.due = cycle + mem_ctl.latency;
        entry.data = storage.exists(line) ? storage[line] : mem_ctl.unwritten(PORT, line);
        entry.error_beats = 2'b00;
        if (poisoned.exists(line) || model.read_error_lines.exists(channel_key(PORT, line))) begin
          entry.error_beats = 2'(rng.range(1, 3));
          if (mem_ctl.error_beats != 0) entry.error_beats = 2'(mem_ctl.error_beats);
        end
        if (ar.id[ID_RAS_BIT]) mem_ctl.scrub_reads++;
        else mem_ctl.reads[PORT]++;
        if (entry.error_beats != 0 && !ar.id[ID_RAS_BIT]) mem_ctl.read_errors++;
        mem_ctl.last_ar_cycle = cycle;
        mem_ctl.outstanding[PORT]++;
        model.on_mem_read(PORT, entry.addr, ar.id[ID_RAS_BIT], cycle);
        if (ar.id[ID_RAS_BIT]) model.ras.on_scrub_read(PORT, entry.addr, entry.error_beats != 0, cycle);
        model.load.on_issue(PORT, ar.id, entry.addr, ar.id[ID_RAS_BIT], 1'b0, cycle);
        if (!ar.id[ID_RAS_BIT]) begin
          if (mem_ctl.check_line_overlap && lines_writing.exists(line)) begin
            mem_ctl.line_overlaps++;
            fail($sformatf("AR of channel address 0x%0h while a write of that line is outstanding",
                           ar.addr));
          end
          lines_reading[line] = lines_reading.exists(line) ? lines_reading[line] + 1 : 1;
        end
        reads.push_back(entry);
      end

      // Write address and data, paired in order
      if (aw_valid && aw_ready) begin
        write_t entry;
        check_burst("AW", aw, 1'b1);
        if (write_ids.exists(aw.id) && !aw.id[ID_RAS_BIT])
          fail($sformatf("AW ID 0x%0h reused before its completion", aw.id));
        write_ids[aw.id] = write_ids.exists(aw.id) ? write_ids[aw.id] + 1 : 1;
        entry.id = aw.id;
        entry.addr = longint'(aw.addr);
        entry.poison = aw.user[0];
        entry.have_data = 1'b0;
        line = entry.addr >> LINE_SHIFT;
        if (!aw.id[ID_RAS_BIT]) begin
          if (mem_ctl.check_line_overlap && (lines_writing.exists(line) || lines_reading.exists(line))) begin
            mem_ctl.line_overlaps++;
            fail($sformatf("AW of channel address 0x%0h while a %0s of that line is outstanding",
                           aw.addr, lines_writing.exists(line) ? "write" : "read"));
          end
          lines_writing[line] = lines_writing.exists(line) ? lines_writing[line] + 1 : 1;
        end
        mem_ctl.outstanding[PORT]++;
        model.load.on_issue(PORT, aw.id, entry.addr, aw.id[ID_RAS_BIT], 1'b1, cycle);
        writes.push_back(entry);
      end
      if (w_valid && w_ready) begin
        if (w.strb != '1) fail($sformatf("W strobe 0x%0h is not all ones", w.strb));
        w_data.push_back(w.data);
        w_last.push_back(w.last);
      end
      while (writes.size() > 0 && w_data.size() >= 2) begin
        write_t entry;
        entry = writes.pop_front();
        if (w_last[0] || !w_last[1]) fail("W burst is not exactly two beats with last on the second");
        entry.data = {w_data[1], w_data[0]};
        void'(w_data.pop_front());
        void'(w_data.pop_front());
        void'(w_last.pop_front());
        void'(w_last.pop_front());
        entry.due = cycle + mem_ctl.latency;
        responses.push_back(entry);
      end
      if (writes.size() == 0 && w_data.size() > 0 && w_last[0]) fail("W beat with last before any AW");

      // Write response: the write takes effect here
      if (b_valid && b_ready) begin
        bit error;
        line = response.addr >> LINE_SHIFT;
        error = model.write_error_lines.exists(channel_key(PORT, line));
        if (!error) begin
          if (response.data == '0 && !mem_ctl.fill) storage.delete(line);
          else storage[line] = response.data;
          if (response.poison) poisoned[line] = 1'b1;
          else poisoned.delete(line);
        end else begin
          mem_ctl.write_errors++;
        end
        if (response.id[ID_RAS_BIT]) mem_ctl.sanitize_writes++;
        else mem_ctl.writes[PORT]++;
        if (response.id[ID_RAS_BIT] && error) model.ras.on_sanitize_error(PORT, response.addr, cycle);
        if (--write_ids[response.id] == 0) write_ids.delete(response.id);
        if (!response.id[ID_RAS_BIT] && --lines_writing[line] == 0) lines_writing.delete(line);
        if (mem_ctl.first_b_cycle[PORT] < 0) mem_ctl.first_b_cycle[PORT] = cycle;
        if (mem_ctl.keep_completions && !response.id[ID_RAS_BIT])
          mem_ctl.completions.push_back('{cycle: cycle, port: PORT, addr: response.addr, write: 1'b1});
        mem_ctl.outstanding[PORT]--;
        model.on_mem_write(PORT, response.addr, response.data, response.poison, error,
                           response.id[ID_RAS_BIT], cycle);
        model.load.on_complete(PORT, response.id, 1'b1, cycle);
        b_valid <= 1'b0;
      end
      if (!(b_valid && !b_ready)) begin
        index = pick_ready_write();
        if (index >= 0) begin
          response = responses[index];
          responses.delete(index);
          b_valid <= 1'b1;
          b <= '{id: response.id,
                 resp: model.write_error_lines.exists(channel_key(PORT, response.addr >> LINE_SHIFT))
                       ? mem_ctl.error_resp : AXI_RESP_OKAY};
        end else begin
          b_valid <= 1'b0;
        end
      end

      // Read data: both beats back to back
      if (r_valid && r_ready) begin
        if (burst_second) begin
          burst_second = 1'b0;
          if (--read_ids[burst.id] == 0) read_ids.delete(burst.id);
          line = burst.addr >> LINE_SHIFT;
          if (!burst.id[ID_RAS_BIT] && --lines_reading[line] == 0) lines_reading.delete(line);
          if (mem_ctl.first_r_done_cycle[PORT] < 0) mem_ctl.first_r_done_cycle[PORT] = cycle;
          if (mem_ctl.keep_completions && !burst.id[ID_RAS_BIT])
            mem_ctl.completions.push_back('{cycle: cycle, port: PORT, addr: burst.addr, write: 1'b0});
          if (burst.id[ID_RAS_BIT]) model.ras.on_scrub_done(PORT, cycle);
          model.load.on_complete(PORT, burst.id, 1'b0, cycle);
          mem_ctl.outstanding[PORT]--;
          mem_ctl.last_r_cycle = cycle;
        end else begin
          burst_second = 1'b1;
        end
      end

      // Give the data bus to R or W for the next cycle, never both.
      // An R burst keeps the bus from its first beat to its second. Otherwise a due R burst takes
      // it unless W wins its ready roll and has just moved a first beat or waits after an R grant.
      if (r_valid && !r_ready) begin
        w_ready <= 1'b0;
      end else if (burst_second && mem_ctl.r_gap_percent > 0 && rng.percent(mem_ctl.r_gap_percent)) begin
        // Idle cycle between the two beats of a burst, which AXI allows
        r_valid <= 1'b0;
        w_ready <= 1'b0;
      end else if (burst_second) begin
        r_valid <= 1'b1;
        r <= '{id: burst.id, data: burst.data[2*BEAT_W-1:BEAT_W],
               resp: burst.error_beats[1] ? mem_ctl.error_resp : AXI_RESP_OKAY, last: 1'b1};
        w_ready <= 1'b0;
        bus_to_w = 1'b0;
      end else begin
        bit w_offer;
        bit w_open;
        bit w_waiting;
        index = pick_ready_read();
        w_offer = rng.percent(mem_ctl.w_ready_percent);
        w_open = w_valid && w_ready && !w.last;
        w_waiting = w_valid && !w_ready;
        if (index >= 0 && !(w_offer && (w_open || (w_waiting && !bus_to_w)))) begin
          burst = reads[index];
          reads.delete(index);
          r_valid <= 1'b1;
          r <= '{id: burst.id, data: burst.data[BEAT_W-1:0],
                 resp: burst.error_beats[0] ? mem_ctl.error_resp : AXI_RESP_OKAY, last: 1'b0};
          w_ready <= 1'b0;
          bus_to_w = 1'b0;
        end else begin
          r_valid <= 1'b0;
          w_ready <= w_offer;
          if (w_offer) bus_to_w = 1'b1;
        end
      end

      // Random backpressure
      ar_ready <= rng.percent(mem_ctl.ar_ready_percent);
      aw_ready <= rng.percent(mem_ctl.aw_ready_percent);
      mem_ctl.responses_waiting[PORT] = responses.size();
      mem_ctl.reads_waiting[PORT] = reads.size();
    end
  end

endmodule
