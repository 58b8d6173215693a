// ----------------------------------------------------------------------------
// tb_ksc_code_build.sv : self-checking testbench for code construction
// ----------------------------------------------------------------------------

module tb_ksc_code_build;
  import ksc_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CLOCK_HALF = 5;
  localparam int LATENCY_LIMIT = 100;
  // 128 beats of the N = 1,024 sequence, the pipeline and 16 table words
  localparam int LATENCY_UCI_LIMIT = 160;
  // A cancelled job's last word, from the later of its cancel and its acceptance
  localparam int CUT_LIMIT = 8;
  localparam int CANCEL_ROUNDS = 240;
  localparam int RESET_RUNS = 16;
  localparam int STALL_LIMIT = 1000;
  localparam int ERROR_PRINTS = 20;
  localparam int AL_LOGS = AL_LOG_MAX + 1;
  localparam int ENTRY_BITS = INFO_PER_WORD * INFO_ENTRY_W;
  localparam int N_LOGS = N_LOG_MAX + 1;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic   clk;
  logic   rst_n;
  longint clock_cycle;

  ksc_job_if job ();
  ksc_code_if code ();

  ksc_code_build u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .code (code)
  );

  ksc_unit_clock #(
      .HALF_PERIOD(CLOCK_HALF),
      .MAX_CYCLES (600_000)
  ) u_clock (
      .clk  (clk),
      .cycle(clock_cycle)
  );

  longint cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Expected tables
  // ==========================================================================

  // For UCI, a is the segment's payload bits and e its E_r
  class code_expect;
    int                      index;
    int                      dtype;
    bit                      uci;
    int                      a;
    int                      al_log;
    int                      k;
    int                      n_log;
    int                      e;
    int                      crc11;
    int                      n_pc;
    int                      n_pc_wm;
    logic [       CRC_W-1:0] seed;
    logic [ CODE_DATA_W-1:0] frozen  [CODE_FROZEN_WORDS];
    logic [ CODE_DATA_W-1:0] pc      [CODE_FROZEN_WORDS];
    logic [INFO_ENTRY_W-1:0] info    [            K_MAX];

    function string name();
      if (uci) return $sformatf("UCI a=%0d E=%0d", a, e);
      return (dtype == int'(DESC_PBCH)) ? "PBCH" : $sformatf("DCI A=%0d AL=%0d", a, 1 << al_log);
    endfunction
  endclass

  class job_record;
    code_expect                expect_code;
    logic       [  CORE_W-1:0] core;
    logic       [ GROUP_W-1:0] group;
    logic       [   CTX_W-1:0] ctx;
    logic       [NUM_RNTI-1:0] rnti_mask;
    logic                      list16;
    longint                    accept_cycle;
    longint                    cancel_cycle  = -1;
    bit                        finished;
  endclass

  code_expect                   expected       [      $];
  job_record                    inflight       [      $];
  int                           errors;
  int                           checked;
  int                           resets_mid_job;
  int                           latency_max;
  int                           latency_uci_max[ N_LOGS];
  bit                           covered        [AL_LOGS] [A_MAX+1];
  bit                           pbch_covered;
  bit                           job_covered    [      $];

  // Cancel flags. The test's own cancels stay set until their job's last word, and the flags
  // of other entries change at random, but never those of a job that is offered or building.
  logic       [TABLE_DEPTH-1:0] cancel_mask;
  logic       [TABLE_DEPTH-1:0] cancel_drive;
  int                           cancels_done;
  int                           cancels_cut;
  int                           cancels_behind;
  int                           cut_worst;
  int                           behind_worst;

  // Errors are counted and the run ends with $fatal, so one run reports them all
  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Skips blanks and comment lines and returns the next tag character
  function automatic int next_tag(int fd);
    int    c;
    string line;
    forever begin
      c = $fgetc(fd);
      if (c == "#") begin
        void'($fgets(line, fd));
      end else if (c != " " && c != "\n" && c != 13 && c != "\t") begin
        return c;
      end
    end
  endfunction

  // One line of table words after its tag
  task automatic read_words(int fd, string path, int tag,
                            output logic [CODE_DATA_W-1:0] words[CODE_FROZEN_WORDS]);
    if (next_tag(fd) != tag)
      $fatal(1, "%s: %c line missing after job %0d", path, tag, expected.size());
    foreach (words[w]) begin
      if ($fscanf(fd, "%h", words[w]) != 1)
        $fatal(1, "%s: %c line of job %0d word %0d", path, tag, expected.size(), w);
    end
  endtask

  task automatic read_expected(string path);
    int         fd;
    int         tag;
    int         got;
    code_expect entry;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open expected tables %s", path);
    end
    forever begin
      tag = next_tag(fd);
      if (tag < 0) break;
      entry       = new();
      entry.index = expected.size();
      if (tag == "U") begin
        entry.uci = 1'b1;
        entry.dtype = int'(DESC_UCI);
        entry.seed = '0;
        got = $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            entry.a,
            entry.e,
            entry.k,
            entry.n_log,
            entry.crc11,
            entry.n_pc,
            entry.n_pc_wm
        );
        if (got != 7) $fatal(1, "%s: U line %0d has %0d fields", path, expected.size(), got);
        if (entry.n_log < N_LOG_MIN || entry.n_log > N_LOG_MAX)
          $fatal(1, "%s: n_log = %0d", path, entry.n_log);
        read_words(fd, path, "F", entry.frozen);
        read_words(fd, path, "P", entry.pc);
      end else if (tag == "J") begin
        got = $fscanf(
            fd,
            "%d %d %d %d %d %d %h",
            entry.dtype,
            entry.a,
            entry.al_log,
            entry.k,
            entry.n_log,
            entry.e,
            entry.seed
        );
        if (got != 7) $fatal(1, "%s: J line %0d has %0d fields", path, expected.size(), got);
        read_words(fd, path, "F", entry.frozen);
        if (next_tag(fd) != "I")
          $fatal(1, "%s: I line missing after job %0d", path, expected.size());
        if (entry.k < 1 || entry.k > K_MAX) $fatal(1, "%s: K = %0d", path, entry.k);
        for (int i = 0; i < entry.k; i++) begin
          got = $fscanf(fd, "%h", entry.info[i]);
          if (got != 1) $fatal(1, "%s: I line of job %0d entry %0d", path, expected.size(), i);
        end
      end else begin
        $fatal(1, "%s: expected a J or U line, found '%c'", path, tag);
      end
      expected.push_back(entry);
      job_covered.push_back(1'b0);
    end
    $fclose(fd);
    if (expected.size() == 0) $fatal(1, "%s holds no jobs", path);
  endtask

  // ==========================================================================
  // Monitor and comparison
  // ==========================================================================

  int                     param_writes;
  logic [CODE_DATA_W-1:0] param_data;
  int                     frozen_writes[CODE_FROZEN_WORDS];
  logic [CODE_DATA_W-1:0] frozen_data  [CODE_FROZEN_WORDS];
  int                     info_writes  [       INFO_WORDS];
  logic [CODE_DATA_W-1:0] info_data    [       INFO_WORDS];
  int                     pc_writes    [CODE_FROZEN_WORDS];
  logic [CODE_DATA_W-1:0] pc_data      [CODE_FROZEN_WORDS];
  int                     other_writes;
  int                     wrong_core;
  int                     out_of_order;
  int                     frozen_total;

  function automatic void capture_clear();
    param_writes = 0;
    other_writes = 0;
    wrong_core   = 0;
    out_of_order = 0;
    frozen_total = 0;
    foreach (frozen_writes[w]) frozen_writes[w] = 0;
    foreach (info_writes[w]) info_writes[w] = 0;
    foreach (pc_writes[w]) pc_writes[w] = 0;
  endfunction

  function automatic void compare(job_record record, longint last_cycle);
    code_expect  x;
    code_param_t param;
    string       tag;
    int          frozen_words;
    int          info_words;
    int          latency;
    x   = record.expect_code;
    tag = x.name();
    if (record.cancel_cycle >= 0) begin
      compare_cancelled(record, last_cycle);
      return;
    end
    frozen_words = (x.n_log > 7) ? 1 << (x.n_log - 7) : 1;
    info_words   = x.uci ? 0 : (x.k + INFO_PER_WORD - 1) / INFO_PER_WORD;
    latency      = int'(last_cycle - record.accept_cycle);
    if (x.uci) begin
      if (latency > latency_uci_max[x.n_log]) latency_uci_max[x.n_log] = latency;
      if (latency >= LATENCY_UCI_LIMIT)
        fail($sformatf("%s: last write %0d cycles after accept", tag, latency));
    end else begin
      if (latency > latency_max) latency_max = latency;
      if (latency >= LATENCY_LIMIT)
        fail($sformatf("%s: last write %0d cycles after accept", tag, latency));
    end
    if (wrong_core != 0) fail($sformatf("%s: %0d writes to the wrong core", tag, wrong_core));
    if (other_writes != 0) fail($sformatf("%s: %0d writes of an unknown kind", tag, other_writes));
    if (out_of_order != 0)
      fail($sformatf(
           "%s: %0d writes out of order, parameter, frozen then parity-check", tag, out_of_order));

    // Parameter word
    if (param_writes != 1) begin
      fail($sformatf("%s: %0d CODE_PARAM writes", tag, param_writes));
    end else begin
      param = code_param_t'(param_data[$bits(code_param_t)-1:0]);
      if (param_data[CODE_DATA_W-1:$bits(code_param_t)] != '0)
        fail($sformatf("%s: CODE_PARAM spare bits %h", tag, param_data));
      if (param.group != record.group || param.ctx != record.ctx || int'(param.dtype) != x.dtype)
        fail($sformatf(
             "%s: group/ctx/dtype %0d/%0d/%0d, expected %0d/%0d/%0d",
             tag,
             param.group,
             param.ctx,
             param.dtype,
             record.group,
             record.ctx,
             x.dtype
             ));
      if (int'(param.n_log) != x.n_log || int'(param.k) != x.k ||
          int'(param.a) != (x.uci ? 0 : x.a))
        fail($sformatf(
             "%s: n_log/k/a %0d/%0d/%0d, expected %0d/%0d/%0d",
             tag,
             param.n_log,
             param.k,
             param.a,
             x.n_log,
             x.k,
             x.uci ? 0 : x.a
             ));
      if (x.uci) begin
        if (param.rnti_mask != '0) fail($sformatf("%s: rnti_mask %h", tag, param.rnti_mask));
        if (param.al_log != '0) fail($sformatf("%s: al_log %0d", tag, param.al_log));
      end else begin
        if (param.rnti_mask != ((x.dtype == int'(DESC_PBCH)) ? 16'h0001 : record.rnti_mask))
          fail($sformatf("%s: rnti_mask %h", tag, param.rnti_mask));
        if (x.dtype == int'(DESC_DCI) && int'(param.al_log) != x.al_log)
          fail($sformatf("%s: al_log %0d", tag, param.al_log));
      end
      if (param.crc_seed != x.seed)
        fail($sformatf("%s: crc_seed %h, expected %h", tag, param.crc_seed, x.seed));
      if (param.list16 != record.list16)
        fail($sformatf("%s: list16 %0d, expected %0d", tag, param.list16, record.list16));
      if (param.uci != x.uci || int'(param.crc11) != x.crc11)
        fail($sformatf(
             "%s: uci/crc11 %0d/%0d, expected %0d/%0d", tag, param.uci, param.crc11, x.uci, x.crc11
             ));
    end

    // Frozen words
    for (int w = 0; w < CODE_FROZEN_WORDS; w++) begin
      if (frozen_writes[w] != ((w < frozen_words) ? 1 : 0)) begin
        fail($sformatf("%s: frozen word %0d written %0d times", tag, w, frozen_writes[w]));
      end else if (w < frozen_words && frozen_data[w] !== x.frozen[w]) begin
        fail(
            $sformatf(
            "%s: frozen word %0d\n  seen     %h\n  expected %h", tag, w, frozen_data[w], x.frozen[w]
            ));
      end
    end

    // Parity-check words
    for (int w = 0; w < CODE_FROZEN_WORDS; w++) begin
      if (pc_writes[w] != ((x.uci && w < frozen_words) ? 1 : 0)) begin
        fail($sformatf("%s: parity-check word %0d written %0d times", tag, w, pc_writes[w]));
      end else if (x.uci && w < frozen_words && pc_data[w] !== x.pc[w]) begin
        fail($sformatf(
             "%s: parity-check word %0d\n  seen     %h\n  expected %h", tag, w, pc_data[w], x.pc[w]
             ));
      end
    end

    // Info words
    for (int w = 0; w < INFO_WORDS; w++) begin
      if (info_writes[w] != ((w < info_words) ? 1 : 0)) begin
        fail($sformatf("%s: info word %0d written %0d times", tag, w, info_writes[w]));
      end else if (w < info_words) begin
        if (info_data[w][CODE_DATA_W-1:ENTRY_BITS] != '0)
          fail($sformatf("%s: info word %0d spare bits %h", tag, w, info_data[w]));
        for (int slot = 0; slot < INFO_PER_WORD; slot++) begin
          int                      bit_index;
          logic [INFO_ENTRY_W-1:0] seen;
          logic [INFO_ENTRY_W-1:0] want;
          bit_index = INFO_PER_WORD * w + slot;
          seen      = info_data[w][INFO_ENTRY_W*slot+:INFO_ENTRY_W];
          want      = (bit_index < x.k) ? x.info[bit_index] : '0;
          if (seen !== want)
            fail($sformatf("%s: info bit %0d is %h, expected %h", tag, bit_index, seen, want));
        end
      end
    end

    checked++;
    job_covered[x.index] = 1'b1;
    if (x.uci) return;
    if (x.dtype == int'(DESC_PBCH)) pbch_covered = 1'b1;
    else covered[x.al_log][x.a] = 1'b1;
  endfunction

  // A cancelled job writes its parameter word first and ends within CUT_LIMIT cycles of the
  // later of its cancel and its acceptance. Its table words are not compared.
  function automatic void compare_cancelled(job_record record, longint last_cycle);
    code_param_t param;
    string       tag;
    longint      from;
    int          latency;
    int          writes;
    int          full_writes;
    code_expect  x;
    x = record.expect_code;
    tag = {x.name(), " cancelled"};
    from = (record.cancel_cycle > record.accept_cycle) ? record.cancel_cycle : record.accept_cycle;
    latency = int'(last_cycle - from);
    cancels_done++;
    if (latency > cut_worst) cut_worst = latency;
    if (latency > CUT_LIMIT)
      fail($sformatf("%s: last write %0d cycles after the cancel or accept", tag, latency));
    // Writes of the whole table, parameter word included
    full_writes = 1 + ((x.n_log > 7) ? 1 << (x.n_log - 7) : 1);
    full_writes += x.uci ? full_writes - 1 : (x.k + INFO_PER_WORD - 1) / INFO_PER_WORD;
    writes = param_writes + frozen_total + other_writes;
    foreach (pc_writes[w]) writes += pc_writes[w];
    foreach (info_writes[w]) writes += info_writes[w];
    if (writes < full_writes) cancels_cut++;
    if (record.cancel_cycle < record.accept_cycle) begin
      cancels_behind++;
      if (int'(last_cycle - record.cancel_cycle) > behind_worst)
        behind_worst = int'(last_cycle - record.cancel_cycle);
    end
    if (wrong_core != 0) fail($sformatf("%s: %0d writes to the wrong core", tag, wrong_core));
    if (out_of_order != 0)
      fail($sformatf("%s: %0d writes before the parameter word", tag, out_of_order));
    if (param_writes != 1) begin
      fail($sformatf("%s: %0d CODE_PARAM writes", tag, param_writes));
    end else begin
      param = code_param_t'(param_data[$bits(code_param_t)-1:0]);
      if (param.group != record.group)
        fail($sformatf("%s: group %0d, expected %0d", tag, param.group, record.group));
      if (param.list16 != record.list16)
        fail($sformatf("%s: list16 %0d, expected %0d", tag, param.list16, record.list16));
    end
    cancel_mask[record.group] = 1'b0;
  endfunction

  // Samples at the falling edge what the rising edge before it produced
  initial begin
    capture_clear();
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        capture_clear();
      end else if (code.valid) begin
        if (inflight.size() == 0) begin
          fail($sformatf("write of kind %0d with no job accepted", code.kind));
        end else if (code.core != inflight[0].core) begin
          wrong_core++;
        end
        unique case (code.kind)
          CODE_PARAM: begin
            param_writes++;
            param_data = code.data;
          end
          CODE_FROZEN: begin
            if (param_writes == 0) out_of_order++;
            if (int'(code.addr) < CODE_FROZEN_WORDS) begin
              frozen_writes[int'(code.addr)]++;
              frozen_data[int'(code.addr)] = code.data;
              frozen_total++;
            end else begin
              other_writes++;
            end
          end
          CODE_PC: begin
            // Every frozen word of the code goes first
            if (inflight.size() != 0) begin
              int n_log;
              n_log = inflight[0].expect_code.n_log;
              if (frozen_total != ((n_log > 7) ? 1 << (n_log - 7) : 1)) out_of_order++;
            end
            if (int'(code.addr) < CODE_FROZEN_WORDS) begin
              pc_writes[int'(code.addr)]++;
              pc_data[int'(code.addr)] = code.data;
            end else begin
              other_writes++;
            end
          end
          CODE_INFO: begin
            if (int'(code.addr) < INFO_WORDS) begin
              info_writes[int'(code.addr)]++;
              info_data[int'(code.addr)] = code.data;
            end else begin
              other_writes++;
            end
          end
          default: other_writes++;
        endcase
        if (code.last && inflight.size() != 0) begin
          inflight[0].finished = 1'b1;
          compare(inflight.pop_front(), cycle);
          capture_clear();
        end
      end
    end
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  bit rr_ready_bias;

  function automatic bit random_rr_ready();
    return rr_ready_bias ? ($urandom_range(0, 9) != 0) : ($urandom_range(0, 9) < 5);
  endfunction

  // Drives every job field once per call, from the record or at random. A signal gets at
  // most one nonblocking assignment per falling edge, because Verilator 5.052 kept the
  // first of two such assignments here and dropped the job that followed.
  task automatic present(bit valid, job_record record);
    job.valid    <= valid;
    job.rr_ready <= random_rr_ready();
    job.carrier  <= CARRIER_W'($urandom);
    job.cce      <= CCE_W'($urandom);
    cancel_drive = {$urandom, $urandom};
    foreach (inflight[i]) cancel_drive[inflight[i].group] = 1'b0;
    if (record != null) cancel_drive[record.group] = 1'b0;
    cancel_drive = cancel_drive | cancel_mask;
    job.cancel <= cancel_drive;
    if (record == null) begin
      job.group     <= GROUP_W'($urandom);
      job.core      <= CORE_W'($urandom);
      job.dtype     <= 2'($urandom);
      job.ctx       <= CTX_W'($urandom);
      job.al_log    <= AL_LOG_W'($urandom);
      job.a         <= A_W'($urandom);
      job.rnti_mask <= NUM_RNTI'($urandom);
      job.uci       <= 1'($urandom);
      job.list16    <= 1'($urandom);
      job.uci_a     <= UCI_A_W'($urandom);
      job.uci_e     <= UCI_ER_W'($urandom);
    end else begin
      job.group     <= record.group;
      job.core      <= record.core;
      job.dtype     <= 2'(record.expect_code.dtype);
      job.ctx       <= record.ctx;
      job.rnti_mask <= record.rnti_mask;
      job.uci       <= record.expect_code.uci;
      job.list16    <= record.list16;
      // Fields of the other kind of job are random and must be ignored
      if (record.expect_code.uci) begin
        job.a      <= A_W'($urandom);
        job.al_log <= AL_LOG_W'($urandom);
        job.uci_a  <= UCI_A_W'(record.expect_code.a);
        job.uci_e  <= UCI_ER_W'(record.expect_code.e);
      end else if (record.expect_code.dtype == int'(DESC_PBCH)) begin
        job.a      <= A_W'($urandom);
        job.al_log <= AL_LOG_W'($urandom);
        job.uci_a  <= UCI_A_W'($urandom);
        job.uci_e  <= UCI_ER_W'($urandom);
      end else begin
        job.a      <= A_W'(record.expect_code.a);
        job.al_log <= AL_LOG_W'(record.expect_code.al_log);
        job.uci_a  <= UCI_A_W'($urandom);
        job.uci_e  <= UCI_ER_W'($urandom);
      end
    end
  endtask

  // Presents one job from this falling edge and returns at the falling edge after its accept
  task automatic drive_job(code_expect x, output job_record record, input int group = -1);
    record = new_record(x, group);
    offer_job(record);
  endtask

  function automatic job_record new_record(code_expect x, int group = -1);
    job_record record;
    record             = new();
    record.expect_code = x;
    record.core        = CORE_W'($urandom);
    record.group       = (group < 0) ? GROUP_W'($urandom) : GROUP_W'(group);
    record.ctx         = CTX_W'($urandom);
    record.rnti_mask   = NUM_RNTI'($urandom);
    record.list16      = 1'($urandom);
    return record;
  endfunction

  task automatic offer_job(job_record record);
    bit fire;
    present(1'b1, record);
    forever begin
      // cb_ready now is what the next rising edge sees
      fire = job.cb_ready && rst_n;
      @(negedge clk);
      if (fire && job.rr_ready) break;
      job.rr_ready <= random_rr_ready();
    end
    record.accept_cycle = cycle;
    inflight.push_back(record);
  endtask

  task automatic idle_cycles(int count);
    if (count == 0) return;
    present(1'b0, null);
    repeat (count - 1) begin
      @(negedge clk);
      job.rr_ready <= random_rr_ready();
    end
    @(negedge clk);
  endtask

  // Holds reset with a job offered to it, which must not be taken
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    present(1'b1, null);
    repeat (cycles) @(negedge clk);
    inflight.delete();
    rst_n <= 1'b1;
  endtask

  // ==========================================================================
  // Cancels
  // ==========================================================================

  // Sets the flag of one group from this falling edge
  task automatic cancel_group(job_record record);
    if (record.finished) return;
    cancel_mask[record.group]  = 1'b1;
    cancel_drive[record.group] = 1'b1;
    job.cancel <= cancel_drive;
    record.cancel_cycle = cycle + 1;
  endtask

  // Offers a UCI job of N = 1,024 and then a random job behind it, and cancels the first, the
  // second before or after its acceptance, or both, at a random point. A job stays offered
  // after its acceptance until the next offer or idle call, so the waits below are idle calls. A third job follows
  // without a cancel and must build its full table, so no beat of a stopped job leaks into it.
  task automatic test_cancel(int rounds);
    int long_uci[$];
    foreach (expected[i])
      if (expected[i].uci && expected[i].n_log == N_LOG_MAX) long_uci.push_back(i);
    if (long_uci.size() == 0) begin
      fail("no UCI job of N = 1,024 in the expected file");
      return;
    end
    for (int r = 0; r < rounds; r++) begin
      job_record first;
      job_record second;
      job_record third;
      int        pick;
      int        delay;
      pick          = $urandom_range(0, 3);
      delay         = $urandom_range(1, 150);
      rr_ready_bias = 1'b1;
      drive_job(expected[long_uci[$urandom_range(0, long_uci.size()-1)]], first, 3 * (r % 20));
      second = new_record(expected[$urandom_range(0, expected.size()-1)], 3 * (r % 20) + 1);
      if (pick == 1) begin
        // Cancel the second job while it waits behind the first
        fork
          begin
            repeat ($urandom_range(1, 120)) @(negedge clk);
            cancel_group(second);
          end
        join_none
        offer_job(second);
      end else begin
        if (pick != 2) begin
          idle_cycles(delay);
          cancel_group(first);
        end
        offer_job(second);
        if (pick >= 2) begin
          idle_cycles($urandom_range(1, 80));
          cancel_group(second);
        end
      end
      drive_job(expected[$urandom_range(0, expected.size()-1)], third, 3 * (r % 20) + 2);
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  function automatic bit listed(int value, int list[$]);
    foreach (list[i]) begin
      if (list[i] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    string     path;
    int        order      [$];
    int        reset_at   [$];
    job_record record;
    longint    wait_start;

    errors         = 0;
    checked        = 0;
    resets_mid_job = 0;
    latency_max    = 0;
    cancel_mask    = '0;
    cancels_done   = 0;
    cancels_cut    = 0;
    cancels_behind = 0;
    cut_worst      = 0;
    behind_worst   = 0;
    rst_n          = 1'b0;
    present(1'b0, null);

    if (!$value$plusargs("expect=%s", path)) $fatal(1, "+expect=FILE is required");
    read_expected(path);

    for (int i = 0; i < expected.size(); i++) order.push_back(i);
    for (int i = expected.size() - 1; i > 0; i--) begin
      int j;
      int swap;
      j        = $urandom_range(0, i);
      swap     = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    for (int i = 0; i < RESET_RUNS; i++) reset_at.push_back($urandom_range(0, expected.size() - 1));

    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    foreach (order[n]) begin
      code_expect x;
      x = expected[order[n]];
      rr_ready_bias = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 3) == 0) idle_cycles($urandom_range(1, 6));
      drive_job(x, record);

      // Reset part way through, then offer the same job in the first cycle after it
      if (listed(order[n], reset_at)) begin
        int delay;
        delay = $urandom_range(0, 90);
        idle_cycles(delay);
        if (inflight.size() != 0) resets_mid_job++;
        apply_reset($urandom_range(1, 3));
        drive_job(x, record);
      end
    end

    test_cancel(CANCEL_ROUNDS);

    wait_start = cycle;
    while (inflight.size() != 0 && cycle - wait_start < longint'(STALL_LIMIT)) idle_cycles(1);
    if (inflight.size() != 0) fail("last job never finished");

    // Every combination of the list must have been compared
    for (int al_log = 0; al_log < AL_LOGS; al_log++) begin
      for (int a = A_MIN; a <= A_MAX; a++) begin
        if (a + CRC_W <= (CCE_LLRS << al_log) && !covered[al_log][a])
          fail($sformatf("DCI A=%0d AL=%0d was not checked", a, 1 << al_log));
      end
    end
    if (!pbch_covered) fail("PBCH was not checked");
    foreach (job_covered[i]) begin
      if (!job_covered[i]) fail($sformatf("%s was not checked", expected[i].name()));
    end

    $display("codebuild: %0d jobs in file, %0d compared, %0d resets in mid-job, longest %0d cycles",
             expected.size(), checked, resets_mid_job, latency_max);
    for (int n_log = N_LOG_MIN; n_log <= N_LOG_MAX; n_log++) begin
      $display("codebuild: UCI N = %0d, longest %0d cycles from accept to the last word",
               1 << n_log, latency_uci_max[n_log]);
    end
    $display(
        "codebuild: %0d cancelled jobs, %0d ended short, %0d cancelled behind a job, worst %0d cycles to the last word (limit %0d), %0d from a cancel behind a job",
        cancels_done, cancels_cut, cancels_behind, cut_worst, CUT_LIMIT, behind_worst);
    if (cancels_done < CANCEL_ROUNDS || cancels_cut < CANCEL_ROUNDS / 4 ||
        cancels_behind < CANCEL_ROUNDS / 8)
      fail("cancel test covered too few cancelled jobs");
    if (errors != 0) $fatal(1, "codebuild: FAIL, %0d errors", errors);
    $display("codebuild: every comparison matched");
    $display("TEST PASSED");
    $finish;
  end

  // Ends a hung run: a job takes under LATENCY_LIMIT cycles, so STALL_LIMIT without one is a hang
  initial begin
    longint last_checked_cycle;
    int     last_checked;
    last_checked       = 0;
    last_checked_cycle = 0;
    forever begin
      @(posedge clk);
      if (checked != last_checked) begin
        last_checked       = checked;
        last_checked_cycle = cycle;
      end else if (cycle - last_checked_cycle > longint'(STALL_LIMIT)) begin
        $display("TEST FAILED: watchdog, no job finished for %0d cycles", STALL_LIMIT);
        $fatal(1, "codebuild: no job finished for %0d cycles", STALL_LIMIT);
      end
    end
  end

endmodule
