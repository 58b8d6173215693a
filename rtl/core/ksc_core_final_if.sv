// ----------------------------------------------------------------------------
// ksc_core_final_if.sv : survivor choice at the end of a decode
// ----------------------------------------------------------------------------

// req pulses once the walk has ended and every unit is idle. valid pulses a few cycles later,
// and rnti holds from then until the next req.
interface ksc_core_final_if;
  import ksc_pkg::*;

  logic                                    req;
  logic                                    valid;
  rnti_result_t [ NUM_RNTI-1:0]            rnti;
  logic         [LIST_SIZE-1:0][A_MAX-1:0] payload;

  modport core(output req, input valid, rnti, payload);
  modport crc(input req, output valid, rnti);
  modport path(output payload);
endinterface
