// ----------------------------------------------------------------------------
// ksc_sched_disp_if.sv : oldest ready group from table to dispatch
// ----------------------------------------------------------------------------

// take commits the registered pick. One cycle later grp_valid says whether the group was still
// ready, and grp_* describe it for that one cycle.
interface ksc_sched_disp_if;
  import ksc_pkg::*;
  import ksc_sched_pkg::*;

  logic       pick_valid;
  logic       take;
  logic       grp_valid;
  entry_idx_t grp_leader;
  cand_t      grp_cand;
  entry_vec_t grp_members;
  entry_vec_t cancel;

  modport store(
      output pick_valid, grp_valid, grp_leader, grp_cand, grp_members, cancel,
      input take
  );
  modport dispatch(
      input pick_valid, grp_valid, grp_leader, grp_cand, grp_members, cancel,
      output take
  );
endinterface
