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
  longint                       start_cycle;
  longint                       result_cycle;

  // transmitted word, when there is one and the channel is clean
  bit                           clean;
  int                           tx_index;
  bit                           tx_payload      [];

  // ==========================================================================
  // Expected outcome from the model
  // ==========================================================================

  dec_status_e                  status;
  model_rnti_t                  result          [NUM_RNTI ];
  bit                           found_payload   [LIST_SIZE] [];
  bit                           found_c         [LIST_SIZE] [];
  int                           cycles;
  int                           full_cycles;
  bit                           live            [LIST_SIZE];
  real                          metric          [LIST_SIZE];
  real                          offset;
  int                           spc_full_splits;
  int                           metric_ties;
  int                           sat_hits;
  bit                           uci_pass;
  int                           survivor;
  bit                           uci_payload     [];
  bit                           uci_c           [];

  function void predict(ksc_model_scl decoder);
    real chan_real[];
    chan_real = new[chan.size()];
    foreach (chan[i]) chan_real[i] = real'(chan[i]);
    decoder.fixed_point = 1;
    decoder.et_en       = et_en;
    decoder.group_mask  = rnti_mask;
    foreach (rnti_table[r]) decoder.rnti_table[r] = rnti_table[r];
    decoder.decode(code, chan_real);
    status      = decoder.status;
    cycles      = decoder.cycles;
    full_cycles = 0;
    foreach (decoder.schedule[i]) full_cycles += ksc_model_scl::op_cycles(decoder.schedule[i]);
    spc_full_splits = decoder.spc_full_splits;
    metric_ties     = decoder.metric_ties;
    sat_hits        = decoder.sat_hits;
    live            = decoder.live;
    metric          = decoder.metric;
    offset          = decoder.offset;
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
          "job %0d (%s) group %0d: UCI a=%0d K=%0d n_PC=%0d/%0d E=%0d N=%0d %s ET=%0d",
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
          et_en
      );
    return $sformatf(
        "job %0d (%s) group %0d: A=%0d K=%0d E=%0d N=%0d %s ET=%0d mask %04h",
        id,
        label,
        group,
        code.a,
        code.k,
        code.e,
        code.n,
        code.mode.name(),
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
