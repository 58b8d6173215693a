// ----------------------------------------------------------------------------
// ksc_core_path_if.sv : LLR array and path manager exchange
// ----------------------------------------------------------------------------

// The array names the step in its PE cycle (pe_*) so that the path manager can return the
// partial sums of that step (beta) in the same cycle. The registered PE outputs (alpha) and the
// node statistics formed from them are valid in the cycle after the PE cycle. A copy replaces
// each live path's pointer row by its parent's row at the end of the cycle.
interface ksc_core_path_if;
  import ksc_pkg::*;

  localparam int PE_COUNT = 64;
  localparam int NODE_SORT = 8;
  localparam int SUM_W = 13;

  // step in its PE cycle
  logic                                           pe_valid;
  logic                                           pe_gstep;
  logic [  N_LOG_W-1:0]                           pe_stage;
  logic [          1:0]                           pe_beat;
  logic [LIST_SIZE-1:0][ PE_COUNT-1:0]            beta;

  // registered PE outputs and node statistics
  logic                                           alpha_valid;
  logic                                           alpha_first;
  logic [LIST_SIZE-1:0][ PE_COUNT-1:0][LLR_W-1:0] alpha;
  logic [LIST_SIZE-1:0][    SUM_W-1:0]            neg_sum;
  logic [LIST_SIZE-1:0][    SUM_W-1:0]            pos_sum;
  logic [LIST_SIZE-1:0][NODE_SORT-1:0]            hard;
  logic [LIST_SIZE-1:0][NODE_SORT-1:0][      2:0] order;
  logic [LIST_SIZE-1:0][NODE_SORT-1:0][LLR_W-2:0] order_abs;

  // path copies
  logic                                           copy_valid;
  logic [LIST_SIZE-1:0][   PATH_W-1:0]            copy_parent;
  logic [LIST_SIZE-1:0]                           live;

  modport array(
      output pe_valid, pe_gstep, pe_stage, pe_beat, alpha_valid, alpha_first, alpha,
                neg_sum, pos_sum, hard, order, order_abs,
      input beta, copy_valid, copy_parent, live
  );
  modport path(
      input pe_valid, pe_gstep, pe_stage, pe_beat, alpha_valid, alpha_first, alpha,
               neg_sum, pos_sum, hard, order, order_abs,
      output beta, copy_valid, copy_parent, live
  );
endinterface
