/* ============================================================================
 * rbd_model_fe.c : fixed-point front end, floor to symbol writes
 * ============================================================================ */
#include <stdlib.h>
#include <string.h>

#include "rbd_model_fe.h"

/* ============================================================================
 * Burst format and widths
 * ============================================================================ */
#define PREAMBLE_SYMBOLS 64
#define SEGMENT_SYMBOLS  32
#define PILOT_SYMBOLS    2
#define MAX_DATA         3794
#define WINDOW_EARLY     16
#define HYPOTHESES       RBD_FE_HYPOTHESES
#define PAIRS            (HYPOTHESES - 1)

#define SAMPLE_W         12
#define Z_SHIFT          8
#define REF_SHIFT        4
#define FACTOR_FRAC      4
#define NOISE_MAX        65535
#define SHIFT_OFF        15
#define NOISE_SHIFT_MAX  12

static const char unique_word_hex[] = "27078790D8419FFB11FE98682C47F16F";

typedef struct {
  long long re;
  long long im;
} cint_t;

/* ============================================================================
 * Integer helpers
 * ============================================================================ */
static int sign_extend(int value, int bits) {
  int mask = 1 << (bits - 1);
  value &= (1 << bits) - 1;
  return (value ^ mask) - mask;
}

static long long clamp(long long value, long long low, long long high) {
  if (value < low) return low;
  if (value > high) return high;
  return value;
}

/* Multiplies by j^q */
static cint_t rotate_quarter(cint_t z, int q) {
  cint_t out;
  switch (q & 3) {
    case 0:
      out = z;
      break;
    case 1:
      out.re = -z.im;
      out.im = z.re;
      break;
    case 2:
      out.re = -z.re;
      out.im = -z.im;
      break;
    default:
      out.re = z.im;
      out.im = -z.re;
      break;
  }
  return out;
}

static cint_t cmul_conj(cint_t a, cint_t b) {
  cint_t out;
  out.re = a.re * b.re + a.im * b.im;
  out.im = a.im * b.re - a.re * b.im;
  return out;
}

/* ============================================================================
 * Unique word
 * ============================================================================ */
static int unique_word_index(int k) {
  int digit = k / 2;
  char c = unique_word_hex[sizeof(unique_word_hex) - 2 - digit];
  int nibble = (c >= 'A') ? c - 'A' + 10 : c - '0';
  return (nibble >> (2 * (k % 2))) & 3;
}

/* Rotation j^code that removes the phase step from symbol k-1 to k */
static int diff_code(int k) { return (unique_word_index(k - 1) - unique_word_index(k)) & 3; }

/* ============================================================================
 * Samples
 * ============================================================================ */
static const int *stream;
static int stream_count;

static cint_t sample_at(int n) {
  cint_t x = {0, 0};
  if (n >= 0 && n < stream_count) {
    x.re = sign_extend(stream[n], SAMPLE_W);
    x.im = sign_extend(stream[n] >> SAMPLE_W, SAMPLE_W);
  }
  return x;
}

/* ============================================================================
 * Ingress noise floor
 * ============================================================================ */
#define FLOOR_ACC_W      28
#define FLOOR_COUNT_MAX  16383
#define CHECKPOINT_MASK  63
#define HOLD_TAIL        32
#define RESTORE_LEAD     32

typedef struct {
  long long accumulator;
  int       depth;
  int       count;
} floor_state_t;

static void floor_update(floor_state_t *state, long long power, int shift) {
  long long base = state->accumulator;
  int depth = state->depth;

  state->count = state->count < FLOOR_COUNT_MAX ? state->count + 1 : FLOOR_COUNT_MAX;
  if (depth < shift && ((state->count >> (depth + 1)) & 1)) {
    base = state->accumulator << 1;
    state->depth = depth + 1;
  } else if (depth > shift) {
    base = state->accumulator >> 1;
    state->depth = depth - 1;
  }
  state->accumulator = (base + power - (state->accumulator >> depth)) & ((1LL << FLOOR_ACC_W) - 1);
}

int rbd_fe_noise_floor(const int *samples, int count, const int *nominal, const int *length,
                       int windows, int shift, int *floor) {
  floor_state_t state = {0, 0, 0};
  long long hold_end = -1;
  int window = 0;
  int n;

  if (samples == NULL || nominal == NULL || length == NULL || floor == NULL || windows < 0 || count < 0)
    return -1;
  if (shift > NOISE_SHIFT_MAX) shift = NOISE_SHIFT_MAX;
  if (shift < 0) shift = 0;
  stream = samples;
  stream_count = count;

  /* Each window takes the state before its checkpoint P and holds the
     carrier from P to 32 samples past its nominal end, because the restore
     discards every sample between P and the request. */
  for (n = 0; window < windows; n++) {
    while (window < windows) {
      long long restore = ((long long)nominal[window] - RESTORE_LEAD) & ~(long long)CHECKPOINT_MASK;
      if (restore > n) break;
      floor[window] = (int)((state.accumulator >> state.depth) & 0xFFFF);
      if (floor[window] < 1) floor[window] = 1;
      hold_end = (long long)nominal[window] + 2LL * length[window] + HOLD_TAIL;
      window++;
    }
    if (n < count && n >= hold_end) {
      cint_t x = sample_at(n);
      floor_update(&state, (x.re * x.re + x.im * x.im + (1 << (Z_SHIFT - 1))) >> Z_SHIFT, shift);
    }
  }
  return 0;
}

/* ============================================================================
 * Preamble detector
 * ============================================================================ */
static cint_t correlate(int start) {
  cint_t sum = {0, 0};
  int k;

  for (k = 1; k < PREAMBLE_SYMBOLS; k++) {
    cint_t z = cmul_conj(sample_at(start + 2 * k), sample_at(start + 2 * k - 2));
    z.re = (z.re + (1 << (Z_SHIFT - 1))) >> Z_SHIFT;
    z.im = (z.im + (1 << (Z_SHIFT - 1))) >> Z_SHIFT;
    z = rotate_quarter(z, diff_code(k));
    sum.re += z.re;
    sum.im += z.im;
  }
  return sum;
}

static int detect(int nominal, int previous_end, const rbd_fe_cfg_t *cfg, rbd_fe_out_t *out) {
  cint_t corr[HYPOTHESES];
  long long single[HYPOTHESES];
  long long best_power = -1;
  int window_start = nominal - WINDOW_EARLY;
  int best = -1;
  int first_eligible = 0;
  long long noise;
  int h;

  for (h = 0; h < HYPOTHESES; h++) {
    corr[h] = correlate(window_start + h);
    single[h] = corr[h].re * corr[h].re + corr[h].im * corr[h].im;
    out->corr_re[h] = (int)corr[h].re;
    out->corr_im[h] = (int)corr[h].im;
  }

  /* Pairs before the carrier's last end are not eligible */
  if (previous_end >= 0) {
    long long gap = (long long)previous_end - nominal + 15;
    if (gap > 0) first_eligible = gap > PAIRS ? PAIRS : (int)gap;
  }

  /* Best eligible pair, the first of equal powers */
  for (h = first_eligible; h < PAIRS; h++) {
    long long power = single[h] + single[h + 1];
    if (power > best_power) {
      best_power = power;
      best = h;
    }
  }

  noise = clamp(cfg->noise, 0, NOISE_MAX);
  out->noise = (int)noise;
  out->threshold = ((long long)cfg->detect_factor * noise * noise) << (2 * REF_SHIFT - FACTOR_FRAC);
  if (best < 0) return 0;

  out->hypothesis = single[best + 1] > single[best] ? best + 1 : best;
  out->phasor_re = (int)(corr[best].re + corr[best + 1].re);
  out->phasor_im = (int)(corr[best].im + corr[best + 1].im);
  out->power = best_power;
  if (best_power <= out->threshold) return 0;
  if (llabs(out->phasor_im) > out->phasor_re || out->phasor_re <= 0) return 0;
  out->detected = 1;
  return 1;
}

/* ============================================================================
 * Preamble estimator
 * ============================================================================ */
#define LAGS             3
#define TAPS             5
#define GROUP_MAX        5
#define STORE_SAMPLES    164
#define VECTOR_ITER      16
#define ROTATE_ITER      18
#define ROTATE_INPUT     16000
#define ROTATE_GAIN      159188
#define EIGHTH_TURN_16   8192
#define ISI_SLOPE        27

static const int vector_table[VECTOR_ITER] = {524288, 309505, 163534, 83012, 41667, 20854,
                                              10430,  5215,   2608,   1304,  652,   326,
                                              163,    81,     41,     20};
static const int rotate_table[ROTATE_ITER] = {1048576, 619011, 327068, 166025, 83335, 41708,
                                              20859,   10430,  5215,   2608,   1304,  652,
                                              326,     163,    81,     41,     20,    10};
static const int lag_symbols[LAGS] = {4, 16, 32};
static const int lag_shifts[LAGS] = {2, 4, 5};

static long long wrap_signed(long long value, int bits) {
  long long mask = (1LL << bits) - 1;
  long long sign = 1LL << (bits - 1);
  value &= mask;
  return (value ^ sign) - sign;
}

static long long sat_signed(long long value, int bits) {
  return clamp(value, -(1LL << (bits - 1)), (1LL << (bits - 1)) - 1);
}

/* Vectoring CORDIC of a group sharing one scaling shift */
static void vector_group(const cint_t *in, int count, int *magnitude, int *angle) {
  unsigned long long bits = 0;
  int top = -1;
  int shift;
  int member;

  for (member = 0; member < count; member++) {
    bits |= (unsigned long long)llabs(wrap_signed(in[member].re, 32)) & 0xFFFFFFFFULL;
    bits |= (unsigned long long)llabs(wrap_signed(in[member].im, 32)) & 0xFFFFFFFFULL;
  }
  while (bits >> (top + 1)) top++;
  shift = top >= 13 ? top - 12 : 0;

  for (member = 0; member < count; member++) {
    long long x = wrap_signed(wrap_signed(in[member].re, 32) >> shift, 16);
    long long y = wrap_signed(wrap_signed(in[member].im, 32) >> shift, 16);
    long long z = 0;
    int i;

    if (x < 0) {
      x = -x;
      y = -y;
      z = 1LL << 21;
    }
    x = wrap_signed(x << 6, 24);
    y = wrap_signed(y << 6, 24);
    for (i = 0; i < VECTOR_ITER; i++) {
      long long x_shift = x >> i;
      long long y_shift = y >> i;
      if (y < 0) {
        x = wrap_signed(x - y_shift, 24);
        y = wrap_signed(y + x_shift, 24);
        z = wrap_signed(z - vector_table[i], 22);
      } else {
        x = wrap_signed(x + y_shift, 24);
        y = wrap_signed(y - x_shift, 24);
        z = wrap_signed(z + vector_table[i], 22);
      }
    }
    magnitude[member] = (int)(((x + 32) >> 6) & 0x1FFFF);
    angle[member] = (int)(((z + 32) >> 6) & 0xFFFF);
  }
}

/* Unit phasor of angle phi (UQ0.16 turns) from the rotation CORDIC */
static cint_t rotate_phasor(int phi) {
  long long x = (long long)ROTATE_INPUT << 7;
  long long y = 0;
  long long z;
  cint_t out;
  int i;

  if (((phi >> 15) ^ (phi >> 14)) & 1) {
    x = -x;
    phi ^= 0x8000;
  }
  z = wrap_signed((long long)phi << 7, 23);
  for (i = 0; i < ROTATE_ITER; i++) {
    long long x_shift = x >> i;
    long long y_shift = y >> i;
    if (z < 0) {
      x = wrap_signed(x + y_shift, 25);
      y = wrap_signed(y - x_shift, 25);
      z = wrap_signed(z + rotate_table[i], 23);
    } else {
      x = wrap_signed(x - y_shift, 25);
      y = wrap_signed(y + x_shift, 25);
      z = wrap_signed(z - rotate_table[i], 23);
    }
  }
  out.re = sat_signed((x * ROTATE_GAIN + (1LL << 24)) >> 25, 16);
  out.im = sat_signed((y * ROTATE_GAIN + (1LL << 24)) >> 25, 16);
  out.re = (out.re + 4) >> 3;
  out.im = (out.im + 4) >> 3;
  return out;
}

/* Window store sample, zero outside the 164 stored samples */
static int store_base;

static cint_t store_sample(int n) {
  cint_t zero = {0, 0};
  if (n < store_base || n >= store_base + STORE_SAMPLES) return zero;
  return sample_at(n);
}

static int estimate(int nominal, int data_symbols, rbd_fe_out_t *out) {
  cint_t even[PREAMBLE_SYMBOLS + 2];
  cint_t odd[PREAMBLE_SYMBOLS + 1];
  cint_t y[PREAMBLE_SYMBOLS];
  cint_t phasor[PREAMBLE_SYMBOLS];
  cint_t group[GROUP_MAX];
  cint_t tap[TAPS];
  int magnitude[GROUP_MAX];
  int angle[GROUP_MAX];
  int start = nominal - WINDOW_EARLY + out->hypothesis;
  int length = PREAMBLE_SYMBOLS + data_symbols +
               PILOT_SYMBOLS * ((data_symbols + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS);
  long long f;
  long long rotation;
  long long numerator;
  long long denominator;
  long long fraction;
  long long offset;
  int centre;
  int k;
  int t;

  /* Samples kept from the window store */
  store_base = (int)((nominal - WINDOW_EARLY - 1) & ~3LL);
  for (k = 0; k < PREAMBLE_SYMBOLS + 2; k++) even[k] = store_sample(start - 2 + 2 * k);
  for (k = 0; k < PREAMBLE_SYMBOLS + 1; k++) odd[k] = store_sample(start - 1 + 2 * k);
  for (k = 0; k < PREAMBLE_SYMBOLS; k++) y[k] = rotate_quarter(even[k + 1], -unique_word_index(k));

  /* Lag correlations */
  for (t = 0; t < LAGS; t++) {
    int lag = lag_symbols[t];
    cint_t sum = {0, 0};
    for (k = lag; k < PREAMBLE_SYMBOLS; k++) {
      cint_t product = cmul_conj(y[k], y[k - lag]);
      sum.re = wrap_signed(sum.re + product.re, 32);
      sum.im = wrap_signed(sum.im + product.im, 32);
    }
    group[t] = sum;
  }

  /* Frequency cascade, Q0.24 turns per symbol */
  {
    cint_t pair;
    pair.re = out->phasor_re;
    pair.im = out->phasor_im;
    vector_group(&pair, 1, magnitude, angle);
    f = wrap_signed((long long)angle[0] << 8, 24);
  }
  vector_group(group, LAGS, magnitude, angle);
  for (t = 0; t < LAGS; t++) {
    long long residual = wrap_signed(((long long)angle[t] << 8) - (f << lag_shifts[t]), 24);
    f = wrap_signed(f + (residual >> lag_shifts[t]), 24);
  }

  /* Derotation phasors about the preamble centre */
  rotation = wrap_signed((63 * f) >> 1, 24);
  for (k = 0; k < PREAMBLE_SYMBOLS; k++) {
    long long unsigned_angle = rotation & 0xFFFFFF;
    int phi = (int)(((unsigned_angle >> 8) + ((unsigned_angle >> 7) & 1)) & 0xFFFF);
    phasor[k] = rotate_phasor(phi);
    rotation = wrap_signed(rotation - f, 24);
  }

  /* Timing taps from two samples early to two late */
  for (t = 0; t < TAPS; t++) {
    cint_t sum = {0, 0};
    for (k = 0; k < PREAMBLE_SYMBOLS; k++) {
      cint_t w;
      cint_t a;
      switch (t) {
        case 0: w = even[k]; break;
        case 1: w = odd[k]; break;
        case 2: w = even[k + 1]; break;
        case 3: w = odd[k + 1]; break;
        default: w = even[k + 2]; break;
      }
      a = rotate_quarter(w, -unique_word_index(k));
      sum.re = wrap_signed(sum.re + a.re * phasor[k].re - a.im * phasor[k].im, 32);
      sum.im = wrap_signed(sum.im + a.re * phasor[k].im + a.im * phasor[k].re, 32);
    }
    tap[t] = sum;
  }

  /* Centre tap and parabola fraction */
  vector_group(tap, TAPS, magnitude, angle);
  if (magnitude[1] > magnitude[2] && magnitude[1] >= magnitude[3]) {
    centre = 1;
  } else if (magnitude[3] > magnitude[2]) {
    centre = 3;
  } else {
    centre = 2;
  }
  numerator = (long long)magnitude[centre + 1] - magnitude[centre - 1];
  denominator = 4LL * magnitude[centre] - 2LL * magnitude[centre - 1] - 2LL * magnitude[centre + 1];
  if (denominator <= 0 || 2 * llabs(numerator) >= denominator) {
    fraction = 512;
  } else {
    fraction = (llabs(numerator) << 10) / denominator;
  }
  {
    long long square = (fraction * fraction) >> 10;
    long long slope = 1184 - ((square * 678) >> 10);
    long long delta = (fraction * slope) >> 10;
    if (numerator < 0) delta = -delta;
    offset = delta + (long long)(centre - 2) * 1024;
  }
  out->phase = (angle[centre] - EIGHTH_TURN_16) & 0xFFFF;

  /* The lags were taken at the detected hypothesis, and the offset's
     intersymbol interference turns their angles by a known slope */
  out->freq = (int)wrap_signed(wrap_signed(f + ISI_SLOPE * offset + 128, 24) >> 8, 16);

  /* Results */
  out->start_sample = (int)(nominal - WINDOW_EARLY + out->hypothesis + (offset >> 10));
  out->start_frac = (int)((offset >> 2) & 0xFF);
  out->end_sample = out->start_sample + 2 * length;
  out->met_timing = (int)wrap_signed((((long long)out->hypothesis - 16) << 8) + (offset >> 2), 16);
  out->met_freq = out->freq;
  out->estimated = 1;
  return length;
}

/* ============================================================================
 * Timing engine
 * ============================================================================ */
#define RECIP_ONE        (1LL << 20)
#define SIXTH            10923
#define GAIN_SHIFT_BIAS  4
#define SYMBOL_LIMIT     2047
#define STEP_LIMIT       (1LL << 15)
#define LOOP_STATE_W     24
#define STROBE_W         48
#define FRAC_BITS        16
#define MU_SHIFT         4

typedef struct {
  long long mantissa;
  int       shift;
} gain_t;

/* Gain mantissa and shift of rbd_reciprocal, with the Farrow factor six
   folded in */
static gain_t burst_gain(int amplitude) {
  gain_t gain;
  long long a = amplitude & 0xFFFF;
  long long mantissa;
  int lead = 0;

  if (a == 0) {
    mantissa = 65535;
  } else {
    long long n;
    long long d;
    long long seed;
    long long product;
    long long error;
    long long refined;
    int j;
    while ((a >> (lead + 1)) != 0) lead++;
    n = (a << (15 - lead)) & 0xFFFF;
    d = 4 * n;
    j = (int)((n >> 8) & 0x7F);
    seed = (RECIP_ONE + (257 + 2 * j) / 2) / (257 + 2 * j);
    product = (d * seed) & ((1LL << 30) - 1);
    error = ((~product) >> 10) & ((1LL << 20) - 1);
    refined = seed * error;
    mantissa = (((refined + (1LL << 15) + (1LL << 13)) & 0xFFFFFFFFLL) >> 16) & 0xFFFF;
  }
  gain.mantissa = ((mantissa * SIXTH) >> 14) & 0xFFFF;
  gain.shift = lead + GAIN_SHIFT_BIAS;
  return gain;
}

/* Taps from the burst end on read zero */
static long long tap_end;

static long long sample_part(long long position, int part) {
  cint_t x = {0, 0};
  if (position < tap_end) x = sample_at((int)position);
  return part ? x.im : x.re;
}

/* Six times the cubic Lagrange interpolant at mu, from samples b, x0, x1, x2 */
static long long farrow(long long first, long long mu, int part) {
  long long b = sample_part(first, part);
  long long x0 = sample_part(first + 1, part);
  long long x1 = sample_part(first + 2, part);
  long long x2 = sample_part(first + 3, part);
  long long c0 = 6 * x0;
  long long c1 = -2 * b - 3 * x0 + 6 * x1 - x2;
  long long c2 = 3 * b - 6 * x0 + 3 * x1;
  long long c3 = -b + 3 * x0 - 3 * x1 + x2;
  long long m1 = 16 * mu;
  long long m2 = (mu * mu) >> 8;
  long long m3 = (m2 * mu) >> 12;
  return ((c0 << 16) + c1 * m1 + c2 * m2 + c3 * m3 + (1LL << 15)) >> 16;
}

static long long scale(long long value, gain_t gain) {
  long long product = value * gain.mantissa;
  return clamp(((product >> (gain.shift - 1)) + 1) >> 1, -SYMBOL_LIMIT, SYMBOL_LIMIT);
}

static long long round_shift(long long value, int shift) {
  if (shift == 0) return value;
  return (value + (1LL << (shift - 1))) >> shift;
}

static void timing_engine(int length, const rbd_fe_cfg_t *cfg, rbd_fe_out_t *out) {
  gain_t gain = burst_gain(cfg->amplitude);
  long long strobe = ((long long)out->start_sample << FRAC_BITS) + ((long long)out->start_frac << 8);
  long long integrator = 0;
  long long previous_i = 0;
  long long previous_q = 0;
  int k;

  tap_end = (long long)out->start_sample + 2LL * length;
  for (k = 0; k < length; k++) {
    long long position = strobe >> FRAC_BITS;
    long long mu = (strobe & 0xFFFF) >> MU_SHIFT;
    long long on_i = scale(farrow(position - 1, mu, 0), gain);
    long long on_q = scale(farrow(position - 1, mu, 1), gain);
    long long mid_i = scale(farrow(position - 2, mu, 0), gain);
    long long mid_q = scale(farrow(position - 2, mu, 1), gain);
    long long error = 0;
    long long proportional = 0;
    long long step;

    out->word[k] = (int)(((on_q & 0xFFF) << SAMPLE_W) | (on_i & 0xFFF));

    /* Gardner error and loop filter */
    if (k > 0) error = ((on_i - previous_i) * mid_i + (on_q - previous_q) * mid_q) >> 4;
    if (cfg->loop_kp_shift < SHIFT_OFF) proportional = round_shift(error, cfg->loop_kp_shift);
    if (cfg->loop_ki_shift < SHIFT_OFF)
      integrator = wrap_signed(integrator + round_shift(error, cfg->loop_ki_shift), LOOP_STATE_W);
    step = clamp(wrap_signed(proportional + integrator, LOOP_STATE_W), -STEP_LIMIT, STEP_LIMIT);

    strobe = (strobe + (2LL << FRAC_BITS) - step) & ((1LL << STROBE_W) - 1);
    previous_i = on_i;
    previous_q = on_q;
  }
  out->symbols = length;
}

/* ============================================================================
 * Front end of one burst
 * ============================================================================ */
int rbd_fe_run(const int *samples, int count, int nominal, int previous_end, int data_symbols,
               const rbd_fe_cfg_t *cfg, rbd_fe_out_t *out) {
  int length;

  if (samples == NULL || cfg == NULL || out == NULL || count <= 0) return -1;
  if (data_symbols < 1 || data_symbols > MAX_DATA) return -1;
  memset(out, 0, sizeof(*out));
  stream = samples;
  stream_count = count;

  if (!detect(nominal, previous_end, cfg, out)) return 0;
  length = estimate(nominal, data_symbols, out);
  timing_engine(length, cfg, out);
  return 0;
}

/* ============================================================================
 * Single stages, for the unit testbenches
 * ============================================================================ */
int rbd_fe_estimate(const int *samples, int count, int nominal, int hypothesis, int phasor_re,
                    int phasor_im, int data_symbols, rbd_fe_out_t *out) {
  if (samples == NULL || out == NULL || count <= 0) return -1;
  if (hypothesis < 0 || hypothesis >= HYPOTHESES || data_symbols < 1 || data_symbols > MAX_DATA) return -1;
  memset(out, 0, sizeof(*out));
  stream = samples;
  stream_count = count;

  out->detected = 1;
  out->hypothesis = hypothesis;
  out->phasor_re = phasor_re;
  out->phasor_im = phasor_im;
  estimate(nominal, data_symbols, out);
  return 0;
}

int rbd_fe_timing(const int *samples, int count, int start_sample, int start_frac, int length,
                  int amplitude, int kp_shift, int ki_shift, int *word) {
  static rbd_fe_out_t out;
  rbd_fe_cfg_t cfg;
  int n;

  if (samples == NULL || word == NULL || count <= 0) return -1;
  if (length < 1 || length > RBD_FE_MAX_SYMBOLS || start_frac < 0 || start_frac > 255) return -1;
  stream = samples;
  stream_count = count;

  memset(&cfg, 0, sizeof(cfg));
  cfg.amplitude = amplitude;
  cfg.loop_kp_shift = kp_shift;
  cfg.loop_ki_shift = ki_shift;
  out.start_sample = start_sample;
  out.start_frac = start_frac;
  timing_engine(length, &cfg, &out);
  for (n = 0; n < length; n++) word[n] = out.word[n];
  return 0;
}

int rbd_fe_detect_estimate(const int *samples, int count, int nominal, int previous_end,
                           int data_symbols, int detect_factor, int noise, int *fields) {
  static rbd_fe_out_t out;

  if (samples == NULL || fields == NULL || count <= 0) return -1;
  if (data_symbols < 1 || data_symbols > MAX_DATA) return -1;
  memset(&out, 0, sizeof(out));
  memset(fields, 0, sizeof(int) * RBD_FE_FIELDS);
  stream = samples;
  stream_count = count;

  {
    rbd_fe_cfg_t cfg;
    memset(&cfg, 0, sizeof(cfg));
    cfg.detect_factor = detect_factor;
    cfg.noise = noise;
    if (!detect(nominal, previous_end, &cfg, &out)) return 0;
  }
  estimate(nominal, data_symbols, &out);
  fields[RBD_FE_FIELD_DETECTED] = 1;
  fields[RBD_FE_FIELD_HYPOTHESIS] = out.hypothesis;
  fields[RBD_FE_FIELD_START] = out.start_sample;
  fields[RBD_FE_FIELD_FRAC] = out.start_frac;
  fields[RBD_FE_FIELD_FREQ] = out.freq;
  fields[RBD_FE_FIELD_PHASE] = out.phase;
  fields[RBD_FE_FIELD_END] = out.end_sample;
  fields[RBD_FE_FIELD_TIMING] = out.met_timing;
  return 0;
}
