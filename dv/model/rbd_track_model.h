/* ============================================================================
 * rbd_track_model.h : pilot phase tracker model
 * ============================================================================ */
#ifndef RBD_TRACK_MODEL_H
#define RBD_TRACK_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define RBD_TRACK_BLOCKS_MAX 119
#define RBD_TRACK_SPAN       4

/* ============================================================================
 * Parameters
 * ============================================================================ */
typedef struct {
  double prior_weight;   /* starting drift weight, in products of two blocks */
  double prior_spread;   /* preamble drift variance times Es/N0, rad^2 per block^2 */
  double margin_sigmas;  /* margin over the standard deviation of the step */
  double detect_sigmas;  /* headroom a true slip needs beyond the margin */
  int    slip_test;      /* 0 turns the test off everywhere */
} rbd_track_param_t;

/* Values chosen by the sweeps */
void rbd_track_default_params(rbd_track_param_t *param);

/* ============================================================================
 * Burst state
 * ============================================================================ */
typedef struct {
  double re;
  double im;
} rbd_track_cplx_t;

typedef struct {
  /* inputs */
  int              blocks;
  double           slip_angle;        /* rad, the modulation's */
  double           esn0;              /* linear, from the preamble */
  double           preamble_distance; /* blocks from the preamble centre to block 0 */
  rbd_track_cplx_t preamble;          /* over the unique word, 32 blocks' worth */
  rbd_track_cplx_t block[RBD_TRACK_BLOCKS_MAX];

  /* results, boundary j lies between block j - 1 and block j, boundary 0
     between the preamble and block 0 */
  int    slip[RBD_TRACK_BLOCKS_MAX];
  int    slips;
  int    judged[RBD_TRACK_BLOCKS_MAX];  /* tests run at the boundary */
  double drift[RBD_TRACK_BLOCKS_MAX];   /* latched at the set-up of the block */
  double phase[RBD_TRACK_BLOCKS_MAX];   /* smoothed, unwrapped */
  double preamble_phase;
} rbd_track_burst_t;

/* Slip tests, drift and smoothing over measured block phasors */
void rbd_track_run(const rbd_track_param_t *param, rbd_track_burst_t *burst);

/* Margin and on flag of one test, exposed for the sweeps */
double rbd_track_margin(const rbd_track_param_t *param, double esn0, double left, double right,
                        double distance, int products, int *on, double slip_angle);

#ifdef __cplusplus
}
#endif

#endif
