// ----------------------------------------------------------------------------
// ksc_path_mgr_flat.sv : path manager with flat ports for proofs
// ----------------------------------------------------------------------------

module ksc_path_mgr_flat
  import ksc_pkg::*;
  import ksc_core_pkg::*;
#(
    parameter bit NODE_SIZES = 1'b0
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     init,
    input  logic        [     N_LOG_W-1:0]                           n_log,
    input  logic                                                     pbch,
    input  logic        [    NUM_RNTI-1:0]                           rnti_mask,
    input  logic        [       CRC_W-1:0]                           crc_seed,
    input  logic        [    NUM_RNTI-1:0][   RNTI_W-1:0]            rnti,
    input  logic                                                     et_en,
    input  logic        [       N_MAX-1:0]                           frozen,
    input  logic                                                     list16,
    input  logic                                                     node_valid,
    input  node_e                                                    node_kind,
    input  logic        [     N_LOG_W-1:0]                           node_stage,
    input  logic        [       POS_W-1:0]                           node_leaf,
    input  logic        [         K_W-1:0]                           node_k0,
    input  logic                                                     node_cut,
    output logic                                                     node_idle,
    output logic                                                     node_done,
    output metric_abs_t                                              node_best,
    input  logic                                                     step_valid,
    input  logic        [     N_LOG_W-1:0]                           step_stage,
    input  logic        [             1:0]                           step_beat,
    input  logic                                                     step_pass,
    input  logic                                                     pe_valid,
    input  logic                                                     pe_gstep,
    input  logic        [     N_LOG_W-1:0]                           pe_stage,
    input  logic                                                     pe_pass,
    input  logic                                                     alpha_valid,
    input  logic                                                     alpha_first,
    input  logic                                                     alpha_pass,
    input  logic        [  PASS_PATHS-1:0][    SUM_W-1:0]            neg_sum,
    input  logic        [  PASS_PATHS-1:0][    SUM_W-1:0]            pos_sum,
    input  logic        [    LIST_MAX-1:0][NODE_BITS-1:0]            hard,
    input  logic        [    LIST_MAX-1:0][NODE_BITS-1:0][      2:0] order,
    input  logic        [    LIST_MAX-1:0][NODE_BITS-1:0][LLR_W-2:0] order_abs,
    input  logic        [    LIST_MAX-1:0][    LLR_W-2:0]            least_abs,
    input  logic        [    LIST_MAX-1:0]                           parity,
    input  logic        [    LIST_MAX-1:0][    LLR_W-2:0]            parity_abs,
    output logic        [  PASS_PATHS-1:0][ PE_COUNT-1:0]            beta,
    output logic                                                     copy_valid,
    output logic        [    LIST_MAX-1:0][   PATH_W-1:0]            copy_parent,
    output logic        [    LIST_MAX-1:0]                           live,
    output logic                                                     bits_valid,
    output logic        [    LIST_MAX-1:0][   PATH_W-1:0]            bits_parent,
    output logic        [    LIST_MAX-1:0]                           bits_live,
    output logic                                                     bits_node_end,
    output logic        [             3:0]                           bits_count,
    output logic        [    LIST_MAX-1:0][          7:0]            bits_dbits,
    output logic        [    LIST_MAX-1:0][ METRIC_W-1:0]            bits_metric,
    output logic        [METRIC_ABS_W-1:0]                           bits_offset,
    input  logic                                                     all_failed,
    input  info_entry_t [   NODE_BITS-1:0]                           entry,
    output logic        [    LIST_MAX-1:0][    A_MAX-1:0]            payload
);

  ksc_core_ctl_if ctl ();
  ksc_core_node_if node ();
  ksc_core_path_if path ();
  ksc_core_bits_if bits ();
  ksc_core_info_if info ();
  ksc_core_final_if final_res ();

  assign ctl.init         = init;
  assign ctl.n_log        = n_log;
  assign ctl.pbch         = pbch;
  assign ctl.rnti_mask    = rnti_mask;
  assign ctl.crc_seed     = crc_seed;
  assign ctl.rnti         = rnti;
  assign ctl.et_en        = et_en;
  assign ctl.frozen       = frozen;
  assign ctl.list16       = list16;
  assign node.valid       = node_valid;
  assign node.kind        = node_kind;
  assign node.stage       = node_stage;
  assign node.leaf        = node_leaf;
  assign node.k0          = node_k0;
  assign node.cut         = node_cut;
  assign node_idle        = node.idle;
  assign node_done        = node.done;
  assign node_best        = node.best;
  assign path.step_valid  = step_valid;
  assign path.step_stage  = step_stage;
  assign path.step_beat   = step_beat;
  assign path.step_pass   = step_pass;
  assign path.pe_valid    = pe_valid;
  assign path.pe_gstep    = pe_gstep;
  assign path.pe_stage    = pe_stage;
  assign path.pe_pass     = pe_pass;
  assign path.alpha_valid = alpha_valid;
  assign path.alpha_first = alpha_first;
  assign path.alpha_pass  = alpha_pass;
  assign path.neg_sum     = neg_sum;
  assign path.pos_sum     = pos_sum;
  assign path.hard        = hard;
  assign path.order       = order;
  assign path.order_abs   = order_abs;
  assign path.least_abs   = least_abs;
  assign path.parity      = parity;
  assign path.parity_abs  = parity_abs;
  assign beta             = path.beta;
  assign copy_valid       = path.copy_valid;
  assign copy_parent      = path.copy_parent;
  assign live             = path.live;
  assign bits_valid       = bits.valid;
  assign bits_parent      = bits.parent;
  assign bits_live        = bits.live;
  assign bits_node_end    = bits.node_end;
  assign bits_count       = bits.count;
  assign bits_dbits       = bits.dbits;
  assign bits_metric      = bits.metric;
  assign bits_offset      = bits.offset;
  assign bits.all_failed  = all_failed;
  assign info.entry       = entry;
  assign payload          = final_res.payload;

  // Size limits of the special node types
  function automatic logic size_ok(input node_e kind, input logic [N_LOG_W-1:0] stage);
    case (kind)
      NODE_RATE1: return stage <= N_LOG_W'($clog2(RATE1_MAX));
      NODE_REP:   return (stage >= N_LOG_W'(1)) && (stage <= N_LOG_W'($clog2(REP_MAX)));
      NODE_SPC:   return (stage >= N_LOG_W'(2)) && (stage <= N_LOG_W'($clog2(SPC_MAX)));
      default:    return 1'b1;
    endcase
  endfunction

  // The tree controller keeps every node within these limits, which a proof can take as given
  // with NODE_SIZES set, once the tree controller is proved to keep to them
  if (NODE_SIZES) begin : g_node_sizes
    always_comb begin
      assume (!node_valid || size_ok(node_kind, node_stage));
    end
  end

  ksc_path_mgr u_path_mgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl      (ctl),
      .node     (node),
      .path     (path),
      .bits     (bits),
      .info     (info),
      .final_res(final_res)
  );

endmodule
