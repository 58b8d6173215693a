// ----------------------------------------------------------------------------
// ksc_result_payload.sv : UCI payload buffers and segment join
// ----------------------------------------------------------------------------

module ksc_result_payload
  import ksc_pkg::*;
#(
    parameter  int NUM_CORES  = MAX_CORES,
    localparam int SEG_BEATS  = 7,
    localparam int PAY_BEAT_W = $clog2(2 * SEG_BEATS),
    localparam int STREAM_W   = 2
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            running,
           ksc_pay_if.writer                                pay         [NUM_CORES],
    // streams owed by the oldest open UCI record of each core, and streams held
    input  logic             [ NUM_CORES-1:0][STREAM_W-1:0] owed,
    output logic             [ NUM_CORES-1:0][STREAM_W-1:0] held,
    // join of the UCI being prepared
    input  logic                                            join_start,
    input  logic             [    CORE_W-1:0]               core,
    input  logic             [   UCI_A_W-1:0]               a,
    input  logic                                            two_segments,
    output logic                                            join_valid,
    output logic             [PAY_BEAT_W-1:0]               join_beat,
    output logic             [AXI_DATA_W-1:0]               join_data,
    output logic                                            join_done,
    // burst read and release
    input  logic             [PAY_BEAT_W-1:0]               read_beat,
    output logic             [AXI_DATA_W-1:0]               read_data,
    input  logic                                            free
);

  localparam int LANE_W = $clog2(AXI_DATA_W);
  localparam int BUF_BEATS = 2 * SEG_BEATS;
  localparam int INDEX_W = PAY_BEAT_W + 1;

  typedef logic [BUF_BEATS-1:0][AXI_DATA_W-1:0] buffer_t;

  // Segment 0 fills beats 0 to 7 and segment 1 beats 7 to 13. A single segment can carry up to
  // 1,012 bits (8 beats), and it never shares the buffer with a second stream.
  function automatic logic [AXI_DATA_W-1:0] beat_of(input buffer_t buffer,
                                                    input logic [INDEX_W-1:0] index);
    logic [AXI_DATA_W-1:0] data;
    data = '0;
    for (int b = 0; b < BUF_BEATS; b++) begin
      if (index == INDEX_W'(b)) data = data | buffer[b];
    end
    return data;
  endfunction

  // ==========================================================================
  // Stream intake
  // ==========================================================================

  logic    [ NUM_CORES-1:0]                 stream_valid;
  logic    [ NUM_CORES-1:0]                 stream_ready;
  logic    [ NUM_CORES-1:0]                 stream_last;
  logic    [ NUM_CORES-1:0][AXI_DATA_W-1:0] stream_data;
  buffer_t [ NUM_CORES-1:0]                 buffer_q;
  logic    [ NUM_CORES-1:0][  STREAM_W-1:0] held_q;
  logic    [ NUM_CORES-1:0][PAY_BEAT_W-1:0] beat_q;
  logic    [ NUM_CORES-1:0]                 mid_q;
  logic    [ NUM_CORES-1:0]                 take;
  logic    [ NUM_CORES-1:0][   INDEX_W-1:0] put_index;
  logic    [ NUM_CORES-1:0]                 put_q;
  logic    [ NUM_CORES-1:0][ BUF_BEATS-1:0] put_hot_q;
  logic    [ NUM_CORES-1:0][AXI_DATA_W-1:0] put_data_q;

  logic                                     join_write;
  logic    [ BUF_BEATS-1:0]                 join_hot;
  logic    [ NUM_CORES-1:0]                 join_core_q;
  logic    [AXI_DATA_W-1:0]                 join_out;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    // A new stream is taken while the buffer is empty or the oldest open record owes it one
    assign stream_ready[c] = running && (mid_q[c] || (held_q[c] == '0) || (held_q[c] < owed[c]));
    assign stream_valid[c] = pay[c].valid;
    assign stream_last[c] = pay[c].last;
    assign stream_data[c] = pay[c].data;
    assign pay[c].ready = stream_ready[c];
    assign take[c] = stream_valid[c] && stream_ready[c];
    assign put_index[c] = ((held_q[c] != '0) ? INDEX_W'(SEG_BEATS) : '0) + INDEX_W'(beat_q[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[c] <= '0;
        beat_q[c] <= '0;
        mid_q[c]  <= 1'b0;
      end else if (free && (core == CORE_W'(c))) begin
        held_q[c] <= '0;
      end else if (take[c]) begin
        if (stream_last[c]) begin
          held_q[c] <= held_q[c] + STREAM_W'(1);
          beat_q[c] <= '0;
          mid_q[c]  <= 1'b0;
        end else begin
          beat_q[c] <= beat_q[c] + PAY_BEAT_W'(1);
          mid_q[c]  <= 1'b1;
        end
      end
    end

    // A taken beat is written into the buffer a cycle later, to keep the handshake, which
    // depends on the record pointers, off the enables of the buffer. held_q counts the last take
    // a cycle after it, and the join reads a cycle after its start, when the beat is in.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        put_q[c] <= 1'b0;
      end else begin
        put_q[c] <= take[c];
      end
    end

    always_ff @(posedge clk) begin
      put_data_q[c] <= stream_data[c];
      for (int b = 0; b < BUF_BEATS; b++) begin
        put_hot_q[c][b] <= put_index[c] == INDEX_W'(b);
      end
    end

    always_ff @(posedge clk) begin
      for (int b = 0; b < BUF_BEATS; b++) begin
        if (join_write && join_core_q[c] && join_hot[b]) begin
          buffer_q[c][b] <= join_out;
        end else if (put_q[c] && put_hot_q[c][b]) begin
          buffer_q[c][b] <= put_data_q[c];
        end
      end
    end

    assign held[c] = held_q[c];
  end

  // ==========================================================================
  // Join
  // ==========================================================================

  // Beat k of the joined payload a_0 .. a_(A-1) is written back over beat k of the buffer. Step k
  // selects its beats in one cycle and shifts and writes them in the next. The reads of step k lie
  // at beat k or above and the write of step k - 1 lands at beat k - 1, so no step reads a beat
  // that an earlier step has overwritten.
  typedef enum logic {
    JOIN_IDLE,
    JOIN_RUN
  } join_state_e;

  join_state_e                  join_state_q;
  logic        [   INDEX_W-1:0] step_q;
  logic        [   INDEX_W-1:0] last_q;
  logic        [   INDEX_W-1:0] split_beat_q;
  logic        [   INDEX_W-1:0] end_beat_q;
  logic                         filler_q;
  logic        [AXI_DATA_W-1:0] split_mask_q;
  logic        [AXI_DATA_W-1:0] end_mask_q;
  logic        [    LANE_W-1:0] shift_q;
  logic        [ BUF_BEATS-1:0] step_hot_q;
  logic        [ BUF_BEATS-1:0] tail_hot_q;
  logic        [ BUF_BEATS-1:0] head_hot_q;

  // Segment 0 supplies the first d bits (d = floor(A/2) of two segments, else A), skipping the
  // filler bit of an odd A
  logic        [   UCI_A_W-1:0] first_bits;
  logic        [   UCI_A_W-1:0] beats_rounded;
  logic        [   INDEX_W-1:0] beats;
  logic        [   INDEX_W-1:0] tail_index;
  logic        [   INDEX_W-1:0] head_index;

  // Segment 1 beat j lies at buffer beat 7 + j, and step k takes its beats k - q - 1 and k - q.
  // On a beat boundary (no lane split) both halves of the pair take beat k - q.
  always_comb begin
    first_bits    = two_segments ? (a >> 1) : a;
    beats_rounded = (a + UCI_A_W'(AXI_DATA_W - 1)) >> LANE_W;
    beats         = (beats_rounded < UCI_A_W'(2)) ? INDEX_W'(2) : INDEX_W'(beats_rounded);
    head_index    = INDEX_W'(SEG_BEATS) - INDEX_W'(first_bits >> LANE_W);
    tail_index    = (first_bits[LANE_W-1:0] == '0) ? head_index : head_index - INDEX_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_state_q <= JOIN_IDLE;
      step_q       <= '0;
    end else begin
      unique case (join_state_q)
        JOIN_IDLE: begin
          if (join_start) join_state_q <= JOIN_RUN;
          step_q <= '0;
        end
        JOIN_RUN: begin
          step_q <= step_q + INDEX_W'(1);
          if (step_q == last_q) join_state_q <= JOIN_IDLE;
        end
        default: join_state_q <= JOIN_IDLE;
      endcase
    end
  end

  // The set-up follows the record being prepared while no join runs, so that the first step can
  // follow join_start at once.
  always_ff @(posedge clk) begin
    if (join_state_q == JOIN_IDLE) begin
      last_q       <= beats - INDEX_W'(1);
      split_beat_q <= INDEX_W'(first_bits >> LANE_W);
      end_beat_q   <= INDEX_W'(a >> LANE_W);
      filler_q     <= two_segments && a[0];
      shift_q      <= LANE_W'(AXI_DATA_W) - first_bits[LANE_W-1:0];
      for (int c = 0; c < NUM_CORES; c++) join_core_q[c] <= core == CORE_W'(c);
      for (int b = 0; b < BUF_BEATS; b++) begin
        step_hot_q[b] <= b == 0;
        tail_hot_q[b] <= tail_index == INDEX_W'(b);
        head_hot_q[b] <= head_index == INDEX_W'(b);
      end
      for (int j = 0; j < AXI_DATA_W; j++) begin
        split_mask_q[j] <= LANE_W'(j) < first_bits[LANE_W-1:0];
        end_mask_q[j]   <= LANE_W'(j) < a[LANE_W-1:0];
      end
    end else if (join_state_q == JOIN_RUN) begin
      step_hot_q <= step_hot_q << 1;
      tail_hot_q <= tail_hot_q << 1;
      head_hot_q <= head_hot_q << 1;
    end
  end

  // Select stage
  logic [   NUM_CORES-1:0][AXI_DATA_W-1:0] core_step;
  logic [   NUM_CORES-1:0][AXI_DATA_W-1:0] core_tail;
  logic [   NUM_CORES-1:0][AXI_DATA_W-1:0] core_head;
  logic [   NUM_CORES-1:0]                 core_next;
  logic [    AXI_DATA_W:0]                 first_pair;
  logic [2*AXI_DATA_W-1:0]                 second_pair;
  logic [  AXI_DATA_W-1:0]                 first_part;
  logic [  AXI_DATA_W-1:0]                 from_first;
  logic [  AXI_DATA_W-1:0]                 in_payload;

  always_comb begin
    core_step = '0;
    core_tail = '0;
    core_head = '0;
    core_next = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int b = 0; b < BUF_BEATS; b++) begin
        if (step_hot_q[b]) core_step[c] = core_step[c] | buffer_q[c][b];
        if (tail_hot_q[b]) core_tail[c] = core_tail[c] | buffer_q[c][b];
        if (head_hot_q[b]) core_head[c] = core_head[c] | buffer_q[c][b];
      end
      for (int b = 1; b < BUF_BEATS; b++) begin
        if (step_hot_q[b-1]) core_next[c] = core_next[c] | buffer_q[c][b][0];
      end
    end

    first_pair  = '0;
    second_pair = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (join_core_q[c]) begin
        first_pair  = first_pair | {core_next[c], core_step[c]};
        second_pair = second_pair | {core_head[c], core_tail[c]};
      end
    end
    first_part = filler_q ? first_pair[AXI_DATA_W:1] : first_pair[AXI_DATA_W-1:0];

    for (int j = 0; j < AXI_DATA_W; j++) begin
      from_first[j] = (step_q < split_beat_q) || ((step_q == split_beat_q) && split_mask_q[j]);
      in_payload[j] = (step_q < end_beat_q) || ((step_q == end_beat_q) && end_mask_q[j]);
    end
  end

  logic                    write_q;
  logic                    write_last_q;
  logic [  PAY_BEAT_W-1:0] write_step_q;
  logic [   BUF_BEATS-1:0] write_hot_q;
  logic [  AXI_DATA_W-1:0] first_q;
  logic [  AXI_DATA_W-1:0] second_mask_q;
  logic [2*AXI_DATA_W-1:0] second_pair_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= join_state_q == JOIN_RUN;
    end
  end

  always_ff @(posedge clk) begin
    if (join_state_q == JOIN_RUN) begin
      write_last_q  <= step_q == last_q;
      write_step_q  <= PAY_BEAT_W'(step_q);
      write_hot_q   <= step_hot_q;
      first_q       <= from_first & first_part;
      second_mask_q <= ~from_first & in_payload;
      second_pair_q <= second_pair;
    end
  end

  // Shift and write stage
  logic [AXI_DATA_W-1:0] second_part;

  always_comb begin
    second_part = AXI_DATA_W'(second_pair_q >> shift_q);
    join_out    = first_q | (second_mask_q & second_part);
  end

  assign join_write = write_q;
  assign join_hot   = write_hot_q;
  assign join_valid = write_q;
  assign join_beat  = write_step_q;
  assign join_data  = join_out;
  assign join_done  = write_q && write_last_q;

  // ==========================================================================
  // Burst read
  // ==========================================================================

  // The core select of the join still holds, because the record does not change between its join
  // and its slot burst.
  always_comb begin
    read_data = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (join_core_q[c]) read_data = read_data | beat_of(buffer_q[c], INDEX_W'(read_beat));
    end
  end

endmodule
