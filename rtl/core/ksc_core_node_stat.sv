// ----------------------------------------------------------------------------
// ksc_core_node_stat.sv : penalty sums and reliability order of one lane
// ----------------------------------------------------------------------------

module ksc_core_node_stat
  import ksc_pkg::*;
  import ksc_core_pkg::*;
#(
    localparam int PASSES = LIST_MAX / PASS_PATHS
) (
    input  logic                                                  clk,
    input  logic                                                  load,
    input  logic                                                  pass,
    input  llr_abs_t [NODE_BITS-1:0]                              magnitude,
    input  logic     [ PE_COUNT-1:0]                              negative,
    input  llr_abs_t [ PE_COUNT-1:0]                              neg_magnitude,
    input  llr_abs_t [ PE_COUNT-1:0]                              pos_magnitude,
    input  logic     [  N_LOG_W-1:0]                              stage,
    output logic     [    SUM_W-1:0]                              neg_sum,
    output logic     [    SUM_W-1:0]                              pos_sum,
    output logic     [   PASSES-1:0][NODE_BITS-1:0]                 hard,
    output logic     [   PASSES-1:0][NODE_BITS-1:0][NODE_POS_W-1:0] order,
    output llr_abs_t [   PASSES-1:0][NODE_BITS-1:0]                 order_abs,
    output llr_abs_t [   PASSES-1:0]                              least_abs,
    output logic     [   PASSES-1:0]                              parity,
    output llr_abs_t [   PASSES-1:0]                              parity_abs
);

  localparam int REP_LANES = REP_MAX;
  localparam int GROUP = 8;
  localparam int NEG_GROUPS = PE_COUNT / GROUP;
  localparam int POS_GROUPS = REP_LANES / GROUP;
  localparam int PART_W = ABS_W + $clog2(GROUP);

  // Carry-save group sum
  typedef logic [1:0][PART_W-1:0] part_t;

  // 4:2 compression, no carry out of PART_W because a group total fits there
  function automatic part_t compress4(input logic [3:0][PART_W-1:0] term);
    logic [PART_W-1:0] sum_low;
    logic [PART_W-1:0] carry_low;
    logic [PART_W-1:0] sum_high;
    logic [PART_W-1:0] carry_high;
    sum_low    = term[0] ^ term[1] ^ term[2];
    carry_low  = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
    sum_high   = sum_low ^ carry_low ^ term[3];
    carry_high = ((sum_low & carry_low) | (sum_low & term[3]) | (carry_low & term[3])) << 1;
    return {carry_high, sum_high};
  endfunction

  // Group of 8 lanes
  function automatic part_t compress(input logic [GROUP-1:0][PART_W-1:0] term);
    part_t low;
    part_t high;
    low  = compress4(term[3:0]);
    high = compress4(term[7:4]);
    return compress4({high, low});
  endfunction

  // ==========================================================================
  // Lane masks
  // ==========================================================================

  logic [PE_COUNT-1:0] lane_on;

  always_comb begin
    for (int i = 0; i < PE_COUNT; i++) begin
      lane_on[i] = (stage >= N_LOG_W'(6)) || (i < (1 << stage));
    end
  end

  // ==========================================================================
  // PE cycle: group sums, pairwise order and the least reliable lane
  // ==========================================================================

  part_t    [NEG_GROUPS-1:0]                neg_part;
  part_t    [POS_GROUPS-1:0]                pos_part;
  logic     [ NODE_BITS-1:0][      ABS_W:0] key;
  logic     [ NODE_BITS-1:0][NODE_BITS-1:0] ahead;
  llr_abs_t                                 least;
  logic                                     odd;

  always_comb begin
    for (int g = 0; g < NEG_GROUPS; g++) begin
      logic [GROUP-1:0][PART_W-1:0] term;
      for (int i = 0; i < GROUP; i++) begin
        term[i] = lane_on[GROUP*g+i] ? PART_W'(neg_magnitude[GROUP*g+i]) : '0;
      end
      neg_part[g] = compress(term);
    end
    for (int g = 0; g < POS_GROUPS; g++) begin
      logic [GROUP-1:0][PART_W-1:0] term;
      for (int i = 0; i < GROUP; i++) begin
        term[i] = lane_on[GROUP*g+i] ? PART_W'(pos_magnitude[GROUP*g+i]) : '0;
      end
      pos_part[g] = compress(term);
    end
  end

  // Ascending |alpha|, lower lane on ties, unused lanes last
  always_comb begin
    for (int i = 0; i < NODE_BITS; i++) begin
      key[i] = lane_on[i] ? {1'b0, magnitude[i]} : {1'b1, {ABS_W{1'b0}}};
    end
    for (int i = 0; i < NODE_BITS; i++) begin
      for (int j = 0; j < NODE_BITS; j++) begin
        if (i < j) ahead[i][j] = key[i] <= key[j];
        else if (i > j) ahead[i][j] = key[i] < key[j];
        else ahead[i][j] = 1'b0;
      end
    end
    least = '0;
    odd   = 1'b0;
    for (int i = 0; i < NODE_BITS; i++) begin
      logic first;
      first = 1'b1;
      for (int j = 0; j < NODE_BITS; j++) begin
        if ((j != i) && !ahead[i][j]) first = 1'b0;
      end
      if (first) least = least | key[i][ABS_W-1:0];
      odd = odd ^ (lane_on[i] && negative[i]);
    end
  end

  part_t [NEG_GROUPS-1:0]                                neg_part_q;
  part_t [POS_GROUPS-1:0]                                pos_part_q;
  logic  [    PASSES-1:0][NODE_BITS-1:0][      ABS_W:0] key_q;
  logic  [    PASSES-1:0][NODE_BITS-1:0][NODE_BITS-1:0] ahead_q;

  always_ff @(posedge clk) begin
    if (load) begin
      neg_part_q <= neg_part;
      pos_part_q <= pos_part;
    end
  end

  // One register set per pass, so pass A's order stays in place while pass B is in the PE cycle
  for (genvar p = 0; p < PASSES; p++) begin : g_pass
    always_ff @(posedge clk) begin
      if (load && (pass == 1'(p))) begin
        key_q[p]      <= key;
        ahead_q[p]    <= ahead;
        hard[p]       <= negative[NODE_BITS-1:0];
        least_abs[p]  <= least;
        parity[p]     <= odd;
        parity_abs[p] <= odd ? least : '0;
      end
    end
  end

  // ==========================================================================
  // Node cycle: totals and ranks
  // ==========================================================================

  always_comb begin
    neg_sum = '0;
    pos_sum = '0;
    for (int g = 0; g < NEG_GROUPS; g++) begin
      neg_sum = neg_sum + SUM_W'(neg_part_q[g][0]) + SUM_W'(neg_part_q[g][1]);
    end
    for (int g = 0; g < POS_GROUPS; g++) begin
      pos_sum = pos_sum + SUM_W'(pos_part_q[g][0]) + SUM_W'(pos_part_q[g][1]);
    end
  end

  always_comb begin
    for (int p = 0; p < PASSES; p++) begin
      logic [NODE_BITS-1:0][NODE_POS_W-1:0] rank;
      for (int i = 0; i < NODE_BITS; i++) begin
        logic [NODE_BITS-1:0] beaten_by;
        for (int j = 0; j < NODE_BITS; j++) beaten_by[j] = ahead_q[p][j][i];
        rank[i] = NODE_POS_W'($countones(beaten_by));
      end
      for (int r = 0; r < NODE_BITS; r++) begin
        order[p][r]     = '0;
        order_abs[p][r] = '0;
        for (int i = 0; i < NODE_BITS; i++) begin
          if (rank[i] == NODE_POS_W'(r)) begin
            order[p][r]     = order[p][r] | NODE_POS_W'(i);
            order_abs[p][r] = order_abs[p][r] | key_q[p][i][ABS_W-1:0];
          end
        end
      end
    end
  end

endmodule
