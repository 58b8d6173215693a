// ----------------------------------------------------------------------------
// ksc_tree_ctrl.sv : node-type map and depth-first walk
// ----------------------------------------------------------------------------

module ksc_tree_ctrl
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
           ksc_core_ctl_if.unit     ctl,
    input  logic                    stop,
           ksc_core_step_if.ctrl    step,
           ksc_core_node_if.ctrl    node,
           ksc_core_bits_if.monitor bits,
    output logic                    done
);

  // ==========================================================================
  // Node-type map
  // ==========================================================================

  // Each stage registers its pattern flags from the stage below, so the map settles STAGES
  // cycles after init. Flags: all frozen, all information, repetition, single parity check.
  logic [N_MAX-1:0] leaf_frozen;
  assign leaf_frozen = ctl.frozen;

  logic [   STAGES:0] map_frozen_hit;
  logic [   STAGES:0] map_info_hit;
  logic [   STAGES:0] map_rep_hit;
  logic [   STAGES:0] map_spc_hit;

  logic [N_LOG_W-1:0] look_stage;
  logic [    POS_W:0] look_leaf;
  logic               map_en;

  for (genvar s = 0; s <= STAGES; s++) begin : g_map
    localparam int NODES = N_MAX >> s;
    logic [NODES-1:0] all_frozen;
    logic [NODES-1:0] all_info;
    logic [NODES-1:0] rep;
    logic [NODES-1:0] spc;

    if (s == 0) begin : g_leaf
      assign all_frozen = leaf_frozen;
      assign all_info   = ~leaf_frozen;
      assign rep        = ~leaf_frozen;
      assign spc        = leaf_frozen;
    end else begin : g_inner
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          all_frozen <= '0;
          all_info   <= '0;
          rep        <= '0;
          spc        <= '0;
        end else if (map_en) begin
          for (int i = 0; i < NODES; i++) begin
            all_frozen[i] <= g_map[s-1].all_frozen[2*i] & g_map[s-1].all_frozen[2*i+1];
            all_info[i]   <= g_map[s-1].all_info[2*i] & g_map[s-1].all_info[2*i+1];
            rep[i]        <= g_map[s-1].all_frozen[2*i] & g_map[s-1].rep[2*i+1];
            spc[i]        <= g_map[s-1].spc[2*i] & g_map[s-1].all_info[2*i+1];
          end
        end
      end
    end

    if (s == STAGES) begin : g_root
      assign map_frozen_hit[s] = all_frozen[0];
      assign map_info_hit[s]   = all_info[0];
      assign map_rep_hit[s]    = rep[0];
      assign map_spc_hit[s]    = spc[0];
    end else begin : g_node
      logic [STAGES-s-1:0] index;
      assign index             = look_leaf[STAGES-1:s];
      assign map_frozen_hit[s] = all_frozen[index];
      assign map_info_hit[s]   = all_info[index];
      assign map_rep_hit[s]    = rep[index];
      assign map_spc_hit[s]    = spc[index];
    end
  end

  // Type with the size limits applied
  node_e look_type;

  always_comb begin
    logic frozen_hit;
    logic info_hit;
    logic rep_hit;
    logic spc_hit;
    frozen_hit = map_frozen_hit[look_stage];
    info_hit   = map_info_hit[look_stage];
    rep_hit    = map_rep_hit[look_stage];
    spc_hit    = map_spc_hit[look_stage];
    if (frozen_hit) begin
      look_type = NODE_RATE0;
    end else if (info_hit && (look_stage <= N_LOG_W'($clog2(RATE1_MAX)))) begin
      look_type = NODE_RATE1;
    end else if (rep_hit && (look_stage >= N_LOG_W'(1)) && (look_stage <= N_LOG_W'($clog2(REP_MAX)))) begin
      look_type = NODE_REP;
    end else if (spc_hit && (look_stage >= N_LOG_W'(2)) && (look_stage <= N_LOG_W'($clog2(SPC_MAX)))) begin
      look_type = NODE_SPC;
    end else begin
      look_type = NODE_SPLIT;
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  typedef enum logic [1:0] {
    WALK_IDLE  = 2'd0,
    WALK_MAP   = 2'd1,
    WALK_RUN   = 2'd2,
    WALK_DRAIN = 2'd3
  } walk_state_e;

  typedef enum logic {
    ACT_VISIT   = 1'b0,
    ACT_ADVANCE = 1'b1
  } walk_act_e;

  walk_state_e               state_q;
  walk_act_e                 act_q;
  logic        [N_LOG_W-1:0] cur_stage_q;
  logic        [    POS_W:0] cur_leaf_q;
  node_e                     cur_type_q;
  logic        [        3:0] wait_q;
  logic        [        1:0] beat_q;
  logic        [        1:0] beat_last_q;
  logic                      beat_gstep_q;
  logic        [N_LOG_W-1:0] beat_stage_q;
  logic                      beat_busy_q;
  logic        [    K_W-1:0] k_q;
  logic        [        3:0] map_wait_q;

  // Beats of a step whose child has 2^stage LLRs
  function automatic logic [1:0] step_last_beat(input logic [N_LOG_W-1:0] stage);
    if (stage == N_LOG_W'(8)) return 2'd3;
    if (stage == N_LOG_W'(7)) return 2'd1;
    return 2'd0;
  endfunction

  // Node latency in cycles
  function automatic logic [3:0] node_latency(input node_e kind, input logic [N_LOG_W-1:0] stage);
    case (kind)
      NODE_RATE0: return 4'd1;
      NODE_REP:   return 4'd3;
      NODE_RATE1: begin
        case (stage)
          N_LOG_W'(0): return 4'd2;
          N_LOG_W'(1): return 4'd4;
          N_LOG_W'(2): return 4'd9;
          default:     return 4'd15;
        endcase
      end
      NODE_SPC:   return (stage == N_LOG_W'(2)) ? 4'd7 : 4'd15;
      default:    return 4'd1;
    endcase
  endfunction

  // Information bits in a node
  function automatic logic [K_W-1:0] node_info_bits(input node_e kind, input logic [N_LOG_W-1:0] stage);
    case (kind)
      NODE_RATE1: return K_W'(1) << stage;
      NODE_REP:   return K_W'(1);
      NODE_SPC:   return (K_W'(1) << stage) - K_W'(1);
      default:    return '0;
    endcase
  endfunction

  // Next node after (stage, leaf) is the right child that starts at the next leaf
  logic [    POS_W:0] next_leaf;
  logic [N_LOG_W-1:0] next_stage;
  logic               walk_end;

  always_comb begin
    next_leaf  = cur_leaf_q + ((POS_W + 1)'(1) << cur_stage_q);
    next_stage = '0;
    for (int s = STAGES - 1; s >= 0; s--) begin
      if ((next_leaf & (((POS_W + 1)'(1) << s) - (POS_W + 1)'(1))) == '0) begin
        next_stage = N_LOG_W'(s);
        break;
      end
    end
    walk_end = next_leaf == ((POS_W + 1)'(1) << ctl.n_log);
  end

  logic act_now;
  logic stop_now;
  logic issue_f;
  logic issue_g;
  logic issue_node;

  assign act_now    = (state_q == WALK_RUN) && (wait_q == '0);
  assign stop_now   = stop || (ctl.et_en && bits.all_failed);
  assign issue_f    = act_now && !stop_now && (act_q == ACT_VISIT) && (cur_type_q == NODE_SPLIT);
  assign issue_node = act_now && !stop_now && (act_q == ACT_VISIT) && (cur_type_q != NODE_SPLIT);
  assign issue_g    = act_now && !stop_now && (act_q == ACT_ADVANCE) && !walk_end;

  always_comb begin
    look_stage = cur_stage_q;
    look_leaf  = cur_leaf_q;
    if (issue_f) begin
      look_stage = cur_stage_q - N_LOG_W'(1);
    end else if (issue_g) begin
      look_stage = next_stage;
      look_leaf  = next_leaf;
    end
  end

  assign map_en = state_q == WALK_MAP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= WALK_IDLE;
      act_q        <= ACT_VISIT;
      cur_stage_q  <= '0;
      cur_leaf_q   <= '0;
      cur_type_q   <= NODE_SPLIT;
      wait_q       <= '0;
      beat_q       <= '0;
      beat_last_q  <= '0;
      beat_gstep_q <= 1'b0;
      beat_stage_q <= '0;
      beat_busy_q  <= 1'b0;
      k_q          <= '0;
      map_wait_q   <= '0;
    end else begin
      if (wait_q != '0) wait_q <= wait_q - 4'd1;
      if (beat_busy_q) begin
        beat_q <= beat_q + 2'd1;
        if (beat_q + 2'd1 == beat_last_q) beat_busy_q <= 1'b0;
      end

      case (state_q)
        WALK_IDLE: begin
          if (ctl.init) begin
            state_q     <= WALK_MAP;
            map_wait_q  <= 4'(ctl.n_log);
            cur_stage_q <= ctl.n_log;
            cur_leaf_q  <= '0;
            k_q         <= '0;
          end
        end

        // The root's flags are final once every stage up to n has registered
        WALK_MAP: begin
          map_wait_q <= map_wait_q - 4'd1;
          if (map_wait_q == 4'd0) begin
            state_q    <= WALK_RUN;
            act_q      <= ACT_VISIT;
            cur_type_q <= look_type;
            wait_q     <= '0;
          end
        end

        WALK_RUN: begin
          if (act_now) begin
            if (stop_now || ((act_q == ACT_ADVANCE) && walk_end)) begin
              state_q <= WALK_DRAIN;
            end else if (issue_f || issue_g) begin
              act_q        <= ACT_VISIT;
              cur_stage_q  <= look_stage;
              cur_leaf_q   <= look_leaf;
              cur_type_q   <= look_type;
              wait_q       <= 4'(step_last_beat(look_stage)) + 4'd1;
              beat_q       <= '0;
              beat_last_q  <= step_last_beat(look_stage);
              beat_gstep_q <= issue_g;
              beat_stage_q <= look_stage;
              beat_busy_q  <= step_last_beat(look_stage) != '0;
            end else begin
              act_q  <= ACT_ADVANCE;
              wait_q <= node_latency(cur_type_q, cur_stage_q) - 4'd1;
              k_q    <= k_q + node_info_bits(cur_type_q, cur_stage_q);
            end
          end
        end

        WALK_DRAIN: begin
          if ((wait_q == '0) && !beat_busy_q && node.idle) state_q <= WALK_IDLE;
        end

        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  assign done = (state_q == WALK_DRAIN) && (wait_q == '0) && !beat_busy_q && node.idle;

  // ==========================================================================
  // Issue
  // ==========================================================================

  always_comb begin
    step.valid = 1'b0;
    step.gstep = 1'b0;
    step.stage = look_stage;
    step.beat  = '0;
    step.first = 1'b1;
    if (issue_f || issue_g) begin
      step.valid = 1'b1;
      step.gstep = issue_g;
    end else if (beat_busy_q) begin
      step.valid = 1'b1;
      step.gstep = beat_gstep_q;
      step.stage = beat_stage_q;
      step.beat  = beat_q + 2'd1;
      step.first = 1'b0;
    end
  end

  assign node.valid = issue_node;
  assign node.kind  = cur_type_q;
  assign node.stage = cur_stage_q;
  assign node.leaf  = cur_leaf_q[POS_W-1:0];
  assign node.k0    = k_q;

endmodule
