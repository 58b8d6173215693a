// ----------------------------------------------------------------------------
// tb_ksc_core_select.sv : path selection against the reference model
// ----------------------------------------------------------------------------

module tb_ksc_core_select;
  import ksc_pkg::*;
  import ksc_core_pkg::*;
  import ksc_model_pkg::*;
  import ksc_unit_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CASES = 10000;
  localparam longint WATCHDOG_CYCLES = 100_000;
  localparam int STYLES = 6;

  // Each of these kinds of case must occur at least this often in a run
  localparam int MIN_SHARE = 50;

  typedef enum int {
    STYLE_UNIFORM,
    STYLE_SMALL,
    STYLE_NEAR_FULL,
    STYLE_REBASED,
    STYLE_BOUNDARY,
    STYLE_EQUAL
  } style_e;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                                clk;
  logic                                rst_n;
  logic                                start;
  logic    [LIST_SIZE-1:0]             live;
  metric_t [LIST_SIZE-1:0]             metric;
  metric_t [LIST_SIZE-1:0]             penalty0;
  metric_t [LIST_SIZE-1:0]             penalty1;
  logic    [LIST_SIZE-1:0]             scheduled;
  metric_t [LIST_SIZE-1:0]             first_penalty1;
  logic                                commit;
  logic    [LIST_SIZE-1:0]             new_live;
  logic    [LIST_SIZE-1:0][PATH_W-1:0] new_parent;
  logic    [LIST_SIZE-1:0][ CANDS-1:0] new_take;
  metric_t [LIST_SIZE-1:0]             new_metric;
  metric_t                             min_metric;

  longint                              cycle;

  ksc_unit_clock #(
      .MAX_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  ksc_core_select u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .live          (live),
      .metric        (metric),
      .penalty0      (penalty0),
      .penalty1      (penalty1),
      .scheduled     (scheduled),
      .first_penalty1(first_penalty1),
      .commit        (commit),
      .new_live      (new_live),
      .new_parent    (new_parent),
      .new_take      (new_take),
      .new_metric    (new_metric),
      .min_metric    (min_metric)
  );

  ksc_unit_report report = new("tb_ksc_core_select");
  ksc_model_scl   model = new();

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic metric_t clip(input int value);
    if (value < 0) return '0;
    if (value > METRIC_MAX) return metric_t'(METRIC_MAX);
    return metric_t'(value);
  endfunction

  // Penalty for parent metric m in a style. The boundary style lands the sum within two of the
  // saturation value, where a plain wide compare and the saturating rule part.
  function automatic metric_t draw_penalty(input style_e style, input metric_t m);
    case (style)
      STYLE_SMALL:     return metric_t'(pick(0, 7));
      STYLE_NEAR_FULL: return metric_t'(pick(0, 200));
      STYLE_REBASED:   return metric_t'(pick(0, (1 << ABS_W) - 1));
      STYLE_BOUNDARY:  return clip(METRIC_MAX - int'(m) + pick(-2, 2));
      STYLE_EQUAL:     return '0;
      default:         return metric_t'(pick(0, METRIC_MAX));
    endcase
  endfunction

  task automatic draw_case(input style_e style);
    int floor_metric;
    int shape;
    shape = int'($urandom_range(7));
    case (shape)
      0, 1:    live = '1;
      2:       live = LIST_SIZE'(1) << $urandom_range(LIST_SIZE - 1);
      default: live = LIST_SIZE'($urandom);
    endcase
    if (live == '0) live = LIST_SIZE'(1);
    floor_metric = METRIC_MAX;
    for (int l = 0; l < LIST_SIZE; l++) begin
      case (style)
        STYLE_SMALL:     metric[l] = metric_t'(pick(0, 7));
        STYLE_NEAR_FULL: metric[l] = metric_t'(pick(1900, METRIC_MAX));
        STYLE_REBASED:   metric[l] = metric_t'(pick(0, 300));
        STYLE_EQUAL:     metric[l] = metric_t'(pick(0, 3) == 0 ? METRIC_MAX : 100);
        default:         metric[l] = metric_t'(pick(0, METRIC_MAX));
      endcase
      if (live[l] && (int'(metric[l]) < floor_metric)) floor_metric = int'(metric[l]);
    end
    if (style == STYLE_EQUAL) metric = {LIST_SIZE{metric[0]}};
    // The path manager holds rebased metrics, with the best live path at zero
    if (style == STYLE_REBASED) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        if (live[l]) metric[l] = metric[l] - metric_t'(floor_metric);
      end
    end
    for (int l = 0; l < LIST_SIZE; l++) begin
      penalty0[l]       = draw_penalty(style, metric[l]);
      penalty1[l]       = draw_penalty(style, metric[l]);
      first_penalty1[l] = draw_penalty(style, metric[l]);
      scheduled[l]      = 1'($urandom_range(1));
      if (style == STYLE_REBASED) begin
        penalty0[l]       = '0;
        first_penalty1[l] = metric_t'(pick(0, (1 << ABS_W) - 1));
      end
    end
  endtask

  // Values a correct selection must not look at in its second cycle
  task automatic scramble_inputs();
    live      = LIST_SIZE'($urandom);
    scheduled = LIST_SIZE'($urandom);
    for (int l = 0; l < LIST_SIZE; l++) begin
      metric[l]         = metric_t'($urandom);
      penalty0[l]       = metric_t'($urandom);
      penalty1[l]       = metric_t'($urandom);
      first_penalty1[l] = metric_t'($urandom);
    end
  endtask

  // ==========================================================================
  // Expected selection from the model
  // ==========================================================================

  bit      expect_live    [LIST_SIZE];
  int      expect_parent  [LIST_SIZE];
  bit      expect_flip    [LIST_SIZE];
  metric_t expect_metric  [LIST_SIZE];
  metric_t expect_min;
  bit      case_tie;
  bit      case_saturated;
  bit      case_boundary;

  function automatic void predict();
    real penalty[LIST_SIZE][2];
    foreach (model.live[l]) begin
      model.live[l]   = live[l];
      model.metric[l] = real'(metric[l]);
      penalty[l][0]   = real'(penalty0[l]);
      penalty[l][1]   = real'(scheduled[l] ? penalty1[l] : first_penalty1[l]);
    end
    model.offset      = 0.0;
    model.metric_ties = 0;
    model.sat_hits    = 0;
    model.split(penalty, expect_parent, expect_flip);
    foreach (model.live[l]) begin
      expect_live[l]   = model.live[l];
      expect_metric[l] = metric_t'(int'(model.metric[l]));
    end
    expect_min     = metric_t'(int'(model.offset));
    case_tie       = model.metric_ties > 0;
    case_saturated = model.sat_hits > 0;
    case_boundary  = 1'b0;
    foreach (model.live[l]) begin
      for (int b = 0; b < 2; b++) begin
        int sum;
        sum = int'(metric[l]) + int'(penalty[l][b]);
        if (live[l] && (sum >= METRIC_MAX - 1) && (sum <= METRIC_MAX + 1)) case_boundary = 1'b1;
      end
    end
  endfunction

  function automatic void check_outputs(input int index);
    string context_text;
    context_text = $sformatf("case %0d", index);
    report.check(commit === 1'b1, {context_text, ": no commit after start"}, cycle);
    report.check_eq(64'(min_metric), 64'(expect_min), {context_text, ": min_metric"}, cycle);
    for (int t = 0; t < LIST_SIZE; t++) begin
      string             slot_text;
      logic  [CANDS-1:0] take;
      slot_text = $sformatf("%s slot %0d", context_text, t);
      report.check_eq(64'(new_live[t]), 64'(expect_live[t]), {slot_text, ": new_live"}, cycle);
      if (expect_live[t]) begin
        report.check_eq(64'(new_parent[t]), 64'(expect_parent[t]), {slot_text, ": new_parent"},
                        cycle);
        take = CANDS'(1) << (2 * expect_parent[t] + int'(expect_flip[t]));
        report.check_eq(64'(new_take[t]), 64'(take), {slot_text, ": new_take"}, cycle);
        report.check_eq(64'(new_metric[t]), 64'(expect_metric[t]), {slot_text, ": new_metric"},
                        cycle);
      end else begin
        report.check_eq(64'(new_take[t]), 64'(0), {slot_text, ": new_take of an empty slot"},
                        cycle);
      end
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int cases;
  int ties;
  int saturated;
  int boundaries;
  int full_lists;
  int single_paths;
  int first_splits;
  int back_to_back;

  initial begin
    int reset_case;
    int idle;
    bit pending;
    if (!$value$plusargs("cases=%d", cases)) cases = CASES;
    rst_n = 1'b0;
    start = 1'b0;
    scramble_inputs();
    repeat (3) tick();
    rst_n = 1'b1;
    report.check(!$isunknown({commit, new_live, new_take}) && (commit == 1'b0) && (new_live == '0),
                 "selection outputs after reset", cycle);

    reset_case = cases / 2;
    pending    = 1'b0;
    for (int index = 0; index < cases; index++) begin
      style_e style;
      style = style_e'(index % STYLES);
      draw_case(style);
      predict();
      if (case_tie) ties++;
      if (case_saturated) saturated++;
      if (case_boundary) boundaries++;
      if (live == '1) full_lists++;
      if ($countones(live) == 1) single_paths++;
      if ((scheduled & live) != live) first_splits++;
      if (pending) back_to_back++;

      start = 1'b1;
      tick();
      start = 1'b0;
      check_outputs(index);
      pending = $urandom_range(3) == 0;
      if (!pending) begin
        scramble_inputs();
        idle = 1 + int'($urandom_range(2));
        repeat (idle) begin
          tick();
          report.check(commit === 1'b0, $sformatf("case %0d: commit without start", index), cycle);
        end
      end

      // A reset between two selections leaves no commit behind
      if (index == reset_case) begin
        start = 1'b1;
        rst_n = 1'b0;
        tick();
        start = 1'b0;
        rst_n = 1'b1;
        report.check((commit === 1'b0) && (new_live === '0),
                     "selection outputs after a start in reset", cycle);
        pending = 1'b0;
      end
    end

    $display("cases %0d: ties %0d, saturated %0d, at the saturation boundary %0d", cases, ties,
             saturated, boundaries);
    $display("eight live paths %0d, one live path %0d, first splits %0d, back to back %0d",
             full_lists, single_paths, first_splits, back_to_back);
    report.check(ties >= cases / MIN_SHARE, "too few ties", cycle);
    report.check(saturated >= cases / MIN_SHARE, "too few saturated candidates", cycle);
    report.check(boundaries >= cases / MIN_SHARE, "too few sums at the saturation boundary", cycle);
    report.check(full_lists >= cases / MIN_SHARE, "too few cases with eight live paths", cycle);
    report.check(single_paths >= cases / MIN_SHARE, "too few cases with one live path", cycle);
    report.check(first_splits >= cases / MIN_SHARE, "too few first splits", cycle);
    report.check(back_to_back >= cases / MIN_SHARE, "too few back-to-back starts", cycle);
    report.finish();
  end

endmodule
