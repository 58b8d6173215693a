// ----------------------------------------------------------------------------
// ksc_core_path_chk.sv : list selection, metric and sequencing checks
// ----------------------------------------------------------------------------

module ksc_core_path_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    init,
    input logic                                    node_valid,
    input logic                                    c1_fire,
    input logic                                    c1_sched,
    input logic                                    commit,
    input logic                                    add_now,
    input logic                                    offset_wait,
    input logic                                    done,
    input logic                                    stage_a,
    input logic        [LIST_SIZE-1:0]             live,
    input metric_t     [LIST_SIZE-1:0]             metric,
    input metric_t     [LIST_SIZE-1:0]             room,
    input metric_t     [LIST_SIZE-1:0]             penalty0,
    input metric_t     [LIST_SIZE-1:0]             penalty1,
    input logic        [LIST_SIZE-1:0]             new_live,
    input logic        [LIST_SIZE-1:0][PATH_W-1:0] new_parent,
    input logic        [LIST_SIZE-1:0][ CANDS-1:0] new_take,
    input metric_abs_t                             offset
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Metric headroom
  // ==========================================================================

  // The headroom register has no reset, so it is compared only once a decode has loaded it
  logic loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (init) loaded_q <= 1'b1;
  end

  for (genvar l = 0; l < LIST_SIZE; l++) begin : g_room
    a_room_complement :
    assert property (loaded_q |-> (room[l] == metric_t'(METRIC_MAX) - metric[l]));
  end

  // ==========================================================================
  // Distinct survivors
  // ==========================================================================

  // Two live slots never come from the same candidate, so their histories differ
  logic distinct;

  always_comb begin
    distinct = 1'b1;
    for (int t = 0; t < LIST_SIZE; t++) begin
      for (int u = t + 1; u < LIST_SIZE; u++) begin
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
    for (int t = 0; t < LIST_SIZE; t++) begin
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
    for (int t = 0; t < LIST_SIZE; t++) begin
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
  ) * 2 > LIST_SIZE) ? LIST_SIZE : $countones(
      live
  ) * 2));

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
      int rank;
      rank = 0;
      for (int c = 0; c < CANDS; c++) begin
        if (live[c/2] && (c != d) && ((expect_cand[c] < expect_cand[d]) ||
                                      ((expect_cand[c] == expect_cand[d]) && (c < d)))) begin
          rank++;
        end
      end
      expect_survive[d] = live[d/2] && (rank < LIST_SIZE);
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

  logic    [    CANDS-1:0] taken;
  metric_t [LIST_SIZE-1:0] expect_metric;

  always_comb begin
    taken = '0;
    for (int t = 0; t < LIST_SIZE; t++) begin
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

  // ==========================================================================
  // Metrics
  // ==========================================================================

  // A sum below its addend would mean a wrapped metric
  logic no_wrap;

  always_comb begin
    no_wrap = 1'b1;
    for (int l = 0; l < LIST_SIZE; l++) begin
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
    for (int l = 0; l < LIST_SIZE; l++) begin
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
  assert property (node_valid |-> !c1_sched && !commit && !stage_a);

  a_split_pace :
  assert property (c1_fire |-> !commit);

  a_add_alone :
  assert property (add_now |-> !commit && !c1_fire);

  // The orders are copied in the cycle after a commit, which never holds another commit
  a_copy_alone :
  assert property (stage_a |-> !commit);

  // The deferred offset add of a penalty never meets a commit, which updates the offset too
  a_offset_alone :
  assert property (offset_wait |-> !commit);

  a_done_pulse :
  assert property (done |=> !done);

endmodule
