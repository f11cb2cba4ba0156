/* ============================================================================
 * rbd_track_sweep.c : tracker slip test on synthetic bursts
 * ============================================================================ */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rbd_model_be.h"

#define PI               3.14159265358979323846
#define PREAMBLE_SYMBOLS 64
#define SEGMENT_SPACING  34
#define PREAMBLE_CENTRE  31.5
#define SYMBOL_RMS       512.0
#define SAMPLE_LIMIT     2047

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
static const char unique_word_hex[] = "27078790D8419FFB11FE98682C47F16F";

static int unique_word_index(int k) {
  int digit = k / 2;
  char c = unique_word_hex[sizeof(unique_word_hex) - 2 - digit];
  int nibble = (c >= 'A') ? c - 'A' + 10 : c - '0';
  return (nibble >> (2 * (k % 2))) & 3;
}

typedef struct {
  double esn0_db;
  int    modulation;
  int    data_symbols;
  double drift_scale;  /* true preamble drift variance in units of the bound */
  int    slip_at;      /* boundary of a true slip, -1 for none */
  double slip_step;    /* rad */
  double phase_noise;  /* Wiener step per sample, rad, as rbd_burst.py adds it */
} scene_t;

static int quantize(double value) {
  double rounded = floor(value + 0.5);
  if (rounded > SAMPLE_LIMIT) return SAMPLE_LIMIT;
  if (rounded < -SAMPLE_LIMIT - 1) return -SAMPLE_LIMIT - 1;
  return (int)rounded;
}

static int word_at(double n0, double drift, double phase, int n, double reference) {
  double sigma = SYMBOL_RMS * sqrt(n0 / 2);
  double angle = phase + drift * (n - PREAMBLE_CENTRE) / SEGMENT_SPACING + reference;
  int i = quantize(SYMBOL_RMS * cos(angle) + sigma * gauss());
  int q = quantize(SYMBOL_RMS * sin(angle) + sigma * gauss());
  return ((q & 0xFFF) << 12) | (i & 0xFFF);
}

static double walk[RBD_BE_MAX_SYMBOLS];

/* Preamble and pilot words only, because the slip test sees nothing else */
static void make_burst(const scene_t *scene, int *word) {
  double esn0 = pow(10.0, scene->esn0_db / 10);
  double n0 = 1.0 / esn0;
  double drift = sqrt(scene->drift_scale * DRIFT_MCRB / esn0) * gauss();
  double phase = sqrt(1.0 / (2 * PREAMBLE_SYMBOLS * esn0)) * gauss();
  int blocks = (scene->data_symbols + 31) / 32;
  int symbols = PREAMBLE_SYMBOLS + SEGMENT_SPACING * (blocks - 1) + scene->data_symbols - 32 * (blocks - 1) + 2;
  int k;
  int n;

  /* Phase noise walk, two samples a symbol */
  walk[0] = 0;
  for (n = 1; n < symbols; n++) {
    walk[n] = walk[n - 1];
    if (scene->phase_noise > 0) walk[n] += scene->phase_noise * sqrt(2.0) * gauss();
  }

  /* The estimator's frequency takes up the walk's slope over the preamble */
  if (scene->phase_noise > 0) {
    double moment = 0;
    double spread = 0;
    double slope;
    for (n = 0; n < PREAMBLE_SYMBOLS; n++) {
      moment += (n - PREAMBLE_CENTRE) * walk[n];
      spread += (n - PREAMBLE_CENTRE) * (n - PREAMBLE_CENTRE);
    }
    slope = moment / spread;
    for (n = 0; n < symbols; n++) walk[n] -= slope * (n - PREAMBLE_CENTRE);
  }

  for (n = 0; n < PREAMBLE_SYMBOLS; n++) {
    word[n] = word_at(n0, drift, phase + walk[n], n, PI / 4 + unique_word_index(n) * PI / 2);
  }
  for (k = 0; k < blocks; k++) {
    int length = k < blocks - 1 ? 32 : scene->data_symbols - 32 * (blocks - 1);
    int p = PREAMBLE_SYMBOLS + SEGMENT_SPACING * k + length;
    double offset = (scene->slip_at >= 0 && k >= scene->slip_at) ? scene->slip_step : 0;
    word[p] = word_at(n0, drift, phase + offset + walk[p], p, PI / 4);
    word[p + 1] = word_at(n0, drift, phase + offset + walk[p + 1], p + 1, PI / 4);
  }
}

/* ============================================================================
 * Runs
 * ============================================================================ */
typedef struct {
  long bursts;
  long boundaries;
  long tested;  /* final tests that were on */
  long slips;   /* declared */
  long found;   /* declared at the true boundary */
  long near;    /* declared next to it */
  long armed;   /* final test at the true boundary was on */
  long caught;  /* declared there with its test on */
} tally_t;

static void run(const rbd_track_param_t *param, const scene_t *scene, long bursts, tally_t *tally) {
  static int word[RBD_BE_MAX_SYMBOLS];
  static rbd_track_out_t out;
  long n;
  int b;

  memset(tally, 0, sizeof(*tally));
  for (n = 0; n < bursts; n++) {
    make_burst(scene, word);
    rbd_track_burst(param, scene->modulation, scene->data_symbols, 0, 0, word, &out);
    tally->bursts++;
    tally->boundaries += out.blocks - 1;
    tally->slips += out.slips;
    for (b = 1; b < out.blocks; b++) tally->tested += out.tested[b];
    if (scene->slip_at > 0) {
      tally->found += out.slip[scene->slip_at];
      tally->armed += out.tested[scene->slip_at];
      tally->caught += out.tested[scene->slip_at] && out.slip[scene->slip_at];
      tally->near += out.slip[scene->slip_at - 1] + (scene->slip_at + 1 < out.blocks ? out.slip[scene->slip_at + 1] : 0);
    }
  }
}

/* ============================================================================
 * Command line
 * ============================================================================ */
static int modulation_of(const char *name) {
  if (strcmp(name, "qpsk") == 0) return 0;
  if (strcmp(name, "8psk") == 0) return 1;
  return 2;
}

static int option(const char *text, const char *name, double *value) {
  size_t length = strlen(name);
  if (strncmp(text, name, length) != 0 || text[length] != '=') return 0;
  *value = atof(text + length + 1);
  return 1;
}

int main(int argc, char **argv) {
  static const double slip_degrees[3] = {90, 45, 30};
  rbd_track_param_t param;
  scene_t scene;
  tally_t tally;
  long bursts;
  double slip_deg;
  double value;
  int i;

  if (argc < 7) {
    fprintf(stderr,
            "usage: %s modulation esn0_db data_symbols bursts seed slip_at [slip_deg= w_drift= z_false= z_miss= "
            "v_prior= q_pn= drift_scale= phase_noise=]\n",
            argv[0]);
    return 2;
  }
  rbd_track_default(&param);
  param.emit = 0;
  scene.modulation = modulation_of(argv[1]);
  scene.esn0_db = atof(argv[2]);
  scene.data_symbols = atoi(argv[3]);
  bursts = atol(argv[4]);
  seed((uint64_t)atol(argv[5]));
  scene.slip_at = atoi(argv[6]);
  slip_deg = slip_degrees[scene.modulation];
  scene.drift_scale = 1.0;
  scene.phase_noise = 0.0;

  /* Optional settings as name=value */
  for (i = 7; i < argc; i++) {
    if (option(argv[i], "slip_deg", &slip_deg)) continue;
    if (option(argv[i], "w_drift", &value)) {
      param.w_drift = (int)value;
      continue;
    }
    if (option(argv[i], "z_false", &param.z_false)) continue;
    if (option(argv[i], "z_miss", &param.z_miss)) continue;
    if (option(argv[i], "v_prior", &param.v_prior)) continue;
    if (option(argv[i], "q_pn", &param.q_pn)) continue;
    if (option(argv[i], "drift_scale", &scene.drift_scale)) continue;
    if (option(argv[i], "phase_noise", &scene.phase_noise)) continue;
    fprintf(stderr, "unknown setting %s\n", argv[i]);
    return 2;
  }
  scene.slip_step = slip_deg * PI / 180;
  if (scene.data_symbols < 1 || scene.data_symbols > RBD_BE_MAX_DATA || bursts < 1) return 2;

  run(&param, &scene, bursts, &tally);
  printf("%s %.2f dB D %d bursts %ld slip_at %d w_drift %d z_false %.2f z_miss %.2f v_prior %.3f q_pn %.2e "
         "phase_noise %.4f: boundaries %ld tested %.4f slips %ld false %.3g found %.4f near %.4f on_at_slip %.4f "
         "found_when_on %.4f\n",
         argv[1], scene.esn0_db, scene.data_symbols, bursts, scene.slip_at, param.w_drift, param.z_false,
         param.z_miss, param.v_prior, param.q_pn, scene.phase_noise, tally.boundaries,
         (double)tally.tested / tally.boundaries, tally.slips, (double)(tally.slips - tally.found) / tally.boundaries,
         (double)tally.found / tally.bursts, (double)tally.near / tally.bursts,
         (double)tally.armed / tally.bursts, tally.armed ? (double)tally.caught / tally.armed : 0.0);
  return 0;
}
