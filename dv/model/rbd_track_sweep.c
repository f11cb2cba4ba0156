/* ============================================================================
 * rbd_track_sweep.c : slip test and drift sweeps on block phasors
 * ============================================================================ */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rbd_track_model.h"

#define PI               3.14159265358979323846
#define PREAMBLE_SYMBOLS 64
#define SEGMENT_SPACING  34
#define FIRST_CENTRE     96.5
#define PREAMBLE_CENTRE  31.5

/* Frequency bound of 64 preamble symbols as drift per block, times Es/N0 */
#define DRIFT_MCRB (3.0 * 4.0 * PI * PI * SEGMENT_SPACING * SEGMENT_SPACING / \
                    (2.0 * PI * PI * PREAMBLE_SYMBOLS * (PREAMBLE_SYMBOLS * PREAMBLE_SYMBOLS - 1.0)))

/* ============================================================================
 * Random numbers
 * ============================================================================ */
static uint64_t state[4];

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t next(void) {
  uint64_t result = rotl(state[1] * 5, 7) * 9;
  uint64_t t = state[1] << 17;
  state[2] ^= state[0];
  state[3] ^= state[1];
  state[1] ^= state[2];
  state[0] ^= state[3];
  state[2] ^= t;
  state[3] = rotl(state[3], 45);
  return result;
}

static void seed(uint64_t value) {
  int k;
  for (k = 0; k < 4; k++) {
    value += 0x9E3779B97F4A7C15ull;
    uint64_t z = value;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    state[k] = z ^ (z >> 31);
  }
}

static double uniform(void) { return ((next() >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

static double spare;
static int have_spare;

static double gauss(void) {
  double radius;
  double angle;
  if (have_spare) {
    have_spare = 0;
    return spare;
  }
  radius = sqrt(-2.0 * log(uniform()));
  angle = 2 * PI * uniform();
  spare = radius * sin(angle);
  have_spare = 1;
  return radius * cos(angle);
}

/* ============================================================================
 * Synthetic bursts
 * ============================================================================ */
typedef struct {
  double esn0_db;
  int    blocks;
  double slip_angle;   /* rad, the modulation's */
  double drift_scale;  /* true preamble drift variance in units of the bound */
  int    slip_at;      /* boundary of a true slip, -1 for none */
  double slip_step;    /* rad */
} scene_t;

static double true_drift;
static double true_phase;

static rbd_track_cplx_t symbol(double n0, double position, double offset) {
  rbd_track_cplx_t z;
  double sigma = sqrt(n0 / 2);
  double angle = true_phase + true_drift * (position - PREAMBLE_CENTRE) / SEGMENT_SPACING + offset;
  z.re = cos(angle) + sigma * gauss();
  z.im = sin(angle) + sigma * gauss();
  return z;
}

static void make_burst(const scene_t *scene, rbd_track_burst_t *burst) {
  double esn0 = pow(10.0, scene->esn0_db / 10);
  double n0 = 1.0 / esn0;
  double c = 0;
  double e = 0;
  int k;
  int b;

  true_drift = sqrt(scene->drift_scale * DRIFT_MCRB / esn0) * gauss();
  true_phase = sqrt(1.0 / (2 * PREAMBLE_SYMBOLS * esn0)) * gauss();
  memset(burst, 0, sizeof(*burst));
  burst->blocks = scene->blocks;
  burst->slip_angle = scene->slip_angle;
  burst->preamble_distance = (FIRST_CENTRE - PREAMBLE_CENTRE) / SEGMENT_SPACING;

  /* Preamble with the unique word removed, and its Es/N0 */
  for (k = 0; k < PREAMBLE_SYMBOLS; k++) {
    rbd_track_cplx_t z = symbol(n0, k, 0);
    burst->preamble.re += z.re;
    burst->preamble.im += z.im;
    c += z.re;
    e += z.re * z.re + z.im * z.im;
  }
  burst->esn0 = c * c / (PREAMBLE_SYMBOLS * e - c * c);
  if (burst->esn0 <= 0) burst->esn0 = 1e-3;

  for (b = 0; b < scene->blocks; b++) {
    double centre = FIRST_CENTRE + SEGMENT_SPACING * b;
    double offset = (scene->slip_at >= 0 && b >= scene->slip_at) ? scene->slip_step : 0;
    rbd_track_cplx_t first = symbol(n0, centre - 0.5, offset);
    rbd_track_cplx_t second = symbol(n0, centre + 0.5, offset);
    burst->block[b].re = first.re + second.re;
    burst->block[b].im = first.im + second.im;
  }
}

static double wrap(double angle) {
  while (angle > PI) angle -= 2 * PI;
  while (angle < -PI) angle += 2 * PI;
  return angle;
}

/* ============================================================================
 * Runs
 * ============================================================================ */
typedef struct {
  long   bursts;
  long   boundaries;
  long   judged;       /* boundaries judged at least once */
  long   slips;        /* declared */
  long   found;        /* declared at the true boundary */
  double phase_error;  /* sum of squared smoothed phase errors */
  long   phases;
  double drift_error;  /* sum of squared drift errors at the last block */
} tally_t;

static void run(const rbd_track_param_t *param, const scene_t *scene, long bursts, tally_t *tally) {
  static rbd_track_burst_t burst;
  long n;
  int b;

  memset(tally, 0, sizeof(*tally));
  for (n = 0; n < bursts; n++) {
    make_burst(scene, &burst);
    rbd_track_run(param, &burst);
    tally->bursts++;
    tally->boundaries += burst.blocks;
    tally->slips += burst.slips;
    for (b = 0; b < burst.blocks; b++) tally->judged += burst.judged[b] > 0;
    if (scene->slip_at >= 0) tally->found += burst.slip[scene->slip_at];
    for (b = 0; b < burst.blocks; b++) {
      double centre = FIRST_CENTRE + SEGMENT_SPACING * b;
      double offset = (scene->slip_at >= 0 && b >= scene->slip_at) ? scene->slip_step : 0;
      double truth = true_phase + true_drift * (centre - PREAMBLE_CENTRE) / SEGMENT_SPACING + offset;
      double error = wrap(burst.phase[b] - truth);
      tally->phase_error += error * error;
      tally->phases++;
    }
    {
      double error = wrap(burst.drift[burst.blocks - 1] - true_drift);
      tally->drift_error += error * error;
    }
  }
}

/* ============================================================================
 * Command line
 * ============================================================================ */
static double angle_of(const char *modulation) {
  if (strcmp(modulation, "qpsk") == 0) return PI / 2;
  if (strcmp(modulation, "8psk") == 0) return PI / 4;
  return PI / 6;
}

int main(int argc, char **argv) {
  rbd_track_param_t param;
  scene_t scene;
  tally_t tally;
  long bursts;

  if (argc < 7) {
    fprintf(stderr,
            "usage: %s modulation esn0_db blocks bursts seed slip_at [slip_deg weight spread sigmas drift_scale detect_sigmas]\n",
            argv[0]);
    return 2;
  }
  rbd_track_default_params(&param);
  scene.slip_angle = angle_of(argv[1]);
  scene.esn0_db = atof(argv[2]);
  scene.blocks = atoi(argv[3]);
  bursts = atol(argv[4]);
  seed((uint64_t)atol(argv[5]));
  scene.slip_at = atoi(argv[6]);
  scene.slip_step = argc > 7 ? atof(argv[7]) * PI / 180 : scene.slip_angle;
  if (argc > 8) param.prior_weight = atof(argv[8]);
  if (argc > 9) param.prior_spread = atof(argv[9]);
  if (argc > 10) param.margin_sigmas = atof(argv[10]);
  scene.drift_scale = argc > 11 ? atof(argv[11]) : 1.0;
  if (argc > 12) param.detect_sigmas = atof(argv[12]);
  if (scene.blocks < 1 || scene.blocks > RBD_TRACK_BLOCKS_MAX || bursts < 1) return 2;

  run(&param, &scene, bursts, &tally);
  printf("%s %.2f dB blocks %d bursts %ld slip_at %d: boundaries %ld judged %ld (%.4f) slips %ld "
         "rate %.3g found %ld (%.4f) phase_rms %.4f rad drift_rms %.5f rad\n",
         argv[1], scene.esn0_db, scene.blocks, bursts, scene.slip_at, tally.boundaries, tally.judged,
         (double)tally.judged / tally.boundaries, tally.slips,
         (double)(tally.slips - tally.found) / tally.boundaries, tally.found, (double)tally.found / tally.bursts,
         sqrt(tally.phase_error / tally.phases), sqrt(tally.drift_error / tally.bursts));
  return 0;
}
