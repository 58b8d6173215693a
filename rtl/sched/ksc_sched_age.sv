// ----------------------------------------------------------------------------
// ksc_sched_age.sv : arrival-order matrix with two oldest-first picks
// ----------------------------------------------------------------------------

module ksc_sched_age
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       alloc,
    input  entry_idx_t alloc_idx,
    input  entry_vec_t req_a,
    output entry_vec_t grant_a,
    input  entry_vec_t req_b,
    output entry_vec_t grant_b
);

  // ==========================================================================
  // Matrix
  // ==========================================================================

  // Only i < j is stored. older_q[i][j] is set when entry i arrived before entry j.
  logic [TABLE_DEPTH-1:0][TABLE_DEPTH-1:0] older_q;
  logic [TABLE_DEPTH-1:0][TABLE_DEPTH-1:0] older_next;
  logic [TABLE_DEPTH-1:0][TABLE_DEPTH-1:0] older;

  always_comb begin
    older_next = '0;
    for (int i = 0; i < TABLE_DEPTH; i++) begin
      for (int j = i + 1; j < TABLE_DEPTH; j++) begin
        older_next[i][j] = older_q[i][j];
        if (alloc && (entry_idx_t'(i) == alloc_idx)) older_next[i][j] = 1'b0;
        if (alloc && (entry_idx_t'(j) == alloc_idx)) older_next[i][j] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      older_q <= older_next;
    end
  end

  always_comb begin
    older = '0;
    for (int i = 0; i < TABLE_DEPTH; i++) begin
      for (int j = i + 1; j < TABLE_DEPTH; j++) begin
        older[i][j] = older_q[i][j];
        older[j][i] = !older_q[i][j];
      end
    end
  end

  // ==========================================================================
  // Picks
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < TABLE_DEPTH; i++) begin
      logic beaten_a;
      logic beaten_b;
      beaten_a = 1'b0;
      beaten_b = 1'b0;
      for (int j = 0; j < TABLE_DEPTH; j++) begin
        if (j != i) begin
          beaten_a |= req_a[j] && older[j][i];
          beaten_b |= req_b[j] && older[j][i];
        end
      end
      grant_a[i] = req_a[i] && !beaten_a;
      grant_b[i] = req_b[i] && !beaten_b;
    end
  end

endmodule
