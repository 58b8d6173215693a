// ----------------------------------------------------------------------------
// ksc_core_psum.sv : partial-sum registers of the path slots
// ----------------------------------------------------------------------------

module ksc_core_psum
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  copy_valid,
    input  logic [   LIST_MAX-1:0][   PATH_W-1:0] copy_parent,
    input  logic                                  node_end,
    input  logic [    N_LOG_W-1:0]                node_stage,
    input  logic [      POS_W-1:0]                node_leaf,
    input  logic [   LIST_MAX-1:0][NODE_WORD-1:0] node_word,
    input  logic                                  clear,
    input  logic [    N_LOG_W-1:0]                clear_stage,
    input  logic                                  clear_pass,
    input  logic                                  read_valid,
    input  logic [    N_LOG_W-1:0]                read_stage,
    input  logic [STEP_BEAT_W-1:0]                read_beat,
    input  logic                                  read_pass,
    output logic [ PASS_PATHS-1:0][ PE_COUNT-1:0] beta
);

  localparam int WORD_LOG = $clog2(NODE_WORD);

  logic [STAGES-1:0][PASS_PATHS-1:0][PE_COUNT-1:0] stage_beta;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int SIZE = 1 << s;
    localparam int BEATS = (SIZE + PE_COUNT - 1) / PE_COUNT;
    localparam int PE_LANES = (SIZE < PE_COUNT) ? SIZE : PE_COUNT;
    localparam int TOP = (s < WORD_LOG) ? s : WORD_LOG;
    localparam int BLOCK_MASK = SIZE - 1;

    logic [LIST_MAX-1:0][SIZE-1:0] part_q;
    logic [LIST_MAX-1:0][SIZE-1:0] part_next;
    logic [LIST_MAX-1:0][SIZE-1:0] gain;

    // Block c gains the word of block b when (c AND NOT b) is zero
    always_comb begin
      for (int l = 0; l < LIST_MAX; l++) begin
        for (int j = 0; j < SIZE; j++) begin
          gain[l][j] = 1'b0;
          for (int t = 0; t <= TOP; t++) begin
            if (node_stage == N_LOG_W'(t)) begin
              gain[l][j] = (((j >> t) & ~((int'(node_leaf) & BLOCK_MASK) >> t)) == 0) && node_word[l][j%(1<<t)];
            end
          end
        end
      end
    end

    // Copy, node word into every stage above, clear of the pass in the PE cycle
    always_comb begin
      for (int l = 0; l < LIST_MAX; l++) begin
        part_next[l] = copy_valid ? part_q[copy_parent[l]] : part_q[l];
        if (copy_valid && node_end && (node_stage <= N_LOG_W'(s)))
          part_next[l] = part_next[l] ^ gain[l];
        if (clear && (clear_stage == N_LOG_W'(s)) && (clear_pass == (l >= PASS_PATHS)))
          part_next[l] = '0;
      end
    end

    always_ff @(posedge clk) begin
      part_q <= part_next;
    end

    // beta is read from the next state, because a node can finish in the read cycle
    always_comb begin
      stage_beta[s] = '0;
      for (int l = 0; l < PASS_PATHS; l++) begin
        for (int b = 0; b < BEATS; b++) begin
          if (read_beat == STEP_BEAT_W'(b)) begin
            for (int i = 0; i < PE_LANES; i++) begin
              stage_beta[s][l][i] = read_pass ? part_next[PASS_PATHS+l][PE_COUNT*b+i] :
                  part_next[l][PE_COUNT*b+i];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      beta <= '0;
      for (int s = 0; s < STAGES; s++) begin
        if (read_stage == N_LOG_W'(s)) beta <= stage_beta[s];
      end
    end
  end

endmodule
