package cbm_tb_pkg;

  // xorshift generator, seeded by the bench, so that every simulator draws the same values
  function automatic int unsigned next_rand(ref int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic real gauss(ref int unsigned state);
    real u1, u2;
    u1 = (real'(next_rand(state) % 1000000) + 0.5) / 1000000.0;
    u2 = real'(next_rand(state) % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

endpackage
