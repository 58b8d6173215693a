// ----------------------------------------------------------------------------
// ksc_pay_order_chk.sv : UCI payload streams against their records
// ----------------------------------------------------------------------------

module ksc_pay_order_chk
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
#(
    parameter  int NUM_CORES = MAX_CORES,
    localparam int BUFFER_W  = $clog2(REC_WRITES_OUT),
    localparam int STREAM_W  = 2
) (
    input logic clk,
    input logic rst_n,

    // results the retire stage takes from the cores
    input logic                          accept,
    input logic        [     CORE_W-1:0] accept_core,
    input logic                          absorb,
    input logic        [     CORE_W-1:0] absorb_core,
    input logic        [  NUM_CORES-1:0] res_valid,
    input logic        [  NUM_CORES-1:0] res_ready,
    input dec_status_e [  NUM_CORES-1:0] res_status,
    input entry_vec_t  [  NUM_CORES-1:0] head_members,
    input cand_t       [TABLE_DEPTH-1:0] cand,

    // record hand-off
    input logic                      rec_valid,
    input logic                      rec_ready,
    input logic                      rec_uci,
    input logic       [STREAM_W-1:0] rec_pay_streams,
    input entry_idx_t                rec_idx,

    // writer record buffer and payload streams
    input logic [ BUFFER_W-1:0] alloc_entry,
    input logic [ BUFFER_W-1:0] prep_entry,
    input logic [   CORE_W-1:0] prep_core,
    input logic [ STREAM_W-1:0] prep_streams,
    input logic                 join_start,
    input logic                 free,
    input logic [NUM_CORES-1:0] stream_valid,
    input logic [NUM_CORES-1:0] stream_ready,
    input logic [NUM_CORES-1:0] stream_last
);

  // Stream k of a core belongs to the k-th UCI result with status DEC_DONE that the retire stage
  // takes from that core. A full result is released (res_ready) only after its record has been
  // handed off, so a result is counted when it is taken (accept or absorb), ahead of its record.
  localparam int DEPTH = 8;
  localparam int FIFO_W = $clog2(DEPTH);
  localparam int COUNT_W = 8;

  // ==========================================================================
  // Results taken
  // ==========================================================================

  logic                    take;
  logic       [CORE_W-1:0] take_core;
  entry_idx_t              take_idx;
  logic                    take_stream;

  // The index read from a group of several members names a member only by chance, and then a
  // DCI one, because a UCI group has exactly one member.
  assign take = accept || absorb;
  assign take_core = absorb ? absorb_core : accept_core;
  assign take_idx = onehot_index(head_members[take_core]);

  assign take_stream = take && head_members[take_core][take_idx] && cand[take_idx].uci &&
      (res_status[take_core] == DEC_DONE);

  // ==========================================================================
  // Stream names per core
  // ==========================================================================

  entry_idx_t [NUM_CORES-1:0][  DEPTH-1:0] name_q;
  logic       [NUM_CORES-1:0][COUNT_W-1:0] named_q;
  logic       [NUM_CORES-1:0][COUNT_W-1:0] ended_q;
  logic       [NUM_CORES-1:0][COUNT_W-1:0] released_q;
  logic       [NUM_CORES-1:0]              taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      named_q    <= '0;
      ended_q    <= '0;
      released_q <= '0;
      taken_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (take_stream && (take_core == CORE_W'(c))) begin
          name_q[c][named_q[c][FIFO_W-1:0]] <= take_idx;
          named_q[c]                        <= named_q[c] + 1'b1;
        end
        if (stream_valid[c] && stream_ready[c] && stream_last[c]) ended_q[c] <= ended_q[c] + 1'b1;
        if (free && (prep_core == CORE_W'(c))) begin
          released_q[c] <= released_q[c] + COUNT_W'(prep_streams);
        end
        if (res_valid[c] && res_ready[c]) taken_q[c] <= 1'b0;
        else if (take && (take_core == CORE_W'(c))) taken_q[c] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Streams owed per table entry and records in the writer
  // ==========================================================================

  logic       [   TABLE_DEPTH-1:0][STREAM_W-1:0] owed_q;
  entry_idx_t [REC_WRITES_OUT-1:0]               record_idx_q;
  logic       [REC_WRITES_OUT-1:0]               record_known_q;
  logic       [      STREAM_W-1:0]               rec_streams;

  assign rec_streams = rec_uci ? rec_pay_streams : '0;

  // The count restarts at the entry's record, which follows every result of the entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q         <= '0;
      record_known_q <= '0;
    end else begin
      if (take_stream) owed_q[take_idx] <= owed_q[take_idx] + 1'b1;
      if (rec_valid && rec_ready) begin
        owed_q[rec_idx]             <= '0;
        record_idx_q[alloc_entry]   <= rec_idx;
        record_known_q[alloc_entry] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Streams of the record being prepared
  // ==========================================================================

  // The record takes the oldest streams of its core that are not yet released
  logic       [COUNT_W-1:0] prep_named;
  logic       [COUNT_W-1:0] prep_ended;
  logic                     prep_in;
  logic                     prep_owned;
  entry_idx_t               prep_idx;
  entry_idx_t               prep_stray;

  always_comb begin
    prep_named = named_q[prep_core] - released_q[prep_core];
    prep_ended = ended_q[prep_core] - released_q[prep_core];
    prep_idx   = record_idx_q[prep_entry];
    prep_owned = 1'b1;
    prep_stray = prep_idx;
    for (int s = (1 << STREAM_W) - 2; s >= 0; s--) begin
      logic [FIFO_W-1:0] slot;
      slot = FIFO_W'(released_q[prep_core]) + FIFO_W'(s);
      if ((s < prep_streams) && (name_q[prep_core][slot] != prep_idx)) begin
        prep_owned = 1'b0;
        prep_stray = name_q[prep_core][slot];
      end
    end
    prep_in = record_known_q[prep_entry] && (COUNT_W'(prep_streams) <= prep_named) &&
        (COUNT_W'(prep_streams) <= prep_ended);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A record's stream count is the number of its entry's UCI decodes that ended in DEC_DONE
  a_record_streams :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_ready |-> rec_streams == owed_q[rec_idx])
  else $error("entry %0d: record owes %0d streams", $sampled(rec_idx), $sampled(rec_streams));

  // Every stream that a join or a release takes has ended and is named by a taken result
  a_streams_named :
  assert property (@(posedge clk) disable iff (!rst_n) join_start || free |-> prep_in)
  else $error("entry %0d: %0d streams not named", $sampled(prep_idx), $sampled(prep_streams));

  // Each of them is named for the record's own entry
  a_streams_owned :
  assert property (@(posedge clk) disable iff (!rst_n) join_start || free |-> prep_owned)
  else $error("entry %0d takes a stream of entry %0d", $sampled(prep_idx), $sampled(prep_stray));

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> res_valid[take_core] && !taken_q[take_core]);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic signed [COUNT_W-1:0] unnamed;
    logic                      pending;

    assign unnamed = $signed(ended_q[c] - named_q[c]);
    assign pending = res_valid[c] && !taken_q[c];

    // A stream ends only for a result of its core, which may still wait to be taken
    a_stream_has_result :
    assert property (@(posedge clk) disable iff (!rst_n) unnamed <= $signed(COUNT_W'(pending)))
    else $error("core %0d: %0d streams ended beyond its results", c, $sampled(unnamed));

    a_name_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(named_q[c] - released_q[c]) <= COUNT_W'(DEPTH));
  end

endmodule
