// ----------------------------------------------------------------------------
// tb_model.sv : self-tests and frame-file runs of the reference model
// ----------------------------------------------------------------------------

module tb_model;
  import ksc_pkg::*;
  import ksc_tables_pkg::*;
  import ksc_model_pkg::*;

  int errors = 0;
  int checks = 0;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void random_payload(ksc_model_rng rng, int a, ref bit bits[]);
    bits = new[a];
    foreach (bits[i]) bits[i] = rng.coin();
  endfunction

  function automatic void random_table(ksc_model_rng rng, logic [15:0] first,
                                       ref logic [15:0] table_out[NUM_RNTI]);
    table_out[0] = first;
    for (int r = 1; r < NUM_RNTI; r++) begin
      bit unique_value;
      do begin
        table_out[r] = 16'(rng.range(1, 16'hFFF0));
        unique_value = 1;
        for (int q = 0; q < r; q++) if (table_out[q] == table_out[r]) unique_value = 0;
      end while (!unique_value);
    end
  endfunction

  function automatic bit same_bits(const ref bit x[], const ref bit y[]);
    if (x.size() != y.size()) return 0;
    foreach (x[i]) if (x[i] != y[i]) return 0;
    return 1;
  endfunction

  // List invariants after a decode: nothing live past the list size, live paths distinct in
  // their decided bits, fixed-point metrics rebased and inside 0 .. 2047
  task automatic check_list(ksc_model_scl decoder, string name);
    int count = 0;
    int duplicates = 0;
    int smallest = -1;
    int outside = 0;
    foreach (decoder.live[l]) begin
      if (!decoder.live[l]) continue;
      count++;
      outside += (l >= decoder.list_size);
      if (decoder.fixed_point) begin
        if (decoder.metric[l] < 0.0 || decoder.metric[l] > real'(METRIC_MAX)) outside++;
        if (smallest < 0 || int'(decoder.metric[l]) < smallest) smallest = int'(decoder.metric[l]);
      end
      for (int m = 0; m < l; m++) begin
        bit same = 1;
        if (!decoder.live[m]) continue;
        for (int i = 0; i < decoder.info_count && same; i++)
          same = decoder.decided[l][i] == decoder.decided[m][i];
        duplicates += same;
      end
    end
    check(count >= 1 && count <= decoder.list_size && outside == 0 && duplicates == 0 &&
          (!decoder.fixed_point || (smallest == 0 && decoder.offset <= 65535.0)), $sformatf(
          "%s L=%0d: %0d live, %0d outside, %0d duplicate pairs, smallest metric %0d",
          name, decoder.list_size, count, outside, duplicates, smallest));
  endtask

  function automatic int live_count(ksc_model_scl decoder);
    int count = 0;
    foreach (decoder.live[l]) count += decoder.live[l];
    return count;
  endfunction

  // Decoded payload for RNTI index 0, or an empty array when not found
  function automatic bit decode_index0(ksc_model_scl decoder, ksc_model_code code,
                                       const ref real chan[], ref bit bits[]);
    decoder.decode(code, chan);
    if (!decoder.result[0].found) begin
      bits = new[0];
      return 0;
    end
    decoder.payload(decoder.result[0].path, bits);
    return 1;
  endfunction

  // ==========================================================================
  // Code construction
  // ==========================================================================

  task automatic test_construction();
    ksc_model_rng rng = new(11);
    int codes = 0;
    for (int al_log = 0; al_log <= AL_LOG_MAX; al_log++) begin
      for (int a = A_MIN; a <= A_MAX; a++) begin
        int e = CCE_LLRS << al_log;
        ksc_model_code code;
        logic [CRC_W-1:0] crc_columns;
        logic [CRC_W-1:0] crc_shift;
        bit payload[];
        int last_payload_use[CRC_W];
        if (a + CRC_W > e) continue;
        code = new(a, e);
        codes++;
        check(code.n_log == int'(code_n_log(K_W'(code.k), UCI_ER_W'(e), 1'b0)), $sformatf(
              "A=%0d E=%0d: n_log %0d, ksc_pkg gives %0d",
              a,
              e,
              code.n_log,
              code_n_log(
                  K_W'(code.k), UCI_ER_W'(e), 1'b0
              )
              ));
        if (code.mode != RM_REPEAT)
          check((code.mode == RM_PUNCTURE) == code_puncture(K_W'(code.k), UCI_ER_W'(e)), $sformatf(
                "A=%0d E=%0d: puncture choice differs from ksc_pkg", a, e));

        // every CRC bit comes after the payload bits its accumulator bit depends on
        foreach (last_payload_use[j]) last_payload_use[j] = -1;
        for (int index = 0; index < code.k; index++) begin
          if (!code.entry[index].is_crc) begin
            for (int j = 0; j < CRC_W; j++)
            if (code.entry[index].value[CRC_W-1-j]) last_payload_use[j] = index;
          end else begin
            int j = int'(code.entry[index].value[4:0]);
            check(last_payload_use[j] < index, $sformatf(
                  "A=%0d E=%0d: CRC bit %0d decided before its payload bits", a, e, j));
          end
        end

        // accumulator over the columns equals the shift-register CRC
        random_payload(rng, a, payload);
        crc_columns = code.seed;
        for (int i = 0; i < a; i++) if (payload[i]) crc_columns ^= CRC24C_XPOW[a+CRC_W-1-i];
        crc_shift = ksc_model_code::crc24c(payload, a, 1);
        check(crc_columns == crc_shift, $sformatf(
              "A=%0d: column CRC %06h, shift CRC %06h", a, crc_columns, crc_shift));
      end
    end
    $display("construction: %0d codes checked", codes);
  endtask

  // ==========================================================================
  // Noiseless frames: every decode finds the payload at metric 0
  // ==========================================================================

  task automatic test_noiseless(int count);
    ksc_model_rng rng = new(22);
    ksc_model_scl fixed_decoder = new;
    ksc_model_scl float_decoder = new;
    ksc_model_scl fixed16 = new;
    ksc_model_scl float16 = new;
    float_decoder.fixed_point = 0;
    float16.fixed_point = 0;
    fixed16.list_size = 16;
    float16.list_size = 16;
    for (int trial = 0; trial < count; trial++) begin
      int al_log = rng.range(0, AL_LOG_MAX);
      int e = CCE_LLRS << al_log;
      int a_top = (e - CRC_W < A_MAX) ? e - CRC_W : A_MAX;
      int a = rng.range(A_MIN, a_top);
      ksc_model_code code = new(a, e);
      logic [15:0] table_rnti[NUM_RNTI];
      bit payload[];
      bit coded[];
      bit decoded[];
      int llr[];
      real chan[];
      random_table(rng, 16'(rng.range(1, 16'hFFFF)), table_rnti);
      random_payload(rng, a, payload);
      code.encode(payload, table_rnti[0], coded);
      llr = new[e];
      foreach (coded[m]) llr[m] = coded[m] ? -8 : 8;
      code.recover_fixed(llr, chan);
      foreach (fixed_decoder.rnti_table[r]) begin
        fixed_decoder.rnti_table[r] = table_rnti[r];
        float_decoder.rnti_table[r] = table_rnti[r];
      end
      fixed_decoder.group_mask = 16'h000F;
      float_decoder.group_mask = 16'h000F;
      void'(decode_index0(fixed_decoder, code, chan, decoded));
      check(fixed_decoder.result[0].found && same_bits(decoded, payload
            ) && fixed_decoder.result[0].metric == 0.0 && fixed_decoder.status == DEC_DONE,
            $sformatf(
            "noiseless fixed A=%0d E=%0d N=%0d: found %0d metric %0.0f",
            a,
            e,
            code.n,
            fixed_decoder.result[0].found,
            fixed_decoder.result[0].metric
            ));
      void'(decode_index0(float_decoder, code, chan, decoded));
      check(float_decoder.result[0].found && same_bits(decoded, payload
            ) && float_decoder.result[0].metric == 0.0, $sformatf(
            "noiseless float A=%0d E=%0d N=%0d", a, e, code.n));

      // list size 16
      fixed16.rnti_table = table_rnti;
      float16.rnti_table = table_rnti;
      fixed16.group_mask = 16'h000F;
      float16.group_mask = 16'h000F;
      void'(decode_index0(fixed16, code, chan, decoded));
      check(fixed16.result[0].found && same_bits(decoded, payload) &&
            fixed16.result[0].metric == 0.0 && fixed16.status == DEC_DONE, $sformatf(
            "noiseless fixed L=16 A=%0d E=%0d N=%0d: found %0d metric %0.0f", a, e, code.n,
            fixed16.result[0].found, fixed16.result[0].metric));
      check_list(fixed16, $sformatf("noiseless A=%0d E=%0d", a, e));
      void'(decode_index0(float16, code, chan, decoded));
      check(float16.result[0].found && same_bits(decoded, payload) &&
            float16.result[0].metric == 0.0, $sformatf(
            "noiseless float L=16 A=%0d E=%0d N=%0d", a, e, code.n));
    end
    $display("noiseless: %0d frames at L = 8 and L = 16", count);

    // PBCH: no prefix, zero seed, all 24 CRC bits checked
    for (int trial = 0; trial < 8; trial++) begin
      ksc_model_code code = new(PBCH_A, PBCH_E, 1);
      bit payload[];
      bit coded[];
      bit decoded[];
      int llr[];
      real chan[];
      random_payload(rng, PBCH_A, payload);
      code.encode(payload, 16'h0000, coded);
      llr = new[PBCH_E];
      foreach (coded[m]) llr[m] = coded[m] ? -8 : 8;
      code.recover_fixed(llr, chan);
      fixed_decoder.group_mask = 16'h0001;
      void'(decode_index0(fixed_decoder, code, chan, decoded));
      check(code.k == PBCH_K && code.n == N_DCI_MAX && code.seed == '0, "PBCH code parameters");
      check(fixed_decoder.result[0].found && same_bits(decoded, payload
            ) && fixed_decoder.result[0].metric == 0.0, "noiseless PBCH frame");
      fixed16.group_mask = 16'h0001;
      void'(decode_index0(fixed16, code, chan, decoded));
      check(fixed16.result[0].found && same_bits(decoded, payload) &&
            fixed16.result[0].metric == 0.0, "noiseless PBCH frame at L = 16");
      payload[trial] ^= 1'b1;
      code.encode(payload, 16'h0000, coded);
      payload[trial] ^= 1'b1;
      for (int m = 0; m < PBCH_E; m++) llr[m] = coded[m] ? -8 : 8;
      code.recover_fixed(llr, chan);
      void'(decode_index0(fixed_decoder, code, chan, decoded));
      check(!same_bits(decoded, payload), "PBCH decode follows the sent word");
    end
  endtask

  // ==========================================================================
  // Fixed and floating point agree on clean frames
  // ==========================================================================

  task automatic test_clean(int count, real snr_db);
    ksc_model_rng rng = new(33);
    ksc_model_scl fixed_decoder = new;
    ksc_model_scl float_decoder = new;
    ksc_model_scl fixed16 = new;
    ksc_model_scl float16 = new;
    int fixed_errors = 0;
    int float_errors = 0;
    int differ = 0;
    int fixed16_errors = 0;
    int float16_errors = 0;
    int lost16 = 0;
    float_decoder.fixed_point = 0;
    float16.fixed_point = 0;
    fixed16.list_size = 16;
    float16.list_size = 16;
    for (int trial = 0; trial < count; trial++) begin
      int al_log = rng.range(1, AL_LOG_MAX);
      int e = CCE_LLRS << al_log;
      int a_top = (e - CRC_W < A_MAX) ? e - CRC_W : A_MAX;
      int a = rng.range(A_MIN, a_top);
      ksc_model_code code = new(a, e);
      logic [15:0] table_rnti[NUM_RNTI];
      bit payload[];
      bit coded[];
      bit fixed_bits[];
      bit float_bits[];
      int llr[];
      real unquantized[];
      real chan[];
      real chan_float[];
      bit fixed_ok;
      bit float_ok;
      bit fixed_ok16;
      bit float_ok16;
      random_table(rng, 16'(rng.range(1, 16'hFFFF)), table_rnti);
      random_payload(rng, a, payload);
      code.encode(payload, table_rnti[0], coded);
      ksc_model_frame::channel(coded, snr_db, rng, llr, unquantized);
      code.recover_fixed(llr, chan);
      code.recover_float(unquantized, chan_float);
      foreach (table_rnti[r]) begin
        fixed_decoder.rnti_table[r] = table_rnti[r];
        float_decoder.rnti_table[r] = table_rnti[r];
      end
      fixed_decoder.group_mask = 16'h000F;
      float_decoder.group_mask = 16'h000F;
      fixed_ok = decode_index0(fixed_decoder, code, chan, fixed_bits) &&
          same_bits(fixed_bits, payload);
      float_ok = decode_index0(float_decoder, code, chan_float, float_bits) &&
          same_bits(float_bits, payload);
      fixed_errors += !fixed_ok;
      float_errors += !float_ok;
      differ += (fixed_ok != float_ok);
      check_list(fixed_decoder, $sformatf("clean frame %0d", trial));

      // list size 16 finds every frame that list size 8 finds
      fixed16.rnti_table = table_rnti;
      float16.rnti_table = table_rnti;
      fixed16.group_mask = 16'h000F;
      float16.group_mask = 16'h000F;
      fixed_ok16 = decode_index0(fixed16, code, chan, fixed_bits) && same_bits(fixed_bits, payload);
      float_ok16 = decode_index0(float16, code, chan_float, float_bits) &&
          same_bits(float_bits, payload);
      fixed16_errors += !fixed_ok16;
      float16_errors += !float_ok16;
      lost16 += (fixed_ok && !fixed_ok16);
      check_list(fixed16, $sformatf("clean frame %0d", trial));
      check_list(float16, $sformatf("clean frame %0d float", trial));
    end
    $display(
        "clean at %0.1f dB, L = 8: %0d frames, fixed errors %0d, float errors %0d, outcomes differ %0d",
        snr_db, count, fixed_errors, float_errors, differ);
    $display(
        "clean at %0.1f dB, L = 16: %0d frames, fixed errors %0d, float errors %0d, lost against L = 8 %0d",
        snr_db, count, fixed16_errors, float16_errors, lost16);
    check(fixed_errors == 0 && float_errors == 0, "clean frames must all decode");
    check(fixed16_errors == 0 && float16_errors == 0 && lost16 == 0,
          "clean frames must all decode at L = 16");
  endtask

  // ==========================================================================
  // Frame files: encoder against the stimulus, then block errors
  // ==========================================================================

  task automatic run_frames(string path, bit check_encoder, bit expect_clean);
    ksc_model_frame frames[$];
    ksc_model_scl fixed_decoder = new;
    ksc_model_scl float_decoder = new;
    ksc_model_rng rng = new(44);
    int dci = 0;
    int fixed_errors = 0;
    int float_errors = 0;
    int false_fixed = 0;
    int false_float = 0;
    int encoder_mismatch = 0;
    int both_wrong = 0;
    bit halve = $test$plusargs("halve_llr");
    float_decoder.fixed_point = 0;
    fixed_decoder.list_size = ksc_model_frame_file::list_size_arg();
    float_decoder.list_size = fixed_decoder.list_size;
    if ($value$plusargs("llr_limit=%f", fixed_decoder.llr_limit))
      $display("internal LLR limit %0.0f", fixed_decoder.llr_limit);
    if ($value$plusargs("metric_limit=%f", fixed_decoder.metric_limit))
      $display("metric limit %0.0f", fixed_decoder.metric_limit);
    ksc_model_frame_file::read(path, frames);
    foreach (frames[f]) begin
      ksc_model_frame frame = frames[f];
      bit coded_frame = frame.kind inside {"dci", "uci"};
      ksc_model_code code = new(frame.a, frame.e, 0, frame.kind inside {"uci", "uci_noise"});
      logic [15:0] table_rnti[NUM_RNTI];
      real chan[];
      real unquantized[];
      real chan_float[];
      bit fixed_bits[];
      bit float_bits[];
      bit fixed_ok;
      bit float_ok;

      check(code.n == frame.n && code.k == frame.k, $sformatf(
            "%s frame %0d: N %0d K %0d, file says N %0d K %0d",
            path,
            frame.index,
            code.n,
            code.k,
            frame.n,
            frame.k
            ));
      if (check_encoder && coded_frame) begin
        bit coded[];
        int mismatch = 0;
        code.encode(frame.payload, frame.rnti, coded);
        foreach (coded[m]) if (frame.llr[m] != 0 && coded[m] != (frame.llr[m] < 0)) mismatch++;
        encoder_mismatch += (mismatch != 0);
        check(mismatch == 0, $sformatf(
              "%s frame %0d (A=%0d AL=%0d): %0d coded bits differ from the file",
              path,
              frame.index,
              frame.a,
              frame.al,
              mismatch
              ));
      end

      random_table(rng, frame.rnti, table_rnti);
      foreach (table_rnti[r]) begin
        fixed_decoder.rnti_table[r] = table_rnti[r];
        float_decoder.rnti_table[r] = table_rnti[r];
      end
      fixed_decoder.group_mask = 16'h000F;
      float_decoder.group_mask = 16'h000F;
      if (halve)
        foreach (frame.llr[m])
        frame.llr[m] = (frame.llr[m] >= 0) ? (frame.llr[m] + 1) / 2 : -((1 - frame.llr[m]) / 2);
      code.recover_fixed(frame.llr, chan);
      unquantized = new[frame.e];
      foreach (unquantized[m]) unquantized[m] = real'(frame.llr[m]);
      code.recover_float(unquantized, chan_float);
      fixed_ok = decode_index0(fixed_decoder, code, chan, fixed_bits);
      float_ok = decode_index0(float_decoder, code, chan_float, float_bits);
      if (coded_frame) begin
        dci++;
        fixed_ok = fixed_ok && same_bits(fixed_bits, frame.payload);
        float_ok = float_ok && same_bits(float_bits, frame.payload);
        fixed_errors += !fixed_ok;
        float_errors += !float_ok;
        both_wrong += (!fixed_ok && !float_ok);
      end else begin
        false_fixed += fixed_ok;
        false_float += float_ok;
      end
    end
    $display(
        "frames %s L=%0d: %0d frames, %0d DCI, block errors fixed %0d float %0d (both %0d), false DCI fixed %0d float %0d, encoder mismatches %0d",
        path, fixed_decoder.list_size, frames.size(), dci, fixed_errors, float_errors, both_wrong,
        false_fixed, false_float, encoder_mismatch);
    if (expect_clean)
      check(fixed_errors == 0 && float_errors == 0, $sformatf("%s: clean set has block errors", path
            ));
  endtask

  // ==========================================================================
  // Cycle figures of the section-8 walk at N = 512
  // ==========================================================================

  // Section-8 sum of a schedule at L = 16, written out again from the latency rules
  function automatic int sum16(ksc_model_scl decoder);
    int sum = 0;
    foreach (decoder.schedule[s]) begin
      sched_op_t op = decoder.schedule[s];
      int size = 1 << op.stage;
      int rate1 = (size < 15) ? size : 15;
      int spc = ((size < 16) ? size : 16) - 1;
      if (op.op inside {OP_F, OP_G}) sum += 2 * ((size / 2 > 64) ? size / 128 : 1);
      else if (op.op == OP_LEAF) begin
        case (op.node)
          NODE_RATE0, NODE_PC: sum += 2;
          NODE_REP:            sum += 5;
          NODE_RATE1:          sum += 1 + 3 * rate1 + (size >= 4);
          NODE_SPC:            sum += 3 + 3 * spc;
          default:             sum += 1000000;
        endcase
      end
    end
    return sum;
  endfunction

  // Cycle sums of one code at both list sizes. The L = 16 sum must stay within 10% of the cost
  // model, and the cost model near the figure of the budgets.
  task automatic report_code_cycles(ksc_model_code code, string label, int budget16);
    ksc_model_scl decoder = new;
    real chan[];
    int fg = 0;
    int leaves = 0;
    int splits = 0;
    int sum8;
    int cost8;
    int sum16_model;
    int cost16;
    chan = new[code.n];
    foreach (chan[j]) chan[j] = 8.0;
    decoder.group_mask = 1;
    decoder.decode(code, chan);
    sum8  = decoder.cycles;
    cost8 = decoder.cost_cycles();
    check(decoder.walk_cycles() == sum8, $sformatf("%s: walk %0d, decode sum %0d", label,
          decoder.walk_cycles(), sum8));
    foreach (decoder.schedule[s]) begin
      sched_op_t op = decoder.schedule[s];
      if (op.op inside {OP_F, OP_G}) fg++;
      if (op.op != OP_LEAF) continue;
      leaves++;
      case (op.node)
        NODE_REP:   splits += 1;
        NODE_RATE1: splits += ksc_model_scl::rate1_splits(1 << op.stage, 16);
        NODE_SPC:   splits += ksc_model_scl::spc_splits(1 << op.stage, 16);
        default: ;
      endcase
    end
    $display("cycles %s: f/g steps %0d, leaf nodes %0d, section-8 sum %0d", label, fg, leaves,
             sum8);

    decoder.list_size = 16;
    decoder.decode(code, chan);
    sum16_model = decoder.cycles;
    cost16      = decoder.cost_cycles();
    check(decoder.status == DEC_DONE && sum16_model == decoder.walk_cycles() &&
          sum16_model == sum16(decoder), $sformatf(
          "%s L=16: decode sum %0d, walk %0d, latency rules %0d", label, sum16_model,
          decoder.walk_cycles(), sum16(decoder)));
    $display(
        "cycles %s L=16: %0d splits, section-8 sum %0d, cost model %0d (L = 8: %0d), ratio %0.2f",
        label, splits, sum16_model, cost16, cost8, real'(cost16) / real'(cost8));
    check(10 * sum16_model <= 11 * cost16, $sformatf(
          "%s L=16: section-8 sum %0d is more than 10%% over the cost model %0d", label,
          sum16_model, cost16));
    if (budget16 > 0)
      check(10 * cost16 <= 11 * budget16 && 10 * cost16 >= 9 * budget16, $sformatf(
            "%s L=16: cost model %0d is not near the budget of about %0d", label, cost16,
            budget16));
  endtask

  task automatic report_cycles();
    int ks[4] = '{36, 64, 100, 164};
    int budgets[4] = '{290, 410, 580, 860};
    foreach (ks[i]) begin
      ksc_model_code code = new(ks[i] - CRC_W, 864);
      report_code_cycles(code, $sformatf("N=%0d K=%0d", code.n, code.k), budgets[i]);
    end
  endtask

  // ==========================================================================
  // Per-decode results on noisy frames, for comparison across simulators
  // ==========================================================================

  task automatic dump_noisy(int count);
    ksc_model_rng rng = new(55);
    ksc_model_scl decoder = new;
    decoder.list_size = ksc_model_frame_file::list_size_arg();
    for (int trial = 0; trial < count; trial++) begin
      int al_log = rng.range(0, AL_LOG_MAX);
      int e = CCE_LLRS << al_log;
      int a = rng.range(A_MIN, (e - CRC_W < A_MAX) ? e - CRC_W : A_MAX);
      real snr = -12.0 + 12.0 * rng.uniform();
      ksc_model_code code = new(a, e);
      logic [15:0] table_rnti[NUM_RNTI];
      bit payload[];
      bit coded[];
      int llr[];
      real unquantized[];
      real chan[];
      string line;
      random_table(rng, 16'(rng.range(1, 16'hFFFF)), table_rnti);
      random_payload(rng, a, payload);
      code.encode(payload, table_rnti[0], coded);
      ksc_model_frame::channel(coded, snr, rng, llr, unquantized);
      code.recover_fixed(llr, chan);
      decoder.rnti_table = table_rnti;
      decoder.group_mask = 16'(rng.next()) | 16'h0001;
      decoder.et_en = rng.coin();
      decoder.decode(code, chan);
      line = $sformatf(
          "dump %0d A=%0d E=%0d status %s cycles %0d offset %0.0f metrics",
          trial,
          a,
          e,
          decoder.status.name(),
          decoder.cycles,
          decoder.offset
      );
      for (int l = 0; l < decoder.list_size; l++)
      line = {line, $sformatf(" %0d:%0.0f", decoder.live[l], decoder.metric[l])};
      foreach (decoder.result[r])
      if (decoder.result[r].found)
        line = {
          line, $sformatf(" r%0d=%0d/%0.0f", r, decoder.result[r].path, decoder.result[r].metric)
        };
      $display("%s", line);
      checks++;
    end
  endtask

  // ==========================================================================
  // De-repetition scale: the examples of the decoder algorithm, section 10.1
  // ==========================================================================

  task automatic test_derepetition();
    ksc_model_code al16 = new(40, CCE_LLRS << 4);
    ksc_model_code al8 = new(40, CCE_LLRS << 3);
    ksc_model_code pbch = new(PBCH_A, PBCH_E, 1);
    ksc_model_code al4 = new(40, CCE_LLRS << 2);
    int            sums[8] = '{5, -5, 4, 1, -1, 124, -124, 0};
    int            scaled[8] = '{3, -3, 2, 1, -1, 62, -62, 0};
    int            parts[8][4] = '{
        '{2, 2, 1, 0},
        '{-2, -2, -1, 0},
        '{1, 1, 2, 0},
        '{1, 0, 0, 0},
        '{0, -1, 0, 0},
        '{31, 31, 31, 31},
        '{-32, -32, -31, -32},
        '{7, -7, 3, -3}
    };
    int            llr[];
    real           chan[];

    check(al16.mode == RM_REPEAT && al16.n == N_DCI_MAX && al16.shift == 1, $sformatf(
          "AL16: N %0d, shift %0d, expected 512 and 1", al16.n, al16.shift));
    check(al8.mode == RM_REPEAT && al8.shift == 0, $sformatf("AL8: shift %0d, expected 0", al8.shift));
    check(pbch.mode == RM_REPEAT && pbch.shift == 0, $sformatf("PBCH: shift %0d, expected 0", pbch.shift));
    check(al4.mode != RM_REPEAT && al4.shift == 0, "AL4 with A = 40 is not a repetition code");

    // positions 0 to 7 of AL16 take four soft bits each, the others three
    llr = new[al16.e];
    foreach (llr[m]) llr[m] = (m % al16.n < 8) ? parts[m%al16.n][m/al16.n] : 1 - 2 * ((m / al16.n) % 2);
    al16.recover_fixed(llr, chan);
    foreach (sums[k]) begin
      check(chan[al16.subblock[k]] == real'(scaled[k]), $sformatf(
            "AL16 sum %0d: channel LLR %0.0f, expected %0d", sums[k], chan[al16.subblock[k]], scaled[k]));
    end
    check(chan[al16.subblock[8]] == 0.0 && chan[al16.subblock[al16.n-1]] == 1.0, $sformatf(
          "AL16 sums 0 of four and 1 of three soft bits became %0.0f and %0.0f", chan[al16.subblock[8]],
          chan[al16.subblock[al16.n-1]]));

    // AL8 keeps its sums
    llr = new[al8.e];
    foreach (llr[m]) llr[m] = (m < al8.n) ? 31 : -5;
    al8.recover_fixed(llr, chan);
    check(chan[al8.subblock[0]] == 26.0 && chan[al8.subblock[al8.e-al8.n]] == 31.0,
          $sformatf("AL8 sums 26 and 31 became %0.0f and %0.0f", chan[al8.subblock[0]],
                    chan[al8.subblock[al8.e-al8.n]]));
  endtask

  // ==========================================================================
  // Reliability gate: the example of the interface specification, section 13.2
  // ==========================================================================

  task automatic test_gate_rule();
    ksc_model_scl  decoder = new;
    ksc_model_code code = new(40, 432);
    decoder.code        = code;
    decoder.gate_base   = 6395;
    decoder.gate_slope  = 1792;
    decoder.gate_curve  = 8192;
    decoder.gate_origin = 240;
    decoder.chan        = '{127.0, -127.0, 5.0, -3.0};
    decoder.gate_setup();
    check(decoder.gate_m == 8, $sformatf("gate M %0d, expected 8 with shortened positions counting 0", decoder.gate_m));
    check(decoder.gate_q == 253673472, $sformatf("gate Q %0d, expected 253,673,472", decoder.gate_q));
    decoder.gate_m = 5000;
    decoder.gate_t = (decoder.gate_q * decoder.gate_m) >>> 30;
    check(decoder.gate_t == 1181, $sformatf("gate T %0d, expected 1,181", decoder.gate_t));
    decoder.gate_on = 1;
    foreach (decoder.live[l]) begin
      decoder.live[l]   = (l == 0);
      decoder.failed[l] = 0;
    end
    decoder.offset = 1181.0;
    check(!decoder.gate_fails(), "gate fails at B = 1,181, the threshold of the example");
    decoder.offset = 1182.0;
    check(decoder.gate_fails(), "gate passes at B = 1,182, above the threshold of the example");
    decoder.offset    = 0.0;
    decoder.failed[0] = 1;
    check(decoder.gate_fails(), "gate passes with every live path failed");
  endtask


  // ==========================================================================
  // UCI segment codes
  // ==========================================================================

  // N by 38.212 section 5.3.1 with n_max = 10, in real arithmetic
  function automatic int uci_expected_n(int k, int e);
    int n1 = $clog2(e);
    int n2 = $clog2(8 * k);
    int n;
    if (real'(e) <= 1.125 * real'(2 ** (n1 - 1)) && real'(k) / real'(e) < 0.5625) n1 = n1 - 1;
    n = (n1 < n2) ? n1 : n2;
    if (n > 10) n = 10;
    if (n < 5) n = 5;
    return 1 << n;
  endfunction

  // Q_I, the parity-check rule and the information positions, from the reliability ranks
  task automatic check_uci_code(ksc_model_code code);
    string name = $sformatf("UCI a=%0d E=%0d", code.a, code.e);
    int    rank[N_MAX];
    int    by_rank[$];
    int    free_best;
    int    pc_count = 0;
    int    pc_low = 0;
    int    info = 0;
    int    lightest = 64;
    int    wm_expected = -1;

    foreach (RELIABILITY_1024[r]) rank[int'(RELIABILITY_1024[r])] = r;
    check(code.l_crc == ((code.a <= 19) ? 6 : 11) && code.k == code.a + code.l_crc,
          $sformatf("%s: L %0d K %0d", name, code.l_crc, code.k));
    check(code.n_pc == ((code.a <= 19) ? 3 : 0), $sformatf("%s: n_PC %0d", name, code.n_pc));
    check(code.n_pc_wm == ((code.n_pc == 3 && code.e - code.k + 3 > 192) ? 1 : 0),
          $sformatf("%s: n_PC^wm %0d", name, code.n_pc_wm));
    check(code.n == uci_expected_n(code.k, code.e) && code.n == (1 << code.n_log),
          $sformatf("%s: N %0d, expected %0d", name, code.n, uci_expected_n(code.k, code.e)));
    if (code.e >= code.n) check(code.mode == RM_REPEAT, $sformatf("%s: not repeated", name));
    else if (real'(code.k) / real'(code.e) <= 0.4375)
      check(code.mode == RM_PUNCTURE, $sformatf("%s: not punctured", name));
    else check(code.mode == RM_SHORTEN, $sformatf("%s: not shortened", name));

    // Q_I sorted least reliable first, and no free position more reliable than a Q_I one
    free_best = -1;
    for (int i = 0; i < code.n; i++) begin
      if (!code.frozen[i]) begin
        int place = 0;
        check(!code.forced[i], $sformatf("%s: position %0d is rate-matched and in Q_I", name, i));
        while (place < by_rank.size() && rank[by_rank[place]] < rank[i]) place++;
        by_rank.insert(place, i);
      end else if (!code.forced[i] && rank[i] > free_best) begin
        free_best = rank[i];
      end
      if (code.pc[i]) begin
        pc_count++;
        check(!code.frozen[i], $sformatf("%s: PC position %0d frozen", name, i));
      end
    end
    check(by_rank.size() == code.k + code.n_pc, $sformatf(
          "%s: |Q_I| %0d, K + n_PC %0d", name, by_rank.size(), code.k + code.n_pc));
    check(by_rank.size() == 0 || free_best < rank[by_rank[0]],
          $sformatf("%s: a free position is more reliable than Q_I", name));
    for (int i = code.n; i < N_MAX; i++)
      check(!code.pc[i], $sformatf("%s: PC position %0d beyond N", name, i));
    check(pc_count == code.n_pc, $sformatf("%s: %0d PC positions", name, pc_count));

    // least reliable n_PC - n_PC^wm, then the lightest row of the K most reliable
    for (int j = 0; j < code.n_pc - code.n_pc_wm; j++) pc_low += code.pc[by_rank[j]];
    check(pc_low == code.n_pc - code.n_pc_wm, $sformatf(
          "%s: the %0d least reliable of Q_I are not all PC", name, code.n_pc - code.n_pc_wm));
    if (code.n_pc_wm == 1) begin
      for (int j = code.n_pc; j < by_rank.size(); j++) begin
        if ($countones(by_rank[j]) <= lightest) begin
          lightest    = $countones(by_rank[j]);
          wm_expected = by_rank[j];
        end
      end
      check(code.pc[wm_expected], $sformatf(
            "%s: row-weight PC bit not at %0d (row weight %0d)", name, wm_expected, 1 << lightest));
    end

    // information positions ascending, K of them, neither frozen nor PC
    for (int i = 0; i < code.n; i++) begin
      if (code.frozen[i] || code.pc[i]) continue;
      check(info < code.k && code.info_pos[info] == i,
            $sformatf("%s: information position %0d", name, info));
      info++;
    end
    check(info == code.k, $sformatf("%s: %0d information positions", name, info));
    check(code.pc_words() == (code.n + 127) / 128 && code.info_words() == 0,
          $sformatf("%s: table word counts", name));
  endtask

  // Encoder by parts: CRC over the word is zero, u carries c and the register's PC bits
  task automatic check_uci_encoder(ksc_model_code code, const ref bit payload[]);
    string name = $sformatf("UCI a=%0d E=%0d", code.a, code.e);
    bit c[];
    bit x[];
    bit y[5];
    int next = 0;
    int bad = 0;
    code.attach(payload, 16'h0000, c);
    check(ksc_model_code::crc_uci(c, code.k, code.l_crc) == 0,
          $sformatf("%s: CRC over the word is not zero", name));
    code.codeword(c, x);
    ksc_model_code::polar_transform(x, code.n);
    foreach (y[m]) y[m] = 0;
    for (int i = 0; i < code.n; i++) begin
      bit t = y[0];
      y[0] = y[1];
      y[1] = y[2];
      y[2] = y[3];
      y[3] = y[4];
      y[4] = t;
      if (code.pc[i]) bad += (x[i] != y[0]);
      else if (!code.frozen[i]) begin
        bad += (x[i] != c[next]);
        next++;
      end else bad += x[i];
      y[0] ^= x[i];
    end
    check(bad == 0, $sformatf("%s: %0d u bits differ from the encoding rule", name, bad));
  endtask

  task automatic test_uci_crc();
    bit one[] = '{1'b1};
    bit word[];
    check(ksc_model_code::crc_uci(one, 1, 6) == int'(CRC6_POLY) &&
          ksc_model_code::crc_uci(one, 1, 11) == int'(CRC11_POLY),
          "CRC of a single one is not the generator");
    // D^6 + D^5 + 1 and D^11 + D^10 + D^9 + D^5 + 1 are codewords of their own CRC
    word = '{1, 1, 0, 0, 0, 0, 1};
    check(ksc_model_code::crc_uci(word, 7, 6) == 0, "CRC6 of its generator is not zero");
    word = '{1, 1, 1, 0, 0, 0, 1, 0, 0, 0, 0, 1};
    check(ksc_model_code::crc_uci(word, 12, 11) == 0, "CRC11 of its generator is not zero");
  endtask

  // The examples of 38.212 section 5.4.1.3 worked by hand, then a triangle built here
  task automatic test_uci_bil();
    int target[];
    int full[10] = '{0, 4, 7, 9, 1, 5, 8, 2, 6, 3};
    int short8[8] = '{0, 3, 5, 7, 1, 4, 6, 2};
    int sizes[6] = '{10, 8, 21, 1000, 8128, 8192};
    ksc_model_code::bil_pattern(10, target);
    foreach (full[m]) check(target[m] == full[m], $sformatf("BIL E=10: e_%0d to f_%0d", m, target[m]));
    ksc_model_code::bil_pattern(8, target);
    foreach (short8[m])
      check(target[m] == short8[m], $sformatf("BIL E=8: e_%0d to f_%0d", m, target[m]));
    foreach (sizes[s]) begin
      int e = sizes[s];
      int rows = 1;
      int triangle[][];
      int f[$];
      int m = 0;
      int bad = 0;
      while (rows * (rows + 1) < 2 * e) rows++;
      triangle = new[rows];
      foreach (triangle[i]) begin
        triangle[i] = new[rows - i];
        for (int j = 0; j < rows - i; j++) begin
          triangle[i][j] = (m < e) ? m : -1;
          m++;
        end
      end
      for (int j = 0; j < rows; j++)
      for (int i = 0; i < rows - j; i++) if (triangle[i][j] >= 0) f.push_back(triangle[i][j]);
      ksc_model_code::bil_pattern(e, target);
      check(f.size() == e && target.size() == e, $sformatf("BIL E=%0d: size", e));
      foreach (f[k]) bad += (target[f[k]] != k);
      check(bad == 0, $sformatf("BIL E=%0d: %0d bits misplaced", e, bad));
    end
  endtask

  task automatic test_uci_register();
    ksc_model_rng rng = new(66);
    for (int trial = 0; trial < 200; trial++) begin
      int size = 1 << rng.range(0, N_LOG_MAX);
      logic [4:0] start = 5'(rng.range(0, 31));
      logic [4:0] stepped = start;
      bit u[];
      u = new[size];
      foreach (u[i]) begin
        u[i] = rng.coin();
        stepped = ksc_model_code::pc_step(stepped, u[i]);
      end
      check(ksc_model_scl::pc_node_update(start, u, size) == stepped,
            $sformatf("register over %0d leaves: %05b, %0d single steps give %05b",
                      size, ksc_model_scl::pc_node_update(start, u, size), size, stepped));
    end
  endtask

  // Clean channel: payload back with its CRC passed, fixed and floating point
  task automatic uci_clean(ksc_model_rng rng, int a, int e, ksc_model_scl fixed_decoder,
                           ksc_model_scl float_decoder);
    ksc_model_code code = new(a, e, 0, 1);
    string name = $sformatf("UCI a=%0d E=%0d N=%0d K=%0d n_PC=%0d/%0d %s", a, e, code.n,
                            code.k, code.n_pc, code.n_pc_wm, code.mode.name());
    bit payload[];
    bit coded[];
    bit decoded[];
    bit c_sent[];
    bit c_decoded[];
    int llr[];
    real llr_float[];
    real chan[];
    real chan_float[];
    int others = 0;
    check_uci_code(code);
    random_payload(rng, a, payload);
    check_uci_encoder(code, payload);
    code.encode(payload, 16'h0000, coded);
    llr = new[e];
    llr_float = new[e];
    foreach (coded[m]) begin
      llr[m] = coded[m] ? -8 : 8;
      llr_float[m] = coded[m] ? -1.0 : 1.0;
    end
    code.recover_fixed(llr, chan);
    code.recover_float(llr_float, chan_float);

    fixed_decoder.decode(code, chan);
    fixed_decoder.payload(fixed_decoder.survivor, decoded);
    for (int r = 1; r < NUM_RNTI; r++) others += fixed_decoder.result[r].found;
    code.attach(payload, 16'h0000, c_sent);
    fixed_decoder.c_bits(fixed_decoder.survivor, c_decoded);
    check(fixed_decoder.uci_pass && fixed_decoder.result[0].found &&
          fixed_decoder.result[0].path == fixed_decoder.survivor &&
          fixed_decoder.result[0].metric == 0.0 && others == 0 &&
          fixed_decoder.status == DEC_DONE && same_bits(decoded, payload) &&
          same_bits(c_decoded, c_sent), $sformatf(
          "%s fixed: pass %0d metric %0.0f", name, fixed_decoder.uci_pass,
          fixed_decoder.result[0].metric));
    float_decoder.decode(code, chan_float);
    float_decoder.payload(float_decoder.survivor, decoded);
    check(float_decoder.uci_pass && float_decoder.result[0].found && same_bits(decoded, payload),
          $sformatf("%s float: pass %0d", name, float_decoder.uci_pass));

    // every PC position is a leaf of its own, and the leaves cover the N positions once
    begin
      int pc_leaves = 0;
      int covered = 0;
      int pc_inside = 0;
      int cycles = 0;
      foreach (fixed_decoder.schedule[i]) begin
        sched_op_t op = fixed_decoder.schedule[i];
        int size = 1 << op.stage;
        int list = 8;
        case (op.op)
          OP_F, OP_G: cycles += (size / 2 <= 64) ? 2 : 1 + size / 128;
          OP_LEAF: begin
            case (op.node)
              NODE_RATE0, NODE_PC: cycles += 1;
              NODE_REP: cycles += 3;
              NODE_RATE1: cycles += 2 * ((size < list - 1) ? size : list - 1) + (size >= 4);
              NODE_SPC: cycles += 1 + 2 * (((size < list) ? size : list) - 1);
              default: cycles += 1000000;
            endcase
          end
          default: ;
        endcase
        if (op.op != OP_LEAF) continue;
        covered += 1 << op.stage;
        if (op.node == NODE_PC) begin
          pc_leaves++;
          pc_inside += (op.stage != 0 || !code.pc[op.offset]);
        end else begin
          for (int j = 0; j < (1 << op.stage); j++) pc_inside += code.pc[op.offset+j];
        end
      end
      check(pc_leaves == code.n_pc && pc_inside == 0 && covered == code.n, $sformatf(
            "%s: %0d PC leaves, %0d misplaced, %0d positions covered", name, pc_leaves, pc_inside,
            covered));
      if (fixed_decoder.list_size == 16) cycles = sum16(fixed_decoder);
      check(fixed_decoder.cycles == cycles, $sformatf(
            "%s L=%0d: cycle sum %0d, latency table gives %0d", name, fixed_decoder.list_size,
            fixed_decoder.cycles, cycles));
      check_list(fixed_decoder, name);
    end
  endtask

  // Survivor rule from the final list: best passing live path, or else best live path, lowest
  // slot on ties
  task automatic check_uci_survivor(ksc_model_scl decoder, string name);
    int best = -1;
    bit best_pass = 0;
    for (int l = 0; l < decoder.list_size; l++) begin
      bit bits[];
      bit pass;
      if (!decoder.live[l]) continue;
      decoder.c_bits(l, bits);
      pass = ksc_model_code::crc_uci(bits, decoder.code.k, decoder.code.l_crc) == 0;
      if (best < 0 || pass > best_pass ||
          (pass == best_pass && decoder.metric[l] < decoder.metric[best])) begin
        best = l;
        best_pass = pass;
      end
    end
    check(decoder.survivor == best && decoder.uci_pass == best_pass &&
          decoder.result[0].found == best_pass && decoder.result[0].path == best &&
          decoder.status == DEC_DONE, $sformatf(
          "%s: survivor %0d pass %0d status %s, expected %0d pass %0d",
          name, decoder.survivor, decoder.uci_pass, decoder.status.name(), best, best_pass));
  endtask

  // A wrong PC bit in u: the decode corrects it or fails its CRC, and never passes with
  // another payload
  task automatic uci_pc_flip(ksc_model_rng rng, int a, int e, ksc_model_scl decoder,
                             ref int corrected, ref int failed);
    ksc_model_code code = new(a, e, 0, 1);
    bit payload[];
    bit c[];
    bit x[];
    bit coded[];
    bit decoded[];
    int positions[$];
    int llr[];
    real chan[];
    for (int i = 0; i < code.n; i++) if (code.pc[i]) positions.push_back(i);
    random_payload(rng, a, payload);
    code.attach(payload, 16'h0000, c);
    code.uci_word(c, x);
    x[positions[rng.range(0, positions.size()-1)]] ^= 1'b1;
    ksc_model_code::polar_transform(x, code.n);
    code.rate_match(x, coded);
    llr = new[e];
    foreach (coded[m]) llr[m] = coded[m] ? -8 : 8;
    code.recover_fixed(llr, chan);
    decoder.decode(code, chan);
    decoder.payload(decoder.survivor, decoded);
    check(!decoder.uci_pass || same_bits(decoded, payload), $sformatf(
          "UCI a=%0d E=%0d: wrong PC bit passes the CRC with another payload", a, e));
    check(decoder.result[0].metric > 0.0, $sformatf(
          "UCI a=%0d E=%0d: word with a wrong PC bit decodes at metric 0", a, e));
    check_uci_survivor(decoder, $sformatf("UCI a=%0d E=%0d wrong PC bit", a, e));
    corrected += decoder.uci_pass;
    failed += !decoder.uci_pass;
  endtask

  // Noise only, deviation 4 LLR units at scale 8
  task automatic uci_noise(ksc_model_rng rng, int a, int e, ksc_model_scl decoder,
                           ref int passed);
    ksc_model_code code = new(a, e, 0, 1);
    int llr[];
    real chan[];
    llr = new[e];
    foreach (llr[m]) begin
      int value = int'($floor(32.0 * rng.gaussian() + 0.5));
      llr[m] = (value > 31) ? 31 : (value < -32) ? -32 : value;
    end
    code.recover_fixed(llr, chan);
    decoder.decode(code, chan);
    check_uci_survivor(decoder, $sformatf("UCI a=%0d E=%0d noise", a, e));
    passed += decoder.uci_pass;
  endtask

  task automatic test_uci();
    ksc_model_rng rng = new(77);
    ksc_model_scl fixed_decoder = new;
    ksc_model_scl float_decoder = new;
    int corrected = 0;
    int failed = 0;
    int passed6 = 0;
    int passed11 = 0;
    int noise_frames = 64;
    int spread[][2] = '{
        '{12, 21}, '{12, 40}, '{12, 207}, '{12, 208}, '{13, 100}, '{14, 210}, '{15, 300},
        '{16, 60}, '{17, 211}, '{18, 212}, '{19, 28}, '{19, 216}, '{19, 1000}, '{20, 31},
        '{20, 100}, '{40, 200}, '{100, 700}, '{300, 400}, '{359, 1087}, '{360, 1087},
        '{180, 544}, '{507, 4096}, '{500, 8128}, '{1012, 1023}, '{1012, 1100}, '{853, 8192}
    };

    test_uci_crc();
    test_uci_bil();
    test_uci_register();
    // Early termination and a gate at threshold 0 are enabled and must not act on UCI
    float_decoder.fixed_point = 0;
    fixed_decoder.et_en = 1;
    fixed_decoder.gate_on = 1;
    foreach (spread[i]) uci_clean(rng, spread[i][0], spread[i][1], fixed_decoder, float_decoder);
    for (int trial = 0; trial < 6; trial++) begin
      int a = rng.range(UCI_A_MIN, 400);
      int k = a + ((a <= UCI_A_PC_MAX) ? 9 : 11);
      uci_clean(rng, a, rng.range(k, 3 * k), fixed_decoder, float_decoder);
    end
    $display("UCI clean: %0d codes", spread.size() + 6);

    // Made at rate 1/3 and below, because near rate 1 such a word can decode to another payload
    // that passes CRC6 (seen at a = 17, E = 31).
    for (int trial = 0; trial < 16; trial++) begin
      int a = rng.range(UCI_A_MIN, UCI_A_PC_MAX);
      int k = a + CRC6_W;
      int e = (trial % 2 == 0) ? rng.range(3 * k, 150) : rng.range(k + 190, 400);
      uci_pc_flip(rng, a, e, fixed_decoder, corrected, failed);
    end
    $display("UCI wrong PC bit: %0d corrected, %0d failed the CRC", corrected, failed);

    for (int trial = 0; trial < noise_frames; trial++) begin
      uci_noise(rng, rng.range(UCI_A_MIN, UCI_A_PC_MAX), rng.range(40, 300), fixed_decoder,
                passed6);
      uci_noise(rng, rng.range(20, 200), rng.range(250, 600), fixed_decoder, passed11);
    end
    $display("UCI noise: %0d of %0d CRC6 and %0d of %0d CRC11 frames pass", passed6,
             noise_frames, passed11, noise_frames);
    check(4 * passed6 <= noise_frames && 20 * passed11 <= noise_frames,
          "UCI noise frames pass the CRC too often");
    uci_awgn(rng, 16, 4.0, fixed_decoder, float_decoder);

    // list size 16
    begin
      ksc_model_scl fixed16 = new;
      ksc_model_scl float16 = new;
      int picks[6] = '{0, 4, 10, 17, 22, 25};
      float16.fixed_point = 0;
      fixed16.list_size = 16;
      float16.list_size = 16;
      fixed16.et_en = 1;
      fixed16.gate_on = 1;
      foreach (picks[i]) uci_clean(rng, spread[picks[i]][0], spread[picks[i]][1], fixed16, float16);
      passed6 = 0;
      for (int trial = 0; trial < 16; trial++) begin
        uci_noise(rng, rng.range(UCI_A_MIN, UCI_A_PC_MAX), rng.range(40, 300), fixed16, passed6);
        check_list(fixed16, "UCI noise");
      end
      $display("UCI L=16: %0d clean codes, %0d of 16 CRC6 noise frames pass", $size(picks),
               passed6);
      uci_awgn(rng, 8, 4.0, fixed16, float16);
    end
    report_uci_cycles();
  endtask

  // Rate 1/2 and below at Es/N0 = 4 dB: every frame decodes in both arithmetics
  task automatic uci_awgn(ksc_model_rng rng, int count, real snr_db, ksc_model_scl fixed_decoder,
                          ksc_model_scl float_decoder);
    int fixed_errors = 0;
    int float_errors = 0;
    for (int trial = 0; trial < count; trial++) begin
      int a = rng.range(UCI_A_MIN, 500);
      int k = a + ((a <= UCI_A_PC_MAX) ? CRC6_W : CRC11_W);
      int e = rng.range(2 * k, 4 * k);
      ksc_model_code code = new(a, e, 0, 1);
      bit payload[];
      bit coded[];
      bit decoded[];
      int llr[];
      real unquantized[];
      real chan[];
      real chan_float[];
      random_payload(rng, a, payload);
      code.encode(payload, 16'h0000, coded);
      ksc_model_frame::channel(coded, snr_db, rng, llr, unquantized);
      code.recover_fixed(llr, chan);
      code.recover_float(unquantized, chan_float);
      fixed_decoder.decode(code, chan);
      fixed_decoder.payload(fixed_decoder.survivor, decoded);
      fixed_errors += !(fixed_decoder.uci_pass && same_bits(decoded, payload));
      float_decoder.decode(code, chan_float);
      float_decoder.payload(float_decoder.survivor, decoded);
      float_errors += !(float_decoder.uci_pass && same_bits(decoded, payload));
    end
    $display("UCI at %0.1f dB, L = %0d: %0d frames, fixed errors %0d, float errors %0d", snr_db,
             fixed_decoder.list_size, count, fixed_errors, float_errors);
    check(fixed_errors == 0 && float_errors == 0, "UCI frames at 4 dB must all decode");
  endtask

  // Cycle sums at N = 1,024, E = 1,024
  task automatic report_uci_cycles();
    int ks[5] = '{100, 300, 500, 700, 875};
    foreach (ks[i]) begin
      ksc_model_code code = new(ks[i] - CRC11_W, N_MAX, 0, 1);
      ksc_model_scl decoder = new;
      real chan[];
      int fg = 0;
      int leaves = 0;
      chan = new[code.n];
      foreach (chan[j]) chan[j] = 8.0;
      decoder.decode(code, chan);
      foreach (decoder.schedule[s]) begin
        if (decoder.schedule[s].op inside {OP_F, OP_G}) fg++;
        if (decoder.schedule[s].op == OP_LEAF) leaves++;
      end
      check(code.n == N_MAX, $sformatf("UCI K=%0d E=1024: N %0d", code.k, code.n));
      $display("cycles UCI N=%0d K=%0d: f/g steps %0d, leaf nodes %0d, section-8 sum %0d", code.n,
               code.k, fg, leaves, decoder.cycles);
      decoder.list_size = 16;
      decoder.build_schedule();
      $display("cycles UCI N=%0d K=%0d L=16: section-8 sum %0d, cost model %0d", code.n, code.k,
               decoder.walk_cycles(), decoder.cost_cycles());
      check(decoder.walk_cycles() == sum16(decoder) &&
            10 * decoder.walk_cycles() <= 11 * decoder.cost_cycles(), $sformatf(
            "UCI K=%0d L=16: section-8 sum %0d, latency rules %0d, cost model %0d", code.k,
            decoder.walk_cycles(), sum16(decoder), decoder.cost_cycles()));
    end
  endtask

  // ==========================================================================
  // Selection at both list sizes against a sort
  // ==========================================================================

  task automatic test_split(int count);
    ksc_model_rng rng = new(88);
    ksc_model_scl decoder = new;
    int ties = 0;
    int saturated = 0;
    int full = 0;
    for (int trial = 0; trial < count; trial++) begin
      int  list = (trial % 2 == 0) ? 8 : 16;
      int  style = rng.range(0, 3);
      real penalty[LIST_MAX][2];
      int  parent[LIST_MAX];
      bit  flip[LIST_MAX];
      int  order[$];
      real value[2*LIST_MAX];
      bit  was_live[LIST_MAX];
      bit  survivor[2*LIST_MAX];
      bit  taken[LIST_MAX];
      int  expect_parent[LIST_MAX];
      bit  expect_flip[LIST_MAX];
      real expect_metric[LIST_MAX];
      real smallest;
      int  bad = 0;

      decoder.list_size = list;
      decoder.offset = 0.0;
      decoder.metric_ties = 0;
      decoder.sat_hits = 0;
      foreach (decoder.live[l]) begin
        decoder.live[l] = (l < list) && (style == 3 || rng.range(0, 3) != 0);
        decoder.metric[l] = real'((style == 0) ? 5 : (style == 1) ? rng.range(1900, 2047) :
                                  rng.range(0, 40));
        penalty[l][0] = real'((style == 1) ? rng.range(0, 300) : rng.range(0, 6));
        penalty[l][1] = real'((style == 2) ? rng.range(0, 2500) : rng.range(0, 6));
      end
      decoder.live[rng.range(0, list - 1)] = 1;
      was_live = decoder.live;

      // candidates in ascending index, stably sorted by saturated metric
      for (int c = 0; c < 2 * list; c++) begin
        int place;
        if (!was_live[c/2]) continue;
        value[c] = penalty[c/2][c%2];
        if (value[c] > 2047.0) value[c] = 2047.0;
        value[c] += decoder.metric[c/2];
        if (value[c] > 2047.0) value[c] = 2047.0;
        place = order.size();
        while (place > 0 && value[order[place-1]] > value[c]) place--;
        order.insert(place, c);
      end
      foreach (survivor[c]) survivor[c] = 0;
      foreach (order[r]) survivor[order[r]] = (r < list);

      // slot of every survivor, and the rebased metrics
      foreach (taken[q]) begin
        taken[q] = 0;
        expect_parent[q] = -1;
        expect_flip[q] = 0;
      end
      smallest = 4096.0;
      for (int c = 0; c < 2 * list; c++) begin
        int slot = c / 2;
        if (!survivor[c]) continue;
        if (c % 2 == 1 && survivor[c-1]) begin
          slot = 0;
          while (taken[slot] || (was_live[slot] && (survivor[2*slot] || survivor[2*slot+1])))
            slot++;
        end
        taken[slot] = 1;
        expect_parent[slot] = c / 2;
        expect_flip[slot] = c % 2;
        expect_metric[slot] = value[c];
        if (value[c] < smallest) smallest = value[c];
      end

      decoder.split(penalty, parent, flip);
      foreach (taken[q]) begin
        bad += (decoder.live[q] != taken[q]);
        if (!taken[q]) continue;
        bad += (parent[q] != expect_parent[q]) || (flip[q] != expect_flip[q]) ||
            (decoder.metric[q] != expect_metric[q] - smallest);
      end
      bad += (decoder.offset != smallest);
      check(bad == 0, $sformatf("split %0d L=%0d style %0d: %0d slots differ from the sort", trial,
                                list, style, bad));
      ties += (decoder.metric_ties > 0);
      saturated += (decoder.sat_hits > 0);
      full += (live_count(decoder) == list);
    end
    $display("split: %0d cases at L = 8 and 16, %0d with ties, %0d saturated, %0d full lists",
             count, ties, saturated, full);
    check(ties > 0 && saturated > 0 && full > 0, "split cases miss ties, saturation or full lists");
  endtask

  // Noisy frames at both list sizes: list invariants and full lists at L = 16
  task automatic test_noisy_lists(int count);
    ksc_model_rng rng = new(99);
    ksc_model_scl decoders[2];
    int errors_of[2] = '{0, 0};
    int full16 = 0;
    int rate1_full = 0;
    int spc_full = 0;
    foreach (decoders[d]) begin
      decoders[d] = new;
      decoders[d].list_size = (d == 0) ? 8 : 16;
    end
    for (int trial = 0; trial < count; trial++) begin
      int al_log = rng.range(1, AL_LOG_MAX);
      int e = CCE_LLRS << al_log;
      int a = rng.range(A_MIN, (e - CRC_W < A_MAX) ? e - CRC_W : A_MAX);
      ksc_model_code code = new(a, e);
      logic [15:0] table_rnti[NUM_RNTI];
      bit payload[];
      bit coded[];
      bit decoded[];
      int llr[];
      real unquantized[];
      real chan[];
      random_table(rng, 16'(rng.range(1, 16'hFFFF)), table_rnti);
      random_payload(rng, a, payload);
      code.encode(payload, table_rnti[0], coded);
      ksc_model_frame::channel(coded, -1.0 - 2.0 * al_log, rng, llr, unquantized);
      code.recover_fixed(llr, chan);
      foreach (decoders[d]) begin
        bit ok;
        decoders[d].rnti_table = table_rnti;
        decoders[d].group_mask = 16'h000F;
        ok = decode_index0(decoders[d], code, chan, decoded) && same_bits(decoded, payload);
        errors_of[d] += !ok;
        check_list(decoders[d], $sformatf("noisy frame %0d A=%0d E=%0d", trial, a, e));
      end
      full16 += (live_count(decoders[1]) == 16);
      rate1_full += decoders[1].rate1_full_splits;
      spc_full += decoders[1].spc_full_splits;
    end
    $display("noisy lists: %0d frames, block errors L = 8 %0d, L = 16 %0d", count, errors_of[0],
             errors_of[1]);
    $display("noisy lists L=16: %0d end with 16 live paths, %0d rate-1 and %0d SPC splits of 16",
             full16, rate1_full, spc_full);
    check(full16 > 0 && rate1_full > 0 && spc_full > 0, "L = 16 never filled its list");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test;
    string path;
    int count;
    real snr;
    if (!$value$plusargs("test=%s", test)) test = "self";
    if (!$value$plusargs("count=%d", count)) count = 200;
    if (!$value$plusargs("snr=%f", snr)) snr = 4.0;
    case (test)
      "self": begin
        test_construction();
        test_derepetition();
        test_gate_rule();
        report_cycles();
        test_noiseless(count);
        test_clean(count / 2, snr);
        test_split(4 * count);
        test_noisy_lists(count / 4);
        test_uci();
      end
      "frames": begin
        if (!$value$plusargs("frames=%s", path)) $fatal(1, "+frames=FILE is needed");
        run_frames(path, $test$plusargs("clean"), $test$plusargs("clean"));
      end
      "dump":  dump_noisy(count);
      "accuracy": begin
        if (!$value$plusargs("frames=%s", path)) $fatal(1, "+frames=FILE is needed");
        run_frames(path, 0, 0);
      end
      default: $fatal(1, "unknown +test=%s", test);
    endcase
    if (errors != 0 || checks == 0)
      $fatal(1, "tb_model: FAIL, %0d of %0d checks failed", errors, checks);
    $display("tb_model: PASS, %0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
