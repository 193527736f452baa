// Random numbers of the matcher's unit testbenches.
package skr_match_unit_pkg;

  // The testbenches keep their own generator, so both simulators see the same
  // stimulus for a seed.
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic void random_seed(int seed);
    rng_state = 64'h2545_F491_4F6C_DD1D ^ longint'(seed);
    void'(random_word());
  endfunction

  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return random_range(0, 99) < percent;
  endfunction

endpackage
