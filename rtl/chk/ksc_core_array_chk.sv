// ----------------------------------------------------------------------------
// ksc_core_array_chk.sv : LLR bank ownership and lineage checks
// ----------------------------------------------------------------------------

// Each bank carries a write count, and each path row records the count that its lineage
// wrote. A read through a pointer whose bank was written since then has lost its data.
module ksc_core_array_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [   N_LOG_W-1:0]                           n_log,
    input logic                                            step_valid,
    input logic                                            step_first,
    input logic [   N_LOG_W-1:0]                           step_stage,
    input logic                                            pe_valid,
    input logic [   N_LOG_W-1:0]                           pe_stage,
    input logic                                            copy_valid,
    input logic [ LIST_SIZE-1:0][  PATH_W-1:0]             copy_parent,
    input logic [ LIST_SIZE-1:0]                           live,
    input logic [ LIST_SIZE-1:0][  STAGES-1:0][PATH_W-1:0] ptr,
    input logic                                            chan_write,
    input logic [CHAN_ROW_W-1:0]                           chan_row,
    input llr_t [     N_MAX-1:0]                           chan_stored,
    input llr_t [ LIST_SIZE-1:0][PE_COUNT-1:0]             pe_out
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int VERSION_W = 16;

  typedef logic [VERSION_W-1:0] version_t;

  version_t bank_version[LIST_SIZE][STAGES];
  version_t path_version[LIST_SIZE][STAGES];
  logic     path_valid  [LIST_SIZE][STAGES];

  // ==========================================================================
  // Shadow versions
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < LIST_SIZE; q++) begin
        for (int s = 0; s < STAGES; s++) begin
          bank_version[q][s] <= '0;
          path_version[q][s] <= '0;
          path_valid[q][s]   <= 1'b0;
        end
      end
    end else if (copy_valid) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        if (live[l]) begin
          path_version[l] <= path_version[copy_parent[l]];
          path_valid[l]   <= path_valid[copy_parent[l]];
        end
      end
    end else if (step_valid && step_first) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        if (live[l]) begin
          bank_version[l][step_stage] <= bank_version[l][step_stage] + VERSION_W'(1);
          path_version[l][step_stage] <= bank_version[l][step_stage] + VERSION_W'(1);
          path_valid[l][step_stage]   <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Reads and writes
  // ==========================================================================

  logic               own_reads;
  logic [N_LOG_W-1:0] parent;

  assign parent = step_stage + N_LOG_W'(1);

  always_comb begin
    own_reads = 1'b1;
    if (step_valid && (parent != n_log)) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        if (live[l] && (!path_valid[l][parent] ||
                        (bank_version[ptr[l][parent]][parent] != path_version[l][parent]))) begin
          own_reads = 1'b0;
        end
      end
    end
  end

  a_own_lineage :
  assert property (own_reads);

  // After a step every live path points at its own bank for the stage it wrote, so no bank
  // has two live writers.
  logic own_writes;

  always_comb begin
    own_writes = 1'b1;
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (live[l] && (ptr[l][pe_stage] != PATH_W'(l))) own_writes = 1'b0;
    end
  end

  a_own_writes :
  assert property (pe_valid |-> own_writes);

  a_copy_apart :
  assert property (copy_valid |-> !step_valid && !pe_valid);

  // ==========================================================================
  // Step beats
  // ==========================================================================

  // A bank is written 64 LLRs a beat, so a step that ends early leaves stale LLRs in the upper
  // part of a stage 7, 8 or 9 bank that no lineage check sees.
  localparam int PE_LOG = $clog2(PE_COUNT);

  logic [STEP_BEAT_W-1:0] beats_left_q;
  logic [    N_LOG_W-1:0] beat_stage_q;

  function automatic logic [STEP_BEAT_W-1:0] last_beat(input logic [N_LOG_W-1:0] stage);
    if (stage <= N_LOG_W'(PE_LOG)) return '0;
    return (STEP_BEAT_W'(1) << (stage - N_LOG_W'(PE_LOG))) - STEP_BEAT_W'(1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      beat_stage_q <= '0;
    end else if (step_valid && step_first) begin
      beats_left_q <= last_beat(step_stage);
      beat_stage_q <= step_stage;
    end else if (beats_left_q != '0) begin
      beats_left_q <= beats_left_q - STEP_BEAT_W'(1);
    end
  end

  a_beats_follow :
  assert property ((beats_left_q != '0) |->
                   step_valid && !step_first && (step_stage == beat_stage_q));

  a_beats_end :
  assert property (step_valid && !step_first |-> (beats_left_q != '0));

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
    for (int l = 0; l < LIST_SIZE; l++) begin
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
  // a_own_lineage and a_own_writes above are the lineage and own-bank properties.
  logic write_distinct;

  always_comb begin
    write_distinct = 1'b1;
    for (int l = 0; l < LIST_SIZE; l++) begin
      for (int m = l + 1; m < LIST_SIZE; m++) begin
        if (live[l] && live[m] && (ptr[l][pe_stage] == ptr[m][pe_stage])) write_distinct = 1'b0;
      end
    end
  end

  a_write_exclusive :
  assert property (pe_valid |-> write_distinct);

  a_read_below_channel :
  assert property (step_valid |-> (step_stage < n_log));

endmodule
