// fec_log: the bench's cycle count, failure report, measured figures and random numbers. The
// random numbers come from one xorshift generator seeded once from the +seed plusarg, so that a
// run does not depend on which process draws a number.
class fec_log;

  static longint unsigned cyc = 0;
  static longint unsigned state = 64'h9E37_79B9_7F4A_7C15;
  static string phase = "start";
  static int unsigned verbose = 0;

  static function void seed(int unsigned s);
    state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(s) * 64'hBF58_476D_1CE4_E5B9);
    if (state == 0) state = 1;
    repeat (8) void'(next());
  endfunction

  static function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // Uniform in 0..n-1 (0 when n is 0).
  static function int unsigned rnd(int unsigned n);
    if (n == 0) return 0;
    return int'(next() % 64'(n));
  endfunction

  // Uniform in lo..hi.
  static function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + rnd(hi - lo + 1);
  endfunction

  // True with probability p_milli / 1000.
  static function bit chance(int unsigned p_milli);
    return rnd(1000) < p_milli;
  endfunction

  static function void fail(string msg);
    $fatal(1, "FAIL cycle %0d phase %s: %s", cyc, phase, msg);
  endfunction

  static function void note(string msg);
    $display("[%0d] %s: %s", cyc, phase, msg);
  endfunction

  // One measured figure: "MEASURED fec <name> <value> <unit> (target <target>)".
  static function void measured(string name, string value, string unit, string target);
    $display("MEASURED fec %s %s %s (target %s)", name, value, unit, target);
  endfunction

endclass
