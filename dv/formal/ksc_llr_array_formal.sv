// ----------------------------------------------------------------------------
// ksc_llr_array_formal.sv : LLR array proof harness for path-pointer ownership
// ----------------------------------------------------------------------------

// Steps and path copies come from free inputs, kept by assumptions to a legal tree walk. Every
// step reads a parent stage that this decode has written, and every copy takes a parent that
// was live. The channel writes, partial sums and decode fields other than n_log and list16 stay
// free.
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
    input logic                            list16_in,

    // steps
    input logic               step_valid_in,
    input logic               step_gstep_in,
    input logic [N_LOG_W-1:0] step_stage_in,

    // path manager
    input logic [PASS_PATHS-1:0][PE_COUNT-1:0] beta_in,
    input logic                                copy_valid_in,
    input logic [  LIST_MAX-1:0][  PATH_W-1:0] copy_parent_in,
    input logic [  LIST_MAX-1:0]               live_in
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

  // Later beats of a step follow its first beat in consecutive cycles, pass A's and then at
  // L = 16 pass B's, as the tree controller issues them
  logic               cont_q;
  logic [N_LOG_W-1:0] cont_stage_q;
  logic               cont_gstep_q;
  logic [ BEAT_W-1:0] cont_beat_q;
  logic [ BEAT_W-1:0] cont_last_q;
  logic               cont_pass_q;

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
    ctl.list16       = list16_in;

    step.valid       = cont_q || step_valid_in;
    step.first       = !cont_q;
    step.gstep       = cont_q ? cont_gstep_q : step_gstep_in;
    step.stage       = cont_q ? cont_stage_q : step_stage_in;
    step.beat        = cont_q ? cont_beat_q : '0;
    step.pass        = cont_q && cont_pass_q;

    path.beta        = beta_in;
    path.copy_valid  = copy_valid_in;
    path.copy_parent = copy_parent_in;
    for (int l = 0; l < LIST_MAX; l++) begin
      path.copy_from[l] = LIST_MAX'(1) << copy_parent_in[l];
    end
    path.live        = live_in;
  end

  // ==========================================================================
  // Tree walk model
  // ==========================================================================

  logic                                        decoding_q;
  logic                                        init_q;
  logic [ N_LOG_W-1:0]                         n_log_q;
  logic                                        list16_q;
  logic [LIST_MAX-1:0]                         live_q;
  logic [  STAGES-1:0]                         written_q;
  logic [LIST_MAX-1:0][STAGES-1:0][PATH_W-1:0] home_q;
  logic                                        issue;
  logic [ N_LOG_W-1:0]                         parent;
  logic                                        step_end;
  logic                                        step_end_q;

  assign issue  = step.valid && step.first;
  assign parent = step.stage + 1'b1;

  // Last beat of a step at stage s: beat 0 up to 64 LLRs, else 2^s / 64 - 1
  function automatic logic [BEAT_W-1:0] last_beat(input logic [N_LOG_W-1:0] stage);
    if (stage == N_LOG_W'(7)) return BEAT_W'(1);
    if (stage == N_LOG_W'(8)) return BEAT_W'(3);
    if (stage == N_LOG_W'(9)) return BEAT_W'(7);
    return '0;
  endfunction

  // Last beat of a step
  assign step_end = step.valid && (step.beat == (issue ? last_beat(step.stage) : cont_last_q)) &&
      (step.pass || !ctl.list16);

  // home_q[l][s] is the bank that holds the newest stage-s LLRs of slot l's lineage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding_q  <= 1'b0;
      init_q      <= 1'b0;
      step_end_q  <= 1'b0;
      n_log_q     <= '0;
      list16_q    <= 1'b0;
      live_q      <= '0;
      written_q   <= '0;
      cont_q      <= 1'b0;
      cont_pass_q <= 1'b0;
    end else begin
      init_q     <= ctl.init;
      step_end_q <= step_end;
      n_log_q    <= ctl.n_log;
      list16_q   <= ctl.list16;
      live_q     <= path.live;
      if (ctl.init) begin
        decoding_q <= 1'b1;
        written_q  <= '0;
      end

      if (issue) begin
        cont_stage_q          <= step.stage;
        cont_gstep_q          <= step.gstep;
        cont_last_q           <= last_beat(step.stage);
        cont_beat_q           <= (last_beat(step.stage) != '0) ? BEAT_W'(1) : '0;
        cont_pass_q           <= last_beat(step.stage) == '0;
        cont_q                <= ctl.list16 || (last_beat(step.stage) != '0);
        written_q[step.stage] <= 1'b1;
        for (int l = 0; l < LIST_MAX; l++) begin
          if (path.live[l]) home_q[l][step.stage] <= PATH_W'(l);
        end
      end else if (cont_q) begin
        if (cont_beat_q != cont_last_q) begin
          cont_beat_q <= cont_beat_q + 1'b1;
        end else if (ctl.list16 && !cont_pass_q) begin
          cont_beat_q <= '0;
          cont_pass_q <= 1'b1;
        end else begin
          cont_q <= 1'b0;
        end
      end

      if (path.copy_valid) begin
        for (int l = 0; l < LIST_MAX; l++) begin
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
    for (int l = 0; l < LIST_MAX; l++) begin
      if (path.live[l] && !live_q[path.copy_parent[l]]) copy_parents_live = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((ctl.n_log >= N_LOG_W'(N_LOG_MIN)) && (ctl.n_log <= N_LOG_W'(N_LOG_MAX)));
      if (!ctl.init) assume ((ctl.n_log == n_log_q) && (ctl.list16 == list16_q));

      // decode start
      if (ctl.init) assume (!step.valid && !path.copy_valid && (path.live == live_q));
      if (!decoding_q) assume (!step.valid && !path.copy_valid);
      if (init_q) assume (path.live == LIST_MAX'(1));

      // L = 8 uses slots 0 to 7 only
      if (!ctl.list16) assume (path.live[LIST_MAX-1:PASS_PATHS] == '0);

      // At L = 8 a step's first beat leaves one cycle after the last beat of the step before it,
      // while at L = 16 pass B's beats fill that cycle
      if (issue && !ctl.list16) assume (!step_end_q);

      // a step reads the channel or a stage written in this decode
      if (issue) begin
        assume (step.stage < ctl.n_log);
        assume ((parent == ctl.n_log) || written_q[parent]);
      end

      // a copy falls between steps, and every new row comes from a live slot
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

  // Each live slot writes through a pointer to its own bank, so no bank has two writers, and
  // only the slots of the PE pass write.
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path
    always_comb begin
      if (rst_n && path.pe_valid && path.live[l]) begin
        a_write_own : assert (u_dut.ptr_q[l][path.pe_stage] == PATH_W'(l));
      end
    end

    always_comb begin
      if (rst_n && u_dut.bank_write[l]) begin
        a_write_pass : assert (path.pe_pass == 1'(l / PASS_PATHS));
      end
    end

    for (genvar m = l + 1; m < LIST_MAX; m++) begin : g_other
      always_comb begin
        if (rst_n && path.pe_valid && path.live[l] && path.live[m]) begin
          a_write_exclusive :
          assert (u_dut.ptr_q[l][path.pe_stage] != u_dut.ptr_q[m][path.pe_stage]);
        end
      end
    end
  end

  // A read of a stage below the channel goes to the bank of the slot's own lineage, and no pass
  // writes that bank in the read cycle
  logic [PASS_PATHS-1:0][PATH_W-1:0] port_slot;
  logic [PASS_PATHS-1:0][PATH_W-1:0] port_bank;

  always_comb begin
    for (int l = 0; l < PASS_PATHS; l++) begin
      port_slot[l] = step.pass ? PATH_W'(PASS_PATHS + l) : PATH_W'(l);
      port_bank[l] = u_dut.read_bank[l];
    end
  end

  for (genvar l = 0; l < PASS_PATHS; l++) begin : g_port
    always_comb begin
      if (rst_n && step.valid && (parent != ctl.n_log) && path.live[port_slot[l]]) begin
        a_read_lineage : assert (port_bank[l] == home_q[port_slot[l]][parent]);
        a_read_not_written :
        assert (!(u_dut.bank_write[port_bank[l]] && (path.pe_stage == parent)));
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // A read through a copied pointer, a read across the passes in each direction, a write with
  // every slot live, a g step at stage 0, a read of the largest parent bank through a copied
  // pointer and pass A reading the stage that pass B writes in the same cycle show that the
  // assumptions leave the lazy copy exercised.
  logic borrowed_read;
  logic read_a_from_b;
  logic read_b_from_a;

  always_comb begin
    borrowed_read = 1'b0;
    read_a_from_b = 1'b0;
    read_b_from_a = 1'b0;
    for (int l = 0; l < PASS_PATHS; l++) begin
      if (step.valid && (parent != ctl.n_log) && path.live[port_slot[l]] &&
          (port_bank[l] != port_slot[l])) begin
        borrowed_read = 1'b1;
        if (!step.pass && (port_bank[l] >= PATH_W'(PASS_PATHS))) read_a_from_b = 1'b1;
        if (step.pass && (port_bank[l] < PATH_W'(PASS_PATHS))) read_b_from_a = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_borrowed_read : cover (borrowed_read);

      c_all_live_write : cover (path.pe_valid && (path.live == '1));

      c_borrowed_gstep :
      cover (borrowed_read && step.gstep && (step.stage == '0) && path.live[LIST_MAX-1]);

      c_borrowed_top : cover (borrowed_read && (parent == N_LOG_W'(N_LOG_MAX - 1)));

      c_read_a_from_b : cover (read_a_from_b);

      c_read_b_from_a : cover (read_b_from_a);

      c_read_beside_write :
      cover (step.valid && !step.pass && path.pe_valid && path.pe_pass &&
             (path.pe_stage == parent) && (path.live == '1));
    end
  end

endmodule
