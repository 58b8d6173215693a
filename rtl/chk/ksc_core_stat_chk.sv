// ----------------------------------------------------------------------------
// ksc_core_stat_chk.sv : node statistics sums against plain lane sums
// ----------------------------------------------------------------------------

module ksc_core_stat_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                    clk,
    input logic                    load,
    input llr_abs_t [PE_COUNT-1:0] neg_magnitude,
    input llr_abs_t [PE_COUNT-1:0] pos_magnitude,
    input logic     [ N_LOG_W-1:0] stage,
    input logic     [   SUM_W-1:0] neg_sum,
    input logic     [   SUM_W-1:0] pos_sum
);

  default clocking cb @(posedge clk);
  endclocking

  localparam int PE_LOG = $clog2(PE_COUNT);

  // ==========================================================================
  // Plain sums of the node's lanes
  // ==========================================================================

  logic [SUM_W-1:0] neg_total;
  logic [SUM_W-1:0] pos_total;

  always_comb begin
    neg_total = '0;
    pos_total = '0;
    for (int i = 0; i < PE_COUNT; i++) begin
      if ((stage >= N_LOG_W'(PE_LOG)) || (i < (1 << stage))) begin
        neg_total = neg_total + SUM_W'(neg_magnitude[i]);
        if (i < REP_MAX) pos_total = pos_total + SUM_W'(pos_magnitude[i]);
      end
    end
  end

  // ==========================================================================
  // Sums in the node's first cycle
  // ==========================================================================

  a_neg_sum :
  assert property (load |=> neg_sum == $past(neg_total))
  else $error("neg_sum %0d, lanes sum to %0d", neg_sum, $past(neg_total));

  a_pos_sum :
  assert property (load |=> pos_sum == $past(pos_total))
  else $error("pos_sum %0d, lanes sum to %0d", pos_sum, $past(pos_total));

endmodule
