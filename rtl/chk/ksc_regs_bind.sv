// ----------------------------------------------------------------------------
// ksc_regs_bind.sv : binds the register and result writer checkers
// ----------------------------------------------------------------------------

bind ksc_regs ksc_regs_chk u_ksc_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (apb.psel),
    .penable      (apb.penable),
    .pwrite       (apb.pwrite),
    .paddr        (apb.paddr),
    .pwdata       (apb.pwdata),
    .pready       (apb.pready),
    .prdata       (apb.prdata),
    .pslverr      (apb.pslverr),
    .ctx_open     (ctx.open),
    .ctx_valid    (ctx.valid),
    .ctx_cfg      (ctx.cfg),
    .ctx_close    (ctx.close),
    .ring_size_log(ring.size_log),
    .ring_prod    (ring.prod),
    .ring_cons    (ring.cons),
    .ring_reset   (ring.ring_reset),
    .abort_req    (ring.abort_req),
    .abort_pending(ring.abort_pending),
    .carrier_cap  (ring.carrier_cap),
    .irq_status   (irq_status_q),
    .irq_enable   (irq_enable_q),
    .err_status   (err_status_q),
    .irq          (irq)
);

bind ksc_result_writer ksc_result_writer_chk u_ksc_result_writer_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rec_valid (rec.valid),
    .rec_ready (rec.ready),
    .awvalid   (axi.awvalid),
    .awready   (axi.awready),
    .awid      (axi.awid),
    .awaddr    (axi.awaddr),
    .awlen     (axi.awlen),
    .awsize    (axi.awsize),
    .awburst   (axi.awburst),
    .wvalid    (axi.wvalid),
    .wready    (axi.wready),
    .wdata     (axi.wdata),
    .wstrb     (axi.wstrb),
    .wlast     (axi.wlast),
    .bvalid    (axi.bvalid),
    .bready    (axi.bready),
    .base      (res.base),
    .size_log  (res.size_log),
    .cons      (res.cons),
    .prod      (res.prod),
    .issue_idx (issue_idx_q),
    .ring_reset(res.ring_reset)
);
