// ----------------------------------------------------------------------------
// ksc_gate_bind.sv : binds the reliability gate checker
// ----------------------------------------------------------------------------

bind ksc_gate ksc_gate_chk u_ksc_gate_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .chan_valid   (chan_valid),
    .chan_data    (chan_data),
    .start        (start),
    .enable       (enable),
    .icpt         (icpt),
    .slope        (slope),
    .start_pos    (start_pos),
    .node_done    (node_done),
    .frozen_passed(frozen_passed),
    .best_metric  (best_metric),
    .reject       (reject)
);
