// ----------------------------------------------------------------------------
// ksc_core_bind.sv : binds the decoder core checkers
// ----------------------------------------------------------------------------

bind ksc_core ksc_core_chk u_core_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (dec.start),
    .drop          (dec.drop),
    .next_full     (next_full),
    .next_cancel   (dec.cancel[group_next_q]),
    .chan_write    (chan.valid && (chan.core == CORE_W'(CORE_ID))),
    .code_write    (code_valid_q),
    .group_next    (group_next_q),
    .busy          (dec.busy),
    .running       (state_q == CORE_RUN),
    .cancel_running(cancel_now),
    .gate_reject   (gate_reject),
    .res_valid     (dec.res_valid),
    .res_ready     (dec.res_ready),
    .res_group     (dec.res_group),
    .res_status    (dec.res_status),
    .res_rnti      (dec.res_rnti),
    .res_cycles    (dec.res_cycles)
);

bind ksc_path_mgr ksc_core_path_chk u_path_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init       (ctl.init),
    .node_valid (node.valid),
    .c1_fire    (c1_fire),
    .c1_sched   (c1_sched_q),
    .commit     (commit),
    .add_now    (add_now),
    .offset_wait(offset_wait_q),
    .done       (node.done),
    .stage_a    (a_valid_q),
    .live       (live_q),
    .metric     (metric_q),
    .room       (room_q),
    .penalty0   (pen0_q),
    .penalty1   (c1_sched_q ? pen1_q : first_pen1),
    .new_live   (new_live),
    .new_parent (new_parent),
    .new_take   (new_take),
    .offset     (offset_q)
);

bind ksc_llr_array ksc_core_array_chk u_array_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .n_log      (ctl.n_log),
    .step_valid (step.valid),
    .step_first (step.first),
    .step_stage (step.stage),
    .pe_valid   (pe_valid_q),
    .pe_stage   (pe_stage_q),
    .copy_valid (path.copy_valid),
    .copy_parent(path.copy_parent),
    .live       (path.live),
    .ptr        (ptr_q)
);

bind ksc_core_node_stat ksc_core_stat_chk u_stat_chk (
    .clk          (clk),
    .load         (load),
    .neg_magnitude(neg_magnitude),
    .pos_magnitude(pos_magnitude),
    .stage        (stage),
    .neg_sum      (neg_sum),
    .pos_sum      (pos_sum)
);

bind ksc_crc_select ksc_core_crc_chk u_crc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init       (ctl.init),
    .valid      (bits.valid),
    .parent     (bits.parent),
    .live       (bits.live),
    .failed     (failed_q),
    .failed_next(failed_next),
    .mask       (mask_q),
    .mask_next  (mask_next),
    .all_failed (bits.all_failed)
);
