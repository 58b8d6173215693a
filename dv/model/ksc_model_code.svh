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
  bit                      frozen    [    N_MAX];
  bit                      forced    [    N_MAX];
  int                      info_pos  [UCI_K_MAX];
  int                      interleave[UCI_K_MAX];
  info_entry_t             entry     [    K_MAX];
  int                      subblock  [    N_MAX];
  logic        [CRC_W-1:0] seed;

  // UCI segment: CRC length, parity-check bits and their positions
  bit                      uci;
  int                      l_crc;
  int                      n_pc;
  int                      n_pc_wm;
  bit                      pc        [    N_MAX];

  // Coded-bit interleaver of UCI, e_m leaves as f_(bil_out[m])
  int                      bil_out   [       ];

  // List size of the decode, carried in the code parameter word
  bit                      list16;

  // A DCI of A payload bits in E coded bits, the PBCH code when pbch is set, or one UCI segment
  // of a payload bits in E_r = e coded bits when uci is set
  function new(int a, int e, bit pbch = 0, bit uci = 0);
    this.a    = a;
    this.e    = e;
    this.pbch = pbch;
    this.uci  = uci;
    if (uci) begin
      l_crc   = (a <= UCI_A_PC_MAX) ? CRC6_W : CRC11_W;
      k       = a + l_crc;
      n_pc    = (a <= UCI_A_PC_MAX) ? UCI_PC_BITS : 0;
      n_pc_wm = (n_pc == UCI_PC_BITS && e - k + UCI_PC_BITS > UCI_PC_WM_LIMIT) ? 1 : 0;
      build_uci();
    end else begin
      l_crc   = CRC_W;
      k       = a + CRC_W;
      n_pc    = 0;
      n_pc_wm = 0;
      build();
    end
  endfunction

  // ==========================================================================
  // Construction
  // ==========================================================================

  static function int ceil_log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  static function int select_n_log(int k, int e, int n_log_max = N_LOG_DCI_MAX);
    int n1 = ceil_log2(e);
    int n2 = ceil_log2(8 * k);
    int n;
    if ((8 * e <= 9 * (1 << (n1 - 1))) && (16 * k < 9 * e)) n1--;
    n = (n1 < n2) ? n1 : n2;
    if (n > n_log_max) n = n_log_max;
    if (n < N_LOG_MIN) n = N_LOG_MIN;
    return n;
  endfunction

  function void build();
    int taken;
    int base;

    if (k > K_MAX || k > e) $fatal(1, "code: K = %0d does not fit E = %0d", k, e);
    n_log = select_n_log(k, e);
    rate_match_setup();

    // K most reliable positions that are not forced frozen
    foreach (pc[i]) pc[i] = 0;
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

  // Mode, de-repetition shift, sub-block interleaver and rate-matching freeze for n_log
  function void rate_match_setup();
    int threshold;

    n = 1 << n_log;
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
  endfunction

  // UCI segment: Q_I of K + n_PC positions, parity-check positions, no interleaver, no seed
  function void build_uci();
    int reliable[$];
    int taken;
    int wm_position;
    int wm_weight;

    if (k > UCI_K_MAX || k + n_pc > e || e > UCI_ER_MAX)
      $fatal(1, "code: UCI segment K = %0d with %0d PC bits does not fit E = %0d", k, n_pc, e);
    n_log = select_n_log(k, e, N_LOG_MAX);
    rate_match_setup();

    // Q_I, most reliable first
    for (int r = RELIABILITY_1024_LEN - 1; r >= 0 && reliable.size() < k + n_pc; r--) begin
      int position = int'(RELIABILITY_1024[r]);
      if (position < n && !forced[position]) reliable.push_back(position);
    end
    if (reliable.size() != k + n_pc)
      $fatal(1, "code: UCI K + n_PC = %0d does not fit N = %0d, E = %0d", k + n_pc, n, e);

    // n_PC - n_PC^wm least reliable, then the lightest row among the K most reliable
    foreach (pc[i]) pc[i] = 0;
    for (int j = 0; j < n_pc - n_pc_wm; j++) pc[reliable[k+n_pc-1-j]] = 1;
    if (n_pc_wm != 0) begin
      wm_position = reliable[0];
      wm_weight   = $countones(wm_position);
      for (int j = 1; j < k; j++) begin
        if ($countones(reliable[j]) < wm_weight) begin
          wm_position = reliable[j];
          wm_weight   = $countones(wm_position);
        end
      end
      pc[wm_position] = 1;
    end

    foreach (frozen[i]) frozen[i] = 1;
    foreach (reliable[j]) frozen[reliable[j]] = 0;
    taken = 0;
    for (int i = 0; i < n; i++) begin
      if (!frozen[i] && !pc[i]) begin
        info_pos[taken]   = i;
        interleave[taken] = taken;
        taken++;
      end
    end
    seed = '0;
    bil_pattern(e, bil_out);
  endfunction

  // Coded-bit interleaver of E bits: a triangle of T rows filled row by row, with empty cells
  // past E, read column by column. target[m] is the output index of input bit m.
  static function void bil_pattern(int e, ref int target[]);
    int rows = 0;
    int start[];
    int taken = 0;
    while (rows * (rows + 1) / 2 < e) rows++;
    start = new[rows];
    for (int i = 0; i < rows; i++) start[i] = (i == 0) ? 0 : start[i-1] + rows - (i - 1);
    target = new[e];
    for (int j = 0; j < rows; j++) begin
      for (int i = 0; i < rows - j; i++) begin
        int place = start[i] + j;
        if (place < e) begin
          target[place] = taken;
          taken++;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Code-table words
  // ==========================================================================

  function code_param_t param(int group, int ctx, logic [NUM_RNTI-1:0] rnti_mask);
    code_param_t p;
    p        = '0;
    p.list16 = list16;
    if (uci) begin
      p.uci   = 1'b1;
      p.crc11 = (l_crc == CRC11_W);
      p.group = GROUP_W'(group);
      p.dtype = 2'(DESC_UCI);
      p.ctx   = CTX_W'(ctx);
      p.n_log = N_LOG_W'(n_log);
      p.k     = K_W'(k);
      return p;
    end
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
    if (uci) return 0;
    return (k + INFO_PER_WORD - 1) / INFO_PER_WORD;
  endfunction

  function logic [CODE_DATA_W-1:0] pc_word(int w);
    logic [CODE_DATA_W-1:0] word = '0;
    for (int b = 0; b < CODE_DATA_W; b++) begin
      int position = CODE_DATA_W * w + b;
      if (position < n) word[b] = pc[position];
    end
    return word;
  endfunction

  function int pc_words();
    return uci ? (n + CODE_DATA_W - 1) / CODE_DATA_W : 0;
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

  // CRC6 or CRC11 remainder of count bits, zero initial state. Over a whole segment word c the
  // remainder is zero exactly when its CRC bits match.
  static function int crc_uci(const ref bit bits[], input int count, input int l_crc);
    int poly = (l_crc == CRC6_W) ? int'(CRC6_POLY) : int'(CRC11_POLY);
    int state = 0;
    for (int m = 0; m < count; m++) begin
      bit feedback = bits[m] ^ state[l_crc-1];
      state = (state << 1) & ((1 << l_crc) - 1);
      if (feedback) state ^= poly;
    end
    return state;
  endfunction

  // c = payload followed by the CRC, RNTI on the last 16 CRC bits (UCI: parity bits, no RNTI)
  function void attach(const ref bit payload[], input logic [RNTI_W-1:0] rnti, ref bit c[]);
    logic [CRC_W-1:0] crc;
    if (uci) begin
      int parity = crc_uci(payload, a, l_crc);
      c = new[k];
      for (int i = 0; i < a; i++) c[i] = payload[i];
      for (int j = 0; j < l_crc; j++) c[a+j] = parity[l_crc-1-j];
      return;
    end
    crc = crc24c(payload, a, !pbch);
    c   = new[k];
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

  // One step of the parity-check register y0 .. y4 (bit m is y_m): rotate, then y0 ^= u
  static function logic [4:0] pc_step(logic [4:0] state, bit u);
    logic [4:0] rotated = {state[0], state[4:1]};
    rotated[0] ^= u;
    return rotated;
  endfunction

  // u before the transform, parity-check bits from the register
  function void uci_word(const ref bit c[], ref bit u[]);
    logic [4:0] state = '0;
    int next = 0;
    u = new[n];
    for (int i = 0; i < n; i++) begin
      logic [4:0] rotated = pc_step(state, 1'b0);
      u[i] = 0;
      if (pc[i]) u[i] = rotated[0];
      else if (!frozen[i]) begin
        u[i] = c[next];
        next++;
      end
      state = pc_step(state, u[i]);
    end
  endfunction

  function void codeword(const ref bit c[], ref bit x[]);
    if (uci) begin
      uci_word(c, x);
      polar_transform(x, n);
      return;
    end
    x = new[n];
    foreach (x[i]) x[i] = 0;
    for (int j = 0; j < k; j++) x[info_pos[j]] = c[interleave[j]];
    polar_transform(x, n);
  endfunction

  // E coded bits after sub-block interleaving, bit selection and, for UCI, the coded-bit
  // interleaver
  function void rate_match(const ref bit x[], ref bit coded[]);
    coded = new[e];
    for (int m = 0; m < e; m++) begin
      int index;
      int target = uci ? bil_out[m] : m;
      case (mode)
        RM_REPEAT:   index = m % n;
        RM_PUNCTURE: index = m + n - e;
        default:     index = m;
      endcase
      coded[target] = x[subblock[index]];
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

  // Fixed point: inputs clamped to 6 bits, repeats summed exactly, scaled down by 2^shift, then
  // saturated
  function void recover_fixed(const ref int llr[], ref real chan[]);
    int y[];
    y    = new[n];
    chan = new[n];
    foreach (y[i]) y[i] = 0;
    for (int m = 0; m < e; m++) begin
      int value = llr[uci?bil_out[m] : m];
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
      if (mode == RM_REPEAT) value = scale_down(value, shift);
      if (value > LLR_MAX) value = LLR_MAX;
      if (value < -LLR_MAX) value = -LLR_MAX;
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
      real value = llr[uci?bil_out[m] : m];
      case (mode)
        RM_REPEAT:   y[m%n] += value;
        RM_PUNCTURE: y[m+n-e] = value;
        default:     y[m] = value;
      endcase
    end
    if (mode == RM_SHORTEN) for (int j = e; j < n; j++) y[j] = 1.0e9;
    for (int j = 0; j < n; j++) chan[subblock[j]] = y[j];
  endfunction

endclass
