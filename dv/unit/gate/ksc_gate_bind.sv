// ----------------------------------------------------------------------------
// ksc_gate_bind.sv : binds the reliability gate checker
// ----------------------------------------------------------------------------

bind ksc_gate ksc_gate_chk u_ksc_gate_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .chan_valid (chan_valid),
    .chan_data  (chan_data),
    .param_valid(param_valid),
    .param      (param),
    .settings   (settings),
    .start      (start),
    .drop       (drop),
    .enable     (enable),
    .node_done  (node_done),
    .best_metric(best_metric),
    .crc_failed (crc_failed),
    .reject     (reject)
);
