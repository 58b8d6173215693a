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
  int                           cancel_delay;
  int                           release_delay;
  bit                           check_cycles;
  longint                       start_cycle;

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

  function string describe();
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
