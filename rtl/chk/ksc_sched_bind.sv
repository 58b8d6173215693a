// ----------------------------------------------------------------------------
// ksc_sched_bind.sv : binds the scheduler checker
// ----------------------------------------------------------------------------

bind ksc_sched ksc_sched_chk #(
    .NUM_CORES(NUM_CORES),
    .PBCH_EN  (PBCH_EN)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .araddr(axi.araddr),
    .arlen(axi.arlen),
    .r_fire(axi.rvalid && axi.rready),
    .prod(ring.prod),
    .cons(ring.cons),
    .size_log(ring.size_log),
    .carrier_cap(ring.carrier_cap),
    .held(u_fetch.held_q),
    .issue(u_fetch.issue),
    .beats(u_fetch.beats_q),
    .state(u_table.state_q),
    .cand(u_table.cand_q),
    .gid(u_table.gid_q),
    .leader(u_table.leader_q),
    .cancelled(u_table.cancel_q),
    .decoded(u_table.decoded_q),
    .ins_valid(u_table.i_valid_q),
    .alloc_ok(u_table.alloc_ok_q),
    .alloc_vec(u_table.alloc_vec_q),
    .members(ret.members),
    .free_valid(free.valid),
    .free_idx(free.idx),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec(rec.rec),
    .job_valid(job.valid),
    .job_move(job.valid && job.rr_ready && job.cb_ready),
    .job_group(job.group),
    .job_dtype(job.dtype),
    .job_mask(job.rnti_mask),
    .claimed(u_dispatch.claimed_q),
    .start(core.start),
    .res_valid(core.res_valid),
    .res_ready(core.res_ready),
    .head_valid(core.head_valid),
    .cancel_unexplained(u_retire.p2_valid_q && u_retire.p2_decoded_q && !u_retire.p2_cancel_q &&
                        (u_retire.status_q == ksc_pkg::DEC_CANCELLED)),
    .mib_in(ret.advance && ret.sel_valid && ret.sel_decoded && ret.sel_pbch &&
            core.res_rnti[u_retire.act_core_q][0].found),
    .mib_out(u_retire.mib_out_valid),
    .mib_load(ret.advance && u_retire.p2_valid_q && u_retire.p2_decoded_q && u_retire.p2_pbch_q),
    .mib_used(ret.advance && u_retire.p2_valid_q && u_retire.p2_mib)
);
