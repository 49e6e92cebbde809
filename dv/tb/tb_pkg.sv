// Testbench classes

package tb_pkg;

  import plc_pkg::*;

  localparam int unsigned EVENT_W = TRACE_W - 32;

  `include "tb_ref_dpi.svh"
  `include "tb_rng.svh"
  `include "tb_axi_master.svh"
  `include "tb_apb_master.svh"
  `include "tb_mem_model.svh"
  `include "tb_scoreboard.svh"
  `include "tb_env.svh"

endpackage
