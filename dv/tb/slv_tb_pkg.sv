// Testbench package

package slv_tb_pkg;
  import slv_pkg::*;
  import slv_model_pkg::*;
  import slv_tb_regs_pkg::*;

  // AXI ID layout {ras, entry, slot}
  localparam int unsigned ID_SLOT_LSB = 0;
  localparam int unsigned ID_ENTRY_LSB = SLOT_IDX_W;
  localparam int unsigned ID_RAS_BIT = SLOT_IDX_W + TRK_IDX_W;

  typedef class slv_tb_cache;

  `include "slv_tb_rng.svh"
  `include "slv_tb_gen.svh"
  `include "slv_tb_host_ctl.svh"
  `include "slv_tb_mem_ctl.svh"
  `include "slv_tb_private_gen.svh"

  // Shared state of one run
  longint cycle;
  slv_model model;
  slv_tb_host_ctl host_ctl[MAX_HOSTS];
  slv_tb_mem_ctl mem_ctl;
  longint seed;
  bit verbose;

  `include "slv_tb_cache.svh"
  `include "slv_tb_apb.svh"
  `include "slv_tb_env.svh"
  `include "slv_tb_tests.svh"
  `include "slv_tb_coherent_env.svh"
  `include "slv_tb_coherent_tests.svh"
  `include "slv_tb_filter_tests.svh"
  `include "slv_tb_capacity_tests.svh"
  `include "slv_tb_qos_tests.svh"
  `include "slv_tb_qos_min_tests.svh"
  `include "slv_tb_qos_edge_tests.svh"
  `include "slv_tb_regs_tests.svh"
  `include "slv_tb_ras_tests.svh"
  `include "slv_tb_port_tests.svh"
  `include "slv_tb_perf_tests.svh"
  `include "slv_tb_edge_tests.svh"
  `include "slv_tb_lane_tests.svh"
  `include "slv_tb_reset_tests.svh"

endpackage
