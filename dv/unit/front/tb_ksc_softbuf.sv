// ----------------------------------------------------------------------------
// tb_ksc_softbuf.sv : soft-bit buffer unit testbench
// ----------------------------------------------------------------------------

module tb_ksc_softbuf;
  import ksc_pkg::*;

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================

  // The testbench drives one time unit after a rising edge and samples at the falling edge,
  // so a value sampled at a falling edge is the one the design takes at the next rising edge.
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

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

  int unsigned seed;
  int          cycle;
  int          errors;

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  function automatic void fail(input string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endfunction

  always @(posedge clk) cycle++;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef enum {
    M_DISCARD,
    M_IDLE,
    M_WRITE,
    M_FULL
  } model_state_e;

  typedef logic [ROW_W-1:0] row_t;

  row_t         exp_mem           [NUM_CTX][int];
  int           exp_written       [NUM_CTX][int];
  int           exp_rows          [NUM_CTX][NUM_CARRIERS];
  bit           exp_complete      [NUM_CTX][NUM_CARRIERS];
  bit           exp_trunc         [NUM_CTX][NUM_CARRIERS];
  int           exp_err_drop;
  int           exp_err_over;
  int           exp_err_trunc;
  int           exp_dropped;
  int           exp_written_beats;
  model_state_e m_state;
  int           m_ctx;
  int           m_carrier;
  int           m_row;
  int           m_left;

  int           seen_err_drop;
  int           seen_err_over;
  int           seen_err_trunc;
  int           seen_dropped;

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

  function automatic void model_reset();
    foreach (exp_rows[x, c]) begin
      exp_rows[x][c]     = 0;
      exp_complete[x][c] = 0;
      exp_trunc[x][c]    = 0;
    end
    m_state = M_DISCARD;
  endfunction

  function automatic void model_open(input int x);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      exp_rows[x][c]     = 0;
      exp_complete[x][c] = 0;
      exp_trunc[x][c]    = 0;
    end
    if ((m_state == M_WRITE || m_state == M_FULL) && m_ctx == x) m_state = M_DISCARD;
  endfunction

  function automatic void model_close(input int x);
    if ((m_state == M_WRITE || m_state == M_FULL) && m_ctx == x) m_state = M_DISCARD;
  endfunction

  function automatic void model_write(input int x, input int row, input row_t data);
    exp_mem[x][row]     = data;
    exp_written[x][row] = cycle;
    exp_written_beats++;
  endfunction

  function automatic void model_beat(input logic [AXIS_DATA_W-1:0] data, input bit first,
                                     input bit last, input int carrier, input int slot);
    row_t row;
    bit   trunc_event;
    row         = clamp_row(data);
    trunc_event = 0;
    if (first) begin
      int x;
      if (m_state == M_WRITE) begin
        exp_trunc[m_ctx][m_carrier] = 1;
        trunc_event                 = 1;
      end
      x = -1;
      for (int i = NUM_CTX - 1; i >= 0; i--) begin
        if (ctx.valid[i] && ctx.cfg[i].slot == slot) x = i;
      end
      if (x < 0 || ctx.cfg[x].region_size[carrier] == 0 || region_base_row(
              x, carrier
          ) + region_row_count(
              x, carrier
          ) > BANK_ROWS) begin
        exp_err_drop++;
        exp_dropped++;
        m_state = last ? M_IDLE : M_DISCARD;
      end else if (exp_rows[x][carrier] != 0 || exp_complete[x][carrier] || exp_trunc[x][carrier]) begin
        exp_err_over++;
        exp_dropped++;
        m_state = last ? M_IDLE : M_DISCARD;
      end else begin
        m_ctx     = x;
        m_carrier = carrier;
        m_row     = region_base_row(x, carrier);
        m_left    = region_row_count(x, carrier);
        model_write(x, m_row, row);
        exp_rows[x][carrier] = 1;
        m_row++;
        m_left--;
        if (m_left == 0) begin
          exp_complete[x][carrier] = 1;
          m_state = last ? M_IDLE : M_FULL;
        end else if (last) begin
          exp_trunc[x][carrier] = 1;
          trunc_event = 1;
          m_state = M_IDLE;
        end else begin
          m_state = M_WRITE;
        end
      end
    end else begin
      case (m_state)
        M_WRITE: begin
          model_write(m_ctx, m_row, row);
          exp_rows[m_ctx][m_carrier]++;
          m_row++;
          m_left--;
          if (m_left == 0) begin
            exp_complete[m_ctx][m_carrier] = 1;
            m_state = last ? M_IDLE : M_FULL;
          end else if (last) begin
            exp_trunc[m_ctx][m_carrier] = 1;
            trunc_event = 1;
            m_state = M_IDLE;
          end
        end
        M_FULL: begin
          exp_err_over++;
          exp_dropped++;
          m_state = last ? M_IDLE : M_DISCARD;
        end
        M_IDLE: begin
          exp_err_drop++;
          exp_dropped++;
          m_state = last ? M_IDLE : M_DISCARD;
        end
        default: begin
          exp_dropped++;
          m_state = last ? M_IDLE : M_DISCARD;
        end
      endcase
    end
    if (trunc_event) exp_err_trunc++;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  logic [NUM_CTX-1:0] valid_seen;

  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (axis.tready) fail("TREADY high in reset");
      if (rd.req_ready) fail("read port ready in reset");
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx.open[x]) model_open(x);
        if (!ctx.valid[x] && valid_seen[x]) model_close(x);
      end
      if (axis.tvalid && axis.tready) begin
        model_beat(axis.tdata, axis.tuser[TUSER_FIRST_BIT], axis.tlast,
                   int'(axis.tuser[TUSER_CARRIER_LSB+:CARRIER_W]),
                   int'(axis.tuser[TUSER_SLOT_LSB+:SLOT_W]));
      end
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
    end
    valid_seen = ctx.valid;
  end

  // ==========================================================================
  // Read port driver and checker
  // ==========================================================================

  typedef struct {
    bit   check;
    int   bank;
    int   row;
    row_t data;
  } read_exp_t;

  read_exp_t read_queue    [$];
  int        reads_checked;
  int        reads_skipped;
  int        refusals;

  always @(negedge clk) begin
    // responses of requests taken just before a reset never arrive
    if (!rst_n) read_queue.delete();
    if (rst_n && rd.req_valid) begin
      if (rd.req_ready) begin
        read_exp_t expect_item;
        expect_item.bank = int'(rd.req_bank);
        expect_item.row = int'(rd.req_row);
        // a row whose write may still be in the pipeline is read but not compared
        expect_item.check = exp_mem[expect_item.bank].exists(expect_item.row) &&
            (cycle - exp_written[expect_item.bank][expect_item.row] >= 4);
        if (expect_item.check) expect_item.data = exp_mem[expect_item.bank][expect_item.row];
        read_queue.push_back(expect_item);
      end else begin
        refusals++;
      end
    end
    if (rst_n && rd.rsp_valid) begin
      read_exp_t got;
      if (read_queue.size() == 0) begin
        fail("read response without request");
      end else begin
        got = read_queue.pop_front();
        if (got.check) begin
          reads_checked++;
          if (rd.rsp_data !== got.data) begin
            fail($sformatf(
                 "bank %0d row %0d read %h expected %h", got.bank, got.row, rd.rsp_data, got.data));
          end
        end else begin
          reads_skipped++;
        end
      end
    end
  end

  task automatic read_row(input int bank, input int row);
    rd.req_valid = 1'b1;
    rd.req_bank  = CTX_W'(bank);
    rd.req_row   = ROW_ADDR_W'(row);
    forever begin
      @(negedge clk);
      if (rd.req_ready) break;
    end
    tick();
    rd.req_valid = 1'b0;
  endtask

  // Reads back every row the model holds for one bank and waits for the responses.
  function automatic void rows_of(input int bank, ref int keys[$]);
    int row;
    keys.delete();
    if (exp_mem[bank].first(row)) begin
      do keys.push_back(row); while (exp_mem[bank].next(row));
    end
  endfunction

  task automatic read_back(input int bank);
    int rows[$];
    rows_of(bank, rows);
    foreach (rows[i]) read_row(bank, rows[i]);
    repeat (4) tick();
    if (read_queue.size() != 0) fail("read responses missing");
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
    axis.tvalid                              = 1'b1;
    axis.tdata                               = random_beat();
    axis.tkeep                               = '1;
    axis.tlast                               = last;
    axis.tuser                               = '0;
    axis.tuser[TUSER_FIRST_BIT]              = first;
    axis.tuser[TUSER_CARRIER_LSB+:CARRIER_W] = CARRIER_W'(carrier);
    axis.tuser[TUSER_SLOT_LSB+:SLOT_W]       = SLOT_W'(slot);
    forever begin
      @(negedge clk);
      if (axis.tready) break;
    end
    tick();
    axis.tvalid = 1'b0;
  endtask

  // Beats 0 .. beats-1 of one packet, TLAST on beat last_at (-1 for none), first flag on
  // beat 0 unless headless.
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
        if (int'(fill.rows[x][c]) != exp_rows[x][c] || fill.complete[x][c] != exp_complete[x][c] ||
            fill.truncated[x][c] != exp_trunc[x][c]) begin
          fail($sformatf(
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
    end
  endtask

  task automatic check_events(input string label);
    if (seen_err_drop != exp_err_drop || seen_err_over != exp_err_over || seen_err_trunc != exp_err_trunc ||
        seen_dropped != exp_dropped) begin
      fail($sformatf(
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
    end
  endtask

  task automatic check_all(input string label);
    quiet();
    check_fill(label);
    check_events(label);
  endtask

  // expected counts relative to a starting point, for directed steps
  task automatic expect_delta(input string label, input int drop0, input int over0,
                              input int trunc0, input int dropped0, input int drop, input int over,
                              input int trunc, input int dropped);
    if (exp_err_drop - drop0 != drop || exp_err_over - over0 != over || exp_err_trunc - trunc0 != trunc ||
        exp_dropped - dropped0 != dropped) begin
      fail($sformatf(
           "%s: model counted drop %0d overrun %0d trunc %0d dropped %0d, scenario wants %0d %0d %0d %0d",
           label,
           exp_err_drop - drop0,
           exp_err_over - over0,
           exp_err_trunc - trunc0,
           exp_dropped - dropped0,
           drop,
           over,
           trunc,
           dropped
           ));
    end
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  int d0, o0, t0, b0;

  task automatic mark();
    d0 = exp_err_drop;
    o0 = exp_err_over;
    t0 = exp_err_trunc;
    b0 = exp_dropped;
  endtask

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
    expect_delta("adjacent regions", d0, o0, t0, b0, 0, 0, 0, 0);
    if (exp_rows[0][0] != 21 || exp_rows[0][1] != 34 || exp_rows[0][2] != 27 || exp_rows[0][3] != 7) begin
      fail("adjacent regions: row counts differ from ceil(108 size / 16)");
    end
    for (int c = 0; c < 4; c++) begin
      if (!exp_complete[0][c]) fail("adjacent regions: region not complete");
    end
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
    expect_delta("truncation", d0, o0, t0, b0, 0, 0, 1, 0);
    if (!exp_trunc[0][4] || exp_rows[0][4] != 6) fail("truncation: model state");
    // second block for the truncated region
    mark();
    send_packet(4, 17, 14, 13);
    check_all("block after truncation");
    expect_delta("block after truncation", d0, o0, t0, b0, 0, 1, 0, 14);
    // first beat while a packet is open
    mark();
    send_packet(5, 17, 3, -1);
    send_packet(6, 17, 7, 6);
    check_all("first beat in open packet");
    expect_delta("first beat in open packet", d0, o0, t0, b0, 0, 0, 1, 0);
    if (!exp_trunc[0][5] || exp_rows[0][5] != 3 || !exp_complete[0][6])
      fail("open packet truncation: model state");
    read_back(0);
  endtask

  task automatic test_overrun();
    set_region(0, 7, 8, 1);
    open_context(0, 17);
    mark();
    send_packet(7, 17, 10, 9);
    check_all("overrun");
    expect_delta("overrun", d0, o0, t0, b0, 0, 1, 0, 3);
    if (!exp_complete[0][7] || exp_rows[0][7] != 7) fail("overrun: region not complete");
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
    expect_delta("no open slot", d0, o0, t0, b0, 1, 0, 0, 6);
    // headless beats after the dropped packet
    mark();
    send_packet(0, 40, 3, -1, 1);
    check_all("headless after drop");
    expect_delta("headless after drop", d0, o0, t0, b0, 1, 0, 0, 3);
    // region of size 0
    mark();
    send_packet(1, 40, 4, 3);
    check_all("size 0 region");
    expect_delta("size 0 region", d0, o0, t0, b0, 1, 0, 0, 4);
    // resynchronised packet
    mark();
    send_packet(0, 40, 14, 13);
    check_all("packet after drop");
    expect_delta("packet after drop", d0, o0, t0, b0, 0, 0, 0, 0);
    if (!exp_complete[1][0]) fail("packet after drop not complete");
    read_back(1);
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
    expect_delta("old packet tail after reset", d0, o0, t0, b0, 0, 0, 0, 17);
    if (exp_rows[1][2] != 0) fail("old packet tail written");
    mark();
    send_packet(2, 40, 27, 26);
    check_all("packet after reset");
    expect_delta("packet after reset", d0, o0, t0, b0, 0, 0, 0, 0);
    if (!exp_complete[1][2]) fail("packet after reset not complete");
    read_back(1);
  endtask

  task automatic test_reset_first_cycle();
    int accepted_at;
    int reset_end;
    accepted_at = -1;
    rst_n = 1'b0;
    axis.tvalid = 1'b1;
    axis.tuser = '0;
    axis.tuser[TUSER_FIRST_BIT] = 1'b1;
    axis.tuser[TUSER_SLOT_LSB+:SLOT_W] = SLOT_W'(40);
    axis.tuser[TUSER_CARRIER_LSB+:CARRIER_W] = CARRIER_W'(5);
    axis.tlast = 1'b0;
    axis.tdata = random_beat();
    set_region(1, 5, 10, 1);
    repeat (4) tick();
    rst_n = 1'b1;
    reset_end = cycle;
    forever begin
      @(negedge clk);
      if (axis.tready) break;
    end
    accepted_at = cycle;
    tick();
    axis.tvalid = 1'b0;
    // No transfer in the cycle reset rises, the first beat goes in the cycle after
    if (accepted_at != reset_end + 1)
      fail($sformatf("beat after reset taken %0d cycles after reset rose", accepted_at - reset_end));
    send_packet(5, 40, 6, 5, 1);
    check_all("first cycle after reset");
    if (!exp_complete[1][5]) fail("packet started in the first cycle after reset not complete");
  endtask

  task automatic test_open_clears();
    int rows_before;
    rows_before = exp_rows[1][0];
    open_context(0, 18);
    check_all("open clears");
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (exp_rows[0][c] != 0) fail("open did not clear context 0");
    end
    if (exp_rows[1][0] != rows_before) fail("open of context 0 changed context 1");
    // a context reopened under an open packet drops the rest of it
    set_region(0, 0, 0, 2);
    mark();
    send_packet(0, 18, 4, -1);
    quiet();
    open_context(0, 19);
    send_packet(0, 18, 10, 9, 1);
    check_all("reopen mid-packet");
    expect_delta("reopen mid-packet", d0, o0, t0, b0, 0, 0, 0, 10);
    // a closed context drops the rest of it
    set_region(0, 1, 1, 2);
    send_packet(1, 19, 4, -1);
    quiet();
    close_context(0);
    mark();
    send_packet(1, 19, 10, 9, 1);
    check_all("close mid-packet");
    expect_delta("close mid-packet", d0, o0, t0, b0, 0, 0, 0, 10);
    open_context(0, 19);
  endtask

  // Reads of bank 0 wait exactly one cycle per row the stream writes there, reads of bank 1 none.
  task automatic test_read_refusal(input int read_bank);
    int refusals0;
    int written0;
    int stop;
    close_context(0);
    set_region(0, 2, 2, 32);
    open_context(0, 19);
    quiet();
    refusals0 = refusals;
    written0  = exp_written_beats;
    stop      = 0;
    fork
      send_packet(2, 19, 216, 215);
      begin
        while (!stop) read_row(read_bank, 3000 + $urandom_range(100));
      end
      begin
        repeat (240) tick();
        stop = 1;
      end
    join
    quiet();
    check_all("read refusal");
    if (exp_written_beats - written0 != 216) fail("read refusal: rows not written");
    if (read_bank == 0 && refusals - refusals0 != 216) begin
      fail($sformatf(
           "reads of the written bank refused %0d times for 216 rows", refusals - refusals0));
    end
    if (read_bank == 1 && refusals != refusals0) fail("reads of the other bank refused");
    read_back(0);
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
    errors            = 0;
    cycle             = 0;
    rst_n             = 1'b0;
    axis.tvalid       = 1'b0;
    axis.tdata        = '0;
    axis.tkeep        = '0;
    axis.tlast        = 1'b0;
    axis.tuser        = '0;
    ctx.open          = '0;
    ctx.valid         = '0;
    ctx.cfg           = '0;
    ctx.close         = '0;
    rd.req_valid      = 1'b0;
    rd.req_bank       = '0;
    rd.req_row        = '0;
    valid_seen        = '0;
    exp_err_drop      = 0;
    exp_err_over      = 0;
    exp_err_trunc     = 0;
    exp_dropped       = 0;
    exp_written_beats = 0;
    seen_err_drop     = 0;
    seen_err_over     = 0;
    seen_err_trunc    = 0;
    seen_dropped      = 0;
    reads_checked     = 0;
    reads_skipped     = 0;
    refusals          = 0;
    model_reset();

    repeat (5) tick();
    rst_n = 1'b1;
    repeat (3) tick();
    // beats before any first beat are discarded
    mark();
    send_packet(0, 17, 3, 2, 1);
    check_all("beats before the first packet");
    expect_delta("beats before the first packet", d0, o0, t0, b0, 0, 0, 0, 3);

    test_adjacent_regions();
    test_truncation();
    test_overrun();
    test_no_slot();
    test_reset_resync();
    test_reset_first_cycle();
    test_open_clears();
    test_read_refusal(0);
    test_read_refusal(1);
    random_test(400);

    $display("softbuf: %0d rows written, %0d reads compared, %0d reads not compared, %0d refusals",
             exp_written_beats, reads_checked, reads_skipped, refusals);
    $display("softbuf: events drop %0d overrun %0d trunc %0d dropped beats %0d", seen_err_drop,
             seen_err_over, seen_err_trunc, seen_dropped);
    if (reads_checked < 1000) fail("too few reads compared");
    if (errors == 0) begin
      $display("tb_ksc_softbuf: 1 passed, 0 failed");
      $display("TEST PASSED");
    end else begin
      $display("tb_ksc_softbuf: 0 passed, 1 failed (%0d errors)", errors);
      $display("TEST FAILED");
      $error("tb_ksc_softbuf failed");
    end
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $error("tb_ksc_softbuf: time-out");
    $finish;
  end

endmodule
