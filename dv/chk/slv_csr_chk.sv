// Register block checker

module slv_csr_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8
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
    input logic [2:0] cmd_count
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
