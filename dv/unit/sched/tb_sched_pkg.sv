// ----------------------------------------------------------------------------
// tb_sched_pkg.sv : scheduler testbench rules and descriptor helpers
// ----------------------------------------------------------------------------

package tb_sched_pkg;
  import ksc_pkg::*;

  // ==========================================================================
  // Fake decode rule
  // ==========================================================================

  // The fake cores and the scoreboard both derive a decode outcome from the candidate key
  // alone, so a member's expected record does not depend on the group it decoded in.
  function automatic int unsigned mix(input int unsigned x);
    int unsigned h;
    h = x * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    return h;
  endfunction

  // The list size is part of the key, so candidates that differ only in LIST decode to
  // different outcomes and a wrong merge shows in the records.
  function automatic int unsigned key_of(input int ctx, input int carrier, input int cce,
                                         input int al_log, input int a, input int list = 0);
    return (list << 29) | (ctx << 28) | (carrier << 24) | (cce << 12) | (al_log << 8) | a;
  endfunction

  function automatic dec_status_e rule_status(input int unsigned key);
    int unsigned h;
    h = mix(key ^ 32'h5A5A_0001) % 16;
    if (h == 0) return DEC_EARLY;
    if (h == 1) return DEC_GATE;
    return DEC_DONE;
  endfunction

  function automatic rnti_result_t rule_rnti(input int unsigned key, input int r);
    rnti_result_t res;
    int unsigned  h;
    h          = mix(key * 31 + r + 7);
    res.found  = (h % 3) == 0;
    res.path   = PATH_W'(h >> 4);
    res.metric = METRIC_ABS_W'((h >> 8) % 24);
    return res;
  endfunction

  function automatic logic [A_MAX-1:0] rule_payload(input int unsigned key, input int path);
    logic [A_MAX-1:0] p;
    for (int w = 0; w < (A_MAX + 31) / 32; w++) begin
      for (int b = 0; b < 32; b++) begin
        if (w * 32 + b < A_MAX) p[w*32+b] = mix(key + 1000 * path + w) [b];
      end
    end
    return p;
  endfunction

  // ==========================================================================
  // Fake PBCH rule
  // ==========================================================================

  // A PBCH key never equals a DCI key. The core reports PBCH at RNTI index 0 and fills the
  // other indices with DCI-like results that the scheduler must ignore.
  localparam int unsigned PBCH_KEY_BIT = 32'h0080_0000;

  function automatic int unsigned pbch_key_of(input int ctx, input int carrier, input int cce,
                                              input int list = 0);
    return key_of(ctx, carrier, cce, 0, 0, list) | PBCH_KEY_BIT;
  endfunction

  function automatic rnti_result_t rule_pbch(input int unsigned key);
    rnti_result_t res;
    int unsigned  h;
    h          = mix(key ^ 32'h3C3C_0005);
    res.found  = (h % 4) != 0;
    res.path   = PATH_W'(h >> 4);
    res.metric = METRIC_ABS_W'((h >> 8) % 3000);
    return res;
  endfunction

  // PBCH payload vectors: a' as the core decodes it and the MIB that the record must carry
  typedef struct {
    int                cell_id;
    int                lmax;
    logic [PBCH_A-1:0] payload;
    logic [PBCH_A-1:0] mib;
  } pbch_vec_t;

  // ==========================================================================
  // UCI rules
  // ==========================================================================

  // A UCI key names the descriptor by context, carrier and row offset, which the tests keep
  // distinct among the UCI descriptors in flight. The core sees the same three in a job.
  function automatic int unsigned uci_key(input int ctx, input int carrier, input int row);
    return 32'h8000_0000 | (ctx << 24) | (carrier << 16) | row;
  endfunction

  // Segment result when the test has not chosen one
  function automatic rnti_result_t rule_uci(input int unsigned key, input int seg);
    rnti_result_t res;
    int unsigned  h;
    h          = mix(key ^ (32'h0C1A_0000 + seg));
    res.found  = (h % 3) != 0;
    res.path   = PATH_W'(h >> 4);
    res.metric = METRIC_ABS_W'((h >> 8) % 5000);
    return res;
  endfunction

  // Segmentation of 38.212 section 6.3.1.2.1
  function automatic int uci_segments(input int a, input int e);
    return ((a >= 1013) || ((a >= 360) && (e >= 1088))) ? 2 : 1;
  endfunction

  function automatic int uci_seg_bits(input int a, input int e);
    int c;
    c = uci_segments(a, e);
    return (a + c - 1) / c;
  endfunction

  function automatic int uci_seg_llrs(input int a, input int e);
    return e / uci_segments(a, e);
  endfunction

  // Descriptor checks of a TYPE 2 descriptor other than slot and carrier
  function automatic bit uci_bad(input int a, input int e, input int row, input int region_cces);
    int k_pc;
    int er;
    if ((a < 12) || (a > 1706)) return 1'b1;
    er   = uci_seg_llrs(a, e);
    k_pc = uci_seg_bits(a, e) + ((a <= 19) ? 6 + 3 : 11);
    if (er > 8192) return 1'b1;
    if (k_pc > er) return 1'b1;
    if (16 * row + e > 108 * region_cces) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] uci_desc(input int cand_id, input int slot,
                                                     input int carrier, input int a, input int row,
                                                     input int e, input int list = 0);
    logic [AXI_DATA_W-1:0] b;
    b                              = '0;
    b[DESC_CAND_ID_LSB+:CAND_ID_W] = CAND_ID_W'(cand_id);
    b[DESC_SLOT_LSB+:SLOT_W]       = SLOT_W'(slot);
    b[DESC_CARRIER_LSB+:CARRIER_W] = CARRIER_W'(carrier);
    b[DESC_TYPE_LSB+:2]            = 2'(DESC_UCI);
    b[DESC_UCI_A_LSB+:UCI_A_W]     = UCI_A_W'(a);
    b[DESC_UCI_ROW_LSB+:UCI_ROW_W] = UCI_ROW_W'(row);
    b[DESC_UCI_E_LSB+:UCI_E_W]     = UCI_E_W'(e);
    b[DESC_LIST_LSB+:LIST_W]       = LIST_W'(list);
    return b;
  endfunction

  // ==========================================================================
  // Expected record of one member
  // ==========================================================================

  typedef struct {
    result_e                 code;
    logic [RNTI_IDX_W-1:0]   rnti_idx;
    logic [METRIC_ABS_W-1:0] metric;
    logic [A_MAX-1:0]        payload;
  } outcome_t;

  function automatic outcome_t rule_outcome(input int unsigned key, input logic [NUM_RNTI-1:0] mask,
                                            input int a);
    outcome_t    o;
    dec_status_e st;
    int          best;
    o.code     = RES_NO_DCI;
    o.rnti_idx = '0;
    o.metric   = '0;
    o.payload  = '0;
    st         = rule_status(key);
    if (st == DEC_EARLY) begin
      o.code = RES_CRC_EARLY_STOP;
      return o;
    end
    if (st == DEC_GATE) begin
      o.code = RES_GATE_REJECT;
      return o;
    end
    best = -1;
    for (int r = 0; r < NUM_RNTI; r++) begin
      rnti_result_t rr;
      rr = rule_rnti(key, r);
      if (mask[r] && rr.found) begin
        if ((best < 0) || (rr.metric < rule_rnti(key, best).metric)) best = r;
      end
    end
    if (best >= 0) begin
      rnti_result_t rb;
      rb         = rule_rnti(key, best);
      o.code     = RES_DCI_FOUND;
      o.rnti_idx = RNTI_IDX_W'(best);
      o.metric   = rb.metric;
      o.payload  = rule_payload(key, int'(rb.path));
      for (int i = 0; i < A_MAX; i++) begin
        if (i >= a) o.payload[i] = 1'b0;
      end
    end
    return o;
  endfunction

  // ==========================================================================
  // Descriptor beat
  // ==========================================================================

  function automatic logic [AXI_DATA_W-1:0] desc_pack(
      input int cand_id, input int slot, input int carrier, input int dtype, input int a,
      input int al_log, input int cce, input logic [NUM_RNTI-1:0] mask, input int list = 0);
    logic [AXI_DATA_W-1:0] b;
    b                               = '0;
    b[DESC_CAND_ID_LSB+:CAND_ID_W]  = CAND_ID_W'(cand_id);
    b[DESC_SLOT_LSB+:SLOT_W]        = SLOT_W'(slot);
    b[DESC_CARRIER_LSB+:CARRIER_W]  = CARRIER_W'(carrier);
    b[DESC_TYPE_LSB+:2]             = 2'(dtype);
    b[DESC_A_LSB+:A_W]              = A_W'(a);
    b[DESC_AL_LSB+:AL_LOG_W]        = AL_LOG_W'(al_log);
    b[DESC_CCE_LSB+:CCE_W]          = CCE_W'(cce);
    b[DESC_RNTI_MASK_LSB+:NUM_RNTI] = mask;
    b[DESC_LIST_LSB+:LIST_W]        = LIST_W'(list);
    return b;
  endfunction

  // Rows a region must hold before a candidate is ready
  function automatic int need_rows(input int cce, input int al_log);
    return (108 * (cce + (1 << al_log)) - 1) / 16 + 1;
  endfunction

  function automatic int region_rows(input int cces);
    return (108 * cces + 15) / 16;
  endfunction

  function automatic string code_name(input int code);
    result_e named;
    named = result_e'(code);
    return named.name();
  endfunction

  // Allowed outcomes as a set of result codes
  typedef logic [31:0] code_set_t;

  function automatic code_set_t code_bit(input result_e c);
    return code_set_t'(1) << int'(c);
  endfunction

  localparam code_set_t DECODED = (code_set_t'(1) << RES_DCI_FOUND) |
      (code_set_t'(1) << RES_NO_DCI) | (code_set_t'(1) << RES_CRC_EARLY_STOP) |
      (code_set_t'(1) << RES_GATE_REJECT);

  localparam code_set_t PBCH_DECODED = (code_set_t'(1) << RES_MIB_FOUND) |
      (code_set_t'(1) << RES_MIB_CRC_FAIL);

  localparam code_set_t UCI_DECODED = (code_set_t'(1) << RES_UCI_FOUND) |
      (code_set_t'(1) << RES_UCI_CRC_FAIL);

endpackage
