// Simulator-independent random numbers

// Included inside a testbench module, which declares and seeds
// logic [63:0] rng_state for this xorshift stream.

function automatic int unsigned rand32();
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 7);
  rng_state = rng_state ^ (rng_state << 17);
  return rng_state[63:32];
endfunction

function automatic int rand_range(input int low, input int high);
  return low + int'(rand32() % 32'(high - low + 1));
endfunction

function automatic bit chance(input int percent);
  return (rand32() % 100) < 32'(percent);
endfunction
