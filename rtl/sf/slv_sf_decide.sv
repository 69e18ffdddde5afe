// Snoop filter decide stage

module slv_sf_decide
  import slv_pkg::*;
#(
    parameter int unsigned PIPE = 0,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned SETS = 1024,
    parameter int unsigned WAYS = 8,
    parameter int unsigned BIT_ENTRIES = 16,
    parameter int unsigned BLOCK_SHIFT = 28,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_IDX_W = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned TABLE_IDX_W = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1,
    localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT,
    localparam int unsigned LINE_USED_W = BLOCK_IDX_W + BLOCK_LINES_SHIFT,
    localparam int unsigned PIPE_DROP = ((NUM_PIPES > 1) && (SET_W < BLOCK_LINES_SHIFT)) ? 1 : 0,
    localparam int unsigned WAY_TAG_W = LINE_USED_W - SET_W - PIPE_DROP,
    localparam int unsigned WAY_USED_W = WAY_TAG_W + NUM_HOSTS + 2,
    localparam int unsigned WAY_W = (WAY_USED_W > 32) ? WAY_USED_W : 32
) (
    // Operation in the decide stage
    input logic                                    decide_valid,
    input logic                                    decide_reset,
    input logic                                    decide_flush,
    input sf_lookup_t                              decide_lookup,
    input logic       [      SET_W-1:0]            decide_set,
    input logic       [  NUM_HOSTS-1:0]            decide_hosts,
    input logic       [TABLE_IDX_W-1:0]            decide_table_index,
    input logic       [       WAYS-1:0][WAY_W-1:0] decide_row,
    input logic       [       WAYS-1:0]            decide_hit,
    input logic       [       WAYS-1:0]            decide_free,
    input logic       [       WAYS-1:0]            decide_victim,
    input logic       [       WAYS-1:0]            decide_flush_first,
    input logic                                    decide_flush_more,
    input logic                                    decide_owner_match,
    input logic                                    decide_record_found,

    // Eviction record of the operation
    input logic                   evict_free,
    input logic [  TRK_IDX_W-1:0] evict_read_requester,
    input logic [     HOST_W-1:0] evict_read_host,
    input logic                   evict_read_exclusive,
    input logic [ DPA_LINE_W-1:0] evict_read_line,
    input logic [  WAY_IDX_W-1:0] evict_read_way,
    input logic [TABLE_IDX_W-1:0] evict_read_table_index,

    // Set to write back
    output logic                       decide_write,
    output logic [WAYS-1:0][WAY_W-1:0] decide_row_next,

    // Outcome to the tracker
    output logic       decide_result_valid,
    output sf_result_t decide_result,

    // Table actions
    output logic                   decide_table_release,
    output logic [TABLE_IDX_W-1:0] decide_table_release_index,
    output logic                   decide_table_start,
    output logic [TABLE_IDX_W-1:0] decide_table_start_index,
    output logic [ DPA_LINE_W-1:0] decide_table_start_line,
    output logic [  NUM_HOSTS-1:0] decide_table_start_hosts,
    output logic                   decide_table_start_owner_valid,
    output logic [     HOST_W-1:0] decide_table_start_owner,
    output logic                   decide_table_start_tracked,
    output logic [  TRK_IDX_W-1:0] decide_table_start_entry,

    // Eviction record actions
    output logic                  decide_evict_open,
    output logic [DPA_LINE_W-1:0] decide_evict_open_victim,
    output logic [ WAY_IDX_W-1:0] decide_evict_open_way,
    output logic                  decide_evict_close,

    // Walker and victim pointer
    output logic decide_walk_more,
    output logic decide_victim_advance,
    output logic [WAY_IDX_W-1:0] decide_victim_next
);


  typedef struct packed {
    logic                 mark;
    logic                 owned;
    logic [NUM_HOSTS-1:0] sharers;
    logic [WAY_TAG_W-1:0] tag;
  } way_t;

  function automatic logic [WAY_TAG_W-1:0] tag_of(input logic [DPA_LINE_W-1:0] line);
    return WAY_TAG_W'(line >> (SET_W + PIPE_DROP));
  endfunction

  // Rebuild a line, recomputing the bit that the pipeline parity fixes
  function automatic logic [DPA_LINE_W-1:0] line_of(input logic [WAY_TAG_W-1:0] tag,
                                                    input logic [SET_W-1:0] set);
    logic [DPA_LINE_W-1:0] line;
    line = (DPA_LINE_W'(tag) << (SET_W + PIPE_DROP)) | DPA_LINE_W'(set);
    if (PIPE_DROP != 0) begin
      line[SET_W] = PIPE[0] ^ pipe_of_line(line, BLOCK_SHIFT, NUM_PIPES);
    end
    return line;
  endfunction

  function automatic logic [HOST_W-1:0] host_of(input logic [NUM_HOSTS-1:0] hosts);
    logic [HOST_W-1:0] host;
    host = '0;
    for (int unsigned index = 0; index < NUM_HOSTS; index++) begin
      if (hosts[index]) begin
        host |= HOST_W'(index);
      end
    end
    return host;
  endfunction

  function automatic logic [WAY_IDX_W-1:0] way_of(input logic [WAYS-1:0] select);
    logic [WAY_IDX_W-1:0] way;
    way = '0;
    for (int unsigned index = 0; index < WAYS; index++) begin
      if (select[index]) begin
        way |= WAY_IDX_W'(index);
      end
    end
    return way;
  endfunction

  // Unpack the set and pick the ways named by the compare stage
  way_t [WAYS-1:0] ways;
  way_t hit_way;
  way_t victim_way;
  way_t flush_way;
  logic [NUM_HOSTS-1:0] evict_sharers;
  logic evict_owned;

  always_comb begin
    hit_way = '0;
    victim_way = '0;
    flush_way = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      ways[way] = way_t'(decide_row[way][WAY_USED_W-1:0]);
      hit_way |= decide_hit[way] ? ways[way] : '0;
      victim_way |= decide_victim[way] ? ways[way] : '0;
      flush_way |= decide_flush_first[way] ? ways[way] : '0;
    end
    evict_sharers = ways[evict_read_way].sharers;
    evict_owned   = ways[evict_read_way].owned;
  end

  // Compare the requester with the hit way
  logic [NUM_HOSTS-1:0] requester_bit;
  logic hit_any;
  logic requester_held;
  logic foreign_owner;
  logic [NUM_HOSTS-1:0] foreign_holders;
  way_t fill_way;

  assign requester_bit = NUM_HOSTS'(1) << decide_lookup.host;
  assign hit_any = |decide_hit;
  assign requester_held = |(hit_way.sharers & requester_bit);
  assign foreign_owner = hit_any && hit_way.owned && !requester_held;
  assign foreign_holders = hit_way.sharers & ~requester_bit;

  always_comb begin
    fill_way.mark = 1'b0;
    fill_way.owned = (decide_lookup.op == OP_RDE);
    fill_way.sharers = requester_bit;
    fill_way.tag = tag_of(decide_lookup.dpa_line);
  end

  // Decide the operation
  logic [WAYS-1:0] select;
  way_t new_way;
  logic [NUM_HOSTS-1:0] invalidate;
  sf_outcome_e outcome;
  logic wake;

  always_comb begin
    outcome = SF_PROCEED;
    decide_write = 1'b0;
    select = '0;
    new_way = '0;
    invalidate = '0;
    decide_table_release = 1'b0;
    decide_table_start = 1'b0;
    decide_table_start_index = decide_table_index;
    decide_table_start_line = decide_lookup.dpa_line;
    decide_table_start_owner_valid = foreign_owner;
    decide_table_start_owner = host_of(hit_way.sharers);
    decide_table_start_tracked = 1'b1;
    decide_evict_open = 1'b0;
    decide_evict_close = 1'b0;
    decide_walk_more = 1'b0;
    wake = 1'b0;

    if (decide_reset) begin
      // Every way is rewritten below
      decide_write = 1'b1;
    end else if (decide_flush) begin
      if (decide_flush_first != '0) begin
        decide_write = 1'b1;
        select = decide_flush_first;
        invalidate = flush_way.sharers;
        decide_table_start = 1'b1;
        decide_table_start_line = line_of(flush_way.tag, decide_set);
        decide_table_start_owner_valid = flush_way.owned;
        decide_table_start_owner = host_of(flush_way.sharers);
        decide_table_start_tracked = 1'b0;
        decide_walk_more = decide_flush_more;
      end else begin
        decide_table_release = 1'b1;
      end
    end else begin
      case (decide_lookup.op)
        OP_WRBACK: begin
          if (hit_any && hit_way.owned && requester_held) begin
            // A marked way keeps its tag and mark until its eviction refills it
            decide_write = 1'b1;
            select = decide_hit;
            new_way = hit_way.mark ?
            '{mark: 1'b1, owned: 1'b0, sharers: '0, tag: hit_way.tag}
            : '0;
          end else if (!decide_owner_match) begin
            outcome = SF_REFUSE;
          end
        end
        OP_EVICT: begin
          outcome = SF_WAIT_BI;
          if (decide_record_found) begin
            decide_write = 1'b1;
            select = WAYS'(1) << evict_read_way;
            new_way = '{
                mark: 1'b0,
                owned: evict_read_exclusive,
                sharers: NUM_HOSTS'(1) << evict_read_host,
                tag: tag_of(evict_read_line)
            };
            invalidate = evict_sharers;
            decide_table_start = 1'b1;
            decide_table_start_index = evict_read_table_index;
            decide_table_start_owner_valid = evict_owned;
            decide_table_start_owner = host_of(evict_sharers);
            decide_evict_close = 1'b1;
            wake = 1'b1;
          end
        end
        default: begin
          if (hit_any && hit_way.mark) begin
            outcome = SF_RETRY;
            decide_table_release = 1'b1;
          end else if (hit_any) begin
            case (decide_lookup.op)
              OP_RDNC: begin
                invalidate = foreign_owner ? hit_way.sharers : '0;
              end
              OP_RDS: begin
                invalidate = foreign_owner ? hit_way.sharers : '0;
                decide_write = 1'b1;
                select = decide_hit;
                new_way = '{
                    mark: 1'b0,
                    owned: 1'b0,
                    sharers: (hit_way.sharers & ~invalidate) | requester_bit,
                    tag: hit_way.tag
                };
              end
              default: begin
                invalidate = foreign_holders;
                decide_write = 1'b1;
                select = decide_hit;
                new_way = '{mark: 1'b0, owned: 1'b1, sharers: requester_bit, tag: hit_way.tag};
              end
            endcase
            if (invalidate != '0) begin
              outcome = SF_WAIT_BI;
              decide_table_start = 1'b1;
            end else begin
              decide_table_release = 1'b1;
            end
          end else if (decide_lookup.op == OP_RDNC) begin
            decide_table_release = 1'b1;
          end else if (decide_free != '0) begin
            decide_write = 1'b1;
            select = decide_free;
            new_way = fill_way;
            decide_table_release = 1'b1;
          end else if ((decide_victim != '0) && evict_free) begin
            // The reserved table entry stays with the eviction record
            outcome = SF_EVICT;
            decide_write = 1'b1;
            select = decide_victim;
            new_way = victim_way;
            new_way.mark = 1'b1;
            decide_evict_open = 1'b1;
          end else begin
            outcome = SF_RETRY;
            decide_table_release = 1'b1;
          end
        end
      endcase
    end

    // Qualify the actions
    decide_write = decide_write && decide_valid;
    decide_table_release = decide_table_release && decide_valid;
    decide_table_start = decide_table_start && decide_valid;
    decide_evict_open = decide_evict_open && decide_valid;
    decide_evict_close = decide_evict_close && decide_valid;
    decide_walk_more = decide_walk_more && decide_valid;
  end

  assign decide_table_release_index = decide_table_index;
  assign decide_table_start_hosts = invalidate;
  assign decide_table_start_entry = decide_lookup.entry;

  assign decide_evict_open_victim = line_of(victim_way.tag, decide_set);
  assign decide_evict_open_way = way_of(decide_victim);

  assign decide_victim_advance = decide_evict_open;
  assign decide_victim_next = (decide_evict_open_way == WAY_IDX_W'(WAYS - 1)) ? '0
      : decide_evict_open_way + 1'b1;

  // Build the outcome of a tracker lookup
  assign decide_result_valid = decide_valid && !decide_reset && !decide_flush;
  assign decide_result.entry = decide_lookup.entry;
  assign decide_result.outcome = outcome;
  assign decide_result.victim_line = decide_evict_open_victim;
  assign decide_result.wake_valid = wake;
  assign decide_result.wake_entry = wake ? evict_read_requester : '0;

  // Rewrite the set
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      way_t next_way;
      if (decide_reset) begin
        next_way = ways[way];
        next_way.sharers = ways[way].sharers & ~decide_hosts;
        next_way.owned = ways[way].owned && (next_way.sharers != '0);
        if ((next_way.sharers == '0) && !next_way.mark) begin
          next_way = '0;
        end
      end else begin
        next_way = select[way] ? new_way : ways[way];
      end
      decide_row_next[way] = WAY_W'(next_way);
    end
  end

endmodule
