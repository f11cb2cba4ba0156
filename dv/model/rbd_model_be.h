/* ============================================================================
 * rbd_model_be.h : fixed-point phase tracker and demapper
 * ============================================================================ */
#ifndef RBD_MODEL_BE_H
#define RBD_MODEL_BE_H

#ifdef __cplusplus
extern "C" {
#endif

#define RBD_BE_MAX_SYMBOLS 4096
#define RBD_BE_MAX_DATA    3794
#define RBD_BE_MAX_BLOCKS  119

#define RBD_KIND_PREAMBLE 0
#define RBD_KIND_PILOT    1
#define RBD_KIND_DATA     2

/* ============================================================================
 * Phase tracker
 * ============================================================================ */

/* Constants of the slip margin and drift prior. The design's are given by
 * rbd_track_default; other values are for sweeps only. */
typedef struct {
  int    w_drift;
  double z_false;
  double z_miss;
  double v_prior;
  double q_pn;  /* phase noise variance over one pilot stride, rad^2 */
  int    emit;  /* 0 skips the emission, for sweeps of the slip test */
} rbd_track_param_t;

void rbd_track_default(rbd_track_param_t *param);

typedef struct {
  /* Emission in order */
  int count;
  int kind[RBD_BE_MAX_SYMBOLS];
  int position[RBD_BE_MAX_SYMBOLS];
  int word[RBD_BE_MAX_SYMBOLS];  /* Q above I, 24 bits */

  /* Per burst and per block */
  int slips;
  int blocks;
  int esn0_class;
  int theta_preamble;
  int theta[RBD_BE_MAX_BLOCKS];
  int phi[RBD_BE_MAX_BLOCKS];
  int drift[RBD_BE_MAX_BLOCKS];  /* D of the set-up of the block */
  int slip[RBD_BE_MAX_BLOCKS];   /* declared at boundary b */
  int tested[RBD_BE_MAX_BLOCKS]; /* final test of boundary b was on */
} rbd_track_out_t;

/* Tracks one burst from the timing engine's words by burst position, with
 * the estimator's freq (Q0.16 turns per symbol) and phase (UQ0.16 turns at
 * the preamble centre). Returns 0, or -1 for bad arguments. */
int rbd_track_burst(const rbd_track_param_t *param, int modulation, int data_symbols, int freq, int phase,
                    const int *word, rbd_track_out_t *out);

/* ============================================================================
 * Demapper
 * ============================================================================ */
typedef struct {
  int       beats;
  int       llr[RBD_BE_MAX_DATA][4];  /* llr[j][b] for label bit b, b0 first */
  long long c;
  long long e;
  int       n;
  int       gain_mantissa;
  int       gain_shift;
  int       scale_mantissa;
  int       scale_shift;
  int       esn0_q88;
  int       power_q88;
  int       noise;
} rbd_demap_out_t;

/* Demaps one burst from the tracker's emission in order. ring_ratio is
 * desc.ring_ratio (UQ3.5) and amplitude desc.amplitude (UQ12.4). Returns 0,
 * or -1 for bad arguments. */
int rbd_demap_burst(int modulation, int ring_ratio, int amplitude, int data_symbols, const int *kind,
                    const int *word, int count, rbd_demap_out_t *out);

/* ============================================================================
 * DPI entry points for the unit testbenches
 * ============================================================================ */

/* Tracker with the design's constants. kind, emitted and position get the
 * emission in order. Returns the count emitted, or -1. */
int rbd_model_track(int modulation, int data_symbols, int freq, int phase, const int *word, int *kind,
                    int *emitted, int *position, int *slips);

/* Demapper. llr gets one packed beat per data symbol (label bit b in bits
 * 6b + 5 to 6b), metrics gets MET_ESN0, MET_POWER and MET_NOISE. Returns
 * the count of beats, or -1. */
int rbd_model_demap(int modulation, int ring_ratio, int amplitude, int data_symbols, const int *kind,
                    const int *word, int count, int *llr, int *metrics);

#ifdef __cplusplus
}
#endif

#endif
