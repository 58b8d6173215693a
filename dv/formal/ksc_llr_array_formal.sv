// ----------------------------------------------------------------------------
// ksc_llr_array_formal.sv : LLR array proof harness for path-pointer ownership
// ----------------------------------------------------------------------------

// Steps and path copies come from free inputs, kept by assumptions to a legal tree walk: every
// step reads a parent stage that this decode has written, and every copy takes a parent that
// was live. The channel writes, partial sums and decode fields other than n_log stay free.
module ksc_llr_array_formal
  import ksc_pkg::*;
  import ksc_core_pkg::*;
#(
    parameter int RESET_CYCLES = 1
) (
    input logic clk,
    input logic rst_n,

    // channel buffer
    input logic                                chan_valid,
    input logic [       CORE_W-1:0]            chan_core,
    input logic [   CHAN_ROW_W-1:0]            chan_row,
    input logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] chan_data,
    input logic                                chan_last,
    input logic                                chan_swap,

    // decode fields
    input logic                            init_in,
    input logic [ N_LOG_W-1:0]             n_log_in,
    input logic                            pbch_in,
    input logic [NUM_RNTI-1:0]             rnti_mask_in,
    input logic [   CRC_W-1:0]             crc_seed_in,
    input logic [NUM_RNTI-1:0][RNTI_W-1:0] rnti_in,
    input logic                            et_en_in,
    input logic [   N_MAX-1:0]             frozen_in,
    input logic                            uci_in,
    input logic                            crc11_in,
    input logic [     K_W-1:0]             uci_k_in,
    input logic [   N_MAX-1:0]             pc_in,

    // steps
    input logic               step_valid_in,
    input logic               step_gstep_in,
    input logic [N_LOG_W-1:0] step_stage_in,

    // path manager
    input logic [LIST_SIZE-1:0][PE_COUNT-1:0] beta_in,
    input logic                               copy_valid_in,
    input logic [LIST_SIZE-1:0][  PATH_W-1:0] copy_parent_in,
    input logic [LIST_SIZE-1:0]               live_in
);

  // ==========================================================================
  // Design under test
  // ==========================================================================

  ksc_chan_if chan ();
  ksc_core_ctl_if ctl ();
  ksc_core_step_if step ();
  ksc_core_path_if path ();

  logic chan_full;

  ksc_llr_array u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .chan     (chan),
      .chan_swap(chan_swap),
      .chan_full(chan_full),
      .ctl      (ctl),
      .step     (step),
      .path     (path)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The proof starts in reset for RESET_CYCLES cycles from any state and never resets again
  logic [1:0] reset_count_q = '0;
  logic       started_q;

  assign started_q = reset_count_q == 2'(RESET_CYCLES);

  always_ff @(posedge clk) begin
    if (!started_q) reset_count_q <= reset_count_q + 1'b1;
  end

  always_comb assume (rst_n == started_q);

  // ==========================================================================
  // Inputs
  // ==========================================================================

  localparam int BEAT_W = STEP_BEAT_W;

  logic               cont;
  logic [N_LOG_W-1:0] cont_stage_q;
  logic               cont_gstep_q;
  logic [ BEAT_W-1:0] cont_beat_q;
  logic [ BEAT_W-1:0] beats_left_q;

  always_comb begin
    chan.valid       = chan_valid;
    chan.core        = chan_core;
    chan.row         = chan_row;
    chan.data        = chan_data;
    chan.last        = chan_last;

    ctl.init         = init_in;
    ctl.n_log        = n_log_in;
    ctl.pbch         = pbch_in;
    ctl.rnti_mask    = rnti_mask_in;
    ctl.crc_seed     = crc_seed_in;
    ctl.rnti         = rnti_in;
    ctl.et_en        = et_en_in;
    ctl.frozen       = frozen_in;
    ctl.uci          = uci_in;
    ctl.crc11        = crc11_in;
    ctl.uci_k        = uci_k_in;
    ctl.pc           = pc_in;

    // The later beats of a step follow its first beat in consecutive cycles
    cont             = beats_left_q != '0;
    step.valid       = cont || step_valid_in;
    step.first       = !cont;
    step.gstep       = cont ? cont_gstep_q : step_gstep_in;
    step.stage       = cont ? cont_stage_q : step_stage_in;
    step.beat        = cont ? cont_beat_q + 1'b1 : '0;

    path.beta        = beta_in;
    path.copy_valid  = copy_valid_in;
    path.copy_parent = copy_parent_in;
    path.live        = live_in;
  end

  // ==========================================================================
  // Tree walk model
  // ==========================================================================

  logic                                         decoding_q;
  logic                                         init_q;
  logic [  N_LOG_W-1:0]                         n_log_q;
  logic [LIST_SIZE-1:0]                         live_q;
  logic [   STAGES-1:0]                         written_q;
  logic [LIST_SIZE-1:0][STAGES-1:0][PATH_W-1:0] home_q;
  logic                                         issue;
  logic [  N_LOG_W-1:0]                         parent;

  assign issue  = step.valid && step.first;
  assign parent = step.stage + 1'b1;

  // Beats of a step at stage s: one up to 64 LLRs, else 2^s / 64
  function automatic logic [BEAT_W-1:0] extra_beats(input logic [N_LOG_W-1:0] stage);
    if (stage == N_LOG_W'(7)) return BEAT_W'(1);
    if (stage == N_LOG_W'(8)) return BEAT_W'(3);
    if (stage == N_LOG_W'(9)) return BEAT_W'(7);
    return '0;
  endfunction

  // home_q[l][s] is the bank that holds the newest stage-s LLRs of path l's lineage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding_q   <= 1'b0;
      init_q       <= 1'b0;
      n_log_q      <= '0;
      live_q       <= '0;
      written_q    <= '0;
      beats_left_q <= '0;
    end else begin
      init_q  <= ctl.init;
      n_log_q <= ctl.n_log;
      live_q  <= path.live;
      if (ctl.init) begin
        decoding_q <= 1'b1;
        written_q  <= '0;
      end

      if (issue) begin
        beats_left_q <= extra_beats(step.stage);
        cont_stage_q <= step.stage;
        cont_gstep_q <= step.gstep;
        cont_beat_q <= '0;
        written_q[step.stage] <= 1'b1;
        for (int l = 0; l < LIST_SIZE; l++) begin
          if (path.live[l]) home_q[l][step.stage] <= PATH_W'(l);
        end
      end else if (cont) begin
        beats_left_q <= beats_left_q - 1'b1;
        cont_beat_q  <= cont_beat_q + 1'b1;
      end

      if (path.copy_valid) begin
        for (int l = 0; l < LIST_SIZE; l++) begin
          if (path.live[l]) home_q[l] <= home_q[path.copy_parent[l]];
        end
      end
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  logic copy_parents_live;

  always_comb begin
    copy_parents_live = 1'b1;
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (path.live[l] && !live_q[path.copy_parent[l]]) copy_parents_live = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((ctl.n_log >= N_LOG_W'(N_LOG_MIN)) && (ctl.n_log <= N_LOG_W'(N_LOG_MAX)));
      if (!ctl.init) assume (ctl.n_log == n_log_q);

      // decode start
      if (ctl.init) assume (!step.valid && !path.copy_valid && (path.live == live_q));
      if (!decoding_q) assume (!step.valid && !path.copy_valid);
      if (init_q) assume (path.live == LIST_SIZE'(1));

      // a step reads the channel or a stage written in this decode
      if (issue) begin
        assume (step.stage < ctl.n_log);
        assume ((parent == ctl.n_log) || written_q[parent]);
      end

      // a copy falls between steps, and every new row comes from a live path
      if (path.copy_valid) begin
        assume (!step.valid && !path.pe_valid);
        assume (path.live != '0);
        assume (copy_parents_live);
      end else if (!init_q) begin
        assume (path.live == live_q);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Each live path writes through a pointer to its own bank, so no bank has two writers
  for (genvar l = 0; l < LIST_SIZE; l++) begin : g_path
    always_comb begin
      if (rst_n && path.pe_valid && path.live[l]) begin
        a_write_own : assert (u_dut.ptr_q[l][path.pe_stage] == PATH_W'(l));
      end
    end

    for (genvar m = l + 1; m < LIST_SIZE; m++) begin : g_other
      always_comb begin
        if (rst_n && path.pe_valid && path.live[l] && path.live[m]) begin
          a_write_exclusive :
          assert (u_dut.ptr_q[l][path.pe_stage] != u_dut.ptr_q[m][path.pe_stage]);
        end
      end
    end

    // A read of a stage below the channel goes to the bank of the path's own lineage
    always_comb begin
      if (rst_n && step.valid && (parent != ctl.n_log) && path.live[l]) begin
        a_read_lineage : assert (u_dut.ptr_q[l][parent] == home_q[l][parent]);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // A read through a copied pointer, a write with every path live, a g step at stage 0 and a
  // read of the stage-9 bank through a copied pointer show that the assumptions leave the lazy
  // copy exercised up to the largest bank.
  logic borrowed_read;

  always_comb begin
    borrowed_read = 1'b0;
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (step.valid && (parent != ctl.n_log) && path.live[l] &&
          (u_dut.ptr_q[l][parent] != PATH_W'(l))) begin
        borrowed_read = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_borrowed_read : cover (borrowed_read);

      c_all_live_write : cover (path.pe_valid && (path.live == '1));

      c_borrowed_gstep :
      cover (borrowed_read && step.gstep && (step.stage == '0) && (path.live[7]));

      c_borrowed_top : cover (borrowed_read && (parent == N_LOG_W'(N_LOG_MAX - 1)));
    end
  end

endmodule
