// Channel samples of the running bursts

localparam real FS = 640000.0;

// Burst waveform, one per slot
int n_slots;
int s_id[MAX_SLOTS];
int s_rcode[MAX_SLOTS];
int s_rolloff[MAX_SLOTS];
int s_tfrac[MAX_SLOTS];
int s_nsym[MAX_SLOTS];
int s_next[MAX_SLOTS];
int unsigned s_f0[MAX_SLOTS];
real s_toff[MAX_SLOTS];
real s_freq[MAX_SLOTS];
real s_rate[MAX_SLOTS];
real s_theta[MAX_SLOTS];
real s_drift[MAX_SLOTS];
real s_amp[MAX_SLOTS];
real s_sigma[MAX_SLOTS];
int unsigned s_acq_word[MAX_SLOTS];
longint s_last_issue[MAX_SLOTS];
int s_symbol[MAX_SLOTS][-LEAD_SYM:MAX_SYM-1];

// Root-raised-cosine pulse of unit energy, t in symbols
function automatic real rrc(real t, real alpha);
  real den;
  if (t == 0.0) return 1.0 - alpha + 4.0 * alpha / PI;
  if ((t - 1.0 / (4.0 * alpha)) ** 2 < 1e-18 || (t + 1.0 / (4.0 * alpha)) ** 2 < 1e-18) begin
    return (alpha / $sqrt(2.0)) * ((1.0 + 2.0 / PI) * $sin(PI / (4.0 * alpha)) +
                                   (1.0 - 2.0 / PI) * $cos(PI / (4.0 * alpha)));
  end
  den = PI * t * (1.0 - (4.0 * alpha * t) ** 2);
  return ($sin(PI * t * (1.0 - alpha)) + 4.0 * alpha * t * $cos(PI * t * (1.0 + alpha))) / den;
endfunction

// Channel sample of a slot at a frame offset from its first data frame
function automatic logic [31:0] channel_sample(int slot, int offset);
  real ts, rel, rel_s, acc, phase, re, im, tau;
  int  kc;
  real alpha;
  alpha = s_rolloff[slot] ? 0.35 : 0.25;
  ts = 4.0 * real'(1 << s_rcode[slot]) * (1.0 + s_drift[slot]);
  rel = real'(offset) - s_toff[slot];
  kc = $rtoi($floor(rel / ts - 0.5));
  acc = 0.0;
  for (int k = kc - 8; k <= kc + 9; k++) begin
    if (k >= -LEAD_SYM && k < s_nsym[slot]) begin
      tau = (rel - (real'(k) + 0.5) * ts) / ts;
      if (tau <= 8.0 && tau >= -8.0) acc += real'(s_symbol[slot][k]) * rrc(tau, alpha);
    end
  end
  rel_s = rel / FS;
  phase = s_theta[slot] + 2.0 * PI * (s_freq[slot] * rel_s + 0.5 * s_rate[slot] * rel_s * rel_s);
  phase += carrier_turn(slot, rel / ts);
  re = s_amp[slot] * acc * $cos(phase) + s_sigma[slot] * gauss();
  im = s_amp[slot] * acc * $sin(phase) + s_sigma[slot] * gauss();
  return {sat_round(im), sat_round(re)};
endfunction

function automatic int unsigned freq_word(real hz);
  return int'($rtoi($floor(hz / FS * 4294967296.0 + 0.5)));
endfunction
