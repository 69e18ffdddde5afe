// Grant stage pool cover points

module slv_qos_cov
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic      [NUM_PIPES-1:0]                qos_dec_valid,
    input pipe_req_t [NUM_PIPES-1:0]                qos_dec_req,
    input logic      [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count,
    input logic      [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count
);

  localparam int ENTRIES = TRK_ENTRIES / NUM_PIPES;
  localparam int SLOTS = DBUF_SLOTS / NUM_PIPES;

  typedef enum int {
    POOL_EMPTY,
    POOL_SHARED,
    POOL_RESERVE_ONLY,
    POOL_FULL
  } pool_level_e;

  // Level of each pool of each pipeline
  covergroup cg_qos_pool with function sample (int pipe, pool_level_e entries, pool_level_e slots);
    cp_pipe: coverpoint pipe {bins pipe_0 = {0}; bins pipe_1 = {1};}
    cp_entries: coverpoint entries {
      bins empty = {POOL_EMPTY}; bins reserve_only = {POOL_RESERVE_ONLY}; bins full = {POOL_FULL};
    }
    cp_slots: coverpoint slots {
      bins empty = {POOL_EMPTY}; bins reserve_only = {POOL_RESERVE_ONLY}; bins full = {POOL_FULL};
    }
    pipe_x_entries: cross cp_pipe, cp_entries;
    pipe_x_slots: cross cp_pipe, cp_slots;
  endgroup

  cg_qos_pool cov_pool = new();

  // Entries and slots granted and not yet freed, as the grant stage counts them
  int entries_used[NUM_PIPES];
  int slots_used[NUM_PIPES];

  // The eviction reserve is never granted, so a pool is full once only it is left
  function automatic pool_level_e level_of(int used, int size, int evict, int rwd);
    if (used <= 0) return POOL_EMPTY;
    if (used >= size - evict) return POOL_FULL;
    if (used >= size - evict - rwd) return POOL_RESERVE_ONLY;
    return POOL_SHARED;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (entries_used[pipe]) begin
        entries_used[pipe] = 0;
        slots_used[pipe] = 0;
      end
    end else begin
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        cov_pool.sample(pipe, level_of(entries_used[pipe], ENTRIES, EVICT_RESERVE, RWD_RESERVE),
                        level_of(slots_used[pipe], SLOTS, 0, RWD_RESERVE));
        entries_used[pipe] += int'(qos_dec_valid[pipe]);
        slots_used[pipe] += int'(qos_dec_valid[pipe]);
        for (int host = 0; host < NUM_HOSTS; host++) begin
          entries_used[pipe] -= int'(trk_qos_entry_free_count[pipe][host]);
          slots_used[pipe] -= int'(dbuf_qos_slot_free_count[pipe][host]);
        end
      end
    end
  end

endmodule
