// ----------------------------------------------------------------------------
// ksc_core.sv : CRC-aided list decoder core
// ----------------------------------------------------------------------------

module ksc_core
  import ksc_pkg::*;
  import ksc_core_pkg::*;
#(
    parameter int CORE_ID = 0,
    parameter bit GATE_EN = 1
) (
    input logic               clk,
    input logic               rst_n,
          ksc_chan_if.core_in chan,
          ksc_code_if.core_in code,
          ksc_ctx_if.user     ctx,
          ksc_dec_if.core     dec,
          ksc_pay_if.core     pay
);

  ksc_core_ctl_if ctl ();
  ksc_core_step_if step ();
  ksc_core_node_if node ();
  ksc_core_path_if path ();
  ksc_core_bits_if bits ();
  ksc_core_info_if info ();
  ksc_core_final_if final_res ();

  // ==========================================================================
  // Code tables
  // ==========================================================================

  typedef info_entry_t [INFO_ROWS-1:0][NODE_BITS-1:0] info_table_t;

  logic                          code_valid_q;
  code_kind_e                    code_kind_q;
  logic        [CODE_ADDR_W-1:0] code_addr_q;
  logic        [CODE_DATA_W-1:0] code_data_q;
  logic                          code_last_q;
  logic                          code_full_q;

  /* verilator lint_off UNUSEDSIGNAL */
  code_param_t                   code_param;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    GROUP_W-1:0] group_next_q;
  logic        [    DTYPE_W-1:0] dtype_next_q;
  logic        [      CTX_W-1:0] ctx_next_q;
  logic        [    N_LOG_W-1:0] n_log_next_q;
  logic        [   NUM_RNTI-1:0] rnti_mask_next_q;
  logic        [      CRC_W-1:0] crc_seed_next_q;
  logic        [      N_MAX-1:0] frozen_next_q;
  logic        [      N_MAX-1:0] pc_next_q;
  logic                          uci_next_q;
  logic                          crc11_next_q;
  logic        [        K_W-1:0] uci_k_next_q;
  logic                          list16_next_q;
  info_table_t                   info_next_q;
  logic        [    N_LOG_W-1:0] n_log_q;
  logic                          pbch_q;
  logic        [      CTX_W-1:0] ctx_q;
  logic        [   NUM_RNTI-1:0] rnti_mask_q;
  logic        [      CRC_W-1:0] crc_seed_q;
  logic        [      N_MAX-1:0] frozen_q;
  logic        [      N_MAX-1:0] pc_q;
  logic                          uci_q;
  logic                          crc11_q;
  logic        [        K_W-1:0] uci_k_q;
  logic                          list16_q;
  info_table_t                   info_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_valid_q <= 1'b0;
      code_kind_q  <= CODE_PARAM;
      code_addr_q  <= '0;
      code_last_q  <= 1'b0;
    end else begin
      code_valid_q <= code.valid && (code.core == CORE_W'(CORE_ID));
      code_kind_q  <= code.kind;
      code_addr_q  <= code.addr;
      code_last_q  <= code.last;
    end
  end

  always_ff @(posedge clk) begin
    code_data_q <= code.data;
  end

  // K and A of DCI and PBCH follow from the frozen mask and the info entries, so only the K of
  // UCI is kept. A UCI code sends parity-check words after its frozen words, and every other code
  // sends none, so the parameter word clears the parity-check map.
  assign code_param = code_data_q[$bits(code_param_t)-1:0];

  // Parameters of the buffered job. The group and context indices select a cancel flag and the
  // gate settings in every cycle, so these registers are reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_next_q     <= '0;
      dtype_next_q     <= '0;
      ctx_next_q       <= '0;
      n_log_next_q     <= '0;
      rnti_mask_next_q <= '0;
      crc_seed_next_q  <= '0;
      uci_next_q       <= 1'b0;
      crc11_next_q     <= 1'b0;
      uci_k_next_q     <= '0;
      list16_next_q    <= 1'b0;
    end else if (code_valid_q && (code_kind_q == CODE_PARAM)) begin
      group_next_q     <= code_param.group;
      dtype_next_q     <= code_param.dtype;
      ctx_next_q       <= code_param.ctx;
      n_log_next_q     <= code_param.n_log;
      rnti_mask_next_q <= code_param.rnti_mask;
      crc_seed_next_q  <= code_param.crc_seed;
      uci_next_q       <= code_param.uci;
      crc11_next_q     <= code_param.crc11;
      uci_k_next_q     <= code_param.k;
      list16_next_q    <= code_param.list16;
    end
  end

  // Code tables. A job writes every entry that its decode reads before its start, so they have
  // no reset.
  always_ff @(posedge clk) begin
    if (code_valid_q) begin
      case (code_kind_q)
        CODE_PARAM: begin
          pc_next_q <= '0;
          // The last row has entries beyond K_MAX, which no info word writes
          for (int k = INFO_WORDS * INFO_PER_WORD; k < INFO_ROWS * NODE_BITS; k++) begin
            info_next_q[k/NODE_BITS][k%NODE_BITS] <= '0;
          end
        end
        CODE_FROZEN: begin
          for (int w = 0; w < CODE_FROZEN_WORDS; w++) begin
            if (code_addr_q == CODE_ADDR_W'(w)) begin
              frozen_next_q[CODE_DATA_W*w+:CODE_DATA_W] <= code_data_q;
            end
          end
        end
        CODE_PC: begin
          for (int w = 0; w < CODE_FROZEN_WORDS; w++) begin
            if (code_addr_q == CODE_ADDR_W'(w)) begin
              pc_next_q[CODE_DATA_W*w+:CODE_DATA_W] <= code_data_q;
            end
          end
        end
        CODE_INFO: begin
          for (int e = 0; e < INFO_PER_WORD; e++) begin
            for (int w = 0; w < INFO_WORDS; w++) begin
              if (code_addr_q == CODE_ADDR_W'(w)) begin
                info_next_q[(INFO_PER_WORD*w+e)/NODE_BITS][(INFO_PER_WORD*w+e)%NODE_BITS] <=
                    code_data_q[INFO_ENTRY_W*e+:INFO_ENTRY_W];
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Decode control
  // ==========================================================================

  typedef enum logic [2:0] {
    CORE_IDLE   = 3'd0,
    CORE_INIT   = 3'd1,
    CORE_RUN    = 3'd2,
    CORE_FINAL  = 3'd3,
    CORE_RESULT = 3'd4
  } core_state_e;

  core_state_e                   state_q;
  logic                          start;
  logic                          drop;
  logic                          next_full;
  logic                          next_cancel_q;
  logic                          chan_stale_q;
  logic                          chan_full;
  logic                          walk_done;
  logic        [    GROUP_W-1:0] group_q;
  logic                          cancelled_q;
  logic                          cancel_now;
  logic                          cancel_q;
  logic                          gate_reject;
  logic        [DEC_CYCLE_W-1:0] cycles_q;

  // Input buffer
  assign next_full  = code_full_q && chan_full && !chan_stale_q;
  assign start      = (state_q == CORE_IDLE) && next_full && !next_cancel_q;
  assign drop       = next_full && next_cancel_q;
  assign cancel_now = dec.cancel[group_q];

  // A cancelled group in the input buffer is dropped at once, also behind a running decode, so a
  // cancel never waits for another group's decode. The cancel lookup is registered. This is safe
  // because a flag stays set until its group retires, and the parameter word that sets
  // group_next_q is never the last code word.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_cancel_q <= 1'b0;
    end else begin
      next_cancel_q <= dec.cancel[group_next_q];
    end
  end

  // The LLR array clears chan_full only on a swap, which would replace the running decode's
  // channel, so a dropped buffer is masked here until the next codeword's last row.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_stale_q <= 1'b0;
    end else if (chan.valid && (chan.core == CORE_W'(CORE_ID)) && chan.last) begin
      chan_stale_q <= 1'b0;
    end else if (drop) begin
      chan_stale_q <= 1'b1;
    end
  end

  // The walk stops on a registered cancel to keep the cancel select off the issue path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= cancel_now && (state_q == CORE_RUN);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_full_q <= 1'b0;
    end else if (code_valid_q && code_last_q) begin
      code_full_q <= 1'b1;
    end else if (start || drop) begin
      code_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_log_q     <= '0;
      pbch_q      <= 1'b0;
      ctx_q       <= '0;
      rnti_mask_q <= '0;
      crc_seed_q  <= '0;
      uci_q       <= 1'b0;
      crc11_q     <= 1'b0;
      uci_k_q     <= '0;
      list16_q    <= 1'b0;
    end else if (start) begin
      n_log_q     <= n_log_next_q;
      pbch_q      <= dtype_next_q == DTYPE_W'(DESC_PBCH);
      ctx_q       <= ctx_next_q;
      rnti_mask_q <= rnti_mask_next_q;
      crc_seed_q  <= crc_seed_next_q;
      uci_q       <= uci_next_q;
      crc11_q     <= crc11_next_q;
      uci_k_q     <= uci_k_next_q;
      list16_q    <= list16_next_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      frozen_q <= frozen_next_q;
      pc_q     <= pc_next_q;
      info_q   <= info_next_q;
    end
  end

  logic result_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= CORE_IDLE;
      group_q     <= '0;
      cancelled_q <= 1'b0;
      cycles_q    <= '0;
    end else begin
      if (cycles_q != '1) cycles_q <= cycles_q + DEC_CYCLE_W'(1);
      case (state_q)
        CORE_IDLE: begin
          if (start) begin
            group_q     <= group_next_q;
            cycles_q    <= DEC_CYCLE_W'(1);
            cancelled_q <= 1'b0;
            state_q     <= CORE_INIT;
          end
        end
        CORE_INIT: state_q <= CORE_RUN;
        CORE_RUN: begin
          if (cancel_now) cancelled_q <= 1'b1;
          if (walk_done) state_q <= CORE_FINAL;
        end
        CORE_FINAL: begin
          if (final_res.valid) state_q <= CORE_RESULT;
        end
        CORE_RESULT: begin
          if (result_load) state_q <= CORE_IDLE;
        end
        default:   state_q <= CORE_IDLE;
      endcase
    end
  end

  logic walk_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_done_q <= 1'b0;
    end else begin
      walk_done_q <= walk_done && (state_q == CORE_RUN);
    end
  end

  assign final_res.req = walk_done_q;

  // ==========================================================================
  // Result register
  // ==========================================================================

  logic        res_valid_q;
  logic        pay_valid_q;
  logic        early;
  logic        verdict_q;
  logic        verdict_gate_q;
  dec_status_e status;

  // The result slot holds until both the result and the whole UCI payload have been taken
  assign result_load = (state_q == CORE_RESULT) && !res_valid_q && !pay_valid_q;
  assign early       = ctl.et_en && bits.all_failed;

  // Early termination and the gate can report in the same cycle. The first cycle with either
  // verdict names the outcome, and early termination wins a tie. The CRC state is valid from the
  // first walk cycle on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_q      <= 1'b0;
      verdict_gate_q <= 1'b0;
    end else if (start) begin
      verdict_q      <= 1'b0;
      verdict_gate_q <= 1'b0;
    end else if (!verdict_q && ((state_q == CORE_RUN) || (state_q == CORE_FINAL)) &&
                 (early || gate_reject)) begin
      verdict_q      <= 1'b1;
      verdict_gate_q <= !early;
    end
  end

  always_comb begin
    if (cancelled_q || cancel_now) status = DEC_CANCELLED;
    else if (verdict_q) status = verdict_gate_q ? DEC_GATE : DEC_EARLY;
    else if (early) status = DEC_EARLY;
    else if (gate_reject) status = DEC_GATE;
    else status = DEC_DONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
    end else if (result_load) begin
      res_valid_q <= 1'b1;
    end else if (dec.res_ready) begin
      res_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (result_load) begin
      dec.res_group   <= group_q;
      dec.res_status  <= status;
      dec.res_list16  <= list16_q;
      dec.res_cycles  <= (cycles_q == '1) ? cycles_q : cycles_q + DEC_CYCLE_W'(1);
      dec.res_payload <= uci_q ? '0 : final_res.payload;
      for (int r = 0; r < NUM_RNTI; r++) begin
        dec.res_rnti[r] <= final_res.rnti[r];
        if (status != DEC_DONE) dec.res_rnti[r].found <= 1'b0;
      end
    end
  end

  assign dec.res_valid   = res_valid_q;
  assign dec.start       = start;
  assign dec.drop        = drop;
  assign dec.start_group = group_next_q;
  assign dec.busy        = (state_q != CORE_IDLE) || res_valid_q || pay_valid_q;

  // ==========================================================================
  // UCI payload stream
  // ==========================================================================

  // The survivor's payload bits are copied out at the result load, so the next decode can start
  // while the stream waits. Each beat shifts the buffer down by one beat.
  logic                                  pay_start;
  logic [       K_W-1:0]                 pay_bits;
  logic [PAY_BEAT_W-1:0]                 pay_left_q;
  logic [PAY_LANE_W-1:0]                 pay_tail_q;
  logic [ PAY_BEATS-1:0][AXI_DATA_W-1:0] pay_buf_q;
  logic [AXI_DATA_W-1:0]                 pay_mask;

  assign pay_start = result_load && uci_q && (status != DEC_CANCELLED);
  assign pay_bits  = ctl.uci_k - (crc11_q ? K_W'(CRC11_W) : K_W'(CRC6_W));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_valid_q <= 1'b0;
      pay_left_q  <= '0;
      pay_tail_q  <= '0;
    end else if (pay_start) begin
      pay_valid_q <= 1'b1;
      pay_left_q  <= PAY_BEAT_W'((pay_bits - K_W'(1)) >> PAY_LANE_W);
      pay_tail_q  <= pay_bits[PAY_LANE_W-1:0];
    end else if (pay_valid_q && pay.ready) begin
      if (pay_left_q == '0) pay_valid_q <= 1'b0;
      else pay_left_q <= pay_left_q - PAY_BEAT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (pay_start) begin
      pay_buf_q <= (PAY_BEATS * AXI_DATA_W)'(final_res.uci_bits[final_res.rnti[0].path]);
    end else if (pay_valid_q && pay.ready) begin
      pay_buf_q <= pay_buf_q >> AXI_DATA_W;
    end
  end

  // CRC bits that share the last beat are masked
  always_comb begin
    for (int i = 0; i < AXI_DATA_W; i++) begin
      pay_mask[i] = (pay_left_q != '0) || (pay_tail_q == '0) || (PAY_LANE_W'(i) < pay_tail_q);
    end
  end

  assign pay.valid     = pay_valid_q;
  assign pay.data      = pay_buf_q[0] & pay_mask;
  assign pay.last      = pay_left_q == '0;

  // ==========================================================================
  // Units
  // ==========================================================================

  assign ctl.init      = state_q == CORE_INIT;
  assign ctl.n_log     = n_log_q;
  assign ctl.pbch      = pbch_q;
  assign ctl.rnti_mask = rnti_mask_q;
  assign ctl.crc_seed  = crc_seed_q;
  assign ctl.rnti      = ctx.cfg[ctx_q].rnti;
  assign ctl.et_en     = ctx.cfg[ctx_q].et_en && !uci_q;
  assign ctl.frozen    = frozen_q;
  assign ctl.uci       = uci_q;
  assign ctl.crc11     = crc11_q;
  assign ctl.uci_k     = uci_k_q;
  assign ctl.pc        = pc_q;
  assign ctl.list16    = list16_q;

  // Info entries of the issued node. Bank b holds the entries k with k mod NODE_BITS = b,
  // so the node's entries are one row per bank followed by a rotation.
  localparam int BANK_W = $clog2(NODE_BITS);
  localparam int INFO_ROW_W = K_W - BANK_W;

  info_entry_t [NODE_BITS-1:0] bank_entry;

  always_comb begin
    logic [INFO_ROW_W-1:0] row;
    for (int b = 0; b < NODE_BITS; b++) begin
      row = node.k0[K_W-1:BANK_W] + ((BANK_W'(b) < node.k0[BANK_W-1:0]) ? INFO_ROW_W'(1) : '0);
      bank_entry[b] = '0;
      for (int r = 0; r < INFO_ROWS; r++) begin
        if (row == INFO_ROW_W'(r)) bank_entry[b] = info_q[r][b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (node.valid) begin
      for (int e = 0; e < NODE_BITS; e++) begin
        info.entry[e] <= bank_entry[BANK_W'(e)+node.k0[BANK_W-1:0]];
      end
      info.count <= NODE_COUNT_W'(node_info_bits(node.kind, node.stage));
    end
  end

  ksc_tree_ctrl u_tree_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .ctl   (ctl),
      .stop  (cancel_q || gate_reject),
      .cancel(cancel_q),
      .step  (step),
      .node  (node),
      .bits  (bits),
      .done  (walk_done)
  );

  // ==========================================================================
  // Reliability gate
  // ==========================================================================

  if (GATE_EN) begin : g_gate
    ksc_gate u_gate (
        .clk        (clk),
        .rst_n      (rst_n),
        .chan_valid (chan.valid && (chan.core == CORE_W'(CORE_ID))),
        .chan_data  (chan.data),
        .param_valid(code_valid_q && (code_kind_q == CODE_PARAM)),
        .param      (code_param),
        .settings   (ctx.cfg[ctx_next_q].gate_al),
        .start      (start),
        .drop       (drop),
        .enable     (ctx.cfg[ctx_next_q].gate_en && (dtype_next_q == DTYPE_W'(DESC_DCI))),
        .node_done  (node.done),
        .best_metric(node.best),
        .crc_failed (bits.all_failed && ((state_q == CORE_RUN) || (state_q == CORE_FINAL))),
        .reject     (gate_reject)
    );
  end else begin : g_no_gate
    logic unused_boundary;
    assign unused_boundary = ^{node.done, node.best};
    assign gate_reject     = 1'b0;
  end

  ksc_llr_array #(
      .CORE_ID(CORE_ID)
  ) u_llr_array (
      .clk      (clk),
      .rst_n    (rst_n),
      .chan     (chan),
      .chan_swap(start),
      .chan_full(chan_full),
      .ctl      (ctl),
      .step     (step),
      .path     (path)
  );

  ksc_path_mgr u_path_mgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl      (ctl),
      .node     (node),
      .path     (path),
      .bits     (bits),
      .info     (info),
      .final_res(final_res)
  );

  ksc_crc_select u_crc_select (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl      (ctl),
      .bits     (bits),
      .info     (info),
      .final_res(final_res)
  );

endmodule
