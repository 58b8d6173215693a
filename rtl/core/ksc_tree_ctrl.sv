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
    input  logic                    cancel,
           ksc_core_step_if.ctrl    step,
           ksc_core_node_if.ctrl    node,
           ksc_core_bits_if.monitor bits,
    output logic                    done
);

  // ==========================================================================
  // Node-type map
  // ==========================================================================

  // Leaf kinds. A parity-check leaf is neither frozen nor information, so no node that holds
  // one can be special.
  logic [N_MAX-1:0] leaf_frozen;
  logic [N_MAX-1:0] leaf_info;
  logic [N_MAX-1:0] leaf_pc;

  assign leaf_frozen = ctl.frozen;
  assign leaf_pc     = ctl.pc;
  assign leaf_info   = ~(ctl.frozen | ctl.pc);

  // Flags of the root, the f-step child and the next g-step child. Lookups use registered
  // positions only, so the type is ready before the walk picks its step.
  typedef struct packed {
    logic pc;
    logic frozen;
    logic info;
    logic rep;
    logic spc;
  } node_hit_t;

  node_hit_t [STAGES:0] root_hit;
  node_hit_t [STAGES:0] left_hit;
  node_hit_t [STAGES:0] right_hit;
  logic      [ POS_W:0] cur_leaf_q;
  logic      [ POS_W:0] next_leaf_q;
  logic                 map_en;

  for (genvar s = 0; s <= STAGES; s++) begin : g_map
    localparam int NODES = N_MAX >> s;
    logic [NODES-1:0] pc;
    logic [NODES-1:0] all_frozen;
    logic [NODES-1:0] all_info;
    logic [NODES-1:0] rep;
    logic [NODES-1:0] spc;

    if (s == 0) begin : g_leaf
      assign pc         = leaf_pc;
      assign all_frozen = leaf_frozen;
      assign all_info   = leaf_info;
      assign rep        = leaf_info;
      assign spc        = leaf_frozen;
    end else begin : g_inner
      assign pc = '0;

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

    assign root_hit[s] = '{pc[0], all_frozen[0], all_info[0], rep[0], spc[0]};

    if (s == STAGES) begin : g_root
      assign left_hit[s]  = root_hit[s];
      assign right_hit[s] = root_hit[s];
    end else begin : g_node
      logic [STAGES-s-1:0] left_index;
      logic [STAGES-s-1:0] right_index;
      assign left_index = cur_leaf_q[STAGES-1:s];
      assign right_index = next_leaf_q[STAGES-1:s];
      assign left_hit[s] = '{
              pc[left_index],
              all_frozen[left_index],
              all_info[left_index],
              rep[left_index],
              spc[left_index]
          };
      assign right_hit[s] = '{
              pc[right_index],
              all_frozen[right_index],
              all_info[right_index],
              rep[right_index],
              spc[right_index]
          };
    end
  end

  // Flags of one stage
  function automatic node_hit_t hit_at(input node_hit_t [STAGES:0] hits,
                                       input logic [N_LOG_W-1:0] stage);
    node_hit_t hit;
    hit = '0;
    for (int s = 0; s <= STAGES; s++) begin
      if (stage == N_LOG_W'(s)) hit = hits[s];
    end
    return hit;
  endfunction

  // Node type within size limits
  function automatic node_e node_type(input node_hit_t hit, input logic [N_LOG_W-1:0] stage);
    if (hit.pc) return NODE_PC;
    if (hit.frozen) return NODE_RATE0;
    if (hit.info && (stage <= N_LOG_W'($clog2(RATE1_MAX)))) return NODE_RATE1;
    if (hit.rep && (stage >= N_LOG_W'(1)) && (stage <= N_LOG_W'($clog2(REP_MAX)))) return NODE_REP;
    if (hit.spc && (stage >= N_LOG_W'(2)) && (stage <= N_LOG_W'($clog2(SPC_MAX)))) return NODE_SPC;
    return NODE_SPLIT;
  endfunction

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

  localparam int WAIT_W = 5;

  // Node latencies, L = 8
  localparam int SPLIT_CYCLES = 1;
  localparam int RATE0_CYCLES = 1;
  localparam int PC_CYCLES = 1;
  localparam int REP_CYCLES = 3;
  localparam int RATE1_1_CYCLES = 2;
  localparam int RATE1_2_CYCLES = 4;
  localparam int RATE1_4_CYCLES = 9;
  localparam int RATE1_8_CYCLES = 15;
  localparam int SPC_4_CYCLES = 7;
  localparam int SPC_8_CYCLES = 15;

  // Node latencies after the issue, L = 16
  localparam int REP_16_CYCLES = 4;
  localparam int RATE1_1_16_CYCLES = 3;
  localparam int RATE1_2_16_CYCLES = 6;
  localparam int RATE1_4_16_CYCLES = 13;
  localparam int RATE1_8_16_CYCLES = 25;
  localparam int SPC_4_16_CYCLES = 11;
  localparam int SPC_8_16_CYCLES = 23;

  walk_state_e                   state_q;
  walk_act_e                     act_q;
  logic        [    N_LOG_W-1:0] cur_stage_q;
  node_e                         cur_type_q;
  logic        [    N_LOG_W-1:0] next_stage_q;
  logic                          walk_end_q;
  logic        [     WAIT_W-1:0] wait_q;
  logic        [STEP_BEAT_W-1:0] beat_q;
  logic        [STEP_BEAT_W-1:0] beat_last_q;
  logic                          beat_pass_q;
  logic                          beat_gstep_q;
  logic        [    N_LOG_W-1:0] beat_stage_q;
  logic                          beat_busy_q;
  logic        [        K_W-1:0] k_q;
  logic        [     WAIT_W-1:0] map_wait_q;
  logic                          list16;

  assign list16 = ctl.list16;

  // Last beat of a step
  function automatic logic [STEP_BEAT_W-1:0] step_last_beat(input logic [N_LOG_W-1:0] stage);
    if (stage == N_LOG_W'(9)) return STEP_BEAT_W'(7);
    if (stage == N_LOG_W'(8)) return STEP_BEAT_W'(3);
    if (stage == N_LOG_W'(7)) return STEP_BEAT_W'(1);
    return STEP_BEAT_W'(0);
  endfunction

  // Wait after a step's first beat. At L = 16 both passes take b cycles, and a node child waits
  // one cycle more so that pass B's statistics are registered before the node issues.
  function automatic logic [WAIT_W-1:0] step_wait(input logic [N_LOG_W-1:0] stage,
                                                  input logic wide, input logic to_node);
    logic [WAIT_W-1:0] beats;
    beats = WAIT_W'(step_last_beat(stage)) + WAIT_W'(1);
    if (!wide) return beats;
    return (beats << 1) - WAIT_W'(1) + WAIT_W'(to_node);
  endfunction

  // Node latency in cycles
  function automatic logic [WAIT_W-1:0] node_latency(input node_e kind,
                                                     input logic [N_LOG_W-1:0] stage,
                                                     input logic wide);
    case (kind)
      NODE_RATE0: return WAIT_W'(RATE0_CYCLES);
      NODE_PC:    return WAIT_W'(PC_CYCLES);
      NODE_REP:   return wide ? WAIT_W'(REP_16_CYCLES) : WAIT_W'(REP_CYCLES);
      NODE_RATE1: begin
        case (stage)
          N_LOG_W'(0): return wide ? WAIT_W'(RATE1_1_16_CYCLES) : WAIT_W'(RATE1_1_CYCLES);
          N_LOG_W'(1): return wide ? WAIT_W'(RATE1_2_16_CYCLES) : WAIT_W'(RATE1_2_CYCLES);
          N_LOG_W'(2): return wide ? WAIT_W'(RATE1_4_16_CYCLES) : WAIT_W'(RATE1_4_CYCLES);
          default:     return wide ? WAIT_W'(RATE1_8_16_CYCLES) : WAIT_W'(RATE1_8_CYCLES);
        endcase
      end
      NODE_SPC: begin
        if (stage == N_LOG_W'(2)) return wide ? WAIT_W'(SPC_4_16_CYCLES) : WAIT_W'(SPC_4_CYCLES);
        return wide ? WAIT_W'(SPC_8_16_CYCLES) : WAIT_W'(SPC_8_CYCLES);
      end
      default:    return WAIT_W'(SPLIT_CYCLES);
    endcase
  endfunction

  // Next node after (stage, leaf) is the right child that starts at the next leaf. The walk takes
  // a step at least two cycles after its position last changed, so the registered value is current.
  always_ff @(posedge clk) begin
    logic [POS_W:0] leaf;
    leaf = cur_leaf_q + ((POS_W + 1)'(1) << cur_stage_q);
    next_leaf_q  <= leaf;
    next_stage_q <= '0;
    for (int s = STAGES - 1; s >= 0; s--) begin
      if ((leaf & (((POS_W + 1)'(1) << s) - (POS_W + 1)'(1))) == '0) begin
        next_stage_q <= N_LOG_W'(s);
        break;
      end
    end
    walk_end_q <= leaf == ((POS_W + 1)'(1) << ctl.n_log);
  end

  logic                act_now;
  logic                stop_now;
  logic                issue_f;
  logic                issue_g;
  logic                issue_node;
  logic  [N_LOG_W-1:0] look_stage;
  node_e               look_type;

  assign act_now    = (state_q == WALK_RUN) && (wait_q == '0);
  assign stop_now   = stop || (ctl.et_en && bits.all_failed);
  assign issue_f    = act_now && !stop_now && (act_q == ACT_VISIT) && (cur_type_q == NODE_SPLIT);
  assign issue_node = act_now && !stop_now && (act_q == ACT_VISIT) && (cur_type_q != NODE_SPLIT);
  assign issue_g    = act_now && !stop_now && (act_q == ACT_ADVANCE) && !walk_end_q;

  // Next step's stage and type
  always_comb begin
    if (act_q == ACT_VISIT) begin
      look_stage = cur_stage_q - N_LOG_W'(1);
      look_type  = node_type(hit_at(left_hit, look_stage), look_stage);
    end else begin
      look_stage = next_stage_q;
      look_type  = node_type(hit_at(right_hit, next_stage_q), next_stage_q);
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
      beat_pass_q  <= 1'b0;
      beat_gstep_q <= 1'b0;
      beat_stage_q <= '0;
      beat_busy_q  <= 1'b0;
      k_q          <= '0;
      map_wait_q   <= '0;
    end else begin
      if (wait_q != '0) wait_q <= wait_q - WAIT_W'(1);

      // Later beats, then pass B's beats at L = 16
      if (beat_busy_q) begin
        if (beat_q != beat_last_q) begin
          beat_q <= beat_q + STEP_BEAT_W'(1);
        end else if (list16 && !beat_pass_q) begin
          beat_q      <= '0;
          beat_pass_q <= 1'b1;
        end else begin
          beat_busy_q <= 1'b0;
        end
      end

      case (state_q)
        WALK_IDLE: begin
          if (ctl.init) begin
            state_q     <= WALK_MAP;
            map_wait_q  <= WAIT_W'(ctl.n_log);
            cur_stage_q <= ctl.n_log;
            cur_leaf_q  <= '0;
            k_q         <= '0;
          end
        end

        // Wait for the root's flags
        WALK_MAP: begin
          map_wait_q <= map_wait_q - WAIT_W'(1);
          if (map_wait_q == '0) begin
            state_q    <= WALK_RUN;
            act_q      <= ACT_VISIT;
            cur_type_q <= node_type(hit_at(root_hit, cur_stage_q), cur_stage_q);
            wait_q     <= '0;
          end
        end

        WALK_RUN: begin
          if (act_now) begin
            if (stop_now || ((act_q == ACT_ADVANCE) && walk_end_q)) begin
              state_q <= WALK_DRAIN;
            end else if (issue_f || issue_g) begin
              act_q       <= ACT_VISIT;
              cur_stage_q <= look_stage;
              if (issue_g) cur_leaf_q <= next_leaf_q;
              cur_type_q   <= look_type;
              wait_q       <= step_wait(look_stage, list16, look_type != NODE_SPLIT);
              beat_q       <= (step_last_beat(look_stage) != '0) ? STEP_BEAT_W'(1) : '0;
              beat_last_q  <= step_last_beat(look_stage);
              beat_pass_q  <= step_last_beat(look_stage) == '0;
              beat_gstep_q <= issue_g;
              beat_stage_q <= look_stage;
              beat_busy_q  <= list16 || (step_last_beat(look_stage) != '0);
            end else begin
              act_q  <= ACT_ADVANCE;
              wait_q <= node_latency(cur_type_q, cur_stage_q, list16) - WAIT_W'(1);
              k_q    <= k_q + node_info_bits(cur_type_q, cur_stage_q);
            end
          end else if (node.cut) begin
            state_q <= WALK_DRAIN;
            wait_q  <= '0;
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

  assign step.valid = issue_f || issue_g || beat_busy_q;
  assign step.gstep = beat_busy_q ? beat_gstep_q : (act_q == ACT_ADVANCE);
  assign step.stage = beat_busy_q ? beat_stage_q : look_stage;
  assign step.beat  = beat_busy_q ? beat_q : '0;
  assign step.first = !beat_busy_q;
  assign step.pass  = beat_busy_q && beat_pass_q;

  assign node.valid = issue_node;

  // At L = 16 a cancel also ends the node in progress after its current selection, because the
  // longest node (a rate-1 node of size 8, 26 cycles) would otherwise hold the cancelled result
  // past its 32-cycle bound. The beats of a step in progress still finish.
  assign node.cut   = cancel && list16 && ((state_q == WALK_RUN) || (state_q == WALK_DRAIN));
  assign node.kind  = cur_type_q;
  assign node.stage = cur_stage_q;
  assign node.leaf  = cur_leaf_q[POS_W-1:0];
  assign node.k0    = k_q;

endmodule
