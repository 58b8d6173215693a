// ----------------------------------------------------------------------------
// ksc_core_step_if.sv : f and g step issue to the LLR array
// ----------------------------------------------------------------------------

interface ksc_core_step_if;
  import ksc_pkg::*;

  localparam int PE_COUNT = 64;
  localparam int BEAT_W = $clog2(N_MAX / 2 / PE_COUNT);

  // One beat of PE_COUNT LLRs of the child stage per cycle. At L = 16 every beat is issued for
  // pass A (slots 0 to 7) and then for pass B (slots 8 to 15), and first marks pass A's first beat.
  logic               valid;
  logic               gstep;
  logic [N_LOG_W-1:0] stage;
  logic [ BEAT_W-1:0] beat;
  logic               first;
  logic               pass;

  modport ctrl(output valid, gstep, stage, beat, first, pass);
  modport array(input valid, gstep, stage, beat, first, pass);
endinterface
