// =============================================================================
// tb_util_pkg.sv : random numbers shared by the unit testbenches
// =============================================================================

package tb_util_pkg;
  import eru_pkg::*;

  // ===========================================================================
  // Seed
  // ===========================================================================

  // +seed=N, or 1 without it
  function automatic int plusarg_seed();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // ===========================================================================
  // Random sources
  // ===========================================================================

  // Every source is a xorshift generator kept in the testbench, so a seed
  // gives the same run in every simulator.
  virtual class random_source;
    protected longint unsigned state;

    pure virtual function int unsigned next_random();

    // Two calls in one expression would be evaluated in an order that
    // depends on the simulator, so wide values are built here.
    function logic [63:0] next_random_wide();
      logic [63:0] result;
      result[63:32] = next_random();
      result[31:0]  = next_random();
      return result;
    endfunction

    // Uniform in low..high
    virtual function int pick(int low, int high);
      return low + int'(next_random() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next_random() % 100) < percent;
    endfunction

    function bit chance_permille(int permille);
      return int'(next_random() % 1000) < permille;
    endfunction

    // One of the two ends of low..high
    function int pick_end(int low, int high);
      return chance(50) ? low : high;
    endfunction

    function int pick_l(mode_t mode);
      if (mode == MODE_PAM4) return pick(PAM4_L_MIN, PAM4_L_MAX);
      return pick(L_MIN, L_MAX);
    endfunction
  endclass

  // xorshift64, bits 47 to 16 of the state
  class xorshift_source extends random_source;
    function new(longint unsigned salt, int seed);
      state = salt ^ longint'(seed);
      repeat (4) void'(next_random());
    endfunction

    virtual function int unsigned next_random();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[47:16];
    endfunction
  endclass

  // xorshift64*, upper half of the scrambled state
  class xorshift_star_source extends random_source;
    function new(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hBF58_476D_1CE4_E5B9);
      if (state == 0) state = 1;
    endfunction

    virtual function int unsigned next_random();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction
  endclass

  // ===========================================================================
  // Draws outside a class
  // ===========================================================================

  // One source, chosen and seeded by the testbench before its first draw
  random_source draw_source;

  function automatic void seed_xorshift(longint unsigned salt, int seed);
    xorshift_source source;
    source      = new(salt, seed);
    draw_source = source;
  endfunction

  function automatic void seed_xorshift_star(int unsigned seed);
    xorshift_star_source source;
    source      = new(seed);
    draw_source = source;
  endfunction

  function automatic int unsigned next_random();
    return draw_source.next_random();
  endfunction

  function automatic logic [63:0] next_random_wide();
    return draw_source.next_random_wide();
  endfunction

  function automatic int pick(int low, int high);
    return draw_source.pick(low, high);
  endfunction

  function automatic bit chance(int percent);
    return draw_source.chance(percent);
  endfunction

  function automatic bit chance_permille(int permille);
    return draw_source.chance_permille(permille);
  endfunction

  function automatic int pick_end(int low, int high);
    return draw_source.pick_end(low, high);
  endfunction

  function automatic int pick_l(mode_t mode);
    return draw_source.pick_l(mode);
  endfunction

  // ===========================================================================
  // Simulator draws
  // ===========================================================================

  // Each call draws from the calling thread's own generator. A thread that
  // never calls seed_urandom draws from the seed that the simulator gave it.
  function automatic void seed_urandom(int seed);
    void'($urandom(seed));
  endfunction

  function automatic bit urandom_percent(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit urandom_chance(int permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic int urandom_l(mode_t mode);
    if (mode == MODE_PAM4) return $urandom_range(PAM4_L_MAX, PAM4_L_MIN);
    return $urandom_range(L_MAX, L_MIN);
  endfunction

endpackage
