// Tracker entry

module slv_trk_entry
  import slv_pkg::*;
#(
    parameter int unsigned ORDER_W = 7,
    parameter int unsigned LOWER_W = 3,
    parameter int unsigned LOCAL_W = 7
) (
    input logic clk,
    input logic rst_n,

    // Allocation by a request
    input logic    alloc_set,
    input logic    alloc_refused,
    input logic    alloc_issue,
    input logic    alloc_lookup,
    input status_e alloc_status,
    input logic    alloc_blocked,
    input logic    alloc_release,

    // Allocation as an eviction
    input logic evict_alloc_set,

    // Kind of request held
    input logic entry_coherent_read,
    input logic entry_wrback,
    input logic entry_evict,
    input logic entry_write,

    // Predecessors and successor
    input logic               build_set,
    input logic               build_link,
    input logic [ORDER_W-1:0] build_count,
    input logic               wrback_hold,
    input logic [LOWER_W-1:0] lower_sum,
    input logic               link_clear,
    input logic               succ_set,
    input logic [LOCAL_W-1:0] succ_value,

    // Progress
    input logic issue_set,
    input logic lookup_set,
    input logic lookup_drop,
    input logic result_hit,
    input logic result_proceed,
    input logic result_wait_bi,
    input logic result_evict,
    input logic result_retry,
    input logic result_refuse,
    input logic wake_hit,
    input logic bi_done_hit,
    input logic evict_retire,
    input logic retry_release,
    input logic read_done,
    input logic write_done,
    input logic write_error,
    input logic take_hit,
    input logic lane_set,
    input logic take_free,
    input logic wake_now,
    input logic error_clear,
    input logic release_clear,

    // Entry state
    output logic    [        2:0] entry_state,
    output logic                  entry_valid,
    output logic                  entry_wait,
    output logic                  entry_lookup,
    output logic                  entry_held,
    output logic                  entry_drs,
    output logic                  entry_retire,
    output logic                  entry_ndr,
    output logic                  entry_lowerable,
    output logic    [ORDER_W-1:0] entry_count,
    output logic                  entry_link,
    output logic                  entry_succ_valid,
    output logic    [LOCAL_W-1:0] entry_succ,
    output logic                  entry_woken,
    output logic                  entry_passed,
    output logic                  entry_retry,
    output logic                  entry_release_pending,
    output status_e               entry_status,
    output logic                  entry_error_pending
);

  // Entry states, HELD waiting for back-invalidates or for an eviction
  typedef enum logic [2:0] {
    ENTRY_FREE   = 3'd0,
    ENTRY_WAIT   = 3'd1,
    ENTRY_ISSUED = 3'd2,
    ENTRY_NDR    = 3'd3,
    ENTRY_LOOKUP = 3'd4,
    ENTRY_HELD   = 3'd5,
    ENTRY_DRS    = 3'd6,
    ENTRY_RETIRE = 3'd7
  } entry_state_e;

  entry_state_e state_q;
  entry_state_e alloc_state;
  entry_state_e state_next;
  logic start;
  logic state_enable;

  assign start = alloc_set || evict_alloc_set;

  always_comb begin
    if (alloc_refused) begin
      alloc_state = ENTRY_NDR;
    end else if (alloc_issue) begin
      alloc_state = ENTRY_ISSUED;
    end else if (alloc_lookup) begin
      alloc_state = ENTRY_LOOKUP;
    end else begin
      alloc_state = ENTRY_WAIT;
    end
  end

  // Advance the state
  always_comb begin
    state_next = state_q;
    if (alloc_set) begin
      state_next = alloc_state;
    end else if (evict_alloc_set) begin
      state_next = ENTRY_WAIT;
    end else begin
      unique case (state_q)
        ENTRY_WAIT: begin
          if (issue_set) begin
            state_next = ENTRY_ISSUED;
          end else if (lookup_set) begin
            state_next = ENTRY_LOOKUP;
          end
        end
        ENTRY_LOOKUP: begin
          if (result_hit) begin
            if (evict_retire) begin
              state_next = ENTRY_FREE;
            end else if ((result_wait_bi && !bi_done_hit) || result_evict) begin
              state_next = ENTRY_HELD;
            end else if (result_refuse) begin
              state_next = ENTRY_RETIRE;
            end else begin
              state_next = ENTRY_WAIT;
            end
          end else if (lookup_drop) begin
            state_next = ENTRY_WAIT;
          end
        end
        ENTRY_HELD: begin
          if (evict_retire) begin
            state_next = ENTRY_FREE;
          end else if (bi_done_hit || wake_hit) begin
            state_next = ENTRY_WAIT;
          end
        end
        ENTRY_ISSUED: begin
          if (read_done && entry_coherent_read) begin
            state_next = ENTRY_DRS;
          end else if (lane_set) begin
            state_next = entry_write ? ENTRY_NDR : ENTRY_FREE;
          end
        end
        ENTRY_DRS: begin
          if (take_hit) begin
            state_next = ENTRY_RETIRE;
          end
        end
        ENTRY_RETIRE: begin
          if (lane_set) begin
            state_next = entry_write ? ENTRY_NDR : ENTRY_FREE;
          end
        end
        ENTRY_NDR: begin
          if (take_free) begin
            state_next = ENTRY_FREE;
          end
        end
        default: begin
          state_next = state_q;
        end
      endcase
    end
  end

  assign state_enable = start || issue_set || lookup_set || lookup_drop || result_hit ||
      wake_hit || bi_done_hit || read_done || take_hit || lane_set || take_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENTRY_FREE;
    end else if (state_enable) begin
      state_q <= state_next;
    end
  end

  assign entry_state = state_q;
  assign entry_valid = (state_q != ENTRY_FREE);
  assign entry_wait = (state_q == ENTRY_WAIT);
  assign entry_lookup = (state_q == ENTRY_LOOKUP);
  assign entry_held = (state_q == ENTRY_HELD);
  assign entry_drs = (state_q == ENTRY_DRS);
  assign entry_retire = (state_q == ENTRY_RETIRE);
  assign entry_ndr = (state_q == ENTRY_NDR);

  // A blocker count applies until issue, and an eviction's until its lookup
  assign entry_lowerable = !entry_wrback &&
      (entry_wait || (!entry_evict && (entry_lookup || entry_held)));

  // Count the WrBacks that hold the entry
  logic [ORDER_W-1:0] count_q;
  logic [ORDER_W-1:0] count_next;
  logic [LOWER_W:0] count_step;
  logic count_enable;

  // Net the raise and the lowerings first, so that one adder of the full width remains
  assign count_step = (LOWER_W + 1)'(wrback_hold) - (LOWER_W + 1)'(lower_sum);

  always_comb begin
    if (start) begin
      count_next = '0;
    end else if (build_set) begin
      count_next = build_count;
    end else begin
      count_next = count_q + ORDER_W'($signed(count_step));
    end
  end

  assign count_enable = start || build_set || wrback_hold || (lower_sum != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_enable) begin
      count_q <= count_next;
    end
  end

  assign entry_count = count_q;

  // Wait for the predecessor in the line; a blocked request waits until its link is known
  logic link_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= 1'b0;
    end else if (start || build_set || link_clear) begin
      if (alloc_set) begin
        link_q <= alloc_blocked;
      end else if (build_set) begin
        link_q <= build_link;
      end else begin
        link_q <= 1'b0;
      end
    end
  end

  assign entry_link = link_q;

  // Point at the entry that this one wakes
  logic succ_valid_q;
  logic [LOCAL_W-1:0] succ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      succ_valid_q <= 1'b0;
    end else if (start || succ_set) begin
      succ_valid_q <= !start;
    end
  end

  always_ff @(posedge clk) begin
    if (succ_set) begin
      succ_q <= succ_value;
    end
  end

  assign entry_succ_valid = succ_valid_q;
  assign entry_succ = succ_q;

  // Set woken on the wake; a refused request is woken at allocation
  logic woken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      woken_q <= 1'b0;
    end else if (start || wake_now) begin
      woken_q <= alloc_set ? alloc_refused : !evict_alloc_set;
    end
  end

  assign entry_woken = woken_q;

  // Record the filter's decision, counting a woken requester as passed
  logic passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= 1'b0;
    end else if (start || result_hit || wake_hit) begin
      if (start) begin
        passed_q <= 1'b0;
      end else if (result_hit) begin
        passed_q <= result_proceed || result_wait_bi;
      end else begin
        passed_q <= 1'b1;
      end
    end
  end

  assign entry_passed = passed_q;

  // Hold a retried lookup until an eviction retires
  logic retry_q;
  logic retry_set;

  assign retry_set = result_hit && result_retry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q <= 1'b0;
    end else if (start || retry_set || (retry_q && retry_release)) begin
      retry_q <= !start && retry_set && !retry_release;
    end
  end

  assign entry_retry = retry_q;

  // Queue the slot release that could not go out at once
  logic release_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending_q <= 1'b0;
    end else if (alloc_set || (result_hit && result_refuse) || release_clear) begin
      release_pending_q <= alloc_set ? alloc_release : (result_hit && result_refuse);
    end
  end

  assign entry_release_pending = release_pending_q;

  // Record the response status
  status_e status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= STATUS_OK;
    end else if (start || write_done || (result_hit && result_refuse)) begin
      if (alloc_set) begin
        status_q <= alloc_status;
      end else if (evict_alloc_set) begin
        status_q <= STATUS_OK;
      end else if (write_done) begin
        status_q <= write_error ? STATUS_WRITE_ERR : STATUS_OK;
      end else begin
        status_q <= STATUS_ACCESS_ERR;
      end
    end
  end

  assign entry_status = status_q;

  logic error_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pending_q <= 1'b0;
    end else if (start || write_done || error_clear) begin
      error_pending_q <= write_done && write_error;
    end
  end

  assign entry_error_pending = error_pending_q;

endmodule
