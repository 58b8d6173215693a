// ----------------------------------------------------------------------------
// ksc_sched_check.sv : descriptor checks ahead of the candidate table
// ----------------------------------------------------------------------------

module ksc_sched_check
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
  import ksc_pbch_pkg::LMAX_64;
#(
    parameter bit PBCH_EN = 1
) (
    input logic                    clk,
    input logic                    rst_n,
          ksc_ctx_if.sched         ctx,
          ksc_fill_if.sched        fill,
          ksc_sched_beat_if.check  beat,
          ksc_sched_cancel_if.user cancel,
          ksc_sched_ins_if.check   ins,
          ksc_sched_stat_if.check  stat,
          ksc_sched_event_if.check event_out
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int ROWS27_W = END_CCE_W + 5;
  localparam int DCI_E_W = E_W + 1;
  localparam int UCI_NEED_W = UCI_A_W + 1;
  localparam int UCI_END_W = UCI_E_W + 2;
  localparam int LANE_LOG = 4;

  // ==========================================================================
  // Checks 1 to 5
  // ==========================================================================

  desc_t                    d;
  logic                     below_snap;
  logic    [RING_IDX_W-1:0] snap_dist;
  logic                     bad_fields;
  logic                     is_pbch;
  logic                     is_uci;
  logic                     pbch_accept;
  logic    [  AL_LOG_W-1:0] al_log;
  logic    [   NUM_CTX-1:0] slot_match;
  logic    [     CTX_W-1:0] match_ctx;
  logic    [   DCI_E_W-1:0] dci_e;
  logic    [ END_CCE_W-1:0] end_cce;
  result_e                  code1;

  assign d = desc_unpack(beat.data);
  assign is_pbch = d.dtype == DESC_PBCH;
  assign is_uci = d.dtype == DESC_UCI;
  assign pbch_accept = PBCH_EN && is_pbch;
  assign al_log = is_pbch ? PBCH_AL_LOG : d.al_log;
  assign snap_dist = beat.abort_snap[beat.ring] - beat.idx;
  assign below_snap = beat.abort_pending[beat.ring] && (snap_dist != '0) &&
      (snap_dist <= ABORT_SPAN);
  assign dci_e = DCI_E_W'(CCE_LLRS) << d.al_log;

  // UCI sizes, both segment counts formed in parallel
  logic                  uci_two;
  logic [UCI_NEED_W-1:0] uci_need_one;
  logic [UCI_NEED_W-1:0] uci_need_two;
  logic [   UCI_E_W-1:0] uci_e_two;
  logic                  uci_bad_one;
  logic                  uci_bad_two;
  logic                  uci_bad;

  assign uci_two = uci_split(d.uci_a, d.uci_e);
  assign uci_e_two = uci_seg_e(d.uci_e, 1'b1);
  assign uci_need_one = UCI_NEED_W'(d.uci_a) +
      ((d.uci_a <= UCI_A_W'(UCI_A_PC_MAX)) ? UCI_NEED_W'(UCI_L_SHORT) : UCI_NEED_W'(UCI_L_LONG));
  assign uci_need_two = UCI_NEED_W'(uci_seg_a(d.uci_a, 1'b1)) + UCI_NEED_W'(UCI_L_LONG);
  assign uci_bad_one = (d.uci_e > UCI_E_W'(UCI_ER_MAX)) || (UCI_E_W'(uci_need_one) > d.uci_e);
  assign uci_bad_two = (uci_e_two > UCI_E_W'(UCI_ER_MAX)) || (UCI_E_W'(uci_need_two) > uci_e_two);
  assign uci_bad = (d.uci_a < UCI_A_W'(UCI_A_MIN)) || (d.uci_a > UCI_A_W'(UCI_A_MAX)) ||
      (uci_two ? uci_bad_two : uci_bad_one);

  always_comb begin
    bad_fields = (d.dtype != DESC_DCI) && (d.dtype != DESC_PBCH) && !is_uci;
    if (d.carrier != beat.ring) bad_fields = 1'b1;
    if (d.list > LIST_16) bad_fields = 1'b1;
    if (is_uci) begin
      if (uci_bad) bad_fields = 1'b1;
    end else if (!is_pbch) begin
      if ((d.a < A_W'(A_MIN)) || (d.a > A_W'(A_MAX))) bad_fields = 1'b1;
      if (d.al_log > AL_LOG_W'(AL_LOG_MAX)) bad_fields = 1'b1;
      if (d.rnti_mask == '0) bad_fields = 1'b1;
      if ((DCI_E_W'(d.a) + DCI_E_W'(CRC_W)) > dci_e) bad_fields = 1'b1;
    end else begin
      if (d.lmax > LMAX_64) bad_fields = 1'b1;
    end
  end

  always_comb begin
    slot_match = '0;
    match_ctx  = '0;
    for (int x = NUM_CTX - 1; x >= 0; x--) begin
      if (cancel.ctx_live[x] && (ctx.cfg[x].slot == d.slot)) begin
        slot_match[x] = 1'b1;
        match_ctx     = CTX_W'(x);
      end
    end
  end

  always_comb begin
    if (beat.err) code1 = RES_BUS_ERROR;
    else if (below_snap) code1 = RES_ABORTED;
    else if (bad_fields) code1 = RES_BAD_DESCRIPTOR;
    else if (is_pbch && !PBCH_EN) code1 = RES_UNSUPPORTED;
    else if (slot_match == '0) code1 = RES_STALE_SLOT;
    else code1 = RES_NONE;
  end

  assign end_cce = END_CCE_W'(d.cce) + (END_CCE_W'(1) << al_log);

  // ==========================================================================
  // Stage register
  // ==========================================================================

  logic                                       b1_valid_q;
  cand_t                                      b1_cand_q;
  result_e                                    b1_code_q;
  logic                                       b1_has_ctx_q;
  logic                                       b1_mark_q;
  logic    [    END_CCE_W-1:0]                b1_end_q;
  logic    [     ROWS27_W-1:0]                b1_rows27_q;
  logic                                       b1_uci_q;
  logic    [    UCI_END_W-1:0]                b1_uci_end_q;
  logic    [REGION_ROWS_W-1:0]                b1_uci_rows_q;
  logic    [      NUM_CTX-1:0][UCI_END_W-1:0] b1_region_llrs_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= beat.valid;
    end
  end

  // Last row, ceil(27 x end / 4)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b1_cand_q    <= '0;
      b1_code_q    <= RES_NONE;
      b1_has_ctx_q <= 1'b0;
      b1_mark_q    <= 1'b0;
      b1_end_q     <= '0;
      b1_rows27_q  <= '0;
    end else if (beat.valid) begin
      b1_cand_q.cand_id <= beat.err ? '0 : d.cand_id;
      b1_cand_q.ring_idx <= beat.idx;
      b1_cand_q.slot <= beat.err ? '0 : d.slot;
      b1_cand_q.carrier <= beat.ring;
      b1_cand_q.ctx <= match_ctx;
      b1_cand_q.pbch <= pbch_accept;
      b1_cand_q.a <= (beat.err || is_uci) ? '0 : d.a;
      b1_cand_q.al_log <= al_log;
      b1_cand_q.cce <= is_uci ? '0 : d.cce;
      if (is_uci) b1_cand_q.rnti_mask <= '0;
      else b1_cand_q.rnti_mask <= pbch_accept ? PBCH_RNTI_MASK : d.rnti_mask;
      b1_cand_q.cell_id <= d.cell_id;
      b1_cand_q.lmax <= d.lmax;
      b1_cand_q.list <= beat.err ? '0 : d.list;
      b1_cand_q.uci <= !beat.err && is_uci;
      b1_cand_q.two_segments <= uci_two;
      b1_cand_q.uci_a <= beat.err ? '0 : d.uci_a;
      b1_cand_q.uci_row <= d.uci_row;
      b1_cand_q.uci_e <= d.uci_e;
      b1_code_q <= code1;
      b1_has_ctx_q <= code1 == RES_NONE;
      b1_mark_q <= below_snap;
      b1_end_q <= end_cce;
      b1_rows27_q <= (ROWS27_W'(end_cce) << 5) - (ROWS27_W'(end_cce) << 2) - ROWS27_W'(end_cce);
      b1_uci_q <= is_uci;
      b1_uci_end_q <= (UCI_END_W'(d.uci_row) << LANE_LOG) + UCI_END_W'(d.uci_e);
      b1_uci_rows_q <= REGION_ROWS_W'(d.uci_row) + REGION_ROWS_W'(d.uci_e >> LANE_LOG) +
          REGION_ROWS_W'(d.uci_e[LANE_LOG-1:0] != '0);
      for (int x = 0; x < NUM_CTX; x++) begin
        b1_region_llrs_q[x] <= UCI_END_W'(ctx.cfg[x].region_size[beat.ring]) * UCI_END_W'(CCE_LLRS);
      end
    end
  end

  // ==========================================================================
  // Checks 6 to 8
  // ==========================================================================

  logic    [    CCE_CNT_W-1:0] region_size;
  logic    [REGION_ROWS_W-1:0] need_rows;
  logic                        covered;
  logic                        truncated;
  logic                        expired;
  result_e                     code2;

  assign region_size = ctx.cfg[b1_cand_q.ctx].region_size[b1_cand_q.carrier];
  assign need_rows = b1_uci_q ? b1_uci_rows_q : REGION_ROWS_W'((b1_rows27_q + ROWS27_W'(3)) >> 2);
  assign covered = region_covers(
      fill.rows[b1_cand_q.ctx][b1_cand_q.carrier],
      fill.complete[b1_cand_q.ctx][b1_cand_q.carrier],
      need_rows
  );
  assign truncated = fill.truncated[b1_cand_q.ctx][b1_cand_q.carrier];
  assign expired = cancel.expired[b1_cand_q.ctx][b1_cand_q.carrier];

  always_comb begin
    if (b1_code_q != RES_NONE) code2 = b1_code_q;
    else if (b1_uci_q && (b1_uci_end_q > b1_region_llrs_q[b1_cand_q.ctx]))
      code2 = RES_BAD_DESCRIPTOR;
    else if (!b1_uci_q && (b1_end_q > END_CCE_W'(region_size))) code2 = RES_BAD_DESCRIPTOR;
    else if (expired) code2 = covered ? RES_DEADLINE : RES_UNDERRUN;
    else if (truncated && !covered) code2 = RES_TRUNCATED;
    else code2 = RES_NONE;
  end

  assign ins.valid     = b1_valid_q;
  assign ins.cand      = b1_cand_q;
  assign ins.code      = code2;
  assign ins.has_ctx   = b1_has_ctx_q;
  assign ins.need_rows = need_rows;
  assign ins.covered   = covered;
  assign ins.mark      = b1_mark_q;

  // ==========================================================================
  // Occupancy and events
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      stat.check_ring_busy[c] = b1_valid_q && (b1_cand_q.carrier == CARRIER_W'(c));
    end
    for (int x = 0; x < NUM_CTX; x++) begin
      stat.check_ctx_busy[x] = (beat.valid && slot_match[x]) ||
          (b1_valid_q && b1_has_ctx_q && (b1_cand_q.ctx == CTX_W'(x)));
    end
  end

  assign stat.check_busy = b1_valid_q;

  logic desc_q;
  logic desc_bus_q;
  logic desc_invalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_q         <= 1'b0;
      desc_bus_q     <= 1'b0;
      desc_invalid_q <= 1'b0;
    end else begin
      desc_q <= beat.valid;
      desc_bus_q <= beat.valid && beat.err;
      desc_invalid_q <= b1_valid_q && ((code2 == RES_BAD_DESCRIPTOR) ||
          (code2 == RES_STALE_SLOT) || (code2 == RES_UNSUPPORTED));
    end
  end

  assign event_out.desc         = desc_q;
  assign event_out.desc_bus     = desc_bus_q;
  assign event_out.desc_invalid = desc_invalid_q;

endmodule
