// ----------------------------------------------------------------------------
// ksc_dec_if.sv : decoder core start, cancel and result
// ----------------------------------------------------------------------------

interface ksc_dec_if;
  import ksc_pkg::*;

  // start_group names the buffered group, which leaves the input buffer on a start or a drop.
  // A drop frees the buffer without a decode or a result, because the group is cancelled.
  logic                                      start;
  logic                                      drop;
  logic         [    GROUP_W-1:0]            start_group;
  logic                                      busy;
  logic         [TABLE_DEPTH-1:0]            cancel;
  // The result holds until res_ready, which the scheduler raises once every member of the group
  // has been handed to the result writer.
  logic                                      res_valid;
  logic                                      res_ready;
  logic         [    GROUP_W-1:0]            res_group;
  dec_status_e                               res_status;
  logic                                      res_list16;
  rnti_result_t [   NUM_RNTI-1:0]            res_rnti;
  logic         [   LIST_MAX-1:0][A_MAX-1:0] res_payload;
  logic         [DEC_CYCLE_W-1:0]            res_cycles;

  modport core(
      output start, drop, start_group, busy, res_valid, res_group, res_status, res_list16, res_rnti, res_payload,
               res_cycles,
      input cancel, res_ready
  );
  modport sched(
      input start, drop, start_group, busy, res_valid, res_group, res_status, res_list16, res_rnti, res_payload,
                res_cycles,
      output cancel, res_ready
  );
endinterface
