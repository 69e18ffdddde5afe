// Register block checker

module slv_csr_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_csr_psel,
    input logic                  apb_csr_penable,
    input logic                  apb_csr_pwrite,
    input logic [APB_ADDR_W-1:0] apb_csr_paddr,
    input logic [APB_DATA_W-1:0] apb_csr_pwdata,
    input logic                  csr_apb_pready,
    input logic                  csr_apb_pslverr,

    input range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_dec_range,
    input logic   [NUM_HOSTS-1:0]                      dcm_csr_host_coherent,

    input logic ras_csr_error_valid,
    input logic csr_ras_error_pop,
    input logic event_valid,
    input logic event_pop,
    input logic [4:0] event_count,
    input logic [2:0] cmd_count,

    input qos_host_cfg_t [NUM_HOSTS-1:0] csr_qos_host_cfg,
    input logic cmd_refused_l,
    input logic range_event_valid,
    input logic min_refused_l,

    input logic [NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0] hport_csr_error_pulse,
    input logic [NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0] port_error_clear,
    input logic [NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0][PORT_ERROR_COUNT_W-1:0] port_error_count_q
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic access;

  assign access = apb_csr_psel && apb_csr_penable;

  // Check the APB requester
  access_after_setup :
  assert property (access |-> $past(apb_csr_psel && !apb_csr_penable))
  else $error("APB access phase without a setup phase");

  access_stable :
  assert property (access |-> $stable(
      apb_csr_paddr
  ) && $stable(
      apb_csr_pwrite
  ) && (!apb_csr_pwrite || $stable(
      apb_csr_pwdata
  )))
  else $error("APB address, direction or data changed between setup and access");

  // Check the APB completer
  zero_wait :
  assert property (csr_apb_pready)
  else $error("pready low");

  error_in_access :
  assert property (csr_apb_pslverr |-> access)
  else $error("pslverr outside an access phase");

  // Check the queues
  error_pop_valid :
  assert property (csr_ras_error_pop |-> ras_csr_error_valid)
  else $error("error queue popped while empty");

  event_pop_valid :
  assert property (event_pop |-> event_valid)
  else $error("event log popped while empty");

  event_count_bound :
  assert property (event_count <= 5'd16)
  else $error("event log count above its depth");

  command_count_bound :
  assert property (cmd_count <= 3'd4)
  else $error("command queue count above its depth");

  // Check the local event sources
  one_local_event :
  assert property ($onehot0({cmd_refused_l, range_event_valid, min_refused_l}))
  else $error("two register block events in one cycle");

  // Check that the minimums leave part of each shared pool
  localparam int MIN_ENTRIES_LIMIT = TRK_ENTRIES / NUM_PIPES - EVICT_RESERVE - RWD_RESERVE - 1;
  localparam int MIN_SLOTS_LIMIT = DBUF_SLOTS / NUM_PIPES - RWD_RESERVE - 1;

  int min_entries_sum;
  int min_slots_sum;

  always_comb begin
    min_entries_sum = 0;
    min_slots_sum   = 0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      min_entries_sum += int'(csr_qos_host_cfg[host].min_entries);
      min_slots_sum += int'(csr_qos_host_cfg[host].min_slots);
    end
  end

  minimums_fit :
  assert property ((min_entries_sum <= MIN_ENTRIES_LIMIT) && (min_slots_sum <= MIN_SLOTS_LIMIT))
  else $error("minimums %0d entries, %0d slots exceed the pools", min_entries_sum, min_slots_sum);

  // Check the protocol error counters
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_count_host
    for (genvar kind = 0; kind < PORT_ERROR_KINDS; kind++) begin : g_kind
      logic [PORT_ERROR_COUNT_W-1:0] count;
      logic [PORT_ERROR_COUNT_W-1:0] expected_q;
      logic started_q;

      assign count = port_error_count_q[host][kind];

      // Predict the count from the pulse and the clear of the cycle before
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          started_q  <= 1'b0;
          expected_q <= '0;
        end else begin
          started_q <= 1'b1;
          if (port_error_clear[host][kind]) begin
            expected_q <= PORT_ERROR_COUNT_W'(hport_csr_error_pulse[host][kind]);
          end else if (hport_csr_error_pulse[host][kind] && (count != '1)) begin
            expected_q <= count + 1'b1;
          end else begin
            expected_q <= count;
          end
        end
      end

      count_step :
      assert property (started_q |-> (count == expected_q))
      else $error("host %0d kind %0d: count %0d, expected %0d", host, kind, count, expected_q);
    end
  end

  // Check the decoder ranges
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    range_frozen_while_coherent :
    assert property ($past(dcm_csr_host_coherent[host]) |-> $stable(csr_dec_range[host]))
    else $error("range of host %0d changed while it owned a coherent block", host);

    for (genvar first = 0; first < RANGES_PER_HOST; first++) begin : g_first
      for (genvar second = first + 1; second < RANGES_PER_HOST; second++) begin : g_second
        range_t a;
        range_t b;

        assign a = csr_dec_range[host][first];
        assign b = csr_dec_range[host][second];

        no_hpa_overlap :
        assert property (
            !(a.enable && b.enable && (a.hpa_base <= b.hpa_limit) && (b.hpa_base <= a.hpa_limit)))
        else $error("host %0d ranges %0d and %0d overlap in HPA", host, first, second);

        no_dpa_overlap :
        assert property (
            !(a.enable && b.enable &&
            (longint'(a.dpa_base) <= longint'(b.dpa_base) + longint'(b.hpa_limit) - longint'(b.hpa_base)) &&
            (longint'(b.dpa_base) <= longint'(a.dpa_base) + longint'(a.hpa_limit) - longint'(a.hpa_base))))
        else $error("host %0d ranges %0d and %0d overlap in DPA", host, first, second);
      end
    end
  end

endmodule
