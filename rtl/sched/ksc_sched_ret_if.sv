// ----------------------------------------------------------------------------
// ksc_sched_ret_if.sv : entry picked for hand-off, from table to retire
// ----------------------------------------------------------------------------

// advance moves the retire pipeline. members lists the entries of the decode result being
// retired that may still be picked.
interface ksc_sched_ret_if;
  import ksc_pkg::*;
  import ksc_sched_pkg::*;

  logic                      advance;
  entry_vec_t                members;
  logic                      sel_valid;
  entry_idx_t                sel_idx;
  rec_base_t                 sel_base;
  logic       [NUM_RNTI-1:0] sel_mask;
  result_e                   sel_code;
  logic                      sel_cancel;
  logic                      sel_decoded;

  modport store(
      input advance, members,
      output sel_valid, sel_idx, sel_base, sel_mask, sel_code, sel_cancel, sel_decoded
  );
  modport retire(
      output advance, members,
      input sel_valid, sel_idx, sel_base, sel_mask, sel_code, sel_cancel, sel_decoded
  );
endinterface
