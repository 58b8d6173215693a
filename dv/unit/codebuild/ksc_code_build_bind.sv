// ----------------------------------------------------------------------------
// ksc_code_build_bind.sv : binds the code-construction checker
// ----------------------------------------------------------------------------

bind ksc_code_build ksc_code_build_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job.valid),
    .job_rr_ready(job.rr_ready),
    .job_cb_ready(job.cb_ready),
    .job_core    (job.core),
    .job_group   (job.group),
    .job_cancel  (job.cancel),
    .job_dtype   (job.dtype),
    .job_al_log  (job.al_log),
    .job_a       (job.a),
    .job_uci     (job.uci),
    .job_list16  (job.list16),
    .job_uci_a   (job.uci_a),
    .job_uci_e   (job.uci_e),
    .code_valid  (code.valid),
    .code_core   (code.core),
    .code_kind   (code.kind),
    .code_addr   (code.addr),
    .code_data   (code.data),
    .code_last   (code.last)
);

bind ksc_code_build_pc ksc_code_build_pc_chk u_pc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .lane_valid_q(lane_valid_q),
    .beat_valid_q(beat_valid_q),
    .beat_last_q (beat_last_q),
    .done        (done)
);

bind ksc_code_build ksc_code_build_done_chk #(
    .STREAM_LANES(STREAM_LANES)
) u_done_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .frozen_start(u_frozen.start),
    .frozen_n_log(u_frozen.n_log),
    .pick_valid  (u_frozen.pick_valid),
    .pick_last   (u_frozen.pick_last),
    .frozen_done (u_frozen.done),
    .info_start  (u_info.start),
    .info_a      (u_info.a),
    .info_valid  (u_info.word_valid),
    .info_done   (u_info.done)
);
