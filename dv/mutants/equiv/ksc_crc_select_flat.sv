// ----------------------------------------------------------------------------
// ksc_crc_select_flat.sv : CRC select with flat ports for eqy
// ----------------------------------------------------------------------------

module ksc_crc_select_flat
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            init,
    input  logic         [  N_LOG_W-1:0]                    n_log,
    input  logic                                            pbch,
    input  logic         [ NUM_RNTI-1:0]                    rnti_mask,
    input  logic         [    CRC_W-1:0]                    crc_seed,
    input  logic         [ NUM_RNTI-1:0][RNTI_W-1:0]        rnti,
    input  logic                                            et_en,
    input  logic         [    N_MAX-1:0]                    frozen,
    input  logic                                            bits_valid,
    input  logic         [LIST_SIZE-1:0][  PATH_W-1:0]      bits_parent,
    input  logic         [LIST_SIZE-1:0]                    bits_live,
    input  logic                                            bits_node_end,
    input  logic         [          3:0]                    bits_count,
    input  logic         [LIST_SIZE-1:0][         7:0]      bits_dbits,
    input  logic         [LIST_SIZE-1:0][METRIC_W-1:0]      bits_metric,
    input  logic         [METRIC_ABS_W-1:0]                 bits_offset,
    output logic                                            all_failed,
    input  info_entry_t  [NODE_BITS-1:0]                    entry,
    input  logic                                            final_req,
    output logic                                            final_valid,
    output rnti_result_t [ NUM_RNTI-1:0]                    final_rnti
);

  ksc_core_ctl_if ctl ();
  ksc_core_bits_if bits ();
  ksc_core_info_if info ();
  ksc_core_final_if final_res ();

  assign ctl.init       = init;
  assign ctl.n_log      = n_log;
  assign ctl.pbch       = pbch;
  assign ctl.rnti_mask  = rnti_mask;
  assign ctl.crc_seed   = crc_seed;
  assign ctl.rnti       = rnti;
  assign ctl.et_en      = et_en;
  assign ctl.frozen     = frozen;
  assign bits.valid     = bits_valid;
  assign bits.parent    = bits_parent;
  assign bits.live      = bits_live;
  assign bits.node_end  = bits_node_end;
  assign bits.count     = bits_count;
  assign bits.dbits     = bits_dbits;
  assign bits.metric    = bits_metric;
  assign bits.offset    = bits_offset;
  assign all_failed     = bits.all_failed;
  assign info.entry     = entry;
  assign final_res.req  = final_req;
  assign final_valid    = final_res.valid;
  assign final_rnti     = final_res.rnti;

  ksc_crc_select u_crc_select (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl      (ctl),
      .bits     (bits),
      .info     (info),
      .final_res(final_res)
  );

endmodule
