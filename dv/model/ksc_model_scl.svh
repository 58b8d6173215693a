// ----------------------------------------------------------------------------
// ksc_model_scl.svh : list decoder, bit-exact fixed point or floating point
// ----------------------------------------------------------------------------

typedef enum int {
  OP_F,
  OP_G,
  OP_COMBINE,
  OP_LEAF
} op_e;

typedef struct {
  op_e   op;
  node_e node;
  int    stage;
  int    offset;
} sched_op_t;

typedef struct {
  bit  found;
  int  path;
  real metric;
} model_rnti_t;

class ksc_model_scl;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  bit                         fixed_point                                = 1;
  int                         list_size                                  = 8;
  real                        llr_limit                                  = real'(LLR_MAX);
  real                        metric_limit                               = real'(METRIC_MAX);
  bit                         et_en                                      = 0;
  logic        [  RNTI_W-1:0] rnti_table        [ NUM_RNTI];
  logic        [NUM_RNTI-1:0] group_mask;

  // Reliability gate of the interface specification, section 13, with the settings of the
  // candidate's aggregation level
  bit                         gate_on                                    = 0;
  int                         gate_base                                  = 0;
  int                         gate_slope                                 = 0;
  int                         gate_curve                                 = 0;
  int                         gate_origin                                = 0;

  // ==========================================================================
  // Results of the last decode
  // ==========================================================================

  dec_status_e                status;
  model_rnti_t                result            [ NUM_RNTI];
  bit                         uci_pass;
  int                         survivor;
  bit                         live              [LIST_MAX];
  real                        metric            [LIST_MAX];
  real                        offset;
  int                         cycles;
  int                         spc_full_splits;
  int                         rate1_full_splits;
  int                         metric_ties;
  int                         sat_hits;
  longint                     gate_m;
  longint                     gate_q;
  longint                     gate_t;
  int                         gate_checks;
  bit                         gate_by_metric;

  // ==========================================================================
  // Path state, copied with the path
  // ==========================================================================

  // Stage t of alpha and of both beta arrays sits at [2^t, 2^(t+1))
  real                        alpha             [LIST_MAX] [  2*N_MAX];
  bit                         beta              [LIST_MAX] [  2*N_MAX];
  bit                         beta_left         [LIST_MAX] [  2*N_MAX];
  bit                         decided           [LIST_MAX] [UCI_K_MAX];
  logic        [   CRC_W-1:0] accumulator       [LIST_MAX];
  logic        [         4:0] pc_register       [LIST_MAX];
  logic        [NUM_RNTI-1:0] consistent        [LIST_MAX];
  bit                         failed            [LIST_MAX];

  // node scratch per path, sized for rate-0 nodes, which have no size limit
  localparam int NODE_MAX = N_MAX;
  real           node_abs   [LIST_MAX] [NODE_MAX];
  bit            node_hard  [LIST_MAX] [NODE_MAX];
  bit            node_word  [LIST_MAX] [NODE_MAX];
  int            node_order [LIST_MAX] [NODE_MAX];

  // ==========================================================================
  // Decode state
  // ==========================================================================

  ksc_model_code code;
  real           chan       [       ];
  sched_op_t     schedule   [        $];
  int            info_count;

  // ==========================================================================
  // Arithmetic
  // ==========================================================================

  function real sat_llr(real value);
    if (!fixed_point) return value;
    if (value > llr_limit) return llr_limit;
    if (value < -llr_limit) return -llr_limit;
    return value;
  endfunction

  function real sat_metric(real value);
    if (!fixed_point) return value;
    if (value > metric_limit) begin
      sat_hits++;
      return metric_limit;
    end
    return value;
  endfunction

  function real sat_offset(real value);
    if (!fixed_point) return value;
    if (value > 65535.0) return 65535.0;
    return value;
  endfunction

  static function real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  static function real f_op(real left, real right);
    real magnitude = (abs_real(left) < abs_real(right)) ? abs_real(left) : abs_real(right);
    return ((left < 0.0) != (right < 0.0)) ? -magnitude : magnitude;
  endfunction

  function real g_op(real left, real right, bit beta_bit);
    return sat_llr(beta_bit ? right - left : right + left);
  endfunction

  // f or g step producing a child of size S in b = max(1, S / 64) beats. At L = 16 every beat is
  // issued once per pass.
  static function int fg_cycles(int size, int list_size = 8);
    int beats = (size <= 64) ? 1 : size / 64;
    return (list_size == 16) ? 2 * beats : beats + 1;
  endfunction

  // ==========================================================================
  // Node types and schedule
  // ==========================================================================

  function node_e node_type(int stage, int offset);
    int size = 1 << stage;
    int frozen_count = 0;
    int pc_count = 0;
    for (int i = 0; i < size; i++) begin
      frozen_count += code.frozen[offset+i];
      pc_count += code.pc[offset+i];
    end
    if (pc_count != 0) return (size == 1) ? NODE_PC : NODE_SPLIT;
    if (frozen_count == size) return NODE_RATE0;
    if (frozen_count == 0 && size <= RATE1_MAX) return NODE_RATE1;
    if (size >= 2 && size <= REP_MAX && frozen_count == size - 1 && !code.frozen[offset+size-1])
      return NODE_REP;
    if (size >= 4 && size <= SPC_MAX && frozen_count == 1 && code.frozen[offset]) return NODE_SPC;
    return NODE_SPLIT;
  endfunction

  // Depth-first walk with an explicit stack, phase 0 enter, 1 after left, 2 after right
  function void build_schedule();
    int stack_stage [$];
    int stack_offset[$];
    int stack_phase [$];
    schedule.delete();
    stack_stage.push_back(code.n_log);
    stack_offset.push_back(0);
    stack_phase.push_back(0);
    while (stack_stage.size() > 0) begin
      int    stage  = stack_stage.pop_back();
      int    offset = stack_offset.pop_back();
      int    phase  = stack_phase.pop_back();
      int    half   = 1 << (stage - 1);
      node_e kind;
      case (phase)
        0: begin
          kind = node_type(stage, offset);
          if (kind != NODE_SPLIT) begin
            schedule.push_back('{OP_LEAF, kind, stage, offset});
          end else begin
            schedule.push_back('{OP_F, NODE_SPLIT, stage, offset});
            stack_stage.push_back(stage);
            stack_offset.push_back(offset);
            stack_phase.push_back(1);
            stack_stage.push_back(stage - 1);
            stack_offset.push_back(offset);
            stack_phase.push_back(0);
          end
        end
        1: begin
          schedule.push_back('{OP_G, NODE_SPLIT, stage, offset});
          stack_stage.push_back(stage);
          stack_offset.push_back(offset);
          stack_phase.push_back(2);
          stack_stage.push_back(stage - 1);
          stack_offset.push_back(offset + half);
          stack_phase.push_back(0);
        end
        default: schedule.push_back('{OP_COMBINE, NODE_SPLIT, stage, offset});
      endcase
    end
  endfunction

  // Section-8 latency of one scheduled operation. At L = 16 every node waits one cycle for the
  // statistics of the second pass, and a split takes three cycles.
  static function int op_cycles(sched_op_t op, int list_size = 8);
    int size = 1 << op.stage;
    int splits = rate1_splits(size, list_size);
    case (op.op)
      OP_F, OP_G: return fg_cycles(size / 2, list_size);
      OP_COMBINE: return 0;
      default: ;
    endcase
    if (list_size == 16) begin
      case (op.node)
        NODE_RATE0: return 2;
        NODE_PC:    return 2;
        NODE_REP:   return 5;
        NODE_RATE1: return 1 + 3 * splits + ((size >= 4) ? 1 : 0);
        default:    return 3 + 3 * spc_splits(size, list_size);
      endcase
    end
    case (op.node)
      NODE_RATE0: return 1;
      NODE_PC:    return 1;
      NODE_REP:   return 3;
      NODE_RATE1: return 2 * splits + ((size >= 4) ? 1 : 0);
      default:    return 1 + 2 * spc_splits(size, list_size);
    endcase
  endfunction

  // Cost model of the budgets: two cycles per one-beat step and one or two more per extra beat,
  // two or three cycles per split, and one or two extra per node with a sum tree or a ranking
  static function int op_cost(sched_op_t op, int list_size = 8);
    int size = 1 << op.stage;
    int split_cost = (list_size == 16) ? 3 : 2;
    int node_extra = (list_size == 16) ? 2 : 1;
    case (op.op)
      OP_F, OP_G: return fg_cycles(size / 2, list_size);
      OP_COMBINE: return 0;
      default: ;
    endcase
    case (op.node)
      NODE_RATE0: return node_extra;
      NODE_PC:    return 0;
      NODE_REP:   return split_cost + node_extra;
      NODE_RATE1: return split_cost * rate1_splits(size, list_size) + ((size >= 4) ? node_extra : 0);
      default:    return split_cost * spc_splits(size, list_size) + node_extra;
    endcase
  endfunction

  static function int rate1_splits(int size, int list_size);
    return (size < list_size - 1) ? size : list_size - 1;
  endfunction

  static function int spc_splits(int size, int list_size);
    return ((size < list_size) ? size : list_size) - 1;
  endfunction

  // Section-8 sum and cost-model sum of the whole walk at the list size, early stops ignored
  function int walk_cycles();
    int sum = 0;
    foreach (schedule[i]) sum += op_cycles(schedule[i], list_size);
    return sum;
  endfunction

  function int cost_cycles();
    int sum = 0;
    foreach (schedule[i]) sum += op_cost(schedule[i], list_size);
    return sum;
  endfunction

  // ==========================================================================
  // Path handling
  // ==========================================================================

  function real alpha_in(int path, int stage, int i);
    if (stage == code.n_log) return chan[i];
    return alpha[path][(1<<stage)+i];
  endfunction

  function void copy_path(int target, int source);
    alpha[target]       = alpha[source];
    beta[target]        = beta[source];
    beta_left[target]   = beta_left[source];
    decided[target]     = decided[source];
    accumulator[target] = accumulator[source];
    pc_register[target] = pc_register[source];
    consistent[target]  = consistent[source];
    failed[target]      = failed[source];
    node_abs[target]    = node_abs[source];
    node_hard[target]   = node_hard[source];
    node_word[target]   = node_word[source];
    node_order[target]  = node_order[source];
  endfunction

  function void rebase();
    real smallest;
    bit  first = 1;
    if (!fixed_point) return;
    for (int l = 0; l < list_size; l++) begin
      if (live[l] && (first || metric[l] < smallest)) begin
        smallest = metric[l];
        first    = 0;
      end
    end
    for (int l = 0; l < list_size; l++) if (live[l]) metric[l] -= smallest;
    offset = sat_offset(offset + smallest);
  endfunction

  // Selection and slot assignment of one split. parent[q] and flip[q] describe the new
  // content of slot q. Copies are made here, the caller then applies the flips.
  function void split(const ref real penalty[LIST_MAX][2], output int parent[LIST_MAX],
                      output bit flip[LIST_MAX]);
    real candidate   [2*LIST_MAX];
    bit  exists      [2*LIST_MAX];
    bit  survives    [2*LIST_MAX];
    bit  has_survivor[  LIST_MAX];
    bit  assigned    [  LIST_MAX];
    bit  new_live    [  LIST_MAX];
    real new_metric  [  LIST_MAX];
    int  slot;

    for (int c = 0; c < 2 * list_size; c++) begin
      exists[c] = live[c/2];
      if (exists[c]) candidate[c] = sat_metric(metric[c/2] + sat_metric(penalty[c/2][c%2]));
    end

    // rank by metric, lower candidate index first on ties
    for (int c = 0; c < 2 * list_size; c++) begin
      int rank = 0;
      survives[c] = 0;
      if (!exists[c]) continue;
      for (int d = 0; d < 2 * list_size; d++) begin
        if (!exists[d] || d == c) continue;
        if (candidate[d] < candidate[c] || (candidate[d] == candidate[c] && d < c)) rank++;
        if (candidate[d] == candidate[c] && d < c) metric_ties++;
      end
      survives[c] = (rank < list_size);
    end

    // slots past the list size are never live
    for (int l = 0; l < LIST_MAX; l++) begin
      has_survivor[l] = (l < list_size) && (survives[2*l] || survives[2*l+1]);
      assigned[l]     = 0;
      new_live[l]     = 0;
      parent[l]       = -1;
      flip[l]         = 0;
    end

    // first survivor keeps its parent's slot, others take free slots in ascending order
    for (int c = 0; c < 2 * list_size; c++) begin
      int l = c / 2;
      if (!survives[c]) continue;
      if (c % 2 == 0 || !survives[c-1]) begin
        slot = l;
      end else begin
        slot = -1;
        for (int q = 0; q < list_size && slot < 0; q++) begin
          if (!assigned[q] && (!live[q] || !has_survivor[q])) slot = q;
        end
        if (slot < 0) $fatal(1, "model: no free slot");
      end
      assigned[slot]   = 1;
      new_live[slot]   = 1;
      new_metric[slot] = candidate[c];
      parent[slot]     = l;
      flip[slot]       = (c % 2) == 1;
    end

    for (int q = 0; q < list_size; q++) begin
      if (new_live[q] && parent[q] != q) copy_path(q, parent[q]);
    end
    for (int q = 0; q < LIST_MAX; q++) begin
      live[q] = new_live[q];
      if (new_live[q]) metric[q] = new_metric[q];
    end
    rebase();
  endfunction

  // ==========================================================================
  // f and g steps
  // ==========================================================================

  function void step_f(int stage);
    int half = 1 << (stage - 1);
    for (int l = 0; l < list_size; l++) begin
      if (!live[l]) continue;
      for (int i = 0; i < half; i++) begin
        alpha[l][half+i] = f_op(alpha_in(l, stage, i), alpha_in(l, stage, i + half));
      end
    end
  endfunction

  function void step_g(int stage);
    int half = 1 << (stage - 1);
    for (int l = 0; l < list_size; l++) begin
      if (!live[l]) continue;
      for (int i = 0; i < half; i++) begin
        beta_left[l][half+i] = beta[l][half+i];
        alpha[l][half+i] =
            g_op(alpha_in(l, stage, i), alpha_in(l, stage, i + half), beta_left[l][half+i]);
      end
    end
  endfunction

  function void step_combine(int stage);
    int half = 1 << (stage - 1);
    int base = 1 << stage;
    for (int l = 0; l < list_size; l++) begin
      if (!live[l]) continue;
      for (int i = 0; i < half; i++) begin
        beta[l][base+i]      = beta_left[l][half+i] ^ beta[l][half+i];
        beta[l][base+half+i] = beta[l][half+i];
      end
    end
  endfunction

  // ==========================================================================
  // Node operations
  // ==========================================================================

  // |alpha|, hard decisions and the ascending-reliability order of every live path
  function void node_prepare(int stage);
    int size = 1 << stage;
    for (int l = 0; l < list_size; l++) begin
      if (!live[l]) continue;
      for (int i = 0; i < size; i++) begin
        real value = alpha_in(l, stage, i);
        node_abs[l][i]   = abs_real(value);
        node_hard[l][i]  = (value < 0.0);
        node_word[l][i]  = node_hard[l][i];
        node_order[l][i] = i;
      end
      // insertion sort keeps lower index first on ties
      for (int i = 1; i < size; i++) begin
        int key = node_order[l][i];
        int j = i - 1;
        while (j >= 0 && node_abs[l][node_order[l][j]] > node_abs[l][key]) begin
          node_order[l][j+1] = node_order[l][j];
          j--;
        end
        node_order[l][j+1] = key;
      end
    end
  endfunction

  function void node_rate0(int stage);
    int size = 1 << stage;
    node_prepare(stage);
    for (int l = 0; l < list_size; l++) begin
      real penalty = 0.0;
      if (!live[l]) continue;
      for (int i = 0; i < size; i++) begin
        if (node_hard[l][i]) penalty += node_abs[l][i];
        node_word[l][i] = 0;
      end
      metric[l] = sat_metric(metric[l] + sat_metric(penalty));
    end
    rebase();
  endfunction

  // Parity-check leaf: u is y0 after the rotation, penalised like a frozen bit of that value
  function void node_pc();
    for (int l = 0; l < list_size; l++) begin
      logic [4:0] rotated;
      real        value;
      real        penalty = 0.0;
      if (!live[l]) continue;
      rotated = ksc_model_code::pc_step(pc_register[l], 1'b0);
      value   = alpha_in(l, 0, 0);
      if ((value < 0.0) != rotated[0]) penalty = abs_real(value);
      node_word[l][0] = rotated[0];
      metric[l] = sat_metric(metric[l] + sat_metric(penalty));
    end
    rebase();
  endfunction

  function void node_rep(int stage);
    int size = 1 << stage;
    real penalty[LIST_MAX][2];
    int parent[LIST_MAX];
    bit flip[LIST_MAX];
    node_prepare(stage);
    for (int l = 0; l < list_size; l++) begin
      penalty[l][0] = 0.0;
      penalty[l][1] = 0.0;
      if (!live[l]) continue;
      for (int i = 0; i < size; i++) begin
        real value = alpha_in(l, stage, i);
        if (value < 0.0) penalty[l][0] += node_abs[l][i];
        if (value > 0.0) penalty[l][1] += node_abs[l][i];
      end
    end
    split(penalty, parent, flip);
    for (int q = 0; q < list_size; q++) begin
      if (!live[q]) continue;
      for (int i = 0; i < size; i++) node_word[q][i] = flip[q];
    end
  endfunction

  function void node_rate1(int stage);
    int size = 1 << stage;
    int splits = rate1_splits(size, list_size);
    real penalty[LIST_MAX][2];
    int parent[LIST_MAX];
    bit flip[LIST_MAX];
    node_prepare(stage);
    for (int j = 0; j < splits; j++) begin
      bit full = 1;
      for (int l = 0; l < list_size; l++) full &= live[l];
      if (full) rate1_full_splits++;
      for (int l = 0; l < list_size; l++) begin
        penalty[l][0] = 0.0;
        penalty[l][1] = live[l] ? node_abs[l][node_order[l][j]] : 0.0;
      end
      split(penalty, parent, flip);
      for (int q = 0; q < list_size; q++) begin
        if (live[q] && flip[q]) node_word[q][node_order[q][j]] ^= 1'b1;
      end
    end
  endfunction

  function void node_spc(int stage);
    int size = 1 << stage;
    int splits = spc_splits(size, list_size);
    real penalty[LIST_MAX][2];
    int parent[LIST_MAX];
    bit flip[LIST_MAX];
    node_prepare(stage);

    // parity fix on the least reliable position
    for (int l = 0; l < list_size; l++) begin
      bit parity = 0;
      if (!live[l]) continue;
      for (int i = 0; i < size; i++) parity ^= node_hard[l][i];
      if (parity) begin
        int weakest = node_order[l][0];
        node_word[l][weakest] ^= 1'b1;
        metric[l] = sat_metric(metric[l] + sat_metric(node_abs[l][weakest]));
      end
    end
    rebase();

    for (int j = 1; j <= splits; j++) begin
      bit full = 1;
      for (int l = 0; l < list_size; l++) full &= live[l];
      if (full) spc_full_splits++;
      for (int l = 0; l < list_size; l++) begin
        penalty[l][0] = 0.0;
        penalty[l][1] = 0.0;
        if (!live[l]) continue;
        begin
          int weakest = node_order[l][0];
          int target = node_order[l][j];
          if (node_word[l][weakest] == node_hard[l][weakest])
            penalty[l][1] = node_abs[l][target] + node_abs[l][weakest];
          else penalty[l][1] = node_abs[l][target] - node_abs[l][weakest];
        end
      end
      split(penalty, parent, flip);
      for (int q = 0; q < list_size; q++) begin
        if (live[q] && flip[q]) begin
          node_word[q][node_order[q][j]] ^= 1'b1;
          node_word[q][node_order[q][0]] ^= 1'b1;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Decided bits and CRC
  // ==========================================================================

  function void decide_bit(int path, int index, bit value);
    info_entry_t item;
    decided[path][index] = value;
    if (code.uci) return;
    item = code.entry[index];
    if (!item.is_crc) begin
      if (value) accumulator[path] ^= item.value;
    end else begin
      int j = int'(item.value[CRC_IDX_W-1:0]);
      bit expected = accumulator[path][CRC_W-1-j];
      if (code.pbch || j < CRC_UNMASKED) begin
        if (value != expected) failed[path] = 1;
      end else begin
        int rnti_bit = RNTI_W - 1 - (j - CRC_UNMASKED);
        bit implied = value ^ expected;
        for (int r = 0; r < NUM_RNTI; r++) begin
          if (rnti_table[r][rnti_bit] != implied) consistent[path][r] = 1'b0;
        end
        if (consistent[path] == '0) failed[path] = 1;
      end
    end
  endfunction

  // Parity-check register after a node of size leaves in one step. Leaf i enters at y0 after
  // i + 1 rotations and moves on by size - 1 - i more, so it lands on y_((i + 1 - size) mod 5).
  static function logic [4:0] pc_node_update(logic [4:0] state, const ref bit u[], input int size);
    logic [4:0] result;
    for (int m = 0; m < 5; m++) result[m] = state[(m+size)%5];
    for (int i = 0; i < size; i++) result[((i+1-size)%5+5)%5] ^= u[i];
    return result;
  endfunction

  // Node word becomes beta, u = x G_S gives the decided bits in leaf order
  function void node_finish(int stage, int offset);
    int size = 1 << stage;
    int count = 0;
    for (int i = 0; i < size; i++) count += !code.frozen[offset+i] && !code.pc[offset+i];
    for (int l = 0; l < list_size; l++) begin
      bit u[];
      int index = info_count;
      if (!live[l]) continue;
      u = new[size];
      for (int i = 0; i < size; i++) begin
        beta[l][size+i] = node_word[l][i];
        u[i] = node_word[l][i];
      end
      ksc_model_code::polar_transform(u, size);
      for (int i = 0; i < size; i++) begin
        if (code.frozen[offset+i]) u[i] = 0;
        else if (!code.pc[offset+i]) begin
          decide_bit(l, index, u[i]);
          index++;
        end
      end
      if (code.uci) pc_register[l] = pc_node_update(pc_register[l], u, size);
    end
    info_count += count;
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================

  function void decode(ksc_model_code code, const ref real chan[]);
    if (list_size != 8 && list_size != 16) $fatal(1, "model: list size %0d", list_size);
    this.code = code;
    this.chan = chan;
    build_schedule();

    foreach (live[l]) begin
      live[l]        = (l == 0);
      metric[l]      = 0.0;
      failed[l]      = 0;
      accumulator[l] = code.seed;
      pc_register[l] = '0;
      consistent[l]  = code.pbch ? '1 : group_mask;
    end
    offset            = 0.0;
    cycles            = 0;
    info_count        = 0;
    spc_full_splits   = 0;
    rate1_full_splits = 0;
    metric_ties       = 0;
    sat_hits          = 0;
    status            = DEC_DONE;
    gate_setup();

    foreach (schedule[i]) begin
      sched_op_t op = schedule[i];
      cycles += op_cycles(op, list_size);
      case (op.op)
        OP_F:       step_f(op.stage);
        OP_G:       step_g(op.stage);
        OP_COMBINE: step_combine(op.stage);
        default: begin
          case (op.node)
            NODE_RATE0: node_rate0(op.stage);
            NODE_REP:   node_rep(op.stage);
            NODE_RATE1: node_rate1(op.stage);
            NODE_PC:    node_pc();
            default:    node_spc(op.stage);
          endcase
          node_finish(op.stage, op.offset);
          if (et_en && !code.uci && all_failed()) begin
            status = DEC_EARLY;
            break;
          end
          if (gate_fails()) begin
            status = DEC_GATE;
            break;
          end
        end
      endcase
    end
    choose();
  endfunction

  // ==========================================================================
  // Reliability gate
  // ==========================================================================

  // Channel reliability M, the sum of |y| over the N recovered LLRs, in which magnitude 127
  // marks a shortened position and counts 0. The threshold T = floor(Q M / 2^30) is fixed for
  // the decode, with Q = 16384 BASE + 64 SLOPE D + CURVE D^2 and D = max(min(N, E) - K - ORIGIN, 0).
  function void gate_setup();
    longint distance;
    gate_m         = 0;
    gate_checks    = 0;
    gate_by_metric = 0;
    foreach (chan[i]) begin
      longint magnitude = longint'((chan[i] < 0.0) ? -chan[i] : chan[i]);
      if (magnitude != LLR_MAX) gate_m += magnitude;
    end
    distance = longint'((code.n < code.e) ? code.n : code.e) - longint'(code.k) - longint'(gate_origin);
    if (distance < 0) distance = 0;
    gate_q = 16384 * longint'(gate_base) + 64 * longint'(gate_slope) * distance + longint'(gate_curve) * distance * distance;
    gate_t = (gate_q * gate_m) >>> 30;
  endfunction

  // Check at a node boundary, after the early-termination check of the same boundary. It fails
  // when the offset B exceeds T or when every live path has failed its CRC.
  function bit gate_fails();
    if (!gate_on || code.pbch || code.uci || !fixed_point) return 0;
    gate_checks++;
    gate_by_metric = longint'(offset) > gate_t;
    return gate_by_metric || all_failed();
  endfunction

  // The check at the last boundary, whether or not the decode was gated, for PBCH decodes that
  // must never be gated
  function bit gate_would_fail();
    return longint'(offset) > gate_t || all_failed();
  endfunction

  function bit all_failed();
    for (int l = 0; l < list_size; l++) if (live[l] && !failed[l]) return 0;
    return 1;
  endfunction

  // Best live passing path per RNTI index, lowest slot on ties
  function void choose();
    uci_pass = 0;
    survivor = -1;
    if (code.uci) begin
      choose_uci();
      return;
    end
    for (int r = 0; r < NUM_RNTI; r++) begin
      result[r].found  = 0;
      result[r].path   = 0;
      result[r].metric = 0.0;
      if (status == DEC_EARLY || !group_mask[r]) continue;
      for (int l = 0; l < list_size; l++) begin
        if (!live[l] || failed[l] || !consistent[l][r]) continue;
        if (!result[r].found || metric[l] < metric[result[r].path]) begin
          result[r].found = 1;
          result[r].path  = l;
        end
      end
      if (result[r].found) result[r].metric = absolute_metric(result[r].path);
    end
  endfunction

  // Best live path that passes its CRC, or else the best live path, lowest slot on ties
  function void choose_uci();
    for (int l = 0; l < list_size; l++) begin
      bit bits [];
      bit pass;
      if (!live[l]) continue;
      c_bits(l, bits);
      pass = ksc_model_code::crc_uci(bits, code.k, code.l_crc) == 0;
      if (survivor < 0 || (pass && !uci_pass) ||
          (pass == uci_pass && metric[l] < metric[survivor])) begin
        survivor = l;
        uci_pass = pass;
      end
    end
    foreach (result[r]) begin
      result[r].found  = 0;
      result[r].path   = 0;
      result[r].metric = 0.0;
    end
    result[0].found  = uci_pass;
    result[0].path   = survivor;
    result[0].metric = absolute_metric(survivor);
  endfunction

  function real absolute_metric(int path);
    return sat_offset(offset + metric[path]);
  endfunction

  // A payload bits of a final path, a_i at index i
  function void payload(int path, ref bit bits[]);
    bits = new[code.a];
    for (int j = 0; j < code.k; j++) begin
      if (code.interleave[j] < code.a) bits[code.interleave[j]] = decided[path][j];
    end
  endfunction

  // K decided bits of a final path in c order, payload then CRC
  function void c_bits(int path, ref bit bits[]);
    bits = new[code.k];
    for (int j = 0; j < code.k; j++) bits[code.interleave[j]] = decided[path][j];
  endfunction

  // Member result by section 7.5: RNTI index with the smallest absolute metric, or -1
  function int member_choice(logic [NUM_RNTI-1:0] member_mask);
    int best = -1;
    for (int r = 0; r < NUM_RNTI; r++) begin
      if (!member_mask[r] || !result[r].found) continue;
      if (best < 0 || result[r].metric < result[best].metric) best = r;
    end
    return best;
  endfunction

endclass
