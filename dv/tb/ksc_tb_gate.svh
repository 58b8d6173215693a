// ----------------------------------------------------------------------------
// ksc_tb_gate.svh : model decode with the reliability gate
// ----------------------------------------------------------------------------

// The reference model walks the decode without the gate of the interface specification,
// section 13. This walk repeats the model's decode and adds the gate check at every node
// boundary, after the early-termination check of the same boundary. The threshold is that of
// the candidate's aggregation level (al_log) and is fixed for the decode, and a check also
// fails when every live path has failed its CRC.
class ksc_tb_scl extends ksc_model_scl;
  bit                                                   gate_on;
  ksc_pkg::gate_al_cfg_t [ksc_pkg::GATE_AL_NUM-1:0]     gate_al;
  int                                                   al_log;
  longint                                               gate_m;
  longint                                               gate_t;
  int                                                   gate_checks;
  bit                                                   before_last;
  bit                                                   by_metric;

  // T = floor(Q M / 2^30), Q = 2^14 BASE + 2^6 SLOPE D + CURVE D^2, D = max(min(N, E) - K - ORIGIN, 0)
  function longint threshold(ksc_model_code code);
    ksc_pkg::gate_al_cfg_t setting = gate_al[(al_log < ksc_pkg::GATE_AL_NUM) ? al_log : 0];
    longint                d = longint'((code.n < code.e) ? code.n : code.e) - code.k - longint'(setting.origin);
    longint                q;
    if (d < 0) d = 0;
    q = (longint'(setting.base) << 14) + ((longint'(setting.slope) * d) << 6) + longint'(setting.curve) * d * d;
    return (q * gate_m) >> 30;
  endfunction

  // True when no node operation follows schedule entry i, so its boundary is the walk's last
  function bit last_node(int i);
    for (int j = i + 1; j < schedule.size(); j++) begin
      if (!(schedule[j].op inside {OP_F, OP_G, OP_COMBINE})) return 0;
    end
    return 1;
  endfunction

  // the check of the last boundary, for decodes that must not make it
  function bit gate_exceeded();
    return gate_on && (longint'(offset) > gate_t || all_failed());
  endfunction

  function void decode_gated(ksc_model_code code, const ref real chan[]);
    this.code = code;
    this.chan = chan;
    build_schedule();

    // channel reliability, shortened positions (magnitude 127) counting 0
    gate_m = 0;
    foreach (chan[i]) begin
      longint magnitude = longint'((chan[i] < 0.0) ? -chan[i] : chan[i]);
      if (magnitude != 127) gate_m += magnitude;
    end
    gate_t      = threshold(code);
    gate_checks = 0;
    before_last = 0;
    by_metric   = 0;

    foreach (live[l]) begin
      live[l]        = (l == 0);
      metric[l]      = 0.0;
      failed[l]      = 0;
      accumulator[l] = code.seed;
      consistent[l]  = code.pbch ? '1 : group_mask;
    end
    offset            = 0.0;
    cycles            = 0;
    info_count        = 0;
    spc_full_splits   = 0;
    rate1_full_splits = 0;
    metric_ties       = 0;
    sat_hits          = 0;
    status            = ksc_pkg::DEC_DONE;

    foreach (schedule[i]) begin
      sched_op_t op = schedule[i];
      cycles += op_cycles(op, list_size);
      case (op.op)
        OP_F:       step_f(op.stage);
        OP_G:       step_g(op.stage);
        OP_COMBINE: step_combine(op.stage);
        default: begin
          case (op.node)
            ksc_pkg::NODE_RATE0: node_rate0(op.stage);
            ksc_pkg::NODE_REP:   node_rep(op.stage);
            ksc_pkg::NODE_RATE1: node_rate1(op.stage);
            default:             node_spc(op.stage);
          endcase
          node_finish(op.stage, op.offset);
          if (et_en && all_failed()) begin
            status      = ksc_pkg::DEC_EARLY;
            before_last = !last_node(i);
            break;
          end
          if (gate_on && !code.pbch) begin
            gate_checks++;
            if (longint'(offset) > gate_t || all_failed()) begin
              status      = ksc_pkg::DEC_GATE;
              by_metric   = longint'(offset) > gate_t;
              before_last = !last_node(i);
              break;
            end
          end
        end
      endcase
    end
    choose();
  endfunction
endclass
