// ----------------------------------------------------------------------------
// ksc_path_mgr.sv : path metrics, node sequencing, partial sums and bits
// ----------------------------------------------------------------------------

module ksc_path_mgr
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          ksc_core_ctl_if.unit   ctl,
          ksc_core_node_if.path  node,
          ksc_core_path_if.path  path,
          ksc_core_bits_if.path  bits,
          ksc_core_info_if.unit  info,
          ksc_core_final_if.path final_res
);

  // ==========================================================================
  // Path state
  // ==========================================================================

  logic        [  LIST_MAX-1:0]                                live_q;
  metric_t     [  LIST_MAX-1:0]                                metric_q;
  metric_t     [  LIST_MAX-1:0]                                room_q;
  metric_abs_t                                                 offset_q;

  // Node context. The orders stay in the slot that issued them until the node ends, and
  // origin_q names that slot for every path, so a commit moves four bits per slot instead of the
  // orders and they are current in the cycle after the commit.
  logic        [  LIST_MAX-1:0][NODE_BITS-1:0]                 word_q;
  logic        [  LIST_MAX-1:0][NODE_BITS-1:0][NODE_POS_W-1:0] order_q;
  llr_abs_t    [  LIST_MAX-1:0][NODE_BITS-1:0]                 order_abs_q;
  logic        [  LIST_MAX-1:0][   PATH_W-1:0]                 origin_q;
  logic        [  LIST_MAX-1:0]                                flip0_q;

  // ==========================================================================
  // Node sequence
  // ==========================================================================

  node_e                                                       kind_q;
  logic        [   N_LOG_W-1:0]                                stage_q;
  logic        [     POS_W-1:0]                                leaf_q;
  logic        [NODE_POS_W-1:0]                                split_q;
  logic        [NODE_POS_W-1:0]                                split_last_q;
  logic                                                        c1_sched_q;
  logic        [NODE_POS_W-1:0]                                c2_split_q;
  logic        [NODE_POS_W-1:0]                                c2_next_q;
  logic                                                        c2_end_q;
  logic                                                        rank_q;

  logic                                                        c1_fire;
  logic        [NODE_POS_W-1:0]                                c1_split;
  logic        [NODE_POS_W-1:0]                                c1_last;
  logic                                                        c1_sched_next;
  logic        [  LIST_MAX-1:0]                                sched_copy_q;

  // A rate-1 node of one or two leaves splits in its issue cycle, every other split comes from
  // c1_sched_q
  assign c1_fire  = c1_sched_q || (node.valid && (node.kind == NODE_RATE1) && (node.stage <= N_LOG_W'(1)));
  assign c1_split = c1_sched_q ? split_q : '0;
  assign c1_last = c1_sched_q ? split_last_q : NODE_POS_W'(node.stage != '0);

  // Index of the last split. A node of size 8 at L = 16 makes eight rate-1 splits, one per
  // position, and at L = 8 seven.
  function automatic logic [NODE_POS_W-1:0] last_split(input node_e kind,
                                                       input logic [N_LOG_W-1:0] stage,
                                                       input logic list16);
    case (kind)
      NODE_RATE1:
      return ((stage >= N_LOG_W'(NODE_POS_W)) && !list16) ? NODE_POS_W'(PASS_PATHS - 2) :
          NODE_POS_W'((1 << stage) - 1);
      NODE_SPC:
      return (stage >= N_LOG_W'(NODE_POS_W)) ? NODE_POS_W'(NODE_BITS - 1) : NODE_POS_W'((1 << stage) - 1);
      default: return '0;
    endcase
  endfunction

  // ==========================================================================
  // Penalties
  // ==========================================================================

  metric_t [LIST_MAX-1:0]             pen0_q;
  metric_t [LIST_MAX-1:0]             pen1_q;
  metric_t [LIST_MAX-1:0]             next_plus;
  metric_t [LIST_MAX-1:0]             next_minus;
  logic    [LIST_MAX-1:0][ ACC_W-1:0] zero_acc_q;
  logic    [LIST_MAX-1:0]             zero_over_q;
  logic    [LIST_MAX-1:0][ SUM_W-1:0] pos_q;
  metric_t [LIST_MAX-1:0]             zero_pen_q;
  logic                               zero_sum_q;
  logic    [LIST_MAX-1:0][METRIC_W:0] zero_total_q;
  logic    [LIST_MAX-1:0][METRIC_W:0] zero_order_q;
  logic    [LIST_MAX-1:0]             zero_full_q;
  logic                               zero_add_q;

  // First split of a small rate-1 node. pen0_q is zero there, because only a repetition node
  // sets it.
  metric_t [LIST_MAX-1:0]             first_pen1;

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) first_pen1[l] = metric_t'(path.least_abs[l]);
  end

  // Orders of each path's node statistics
  logic [LIST_MAX-1:0][NODE_BITS-1:0][NODE_POS_W-1:0] node_order;

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) node_order[l] = order_q[origin_q[l]];
  end

  // Next split's flip penalty. It is formed per issuing slot from registers and then picked by
  // origin_q, so that the adders sit ahead of the origin select.
  metric_t [LIST_MAX-1:0] issue_plus;
  metric_t [LIST_MAX-1:0] issue_minus;

  always_comb begin
    for (int q = 0; q < LIST_MAX; q++) begin
      metric_t next_abs;
      metric_t least_abs;
      next_abs       = metric_t'(order_abs_q[q][c2_next_q]);
      least_abs      = metric_t'(order_abs_q[q][0]);
      issue_plus[q]  = (kind_q == NODE_SPC) ? next_abs + least_abs : next_abs;
      issue_minus[q] = next_abs - least_abs;
    end
    for (int l = 0; l < LIST_MAX; l++) begin
      next_plus[l]  = issue_plus[origin_q[l]];
      next_minus[l] = issue_minus[origin_q[l]];
    end
  end

  // Child context per candidate. It is formed from registers, so a commit only selects it with
  // the late new_take bits and drives no decoder of the parent index.
  logic    [CANDS-1:0][NODE_BITS-1:0] cand_word;
  logic    [CANDS-1:0]                cand_flip0;
  metric_t [CANDS-1:0]                cand_pen1;
  logic    [CANDS-1:0][   PATH_W-1:0] cand_origin;

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      logic [NODE_BITS-1:0] flip;
      flip = '0;
      flip[node_order[l][c2_split_q]] = 1'b1;
      if (kind_q == NODE_SPC) flip[node_order[l][0]] = 1'b1;
      cand_word[2*l]     = (kind_q == NODE_REP) ? '0 : word_q[l];
      cand_word[2*l+1]   = (kind_q == NODE_REP) ? '1 : word_q[l] ^ flip;
      cand_flip0[2*l]    = flip0_q[l];
      cand_flip0[2*l+1]  = flip0_q[l] ^ (kind_q == NODE_SPC);
      cand_origin[2*l]   = origin_q[l];
      cand_origin[2*l+1] = origin_q[l];
      for (int b = 0; b < 2; b++) begin
        cand_pen1[2*l+b] = ((kind_q == NODE_SPC) && cand_flip0[2*l+b]) ? next_minus[l] : next_plus[l];
      end
    end
  end

  // ==========================================================================
  // Selection
  // ==========================================================================

  logic                               commit;
  logic    [LIST_MAX-1:0]             new_live;
  logic    [LIST_MAX-1:0][PATH_W-1:0] new_parent;
  logic    [LIST_MAX-1:0][ CANDS-1:0] new_take;
  metric_t [LIST_MAX-1:0]             new_metric;
  metric_t                            min_metric;

  ksc_core_select u_select (
      .clk           (clk),
      .rst_n         (rst_n),
      .list16        (ctl.list16),
      .start         (c1_fire),
      .live          (live_q),
      .metric        (metric_q),
      .penalty0      (pen0_q),
      .penalty1      (pen1_q),
      .scheduled     (sched_copy_q),
      .first_penalty1(first_pen1),
      .commit        (commit),
      .new_live      (new_live),
      .new_parent    (new_parent),
      .new_take      (new_take),
      .new_metric    (new_metric),
      .min_metric    (min_metric)
  );

  // ==========================================================================
  // Penalty add with rebasing (rate-0 and the SPC parity fix)
  // ==========================================================================

  // Rate-0 nodes and, at L = 16, the SPC parity fix add a registered sum per slot (sum_add). At
  // L = 8 the parity fix adds the statistics directly in the node's issue cycle (spc_now) through
  // a network of 8 slots, because a network of 16 slots after the penalty adder misses the clock.
  // Either way the rebased metrics are pairwise differences picked by pairwise compares, so no
  // subtraction follows the choice of the smallest sum.
  logic                   add_now;
  logic                   sum_add;
  logic                   spc_now;
  logic                   spc_start;
  logic                   spc_add_q;
  metric_t [LIST_MAX-1:0] add_metric;
  metric_t                add_min;
  metric_t [LIST_MAX-1:0] sum_metric;
  metric_t                sum_min;
  metric_t [LIST_MAX-1:0] spc_metric;
  metric_t                spc_min;

  assign spc_start = node.valid && (node.kind == NODE_SPC);
  assign spc_now   = spc_start && !ctl.list16;
  assign sum_add   = zero_add_q || spc_add_q;
  assign add_now   = sum_add || spc_now;

  // Sum network, 16 slots
  always_comb begin
    logic        [LIST_MAX-1:0][LIST_MAX-1:0]               sum_ge;
    logic signed [LIST_MAX-1:0][LIST_MAX-1:0][METRIC_W+1:0] sum_diff;
    metric_t     [LIST_MAX-1:0]                             sum_room;
    logic        [LIST_MAX-1:0]                             sum_full;
    logic        [LIST_MAX-1:0]                             sum_least;
    for (int l = 0; l < LIST_MAX; l++) begin
      for (int m = 0; m < LIST_MAX; m++) begin
        sum_diff[l][m] = (METRIC_W + 2)'(zero_total_q[l]) - (METRIC_W + 2)'(zero_total_q[m]);
      end
      sum_room[l] = metric_t'(METRIC_MAX) - zero_total_q[l][METRIC_W-1:0];
      sum_full[l] = zero_full_q[l];
    end
    sum_ge = '0;
    for (int l = 0; l < LIST_MAX; l++) begin
      for (int m = 0; m < l; m++) sum_ge[l][m] = prefix_ge(zero_order_q[l], zero_order_q[m]);
    end
    sum_min = '0;
    for (int l = 0; l < LIST_MAX; l++) begin
      sum_least[l] = live_q[l];
      for (int m = 0; m < LIST_MAX; m++) begin
        if ((m < l) && live_q[m] && (sum_ge[l][m] || sum_full[l])) sum_least[l] = 1'b0;
        if ((m > l) && live_q[m] && !sum_ge[m][l] && !sum_full[m]) sum_least[l] = 1'b0;
      end
      if (sum_least[l]) sum_min = sum_min | (sum_full[l] ? metric_t'(METRIC_MAX) : ~sum_room[l]);
    end
    for (int l = 0; l < LIST_MAX; l++) begin
      sum_metric[l] = '0;
      for (int m = 0; m < LIST_MAX; m++) begin
        if (sum_least[m] && !sum_full[m] && (m != l)) begin
          sum_metric[l] = sum_metric[l] | (sum_full[l] ? sum_room[m] : sum_diff[l][m][METRIC_W-1:0]);
        end
      end
      if (!live_q[l]) sum_metric[l] = '0;
    end
  end

  // SPC network, 8 slots. The sums are read through the headroom room_q to keep the fanout of
  // metric_q off the compares, and each path's headroom after its penalty is formed once (room +
  // 128 - penalty as room + ~penalty + 1, never negative), so that every compare and difference
  // of a pair takes two operands and a penalty drives a single adder with its carry in set.
  always_comb begin
    logic        [PASS_PATHS-1:0][PASS_PATHS-1:0]               spc_ge;
    logic signed [PASS_PATHS-1:0][PASS_PATHS-1:0][METRIC_W+1:0] spc_diff;
    metric_t     [PASS_PATHS-1:0]                               spc_room;
    logic        [PASS_PATHS-1:0]                               spc_full;
    logic        [PASS_PATHS-1:0]                               spc_least;
    logic        [PASS_PATHS-1:0][  METRIC_W:0]                 spc_left;
    for (int l = 0; l < PASS_PATHS; l++) begin
      llr_abs_t pen_gap;
      pen_gap     = ~path.parity_abs[l];
      spc_left[l] = prefix_add(room_q[l], metric_t'(pen_gap), 1'b1);
    end
    for (int l = 0; l < PASS_PATHS; l++) begin
      for (int m = 0; m < PASS_PATHS; m++) begin
        spc_diff[l][m] = (METRIC_W + 2)'(spc_left[m]) - (METRIC_W + 2)'(spc_left[l]);
      end
      spc_room[l] = spc_left[l][METRIC_W-1:0] - metric_t'(LLR_MAX + 1);
      spc_full[l] = spc_left[l] <= (METRIC_W + 1)'(LLR_MAX + 1);
    end
    spc_ge = '0;
    for (int l = 0; l < PASS_PATHS; l++) begin
      for (int m = 0; m < l; m++) spc_ge[l][m] = prefix_ge(spc_left[m], spc_left[l]);
    end
    spc_min = '0;
    for (int l = 0; l < PASS_PATHS; l++) begin
      spc_least[l] = live_q[l];
      for (int m = 0; m < PASS_PATHS; m++) begin
        if ((m < l) && live_q[m] && (spc_ge[l][m] || spc_full[l])) spc_least[l] = 1'b0;
        if ((m > l) && live_q[m] && !spc_ge[m][l] && !spc_full[m]) spc_least[l] = 1'b0;
      end
      if (spc_least[l]) spc_min = spc_min | (spc_full[l] ? metric_t'(METRIC_MAX) : ~spc_room[l]);
    end
    spc_metric = '0;
    for (int l = 0; l < PASS_PATHS; l++) begin
      for (int m = 0; m < PASS_PATHS; m++) begin
        if (spc_least[m] && !spc_full[m] && (m != l)) begin
          spc_metric[l] = spc_metric[l] | (spc_full[l] ? spc_room[m] : spc_diff[l][m][METRIC_W-1:0]);
        end
      end
      if (!live_q[l]) spc_metric[l] = '0;
    end
  end

  assign add_metric = sum_add ? sum_metric : spc_metric;
  assign add_min    = sum_add ? sum_min : spc_min;

  // Metric headroom. It has no reset, so that synthesis does not merge it with metric_q.
  always_ff @(posedge clk) begin
    if (ctl.init) begin
      room_q <= '1;
    end else if (commit) begin
      room_q <= ~new_metric;
    end else if (add_now) begin
      room_q <= ~add_metric;
    end
  end

  // Deferred offset update
  logic    offset_wait_q;
  metric_t offset_amount_q;

  // ==========================================================================
  // Sequencer and path registers
  // ==========================================================================

  // The selection takes one copy of c1_sched_q per path, cleared for a dead path, because one
  // register would drive nearly a hundred loads
  always_comb begin
    c1_sched_next = c1_sched_q;
    if (node.valid) begin
      c1_sched_next = (node.kind == NODE_REP) || ((node.kind == NODE_SPC) && !ctl.list16) ||
          ((node.kind == NODE_RATE1) && (node.stage >= N_LOG_W'(2)));
    end
    if (spc_add_q) c1_sched_next = 1'b1;
    if (c1_fire) c1_sched_next = 1'b0;
    if (commit && !c2_end_q) c1_sched_next = 1'b1;
    if (node.cut) c1_sched_next = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q        <= '0;
      metric_q      <= '0;
      offset_q      <= '0;
      kind_q        <= NODE_SPLIT;
      stage_q       <= '0;
      leaf_q        <= '0;
      split_q       <= '0;
      split_last_q  <= '0;
      c1_sched_q    <= 1'b0;
      sched_copy_q  <= '0;
      c2_split_q    <= '0;
      c2_next_q     <= NODE_POS_W'(1);
      c2_end_q      <= 1'b0;
      rank_q        <= 1'b0;
      zero_sum_q    <= 1'b0;
      zero_add_q    <= 1'b0;
      spc_add_q     <= 1'b0;
      offset_wait_q <= 1'b0;
    end else if (ctl.init) begin
      live_q        <= LIST_MAX'(1);
      metric_q      <= '0;
      offset_q      <= '0;
      c1_sched_q    <= 1'b0;
      sched_copy_q  <= '0;
      zero_sum_q    <= 1'b0;
      zero_add_q    <= 1'b0;
      spc_add_q     <= 1'b0;
      offset_wait_q <= 1'b0;
    end else begin
      zero_sum_q    <= 1'b0;
      zero_add_q    <= zero_sum_q;
      spc_add_q     <= spc_start && ctl.list16;
      offset_wait_q <= add_now;
      rank_q        <= c1_fire && ctl.list16;
      c1_sched_q    <= c1_sched_next;
      sched_copy_q  <= {LIST_MAX{c1_sched_next}} & path.live;

      if (node.valid) begin
        kind_q <= node.kind;
        stage_q <= node.stage;
        leaf_q <= node.leaf;
        split_last_q <= last_split(node.kind, node.stage, ctl.list16);
        split_q <= NODE_POS_W'(node.kind == NODE_SPC);
        zero_sum_q <= (node.kind == NODE_RATE0) || (node.kind == NODE_PC);
      end

      if (c1_fire) begin
        split_q    <= c1_split + NODE_POS_W'(1);
        c2_split_q <= c1_split;
        c2_next_q  <= c1_split + NODE_POS_W'(1);
        c2_end_q   <= c1_split == c1_last;
      end

      if (commit) begin
        live_q   <= new_live;
        metric_q <= new_metric;
        offset_q <= offset_add(offset_q, min_metric);
      end else if (add_now) begin
        metric_q <= add_metric;
      end
      if (offset_wait_q) offset_q <= offset_add(offset_q, offset_amount_q);
    end
  end

  always_ff @(posedge clk) begin
    if (add_now) offset_amount_q <= add_min;
  end

  // Parity-check register of every path, and the bit of a parity-check leaf
  logic [LIST_MAX-1:0][PC_REG_W-1:0] parity_reg;
  logic [LIST_MAX-1:0]               pc_bit;

  // Beat sums per slot. Lane l of a beat of pass p belongs to slot PASS_PATHS x p + l.
  logic    [LIST_MAX-1:0]            beat_own;
  logic    [LIST_MAX-1:0][ACC_W-1:0] neg_total;
  logic    [LIST_MAX-1:0]            neg_over;
  metric_t [LIST_MAX-1:0]            neg_pen;
  metric_t [LIST_MAX-1:0]            pos_pen;

  // Rate-0 and parity-check sums. A rate-0 node of stage 9 sums up to 65,024, but only a sum up
  // to METRIC_MAX reaches the metric, so the carry out of the accumulator is kept as a sticky
  // overflow bit that saturates the penalty. At L = 16 the node issues with pass B's last beat,
  // so pass A's slots take their sums from the registers.
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      logic [  ACC_W:0] total;
      logic [SUM_W-1:0] pos;
      beat_own[l] = path.alpha_valid && (path.alpha_pass == (l >= PASS_PATHS));
      total       = {1'b0, (path.alpha_first ? '0 : zero_acc_q[l])} +
          (ACC_W + 1)'(path.neg_sum[l%PASS_PATHS]);
      neg_over[l] = total[ACC_W] || (!path.alpha_first && zero_over_q[l]);
      pos         = path.pos_sum[l%PASS_PATHS];
      if (!beat_own[l]) begin
        total       = {1'b0, zero_acc_q[l]};
        neg_over[l] = zero_over_q[l];
        pos         = pos_q[l];
      end
      neg_total[l] = total[ACC_W-1:0];
      neg_pen[l]   = sat_metric({neg_over[l], neg_total[l]});
      pos_pen[l]   = sat_metric((ACC_W + 1)'(pos));
    end
  end

  // Sums of metric and penalty with their saturation flags. A sum equals METRIC_MAX exactly when
  // the two operands share no bit and cover every bit, so the flag needs no compare after the
  // adder and the rebasing reads it from a register.
  logic                            zero_load;
  logic [LIST_MAX-1:0][METRIC_W:0] zero_next;
  logic [LIST_MAX-1:0]             zero_next_full;

  assign zero_load = zero_sum_q || (spc_start && ctl.list16);

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      metric_t parity_pen;
      parity_pen = metric_t'(path.parity_abs[l]);
      if (zero_sum_q) begin
        zero_next[l]      = {1'b0, metric_q[l]} + {1'b0, zero_pen_q[l]};
        zero_next_full[l] = zero_next[l][METRIC_W] || (&(metric_q[l] ^ zero_pen_q[l]));
      end else begin
        zero_next[l]      = {1'b0, metric_q[l]} + {1'b0, parity_pen};
        zero_next_full[l] = zero_next[l][METRIC_W] || (&(metric_q[l] ^ parity_pen));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LIST_MAX; l++) begin
      if (beat_own[l]) begin
        zero_acc_q[l]  <= neg_total[l];
        zero_over_q[l] <= neg_over[l];
        pos_q[l]       <= path.pos_sum[l%PASS_PATHS];
      end
      if (node.valid) begin
        zero_pen_q[l] <= ((node.kind == NODE_PC) && pc_bit[l]) ? pos_pen[l] : neg_pen[l];
      end
      if (zero_load) begin
        zero_total_q[l] <= zero_next[l];
        zero_full_q[l]  <= zero_next_full[l];
      end
    end
  end

  // Compare copy of the sums. It is reset, unlike zero_total_q, so that synthesis keeps it apart
  // and the pairwise compares do not load the registers of the differences.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_order_q <= '0;
    end else if (zero_load) begin
      zero_order_q <= zero_next;
    end
  end

  // Copy stage A registers
  logic                            a_valid_q;
  logic [LIST_MAX-1:0][PATH_W-1:0] a_parent_q;
  logic [LIST_MAX-1:0]             a_live_q;
  logic                            a_end_q;

  // Node context. The next split reads it in the cycle after the commit, so it commits with the
  // metrics.
  always_ff @(posedge clk) begin
    if (ctl.init) begin
      pen0_q <= '0;
    end else if (node.valid) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        order_q[l]     <= path.order[l];
        order_abs_q[l] <= path.order_abs[l];
        origin_q[l]    <= PATH_W'(l);
        word_q[l]      <= path.hard[l];
        flip0_q[l]     <= 1'b0;
        pen0_q[l]      <= '0;
        pen1_q[l]      <= metric_t'(path.least_abs[l]);
        case (node.kind)
          NODE_REP: begin
            pen0_q[l] <= neg_pen[l];
            pen1_q[l] <= pos_pen[l];
          end
          NODE_SPC: begin
            flip0_q[l] <= path.parity[l];
            pen1_q[l] <= path.parity[l] ?
                metric_t'(path.order_abs[l][1]) - metric_t'(path.least_abs[l]) :
                metric_t'(path.order_abs[l][1]) + metric_t'(path.least_abs[l]);
            if (path.parity[l]) word_q[l][path.order[l][0]] <= !path.hard[l][path.order[l][0]];
          end
          NODE_PC: word_q[l] <= NODE_BITS'(pc_bit[l]);
          default: ;
        endcase
      end
    end else if (commit) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        logic    [NODE_BITS-1:0] word;
        logic                    flip0;
        metric_t                 pen1;
        logic    [   PATH_W-1:0] origin;
        word   = '0;
        flip0  = 1'b0;
        pen1   = '0;
        origin = '0;
        for (int c = 0; c < CANDS; c++) begin
          if (new_take[t][c]) begin
            word   = word | cand_word[c];
            flip0  = flip0 | cand_flip0[c];
            pen1   = pen1 | cand_pen1[c];
            origin = origin | cand_origin[c];
          end
        end
        word_q[t]   <= word;
        flip0_q[t]  <= flip0;
        pen0_q[t]   <= '0;
        pen1_q[t]   <= pen1;
        origin_q[t] <= origin;
      end
    end
  end

  // ==========================================================================
  // Copy stage A: partial sums and decided bits
  // ==========================================================================

  // A parity-check leaf makes no split, so it passes stage A as a copy of every slot onto itself
  // to put its bit into the partial sums and the parity-check register
  logic pc_start;

  assign pc_start = node.valid && (node.kind == NODE_PC);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid_q  <= 1'b0;
      a_parent_q <= '0;
      a_live_q   <= '0;
      a_end_q    <= 1'b0;
    end else begin
      a_valid_q <= commit || pc_start;
      a_end_q   <= c2_end_q || pc_start;
      if (pc_start) begin
        for (int l = 0; l < LIST_MAX; l++) a_parent_q[l] <= PATH_W'(l);
        a_live_q <= live_q;
      end else begin
        a_parent_q <= new_parent;
        a_live_q   <= new_live;
      end
    end
  end

  logic [    LIST_MAX-1:0][NODE_WORD-1:0] end_word;
  logic [    LIST_MAX-1:0][NODE_BITS-1:0] end_bits;
  logic [NODE_COUNT_W-1:0]                end_count;
  logic [   NODE_BITS-1:0]                word_mask;

  always_comb begin
    for (int i = 0; i < NODE_BITS; i++) word_mask[i] = i < (1 << stage_q);
    end_count = '0;
    case (kind_q)
      NODE_RATE1: end_count = NODE_COUNT_W'(1 << stage_q);
      NODE_SPC:   end_count = NODE_COUNT_W'((1 << stage_q) - 1);
      NODE_REP:   end_count = NODE_COUNT_W'(1);
      default:    end_count = '0;
    endcase
    for (int l = 0; l < LIST_MAX; l++) begin
      end_word[l] = (kind_q == NODE_REP) ? {NODE_WORD{word_q[l][0]}} : NODE_WORD'(word_q[l]);
      end_bits[l] = polar8(word_q[l] & word_mask);
      if (kind_q == NODE_SPC) end_bits[l] = end_bits[l] >> 1;
      if (kind_q == NODE_REP) end_bits[l] = NODE_BITS'(word_q[l][0]);
    end
  end

  ksc_core_psum u_psum (
      .clk        (clk),
      .copy_valid (a_valid_q),
      .copy_parent(a_parent_q),
      .node_end   (a_end_q),
      .node_stage (stage_q),
      .node_leaf  (leaf_q),
      .node_word  (end_word),
      .clear      (path.pe_valid && !path.pe_gstep),
      .clear_stage(path.pe_stage),
      .clear_pass (path.pe_pass),
      .read_valid (path.step_valid),
      .read_stage (path.step_stage),
      .read_beat  (path.step_beat),
      .read_pass  (path.step_pass),
      .beta       (path.beta)
  );

  // ==========================================================================
  // Copy stage B: decided information bits
  // ==========================================================================

  logic                                   b_valid_q;
  logic [    LIST_MAX-1:0][   PATH_W-1:0] b_parent_q;
  logic [    LIST_MAX-1:0]                b_live_q;
  logic                                   b_end_q;
  logic [NODE_COUNT_W-1:0]                b_count_q;
  logic [    LIST_MAX-1:0][NODE_BITS-1:0] b_bits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q  <= 1'b0;
      b_parent_q <= '0;
      b_live_q   <= '0;
      b_end_q    <= 1'b0;
      b_count_q  <= '0;
      b_bits_q   <= '0;
    end else begin
      b_valid_q  <= a_valid_q;
      b_parent_q <= a_parent_q;
      b_live_q   <= a_live_q;
      b_end_q    <= a_end_q;
      b_count_q  <= a_end_q ? end_count : '0;
      b_bits_q   <= end_bits;
    end
  end

  assign bits.valid    = b_valid_q;
  assign bits.parent   = b_parent_q;
  assign bits.live     = b_live_q;
  assign bits.node_end = b_end_q;
  assign bits.count    = b_count_q;
  assign bits.dbits    = b_bits_q;
  assign bits.metric   = metric_q;
  assign bits.offset   = offset_q;

  // Payload bits
  logic [NODE_BITS-1:0][A_MAX-1:0] pay_hit;
  logic [ LIST_MAX-1:0][A_MAX-1:0] payload_q;

  always_comb begin
    for (int e = 0; e < NODE_BITS; e++) begin
      pay_hit[e] = '0;
      if (b_end_q && (e < int'(b_count_q)) && !info.entry[e].is_crc) begin
        for (int i = 0; i < A_MAX; i++) begin
          pay_hit[e][i] = info.entry[e].index == K_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl.init) begin
      payload_q <= '0;
    end else if (b_valid_q) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        logic [A_MAX-1:0] next;
        next = payload_q[b_parent_q[t]];
        for (int e = 0; e < NODE_BITS; e++) begin
          for (int i = 0; i < A_MAX; i++) begin
            if (pay_hit[e][i]) next[i] = b_bits_q[t][e];
          end
        end
        payload_q[t] <= next;
      end
    end
  end

  assign final_res.payload = payload_q;

  // ==========================================================================
  // Parity-check registers and UCI decided bits
  // ==========================================================================

  logic [K_W-1:0] k0_q;

  always_ff @(posedge clk) begin
    if (node.valid) k0_q <= node.k0;
  end

  // The leaf's bit is y0 after its rotation
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) pc_bit[l] = parity_reg[l][1];
  end

  ksc_core_uci_path u_uci_path (
      .clk         (clk),
      .init        (ctl.init),
      .uci         (ctl.uci),
      .rotate      (node.valid && (node.kind == NODE_RATE0)),
      .rotate_stage(node.stage[1:0]),
      .copy_valid  (a_valid_q),
      .copy_parent (a_parent_q),
      .node_end    (a_end_q),
      .node_kind   (kind_q),
      .node_stage  (stage_q),
      .node_word   (word_q),
      .bits_valid  (b_valid_q),
      .bits_parent (b_parent_q),
      .bits_count  (b_count_q),
      .bits        (b_bits_q),
      .bits_k0     (k0_q),
      .parity      (parity_reg),
      .decided     (final_res.uci_bits)
  );

  // ==========================================================================
  // Node boundary
  // ==========================================================================

  // After a rebasing the offset is updated one cycle late, so best adds the pending amount
  logic done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= zero_add_q || (commit && c2_end_q);
    end
  end

  assign node.done = done_q;
  assign node.best = offset_wait_q ? offset_add(offset_q, offset_amount_q) : offset_q;

  // ==========================================================================
  // Pointer copies and status
  // ==========================================================================

  assign path.copy_valid = commit;
  assign path.copy_parent = new_parent;

  // The pointer copy reads the parent as one bit per slot, which saves the parent's encoder and
  // decoder on the path from the slot assignment to the pointer rows
  always_comb begin
    for (int t = 0; t < LIST_MAX; t++) begin
      for (int l = 0; l < LIST_MAX; l++) path.copy_from[t][l] = new_take[t][2*l] || new_take[t][2*l+1];
    end
  end
  assign path.live = commit ? new_live : live_q;

  // A pending offset update does not hold off idle, because the survivor choice reads the offset
  // a cycle later at the earliest
  assign node.idle = !node.valid && !c1_sched_q && !rank_q && !commit && !zero_sum_q && !zero_add_q && !spc_add_q && !a_valid_q &&
      !b_valid_q;

endmodule
