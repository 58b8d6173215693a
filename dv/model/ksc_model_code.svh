// ----------------------------------------------------------------------------
// ksc_model_code.svh : polar code construction, encoder and rate recovery
// ----------------------------------------------------------------------------

typedef enum int {
  RM_REPEAT,
  RM_PUNCTURE,
  RM_SHORTEN
} rm_mode_e;

class ksc_model_code;

  // ==========================================================================
  // Parameters and tables of one code
  // ==========================================================================

  int                      a;
  int                      k;
  int                      e;
  int                      n;
  int                      n_log;
  bit                      pbch;
  rm_mode_e                mode;
  int                      shift;
  bit                      frozen    [N_MAX];
  bit                      forced    [N_MAX];
  int                      info_pos  [K_MAX];
  int                      interleave[K_MAX];
  info_entry_t             entry     [K_MAX];
  int                      subblock  [N_MAX];
  logic        [CRC_W-1:0] seed;

  // A DCI of A payload bits in E coded bits, or the PBCH code when pbch is set
  function new(int a, int e, bit pbch = 0);
    this.a    = a;
    this.e    = e;
    this.pbch = pbch;
    this.k    = a + CRC_W;
    build();
  endfunction

  // ==========================================================================
  // Construction
  // ==========================================================================

  static function int ceil_log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  static function int select_n_log(int k, int e);
    int n1 = ceil_log2(e);
    int n2 = ceil_log2(8 * k);
    int n;
    if ((8 * e <= 9 * (1 << (n1 - 1))) && (16 * k < 9 * e)) n1--;
    n = (n1 < n2) ? n1 : n2;
    if (n > N_LOG_DCI_MAX) n = N_LOG_DCI_MAX;
    if (n < N_LOG_MIN) n = N_LOG_MIN;
    return n;
  endfunction

  function void build();
    int threshold;
    int taken;
    int base;

    if (k > K_MAX || k > e) $fatal(1, "code: K = %0d does not fit E = %0d", k, e);
    n_log = select_n_log(k, e);
    n     = 1 << n_log;
    if (e >= n) mode = RM_REPEAT;
    else if (16 * k <= 7 * e) mode = RM_PUNCTURE;
    else mode = RM_SHORTEN;

    // de-repetition shift, the largest s with N 2^s <= E
    shift = 0;
    if (mode == RM_REPEAT) while ((n << (shift + 1)) <= e) shift++;

    // sub-block interleaver J
    for (int j = 0; j < n; j++) begin
      subblock[j] = int'(SUBBLOCK_PATTERN[(32*j)/n]) * (n / 32) + j % (n / 32);
    end

    // rate-matching freeze
    foreach (forced[i]) forced[i] = 0;
    if (mode == RM_PUNCTURE) begin
      for (int j = 0; j < n - e; j++) forced[subblock[j]] = 1;
      if (4 * e >= 3 * n) threshold = (3 * n - 2 * e + 3) / 4;
      else threshold = (9 * n - 4 * e + 15) / 16;
      for (int i = 0; i < threshold && i < n; i++) forced[i] = 1;
    end else if (mode == RM_SHORTEN) begin
      for (int j = e; j < n; j++) forced[subblock[j]] = 1;
    end

    // K most reliable positions that are not forced frozen
    foreach (frozen[i]) frozen[i] = 1;
    taken = 0;
    for (int r = RELIABILITY_LEN - 1; r >= 0 && taken < k; r--) begin
      int position = int'(RELIABILITY_512[r]);
      if (position < n && !forced[position]) begin
        frozen[position] = 0;
        taken++;
      end
    end
    if (taken != k) $fatal(1, "code: K = %0d does not fit N = %0d, E = %0d", k, n, e);
    taken = 0;
    for (int i = 0; i < n; i++) begin
      if (!frozen[i]) begin
        info_pos[taken] = i;
        taken++;
      end
    end

    // input interleaver filtered for K
    base  = K_MAX - k;
    taken = 0;
    for (int m = 0; m < IL_PATTERN_LEN; m++) begin
      if (int'(IL_PATTERN_MAX[m]) >= base) begin
        interleave[taken] = int'(IL_PATTERN_MAX[m]) - base;
        taken++;
      end
    end

    // CRC columns and seed
    seed = '0;
    if (!pbch) begin
      for (int m = 0; m < CRC_W; m++) seed ^= CRC24C_XPOW[a+CRC_W+m];
    end
    for (int j = 0; j < k; j++) begin
      int source = interleave[j];
      entry[j]       = '0;
      entry[j].index = K_W'(source);
      if (source < a) begin
        entry[j].is_crc = 1'b0;
        entry[j].value  = CRC24C_XPOW[a+CRC_W-1-source];
      end else begin
        entry[j].is_crc = 1'b1;
        entry[j].value  = CRC_W'(source - a);
      end
    end
  endfunction

  // ==========================================================================
  // Code-table words
  // ==========================================================================

  function code_param_t param(int group, int ctx, logic [NUM_RNTI-1:0] rnti_mask);
    code_param_t p;
    p.group     = GROUP_W'(group);
    p.dtype     = pbch ? 2'(DESC_PBCH) : 2'(DESC_DCI);
    p.ctx       = CTX_W'(ctx);
    p.n_log     = N_LOG_W'(n_log);
    p.k         = K_W'(k);
    p.a         = A_W'(a);
    p.rnti_mask = rnti_mask;
    p.crc_seed  = seed;
    return p;
  endfunction

  // Bits at positions N and above are not u positions and carry filler
  function logic [CODE_DATA_W-1:0] frozen_word(int w, logic [CODE_DATA_W-1:0] filler = '0);
    logic [CODE_DATA_W-1:0] word;
    for (int b = 0; b < CODE_DATA_W; b++) begin
      int position = CODE_DATA_W * w + b;
      word[b] = (position < n) ? frozen[position] : filler[b];
    end
    return word;
  endfunction

  function int frozen_words();
    return (n + CODE_DATA_W - 1) / CODE_DATA_W;
  endfunction

  function logic [CODE_DATA_W-1:0] info_word(int w);
    logic [CODE_DATA_W-1:0] word = '0;
    for (int slot = 0; slot < INFO_PER_WORD; slot++) begin
      int index = INFO_PER_WORD * w + slot;
      if (index < k) word[INFO_ENTRY_W*slot+:INFO_ENTRY_W] = entry[index];
    end
    return word;
  endfunction

  function int info_words();
    return (k + INFO_PER_WORD - 1) / INFO_PER_WORD;
  endfunction

  // ==========================================================================
  // Encoder
  // ==========================================================================

  // CRC24C by shift register over 24 ones (DCI) and the payload, p[0] first
  static function logic [CRC_W-1:0] crc24c(const ref bit payload[], input int a, input bit prefix);
    logic [CRC_W-1:0] state = '0;
    int total = prefix ? a + CRC_W : a;
    for (int m = 0; m < total; m++) begin
      bit data = (prefix && m < CRC_W) ? 1'b1 : payload[prefix?m-CRC_W : m];
      bit feedback = data ^ state[CRC_W-1];
      state = state << 1;
      if (feedback) state ^= CRC24C_POLY;
    end
    return state;
  endfunction

  // c = payload followed by the CRC, RNTI on the last 16 CRC bits
  function void attach(const ref bit payload[], input logic [RNTI_W-1:0] rnti, ref bit c[]);
    logic [CRC_W-1:0] crc = crc24c(payload, a, !pbch);
    c = new[k];
    for (int i = 0; i < a; i++) c[i] = payload[i];
    for (int j = 0; j < CRC_W; j++) begin
      c[a+j] = crc[CRC_W-1-j];
      if (!pbch && j >= CRC_UNMASKED) c[a+j] ^= rnti[RNTI_W-1-(j-CRC_UNMASKED)];
    end
  endfunction

  // x = u G_N in place
  static function void polar_transform(ref bit x[], input int size);
    for (int half = 1; half < size; half *= 2) begin
      for (int block = 0; block < size; block += 2 * half) begin
        for (int i = 0; i < half; i++) x[block+i] ^= x[block+half+i];
      end
    end
  endfunction

  function void codeword(const ref bit c[], ref bit x[]);
    x = new[n];
    foreach (x[i]) x[i] = 0;
    for (int j = 0; j < k; j++) x[info_pos[j]] = c[interleave[j]];
    polar_transform(x, n);
  endfunction

  // E coded bits after sub-block interleaving and bit selection
  function void rate_match(const ref bit x[], ref bit coded[]);
    coded = new[e];
    for (int m = 0; m < e; m++) begin
      int index;
      case (mode)
        RM_REPEAT:   index = m % n;
        RM_PUNCTURE: index = m + n - e;
        default:     index = m;
      endcase
      coded[m] = x[subblock[index]];
    end
  endfunction

  function void encode(const ref bit payload[], input logic [RNTI_W-1:0] rnti, ref bit coded[]);
    bit c[];
    bit x[];
    attach(payload, rnti, c);
    codeword(c, x);
    rate_match(x, coded);
  endfunction

  // ==========================================================================
  // Rate recovery
  // ==========================================================================

  // Division by 2^places, rounding half away from zero
  static function int scale_down(int value, int places);
    if (places == 0) return value;
    if (value >= 0) return (value + (1 << (places - 1))) >>> places;
    return -((-value + (1 << (places - 1))) >>> places);
  endfunction

  // Fixed point: inputs clamped to 6 bits, repeats summed exactly, saturated, then scaled down
  // by 2^shift
  function void recover_fixed(const ref int llr[], ref real chan[]);
    int y[];
    y    = new[n];
    chan = new[n];
    foreach (y[i]) y[i] = 0;
    for (int m = 0; m < e; m++) begin
      int value = llr[m];
      if (value > LLR_CH_MAX) value = LLR_CH_MAX;
      if (value < -LLR_CH_MAX) value = -LLR_CH_MAX;
      case (mode)
        RM_REPEAT:   y[m%n] += value;
        RM_PUNCTURE: y[m+n-e] = value;
        default:     y[m] = value;
      endcase
    end
    if (mode == RM_SHORTEN) for (int j = e; j < n; j++) y[j] = LLR_MAX;
    for (int j = 0; j < n; j++) begin
      int value = y[j];
      if (value > LLR_MAX) value = LLR_MAX;
      if (value < -LLR_MAX) value = -LLR_MAX;
      if (mode == RM_REPEAT) value = scale_down(value, shift);
      chan[subblock[j]] = real'(value);
    end
  endfunction

  // Floating point: no clamping, shortened bits certain
  function void recover_float(const ref real llr[], ref real chan[]);
    real y[];
    y    = new[n];
    chan = new[n];
    foreach (y[i]) y[i] = 0.0;
    for (int m = 0; m < e; m++) begin
      case (mode)
        RM_REPEAT:   y[m%n] += llr[m];
        RM_PUNCTURE: y[m+n-e] = llr[m];
        default:     y[m] = llr[m];
      endcase
    end
    if (mode == RM_SHORTEN) for (int j = e; j < n; j++) y[j] = 1.0e9;
    for (int j = 0; j < n; j++) chan[subblock[j]] = y[j];
  endfunction

endclass
