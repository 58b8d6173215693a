// ----------------------------------------------------------------------------
// ksc_pbch_mib.sv : PBCH payload descrambling and deinterleaving
// ----------------------------------------------------------------------------

module ksc_pbch_mib
  import ksc_pkg::*;
  import ksc_pbch_pkg::*;
  import ksc_pbch_tables_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [   PBCH_A-1:0] in_payload,
    input  logic [CELL_ID_W-1:0] cell_id,
    input  logic [   LMAX_W-1:0] lmax,
    output logic                 out_valid,
    output logic [   PBCH_A-1:0] mib
);

  // ==========================================================================
  // Bit maps, fixed at elaboration
  // ==========================================================================

  localparam int PHASES = 4;
  localparam int RANK_W = 5;

  typedef logic [PBCH_A-1:0][PBCH_INTERLEAVER_W-1:0] slot_map_t;
  typedef logic [PBCH_A-1:0][RANK_W-1:0] rank_map_t;

  // Slot j of G(j) taken by payload bit i, in the counting order of TS 38.212 section 7.1.1
  function automatic slot_map_t interleaver_slots();
    slot_map_t slots;
    int        j_sfn;
    int        j_ssb;
    int        j_other;
    j_sfn   = J_SFN;
    j_ssb   = J_SSB;
    j_other = J_OTHER;
    for (int i = 0; i < PBCH_A; i++) begin
      if ((i >= BIT_MIB_SFN && i < BIT_MIB_SFN + MIB_SFN_BITS) ||
          (i >= BIT_SFN_LOW && i < BIT_SFN_LOW + SFN_LOW_BITS)) begin
        slots[i] = PBCH_INTERLEAVER_W'(j_sfn);
        j_sfn++;
      end else if (i == BIT_HRF) begin
        slots[i] = PBCH_INTERLEAVER_W'(J_HRF);
      end else if (i >= BIT_SSB && i < BIT_SSB + SSB_BITS) begin
        slots[i] = PBCH_INTERLEAVER_W'(j_ssb);
        j_ssb++;
      end else begin
        slots[i] = PBCH_INTERLEAVER_W'(j_other);
        j_other++;
      end
    end
    return slots;
  endfunction

  // Interleaved positions that take a scrambling bit (TS 38.212 section 7.1.2)
  function automatic logic [PBCH_A-1:0] scrambled_positions(input logic lmax_64);
    logic [PBCH_A-1:0] mask;
    mask                              = '1;
    mask[PBCH_INTERLEAVER[J_SFN_3RD]] = 1'b0;
    mask[PBCH_INTERLEAVER[J_SFN_2ND]] = 1'b0;
    mask[PBCH_INTERLEAVER[J_HRF]]     = 1'b0;
    if (lmax_64) begin
      for (int k = 0; k < SSB_BITS; k++) mask[PBCH_INTERLEAVER[J_SSB+k]] = 1'b0;
    end
    return mask;
  endfunction

  // Sequence index per scrambled position
  function automatic rank_map_t scramble_ranks(input logic [PBCH_A-1:0] mask);
    rank_map_t ranks;
    int        j;
    j = 0;
    for (int p = 0; p < PBCH_A; p++) begin
      ranks[p] = RANK_W'(j);
      if (mask[p]) j++;
    end
    return ranks;
  endfunction

  localparam slot_map_t SLOT = interleaver_slots();
  localparam logic [PBCH_A-1:0] SCRAMBLED_8 = scrambled_positions(1'b0);
  localparam logic [PBCH_A-1:0] SCRAMBLED_64 = scrambled_positions(1'b1);
  localparam rank_map_t RANK_8 = scramble_ranks(SCRAMBLED_8);
  localparam rank_map_t RANK_64 = scramble_ranks(SCRAMBLED_64);
  localparam int M_8 = $countones(SCRAMBLED_8);
  localparam int M_64 = $countones(SCRAMBLED_64);

  if (PHASES * M_8 > PBCH_GOLD_LEN || PHASES * M_64 > PBCH_GOLD_LEN) begin : g_gold_short
    $error("PBCH_GOLD_LEN %0d is shorter than the scrambling needs", PBCH_GOLD_LEN);
  end

  // ==========================================================================
  // Stage 1: scrambling word from the cell ID
  // ==========================================================================

  // c(n) = x1(n + 1600) + x2(n + 1600) mod 2. The x1 part is the constant PBCH_GOLD_X1 and the
  // x2 part is linear in c_init, so each bit is one small XOR tree and no 1600-step run is needed.
  logic [ PBCH_GOLD_LEN-1:0] gold;
  logic [$clog2(PHASES)-1:0] phase;
  logic                      lmax_64;
  logic [        PBCH_A-1:0] scramble;

  for (genvar n = 0; n < PBCH_GOLD_LEN; n++) begin : g_gold
    assign gold[n] = PBCH_GOLD_X1[n] ^ (^(PBCH_GOLD_X2[n] & cell_id));
  end

  // v from the unscrambled third and second SFN LSBs
  assign phase = {in_payload[PBCH_INTERLEAVER[J_SFN_3RD]], in_payload[PBCH_INTERLEAVER[J_SFN_2ND]]};

  // The reserved LMAX value 3 decodes as L_max = 64
  assign lmax_64 = (lmax != LMAX_4) && (lmax != LMAX_8);

  // c(j + v M) per position
  for (genvar p = 0; p < PBCH_A; p++) begin : g_position
    logic [PHASES-1:0] choice_8;
    logic [PHASES-1:0] choice_64;

    for (genvar v = 0; v < PHASES; v++) begin : g_phase
      if (SCRAMBLED_8[p]) begin : g_used_8
        assign choice_8[v] = gold[int'(RANK_8[p])+v*M_8];
      end else begin : g_fixed_8
        assign choice_8[v] = 1'b0;
      end

      if (SCRAMBLED_64[p]) begin : g_used_64
        assign choice_64[v] = gold[int'(RANK_64[p])+v*M_64];
      end else begin : g_fixed_64
        assign choice_64[v] = 1'b0;
      end
    end

    assign scramble[p] = lmax_64 ? choice_64[phase] : choice_8[phase];
  end

  logic              s1_valid;
  logic [PBCH_A-1:0] s1_payload;
  logic [PBCH_A-1:0] s1_scramble;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    s1_payload  <= in_payload;
    s1_scramble <= scramble;
  end

  // ==========================================================================
  // Stage 2: descramble and restore the payload order
  // ==========================================================================

  logic [PBCH_A-1:0] descrambled;
  logic [PBCH_A-1:0] ordered;

  assign descrambled = s1_payload ^ s1_scramble;

  for (genvar i = 0; i < PBCH_A; i++) begin : g_order
    assign ordered[i] = descrambled[PBCH_INTERLEAVER[SLOT[i]]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    mib <= ordered;
  end

endmodule
