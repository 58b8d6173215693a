// ----------------------------------------------------------------------------
// ksc_core_final_if.sv : survivor choice at the end of a decode
// ----------------------------------------------------------------------------

// req pulses once the walk has ended and every unit is idle. valid pulses a few cycles later,
// and rnti holds from then until the next req. uci_bits holds each live slot's decided bits c_0 ..
// c_(K-1) of a UCI decode until the next UCI init, zero above K - 1. DCI and PBCH decodes leave
// it unwritten.
interface ksc_core_final_if;
  import ksc_pkg::*;

  logic                                        req;
  logic                                        valid;
  rnti_result_t [ NUM_RNTI-1:0]                rnti;
  logic         [ LIST_MAX-1:0][    A_MAX-1:0] payload;
  logic         [ LIST_MAX-1:0][UCI_K_MAX-1:0] uci_bits;

  modport core(output req, input valid, rnti, payload, uci_bits);
  modport crc(input req, output valid, rnti);
  modport path(output payload, uci_bits);
endinterface
