// ----------------------------------------------------------------------------
// tb_ksc_softbuf.sv : soft-bit buffer unit testbench
// ----------------------------------------------------------------------------

module tb_ksc_softbuf;
  import ksc_pkg::*;
  import ksc_unit_tb_pkg::*;
  import ksc_unit_bus_pkg::*;

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================

  // The testbench drives one time unit after a rising edge and samples at the falling edge,
  // so a value sampled at a falling edge is the one the design takes at the next rising edge.
  // A normal run takes about 54,000 cycles.
  localparam longint MAX_CYCLES = 80_000;

  logic   clk;
  longint cycle;
  logic   rst_n;

  ksc_unit_clock #(
      .MAX_CYCLES(MAX_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  ksc_axis_if axis ();
  ksc_ctx_if ctx ();
  ksc_fill_if fill ();
  ksc_sbrd_if rd ();
  ksc_evt_if evt ();

  ksc_softbuf dut (
      .clk  (clk),
      .rst_n(rst_n),
      .axis (axis),
      .ctx  (ctx),
      .fill (fill),
      .rd   (rd),
      .evt  (evt)
  );

  ksc_unit_report report = new("tb_ksc_softbuf");
  int unsigned    seed;

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  function automatic void check(input bit ok, input string what);
    report.check(ok, what, cycle);
  endfunction

  function automatic void fail(input string what);
    report.check(1'b0, what, cycle);
  endfunction

  // ==========================================================================
  // Sharing rule constants
  // ==========================================================================

  localparam int WRITE_LATENCY = 3;
  localparam int SEGMENT_ROWS = 256;
  localparam int MAX_READ_WAIT = 4;
  localparam int TREADY_WINDOW = 4;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // The model follows a beat through the buffer's stages: lookup of its context in the cycle
  // after it is accepted, packet state in the cycle after that, and the row write one cycle
  // later, as the interface specification times the write.
  typedef enum {
    M_DISCARD,
    M_IDLE,
    M_WRITE,
    M_FULL
  } model_state_e;

  typedef logic [ROW_W-1:0] row_t;

  typedef struct {
    bit   valid;
    row_t row;
    bit   first;
    bit   last;
    int   carrier;
    int   slot;
    bit   hit;
    int   x;
    int   base_row;
    int   rows;
  } beat_t;

  typedef struct {
    longint due;
    int     bank;
    int     row;
    row_t   data;
  } write_t;

  row_t         exp_mem          [NUM_CTX] [int];
  int           exp_rows         [NUM_CTX] [NUM_CARRIERS];
  bit           exp_complete     [NUM_CTX] [NUM_CARRIERS];
  bit           exp_trunc        [NUM_CTX] [NUM_CARRIERS];
  int           exp_err_drop;
  int           exp_err_over;
  int           exp_err_trunc;
  int           exp_dropped;
  int           exp_written_rows;
  model_state_e m_state;
  int           m_ctx;
  int           m_carrier;
  int           m_row;
  int           m_left;
  beat_t        m_s1;
  beat_t        m_s2;
  write_t       pending          [      $];

  int           seen_err_drop;
  int           seen_err_over;
  int           seen_err_trunc;
  int           seen_dropped;
  int           one_beat_packets;
  int           commits_in_write;

  function automatic row_t clamp_row(input logic [AXIS_DATA_W-1:0] data);
    row_t row;
    for (int lane = 0; lane < LANES; lane++) begin
      int value;
      value = $signed(data[lane*8+:8]);
      if (value > 31) value = 31;
      if (value < -31) value = -31;
      row[lane*LLR_CH_W+:LLR_CH_W] = LLR_CH_W'(value);
    end
    return row;
  endfunction

  function automatic int region_base_row(input int x, input int c);
    return int'(ctx.cfg[x].region_base[c]) * 27;
  endfunction

  // ceil(size * 108 / 16)
  function automatic int region_row_count(input int x, input int c);
    int llrs;
    llrs = int'(ctx.cfg[x].region_size[c]) * 108;
    return (llrs + 15) / 16;
  endfunction

  // Beats inside the stages are lost, and a row whose write was still pending may or may
  // not have been written, so it is no longer compared.
  function automatic void model_reset();
    foreach (exp_rows[x, c]) begin
      exp_rows[x][c]     = 0;
      exp_complete[x][c] = 0;
      exp_trunc[x][c]    = 0;
    end
    foreach (pending[i]) exp_mem[pending[i].bank].delete(pending[i].row);
    pending.delete();
    m_s1.valid = 0;
    m_s2.valid = 0;
    m_state    = M_DISCARD;
  endfunction

  function automatic void model_write(input int x, input int row, input row_t data);
    write_t item;
    item.due  = cycle + 1;
    item.bank = x;
    item.row  = row;
    item.data = data;
    pending.push_back(item);
    exp_written_rows++;
  endfunction

  // Context lookup, one cycle after the beat is accepted
  function automatic void model_lookup(ref beat_t beat);
    beat.hit = 0;
    beat.x   = 0;
    for (int i = NUM_CTX - 1; i >= 0; i--) begin
      if (ctx.valid[i] && ctx.cfg[i].slot == beat.slot) begin
        beat.hit = 1;
        beat.x   = i;
      end
    end
    beat.base_row = region_base_row(beat.x, beat.carrier);
    beat.rows     = region_row_count(beat.x, beat.carrier);
    if (beat.rows == 0 || beat.base_row + beat.rows > BANK_ROWS) beat.hit = 0;
  endfunction

  // Packet state, two cycles after the beat is accepted
  function automatic void model_packet(input beat_t beat);
    bit trunc_event;
    trunc_event = 0;
    if (beat.first) begin
      int x;
      x = beat.x;
      if (m_state == M_WRITE) begin
        exp_trunc[m_ctx][m_carrier] = 1;
        trunc_event                 = 1;
      end
      if (!beat.hit || ctx.open[x] || !ctx.valid[x]) begin
        exp_err_drop++;
        exp_dropped++;
        m_state = beat.last ? M_IDLE : M_DISCARD;
      end else if (exp_rows[x][beat.carrier] != 0 || exp_complete[x][beat.carrier] ||
                   exp_trunc[x][beat.carrier]) begin
        exp_err_over++;
        exp_dropped++;
        m_state = beat.last ? M_IDLE : M_DISCARD;
      end else begin
        m_ctx     = x;
        m_carrier = beat.carrier;
        m_row     = beat.base_row;
        m_left    = beat.rows;
        model_write(x, m_row, beat.row);
        exp_rows[x][beat.carrier] = 1;
        m_row++;
        m_left--;
        if (m_left == 0) begin
          exp_complete[x][beat.carrier] = 1;
          m_state = beat.last ? M_IDLE : M_FULL;
        end else if (beat.last) begin
          exp_trunc[x][beat.carrier] = 1;
          trunc_event = 1;
          m_state = M_IDLE;
        end else begin
          m_state = M_WRITE;
        end
      end
    end else begin
      case (m_state)
        M_WRITE: begin
          model_write(m_ctx, m_row, beat.row);
          exp_rows[m_ctx][m_carrier]++;
          m_row++;
          m_left--;
          if (m_left == 0) begin
            exp_complete[m_ctx][m_carrier] = 1;
            m_state = beat.last ? M_IDLE : M_FULL;
          end else if (beat.last) begin
            exp_trunc[m_ctx][m_carrier] = 1;
            trunc_event = 1;
            m_state = M_IDLE;
          end
        end
        M_FULL: begin
          exp_err_over++;
          exp_dropped++;
          m_state = beat.last ? M_IDLE : M_DISCARD;
        end
        M_IDLE: begin
          exp_err_drop++;
          exp_dropped++;
          m_state = beat.last ? M_IDLE : M_DISCARD;
        end
        default: begin
          exp_dropped++;
          m_state = beat.last ? M_IDLE : M_DISCARD;
        end
      endcase
    end
    if (trunc_event) exp_err_trunc++;
  endfunction

  // One cycle of the model: packet stage, commits, lookup stage, then the accepted beat
  function automatic void model_cycle();
    if ((m_state == M_WRITE || m_state == M_FULL) && (ctx.open[m_ctx] || !ctx.valid[m_ctx])) begin
      m_state = M_DISCARD;
    end
    if (m_s2.valid) model_packet(m_s2);
    for (int x = 0; x < NUM_CTX; x++) begin
      if (ctx.open[x]) begin
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          exp_rows[x][c]     = 0;
          exp_complete[x][c] = 0;
          exp_trunc[x][c]    = 0;
        end
        // a commit wins over a write of the same cycle
        if (pending.size() != 0 && pending[$].due == cycle + 1 && pending[$].bank == x) begin
          void'(pending.pop_back());
          exp_written_rows--;
        end
      end
    end
    m_s2 = m_s1;
    if (m_s2.valid) model_lookup(m_s2);
    m_s1.valid = axis.tvalid && axis.tready;
    if (m_s1.valid) begin
      m_s1.row     = clamp_row(axis.tdata);
      m_s1.first   = axis.tuser[TUSER_FIRST_BIT];
      m_s1.last    = axis.tlast;
      m_s1.carrier = int'(axis.tuser[TUSER_CARRIER_LSB+:CARRIER_W]);
      m_s1.slot    = int'(axis.tuser[TUSER_SLOT_LSB+:SLOT_W]);
    end
  endfunction

  // ==========================================================================
  // Monitor: stream, read port and sharing rule
  // ==========================================================================

  typedef struct {
    bit   check;
    int   bank;
    int   row;
    row_t data;
  } read_exp_t;

  read_exp_t read_queue       [            $];
  int        reads_checked;
  int        reads_skipped;
  int        reads_accepted;
  int        refusals;
  int        rule_lows;
  int        read_wait;
  int        max_read_wait;
  bit        rst_past;
  bit        rule_low_past    [            3];
  bit        refused_past;
  bit        tready_low_window[TREADY_WINDOW];

  function automatic bit write_conflicts(input int bank, input int row);
    foreach (pending[i]) begin
      if (pending[i].due == cycle && pending[i].bank == bank &&
          pending[i].row / SEGMENT_ROWS == row / SEGMENT_ROWS) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void retire_writes();
    while (pending.size() != 0 && pending[0].due <= cycle) begin
      exp_mem[pending[0].bank][pending[0].row] = pending[0].data;
      void'(pending.pop_front());
    end
  endfunction

  function automatic void monitor_events();
    if (evt.err[ERR_STREAM_DROP]) seen_err_drop++;
    if (evt.err[ERR_STREAM_OVERRUN]) seen_err_over++;
    if (evt.err[ERR_STREAM_TRUNC]) seen_err_trunc++;
    if (evt.cnt[CNT_DROPPED]) seen_dropped++;
    for (int b = 0; b < ERR_W; b++) begin
      if (evt.err[b] && b != ERR_STREAM_DROP && b != ERR_STREAM_OVERRUN && b != ERR_STREAM_TRUNC) begin
        fail($sformatf("unexpected error bit %0d", b));
      end
    end
    for (int b = 0; b < NUM_CNT; b++) begin
      if (evt.cnt[b] && b != CNT_DROPPED) fail($sformatf("unexpected counter bit %0d", b));
    end
  endfunction

  function automatic void monitor_response();
    read_exp_t got;
    if (!rd.rsp_valid) return;
    if (read_queue.size() == 0) begin
      fail("read response without request");
      return;
    end
    got = read_queue.pop_front();
    if (got.check) begin
      reads_checked++;
      check(rd.rsp_data === got.data, $sformatf(
            "bank %0d row %0d read %h expected %h", got.bank, got.row, rd.rsp_data, got.data));
    end else begin
      reads_skipped++;
    end
  endfunction

  // TREADY and req_ready against the sharing rule, cycle by cycle
  function automatic void monitor_rule();
    bit rising;
    bit conflict;
    bit refused;
    bit rule_low;
    int lows;
    rising = !rst_past;
    rule_low = !rising && refused_past && !rule_low_past[0] && !rule_low_past[1] &&
        !rule_low_past[2];
    check(axis.tready === !(rising || rule_low), $sformatf(
          "TREADY %b, sharing rule expects %b", axis.tready, !(rising || rule_low)));
    if (rule_low) rule_lows++;

    for (int i = TREADY_WINDOW - 1; i > 0; i--) tready_low_window[i] = tready_low_window[i-1];
    tready_low_window[0] = !rising && !axis.tready;
    lows = 0;
    foreach (tready_low_window[i]) lows += tready_low_window[i];
    check(lows <= 1, "TREADY low in two of four consecutive cycles");

    refused = 0;
    if (rd.req_valid) begin
      conflict = write_conflicts(int'(rd.req_bank), int'(rd.req_row));
      check(rd.req_ready === !(rising || conflict), $sformatf(
            "read of bank %0d row %0d: ready %b, expected %b",
            rd.req_bank,
            rd.req_row,
            rd.req_ready,
            !(rising || conflict)
            ));
      if (rd.req_ready) begin
        read_exp_t item;
        item.bank  = int'(rd.req_bank);
        item.row   = int'(rd.req_row);
        item.check = exp_mem[item.bank].exists(item.row);
        if (item.check) item.data = exp_mem[item.bank][item.row];
        read_queue.push_back(item);
        reads_accepted++;
        check(read_wait <= MAX_READ_WAIT, $sformatf(
              "read of bank %0d row %0d waited %0d cycles", item.bank, item.row, read_wait));
        if (read_wait > max_read_wait) max_read_wait = read_wait;
        read_wait = 0;
      end else begin
        refusals++;
        refused = conflict && !rising;
        if (!rising) read_wait++;
      end
    end else begin
      read_wait = 0;
    end

    refused_past     = refused;
    rule_low_past[2] = rule_low_past[1];
    rule_low_past[1] = rule_low_past[0];
    rule_low_past[0] = rule_low;
  endfunction

  function automatic void monitor_reset();
    model_reset();
    // responses of requests taken just before a reset never arrive
    read_queue.delete();
    check(!axis.tready, "TREADY high in reset");
    check(!rd.req_ready, "read port ready in reset");
    refused_past = 0;
    read_wait    = 0;
    foreach (rule_low_past[i]) rule_low_past[i] = 0;
    foreach (tready_low_window[i]) tready_low_window[i] = 0;
  endfunction

  // Cycles of accepted beats, context opens and closes, for the timing tests. A context closes
  // in cycle k when its valid flag is low from k + 1, and opens with the COMMIT of cycle C when
  // its open flag is high in C + 1.
  longint accepted_at [      $];
  longint open_seen_at[NUM_CTX];
  longint valid_low_at[NUM_CTX];
  bit     valid_past  [NUM_CTX];

  function automatic void monitor_cycles();
    if (axis.tvalid && axis.tready) accepted_at.push_back(cycle);
    for (int x = 0; x < NUM_CTX; x++) begin
      if (ctx.open[x]) open_seen_at[x] = cycle;
      if (valid_past[x] && !ctx.valid[x]) valid_low_at[x] = cycle;
      valid_past[x] = ctx.valid[x];
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      monitor_reset();
    end else begin
      monitor_events();
      monitor_response();
      monitor_rule();
      monitor_cycles();
      retire_writes();
      model_cycle();
    end
    rst_past = rst_n;
  end

  // ==========================================================================
  // Read port driver
  // ==========================================================================

  // The request is held until it is taken, as the read port requires.
  task automatic read_row(input int bank, input int row, input int gap = 0);
    rd.req_valid = 1'b1;
    rd.req_bank  = CTX_W'(bank);
    rd.req_row   = ROW_ADDR_W'(row);
    forever begin
      @(negedge clk);
      if (rd.req_ready) break;
    end
    tick();
    rd.req_valid = 1'b0;
    repeat (gap) tick();
  endtask

  function automatic void rows_of(input int bank, ref int keys[$]);
    int row;
    keys.delete();
    if (exp_mem[bank].first(row)) begin
      do keys.push_back(row); while (exp_mem[bank].next(row));
    end
  endfunction

  // Reads back every row the model holds for one bank and waits for the responses.
  task automatic read_back(input int bank);
    int rows[$];
    rows_of(bank, rows);
    foreach (rows[i]) read_row(bank, rows[i]);
    repeat (4) tick();
    check(read_queue.size() == 0, "read responses missing");
  endtask

  // ==========================================================================
  // Stream and context drivers
  // ==========================================================================

  function automatic logic [AXIS_DATA_W-1:0] random_beat();
    logic [AXIS_DATA_W-1:0] data;
    for (int word = 0; word < AXIS_DATA_W / 32; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  task automatic send_beat(input bit first, input bit last, input int carrier, input int slot,
                           input int gap = 0);
    repeat (gap) tick();
    axis_beat(axis, first, last, carrier, slot, random_beat());
    forever begin
      @(negedge clk);
      if (axis.tready) break;
    end
    tick();
    axis.tvalid = 1'b0;
  endtask

  // Beats 0 .. beats-1 of one packet, TLAST on beat last_at (-1 for none), first flag on
  // beat 0 unless headless. Without gaps TVALID stays high from beat to beat.
  task automatic send_packet(input int carrier, input int slot, input int beats, input int last_at,
                             input bit headless = 0, input int max_gap = 0);
    for (int i = 0; i < beats; i++) begin
      send_beat(i == 0 && !headless, i == last_at, carrier, slot, (max_gap > 0) ? $urandom_range(
                max_gap) : 0);
    end
  endtask

  task automatic quiet();
    repeat (5) tick();
  endtask

  task automatic set_region(input int x, input int c, input int base, input int size);
    ctx.cfg[x].region_base[c] = REGION_BASE_W'(base);
    ctx.cfg[x].region_size[c] = CCE_CNT_W'(size);
  endtask

  task automatic open_context(input int x, input int slot);
    ctx.cfg[x].slot = SLOT_W'(slot);
    ctx.open[x]     = 1'b1;
    tick();
    ctx.open[x]  = 1'b0;
    ctx.valid[x] = 1'b1;
    tick();
  endtask

  task automatic close_context(input int x);
    ctx.valid[x] = 1'b0;
    tick();
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Comparisons
  // ==========================================================================

  task automatic check_fill(input string label);
    for (int x = 0; x < NUM_CTX; x++) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        check(
            int'(fill.rows[x][c]) == exp_rows[x][c] && fill.complete[x][c] == exp_complete[x][c] &&
                  fill.truncated[x][c] == exp_trunc[x][c],
            $sformatf(
            "%s: ctx %0d carrier %0d fill rows %0d complete %0b truncated %0b, expected %0d %0b %0b",
            label,
            x,
            c,
            fill.rows[x][c],
            fill.complete[x][c],
            fill.truncated[x][c],
            exp_rows[x][c],
            exp_complete[x][c],
            exp_trunc[x][c]
            ));
      end
    end
  endtask

  task automatic check_events(input string label);
    check(
        seen_err_drop == exp_err_drop && seen_err_over == exp_err_over &&
              seen_err_trunc == exp_err_trunc && seen_dropped == exp_dropped,
        $sformatf(
        "%s: events drop %0d overrun %0d trunc %0d dropped beats %0d, expected %0d %0d %0d %0d",
        label,
        seen_err_drop,
        seen_err_over,
        seen_err_trunc,
        seen_dropped,
        exp_err_drop,
        exp_err_over,
        exp_err_trunc,
        exp_dropped
        ));
  endtask

  task automatic check_all(input string label);
    quiet();
    check_fill(label);
    check_events(label);
  endtask

  int d0, o0, t0, b0;
  int seen_d0, seen_o0, seen_t0, seen_b0;

  // Snapshot of the design's own events, for steps whose outcome the specification gives
  task automatic mark_seen();
    seen_d0 = seen_err_drop;
    seen_o0 = seen_err_over;
    seen_t0 = seen_err_trunc;
    seen_b0 = seen_dropped;
  endtask

  task automatic expect_seen(input string label, input int drop, input int over, input int trunc,
                             input int dropped);
    check(
        seen_err_drop - seen_d0 == drop && seen_err_over - seen_o0 == over &&
              seen_err_trunc - seen_t0 == trunc && seen_dropped - seen_b0 == dropped,
        $sformatf(
        "%s: design gave drop %0d overrun %0d trunc %0d dropped %0d, specification %0d %0d %0d %0d",
        label,
        seen_err_drop - seen_d0,
        seen_err_over - seen_o0,
        seen_err_trunc - seen_t0,
        seen_dropped - seen_b0,
        drop,
        over,
        trunc,
        dropped
        ));
  endtask

  task automatic expect_region(input string label, input int x, input int c, input int rows,
                               input bit complete, input bit truncated);
    check(
        int'(fill.rows[x][c]) == rows && fill.complete[x][c] == complete &&
              fill.truncated[x][c] == truncated,
        $sformatf(
        "%s: context %0d carrier %0d rows %0d complete %0b truncated %0b, expected %0d %0b %0b",
        label,
        x,
        c,
        fill.rows[x][c],
        fill.complete[x][c],
        fill.truncated[x][c],
        rows,
        complete,
        truncated
        ));
  endtask

  task automatic mark();
    d0 = exp_err_drop;
    o0 = exp_err_over;
    t0 = exp_err_trunc;
    b0 = exp_dropped;
  endtask

  // expected counts since the last mark, for directed steps
  task automatic expect_delta(input string label, input int drop, input int over, input int trunc,
                              input int dropped);
    check(
        exp_err_drop - d0 == drop && exp_err_over - o0 == over && exp_err_trunc - t0 == trunc &&
              exp_dropped - b0 == dropped,
        $sformatf(
        "%s: model counted drop %0d overrun %0d trunc %0d dropped %0d, scenario wants %0d %0d %0d %0d",
        label,
        exp_err_drop - d0,
        exp_err_over - o0,
        exp_err_trunc - t0,
        exp_dropped - b0,
        drop,
        over,
        trunc,
        dropped
        ));
  endtask

  // ==========================================================================
  // Directed tests: packets and regions
  // ==========================================================================

  // Regions of 3, 5 and 4 CCEs side by side, whose last rows are padded
  task automatic test_adjacent_regions();
    int rows;
    set_region(0, 0, 0, 3);
    set_region(0, 1, 1, 5);
    set_region(0, 2, 3, 4);
    set_region(0, 3, 4, 1);
    open_context(0, 17);
    mark();
    for (int c = 0; c < 4; c++) begin
      rows = region_row_count(0, c);
      send_packet(c, 17, rows, rows - 1, 0, 2);
    end
    check_all("adjacent regions");
    expect_delta("adjacent regions", 0, 0, 0, 0);
    check(
        exp_rows[0][0] == 21 && exp_rows[0][1] == 34 && exp_rows[0][2] == 27 && exp_rows[0][3] == 7,
        "adjacent regions: row counts differ from ceil(108 size / 16)");
    for (int c = 0; c < 4; c++) check(exp_complete[0][c], "adjacent regions: region not complete");
    read_back(0);
  endtask

  task automatic test_truncation();
    set_region(0, 4, 5, 2);
    set_region(0, 5, 6, 1);
    set_region(0, 6, 7, 1);
    open_context(0, 17);
    mark();
    // TLAST on row 6 of 14
    send_packet(4, 17, 6, 5);
    check_all("truncation");
    expect_delta("truncation", 0, 0, 1, 0);
    check(exp_trunc[0][4] && exp_rows[0][4] == 6, "truncation: model state");
    // second block for the truncated region
    mark();
    send_packet(4, 17, 14, 13);
    check_all("block after truncation");
    expect_delta("block after truncation", 0, 1, 0, 14);
    // first beat while a packet is open
    mark();
    send_packet(5, 17, 3, -1);
    send_packet(6, 17, 7, 6);
    check_all("first beat in open packet");
    expect_delta("first beat in open packet", 0, 0, 1, 0);
    check(exp_trunc[0][5] && exp_rows[0][5] == 3 && exp_complete[0][6],
          "open packet truncation: model state");
    read_back(0);
  endtask

  task automatic test_overrun();
    set_region(0, 7, 8, 1);
    open_context(0, 17);
    mark();
    send_packet(7, 17, 10, 9);
    check_all("overrun");
    expect_delta("overrun", 0, 1, 0, 3);
    check(exp_complete[0][7] && exp_rows[0][7] == 7, "overrun: region not complete");
    read_back(0);
  endtask

  task automatic test_no_slot();
    set_region(1, 0, 0, 2);
    set_region(1, 1, 2, 0);
    open_context(1, 40);
    mark();
    // no open context with slot 41
    send_packet(0, 41, 6, 5);
    check_all("no open slot");
    expect_delta("no open slot", 1, 0, 0, 6);
    // headless beats after the dropped packet
    mark();
    send_packet(0, 40, 3, -1, 1);
    check_all("headless after drop");
    expect_delta("headless after drop", 1, 0, 0, 3);
    // region of size 0
    mark();
    send_packet(1, 40, 4, 3);
    check_all("size 0 region");
    expect_delta("size 0 region", 1, 0, 0, 4);
    // resynchronised packet
    mark();
    send_packet(0, 40, 14, 13);
    check_all("packet after drop");
    expect_delta("packet after drop", 0, 0, 0, 0);
    check(exp_complete[1][0], "packet after drop not complete");
    read_back(1);
  endtask

  // One-beat packets: a truncation into an empty region, then an overrun, a drop and a
  // one-beat packet that truncates an open one
  task automatic test_one_beat_packets();
    close_context(0);
    set_region(0, 0, 0, 1);
    set_region(0, 1, 1, 2);
    set_region(0, 2, 2, 1);
    open_context(0, 21);
    mark();
    send_packet(0, 21, 1, 0);
    check_all("one-beat packet into an empty region");
    expect_delta("one-beat packet into an empty region", 0, 0, 1, 0);
    check(exp_trunc[0][0] && exp_rows[0][0] == 1, "one-beat packet: region not truncated at 1 row");
    mark();
    send_packet(0, 21, 1, 0);
    check_all("one-beat packet into a used region");
    expect_delta("one-beat packet into a used region", 0, 1, 0, 1);
    mark();
    send_packet(1, 22, 1, 0);
    check_all("one-beat packet without an open slot");
    expect_delta("one-beat packet without an open slot", 1, 0, 0, 1);
    mark();
    send_packet(1, 21, 4, -1);
    send_packet(2, 21, 1, 0);
    check_all("one-beat packet in an open packet");
    expect_delta("one-beat packet in an open packet", 0, 0, 1, 0);
    check(exp_trunc[0][1] && exp_rows[0][1] == 4 && exp_trunc[0][2] && exp_rows[0][2] == 1,
          "one-beat packet in an open packet: model state");
    one_beat_packets += 4;
    read_back(0);
  endtask

  // Reset in mid-packet, then the rest of the old packet and a fresh one
  task automatic test_reset_resync();
    set_region(1, 2, 4, 4);
    mark();
    send_packet(2, 40, 10, -1);
    quiet();
    // the source keeps the next beat of the packet waiting through reset
    mark();
    fork
      do_reset(6);
      begin
        tick();
        send_beat(0, 0, 2, 40);
      end
    join
    send_packet(2, 40, 16, 15, 1);
    check_all("old packet tail after reset");
    expect_delta("old packet tail after reset", 0, 0, 0, 17);
    check(exp_rows[1][2] == 0, "old packet tail written");
    mark();
    send_packet(2, 40, 27, 26);
    check_all("packet after reset");
    expect_delta("packet after reset", 0, 0, 0, 0);
    check(exp_complete[1][2], "packet after reset not complete");
    read_back(1);
  endtask

  // A beat and a read held through reset both go in the first cycle after the one in which
  // reset rises.
  task automatic test_reset_first_cycle();
    longint reset_end;
    longint beat_at;
    longint read_at;
    int     keys      [$];
    beat_at = -1;
    read_at = -1;
    rows_of(1, keys);
    rst_n = 1'b0;
    axis.tvalid = 1'b1;
    axis.tuser = '0;
    axis.tuser[TUSER_FIRST_BIT] = 1'b1;
    axis.tuser[TUSER_SLOT_LSB+:SLOT_W] = SLOT_W'(40);
    axis.tuser[TUSER_CARRIER_LSB+:CARRIER_W] = CARRIER_W'(5);
    axis.tlast = 1'b0;
    axis.tdata = random_beat();
    rd.req_valid = 1'b1;
    rd.req_bank = CTX_W'(1);
    rd.req_row = ROW_ADDR_W'(keys[0]);
    set_region(1, 5, 10, 1);
    repeat (4) tick();
    rst_n = 1'b1;
    reset_end = cycle;
    fork
      begin
        forever begin
          @(negedge clk);
          if (axis.tready) break;
        end
        beat_at = cycle;
        tick();
        axis.tvalid = 1'b0;
      end
      begin
        forever begin
          @(negedge clk);
          if (rd.req_ready) break;
        end
        read_at = cycle;
        tick();
        rd.req_valid = 1'b0;
      end
    join
    check(beat_at == reset_end + 1, $sformatf(
          "beat after reset taken %0d cycles after reset rose", beat_at - reset_end));
    check(read_at == reset_end + 1, $sformatf(
          "read after reset taken %0d cycles after reset rose", read_at - reset_end));
    send_packet(5, 40, 6, 5, 1);
    check_all("first cycle after reset");
    check(exp_complete[1][5], "packet started in the first cycle after reset not complete");
    check(reads_checked > 0, "read after reset not compared");
  endtask

  task automatic test_open_clears();
    int rows_before;
    rows_before = exp_rows[1][0];
    open_context(0, 18);
    check_all("open clears");
    for (int c = 0; c < NUM_CARRIERS; c++)
      check(exp_rows[0][c] == 0, "open did not clear context 0");
    check(exp_rows[1][0] == rows_before, "open of context 0 changed context 1");
    // a context reopened under an open packet drops the rest of it
    set_region(0, 0, 0, 2);
    mark();
    send_packet(0, 18, 4, -1);
    quiet();
    open_context(0, 19);
    send_packet(0, 18, 10, 9, 1);
    check_all("reopen mid-packet");
    expect_delta("reopen mid-packet", 0, 0, 0, 10);
    // a closed context drops the rest of it
    set_region(0, 1, 1, 2);
    send_packet(1, 19, 4, -1);
    quiet();
    close_context(0);
    mark();
    send_packet(1, 19, 10, 9, 1);
    check_all("close mid-packet");
    expect_delta("close mid-packet", 0, 0, 0, 10);
    open_context(0, 19);
  endtask

  // Commits while beats stream without a gap: of the other context, which leaves the packet
  // alone, and of the packet's own context, which ends it within the stages.
  task automatic test_commit_during_write();
    int stop;
    close_context(0);
    close_context(1);
    set_region(0, 0, 0, 40);
    set_region(1, 0, 0, 40);
    open_context(0, 70);
    open_context(1, 71);
    quiet();
    mark();
    stop = 0;
    fork
      send_packet(0, 70, 270, 269);
      begin
        repeat (60) tick();
        open_context(1, 72);
        commits_in_write++;
      end
    join
    check_all("commit of the other context during a write");
    expect_delta("commit of the other context during a write", 0, 0, 0, 0);
    check(exp_complete[0][0] && exp_rows[0][0] == 270, "packet disturbed by the other commit");
    close_context(0);
    open_context(0, 73);
    mark();
    fork
      send_packet(0, 73, 270, 269);
      begin
        for (int delay = 80; delay < 84; delay++) begin
          repeat (delay) tick();
          open_context(0, 73);
          commits_in_write++;
        end
      end
    join
    check_all("commit of the packet's context during a write");
    check(!exp_complete[0][0] && exp_dropped - b0 > 0, "packet not ended by its own commit");
    read_back(0);
    read_back(1);
  endtask

  // ==========================================================================
  // Directed tests: context timing and packet ends
  // ==========================================================================

  // A first beat accepted in the COMMIT's own cycle C finds no open context, one accepted in
  // C + 1 is stored.
  task automatic test_commit_edge(input int offset);
    string  label;
    longint commit_cycle;
    label = $sformatf("first beat in C + %0d", offset);
    close_context(0);
    set_region(0, 3, 0, 2);
    quiet();
    mark();
    mark_seen();
    accepted_at.delete();
    fork
      begin
        tick();
        ctx.cfg[0].slot = SLOT_W'(90 + offset);
        ctx.open[0]     = 1'b1;
        tick();
        ctx.open[0]  = 1'b0;
        ctx.valid[0] = 1'b1;
      end
      begin
        repeat (offset) tick();
        send_packet(3, 90 + offset, 5, -1);
      end
    join
    check_all(label);
    commit_cycle = open_seen_at[0] - 1;
    check(accepted_at.size() == 5 && accepted_at[0] == commit_cycle + offset, $sformatf(
          "%s: first beat taken in C + %0d", label, accepted_at[0] - commit_cycle));
    if (offset == 0) begin
      expect_seen(label, 1, 0, 0, 5);
      expect_region(label, 0, 3, 0, 0, 0);
    end else begin
      expect_seen(label, 0, 0, 0, 0);
      expect_region(label, 0, 3, 5, 0, 0);
    end
  endtask

  // A packet streams without a gap from cycle s, and the context closes in cycle
  // k = s + close_after. Beats taken up to k - 2 are stored, later ones are dropped, with
  // STREAM_DROP only when the first beat is among them.
  task automatic test_close_edge(input int close_after);
    string  label;
    longint close_cycle;
    int     stored;
    int     beats;
    beats = 8;
    label = $sformatf("close %0d cycles after the first beat", close_after);
    close_context(0);
    set_region(0, 4, 4, 2);
    open_context(0, 95 + close_after);
    quiet();
    mark();
    mark_seen();
    accepted_at.delete();
    fork
      begin
        repeat (close_after + 1) tick();
        ctx.valid[0] = 1'b0;
      end
      send_packet(4, 95 + close_after, beats, -1);
    join
    check_all(label);
    close_cycle = valid_low_at[0] - 1;
    check(accepted_at.size() == beats && accepted_at[0] == close_cycle - close_after, $sformatf(
          "%s: first beat taken in k - %0d", label, close_cycle - accepted_at[0]));
    stored = 0;
    foreach (accepted_at[i]) if (accepted_at[i] <= close_cycle - 2) stored++;
    check(stored == ((close_after >= 2) ? close_after - 1 : 0), $sformatf(
          "%s: %0d beats before k - 1, the test missed its cycles", label, stored));
    if (stored == 0) begin
      expect_seen(label, 1, 0, 0, beats);
    end else begin
      expect_seen(label, 0, 0, 0, beats - stored);
    end
    expect_region(label, 0, 4, stored, 0, 0);
  endtask

  // A first beat after a region filled without TLAST is no truncation. After a dropped
  // one-beat packet the stream is idle, so a beat without the first-beat flag raises
  // STREAM_DROP and drops its own packet up to its TLAST, and so on after reset.
  task automatic test_packet_ends();
    close_context(0);
    set_region(0, 5, 8, 1);
    set_region(0, 6, 9, 1);
    open_context(0, 98);
    quiet();
    mark();
    mark_seen();
    send_packet(5, 98, 7, -1);
    send_packet(6, 98, 7, 6);
    check_all("first beat after a complete region");
    expect_seen("first beat after a complete region", 0, 0, 0, 0);
    expect_region("first beat after a complete region", 0, 5, 7, 1, 0);
    expect_region("packet after a complete region", 0, 6, 7, 1, 0);

    mark_seen();
    send_packet(7, 99, 1, 0);
    send_packet(7, 98, 3, -1, 1);
    send_packet(7, 98, 2, 1, 1);
    check_all("headless beats after a dropped one-beat packet");
    expect_seen("headless beats after a dropped one-beat packet", 2, 0, 0, 6);
    mark_seen();
    send_packet(7, 98, 2, 1, 1);
    check_all("headless packet after a headless packet");
    expect_seen("headless packet after a headless packet", 1, 0, 0, 2);

    mark_seen();
    do_reset(2);
    send_packet(7, 98, 2, 1, 1);
    send_packet(7, 98, 1, 0, 1);
    check_all("headless beats after reset");
    expect_seen("headless beats after reset", 1, 0, 0, 3);
    open_context(0, 98);
  endtask

  // ==========================================================================
  // Directed tests: buffer sharing
  // ==========================================================================

  // Reads of another segment or the other bank never wait, reads of the written segment do.
  task automatic test_read_segments(input int read_bank, input int read_base,
                                    input bit expect_wait);
    int refusals0;
    int written0;
    int stop;
    close_context(0);
    set_region(0, 2, 2, 32);
    open_context(0, 19);
    quiet();
    refusals0 = refusals;
    written0  = exp_written_rows;
    stop      = 0;
    fork
      begin
        send_packet(2, 19, 216, 215);
        stop = 1;
      end
      begin
        while (!stop) read_row(read_bank, read_base + $urandom_range(100));
      end
    join
    check_all("read segments");
    check(exp_written_rows - written0 == 216, "read segments: rows not written");
    if (expect_wait) begin
      check(refusals > refusals0, "reads of the written segment never waited");
    end else begin
      check(refusals == refusals0, $sformatf(
            "reads of bank %0d from row %0d waited %0d times",
            read_bank,
            read_base,
            refusals - refusals0
            ));
    end
    read_back(0);
  endtask

  // A demapper that never pauses fills four regions of one bank while a reader follows the
  // fill level inside the segments being written. Every read must be taken within the
  // rule's wait, and the stream must keep three beats in four cycles.
  task automatic test_gapless_demapper(input int reader_gap);
    int     stop;
    int     beats;
    int     reads0;
    int     lows0;
    int     refusals0;
    longint start;
    longint finish;
    close_context(0);
    set_region(0, 0, 0, 16);
    set_region(0, 1, 4, 16);
    set_region(0, 2, 8, 32);
    set_region(0, 3, 16, 40);
    for (int c = 4; c < NUM_CARRIERS; c++) set_region(0, c, 0, 0);
    open_context(0, 23);
    quiet();
    reads0    = reads_accepted;
    lows0     = rule_lows;
    refusals0 = refusals;
    beats     = 0;
    for (int c = 0; c < 4; c++) beats += region_row_count(0, c);
    stop  = 0;
    start = cycle;
    fork
      begin
        for (int c = 0; c < 4; c++) begin
          send_packet(c, 23, region_row_count(0, c), region_row_count(0, c) - 1);
        end
        finish = cycle;
        stop   = 1;
      end
      begin
        // wait for the first rows, then read the newest rows the fill level counts
        wait (fill.rows[0][0] > 4);
        while (!stop) begin
          int c;
          int newest;
          c = 0;
          for (int i = 0; i < 4; i++) if (fill.rows[0][i] != 0) c = i;
          newest = region_base_row(0, c) + int'(fill.rows[0][c]);
          read_row(0, newest - 1 - $urandom_range(3), reader_gap);
        end
      end
    join
    check_all("gapless demapper");
    check(exp_complete[0][0] && exp_complete[0][1] && exp_complete[0][2] && exp_complete[0][3],
          "gapless demapper: regions not complete");
    check(finish - start <= beats + (beats + 2) / 3 + 2, $sformatf(
          "gapless demapper: %0d beats took %0d cycles", beats, finish - start));
    check(rule_lows > lows0 && refusals > refusals0,
          "gapless demapper: no read waited, the test missed the sharing rule");
    // the reader holds a request in all but its gap cycles, so it gets one row per
    // (wait + 1 + gap) cycles at worst
    check(reads_accepted - reads0 >= (finish - start) / (MAX_READ_WAIT + 1 + reader_gap) - 2,
          $sformatf(
          "gapless demapper: %0d reads in %0d cycles", reads_accepted - reads0, finish - start));
    $display(
        "gapless demapper, reader gap %0d: %0d beats in %0d cycles, %0d reads, %0d TREADY lows",
        reader_gap, beats, finish - start, reads_accepted - reads0, rule_lows - lows0);
    read_back(0);
  endtask

  // Reset in the middle of a gapless stream and of reads of the written segment. The stream
  // and the reader go on through reset, and the reads that follow are compared again.
  task automatic test_reset_mid_traffic();
    int stop;
    close_context(1);
    set_region(1, 0, 0, 40);
    set_region(1, 1, 10, 40);
    open_context(1, 31);
    quiet();
    stop = 0;
    fork
      begin
        send_packet(0, 31, 270, 269);
        send_packet(1, 31, 270, 269);
        stop = 1;
      end
      begin
        repeat (150) tick();
        do_reset(3);
      end
      begin
        wait (fill.rows[1][0] > 4);
        while (!stop) begin
          int keys[$];
          rows_of(1, keys);
          read_row(1, (keys.size() > 0) ? keys[$] : 0);
        end
      end
    join
    check_all("reset mid-traffic");
    check(exp_rows[1][0] == 0 && exp_complete[1][1], "reset mid-traffic: fill levels");
    read_back(1);
  endtask

  // ==========================================================================
  // Random test
  // ==========================================================================

  task automatic random_layout(input int x);
    int base;
    base = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      int size;
      size = ($urandom_range(9) == 0) ? 0 : $urandom_range(1, 24);
      // region units are 4 CCEs, so the next base follows ceil(size / 4)
      set_region(x, c, base, size);
      base += (size + 3) / 4 + $urandom_range(1);
    end
  endtask

  task automatic random_packet();
    int x, c, slot, rows, beats, last_at, kind;
    x = $urandom_range(NUM_CTX - 1);
    c = $urandom_range(NUM_CARRIERS - 1);
    // mostly regions not yet written, so that most packets land
    for (int tries = 0; tries < 8 && $urandom_range(3) != 0; tries++) begin
      if (exp_rows[x][c] == 0 && !exp_complete[x][c] && !exp_trunc[x][c]) break;
      x = $urandom_range(NUM_CTX - 1);
      c = $urandom_range(NUM_CARRIERS - 1);
    end
    slot = ($urandom_range(7) == 0) ? int'(ctx.cfg[x].slot) + 1 : int'(ctx.cfg[x].slot);
    rows = region_row_count(x, c);
    if (rows == 0) rows = 5;
    kind = $urandom_range(9);
    case (kind)
      0: begin
        beats   = $urandom_range(1, rows);
        last_at = beats - 1;
      end
      1: begin
        beats   = rows + $urandom_range(1, 4);
        last_at = beats - 1;
      end
      2: begin
        beats   = $urandom_range(1, rows);
        last_at = -1;
      end
      3: begin
        beats   = rows;
        last_at = -1;
      end
      default: begin
        beats   = rows;
        last_at = rows - 1;
      end
    endcase
    if (beats == 1) one_beat_packets++;
    send_packet(c, slot, beats, last_at, $urandom_range(15) == 0, $urandom_range(1) ? 3 : 0);
  endtask

  task automatic random_test(input int packets);
    int stop;
    close_context(0);
    close_context(1);
    random_layout(0);
    random_layout(1);
    open_context(0, 60);
    open_context(1, 61);
    stop = 0;
    fork
      begin
        for (int p = 0; p < packets; p++) begin
          random_packet();
          if ($urandom_range(20) == 0) begin
            int x;
            quiet();
            x = $urandom_range(NUM_CTX - 1);
            close_context(x);
            random_layout(x);
            open_context(x, int'(ctx.cfg[x].slot) + 2);
          end
          if ($urandom_range(80) == 0) begin
            quiet();
            do_reset($urandom_range(1, 3));
          end
        end
        stop = 1;
      end
      begin
        while (!stop) begin
          int bank;
          int keys [$];
          bank = $urandom_range(NUM_CTX - 1);
          rows_of(bank, keys);
          if (keys.size() > 0) begin
            read_row(bank, keys[$urandom_range(keys.size()-1)]);
          end else begin
            tick();
          end
          repeat ($urandom_range(3)) tick();
        end
      end
    join
    check_all("random");
    read_back(0);
    read_back(1);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n    = 1'b0;
    rst_past = 1'b0;
    axis_idle(axis);
    ctx.open         = '0;
    ctx.valid        = '0;
    ctx.cfg          = '0;
    ctx.close        = '0;
    rd.req_valid     = 1'b0;
    rd.req_bank      = '0;
    rd.req_row       = '0;
    exp_err_drop     = 0;
    exp_err_over     = 0;
    exp_err_trunc    = 0;
    exp_dropped      = 0;
    exp_written_rows = 0;
    seen_err_drop    = 0;
    seen_err_over    = 0;
    seen_err_trunc   = 0;
    seen_dropped     = 0;
    one_beat_packets = 0;
    commits_in_write = 0;
    reads_checked    = 0;
    reads_skipped    = 0;
    reads_accepted   = 0;
    refusals         = 0;
    rule_lows        = 0;
    read_wait        = 0;
    max_read_wait    = 0;
    refused_past     = 0;
    model_reset();

    repeat (5) tick();
    rst_n = 1'b1;
    repeat (3) tick();
    // beats before any first beat are discarded
    mark();
    send_packet(0, 17, 3, 2, 1);
    check_all("beats before the first packet");
    expect_delta("beats before the first packet", 0, 0, 0, 3);

    test_adjacent_regions();
    test_truncation();
    test_overrun();
    test_no_slot();
    test_reset_resync();
    test_reset_first_cycle();
    test_open_clears();
    test_one_beat_packets();
    test_commit_during_write();
    test_commit_edge(0);
    test_commit_edge(1);
    for (int after = 0; after <= 6; after++) test_close_edge(after);
    test_packet_ends();
    test_read_segments(0, 3000, 0);
    test_read_segments(1, 100, 0);
    test_read_segments(0, 54, 1);
    test_gapless_demapper(1);
    test_gapless_demapper(0);
    test_reset_mid_traffic();
    random_test(400);

    $display("softbuf: %0d rows written, %0d reads compared, %0d reads not compared, %0d refusals",
             exp_written_rows, reads_checked, reads_skipped, refusals);
    $display("softbuf: %0d TREADY lows by the sharing rule, longest read wait %0d cycles",
             rule_lows, max_read_wait);
    $display("softbuf: %0d one-beat packets, %0d commits during a stream write", one_beat_packets,
             commits_in_write);
    $display("softbuf: events drop %0d overrun %0d trunc %0d dropped beats %0d", seen_err_drop,
             seen_err_over, seen_err_trunc, seen_dropped);
    check(reads_checked >= 1000, "too few reads compared");
    check(one_beat_packets >= 4 && commits_in_write >= 2, "coverage items not reached");
    $display("softbuf: %0d cycles", cycle);
    report.finish();
  end

endmodule
