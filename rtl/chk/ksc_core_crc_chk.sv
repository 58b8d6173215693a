// ----------------------------------------------------------------------------
// ksc_core_crc_chk.sv : CRC state and survivor checks
// ----------------------------------------------------------------------------

module ksc_core_crc_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                init,
    input logic                                                list16,
    input logic                                                pbch,
    input logic         [ NUM_RNTI-1:0]                        rnti_mask,
    input logic         [    CRC_W-1:0]                        crc_seed,
    input logic         [ NUM_RNTI-1:0][   RNTI_W-1:0]         rnti,
    input info_entry_t  [NODE_BITS-1:0]                        entry,
    input logic         [NODE_COUNT_W-1:0]                     entry_count,
    input logic                                                valid,
    input logic         [ LIST_MAX-1:0][   PATH_W-1:0]         parent,
    input logic         [ LIST_MAX-1:0]                        live,
    input logic         [ LIST_MAX-1:0]                        failed,
    input logic         [ LIST_MAX-1:0]                        failed_next,
    input logic         [ LIST_MAX-1:0][ NUM_RNTI-1:0]         mask,
    input logic         [ LIST_MAX-1:0][ NUM_RNTI-1:0]         mask_next,
    input logic                                                all_failed,
    input logic                                                uci,
    input logic                                                crc11,
    input logic                                                node_end,
    input logic         [          3:0]                        count,
    input logic         [ LIST_MAX-1:0][NODE_BITS-1:0]         dbits,
    input logic         [ LIST_MAX-1:0][  CRC11_W-1:0]         remainder,
    input logic                                                final_req,
    input logic                                                final_valid,
    input logic         [ LIST_MAX-1:0]                        final_live,
    input metric_t      [ LIST_MAX-1:0]                        metric,
    input metric_abs_t                                         offset,
    input rnti_result_t [ NUM_RNTI-1:0]                        result
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic loaded_q;
  logic active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (init) loaded_q <= 1'b1;
  end

  // From the set-up to the survivor choice, while the job's parameters hold
  always_ff @(posedge clk) begin
    if (!rst_n) active_q <= 1'b0;
    else if (init) active_q <= 1'b1;
    else if (final_valid) active_q <= 1'b0;
  end

  // ==========================================================================
  // Update timing
  // ==========================================================================

  // The CRC stage forms its entry terms a cycle ahead, so the entries, their count and the
  // decode type must not change in the cycle of a node's CRC update, and the count must be the
  // one that comes with the decided bits.
  a_entry_settled :
  assert property (loaded_q && valid && node_end |-> $stable(entry) && $stable(entry_count) && $stable(pbch));

  a_entry_count :
  assert property (loaded_q && valid && node_end |-> 4'(entry_count) == count);

  // L = 8 keeps the upper half empty
  a_upper_empty :
  assert property (active_q && !list16 && !init |-> final_live[LIST_MAX-1:PASS_PATHS] == '0);

  a_upper_no_child :
  assert property (active_q && !list16 && valid |-> live[LIST_MAX-1:PASS_PATHS] == '0);

  a_upper_no_result :
  assert property (loaded_q && !list16 && final_valid |->
                   (result[0].path < PATH_W'(PASS_PATHS)) && (result[NUM_RNTI-1].path < PATH_W'(PASS_PATHS)));

  // ==========================================================================
  // Copies and mask shrinking
  // ==========================================================================

  logic inherit;

  always_comb begin
    inherit = 1'b1;
    for (int t = 0; t < LIST_MAX; t++) begin
      if (live[t] && failed[parent[t]] && !failed_next[t]) inherit = 1'b0;
      if (live[t] && ((mask_next[t] & ~mask[parent[t]]) != '0)) inherit = 1'b0;
    end
  end

  a_inherit :
  assert property (valid |-> inherit);

  // Failure is final
  a_failed_stays :
  assert property (all_failed && !init |=> all_failed || $past(init));

  // ==========================================================================
  // Reference CRC per path
  // ==========================================================================

  // Each path keeps the XOR of the CRC columns of its payload ones and its decided CRC bits by
  // index j. Against this, CRC bit j checks position 23 - j of the syndrome, which must be zero
  // for the unmasked bits and match RNTI bit 23 - j for the masked ones.
  logic [LIST_MAX-1:0][CRC_W-1:0] ref_acc_q;
  logic [LIST_MAX-1:0][CRC_W-1:0] ref_crc_q;
  logic [   CRC_W-1:0]            seen_q;
  logic                           ended_q;

  always_ff @(posedge clk) begin
    if (init) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        ref_acc_q[t] <= pbch ? '0 : crc_seed;
        ref_crc_q[t] <= '0;
      end
      seen_q  <= '0;
      ended_q <= 1'b0;
    end else if (valid) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        logic [CRC_W-1:0] acc;
        logic [CRC_W-1:0] crc;
        acc = ref_acc_q[parent[t]];
        crc = ref_crc_q[parent[t]];
        if (node_end) begin
          for (int e = 0; e < int'(count); e++) begin
            if (entry[e].is_crc) crc[entry[e].value[CRC_IDX_W-1:0]] = dbits[t][e];
            else if (dbits[t][e]) acc = acc ^ entry[e].value;
          end
        end
        ref_acc_q[t] <= acc;
        ref_crc_q[t] <= crc;
      end
      if (node_end) begin
        for (int e = 0; e < int'(count); e++) begin
          if (entry[e].is_crc) seen_q[entry[e].value[CRC_IDX_W-1:0]] <= 1'b1;
        end
        ended_q <= 1'b1;
      end
    end
  end

  // Syndrome by position and the positions checked so far
  logic [LIST_MAX-1:0][   CRC_W-1:0]              syndrome;
  logic [   CRC_W-1:0]                            checked;
  logic [   CRC_W-1:0]                            unmasked;
  logic [LIST_MAX-1:0]                            plain_ok;
  logic [LIST_MAX-1:0][NUM_RNTI-1:0]              rnti_ok;
  logic [LIST_MAX-1:0]                            path_ok;

  always_comb begin
    for (int p = 0; p < CRC_W; p++) begin
      checked[p]  = seen_q[CRC_W-1-p];
      unmasked[p] = pbch || (p >= RNTI_W);
    end
    for (int l = 0; l < LIST_MAX; l++) begin
      for (int p = 0; p < CRC_W; p++) syndrome[l][p] = ref_acc_q[l][p] ^ ref_crc_q[l][CRC_W-1-p];
      plain_ok[l] = (syndrome[l] & checked & unmasked) == '0;
      for (int r = 0; r < NUM_RNTI; r++) begin
        rnti_ok[l][r] = rnti_mask[r] &&
            (((syndrome[l][RNTI_W-1:0] ^ rnti[r]) & checked[RNTI_W-1:0] & ~unmasked[RNTI_W-1:0]) == '0);
      end
      path_ok[l] = plain_ok[l] && (pbch || !ended_q || (rnti_ok[l] != '0));
    end
  end

  // Fail flags and masks against the reference
  logic flags_match;

  always_comb begin
    flags_match = 1'b1;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (final_live[l] && (failed[l] == path_ok[l])) flags_match = 1'b0;
      if (final_live[l] && !pbch && (mask[l] != rnti_ok[l])) flags_match = 1'b0;
    end
  end

  a_flags_reference :
  assert property (active_q && !uci && !init |-> flags_match);

  // Early termination only when no live path can pass
  a_all_failed_reference :
  assert property (active_q && !uci && !init |-> all_failed == ((final_live & path_ok) == '0));

  // ==========================================================================
  // DCI and PBCH survivors
  // ==========================================================================

  // Per RNTI index the passing live path with the smallest metric, lowest slot on ties, once
  // every CRC bit has been decided. A stopped decode reports nothing that is checked here.
  logic                               dci_pending_q;
  logic         [NUM_RNTI-1:0]        expect_found_q;
  logic         [NUM_RNTI-1:0][PATH_W-1:0] expect_path_q;
  metric_abs_t  [NUM_RNTI-1:0]        expect_metric_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dci_pending_q <= 1'b0;
    end else if (final_req) begin
      dci_pending_q <= active_q && !uci && (seen_q == '1);
    end else if (final_valid) begin
      dci_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (final_req) begin
      for (int r = 0; r < NUM_RNTI; r++) begin
        logic found;
        int   best;
        found = 1'b0;
        best  = 0;
        for (int l = 0; l < LIST_MAX; l++) begin
          if (final_live[l] && plain_ok[l] && (pbch ? (r == 0) : rnti_ok[l][r])) begin
            if (!found || (metric[l] < metric[best])) begin
              found = 1'b1;
              best  = l;
            end
          end
        end
        expect_found_q[r]  <= found;
        expect_path_q[r]   <= PATH_W'(best);
        expect_metric_q[r] <= metric_abs_t'((longint'(offset) + longint'(metric[best]) > 65535) ?
                                            65535 : longint'(offset) + longint'(metric[best]));
      end
    end
  end

  logic survivors_match;

  always_comb begin
    survivors_match = 1'b1;
    for (int r = 0; r < NUM_RNTI; r++) begin
      if (result[r].found != expect_found_q[r]) survivors_match = 1'b0;
      if (expect_found_q[r] && (result[r].path != expect_path_q[r])) survivors_match = 1'b0;
      if (expect_found_q[r] && (result[r].metric != expect_metric_q[r])) survivors_match = 1'b0;
    end
  end

  a_dci_survivor :
  assert property (dci_pending_q && final_valid |-> survivors_match);

  c_dci_found :
  cover property (dci_pending_q && final_valid && (expect_found_q != '0));

  c_dci_upper_slot :
  cover property (dci_pending_q && final_valid && expect_found_q[0] && (expect_path_q[0] >= PATH_W'(PASS_PATHS)));

  c_all_failed :
  cover property (loaded_q && !uci && all_failed && !init);

  // ==========================================================================
  // UCI remainders
  // ==========================================================================

  // Bit-serial division by the generators g(D) = D^6 + D^5 + 1 and
  // g(D) = D^11 + D^10 + D^9 + D^5 + 1, taps below the leading term
  localparam logic [10:0] CRC6_TAPS = 11'b00000_100001;
  localparam logic [10:0] CRC11_TAPS = 11'b110_0010_0001;

  function automatic logic [10:0] divide_bit(input logic [10:0] r, input logic b, input logic long);
    logic top;
    top = (long ? r[10] : r[5]) ^ b;
    r   = r << 1;
    if (!long) r[10:6] = '0;
    return top ? r ^ (long ? CRC11_TAPS : CRC6_TAPS) : r;
  endfunction

  logic [LIST_MAX-1:0][10:0] reference_q;

  always_ff @(posedge clk) begin
    if (init) begin
      reference_q <= '0;
    end else if (valid) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        logic [10:0] r;
        r = reference_q[parent[t]];
        if (node_end) begin
          for (int e = 0; e < int'(count); e++) r = divide_bit(r, dbits[t][e], crc11);
        end
        reference_q[t] <= r;
      end
    end
  end

  a_uci_remainder :
  assert property (loaded_q && uci |-> remainder == reference_q);

  // UCI never fails a path. The flags of the previous decode are cleared by init.
  a_uci_no_failure :
  assert property (loaded_q && uci && !init |-> failed == '0);

  // ==========================================================================
  // UCI survivor
  // ==========================================================================

  // Passing live path with the smallest metric, lowest slot on ties, else the best live path
  logic              passed_q;
  logic [PATH_W-1:0] winner_q;
  logic              pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (final_req) begin
      pending_q <= uci;
    end else if (final_valid) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (final_req) begin
      logic any;
      logic [PATH_W-1:0] best;
      logic found_best;
      any = 1'b0;
      for (int l = 0; l < LIST_MAX; l++) if (final_live[l] && (reference_q[l] == '0)) any = 1'b1;
      best = '0;
      found_best = 1'b0;
      for (int l = 0; l < LIST_MAX; l++) begin
        if (final_live[l] && (!any || (reference_q[l] == '0))) begin
          if (!found_best || (metric[l] < metric[best])) begin
            best = PATH_W'(l);
            found_best = 1'b1;
          end
        end
      end
      passed_q <= any;
      winner_q <= best;
    end
  end

  logic others_quiet;

  always_comb begin
    others_quiet = 1'b1;
    for (int r = 1; r < NUM_RNTI; r++) if (result[r].found) others_quiet = 1'b0;
  end

  a_uci_survivor :
  assert property (pending_q && final_valid |->
                   (result[0].path == winner_q) && (result[0].found == passed_q) && others_quiet);

  c_uci_pass :
  cover property (pending_q && final_valid && passed_q);

  c_uci_fail :
  cover property (pending_q && final_valid && !passed_q);

endmodule
