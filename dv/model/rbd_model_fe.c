/* ============================================================================
 * rbd_model_fe.c : fixed-point front end, floor to symbol writes
 * ============================================================================ */
#include <math.h>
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

#define SAMPLE_W     12
#define SAMPLE_MAX   2047
#define Z_SHIFT      8
#define REF_SHIFT    4
#define FACTOR_FRAC  4
#define NOISE_MAX    65535
#define FREQ_ONE     65536
#define FRAC_ONE     256
#define SYMBOL_RMS   512
#define SHIFT_OFF    15
#define NOISE_SHIFT_MAX 12

#define TWO_PI 6.283185307179586476925286766559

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

/* Arithmetic right shift, rounding half up */
static long long shift_round(long long value, int shift) {
  if (shift <= 0) return value;
  return (value + (1LL << (shift - 1))) >> shift;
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

/* Angle in turns of 2^bits, in [-2^(bits-1), 2^(bits-1)) */
static int angle_turns(long long re, long long im, int bits) {
  long long steps = 1LL << bits;
  long long value = llround(atan2((double)im, (double)re) / TWO_PI * (double)steps);
  if (value >= steps / 2) value -= steps;
  if (value < -steps / 2) value += steps;
  return (int)value;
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
static int in_window(int n, const int *windows, int windows_count) {
  int w;
  for (w = 0; w < windows_count; w++) {
    int first = windows[w] - WINDOW_EARLY - 1;
    int last = windows[w] + WINDOW_EARLY + 2 * PREAMBLE_SYMBOLS - 1;
    if (n >= first && n <= last) return 1;
  }
  return 0;
}

int rbd_fe_noise_floor(const int *samples, int count, const int *windows, int windows_count,
                       int shift, int nominal) {
  long long floor_state = 0;
  long long idle = 0;
  int latch = nominal - WINDOW_EARLY - 1;
  int n;

  if (samples == NULL || (windows == NULL && windows_count > 0) || count < 0) return -1;
  if (shift > NOISE_SHIFT_MAX) shift = NOISE_SHIFT_MAX;
  if (shift < 0) shift = 0;
  stream = samples;
  stream_count = count;

  /* Leaky average of |x|^2 over idle samples, a running mean until 2^shift
     samples have been seen */
  for (n = 0; n < latch && n < count; n++) {
    cint_t x;
    long long power;
    int step;
    if (in_window(n, windows, windows_count)) continue;
    x = sample_at(n);
    power = x.re * x.re + x.im * x.im;
    idle++;
    step = shift;
    while (step > 0 && (1LL << step) > idle) step--;
    floor_state += (power - floor_state) / (1LL << step);
  }
  return (int)clamp(floor_state >> Z_SHIFT, 0, NOISE_MAX);
}

/* ============================================================================
 * Preamble detector
 * ============================================================================ */
static cint_t correlate(int start) {
  cint_t sum = {0, 0};
  int k;

  for (k = 1; k < PREAMBLE_SYMBOLS; k++) {
    cint_t z = cmul_conj(sample_at(start + 2 * k), sample_at(start + 2 * k - 2));
    z.re = shift_round(z.re, Z_SHIFT);
    z.im = shift_round(z.im, Z_SHIFT);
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
  long long noise;
  int h;

  for (h = 0; h < HYPOTHESES; h++) {
    corr[h] = correlate(window_start + h);
    single[h] = corr[h].re * corr[h].re + corr[h].im * corr[h].im;
    out->corr_re[h] = (int)corr[h].re;
    out->corr_im[h] = (int)corr[h].im;
  }

  /* Best eligible pair, the first of equal powers */
  for (h = 0; h < PAIRS; h++) {
    long long power = single[h] + single[h + 1];
    if (previous_end >= 0 && window_start + h < previous_end - 1) continue;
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
#define LAGS 3
#define TAPS 5

static const int lag_symbols[LAGS] = {4, 16, 32};

/* Wraps a Q0.16 turn to [-1/2, 1/2) */
static long long wrap_turn(long long value) {
  value &= FREQ_ONE - 1;
  if (value >= FREQ_ONE / 2) value -= FREQ_ONE;
  return value;
}

static int estimate(int nominal, int data_symbols, rbd_fe_out_t *out) {
  cint_t y[PREAMBLE_SYMBOLS];
  double tap_magnitude[TAPS];
  cint_t tap[TAPS];
  int start = nominal - WINDOW_EARLY + out->hypothesis;
  int length = PREAMBLE_SYMBOLS + data_symbols +
               PILOT_SYMBOLS * ((data_symbols + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS);
  long long freq;
  int centre;
  double fraction;
  double position;
  long long fixed_position;
  int step;
  int k;
  int t;

  /* Unique word removed from the on-time samples */
  for (k = 0; k < PREAMBLE_SYMBOLS; k++) y[k] = rotate_quarter(sample_at(start + 2 * k), -unique_word_index(k));

  /* Frequency cascade from the detector's lag-1 angle */
  freq = angle_turns(out->phasor_re, out->phasor_im, 16);
  for (step = 0; step < LAGS; step++) {
    int lag = lag_symbols[step];
    cint_t sum = {0, 0};
    long long angle;
    for (k = lag; k < PREAMBLE_SYMBOLS; k++) {
      cint_t product = cmul_conj(y[k], y[k - lag]);
      sum.re += product.re;
      sum.im += product.im;
    }
    angle = angle_turns(sum.re, sum.im, 16);
    freq += (long long)floor((double)wrap_turn(angle - lag * freq) / lag + 0.5);
  }
  out->freq = (int)clamp(freq, -FREQ_ONE / 2, FREQ_ONE / 2 - 1);

  /* Coherent taps from two samples early to two late */
  for (t = 0; t < TAPS; t++) {
    double re = 0;
    double im = 0;
    for (k = 0; k < PREAMBLE_SYMBOLS; k++) {
      cint_t x = rotate_quarter(sample_at(start + t - 2 + 2 * k), -unique_word_index(k));
      double angle = -TWO_PI * (double)out->freq / FREQ_ONE * (k - 31.5);
      re += (double)x.re * cos(angle) - (double)x.im * sin(angle);
      im += (double)x.re * sin(angle) + (double)x.im * cos(angle);
    }
    tap[t].re = llround(re);
    tap[t].im = llround(im);
    tap_magnitude[t] = hypot(re, im);
  }

  /* Centre among the inner taps, parabola through its neighbours */
  centre = 1;
  for (t = 2; t <= 3; t++) {
    if (tap_magnitude[t] > tap_magnitude[centre]) centre = t;
  }
  {
    double before = tap_magnitude[centre - 1];
    double middle = tap_magnitude[centre];
    double after = tap_magnitude[centre + 1];
    double curve = before - 2 * middle + after;
    fraction = curve < 0 ? 0.5 * (before - after) / curve : 0;
    fraction = fraction * (1.1563 - 0.6621 * fraction * fraction);
  }
  /* The unique word's symbols sit at 1/8 turn plus quarter turns, and only
     the quarter turns were removed */
  out->phase = (angle_turns(tap[centre].re, tap[centre].im, 16) - FREQ_ONE / 8) & (FREQ_ONE - 1);

  position = (double)(start + centre - 2) + fraction;
  fixed_position = llround(position * FRAC_ONE);
  out->start_sample = (int)(fixed_position >> 8);
  out->start_frac = (int)(fixed_position & (FRAC_ONE - 1));
  out->end_sample = out->start_sample + 2 * length;
  out->met_timing = (int)(fixed_position - (long long)nominal * FRAC_ONE);
  out->met_freq = out->freq;
  out->estimated = 1;
  return length;
}

/* ============================================================================
 * Timing engine
 * ============================================================================ */
static double gained(int n, double gain, int part) {
  cint_t x = sample_at(n);
  return gain * (double)(part ? x.im : x.re);
}

/* Cubic Lagrange through samples base-1 to base+2, in Farrow form */
static double farrow(long long position, double gain, int part) {
  int base = (int)(position >> 8);
  double mu = (double)(position & (FRAC_ONE - 1)) / FRAC_ONE;
  double before = gained(base - 1, gain, part);
  double at = gained(base, gain, part);
  double next = gained(base + 1, gain, part);
  double after = gained(base + 2, gain, part);
  double c1 = -before / 3 - at / 2 + next - after / 6;
  double c2 = (before + next) / 2 - at;
  double c3 = (after - before) / 6 + (at - next) / 2;
  return at + mu * (c1 + mu * (c2 + mu * c3));
}

static void timing_engine(int length, const rbd_fe_cfg_t *cfg, rbd_fe_out_t *out) {
  double gain = cfg->amplitude > 0 ? (double)SYMBOL_RMS * 16.0 / cfg->amplitude : 0.0;
  long long position = (long long)out->start_sample * FRAC_ONE + out->start_frac;
  double integral = 0;
  double previous_re = 0;
  double previous_im = 0;
  int n;

  for (n = 0; n < length; n++) {
    double re = floor(farrow(position, gain, 0) + 0.5);
    double im = floor(farrow(position, gain, 1) + 0.5);
    double mid_re = farrow(position - FRAC_ONE, gain, 0);
    double mid_im = farrow(position - FRAC_ONE, gain, 1);
    double error;
    double control = 0;

    re = clamp((long long)re, -SAMPLE_MAX - 1, SAMPLE_MAX);
    im = clamp((long long)im, -SAMPLE_MAX - 1, SAMPLE_MAX);
    out->word[n] = (((int)im & 0xFFF) << SAMPLE_W) | ((int)re & 0xFFF);

    /* Gardner error, positive when the strobes are late */
    if (n > 0) {
      error = (mid_re * (re - previous_re) + mid_im * (im - previous_im)) / 16.0;
      if (cfg->loop_ki_shift < SHIFT_OFF) integral += ldexp(error, -cfg->loop_ki_shift);
      if (cfg->loop_kp_shift < SHIFT_OFF) control = ldexp(error, -cfg->loop_kp_shift);
      control += integral;
      control = control / (SYMBOL_RMS * SYMBOL_RMS);
      if (control > 0.5) control = 0.5;
      if (control < -0.5) control = -0.5;
    }
    previous_re = re;
    previous_im = im;
    position += 2 * FRAC_ONE - llround(control * FRAC_ONE);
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
