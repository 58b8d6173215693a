// ----------------------------------------------------------------------------
// ksc_tb_pbch.svh : PBCH frames with their expected MIB
// ----------------------------------------------------------------------------

// A frame of kind pbch: payload holds a', the 32 bits that entered CRC attachment, and
// record the 32 payload bits of a MIB_FOUND record, both from py3gpp nrBCH's inputs
class ksc_tb_mib_frame extends ksc_model_frame;
  int  cell_id;
  int  lmax;
  bit  record[32];
  real snr;
  bit  reference_ok;

  // LMAX codes 0 and 1 (L_max 4 and 8) descramble alike, code 3 is invalid
  function bit same_mib(int desc_cell_id, int desc_lmax);
    return desc_cell_id == cell_id && desc_lmax != 3 && ((desc_lmax == 2) == (lmax == 2));
  endfunction

  function string describe();
    return $sformatf("PBCH frame %0d (cell %0d, LMAX %0d, %0.1f dB, py3gpp %s)", index, cell_id, lmax, snr,
                     reference_ok ? "decodes" : "fails");
  endfunction
endclass

class ksc_tb_mib_file;

  static function void hex_bits(string path, int index, string text, ref bit bits[32]);
    if (text.len() != 8) $fatal(1, "pbch frames: %s: hex field of frame %0d", path, index);
    for (int i = 0; i < 32; i++) begin
      string digit = text.substr(i / 4, i / 4);
      bits[i] = ((digit.atohex() >> (3 - i % 4)) & 1) == 1;
    end
  endfunction

  // Reads the F, P, L and M lines of every frame. Any malformed field is fatal.
  static function void read(string path, ref ksc_tb_mib_frame frames[$]);
    int    fd;
    string token;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "pbch frames: cannot open %s", path);
    while ($fscanf(fd, "%s", token) == 1) begin
      ksc_tb_mib_frame frame;
      string           kind;
      string           text;
      string           snr_text;
      string           reference;
      bit              bits[32];
      if (token.len() > 0 && token[0] == "#") begin
        void'($fgets(text, fd));
        continue;
      end
      frame = new;
      if (token != "F" || $fscanf(fd, "%d %d %d %d %d %h %d %s", frame.a, frame.al, frame.e, frame.n, frame.k,
                                  frame.rnti, frame.index, kind) != 8 || kind != "pbch" || frame.a != 32 ||
          frame.e != 864)
        $fatal(1, "pbch frames: %s: bad F line after %0d frames", path, frames.size());
      frame.kind = kind;
      if ($fscanf(fd, "%s %s", token, text) != 2 || token != "P")
        $fatal(1, "pbch frames: %s: bad P line of frame %0d", path, frame.index);
      hex_bits(path, frame.index, text, bits);
      frame.payload = new[32];
      foreach (bits[i]) frame.payload[i] = bits[i];
      if ($fscanf(fd, "%s", token) != 1 || token != "L")
        $fatal(1, "pbch frames: %s: bad L line of frame %0d", path, frame.index);
      frame.llr = new[frame.e];
      for (int m = 0; m < frame.e; m++) begin
        int value;
        if ($fscanf(fd, "%h", value) != 1 || value < 0 || value > 255)
          $fatal(1, "pbch frames: %s: LLR %0d of frame %0d", path, m, frame.index);
        frame.llr[m] = (value >= 128) ? value - 256 : value;
        if (frame.llr[m] < -32 || frame.llr[m] > 31)
          $fatal(1, "pbch frames: %s: LLR outside 6 bits in frame %0d", path, frame.index);
      end
      if ($fscanf(fd, "%s %d %d %s %s %s", token, frame.cell_id, frame.lmax, text, snr_text, reference) != 6 ||
          token != "M" || frame.lmax > 2 || (reference != "ok" && reference != "error"))
        $fatal(1, "pbch frames: %s: bad M line of frame %0d", path, frame.index);
      hex_bits(path, frame.index, text, frame.record);
      frame.snr          = snr_text.atoreal();
      frame.reference_ok = (reference == "ok");
      frames.push_back(frame);
    end
    $fclose(fd);
  endfunction
endclass
