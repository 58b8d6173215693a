// ----------------------------------------------------------------------------
// ksc_tb_pkg.sv : top-level testbench classes
// ----------------------------------------------------------------------------

package ksc_tb_pkg;
  import ksc_model_pkg::*;

  `include "ksc_tb_util.svh"
  `include "ksc_tb_uci_code.svh"
  `include "ksc_tb_types.svh"
  `include "ksc_tb_pbch.svh"
  `include "ksc_tb_cov.svh"
  `include "ksc_tb_gate.svh"
  `include "ksc_tb_mem.svh"
  `include "ksc_tb_apb.svh"
  `include "ksc_tb_demap.svh"
  `include "ksc_tb_sb.svh"
  `include "ksc_tb_host.svh"
  `include "ksc_tb_env.svh"
  `include "ksc_tb_reset_tests.svh"
  `include "ksc_tb_stream_order_tests.svh"
  `include "ksc_tb_abort_sweep_tests.svh"
  `include "ksc_tb_rr_cancel_tests.svh"
  `include "ksc_tb_tests.svh"
  `include "ksc_tb_random.svh"
  `include "ksc_tb_rules.svh"
  `include "ksc_tb_bounds.svh"
  `include "ksc_tb_uci_tests.svh"
  `include "ksc_tb_list_tests.svh"

endpackage
