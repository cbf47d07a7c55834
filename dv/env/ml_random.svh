class ml_random;  // own xorshift, so a stream depends on its seed alone
  bit  [63:0] state;
  bit         have_spare;
  real        spare;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    repeat (4) void'(next());
  endfunction

  function bit [31:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + (next() % (high - low + 1));
  endfunction

  function real uniform();
    return (real'(next()) + 0.5) / 4294967296.0;
  endfunction

  function bit chance(int unsigned percent);
    return (next() % 100) < percent;
  endfunction

  function real gaussian();
    real radius, angle;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 6.283185307179586 * uniform();
    spare = radius * $sin(angle);
    have_spare = 1;
    return radius * $cos(angle);
  endfunction
endclass
