// Reference model package

package slv_model_pkg;
  import slv_pkg::*;

  `include "slv_model_types.svh"
  `include "slv_model_write.svh"
  `include "slv_model_txn.svh"
  `include "slv_model_line.svh"
  `include "slv_model_ranges.svh"
  `include "slv_model_blocks.svh"
  `include "slv_model_map.svh"
  `include "slv_model_load.svh"
  `include "slv_model_coherent.svh"
  `include "slv_model_ras.svh"
  `include "slv_model.svh"

endpackage
