// ----------------------------------------------------------------------------
// ksc_tb_gate.svh : model decode with the reliability gate
// ----------------------------------------------------------------------------

// The reference model walks the decode without the gate of the interface specification,
// section 13. This walk repeats the model's decode and adds the gate check at every node
// boundary, after the early-termination check of the same boundary.
class ksc_tb_scl extends ksc_model_scl;
  bit     gate_on;
  int     gate_icpt;
  int     gate_slope;
  int     gate_start;
  longint gate_m;
  int     gate_checks;

  function void decode_gated(ksc_model_code code, const ref real chan[]);
    int frozen_passed = 0;
    this.code = code;
    this.chan = chan;
    build_schedule();

    // channel reliability, shortened positions (magnitude 127) counting 0
    gate_m = 0;
    foreach (chan[i]) begin
      longint magnitude = longint'((chan[i] < 0.0) ? -chan[i] : chan[i]);
      if (magnitude != 127) gate_m += magnitude;
    end
    gate_checks = 0;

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
      cycles += op_cycles(op);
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
          for (int j = 0; j < (1 << op.stage); j++) frozen_passed += code.frozen[op.offset+j];
          if (et_en && all_failed()) begin
            status = ksc_pkg::DEC_EARLY;
            break;
          end
          if (gate_on && !code.pbch && frozen_passed >= gate_start) begin
            longint best = longint'(offset);
            gate_checks++;
            if (best * 65536 > (16 * longint'(gate_icpt) + longint'(gate_slope) * frozen_passed) * gate_m) begin
              status = ksc_pkg::DEC_GATE;
              break;
            end
          end
        end
      endcase
    end
    choose();
  endfunction
endclass
