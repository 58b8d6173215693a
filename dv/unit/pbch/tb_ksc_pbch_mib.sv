// ----------------------------------------------------------------------------
// tb_ksc_pbch_mib.sv : PBCH MIB unit testbench
// ----------------------------------------------------------------------------

module tb_ksc_pbch_mib;
  import ksc_pkg::*;
  import ksc_pbch_pkg::*;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  // The testbench drives one time unit after a rising edge and samples at the falling edge.
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic                 in_valid;
  logic [   PBCH_A-1:0] in_payload;
  logic [CELL_ID_W-1:0] cell_id;
  logic [   LMAX_W-1:0] lmax;
  logic                 out_valid;
  logic [   PBCH_A-1:0] mib;

  ksc_pbch_mib dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_payload(in_payload),
      .cell_id   (cell_id),
      .lmax      (lmax),
      .out_valid (out_valid),
      .mib       (mib)
  );

  localparam int LATENCY = 2;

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

  // ==========================================================================
  // Vectors
  // ==========================================================================

  typedef struct {
    int unsigned       pci;
    int unsigned       code;
    logic [PBCH_A-1:0] payload;
    logic [PBCH_A-1:0] expected;
  } vector_t;

  vector_t vectors[$];

  task automatic load_vectors(input string path);
    int      fd;
    string   tag;
    vector_t item;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("vector file %s not readable", path));
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", tag) != 1) begin
        fail("vector file ends without end line");
        break;
      end
      if (tag == "end") break;
      if (tag != "vec" || $fscanf(
              fd, "%d %d %h %h", item.pci, item.code, item.payload, item.expected
          ) != 4) begin
        fail("vector file: bad line");
        break;
      end
      vectors.push_back(item);
    end
    $fclose(fd);
    $display("pbch: %0d vectors from %s", vectors.size(), path);
  endtask

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  typedef struct {
    vector_t vector;
    int      due;
  } pending_t;

  pending_t              pending          [$];
  logic     [PBCH_A-1:0] current_expected;
  bit                    reset_seen;
  int                    checked;
  int                    dropped;
  int                    phase_count      [4] [4];

  // Outputs first, as updated by the last edge, then the inputs that the next edge takes
  always @(negedge clk) begin
    cycle++;
    if (reset_seen) begin
      if (pending.size() > 0 && pending[0].due < cycle) begin
        fail($sformatf("output for cell ID %0d missing", pending[0].vector.pci));
        void'(pending.pop_front());
      end
      if (out_valid) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          fail("out_valid without an input two cycles earlier");
        end else begin
          pending_t item;
          item = pending.pop_front();
          check_output(item.vector);
        end
      end
    end
    if (!rst_n) begin
      reset_seen = 1'b1;
      dropped += pending.size();
      pending.delete();
    end else if (reset_seen && in_valid) begin
      pending_t item;
      item.vector.pci      = int'(cell_id);
      item.vector.code     = int'(lmax);
      item.vector.payload  = in_payload;
      item.vector.expected = current_expected;
      item.due             = cycle + LATENCY;
      pending.push_back(item);
    end
  end

  function automatic void check_output(input vector_t vector);
    int v;
    checked++;
    if (mib !== vector.expected) begin
      fail($sformatf(
           "cell ID %0d LMAX %0d payload %08h: mib %08h, expected %08h (differs in %08h)",
           vector.pci,
           vector.code,
           vector.payload,
           mib,
           vector.expected,
           mib ^ vector.expected
           ));
    end
    v = 2 * int'(vector.expected[BIT_SFN_LOW+1]) + int'(vector.expected[BIT_SFN_LOW+2]);
    phase_count[vector.code][v]++;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  task automatic idle();
    in_valid   = 1'b0;
    in_payload = PBCH_A'($urandom());
    cell_id    = CELL_ID_W'($urandom());
    lmax       = LMAX_W'($urandom());
  endtask

  task automatic drive(input vector_t vector);
    in_valid         = 1'b1;
    in_payload       = vector.payload;
    cell_id          = CELL_ID_W'(vector.pci);
    lmax             = LMAX_W'(vector.code);
    current_expected = vector.expected;
  endtask

  // Every vector once, with an idle cycle before each at the given percentage
  task automatic run_stream(input int gap_percent);
    foreach (vectors[i]) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        idle();
        tick();
      end
      drive(vectors[i]);
      tick();
    end
    idle();
    repeat (LATENCY + 2) tick();
  endtask

  // Reset pulses of random length in a back-to-back stream
  task automatic run_resets(input int pulses);
    int next_reset;
    int sent;
    next_reset = $urandom_range(5, 40);
    sent = 0;
    for (int p = 0; p < pulses;) begin
      drive(vectors[$urandom_range(vectors.size()-1)]);
      if (sent == next_reset) begin
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) tick();
        rst_n = 1'b1;
        p++;
        sent = 0;
        next_reset = $urandom_range(1, 40);
      end else begin
        tick();
        sent++;
      end
    end
    idle();
    repeat (LATENCY + 2) tick();
  endtask

  // An input in the first cycle after reset, with in_valid held high through the reset
  task automatic run_after_reset();
    int checked_before;
    checked_before = checked;
    drive(vectors[0]);
    rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    drive(vectors[1]);
    tick();
    idle();
    repeat (LATENCY + 2) tick();
    if (checked != checked_before + 1) begin
      fail($sformatf("%0d outputs after a reset with one input after it", checked - checked_before
           ));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors           = 0;
    cycle            = 0;
    checked          = 0;
    dropped          = 0;
    reset_seen       = 1'b0;
    phase_count      = '{default: 0};
    rst_n            = 1'b0;
    current_expected = '0;
    idle();
    if ($value$plusargs("vectors=%s", path)) load_vectors(path);
    else fail("+vectors=FILE not given");
    if (vectors.size() < 100) fail("too few vectors");
    repeat (4) tick();
    rst_n = 1'b1;
    tick();

    if (vectors.size() >= 2) begin
      run_stream(40);
      run_stream(0);
      run_resets(12);
      run_after_reset();
    end
    if (pending.size() != 0) fail($sformatf("%0d outputs never seen", pending.size()));

    $display("pbch: %0d outputs checked, %0d dropped by reset", checked, dropped);
    for (int code = 0; code < 4; code++) begin
      $display("pbch: LMAX %0d, v = 0..3: %0d %0d %0d %0d", code, phase_count[code][0],
               phase_count[code][1], phase_count[code][2], phase_count[code][3]);
      for (int v = 0; v < 4; v++) begin
        if (phase_count[code][v] < 2)
          fail($sformatf("LMAX %0d with v = %0d rarely covered", code, v));
      end
    end
    if (checked < 2 * vectors.size()) fail("fewer outputs checked than vectors sent");
    if (dropped == 0) fail("no input was in flight at a reset");

    if (errors == 0) begin
      $display("tb_ksc_pbch_mib: 1 passed, 0 failed");
      $display("TEST PASSED");
    end else begin
      $display("tb_ksc_pbch_mib: 0 passed, 1 failed (%0d errors)", errors);
      $display("TEST FAILED");
      $error("tb_ksc_pbch_mib failed");
    end
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $error("tb_ksc_pbch_mib: time-out");
    $finish;
  end

endmodule
