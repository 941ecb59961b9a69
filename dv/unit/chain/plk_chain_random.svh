// Deterministic random numbers

localparam real PI = 3.14159265358979323846;

longint unsigned rng_state = RNG_SEED;

function automatic int unsigned rnd32();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state[31:0];
endfunction

function automatic real uniform();
  return (real'(rnd32()) + 0.5) / 4294967296.0;
endfunction

function automatic real gauss();
  return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
endfunction

function automatic logic [15:0] sat_round(real value);
  real r;
  r = $floor(value + 0.5);
  if (r > 32767.0) r = 32767.0;
  if (r < -32768.0) r = -32768.0;
  return 16'($rtoi(r));
endfunction
