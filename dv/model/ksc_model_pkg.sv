// ----------------------------------------------------------------------------
// ksc_model_pkg.sv : reference model of the decoder core
// ----------------------------------------------------------------------------

package ksc_model_pkg;
  import ksc_pkg::*;
  import ksc_tables_pkg::*;

  `include "ksc_model_code.svh"
  `include "ksc_model_scl.svh"
  `include "ksc_model_frames.svh"

endpackage
