// ----------------------------------------------------------------------------
// tb_ksc_gate.sv : self-checking testbench for the reliability gate
// ----------------------------------------------------------------------------

module tb_ksc_gate;
  import ksc_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CLOCK_HALF = 5;
  localparam int RANDOM_DECODES = 2500;
  localparam int ROWS_MAX = N_MAX / CHAN_ROW_LLRS;
  localparam int NODES_MAX = 48;
  localparam int TIMEOUT_CYCLES = 2_000_000;
  localparam int ERROR_PRINTS = 20;
  localparam int MIN_EVENTS = 50;

  localparam int ICPT_W = $bits(GATE_ICPT_RESET);
  localparam int SLOPE_W = $bits(GATE_SLOPE_RESET);

  typedef logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] row_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                      clk;
  logic                      rst_n;
  logic                      chan_valid;
  row_t                      chan_data;
  logic                      start;
  logic                      enable;
  logic        [ ICPT_W-1:0] icpt;
  logic        [SLOPE_W-1:0] slope;
  logic        [  POS_W-1:0] start_pos;
  logic                      node_done;
  logic        [  POS_W-1:0] frozen_passed;
  metric_abs_t               best_metric;
  logic                      reject;

  ksc_gate u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .chan_valid   (chan_valid),
      .chan_data    (chan_data),
      .start        (start),
      .enable       (enable),
      .icpt         (icpt),
      .slope        (slope),
      .start_pos    (start_pos),
      .node_done    (node_done),
      .frozen_passed(frozen_passed),
      .best_metric  (best_metric),
      .reject       (reject)
  );

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  int unsigned seed;
  int          cycle;
  int          errors;
  bit          checking;

  always @(posedge clk) cycle++;

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic fail(input string what);
    errors++;
    if (errors <= ERROR_PRINTS) $error("[%0d] %s", cycle, what);
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Channel reliability of one row: magnitudes, where 127 (and -128) count as 0
  function automatic longint row_reliability(input row_t row);
    longint total;
    int     value;
    total = 0;
    foreach (row[i]) begin
      value = int'($signed(row[i]));
      value = (value < 0) ? -value : value;
      if (value < 127) total += longint'(value);
    end
    return total;
  endfunction

  // T = (ICPT + SLOPE x F / 16) x M / 4096, rounded down once
  function automatic longint threshold(input longint icpt_value, input longint slope_value,
                                       input longint frozen, input longint mass);
    return ((16 * icpt_value + slope_value * frozen) * mass) / 65536;
  endfunction

  longint model_mass_next;
  longint model_mass;
  int     model_rows_next;
  bit     model_enable;
  longint model_start_pos;
  longint model_icpt;
  longint model_slope;
  bit     model_pending;
  bit     model_reject;

  int     checks_made;
  int     checks_failed;
  int     checks_at_threshold;
  int     checks_above_threshold;
  int     checks_below_start;
  int     checks_disabled;
  int     rejects_seen;

  always @(posedge clk) begin
    bit     check;
    bit     fails;
    longint limit;
    if (!rst_n) begin
      model_mass_next = 0;
      model_rows_next = 0;
      model_enable    = 1'b0;
      model_pending   = 1'b0;
      model_reject    = 1'b0;
    end else begin
      check = 1'b0;
      fails = 1'b0;
      if (node_done && !start) begin
        if (!model_enable) checks_disabled++;
        else if (longint'(frozen_passed) < model_start_pos) checks_below_start++;
        else check = 1'b1;
      end
      if (check) begin
        limit = threshold(model_icpt, model_slope, longint'(frozen_passed), model_mass);
        fails = longint'(best_metric) > limit;
        checks_made++;
        if (fails) checks_failed++;
        if (longint'(best_metric) == limit) checks_at_threshold++;
        if (longint'(best_metric) == limit + 1) checks_above_threshold++;
      end
      if (model_pending && !model_reject && !start) rejects_seen++;
      model_reject  = start ? 1'b0 : (model_reject || model_pending);
      model_pending = fails;
      if (start) begin
        model_mass      = model_mass_next;
        model_mass_next = chan_valid ? row_reliability(chan_data) : 0;
        model_rows_next = chan_valid ? 1 : 0;
        model_enable    = enable;
        model_start_pos = longint'(start_pos);
        model_icpt      = longint'(icpt);
        model_slope     = longint'(slope);
      end else if (chan_valid) begin
        model_mass_next += row_reliability(chan_data);
        model_rows_next++;
      end
    end
    if (!rst_n) checking = 1'b1;
  end

  always @(negedge clk) begin
    if (checking && (reject !== model_reject)) begin
      fail($sformatf(
           "reject %b, expected %b (M %0d, ICPT %0d, SLOPE %0d, GATE_START %0d)",
           reject,
           model_reject,
           model_mass,
           model_icpt,
           model_slope,
           model_start_pos
           ));
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic idle_inputs();
    chan_valid = 1'b0;
    start      = 1'b0;
    node_done  = 1'b0;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  function automatic row_t uniform_row(input int magnitude);
    row_t row;
    foreach (row[i]) row[i] = ($urandom_range(1) == 1) ? LLR_W'(magnitude) : LLR_W'(-magnitude);
    return row;
  endfunction

  // Rows of several kinds: received 6-bit values, de-repeated sums, shortened 127 and raw bytes
  function automatic row_t random_row();
    row_t row;
    int   kind;
    kind = $urandom_range(3);
    foreach (row[i]) begin
      case (kind)
        0: row[i] = LLR_W'($signed($urandom_range(62)) - 31);
        1: row[i] = LLR_W'($signed($urandom_range(248)) - 124);
        2:
        row[i] = ($urandom_range(2) == 0) ? LLR_W'(127) : LLR_W'($signed($urandom_range(62)) - 31);
        default: row[i] = LLR_W'($urandom());
      endcase
    end
    return row;
  endfunction

  // One row write in the current cycle, counted against the next buffer's 64 rows
  task automatic write_row(input row_t row);
    chan_valid = 1'b1;
    chan_data  = row;
    tick();
    chan_valid = 1'b0;
  endtask

  task automatic write_rows(input int count, input int gap_max);
    for (int r = 0; r < count; r++) begin
      if (model_rows_next >= ROWS_MAX) break;
      write_row(random_row());
      repeat ($urandom_range(gap_max)) tick();
    end
  endtask

  task automatic start_decode(input bit gate_on, input int icpt_value, input int slope_value,
                              input int start_value);
    start     = 1'b1;
    enable    = gate_on;
    icpt      = ICPT_W'(icpt_value);
    slope     = SLOPE_W'(slope_value);
    start_pos = POS_W'(start_value);
    tick();
    start      = 1'b0;
    chan_valid = 1'b0;
    enable     = 1'($urandom());
    icpt       = ICPT_W'($urandom());
    slope      = SLOPE_W'($urandom());
    start_pos  = POS_W'($urandom());
  endtask

  bit reject_before;

  task automatic boundary(input int frozen, input longint metric);
    reject_before = reject;
    node_done     = 1'b1;
    frozen_passed = POS_W'(frozen);
    best_metric   = METRIC_ABS_W'(metric);
    tick();
    node_done     = 1'b0;
    frozen_passed = POS_W'($urandom());
    best_metric   = METRIC_ABS_W'($urandom());
  endtask

  // Verdict two cycles after the boundary, and not before
  task automatic expect_verdict(input bit expected, input string what);
    if (reject !== reject_before)
      fail($sformatf("%s: reject changed one cycle after the boundary", what));
    tick();
    if (reject !== expected) fail($sformatf("%s: reject %b, expected %b", what, reject, expected));
  endtask

  task automatic settle();
    tick();
    tick();
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // Example of the specification: M = 10,000, F = 100, ICPT 512, SLOPE 32 give T = 1,738
  task automatic case_example();
    for (int trial = 0; trial < 2; trial++) begin
      for (int r = 0; r < 50; r++) write_row(uniform_row(25));
      start_decode(1'b1, 512, 32, 0);
      if (model_mass != 10000) fail($sformatf("example: M %0d, expected 10000", model_mass));
      boundary(100, 1738 + longint'(trial));
      expect_verdict(trial == 1, "example");
      settle();
    end
  endtask

  // AL4 and AL16 candidates of K = 36: one metric, rejected at the small M and kept at the large
  task automatic case_aggregation_levels();
    for (int r = 0; r < 40; r++) write_row(uniform_row(10));
    start_decode(1'b1, 512, 32, 0);
    boundary(100, 1000);
    expect_verdict(1'b1, "AL4 reliability");
    settle();
    for (int r = 0; r < ROWS_MAX; r++) write_row(uniform_row(27));
    start_decode(1'b1, 512, 32, 0);
    boundary(100, 1000);
    expect_verdict(1'b0, "AL16 reliability");
    settle();
  endtask

  // Largest operands: no overflow, metric 65,535 stays below T
  task automatic case_extremes();
    for (int r = 0; r < ROWS_MAX; r++) write_row(uniform_row(126));
    start_decode(1'b1, 65535, 4095, 0);
    if (model_mass != 64512) fail($sformatf("extremes: M %0d, expected 64512", model_mass));
    boundary(511, 65535);
    expect_verdict(1'b0, "largest threshold");
    settle();

    // Only shortened and -128 values: M = 0, T = 0
    for (int r = 0; r < 8; r++) write_row(uniform_row(127));
    write_row({CHAN_ROW_LLRS{8'h80}});
    start_decode(1'b1, 65535, 4095, 0);
    boundary(511, 0);
    expect_verdict(1'b0, "M = 0, metric 0");
    boundary(511, 1);
    expect_verdict(1'b1, "M = 0, metric 1");
    settle();
  endtask

  // GATE_START bound and the enable
  task automatic case_start_and_enable();
    write_row(uniform_row(5));
    start_decode(1'b1, 0, 0, 200);
    boundary(199, 65535);
    expect_verdict(1'b0, "F below GATE_START");
    boundary(200, 65535);
    expect_verdict(1'b1, "F at GATE_START");
    settle();
    write_row(uniform_row(5));
    start_decode(1'b0, 0, 0, 0);
    boundary(300, 65535);
    expect_verdict(1'b0, "gate disabled");
    settle();
  endtask

  // Rows around the swap, the earliest boundary and a reject held to the next start
  task automatic case_swap_timing();
    write_row(uniform_row(10));
    chan_valid = 1'b1;
    chan_data  = uniform_row(20);
    start_decode(1'b1, 4096, 0, 0);
    if (model_mass != 80) fail($sformatf("swap: M %0d, expected 80", model_mass));
    boundary(0, 80);
    expect_verdict(1'b0, "row before start, metric at T");
    boundary(0, 81);
    expect_verdict(1'b1, "row before start, metric above T");
    boundary(0, 0);
    expect_verdict(1'b1, "reject held");
    repeat (5) tick();
    if (reject !== 1'b1) fail("reject not held until start");
    start_decode(1'b1, 4096, 0, 0);
    if (reject !== 1'b0) fail("reject not cleared by start");
    if (model_mass != 160) fail($sformatf("swap: M %0d, expected 160", model_mass));
    boundary(0, 160);
    expect_verdict(1'b0, "row in start cycle, metric at T");
    boundary(0, 161);
    expect_verdict(1'b1, "row in start cycle, metric above T");
    settle();
  endtask

  // Access in the first cycle after reset: the gate is off until a start
  task automatic case_reset();
    write_row(uniform_row(30));
    do_reset(1);
    boundary(511, 65535);
    expect_verdict(1'b0, "boundary before the first start");
    write_row(uniform_row(1));
    do_reset(2);
    start_decode(1'b1, 4096, 0, 0);
    if (model_mass != 0) fail($sformatf("reset: M %0d, expected 0", model_mass));
    boundary(0, 1);
    expect_verdict(1'b1, "rows before reset dropped");
    settle();
  endtask

  // ==========================================================================
  // Random decodes
  // ==========================================================================

  function automatic int biased(input int width, input int near);
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(near);
      1: return $urandom_range((1 << width) - 1);
      default: return $urandom_range(near * 8);
    endcase
  endfunction


  // Boundaries of one decode, metric near the threshold for a part of them
  task automatic random_boundaries();
    int     frozen;
    int     nodes;
    longint metric;
    longint limit;
    repeat ($urandom_range(3)) tick();
    frozen = 0;
    nodes  = $urandom_range(1, NODES_MAX);
    for (int node = 0; node < nodes; node++) begin
      frozen = frozen + $urandom_range(0, 24);
      if (frozen > 511) frozen = 511;
      limit = threshold(model_icpt, model_slope, longint'(frozen), model_mass);
      case ($urandom_range(
          5
      ))
        0: metric = limit;
        1: metric = limit + 1;
        2: metric = limit - 1;
        3: metric = longint'($urandom_range(65535));
        default: metric = limit + longint'($urandom_range(400)) - 200;
      endcase
      if (metric < 0) metric = 0;
      if (metric > 65535) metric = 65535;
      boundary(frozen, metric);
      repeat (($urandom_range(3) == 0) ? 0 : $urandom_range(1, 4)) tick();
      if ($urandom_range(400) == 0) begin
        do_reset($urandom_range(1, 3));
        break;
      end
    end
    settle();
  endtask

  task automatic random_decode();
    int rows;
    rows = (8 << $urandom_range(3)) / ($urandom_range(4) == 0 ? 2 : 1);
    chan_valid = ($urandom_range(3) == 0);
    chan_data = random_row();
    start_decode($urandom_range(9) != 0, biased(ICPT_W, 1024), biased(SLOPE_W, 64), biased(POS_W, 32
                 ));
    fork
      random_boundaries();
      write_rows(rows, 2);
    join
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_ksc_gate: seed %0d from +seed", seed);
    end
    rst_n = 1'b0;
    idle_inputs();
    enable        = 1'b0;
    icpt          = '0;
    slope         = '0;
    start_pos     = '0;
    frozen_passed = '0;
    best_metric   = '0;
    chan_data     = '0;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();

    case_example();
    case_aggregation_levels();
    case_extremes();
    case_start_and_enable();
    case_swap_timing();
    case_reset();
    for (int d = 0; d < RANDOM_DECODES; d++) random_decode();
    idle_inputs();
    repeat (4) tick();

    $display("tb_ksc_gate: %0d checks, %0d failed, %0d at T, %0d at T + 1, %0d below GATE_START",
             checks_made, checks_failed, checks_at_threshold, checks_above_threshold,
             checks_below_start);
    $display("tb_ksc_gate: %0d boundaries with the gate off, %0d rejects", checks_disabled,
             rejects_seen);
    if (checks_failed < MIN_EVENTS || checks_made - checks_failed < MIN_EVENTS
        || checks_at_threshold < MIN_EVENTS || checks_above_threshold < MIN_EVENTS
        || checks_below_start < MIN_EVENTS || checks_disabled < MIN_EVENTS
        || rejects_seen < MIN_EVENTS) begin
      fail("too few events of some kind");
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("tb_ksc_gate failed with %0d errors", errors);
    $finish;
  end

  initial begin
    #(longint'(TIMEOUT_CYCLES) * 2 * CLOCK_HALF);
    $error("tb_ksc_gate: time-out");
    $finish;
  end

endmodule
