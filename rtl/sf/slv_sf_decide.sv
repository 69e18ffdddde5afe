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
    localparam int unsigned WAY_W = slv_sf_pkg::way_width(NUM_PIPES, NUM_HOSTS, SETS, BLOCK_SHIFT)
) (
    // Operation in the decide stage
    input logic                                    decide_valid_s3,
    input logic                                    decide_reset_s3,
    input logic                                    decide_flush_s3,
    input sf_lookup_t                              decide_lookup_s3,
    input logic       [      SET_W-1:0]            decide_set_s3,
    input logic       [  NUM_HOSTS-1:0]            decide_hosts_s3,
    input logic       [TABLE_IDX_W-1:0]            decide_table_index_s3,
    input logic       [       WAYS-1:0][WAY_W-1:0] decide_row_s3,
    input logic       [       WAYS-1:0]            decide_hit_s3,
    input logic       [       WAYS-1:0]            decide_free_s3,
    input logic       [       WAYS-1:0]            decide_victim_s3,
    input logic       [       WAYS-1:0]            decide_flush_first_s3,
    input logic                                    decide_flush_more_s3,
    input logic                                    decide_owner_match_s3,
    input logic                                    decide_record_found_s3,

    // Eviction record of the operation
    input logic                   evict_free_s3,
    input logic [  TRK_IDX_W-1:0] evict_read_requester_s3,
    input logic [     HOST_W-1:0] evict_read_host_s3,
    input logic                   evict_read_exclusive_s3,
    input logic [ DPA_LINE_W-1:0] evict_read_line_s3,
    input logic [  WAY_IDX_W-1:0] evict_read_way_s3,
    input logic [TABLE_IDX_W-1:0] evict_read_table_index_s3,

    // Set to write back
    output logic                       decide_write_s3,
    output logic [WAYS-1:0][WAY_W-1:0] decide_row_next_s3,

    // Outcome to the tracker
    output logic       decide_result_valid_s3,
    output sf_result_t decide_result_s3,

    // Table actions
    output logic                   decide_table_release_s3,
    output logic [TABLE_IDX_W-1:0] decide_table_release_index_s3,
    output logic                   decide_table_start_s3,
    output logic [TABLE_IDX_W-1:0] decide_table_start_index_s3,
    output logic [ DPA_LINE_W-1:0] decide_table_start_line_s3,
    output logic [  NUM_HOSTS-1:0] decide_table_start_hosts_s3,
    output logic                   decide_table_start_owner_valid_s3,
    output logic [     HOST_W-1:0] decide_table_start_owner_s3,
    output logic                   decide_table_start_tracked_s3,
    output logic [  TRK_IDX_W-1:0] decide_table_start_entry_s3,

    // Eviction record actions
    output logic                  decide_evict_open_s3,
    output logic [DPA_LINE_W-1:0] decide_evict_open_victim_s3,
    output logic [ WAY_IDX_W-1:0] decide_evict_open_way_s3,
    output logic                  decide_evict_close_s3,

    // Walker and victim pointer
    output logic decide_walk_more_s3,
    output logic decide_victim_advance_s3,
    output logic [WAY_IDX_W-1:0] decide_victim_next_s3
);

  typedef slv_sf_pkg::way_format#(
      .NUM_PIPES  (NUM_PIPES),
      .NUM_HOSTS  (NUM_HOSTS),
      .SETS       (SETS),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) sf_way;
  typedef sf_way::way_t way_t;

  localparam int unsigned WAY_TAG_W = slv_sf_pkg::way_tag_width(NUM_PIPES, SETS, BLOCK_SHIFT);

  localparam int unsigned WAY_USED_W = slv_sf_pkg::way_used_width(
      NUM_PIPES, NUM_HOSTS, SETS, BLOCK_SHIFT
  );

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
  way_t [WAYS-1:0] ways_s3;
  way_t hit_way_s3;
  way_t victim_way_s3;
  way_t flush_way_s3;
  logic [NUM_HOSTS-1:0] evict_sharers_s3;
  logic evict_owned_s3;

  always_comb begin
    hit_way_s3 = '0;
    victim_way_s3 = '0;
    flush_way_s3 = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      ways_s3[way] = way_t'(decide_row_s3[way][WAY_USED_W-1:0]);
      hit_way_s3 |= decide_hit_s3[way] ? ways_s3[way] : '0;
      victim_way_s3 |= decide_victim_s3[way] ? ways_s3[way] : '0;
      flush_way_s3 |= decide_flush_first_s3[way] ? ways_s3[way] : '0;
    end
    evict_sharers_s3 = ways_s3[evict_read_way_s3].sharers;
    evict_owned_s3   = ways_s3[evict_read_way_s3].owned;
  end

  // Compare the requester with the hit way
  logic [NUM_HOSTS-1:0] requester_bit_s3;
  logic hit_any_s3;
  logic requester_held_s3;
  logic foreign_owner_s3;
  logic [NUM_HOSTS-1:0] foreign_holders_s3;
  way_t fill_way_s3;

  assign requester_bit_s3 = NUM_HOSTS'(1) << decide_lookup_s3.host;
  assign hit_any_s3 = |decide_hit_s3;
  assign requester_held_s3 = |(hit_way_s3.sharers & requester_bit_s3);
  assign foreign_owner_s3 = hit_any_s3 && hit_way_s3.owned && !requester_held_s3;
  assign foreign_holders_s3 = hit_way_s3.sharers & ~requester_bit_s3;

  always_comb begin
    fill_way_s3.mark = 1'b0;
    fill_way_s3.owned = (decide_lookup_s3.op == OP_RDE);
    fill_way_s3.sharers = requester_bit_s3;
    fill_way_s3.tag =
        WAY_TAG_W'(slv_sf_pkg::tag_bits(decide_lookup_s3.dpa_line, NUM_PIPES, SETS, BLOCK_SHIFT));
  end

  // Decide the operation
  logic [WAYS-1:0] select_s3;
  way_t new_way_s3;
  logic [NUM_HOSTS-1:0] invalidate_s3;
  sf_outcome_e outcome_s3;
  logic wake_s3;

  always_comb begin
    outcome_s3 = SF_PROCEED;
    decide_write_s3 = 1'b0;
    select_s3 = '0;
    new_way_s3 = '0;
    invalidate_s3 = '0;
    decide_table_release_s3 = 1'b0;
    decide_table_start_s3 = 1'b0;
    decide_table_start_index_s3 = decide_table_index_s3;
    decide_table_start_line_s3 = decide_lookup_s3.dpa_line;
    decide_table_start_owner_valid_s3 = foreign_owner_s3;
    decide_table_start_owner_s3 = host_of(hit_way_s3.sharers);
    decide_table_start_tracked_s3 = 1'b1;
    decide_evict_open_s3 = 1'b0;
    decide_evict_close_s3 = 1'b0;
    decide_walk_more_s3 = 1'b0;
    wake_s3 = 1'b0;

    if (decide_reset_s3) begin
      // Every way is rewritten below
      decide_write_s3 = 1'b1;
    end else if (decide_flush_s3) begin
      if (decide_flush_first_s3 != '0) begin
        decide_write_s3 = 1'b1;
        select_s3 = decide_flush_first_s3;
        invalidate_s3 = flush_way_s3.sharers;
        decide_table_start_s3 = 1'b1;
        decide_table_start_line_s3 = slv_sf_pkg::line_of_way(
          DPA_LINE_W'(flush_way_s3.tag),
          DPA_LINE_W'(decide_set_s3),
          1'(PIPE),
          NUM_PIPES,
          SETS,
          BLOCK_SHIFT
        );
        decide_table_start_owner_valid_s3 = flush_way_s3.owned;
        decide_table_start_owner_s3 = host_of(flush_way_s3.sharers);
        decide_table_start_tracked_s3 = 1'b0;
        decide_walk_more_s3 = decide_flush_more_s3;
      end else begin
        decide_table_release_s3 = 1'b1;
      end
    end else begin
      case (decide_lookup_s3.op)
        OP_WRBACK: begin
          if (hit_any_s3 && hit_way_s3.owned && requester_held_s3) begin
            // A marked way keeps its tag and mark until its eviction refills it
            decide_write_s3 = 1'b1;
            select_s3 = decide_hit_s3;
            new_way_s3 = hit_way_s3.mark ?
            '{mark: 1'b1, owned: 1'b0, sharers: '0, tag: hit_way_s3.tag}
            : '0;
          end else if (!decide_owner_match_s3) begin
            outcome_s3 = SF_REFUSE;
          end
        end
        OP_EVICT: begin
          outcome_s3 = SF_WAIT_BI;
          if (decide_record_found_s3) begin
            decide_write_s3 = 1'b1;
            select_s3 = WAYS'(1) << evict_read_way_s3;
            new_way_s3 = '{
                mark: 1'b0,
                owned: evict_read_exclusive_s3,
                sharers: NUM_HOSTS'(1) << evict_read_host_s3,
                tag:
                WAY_TAG_W
                '(
                slv_sf_pkg::tag_bits(evict_read_line_s3, NUM_PIPES, SETS, BLOCK_SHIFT)
                )
            };
            invalidate_s3 = evict_sharers_s3;
            decide_table_start_s3 = 1'b1;
            decide_table_start_index_s3 = evict_read_table_index_s3;
            decide_table_start_owner_valid_s3 = evict_owned_s3;
            decide_table_start_owner_s3 = host_of(evict_sharers_s3);
            decide_evict_close_s3 = 1'b1;
            wake_s3 = 1'b1;
          end
        end
        default: begin
          if (hit_any_s3 && hit_way_s3.mark) begin
            outcome_s3 = SF_RETRY;
            decide_table_release_s3 = 1'b1;
          end else if (hit_any_s3) begin
            case (decide_lookup_s3.op)
              OP_RDNC: begin
                invalidate_s3 = foreign_owner_s3 ? hit_way_s3.sharers : '0;
              end
              OP_RDS: begin
                invalidate_s3 = foreign_owner_s3 ? hit_way_s3.sharers : '0;
                decide_write_s3 = 1'b1;
                select_s3 = decide_hit_s3;
                new_way_s3 = '{
                    mark: 1'b0,
                    owned: 1'b0,
                    sharers: (hit_way_s3.sharers & ~invalidate_s3) | requester_bit_s3,
                    tag: hit_way_s3.tag
                };
              end
              default: begin
                invalidate_s3 = foreign_holders_s3;
                decide_write_s3 = 1'b1;
                select_s3 = decide_hit_s3;
                new_way_s3 = '{
                    mark: 1'b0,
                    owned: 1'b1,
                    sharers: requester_bit_s3,
                    tag: hit_way_s3.tag
                };
              end
            endcase
            if (invalidate_s3 != '0) begin
              outcome_s3 = SF_WAIT_BI;
              decide_table_start_s3 = 1'b1;
            end else begin
              decide_table_release_s3 = 1'b1;
            end
          end else if (decide_lookup_s3.op == OP_RDNC) begin
            decide_table_release_s3 = 1'b1;
          end else if (decide_free_s3 != '0) begin
            decide_write_s3 = 1'b1;
            select_s3 = decide_free_s3;
            new_way_s3 = fill_way_s3;
            decide_table_release_s3 = 1'b1;
          end else if ((decide_victim_s3 != '0) && evict_free_s3) begin
            // The reserved table entry stays with the eviction record
            outcome_s3 = SF_EVICT;
            decide_write_s3 = 1'b1;
            select_s3 = decide_victim_s3;
            new_way_s3 = victim_way_s3;
            new_way_s3.mark = 1'b1;
            decide_evict_open_s3 = 1'b1;
          end else begin
            outcome_s3 = SF_RETRY;
            decide_table_release_s3 = 1'b1;
          end
        end
      endcase
    end

    // Qualify the actions
    decide_write_s3 = decide_write_s3 && decide_valid_s3;
    decide_table_release_s3 = decide_table_release_s3 && decide_valid_s3;
    decide_table_start_s3 = decide_table_start_s3 && decide_valid_s3;
    decide_evict_open_s3 = decide_evict_open_s3 && decide_valid_s3;
    decide_evict_close_s3 = decide_evict_close_s3 && decide_valid_s3;
    decide_walk_more_s3 = decide_walk_more_s3 && decide_valid_s3;
  end

  assign decide_table_release_index_s3 = decide_table_index_s3;
  assign decide_table_start_hosts_s3 = invalidate_s3;
  assign decide_table_start_entry_s3 = decide_lookup_s3.entry;

  assign decide_evict_open_victim_s3 = slv_sf_pkg::line_of_way(
      DPA_LINE_W'(victim_way_s3.tag),
      DPA_LINE_W'(decide_set_s3),
      1'(PIPE),
      NUM_PIPES,
      SETS,
      BLOCK_SHIFT
  );
  assign decide_evict_open_way_s3 = way_of(decide_victim_s3);

  assign decide_victim_advance_s3 = decide_evict_open_s3;
  assign decide_victim_next_s3 = (decide_evict_open_way_s3 == WAY_IDX_W'(WAYS - 1)) ? '0
      : decide_evict_open_way_s3 + 1'b1;

  // Build the outcome of a tracker lookup
  assign decide_result_valid_s3 = decide_valid_s3 && !decide_reset_s3 && !decide_flush_s3;
  assign decide_result_s3.entry = decide_lookup_s3.entry;
  assign decide_result_s3.outcome = outcome_s3;
  assign decide_result_s3.victim_line = decide_evict_open_victim_s3;
  assign decide_result_s3.wake_valid = wake_s3;
  assign decide_result_s3.wake_entry = wake_s3 ? evict_read_requester_s3 : '0;

  // Rewrite the set
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      way_t next_way_s3;
      if (decide_reset_s3) begin
        next_way_s3 = ways_s3[way];
        next_way_s3.sharers = ways_s3[way].sharers & ~decide_hosts_s3;
        next_way_s3.owned = ways_s3[way].owned && (next_way_s3.sharers != '0);
        if ((next_way_s3.sharers == '0) && !next_way_s3.mark) begin
          next_way_s3 = '0;
        end
      end else begin
        next_way_s3 = select_s3[way] ? new_way_s3 : ways_s3[way];
      end
      decide_row_next_s3[way] = WAY_W'(next_way_s3);
    end
  end

endmodule
