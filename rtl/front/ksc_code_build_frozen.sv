// ----------------------------------------------------------------------------
// ksc_code_build_frozen.sv : frozen-set stream over the reliability sequence
// ----------------------------------------------------------------------------

module ksc_code_build_frozen
  import ksc_pkg::*;
  import ksc_tables_pkg::*;
#(
    parameter int STREAM_LANES = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
    input  logic                               stop,
    input  logic [         K_W-1:0]            count,
    input  logic [    UCI_ER_W-1:0]            e,
    input  logic [     N_LOG_W-1:0]            n_log,
    input  logic                               puncture,
    output logic                               done,
    output logic [       N_MAX-1:0]            frozen,
    // Q_I positions in reliability order
    output logic                               pick_valid,
    output logic                               pick_last,
    output logic [STREAM_LANES-1:0]            pick,
    output logic [STREAM_LANES-1:0][  K_W-1:0] pick_left,
    output logic [STREAM_LANES-1:0][POS_W-1:0] pick_pos
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int STREAM_LANE_W = $clog2(STREAM_LANES + 1);
  localparam int LANE_W = $clog2(STREAM_LANES);
  localparam int BEATS = RELIABILITY_1024_LEN / STREAM_LANES;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int ENTRY_W = BEAT_W + LANE_W;
  localparam int SUBBLOCK_SHIFT_W = 3;
  localparam int RATE_W = 16;

  // Inverse of the sub-block pattern, so a u position finds its place in y. The function
  // runs at elaboration only, so line coverage leaves it out.
  // verilator coverage_off
  function automatic logic [SUBBLOCK_LEN-1:0][SUBBLOCK_W-1:0] subblock_inverse();
    logic [SUBBLOCK_LEN-1:0][SUBBLOCK_W-1:0] inverse;
    for (int i = 0; i < SUBBLOCK_LEN; i++) begin
      inverse[SUBBLOCK_PATTERN[i]] = SUBBLOCK_W'(i);
    end
    return inverse;
  endfunction
  // verilator coverage_on

  localparam logic [SUBBLOCK_LEN-1:0][SUBBLOCK_W-1:0] SUBBLOCK_INVERSE = subblock_inverse();

  typedef enum logic [1:0] {
    RM_REPEAT   = 2'd0,
    RM_PUNCTURE = 2'd1,
    RM_SHORTEN  = 2'd2
  } rate_match_e;

  // ==========================================================================
  // Rate-matching parameters
  // ==========================================================================

  logic        [          RATE_W-1:0] code_length;
  logic        [          RATE_W-1:0] e_wide;
  logic        [          RATE_W-1:0] low_three_quarter;
  logic        [          RATE_W-1:0] low_nine_sixteenth;
  rate_match_e                        mode_next;

  logic        [             POS_W:0] length_q;
  logic        [SUBBLOCK_SHIFT_W-1:0] shift_q;
  logic        [           POS_W-1:0] offset_mask_q;
  rate_match_e                        mode_q;
  logic        [             POS_W:0] bound_q;
  logic        [          RATE_W-1:0] low_q;

  assign code_length        = RATE_W'(1) << n_log;
  assign e_wide             = RATE_W'(e);
  assign low_three_quarter  = (RATE_W'(3) * code_length - RATE_W'(2) * e_wide + RATE_W'(3)) >> 2;
  assign low_nine_sixteenth = (RATE_W'(9) * code_length - RATE_W'(4) * e_wide + RATE_W'(15)) >> 4;

  always_comb begin
    if (e_wide >= code_length) begin
      mode_next = RM_REPEAT;
    end else if (puncture) begin
      mode_next = RM_PUNCTURE;
    end else begin
      mode_next = RM_SHORTEN;
    end
  end

  // Puncturing compares the y index with N - E, shortening with E. With E = 108 AL every
  // punctured DCI code has E >= 3N/4, so only a UCI segment reaches the 9N/16 rule.
  always_ff @(posedge clk) begin
    if (start) begin
      length_q      <= (POS_W + 1)'(code_length);
      shift_q       <= SUBBLOCK_SHIFT_W'(n_log - N_LOG_W'(N_LOG_MIN));
      offset_mask_q <= POS_W'((code_length >> N_LOG_MIN) - RATE_W'(1));
      mode_q        <= mode_next;
      bound_q       <= (POS_W + 1)'((mode_next == RM_PUNCTURE) ? code_length - e_wide : e_wide);
      if (RATE_W'(4) * e_wide >= RATE_W'(3) * code_length) begin
        low_q <= low_three_quarter;
      end else begin
        low_q <= low_nine_sixteenth;
      end
    end
  end

  // ==========================================================================
  // Beat counter
  // ==========================================================================

  // N = 1,024 streams the whole 1,024-entry sequence, a shorter code only the 512-entry one
  logic              long_q;
  logic              issue;
  logic [BEAT_W-1:0] beat;
  logic              beat_last;

  ksc_code_build_beat #(
      .BEATS(BEATS)
  ) u_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .stop (stop),
      .half (n_log != N_LOG_W'(N_LOG_MAX)),
      .issue(issue),
      .beat (beat),
      .last (beat_last)
  );

  // ==========================================================================
  // Reliability read
  // ==========================================================================

  logic                               read_valid_q;
  logic                               read_last_q;
  logic [STREAM_LANES-1:0][POS_W-1:0] read_pos_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= issue;
      read_last_q  <= beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      long_q <= n_log == N_LOG_W'(N_LOG_MAX);
    end
  end

  // Eight entries a beat from the most reliable end
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < STREAM_LANES; lane++) begin
      logic [ENTRY_W-1:0] entry;
      entry = ~{beat, LANE_W'(lane)};
      if (long_q) begin
        read_pos_q[lane] <= POS_W'(RELIABILITY_1024[entry]);
      end else begin
        read_pos_q[lane] <= POS_W'(RELIABILITY_512[entry[RELIABILITY_W-1:0]]);
      end
    end
  end

  // ==========================================================================
  // Position filter
  // ==========================================================================

  logic [STREAM_LANES-1:0][POS_W-1:0] y_index;
  logic [STREAM_LANES-1:0]            candidate;

  always_comb begin
    for (int lane = 0; lane < STREAM_LANES; lane++) begin
      logic [     POS_W-1:0] pos;
      logic [SUBBLOCK_W-1:0] block;
      logic                  below_bound;
      logic                  forced;
      pos           = read_pos_q[lane];
      block         = SUBBLOCK_W'(pos >> shift_q);
      y_index[lane] = (POS_W'(SUBBLOCK_INVERSE[block]) << shift_q) | (pos & offset_mask_q);
      below_bound   = (POS_W + 1)'(y_index[lane]) < bound_q;
      unique case (mode_q)
        RM_PUNCTURE: forced = below_bound || (RATE_W'(pos) < low_q);
        RM_SHORTEN:  forced = !below_bound;
        default:     forced = 1'b0;
      endcase
      candidate[lane] = ((POS_W + 1)'(pos) < length_q) && !forced;
    end
  end

  logic                               filter_valid_q;
  logic                               filter_last_q;
  logic [STREAM_LANES-1:0]            filter_candidate_q;
  logic [STREAM_LANES-1:0][POS_W-1:0] filter_pos_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_valid_q <= 1'b0;
      filter_last_q  <= 1'b0;
    end else begin
      filter_valid_q <= read_valid_q;
      filter_last_q  <= read_last_q;
    end
  end

  always_ff @(posedge clk) begin
    filter_candidate_q <= candidate;
    filter_pos_q       <= read_pos_q;
  end

  // ==========================================================================
  // Information marking
  // ==========================================================================

  logic [          K_W-1:0]          remaining_q;
  logic [ STREAM_LANES-1:0]          take;
  logic [ STREAM_LANES-1:0][K_W-1:0] left;
  logic [STREAM_LANE_W-1:0]          ahead;
  logic [        N_MAX-1:0]          clear;

  // Candidates in lower lanes
  always_comb begin
    ahead = '0;
    for (int lane = 0; lane < STREAM_LANES; lane++) begin
      take[lane] = filter_candidate_q[lane] && (K_W'(ahead) < remaining_q);
      left[lane] = remaining_q - K_W'(ahead);
      ahead      = ahead + STREAM_LANE_W'(filter_candidate_q[lane]);
    end
  end

  // The beat takes min(candidates, remaining), so the count is subtracted with a floor at zero
  // from the candidates alone, off the lane compares
  logic [STREAM_LANE_W-1:0] candidates;

  assign candidates = STREAM_LANE_W'($countones(filter_candidate_q));

  always_ff @(posedge clk) begin
    if (start) begin
      remaining_q <= count;
    end else if (filter_valid_q) begin
      if (remaining_q > K_W'(candidates)) begin
        remaining_q <= remaining_q - K_W'(candidates);
      end else begin
        remaining_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Frozen map
  // ==========================================================================

  // The picks are registered before the 1,024-bit map, so the count compare and the position
  // decode sit in different cycles. Done still rises with the last beat's picks, a cycle before
  // the map settles, because the first frozen word is read a cycle after done. A cut beat
  // settles before the next start.
  logic                               mark_valid_q;
  logic [STREAM_LANES-1:0]            mark_take_q;
  logic [STREAM_LANES-1:0][POS_W-1:0] mark_pos_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
    end else begin
      mark_valid_q <= filter_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    mark_take_q <= take;
    mark_pos_q  <= filter_pos_q;
  end

  always_comb begin
    clear = '0;
    for (int lane = 0; lane < STREAM_LANES; lane++) begin
      if (mark_take_q[lane]) begin
        clear[mark_pos_q[lane]] = 1'b1;
      end
    end
  end

  // Positions at or above N are never cleared, so they stay frozen in the written words
  always_ff @(posedge clk) begin
    if (start) begin
      frozen <= '1;
    end else if (mark_valid_q) begin
      frozen <= frozen & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (start) begin
      done <= 1'b0;
    end else if (filter_valid_q && filter_last_q) begin
      done <= 1'b1;
    end
  end

  assign pick_valid = filter_valid_q;
  assign pick_last  = filter_last_q;
  assign pick       = take;
  assign pick_left  = left;
  assign pick_pos   = filter_pos_q;

endmodule
