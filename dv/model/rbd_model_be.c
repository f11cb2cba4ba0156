/* ============================================================================
 * rbd_model_be.c : fixed-point phase tracker and demapper
 * ============================================================================ */
#include <limits.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "rbd_model_be.h"

#define PI               3.14159265358979323846
#define PREAMBLE_SYMBOLS 64
#define SEGMENT_SYMBOLS  32
#define SEGMENT_STRIDE   34
#define ANGLE_MASK       0xFFFF
#define SPAN             4
#define PRESET_BLOCKS    5
#define CLASSES          16
#define SHAPE_PRODUCTS   16
#define SYMBOL_LIMIT     2047
#define LLR_LIMIT        31

static const char unique_word_hex[] = "27078790D8419FFB11FE98682C47F16F";

/* ============================================================================
 * Helpers
 * ============================================================================ */
typedef struct {
  long long re;
  long long im;
} cint_t;

static int unique_word_index(int k) {
  int digit = k / 2;
  char c = unique_word_hex[sizeof(unique_word_hex) - 2 - digit];
  int nibble = (c >= 'A') ? c - 'A' + 10 : c - '0';
  return (nibble >> (2 * (k % 2))) & 3;
}

static int sign_extend(int value, int width) {
  int shift = 32 - width;
  return (int)((unsigned)value << shift) >> shift;
}

static int word_i(int word) { return sign_extend(word & 0xFFF, 12); }

static int word_q(int word) { return sign_extend((word >> 12) & 0xFFF, 12); }

static int pack(int i, int q) { return ((q & 0xFFF) << 12) | (i & 0xFFF); }

static int signed_angle(int angle) { return sign_extend(angle & ANGLE_MASK, 16); }

static long long saturate(long long value, long long low, long long high) {
  return value < low ? low : value > high ? high : value;
}

static int round_int(double value) { return (int)floor(value + 0.5); }

/* ============================================================================
 * CORDIC
 * ============================================================================ */
#define ATAN_BITS 22
#define ATAN_STEPS 24

static long long atan_table[ATAN_STEPS];
static long long rotate_gain[ATAN_STEPS];
static int cordic_ready;

static void make_cordic(void) {
  double product = 1.0;
  int i;

  for (i = 0; i < ATAN_STEPS; i++) {
    atan_table[i] = (long long)floor(atan(ldexp(1.0, -i)) / (2 * PI) * ldexp(1.0, ATAN_BITS) + 0.5);
    product *= sqrt(1.0 + ldexp(1.0, -2 * i));
    rotate_gain[i] = (long long)floor(ldexp(1.0, i + 3) / product + 0.5);
  }
  cordic_ready = 1;
}

/* ROT_12, ROT_14 and VEC all work in 2^-22 turns */
static long long arctangent(int i) {
  if (!cordic_ready) make_cordic();
  return atan_table[i];
}

static int ceil_log2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

/* ROT_w: w-bit vector turned by a 16-bit angle, w iterations */
static cint_t rotate(int width, long long x, long long y, int theta) {
  int iterations = width;
  int guard = ceil_log2(iterations) + 2;
  int bits = (width > 16 ? width : 16) + guard;
  long long limit = (1LL << (width - 1)) - 1;
  long long gain;
  long long z;
  cint_t out;
  int i;

  theta &= ANGLE_MASK;
  if (((theta >> 15) ^ (theta >> 14)) & 1) {
    x = -x;
    y = -y;
    theta ^= 0x8000;
  }
  x *= 1LL << guard;
  y *= 1LL << guard;
  z = (long long)signed_angle(theta) * (1LL << (bits - 16));
  for (i = 0; i < iterations; i++) {
    long long x_shift = x >> i;
    long long y_shift = y >> i;
    if (z >= 0) {
      x -= y_shift;
      y += x_shift;
      z -= arctangent(i);
    } else {
      x += y_shift;
      y -= x_shift;
      z += arctangent(i);
    }
  }

  /* g = round(2^(w + 2) / K) for K over w iterations */
  gain = rotate_gain[iterations - 1];
  out.re = saturate((x * gain + (1LL << (width + 1 + guard))) >> (width + 2 + guard), -limit - 1, limit);
  out.im = saturate((y * gain + (1LL << (width + 1 + guard))) >> (width + 2 + guard), -limit - 1, limit);
  return out;
}

/* VEC: angle of a vector in turns, Q0.16 */
#define VEC_ITERATIONS 16
#define VEC_GUARD      6
#define VEC_BITS       22

static int vector_angle(long long x, long long y) {
  long long mask = (1LL << VEC_BITS) - 1;
  long long z = 0;
  int i;

  if (x < 0) {
    x = -x;
    y = -y;
    z = 1LL << (VEC_BITS - 1);
  }
  x *= 1LL << VEC_GUARD;
  y *= 1LL << VEC_GUARD;
  for (i = 0; i < VEC_ITERATIONS; i++) {
    long long x_shift = x >> i;
    long long y_shift = y >> i;
    if (y >= 0) {
      x += y_shift;
      y -= x_shift;
      z += arctangent(i);
    } else {
      x -= y_shift;
      y += x_shift;
      z -= arctangent(i);
    }
    z &= mask;
  }
  return (int)(((z + (1LL << (VEC_GUARD - 1))) & mask) >> VEC_GUARD);
}

/* ============================================================================
 * Burst geometry
 * ============================================================================ */
static int segment_length(int k, int blocks, int data_symbols) {
  return k < blocks - 1 ? SEGMENT_SYMBOLS : data_symbols - SEGMENT_SYMBOLS * (blocks - 1);
}

static int pilot_position(int k, int blocks, int data_symbols) {
  return PREAMBLE_SYMBOLS + SEGMENT_STRIDE * k + segment_length(k, blocks, data_symbols);
}

/* Centre of block k in half symbols, the preamble's for k = -1 */
static int block_centre(int k, int blocks, int data_symbols) {
  return k < 0 ? PREAMBLE_SYMBOLS - 1 : 2 * pilot_position(k, blocks, data_symbols) + 1;
}

/* ============================================================================
 * Tracker constants
 * ============================================================================ */
#define W_DRIFT 512
#define Z_FALSE 5.0
#define Z_MISS  2.33
#define V_PRIOR 0.106
#define Q_PN    0.0

/* Variance of a walk's least-squares slope over the 64 preamble symbols, per
 * stride squared, relative to the walk's variance over one stride. The
 * estimator's frequency takes up this slope, so the drift prior carries it. */
#define PRIOR_PN 0.637

static const long long esn0_threshold[CLASSES - 1] = {25353, 32768, 40183, 46875, 52379, 56570, 59578, 61646,
                                                      63027, 63930, 64514, 64887, 65125, 65276, 65372};

void rbd_track_default(rbd_track_param_t *param) {
  param->w_drift = W_DRIFT;
  param->z_false = Z_FALSE;
  param->z_miss = Z_MISS;
  param->v_prior = V_PRIOR;
  param->q_pn = Q_PN;
  param->emit = 1;
}

static long long sigma_table(const rbd_track_param_t *param, int e) {
  double rho = pow(10.0, (2.0 * e - 4.0) / 10.0);
  return round_int(param->z_false * 65536.0 / (2 * PI) * sqrt(1.0 / (4.0 * rho)));
}

static long long shape_table(const rbd_track_param_t *param, int left, int right, int products) {
  double v = 1.0 / (1.0 / param->v_prior + products * products / 2.0);
  double half = (left + right) / 2.0;
  return round_int(4096.0 * sqrt(1.0 / left + 1.0 / right + half * half * v));
}

/* Phase noise walk across the two windows and in the drift, squared */
static long long noise_table(const rbd_track_param_t *param, int left, int right, int products) {
  double scale = param->z_false * 65536.0 / (2 * PI);
  double walk = 1.0;
  double half = (left + right) / 2.0;
  double drift = (64.0 * PRIOR_PN + products) / ((8.0 + products) * (8.0 + products));
  int m;

  for (m = 1; m < left; m++) walk += (double)(m * m) / (left * left);
  for (m = 1; m < right; m++) walk += (double)(m * m) / (right * right);
  return (long long)floor(scale * scale * param->q_pn * (walk + half * half * drift) + 0.5);
}

static long long slip_limit(const rbd_track_param_t *param, int modulation) {
  double turns = modulation == 0 ? 1.0 / 4 : modulation == 1 ? 1.0 / 8 : 1.0 / 12;
  return round_int(65536.0 * turns * param->z_false / (param->z_false + param->z_miss));
}

/* ============================================================================
 * Tracker
 * ============================================================================ */
typedef struct {
  const rbd_track_param_t *param;
  rbd_track_out_t *out;
  int blocks;
  int data_symbols;
  int esn0_class;
  long long limit;
  long long limit_square;
  cint_t z[RBD_BE_MAX_BLOCKS];
  cint_t sum;
  int products;
  int last_slip;
  long long sigma[CLASSES];
  long long shape[SPAN + 1][SPAN + 1][SHAPE_PRODUCTS];
  long long noise[SPAN + 1][SPAN + 1][SHAPE_PRODUCTS];
} tracker_t;

static int nco_phase(int phase0, int freq, int n) { return (int)((phase0 + (long long)freq * n) & ANGLE_MASK); }

static cint_t product(const tracker_t *tracker, int b, int measured) {
  cint_t q = {0, 0};
  const cint_t *z = tracker->z;

  if (b < 1 || b > measured) return q;
  q.re = z[b].re * z[b - 1].re + z[b].im * z[b - 1].im;
  q.im = z[b].im * z[b - 1].re - z[b].re * z[b - 1].im;
  return q;
}

static int drift_correction(int distance, int drift, int base) {
  return (int)(((long long)distance * signed_angle(drift - base)) >> 1);
}

static void set_up(tracker_t *tracker, int first, int last_block, int measured, int final_all) {
  rbd_track_out_t *out = tracker->out;
  cint_t v[2 * SPAN + 1];
  cint_t job_product[SPAN + 1];
  int found[RBD_BE_MAX_BLOCKS];
  int on[RBD_BE_MAX_BLOCKS];
  int drift = vector_angle(tracker->sum.re, tracker->sum.im);
  int tests = measured - first;
  int products = tracker->products + tests - 1;
  int declared_before = tracker->last_slip;
  int smoothing_drift;
  int best = -1;
  long long best_size = -1;
  cint_t sum;
  int i;
  int b;
  int k;

  if (products > SHAPE_PRODUCTS - 1) products = SHAPE_PRODUCTS - 1;
  if (products < 0) products = 0;
  memset(found, 0, sizeof(found));
  memset(on, 0, sizeof(on));

  /* Window phasors, zero outside the blocks measured */
  for (i = first - SPAN; i <= first + SPAN; i++) {
    cint_t zero = {0, 0};
    v[i - first + SPAN] = (i < 0 || i > measured) ? zero
                                          : rotate(14, tracker->z[i].re, tracker->z[i].im,
                                                   (int)(((long long)(first - i) * drift) & ANGLE_MASK));
  }

  /* Products of the job's own boundaries */
  for (i = 1; i <= SPAN; i++) job_product[i] = product(tracker, first + i, measured);

  /* Slip tests, of which only the largest step can be found */
  for (b = first + 1; b <= measured; b++) {
    int left = b - declared_before < SPAN ? b - declared_before : SPAN;
    int right = measured - b + 1;
    cint_t left_sum = {0, 0};
    cint_t right_sum = {0, 0};
    long long size;
    long long margin;
    long long margin_square;
    int test_drift;
    int step;

    sum = tracker->sum;
    for (i = 1; i <= SPAN; i++) {
      if (first + i == b) continue;
      sum.re += job_product[i].re;
      sum.im += job_product[i].im;
    }
    test_drift = vector_angle(sum.re, sum.im);
    for (i = b - left; i < b; i++) {
      left_sum.re += v[i - first + SPAN].re;
      left_sum.im += v[i - first + SPAN].im;
    }
    for (i = b; i <= measured; i++) {
      right_sum.re += v[i - first + SPAN].re;
      right_sum.im += v[i - first + SPAN].im;
    }
    step = signed_angle(vector_angle(right_sum.re, right_sum.im) - vector_angle(left_sum.re, left_sum.im) -
                        drift_correction(left + right, test_drift, drift));
    size = step < 0 ? -(long long)step : step;
    margin = (tracker->sigma[tracker->esn0_class] * tracker->shape[left][right][products] + 2048) >> 12;
    if (margin > 65535) margin = 65535;
    margin_square = margin * margin + tracker->noise[left][right][products];
    on[b] = margin_square <= tracker->limit_square;
    if (size > best_size) {
      best_size = size;
      best = b;
      found[b] = on[b] && size * size > margin_square;
    }
  }
  for (b = first + 1; b <= measured; b++) {
    if (b != best) found[b] = 0;
  }
  for (b = first + 1; b <= (final_all ? measured : first + 1); b++) {
    out->tested[b] = on[b];
    if (found[b]) {
      out->slip[b] = 1;
      out->slips++;
    }
  }

  /* Smoothing drift, without the products across this job's finds */
  sum = tracker->sum;
  for (i = 1; i <= SPAN; i++) {
    if (first + i <= measured && found[first + i]) continue;
    sum.re += job_product[i].re;
    sum.im += job_product[i].im;
  }
  smoothing_drift = vector_angle(sum.re, sum.im);

  /* Smoothing */
  for (k = first; k <= last_block; k++) {
    cint_t window = {0, 0};
    int below = 0;
    int left;
    int right = 0;

    for (b = 1; b <= k; b++) {
      if (out->slip[b]) below = b;
    }
    left = k - below < SPAN ? k - below : SPAN;
    while (k + right + 1 <= measured && !found[k + right + 1]) right++;
    for (i = k - left; i <= k + right; i++) {
      window.re += v[i - first + SPAN].re;
      window.im += v[i - first + SPAN].im;
    }
    out->phi[k] = (vector_angle(window.re, window.im) + (k - first) * drift +
                   drift_correction(left - right, smoothing_drift, drift)) &
                  ANGLE_MASK;
    out->drift[k] = drift;
  }

  /* Boundaries made final join the drift */
  for (b = first + 1; b <= (final_all ? measured : first + 1); b++) {
    cint_t q = product(tracker, b, measured);
    if (out->slip[b]) {
      tracker->last_slip = b;
      continue;
    }
    tracker->sum.re += q.re;
    tracker->sum.im += q.im;
    tracker->products++;
  }
}

static int data_phase(const tracker_t *tracker, int n, int k) {
  const rbd_track_out_t *out = tracker->out;
  int left_phase = k == 0 ? out->theta_preamble : out->phi[k - 1];
  int right_phase = out->phi[k];
  int anchor = block_centre(k - 1, tracker->blocks, tracker->data_symbols);
  int span = block_centre(k, tracker->blocks, tracker->data_symbols) - anchor;
  int offset = 2 * n - anchor;
  long long delta = signed_angle(right_phase - left_phase);
  long long inverse = (65536 + span / 2) / span;

  if (k > 0 && out->slip[k]) return 2 * offset < span ? left_phase : right_phase;
  return (int)((left_phase + ((delta * inverse * offset) >> 16)) & ANGLE_MASK);
}

static void emit(tracker_t *tracker, const int *word, int phase0, int freq, int n, int kind, int phase) {
  rbd_track_out_t *out = tracker->out;
  int angle = (int)((-(long long)(nco_phase(phase0, freq, n) + phase)) & ANGLE_MASK);
  cint_t y = rotate(12, word_i(word[n]), word_q(word[n]), angle);

  out->kind[out->count] = kind;
  out->position[out->count] = n;
  out->word[out->count] = pack((int)y.re, (int)y.im);
  out->count++;
}

int rbd_track_burst(const rbd_track_param_t *param, int modulation, int data_symbols, int freq, int phase,
                    const int *word, rbd_track_out_t *out) {
  static tracker_t tracker;
  long long energy = 0;
  long long power;
  cint_t preamble = {0, 0};
  int phase0;
  int blocks;
  int n;
  int k;
  int m;

  if (param == NULL || word == NULL || out == NULL || modulation < 0 || modulation > 2) return -1;
  if (data_symbols < 1 || data_symbols > RBD_BE_MAX_DATA) return -1;
  blocks = (data_symbols + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS;
  memset(out, 0, sizeof(*out));
  memset(&tracker, 0, sizeof(tracker));
  tracker.param = param;
  tracker.out = out;
  tracker.blocks = blocks;
  tracker.data_symbols = data_symbols;
  tracker.limit = slip_limit(param, modulation);
  tracker.limit_square = tracker.limit * tracker.limit;
  for (k = 0; k < CLASSES; k++) tracker.sigma[k] = sigma_table(param, k);
  for (n = 1; n <= SPAN; n++) {
    for (m = 1; m <= SPAN; m++) {
      for (k = 0; k < SHAPE_PRODUCTS; k++) {
        tracker.shape[n][m][k] = shape_table(param, n, m, k);
        tracker.noise[n][m][k] = noise_table(param, n, m, k);
      }
    }
  }
  out->blocks = blocks;
  freq = signed_angle(freq);
  phase0 = (int)((phase - (((long long)freq * 63) >> 1)) & ANGLE_MASK);

  /* Preamble */
  for (n = 0; n < PREAMBLE_SYMBOLS; n++) {
    int reference = 8192 + 16384 * unique_word_index(n);
    int angle = (int)((-(long long)(nco_phase(phase0, freq, n) + reference)) & ANGLE_MASK);
    cint_t u = rotate(12, word_i(word[n]), word_q(word[n]), angle);
    preamble.re += u.re;
    preamble.im += u.im;
    energy += (long long)word_i(word[n]) * word_i(word[n]) + (long long)word_q(word[n]) * word_q(word[n]);
  }
  out->theta_preamble = vector_angle(preamble.re, preamble.im);
  power = preamble.re * preamble.re + preamble.im * preamble.im;
  for (k = 0; k < CLASSES - 1; k++) tracker.esn0_class += 1024 * power >= energy * esn0_threshold[k];
  out->esn0_class = tracker.esn0_class;
  tracker.sum.re = (power * param->w_drift) >> 16;

  /* Blocks as they are measured */
  for (m = 0; m < blocks; m++) {
    int p = pilot_position(m, blocks, data_symbols);
    for (n = p; n < p + 2; n++) {
      int angle = (int)((-(long long)(nco_phase(phase0, freq, n) + 8192)) & ANGLE_MASK);
      cint_t u = rotate(12, word_i(word[n]), word_q(word[n]), angle);
      tracker.z[m].re += u.re;
      tracker.z[m].im += u.im;
    }
    out->theta[m] = vector_angle(tracker.z[m].re, tracker.z[m].im);
    if (m == blocks - 1) {
      set_up(&tracker, blocks > PRESET_BLOCKS ? blocks - PRESET_BLOCKS : 0, blocks - 1, m, 1);
    } else if (m >= SPAN) {
      set_up(&tracker, m - SPAN, m - SPAN, m, 0);
    }
  }
  if (!param->emit) return 0;

  /* Emission */
  for (n = 0; n < PREAMBLE_SYMBOLS; n++) emit(&tracker, word, phase0, freq, n, RBD_KIND_PREAMBLE, out->theta_preamble);
  for (k = 0; k < blocks && k < PRESET_BLOCKS; k++) {
    int p = pilot_position(k, blocks, data_symbols);
    emit(&tracker, word, phase0, freq, p, RBD_KIND_PILOT, out->theta[k]);
    emit(&tracker, word, phase0, freq, p + 1, RBD_KIND_PILOT, out->theta[k]);
  }
  for (k = 0; k < blocks; k++) {
    int start = PREAMBLE_SYMBOLS + SEGMENT_STRIDE * k;
    for (n = start; n < start + segment_length(k, blocks, data_symbols); n++) {
      emit(&tracker, word, phase0, freq, n, RBD_KIND_DATA, data_phase(&tracker, n, k));
    }
    if (k + PRESET_BLOCKS < blocks) {
      int p = pilot_position(k + PRESET_BLOCKS, blocks, data_symbols);
      emit(&tracker, word, phase0, freq, p, RBD_KIND_PILOT, out->theta[k + PRESET_BLOCKS]);
      emit(&tracker, word, phase0, freq, p + 1, RBD_KIND_PILOT, out->theta[k + PRESET_BLOCKS]);
    }
  }
  return 0;
}

/* ============================================================================
 * Demapper arithmetic
 * ============================================================================ */
#define SQRT2_Q14  23170
#define LOG_FRAC   12
#define DB_Q12     12330
#define EXP_STEP   1079572136LL
#define NORM_LIMIT 32767

static int lead(uint64_t x) {
  int position = 0;
  while (x >> 1) {
    x >>= 1;
    position++;
  }
  return position;
}

static uint64_t top(uint64_t x) {
  int position = lead(x);
  return position >= 15 ? x >> (position - 15) : x << (15 - position);
}

static uint64_t reciprocal(uint64_t v) {
  uint64_t index = (v >> 8) & 0x7F;
  uint64_t d = 257 + 2 * index;
  uint64_t seed = ((1ULL << 20) + d / 2) / d;
  uint64_t p = (v << 2) * seed;
  uint64_t c = ((~p) & ((1ULL << 30) - 1)) >> 10;
  uint64_t r = seed * c;
  return ((r + (1ULL << 15) + (1ULL << 13)) >> 16) & 0xFFFF;
}

/* A mantissa and shift pair, saturated at both ends */
static void shift_pair(uint64_t mantissa, int shift, int *out_mantissa, int *out_shift) {
  if (shift < 0) {
    *out_mantissa = 0xFFFF;
    *out_shift = 0;
  } else if (shift >= 64) {
    *out_mantissa = 0;
    *out_shift = 63;
  } else {
    *out_mantissa = (int)mantissa;
    *out_shift = shift;
  }
}

static int log_table[128];
static int exp_table[128];
static int tables_ready;

static void make_tables(void) {
  uint64_t u;
  int k;
  int step;

  for (k = 0; k < 128; k++) {
    uint64_t result = 0;
    u = ((uint64_t)(128 + k) << 30) / 128;
    for (step = 0; step < 14; step++) {
      u = (u * u) >> 30;
      result <<= 1;
      if (u >= (1ULL << 31)) {
        result |= 1;
        u >>= 1;
      }
    }
    log_table[k] = (int)((result + 2) >> 2);
  }
  u = 1ULL << 30;
  for (k = 0; k < 128; k++) {
    exp_table[k] = (int)((u + (1ULL << 14)) >> 15);
    u = (u * (uint64_t)EXP_STEP) >> 30;
  }
  tables_ready = 1;
}

static long long log2_q12(uint64_t x) {
  int position = lead(x);
  int k = (int)((position >= 7 ? x >> (position - 7) : x << (7 - position)) & 127);
  return (long long)position * 4096 + log_table[k];
}

static int decibel(long long difference) { return (int)saturate((difference * DB_Q12 + 32768) >> 16, -32768, 32767); }

/* Point angles by label in units of pi/24 */
static const int qpsk_angle[4] = {6, 42, 18, 30};
static const int psk8_angle[8] = {3, 9, 21, 15, 45, 39, 27, 33};
static const int apsk_angle[16] = {6, 42, 18, 30, 2, 46, 22, 26, 10, 38, 14, 34, 6, 42, 18, 30};

/* Cosine of a multiple of pi/24 as a Q1.14 magnitude and a sign */
static void cosine(int angle, int *magnitude, int *sign) {
  angle = ((angle % 48) + 48) % 48;
  if (angle > 24) angle = 48 - angle;
  *sign = 1;
  if (angle > 12) {
    angle = 24 - angle;
    *sign = -1;
  }
  switch (angle) {
    case 2: *magnitude = 15826; break;
    case 3: *magnitude = 15137; break;
    case 6: *magnitude = 11585; break;
    case 9: *magnitude = 6270; break;
    case 10: *magnitude = 4240; break;
    default: *magnitude = 0; break;
  }
}

static long long isqrt(uint64_t value) {
  uint64_t root = (uint64_t)sqrt((double)value);
  while (root * root > value) root--;
  while ((root + 1) * (root + 1) <= value) root++;
  return (long long)root;
}

int rbd_demap_burst(int modulation, int ring_ratio, int amplitude, int data_symbols, const int *kind,
                    const int *word, int count, rbd_demap_out_t *out) {
  int qm = modulation == 0 ? 2 : modulation == 1 ? 3 : 4;
  int points = 1 << qm;
  int blocks;
  int known;
  int preamble = 0;
  int pilots = 0;
  int radius[2];
  int radius_square[2];
  int started = 0;
  int n;

  if (kind == NULL || word == NULL || out == NULL || modulation < 0 || modulation > 2) return -1;
  if (data_symbols < 1 || data_symbols > RBD_BE_MAX_DATA || count < 0) return -1;
  if (!tables_ready) make_tables();
  memset(out, 0, sizeof(*out));
  blocks = (data_symbols + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS;
  known = 2 * (blocks < PRESET_BLOCKS ? blocks : PRESET_BLOCKS);

  /* 16APSK radii, inner ring first */
  {
    long long c = ring_ratio & 0xFF;
    long long root = isqrt((uint64_t)(1024 + 3 * c * c) << 16);
    radius[1] = (int)(((1LL << 28) + root / 2) / root);
    radius[0] = (int)((radius[1] * c + 16) / 32);
    radius_square[0] = (int)(((long long)radius[0] * radius[0] + (1LL << 15)) >> 16);
    radius_square[1] = (int)(((long long)radius[1] * radius[1] + (1LL << 15)) >> 16);
  }

  for (n = 0; n < count; n++) {
    long long i = word_i(word[n]);
    long long q = word_q(word[n]);

    /* Known symbols ahead of the first data symbol */
    if (kind[n] != RBD_KIND_DATA) {
      int index;
      if (started) continue;
      if (kind[n] == RBD_KIND_PREAMBLE) {
        if (preamble >= PREAMBLE_SYMBOLS) continue;
        index = unique_word_index(preamble++);
      } else {
        if (pilots >= known) continue;
        pilots++;
        index = 0;
      }
      out->c += index == 0 ? i + q : index == 1 ? q - i : index == 2 ? -i - q : i - q;
      out->e += i * i + q * q;
      out->n++;
      continue;
    }

    /* Estimates at the first data symbol */
    if (!started) {
      uint64_t positive = out->c > 0 ? (uint64_t)out->c : 1;
      uint64_t square = (uint64_t)(out->c * out->c);
      uint64_t total = 2ULL * (uint64_t)out->n * (uint64_t)out->e;
      uint64_t spread = total > square ? total - square : 1;
      uint64_t rc = reciprocal(top(positive));
      uint64_t rw = reciprocal(top(spread));
      uint64_t gain = (uint64_t)out->n * rc * SQRT2_Q14;
      uint64_t scale = ((top(square) * rw) >> 16) & 0xFFFF;
      long long log_s = log2_q12(square);
      long long log_w = log2_q12(spread);
      long long log_n2 = log2_q12((uint64_t)out->n * (uint64_t)out->n);
      long long log_a2 = log2_q12((uint64_t)(amplitude & 0xFFFF) * (uint64_t)(amplitude & 0xFFFF));
      long long noise_log = log_w + log_a2 - log_n2 - 35LL * 4096;
      long long noise_shift = noise_log >> LOG_FRAC;

      shift_pair(top(gain), 32 + lead(positive) - lead(gain), &out->gain_mantissa, &out->gain_shift);
      shift_pair(scale, 25 + lead(spread) - lead(square), &out->scale_mantissa, &out->scale_shift);
      out->esn0_q88 = decibel(log_s - log_w);
      out->power_q88 = decibel(log_s - log_n2 - 19LL * 4096);
      if (noise_shift < 0) {
        out->noise = 0;
      } else if (noise_shift >= 16) {
        out->noise = 0xFFFF;
      } else {
        out->noise = (int)(((long long)exp_table[(noise_log >> 5) & 127] << noise_shift) >> 15);
      }
      started = 1;
    }
    if (out->beats >= data_symbols) continue;

    /* Normalize, project and take the minima */
    {
      long long zi = saturate((i * out->gain_mantissa) >> out->gain_shift, -NORM_LIMIT - 1, NORM_LIMIT);
      long long zq = saturate((q * out->gain_mantissa) >> out->gain_shift, -NORM_LIMIT - 1, NORM_LIMIT);
      long long best[4][2];
      int label;
      int b;

      for (b = 0; b < 4; b++) best[b][0] = best[b][1] = LLONG_MAX;
      for (label = 0; label < points; label++) {
        int angle = modulation == 0 ? qpsk_angle[label] : modulation == 1 ? psk8_angle[label] : apsk_angle[label];
        int c1;
        int s1;
        int c2;
        int s2;
        long long projection;
        long long metric;
        cosine(angle, &c1, &s1);
        cosine(angle - 12, &c2, &s2);
        projection = s1 * ((zi * c1) >> 14) + s2 * ((zq * c2) >> 14);
        if (modulation == 2) {
          int ring = label >= 12;
          metric = radius_square[ring] - 2 * ((projection * radius[ring]) >> 14);
        } else {
          metric = 4096 - 2 * projection;
        }
        for (b = 0; b < qm; b++) {
          int bit = (label >> (qm - 1 - b)) & 1;
          if (metric < best[b][bit]) best[b][bit] = metric;
        }
      }
      for (b = 0; b < qm; b++) {
        long long t = (best[b][1] - best[b][0]) * out->scale_mantissa;
        if (out->scale_shift > 0) t = ((t >> (out->scale_shift - 1)) + 1) >> 1;
        out->llr[out->beats][b] = (int)saturate(t, -LLR_LIMIT, LLR_LIMIT);
      }
      out->beats++;
    }
  }
  return 0;
}

/* ============================================================================
 * DPI entry points
 * ============================================================================ */
int rbd_model_track(int modulation, int data_symbols, int freq, int phase, const int *word, int *kind,
                    int *emitted, int *position, int *slips) {
  static rbd_track_out_t out;
  rbd_track_param_t param;
  int n;

  rbd_track_default(&param);
  if (kind == NULL || emitted == NULL || position == NULL || slips == NULL) return -1;
  if (rbd_track_burst(&param, modulation, data_symbols, freq, phase, word, &out) != 0) return -1;
  for (n = 0; n < out.count; n++) {
    kind[n] = out.kind[n];
    emitted[n] = out.word[n];
    position[n] = out.position[n];
  }
  *slips = out.slips;
  return out.count;
}

int rbd_model_demap(int modulation, int ring_ratio, int amplitude, int data_symbols, const int *kind,
                    const int *word, int count, int *llr, int *metrics) {
  static rbd_demap_out_t out;
  int qm = modulation == 0 ? 2 : modulation == 1 ? 3 : 4;
  int n;
  int b;

  if (llr == NULL || metrics == NULL) return -1;
  if (rbd_demap_burst(modulation, ring_ratio, amplitude, data_symbols, kind, word, count, &out) != 0) return -1;
  for (n = 0; n < out.beats; n++) {
    llr[n] = 0;
    for (b = 0; b < qm; b++) llr[n] |= (out.llr[n][b] & 0x3F) << (6 * b);
  }
  metrics[0] = out.esn0_q88;
  metrics[1] = out.power_q88;
  metrics[2] = out.noise;
  return out.beats;
}
