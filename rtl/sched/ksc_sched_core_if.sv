// ----------------------------------------------------------------------------
// ksc_sched_core_if.sv : decoder core signals and dispatched group queues
// ----------------------------------------------------------------------------

interface ksc_sched_core_if #(
    parameter int NUM_CORES = 2
);
  import ksc_pkg::*;
  import ksc_sched_pkg::*;

  // core ports
  logic         [NUM_CORES-1:0]                          start;
  logic         [NUM_CORES-1:0]                          drop;
  logic         [NUM_CORES-1:0]                          busy;
  logic         [NUM_CORES-1:0]                          res_valid;
  logic         [NUM_CORES-1:0]                          res_ready;
  dec_status_e  [NUM_CORES-1:0]                          res_status;
  // The record takes its list size from the table entry. The checker compares the two.
  // verilator lint_off UNUSEDSIGNAL
  logic         [NUM_CORES-1:0]                          res_list16;
  // verilator lint_on UNUSEDSIGNAL
  rnti_result_t [NUM_CORES-1:0][NUM_RNTI-1:0]            res_rnti;
  logic         [NUM_CORES-1:0][LIST_MAX-1:0][A_MAX-1:0] res_payload;

  // dispatched groups, oldest first per core
  logic         [NUM_CORES-1:0]                          head_valid;
  entry_vec_t   [NUM_CORES-1:0]                          head_members;
  // Segment 0 of a two-segment UCI, whose result gives no record
  logic         [NUM_CORES-1:0]                          head_partial;
  logic         [NUM_CORES-1:0]                          pop;

  modport top(
      output start, drop, busy, res_valid, res_status, res_list16, res_rnti, res_payload,
      input res_ready
  );
  modport dispatch(
      input start, drop, busy, res_valid, pop,
      output head_valid, head_members, head_partial
  );
  modport retire(
      input res_valid, res_status, res_rnti, res_payload, head_valid, head_members, head_partial,
      output res_ready, pop
  );
endinterface
