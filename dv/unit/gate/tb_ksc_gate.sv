// ----------------------------------------------------------------------------
// tb_ksc_gate.sv : self-checking testbench for the reliability gate
// ----------------------------------------------------------------------------

module tb_ksc_gate;
  import ksc_pkg::*;
  import ksc_unit_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int RANDOM_DECODES = 2500;
  localparam int ROWS_MAX = N_DCI_MAX / CHAN_ROW_LLRS;
  localparam int NODES_MAX = 48;
  localparam longint WATCHDOG_CYCLES = 600_000;
  localparam int MIN_EVENTS = 50;

  // Cycles from the parameter word to the earliest start, and from start to the earliest
  // boundary, that the core guarantees
  localparam int PARAM_LEAD = 6;
  localparam int FIRST_BOUNDARY = 2;

  typedef logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] row_t;
  typedef gate_al_cfg_t [GATE_AL_NUM-1:0] settings_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic        clk;
  logic        rst_n;
  logic        chan_valid;
  row_t        chan_data;
  logic        param_valid;
  code_param_t param;
  settings_t   settings;
  logic        start;
  logic        enable;
  logic        node_done;
  metric_abs_t best_metric;
  logic        crc_failed;
  logic        reject;

  longint      cycle;

  ksc_unit_clock #(
      .MAX_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  ksc_gate u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .chan_valid (chan_valid),
      .chan_data  (chan_data),
      .param_valid(param_valid),
      .param      (param),
      .settings   (settings),
      .start      (start),
      .drop       (1'b0),
      .enable     (enable),
      .node_done  (node_done),
      .best_metric(best_metric),
      .crc_failed (crc_failed),
      .reject     (reject)
  );

  int unsigned    seed;
  bit             checking;
  ksc_unit_report report = new("tb_ksc_gate");

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic fail(input string what);
    report.check(1'b0, what, cycle);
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

  // T = floor(Q M / 2^30), Q = 2^14 BASE + 2^6 SLOPE D + CURVE D^2,
  // D = max(min(N, E) - K - ORIGIN, 0), E = 108 x 2^a
  function automatic longint threshold(input gate_al_cfg_t setting, input int n_log, input int k,
                                       input int al_log, input longint mass);
    longint n;
    longint e;
    longint d;
    longint q;
    n = longint'(1) << n_log;
    e = longint'(CCE_LLRS) << al_log;
    d = ((n < e) ? n : e) - longint'(k) - longint'(setting.origin);
    if (d < 0) d = 0;
    q = (longint'(setting.base) << 14) + ((longint'(setting.slope) * d) << 6) +
        longint'(setting.curve) * d * d;
    return (q * mass) >> 30;
  endfunction

  longint      model_mass_next;
  longint      model_mass;
  int          model_rows_next;
  code_param_t model_param;
  bit          model_enable;
  longint      model_limit;
  bit          model_pending;
  bit          model_reject;
  bit          model_crc;

  int          checks_made;
  int          checks_failed;
  int          checks_at_threshold;
  int          checks_above_threshold;
  int          checks_disabled;
  int          checks_wide;
  int          rejects_seen;
  int          crc_rejects;

  always @(posedge clk) begin
    bit fails;
    if (!rst_n) begin
      model_mass_next = 0;
      model_rows_next = 0;
      model_enable    = 1'b0;
      model_pending   = 1'b0;
      model_reject    = 1'b0;
      model_crc       = 1'b0;
    end else begin
      if (crc_failed && model_enable && !start && !model_crc) crc_rejects++;
      model_crc = start ? 1'b0 : (model_crc || (model_enable && crc_failed));
      fails = 1'b0;
      if (node_done && !start) begin
        if (!model_enable) begin
          checks_disabled++;
        end else begin
          fails = longint'(best_metric) > model_limit;
          checks_made++;
          if (fails) checks_failed++;
          if (longint'(best_metric) == model_limit) checks_at_threshold++;
          if (longint'(best_metric) == model_limit + 1) checks_above_threshold++;
          if (model_limit >= 65536) checks_wide++;
        end
      end
      if (model_pending && !model_reject && !start) rejects_seen++;
      model_reject  = start ? 1'b0 : (model_reject || model_pending);
      model_pending = fails;
      if (param_valid) model_param = param;
      if (start) begin
        model_mass      = model_mass_next;
        model_mass_next = chan_valid ? row_reliability(chan_data) : 0;
        model_rows_next = chan_valid ? 1 : 0;
        model_enable    = enable;
        model_limit     = threshold(settings[model_param.al_log], int'(model_param.n_log),
                                    int'(model_param.k), int'(model_param.al_log), model_mass);
      end else if (chan_valid) begin
        model_mass_next += row_reliability(chan_data);
        model_rows_next++;
      end
    end
    if (!rst_n) checking = 1'b1;
  end

  always @(negedge clk) begin
    if (checking) begin
      report.check(reject === (model_reject || model_crc || (model_enable && crc_failed && !start)),
                   $sformatf("reject %b (M %0d, T %0d, CRC failed %b)", reject, model_mass, model_limit,
                             crc_failed), cycle);
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic idle_inputs();
    chan_valid  = 1'b0;
    param_valid = 1'b0;
    start       = 1'b0;
    node_done   = 1'b0;
    crc_failed  = 1'b0;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  function automatic row_t uniform_row(input int magnitude, input int count = CHAN_ROW_LLRS);
    row_t row;
    foreach (row[i]) begin
      row[i] = ($urandom_range(1) == 1) ? LLR_W'(magnitude) : LLR_W'(-magnitude);
      if (i >= count) row[i] = '0;
    end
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

  function automatic gate_al_cfg_t random_setting();
    gate_al_cfg_t setting;
    setting.base   = GATE_BASE_W'(($urandom_range(3) == 0) ? $urandom() : $urandom_range(8000));
    setting.slope  = GATE_AL_SLOPE_W'(($urandom_range(3) == 0) ? $urandom() : $urandom_range(2000));
    setting.curve  = GATE_CURVE_W'(($urandom_range(1) == 0) ? $urandom() : $urandom_range(30000));
    setting.origin = GATE_ORIGIN_W'($urandom_range(($urandom_range(1) == 0) ? 511 : 60));
    return setting;
  endfunction

  function automatic settings_t random_settings();
    settings_t all;
    foreach (all[a]) all[a] = random_setting();
    return all;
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

  // The parameter word of the next decode, then at least PARAM_LEAD cycles before its start
  task automatic write_param(input int n_log, input int k, input int al_log);
    param        = '0;
    param.n_log  = N_LOG_W'(n_log);
    param.k      = K_W'(k);
    param.al_log = AL_LOG_W'(al_log);
    param.dtype  = 2'(DESC_DCI);
    param.a      = A_W'(k - CRC_W);
    param_valid  = 1'b1;
    tick();
    param_valid = 1'b0;
    param       = code_param_t'({$urandom(), $urandom(), $urandom()});
  endtask

  // The core clears its CRC state in the cycle after start
  task automatic start_decode(input bit gate_on);
    start  = 1'b1;
    enable = gate_on;
    tick();
    crc_failed = 1'b0;
    start      = 1'b0;
    chan_valid = 1'b0;
    enable     = 1'($urandom());
    settings   = random_settings();
  endtask

  bit reject_before;

  task automatic boundary(input longint metric);
    reject_before = reject;
    node_done     = 1'b1;
    best_metric   = METRIC_ABS_W'(metric);
    tick();
    node_done   = 1'b0;
    best_metric = METRIC_ABS_W'($urandom());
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

  // Example of the specification: AL4, A = 40 (K = 64, N = 512), M = 5,000 give T = 1,205
  task automatic case_example();
    for (int trial = 0; trial < 2; trial++) begin
      settings = random_settings();
      settings[2] = '{origin: 9'd232, curve: 16'd8192, slope: 16'd512, base: 16'd6287};
      write_param(9, 64, 2);
      for (int r = 0; r < 62; r++) write_row(uniform_row(10));
      write_row(uniform_row(8, 5));
      start_decode(1'b1);
      if (model_mass != 5000) fail($sformatf("example: M %0d, expected 5000", model_mass));
      if (model_limit != 1205) fail($sformatf("example: T %0d, expected 1205", model_limit));
      tick();
      boundary(1205 + longint'(trial));
      expect_verdict(trial == 1, "example");
      settle();
    end
  endtask

  // The set of the decode's AL is used: the other sets hold threshold 0
  task automatic case_selection();
    for (int al_log = 0; al_log < GATE_AL_NUM; al_log++) begin
      settings = '0;
      settings[al_log].base = GATE_BASE_W'(65535);
      write_param(9, 36, al_log);
      repeat (PARAM_LEAD) tick();
      write_row(uniform_row(20));
      start_decode(1'b1);
      tick();
      boundary(100);
      expect_verdict(1'b0, $sformatf("AL%0d takes its own set", 1 << al_log));
      settle();
    end
  endtask

  // Largest operands: Q near 2^35 and M = 64,512 give T far above the largest metric
  task automatic case_extremes();
    settings = '0;
    settings[0] = '{origin: '0, curve: '1, slope: '1, base: '1};
    write_param(7, 36, 0);
    for (int r = 0; r < ROWS_MAX; r++) write_row(uniform_row(126));
    start_decode(1'b1);
    if (model_mass != 64512) fail($sformatf("extremes: M %0d, expected 64512", model_mass));
    tick();
    boundary(65535);
    expect_verdict(1'b0, "largest threshold");
    settle();

    // Only shortened and -128 values: M = 0, T = 0
    settings[0] = '{origin: '0, curve: '1, slope: '1, base: '1};
    write_param(7, 36, 0);
    for (int r = 0; r < 8; r++) write_row(uniform_row(127));
    write_row({CHAN_ROW_LLRS{8'h80}});
    start_decode(1'b1);
    tick();
    boundary(0);
    expect_verdict(1'b0, "M = 0, metric 0");
    boundary(1);
    expect_verdict(1'b1, "M = 0, metric 1");
    settle();

    // D clamps at 0 when ORIGIN exceeds min(N, E) - K
    settings[4] = '{origin: 9'd511, curve: '1, slope: '1, base: 16'd4};
    write_param(9, 164, 4);
    for (int r = 0; r < ROWS_MAX; r++) write_row(uniform_row(31));
    start_decode(1'b1);
    if (model_limit != 0) fail($sformatf("clamp: T %0d, expected 0", model_limit));
    tick();
    boundary(0);
    expect_verdict(1'b0, "D clamped, metric 0");
    boundary(1);
    expect_verdict(1'b1, "D clamped, metric 1");
    settle();
  endtask

  task automatic case_enable();
    settings = '0;
    write_param(9, 64, 2);
    write_row(uniform_row(5));
    repeat (PARAM_LEAD) tick();
    start_decode(1'b0);
    tick();
    boundary(65535);
    expect_verdict(1'b0, "gate disabled");
    settle();
  endtask

  // Rows around the swap, the earliest boundary and a reject held to the next start
  task automatic case_swap_timing();
    settings = '0;
    settings[1].base = GATE_BASE_W'(65535);
    write_param(8, 36, 1);
    repeat (PARAM_LEAD) tick();
    write_row(uniform_row(10));
    chan_valid = 1'b1;
    chan_data  = uniform_row(20);
    settings[1].base = GATE_BASE_W'(65535);
    start_decode(1'b1);
    if (model_mass != 80) fail($sformatf("swap: M %0d, expected 80", model_mass));
    repeat (FIRST_BOUNDARY - 1) tick();
    boundary(model_limit);
    expect_verdict(1'b0, "row before start, metric at T");
    boundary(model_limit + 1);
    expect_verdict(1'b1, "row before start, metric above T");
    boundary(0);
    expect_verdict(1'b1, "reject held");
    repeat (5) tick();
    if (reject !== 1'b1) fail("reject not held until start");
    settings = '0;
    settings[1].base = GATE_BASE_W'(65535);
    write_param(8, 36, 1);
    repeat (PARAM_LEAD - 1) tick();
    start_decode(1'b1);
    if (reject !== 1'b0) fail("reject not cleared by start");
    if (model_mass != 160) fail($sformatf("swap: M %0d, expected 160", model_mass));
    repeat (FIRST_BOUNDARY - 1) tick();
    boundary(model_limit);
    expect_verdict(1'b0, "row in start cycle, metric at T");
    boundary(model_limit + 1);
    expect_verdict(1'b1, "row in start cycle, metric above T");
    settle();
  endtask

  // Access in the first cycle after reset: the gate is off until a start
  task automatic case_reset();
    write_row(uniform_row(30));
    do_reset(1);
    boundary(65535);
    expect_verdict(1'b0, "boundary before the first start");
    write_row(uniform_row(1));
    do_reset(2);
    settings = '0;
    write_param(9, 100, 3);
    repeat (PARAM_LEAD) tick();
    start_decode(1'b1);
    if (model_mass != 0) fail($sformatf("reset: M %0d, expected 0", model_mass));
    tick();
    boundary(1);
    expect_verdict(1'b1, "rows before reset dropped");
    settle();
  endtask

  // ==========================================================================
  // Random decodes
  // ==========================================================================

  // Boundaries of one decode, metric near the threshold for a part of them
  task automatic random_boundaries();
    int     nodes;
    longint metric;
    repeat (FIRST_BOUNDARY - 1 + $urandom_range(3)) tick();
    nodes = $urandom_range(1, NODES_MAX);
    for (int node = 0; node < nodes; node++) begin
      case ($urandom_range(5))
        0: metric = model_limit;
        1: metric = model_limit + 1;
        2: metric = model_limit - 1;
        3: metric = longint'($urandom_range(65535));
        default: metric = model_limit + longint'($urandom_range(400)) - 200;
      endcase
      if (metric < 0) metric = 0;
      if (metric > 65535) metric = 65535;
      boundary(metric);
      if ($urandom_range(60) == 0) crc_failed = 1'b1;
      repeat (($urandom_range(3) == 0) ? 0 : $urandom_range(1, 4)) tick();
      if ($urandom_range(400) == 0) begin
        do_reset($urandom_range(1, 3));
        break;
      end
    end
    settle();
  endtask

  // Codes of the PDCCH: N from 32 to 512, K up to N and E, any AL
  task automatic random_param();
    int n_log;
    int al_log;
    int e;
    int k;
    al_log = $urandom_range(GATE_AL_NUM - 1);
    n_log  = $urandom_range(5, 9);
    e      = CCE_LLRS << al_log;
    k      = $urandom_range(CRC_W + 1, ((1 << n_log) < e) ? (1 << n_log) : e);
    if (k > K_MAX) k = K_MAX;
    write_param(n_log, k, al_log);
  endtask

  task automatic random_decode();
    int rows;
    rows     = (8 << $urandom_range(3)) / ($urandom_range(4) == 0 ? 2 : 1);
    settings = random_settings();
    random_param();
    fork
      write_rows(rows, 2);
      repeat (PARAM_LEAD - 1) tick();
    join
    chan_valid = ($urandom_range(3) == 0);
    chan_data  = random_row();
    start_decode($urandom_range(9) != 0);
    random_boundaries();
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
    enable      = 1'b0;
    settings    = '0;
    param       = '0;
    best_metric = '0;
    chan_data   = '0;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();

    case_example();
    case_selection();
    case_extremes();
    case_enable();
    case_swap_timing();
    case_reset();
    for (int d = 0; d < RANDOM_DECODES; d++) random_decode();
    idle_inputs();
    repeat (4) tick();

    $display("tb_ksc_gate: %0d checks, %0d failed, %0d at T, %0d at T + 1, %0d with T >= 65536",
             checks_made, checks_failed, checks_at_threshold, checks_above_threshold, checks_wide);
    $display("tb_ksc_gate: %0d boundaries with the gate off, %0d rejects, %0d on a failed CRC",
             checks_disabled, rejects_seen, crc_rejects);
    if (checks_failed < MIN_EVENTS || checks_made - checks_failed < MIN_EVENTS
        || checks_at_threshold < MIN_EVENTS || checks_above_threshold < MIN_EVENTS
        || checks_wide < MIN_EVENTS || checks_disabled < MIN_EVENTS || rejects_seen < MIN_EVENTS
        || crc_rejects < MIN_EVENTS)
    begin
      fail("too few events of some kind");
    end
    report.finish();
  end

endmodule
