// ----------------------------------------------------------------------------
// ksc_core_ctl_if.sv : decode parameters shared by the core units
// ----------------------------------------------------------------------------

// init pulses once per decode, in the cycle after the code tables have moved to current. The
// fields hold for the whole decode. list16 selects L = 16 over L = 8. For UCI, pc marks the
// parity-check positions (never frozen), uci_k counts the payload and CRC bits and crc11 selects
// CRC11 over CRC6.
interface ksc_core_ctl_if;
  import ksc_pkg::*;

  logic                            init;
  logic [ N_LOG_W-1:0]             n_log;
  logic                            pbch;
  logic [NUM_RNTI-1:0]             rnti_mask;
  logic [   CRC_W-1:0]             crc_seed;
  logic [NUM_RNTI-1:0][RNTI_W-1:0] rnti;
  logic                            et_en;
  logic [   N_MAX-1:0]             frozen;
  logic                            uci;
  logic                            crc11;
  logic [     K_W-1:0]             uci_k;
  logic [   N_MAX-1:0]             pc;
  logic                            list16;

  modport core(output init, n_log, pbch, rnti_mask, crc_seed, rnti, et_en, frozen, uci, crc11, uci_k, pc, list16);
  modport unit(input init, n_log, pbch, rnti_mask, crc_seed, rnti, et_en, frozen, uci, crc11, uci_k, pc, list16);
endinterface
