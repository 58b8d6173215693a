// ----------------------------------------------------------------------------
// ksc_front_bind.sv : checker binding of the front end
// ----------------------------------------------------------------------------

bind ksc_softbuf ksc_softbuf_chk #(
    .SEG_ADDR_W(SEG_ADDR_W)
) u_softbuf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tready     (axis.tready),
    .req_valid  (rd.req_valid),
    .req_ready  (rd.req_ready),
    .req_bank   (rd.req_bank),
    .req_row    (rd.req_row),
    .rsp_valid  (rd.rsp_valid),
    .open       (ctx.open),
    .valid      (ctx.valid),
    .cfg        (ctx.cfg),
    .rows       (fill.rows),
    .complete   (fill.complete),
    .truncated  (fill.truncated),
    .err        (evt.err),
    .cnt        (evt.cnt),
    .s2_valid   (s2_valid),
    .s2_first   (s2_first),
    .s2_carrier (s2_carrier),
    .pkt_carrier(pkt_carrier),
    .wr_en      (wr_en),
    .wr_bank    (wr_bank),
    .wr_row     (wr_row),
    .s3_we      (s3_we),
    .s3_bank    (s3_bank),
    .s3_row     (s3_row)
);

bind ksc_rate_recovery ksc_rate_recovery_chk u_rate_recovery_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job.valid),
    .rr_ready      (job.rr_ready),
    .cb_ready      (job.cb_ready),
    .req_valid     (rd.req_valid),
    .req_ready     (rd.req_ready),
    .req_bank      (rd.req_bank),
    .req_row       (rd.req_row),
    .rsp_valid     (rd.rsp_valid),
    .chan_valid    (chan.valid),
    .chan_row      (chan.row),
    .chan_last     (chan.last),
    .j1_valid      (j1_valid),
    .j1_k          (j1_k),
    .j1_e          (j1_e),
    .outstanding   (outstanding),
    .fifo_count    (u_intake.fifo_count),
    .stage_wr_en   (stage_wr_en),
    .stage_wr_buf  (stage_wr_buf),
    .drain_active  (u_drain.active),
    .drain_buf     (u_drain.drain_buf),
    .drain_d1_valid(u_drain.d1_valid),
    .drain_d1_buf  (u_drain.d1_buf),
    .buf_busy      (buf_busy),
    .drop          (drop),
    .req_buf       (req_buf),
    .req_hold      (req_hold),
    .flush         (flush)
);
