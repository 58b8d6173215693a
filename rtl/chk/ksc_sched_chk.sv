// ----------------------------------------------------------------------------
// ksc_sched_chk.sv : scheduler assertions and entry scoreboard
// ----------------------------------------------------------------------------

// Every property is a clocked assertion of one expression, with reset folded in, so the same
// text serves simulation and the bounded proofs.
module ksc_sched_chk
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
#(
    parameter int NUM_CORES = 2,
    parameter bit PBCH_EN   = 1
) (
    input logic clk,
    input logic rst_n,

    // read channels
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  rready,
    input logic                  r_fire,
    input logic                  rlast,
    input logic [  AXI_ID_W-1:0] rid,

    // rings
    input logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] prod,
    input logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] cons,
    input logic [NUM_CARRIERS-1:0][RING_LOG_W-1:0] size_log,
    input logic [       CAP_W-1:0]                 carrier_cap,
    input logic [NUM_CARRIERS-1:0][    HELD_W-1:0] held,
    input logic [NUM_CARRIERS-1:0]                 room,
    input logic [NUM_CARRIERS-1:0]                 issue,
    input logic [NUM_CARRIERS-1:0][   BEATS_W-1:0] beats,
    input logic                                    enable,
    input logic [NUM_CARRIERS-1:0]                 abort_pending,
    input logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] abort_snap,
    input logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] fetch_ptr,
    input logic [NUM_CARRIERS-1:0]                 ring_reset,

    // cancel events
    input logic         [NUM_CARRIERS-1:0] abort_evt,
    input ctx_carrier_t                    expire_evt,

    // table
    input entry_state_e [TABLE_DEPTH-1:0] state,
    input cand_t        [TABLE_DEPTH-1:0] cand,
    input entry_idx_t   [TABLE_DEPTH-1:0] gid,
    input entry_vec_t                     leader,
    input entry_vec_t                     cancelled,
    input entry_vec_t                     decoded,
    input logic                           ins_valid,
    input result_e                        ins_code,
    input logic                           alloc_ok,
    input entry_vec_t                     alloc_vec,
    input entry_vec_t                     members,

    // hand-off
    input logic                   free_valid,
    input entry_idx_t             free_idx,
    input logic                   rec_valid,
    input logic                   rec_ready,
    input rec_t                   rec,
    input logic       [CTX_W-1:0] rec_ctx,
    input logic                   rec_decoded,

    // dispatch and cores
    input logic                       job_valid,
    input logic                       job_move,
    input logic       [  GROUP_W-1:0] job_group,
    input logic       [          1:0] job_dtype,
    input logic       [ NUM_RNTI-1:0] job_mask,
    input logic                       job_list16,
    input logic       [NUM_CORES-1:0] claimed,
    input logic       [NUM_CORES-1:0] start,
    input logic       [NUM_CORES-1:0] drop,
    input entry_vec_t                 drop_members,
    input logic       [NUM_CORES-1:0] res_valid,
    input logic       [NUM_CORES-1:0] res_ready,
    input logic       [NUM_CORES-1:0] head_valid,
    input entry_vec_t [NUM_CORES-1:0] head_members,
    input logic       [NUM_CORES-1:0] res_list16,
    input logic       [   CORE_W-1:0] act_core,
    input logic                       cancel_unexplained,

    // UCI segments
    input logic       [CORE_W-1:0] job_core,
    input logic                    job_uci,
    input logic                    job_seg,
    input entry_vec_t              seg0_out,
    input entry_vec_t              seg1_wait,
    input entry_vec_t              seg1_out,
    input logic                    seg1_load,
    input entry_idx_t              seg1_group,
    input logic                    absorb,
    input entry_idx_t              absorb_idx,

    // MIB unit of the retire stage
    input logic mib_in,
    input logic mib_out,
    input logic mib_load,
    input logic mib_used
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // An entry that may be picked for hand-off waits for at most every other entry, one pick
  // per cycle in which rec.ready is high, then crosses the three pipeline registers. A UCI held
  // for its core's stream order waits for older entries and for tagged UCIs of its core.
  localparam int RETIRE_BOUND = TABLE_DEPTH + 4;
  localparam int WAIT_W = 8;
  localparam int INSERT_LATENCY = 3;

  // ==========================================================================
  // Entry scoreboard
  // ==========================================================================

  entry_vec_t                      occ_q;
  entry_vec_t                      inserted;
  entry_vec_t                      freed;
  logic       [INSERT_LATENCY-1:0] beat_pipe_q;

  assign inserted = (ins_valid && alloc_ok) ? alloc_vec : '0;
  assign freed    = free_valid ? (entry_vec_t'(1) << free_idx) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ_q       <= '0;
      beat_pipe_q <= '0;
    end else begin
      occ_q       <= (occ_q | inserted) & ~freed;
      beat_pipe_q <= {beat_pipe_q[INSERT_LATENCY-2:0], r_fire};
    end
  end

  // Every returned beat takes a table entry a fixed number of cycles later
  a_beat_inserted :
  assert property (@(posedge clk) !rst_n || (beat_pipe_q[INSERT_LATENCY-1] == ins_valid));

  a_insert_has_entry :
  assert property (@(posedge clk) !rst_n || !ins_valid || alloc_ok);

  // No entry is taken twice, and none is freed without its hand-off
  a_insert_free_entry :
  assert property (@(posedge clk) !rst_n || ((inserted & occ_q) == '0));

  a_handoff_once :
  assert property (@(posedge clk) !rst_n || ((freed & ~occ_q) == '0));

  for (genvar e = 0; e < TABLE_DEPTH; e++) begin : g_entry
    logic [WAIT_W-1:0] wait_q;
    logic              candidate;

    assign candidate = (state[e] == ENT_DONE) || (state[e] == ENT_RET) ||
        ((state[e] == ENT_DISP) && members[e]);

    always_ff @(posedge clk) begin
      if (!rst_n || freed[e]) wait_q <= '0;
      else if (candidate && rec_ready && (wait_q != '1)) wait_q <= wait_q + 1'b1;
    end

    a_state_matches_scoreboard :
    assert property (@(posedge clk) !rst_n || (occ_q[e] == (state[e] != ENT_FREE)));

    a_bounded_retire :
    assert property (@(posedge clk) !rst_n || (wait_q <= WAIT_W'(RETIRE_BOUND)));

    // A group member always has its open leader
    a_member_has_leader :
    assert property (@(posedge clk) !rst_n || (state[e] != ENT_WAIT) || leader[e] ||
                     ((state[gid[e]] == ENT_WAIT) && leader[gid[e]]));

    a_waiting_not_cancelled :
    assert property (@(posedge clk) !rst_n || (state[e] != ENT_WAIT) || !cancelled[e]);

    // PBCH candidates are never merged
    a_pbch_alone :
    assert property (@(posedge clk) !rst_n || (state[e] != ENT_WAIT) || leader[e] ||
                     (!cand[e].pbch && !cand[gid[e]].pbch));

    // Nor are UCI candidates, and their segment flags belong to dispatched UCI entries
    a_uci_alone :
    assert property (@(posedge clk) !rst_n || (state[e] != ENT_WAIT) || leader[e] ||
                     (!cand[e].uci && !cand[gid[e]].uci));

    a_uci_segments_dispatched :
    assert property (@(posedge clk) !rst_n ||
                     (!seg0_out[e] && !seg1_wait[e] && !seg1_out[e]) ||
                     (cand[e].uci && (state[e] != ENT_FREE) && (state[e] != ENT_WAIT)));

    a_uci_one_segment :
    assert property (@(posedge clk) !rst_n || cand[e].two_segments ||
                     (!seg1_wait[e] && !seg1_out[e]));

    // Candidates of different list sizes never share a decode
    a_member_same_list :
    assert property (@(posedge clk) !rst_n || (state[e] != ENT_WAIT) || leader[e] ||
                     (cand[e].list == cand[gid[e]].list));

    a_table_list_valid :
    assert property (@(posedge clk) !rst_n || (state[e] != ENT_WAIT) ||
                     (cand[e].list <= LIST_W'(LIST_16)));
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  logic [NUM_CARRIERS-1:0][HELD_W+2:0] in_table;
  ring_idx_t [NUM_CARRIERS-1:0] fetch_ahead;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) fetch_ahead[c] = abort_snap[c] - fetch_ptr[c];
  end

  always_comb begin
    in_table = '0;
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (state[e] != ENT_FREE) in_table[cand[e].carrier] += 1'b1;
    end
  end

  logic [HELD_W-1:0] cap_level;

  assign cap_level = (carrier_cap > CAP_W'(CARRIER_CAP_MAX)) ? HELD_W'(CARRIER_CAP_MAX) :
      HELD_W'(carrier_cap);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    // The room flag must match the rule in both directions, so that it neither lets a burst
    // past the cap nor holds back one that fits
    a_room_exact :
    assert property (@(posedge clk) !rst_n ||
                     (room[c] == ((held[c] + HELD_W'(beats[c])) <= cap_level)));

    a_cap_at_issue :
    assert property (@(posedge clk) !rst_n || !issue[c] ||
                     ((held[c] + HELD_W'(beats[c])) <= HELD_W'(carrier_cap)));

    a_held_covers_table :
    assert property (@(posedge clk) !rst_n || (in_table[c] <= (HELD_W + 3)'(held[c])));

    a_held_max :
    assert property (@(posedge clk) !rst_n || (held[c] <= HELD_W'(CARRIER_CAP_MAX)));

    // With ENABLE low a ring is fetched only under a pending abort and never past its snapshot
    a_fetch_disabled :
    assert property (@(posedge clk) !rst_n || !issue[c] || enable ||
                     (abort_pending[c] && !fetch_ahead[c][RING_IDX_W-1] &&
                      (fetch_ahead[c] >= RING_IDX_W'(beats[c]))));

    a_cons_behind_prod :
    assert property (@(posedge clk) !rst_n || (size_log[c] == '0) ||
                     ((prod[c] - cons[c]) <= (RING_IDX_W'(1) << size_log[c])));
  end

  // ==========================================================================
  // AXI read ports in and out of reset
  // ==========================================================================

  // no read started or accepted in reset or in the cycle the reset rises
  logic rst_past_q;

  always_ff @(posedge clk) begin
    rst_past_q <= rst_n;
  end

  a_arvalid_reset :
  assert property (@(posedge clk) rst_n || !arvalid);

  a_rready_reset :
  assert property (@(posedge clk) rst_n || !rready);

  a_arvalid_rising :
  assert property (@(posedge clk) rst_past_q || !arvalid);

  a_rready_rising :
  assert property (@(posedge clk) rst_past_q || !rready);

  // ==========================================================================
  // AXI read address
  // ==========================================================================

  logic                  ar_wait_q;
  logic [  AXI_ID_W-1:0] arid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [ AXI_LEN_W-1:0] arlen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_q <= 1'b0;
    end else begin
      ar_wait_q <= arvalid && !arready;
    end
    arid_q   <= arid;
    araddr_q <= araddr;
    arlen_q  <= arlen;
  end

  a_ar_held :
  assert property (@(posedge clk) !rst_n || !ar_wait_q || arvalid);

  a_ar_stable :
  assert property (@(posedge clk) !rst_n || !ar_wait_q ||
                   ((arid == arid_q) && (araddr == araddr_q) && (arlen == arlen_q)));

  a_ar_burst :
  assert property (@(posedge clk) !rst_n || !arvalid ||
                   ((arlen < AXI_LEN_W'(DESC_BURST_MAX)) && (arid < AXI_ID_W'(NUM_CARRIERS)) &&
                    ((araddr[11:0] + ((AXI_ADDR_W'(arlen) + 1'b1) << 4)) <= 4096)));

  // ==========================================================================
  // Job and record hand-offs
  // ==========================================================================

  logic                job_wait_q;
  logic                enable_q;
  logic                enable_qq;
  logic [ GROUP_W-1:0] job_group_q;
  logic [NUM_RNTI-1:0] job_mask_q;
  logic                rec_wait_q;
  rec_t                rec_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wait_q <= 1'b0;
      enable_q   <= 1'b0;
      enable_qq  <= 1'b0;
      rec_wait_q <= 1'b0;
    end else begin
      job_wait_q <= job_valid && !job_move;
      enable_q   <= enable;
      enable_qq  <= enable_q;
      rec_wait_q <= rec_valid && !rec_ready;
    end
    job_group_q <= job_group;
    job_mask_q  <= job_mask;
    rec_q       <= rec;
  end

  a_job_held :
  assert property (@(posedge clk) !rst_n || !job_wait_q ||
                   (job_valid && (job_group == job_group_q) && (job_mask == job_mask_q)));

  // A new job is offered two cycles after its dispatch, which needs ENABLE high. ENABLE may fall
  // in between, so the check looks two cycles back. Segment 1 of a UCI belongs to a group that
  // was dispatched with its segment 0 and is loaded whatever ENABLE, so that the block can
  // become idle.
  a_no_dispatch_disabled :
  assert property (@(posedge clk) !rst_n || !job_valid || job_wait_q || enable_qq ||
                   (job_uci && job_seg));

  // A waiting record changes only in the cycle after a cancel event of its carrier (and context),
  // only while it holds a decode result, and then to the code of that event
  logic    rec_hit_q;
  logic    rec_abort_q;
  result_e rec_expect;

  always_ff @(posedge clk) begin
    rec_hit_q   <= rec_decoded && (abort_evt[rec.carrier] || expire_evt[rec_ctx][rec.carrier]);
    rec_abort_q <= abort_evt[rec.carrier];
  end

  always_comb begin
    if (!rec_hit_q) rec_expect = result_e'(rec_q.code);
    else if (rec_abort_q) rec_expect = RES_ABORTED;
    else rec_expect = RES_DEADLINE;
  end

  a_rec_held :
  assert property (@(posedge clk) !rst_n || !rec_wait_q ||
                   (rec_valid && (rec.cand_id == rec_q.cand_id) &&
                    (rec.ring_idx == rec_q.ring_idx) && (rec.carrier == rec_q.carrier) &&
                    (rec.code == rec_expect)));

  logic rec_mib_code;
  logic rec_dci_code;
  logic rec_uci_code;

  assign rec_mib_code = (rec.code == RES_MIB_FOUND) || (rec.code == RES_MIB_CRC_FAIL);
  assign rec_dci_code = (rec.code == RES_DCI_FOUND) || (rec.code == RES_NO_DCI) ||
      (rec.code == RES_CRC_EARLY_STOP) || (rec.code == RES_GATE_REJECT);
  assign rec_uci_code = (rec.code == RES_UCI_FOUND) || (rec.code == RES_UCI_CRC_FAIL);

  a_rec_code :
  assert property (@(posedge clk) !rst_n || !rec_valid ||
                   ((rec.code != RES_NONE) && (PBCH_EN || !rec_mib_code)));

  // The record's entry is still in the table at the hand-off. A decoded entry whose cancel flag
  // is set carries the cancel code.
  a_rec_cancel :
  assert property (@(posedge clk) !rst_n || !rec_valid || !decoded[free_idx] ||
                   !cancelled[free_idx] || (rec.code == RES_DEADLINE) ||
                   (rec.code == RES_ABORTED));

  a_rec_decoded :
  assert property (@(posedge clk) !rst_n || !rec_valid || !rec_decoded || rec_dci_code ||
                   rec_mib_code || rec_uci_code);

  a_rec_type :
  assert property (@(posedge clk) !rst_n || !rec_valid ||
                   (cand[free_idx].uci ? !rec_dci_code && !rec_mib_code :
                    !rec_uci_code && (cand[free_idx].pbch ? !rec_dci_code : !rec_mib_code)));

  a_rec_mib_fields :
  assert property (@(posedge clk) !rst_n || !rec_valid || (rec.code != RES_MIB_FOUND) ||
                   ((rec.rnti_idx == '0) && (rec.a == A_W'(PBCH_A)) &&
                    (rec.payload[A_MAX-1:PBCH_A] == '0)));

  // Every job carries the list size of its group, segment 1 of a UCI included
  a_job_list :
  assert property (@(posedge clk) !rst_n || !job_valid ||
                   (job_list16 == (cand[job_group].list == LIST_W'(LIST_16))));

  // A decoded record carries the list size that the core reports for the decode
  a_rec_list_decoded :
  assert property (@(posedge clk) !rst_n || !rec_valid || !rec_decoded ||
                   (rec.list == {1'b0, res_list16[act_core]}));

  a_rec_list :
  assert property (@(posedge clk) !rst_n || !rec_valid ||
                   (rec.list == ((rec.code == RES_BUS_ERROR) ? '0 : cand[free_idx].list)));

  a_job_pbch :
  assert property (@(posedge clk) !rst_n || !job_valid || (job_dtype != 2'(DESC_PBCH)) ||
                   (PBCH_EN && (job_mask == PBCH_RNTI_MASK)));

  // A core ends a decode as cancelled only when the group's cancel flag is set
  a_cancel_explained :
  assert property (@(posedge clk) !rst_n || !cancel_unexplained);

  // ==========================================================================
  // MIB timing
  // ==========================================================================

  // One MIB is in flight at a time, and the record register loads a MIB_FOUND only once the
  // unit's output for that member has arrived, in the same cycle or earlier.
  logic mib_pend_q;
  logic mib_have_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mib_pend_q <= 1'b0;
      mib_have_q <= 1'b0;
    end else begin
      if (mib_in) mib_pend_q <= 1'b1;
      else if (mib_out) mib_pend_q <= 1'b0;
      if (mib_load) mib_have_q <= 1'b0;
      else if (mib_out) mib_have_q <= 1'b1;
    end
  end

  a_mib_one :
  assert property (@(posedge clk) !rst_n || !mib_in || (!mib_pend_q && !mib_have_q));

  a_mib_ready :
  assert property (@(posedge clk) !rst_n || !mib_used || mib_have_q || mib_out);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    a_start_claimed :
    assert property (@(posedge clk) !rst_n || !start[c] || claimed[c]);

    a_drop_claimed :
    assert property (@(posedge clk) !rst_n || !drop[c] || (claimed[c] && !start[c]));

    a_result_has_group :
    assert property (@(posedge clk) !rst_n || !res_valid[c] || head_valid[c]);

    a_ready_with_result :
    assert property (@(posedge clk) !rst_n || !res_ready[c] || res_valid[c]);

    // Every dispatched member of the group waiting for a result asked for that list size
    for (genvar e = 0; e < TABLE_DEPTH; e++) begin : g_result_list
      a_result_list :
      assert property (@(posedge clk) !rst_n || !res_valid[c] || !head_valid[c] ||
                       !head_members[c][e] || (state[e] != ENT_DISP) ||
                       (cand[e].list == {1'b0, res_list16[c]}));
    end
  end


  // ==========================================================================
  // UCI segments on one core
  // ==========================================================================

  // From the job of segment 0 of a two-segment UCI, the next job of that core is its segment 1
  // unless the UCI is cancelled, and segment 1 follows its own segment 0 on the same core. The
  // claim ends when the entry is freed, so a cancelled UCI's entry can be used again.
  // The input buffers take jobs in order, so no other decode starts between the two.
  logic       [NUM_CORES-1:0] owe_q;
  entry_idx_t [NUM_CORES-1:0] owe_group_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owe_q       <= '0;
      owe_group_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (job_move && (job_core == CORE_W'(c))) begin
          owe_q[c]       <= job_uci && !job_seg && cand[job_group].two_segments;
          owe_group_q[c] <= job_group;
        end else if (free_valid && (free_idx == owe_group_q[c])) begin
          owe_q[c] <= 1'b0;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_owe
    a_uci_back_to_back :
    assert property (@(posedge clk) !rst_n || !job_move || (job_core != CORE_W'(c)) ||
                     !owe_q[c] || cancelled[owe_group_q[c]] ||
                     (job_uci && job_seg && (job_group == owe_group_q[c])));
  end

  a_uci_seg1_follows :
  assert property (@(posedge clk) !rst_n || !job_move || !job_uci || !job_seg ||
                   (owe_q[job_core] && (owe_group_q[job_core] == job_group)));

  // Segment 1 is never loaded for a cancelled UCI
  a_uci_seg1_live :
  assert property (@(posedge clk) !rst_n || !seg1_load ||
                   (!cancelled[seg1_group] && seg1_wait[seg1_group]));

  // Segment 0's result is taken only from a dispatched two-segment UCI
  a_uci_absorb :
  assert property (@(posedge clk) !rst_n || !absorb ||
                   ((state[absorb_idx] == ENT_DISP) && cand[absorb_idx].two_segments &&
                    seg0_out[absorb_idx]));

  // One record per UCI, handed off once no segment is left to dispatch, after segment 0's
  // result when there are two, and with no more payload streams than segments
  a_uci_record :
  assert property (@(posedge clk) !rst_n || !(rec_valid && rec_ready) || !cand[free_idx].uci ||
                   (!seg1_wait[free_idx] && rec.uci &&
                    (rec.two_segments == cand[free_idx].two_segments) &&
                    (!cand[free_idx].two_segments || !seg0_out[free_idx]) &&
                    (rec.pay_streams <= (cand[free_idx].two_segments ? 2'd2 : 2'd1))));

  a_uci_record_type :
  assert property (@(posedge clk) !rst_n || !(rec_valid && rec_ready) || cand[free_idx].uci ||
                   (!rec.uci && (rec.pay_streams == '0) && !rec.pay_write));

  // A dropped group leaves DISP with every member cancelled
  entry_vec_t disp_vec;

  always_comb begin
    for (int e = 0; e < TABLE_DEPTH; e++) disp_vec[e] = state[e] == ENT_DISP;
  end

  a_drop_members :
  assert property (@(posedge clk) !rst_n || ((drop_members & ~(disp_vec & cancelled)) == '0));

  a_drop_group :
  assert property (@(posedge clk) !rst_n || (drop == '0) || (drop_members != '0));

  // ==========================================================================
  // Descriptor identity per entry
  // ==========================================================================

  // Each returned beat is the next index of its ring, and the entry it fills must hand off a
  // record for exactly that descriptor. With one insert per beat and one hand-off per insert,
  // no descriptor is lost or handed off twice, however long an entry waits while later
  // descriptors of its ring retire.
  typedef struct packed {
    logic [CARRIER_W-1:0]  carrier;
    logic [RING_IDX_W-1:0] idx;
  } desc_id_t;

  logic     [  NUM_CARRIERS-1:0][RING_IDX_W-1:0] returned_q;
  desc_id_t [INSERT_LATENCY-1:0]                 id_pipe_q;
  desc_id_t [   TABLE_DEPTH-1:0]                 id_q;
  desc_id_t                                      beat_id;

  assign beat_id = '{carrier: CARRIER_W'(rid), idx: returned_q[CARRIER_W'(rid)]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (ring_reset[c]) returned_q[c] <= '0;
        else if (r_fire && (CARRIER_W'(rid) == CARRIER_W'(c)))
          returned_q[c] <= returned_q[c] + 1'b1;
      end
    end
    id_pipe_q <= {id_pipe_q[INSERT_LATENCY-2:0], beat_id};
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (inserted[e]) id_q[e] <= id_pipe_q[INSERT_LATENCY-1];
    end
  end

  // RING_CONS counts the descriptors whose data has returned
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_returned
    a_cons_returned :
    assert property (@(posedge clk) !rst_n || (cons[c] == returned_q[c]));
  end

  logic rec_handoff;

  assign rec_handoff = rec_valid && rec_ready;

  a_rec_once :
  assert property (@(posedge clk) !rst_n || !rec_handoff ||
                   (occ_q[free_idx] && (rec.carrier == id_q[free_idx].carrier) &&
                    (rec.ring_idx == id_q[free_idx].idx)));

  // ==========================================================================
  // First cancel reason per entry
  // ==========================================================================

  // An entry is cancelled by the events from the cycle before its insert on, when no code was
  // decided by the descriptor checks or by truncation. The first event decides its code, and an
  // abort wins over an expiry of the same cycle. Events of the hand-off cycle are not counted.
  typedef enum logic [1:0] {
    FIRST_NONE,
    FIRST_ABORT,
    FIRST_EXPIRE
  } first_e;

  logic         [NUM_CARRIERS-1:0] abort_evt_q;
  ctx_carrier_t                    expire_evt_q;
  logic         [NUM_CARRIERS-1:0] abort_evt_qq;
  ctx_carrier_t                    expire_evt_qq;
  entry_vec_t                      occ_prev_q;
  entry_vec_t                      settled_q;
  first_e       [ TABLE_DEPTH-1:0] first_q;

  function automatic first_e first_of(input logic abort_hit, input logic expire_hit);
    if (abort_hit) return FIRST_ABORT;
    if (expire_hit) return FIRST_EXPIRE;
    return FIRST_NONE;
  endfunction

  always_ff @(posedge clk) begin
    abort_evt_q   <= abort_evt;
    expire_evt_q  <= expire_evt;
    abort_evt_qq  <= abort_evt_q;
    expire_evt_qq <= expire_evt_q;
    if (!rst_n) begin
      occ_prev_q <= '0;
      settled_q  <= '0;
      first_q    <= {TABLE_DEPTH{FIRST_NONE}};
    end else begin
      occ_prev_q <= occ_q;
      for (int e = 0; e < TABLE_DEPTH; e++) begin
        logic   [CARRIER_W-1:0] c;
        logic   [    CTX_W-1:0] x;
        first_e                 first;
        c = cand[e].carrier;
        x = cand[e].ctx;

        // The entry's fields are readable from the cycle after its insert, so the events of
        // the two cycles before are taken from history, the older first.
        first = first_q[e];
        if (occ_q[e] && !occ_prev_q[e]) first = first_of(abort_evt_qq[c], expire_evt_qq[x][c]);
        if (occ_q[e] && !occ_prev_q[e] && (first == FIRST_NONE)) begin
          first = first_of(abort_evt_q[c], expire_evt_q[x][c]);
        end
        if (occ_q[e] && (first == FIRST_NONE)) first = first_of(abort_evt[c], expire_evt[x][c]);
        first_q[e] <= first;
        if (inserted[e]) settled_q[e] <= ins_code != RES_NONE;
        else if ((state[e] == ENT_DONE) && !cancelled[e]) settled_q[e] <= 1'b1;
      end
    end
  end

  logic rec_cancel_code;

  assign rec_cancel_code = (rec.code == RES_ABORTED) || (rec.code == RES_DEADLINE) ||
      (rec.code == RES_UNDERRUN);

  a_rec_first_cancel :
  assert property (@(posedge clk) !rst_n || !rec_handoff || settled_q[free_idx] ||
                   ((first_q[free_idx] == FIRST_NONE) ? !rec_cancel_code :
                    (first_q[free_idx] == FIRST_ABORT) ? (rec.code == RES_ABORTED) :
                    ((rec.code == RES_DEADLINE) ||
                     ((rec.code == RES_UNDERRUN) && !decoded[free_idx]))));

  // ==========================================================================
  // Cancel to hand-off
  // ==========================================================================

  // Cycles in which rec_ready is high, from the cycle after the ABORT write (one cycle before the
  // abort event) or from the expiry event, up to and including the hand-off. An entry that enters
  // the table already cancelled counts from its first cycle in the table.
  localparam int CANCEL_BOUND = 300;
  localparam int CANCEL_WAIT_W = 9;

  logic rec_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) rec_ready_q <= 1'b0;
    else rec_ready_q <= rec_ready;
  end

  for (genvar e = 0; e < TABLE_DEPTH; e++) begin : g_cancel
    logic                     armed_q;
    logic [CANCEL_WAIT_W-1:0] wait_q;
    logic                     abort_hit;
    logic                     expire_hit;

    assign abort_hit  = occ_q[e] && abort_evt[cand[e].carrier];
    assign expire_hit = occ_q[e] && expire_evt[cand[e].ctx][cand[e].carrier];

    always_ff @(posedge clk) begin
      if (!rst_n || freed[e]) begin
        armed_q <= 1'b0;
        wait_q  <= '0;
      end else if (armed_q) begin
        if (rec_ready && (wait_q != '1)) wait_q <= wait_q + 1'b1;
      end else if (abort_hit || expire_hit) begin
        armed_q <= 1'b1;
        wait_q  <= CANCEL_WAIT_W'(abort_hit && rec_ready_q) + CANCEL_WAIT_W'(rec_ready);
      end else if (occ_q[e] && !occ_prev_q[e] && cancelled[e]) begin
        armed_q <= 1'b1;
        wait_q  <= CANCEL_WAIT_W'(rec_ready);
      end
    end

    a_cancel_bound :
    assert property (@(posedge clk) !rst_n || !armed_q || (wait_q < CANCEL_WAIT_W'(CANCEL_BOUND)));
  end

  // ==========================================================================
  // Abort completion
  // ==========================================================================

  // Once RING_CONS has reached the snapshot, no read of the ring is outstanding (from ARVALID to
  // its last beat) and no descriptor of the ring is in the check stages or the table, the
  // pending flag clears two cycles later, and never before it has been set for four cycles.
  localparam int ABORT_WAIT_W = 3;

  logic [NUM_CARRIERS-1:0][   BURST_CNT_W:0] reads_q;
  logic [NUM_CARRIERS-1:0][ABORT_WAIT_W-1:0] quiet_cnt_q;
  logic [NUM_CARRIERS-1:0][ABORT_WAIT_W-1:0] pend_cnt_q;
  logic [NUM_CARRIERS-1:0]                   abort_quiet;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      ring_idx_t past;
      past = cons[c] - abort_snap[c];
      abort_quiet[c] = abort_pending[c] && !past[RING_IDX_W-1] && (reads_q[c] == '0) &&
          !(arvalid && (arid == AXI_ID_W'(c)));
      for (int i = 0; i < INSERT_LATENCY; i++) begin
        if (beat_pipe_q[i] && (id_pipe_q[i].carrier == CARRIER_W'(c))) abort_quiet[c] = 1'b0;
      end
      for (int e = 0; e < TABLE_DEPTH; e++) begin
        if (occ_q[e] && (cand[e].carrier == CARRIER_W'(c))) abort_quiet[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_q     <= '0;
      quiet_cnt_q <= '0;
      pend_cnt_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        reads_q[c] <= reads_q[c] + (BURST_CNT_W + 1)'(arvalid && arready && (arid == AXI_ID_W'(c))) -
            (BURST_CNT_W + 1)'(r_fire && rlast && (rid == AXI_ID_W'(c)));
        if (!abort_pending[c]) pend_cnt_q[c] <= '0;
        else if (pend_cnt_q[c] != '1) pend_cnt_q[c] <= pend_cnt_q[c] + 1'b1;
        if (!abort_quiet[c]) quiet_cnt_q[c] <= '0;
        else if (quiet_cnt_q[c] != '1) quiet_cnt_q[c] <= quiet_cnt_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_abort
    a_abort_done_time :
    assert property (@(posedge clk) !rst_n || !abort_pending[c] ||
                     (quiet_cnt_q[c] < ABORT_WAIT_W'(2)) || (pend_cnt_q[c] < ABORT_WAIT_W'(4)));
  end

  // With ENABLE low from the ABORT write on, the quiet cycle comes no later than the cycle after
  // the later of two: the 68th cycle with rec_ready high from R + 5, where R is the first cycle
  // with RING_CONS at the snapshot and no read of the ring outstanding, and the 300th from the
  // cycle after the ABORT write. ENABLE is taken as the scheduler sees it.
  localparam int RING_SETTLE = 5;
  localparam int RING_WAIT_W = 7;

  logic abort_enable_qq;

  always_ff @(posedge clk) begin
    if (!rst_n) abort_enable_qq <= 1'b1;
    else abort_enable_qq <= enable_q;
  end

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_abort_off
    logic                          off_q;
    logic                          quiet_seen_q;
    logic                          ring_seen_q;
    logic      [              2:0] settle_q;
    logic      [  RING_WAIT_W-1:0] ring_wait_q;
    logic      [CANCEL_WAIT_W-1:0] abort_wait_q;
    logic                          ring_done;
    ring_idx_t                     past;

    assign past = cons[c] - abort_snap[c];
    assign ring_done = !past[RING_IDX_W-1] && (reads_q[c] == '0) &&
        !(arvalid && (arid == AXI_ID_W'(c)));

    always_ff @(posedge clk) begin
      if (!rst_n || !abort_pending[c] || enable) begin
        off_q        <= 1'b0;
        quiet_seen_q <= 1'b0;
        ring_seen_q  <= 1'b0;
        settle_q     <= '0;
        ring_wait_q  <= '0;
        abort_wait_q <= '0;
      end else if (abort_evt[c] && !enable_q && !abort_enable_qq) begin
        off_q        <= 1'b1;
        quiet_seen_q <= abort_quiet[c];
        ring_seen_q  <= ring_done;
        settle_q     <= 3'(ring_done);
        abort_wait_q <= CANCEL_WAIT_W'(rec_ready_q) + CANCEL_WAIT_W'(rec_ready);
      end else if (off_q) begin
        if (abort_quiet[c]) quiet_seen_q <= 1'b1;
        if (ring_done) ring_seen_q <= 1'b1;
        if ((ring_seen_q || ring_done) && (settle_q != 3'(RING_SETTLE)))
          settle_q <= settle_q + 1'b1;
        if ((settle_q == 3'(RING_SETTLE)) && rec_ready && (ring_wait_q != '1)) begin
          ring_wait_q <= ring_wait_q + 1'b1;
        end
        if (rec_ready && (abort_wait_q != '1)) abort_wait_q <= abort_wait_q + 1'b1;
      end
    end

    a_abort_off_time :
    assert property (@(posedge clk) !rst_n || !off_q || quiet_seen_q || abort_quiet[c] ||
                     (ring_wait_q < RING_WAIT_W'(68)) ||
                     (abort_wait_q < CANCEL_WAIT_W'(CANCEL_BOUND)));
  end

endmodule
