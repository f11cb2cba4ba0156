/* ============================================================================
 * rbd_width_sweep.c : LLR and decoder width sweep on an ideal channel
 * ============================================================================ */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rbd_model.h"

#define PI        3.14159265358979323846
#define CRC_BITS  16
#define QM_MAX    4
#define NCB_LIMIT ((RBD_BG2_COLUMNS - 2) * 160)
#define E_LIMIT   (QM_MAX * 3794)
#define ITER_CAP  20

static const int lifting_sizes[] = {36, 40, 44, 48, 52, 56, 60, 64, 72,
                                    80, 88, 96, 104, 112, 120, 128, 144, 160};
static const int ring_ratio_uq35[] = {101, 101, 101, 101, 101, 101, 101, 91, 88};
static const int apsk_inner[4] = {0xC, 0xE, 0xF, 0xD};
static const int apsk_outer[12] = {0x4, 0x0, 0x8, 0xA, 0x2, 0x6, 0x7, 0x3, 0xB, 0x9, 0x1, 0x5};

/* ============================================================================
 * Random numbers
 * ============================================================================ */
static uint64_t state = 1;

static uint64_t next(void) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform(void) { return ((next() >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

static double gauss(void) { return sqrt(-2.0 * log(uniform())) * cos(2 * PI * uniform()); }

/* ============================================================================
 * Code and constellation
 * ============================================================================ */
typedef struct {
  int k_prime;
  int zc;
  int k;
  int ncb;
  int e;
  int rows;
  int qm;
  int data_symbols;
  double point_re[16];
  double point_im[16];
} setup_t;

static int make_setup(const char *mode, setup_t *setup) {
  int payload_bytes = 192;
  int rate_index;
  int kb;
  int last;
  int m;
  size_t index;

  if (strcmp(mode, "qpsk13") == 0) {
    setup->qm = 2;
    rate_index = 2;
    setup->data_symbols = 2328;
    for (m = 0; m < 4; m++) {
      setup->point_re[m] = (1 - 2 * (m >> 1)) / sqrt(2.0);
      setup->point_im[m] = (1 - 2 * (m & 1)) / sqrt(2.0);
    }
  } else if (strcmp(mode, "apsk23") == 0) {
    double gamma;
    double inner;
    setup->qm = 4;
    rate_index = 6;
    setup->data_symbols = 582;
    gamma = ring_ratio_uq35[rate_index] / 32.0;
    inner = sqrt(16.0 / (4 + 12 * gamma * gamma));
    for (m = 0; m < 4; m++) {
      setup->point_re[apsk_inner[m]] = inner * cos((2 * m + 1) * PI / 4);
      setup->point_im[apsk_inner[m]] = inner * sin((2 * m + 1) * PI / 4);
    }
    for (m = 0; m < 12; m++) {
      setup->point_re[apsk_outer[m]] = gamma * inner * cos((2 * m + 1) * PI / 12);
      setup->point_im[apsk_outer[m]] = gamma * inner * sin((2 * m + 1) * PI / 12);
    }
  } else {
    return -1;
  }

  setup->k_prime = 8 * payload_bytes + CRC_BITS;
  kb = setup->k_prime > 640 ? 10 : setup->k_prime > 560 ? 9 : setup->k_prime > 192 ? 8 : 6;
  setup->zc = 0;
  for (index = 0; index < sizeof(lifting_sizes) / sizeof(lifting_sizes[0]); index++) {
    if (kb * lifting_sizes[index] >= setup->k_prime) {
      setup->zc = lifting_sizes[index];
      break;
    }
  }
  setup->k = RBD_BG2_SYSTEMATIC * setup->zc;
  setup->ncb = (RBD_BG2_COLUMNS - 2) * setup->zc;
  setup->e = setup->qm * setup->data_symbols;
  last = (setup->e + setup->k - setup->k_prime <= setup->ncb) ? setup->e + setup->k - setup->k_prime - 1
                                                               : setup->ncb - 1;
  setup->rows = last / setup->zc - 7;
  if (setup->rows < 4) setup->rows = 4;
  if (setup->rows > RBD_BG2_ROWS) setup->rows = RBD_BG2_ROWS;
  return 0;
}

/* ============================================================================
 * One trial
 * ============================================================================ */
typedef struct {
  double unit;  /* LSB per nat */
  int    llr_w;
  int    norm;  /* eighths */
} config_t;

static double llr[E_LIMIT];
static unsigned char scramble[E_LIMIT];
static double cb_double[NCB_LIMIT];
static signed char cb_fixed[NCB_LIMIT];
static unsigned char bits[RBD_BG2_SYSTEMATIC * 160];

/* The all-zero codeword sent through a random scrambler, so that every
 * constellation point is used and the bit channels are symmetrized */
static void channel(const setup_t *setup, double esn0) {
  double sigma = sqrt(0.5 / esn0);
  int d = setup->data_symbols;
  int labels = 1 << setup->qm;
  int j;
  int i;
  int label;

  for (j = 0; j < d; j++) {
    int sent = 0;
    double y_re;
    double y_im;
    for (i = 0; i < setup->qm; i++) {
      scramble[i * d + j] = (unsigned char)(next() & 1);
      sent |= scramble[i * d + j] << (setup->qm - 1 - i);
    }
    y_re = setup->point_re[sent] + sigma * gauss();
    y_im = setup->point_im[sent] + sigma * gauss();
    {
      double best0[QM_MAX];
      double best1[QM_MAX];
      for (i = 0; i < setup->qm; i++) best0[i] = best1[i] = 1e300;
      for (label = 0; label < labels; label++) {
        double dr = y_re - setup->point_re[label];
        double di = y_im - setup->point_im[label];
        double distance = dr * dr + di * di;
        for (i = 0; i < setup->qm; i++) {
          int bit = (label >> (setup->qm - 1 - i)) & 1;
          if (bit && distance < best1[i]) best1[i] = distance;
          if (!bit && distance < best0[i]) best0[i] = distance;
        }
      }
      for (i = 0; i < setup->qm; i++) {
        double value = (best1[i] - best0[i]) * esn0;
        llr[i * d + j] = scramble[i * d + j] ? -value : value;
      }
    }
  }
}

static int quantize(double value, double unit, int limit) {
  double scaled = floor(value * unit + 0.5);
  if (scaled > limit) return limit;
  if (scaled < -limit - 1) return -limit - 1;
  return (int)scaled;
}

/* Returns 1 when the frame is decoded, fixed decoder, or double with unit 0 */
static int decode(const setup_t *setup, const config_t *config, int twin_double) {
  int filler_start = setup->k_prime - 2 * setup->zc;
  int filler_end = setup->k - 2 * setup->zc;
  int limit = (1 << (config->llr_w - 1)) - 1;
  int position = 0;
  int iterations;
  int converged;
  int n;

  memset(cb_fixed, 0, sizeof(cb_fixed));
  for (n = 0; n < setup->ncb; n++) cb_double[n] = 0;
  for (n = 0; n < setup->e; n++) {
    if (position == filler_start) position = filler_end;
    if (twin_double) {
      cb_double[position] += llr[n];
    } else {
      int sum = cb_fixed[position] + quantize(llr[n], config->unit, limit);
      if (sum > limit) sum = limit;
      if (sum < -limit - 1) sum = -limit - 1;
      cb_fixed[position] = (signed char)sum;
    }
    position++;
    if (position == setup->ncb) position = 0;
  }
  if (twin_double) {
    rbd_model_ldpc_decode_double(setup->zc, setup->k_prime, setup->e, setup->rows, ITER_CAP, cb_double, bits,
                                 &iterations, &converged);
  } else {
    rbd_model_ldpc_decode(setup->zc, setup->k_prime, setup->e, setup->rows, config->norm, ITER_CAP, cb_fixed, bits,
                          &iterations, &converged);
  }
  if (!converged) return 0;
  for (n = 0; n < setup->k_prime; n++) {
    if (bits[n]) return 0;
  }
  return 1;
}

/* ============================================================================
 * Command line
 * ============================================================================ */
int main(int argc, char **argv) {
  setup_t setup;
  config_t config;
  int q_w;
  int r_w;
  long trials;
  long errors_fixed = 0;
  long errors_double = 0;
  double esn0_db;
  long n;

  if (argc < 11) {
    fprintf(stderr, "usage: %s bg2.csv mode esn0_db trials seed unit llr_w q_w r_w norm(+8 rounds) [double]\n", argv[0]);
    return 2;
  }
  if (rbd_model_ldpc_load_table(argv[1]) != 0 || make_setup(argv[2], &setup) != 0) return 2;
  esn0_db = atof(argv[3]);
  trials = atol(argv[4]);
  state = (uint64_t)atol(argv[5]) * 0x1000193ull;
  config.unit = atof(argv[6]);
  config.llr_w = atoi(argv[7]);
  q_w = atoi(argv[8]);
  r_w = atoi(argv[9]);
  config.norm = atoi(argv[10]) & 7;
  if (rbd_model_ldpc_set_widths(config.llr_w, q_w, r_w, atoi(argv[10]) >= 8) != 0) return 2;

  for (n = 0; n < trials; n++) {
    channel(&setup, pow(10.0, esn0_db / 10));
    errors_fixed += !decode(&setup, &config, 0);
    if (argc > 11) errors_double += !decode(&setup, &config, 1);
  }
  printf("%s %.2f dB unit %.2f llr_w %d q_w %d r_w %d norm %d: fixed %ld/%ld", argv[2], esn0_db, config.unit,
         config.llr_w, q_w, r_w, config.norm, errors_fixed, trials);
  if (argc > 11) printf(" double %ld/%ld", errors_double, trials);
  printf("\n");
  return 0;
}
