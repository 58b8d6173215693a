// ----------------------------------------------------------------------------
// ksc_core_tb_pkg.sv : decode jobs of the core testbench
// ----------------------------------------------------------------------------

package ksc_core_tb_pkg;
  import ksc_pkg::*;
  import ksc_model_pkg::*;

  `include "ksc_core_job.svh"

endpackage
