// ----------------------------------------------------------------------------
// ksc_job_if.sv : dispatch of one decode group to the front end
// ----------------------------------------------------------------------------

interface ksc_job_if;
  import ksc_pkg::*;

  // A job moves when valid, rr_ready and cb_ready are all high.
  logic                    valid;
  logic                    rr_ready;
  logic                    cb_ready;
  logic [     GROUP_W-1:0] group;
  logic [      CORE_W-1:0] core;
  logic [     DTYPE_W-1:0] dtype;
  logic [       CTX_W-1:0] ctx;
  logic [   CARRIER_W-1:0] carrier;
  logic [       CCE_W-1:0] cce;
  logic [    AL_LOG_W-1:0] al_log;
  logic [         A_W-1:0] a;
  logic [    NUM_RNTI-1:0] rnti_mask;
  logic                    list16;
  // UCI segment: index, payload bits with any filler, E_r and first LLR in the carrier region
  logic                    uci;
  logic                    uci_seg;
  logic [     UCI_A_W-1:0] uci_a;
  logic [    UCI_ER_W-1:0] uci_e;
  logic [UCI_OFFSET_W-1:0] uci_offset;
  // Set until the entry retires
  logic [ TABLE_DEPTH-1:0] cancel;

  modport sched(
      output valid, group, core, dtype, ctx, carrier, cce, al_log, a, rnti_mask, list16, uci, uci_seg, uci_a,
      uci_e, uci_offset, cancel,
      input rr_ready, cb_ready
  );
  modport rr(
      input valid, group, core, dtype, ctx, carrier, cce, al_log, a, rnti_mask, list16, uci, uci_seg, uci_a,
      uci_e, uci_offset, cancel,
      input cb_ready,
      output rr_ready
  );
  modport cb(
      input valid, group, core, dtype, ctx, carrier, cce, al_log, a, rnti_mask, list16, uci, uci_seg, uci_a,
      uci_e, uci_offset, cancel,
      input rr_ready,
      output cb_ready
  );
  modport observer(
      input valid, group, core, dtype, ctx, carrier, cce, al_log, a, rnti_mask, list16, uci, uci_seg, uci_a,
      uci_e, uci_offset, cancel,
                   rr_ready, cb_ready
  );
endinterface
