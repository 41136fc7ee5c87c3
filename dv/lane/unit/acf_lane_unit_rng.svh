// Random source of the lane unit testbenches, identical in every simulator.
// Included inside the testbench module, which seeds rng_state first.

int unsigned rng_state;

function automatic int unsigned rnd32();
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 17);
  rng_state = rng_state ^ (rng_state << 5);
  return rng_state;
endfunction

function automatic int rnd(int range);
  int unsigned limit;
  limit = range;
  return int'(rnd32() % limit);
endfunction
