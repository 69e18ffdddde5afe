// Snoop filter reference model

package slv_sf_model_pkg;
  import slv_pkg::*;

  typedef longint unsigned line_t;

  // Filter record of one line
  typedef struct packed {
    logic [MAX_HOSTS-1:0] sharers;
    logic [MAX_HOSTS-1:0] maybe;
    logic                 owned;
    logic                 marked;
  } way_t;

  typedef enum int {
    GROUP_READ,
    GROUP_EVICT,
    GROUP_FLUSH
  } group_kind_e;

  // Back-invalidate table entry as the specification expects it
  class bi_group;
    int id;
    group_kind_e kind;
    int entry;
    line_t line;
    logic [MAX_HOSTS-1:0] required;
    logic [MAX_HOSTS-1:0] optional;
    logic [MAX_HOSTS-1:0] sent;
    logic [MAX_HOSTS-1:0] acked;
    longint ack_cycle[MAX_HOSTS];
    int earlier_owner;
    int tag;
    longint created;
    longint end_cycle;
    bit done_seen;
    longint done_cycle;
  endclass

  // One BIInv taken by a host port
  class bi_record;
    int host;
    line_t line;
    int tag;
    longint take_cycle;
    bit acked;
    longint ack_cycle;
    bi_group group;
  endclass

  // Eviction started by a miss and not yet executed
  typedef struct {
    line_t victim;
    line_t line;
    int host;
    op_e op;
    int requester_entry;
  } eviction_t;

  // Lookup with the result the filter gave it
  typedef struct {
    op_e op;
    int host;
    line_t line;
    int entry;
    longint accept_cycle;
    longint result_cycle;
    sf_outcome_e outcome;
    line_t victim;
    bit wake_valid;
    int wake_entry;
    int live_evictions;
    int window_max_evictions;
  } lookup_info_t;

  class sf_model;
    int num_hosts;
    int sets;
    int ways;
    int evict_reserve;
    int block_shift;
    int next_group;
    way_t filter[line_t];
    longint inserted[line_t];
    eviction_t evictions[line_t];
    bi_group open_groups[$];
    bi_group closed_groups[$];
    bi_group expected[longint];
    bi_record live_sent[longint];
    bi_record unmatched[$];
    string errors[$];
    int count_outcome[8];
    int count_evict_with_holders;
    int count_evict_empty;
    int count_table_wrback;
    int count_filter_wrback;
    int count_refused;
    int count_marked_retry;
    int count_slot_retry;

    function new(int num_hosts, int sets, int ways, int evict_reserve, int block_shift);
      this.num_hosts = num_hosts;
      this.sets = sets;
      this.ways = ways;
      this.evict_reserve = evict_reserve;
      this.block_shift = block_shift;
      clear();
    endfunction

    function void clear();
      filter.delete();
      inserted.delete();
      evictions.delete();
      open_groups.delete();
      closed_groups.delete();
      expected.delete();
      live_sent.delete();
      unmatched.delete();
      next_group = 0;
    endfunction

    function void note(string message);
      errors.push_back(message);
    endfunction

    // Address helpers
    function int set_of(line_t line);
      return int'(line & line_t'(sets - 1));
    endfunction

    function int block_of(line_t line);
      return int'(line >> (block_shift - LINE_SHIFT));
    endfunction

    static function longint key_of(int host, line_t line);
      return longint'((line << 4) | line_t'(host));
    endfunction

    static function int first_host(logic [MAX_HOSTS-1:0] mask);
      for (int host = 0; host < MAX_HOSTS; host++) if (mask[host]) return host;
      return -1;
    endfunction

    function int owner_of(way_t way);
      if (!way.owned) return -1;
      return first_host(way.sharers | way.maybe);
    endfunction

    static function bit way_valid(way_t way);
      return (way.sharers != 0) || (way.maybe != 0) || way.marked;
    endfunction

    static function bit way_ghost(way_t way);
      return (way.sharers == 0) && (way.maybe != 0) && !way.marked;
    endfunction

    // Count the occupied ways of a set
    function void count_set(int set, output int definite, output int ghosts);
      definite = 0;
      ghosts   = 0;
      foreach (filter[line]) begin
        if (set_of(line) != set) continue;
        if (way_ghost(filter[line])) ghosts++;
        else if (way_valid(filter[line])) definite++;
      end
    endfunction

    function bit set_has_ghost(int set);
      int definite;
      int ghosts;
      count_set(set, definite, ghosts);
      return ghosts != 0;
    endfunction

    function bit set_has_block(int set, int block);
      foreach (filter[line]) begin
        if ((set_of(line) == set) && (block_of(line) == block)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit names(int host, line_t line);
      if (filter.exists(line) && (filter[line].sharers[host] || filter[line].maybe[host]))
        return 1'b1;
      foreach (open_groups[index]) begin
        logic [MAX_HOSTS-1:0] pending;
        pending = (open_groups[index].required | open_groups[index].optional |
                   open_groups[index].sent) & ~open_groups[index].acked;
        if ((open_groups[index].line == line) && pending[host]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Table entries
    function bit group_open(bi_group group);
      return group.end_cycle < 0;
    endfunction

    function void close_if_done(bi_group group, longint cycle);
      if (!group_open(group)) return;
      if (((group.required & ~group.acked) != 0) || ((group.sent & ~group.acked) != 0)) return;
      group.end_cycle = cycle;
      foreach (open_groups[index]) begin
        if (open_groups[index] == group) begin
          open_groups.delete(index);
          break;
        end
      end
      closed_groups.push_back(group);
      if (closed_groups.size() > 256) void'(closed_groups.pop_front());
    endfunction

    function void check_tag(bi_group group, int tag, int host);
      if (group.tag < 0) begin
        foreach (open_groups[index]) begin
          if ((open_groups[index] != group) && (open_groups[index].tag == tag)) begin
            note($sformatf(
                 "BIInv tag %0d for line %h is still held by the entry of line %h",
                 tag,
                 group.line,
                 open_groups[index].line
                 ));
          end
        end
        group.tag = tag;
      end else if (group.tag != tag) begin
        note($sformatf(
             "BIInv of line %h to host %0d has tag %0d, its other BIInvs tag %0d",
             group.line,
             host,
             tag,
             group.tag
             ));
      end
    endfunction

    function void attach(bi_group group, bi_record record, longint cycle);
      record.group = group;
      group.sent[record.host] = 1'b1;
      check_tag(group, record.tag, record.host);
      if (!group_open(group)) begin
        group.end_cycle = -1;
        open_groups.push_back(group);
      end
      if (record.acked) begin
        group.acked[record.host] = 1'b1;
        group.ack_cycle[record.host] = record.ack_cycle;
      end
      close_if_done(group, cycle);
    endfunction

    function bi_group new_group(group_kind_e kind, int entry, line_t line,
                                logic [MAX_HOSTS-1:0] required, logic [MAX_HOSTS-1:0] optional,
                                int earlier_owner, longint cycle);
      bi_group group;
      group = new();
      group.id = next_group++;
      group.kind = kind;
      group.entry = entry;
      group.line = line;
      group.required = required;
      group.optional = optional;
      group.sent = '0;
      group.acked = '0;
      group.earlier_owner = earlier_owner;
      group.tag = -1;
      group.created = cycle;
      group.end_cycle = -1;
      group.done_seen = 1'b0;
      open_groups.push_back(group);

      // Match BIInvs already taken, expect the rest
      for (int host = 0; host < num_hosts; host++) begin
        longint key;
        bit found;
        if (!required[host] && !optional[host]) continue;
        key   = key_of(host, line);
        found = 1'b0;
        foreach (unmatched[index]) begin
          if ((unmatched[index].host == host) && (unmatched[index].line == line)) begin
            attach(group, unmatched[index], cycle);
            unmatched.delete(index);
            found = 1'b1;
            break;
          end
        end
        if (found) continue;
        if (expected.exists(key)) begin
          note($sformatf("reference model: second BIInv expected for host %0d line %h", host, line
               ));
        end
        expected[key] = group;
      end
      close_if_done(group, cycle);
      return group;
    endfunction

    // BIInv taken by host port
    function void bisnp_seen(int host, line_t line, int tag, longint cycle);
      longint   key;
      bi_record record;
      key = key_of(host, line);
      if (live_sent.exists(key)) begin
        note($sformatf(
             "second BIInv to host %0d for line %h while the first is unanswered", host, line));
      end
      foreach (live_sent[other]) begin
        if ((live_sent[other].tag == tag) && (live_sent[other].line != line)) begin
          note($sformatf(
               "BIInv tag %0d sent for line %h while unanswered for line %h",
               tag,
               line,
               live_sent[other].line
               ));
        end
      end
      record = new();
      record.host = host;
      record.line = line;
      record.tag = tag;
      record.take_cycle = cycle;
      record.acked = 1'b0;
      record.group = null;
      live_sent[key] = record;
      if (expected.exists(key)) begin
        bi_group group;
        group = expected[key];
        expected.delete(key);
        attach(group, record, cycle);
      end else begin
        unmatched.push_back(record);
      end
    endfunction

    // BIAck given by host port
    function void birsp_seen(int host, line_t line, int tag, longint cycle);
      longint   key;
      bi_record record;
      key = key_of(host, line);
      if (!live_sent.exists(key)) begin
        note($sformatf("testbench: BIAck of host %0d for line %h without a BIInv", host, line));
        return;
      end
      record = live_sent[key];
      live_sent.delete(key);
      record.acked = 1'b1;
      record.ack_cycle = cycle;
      if (record.group != null) begin
        record.group.acked[host] = 1'b1;
        record.group.ack_cycle[host] = cycle;
        close_if_done(record.group, cycle);
      end
    endfunction

    // A BIInv taken once every lookup accepted before it was decided must have been expected
    function void check_unmatched(longint horizon);
      for (int index = unmatched.size() - 1; index >= 0; index--) begin
        if (unmatched[index].take_cycle <= horizon) begin
          note($sformatf(
               "BIInv to host %0d for line %h (tag %0d, cycle %0d) that no lookup or walker asked for",
               unmatched[index].host,
               unmatched[index].line,
               unmatched[index].tag,
               unmatched[index].take_cycle
               ));
          unmatched.delete(index);
        end
      end
    endfunction

    // Entry emptied, reported to the tracker or to the flush
    function void group_done(bi_group group, longint cycle);
      logic [MAX_HOSTS-1:0] missing;
      if (group.done_seen) begin
        note($sformatf("second completion of the entry of line %h", group.line));
        return;
      end
      group.done_seen = 1'b1;
      group.done_cycle = cycle;
      missing = (group.required | group.sent) & ~group.acked;
      if (missing != 0) begin
        note($sformatf(
             "entry of line %h (entry %0d) completed at cycle %0d before the BIAck of hosts %b",
             group.line,
             group.entry,
             cycle,
             missing
             ));
      end
      for (int host = 0; host < num_hosts; host++) begin
        longint key;
        key = key_of(host, group.line);
        if (expected.exists(key) && (expected[key] == group)) expected.delete(key);
      end
      group.optional &= group.sent;
      close_if_done(group, cycle);
    endfunction

    // Port-reset walk of one host
    function void walk_begin(int host);
      foreach (filter[line]) begin
        if (filter[line].sharers[host]) begin
          filter[line].sharers[host] = 1'b0;
          filter[line].maybe[host]   = 1'b1;
        end
      end
    endfunction

    function void walk_end(int host);
      line_t gone[$];
      foreach (filter[line]) begin
        filter[line].maybe[host] = 1'b0;
        if ((filter[line].sharers == 0) && (filter[line].maybe == 0)) filter[line].owned = 1'b0;
        if (!way_valid(filter[line])) gone.push_back(line);
      end
      foreach (gone[index]) filter.delete(gone[index]);
    endfunction

    // Block flush: every record of the block moves to the table
    function void flush_begin(int block, longint cycle, ref bi_group groups[$]);
      line_t gone[$];
      foreach (filter[line]) begin
        if (block_of(line) == block) gone.push_back(line);
      end
      foreach (gone[index]) begin
        way_t way;
        way = filter[gone[index]];
        if (way.marked) begin
          note($sformatf("testbench: flush of block %0d with line %h marked", block, gone[index]));
        end
        if ((way.sharers | way.maybe) != 0) begin
          groups.push_back(
              new_group(GROUP_FLUSH, -1, gone[index], way.sharers, way.maybe, owner_of(way), cycle
              ));
        end
        filter.delete(gone[index]);
      end
    endfunction

    function bit outcome_is(lookup_info_t info, sf_outcome_e outcome, string why);
      if (info.outcome != outcome) begin
        note($sformatf(
             "%s by host %0d for line %h (entry %0d): outcome %s, expected %s (%s)",
             info.op.name(),
             info.host,
             info.line,
             info.entry,
             info.outcome.name(),
             outcome.name(),
             why
             ));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // Apply one lookup in acceptance order
    function bi_group apply(lookup_info_t info);
      count_outcome[int'(info.outcome)]++;
      if (info.wake_valid && (info.op != OP_EVICT)) begin
        note($sformatf(
             "%s by host %0d for line %h carries a wake for entry %0d",
             info.op.name(),
             info.host,
             info.line,
             info.wake_entry
             ));
      end
      case (info.op)
        OP_RDNC, OP_RDS, OP_RDE: return apply_read(info);
        OP_WRBACK: begin
          apply_wrback(info);
          return null;
        end
        OP_EVICT: return apply_evict(info);
        default: note($sformatf("testbench: lookup with op %0d", info.op));
      endcase
      return null;
    endfunction

    function bi_group apply_read(lookup_info_t info);
      int host;
      int set;
      line_t line;
      host = info.host;
      line = info.line;
      set  = set_of(line);

      // Hit
      if (filter.exists(line)) begin
        way_t way;
        int owner;
        logic [MAX_HOSTS-1:0] required;
        logic [MAX_HOSTS-1:0] optional;
        int earlier;
        way = filter[line];
        if (way.marked) begin
          if (outcome_is(info, SF_RETRY, "its line is marked for eviction")) count_marked_retry++;
          return null;
        end
        owner = owner_of(way);
        required = '0;
        optional = '0;
        earlier = -1;
        case (info.op)
          OP_RDNC, OP_RDS: begin
            if ((owner >= 0) && (owner != host)) begin
              required[owner] = way.sharers[owner];
              optional[owner] = way.maybe[owner];
              earlier = owner;
            end
            if (info.op == OP_RDS) begin
              if ((owner >= 0) && (owner != host)) begin
                way.sharers[owner] = 1'b0;
                way.maybe[owner]   = 1'b0;
              end
              way.owned = 1'b0;
              way.sharers[host] = 1'b1;
            end
          end
          default: begin
            required = way.sharers;
            optional = way.maybe;
            required[host] = 1'b0;
            optional[host] = 1'b0;
            if ((owner >= 0) && (owner != host)) earlier = owner;
            way.sharers = '0;
            way.maybe = '0;
            way.sharers[host] = 1'b1;
            way.owned = 1'b1;
          end
        endcase
        filter[line] = way;
        if (required != 0) begin
          void'(outcome_is(info, SF_WAIT_BI,
                           $sformatf("hosts %b must be back-invalidated", required)));
        end else if (optional == 0) begin
          void'(outcome_is(info, SF_PROCEED, "no other holder to back-invalidate"));
        end else if ((info.outcome != SF_PROCEED) && (info.outcome != SF_WAIT_BI)) begin
          void'(outcome_is(info, SF_WAIT_BI, "only a host being walked out holds the line"));
        end
        if (info.outcome == SF_WAIT_BI) begin
          return new_group(GROUP_READ, info.entry, line, required, optional, earlier,
                           info.result_cycle);
        end
        return null;
      end

      // Miss
      if (info.op == OP_RDNC) begin
        void'(outcome_is(info, SF_PROCEED, "RdNC miss"));
        return null;
      end
      begin
        int   definite;
        int   ghosts;
        way_t way;
        count_set(set, definite, ghosts);
        if (ghosts != 0) begin
          note($sformatf("testbench: read of line %h looked up with a walked set", line));
        end
        if (definite < ways) begin
          if (outcome_is(
                  info, SF_PROCEED, $sformatf("miss with %0d of %0d ways in use", definite, ways)
              )) begin
            way = '0;
            way.sharers[host] = 1'b1;
            way.owned = (info.op == OP_RDE);
            filter[line] = way;
            inserted[line] = info.result_cycle;
          end
          return null;
        end

        // Full set
        if (info.outcome == SF_EVICT) begin
          if (info.live_evictions >= evict_reserve) begin
            note($sformatf(
                 "SF_EVICT for line %h with %0d evictions already live", line, info.live_evictions
                 ));
          end
          if (!filter.exists(info.victim)) begin
            note($sformatf(
                 "SF_EVICT for line %h names victim %h, which the filter does not hold",
                 line,
                 info.victim
                 ));
            return null;
          end
          if (set_of(info.victim) != set) begin
            note($sformatf("SF_EVICT for line %h names victim %h of another set", line, info.victim
                 ));
            return null;
          end
          if (filter[info.victim].marked) begin
            note($sformatf(
                 "SF_EVICT for line %h names victim %h, which is already marked", line, info.victim
                 ));
            return null;
          end
          filter[info.victim].marked = 1'b1;
          evictions[info.victim] = '{
              victim: info.victim,
              line: line,
              host: host,
              op: info.op,
              requester_entry: info.entry
          };
          return null;
        end
        if (info.outcome == SF_RETRY) begin
          if (info.window_max_evictions < evict_reserve) begin
            note($sformatf(
                 "%s by host %0d for line %h: SF_RETRY for a full set while at most %0d of %0d eviction slots were in use",
                 info.op.name(),
                 host,
                 line,
                 info.window_max_evictions,
                 evict_reserve
                 ));
          end else begin
            count_slot_retry++;
          end
          return null;
        end
        note($sformatf(
             "%s by host %0d for line %h: outcome %s for a miss in a full set",
             info.op.name(),
             host,
             line,
             info.outcome.name()
             ));
      end
      return null;
    endfunction

    function void apply_wrback(lookup_info_t info);
      int host;
      line_t line;
      bit live;
      bit recent;
      host = info.host;
      line = info.line;

      // Filter names the sender as owner
      if (filter.exists(line) && filter[line].owned && filter[line].sharers[host]) begin
        if (outcome_is(info, SF_PROCEED, "the filter names the sender as owner")) begin
          count_filter_wrback++;
        end
        filter[line].sharers[host] = 1'b0;
        filter[line].owned = 1'b0;
        if (!way_valid(filter[line])) filter.delete(line);
        return;
      end

      // Back-invalidate in progress names the sender as earlier owner
      live   = 1'b0;
      recent = 1'b0;
      foreach (open_groups[index]) begin
        if ((open_groups[index].line == line) && (open_groups[index].earlier_owner == host)) begin
          live = 1'b1;
        end
      end
      foreach (closed_groups[index]) begin
        if ((closed_groups[index].line == line) && (closed_groups[index].earlier_owner == host) &&
            (closed_groups[index].end_cycle >= info.accept_cycle)) begin
          recent = 1'b1;
        end
      end
      if (live) begin
        if (outcome_is(info, SF_PROCEED, "the table names the sender as earlier owner")) begin
          count_table_wrback++;
        end
        return;
      end
      if (recent && (info.outcome == SF_PROCEED)) begin
        count_table_wrback++;
        return;
      end
      if (outcome_is(
              info, SF_REFUSE, "neither the filter nor the table names the sender as owner"
          )) begin
        count_refused++;
      end
    endfunction

    function bi_group apply_evict(lookup_info_t info);
      eviction_t eviction;
      way_t way;
      way_t record;
      bi_group group;
      line_t victim;
      victim = info.line;
      if (!evictions.exists(victim)) begin
        note($sformatf("testbench: eviction of line %h without a started eviction", victim));
        return null;
      end
      eviction = evictions[victim];
      evictions.delete(victim);
      void'(outcome_is(info, SF_WAIT_BI, "eviction"));
      if (!info.wake_valid || (info.wake_entry != eviction.requester_entry)) begin
        note($sformatf(
             "eviction of line %h: wake %0d for entry %0d, expected entry %0d",
             victim,
             info.wake_valid,
             info.wake_entry,
             eviction.requester_entry
             ));
      end
      if (!filter.exists(victim) || !filter[victim].marked) begin
        note($sformatf("reference model: victim %h not marked at its eviction", victim));
        return null;
      end
      way = filter[victim];
      filter.delete(victim);
      if ((way.sharers | way.maybe) != 0) count_evict_with_holders++;
      else count_evict_empty++;
      group = new_group(GROUP_EVICT, info.entry, victim, way.sharers, way.maybe, owner_of(way),
                        info.result_cycle);

      // Requester's record takes the freed way
      if (filter.exists(eviction.line)) begin
        note($sformatf(
             "reference model: requester line %h present when its eviction executes", eviction.line
             ));
      end
      record = '0;
      record.sharers[eviction.host] = 1'b1;
      record.owned = (eviction.op == OP_RDE);
      filter[eviction.line] = record;
      inserted[eviction.line] = info.result_cycle;
      return group;
    endfunction

  endclass

endpackage
