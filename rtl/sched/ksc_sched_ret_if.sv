// ----------------------------------------------------------------------------
// ksc_sched_ret_if.sv : entry picked for hand-off, from table to retire
// ----------------------------------------------------------------------------

// sel_hit and sel_abort carry the current cycle's cancel events on the picked entry, formed per
// entry ahead of the pick.
interface ksc_sched_ret_if;
  import ksc_pkg::*;
  import ksc_sched_pkg::*;

  logic                       advance;
  entry_vec_t                 members;
  logic       [   CORE_W-1:0] members_core;
  logic                       sel_valid;
  entry_idx_t                 sel_idx;
  rec_base_t                  sel_base;
  logic       [ NUM_RNTI-1:0] sel_mask;
  result_e                    sel_code;
  logic                       sel_cancel;
  logic                       sel_decoded;
  logic                       sel_pbch;
  logic                       sel_hit;
  logic                       sel_abort;
  logic                       sel_uci;
  logic                       sel_two;
  logic                       sel_seg0_done;
  logic       [   CORE_W-1:0] sel_pay_core;

  // Segment 0 result of a two-segment UCI taken from its core
  logic                       absorb;
  entry_idx_t                 absorb_idx;
  logic                       absorb_done;
  logic       [   CORE_W-1:0] absorb_core;

  // Read by the MIB unit only, which a build without the PBCH path leaves out
  // verilator lint_off UNUSEDSIGNAL
  logic       [CELL_ID_W-1:0] sel_cell_id;
  logic       [   LMAX_W-1:0] sel_lmax;
  // verilator lint_on UNUSEDSIGNAL

  modport store(
      input advance, members, members_core, absorb, absorb_idx, absorb_done, absorb_core,
      output sel_valid, sel_idx, sel_base, sel_mask, sel_code, sel_cancel, sel_decoded, sel_pbch,
      sel_hit, sel_abort, sel_cell_id, sel_lmax, sel_uci, sel_two, sel_seg0_done, sel_pay_core
  );
  modport retire(
      output advance, members, members_core, absorb, absorb_idx, absorb_done, absorb_core,
      input sel_valid, sel_idx, sel_base, sel_mask, sel_code, sel_cancel, sel_decoded, sel_pbch,
      sel_hit, sel_abort, sel_cell_id, sel_lmax, sel_uci, sel_two, sel_seg0_done, sel_pay_core
  );
endinterface
