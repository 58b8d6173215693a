// ----------------------------------------------------------------------------
// ksc_core_uci_path.sv : parity-check registers and decided bits per path
// ----------------------------------------------------------------------------

module ksc_core_uci_path
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   init,
    input  logic                                   uci,
    input  logic                                   rotate,
    input  logic  [             1:0]               rotate_stage,
    input  logic                                   copy_valid,
    input  logic  [    LIST_MAX-1:0][   PATH_W-1:0] copy_parent,
    input  logic                                   node_end,
    input  node_e                                  node_kind,
    input  logic  [     N_LOG_W-1:0]               node_stage,
    input  logic  [    LIST_MAX-1:0][NODE_BITS-1:0] node_word,
    input  logic                                   bits_valid,
    input  logic  [    LIST_MAX-1:0][   PATH_W-1:0] bits_parent,
    input  logic  [NODE_COUNT_W-1:0]               bits_count,
    input  logic  [    LIST_MAX-1:0][NODE_BITS-1:0] bits,
    input  logic  [         K_W-1:0]               bits_k0,
    output logic  [    LIST_MAX-1:0][ PC_REG_W-1:0] parity,
    output logic  [    LIST_MAX-1:0][ UCI_BITS-1:0] decided
);

  // ==========================================================================
  // Parity-check register
  // ==========================================================================

  // Node update as one XOR network per node size. Leaf i of S ends in y[(i - S + 1) mod 5], and
  // a repetition node has only its last leaf set.
  function automatic logic [PC_REG_W-1:0] node_update(
      input logic [PC_REG_W-1:0] y, input node_e kind, input logic [N_LOG_W-1:0] stage,
      input logic [NODE_BITS-1:0] word);
    logic [ PC_REG_W-1:0] result;
    logic [NODE_BITS-1:0] u;
    result = pc_rotate(y, pc_turns(stage[1:0]));
    if (kind == NODE_REP) begin
      result[0] = result[0] ^ word[0];
    end else begin
      for (int s = 0; s <= NODE_POS_W; s++) begin
        if (stage == N_LOG_W'(s)) begin
          u = polar8(word & NODE_BITS'((1 << (1 << s)) - 1));
          for (int i = 0; i < (1 << s); i++) begin
            result[(i-(1<<s)+1+PC_REG_W*NODE_BITS)%PC_REG_W] ^= u[i];
          end
        end
      end
    end
    return result;
  endfunction

  logic [LIST_MAX-1:0][PC_REG_W-1:0] parity_q;

  // Only slot 0 is live after init, and every other slot is filled by a copy
  always_ff @(posedge clk) begin
    if (init) begin
      parity_q <= '0;
    end else if (copy_valid) begin
      for (int t = 0; t < LIST_MAX; t++) begin
        logic [PC_REG_W-1:0] y;
        y = parity_q[copy_parent[t]];
        if (node_end) y = node_update(y, node_kind, node_stage, node_word[t]);
        parity_q[t] <= y;
      end
    end else if (rotate) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        parity_q[l] <= pc_rotate(parity_q[l], pc_turns(rotate_stage));
      end
    end
  end

  assign parity = parity_q;

  // ==========================================================================
  // Decided bits
  // ==========================================================================

  // Bit k lies in bank k mod 8 and row k / 8, so a node writes at most one bit per bank
  logic [NODE_BITS-1:0]                    bank_on;
  logic [NODE_BITS-1:0][DECIDED_ROW_W-1:0] bank_row;
  logic [ LIST_MAX-1:0][    NODE_BITS-1:0] bank_bit;
  logic [ LIST_MAX-1:0][     UCI_BITS-1:0] decided_q;

  always_comb begin
    logic [NODE_POS_W-1:0] shift;
    logic [NODE_POS_W-1:0] e;
    shift = bits_k0[NODE_POS_W-1:0];
    for (int b = 0; b < NODE_BITS; b++) begin
      e           = NODE_POS_W'(b) - shift;
      bank_on[b]  = NODE_COUNT_W'(e) < bits_count;
      bank_row[b] = bits_k0[K_W-1:NODE_POS_W] + DECIDED_ROW_W'(NODE_POS_W'(b) < shift);
      for (int t = 0; t < LIST_MAX; t++) bank_bit[t][b] = bits[t][e];
    end
  end

  logic [UCI_BITS-1:0]               hit;
  logic [LIST_MAX-1:0][UCI_BITS-1:0] decided_next;

  always_comb begin
    for (int i = 0; i < UCI_BITS; i++) begin
      hit[i] = bank_on[i%NODE_BITS] && (bank_row[i%NODE_BITS] == DECIDED_ROW_W'(i / NODE_BITS));
    end
    for (int t = 0; t < LIST_MAX; t++) begin
      decided_next[t] = decided_q[bits_parent[t]];
      for (int i = 0; i < UCI_BITS; i++) begin
        if (hit[i]) decided_next[t][i] = bank_bit[t][i%NODE_BITS];
      end
    end
  end

  // Only the UCI payload stream reads the store, so DCI and PBCH decodes leave it untouched
  always_ff @(posedge clk) begin
    if (init && uci) begin
      decided_q[0] <= '0;
    end else if (bits_valid && uci) begin
      decided_q <= decided_next;
    end
  end

  assign decided = decided_q;

endmodule
