// ----------------------------------------------------------------------------
// ksc_sched_disp_if.sv : oldest ready group from table to dispatch
// ----------------------------------------------------------------------------

// grp_* hold for the one cycle after take. grp_valid is low when the pick was no longer ready.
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
  entry_vec_t drop;
  logic       seg1_load;
  entry_idx_t seg1_group;

  modport store(
      output pick_valid, grp_valid, grp_leader, grp_cand, grp_members, cancel,
      input take, drop, seg1_load, seg1_group
  );
  modport dispatch(
      input pick_valid, grp_valid, grp_leader, grp_cand, grp_members, cancel,
      output take, drop, seg1_load, seg1_group
  );
endinterface
