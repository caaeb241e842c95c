// wk_rng: xorshift64 pseudo-random generator of the testbench agents. Each agent owns one,
// seeded from the test seed and the agent's own index, so a seed reproduces the run on any
// simulator.
class wk_rng;
  local longint unsigned state;

  function new(longint unsigned seed, int unsigned stream);
    state = seed ^ (64'h9E37_79B9_7F4A_7C15 * (64'(stream) + 1));
    if (state == 0) state = 64'h1;
    void'(next());
    void'(next());
  endfunction

  function longint unsigned next();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // Uniform in [lo, hi] (bounds inclusive; hi >= lo).
  function int unsigned range(int unsigned lo, int unsigned hi);
    longint unsigned span;
    span = 64'(hi - lo) + 1;
    return lo + int'(next() % span);
  endfunction

  // True with the given probability in percent.
  function bit chance(int unsigned percent);
    return (next() % 100) < 64'(percent);
  endfunction
endclass
