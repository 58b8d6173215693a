// ----------------------------------------------------------------------------
// ksc_code_build_equiv.sv : flat-port code construction, reset first cycle
// ----------------------------------------------------------------------------

module ksc_code_build_equiv
  import ksc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // job
    input  logic                          job_valid,
    input  logic                          job_rr_ready,
    output logic                          job_cb_ready,
    input  logic       [     GROUP_W-1:0] job_group,
    input  logic       [      CORE_W-1:0] job_core,
    input  logic       [             1:0] job_dtype,
    input  logic       [       CTX_W-1:0] job_ctx,
    input  logic       [    AL_LOG_W-1:0] job_al_log,
    input  logic       [         A_W-1:0] job_a,
    input  logic       [    NUM_RNTI-1:0] job_rnti_mask,
    input  logic       [   CARRIER_W-1:0] job_carrier,
    input  logic       [       CCE_W-1:0] job_cce,
    input  logic                          job_uci,
    input  logic                          job_uci_seg,
    input  logic       [     UCI_A_W-1:0] job_uci_a,
    input  logic       [    UCI_ER_W-1:0] job_uci_e,
    input  logic       [UCI_OFFSET_W-1:0] job_uci_offset,
    input  logic       [ TABLE_DEPTH-1:0] job_cancel,
    // code-table writes
    output logic                          code_valid,
    output logic       [      CORE_W-1:0] code_core,
    output code_kind_e                    code_kind,
    output logic       [             7:0] code_addr,
    output logic       [ CODE_DATA_W-1:0] code_data,
    output logic                          code_last
);

  // first cycle
  logic boot_q = 1'b1;
  logic boot_rst_n;

  always_ff @(posedge clk) begin
    boot_q <= 1'b0;
  end

  assign boot_rst_n = rst_n && !boot_q;

  ksc_job_if job ();
  ksc_code_if code ();

  ksc_code_build u_code_build (
      .clk  (clk),
      .rst_n(boot_rst_n),
      .job  (job),
      .code (code)
  );

  always_comb begin
    job.valid      = job_valid;
    job.rr_ready   = job_rr_ready;
    job.group      = job_group;
    job.core       = job_core;
    job.dtype      = job_dtype;
    job.ctx        = job_ctx;
    job.carrier    = job_carrier;
    job.cce        = job_cce;
    job.al_log     = job_al_log;
    job.a          = job_a;
    job.rnti_mask  = job_rnti_mask;
    job.uci        = job_uci;
    job.uci_seg    = job_uci_seg;
    job.uci_a      = job_uci_a;
    job.uci_e      = job_uci_e;
    job.uci_offset = job_uci_offset;
    job.cancel     = job_cancel;
    job_cb_ready   = job.cb_ready;
    code_valid     = code.valid;
    code_core      = code.core;
    code_kind      = code.kind;
    code_addr      = code.addr;
    code_data      = code.data;
    code_last      = code.last;
  end

endmodule
