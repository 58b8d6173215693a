// ----------------------------------------------------------------------------
// ksc_llr_array.sv : stage banks, path pointers and f/g processing elements
// ----------------------------------------------------------------------------

module ksc_llr_array
  import ksc_pkg::*;
  import ksc_core_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
           ksc_chan_if.core_in    chan,
    input  logic                  chan_swap,
    output logic                  chan_full,
           ksc_core_ctl_if.unit   ctl,
           ksc_core_step_if.array step,
           ksc_core_path_if.array path
);

  localparam int WIN = 2 * PE_COUNT;
  localparam int WIDE_W = LLR_W + 1;

  // Saturated PE magnitude
  function automatic llr_abs_t sat_abs(input logic [WIDE_W-1:0] value);
    return value[LLR_W-1] ? llr_abs_t'(LLR_MAX) : value[ABS_W-1:0];
  endfunction

  // ==========================================================================
  // Channel buffers
  // ==========================================================================

  // -128 never comes from rate recovery, but it is clamped to keep the internal range symmetric
  llr_t [N_MAX-1:0] chan_next;
  llr_t [N_MAX-1:0] chan_cur;
  logic             chan_hit;

  assign chan_hit = chan.valid && (chan.core == CORE_W'(CORE_ID));

  always_ff @(posedge clk) begin
    if (chan_hit) begin
      for (int i = 0; i < CHAN_ROW_LLRS; i++) begin
        chan_next[CHAN_ROW_LLRS*chan.row+i] <= (chan.data[i] == llr_t'(-LLR_MAX - 1)) ? llr_t'(-LLR_MAX) : chan.data[i];
      end
    end
    if (chan_swap) chan_cur <= chan_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_full <= 1'b0;
    end else if (chan_hit && chan.last) begin
      chan_full <= 1'b1;
    end else if (chan_swap) begin
      chan_full <= 1'b0;
    end
  end

  // ==========================================================================
  // Path pointers
  // ==========================================================================

  // Bank set per slot and stage. A copy moves whole rows, and the first beat of pass A makes
  // every slot the owner of its own bank at the step's stage.
  logic [LIST_MAX-1:0][STAGES-1:0][PATH_W-1:0] ptr_q;
  logic [ N_LOG_W-1:0]                         parent_stage;

  assign parent_stage = step.stage + N_LOG_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else if (path.copy_valid) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        if (path.live[l]) begin
          logic [STAGES-1:0][PATH_W-1:0] row;
          row = '0;
          for (int m = 0; m < LIST_MAX; m++) row = row | (path.copy_from[l][m] ? ptr_q[m] : '0);
          ptr_q[l] <= row;
        end
      end
    end else if (step.valid && step.first) begin
      for (int l = 0; l < LIST_MAX; l++) ptr_q[l][step.stage] <= PATH_W'(l);
    end
  end

  // ==========================================================================
  // Stage banks and read windows
  // ==========================================================================

  // PE stage registers. pe_gstep_q is kept once per lane to split its fan-out over the PEs.
  logic                                                pe_valid_q;
  logic     [ PASS_PATHS-1:0]                          pe_gstep_q;
  logic     [    N_LOG_W-1:0]                          pe_stage_q;
  logic     [STEP_BEAT_W-1:0]                          pe_beat_q;
  logic                                                pe_first_q;
  logic                                                pe_pass_q;
  llr_t     [ PASS_PATHS-1:0][ PE_COUNT-1:0]           pe_a_q;
  llr_t     [ PASS_PATHS-1:0][ PE_COUNT-1:0]           pe_b_q;
  llr_t     [ PASS_PATHS-1:0][ PE_COUNT-1:0]           pe_out;

  // Operand magnitudes of the ordered lanes
  llr_abs_t [ PASS_PATHS-1:0][NODE_BITS-1:0]           pe_a_abs_q;
  llr_abs_t [ PASS_PATHS-1:0][NODE_BITS-1:0]           pe_b_abs_q;

  // Stage 0 is never a parent, so leaf LLRs are kept only in the PE output register
  llr_t     [     STAGES-1:0][ LIST_MAX-1:0][WIN-1:0] win;

  // Banks written in the PE cycle, those of the live slots of the PE pass
  logic     [   LIST_MAX-1:0]                          bank_write;

  always_comb begin
    for (int q = 0; q < LIST_MAX; q++) begin
      bank_write[q] = pe_valid_q && (pe_pass_q == 1'(q / PASS_PATHS)) && path.live[q];
    end
  end

  always_comb begin
    for (int q = 0; q < LIST_MAX; q++) win[0][q] = '0;
  end

  for (genvar s = 1; s < STAGES; s++) begin : g_bank
    localparam int SIZE = 1 << s;
    localparam int HALF = SIZE / 2;
    localparam int PE_LANES = (SIZE < PE_COUNT) ? SIZE : PE_COUNT;
    localparam int BEATS = (SIZE + PE_COUNT - 1) / PE_COUNT;

    llr_t mem[LIST_MAX][SIZE];

    // Write own bank
    always_ff @(posedge clk) begin
      if (pe_stage_q == N_LOG_W'(s)) begin
        for (int q = 0; q < LIST_MAX; q++) begin
          if (bank_write[q]) begin
            for (int b = 0; b < BEATS; b++) begin
              if (pe_beat_q == STEP_BEAT_W'(b)) begin
                for (int i = 0; i < PE_LANES; i++) begin
                  mem[q][PE_COUNT*b+i] <= pe_out[q%PASS_PATHS][i];
                end
              end
            end
          end
        end
      end
    end

    // Read window
    if (SIZE <= WIN) begin : g_small
      always_comb begin
        for (int q = 0; q < LIST_MAX; q++) begin
          win[s][q] = '0;
          for (int i = 0; i < HALF; i++) begin
            win[s][q][i]          = mem[q][i];
            win[s][q][PE_COUNT+i] = mem[q][HALF+i];
          end
        end
      end
    end else begin : g_wide
      always_comb begin
        for (int q = 0; q < LIST_MAX; q++) begin
          win[s][q] = '0;
          for (int b = 0; b < HALF / PE_COUNT; b++) begin
            if (step.beat == STEP_BEAT_W'(b)) begin
              for (int i = 0; i < PE_COUNT; i++) begin
                win[s][q][i]          = mem[q][PE_COUNT*b+i];
                win[s][q][PE_COUNT+i] = mem[q][HALF+PE_COUNT*b+i];
              end
            end
          end
        end
      end
    end
  end

  // Channel window
  llr_t [WIN-1:0] chan_win;

  always_comb begin
    chan_win = '0;
    for (int n = N_LOG_MIN; n <= N_LOG_MAX; n++) begin
      if (ctl.n_log == N_LOG_W'(n)) begin
        for (int b = 0; b < (((1 << n) / 2 + PE_COUNT - 1) / PE_COUNT); b++) begin
          if (step.beat == STEP_BEAT_W'(b)) begin
            for (int i = 0; i < PE_COUNT && i < (1 << n) / 2; i++) begin
              chan_win[i]          = chan_cur[PE_COUNT*b+i];
              chan_win[PE_COUNT+i] = chan_cur[(1<<n)/2+PE_COUNT*b+i];
            end
          end
        end
      end
    end
  end

  // Stage select and crossbar. Port l serves slot l in pass A and slot 8 + l in pass B, and
  // after a copy it may read a bank of either half, so each port selects among 16 banks. The
  // pointer row is picked by the pass first, because step.pass comes straight from a register.
  llr_t [  LIST_MAX-1:0][   WIN-1:0] stage_win;
  logic [PASS_PATHS-1:0][PATH_W-1:0] read_bank;
  llr_t [PASS_PATHS-1:0][   WIN-1:0] path_win;

  always_comb begin
    for (int q = 0; q < LIST_MAX; q++) begin
      stage_win[q] = '0;
      for (int s = 1; s < STAGES; s++) begin
        if (parent_stage == N_LOG_W'(s)) stage_win[q] = win[s][q];
      end
    end
    for (int l = 0; l < PASS_PATHS; l++) begin
      logic [STAGES-1:0][PATH_W-1:0] row;
      row          = step.pass ? ptr_q[PASS_PATHS+l] : ptr_q[l];
      read_bank[l] = '0;
      for (int s = 1; s < STAGES; s++) begin
        if (parent_stage == N_LOG_W'(s)) read_bank[l] = row[s];
      end
      path_win[l] = (parent_stage == ctl.n_log) ? chan_win : stage_win[read_bank[l]];
    end
  end

  // ==========================================================================
  // Read register
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pe_valid_q <= 1'b0;
      pe_gstep_q <= '0;
      pe_stage_q <= '0;
      pe_beat_q  <= '0;
      pe_first_q <= 1'b0;
      pe_pass_q  <= 1'b0;
    end else begin
      pe_valid_q <= step.valid;
      pe_gstep_q <= {PASS_PATHS{step.gstep}};
      pe_stage_q <= step.stage;
      pe_beat_q  <= step.beat;
      pe_first_q <= step.beat == '0;
      pe_pass_q  <= step.pass;
    end
  end

  always_ff @(posedge clk) begin
    if (step.valid) begin
      for (int l = 0; l < PASS_PATHS; l++) begin
        pe_a_q[l] <= path_win[l][PE_COUNT-1:0];
        pe_b_q[l] <= path_win[l][WIN-1:PE_COUNT];
        for (int i = 0; i < NODE_BITS; i++) begin
          pe_a_abs_q[l][i] <= llr_abs(path_win[l][i]);
          pe_b_abs_q[l][i] <= llr_abs(path_win[l][PE_COUNT+i]);
        end
      end
    end
  end

  // ==========================================================================
  // Processing elements
  // ==========================================================================

  // Outputs and statistics inputs
  llr_abs_t [PASS_PATHS-1:0][PE_COUNT-1:0] pe_mag;
  logic     [PASS_PATHS-1:0][PE_COUNT-1:0] pe_neg;
  llr_abs_t [PASS_PATHS-1:0][PE_COUNT-1:0] pe_neg_mag;
  llr_abs_t [PASS_PATHS-1:0][PE_COUNT-1:0] pe_pos_mag;
  logic     [PASS_PATHS-1:0][PE_COUNT-1:0] pe_sign;

  // beta arrives late, so both outputs of every PE are formed from the registers and beta makes
  // only the last pick. The f step splits its sums by pe_sign, which can be set on a zero output
  // and saves the zero test there, while pe_neg is the exact sign for the hard decisions.
  always_comb begin
    for (int l = 0; l < PASS_PATHS; l++) begin
      for (int i = 0; i < PE_COUNT; i++) begin
        llr_t                              a;
        llr_t                              b;
        logic     [WIDE_W-1:0]             a_wide;
        logic     [WIDE_W-1:0]             b_wide;
        llr_abs_t                          a_mag;
        llr_abs_t                          b_mag;
        logic     [       1:0][WIDE_W-1:0] sum;
        logic     [       1:0][WIDE_W-1:0] sum_inv;
        logic                              a_less;
        llr_abs_t                          low;
        llr_abs_t [       1:0]             mag;
        logic     [       1:0]             neg;
        llr_abs_t [       1:0]             neg_mag;
        llr_abs_t [       1:0]             pos_mag;
        a             = pe_a_q[l][i];
        b             = pe_b_q[l][i];
        a_wide        = {a[LLR_W-1], a};
        b_wide        = {b[LLR_W-1], b};
        a_mag         = llr_abs(a);
        b_mag         = llr_abs(b);

        // g sums and negations
        sum[0]        = b_wide + a_wide;
        sum[1]        = b_wide - a_wide;
        sum_inv[0]    = -b_wide - a_wide;
        sum_inv[1]    = a_wide - b_wide;

        // f minimum, |a| < |b| when both sums share a sign
        a_less        = sum[0][WIDE_W-1] == sum[1][WIDE_W-1];
        low           = a_less ? a_mag : b_mag;

        pe_sign[l][i] = a[LLR_W-1] ^ b[LLR_W-1];
        for (int beta = 0; beta < 2; beta++) begin
          if (pe_gstep_q[l]) begin
            neg[beta] = sum[beta][WIDE_W-1];
            pos_mag[beta] = neg[beta] ? '0 : sat_abs(sum[beta]);
            neg_mag[beta] = neg[beta] ? sat_abs(sum_inv[beta]) : '0;
            mag[beta] = pos_mag[beta] | neg_mag[beta];
          end else begin
            mag[beta] = low;
            neg[beta] = pe_sign[l][i] && (a != '0) && (b != '0);
            neg_mag[beta] = pe_sign[l][i] ? low : '0;
            pos_mag[beta] = pe_sign[l][i] ? '0 : low;
          end
        end

        pe_mag[l][i] = mag[path.beta[l][i]];
        pe_neg[l][i] = neg[path.beta[l][i]];
        pe_neg_mag[l][i] = neg_mag[path.beta[l][i]];
        pe_pos_mag[l][i] = pos_mag[path.beta[l][i]];

        // Signed output
        pe_out[l][i] = pe_neg[l][i] ? -llr_t'({1'b0, pe_mag[l][i]}) : llr_t'({1'b0, pe_mag[l][i]});
      end
    end
  end

  // The ordered lanes take a g magnitude from the operand magnitudes, as their saturated sum when
  // the signs agree after beta and as their difference otherwise, so the reliability order does
  // not wait for the g carry chain and its absolute value. This equals pe_mag because no internal
  // LLR is -128.
  llr_abs_t [PASS_PATHS-1:0][NODE_BITS-1:0] order_mag;

  always_comb begin
    for (int l = 0; l < PASS_PATHS; l++) begin
      for (int i = 0; i < NODE_BITS; i++) begin
        llr_abs_t           a_abs;
        llr_abs_t           b_abs;
        logic               sign_differs;
        logic     [ABS_W:0] total;
        logic     [ABS_W:0] a_minus_b;
        llr_abs_t           b_minus_a;
        logic               b_larger;
        llr_abs_t           sum_abs;
        llr_abs_t           diff_abs;
        llr_abs_t           low_abs;
        llr_abs_t [    1:0] mag;
        a_abs        = pe_a_abs_q[l][i];
        b_abs        = pe_b_abs_q[l][i];
        sign_differs = pe_a_q[l][i][LLR_W-1] ^ pe_b_q[l][i][LLR_W-1];

        // Magnitude sum and difference
        total        = {1'b0, a_abs} + {1'b0, b_abs};
        a_minus_b    = {1'b0, a_abs} - {1'b0, b_abs};
        b_minus_a    = b_abs - a_abs;
        b_larger     = a_minus_b[ABS_W];
        sum_abs      = total[ABS_W] ? llr_abs_t'(LLR_MAX) : total[ABS_W-1:0];
        diff_abs     = b_larger ? b_minus_a : a_minus_b[ABS_W-1:0];
        low_abs      = b_larger ? a_abs : b_abs;

        // beta 0 adds a, beta 1 subtracts it
        for (int beta = 0; beta < 2; beta++) begin
          if (!pe_gstep_q[l]) mag[beta] = low_abs;
          else if (sign_differs == beta[0]) mag[beta] = sum_abs;
          else mag[beta] = diff_abs;
        end
        order_mag[l][i] = mag[path.beta[l][i]];
      end
    end
  end

  assign path.step_valid = step.valid;
  assign path.step_stage = step.stage;
  assign path.step_beat  = step.beat;
  assign path.step_pass  = step.pass;
  assign path.pe_valid   = pe_valid_q;
  assign path.pe_gstep   = pe_gstep_q[0];
  assign path.pe_stage   = pe_stage_q;
  assign path.pe_pass    = pe_pass_q;

  // ==========================================================================
  // Node statistics
  // ==========================================================================

  // Lane l forms the statistics of slot l in pass A and of slot 8 + l in pass B, and keeps the
  // order of each pass in its own registers until the node issues.
  localparam int PASSES = LIST_MAX / PASS_PATHS;

  for (genvar l = 0; l < PASS_PATHS; l++) begin : g_stat
    logic     [PASSES-1:0][NODE_BITS-1:0]                 hard;
    logic     [PASSES-1:0][NODE_BITS-1:0][NODE_POS_W-1:0] order;
    llr_abs_t [PASSES-1:0][NODE_BITS-1:0]                 order_abs;
    llr_abs_t [PASSES-1:0]                                least_abs;
    logic     [PASSES-1:0]                                parity;
    llr_abs_t [PASSES-1:0]                                parity_abs;

    ksc_core_node_stat u_stat (
        .clk          (clk),
        .load         (pe_valid_q),
        .pass         (pe_pass_q),
        .magnitude    (order_mag[l]),
        .negative     (pe_neg[l]),
        .neg_magnitude(pe_neg_mag[l]),
        .pos_magnitude(pe_pos_mag[l]),
        .stage        (pe_stage_q),
        .neg_sum      (path.neg_sum[l]),
        .pos_sum      (path.pos_sum[l]),
        .hard         (hard),
        .order        (order),
        .order_abs    (order_abs),
        .least_abs    (least_abs),
        .parity       (parity),
        .parity_abs   (parity_abs)
    );

    for (genvar p = 0; p < PASSES; p++) begin : g_slot
      assign path.hard[PASS_PATHS*p+l]       = hard[p];
      assign path.order[PASS_PATHS*p+l]      = order[p];
      assign path.order_abs[PASS_PATHS*p+l]  = order_abs[p];
      assign path.least_abs[PASS_PATHS*p+l]  = least_abs[p];
      assign path.parity[PASS_PATHS*p+l]     = parity[p];
      assign path.parity_abs[PASS_PATHS*p+l] = parity_abs[p];
    end
  end

  // Beat sums of the pass a cycle after its PE cycle
  logic alpha_valid_q;
  logic alpha_first_q;
  logic alpha_pass_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alpha_valid_q <= 1'b0;
      alpha_first_q <= 1'b0;
      alpha_pass_q  <= 1'b0;
    end else begin
      alpha_valid_q <= pe_valid_q;
      alpha_first_q <= pe_first_q;
      alpha_pass_q  <= pe_pass_q;
    end
  end

  assign path.alpha_valid = alpha_valid_q;
  assign path.alpha_first = alpha_first_q;
  assign path.alpha_pass  = alpha_pass_q;

endmodule
