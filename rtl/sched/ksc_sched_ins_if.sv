// ----------------------------------------------------------------------------
// ksc_sched_ins_if.sv : checked descriptor into the candidate table
// ----------------------------------------------------------------------------

// code RES_NONE when every check passed
interface ksc_sched_ins_if;
  import ksc_pkg::*;
  import ksc_sched_pkg::*;

  logic                        valid;
  cand_t                       cand;
  result_e                     code;
  logic                        has_ctx;
  logic    [REGION_ROWS_W-1:0] need_rows;
  logic                        covered;
  logic                        mark;

  modport check(output valid, cand, code, has_ctx, need_rows, covered, mark);
  modport store(input valid, cand, code, has_ctx, need_rows, covered, mark);
endinterface
