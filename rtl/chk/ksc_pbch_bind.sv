// ----------------------------------------------------------------------------
// ksc_pbch_bind.sv : checker binding of the PBCH MIB unit
// ----------------------------------------------------------------------------

bind ksc_pbch_mib ksc_pbch_mib_chk u_pbch_mib_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_payload(in_payload),
    .cell_id   (cell_id),
    .lmax      (lmax),
    .out_valid (out_valid),
    .mib       (mib)
);
