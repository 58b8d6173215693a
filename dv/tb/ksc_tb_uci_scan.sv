// ----------------------------------------------------------------------------
// ksc_tb_uci_scan.sv : block error rate of the UCI classes in the model
// ----------------------------------------------------------------------------

module ksc_tb_uci_scan;
  import ksc_model_pkg::*;

  `include "ksc_tb_uci_code.svh"

  initial begin : scan
    string        name;
    int           frames;
    real          low;
    real          high;
    real          step;
    int           seed;
    automatic ksc_model_scl scl = new;
    if (!$value$plusargs("CLASS=%s", name)) name = "mid";
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 200;
    if (!$value$plusargs("LOW=%f", low)) low = 0.0;
    if (!$value$plusargs("HIGH=%f", high)) high = 4.0;
    if (!$value$plusargs("STEP=%f", step)) step = 0.5;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;

    // floating-point L = 8 decoder on the 6-bit soft bits, as the accuracy tests count it
    for (real eb_n0 = low; eb_n0 <= high + 1.0e-6; eb_n0 += step) begin
      automatic ksc_model_rng rng = new(longint'(seed));
      automatic int errors = 0;
      for (int i = 0; i < frames; i++) begin
        int           a;
        int           e_uci;
        ksc_tb_uci    uci;
        real          unquantized[];
        uci_outcome_t outcome;
        uci_class_frame(name, i, a, e_uci);
        uci = new(a, e_uci);
        uci.draw(rng, uci_es_n0(eb_n0, a, e_uci), unquantized);
        outcome = uci.decode(scl, uci.llr, 0);
        if (uci.block_error(outcome)) errors++;
      end
      $display("class %s Eb/N0 %5.2f dB: %0d block errors in %0d frames (%.4f)", name, eb_n0, errors, frames,
               real'(errors) / real'(frames));
    end
    $finish;
  end
endmodule
