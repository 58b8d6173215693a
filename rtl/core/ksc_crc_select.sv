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

  logic [LIST_SIZE-1:0][   CRC_W-1:0] acc_q;
  logic [LIST_SIZE-1:0][NUM_RNTI-1:0] mask_q;
  logic [LIST_SIZE-1:0]               failed_q;
  logic [LIST_SIZE-1:0]               live_q;

  function automatic logic [(1<<CRC_IDX_W)-1:0] acc_pad(input logic [CRC_W-1:0] acc);
    return (1 << CRC_IDX_W)'(acc);
  endfunction

  localparam int POS_NUM = 1 << CRC_IDX_W;
  typedef logic [POS_NUM-1:0] pos_vec_t;

  // Payload columns and node checks per path
  logic     [LIST_SIZE-1:0][   CRC_W-1:0] node_xor;
  logic     [LIST_SIZE-1:0][   CRC_W-1:0] acc_next;
  logic     [LIST_SIZE-1:0][NUM_RNTI-1:0] mask_next;
  logic     [LIST_SIZE-1:0]               failed_next;
  pos_vec_t [LIST_SIZE-1:0]               plain_fail0;
  pos_vec_t [LIST_SIZE-1:0]               plain_fail1;
  pos_vec_t [LIST_SIZE-1:0][NUM_RNTI-1:0] rnti_fail0;
  pos_vec_t [LIST_SIZE-1:0][NUM_RNTI-1:0] rnti_fail1;

  // The interleaver puts every payload bit that a CRC bit depends on ahead of it, so a later
  // payload bit of the same node has a zero in that CRC bit's column. Every CRC bit of a node
  // is therefore checked against the accumulator after all of the node's payload bits. The
  // checks are formed per accumulator position from the child's bits alone, as the positions
  // that fail with a 0 and with a 1 there, so that only a select follows the parent's mux.
  always_comb begin
    logic     [CRC_IDX_W-1:0] j;
    logic     [CRC_IDX_W-1:0] pos;
    logic                     demand;
    pos_vec_t                 rnti_need0;
    pos_vec_t                 rnti_need1;
    pos_vec_t [ NUM_RNTI-1:0] rnti_bits;

    // RNTI bit at each position
    for (int q = 0; q < POS_NUM; q++) begin
      j = CRC_IDX_W'(CRC_W - 1) - CRC_IDX_W'(q);
      for (int r = 0; r < NUM_RNTI; r++) begin
        rnti_bits[r][q] = ctl.rnti[r][RNTI_IDX_W'(RNTI_W-1+CRC_UNMASKED)-RNTI_IDX_W'(j)];
      end
    end

    for (int t = 0; t < LIST_SIZE; t++) begin
      node_xor[t] = '0;
      plain_fail0[t] = '0;
      plain_fail1[t] = '0;
      rnti_need0 = '0;
      rnti_need1 = '0;
      // Payload columns of the child
      for (int e = 0; e < NODE_BITS; e++) begin
        if (bits.node_end && (e < int'(bits.count)) && !info.entry[e].is_crc &&
            bits.dbits[t][e]) begin
          node_xor[t] = node_xor[t] ^ info.entry[e].value;
        end
      end

      // CRC bits against the parent
      for (int e = 0; e < NODE_BITS; e++) begin
        // CRC bit indices stop at 23, so the padded and cut indices below stay in range
        j      = info.entry[e].value[CRC_IDX_W-1:0];
        pos    = CRC_IDX_W'(CRC_W - 1) - j;
        demand = bits.dbits[t][e] ^ acc_pad(node_xor[t]) [pos];
        if (bits.node_end && (e < int'(bits.count)) && info.entry[e].is_crc) begin
          if (ctl.pbch || (j < CRC_IDX_W'(CRC_UNMASKED))) begin
            if (demand) plain_fail0[t][pos] = 1'b1;
            else plain_fail1[t][pos] = 1'b1;
          end else begin
            if (demand) rnti_need1[pos] = 1'b1;
            else rnti_need0[pos] = 1'b1;
          end
        end
      end

      for (int r = 0; r < NUM_RNTI; r++) begin
        rnti_fail0[t][r] = (rnti_need1 & ~rnti_bits[r]) | (rnti_need0 & rnti_bits[r]);
        rnti_fail1[t][r] = (rnti_need1 & rnti_bits[r]) | (rnti_need0 & ~rnti_bits[r]);
      end
    end
  end

  // ==========================================================================
  // Survivor choice
  // ==========================================================================

  // Stage one registers the passing paths per RNTI index, the absolute metrics and the order of
  // every pair of paths. Stage two takes, per index, the passing path that beats every other
  // passing path: smaller metric, lower slot on ties.
  logic                                        pick_q;
  logic                                        done_q;
  logic         [ NUM_RNTI-1:0][LIST_SIZE-1:0] pass_q;
  logic         [LIST_SIZE-1:0][LIST_SIZE-1:0] beats_q;
  metric_abs_t  [LIST_SIZE-1:0]                abs_q;
  rnti_result_t [ NUM_RNTI-1:0]                result_q;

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
      for (int r = 0; r < NUM_RNTI; r++) begin
        for (int l = 0; l < LIST_SIZE; l++) begin
          pass_q[r][l] <= live_q[l] && !failed_q[l] && (ctl.pbch ? (r == 0) : mask_q[l][r]);
        end
      end
      for (int l = 0; l < LIST_SIZE; l++) begin
        abs_q[l] <= offset_add(bits.offset, bits.metric[l]);
        for (int m = 0; m < LIST_SIZE; m++) begin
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
        for (int l = 0; l < LIST_SIZE; l++) begin
          wins = pass_q[r][l];
          for (int m = 0; m < LIST_SIZE; m++) begin
            if (pass_q[r][m] && !beats_q[l][m]) wins = 1'b0;
          end
          if (wins) begin
            best.found  = 1'b1;
            best.path   = best.path | PATH_W'(l);
            best.metric = best.metric | abs_q[l];
          end
        end
        result_q[r] <= best;
      end
    end
  end

  assign final_res.valid = done_q;
  assign final_res.rnti  = result_q;

  // ==========================================================================
  // Path update
  // ==========================================================================

  always_comb begin
    logic     [PATH_W-1:0] p;
    pos_vec_t              acc;
    for (int t = 0; t < LIST_SIZE; t++) begin
      p              = bits.parent[t];
      acc            = acc_pad(acc_q[p]);
      acc_next[t]    = acc_q[p] ^ node_xor[t];
      failed_next[t] = failed_q[p] || (((acc & plain_fail1[t]) | (~acc & plain_fail0[t])) != '0);
      for (int r = 0; r < NUM_RNTI; r++) begin
        mask_next[t][r] = mask_q[p][r] &&
            (((acc & rnti_fail1[t][r]) | (~acc & rnti_fail0[t][r])) == '0);
      end
      if (bits.node_end && !ctl.pbch && (mask_next[t] == '0)) failed_next[t] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q    <= '0;
      mask_q   <= '0;
      failed_q <= '0;
      live_q   <= '0;
    end else if (ctl.init) begin
      for (int t = 0; t < LIST_SIZE; t++) begin
        acc_q[t]  <= ctl.pbch ? '0 : ctl.crc_seed;
        mask_q[t] <= ctl.rnti_mask;
      end
      failed_q <= '0;
      live_q   <= LIST_SIZE'(1);
    end else if (bits.valid) begin
      acc_q    <= acc_next;
      mask_q   <= mask_next;
      failed_q <= failed_next;
      live_q   <= bits.live;
    end
  end

  assign bits.all_failed = &(failed_q | ~live_q);

endmodule
