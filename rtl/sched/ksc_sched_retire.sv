// ----------------------------------------------------------------------------
// ksc_sched_retire.sv : member results, record hand-off and entry release
// ----------------------------------------------------------------------------

module ksc_sched_retire
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
  import ksc_pbch_pkg::PBCH_MIB_LATENCY;
#(
    parameter int NUM_CORES = 2,
    parameter bit PBCH_EN   = 1
) (
    input logic                     clk,
    input logic                     rst_n,
          ksc_rec_if.sched          rec,
          ksc_sched_core_if.retire  core,
          ksc_sched_ret_if.retire   ret,
          ksc_sched_cancel_if.user  cancel,
          ksc_sched_free_if.retire  free,
          ksc_sched_stat_if.retire  stat,
          ksc_sched_event_if.retire event_out
);

  // ==========================================================================
  // Cancel while in flight
  // ==========================================================================

  // Decoded and not yet cancelled
  function automatic logic cancel_hit(
      input logic [NUM_CARRIERS-1:0] abort_evt, input ctx_carrier_t expire_evt,
      input logic [CTX_W-1:0] ctx_idx, input logic [CARRIER_W-1:0] carrier, input logic decoded,
      input logic cancelled);
    return decoded && !cancelled && (abort_evt[carrier] || expire_evt[ctx_idx][carrier]);
  endfunction

  // ==========================================================================
  // Active decode result
  // ==========================================================================

  logic                        act_q;
  logic        [   CORE_W-1:0] act_core_q;
  entry_vec_t                  rem_q;
  entry_vec_t                  rem_now;
  logic                        fired_q;
  entry_idx_t                  fired_idx_q;
  dec_status_e                 status_q;
  logic        [NUM_CORES-1:0] res_ready_q;
  logic        [NUM_CORES-1:0] offer;
  logic                        accept;
  logic        [   CORE_W-1:0] accept_core;
  logic                        fire;
  entry_vec_t                  fire_vec;
  logic                        last_fire;

  logic        [NUM_CORES-1:0] offer_full;
  logic        [NUM_CORES-1:0] offer_partial;
  logic                        absorb;
  logic        [   CORE_W-1:0] absorb_core;

  // Core 0 first on a tie. A partial result is taken at once, without the record pipeline,
  // and goes ahead of a full one.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      offer[c]         = core.res_valid[c] && !res_ready_q[c] && core.head_valid[c];
      offer_partial[c] = offer[c] && core.head_partial[c];
      offer_full[c]    = offer[c] && !core.head_partial[c];
    end
    accept_core = '0;
    absorb_core = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (offer_full[c]) accept_core = CORE_W'(c);
      if (offer_partial[c]) absorb_core = CORE_W'(c);
    end
    absorb = offer_partial != '0;
    accept = !act_q && !absorb && (offer_full != '0);
  end

  // A hand-off clears its member from rem_q one cycle later, through rem_now, to keep the
  // writer's ready off the 64 member flops. No clear is pending after an accept.
  assign rem_now   = rem_q & ~(fired_q ? (entry_vec_t'(1) << fired_idx_q) : '0);

  // Result accept and release
  assign last_fire = act_q && fire && ((rem_now & ~fire_vec) == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_q       <= 1'b0;
      act_core_q  <= '0;
      res_ready_q <= '0;
    end else begin
      res_ready_q <= '0;
      if (absorb) res_ready_q[absorb_core] <= 1'b1;
      if (accept) begin
        act_q      <= 1'b1;
        act_core_q <= accept_core;
      end else if (last_fire) begin
        act_q                   <= 1'b0;
        res_ready_q[act_core_q] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Segment 0 of a two-segment UCI
  // ==========================================================================

  // Held per core until segment 1's result, which is the next one from that core
  logic        [NUM_CORES-1:0] held_found_q;
  metric_abs_t [NUM_CORES-1:0] held_metric_q;
  logic                        absorb_q;
  entry_idx_t                  absorb_idx_q;
  logic                        absorb_done_q;
  logic        [   CORE_W-1:0] absorb_core_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_found_q  <= '0;
      held_metric_q <= '0;
      absorb_q      <= 1'b0;
      absorb_idx_q  <= '0;
      absorb_done_q <= 1'b0;
      absorb_core_q <= '0;
    end else begin
      absorb_q <= absorb;
      if (absorb) begin
        held_found_q[absorb_core]  <= core.res_rnti[absorb_core][0].found;
        held_metric_q[absorb_core] <= core.res_rnti[absorb_core][0].metric;
        absorb_idx_q               <= onehot_index(core.head_members[absorb_core]);
        absorb_done_q              <= core.res_status[absorb_core] == DEC_DONE;
        absorb_core_q              <= absorb_core;
      end
    end
  end

  assign ret.absorb      = absorb_q;
  assign ret.absorb_idx  = absorb_idx_q;
  assign ret.absorb_done = absorb_done_q;
  assign ret.absorb_core = absorb_core_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rem_q    <= '0;
      status_q <= DEC_DONE;
    end else if (accept) begin
      rem_q    <= core.head_members[accept_core];
      status_q <= core.res_status[accept_core];
    end else begin
      rem_q <= rem_now;
    end
  end

  // Core and table ports
  assign core.res_ready   = res_ready_q;
  assign core.pop         = res_ready_q;
  assign ret.members      = act_q ? rem_now : '0;
  assign ret.members_core = act_core_q;

  // ==========================================================================
  // Best RNTI order of the active result
  // ==========================================================================

  // better_q[r][s]: index s passes with a smaller metric than r, or an equal one and lower index
  rnti_result_t [NUM_RNTI-1:0]               res;
  logic         [NUM_RNTI-1:0]               found_q;
  logic         [NUM_RNTI-1:0][NUM_RNTI-1:0] better_q;

  assign res = core.res_rnti[act_core_q];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RNTI; r++) begin
      found_q[r] <= res[r].found;
      for (int s = 0; s < NUM_RNTI; s++) begin
        better_q[r][s] <= res[s].found && ((res[s].metric < res[r].metric) ||
            ((res[s].metric == res[r].metric) && (s < r)));
      end
    end
  end

  // ==========================================================================
  // Pipeline P1, P2 and record
  // ==========================================================================

  logic advance;
  logic out_valid_q;

  // Stall on the writer
  assign advance     = !out_valid_q || rec.ready;
  assign ret.advance = advance;

  logic                      p1_valid_q;
  entry_idx_t                p1_idx_q;
  rec_base_t                 p1_cand_q;
  logic       [NUM_RNTI-1:0] p1_mask_q;
  result_e                   p1_code_q;
  logic                      p1_cancel_q;
  logic                      p1_decoded_q;
  logic                      p1_pbch_q;
  logic                      p1_uci_q;
  logic                      p1_two_q;
  logic                      p1_seg0_done_q;
  logic       [  CORE_W-1:0] p1_pay_core_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (advance) begin
      p1_valid_q <= ret.sel_valid;
    end
  end

  // The pick cycle's cancel events are folded in one stage later (p1_late_q) to keep them off
  // the wide pick mux.
  logic    p1_late_q;
  logic    p1_late_abort_q;
  logic    p1_cancel;
  result_e p1_code;
  logic    p1_hit;
  logic    p2_hit;

  assign p1_cancel = p1_cancel_q || p1_late_q;
  assign p1_code = p1_late_q ? cancel_code(p1_late_abort_q, 1'b1, 1'b1) : p1_code_q;
  assign p1_hit = cancel_hit(
      cancel.abort_evt, cancel.expire_evt, p1_cand_q.ctx, p1_cand_q.carrier, p1_decoded_q, p1_cancel
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_idx_q        <= '0;
      p1_cand_q       <= '0;
      p1_mask_q       <= '0;
      p1_decoded_q    <= 1'b0;
      p1_pbch_q       <= 1'b0;
      p1_cancel_q     <= 1'b0;
      p1_code_q       <= RES_NONE;
      p1_late_q       <= 1'b0;
      p1_late_abort_q <= 1'b0;
    end else if (advance) begin
      p1_idx_q        <= ret.sel_idx;
      p1_cand_q       <= ret.sel_base;
      p1_mask_q       <= ret.sel_mask;
      p1_decoded_q    <= ret.sel_decoded;
      p1_pbch_q       <= ret.sel_pbch;
      p1_cancel_q     <= ret.sel_cancel;
      p1_code_q       <= ret.sel_code;
      p1_late_q       <= ret.sel_hit;
      p1_late_abort_q <= ret.sel_abort;
      p1_uci_q        <= ret.sel_uci;
      p1_two_q        <= ret.sel_two;
      p1_seg0_done_q  <= ret.sel_seg0_done;
      p1_pay_core_q   <= ret.sel_pay_core;
    end else begin
      p1_late_q   <= 1'b0;
      p1_cancel_q <= p1_cancel || p1_hit;
      if (p1_hit) p1_code_q <= cancel_code(cancel.abort_evt[p1_cand_q.carrier], 1'b1, 1'b1);
      else p1_code_q <= p1_code;
    end
  end

  logic [  NUM_RNTI-1:0] choice;
  logic [  NUM_RNTI-1:0] eligible;
  logic [RNTI_IDX_W-1:0] choice_idx;

  // Member's best RNTI index
  assign eligible = p1_mask_q & found_q;

  always_comb begin
    choice_idx = '0;
    for (int r = 0; r < NUM_RNTI; r++) begin
      choice[r] = eligible[r] && ((eligible & better_q[r]) == '0);
      if (choice[r]) choice_idx |= RNTI_IDX_W'(r);
    end
  end

  // UCI outcome of the joined segments
  logic                    uci_found;
  logic [METRIC_ABS_W-1:0] uci_metric;
  logic [             1:0] uci_streams;
  logic [      CORE_W-1:0] uci_core;

  always_comb begin
    uci_found  = res[0].found;
    uci_metric = res[0].metric;
    if (p1_two_q) begin
      uci_found = uci_found && held_found_q[act_core_q];
      if (held_metric_q[act_core_q] > uci_metric) uci_metric = held_metric_q[act_core_q];
    end
    uci_streams = 2'(p1_seg0_done_q);
    uci_core    = p1_pay_core_q;
    if (p1_decoded_q) begin
      uci_streams = uci_streams + 2'(status_q == DEC_DONE);
      uci_core    = act_core_q;
    end
  end

  logic                          p2_valid_q;
  entry_idx_t                    p2_idx_q;
  rec_base_t                     p2_cand_q;
  result_e                       p2_code_q;
  logic                          p2_cancel_q;
  logic                          p2_decoded_q;
  logic                          p2_found_q;
  logic       [  RNTI_IDX_W-1:0] p2_rnti_q;
  logic       [METRIC_ABS_W-1:0] p2_metric_q;
  logic       [      PATH_W-1:0] p2_path_q;
  logic                          p2_pbch_q;
  logic                          p2_uci_q;
  logic                          p2_two_q;
  logic       [             1:0] p2_streams_q;
  logic       [      CORE_W-1:0] p2_pay_core_q;

  // P2 stage
  assign p2_hit = cancel_hit(
      cancel.abort_evt,
      cancel.expire_evt,
      p2_cand_q.ctx,
      p2_cand_q.carrier,
      p2_decoded_q,
      p2_cancel_q
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else if (advance) begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_idx_q     <= '0;
      p2_cand_q    <= '0;
      p2_decoded_q <= 1'b0;
      p2_pbch_q    <= 1'b0;
      p2_cancel_q  <= 1'b0;
      p2_code_q    <= RES_NONE;
      p2_found_q   <= 1'b0;
      p2_rnti_q    <= '0;
      p2_metric_q  <= '0;
      p2_path_q    <= '0;
    end else if (advance) begin
      p2_idx_q <= p1_idx_q;
      p2_cand_q <= p1_cand_q;
      p2_decoded_q <= p1_decoded_q;
      p2_pbch_q <= p1_pbch_q;
      p2_cancel_q <= p1_cancel || p1_hit;
      p2_code_q <= p1_hit ? cancel_code(cancel.abort_evt[p1_cand_q.carrier], 1'b1, 1'b1) : p1_code;
      p2_found_q <= p1_uci_q ? uci_found : (eligible != '0);
      p2_rnti_q <= choice_idx;
      p2_metric_q <= p1_uci_q ? uci_metric : res[choice_idx].metric;
      p2_path_q <= res[choice_idx].path;
      p2_uci_q <= p1_uci_q;
      p2_two_q <= p1_two_q;
      p2_streams_q <= uci_streams;
      p2_pay_core_q <= uci_core;
    end else if (p2_hit) begin
      p2_cancel_q <= 1'b1;
      p2_code_q   <= cancel_code(cancel.abort_evt[p2_cand_q.carrier], 1'b1, 1'b1);
    end
  end

  // ==========================================================================
  // MIB of a PBCH member
  // ==========================================================================

  // The unit starts as a decoded member leaves the table, and its output is bypassed into the
  // record or held after a stall. Nothing replaces a held value, because a PBCH group has one
  // member, the next result is taken only after its hand-off, and a dropped member is not decoded.
  logic              mib_out_valid;
  logic [PBCH_A-1:0] mib_out;
  logic [PBCH_A-1:0] mib_q;
  logic [PBCH_A-1:0] mib_now;

  if (PBCH_EN && (PBCH_MIB_LATENCY > 2)) begin : g_mib_slow
    $error("ksc_pbch_mib latency %0d exceeds the two retire stages", PBCH_MIB_LATENCY);
  end

  if (PBCH_EN) begin : g_pbch
    logic                            mib_in_valid;
    logic [LIST_MAX-1:0][A_MAX-1:0] payload;

    assign mib_in_valid = advance && ret.sel_valid && ret.sel_decoded && ret.sel_pbch &&
        res[0].found;
    assign payload = core.res_payload[act_core_q];

    ksc_pbch_mib u_mib (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (mib_in_valid),
        .in_payload(payload[res[0].path][PBCH_A-1:0]),
        .cell_id   (ret.sel_cell_id),
        .lmax      (ret.sel_lmax),
        .out_valid (mib_out_valid),
        .mib       (mib_out)
    );

    always_ff @(posedge clk) begin
      if (mib_out_valid) mib_q <= mib_out;
    end
  end else begin : g_no_pbch
    assign mib_out_valid = 1'b0;
    assign mib_out       = '0;
    assign mib_q         = '0;
  end

  assign mib_now = mib_out_valid ? mib_out : mib_q;

  // ==========================================================================
  // Record
  // ==========================================================================

  result_e             p2_result;
  logic    [A_MAX-1:0] a_mask;
  logic                p2_payload;
  logic                p2_mib;
  logic                p2_uci_code;

  // A cancel in the load cycle applies to the loaded record. PBCH has no early-stop or gate code.
  always_comb begin
    if (!p2_decoded_q || p2_cancel_q) begin
      p2_result = p2_code_q;
    end else if (p2_hit) begin
      p2_result = cancel_code(cancel.abort_evt[p2_cand_q.carrier], 1'b1, 1'b1);
    end else if (p2_pbch_q) begin
      p2_result = p2_found_q ? RES_MIB_FOUND : RES_MIB_CRC_FAIL;
    end else if (p2_uci_q) begin
      p2_result = p2_found_q ? RES_UCI_FOUND : RES_UCI_CRC_FAIL;
    end else begin
      unique case (status_q)
        DEC_EARLY: p2_result = RES_CRC_EARLY_STOP;
        DEC_GATE:  p2_result = RES_GATE_REJECT;
        default:   p2_result = p2_found_q ? RES_DCI_FOUND : RES_NO_DCI;
      endcase
    end
    p2_payload  = p2_result == RES_DCI_FOUND;
    p2_mib      = p2_result == RES_MIB_FOUND;
    p2_uci_code = (p2_result == RES_UCI_FOUND) || (p2_result == RES_UCI_CRC_FAIL);
    for (int i = 0; i < A_MAX; i++) begin
      a_mask[i] = UCI_A_W'(i) < p2_cand_q.a;
    end
  end

  rec_t                   out_q;
  entry_idx_t             out_idx_q;
  logic       [CTX_W-1:0] out_ctx_q;
  logic                   out_decoded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_idx_q     <= '0;
      out_ctx_q     <= '0;
      out_decoded_q <= 1'b0;
      out_q         <= '0;
    end else if (advance) begin
      out_idx_q      <= p2_idx_q;
      out_ctx_q      <= p2_cand_q.ctx;
      out_decoded_q  <= p2_decoded_q && !p2_cancel_q && !p2_hit;
      out_q.cand_id  <= p2_cand_q.cand_id;
      out_q.ring_idx <= p2_cand_q.ring_idx;
      out_q.carrier  <= p2_cand_q.carrier;
      out_q.slot     <= p2_cand_q.slot;
      out_q.a        <= p2_cand_q.a;
      out_q.list     <= p2_cand_q.list;
      out_q.code     <= p2_result;
      out_q.rnti_idx <= p2_payload ? p2_rnti_q : '0;
      out_q.metric   <= (p2_payload || p2_mib || p2_uci_code) ? p2_metric_q : '0;
      if (p2_payload) out_q.payload <= core.res_payload[act_core_q][p2_path_q] & a_mask;
      else if (p2_mib) out_q.payload <= A_MAX'(mib_now);
      else out_q.payload <= '0;
      out_q.uci <= p2_uci_q;
      out_q.two_segments <= p2_uci_q && p2_two_q;
      out_q.pay_core <= p2_uci_q ? p2_pay_core_q : '0;
      out_q.pay_streams <= p2_uci_q ? p2_streams_q : '0;
      out_q.pay_write    <= p2_uci_q && (p2_result == RES_UCI_FOUND) &&
          (p2_cand_q.a > UCI_A_W'(A_MAX));
    end else if (out_decoded_q && (cancel.abort_evt[out_q.carrier] ||
                                   cancel.expire_evt[out_ctx_q][out_q.carrier])) begin
      out_decoded_q   <= 1'b0;
      out_q.code      <= cancel_code(cancel.abort_evt[out_q.carrier], 1'b1, 1'b1);
      out_q.rnti_idx  <= '0;
      out_q.metric    <= '0;
      out_q.payload   <= '0;
      out_q.pay_write <= 1'b0;
    end
  end

  // PBCH size on MIB_FOUND only
  always_comb begin
    rec.rec = out_q;
    if (out_q.code == RES_MIB_FOUND) rec.rec.a = UCI_A_W'(PBCH_A);
  end

  assign rec.valid    = out_valid_q;

  // ==========================================================================
  // Hand-off
  // ==========================================================================

  assign fire         = out_valid_q && rec.ready;
  assign fire_vec     = fire ? (entry_vec_t'(1) << out_idx_q) : '0;
  assign free.valid   = fire;
  assign free.idx     = out_idx_q;
  assign free.carrier = out_q.carrier;

  // Member clear of rem_now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fired_q <= 1'b0;
    end else begin
      fired_q <= fire && !accept;
    end
  end

  always_ff @(posedge clk) begin
    fired_idx_q <= out_idx_q;
  end

  logic early_q;
  logic gate_q;
  logic dci_q;
  logic errcode_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_q   <= 1'b0;
      gate_q    <= 1'b0;
      dci_q     <= 1'b0;
      errcode_q <= 1'b0;
    end else begin
      early_q   <= accept && (core.res_status[accept_core] == DEC_EARLY);
      gate_q    <= accept && (core.res_status[accept_core] == DEC_GATE);
      dci_q     <= fire && (out_q.code == RES_DCI_FOUND);
      errcode_q <= fire && (out_q.code >= RES_DEADLINE) && (out_q.code <= RES_UNSUPPORTED);
    end
  end

  assign event_out.early = early_q;
  assign event_out.gate = gate_q;
  assign event_out.dci = dci_q;
  assign event_out.errcode = errcode_q;

  assign stat.retire_busy = act_q || p1_valid_q || p2_valid_q || out_valid_q ||
      (core.res_valid != '0) || (res_ready_q != '0) || absorb_q;

endmodule
