// =============================================================================
// lroc_tb_util.svh : reporting, random numbers and bit helpers
// =============================================================================

// -----------------------------------------------------------------------------
// Reporting
// -----------------------------------------------------------------------------
class lroc_report;
  static int errors    = 0;
  static int ambiguous = 0;
  static int verbosity = 0;
  static int max_print = 40;
  static int crossing  = 0;
  static int stop_at   = 0;

  static function void error(string msg);
    errors++;
    // Counted here and failed with $fatal at the end of the test, so the
    // summary lines are printed in both simulators.
    if (errors <= max_print) $display("ERROR [x%0d] %s", crossing, msg);
    else if (errors == max_print + 1) $display("[x%0d] further errors not printed", crossing);
  endfunction

  // The model could not decide an outcome that the test depends on, so the
  // stimulus must be changed; this counts as a failure of the test.
  static function void model_undecided(string msg);
    ambiguous++;
    error({"model cannot decide: ", msg});
  endfunction

  static function void info(string msg);
    $display("[x%0d] %s", crossing, msg);
  endfunction

  static function void debug(string msg);
    if (verbosity > 0) $display("[x%0d] %s", crossing, msg);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
// A private xorshift generator keeps every stream the same in both simulators.
class lroc_rng;
  bit [31:0] state;

  function new(int unsigned seed = 1);
    state = seed ^ 32'h9E37_79B9;
    if (state == 0) state = 32'h1234_5678;
    void'(next());
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // uniform in 0 .. n-1
  function int below(int n);
    if (n <= 1) return 0;
    return int'(next() % n);
  endfunction

  function int range(int lo, int hi);
    return lo + below(hi - lo + 1);
  endfunction

  // true with probability num / den
  function bit chance(int num, int den);
    return below(den) < num;
  endfunction

  // exponential gap with the given mean, at least 1
  function int exp_gap(real mean);
    real u;
    u = (real'(next() % 1000000) + 0.5) / 1000000.0;
    return 1 + int'(-mean * $ln(u));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Bit helpers
// -----------------------------------------------------------------------------
typedef bit bit_q_t[$];

function automatic void push_bits(ref bit q[$], input bit [63:0] value, input int width);
  for (int i = width - 1; i >= 0; i--) q.push_back(value[i]);
endfunction

function automatic int popcount4(bit [3:0] v);
  return int'(v[0]) + int'(v[1]) + int'(v[2]) + int'(v[3]);
endfunction

function automatic int mod_pos(int a, int m);
  int r;
  r = a % m;
  if (r < 0) r += m;
  return r;
endfunction
