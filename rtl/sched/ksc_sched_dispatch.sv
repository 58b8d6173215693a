// ----------------------------------------------------------------------------
// ksc_sched_dispatch.sv : group dispatch to the front end and cores
// ----------------------------------------------------------------------------

module ksc_sched_dispatch
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
#(
    parameter int NUM_CORES = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       enable,
          ksc_job_if.sched            job,
          ksc_sched_disp_if.dispatch  disp,
          ksc_sched_core_if.dispatch  core,
          ksc_sched_stat_if.dispatch  stat,
          ksc_sched_event_if.dispatch event_out
);

  localparam int LANE_LOG = 4;

  // ==========================================================================
  // Core choice
  // ==========================================================================

  logic       [NUM_CORES-1:0]                  claimed_q;
  logic       [NUM_CORES-1:0][QUEUE_CNT_W-1:0] qcnt_q;
  entry_vec_t [NUM_CORES-1:0][QUEUE_DEPTH-1:0] qmem_q;

  logic       [NUM_CORES-1:0]                  avail;
  logic                                        avail_any;
  logic       [   CORE_W-1:0]                  choice;

  // Idle core first, then lowest index
  always_comb begin
    choice = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      avail[c] = !claimed_q[c] && (qcnt_q[c] < QUEUE_CNT_W'(QUEUE_DEPTH));
    end
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (avail[c]) choice = CORE_W'(c);
    end
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (avail[c] && !core.busy[c]) choice = CORE_W'(c);
    end
    avail_any = avail != '0;
  end

  // ==========================================================================
  // Segment 1 reservations
  // ==========================================================================

  logic       [NUM_CORES-1:0]                   pend_q;
  entry_idx_t [NUM_CORES-1:0]                   pend_group_q;
  logic       [NUM_CORES-1:0][       CTX_W-1:0] pend_ctx_q;
  logic       [NUM_CORES-1:0][   CARRIER_W-1:0] pend_carrier_q;
  logic       [NUM_CORES-1:0][     UCI_A_W-1:0] pend_a_q;
  logic       [NUM_CORES-1:0][    UCI_ER_W-1:0] pend_e_q;
  logic       [NUM_CORES-1:0][UCI_OFFSET_W-1:0] pend_base_q;
  logic       [NUM_CORES-1:0][      LIST_W-1:0] pend_list_q;
  logic       [NUM_CORES-1:0]                   pend_free;
  logic       [NUM_CORES-1:0]                   pend_go;
  logic       [NUM_CORES-1:0]                   pend_live;
  logic                                         seg1_go;
  logic       [   CORE_W-1:0]                   seg1_core;

  // Segment 0's claim keeps its core from the table until it starts. Segment 1 then loads in
  // the first cycle the buffer is free, and no group is taken in that cycle (DR-16). The take
  // ignores a cancel of the reservation to keep the cancel mux off the commit path.
  always_comb begin
    seg1_core = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      pend_live[c] = pend_q[c] && !disp.cancel[pend_group_q[c]];
      pend_free[c] = pend_q[c] && avail[c];
      pend_go[c]   = pend_live[c] && avail[c];
    end
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (pend_go[c]) seg1_core = CORE_W'(c);
    end
    seg1_go = pend_go != '0;
  end

  // ==========================================================================
  // Take and job load
  // ==========================================================================

  logic                      busy_q;
  logic       [  CORE_W-1:0] sel_core_q;
  logic                      job_valid_q;
  logic                      job_move;
  logic                      load;
  entry_idx_t                job_group_q;
  logic       [  CORE_W-1:0] job_core_q;
  group_key_t                job_key_q;
  logic       [NUM_RNTI-1:0] job_mask_q;
  logic                      seg1_load;
  logic                      grp_two;

  assign disp.take = enable && disp.pick_valid && !busy_q && !job_valid_q && avail_any &&
      (pend_free == '0);
  assign job_move = job_valid_q && job.rr_ready && job.cb_ready;
  assign load = busy_q && disp.grp_valid;
  assign seg1_load = seg1_go && !busy_q && !job_valid_q;
  assign grp_two = disp.grp_cand.uci && disp.grp_cand.two_segments;

  assign disp.seg1_load = seg1_load;
  assign disp.seg1_group = pend_group_q[seg1_core];

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      sel_core_q  <= '0;
      job_valid_q <= 1'b0;
    end else begin
      busy_q <= disp.take;
      if (disp.take) sel_core_q <= choice;
      if (load || seg1_load) job_valid_q <= 1'b1;
      else if (job_move) job_valid_q <= 1'b0;
    end
  end

  // A cancel clears a reservation, so that segment is never dispatched
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (load && grp_two && (sel_core_q == CORE_W'(c))) pend_q[c] <= 1'b1;
        else if ((seg1_load && (seg1_core == CORE_W'(c))) || !pend_live[c]) pend_q[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_group_q   <= '0;
      pend_ctx_q     <= '0;
      pend_carrier_q <= '0;
      pend_a_q       <= '0;
      pend_e_q       <= '0;
      pend_base_q    <= '0;
      pend_list_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (load && grp_two && (sel_core_q == CORE_W'(c))) begin
          pend_group_q[c]   <= disp.grp_leader;
          pend_ctx_q[c]     <= disp.grp_cand.ctx;
          pend_carrier_q[c] <= disp.grp_cand.carrier;
          pend_a_q[c]       <= uci_seg_a(disp.grp_cand.uci_a, 1'b1);
          pend_e_q[c]       <= UCI_ER_W'(uci_seg_e(disp.grp_cand.uci_e, 1'b1));
          pend_base_q[c]    <= UCI_OFFSET_W'(disp.grp_cand.uci_row) << LANE_LOG;
          pend_list_q[c]    <= disp.grp_cand.list;
        end
      end
    end
  end

  // Job fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_group_q <= '0;
      job_core_q  <= '0;
      job_key_q   <= '0;
      job_mask_q  <= '0;
    end else if (load) begin
      job_group_q <= disp.grp_leader;
      job_core_q  <= sel_core_q;
      job_key_q   <= cand_key(disp.grp_cand);
      job_mask_q  <= disp.grp_cand.rnti_mask;
    end else if (seg1_load) begin
      job_group_q <= pend_group_q[seg1_core];
      job_core_q <= seg1_core;
      job_key_q <= '{
          ctx: pend_ctx_q[seg1_core],
          carrier: pend_carrier_q[seg1_core],
          uci: 1'b1,
          list: pend_list_q[seg1_core],
          default: '0
      };
      job_mask_q <= '0;
    end
  end

  // UCI fields of the job
  logic                    job_seg_q;
  logic [     UCI_A_W-1:0] job_uci_a_q;
  logic [    UCI_ER_W-1:0] job_uci_e_q;
  logic [UCI_OFFSET_W-1:0] job_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_seg_q    <= 1'b0;
      job_uci_a_q  <= '0;
      job_uci_e_q  <= '0;
      job_offset_q <= '0;
    end else if (load) begin
      job_seg_q    <= 1'b0;
      job_uci_a_q  <= uci_seg_a(disp.grp_cand.uci_a, disp.grp_cand.two_segments);
      job_uci_e_q  <= UCI_ER_W'(uci_seg_e(disp.grp_cand.uci_e, disp.grp_cand.two_segments));
      job_offset_q <= UCI_OFFSET_W'(disp.grp_cand.uci_row) << LANE_LOG;
    end else if (seg1_load) begin
      job_seg_q    <= 1'b1;
      job_uci_a_q  <= pend_a_q[seg1_core];
      job_uci_e_q  <= pend_e_q[seg1_core];
      job_offset_q <= pend_base_q[seg1_core] + UCI_OFFSET_W'(pend_e_q[seg1_core]);
    end
  end

  // Job port
  assign job.valid      = job_valid_q;
  assign job.group      = job_group_q;
  assign job.core       = job_core_q;
  assign job.dtype      = job_key_q.uci ? DESC_UCI : (job_key_q.pbch ? DESC_PBCH : DESC_DCI);
  assign job.ctx        = job_key_q.ctx;
  assign job.carrier    = job_key_q.carrier;
  assign job.cce        = job_key_q.cce;
  assign job.al_log     = job_key_q.al_log;
  assign job.a          = job_key_q.a;
  assign job.rnti_mask  = job_mask_q;
  assign job.list16     = job_key_q.list == LIST_16;
  assign job.cancel     = disp.cancel;
  assign job.uci        = job_key_q.uci;
  assign job.uci_seg    = job_seg_q;
  assign job.uci_a      = job_uci_a_q;
  assign job.uci_e      = job_uci_e_q;
  assign job.uci_offset = job_offset_q;

  // ==========================================================================
  // Next-buffer claims and dispatched groups per core
  // ==========================================================================

  // A drop removes the claimed group at the queue tail and a pop the started group at the head,
  // so both can act in one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claimed_q <= '0;
      qcnt_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        logic push;
        push = (load && (sel_core_q == CORE_W'(c))) || (seg1_load && (seg1_core == CORE_W'(c)));
        if (push) claimed_q[c] <= 1'b1;
        else if (core.start[c] || core.drop[c]) claimed_q[c] <= 1'b0;
        qcnt_q[c] <= qcnt_q[c] + QUEUE_CNT_W'(push) - QUEUE_CNT_W'(core.pop[c]) -
            QUEUE_CNT_W'(core.drop[c]);
      end
    end
  end

  // Members of dropped groups
  always_comb begin
    disp.drop = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (core.drop[c] && (qcnt_q[c] == QUEUE_CNT_W'(k + 1))) disp.drop |= qmem_q[c][k];
      end
    end
  end

  // Group queues
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic push;
      logic push_seg1;
      logic [QUEUE_CNT_W-1:0] slot;
      push = load && (sel_core_q == CORE_W'(c));
      push_seg1 = seg1_load && (seg1_core == CORE_W'(c));
      slot = qcnt_q[c] - QUEUE_CNT_W'(core.pop[c]);
      if (core.pop[c]) begin
        for (int k = 0; k < QUEUE_DEPTH - 1; k++) begin
          qmem_q[c][k] <= qmem_q[c][k+1];
        end
      end
      if (push) begin
        qmem_q[c][slot] <= disp.grp_members;
      end else if (push_seg1) begin
        qmem_q[c][slot] <= entry_vec_t'(1) << pend_group_q[c];
      end
    end
  end

  // Partial flags per queue slot
  logic [NUM_CORES-1:0][QUEUE_DEPTH-1:0] qpart_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qpart_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        logic [QUEUE_CNT_W-1:0] slot;
        slot = qcnt_q[c] - QUEUE_CNT_W'(core.pop[c]);
        if (core.pop[c]) begin
          for (int k = 0; k < QUEUE_DEPTH - 1; k++) begin
            qpart_q[c][k] <= qpart_q[c][k+1];
          end
          qpart_q[c][QUEUE_DEPTH-1] <= 1'b0;
        end
        if (load && (sel_core_q == CORE_W'(c))) qpart_q[c][slot] <= grp_two;
        else if (seg1_load && (seg1_core == CORE_W'(c))) qpart_q[c][slot] <= 1'b0;
      end
    end
  end

  // Queue heads
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core.head_valid[c]   = qcnt_q[c] != '0;
      core.head_members[c] = qmem_q[c][0];
      core.head_partial[c] = qpart_q[c][0];
    end
  end

  // ==========================================================================
  // Decode counter
  // ==========================================================================

  localparam int DECODE_PEND_W = 2;

  logic [DECODE_PEND_W-1:0] decode_pend_q;
  logic                     decode_q;
  logic [DECODE_PEND_W-1:0] decode_total;

  // Starts and drops, one pulse each
  always_comb begin
    decode_total = decode_pend_q;
    for (int c = 0; c < NUM_CORES; c++) begin
      decode_total = decode_total + DECODE_PEND_W'(core.start[c] || core.drop[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_pend_q <= '0;
      decode_q      <= 1'b0;
    end else begin
      decode_q      <= decode_total != '0;
      decode_pend_q <= decode_total - DECODE_PEND_W'(decode_total != '0);
    end
  end

  assign event_out.decode = decode_q;

  // Busy summary
  assign stat.dispatch_busy = busy_q || job_valid_q || (claimed_q != '0) || (core.busy != '0) ||
      (qcnt_q != '0) || (pend_q != '0);

endmodule
