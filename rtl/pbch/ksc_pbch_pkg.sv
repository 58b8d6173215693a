// ----------------------------------------------------------------------------
// ksc_pbch_pkg.sv : PBCH payload bit layout and interleaver slots
// ----------------------------------------------------------------------------

package ksc_pbch_pkg;

  // ==========================================================================
  // Payload bit order before interleaving (TS 38.212 section 7.1.1)
  // ==========================================================================

  localparam int BIT_MIB_SFN = 1;
  localparam int MIB_SFN_BITS = 6;
  localparam int BIT_SFN_LOW = 24;
  localparam int SFN_LOW_BITS = 4;
  localparam int BIT_HRF = 28;
  localparam int BIT_SSB = 29;
  localparam int SSB_BITS = 3;

  // ==========================================================================
  // Slots j of the interleaver pattern G(j)
  // ==========================================================================

  localparam int J_SFN = 0;
  localparam int J_SFN_3RD = 7;
  localparam int J_SFN_2ND = 8;
  localparam int J_HRF = 10;
  localparam int J_SSB = 11;
  localparam int J_OTHER = 14;

  // ==========================================================================
  // Descriptor LMAX field and unit timing
  // ==========================================================================

  localparam logic [1:0] LMAX_4 = 2'd0;
  localparam logic [1:0] LMAX_8 = 2'd1;
  localparam logic [1:0] LMAX_64 = 2'd2;

  localparam int PBCH_MIB_LATENCY = 2;

endpackage
