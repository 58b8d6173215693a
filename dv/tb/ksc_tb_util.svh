// ----------------------------------------------------------------------------
// ksc_tb_util.svh : logging, plusargs and random numbers
// ----------------------------------------------------------------------------

// ============================================================================
// Log and error count
// ============================================================================

class ksc_tb_log;
  static int errors     = 0;
  static int checks     = 0;
  static int error_stop = 50;
  static int verbose    = 0;
  static virtual ksc_tb_sys_if sys;

  static function longint unsigned now();
    return (sys == null) ? 0 : sys.cycle;
  endfunction

  static function void info(string message);
    $display("[%0d] %s", now(), message);
  endfunction

  static function void debug(string message);
    if (verbose > 0) $display("[%0d] %s", now(), message);
  endfunction

  // Errors are counted and printed, and the test ends with one $fatal, so that every
  // simulator reports all of them instead of stopping at the first
  static function void error(string message);
    errors++;
    $display("[%0d] ERROR: %s", now(), message);
    if (errors >= error_stop) $fatal(1, "TEST FAILED: %0d errors, stopping", errors);
  endfunction

  // Port activity in reset fails the reset tests; elsewhere it is noted once, so that one
  // fault does not fail every test
  static bit strict_reset = 0;
  static bit reset_noted  = 0;

  static function void reset_port(string message);
    if (strict_reset) begin
      error(message);
    end else if (!reset_noted) begin
      reset_noted = 1;
      $display("[%0d] NOTE: %s (checked by the reset tests)", now(), message);
    end
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction
endclass

// ============================================================================
// Plusargs
// ============================================================================

function automatic int arg_int(string name, int default_value);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return default_value;
endfunction

function automatic string arg_str(string name, string default_value);
  string value;
  if ($value$plusargs({name, "=%s"}, value)) return value;
  return default_value;
endfunction

// ============================================================================
// Random numbers on the process seed
// ============================================================================

function automatic int rand_range(int lo, int hi);
  if (hi <= lo) return lo;
  return lo + int'($urandom_range(hi - lo, 0));
endfunction

// True with probability percent / 100
function automatic bit chance(int percent);
  return ($urandom_range(99, 0) < percent);
endfunction
