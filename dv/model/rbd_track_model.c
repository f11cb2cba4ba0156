/* ============================================================================
 * rbd_track_model.c : pilot drift, slip test and smoothing
 * ============================================================================ */
#include <math.h>
#include <string.h>

#include "rbd_track_model.h"

#define PI              3.14159265358979323846
#define PREAMBLE_BLOCKS 32.0

/* ============================================================================
 * Complex helpers
 * ============================================================================ */
typedef rbd_track_cplx_t cplx_t;

static cplx_t cx(double re, double im) {
  cplx_t z;
  z.re = re;
  z.im = im;
  return z;
}

static cplx_t cadd(cplx_t a, cplx_t b) { return cx(a.re + b.re, a.im + b.im); }

static cplx_t csub(cplx_t a, cplx_t b) { return cx(a.re - b.re, a.im - b.im); }

static cplx_t cmul(cplx_t a, cplx_t b) { return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re); }

static cplx_t cconj(cplx_t a) { return cx(a.re, -a.im); }

static cplx_t cscale(cplx_t a, double s) { return cx(a.re * s, a.im * s); }

static cplx_t cexpj(double angle) { return cx(cos(angle), sin(angle)); }

static double cangle(cplx_t a) { return atan2(a.im, a.re); }

/* ============================================================================
 * Parameters
 * ============================================================================ */
void rbd_track_default_params(rbd_track_param_t *param) {
  param->prior_weight  = 8.0;
  param->prior_spread  = 0.053;
  param->margin_sigmas = 5.0;
  param->detect_sigmas = 2.33;
  param->slip_test     = 1;
}

/* ============================================================================
 * Margin
 * ============================================================================ */

/* Variance of the step between two phasor sums of `left` and `right` blocks
 * (block phasor noise N0/4 rad^2 each, with the second-order term that
 * matters near 0 dB), plus the drift's error carried over the distance
 * between the two centroids. The drift variance is that of a sum of
 * `products` consecutive products pulled toward zero by the prior. */
double rbd_track_margin(const rbd_track_param_t *param, double esn0, double left, double right,
                        double distance, int products, int *on, double slip_angle) {
  double n0 = 1.0 / esn0;
  double weight = param->prior_weight;
  double blocks = n0 / 4.0 * (1.0 / left + 1.0 / right) + n0 * n0 / (8.0 * left * right);
  double drift;
  double sigma;

  if (weight + products <= 0.0) {
    *on = 0;
    return PI;
  }
  drift = (n0 / 2.0 + products * n0 * n0 / 8.0 + weight * weight * param->prior_spread * n0) /
          ((weight + products) * (weight + products));
  sigma = sqrt(blocks + distance * distance * drift);
  *on = param->slip_test && (param->margin_sigmas + param->detect_sigmas) * sigma <= slip_angle;
  return param->margin_sigmas * sigma;
}

/* ============================================================================
 * Tracker
 * ============================================================================ */

/* First block of the slip-free run that holds block `block` */
static int run_start(const rbd_track_burst_t *burst, int block, int limit) {
  int first = block;
  while (first > 0 && first > block - limit && !burst->slip[first]) first--;
  return first;
}

static void set_up(rbd_track_burst_t *burst, int block, double drift) {
  cplx_t sum = cx(0, 0);
  double previous = (block == 0) ? burst->preamble_phase : burst->phase[block - 1];
  double phase;
  int first = run_start(burst, block, RBD_TRACK_SPAN);
  int b;

  for (b = first; b <= block + RBD_TRACK_SPAN && b < burst->blocks; b++) {
    if (b > block && burst->slip[b]) break;
    sum = cadd(sum, cmul(burst->block[b], cexpj(-drift * (b - block))));
  }
  phase = cangle(sum);
  while (phase - previous > PI) phase -= 2 * PI;
  while (phase - previous < -PI) phase += 2 * PI;
  burst->drift[block] = drift;
  burst->phase[block] = phase;
}

void rbd_track_run(const rbd_track_param_t *param, rbd_track_burst_t *burst) {
  cplx_t product[RBD_TRACK_BLOCKS_MAX];
  int final[RBD_TRACK_BLOCKS_MAX];
  cplx_t drift_sum;
  cplx_t preamble_block = cscale(burst->preamble, 1.0 / PREAMBLE_BLOCKS);
  double scale = (burst->preamble.re * burst->preamble.re + burst->preamble.im * burst->preamble.im) / 1024.0;
  int count = burst->blocks;
  int products = 0;
  int m;
  int j;
  int b;
  int k;

  memset(burst->slip, 0, sizeof(burst->slip));
  memset(burst->judged, 0, sizeof(burst->judged));
  memset(final, 0, sizeof(final));
  burst->slips = 0;
  burst->preamble_phase = cangle(burst->preamble);
  drift_sum = cx(param->prior_weight * scale, 0);

  for (m = 0; m < count; m++) {
    if (m > 0) {
      product[m] = cmul(burst->block[m], cconj(burst->block[m - 1]));
      drift_sum = cadd(drift_sum, product[m]);
      products++;
    }

    /* Boundaries m-3 to m, the largest excess first */
    for (;;) {
      int best = -1;
      int best_on = 0;
      double best_ratio = 0.0;
      for (j = (m > 3 ? m - 3 : 0); j <= m; j++) {
        cplx_t test_sum = drift_sum;
        cplx_t left = cx(0, 0);
        cplx_t right = cx(0, 0);
        double drift;
        double left_count;
        double left_centre;
        double right_count = 0;
        double margin;
        double step;
        int test_products = products;
        int on;

        if (final[j] || burst->slip[j]) continue;
        if (j > 0) {
          test_sum = csub(test_sum, product[j]);
          test_products--;
        }
        drift = cangle(test_sum);

        /* Left side, back to the last declared slip */
        if (j == 0) {
          left = cmul(preamble_block, cexpj(-drift * burst->preamble_distance));
          left_count = PREAMBLE_BLOCKS;
          left_centre = -burst->preamble_distance;
        } else {
          int first = run_start(burst, j - 1, RBD_TRACK_SPAN);
          for (b = first; b < j; b++) left = cadd(left, cmul(burst->block[b], cexpj(-drift * (b - j))));
          left_count = j - first;
          left_centre = (first + j - 1) / 2.0 - j;
        }

        /* Right side, up to the next declared slip */
        for (b = j; b <= m; b++) {
          if (b > j && burst->slip[b]) break;
          right = cadd(right, cmul(burst->block[b], cexpj(-drift * (b - j))));
          right_count++;
        }

        margin = rbd_track_margin(param, burst->esn0, left_count, right_count,
                                  (right_count - 1) / 2.0 - left_centre, test_products, &on, burst->slip_angle);
        burst->judged[j] += on;
        step = fabs(cangle(cmul(right, cconj(left))));
        if (step / margin > best_ratio) {
          best = j;
          best_on = on;
          best_ratio = step / margin;
        }
      }

      /* A step that stands out most where the test is off is left for a
         later block, so that it is never taken at a neighbouring boundary */
      if (best < 0 || !best_on || best_ratio <= 1.0) break;
      burst->slip[best] = 1;
      burst->slips++;
      if (best > 0) {
        drift_sum = csub(drift_sum, product[best]);
        products--;
      }
    }

    /* Boundary m-3 has seen four blocks on its right */
    if (m >= 3) final[m - 3] = 1;

    if (m >= RBD_TRACK_SPAN) set_up(burst, m - RBD_TRACK_SPAN, cangle(drift_sum));
  }

  /* Blocks left at the burst end */
  for (k = (count > RBD_TRACK_SPAN ? count - RBD_TRACK_SPAN : 0); k < count; k++) {
    set_up(burst, k, cangle(drift_sum));
  }
}
