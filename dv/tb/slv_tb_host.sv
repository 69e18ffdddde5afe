// Host bus-functional model

module slv_tb_host
  import slv_pkg::*;
  import slv_model_pkg::*;
  import slv_tb_pkg::*;
#(
    parameter int HOST = 0
) (
    input logic clk,
    input logic rst_n,

    output logic       req_valid,
    input  logic       req_ready,
    output req_msg_t   req_msg,
    input  logic       req_credit,
    output logic       rwd_valid,
    input  logic       rwd_ready,
    output rwd_msg_t   rwd_msg,
    input  logic       rwd_credit,
    output logic       birsp_valid,
    input  logic       birsp_ready,
    output birsp_msg_t birsp_msg,
    input  logic       birsp_credit,

    input  logic       ndr_valid,
    output logic       ndr_ready,
    input  ndr_msg_t   ndr_msg,
    output logic       ndr_credit,
    input  logic       drs_valid,
    output logic       drs_ready,
    input  drs_msg_t   drs_msg,
    output logic       drs_credit,
    input  logic       bisnp_valid,
    output logic       bisnp_ready,
    input  bisnp_msg_t bisnp_msg,
    output logic       bisnp_credit,

    input logic port_reset_req,
    input logic port_reset_active
);

  localparam int NDR = 0;
  localparam int DRS = 1;
  localparam int BISNP = 2;

  slv_tb_host_ctl ctl;
  slv_tb_rng rng;

  // Tags
  int free_tags[$];
  bit dup_hold[NUM_TAGS];

  // Messages on the host-to-device channels
  slv_model_txn req_txn;
  slv_model_txn rwd_txn;
  bit rwd_second;
  int rwd_gap;
  int biack_tags[$];
  bit birsp_busy;

  // Link credits: held by the device, and still to grant
  int link_held[3];
  int link_to_grant[3];
  longint withhold_until[3];

  // Device-to-host checks
  bit drs_middle;
  int drs_tag;
  longint ndr_offer_cycle;
  longint drs_offer_cycle;
  slv_line_t drs_data;
  bit drs_poison;
  bit ndr_was_waiting;
  ndr_msg_t ndr_last;
  bit drs_was_waiting;
  drs_msg_t drs_last;
  bit bisnp_was_waiting;
  bisnp_msg_t bisnp_last;

  // Reset tracking
  bit in_global_reset;
  bit in_port_reset;
  bit device_up;
  bit link_open;
  slv_model_txn abandoned[$];

  // Lines asked for with RdS or RdE since the port last left reset, checked against every BISNP
  bit after_port_reset;
  bit asked_since_reset[longint];

  initial begin
    in_global_reset = 1'b1;
    in_port_reset = 1'b0;
    after_port_reset = 1'b0;
    req_txn = null;
    rwd_txn = null;
  end

  function automatic void fail(string text);
    model.error($sformatf("host %0d at cycle %0d: %0s", HOST, cycle, text));
  endfunction

  function automatic void reset_tags();
    free_tags.delete();
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      free_tags.push_back(tag);
      dup_hold[tag] = 1'b0;
    end
  endfunction

  function automatic int take_tag(slv_model_txn txn);
    int index;
    if (txn.want_tag >= 0) begin
      foreach (free_tags[i]) begin
        if (free_tags[i] == txn.want_tag) begin
          free_tags.delete(i);
          return txn.want_tag;
        end
      end
      if (ctl.outstanding.exists(txn.want_tag) && txn.dup) begin
        dup_hold[txn.want_tag] = 1'b1;
        return txn.want_tag;
      end
      // An RWD duplicate may take the tag of the REQ on offer, so both transfer in one cycle
      if (txn.dup && txn.rwd && req_txn != null && !req_txn.issued
          && int'(req_txn.tag) == txn.want_tag) begin
        dup_hold[txn.want_tag] = 1'b1;
        return txn.want_tag;
      end
      return -1;
    end
    if (free_tags.size() == 0) return -1;
    index = ctl.lifo_tags ? free_tags.size() - 1 : int'(rng.below(free_tags.size()));
    take_tag = free_tags[index];
    free_tags.delete(index);
  endfunction

  function automatic void release_tag(int tag);
    if (dup_hold[tag]) return;
    free_tags.push_back(tag);
  endfunction

  // Put back a message that never reached the device
  function automatic void unsend(slv_model_txn txn, bit rwd);
    if (txn == null) return;
    if (!txn.dup) release_tag(int'(txn.tag));
    else dup_hold[txn.tag] = 1'b0;
    txn.dup = 1'b0;
    if (txn.generated) begin
      if (ctl.gen != null) ctl.gen.finished(txn);
    end else if (rwd) begin
      ctl.rwd_queue.push_front(txn);
    end else begin
      ctl.req_queue.push_front(txn);
    end
  endfunction

  function automatic void abandon_all();
    foreach (ctl.outstanding[tag]) abandoned.push_back(ctl.outstanding[tag]);
    ctl.outstanding.delete();
  endfunction

  function automatic void settle(longint now);
    ctl.reset_end_cycle = now;
    foreach (ctl.credit_log[channel]) ctl.credit_log[channel].delete();
    foreach (abandoned[i]) begin
      model.on_abandon(abandoned[i], now);
      if (ctl.gen != null) ctl.gen.finished(abandoned[i]);
      if (ctl.keep_finished) ctl.finished.push_back(abandoned[i]);
    end
    abandoned.delete();
    reset_tags();
  endfunction

  // Request transfer
  function automatic void issue(slv_model_txn txn);
    ctl.last_progress = cycle;
    ctl.requests_sent++;
    if (ctl.outstanding.exists(int'(txn.tag))) begin
      if (!txn.dup) fail($sformatf("tag %0d sent twice by the host model", txn.tag));
      dup_hold[txn.tag] = 1'b0;
      txn.issue_cycle = cycle;
      txn.issued = 1'b1;
      ctl.dups_sent++;
      if (verbose) $display("host %0d at cycle %0d: sends tag %0d while it is outstanding", HOST, cycle, txn.tag);
      if (ctl.gen != null && txn.generated) ctl.gen.finished(txn);
      return;
    end
    if (txn.dup) begin
      dup_hold[txn.tag] = 1'b0;
      txn.dup = 1'b0;
    end
    ctl.sent_in_pipe[ctl.pipe_of(txn.addr)]++;
    model.on_request(txn, cycle);
    if (!txn.rwd && (txn.opcode == REQ_RDS || txn.opcode == REQ_RDE))
      asked_since_reset[longint'(txn.addr)] = 1'b1;
    ctl.outstanding[int'(txn.tag)] = txn;
  endfunction

  // Class of an NDR or DRS beat against the device load from lag cycles before its first offer
  // to that offer, because the device stamps the class once and holds it while the link stalls
  function automatic void check_offered_class(string what, int tag, int load_class);
    int low;
    int high;
    int low_class;
    int high_class;
    if (!model.load.enabled) return;
    model.load.window(cycle, cycle, low, high);
    low_class = model.load.class_of(low);
    high_class = model.load.class_of(high);
    model.bump($sformatf("offered %0s classes checked", what));
    if (load_class >= low_class && load_class <= high_class) return;
    fail($sformatf("%0s tag %0d first offered with load class %0d, but from cycle %0d the occupancy lay between %0d and %0s, so the class must lie in %0d..%0d (thresholds %0d, %0d, %0d)",
                   what, tag, load_class, cycle - model.load.lag, low,
                   model.load.upper_known ? $sformatf("%0d", high) : "any number", low_class,
                   high_class, model.load.thresholds[0], model.load.thresholds[1],
                   model.load.thresholds[2]));
  endfunction

  // Response transfer
  function automatic void complete(int tag, bit drs, status_e status, slv_line_t data, bit poison);
    slv_model_txn txn;
    ctl.last_progress = cycle;
    if (!ctl.outstanding.exists(tag)) begin
      fail($sformatf("%0s for tag %0d, which is not outstanding", drs ? "DRS" : "NDR", tag));
      return;
    end
    txn = ctl.outstanding[tag];
    ctl.outstanding.delete(tag);
    model.on_response(txn, drs, status, data, poison, cycle);
    if (drs) begin
      ctl.reads_done++;
      ctl.lines_delivered++;
      ctl.read_latency_sum += cycle - txn.issue_cycle;
    end else if (txn.rwd && status == STATUS_OK) begin
      ctl.writes_done++;
      ctl.lines_delivered++;
    end else begin
      ctl.errors_answered++;
    end
    if (ctl.gen != null && txn.generated) ctl.gen.finished(txn);
    if (ctl.keep_finished) ctl.finished.push_back(txn);
    release_tag(tag);
  endfunction

  // Next message for a host-to-device channel
  function automatic slv_model_txn pick(bit rwd);
    slv_model_txn txn;
    int tag;
    if (rwd ? ctl.rwd_queue.size() > 0 : ctl.req_queue.size() > 0) begin
      txn = rwd ? ctl.rwd_queue[0] : ctl.req_queue[0];
      tag = take_tag(txn);
      if (tag < 0) return null;
      if (rwd) void'(ctl.rwd_queue.pop_front());
      else void'(ctl.req_queue.pop_front());
      txn.tag = TAG_W'(tag);
      return txn;
    end
    if (ctl.gen == null || free_tags.size() == 0) return null;
    if (ctl.outstanding.size() + (req_txn != null) + (rwd_txn != null && !rwd_second)
        >= ctl.max_outstanding)
      return null;
    ctl.issue_chances++;
    if (!rng.percent(ctl.issue_percent)) return null;
    ctl.issues_drawn++;
    txn = ctl.gen.next(HOST, rwd);
    if (txn == null) return null;
    txn.generated = 1'b1;
    if (ctl.dup_requests > 0 && ctl.outstanding.size() > 0 && rng.below(1000) < 4) begin
      foreach (ctl.outstanding[busy_tag]) begin
        if (!dup_hold[busy_tag]) txn.want_tag = busy_tag;
      end
      if (txn.want_tag >= 0) begin
        txn.dup = 1'b1;
        ctl.dup_requests--;
      end
    end
    tag = take_tag(txn);
    if (tag < 0) begin
      ctl.gen.finished(txn);
      return null;
    end
    txn.tag = TAG_W'(tag);
    return txn;
  endfunction

  function automatic bit link_grant(int channel);
    if (link_to_grant[channel] == 0) return 1'b0;
    if (withhold_until[channel] > cycle) return 1'b0;
    if (ctl.link_hold_until[channel] > cycle) return 1'b0;
    if (ctl.withhold_per_mille > 0 && rng.below(1000) < ctl.withhold_per_mille) begin
      withhold_until[channel] = cycle + rng.range(1, ctl.withhold_max);
      return 1'b0;
    end
    if (rng.percent(ctl.credit_gap_percent)) return 1'b0;
    if (ctl.link_first_grant[channel] < 0) ctl.link_first_grant[channel] = cycle;
    link_to_grant[channel]--;
    link_held[channel]++;
    return 1'b1;
  endfunction

  function automatic void link_take(int channel, string name);
    if (link_held[channel] == 0) fail($sformatf("%0s sent without a credit", name));
    else link_held[channel]--;
    link_to_grant[channel]++;
  endfunction

  always @(posedge clk) begin
    bit can_send;
    if (ctl == null) begin
      ctl = host_ctl[HOST];
      rng = new(seed, HOST);
      reset_tags();
    end

    if (!rst_n) begin
      // Hold everything in global reset
      if (!in_global_reset) begin
        in_global_reset = 1'b1;
        abandon_all();
        if (rwd_txn != null && rwd_second) abandoned.push_back(rwd_txn);
        else unsend(rwd_txn, 1'b1);
        unsend(req_txn, 1'b0);
      end
      req_txn = null;
      rwd_txn = null;
      rwd_second = 1'b0;
      rwd_gap = 0;
      biack_tags.delete();
      birsp_busy = 1'b0;
      drs_middle = 1'b0;
      ndr_was_waiting = 1'b0;
      drs_was_waiting = 1'b0;
      bisnp_was_waiting = 1'b0;
      device_up = 1'b0;
      link_open = 1'b0;
      ctl.link_open_cycle = -1;
      foreach (ctl.link_first_grant[channel]) ctl.link_first_grant[channel] = -1;
      in_port_reset = 1'b0;
      asked_since_reset.delete();
      ctl.req_credits = 0;
      ctl.rwd_credits = 0;
      ctl.birsp_credits = 0;
      ctl.in_reset = 1'b1;
      foreach (link_held[channel]) begin
        link_held[channel] = 0;
        link_to_grant[channel] = 0;
        withhold_until[channel] = 0;
      end
      req_valid <= 1'b0;
      rwd_valid <= 1'b0;
      birsp_valid <= 1'b0;
      ndr_ready <= 1'b0;
      drs_ready <= 1'b0;
      bisnp_ready <= 1'b0;
      ndr_credit <= 1'b0;
      drs_credit <= 1'b0;
      bisnp_credit <= 1'b0;
    end else begin
      if (in_global_reset) begin
        in_global_reset = 1'b0;
        ctl.in_reset = 1'b0;
        settle(cycle);
        link_to_grant[NDR] = ctl.link_ndr_credits;
        link_to_grant[DRS] = ctl.link_drs_credits;
        link_to_grant[BISNP] = ctl.link_bisnp_credits;
      end

      // Host-to-device transfers
      if (req_valid && req_ready) begin
        if (in_port_reset) fail("REQ accepted while the port is in reset");
        // An overrun message waits for the next returned credit and spends it
        if (verbose && req_txn.overrun)
          $display("host %0d at cycle %0d: message without a credit accepted", HOST, cycle);
        ctl.req_credits--;
        issue(req_txn);
        req_txn = null;
      end else if (req_valid && !req_txn.overrun && device_up && !in_port_reset && !port_reset_req
                   && !ctl.reset_requested)
        fail($sformatf("REQ ready low while the host holds %0d credits", ctl.req_credits));
      if (rwd_valid && rwd_ready) begin
        if (in_port_reset) fail("RWD accepted while the port is in reset");
        ctl.rwd_beats++;
        if (!rwd_second) begin
          ctl.rwd_credits--;
          issue(rwd_txn);
          rwd_second = 1'b1;
          if (ctl.rwd_gap_percent > 0 && rng.percent(ctl.rwd_gap_percent)) begin
            rwd_gap = int'(rng.range(1, ctl.rwd_gap_max));
            ctl.rwd_gap_lines++;
          end
        end else begin
          rwd_second = 1'b0;
          rwd_txn = null;
        end
      end else if (rwd_valid && !rwd_txn.overrun && device_up && !in_port_reset && !port_reset_req
                   && !ctl.reset_requested)
        fail("RWD ready low while the host holds a credit");
      if (birsp_valid && birsp_ready) begin
        ctl.birsp_credits--;
        birsp_busy = 1'b0;
        if (ctl.cache != null) ctl.cache.on_biack_sent(int'(birsp_msg.tag));
      end

      // Device-to-host transfers
      if (in_port_reset && (ndr_valid || drs_valid || bisnp_valid))
        fail("device sends a response while the port is in reset");
      // A port reset withdraws whatever the port was offering
      if (port_reset_active) begin
        ndr_was_waiting = 1'b0;
        drs_was_waiting = 1'b0;
        bisnp_was_waiting = 1'b0;
      end
      if (ndr_was_waiting && (!ndr_valid || ndr_msg != ndr_last))
        fail("NDR valid or message changed before its transfer");
      if (drs_was_waiting && (!drs_valid || drs_msg != drs_last))
        fail("DRS valid or message changed before its transfer");
      if (bisnp_was_waiting && (!bisnp_valid || bisnp_msg != bisnp_last))
        fail("BISNP valid or message changed before its transfer");
      // Note the cycle each response message is first offered
      if (!ndr_was_waiting) ndr_offer_cycle = cycle;
      if (!drs_was_waiting) drs_offer_cycle = cycle;

      // Check the load class of each new offer that no port reset withdraws
      if (!in_port_reset && !port_reset_active) begin
        if (ndr_valid && ndr_offer_cycle == cycle)
          check_offered_class("NDR", int'(ndr_msg.tag), int'(ndr_msg.load_class));
        if (drs_valid && drs_offer_cycle == cycle)
          check_offered_class(drs_msg.last ? "DRS beat 1" : "DRS beat 0", int'(drs_msg.tag),
                              int'(drs_msg.load_class));
      end

      ndr_was_waiting = ndr_valid && !ndr_ready && !in_port_reset;
      drs_was_waiting = drs_valid && !drs_ready && !in_port_reset;
      ctl.ndr_offered = ndr_valid && !in_port_reset;
      ctl.drs_offered = drs_valid && !in_port_reset;
      bisnp_was_waiting = bisnp_valid && !bisnp_ready && !in_port_reset;
      ndr_last = ndr_msg;
      drs_last = drs_msg;
      bisnp_last = bisnp_msg;

      if (ndr_valid && ndr_ready && !in_port_reset) begin
        link_take(NDR, "NDR");
        ctl.ndr_messages++;
        if (ctl.keep_beats)
          ctl.beats.push_back('{drs: 1'b0, tag: int'(ndr_msg.tag), last: 1'b1,
                                offer_cycle: ndr_offer_cycle, cycle: cycle,
                                load_class: int'(ndr_msg.load_class)});
        if (ctl.outstanding.exists(int'(ndr_msg.tag))) begin
          ctl.outstanding[int'(ndr_msg.tag)].resp_load_class = ndr_msg.load_class;
          ctl.outstanding[int'(ndr_msg.tag)].resp_offer_cycle = ndr_offer_cycle;
        end
        complete(int'(ndr_msg.tag), 1'b0, status_e'(ndr_msg.status), '0, 1'b0);
      end
      if (drs_valid && drs_ready && !in_port_reset) begin
        ctl.drs_beats++;
        if (ctl.keep_beats)
          ctl.beats.push_back('{drs: 1'b1, tag: int'(drs_msg.tag), last: drs_msg.last,
                                offer_cycle: drs_offer_cycle, cycle: cycle,
                                load_class: int'(drs_msg.load_class)});
        if (!drs_middle) begin
          link_take(DRS, "DRS");
          if (drs_msg.last) fail($sformatf("DRS tag %0d: first beat has last set", drs_msg.tag));
          drs_middle = 1'b1;
          drs_tag = int'(drs_msg.tag);
          drs_data[BEAT_W-1:0] = drs_msg.data;
          drs_poison = drs_msg.poison;
          if (ctl.outstanding.exists(drs_tag)) ctl.outstanding[drs_tag].first_beat_cycle = cycle;
        end else begin
          drs_middle = 1'b0;
          drs_data[2*BEAT_W-1:BEAT_W] = drs_msg.data;
          if (!drs_msg.last) fail($sformatf("DRS tag %0d: second beat has last clear", drs_tag));
          if (int'(drs_msg.tag) != drs_tag)
            fail($sformatf("DRS beats of tags %0d and %0d interleave", drs_tag, drs_msg.tag));
          else if (drs_msg.last) ctl.drs_lines_paired++;
          if (drs_msg.poison != drs_poison)
            fail($sformatf("DRS tag %0d: poison differs between beats", drs_tag));
          if (ctl.outstanding.exists(drs_tag)) begin
            ctl.outstanding[drs_tag].resp_load_class = drs_msg.load_class;
            ctl.outstanding[drs_tag].resp_offer_cycle = drs_offer_cycle;
          end
          complete(drs_tag, 1'b1, STATUS_OK, drs_data, drs_poison | drs_msg.poison);
        end
      end
      if (bisnp_valid && bisnp_ready && !in_port_reset) begin
        link_take(BISNP, "BISNP");
        ctl.bisnp_seen++;
        if (!ctl.allow_bisnp)
          fail($sformatf("BISNP tag %0d line 0x%0h with no shared-coherent block", bisnp_msg.tag,
                         bisnp_msg.addr));

        // The filter forgets the host in its port reset, so only a line asked for since counts
        if (after_port_reset) begin
          model.bump("BISNP after a port reset checked");
          if (!asked_since_reset.exists(longint'(bisnp_msg.addr)))
            fail($sformatf("BISNP tag %0d for line 0x%0h, which the host has not asked for with RdS or RdE since its port reset ended at cycle %0d",
                           bisnp_msg.tag, bisnp_msg.addr, ctl.reset_end_cycle));
        end
        if (ctl.cache != null) ctl.cache.on_snoop(bisnp_msg);
        else biack_tags.push_back(int'(bisnp_msg.tag));
      end
      ctl.bisnp_offered = bisnp_valid && !in_port_reset && !port_reset_active;

      // Device credits
      if (req_credit && !device_up) begin
        ctl.first_credit_cycle = cycle;
        ctl.credit_strobes = 0;
      end
      // The link grants its own credits from the cycle after the port's first REQ credit
      if (req_credit && !link_open && !in_port_reset) begin
        link_open = 1'b1;
        if (ctl.link_open_cycle < 0) ctl.link_open_cycle = cycle;
      end
      if (req_credit || rwd_credit || birsp_credit) begin
        if (in_port_reset) fail("credit granted while the port is in reset");
        device_up = 1'b1;
      end
      if (req_credit && ++ctl.credit_strobes == REQ_CREDITS) ctl.full_credit_cycle = cycle;
      if (ctl.log_credits) begin
        if (req_credit) ctl.credit_log[slv_tb_host_ctl::CREDIT_REQ].push_back(cycle);
        if (rwd_credit) ctl.credit_log[slv_tb_host_ctl::CREDIT_RWD].push_back(cycle);
        if (birsp_credit) ctl.credit_log[slv_tb_host_ctl::CREDIT_BIRSP].push_back(cycle);
      end
      if (req_credit && ++ctl.req_credits > REQ_CREDITS)
        fail($sformatf("device granted %0d REQ credits", ctl.req_credits));
      if (rwd_credit && ++ctl.rwd_credits > RWD_CREDITS)
        fail($sformatf("device granted %0d RWD credits", ctl.rwd_credits));
      if (birsp_credit && ++ctl.birsp_credits > BIRSP_CREDITS)
        fail($sformatf("device granted %0d BIRSP credits", ctl.birsp_credits));

      // Port reset edges
      if (port_reset_active && !in_port_reset) begin
        in_port_reset = 1'b1;
        ctl.in_reset = 1'b1;
        ctl.reset_requested = 1'b0;
        ctl.resets_seen++;
        asked_since_reset.delete();
        if (ctl.cache != null) ctl.cache.port_reset_start();
        ctl.biack_ready.delete();
        abandon_all();
        if (rwd_txn != null && rwd_second) abandoned.push_back(rwd_txn);
        else unsend(rwd_txn, 1'b1);
        unsend(req_txn, 1'b0);
        req_txn = null;
        rwd_txn = null;
        rwd_second = 1'b0;
        rwd_gap = 0;
        drs_middle = 1'b0;
        biack_tags.delete();
        birsp_busy = 1'b0;
        device_up = 1'b0;
        link_open = 1'b0;
        ctl.req_credits = 0;
        ctl.rwd_credits = 0;
        ctl.birsp_credits = 0;
        foreach (link_held[channel]) begin
          link_held[channel] = 0;
          link_to_grant[channel] = 0;
        end
      end else if (!port_reset_active && in_port_reset) begin
        in_port_reset = 1'b0;
        ctl.in_reset = 1'b0;
        settle(cycle);
        asked_since_reset.delete();
        after_port_reset = 1'b1;
        if (ctl.cache != null) ctl.cache.port_reset_end();
        link_to_grant[NDR] = ctl.link_ndr_credits;
        link_to_grant[DRS] = ctl.link_drs_credits;
        link_to_grant[BISNP] = ctl.link_bisnp_credits;
      end

      // New host-to-device messages
      can_send = !in_port_reset && !port_reset_req;
      if (req_txn == null && can_send) begin
        if (ctl.req_credits > 0) req_txn = pick(1'b0);
        else if (ctl.overrun_requests > 0 && device_up && rng.below(100) < 2) begin
          req_txn = pick(1'b0);
          if (req_txn != null) begin
            if (verbose) $display("host %0d at cycle %0d: sends tag %0d without a credit", HOST, cycle, req_txn.tag);
            req_txn.overrun = 1'b1;
            ctl.overrun_requests--;
            ctl.overruns_sent++;
          end
        end
      end
      if (req_txn != null) begin
        req_valid <= 1'b1;
        req_msg <= '{tag: req_txn.tag, opcode: req_txn.opcode, addr: req_txn.addr};
      end else begin
        req_valid <= 1'b0;
      end

      if (rwd_txn == null && can_send && ctl.rwd_credits > 0) begin
        rwd_txn = pick(1'b1);
        rwd_second = 1'b0;
      end else if (rwd_txn == null && can_send && ctl.rwd_overrun_requests > 0 && device_up
                   && rng.below(100) < 2) begin
        rwd_txn = pick(1'b1);
        rwd_second = 1'b0;
        if (rwd_txn != null) begin
          if (verbose) $display("host %0d at cycle %0d: sends RWD tag %0d without a credit", HOST, cycle, rwd_txn.tag);
          rwd_txn.overrun = 1'b1;
          ctl.rwd_overrun_requests--;
          ctl.overruns_sent++;
        end
      end
      if (rwd_txn != null && rwd_second && rwd_gap > 0) begin
        rwd_gap--;
        rwd_valid <= 1'b0;
      end else if (rwd_txn != null) begin
        rwd_valid <= 1'b1;
        rwd_msg <= '{
            tag: rwd_txn.tag,
            opcode: rwd_txn.opcode,
            addr: rwd_txn.addr,
            poison: rwd_txn.poison_beats[rwd_second],
            last: rwd_second,
            data: rwd_second ? rwd_txn.data[2*BEAT_W-1:BEAT_W] : rwd_txn.data[BEAT_W-1:0]
        };
        // Beat 1 may carry any header, because the device takes it from beat 0
        if (rwd_second && ctl.rwd_beat1_noise) begin
          rwd_msg.tag <= rwd_txn.tag ^ TAG_W'(7'h2A);
          rwd_msg.opcode <= rwd_txn.opcode ^ OPCODE_W'(3'h5);
          rwd_msg.addr <= rwd_txn.addr ^ HPA_LINE_W'(46'h155);
        end
      end else begin
        rwd_valid <= 1'b0;
      end

      while (ctl.biack_ready.size() > 0) biack_tags.push_back(ctl.biack_ready.pop_front());
      if (!birsp_busy && can_send && biack_tags.size() > 0 && ctl.birsp_credits > 0) begin
        birsp_busy = 1'b1;
        birsp_msg <= '{tag: TAG_W'(biack_tags.pop_front()), opcode: BIRSP_BIACK};
      end else if (!birsp_busy && can_send && biack_tags.size() > 0 && ctl.birsp_credits == 0
                   && ctl.birsp_overrun_requests > 0) begin
        if (verbose) $display("host %0d at cycle %0d: sends a BIAck without a credit", HOST, cycle);
        birsp_busy = 1'b1;
        birsp_msg <= '{tag: TAG_W'(biack_tags.pop_front()), opcode: BIRSP_BIACK};
        ctl.birsp_overrun_requests--;
        ctl.overruns_sent++;
      end
      birsp_valid <= birsp_busy;

      // Device-to-host readiness and link credits
      ndr_ready <= rng.percent(ctl.ndr_ready_percent >= 0 ? ctl.ndr_ready_percent : ctl.ready_percent);
      if (ctl.drs_hold_last && drs_middle) drs_ready <= 1'b0;
      else drs_ready <= rng.percent(ctl.drs_ready_percent >= 0 ? ctl.drs_ready_percent
                                                               : ctl.ready_percent);
      bisnp_ready <= rng.percent(ctl.bisnp_ready_percent >= 0 ? ctl.bisnp_ready_percent
                                                             : ctl.ready_percent);
      if (!in_port_reset && link_open) begin
        ndr_credit <= link_grant(NDR);
        drs_credit <= link_grant(DRS);
        bisnp_credit <= link_grant(BISNP);
      end else begin
        ndr_credit <= 1'b0;
        drs_credit <= 1'b0;
        bisnp_credit <= 1'b0;
      end
    end

    // Mirror the credits the device holds
    foreach (link_held[channel]) ctl.device_credits[channel] = link_held[channel];
  end

endmodule
