// ----------------------------------------------------------------------------
// ksc_core_path_chk.sv : list selection, metric and sequencing checks
// ----------------------------------------------------------------------------

module ksc_core_path_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     init,
    input logic                                                     list16,
    input logic                                                     node_valid,
    input node_e                                                    node_kind,
    input logic        [     N_LOG_W-1:0]                           node_stage,
    input logic                                                     c1_fire,
    input logic                                                     c1_sched,
    input logic                                                     rank,
    input logic                                                     commit,
    input logic                                                     add_now,
    input logic                                                     offset_wait,
    input logic                                                     done,
    input logic                                                     stage_a,
    input logic                                                     zero_sum,
    input logic                                                     step_read,
    input logic        [    LIST_MAX-1:0]                           live,
    input metric_t     [    LIST_MAX-1:0]                           metric,
    input metric_t     [    LIST_MAX-1:0]                           room,
    input metric_t     [    LIST_MAX-1:0]                           penalty0,
    input metric_t     [    LIST_MAX-1:0]                           penalty1,
    input logic        [    LIST_MAX-1:0]                           new_live,
    input logic        [    LIST_MAX-1:0][   PATH_W-1:0]            new_parent,
    input logic        [    LIST_MAX-1:0][    CANDS-1:0]            new_take,
    input metric_abs_t                                              offset,
    input logic        [     N_LOG_W-1:0]                           n_log,
    input node_e                                                    kind,
    input logic        [    LIST_MAX-1:0][NODE_BITS-1:0]            word,
    input logic        [    LIST_MAX-1:0][NODE_BITS-1:0]            stat_hard,
    input logic        [    LIST_MAX-1:0][NODE_BITS-1:0][      2:0] stat_order,
    input logic        [    LIST_MAX-1:0][NODE_BITS-1:0][ABS_W-1:0] stat_abs,
    input logic        [    LIST_MAX-1:0]                           stat_parity,
    input logic                                                     rotate,
    input logic        [     N_LOG_W-1:0]                           rotate_stage,
    input logic        [    LIST_MAX-1:0][   PATH_W-1:0]            stage_a_parent,
    input logic                                                     stage_a_end,
    input node_e                                                    end_kind,
    input logic        [     N_LOG_W-1:0]                           end_stage,
    input logic        [    LIST_MAX-1:0][NODE_BITS-1:0]            end_word,
    input logic        [    LIST_MAX-1:0][ PC_REG_W-1:0]            parity_reg,
    input logic                                                     pc_leaf,
    input logic                                                     alpha_valid,
    input logic                                                     alpha_first,
    input logic                                                     alpha_pass,
    input logic        [  PASS_PATHS-1:0][    SUM_W-1:0]            neg_sum,
    input logic        [  PASS_PATHS-1:0][    SUM_W-1:0]            pos_sum,
    input metric_t     [    LIST_MAX-1:0]                           zero_pen,
    input logic                                                     zero_add,
    input logic        [    LIST_MAX-1:0][   METRIC_W:0]            zero_total,
    input logic        [    LIST_MAX-1:0][   METRIC_W:0]            zero_order,
    input logic        [    LIST_MAX-1:0]                           zero_full,
    input logic                                                     zero_read,
    input logic                                                     uci,
    input logic                                                     bits_valid,
    input logic        [    LIST_MAX-1:0][   PATH_W-1:0]            bits_parent,
    input logic        [NODE_COUNT_W-1:0]                           bits_count,
    input logic        [         K_W-1:0]                           bits_k0,
    input logic        [    LIST_MAX-1:0][NODE_BITS-1:0]            bits,
    input logic                                                     bits_end,
    input logic        [    LIST_MAX-1:0]                           bits_live,
    input logic        [    LIST_MAX-1:0][ UCI_BITS-1:0]            decided
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int list_size;

  assign list_size = list16 ? LIST_MAX : PASS_PATHS;

  // ==========================================================================
  // Metric headroom
  // ==========================================================================

  // The headroom register has no reset, so it is compared only once a decode has loaded it
  logic loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (init) loaded_q <= 1'b1;
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_room
    a_room_complement :
    assert property (loaded_q |-> (room[l] == metric_t'(METRIC_MAX) - metric[l]));

    // the sum network's compare copy and saturation flags
    a_zero_copy :
    assert property (zero_read |-> (zero_order[l] == zero_total[l]) &&
                     (zero_full[l] == (zero_total[l] >= (METRIC_W + 1)'(METRIC_MAX))));
  end

  // ==========================================================================
  // Distinct survivors
  // ==========================================================================

  // Two live slots never come from the same candidate, so their histories differ
  logic distinct;

  always_comb begin
    distinct = 1'b1;
    for (int t = 0; t < LIST_MAX; t++) begin
      for (int u = t + 1; u < LIST_MAX; u++) begin
        if ((new_take[t] & new_take[u]) != '0) distinct = 1'b0;
      end
    end
  end

  a_distinct :
  assert property (commit |-> distinct);

  // A live slot takes exactly one candidate, a child of its parent, and an empty slot none
  logic take_matches;

  always_comb begin
    take_matches = 1'b1;
    for (int t = 0; t < LIST_MAX; t++) begin
      if (new_live[t]) begin
        if (!$onehot(new_take[t])) take_matches = 1'b0;
        if (!new_take[t][2*new_parent[t]] && !new_take[t][2*new_parent[t]+1]) take_matches = 1'b0;
      end else if (new_take[t] != '0) begin
        take_matches = 1'b0;
      end
    end
  end

  a_take_matches :
  assert property (commit |-> take_matches);

  // Every survivor descends from a live path, and a parent keeps its own slot
  logic lineage;

  always_comb begin
    lineage = 1'b1;
    for (int t = 0; t < LIST_MAX; t++) begin
      if (new_live[t] && !live[new_parent[t]]) lineage = 1'b0;
      if (new_live[t] && new_live[new_parent[t]] && (new_parent[new_parent[t]] != new_parent[t]))
        lineage = 1'b0;
    end
  end

  a_lineage :
  assert property (commit |-> lineage);

  a_list_full :
  assert property (commit |-> $countones(
      new_live
  ) == (($countones(
      live
  ) * 2 > list_size) ? list_size : $countones(
      live
  ) * 2));

  // An L = 8 decode keeps to slots 0-7. The slots of a previous L = 16 decode stay live until
  // the set-up, so only splits are checked.
  a_upper_idle :
  assert property (!list16 && c1_fire |-> live[LIST_MAX-1:PASS_PATHS] == '0);

  a_upper_unused :
  assert property (!list16 && commit |-> new_live[LIST_MAX-1:PASS_PATHS] == '0);

  // ==========================================================================
  // Selection
  // ==========================================================================

  // Survivors and rebased metrics by the rank rule, from saturated candidate metrics
  metric_t [CANDS-1:0] expect_cand;
  logic    [CANDS-1:0] expect_survive;
  metric_t             expect_min;

  always_comb begin
    expect_min = metric_t'(METRIC_MAX);
    for (int c = 0; c < CANDS; c++) begin
      expect_cand[c] = metric_add(metric[c/2], (c % 2 == 0) ? penalty0[c/2] : penalty1[c/2]);
    end
    for (int d = 0; d < CANDS; d++) begin
      int rank_of;
      rank_of = 0;
      for (int c = 0; c < CANDS; c++) begin
        if (live[c/2] && (c != d) && ((expect_cand[c] < expect_cand[d]) ||
                                      ((expect_cand[c] == expect_cand[d]) && (c < d)))) begin
          rank_of++;
        end
      end
      expect_survive[d] = live[d/2] && (rank_of < list_size);
      if (expect_survive[d] && (expect_cand[d] < expect_min)) expect_min = expect_cand[d];
    end
  end

  metric_t [CANDS-1:0] expect_cand_q;
  logic    [CANDS-1:0] expect_survive_q;
  metric_t             expect_min_q;

  always_ff @(posedge clk) begin
    if (c1_fire) begin
      expect_cand_q    <= expect_cand;
      expect_survive_q <= expect_survive;
      expect_min_q     <= expect_min;
    end
  end

  logic    [   CANDS-1:0] taken;
  metric_t [LIST_MAX-1:0] expect_metric;

  always_comb begin
    taken = '0;
    for (int t = 0; t < LIST_MAX; t++) begin
      taken            = taken | new_take[t];
      expect_metric[t] = '0;
      for (int c = 0; c < CANDS; c++) begin
        if (new_take[t][c]) expect_metric[t] = expect_cand_q[c] - expect_min_q;
      end
    end
  end

  a_survivors :
  assert property (commit |-> taken == expect_survive_q);

  a_new_metrics :
  assert property (commit |=> metric == $past(expect_metric));

  // Two cycles per split at L = 8 and three at L = 16
  a_select_short :
  assert property (c1_fire && !list16 |=> commit);

  a_select_long :
  assert property (c1_fire && list16 |=> !commit ##1 commit);

  // ==========================================================================
  // Metrics
  // ==========================================================================

  // A sum below its addend would mean a wrapped metric
  logic no_wrap;

  always_comb begin
    no_wrap = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (live[l] && ((metric_add(
              metric[l], penalty0[l]
          ) < metric[l]) || (metric_add(
              metric[l], penalty1[l]
          ) < metric[l]))) begin
        no_wrap = 1'b0;
      end
    end
  end

  a_no_wrap :
  assert property (c1_fire |-> no_wrap);

  // After every update the best live path sits at zero
  logic rebased;

  always_comb begin
    rebased = 1'b0;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (live[l] && (metric[l] == '0)) rebased = 1'b1;
    end
  end

  a_rebased :
  assert property (commit || add_now |=> rebased);

  a_offset_grows :
  assert property (!init |=> offset >= $past(offset));

  a_live_known :
  assert property (!$isunknown(live));

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  a_node_free :
  assert property (node_valid |-> !c1_sched && !rank && !commit && !stage_a);

  a_split_pace :
  assert property (c1_fire |-> !commit && !rank);

  a_add_alone :
  assert property (add_now |-> !commit && !c1_fire && !rank);

  a_copy_alone :
  assert property (stage_a |-> !commit);

  // The deferred offset add of a penalty never meets a commit, which updates the offset too
  a_offset_alone :
  assert property (offset_wait |-> !commit);

  a_done_pulse :
  assert property (done |=> !done);

  // ==========================================================================
  // Late copies
  // ==========================================================================

  // Partial sums are read from their next state, so a step may read in the cycle in which a copy
  // lands but not in the cycle that schedules it
  a_psum_landed :
  assert property (step_read |-> !commit && !pc_leaf);

  // The parity-check register is read from the register
  a_parity_landed :
  assert property (pc_leaf || rotate |-> !commit && !stage_a);

  // A decode that stops finishes its splits and copies before the next set-up
  a_init_quiet :
  assert property (init |-> !c1_fire && !c1_sched && !rank && !commit && !stage_a && !bits_valid &&
                   !zero_sum && !zero_add && !add_now);

  // ==========================================================================
  // Node context
  // ==========================================================================

  // Shadow of the node's words and statistics per slot, from the spec's split rules. Each path
  // reads the statistics of the slot that its node issued with.
  node_e                                         shadow_kind_q;
  int                                            shadow_split_q;
  logic  [LIST_MAX-1:0][   PATH_W-1:0]           shadow_origin_q;
  logic  [LIST_MAX-1:0][NODE_BITS-1:0]           shadow_word_q;
  logic  [LIST_MAX-1:0][NODE_BITS-1:0]           shadow_hard_q;
  logic  [LIST_MAX-1:0][NODE_BITS-1:0][     2:0] shadow_order_q;
  logic  [LIST_MAX-1:0][NODE_BITS-1:0][ABS_W-1:0] shadow_abs_q;

  always_ff @(posedge clk) begin
    if (node_valid) begin
      shadow_kind_q  <= node_kind;
      shadow_split_q <= (node_kind == NODE_SPC) ? 1 : 0;
      for (int l = 0; l < LIST_MAX; l++) begin
        logic [NODE_BITS-1:0] start_word;
        start_word = stat_hard[l];
        if ((node_kind == NODE_SPC) && stat_parity[l]) begin
          start_word[stat_order[l][0]] = !start_word[stat_order[l][0]];
        end
        shadow_origin_q[l] <= PATH_W'(l);
        shadow_word_q[l]   <= start_word;
      end
      shadow_hard_q  <= stat_hard;
      shadow_order_q <= stat_order;
      shadow_abs_q   <= stat_abs;
    end else if (commit) begin
      shadow_split_q <= shadow_split_q + 1;
      for (int t = 0; t < LIST_MAX; t++) begin
        logic [   PATH_W-1:0] parent;
        logic [   PATH_W-1:0] origin;
        logic [NODE_BITS-1:0] child;
        parent = new_parent[t];
        origin = shadow_origin_q[parent];
        child  = shadow_word_q[parent];
        if (new_take[t][2*parent+1]) begin
          case (shadow_kind_q)
            NODE_REP: child = '1;
            NODE_SPC: begin
              child[shadow_order_q[origin][shadow_split_q]] = !child[shadow_order_q[origin][shadow_split_q]];
              child[shadow_order_q[origin][0]] = !child[shadow_order_q[origin][0]];
            end
            default:
            child[shadow_order_q[origin][shadow_split_q]] = !child[shadow_order_q[origin][shadow_split_q]];
          endcase
        end else if (shadow_kind_q == NODE_REP) begin
          child = '0;
        end
        shadow_origin_q[t] <= origin;
        shadow_word_q[t]   <= child;
      end
    end
  end

  // Flip penalty of the next split of every live path
  logic penalties_match;

  always_comb begin
    penalties_match = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      logic [PATH_W-1:0] origin;
      int                next_abs;
      int                least_abs;
      int                expect_pen;
      logic [       2:0] least_pos;
      origin     = shadow_origin_q[l];
      next_abs   = int'(shadow_abs_q[origin][shadow_split_q%NODE_BITS]);
      least_abs  = int'(shadow_abs_q[origin][0]);
      least_pos  = shadow_order_q[origin][0];
      expect_pen = next_abs;
      if (shadow_kind_q == NODE_SPC) begin
        expect_pen = (shadow_word_q[l][least_pos] == shadow_hard_q[origin][least_pos]) ?
            next_abs + least_abs : next_abs - least_abs;
      end
      if (live[l] && ((int'(penalty1[l]) != expect_pen) || (penalty0[l] != '0))) penalties_match = 1'b0;
    end
  end

  a_split_penalty :
  assert property (c1_fire && c1_sched && ((shadow_kind_q == NODE_RATE1) || (shadow_kind_q == NODE_SPC))
                   |-> penalties_match);

  // The first split of a small rate-1 node flips the least reliable position
  logic first_flip_ok;

  always_comb begin
    first_flip_ok = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (live[l] && (penalty1[l] != metric_t'(stat_abs[l][0]))) first_flip_ok = 1'b0;
    end
  end

  a_first_penalty :
  assert property (c1_fire && node_valid |-> first_flip_ok);

  // The next split reads the words in the cycle after a commit, so they land with the metrics
  logic context_check_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_check_q <= 1'b0;
    end else begin
      context_check_q <= commit || (node_valid && ((node_kind == NODE_RATE1) || (node_kind == NODE_SPC) ||
                                                   (node_kind == NODE_REP)));
    end
  end

  logic words_match;

  always_comb begin
    words_match = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (live[l] && (word[l] != shadow_word_q[l])) words_match = 1'b0;
    end
  end

  a_context_landed :
  assert property (context_check_q && !((kind == NODE_REP) && $past(node_valid)) |-> words_match);

  // A slot that moved in one split of a node and is read by the next
  logic moved;

  always_comb begin
    moved = 1'b0;
    for (int t = 0; t < LIST_MAX; t++) begin
      if (new_live[t] && (new_parent[t] != PATH_W'(t))) moved = 1'b1;
    end
  end

  c_spc_moved_list16 :
  cover property (commit && moved && list16 && (kind == NODE_SPC) ##1 c1_fire);

  c_rate1_8_list16 :
  cover property (node_valid && list16 && (node_kind == NODE_RATE1) && (node_stage == N_LOG_W'(3)));

  // ==========================================================================
  // Parity-check register
  // ==========================================================================

  // Bit-serial reference: per leaf, rotate once, then y0 takes the leaf's bit. A parity-check
  // leaf's bit is y0 after its rotation.
  function automatic logic [PC_REG_W-1:0] leaf_step(input logic [PC_REG_W-1:0] y, input logic u);
    logic [PC_REG_W-1:0] turned;
    turned    = {y[0], y[PC_REG_W-1:1]};
    turned[0] = turned[0] ^ u;
    return turned;
  endfunction

  // u bits of a node from its codeword, by the butterflies of the polar transform
  function automatic logic [NODE_BITS-1:0] node_u(input logic [NODE_BITS-1:0] word_in,
                                                  input int size);
    logic [NODE_BITS-1:0] u;
    u = '0;
    for (int i = 0; i < size; i++) u[i] = word_in[i];
    for (int span = 1; span < size; span = span * 2) begin
      for (int i = 0; i < size; i++) begin
        if ((i % (2 * span)) < span) u[i] = u[i] ^ u[i+span];
      end
    end
    return u;
  endfunction

  logic [LIST_MAX-1:0][PC_REG_W-1:0] reference_q;
  logic [LIST_MAX-1:0]               reference_bit;

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) reference_bit[l] = reference_q[l][1];
  end

  always_ff @(posedge clk) begin
    if (init) begin
      reference_q <= '0;
    end else if (stage_a) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        logic [PC_REG_W-1:0] y;
        logic [NODE_BITS-1:0] u;
        int size;
        y    = reference_q[stage_a_parent[t]];
        size = 1 << end_stage;
        if (stage_a_end) begin
          case (end_kind)
            NODE_PC: y = leaf_step(y, y[1]);
            NODE_REP: begin
              for (int i = 0; i < size - 1; i++) y = leaf_step(y, 1'b0);
              y = leaf_step(y, end_word[t][0]);
            end
            default: begin
              u = node_u(end_word[t], size);
              for (int i = 0; i < size; i++) y = leaf_step(y, u[i]);
            end
          endcase
        end
        reference_q[t] <= y;
      end
    end else if (rotate) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        logic [PC_REG_W-1:0] y;
        y = reference_q[l];
        for (int i = 0; i < (1 << rotate_stage); i++) y = leaf_step(y, 1'b0);
        reference_q[l] <= y;
      end
    end
  end

  a_pc_register :
  assert property (loaded_q |-> parity_reg == reference_q);

  // ==========================================================================
  // Beat sums per slot
  // ==========================================================================

  // Exact sums of every slot's beats, kept per pass. Lane l of a beat of pass p is slot
  // PASS_PATHS x p + l, and a node issues with the last beat of its last pass.
  int unsigned beat_neg_q[LIST_MAX];
  int unsigned beat_pos_q[LIST_MAX];
  int unsigned zero_sum_q[LIST_MAX];

  function automatic logic own_beat(input int l);
    return alpha_valid && (alpha_pass == (l >= PASS_PATHS));
  endfunction

  function automatic int unsigned zero_sum_of(input int l);
    if (!own_beat(l)) return zero_sum_q[l];
    return (alpha_first ? 0 : zero_sum_q[l]) + int'(neg_sum[l%PASS_PATHS]);
  endfunction

  function automatic int unsigned neg_of(input int l);
    return own_beat(l) ? int'(neg_sum[l%PASS_PATHS]) : beat_neg_q[l];
  endfunction

  function automatic int unsigned pos_of(input int l);
    return own_beat(l) ? int'(pos_sum[l%PASS_PATHS]) : beat_pos_q[l];
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < LIST_MAX; l++) begin
      if (own_beat(l)) begin
        zero_sum_q[l] <= zero_sum_of(l);
        beat_neg_q[l] <= int'(neg_sum[l%PASS_PATHS]);
        beat_pos_q[l] <= int'(pos_sum[l%PASS_PATHS]);
      end
    end
  end

  // ==========================================================================
  // Parity-check leaf
  // ==========================================================================

  // A parity-check leaf is charged |alpha| when alpha's sign disagrees with its bit
  logic        [LIST_MAX-1:0] pc_bit_q;
  int unsigned                pc_charge_q[LIST_MAX];
  logic                       pc_check_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pc_check_q <= 1'b0;
    end else begin
      pc_check_q <= pc_leaf;
    end
  end

  always_ff @(posedge clk) begin
    if (pc_leaf) begin
      pc_bit_q <= reference_bit;
      for (int l = 0; l < LIST_MAX; l++) begin
        pc_charge_q[l] <= reference_bit[l] ? pos_of(l) : neg_of(l);
      end
    end
  end

  logic pc_charged;

  always_comb begin
    pc_charged = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (live[l] && (32'(zero_pen[l]) != ((pc_charge_q[l] > METRIC_MAX) ? METRIC_MAX :
                                            pc_charge_q[l]))) begin
        pc_charged = 1'b0;
      end
    end
  end

  a_pc_charge :
  assert property (pc_check_q |-> pc_charged);

  a_pc_leaf_alone :
  assert property (pc_leaf |=> !rotate && !commit && !c1_fire);

  c_pc_leaf_one :
  cover property (pc_check_q && (pc_bit_q != '0));

  c_pc_leaf_list16 :
  cover property (pc_leaf && list16);

  // ==========================================================================
  // Rate-0 penalty
  // ==========================================================================

  // The exact sum of every beat's negative magnitudes, saturated only at the end. A stage-9
  // node at N = 1,024 sums up to 65,024, so a wrapped accumulator shows here.
  int unsigned zero_expect_q[LIST_MAX];
  logic        zero_check_pen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_check_pen_q <= 1'b0;
    end else begin
      zero_check_pen_q <= rotate && alpha_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LIST_MAX; l++) begin
      if (rotate) zero_expect_q[l] <= (zero_sum_of(l) > METRIC_MAX) ? METRIC_MAX : zero_sum_of(l);
    end
  end

  logic zero_saturated;

  always_comb begin
    zero_saturated = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (live[l] && (32'(zero_pen[l]) != zero_expect_q[l])) zero_saturated = 1'b0;
    end
  end

  a_rate0_ends_on_beat :
  assert property (rotate |-> alpha_valid && (alpha_pass == list16));

  a_rate0_sum_saturates :
  assert property (zero_check_pen_q |-> zero_saturated);

  // Sum past the accumulator's width on any path, where the sticky bit saturates the penalty
  logic zero_wide;

  always_comb begin
    zero_wide = 1'b0;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (zero_sum_of(l) >= 8192) zero_wide = 1'b1;
    end
  end

  c_rate0_sum_wide :
  cover property (rotate && zero_wide);

  c_rate0_list16 :
  cover property (rotate && list16 && (rotate_stage >= N_LOG_W'(7)));

  // ==========================================================================
  // Rate-0 and parity-check metric update
  // ==========================================================================

  // Each live metric becomes its saturated sum less the smallest saturated sum
  function automatic int saturated(input logic [METRIC_W:0] total);
    return (int'(total) > METRIC_MAX) ? METRIC_MAX : int'(total);
  endfunction

  logic [LIST_MAX-1:0]             zero_live_q;
  logic [LIST_MAX-1:0][METRIC_W:0] zero_total_q;
  logic                            zero_check_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_check_q <= 1'b0;
    end else begin
      zero_check_q <= zero_add;
    end
  end

  always_ff @(posedge clk) begin
    if (zero_add) begin
      zero_live_q  <= live;
      zero_total_q <= zero_total;
    end
  end

  logic zero_rebased;

  always_comb begin
    int least;
    least = METRIC_MAX;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (zero_live_q[l] && (saturated(zero_total_q[l]) < least))
        least = saturated(zero_total_q[l]);
    end
    zero_rebased = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (zero_live_q[l] && (int'(metric[l]) != saturated(zero_total_q[l]) - least)) begin
        zero_rebased = 1'b0;
      end
    end
  end

  a_zero_rebased :
  assert property (zero_check_q |-> zero_rebased);

  // ==========================================================================
  // Distinct paths
  // ==========================================================================

  // The checker keeps its own decided bits of every slot, indexed by decode position, because
  // the core writes its store only for UCI decodes
  logic [LIST_MAX-1:0][UCI_BITS-1:0] history_q;

  always_ff @(posedge clk) begin
    if (init) begin
      history_q[0] <= '0;
    end else if (bits_valid) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        logic [UCI_BITS-1:0] next;
        next = history_q[bits_parent[t]];
        for (int e = 0; e < NODE_BITS; e++) begin
          if ((e < int'(bits_count)) && (int'(bits_k0) + e < UCI_BITS)) begin
            next[int'(bits_k0)+e] = bits[t][e];
          end
        end
        history_q[t] <= next;
      end
    end
  end

  // At every node end the live paths hold different decided bits, because frozen and
  // parity-check bits follow from them
  logic                distinct_check_q;
  logic [LIST_MAX-1:0] distinct_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      distinct_check_q <= 1'b0;
    end else begin
      distinct_check_q <= bits_end;
    end
  end

  always_ff @(posedge clk) begin
    if (bits_end) distinct_live_q <= bits_live;
  end

  logic histories_differ;

  always_comb begin
    histories_differ = 1'b1;
    for (int t = 0; t < LIST_MAX; t++) begin
      for (int u = t + 1; u < LIST_MAX; u++) begin
        if (distinct_live_q[t] && distinct_live_q[u] && (history_q[t] == history_q[u])) begin
          histories_differ = 1'b0;
        end
      end
    end
  end

  a_histories_differ :
  assert property (distinct_check_q |-> histories_differ);

  // Decided-bit store of a UCI decode
  logic store_matches;

  always_comb begin
    store_matches = 1'b1;
    for (int t = 0; t < LIST_MAX; t++) begin
      if (distinct_live_q[t] && (decided[t] != history_q[t])) store_matches = 1'b0;
    end
  end

  a_decided_store :
  assert property (distinct_check_q && uci |-> store_matches);

  // DCI and PBCH decodes leave the store alone
  a_decided_idle :
  assert property (!uci && !init |=> $stable(decided));

  c_full_length :
  cover property (commit && (n_log == N_LOG_W'(N_LOG_MAX)));

  c_full_length_distinct :
  cover property (distinct_check_q && (n_log == N_LOG_W'(N_LOG_MAX)) &&
                  (distinct_live_q == LIST_MAX'((1 << list_size) - 1)));

  c_full_list16 :
  cover property (distinct_check_q && list16 && (distinct_live_q == '1));

endmodule
