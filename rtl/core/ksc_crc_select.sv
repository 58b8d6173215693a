// ----------------------------------------------------------------------------
// ksc_crc_select.sv : CRC accumulators, RNTI masks and survivor choice
// ----------------------------------------------------------------------------

module ksc_crc_select
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          ksc_core_ctl_if.unit  ctl,
          ksc_core_bits_if.crc  bits,
          ksc_core_info_if.unit info,
          ksc_core_final_if.crc final_res
);

  // ==========================================================================
  // Per-path CRC state
  // ==========================================================================

  logic [LIST_MAX-1:0][   CRC_W-1:0] acc_q;
  logic [LIST_MAX-1:0][NUM_RNTI-1:0] mask_q;
  logic [LIST_MAX-1:0]               failed_q;
  logic [LIST_MAX-1:0]               live_q;

  // ==========================================================================
  // Entry terms
  // ==========================================================================

  // Every term that depends on the entries alone is registered a cycle ahead of its use. The
  // entries hold from the cycle after the node's issue, and the node's CRC update comes at least
  // two cycles after the issue, so these registers hold the same node's terms by then. This
  // takes the CRC index decode, the column selects and the node's bit count off the bit-to-flag
  // path.
  //
  // The interleaver puts every payload bit that a CRC bit depends on ahead of it, so a later
  // payload bit of the same node has a zero in that CRC bit's column. Each CRC bit's columns
  // are therefore taken from the payload bits below it in the node only, which keeps the
  // node's bit count off the compare.
  logic [NODE_BITS-1:0][    CRC_W-1:0] check_hot_q;
  logic [NODE_BITS-1:0][NODE_BITS-1:0] column_q;
  logic [NODE_BITS-1:0]                plain_q;
  logic [NODE_BITS-1:0]                masked_q;
  logic [NODE_BITS-1:0]                payload_q;
  logic [NODE_BITS-1:0]                in_node_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NODE_BITS; e++) begin
      logic [CRC_IDX_W-1:0] j;
      logic [    CRC_W-1:0] hot;
      logic                 unmasked;
      logic                 in_node;
      // CRC bit indices stop at 23, so a non-CRC entry's value decodes to no position
      j   = info.entry[e].value[CRC_IDX_W-1:0];
      hot = '0;
      for (int i = 0; i < CRC_W; i++) begin
        if (j == CRC_IDX_W'(CRC_W - 1 - i)) hot[i] = info.entry[e].is_crc;
      end
      unmasked       = ctl.pbch || (j < CRC_IDX_W'(CRC_UNMASKED));
      in_node        = e < int'(info.count);
      check_hot_q[e] <= hot;
      plain_q[e]     <= in_node && info.entry[e].is_crc && unmasked;
      masked_q[e]    <= in_node && info.entry[e].is_crc && !unmasked;
      payload_q[e]   <= in_node && !info.entry[e].is_crc;
      in_node_q[e]   <= in_node;
      for (int c = 0; c < NODE_BITS; c++) begin
        column_q[e][c] <= (c < e) && !info.entry[c].is_crc && |(info.entry[c].value & hot);
      end
    end
  end

  // ==========================================================================
  // Node update
  // ==========================================================================

  logic [ LIST_MAX-1:0][    CRC_W-1:0]               node_xor;
  logic [ LIST_MAX-1:0][    CRC_W-1:0]               acc_next;
  logic [ LIST_MAX-1:0][ NUM_RNTI-1:0]               mask_next;
  logic [ LIST_MAX-1:0]                              failed_next;
  logic [NODE_BITS-1:0]                              payload;
  logic [NODE_BITS-1:0]                              check_plain;
  logic [NODE_BITS-1:0]                              check_rnti;
  logic [NODE_BITS-1:0][ NUM_RNTI-1:0]               rnti_bit;
  logic [ LIST_MAX-1:0][NODE_BITS-1:0]               acc_bit;
  logic [ LIST_MAX-1:0][NODE_BITS-1:0]               demand;

  // Each CRC bit of a node is checked against the parent's accumulator. The value that the
  // accumulator bit must hold is formed from the child's bits, so that only a select and a
  // compare follow the parent's index.
  always_comb begin
    for (int e = 0; e < NODE_BITS; e++) begin
      payload[e]     = bits.node_end && payload_q[e];
      check_plain[e] = bits.node_end && plain_q[e];
      check_rnti[e]  = bits.node_end && masked_q[e];
    end

    // Payload columns
    for (int t = 0; t < LIST_MAX; t++) begin
      node_xor[t] = '0;
      for (int e = 0; e < NODE_BITS; e++) begin
        if (payload[e] && bits.dbits[t][e]) node_xor[t] = node_xor[t] ^ info.entry[e].value;
      end
    end

    // CRC bits of the node. A masked CRC bit j takes RNTI bit 23 - j, its own position.
    for (int e = 0; e < NODE_BITS; e++) begin
      for (int r = 0; r < NUM_RNTI; r++) begin
        rnti_bit[e][r] = |(ctl.rnti[r] & check_hot_q[e][RNTI_W-1:0]);
      end
      for (int l = 0; l < LIST_MAX; l++) acc_bit[l][e] = |(acc_q[l] & check_hot_q[e]);
      for (int t = 0; t < LIST_MAX; t++) begin
        demand[t][e] = bits.dbits[t][e] ^ (^(bits.dbits[t] & column_q[e]));
      end
    end
  end

  // Parent select
  always_comb begin
    logic [   PATH_W-1:0] p;
    logic [ NUM_RNTI-1:0] keep;
    logic [NODE_BITS-1:0] parent_bit;
    for (int t = 0; t < LIST_MAX; t++) begin
      p              = bits.parent[t];
      parent_bit     = acc_bit[p];
      acc_next[t]    = acc_q[p] ^ node_xor[t];
      failed_next[t] = failed_q[p];
      keep           = '1;
      for (int e = 0; e < NODE_BITS; e++) begin
        if (check_plain[e] && (parent_bit[e] != demand[t][e])) failed_next[t] = 1'b1;
        if (check_rnti[e]) begin
          keep = keep & ~(rnti_bit[e] ^ {NUM_RNTI{demand[t][e] ^ parent_bit[e]}});
        end
      end
      mask_next[t] = mask_q[p] & keep;
      if (bits.node_end && !ctl.pbch && (mask_next[t] == '0)) failed_next[t] = 1'b1;
      if (ctl.uci) failed_next[t] = 1'b0;
    end
  end

  // ==========================================================================
  // UCI remainders
  // ==========================================================================

  // The decided bits run in payload order, so a plain CRC6 or CRC11 register per path takes the
  // node's bits in one step. Both registers are formed and one is picked at the end.
  logic [LIST_MAX-1:0][CRC11_W-1:0] rem_q;
  logic [LIST_MAX-1:0][CRC11_W-1:0] rem_shift;
  logic [LIST_MAX-1:0][CRC11_W-1:0] rem_data;
  logic [LIST_MAX-1:0][CRC11_W-1:0] rem_next;
  logic [LIST_MAX-1:0]              rem_zero;

  // The remainder update is linear, so the old remainder is shifted on every path with zero
  // input and the node's bits are divided from zero per child. The parent select then sits
  // just ahead of the final XOR, away from the high fanout parent and count nets.
  always_comb begin
    logic [ CRC6_W-1:0] short_rem;
    logic [CRC11_W-1:0] long_rem;
    logic               feedback;
    feedback = 1'b0;
    for (int l = 0; l < LIST_MAX; l++) begin
      short_rem = rem_q[l][CRC6_W-1:0];
      long_rem  = rem_q[l];
      for (int e = 0; e < NODE_BITS; e++) begin
        if (bits.node_end && in_node_q[e]) begin
          feedback  = short_rem[CRC6_W-1];
          short_rem = {short_rem[CRC6_W-2:0], 1'b0} ^ (feedback ? ksc_tables_pkg::CRC6_POLY : '0);
          feedback  = long_rem[CRC11_W-1];
          long_rem  = {long_rem[CRC11_W-2:0], 1'b0} ^ (feedback ? ksc_tables_pkg::CRC11_POLY : '0);
        end
      end
      rem_shift[l] = ctl.crc11 ? long_rem : CRC11_W'(short_rem);
    end
  end

  always_comb begin
    logic [ CRC6_W-1:0] short_rem;
    logic [CRC11_W-1:0] long_rem;
    logic               feedback;
    feedback = 1'b0;
    for (int t = 0; t < LIST_MAX; t++) begin
      short_rem = '0;
      long_rem  = '0;
      for (int e = 0; e < NODE_BITS; e++) begin
        if (bits.node_end && in_node_q[e]) begin
          feedback  = short_rem[CRC6_W-1] ^ bits.dbits[t][e];
          short_rem = {short_rem[CRC6_W-2:0], 1'b0} ^ (feedback ? ksc_tables_pkg::CRC6_POLY : '0);
          feedback  = long_rem[CRC11_W-1] ^ bits.dbits[t][e];
          long_rem  = {long_rem[CRC11_W-2:0], 1'b0} ^ (feedback ? ksc_tables_pkg::CRC11_POLY : '0);
        end
      end
      rem_data[t] = ctl.crc11 ? long_rem : CRC11_W'(short_rem);
    end
  end

  // Parent select
  always_comb begin
    for (int t = 0; t < LIST_MAX; t++) rem_next[t] = rem_shift[bits.parent[t]] ^ rem_data[t];
  end

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) rem_zero[l] = rem_q[l] == '0;
  end

  // ==========================================================================
  // Survivor choice
  // ==========================================================================

  // Stage one registers the passing paths per RNTI index, the absolute metrics and the order of
  // every pair of paths. Stage two takes, per index, the passing path that beats every other
  // passing path: smaller metric, lower slot on ties. A UCI decode uses index 0 only, and when
  // no live path has a zero remainder every live path takes part, so the best of them is
  // reported with found cleared.
  logic                                      uci_pass_q;
  logic                                      pick_q;
  logic                                      done_q;
  logic         [NUM_RNTI-1:0][LIST_MAX-1:0] pass_q;
  logic         [LIST_MAX-1:0][LIST_MAX-1:0] beats_q;
  metric_abs_t  [LIST_MAX-1:0]               abs_q;
  rnti_result_t [NUM_RNTI-1:0]               result_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      pick_q <= final_res.req;
      done_q <= pick_q;
    end
  end

  always_ff @(posedge clk) begin
    if (final_res.req) begin
      uci_pass_q <= (live_q & rem_zero) != '0;
      for (int r = 0; r < NUM_RNTI; r++) begin
        for (int l = 0; l < LIST_MAX; l++) begin
          if (ctl.uci) begin
            pass_q[r][l] <= live_q[l] && (r == 0) && (rem_zero[l] || ((live_q & rem_zero) == '0));
          end else begin
            pass_q[r][l] <= live_q[l] && !failed_q[l] && (ctl.pbch ? (r == 0) : mask_q[l][r]);
          end
        end
      end
      for (int l = 0; l < LIST_MAX; l++) begin
        abs_q[l] <= offset_add(bits.offset, bits.metric[l]);
        for (int m = 0; m < LIST_MAX; m++) begin
          if (l < m) beats_q[l][m] <= bits.metric[l] <= bits.metric[m];
          else if (l > m) beats_q[l][m] <= bits.metric[l] < bits.metric[m];
          else beats_q[l][m] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_q) begin
      for (int r = 0; r < NUM_RNTI; r++) begin
        rnti_result_t best;
        logic         wins;
        best = '0;
        for (int l = 0; l < LIST_MAX; l++) begin
          wins = pass_q[r][l];
          for (int m = 0; m < LIST_MAX; m++) begin
            if (pass_q[r][m] && !beats_q[l][m]) wins = 1'b0;
          end
          if (wins) begin
            best.found  = 1'b1;
            best.path   = best.path | PATH_W'(l);
            best.metric = best.metric | abs_q[l];
          end
        end
        if (ctl.uci) best.found = best.found && uci_pass_q;
        result_q[r] <= best;
      end
    end
  end

  assign final_res.valid = done_q;
  assign final_res.rnti  = result_q;

  // ==========================================================================
  // Path registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q    <= '0;
      mask_q   <= '0;
      failed_q <= '0;
      live_q   <= '0;
    end else if (ctl.init) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        acc_q[t]  <= ctl.pbch ? '0 : ctl.crc_seed;
        mask_q[t] <= ctl.rnti_mask;
      end
      failed_q <= '0;
      live_q   <= LIST_MAX'(1);
    end else if (bits.valid) begin
      acc_q    <= acc_next;
      mask_q   <= mask_next;
      failed_q <= failed_next;
      live_q   <= bits.live;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl.init) begin
      rem_q <= '0;
    end else if (bits.valid) begin
      rem_q <= rem_next;
    end
  end

  assign bits.all_failed = &(failed_q | ~live_q);

endmodule
