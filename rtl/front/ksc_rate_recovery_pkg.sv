// ----------------------------------------------------------------------------
// ksc_rate_recovery_pkg.sv : rate-recovery job format and tables
// ----------------------------------------------------------------------------

package ksc_rate_recovery_pkg;
  import ksc_pkg::*;

  // ==========================================================================
  // Staging geometry
  // ==========================================================================

  // The staging buffers hold y in quads of 4 LLRs. Every candidate starts on a lane that is a
  // multiple of 4 and every E and N - E is a multiple of 4, so no quad is ever split.
  localparam int QUAD_LLRS = 4;
  localparam int QUAD_LOG = $clog2(QUAD_LLRS);
  localparam int QUAD_W = QUAD_LLRS * LLR_W;
  localparam int STAGE_QUADS = N_DCI_MAX / QUAD_LLRS;
  localparam int QUAD_IDX_W = $clog2(STAGE_QUADS);
  localparam int ROW_QUADS = LANES / QUAD_LLRS;
  localparam int ROW_QUAD_W = $clog2(ROW_QUADS);
  localparam int SLOTS = 2;
  localparam int CHAN_ROW_LOG = $clog2(CHAN_ROW_LLRS);
  localparam int NUM_BUFS = 2;
  localparam int E_QUAD_W = $clog2(E_MAX / QUAD_LLRS + 1);
  localparam int JOB_ROWS_W = 8;
  localparam int ROW_FIFO_DEPTH = 4;
  localparam int ROW_FIFO_CNT_W = 3;

  // Smallest mother code the staging handles. A valid DCI or PBCH job has E >= 108 and
  // K >= 36, which gives N >= 128, and lanes of one quad then share a sub-block.
  localparam int RR_N_LOG_MIN = 7;

  // De-repetition shift, the largest s with N 2^s <= E. E_MAX is below 16 times the smallest
  // staged N, so s never exceeds 3.
  localparam int DEREP_SHIFT_W = 2;
  localparam int DEREP_SHIFT_MAX = 3;

  localparam int SUBBLOCKS = 32;
  localparam int SUBBLOCK_IDX_W = 5;

  typedef logic [QUAD_W-1:0] quad_t;
  typedef logic [QUAD_IDX_W-1:0] quad_idx_t;

  // ==========================================================================
  // Job parameters, one set per staging buffer
  // ==========================================================================

  typedef struct packed {
    logic [CORE_W-1:0]        core;
    logic [CTX_W-1:0]         bank;
    logic [ROW_ADDR_W-1:0]    first_row;
    logic [JOB_ROWS_W-1:0]    rows;
    logic [ROW_QUAD_W-1:0]    start_quad;
    logic [ROW_QUAD_W-1:0]    tail_quads;
    logic [N_LOG_W-1:0]       n_log;
    logic                     puncture;
    logic                     shorten;
    logic [QUAD_IDX_W:0]      first_quad;
    logic [E_QUAD_W-1:0]      e_quads;
    logic [DEREP_SHIFT_W-1:0] derep_shift;
  } rr_job_t;

  // ==========================================================================
  // Inverse sub-block pattern
  // ==========================================================================

  typedef logic [SUBBLOCKS-1:0][SUBBLOCK_IDX_W-1:0] subblock_table_t;

  function automatic subblock_table_t subblock_inverse_table();
    subblock_table_t table_out;
    table_out = '0;
    for (int i = 0; i < SUBBLOCKS; i++) begin
      table_out[ksc_tables_pkg::SUBBLOCK_PATTERN[i]] = SUBBLOCK_IDX_W'(i);
    end
    return table_out;
  endfunction

  localparam subblock_table_t SUBBLOCK_INVERSE = subblock_inverse_table();

endpackage
