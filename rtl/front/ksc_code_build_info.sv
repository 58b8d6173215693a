// ----------------------------------------------------------------------------
// ksc_code_build_info.sv : input-interleaver stream into CRC-role words
// ----------------------------------------------------------------------------

module ksc_code_build_info
  import ksc_pkg::*;
  import ksc_tables_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic [        A_W-1:0] a,
    output logic                   word_valid,
    output logic [CODE_ADDR_W-1:0] word_addr,
    output logic [CODE_DATA_W-1:0] word_data,
    output logic                   done
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int PACK_LANES = INFO_PER_WORD;
  localparam int BEATS = (IL_PATTERN_LEN + PACK_LANES - 1) / PACK_LANES;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int HOLD = PACK_LANES - 1;
  localparam int PACK_SLOTS = HOLD + PACK_LANES;
  localparam int PACK_SLOT_W = $clog2(PACK_SLOTS + 1);
  localparam int PAYLOAD_LIMIT = K_MAX - CRC_W;

  // The tables are padded to a power of two, so a beat past the pattern reads a defined entry
  // that is never kept. The functions run at elaboration only and are left out of line coverage.
  localparam int TABLE_LEN = PACK_LANES << BEAT_W;

  // verilator coverage_off
  function automatic logic [TABLE_LEN-1:0][K_W-1:0] pattern_values();
    logic [TABLE_LEN-1:0][K_W-1:0] values;
    values = '0;
    for (int t = 0; t < IL_PATTERN_LEN; t++) begin
      values[t] = IL_PATTERN_MAX[t];
    end
    return values;
  endfunction

  function automatic logic [TABLE_LEN-1:0] pattern_present();
    logic [TABLE_LEN-1:0] present;
    present = '0;
    for (int t = 0; t < IL_PATTERN_LEN; t++) begin
      present[t] = 1'b1;
    end
    return present;
  endfunction
  // verilator coverage_on

  // With K = A + 24, pattern entry p is c_{p - 140 + A}, so its payload column x^(163 - p) and
  // its CRC index p - 140 do not depend on A. The index field is filled in per job.
  // verilator coverage_off
  function automatic info_entry_t [TABLE_LEN-1:0] pattern_roles();
    info_entry_t [TABLE_LEN-1:0] roles;
    roles = '0;
    for (int t = 0; t < IL_PATTERN_LEN; t++) begin
      int p;
      p = int'(IL_PATTERN_MAX[t]);
      if (p < PAYLOAD_LIMIT) begin
        roles[t].value = CRC24C_XPOW[K_MAX-1-p];
      end else begin
        roles[t].is_crc = 1'b1;
        roles[t].value  = CRC_W'(p - PAYLOAD_LIMIT);
      end
    end
    return roles;
  endfunction
  // verilator coverage_on

  localparam logic [TABLE_LEN-1:0][K_W-1:0] PATTERN_VALUES = pattern_values();
  localparam logic [TABLE_LEN-1:0] PATTERN_PRESENT = pattern_present();
  localparam info_entry_t [TABLE_LEN-1:0] PATTERN_ROLES = pattern_roles();

  // ==========================================================================
  // Beat counter
  // ==========================================================================

  logic              issue;
  logic [BEAT_W-1:0] beat;
  logic              beat_last;
  logic [   K_W-1:0] lower_q;

  ksc_code_build_beat #(
      .BEATS(BEATS)
  ) u_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .issue(issue),
      .beat (beat),
      .last (beat_last)
  );

  // Lower bound, 164 - K
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lower_q <= '0;
    end else if (start) begin
      lower_q <= K_W'(PAYLOAD_LIMIT) - K_W'(a);
    end
  end

  // ==========================================================================
  // Pattern read
  // ==========================================================================

  logic                                    read_valid_q;
  logic                                    read_last_q;
  logic [PACK_LANES-1:0]                   read_keep_q;
  logic [PACK_LANES-1:0][INFO_ENTRY_W-1:0] read_role_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= issue;
      read_last_q  <= beat_last;
    end
  end

  // The kept entry p is c_(p - lower)
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < PACK_LANES; lane++) begin
      int          t;
      info_entry_t role;
      t          = PACK_LANES * int'(beat) + lane;
      role       = PATTERN_ROLES[t];
      role.index = PATTERN_VALUES[t] - lower_q;
      read_keep_q[lane] <= PATTERN_PRESENT[t] && (PATTERN_VALUES[t] >= lower_q);
      read_role_q[lane] <= role;
    end
  end

  // ==========================================================================
  // Word packing
  // ==========================================================================

  logic [       HOLD-1:0][INFO_ENTRY_W-1:0] hold_q;
  logic [PACK_SLOT_W-1:0]                   hold_count_q;
  logic                                     flush_q;
  logic [ PACK_SLOTS-1:0][INFO_ENTRY_W-1:0] slot;
  logic [PACK_SLOT_W-1:0]                   fill;
  logic                                     full;
  logic [PACK_SLOT_W-1:0]                   leftover;

  // Held entries, then kept lanes
  always_comb begin
    for (int s = 0; s < PACK_SLOTS; s++) begin
      slot[s] = (s < HOLD && PACK_SLOT_W'(s) < hold_count_q) ? hold_q[s] : '0;
    end
    fill = hold_count_q;
    for (int lane = 0; lane < PACK_LANES; lane++) begin
      if (read_keep_q[lane]) begin
        slot[fill] = read_role_q[lane];
        fill       = fill + 1'b1;
      end
    end
    full     = fill >= PACK_SLOT_W'(PACK_LANES);
    leftover = full ? fill - PACK_SLOT_W'(PACK_LANES) : fill;
  end

  // Word valid and address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count_q <= '0;
      flush_q      <= 1'b0;
      word_valid   <= 1'b0;
      word_addr    <= '0;
      done         <= 1'b0;
    end else if (start) begin
      hold_count_q <= '0;
      flush_q      <= 1'b0;
      word_valid   <= 1'b0;
      word_addr    <= '0;
      done         <= 1'b0;
    end else begin
      word_valid <= 1'b0;
      if (word_valid) begin
        word_addr <= word_addr + 1'b1;
      end

      if (read_valid_q) begin
        word_valid   <= full;
        hold_count_q <= leftover;
        flush_q      <= read_last_q && (leftover != '0);
        done         <= read_last_q && (leftover == '0);
      end else if (flush_q) begin
        word_valid   <= 1'b1;
        hold_count_q <= '0;
        flush_q      <= 1'b0;
        done         <= 1'b1;
      end
    end
  end

  // Final word zero fill
  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      word_data <= CODE_DATA_W'(slot[PACK_LANES-1:0]);
      hold_q    <= full ? slot[PACK_SLOTS-1:PACK_LANES] : slot[HOLD-1:0];
    end else if (flush_q) begin
      word_data <= CODE_DATA_W'(hold_q);
    end
  end

endmodule
