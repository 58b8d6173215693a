// ----------------------------------------------------------------------------
// ksc_code_build_pc.sv : parity-check positions of a UCI code
// ----------------------------------------------------------------------------

module ksc_code_build_pc
  import ksc_pkg::*;
#(
    parameter int STREAM_LANES = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
    input  logic                               parity,
    input  logic                               weight_min,
    input  logic                               pick_valid,
    input  logic                               pick_last,
    input  logic [STREAM_LANES-1:0]            pick,
    input  logic [STREAM_LANES-1:0][  K_W-1:0] pick_left,
    input  logic [STREAM_LANES-1:0][POS_W-1:0] pick_pos,
    output logic                               done,
    output logic [ UCI_PC_BITS-1:0]            pc_valid,
    output logic [ UCI_PC_BITS-1:0][POS_W-1:0] pc_pos
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int TAIL_W = $clog2(UCI_PC_BITS + 1);
  localparam int WEIGHT_W = $clog2(POS_W + 1);
  localparam int TREE_LEVELS = $clog2(STREAM_LANES);

  // ==========================================================================
  // Pick register
  // ==========================================================================

  // tail is the place of a pick among the three least reliable of Q_I (1 the least), 0 for
  // any other. head marks the K most reliable, where the minimum row weight is searched. The
  // row weights are registered with the picks to keep the count off the tree's cycle.
  logic                                  lane_valid_q;
  logic                                  lane_last_q;
  logic [STREAM_LANES-1:0]               lane_head_q;
  logic [STREAM_LANES-1:0][  TAIL_W-1:0] lane_tail_q;
  logic [STREAM_LANES-1:0][   POS_W-1:0] lane_pos_q;
  logic [STREAM_LANES-1:0][WEIGHT_W-1:0] lane_weight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
      lane_last_q  <= 1'b0;
    end else begin
      lane_valid_q <= pick_valid;
      lane_last_q  <= pick_last;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < STREAM_LANES; lane++) begin
      logic tail;
      tail = pick[lane] && (pick_left[lane] <= K_W'(UCI_PC_BITS));
      lane_head_q[lane] <= pick[lane] && !tail;
      lane_tail_q[lane] <= tail ? TAIL_W'(pick_left[lane]) : '0;
      lane_pos_q[lane] <= pick_pos[lane];
      lane_weight_q[lane] <= WEIGHT_W'($countones(pick_pos[lane]));
    end
  end

  // ==========================================================================
  // Lightest head of the beat
  // ==========================================================================

  // Pairwise tree, the lower lane (more reliable) on ties
  logic [TREE_LEVELS:0][STREAM_LANES-1:0]               node_valid;
  logic [TREE_LEVELS:0][STREAM_LANES-1:0][WEIGHT_W-1:0] node_weight;
  logic [TREE_LEVELS:0][STREAM_LANES-1:0][   POS_W-1:0] node_pos;

  always_comb begin
    node_valid  = '0;
    node_weight = '0;
    node_pos    = '0;
    for (int lane = 0; lane < STREAM_LANES; lane++) begin
      node_valid[0][lane]  = lane_head_q[lane];
      node_weight[0][lane] = lane_weight_q[lane];
      node_pos[0][lane]    = lane_pos_q[lane];
    end
    for (int level = 0; level < TREE_LEVELS; level++) begin
      for (int pair = 0; pair < (STREAM_LANES >> (level + 1)); pair++) begin
        int   lower;
        logic lighter;
        logic take_upper;
        lower = 2 * pair;
        lighter = node_weight[level][lower+1] < node_weight[level][lower];
        take_upper = node_valid[level][lower+1] && (!node_valid[level][lower] || lighter);

        node_valid[level+1][pair] = node_valid[level][lower] || node_valid[level][lower+1];
        node_weight[level+1][pair] = node_weight[level][lower+int'(take_upper)];
        node_pos[level+1][pair] = node_pos[level][lower+int'(take_upper)];
      end
    end
  end

  logic                              beat_valid_q;
  logic                              beat_last_q;
  logic                              beat_found_q;
  logic [   WEIGHT_W-1:0]            beat_weight_q;
  logic [      POS_W-1:0]            beat_pos_q;
  logic [UCI_PC_BITS-1:0][POS_W-1:0] tail_pos_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= lane_valid_q;
      beat_last_q  <= lane_last_q;
    end
  end

  always_ff @(posedge clk) begin
    beat_found_q  <= lane_valid_q && node_valid[TREE_LEVELS][0];
    beat_weight_q <= node_weight[TREE_LEVELS][0];
    beat_pos_q    <= node_pos[TREE_LEVELS][0];
  end

  // Each of the three places is taken by one pick of the job
  always_ff @(posedge clk) begin
    if (lane_valid_q) begin
      for (int lane = 0; lane < STREAM_LANES; lane++) begin
        for (int place = 1; place <= UCI_PC_BITS; place++) begin
          if (lane_tail_q[lane] == TAIL_W'(place)) begin
            tail_pos_q[place-1] <= lane_pos_q[lane];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Lightest head of the job
  // ==========================================================================

  // A later beat is less reliable, so it wins only with a strictly lower weight
  logic                light_found_q;
  logic [WEIGHT_W-1:0] light_weight_q;
  logic [   POS_W-1:0] light_pos_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      light_found_q <= 1'b0;
      done          <= 1'b0;
    end else if (start) begin
      light_found_q <= 1'b0;
      done          <= 1'b0;
    end else if (beat_valid_q) begin
      if (beat_found_q && (!light_found_q || (beat_weight_q < light_weight_q))) begin
        light_found_q <= 1'b1;
      end
      done <= beat_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_q && beat_found_q && (!light_found_q || (beat_weight_q < light_weight_q))) begin
      light_weight_q <= beat_weight_q;
      light_pos_q    <= beat_pos_q;
    end
  end

  // ==========================================================================
  // Parity-check set
  // ==========================================================================

  assign pc_valid  = parity ? '1 : '0;
  assign pc_pos[0] = tail_pos_q[0];
  assign pc_pos[1] = tail_pos_q[1];
  assign pc_pos[2] = weight_min ? light_pos_q : tail_pos_q[2];

endmodule
