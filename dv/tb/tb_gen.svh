// Stimulus generators: seeded LCG, input images (shower, occupancy, saturation) and context images.
// The rules are fixed and written down in the test plan; nothing here depends on results.

typedef enum int {
  CTX_SIGNED,    // weights uniform in [-31, 31], small random biases, shifts 7 / 10
  CTX_POSITIVE,  // weights uniform in [0, 31], zero biases, shifts 8 / 12
  CTX_WIDE       // as SIGNED with SHIFT_L2 8 and latent biases U[16, 48] output LSB
} ctx_profile_e;

// 64-bit LCG with the MMIX constants; the upper half is the output.
function automatic int unsigned lcg_next(inout longint unsigned state);
  state = state * 64'd6364136223846793005 + 64'd1442695040888963407;
  return state[63:32];
endfunction

// Uniform integer in [lo, hi].
function automatic int lcg_range(inout longint unsigned state, input int lo, input int hi);
  int unsigned span;
  span = int'(hi - lo + 1);
  return lo + int'(lcg_next(state) % span);
endfunction

// Uniform real in [0, 1).
function automatic real lcg_real(inout longint unsigned state);
  return real'(lcg_next(state)) / 4294967296.0;
endfunction

function automatic longint unsigned seed_state(input int unsigned base, input int unsigned salt);
  longint unsigned state;
  state = (64'(base) << 20) ^ (64'(salt) * 64'h9E3779B97F4A7C15);
  void'(lcg_next(state));
  void'(lcg_next(state));
  return state;
endfunction

// Map position of cell c (Arithmetic, Map).
function automatic int cell_row(input int c);
  return (c % 16) / 4 + (((c / 16) == 2) ? 4 : 0);
endfunction

function automatic int cell_col(input int c);
  return (c % 16) % 4 + (((c / 16) == 1) ? 4 : 0);
endfunction

// Largest code whose value does not exceed v.
function automatic int encode_value(input int v);
  int expo;
  if (v <= 0) return 0;
  if (v < 32) return v;
  expo = 1;
  while (expo < 15 && (64 << (expo - 1)) <= v) expo++;
  if ((64 << (expo - 1)) <= v) return 511;
  return (expo << 5) | ((v >> (expo - 1)) - 32);
endfunction

function automatic int decode_value(input int code);
  int expo;
  expo = (code >> 5) & 15;
  if (expo == 0) return code & 31;
  return (32 + (code & 31)) << (expo - 1);
endfunction

// Shower: 2-D Gaussian over the map. Centre uniform over a random cell (+-0.5 cell), width
// sigma uniform in [0.6, 2.0] cells, energy log-uniform in [50, 12800] value units.
function automatic void gen_shower(inout longint unsigned state, output int codes[NUM_CELLS]);
  int  centre_cell;
  real cy;
  real cx;
  real sigma;
  real energy;
  real dy;
  real dx;
  real v;
  centre_cell = lcg_range(state, 0, NUM_CELLS - 1);
  cy = real'(cell_row(centre_cell)) + lcg_real(state) - 0.5;
  cx = real'(cell_col(centre_cell)) + lcg_real(state) - 0.5;
  sigma = 0.6 + 1.4 * lcg_real(state);
  energy = 50.0 * $pow(2.0, 8.0 * lcg_real(state));
  for (int c = 0; c < NUM_CELLS; c++) begin
    dy = real'(cell_row(c)) - cy;
    dx = real'(cell_col(c)) - cx;
    v = energy * $exp(-(dy * dy + dx * dx) / (2.0 * sigma * sigma)) /
        (2.0 * 3.14159265358979 * sigma * sigma);
    codes[c] = encode_value($rtoi(v));
  end
endfunction

// Occupancy: each cell non-zero with probability frac, exponent uniform 0..5, mantissa uniform.
function automatic void gen_occupancy(inout longint unsigned state, input real frac,
                                      output int codes[NUM_CELLS]);
  int expo;
  for (int c = 0; c < NUM_CELLS; c++) begin
    codes[c] = 0;
    if (lcg_real(state) < frac) begin
      expo = lcg_range(state, 0, 5);
      codes[c] = (expo << 5) | lcg_range(state, (expo == 0) ? 1 : 0, 31);
    end
  end
endfunction

// Saturation: every cell at exponent 12..15.
function automatic void gen_saturated(inout longint unsigned state, output int codes[NUM_CELLS]);
  for (int c = 0; c < NUM_CELLS; c++) begin
    codes[c] = (lcg_range(state, 12, 15) << 5) | lcg_range(state, 0, 31);
  end
endfunction

function automatic void gen_random_codes(inout longint unsigned state, output int codes[NUM_CELLS]);
  for (int c = 0; c < NUM_CELLS; c++) codes[c] = lcg_range(state, 0, 511);
endfunction

// ---------------------------------------------------------------- contexts
int ctx_w1[L1_TAPS][L1_FILTERS];
int ctx_w2[NUM_LATENTS][L1_OUTPUTS];
int ctx_bias[16];
int ctx_sh1;
int ctx_sh2;
int ctx_thr;

// Context rule: weights from the LCG seeded by (test seed, bank); shifts from the fan-in so
// that activations stay in range: SIGNED sh = ceil(log2(sqrt(fan-in) * 31)) (+2 for the 0..63
// latent range), POSITIVE sh = ceil(log2(fan-in * 15.5)) (+2 likewise).
function automatic void gen_context(input longint unsigned seed_in, input ctx_profile_e profile,
                                    input int threshold);
  /* verilator lint_off UNUSEDSIGNAL */  // read through inout arguments only
  longint unsigned state;
  /* verilator lint_on UNUSEDSIGNAL */
  int wlo;
  state = seed_in;
  wlo   = (profile == CTX_POSITIVE) ? 0 : -31;
  for (int r = 0; r < L1_TAPS; r++)
  for (int f = 0; f < L1_FILTERS; f++) ctx_w1[r][f] = lcg_range(state, wlo, 31);
  for (int n = 0; n < NUM_LATENTS; n++)
  for (int i = 0; i < L1_OUTPUTS; i++) ctx_w2[n][i] = lcg_range(state, wlo, 31);
  if (profile == CTX_SIGNED) begin
    ctx_sh1 = 7;
    ctx_sh2 = 10;
    for (int b = 0; b < 4; b++) ctx_bias[b] = lcg_range(state, -(4 << ctx_sh1), 4 << ctx_sh1);
    for (int b = 4; b < 16; b++) ctx_bias[b] = lcg_range(state, -(4 << ctx_sh2), 4 << ctx_sh2);
  end else if (profile == CTX_WIDE) begin
    // no 0..63 margin and latents centred on 32: spread over the whole range, both ends clipped
    ctx_sh1 = 7;
    ctx_sh2 = 8;
    for (int b = 0; b < 4; b++) ctx_bias[b] = lcg_range(state, -(4 << ctx_sh1), 4 << ctx_sh1);
    for (int b = 4; b < 16; b++) ctx_bias[b] = lcg_range(state, 16 << ctx_sh2, 48 << ctx_sh2);
  end else begin
    ctx_sh1 = 8;
    ctx_sh2 = 12;
    for (int b = 0; b < 16; b++) ctx_bias[b] = 0;
  end
  ctx_thr = threshold;
endfunction

// Every weight of a layer equal; layer-1 and latent biases equal.
function automatic void gen_uniform_context(input int w1v, input int w2v, input int b1,
                                            input int b2, input int sh1, input int sh2);
  for (int r = 0; r < L1_TAPS; r++) for (int f = 0; f < L1_FILTERS; f++) ctx_w1[r][f] = w1v;
  for (int n = 0; n < NUM_LATENTS; n++) for (int i = 0; i < L1_OUTPUTS; i++) ctx_w2[n][i] = w2v;
  for (int b = 0; b < 16; b++) ctx_bias[b] = (b < 4) ? b1 : b2;
  ctx_sh1 = sh1;
  ctx_sh2 = sh2;
  ctx_thr = 0;
endfunction

// Context image of the scratch context (Context bank and image).
function automatic void pack_context(output int unsigned img[CTX_IMAGE_WORDS]);
  int k;
  int row;
  int lane;
  for (int i = 0; i < CTX_IMAGE_WORDS; i++) img[i] = 0;
  for (int r = 0; r < L1_TAPS; r++)
  for (int f = 0; f < L1_FILTERS; f++) img[CTX_WORDS*r] |= (int'(ctx_w1[r][f]) & 32'h3F) << (6 * f);
  for (int n = 0; n < NUM_LATENTS; n++) begin
    for (int i = 0; i < L1_OUTPUTS; i++) begin
      k = 64 * n + i;
      row = k % 10;
      lane = k / 10;
      img[CTX_WORDS*row+1+lane/5] |= (int'(ctx_w2[n][i]) & 32'h3F) << (6 * (lane % 5));
    end
  end
  for (int r = 0; r < 8; r++) begin
    img[CTX_WORDS*r+CTX_PARAM_WORD] = (ctx_bias[2*r] & 32'hFFFF) |
        ((ctx_bias[2*r+1] & 32'hFFFF) << 16);
  end
  img[CTX_WORDS*8+CTX_PARAM_WORD] = (ctx_sh1 & 15) | ((ctx_sh2 & 15) << 4);
  img[CTX_WORDS*9+CTX_PARAM_WORD] = ctx_thr & 63;
endfunction
