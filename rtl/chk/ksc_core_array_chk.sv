// ----------------------------------------------------------------------------
// ksc_core_array_chk.sv : LLR bank ownership and lazy-copy checks
// ----------------------------------------------------------------------------

// Each bank carries a write count, and each slot row records the count that its lineage
// wrote. A read through a pointer whose bank was written since then has lost its data.
module ksc_core_array_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [    N_LOG_W-1:0]                            n_log,
    input logic                                              list16,
    input logic                                              step_valid,
    input logic                                              step_first,
    input logic [    N_LOG_W-1:0]                            step_stage,
    input logic [STEP_BEAT_W-1:0]                            step_beat,
    input logic                                              step_pass,
    input logic                                              pe_valid,
    input logic [    N_LOG_W-1:0]                            pe_stage,
    input logic [STEP_BEAT_W-1:0]                            pe_beat,
    input logic                                              pe_pass,
    input logic [   LIST_MAX-1:0]                            bank_write,
    input logic                                              copy_valid,
    input logic [   LIST_MAX-1:0][    PATH_W-1:0]            copy_parent,
    input logic [   LIST_MAX-1:0][  LIST_MAX-1:0]            copy_from,
    input logic [   LIST_MAX-1:0]                            live,
    input logic [   LIST_MAX-1:0][    STAGES-1:0][PATH_W-1:0] ptr,
    input logic                                              chan_write,
    input logic [ CHAN_ROW_W-1:0]                            chan_row,
    input llr_t [      N_MAX-1:0]                            chan_stored,
    input llr_t [ PASS_PATHS-1:0][  PE_COUNT-1:0]            pe_a,
    input llr_t [ PASS_PATHS-1:0][  PE_COUNT-1:0]            pe_b,
    input llr_t [ PASS_PATHS-1:0][  PE_COUNT-1:0]            pe_out
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int VERSION_W = 16;
  localparam int PE_LOG = $clog2(PE_COUNT);

  typedef logic [VERSION_W-1:0] version_t;

  // Slot served by port l in a pass
  function automatic int slot_of(input logic pass, input int l);
    return PASS_PATHS * int'(pass) + l;
  endfunction

  // ==========================================================================
  // Shadow versions
  // ==========================================================================

  version_t bank_version[LIST_MAX][STAGES];
  version_t path_version[LIST_MAX][STAGES];
  logic     path_valid  [LIST_MAX][STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < LIST_MAX; q++) begin
        for (int s = 0; s < STAGES; s++) begin
          bank_version[q][s] <= '0;
          path_version[q][s] <= '0;
          path_valid[q][s]   <= 1'b0;
        end
      end
    end else if (copy_valid) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        if (live[l]) begin
          path_version[l] <= path_version[copy_parent[l]];
          path_valid[l]   <= path_valid[copy_parent[l]];
        end
      end
    end else if (step_valid && step_first) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        if (live[l]) begin
          bank_version[l][step_stage] <= bank_version[l][step_stage] + VERSION_W'(1);
          path_version[l][step_stage] <= bank_version[l][step_stage] + VERSION_W'(1);
          path_valid[l][step_stage]   <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Reads of a pass
  // ==========================================================================

  logic [N_LOG_W-1:0] parent;
  logic               own_reads;
  logic               reads_unwritten;

  assign parent = step_stage + N_LOG_W'(1);

  // A live slot of the reading pass finds its lineage's data in the parent-stage bank that its
  // pointer names, and no pass writes that bank in the same cycle.
  always_comb begin
    own_reads       = 1'b1;
    reads_unwritten = 1'b1;
    for (int l = 0; l < PASS_PATHS; l++) begin
      int                q;
      logic [PATH_W-1:0] bank;
      logic              checked;
      q       = slot_of(step_pass, l);
      bank    = ptr[q][parent];
      checked = step_valid && (parent != n_log) && live[q];
      if (checked && (!path_valid[q][parent] ||
                      (bank_version[bank][parent] != path_version[q][parent]))) begin
        own_reads = 1'b0;
      end
      if (checked && bank_write[bank] && (pe_stage == parent)) reads_unwritten = 1'b0;
    end
  end

  a_own_lineage :
  assert property (own_reads);

  // The pointer copy reads the parent in its one-bit form
  logic copy_forms_agree;

  always_comb begin
    copy_forms_agree = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (live[l] && (copy_from[l] != (LIST_MAX'(1) << copy_parent[l]))) copy_forms_agree = 1'b0;
    end
  end

  a_copy_forms :
  assert property (copy_valid |-> copy_forms_agree);

  a_read_not_written :
  assert property (reads_unwritten)
  else $error("a pass reads a stage-%0d bank that the PE cycle writes", parent);

  // ==========================================================================
  // Writes of a pass
  // ==========================================================================

  // After a step's first beat every live slot points at its own bank for the stage it writes,
  // so no bank has two live writers. Every live slot of the PE pass writes, and no other.
  logic own_writes;
  logic pass_writes;
  logic write_distinct;

  always_comb begin
    own_writes     = 1'b1;
    pass_writes    = 1'b1;
    write_distinct = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (live[l] && (ptr[l][pe_stage] != PATH_W'(l))) own_writes = 1'b0;
      if (bank_write[l] != (pe_valid && live[l] && (l / PASS_PATHS == int'(pe_pass)))) begin
        pass_writes = 1'b0;
      end
      for (int m = l + 1; m < LIST_MAX; m++) begin
        if (live[l] && live[m] && (ptr[l][pe_stage] == ptr[m][pe_stage])) write_distinct = 1'b0;
      end
    end
  end

  a_own_writes :
  assert property (pe_valid |-> own_writes);

  a_pass_writes :
  assert property (pass_writes)
  else $error("bank writes %h, live %h, PE pass %0d", bank_write, live, pe_pass);

  a_write_exclusive :
  assert property (pe_valid |-> write_distinct);

  a_copy_apart :
  assert property (copy_valid |-> !step_valid && !pe_valid);

  // ==========================================================================
  // Beats and passes of a step
  // ==========================================================================

  // Beats follow in consecutive cycles, pass A's then at L = 16 pass B's, all at the stage of
  // the first beat. A step that ends early leaves stale LLRs in a bank that no lineage check sees.
  logic [STEP_BEAT_W-1:0] beat_last_q;
  logic [STEP_BEAT_W-1:0] beat_next_q;
  logic                   pass_next_q;
  logic                   beats_open_q;
  logic [    N_LOG_W-1:0] beat_stage_q;
  logic [    N_LOG_W-1:0] write_stage_q;

  function automatic logic [STEP_BEAT_W-1:0] last_beat(input logic [N_LOG_W-1:0] stage);
    if (stage <= N_LOG_W'(PE_LOG)) return '0;
    return (STEP_BEAT_W'(1) << (stage - N_LOG_W'(PE_LOG))) - STEP_BEAT_W'(1);
  endfunction

  always_ff @(posedge clk) begin
    logic [STEP_BEAT_W-1:0] beat;
    logic                   pass;
    if (!rst_n) begin
      beat_last_q   <= '0;
      beat_next_q   <= '0;
      pass_next_q   <= 1'b0;
      beats_open_q  <= 1'b0;
      beat_stage_q  <= '0;
      write_stage_q <= '0;
    end else if (step_valid) begin
      if (step_first) begin
        beat_last_q   <= last_beat(step_stage);
        beat_stage_q  <= step_stage;
        write_stage_q <= step_stage;
        beat          = '0;
        pass          = 1'b0;
      end else begin
        beat = beat_next_q;
        pass = pass_next_q;
      end
      if (beat != (step_first ? last_beat(step_stage) : beat_last_q)) begin
        beat_next_q  <= beat + STEP_BEAT_W'(1);
        pass_next_q  <= pass;
        beats_open_q <= 1'b1;
      end else if (list16 && !pass) begin
        beat_next_q  <= '0;
        pass_next_q  <= 1'b1;
        beats_open_q <= 1'b1;
      end else begin
        beats_open_q <= 1'b0;
      end
    end
  end

  a_beats_follow :
  assert property (beats_open_q |->
                   step_valid && !step_first && (step_stage == beat_stage_q) &&
                   (step_beat == beat_next_q) && (step_pass == pass_next_q))
  else $error("beat %0d of pass %0d expected at stage %0d", beat_next_q, pass_next_q, beat_stage_q);

  a_beats_end :
  assert property (step_valid && !step_first |-> beats_open_q);

  a_first_in_pass_a :
  assert property (step_valid && step_first |-> (step_beat == '0) && !step_pass);

  a_pass_b_wide :
  assert property (step_valid && step_pass |-> list16);

  // Both passes of a step write the step's stage
  a_same_stage :
  assert property (pe_valid |-> (pe_stage == write_stage_q))
  else $error("PE pass %0d writes stage %0d in a step of stage %0d", pe_pass, pe_stage,
              write_stage_q);

  // ==========================================================================
  // Operands against the written LLRs
  // ==========================================================================

  // Every bank write is kept here, and the operands of a live slot must be the two halves of its
  // pointer's parent-stage bank at the read beat. Reads of the channel are not checked.
  llr_t shadow[LIST_MAX][STAGES][N_MAX/2];

  always_ff @(posedge clk) begin
    if (pe_valid) begin
      for (int q = 0; q < LIST_MAX; q++) begin
        if (bank_write[q]) begin
          for (int i = 0; i < PE_COUNT; i++) begin
            if (PE_COUNT * int'(pe_beat) + i < (1 << pe_stage)) begin
              shadow[q][pe_stage][PE_COUNT*int'(pe_beat)+i] <= pe_out[q%PASS_PATHS][i];
            end
          end
        end
      end
    end
  end

  logic                                             read_check_q;
  logic [ PASS_PATHS-1:0]                           read_live_q;
  llr_t [ PASS_PATHS-1:0][PE_COUNT-1:0]             expect_a_q;
  llr_t [ PASS_PATHS-1:0][PE_COUNT-1:0]             expect_b_q;
  logic [ PASS_PATHS-1:0][PE_COUNT-1:0]             lane_used_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_check_q <= 1'b0;
    end else begin
      read_check_q <= step_valid && (parent != n_log);
      for (int l = 0; l < PASS_PATHS; l++) begin
        int                q;
        int                half;
        logic [PATH_W-1:0] bank;
        q              = slot_of(step_pass, l);
        bank           = ptr[q][parent];
        half           = (1 << parent) / 2;
        read_live_q[l] <= live[q];
        for (int i = 0; i < PE_COUNT; i++) begin
          int k;
          k = PE_COUNT * int'(step_beat) + i;
          lane_used_q[l][i] <= k < half;
          if (k < half) begin
            expect_a_q[l][i] <= shadow[bank][parent][k];
            expect_b_q[l][i] <= shadow[bank][parent][half+k];
          end
        end
      end
    end
  end

  logic operands_match;

  always_comb begin
    operands_match = 1'b1;
    for (int l = 0; l < PASS_PATHS; l++) begin
      for (int i = 0; i < PE_COUNT; i++) begin
        if (read_live_q[l] && lane_used_q[l][i] &&
            ((pe_a[l][i] != expect_a_q[l][i]) || (pe_b[l][i] != expect_b_q[l][i]))) begin
          operands_match = 1'b0;
        end
      end
    end
  end

  a_operands_from_lineage :
  assert property (read_check_q |-> operands_match)
  else $error("PE operands of pass %0d differ from the parent-stage bank of the slot's pointer",
              $sampled(pe_pass));

  // ==========================================================================
  // Internal LLR range
  // ==========================================================================

  // The node statistics order lanes by 7-bit magnitudes, which are exact only while no internal
  // LLR is -128. Every internal LLR is a clamped channel LLR or a PE output.
  localparam llr_t LLR_OUTSIDE = llr_t'(-LLR_MAX - 1);

  logic [CHAN_ROW_W-1:0] chan_row_q;
  logic                  row_in_range;
  logic                  pe_in_range;

  always_ff @(posedge clk) begin
    chan_row_q <= chan_row;
  end

  always_comb begin
    row_in_range = 1'b1;
    for (int i = 0; i < CHAN_ROW_LLRS; i++) begin
      if (chan_stored[CHAN_ROW_LLRS*int'(chan_row_q)+i] == LLR_OUTSIDE) row_in_range = 1'b0;
    end
    pe_in_range = 1'b1;
    for (int l = 0; l < PASS_PATHS; l++) begin
      for (int i = 0; i < PE_COUNT; i++) begin
        if (pe_out[l][i] == LLR_OUTSIDE) pe_in_range = 1'b0;
      end
    end
  end

  a_channel_clamped :
  assert property (chan_write |=> row_in_range)
  else $error("channel row %0d holds -128 after its write", chan_row_q);

  a_pe_in_range :
  assert property (pe_valid |-> pe_in_range)
  else $error("a PE output is -128");

  // ==========================================================================
  // Proof mirrors
  // ==========================================================================

  // Properties proved on the array alone by the formal harness, repeated here for simulation.
  // a_own_lineage, a_own_writes and a_write_exclusive above are the lineage and own-bank
  // properties.
  a_read_below_channel :
  assert property (step_valid |-> (step_stage < n_log));

endmodule
