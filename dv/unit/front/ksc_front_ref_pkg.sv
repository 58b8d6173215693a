// ----------------------------------------------------------------------------
// ksc_front_ref_pkg.sv : reference rate recovery for front-end tests
// ----------------------------------------------------------------------------

package ksc_front_ref_pkg;
  import ksc_pkg::*;

  localparam int MODE_REPEAT = 0;
  localparam int MODE_PUNCTURE = 1;
  localparam int MODE_SHORTEN = 2;

  typedef struct {
    int core;
    int n;
    int mode;
    int cce_phase;
    int llr[N_MAX];
  } codeword_t;

  function automatic int ceil_log2(input int value);
    int bits;
    bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  // N from K and E as TS 38.212 section 5.3.1 with n_min = 5, R_min = 1/8 and n_max = 9 for DCI
  // and PBCH or 10 for a UCI segment
  function automatic int mother_length(input int k, input int e, input int n_log_max = 9);
    int n1, n2, n;
    n1 = ceil_log2(e);
    if (8 * e <= 9 * (1 << (n1 - 1)) && 16 * k < 9 * e) n1 = n1 - 1;
    n2 = ceil_log2(8 * k);
    n  = n1;
    if (n2 < n) n = n2;
    if (n > n_log_max) n = n_log_max;
    if (n < 5) n = 5;
    return 1 << n;
  endfunction

  // J(k) of the sub-block interleaver, TS 38.212 section 5.4.1.1
  function automatic int subblock_j(input int k, input int n);
    int block;
    block = n / 32;
    return int'(ksc_tables_pkg::SUBBLOCK_PATTERN[k/block]) * block + k % block;
  endfunction

  function automatic int clamp31(input int value);
    if (value > 31) return 31;
    if (value < -31) return -31;
    return value;
  endfunction

  // R_s: divide by 2^s, rounding half away from zero (decoder specification, section 10.1)
  function automatic int derep_round(input int value, input int shift);
    int magnitude;
    if (shift == 0) return value;
    magnitude = ((value < 0 ? -value : value) + (1 << (shift - 1))) >> shift;
    return (value < 0) ? -magnitude : magnitude;
  endfunction

  // Channel LLRs of one candidate from its E received LLRs (decoder specification, section 10).
  // De-repetition rounds before it saturates, because the sum of up to 32 copies in a UCI
  // segment exceeds 127. A DCI or PBCH sum of at most 4 copies never reaches it.
  function automatic codeword_t recover(input int e_llr[$], input int k, input int core,
                                        input int cce_phase, input int n_log_max = 9);
    codeword_t word;
    int e, n, shift;
    int y[N_MAX];
    e              = e_llr.size();
    n              = mother_length(k, e, n_log_max);
    word.core      = core;
    word.n         = n;
    word.cce_phase = cce_phase;
    if (e >= n) word.mode = MODE_REPEAT;
    else if (16 * k <= 7 * e) word.mode = MODE_PUNCTURE;
    else word.mode = MODE_SHORTEN;
    for (int i = 0; i < n; i++) y[i] = 0;
    case (word.mode)
      MODE_REPEAT: begin
        for (int m = 0; m < e; m++) y[m%n] += clamp31(e_llr[m]);
        shift = 0;
        while ((n << (shift + 1)) <= e) shift++;
        for (int i = 0; i < n; i++) begin
          y[i] = derep_round(y[i], shift);
          if (y[i] > 127) y[i] = 127;
          if (y[i] < -127) y[i] = -127;
        end
      end
      MODE_PUNCTURE: begin
        for (int i = n - e; i < n; i++) y[i] = clamp31(e_llr[i-(n-e)]);
      end
      default: begin
        for (int i = 0; i < n; i++) y[i] = (i < e) ? clamp31(e_llr[i]) : 127;
      end
    endcase
    for (int i = 0; i < n; i++) word.llr[subblock_j(i, n)] = y[i];
    return word;
  endfunction

  // Job inputs at rest
  task automatic job_idle(virtual ksc_job_if job);
    job.valid      = 1'b0;
    job.dtype      = '0;
    job.ctx        = '0;
    job.carrier    = '0;
    job.cce        = '0;
    job.al_log     = '0;
    job.a          = '0;
    job.core       = '0;
    job.group      = '0;
    job.rnti_mask  = '0;
    job.uci        = 1'b0;
    job.uci_seg    = 1'b0;
    job.uci_a      = '0;
    job.uci_e      = '0;
    job.uci_offset = '0;
  endtask

endpackage
