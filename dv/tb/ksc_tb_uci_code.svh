// ----------------------------------------------------------------------------
// ksc_tb_uci_code.svh : UCI segments, stimulus and model decode
// ----------------------------------------------------------------------------

typedef struct {
  bit pass;
  int metric;
  bit payload[];
} uci_outcome_t;

class ksc_tb_uci;

  // ==========================================================================
  // Segmentation (interface specification, section 15.1)
  // ==========================================================================

  int a;
  int e_uci;
  int segments;
  int seg_a;
  int e_r;
  int k;
  int n_pc;
  bit filler;
  bit payload[];
  int llr[];
  ksc_model_code codes[2];

  function new(int a, int e_uci);
    this.a     = a;
    this.e_uci = e_uci;
    segments   = (a >= 1013 || (a >= 360 && e_uci >= 1088)) ? 2 : 1;
    seg_a      = (a + segments - 1) / segments;
    e_r        = e_uci / segments;
    k          = seg_a + ((a <= 19) ? 6 : 11);
    n_pc       = (a <= 19) ? 3 : 0;
    filler     = (segments == 2) && (a % 2 == 1);
  endfunction

  // Descriptor checks of section 7.3 that depend on A and E_UCI alone
  function bit valid();
    return a >= 12 && a <= 1706 && e_r <= 8192 && k + n_pc <= e_r;
  endfunction

  function int n_pc_wm();
    return (n_pc != 0 && e_r - k + 3 > 192) ? 1 : 0;
  endfunction

  // Code of segment r, built once
  function ksc_model_code code(int r);
    if (codes[r] == null) codes[r] = new(seg_a, e_r, 0, 1);
    return codes[r];
  endfunction

  // Bit j of segment r's payload, filler included
  function bit segment_bit(const ref bit full[], input int r, input int j);
    int index = r * seg_a + j - (filler ? 1 : 0);
    return (index < 0) ? 1'b0 : full[index];
  endfunction

  // ==========================================================================
  // Stimulus: random payload, each segment encoded and sent over BPSK AWGN
  // ==========================================================================

  function void draw(ksc_model_rng rng, real snr_db, ref real unquantized[]);
    payload     = new[a];
    llr         = new[e_uci];
    unquantized = new[e_uci];
    foreach (payload[i]) payload[i] = rng.coin();
    for (int r = 0; r < segments; r++) begin
      ksc_model_code seg = code(r);
      bit            bits[];
      bit            coded[];
      int            seg_llr[];
      real           seg_real[];
      bits = new[seg_a];
      foreach (bits[j]) bits[j] = segment_bit(payload, r, j);
      seg.encode(bits, '0, coded);
      ksc_model_frame::channel(coded, snr_db, rng, seg_llr, seg_real);
      foreach (seg_llr[m]) begin
        llr[r*e_r+m]         = seg_llr[m];
        unquantized[r*e_r+m] = seg_real[m];
      end
    end

    // the unused last LLR of an odd E_UCI with two segments
    for (int m = segments * e_r; m < e_uci; m++) begin
      llr[m]         = rng.range(-31, 31);
      unquantized[m] = real'(llr[m]);
    end
  endfunction

  // ==========================================================================
  // Model decode of the soft bits as the block holds them
  // ==========================================================================

  // Fixed point with the block's arithmetic, or floating point from the same 6-bit LLRs, at
  // list size 8 or 16. The payload is joined with the filler removed, whether or not the CRCs pass.
  function uci_outcome_t decode(ksc_model_scl scl, const ref int llr_in[], input bit fixed_point = 1,
                               input int list_size = 8);
    uci_outcome_t result;
    result.pass    = 1;
    result.metric  = 0;
    result.payload = new[a];
    scl.fixed_point = fixed_point;
    scl.list_size   = list_size;
    scl.et_en       = 0;
    scl.gate_on     = 0;
    scl.group_mask  = 16'h0001;
    for (int r = 0; r < segments; r++) begin
      ksc_model_code seg = code(r);
      real           chan[];
      bit            bits[];
      if (fixed_point) begin
        int part[];
        part = new[e_r];
        foreach (part[m]) part[m] = llr_in[r*e_r+m];
        seg.recover_fixed(part, chan);
      end else begin
        real part[];
        part = new[e_r];
        foreach (part[m]) part[m] = real'(llr_in[r*e_r+m]);
        seg.recover_float(part, chan);
      end
      scl.decode(seg, chan);
      if (!scl.uci_pass) result.pass = 0;
      if (int'(scl.result[0].metric) > result.metric) result.metric = int'(scl.result[0].metric);
      scl.payload(scl.survivor, bits);
      for (int j = 0; j < seg_a; j++) begin
        int index = r * seg_a + j - (filler ? 1 : 0);
        if (index >= 0) result.payload[index] = bits[j];
      end
    end
    return result;
  endfunction

  // A block error: a segment failed its CRC or the joined payload differs from the one sent
  function bit block_error(uci_outcome_t outcome);
    if (!outcome.pass) return 1;
    foreach (payload[i]) if (outcome.payload[i] != payload[i]) return 1;
    return 0;
  endfunction

  function string describe();
    return $sformatf("UCI A %0d E_UCI %0d (C %0d, a %0d, K %0d, n_PC %0d/%0d, E_r %0d)", a, e_uci, segments, seg_a, k,
                     n_pc, n_pc_wm(), e_r);
  endfunction
endclass

// ============================================================================
// Frame classes of the UCI accuracy tests
// ============================================================================

// Frame index i of a class gives A and E_UCI. The soft bits are drawn at Es/N0 = Eb/N0 +
// 10 log10(A / E_UCI), so that the code rates of a class meet at one Eb/N0.
//   pc  : A = 12 .. 19, E_UCI 200 (n_PC^wm = 0) or 224 (n_PC^wm = 1)
//   mid : A = 20 .. 359, one segment, rate 1/2, 1/3 or 2/9
//   seg : A = 360 .. 1,706, two segments, rate 1/2 or 1/3
function automatic void uci_class_frame(string name, int index, output int a, output int e_uci);
  int rates_mid[3] = '{2, 3, 9};
  case (name)
    "pc": begin
      a     = 12 + index % 8;
      e_uci = ((index / 8) % 2 == 0) ? 200 : 224;
    end
    "mid": begin
      a     = 20 + (index * 149) % 340;
      e_uci = (rates_mid[index%3] == 9) ? (9 * a + 1) / 2 : rates_mid[index%3] * a;
    end
    default: begin
      a     = 360 + (index * 431) % 1347;
      e_uci = (index % 2 == 0) ? 2 * a : 3 * a;
    end
  endcase
endfunction

function automatic real uci_es_n0(real eb_n0_db, int a, int e_uci);
  return eb_n0_db + 10.0 * $log10(real'(a) / real'(e_uci));
endfunction
