/* ============================================================================
 * rbd_model.c : transaction-level receive chain for one burst
 * ============================================================================ */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "rbd_model.h"
#include "rbd_model_be.h"
#include "rbd_model_fe.h"

/* ============================================================================
 * Burst format
 * ============================================================================ */
#define PREAMBLE_SYMBOLS 64
#define SEGMENT_SYMBOLS  32
#define PILOT_SYMBOLS    2
#define MAX_BURST        4096
#define MAX_DATA         3794
#define PI               3.14159265358979323846
#define SPS              2
#define HALF_WINDOW      16
#define DETECT_SCALE     256.0
#define CRC_BITS         16
#define QM_MAX           4
#define POINTS_MAX       16
#define K_LIMIT          (RBD_BG2_SYSTEMATIC * 160)
#define NCB_LIMIT        ((RBD_BG2_COLUMNS - 2) * 160)
#define E_LIMIT          (QM_MAX * MAX_DATA)

/* Fixed-point widths and reset values of the design */
#define CH_LLR_LIMIT      31
#define SAMPLE_LIMIT      2047
#define SYMBOL_RMS        512.0
#define LLR_UNIT          2.0
#define AMPLITUDE_DEFAULT 4096
#define LOOP_KP_DEFAULT   7
#define LOOP_KI_DEFAULT   15
#define DETECT_FRAC       16.0

/* Pilot blocks averaged either side of a block */
#define SMOOTH_BLOCKS 4

/* Timing search of the data-aided estimator, samples */
#define TIMING_SPAN 1.5
#define TIMING_STEP (1.0 / 32.0)

static const char unique_word_hex[] = "27078790D8419FFB11FE98682C47F16F";

static const int lifting_sizes[] = {36, 40, 44, 48, 52, 56, 60, 64, 72,
                                    80, 88, 96, 104, 112, 120, 128, 144, 160};
static const int ring_ratio_uq35[] = {101, 101, 101, 101, 101, 101, 101, 91, 88};
static const int apsk_inner[4] = {0xC, 0xE, 0xF, 0xD};
static const int apsk_outer[12] = {0x4, 0x0, 0x8, 0xA, 0x2, 0x6, 0x7, 0x3, 0xB, 0x9, 0x1, 0x5};

typedef struct {
  double re;
  double im;
} cplx_t;

/* ============================================================================
 * Complex helpers
 * ============================================================================ */
static cplx_t cx(double re, double im) {
  cplx_t z;
  z.re = re;
  z.im = im;
  return z;
}

static cplx_t cmul(cplx_t a, cplx_t b) { return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re); }

static cplx_t cconj(cplx_t a) { return cx(a.re, -a.im); }

static cplx_t cadd(cplx_t a, cplx_t b) { return cx(a.re + b.re, a.im + b.im); }

static cplx_t cscale(cplx_t a, double s) { return cx(a.re * s, a.im * s); }

static cplx_t cexpj(double angle) { return cx(cos(angle), sin(angle)); }

static double cabs2(cplx_t a) { return a.re * a.re + a.im * a.im; }

static double cangle(cplx_t a) { return atan2(a.im, a.re); }


/* ============================================================================
 * Code parameters
 * ============================================================================ */
typedef struct {
  int k_prime;
  int zc;
  int k;
  int filler;
  int ncb;
  int e;
  int rows;
} code_t;

static int code_params(int payload_bytes, int data_symbols, int qm, code_t *code) {
  int kb;
  int last;
  size_t index;

  code->k_prime = 8 * payload_bytes + CRC_BITS;
  kb = code->k_prime > 640 ? 10 : code->k_prime > 560 ? 9 : code->k_prime > 192 ? 8 : 6;
  code->zc = 0;
  for (index = 0; index < sizeof(lifting_sizes) / sizeof(lifting_sizes[0]); index++) {
    if (kb * lifting_sizes[index] >= code->k_prime) {
      code->zc = lifting_sizes[index];
      break;
    }
  }
  if (code->zc == 0) return -1;
  code->k = RBD_BG2_SYSTEMATIC * code->zc;
  code->filler = code->k - code->k_prime;
  code->ncb = (RBD_BG2_COLUMNS - 2) * code->zc;
  code->e = qm * data_symbols;
  last = (code->e + code->filler <= code->ncb) ? code->e + code->filler - 1 : code->ncb - 1;
  code->rows = last / code->zc - 7;
  if (code->rows < 4) code->rows = 4;
  if (code->rows > RBD_BG2_ROWS) code->rows = RBD_BG2_ROWS;
  return 0;
}

/* ============================================================================
 * Symbols
 * ============================================================================ */
static int unique_word_index(int k) {
  /* Symbol k sits in bits [2k+1:2k], so read the hex string from its end */
  int digit = k / 2;
  char c = unique_word_hex[sizeof(unique_word_hex) - 2 - digit];
  int nibble = (c >= 'A') ? c - 'A' + 10 : c - '0';
  return (nibble >> (2 * (k % 2))) & 3;
}

static cplx_t preamble_symbol(int k) { return cexpj(PI / 4 + unique_word_index(k) * PI / 2); }

static cplx_t pilot_symbol(void) { return cexpj(PI / 4); }

static int constellation(int modulation, int rate_index, cplx_t *points) {
  int label;
  int m;

  switch (modulation) {
    case RBD_MOD_QPSK:
      for (label = 0; label < 4; label++) {
        points[label] = cscale(cx(1 - 2 * (label >> 1), 1 - 2 * (label & 1)), 1 / sqrt(2.0));
      }
      return 2;
    case RBD_MOD_8PSK:
      for (m = 0; m < 8; m++) points[m ^ (m >> 1)] = cexpj((2 * m + 1) * PI / 8);
      return 3;
    case RBD_MOD_16APSK: {
      double gamma = ring_ratio_uq35[rate_index] / 32.0;
      double inner = sqrt(16.0 / (4 + 12 * gamma * gamma));
      for (m = 0; m < 4; m++) points[apsk_inner[m]] = cscale(cexpj((2 * m + 1) * PI / 4), inner);
      for (m = 0; m < 12; m++) {
        points[apsk_outer[m]] = cscale(cexpj((2 * m + 1) * PI / 12), gamma * inner);
      }
      return 4;
    }
    default:
      return -1;
  }
}

/* Kind of burst symbol n: 0 preamble, 1 pilot, 2 data */
static int symbol_kind(int n, int data_symbols) {
  int offset;
  int segment;
  int in_segment;
  int segment_data;

  if (n < PREAMBLE_SYMBOLS) return 0;
  offset = n - PREAMBLE_SYMBOLS;
  segment = offset / (SEGMENT_SYMBOLS + PILOT_SYMBOLS);
  in_segment = offset % (SEGMENT_SYMBOLS + PILOT_SYMBOLS);
  segment_data = data_symbols - segment * SEGMENT_SYMBOLS;
  if (segment_data > SEGMENT_SYMBOLS) segment_data = SEGMENT_SYMBOLS;
  return in_segment < segment_data ? 2 : 1;
}

/* ============================================================================
 * Interpolation
 * ============================================================================ */
static cplx_t window[RBD_WINDOW_MAX];
static int window_count;

static cplx_t sample_at(int n) {
  if (n < 0 || n >= window_count) return cx(0, 0);
  return window[n];
}

/* Cubic Lagrange interpolation, the Farrow structure's response */
static cplx_t interpolate(double t) {
  int base = (int)floor(t);
  double mu = t - base;
  double h[4];
  cplx_t sum = cx(0, 0);
  int k;

  h[0] = -mu * (mu - 1) * (mu - 2) / 6;
  h[1] = (mu + 1) * (mu - 1) * (mu - 2) / 2;
  h[2] = -(mu + 1) * mu * (mu - 2) / 2;
  h[3] = (mu + 1) * mu * (mu - 1) / 6;
  for (k = 0; k < 4; k++) sum = cadd(sum, cscale(sample_at(base - 1 + k), h[k]));
  return sum;
}

/* Windowed-sinc interpolation for the double-precision twin */
#define SINC_HALF 12

static cplx_t interpolate_sinc(double t) {
  int base = (int)floor(t);
  cplx_t sum = cx(0, 0);
  int m;

  for (m = -SINC_HALF + 1; m <= SINC_HALF; m++) {
    double x = t - (base + m);
    double taper = 0.5 + 0.5 * cos(PI * x / (SINC_HALF + 1));
    double weight = (fabs(x) < 1e-12) ? 1.0 : sin(PI * x) / (PI * x);
    sum = cadd(sum, cscale(sample_at(base + m), weight * taper));
  }
  return sum;
}

static int use_sinc;

static cplx_t interpolate_at(double t) { return use_sinc ? interpolate_sinc(t) : interpolate(t); }

/* ============================================================================
 * CRC
 * ============================================================================ */
#define CRC16_POLY 0x1021

int rbd_model_crc16(const unsigned char *bits, int count) {
  unsigned int crc = 0;
  int n;

  for (n = 0; n < count; n++) {
    unsigned int feedback = ((crc >> 15) & 1u) ^ (bits[n] & 1u);
    crc = (crc << 1) & 0xFFFFu;
    if (feedback) crc ^= CRC16_POLY;
  }
  return (int)crc;
}

/* ============================================================================
 * Receive chain
 * ============================================================================ */
static cplx_t symbols[MAX_BURST];
static cplx_t symbols_untracked[MAX_BURST];
static int last_length;
static int last_e;
static cplx_t pilot_sum[MAX_BURST / SEGMENT_SYMBOLS + 1];
static int pilot_start[MAX_BURST / SEGMENT_SYMBOLS + 1];
static double llr_double[E_LIMIT];
static double cb_double[NCB_LIMIT];
static signed char cb_fixed[NCB_LIMIT];
static unsigned char decoded[K_LIMIT];

static int saturate_int(int value, int limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

static int payload_outcome(const code_t *code, int payload_bytes, int converged, unsigned char *payload) {
  int n;

  for (n = 0; n < payload_bytes; n++) {
    int bit;
    payload[n] = 0;
    for (bit = 0; bit < 8; bit++) payload[n] = (unsigned char)((payload[n] << 1) | decoded[8 * n + bit]);
  }
  if (!converged) return RBD_OUT_NOT_CONVERGED;
  if (rbd_model_crc16(decoded, code->k_prime) != 0) return RBD_OUT_CRC_FAIL;
  return RBD_OUT_DECODED;
}

static int rx_double(const int *samples, int count, int nominal, int previous_end, int data_symbols,
                     int modulation, int rate_index, int payload_bytes, int noise_power, int detect_factor,
                     int iter_cap, unsigned char *payload, int *outcome, int *iterations, double *metrics) {
  cplx_t points[POINTS_MAX];
  cplx_t diff[PREAMBLE_SYMBOLS];
  cplx_t z[PREAMBLE_SYMBOLS];
  cplx_t best_corr = cx(0, 0);
  cplx_t hyp_corr[2 * HALF_WINDOW + 1];
  code_t code;
  int qm;
  int length;
  int best_h = 0;
  double best_power = -1;
  double ratio;
  double freq;
  double timing = 0;
  double phase;
  double amplitude;
  double noise;
  double gain;
  int converged = 0;
  int n;
  int k;
  int h;

  qm = constellation(modulation, rate_index, points);
  code_params(payload_bytes, data_symbols, qm, &code);
  length = PREAMBLE_SYMBOLS + data_symbols + PILOT_SYMBOLS * ((data_symbols + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS);
  use_sinc = 1;

  /* Unpack samples */
  window_count = count;
  for (n = 0; n < count; n++) {
    int i = samples[n] & 0xFFF;
    int q = (samples[n] >> 12) & 0xFFF;
    if (i > SAMPLE_LIMIT) i -= 4096;
    if (q > SAMPLE_LIMIT) q -= 4096;
    window[n] = cx(i, q);
  }

  /* Differential correlation over 33 half-symbol hypotheses */
  for (k = 1; k < PREAMBLE_SYMBOLS; k++) diff[k] = cmul(preamble_symbol(k), cconj(preamble_symbol(k - 1)));
  for (h = -HALF_WINDOW; h <= HALF_WINDOW; h++) {
    cplx_t corr = cx(0, 0);
    int start = nominal + h;
    for (k = 1; k < PREAMBLE_SYMBOLS; k++) {
      cplx_t product = cmul(sample_at(start + SPS * k), cconj(sample_at(start + SPS * (k - 1))));
      corr = cadd(corr, cmul(product, cconj(diff[k])));
    }
    hyp_corr[h + HALF_WINDOW] = corr;
  }

  /* Best eligible pair of adjacent hypotheses */
  for (h = -HALF_WINDOW; h < HALF_WINDOW; h++) {
    double first = cabs2(hyp_corr[h + HALF_WINDOW]);
    double second = cabs2(hyp_corr[h + HALF_WINDOW + 1]);
    if (previous_end >= 0 && nominal + h < previous_end - 1) continue;
    if (first + second > best_power) {
      best_power = first + second;
      best_h = (second > first) ? h + 1 : h;
      best_corr = cadd(hyp_corr[h + HALF_WINDOW], hyp_corr[h + HALF_WINDOW + 1]);
    }
  }

  /* The detector rounds each product by 2^8 and compares against
     eta * (16 * noise / 2^8)^2, so the ratio is taken against 2^8 noise^2. */
  ratio = best_power < 0 ? 0 : best_power / (DETECT_SCALE * (double)noise_power * (double)noise_power);
  metrics[RBD_METRIC_DETECT] = ratio;
  metrics[RBD_METRIC_HYPOTHESIS] = best_h;
  if (ratio <= detect_factor / 16.0) return 0;

  /* The pair's summed correlation must lie within 45 degrees of the
     positive real axis, a frequency within 1/8 of the symbol rate. */
  if (best_corr.re <= 0 || fabs(best_corr.im) > best_corr.re) return 0;

  /* Frequency cascade from lag 1 */
  freq = cangle(best_corr) / (2 * PI);
  for (k = 0; k < PREAMBLE_SYMBOLS; k++) {
    z[k] = cmul(sample_at(nominal + best_h + SPS * k), cconj(preamble_symbol(k)));
  }
  {
    static const int lags[] = {4, 16, 32};
    size_t step;
    for (step = 0; step < sizeof(lags) / sizeof(lags[0]); step++) {
      cplx_t acc = cx(0, 0);
      int lag = lags[step];
      for (k = lag; k < PREAMBLE_SYMBOLS; k++) acc = cadd(acc, cmul(z[k], cconj(z[k - lag])));
      acc = cmul(acc, cexpj(-2 * PI * freq * lag));
      freq += cangle(acc) / (2 * PI * lag);
    }
  }

  /* Data-aided timing and phase */
  {
    double best = -1;
    double tau;
    for (tau = -TIMING_SPAN; tau <= TIMING_SPAN + 1e-9; tau += TIMING_STEP) {
      cplx_t acc = cx(0, 0);
      for (k = 0; k < PREAMBLE_SYMBOLS; k++) {
        cplx_t x = interpolate_at(nominal + best_h + tau + SPS * k);
        acc = cadd(acc, cmul(cmul(x, cconj(preamble_symbol(k))), cexpj(-2 * PI * freq * (k - 31.5))));
      }
      if (cabs2(acc) > best) {
        best = cabs2(acc);
        timing = best_h + tau;
        best_corr = acc;
      }
    }
  }
  phase = cangle(best_corr);

  /* Interpolate and derotate */
  for (n = 0; n < length; n++) {
    cplx_t x = interpolate_at(nominal + timing + SPS * n);
    symbols[n] = cmul(x, cexpj(-(phase + 2 * PI * freq * (n - 31.5))));
  }

  /* Amplitude and noise from the preamble */
  {
    double sum = 0;
    double error = 0;
    for (k = 0; k < PREAMBLE_SYMBOLS; k++) sum += cmul(symbols[k], cconj(preamble_symbol(k))).re;
    amplitude = sum / PREAMBLE_SYMBOLS;
    for (k = 0; k < PREAMBLE_SYMBOLS; k++) {
      error += cabs2(cadd(symbols[k], cscale(preamble_symbol(k), -amplitude)));
    }
    noise = error / (PREAMBLE_SYMBOLS - 1);
  }
  if (amplitude <= 0) return 0;

  /* Normalize to the symbol scale of the design */
  gain = 1.0 / amplitude;
  for (n = 0; n < length; n++) symbols[n] = cscale(symbols[n], gain);
  noise *= gain * gain;
  amplitude *= gain;
  memcpy(symbols_untracked, symbols, sizeof(cplx_t) * (size_t)length);
  last_length = length;
  last_e = code.e;

  /* Pilot phase tracking */
  {
    int blocks = 0;
    int segment_start = PREAMBLE_SYMBOLS;
    int b;
    int m;
    cplx_t drift_sum = cx(0, 0);
    double drift;
    double previous_phase = 0;
    double previous_centre = (PREAMBLE_SYMBOLS - 1) / 2.0;

    /* Pilot block phasors and positions */
    while (segment_start < length) {
      int segment_data = data_symbols - (segment_start - PREAMBLE_SYMBOLS) /
                                            (SEGMENT_SYMBOLS + PILOT_SYMBOLS) * SEGMENT_SYMBOLS;
      int pilot = segment_start + (segment_data > SEGMENT_SYMBOLS ? SEGMENT_SYMBOLS : segment_data);
      pilot_sum[blocks] = cadd(cmul(symbols[pilot], cconj(pilot_symbol())),
                               cmul(symbols[pilot + 1], cconj(pilot_symbol())));
      pilot_start[blocks] = pilot;
      blocks++;
      segment_start = pilot + PILOT_SYMBOLS;
    }

    /* Residual drift per block, removed before smoothing */
    for (b = 1; b < blocks; b++) drift_sum = cadd(drift_sum, cmul(pilot_sum[b], cconj(pilot_sum[b - 1])));
    drift = (blocks > 1) ? cangle(drift_sum) : 0.0;

    /* Smoothing over up to four blocks either side, then linear
       interpolation between the two blocks that close each segment */
    segment_start = PREAMBLE_SYMBOLS;
    for (b = 0; b < blocks; b++) {
      cplx_t acc = cx(0, 0);
      double centre = pilot_start[b] + 0.5;
      double smoothed;
      for (m = b - SMOOTH_BLOCKS; m <= b + SMOOTH_BLOCKS; m++) {
        if (m < 0 || m >= blocks) continue;
        acc = cadd(acc, cmul(pilot_sum[m], cexpj(-drift * (m - b))));
      }
      smoothed = cangle(acc);
      while (smoothed - previous_phase > PI) smoothed -= 2 * PI;
      while (smoothed - previous_phase < -PI) smoothed += 2 * PI;

      for (n = segment_start; n < pilot_start[b] + PILOT_SYMBOLS; n++) {
        double weight = (n - previous_centre) / (centre - previous_centre);
        symbols[n] = cmul(symbols[n], cexpj(-(previous_phase + weight * (smoothed - previous_phase))));
      }
      previous_phase = smoothed;
      previous_centre = centre;
      segment_start = pilot_start[b] + PILOT_SYMBOLS;
    }
  }

  /* Max-log demapping */
  {
    int j = 0;
    int labels = 1 << qm;
    for (n = PREAMBLE_SYMBOLS; n < length; n++) {
      double best0[QM_MAX];
      double best1[QM_MAX];
      int label;
      int i;
      if (symbol_kind(n, data_symbols) != 2) continue;
      for (i = 0; i < qm; i++) best0[i] = best1[i] = 1e300;
      for (label = 0; label < labels; label++) {
        double distance = cabs2(cadd(symbols[n], cscale(points[label], -amplitude)));
        for (i = 0; i < qm; i++) {
          int bit = (label >> (qm - 1 - i)) & 1;
          if (bit && distance < best1[i]) best1[i] = distance;
          if (!bit && distance < best0[i]) best0[i] = distance;
        }
      }
      /* Bit i of symbol j is rate-matched bit i * D + j */
      for (i = 0; i < qm; i++) llr_double[i * data_symbols + j] = (best1[i] - best0[i]) / noise;
      j++;
    }
  }

  /* Inverse rate matching into the circular buffer */
  {
    int filler_start = code.k_prime - 2 * code.zc;
    int filler_end = code.k - 2 * code.zc;
    int position = 0;
    for (n = 0; n < code.ncb; n++) cb_double[n] = 0;
    for (n = 0; n < code.e; n++) {
      if (position == filler_start) position = filler_end;
      cb_double[position] += llr_double[n];
      position++;
      if (position == code.ncb) position = 0;
    }
  }

  /* Decode */
  if (rbd_model_ldpc_decode_double(code.zc, code.k_prime, code.e, code.rows, iter_cap, cb_double, decoded,
                                   iterations, &converged) != 0)
    return -1;
  *outcome = payload_outcome(&code, payload_bytes, converged, payload);

  metrics[RBD_METRIC_FREQ] = freq;
  metrics[RBD_METRIC_TIMING] = timing;
  metrics[RBD_METRIC_PHASE] = phase;
  metrics[RBD_METRIC_ESN0] = 10 * log10(amplitude * amplitude / noise);
  metrics[RBD_METRIC_AMPLITUDE] = amplitude / gain;
  metrics[RBD_METRIC_NOISE] = noise / (gain * gain);
  return 0;
}

/* ============================================================================
 * Fixed-point chain
 * ============================================================================ */
#define STAGE_CODES 8

typedef struct {
  int field[RBD_STAGE_FIELDS];
} record_t;

static record_t stage_detect;
static record_t stage_estimate;
static record_t stage_slips;
static record_t stage_words[MAX_BURST];
static record_t stage_emitted[MAX_BURST];
static record_t stage_llr[MAX_DATA];
static int stage_counts[STAGE_CODES];

static rbd_fe_out_t front_end;
static rbd_track_out_t tracker;
static rbd_demap_out_t demapper;

static struct {
  int amplitude;
  int loop_kp_shift;
  int loop_ki_shift;
  int noise_floor;
} burst_config = {AMPLITUDE_DEFAULT, LOOP_KP_DEFAULT, LOOP_KI_DEFAULT, -1};

static rbd_track_param_t track_param;
static int track_param_set;

void rbd_model_set_tracker(int w_drift, double z_false, double z_miss, double v_prior) {
  rbd_track_default(&track_param);
  track_param.w_drift = w_drift;
  track_param.z_false = z_false;
  track_param.z_miss = z_miss;
  track_param.v_prior = v_prior;
  track_param_set = 1;
}

void rbd_model_set_tracker_noise(double q_pn) {
  if (!track_param_set) rbd_track_default(&track_param);
  track_param.q_pn = q_pn;
  track_param_set = 1;
}

void rbd_model_set_burst_config(int amplitude, int loop_kp_shift, int loop_ki_shift, int noise_floor) {
  burst_config.amplitude = amplitude;
  burst_config.loop_kp_shift = loop_kp_shift;
  burst_config.loop_ki_shift = loop_ki_shift;
  burst_config.noise_floor = noise_floor;
}

static record_t record(int a, int b, int c, int d, int e) {
  record_t r;
  r.field[0] = a;
  r.field[1] = b;
  r.field[2] = c;
  r.field[3] = d;
  r.field[4] = e;
  return r;
}

static cplx_t word_symbol(int word) {
  int i = word & 0xFFF;
  int q = (word >> 12) & 0xFFF;
  return cx(i > SAMPLE_LIMIT ? i - 4096 : i, q > SAMPLE_LIMIT ? q - 4096 : q);
}

static int rx_fixed(const int *samples, int count, int nominal, int previous_end, int data_symbols, int modulation,
                    int rate_index, int payload_bytes, int noise_power, int detect_factor, int norm_factor,
                    int iter_cap, unsigned char *payload, int *outcome, int *iterations, double *metrics) {
  rbd_fe_cfg_t config;
  rbd_track_param_t param;
  code_t code;
  int converged = 0;
  int length;
  int qm;
  int n;
  int i;
  int j;

  qm = modulation == RBD_MOD_QPSK ? 2 : modulation == RBD_MOD_8PSK ? 3 : 4;
  code_params(payload_bytes, data_symbols, qm, &code);
  length = PREAMBLE_SYMBOLS + data_symbols + PILOT_SYMBOLS * ((data_symbols + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS);

  /* Detector, estimator and timing engine */
  config.detect_factor = detect_factor;
  config.noise = burst_config.noise_floor >= 0 ? burst_config.noise_floor : noise_power >> 8;
  config.loop_kp_shift = burst_config.loop_kp_shift;
  config.loop_ki_shift = burst_config.loop_ki_shift;
  config.amplitude = burst_config.amplitude;
  if (rbd_fe_run(samples, count, nominal, previous_end, data_symbols, &config, &front_end) != 0) return -1;
  stage_detect = record(front_end.hypothesis, front_end.phasor_re, front_end.phasor_im, (int)front_end.power,
                        front_end.noise);
  stage_counts[RBD_STAGE_DETECT] = front_end.detected ? 1 : 0;
  metrics[RBD_METRIC_DETECT] =
      front_end.threshold > 0 ? (double)front_end.power * detect_factor / DETECT_FRAC / (double)front_end.threshold : 0;
  metrics[RBD_METRIC_HYPOTHESIS] = front_end.hypothesis - HALF_WINDOW;
  if (!front_end.detected || !front_end.estimated) return 0;

  stage_estimate = record(front_end.start_sample, front_end.start_frac, front_end.freq, front_end.phase,
                          front_end.end_sample);
  stage_counts[RBD_STAGE_ESTIMATE] = 1;
  for (n = 0; n < front_end.symbols && n < MAX_BURST; n++) stage_words[n] = record(n, front_end.word[n], 0, 0, 0);
  stage_counts[RBD_STAGE_WRITTEN] = n;

  /* Tracker */
  if (track_param_set) {
    param = track_param;
  } else {
    rbd_track_default(&param);
  }
  if (rbd_track_burst(&param, modulation, data_symbols, front_end.freq, front_end.phase, front_end.word, &tracker) != 0)
    return -1;
  for (n = 0; n < tracker.count; n++) {
    stage_emitted[n] = record(tracker.kind[n], tracker.word[n], n == tracker.count - 1, 0, 0);
    symbols[tracker.position[n]] = word_symbol(tracker.word[n]);
  }
  for (n = 0; n < length; n++) symbols_untracked[n] = word_symbol(front_end.word[n]);
  stage_counts[RBD_STAGE_EMITTED] = tracker.count;
  stage_slips = record(tracker.slips, 0, 0, 0, 0);
  stage_counts[RBD_STAGE_SLIPS] = 1;

  /* Demapper */
  if (rbd_demap_burst(modulation, ring_ratio_uq35[rate_index], burst_config.amplitude, data_symbols, tracker.kind,
                      tracker.word, tracker.count, &demapper) != 0)
    return -1;
  for (j = 0; j < demapper.beats; j++) {
    int packed = 0;
    for (i = 0; i < qm; i++) {
      packed |= (demapper.llr[j][i] & 0x3F) << (6 * i);
      llr_double[i * data_symbols + j] = demapper.llr[j][i] / LLR_UNIT;
    }
    stage_llr[j] = record(packed, j == demapper.beats - 1, 0, 0, 0);
  }
  stage_counts[RBD_STAGE_LLR] = demapper.beats;
  last_length = length;
  last_e = code.e;

  /* Dematcher */
  {
    int filler_start = code.k_prime - 2 * code.zc;
    int filler_end = code.k - 2 * code.zc;
    int position = 0;
    memset(cb_fixed, 0, sizeof(cb_fixed));
    for (n = 0; n < code.e; n++) {
      int value = demapper.llr[n % data_symbols][n / data_symbols];
      if (position == filler_start) position = filler_end;
      cb_fixed[position] = (signed char)saturate_int(cb_fixed[position] + value, CH_LLR_LIMIT);
      position++;
      if (position == code.ncb) position = 0;
    }
  }

  /* Decoder */
  if (rbd_model_ldpc_decode(code.zc, code.k_prime, code.e, code.rows, norm_factor, iter_cap, cb_fixed, decoded,
                            iterations, &converged) != 0)
    return -1;
  *outcome = payload_outcome(&code, payload_bytes, converged, payload);

  /* Report fields from the design's own formats */
  {
    double freq = (double)((front_end.freq & 0xFFFF) ^ 0x8000) / 65536.0 - 0.5;
    double phase = (double)(front_end.phase & 0xFFFF) / 65536.0;
    metrics[RBD_METRIC_FREQ] = freq;
    metrics[RBD_METRIC_TIMING] = front_end.met_timing / 256.0;
    metrics[RBD_METRIC_PHASE] = 2 * PI * (phase >= 0.5 ? phase - 1.0 : phase);
    metrics[RBD_METRIC_ESN0] = demapper.esn0_q88 / 256.0;
    metrics[RBD_METRIC_AMPLITUDE] = pow(10.0, demapper.power_q88 / 256.0 / 20.0) * burst_config.amplitude / 16.0;
    metrics[RBD_METRIC_NOISE] = demapper.noise * 256.0;
  }
  return 0;
}

int rbd_model_rx_burst(int twin, const int *samples, int count, int nominal, int previous_end, int data_symbols,
                       int modulation, int rate_index, int payload_bytes, int noise_power, int detect_factor,
                       int norm_factor, int iter_cap, unsigned char *payload, int *outcome, int *iterations,
                       double *metrics) {
  cplx_t points[POINTS_MAX];
  code_t code;
  int qm;
  int length;
  int k;

  if (samples == NULL || payload == NULL || outcome == NULL || iterations == NULL || metrics == NULL) return -1;
  last_length = 0;
  last_e = 0;
  for (k = 0; k < RBD_METRICS; k++) metrics[k] = 0;
  *outcome = RBD_OUT_NO_BURST;
  *iterations = 0;
  qm = (rate_index >= 0 && rate_index <= 8) ? constellation(modulation, rate_index, points) : -1;
  if (qm < 0 || data_symbols < 1 || data_symbols > MAX_DATA || count > RBD_WINDOW_MAX) return -1;
  if (code_params(payload_bytes, data_symbols, qm, &code) != 0) return -1;
  length = PREAMBLE_SYMBOLS + data_symbols + PILOT_SYMBOLS * ((data_symbols + SEGMENT_SYMBOLS - 1) / SEGMENT_SYMBOLS);
  if (length > MAX_BURST || noise_power <= 0) return -1;

  if (twin == RBD_MODEL_DOUBLE) {
    return rx_double(samples, count, nominal, previous_end, data_symbols, modulation, rate_index, payload_bytes,
                     noise_power, detect_factor, iter_cap, payload, outcome, iterations, metrics);
  }
  memset(stage_counts, 0, sizeof(stage_counts));
  return rx_fixed(samples, count, nominal, previous_end, data_symbols, modulation, rate_index, payload_bytes,
                  noise_power, detect_factor, norm_factor, iter_cap, payload, outcome, iterations, metrics);
}

/* ============================================================================
 * Stage symbols of the last burst
 * ============================================================================ */
int rbd_model_last_symbols(int stage, double *re, double *im, int limit) {
  const cplx_t *source = (stage == RBD_STAGE_TRACKED) ? symbols : symbols_untracked;
  int count = last_length < limit ? last_length : limit;
  int n;

  if (re == NULL || im == NULL) return -1;
  for (n = 0; n < count; n++) {
    re[n] = source[n].re;
    im[n] = source[n].im;
  }
  return count;
}

int rbd_model_last_llrs(double *llr, int limit) {
  int count = last_e < limit ? last_e : limit;
  int n;

  if (llr == NULL) return -1;
  for (n = 0; n < count; n++) llr[n] = llr_double[n];
  return count;
}

/* ============================================================================
 * Stage records
 * ============================================================================ */

int rbd_model_stage_count(int stage) {
  if (stage < 0 || stage >= STAGE_CODES) return 0;
  return stage_counts[stage];
}

int rbd_model_stage_field(int stage, int record_index, int field) {
  const record_t *source;

  if (stage < 0 || stage >= STAGE_CODES || record_index < 0 || record_index >= stage_counts[stage]) return 0;
  if (field < 0 || field >= RBD_STAGE_FIELDS) return 0;
  switch (stage) {
    case RBD_STAGE_DETECT: source = &stage_detect; break;
    case RBD_STAGE_ESTIMATE: source = &stage_estimate; break;
    case RBD_STAGE_WRITTEN: source = &stage_words[record_index]; break;
    case RBD_STAGE_EMITTED: source = &stage_emitted[record_index]; break;
    case RBD_STAGE_LLR: source = &stage_llr[record_index]; break;
    case RBD_STAGE_SLIPS: source = &stage_slips; break;
    default: return 0;
  }
  return source->field[field];
}
