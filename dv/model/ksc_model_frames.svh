// ----------------------------------------------------------------------------
// ksc_model_frames.svh : frame files and a portable noise source
// ----------------------------------------------------------------------------

// ============================================================================
// Random numbers
// ============================================================================

// xorshift64* with Box-Muller, so that every simulator draws the same stimulus for a seed
class ksc_model_rng;
  logic [63:0] state;
  bit          spare_valid;
  real         spare;

  function new(longint unsigned seed);
    state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hBF58_476D_1CE4_E5B9);
    if (state == '0) state = 64'h1;
    spare_valid = 0;
    repeat (4) void'(next());
  endfunction

  function logic [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function bit coin();
    return range(0, 1) == 1;
  endfunction

  // integer in lo .. hi
  function int range(int lo, int hi);
    logic [63:0] value = next();
    return lo + int'(value[63:32] % (hi - lo + 1));
  endfunction

  // uniform in (0, 1)
  function real uniform();
    logic [63:0] value = next();
    return (real'(value[63:11]) + 0.5) / 9007199254740992.0;
  endfunction

  function real gaussian();
    real radius;
    real angle;
    if (spare_valid) begin
      spare_valid = 0;
      return spare;
    end
    radius      = $sqrt(-2.0 * $ln(uniform()));
    angle       = 6.283185307179586 * uniform();
    spare       = radius * $sin(angle);
    spare_valid = 1;
    return radius * $cos(angle);
  endfunction
endclass

// ============================================================================
// Frames
// ============================================================================

class ksc_model_frame;
  int           a;
  int           al;
  int           e;
  int           n;
  int           k;
  logic  [15:0] rnti;
  int           index;
  string        kind;
  bit           payload[];
  int           llr    [];

  // BPSK at Es/N0 snr_db, LLR = 8 (s + w) rounded and clamped to 6 bits
  static function void channel(const ref bit coded[], input real snr_db, ksc_model_rng rng,
                               ref int llr[], ref real unquantized[]);
    real sigma = $sqrt(0.5 / (10.0 ** (snr_db / 10.0)));
    llr = new[coded.size()];
    unquantized = new[coded.size()];
    foreach (coded[m]) begin
      real received = (coded[m] ? -1.0 : 1.0) + sigma * rng.gaussian();
      real scaled = 8.0 * received;
      int  value = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
      if (value > 31) value = 31;
      if (value < -32) value = -32;
      llr[m] = value;
      unquantized[m] = scaled;
    end
  endfunction
endclass

class ksc_model_frame_file;

  // List size of a run, +list_size=8 (the default) or +list_size=16
  static function int list_size_arg();
    int list_size = 8;
    if ($value$plusargs("list_size=%d", list_size) && list_size != 8 && list_size != 16)
      $fatal(1, "frames: +list_size=%0d, expected 8 or 16", list_size);
    return list_size;
  endfunction

  // Reads every frame of a file written by the stimulus generator. Any malformed field is fatal.
  static function void read(string path, ref ksc_model_frame frames[$]);
    int    fd;
    string token;
    int    line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "frames: cannot open %s", path);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      ksc_model_frame frame;
      string payload_text;
      string kind;
      int    fields;
      if (token.len() > 0 && token[0] == "#") begin
        string rest;
        void'($fgets(rest, fd));
        continue;
      end
      if (token != "F") $fatal(1, "frames: %s: expected F, found %s", path, token);
      frame = new;
      fields = $fscanf(
          fd,
          "%d %d %d %d %d %h %d %s",
          frame.a,
          frame.al,
          frame.e,
          frame.n,
          frame.k,
          frame.rnti,
          frame.index,
          kind
      );
      if (fields != 8) $fatal(1, "frames: %s: bad F line after frame %0d", path, line_number);
      frame.kind = kind;
      if ((kind == "uci" || kind == "uci_noise") && (frame.al != 0 || frame.rnti != 0))
        $fatal(1, "frames: %s: UCI frame %0d has an aggregation level or RNTI", path, frame.index);
      if ($fscanf(fd, "%s %s", token, payload_text) != 2 || token != "P")
        $fatal(1, "frames: %s: bad P line of frame %0d", path, frame.index);
      if (payload_text == "-") begin
        if (kind == "dci" || kind == "uci")
          $fatal(1, "frames: %s: frame %0d has no payload", path, frame.index);
        frame.payload = new[0];
      end else begin
        if (payload_text.len() != (frame.a + 3) / 4)
          $fatal(1, "frames: %s: payload length of frame %0d", path, frame.index);
        frame.payload = new[frame.a];
        for (int i = 0; i < frame.a; i++) begin
          string digit = payload_text.substr(i / 4, i / 4);
          int    value = digit.atohex();
          frame.payload[i] = ((value >> (3 - i % 4)) & 1) == 1;
        end
      end
      if ($fscanf(fd, "%s", token) != 1 || token != "L")
        $fatal(1, "frames: %s: bad L line of frame %0d", path, frame.index);
      frame.llr = new[frame.e];
      for (int m = 0; m < frame.e; m++) begin
        int value;
        if ($fscanf(fd, "%h", value) != 1 || value < 0 || value > 255)
          $fatal(1, "frames: %s: LLR %0d of frame %0d", path, m, frame.index);
        frame.llr[m] = (value >= 128) ? value - 256 : value;
        if (frame.llr[m] < -32 || frame.llr[m] > 31)
          $fatal(1, "frames: %s: LLR outside 6 bits in frame %0d", path, frame.index);
      end
      line_number++;
      frames.push_back(frame);
    end
    $fclose(fd);
  endfunction
endclass
