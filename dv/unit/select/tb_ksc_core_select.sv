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
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int STYLES = 7;
  localparam int SIZES = 2;

  // Each corner must occur in at least this share of the cases of its list size
  localparam int MIN_SHARE = 50;

  typedef enum int {
    STYLE_UNIFORM,
    STYLE_SMALL,
    STYLE_NEAR_FULL,
    STYLE_REBASED,
    STYLE_BOUNDARY,
    STYLE_EQUAL,
    STYLE_CLUSTER
  } style_e;

  typedef enum int {
    CORNER_TIE,
    CORNER_TIE_CUT,
    CORNER_TIE_BELOW_CUT,
    CORNER_SATURATED,
    CORNER_BOUNDARY,
    CORNER_ALL_EQUAL,
    CORNER_FULL_LIST,
    CORNER_SINGLE_PATH,
    CORNER_FIRST_SPLIT,
    CORNER_BACK_TO_BACK,
    CORNER_SIZE_CHANGE,
    CORNERS
  } corner_e;

  localparam string CORNER_NAMES[CORNERS] = '{
      "ties",
      "ties across the survivor cut",
      "ties one rank below the cut",
      "saturated candidates",
      "sums at the saturation boundary",
      "every candidate equal",
      "every slot live",
      "one live path",
      "first splits",
      "back-to-back starts",
      "starts that change the list size"
  };

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                               clk;
  logic                               rst_n;
  logic                               list16;
  logic                               start;
  logic    [LIST_MAX-1:0]             live;
  metric_t [LIST_MAX-1:0]             metric;
  metric_t [LIST_MAX-1:0]             penalty0;
  metric_t [LIST_MAX-1:0]             penalty1;
  logic    [LIST_MAX-1:0]             scheduled;
  metric_t [LIST_MAX-1:0]             first_penalty1;
  logic                               commit;
  logic    [LIST_MAX-1:0]             new_live;
  logic    [LIST_MAX-1:0][PATH_W-1:0] new_parent;
  logic    [LIST_MAX-1:0][ CANDS-1:0] new_take;
  metric_t [LIST_MAX-1:0]             new_metric;
  metric_t                            min_metric;

  longint                             cycle;

  ksc_unit_clock #(
      .MAX_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  ksc_core_select u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .list16        (list16),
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
      STYLE_CLUSTER:   return metric_t'(pick(0, 2));
      default:         return metric_t'(pick(0, METRIC_MAX));
    endcase
  endfunction

  // Slots 8-15 are never live at L = 8, but they carry values that the selection must ignore
  task automatic draw_case(input style_e style, input bit size16);
    int                  floor_metric;
    int                  shape;
    int                  slots;
    logic [LIST_MAX-1:0] usable;
    slots  = size16 ? LIST_MAX : PASS_PATHS;
    usable = size16 ? '1 : LIST_MAX'((1 << PASS_PATHS) - 1);
    shape  = int'($urandom_range(7));
    case (shape)
      0, 1:    live = usable;
      2:       live = LIST_MAX'(1) << $urandom_range(slots - 1);
      3:       live = ~(LIST_MAX'(1) << $urandom_range(slots - 1)) & usable;
      default: live = LIST_MAX'($urandom) & usable;
    endcase
    if (live == '0) live = LIST_MAX'(1);
    floor_metric = METRIC_MAX;
    for (int l = 0; l < LIST_MAX; l++) begin
      case (style)
        STYLE_SMALL:     metric[l] = metric_t'(pick(0, 7));
        STYLE_NEAR_FULL: metric[l] = metric_t'(pick(1900, METRIC_MAX));
        STYLE_REBASED:   metric[l] = metric_t'(pick(0, 300));
        STYLE_EQUAL:     metric[l] = metric_t'(pick(0, 3) == 0 ? METRIC_MAX : 100);
        STYLE_CLUSTER:   metric[l] = metric_t'(pick(0, 3));
        default:         metric[l] = metric_t'(pick(0, METRIC_MAX));
      endcase
      if (live[l] && (int'(metric[l]) < floor_metric)) floor_metric = int'(metric[l]);
    end
    if (style == STYLE_EQUAL) metric = {LIST_MAX{metric[0]}};
    // The path manager holds rebased metrics, with the best live path at zero
    if (style == STYLE_REBASED) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        if (live[l]) metric[l] = metric[l] - metric_t'(floor_metric);
      end
    end
    for (int l = 0; l < LIST_MAX; l++) begin
      penalty0[l]       = draw_penalty(style, metric[l]);
      penalty1[l]       = draw_penalty(style, metric[l]);
      first_penalty1[l] = draw_penalty(style, metric[l]);
      scheduled[l]      = 1'($urandom_range(1));
      if (style == STYLE_REBASED) begin
        penalty0[l]       = '0;
        first_penalty1[l] = metric_t'(pick(0, (1 << ABS_W) - 1));
      end
    end
    if (!size16) begin
      for (int l = PASS_PATHS; l < LIST_MAX; l++) begin
        metric[l]   = metric_t'($urandom);
        penalty0[l] = metric_t'($urandom);
        penalty1[l] = metric_t'($urandom);
      end
    end
  endtask

  // Values a correct selection must not look at after its start
  task automatic scramble_inputs();
    live      = LIST_MAX'($urandom);
    scheduled = LIST_MAX'($urandom);
    list16    = 1'($urandom);
    for (int l = 0; l < LIST_MAX; l++) begin
      metric[l]         = metric_t'($urandom);
      penalty0[l]       = metric_t'($urandom);
      penalty1[l]       = metric_t'($urandom);
      first_penalty1[l] = metric_t'($urandom);
    end
  endtask

  // ==========================================================================
  // Expected selection from the model
  // ==========================================================================

  bit      expect_live  [LIST_MAX];
  int      expect_parent[LIST_MAX];
  bit      expect_flip  [LIST_MAX];
  metric_t expect_metric[LIST_MAX];
  metric_t expect_min;
  bit      hit          [ CORNERS];

  function automatic void predict(input bit size16);
    real penalty[LIST_MAX][2];
    model.list_size = size16 ? LIST_MAX : PASS_PATHS;
    foreach (model.live[l]) begin
      model.live[l]   = live[l];
      model.metric[l] = real'(metric[l]);
      penalty[l][0]   = real'(penalty0[l]);
      penalty[l][1]   = real'(scheduled[l] ? penalty1[l] : first_penalty1[l]);
    end
    model.offset = 0.0;
    model.split(penalty, expect_parent, expect_flip);
    foreach (model.live[l]) begin
      expect_live[l]   = model.live[l];
      expect_metric[l] = metric_t'(int'(model.metric[l]));
    end
    expect_min = metric_t'(int'(model.offset));
  endfunction

  // Corners are measured on the stimulus, apart from the model
  function automatic void classify(input bit size16);
    int sums[$];
    int cut;
    cut = size16 ? LIST_MAX : PASS_PATHS;
    hit = '{default: 1'b0};
    for (int l = 0; l < LIST_MAX; l++) begin
      if (!live[l]) continue;
      for (int b = 0; b < 2; b++) begin
        metric_t penalty;
        int      sum;
        if (b == 0) penalty = penalty0[l];
        else penalty = scheduled[l] ? penalty1[l] : first_penalty1[l];
        sum = int'(metric[l]) + int'(penalty);
        if (sum > METRIC_MAX) hit[CORNER_SATURATED] = 1'b1;
        if ((sum >= METRIC_MAX - 1) && (sum <= METRIC_MAX + 1)) hit[CORNER_BOUNDARY] = 1'b1;
        sums.push_back((sum > METRIC_MAX) ? METRIC_MAX : sum);
      end
    end
    sums.sort();
    for (int i = 1; i < sums.size(); i++) if (sums[i] == sums[i-1]) hit[CORNER_TIE] = 1'b1;
    if (sums.size() > cut) hit[CORNER_TIE_CUT] = sums[cut-1] == sums[cut];
    if (sums.size() > cut + 1) hit[CORNER_TIE_BELOW_CUT] = sums[cut] == sums[cut+1];
    hit[CORNER_ALL_EQUAL]   = (sums.size() == 2 * cut) && (sums[0] == sums[2*cut-1]);
    hit[CORNER_FULL_LIST]   = $countones(live) == cut;
    hit[CORNER_SINGLE_PATH] = $countones(live) == 1;
    hit[CORNER_FIRST_SPLIT] = (scheduled & live) != live;
  endfunction

  function automatic void check_outputs(input int index, input bit size16);
    string context_text;
    context_text = $sformatf("case %0d (L = %0d)", index, size16 ? LIST_MAX : PASS_PATHS);
    report.check(commit === 1'b1, {context_text, ": no commit"}, cycle);
    report.check_eq(64'(min_metric), 64'(expect_min), {context_text, ": min_metric"}, cycle);
    for (int t = 0; t < LIST_MAX; t++) begin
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
  int size_cases  [SIZES];
  int corner_count[SIZES] [CORNERS];

  // Start in this cycle, then idle until the commit cycle, in which the outputs are checked. At
  // L = 16 the two cycles in between carry fresh values on every input.
  task automatic run_case(input int index, input bit size16);
    start  = 1'b1;
    list16 = size16;
    tick();
    start = 1'b0;
    scramble_inputs();
    if (size16) begin
      report.check(commit === 1'b0, $sformatf(
                   "case %0d: commit one cycle after an L = 16 start", index), cycle);
      tick();
      scramble_inputs();
    end
    check_outputs(index, size16);
  endtask

  // A reset in the middle of an L = 16 selection leaves no commit behind
  task automatic reset_in_flight(input int index);
    draw_case(STYLE_UNIFORM, 1'b1);
    start  = 1'b1;
    list16 = 1'b1;
    tick();
    start = 1'b0;
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    repeat (3) begin
      report.check((commit === 1'b0) && (new_live === '0), $sformatf(
                   "case %0d: selection outputs after a reset in flight", index), cycle);
      tick();
    end
  endtask

  initial begin
    int reset_case;
    int flight_case;
    int idle;
    bit pending;
    bit last_size16;
    if (!$value$plusargs("cases=%d", cases)) cases = CASES;
    rst_n  = 1'b0;
    start  = 1'b0;
    list16 = 1'b0;
    scramble_inputs();
    repeat (3) tick();
    rst_n = 1'b1;
    report.check(!$isunknown({commit, new_live, new_take}) && (commit == 1'b0) && (new_live == '0),
                 "selection outputs after reset", cycle);

    reset_case  = cases / 2;
    flight_case = cases / 3;
    pending     = 1'b0;
    last_size16 = 1'b0;
    for (int index = 0; index < cases; index++) begin
      style_e style;
      bit     size16;
      style  = style_e'(index % STYLES);
      size16 = 1'($urandom);
      draw_case(style, size16);
      predict(size16);
      classify(size16);
      hit[CORNER_BACK_TO_BACK] = pending;
      hit[CORNER_SIZE_CHANGE]  = pending && (size16 != last_size16);
      size_cases[size16]++;
      for (int k = 0; k < CORNERS; k++) if (hit[k]) corner_count[size16][k]++;

      run_case(index, size16);
      last_size16 = size16;

      // The next start may come in the commit cycle
      pending = $urandom_range(2) == 0;
      if (!pending) begin
        idle = 1 + int'($urandom_range(2));
        repeat (idle) begin
          tick();
          report.check(commit === 1'b0, $sformatf("case %0d: commit without start", index), cycle);
          scramble_inputs();
        end
      end

      // A start in reset leaves no commit behind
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

      if (index == flight_case) begin
        if (pending) tick();
        reset_in_flight(index);
        pending = 1'b0;
      end
    end

    // Cover report
    for (int s = 0; s < SIZES; s++) begin
      int need;
      int size;
      size = (s == 1) ? LIST_MAX : PASS_PATHS;
      need = (size_cases[s] / MIN_SHARE > 1) ? size_cases[s] / MIN_SHARE : 1;
      $display("L = %0d: %0d cases", size, size_cases[s]);
      for (int k = 0; k < CORNERS; k++) begin
        $display("  %6d  %s", corner_count[s][k], CORNER_NAMES[k]);
        report.check(corner_count[s][k] >= need, $sformatf(
                     "L = %0d: %s in fewer than %0d cases", size, CORNER_NAMES[k], need), cycle);
      end
    end
    report.finish();
  end

endmodule
