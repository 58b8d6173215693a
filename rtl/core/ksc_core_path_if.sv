// ----------------------------------------------------------------------------
// ksc_core_path_if.sv : LLR array and path manager exchange
// ----------------------------------------------------------------------------

interface ksc_core_path_if;
  import ksc_pkg::*;

  localparam int PE_COUNT = 64;
  localparam int NODE_SORT = 8;
  localparam int SUM_W = 13;
  localparam int SORT_POS_W = $clog2(NODE_SORT);
  localparam int BEAT_W = $clog2(N_MAX / 2 / PE_COUNT);

  // Step in its read and PE cycles. pe_pass names the slots of the PE cycle (slot
  // PASS_PATHS x pe_pass + l on lane l), and beta is that pass's beta in the PE cycle.
  logic                                                step_valid;
  logic [  N_LOG_W-1:0]                                step_stage;
  logic [   BEAT_W-1:0]                                step_beat;
  logic                                                step_pass;
  logic                                                pe_valid;
  logic                                                pe_gstep;
  logic [  N_LOG_W-1:0]                                pe_stage;
  logic                                                pe_pass;
  logic [PASS_PATHS-1:0][ PE_COUNT-1:0]                beta;

  // Beat sums of one pass, a cycle after the PE cycle. alpha_first marks a pass's first beat.
  logic                                                alpha_valid;
  logic                                                alpha_first;
  logic                                                alpha_pass;
  logic [PASS_PATHS-1:0][    SUM_W-1:0]                neg_sum;
  logic [PASS_PATHS-1:0][    SUM_W-1:0]                pos_sum;

  // Order statistics of every slot, valid in the node's issue cycle
  logic [ LIST_MAX-1:0][NODE_SORT-1:0]                 hard;
  logic [ LIST_MAX-1:0][NODE_SORT-1:0][SORT_POS_W-1:0] order;
  logic [ LIST_MAX-1:0][NODE_SORT-1:0][     LLR_W-2:0] order_abs;
  logic [ LIST_MAX-1:0][    LLR_W-2:0]                 least_abs;
  logic [ LIST_MAX-1:0]                                parity;
  logic [ LIST_MAX-1:0][    LLR_W-2:0]                 parity_abs;

  // Path copies, at the end of the cycle. copy_from is copy_parent as one bit per slot.
  logic                                                copy_valid;
  logic [ LIST_MAX-1:0][   PATH_W-1:0]                 copy_parent;
  logic [ LIST_MAX-1:0][ LIST_MAX-1:0]                 copy_from;
  logic [ LIST_MAX-1:0]                                live;

  modport array(
      output step_valid, step_stage, step_beat, step_pass, pe_valid, pe_gstep, pe_stage, pe_pass,
                alpha_valid, alpha_first, alpha_pass, neg_sum, pos_sum, hard, order, order_abs, least_abs, parity,
                parity_abs,
      input beta, copy_valid, copy_parent, copy_from, live
  );
  modport path(
      input step_valid, step_stage, step_beat, step_pass, pe_valid, pe_gstep, pe_stage, pe_pass,
               alpha_valid, alpha_first, alpha_pass, neg_sum, pos_sum, hard, order, order_abs, least_abs, parity,
               parity_abs,
      output beta, copy_valid, copy_parent, copy_from, live
  );
endinterface
