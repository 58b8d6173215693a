// ----------------------------------------------------------------------------
// ksc_core_tb_pkg.sv : decode jobs of the core testbench
// ----------------------------------------------------------------------------

package ksc_core_tb_pkg;
  import ksc_pkg::*;
  import ksc_model_pkg::*;

  localparam int LIST_SHORT = 8;
  localparam int LIST_LONG = 16;

  `include "ksc_core_job.svh"

endpackage
