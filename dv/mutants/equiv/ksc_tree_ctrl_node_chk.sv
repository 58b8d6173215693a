// ----------------------------------------------------------------------------
// ksc_tree_ctrl_node_chk.sv : node sizes of the walk
// ----------------------------------------------------------------------------

module ksc_tree_ctrl_node_chk
  import ksc_pkg::*;
(
    input logic                walk_run,
    input node_e               cur_type,
    input logic  [N_LOG_W-1:0] cur_stage,
    input logic                node_valid,
    input node_e               node_kind,
    input logic  [N_LOG_W-1:0] node_stage
);

  // Size limits of the special node types
  function automatic logic size_ok(input node_e kind, input logic [N_LOG_W-1:0] stage);
    case (kind)
      NODE_RATE1: return stage <= N_LOG_W'($clog2(RATE1_MAX));
      NODE_REP:   return (stage >= N_LOG_W'(1)) && (stage <= N_LOG_W'($clog2(REP_MAX)));
      NODE_SPC:   return (stage >= N_LOG_W'(2)) && (stage <= N_LOG_W'($clog2(SPC_MAX)));
      default:    return 1'b1;
    endcase
  endfunction

  // The walk's own type and stage keep to the limits as well, which makes the node check
  // inductive
  always_comb begin
    assert (!walk_run || size_ok(cur_type, cur_stage));
    assert (!node_valid || size_ok(node_kind, node_stage));
  end

endmodule

bind ksc_tree_ctrl ksc_tree_ctrl_node_chk u_node_chk (
    .walk_run  (state_q == WALK_RUN),
    .cur_type  (cur_type_q),
    .cur_stage (cur_stage_q),
    .node_valid(node.valid),
    .node_kind (node.kind),
    .node_stage(node.stage)
);
