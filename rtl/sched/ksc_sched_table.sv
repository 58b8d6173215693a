// ----------------------------------------------------------------------------
// ksc_sched_table.sv : 64-entry candidate table, groups and entry states
// ----------------------------------------------------------------------------

module ksc_sched_table
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          ksc_fill_if.sched        fill,
          ksc_sched_ins_if.store   ins,
          ksc_sched_cancel_if.user cancel,
          ksc_sched_free_if.user   free,
          ksc_sched_disp_if.store  disp,
          ksc_sched_ret_if.store   ret,
          ksc_sched_stat_if.store  stat
);

  // ==========================================================================
  // Entries
  // ==========================================================================

  entry_state_e [TABLE_DEPTH-1:0]                    state_q;
  cand_t        [TABLE_DEPTH-1:0]                    cand_q;
  result_e      [TABLE_DEPTH-1:0]                    code_q;
  entry_idx_t   [TABLE_DEPTH-1:0]                    gid_q;
  logic         [TABLE_DEPTH-1:0][REGION_ROWS_W-1:0] need_q;
  entry_vec_t                                        cancel_q;
  entry_vec_t                                        mark_q;
  entry_vec_t                                        has_ctx_q;
  entry_vec_t                                        leader_q;
  entry_vec_t                                        decoded_q;
  entry_vec_t                                        covered_q;
  entry_vec_t                                        trunc_q;

  // UCI segments in flight
  entry_vec_t                                        seg0_out_q;
  entry_vec_t                                        seg1_wait_q;
  entry_vec_t                                        seg1_out_q;
  entry_vec_t                                        seg0_done_q;
  logic         [TABLE_DEPTH-1:0][       CORE_W-1:0] pay_core_q;
  entry_vec_t                                        uci_idle;

  entry_vec_t                                        is_free;
  entry_vec_t                                        is_wait;
  entry_vec_t                                        is_disp;
  entry_vec_t                                        is_done;
  entry_vec_t                                        is_ret;
  entry_vec_t                                        open_vec;
  entry_vec_t                                        hit_abort;
  entry_vec_t                                        hit_expire;

  // State decode and event hits
  always_comb begin
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      is_free[e]    = state_q[e] == ENT_FREE;
      is_wait[e]    = state_q[e] == ENT_WAIT;
      is_disp[e]    = state_q[e] == ENT_DISP;
      is_done[e]    = state_q[e] == ENT_DONE;
      is_ret[e]     = state_q[e] == ENT_RET;
      open_vec[e]   = is_wait[e] && leader_q[e];
      hit_abort[e]  = cancel.abort_evt[cand_q[e].carrier];
      hit_expire[e] = has_ctx_q[e] && cancel.expire_evt[cand_q[e].ctx][cand_q[e].carrier];
    end
  end

  // ==========================================================================
  // Allocation, one cycle ahead of the insert
  // ==========================================================================

  logic       i_valid_q;
  logic       alloc_ok_q;
  entry_vec_t alloc_vec_q;
  entry_idx_t alloc_idx_q;
  entry_vec_t alloc_next;

  assign alloc_next = lowest_set(is_free & ~(i_valid_q ? alloc_vec_q : '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ok_q  <= 1'b0;
      alloc_vec_q <= '0;
      alloc_idx_q <= '0;
    end else begin
      alloc_ok_q  <= alloc_next != '0;
      alloc_vec_q <= alloc_next;
      alloc_idx_q <= onehot_index(alloc_next);
    end
  end

  // ==========================================================================
  // Dedup compare before insert
  // ==========================================================================

  cand_t                          i_cand_q;
  result_e                        i_code_q;
  logic                           i_has_ctx_q;
  logic       [REGION_ROWS_W-1:0] i_need_q;
  logic                           i_covered_q;
  logic                           i_mark_q;
  entry_vec_t                     i_match_q;
  logic                           i_fwd_q;
  entry_idx_t                     i_fwd_gid_q;

  logic                           i_wait;
  entry_idx_t                     i_gid;
  entry_vec_t                     key_match;
  logic                           fwd_match;

  // The candidate one stage ahead is not in the table yet, so its group is forwarded. PBCH and
  // UCI candidates never join, and the key keeps others out of their groups.
  always_comb begin
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      key_match[e] = open_vec[e] && !ins.cand.pbch && !ins.cand.uci &&
          (cand_key(cand_q[e]) == cand_key(ins.cand));
    end
    fwd_match = i_valid_q && i_wait && !ins.cand.pbch && !ins.cand.uci &&
        (cand_key(i_cand_q) == cand_key(ins.cand));
  end

  // Insert stage valid
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i_valid_q <= 1'b0;
    end else begin
      i_valid_q <= ins.valid;
    end
  end

  // Insert stage fields
  always_ff @(posedge clk) begin
    if (ins.valid) begin
      i_cand_q    <= ins.cand;
      i_code_q    <= ins.code;
      i_has_ctx_q <= ins.has_ctx;
      i_need_q    <= ins.need_rows;
      i_covered_q <= ins.covered;
      i_mark_q    <= ins.mark;
      i_match_q   <= (ins.code == RES_NONE) ? key_match : '0;
      i_fwd_q     <= (ins.code == RES_NONE) && fwd_match;
      i_fwd_gid_q <= i_gid;
    end
  end

  // ==========================================================================
  // Insert
  // ==========================================================================

  logic                            i_hit_abort;
  logic                            i_hit_expire;
  logic                            i_cancel;
  result_e                         i_code;
  entry_vec_t                      i_target_vec;
  logic                            i_join;
  entry_vec_t                      commit_vec;

  // The insert also takes the previous cycle's events. A candidate held in the check stage's
  // register during that pulse would otherwise escape the cancel.
  logic         [NUM_CARRIERS-1:0] abort_evt_q;
  ctx_carrier_t                    expire_evt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_evt_q  <= '0;
      expire_evt_q <= '0;
    end else begin
      abort_evt_q  <= cancel.abort_evt;
      expire_evt_q <= cancel.expire_evt;
    end
  end

  // Older event decides the code
  logic i_old_abort;
  logic i_old_expire;
  logic i_first_abort;

  assign i_old_abort = abort_evt_q[i_cand_q.carrier];
  assign i_old_expire = i_has_ctx_q && expire_evt_q[i_cand_q.ctx][i_cand_q.carrier];
  assign i_first_abort = (i_old_abort || i_old_expire) ? i_old_abort :
      cancel.abort_evt[i_cand_q.carrier];

  // Cancel and code at insert
  assign i_hit_abort = cancel.abort_evt[i_cand_q.carrier] || i_old_abort;
  assign i_hit_expire = i_old_expire ||
      (i_has_ctx_q && cancel.expire_evt[i_cand_q.ctx][i_cand_q.carrier]);
  assign i_cancel = (i_code_q == RES_NONE) && (i_hit_abort || i_hit_expire);
  assign i_code = i_cancel ? cancel_code(i_first_abort, 1'b0, i_covered_q) : i_code_q;
  assign i_wait = (i_code_q == RES_NONE) && !i_cancel;
  assign i_target_vec = i_fwd_q ? (entry_vec_t'(1) << i_fwd_gid_q) : i_match_q;

  // A join in the commit cycle, or in the cycle a group is truncated, starts a new group
  assign i_join = i_wait && ((i_target_vec & open_vec & ~commit_vec & ~(trunc_q & ~covered_q)) !=
      '0);
  assign i_gid = i_join ? onehot_index(i_target_vec) : alloc_idx_q;

  // ==========================================================================
  // Dispatch pick and commit
  // ==========================================================================

  entry_vec_t ready_vec;
  entry_vec_t ready_pick;
  entry_vec_t dpick_q;
  logic       dpick_valid_q;
  logic       commit;
  entry_idx_t commit_leader;
  entry_vec_t commit_members;
  logic       grp_valid_q;
  entry_vec_t grp_lead_vec_q;
  entry_idx_t grp_leader_q;
  entry_vec_t grp_members_q;

  // Ready groups and commit
  assign ready_vec     = open_vec & covered_q;
  assign commit        = disp.take && ((dpick_q & ready_vec) != '0);
  assign commit_vec    = commit ? dpick_q : '0;
  assign commit_leader = onehot_index(dpick_q);

  // Members of the committed group
  always_comb begin
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      commit_members[e] = commit && is_wait[e] && (gid_q[e] == commit_leader);
    end
  end

  // Registered picks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dpick_q       <= '0;
      dpick_valid_q <= 1'b0;
      grp_valid_q   <= 1'b0;
    end else begin
      dpick_q       <= ready_pick;
      dpick_valid_q <= ready_vec != '0;
      grp_valid_q   <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grp_lead_vec_q <= '0;
      grp_leader_q   <= '0;
      grp_members_q  <= '0;
    end else if (commit) begin
      grp_lead_vec_q <= dpick_q;
      grp_leader_q   <= commit_leader;
      grp_members_q  <= commit_members;
    end
  end

  // Decode mask of the group
  always_comb begin
    disp.grp_cand = '0;
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (grp_lead_vec_q[e]) disp.grp_cand = cand_q[e];
    end
    disp.grp_cand.rnti_mask = '0;
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (grp_members_q[e]) disp.grp_cand.rnti_mask |= cand_q[e].rnti_mask;
    end
  end

  // Dispatch port
  assign disp.pick_valid  = dpick_valid_q;
  assign disp.grp_valid   = grp_valid_q;
  assign disp.grp_leader  = grp_leader_q;
  assign disp.grp_members = grp_members_q;
  assign disp.cancel      = cancel_q;

  // ==========================================================================
  // Retire pick
  // ==========================================================================

  entry_vec_t                                retirable;
  entry_vec_t                                retire_pick;
  entry_vec_t                                rpick_q;
  logic                                      rpick_valid_q;
  entry_vec_t                                rpick_now;

  // The writer pairs a core's payload streams with that core's records in hand-off order, so
  // records that owe streams leave in the order of their streams. A UCI whose segment 0 was
  // decoded takes a stream tag at its absorb, numbered per core, and leaves only on its turn. An
  // untagged UCI of the active result waits while its core owes a tagged record, because every
  // tagged stream of that core came earlier.
  stream_tag_t [TABLE_DEPTH-1:0]             tag_q;
  stream_tag_t [  MAX_CORES-1:0]             tag_next_q;
  stream_tag_t [  MAX_CORES-1:0]             tag_turn_q;
  stream_tag_t [  MAX_CORES-1:0]             tag_next_new;
  stream_tag_t [  MAX_CORES-1:0]             turn_plus;
  logic        [  MAX_CORES-1:0]             tagged_grant;
  logic        [  MAX_CORES-1:0]             tagged_pick;
  logic        [  MAX_CORES-1:0]             moved_q;
  entry_vec_t                                turn_hold_q;
  entry_vec_t                                turn_step_q;
  logic        [TABLE_DEPTH-1:0][CORE_W-1:0] turn_core_q;
  entry_vec_t                                turn;
  entry_vec_t                                order_ok;
  logic                                      core_owes;

  // Turn of each entry
  always_comb begin
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      turn[e] = moved_q[turn_core_q[e]] ? turn_step_q[e] : turn_hold_q[e];
    end
  end

  always_comb begin
    core_owes = 1'b0;
    for (int c = 0; c < MAX_CORES; c++) begin
      if (ret.members_core == CORE_W'(c)) core_owes = tag_next_q[c] != tag_turn_q[c];
    end
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (seg0_done_q[e]) order_ok[e] = turn[e];
      else order_ok[e] = !(cand_q[e].uci && is_disp[e] && core_owes);
    end
  end

  // Retirable entries
  assign retirable = (is_done | (is_disp & ret.members)) & order_ok;
  assign rpick_now = ret.advance ? retire_pick : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rpick_q       <= '0;
      rpick_valid_q <= 1'b0;
    end else if (ret.advance) begin
      rpick_q       <= retire_pick;
      rpick_valid_q <= retirable != '0;
    end
  end

  // Stream tags
  always_comb begin
    tagged_grant = '0;
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (retire_pick[e] && seg0_done_q[e]) tagged_grant[pay_core_q[e]] = 1'b1;
    end
    for (int c = 0; c < MAX_CORES; c++) begin
      tagged_pick[c]  = ret.advance && tagged_grant[c];
      turn_plus[c]    = tag_turn_q[c] + 1'b1;
      tag_next_new[c] = tag_next_q[c];
      if (ret.absorb && ret.absorb_done && (ret.absorb_core == CORE_W'(c))) begin
        tag_next_new[c] = tag_next_q[c] + 1'b1;
      end
    end
  end

  // Each entry compares its tag with its core's turn and with the next turn every cycle. A tagged
  // pick sets only moved_q, which selects the second compare a cycle later, to keep the retire
  // pick off the 64 entry registers. turn_core_q holds the core that the compares were made with.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_next_q  <= '0;
      tag_turn_q  <= '0;
      moved_q     <= '0;
      turn_hold_q <= '0;
      turn_step_q <= '0;
      turn_core_q <= '0;
    end else begin
      for (int c = 0; c < MAX_CORES; c++) begin
        tag_next_q[c]  <= tag_next_new[c];
        moved_q[c]     <= tagged_pick[c];
        if (tagged_pick[c]) tag_turn_q[c] <= turn_plus[c];
      end
      for (int e = 0; e < TABLE_DEPTH; e++) begin
        turn_hold_q[e] <= tag_q[e] == tag_turn_q[pay_core_q[e]];
        turn_step_q[e] <= tag_q[e] == turn_plus[pay_core_q[e]];
        turn_core_q[e] <= pay_core_q[e];
      end
    end
  end

  // A tag is written with seg0_done_q and read a cycle later, before the entry can be retirable
  always_ff @(posedge clk) begin
    if (ret.absorb && ret.absorb_done) tag_q[ret.absorb_idx] <= tag_next_q[ret.absorb_core];
  end

  // AND-OR pick, rpick_q one-hot or zero
  always_comb begin
    logic [$bits(result_e)-1:0] code;
    code              = '0;
    ret.sel_base      = '0;
    ret.sel_mask      = '0;
    ret.sel_cancel    = 1'b0;
    ret.sel_decoded   = 1'b0;
    ret.sel_pbch      = 1'b0;
    ret.sel_cell_id   = '0;
    ret.sel_lmax      = '0;
    ret.sel_uci       = 1'b0;
    ret.sel_two       = 1'b0;
    ret.sel_seg0_done = 1'b0;
    ret.sel_pay_core  = '0;
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      rec_base_t base;
      base = '{
          cand_id: cand_q[e].cand_id,
          ring_idx: cand_q[e].ring_idx,
          slot: cand_q[e].slot,
          carrier: cand_q[e].carrier,
          ctx: cand_q[e].ctx,
          a: cand_q[e].uci ? cand_q[e].uci_a : UCI_A_W'(cand_q[e].a),
          list: cand_q[e].list
      };
      ret.sel_uci = ret.sel_uci || (rpick_q[e] && cand_q[e].uci);
      ret.sel_two = ret.sel_two || (rpick_q[e] && cand_q[e].two_segments);
      ret.sel_seg0_done = ret.sel_seg0_done || (rpick_q[e] && seg0_done_q[e]);
      ret.sel_pay_core = ret.sel_pay_core | (rpick_q[e] ? pay_core_q[e] : '0);
      ret.sel_base = ret.sel_base | (rpick_q[e] ? base : '0);
      ret.sel_mask = ret.sel_mask | (rpick_q[e] ? cand_q[e].rnti_mask : '0);
      code = code | (rpick_q[e] ? code_q[e] : '0);
      ret.sel_cancel = ret.sel_cancel || (rpick_q[e] && cancel_q[e]);
      ret.sel_decoded = ret.sel_decoded || (rpick_q[e] && decoded_q[e]);
      ret.sel_pbch = ret.sel_pbch || (rpick_q[e] && cand_q[e].pbch);
      ret.sel_cell_id = ret.sel_cell_id | (rpick_q[e] ? cand_q[e].cell_id : '0);
      ret.sel_lmax = ret.sel_lmax | (rpick_q[e] ? cand_q[e].lmax : '0);
    end
    ret.sel_code = result_e'(code);
  end

  // Current events per entry ahead of the pick, to keep the context and carrier select off the
  // wide mux
  always_comb begin
    ret.sel_hit   = 1'b0;
    ret.sel_abort = 1'b0;
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      ret.sel_hit |= rpick_q[e] && decoded_q[e] && !cancel_q[e] && (hit_abort[e] || hit_expire[e]);
      ret.sel_abort |= rpick_q[e] && hit_abort[e];
    end
  end

  // Retire port
  assign ret.sel_valid = rpick_valid_q;
  assign ret.sel_idx   = onehot_index(rpick_q);

  // ==========================================================================
  // Arrival order
  // ==========================================================================

  logic i_alloc;

  assign i_alloc = i_valid_q && alloc_ok_q;

  ksc_sched_age u_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .alloc    (i_alloc),
      .alloc_idx(alloc_idx_q),
      .req_a    (ready_vec),
      .grant_a  (ready_pick),
      .req_b    (retirable),
      .grant_b  (retire_pick)
  );

  // ==========================================================================
  // UCI segments
  // ==========================================================================

  entry_vec_t seg1_loaded;
  entry_vec_t absorbed;
  entry_vec_t freed;

  assign freed = free.valid ? (entry_vec_t'(1) << free.idx) : '0;
  assign seg1_loaded = disp.seg1_load ? (entry_vec_t'(1) << disp.seg1_group) : '0;
  assign absorbed    = ret.absorb ? (entry_vec_t'(1) << ret.absorb_idx) : '0;

  // A drop takes segment 1 once it is loaded, because segment 0 started before that
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg0_out_q  <= '0;
      seg1_wait_q <= '0;
      seg1_out_q  <= '0;
      seg0_done_q <= '0;
      pay_core_q  <= '0;
    end else begin
      for (int e = 0; e < TABLE_DEPTH; e++) begin
        if ((i_alloc && alloc_vec_q[e]) || freed[e]) begin
          seg0_out_q[e]  <= 1'b0;
          seg1_wait_q[e] <= 1'b0;
          seg1_out_q[e]  <= 1'b0;
          seg0_done_q[e] <= 1'b0;
        end else if (commit_members[e] && cand_q[e].uci) begin
          seg0_out_q[e]  <= 1'b1;
          seg1_wait_q[e] <= cand_q[e].two_segments;
        end else begin
          if (absorbed[e] || (disp.drop[e] && !seg1_out_q[e])) seg0_out_q[e] <= 1'b0;
          if (seg1_loaded[e] || cancel_q[e]) seg1_wait_q[e] <= 1'b0;
          if (seg1_loaded[e]) seg1_out_q[e] <= 1'b1;
          else if (disp.drop[e]) seg1_out_q[e] <= 1'b0;
          if (absorbed[e]) begin
            seg0_done_q[e] <= ret.absorb_done;
            pay_core_q[e]  <= ret.absorb_core;
          end
        end
      end
    end
  end

  assign uci_idle = ~seg0_out_q & ~seg1_wait_q & ~seg1_out_q;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= {TABLE_DEPTH{ENT_FREE}};
      cancel_q  <= '0;
      mark_q    <= '0;
      leader_q  <= '0;
      decoded_q <= '0;
      has_ctx_q <= '0;
    end else begin
      for (int e = 0; e < TABLE_DEPTH; e++) begin
        logic hit;
        hit = hit_abort[e] || hit_expire[e];
        if (i_alloc && alloc_vec_q[e]) begin
          state_q[e]   <= i_wait ? ENT_WAIT : ENT_DONE;
          cancel_q[e]  <= i_cancel;
          mark_q[e]    <= i_mark_q || i_hit_abort;
          leader_q[e]  <= i_wait && !i_join;
          decoded_q[e] <= 1'b0;
          has_ctx_q[e] <= i_has_ctx_q;
        end else if (freed[e]) begin
          state_q[e]   <= ENT_FREE;
          cancel_q[e]  <= 1'b0;
          mark_q[e]    <= 1'b0;
          leader_q[e]  <= 1'b0;
          decoded_q[e] <= 1'b0;
          has_ctx_q[e] <= 1'b0;
        end else if (!is_free[e]) begin
          if (hit_abort[e]) mark_q[e] <= 1'b1;
          unique case (state_q[e])
            ENT_WAIT: begin
              if (commit_members[e]) begin
                state_q[e]   <= ENT_DISP;
                decoded_q[e] <= 1'b1;
                if (hit) cancel_q[e] <= 1'b1;
              end else if (hit) begin
                state_q[e]  <= ENT_DONE;
                cancel_q[e] <= 1'b1;
              end else if (trunc_q[e] && !covered_q[e]) begin
                state_q[e] <= ENT_DONE;
              end
            end
            ENT_DISP: begin
              if (hit) cancel_q[e] <= 1'b1;
              // Dropped group to DONE. A UCI goes there once no segment is left in flight
              // or to dispatch, which only a cancel brings about without a final result.
              if (cand_q[e].uci) begin
                if (uci_idle[e]) begin
                  state_q[e]   <= ENT_DONE;
                  decoded_q[e] <= 1'b0;
                end else if (rpick_now[e]) begin
                  state_q[e] <= ENT_RET;
                end
              end else if (disp.drop[e]) begin
                state_q[e]   <= ENT_DONE;
                decoded_q[e] <= 1'b0;
              end else if (rpick_now[e]) begin
                state_q[e] <= ENT_RET;
              end
            end
            ENT_DONE: begin
              if (rpick_now[e]) state_q[e] <= ENT_RET;
            end
            default: begin
              if (hit && decoded_q[e]) cancel_q[e] <= 1'b1;
            end
          endcase
        end
      end
    end
  end

  // Codes and candidate fields
  always_ff @(posedge clk) begin
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (i_alloc && alloc_vec_q[e]) begin
        cand_q[e] <= i_cand_q;
        code_q[e] <= i_code;
        gid_q[e]  <= i_gid;
        need_q[e] <= i_need_q;
      end else if (!cancel_q[e]) begin
        if (is_wait[e] && !commit_members[e] && (hit_abort[e] || hit_expire[e])) begin
          code_q[e] <= cancel_code(hit_abort[e], 1'b0, covered_q[e]);
        end else if ((is_wait[e] || is_disp[e] || (is_ret[e] && decoded_q[e])) &&
                     (hit_abort[e] || hit_expire[e])) begin
          code_q[e] <= cancel_code(hit_abort[e], 1'b1, 1'b1);
        end else if (is_wait[e] && trunc_q[e] && !covered_q[e]) begin
          code_q[e] <= RES_TRUNCATED;
        end
      end
    end
  end

  // ==========================================================================
  // Fill level per entry
  // ==========================================================================

  // A new entry samples the fill level in its insert cycle, not the check stage's older view,
  // so a member that joins as its region is truncated leaves WAIT with its leader.
  logic i_covered_now;
  logic i_trunc_now;

  always_comb begin
    i_covered_now = region_covers(
      fill.rows[i_cand_q.ctx][i_cand_q.carrier],
      fill.complete[i_cand_q.ctx][i_cand_q.carrier],
      i_need_q
    );
    i_trunc_now = fill.truncated[i_cand_q.ctx][i_cand_q.carrier];
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (i_alloc && alloc_vec_q[e]) begin
        covered_q[e] <= i_covered_now;
        trunc_q[e]   <= i_trunc_now;
      end else begin
        covered_q[e] <= region_covers(
            fill.rows[cand_q[e].ctx][cand_q[e].carrier],
            fill.complete[cand_q[e].ctx][cand_q[e].carrier],
            need_q[e]
        );
        trunc_q[e] <= fill.truncated[cand_q[e].ctx][cand_q[e].carrier];
      end
    end
  end

  // ==========================================================================
  // Summaries
  // ==========================================================================

  logic [NUM_CARRIERS-1:0] marked_q;
  logic [     NUM_CTX-1:0] in_use_q;
  logic                    pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_q  <= '0;
      in_use_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        logic any;
        any = i_valid_q && (i_mark_q || i_hit_abort) && (i_cand_q.carrier == CARRIER_W'(c));
        for (int e = 0; e < TABLE_DEPTH; e++) begin
          any |= !is_free[e] && mark_q[e] && (cand_q[e].carrier == CARRIER_W'(c));
        end
        marked_q[c] <= any;
      end
      for (int x = 0; x < NUM_CTX; x++) begin
        logic any;
        any = i_valid_q && i_has_ctx_q && (i_cand_q.ctx == CTX_W'(x));
        for (int e = 0; e < TABLE_DEPTH; e++) begin
          any |= !is_free[e] && has_ctx_q[e] && (cand_q[e].ctx == CTX_W'(x));
        end
        in_use_q[x] <= any;
      end
      pending_q <= i_valid_q || ((is_done | is_ret) != '0);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      stat.table_ring_busy[c] = i_valid_q && (i_cand_q.carrier == CARRIER_W'(c));
    end
    for (int x = 0; x < NUM_CTX; x++) begin
      stat.table_ctx_busy[x] = i_valid_q && i_has_ctx_q && (i_cand_q.ctx == CTX_W'(x));
    end
  end

  // Status port
  assign stat.carrier_marked  = marked_q;
  assign stat.ctx_in_use      = in_use_q;
  assign stat.records_pending = pending_q;

endmodule
