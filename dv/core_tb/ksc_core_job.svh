// ----------------------------------------------------------------------------
// ksc_core_job.svh : one core decode with its expected outcome
// ----------------------------------------------------------------------------

class ksc_core_job;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int                           id;
  string                        label;
  int                           group;
  int                           ctx;
  bit                           et_en;
  bit                           list16;
  ksc_model_code                code;
  int                           chan            [];
  logic          [NUM_RNTI-1:0] rnti_mask;
  logic          [  RNTI_W-1:0] rnti_table      [NUM_RNTI ];
  bit                           cancel;
  bit                           late_cancel;
  int                           cancel_delay;
  int                           release_delay;
  bit                           check_cycles;
  int                           budget;
  int                           released_cycles;
  longint                       start_cycle;
  longint                       result_cycle;

  // transmitted word, when there is one and the channel is clean
  bit                           zero_channel;
  bit                           clean;
  int                           tx_index;
  bit                           tx_payload      [];

  // ==========================================================================
  // Expected outcome from the model
  // ==========================================================================

  dec_status_e                  status;
  model_rnti_t                  result          [NUM_RNTI ];
  bit                           found_payload   [LIST_MAX ] [];
  bit                           found_c         [LIST_MAX ] [];
  int                           cycles;
  int                           cost_cycles;
  int                           spc_full_splits;
  int                           rate1_full_splits;
  int                           metric_ties;
  int                           sat_hits;
  int                           filled_splits;
  int                           copy_read_nodes;
  bit                           predicted;
  bit                           uci_pass;
  int                           survivor;
  bit                           uci_payload     [];
  bit                           uci_c           [];

  function int list_size();
    return list16 ? LIST_LONG : LIST_SHORT;
  endfunction

  // With every channel LLR zero, every penalty is zero and the list fills after log2(L) splits.
  // From then on every split of a rate-1 or SPC node is full, all 2L candidates tie, and the L
  // lowest candidates survive, so slots L/2 .. L-1 take copies that the next split reads.
  function void count_filled_splits(ksc_model_scl decoder);
    int splits = 0;
    int fill = $clog2(list_size());
    filled_splits   = 0;
    copy_read_nodes = 0;
    foreach (decoder.schedule[i]) begin
      sched_op_t op = decoder.schedule[i];
      int        size = 1 << op.stage;
      int        node_splits = 0;
      if (op.op != OP_LEAF) continue;
      case (op.node)
        NODE_REP:   node_splits = 1;
        NODE_RATE1: node_splits = ksc_model_scl::rate1_splits(size, list_size());
        NODE_SPC:   node_splits = ksc_model_scl::spc_splits(size, list_size());
        default:    ;
      endcase
      if (op.node inside {NODE_RATE1, NODE_SPC}) begin
        int full = splits + node_splits - ((splits > fill) ? splits : fill);
        if (full > 0) filled_splits += (full < node_splits) ? full : node_splits;
        if (size == RATE1_MAX && splits >= fill && node_splits >= 2) copy_read_nodes++;
      end
      splits += node_splits;
    end
  endfunction

  function void predict(ksc_model_scl decoder);
    real chan_real[];
    chan_real = new[chan.size()];
    foreach (chan[i]) chan_real[i] = real'(chan[i]);
    decoder.fixed_point = 1;
    decoder.list_size   = list_size();
    code.list16         = list16;
    decoder.et_en       = et_en;
    decoder.group_mask  = rnti_mask;
    foreach (rnti_table[r]) decoder.rnti_table[r] = rnti_table[r];
    decoder.decode(code, chan_real);
    predicted         = 1;
    status            = decoder.status;
    cycles            = decoder.cycles;
    cost_cycles       = decoder.cost_cycles();
    spc_full_splits   = decoder.spc_full_splits;
    rate1_full_splits = decoder.rate1_full_splits;
    metric_ties       = decoder.metric_ties;
    sat_hits          = decoder.sat_hits;
    if (zero_channel) count_filled_splits(decoder);
    if (code.uci) begin
      uci_pass = decoder.uci_pass;
      survivor = decoder.survivor;
      decoder.payload(survivor, uci_payload);
      decoder.c_bits(survivor, uci_c);
    end
    foreach (result[r]) begin
      result[r] = decoder.result[r];
      if (result[r].found) begin
        bit bits[];
        decoder.payload(result[r].path, bits);
        found_payload[result[r].path] = bits;
        decoder.c_bits(result[r].path, bits);
        found_c[result[r].path] = bits;
      end
    end
  endfunction

  // Payload beat b of the survivor, zero past the last payload bit
  function logic [AXI_DATA_W-1:0] payload_beat(int b);
    logic [AXI_DATA_W-1:0] beat = '0;
    for (int i = 0; i < AXI_DATA_W; i++) begin
      if (b * AXI_DATA_W + i < uci_payload.size()) beat[i] = uci_payload[b*AXI_DATA_W+i];
    end
    return beat;
  endfunction

  function int payload_beats();
    return (code.a + AXI_DATA_W - 1) / AXI_DATA_W;
  endfunction

  function string describe();
    if (code.uci)
      return $sformatf(
          "job %0d (%s) group %0d: UCI a=%0d K=%0d n_PC=%0d/%0d E=%0d N=%0d %s L=%0d ET=%0d",
          id,
          label,
          group,
          code.a,
          code.k,
          code.n_pc,
          code.n_pc_wm,
          code.e,
          code.n,
          code.mode.name(),
          list_size(),
          et_en
      );
    return $sformatf(
        "job %0d (%s) group %0d: A=%0d K=%0d E=%0d N=%0d %s L=%0d ET=%0d mask %04h",
        id,
        label,
        group,
        code.a,
        code.k,
        code.e,
        code.n,
        code.mode.name(),
        list_size(),
        et_en,
        rnti_mask
    );
  endfunction

endclass

class ksc_core_stream;
  logic   [AXI_DATA_W-1:0] beats       [$];
  longint                  start_cycle;
  longint                  end_cycle;
endclass
