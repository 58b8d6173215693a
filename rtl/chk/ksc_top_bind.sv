// ----------------------------------------------------------------------------
// ksc_top_bind.sv : binds the payload-stream order checker
// ----------------------------------------------------------------------------

bind ksc_top ksc_pay_order_chk #(
    .NUM_CORES(NUM_CORES)
) u_ksc_pay_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .accept         (u_sched.u_retire.accept),
    .accept_core    (u_sched.u_retire.accept_core),
    .absorb         (u_sched.u_retire.absorb),
    .absorb_core    (u_sched.u_retire.absorb_core),
    .res_valid      (u_sched.core.res_valid),
    .res_ready      (u_sched.core.res_ready),
    .res_status     (u_sched.core.res_status),
    .head_members   (u_sched.core.head_members),
    .cand           (u_sched.u_table.cand_q),
    .rec_valid      (records.valid),
    .rec_ready      (records.ready),
    .rec_uci        (records.rec.uci),
    .rec_pay_streams(records.rec.pay_streams),
    .rec_idx        (u_sched.u_retire.out_idx_q),
    .alloc_entry    (u_result_writer.alloc_entry),
    .prep_entry     (u_result_writer.prep_entry),
    .prep_core      (u_result_writer.entry_core_q[u_result_writer.prep_entry]),
    .prep_streams   (u_result_writer.prep_streams),
    .join_start     (u_result_writer.join_start),
    .free           (u_result_writer.free),
    .stream_valid   (u_result_writer.u_payload.stream_valid),
    .stream_ready   (u_result_writer.u_payload.stream_ready),
    .stream_last    (u_result_writer.u_payload.stream_last)
);
