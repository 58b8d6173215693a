// ----------------------------------------------------------------------------
// ksc_rate_recovery_pkg.sv : rate-recovery job format and tables
// ----------------------------------------------------------------------------

package ksc_rate_recovery_pkg;
  import ksc_pkg::*;

  // ==========================================================================
  // Group and staging geometry
  // ==========================================================================

  // Soft bits move in groups of up to 8 consecutive LLRs. The staging buffers hold y in 8 banks
  // by position modulo 8, so any 8 consecutive positions fall in 8 different banks.
  localparam int GROUP_LLRS = 8;
  localparam int GROUP_CNT_W = 4;
  localparam int STAGE_BANKS = GROUP_LLRS;
  localparam int STAGE_BANK_W = 3;
  localparam int STAGE_ROWS = N_MAX / STAGE_BANKS;
  localparam int STAGE_ROW_W = $clog2(STAGE_ROWS);
  localparam int NUM_BUFS = 2;
  localparam int LANE_W = $clog2(LANES);
  localparam int CHAN_ROW_LOG = $clog2(CHAN_ROW_LLRS);

  // Codes up to N = 128 are read through a second port that reaches the first 16 rows
  localparam int SMALL_N_LOG = 7;
  localparam int SMALL_ROWS = (1 << SMALL_N_LOG) / STAGE_BANKS;
  localparam int SMALL_ROW_W = $clog2(SMALL_ROWS);

  // Exact de-repetition sums of up to 32 copies of +-31
  localparam int SUM_W = 11;
  localparam int DEREP_SHIFT_W = 3;
  localparam int DEREP_SHIFT_MAX = 5;

  localparam int LLR_START_W = 17;
  localparam int JOB_ROWS_W = 10;
  localparam int E_CNT_W = UCI_ER_W;
  localparam int ROW_FIFO_DEPTH = 4;
  localparam int ROW_FIFO_CNT_W = 3;

  localparam int SUBBLOCKS = 32;
  localparam int SUBBLOCK_IDX_W = 5;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [STAGE_ROW_W-1:0] stage_row_t;

  // ==========================================================================
  // Coded-bit deinterleaver
  // ==========================================================================

  // T(T + 1)/2 >= E_r gives T <= 128 for E_r <= 8,192. The skew fills bank 7 with 1,088 cells
  // at T = 128, the largest count of any bank.
  localparam int BIL_T_MAX = 128;
  localparam int BIL_T_W = 8;
  localparam int BIL_DEPTH = 1088;
  localparam int BIL_ADDR_W = 11;
  localparam int BIL_NULL_W = 7;

  // ==========================================================================
  // Job parameters, one set per staging buffer
  // ==========================================================================

  typedef struct packed {
    logic [CORE_W-1:0]        core;
    logic [CTX_W-1:0]         bank;
    logic [ROW_ADDR_W-1:0]    first_row;
    logic [JOB_ROWS_W-1:0]    rows;
    logic [LANE_W-1:0]        start_lane;
    logic [E_CNT_W-1:0]       e;
    logic [N_LOG_W-1:0]       n_log;
    logic                     puncture;
    logic                     shorten;
    logic [POS_W-1:0]         first_pos;
    logic [DEREP_SHIFT_W-1:0] derep_shift;
    logic                     uci;
    logic [BIL_T_W-1:0]       bil_t;
    logic [BIL_NULL_W-1:0]    bil_nulls;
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
